==========================================
Cunningham-QEC Test Plan
==========================================

1 Verification approach
=======================

Every frame word of ``cq_decoder`` is compared bit for bit with the C++
reference model, which decodes the same accepted rounds with the rules of
the Decoder Specification. The top-level testbench drives the ports of the
Interface Specification only, checks the residual syndrome of every
experiment and reads the registers over APB. The engine-slice testbench
drives one ``cq_cluster_engine`` with windows cut by the model and checks
each result, each pair of artificial vectors and the cycles spent per
window. The bound SystemVerilog checkers carry the assertions of every
unit, and they run in every build.

Cover points are cover properties in the bound checkers
``dv/checkers/cq_cover_*.sv``. They observe only the top-level ports and the
unit ports of the Decoder Specification, section 7. The ``d5z``, ``d5x``,
``d17z`` and ``d5z-m32`` builds of ``make test`` carry Verilator's line and
user coverage. ``make coverage`` merges the data of their runs of the
top-level tests of the default and smoke groups in ``d5z``, ``d5x`` and
``d17z`` and of the test ``seam_overflow`` in ``d5z-m32`` (``COVERAGE_RUNS``
of ``dv/Makefile``), counts the hits of each point by name from the
merged coverage data, and fails if a point named in this plan is missing
from the data, or is not hit and has no reason in
``dv/coverage/cover_reasons.tsv``. The same run measures the sequencer
(section 4.5), whose points are named ``c_seq_*``, and the BP+OSD decoder
(section 5.6), whose points are named ``c_bp_*``, and counts each apart.

The test builds are listed in the following table. A run is named
``KIND_BUILD_TEST`` in the testbench makefile, and ``all`` runs every test
of the default list.

=========== ===== ========== ======= ============ ===================================
Build       ``D`` Check type Engines Defect limit Use
=========== ===== ========== ======= ============ ===================================
``d17z``    17    Z          4       1,024        product, every named test
``d17x``    17    X          4       1,024        check type X
``d5z``     5     Z          4       1,024        all tests, quick
``d5x``     5     X          4       1,024        all tests, quick
``d5z-m32`` 5     Z          4       32           defect limit reachable at ``D = 5``
``d5z-e1``  5     Z          1       1,024        one engine
``d5z-r16`` 5     Z          4       1,024        sixteen ring slots
=========== ===== ========== ======= ============ ===================================

2 Features and tests
====================

2.1 Windows and stitching
-------------------------

Each window kind of the Decoder Specification, section 3, is dispatched and
committed bit-exact, and the artificial defects of an A window reach the
seams on both of its sides. The tests and cover points are given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Feature
     - Tests
     - Cover points
   * - First, middle and last A windows
     - ``lengths``, ``final_round_positions``, ``random_paced``,
       ``random_b2b``; engine ``stream`` and ``random``
     - ``c_window_a_first``, ``c_window_a_middle``, ``c_window_a_last``,
       ``c_window_a_whole_experiment``
   * - Middle and last B windows
     - ``final_seams``, ``short_after_long``, ``lengths``; engine ``seams``
     - ``c_window_b_middle``, ``c_window_b_last``
   * - One-round seam
     - ``final_seams``, ``lengths``, case ``final_one_round_seam``; engine
       ``seams``
     - ``c_window_b_one_round``
   * - Experiment shorter than one segment
     - ``lengths``, ``seq_wrap``, ``final_round_positions``
     - ``c_window_shorter_than_segment``, ``c_single_round_experiment``
   * - Artificial defects on both sides of a seam
     - ``core_edge_chain``, ``random_b2b``; engine ``seams``
     - ``c_art_below``, ``c_art_above``, ``c_art_both_sides_of_seam``
   * - Chain crossing the core edge at the last core round
     - ``core_edge_chain``, case ``core_last_round_meas``,
       ``core_edge_time_chain``
     - ``c_art_above``
   * - Cluster on both a time edge and a spatial boundary
     - ``corner_cluster``, case ``window_edge_boundary``
     - ``c_node_on_time_and_space_boundary``, ``c_root_on_time_boundary``,
       ``c_root_on_space_boundary``
   * - Boundary cluster whose own root starts its tree at the lowest
       boundary edge, on the root's node or on a node taken in
     - engine ``boundary_roots``
     - none

The engine test ``boundary_roots`` decodes clusters whose first defect is
its own root and that touch a spatial or a time boundary, at the root's own
node or at a node the cluster took in. It also places such a defect after a
larger cluster of the same window, and builds a three-defect cluster whose
root is its first defect. Every window is compared with the model. The
model must emit exactly one boundary edge per window, and for a cluster of
one defect that edge must lie on the intended boundary and node.

2.2 Defect limits and invalid segments
--------------------------------------

A window over the defect limit and a segment bank over it are marked
invalid, and the reasons spread to the neighbouring seams of the same
experiment only. The tests and cover points are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Feature
     - Tests
     - Cover points
   * - 1,024 defects in an A window and in a B window
     - ``defect_limit`` (``d17z``, ``d5z-m32``); engine ``limits``
     - ``c_a_at_defect_limit``, ``c_b_at_defect_limit``, ``c_bank_at_limit``
   * - One defect more than the limit
     - ``defect_limit``, ``overflow``, ``overflow_boundary``,
       ``seam_overflow`` (``d5z-m32``); engine ``limits``
     - ``c_a_one_past_defect_limit``, ``c_b_one_past_defect_limit``,
       ``c_window_overflow``
   * - Bank overflow
     - ``overflow``, ``registers``
     - ``c_bank_overflow``, ``c_reason_bank``
   * - Neighbour reason
     - ``overflow``, ``overflow_boundary``, ``registers``
     - ``c_reason_neighbour``, ``c_neighbour_committed``, ``c_art_invalid``
   * - Invalid reasons at an experiment boundary
     - ``overflow_boundary``, ``protocol``, ``mixed``
     - ``c_invalid_last_then_valid_first``,
       ``c_valid_last_then_invalid_first``
   * - Internal error
     - none, the reason cannot be caused from the ports
     - ``c_internal_error``

A B window is decoded only when its seam bank holds at most
``MAX_DEFECTS`` detectors and A_k and A_(k+1) are valid, so it passes the
limit only through their artificial defects on clear seam nodes. The test ``seam_overflow`` runs the
case ``seam_overflow_d5``, written by the case search of the model
(``make -C dv/model model-case-search``) for a limit of 32. Seam 0 holds 31
detectors, A_0 and A_1 hold 32 defects each and stay valid, and each hands
over one artificial defect on a clear node, so B_0 loads 33 defects. The
seam must commit invalid with the overflow reason alone, both cores valid,
and every frame bit-exact with the model.

2.3 Syndrome input and protocol errors
--------------------------------------

