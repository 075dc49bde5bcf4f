// ============================================================================
// cq_seq_credit_binds.sv : round credit checker binding
// ============================================================================

bind cq_sequencer cq_seq_credit_checker #(
    .D(D)
) u_credit_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .round_valid (round_valid),
    .round_skip  (round_skip),
    .reserved_x  (u_core.reserved_x_reg),
    .reserved_z  (u_core.reserved_z_reg),
    .fifo_x_count(fifo_x_count),
    .fifo_z_count(fifo_z_count)
);
