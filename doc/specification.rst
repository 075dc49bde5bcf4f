==========================================
Cunningham-QEC Decoder Specification
==========================================

1 Design
========

Cunningham-QEC decodes one stabilizer type of a rotated surface-code memory
of distance ``D`` (17 in the product) as a stream of syndrome rounds. Time is
cut into segments of ``D`` rounds that alternate core and seam, starting with
core segment 0 at round 0. Segment ``2k`` is core ``k`` and segment ``2k+1``
is seam ``k``. Window A_k decodes core ``k`` with the two neighbouring seams
as buffer and commits the core. Window B_k decodes seam ``k`` together with
the artificial defects handed over by A_k and A_(k+1), and commits the seam.
Every segment is committed by exactly one window, and its frame leaves the
block in segment order.

This document fixes the decoding rules exactly, so that the reference model
and the RTL agree bit for bit on every window, and it fixes the interfaces
between the units. The ports, frame format and registers seen from outside
are in the Cunningham-QEC Interface Specification.

The top level ``cq_decoder`` has the parameters in the following table.

=============== ======= ==================================================
Parameter       Default Meaning
=============== ======= ==================================================
``D``           17      code distance, odd, 3 or more
``CHECK_TYPE``  0       0 decodes Z checks (X errors), 1 decodes X checks
``NUM_ENGINES`` 4       engine slices in the pool
``MAX_DEFECTS`` 1024    defects held per window and per segment bank
``RING_SLOTS``  8       segment slots in the ring, a power of two
=============== ======= ==================================================

2 Geometry
==========

2.1 Numbering
-------------

Data qubit ``(r, c)``, with ``0 <= r, c < D``, has index ``r*D + c``. A
plaquette sits at corner ``(i, j)`` with ``0 <= i, j <= D`` and contains the
data qubits ``(i-1, j-1)``, ``(i-1, j)``, ``(i, j-1)`` and ``(i, j)`` that
exist. The plaquettes of each type are listed below.

====================== ======================================== ========================================
Plaquettes             Z checks (``CHECK_TYPE = 0``)            X checks (``CHECK_TYPE = 1``)
====================== ======================================== ========================================
Bulk, ``1..D-1``       ``i + j`` even                           ``i + j`` odd
Boundary, weight two   ``j = 0`` or ``j = D``, ``i + j`` even   ``i = 0`` or ``i = D``, ``i + j`` odd
====================== ======================================== ========================================

A boundary plaquette lies strictly between two corners (``1 <= i <= D-1`` on
the left and right sides, ``1 <= j <= D-1`` on the top and bottom), so the
four corners of the lattice are never plaquettes.

Stabilizers of the decoded type are numbered ``0`` to ``(D*D-1)/2 - 1`` in
row-major order of ``(i, j)``. At ``D = 3`` the Z checks are
{0,1,3,4}, {2,5}, {3,6}, {4,5,7,8} and the X checks are {0,1}, {1,2,4,5},
{3,4,6,7}, {7,8}.

2.2 Directions and edges
------------------------

Each stabilizer has four spatial directions and two temporal ones, in the
fixed order below. This order is used by every step that visits directions,
and it puts the spatial directions before the temporal ones.

==== ======== ============== ==============================
Code Name     Data qubit     Neighbour plaquette
==== ======== ============== ==============================
0    NW       ``(i-1, j-1)`` ``(i-1, j-1)``
1    NE       ``(i-1, j)``   ``(i-1, j+1)``
2    SW       ``(i, j-1)``   ``(i+1, j-1)``
3    SE       ``(i, j)``     ``(i+1, j+1)``
4    PREV     none           same stabilizer, previous round
5    NEXT     none           same stabilizer, next round
==== ======== ============== ==============================

A spatial direction whose data qubit does not exist has no edge. If the
qubit exists and the neighbour plaquette is a stabilizer of the decoded
type, the edge joins the two stabilizers. Otherwise the edge is a boundary
edge to the virtual boundary. Every data qubit is exactly one spatial edge
per round, and ``2D`` of them are boundary edges. The opposite of NW is SE,
of NE is SW, and of PREV is NEXT. The geometry is given by the functions of
``rtl/cq_geometry.vh``.

The logical observable is the set of data qubits in row 0 for Z checks and
in column 0 for X checks. These are the boundary qubits on one side, so
every chain between the two boundaries crosses the set an odd number of
times.

2.3 Detectors and noise
-----------------------

A detector is a (round, stabilizer) pair. Its value is the XOR of the
stabilizer's outcome in that round and in the previous round of the same
experiment, with an all-zero round before round 0. The phenomenological
noise used by the tests flips each data qubit with probability ``p`` before
every round, and flips each measured outcome with probability ``q`` in every
round except the final round, which is a perfect data-qubit readout.

3 Windows
=========

3.1 Segments and experiments
----------------------------

An experiment is the run of rounds from the first round after reset, or
after the round that ended the previous experiment, up to and including its
final round R_f. The final round is the round whose beat carries
``s_syn_tuser`` or ``s_syn_tlast``. Segment ``n`` of an experiment holds its
rounds ``n*D`` to ``n*D + D - 1``, clipped to R_f. A segment is complete when
its last round has arrived.

3.2 Window spans
----------------

A_k exists if segment ``2k`` has at least one round. It spans segments
``2k-1``, ``2k`` and ``2k+1`` as far as they exist, so it has ``2D`` rounds
for A_0 and up to ``3D`` otherwise. B_k exists if segment ``2k+1`` has at
least one round and spans that segment alone. Rounds of a window are
numbered from 0 (round in window). For A_k the core occupies rounds
``core_first`` to ``core_last``, where ``core_first`` is ``D`` if segment
``2k-1`` exists and 0 otherwise. For B_k, ``core_first = 0`` and
``core_last`` is the window's last round.

