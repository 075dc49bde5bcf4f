// ============================================================================
// cq_frame_out.v : frame delta and status words on m_frame
// ============================================================================

module cq_frame_out #(
    parameter integer D           = 17,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    // head slot
    input  wire             head_valid,
    input  wire [     15:0] head_seq,
    input  wire [     15:0] head_index,
    input  wire             head_type,
    input  wire             head_last,
    input  wire [D * D-1:0] head_frame,
    input  wire             head_flip,
    input  wire [      4:0] head_reason,
    output wire             head_commit,
    // commit
    output wire             commit_valid,
    output wire [     15:0] commit_seq,
    output wire             commit_invalid,
    // frame stream
    output wire             m_frame_tvalid,
    input  wire             m_frame_tready,
    output wire [     31:0] m_frame_tdata,
    output wire             m_frame_tlast
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer WORD_W    = 32;
  localparam integer PADDED_W  = FRAME_BEATS * WORD_W;
  localparam integer BEAT_W    = $clog2(FRAME_BEATS + 1);
  localparam integer BEAT_SPAN = (1 << BEAT_W) * WORD_W;
  // verilog_format: on

  // ==========================================================================
  // Words of the head segment
  // ==========================================================================

  wire                 head_ok;
  wire [ PADDED_W-1:0] frame_padded;
  reg  [   WORD_W-1:0] status_word;
  reg  [BEAT_SPAN-1:0] beat_words;
  reg  [   BEAT_W-1:0] fetch_beat_reg;
  wire                 fetch_status;
  wire [   WORD_W-1:0] fetch_word;

  assign head_ok = ~|head_reason;

  // invalid segments always leave with a zero delta and flip
  assign frame_padded = {{(PADDED_W - NUM_QUBITS) {1'b0}}, head_frame & {NUM_QUBITS{head_ok}}};

  always @(*) begin
    status_word                              = {WORD_W{1'b0}};
    status_word[STATUS_INDEX_LSB+:SEGIDX_W]  = head_index;
    status_word[STATUS_FLIP]                 = head_flip & head_ok;
    status_word[STATUS_VALID]                = head_ok;
    status_word[STATUS_LAST]                 = head_last;
    status_word[STATUS_WINB]                 = (head_type == WIN_B);
    status_word[STATUS_REASON_LSB+:REASON_W] = head_reason;
  end

  // every beat index selects a word, so the read never passes the end
  always @(*) begin
    beat_words                   = {BEAT_SPAN{1'b0}};
    beat_words[PADDED_W-1:0]     = frame_padded;
    beat_words[PADDED_W+:WORD_W] = status_word;
  end

  assign fetch_status = (fetch_beat_reg == FRAME_BEATS[BEAT_W-1:0]);
  assign fetch_word   = beat_words[fetch_beat_reg*WORD_W+:WORD_W];

  // ==========================================================================
  // Output register
  // ==========================================================================

  // The status beat is loaded ahead of its acceptance, but the head only
  // moves on at the commit, so fetching stops until then.
  reg               out_valid_reg;
  reg  [WORD_W-1:0] out_data_reg;
  reg               out_last_reg;
  reg               fetch_hold_reg;
  wire              out_free;
  wire              out_load;
  wire              commit;

  assign out_free = ~out_valid_reg | m_frame_tready;
  assign out_load = out_free & head_valid & ~fetch_hold_reg;
  assign commit   = out_valid_reg & m_frame_tready & out_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      out_last_reg   <= 1'b0;
      fetch_beat_reg <= {BEAT_W{1'b0}};
      fetch_hold_reg <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_reg <= 1'b1;
        out_last_reg  <= fetch_status;
      end else if (out_free) begin
        out_valid_reg <= 1'b0;
        out_last_reg  <= 1'b0;
      end

      if (out_load) begin
        fetch_beat_reg <= fetch_status ? {BEAT_W{1'b0}} : fetch_beat_reg + 1'b1;
      end

      if (out_load && fetch_status) begin
        fetch_hold_reg <= 1'b1;
      end else if (commit) begin
        fetch_hold_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      out_data_reg <= fetch_word;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign m_frame_tvalid = out_valid_reg & rst_n;
  assign m_frame_tdata  = out_data_reg;
  assign m_frame_tlast  = out_last_reg;

  assign head_commit    = commit;
  assign commit_valid   = commit;
  assign commit_seq     = head_seq;
  assign commit_invalid = commit & ~head_ok;

endmodule
