// ============================================================================
// cq_top_binds.sv : checker binds for the decoder top level
// ============================================================================

bind cq_decoder cq_reorder_checker #(
    .D          (D),
    .NUM_ENGINES(NUM_ENGINES),
    .MAX_DEFECTS(MAX_DEFECTS),
    .RING_SLOTS (RING_SLOTS)
) u_reorder_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .res_valid     (res_valid),
    .res_ready     (res_ready),
    .res_seq       (res_seq),
    .head_valid    (head_valid),
    .head_seq      (head_seq),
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

bind cq_apb_regs cq_apb_checker u_apb_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq          (irq)
);