A closing beat with ``tuser`` and ``tlast`` unequal ends the experiment and
makes its last A window invalid with the protocol reason. The tests and
cover points are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Feature
     - Tests
     - Cover points
   * - ``tlast`` without ``tuser``
     - ``protocol``, ``mixed``, ``registers``
     - ``c_protocol_tlast_only``, ``c_close_protocol``
   * - ``tuser`` without ``tlast``
     - ``protocol``, ``mixed``
     - ``c_protocol_tuser_only``, ``c_reason_protocol``
   * - Enable cleared in an experiment
     - ``enable_toggle``, ``mixed``
     - ``c_enable_clear_mid_experiment``

2.4 Flow control and output
---------------------------

Backpressure from ``m_frame`` reaches ``s_syn_tready`` through the ring
without loss. The tests and cover points are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Feature
     - Tests
     - Cover points
   * - Ring full with ``s_syn_tready`` low
     - ``output_stall``, ``ring_status``, ``overflow_boundary``
     - ``c_ring_full``, ``c_ring_full_syn_stalled``
   * - Output stalled on each of the 11 beats of a segment
     - ``random_b2b``, ``mixed``, ``smoke``
     - ``c_frame_stall_beat[0..10]``
   * - All engines busy with a window waiting
     - ``out_of_order``, ``random_b2b``, ``final_seams_after_reset``
     - ``c_engines_busy_window_waiting``, ``c_two_windows_waiting``
   * - Out-of-order finish
     - ``out_of_order``, which counts the finishing order reported by the
       engine checker on the result ports
     - ``c_engine_finished_out_of_order``

2.5 Reset
---------

While ``rst_n`` is low no port takes a transfer, and the beat offered in
the first cycle after reset is round 0 of a new experiment. The test
``reset_first_beat`` offers a beat and an APB access in every reset cycle,
holds ``m_frame_tready`` low across the reset, checks ``s_syn_tready``,
``m_frame_tvalid`` and ``s_apb_pready`` low from the first reset cycle on,
and checks that round 0 is accepted in the first cycle after reset and
decoded bit-exact. It resets once in a segment with a frame word waiting,
once while a peel runs and once when idle. The tests and cover points are
given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Feature
     - Tests
     - Cover points
   * - Beat offered during and right after reset
     - ``reset_first_beat``, ``reset_mid_traffic``,
       ``reset_apb_first_cycle``
     - ``c_beat_offered_in_reset``, ``c_beat_first_cycle_after_reset``
   * - Reset while each unit is busy
     - ``reset_first_beat``, ``reset_storm``, ``reset_mid_traffic``,
       ``reset_one_cycle``, ``final_seams_after_reset``
     - ``c_reset_mid_experiment``, ``c_reset_ingest_busy``,
       ``c_reset_store_busy``, ``c_reset_dispatcher_busy``,
       ``c_reset_engine_busy``, ``c_reset_peeler_busy``,
       ``c_reset_while_peeling``, ``c_reset_reorder_busy``,
       ``c_reset_frame_out_busy``, ``c_reset_apb_busy``

2.6 Registers and weights
-------------------------

Each experiment uses the weights of the cycle in which its round 0 is
taken, and the interrupt follows the ERRORS and IRQ_ENABLE bits. The tests
and cover points are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Feature
     - Tests
     - Cover points
   * - Weight write in mid-experiment
     - ``weight_write``
     - ``c_weight_write_mid_experiment``
   * - Interrupt set and cleared
     - ``protocol``, ``overflow``, ``registers``
     - ``c_irq_set``, ``c_irq_cleared``
   * - Weight-8 rule at equal weights (1,1), (2,2), (3,3) and (4,4)
     - ``make perf-low-weight``
     - none
   * - Unequal weights defeat every minimum-weight decoder
     - ``make -C dv/model model-weights`` (Decoder Specification, section 4.3)
     - none

2.7 Cycle budget
----------------

The engine-slice testbench times every decoded window. The engine part runs
from the descriptor handshake to the peeler's ``start``, and the peeler part
from ``start`` to ``done``, both seen on the peeler's ports by its bound
checker. Each part is compared with the budget of the Decoder Specification,
section 9, evaluated on the model's counts of the window (loaded defects,
growth rounds, frontier visits, newly full edges and cluster nodes). The
coefficients sit in one table of the testbench. Every engine test prints the
measured cycles against the budget, and the test ``budget`` (run
``engine_d17z_budget``) fails on any window over it.

3 Cover points not hit
======================

A cover point that no test can reach is listed with its reason in
``dv/coverage/cover_reasons.tsv``, and ``make coverage`` reports it as not
hit with that reason.

4 Sequencer
===========

4.1 Verification approach
-------------------------

The top-level testbench of ``cq_sequencer`` in ``dv/seq`` runs the RTL in
lockstep with the cycle-level model in ``dv/seq/model``, which is written
from the Sequencer Specification. Both see the same inputs in every cycle,
and every output port is compared in every cycle, with two exceptions set by
the Sequencer Interface Specification, section 5.1. A read of ERRORS, of a
counter or of PEAK_FIFO, and ``irq``, are compared only once the model has
held the value for six cycles, because the block may show an event up to six
cycles after it. The closing reads of every test, taken with the block idle,
compare every register, counter, ERRORS bit and snapshot word exactly.

The testbench and the model are built for three configurations, given in
the following table. The tests are written for any distance, so every build
runs the same list, except ``time_wrap``, which needs a time that starts
near the wrap, and ``small_fields``, which needs index and QID bits that
the build drops.

============ ===================================== ==============================
Build        Parameters                            Tests
============ ===================================== ==============================
``d17``      ``D = 17``                            every test but ``time_wrap``
                                                   and ``small_fields``
``d3``       ``D = 3`` (``SMALL_DS``)              every test but ``time_wrap``
``wrap``     ``D = 17``, ``TIME_RESET`` 6,000      every test but
             cycles before 2^48                    ``small_fields``
============ ===================================== ==============================

In the wrap build the time wraps 6,000 cycles after every reset, so every
test program crosses the wrap. The ``RTL_BUILDS`` variable of the makefile
names the builds that run on the RTL (all three by default), and the
others run against the model alone.

The agents are a readout fabric, two decoder stand-ins, an APB master and a
ready generator per output stream. The fabric answers each trigger after 200
to 800 cycles with the results of a noisy surface-code experiment, in
shuffled feedline order, and can leave out, repeat or add stale beats. Each
decoder stand-in decodes the rounds it receives with the decoder model and
returns segments of ceil(D^2/32) data words and a status word. A monitor
checks the stream rules on ``m_cmd``, ``m_syn_x``, ``m_syn_z`` and
``m_result``: a valid that waits for its ready stays high with its data. Beyond the model, the
testbench checks every round of an undisturbed experiment against the
injected noise, with round 0 of the type opposite the basis XORed out, and
checks the raw and corrected logical of each valid result against a decode
of the injected error. The bound checkers in ``dv/seq/checkers`` run in
every build.

