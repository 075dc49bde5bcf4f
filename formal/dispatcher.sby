# ============================================================================
# dispatcher.sby : dispatcher slot rules proof at distance 3
# ============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 30

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
# Depth 30 reaches a B window dispatch and a reused slot. The release of a
# seam at the next core's commit needs about 45 cycles and is not reached.
read_verilog -formal -sv -I. cq_ram_1r1w.v cq_dispatch_loader.v cq_dispatcher.v cq_formal_dispatcher.sv
chparam -set D 3 -set NUM_ENGINES 2 -set MAX_DEFECTS 8 -set RING_SLOTS 4 cq_formal_dispatcher
prep -top cq_formal_dispatcher
flatten
memory_map -formal
opt -full
techmap
opt -fast
setundef -anyseq

[files]
cq_formal_dispatcher.sv
../rtl/cq_ram_1r1w.v
../rtl/cq_dispatch_loader.v
../rtl/cq_dispatcher.v
../rtl/cq_defs.vh
