// ============================================================================
// cq_seq_frame.v : frame tracker, result join and logical queries
// ============================================================================

module cq_seq_frame #(
    parameter integer D = 17
) (
    input  wire        clk,
    input  wire        rst_n,
    // frames from the X-check decoder
    input  wire        s_frame_x_tvalid,
    output wire        s_frame_x_tready,
    input  wire [31:0] s_frame_x_tdata,
    input  wire        s_frame_x_tlast,
    // frames from the Z-check decoder
    input  wire        s_frame_z_tvalid,
    output wire        s_frame_z_tready,
    input  wire [31:0] s_frame_z_tdata,
    input  wire        s_frame_z_tlast,
    // raw logicals from the former
    input  wire        raw_valid,
    input  wire [15:0] raw_exp,
    input  wire        raw_logical,
    input  wire        raw_aborted,
    input  wire        raw_basis,
    input  wire        raw_timing,
    input  wire        raw_readout,
    input  wire [15:0] raw_rounds,
    output wire        result_joined,
    // experiment results
    output wire        m_result_tvalid,
    input  wire        m_result_tready,
    output wire [63:0] m_result_tdata,
    // logical conditions
    input  wire        lq_type,
    input  wire [15:0] lq_exp,
    input  wire [ 5:0] lq_segments,
    output wire        lq_known,
    output wire        lq_value,
    // frame snapshots
    input  wire        snap_type,
    input  wire [ 3:0] snap_word,
    output wire [31:0] snap_rdata,
    // counted events
    output wire        ev_result,
    output wire [ 1:0] ev_order,
    output wire [ 1:0] ev_invalid,
    output wire [ 1:0] ev_summary_drop
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_seq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer WORD_W         = 32;
  localparam integer WORD_COUNT_W   = $clog2(FRAME_WORDS + 1);
  localparam integer SEGS_W         = SEQ_NSEG_W + 1;
  localparam integer SUMMARY_CNT_W  = $clog2(SEQ_SUMMARIES + 1);
  localparam integer RAW_CNT_W      = $clog2(SEQ_RESULTS + 1);
  localparam integer RESULT_W       = 64;
  localparam integer SNAP_EXP_WORD  = SNAP_FRAME_WORDS;
  localparam integer SNAP_SPAN      = 16 * WORD_W;

  // stream index of each type
  localparam integer TYPE_Z         = 0;
  localparam integer TYPE_X         = 1;

  // summary entry
  localparam integer SUMMARY_W      = 3;
  localparam integer SUM_FLIP       = 0;
  localparam integer SUM_ORDER      = 1;
  localparam integer SUM_INVALID    = 2;

  // raw-logical entry
  localparam integer RAW_W          = SEQ_EXP_W + SEQ_ROUNDS_W + 5;
  localparam integer RAW_EXP_LSB    = 0;
  localparam integer RAW_ROUNDS_LSB = SEQ_EXP_W;
  localparam integer RAW_LOGICAL    = SEQ_EXP_W + SEQ_ROUNDS_W;
  localparam integer RAW_ABORTED    = RAW_LOGICAL + 1;
  localparam integer RAW_BASIS      = RAW_LOGICAL + 2;
  localparam integer RAW_TIMING     = RAW_LOGICAL + 3;
  localparam integer RAW_READOUT    = RAW_LOGICAL + 4;
  // verilog_format: on

  // ==========================================================================
  // Stream inputs by type
  // ==========================================================================

  wire [         1:0] frame_tvalid;
  wire [         1:0] frame_tready;
  wire [2*WORD_W-1:0] frame_tdata;
  wire [         1:0] frame_tlast;

  assign frame_tvalid     = {s_frame_x_tvalid, s_frame_z_tvalid};
  assign frame_tdata      = {s_frame_x_tdata, s_frame_z_tdata};
  assign frame_tlast      = {s_frame_x_tlast, s_frame_z_tlast};
  assign s_frame_z_tready = frame_tready[TYPE_Z];
  assign s_frame_x_tready = frame_tready[TYPE_X];

  // ==========================================================================
  // Join control
  // ==========================================================================

  reg                          join_reg;
  wire [                  1:0] summary_push;
  wire [                  1:0] summary_drop;
  wire [                  1:0] summary_ripe_next;
  wire [      2*SUMMARY_W-1:0] summary_head;

  // per-type state for the snapshot port and the logical query
  wire [       2*SEQ_DATA-1:0] snap_frame;
  wire [      2*SEQ_EXP_W-1:0] snap_exp;
  wire [                  1:0] snap_taken;
  wire [      2*SEQ_EXP_W-1:0] finished;
  wire [                  1:0] finished_any;
  wire [         2*SEGS_W-1:0] segments;
  wire [2*SEQ_PREFIX_SEGS-1:0] prefix;
  wire [         2*SEGS_W-1:0] done_segments;
  wire [2*SEQ_PREFIX_SEGS-1:0] done_prefix;
  wire [                  1:0] done_flip;
  wire [                  1:0] order_event;
  wire [                  1:0] invalid_event;

  // ==========================================================================
  // Frame streams
  // ==========================================================================

  genvar gt;
  genvar gw;
  genvar gi;
  generate
    for (gt = 0; gt < 2; gt = gt + 1) begin : g_type

      // ------------------------------------------------------------------------
      // Accepted beat
      // ------------------------------------------------------------------------
      reg  [SUMMARY_CNT_W-1:0] summary_count_reg;
      reg                      beat_valid_reg;
      reg                      beat_last_reg;
      reg  [       WORD_W-1:0] beat_data_reg;
      wire                     accept;

      assign frame_tready[gt] = rst_n & (summary_count_reg < SEQ_SUMMARIES[SUMMARY_CNT_W-1:0]);
      assign accept           = frame_tvalid[gt] & frame_tready[gt];

      always @(posedge clk) begin
        if (!rst_n) begin
          beat_valid_reg <= 1'b0;
        end else begin
          beat_valid_reg <= accept;
        end
      end

      always @(posedge clk) begin
        if (accept) begin
          beat_last_reg <= frame_tlast[gt];
          beat_data_reg <= frame_tdata[gt*WORD_W+:WORD_W];
        end
      end

      // ------------------------------------------------------------------------
      // Segment and experiment state
      // ------------------------------------------------------------------------
      reg  [   WORD_COUNT_W-1:0] word_count_reg;
      reg                        extra_reg;
      reg                        fresh_reg;
      reg  [       SEQ_DATA-1:0] frame_reg;
      reg  [   SEQ_SEGIDX_W-1:0] expected_reg;
      reg                        flip_reg;
      reg                        order_reg;
      reg                        invalid_reg;
      reg  [         SEGS_W-1:0] segments_reg;
      reg  [SEQ_PREFIX_SEGS-1:0] prefix_reg;
      reg  [      SEQ_EXP_W-1:0] finished_reg;
      reg                        finished_any_reg;
      reg  [         SEGS_W-1:0] done_segments_reg;
      reg  [SEQ_PREFIX_SEGS-1:0] done_prefix_reg;
      reg                        done_flip_reg;
      reg  [       SEQ_DATA-1:0] snap_frame_reg;
      reg  [      SEQ_EXP_W-1:0] snap_exp_reg;
      reg                        snap_taken_reg;

      wire                       data_beat;
      wire                       status_beat;
      wire                       word_in_frame;
      wire [   SEQ_SEGIDX_W-1:0] index;
      wire                       flip;
      wire                       valid;
      wire                       last;
      wire                       out_of_order;
      wire                       flip_next;
      wire                       order_next;
      wire                       invalid_next;
      wire                       prefix_open;
      wire [         SEGS_W-1:0] segments_next;
      reg  [SEQ_PREFIX_SEGS-1:0] prefix_next;
      wire [       SEQ_DATA-1:0] frame_base;
      wire [       SEQ_DATA-1:0] frame_update;

      assign data_beat     = beat_valid_reg & ~beat_last_reg;
      assign status_beat   = beat_valid_reg & beat_last_reg;
      assign word_in_frame = (word_count_reg < FRAME_WORDS[WORD_COUNT_W-1:0]);

      assign index         = beat_data_reg[FST_INDEX_LSB+:SEQ_SEGIDX_W];
      assign flip          = beat_data_reg[FST_FLIP];
      assign valid         = beat_data_reg[FST_VALID];
      assign last          = beat_data_reg[FST_LAST];

      assign out_of_order  = (index != expected_reg) | extra_reg;
      assign flip_next     = flip_reg ^ flip;
      assign order_next    = order_reg | out_of_order;
      assign invalid_next  = invalid_reg | ~valid;
      assign prefix_open   = (segments_reg < SEQ_PREFIX_SEGS[SEGS_W-1:0]);
      assign segments_next = segments_reg + {{(SEGS_W - 1) {1'b0}}, prefix_open};

      always @(*) begin
        prefix_next = prefix_reg;
        if (prefix_open) begin
          prefix_next[segments_reg[SEQ_NSEG_W-1:0]] = flip_next;
        end
      end

      // the first word of an experiment starts from a clear frame
      assign frame_base = frame_reg & {SEQ_DATA{~fresh_reg}};

      // the last word holds only the qubits left after the full words
      for (gw = 0; gw < FRAME_WORDS; gw = gw + 1) begin : g_word
        localparam integer LSB = gw * WORD_W;
        localparam integer BITS = (SEQ_DATA - LSB < WORD_W) ? SEQ_DATA - LSB : WORD_W;

        assign frame_update[LSB+:BITS] = frame_base[LSB+:BITS]
            ^ (beat_data_reg[BITS-1:0] & {BITS{word_count_reg == gw}});
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          word_count_reg    <= {WORD_COUNT_W{1'b0}};
          extra_reg         <= 1'b0;
          fresh_reg         <= 1'b1;
          expected_reg      <= {SEQ_SEGIDX_W{1'b0}};
          flip_reg          <= 1'b0;
          order_reg         <= 1'b0;
          invalid_reg       <= 1'b0;
          segments_reg      <= {SEGS_W{1'b0}};
          finished_reg      <= {SEQ_EXP_W{1'b0}};
          finished_any_reg  <= 1'b0;
          done_segments_reg <= {SEGS_W{1'b0}};
          done_flip_reg     <= 1'b0;
          snap_exp_reg      <= {SEQ_EXP_W{1'b0}};
          snap_taken_reg    <= 1'b0;
        end else if (data_beat) begin
          if (word_in_frame) begin
            word_count_reg <= word_count_reg + 1'b1;
            fresh_reg      <= 1'b0;
          end else begin
            extra_reg <= 1'b1;
          end
        end else if (status_beat) begin
          word_count_reg <= {WORD_COUNT_W{1'b0}};
          extra_reg      <= 1'b0;
          if (last) begin
            fresh_reg         <= 1'b1;
            expected_reg      <= {SEQ_SEGIDX_W{1'b0}};
            flip_reg          <= 1'b0;
            order_reg         <= 1'b0;
            invalid_reg       <= 1'b0;
            segments_reg      <= {SEGS_W{1'b0}};
            finished_reg      <= finished_reg + 1'b1;
            finished_any_reg  <= 1'b1;
            done_segments_reg <= segments_next;
            done_flip_reg     <= flip_next;
            snap_exp_reg      <= finished_reg;
            snap_taken_reg    <= 1'b1;
          end else begin
            expected_reg <= index + 1'b1;
            flip_reg     <= flip_next;
            order_reg    <= order_next;
            invalid_reg  <= invalid_next;
            segments_reg <= segments_next;
          end
        end
      end

      always @(posedge clk) begin
        if (data_beat && word_in_frame) begin
          frame_reg <= frame_update;
        end

        if (status_beat) begin
          prefix_reg <= prefix_next;
        end

        if (status_beat && last) begin
          done_prefix_reg <= prefix_next;
          snap_frame_reg  <= frame_base;
        end
      end

      // ------------------------------------------------------------------------
      // Summary queue
      // ------------------------------------------------------------------------
      // The ready looks at the count before the push of the previous status
      // beat, so a decoder that ends more experiments than were started can
      // push into a full queue. That summary is dropped and counted.
      reg  [    SUMMARY_W-1:0] summary_reg        [0:SEQ_SUMMARIES-1];
      wire [    SUMMARY_W-1:0] summary_new;
      wire [SUMMARY_CNT_W-1:0] summary_count_next;
      wire                     summary_kept;

      assign summary_push[gt] = status_beat & last;
      assign summary_drop[gt] = summary_push[gt] & ~join_reg
          & (summary_count_reg == SEQ_SUMMARIES[SUMMARY_CNT_W-1:0]);
      assign summary_kept = summary_push[gt] & ~summary_drop[gt];
      assign summary_new = {invalid_next, order_next, flip_next};

      assign summary_count_next = summary_count_reg
          + {{(SUMMARY_CNT_W - 1) {1'b0}}, summary_kept}
          - {{(SUMMARY_CNT_W - 1) {1'b0}}, join_reg};

      // ripe next cycle: held then and not pushed in this cycle
      assign summary_ripe_next[gt] = (summary_count_next
          > {{(SUMMARY_CNT_W - 1) {1'b0}}, summary_kept});

      always @(posedge clk) begin
        if (!rst_n) begin
          summary_count_reg <= {SUMMARY_CNT_W{1'b0}};
        end else begin
          summary_count_reg <= summary_count_next;
        end
      end

      for (gi = 0; gi < SEQ_SUMMARIES; gi = gi + 1) begin : g_summary
        always @(posedge clk) begin
          if (join_reg) begin
            if (summary_push[gt] && summary_count_reg == gi + 1) begin
              summary_reg[gi] <= summary_new;
            end else if (gi + 1 < SEQ_SUMMARIES) begin
              summary_reg[gi] <= summary_reg[(gi+1)%SEQ_SUMMARIES];
            end
          end else if (summary_push[gt] && summary_count_reg == gi) begin
            summary_reg[gi] <= summary_new;
          end
        end
      end


      // ------------------------------------------------------------------------
      // Exports
      // ------------------------------------------------------------------------
      assign summary_head[gt*SUMMARY_W+:SUMMARY_W]            = summary_reg[0];
      assign snap_frame[gt*SEQ_DATA+:SEQ_DATA]                = snap_frame_reg;
      assign snap_exp[gt*SEQ_EXP_W+:SEQ_EXP_W]                = snap_exp_reg;
      assign snap_taken[gt]                                   = snap_taken_reg;
      assign finished[gt*SEQ_EXP_W+:SEQ_EXP_W]                = finished_reg;
      assign finished_any[gt]                                 = finished_any_reg;
      assign segments[gt*SEGS_W+:SEGS_W]                      = segments_reg;
      assign prefix[gt*SEQ_PREFIX_SEGS+:SEQ_PREFIX_SEGS]      = prefix_reg;
      assign done_segments[gt*SEGS_W+:SEGS_W]                 = done_segments_reg;
      assign done_prefix[gt*SEQ_PREFIX_SEGS+:SEQ_PREFIX_SEGS] = done_prefix_reg;
      assign done_flip[gt]                                    = done_flip_reg;
      assign order_event[gt]                                  = status_beat & out_of_order;
      assign invalid_event[gt]                                = status_beat & ~valid;
    end
  endgenerate

  // ==========================================================================
  // Raw-logical queue
  // ==========================================================================

  reg  [    RAW_W-1:0] raw_reg        [0:SEQ_RESULTS-1];
  reg  [RAW_CNT_W-1:0] raw_count_reg;
  wire [    RAW_W-1:0] raw_new;
  wire [RAW_CNT_W-1:0] raw_count_next;
  wire                 raw_ripe_next;

  assign raw_new = {
    raw_readout, raw_timing, raw_basis, raw_aborted, raw_logical, raw_rounds, raw_exp
  };

  assign raw_count_next = raw_count_reg + {{(RAW_CNT_W - 1) {1'b0}}, raw_valid}
      - {{(RAW_CNT_W - 1) {1'b0}}, join_reg};
  assign raw_ripe_next = (raw_count_next > {{(RAW_CNT_W - 1) {1'b0}}, raw_valid});

  always @(posedge clk) begin
    if (!rst_n) begin
      raw_count_reg <= {RAW_CNT_W{1'b0}};
    end else begin
      raw_count_reg <= raw_count_next;
    end
  end

  generate
    for (gi = 0; gi < SEQ_RESULTS; gi = gi + 1) begin : g_raw
      always @(posedge clk) begin
        if (join_reg) begin
          if (raw_valid && raw_count_reg == gi + 1) begin
            raw_reg[gi] <= raw_new;
          end else if (gi + 1 < SEQ_RESULTS) begin
            raw_reg[gi] <= raw_reg[(gi+1)%SEQ_RESULTS];
          end
        end else if (raw_valid && raw_count_reg == gi) begin
          raw_reg[gi] <= raw_new;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Join
  // ==========================================================================

  reg  [RAW_CNT_W-1:0] result_count_reg;
  reg  [ RESULT_W-1:0] result_reg        [0:SEQ_RESULTS-1];
  reg                  ev_result_reg;
  wire [RAW_CNT_W-1:0] result_count_next;
  wire                 result_pop;
  wire                 join_next;
  wire [    RAW_W-1:0] raw_head;
  wire [SUMMARY_W-1:0] summary_z;
  wire [SUMMARY_W-1:0] summary_x;
  reg  [ RESULT_W-1:0] result_new;

  assign result_pop = m_result_tvalid & m_result_tready;
  assign result_count_next = result_count_reg + {{(RAW_CNT_W - 1) {1'b0}}, join_reg}
      - {{(RAW_CNT_W - 1) {1'b0}}, result_pop};

  // Every condition of the join cycle is known one cycle ahead, so the join
  // is decided into a register.
  assign join_next = raw_ripe_next & summary_ripe_next[TYPE_Z] & summary_ripe_next[TYPE_X]
      & (result_count_next < SEQ_RESULTS[RAW_CNT_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      join_reg         <= 1'b0;
      result_count_reg <= {RAW_CNT_W{1'b0}};
      ev_result_reg    <= 1'b0;
    end else begin
      join_reg         <= join_next;
      result_count_reg <= result_count_next;
      ev_result_reg    <= result_pop;
    end
  end

  assign raw_head  = raw_reg[0];
  assign summary_z = summary_head[TYPE_Z*SUMMARY_W+:SUMMARY_W];
  assign summary_x = summary_head[TYPE_X*SUMMARY_W+:SUMMARY_W];

  always @(*) begin
    result_new = {RESULT_W{1'b0}};
    result_new[RES_EXP_LSB+:SEQ_EXP_W] = raw_head[RAW_EXP_LSB+:SEQ_EXP_W];
    result_new[RES_CORRECTED]               = raw_head[RAW_LOGICAL]
        ^ (raw_head[RAW_BASIS] ? summary_x[SUM_FLIP] : summary_z[SUM_FLIP]);
    result_new[RES_RAW] = raw_head[RAW_LOGICAL];
    result_new[RES_VALID]                   = ~(summary_z[SUM_ORDER] | summary_x[SUM_ORDER]
        | summary_z[SUM_INVALID] | summary_x[SUM_INVALID]);
    result_new[RES_ABORTED] = raw_head[RAW_ABORTED];
    result_new[RES_BASIS] = raw_head[RAW_BASIS];
    result_new[RES_TIMING] = raw_head[RAW_TIMING];
    result_new[RES_READOUT] = raw_head[RAW_READOUT];
    result_new[RES_ORDER_Z] = summary_z[SUM_ORDER];
    result_new[RES_ORDER_X] = summary_x[SUM_ORDER];
    result_new[RES_INVALID_Z] = summary_z[SUM_INVALID];
    result_new[RES_INVALID_X] = summary_x[SUM_INVALID];
    result_new[RES_FLIP_Z] = summary_z[SUM_FLIP];
    result_new[RES_FLIP_X] = summary_x[SUM_FLIP];
    result_new[RES_ROUNDS_LSB+:SEQ_ROUNDS_W] = raw_head[RAW_ROUNDS_LSB+:SEQ_ROUNDS_W];
  end

  // ==========================================================================
  // Result FIFO
  // ==========================================================================

  generate
    for (gi = 0; gi < SEQ_RESULTS; gi = gi + 1) begin : g_result
      always @(posedge clk) begin
        if (result_pop) begin
          if (join_reg && result_count_reg == gi + 1) begin
            result_reg[gi] <= result_new;
          end else if (gi + 1 < SEQ_RESULTS) begin
            result_reg[gi] <= result_reg[(gi+1)%SEQ_RESULTS];
          end
        end else if (join_reg && result_count_reg == gi) begin
          result_reg[gi] <= result_new;
        end
      end
    end
  endgenerate

  assign m_result_tvalid = rst_n & (result_count_reg != {RAW_CNT_W{1'b0}});
  assign m_result_tdata  = result_reg[0];
  assign result_joined   = join_reg;
  assign ev_result       = ev_result_reg;

  // ==========================================================================
  // Logical query
  // ==========================================================================

  reg                        lq_known_reg;
  reg                        lq_value_reg;
  wire [      SEQ_EXP_W-1:0] lq_finished;
  wire [         SEGS_W-1:0] lq_count;
  wire [SEQ_PREFIX_SEGS-1:0] lq_prefix;
  wire [         SEGS_W-1:0] lq_done_count;
  wire [SEQ_PREFIX_SEGS-1:0] lq_done_prefix;
  wire                       lq_whole;
  wire                       lq_current;
  wire                       lq_previous;
  wire [     SEQ_NSEG_W-1:0] lq_last_segment;
  wire                       lq_known_next;
  wire                       lq_value_next;

  assign lq_finished = finished[lq_type*SEQ_EXP_W+:SEQ_EXP_W];
  assign lq_count = segments[lq_type*SEGS_W+:SEGS_W];
  assign lq_prefix = prefix[lq_type*SEQ_PREFIX_SEGS+:SEQ_PREFIX_SEGS];
  assign lq_done_count = done_segments[lq_type*SEGS_W+:SEGS_W];
  assign lq_done_prefix = done_prefix[lq_type*SEQ_PREFIX_SEGS+:SEQ_PREFIX_SEGS];

  assign lq_whole = (lq_segments == {SEQ_NSEG_W{1'b0}});
  assign lq_current = (lq_finished == lq_exp);
  assign lq_previous = finished_any[lq_type] & (lq_finished == lq_exp + 1'b1);
  assign lq_last_segment = lq_segments - 1'b1;

  assign lq_known_next = lq_previous | (~lq_whole & lq_current & (lq_count >= {1'b0, lq_segments}));

  assign lq_value_next = lq_current ? lq_prefix[lq_last_segment]
      : (~lq_whole & (lq_done_count >= {1'b0, lq_segments})) ? lq_done_prefix[lq_last_segment]
      : done_flip[lq_type];

  always @(posedge clk) begin
    if (!rst_n) begin
      lq_known_reg <= 1'b0;
      lq_value_reg <= 1'b0;
    end else begin
      lq_known_reg <= lq_known_next;
      lq_value_reg <= lq_known_next & lq_value_next;
    end
  end

  assign lq_known = lq_known_reg;
  assign lq_value = lq_value_reg;

  // ==========================================================================
  // Snapshot read port
  // ==========================================================================

  // Every word address selects a word, so the read never passes the end.
  // The snapshot frame is not reset and reads zero until the first copy.
  reg  [SNAP_SPAN-1:0] snap_words;
  wire [ SEQ_DATA-1:0] snap_read;

  assign snap_read = snap_frame[snap_type*SEQ_DATA+:SEQ_DATA] & {SEQ_DATA{snap_taken[snap_type]}};

  always @(*) begin
    snap_words                                  = {SNAP_SPAN{1'b0}};
    snap_words[SEQ_DATA-1:0]                    = snap_read;
    snap_words[SNAP_EXP_WORD*WORD_W+:SEQ_EXP_W] = snap_exp[snap_type*SEQ_EXP_W+:SEQ_EXP_W];
    snap_words[SNAP_EXP_WORD*WORD_W+SEQ_EXP_W]  = snap_taken[snap_type];
  end

  assign snap_rdata = snap_words[snap_word*WORD_W+:WORD_W];

  // ==========================================================================
  // Counted events
  // ==========================================================================

  reg [1:0] ev_order_reg;
  reg [1:0] ev_invalid_reg;
  reg [1:0] ev_summary_drop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_order_reg        <= 2'b00;
      ev_invalid_reg      <= 2'b00;
      ev_summary_drop_reg <= 2'b00;
    end else begin
      ev_order_reg        <= order_event;
      ev_invalid_reg      <= invalid_event;
      ev_summary_drop_reg <= summary_drop;
    end
  end

  assign ev_order        = ev_order_reg;
  assign ev_invalid      = ev_invalid_reg;
  assign ev_summary_drop = ev_summary_drop_reg;

endmodule
