=====================================================
Cunningham-QEC Sequencer Interface Specification
=====================================================

1 Overview
==========

``cq_sequencer`` runs the measurement schedule of one rotated surface-code
patch of distance ``D`` from a program. It sends timed commands to the pulse
and readout-trigger fabric on ``m_cmd``, collects the discriminated results on
``s_meas``, sends one syndrome round per readout to each of the two decoders
on ``m_syn_x`` and ``m_syn_z``, takes their frames back on ``s_frame_x`` and
``s_frame_z``, and sends one result per experiment on ``m_result``. It is
programmed and observed over an APB4 slave. All ports are sampled on the
rising edge of ``clk``. Program semantics and timing are given in the
Cunningham-QEC Sequencer Specification.

The parameter ``D`` (default 17) takes the values 3, 5 and 17. The chip uses
``D = 17``, and the smaller builds serve the proofs and the tests. The sizes
that follow from ``D`` are listed in the following table. Figures given
elsewhere in this document without a formula are for ``D = 17``.

============================ ======================= ===== ===== ======
Quantity                     Formula                 D = 3 D = 5 D = 17
============================ ======================= ===== ===== ======
data qubits                  D²                      9     25    289
stabilizers of each type     (D² - 1) / 2            4     12    144
qubits of the patch          2D² - 1                 17    49    577
QID bits used by the core    ceil(log2(2D² - 1))     5     6     10
index bits kept by the map   ceil(log2(D²))          4     5     9
data words of a frame        ceil(D² / 32)           1     1     10
============================ ======================= ===== ===== ======

Data qubits are numbered row-major from 0 to D² - 1, and the stabilizers of
each type row-major from 0 to (D² - 3) / 2, as in the decoder. Conditions
name a qubit by its identifier (QID) in the following table.

============= ================================ ==================
Qubit         QID                              QID at ``D = 17``
============= ================================ ==================
data ``q``    ``q``                            ``q``
X ancilla s   ``D² + s``                       ``289 + s``
Z ancilla s   ``D² + (D² - 1) / 2 + s``        ``433 + s``
============= ================================ ==================

2 Ports
=======

The ports of ``cq_sequencer`` are listed in the following table. The
parameter ``NUM_FEEDLINES`` (default 80) sets the number of feedlines. The
parameter ``TIME_RESET`` (48 bits, default 0) is the value of the time in the
first cycle after reset. The product uses 0, and a test build sets a value
near 2^48 to run programs across the wrap of the time. It selects no mode,
and the block behaves the same for any value.

===================== ===== ========== ==========================================
Port                  Dir   Width      Description
===================== ===== ========== ==========================================
``clk``               in    1          clock, 400 MHz in the product
``rst_n``             in    1          synchronous reset, active low
``m_cmd_tvalid``      out   1          command valid, first in its release cycle
``m_cmd_tready``      in    1          command accepted when both are high
``m_cmd_tdata``       out   64         command word (section 3)
``s_meas_tvalid``     in    1          result beat valid
``s_meas_tready``     out   1          high whenever out of reset
``s_meas_tdata``      in    32         result beat (section 4)
``m_syn_x_tvalid``    out   1          round for the X-check decoder valid
``m_syn_x_tready``    in    1          round accepted when both are high
``m_syn_x_tdata``     out   (D²-1)/2   X stabilizer outcomes, bit ``s`` is X stabilizer ``s``
``m_syn_x_tuser``     out   1          final round
``m_syn_x_tlast``     out   1          last round of the experiment
``m_syn_z_*``         \     \          as ``m_syn_x_*`` for the Z-check decoder
``s_frame_x_tvalid``  in    1          frame word of the X-check decoder valid
``s_frame_x_tready``  out   1          low only while that type's summary queue is full
``s_frame_x_tdata``   in    32         frame word (decoder interface, section 4)
``s_frame_x_tlast``   in    1          status word
``s_frame_z_*``       \     \          as ``s_frame_x_*`` for the Z-check decoder
``m_result_tvalid``   out   1          result valid
``m_result_tready``   in    1          result accepted when both are high
``m_result_tdata``    out   64         result word (section 6)
``s_apb_*``           \     \          APB4 slave as the decoder's: 12-bit
                                       address, 32-bit data, ``pstrb`` ignored
``irq``               out   1          level interrupt
===================== ===== ========== ==========================================

