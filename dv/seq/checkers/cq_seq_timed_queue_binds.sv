// ============================================================================
// cq_seq_timed_queue_binds.sv : timed queue checker binding
// ============================================================================

bind cq_seq_timed_queue cq_seq_timed_queue_checker #(
    .D         (D),
    .TIME_RESET(TIME_RESET)
) u_queue_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .now             (now),
    .push_valid      (push_valid),
    .push_time       (push_time),
    .push_body       (push_body),
    .push_cond       (push_cond),
    .flush           (flush),
    .count           (count),
    .m_cmd_tvalid    (m_cmd_tvalid),
    .m_cmd_tready    (m_cmd_tready),
    .m_cmd_tdata     (m_cmd_tdata),
    .trig_valid      (trig_valid),
    .trig_tag        (trig_tag),
    .trig_late       (trig_late),
    .ev_cmd          (ev_cmd),
    .ev_late         (ev_late),
    .ev_feedback_late(ev_feedback_late),
    .ev_cond_false   (ev_cond_false),
    .slot_valid      (slot_valid_reg),
    .fetch           (fetch_reg),
    .ram_count       (ram_count_reg),
    .out_valid       (out_valid_reg),
    .dropped         (dropped)
);
