// ============================================================================
// cq_peel_bfs.v : breadth-first tree search over fully grown edges
// ============================================================================

module cq_peel_bfs #(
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
    parameter integer ADDR_BITS = $clog2(3 * D * ((D * D - 1) / 2))
) (
    input                   clk,
    input                   rst_n,
    input                   clear,
    input  [     TAG_W-1:0] tag,
    input  [ROUND_BITS-1:0] rounds,
    input                   seed_valid,
    output                  seed_ready,
    input  [ NODE_BITS-1:0] seed_node,
    input  [  DIR_BITS-1:0] seed_dir,
    input                   direct_valid,
    input  [ NODE_BITS-1:0] direct_node,
    input  [ ADDR_BITS-1:0] direct_addr,
    output                  busy,
    output [   ADDR_BITS:0] visit_count,
    output                  edge_rd_en,
    output [ NODE_BITS-1:0] edge_rd_node,
    input  [      DIRS-1:0] edge_rd_full,
    output                  link_wr_en,
    output [ ADDR_BITS-1:0] link_wr_addr,
    output [ NODE_BITS-1:0] link_wr_data,
    output                  link_rd_en,
    output [ ADDR_BITS-1:0] link_rd_addr,
    input  [ NODE_BITS-1:0] link_rd_data,
    output                  state_rd_en,
    output [ ADDR_BITS-1:0] state_rd_addr,
    input  [   ENTRY_W-1:0] state_rd_data,
    output                  state_wr_en,
    output [ ADDR_BITS-1:0] state_wr_addr,
    output [   ENTRY_W-1:0] state_wr_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  `include "cq_geometry.vh"
  `include "cq_flat_addr.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Sizes and fields
  // ==========================================================================

  localparam integer COUNT_W = NODE_ADDR_W + 1;
  localparam integer QUEUE_DEPTH = 8;
  localparam integer QUEUE_PTR_W = 3;
  localparam integer SCAN_DEPTH = 4;
  localparam integer SCAN_PTR_W = 2;

  localparam integer STATE_VISITED = DIR_W;

  localparam [QUEUE_PTR_W:0] QUEUE_FULL = QUEUE_DEPTH[QUEUE_PTR_W:0];
  localparam [SCAN_PTR_W:0] SCAN_FULL = SCAN_DEPTH[SCAN_PTR_W:0];
  // ==========================================================================
  // Geometry table
  // ==========================================================================

  wire [         7:0] rom_kind     [0:NUM_STABS-1];
  wire [4*STAB_W-1:0] rom_neighbour[0:NUM_STABS-1];

  genvar gs, gd;
  generate
    for (gs = 0; gs < NUM_STABS; gs = gs + 1) begin : g_stab
      for (gd = 0; gd < 4; gd = gd + 1) begin : g_dir
        localparam integer KIND = cq_edge_kind(gs, gd);
        localparam integer NEIGHBOUR = (KIND == 1) ? cq_edge_stab(gs, gd) : 0;
        assign rom_kind[gs][2*gd+:2]                = KIND[1:0];
        assign rom_neighbour[gs][STAB_W*gd+:STAB_W] = NEIGHBOUR[STAB_W-1:0];
      end
    end
  endgenerate

  // ==========================================================================
  // Registers
  // ==========================================================================
  // The link table is the queue. Its head is cached in a small local queue
  // so that a pop costs no table read. Nodes pushed while the cache is full
  // stay in the table only and are read back in cycles without a visit
  // write, which keeps the link table at one access per cycle. A queued
  // node keeps the direction back to its parent, which is not scanned.
  // Nodes read back from the table have lost it and are scanned in full.

  reg [NODE_W-1:0] queue_node_reg[0:QUEUE_DEPTH-1];
  reg [DIR_W-1:0] queue_back_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_PTR_W-1:0] queue_rd_ptr_reg;
  reg [QUEUE_PTR_W-1:0] queue_wr_ptr_reg;
  reg [QUEUE_PTR_W:0] queue_count_reg;
  reg [COUNT_W-1:0] tail_reg;
  reg [COUNT_W-1:0] fill_reg;
  reg refill_pending_reg;

  // edge request and response
  reg request_valid_reg;
  reg [NODE_W-1:0] request_node_reg;
  reg [DIR_W-1:0] request_back_reg;
  reg fetch_valid_reg;
  reg [NODE_W-1:0] fetch_node_reg;
  reg [NUM_DIRS-1:0] fetch_allowed_reg;

  // direction scan
  reg [NUM_DIRS-1:0] scan_mask_reg[0:SCAN_DEPTH-1];
  reg [WROUND_W-1:0] scan_round_reg[0:SCAN_DEPTH-1];
  reg [STAB_W-1:0] scan_stab_reg[0:SCAN_DEPTH-1];
  reg [4*STAB_W-1:0] scan_neighbour_reg[0:SCAN_DEPTH-1];
  reg [NODE_ADDR_W-1:0] scan_base_reg[0:SCAN_DEPTH-1];
  reg [SCAN_PTR_W-1:0] scan_rd_ptr_reg;
  reg [SCAN_PTR_W-1:0] scan_wr_ptr_reg;
  reg [SCAN_PTR_W:0] scan_count_reg;

  // visit check and visit write
  reg check_valid_reg;
  reg [NODE_ADDR_W-1:0] check_addr_reg;
  reg [NODE_W-1:0] check_node_reg;
  reg [DIR_W-1:0] check_dir_reg;
  reg visit_valid_reg;
  reg [NODE_ADDR_W-1:0] visit_addr_reg;
  reg [NODE_ADDR_W-1:0] visit_index_reg;
  reg [NODE_W-1:0] visit_node_reg;
  reg [DIR_W-1:0] visit_dir_reg;

  // ==========================================================================
  // State port
  // ==========================================================================
  // The visit write decided in the previous cycle owns the port, then a
  // seed, then the direction scan. The forest tests defects only in cycles
  // that none of these takes.

  wire seed_take = seed_valid && !visit_valid_reg;
  wire scan_step = (scan_count_reg != 0) && !seed_valid && !visit_valid_reg;

  wire [NUM_DIRS-1:0] head_mask = scan_mask_reg[scan_rd_ptr_reg];
  wire [WROUND_W-1:0] head_round = scan_round_reg[scan_rd_ptr_reg];
  wire [STAB_W-1:0] head_stab = scan_stab_reg[scan_rd_ptr_reg];
  wire [4*STAB_W-1:0] head_neighbour = scan_neighbour_reg[scan_rd_ptr_reg];
  wire [NODE_ADDR_W-1:0] head_base = scan_base_reg[scan_rd_ptr_reg];
  wire [NUM_DIRS-1:0] head_pick = head_mask & (~head_mask + 1'b1);
  wire [NUM_DIRS-1:0] head_rest = head_mask & ~head_pick;

  reg [STAB_W-1:0] step_stab;
  reg [WROUND_W-1:0] step_round;
  reg [NODE_ADDR_W-1:0] step_base;
  reg [DIR_W-1:0] step_back;

  always @(*) begin
    step_stab  = head_stab;
    step_round = head_round;
    step_base  = head_base;
    step_back  = DIR_NONE;
    case (1'b1)
      head_pick[DIR_NW]: begin
        step_stab = head_neighbour[STAB_W*0+:STAB_W];
        step_back = DIR_SE;
      end
      head_pick[DIR_NE]: begin
        step_stab = head_neighbour[STAB_W*1+:STAB_W];
        step_back = DIR_SW;
      end
      head_pick[DIR_SW]: begin
        step_stab = head_neighbour[STAB_W*2+:STAB_W];
        step_back = DIR_NE;
      end
      head_pick[DIR_SE]: begin
        step_stab = head_neighbour[STAB_W*3+:STAB_W];
        step_back = DIR_NW;
      end
      head_pick[DIR_PREV]: begin
        step_round = head_round - 1'b1;
        step_base  = head_base - STABS_STEP;
        step_back  = DIR_NEXT;
      end
      head_pick[DIR_NEXT]: begin
        step_round = head_round + 1'b1;
        step_base  = head_base + STABS_STEP;
        step_back  = DIR_PREV;
      end
      default: step_back = DIR_NONE;
    endcase
  end

  wire [NODE_ADDR_W-1:0] step_addr = step_base + {{(NODE_ADDR_W - STAB_W) {1'b0}}, step_stab};
  wire [NODE_ADDR_W-1:0] seed_addr = flat_addr(seed_node);

  assign seed_ready    = !visit_valid_reg;
  assign state_rd_en   = seed_take || scan_step;
  assign state_rd_addr = seed_valid ? seed_addr : step_addr;

  // ==========================================================================
  // Visit check
  // ==========================================================================
  // A read does not see the visit write that follows it by one cycle, so
  // that write is compared by address. A root whose state was read by the
  // defect test of the forest enters here directly.

  wire check_any = check_valid_reg || direct_valid;
  wire [NODE_ADDR_W-1:0] push_addr = direct_valid ? direct_addr : check_addr_reg;
  wire [NODE_W-1:0] push_node = direct_valid ? direct_node : check_node_reg;
  wire [DIR_W-1:0] push_dir = direct_valid ? DIR_NONE : check_dir_reg;
  wire [TAG_W-1:0] check_tag = state_rd_data[ENTRY_W-1:ENTRY_W-TAG_W];
  wire check_current = (check_tag == tag);
  wire check_pending = visit_valid_reg && (visit_addr_reg == push_addr);
  wire check_seen = (check_current && state_rd_data[STATE_VISITED]) || check_pending;
  wire push = check_any && !check_seen;

  // ==========================================================================
  // Queue and edge request
  // ==========================================================================
  // A node pushed into an idle queue is loaded straight into the edge
  // request register. The request node always comes from that register.

  wire [ SCAN_PTR_W:0] scan_reserved = scan_count_reg +
                                       {{SCAN_PTR_W{1'b0}}, request_valid_reg} +
                                       {{SCAN_PTR_W{1'b0}}, fetch_valid_reg};
  wire scan_room = (scan_reserved < SCAN_FULL);
  wire in_sync = (fill_reg == tail_reg) && !refill_pending_reg;
  wire queue_idle = (queue_count_reg == 0) && in_sync;
  wire pop = (queue_count_reg != 0) && scan_room;
  wire bypass = push && queue_idle && scan_room;
  wire push_local = push && !bypass && in_sync && (queue_count_reg != QUEUE_FULL);
  wire [QUEUE_PTR_W:0] queue_reserved = queue_count_reg + {{QUEUE_PTR_W{1'b0}}, refill_pending_reg};
  wire refill = !visit_valid_reg && (fill_reg != tail_reg) && (queue_reserved < QUEUE_FULL);
  wire queue_append = push_local || refill_pending_reg;

  wire request_valid_next = pop || bypass;
  wire [NODE_W-1:0] request_node_next = bypass ? push_node : queue_node_reg[queue_rd_ptr_reg];
  wire [DIR_W-1:0] request_back_next = bypass ? push_dir : queue_back_reg[queue_rd_ptr_reg];

  assign edge_rd_en   = request_valid_reg;
  assign edge_rd_node = request_node_reg;

  // directions worth a visit check, known before the response
  wire [WROUND_W-1:0] request_round = request_node_reg[NODE_W-1:STAB_W];
  wire [STAB_W-1:0] request_stab = request_node_reg[STAB_W-1:0];
  wire [7:0] request_kind = rom_kind[request_stab];
  wire [NUM_DIRS-1:0] request_allowed;

  genvar ga;
  generate
    for (ga = 0; ga < 4; ga = ga + 1) begin : g_allowed
      assign request_allowed[ga] = (request_kind[2*ga+:2] == EDGE_NODE) && (request_back_reg != ga);
    end
  endgenerate
  assign request_allowed[DIR_PREV] = (request_round != {WROUND_W{1'b0}}) &&
                                     (request_back_reg != DIR_PREV);
  assign request_allowed[DIR_NEXT] = ({1'b0, request_round} + 1'b1 != {1'b0, rounds}) &&
                                     (request_back_reg != DIR_NEXT);

  // response
  wire [WROUND_W-1:0] fetch_round = fetch_node_reg[NODE_W-1:STAB_W];
  wire [  STAB_W-1:0] fetch_stab = fetch_node_reg[STAB_W-1:0];
  wire [NUM_DIRS-1:0] fetch_mask = edge_rd_full & fetch_allowed_reg;
  wire                insert = fetch_valid_reg && (fetch_mask != {NUM_DIRS{1'b0}});
  wire                scan_pop = scan_step && (head_rest == {NUM_DIRS{1'b0}});

  // ==========================================================================
  // Table writes of a visit
  // ==========================================================================

  assign state_wr_en = visit_valid_reg;
  assign state_wr_addr = visit_addr_reg;
  assign state_wr_data = {tag, 1'b1, visit_dir_reg};
  assign link_wr_en = visit_valid_reg;
  assign link_wr_addr = visit_index_reg;
  assign link_wr_data = visit_node_reg;
  assign link_rd_en = refill;
  assign link_rd_addr = fill_reg[NODE_ADDR_W-1:0];

  assign visit_count = tail_reg;
  assign busy           = (queue_count_reg != 0) || !in_sync || request_valid_reg ||
                          fetch_valid_reg || (scan_count_reg != 0) || check_valid_reg ||
                          visit_valid_reg;

  // ==========================================================================
  // Control registers
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      queue_rd_ptr_reg   <= {QUEUE_PTR_W{1'b0}};
      queue_wr_ptr_reg   <= {QUEUE_PTR_W{1'b0}};
      queue_count_reg    <= {(QUEUE_PTR_W + 1) {1'b0}};
      tail_reg           <= {COUNT_W{1'b0}};
      fill_reg           <= {COUNT_W{1'b0}};
      refill_pending_reg <= 1'b0;
      request_valid_reg  <= 1'b0;
      fetch_valid_reg    <= 1'b0;
      scan_rd_ptr_reg    <= {SCAN_PTR_W{1'b0}};
      scan_wr_ptr_reg    <= {SCAN_PTR_W{1'b0}};
      scan_count_reg     <= {(SCAN_PTR_W + 1) {1'b0}};
      check_valid_reg    <= 1'b0;
      visit_valid_reg    <= 1'b0;
    end else begin
      if (queue_append) queue_wr_ptr_reg <= queue_wr_ptr_reg + 1'b1;
      if (pop) queue_rd_ptr_reg <= queue_rd_ptr_reg + 1'b1;
      queue_count_reg <= queue_count_reg + {{QUEUE_PTR_W{1'b0}}, queue_append} -
                         {{QUEUE_PTR_W{1'b0}}, pop};
      if (push) tail_reg <= tail_reg + 1'b1;
      if (push_local || bypass || refill) fill_reg <= fill_reg + 1'b1;
      refill_pending_reg <= refill;

      request_valid_reg  <= request_valid_next;
      fetch_valid_reg    <= request_valid_reg;

      if (insert) scan_wr_ptr_reg <= scan_wr_ptr_reg + 1'b1;
      if (scan_pop) scan_rd_ptr_reg <= scan_rd_ptr_reg + 1'b1;
      scan_count_reg <= scan_count_reg + {{SCAN_PTR_W{1'b0}}, insert} -
                        {{SCAN_PTR_W{1'b0}}, scan_pop};

      check_valid_reg <= seed_take || scan_step;
      visit_valid_reg <= push;
    end
  end

  // ==========================================================================
  // Data registers
  // ==========================================================================

  integer queue_index;
  integer scan_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (queue_index = 0; queue_index < QUEUE_DEPTH; queue_index = queue_index + 1) begin
        queue_node_reg[queue_index] <= {NODE_W{1'b0}};
        queue_back_reg[queue_index] <= DIR_NONE;
      end
      request_node_reg  <= {NODE_W{1'b0}};
      request_back_reg  <= DIR_NONE;
      fetch_node_reg    <= {NODE_W{1'b0}};
      fetch_allowed_reg <= {NUM_DIRS{1'b0}};
      check_addr_reg    <= {NODE_ADDR_W{1'b0}};
      check_node_reg    <= {NODE_W{1'b0}};
      check_dir_reg     <= DIR_NONE;
      visit_addr_reg    <= {NODE_ADDR_W{1'b0}};
      visit_index_reg   <= {NODE_ADDR_W{1'b0}};
      visit_node_reg    <= {NODE_W{1'b0}};
      visit_dir_reg     <= DIR_NONE;
    end else begin
      if (queue_append) begin
        queue_node_reg[queue_wr_ptr_reg] <= refill_pending_reg ? link_rd_data : push_node;
        queue_back_reg[queue_wr_ptr_reg] <= refill_pending_reg ? DIR_NONE : push_dir;
      end

      if (request_valid_next) begin
        request_node_reg <= request_node_next;
        request_back_reg <= request_back_next;
      end
      if (request_valid_reg) begin
        fetch_node_reg    <= request_node_reg;
        fetch_allowed_reg <= request_allowed;
      end

      if (seed_take) begin
        check_addr_reg <= seed_addr;
        check_node_reg <= seed_node;
        check_dir_reg  <= seed_dir;
      end else begin
        check_addr_reg <= step_addr;
        check_node_reg <= {step_round, step_stab};
        check_dir_reg  <= step_back;
      end

      visit_addr_reg  <= push_addr;
      visit_index_reg <= tail_reg[NODE_ADDR_W-1:0];
      visit_node_reg  <= push_node;
      visit_dir_reg   <= push_dir;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (scan_index = 0; scan_index < SCAN_DEPTH; scan_index = scan_index + 1) begin
        scan_mask_reg[scan_index]      <= {NUM_DIRS{1'b0}};
        scan_round_reg[scan_index]     <= {WROUND_W{1'b0}};
        scan_stab_reg[scan_index]      <= {STAB_W{1'b0}};
        scan_neighbour_reg[scan_index] <= {(4 * STAB_W) {1'b0}};
        scan_base_reg[scan_index]      <= {NODE_ADDR_W{1'b0}};
      end
    end else begin
      if (insert) begin
        scan_mask_reg[scan_wr_ptr_reg]      <= fetch_mask;
        scan_round_reg[scan_wr_ptr_reg]     <= fetch_round;
        scan_stab_reg[scan_wr_ptr_reg]      <= fetch_stab;
        scan_neighbour_reg[scan_wr_ptr_reg] <= rom_neighbour[fetch_stab];
        scan_base_reg[scan_wr_ptr_reg]      <= flat_addr({fetch_round, {STAB_W{1'b0}}});
      end
      if (scan_step) scan_mask_reg[scan_rd_ptr_reg] <= head_rest;
    end
  end

endmodule
