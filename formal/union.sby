# ============================================================================
# union.sby : union-find invariants of the fusion steps at distance 3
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
cover: depth 8

[engines]
# Yices took over three times as long as bitwuzla on the induction step.
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
# The invariants of each fusion state are inductive in one step, so
# k-induction at depth 2 proves them unbounded. Four defects give unions of
# clusters of two or more and finds of up to three steps.
verilog: read_verilog -defer -formal -sv -I. cq_stab_rom.v cq_uf_merge.v cq_engine_fusion.v cq_formal_union.sv
verilog: hierarchy -top cq_formal_union -chparam D 3 -chparam CHECK_TYPE 0 -chparam MAX_DEFECTS 4 -chparam RING_SLOTS 4
slang: read_slang -I. --top cq_formal_union -G D=3 -G CHECK_TYPE=0 -G MAX_DEFECTS=4 -G RING_SLOTS=4 cq_stab_rom.v cq_uf_merge.v cq_engine_fusion.v cq_formal_union.sv
prep -top cq_formal_union
flatten
delete -port cq_formal_union/obs_*
connect -set obs_state dut.state_reg
connect -set obs_fu_idx dut.fu_idx_reg
connect -set obs_pre_entry dut.pre_entry_reg
connect -set obs_fetch_pending dut.fetch_pending_reg
connect -set obs_fetch_data dut.fetch_data_reg
connect -set obs_fu_node dut.fu_node_reg
connect -set obs_fu_mask dut.fu_mask_reg
connect -set obs_fu_hint dut.fu_hint_reg
connect -set obs_fu_bnd dut.fu_bnd_reg
connect -set obs_fu_other dut.fu_other_reg
connect -set obs_walk dut.walk_reg
connect -set obs_ptr dut.ptr_reg
connect -set obs_root_a dut.root_a_reg
connect -set obs_root_b dut.root_b_reg
connect -set obs_entry_a dut.entry_a_reg
connect -set obs_entry_b dut.entry_b_reg
connect -set obs_winner dut.winner
connect -set obs_loser dut.loser
connect -set obs_pick_bnd dut.pick_bnd
connect -set obs_pick_other dut.pick_other
opt_clean
memory_map -formal
opt -full
techmap
opt -fast
setundef -anyseq

[files]
cq_formal_union.sv
../rtl/cq_stab_rom.v
../rtl/cq_uf_merge.v
../rtl/cq_engine_fusion.v
../rtl/cq_defs.vh
../rtl/cq_geometry.vh
../rtl/cq_engine_layout.vh
../rtl/cq_flat_addr.vh
