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
# The harness tries every subset of the columns, so K_MAX stays small. With
# pdr, K_MAX = 3 at R_MAX = 3 and K_MAX = 2 at R_MAX = 4 passed in 8 to 10
# minutes on a loaded machine, and K_MAX = 4 at R_MAX = 4 or 6 and K_MAX = 3
# at R_MAX = 4 did not finish in 15 minutes, so the CI proof runs the
# smallest array.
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
