// ============================================================================
// cq_peeler.v : spanning forest and peel of one window
// ============================================================================

module cq_peeler #(
    parameter integer D = 17,
    parameter integer CHECK_TYPE = 0,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS = 8,
    // port widths, the same as those of cq_defs.vh
    localparam integer ROUND_BITS = $clog2(3 * D + 1),
    localparam integer NODE_BITS = ROUND_BITS + $clog2((D * D - 1) / 2),
    localparam integer ADDR_BITS = $clog2(3 * D * ((D * D - 1) / 2)),
    localparam integer INDEX_BITS = $clog2(MAX_DEFECTS),
    localparam integer STABS = (D * D - 1) / 2
) (
    input                   clk,
    input                   rst_n,
    input                   start,
    input                   win_type,
    input  [ROUND_BITS-1:0] rounds,
    // The time-boundary edges are recognized by their round, and the growth
    // already decided them, so the open ends are not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input                   open_below,
    input                   open_above,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [ROUND_BITS-1:0] core_first,
    input  [ROUND_BITS-1:0] core_last,
    input  [  INDEX_BITS:0] num_defects,
    output                  busy,
    output                  done,
    output [       D*D-1:0] frame,
    output                  flip,
    output [     STABS-1:0] art_below,
    output [     STABS-1:0] art_above,
    output                  internal_error,
    output                  cl_rd_en,
    output [INDEX_BITS-1:0] cl_rd_addr,
    input  [ NODE_BITS-1:0] cl_rd_node,
    input  [INDEX_BITS-1:0] cl_rd_parent,
    input                   cl_rd_boundary,
    input  [ NODE_BITS+2:0] cl_rd_bedge,
    output                  edge_rd_en,
    output [ NODE_BITS-1:0] edge_rd_node,
    input  [           5:0] edge_rd_full,
    output                  link_wr_en,
    output [ ADDR_BITS-1:0] link_wr_addr,
    output [ NODE_BITS-1:0] link_wr_data,
    output                  link_rd_en,
    output [ ADDR_BITS-1:0] link_rd_addr,
    input  [ NODE_BITS-1:0] link_rd_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Sizes and codes
  // ==========================================================================

  localparam integer TAG_W = 8;
  localparam integer STATE_W = TAG_W + 2 + DIR_W;
  localparam integer COUNT_W = NODE_ADDR_W + 1;
  localparam integer SLICE_SIZE = (NUM_NODES + 253) / 254;
  localparam integer SLICE_W = $clog2(SLICE_SIZE + 1);

  localparam [TAG_W-1:0] TAG_LAST = {TAG_W{1'b1}};
  localparam [TAG_W-1:0] TAG_FIRST = {{(TAG_W - 1) {1'b0}}, 1'b1};

  localparam [2:0] ST_INIT = 3'd0;
  localparam [2:0] ST_IDLE = 3'd1;
  localparam [2:0] ST_SCRUB = 3'd2;
  localparam [2:0] ST_MARK = 3'd3;
  localparam [2:0] ST_FOREST = 3'd4;
  localparam [2:0] ST_WALK = 3'd5;

  localparam integer NODES_LAST_INT = NUM_NODES - 1;
  localparam integer SLICE_LAST_INT = SLICE_SIZE - 1;
  localparam [COUNT_W-1:0] NODES_LAST = NODES_LAST_INT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] NODES_END = NUM_NODES[COUNT_W-1:0];
  localparam [COUNT_W-1:0] SLICE_STEP = SLICE_SIZE[COUNT_W-1:0];
  localparam [SLICE_W-1:0] SLICE_LAST = SLICE_LAST_INT[SLICE_W-1:0];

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
  // Control
  // ==========================================================================

  reg [2:0] state_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [COUNT_W-1:0] init_addr_reg;
  reg [COUNT_W-1:0] scrub_base_reg;
  reg [SLICE_W-1:0] scrub_offset_reg;
  reg [DCOUNT_W-1:0] mark_issue_reg;
  reg mark_pending_reg;
  reg mark_wr_valid_reg;
  reg [NODE_ADDR_W-1:0] mark_wr_addr_reg;
  reg forest_start_reg;
  reg walk_start_reg;
  reg done_reg;

  reg [WROUND_W-1:0] rounds_reg;
  reg [WROUND_W-1:0] core_first_reg;
  reg [WROUND_W-1:0] core_last_reg;
  reg [DCOUNT_W-1:0] num_defects_reg;

  wire forest_done;
  wire walk_done;
  wire [COUNT_W-1:0] visit_count;
  wire [COUNT_W-1:0] scrub_addr = scrub_base_reg + {{(COUNT_W - SLICE_W) {1'b0}}, scrub_offset_reg};
  wire [COUNT_W-1:0] scrub_next = scrub_base_reg + SLICE_STEP;
  wire mark_issue_now = (state_reg == ST_MARK) && (mark_issue_reg != num_defects_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= ST_INIT;
      tag_reg           <= {TAG_W{1'b0}};
      init_addr_reg     <= {COUNT_W{1'b0}};
      scrub_base_reg    <= {COUNT_W{1'b0}};
      scrub_offset_reg  <= {SLICE_W{1'b0}};
      mark_issue_reg    <= {DCOUNT_W{1'b0}};
      mark_pending_reg  <= 1'b0;
      mark_wr_valid_reg <= 1'b0;
      mark_wr_addr_reg  <= {NODE_ADDR_W{1'b0}};
      forest_start_reg  <= 1'b0;
      walk_start_reg    <= 1'b0;
      done_reg          <= 1'b0;
      rounds_reg        <= {WROUND_W{1'b0}};
      core_first_reg    <= {WROUND_W{1'b0}};
      core_last_reg     <= {WROUND_W{1'b0}};
      num_defects_reg   <= {DCOUNT_W{1'b0}};
    end else begin
      forest_start_reg  <= 1'b0;
      walk_start_reg    <= 1'b0;
      done_reg          <= 1'b0;
      mark_pending_reg  <= mark_issue_now;
      mark_wr_valid_reg <= mark_pending_reg;
      mark_wr_addr_reg  <= node_addr(cl_rd_node);
      case (state_reg)

        // tag 0 into every entry
        ST_INIT: begin
          init_addr_reg <= init_addr_reg + 1'b1;
          if (init_addr_reg == NODES_LAST) state_reg <= ST_IDLE;
        end

        ST_IDLE: begin
          if (start) begin
            state_reg        <= ST_SCRUB;
            tag_reg          <= (tag_reg == TAG_LAST) ? TAG_FIRST : tag_reg + 1'b1;
            rounds_reg       <= rounds;
            core_first_reg   <= (win_type == WIN_B) ? {WROUND_W{1'b0}} : core_first;
            core_last_reg    <= (win_type == WIN_B) ? rounds - 1'b1 : core_last;
            num_defects_reg  <= num_defects;
            scrub_offset_reg <= {SLICE_W{1'b0}};
          end
        end

        // One slice of stale entries is cleared per window. No entry holds
        // the new tag yet, so the slice is rewritten without reading it.
        ST_SCRUB: begin
          scrub_offset_reg <= scrub_offset_reg + 1'b1;
          if (scrub_offset_reg == SLICE_LAST) begin
            state_reg      <= ST_MARK;
            mark_issue_reg <= {DCOUNT_W{1'b0}};
            if (scrub_next >= NODES_END) scrub_base_reg <= {COUNT_W{1'b0}};
            else scrub_base_reg <= scrub_next;
          end
        end

        // every defect node starts marked
        ST_MARK: begin
          if (mark_issue_now) mark_issue_reg <= mark_issue_reg + 1'b1;
          if (!mark_issue_now && !mark_pending_reg && !mark_wr_valid_reg) begin
            state_reg        <= ST_FOREST;
            forest_start_reg <= 1'b1;
          end
        end

        ST_FOREST: begin
          if (forest_done) begin
            state_reg      <= ST_WALK;
            walk_start_reg <= 1'b1;
          end
        end

        ST_WALK: begin
          if (walk_done) begin
            state_reg <= ST_IDLE;
            done_reg  <= 1'b1;
          end
        end

        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  assign busy = (state_reg != ST_IDLE);
  assign done = done_reg;

  // ==========================================================================
  // Peel state and toggle tables
  // ==========================================================================
  // State entry {tag, visited, mark, parent direction}. The toggle table
  // holds the parity of marked children and is cleared when a node is
  // visited, so it needs no tag. Both are one-port tables, and every unit
  // below drives a read or a write of each, never both in one cycle.

  reg                    state_wr_en;
  reg  [NODE_ADDR_W-1:0] state_wr_addr;
  reg  [    STATE_W-1:0] state_wr_data;
  wire                   state_rd_en;
  wire [NODE_ADDR_W-1:0] state_rd_addr;
  wire [    STATE_W-1:0] state_rd_data;

  wire                   toggle_rd_en;
  wire [NODE_ADDR_W-1:0] toggle_rd_addr;
  wire                   toggle_rd_data;
  wire                   toggle_wr_en;
  wire [NODE_ADDR_W-1:0] toggle_wr_addr;
  wire                   toggle_wr_data;

  wire                   forest_state_rd_en;
  wire [NODE_ADDR_W-1:0] forest_state_rd_addr;
  wire                   forest_state_wr_en;
  wire [NODE_ADDR_W-1:0] forest_state_wr_addr;
  wire [    STATE_W-1:0] forest_state_wr_data;
  wire                   forest_toggle_wr_en;
  wire [NODE_ADDR_W-1:0] forest_toggle_wr_addr;

  wire                   walk_state_rd_en;
  wire [NODE_ADDR_W-1:0] walk_state_rd_addr;
  wire                   walk_toggle_wr_en;
  wire [NODE_ADDR_W-1:0] walk_toggle_wr_addr;
  wire                   walk_toggle_wr_data;

  wire                   forest_link_rd_en;
  wire [NODE_ADDR_W-1:0] forest_link_rd_addr;
  wire                   walk_link_rd_en;
  wire [NODE_ADDR_W-1:0] walk_link_rd_addr;

  always @(*) begin
    state_wr_en   = 1'b0;
    state_wr_addr = forest_state_wr_addr;
    state_wr_data = forest_state_wr_data;
    case (state_reg)
      ST_INIT: begin
        state_wr_en   = 1'b1;
        state_wr_addr = init_addr_reg[NODE_ADDR_W-1:0];
        state_wr_data = {STATE_W{1'b0}};
      end
      ST_SCRUB: begin
        state_wr_en   = (scrub_addr < NODES_END);
        state_wr_addr = scrub_addr[NODE_ADDR_W-1:0];
        state_wr_data = {STATE_W{1'b0}};
      end
      ST_MARK: begin
        state_wr_en   = mark_wr_valid_reg;
        state_wr_addr = mark_wr_addr_reg;
        state_wr_data = {tag_reg, 1'b0, 1'b1, DIR_NONE};
      end
      ST_FOREST: state_wr_en = forest_state_wr_en;
      default:   state_wr_en = 1'b0;
    endcase
  end

  assign state_rd_en    = forest_state_rd_en | walk_state_rd_en;
  assign state_rd_addr  = walk_state_rd_en ? walk_state_rd_addr : forest_state_rd_addr;
  assign toggle_wr_en   = forest_toggle_wr_en | walk_toggle_wr_en;
  assign toggle_wr_addr = walk_toggle_wr_en ? walk_toggle_wr_addr : forest_toggle_wr_addr;
  assign toggle_wr_data = walk_toggle_wr_en & walk_toggle_wr_data;

  cq_ram_1rw #(
      .WIDTH(STATE_W),
      .DEPTH(NUM_NODES)
  ) u_state_ram (
      .clk  (clk),
      .en   (state_rd_en | state_wr_en),
      .we   (state_wr_en),
      .addr (state_wr_en ? state_wr_addr : state_rd_addr),
      .wdata(state_wr_data),
      .rdata(state_rd_data)
  );

  cq_ram_1rw #(
      .WIDTH(1),
      .DEPTH(NUM_NODES)
  ) u_toggle_ram (
      .clk  (clk),
      .en   (toggle_rd_en | toggle_wr_en),
      .we   (toggle_wr_en),
      .addr (toggle_wr_en ? toggle_wr_addr : toggle_rd_addr),
      .wdata(toggle_wr_data),
      .rdata(toggle_rd_data)
  );

  // ==========================================================================
  // Cluster table port
  // ==========================================================================

  wire                forest_cl_rd_en;
  wire [DEFECT_W-1:0] forest_cl_rd_addr;

  assign cl_rd_en   = mark_issue_now | forest_cl_rd_en;
  assign cl_rd_addr = mark_issue_now ? mark_issue_reg[DEFECT_W-1:0] : forest_cl_rd_addr;

  // ==========================================================================
  // Spanning forest
  // ==========================================================================

  cq_peel_forest #(
      .D          (D),
      .CHECK_TYPE (CHECK_TYPE),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_forest (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (forest_start_reg),
      .tag           (tag_reg),
      .rounds        (rounds_reg),
      .num_defects   (num_defects_reg),
      .done          (forest_done),
      .visit_count   (visit_count),
      .cl_rd_en      (forest_cl_rd_en),
      .cl_rd_addr    (forest_cl_rd_addr),
      .cl_rd_node    (cl_rd_node),
      .cl_rd_parent  (cl_rd_parent),
      .cl_rd_boundary(cl_rd_boundary),
      .cl_rd_bedge   (cl_rd_bedge),
      .edge_rd_en    (edge_rd_en),
      .edge_rd_node  (edge_rd_node),
      .edge_rd_full  (edge_rd_full),
      .link_wr_en    (link_wr_en),
      .link_wr_addr  (link_wr_addr),
      .link_wr_data  (link_wr_data),
      .link_rd_en    (forest_link_rd_en),
      .link_rd_addr  (forest_link_rd_addr),
      .link_rd_data  (link_rd_data),
      .state_rd_en   (forest_state_rd_en),
      .state_rd_addr (forest_state_rd_addr),
      .state_rd_data (state_rd_data),
      .state_wr_en   (forest_state_wr_en),
      .state_wr_addr (forest_state_wr_addr),
      .state_wr_data (forest_state_wr_data),
      .toggle_wr_en  (forest_toggle_wr_en),
      .toggle_wr_addr(forest_toggle_wr_addr)
  );

  // ==========================================================================
  // Peel walk and ownership filter
  // ==========================================================================

  assign link_rd_en   = forest_link_rd_en | walk_link_rd_en;
  assign link_rd_addr = walk_link_rd_en ? walk_link_rd_addr : forest_link_rd_addr;

  cq_peel_walk #(
      .D          (D),
      .CHECK_TYPE (CHECK_TYPE),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (walk_start_reg),
      .tag           (tag_reg),
      .visit_count   (visit_count),
      .rounds        (rounds_reg),
      .core_first    (core_first_reg),
      .core_last     (core_last_reg),
      .done          (walk_done),
      .frame         (frame),
      .flip          (flip),
      .art_below     (art_below),
      .art_above     (art_above),
      .internal_error(internal_error),
      .link_rd_en    (walk_link_rd_en),
      .link_rd_addr  (walk_link_rd_addr),
      .link_rd_data  (link_rd_data),
      .state_rd_en   (walk_state_rd_en),
      .state_rd_addr (walk_state_rd_addr),
      .state_rd_data (state_rd_data),
      .toggle_rd_en  (toggle_rd_en),
      .toggle_rd_addr(toggle_rd_addr),
      .toggle_rd_data(toggle_rd_data),
      .toggle_wr_en  (walk_toggle_wr_en),
      .toggle_wr_addr(walk_toggle_wr_addr),
      .toggle_wr_data(walk_toggle_wr_data)
  );

endmodule
