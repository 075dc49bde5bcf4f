// ============================================================================
// cq_reorder_checker.sv : commit order and frame stream assertions
// ============================================================================

module cq_reorder_checker #(
    parameter integer D           = 17,
    parameter integer NUM_ENGINES = 4,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    // engine results
    input logic [   NUM_ENGINES-1:0] res_valid,
    input logic [   NUM_ENGINES-1:0] res_ready,
    input logic [NUM_ENGINES*16-1:0] res_seq,
    // reorder head
    input logic                      head_valid,
    input logic [              15:0] head_seq,
    input logic [               4:0] head_reason,
    input logic                      head_commit,
    // commit
    input logic                      commit_valid,
    input logic [              15:0] commit_seq,
    input logic                      commit_invalid,
    // frame stream
    input logic                      m_frame_tvalid,
    input logic                      m_frame_tready,
    input logic [              31:0] m_frame_tdata,
    input logic                      m_frame_tlast
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer SLOT_BITS = (SLOT_W > 0) ? SLOT_W : 1;
  localparam integer BEAT_W    = $clog2(FRAME_BEATS + 2);
  // verilog_format: on

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SLOT_BITS-1:0] slot_of(input logic [SEQ_W-1:0] seq);
    return (SLOT_W > 0) ? seq[SLOT_BITS-1:0] : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Shadow of the slot contents
  // ==========================================================================

  logic [ RING_SLOTS-1:0] occupied;
  logic [      SEQ_W-1:0] slot_seq  [RING_SLOTS];
  logic [NUM_ENGINES-1:0] accepted;
  logic                   released;
  logic [  SLOT_BITS-1:0] head_slot;

  assign accepted  = res_valid & res_ready;
  assign released  = head_valid & head_commit;
  assign head_slot = slot_of(head_seq);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
    end else begin
      if (released) occupied[head_slot] <= 1'b0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (accepted[engine]) begin
          occupied[slot_of(res_seq[engine*SEQ_W+:SEQ_W])] <= 1'b1;
          slot_seq[slot_of(res_seq[engine*SEQ_W+:SEQ_W])] <= res_seq[engine*SEQ_W+:SEQ_W];
        end
      end
    end
  end

  // ==========================================================================
  // Result acceptance
  // ==========================================================================

  a_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(accepted));

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    logic [SEQ_W-1:0] seq;
    logic [SEQ_W-1:0] ahead;

    assign seq   = res_seq[engine*SEQ_W+:SEQ_W];
    assign ahead = seq - head_seq;

    a_slot_free :
    assert property (@(posedge clk) disable iff (!rst_n) accepted[engine] |-> !occupied[slot_of(
        seq
    )]);

    // a result behind the head or past the ring would never be released
    a_seq_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n) accepted[engine] |-> 32'(ahead) < RING_SLOTS);

    // previous cycle's sequence number, kept by hand for the hold check
    logic [SEQ_W-1:0] seq_q;

    always_ff @(posedge clk) seq_q <= seq;

    a_res_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      res_valid[engine] && !res_ready[engine] |=> res_valid[engine] && seq == seq_q);
  end

  // ==========================================================================
  // Release order
  // ==========================================================================

  a_head_after_reset :
  assert property (@(posedge clk) !rst_n |=> head_seq == '0);

  // previous cycle's head, kept by hand rather than with $past
  logic [SEQ_W-1:0] head_seq_q;

  always_ff @(posedge clk) head_seq_q <= head_seq;

  a_head_advance :
  assert property (@(posedge clk) disable iff (!rst_n) released |=> head_seq == head_seq_q + 1'b1);

  a_head_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !released |=> head_seq == head_seq_q);

  a_head_is_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid |-> occupied[head_slot] && slot_seq[head_slot] == head_seq);

  // a RAM-held frame may take one cycle to be read out
  a_head_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    occupied[head_slot] && !head_valid |=> head_valid);

  a_commit_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_commit |-> head_valid);

  // ==========================================================================
  // Frame stream
  // ==========================================================================

  logic [BEAT_W-1:0] beat;
  logic              beat_taken;

  assign beat_taken = m_frame_tvalid & m_frame_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) beat <= '0;
    else if (beat_taken) beat <= m_frame_tlast ? '0 : beat + 1'b1;
  end

  a_tvalid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_frame_tvalid);

  logic [31:0] tdata_q;
  logic        tlast_q;

  always_ff @(posedge clk) begin
    tdata_q <= m_frame_tdata;
    tlast_q <= m_frame_tlast;
  end

  a_frame_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_frame_tvalid && !m_frame_tready |=>
      m_frame_tvalid && m_frame_tdata == tdata_q && m_frame_tlast == tlast_q);

  a_tlast_on_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_frame_tvalid |-> (m_frame_tlast == (32'(beat) == FRAME_BEATS)));

  a_beats_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(beat) <= FRAME_BEATS);

  a_status_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_frame_tvalid && m_frame_tlast |-> m_frame_tdata[31:STATUS_REASON_LSB+REASON_W] == '0);

  a_status_valid_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_frame_tvalid && m_frame_tlast |->
      m_frame_tdata[STATUS_VALID] == (m_frame_tdata[STATUS_REASON_LSB+:REASON_W] == '0));

  a_commit_on_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    (commit_valid == (beat_taken && m_frame_tlast)) && (head_commit == commit_valid));

  a_commit_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_valid |-> head_valid && commit_seq == head_seq &&
      commit_invalid == (head_reason != '0));

  a_invalid_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_invalid |-> commit_valid);

endmodule
