// ============================================================================
// cq_coverage_bind_bposd.sv : coverage dump in the BP+OSD testbench
// ============================================================================

bind cq_bposd cq_coverage_dump u_coverage_dump ();
