// ============================================================================
// cq_bp_engine_checker.sv : BP engine sequencing and result assertions
// ============================================================================

`include "cq_bp_defs.vh"

module cq_bp_engine_checker #(
    parameter integer CODE       = 0,
    parameter integer CHECK_TYPE = 0,
    parameter integer W          = `CQ_BP_W_DEFAULT(CODE)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    // window control side
    input logic                                 det_we,
    input logic                                 start,
    input logic [            `CQ_BP_RNW(W)-1:0] rounds,
    input logic                                 final_window,
    input logic [            `CQ_BP_ITER_W-1:0] limit,
    input logic                                 busy,
    input logic                                 done,
    input logic                                 converged,
    input logic [            `CQ_BP_ITER_W-1:0] iterations,
    input logic [W*`CQ_BP_ROUND_VARS(CODE)-1:0] decisions,
    input logic [    W*`CQ_BP_CHECKS(CODE)-1:0] detectors,
    input logic                                 post_rd_en,
    // round pipeline and RAM ports
    input logic                                 issue,
    input logic [            `CQ_BP_RNW(W)-1:0] issue_round,
    input logic                                 first_iteration,
    input logic                                 ram_re,
    input logic [             `CQ_BP_RW(W)-1:0] ram_raddr,
    input logic                                 post_we,
    input logic [             `CQ_BP_RW(W)-1:0] post_waddr,
    input logic                                 state_we,
    input logic [             `CQ_BP_RW(W)-1:0] state_waddr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_bp_code.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer M      = `CQ_BP_CHECKS(CODE);
  localparam integer N      = `CQ_BP_QUBITS(CODE);
  localparam integer V      = `CQ_BP_ROUND_VARS(CODE);
  localparam integer PERIOD = `CQ_BP_ITER_PERIOD(W);
  // verilog_format: on

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Window control protocol
  // ==========================================================================

  a_start_idle :
  assert property (start |-> !busy)
  else $error("start while BP runs");

  a_det_idle :
  assert property (det_we |-> !busy)
  else $error("detector write while BP runs");

  a_post_read_idle :
  assert property (post_rd_en |-> !busy)
  else $error("posterior read port used while BP runs");

  a_limit_range :
  assert property (start |-> limit != '0)
  else $error("iteration limit 0 at start");

  // ==========================================================================
  // Run sequencing
  // ==========================================================================

  logic        running;
  logic [31:0] run_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running    <= 1'b0;
      run_cycles <= 0;
    end else if (start && !busy) begin
      running    <= 1'b1;
      run_cycles <= 0;
    end else begin
      if (done) running <= 1'b0;
      if (running) run_cycles <= run_cycles + 1;
    end
  end

  a_done_after_start :
  assert property (done |-> running && !busy)
  else $error("done without a start");

  a_done_pulse :
  assert property (done |=> !done);

  a_busy_until_done :
  assert property (running && !done |-> busy)
  else $error("busy fell before done");

  a_iterations_range :
  assert property (done |-> iterations >= 1 && iterations <= limit)
  else $error("iterations %0d outside 1 .. %0d", iterations, limit);

  a_run_bound :
  assert property (running |-> run_cycles <= limit * PERIOD + 1)
  else $error("BP past %0d cycles at limit %0d", limit * PERIOD + 1, limit);

  // ==========================================================================
  // Iteration period
  // ==========================================================================
  // An iteration starts where round 0 is issued. Iteration 1 reads no RAM,
  // so the issue, not the read, marks its start.

  logic        iteration_seen;
  logic [31:0] period_cycles;
  wire         iteration_start = issue && issue_round == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || (start && !busy)) begin
      iteration_seen <= 1'b0;
      period_cycles  <= 0;
    end else if (iteration_start) begin
      iteration_seen <= 1'b1;
      period_cycles  <= 1;
    end else begin
      period_cycles <= period_cycles + 1;
    end
  end

  a_period :
  assert property (iteration_start && iteration_seen |-> period_cycles <= PERIOD)
  else $error("iteration period %0d above %0d", period_cycles, PERIOD);

  a_first_reads_nothing :
  assert property (issue && first_iteration |-> !ram_re)
  else $error("iteration 1 reads a RAM");

  // ==========================================================================
  // Read after write
  // ==========================================================================
  // Every RAM read of a round takes the word that the previous iteration
  // wrote, so each round is written between two reads of it.

  logic [W-1:0] post_written;
  logic [W-1:0] state_written;

  always_ff @(posedge clk) begin
    if (!rst_n || (start && !busy)) begin
      post_written  <= '0;
      state_written <= '0;
    end else begin
      if (busy && ram_re) begin
        post_written[ram_raddr]  <= 1'b0;
        state_written[ram_raddr] <= 1'b0;
      end
      if (post_we) post_written[post_waddr] <= 1'b1;
      if (state_we) state_written[state_waddr] <= 1'b1;
    end
  end

  a_post_read_after_write :
  assert property (busy && ram_re |-> post_written[ram_raddr])
  else $error("posterior round %0d read before its write", ram_raddr);

  a_state_read_after_write :
  assert property (busy && ram_re |-> state_written[ram_raddr])
  else $error("check state round %0d read before its write", ram_raddr);

  a_write_in_range :
  assert property ((post_we |-> 32'(post_waddr) < W) and(state_we |-> 32'(state_waddr) < W));

  // ==========================================================================
  // Result
  // ==========================================================================
  // Decisions outside the window are zero, and a converged result meets
  // every detector of the window.

  logic [W*M-1:0] syndrome_miss;
  logic [W*V-1:0] outside;

  always_comb begin
    logic parity;
    syndrome_miss = '0;
    outside       = '0;
    parity        = 1'b0;
    for (int u = 0; u < W; u++) begin
      for (int j = 0; j < V; j++) begin
        if (u >= 32'(rounds) || (j >= N && final_window && u == 32'(rounds) - 1)) begin
          outside[u*V+j] = 1'b1;
        end
      end
      if (u < 32'(rounds)) begin
        for (int c = 0; c < M; c++) begin
          parity = detectors[u*M+c] ^ decisions[u*V+N+c];
          for (int p = 0; p < 6; p++) parity ^= decisions[u*V+bp_edge_qubit(c, p)];
          if (u > 0) parity ^= decisions[(u-1)*V+N+c];
          syndrome_miss[u*M+c] = parity;
        end
      end
    end
  end

  a_outside_zero :
  assert property (done |-> (decisions & outside) == '0)
  else $error("decision set outside the window");

  a_converged_meets_detectors :
  assert property (done && converged |-> syndrome_miss == '0)
  else $error("converged with an unmet detector");

endmodule
