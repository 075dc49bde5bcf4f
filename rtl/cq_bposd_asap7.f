+incdir+rtl
rtl/asap7/cq_ram_1r1w.v
rtl/cq_bp_regs.v
rtl/cq_bp_ingest.v
rtl/cq_bp_window.v
rtl/cq_bp_check_lane.v
rtl/cq_bp_posterior.v
rtl/cq_bp_engine.v
rtl/cq_osd_scan.v
rtl/cq_osd_order.v
rtl/cq_osd_elim.v
rtl/cq_bp_commit.v
rtl/cq_bposd.v
