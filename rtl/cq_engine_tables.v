// ============================================================================
// cq_engine_tables.v : node, cluster, link, fusion and odd-list RAMs
// ============================================================================

module cq_engine_tables #(
    parameter  integer D               = 17,
    parameter  integer MAX_DEFECTS     = 1024,
    parameter  integer RING_SLOTS      = 8,
    localparam integer NODE_BITS       = $clog2(3 * D + 1) + $clog2((D * D - 1) / 2),
    localparam integer NODE_ADDR_BITS  = $clog2(3 * D * ((D * D - 1) / 2)),
    localparam integer DEFECT_BITS     = $clog2(MAX_DEFECTS),
    localparam integer NODE_ENTRY_BITS = 8 + DEFECT_BITS,
    localparam integer CL_BITS         = 4 * NODE_BITS + 2 * DEFECT_BITS + 9,
    localparam integer FUSION_BITS     = NODE_BITS + 6 + DEFECT_BITS,
    localparam integer LIST_ADDR_BITS  = DEFECT_BITS + 2
) (
    input                        clk,
    input                        node_en,
    input                        node_we,
    input  [ NODE_ADDR_BITS-1:0] node_addr,
    input  [NODE_ENTRY_BITS-1:0] node_wdata,
    output [NODE_ENTRY_BITS-1:0] node_rdata,
    input                        cl_en,
    input                        cl_we,
    input  [    DEFECT_BITS-1:0] cl_addr,
    input  [        CL_BITS-1:0] cl_wdata,
    output [        CL_BITS-1:0] cl_rdata,
    input                        link_en,
    input                        link_we,
    input  [ NODE_ADDR_BITS-1:0] link_addr,
    input  [      NODE_BITS-1:0] link_wdata,
    output [      NODE_BITS-1:0] link_rdata,
    input                        fl_en,
    input                        fl_we,
    input  [ NODE_ADDR_BITS-1:0] fl_addr,
    input  [    FUSION_BITS-1:0] fl_wdata,
    output [    FUSION_BITS-1:0] fl_rdata,
    input                        ol_re,
    input  [ LIST_ADDR_BITS-1:0] ol_raddr,
    output [    DEFECT_BITS-1:0] ol_rdata,
    input                        ol_we,
    input  [ LIST_ADDR_BITS-1:0] ol_waddr,
    input  [    DEFECT_BITS-1:0] ol_wdata
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  `include "cq_engine_layout.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HALF_DEPTH = 2 * MAX_DEFECTS;
  localparam integer HALF_ADDR_W = LIST_ADDR_BITS - 1;
  localparam integer NUM_HALVES = 2;

  // --------------------------------------------------------------------------
  // Tables of one entry per node or defect
  // --------------------------------------------------------------------------
  cq_ram_1rw #(
      .WIDTH(NODE_ENTRY_W),
      .DEPTH(NUM_NODES)
  ) u_node_table (
      .clk  (clk),
      .en   (node_en),
      .we   (node_we),
      .addr (node_addr),
      .wdata(node_wdata),
      .rdata(node_rdata)
  );

  cq_ram_1rw #(
      .WIDTH(CL_W),
      .DEPTH(MAX_DEFECTS)
  ) u_cluster_table (
      .clk  (clk),
      .en   (cl_en),
      .we   (cl_we),
      .addr (cl_addr),
      .wdata(cl_wdata),
      .rdata(cl_rdata)
  );

  cq_ram_1rw #(
      .WIDTH(NODE_W),
      .DEPTH(NUM_NODES)
  ) u_link_table (
      .clk  (clk),
      .en   (link_en),
      .we   (link_we),
      .addr (link_addr),
      .wdata(link_wdata),
      .rdata(link_rdata)
  );

  cq_ram_1rw #(
      .WIDTH(FUSION_W),
      .DEPTH(NUM_NODES)
  ) u_fusion_list (
      .clk  (clk),
      .en   (fl_en),
      .we   (fl_we),
      .addr (fl_addr),
      .wdata(fl_wdata),
      .rdata(fl_rdata)
  );

  // --------------------------------------------------------------------------
  // Odd lists
  // --------------------------------------------------------------------------
  // The top address bit picks the half. A round reads one half and appends
  // to the other, so each half sees at most one access per cycle.
  wire [DEFECT_W-1:0] half_rdata[0:NUM_HALVES-1];
  reg read_half_reg;

  always @(posedge clk) begin
    if (ol_re) read_half_reg <= ol_raddr[HALF_ADDR_W];
  end

  genvar gh;
  generate
    for (gh = 0; gh < NUM_HALVES; gh = gh + 1) begin : g_half
      wire read = ol_re && (ol_raddr[HALF_ADDR_W] == gh);
      wire write = ol_we && (ol_waddr[HALF_ADDR_W] == gh);

      cq_ram_1rw #(
          .WIDTH(DEFECT_W),
          .DEPTH(HALF_DEPTH)
      ) u_odd_list (
          .clk  (clk),
          .en   (read || write),
          .we   (write),
          .addr (write ? ol_waddr[HALF_ADDR_W-1:0] : ol_raddr[HALF_ADDR_W-1:0]),
          .wdata(ol_wdata),
          .rdata(half_rdata[gh])
      );
    end
  endgenerate

  assign ol_rdata = half_rdata[read_half_reg];

endmodule
