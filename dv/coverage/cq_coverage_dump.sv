// ============================================================================
// cq_coverage_dump.sv : coverage file written at the end of each model
// ============================================================================
// The testbench makes a new context for every test, so the counts are
// written from the model's own final block before the context goes away.

module cq_coverage_dump;

  import "DPI-C" context function void cq_coverage_write();

  final cq_coverage_write();

endmodule

bind cq_decoder cq_coverage_dump u_coverage_dump ();