The make targets of the testbench are listed in the following table. Each
run ends with the line ``N passed, N failed`` and exits non-zero on a
failure.

==================================== =========================================
Target                               Runs
==================================== =========================================
``make -C dv/seq test``              every test once at its own seed in
                                     every build, or ``TEST=name SEED=n``
                                     in the builds that run it
``make -C dv/seq test-seeds``        every test at each seed of ``SEEDS``
                                     (default 1 to 5) in every build
``make -C dv/seq test-known``        the known failures of section 4.4 alone
``make -C dv/seq test-model``        the agents against the model alone,
                                     in every build
``make -C dv/seq test-sim``          the testbench built by the simulator
``make -C dv/seq/model model-test``  directed programs against the model
                                     alone
==================================== =========================================

The RTL builds are placed at ``build/seq/rtl/Vcq_sequencer`` (``d17``),
``build/seq/rtl_d3`` and ``build/seq/rtl_wrap``, and the model-only builds
at ``build/seq/model_NAME``. Verilator runs
from the repository root, so a copy of ``rtl/`` builds with
``ROOT=<copy> BUILD=<copy>/dv``, and its binary is placed at
``<copy>/dv/rtl/Vcq_sequencer``. The option ``+keep_going=N`` reports up to
``N`` further mismatches before a test stops, and ``+trace`` prints the
model's events.

4.2 Tests
---------

