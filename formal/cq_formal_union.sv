// ============================================================================
// cq_formal_union.sv : union-find invariants of the fusion steps
// ============================================================================

// The engine starts in any fusion state, with its tables and registers in
// any state that meets the invariants of that state, and the proof shows
// by induction that every fusion step keeps them. The obs_* inputs are
// tied to nets inside the engine by the proof script.
module cq_formal_union #(
    parameter integer D           = 3,
    parameter integer CHECK_TYPE  = 0,
    parameter integer MAX_DEFECTS = 4,
    parameter integer RING_SLOTS  = 4
) (
    clk,
    desc_valid,
    desc_type,
    desc_seq,
    desc_index,
    desc_rounds,
    desc_open_below,
    desc_open_above,
    desc_core_first,
    desc_core_last,
    desc_ws,
    desc_wt,
    desc_last,
    desc_reason,
    def_valid,
    def_round,
    def_stab,
    def_end,
    res_ready,
    art_ready,
    obs_state,
    obs_cur_tag,
    obs_def_count,
    obs_rounds,
    obs_fu_idx,
    obs_fu_len,
    obs_fu_node,
    obs_fu_mask,
    obs_fu_hint,
    obs_fu_bnd,
    obs_fu_other,
    obs_pick_bnd,
    obs_pick_other,
    obs_walk_cur,
    obs_root_a,
    obs_root_b,
    obs_entry_a,
    obs_entry_b,
    obs_ptr_m,
    obs_winner,
    obs_loser,
    obs_rsp_grow,
    obs_cl_en,
    obs_cl_we,
    obs_cl_wdata,
    obs_cl_rdata,
    obs_node_en,
    obs_node_we,
    obs_node_rdata,
    obs_fl_rdata,
    obs_cl_table,
    obs_node_table,
    obs_fusion_list
);

  `include "cq_defs.vh"
  `include "cq_engine_layout.vh"

  localparam integer FCOUNT_W = NODE_ADDR_W + 1;
  localparam integer DEPTH_W = DCOUNT_W;

  // verilog_format: off
  input                                    clk;
  input                                    desc_valid;
  input       [SEQ_W-1:0]                  desc_seq;
  input                                    desc_type;
  input       [SEGIDX_W-1:0]               desc_index;
  input       [WROUND_W-1:0]               desc_rounds;
  input                                    desc_open_below;
  input                                    desc_open_above;
  input       [WROUND_W-1:0]               desc_core_first;
  input       [WROUND_W-1:0]               desc_core_last;
  input       [WEIGHT_W-1:0]               desc_ws;
  input       [WEIGHT_W-1:0]               desc_wt;
  input                                    desc_last;
  input       [REASON_W-1:0]               desc_reason;
  input                                    def_valid;
  input       [WROUND_W-1:0]               def_round;
  input       [STAB_W-1:0]                 def_stab;
  input                                    def_end;
  input                                    res_ready;
  input                                    art_ready;
  input       [4:0]                        obs_state;
  input       [TAG_W-1:0]                  obs_cur_tag;
  input       [DCOUNT_W-1:0]               obs_def_count;
  input       [WROUND_W-1:0]               obs_rounds;
  input       [FCOUNT_W-1:0]               obs_fu_idx;
  input       [FCOUNT_W-1:0]               obs_fu_len;
  input       [NODE_W-1:0]                 obs_fu_node;
  input       [NUM_DIRS-1:0]               obs_fu_mask;
  input       [DEFECT_W-1:0]               obs_fu_hint;
  input                                    obs_fu_bnd;
  input       [NODE_W-1:0]                 obs_fu_other;
  input                                    obs_pick_bnd;
  input       [NODE_W-1:0]                 obs_pick_other;
  input       [DEFECT_W-1:0]               obs_walk_cur;
  input       [DEFECT_W-1:0]               obs_root_a;
  input       [DEFECT_W-1:0]               obs_root_b;
  input       [CL_W-1:0]                   obs_entry_a;
  input       [CL_W-1:0]                   obs_entry_b;
  input       [DEFECT_W-1:0]               obs_ptr_m;
  input       [DEFECT_W-1:0]               obs_winner;
  input       [DEFECT_W-1:0]               obs_loser;
  input                                    obs_rsp_grow;
  input                                    obs_cl_en;
  input                                    obs_cl_we;
  input       [CL_W-1:0]                   obs_cl_wdata;
  input       [CL_W-1:0]                   obs_cl_rdata;
  input                                    obs_node_en;
  input                                    obs_node_we;
  input       [NODE_ENTRY_W-1:0]           obs_node_rdata;
  input       [FUSION_W-1:0]               obs_fl_rdata;
  input       [MAX_DEFECTS*CL_W-1:0]       obs_cl_table;
  input       [NUM_NODES*NODE_ENTRY_W-1:0] obs_node_table;
  input       [NUM_NODES*FUSION_W-1:0]     obs_fusion_list;
  // verilog_format: on

  // engine states, as in cq_cluster_engine
  localparam [4:0] ST_LIST = 5'd5;
  localparam [4:0] ST_FNEXT = 5'd10;
  localparam [4:0] ST_FENTRY = 5'd11;
  localparam [4:0] ST_FDIR = 5'd12;
  localparam [4:0] ST_FROOT_A = 5'd13;
  localparam [4:0] ST_FMEET = 5'd14;
  localparam [4:0] ST_FROOT_B = 5'd15;
  localparam [4:0] ST_FUNION = 5'd16;
  localparam [4:0] ST_FLOSER = 5'd17;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  wire                  desc_ready;
  wire                  def_ready;
  wire                  res_valid;
  wire [     SEQ_W-1:0] res_seq;
  wire [  SEGIDX_W-1:0] res_index;
  wire                  res_type;
  wire                  res_last;
  wire [NUM_QUBITS-1:0] res_frame;
  wire                  res_flip;
  wire [  REASON_W-1:0] res_reason;
  wire                  art_valid;
  wire [     SEQ_W-1:0] art_seq;
  wire                  art_invalid;
  wire [ NUM_STABS-1:0] art_below;
  wire [ NUM_STABS-1:0] art_above;
  wire                  busy;
  wire                  overflow_event;
  wire                  internal_event;

  // Reset stays high, so every register of the engine starts free.
  cq_cluster_engine #(
      .D          (D),
      .CHECK_TYPE (CHECK_TYPE),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) dut (
      .clk            (clk),
      .rst_n          (1'b1),
      .desc_valid     (desc_valid),
      .desc_ready     (desc_ready),
      .desc_type      (desc_type),
      .desc_seq       (desc_seq),
      .desc_index     (desc_index),
      .desc_rounds    (desc_rounds),
      .desc_open_below(desc_open_below),
      .desc_open_above(desc_open_above),
      .desc_core_first(desc_core_first),
      .desc_core_last (desc_core_last),
      .desc_ws        (desc_ws),
      .desc_wt        (desc_wt),
      .desc_last      (desc_last),
      .desc_reason    (desc_reason),
      .def_valid      (def_valid),
      .def_ready      (def_ready),
      .def_round      (def_round),
      .def_stab       (def_stab),
      .def_end        (def_end),
      .res_valid      (res_valid),
      .res_ready      (res_ready),
      .res_seq        (res_seq),
      .res_index      (res_index),
      .res_type       (res_type),
      .res_last       (res_last),
      .res_frame      (res_frame),
      .res_flip       (res_flip),
      .res_reason     (res_reason),
      .art_valid      (art_valid),
      .art_ready      (art_ready),
      .art_seq        (art_seq),
      .art_invalid    (art_invalid),
      .art_below      (art_below),
      .art_above      (art_above),
      .busy           (busy),
      .overflow_event (overflow_event),
      .internal_event (internal_event)
  );


  // ==========================================================================
  // Table views
  // ==========================================================================

  // Between the two writes of a union the loser is still a root in the
  // table, so the invariants are taken with its parent already moved.
  wire                  unite_pending = (obs_state == ST_FLOSER);
  wire [  DEFECT_W-1:0] parent          [0:MAX_DEFECTS-1];
  wire [  DCOUNT_W-1:0] size            [0:MAX_DEFECTS-1];
  wire                  parity          [0:MAX_DEFECTS-1];
  wire                  boundary        [0:MAX_DEFECTS-1];
  wire                  loaded          [0:MAX_DEFECTS-1];
  wire [      CL_W-1:0] cl_entry        [0:MAX_DEFECTS-1];
  wire                  node_bad        [0:NUM_NODES-1];
  wire [NODE_ENTRY_W-1:0] node_entry    [0:NUM_NODES-1];
  wire                  fusion_ok       [0:NUM_NODES-1];

  function node_ok;
    input [NODE_W-1:0] node;
    begin
      node_ok = (node[NODE_W-1:STAB_W] < obs_rounds) && (node[STAB_W-1:0] < NUM_STABS);
    end
  endfunction

  function [NODE_ADDR_W-1:0] node_addr;
    input [NODE_W-1:0] node;
    begin
      node_addr = node[NODE_W-1:STAB_W] * NUM_STABS + node[STAB_W-1:0];
    end
  endfunction

  function entry_ok;
    input [FUSION_W-1:0] entry;
    begin
      entry_ok = (entry[DEFECT_W-1:0] < obs_def_count)
          && (entry[DEFECT_W+:NUM_DIRS] != {NUM_DIRS{1'b0}})
          && node_ok(entry[DEFECT_W+NUM_DIRS+:NODE_W]);
    end
  endfunction

  genvar index;

  generate
    for (index = 0; index < MAX_DEFECTS; index = index + 1) begin : g_defect
      assign cl_entry[index] = obs_cl_table[index*CL_W+:CL_W];
      assign parent[index] = (unite_pending && obs_loser == index) ? obs_winner
          : obs_cl_table[index*CL_W+CL_PARENT+:DEFECT_W];
      assign size[index] = obs_cl_table[index*CL_W+CL_SIZE+:DCOUNT_W];
      assign parity[index] = obs_cl_table[index*CL_W+CL_PARITY];
      assign boundary[index] = obs_cl_table[index*CL_W+CL_BOUNDARY];
      assign loaded[index] = (index < obs_def_count);
    end
    for (index = 0; index < NUM_NODES; index = index + 1) begin : g_node
      assign node_entry[index] = obs_node_table[index*NODE_ENTRY_W+:NODE_ENTRY_W];
      assign node_bad[index] = (node_entry[index][DEFECT_W+:TAG_W] == obs_cur_tag)
          && (node_entry[index][DEFECT_W-1:0] >= obs_def_count);
      assign fusion_ok[index] = entry_ok(obs_fusion_list[index*FUSION_W+:FUSION_W]);
    end
  endgenerate

  // ==========================================================================
  // Table invariants
  // ==========================================================================

  // Each chain is followed for MAX_DEFECTS - 1 steps, which reaches the
  // root of any chain that has one. Every value is a net, because the slang
  // front end did not build the same logic from the loops of an always
  // block.
  localparam integer STEPS = MAX_DEFECTS - 1;

  wire [DEFECT_W-1:0] cursor     [0:MAX_DEFECTS-1][0:STEPS];
  wire [ DEPTH_W-1:0] depth      [0:MAX_DEFECTS-1][0:STEPS];
  wire [DEFECT_W-1:0] root_of    [0:MAX_DEFECTS-1];
  wire [ DEPTH_W-1:0] depth_of   [0:MAX_DEFECTS-1];
  wire [DCOUNT_W-1:0] count      [0:MAX_DEFECTS-1][0:MAX_DEFECTS];
  wire                bound_seen [0:MAX_DEFECTS-1][0:MAX_DEFECTS];
  wire [DCOUNT_W-1:0] members    [0:MAX_DEFECTS-1];
  wire                bound_any  [0:MAX_DEFECTS-1];
  wire                defect_ok  [0:MAX_DEFECTS];
  wire                root_ok    [0:MAX_DEFECTS];
  wire                node_ok_to [0:NUM_NODES];
  wire                list_ok_to [0:NUM_NODES];

  genvar step;
  genvar member;

  generate
    for (index = 0; index < MAX_DEFECTS; index = index + 1) begin : g_chain
      assign cursor[index][0] = index;
      assign depth[index][0]  = {DEPTH_W{1'b0}};
      for (step = 0; step < STEPS; step = step + 1) begin : g_step
        wire moves = (parent[cursor[index][step]] != cursor[index][step]);
        assign cursor[index][step+1] = moves ? parent[cursor[index][step]] : cursor[index][step];
        assign depth[index][step+1]  = depth[index][step] + moves;
      end
      assign root_of[index]  = cursor[index][STEPS];
      assign depth_of[index] = depth[index][STEPS];
    end

    for (index = 0; index < MAX_DEFECTS; index = index + 1) begin : g_members
      assign count[index][0]      = {DCOUNT_W{1'b0}};
      assign bound_seen[index][0] = 1'b0;
      for (member = 0; member < MAX_DEFECTS; member = member + 1) begin : g_member
        wire in_cluster = loaded[member] && (root_of[member] == index);
        assign count[index][member+1]      = count[index][member] + in_cluster;
        assign bound_seen[index][member+1] = bound_seen[index][member] | (in_cluster & boundary[member]);
      end
      assign members[index]   = count[index][MAX_DEFECTS];
      assign bound_any[index] = bound_seen[index][MAX_DEFECTS];
    end

    // Parents name loaded defects, and every chain ends at a root in fewer
    // steps than the root has members. Size, parity and boundary of a root
    // are those of its members, each defect being odd.
    assign defect_ok[0] = 1'b1;
    assign root_ok[0]   = 1'b1;
    for (index = 0; index < MAX_DEFECTS; index = index + 1) begin : g_check
      wire is_root = (parent[index] == index);
      wire chain_good = (parent[index] < obs_def_count)
          && (parent[root_of[index]] == root_of[index])
          && (depth_of[index] < size[root_of[index]]);
      wire root_good = (size[index] == members[index]) && (parity[index] == members[index][0])
          && (boundary[index] == bound_any[index]);
      assign defect_ok[index+1] = defect_ok[index] && (!loaded[index] || chain_good);
      assign root_ok[index+1]   = root_ok[index] && (!loaded[index] || !is_root || root_good);
    end

    // A node of the window names a loaded defect. The fusion list names
    // nodes of the window with newly full edges, each with a loaded defect
    // of its cluster.
    assign node_ok_to[0] = 1'b1;
    assign list_ok_to[0] = 1'b1;
    for (index = 0; index < NUM_NODES; index = index + 1) begin : g_tables
      assign node_ok_to[index+1] = node_ok_to[index] && !node_bad[index];
      assign list_ok_to[index+1] = list_ok_to[index] && fusion_ok[index];
    end
  endgenerate

  wire def_count_ok = (obs_def_count != {DCOUNT_W{1'b0}}) && (obs_def_count <= MAX_DEFECTS);
  wire chains_ok = def_count_ok && defect_ok[MAX_DEFECTS];
  wire roots_ok = root_ok[MAX_DEFECTS];
  wire nodes_ok = node_ok_to[NUM_NODES];
  wire list_ok = list_ok_to[NUM_NODES];

  // ==========================================================================
  // Register invariants of each fusion state
  // ==========================================================================

  wire fusing = (obs_state >= ST_FNEXT) && (obs_state <= ST_FLOSER);
  wire is_root_a = (obs_root_a < obs_def_count) && (parent[obs_root_a] == obs_root_a);
  wire is_root_b = (obs_root_b < obs_def_count) && (parent[obs_root_b] == obs_root_b);
  wire entry_a_ok = is_root_a && (obs_entry_a == cl_entry[obs_root_a]);
  wire entry_b_ok = is_root_b && (obs_entry_b == cl_entry[obs_root_b]);
  wire walk_ok = (obs_walk_cur < obs_def_count) && (obs_cl_rdata == cl_entry[obs_walk_cur]);
  wire edge_ok = (obs_fu_hint < obs_def_count) && node_ok(obs_fu_node)
      && (obs_fu_bnd || node_ok(obs_fu_other));
  wire [DEFECT_W-1:0] lose_old = (obs_loser == obs_root_a) ? obs_root_b : obs_root_a;
  reg state_ok;

  always @(*) begin
    case (obs_state)
      ST_FNEXT: state_ok = 1'b1;
      ST_FENTRY: state_ok = entry_ok(obs_fl_rdata);
      ST_FDIR:
      state_ok = (obs_fu_mask != {NUM_DIRS{1'b0}}) && (obs_fu_hint < obs_def_count)
          && node_ok(obs_fu_node);
      ST_FROOT_A: state_ok = edge_ok && walk_ok;
      ST_FMEET:
      state_ok = edge_ok && !obs_fu_bnd && entry_a_ok
          && (obs_node_rdata == node_entry[node_addr(obs_fu_other)]);
      ST_FROOT_B:
      state_ok = edge_ok && !obs_fu_bnd && entry_a_ok && walk_ok && (obs_ptr_m < obs_def_count);
      ST_FUNION:
      state_ok = edge_ok && !obs_fu_bnd && entry_a_ok && entry_b_ok
          && (obs_ptr_m < obs_def_count);
      // the winner holds the merged entry, the loser its entry before
      ST_FLOSER:
      state_ok = edge_ok && (obs_root_a != obs_root_b) && (obs_root_a < obs_def_count)
          && (obs_root_b < obs_def_count) && (obs_winner != obs_loser)
          && (obs_winner == lose_old) && (obs_loser == obs_root_a || obs_loser == obs_root_b)
          && (cl_entry[obs_loser] == ((obs_loser == obs_root_a) ? obs_entry_a : obs_entry_b));
      default: state_ok = 1'b1;
    endcase
  end

  // window registers
  reg window_ok;

  always @(*) begin
    window_ok = 1'b1;
    if (obs_cur_tag == {TAG_W{1'b0}}) window_ok = 1'b0;
    if (obs_rounds == {WROUND_W{1'b0}}) window_ok = 1'b0;
    if (obs_rounds > WIN_ROUNDS) window_ok = 1'b0;
    if (obs_fu_idx > obs_fu_len) window_ok = 1'b0;
    if (obs_fu_len > NUM_NODES) window_ok = 1'b0;
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
    if (first) begin
      assume (window_ok);
      assume (chains_ok);
      assume (roots_ok);
      assume (nodes_ok);
      assume (list_ok);
      assume (state_ok);
    end
  end

  always @(*) begin
    // Growth and scan are outside this proof, so the engine stays in
    // fusion. A pass that ends goes to the list scan, which cuts the trace.
    assume (fusing);

    // The edge support answers a request one cycle later, and no fusion
    // state issues one.
    assume (!obs_rsp_grow);

    // an edge that is not a boundary edge ends at a node of the window
    if ((obs_state == ST_FENTRY || obs_state == ST_FDIR) && !obs_pick_bnd)
      assume (node_ok(obs_pick_other));
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================

  always @(posedge clk) begin
    if (!first) begin
      assert (window_ok);
      assert (chains_ok);
      assert (roots_ok);
      assert (nodes_ok);
      assert (list_ok);
      assert (state_ok);
      // busy, with no result and no defect taken while it fuses
      assert (busy && !res_valid && !art_valid && !def_ready && !desc_ready);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  wire cl_write = obs_cl_en && obs_cl_we;
  wire [DCOUNT_W-1:0] write_size = obs_cl_wdata[CL_SIZE+:DCOUNT_W];
  reg [4:0] state_q = 5'd0;

  always @(posedge clk) state_q <= obs_state;

  always @(posedge clk) begin
    if (!first) begin
      // a union that adds to a cluster of two or more
      cover (obs_state == ST_FUNION && cl_write && write_size >= 3);
      // a node pointer moved to the root of its cluster
      cover (obs_state == ST_FUNION && obs_node_en && obs_node_we && obs_ptr_m != obs_root_b);
      // the parent of the loser moved to the winner
      cover (obs_state == ST_FLOSER && cl_write);
      // a boundary reached, a node joined, a find of two steps
      cover (obs_state == ST_FROOT_A && cl_write);
      cover (obs_state == ST_FMEET && cl_write);
      cover (obs_state == ST_FROOT_B && state_q == ST_FROOT_B);
      // the next edge after a union
      cover (obs_state == ST_FENTRY && state_q == ST_FLOSER);
    end
  end

endmodule
