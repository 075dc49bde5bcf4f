# ============================================================================
# credit.sby : round credit, former and round FIFOs at depth 4
# ============================================================================

[tasks]
prove verilog
cover verilog
slang_prove prove slang
slang_cover cover slang

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
verilog: read_verilog -defer -formal -sv -I. cq_ram_1r1w.v cq_seq_parity.v cq_seq_syndrome.v cq_seq_round_fifo.v cq_formal_credit.sv
verilog: hierarchy -top cq_formal_credit -chparam D 3 -chparam ROUND_DEPTH 4
slang: read_slang -I. --top cq_formal_credit -G D=3 -G ROUND_DEPTH=4 cq_ram_1r1w.v cq_seq_parity.v cq_seq_syndrome.v cq_seq_round_fifo.v cq_formal_credit.sv
prep -top cq_formal_credit
flatten
memory_map -formal
rename -hide w:*[*]
opt -full
techmap
opt -fast
setundef -anyseq

[files]
cq_formal_credit.sv
../rtl/cq_ram_1r1w.v
../rtl/cq_seq_parity.v
../rtl/cq_seq_syndrome.v
../rtl/cq_seq_round_fifo.v
../rtl/cq_seq_defs.vh
../rtl/cq_defs.vh
../rtl/cq_geometry.vh
