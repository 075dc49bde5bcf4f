// ============================================================================
// cq_bp_probe_binds.sv : testbench taps on ingest, window control and commit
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

bind cq_bp_ingest cq_bp_ingest_probe u_ingest_probe (
    .clk       (clk),
    .rst_n     (rst_n),
    .accept    (s_syn_tvalid && s_syn_tready),
    .free_valid(free_valid)
);

bind cq_bp_commit cq_bp_stream_probe u_stream_probe (
    .clk     (clk),
    .rst_n   (rst_n),
    .start   (start),
    .source  (source),
    .sol_done(sol_done)
);
