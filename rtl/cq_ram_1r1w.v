// ============================================================================
// cq_ram_1r1w.v : one-read one-write RAM, behavioural view
// ============================================================================

module cq_ram_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256,
    /* verilator lint_off UNUSEDPARAM */
    parameter integer HOLD  = 1
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire                     clk,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata
);

  reg [WIDTH-1:0] mem       [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // read before write on a shared address
  always @(posedge clk) begin
    if (we) mem[waddr] <= wdata;
    if (re) rdata_reg <= mem[raddr];
  end

  assign rdata = rdata_reg;

endmodule
