// ============================================================================
// cq_bp_formal_props_ctrl.sv : window step and outcome properties
// ============================================================================

`include "cq_bp_defs.vh"

module cq_bp_formal_props_ctrl #(
    parameter int CODE       = 0,
    parameter int CHECK_TYPE = 0,
    parameter int W          = `CQ_BP_W_DEFAULT(CODE),
    parameter int C          = `CQ_BP_C_DEFAULT(CODE)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_syn_tvalid,
    input logic                       s_syn_tready,
    input logic                       s_syn_tuser,
    input logic                       s_syn_tlast,
    input logic                       cfg_osd_enable,
    input logic [   `CQ_BP_LLR_W-1:0] cfg_llr_data,
    input logic [   `CQ_BP_LLR_W-1:0] cfg_llr_meas,
    input logic [  `CQ_BP_ITER_W-1:0] cfg_limit,
    input logic [ `CQ_BP_SCALE_W-1:0] cfg_scale,
    input logic                       rd_en,
    input logic [   `CQ_BP_RW(W)-1:0] rd_index,
    input logic                       free_valid,
    input logic [  `CQ_BP_RNW(W)-1:0] free_count,
    input logic [  `CQ_BP_RNW(W)-1:0] rounds,
    input logic                       final_window,
    input logic [   `CQ_BP_LLR_W-1:0] llr_data,
    input logic [   `CQ_BP_LLR_W-1:0] llr_meas,
    input logic [  `CQ_BP_ITER_W-1:0] limit,
    input logic [ `CQ_BP_SCALE_W-1:0] scale,
    input logic                       bp_start,
    input logic                       bp_done,
    input logic                       bp_converged,
    input logic [  `CQ_BP_ITER_W-1:0] bp_iterations,
    input logic                       order_start,
    input logic                       order_done,
    input logic                       order_uncovered,
    input logic [                1:0] order_stop_reason,
    input logic                       elim_start,
    input logic                       elim_done,
    input logic                       elim_consistent,
    input logic                       sol_start,
    input logic                       sol_done,
    input logic                       commit_start,
    input logic                       commit_source,
    input logic [`CQ_BP_REASON_W-1:0] commit_reasons,
    input logic                       commit_converged,
    input logic                       commit_osd_ran,
    input logic [  `CQ_BP_ITER_W-1:0] commit_iterations,
    input logic                       commit_done
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_bp_code.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam int RING = `CQ_BP_RING(W, C);
  // verilog_format: on

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Final and protocol flags of the held rounds
  // ==========================================================================

  logic         final_flag       [RING];
  logic         protocol_flag    [RING];
  int           head;
  int           tail;
  int           held;
  logic         accept;
  logic [W-1:0] held_final;
  int           first_final;
  logic         any_final;
  logic         closing_protocol;

  assign accept = s_syn_tvalid && s_syn_tready;

  always_comb begin
    first_final      = W;
    any_final        = 1'b0;
    closing_protocol = 1'b0;
    for (int view = W - 1; view >= 0; view--) begin
      held_final[view] = (view < held) && final_flag[(head+view)%RING];
      if (held_final[view]) begin
        first_final      = view + 1;
        any_final        = 1'b1;
        closing_protocol = protocol_flag[(head+view)%RING];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= 0;
      tail <= 0;
      held <= 0;
    end else begin
      if (accept) begin
        final_flag[tail]    <= s_syn_tuser || s_syn_tlast;
        protocol_flag[tail] <= s_syn_tuser != s_syn_tlast;
        tail                <= (tail + 1) % RING;
      end
      if (free_valid) head <= (head + int'(free_count)) % RING;
      held <= held + int'(accept) - (free_valid ? int'(free_count) : 0);
    end
  end

  // ==========================================================================
  // Window and its steps
  // ==========================================================================

  logic                      window_start;
  logic                      in_flight;
  logic                      unfreed;
  int                        expect_rounds;
  logic                      expect_final;
  logic                      expect_protocol;
  logic                      osd;
  logic [  `CQ_BP_LLR_W-1:0] llr_data_at_start;
  logic [  `CQ_BP_LLR_W-1:0] llr_meas_at_start;
  logic [ `CQ_BP_ITER_W-1:0] limit_at_start;
  logic [`CQ_BP_SCALE_W-1:0] scale_at_start;
  logic                      committing;
  logic                      committed;
  logic                      bp_busy;
  logic                      bp_ended;
  logic                      converged;
  logic [ `CQ_BP_ITER_W-1:0] iterations;
  logic                      order_busy;
  logic                      order_ended;
  logic                      uncovered;
  logic [               1:0] stop;
  logic                      elim_busy;
  logic                      elim_ended;
  logic                      consistent;
  logic                      sol_busy;
  logic                      sol_ended;

  assign window_start = rd_en && rd_index == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight   <= 1'b0;
      unfreed     <= 1'b0;
      committing  <= 1'b0;
      committed   <= 1'b0;
      bp_busy     <= 1'b0;
      bp_ended    <= 1'b0;
      order_busy  <= 1'b0;
      order_ended <= 1'b0;
      elim_busy   <= 1'b0;
      elim_ended  <= 1'b0;
      sol_busy    <= 1'b0;
      sol_ended   <= 1'b0;
    end else begin
      if (window_start) begin
        in_flight         <= 1'b1;
        expect_rounds     <= first_final;
        expect_final      <= any_final;
        expect_protocol   <= closing_protocol;
        osd               <= cfg_osd_enable;
        llr_data_at_start <= cfg_llr_data;
        llr_meas_at_start <= cfg_llr_meas;
        limit_at_start    <= cfg_limit;
        scale_at_start    <= cfg_scale;
        committed         <= 1'b0;
        bp_ended          <= 1'b0;
        order_ended       <= 1'b0;
        elim_ended        <= 1'b0;
        sol_ended         <= 1'b0;
      end
      if (bp_start) bp_busy <= 1'b1;
      if (bp_done) begin
        bp_busy    <= 1'b0;
        bp_ended   <= 1'b1;
        converged  <= bp_converged;
        iterations <= bp_iterations;
      end
      if (order_start) order_busy <= 1'b1;
      if (order_done) begin
        order_busy  <= 1'b0;
        order_ended <= 1'b1;
        uncovered   <= order_uncovered;
        stop        <= order_stop_reason;
      end
      if (elim_start) elim_busy <= 1'b1;
      if (elim_done) begin
        elim_busy  <= 1'b0;
        elim_ended <= 1'b1;
        consistent <= elim_consistent;
      end
      if (sol_start) sol_busy <= 1'b1;
      if (sol_done) begin
        sol_busy  <= 1'b0;
        sol_ended <= 1'b1;
      end
      if (commit_start) committing <= 1'b1;
      if (commit_done) begin
        committing <= 1'b0;
        committed  <= 1'b1;
        in_flight  <= 1'b0;
        unfreed    <= 1'b1;
      end
      if (free_valid) unfreed <= 1'b0;
    end
  end

  // ==========================================================================
  // Frees
  // ==========================================================================

  a_free_once :
  assert property (free_valid |-> unfreed || commit_done)
  else $error("rounds freed without a committed window");

  a_free_before_start :
  assert property (window_start |-> !unfreed)
  else $error("window started before the previous window freed its rounds");

  a_free_rounds :
  assert property (free_valid |-> int'(free_count) == (expect_final ? expect_rounds : C))
  else $error("window freed %0d rounds", free_count);

  a_final_freed_by_final :
  assert property (free_valid && !expect_final |-> held_final[C-1:0] == '0)
  else $error("a final round freed by a window that is not final");

  a_final_window_closes :
  assert property (free_valid && expect_final |-> held_final[expect_rounds-1])
  else $error("final window freed rounds that do not end at the final round");

  // ==========================================================================
  // Window settings
  // ==========================================================================

  a_window_fields :
  assert property (in_flight && !window_start |-> int'(rounds) == expect_rounds &&
                   final_window == expect_final)
  else $error("rounds or final flag differ from the held rounds at the start");

  a_window_settings :
  assert property (in_flight && !window_start |-> llr_data == llr_data_at_start &&
                   llr_meas == llr_meas_at_start && limit == limit_at_start &&
                   scale == scale_at_start)
  else $error("window settings differ from the values at the start");

  // ==========================================================================
  // Step order
  // ==========================================================================

  a_bp_start :
  assert property (bp_start |-> in_flight && !bp_busy && !bp_ended)
  else $error("BP started twice or outside a window");

  a_order_start :
  assert property (order_start |-> in_flight && bp_ended && !converged && osd && !order_busy &&
                   !order_ended)
  else $error("OSD order started without an unconverged BP and OSD enabled");

  a_elim_start :
  assert property (elim_start |-> in_flight && order_ended && !uncovered && !elim_busy &&
                   !elim_ended)
  else $error("elimination started without a covered scan");

  a_sol_start :
  assert property (sol_start |-> elim_ended && consistent && !sol_busy && !sol_ended)
  else $error("solution stream started without a consistent elimination");

  a_commit_once :
  assert property (commit_start |-> in_flight && !committing && !committed)
  else $error("window committed twice");

  a_commit_after_steps :
  assert property (commit_start |-> bp_ended && !bp_busy && !order_busy && !elim_busy &&
                   (converged || !osd || order_ended) && (!order_ended || uncovered || elim_ended))
  else $error("commit started before the steps of the window ended");

  a_commit_stream :
  assert property (commit_start && commit_source |-> sol_start || sol_busy || sol_ended)
  else $error("OSD commit started without its solution stream");

  // ==========================================================================
  // Outcome
  // ==========================================================================

  a_commit_source :
  assert property (commit_start |-> commit_source == (elim_ended && consistent))
  else $error("commit source differs from the OSD outcome");

  a_commit_status :
  assert property (commit_start |-> commit_converged == converged &&
                   commit_iterations == iterations && commit_osd_ran == (!converged && osd))
  else $error("commit status fields differ from the BP result");

  a_commit_reasons :
  assert property (commit_start |->
    commit_reasons[REASON_UNCONVERGED] == (!converged && !osd) &&
    commit_reasons[REASON_INCONSISTENT] == (elim_ended && !consistent) &&
    commit_reasons[REASON_K_LIMIT] == (order_ended && uncovered && stop == STOP_K) &&
    commit_reasons[REASON_ROW_LIMIT] == (order_ended && uncovered && stop != STOP_K) &&
    commit_reasons[REASON_PROTOCOL] == expect_protocol)
  else $error("commit reasons %b differ from the outcome", commit_reasons);

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_osd_consistent :
  cover property (commit_start && commit_source);

  c_osd_inconsistent :
  cover property (commit_start && commit_reasons[REASON_INCONSISTENT]);

  c_full_ring :
  cover property (window_start && held == RING);

endmodule

bind cq_bposd cq_bp_formal_props_ctrl #(
    .CODE      (CODE),
    .CHECK_TYPE(CHECK_TYPE),
    .W         (W),
    .C         (C)
) u_formal_props_ctrl (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_syn_tvalid     (s_syn_tvalid),
    .s_syn_tready     (s_syn_tready),
    .s_syn_tuser      (s_syn_tuser),
    .s_syn_tlast      (s_syn_tlast),
    .cfg_osd_enable   (cfg_osd_enable),
    .cfg_llr_data     (cfg_llr_data),
    .cfg_llr_meas     (cfg_llr_meas),
    .cfg_limit        (cfg_limit),
    .cfg_scale        (cfg_scale),
    .rd_en            (rd_en),
    .rd_index         (rd_index),
    .free_valid       (free_valid),
    .free_count       (free_count),
    .rounds           (rounds),
    .final_window     (final_window),
    .llr_data         (llr_data),
    .llr_meas         (llr_meas),
    .limit            (limit),
    .scale            (scale),
    .bp_start         (bp_start),
    .bp_done          (bp_done),
    .bp_converged     (bp_converged),
    .bp_iterations    (bp_iterations),
    .order_start      (order_start),
    .order_done       (order_done),
    .order_uncovered  (order_uncovered),
    .order_stop_reason(order_stop_reason),
    .elim_start       (elim_start),
    .elim_done        (elim_done),
    .elim_consistent  (elim_consistent),
    .sol_start        (sol_start),
    .sol_done         (sol_done),
    .commit_start     (commit_start),
    .commit_source    (commit_source),
    .commit_reasons   (commit_reasons),
    .commit_converged (commit_converged),
    .commit_osd_ran   (commit_osd_ran),
    .commit_iterations(commit_iterations),
    .commit_done      (commit_done)
);
