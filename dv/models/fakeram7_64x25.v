// ============================================================================
// fakeram7_64x25.v : behavioural model of the ASAP7 64x25 RAM macro
// ============================================================================

module fakeram7_64x25 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  localparam integer WORDS = 64;
  localparam integer BITS = 25;
  localparam integer ADDR_W = 6;

  input clk;
  input ce_in;
  input we_in;
  input [ADDR_W-1:0] addr_in;
  input [BITS-1:0] wd_in;
  output [BITS-1:0] rd_out;

  reg [BITS-1:0] mem  [0:WORDS-1];
  reg [BITS-1:0] rd_q;

  // Output is valid only in the cycle after an enabled cycle. A write
  // returns the old word and an idle cycle leaves the output unknown.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_q <= mem[addr_in];
    end else begin
      rd_q <= {BITS{1'bx}};
    end
  end

  assign rd_out = rd_q;

endmodule
