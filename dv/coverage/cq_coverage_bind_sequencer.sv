// ============================================================================
// cq_coverage_bind_sequencer.sv : coverage dump in the sequencer's testbench
// ============================================================================

bind cq_sequencer cq_coverage_dump u_coverage_dump ();
