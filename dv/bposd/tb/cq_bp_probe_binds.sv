// ============================================================================
// cq_bp_probe_binds.sv : testbench taps on window control and commit
// ============================================================================

bind cq_bp_window cq_bp_window_probe u_window_probe (
    .clk  (clk),
    .rst_n(rst_n),
    .start(rd_en && rd_index == '0)
);

bind cq_bp_commit cq_bp_commit_probe #(
    .CODE(CODE)
) u_commit_probe (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done),
    .carry(carry)
);
