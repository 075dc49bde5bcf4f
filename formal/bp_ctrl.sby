# ============================================================================
# bp_ctrl.sby : syndrome ring and window control at W = 2, C = 1
# ============================================================================

[tasks]
prove verilog
cover verilog
slang_prove prove slang
slang_cover cover slang

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
# The engine, the OSD units and the commit unit are stubs in the harness,
# so the detector data reach no output and are removed by opt.
verilog: read_verilog -formal -sv -I. cq_bp_ingest.v cq_bp_window.v cq_formal_bp_ctrl.sv
verilog: chparam -set CODE 1 -set W 2 -set C 1 cq_formal_bp_ctrl
slang: read_slang -I. --top cq_formal_bp_ctrl -G CODE=1 -G W=2 -G C=1 cq_bp_ingest.v cq_bp_window.v cq_formal_bp_ctrl.sv
prep -top cq_formal_bp_ctrl
flatten
memory_map -formal
rename -hide w:*[*]
opt -full
techmap
opt -fast
setundef -anyseq

[files]
cq_formal_bp_ctrl.sv
../rtl/cq_bp_ingest.v
../rtl/cq_bp_window.v
../rtl/cq_bp_defs.vh
../rtl/cq_bp_code.vh
