// ============================================================================
// cq_seq_round_fifo_binds.sv : round FIFO checker binding
// ============================================================================

bind cq_seq_round_fifo cq_seq_round_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .wr_valid  (wr_valid),
    .wr_data   (wr_data),
    .m_tvalid  (m_tvalid),
    .m_tready  (m_tready),
    .m_tdata   (m_tdata),
    .count     (count),
    .slot_valid(slot_valid_reg),
    .fetch     (fetch_reg),
    .ram_count (ram_count_reg)
);
