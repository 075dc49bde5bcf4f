================================================
Cunningham-QEC BP+OSD Decoder Specification
================================================

1 Design
========

``cq_bposd`` decodes one check type of a bivariate-bicycle memory in sliding
windows. Each window is decoded by normalized min-sum belief propagation
(BP) with integer messages. A window on which BP does not converge is handed
to ordered-statistics decoding of order zero (OSD-0), which solves the
window's detectors over a short list of likely error columns by Gauss-Jordan
elimination. The committed part of each window's correction becomes one
segment on ``m_frame``. The ports, beat formats and registers are given in
the Cunningham-QEC BP+OSD Interface Specification.

::

  s_syn ─► ingest ─► syndrome ring ─► window control ─► BP engine ─────────────► commit ─► m_frame
          (detectors,  (W + 2C rounds)   (carry, budget)  (check lanes,      │       (frame delta,
           protocol)                                       posterior RAM,    │        logicals, carry)
                                                           check-state RAM)  │           ▲
                                                                  │ not converged        │
                                                                  ▼                       │
                                                          OSD order ─► OSD eliminate ────┘
                                                          (bins, row map) (Gauss-Jordan array)
  s_apb ─► registers (LLRs, iterations, scale, OSD enable, status, errors, counters) ─► irq

The units are listed in the following table.

================= ================== ==============================================
Unit              Module             Storage
================= ================== ==============================================
Ingest            ``cq_bp_ingest``   syndrome ring, ``W + 2C`` rounds, flops
Window control    ``cq_bp_window``   window registers, sampled settings
BP engine         ``cq_bp_engine``   posterior and check-state RAMs (1R1W
                                     macros), detectors and decisions in flops
OSD order         ``cq_osd_order``   row map and candidate list, flops
OSD eliminate     ``cq_osd_elim``    ``R_MAX x (K_MAX + 1)`` array, flops
Commit            ``cq_bp_commit``   carry, one segment's output beats
Registers         ``cq_bp_regs``     flops
================= ================== ==============================================

Windows are decoded one at a time and in order, so segments leave in order
without a reorder buffer. The block has one clock (``clk``, 400 MHz, 400
cycles per round) and one synchronous active-low reset (``rst_n``).

2 Code
======

2.1 Parameters
--------------

The code is chosen at elaboration by ``CODE``. Both codes use the group
``Z_l x Z_m`` and the polynomials ``A = x^3 + y + y^2`` and
``B = y^3 + x + x^2``. The sizes of each build are given in the following
table. ``W``, ``C``, ``K_MAX``, ``R_MAX`` and ``E_MAX`` are top parameters
whose defaults follow ``CODE``, and the proofs override them.

=================================== ================ ================
Quantity                            ``CODE = 0``     ``CODE = 1``
=================================== ================ ================
code                                [[144,12,12]]    [[72,12,6]]
``l``, ``m``                        12, 6            6, 6
checks per round ``M = l*m``        72               36
data qubits ``N = 2*l*m``           144              72
variables per round ``V = N + M``   216              108
window rounds ``W``                 12               6
committed rounds ``C``              6                3
ring rounds ``W + 2C``              24               12
candidates ``K_MAX``                128              64
array rows ``R_MAX``                256              128
examined variables ``E_MAX``        256              128
iteration limit maximum ``I_MAX``   34               63
frame words ``F = ceil(N/32)``      5                3
logical operators                   12               12
=================================== ================ ================

``CHECK_TYPE`` selects the decoded checks: 0 for Z checks, 1 for X checks.

2.2 Wiring
----------

Check ``c`` and data qubit index ``r < M`` are written as a group element
``(i, j)`` with ``c = i*m + j``. A monomial ``x^a y^b`` moves ``(i, j)`` to
``(i + a mod l, j + b mod m)``. Data qubits ``0 .. M-1`` form the left block
and ``M .. N-1`` the right block. The monomials are numbered in the order
written above: ``A0 = x^3``, ``A1 = y``, ``A2 = y^2``, ``B0 = y^3``,
``B1 = x``, ``B2 = x^2``.

