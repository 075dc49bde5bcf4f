// ============================================================================
// cq_seq_frame_binds.sv : checker bind for the frame tracker
// ============================================================================

bind cq_seq_frame cq_seq_frame_checker #(
    .D(D)
) u_frame_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_frame_x_tvalid(s_frame_x_tvalid),
    .s_frame_x_tready(s_frame_x_tready),
    .s_frame_x_tdata(s_frame_x_tdata),
    .s_frame_x_tlast(s_frame_x_tlast),
    .s_frame_z_tvalid(s_frame_z_tvalid),
    .s_frame_z_tready(s_frame_z_tready),
    .s_frame_z_tdata(s_frame_z_tdata),
    .s_frame_z_tlast(s_frame_z_tlast),
    .raw_valid(raw_valid),
    .result_joined(result_joined),
    .m_result_tvalid(m_result_tvalid),
    .m_result_tready(m_result_tready),
    .m_result_tdata(m_result_tdata),
    .lq_known(lq_known),
    .lq_value(lq_value),
    .ev_result(ev_result),
    .ev_invalid(ev_invalid),
    .ev_summary_drop(ev_summary_drop),
    .summary_push(summary_push),
    .summary_z_count(32'(g_type[0].summary_count_reg)),
    .summary_x_count(32'(g_type[1].summary_count_reg)),
    .raw_count(32'(raw_count_reg)),
    .result_count(32'(result_count_reg))
);