3.3 Time boundaries
-------------------

A_k is open below if ``k > 0`` and open above unless its last round is R_f.
B_k is closed at both ends. An open time boundary adds one time-boundary
edge from every node of the window's first round (PREV) or last round
(NEXT) to the virtual boundary. A closed end has no such edges. Round 0 of an
experiment and R_f are therefore always closed.

3.4 Graph
---------

The window graph has one node per (round in window, stabilizer). It holds
every spatial edge of every round, every temporal edge between consecutive
rounds of the window, and the time-boundary edges of its open ends. Spatial
and boundary edges have weight ``Ws``, temporal and time-boundary edges
weight ``Wt``, both from 1 to 4. An edge of weight ``w`` is fully grown at a
support of ``2w`` half-steps.

The defects of an A window are its detectors with value 1. The defects of
B_k are the detectors of seam ``k`` XOR the artificial vector written by A_k
into the seam's first round XOR the artificial vector written by A_(k+1)
into the seam's last round. A one-round seam applies both vectors to its one
round. An absent or unwritten vector is zero.

3.5 Ownership and stitching
---------------------------

A_k commits the edges owned by core ``k``: spatial edges in rounds
``core_first`` to ``core_last``, and temporal edges with at least one end in
the core. Time-boundary edges are never committed. A committed temporal
edge between round ``core_first - 1`` and ``core_first`` toggles bit ``s``
of the below vector, which belongs to the last round of seam ``k-1``. A
committed temporal edge between ``core_last`` and ``core_last + 1`` toggles
bit ``s`` of the above vector, which belongs to the first round of seam
``k``. B_k commits every edge of its graph.

The frame delta of a segment is the XOR over its committing window's
committed spatial edges of their data qubits, 289 bits at ``D = 17``. The
logical flip is the parity of the frame delta over the observable.

4 Cluster growth
================

4.1 Load
--------

Defects are loaded in ascending (round in window, stabilizer) order and get
defect indices 0, 1, 2, and so on. A window with more than ``MAX_DEFECTS``
defects is overflowed and is not grown. Each defect starts as a cluster of
one node with odd parity, no boundary contact and size one.

4.2 Growth rounds
-----------------

Growth runs in growth rounds with the following meaning. At the start of a
growth round, a cluster is odd if its parity is odd and it has not touched
the boundary. Every edge that is not fully grown gains one half-step for
each of its node ends that belongs to an odd cluster, saturating at its
full support. When all of the round's growth is done, every edge that
became fully grown in this round is fused, in any order:

* A boundary or time-boundary edge sets its cluster's boundary flag and
  lowers the cluster's lowest boundary edge.
* An edge to a node outside every cluster adds that node to the cluster.
* An edge between two clusters unites them. The union keeps the larger
  cluster's root, ties going to the lower defect index. Size is the sum,
  parity the XOR, boundary the OR and the lowest boundary edge the minimum.

Growth stops at the start of a round in which no cluster is odd. A boundary
edge is named by its node and direction and ordered by the concatenation
(round in window, stabilizer, direction), lowest first. Size counts defects
only, because it decides the union and nothing else.

The fused edge set and the final partition do not depend on the order of
processing inside a growth round, so the model and the RTL agree on them
whatever order each uses. The RTL keeps a fusion list of one entry per
frontier node and round (node and mask of newly full directions), sized to
the node count, so it cannot overflow.

4.3 Weights and the weight-8 rule
---------------------------------

With equal weights (``Ws = Wt``) every edge has the same support, so growth
for a weight ``w`` is growth for weight 1 slowed by the factor ``w``. The
fused edges, the partition and the corrections are then the same for the
four equal settings. The weight-8 rule requires that no error of at most
``(D-1)/2`` faults (8 at ``D = 17``) flips the observable, and
``make perf-low-weight`` measures it at all four equal settings.

With unequal weights the rule holds in weighted form only. An error is
corrected when its weighted size is below half the weighted distance
``D * Ws``, and eight faults can exceed that. No minimum-weight decoder
corrects such an error when another explanation of its defects is lighter
and completes a logical operator with it. The following table gives one
instance at ``D = 17`` with Z checks, ``Ws = 1`` and ``Wt = 4``, which
``make -C dv/model model-weights`` decodes.

====================== ========================================================
Item                   Value
====================== ========================================================
Data errors            qubits (5, 0) to (11, 0), seven faults before round 42
Measurement error      stabilizer 99 (corner (12, 0)) in round 42, one fault
Defects                stabilizer 36 (corner (5, 1)) in round 42, stabilizer
                       99 in round 43
Error weight           ``7 * Ws + Wt = 11``, the lightest chain between the
                       two defects
Other explanation      qubits (0, 0) to (4, 0) from stabilizer 36 to the
                       boundary, and (12, 0), (13, 1) to (16, 1) from
                       stabilizer 99, ``10 * Ws = 10``
Result                 error and correction form a logical operator of 17
                       qubits, so the observable flips in windowed and in
                       whole-experiment decoding
====================== ========================================================

At ``Ws = Wt = 2`` the same error weighs 16 against 20 and is corrected. The
X-check build has the mirrored instance along row 0.

5 Peeling
=========

5.1 Spanning forest
-------------------

