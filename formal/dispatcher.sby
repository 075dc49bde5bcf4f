# ============================================================================
# dispatcher.sby : dispatcher slot rules proof at distance 3
# ============================================================================

[tasks]
bmc verilog
cover verilog
slang_bmc bmc slang
slang_cover cover slang

[options]
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 26

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
# A B window is dispatched at step 19 and a slot is reused at step 24, so
# the cover stops at 26 and the proof runs to 30. A seam released at the
# next core's commit is first reached at step 33 and a last seam released
# at its own commit at step 24, so the proof does not reach the first.
verilog: read_verilog -formal -sv -I. cq_ram_1r1w.v cq_dispatch_slots.v cq_dispatch_art.v cq_dispatch_loader.v cq_dispatcher.v cq_formal_dispatcher.sv
verilog: chparam -set D 3 -set NUM_ENGINES 2 -set MAX_DEFECTS 8 -set RING_SLOTS 4 cq_formal_dispatcher
slang: read_slang -I. --top cq_formal_dispatcher -G D=3 -G NUM_ENGINES=2 -G MAX_DEFECTS=8 -G RING_SLOTS=4 cq_ram_1r1w.v cq_dispatch_slots.v cq_dispatch_art.v cq_dispatch_loader.v cq_dispatcher.v cq_formal_dispatcher.sv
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
../rtl/cq_dispatch_slots.v
../rtl/cq_dispatch_art.v
../rtl/cq_dispatch_loader.v
../rtl/cq_dispatcher.v
../rtl/cq_defs.vh
