// ============================================================================
// cq_peeler.v : spanning forest and peel of one window
// ============================================================================

module cq_peeler #(
    parameter integer D           = 17,
    parameter integer CHECK_TYPE  = 0,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    clk,
    rst_n,
    start,
    win_type,
    rounds,
    open_below,
    open_above,
    core_first,
    core_last,
    num_defects,
    busy,
    done,
    frame,
    flip,
    art_below,
    art_above,
    internal_error,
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
    link_rd_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  // window
  input start;
  input win_type;
  input [WROUND_W-1:0] rounds;
  // The open ends need no handling here, because the time-boundary edges
  // are recognized by their round and the growth already decided them.
  /* verilator lint_off UNUSEDSIGNAL */
  input open_below;
  input open_above;
  /* verilator lint_on UNUSEDSIGNAL */
  input [WROUND_W-1:0] core_first;
  input [WROUND_W-1:0] core_last;
  input [DCOUNT_W-1:0] num_defects;
  output busy;
  output done;

  // results
  output [NUM_QUBITS-1:0] frame;
  output flip;
  output [NUM_STABS-1:0] art_below;
  output [NUM_STABS-1:0] art_above;
  output internal_error;

  // cluster table
  output cl_rd_en;
  output [DEFECT_W-1:0] cl_rd_addr;
  input [NODE_W-1:0] cl_rd_node;
  input [DEFECT_W-1:0] cl_rd_parent;
  input cl_rd_boundary;
  input [NODE_W+DIR_W-1:0] cl_rd_bedge;

  // edge support
  output edge_rd_en;
  output [NODE_W-1:0] edge_rd_node;
  input [NUM_DIRS-1:0] edge_rd_full;

  // link table
  output link_wr_en;
  output [NODE_ADDR_W-1:0] link_wr_addr;
  output [NODE_W-1:0] link_wr_data;
  output link_rd_en;
  output [NODE_ADDR_W-1:0] link_rd_addr;
  input [NODE_W-1:0] link_rd_data;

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

  reg  [            2:0] state;
  reg  [      TAG_W-1:0] tag;
  reg  [    COUNT_W-1:0] init_addr;
  reg  [    COUNT_W-1:0] scrub_base;
  reg  [    SLICE_W-1:0] scrub_offset;
  reg  [   DCOUNT_W-1:0] mark_issue;
  reg                    mark_pending;
  reg                    mark_wr_valid;
  reg  [NODE_ADDR_W-1:0] mark_wr_addr;
  reg                    forest_start;
  reg                    walk_start;
  reg                    done_q;

  reg  [   WROUND_W-1:0] rounds_q;
  reg  [   WROUND_W-1:0] core_first_q;
  reg  [   WROUND_W-1:0] core_last_q;
  reg  [   DCOUNT_W-1:0] num_defects_q;

  wire                   forest_done;
  wire                   walk_done;
  wire [    COUNT_W-1:0] visit_count;
  wire [    COUNT_W-1:0] scrub_addr = scrub_base + {{(COUNT_W - SLICE_W) {1'b0}}, scrub_offset};
  wire [    COUNT_W-1:0] scrub_next = scrub_base + SLICE_STEP;
  wire                   mark_issue_now = (state == ST_MARK) && (mark_issue != num_defects_q);

  always @(posedge clk) begin
    if (!rst_n) begin
      state         <= ST_INIT;
      tag           <= {TAG_W{1'b0}};
      init_addr     <= {COUNT_W{1'b0}};
      scrub_base    <= {COUNT_W{1'b0}};
      scrub_offset  <= {SLICE_W{1'b0}};
      mark_issue    <= {DCOUNT_W{1'b0}};
      mark_pending  <= 1'b0;
      mark_wr_valid <= 1'b0;
      mark_wr_addr  <= {NODE_ADDR_W{1'b0}};
      forest_start  <= 1'b0;
      walk_start    <= 1'b0;
      done_q        <= 1'b0;
      rounds_q      <= {WROUND_W{1'b0}};
      core_first_q  <= {WROUND_W{1'b0}};
      core_last_q   <= {WROUND_W{1'b0}};
      num_defects_q <= {DCOUNT_W{1'b0}};
    end else begin
      forest_start  <= 1'b0;
      walk_start    <= 1'b0;
      done_q        <= 1'b0;
      mark_pending  <= mark_issue_now;
      mark_wr_valid <= mark_pending;
      mark_wr_addr  <= node_addr(cl_rd_node);
      case (state)

        // tag 0 into every entry
        ST_INIT: begin
          init_addr <= init_addr + 1'b1;
          if (init_addr == NODES_LAST) state <= ST_IDLE;
        end

        ST_IDLE: begin
          if (start) begin
            state         <= ST_SCRUB;
            tag           <= (tag == TAG_LAST) ? TAG_FIRST : tag + 1'b1;
            rounds_q      <= rounds;
            core_first_q  <= (win_type == WIN_B) ? {WROUND_W{1'b0}} : core_first;
            core_last_q   <= (win_type == WIN_B) ? rounds - 1'b1 : core_last;
            num_defects_q <= num_defects;
            scrub_offset  <= {SLICE_W{1'b0}};
          end
        end

        // One slice of stale entries is cleared per window. No entry holds
        // the new tag yet, so the slice is rewritten without reading it.
        ST_SCRUB: begin
          scrub_offset <= scrub_offset + 1'b1;
          if (scrub_offset == SLICE_LAST) begin
            state      <= ST_MARK;
            mark_issue <= {DCOUNT_W{1'b0}};
            if (scrub_next >= NODES_END) scrub_base <= {COUNT_W{1'b0}};
            else scrub_base <= scrub_next;
          end
        end

        // every defect node starts marked
        ST_MARK: begin
          if (mark_issue_now) mark_issue <= mark_issue + 1'b1;
          if (!mark_issue_now && !mark_pending && !mark_wr_valid) begin
            state        <= ST_FOREST;
            forest_start <= 1'b1;
          end
        end

        ST_FOREST: begin
          if (forest_done) begin
            state      <= ST_WALK;
            walk_start <= 1'b1;
          end
        end

        ST_WALK: begin
          if (walk_done) begin
            state  <= ST_IDLE;
            done_q <= 1'b1;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  assign busy = (state != ST_IDLE);
  assign done = done_q;

  // ==========================================================================
  // Peel state and toggle tables
  // ==========================================================================
  // State entry {tag, visited, mark, parent direction}. The toggle table
  // holds the parity of marked children and is cleared when a node is
  // visited, so it needs no tag.

  wire                   state_rd_en;
  wire [NODE_ADDR_W-1:0] state_rd_addr;
  wire [    STATE_W-1:0] state_rd_data;
  reg                    state_wr_en;
  reg  [NODE_ADDR_W-1:0] state_wr_addr;
  reg  [    STATE_W-1:0] state_wr_data;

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
    case (state)
      ST_INIT: begin
        state_wr_en   = 1'b1;
        state_wr_addr = init_addr[NODE_ADDR_W-1:0];
        state_wr_data = {STATE_W{1'b0}};
      end
      ST_SCRUB: begin
        state_wr_en   = (scrub_addr < NODES_END);
        state_wr_addr = scrub_addr[NODE_ADDR_W-1:0];
        state_wr_data = {STATE_W{1'b0}};
      end
      ST_MARK: begin
        state_wr_en   = mark_wr_valid;
        state_wr_addr = mark_wr_addr;
        state_wr_data = {tag, 1'b0, 1'b1, DIR_NONE};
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

  cq_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(NUM_NODES)
  ) u_state_ram (
      .clk  (clk),
      .re   (state_rd_en),
      .raddr(state_rd_addr),
      .rdata(state_rd_data),
      .we   (state_wr_en),
      .waddr(state_wr_addr),
      .wdata(state_wr_data)
  );

  cq_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(NUM_NODES)
  ) u_toggle_ram (
      .clk  (clk),
      .re   (toggle_rd_en),
      .raddr(toggle_rd_addr),
      .rdata(toggle_rd_data),
      .we   (toggle_wr_en),
      .waddr(toggle_wr_addr),
      .wdata(toggle_wr_data)
  );

  // ==========================================================================
  // Cluster table port
  // ==========================================================================

  wire                forest_cl_rd_en;
  wire [DEFECT_W-1:0] forest_cl_rd_addr;

  assign cl_rd_en   = mark_issue_now | forest_cl_rd_en;
  assign cl_rd_addr = mark_issue_now ? mark_issue[DEFECT_W-1:0] : forest_cl_rd_addr;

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
      .start         (forest_start),
      .tag           (tag),
      .rounds        (rounds_q),
      .num_defects   (num_defects_q),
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
      .start         (walk_start),
      .tag           (tag),
      .visit_count   (visit_count),
      .rounds        (rounds_q),
      .core_first    (core_first_q),
      .core_last     (core_last_q),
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