Every stream follows the AXI4-Stream rules: once a valid is high it stays
high and the data stays stable until the transfer. This holds through an
abort too, which discards only commands not yet presented.

3 Commands
==========

Each command is one beat on ``m_cmd`` with the fields below. The fabric
expands the target into its group of channels. The timestamp field carries
the low bits of the cycle the command was scheduled for, so the fabric can
measure its own lateness.

====== ==========================================================
Bits   Field
====== ==========================================================
63:62  kind: 0 play, 1 syndrome readout trigger, 2 final readout trigger
61:52  target
51:44  waveform
43:36  parameter
35:28  round tag of a trigger, zero for a play
27:0   scheduled cycle (program time of the command), bits 27:0
====== ==========================================================

A syndrome trigger expects all D² - 1 ancilla results and a final trigger
all D² data results. The fabric returns each result with the trigger's round
tag.

4 Result beats
==============

Each ``s_meas`` beat carries up to eight results of one feedline from one
readout. Slot ``i`` of the beat is described by slot ``i`` of the feedline's
map entry (section 5.3).

====== ==========================================================
Bits   Field
====== ==========================================================
7:0    result bits, bit ``i`` for slot ``i``
15:8   slot valid mask
22:16  feedline
23     ignored
31:24  round tag
====== ==========================================================

A beat may arrive in any cycle, also back to back, and feedlines may come in
any order. A result that cannot be placed is dropped and counted (section
5.2 of the specification). A beat with a feedline number of
``NUM_FEEDLINES`` or more is dropped whole, each valid slot counted as
unexpected.

5 Registers
===========

5.1 Register map
----------------

The register map is given in the following table. An access completes in
one access phase with ``pready`` high. An access to an address not in the
table answers with ``pslverr`` and changes nothing, and so do the accesses
listed in section 5.2. Writes to read-only registers are ignored without
error. ``pstrb`` is ignored and every write is a full word.

====== ================ ===== ============ ======================================
Offset Name             Type  Reset        Fields
====== ================ ===== ============ ======================================
0x000  ID               RO    0x43530100   block identifier and version
0x004  PARAMS           RO    build        [7:0] ``D``, [14:8] feedlines, [19:16]
                                           round slots, [27:20] FIFO depth
                                           (a depth of 64 reads 64)
0x008  CTRL             W1    0            [0] run, [1] abort, and a write with
                                           both bits set is an abort alone; reads
                                           [0] running
0x00C  STATUS           RO    0            [0] running, [1] busy, [2]
                                           experiment open, [3] halted by a
                                           program error, [14:8] commands
                                           held by the queue (from the second
                                           cycle after their instruction), [22:16] FIFO X
                                           occupancy, [30:24] FIFO Z
                                           occupancy
0x010  ERRORS           W1C   0            sticky error bits (section 5.4)
0x014  IRQ_ENABLE       RW    0            [10:0] one enable per ERRORS bit
0x018  START_PC         RW    0            [9:0] first instruction of a run
0x01C  ROUND_TIMEOUT    RW    1000         [15:0] cycles from trigger
                                           acceptance to a round's deadline;
                                           0 and 1 act as 2
0x020  PC               RO    0            [9:0] address of the last
                                           executed instruction
0x024  EXPERIMENTS      RO    0            [15:0] experiments started since
                                           reset (number of the next START)
0x028  PROG_ERROR       RO    0            [9:0] address of the faulting
                                           instruction, [13:12] cause: 1
                                           illegal, 2 loop, 3 no final round
0x02C  TIME_LO          RO    TIME_RESET   current time, bits 31:0; the read
                                           latches bits 47:32 into TIME_HI
0x030  TIME_HI          RO    0            [15:0] time bits 47:32 latched by
                                           the last TIME_LO read
0x034  CNT_CLEAR        WO    0            [0] write 1 to clear every counter
                                           and PEAK_FIFO
0x040  CNT_COMMANDS     RO    0            commands accepted on ``m_cmd``
0x044  CNT_LATE         RO    0            commands accepted after their cycle
0x048  CNT_FEEDBACK     RO    0            conditional commands dropped,
                                           condition not yet known
0x04C  CNT_COND_FALSE   RO    0            conditional commands dropped,
                                           condition false
