// ============================================================================
// cq_edge_support.v : banked edge support on one-port RAMs
// ============================================================================

module cq_edge_support #(
    parameter  integer D              = 17,
    parameter  integer CHECK_TYPE     = 0,
    parameter  integer MAX_DEFECTS    = 1024,
    parameter  integer RING_SLOTS     = 8,
    localparam integer WROUND_BITS    = $clog2(3 * D + 1),
    localparam integer NODE_BITS      = WROUND_BITS + $clog2((D * D - 1) / 2),
    localparam integer NODE_ADDR_BITS = $clog2(3 * D * ((D * D - 1) / 2)),
    localparam integer TAG_BITS       = 8,
    localparam integer WEIGHT_BITS    = 3,
    localparam integer DIR_COUNT      = 6
) (
    input                       clk,
    input                       rst_n,
    input  [      TAG_BITS-1:0] cur_tag,
    input  [   WROUND_BITS-1:0] rounds,
    input                       open_below,
    input                       open_above,
    input  [   WEIGHT_BITS-1:0] weight_s,
    input  [   WEIGHT_BITS-1:0] weight_t,
    input                       clear_valid,
    input  [NODE_ADDR_BITS-1:0] clear_addr,
    input                       req_valid,
    input                       req_grow,
    input  [     NODE_BITS-1:0] req_node,
    output                      rsp_valid,
    output                      rsp_grow,
    output [     NODE_BITS-1:0] rsp_node,
    output [     DIR_COUNT-1:0] rsp_full,
    output [     DIR_COUNT-1:0] rsp_new,
    output                      rsp_open
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Bank geometry
  // --------------------------------------------------------------------------
  localparam integer EDGE_W = TAG_BITS + SUPPORT_W;
  localparam integer HALF = (D + 1) / 2;
  localparam integer HALF_SQUARE = HALF * HALF;
  localparam integer OFFSET_W = $clog2(HALF_SQUARE);
  localparam integer SPACE_DEPTH = WIN_ROUNDS * HALF_SQUARE;
  localparam integer TIME_DEPTH = ((WIN_ROUNDS / 2) + 1) * NUM_STABS;
  localparam integer SPACE_ADDR_W = $clog2(SPACE_DEPTH);
  localparam integer TIME_ADDR_W = $clog2(TIME_DEPTH);
  localparam integer NUM_SPACE_BANKS = 4;
  localparam integer NUM_TIME_BANKS = 2;
  localparam integer NUM_BANKS = NUM_SPACE_BANKS + NUM_TIME_BANKS;
  localparam integer BANK_PREV_EVEN = 4;
  localparam integer BANK_NEXT_EVEN = 5;

  localparam [SPACE_ADDR_W-1:0] ROUND_SPACE = HALF_SQUARE[SPACE_ADDR_W-1:0];
  localparam [TIME_ADDR_W-1:0] ROUND_TIME = NUM_STABS[TIME_ADDR_W-1:0];
  localparam [NODE_ADDR_W:0] SPACE_LIMIT = SPACE_DEPTH[NODE_ADDR_W:0];
  localparam [NODE_ADDR_W:0] TIME_LIMIT = TIME_DEPTH[NODE_ADDR_W:0];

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

  wire [SPACE_ADDR_W-1:0] space_round = {{(SPACE_ADDR_W - WROUND_W) {1'b0}}, req_round};
  wire [TIME_ADDR_W-1:0] time_round = {
    {(TIME_ADDR_W - WROUND_W + 1) {1'b0}}, req_round[WROUND_W-1:1]
  };
  wire [TIME_ADDR_W-1:0] time_stab = {{(TIME_ADDR_W - STAB_W) {1'b0}}, req_stab};
  wire [SPACE_ADDR_W-1:0] space_base = space_round * ROUND_SPACE;
  wire [TIME_ADDR_W-1:0] time_base = time_round * ROUND_TIME + time_stab;

  reg [SPACE_ADDR_W-1:0] req_space_addr[0:NUM_SPACE_BANKS-1];
  reg [TIME_ADDR_W-1:0] req_time_addr[0:NUM_TIME_BANKS-1];
  reg [NUM_BANKS-1:0] req_exists;

  always @(*) begin : p_decode
    integer bank;
    for (bank = 0; bank < NUM_SPACE_BANKS; bank = bank + 1) begin
      req_space_addr[bank] = space_base
          + {{(SPACE_ADDR_W - OFFSET_W) {1'b0}}, rom_offset[bank*OFFSET_W+:OFFSET_W]};
      req_exists[bank] = rom_kind[rom_bank_dir[bank*2+:2]*2+:2] != EDGE_NONE;
    end
    req_time_addr[0]           = req_round[0] ? time_base + ROUND_TIME : time_base;
    req_time_addr[1]           = time_base;
    req_exists[BANK_PREV_EVEN] = req_round[0] ? next_exists : prev_exists;
    req_exists[BANK_NEXT_EVEN] = req_round[0] ? prev_exists : next_exists;
  end

  // --------------------------------------------------------------------------
  // Response stage
  // --------------------------------------------------------------------------
  reg stage_valid_reg;
  reg stage_grow_reg;
  reg [NODE_W-1:0] stage_node_reg;
  reg [NUM_BANKS-1:0] stage_exists_reg;
  reg [7:0] stage_dir_bank_reg;
  reg stage_odd_reg;
  reg [SPACE_ADDR_W-1:0] stage_space_addr_reg[0:NUM_SPACE_BANKS-1];
  reg [TIME_ADDR_W-1:0] stage_time_addr_reg[0:NUM_TIME_BANKS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
      stage_grow_reg  <= 1'b0;
    end else begin
      stage_valid_reg <= req_valid;
      stage_grow_reg  <= req_valid && req_grow;
    end
  end

  always @(posedge clk) begin : p_stage
    integer bank;
    if (req_valid) begin
      stage_node_reg     <= req_node;
      stage_exists_reg   <= req_exists;
      stage_dir_bank_reg <= rom_dir_bank;
      stage_odd_reg      <= req_round[0];
      for (bank = 0; bank < NUM_SPACE_BANKS; bank = bank + 1) begin
        stage_space_addr_reg[bank] <= req_space_addr[bank];
      end
      for (bank = 0; bank < NUM_TIME_BANKS; bank = bank + 1) begin
        stage_time_addr_reg[bank] <= req_time_addr[bank];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  // A grow request reads in its cycle and writes every existing bank back in
  // the next, so the write enable and the address select come from flops.
  // Grow requests are at least two cycles apart, so the next read of a bank
  // always sees the write and no forwarding is needed.
  wire [EDGE_W-1:0] bank_rdata[0:NUM_BANKS-1];
  wire [NUM_BANKS-1:0] bank_read = req_exists & {NUM_BANKS{req_valid}};
  wire [NUM_BANKS-1:0] bank_write = stage_exists_reg & {NUM_BANKS{stage_grow_reg}};
  reg [SUPPORT_W-1:0] bank_new[0:NUM_BANKS-1];
  wire clear_space = clear_valid && ({1'b0, clear_addr} < SPACE_LIMIT);
  wire clear_time = clear_valid && ({1'b0, clear_addr} < TIME_LIMIT);

  genvar gb;
  generate
    for (gb = 0; gb < NUM_SPACE_BANKS; gb = gb + 1) begin : g_space
      wire [SPACE_ADDR_W-1:0] addr = clear_valid ? clear_addr[SPACE_ADDR_W-1:0]
          : stage_grow_reg ? stage_space_addr_reg[gb] : req_space_addr[gb];

      cq_ram_1rw #(
          .WIDTH(EDGE_W),
          .DEPTH(SPACE_DEPTH)
      ) u_bank (
          .clk  (clk),
          .en   (clear_space || bank_read[gb] || bank_write[gb]),
          .we   (clear_space || bank_write[gb]),
          .addr (addr),
          .wdata(clear_valid ? {EDGE_W{1'b0}} : {cur_tag, bank_new[gb]}),
          .rdata(bank_rdata[gb])
      );
    end
    for (gb = 0; gb < NUM_TIME_BANKS; gb = gb + 1) begin : g_time
      wire [TIME_ADDR_W-1:0] addr = clear_valid ? clear_addr[TIME_ADDR_W-1:0]
          : stage_grow_reg ? stage_time_addr_reg[gb] : req_time_addr[gb];

      cq_ram_1rw #(
          .WIDTH(EDGE_W),
          .DEPTH(TIME_DEPTH)
      ) u_bank (
          .clk  (clk),
          .en   (clear_time || bank_read[NUM_SPACE_BANKS+gb] || bank_write[NUM_SPACE_BANKS+gb]),
          .we   (clear_time || bank_write[NUM_SPACE_BANKS+gb]),
          .addr (addr),
          .wdata(clear_valid ? {EDGE_W{1'b0}} : {cur_tag, bank_new[NUM_SPACE_BANKS+gb]}),
          .rdata(bank_rdata[NUM_SPACE_BANKS+gb])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Update
  // --------------------------------------------------------------------------
  reg [SUPPORT_W-1:0] bank_support[0:NUM_BANKS-1];
  reg [SUPPORT_W-1:0] bank_limit[0:NUM_BANKS-1];
  reg [NUM_BANKS-1:0] bank_grow;
  reg [NUM_BANKS-1:0] bank_full;
  reg [NUM_BANKS-1:0] bank_newly_full;
  reg [NUM_DIRS-1:0] dir_full;
  reg [NUM_DIRS-1:0] dir_new;

  always @(*) begin : p_update
    integer k;
    for (k = 0; k < NUM_BANKS; k = k + 1) begin
      if (k < NUM_SPACE_BANKS) bank_limit[k] = {weight_s, 1'b0};
      else bank_limit[k] = {weight_t, 1'b0};
      if (bank_rdata[k][EDGE_W-1:SUPPORT_W] == cur_tag)
        bank_support[k] = bank_rdata[k][SUPPORT_W-1:0];
      else bank_support[k] = {SUPPORT_W{1'b0}};
      bank_grow[k] = stage_grow_reg && stage_exists_reg[k] && (bank_support[k] < bank_limit[k]);
      bank_new[k] = bank_support[k] + {{(SUPPORT_W - 1) {1'b0}}, bank_grow[k]};
      bank_full[k] = stage_exists_reg[k] && (bank_new[k] >= bank_limit[k]);
      bank_newly_full[k] = bank_grow[k] && (bank_new[k] >= bank_limit[k]);
    end
    for (k = 0; k < 4; k = k + 1) begin
      dir_full[k] = bank_full[{1'b0, stage_dir_bank_reg[k*2+:2]}];
      dir_new[k]  = bank_newly_full[{1'b0, stage_dir_bank_reg[k*2+:2]}];
    end
    dir_full[DIR_PREV] = stage_odd_reg ? bank_full[BANK_NEXT_EVEN] : bank_full[BANK_PREV_EVEN];
    dir_new[DIR_PREV]  = stage_odd_reg ? bank_newly_full[BANK_NEXT_EVEN]
        : bank_newly_full[BANK_PREV_EVEN];
    dir_full[DIR_NEXT] = stage_odd_reg ? bank_full[BANK_PREV_EVEN] : bank_full[BANK_NEXT_EVEN];
    dir_new[DIR_NEXT]  = stage_odd_reg ? bank_newly_full[BANK_PREV_EVEN]
        : bank_newly_full[BANK_NEXT_EVEN];
  end

  // --------------------------------------------------------------------------
  // Response
  // --------------------------------------------------------------------------
  assign rsp_valid = stage_valid_reg;
  assign rsp_grow  = stage_grow_reg;
  assign rsp_node  = stage_node_reg;
  assign rsp_full  = dir_full;
  assign rsp_new   = dir_new;
  assign rsp_open  = |(stage_exists_reg & ~bank_full);

endmodule
