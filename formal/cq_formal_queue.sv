// ============================================================================
// cq_formal_queue.sv : timed queue release proof harness
// ============================================================================

module cq_formal_queue #(
    parameter integer        D           = 3,
    parameter integer        QUEUE_DEPTH = 4,
    parameter integer        TIMING      = 0,
    parameter         [47:0] TIME_RESET  = 48'hFFFF_FFFF_FFFA
) (
    clk,
    rst_n,
    push_valid,
    push_time,
    push_body,
    push_cond,
    flush,
    m_cmd_tready,
    rd_valid,
    rd_value,
    rd_rtag,
    obs_head_valid,
    obs_head_time,
    obs_head_due,
    obs_now_plus1,
    obs_now_plus2,
    obs_out_fresh,
    obs_dropped
);

  `include "cq_seq_defs.vh"

  // verilog_format: off
  localparam integer ID_W      = 3;
  localparam integer IDS       = 1 << ID_W;
  localparam integer ID_LSB    = CMD_TAG_LSB;
  localparam integer COUNT_W   = $clog2(QUEUE_DEPTH) + 1;
  // verilog_format: on

  // verilog_format: off
  input                    clk;
  input                    rst_n;
  input                    push_valid;
  input [SEQ_TIME_W-1:0]   push_time;
  input [CMD_BODY_W-1:0]   push_body;
  input [COND_W-1:0]       push_cond;
  input                    flush;
  input                    m_cmd_tready;
  input                    rd_valid;
  input                    rd_value;
  input [SEQ_RTAG_W-1:0]   rd_rtag;
  input                    obs_head_valid;
  input [SEQ_TIME_W-1:0]   obs_head_time;
  input                    obs_head_due;
  input [SEQ_TIME_W-1:0]   obs_now_plus1;
  input [SEQ_TIME_W-1:0]   obs_now_plus2;
  input                    obs_out_fresh;
  input                    obs_dropped;
  // verilog_format: on

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  wire [SEQ_TIME_W-1:0] now;
  wire [           6:0] count;
  wire                  m_cmd_tvalid;
  wire [     CMD_W-1:0] m_cmd_tdata;
  wire [ SEQ_QID_W-1:0] rd_qid;
  wire                  trig_valid;
  wire [ SEQ_TAG_W-1:0] trig_tag;
  wire                  trig_late;
  wire                  ev_cmd;
  wire                  ev_late;
  wire                  ev_feedback_late;
  wire                  ev_cond_false;

  cq_seq_timed_queue #(
      .D          (D),
      .TIME_RESET (TIME_RESET),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now),
      .push_valid      (push_valid),
      .push_time       (push_time),
      .push_body       (push_body),
      .push_cond       (push_cond),
      .flush           (flush),
      .count           (count),
      .m_cmd_tvalid    (m_cmd_tvalid),
      .m_cmd_tready    (m_cmd_tready),
      .m_cmd_tdata     (m_cmd_tdata),
      .rd_qid          (rd_qid),
      .rd_valid        (rd_valid),
      .rd_value        (rd_value),
      .rd_rtag         (rd_rtag),
      .trig_valid      (trig_valid),
      .trig_tag        (trig_tag),
      .trig_late       (trig_late),
      .ev_cmd          (ev_cmd),
      .ev_late         (ev_late),
      .ev_feedback_late(ev_feedback_late),
      .ev_cond_false   (ev_cond_false)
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
  // Shadow of the queue
  // ==========================================================================
  // Every push carries its number in the tag field, so each release names
  // the command it presents. Numbers run modulo IDS, which is more than the
  // commands that can be held. The obs_* inputs are tied to registers of
  // the queue by the script.

  reg  [     ID_W-1:0] push_id;
  reg  [     ID_W-1:0] next_id;
  reg                  shown_waiting;
  reg  [      IDS-1:0] shadow_cond;

  wire                 accept = m_cmd_tvalid & m_cmd_tready;
  wire                 drop = ev_feedback_late | ev_cond_false;
  wire                 released = m_cmd_tvalid & ~shown_waiting;
  wire [     ID_W-1:0] held = push_id - next_id;
  wire [     ID_W-1:0] shown_id = m_cmd_tdata[ID_LSB+:ID_W];
  wire                 leaving = released | drop;
  wire [     ID_W-1:0] queued = held - leaving;

  always @(posedge clk) begin
    if (!rst_n) begin
      push_id       <= {ID_W{1'b0}};
      next_id       <= {ID_W{1'b0}};
      shown_waiting <= 1'b0;
    end else begin
      if (released) shown_waiting <= ~m_cmd_tready;
      else if (accept) shown_waiting <= 1'b0;
      if (flush) begin
        next_id <= push_id;
      end else begin
        if (released || drop) next_id <= next_id + 1'b1;
        if (push_valid) push_id <= push_id + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push_valid && !flush) begin
      shadow_cond[push_id] <= push_cond[COND_W-1];
    end
  end

  // ==========================================================================
  // Core side rules
  // ==========================================================================
  // The core pushes only below the queue depth and numbers its pushes.

  always @(*) begin
    if (!rst_n) assume (!push_valid && !flush);
    if (push_valid) begin
      assume (count < QUEUE_DEPTH);
      assume (push_body[ID_LSB-CMD_STAMP_W+:ID_W] == push_id);
    end
  end

  // ==========================================================================
  // Release order
  // ==========================================================================

  generate
    if (!TIMING) begin : g_order
      always @(posedge clk) begin
        if (rst_n) begin
          // each command once, in push order, from a queue that holds it
          if (released || drop) assert (held != {ID_W{1'b0}});
          if (released) assert (shown_id == next_id);
          assert (!(released && drop));
          if (drop) assert (shadow_cond[next_id]);

          // Every command still queued waits in the head slot or behind it. A
          // flush hides the release or drop of a command taken just before it.
          if (!flush && queued != {ID_W{1'b0}}) assert (obs_head_valid);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Release time
  // ==========================================================================
  // The head is decided a cycle before it goes out or is dropped, and its
  // timestamp is read from the head slot then. The entry word holds the
  // timestamp with the body, so it is the timestamp of the command that the
  // order proof names. The time base and the due flag of the head are
  // stated first, so that the step of the induction needs no history.

  reg  [SEQ_TIME_W-1:0] taken_time;
  wire [SEQ_TIME_W-1:0] taken_lag = now - taken_time;
  wire [SEQ_TIME_W-1:0] due_lag = now + 1'b1 - obs_head_time;

  always @(posedge clk) taken_time <= obs_head_time;

  generate
    if (TIMING) begin : g_time
      always @(posedge clk) begin
        if (rst_n) begin
          assert (obs_now_plus1 == now + 1'b1);
          assert (obs_now_plus2 == now + 2'd2);
          if (obs_head_due) assert (!due_lag[SEQ_TIME_W-1]);

          // never before the timestamp, by the modular rule
          if (obs_out_fresh || obs_dropped) assert (!taken_lag[SEQ_TIME_W-1]);
          if (obs_out_fresh) assert (m_cmd_tdata[CMD_STAMP_W-1:0] == taken_time[CMD_STAMP_W-1:0]);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Handshake and flush
  // ==========================================================================

  reg             stall_q;
  reg [CMD_W-1:0] data_q;
  reg             flush_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      stall_q <= 1'b0;
      flush_q <= 1'b0;
    end else begin
      stall_q <= m_cmd_tvalid & ~m_cmd_tready;
      flush_q <= flush;
    end
    data_q <= m_cmd_tdata;
  end

  generate
    if (!TIMING) begin : g_flush
      always @(posedge clk) begin
        if (!rst_n) begin
          assert (!m_cmd_tvalid);
        end else begin
          if (stall_q) begin
            assert (m_cmd_tvalid);
            assert (m_cmd_tdata == data_q);
          end

          // a flush keeps only the command presented before it
          if (flush) begin
            assert (m_cmd_tvalid == shown_waiting);
            assert (!drop);
          end
          if (flush_q) assert (count == shown_waiting);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  generate
    if (!TIMING) begin : g_count
      always @(posedge clk) begin
        if (rst_n) begin
          assert (count == {{(7 - ID_W) {1'b0}}, held} + shown_waiting);
          assert (count <= QUEUE_DEPTH);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Reachability
  // ==========================================================================

  reg [1:0] stage;

  always @(posedge clk) begin
    if (!rst_n) stage <= 2'd0;
    else if (stage == 2'd0 && held == QUEUE_DEPTH - 1 && shown_waiting) stage <= 2'd1;
    else if (stage == 2'd1 && drop) stage <= 2'd2;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (stage == 2'd2 && released);
      cover (flush && m_cmd_tvalid && held != {ID_W{1'b0}});
      cover (count == QUEUE_DEPTH);
      cover (released && taken_lag != {SEQ_TIME_W{1'b0}});
      cover (obs_out_fresh && now == {SEQ_TIME_W{1'b0}} && taken_time != {SEQ_TIME_W{1'b0}});
    end
  end

endmodule