Defects are visited in defect-index order, and a defect whose node is
already visited is skipped. For an unvisited defect the cluster root is
found. If the cluster has touched the boundary, the tree starts at the node
of the cluster's lowest boundary edge and that edge is the root's parent
edge. Otherwise the tree starts at the defect's node with no parent edge.
The tree is then built breadth first: nodes leave a first-in first-out
queue in the order they entered it, and for each one the directions are
tried in code order 0 to 5. A direction is followed if its edge is fully
grown, is not a boundary or time-boundary edge, and leads to a node not yet
visited. The new node is visited, its parent edge is that edge and it joins
the queue.

5.2 Peel walk
-------------

Every loaded defect starts marked. The nodes of each tree are walked in the
reverse of the order in which they were visited. Trees are disjoint, so the
order between nodes of different trees is free, and the hardware may search
several trees at once.
A marked node emits its parent edge, clears its mark and, if the other end
of that edge is a node, toggles that node's mark. A root with no parent edge
that is still marked when it is reached is an internal error, which makes
the window invalid. Each emitted edge goes through the ownership filter of
section 3.5.

6 Slots, readiness and flow control
===================================

6.1 Slots
---------

Every segment gets a sequence number that counts from 0 after reset, modulo
``2^16``, and keeps counting across experiments. It occupies slot
``seq mod RING_SLOTS`` in the defect store, the dispatcher's slot table and
the reorder buffer. Ingest takes rounds into a buffer of two rounds ahead of
the ring, and admits a segment when its first round is at the head of that
buffer and its slot is free. Until then the round waits in the buffer, and
``s_syn_tready`` falls only once the buffer is full.
Each slot records the segment's experiment index, whether it is the first
and the last segment of its experiment, its round count, its weights, its
bank overflow and protocol flags, and its window states. The two artificial
vectors of a seam slot and their written bits are cleared at admission.

A segment commits when its status beat is accepted on ``m_frame``. A core
slot is released when the core commits. A seam slot is released when the
seam has committed and either the next core has committed or the seam is
the last segment of its experiment.

6.2 Readiness and dispatch
--------------------------

A_k is ready when segment ``2k+1`` is complete, or when R_f lies in segment
``2k`` or ``2k+1``. B_k is ready when A_k is done and either A_(k+1) is
done or R_f lies in seam ``k``. An A window is done when its artificial
vectors are in the dispatcher's store. Ready windows are dispatched in the
order of their committed segment's sequence number, to the lowest-numbered
idle engine, one load at a time. A window waits when it is ready and not
yet dispatched.

6.3 Invalid segments
--------------------

The invalid reasons are one bit each, listed below. A window with any reason
set is invalid, commits an all-zero frame delta with a zero flip, and emits
no artificial vector.

=== ============ ==============================================================
Bit Name         Set when
=== ============ ==============================================================
0   overflow     the window holds more than ``MAX_DEFECTS`` defects
1   bank         a segment the window reads had more than ``MAX_DEFECTS`` defects
2   protocol     the window is the experiment's last A window and the closing beat had ``tuser`` and ``tlast`` unequal
3   internal     a peel root was left marked
4   neighbour    a B window not decoded because A_k or A_(k+1) is invalid
=== ============ ==============================================================

Bank and protocol are known before the window is loaded, so such a window
is dispatched with its reasons and is not decoded. A B window whose A_k or
A_(k+1) of the same experiment is invalid gets the neighbour reason alone
and is not decoded. Every neighbour reference is taken from the first and
last flags, so no rule reaches across an experiment boundary.

6.4 Enable and weights
----------------------

Every window of an experiment uses the value of WEIGHTS in the cycle in
which round 0 of the experiment is taken, so a write in that cycle applies
from the next experiment. Clearing the enable bit stops ingest at the next
beat boundary. Every window whose rounds have arrived is still decoded and
committed.

7 Unit interfaces
=================

7.1 Conventions
---------------

Every unit runs on ``clk`` with synchronous active-low ``rst_n``. A node is
carried as ``{round_in_window, stabilizer}`` (``NODE_W`` bits, round in the
upper bits), and its flat table address is ``round * NUM_STABS + stabilizer``
formed by shift and add. Per-engine buses are flattened with engine ``e`` at
``[e*W +: W]``. A ``*_valid``/``*_ready`` pair transfers when both are high.
RAM read ports return data in the cycle after the request. Widths and codes
are in ``rtl/cq_defs.vh``.

7.2 Ingest to store and dispatcher
----------------------------------

Ingest issues ``seg_open`` (with ``store_open`` on the same cycle) before the
first store write of a segment, and ``seg_close`` after its last store write.
Store writes carry the round in segment and the stabilizer, one per cycle,
in ascending (round, stabilizer) order.

.. code-block:: verilog

   module cq_syn_ingest #(D, MAX_DEFECTS, RING_SLOTS) (
     input                       clk, rst_n,
     input                       s_syn_tvalid,
     output                      s_syn_tready,
     input  [NUM_STABS-1:0]      s_syn_tdata,
     input                       s_syn_tuser, s_syn_tlast,
     input                       enable,
     input  [WEIGHT_W-1:0]       weight_s, weight_t,
     input  [RING_SLOTS-1:0]     slot_free,
     output                      store_open_valid,
     output [SLOT_W-1:0]         store_open_slot,
     output                      store_wr_valid,
     output [SLOT_W-1:0]         store_wr_slot,
     output [SROUND_W-1:0]       store_wr_round,
     output [STAB_W-1:0]         store_wr_stab,
     output                      seg_open_valid,
     output [SEQ_W-1:0]          seg_open_seq,
     output                      seg_open_first,
     output [SEGIDX_W-1:0]       seg_open_index,
     output [WEIGHT_W-1:0]       seg_open_ws, seg_open_wt,
     output                      seg_close_valid,
     output [SEQ_W-1:0]          seg_close_seq,
     output [SROUND_W-1:0]       seg_close_rounds,   // 1 .. D
     output                      seg_close_last,     // experiment ends here
     output                      seg_close_protocol);

   module cq_defect_store #(D, MAX_DEFECTS, RING_SLOTS) (
     input                          clk, rst_n,
     input                          open_valid,
     input  [SLOT_W-1:0]            open_slot,        // clears count and overflow
     input                          wr_valid,
     input  [SLOT_W-1:0]            wr_slot,
     input  [SROUND_W-1:0]          wr_round,
     input  [STAB_W-1:0]            wr_stab,
     input                          rd_valid,
     input  [SLOT_W-1:0]            rd_slot,
     input  [DEFECT_W-1:0]          rd_addr,
     output                         rd_data_valid,    // cycle after rd_valid
     output [SROUND_W-1:0]          rd_round,
     output [STAB_W-1:0]            rd_stab,
     output [RING_SLOTS*DCOUNT_W-1:0] bank_count,     // entries held, at most MAX_DEFECTS
     output [RING_SLOTS-1:0]        bank_overflow);   // a write found the bank full

