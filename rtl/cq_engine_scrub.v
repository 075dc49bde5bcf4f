// ============================================================================
// cq_engine_scrub.v : tag initialization and per-window tag scrub
// ============================================================================

module cq_engine_scrub #(
    parameter  integer D              = 17,
    parameter  integer MAX_DEFECTS    = 1024,
    parameter  integer RING_SLOTS     = 8,
    localparam integer NODE_ADDR_BITS = $clog2(3 * D * ((D * D - 1) / 2))
) (
    input                       clk,
    input                       rst_n,
    input                       init_active,
    input                       scrub_active,
    output                      init_last,
    output                      scrub_last,
    output                      clear_valid,
    output [NODE_ADDR_BITS-1:0] clear_addr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Slices
  // --------------------------------------------------------------------------
  // One slice per window and at most 254 slices, so every entry is rewritten
  // before the tag counter comes back to its tag.
  localparam integer SCRUB_LEN = (NUM_NODES + 253) / 254;
  localparam integer SCRUB_SLICES = (NUM_NODES + SCRUB_LEN - 1) / SCRUB_LEN;
  localparam integer SCRUB_SPAN = SCRUB_LEN * SCRUB_SLICES;
  localparam integer SCRUB_W = $clog2(SCRUB_SPAN + 1);
  localparam integer SCRUB_CNT_W = $clog2(SCRUB_LEN + 1);

  localparam integer LAST_NODE = NUM_NODES - 1;
  localparam integer SCRUB_LAST_ADDR = SCRUB_SPAN - 1;
  localparam integer SCRUB_LAST_STEP = SCRUB_LEN - 1;
  localparam [NODE_ADDR_W-1:0] LAST_NODE_ADDR = LAST_NODE[NODE_ADDR_W-1:0];
  localparam [SCRUB_W-1:0] SCRUB_END = SCRUB_LAST_ADDR[SCRUB_W-1:0];
  localparam [SCRUB_W-1:0] SCRUB_NODES = NUM_NODES[SCRUB_W-1:0];
  localparam [SCRUB_CNT_W-1:0] SCRUB_LAST = SCRUB_LAST_STEP[SCRUB_CNT_W-1:0];

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  reg [NODE_ADDR_W-1:0] init_addr_reg;
  reg [SCRUB_W-1:0] scrub_addr_reg;
  reg [SCRUB_CNT_W-1:0] scrub_count_reg;

  wire scrub_hit = (scrub_addr_reg < SCRUB_NODES);

  always @(posedge clk) begin
    if (!rst_n) begin
      init_addr_reg   <= {NODE_ADDR_W{1'b0}};
      scrub_addr_reg  <= {SCRUB_W{1'b0}};
      scrub_count_reg <= {SCRUB_CNT_W{1'b0}};
    end else begin
      if (init_active) init_addr_reg <= init_addr_reg + 1'b1;
      if (scrub_active) begin
        scrub_addr_reg  <= (scrub_addr_reg == SCRUB_END) ? {SCRUB_W{1'b0}} : scrub_addr_reg + 1'b1;
        scrub_count_reg <= scrub_last ? {SCRUB_CNT_W{1'b0}} : scrub_count_reg + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Writes
  // --------------------------------------------------------------------------
  // The slice is cleared without a read, because no entry can carry the new
  // tag before its first write. The node table takes the same address.
  assign init_last   = init_active && (init_addr_reg == LAST_NODE_ADDR);
  assign scrub_last  = scrub_active && (scrub_count_reg == SCRUB_LAST);
  assign clear_valid = init_active || (scrub_active && scrub_hit);
  assign clear_addr  = init_active ? init_addr_reg : scrub_addr_reg[NODE_ADDR_W-1:0];

endmodule
