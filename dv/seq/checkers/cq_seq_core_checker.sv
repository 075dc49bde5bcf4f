// ============================================================================
// cq_seq_core_checker.sv : program core handshakes and credit invariants
// ============================================================================

module cq_seq_core_checker #(
    parameter int D = 17
) (
    input logic                             clk,
    input logic                             rst_n,
    // control and status
    input logic                             run,
    input logic                             abort,
    input logic                             running,
    input logic                             busy,
    input logic                             error_halt,
    input logic                             exp_open,
    input logic [                     15:0] experiments,
    // program RAM window
    input logic                             prog_we,
    input logic                             prog_re,
    input logic                             prog_rvalid,
    // queue
    input logic [                      6:0] queue_count,
    input logic                             push_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [                     35:0] push_body,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [$clog2(2 * D * D - 1)+5:0] push_cond,
    input logic                             flush,
    // slots and rounds
    input logic                             alloc_valid,
    input logic [                      7:0] alloc_tag,
    input logic                             alloc_final,
    input logic                             alloc_slip,
    input logic [                     15:0] alloc_exp,
    input logic [                      3:0] slot_busy,
    input logic                             close_valid,
    input logic                             pop_x,
    input logic                             pop_z,
    input logic                             round_skip,
    input logic                             exp_closed,
    input logic                             result_joined,
    // condition reads
    input logic [$clog2(2 * D * D - 1)-1:0] rd_qid,
    input logic                             ev_slip,
    input logic                             ev_program_error,
    // internal state
    input logic                             running_reg,
    input logic                             fetch_valid_reg,
    input logic                             ex_valid_reg,
    input logic                             fire,
    input logic                             redirect,
    input logic                             hold_query,
    input logic [                      1:0] depth_reg,
    input logic [                      6:0] reserved_x_reg,
    input logic [                      6:0] reserved_z_reg,
    input logic [                      2:0] unjoined_reg,
    input logic [                      2:0] unclosed_reg
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_seq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam int QUEUE_DEPTH   = 64;
  localparam int RESERVE_LIMIT = 62;
  localparam int MAX_OPEN      = 4;
  // verilog_format: on

  // ==========================================================================
  // Shadow state
  // ==========================================================================

  // Previous-cycle values are kept by hand rather than with $past. The flags
  // and slot_busy_q read zero after a reset of one cycle, as after a longer
  // one, and rd_qid_q is read only behind hold_query_q.
  logic                 abort_q;
  logic [          3:0] slot_busy_q;
  logic [SEQ_QID_W-1:0] rd_qid_q;
  logic                 hold_query_q;
  logic                 redirect_q;

  always_ff @(posedge clk) begin
    abort_q      <= abort & rst_n;
    slot_busy_q  <= slot_busy & {4{rst_n}};
    rd_qid_q     <= rd_qid;
    hold_query_q <= hold_query & rst_n;
    redirect_q   <= redirect & rst_n;
  end

  // the next tag, the experiments joined and closed, and the slips not yet
  // carried by an allocation
  logic [SEQ_TAG_W-1:0] next_tag;
  logic [SEQ_EXP_W-1:0] joined;
  logic [SEQ_EXP_W-1:0] closed;
  logic                 slip_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_tag     <= '0;
      joined       <= '0;
      closed       <= '0;
      slip_pending <= 1'b0;
    end else begin
      if (alloc_valid) next_tag <= alloc_tag + 1'b1;
      if (result_joined) joined <= joined + 1'b1;
      if (exp_closed) closed <= closed + 1'b1;
      if (alloc_valid || flush) slip_pending <= 1'b0;
      else if (ev_slip) slip_pending <= 1'b1;
    end
  end

  // ==========================================================================
  // Run control
  // ==========================================================================

  a_run_starts :
  assert property (@(posedge clk) disable iff (!rst_n) run && !running && !busy |=> running);

  // first instruction in a + 3, so its push is not before a + 4
  a_run_first_push :
  assert property (@(posedge clk) disable iff (!rst_n) run && !running |=> !push_valid [* 2]);

  a_abort_stops :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !running && !fire);

  a_abort_flush :
  assert property (@(posedge clk) disable iff (!rst_n) abort_q |-> flush);

  a_abort_no_push :
  assert property (@(posedge clk) disable iff (!rst_n) abort_q |-> !push_valid && !alloc_valid);

  a_error_flush :
  assert property (@(posedge clk) disable iff (!rst_n) ev_program_error |-> flush && error_halt);

  a_close_with_flush :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> flush);

  a_halted_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !running_reg |-> !fire);

  a_busy_halted :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !running);

  a_error_halted :
  assert property (@(posedge clk) disable iff (!rst_n) error_halt |-> !running);

  // the two stages fill and empty together, which leaves the core without a
  // load_ir arm in fetch and a fire arm in execute
  a_fetch_running :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid_reg |-> running_reg);

  a_execute_fetched :
  assert property (@(posedge clk) disable iff (!rst_n) ex_valid_reg |-> fetch_valid_reg);

  // a jump refetches, so the next instruction is in E + 3
  a_redirect_gap :
  assert property (@(posedge clk) disable iff (!rst_n) redirect |=> !fire ##1 !fire);

  // ==========================================================================
  // Program RAM window
  // ==========================================================================

  a_window_halted :
  assert property (@(posedge clk) disable iff (!rst_n) prog_we || prog_re |-> !running_reg && !run);

  a_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n) prog_re |=> prog_rvalid);

  a_read_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) !prog_re |=> !prog_rvalid);

  // ==========================================================================
  // Queue occupancy
  // ==========================================================================

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(queue_count) + 32'(push_valid) <= QUEUE_DEPTH);

  a_cond_only_play :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_valid && push_cond[COND_W-1] |-> push_body[CMD_BODY_W-1-:2] == CMD_PLAY);

  a_trigger_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_valid && push_body[CMD_BODY_W-1-:2] != CMD_PLAY |-> alloc_valid);

  a_alloc_trigger :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid |-> push_valid && push_body[SEQ_TAG_W-1:0] == alloc_tag &&
        push_body[CMD_BODY_W-1-:2] == (alloc_final ? CMD_FINAL : CMD_SYNDROME));

  // ==========================================================================
  // Slots and credit
  // ==========================================================================

  a_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> alloc_tag == next_tag);

  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid |-> !slot_busy_q[alloc_tag[SEQ_RSLOT_W-1:0]]);

  a_alloc_experiment :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid |-> alloc_exp == experiments - 1'b1);

  a_reserve_x_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reserved_x_reg) <= RESERVE_LIMIT + 2);

  a_reserve_z_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reserved_z_reg) <= RESERVE_LIMIT + 2);

  a_reserve_x_return :
  assert property (@(posedge clk) disable iff (!rst_n) pop_x || round_skip |-> reserved_x_reg != 0);

  a_reserve_z_return :
  assert property (@(posedge clk) disable iff (!rst_n) pop_z || round_skip |-> reserved_z_reg != 0);

  a_slip_marks_meas :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> alloc_slip == slip_pending);

  a_slip_not_executed :
  assert property (@(posedge clk) disable iff (!rst_n) ev_slip |-> !alloc_valid);

  // ==========================================================================
  // Experiments
  // ==========================================================================

  a_unjoined_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(SEQ_EXP_W'(experiments - joined)) <= MAX_OPEN);

  a_unjoined_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    SEQ_EXP_W'(unjoined_reg) == SEQ_EXP_W'(experiments - joined));

  a_unclosed_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    SEQ_EXP_W'(unclosed_reg) == SEQ_EXP_W'(experiments - closed));

  // The flag drops in the cycle the last closing round is written.
  a_open_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    SEQ_EXP_W'(experiments - closed) > SEQ_EXP_W'(exp_closed) |-> exp_open);

  a_join_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) result_joined |-> joined != closed);

  // ==========================================================================
  // Loops and condition reads
  // ==========================================================================

  a_loop_depth :
  assert property (@(posedge clk) disable iff (!rst_n) depth_reg <= 2'd2);

  a_query_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_query && hold_query_q && !redirect_q |-> rd_qid == rd_qid_q);

endmodule
