# ============================================================================
# osd_elim.sby : OSD elimination at K_MAX = 2, R_MAX = 3
# ============================================================================

[tasks]
prove verilog
cover verilog
slang_prove prove slang
slang_cover cover slang

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
verilog: read_verilog -formal -sv -I. cq_osd_elim.v cq_formal_osd_elim.sv
verilog: chparam -set CODE 1 -set K_MAX 2 -set R_MAX 3 cq_formal_osd_elim
slang: read_slang -I. --top cq_formal_osd_elim -G CODE=1 -G K_MAX=2 -G R_MAX=3 cq_osd_elim.v cq_formal_osd_elim.sv
prep -top cq_formal_osd_elim
flatten
memory_map -formal
rename -hide w:*[*]
opt -full
techmap
opt -fast
setundef -anyseq

[files]
cq_formal_osd_elim.sv
../rtl/cq_osd_elim.v
../rtl/cq_bp_defs.vh
