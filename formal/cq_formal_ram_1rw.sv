// ============================================================================
// cq_formal_ram_1rw.sv : one-port RAM with visible contents for proofs
// ============================================================================

// Behaves as the RTL view of cq_ram_1rw. The contents have no start value,
// so a proof starts from any table, and the harness reads them all.
module cq_ram_1rw #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256
) (
    input                      clk,
    input                      en,
    input                      we,
    input  [$clog2(DEPTH)-1:0] addr,
    input  [        WIDTH-1:0] wdata,
    output [        WIDTH-1:0] rdata,
    output [  DEPTH*WIDTH-1:0] contents
);

  reg [WIDTH-1:0] mem     [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge clk) begin
    if (en) begin
      if (we) mem[addr] <= wdata;
      else rdata_q <= mem[addr];
    end
  end

  assign rdata = rdata_q;

  // Kept by name, because a front end may drop an output port that the
  // instance leaves open.
  (* keep *) wire [DEPTH*WIDTH-1:0] visible;

  genvar entry;

  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_contents
      assign visible[entry*WIDTH+:WIDTH] = mem[entry];
    end
  endgenerate

  assign contents = visible;

endmodule
