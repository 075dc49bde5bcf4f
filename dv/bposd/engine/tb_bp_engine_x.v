// ============================================================================
// tb_bp_engine_x.v : four-state run of the BP engine from unknown RAMs
// ============================================================================

`timescale 1ns / 1ps
`include "cq_bp_defs.vh"

module tb_bp_engine_x;

  parameter integer CODE = 0;
  parameter integer CHECK_TYPE = 0;

  // verilog_format: off
  localparam integer W      = `CQ_BP_W_DEFAULT(CODE);
  localparam integer M      = `CQ_BP_CHECKS(CODE);
  localparam integer V      = `CQ_BP_ROUND_VARS(CODE);
  localparam integer RW     = `CQ_BP_RW(W);
  localparam integer RNW    = `CQ_BP_RNW(W);
  localparam integer WORD_W = V * `CQ_BP_POST_W;
  // verilog_format: on

  reg                  clk = 1'b0;
  reg                  rst_n = 1'b0;
  reg                  det_we = 1'b0;
  reg     [    RW-1:0] det_round = {RW{1'b0}};
  reg     [     M-1:0] det_bits = {M{1'b0}};
  reg                  start = 1'b0;
  reg     [   RNW-1:0] rounds = W;
  reg                  final_window = 1'b0;
  reg                  post_rd_en = 1'b0;
  reg     [    RW-1:0] post_rd_round = {RW{1'b0}};
  reg     [       5:0] limit = 6'd3;
  wire                 busy;
  wire                 done;
  wire                 converged;
  wire    [       5:0] iterations;
  wire    [   W*V-1:0] decisions;
  wire    [   W*M-1:0] detectors;
  wire    [WORD_W-1:0] post_rd_data;

  integer              failed = 0;
  integer              window_failed;
  integer              seed = 7;
  integer              window;
  integer              u;
  integer              bit_index;
  integer              draw;

  always #1 clk = ~clk;

  cq_bp_engine #(
      .CODE      (CODE),
      .CHECK_TYPE(CHECK_TYPE),
      .W         (W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .det_we       (det_we),
      .det_round    (det_round),
      .det_bits     (det_bits),
      .start        (start),
      .rounds       (rounds),
      .final_window (final_window),
      .llr_data     (7'd18),
      .llr_meas     (7'd18),
      .limit        (limit),
      .scale        (3'd2),
      .busy         (busy),
      .done         (done),
      .converged    (converged),
      .iterations   (iterations),
      .decisions    (decisions),
      .detectors    (detectors),
      .post_rd_en   (post_rd_en),
      .post_rd_round(post_rd_round),
      .post_rd_data (post_rd_data)
  );

  // Window 0 has no defects, window 1 random detectors in a final window of
  // two rounds, window 2 random detectors over the whole window.
  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (window = 0; window < 3; window = window + 1) begin
      rounds       <= (window == 1) ? 2 : W;
      final_window <= (window == 1);
      for (u = 0; u < W; u = u + 1) begin
        @(posedge clk);
        det_we    <= 1'b1;
        det_round <= u;
        // Icarus has no $urandom in Verilog-2005 mode.
        for (bit_index = 0; bit_index < M; bit_index = bit_index + 1) begin
          // verilog_lint: waive invalid-system-task-function
          draw = $random(seed);
          det_bits[bit_index] <= (window != 0) && (window == 2 || u < 2) && (draw % 5 == 0);
        end
      end
      @(posedge clk);
      det_we <= 1'b0;
      start  <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      @(posedge clk);
      while (!done) @(posedge clk);
      window_failed = 0;
      if (^{converged, iterations, decisions} === 1'bx) begin
        $display("FAIL window %0d: unknown result bits", window);
        window_failed = 1;
      end
      for (u = 0; u < W; u = u + 1) begin
        post_rd_en    <= 1'b1;
        post_rd_round <= u;
        @(posedge clk);
        post_rd_en <= 1'b0;
        #0.1;
        if (^post_rd_data === 1'bx) begin
          $display("FAIL window %0d: unknown posterior in round %0d", window, u);
          window_failed = 1;
        end
      end
      failed = failed + window_failed;
      $display("window %0d: converged %0d after %0d iterations", window, converged, iterations);
    end
    $display("%0d passed, %0d failed", 3 - failed, failed);
    $finish;
  end

endmodule
