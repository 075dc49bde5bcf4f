// ============================================================================
// lint/verilator.vlt : Verilator lint waivers with their reasons
// ============================================================================
`verilator_config

// ----------------------------------------------------------------------------
// RAM macros
// ----------------------------------------------------------------------------
// The asap7 view is linted against port-only modules made from the macros'
// Liberty files, so their inputs are unread and their outputs undriven.
lint_off -rule UNUSEDSIGNAL -file "*/asap7_macro_stubs.v"
lint_off -rule UNDRIVEN -file "*/asap7_macro_stubs.v"
lint_off -rule DECLFILENAME -file "*/asap7_macro_stubs.v"

// ----------------------------------------------------------------------------
// Functions of the same name in parent and child modules
// ----------------------------------------------------------------------------
// A function of a child module is reported as hiding the function of the
// same name in its parent (cq_cluster_engine), although module scopes do
// not nest. The functions are local to each module.
lint_off -rule VARHIDDEN -file "*rtl/cq_peeler.v" -match "*'node_addr'"
lint_off -rule VARHIDDEN -file "*rtl/cq_peel_forest.v" -match "*'node_addr'"
lint_off -rule VARHIDDEN -file "*rtl/cq_engine_layout.vh" -match "*'pack_entry'"

// ----------------------------------------------------------------------------
// Sequencer port names
// ----------------------------------------------------------------------------
// The abort pulse keeps the name the top level gives it. The name is also a
// C++ library function, which Verilator renames in its output on its own.
lint_off -rule SYMRSVDWORD -file "*rtl/cq_seq_core.v" -match "*'abort'"
