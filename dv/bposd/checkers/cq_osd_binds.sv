// ============================================================================
// cq_osd_binds.sv : OSD order and eliminate checker bindings
// ============================================================================

bind cq_osd_elim cq_osd_elim_checker #(
    .K_MAX(K_MAX),
    .R_MAX(R_MAX)
) u_osd_elim_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .fill_valid    (fill_valid),
    .fill_row      (fill_row),
    .fill_row_valid(fill_row_valid),
    .fill_row_new  (fill_row_new),
    .start         (start),
    .candidates    (candidates),
    .done          (done),
    .sol_start     (sol_start),
    .sol_valid     (sol_valid),
    .sol_done      (sol_done),
    .update        (update),
    .found         (found_reg),
    .select        (select_reg),
    .head          (head),
    .eliminate     (eliminate),
    .pivot_head    (pivot_bits[0]),
    .pivot         (pivot_reg),
    .used          (used_reg),
    .column        (column_reg)
);

bind cq_osd_order cq_osd_order_checker #(
    .W    (W),
    .K_MAX(K_MAX),
    .R_MAX(R_MAX),
    .E_MAX(E_MAX)
) u_osd_order_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (start),
    .done          (done),
    .fill_valid    (fill_valid),
    .fill_row      (fill_row),
    .fill_row_valid(fill_row_valid),
    .fill_row_new  (fill_row_new),
    .stop_reason   (stop_reason),
    .candidates    (candidates),
    .rows_used     (rows_used),
    .examined      (examined)
);
