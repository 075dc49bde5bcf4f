// ============================================================================
// cq_bp_posterior.v : posterior sums of one round per cycle
// ============================================================================

`include "cq_bp_defs.vh"
`include "cq_bp_lane_defs.vh"

module cq_bp_posterior #(
    parameter integer CODE       = 0,
    parameter integer CHECK_TYPE = 0,
    parameter integer W          = `CQ_BP_W_DEFAULT(CODE)
) (
    input  wire                                                         clk,
    input  wire                                                         rst_n,
    // messages of round in_round from the check lanes
    input  wire                                                         in_valid,
    input  wire [                                    `CQ_BP_RNW(W)-1:0] in_round,
    input  wire                                                         in_edge6,
    input  wire                                                         keep_data,
    input  wire                                                         keep_meas,
    input  wire [`CQ_BP_CHECKS(CODE)*`CQ_BP_POSITIONS*`CQ_BP_MSG_W-1:0] msg,
    input  wire [                                     `CQ_BP_LLR_W-1:0] llr_data,
    input  wire [                                     `CQ_BP_LLR_W-1:0] llr_meas,
    // posterior word of the round before
    output wire                                                         out_valid,
    output wire [                                    `CQ_BP_RNW(W)-1:0] out_round,
    output wire [            `CQ_BP_ROUND_VARS(CODE)*`CQ_BP_POST_W-1:0] out_post
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_bp_code.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer M         = BP_CHECKS;
  localparam integer N         = BP_QUBITS;
  localparam integer V         = BP_ROUND_VARS;
  localparam integer RNW       = `CQ_BP_RNW(W);
  localparam integer POSITIONS = `CQ_BP_POSITIONS;
  localparam integer POST_W    = `CQ_BP_POST_W;
  localparam integer LLR_W     = `CQ_BP_LLR_W;
  localparam integer MSG_W     = `CQ_BP_MSG_W;
  localparam integer SUM_W     = POST_W + 2;
  localparam integer PART_W    = POST_W + 1;
  // verilog_format: on

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function [SUM_W-1:0] msg_ext;
    input [MSG_W-1:0] value;
    begin
      msg_ext = {{(SUM_W - MSG_W) {value[MSG_W-1]}}, value};
    end
  endfunction

  function [POST_W-1:0] clamp_post;
    input [SUM_W-1:0] sum;
    begin
      if (!sum[SUM_W-1] && sum > 127) clamp_post = 8'sd127;
      else if (sum[SUM_W-1] && sum < {{(SUM_W - POST_W) {1'b1}}, 8'h81}) clamp_post = -8'sd127;
      else clamp_post = sum[POST_W-1:0];
    end
  endfunction

  wire [SUM_W-1:0] llr_data_ext = {{(SUM_W - LLR_W) {1'b0}}, llr_data};
  wire [SUM_W-1:0] llr_meas_ext = {{(SUM_W - LLR_W) {1'b0}}, llr_meas};

  // ==========================================================================
  // Data variables
  // ==========================================================================
  // Each data qubit takes the messages of its three checks, all in the
  // round of the lanes.

  wire [N*POST_W-1:0] data_post;
  reg [N*POST_W-1:0] data_post_reg;

  genvar qubit;
  generate
    for (qubit = 0; qubit < N; qubit = qubit + 1) begin : g_data
      localparam integer CHECK0 = bp_qubit_check(qubit, 0);
      localparam integer CHECK1 = bp_qubit_check(qubit, 1);
      localparam integer CHECK2 = bp_qubit_check(qubit, 2);
      localparam integer EDGE0 = bp_qubit_edge(qubit, 0);
      localparam integer EDGE1 = bp_qubit_edge(qubit, 1);
      localparam integer EDGE2 = bp_qubit_edge(qubit, 2);

      wire [SUM_W-1:0] sum = llr_data_ext + msg_ext(
          msg[(CHECK0*POSITIONS+EDGE0)*MSG_W+:MSG_W]
      ) + msg_ext(
          msg[(CHECK1*POSITIONS+EDGE1)*MSG_W+:MSG_W]
      ) + msg_ext(
          msg[(CHECK2*POSITIONS+EDGE2)*MSG_W+:MSG_W]
      );

      assign data_post[qubit*POST_W+:POST_W] = clamp_post(sum);
    end
  endgenerate

  // ==========================================================================
  // Measurement variables
  // ==========================================================================
  // m(u, c) takes position 7 of detector (u, c) now and position 6 of
  // detector (u + 1, c) in the next cycle, so its partial sum waits a cycle
  // and the word of round u leaves with the lanes at round u + 1.

  wire [M*PART_W-1:0] meas_partial;
  wire [M*POST_W-1:0] meas_post;
  reg  [M*PART_W-1:0] meas_partial_reg;

  genvar check;
  generate
    for (check = 0; check < M; check = check + 1) begin : g_meas
      // The partial sum lies in -30 .. 158, so nine bits hold it.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SUM_W-1:0] partial = llr_meas_ext + msg_ext(msg[(check*POSITIONS+7)*MSG_W+:MSG_W]);
      /* verilator lint_on UNUSEDSIGNAL */
      wire [SUM_W-1:0] partial_ext = {
        {(SUM_W - PART_W) {meas_partial_reg[check*PART_W+PART_W-1]}},
        meas_partial_reg[check*PART_W+:PART_W]
      };
      wire [SUM_W-1:0] edge6 = in_edge6 ? msg_ext(
          msg[(check*POSITIONS+6)*MSG_W+:MSG_W]
      ) : {SUM_W{1'b0}};

      assign meas_partial[check*PART_W+:PART_W] = partial[PART_W-1:0];
      assign meas_post[check*POST_W+:POST_W]    = clamp_post(partial_ext + edge6);
    end
  endgenerate

  // ==========================================================================
  // Registers
  // ==========================================================================
  // Variables outside the window leave with a zero posterior.

  reg  [     RNW-1:0] out_round_reg;
  reg                 out_valid_reg;
  reg  [V*POST_W-1:0] out_post_reg;

  wire                word_done = in_valid && in_round != {RNW{1'b0}};

  always @(posedge clk) begin
    if (in_valid) begin
      data_post_reg    <= data_post;
      meas_partial_reg <= meas_partial;
    end
    if (word_done) begin
      out_post_reg <= {
        meas_post & {(M * POST_W) {keep_meas}}, data_post_reg & {(N * POST_W) {keep_data}}
      };
      out_round_reg <= in_round - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= word_done;
    end
  end

  assign out_valid = out_valid_reg;
  assign out_round = out_round_reg;
  assign out_post  = out_post_reg;

endmodule