Each check has six data edges, numbered 0 to 5, given in the following table.

=============== ======================================= =======================================
Edge ``e``      X checks (``H_X = [A | B]``)            Z checks (``H_Z = [B^T | A^T]``)
=============== ======================================= =======================================
0, 1, 2         left qubit ``c + A_e``                  left qubit ``c - B_e``
3, 4, 5         right qubit ``M + (c + B_(e-3))``       right qubit ``M + (c - A_(e-3))``
=============== ======================================= =======================================

Here ``c + x^a y^b`` is the group element ``(i + a, j + b)`` and
``c - x^a y^b`` is ``(i - a, j - b)``, both modulo ``(l, m)``. Every data
qubit is on exactly three checks of each type. The ``t``-th check of data
qubit ``q`` (``t`` = 0, 1, 2) is the check whose edge ``3*(q >= M) + t`` is
``q``. The wiring is fixed at elaboration and is given once, as functions, in
``rtl/cq_bp_code.vh``.

2.3 Logical operators
---------------------

The 12 logical operators of the measured basis are rows of a constant table,
``rtl/cq_bp_logicals.vh``, written by ``rtl/gen_bp_logicals.py`` from the
code parameters. For Z checks the rows are a basis of ``ker(H_X)`` modulo the
row space of ``H_Z``, and for X checks a basis of ``ker(H_Z)`` modulo the row
space of ``H_X``. The generator takes the null-space basis of the other
type's check matrix in reduced row-echelon order (one vector per free column,
free columns ascending) and keeps, in that order, each vector that is
independent of the decoded type's row space and of the vectors already kept.
The logical flip ``i`` of a segment is the parity of its frame delta over row
``i``.

3 Detectors and windows
=======================

3.1 Detectors and variables
---------------------------

Rounds of an experiment are numbered ``t = 0 .. T``. Round ``T`` is the
final round and is taken as a perfect data readout. The detector of check
``c`` in round ``t`` is ``d(t, c) = s(t, c) xor s(t - 1, c)`` with
``s(-1, c) = 0``.

The error variables are a data error ``e(t, q)`` for every round and data
qubit, which flips the detectors ``d(t, c)`` of the three checks ``c`` of
``q``, and a measurement error ``m(t, c)`` for ``t < T``, which flips
``d(t, c)`` and ``d(t + 1, c)``.

3.2 Windows
-----------

Window ``k`` of an experiment covers rounds ``kC .. min(kC + W - 1, T)``.
The first window with ``kC + W - 1 >= T`` is the final window of the
experiment. No later window is formed. An experiment of at most ``W`` rounds
is one final window. A window holds ``R`` rounds, ``R = W`` except in the
final window, where ``R = T - kC + 1``. Local round ``u = t - kC`` runs from 0
to ``R - 1``.

The variables of a window are ``e(u, q)`` for every ``u < R`` and ``m(u, c)``
for every ``u < R`` except ``u = R - 1`` of the final window. The measurement
variable of the last round of a window that is not final has only its one
detector inside the window. The measurement variable of round ``kC - 1``
is not in the window.

Window variables are numbered ``v = u*V + j``, with ``j < N`` for
``e(u, j)`` and ``j = N + c`` for ``m(u, c)``. Window detectors are numbered
``u*M + c``.

3.3 Carry and commit region
---------------------------

The detector values of window ``k`` are ``delta(u, c) = d(kC + u, c)``,
except that ``delta(0, c)`` is XORed with the carry ``carry(c)`` when
``k > 0``. The carry is the committed measurement correction
``m(kC - 1, c)`` of window ``k - 1``. It is zero for the first window of
every experiment. Data corrections carry nothing, because a data error flips
detectors of one round only.

A window that is not final commits its rounds ``u < C``, and the final
window commits all ``R`` of its rounds. Bit ``q`` of the segment's frame
delta is the XOR of ``e(u, q)`` of the window's committed correction
(section 5.7) over the committed rounds, and measurement corrections do not
enter it. The same rounds are taken whether the committed correction is the
BP decisions or the OSD solution.

