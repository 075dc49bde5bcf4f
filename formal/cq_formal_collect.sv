// ============================================================================
// cq_formal_collect.sv : round slot order and tag proof harness
// ============================================================================

// Every allocation carries its tag in the experiment field, so each handed
// over slot names its tag. Every result bit of a beat reads 1 exactly when
// the beat's tag is the watched tag, which the harness holds for the whole
// run, so a slot that took a result of another tag shows a wrong value.
// The obs_done input is tied to the slots' completion flags by the script.
module cq_formal_collect #(
    parameter integer D             = 3,
    parameter integer NUM_FEEDLINES = 2
) (
    clk,
    rst_n,
    watch,
    s_meas_tvalid,
    s_meas_tdata,
    now,
    round_timeout,
    map_we,
    map_addr,
    map_wdata,
    alloc_valid,
    alloc_final,
    alloc_first,
    alloc_slip,
    alloc_basis,
    alloc_mode,
    abort,
    close_valid,
    close_first,
    close_basis,
    close_mode,
    close_exp,
    trig_valid,
    trig_tag,
    trig_late,
    core_rd_qid,
    queue_rd_qid,
    obs_done
);

  `include "cq_seq_defs.vh"

  // verilog_format: off
  input                   clk;
  input                   rst_n;
  input  [SEQ_TAG_W-1:0]  watch;
  input                   s_meas_tvalid;
  input  [31:0]           s_meas_tdata;
  input  [SEQ_TIME_W-1:0] now;
  input  [15:0]           round_timeout;
  input                   map_we;
  input  [6:0]            map_addr;
  input  [MAP_W-1:0]      map_wdata;
  input                   alloc_valid;
  input                   alloc_final;
  input                   alloc_first;
  input                   alloc_slip;
  input                   alloc_basis;
  input                   alloc_mode;
  input                   abort;
  input                   close_valid;
  input                   close_first;
  input                   close_basis;
  input                   close_mode;
  input  [SEQ_EXP_W-1:0]  close_exp;
  input                   trig_valid;
  input  [SEQ_TAG_W-1:0]  trig_tag;
  input                   trig_late;
  input  [SEQ_QID_W-1:0]  core_rd_qid;
  input  [SEQ_QID_W-1:0]  queue_rd_qid;
  input  [3:0]            obs_done;
  // verilog_format: on

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  reg  [SEQ_TAG_W-1:0] alloc_tag;

  wire                 s_meas_tready;
  wire                 map_rvalid;
  wire [    MAP_W-1:0] map_rdata;
  wire [          3:0] slot_busy;
  wire                 core_rd_valid;
  wire                 core_rd_value;
  wire [          3:0] core_rd_rtag;
  wire                 queue_rd_valid;
  wire                 queue_rd_value;
  wire [          3:0] queue_rd_rtag;
  wire                 form_valid;
  wire [          1:0] form_kind;
  wire                 form_discarded;
  wire                 form_first;
  wire                 form_basis;
  wire                 form_mode;
  wire                 form_timing;
  wire                 form_incomplete;
  wire [SEQ_EXP_W-1:0] form_exp;
  wire [ SEQ_DATA-1:0] form_value;
  wire [ SEQ_DATA-1:0] form_arrived;
  wire [          3:0] ev_unexpected;
  wire [          3:0] ev_duplicate;

  cq_seq_collect #(
      .D            (D),
      .NUM_FEEDLINES(NUM_FEEDLINES)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_meas_tvalid  (s_meas_tvalid),
      .s_meas_tready  (s_meas_tready),
      .s_meas_tdata   (s_meas_tdata),
      .now            (now),
      .round_timeout  (round_timeout),
      .map_we         (map_we),
      .map_re         (1'b0),
      .map_addr       (map_addr),
      .map_wdata      (map_wdata),
      .map_rvalid     (map_rvalid),
      .map_rdata      (map_rdata),
      .alloc_valid    (alloc_valid),
      .alloc_tag      (alloc_tag),
      .alloc_final    (alloc_final),
      .alloc_first    (alloc_first),
      .alloc_slip     (alloc_slip),
      .alloc_basis    (alloc_basis),
      .alloc_mode     (alloc_mode),
      .alloc_exp      ({{(SEQ_EXP_W - SEQ_TAG_W) {1'b0}}, alloc_tag}),
      .slot_busy      (slot_busy),
      .abort          (abort),
      .close_valid    (close_valid),
      .close_first    (close_first),
      .close_basis    (close_basis),
      .close_mode     (close_mode),
      .close_exp      (close_exp),
      .trig_valid     (trig_valid),
      .trig_tag       (trig_tag),
      .trig_late      (trig_late),
      .core_rd_qid    (core_rd_qid),
      .core_rd_valid  (core_rd_valid),
      .core_rd_value  (core_rd_value),
      .core_rd_rtag   (core_rd_rtag),
      .queue_rd_qid   (queue_rd_qid),
      .queue_rd_valid (queue_rd_valid),
      .queue_rd_value (queue_rd_value),
      .queue_rd_rtag  (queue_rd_rtag),
      .form_valid     (form_valid),
      .form_kind      (form_kind),
      .form_discarded (form_discarded),
      .form_first     (form_first),
      .form_basis     (form_basis),
      .form_mode      (form_mode),
      .form_timing    (form_timing),
      .form_incomplete(form_incomplete),
      .form_exp       (form_exp),
      .form_value     (form_value),
      .form_arrived   (form_arrived),
      .ev_unexpected  (ev_unexpected),
      .ev_duplicate   (ev_duplicate)
  );

  // ==========================================================================
  // Reset at the start
  // ==========================================================================

  reg                 started = 1'b0;
  reg [SEQ_TAG_W-1:0] watch_q;

  always @(posedge clk) begin
    started <= 1'b1;
    watch_q <= watch;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    else assume (watch == watch_q);
  end

  // ==========================================================================
  // Core and fabric rules
  // ==========================================================================
  // Tags are allocated in order into free slots. Result bits name the tag
  // of their beat.

  wire [SEQ_TAG_W-1:0] beat_tag = s_meas_tdata[MEAS_TAG_LSB+:SEQ_TAG_W];

  always @(posedge clk) begin
    if (!rst_n) alloc_tag <= {SEQ_TAG_W{1'b0}};
    else if (alloc_valid) alloc_tag <= alloc_tag + 1'b1;
  end

  always @(*) begin
    if (!rst_n) assume (!alloc_valid && !close_valid && !abort);
    if (alloc_valid) assume (!slot_busy[alloc_tag[SEQ_RSLOT_W-1:0]]);

    // Deadlines are kept below eight cycles to keep the timers small. A beat
    // of eight lanes can still complete a slot at distance 3 before it.
    assume (round_timeout < 16'd8);
    assume (s_meas_tdata[MEAS_BITS_LSB+:SEQ_FEED_SLOTS] == {SEQ_FEED_SLOTS{beat_tag == watch}});
  end

  // ==========================================================================
  // Handover order
  // ==========================================================================

  reg  [SEQ_TAG_W-1:0] handed_tag;

  wire                 slot_entry = form_valid && form_kind != FORM_CLOSE;
  wire [ SEQ_DATA-1:0] taken = form_value & form_arrived;

  always @(posedge clk) begin
    if (!rst_n) handed_tag <= {SEQ_TAG_W{1'b0}};
    else if (slot_entry) handed_tag <= handed_tag + 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // each allocated slot once, in tag order
      if (slot_entry) begin
        assert (handed_tag != alloc_tag);
        assert (form_exp == {{(SEQ_EXP_W - SEQ_TAG_W) {1'b0}}, handed_tag});
      end

      // results only from beats of the slot's own tag
      if (slot_entry && handed_tag == watch) assert (taken == form_arrived);
      if (slot_entry && handed_tag != watch) assert (taken == {SEQ_DATA{1'b0}});
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  // the later of two open slots completes first
  reg                    overtaken;
  wire [SEQ_RSLOT_W-1:0] handed_slot = handed_tag[SEQ_RSLOT_W-1:0];
  wire [SEQ_RSLOT_W-1:0] next_slot = handed_slot + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) overtaken <= 1'b0;
    else if (alloc_tag - handed_tag == 2 && obs_done[next_slot] && !obs_done[handed_slot])
      overtaken <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (slot_entry && handed_tag == watch && !form_incomplete && form_arrived != 0);
      cover (slot_entry && overtaken && !form_incomplete);
      cover (slot_entry && handed_tag != watch && form_arrived != 0 && |ev_unexpected);
      cover (slot_entry && handed_tag == 8'd4 && watch == 8'd4 && !form_incomplete);
    end
  end

endmodule
