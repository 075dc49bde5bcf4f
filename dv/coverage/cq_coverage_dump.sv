// ============================================================================
// cq_coverage_dump.sv : coverage file written at the end of each model
// ============================================================================
// The testbenches make a new context for every test, so the counts are
// written from the model's own final block before the context goes away.
// Exactly one instance is bound per model, by cq_coverage_bind_*.sv.

module cq_coverage_dump;

  import "DPI-C" context function void cq_coverage_write();

  final cq_coverage_write();

endmodule