The tests and what each one drives and checks are given in the following
table. Unless stated otherwise, a test uses the standard feedline map,
ROUND_TIMEOUT 1000, every IRQ_ENABLE bit set and a period of 400 cycles per
round, and checks every port against the model.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Drives
     - Checks
   * - ``nop``
     - NOPs around and inside an experiment, one with every field set
     - fields ignored, result of the experiment
   * - ``start``
     - five experiments with leads 0, 1, 37, 1,500 and 65,535, both bases
       and modes, 0 to 2 syndrome rounds
     - PT from the lead, rounds and results
   * - ``play``
     - 41 plays with random fields and offsets, one outside an experiment
     - command words and release cycles
   * - ``cplay_true``, ``cplay_false``
     - CPLAYs on round-0 ancillas after their results, with the matching
       and the opposite polarity
     - four plays issued, or none and CNT_COND_FALSE counted
   * - ``cplay_unknown``
     - CPLAYs released before their results, then CPLAYs on QIDs 577, 600
       and 1,023 after the readout
     - no play issued, CNT_FEEDBACK counted
   * - ``meas``
     - MEAS with random offsets, targets, waveforms and parameters in three
       experiments
     - trigger words, tags and rounds
   * - ``wait``, ``retime``
     - WAIT of 0, 1, 123 and 5,000 cycles, RETIME ahead of and behind the
       queued commands
     - stamps and late counts
   * - ``loop_nested``
     - two nested loops and a loop of one iteration
     - round count and release cycles
   * - ``branch_always``
     - a BRANCH over an illegal word, and inside a loop
     - path taken, loop kept open
   * - ``branch_bit``
     - BRANCH on a round-0 ancilla, taken and not taken, back-references 0
       and 1
     - plays of each path
   * - ``branch_logical``
     - BRANCH on the logical of each type, whole experiment and one segment,
       both polarities, at ``p = q = 1%``
     - path against the model's frames
   * - ``branch_unknown``
     - BRANCH on QID 700, then an abort
     - the core waits, no play of either path
   * - ``end``, ``halt``
     - experiments of 0 to 2 syndrome rounds with a play after END, a HALT
       and a run from the next address
     - results, PC and STATUS
   * - ``irq``
     - an IRQ instruction with only IRQ_ENABLE bit 9 set, then its clear
     - ERRORS bit 9 and ``irq`` set and cleared
   * - ``counters``
     - a late command each round, CNT_CLEAR and an ERRORS clear in mid-run
       and again when idle, TIME_LO and TIME_HI
     - counts after each clear, PEAK_FIFO cleared
   * - ``clear_race``
     - CNT_CLEAR, then an ERRORS clear of LATE, from three cycles before to
       seven after a late command, one offset per round
     - CNT_LATE, ERRORS and ``irq`` against the event-cycle rules
   * - ``err_late``
     - two plays with one stamp, a late trigger and a held command port
     - CNT_LATE, ERRORS LATE, timing flag
   * - ``err_slip``
     - eight MEAS 20 cycles apart with a readout latency of 800
     - CNT_SLIP, slip cycles and the late triggers after them
   * - ``err_unexpected``
     - stale beats, a feedline past the last, an unused feedline, a data
       slot in a syndrome readout, a tag never issued, and ancilla indexes
       144 to 511 and data indexes 289 to 511 in an open slot
     - CNT_UNEXPECTED
   * - ``err_duplicate``
     - a repeated beat in every readout, ahead of its last beat
     - CNT_DUPLICATE
   * - ``err_incomplete``
     - one result left out of half the readouts, both modes
     - fill values, CNT_INCOMPLETE, readout flag
   * - ``timeout_floor``
     - ROUND_TIMEOUT 0 and 1
     - every round closed two cycles after its trigger and filled
   * - ``err_order``, ``err_invalid``
     - a segment index off by five, and invalid segments, in each type
     - CNT_ORDER, CNT_INVALID, order and invalid flags of the result
   * - ``summary_overrun``
     - five experiment ends back to back on both frame streams with no
       experiment started and a sixth that waits, then a reset and a
       three-round experiment
     - ``s_frame_*_tready`` low from the cycle after the fifth end and
       held low, the sixth end not taken, CNT_OVERRUN 2, ERRORS OVERRUN alone and ``irq``, the
       snapshot of the fifth end, no result; after the ERRORS write
       ``irq`` low; after the reset a normal result
   * - ``frame_words``
     - segments of six and of no data words, and one of twelve
     - short segments not flagged, the long one an order error, snapshots
   * - ``prog_errors``
     - the twelve faults of section 2.2 of the specification, each in its
       own run
     - PROG_ERROR cause, STATUS halt, ERRORS PROGRAM, the open experiment
       closed as aborted
   * - ``pslverr``
     - every refused access of the Interface Specification, section 5.2,
       idle, running, and halted with the final readout pending, 15
       unmapped and 11 unaligned addresses, a read-only write
     - ``pslverr`` of each access, RAM contents unchanged, window reads
   * - ``status_fields``
     - commands waiting for their stamps, a command held on the port,
       rounds held by stalled decoders
     - queue and FIFO fields of STATUS, PEAK_FIFO
   * - ``status_edges``
     - STATUS and MAP_RDATA0 read in every cycle across START, close and
       halt, and STATUS across an abort
     - running, busy, open and the map refusal in each cycle
   * - ``abort``
     - an abort at a random cycle of a 30-round experiment, a second run,
       an abort with nothing running
     - discarded commands and slots, closing round, aborted result
   * - ``noise_z_reset``, ``noise_z_noreset``, ``noise_x_reset``,
       ``noise_x_noreset``
     - two experiments of 51 and 22 rounds at ``p = q = 1%`` in each basis
       and ancilla mode
     - rounds against the noise, logicals, no late, slip or fill
   * - ``short_experiment``
     - experiments of five rounds and one round
     - rounds and results shorter than one segment
   * - ``back_to_back``
     - six experiments of 1 to 21 rounds with a lead of 20, random bases
       and modes, shuffled map
     - rounds, results and experiment order
   * - ``cmd_stall``, ``result_stall``
     - bursty ``m_cmd_tready`` and ``m_result_tready``
     - late counts, results held and in order
   * - ``syn_stall``
     - bursty and random ``m_syn_*_tready`` at two rounds per 400 cycles
     - rounds without loss
   * - ``credit_fifo``
     - the X-check decoder stalled until round 63's MEAS has waited for
       credit, then released 600 cycles before its stamp
     - queue and FIFO X fields during the stall, no slip, no late command
   * - ``cplay_reset``
     - after each of three syndrome readouts a CPLAY on every ancilla of
       that round, 864 in all
     - a play exactly where the ancilla read 1, no feedback drop, no late
       command
   * - ``tag_lap``
     - three experiments of 95 rounds, 288 tags, latency 200 to 500
     - tags reused, rounds and results
   * - ``reset_mid_experiment``
     - reset at a random cycle of a run, then a new program
     - reset outputs, RAMs kept, the next run
   * - ``reset_slots_held``
     - a reset of one cycle while three or more round slots wait on
       readouts 2,000 cycles late, then a new experiment
     - reset outputs in that cycle, no slot rule broken, the next run
   * - ``first_cycle``
     - a transfer on every input port and an APB access in the first cycle
       after reset
     - readies high, TIME_LO 0, beat checked against the empty slots
   * - ``sr01``
     - a slip and a held command port each longer than the timeout less
       the latency, latency 800
     - slip cycles above 200, no fill
   * - ``sr02``
     - 17 experiments of 16 rounds with CPLAYs and BRANCHes on results that
       come after their release, from reset and across a tag lap
     - 561 feedback drops, none false
   * - ``sr03``
     - ten short experiments, X-check frames held back three experiments,
       results held for 14,000 cycles
     - results in experiment order
   * - ``sr04``
     - five experiments with a lead of 5 while the core is 20,000 cycles
       ahead
     - no late command, no slip
   * - ``sr05``
     - both bases and modes at ``p = q = 1%``
     - round 0 of the type opposite the basis free of defects
   * - ``lat_cond``, ``lat_branch``, ``lat_round``, ``lat_result``
     - the latency targets of section 4.3
     - the figures against their targets
   * - ``small_fields``
     - in a small build, a map whose every index has the bit above those
       the map RAM keeps set, and CPLAYs on Z ancillas whose QID has the
       bit above those the core reads set
     - map read back without the bit, no result unexpected or missing,
       every CPLAY issued
   * - ``start_stall``
     - ten experiments of two rounds with ``m_result_tready`` low for
       30,000 cycles, then high
     - the ninth START waits (EXPERIMENTS 8, PC at the eighth END, no
       experiment open), ``s_frame_*_tready`` low exactly while four
       summaries of that type are held, no result taken while held, then
       all ten results in experiment order
   * - ``sq02``
     - an abort that takes effect in cycle B against the final trigger's
       cycle S, which the program has queued: B = S - 1, B = S, B = S with
       ``m_cmd_tready`` low for four cycles, B = S + 1 likewise
     - the final trigger discarded, accepted or sent late, the closing
       round repeating the last syndrome round when the final slot is
       discarded, the aborted flag and raw logical, the final readout's
       results counted unexpected
   * - ``sq05``
     - plays at cycles S and S + 1 with the abort taking effect at
       B = S - 1, S, S + 1, and at S and S + 2 with ``m_cmd_tready`` held
       low across B
     - the play presented in B stays until accepted with its data, every
       command not presented by B is discarded, ``m_cmd_tvalid`` low after
       the held play
   * - ``closing_room``
     - the X-check decoder stalled while experiment A fills FIFO X with 63
       rounds and is aborted, a run of experiment B, one round taken by
       the decoder, then B's abort while it waits for credit
     - FIFO X at 63, 64 and 64 rounds, B's START waiting until a round
       leaves (EXPERIMENTS 1, then 2), both results aborted with 64 and 1
       rounds, and every round delivered once the decoder takes them
   * - ``time_wrap``
     - in the wrap build: 80 plays at consecutive cycles from 40 before
       the wrap, one stamp twice, then a START whose ``now + lead`` is past
       the wrap and a four-round experiment with a CPLAY decided and one
       unknown in each round, TIME_LO and TIME_HI read on both sides; six
       MEAS at one stamp 300 cycles before
       the wrap with a latency of 800; four plays held by ``m_cmd_tready``
       across the wrap
     - every command released in the cycle of its stamp or counted late
       (one, then four), the START taking the later time, slip cycles on
       both sides of the wrap and the timing flag, TIME_LO and TIME_HI

4.3 Latency targets
-------------------

The latency targets of the Sequencer Specification, section 10, are
measured at the ports by the tests in the following table. Each figure is
the worst case over the test's trials, and is the same at the test's own
seed and at seeds 1 to 10 (``make -C dv/seq test`` and
``make -C dv/seq test-seeds SEEDS="1 2 3 4 5 6 7 8 9 10"``).

=================== =============================== ========== ==============
Target              Required                        Measured   Test
=================== =============================== ========== ==============
Conditional command beat at ``t`` conditions a      ``t + 6``  ``lat_cond``
                    command released at ``t + 8``
Branch on a result  taken path released by          ``t + 11`` ``lat_branch``
                    ``t + 16``
Round formation     both ``m_syn_*_tvalid`` by      ``t + 6``  ``lat_round``
                    ``t + 8``
Result              ``m_result_tvalid`` by          ``t + 4``  ``lat_result``
                    ``t + 16``
=================== =============================== ========== ==============

``lat_cond`` stamps 24 CPLAYs at swept distances from the beat of their
qubit, which goes first in its readout. The earliest one issued came at
``t + 6`` and the latest one dropped at ``t + 5``. ``lat_branch`` takes 8
branches, ``lat_round`` 22 rounds and ``lat_result`` 4 experiments.

