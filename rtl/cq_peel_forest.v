// ============================================================================
// cq_peel_forest.v : defect scan, root search and tree seeding
// ============================================================================

module cq_peel_forest #(
    parameter integer D = 17,
    parameter integer CHECK_TYPE = 0,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS = 8,
    // port widths, the same as those of cq_defs.vh
    parameter integer TAG_W = 8,
    parameter integer DIR_BITS = 3,
    parameter integer DIRS = 6,
    parameter integer ENTRY_W = TAG_W + 1 + DIR_BITS,
    parameter integer ROUND_BITS = $clog2(3 * D + 1),
    parameter integer NODE_BITS = ROUND_BITS + $clog2((D * D - 1) / 2),
    parameter integer ADDR_BITS = $clog2(3 * D * ((D * D - 1) / 2)),
    parameter integer INDEX_BITS = $clog2(MAX_DEFECTS)
) (
    input                           clk,
    input                           rst_n,
    input                           start,
    input  [             TAG_W-1:0] tag,
    input  [        ROUND_BITS-1:0] rounds,
    input  [          INDEX_BITS:0] num_defects,
    output                          done,
    output                          defect_valid,
    output [           ADDR_BITS:0] visit_count,
    output                          cl_rd_en,
    output [        INDEX_BITS-1:0] cl_rd_addr,
    input  [         NODE_BITS-1:0] cl_rd_node,
    input  [        INDEX_BITS-1:0] cl_rd_parent,
    input                           cl_rd_boundary,
    input  [NODE_BITS+DIR_BITS-1:0] cl_rd_bedge,
    output                          edge_rd_en,
    output [         NODE_BITS-1:0] edge_rd_node,
    input  [              DIRS-1:0] edge_rd_full,
    output                          link_wr_en,
    output [         ADDR_BITS-1:0] link_wr_addr,
    output [         NODE_BITS-1:0] link_wr_data,
    output                          link_rd_en,
    output [         ADDR_BITS-1:0] link_rd_addr,
    input  [         NODE_BITS-1:0] link_rd_data,
    output                          state_rd_en,
    output [         ADDR_BITS-1:0] state_rd_addr,
    input  [           ENTRY_W-1:0] state_rd_data,
    output                          state_wr_en,
    output [         ADDR_BITS-1:0] state_wr_addr,
    output [           ENTRY_W-1:0] state_wr_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  `include "cq_flat_addr.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Codes
  // ==========================================================================

  localparam [1:0] FS_IDLE = 2'd0;
  localparam [1:0] FS_SCAN = 2'd1;
  localparam [1:0] FS_PARENT = 2'd2;
  localparam [1:0] FS_ROOT = 2'd3;

  localparam integer STATE_VISITED = DIR_W;
  localparam integer AHEAD_DEPTH = 4;
  localparam integer AHEAD_PTR_W = 2;
  localparam integer BEDGE_W = NODE_W + DIR_W;
  localparam integer OPEN_DEPTH = 16;
  localparam integer OPEN_PTR_W = 4;
  localparam integer KNOWN_DEPTH = 16;
  localparam integer KNOWN_PTR_W = 4;
  localparam integer OPEN_COUNT_W = OPEN_PTR_W + 1;

  localparam [AHEAD_PTR_W:0] AHEAD_FULL = AHEAD_DEPTH[AHEAD_PTR_W:0];
  // ==========================================================================
  // Registers
  // ==========================================================================
  // Cluster table entries of the next defects are read ahead into a small
  // queue, also while a tree is being searched. Only their visited tests
  // wait for the search to finish. A test that finds an unvisited defect
  // starts its tree. The last defects known to belong to started trees
  // (their first defects and roots) are kept, and a defect that is one of
  // them, or whose parent is, is dropped without a test.
  //
  // While a search runs, a defect that is its own root and is not the root
  // of any tree still open (started since the search was last idle) cannot
  // be reached by that search, so it is tested in a free port cycle and its
  // tree joins the running search. Trees stay disjoint, so each keeps its
  // breadth-first order.

  reg [1:0] fsm_reg;
  reg [DCOUNT_W-1:0] scan_next_reg;
  reg lookup_valid_reg;
  reg [DEFECT_W-1:0] lookup_index_reg;

  reg [DEFECT_W-1:0] ahead_index_reg[0:AHEAD_DEPTH-1];
  reg [NODE_W-1:0] ahead_node_reg[0:AHEAD_DEPTH-1];
  reg [DEFECT_W-1:0] ahead_parent_reg[0:AHEAD_DEPTH-1];
  reg ahead_boundary_reg[0:AHEAD_DEPTH-1];
  reg [BEDGE_W-1:0] ahead_bedge_reg[0:AHEAD_DEPTH-1];
  reg [AHEAD_PTR_W-1:0] ahead_head_reg;
  reg [AHEAD_PTR_W-1:0] ahead_tail_reg;
  reg [AHEAD_PTR_W:0] ahead_count_reg;
  reg test_valid_reg;
  reg [NODE_ADDR_W-1:0] test_addr_reg;

  reg open_valid_reg[0:OPEN_DEPTH-1];
  reg [DEFECT_W-1:0] open_root_reg[0:OPEN_DEPTH-1];
  reg [OPEN_COUNT_W-1:0] open_count_reg;
  reg known_valid_reg[0:KNOWN_DEPTH-1];
  reg [DEFECT_W-1:0] known_index_reg[0:KNOWN_DEPTH-1];
  reg [KNOWN_PTR_W-1:0] known_ptr_reg;
  reg [NODE_W-1:0] root_defect_node_reg;
  reg [DEFECT_W-1:0] root_query_reg;
  reg seed_valid_reg;
  reg [NODE_W-1:0] seed_node_reg;
  reg [DIR_W-1:0] seed_dir_reg;
  reg done_reg;

  wire bfs_busy;
  wire bfs_seed_ready;
  wire bfs_idle = !seed_valid_reg && !bfs_busy;
  wire bfs_state_rd_en;
  wire [NODE_ADDR_W-1:0] bfs_state_rd_addr;
  wire port_free = !bfs_state_rd_en && !state_wr_en && !seed_valid_reg;

  // ==========================================================================
  // Visited test of the head entry
  // ==========================================================================
  // The test read does not see a visit write in the cycle after it, so that
  // write is compared by address.

  wire [DEFECT_W-1:0] head_index = ahead_index_reg[ahead_head_reg];
  wire [NODE_W-1:0] head_node = ahead_node_reg[ahead_head_reg];
  wire [DEFECT_W-1:0] head_parent = ahead_parent_reg[ahead_head_reg];
  wire head_boundary = ahead_boundary_reg[ahead_head_reg];
  wire [BEDGE_W-1:0] head_bedge = ahead_bedge_reg[ahead_head_reg];
  wire [TAG_W-1:0] test_tag = state_rd_data[ENTRY_W-1:ENTRY_W-TAG_W];
  wire test_pending = state_wr_en && (state_wr_addr == test_addr_reg);
  wire test_visited = ((test_tag == tag) && state_rd_data[STATE_VISITED]) || test_pending;
  wire test_pass = test_valid_reg && test_visited;
  wire test_stop = test_valid_reg && !test_visited;
  wire test_self_root = (head_parent == head_index);
  wire direct_seed = test_stop && test_self_root && !head_boundary;
  reg head_known;
  wire head_skip = head_known && !test_valid_reg && (ahead_count_reg != 0);

  integer known_index;

  always @(*) begin
    head_known = 1'b0;
    for (known_index = 0; known_index < KNOWN_DEPTH; known_index = known_index + 1) begin
      if (known_valid_reg[known_index] && ((known_index_reg[known_index] == head_parent) ||
                                           (known_index_reg[known_index] == head_index)))
        head_known = 1'b1;
    end
  end

  // ==========================================================================
  // Next visited test
  // ==========================================================================

  wire [AHEAD_PTR_W-1:0] issue_ptr = ahead_head_reg + {{(AHEAD_PTR_W - 1) {1'b0}}, test_valid_reg};
  wire [DEFECT_W-1:0] issue_index = ahead_index_reg[issue_ptr];
  wire [NODE_ADDR_W-1:0] issue_addr = flat_addr(ahead_node_reg[issue_ptr]);
  wire issue_ready = (ahead_count_reg > {{AHEAD_PTR_W{1'b0}}, test_valid_reg});
  wire issue_own_root = (ahead_parent_reg[issue_ptr] == issue_index);
  wire [OPEN_COUNT_W-1:0] open_reserved = open_count_reg +
                                          {{(OPEN_COUNT_W - 1) {1'b0}}, test_valid_reg};
  reg issue_open;
  wire                   issue_apart = issue_own_root && !issue_open &&
                                       (open_reserved < OPEN_DEPTH[OPEN_COUNT_W-1:0]);
  wire                   issue_test = issue_ready && !test_stop && !head_skip &&
                                      (fsm_reg == FS_SCAN) && port_free &&
                                      (bfs_idle || issue_apart);

  integer open_index;

  always @(*) begin
    issue_open = 1'b0;
    for (open_index = 0; open_index < OPEN_DEPTH; open_index = open_index + 1) begin
      if (open_valid_reg[open_index] && (open_root_reg[open_index] == issue_index))
        issue_open = 1'b1;
    end
  end

  // ==========================================================================
  // Cluster table port and state reads
  // ==========================================================================
  // The parent walk starts one cycle after the test that asks for it, from
  // a register, so no state read data reaches the cluster table address.

  wire [AHEAD_PTR_W:0] ahead_reserved = ahead_count_reg + {{AHEAD_PTR_W{1'b0}}, lookup_valid_reg};
  wire                   lookup_issue = (fsm_reg == FS_SCAN) && (scan_next_reg != num_defects) &&
                                        (ahead_reserved < AHEAD_FULL);
  wire root_found = (fsm_reg == FS_ROOT) && (cl_rd_parent == root_query_reg);
  wire ahead_pop = test_pass || test_stop || head_skip;

  assign cl_rd_en = lookup_issue || (fsm_reg == FS_PARENT) || ((fsm_reg == FS_ROOT) && !root_found);
  assign cl_rd_addr = lookup_issue ? scan_next_reg[DEFECT_W-1:0] :
                      (fsm_reg == FS_PARENT) ? root_query_reg : cl_rd_parent;

  assign state_rd_en = issue_test || bfs_state_rd_en;
  assign state_rd_addr = bfs_state_rd_en ? bfs_state_rd_addr : issue_addr;

  // A tree opens when its root is known: at the test of an own root, or at
  // the end of the parent walk. An idle search closes every open tree, and
  // the tree opening in that cycle takes the first slot.
  wire open_add = ((fsm_reg == FS_SCAN) && test_stop && test_self_root) || root_found;
  wire [DEFECT_W-1:0] open_new_root = (fsm_reg == FS_ROOT) ? root_query_reg : head_index;
  wire open_clear = bfs_idle && (fsm_reg != FS_IDLE);
  wire [OPEN_COUNT_W-1:0] open_slot = open_clear ? {OPEN_COUNT_W{1'b0}} : open_count_reg;
  wire                   scan_end = (scan_next_reg == num_defects) && (ahead_count_reg == 0) &&
                                    !lookup_valid_reg && !test_valid_reg && bfs_idle;

  // ==========================================================================
  // Lookahead registers
  // ==========================================================================

  integer ahead_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_reg <= 1'b0;
      lookup_index_reg <= {DEFECT_W{1'b0}};
      ahead_head_reg   <= {AHEAD_PTR_W{1'b0}};
      ahead_tail_reg   <= {AHEAD_PTR_W{1'b0}};
      ahead_count_reg  <= {(AHEAD_PTR_W + 1) {1'b0}};
      test_valid_reg   <= 1'b0;
      test_addr_reg    <= {NODE_ADDR_W{1'b0}};
      for (ahead_index = 0; ahead_index < AHEAD_DEPTH; ahead_index = ahead_index + 1) begin
        ahead_index_reg[ahead_index]    <= {DEFECT_W{1'b0}};
        ahead_node_reg[ahead_index]     <= {NODE_W{1'b0}};
        ahead_parent_reg[ahead_index]   <= {DEFECT_W{1'b0}};
        ahead_boundary_reg[ahead_index] <= 1'b0;
        ahead_bedge_reg[ahead_index]    <= {BEDGE_W{1'b0}};
      end
    end else begin
      lookup_valid_reg <= lookup_issue;
      lookup_index_reg <= scan_next_reg[DEFECT_W-1:0];
      if (lookup_valid_reg) begin
        ahead_index_reg[ahead_tail_reg]    <= lookup_index_reg;
        ahead_node_reg[ahead_tail_reg]     <= cl_rd_node;
        ahead_parent_reg[ahead_tail_reg]   <= cl_rd_parent;
        ahead_boundary_reg[ahead_tail_reg] <= cl_rd_boundary;
        ahead_bedge_reg[ahead_tail_reg]    <= cl_rd_bedge;
        ahead_tail_reg                     <= ahead_tail_reg + 1'b1;
      end
      if (ahead_pop) ahead_head_reg <= ahead_head_reg + 1'b1;
      ahead_count_reg <= ahead_count_reg + {{AHEAD_PTR_W{1'b0}}, lookup_valid_reg} -
                         {{AHEAD_PTR_W{1'b0}}, ahead_pop};
      test_valid_reg <= issue_test;
      if (issue_test) test_addr_reg <= issue_addr;
    end
  end

  // ==========================================================================
  // Open trees and known defects
  // ==========================================================================

  integer tree_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_count_reg <= {OPEN_COUNT_W{1'b0}};
      known_ptr_reg  <= {KNOWN_PTR_W{1'b0}};
      for (tree_index = 0; tree_index < OPEN_DEPTH; tree_index = tree_index + 1) begin
        open_valid_reg[tree_index] <= 1'b0;
        open_root_reg[tree_index]  <= {DEFECT_W{1'b0}};
      end
      for (tree_index = 0; tree_index < KNOWN_DEPTH; tree_index = tree_index + 1) begin
        known_valid_reg[tree_index] <= 1'b0;
        known_index_reg[tree_index] <= {DEFECT_W{1'b0}};
      end
    end else if ((fsm_reg == FS_IDLE) && start) begin
      open_count_reg <= {OPEN_COUNT_W{1'b0}};
      for (tree_index = 0; tree_index < OPEN_DEPTH; tree_index = tree_index + 1) begin
        open_valid_reg[tree_index] <= 1'b0;
      end
      for (tree_index = 0; tree_index < KNOWN_DEPTH; tree_index = tree_index + 1) begin
        known_valid_reg[tree_index] <= 1'b0;
      end
    end else begin
      if (open_add) begin
        open_valid_reg[open_slot[OPEN_PTR_W-1:0]] <= 1'b1;
        open_root_reg[open_slot[OPEN_PTR_W-1:0]]  <= open_new_root;
        open_count_reg                            <= open_slot + 1'b1;
      end
      if (open_clear) begin
        for (tree_index = 0; tree_index < OPEN_DEPTH; tree_index = tree_index + 1) begin
          if (!open_add || (tree_index != 0)) open_valid_reg[tree_index] <= 1'b0;
        end
        if (!open_add) open_count_reg <= {OPEN_COUNT_W{1'b0}};
      end

      if ((fsm_reg == FS_SCAN) && test_stop) begin
        known_valid_reg[known_ptr_reg] <= 1'b1;
        known_index_reg[known_ptr_reg] <= head_index;
        known_ptr_reg                  <= known_ptr_reg + 1'b1;
      end else if (root_found) begin
        known_valid_reg[known_ptr_reg] <= 1'b1;
        known_index_reg[known_ptr_reg] <= root_query_reg;
        known_ptr_reg                  <= known_ptr_reg + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Scan and root walk
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      fsm_reg              <= FS_IDLE;
      scan_next_reg        <= {DCOUNT_W{1'b0}};
      root_defect_node_reg <= {NODE_W{1'b0}};
      root_query_reg       <= {DEFECT_W{1'b0}};
      seed_valid_reg       <= 1'b0;
      seed_node_reg        <= {NODE_W{1'b0}};
      seed_dir_reg         <= DIR_NONE;
      done_reg             <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (seed_valid_reg && bfs_seed_ready) seed_valid_reg <= 1'b0;
      if (lookup_issue) scan_next_reg <= scan_next_reg + 1'b1;

      case (fsm_reg)
        FS_IDLE: begin
          if (start) begin
            fsm_reg       <= FS_SCAN;
            scan_next_reg <= {DCOUNT_W{1'b0}};
          end
        end

        FS_SCAN: begin
          if (test_stop) begin
            root_defect_node_reg <= head_node;
            root_query_reg       <= head_parent;
            if (!test_self_root) begin
              fsm_reg <= FS_PARENT;
            end else begin
              seed_valid_reg <= head_boundary;
              seed_node_reg  <= head_bedge[BEDGE_W-1:DIR_W];
              seed_dir_reg   <= head_bedge[DIR_W-1:0];
            end
          end else if (scan_end) begin
            fsm_reg  <= FS_IDLE;
            done_reg <= 1'b1;
          end
        end

        FS_PARENT: fsm_reg <= FS_ROOT;

        // parent walk, one hop per cycle
        FS_ROOT: begin
          if (root_found) begin
            fsm_reg        <= FS_SCAN;
            seed_valid_reg <= 1'b1;
            seed_node_reg  <= cl_rd_boundary ? cl_rd_bedge[BEDGE_W-1:DIR_W] : root_defect_node_reg;
            seed_dir_reg   <= cl_rd_boundary ? cl_rd_bedge[DIR_W-1:0] : DIR_NONE;
          end else begin
            root_query_reg <= cl_rd_parent;
          end
        end

        default: fsm_reg <= FS_IDLE;
      endcase
    end
  end

  assign done         = done_reg;
  assign defect_valid = lookup_valid_reg;

  // ==========================================================================
  // Breadth-first search
  // ==========================================================================

  cq_peel_bfs #(
      .D          (D),
      .CHECK_TYPE (CHECK_TYPE),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_bfs (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (start),
      .tag          (tag),
      .rounds       (rounds),
      .seed_valid   (seed_valid_reg),
      .seed_ready   (bfs_seed_ready),
      .seed_node    (seed_node_reg),
      .seed_dir     (seed_dir_reg),
      .direct_valid (direct_seed),
      .direct_node  (head_node),
      .direct_addr  (test_addr_reg),
      .busy         (bfs_busy),
      .visit_count  (visit_count),
      .edge_rd_en   (edge_rd_en),
      .edge_rd_node (edge_rd_node),
      .edge_rd_full (edge_rd_full),
      .link_wr_en   (link_wr_en),
      .link_wr_addr (link_wr_addr),
      .link_wr_data (link_wr_data),
      .link_rd_en   (link_rd_en),
      .link_rd_addr (link_rd_addr),
      .link_rd_data (link_rd_data),
      .state_rd_en  (bfs_state_rd_en),
      .state_rd_addr(bfs_state_rd_addr),
      .state_rd_data(state_rd_data),
      .state_wr_en  (state_wr_en),
      .state_wr_addr(state_wr_addr),
      .state_wr_data(state_wr_data)
  );

endmodule