3.4 Window order
----------------

Window ``k`` starts when its last round has arrived and window ``k - 1`` has
been committed (section 6.6), so window starts, commits and segments follow
one order. A window starts in the cycle in which window control reads its
local round 0 from the ring. Segment ``k`` is the output of window ``k``.

4 Belief propagation
====================

4.1 Numbers
-----------

The settings below are sampled at the window's start and hold for the whole
window.

============== ========================================================== ==========
Setting        Meaning                                                    Width
============== ========================================================== ==========
``llr_data``   channel LLR of every data variable, 1 to 127               7 bits
``llr_meas``   channel LLR of every measurement variable, 1 to 127        7 bits
``limit``      iteration limit, 1 to ``I_MAX``                            6 bits
``scale``      0 to 4, giving ``k`` = 8, 7, 6, 5, 4 (scale ``k/8``)       3 bits
``osd``        OSD enable                                                 1 bit
============== ========================================================== ==========

A posterior ``P(v)`` is an 8-bit two's complement value held in
``-127 .. 127``. A message magnitude is 5 bits, ``0 .. 31``. The scaled
magnitude is ``S(a) = floor(k*a/8)``. ``clamp(x, lo, hi)`` saturates ``x``
to the range, and every sum is formed at full precision before it is
clamped.

4.2 Edges of a detector
-----------------------

Detector ``(u, c)`` has eight edge positions. Positions 0 to 5 are
``e(u, q)`` for the check's data edges 0 to 5 (section 2.2). Position 6 is
``m(u - 1, c)`` and exists for ``u > 0``. Position 7 is ``m(u, c)`` and
exists where that variable is in the window. An absent position enters the
check as the message ``q = +31``. Because every present magnitude is at most
31, an absent position changes no minimum that a present one uses.

4.3 Iteration
-------------

Iteration ``n = 1, 2, ..`` is a flooding step over every detector of the
window. It uses the posteriors ``Pold(v)`` and the check states of iteration
``n - 1``. At ``n = 1``, ``Pold(v)`` is the channel LLR of ``v`` and every
old message is zero.

For detector ``(u, c)``, with ``v_p`` the variable at position ``p``:

1. Old message ``r_old(p)``: zero at ``n = 1``, else rebuilt from the stored
   state by rule 5.
2. Variable message ``q_p = clamp(Pold(v_p) - r_old(p), -31, 31)`` for a
   present position and ``+31`` for an absent one. Its sign bit is
   ``g_p = (q_p < 0)`` and its magnitude ``a_p = |q_p|``.
3. ``min1`` is the smallest ``a_p``. ``idx`` is the lowest position whose
   magnitude equals ``min1``. ``min2`` is the smallest ``a_p`` over
   ``p != idx``. The parity is
   ``pi = delta(u, c) xor g_0 xor .. xor g_7``.
4. New message ``r_new(p) = (pi xor g_p ? -1 : +1) * S(p == idx ? min2 : min1)``.
5. The stored state is ``(g_0 .. g_7, min1, min2, idx)``, 21 bits. The next
   iteration rebuilds ``r_old(p)`` from it by rule 4 with the same
   ``delta`` and ``k``.

The new posterior of each variable is
``P(v) = clamp(lambda(v) + sum of r_new over its edges, -127, 127)``, where
``lambda`` is ``llr_data`` or ``llr_meas``. A data variable has three edges,
all in its own round. A measurement variable ``m(u, c)`` has the position-7
edge of detector ``(u, c)`` and, for ``u < R - 1``, the position-6 edge of
detector ``(u + 1, c)``.

4.4 Decisions and convergence
-----------------------------

The decision of a variable is ``x(v) = (P(v) < 0)``. After iteration ``n``,
the window is converged if, for every detector, the XOR of ``x`` over its
present positions equals ``delta``. The first converged iteration ends BP
with ``converged = 1`` and ``iterations = n``. If iteration ``limit`` is not
converged, BP ends with ``converged = 0`` and ``iterations = limit``. The
posteriors and decisions of the last iteration run are kept for OSD and
commit. A window without defects converges at iteration 1.