4.4 Known failures
------------------

A test that fails for a shown fault of the RTL or of the specification
stays in the suite and is listed in ``dv/seq/known_failures.txt`` with its
reason. ``make -C dv/seq test`` reports it as known and does not fail on
it. No test is listed at present. ``clear_race`` left the list when the
counter and ERRORS clears were aligned with the event rules of the
Interface Specification, section 5.1 and 5.4, ``sq02`` when the
specification gave the rule for a trigger accepted after an abort, and
``closing_room`` when the START waited for room for its closing beat.

The simulator build (``make -C dv/seq test-sim``, ``d17`` only) gives the
same results at the tests' own seeds, 62 passed.

At seeds 1 to 10 (``make -C dv/seq test-seeds
SEEDS="1 2 3 4 5 6 7 8 9 10"``) all 1,880 runs of the three builds pass.
An earlier run of that target failed ``err_duplicate`` in the ``d3`` build
at seeds 1, 6 and 9. There a readout has two beats, and the repeated beat
came after the last one and met a closed slot, so it counted as
unexpected. The fabric now places the repeated beat ahead of the
readout's last beat.

4.5 Coverage
------------

``make coverage`` measures line and branch coverage of every
``rtl/cq_seq_*.v`` file and of ``rtl/cq_sequencer.v``, and the hits of the
cover points below, from the runs of two builds of ``make test`` that carry
Verilator's line and user coverage: this testbench at ``D = 17``, which
runs all of its tests in one process, and the system testbench
(``dv/system``), which runs the cases of its ``test`` target. The stream and
burst runs are left out, because they reached no line, branch or cover
point beyond these and take the longest. The ``d3`` and ``wrap`` builds
of this testbench are not measured. The sequencer's data is
merged apart from the decoder's, and the report gives each block's figures
in sections of their own. The target is 90% of lines and 90% of branches
(arms of an if, else or case). A line that no test can reach is listed in
``dv/coverage/exclusions.tsv`` with its reason, and a cover point that no
test reaches is listed in ``dv/coverage/cover_reasons.tsv``. The report
fails if a figure is under the target, a section is missing, a test run
fails other than as a listed known failure, or a cover point of the plan is
neither hit nor given a reason.

The cover points are cover properties in ``dv/seq/checkers/cq_seq_cover.sv``,
bound to ``cq_seq_core``, ``cq_seq_timed_queue`` and ``cq_sequencer``. Those
of the core and the queue observe the execute stage, the release logic and
the credit counts, and the rest observe the unit interfaces of the
specification, section 9, and the ports. They are listed in the following
table with the tests and system cases that hit them.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Feature
     - Tests
     - Cover points
   * - Every opcode executed, loops at both levels, both ENDLOOP outcomes
     - ``nop``, ``loop_nested``, ``irq``, ``retime``, ``back_to_back``
     - ``c_seq_op_nop``, ``c_seq_op_start``, ``c_seq_op_play``,
       ``c_seq_op_cplay``, ``c_seq_op_meas_syndrome``,
       ``c_seq_op_meas_final``, ``c_seq_op_wait``, ``c_seq_op_retime``,
       ``c_seq_op_loop_outer``, ``c_seq_op_loop_inner``,
       ``c_seq_op_endloop_back``, ``c_seq_op_endloop_exit``,
       ``c_seq_op_end``, ``c_seq_op_irq``, ``c_seq_op_halt``
   * - Each branch condition, taken, not taken and waiting, the logical
       of each type over a prefix and the whole experiment
     - ``branch_always``, ``branch_bit``, ``branch_logical``,
       ``branch_unknown``, ``sr02``; system ``feed_forward``
     - ``c_seq_branch_always``, ``c_seq_branch_bit_taken``,
       ``c_seq_branch_bit_not_taken``, ``c_seq_branch_bit_wait``,
       ``c_seq_branch_logical_taken``,
       ``c_seq_branch_logical_not_taken``, ``c_seq_branch_logical_wait``,
       ``c_seq_branch_logical_z``, ``c_seq_branch_logical_x``,
       ``c_seq_branch_logical_whole``, ``c_seq_branch_logical_prefix``
   * - Conditional commands issued, dropped as false, and dropped as
       feedback late
     - ``cplay_true``, ``cplay_false``, ``cplay_unknown``,
       ``cplay_reset``, ``lat_cond``; system ``active_reset_400``
     - ``c_seq_cplay_issued``, ``c_seq_cplay_false``,
       ``c_seq_feedback_late``
   * - Late commands and triggers, ``m_cmd_tready`` low in a release
       cycle, commands back to back
     - ``err_late``, ``cmd_stall``, ``sr01``, ``back_to_back``
     - ``c_seq_late``, ``c_seq_trigger_late``,
       ``c_seq_cmd_held_release``, ``c_seq_cmd_back_to_back``
   * - Queue full, slot and FIFO credit stalls, each round FIFO at its
       credit limit, the START stall on unjoined experiments and on
       closing-beat room, slip, a tag lap
     - ``fifo_limit``, ``credit_fifo``, ``cplay_reset``,
       ``abort_states``, ``start_stall``, ``closing_room``, ``err_slip``,
       ``tag_lap``, ``sr02``; system ``fifo_full``
     - ``c_seq_stall_queue_full``, ``c_seq_queue_full``,
       ``c_seq_stall_slot``, ``c_seq_stall_credit_x``,
       ``c_seq_stall_credit_z``, ``c_seq_fifo_x_credit_limit``,
       ``c_seq_fifo_z_credit_limit``, ``c_seq_stall_start``,
       ``c_seq_stall_start_credit``,
       ``c_seq_slip``, ``c_seq_slip_round``, ``c_seq_tag_lap``
   * - Result beats back to back, unexpected (a whole beat too),
       duplicate, and rounds filled at the deadline
     - ``err_unexpected``, ``err_duplicate``, ``duplicate_in_beat``,
       ``err_incomplete``, ``timeout_floor``; system ``readout_faults``
     - ``c_seq_beat_back_to_back``, ``c_seq_unexpected``,
       ``c_seq_unexpected_whole_beat``, ``c_seq_duplicate``,
       ``c_seq_incomplete``
   * - Syndrome rounds in both bases and both ancilla modes, final rounds
       in both bases
     - ``noise_z_reset``, ``noise_z_noreset``, ``noise_x_reset``,
       ``noise_x_noreset``, ``back_to_back``
     - ``c_seq_round_z_reset``, ``c_seq_round_z_noreset``,
       ``c_seq_round_x_reset``, ``c_seq_round_x_noreset``,
       ``c_seq_final_z``, ``c_seq_final_x``
   * - Program errors of each cause, an illegal opcode and condition, an
       error inside an experiment
     - ``prog_errors``
     - ``c_seq_op_illegal``, ``c_seq_branch_cond_illegal``,
       ``c_seq_error_illegal``, ``c_seq_error_loop_open``,
       ``c_seq_error_loop_close``, ``c_seq_error_no_final``,
       ``c_seq_error_in_experiment``
   * - Abort in each core state, with the slots, commands and closing
       entries it discards or keeps
     - ``abort_states``, ``abort``, ``abort_held_command``,
       ``branch_unknown``; system ``abort_sweep``
     - ``c_seq_abort_idle``, ``c_seq_abort_error_halt``,
       ``c_seq_abort_halted_open``, ``c_seq_abort_closing``,
       ``c_seq_abort_outside``, ``c_seq_abort_before_meas``,
       ``c_seq_abort_syndrome``, ``c_seq_abort_after_final``,
       ``c_seq_abort_queue_stall``, ``c_seq_abort_credit_stall``,
       ``c_seq_abort_start_stall``, ``c_seq_abort_branch_wait``,
       ``c_seq_round_discarded``, ``c_seq_final_discarded``,
       ``c_seq_close_entry``, ``c_seq_close_no_meas``,
       ``c_seq_flush_keeps_held``, ``c_seq_flush_discards``
   * - Segment order and invalid segments of each type, a full summary
       queue and a summary dropped on it, each result flag, a held result
     - ``err_order``, ``err_invalid``, ``frame_words``, ``summary_overrun``,
       ``result_stall``, ``err_incomplete``, ``abort``; system
       ``result_hold``
     - ``c_seq_order_z``, ``c_seq_order_x``, ``c_seq_invalid_z``,
       ``c_seq_invalid_x``,
       ``c_seq_summary_full_z``, ``c_seq_summary_full_x``,
       ``c_seq_summary_drop_z``, ``c_seq_summary_drop_x``,
       ``c_seq_result_held``, ``c_seq_result_valid``,
       ``c_seq_result_invalid``, ``c_seq_result_aborted``,
       ``c_seq_result_timing``, ``c_seq_result_readout``,
       ``c_seq_result_order``
   * - Program RAM written while running, map RAM written with an
       experiment open
     - ``pslverr``
     - ``c_seq_pslverr_program_running``, ``c_seq_pslverr_map_open``

