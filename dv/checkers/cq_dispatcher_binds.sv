// ============================================================================
// cq_dispatcher_binds.sv : binds the dispatcher and loader checkers
// ============================================================================
bind cq_dispatcher cq_dispatcher_checker #(
    .D          (D),
    .NUM_ENGINES(NUM_ENGINES),
    .MAX_DEFECTS(MAX_DEFECTS),
    .RING_SLOTS (RING_SLOTS)
) dispatcher_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .seg_open_valid     (seg_open_valid),
    .seg_open_seq       (seg_open_seq),
    .seg_open_first     (seg_open_first),
    .seg_open_index     (seg_open_index),
    .seg_close_valid    (seg_close_valid),
    .seg_close_seq      (seg_close_seq),
    .seg_close_last     (seg_close_last),
    .slot_free          (slot_free),
    .store_rd_valid     (store_rd_valid),
    .store_rd_data_valid(store_rd_data_valid),
    .desc_valid         (desc_valid),
    .desc_ready         (desc_ready),
    .desc_type          (desc_type),
    .desc_seq           (desc_seq),
    .desc_index         (desc_index),
    .desc_rounds        (desc_rounds),
    .desc_open_below    (desc_open_below),
    .desc_open_above    (desc_open_above),
    .desc_core_first    (desc_core_first),
    .desc_core_last     (desc_core_last),
    .desc_ws            (desc_ws),
    .desc_wt            (desc_wt),
    .desc_last          (desc_last),
    .desc_reason        (desc_reason),
    .def_valid          (def_valid),
    .def_ready          (def_ready),
    .def_round          (def_round),
    .def_stab           (def_stab),
    .def_end            (def_end),
    .art_valid          (art_valid),
    .art_ready          (art_ready),
    .commit_valid       (commit_valid),
    .commit_seq         (commit_seq),
    .windows_waiting    (windows_waiting),
    .ring_occupancy     (ring_occupancy),
    .ready_reg          (u_slots.ready_reg),
    .pick               (pick),
    .pick_slot          (pick_slot),
    .first_we           (u_art.first_we),
    .last_we            (u_art.last_we),
    .above_slot         (u_art.above_slot),
    .below_slot         (u_art.below_slot),
    .art_sel_seq        (u_art.art_sel_seq),
    .fifo_count         (u_loader.fifo_count_reg)
);

bind cq_dispatch_loader cq_dispatch_loader_checker #(
    .NUM_STABS (NUM_STABS),
    .GROUP_W   (GROUP_W),
    .NUM_GROUPS(NUM_GROUPS),
    .FIFO_DEPTH(FIFO_DEPTH)
) loader_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .vector_reg           (vector_reg),
    .group_any_reg        (group_any_reg),
    .stage_valid_reg      (stage_valid_reg),
    .return_valid_reg     (return_valid_reg),
    .return_read          (return_kind_reg != STAGE_BEAT),
    .return_data_valid_reg(return_data_valid_reg),
    .fifo_count_reg       (fifo_count_reg)
);