5 Ordered-statistics fallback
=============================

5.1 When OSD runs
-----------------

OSD runs when BP ends unconverged and ``osd`` is set. It uses the last
iteration's posteriors as reliabilities.

5.2 Bins
--------

Each window variable is placed in one of 16 bins by its posterior, so that
likely errors come first: bin ``b = clamp(floor((P + 64) / 8), 0, 15)``.
Bin 0 holds ``P <= -57``, bin ``b`` from 1 to 14 holds
``8b - 64 <= P <= 8b - 57``, and bin 15 holds ``P >= 56``. The bins are
uniform over the range where posteriors settle at the default LLRs, so a
variable next to an unexplained defect (a posterior a little below the quiet
values of about 44 for measurement and 57 for data variables) comes before
quiet variables.

5.3 Candidates and row map
--------------------------

Variables are examined in ascending order of ``(bin, v)``. Only window
variables (section 3.2) are examined. An examined variable's detectors are
its three checks of round ``u`` for ``e(u, q)``, and ``(u, c)`` and, for
``u < R - 1``, ``(u + 1, c)`` for ``m(u, c)``, taken in ascending detector
number.

The row map gives each detector at most one array row. A detector that has no
row yet is new. If the rows in use plus the variable's new detectors exceed
``R_MAX``, the variable is skipped. Otherwise it becomes candidate ``K``
(the count of candidates taken so far), its new detectors get the next free
rows in ascending detector order, each new row takes that detector's
``delta`` as its syndrome bit, and the candidate's column has a one in the
row of each of its detectors.

Examined variables count skipped ones. The scan stops after the variable
that makes the candidate count ``K_MAX`` or the examined count ``E_MAX``,
or when every variable has been examined. The stop reason is K when the
candidate count reached ``K_MAX``, else E when the examined count reached
``E_MAX``, else exhausted.

5.4 Coverage
------------

A detector with ``delta = 1`` and no row is an uncovered defect. If one
exists when the scan stops, OSD fails without elimination: with the K-limit
reason if the stop reason is K, else with the row-limit reason.

5.5 Elimination
---------------

The array holds one row per row in use and one column per candidate, in
candidate order, with the syndrome bit beside them. For each candidate
column ``k`` in ascending order, the lowest row that is not yet a pivot and
has a one in column ``k`` becomes the pivot of ``k``, and the pivot row is
XORed, syndrome bit included, into every other row that has a one in column
``k``. A column with no such row has no pivot. After the last column, OSD is
consistent if every row that is not a pivot has a zero syndrome bit, else it
fails with the inconsistent reason.

5.6 Solution
------------

A consistent OSD sets ``x(v) = 1`` for the variable of every pivot column
whose pivot row has syndrome bit 1, and ``x(v) = 0`` for every other
variable of the window. This correction satisfies every detector of the
window.

5.7 Outcomes
------------

The correction that a window commits and its invalid reasons follow the
table below.

=============================== =============================== ===============================
Outcome                         Committed correction            Reason bit
=============================== =============================== ===============================
BP converged                    BP decisions                    none
OSD consistent                  OSD solution                    none
OSD inconsistent                last BP decisions               inconsistent
OSD uncovered, stop K           last BP decisions               K limit
OSD uncovered, stop E or none   last BP decisions               row limit
BP unconverged, OSD off         last BP decisions               unconverged
=============================== =============================== ===============================

A segment with any reason bit is invalid. Its frame delta and logical flips
are zero, and its reason bits, BP fields and OSD flag are reported as run.
The carry of a window that is not final is still taken from its committed
correction, whether the segment is valid or not.

6 Timing and flow control
=========================

6.1 Syndrome ring
-----------------

