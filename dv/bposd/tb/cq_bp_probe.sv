// ============================================================================
// cq_bp_probe.sv : window, commit and ring taps for the testbench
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

// Rounds accepted and ring frees, reported in the cycles that have either
module cq_bp_ingest_probe (
    input logic clk,
    input logic rst_n,
    input logic accept,
    input logic free_valid
);

  import "DPI-C" function void cq_bp_probe_ring(
    input int accept,
    input int free_valid
  );

  always_ff @(posedge clk) begin
    if (rst_n && (accept || free_valid)) cq_bp_probe_ring(int'(accept), int'(free_valid));
  end

endmodule

// Commit starts and the end of each solution stream
module cq_bp_stream_probe (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic source,
    input logic sol_done
);

  import "DPI-C" function void cq_bp_probe_stream(
    input int start,
    input int source,
    input int sol_done
  );

  always_ff @(posedge clk) begin
    if (rst_n && (start || sol_done)) cq_bp_probe_stream(int'(start), int'(source), int'(sol_done));
  end

endmodule
