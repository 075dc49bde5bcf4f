# ============================================================================
# reorder.sby : reorder and frame output proof at distance 3
# ============================================================================

[tasks]
prove verilog
cover verilog
slang_prove prove slang
slang_cover cover slang

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
verilog: read_verilog -formal -sv -I. cq_commit_reorder.v cq_frame_out.v cq_formal_reorder.sv
verilog: chparam -set D 3 -set NUM_ENGINES 2 -set MAX_DEFECTS 8 -set RING_SLOTS 4 cq_formal_reorder
slang: read_slang -I. --top cq_formal_reorder -G D=3 -G NUM_ENGINES=2 -G MAX_DEFECTS=8 -G RING_SLOTS=4 cq_commit_reorder.v cq_frame_out.v cq_formal_reorder.sv
prep -top cq_formal_reorder
flatten
memory_map -formal
opt -full
techmap
opt -fast
setundef -anyseq

[files]
cq_formal_reorder.sv
../rtl/cq_commit_reorder.v
../rtl/cq_frame_out.v
../rtl/cq_defs.vh