Ingest XORs each accepted round with the previous raw round of the experiment
and writes the detectors into the next ring slot, with the round's final and
protocol flags. The ring holds ``W + 2C`` rounds. A round stays until the
window that last reads it has been committed: a window that is not final
frees its first ``C`` rounds and a final window frees all ``R`` of its rounds.
``s_syn_tready`` is high while the enable bit is set and the ring has a free
slot, counted at the start of the cycle. A window in progress holds at most
``W`` rounds, so ``2C`` rounds can arrive during it. The ring fills only while
``m_frame`` is held or while experiments shorter than four rounds arrive back
to back with OSD running in each.

6.2 Steps and cycle counts
--------------------------

A window runs the steps of the following table in order. Each bound is the
worst case from the first cycle of the step to the first cycle of the next,
with ``m_frame_tready`` high. The OSD steps run only in windows that run OSD.

============ ============================================================== =========================== ============
Step         Work                                                           Bound (cycles)              ``CODE = 0``
============ ============================================================== =========================== ============
load         read ``W`` ring slots (zero past ``R``), carry into round 0    ``W + 4``                   16
BP           ``limit`` iterations, each ``W`` rounds through the lanes      ``limit * (W + 8) + 1``     681
order        presence pass, then one examined variable per cycle            ``W + E_MAX + 16``          284
eliminate    two cycles per column over ``K_MAX`` columns, then the test    ``2*K_MAX + 8``             264
solution     one solution variable per cycle                                ``K_MAX + 8``               136
commit       frame delta, flips, carry and ``F + 1`` beats                  ``F + 9``                   14
============ ============================================================== =========================== ============

The BP bound holds one cycle for the hand-off from the engine's ``done`` to
the next step. The sum must not exceed 1,400 cycles at ``limit = I_MAX`` with OSD running
to ``E_MAX``. ``I_MAX`` is the largest limit that keeps it so, capped at 63:
``I_MAX = min(63, floor((1400 - fixed) / (W + 8)))`` where ``fixed`` is the
sum of the load, order, eliminate, solution and commit bounds and the one
hand-off cycle of the BP bound. For ``CODE = 0`` the fixed part is 715
cycles and ``I_MAX = 34``, for ``CODE = 1`` it is 381 and ``I_MAX = 63``.

6.3 Latency
-----------

A window's status beat is accepted at most 1,400 cycles after its start when
``m_frame_tready`` is high. Its last round can arrive one round after its
predecessor's last round, so the status beat of every window, final windows
included, leaves at most ``2 * 1400 - 400 = 2400`` cycles after the arrival
of the window's last round. At one round per 400 cycles, windows are
``C * 400`` cycles apart (2,400 at ``CODE = 0``), so a backlog after an
``m_frame`` stall drains by about 1,000 cycles per window. At ``CODE = 1``
windows are 1,200 cycles apart, less than the 1,400-cycle bound, so the
2,400-cycle figure holds there only while windows average at most 1,200
cycles. The stream and latency targets are set for ``CODE = 0``.

6.4 Settings
------------

The LLRs, iteration limit, scale and OSD enable are sampled in the cycle in
which the window starts, so a register write takes effect at the next
window. Clearing the enable bit holds ``s_syn_tready`` low from the next
cycle on. Windows whose rounds have arrived are still decoded and committed.

6.5 Protocol errors
-------------------

A beat with ``s_syn_tuser`` or ``s_syn_tlast`` set is the final round ``T``.
A beat with exactly one of them set still ends the experiment and is decoded
as its final round, sets the sticky protocol error, and marks the
experiment's last segment invalid with the protocol reason, in addition to
any decode reason.

6.6 Commit and output
---------------------

A window is committed when its frame, flips and carry are formed and its beats
are loaded into the commit unit's output buffer. The next window can start
then, so its decoding overlaps the output of the previous segment. A window's
commit step waits until the output buffer is empty, that is until the
previous segment's status beat has been accepted. A held ``m_frame``
therefore stops commits, then window starts, then the ring, and finally
``s_syn_tready``. Nothing is dropped.

6.7 Reset
---------

Reset clears the ring, the window state, the carry, the engine and the
output buffer, and returns the registers to their reset values. The first
round accepted after reset is round 0 of a new experiment. RAM contents are
not cleared, because iteration 1 reads neither RAM.

