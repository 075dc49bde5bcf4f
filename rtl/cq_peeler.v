// ============================================================================
// cq_peeler.v : spanning forest and peel of one window
// ============================================================================

module cq_peeler #(
    parameter integer D = 17,
    parameter integer CHECK_TYPE = 0,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS = 8,
    // port widths, the same as those of cq_defs.vh
    parameter integer DIR_BITS = 3,
    parameter integer DIRS = 6,
    parameter integer ROUND_BITS = $clog2(3 * D + 1),
    parameter integer NODE_BITS = ROUND_BITS + $clog2((D * D - 1) / 2),
    parameter integer ADDR_BITS = $clog2(3 * D * ((D * D - 1) / 2)),
    parameter integer INDEX_BITS = $clog2(MAX_DEFECTS),
    parameter integer STABS = (D * D - 1) / 2,
    parameter integer QUBITS = D * D
) (
    input                           clk,
    input                           rst_n,
    input                           start,
    input                           win_type,
    input  [        ROUND_BITS-1:0] rounds,
    // The time-boundary edges are recognized by their round, and the growth
    // already decided them, so the open ends are not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input                           open_below,
    input                           open_above,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [        ROUND_BITS-1:0] core_first,
    input  [        ROUND_BITS-1:0] core_last,
    input  [          INDEX_BITS:0] num_defects,
    output                          busy,
    output                          done,
    output [            QUBITS-1:0] frame,
    output                          flip,
    output [             STABS-1:0] art_below,
    output [             STABS-1:0] art_above,
    output                          internal_error,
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
    input  [         NODE_BITS-1:0] link_rd_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  `include "cq_flat_addr.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Sizes and codes
  // ==========================================================================

  localparam integer TAG_W = 8;
  localparam integer STATE_W = TAG_W + 1 + DIR_W;
  localparam integer TOGGLE_W = TAG_W + 1;
  localparam integer COUNT_W = NODE_ADDR_W + 1;
  localparam integer SLICE_SIZE = (NUM_NODES + 253) / 254;
  localparam integer SLICE_W = $clog2(SLICE_SIZE + 1);

  localparam [TAG_W-1:0] TAG_LAST = {TAG_W{1'b1}};
  localparam [TAG_W-1:0] TAG_FIRST = {{(TAG_W - 1) {1'b0}}, 1'b1};

  localparam [2:0] ST_INIT = 3'd0;
  localparam [2:0] ST_IDLE = 3'd1;
  localparam [2:0] ST_SCRUB = 3'd2;
  localparam [2:0] ST_FOREST = 3'd3;
  localparam [2:0] ST_WALK = 3'd4;

  localparam integer NODES_LAST_INT = NUM_NODES - 1;
  localparam integer SLICE_LAST_INT = SLICE_SIZE - 1;
  localparam [COUNT_W-1:0] NODES_LAST = NODES_LAST_INT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] NODES_END = NUM_NODES[COUNT_W-1:0];
  localparam [COUNT_W-1:0] SLICE_STEP = SLICE_SIZE[COUNT_W-1:0];
  localparam [SLICE_W-1:0] SLICE_LAST = SLICE_LAST_INT[SLICE_W-1:0];

  // ==========================================================================
  // Control
  // ==========================================================================

  reg [2:0] state_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [COUNT_W-1:0] init_addr_reg;
  reg [COUNT_W-1:0] scrub_base_reg;
  reg [SLICE_W-1:0] scrub_offset_reg;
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
  wire forest_defect_valid;
  wire walk_done;
  wire [COUNT_W-1:0] visit_count;
  wire [COUNT_W-1:0] scrub_addr = scrub_base_reg + {{(COUNT_W - SLICE_W) {1'b0}}, scrub_offset_reg};
  wire [COUNT_W-1:0] scrub_next = scrub_base_reg + SLICE_STEP;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= ST_INIT;
      tag_reg           <= {TAG_W{1'b0}};
      init_addr_reg     <= {COUNT_W{1'b0}};
      scrub_base_reg    <= {COUNT_W{1'b0}};
      scrub_offset_reg  <= {SLICE_W{1'b0}};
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
      mark_wr_valid_reg <= forest_defect_valid;
      mark_wr_addr_reg  <= flat_addr(cl_rd_node);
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
            state_reg        <= ST_FOREST;
            forest_start_reg <= 1'b1;
            if (scrub_next >= NODES_END) scrub_base_reg <= {COUNT_W{1'b0}};
            else scrub_base_reg <= scrub_next;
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
  // State entry {tag, visited, parent direction}. Toggle entry {tag, bit},
  // where the bit is the defect mark of the node, written while the forest
  // reads the defect ahead of its test, XOR the parities of its marked
  // children, gathered by the walk. Both are one-port tables, and no unit
  // drives a read and a write of one table in the same cycle.

  reg                    state_wr_en;
  reg  [NODE_ADDR_W-1:0] state_wr_addr;
  reg  [    STATE_W-1:0] state_wr_data;
  wire                   state_rd_en;
  wire [NODE_ADDR_W-1:0] state_rd_addr;
  wire [    STATE_W-1:0] state_rd_data;

  wire                   toggle_rd_en;
  wire [NODE_ADDR_W-1:0] toggle_rd_addr;
  wire [   TOGGLE_W-1:0] toggle_rd_data;
  reg                    toggle_wr_en;
  reg  [NODE_ADDR_W-1:0] toggle_wr_addr;
  reg  [   TOGGLE_W-1:0] toggle_wr_data;

  wire                   forest_state_rd_en;
  wire [NODE_ADDR_W-1:0] forest_state_rd_addr;
  wire                   forest_state_wr_en;
  wire [NODE_ADDR_W-1:0] forest_state_wr_addr;
  wire [    STATE_W-1:0] forest_state_wr_data;

  wire                   walk_state_rd_en;
  wire [NODE_ADDR_W-1:0] walk_state_rd_addr;
  wire                   walk_toggle_wr_en;
  wire [NODE_ADDR_W-1:0] walk_toggle_wr_addr;
  wire [   TOGGLE_W-1:0] walk_toggle_wr_data;

  wire                   forest_link_rd_en;
  wire [NODE_ADDR_W-1:0] forest_link_rd_addr;
  wire                   walk_link_rd_en;
  wire [NODE_ADDR_W-1:0] walk_link_rd_addr;

  // write ports of both tables
  always @(*) begin
    state_wr_en    = 1'b0;
    state_wr_addr  = forest_state_wr_addr;
    state_wr_data  = forest_state_wr_data;
    toggle_wr_en   = 1'b0;
    toggle_wr_addr = walk_toggle_wr_addr;
    toggle_wr_data = walk_toggle_wr_data;
    case (state_reg)
      ST_INIT: begin
        state_wr_en    = 1'b1;
        state_wr_addr  = init_addr_reg[NODE_ADDR_W-1:0];
        state_wr_data  = {STATE_W{1'b0}};
        toggle_wr_en   = 1'b1;
        toggle_wr_addr = init_addr_reg[NODE_ADDR_W-1:0];
        toggle_wr_data = {TOGGLE_W{1'b0}};
      end
      ST_SCRUB: begin
        state_wr_en    = (scrub_addr < NODES_END);
        state_wr_addr  = scrub_addr[NODE_ADDR_W-1:0];
        state_wr_data  = {STATE_W{1'b0}};
        toggle_wr_en   = (scrub_addr < NODES_END);
        toggle_wr_addr = scrub_addr[NODE_ADDR_W-1:0];
        toggle_wr_data = {TOGGLE_W{1'b0}};
      end
      ST_FOREST: begin
        state_wr_en    = forest_state_wr_en;
        toggle_wr_en   = mark_wr_valid_reg;
        toggle_wr_addr = mark_wr_addr_reg;
        toggle_wr_data = {tag_reg, 1'b1};
      end
      ST_WALK: toggle_wr_en = walk_toggle_wr_en;
      default: begin
      end
    endcase
  end

  assign state_rd_en   = forest_state_rd_en | walk_state_rd_en;
  assign state_rd_addr = walk_state_rd_en ? walk_state_rd_addr : forest_state_rd_addr;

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
      .WIDTH(TOGGLE_W),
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

  assign cl_rd_en   = forest_cl_rd_en;
  assign cl_rd_addr = forest_cl_rd_addr;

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
      .defect_valid  (forest_defect_valid),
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
      .state_wr_data (forest_state_wr_data)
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
      .state_rd_dir  (state_rd_data[DIR_W-1:0]),
      .toggle_rd_en  (toggle_rd_en),
      .toggle_rd_addr(toggle_rd_addr),
      .toggle_rd_data(toggle_rd_data),
      .toggle_wr_en  (walk_toggle_wr_en),
      .toggle_wr_addr(walk_toggle_wr_addr),
      .toggle_wr_data(walk_toggle_wr_data)
  );

endmodule
