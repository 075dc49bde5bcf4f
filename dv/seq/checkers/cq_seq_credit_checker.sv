// ============================================================================
// cq_seq_credit_checker.sv : round credit against the round FIFOs
// ============================================================================

module cq_seq_credit_checker #(
    parameter int D = 17
) (
    input logic       clk,
    input logic       rst_n,
    input logic       round_valid,
    input logic       round_skip,
    input logic [6:0] reserved_x,
    input logic [6:0] reserved_z,
    input logic [6:0] fifo_x_count,
    input logic [6:0] fifo_z_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_seq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Reserved rounds
  // ==========================================================================
  // Every round in a FIFO, and every round or skip leaving the former, holds
  // a reservation until it is accepted or the skip is counted.

  a_fifo_x_reserved :
  assert property (int'(fifo_x_count) + int'(round_valid) + int'(round_skip) <= int'(reserved_x))
  else $error("round FIFO X holds %0d rounds with %0d reserved", fifo_x_count, reserved_x);

  a_fifo_z_reserved :
  assert property (int'(fifo_z_count) + int'(round_valid) + int'(round_skip) <= int'(reserved_z))
  else $error("round FIFO Z holds %0d rounds with %0d reserved", fifo_z_count, reserved_z);

  a_reserved_x_depth :
  assert property (int'(reserved_x) <= FIFO_DEPTH)
  else $error("%0d rounds reserved in FIFO X", reserved_x);

  a_reserved_z_depth :
  assert property (int'(reserved_z) <= FIFO_DEPTH)
  else $error("%0d rounds reserved in FIFO Z", reserved_z);

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_reserved_full :
  cover property (int'(reserved_x) == FIFO_DEPTH);

endmodule
