# ============================================================================
# slots_reset.sby : slot release rules from reset at distance 3
# ============================================================================

[tasks]
prove verilog
cover verilog
slang_prove prove slang
slang_cover cover slang

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 10

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
# The slot table is reset in the first cycle and the ring starts empty. The
# base case shows that the reset state meets the ring invariants, and the
# step is the one of slots.sby, so k-induction at depth 2 proves the
# release rules unbounded from reset, the release of a seam at the commit
# of the next core included. The cover reaches that release from reset in
# 7 steps.
verilog: read_verilog -formal -sv -I. cq_dispatch_slots.v cq_formal_slots.sv
verilog: chparam -set D 3 -set MAX_DEFECTS 8 -set RING_SLOTS 4 -set FROM_RESET 1 cq_formal_slots
slang: read_slang -I. --top cq_formal_slots -G D=3 -G MAX_DEFECTS=8 -G RING_SLOTS=4 -G FROM_RESET=1 cq_dispatch_slots.v cq_formal_slots.sv
prep -top cq_formal_slots
flatten
delete -port cq_formal_slots/obs_*
connect -set obs_committed dut.slot_committed_reg
opt_clean
memory_map -formal
opt -full
techmap
opt -fast
setundef -anyseq

[files]
cq_formal_slots.sv
../rtl/cq_dispatch_slots.v
../rtl/cq_defs.vh
