// ============================================================================
// cq_bp_engine.v : flooding normalized min-sum BP over one window
// ============================================================================

`include "cq_bp_defs.vh"
`include "cq_bp_lane_defs.vh"

module cq_bp_engine #(
    parameter integer CODE       = 0,
    parameter integer CHECK_TYPE = 0,
    parameter integer W          = `CQ_BP_W_DEFAULT(CODE)
) (
    input  wire                                             clk,
    input  wire                                             rst_n,
    // window detectors
    input  wire                                             det_we,
    input  wire [                         `CQ_BP_RW(W)-1:0] det_round,
    input  wire [                  `CQ_BP_CHECKS(CODE)-1:0] det_bits,
    // window settings, steady from start to the next start
    input  wire                                             start,
    input  wire [                        `CQ_BP_RNW(W)-1:0] rounds,
    input  wire                                             final_window,
    input  wire [                         `CQ_BP_LLR_W-1:0] llr_data,
    input  wire [                         `CQ_BP_LLR_W-1:0] llr_meas,
    input  wire [                        `CQ_BP_ITER_W-1:0] limit,
    input  wire [                       `CQ_BP_SCALE_W-1:0] scale,
    // result
    output wire                                             busy,
    output wire                                             done,
    output wire                                             converged,
    output wire [                        `CQ_BP_ITER_W-1:0] iterations,
    output wire [            W*`CQ_BP_ROUND_VARS(CODE)-1:0] decisions,
    output wire [                W*`CQ_BP_CHECKS(CODE)-1:0] detectors,
    // posterior reads while idle
    input  wire                                             post_rd_en,
    input  wire [                         `CQ_BP_RW(W)-1:0] post_rd_round,
    output wire [`CQ_BP_ROUND_VARS(CODE)*`CQ_BP_POST_W-1:0] post_rd_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_bp_code.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer M         = BP_CHECKS;
  localparam integer N         = BP_QUBITS;
  localparam integer V         = BP_ROUND_VARS;
  localparam integer RW        = `CQ_BP_RW(W);
  localparam integer RNW       = `CQ_BP_RNW(W);
  localparam integer ITER_W    = `CQ_BP_ITER_W;
  localparam integer POST_W    = `CQ_BP_POST_W;
  localparam integer LLR_W     = `CQ_BP_LLR_W;
  localparam integer MSG_W     = `CQ_BP_MSG_W;
  localparam integer MAG_W     = `CQ_BP_MAG_W;
  localparam integer POSITIONS = `CQ_BP_POSITIONS;
  localparam integer STATE_W   = `CQ_BP_STATE_W;
  localparam integer WORD_W    = V * POST_W;
  localparam integer STAGES    = 4;
  localparam [RNW-1:0] FLUSH_ROUND = W[RNW-1:0];
  localparam [RNW-1:0] LAST_ROUND  = FLUSH_ROUND - 1'b1;
  // verilog_format: on

  // ==========================================================================
  // Control
  // ==========================================================================
  // Each iteration issues rounds 0 .. W-1 and one flush round W, which
  // completes the measurement variables of round W-1. The next iteration,
  // or done, follows the registered convergence result of round W-1.

  reg               busy_reg;
  reg               issue_reg;
  reg  [   RNW-1:0] issue_round_reg;
  reg               first_reg;
  reg  [ITER_W-1:0] iter_reg;
  reg               mismatch_reg;
  reg               done_reg;
  reg               converged_reg;
  reg  [ITER_W-1:0] iterations_reg;

  reg               check_valid_reg;
  reg               check_last_reg;
  reg               check_miss_reg;
  reg               word_last_reg;

  wire              word_valid;
  wire [   RNW-1:0] word_round;
  wire              round_miss;

  wire              iter_end = check_last_reg;
  wire              mismatch_all = mismatch_reg | check_miss_reg;
  wire              bp_end = !mismatch_all || iter_reg >= limit;

  reg               issue_next;
  reg  [   RNW-1:0] issue_round_next;
  reg               first_next;

  always @(*) begin
    issue_next       = issue_reg;
    issue_round_next = issue_round_reg;
    first_next       = first_reg;

    if (issue_reg) begin
      if (issue_round_reg == FLUSH_ROUND) issue_next = 1'b0;
      issue_round_next = issue_round_reg + 1'b1;
    end

    if (start && !busy_reg) begin
      issue_next       = 1'b1;
      issue_round_next = {RNW{1'b0}};
      first_next       = 1'b1;
    end else if (iter_end && !bp_end) begin
      issue_next       = 1'b1;
      issue_round_next = {RNW{1'b0}};
      first_next       = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg        <= 1'b0;
      issue_reg       <= 1'b0;
      issue_round_reg <= {RNW{1'b0}};
      first_reg       <= 1'b0;
      iter_reg        <= {ITER_W{1'b0}};
      mismatch_reg    <= 1'b0;
      done_reg        <= 1'b0;
      converged_reg   <= 1'b0;
      iterations_reg  <= {ITER_W{1'b0}};
      check_valid_reg <= 1'b0;
      check_last_reg  <= 1'b0;
      check_miss_reg  <= 1'b0;
    end else begin
      done_reg        <= 1'b0;
      check_valid_reg <= word_valid;
      check_last_reg  <= word_valid && word_last_reg;
      check_miss_reg  <= round_miss;
      issue_reg       <= issue_next;
      issue_round_reg <= issue_round_next;
      first_reg       <= first_next;

      if (check_valid_reg) mismatch_reg <= mismatch_all;

      if (start && !busy_reg) begin
        busy_reg     <= 1'b1;
        iter_reg     <= {{(ITER_W - 1) {1'b0}}, 1'b1};
        mismatch_reg <= 1'b0;
      end else if (iter_end && bp_end) begin
        busy_reg       <= 1'b0;
        done_reg       <= 1'b1;
        converged_reg  <= !mismatch_all;
        iterations_reg <= iter_reg;
      end else if (iter_end) begin
        iter_reg     <= iter_reg + 1'b1;
        mismatch_reg <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Round pipeline
  // ==========================================================================
  // Stage 0 reads the RAMs, stage 1 forms the variable messages, stage 2
  // takes the minima, stage 3 scales them and stage 4 holds the new check
  // states, which are written back and summed into posteriors.

  reg [STAGES-1:0] pipe_valid_reg;
  reg [STAGES*RNW-1:0] pipe_round_reg;
  reg pipe_first_reg;
  reg [2:0] pipe_present_reg;

  wire [RNW-1:0] round1 = pipe_round_reg[0+:RNW];
  wire [RNW-1:0] round4 = pipe_round_reg[(STAGES-1)*RNW+:RNW];
  wire valid1 = pipe_valid_reg[0];
  wire valid4 = pipe_valid_reg[STAGES-1];

  // Data positions exist in rounds below R, position 6 from round 1 and
  // position 7 where m(u, c) is a window variable.
  wire [2:0] issue_present = {
    {1'b0, issue_round_reg} + final_window < {1'b0, rounds},
    issue_round_reg != {RNW{1'b0}} && issue_round_reg < rounds,
    issue_round_reg < rounds
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_reg <= {STAGES{1'b0}};
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[STAGES-2:0], issue_reg};
    end
  end

  always @(posedge clk) begin
    pipe_round_reg   <= {pipe_round_reg[(STAGES-1)*RNW-1:0], issue_round_reg};
    pipe_first_reg   <= first_reg;
    pipe_present_reg <= issue_present;
  end

  // ==========================================================================
  // RAMs
  // ==========================================================================
  // Iteration 1 takes the channel LLRs and zero messages, so it reads
  // neither RAM and their contents after reset never matter.

  // Each RAM's read enable and address come straight from flops of its
  // own, set from the issue state of the next cycle, because the enable
  // fans out to every macro of the RAM.
  wire          read_next = issue_next && !first_next && issue_round_next < FLUSH_ROUND;

  reg           post_re_reg;
  reg  [RW-1:0] post_raddr_reg;
  reg           state_re_reg;
  reg  [RW-1:0] state_raddr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      post_re_reg  <= 1'b0;
      state_re_reg <= 1'b0;
    end else begin
      post_re_reg  <= read_next;
      state_re_reg <= read_next;
    end
    post_raddr_reg  <= issue_round_next[RW-1:0];
    state_raddr_reg <= issue_round_next[RW-1:0];
  end

  wire                 post_re = busy_reg ? post_re_reg : post_rd_en;
  wire [       RW-1:0] post_raddr = busy_reg ? post_raddr_reg : post_rd_round;
  wire [   WORD_W-1:0] post_rdata;
  wire [   WORD_W-1:0] word_post;

  wire [M*STATE_W-1:0] state_rdata;
  wire [M*STATE_W-1:0] state_new;
  wire                 state_we = valid4 && round4 < FLUSH_ROUND;

  cq_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(W),
      .HOLD (0)
  ) u_post_ram (
      .clk  (clk),
      .re   (post_re),
      .raddr(post_raddr),
      .rdata(post_rdata),
      .we   (word_valid),
      .waddr(word_round[RW-1:0]),
      .wdata(word_post)
  );

  cq_ram_1r1w #(
      .WIDTH(M * STATE_W),
      .DEPTH(W),
      .HOLD (0)
  ) u_state_ram (
      .clk  (clk),
      .re   (state_re_reg),
      .raddr(state_raddr_reg),
      .rdata(state_rdata),
      .we   (state_we),
      .waddr(round4[RW-1:0]),
      .wdata(state_new)
  );

  assign post_rd_data = post_rdata;

  // ==========================================================================
  // Detectors
  // ==========================================================================

  reg [W*M-1:0] delta_reg;

  genvar round;
  generate
    for (round = 0; round < W; round = round + 1) begin : g_delta
      always @(posedge clk) begin
        if (det_we && det_round == round) delta_reg[round*M+:M] <= det_bits;
      end
    end
  endgenerate

  function [M-1:0] delta_row;
    input [W*M-1:0] deltas;
    input [RNW-1:0] index;
    integer row;
    begin
      delta_row = {M{1'b0}};
      for (row = 0; row < W; row = row + 1) begin
        if (index == row[RNW-1:0]) delta_row = deltas[row*M+:M];
      end
    end
  endfunction

  assign detectors = delta_reg;

  // ==========================================================================
  // Stage 1 inputs
  // ==========================================================================
  // Position 6 of round u is m(u-1, c), which came with the word of the
  // round before, so the measurement part of each word is kept a cycle.

  wire [M-1:0] delta1 = delta_row(delta_reg, round1);

  reg [M*POST_W-1:0] prev_meas_reg;
  reg [MAG_W-1:0] first_mag_data_reg;
  reg [MAG_W-1:0] first_mag_meas_reg;

  always @(posedge clk) begin
    if (valid1) prev_meas_reg <= post_rdata[N*POST_W+:M*POST_W];
  end

  // iteration 1 magnitudes, the LLRs capped at 31
  always @(posedge clk) begin
    first_mag_data_reg <= |llr_data[LLR_W-1:MAG_W] ? {MAG_W{1'b1}} : llr_data[MAG_W-1:0];
    first_mag_meas_reg <= |llr_meas[LLR_W-1:MAG_W] ? {MAG_W{1'b1}} : llr_meas[MAG_W-1:0];
  end

  reg [3:0] scale_k_reg;

  always @(posedge clk) begin
    scale_k_reg <= 4'd8 - {1'b0, scale};
  end

  // ==========================================================================
  // Check lanes
  // ==========================================================================

  wire [M*POSITIONS*MSG_W-1:0] msg;

  genvar check;
  genvar position;
  generate
    for (check = 0; check < M; check = check + 1) begin : g_lane
      wire [POSITIONS*POST_W-1:0] lane_post;

      for (position = 0; position < 6; position = position + 1) begin : g_data
        localparam integer QUBIT = bp_edge_qubit(check, position);
        assign lane_post[position*POST_W+:POST_W] = post_rdata[QUBIT*POST_W+:POST_W];
      end
      assign lane_post[6*POST_W+:POST_W] = prev_meas_reg[check*POST_W+:POST_W];
      assign lane_post[7*POST_W+:POST_W] = post_rdata[(N+check)*POST_W+:POST_W];

      cq_bp_check_lane u_lane (
          .clk      (clk),
          .post_old (lane_post),
          .state_old(state_rdata[check*STATE_W+:STATE_W]),
          .delta    (delta1[check]),
          .present  ({pipe_present_reg[2:1], {6{pipe_present_reg[0]}}}),
          .first    (pipe_first_reg),
          .first_mag({{2{first_mag_meas_reg}}, {6{first_mag_data_reg}}}),
          .scale_k  (scale_k_reg),
          .state_new(state_new[check*STATE_W+:STATE_W]),
          .msg_new  (msg[check*POSITIONS*MSG_W+:POSITIONS*MSG_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Posteriors
  // ==========================================================================

  // The word leaving at stage 4 is the one of round round4 - 1.
  wire edge6_present = round4 != {RNW{1'b0}} && round4 < rounds;
  wire keep_data = {1'b0, round4} <= {1'b0, rounds};
  wire keep_meas = {1'b0, round4} + final_window <= {1'b0, rounds};
  wire word_load = valid4 && round4 != {RNW{1'b0}};
  wire [RNW-1:0] load_round = round4 - 1'b1;

  cq_bp_posterior #(
      .CODE      (CODE),
      .CHECK_TYPE(CHECK_TYPE),
      .W         (W)
  ) u_posterior (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid4),
      .in_round (round4),
      .in_edge6 (edge6_present),
      .keep_data(keep_data),
      .keep_meas(keep_meas),
      .msg      (msg),
      .llr_data (llr_data),
      .llr_meas (llr_meas),
      .out_valid(word_valid),
      .out_round(word_round),
      .out_post (word_post)
  );

  // ==========================================================================
  // Decisions and convergence
  // ==========================================================================
  // Variables outside the window keep a zero posterior and decide 0. The
  // measurement decisions of the word before stand for position 6.

  wire [  V-1:0] word_decision;
  reg  [  M-1:0] prev_meas_decision_reg;
  reg  [W*V-1:0] decision_reg;

  // The round of a word is decoded as it is formed, so the word's fanout
  // starts from flops.
  reg  [  W-1:0] word_select_reg;
  reg  [  M-1:0] word_delta_reg;
  reg            word_in_window_reg;
  reg            word_first_reg;

  always @(posedge clk) begin
    if (word_load) begin
      word_delta_reg     <= delta_row(delta_reg, load_round);
      word_in_window_reg <= keep_data;
      word_first_reg     <= load_round == {RNW{1'b0}};
      word_last_reg      <= load_round == LAST_ROUND;
    end
  end

  genvar var_index;
  generate
    for (var_index = 0; var_index < V; var_index = var_index + 1) begin : g_decision
      assign word_decision[var_index] = word_post[var_index*POST_W+POST_W-1];
    end

    for (round = 0; round < W; round = round + 1) begin : g_decision_round
      always @(posedge clk) begin
        if (word_load) word_select_reg[round] <= load_round == round;
        if (word_valid && word_select_reg[round]) decision_reg[round*V+:V] <= word_decision;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (word_valid) prev_meas_decision_reg <= word_decision[N+:M];
  end

  wire [M-1:0] prev_meas_decision = word_first_reg ? {M{1'b0}} : prev_meas_decision_reg;
  wire [M-1:0] syndrome_miss;

  generate
    for (check = 0; check < M; check = check + 1) begin : g_syndrome
      wire [5:0] data_decision;

      for (position = 0; position < 6; position = position + 1) begin : g_data
        localparam integer QUBIT = bp_edge_qubit(check, position);
        assign data_decision[position] = word_decision[QUBIT];
      end

      assign syndrome_miss[check] = word_delta_reg[check] ^ (^data_decision) ^
          prev_meas_decision[check] ^ word_decision[N+check];
    end
  endgenerate

  assign round_miss = word_valid && word_in_window_reg && (|syndrome_miss);

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign busy       = busy_reg;
  assign done       = done_reg;
  assign converged  = converged_reg;
  assign iterations = iterations_reg;
  assign decisions  = decision_reg;

endmodule
