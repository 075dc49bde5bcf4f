// ============================================================================
// cq_edge_support.v : banked edge support with read-modify-write
// ============================================================================

module cq_edge_support #(
    parameter integer D           = 17,
    parameter integer CHECK_TYPE  = 0,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    clk,
    rst_n,
    cur_tag,
    rounds,
    open_below,
    open_above,
    weight_s,
    weight_t,
    clear_valid,
    clear_addr,
    req_valid,
    req_grow,
    req_node,
    rsp_valid,
    rsp_grow,
    rsp_node,
    rsp_full,
    rsp_new,
    rsp_open
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Bank geometry
  // --------------------------------------------------------------------------
  localparam integer TAG_W = 8;
  localparam integer EDGE_W = TAG_W + SUPPORT_W;
  localparam integer HALF = (D + 1) / 2;
  localparam integer OFFSET_W = $clog2(HALF * HALF);
  localparam integer SPACE_DEPTH = WIN_ROUNDS * HALF * HALF;
  localparam integer TIME_DEPTH = ((WIN_ROUNDS / 2) + 1) * NUM_STABS;
  localparam integer SPACE_ADDR_W = $clog2(SPACE_DEPTH);
  localparam integer TIME_ADDR_W = $clog2(TIME_DEPTH);
  localparam integer NUM_BANKS = 6;

  input clk;
  input rst_n;

  // window
  input [TAG_W-1:0] cur_tag;
  input [WROUND_W-1:0] rounds;
  input open_below;
  input open_above;
  input [WEIGHT_W-1:0] weight_s;
  input [WEIGHT_W-1:0] weight_t;

  // tag clear
  input clear_valid;
  input [NODE_ADDR_W-1:0] clear_addr;

  // node request
  input req_valid;
  input req_grow;
  input [NODE_W-1:0] req_node;

  // response, one cycle later
  output rsp_valid;
  output rsp_grow;
  output [NODE_W-1:0] rsp_node;
  output [NUM_DIRS-1:0] rsp_full;
  output [NUM_DIRS-1:0] rsp_new;
  output rsp_open;

  // --------------------------------------------------------------------------
  // Request decode
  // --------------------------------------------------------------------------
  wire [WROUND_W-1:0] req_round = req_node[NODE_W-1:STAB_W];
  wire [STAB_W-1:0] req_stab = req_node[STAB_W-1:0];
  wire [7:0] rom_kind;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4*STAB_W-1:0] rom_neighbour;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] rom_dir_bank;
  wire [7:0] rom_bank_dir;
  wire [4*OFFSET_W-1:0] rom_offset;

  cq_stab_rom #(
      .D          (D),
      .CHECK_TYPE (CHECK_TYPE),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) u_rom (
      .stabilizer   (req_stab),
      .dir_kind     (rom_kind),
      .dir_neighbour(rom_neighbour),
      .dir_bank     (rom_dir_bank),
      .bank_dir     (rom_bank_dir),
      .bank_offset  (rom_offset)
  );

  wire prev_exists = (req_round != {WROUND_W{1'b0}}) || open_below;
  wire next_exists = (req_round != rounds - 1'b1) || open_above;
  localparam integer HALF_SQUARE = HALF * HALF;
  localparam [SPACE_ADDR_W-1:0] ROUND_SPACE = HALF_SQUARE[SPACE_ADDR_W-1:0];
  localparam [TIME_ADDR_W-1:0] ROUND_TIME = NUM_STABS[TIME_ADDR_W-1:0];
  localparam [NODE_ADDR_W:0] SPACE_LIMIT = SPACE_DEPTH[NODE_ADDR_W:0];
  localparam [NODE_ADDR_W:0] TIME_LIMIT = TIME_DEPTH[NODE_ADDR_W:0];

  wire [SPACE_ADDR_W-1:0] space_round = {{(SPACE_ADDR_W - WROUND_W) {1'b0}}, req_round};
  wire [TIME_ADDR_W-1:0] time_round = {
    {(TIME_ADDR_W - WROUND_W + 1) {1'b0}}, req_round[WROUND_W-1:1]
  };
  wire [TIME_ADDR_W-1:0] time_stab = {{(TIME_ADDR_W - STAB_W) {1'b0}}, req_stab};
  wire [SPACE_ADDR_W-1:0] space_base = space_round * ROUND_SPACE;
  wire [TIME_ADDR_W-1:0] time_base = time_round * ROUND_TIME + time_stab;

  reg [SPACE_ADDR_W-1:0] req_space_addr[0:3];
  reg [TIME_ADDR_W-1:0] req_time_addr[0:1];
  reg [NUM_BANKS-1:0] req_exists;
  integer b;

  always @(*) begin
    for (b = 0; b < 4; b = b + 1) begin
      req_space_addr[b] = space_base + {{(SPACE_ADDR_W - OFFSET_W) {1'b0}}, rom_offset[b*OFFSET_W+:OFFSET_W]};
      req_exists[b] = rom_kind[rom_bank_dir[b*2+:2]*2+:2] != EDGE_NONE;
    end
    req_time_addr[0] = req_round[0] ? time_base + ROUND_TIME : time_base;
    req_time_addr[1] = time_base;
    req_exists[4]    = req_round[0] ? next_exists : prev_exists;
    req_exists[5]    = req_round[0] ? prev_exists : next_exists;
  end

  // --------------------------------------------------------------------------
  // Response stage registers
  // --------------------------------------------------------------------------
  reg stage_valid;
  reg stage_grow;
  reg [NODE_W-1:0] stage_node;
  reg [NUM_BANKS-1:0] stage_exists;
  reg [7:0] stage_dir_bank;
  reg stage_odd;
  reg [SPACE_ADDR_W-1:0] stage_space_addr[0:3];
  reg [TIME_ADDR_W-1:0] stage_time_addr[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_grow  <= 1'b0;
    end else begin
      stage_valid <= req_valid;
      stage_grow  <= req_valid && req_grow;
    end
  end

  always @(posedge clk) begin
    if (req_valid) begin
      stage_node          <= req_node;
      stage_exists        <= req_exists;
      stage_dir_bank      <= rom_dir_bank;
      stage_odd           <= req_round[0];
      stage_space_addr[0] <= req_space_addr[0];
      stage_space_addr[1] <= req_space_addr[1];
      stage_space_addr[2] <= req_space_addr[2];
      stage_space_addr[3] <= req_space_addr[3];
      stage_time_addr[0]  <= req_time_addr[0];
      stage_time_addr[1]  <= req_time_addr[1];
    end
  end

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  wire [EDGE_W-1:0] bank_rdata[0:NUM_BANKS-1];
  reg [NUM_BANKS-1:0] bank_we;
  reg [SUPPORT_W-1:0] bank_new[0:NUM_BANKS-1];
  wire clear_space = clear_valid && ({1'b0, clear_addr} < SPACE_LIMIT);
  wire clear_time = clear_valid && ({1'b0, clear_addr} < TIME_LIMIT);

  genvar gb;
  generate
    for (gb = 0; gb < 4; gb = gb + 1) begin : g_space
      cq_ram_1r1w #(
          .WIDTH(EDGE_W),
          .DEPTH(SPACE_DEPTH)
      ) u_bank (
          .clk  (clk),
          .re   (req_valid && req_exists[gb]),
          .raddr(req_space_addr[gb]),
          .rdata(bank_rdata[gb]),
          .we   (clear_space || bank_we[gb]),
          .waddr(clear_valid ? clear_addr[SPACE_ADDR_W-1:0] : stage_space_addr[gb]),
          .wdata(clear_valid ? {EDGE_W{1'b0}} : {cur_tag, bank_new[gb]})
      );
    end
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_time
      cq_ram_1r1w #(
          .WIDTH(EDGE_W),
          .DEPTH(TIME_DEPTH)
      ) u_bank (
          .clk  (clk),
          .re   (req_valid && req_exists[4+gb]),
          .raddr(req_time_addr[gb]),
          .rdata(bank_rdata[4+gb]),
          .we   (clear_time || bank_we[4+gb]),
          .waddr(clear_valid ? clear_addr[TIME_ADDR_W-1:0] : stage_time_addr[gb]),
          .wdata(clear_valid ? {EDGE_W{1'b0}} : {cur_tag, bank_new[4+gb]})
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Update
  // --------------------------------------------------------------------------
  // A node that shares an edge with the node just before it reads the bank
  // in the cycle the earlier update is written, so the RAM returns the old
  // support. The last write of each bank is kept and forwarded on a match.
  reg [NUM_BANKS-1:0] bypass_valid;
  reg [SUPPORT_W-1:0] bypass_support[0:NUM_BANKS-1];
  reg [TIME_ADDR_W-1:0] bypass_time_addr[0:1];
  reg [SPACE_ADDR_W-1:0] bypass_space_addr[0:3];

  reg [NUM_BANKS-1:0] bank_hit;
  reg [SUPPORT_W-1:0] bank_support[0:NUM_BANKS-1];
  reg [SUPPORT_W-1:0] bank_limit[0:NUM_BANKS-1];
  reg [NUM_BANKS-1:0] bank_full;
  reg [NUM_BANKS-1:0] bank_newly_full;
  reg [NUM_DIRS-1:0] dir_full;
  reg [NUM_DIRS-1:0] dir_new;
  integer k;

  always @(*) begin
    for (k = 0; k < NUM_BANKS; k = k + 1) begin
      if (k < 4) begin
        bank_hit[k]   = bypass_valid[k] && (bypass_space_addr[k%4] == stage_space_addr[k%4]);
        bank_limit[k] = {weight_s, 1'b0};
      end else begin
        bank_hit[k]   = bypass_valid[k] && (bypass_time_addr[k%2] == stage_time_addr[k%2]);
        bank_limit[k] = {weight_t, 1'b0};
      end
      if (bank_hit[k]) bank_support[k] = bypass_support[k];
      else if (bank_rdata[k][EDGE_W-1:SUPPORT_W] == cur_tag)
        bank_support[k] = bank_rdata[k][SUPPORT_W-1:0];
      else bank_support[k] = {SUPPORT_W{1'b0}};
      bank_we[k]         = stage_grow && stage_exists[k] && (bank_support[k] < bank_limit[k]);
      bank_new[k]        = bank_support[k] + {{(SUPPORT_W - 1) {1'b0}}, bank_we[k]};
      bank_full[k]       = stage_exists[k] && (bank_new[k] >= bank_limit[k]);
      bank_newly_full[k] = bank_we[k] && (bank_new[k] >= bank_limit[k]);
    end
    for (k = 0; k < 4; k = k + 1) begin
      dir_full[k] = bank_full[{1'b0, stage_dir_bank[k*2+:2]}];
      dir_new[k]  = bank_newly_full[{1'b0, stage_dir_bank[k*2+:2]}];
    end
    dir_full[DIR_PREV] = stage_odd ? bank_full[5] : bank_full[4];
    dir_new[DIR_PREV]  = stage_odd ? bank_newly_full[5] : bank_newly_full[4];
    dir_full[DIR_NEXT] = stage_odd ? bank_full[4] : bank_full[5];
    dir_new[DIR_NEXT]  = stage_odd ? bank_newly_full[4] : bank_newly_full[5];
  end

  always @(posedge clk) begin
    if (!rst_n) bypass_valid <= {NUM_BANKS{1'b0}};
    else bypass_valid <= clear_valid ? {NUM_BANKS{1'b0}} : bank_we;
  end

  always @(posedge clk) begin
    for (k = 0; k < NUM_BANKS; k = k + 1) bypass_support[k] <= bank_new[k];
    for (k = 0; k < 4; k = k + 1) bypass_space_addr[k] <= stage_space_addr[k];
    bypass_time_addr[0] <= stage_time_addr[0];
    bypass_time_addr[1] <= stage_time_addr[1];
  end

  // --------------------------------------------------------------------------
  // Response
  // --------------------------------------------------------------------------
  assign rsp_valid = stage_valid;
  assign rsp_grow  = stage_grow;
  assign rsp_node  = stage_node;
  assign rsp_full  = dir_full;
  assign rsp_new   = dir_new;
  assign rsp_open  = |(stage_exists & ~bank_full);

endmodule
