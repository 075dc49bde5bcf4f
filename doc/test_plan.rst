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
unit ports of the Decoder Specification, section 7. ``make coverage`` runs
the top-level tests of the ``d5z``, ``d5x`` and ``d17z`` builds and the test
``seam_overflow`` of the ``d5z-m32`` build with Verilator's user coverage,
counts the hits of each point by name from the
merged coverage data, and fails if a point named in this plan is missing
from the data, or is not hit and has no reason in
``dv/coverage/cover_reasons.tsv``.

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
       ``final_seams_after_reset``
     - ``c_reset_mid_experiment``, ``c_reset_ingest_busy``,
       ``c_reset_store_busy``, ``c_reset_dispatcher_busy``,
       ``c_reset_engine_busy``, ``c_reset_peeler_busy``,
       ``c_reset_while_peeling``, ``c_reset_reorder_busy``,
       ``c_reset_frame_out_busy``, ``c_reset_apb_busy``

2.6 Registers and weights
-------------------------

The weights are latched at the first round of each experiment, and the
interrupt follows the ERRORS and IRQ_ENABLE bits. The tests and cover
points are given in the following table.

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
