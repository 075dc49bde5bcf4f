// ============================================================================
// cq_bp_window_checker.sv : window order, frees and cycle budget
// ============================================================================

`include "cq_bp_defs.vh"

module cq_bp_window_checker #(
    parameter int CODE  = 0,
    parameter int W     = `CQ_BP_W_DEFAULT(CODE),
    parameter int C     = `CQ_BP_C_DEFAULT(CODE),
    parameter int K_MAX = `CQ_BP_KMAX_DEFAULT(CODE),
    parameter int E_MAX = `CQ_BP_EMAX_DEFAULT(CODE)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_syn_tvalid,
    input logic                         s_syn_tready,
    input logic                         s_syn_tuser,
    input logic                         s_syn_tlast,
    input logic                         m_frame_tvalid,
    input logic                         m_frame_tready,
    input logic [`CQ_BP_CNTW(W, C)-1:0] ring_count,
    input logic [                W-1:0] ring_final,
    input logic                         rd_en,
    input logic [     `CQ_BP_RW(W)-1:0] rd_index,
    input logic                         free_valid,
    input logic [    `CQ_BP_RNW(W)-1:0] free_count,
    input logic [    `CQ_BP_RNW(W)-1:0] rounds,
    input logic                         final_window,
    input logic [    `CQ_BP_ITER_W-1:0] limit,
    input logic                         bp_start,
    input logic                         order_start,
    input logic                         elim_start,
    input logic                         sol_start,
    input logic                         commit_ready,
    input logic                         commit_start,
    input logic                         commit_source,
    input logic [ `CQ_BP_SEGMENT_W-1:0] commit_segment,
    input logic                         commit_done
);

  // verilog_format: off
  localparam int F          = `CQ_BP_FRAME_WORDS(CODE);
  localparam int BUDGET     = `CQ_BP_BUDGET;
  localparam int LOAD_MAX   = W + 4;
  localparam int PERIOD     = `CQ_BP_ITER_PERIOD(W);
  localparam int ORDER_MAX  = W + E_MAX + 16;
  localparam int ELIM_MAX   = 2 * K_MAX + 8;
  localparam int SOLUTION   = K_MAX + 8;
  localparam int COMMIT_MAX = F + 9;
  localparam int WINDOW_MAX = BUDGET - F - 1;
  // verilog_format: on

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Window tracking
  // ==========================================================================
  // A window starts in the cycle that reads its local round 0. The step
  // bounds hold only while m_frame takes every beat, so a held beat between
  // the previous commit and this one lifts them for the window.

  logic                        window_start;
  logic                        in_flight;
  logic                        first;
  logic [`CQ_BP_SEGMENT_W-1:0] next_segment;
  logic                        stalled;
  int                          window_cycles;
  int                          step_cycles;
  int                          step_bound;
  logic                        next_step;
  int                          closed;
  int                          final_commits;
  int                          expected_rounds;
  logic                        expected_final;

  assign window_start = rd_en && rd_index == '0;
  assign next_step    = bp_start || order_start || elim_start || commit_start;

  always_comb begin
    expected_rounds = W;
    expected_final  = 1'b0;
    for (int slot = W - 1; slot >= 0; slot--) begin
      if (ring_final[slot]) begin
        expected_rounds = slot + 1;
        expected_final  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight     <= 1'b0;
      first         <= 1'b1;
      next_segment  <= '0;
      stalled       <= 1'b0;
      window_cycles <= 0;
      step_cycles   <= 0;
      step_bound    <= 0;
      closed        <= 0;
      final_commits <= 0;
    end else begin
      window_cycles <= window_start ? 1 : window_cycles + 1;
      step_cycles   <= (window_start || next_step) ? 1 : step_cycles + 1;
      if (window_start) step_bound <= LOAD_MAX;
      if (bp_start) step_bound <= int'(limit) * PERIOD + 1;
      if (order_start) step_bound <= ORDER_MAX;
      if (elim_start) step_bound <= ELIM_MAX;
      if (commit_start) step_bound <= (commit_source ? SOLUTION : 0) + COMMIT_MAX;
      if (window_start) in_flight <= 1'b1;
      if (s_syn_tvalid && s_syn_tready && (s_syn_tuser || s_syn_tlast)) closed <= closed + 1;
      if (m_frame_tvalid && !m_frame_tready) stalled <= 1'b1;
      if (commit_done) begin
        in_flight    <= 1'b0;
        first        <= final_window;
        next_segment <= final_window ? '0 : next_segment + 1'b1;
        stalled      <= m_frame_tvalid && !m_frame_tready;
        if (final_window) final_commits <= final_commits + 1;
      end
    end
  end

  // ==========================================================================
  // Window order
  // ==========================================================================

  a_start_after_commit :
  assert property (window_start |-> !in_flight)
  else $error("window started before the previous commit");

  a_start_rule :
  assert property (window_start |-> expected_final || int'(ring_count) >= W)
  else $error("non-final window started with fewer than W rounds held");

  a_start_rounds :
  assert property (window_start |=> int'(rounds) == $past(
      expected_rounds
  ) && final_window == $past(
      expected_final
  ))
  else $error("window rounds or final flag differ from the ring at the start");

  a_segment_order :
  assert property (commit_start |-> commit_segment == next_segment)
  else $error("segment index out of order");

  a_segment_first :
  assert property (commit_start && first |-> commit_segment == '0)
  else $error("first window of an experiment with a nonzero segment index");

  a_one_final :
  assert property (commit_done && final_window |-> final_commits < closed)
  else $error("final window without a closing round");

  a_free_at_commit :
  assert property (free_valid == (commit_done && in_flight))
  else $error("rounds freed outside a commit");

  a_free_count :
  assert property (free_valid |-> (final_window ? free_count == rounds : int'(free_count) == C))
  else $error("free count is neither C nor R");

  a_commit_ready :
  assert property (commit_start |-> commit_ready)
  else $error("commit started while the commit unit was not ready");

  a_sol_start :
  assert property (sol_start |-> commit_start && commit_source)
  else $error("solution stream started without an OSD commit");

  a_steps_in_window :
  assert property ((bp_start || order_start || elim_start || commit_start) |-> in_flight)
  else $error("step started outside a window");

  a_single_step :
  assert property ($onehot0({window_start, bp_start, order_start, elim_start, commit_start}))
  else $error("two steps started in one cycle");

  // ==========================================================================
  // Cycle budget
  // ==========================================================================

  a_window_budget :
  assert property (commit_done && !stalled |-> window_cycles <= WINDOW_MAX)
  else $error("window took %0d cycles from its start to its commit", window_cycles);

  // Each step is checked when the next one starts, and the commit when it
  // is done. The BP bound uses the window's sampled limit.
  a_step_bound :
  assert property ((next_step || commit_done) && !stalled |-> step_cycles <= step_bound)
  else $error("step took %0d cycles, bound %0d", step_cycles, step_bound);

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_final_short :
  cover property (window_start ##1 final_window && int'(rounds) < W);

  c_osd_commit :
  cover property (sol_start);

  c_segment_wrap :
  cover property (commit_start && commit_segment == '1);

endmodule
