# ============================================================================
# frame.sby : result order and summary queues at distance 3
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
verilog: read_verilog -formal -sv -I. cq_seq_frame.v cq_formal_frame.sv
verilog: chparam -set D 3 cq_formal_frame
slang: read_slang -I. --top cq_formal_frame -G D=3 cq_seq_frame.v cq_formal_frame.sv
prep -top cq_formal_frame
flatten
memory_map -formal
rename -hide w:*[*]
opt -full
techmap
opt -fast
setundef -anyseq

[files]
cq_formal_frame.sv
../rtl/cq_seq_frame.v
../rtl/cq_seq_defs.vh
