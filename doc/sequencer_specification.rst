=============================================
Cunningham-QEC Sequencer Specification
=============================================

1 Design
========

The sequencer is the companion of the two ``cq_decoder`` instances of the
chip. A program core runs ahead of real time and pushes timestamped commands
into a timed queue, which presents each one on ``m_cmd`` in the cycle of its
timestamp. Readout triggers carry a round tag. The collector places every
returned result into the round slot of its tag and into a table of latest
results, the syndrome former turns each completed slot into one round per
decoder, and two round FIFOs absorb decoder backpressure. The frame tracker
accumulates both decoders' frames and joins them with the raw logical of each
experiment into a result. The ports, formats and registers are given in the
Cunningham-QEC Sequencer Interface Specification, with the sizes that follow
from the code distance ``D`` (3, 5 or 17) in its section 1. Figures given
here without a formula are for ``D = 17``.

::

  s_apb ─► regs ─► program RAM ─► core ─► timed queue ─► m_cmd
                   map RAM          ▲ ▲        ▲ condition reads
                                    │ │        │
  s_meas ─► collector (map, 4 round slots, latest results)
                  │
                  ▼
             syndrome former ─► round FIFO X ─► m_syn_x ─► X-check decoder ─► s_frame_x ─┐
                  │          └► round FIFO Z ─► m_syn_z ─► Z-check decoder ─► s_frame_z ─┤
                  └── raw logical ───────────────────────────────────────► frame tracker ─► m_result
                                                     (commit counts, flips) ─► core

The units are listed in the following table.

====================== ======================== ==================================
Unit                   Module                   Storage
====================== ======================== ==================================
Registers              ``cq_seq_regs``          flops
Program core           ``cq_seq_core``          program RAM 1,024 x 64, one port
Timed queue            ``cq_seq_timed_queue``   64 entries of 90 + Q bits, 1R1W
                                                RAM
Collector              ``cq_seq_collect``,      map RAM 80 x 8(2 + K), 1R1W; four
                       ``cq_seq_result_table``  round slots and 2D² - 1 latest
                                                results in flops
Syndrome former        ``cq_seq_syndrome``,     last outcomes and reference, flops
                       ``cq_seq_parity``
Round FIFO (two)       ``cq_seq_round_fifo``    64 x ((D² - 1) / 2 + 2), 1R1W
                                                RAM
Frame tracker          ``cq_seq_frame``         frames, snapshots and queues, flops
====================== ======================== ==================================

Q and K are the QID bits and the index bits kept by the map, as listed in
section 1 of the interface specification. At ``D = 17`` they are 10 and 9,
so a queue entry has 100 bits and a map word 88.

Time is a free-running 48-bit cycle count, ``now``, which reads the top
parameter ``TIME_RESET`` (0 in the product) in the first cycle after reset
and wraps from 2^48 - 1 to 0. A time ``a`` is before a time ``b`` when
``(a - b) mod 2^48`` has its top bit set. Every comparison of times in this
specification, ``max`` included, uses that order, and every time in flight
must lie within 2^47 cycles of ``now``. Every rule below names cycles on that
count. "Before cycle c" means in a cycle earlier than c.

2 Program
=========

2.1 Instructions
----------------

An instruction is one 64-bit word. The opcode is in bits 63:60 and the
fields in the positions of the following table. Bits not named are
ignored.

============ ====== =========================================================
Field        Bits   Used by
============ ====== =========================================================
offset       59:44  PLAY, CPLAY, MEAS, RETIME; lead of START
target       43:34  PLAY, CPLAY, MEAS; branch address of BRANCH
waveform     33:26  PLAY, CPLAY, MEAS
parameter    25:18  PLAY, CPLAY, MEAS
segments     23:18  BRANCH on a logical (0 means the whole experiment)
qubit        17:8   CPLAY, BRANCH on a bit (QID)
back-ref     7:4    CPLAY, BRANCH on a bit
polarity     3      CPLAY, BRANCH on a bit or a logical
mode         1      START: 0 reset, 1 no reset
basis        0      START: 0 Z, 1 X
final        0      MEAS: 0 syndrome, 1 final
cycles       31:0   WAIT
count        19:0   LOOP: iterations minus one
condition    59:58  BRANCH: 0 always, 1 bit, 2 logical, 3 illegal
type         57     BRANCH on a logical: 0 Z-check, 1 X-check decoder
============ ====== =========================================================

