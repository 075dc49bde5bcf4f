// ============================================================================
// cq_formal_props_reorder.sv : commit order properties of the formal proof
// ============================================================================

module cq_formal_props_reorder #(
    parameter integer D           = 17,
    parameter integer NUM_ENGINES = 4,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    clk,
    rst_n,
    res_valid,
    res_ready,
    res_seq,
    res_index,
    res_type,
    res_last,
    res_frame,
    res_flip,
    res_reason,
    head_seq,
    head_commit,
    commit_valid,
    commit_seq,
    commit_invalid,
    m_frame_tvalid,
    m_frame_tready,
    m_frame_tdata,
    m_frame_tlast
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer WORD_W       = 32;
  localparam integer PADDED_W     = FRAME_BEATS * WORD_W;
  localparam integer BEAT_W       = $clog2(FRAME_BEATS + 2);
  localparam integer COMMIT_BOUND = FRAME_BEATS + 1;
  localparam integer WAIT_W       = $clog2(COMMIT_BOUND + 2);
  localparam integer SLOT_BITS    = (SLOT_W > 0) ? SLOT_W : 1;
  // verilog_format: on

  // verilog_format: off
  input logic                              clk;
  input logic                              rst_n;
  input logic            [NUM_ENGINES-1:0] res_valid;
  input logic            [NUM_ENGINES-1:0] res_ready;
  input logic      [NUM_ENGINES*SEQ_W-1:0] res_seq;
  input logic   [NUM_ENGINES*SEGIDX_W-1:0] res_index;
  input logic            [NUM_ENGINES-1:0] res_type;
  input logic            [NUM_ENGINES-1:0] res_last;
  input logic [NUM_ENGINES*NUM_QUBITS-1:0] res_frame;
  input logic            [NUM_ENGINES-1:0] res_flip;
  input logic   [NUM_ENGINES*REASON_W-1:0] res_reason;
  input logic                  [SEQ_W-1:0] head_seq;
  input logic                              head_commit;
  input logic                              commit_valid;
  input logic                  [SEQ_W-1:0] commit_seq;
  input logic                              commit_invalid;
  input logic                              m_frame_tvalid;
  input logic                              m_frame_tready;
  input logic                 [WORD_W-1:0] m_frame_tdata;
  input logic                              m_frame_tlast;
  // verilog_format: on

  default clocking cb @(posedge clk);
  endclocking

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SLOT_BITS-1:0] slot_of(input logic [SEQ_W-1:0] seq);
    return (SLOT_W > 0) ? seq[SLOT_BITS-1:0] : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Shadow of the ring
  // ==========================================================================

  logic [ RING_SLOTS-1:0] issued;
  logic [ RING_SLOTS-1:0] stored;
  logic [      SEQ_W-1:0] expect_seq;
  logic [   SEGIDX_W-1:0] shadow_index [RING_SLOTS];
  logic [ RING_SLOTS-1:0] shadow_type;
  logic [ RING_SLOTS-1:0] shadow_last;
  logic [ RING_SLOTS-1:0] shadow_flip;
  logic [ NUM_QUBITS-1:0] shadow_frame [RING_SLOTS];
  logic [   REASON_W-1:0] shadow_reason[RING_SLOTS];
  logic [  SLOT_BITS-1:0] head_slot;
  logic [NUM_ENGINES-1:0] accepted;

  assign accepted  = res_valid & res_ready;
  assign head_slot = slot_of(expect_seq);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued     <= '0;
      stored     <= '0;
      expect_seq <= '0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (res_valid[engine]) issued[slot_of(res_seq[engine*SEQ_W+:SEQ_W])] <= 1'b1;
        if (accepted[engine]) begin
          stored[slot_of(res_seq[engine*SEQ_W+:SEQ_W])] <= 1'b1;
          shadow_index[slot_of(
              res_seq[engine*SEQ_W+:SEQ_W]
          )] <= res_index[engine*SEGIDX_W+:SEGIDX_W];
          shadow_type[slot_of(res_seq[engine*SEQ_W+:SEQ_W])] <= res_type[engine];
          shadow_last[slot_of(res_seq[engine*SEQ_W+:SEQ_W])] <= res_last[engine];
          shadow_flip[slot_of(res_seq[engine*SEQ_W+:SEQ_W])] <= res_flip[engine];
          shadow_frame[slot_of(
              res_seq[engine*SEQ_W+:SEQ_W]
          )] <= res_frame[engine*NUM_QUBITS+:NUM_QUBITS];
          shadow_reason[slot_of(
              res_seq[engine*SEQ_W+:SEQ_W]
          )] <= res_reason[engine*REASON_W+:REASON_W];
        end
      end
      if (commit_valid) begin
        issued[head_slot] <= 1'b0;
        stored[head_slot] <= 1'b0;
        expect_seq        <= expect_seq + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Engine side rules
  // ==========================================================================

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    logic [SEQ_W-1:0] seq;
    logic [SEQ_W-1:0] ahead;
    logic             fresh;
    logic             free_slot;
    logic             lower_free;
    logic             clash;

    assign seq       = res_seq[engine*SEQ_W+:SEQ_W];
    assign ahead     = seq - expect_seq;
    assign free_slot = res_valid[engine] && !stored[slot_of(seq)];

    always_comb begin
      lower_free = 1'b0;
      clash      = 1'b0;
      for (int other = 0; other < NUM_ENGINES; other++) begin
        if (other < engine && res_valid[other] && !stored[slot_of(res_seq[other*SEQ_W+:SEQ_W])])
          lower_free = 1'b1;
        if (other != engine && res_valid[other] && slot_of(
                res_seq[other*SEQ_W+:SEQ_W]
            ) == slot_of(
                seq
            ))
          clash = 1'b1;
      end
    end

    logic valid_q;

    always_ff @(posedge clk) begin
      if (!rst_n) valid_q <= 1'b0;
      else valid_q <= res_valid[engine] && !res_ready[engine];
    end

    assign fresh = res_valid[engine] && !valid_q;

    a_res_held :
    assert property (disable iff (!rst_n)
      res_valid[engine] && !res_ready[engine] |=> res_valid[engine] &&
        $stable(
        {seq, res_index[engine*SEGIDX_W+:SEGIDX_W], res_type[engine], res_last[engine],
                 res_frame[engine*NUM_QUBITS+:NUM_QUBITS], res_flip[engine],
                 res_reason[engine*REASON_W+:REASON_W]}
    ));

    a_res_in_ring :
    assert property (disable iff (!rst_n) fresh |-> 32'(ahead) < RING_SLOTS && !issued[slot_of(
        seq
    )]);

    a_res_unique :
    assert property (disable iff (!rst_n) fresh |-> !clash);

    // results go in one at a time, lowest engine first, never over a full slot
    a_accept_free :
    assert property (disable iff (!rst_n) accepted[engine] |-> !stored[slot_of(seq)]);

    a_accept_lowest :
    assert property (disable iff (!rst_n) accepted[engine] |-> !lower_free);

    a_accept_progress :
    assert property (disable iff (!rst_n) free_slot && !lower_free |-> res_ready[engine]);
  end

  a_accept_one :
  assert property (disable iff (!rst_n) $onehot0(accepted));

  a_ready_needs_valid :
  assert property (disable iff (!rst_n) (res_ready & ~res_valid) == '0);

  // ==========================================================================
  // Commit order
  // ==========================================================================

  a_head_expected :
  assert property (disable iff (!rst_n) head_seq == expect_seq);

  a_commit_pulse :
  assert property (disable iff (!rst_n) head_commit == commit_valid);

  a_commit_order :
  assert property (disable iff (!rst_n)
    commit_valid |-> commit_seq == expect_seq && stored[head_slot] &&
      commit_invalid == (shadow_reason[head_slot] != '0));

  a_invalid_only_on_commit :
  assert property (disable iff (!rst_n) !commit_valid |-> !commit_invalid);

  // ==========================================================================
  // Frame stream
  // ==========================================================================

  logic [  BEAT_W-1:0] beat;
  logic                beat_taken;
  logic                head_ok;
  logic [PADDED_W-1:0] head_padded;
  logic [  WORD_W-1:0] status_expect;
  logic [  WORD_W-1:0] data_expect;

  assign beat_taken  = m_frame_tvalid & m_frame_tready;
  assign head_ok     = (shadow_reason[head_slot] == '0);
  assign head_padded = PADDED_W'(shadow_frame[head_slot] & {NUM_QUBITS{head_ok}});

  always_comb begin
    status_expect                              = '0;
    status_expect[STATUS_INDEX_LSB+:SEGIDX_W]  = shadow_index[head_slot];
    status_expect[STATUS_FLIP]                 = shadow_flip[head_slot] & head_ok;
    status_expect[STATUS_VALID]                = head_ok;
    status_expect[STATUS_LAST]                 = shadow_last[head_slot];
    status_expect[STATUS_WINB]                 = (shadow_type[head_slot] == WIN_B);
    status_expect[STATUS_REASON_LSB+:REASON_W] = shadow_reason[head_slot];
    data_expect                                = '0;
    for (int word = 0; word < FRAME_BEATS; word++) begin
      if (32'(beat) == word) data_expect = head_padded[word*WORD_W+:WORD_W];
    end
    if (32'(beat) == FRAME_BEATS) data_expect = status_expect;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) beat <= '0;
    else if (beat_taken) beat <= m_frame_tlast ? '0 : beat + 1'b1;
  end

  a_no_frame_in_reset :
  assert property (!rst_n |-> !m_frame_tvalid);

  a_frame_held :
  assert property (disable iff (!rst_n)
    m_frame_tvalid && !m_frame_tready |=> m_frame_tvalid && $stable(
      {m_frame_tdata, m_frame_tlast}
  ));

  a_beat_count :
  assert property (disable iff (!rst_n) 32'(beat) <= FRAME_BEATS);

  a_frame_has_head :
  assert property (disable iff (!rst_n) m_frame_tvalid |-> stored[head_slot]);

  a_tlast_position :
  assert property (disable iff (!rst_n) m_frame_tvalid |-> m_frame_tlast == (32'(beat) == FRAME_BEATS));

  a_frame_content :
  assert property (disable iff (!rst_n) m_frame_tvalid |-> m_frame_tdata == data_expect);

  a_commit_on_status :
  assert property (disable iff (!rst_n) commit_valid == (beat_taken && m_frame_tlast));

  // ==========================================================================
  // Progress
  // ==========================================================================

  logic [WAIT_W-1:0] head_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !m_frame_tready || commit_valid || !stored[head_slot]) head_wait <= '0;
    else head_wait <= head_wait + 1'b1;
  end

  a_commit_bound :
  assert property (disable iff (!rst_n) 32'(head_wait) <= COMMIT_BOUND);

endmodule

bind cq_decoder cq_formal_props_reorder #(
    .D          (D),
    .NUM_ENGINES(NUM_ENGINES),
    .MAX_DEFECTS(MAX_DEFECTS),
    .RING_SLOTS (RING_SLOTS)
) u_formal_props_reorder (
    .clk           (clk),
    .rst_n         (rst_n),
    .res_valid     (res_valid),
    .res_ready     (res_ready),
    .res_seq       (res_seq),
    .res_index     (res_index),
    .res_type      (res_type),
    .res_last      (res_last),
    .res_frame     (res_frame),
    .res_flip      (res_flip),
    .res_reason    (res_reason),
    .head_seq      (head_seq),
    .head_commit   (head_commit),
    .commit_valid  (commit_valid),
    .commit_seq    (commit_seq),
    .commit_invalid(commit_invalid),
    .m_frame_tvalid(m_frame_tvalid),
    .m_frame_tready(m_frame_tready),
    .m_frame_tdata (m_frame_tdata),
    .m_frame_tlast (m_frame_tlast)
);