7.3 Dispatcher to engines
-------------------------

The descriptor and defect fields are shared by all engines, with one valid
per engine. A descriptor is taken by an idle engine (``desc_ready`` high
means idle). The defect stream of the window then follows: one beat per
defect in ascending (round, stabilizer) order with ``def_end`` low, then one
beat with ``def_end`` high and no defect, whose round and stabilizer fields carry no meaning. A window with reasons set sends
the end beat alone. An engine returns its result to the reorder buffer and,
for an A window, both artificial vectors to the dispatcher, then becomes
idle. The dispatcher writes the below vector to the seam before the core
and the above vector to the seam after it, only where that seam belongs to
the same experiment.

.. code-block:: verilog

   module cq_dispatcher #(D, NUM_ENGINES, MAX_DEFECTS, RING_SLOTS) (
     input                          clk, rst_n,
     // segment events (7.2)
     input seg_open_valid, seg_open_seq, seg_open_first, seg_open_index, seg_open_ws, seg_open_wt,
     input seg_close_valid, seg_close_seq, seg_close_rounds, seg_close_last, seg_close_protocol,
     output [RING_SLOTS-1:0]        slot_free,
     // defect store read port and counts (7.2)
     output store_rd_valid, store_rd_slot, store_rd_addr,
     input  store_rd_data_valid, store_rd_round, store_rd_stab,
     input  bank_count, bank_overflow,
     // descriptor
     output [NUM_ENGINES-1:0]       desc_valid,
     input  [NUM_ENGINES-1:0]       desc_ready,
     output                         desc_type,        // WIN_A or WIN_B
     output [SEQ_W-1:0]             desc_seq,         // committed segment
     output [SEGIDX_W-1:0]          desc_index,
     output [WROUND_W-1:0]          desc_rounds,      // 1 .. 3D
     output                         desc_open_below, desc_open_above,
     output [WROUND_W-1:0]          desc_core_first, desc_core_last,
     output [WEIGHT_W-1:0]          desc_ws, desc_wt,
     output                         desc_last,        // committed segment ends its experiment
     output [REASON_W-1:0]          desc_reason,      // nonzero: not decoded
     // defect stream
     output [NUM_ENGINES-1:0]       def_valid,
     input  [NUM_ENGINES-1:0]       def_ready,
     output [WROUND_W-1:0]          def_round,
     output [STAB_W-1:0]            def_stab,
     output                         def_end,
     // artificial vectors from A windows
     input  [NUM_ENGINES-1:0]       art_valid,
     output [NUM_ENGINES-1:0]       art_ready,
     input  [NUM_ENGINES*SEQ_W-1:0] art_seq,
     input  [NUM_ENGINES-1:0]       art_invalid,
     input  [NUM_ENGINES*NUM_STABS-1:0] art_below, art_above,
     // commit from the frame output
     input                          commit_valid,
     input  [SEQ_W-1:0]             commit_seq,
     // status
     output [3:0]                   windows_waiting,
     output [SLOT_W:0]              ring_occupancy);

7.4 Engine slice
----------------

``cq_cluster_engine`` holds the node, cluster, link, edge-support and
fusion tables and contains one ``cq_peeler``. After reset it initializes
its tags and keeps ``desc_ready`` low until that pass ends. Events are
one-cycle pulses for the register counters.

.. code-block:: verilog

   module cq_cluster_engine #(D, CHECK_TYPE, MAX_DEFECTS, RING_SLOTS) (
     input  clk, rst_n,
     input  desc_valid, output desc_ready, /* desc_* fields as 7.3 */
     input  def_valid,  output def_ready,  /* def_round, def_stab, def_end */
     output                  res_valid,
     input                   res_ready,
     output [SEQ_W-1:0]      res_seq,
     output [SEGIDX_W-1:0]   res_index,
     output                  res_type,
     output                  res_last,
     output [NUM_QUBITS-1:0] res_frame,
     output                  res_flip,
     output [REASON_W-1:0]   res_reason,
     output                  art_valid,            // A windows only
     input                   art_ready,
     output [SEQ_W-1:0]      art_seq,
     output                  art_invalid,
     output [NUM_STABS-1:0]  art_below, art_above,
     output                  busy,
     output                  overflow_event, internal_event);

The peeler runs after growth. While it runs, the engine gives it read
ports into the cluster table and the edge support, and the link table for
its search order. ``edge_rd_full`` bit ``d`` is high when the edge of
direction ``d`` of the node exists in the window graph (spatial, boundary
or time-boundary) and is fully grown. ``cl_rd_bedge`` is the lowest
boundary edge as ``{node, direction}``.