The qubit field holds a QID. The core reads only its low Q bits (all ten at
``D = 17``, five at ``D = 3`` and six at ``D = 5``) and ignores the bits
above.

The opcodes are listed below. PT is the program time, a 48-bit register of
the core.

====== ========= ============================================================
Code   Name      Effect
====== ========= ============================================================
0      NOP       none
1      START     next experiment number, latch basis and mode,
                 PT = max(PT, now + lead)
2      PLAY      push a play for PT + offset
3      CPLAY     push a play for PT + offset, issued only if the condition
                 holds at release (section 3.2)
4      MEAS      take the next round tag and its slot, push a trigger for
                 PT + offset
5      WAIT      PT = PT + cycles
6      RETIME    PT = now + offset
7      LOOP      open a loop of count + 1 iterations
8      ENDLOOP   close the innermost loop
9      BRANCH    jump to the branch address if the condition holds
10     END       close the experiment
11     IRQ       set ERRORS bit 9
12     HALT      stop the core
13-15  \         illegal
====== ========= ============================================================

PT reads ``TIME_RESET`` after reset and is kept across runs. Additions wrap
at 48 bits. A PT kept by an idle core is the one time that may fall more than
2^47 cycles behind ``now``. Once PT is before ``now``, a START takes
``now + lead`` until PT is loaded again, however long the core was idle.

2.2 Experiments
---------------

An experiment is the code from a START to its END. Inside it, any number of
syndrome MEAS instructions is followed by exactly one final MEAS. START
takes the experiment number from a 16-bit counter that reset clears. Each
MEAS is one round to both decoders, the final MEAS the closing one. The
following are program errors (section 8.2) and halt the core:

- an illegal instruction: opcode 13 to 15, condition 3, START inside an
  experiment, MEAS or END outside one, MEAS after the final MEAS, HALT inside
  an experiment;
- a loop error: LOOP with two loops open, ENDLOOP with none open;
- END without a final MEAS.

2.3 Loops and branches
----------------------

LOOP pushes the address of the next instruction and the iteration count on
a two-level loop stack. ENDLOOP decrements the count of the innermost loop
and jumps back while iterations remain, and otherwise pops the loop. A
taken BRANCH jumps to its address. Loops opened before the jump stay open.

A BRANCH on a bit names a qubit and a back-reference ``b``: the readout of
the ``b + 1``-th most recent MEAS executed before the BRANCH, whose tag is
``r = (next tag - 1 - b) mod 256``. The condition is known when the qubit's
latest-result entry is valid and its stored tag equals ``r mod 16``. The
branch is taken if the value equals the polarity. A QID of 2D² - 1 or more
is never known. A back-reference must name a readout issued since reset,
and the result must arrive before the sixteenth later MEAS of the same tag
residue, or the branch waits for good.

A BRANCH on a logical names a decoder type and a segment count ``n`` and
refers to the current experiment ``e``, the last one started. The frame
tracker of that type has finished ``f`` experiments and has counted ``c``
segments of experiment ``f``. For ``n`` from 1 to 63 the condition is known
when ``f = e`` and ``c >= n``, or ``f = e + 1``, and its value is the parity
of the logical flips of segments 0 to ``n - 1`` of ``e`` (of all segments if
``e`` ended with fewer). For ``n = 0`` it is known when ``f = e + 1`` and
its value is the flip parity of all segments of ``e``. Before the first
START after reset the condition is never known. The branch is taken if the
value equals the polarity.

2.4 Execution timing
--------------------

The core executes at most one instruction per cycle. The cycle in which an
instruction executes is its execute cycle ``E``. All effects on PT, tags,
slots, the loop stack and the experiment state happen in ``E``, and ``now``
is read in ``E``. The rules below give every execute cycle.

1. A write of CTRL run in the access cycle ``a`` starts the core at
   START_PC, with the loop stack empty. The first instruction executes in
   ``a + 3`` at the earliest.
2. After an instruction executed in ``E``, the next one executes in
   ``E + 1`` at the earliest, or in ``E + 3`` after a taken BRANCH or an
   ENDLOOP that jumps back.
