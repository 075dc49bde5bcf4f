# ============================================================================
# queue.sby : timed queue release, order and flush at depth 4
# ============================================================================

[tasks]
prove verilog order
time verilog timing
cover verilog order
slang_prove prove slang slang_order
slang_time time slang slang_timing
slang_cover cover slang slang_order

[options]
prove: mode prove
time: mode prove
time: depth 2
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
time: smtbmc yices
cover: btor btormc

[script]
# The prove task shows order, flush and occupancy with pdr. The timestamp
# compares defeat pdr, so the time task proves the release time by
# k-induction, which at depth 2 needs only the time base and the due flag
# invariants stated in the harness. The count starts 6 cycles before it
# wraps, so the covers pass the wrap.
verilog: read_verilog -formal -sv -I. cq_ram_1r1w.v cq_seq_timed_queue.v cq_formal_queue.sv
order: chparam -set D 3 -set QUEUE_DEPTH 4 cq_formal_queue
timing: chparam -set D 3 -set QUEUE_DEPTH 4 -set TIMING 1 cq_formal_queue
slang_order: read_slang -I. --top cq_formal_queue -G D=3 -G QUEUE_DEPTH=4 cq_ram_1r1w.v cq_seq_timed_queue.v cq_formal_queue.sv
slang_timing: read_slang -I. --top cq_formal_queue -G D=3 -G QUEUE_DEPTH=4 -G TIMING=1 cq_ram_1r1w.v cq_seq_timed_queue.v cq_formal_queue.sv
prep -top cq_formal_queue
flatten
delete -port cq_formal_queue/obs_*
connect -set obs_head_valid dut.slot_valid_reg[0]
connect -set obs_head_time dut.head_time
connect -set obs_head_due dut.head_due_reg
connect -set obs_now_plus1 dut.now_plus1_reg
connect -set obs_now_plus2 dut.now_plus2_reg
connect -set obs_out_fresh dut.out_fresh_reg
connect -set obs_dropped dut.dropped
opt_clean
memory_map -formal
rename -hide w:*[*]
opt -full
techmap
opt -fast
setundef -anyseq

[files]
cq_formal_queue.sv
../rtl/cq_ram_1r1w.v
../rtl/cq_seq_timed_queue.v
../rtl/cq_seq_defs.vh
../rtl/cq_seq_time.vh