The tests in ``dv/seq/tb/seq_tests_cover.cpp`` were written for points and
lines that the other tests did not reach. Their expected values come from
the specification and the model, and they are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Drives
     - Checks
   * - ``duplicate_in_beat``
     - the last feedline mapped to X ancilla 0 and data qubit 0 in two
       slots each and sent first in every readout, a five-round
       experiment at ``p = q = 1%``
     - CNT_DUPLICATE two per readout, no unexpected or filled result
   * - ``abort_states``
     - an abort at an error halt, halted with the final round pending, in a
       branch wait outside an experiment, before the first MEAS and after
       the final MEAS, on a full queue, on the START stall, on slot credit,
       and again while the first abort's closing entry is pending
     - one result per open experiment, each with the aborted flag
   * - ``fifo_limit``
     - both decoders refusing rounds until 64 rounds are due, in a
       68-round experiment
     - both FIFOs at 63 rounds in STATUS, slip cycles counted, the timing
       flag of the result

The measured figures are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Figure
     - Measured
     - Make target
   * - Lines of ``rtl/cq_seq_*.v`` and ``rtl/cq_sequencer.v``
     - 1,017 of 1,017 (100.0%), with 9 lines left out by the 6 lines
       listed in ``dv/coverage/exclusions.tsv``
     - ``make coverage``
   * - Branches
     - 354 of 354 (100.0%)
     - ``make coverage``
   * - Cover points
     - 94 of 96 hit, 2 not hit with their reasons
     - ``make coverage``
   * - Runs
     - 65 tests of this testbench and 17 system cases, every one passed
     - ``make coverage``

The coverage builds are the test builds of ``make test``, so the report
adds no build or run of its own (the README gives the time of each CI
step). The runs reach every line and branch that is not excluded. The stream and burst runs, measured
apart on the build before the last RTL change, added no line, branch or
cover point.

4.6 Not covered
---------------

The following are not covered by this testbench:

- the Stream, Burst, and Clock and RAM targets of the specification,
  section 10, which are not measured here;
- ``NUM_FEEDLINES`` other than 80, and a program that runs past address
  1,023;
- counter wrap at 32 bits;
- ``D = 5``, which runs only by hand
  (``make -C dv/seq test SMALL_DS=5 RTL_BUILDS=d5 MODEL_BUILDS=``, 66
  passed on the RTL).

5 BP+OSD decoder
================

5.1 Verification approach
-------------------------

The top-level testbench of ``cq_bposd`` in ``dv/bposd`` drives the ports of
the BP+OSD Interface Specification only. Every experiment it sends is also
decoded by the C++ reference model in ``dv/bposd/model``, which is written
from the BP+OSD Decoder Specification, and every ``m_frame`` segment is
compared word for word with the model's segment of the same window. Beyond
the model, the testbench checks the residual syndrome of every valid
experiment, that the carry is zero after each final window, the AXI-Stream
and APB rules at the ports, the reset values of the outputs, ``irq``
against ERRORS and IRQ_ENABLE, and at the end of each test every register
against a shadow copy. The bound checkers in ``dv/bposd/checkers`` run in
every build, and a failed assertion fails the test.

The testbench is built for both codes and both check types, as given in the
following table. Every build runs the same tests. ``make test`` runs the
``c0z`` and ``c1x`` builds, which between them hold both codes and both
check types, because the four builds together cost more CPU time than the
CI gives this block (the README gives the time of each CI step).
``make -C dv/bposd test-all`` runs all four.

========= ====== ============== ========== ====================================
Build     CODE   Code           Check type Use
========= ====== ============== ========== ====================================
``c0z``   0      [[144,12,12]]  Z          product code, line and user coverage
``c0x``   0      [[144,12,12]]  X          product code, X checks
``c1z``   1      [[72,12,6]]    Z          smaller code
``c1x``   1      [[72,12,6]]    X          smaller code, line and user coverage
========= ====== ============== ========== ====================================

The make targets of the testbench are listed in the following table. Each
run ends with the line ``N passed, N failed`` and exits non-zero on a
failure that is not listed as known.

======================================= ======================================
Target                                  Runs
======================================= ======================================
``make -C dv/bposd test``               every test of the default list once at
                                        its own seed in ``c0z`` and ``c1x``,
                                        or ``TEST=name SEED=n``
``make -C dv/bposd test-all``           the same in all four builds
``make -C dv/bposd test-known``         the known failures of section 5.5
                                        alone