.. code-block:: verilog

   module cq_peeler #(D, CHECK_TYPE, MAX_DEFECTS, RING_SLOTS) (
     input                      clk, rst_n,
     input                      start,
     input                      win_type,
     input  [WROUND_W-1:0]      rounds,
     input                      open_below, open_above,
     input  [WROUND_W-1:0]      core_first, core_last,
     input  [DCOUNT_W-1:0]      num_defects,
     output                     busy,          // also high during its tag initialization
     output                     done,          // pulse; results hold until next start
     output [NUM_QUBITS-1:0]    frame,
     output                     flip,
     output [NUM_STABS-1:0]     art_below, art_above,
     output                     internal_error,
     output                     cl_rd_en,
     output [DEFECT_W-1:0]      cl_rd_addr,
     input  [NODE_W-1:0]        cl_rd_node,    // node of the defect
     input  [DEFECT_W-1:0]      cl_rd_parent,  // parent == self at a root
     input                      cl_rd_boundary,
     input  [NODE_W+DIR_W-1:0]  cl_rd_bedge,
     output                     edge_rd_en,
     output [NODE_W-1:0]        edge_rd_node,
     input  [NUM_DIRS-1:0]      edge_rd_full,
     output                     link_wr_en,
     output [NODE_ADDR_W-1:0]   link_wr_addr,
     output [NODE_W-1:0]        link_wr_data,
     output                     link_rd_en,
     output [NODE_ADDR_W-1:0]   link_rd_addr,
     input  [NODE_W-1:0]        link_rd_data);

7.5 Reorder, frame output and registers
---------------------------------------

The reorder buffer takes engine results by slot, one per cycle, lowest
engine first, and presents the head slot (the next sequence number to
commit) to the frame output. The frame output sends the head as
``FRAME_BEATS`` data beats and one status beat, and pulses ``commit``
when the status beat is accepted. The reorder buffer then frees the slot,
and the dispatcher applies the release rules of 6.1.

.. code-block:: verilog

   module cq_commit_reorder #(D, NUM_ENGINES, MAX_DEFECTS, RING_SLOTS) (
     input  clk, rst_n,
     input  [NUM_ENGINES-1:0] res_valid, output [NUM_ENGINES-1:0] res_ready,
     /* res_* fields of 7.4, flattened per engine */
     output head_valid, output [SEQ_W-1:0] head_seq, output [SEGIDX_W-1:0] head_index,
     output head_type, head_last, output [NUM_QUBITS-1:0] head_frame,
     output head_flip, output [REASON_W-1:0] head_reason,
     input  head_commit);

   module cq_frame_out #(D, MAX_DEFECTS, RING_SLOTS) (
     input  clk, rst_n,
     /* head_* inputs as above, head_seq included */
     output head_commit,                       // status beat accepted
     output commit_valid, output [SEQ_W-1:0] commit_seq, output commit_invalid,
     output m_frame_tvalid, input m_frame_tready,
     output [31:0] m_frame_tdata, output m_frame_tlast);

   module cq_apb_regs #(D, CHECK_TYPE, NUM_ENGINES, MAX_DEFECTS, RING_SLOTS) (
     input  clk, rst_n,
     /* s_apb_* port of the Interface Specification */
     output enable, output [WEIGHT_W-1:0] weight_s, weight_t,
     input  busy, input [NUM_ENGINES-1:0] engines_busy,
     input  [SLOT_W:0] ring_occupancy, input [3:0] windows_waiting,
     input  [NUM_ENGINES-1:0] ev_overflow, ev_internal,
     input  ev_bank, ev_protocol, ev_commit, ev_commit_invalid, ev_stall,
     output irq);

7.6 RAM wrappers
----------------

RAMs are instantiated only through ``cq_ram_1rw`` (one port) and
``cq_ram_1r1w`` (one read and one write port), with parameters ``WIDTH``
and ``DEPTH``. Read data appears in the cycle after the read and is held
until the next read. A 1R1W read of the address written in the same cycle
returns the old data. Contents are not reset. The ASAP7 views keep this promise with
a capture register behind the macros, because a macro drives its read data
only in the cycle after the read. A ``cq_ram_1r1w`` with ``HOLD = 0`` gives
its read data in the cycle after the read only. The defect store banks use
it, because the dispatcher's loader registers the word in that cycle.

.. code-block:: verilog

   module cq_ram_1rw  #(WIDTH, DEPTH) (input clk, input en, input we,
     input [$clog2(DEPTH)-1:0] addr, input [WIDTH-1:0] wdata, output [WIDTH-1:0] rdata);
   module cq_ram_1r1w #(WIDTH, DEPTH, HOLD = 1) (input clk, input re,
     input [$clog2(DEPTH)-1:0] raddr, output [WIDTH-1:0] rdata,
     input we, input [$clog2(DEPTH)-1:0] waddr, input [WIDTH-1:0] wdata);

7.7 RAM map and access schedule
-------------------------------

Every table of more than 4,096 bits sits on macros of the ASAP7 platform.
The engine and the peeler use one-port RAMs only (``cq_ram_1rw``), so each
of their tables takes at most one access, a read or a write, in any cycle.
The defect store keeps its 1R1W banks, because ingest writes a bank while
the dispatcher reads another. The next table gives the map at ``D = 17``.
A slice is one cluster engine with its edge support and peeler, and it
holds at most 64 macros. The decoder holds at most 300.

