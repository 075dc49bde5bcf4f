// ============================================================================
// cq_bp_out_binds.sv : commit and register checker bindings
// ============================================================================

bind cq_bp_commit cq_bp_commit_checker #(
    .M(BP_CHECKS)
) u_commit_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .ready         (ready),
    .start         (start),
    .source        (source),
    .final_window  (final_window),
    .done          (done),
    .carry         (carry),
    .busy          (busy),
    .sol_valid     (sol_valid),
    .sol_done      (sol_done),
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

bind cq_bp_regs cq_bp_regs_checker #(
    .I_MAX(I_MAX)
) u_regs_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_apb_psel    (s_apb_psel),
    .s_apb_penable (s_apb_penable),
    .s_apb_pwrite  (s_apb_pwrite),
    .s_apb_paddr   (s_apb_paddr),
    .s_apb_prdata  (s_apb_prdata),
    .s_apb_pready  (s_apb_pready),
    .s_apb_pslverr (s_apb_pslverr),
    .cfg_enable    (cfg_enable),
    .cfg_osd_enable(cfg_osd_enable),
    .cfg_llr_data  (cfg_llr_data),
    .cfg_llr_meas  (cfg_llr_meas),
    .cfg_limit     (cfg_limit),
    .cfg_scale     (cfg_scale),
    .irq           (irq)
);
