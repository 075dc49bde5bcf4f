// ============================================================================
// cq_seq_core_binds.sv : binds the program core checker
// ============================================================================

bind cq_seq_core cq_seq_core_checker #(
    .D(D)
) u_core_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .run             (run),
    .abort           (abort),
    .running         (running),
    .busy            (busy),
    .error_halt      (error_halt),
    .exp_open        (exp_open),
    .experiments     (experiments),
    .prog_we         (prog_we),
    .prog_re         (prog_re),
    .prog_rvalid     (prog_rvalid),
    .queue_count     (queue_count),
    .push_valid      (push_valid),
    .push_body       (push_body),
    .push_cond       (push_cond),
    .flush           (flush),
    .alloc_valid     (alloc_valid),
    .alloc_tag       (alloc_tag),
    .alloc_final     (alloc_final),
    .alloc_slip      (alloc_slip),
    .alloc_exp       (alloc_exp),
    .slot_busy       (slot_busy),
    .close_valid     (close_valid),
    .pop_x           (pop_x),
    .pop_z           (pop_z),
    .round_skip      (round_skip),
    .exp_closed      (exp_closed),
    .result_joined   (result_joined),
    .rd_qid          (rd_qid),
    .ev_slip         (ev_slip),
    .ev_program_error(ev_program_error),
    .running_reg     (running_reg),
    .fire            (fire),
    .redirect        (redirect),
    .hold_query      (hold_query),
    .depth_reg       (depth_reg),
    .reserved_x_reg  (reserved_x_reg),
    .reserved_z_reg  (reserved_z_reg),
    .unjoined_reg    (unjoined_reg),
    .unclosed_reg    (unclosed_reg)
);
