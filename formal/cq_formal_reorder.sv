// ============================================================================
// cq_formal_reorder.sv : reorder and frame output proof harness
// ============================================================================

module cq_formal_reorder #(
    parameter integer D           = 3,
    parameter integer NUM_ENGINES = 2,
    parameter integer MAX_DEFECTS = 8,
    parameter integer RING_SLOTS  = 4
) (
    clk,
    rst_n,
    res_valid,
    res_seq,
    res_index,
    res_type,
    res_last,
    res_frame,
    res_flip,
    res_reason,
    m_frame_tready
);

  `include "cq_defs.vh"

  // verilog_format: off
  input                               clk;
  input                               rst_n;
  input             [NUM_ENGINES-1:0] res_valid;
  input       [NUM_ENGINES*SEQ_W-1:0] res_seq;
  input    [NUM_ENGINES*SEGIDX_W-1:0] res_index;
  input             [NUM_ENGINES-1:0] res_type;
  input             [NUM_ENGINES-1:0] res_last;
  input  [NUM_ENGINES*NUM_QUBITS-1:0] res_frame;
  input             [NUM_ENGINES-1:0] res_flip;
  input    [NUM_ENGINES*REASON_W-1:0] res_reason;
  input                               m_frame_tready;
  // verilog_format: on

  // verilog_format: off
  localparam integer WORD_W       = 32;
  localparam integer PADDED_W     = FRAME_BEATS * WORD_W;
  localparam integer BEAT_W       = $clog2(FRAME_BEATS + 2);
  localparam integer COMMIT_BOUND = FRAME_BEATS + 1;
  localparam integer WAIT_W       = $clog2(COMMIT_BOUND + 2);
  // verilog_format: on

  // ==========================================================================
  // Units under proof
  // ==========================================================================

  wire [NUM_ENGINES-1:0] res_ready;
  wire                   head_valid;
  wire [      SEQ_W-1:0] head_seq;
  wire [   SEGIDX_W-1:0] head_index;
  wire                   head_type;
  wire                   head_last;
  wire [ NUM_QUBITS-1:0] head_frame;
  wire                   head_flip;
  wire [   REASON_W-1:0] head_reason;
  wire                   head_commit;
  wire                   commit_valid;
  wire [      SEQ_W-1:0] commit_seq;
  wire                   commit_invalid;
  wire                   m_frame_tvalid;
  wire [     WORD_W-1:0] m_frame_tdata;
  wire                   m_frame_tlast;

  cq_commit_reorder #(
      .D          (D),
      .NUM_ENGINES(NUM_ENGINES),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) reorder (
      .clk        (clk),
      .rst_n      (rst_n),
      .res_valid  (res_valid),
      .res_ready  (res_ready),
      .res_seq    (res_seq),
      .res_index  (res_index),
      .res_type   (res_type),
      .res_last   (res_last),
      .res_frame  (res_frame),
      .res_flip   (res_flip),
      .res_reason (res_reason),
      .head_valid (head_valid),
      .head_seq   (head_seq),
      .head_index (head_index),
      .head_type  (head_type),
      .head_last  (head_last),
      .head_frame (head_frame),
      .head_flip  (head_flip),
      .head_reason(head_reason),
      .head_commit(head_commit)
  );

  cq_frame_out #(
      .D          (D),
      .MAX_DEFECTS(MAX_DEFECTS),
      .RING_SLOTS (RING_SLOTS)
  ) frame_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .head_valid    (head_valid),
      .head_seq      (head_seq),
      .head_index    (head_index),
      .head_type     (head_type),
      .head_last     (head_last),
      .head_frame    (head_frame),
      .head_flip     (head_flip),
      .head_reason   (head_reason),
      .head_commit   (head_commit),
      .commit_valid  (commit_valid),
      .commit_seq    (commit_seq),
      .commit_invalid(commit_invalid),
      .m_frame_tvalid(m_frame_tvalid),
      .m_frame_tready(m_frame_tready),
      .m_frame_tdata (m_frame_tdata),
      .m_frame_tlast (m_frame_tlast)
  );

  // ==========================================================================
  // Reset at the start
  // ==========================================================================

  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // ==========================================================================
  // Shadow of the ring
  // ==========================================================================

  reg  [            RING_SLOTS-1:0] issued;
  reg  [            RING_SLOTS-1:0] stored;
  reg  [                 SEQ_W-1:0] expect_seq;
  reg  [              SEGIDX_W-1:0] shadow_index                       [0:RING_SLOTS-1];
  reg  [            RING_SLOTS-1:0] shadow_type;
  reg  [            RING_SLOTS-1:0] shadow_last;
  reg  [            RING_SLOTS-1:0] shadow_flip;
  reg  [            NUM_QUBITS-1:0] shadow_frame                       [0:RING_SLOTS-1];
  reg  [              REASON_W-1:0] shadow_reason                      [0:RING_SLOTS-1];
  reg  [           NUM_ENGINES-1:0] valid_q;
  reg  [     NUM_ENGINES*SEQ_W-1:0] seq_q;
  reg  [  NUM_ENGINES*SEGIDX_W-1:0] index_q;
  reg  [           NUM_ENGINES-1:0] type_q;
  reg  [           NUM_ENGINES-1:0] last_q;
  reg  [NUM_ENGINES*NUM_QUBITS-1:0] frame_q;
  reg  [           NUM_ENGINES-1:0] flip_q;
  reg  [  NUM_ENGINES*REASON_W-1:0] reason_q;

  wire [           NUM_ENGINES-1:0] accepted = res_valid & res_ready;
  wire [                SLOT_W-1:0] head_slot = expect_seq[SLOT_W-1:0];

  function [SLOT_W-1:0] slot_of;
    input [SEQ_W-1:0] seq;
    begin
      slot_of = seq[SLOT_W-1:0];
    end
  endfunction

  // Each always block has loop variables of its own, because the slang
  // front end builds wrong logic from one shared between blocks.
  integer shadow_engine;
  integer rule_engine;
  integer other;
  integer check;

  always @(posedge clk) begin
    if (!rst_n) begin
      issued     <= {RING_SLOTS{1'b0}};
      stored     <= {RING_SLOTS{1'b0}};
      expect_seq <= {SEQ_W{1'b0}};
    end else begin
      for (shadow_engine = 0; shadow_engine < NUM_ENGINES; shadow_engine = shadow_engine + 1) begin
        if (res_valid[shadow_engine]) issued[slot_of(res_seq[shadow_engine*SEQ_W+:SEQ_W])] <= 1'b1;
        if (accepted[shadow_engine]) begin
          stored[slot_of(res_seq[shadow_engine*SEQ_W+:SEQ_W])] <= 1'b1;
          shadow_index[slot_of(
              res_seq[shadow_engine*SEQ_W+:SEQ_W]
          )] <= res_index[shadow_engine*SEGIDX_W+:SEGIDX_W];
          shadow_type[slot_of(res_seq[shadow_engine*SEQ_W+:SEQ_W])] <= res_type[shadow_engine];
          shadow_last[slot_of(res_seq[shadow_engine*SEQ_W+:SEQ_W])] <= res_last[shadow_engine];
          shadow_flip[slot_of(res_seq[shadow_engine*SEQ_W+:SEQ_W])] <= res_flip[shadow_engine];
          shadow_frame[slot_of(
              res_seq[shadow_engine*SEQ_W+:SEQ_W]
          )] <= res_frame[shadow_engine*NUM_QUBITS+:NUM_QUBITS];
          shadow_reason[slot_of(
              res_seq[shadow_engine*SEQ_W+:SEQ_W]
          )] <= res_reason[shadow_engine*REASON_W+:REASON_W];
        end
      end
      if (commit_valid) begin
        issued[head_slot] <= 1'b0;
        stored[head_slot] <= 1'b0;
        expect_seq        <= expect_seq + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) valid_q <= {NUM_ENGINES{1'b0}};
    else valid_q <= res_valid & ~res_ready;
    seq_q    <= res_seq;
    index_q  <= res_index;
    type_q   <= res_type;
    last_q   <= res_last;
    frame_q  <= res_frame;
    flip_q   <= res_flip;
    reason_q <= res_reason;
  end

  // ==========================================================================
  // Engine side rules
  // ==========================================================================

  // An engine holds its result until accepted. A new result names a sequence
  // number in the ring window that no engine has offered since its last
  // commit, which is what the dispatcher's slot rules give.
  always @(*) begin
    other = 0;
    for (rule_engine = 0; rule_engine < NUM_ENGINES; rule_engine = rule_engine + 1) begin
      if (!rst_n) assume (!res_valid[rule_engine]);
      if (rst_n && valid_q[rule_engine]) begin
        assume (res_valid[rule_engine]);
        assume (res_seq[rule_engine*SEQ_W+:SEQ_W] == seq_q[rule_engine*SEQ_W+:SEQ_W]);
        assume (res_index[rule_engine*SEGIDX_W+:SEGIDX_W] == index_q[rule_engine*SEGIDX_W+:SEGIDX_W]);
        assume (res_type[rule_engine] == type_q[rule_engine]);
        assume (res_last[rule_engine] == last_q[rule_engine]);
        assume (res_frame[rule_engine*NUM_QUBITS+:NUM_QUBITS] == frame_q[rule_engine*NUM_QUBITS+:NUM_QUBITS]);
        assume (res_flip[rule_engine] == flip_q[rule_engine]);
        assume (res_reason[rule_engine*REASON_W+:REASON_W] == reason_q[rule_engine*REASON_W+:REASON_W]);
      end
      if (rst_n && res_valid[rule_engine] && !valid_q[rule_engine]) begin
        assume ((res_seq[rule_engine*SEQ_W+:SEQ_W] - expect_seq) < RING_SLOTS);
        assume (!issued[slot_of(res_seq[rule_engine*SEQ_W+:SEQ_W])]);
        for (other = 0; other < NUM_ENGINES; other = other + 1) begin
          if (other != rule_engine && res_valid[other]) begin
            assume (slot_of(res_seq[rule_engine*SEQ_W+:SEQ_W]) != slot_of(res_seq[other*SEQ_W+:SEQ_W]));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Result acceptance
  // ==========================================================================

  reg lower_waiting;

  always @(posedge clk) begin
    if (rst_n) begin
      // one result per cycle, never into an occupied slot
      assert ((accepted & (accepted - 1'b1)) == {NUM_ENGINES{1'b0}});
      assert (res_ready == (res_ready & res_valid));
      lower_waiting = 1'b0;
      for (check = 0; check < NUM_ENGINES; check = check + 1) begin
        if (accepted[check]) begin
          assert (!stored[slot_of(res_seq[check*SEQ_W+:SEQ_W])]);
          // lowest engine first
          assert (!lower_waiting);
        end
        if (res_valid[check] && !stored[slot_of(res_seq[check*SEQ_W+:SEQ_W])]) lower_waiting = 1'b1;
      end
      // a result for a free slot is never left waiting
      if (lower_waiting) assert (|accepted);
    end
  end

  // ==========================================================================
  // Commit order
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      assert (head_seq == expect_seq);
      assert (head_commit == commit_valid);
      if (commit_valid) begin
        assert (commit_seq == expect_seq);
        assert (stored[head_slot]);
        assert (commit_invalid == (shadow_reason[head_slot] != {REASON_W{1'b0}}));
      end
      if (!commit_valid) assert (!commit_invalid);
    end
  end

  // ==========================================================================
  // Frame stream
  // ==========================================================================

  reg [BEAT_W-1:0] beat;
  reg stall_q;
  reg [WORD_W-1:0] data_q;
  reg last_word_q;
  wire beat_taken = m_frame_tvalid & m_frame_tready;
  wire head_ok = (shadow_reason[head_slot] == {REASON_W{1'b0}});
  wire [PADDED_W-1:0] head_padded = {
    {(PADDED_W - NUM_QUBITS) {1'b0}}, shadow_frame[head_slot] & {NUM_QUBITS{head_ok}}
  };
  reg [WORD_W-1:0] status_expect;

  always @(*) begin
    status_expect                              = {WORD_W{1'b0}};
    status_expect[STATUS_INDEX_LSB+:SEGIDX_W]  = shadow_index[head_slot];
    status_expect[STATUS_FLIP]                 = shadow_flip[head_slot] & head_ok;
    status_expect[STATUS_VALID]                = head_ok;
    status_expect[STATUS_LAST]                 = shadow_last[head_slot];
    status_expect[STATUS_WINB]                 = (shadow_type[head_slot] == WIN_B);
    status_expect[STATUS_REASON_LSB+:REASON_W] = shadow_reason[head_slot];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat    <= {BEAT_W{1'b0}};
      stall_q <= 1'b0;
    end else begin
      if (beat_taken) beat <= m_frame_tlast ? {BEAT_W{1'b0}} : beat + 1'b1;
      stall_q <= m_frame_tvalid & ~m_frame_tready;
    end
    data_q      <= m_frame_tdata;
    last_word_q <= m_frame_tlast;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      assert (!m_frame_tvalid);
    end else begin
      // AXI4-Stream hold
      if (stall_q) begin
        assert (m_frame_tvalid);
        assert (m_frame_tdata == data_q);
        assert (m_frame_tlast == last_word_q);
      end

      // exactly FRAME_BEATS data beats, then the status beat
      assert (beat <= FRAME_BEATS);
      if (m_frame_tvalid) begin
        assert (stored[head_slot]);
        assert (m_frame_tlast == (beat == FRAME_BEATS));
        if (beat == FRAME_BEATS)
          assert (m_frame_tdata == status_expect);
          else assert (m_frame_tdata == head_padded[beat*WORD_W+:WORD_W]);
      end
      assert (commit_valid == (beat_taken && m_frame_tlast));
    end
  end

  // ==========================================================================
  // Progress
  // ==========================================================================

  // With the output never stalled, a stored head commits within a fixed
  // number of cycles.
  reg [WAIT_W-1:0] head_wait;

  always @(posedge clk) begin
    if (!rst_n || !m_frame_tready || commit_valid || !stored[head_slot])
      head_wait <= {WAIT_W{1'b0}};
    else head_wait <= head_wait + 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) assert (head_wait <= COMMIT_BOUND);
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  reg [1:0] reordered;

  always @(posedge clk) begin
    if (!rst_n) reordered <= 2'd0;
    else if (|accepted && !stored[head_slot] && !res_valid[0] && reordered == 2'd0)
      reordered <= 2'd1;
    else if (commit_valid && reordered == 2'd1 && commit_invalid) reordered <= 2'd2;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (commit_valid && expect_seq == 16'd2 && reordered == 2'd2);
      cover (m_frame_tvalid && !m_frame_tready && m_frame_tlast);
    end
  end

endmodule