3. An instruction that cannot execute in a cycle stalls, and tries again in
   the next cycle. The stall conditions are:

   - PLAY, CPLAY and MEAS: the queue holds 64 commands. The occupancy seen
     in cycle ``c`` counts commands of instructions executed before ``c``,
     less commands accepted or dropped before ``c``.
   - MEAS: no credit (section 6).
   - START: four experiments started and not yet joined into a result
     (started before ``c``, less joins before ``c``), or more than 63 rounds
     reserved in a FIFO (section 6).
   - BRANCH on a bit: the condition is not known in the table state of the
     end of cycle ``c - 2``, or ``c`` is earlier than three cycles after the
     last MEAS executed.
   - BRANCH on a logical: the condition is not known in the tracker state
     of the end of cycle ``c - 2``.

4. HALT and program errors stop execution, and an abort stops it from its
   cycle ``B`` (section 8.1).

A stall never moves PT, so a stall that outlasts a command's timestamp makes
that command late. A MEAS counts one slip cycle for every cycle ``c`` in
which it has no credit and ``c`` is at or past its trigger's timestamp in
the order of section 1, whether or not the queue is also full. A slipped
MEAS marks its round, and the experiment's result carries the timing flag,
also when an abort discards its round.

3 Timed queue
=============

3.1 Release
-----------

The queue holds up to 64 commands, each with its 48-bit timestamp and an
optional condition, and releases them in push order. A command of an
instruction executed in ``E`` can be released from ``E + 3`` on. The release
cycle of a command is

``R = max(timestamp, E + 3, D_prev + 1)``

where ``D_prev`` is the cycle the previous command was accepted or dropped,
and ``max`` takes the latest in the order of section 1, so a command
scheduled across the wrap of ``now`` is released in its cycle. In ``R`` the
command is presented on ``m_cmd`` and stays until accepted. A
command accepted in a cycle other than its timestamp is counted late. Two
commands with one timestamp therefore go out in consecutive cycles, and the
second counts as late. A trigger accepted late marks its round with the
timing flag.

3.2 Conditional commands
------------------------

A CPLAY stores the QID and the tag residue ``r mod 16`` of its
back-reference (computed as for BRANCH at its execute cycle) and the
polarity. The condition is evaluated in cycle ``R - 1`` on the table state
of the end of cycle ``R - 3``. If the entry is valid, its stored tag equals
the residue and its value equals the polarity, the command is presented in
``R`` as a play. Otherwise it is dropped in ``R``: nothing is presented in
``R``, the next command can be released from ``R + 1``, and the drop counts
as feedback late when the condition was unknown or as condition false when
the value differed.

3.3 Trigger reports
-------------------

When a trigger is accepted in cycle ``t``, the queue reports its tag to the
collector, which arms the round's deadline at ``t + ROUND_TIMEOUT``.

4 Collection
============

4.1 Round slots
---------------

A MEAS executed in ``E`` takes the tag of an 8-bit counter that reset clears
and opens slot ``tag mod 4`` for it. The slot records the kind (syndrome or
final), the experiment number, basis and mode, whether this is the
experiment's first MEAS, and whether the MEAS slipped. A syndrome slot
expects the D² - 1 ancilla results and a final slot the D² data results. The
MEAS also clears, at the end of ``E + 1``, the valid bit of every
latest-result entry whose stored tag equals ``tag mod 16``.

A slot holds D² value bits and D² arrival bits. An X ancilla ``s`` is bit
``s``, a Z ancilla ``s`` bit ``(D² - 1) / 2 + s`` and a data qubit ``q`` bit
``q``.

4.2 Result beats
----------------

Each beat takes one cycle and reads the map entry of its feedline. Each slot
with its valid bit set is one result and is handled as follows, in this
order.

1. Unexpected: no slot holds the beat's tag, the slot holding it has closed
   (the beat is accepted in or after its close cycle ``X``, section 4.3),
   the map role is unused, the role does not match the slot's kind (an
   ancilla in a final slot, a data qubit in a syndrome slot), or the index
   kept by the map RAM is out of range for the role ((D² - 1) / 2 or more
   for an ancilla, D² or more for a data qubit). A slot holds
   the tag of a MEAS executed in ``E`` from ``E + 2`` until it is taken by
   the former.
2. Duplicate: the result's arrival bit is already set, by an earlier beat or
   by an earlier slot of the same beat.
3. Otherwise the result sets its value and arrival bits, and the
   latest-result entry of its QID is written with the value, ``tag mod 16``
   and the valid bit.