``make perf-bposd-stream``              the stream target in every build
``make perf-bposd-latency``             the latency target in every build
``make -C dv/bposd/model test``         the model tests of section 5.3
``make -C dv/bposd/engine test``        the BP engine unit testbench
``make -C dv/bposd/osd all``            the elimination array and the OSD
                                        order and scan unit testbenches
``make -f dv/bposd/out_units.mk``       the register map at both codes and
(target ``test-bp-regs``)               both check types
======================================= ======================================

``make test`` runs the model tests and the top-level testbench (suites
``dv_bposd_model`` and ``dv_bposd``). The unit testbenches and the register
test are run by their own targets and are not part of ``make test``
(section 5.3).

5.2 Tests
---------

The tests of ``dv/bposd/tb/bp_tests.cpp`` and what each one drives and
checks are given in the following table. Unless stated otherwise, a test
uses the reset values of the registers, keeps ``m_frame_tready`` high and
sends rounds back to back, and checks every segment against the model.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Test
     - Drives
     - Checks
   * - ``noise``
     - five experiments of ``W`` to ``2W + C`` rounds at 1% data and
       measurement error, random ready at 70% and gaps in ``s_syn``
     - every segment, residual syndromes
   * - ``bp_first_iteration``
     - one data error and one measurement error, each alone in its window,
       between error-free experiments
     - every window converges at iteration 1
   * - ``bp_at_limit``
     - a window found by the model that converges at iteration 3 or later,
       with ITER_LIMIT set to that iteration
     - convergence at the limit
   * - ``osd_limit_one``
     - ITER_LIMIT 1 over three noisy experiments
     - OSD runs in some window
   * - ``osd_consistent``, ``osd_inconsistent``, ``osd_uncovered_k``
     - one dense window found by the model with the wanted OSD outcome,
       sent alone at ITER_LIMIT 1
     - the outcome rows of the specification, section 5.7
   * - ``osd_row_limit``
     - a constructed window whose early candidates take every row, so the
       scan skips until E_MAX
     - the row-limit reason
   * - ``osd_disabled``
     - OSD off at ITER_LIMIT 2 over noisy experiments
     - unconverged windows with the unconverged reason and no OSD
   * - ``osd_final_fold``
     - at ITER_LIMIT 1, an experiment of ``W`` rounds and one of
       ``W + C + 2`` rounds, each with one data qubit flipped in a round
       below ``C`` and again in a round from ``C`` on of its final window
       and a pair of errors sharing a check, chosen with the model; a
       measurement error gives the second final window a carry
     - a final window committing a consistent OSD solution that flips a
       data qubit an odd number of times on each side of ``C``: its frame
       delta is the XOR over all ``R`` rounds, which the test checks differs
       from the OR of the two parts
   * - ``lengths``
     - experiments of every length from 1 to ``3W`` rounds, random ready
       and gaps
     - every experiment valid with its residual syndrome checked
   * - ``back_to_back``
     - fifteen experiments of 1 to ``2W`` rounds with no gap
     - window count and detectors restart at each experiment
   * - ``four_round_stream``
     - eight experiments of four rounds at one round per 400 cycles
     - ``s_syn_tready`` never low with a round waiting
   * - ``segment_wrap``
     - one experiment of ``W + 33C`` rounds at 0.5% error
     - more than 32 windows, the segment index wrapping from 31 to 0
   * - ``frame_hold``
     - ``m_frame_tready`` held low while several windows decode, then
       released
     - the ring fills, ``s_syn`` stalls, the backlog drains in order
   * - ``protocol_tuser``, ``protocol_tlast``
     - a closing beat with only ``tuser`` or only ``tlast`` set, in a long
       and a one-round experiment
     - the protocol reason, ERRORS.protocol, ``irq``, W1C clear
   * - ``settings_mid_stream``
     - random LLR, ITER_LIMIT, scale and OSD enable written while six
       experiments stream
     - each setting takes effect at the next window
   * - ``settings_at_start``
     - a write of ITER_LIMIT whose access phase falls one cycle before,
       in and one cycle after the start of window 1
     - the value sampled in the start cycle
   * - ``register_reset``, ``register_errors``
     - reads after reset, addresses off the map and refused values
     - reset values, ``pslverr`` with nothing changed
   * - ``register_access``
     - writes and reads of every register, ITER_LIMIT written with every
       value of bits 8:0 and with high bits set, then a window needing
       more than two iterations at ITER_LIMIT written as 0x82
     - masks, the ITER_LIMIT write rule, the 0x82 window decoded at
       ``I_MAX``
   * - ``reset_mid_stream``
     - resets of two to five cycles at random points of a stream, each
       followed by an access on every port
     - outputs during reset, the first cycle after it, every later segment
   * - ``reset_one_cycle``
     - the same with resets of one cycle
     - as ``reset_mid_stream``
   * - ``reset_one_cycle_steps``
     - resets of one cycle while a window with a carry into it and out of
       it is in BP, in OSD, and holds its segment after two beats with the
       next window started, each followed by a new experiment
     - as ``reset_mid_stream``, and the carry after each reset
   * - ``enable_toggle``
     - CTRL.enable cleared and set eight times during a stream
     - ``s_syn_tready`` low while clear, started windows committed
   * - ``counters_irq``
     - CNT_CLEAR, ERRORS clears and random IRQ_ENABLE during decode
       errors with OSD off
     - counters, ERRORS.decode and ``irq``
   * - ``perf_stream``
     - 40 windows at one round per 400 cycles, then back-to-back
       experiments of four rounds or more
     - no ``s_syn`` stall (group ``perf``)
   * - ``perf_latency``
     - windows with OSD forced to E_MAX
     - status beat within 1,400 cycles of the window's start and 2,400 of
       its last round (group ``perf``)

``make -C dv/bposd list`` prints the test names. The perf tests run only
through the perf targets.

5.3 Model tests and unit testbenches
------------------------------------

The model tests (``make -C dv/bposd/model test``) check the model against
the definitions of the specification at both codes and both check types:
the code sizes and wiring, the logical operators and the generated include
``rtl/cq_bp_logicals.vh``, the BP numbers of fixed cases, window cutting
and commit over every length from 1 to ``3W``, the OSD limits (row limit,
K limit and an exhausted scan), and random experiments in which every
converged or consistent window must satisfy its detectors and every valid
experiment must leave no final syndrome. The target prints 188 passed.

The unit testbenches are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 28 30 42

   * - Testbench
     - Unit
     - Runs
   * - ``dv/bposd/engine``, target ``test``
     - ``cq_bp_engine`` with its check lanes and posterior
     - quiet, sparse and dense windows against the model's BP, 150 per seed
       at seeds 1 to 3 in four builds, and a four-state run by Icarus at
       both codes
   * - ``dv/bposd/osd``, target ``elim``
     - ``cq_osd_elim``
     - random systems at K_MAX-R_MAX of 128-256, 64-128 and 8-16, seeds 1
       to 3
   * - ``dv/bposd/osd``, target ``order``
     - ``cq_osd_scan``, ``cq_osd_order`` and ``cq_osd_elim``
     - windows against the model's OSD at both codes and check types and
       at two small limits, seeds 1 and 2
   * - ``dv/bposd/out_units.mk``, target ``test-bp-regs``
     - ``cq_bp_regs``
     - the register map at both codes and check types