===================== ================ ====================== ===============================
Table                 Wrapper          Entries x bits         Macros
===================== ================ ====================== ===============================
Node                  1RW              7,344 x 18             4 fakeram7_2048x39
Cluster               1RW              1,024 x 85             3 fakeram7_2048x39
Fusion list           1RW              7,344 x 30             4 fakeram7_2048x39
Link                  1RW              7,344 x 14             4 fakeram7_2048x39
Odd lists             2 x 1RW          2 x 2,048 x 10         2 fakeram7_2048x39
Spatial edge banks    4 x 1RW          4 x 4,131 x 12         12 fakeram7_2048x39
Temporal edge banks   2 x 1RW          2 x 3,744 x 12         4 fakeram7_2048x39
Peeler state, toggles 2 x 1RW          7,344 x 12, 7,344 x 9  8 fakeram7_2048x39
Defect store banks    8 x 1R1W         8 x 256 x 52           16 fakeregfile_128x64
===================== ================ ====================== ===============================

The schedule keeps every access pattern inside these limits by the rules
below. Sections 7.8 and 7.9 give the schedule of each unit.

* Edge support. The response follows the request by one cycle, as
  before. Both requesters drive the request node from a register, so the
  bank addresses are formed from flops. A grow request reads the banks in
  its cycle and writes the updated supports back in the next, so the
  engine issues grow requests at most every other cycle and the next read
  of any bank follows the write. No forwarding is needed. Read-only
  requests from the peeler may issue in every cycle. Tag clears write the
  banks alone.
* Odd lists. The list being read and the list being written are always
  the two different halves, so each half is one RAM with one access per
  cycle.
* Link table. The engine's frontier walk reads the link of the current
  node and appends to the kept list in alternate cycles. The peeler drives
  ``link_rd_en`` and ``link_wr_en`` never in the same cycle, and the
  engine maps both onto the one port during peeling.
* Peeler state. The search and the peel walk share one port between reads
  of node state and writes of visits and marks. Where a read can meet a
  write to the same entry that is still in flight, the write is forwarded.
* Ownership. The engine gives the peeler the cluster, edge and link ports
  only while the peeler runs, and drives no access of its own then, so the
  two never meet on a table.

No cycle runs from one RAM's read data through compare, select and address
arithmetic into another RAM's address. Such a path is cut by a register,
and the cycle it costs is part of the schedule.

7.8 Engine schedule
-------------------

The engine runs one phase at a time, and each phase owns the tables it
uses. After reset it runs the tag initialization, and for each decoded
window it runs the scrub, the load, growth rounds of scan and fusion, and
the peel handover. A window with reasons set only takes its end beat. Every
table address is taken from a register, with one exception: during a root
walk the parent pointer read from the cluster table is the next address of
the same table, through one compare and a select and with no arithmetic.

The phases use the tables as the next table shows (R read, W write).

============ ======================== ====== ======= ==== ====== ========= ==========
Phase        Cycles                   Node   Cluster Link Fusion Odd lists Edge banks
============ ======================== ====== ======= ==== ====== ========= ==========
Init         one per node             W      .       .    .      .         W (clear)
Scrub        29 at ``D = 17``         W      .       .    .      .         W (clear)
Load         one per defect beat      W      W       .    .      W         .
Scan         see below                .      R, W    R, W W      R, W      R, W
Fusion       see below                R, W   R, W    W    R      W         .
Peel         until the peeler is done .      R       R, W .      .         R
============ ======================== ====== ======= ==== ====== ========= ==========

The load writes the node entry, the cluster entry and the odd-list entry
of each defect in the cycle of its beat. Past ``MAX_DEFECTS`` defects it
accepts the remaining beats without a write and with the count held, and
the window goes from the end beat straight to its result with the overflow
reason, without growth or peel.

The scan of a growth round reads the odd list of the round and walks the
frontier of every odd root it finds. Its steps are given in the next table.
A skipped list entry costs two cycles (Head and Check), and a walked
cluster costs two cycles per frontier node and three more. A cluster entry
holds two seen bits, one per round parity. End sets the bit of the current
round and clears the other, and a union clears both. Check skips an entry
whose root is not odd or whose bit of the current round is set, so a root
named twice in one list is walked once and an odd root is walked in every
round.

====== ============================ ==================================================
Step   Cycles                       Accesses
====== ============================ ==================================================
Fetch  one per round and restart    odd list read of the entry
Latch  one per round and restart    none, the entry goes to a register
Head   one per entry                cluster read of the entry, odd list read of the next entry
Check  one per entry                none, the header is tested for root, odd and seen
Grow   one per frontier node        edge grow request (banks read), link read of the node
Step   one per frontier node        banks written back, link write and fusion write of the node before
End    one per walked cluster       cluster write of the header, link write and fusion write of the last node, odd list append
====== ============================ ==================================================

The link table is read only in Grow cycles and written only in Step and End
cycles. The response of each node is therefore held for one step, and the
node is appended to the kept list and to the fusion list in the next Step or
End cycle. The edge banks are read in Grow and written back in the next
cycle, so grow requests are two cycles apart.

The fusion of a growth round reads the fusion list and handles each newly
full direction of each entry in the steps of the next table.

====== ============================ ==================================================
Step   Cycles                       Accesses
====== ============================ ==================================================
Next   one per round                fusion list read of the first entry
Entry  one per entry                fusion list read of the next entry
Dir    one per edge                 cluster read at the entry's cluster index
Root A one per parent step          cluster read of the parent, or the boundary write at the root, node read of the far end
Meet   one per node edge            none, the node entry goes to registers
Join   one per added node           node write, link write at the tail, cluster write
Read B one per edge to a cluster    cluster read at the node's cluster index
Root B one per parent step          cluster read of the parent
Union  one per edge to a cluster    node write (path compression), cluster write of the winner, link write, odd list append
Loser  one per union                cluster write of the loser
====== ============================ ==================================================