Dropped results are counted one per result and set their sticky error bit.
A beat accepted in ``t`` updates the table at the end of ``t + 3``. Results
for a slot are counted by a per-slot arrival count, and every beat sees the
effect of the beats before it.

4.3 Completion and formation order
----------------------------------

A slot closes in cycle ``X``:

- ``t + 1`` when the beat accepted in ``t`` completes its expected set;
- its deadline cycle ``a + ROUND_TIMEOUT`` otherwise, where ``a`` is the
  cycle its trigger was accepted;
- ``B + 1`` when an abort discards its trigger (section 8.1).

Slots are taken by the former strictly in tag order, one per cycle. The slot
of tag ``k`` is taken in

``F(k) = max(X(k) + 2, F(k - 1) + 1)``

and is free for a MEAS executed after ``F(k)``. A slot closed at its deadline
with missing results is formed with fill values (section 5.3) and counted
incomplete, and its experiment's result carries the readout flag.

5 Round formation
=================

5.1 Outcomes
------------

For each syndrome slot the former derives one outcome per stabilizer of
each type. In reset mode the outcome is the result. In no-reset mode the
outcome is the result XOR the previous result of the same ancilla in the
experiment, with zero before its first round.

5.2 Reference and words
-----------------------

Round 0 of the type opposite the basis (X for basis Z, Z for basis X) is
random, because the data qubits are prepared in the basis. The former keeps
that type's outcomes of the experiment's first syndrome round as the
reference and XORs it into every word of that type, the closing word
included. The word of the basis type is sent as its outcomes. Each syndrome
round writes one beat with ``tuser`` and ``tlast`` low into each FIFO. An
experiment without a syndrome round has a zero reference.

5.3 Fill values
---------------

A missing ancilla result takes the outcome that stabilizer had in the
previous round of the experiment (zero before the first), so it adds no
detection event. In no-reset mode the stored previous result becomes this
outcome XOR the stored previous result, which keeps later rounds consistent.
A missing data result reads 0.

5.4 Final round and raw logical
-------------------------------

The final slot holds the D² data results. For basis Z the Z-check word is
the parity of the data results over each Z stabilizer's support, and the
X-check word repeats the last X word sent in the experiment. For basis X it
is the reverse. Both beats carry ``tuser`` and ``tlast``. The raw logical is
the parity of the data results over the observable of the basis type (data
row 0 for Z, data column 0 for X), and is pushed into the raw-logical queue
with the experiment number, basis, timing and readout flags and the round
count.

5.5 Closing an aborted experiment
---------------------------------

An aborted experiment is closed with one beat per type with ``tuser`` and
``tlast`` that repeats the last word sent of that type in the experiment, or
zero if none was sent. Its raw logical is 0 and it carries the aborted flag.

5.6 Formation timing
--------------------

A round taken in ``F`` is written into both FIFOs at the end of ``F + 1``. A
FIFO presents a word written at the end of ``w`` from ``w + 2`` on when it is
at the head, and the next word in the cycle after the previous one is
accepted. A slot whose trigger was discarded is taken in ``F`` and writes
nothing, except that a discarded final slot writes the closing beats of
section 5.5.

6 Credit
========

A MEAS executes in cycle ``c`` only with credit, which needs both of the
following:

- slot ``tag mod 4`` is free (taken by the former before ``c``);
- for each FIFO, the rounds reserved before ``c`` are at most 62. Rounds are
  reserved by MEAS instructions and by the closing beat of an aborted
  experiment that had no final MEAS, and are given back when the FIFO's
  beat is accepted on ``m_syn`` and when a discarded syndrome slot is
  taken.

A START executes in cycle ``c`` only when, for each FIFO, the rounds
reserved before ``c`` are at most 63. One of the 64 FIFO entries is
therefore held for the closing beat of the open experiment, also when an
earlier aborted experiment's closing beat still waits in the FIFO, and a
decoder that stalls never causes a loss. While the core runs
ahead of real time a credit stall costs nothing. The raw-logical entry of an
experiment is held from its START (section 2.4), so a final MEAS always
finds one.

7 Frames and results
====================

7.1 Frame tracking
------------------