They are not part of ``make test``, because their builds would take the
BP+OSD share of CI past its budget. ``make -C dv/bposd/engine test`` took
5.5 CPU-minutes for the first two of its four builds with their runs, and
``make -C dv/bposd/osd all`` 3.9 CPU-minutes before its first three of nine
builds had run, after which both were stopped.

5.4 Measured targets
--------------------

The latency of the specification, section 6.3, and the stream rate of
section 6 are measured by the perf tests of section 5.2 through
``make perf-bposd-latency`` and ``make perf-bposd-stream``. Each build
prints the worst window start to status beat and the worst last round to
status beat against their bounds.

5.5 Known failures
------------------

A test that fails for a shown fault of the RTL, the testbench or the
specification stays in the suite and is listed in
``dv/bposd/known_failures.txt`` with its reason, and
``dv/bposd/tb/failures.txt`` gives the cut-down case. A listed test still
runs and reports, but does not fail ``make test``.

No test is listed, and ``dv/bposd/tb/failures.txt`` holds no open case.
At CODE 1 the constructed windows reach K_MAX candidates before R_MAX rows
are in use, so ``osd_row_limit`` and ``perf_latency`` find their windows
that stop at E_MAX with every row in use by a hill climb on the model's
scan outcome at ITER_LIMIT 2. In the ``c1x`` run of ``make test``,
``osd_row_limit`` decodes such a window (128 rows in use and 128 variables
examined) and passes. ``perf_latency`` runs only through
``make perf-bposd-latency``.

5.6 Coverage
------------

``make coverage`` measures line and branch coverage of every
``rtl/cq_bp_*.v`` and ``rtl/cq_osd_*.v`` file and of ``rtl/cq_bposd.v``,
and the hits of the cover points below, from the runs of the ``c0z`` and
``c1x`` builds of ``make test``, which carry Verilator's line and user
coverage and run every test of the default list. Together they decode both
codes and both check types. The ``c0x`` and ``c1z`` builds and the unit
testbenches are not measured. The target is 90% of lines and 90% of
branches. The block's data is merged apart from the other blocks', and the
report gives its figures in sections of their own.

The cover points are cover properties in the unit checkers of
``dv/bposd/checkers``. They are listed in the following table with the
tests that hit them. The cover properties of the formal property files
(``cq_bp_formal_props_*.sv``) are bound into the testbench like the unit
checkers, are read by no proof, and are not counted here.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Feature
     - Tests
     - Cover points
   * - Syndrome transfers, ``s_syn`` stalls and the full ring
     - ``noise``, ``frame_hold``, ``enable_toggle``
     - ``c_bp_syn_transfer``, ``c_bp_syn_stall``, ``c_bp_ingest_full``
   * - Round accepted in the cycle that a commit frees ring slots
     - ``accept_at_free``
     - ``c_bp_ingest_write_and_free``
   * - Protocol error on a closing beat
     - ``protocol_tuser``, ``protocol_tlast``
     - ``c_bp_ingest_protocol``
   * - Final window shorter than ``W``, segment index wrap
     - ``lengths``, ``back_to_back``, ``noise``, ``segment_wrap``
     - ``c_bp_window_final_short``, ``c_bp_window_segment_wrap``
   * - OSD solution committed
     - ``osd_limit_one``, ``osd_consistent``
     - ``c_bp_window_osd``, ``c_bp_commit_osd``
   * - Invalid segments, stalled status beat, ``m_frame`` stalls
     - ``osd_inconsistent``, ``osd_disabled``, ``frame_hold``, ``noise``
     - ``c_bp_invalid_segment``, ``c_bp_commit_invalid_segment``,
       ``c_bp_commit_stalled_status``, ``c_bp_frame_stall``
   * - APB errors and ``irq``
     - ``register_errors``, ``protocol_tuser``, ``counters_irq``
     - ``c_bp_apb_error``, ``c_bp_regs_refused_write``,
       ``c_bp_regs_bad_address``, ``c_bp_regs_irq``
   * - Solution stream ended before the commit start (not hit)
     - ``osd_commit_held`` aims at it
     - ``c_bp_commit_stream_before_start``
   * - Cover points
     - 17 of 18 hit, 1 not hit with its reason
     - ``make coverage``
   * - Runs
     - 30 tests in ``c0z`` and ``c1x``, 60 runs, all passed and none listed
       as known failures
     - ``make coverage``

The log of ``accept_at_free`` counts one round accepted in a free cycle in
each build, which accounts for both hits of ``c_bp_ingest_write_and_free``.
``c_bp_commit_stream_before_start`` is not hit because the window control
starts the solution stream only with its commit. In ``osd_commit_held`` no
stream ended while the segment ahead was held past the window's step
bounds. After the release the commit started 4 to 6 cycles later, and the
stream ended one cycle per solution column after the commit start. The
commit interface allows either order, so only a window control that runs
the stream ahead of the commit can hit the point.

The runs reach 821 of 833 lines (98.6%) and 293 of 299 branches (98.0%),
with no exclusion (``make coverage``). The lines and branches not reached
are given in the following table. None of them is aimed at by a top-level
test.

================== ========= ========= ===========================================
File               Lines     Branch    Code not reached
================== ========= ========= ===========================================
``cq_osd_elim.v``  80-82     77 else   odd-width arm of the pairwise tree of
                                       ``many_ones``, never taken because R_MAX
                                       is a power of two at both codes
``cq_osd_elim.v``  332-335   329 else  odd-width arm of the column pick tree,
                                       never taken for the same reason
``cq_osd_elim.v``  176       176 case  default arm of the step state machine
``cq_osd_order.v`` 376-378   375 if    exhausted stop of the scan, aimed at by
                                       the ``c1z-w`` configuration of the
                                       order unit testbench, which
                                       ``make coverage`` does not measure
``cq_bp_window.v`` 307       307 case  default arm of the window control state
                                       machine
``cq_bp_commit.v`` none      234 else  load state held by a busy output stage,
                                       which by reasoning cannot occur, because a
                                       commit starts only with the output stage
                                       idle
================== ========= ========= ===========================================

5.7 Not covered
---------------

The following are not covered by ``make test``:

- the unit testbenches of section 5.3 and the register test;
- the perf tests, which run only through their own targets;
- the ``c0x`` and ``c1z`` builds, which run only with ``test-all``.
