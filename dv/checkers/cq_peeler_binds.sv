// ============================================================================
// cq_peeler_binds.sv : checker bind for the peeler
// ============================================================================

bind cq_peeler cq_peeler_checker #(
    .D          (D),
    .MAX_DEFECTS(MAX_DEFECTS),
    .RING_SLOTS (RING_SLOTS)
) u_peeler_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .start            (start),
    .busy             (busy),
    .done             (done),
    .frame            (frame),
    .flip             (flip),
    .art_below        (art_below),
    .art_above        (art_above),
    .internal_error   (internal_error),
    .link_wr_en       (link_wr_en),
    .link_rd_en       (link_rd_en),
    .num_defects      (num_defects_reg),
    .state_rd_en      (state_rd_en),
    .state_wr_en      (state_wr_en),
    .toggle_rd_en     (toggle_rd_en),
    .toggle_wr_en     (toggle_wr_en),
    .test_valid       (u_forest.test_valid_reg),
    .test_visited     (u_forest.test_visited),
    .test_addr        (u_forest.test_addr_reg),
    .bfs_clear        (u_forest.u_bfs.clear),
    .bfs_tail         (u_forest.u_bfs.tail_reg),
    .bfs_fill         (u_forest.u_bfs.fill_reg),
    .bfs_queue_count  (u_forest.u_bfs.queue_count_reg),
    .bfs_scan_count   (u_forest.u_bfs.scan_count_reg),
    .bfs_check_valid  (u_forest.u_bfs.check_any),
    .bfs_scan_check   (u_forest.u_bfs.check_valid_reg),
    .bfs_direct_check (u_forest.u_bfs.direct_valid),
    .bfs_check_seen   (u_forest.u_bfs.check_seen),
    .bfs_check_addr   (u_forest.u_bfs.push_addr),
    .bfs_push         (u_forest.u_bfs.push),
    .walk_start       (u_walk.start),
    .walk_peel_valid  (u_walk.peel_valid_reg),
    .walk_peel_addr   (u_walk.peel_addr_reg),
    .walk_peel_toggled(u_walk.peel_toggled),
    .walk_peel_toggle (u_walk.peel_toggle),
    .walk_parent_addr (u_walk.parent_addr)
);
