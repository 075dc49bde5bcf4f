// ============================================================================
// cq_engine_tables.v : node, cluster, link, fusion and odd-list RAMs
// ============================================================================

module cq_engine_tables #(
    parameter integer D           = 17,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    clk,
    node_en,
    node_we,
    node_addr,
    node_wdata,
    node_rdata,
    cl_en,
    cl_we,
    cl_addr,
    cl_wdata,
    cl_rdata,
    link_re,
    link_raddr,
    link_rdata,
    link_we,
    link_waddr,
    link_wdata,
    fl_en,
    fl_we,
    fl_addr,
    fl_wdata,
    fl_rdata,
    ol_re,
    ol_raddr,
    ol_rdata,
    ol_we,
    ol_waddr,
    ol_wdata
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  `include "cq_engine_layout.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LIST_ADDR_W = DEFECT_W + 2;

  input clk;

  // node table, tagged
  input node_en;
  input node_we;
  input [NODE_ADDR_W-1:0] node_addr;
  input [NODE_ENTRY_W-1:0] node_wdata;
  output [NODE_ENTRY_W-1:0] node_rdata;

  // cluster table, one entry per defect
  input cl_en;
  input cl_we;
  input [DEFECT_W-1:0] cl_addr;
  input [CL_W-1:0] cl_wdata;
  output [CL_W-1:0] cl_rdata;

  // frontier links, shared with the peeler
  input link_re;
  input [NODE_ADDR_W-1:0] link_raddr;
  output [NODE_W-1:0] link_rdata;
  input link_we;
  input [NODE_ADDR_W-1:0] link_waddr;
  input [NODE_W-1:0] link_wdata;

  // fusion list
  input fl_en;
  input fl_we;
  input [NODE_ADDR_W-1:0] fl_addr;
  input [FUSION_W-1:0] fl_wdata;
  output [FUSION_W-1:0] fl_rdata;

  // odd-cluster lists, two halves used in turn
  input ol_re;
  input [LIST_ADDR_W-1:0] ol_raddr;
  output [DEFECT_W-1:0] ol_rdata;
  input ol_we;
  input [LIST_ADDR_W-1:0] ol_waddr;
  input [DEFECT_W-1:0] ol_wdata;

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

  cq_ram_1r1w #(
      .WIDTH(NODE_W),
      .DEPTH(NUM_NODES)
  ) u_link_table (
      .clk  (clk),
      .re   (link_re),
      .raddr(link_raddr),
      .rdata(link_rdata),
      .we   (link_we),
      .waddr(link_waddr),
      .wdata(link_wdata)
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

  cq_ram_1r1w #(
      .WIDTH(DEFECT_W),
      .DEPTH(4 * MAX_DEFECTS)
  ) u_odd_list (
      .clk  (clk),
      .re   (ol_re),
      .raddr(ol_raddr),
      .rdata(ol_rdata),
      .we   (ol_we),
      .waddr(ol_waddr),
      .wdata(ol_wdata)
  );

endmodule