7 Unit interfaces
=================

7.1 Shared definitions
----------------------

``rtl/cq_bp_defs.vh`` (macros, included at the top of a file) gives the code
sizes, the parameter defaults, the field widths and ``I_MAX``.
``rtl/cq_bp_code.vh`` (included in a module body that declares ``CODE`` and
``CHECK_TYPE``) gives the wiring functions, the status-beat fields, the
reason bits and the OSD stop reasons. Every unit takes ``CODE`` and the
window parameters it needs, and none derives a size of its own. Widths below
use ``M``, ``N``, ``V``, ``W``, ``F`` and:

========== ==================================== ================
Name       Value                                ``CODE = 0``
========== ==================================== ================
``RW``     ``$clog2(W)``                        4
``RNW``    ``$clog2(W + 1)``                    4
``VW``     ``$clog2(W * V)``                    12
``DW``     ``$clog2(W * M)``                    10
``KW``     ``$clog2(K_MAX)``                    7
``ROWW``   ``$clog2(R_MAX)``                    8
``CNTW``   ``$clog2(W + 2C + 1)``               5
========== ==================================== ================

Pulses are one cycle long. Vectors of window variables and detectors are
indexed by variable and detector number (section 3.2).

7.2 Ingest to window control
----------------------------

The ring read is combinational from flops. Slot ``u`` is the ``u``-th round
after the oldest round not yet freed.

==================== ===== ========== ===================================================
Signal               Dir   Width      Meaning
==================== ===== ========== ===================================================
``ring_count``       out   CNTW       rounds held, 0 to ``W + 2C``
``ring_final``       out   W          bit ``u``: slot ``u`` is held and is a final round
``rd_en``            in    1          read slot ``rd_index``
``rd_index``         in    RW         slot, below ``ring_count``
``rd_det``           out   M          detectors of the slot
``rd_protocol``      out   1          the slot's closing beat had ``tuser != tlast``
``free_valid``       in    1          free the oldest ``free_count`` rounds
``free_count``       in    RNW        1 to ``W``
``ev_round``         out   1          a round was accepted on ``s_syn``
``ev_protocol``      out   1          a closing beat with ``tuser != tlast`` was accepted
==================== ===== ========== ===================================================

7.3 Window control to engine
----------------------------

The window control holds the sampled settings and drives them steadily from
the start of the window to its commit.

==================== ===== ========== ===================================================
Signal               Dir   Width      Meaning
==================== ===== ========== ===================================================
``det_we``           in    1          write one round of window detectors
``det_round``        in    RW         local round
``det_bits``         in    M          detector values, carry applied
``start``            in    1          start BP after the load
``rounds``           in    RNW        ``R``
``final_window``     in    1          final window
``llr_data``         in    7          channel LLR, data
``llr_meas``         in    7          channel LLR, measurement
``limit``            in    6          iteration limit
``scale``            in    3          scale setting
``busy``             out   1          BP running
``done``             out   1          BP ended
``converged``        out   1          valid from ``done`` to the next ``start``
``iterations``       out   6          valid from ``done`` to the next ``start``
``decisions``        out   W*V        ``x(v)``, zero for non-window variables,
                                      held from ``done`` to the next ``start``
``detectors``        out   W*M        ``delta``
``post_rd_en``       in    1          OSD read of a posterior word, only while idle
``post_rd_round``    in    RW         local round
``post_rd_data``     out   8*V        posteriors of the round, variable ``j`` in bits
                                      ``8j+7 .. 8j``, one cycle after ``post_rd_en``
==================== ===== ========== ===================================================

7.4 Order to eliminate and commit
---------------------------------

The order unit drives one candidate per cycle into the array and owns the
candidate list.

