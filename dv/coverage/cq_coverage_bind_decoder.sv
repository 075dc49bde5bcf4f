// ============================================================================
// cq_coverage_bind_decoder.sv : coverage dump in the decoder's testbench
// ============================================================================

bind cq_decoder cq_coverage_dump u_coverage_dump ();
