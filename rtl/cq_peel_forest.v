// ============================================================================
// cq_peel_forest.v : defect scan, root search and tree seeding
// ============================================================================

module cq_peel_forest #(
    parameter integer D           = 17,
    parameter integer CHECK_TYPE  = 0,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    clk,
    rst_n,
    start,
    tag,
    rounds,
    num_defects,
    done,
    visit_count,
    cl_rd_en,
    cl_rd_addr,
    cl_rd_node,
    cl_rd_parent,
    cl_rd_boundary,
    cl_rd_bedge,
    edge_rd_en,
    edge_rd_node,
    edge_rd_full,
    link_wr_en,
    link_wr_addr,
    link_wr_data,
    link_rd_en,
    link_rd_addr,
    link_rd_data,
    state_rd_en,
    state_rd_addr,
    state_rd_data,
    state_wr_en,
    state_wr_addr,
    state_wr_data,
    toggle_wr_en,
    toggle_wr_addr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TAG_W = 8;
  localparam integer STATE_W = TAG_W + 2 + DIR_W;
  localparam integer COUNT_W = NODE_ADDR_W + 1;

  input clk;
  input rst_n;
  input start;
  input [TAG_W-1:0] tag;
  input [WROUND_W-1:0] rounds;
  input [DCOUNT_W-1:0] num_defects;
  output done;
  output [COUNT_W-1:0] visit_count;

  output cl_rd_en;
  output [DEFECT_W-1:0] cl_rd_addr;
  input [NODE_W-1:0] cl_rd_node;
  input [DEFECT_W-1:0] cl_rd_parent;
  input cl_rd_boundary;
  input [NODE_W+DIR_W-1:0] cl_rd_bedge;

  output edge_rd_en;
  output [NODE_W-1:0] edge_rd_node;
  input [NUM_DIRS-1:0] edge_rd_full;

  output link_wr_en;
  output [NODE_ADDR_W-1:0] link_wr_addr;
  output [NODE_W-1:0] link_wr_data;
  output link_rd_en;
  output [NODE_ADDR_W-1:0] link_rd_addr;
  input [NODE_W-1:0] link_rd_data;

  output state_rd_en;
  output [NODE_ADDR_W-1:0] state_rd_addr;
  input [STATE_W-1:0] state_rd_data;
  output state_wr_en;
  output [NODE_ADDR_W-1:0] state_wr_addr;
  output [STATE_W-1:0] state_wr_data;
  output toggle_wr_en;
  output [NODE_ADDR_W-1:0] toggle_wr_addr;

  // ==========================================================================
  // Codes
  // ==========================================================================

  localparam [1:0] FS_IDLE = 2'd0;
  localparam [1:0] FS_SCAN = 2'd1;
  localparam [1:0] FS_ROOT = 2'd2;

  localparam integer STATE_VISITED = DIR_W + 1;
  localparam integer AHEAD_DEPTH = 4;
  localparam integer AHEAD_PTR_W = 2;
  localparam integer BEDGE_W = NODE_W + DIR_W;
  localparam integer OPEN_DEPTH = 4;
  localparam integer OPEN_PTR_W = 2;
  localparam integer KNOWN_DEPTH = 8;
  localparam integer KNOWN_PTR_W = 3;
  localparam integer OPEN_COUNT_W = OPEN_PTR_W + 1;

  localparam [AHEAD_PTR_W:0] AHEAD_FULL = AHEAD_DEPTH[AHEAD_PTR_W:0];
  localparam [NODE_ADDR_W-1:0] STABS_STEP = NUM_STABS[NODE_ADDR_W-1:0];

  // flat address round * NUM_STABS + stab
  function [NODE_ADDR_W-1:0] node_addr;
    input [NODE_W-1:0] node;
    begin
      node_addr = {{(NODE_ADDR_W - WROUND_W) {1'b0}}, node[NODE_W-1:STAB_W]} * STABS_STEP +
                  {{(NODE_ADDR_W - STAB_W) {1'b0}}, node[STAB_W-1:0]};
    end
  endfunction

  // ==========================================================================
  // Defect lookahead
  // ==========================================================================
  // Cluster table entries of the next defects are read ahead into a small
  // queue, also while a tree is being searched. Only their visited tests
  // wait for the search to finish. A test that finds an unvisited defect
  // starts its tree, and the test issued behind it is issued again later.
  // The last defects known to belong to started trees (their first defects
  // and roots) are kept. A defect that is one of them, or whose parent is,
  // belongs to a started tree, so it is dropped without a test.
  //
  // Trees overlap. While a search runs, a defect that is its own root and
  // is not the root of any tree still open (started since the search was
  // last idle) cannot be reached by that search, so it is tested in a cycle
  // without a search read and its tree joins the running search. Trees
  // stay disjoint, so each keeps its breadth-first order.

  reg [1:0] fsm;
  reg [DCOUNT_W-1:0] scan_next;
  reg lookup_valid;
  reg [DEFECT_W-1:0] lookup_index;

  reg [DEFECT_W-1:0] ahead_index[0:AHEAD_DEPTH-1];
  reg [NODE_W-1:0] ahead_node[0:AHEAD_DEPTH-1];
  reg [DEFECT_W-1:0] ahead_parent[0:AHEAD_DEPTH-1];
  reg ahead_boundary[0:AHEAD_DEPTH-1];
  reg [BEDGE_W-1:0] ahead_bedge[0:AHEAD_DEPTH-1];
  reg [AHEAD_PTR_W-1:0] ahead_head;
  reg [AHEAD_PTR_W-1:0] ahead_tail;
  reg [AHEAD_PTR_W:0] ahead_count;
  reg test_valid;

  reg open_valid[0:OPEN_DEPTH-1];
  reg [DEFECT_W-1:0] open_root[0:OPEN_DEPTH-1];
  reg [OPEN_COUNT_W-1:0] open_count;
  reg known_valid[0:KNOWN_DEPTH-1];
  reg [DEFECT_W-1:0] known_index[0:KNOWN_DEPTH-1];
  reg [KNOWN_PTR_W-1:0] known_ptr;
  reg [NODE_W-1:0] root_defect_node;
  reg [DEFECT_W-1:0] root_query;
  reg seed_valid;
  reg [NODE_W-1:0] seed_node;
  reg [DIR_W-1:0] seed_dir;
  reg done_q;

  wire bfs_busy;
  wire bfs_idle = !seed_valid && !bfs_busy;
  wire bfs_state_rd_en;
  wire [NODE_ADDR_W-1:0] bfs_state_rd_addr;
  wire port_free = !bfs_state_rd_en;

  // visited test of the head entry
  wire [DEFECT_W-1:0] head_index = ahead_index[ahead_head];
  wire [NODE_W-1:0] head_node = ahead_node[ahead_head];
  wire [DEFECT_W-1:0] head_parent = ahead_parent[ahead_head];
  wire head_boundary = ahead_boundary[ahead_head];
  wire [BEDGE_W-1:0] head_bedge = ahead_bedge[ahead_head];
  wire [TAG_W-1:0] test_tag = state_rd_data[STATE_W-1:STATE_W-TAG_W];
  wire test_visited = (test_tag == tag) && state_rd_data[STATE_VISITED];
  wire test_pass = test_valid && test_visited;
  wire test_stop = test_valid && !test_visited;
  wire test_self_root = (head_parent == head_index);
  wire direct_seed = test_stop && test_self_root && !head_boundary;
  reg head_known;
  wire head_skip = head_known && !test_valid && (ahead_count != 0);

  // next visited test
  wire [AHEAD_PTR_W-1:0] issue_ptr = ahead_head + {{(AHEAD_PTR_W - 1) {1'b0}}, test_valid};
  wire [DEFECT_W-1:0] issue_index = ahead_index[issue_ptr];
  wire issue_ready = (ahead_count > {{AHEAD_PTR_W{1'b0}}, test_valid});
  wire issue_own_root = (ahead_parent[issue_ptr] == issue_index);
  wire [OPEN_COUNT_W-1:0] open_reserved = open_count + {{(OPEN_COUNT_W - 1) {1'b0}}, test_valid};
  reg issue_open;
  wire                   issue_apart = issue_own_root && !issue_open &&
                                       (open_reserved < OPEN_DEPTH[OPEN_COUNT_W-1:0]);
  wire                   issue_test = issue_ready && !test_stop && !head_skip &&
                                      (fsm == FS_SCAN) && port_free && (bfs_idle || issue_apart);

  integer j;

  always @(*) begin
    head_known = 1'b0;
    for (j = 0; j < KNOWN_DEPTH; j = j + 1) begin
      if (known_valid[j] && ((known_index[j] == head_parent) || (known_index[j] == head_index)))
        head_known = 1'b1;
    end
  end

  always @(*) begin
    issue_open = 1'b0;
    for (j = 0; j < OPEN_DEPTH; j = j + 1) begin
      if (open_valid[j] && (open_root[j] == issue_index)) issue_open = 1'b1;
    end
  end

  // next lookup
  wire [AHEAD_PTR_W:0] ahead_reserved = ahead_count + {{AHEAD_PTR_W{1'b0}}, lookup_valid};
  wire                   lookup_issue = (fsm == FS_SCAN) && !test_stop &&
                                        (scan_next != num_defects) &&
                                        (ahead_reserved < AHEAD_FULL);
  wire root_found = (cl_rd_parent == root_query);
  wire ahead_pop = test_pass || test_stop || head_skip;

  assign cl_rd_en = lookup_issue || (test_stop && !test_self_root) ||
                    ((fsm == FS_ROOT) && !root_found);
  assign cl_rd_addr = lookup_issue ? scan_next[DEFECT_W-1:0] :
                      (fsm == FS_ROOT) ? cl_rd_parent : head_parent;

  assign state_rd_en = issue_test || bfs_state_rd_en;
  assign state_rd_addr = bfs_state_rd_en ? bfs_state_rd_addr : node_addr(ahead_node[issue_ptr]);

  // A tree opens when its root is known: at the test of an own root, or at
  // the end of the parent walk. An idle search closes every open tree, and
  // the tree opening in that cycle takes the first slot.
  wire                   open_add = ((fsm == FS_SCAN) && test_stop && test_self_root) ||
                                    ((fsm == FS_ROOT) && root_found);
  wire [DEFECT_W-1:0] open_new_root = (fsm == FS_ROOT) ? root_query : head_index;
  wire open_clear = bfs_idle && (fsm != FS_IDLE);
  wire [OPEN_COUNT_W-1:0] open_slot = open_clear ? {OPEN_COUNT_W{1'b0}} : open_count;

  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      fsm              <= FS_IDLE;
      scan_next        <= {DCOUNT_W{1'b0}};
      lookup_valid     <= 1'b0;
      lookup_index     <= {DEFECT_W{1'b0}};
      ahead_head       <= {AHEAD_PTR_W{1'b0}};
      ahead_tail       <= {AHEAD_PTR_W{1'b0}};
      ahead_count      <= {(AHEAD_PTR_W + 1) {1'b0}};
      test_valid       <= 1'b0;
      open_count       <= {OPEN_COUNT_W{1'b0}};
      known_ptr        <= {KNOWN_PTR_W{1'b0}};
      root_defect_node <= {NODE_W{1'b0}};
      root_query       <= {DEFECT_W{1'b0}};
      seed_valid       <= 1'b0;
      seed_node        <= {NODE_W{1'b0}};
      seed_dir         <= DIR_NONE;
      done_q           <= 1'b0;
      for (i = 0; i < OPEN_DEPTH; i = i + 1) begin
        open_valid[i] <= 1'b0;
        open_root[i]  <= {DEFECT_W{1'b0}};
      end
      for (i = 0; i < KNOWN_DEPTH; i = i + 1) begin
        known_valid[i] <= 1'b0;
        known_index[i] <= {DEFECT_W{1'b0}};
      end
      for (i = 0; i < AHEAD_DEPTH; i = i + 1) begin
        ahead_index[i]    <= {DEFECT_W{1'b0}};
        ahead_node[i]     <= {NODE_W{1'b0}};
        ahead_parent[i]   <= {DEFECT_W{1'b0}};
        ahead_boundary[i] <= 1'b0;
        ahead_bedge[i]    <= {BEDGE_W{1'b0}};
      end
    end else begin
      done_q       <= 1'b0;
      seed_valid   <= 1'b0;

      // lookahead queue
      lookup_valid <= lookup_issue;
      lookup_index <= scan_next[DEFECT_W-1:0];
      if (lookup_issue) scan_next <= scan_next + 1'b1;
      if (lookup_valid) begin
        ahead_index[ahead_tail]    <= lookup_index;
        ahead_node[ahead_tail]     <= cl_rd_node;
        ahead_parent[ahead_tail]   <= cl_rd_parent;
        ahead_boundary[ahead_tail] <= cl_rd_boundary;
        ahead_bedge[ahead_tail]    <= cl_rd_bedge;
        ahead_tail                 <= ahead_tail + 1'b1;
      end
      if (ahead_pop) ahead_head <= ahead_head + 1'b1;
      ahead_count <= ahead_count + {{AHEAD_PTR_W{1'b0}}, lookup_valid} -
                     {{AHEAD_PTR_W{1'b0}}, ahead_pop};
      test_valid <= issue_test;

      // open trees, forgotten once the search is idle
      if (open_add) begin
        open_valid[open_slot[OPEN_PTR_W-1:0]] <= 1'b1;
        open_root[open_slot[OPEN_PTR_W-1:0]]  <= open_new_root;
        open_count                            <= open_slot + 1'b1;
      end
      if (open_clear) begin
        for (i = 0; i < OPEN_DEPTH; i = i + 1) begin
          if (!open_add || (i != 0)) open_valid[i] <= 1'b0;
        end
        if (!open_add) open_count <= {OPEN_COUNT_W{1'b0}};
      end

      case (fsm)
        FS_IDLE: begin
          if (start) begin
            fsm        <= FS_SCAN;
            scan_next  <= {DCOUNT_W{1'b0}};
            open_count <= {OPEN_COUNT_W{1'b0}};
            for (i = 0; i < OPEN_DEPTH; i = i + 1) open_valid[i] <= 1'b0;
            for (i = 0; i < KNOWN_DEPTH; i = i + 1) known_valid[i] <= 1'b0;
          end
        end

        FS_SCAN: begin
          if (test_stop) begin
            root_defect_node       <= head_node;
            root_query             <= head_parent;
            known_valid[known_ptr] <= 1'b1;
            known_index[known_ptr] <= head_index;
            known_ptr              <= known_ptr + 1'b1;
            if (!test_self_root) begin
              fsm <= FS_ROOT;
            end else begin
              seed_valid <= head_boundary;
              seed_node  <= head_bedge[BEDGE_W-1:DIR_W];
              seed_dir   <= head_bedge[DIR_W-1:0];
            end
          end else if (scan_next == num_defects && ahead_count == 0 && !lookup_valid &&
                       !test_valid && bfs_idle) begin
            fsm    <= FS_IDLE;
            done_q <= 1'b1;
          end
        end

        // parent walk, one hop per cycle
        FS_ROOT: begin
          if (root_found) begin
            fsm <= FS_SCAN;
            known_valid[known_ptr] <= 1'b1;
            known_index[known_ptr] <= root_query;
            known_ptr <= known_ptr + 1'b1;
            seed_valid <= 1'b1;
            seed_node <= cl_rd_boundary ? cl_rd_bedge[BEDGE_W-1:DIR_W] : root_defect_node;
            seed_dir <= cl_rd_boundary ? cl_rd_bedge[DIR_W-1:0] : DIR_NONE;
          end else begin
            root_query <= cl_rd_parent;
          end
        end

        default: fsm <= FS_IDLE;
      endcase
    end
  end

  assign done = done_q;

  // ==========================================================================
  // Breadth-first search
  // ==========================================================================

  cq_peel_bfs #(
      .D          (D),
      .CHECK_TYPE (CHECK_TYPE),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_bfs (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (start),
      .tag           (tag),
      .rounds        (rounds),
      .seed_valid    (seed_valid),
      .seed_node     (seed_node),
      .seed_dir      (seed_dir),
      .direct_valid  (direct_seed),
      .direct_node   (head_node),
      .busy          (bfs_busy),
      .visit_count   (visit_count),
      .edge_rd_en    (edge_rd_en),
      .edge_rd_node  (edge_rd_node),
      .edge_rd_full  (edge_rd_full),
      .link_wr_en    (link_wr_en),
      .link_wr_addr  (link_wr_addr),
      .link_wr_data  (link_wr_data),
      .link_rd_en    (link_rd_en),
      .link_rd_addr  (link_rd_addr),
      .link_rd_data  (link_rd_data),
      .state_rd_en   (bfs_state_rd_en),
      .state_rd_addr (bfs_state_rd_addr),
      .state_rd_data (state_rd_data),
      .state_wr_en   (state_wr_en),
      .state_wr_addr (state_wr_addr),
      .state_wr_data (state_wr_data),
      .toggle_wr_en  (toggle_wr_en),
      .toggle_wr_addr(toggle_wr_addr)
  );

endmodule
