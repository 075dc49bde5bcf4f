==========================================
Cunningham-QEC Design Review Record
==========================================

1 Scope
=======

The plan of the decoder was reviewed before design work by readers who had
no part in it and worked concrete cases through it. A second review of the
plan later added the cases R2-1 to R2-3, and a third review of the RAM map
and the access schedule of the engine slice (specification 7.7 to 7.9)
added RV-01 to RV-11. Every case that held is listed
below with its fix and the test or run that covers it. A name in the last
column is a test of ``make test`` (top level unless marked engine or model)
or the make target given.

2 Findings
==========

The findings of the first review are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 8 8 34 34 16

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-01
     - high
     - Artificial defects routed through the reorder buffer made B_0 wait for core 1's commit, which waits for seam 0.
     - The peeler hands both vectors to the dispatcher's artificial store when peeling ends, and that write is "A done".
     - ``out_of_order``, ``random_b2b``
   * - DR-02
     - high
     - An 18-round experiment marked A_1 ready and wrote a result into the next experiment's slot.
     - A_k exists only if core k has a round, and readiness uses the final round's segment (specification 6.2).
     - ``final_round_positions``, ``lengths``
   * - DR-03
     - high
     - Artificial vectors were never cleared, so a final seam read stale vectors, and a one-round seam was loaded twice.
     - Written bits are cleared at admission, absent vectors read as zero, and a one-round seam is loaded once with both vectors.
     - ``final_seams``, ``final_seams_after_reset``, engine ``seams``
   * - DR-04
     - high
     - The tag scrub ran beside load and expired freshly loaded defects.
     - The scrub runs before each load, alone, and only rewrites entries whose tag is not current.
     - engine ``tags``, checker ``a_edge_tag_fresh``
   * - DR-05
     - high
     - 4-bit tags wrapped within a 40-segment run on engine 0.
     - 8-bit tags with at most 254 scrub slices (specification 8).
     - engine ``tags`` (600 windows per engine)
   * - DR-06
     - high
     - The last seam of an experiment waited for a core that never exists, and the ring filled up for good.
     - A last seam is released at its own commit (specification 6.1).
     - ``short_after_long``
   * - DR-07
     - high
     - A slot was released before the status beat left, so a new segment overwrote data still being sent.
     - Commit and release happen on acceptance of the status beat.
     - ``output_stall``
   * - DR-08
     - high
     - Invalid propagation crossed experiment boundaries.
     - Neighbour references use the first and last flags (specification 6.3).
     - ``overflow``, ``overflow_boundary``
   * - DR-09
     - high
     - ``tlast`` without ``tuser`` closed a window above a round that is not a perfect readout, with the frame marked valid.
     - Either flag ends the experiment, and the last A window is invalid with reason protocol.
     - ``protocol``
   * - DR-10
     - medium
     - The throughput budget was set against the engine pool, but the binding limit is the ring.
     - The budget is the chain A_k, B_(k-1) and both status beats within 30,000 cycles (specification 9).
     - ``make perf-throughput``, ``budget``
   * - DR-11
     - medium
     - Peeling at two cycles per node needs more node-table ports, and back-to-back toggles of one parent lost a toggle.
     - Peel state in its own tagged table, forwarding on the mark update, three cycles per node.
     - engine ``shapes``, peeler checker
   * - DR-12
     - low
     - A flat node index needed a divide by the stabilizer count.
     - Nodes are carried as (round, stabilizer) pairs and addresses formed by shift and add.
     - ``make synth`` (divider check)
   * - DR-13
     - low
     - Clearing enable cannot drain windows that need later rounds.
     - Only complete windows drain, and up to three segments wait.
     - ``enable_toggle``
   * - DR-14
     - medium
     - At 5% an A window overflows at load, so the burst's middle windows finish fast and may not cause backpressure.
     - None, because the limit is the requirements'. The burst test records whether ``s_syn_tready`` drops.
     - ``make perf-burst``

