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

// ----------------------------------------------------------------------------
// Sequencer abort request
// ----------------------------------------------------------------------------
// The abort request keeps the register's name. Verilator only renames the
// symbol in the C++ model that it writes.
lint_off -rule SYMRSVDWORD -file "*rtl/cq_seq_*.v" -match "*abort*"

// ----------------------------------------------------------------------------
// Collector inputs
// ----------------------------------------------------------------------------
// The collector counts each round deadline down from the trigger report
// instead of comparing against the time, so its time port, fixed by the top
// level, is unread. Bit 23 of a result beat is ignored by the interface.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cq_seq_collect.v" -match "*'now'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cq_seq_collect.v" -match "*'s_meas_tdata'*"
