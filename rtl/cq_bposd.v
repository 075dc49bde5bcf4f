// ============================================================================
// cq_bposd.v : BP+OSD decoder top level
// ============================================================================

`include "cq_bp_defs.vh"

module cq_bposd #(
    parameter integer CODE       = 0,
    parameter integer CHECK_TYPE = 0,
    parameter integer W          = `CQ_BP_W_DEFAULT(CODE),
    parameter integer C          = `CQ_BP_C_DEFAULT(CODE),
    parameter integer K_MAX      = `CQ_BP_KMAX_DEFAULT(CODE),
    parameter integer R_MAX      = `CQ_BP_RMAX_DEFAULT(CODE),
    parameter integer E_MAX      = `CQ_BP_EMAX_DEFAULT(CODE)
) (
    input  wire                           clk,
    input  wire                           rst_n,
    // syndrome rounds
    input  wire                           s_syn_tvalid,
    output wire                           s_syn_tready,
    input  wire [`CQ_BP_CHECKS(CODE)-1:0] s_syn_tdata,
    input  wire                           s_syn_tuser,
    input  wire                           s_syn_tlast,
    // frame segments
    output wire                           m_frame_tvalid,
    input  wire                           m_frame_tready,
    output wire [                   31:0] m_frame_tdata,
    output wire                           m_frame_tlast,
    // registers
    input  wire                           s_apb_psel,
    input  wire                           s_apb_penable,
    input  wire                           s_apb_pwrite,
    input  wire [                   11:0] s_apb_paddr,
    input  wire [                   31:0] s_apb_pwdata,
    input  wire [                    3:0] s_apb_pstrb,
    output wire [                   31:0] s_apb_prdata,
    output wire                           s_apb_pready,
    output wire                           s_apb_pslverr,
    output wire                           irq
);

  // verilog_format: off
  localparam integer M         = `CQ_BP_CHECKS(CODE);
  localparam integer V         = `CQ_BP_ROUND_VARS(CODE);
  localparam integer RW        = `CQ_BP_RW(W);
  localparam integer RNW       = `CQ_BP_RNW(W);
  localparam integer VW        = `CQ_BP_VW(CODE, W);
  localparam integer KW        = `CQ_BP_KW(K_MAX);
  localparam integer ROWW      = `CQ_BP_ROWW(R_MAX);
  localparam integer CNTW      = `CQ_BP_CNTW(W, C);
  localparam integer LLR_W     = `CQ_BP_LLR_W;
  localparam integer POST_W    = `CQ_BP_POST_W;
  localparam integer ITER_W    = `CQ_BP_ITER_W;
  localparam integer SCALE_W   = `CQ_BP_SCALE_W;
  localparam integer REASON_W  = `CQ_BP_REASON_W;
  localparam integer SEGMENT_W = `CQ_BP_SEGMENT_W;
  // verilog_format: on

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  // settings
  wire                 cfg_enable;
  wire                 cfg_osd_enable;
  wire [    LLR_W-1:0] cfg_llr_data;
  wire [    LLR_W-1:0] cfg_llr_meas;
  wire [   ITER_W-1:0] cfg_limit;
  wire [  SCALE_W-1:0] cfg_scale;

  // syndrome ring
  wire [     CNTW-1:0] ring_count;
  wire [        W-1:0] ring_final;
  wire                 rd_en;
  wire [       RW-1:0] rd_index;
  wire [        M-1:0] rd_det;
  wire                 rd_protocol;
  wire                 free_valid;
  wire [      RNW-1:0] free_count;
  wire                 ev_round;
  wire                 ev_protocol;

  // window settings
  wire [      RNW-1:0] rounds;
  wire                 final_window;
  wire [    LLR_W-1:0] llr_data;
  wire [    LLR_W-1:0] llr_meas;
  wire [   ITER_W-1:0] limit;
  wire [  SCALE_W-1:0] scale;

  // engine
  wire                 det_we;
  wire [       RW-1:0] det_round;
  wire [        M-1:0] det_bits;
  wire                 bp_start;
  wire                 bp_busy;
  wire                 bp_done;
  wire                 bp_converged;
  wire [   ITER_W-1:0] bp_iterations;
  wire [      W*V-1:0] decisions;
  wire [      W*M-1:0] detectors;
  wire                 post_rd_en;
  wire [       RW-1:0] post_rd_round;
  wire [ POST_W*V-1:0] post_rd_data;

  // OSD order
  wire                 order_start;
  wire                 fill_valid;
  wire [   3*ROWW-1:0] fill_row;
  wire [          2:0] fill_row_valid;
  wire [          2:0] fill_row_new;
  wire [          2:0] fill_row_syn;
  wire                 order_done;
  wire                 order_uncovered;
  wire [          1:0] order_stop_reason;
  wire [         KW:0] candidates;
  // The row and examined counts are read by the bound checkers only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       ROWW:0] rows_used;
  wire [       KW+1:0] examined;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       KW-1:0] cand_index;
  wire [       VW-1:0] cand_var;

  // OSD eliminate
  wire                 elim_start;
  wire                 elim_done;
  wire                 elim_consistent;
  wire                 sol_start;
  wire                 sol_valid;
  wire [       KW-1:0] sol_column;
  wire                 sol_done;

  // commit
  wire                 commit_ready;
  wire                 commit_start;
  wire                 commit_source;
  wire [ REASON_W-1:0] commit_reasons;
  wire                 commit_converged;
  wire                 commit_osd_ran;
  wire [   ITER_W-1:0] commit_iterations;
  wire [SEGMENT_W-1:0] commit_segment;
  wire                 commit_done;
  wire [        M-1:0] carry;
  wire                 commit_busy;

  // segment events
  wire                 ev_segment;
  wire                 ev_valid;
  wire                 ev_converged;
  wire                 ev_osd_ran;
  wire [ REASON_W-1:0] ev_reasons;
  wire [   ITER_W-1:0] ev_iterations;

  // status
  wire                 window_busy;
  wire                 osd_busy;
  wire                 busy;

  assign cand_index = sol_column;
  assign busy       = window_busy | bp_busy | commit_busy;

  // ==========================================================================
  // Ingest
  // ==========================================================================

  cq_bp_ingest #(
      .CODE(CODE),
      .W   (W),
      .C   (C)
  ) u_ingest (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_enable  (cfg_enable),
      .s_syn_tvalid(s_syn_tvalid),
      .s_syn_tready(s_syn_tready),
      .s_syn_tdata (s_syn_tdata),
      .s_syn_tuser (s_syn_tuser),
      .s_syn_tlast (s_syn_tlast),
      .ring_count  (ring_count),
      .ring_final  (ring_final),
      .rd_en       (rd_en),
      .rd_index    (rd_index),
      .rd_det      (rd_det),
      .rd_protocol (rd_protocol),
      .free_valid  (free_valid),
      .free_count  (free_count),
      .ev_round    (ev_round),
      .ev_protocol (ev_protocol)
  );

  // ==========================================================================
  // Window control
  // ==========================================================================

  cq_bp_window #(
      .CODE      (CODE),
      .CHECK_TYPE(CHECK_TYPE),
      .W         (W),
      .C         (C),
      .K_MAX     (K_MAX),
      .R_MAX     (R_MAX),
      .E_MAX     (E_MAX)
  ) u_window (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_osd_enable   (cfg_osd_enable),
      .cfg_llr_data     (cfg_llr_data),
      .cfg_llr_meas     (cfg_llr_meas),
      .cfg_limit        (cfg_limit),
      .cfg_scale        (cfg_scale),
      .ring_count       (ring_count),
      .ring_final       (ring_final),
      .rd_en            (rd_en),
      .rd_index         (rd_index),
      .rd_det           (rd_det),
      .rd_protocol      (rd_protocol),
      .free_valid       (free_valid),
      .free_count       (free_count),
      .rounds           (rounds),
      .final_window     (final_window),
      .llr_data         (llr_data),
      .llr_meas         (llr_meas),
      .limit            (limit),
      .scale            (scale),
      .det_we           (det_we),
      .det_round        (det_round),
      .det_bits         (det_bits),
      .bp_start         (bp_start),
      .bp_done          (bp_done),
      .bp_converged     (bp_converged),
      .bp_iterations    (bp_iterations),
      .order_start      (order_start),
      .order_done       (order_done),
      .order_uncovered  (order_uncovered),
      .order_stop_reason(order_stop_reason),
      .elim_start       (elim_start),
      .elim_done        (elim_done),
      .elim_consistent  (elim_consistent),
      .sol_start        (sol_start),
      .commit_ready     (commit_ready),
      .commit_start     (commit_start),
      .commit_source    (commit_source),
      .commit_reasons   (commit_reasons),
      .commit_converged (commit_converged),
      .commit_osd_ran   (commit_osd_ran),
      .commit_iterations(commit_iterations),
      .commit_segment   (commit_segment),
      .commit_done      (commit_done),
      .carry            (carry),
      .busy             (window_busy),
      .osd_busy         (osd_busy)
  );

  // ==========================================================================
  // BP engine
  // ==========================================================================

  cq_bp_engine #(
      .CODE      (CODE),
      .CHECK_TYPE(CHECK_TYPE),
      .W         (W)
  ) u_engine (
      .clk          (clk),
      .rst_n        (rst_n),
      .det_we       (det_we),
      .det_round    (det_round),
      .det_bits     (det_bits),
      .start        (bp_start),
      .rounds       (rounds),
      .final_window (final_window),
      .llr_data     (llr_data),
      .llr_meas     (llr_meas),
      .limit        (limit),
      .scale        (scale),
      .busy         (bp_busy),
      .done         (bp_done),
      .converged    (bp_converged),
      .iterations   (bp_iterations),
      .decisions    (decisions),
      .detectors    (detectors),
      .post_rd_en   (post_rd_en),
      .post_rd_round(post_rd_round),
      .post_rd_data (post_rd_data)
  );

  // ==========================================================================
  // OSD order
  // ==========================================================================

  cq_osd_order #(
      .CODE      (CODE),
      .CHECK_TYPE(CHECK_TYPE),
      .W         (W),
      .K_MAX     (K_MAX),
      .R_MAX     (R_MAX),
      .E_MAX     (E_MAX)
  ) u_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (order_start),
      .rounds        (rounds),
      .final_window  (final_window),
      .detectors     (detectors),
      .post_rd_en    (post_rd_en),
      .post_rd_round (post_rd_round),
      .post_rd_data  (post_rd_data),
      .fill_valid    (fill_valid),
      .fill_row      (fill_row),
      .fill_row_valid(fill_row_valid),
      .fill_row_new  (fill_row_new),
      .fill_row_syn  (fill_row_syn),
      .done          (order_done),
      .uncovered     (order_uncovered),
      .stop_reason   (order_stop_reason),
      .candidates    (candidates),
      .rows_used     (rows_used),
      .examined      (examined),
      .cand_index    (cand_index),
      .cand_var      (cand_var)
  );

  // ==========================================================================
  // OSD eliminate
  // ==========================================================================

  cq_osd_elim #(
      .CODE (CODE),
      .K_MAX(K_MAX),
      .R_MAX(R_MAX)
  ) u_elim (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (order_start),
      .fill_valid    (fill_valid),
      .fill_row      (fill_row),
      .fill_row_valid(fill_row_valid),
      .fill_row_new  (fill_row_new),
      .fill_row_syn  (fill_row_syn),
      .start         (elim_start),
      .candidates    (candidates),
      .done          (elim_done),
      .consistent    (elim_consistent),
      .sol_start     (sol_start),
      .sol_valid     (sol_valid),
      .sol_column    (sol_column),
      .sol_done      (sol_done)
  );

  // ==========================================================================
  // Commit
  // ==========================================================================

  cq_bp_commit #(
      .CODE      (CODE),
      .CHECK_TYPE(CHECK_TYPE),
      .W         (W),
      .C         (C)
  ) u_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .ready         (commit_ready),
      .start         (commit_start),
      .source        (commit_source),
      .rounds        (rounds),
      .final_window  (final_window),
      .reasons       (commit_reasons),
      .converged     (commit_converged),
      .osd_ran       (commit_osd_ran),
      .iterations    (commit_iterations),
      .segment       (commit_segment),
      .decisions     (decisions),
      .sol_valid     (sol_valid),
      .sol_var       (cand_var),
      .sol_done      (sol_done),
      .done          (commit_done),
      .carry         (carry),
      .busy          (commit_busy),
      .m_frame_tvalid(m_frame_tvalid),
      .m_frame_tready(m_frame_tready),
      .m_frame_tdata (m_frame_tdata),
      .m_frame_tlast (m_frame_tlast),
      .ev_segment    (ev_segment),
      .ev_valid      (ev_valid),
      .ev_converged  (ev_converged),
      .ev_osd_ran    (ev_osd_ran),
      .ev_reasons    (ev_reasons),
      .ev_iterations (ev_iterations)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  cq_bp_regs #(
      .CODE      (CODE),
      .CHECK_TYPE(CHECK_TYPE),
      .W         (W),
      .C         (C),
      .K_MAX     (K_MAX),
      .R_MAX     (R_MAX),
      .E_MAX     (E_MAX)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_pstrb   (s_apb_pstrb),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pready  (s_apb_pready),
      .s_apb_pslverr (s_apb_pslverr),
      .irq           (irq),
      .cfg_enable    (cfg_enable),
      .cfg_osd_enable(cfg_osd_enable),
      .cfg_llr_data  (cfg_llr_data),
      .cfg_llr_meas  (cfg_llr_meas),
      .cfg_limit     (cfg_limit),
      .cfg_scale     (cfg_scale),
      .ev_round      (ev_round),
      .ev_protocol   (ev_protocol),
      .ev_segment    (ev_segment),
      .ev_valid      (ev_valid),
      .ev_converged  (ev_converged),
      .ev_osd_ran    (ev_osd_ran),
      .ev_reasons    (ev_reasons),
      .ev_iterations (ev_iterations),
      .busy          (busy),
      .osd_busy      (osd_busy),
      .ring_count    (ring_count)
  );

endmodule
