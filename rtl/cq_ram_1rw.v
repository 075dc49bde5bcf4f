// ============================================================================
// cq_ram_1rw.v : single-port RAM, behavioural view
// ============================================================================

module cq_ram_1rw #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem       [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // A write cycle leaves the read data unchanged.
  always @(posedge clk) begin
    if (en) begin
      if (we) mem[addr] <= wdata;
      else rdata_reg <= mem[addr];
    end
  end

  assign rdata = rdata_reg;

endmodule
