// ============================================================================
// cq_bp_engine_binds.sv : checker bind for the BP engine
// ============================================================================

bind cq_bp_engine cq_bp_engine_checker #(
    .CODE      (CODE),
    .CHECK_TYPE(CHECK_TYPE),
    .W         (W)
) u_engine_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .det_we         (det_we),
    .start          (start),
    .rounds         (rounds),
    .final_window   (final_window),
    .limit          (limit),
    .busy           (busy),
    .done           (done),
    .converged      (converged),
    .iterations     (iterations),
    .decisions      (decisions),
    .detectors      (detectors),
    .post_rd_en     (post_rd_en),
    .issue          (issue_reg),
    .issue_round    (issue_round_reg),
    .first_iteration(first_reg),
    .ram_re         (state_re_reg),
    .ram_raddr      (state_raddr_reg),
    .post_we        (word_valid),
    .post_waddr     (word_round[RW-1:0]),
    .state_we       (state_we),
    .state_waddr    (round4[RW-1:0])
);
