// ============================================================================
// cq_peel_bfs.v : breadth-first tree search over fully grown edges
// ============================================================================

module cq_peel_bfs #(
    parameter integer D           = 17,
    parameter integer CHECK_TYPE  = 0,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    clk,
    rst_n,
    clear,
    tag,
    rounds,
    seed_valid,
    seed_node,
    seed_dir,
    direct_valid,
    direct_node,
    busy,
    visit_count,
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
  `include "cq_geometry.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TAG_W = 8;
  localparam integer STATE_W = TAG_W + 2 + DIR_W;
  localparam integer COUNT_W = NODE_ADDR_W + 1;

  input clk;
  input rst_n;
  input clear;
  input [TAG_W-1:0] tag;
  input [WROUND_W-1:0] rounds;
  input seed_valid;
  input [NODE_W-1:0] seed_node;
  input [DIR_W-1:0] seed_dir;
  input direct_valid;
  input [NODE_W-1:0] direct_node;
  output busy;
  output [COUNT_W-1:0] visit_count;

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
  // Sizes and fields
  // ==========================================================================

  localparam integer QUEUE_DEPTH = 8;
  localparam integer QUEUE_PTR_W = 3;
  localparam integer SCAN_DEPTH = 4;
  localparam integer SCAN_PTR_W = 2;

  localparam integer STATE_MARK = DIR_W;
  localparam integer STATE_VISITED = DIR_W + 1;

  localparam [QUEUE_PTR_W:0] QUEUE_FULL = QUEUE_DEPTH[QUEUE_PTR_W:0];
  localparam [SCAN_PTR_W:0] SCAN_FULL = SCAN_DEPTH[SCAN_PTR_W:0];
  localparam [NODE_ADDR_W-1:0] STABS_STEP = NUM_STABS[NODE_ADDR_W-1:0];

  function [NODE_ADDR_W-1:0] round_base;
    input [WROUND_W-1:0] round;
    begin
      round_base = {{(NODE_ADDR_W - WROUND_W) {1'b0}}, round} * STABS_STEP;
    end
  endfunction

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
  // Node queue
  // ==========================================================================
  // The link table is the queue. Its head is cached in a small local queue
  // so that popping costs no table read. Nodes pushed while the cache is
  // full stay in the table only and are read back in cycles without a push,
  // so the link table never sees a read and a write in the same cycle.
  // Each queued node keeps the direction back to its parent, which is not
  // scanned because the parent is always visited. Nodes read back from the
  // table have lost it and are scanned in full.

  reg [NODE_W-1:0] queue_node[0:QUEUE_DEPTH-1];
  reg [DIR_W-1:0] queue_back[0:QUEUE_DEPTH-1];
  reg [QUEUE_PTR_W-1:0] queue_rd_ptr;
  reg [QUEUE_PTR_W-1:0] queue_wr_ptr;
  reg [QUEUE_PTR_W:0] queue_count;
  reg [COUNT_W-1:0] tail;
  reg [COUNT_W-1:0] fill;
  reg refill_pending;

  // edge fetch
  reg fetch_valid;
  reg [NODE_W-1:0] fetch_node;
  reg [DIR_W-1:0] fetch_back;

  // direction scan
  reg [NUM_DIRS-1:0] scan_mask[0:SCAN_DEPTH-1];
  reg [WROUND_W-1:0] scan_round[0:SCAN_DEPTH-1];
  reg [STAB_W-1:0] scan_stab[0:SCAN_DEPTH-1];
  reg [4*STAB_W-1:0] scan_neighbour[0:SCAN_DEPTH-1];
  reg [NODE_ADDR_W-1:0] scan_base[0:SCAN_DEPTH-1];
  reg [SCAN_PTR_W-1:0] scan_rd_ptr;
  reg [SCAN_PTR_W-1:0] scan_wr_ptr;
  reg [SCAN_PTR_W:0] scan_count;

  // visit check
  reg check_valid;
  reg [NODE_ADDR_W-1:0] check_addr;
  reg [NODE_W-1:0] check_node;
  reg [DIR_W-1:0] check_dir;
  reg last_wr_valid;
  reg [NODE_ADDR_W-1:0] last_wr_addr;

  // ==========================================================================
  // Fetch the full bits of the next queued node
  // ==========================================================================

  wire [SCAN_PTR_W:0] scan_reserved = scan_count + {{SCAN_PTR_W{1'b0}}, fetch_valid};
  wire scan_room = (scan_reserved < SCAN_FULL);
  wire pop = (queue_count != 0) && scan_room;
  wire bypass;
  wire [NODE_W-1:0] push_node;
  wire [DIR_W-1:0] push_dir;
  wire [NODE_W-1:0] next_node = bypass ? push_node : queue_node[queue_rd_ptr];
  wire [DIR_W-1:0] next_back = bypass ? push_dir : queue_back[queue_rd_ptr];

  assign edge_rd_en   = pop || bypass;
  assign edge_rd_node = next_node;

  wire [WROUND_W-1:0] fetch_round = fetch_node[NODE_W-1:STAB_W];
  wire [  STAB_W-1:0] fetch_stab = fetch_node[STAB_W-1:0];
  wire [         7:0] fetch_kind = rom_kind[fetch_stab];
  wire [NUM_DIRS-1:0] fetch_allowed;
  wire [NUM_DIRS-1:0] fetch_parent;
  wire [NUM_DIRS-1:0] fetch_mask = edge_rd_full & fetch_allowed & ~fetch_parent;
  wire                insert = fetch_valid && (fetch_mask != {NUM_DIRS{1'b0}});

  genvar ga;
  generate
    for (ga = 0; ga < 4; ga = ga + 1) begin : g_allowed
      assign fetch_allowed[ga] = (fetch_kind[2*ga+:2] == EDGE_NODE);
    end
    for (ga = 0; ga < NUM_DIRS; ga = ga + 1) begin : g_parent
      assign fetch_parent[ga] = (fetch_back == ga);
    end
  endgenerate
  assign fetch_allowed[DIR_PREV] = (fetch_round != {WROUND_W{1'b0}});
  assign fetch_allowed[DIR_NEXT] = ({1'b0, fetch_round} + 1'b1 != {1'b0, rounds});

  // ==========================================================================
  // Scan one direction per cycle
  // ==========================================================================

  wire [   NUM_DIRS-1:0] head_mask = scan_mask[scan_rd_ptr];
  wire [   WROUND_W-1:0] head_round = scan_round[scan_rd_ptr];
  wire [     STAB_W-1:0] head_stab = scan_stab[scan_rd_ptr];
  wire [   4*STAB_W-1:0] head_neighbour = scan_neighbour[scan_rd_ptr];
  wire [NODE_ADDR_W-1:0] head_base = scan_base[scan_rd_ptr];
  wire [   NUM_DIRS-1:0] head_pick = head_mask & (~head_mask + 1'b1);
  wire [   NUM_DIRS-1:0] head_rest = head_mask & ~head_pick;
  wire                   scan_step = (scan_count != 0) && !seed_valid;

  reg  [     STAB_W-1:0] step_stab;
  reg  [   WROUND_W-1:0] step_round;
  reg  [NODE_ADDR_W-1:0] step_base;
  reg  [      DIR_W-1:0] step_back;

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
  wire [NODE_ADDR_W-1:0] seed_addr = round_base(
      seed_node[NODE_W-1:STAB_W]
  ) + {{(NODE_ADDR_W - STAB_W) {1'b0}}, seed_node[STAB_W-1:0]};

  assign state_rd_en   = seed_valid || scan_step;
  assign state_rd_addr = seed_valid ? seed_addr : step_addr;

  // ==========================================================================
  // Visit check, push
  // ==========================================================================
  // The state written in the previous cycle is not yet visible to a read
  // issued in that cycle, so its address is compared directly. A root
  // whose state was just read by the defect scan enters here directly.
  // A node pushed into an empty queue has its full bits fetched at once.

  wire check_any = check_valid || direct_valid;
  wire [NODE_ADDR_W-1:0] direct_addr = round_base(
      direct_node[NODE_W-1:STAB_W]
  ) + {{(NODE_ADDR_W - STAB_W) {1'b0}}, direct_node[STAB_W-1:0]};
  wire [NODE_ADDR_W-1:0] push_addr = direct_valid ? direct_addr : check_addr;
  assign push_dir = direct_valid ? DIR_NONE : check_dir;
  wire [TAG_W-1:0] check_tag = state_rd_data[STATE_W-1:STATE_W-TAG_W];
  wire check_current = (check_tag == tag);
  wire                  check_seen = (check_current && state_rd_data[STATE_VISITED]) ||
                                     (last_wr_valid && (last_wr_addr == push_addr));
  wire push = check_any && !check_seen;
  wire queue_idle = (queue_count == 0) && (fill == tail) && !refill_pending;
  wire                  push_local = push && !bypass && (fill == tail) && !refill_pending &&
                                     (queue_count != QUEUE_FULL);

  assign push_node = direct_valid ? direct_node : check_node;
  assign bypass    = push && queue_idle && scan_room;
  wire refill = !check_any && !refill_pending && (fill != tail) && (queue_count != QUEUE_FULL);

  assign state_wr_en = push;
  assign state_wr_addr = push_addr;
  assign state_wr_data = {tag, 1'b1, check_current & state_rd_data[STATE_MARK], push_dir};
  assign toggle_wr_en = push;
  assign toggle_wr_addr = push_addr;

  assign link_wr_en = push;
  assign link_wr_addr = tail[NODE_ADDR_W-1:0];
  assign link_wr_data = push_node;
  assign link_rd_en = refill;
  assign link_rd_addr = fill[NODE_ADDR_W-1:0];

  assign visit_count = tail;
  // A fetch that finds no direction to scan ends the search in its cycle.
  assign busy = (queue_count != 0) || (fill != tail) || refill_pending || insert ||
                (scan_count != 0) || check_valid;

  // ==========================================================================
  // Registers
  // ==========================================================================

  wire    queue_append = push_local || refill_pending;
  wire    scan_pop = scan_step && (head_rest == {NUM_DIRS{1'b0}});

  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_rd_ptr   <= {QUEUE_PTR_W{1'b0}};
      queue_wr_ptr   <= {QUEUE_PTR_W{1'b0}};
      queue_count    <= {(QUEUE_PTR_W + 1) {1'b0}};
      tail           <= {COUNT_W{1'b0}};
      fill           <= {COUNT_W{1'b0}};
      refill_pending <= 1'b0;
      fetch_valid    <= 1'b0;
      fetch_node     <= {NODE_W{1'b0}};
      scan_rd_ptr    <= {SCAN_PTR_W{1'b0}};
      scan_wr_ptr    <= {SCAN_PTR_W{1'b0}};
      scan_count     <= {(SCAN_PTR_W + 1) {1'b0}};
      check_valid    <= 1'b0;
      check_addr     <= {NODE_ADDR_W{1'b0}};
      check_node     <= {NODE_W{1'b0}};
      check_dir      <= DIR_NONE;
      last_wr_valid  <= 1'b0;
      last_wr_addr   <= {NODE_ADDR_W{1'b0}};
      fetch_back     <= DIR_NONE;
      for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
        queue_node[i] <= {NODE_W{1'b0}};
        queue_back[i] <= DIR_NONE;
      end
      for (i = 0; i < SCAN_DEPTH; i = i + 1) begin
        scan_mask[i]      <= {NUM_DIRS{1'b0}};
        scan_round[i]     <= {WROUND_W{1'b0}};
        scan_stab[i]      <= {STAB_W{1'b0}};
        scan_neighbour[i] <= {(4 * STAB_W) {1'b0}};
        scan_base[i]      <= {NODE_ADDR_W{1'b0}};
      end
    end else if (clear) begin
      queue_rd_ptr   <= {QUEUE_PTR_W{1'b0}};
      queue_wr_ptr   <= {QUEUE_PTR_W{1'b0}};
      queue_count    <= {(QUEUE_PTR_W + 1) {1'b0}};
      tail           <= {COUNT_W{1'b0}};
      fill           <= {COUNT_W{1'b0}};
      refill_pending <= 1'b0;
      fetch_valid    <= 1'b0;
      scan_rd_ptr    <= {SCAN_PTR_W{1'b0}};
      scan_wr_ptr    <= {SCAN_PTR_W{1'b0}};
      scan_count     <= {(SCAN_PTR_W + 1) {1'b0}};
      check_valid    <= 1'b0;
      last_wr_valid  <= 1'b0;
    end else begin

      // local queue
      if (queue_append) begin
        queue_node[queue_wr_ptr] <= refill_pending ? link_rd_data : push_node;
        queue_back[queue_wr_ptr] <= refill_pending ? DIR_NONE : push_dir;
        queue_wr_ptr             <= queue_wr_ptr + 1'b1;
      end
      if (pop) queue_rd_ptr <= queue_rd_ptr + 1'b1;
      queue_count <= queue_count + queue_append - pop;
      if (push) tail <= tail + 1'b1;
      if (push_local || bypass || refill) fill <= fill + 1'b1;
      refill_pending <= refill;

      // edge fetch
      fetch_valid    <= pop || bypass;
      if (pop || bypass) begin
        fetch_node <= next_node;
        fetch_back <= next_back;
      end

      // direction scan
      if (insert) begin
        scan_mask[scan_wr_ptr]      <= fetch_mask;
        scan_round[scan_wr_ptr]     <= fetch_round;
        scan_stab[scan_wr_ptr]      <= fetch_stab;
        scan_neighbour[scan_wr_ptr] <= rom_neighbour[fetch_stab];
        scan_base[scan_wr_ptr]      <= round_base(fetch_round);
        scan_wr_ptr                 <= scan_wr_ptr + 1'b1;
      end
      if (scan_step) scan_mask[scan_rd_ptr] <= head_rest;
      if (scan_pop) scan_rd_ptr <= scan_rd_ptr + 1'b1;
      scan_count  <= scan_count + insert - scan_pop;

      // visit check
      check_valid <= seed_valid || scan_step;
      if (seed_valid) begin
        check_addr <= seed_addr;
        check_node <= seed_node;
        check_dir  <= seed_dir;
      end else begin
        check_addr <= step_addr;
        check_node <= {step_round, step_stab};
        check_dir  <= step_back;
      end
      last_wr_valid <= push;
      last_wr_addr  <= push_addr;
    end
  end

endmodule