Every read is used, or captured in a register, in the cycle after it, so
the schedule does not rely on a RAM holding its read data. When a round
scans no odd root, the engine starts the peeler in the next cycle. From then on the peeler drives the cluster read port, the edge
request and the link port, and the engine drives none of them. The peeler's
``link_rd_en`` and ``link_wr_en`` select the read or the write of the one
link port, and the two are never high in the same cycle.

The schedule handles the following hazards.

* Read of an entry whose write is in flight. The edge banks are written in
  the cycle after a grow request, and the next request comes later, so it
  reads the new support. The walk writes the link of a kept node only after
  that node has been read, so no append changes a link still to be walked.
  The header of a walked cluster is written in End before the next Head, so
  a later entry naming the same root sees its seen bit and is skipped. A
  root walk reads entries written in earlier cycles. The two odd lists are
  read and written in different halves, and the fusion list is written only
  by the scan and read only by the fusion.
* Peeler and engine on a shared table. The phase register selects the
  owner of every port, so the two never access a table in the same cycle.
  The bound checker asserts that the peeler never reads and writes the link
  table in one cycle and that no edge bank is read and written in one
  cycle.
* Stall in mid-window. With ``def_valid`` low the engine waits in the load
  with no table access, because each defect is written in the cycle of its
  beat. With ``res_ready`` or ``art_ready`` low it holds its results and
  accesses no table. Scan, fusion and peel depend on no handshake and never
  stall.
* Reset in mid-window. Every phase register returns to the tag
  initialization, and the response stage of the edge support is emptied.
  The initialization rewrites tag 0 into every node and edge entry, and the
  peeler clears its own state, so a write cut short by the reset leaves no
  entry with a live tag. The cluster, link, fusion and odd list tables are
  not cleared, because a window reads no entry of them that it has not
  written.

7.9 Peeler schedule
-------------------

The peeler keeps two one-port tables of ``NUM_NODES`` entries, addressed
like the node table. The state table holds ``{tag, visited, parent
direction}`` (12 bits). The toggle table holds ``{tag, bit}`` (9 bits),
where the bit is the defect mark of the node XOR the parities of its marked
children. At ``D = 17`` each table takes 4 fakeram7_2048x39, so the peeler
holds 8. An entry whose tag is not the current one reads as not visited
and not marked. The next table gives the accesses of each phase of a
window.

========== ============================ ================================ ============================
Phase      State table                  Toggle table                     Engine ports
========== ============================ ================================ ============================
Scrub      one write (tag 0) per cycle  one write (tag 0) per cycle      none
Search     test, seed and scan reads,   one mark write per defect        cluster, edge and link
           visit writes
Walk       one read per node            one read per node, one read and  link read per node
                                        one write per odd parent
========== ============================ ================================ ============================

After reset both tables get tag 0 in every entry, one entry per cycle,
while ``busy`` is high. The scrub rewrites the same slice of both tables.
The mark of a defect is written two cycles after the forest reads the
defect's cluster entry ahead of its visited test. Every defect is read
once before the search ends, so every mark is in place before the walk.
No read data is used later than the cycle after its read, so the schedule
does not rely on the read-data hold of section 7.6.

A node found unvisited passes through the stages in the next table, one
cycle each. Every RAM address and every edge request node in them comes
from a register.

===== ======================================================================
Cycle Step
===== ======================================================================
c     Visit check on the state read data and push decision
c+1   Visit write of the state entry and of the link entry at the queue
      tail. Edge request of the node if it was loaded from an idle queue
c+2   Edge response. The directions still to try enter the scan queue
c+3   State read of the neighbour in the first such direction
c+4   Visit check of that neighbour
===== ======================================================================

Nodes are expanded in the order they were visited. A pushed node enters an
eight-entry local queue only when no node waits in the link table alone,
and otherwise it waits there too. The local queue is refilled from the
link table in visit order, in cycles without a visit write. The edge
request register is loaded from the local queue or, when both queues are
empty, from the node being pushed, so at most one request issues per
cycle. The state table port goes to the visit write
first, then to a seed read, then to a scan read. A visited test of the
forest takes a cycle that none of these takes.

The forest tests the defects in index order and skips a defect that is, or
whose parent is, one of the last 16 defects known to belong to a started
tree (its first defect and its root).
The test of a defect waits until the search is empty (both queues, the
scan queue and every stage above), unless the defect is its own cluster
root and no tree of the running search has that root. Such a defect cannot
be reached by the running search, so its tree joins it. No test is issued
while a parent walk runs or a seed waits for the port, so the root of a
new tree is among the running trees before the next test. Every tree of
the running search (at most 16) keeps its root until the search is empty,
so no cluster gets two trees. The parent walk of the
cluster table starts one cycle after the test that finds an unvisited
defect that is not its own root. An own root without the boundary flag,
found unvisited by a test, enters the visit check directly with that
test's read data. Every other tree starts with a seed read: of the node of
the cluster's lowest boundary edge, with that edge's direction as the
parent direction, when the cluster touched the boundary, and of the node
of the tested defect otherwise.

Two paths run from read data to the next access of the same table. The
parent walk uses the parent read from the cluster table as its next
address, through one compare and a select. A visited test that finds an
unvisited defect holds back the test that would follow it, through the tag
compare, so that the new tree is known before the next defect is tested.

