// ============================================================================
// cq_bp_top_binds.sv : checker bind for the BP+OSD top level
// ============================================================================

bind cq_bposd cq_bp_top_checker #(
    .CODE      (CODE),
    .CHECK_TYPE(CHECK_TYPE),
    .W         (W),
    .K_MAX     (K_MAX),
    .E_MAX     (E_MAX)
) u_top_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_syn_tvalid  (s_syn_tvalid),
    .s_syn_tready  (s_syn_tready),
    .s_syn_tdata   (s_syn_tdata),
    .s_syn_tuser   (s_syn_tuser),
    .s_syn_tlast   (s_syn_tlast),
    .m_frame_tvalid(m_frame_tvalid),
    .m_frame_tready(m_frame_tready),
    .m_frame_tdata (m_frame_tdata),
    .m_frame_tlast (m_frame_tlast),
    .s_apb_psel    (s_apb_psel),
    .s_apb_penable (s_apb_penable),
    .s_apb_pwrite  (s_apb_pwrite),
    .s_apb_paddr   (s_apb_paddr),
    .s_apb_pwdata  (s_apb_pwdata),
    .s_apb_pstrb   (s_apb_pstrb),
    .s_apb_prdata  (s_apb_prdata),
    .s_apb_pready  (s_apb_pready),
    .s_apb_pslverr (s_apb_pslverr),
    .irq           (irq)
);