0x050  CNT_SLIP         RO    0            slip cycles
0x054  CNT_UNEXPECTED   RO    0            results dropped as unexpected
0x058  CNT_DUPLICATE    RO    0            results dropped as duplicate
0x05C  CNT_INCOMPLETE   RO    0            rounds formed with fill values
0x060  CNT_ROUNDS       RO    0            rounds written, one per round
                                           into both FIFOs
0x064  CNT_RESULTS      RO    0            results accepted on ``m_result``
0x068  CNT_ORDER        RO    0            segments out of order
0x06C  CNT_INVALID      RO    0            invalid segments, both types
0x070  PEAK_FIFO        RO    0            [6:0] largest FIFO X occupancy,
                                           [14:8] largest FIFO Z occupancy
0x074  CNT_OVERRUN      RO    0            summaries dropped on a full
                                           summary queue, both types
0x080  PROG_ADDR        RW    0            [9:0] program RAM address
0x084  PROG_WDATA_LO    RW    0            instruction bits 31:0 to write
0x088  PROG_WDATA_HI    RW    0            instruction bits 63:32; a write
                                           stores the word at PROG_ADDR and
                                           increments PROG_ADDR
0x08C  PROG_RDATA_LO    RO    0            bits 31:0 of the word at PROG_ADDR
0x090  PROG_RDATA_HI    RO    0            bits 63:32 of the word at PROG_ADDR
0x0A0  MAP_ADDR         RW    0            [6:0] feedline of the map window
0x0A4  MAP_WDATA0       RW    0            map entry bits 31:0 to write
0x0A8  MAP_WDATA1       RW    0            map entry bits 63:32 to write
0x0AC  MAP_WDATA2       RW    0            [23:0] map entry bits 87:64, and
                                           bits 31:24 are not kept and read
                                           zero; a write stores the entry at
                                           MAP_ADDR and increments MAP_ADDR
0x0B0  MAP_RDATA0       RO    0            bits 31:0 of the entry at MAP_ADDR
0x0B4  MAP_RDATA1       RO    0            bits 63:32
0x0B8  MAP_RDATA2       RO    0            [23:0] bits 87:64
0x100  SNAP_Z           RO    0            10 words at 0x100 to 0x124: frame
                                           of the last finished experiment of
                                           the Z-check decoder, word ``w``
                                           holds data qubits ``32w`` to
                                           ``32w + 31``; bits past data
                                           qubit D² - 1 read zero, and so
                                           do the words from ceil(D² / 32)
                                           on
0x128  SNAP_Z_EXP       RO    0            [15:0] its experiment number, [16]
                                           a snapshot has been taken
0x140  SNAP_X           RO    0            10 words at 0x140 to 0x164, as
                                           SNAP_Z for the X-check decoder
0x168  SNAP_X_EXP       RO    0            as SNAP_Z_EXP
====== ================ ===== ============ ======================================

A write of PROG_ADDR while the core is halted, or of MAP_ADDR while no
experiment is open, reads the word at the new address into PROG_RDATA or
MAP_RDATA, where it can be read from the second cycle after the write, so a
read in the next APB access sees it. The read registers keep the word last
read through a data write that increments the address, and through a write
of PROG_ADDR while the core runs or of MAP_ADDR while an experiment is open.
MAP_RDATA reads zero while MAP_ADDR is ``NUM_FEEDLINES`` or more. Counters
are 32 bits and wrap. A counter event in the same cycle as a write to
CNT_CLEAR is not counted, and the FIFO occupancy left by the transfers of
that cycle does not enter PEAK_FIFO. A counter, an ERRORS bit and ``irq``
follow their event within six cycles, so software and tests compare them
once the block is idle.

5.2 Refused accesses
--------------------

The accesses below answer with ``pslverr`` and change nothing.

================================== ===========================================
Access                             Refused while
================================== ===========================================
write of PROG_WDATA_HI             the core runs (STATUS running)
read of PROG_RDATA_LO or _HI       the core runs
write of MAP_WDATA2                an experiment is open (STATUS bit 2), or
                                   MAP_ADDR is ``NUM_FEEDLINES`` or more
read of MAP_RDATA0 to 2            an experiment is open
any access to an unmapped or
unaligned address                  always
================================== ===========================================

An experiment is open from the cycle its START executes to the cycle its
closing round is formed. CTRL run is ignored while the core runs or while
STATUS busy is set, which is the case from an abort or program error until
the closing round of the aborted experiment is formed.

