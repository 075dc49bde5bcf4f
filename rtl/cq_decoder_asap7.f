+incdir+rtl
rtl/asap7/cq_ram_1rw.v
rtl/asap7/cq_ram_1r1w.v
rtl/cq_syn_ingest.v
rtl/cq_defect_store.v
rtl/cq_dispatch_slots.v
rtl/cq_dispatch_art.v
rtl/cq_dispatch_loader.v
rtl/cq_dispatcher.v
rtl/cq_stab_rom.v
rtl/cq_edge_support.v
rtl/cq_engine_tables.v
rtl/cq_uf_merge.v
rtl/cq_engine_scrub.v
rtl/cq_engine_scan.v
rtl/cq_engine_fusion.v
rtl/cq_peel_bfs.v
rtl/cq_peel_forest.v
rtl/cq_peel_walk.v
rtl/cq_peeler.v
rtl/cq_cluster_engine.v
rtl/cq_commit_reorder.v
rtl/cq_frame_out.v
rtl/cq_apb_regs.v
rtl/cq_decoder.v