The cases of the second review are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 8 8 34 34 16

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R2-1
     - high
     - With the next round searched before the spatial neighbours, a weight-7 error at a core edge was committed across the wrong node and B_k matched to opposite boundaries.
     - The direction order puts the four spatial directions before PREV and NEXT (specification 2.2).
     - ``make perf-low-weight``, model ``lowweight``
   * - R2-2
     - high
     - One geometry table could not serve both the X and the Z instance, so the second instance returned wrong qubits.
     - ``CHECK_TYPE`` selects the plaquettes, boundaries and observable of either type (specification 2.1, 2.2).
     - every test of the X-check builds, model ``selftest``
   * - R2-3
     - medium
     - A fusion list of 2,048 edges overflowed on a valid window of 342 isolated defects.
     - The fusion list holds one entry per frontier node and growth round and is as deep as the node table, so it cannot overflow.
     - engine ``isolated_many``

The cases of the review of the RAM map and access schedule are listed in
the following table. The reviewer had the requirements and the new sections
of the specification only, and worked each case by hand.

.. list-table::
   :header-rows: 1
   :widths: 8 8 34 34 16

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - RV-01
     - high
     - A window sent with reasons took a tag but ran no scrub slice, so after 254 descriptors a tag came back before the scrub reached an entry written under it, which then read as current.
     - Only a window that loads takes a tag and advances the scrub slice (specification 8). The engine checker asserts that the tag advances only into a scrub that runs its whole slice.
     - engine ``tags`` (600 windows, one in seven sent with a reason)
   * - RV-02
     - medium
     - The one-port macros drive read data only in the cycle after a read, so a read, a write and a later use of the data gave the wrong word in the netlist only.
     - The ASAP7 RAM views capture the read data after every read (specification 7.6), and the engine and peeler schedules use or capture every read in the next cycle (7.8, 7.9).
     - ``ram_views``, ``make gate``
   * - RV-03
     - medium
     - The platform's macro models OR a write into the old word and one of them has the pins of another macro, so the netlist test could not run on them.
     - The project's own macro models in ``dv/models`` have the Liberty pins, a plain write and read data valid for one cycle.
     - ``ram_views``, ``make gate``
   * - RV-04
     - low
     - The cycle budget still assumed one frontier node per cycle, and at ``Ws = 1``, ``Wt = 4`` the worst A window alone could exceed the chain budget.
     - Section 9 gives the per-window bounds of the new schedule and claims the throughput target at ``Ws = Wt = 2``.
     - ``make perf-throughput``
   * - RV-05
     - high
     - A seen bit that nothing cleared made the scan skip an isolated defect in its second growth round, so the peeler met an odd cluster.
     - Two seen bits, one per round parity, and a union clears both (specification 7.8).
     - engine ``random``, ``isolated_many``
   * - RV-06
     - medium
     - The two-cycle scan step and the new fusion steps could push the A_k plus B_(k-1) chain from 11,425 cycles towards the 30,000-cycle budget.
     - The chain was measured on the new RTL (17,658 cycles). The per-window bounds of section 9 taken at their maxima exceed the budget, so the claim rests on the measured run.
     - ``make perf-throughput``, engine ``budget``
   * - RV-07
     - low
     - A window of 1,800 defects overwrote cluster entry 0 and was still grown.
     - Load stops writing at ``MAX_DEFECTS`` and the window goes to its result without growth or peeling.
     - ``defect_limit``, engine ``limits``
   * - RV-08
     - high
     - The visited test of a later defect ran beside the search, so a defect of an even cluster started a second tree before the search reached it, and both roots stayed marked.
     - A defect that is not its own root is tested only when the search is empty, and an own root only when no open tree has it as root (specification 7.9). The peeler checker asserts one tree per cluster root.
     - peeler checker ``a_tree_root_once`` in every engine and top-level test
   * - RV-09
     - medium
     - A new node could take a free local-queue slot ahead of nodes waiting in the link table, so a later node got another parent than in the model.
     - A pushed node enters the local queue only when the link backlog is empty (specification 7.9). The peeler checker asserts expansion in visit order.
     - peeler checker ``a_expand_in_visit_order``
   * - RV-10
     - high
     - An own root was tested while the parent walk of the previous defect was still finding that it belongs to the same cluster, which gave two trees in one cluster.
     - No test issues while a parent walk runs or a seed waits (specification 7.9).
     - peeler checker ``a_tree_root_once``
   * - RV-11
     - low
     - Read literally, an own root whose cluster touched the boundary started its tree at its own node with no parent edge.
     - Such a root takes the seed of its lowest boundary edge, as every boundary cluster does (specification 5.1, 7.9).
     - engine ``boundary_roots``, ``random``, ``shapes``

