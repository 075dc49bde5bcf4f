// ============================================================================
// fakeregfile_64x64.v : behavioural model of the ASAP7 64x64 register file
// ============================================================================

module fakeregfile_64x64 (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);

  localparam integer WORDS = 64;
  localparam integer BITS = 64;
  localparam integer ADDR_W = 6;

  input rclk;
  input ren_in;
  input [ADDR_W-1:0] raddr_in;
  output [BITS-1:0] rdata_out;
  input wclk;
  input wen_in;
  input [ADDR_W-1:0] waddr_in;
  input [BITS-1:0] wdata_in;
  input [BITS-1:0] wmask_in;

  reg [BITS-1:0] mem  [0:WORDS-1];
  reg [BITS-1:0] rd_q;

  // write with a bit mask, high bits written
  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  // Output is valid only in the cycle after a read and unknown otherwise.
  // With one clock on both ports a read of the address being written
  // returns the old word.
  always @(posedge rclk) begin
    if (ren_in) rd_q <= mem[raddr_in];
    else rd_q <= {BITS{1'bx}};
  end

  assign rdata_out = rd_q;

endmodule