5.3 Map entries
---------------

Each feedline has one map entry of eight 11-bit slot fields, with the same
layout at every ``D``. Slot ``i`` occupies bits ``11i + 10`` to ``11i``,
with the role in its top two bits and the index in the low nine. The roles
are listed in the following table.

==== ========== ============================================
Role Name       Index
==== ========== ============================================
0    unused     ignored
1    X ancilla  X stabilizer, 0 to (D² - 3) / 2
2    Z ancilla  Z stabilizer, 0 to (D² - 3) / 2
3    data       data qubit, 0 to D² - 1
==== ========== ============================================

The map RAM keeps the role and the low ceil(log2(D²)) bits of each index
(all nine at ``D = 17``, four at ``D = 3`` and five at ``D = 5``). Index
bits above those are dropped when the entry is written and read back as
zero in MAP_RDATA, while MAP_WDATA0 to 2 keep them as written. The kept
bits are the index that the collector uses, so software must write the
bits above as zero. A result whose kept index is past the last qubit of its
role is dropped as unexpected (Sequencer Specification, section 4.2).

The map RAM is not cleared by reset. A map entry must name each qubit at
most once, and every qubit that a readout expects must be mapped, or its
round completes only at the deadline.

5.4 Errors and interrupt
------------------------

The sticky error bits are listed below. Each bit is set by its event and
cleared by writing one to it. An event in the same cycle as the clearing
write leaves the bit set. The events of that cycle reach the register up to
four cycles later, so a cleared bit and ``irq`` fall up to four cycles after
the write. ``irq`` is high while any ERRORS bit is set together with its
IRQ_ENABLE bit.

=== ============== ===================================================
Bit Name           Set by
=== ============== ===================================================
0   LATE           a command accepted after its cycle
1   FEEDBACK       a conditional command dropped with its condition unknown
2   SLIP           a slip cycle
3   UNEXPECTED     a result dropped as unexpected
4   DUPLICATE      a result dropped as duplicate
5   INCOMPLETE     a round formed with fill values
6   ORDER          a segment out of order from either decoder
7   INVALID        an invalid segment from either decoder
8   PROGRAM        a program error
9   PROGRAM_IRQ    an IRQ instruction
10  OVERRUN        a summary dropped on a full summary queue, which only
                   a decoder that ends more experiments than were
                   started can cause (Sequencer Specification, section
                   7.2)
=== ============== ===================================================

6 Results
=========

One result is sent per started experiment, in experiment order, on
``m_result``.

====== ==========================================================
Bits   Field
====== ==========================================================
15:0   experiment number, from 0 after reset
16     corrected logical: raw logical XOR the flip parity of the
       decoder whose check type matches the basis
17     raw logical, zero in an aborted experiment
18     valid: no segment invalid and none out of order in either type
19     aborted
20     basis: 0 Z, 1 X
21     timing: a trigger of the experiment was late or its MEAS slipped
22     readout: a round of the experiment was formed with fill values
23     a Z-check segment was out of order
24     an X-check segment was out of order
25     a Z-check segment was invalid
26     an X-check segment was invalid
27     flip parity of the Z-check decoder over the experiment
28     flip parity of the X-check decoder over the experiment
31:29  zero
47:32  rounds sent to each decoder, the closing round included
63:48  zero
====== ==========================================================

7 Reset
=======

The block has one clock domain and one reset. While ``rst_n`` is low,
``m_cmd_tvalid``, ``s_meas_tready``, ``m_syn_x_tvalid``, ``m_syn_z_tvalid``,
``s_frame_x_tready``, ``s_frame_z_tready``, ``m_result_tvalid`` and
``s_apb_pready`` are low, and no transfer is taken on any port. Reset
returns every unit to idle and every register to its reset value, clears
the valid bit of every latest result and sets the time to ``TIME_RESET``.
Only the program RAM and the map RAM keep their contents. In the first cycle
after ``rst_n`` rises the time reads ``TIME_RESET``, ``s_meas_tready`` and both
``s_frame_*_tready`` are high, an APB access completes, and a result beat
taken in that cycle is checked against the (empty) slot table.

In the product the sequencer and both decoders share one reset, because a
decoder left in mid-experiment by a sequencer reset would join the old
experiment's rounds with the new one's.
