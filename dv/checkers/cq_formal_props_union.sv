// ============================================================================
// cq_formal_props_union.sv : union by size of the formal proof
// ============================================================================

module cq_formal_props_union #(
    /* verilator lint_off UNUSEDPARAM */
    parameter integer D           = 17,
    parameter integer CHECK_TYPE  = 0,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    state,
    root_a,
    root_b,
    entry_a,
    entry_b,
    winner,
    loser
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  `include "cq_engine_layout.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [3:0] FU_UNION = 4'd9;

  // verilog_format: off
  input logic                clk;
  input logic                rst_n;
  input logic          [3:0] state;
  input logic [DEFECT_W-1:0] root_a;
  input logic [DEFECT_W-1:0] root_b;
  /* verilator lint_off UNUSEDSIGNAL */
  input logic     [CL_W-1:0] entry_a;
  input logic     [CL_W-1:0] entry_b;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [DEFECT_W-1:0] winner;
  input logic [DEFECT_W-1:0] loser;
  // verilog_format: on

  default clocking cb @(posedge clk);
  endclocking

  logic                uniting;
  logic [DCOUNT_W-1:0] size_a;
  logic [DCOUNT_W-1:0] size_b;
  logic [DCOUNT_W-1:0] winner_size;
  logic [DCOUNT_W-1:0] loser_size;

  assign uniting     = (state == FU_UNION) && (root_a != root_b);
  assign size_a      = entry_a[CL_SIZE+:DCOUNT_W];
  assign size_b      = entry_b[CL_SIZE+:DCOUNT_W];
  assign winner_size = (winner == root_a) ? size_a : size_b;
  assign loser_size  = (loser == root_a) ? size_a : size_b;

  // ==========================================================================
  // Union by size
  // ==========================================================================

  a_union_pair :
  assert property (disable iff (!rst_n)
    uniting |-> (winner == root_a && loser == root_b) || (winner == root_b && loser == root_a));

  // the larger cluster keeps its root, a tie goes to the lower defect index
  a_union_by_size :
  assert property (disable iff (!rst_n)
    uniting |-> winner_size > loser_size || (winner_size == loser_size && winner < loser));

endmodule

bind cq_engine_fusion cq_formal_props_union #(
    .D          (D),
    .CHECK_TYPE (CHECK_TYPE),
    .MAX_DEFECTS(MAX_DEFECTS),
    .RING_SLOTS (RING_SLOTS)
) u_formal_props_union (
    .clk    (clk),
    .rst_n  (rst_n),
    .state  (state_reg),
    .root_a (root_a_reg),
    .root_b (root_b_reg),
    .entry_a(entry_a_reg),
    .entry_b(entry_b_reg),
    .winner (winner),
    .loser  (loser)
);
