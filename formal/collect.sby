# ============================================================================
# collect.sby : round slot order and tags at distance 3
# ============================================================================

[tasks]
bmc verilog
cover verilog
slang_bmc bmc slang
slang_cover cover slang

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
# Bounded at 16 cycles from reset, because pdr did not converge in a
# 12-minute run and step 17 of the bounded proof takes minutes on its own.
# The cover hands over tag 4 complete at step 9, so within the bound every
# slot can be allocated, closed, handed over and allocated again under a new
# tag while beats of the old tag still arrive. Longer runs, deadlines and more feedlines are checked
# only in simulation. The latest-result table is left out, because no slot
# rule reads it.
verilog: read_verilog -defer -formal -sv -I. cq_ram_1r1w.v cq_formal_table_stub.sv cq_seq_collect.v cq_formal_collect.sv
verilog: hierarchy -top cq_formal_collect -chparam D 3 -chparam NUM_FEEDLINES 2
slang: read_slang -I. --top cq_formal_collect -G D=3 -G NUM_FEEDLINES=2 cq_ram_1r1w.v cq_formal_table_stub.sv cq_seq_collect.v cq_formal_collect.sv
prep -top cq_formal_collect
flatten
delete -port cq_formal_collect/obs_*
connect -set obs_done dut.slot_done_reg
opt_clean
memory_map -formal
rename -hide w:*[*]
opt -full
techmap
opt -fast
setundef -anyseq

[files]
cq_formal_collect.sv
../rtl/cq_ram_1r1w.v
cq_formal_table_stub.sv
../rtl/cq_seq_collect.v
../rtl/cq_seq_defs.vh
