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
lint_off -rule VARHIDDEN -file "*rtl/cq_flat_addr.vh" -match "*'flat_addr'"
lint_off -rule VARHIDDEN -file "*rtl/cq_engine_layout.vh" -match "*'pack_entry'"
