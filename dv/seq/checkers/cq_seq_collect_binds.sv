// ============================================================================
// cq_seq_collect_binds.sv : collector checker binding
// ============================================================================

bind cq_seq_collect cq_seq_collect_checker #(
    .D            (D),
    .NUM_FEEDLINES(NUM_FEEDLINES)
) u_collect_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_meas_tvalid  (s_meas_tvalid),
    .s_meas_tready  (s_meas_tready),
    .s_meas_tdata   (s_meas_tdata),
    .map_we         (map_we),
    .map_re         (map_re),
    .map_addr       (map_addr),
    .alloc_valid    (alloc_valid),
    .alloc_tag      (alloc_tag),
    .slot_busy      (slot_busy),
    .abort          (abort),
    .close_valid    (close_valid),
    .form_valid     (form_valid),
    .form_kind      (form_kind),
    .form_discarded (form_discarded),
    .form_incomplete(form_incomplete),
    .form_arrived   (form_arrived),
    .ev_unexpected  (ev_unexpected),
    .ev_duplicate   (ev_duplicate),
    .slot_valid     (slot_valid_reg),
    .slot_armed     (slot_armed_reg),
    .slot_expired   (slot_expired_reg),
    .slot_discard   (slot_discard_reg),
    .slot_done      (slot_done_reg),
    .trig_hit       (trig_hit),
    .slot_tags      ({slot_tag_reg[3], slot_tag_reg[2], slot_tag_reg[1], slot_tag_reg[0]}),
    .form_slot_entry(form_slot_entry_reg),
    .form_slot      (form_slot_reg),
    .close_pending  (close_pending_reg),
    .slot_write     (s2_accept),
    .slot_write_slot(s2_slot_reg),
    .table_wr_valid (s3_accept_reg),
    .table_wr_qid   (s3_qid_reg)
);
