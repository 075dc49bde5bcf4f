// ============================================================================
// cq_bp_ctrl_binds.sv : ingest and window control checker bindings
// ============================================================================

bind cq_bp_ingest cq_bp_ingest_checker #(
    .CODE(CODE),
    .W   (W),
    .C   (C)
) u_ingest_checker (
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

bind cq_bposd cq_bp_window_checker #(
    .CODE (CODE),
    .W    (W),
    .C    (C),
    .K_MAX(K_MAX),
    .E_MAX(E_MAX)
) u_window_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_syn_tvalid  (s_syn_tvalid),
    .s_syn_tready  (s_syn_tready),
    .s_syn_tuser   (s_syn_tuser),
    .s_syn_tlast   (s_syn_tlast),
    .m_frame_tvalid(m_frame_tvalid),
    .m_frame_tready(m_frame_tready),
    .ring_count    (ring_count),
    .ring_final    (ring_final),
    .rd_en         (rd_en),
    .rd_index      (rd_index),
    .free_valid    (free_valid),
    .free_count    (free_count),
    .rounds        (rounds),
    .final_window  (final_window),
    .limit         (limit),
    .bp_start      (bp_start),
    .order_start   (order_start),
    .elim_start    (elim_start),
    .sol_start     (sol_start),
    .commit_ready  (commit_ready),
    .commit_start  (commit_start),
    .commit_source (commit_source),
    .commit_segment(commit_segment),
    .commit_done   (commit_done)
);
