// ============================================================================
// cq_formal_frame.sv : result order and summary queue proof harness
// ============================================================================

// Raw logicals carry their experiment numbers in order, counted modulo 8.
// At most four experiments are started and not joined and at most four
// results wait, so the eight experiments in flight have distinct numbers.
// Each stream ends an experiment only after the core started it. Only the last segment of the watched experiment
// carries a flip, so a result joined with the summary of another
// experiment shows a wrong flip.
module cq_formal_frame #(
    parameter integer D = 3
) (
    clk,
    rst_n,
    watch,
    start,
    s_frame_x_tvalid,
    s_frame_x_tdata,
    s_frame_x_tlast,
    s_frame_z_tvalid,
    s_frame_z_tdata,
    s_frame_z_tlast,
    raw_valid,
    raw_logical,
    raw_aborted,
    raw_basis,
    raw_timing,
    raw_readout,
    raw_rounds,
    m_result_tready,
    lq_type,
    lq_exp,
    lq_segments,
    snap_type,
    snap_word
);

  `include "cq_seq_defs.vh"

  // verilog_format: off
  localparam integer MAX_OPEN = 4;
  localparam integer NUM_W    = 3;
  // verilog_format: on

  // verilog_format: off
  input                    clk;
  input                    rst_n;
  input  [NUM_W-1:0]       watch;
  input                    start;
  input                    s_frame_x_tvalid;
  input  [31:0]            s_frame_x_tdata;
  input                    s_frame_x_tlast;
  input                    s_frame_z_tvalid;
  input  [31:0]            s_frame_z_tdata;
  input                    s_frame_z_tlast;
  input                    raw_valid;
  input                    raw_logical;
  input                    raw_aborted;
  input                    raw_basis;
  input                    raw_timing;
  input                    raw_readout;
  input  [SEQ_ROUNDS_W-1:0] raw_rounds;
  input                    m_result_tready;
  input                    lq_type;
  input  [SEQ_EXP_W-1:0]   lq_exp;
  input  [5:0]             lq_segments;
  input                    snap_type;
  input  [3:0]             snap_word;
  // verilog_format: on

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  reg  [    NUM_W-1:0] raw_number;

  wire                 s_frame_x_tready;
  wire                 s_frame_z_tready;
  wire                 result_joined;
  wire                 m_result_tvalid;
  wire [         63:0] m_result_tdata;
  wire                 lq_known;
  wire                 lq_value;
  wire [         31:0] snap_rdata;
  wire                 ev_result;
  wire [          1:0] ev_order;
  wire [          1:0] ev_invalid;
  wire [          1:0] ev_summary_drop;

  cq_seq_frame #(
      .D(D)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_frame_x_tvalid(s_frame_x_tvalid),
      .s_frame_x_tready(s_frame_x_tready),
      .s_frame_x_tdata (s_frame_x_tdata),
      .s_frame_x_tlast (s_frame_x_tlast),
      .s_frame_z_tvalid(s_frame_z_tvalid),
      .s_frame_z_tready(s_frame_z_tready),
      .s_frame_z_tdata (s_frame_z_tdata),
      .s_frame_z_tlast (s_frame_z_tlast),
      .raw_valid       (raw_valid),
      .raw_exp         ({{(SEQ_EXP_W - NUM_W) {1'b0}}, raw_number}),
      .raw_logical     (raw_logical),
      .raw_aborted     (raw_aborted),
      .raw_basis       (raw_basis),
      .raw_timing      (raw_timing),
      .raw_readout     (raw_readout),
      .raw_rounds      (raw_rounds),
      .result_joined   (result_joined),
      .m_result_tvalid (m_result_tvalid),
      .m_result_tready (m_result_tready),
      .m_result_tdata  (m_result_tdata),
      .lq_type         (lq_type),
      .lq_exp          (lq_exp),
      .lq_segments     (lq_segments),
      .lq_known        (lq_known),
      .lq_value        (lq_value),
      .snap_type       (snap_type),
      .snap_word       (snap_word),
      .snap_rdata      (snap_rdata),
      .ev_result       (ev_result),
      .ev_order        (ev_order),
      .ev_invalid      (ev_invalid),
      .ev_summary_drop (ev_summary_drop)
  );

  // ==========================================================================
  // Reset at the start
  // ==========================================================================

  reg             started = 1'b0;
  reg [NUM_W-1:0] watch_q;

  always @(posedge clk) begin
    started <= 1'b1;
    watch_q <= watch;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    else assume (watch == watch_q);
  end

  // ==========================================================================
  // Experiments started, ended and joined
  // ==========================================================================

  reg  [    NUM_W-1:0] begun;
  reg  [    NUM_W-1:0] ended_x;
  reg  [    NUM_W-1:0] ended_z;
  reg  [    NUM_W-1:0] joined;
  reg  [    NUM_W-1:0] expect_exp;

  wire                 beat_x = s_frame_x_tvalid & s_frame_x_tready;
  wire                 beat_z = s_frame_z_tvalid & s_frame_z_tready;
  wire                 status_x = beat_x & s_frame_x_tlast;
  wire                 status_z = beat_z & s_frame_z_tlast;
  wire                 end_x = status_x & s_frame_x_tdata[FST_LAST];
  wire                 end_z = status_z & s_frame_z_tdata[FST_LAST];
  wire                 result_taken = m_result_tvalid & m_result_tready;
  wire [    NUM_W-1:0] open_count = begun - joined;

  always @(posedge clk) begin
    if (!rst_n) begin
      begun      <= {NUM_W{1'b0}};
      ended_x    <= {NUM_W{1'b0}};
      ended_z    <= {NUM_W{1'b0}};
      joined     <= {NUM_W{1'b0}};
      raw_number <= {NUM_W{1'b0}};
      expect_exp <= {NUM_W{1'b0}};
    end else begin
      if (start) begin
        begun <= begun + 1'b1;
      end
      if (end_x) ended_x <= ended_x + 1'b1;
      if (end_z) ended_z <= ended_z + 1'b1;
      if (result_joined) joined <= joined + 1'b1;
      if (raw_valid) raw_number <= raw_number + 1'b1;
      if (result_taken) expect_exp <= expect_exp + 1'b1;
    end
  end

  // ==========================================================================
  // Core, former and decoder rules
  // ==========================================================================

  always @(*) begin
    if (!rst_n) assume (!start && !raw_valid);

    // at most four experiments started and not joined
    if (start) assume (open_count < MAX_OPEN);

    // a raw logical and a last segment only for a started experiment
    if (raw_valid) assume (raw_number != begun);
    if (s_frame_x_tvalid && s_frame_x_tlast && s_frame_x_tdata[FST_LAST]) assume (ended_x != begun);
    if (s_frame_z_tvalid && s_frame_z_tlast && s_frame_z_tdata[FST_LAST]) assume (ended_z != begun);

    // only the last segment of the watched experiment flips
    if (s_frame_x_tvalid && s_frame_x_tlast)
      assume (s_frame_x_tdata[FST_FLIP] == (s_frame_x_tdata[FST_LAST] && ended_x == watch));
    if (s_frame_z_tvalid && s_frame_z_tlast)
      assume (s_frame_z_tdata[FST_FLIP] == (s_frame_z_tdata[FST_LAST] && ended_z == watch));
  end

  // ==========================================================================
  // Queue bounds
  // ==========================================================================
  // Summaries are pushed in the cycle after their last status beat, and
  // every one is held until its join.

  reg  [    NUM_W-1:0] pushed_x;
  reg  [    NUM_W-1:0] pushed_z;

  wire [    NUM_W-1:0] summaries_x = pushed_x - joined;
  wire [    NUM_W-1:0] summaries_z = pushed_z - joined;
  wire [    NUM_W-1:0] raws = raw_number - joined;
  wire [    NUM_W-1:0] results_held = joined - expect_exp;
  wire [    NUM_W-1:0] lead_x = begun - pushed_x;
  wire [    NUM_W-1:0] lead_z = begun - pushed_z;
  wire [    NUM_W-1:0] lead_raw = begun - raw_number;

  always @(posedge clk) begin
    if (!rst_n) begin
      pushed_x <= {NUM_W{1'b0}};
      pushed_z <= {NUM_W{1'b0}};
    end else begin
      pushed_x <= ended_x;
      pushed_z <= ended_z;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (summaries_x <= SEQ_SUMMARIES && summaries_z <= SEQ_SUMMARIES);
      assert (raws <= SEQ_RESULTS);
      assert (results_held <= SEQ_RESULTS);
      assert (lead_x <= MAX_OPEN && lead_z <= MAX_OPEN);
      assert (lead_raw <= MAX_OPEN && open_count <= MAX_OPEN);
      assert (ev_summary_drop == 2'b00);
    end
  end

  // ==========================================================================
  // Result order
  // ==========================================================================

  reg                  stall_q;
  reg  [         63:0] data_q;
  wire [SEQ_EXP_W-1:0] result_exp = m_result_tdata[RES_EXP_LSB+:SEQ_EXP_W];

  always @(posedge clk) begin
    if (!rst_n) stall_q <= 1'b0;
    else stall_q <= m_result_tvalid & ~m_result_tready;
    data_q <= m_result_tdata;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (stall_q) assert (m_result_tvalid && m_result_tdata == data_q);

      // joined in experiment order, each once, after both streams ended it
      if (result_joined) begin
        assert (joined != raw_number);
        assert (joined != pushed_x && joined != pushed_z);
      end
      assert (m_result_tvalid == (results_held != {NUM_W{1'b0}}));

      // results leave in experiment order with their own summaries
      if (m_result_tvalid) begin
        assert (result_exp == {{(SEQ_EXP_W - NUM_W) {1'b0}}, expect_exp});
        assert (m_result_tdata[RES_FLIP_X] == (expect_exp == watch));
        assert (m_result_tdata[RES_FLIP_Z] == (expect_exp == watch));
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cover (result_taken && expect_exp == watch && watch == 3'd2);
      cover (summaries_x == SEQ_SUMMARIES && summaries_z == 0 && raws != 0);
      cover (results_held == SEQ_RESULTS && !m_result_tready);
    end
  end

endmodule
