// ============================================================================
// cq_ingest_binds.sv : ingest and stream checker bindings
// ============================================================================

bind cq_syn_ingest cq_ingest_checker #(
    .D          (D),
    .MAX_DEFECTS(MAX_DEFECTS),
    .RING_SLOTS (RING_SLOTS)
) u_ingest_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_syn_tvalid    (s_syn_tvalid),
    .s_syn_tready    (s_syn_tready),
    .enable          (enable),
    .slot_free       (slot_free),
    .skid_count      (skid_count_reg),
    .skid_push       (skid_push),
    .skid_pop        (skid_pop),
    .store_open_valid(store_open_valid),
    .store_open_slot (store_open_slot),
    .store_wr_valid  (store_wr_valid),
    .store_wr_slot   (store_wr_slot),
    .store_wr_round  (store_wr_round),
    .store_wr_stab   (store_wr_stab),
    .seg_open_valid  (seg_open_valid),
    .seg_open_seq    (seg_open_seq),
    .seg_open_first  (seg_open_first),
    .seg_open_index  (seg_open_index),
    .seg_close_valid (seg_close_valid),
    .seg_close_seq   (seg_close_seq),
    .seg_close_rounds(seg_close_rounds)
);

bind cq_decoder cq_axis_checker #(
    .DATA_W((D * D - 1) / 2),
    .USER_W(1)
) u_syn_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s_syn_tvalid),
    .tready(s_syn_tready),
    .tdata (s_syn_tdata),
    .tuser (s_syn_tuser),
    .tlast (s_syn_tlast)
);

bind cq_decoder cq_axis_checker #(
    .DATA_W(32),
    .USER_W(1)
) u_frame_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_frame_tvalid),
    .tready(m_frame_tready),
    .tdata (m_frame_tdata),
    .tuser (1'b0),
    .tlast (m_frame_tlast)
);