==================== ===== ========== ===================================================
Signal               Dir   Width      Meaning
==================== ===== ========== ===================================================
``start``            in    1          start a scan, clears the row map
``rounds``           in    RNW        ``R``
``final_window``     in    1          final window
``fill_valid``       out   1          one candidate taken
``fill_row``         out   3*ROWW     rows of its up to three detectors, entry 0 low
``fill_row_valid``   out   3          entry holds a detector
``fill_row_new``     out   3          the row is new
``fill_row_syn``     out   3          ``delta`` of a new row
``done``             out   1          scan stopped
``uncovered``        out   1          a defect has no row, valid with ``done``
``stop_reason``      out   2          0 exhausted, 1 K, 2 E, valid with ``done``
``candidates``       out   KW+1       candidates taken
``rows_used``        out   ROWW+1     rows in use
``examined``         out   KW+2       examined variables
``cand_index``       in    KW         candidate number
``cand_var``         out   VW         its variable, combinational
==================== ===== ========== ===================================================

The eliminate unit has ``clear`` (empties the array, pulsed with the
order's ``start``), the fill signals above, ``start`` and ``candidates``,
then ``done`` and ``consistent``, and a solution stream:

==================== ===== ========== ===================================================
Signal               Dir   Width      Meaning
==================== ===== ========== ===================================================
``sol_start``        in    1          emit the solution of a consistent array
``sol_valid``        out   1          one solution column
``sol_column``       out   KW         its candidate number, into the order's
                                      ``cand_index``
``sol_done``         out   1          stream ended, alone or with the last column
==================== ===== ========== ===================================================

7.5 Window control to commit
----------------------------

==================== ===== ========== ===================================================
Signal               Dir   Width      Meaning
==================== ===== ========== ===================================================
``ready``            out   1          output buffer empty and commit idle
``start``            in    1          commit this window
``source``           in    1          0 engine decisions, 1 OSD solution stream
``rounds``           in    RNW        ``R``
``final_window``     in    1          final window
``reasons``          in    5          invalid reason bits
``converged``        in    1          status field
``osd_ran``          in    1          status field
``iterations``       in    6          status field
``segment``          in    5          segment index in the experiment, modulo 32
``decisions``        in    W*V        from the engine
``sol_valid``        in    1          from the eliminate unit
``sol_var``          in    VW         the order's ``cand_var``
``sol_done``         in    1          from the eliminate unit
``done``             out   1          committed, carry updated
``carry``            out   M          carry for the next window's round 0,
                                      zero after a final window
``busy``             out   1          beats waiting
==================== ===== ========== ===================================================

With source 1 the commit unit folds the solution stream as it arrives, so
``start`` can come before, during or after the stream, and the commit waits
for ``sol_done``. The engine's ``decisions`` stay unchanged from the
commit's ``start`` to its ``done``, because the next window cannot start
before then.

At the acceptance of each status beat the commit unit pulses ``ev_segment``
with ``ev_valid``, ``ev_converged``, ``ev_osd_ran``, ``ev_reasons`` and
``ev_iterations`` of that segment, for the registers.

7.6 Registers
-------------

The register unit drives ``cfg_enable``, ``cfg_osd_enable``,
``cfg_llr_data``, ``cfg_llr_meas``, ``cfg_limit`` and ``cfg_scale``, and
takes ``ev_round`` and ``ev_protocol`` from ingest, the segment events from
commit, and ``busy``, ``osd_busy`` and ``ring_count`` for STATUS. Every
event is registered at the unit's input before it is counted or sets an
error bit.

8 Errors
========

The error cases are listed in the following table.

========================== =============================================== ===========================
Case                       Effect                                          Report
========================== =============================================== ===========================
closing beat, one flag     experiment ends, last segment invalid           ERRORS protocol, reason
BP unconverged, OSD off    last BP decisions committed, segment invalid    ERRORS decode, reason
OSD inconsistent           last BP decisions committed, segment invalid    ERRORS decode, reason,
                                                                           counter
OSD uncovered defect       last BP decisions committed, segment invalid    ERRORS decode, reason,
                                                                           counter
APB error                  access has no effect                            ``pslverr``
========================== =============================================== ===========================

No case drops a round or a segment. The ring and the candidate list have no
overflow state, because ``s_syn_tready`` and the limits of section 5 bound
them.
