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
prove: smtbmc yices
cover: smtbmc yices

[script]
# The invariants of each fusion state are inductive in one step, so
# k-induction at depth 2 proves them unbounded. Four defects give unions of
# clusters of two or more and finds of up to three steps.
verilog: read_verilog -defer -formal -sv -I. cq_formal_ram_1rw.sv cq_ram_1r1w.v cq_stab_rom.v cq_formal_edge_free.sv cq_formal_peeler_free.sv cq_uf_merge.v cq_engine_tables.v cq_cluster_engine.v cq_formal_union.sv
verilog: hierarchy -top cq_formal_union -chparam D 3 -chparam CHECK_TYPE 0 -chparam MAX_DEFECTS 4 -chparam RING_SLOTS 4
slang: read_slang -I. --top cq_formal_union -G D=3 -G CHECK_TYPE=0 -G MAX_DEFECTS=4 -G RING_SLOTS=4 cq_formal_ram_1rw.sv cq_ram_1r1w.v cq_stab_rom.v cq_formal_edge_free.sv cq_formal_peeler_free.sv cq_uf_merge.v cq_engine_tables.v cq_cluster_engine.v cq_formal_union.sv
prep -top cq_formal_union
flatten
delete -port cq_formal_union/obs_*
connect -set obs_state dut.state
connect -set obs_cur_tag dut.cur_tag
connect -set obs_def_count dut.def_count
connect -set obs_rounds dut.win_rounds
connect -set obs_fu_idx dut.fu_idx
connect -set obs_fu_len dut.fu_len
connect -set obs_fu_node dut.fu_node
connect -set obs_fu_mask dut.fu_mask
connect -set obs_fu_hint dut.fu_hint
connect -set obs_fu_bnd dut.fu_bnd
connect -set obs_fu_other dut.fu_other
connect -set obs_pick_bnd dut.pick_bnd
connect -set obs_pick_other dut.pick_other
connect -set obs_walk_cur dut.walk_cur
connect -set obs_root_a dut.root_a
connect -set obs_root_b dut.root_b
connect -set obs_entry_a dut.entry_a
connect -set obs_entry_b dut.entry_b
connect -set obs_ptr_m dut.ptr_m
connect -set obs_winner dut.winner
connect -set obs_loser dut.loser
connect -set obs_rsp_grow dut.edge_rsp_grow
connect -set obs_cl_en dut.cl_en
connect -set obs_cl_we dut.cl_we
connect -set obs_cl_wdata dut.cl_wdata
connect -set obs_cl_rdata dut.cl_rdata
connect -set obs_node_en dut.node_en
connect -set obs_node_we dut.node_we
connect -set obs_node_rdata dut.node_rdata
connect -set obs_fl_rdata dut.fl_rdata
connect -set obs_cl_table dut.u_tables.u_cluster_table.visible
connect -set obs_node_table dut.u_tables.u_node_table.visible
connect -set obs_fusion_list dut.u_tables.u_fusion_list.visible
opt_clean
memory_map -formal
opt -full
techmap
opt -fast
setundef -anyseq

[files]
cq_formal_union.sv
cq_formal_ram_1rw.sv
cq_formal_edge_free.sv
cq_formal_peeler_free.sv
../rtl/cq_ram_1r1w.v
../rtl/cq_stab_rom.v
../rtl/cq_uf_merge.v
../rtl/cq_engine_tables.v
../rtl/cq_cluster_engine.v
../rtl/cq_defs.vh
../rtl/cq_geometry.vh
../rtl/cq_engine_layout.vh
