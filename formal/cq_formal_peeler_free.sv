// ============================================================================
// cq_formal_peeler_free.sv : peeler with free outputs for the table proof
// ============================================================================

// The peeler never writes the cluster or node tables, so the table proof
// replaces it with outputs that take any value in every cycle.
module cq_peeler #(
    parameter integer D           = 17,
    parameter integer CHECK_TYPE  = 0,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    clk,
    rst_n,
    start,
    win_type,
    rounds,
    open_below,
    open_above,
    core_first,
    core_last,
    num_defects,
    busy,
    done,
    frame,
    flip,
    art_below,
    art_above,
    internal_error,
    cl_rd_en,
    cl_rd_addr,
    cl_rd_node,
    cl_rd_parent,
    cl_rd_boundary,
    cl_rd_bedge,
    edge_rd_en,
    edge_rd_node,
    edge_rd_full,
    link_wr_en,
    link_wr_addr,
    link_wr_data,
    link_rd_en,
    link_rd_addr,
    link_rd_data
);

  `include "cq_defs.vh"

  // verilog_format: off
  input                          clk;
  input                          rst_n;
  input                          start;
  input                          win_type;
  input         [WROUND_W-1:0]   rounds;
  input                          open_below;
  input                          open_above;
  input         [WROUND_W-1:0]   core_first;
  input         [WROUND_W-1:0]   core_last;
  input         [DCOUNT_W-1:0]   num_defects;
  output                         busy;
  output                         done;
  output      [NUM_QUBITS-1:0]   frame;
  output                         flip;
  output       [NUM_STABS-1:0]   art_below;
  output       [NUM_STABS-1:0]   art_above;
  output                         internal_error;
  output                         cl_rd_en;
  output        [DEFECT_W-1:0]   cl_rd_addr;
  input           [NODE_W-1:0]   cl_rd_node;
  input         [DEFECT_W-1:0]   cl_rd_parent;
  input                          cl_rd_boundary;
  input    [NODE_W+DIR_W-1:0]   cl_rd_bedge;
  output                         edge_rd_en;
  output          [NODE_W-1:0]   edge_rd_node;
  input         [NUM_DIRS-1:0]   edge_rd_full;
  output                         link_wr_en;
  output     [NODE_ADDR_W-1:0]   link_wr_addr;
  output          [NODE_W-1:0]   link_wr_data;
  output                         link_rd_en;
  output     [NODE_ADDR_W-1:0]   link_rd_addr;
  input           [NODE_W-1:0]   link_rd_data;
  // verilog_format: on

  // The outputs are left undriven. The proof script drives the engine nets
  // of those that reach the tables from free inputs of the harness. An
  // anyseq attribute is not used, because the slang front end keeps it on
  // the net but makes no free value of it, and the undriven net is then
  // folded to a constant.
endmodule
