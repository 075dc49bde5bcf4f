# ============================================================================
# credit.sby : round credit, former and round FIFOs at depth 4
# ============================================================================

[tasks]
bmc verilog main
limit verilog held
cover verilog main
slang_bmc bmc slang slang_main
slang_limit limit slang slang_held
slang_cover cover slang slang_main

[options]
bmc: mode bmc
bmc: depth 16
limit: mode bmc
limit: depth 16
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc yices
limit: smtbmc yices
cover: smtbmc yices

[script]
# Bounded at 16 cycles from reset, because pdr did not converge in runs of
# 5 to 10 minutes, with and without the word order. The fullest FIFO that
# the reservations allow, depth + 3 words after four experiments of which
# three were aborted, is first reached at step 15 by the cover, so the bound
# includes it. Draining and refilling after it are checked only in
# simulation. The limit task fails at step 9 on the RTL.
verilog: read_verilog -defer -formal -sv -I. cq_ram_1r1w.v cq_seq_parity.v cq_seq_syndrome.v cq_seq_round_fifo.v cq_formal_credit.sv
main: hierarchy -top cq_formal_credit -chparam D 3 -chparam ROUND_DEPTH 4
held: hierarchy -top cq_formal_credit -chparam D 3 -chparam ROUND_DEPTH 4 -chparam HOLD_LIMIT 1
slang_main: read_slang -I. --top cq_formal_credit -G D=3 -G ROUND_DEPTH=4 cq_ram_1r1w.v cq_seq_parity.v cq_seq_syndrome.v cq_seq_round_fifo.v cq_formal_credit.sv
slang_held: read_slang -I. --top cq_formal_credit -G D=3 -G ROUND_DEPTH=4 -G HOLD_LIMIT=1 cq_ram_1r1w.v cq_seq_parity.v cq_seq_syndrome.v cq_seq_round_fifo.v cq_formal_credit.sv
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
