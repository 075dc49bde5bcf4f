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
cover: depth 28

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
# A B window is dispatched at step 20 and a slot is reused at step 26, so
# the cover runs to 28 and the proof to 30. A seam released at the commit
# of the next core is first reached in step 36, and a proof run at depth 36
# went past the time limit. The slot table makes every release, and
# slots_reset.sby proves its release rules from reset, unbounded, that
# release included.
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