3 Sequencer
===========

The plan of the sequencer was reviewed in the same way by one reader, who
found SR-01 to SR-05. Writing the sequencer's specification from the fixed
plan showed the further faults SQ-01 to SQ-05, each fixed in the
specification before the units were built. In the last column a name marked
sequencer is a test of the sequencer's testbench and a name marked system a
test of the system testbench, both run by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 8 8 34 34 16

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SR-01
     - high
     - With a 1,000-cycle timeout, a MEAS that slipped 250 cycles, or a trigger held by ``m_cmd_tready`` for 250 cycles, had its round closed by a deadline counted from the timestamp while results within the fabric's 800-cycle latency were still due. The round was formed from fill values and the real results were dropped.
     - The deadline starts when the trigger is accepted on ``m_cmd``, reported by the timed queue with its tag (Sequencer Specification 3.3, 4.3).
     - sequencer ``sr01``
   * - SR-02
     - high
     - A CPLAY on the first readout after reset found the reset value of its latest-result entry with a matching tag and skipped the pulse. With 16-round experiments a condition matched the previous experiment's result of the same tag residue.
     - Each entry has a valid bit cleared by reset, and a MEAS clears the entries of its tag residue (Sequencer Specification 4.1).
     - sequencer ``sr02``
   * - SR-03
     - high
     - With the X-check decoder experiments behind, experiment e's corrected logical used the flips of e + 1, and with ``m_result_tready`` low the raw-logical FIFO overflowed.
     - Summary queues of four per type joined with the raw-logical queue by experiment, ``s_frame_tready`` held low on a full summary queue, raw-logical entries reserved at START (Sequencer Specification 2.4, 7.2).
     - sequencer ``sr03``, system ``frame_delay`` and ``result_hold``
   * - SR-04
     - high
     - START set program time to now plus lead while the previous experiment's final readout was still queued later, so the next experiment's commands went out late and overlapped it.
     - START takes the larger of program time and now plus lead (Sequencer Specification 2.1).
     - sequencer ``sr04``
   * - SR-05
     - medium
     - In basis Z the first X-check round is random, so the X-check decoder saw about 72 defects at round 0 of every experiment.
     - Round 0 of the type opposite the basis is kept as a reference and XORed into every round of that type, closing rounds included (Sequencer Specification 5.2).
     - sequencer ``sr05`` and the four ``noise_*`` tests
   * - SQ-01
     - high
     - An abort before the final MEAS needs a closing beat in both FIFOs and a raw-logical entry, and the plan's credit covered neither, so a full FIFO or raw-logical queue would have lost the closing round or the result.
     - One FIFO entry is held back from credit for the closing beat, and the raw-logical entry is reserved when START executes (Sequencer Specification 2.4, 6).
     - sequencer ``abort`` and ``prog_errors`` (END without final MEAS)
   * - SQ-02
     - high
     - A final slot whose trigger an abort discarded would complete with fill values, so its data read zero and the closing round added detection events instead of repeating the last round.
     - A discarded slot forms nothing, and a discarded final slot becomes the experiment's closing entry (Sequencer Specification 5.5, 8.1).
     - sequencer ``sq02``, which takes effect one cycle before, in and after the final trigger's cycle, and the model self-test
   * - SQ-03
     - medium
     - A BRANCH right after a MEAS read the latest-result table before that MEAS had cleared its tag residue, and took a stale result as known.
     - A bit condition is not evaluated before the third cycle after the last MEAS, and the clear lands at the end of the cycle after the MEAS (Sequencer Specification 2.4, 4.1).
     - sequencer ``sr02``, ``branch_bit``
   * - SQ-04
     - medium
     - A branch on the decoded logical after n segments read a running parity that already held later segments when the core arrived late at the BRANCH, so the value depended on timing.
     - The tracker keeps the parity after each of the first 63 segments, and the condition reads that prefix (Sequencer Specification 2.3, 7.1).
     - sequencer ``branch_logical``
   * - SQ-05
     - medium
     - Discarding every queued command at an abort withdrew a command that was already presented on ``m_cmd``, against the stream rules.
     - A command presented when the abort takes effect stays until accepted, and only its slot is discarded (Sequencer Specification 8.1).
     - sequencer ``sq05``, with the abort one cycle before, in and after a play's cycle and across a held play, and the model self-test

