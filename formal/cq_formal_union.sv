// ============================================================================
// cq_formal_union.sv : union-find invariants of the fusion steps
// ============================================================================

// The fusion unit starts in any state of a pass, with its registers and
// the tables in any state that meets the invariants of that state, and the
// proof shows by induction that every step keeps them. The tables are
// behavioural one-port RAMs of the harness. The obs_* inputs are tied to
// registers inside the unit by the proof script.
module cq_formal_union #(
    parameter integer D           = 3,
    parameter integer CHECK_TYPE  = 0,
    parameter integer MAX_DEFECTS = 4,
    parameter integer RING_SLOTS  = 4
) (
    clk,
    cur_tag,
    rounds,
    fusion_len,
    def_count,
    append_addr,
    fusion_flat,
    obs_state,
    obs_fu_idx,
    obs_pre_entry,
    obs_fetch_pending,
    obs_fetch_data,
    obs_fu_node,
    obs_fu_mask,
    obs_fu_hint,
    obs_fu_bnd,
    obs_fu_other,
    obs_walk,
    obs_ptr,
    obs_root_a,
    obs_root_b,
    obs_entry_a,
    obs_entry_b,
    obs_winner,
    obs_loser,
    obs_pick_bnd,
    obs_pick_other
);

  `include "cq_defs.vh"
  `include "cq_engine_layout.vh"

  localparam integer FCOUNT_W = NODE_ADDR_W + 1;
  localparam integer LIST_ADDR_W = DEFECT_W + 2;
  localparam integer DEPTH_W = DCOUNT_W;
  localparam integer STEPS = MAX_DEFECTS - 1;
  localparam integer FU_W = 4;

  // verilog_format: off
  input                        clk;
  input      [TAG_W-1:0]       cur_tag;
  input      [WROUND_W-1:0]    rounds;
  input      [FCOUNT_W-1:0]    fusion_len;
  input      [DCOUNT_W-1:0]    def_count;
  input      [LIST_ADDR_W-1:0] append_addr;
  input      [NUM_NODES*FUSION_W-1:0] fusion_flat;
  input      [FU_W-1:0]        obs_state;
  input      [FCOUNT_W-1:0]    obs_fu_idx;
  input                        obs_pre_entry;
  input                        obs_fetch_pending;
  input      [FUSION_W-1:0]    obs_fetch_data;
  input      [NODE_W-1:0]      obs_fu_node;
  input      [NUM_DIRS-1:0]    obs_fu_mask;
  input      [DEFECT_W-1:0]    obs_fu_hint;
  input                        obs_fu_bnd;
  input      [NODE_W-1:0]      obs_fu_other;
  input      [DEFECT_W-1:0]    obs_walk;
  input      [DEFECT_W-1:0]    obs_ptr;
  input      [DEFECT_W-1:0]    obs_root_a;
  input      [DEFECT_W-1:0]    obs_root_b;
  input      [CL_W-1:0]        obs_entry_a;
  input      [CL_W-1:0]        obs_entry_b;
  input      [DEFECT_W-1:0]    obs_winner;
  input      [DEFECT_W-1:0]    obs_loser;
  input                        obs_pick_bnd;
  input      [NODE_W-1:0]      obs_pick_other;
  // verilog_format: on

  // states, as in cq_engine_fusion
  localparam [FU_W-1:0] FU_IDLE = 4'd0;
  localparam [FU_W-1:0] FU_NEXT = 4'd1;
  localparam [FU_W-1:0] FU_ENTRY = 4'd2;
  localparam [FU_W-1:0] FU_DIR = 4'd3;
  localparam [FU_W-1:0] FU_ROOT_A = 4'd4;
  localparam [FU_W-1:0] FU_MEET = 4'd5;
  localparam [FU_W-1:0] FU_JOIN = 4'd6;
  localparam [FU_W-1:0] FU_READ_B = 4'd7;
  localparam [FU_W-1:0] FU_ROOT_B = 4'd8;
  localparam [FU_W-1:0] FU_UNION = 4'd9;
  localparam [FU_W-1:0] FU_LOSER = 4'd10;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  wire                    done;
  wire                    union_append;
  wire                    root_walk;
  wire                    root_found;
  wire [    DEFECT_W-1:0] walk_cur;
  wire                    node_en;
  wire                    node_we;
  wire [ NODE_ADDR_W-1:0] node_addr;
  wire [NODE_ENTRY_W-1:0] node_wdata;
  reg  [NODE_ENTRY_W-1:0] node_rdata;
  wire                    cl_en;
  wire                    cl_we;
  wire [    DEFECT_W-1:0] cl_addr;
  wire [        CL_W-1:0] cl_wdata;
  reg  [        CL_W-1:0] cl_rdata;
  wire                    link_en;
  wire [ NODE_ADDR_W-1:0] link_addr;
  wire [      NODE_W-1:0] link_wdata;
  wire                    fl_en;
  wire [ NODE_ADDR_W-1:0] fl_addr;
  reg  [    FUSION_W-1:0] fl_rdata;
  wire                    ol_we;
  wire [ LIST_ADDR_W-1:0] ol_waddr;
  wire [    DEFECT_W-1:0] ol_wdata;

  // Reset stays high and no pass is started, so every register of the unit
  // starts free.
  cq_engine_fusion #(
      .D          (D),
      .CHECK_TYPE (CHECK_TYPE),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) dut (
      .clk         (clk),
      .rst_n       (1'b1),
      .cur_tag     (cur_tag),
      .rounds      (rounds),
      .start       (1'b0),
      .fusion_len  (fusion_len),
      .append_addr (append_addr),
      .done        (done),
      .union_append(union_append),
      .root_walk   (root_walk),
      .root_found  (root_found),
      .walk_cur    (walk_cur),
      .node_en     (node_en),
      .node_we     (node_we),
      .node_addr   (node_addr),
      .node_wdata  (node_wdata),
      .node_rdata  (node_rdata),
      .cl_en       (cl_en),
      .cl_we       (cl_we),
      .cl_addr     (cl_addr),
      .cl_wdata    (cl_wdata),
      .cl_rdata    (cl_rdata),
      .link_en     (link_en),
      .link_addr   (link_addr),
      .link_wdata  (link_wdata),
      .fl_en       (fl_en),
      .fl_addr     (fl_addr),
      .fl_rdata    (fl_rdata),
      .ol_we       (ol_we),
      .ol_waddr    (ol_waddr),
      .ol_wdata    (ol_wdata)
  );

  // ==========================================================================
  // Tables
  // ==========================================================================

  // One-port RAMs as cq_ram_1rw, with no start value. Fusion only reads
  // the fusion list, so it is an input held for the whole proof, because a
  // memory or a flop that is never written would take a new value in every
  // cycle.
  reg [             CL_W-1:0] cl_table   [0:MAX_DEFECTS-1];
  reg [     NODE_ENTRY_W-1:0] node_table [0:NUM_NODES-1];

  always @(posedge clk) begin : b_tables
    integer entry;

    if (cl_en) begin
      if (cl_we) cl_table[cl_addr] <= cl_wdata;
      else cl_rdata <= cl_table[cl_addr];
    end
    if (node_en) begin
      if (node_we) node_table[node_addr] <= node_wdata;
      else node_rdata <= node_table[node_addr];
    end
    for (entry = 0; entry < NUM_NODES; entry = entry + 1) begin
      if (fl_en && fl_addr == entry) fl_rdata <= fusion_flat[entry*FUSION_W+:FUSION_W];
    end
  end

  // ==========================================================================
  // Table views
  // ==========================================================================

  // Every function is automatic. The slang front end gives a static
  // function one copy of its arguments, which becomes a latch when the
  // function is called in only some branches of a combinational block.
  function automatic node_ok;
    input [NODE_W-1:0] node;
    input [WROUND_W-1:0] limit;
    begin
      node_ok = (node[NODE_W-1:STAB_W] < limit) && (node[STAB_W-1:0] < NUM_STABS);
    end
  endfunction

  function automatic [NODE_ADDR_W-1:0] flat_addr;
    input [NODE_W-1:0] node;
    begin
      flat_addr = node[NODE_W-1:STAB_W] * NUM_STABS + node[STAB_W-1:0];
    end
  endfunction

  function automatic entry_ok;
    input [FUSION_W-1:0] entry;
    input [WROUND_W-1:0] limit;
    input [DCOUNT_W-1:0] count;
    begin
      entry_ok = (entry[DEFECT_W-1:0] < count)
          && (entry[DEFECT_W+:NUM_DIRS] != {NUM_DIRS{1'b0}})
          && node_ok(entry[DEFECT_W+NUM_DIRS+:NODE_W], limit);
    end
  endfunction

  // Between the two writes of a union the loser is still a root in the
  // table, so the invariants are taken with its parent already moved.
  wire unite_pending = (obs_state == FU_LOSER);

  reg [MAX_DEFECTS*DEFECT_W-1:0] parent;
  reg [MAX_DEFECTS*DCOUNT_W-1:0] size;
  reg [         MAX_DEFECTS-1:0] parity;
  reg [         MAX_DEFECTS-1:0] boundary;
  reg [         MAX_DEFECTS-1:0] loaded;
  reg [           NUM_NODES-1:0] node_bad;
  reg [           NUM_NODES-1:0] fusion_ok;

  always @(*) begin : b_views
    integer defect;
    integer node;

    for (defect = 0; defect < MAX_DEFECTS; defect = defect + 1) begin
      parent[defect*DEFECT_W+:DEFECT_W] = cl_table[defect][CL_PARENT+:DEFECT_W];
      if (unite_pending && obs_loser == defect) parent[defect*DEFECT_W+:DEFECT_W] = obs_winner;
      size[defect*DCOUNT_W+:DCOUNT_W] = cl_table[defect][CL_SIZE+:DCOUNT_W];
      parity[defect] = cl_table[defect][CL_PARITY];
      boundary[defect] = cl_table[defect][CL_BOUNDARY];
      loaded[defect] = (defect < def_count);
    end
    for (node = 0; node < NUM_NODES; node = node + 1) begin
      node_bad[node] = (node_table[node][DEFECT_W+:TAG_W] == cur_tag)
          && (node_table[node][DEFECT_W-1:0] >= def_count);
      fusion_ok[node] = entry_ok(fusion_flat[node*FUSION_W+:FUSION_W], rounds, def_count);
    end
  end

  function automatic [DEFECT_W-1:0] parent_of;
    input [MAX_DEFECTS*DEFECT_W-1:0] parents;
    input [DEFECT_W-1:0] defect;
    begin
      parent_of = parents[defect*DEFECT_W+:DEFECT_W];
    end
  endfunction

  function automatic [DCOUNT_W-1:0] size_of;
    input [MAX_DEFECTS*DCOUNT_W-1:0] sizes;
    input [DEFECT_W-1:0] defect;
    begin
      size_of = sizes[defect*DCOUNT_W+:DCOUNT_W];
    end
  endfunction

  // ==========================================================================
  // Table invariants
  // ==========================================================================

  // Each chain is followed for MAX_DEFECTS - 1 steps, which reaches the
  // root of any chain that has one.
  reg [MAX_DEFECTS*DEFECT_W-1:0] root_of;
  reg [ MAX_DEFECTS*DEPTH_W-1:0] depth_of;
  reg [MAX_DEFECTS*DCOUNT_W-1:0] members;
  reg [         MAX_DEFECTS-1:0] bound_any;
  reg                            chains_ok;
  reg                            roots_ok;

  always @(*) begin : b_chains
    integer defect;
    integer step;
    integer root;
    reg [DEFECT_W-1:0] cursor;
    reg [ DEPTH_W-1:0] depth;
    reg [DEFECT_W-1:0] top;

    for (defect = 0; defect < MAX_DEFECTS; defect = defect + 1) begin
      cursor = defect;
      depth  = {DEPTH_W{1'b0}};
      for (step = 0; step < STEPS; step = step + 1) begin
        if (parent_of(parent, cursor) != cursor) begin
          cursor = parent_of(parent, cursor);
          depth  = depth + 1'b1;
        end
      end
      root_of[defect*DEFECT_W+:DEFECT_W] = cursor;
      depth_of[defect*DEPTH_W+:DEPTH_W]  = depth;
    end

    members   = {(MAX_DEFECTS * DCOUNT_W) {1'b0}};
    bound_any = {MAX_DEFECTS{1'b0}};
    for (root = 0; root < MAX_DEFECTS; root = root + 1) begin
      for (defect = 0; defect < MAX_DEFECTS; defect = defect + 1) begin
        if (loaded[defect] && root_of[defect*DEFECT_W+:DEFECT_W] == root) begin
          members[root*DCOUNT_W+:DCOUNT_W] = members[root*DCOUNT_W+:DCOUNT_W] + 1'b1;
          bound_any[root] = bound_any[root] | boundary[defect];
        end
      end
    end

    // Parents name loaded defects, and every chain ends at a root in fewer
    // steps than the root has members. Size, parity and boundary of a root
    // are those of its members, each defect being odd.
    chains_ok = 1'b1;
    roots_ok  = 1'b1;
    for (defect = 0; defect < MAX_DEFECTS; defect = defect + 1) begin
      top = root_of[defect*DEFECT_W+:DEFECT_W];
      if (loaded[defect]) begin
        if (parent_of(parent, defect) >= def_count) chains_ok = 1'b0;
        if (parent_of(parent, top) != top) chains_ok = 1'b0;
        if (depth_of[defect*DEPTH_W+:DEPTH_W] >= size_of(size, top)) chains_ok = 1'b0;
        if (parent_of(parent, defect) == defect) begin
          if (size_of(size, defect) != members[defect*DCOUNT_W+:DCOUNT_W]) roots_ok = 1'b0;
          if (parity[defect] != members[defect*DCOUNT_W]) roots_ok = 1'b0;
          if (boundary[defect] != bound_any[defect]) roots_ok = 1'b0;
        end
      end
    end
  end

  // A node of the window names a loaded defect. The fusion list names nodes
  // of the window with newly full edges, each with a loaded defect of its
  // cluster.
  wire nodes_ok = (node_bad == {NUM_NODES{1'b0}});
  wire list_ok = (fusion_ok == {NUM_NODES{1'b1}});

  // ==========================================================================
  // Register invariants of each state
  // ==========================================================================

  wire is_root_a = (obs_root_a < def_count) && (parent_of(parent, obs_root_a) == obs_root_a);
  wire is_root_b = (obs_root_b < def_count) && (parent_of(parent, obs_root_b) == obs_root_b);
  wire entry_a_ok = is_root_a && (obs_entry_a == cl_table[obs_root_a]);
  wire entry_b_ok = is_root_b && (obs_entry_b == cl_table[obs_root_b]);
  wire walk_ok = (obs_walk < def_count) && (cl_rdata == cl_table[obs_walk]);
  wire edge_ok = (obs_fu_hint < def_count) && node_ok(obs_fu_node, rounds)
      && (obs_fu_bnd || node_ok(obs_fu_other, rounds));
  wire meet_ok = edge_ok && !obs_fu_bnd && entry_a_ok;
  wire [DEFECT_W-1:0] other_root = (obs_loser == obs_root_a) ? obs_root_b : obs_root_a;
  wire [CL_W-1:0] loser_entry = (obs_loser == obs_root_a) ? obs_entry_a : obs_entry_b;
  reg state_ok;

  always @(*) begin
    case (obs_state)
      FU_NEXT:   state_ok = 1'b1;
      FU_ENTRY:  state_ok = entry_ok(fl_rdata, rounds, def_count);
      FU_DIR:
      state_ok = (obs_fu_mask != {NUM_DIRS{1'b0}}) && (obs_fu_hint < def_count)
          && node_ok(obs_fu_node, rounds);
      FU_ROOT_A: state_ok = edge_ok && walk_ok;
      FU_MEET:   state_ok = meet_ok && (node_rdata == node_table[flat_addr(obs_fu_other)]);
      FU_JOIN:   state_ok = meet_ok;
      FU_READ_B: state_ok = meet_ok && (obs_walk < def_count) && (obs_ptr == obs_walk);
      FU_ROOT_B: state_ok = meet_ok && walk_ok && (obs_ptr < def_count);
      FU_UNION:  state_ok = meet_ok && entry_b_ok && (obs_ptr < def_count);
      // the winner holds the merged entry, the loser its entry before
      FU_LOSER:
      state_ok = edge_ok && (obs_root_a != obs_root_b) && (obs_root_a < def_count)
          && (obs_root_b < def_count) && (obs_winner == other_root)
          && (obs_loser == obs_root_a || obs_loser == obs_root_b)
          && (cl_table[obs_loser] == loser_entry);
      default:   state_ok = 1'b0;
    endcase
  end

  // an entry read ahead waits in the read register
  wire ahead_ok = !obs_pre_entry || (obs_state == FU_NEXT) || entry_ok(fl_rdata, rounds, def_count);

  // the prefetch register holds the word that the read register holds
  wire fetch_ok = obs_fetch_pending || (obs_fetch_data == fl_rdata);
  wire index_ok = (obs_fu_idx <= fusion_len);

  // ==========================================================================
  // Environment
  // ==========================================================================

  reg first = 1'b1;
  reg [FU_W-1:0] state_q = FU_IDLE;

  // The window fields are those of the window being grown, held for the
  // whole pass.
  reg [TAG_W-1:0] tag_q;
  reg [WROUND_W-1:0] rounds_q;
  reg [FCOUNT_W-1:0] len_q;
  reg [DCOUNT_W-1:0] count_q;
  reg [NUM_NODES*FUSION_W-1:0] fusion_q;

  always @(posedge clk) begin
    first    <= 1'b0;
    state_q  <= obs_state;
    tag_q    <= cur_tag;
    rounds_q <= rounds;
    len_q    <= fusion_len;
    count_q  <= def_count;
    fusion_q <= fusion_flat;
  end

  always @(*) begin
    if (first) begin
      assume (chains_ok);
      assume (roots_ok);
      assume (nodes_ok);
      assume (list_ok);
      assume (state_ok);
      assume (ahead_ok);
      assume (fetch_ok);
      assume (index_ok);
    end

    assume (cur_tag != {TAG_W{1'b0}});
    assume (rounds != {WROUND_W{1'b0}});
    assume (rounds <= WIN_ROUNDS);
    assume (fusion_len <= NUM_NODES);
    assume (def_count != {DCOUNT_W{1'b0}});
    assume (def_count <= MAX_DEFECTS);
    if (!first) begin
      assume (cur_tag == tag_q);
      assume (rounds == rounds_q);
      assume (fusion_len == len_q);
      assume (def_count == count_q);
      assume (fusion_flat == fusion_q);
    end

    // A pass that ends goes back to the engine, which cuts the trace.
    assume (obs_state != FU_IDLE);

    // an edge that is not a boundary edge ends at a node of the window
    if (obs_state == FU_DIR && !obs_pick_bnd) assume (node_ok(obs_pick_other, rounds));
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // union by size, a tie to the lower defect index
  wire uniting = (obs_state == FU_UNION) && (obs_root_a != obs_root_b);
  wire [DCOUNT_W-1:0] winner_size = size_of(size, obs_winner);
  wire [DCOUNT_W-1:0] loser_size = size_of(size, obs_loser);
  wire pair_ok = (obs_winner == obs_root_a && obs_loser == obs_root_b)
      || (obs_winner == obs_root_b && obs_loser == obs_root_a);
  wire by_size = (winner_size > loser_size) || (winner_size == loser_size && obs_winner < obs_loser);

  always @(*) begin
    if (!first) begin
      assert (chains_ok);
      assert (roots_ok);
      assert (nodes_ok);
      assert (list_ok);
      assert (state_ok);
      assert (ahead_ok);
      assert (fetch_ok);
      assert (index_ok);
      if (uniting) assert (pair_ok && by_size);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  wire cl_write = cl_en && cl_we;
  wire [DCOUNT_W-1:0] write_size = cl_wdata[CL_SIZE+:DCOUNT_W];

  always @(*) begin
    if (!first) begin
      // a union that adds to a cluster of two or more
      cover (obs_state == FU_UNION && cl_write && write_size >= 3);
      // a node pointer moved to the root of its cluster
      cover (obs_state == FU_UNION && node_en && node_we && obs_ptr != obs_root_b);
      // the parent of the loser moved to the winner
      cover (obs_state == FU_LOSER && cl_write);
      // a boundary reached, a node joined, a find of two steps
      cover (obs_state == FU_ROOT_A && cl_write);
      cover (obs_state == FU_JOIN && cl_write);
      cover (obs_state == FU_ROOT_B && state_q == FU_ROOT_B);
      // a tie decided by the index, and a larger cluster of higher index
      cover (uniting && winner_size == loser_size);
      cover (uniting && winner_size > loser_size && obs_winner > obs_loser);
      // the next entry after a union, and the end of the pass
      cover (obs_state == FU_ENTRY && state_q == FU_LOSER);
      cover (done);
    end
  end

endmodule