Each frame stream carries ceil(D² / 32) data words (ten at ``D = 17``, one
at ``D = 3`` and ``D = 5``) and one status word per segment, as the
decoder of the same ``D`` sends them. A beat with ``tlast`` is the status
word. Data word ``w`` of a segment is XORed into bits ``32w`` to
``32w + 31`` of the running frame of its type, which is cleared at the
first beat of each experiment. Bits past data qubit D² - 1 are ignored.
Words past the last data word before the status word are ignored and make
the segment out of order, while a segment with fewer data words is not
flagged. The
status word adds its flip bit to the type's flip parity and to the prefix
parity of its segment count (up to segment 63), and counts the segment. A
segment index other than the expected one (0 after the last segment of an
experiment, then one more than the previous index) is an order error, and
the expected index follows the received one. An invalid segment (valid bit
clear) marks the experiment invalid. A status beat accepted in ``t`` updates
the tracker state at the end of ``t + 1``.

7.2 Summaries, snapshots and the join
-------------------------------------

At the last segment of an experiment the tracker copies the frame into the
type's snapshot with the experiment number, and pushes a summary (flip
parity, order error, invalid) into the type's queue of four. A type's
``s_frame_tready`` is low in a cycle when its queue held four summaries at
the start of the cycle.

The START stall keeps at most four experiments started and not joined, so a
decoder that ends only started experiments never finds its queue full. A
decoder that ends more experiments than were started (an experiment ended
twice, say) can push a summary in a cycle in which the queue holds four and
no result is joined, because the ready of its status beat's cycle did not
count the previous beat's summary. That summary is dropped and the queue
keeps four. The drop sets ERRORS OVERRUN and counts in CNT_OVERRUN in
``t + 1`` for a status beat accepted in ``t``, one per type. The status beat
still takes effect on the frame, the snapshot and the segment counts of
section 7.1. The results that follow join the summaries left in the queue,
so they do not match their experiments until the queues hold one summary
per started experiment again, or until reset.

The result of experiment ``e`` is joined in the first cycle ``J`` in which
the raw-logical queue and both summary queues hold an entry for ``e``, and
the result FIFO held fewer than four results at the start of ``J``. An
entry can join from the second cycle after its push. A summary is pushed in
``t + 1`` for a last status beat accepted in ``t``, and a raw-logical entry
in ``F + 1`` for a closing entry taken in ``F``, so they can join from
``t + 3`` and ``F + 3``. Joins happen one per cycle in experiment order. The
result is presented on ``m_result`` from ``J + 1``, or from the cycle after
the previous result is accepted.

8 Abort and errors
==================

8.1 Abort
---------

A write of CTRL abort in access cycle ``A`` ends the run. The abort takes
effect in cycle ``B = A + 1``:

- instructions executed before ``B`` take effect, and none executes in
  ``B`` or later;
- every command not presented by ``B`` is discarded, so after ``B``
  ``m_cmd_tvalid`` stays high only while a command presented in ``B`` waits
  to be accepted;
- every open slot whose trigger was not accepted by the end of ``B`` closes
  in ``B + 1`` as discarded, and later results for its tag are unexpected
  (a trigger presented in ``B`` and accepted later still goes out, and its
  results are dropped; a late acceptance after ``B`` counts in CNT_LATE and
  sets ERRORS LATE, but sets no experiment's timing flag, because its slot
  has already closed);
- slots whose trigger was accepted complete normally, and an experiment
  whose final trigger was accepted by the end of ``B`` gets a normal
  result, with its raw logical and the aborted flag clear;
- if the core's experiment is open and its final MEAS has not executed, a
  closing entry follows the last slot allocated and is formed in
  ``max(B + 3, F(last) + 1)``;
- a discarded final slot is formed as that experiment's closing entry.

STATUS busy is set from ``B + 1`` until the closing round of the aborted
experiment is formed, which is its final round when its final trigger was
accepted by the end of ``B``. An abort with no run and no open experiment
discards the queue and does nothing else.

8.2 Program errors
------------------

A program error in execute cycle ``E`` acts as an abort with ``B = E``, so
the faulting instruction takes no effect. PROG_ERROR records
its address and cause, the PROGRAM error bit is set, and STATUS shows the
error halt until the next run.

8.3 Error table
---------------

Every error case sets a sticky bit and counts, and none drops a round.

====================================== ========================================
Case                                   Effect
====================================== ========================================
command accepted after its cycle       issued, counted late; a trigger sets
                                       the result's timing flag
condition false or unknown at release  not issued; unknown counts as feedback
                                       late
MEAS without credit past its trigger   core stalls, slip cycles counted, late
                                       commands follow, timing flag
