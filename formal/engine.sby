# ============================================================================
# engine.sby : union-find table invariants at distance 3
# ============================================================================

[tasks]
bmc verilog
cover verilog
slang_bmc bmc slang
slang_cover cover slang

[options]
bmc: mode bmc
bmc: depth 48
cover: mode cover
cover: depth 52

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
# Windows are limited to three rounds and three defects, and the peeler has
# free outputs, so that depth 48 fits the time budget. Depth 48 covers the
# tag pass after reset, the first load and its first list scan. The nets of
# the peeler outputs that reach the tables are driven from free inputs, the
# same in both front ends. Its result outputs reach no property.
verilog: read_verilog -defer -formal -sv -I. cq_ram_1rw.v cq_ram_1r1w.v cq_stab_rom.v cq_edge_support.v cq_formal_peeler_free.sv cq_uf_merge.v cq_engine_scrub.v cq_engine_scan.v cq_engine_fusion.v cq_engine_tables.v cq_cluster_engine.v cq_formal_engine.sv
verilog: hierarchy -top cq_formal_engine -chparam D 3 -chparam CHECK_TYPE 0 -chparam MAX_DEFECTS 8 -chparam RING_SLOTS 4 -chparam PROOF_ROUNDS 3 -chparam PROOF_DEFECTS 3
slang: read_slang -I. --top cq_formal_engine -G D=3 -G CHECK_TYPE=0 -G MAX_DEFECTS=8 -G RING_SLOTS=4 -G PROOF_ROUNDS=3 -G PROOF_DEFECTS=3 cq_ram_1rw.v cq_ram_1r1w.v cq_stab_rom.v cq_edge_support.v cq_formal_peeler_free.sv cq_uf_merge.v cq_engine_scrub.v cq_engine_scan.v cq_engine_fusion.v cq_engine_tables.v cq_cluster_engine.v cq_formal_engine.sv
prep -top cq_formal_engine
flatten
delete -port cq_formal_engine/obs_*
connect -set obs_state dut.state_reg
connect -set obs_cur_tag dut.cur_tag
connect -set obs_def_count dut.def_count
connect -set obs_cl_en dut.cl_en
connect -set obs_cl_we dut.cl_we
connect -set obs_cl_addr dut.cl_addr
connect -set obs_cl_wdata dut.cl_wdata
connect -set obs_node_en dut.node_en
connect -set obs_node_we dut.node_we
connect -set obs_node_addr dut.node_addr_sel
connect -set obs_node_wdata dut.node_wdata
connect -set obs_node_rdata dut.node_rdata
connect -set dut.peel_busy free_busy
connect -set dut.peel_done free_done
connect -set dut.peel_cl_rd_en free_cl_en
connect -set dut.peel_cl_rd_addr free_cl_addr
connect -set dut.peel_edge_rd_en free_edge_en
connect -set dut.peel_edge_rd_node free_edge_node
connect -set dut.peel_link_wr_en free_link_we
connect -set dut.peel_link_wr_addr free_link_waddr
connect -set dut.peel_link_wr_data free_link_wdata
connect -set dut.peel_link_rd_en free_link_re
connect -set dut.peel_link_rd_addr free_link_raddr
opt_clean
memory_map -formal
opt -full
techmap
opt -fast
setundef -anyseq

[files]
cq_formal_engine.sv
../rtl/cq_ram_1rw.v
../rtl/cq_ram_1r1w.v
../rtl/cq_stab_rom.v
../rtl/cq_edge_support.v
cq_formal_peeler_free.sv
../rtl/cq_uf_merge.v
../rtl/cq_engine_scrub.v
../rtl/cq_engine_scan.v
../rtl/cq_engine_fusion.v
../rtl/cq_engine_tables.v
../rtl/cq_cluster_engine.v
../rtl/cq_defs.vh
../rtl/cq_geometry.vh
../rtl/cq_engine_layout.vh
../rtl/cq_flat_addr.vh
