// ============================================================================
// cq_seq_syndrome_checker.sv : syndrome former handshake and round assertions
// ============================================================================

module cq_seq_syndrome_checker #(
    parameter integer D = 17
) (
    input logic                         clk,
    input logic                         rst_n,
    // entries from the collector
    input logic                         form_valid,
    input logic [                  1:0] form_kind,
    input logic                         form_discarded,
    input logic                         form_first,
    input logic                         form_basis,
    input logic                         form_incomplete,
    // rounds into the FIFOs
    input logic                         round_valid,
    input logic [(D * D - 1) / 2 + 1:0] round_x,
    input logic [(D * D - 1) / 2 + 1:0] round_z,
    input logic                         round_skip,
    input logic                         exp_closed,
    // raw logical
    input logic                         raw_valid,
    input logic [                 15:0] raw_exp,
    input logic                         raw_logical,
    input logic                         raw_aborted,
    input logic [                 15:0] raw_rounds,
    // counted events
    input logic                         ev_round,
    input logic                         ev_incomplete
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_seq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Entry of the previous cycle
  // ==========================================================================

  logic       entry_q;
  logic [1:0] kind_q;
  logic       discarded_q;
  logic       first_q;
  logic       basis_q;

  always_ff @(posedge clk) begin
    if (!rst_n) entry_q <= 1'b0;
    else entry_q <= form_valid;
    kind_q      <= form_kind;
    discarded_q <= form_discarded;
    first_q     <= form_first;
    basis_q     <= form_basis;
  end

  logic written_syndrome;
  logic written_final;
  logic written_close;

  assign written_syndrome = entry_q && kind_q == FORM_SYNDROME && !discarded_q;
  assign written_final = entry_q && kind_q == FORM_FINAL && !discarded_q;
  assign written_close = entry_q && (kind_q == FORM_CLOSE || (kind_q == FORM_FINAL && discarded_q));

  // ==========================================================================
  // Beat shape
  // ==========================================================================

  a_kind_legal :
  assert property (form_valid |-> form_kind != 2'd3);

  a_syndrome_beat :
  assert property (form_valid && form_kind == FORM_SYNDROME && !form_discarded |=>
    round_valid && round_x[ROUND_W-1-:2] == 2'b00 && round_z[ROUND_W-1-:2] == 2'b00
      && !exp_closed && !round_skip);

  a_skip :
  assert property (form_valid && form_kind == FORM_SYNDROME && form_discarded |=>
    round_skip && !round_valid && !exp_closed);

  a_closing_beat :
  assert property (form_valid && form_kind != FORM_SYNDROME |=>
    round_valid && round_x[ROUND_W-1-:2] == 2'b11 && round_z[ROUND_W-1-:2] == 2'b11
      && exp_closed && raw_valid);

  a_idle :
  assert property (!form_valid |=> !round_valid && !round_skip && !exp_closed && !raw_valid);

  a_after_reset :
  assert property (disable iff (1'b0) !rst_n |=> !round_valid && !round_skip && !raw_valid);

  a_raw_with_close :
  assert property (raw_valid == exp_closed);

  a_ev_round :
  assert property (ev_round == round_valid);

  a_ev_incomplete :
  assert property (ev_incomplete |-> round_valid);

  a_aborted_no_logical :
  assert property (raw_valid && raw_aborted |-> !raw_logical);

  a_aborted_on_close :
  assert property (raw_valid |-> raw_aborted == written_close);

  // ==========================================================================
  // Shadow of the experiment
  // ==========================================================================

  logic [SEQ_ROUNDS_W-1:0] rounds_q;
  logic [   SEQ_STABS-1:0] last_x_q;
  logic [   SEQ_STABS-1:0] last_z_q;
  logic                    sent_q;
  logic [SEQ_ROUNDS_W-1:0] rounds_before;
  logic [   SEQ_STABS-1:0] last_x;
  logic [   SEQ_STABS-1:0] last_z;
  logic                    sent;

  assign rounds_before = first_q ? '0 : rounds_q;
  assign last_x        = first_q ? '0 : last_x_q;
  assign last_z        = first_q ? '0 : last_z_q;
  assign sent          = first_q ? 1'b0 : sent_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rounds_q <= '0;
      last_x_q <= '0;
      last_z_q <= '0;
      sent_q   <= 1'b0;
    end else if (entry_q) begin
      rounds_q <= rounds_before + SEQ_ROUNDS_W'(round_valid);
      last_x_q <= round_valid ? round_x[SEQ_STABS-1:0] : last_x;
      last_z_q <= round_valid ? round_z[SEQ_STABS-1:0] : last_z;
      sent_q   <= sent | written_syndrome;
    end
  end

  a_round_count :
  assert property (raw_valid |-> raw_rounds == rounds_before + 1'b1);

  a_close_repeats :
  assert property (written_close |->
    round_x[SEQ_STABS-1:0] == last_x && round_z[SEQ_STABS-1:0] == last_z);

  a_final_repeats_other :
  assert property (written_final |->
    (basis_q ? round_z[SEQ_STABS-1:0] == last_z : round_x[SEQ_STABS-1:0] == last_x));

  // the reference makes the first round of the random type all zero
  a_reference_zeroes_first :
  assert property (written_syndrome && !sent |->
    (basis_q ? round_z[SEQ_STABS-1:0] == '0 : round_x[SEQ_STABS-1:0] == '0));

  // ==========================================================================
  // Experiment order
  // ==========================================================================

  logic                 raw_seen_q;
  logic [SEQ_EXP_W-1:0] raw_exp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_seen_q <= 1'b0;
    end else if (raw_valid) begin
      raw_seen_q <= 1'b1;
      raw_exp_q  <= raw_exp;
    end
  end

  a_raw_in_order :
  assert property (raw_valid |-> raw_exp == (raw_seen_q ? raw_exp_q + 1'b1 : '0));

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_incomplete_syndrome :
  cover property (form_valid && form_kind == FORM_SYNDROME && !form_discarded && form_incomplete);

  c_skip :
  cover property (round_skip);

  c_close_first :
  cover property (form_valid && form_kind == FORM_CLOSE && form_first);

  c_discarded_final :
  cover property (form_valid && form_kind == FORM_FINAL && form_discarded);

  c_back_to_back :
  cover property (round_valid && $past(round_valid));

endmodule