result unexpected or duplicate         dropped, counted
deadline with missing results          round formed with fill values, counted
                                       incomplete, readout flag
segment out of order                   order error, result invalid
invalid segment                        result invalid
summary pushed into a full queue       summary dropped, counted overrun
(section 7.2)
illegal instruction, loop error, END   core halts, program error, experiment
without final MEAS                     closed as aborted
APB write to the program RAM while     ``pslverr``, nothing changes
running, to the map RAM while an
experiment is open
====================================== ========================================

9 Unit interfaces
=================

The interfaces between the units are given in the following tables. Every
signal is registered at its source unless marked combinational, and a pulse
is high for one cycle.

9.1 Core to timed queue
-----------------------

================== ===== ======================================================
Signal             Width Meaning
================== ===== ======================================================
``now``            48    current time, from the queue to every unit
``push_valid``     1     push of an instruction executed in the previous cycle
``push_time``      48    timestamp
``push_body``      36    ``m_cmd_tdata[63:28]``
``push_cond``      6 + Q {enable, QID, residue, polarity}, enable in the top
                         bit
``queue_count``    7     commands held at the start of the cycle
``flush``          1     pulse in ``B + 1``: discard every command not
                         presented in ``B``
================== ===== ======================================================

9.2 Core to collector and former
--------------------------------

================== ===== ======================================================
Signal             Width Meaning
================== ===== ======================================================
``alloc_*``        \     MEAS executed in the previous cycle: tag, final,
                         first of experiment, slip, basis, mode, experiment
``slot_busy``      4     slot open or not yet taken by the former
``close_*``        \     pulse: closing entry for an experiment without final
                         MEAS (first: no MEAS in it), experiment, basis, mode
``round_skip``     1     a discarded syndrome slot was taken (gives back
                         credit)
``exp_closed``     1     a closing round was written
``pop_x/pop_z``    1     a FIFO beat was accepted
``result_joined``  1     a result was joined
================== ===== ======================================================

9.3 Condition reads
-------------------

The core and the queue each have a read port on the latest-result table.
The QID given in cycle ``c`` returns valid, value and stored residue in
``c + 1``, as the table stood at the end of ``c - 1``. The core's logical
query (type, experiment, segment count) returns known and value one cycle
later in the same way. The QIDs and the query are combinational at their
source, because the core forms them from the instruction leaving the RAM and
the queue from the acceptance of the command ahead, so the table's read
register takes a late address.

9.4 Collector to former
-----------------------

``form_valid`` hands over one entry per cycle, with its kind (syndrome,
final, close), discarded flag, first flag, basis, mode, timing and
incomplete flags, experiment number, the D² value bits and the D² arrival
bits. The former takes every entry in the cycle it is presented, so the
handover has no ready.

9.5 Former to FIFOs and tracker
-------------------------------

``round_valid`` writes ``round_x`` and ``round_z`` ({tlast, tuser, word})
into the two FIFOs in one cycle. ``raw_*`` pushes the raw-logical entry.

10 Targets
==========

The sequencer's targets are listed in the following table, for ``D = 17``.
The tests measure each one at the top level.

========================= =====================================================
Target                    Figure
========================= =====================================================
Stream                    680 syndrome rounds and the final round at one round
                          per 400 cycles into both decoders at p = q = 1%,
                          ``s_meas_tready`` never low, zero late commands and
                          zero slips, every round bit-exact with the model
Burst                     the decoders' 5% burst backpressure absorbed with
                          zero slips, peak FIFO occupancy reported
Conditional command       a result beat accepted at ``t`` conditions a command
                          released at ``t + 8`` or later (section 3.2 gives
                          ``t + 6``)
Branch on a result        first command of the taken path released by
                          ``t + 16``
Round formation           last result beat at ``t``, both ``m_syn_*_tvalid``
                          by ``t + 8`` with empty FIFOs
Result                    the later last status beat at ``t``,
                          ``m_result_tvalid`` by ``t + 16``
Clock and RAM             400 MHz at the ASAP7 slow corner, arrays above 4,096
                          bits on macros
========================= =====================================================

A syndrome round is 288 results on 36 feedline beats, under 10% of a
400-cycle round at one beat per cycle. The fabric's latency of 200 to 800
cycles puts up to four rounds in flight, which sets the four slots. The
decoders hold ``s_syn_tready`` low for up to about 33 rounds in their 5%
burst, so the FIFOs hold 64 rounds.
