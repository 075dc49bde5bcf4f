// ============================================================================
// cq_formal_edge_free.sv : edge support with free outputs for proofs
// ============================================================================

// Fusion issues no edge request, so the union proof replaces the edge
// support with outputs that take any value in every cycle and constrains
// the response that it reads.
module cq_edge_support #(
    parameter integer D           = 17,
    parameter integer CHECK_TYPE  = 0,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8,

    localparam integer NUM_STABS   = (D * D - 1) / 2,
    localparam integer WROUND_W    = $clog2(3 * D + 1),
    localparam integer NODE_W      = WROUND_W + $clog2(NUM_STABS),
    localparam integer NODE_ADDR_W = $clog2(3 * D * NUM_STABS)
) (
    input                          clk,
    input                          rst_n,
    input      [              7:0] cur_tag,
    input      [    WROUND_W-1:0] rounds,
    input                          open_below,
    input                          open_above,
    input      [              2:0] weight_s,
    input      [              2:0] weight_t,
    input                          clear_valid,
    input      [ NODE_ADDR_W-1:0]  clear_addr,
    input                          req_valid,
    input                          req_grow,
    input      [      NODE_W-1:0]  req_node,
    output                         rsp_valid,
    output                         rsp_grow,
    output     [      NODE_W-1:0]  rsp_node,
    output     [             5:0]  rsp_full,
    output     [             5:0]  rsp_new,
    output                         rsp_open
);

  (* anyseq *) reg              free_valid;
  (* anyseq *) reg              free_grow;
  (* anyseq *) reg [NODE_W-1:0] free_node;
  (* anyseq *) reg [       5:0] free_full;
  (* anyseq *) reg [       5:0] free_new;
  (* anyseq *) reg              free_open;

  assign rsp_valid = free_valid;
  assign rsp_grow  = free_grow;
  assign rsp_node  = free_node;
  assign rsp_full  = free_full;
  assign rsp_new   = free_new;
  assign rsp_open  = free_open;

endmodule