The walk reads the visit order backwards from the link table into a
four-entry queue, and issues a link read only against free queue space. A
node leaves the queue with a state read and a toggle read in the same
cycle, and it is peeled in the next cycle. The toggles of one parent are
summed in an accumulator, because the children of a node are contiguous in
the visit order (roots of other trees may sit between them, and a root
toggles nothing). When a new parent takes the accumulator and the old
parity is odd, the toggle entry of the old parent is read in the next cycle
and written back with its bit inverted in the cycle after. The next node
leaves the queue only when no such update is running, and a second update
decided meanwhile waits in a one-entry queue.

A read returns the entry as written before its cycle. The only write it
can miss is the one decided from the read before it, so each consumer
corrects for that write:

* The visit check and the visited test treat a node as visited when the
  visit write in their cycle has the same address.
* The walk inverts the stored bit of a node when the accumulator holds the
  node with odd parity, and again when the update reading in the peel cycle
  has the same address.

The peeler and the engine never meet on a table. The engine drives no
access of its own on the cluster, edge and link tables while ``busy`` is
high, and only the peeler uses its own two tables. ``link_rd_en`` and
``link_wr_en`` are never high in the same cycle. The peeler has no stall
input. Its internal waits (a visit write ahead of a read, a toggle update
ahead of a node) delay the next access and lose no data, and the results
are held from ``done`` to the next ``start``. A reset in mid-window returns
every control register to idle, and the tag pass runs again before
``busy`` falls, so no entry of the aborted window reads as current.

8 Generation tags
=================

An engine table entry carries an 8-bit tag. Tag 0 means expired and never
names a window. Windows take tags 1 to 255 in turn. An entry whose tag is
not the current one reads as its initial value. After reset the engine and
the peeler write tag 0 into every entry and stay busy until that pass ends.
Before each load, while nothing else uses the tables, a scrubber rewrites
with tag 0 every entry of a fixed slice of each tagged table whose tag is
not the current one. There are at most 254 slices, so every entry is
rewritten before the tag counter comes back to its tag. The tag counter and
the slice pointer advance together, once for each window that runs a load,
overflowed windows included. A window dispatched with reasons set takes no
tag and runs no scrub.

9 Cycle budget
==============

A segment lasts ``D * 400`` cycles at one round per microsecond. The binding
chain at ``p = q = 1%`` is A_k, then B_(k-1), then both status beats, which
must finish within 30,000 cycles of A_k becoming ready. The reference model
counts per window the loaded defects, growth rounds, frontier visits, newly
full edges and cluster nodes. The next table gives the mean and the maximum
of these counts at ``D = 17`` over 500 A and 400 B windows per row
(``make -C dv/model model-budget``). The A figures include the shorter first
and last windows of each experiment.

============ ============ ============= =============== ============= =============
p = q, Ws,Wt Defects A/B  Growth rounds Frontier visits Newly full    Cluster nodes
============ ============ ============= =============== ============= =============
0.5%, 2,2    179/264 A    4.3/8 A       390/572 A       177/357 A     239/374 A
             68/100 B     4.0/8 B       146/292 B       63/257 B      87/198 B
1%, 2,2      349/475 A    5.4/12 A      801/1134 A      434/833 A     522/818 A
             132/170 B    4.7/12 B      299/536 B       155/411 B     190/344 B
1%, 4,4      349/475 A    10.9/24 A     1601/2268 A     434/833 A     522/818 A
1%, 1,4      349/475 A    8.8/14 A      2147/3900 A     2113/3434 A   1574/2393 A
2%, 2,2      667/892 A    8.0/20 A      1819/3218 A     1343/2801 A   1295/2186 A
             252/310 B    6.6/20 B      683/1788 B      486/1543 B    474/941 B
============ ============ ============= =============== ============= =============

The engine's part of a window runs from the accepted descriptor to the
peel start, with the steps of section 7.8. Load cycles that wait for
``def_valid`` are not counted. In the model's counts of the window it takes
at most the following number of cycles::

   4 * defects + 6 * frontier visits + 12 * newly full + 6 * growth rounds + 100

The constants are measured maxima rounded up with a margin. The engine
tests at ``D = 5`` and ``D = 17`` (the runs ``engine_d5z_all``,
``engine_d5z-m32_all``, ``engine_d17z_all`` and ``engine_d17z_budget`` of
``dv/Makefile``) send 2,957 windows, of which 2,679 reach the peeler. The
coefficients 3, 5, 10 and 4 cover every peeled window with a fixed term of
67, and no window uses more than 81% of the bound above. The bound engine
checker asserts the bound at every peel start, in the RTL's own counts of
loaded defects, grow requests, newly full directions and scan rounds that
found an odd root. In 133 of the 850 peeled ``D = 17`` windows the RTL made
up to 25 more grow requests than the model counts visits, with the same
results, so the checked bound is slightly looser there. These figures are
measured by ``make -C dv engine-budget``. A defect costs one load cycle
and, walked as a one-node cluster in the first round, five more.

The peeler's part runs from the peel start to ``done``, with the schedule
of section 7.9, and takes at most the following number of cycles::

   9 * cluster nodes + 2 * defects + 100

The constants are measured maxima rounded up with a margin, and no window
of the same 2,679 peeled engine-test windows uses more than 79% of the
bound. The bound peeler checker asserts it at every ``done``, with the
nodes visited by the search as the cluster nodes, which is the model's
count. The node term covers up to six scan reads and the visit write of a
node in a dense cluster, and its state, toggle and update accesses in the
walk. The defect term covers the visited tests and the root walks.

The throughput and chain figures
are claimed at ``Ws = Wt = 2``. The largest A_k plus B_(k-1) chain over a
40-segment run at 1% is 17,661 cycles (``make perf-throughput``), against
the 30,000-cycle budget.