4 BP+OSD decoder
================

The plan of the BP+OSD decoder was reviewed in the same way by one reader,
who found BR-01 to BR-05, each fixed in the plan before the specification
was written. Writing the specification and building the units against it
showed the further faults BQ-01 to BQ-03. In the last column a name marked
bposd is a test of the top-level testbench (``dv/bposd``, every build), a
name marked model a test of the reference model (``dv/bposd/model``), and a
make target is named as such.

.. list-table::
   :header-rows: 1
   :widths: 8 8 34 34 16

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - BR-01
     - high
     - With a window budget equal to the 2,400-cycle window spacing, the final window could start only after its predecessor used its whole budget, and its status beat left 3,000 to 4,400 cycles after its last round. A backlog after an ``m_frame`` stall never drained.
     - Every window takes at most 1,400 cycles from its start, the iteration limit saturates at the largest value that keeps the bound (``I_MAX``), and the final window's beat leaves within 2,400 cycles of round T (BP+OSD Decoder Specification 6.2, 6.3).
     - bposd ``lengths`` (every length 1 to 3W), ``frame_hold``, ``four_round_stream``; ``make perf-bposd-latency``, ``make perf-bposd-stream``; the window checker's budget assertions in every test
   * - BR-02
     - high
     - Early candidates with disjoint check triples took 255 of 256 rows, and every later variable was examined and skipped, so the order step ran about 1,930 cycles.
     - The scan stops after ``E_MAX`` examined variables, skips included, and a stop with a defect uncovered fails with the row-limit reason (specification 5.3, 5.4).
     - bposd ``osd_row_limit`` (``CODE = 0``); model ``test_osd_limits``
   * - BR-03
     - medium
     - The plan put every array above 4,096 bits on macros, yet the row map and the OSD array are read and written in many places at once.
     - The posterior and check-state RAMs sit on 1R1W macros and the row map and array are flops (specification 1).
     - ``make synth-bposd``: flops and macros by unit, no behavioural memory above 4,096 bits
   * - BR-04
     - high
     - At T = 35 two windows contained T, so rounds 30 to 35 were committed twice.
     - The first window with ``kC + W - 1 >= T`` is the final window and no later window is formed (specification 3.2).
     - bposd ``lengths``, T at every position modulo C, segment by segment, with the zero final syndrome; model ``test_windows``
   * - BR-05
     - medium
     - An OSD-limit rate of one window in 1,000 cannot be shown over 40 windows at the top.
     - The rate is measured in the model over at least 3,000 windows, and the top is bit-exact with the model on every window it runs (specification 5).
     - ``make -C dv/bposd/model osd-limits``
   * - BQ-01
     - medium
     - With the first bin function (powers of two), quiet measurement and data variables (posteriors near 44 and 57 at the default LLRs) and the variables next to an unexplained defect shared one bin, so candidates were taken in variable order from the earliest rounds and defects in later rounds stayed uncovered. The model measured 2.4 to 2.9 times the whole-experiment failure rate and 1.1e-3 to 1.3e-3 windows invalid by a limit.
     - Bins are uniform in steps of 8 over -64 to 63 (specification 5.2).
     - ``make -C dv/bposd/model accuracy``, ``osd-limits``
   * - BQ-02
     - low
     - The BP step bound of ``limit * (W + 8)`` left no cycle for the hand-off from the engine's ``done`` to the next step, so a window at limit 1 ran one cycle past its step bound.
     - The BP bound holds one hand-off cycle, which leaves ``I_MAX`` at 34 and 63 (specification 6.2).
     - the window checker's ``a_step_bound`` in every bposd test, ``osd_limit_one``
   * - BQ-03
     - low
     - At ``CODE = 1`` windows are 1,200 cycles apart but may take 1,400, so a long run of worst-case windows builds a backlog.
     - None in the design: the stream and latency targets are set for ``CODE = 0``, and the specification says where the figure holds (6.3).
     - ``make perf-bposd-latency`` at both codes
