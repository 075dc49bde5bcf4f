// ============================================================================
// cq_bp_probe.sv : window start and carry taps for the testbench
// ============================================================================

`include "cq_bp_defs.vh"

// Window control reads local round 0 in the cycle a window starts.
module cq_bp_window_probe (
    input logic clk,
    input logic rst_n,
    input logic start
);

  import "DPI-C" function void cq_bp_probe_window_start();

  always_ff @(posedge clk) begin
    if (rst_n && start) cq_bp_probe_window_start();
  end

endmodule

// The commit unit's carry, reported in every cycle it can be read so the
// testbench takes it at the window starts and after each commit.
module cq_bp_commit_probe #(
    parameter integer CODE = 0
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           done,
    input logic [`CQ_BP_CHECKS(CODE)-1:0] carry
);

  import "DPI-C" function void cq_bp_probe_carry(
    input int done,
    input int word0,
    input int word1,
    input int word2
  );

  logic [95:0] wide;
  assign wide = 96'(carry);

  always_ff @(posedge clk) begin
    if (rst_n) cq_bp_probe_carry(int'(done), wide[31:0], wide[63:32], wide[95:64]);
  end

endmodule
