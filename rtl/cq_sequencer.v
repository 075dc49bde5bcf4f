// ============================================================================
// cq_sequencer.v : readout and feedback sequencer top level
// ============================================================================

module cq_sequencer #(
    parameter integer        D             = 17,
    parameter integer        NUM_FEEDLINES = 80,
    parameter         [47:0] TIME_RESET    = 48'd0
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // timed commands
    output wire                         m_cmd_tvalid,
    input  wire                         m_cmd_tready,
    output wire [                 63:0] m_cmd_tdata,
    // readout results
    input  wire                         s_meas_tvalid,
    output wire                         s_meas_tready,
    input  wire [                 31:0] s_meas_tdata,
    // rounds to the X-check decoder
    output wire                         m_syn_x_tvalid,
    input  wire                         m_syn_x_tready,
    output wire [(D * D - 1) / 2 - 1:0] m_syn_x_tdata,
    output wire                         m_syn_x_tuser,
    output wire                         m_syn_x_tlast,
    // rounds to the Z-check decoder
    output wire                         m_syn_z_tvalid,
    input  wire                         m_syn_z_tready,
    output wire [(D * D - 1) / 2 - 1:0] m_syn_z_tdata,
    output wire                         m_syn_z_tuser,
    output wire                         m_syn_z_tlast,
    // frames from the X-check decoder
    input  wire                         s_frame_x_tvalid,
    output wire                         s_frame_x_tready,
    input  wire [                 31:0] s_frame_x_tdata,
    input  wire                         s_frame_x_tlast,
    // frames from the Z-check decoder
    input  wire                         s_frame_z_tvalid,
    output wire                         s_frame_z_tready,
    input  wire [                 31:0] s_frame_z_tdata,
    input  wire                         s_frame_z_tlast,
    // experiment results
    output wire                         m_result_tvalid,
    input  wire                         m_result_tready,
    output wire [                 63:0] m_result_tdata,
    // registers
    input  wire                         s_apb_psel,
    input  wire                         s_apb_penable,
    input  wire                         s_apb_pwrite,
    input  wire [                 11:0] s_apb_paddr,
    input  wire [                 31:0] s_apb_pwdata,
    input  wire [                  3:0] s_apb_pstrb,
    output wire [                 31:0] s_apb_prdata,
    output wire                         s_apb_pready,
    output wire                         s_apb_pslverr,
    output wire                         irq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_seq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The core's stall and the timed queue share one depth.
  localparam integer QUEUE_DEPTH = 64;

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  // control and status
  wire                       run;
  wire                       abort;
  wire [       SEQ_PC_W-1:0] start_pc;
  wire [  SEQ_TIMEOUT_W-1:0] round_timeout;
  wire                       core_running;
  wire                       core_busy;
  wire                       core_error_halt;
  wire                       exp_open;
  wire [       SEQ_PC_W-1:0] core_pc;
  wire [      SEQ_EXP_W-1:0] experiments;
  wire [       SEQ_PC_W-1:0] error_pc;
  wire [                1:0] error_cause;

  // program RAM window
  wire                       prog_we;
  wire                       prog_re;
  wire [       SEQ_PC_W-1:0] prog_addr;
  wire [         INSN_W-1:0] prog_wdata;
  wire                       prog_rvalid;
  wire [         INSN_W-1:0] prog_rdata;

  // map RAM window
  wire                       map_we;
  wire                       map_re;
  wire [ SEQ_FEEDLINE_W-1:0] map_addr;
  wire [    MAP_ENTRY_W-1:0] map_wdata;
  wire                       map_rvalid;
  wire [    MAP_ENTRY_W-1:0] map_rdata;

  // time and queue
  wire [     SEQ_TIME_W-1:0] now;
  wire                       push_valid;
  wire [     SEQ_TIME_W-1:0] push_time;
  wire [     CMD_BODY_W-1:0] push_body;
  wire [         COND_W-1:0] push_cond;
  wire [                6:0] queue_count;
  wire                       flush;

  // trigger reports
  wire                       trig_valid;
  wire [      SEQ_TAG_W-1:0] trig_tag;
  wire                       trig_late;

  // slot allocation
  wire                       alloc_valid;
  wire [      SEQ_TAG_W-1:0] alloc_tag;
  wire                       alloc_final;
  wire                       alloc_first;
  wire                       alloc_slip;
  wire                       alloc_basis;
  wire                       alloc_mode;
  wire [      SEQ_EXP_W-1:0] alloc_exp;
  wire [SEQ_ROUND_SLOTS-1:0] slot_busy;
  wire                       close_valid;
  wire                       close_first;
  wire                       close_basis;
  wire                       close_mode;
  wire [      SEQ_EXP_W-1:0] close_exp;

  // condition reads of the latest-result table
  wire [      SEQ_QID_W-1:0] core_rd_qid;
  wire                       core_rd_valid;
  wire                       core_rd_value;
  wire [     SEQ_RTAG_W-1:0] core_rd_rtag;
  wire [      SEQ_QID_W-1:0] queue_rd_qid;
  wire                       queue_rd_valid;
  wire                       queue_rd_value;
  wire [     SEQ_RTAG_W-1:0] queue_rd_rtag;

  // formation entries
  wire                       form_valid;
  wire [                1:0] form_kind;
  wire                       form_discarded;
  wire                       form_first;
  wire                       form_basis;
  wire                       form_mode;
  wire                       form_timing;
  wire                       form_incomplete;
  wire [      SEQ_EXP_W-1:0] form_exp;
  wire [  SEQ_SLOT_BITS-1:0] form_value;
  wire [  SEQ_SLOT_BITS-1:0] form_arrived;

  // rounds into the FIFOs
  wire                       round_valid;
  wire [        ROUND_W-1:0] round_x;
  wire [        ROUND_W-1:0] round_z;
  wire                       round_skip;
  wire                       exp_closed;
  wire [        ROUND_W-1:0] fifo_x_tdata;
  wire [        ROUND_W-1:0] fifo_z_tdata;
  wire [   FIFO_COUNT_W-1:0] fifo_x_count;
  wire [   FIFO_COUNT_W-1:0] fifo_z_count;
  wire                       pop_x;
  wire                       pop_z;

  // raw logical to the tracker
  wire                       raw_valid;
  wire [      SEQ_EXP_W-1:0] raw_exp;
  wire                       raw_logical;
  wire                       raw_aborted;
  wire                       raw_basis;
  wire                       raw_timing;
  wire                       raw_readout;
  wire [   SEQ_ROUNDS_W-1:0] raw_rounds;
  wire                       result_joined;

  // logical conditions
  wire                       lq_type;
  wire [      SEQ_EXP_W-1:0] lq_exp;
  wire [     SEQ_NSEG_W-1:0] lq_segments;
  wire                       lq_known;
  wire                       lq_value;

  // frame snapshots
  wire                       snap_type;
  wire [                3:0] snap_word;
  wire [               31:0] snap_rdata;

  // counted events
  wire                       ev_cmd;
  wire                       ev_late;
  wire                       ev_feedback_late;
  wire                       ev_cond_false;
  wire                       ev_slip;
  wire [                3:0] ev_unexpected;
  wire [                3:0] ev_duplicate;
  wire                       ev_incomplete;
  wire                       ev_round;
  wire                       ev_result;
  wire [                1:0] ev_order;
  wire [                1:0] ev_invalid;
  wire [                1:0] ev_summary_drop;
  wire                       ev_program_error;
  wire                       ev_program_irq;

  // ==========================================================================
  // Registers
  // ==========================================================================
  cq_seq_regs #(
      .D            (D),
      .NUM_FEEDLINES(NUM_FEEDLINES)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .run             (run),
      .abort           (abort),
      .start_pc        (start_pc),
      .round_timeout   (round_timeout),
      .core_running    (core_running),
      .core_busy       (core_busy),
      .core_error_halt (core_error_halt),
      .exp_open        (exp_open),
      .core_pc         (core_pc),
      .experiments     (experiments),
      .error_pc        (error_pc),
      .error_cause     (error_cause),
      .prog_we         (prog_we),
      .prog_re         (prog_re),
      .prog_addr       (prog_addr),
      .prog_wdata      (prog_wdata),
      .prog_rvalid     (prog_rvalid),
      .prog_rdata      (prog_rdata),
      .map_we          (map_we),
      .map_re          (map_re),
      .map_addr        (map_addr),
      .map_wdata       (map_wdata),
      .map_rvalid      (map_rvalid),
      .map_rdata       (map_rdata),
      .now             (now),
      .queue_count     (queue_count),
      .fifo_x_count    (fifo_x_count),
      .fifo_z_count    (fifo_z_count),
      .snap_type       (snap_type),
      .snap_word       (snap_word),
      .snap_rdata      (snap_rdata),
      .ev_cmd          (ev_cmd),
      .ev_late         (ev_late),
      .ev_feedback_late(ev_feedback_late),
      .ev_cond_false   (ev_cond_false),
      .ev_slip         (ev_slip),
      .ev_unexpected   (ev_unexpected),
      .ev_duplicate    (ev_duplicate),
      .ev_incomplete   (ev_incomplete),
      .ev_round        (ev_round),
      .ev_result       (ev_result),
      .ev_order        (ev_order),
      .ev_invalid      (ev_invalid),
      .ev_summary_drop (ev_summary_drop),
      .ev_program_error(ev_program_error),
      .ev_program_irq  (ev_program_irq),
      .irq             (irq)
  );

  // ==========================================================================
  // Program core
  // ==========================================================================
  cq_seq_core #(
      .D          (D),
      .TIME_RESET (TIME_RESET),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_core (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .abort           (abort),
      .start_pc        (start_pc),
      .running         (core_running),
      .busy            (core_busy),
      .error_halt      (core_error_halt),
      .exp_open        (exp_open),
      .pc              (core_pc),
      .experiments     (experiments),
      .error_pc        (error_pc),
      .error_cause     (error_cause),
      .prog_we         (prog_we),
      .prog_re         (prog_re),
      .prog_addr       (prog_addr),
      .prog_wdata      (prog_wdata),
      .prog_rvalid     (prog_rvalid),
      .prog_rdata      (prog_rdata),
      .now             (now),
      .queue_count     (queue_count),
      .push_valid      (push_valid),
      .push_time       (push_time),
      .push_body       (push_body),
      .push_cond       (push_cond),
      .flush           (flush),
      .alloc_valid     (alloc_valid),
      .alloc_tag       (alloc_tag),
      .alloc_final     (alloc_final),
      .alloc_first     (alloc_first),
      .alloc_slip      (alloc_slip),
      .alloc_basis     (alloc_basis),
      .alloc_mode      (alloc_mode),
      .alloc_exp       (alloc_exp),
      .slot_busy       (slot_busy),
      .close_valid     (close_valid),
      .close_first     (close_first),
      .close_basis     (close_basis),
      .close_mode      (close_mode),
      .close_exp       (close_exp),
      .pop_x           (pop_x),
      .pop_z           (pop_z),
      .round_skip      (round_skip),
      .exp_closed      (exp_closed),
      .result_joined   (result_joined),
      .rd_qid          (core_rd_qid),
      .rd_valid        (core_rd_valid),
      .rd_value        (core_rd_value),
      .rd_rtag         (core_rd_rtag),
      .lq_type         (lq_type),
      .lq_exp          (lq_exp),
      .lq_segments     (lq_segments),
      .lq_known        (lq_known),
      .lq_value        (lq_value),
      .ev_slip         (ev_slip),
      .ev_program_error(ev_program_error),
      .ev_program_irq  (ev_program_irq)
  );

  // ==========================================================================
  // Timed queue
  // ==========================================================================
  cq_seq_timed_queue #(
      .D          (D),
      .TIME_RESET (TIME_RESET),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now),
      .push_valid      (push_valid),
      .push_time       (push_time),
      .push_body       (push_body),
      .push_cond       (push_cond),
      .flush           (flush),
      .count           (queue_count),
      .m_cmd_tvalid    (m_cmd_tvalid),
      .m_cmd_tready    (m_cmd_tready),
      .m_cmd_tdata     (m_cmd_tdata),
      .rd_qid          (queue_rd_qid),
      .rd_valid        (queue_rd_valid),
      .rd_value        (queue_rd_value),
      .rd_rtag         (queue_rd_rtag),
      .trig_valid      (trig_valid),
      .trig_tag        (trig_tag),
      .trig_late       (trig_late),
      .ev_cmd          (ev_cmd),
      .ev_late         (ev_late),
      .ev_feedback_late(ev_feedback_late),
      .ev_cond_false   (ev_cond_false)
  );

  // ==========================================================================
  // Collector
  // ==========================================================================
  cq_seq_collect #(
      .D            (D),
      .NUM_FEEDLINES(NUM_FEEDLINES)
  ) u_collect (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_meas_tvalid  (s_meas_tvalid),
      .s_meas_tready  (s_meas_tready),
      .s_meas_tdata   (s_meas_tdata),
      .now            (now),
      .round_timeout  (round_timeout),
      .map_we         (map_we),
      .map_re         (map_re),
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
      .alloc_exp      (alloc_exp),
      .slot_busy      (slot_busy),
      .abort          (flush),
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
  // Syndrome former
  // ==========================================================================
  cq_seq_syndrome #(
      .D(D)
  ) u_syndrome (
      .clk            (clk),
      .rst_n          (rst_n),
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
      .round_valid    (round_valid),
      .round_x        (round_x),
      .round_z        (round_z),
      .round_skip     (round_skip),
      .exp_closed     (exp_closed),
      .raw_valid      (raw_valid),
      .raw_exp        (raw_exp),
      .raw_logical    (raw_logical),
      .raw_aborted    (raw_aborted),
      .raw_basis      (raw_basis),
      .raw_timing     (raw_timing),
      .raw_readout    (raw_readout),
      .raw_rounds     (raw_rounds),
      .ev_round       (ev_round),
      .ev_incomplete  (ev_incomplete)
  );

  // ==========================================================================
  // Round FIFOs
  // ==========================================================================
  cq_seq_round_fifo #(
      .WIDTH(ROUND_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo_x (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(round_valid),
      .wr_data (round_x),
      .m_tvalid(m_syn_x_tvalid),
      .m_tready(m_syn_x_tready),
      .m_tdata (fifo_x_tdata),
      .count   (fifo_x_count)
  );

  cq_seq_round_fifo #(
      .WIDTH(ROUND_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo_z (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(round_valid),
      .wr_data (round_z),
      .m_tvalid(m_syn_z_tvalid),
      .m_tready(m_syn_z_tready),
      .m_tdata (fifo_z_tdata),
      .count   (fifo_z_count)
  );

  assign m_syn_x_tdata = fifo_x_tdata[SEQ_STABS-1:0];
  assign m_syn_x_tuser = fifo_x_tdata[SEQ_STABS];
  assign m_syn_x_tlast = fifo_x_tdata[SEQ_STABS+1];
  assign m_syn_z_tdata = fifo_z_tdata[SEQ_STABS-1:0];
  assign m_syn_z_tuser = fifo_z_tdata[SEQ_STABS];
  assign m_syn_z_tlast = fifo_z_tdata[SEQ_STABS+1];
  assign pop_x         = m_syn_x_tvalid & m_syn_x_tready;
  assign pop_z         = m_syn_z_tvalid & m_syn_z_tready;

  // ==========================================================================
  // Frame tracker
  // ==========================================================================
  cq_seq_frame #(
      .D(D)
  ) u_frame (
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
      .raw_exp         (raw_exp),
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

endmodule
