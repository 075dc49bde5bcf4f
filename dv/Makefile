# ============================================================================
# Makefile : top-level and engine-slice testbenches
# ============================================================================
DV_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ROOT    := $(abspath $(DV_DIR)/..)
BUILD   ?= $(ROOT)/build/dv

include $(ROOT)/tools/tools.mk

# ----------------------------------------------------------------------------
# Tools and options
# ----------------------------------------------------------------------------
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
MAKEFLAGS += --jobs=$(JOBS) --no-print-directory

# The harness compiles at -O2 for any host, so -march=native is never given.
# Verilator's slow code (construction, initial and settle) runs once and is
# compiled at -O0. The -O2 goes in OPT_FAST, not in -CFLAGS, which would
# override OPT_SLOW; only the simulator's builds take it in -CFLAGS.
CXX_OPT   := -O2
VFLAGS    := --cc --exe --build -Wno-fatal --assert -x-assign unique --x-initial unique \
             --build-jobs 4 -MAKEFLAGS "OPT_FAST=$(CXX_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(CXX_OPT)"
RUN_FLAGS := +verilator+rand+reset+2 +cases=$(DV_DIR)/tests/cases

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
RTL_LIST     := $(ROOT)/rtl/cq_decoder.f
RTL_FILES     = $(addprefix $(ROOT)/,$(filter rtl/%.v,$(shell cat $(RTL_LIST) 2>/dev/null)))

# Bound checkers from the designers, all of them unless listed here with a reason
CHECKERS_EXCLUDED :=
CHECKERS      = $(filter-out $(addprefix $(DV_DIR)/checkers/,$(CHECKERS_EXCLUDED)), \
                  $(sort $(wildcard $(DV_DIR)/checkers/*.sv)))

MODEL_SRCS    = $(filter-out %/cq_model_test.cpp %/cq_case_search.cpp,$(wildcard $(DV_DIR)/model/*.cpp))
MODEL_HDRS    = $(wildcard $(DV_DIR)/model/*.h)
TB_SRCS      := $(DV_DIR)/tb/bench.cpp $(DV_DIR)/tb/tests.cpp
TB_HDRS      := $(DV_DIR)/tb/bench.h $(DV_DIR)/tb/bits.h $(ROOT)/include/cq_regs.h
ENGINE_SRCS  := $(DV_DIR)/engine/tb_engine.cpp
ENGINE_HDRS  := $(DV_DIR)/tb/bits.h

CXX_INCLUDES := -I$(DV_DIR)/model -I$(DV_DIR)/tb -I$(ROOT)/include

# ----------------------------------------------------------------------------
# Shared objects
# ----------------------------------------------------------------------------
# The Verilator runtime and the model do not depend on the configuration, so
# they are compiled once into one archive that every top-level and engine
# build links, in place of its own copies. The runtime takes the flags of
# Verilator's own makefile. Coverage is on in the covergroup runtime, whose
# symbols only the coverage builds pull from the archive.
VERILATOR_ROOT_DIR := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
COMMON_DIR      := $(BUILD)/common
COMMON_LIB      := $(COMMON_DIR)/libcq_common.a
RUNTIME_OBJS    := verilated verilated_dpi verilated_threads verilated_cov verilated_covergroup
COMMON_OBJS      = $(addsuffix .o,$(RUNTIME_OBJS) $(basename $(notdir $(MODEL_SRCS))))
COMMON_MAKEFLAGS = VERILATOR_ROOT=$(VERILATOR_ROOT_DIR) VM_COVERAGE=1 VM_SC=0 VM_TIMING=0 VM_TRACE=0 \
                   VM_TRACE_FST=0 VM_TRACE_VCD=0 VM_TRACE_SAIF=0 VM_VPI=0 VM_PARALLEL_BUILDS=1 \
                   OPT_FAST=$(CXX_OPT) OPT_GLOBAL=$(CXX_OPT) VM_USER_CFLAGS="-std=c++17 $(CXX_INCLUDES)" \
                   VPATH="$(DV_DIR)/model $(VERILATOR_ROOT_DIR)/include $(VERILATOR_ROOT_DIR)/include/vltstd"

# Builds that link the archive leave out their own runtime objects
COMMON_VFLAGS    = -MAKEFLAGS "VM_GLOBAL_FAST= VM_GLOBAL_SLOW=" $(COMMON_LIB)

# Builds whose runs take well under a minute compile their fast code at -O1.
# On top_d17x that takes 40 s less compile time than -O2, and the runs take
# about a fifth longer.
LOW_OPT_BUILDS  := top_d17x top_d5x top_d5z-m32 top_d5z-e1 top_d5z-r16 engine_d5z engine_d5z-m32
build_opt        = $(if $(filter $(1),$(LOW_OPT_BUILDS)),-MAKEFLAGS "OPT_FAST=-O1")

# ----------------------------------------------------------------------------
# Build configurations
# ----------------------------------------------------------------------------
# A name holds D and the check type (d17z, d5x), and optionally -m32 for a
# defect limit of 32, -e1 for one engine and -r16 for sixteen ring slots.
TOP_CONFIGS    := d5z d5x d17z d17x d5z-m32 d5z-e1 d5z-r16
SIM_CONFIGS    := d5z d17z
ENGINE_CONFIGS := d5z d17z d5z-m32
cfg_d   = $(if $(findstring d17,$(1)),17,5)
cfg_ct  = $(if $(findstring x,$(1)),1,0)
cfg_m   = $(if $(findstring -m32,$(1)),32,1024)
cfg_e   = $(if $(findstring -e1,$(1)),1,4)
cfg_r   = $(if $(findstring -r16,$(1)),16,8)

# Parameter and define flags of one configuration
define cfg_flags
-GD=$(call cfg_d,$(1)) -GCHECK_TYPE=$(call cfg_ct,$(1)) -GMAX_DEFECTS=$(call cfg_m,$(1)) \
  $(if $(filter engine,$(2)),,-GNUM_ENGINES=$(call cfg_e,$(1)) -GRING_SLOTS=$(call cfg_r,$(1))) \
  -CFLAGS "-std=c++17 $(CXX_INCLUDES) -DCQ_D=$(call cfg_d,$(1)) -DCQ_CHECK_TYPE=$(call cfg_ct,$(1)) \
  -DCQ_MAX_DEFECTS=$(call cfg_m,$(1)) -DCQ_NUM_ENGINES=$(call cfg_e,$(1)) -DCQ_RING_SLOTS=$(call cfg_r,$(1))"
endef

# Coverage builds: line coverage and the cover points, whose runs in make
# test give the coverage report its data (dv/coverage)
COVERAGE_CONFIGS ?= d5z d5x d17z d5z-m32
COVERAGE_DUMP    := $(addprefix $(DV_DIR)/coverage/,cq_coverage_dump.sv cq_coverage_dump.cpp cq_coverage_bind_decoder.sv)
cfg_coverage      = $(if $(filter $(1),$(COVERAGE_CONFIGS)),--coverage-line --coverage-user $(COVERAGE_DUMP))

TOP_BIN    = $(BUILD)/top_$(1)/Vcq_decoder
ENGINE_BIN = $(BUILD)/engine_$(1)/Vcq_cluster_engine
SIM_BIN    = $(BUILD)/sim_$(1)/Vcq_decoder

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
define top_build
$(call TOP_BIN,$(1)): $(RTL_LIST) $$(RTL_FILES) $$(CHECKERS) $(TB_SRCS) $(TB_HDRS) $$(MODEL_HDRS) $(COMMON_LIB) \
                      $(if $(call cfg_coverage,$(1)),$(COVERAGE_DUMP))
	@mkdir -p $(BUILD)/top_$(1)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) $(call cfg_coverage,$(1)) --top-module cq_decoder --Mdir $(BUILD)/top_$(1) \
	  $(call cfg_flags,$(1)) -f $(RTL_LIST) $$(CHECKERS) $(TB_SRCS) $$(COMMON_VFLAGS) $$(call build_opt,top_$(1)) \
	  > $(BUILD)/top_$(1).build.log 2>&1 || (tail -40 $(BUILD)/top_$(1).build.log; exit 1)
endef

define engine_build
$(call ENGINE_BIN,$(1)): $(RTL_LIST) $$(RTL_FILES) $$(CHECKERS) $(ENGINE_SRCS) $(ENGINE_HDRS) $$(MODEL_HDRS) $(COMMON_LIB)
	@mkdir -p $(BUILD)/engine_$(1)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) --top-module cq_cluster_engine --Mdir $(BUILD)/engine_$(1) \
	  $(call cfg_flags,$(1),engine) -f $(RTL_LIST) $$(CHECKERS) $(ENGINE_SRCS) $$(COMMON_VFLAGS) $$(call build_opt,engine_$(1)) \
	  > $(BUILD)/engine_$(1).build.log 2>&1 || (tail -40 $(BUILD)/engine_$(1).build.log; exit 1)
endef

# The same top-level testbench built by the simulator
define sim_build
$(call SIM_BIN,$(1)): $(RTL_LIST) $$(RTL_FILES) $$(CHECKERS) $(TB_SRCS) $(TB_HDRS) $$(MODEL_SRCS) $$(MODEL_HDRS)
	@mkdir -p $(BUILD)/sim_$(1)
	cd $(ROOT) && $(SIM_VERILATE) $(VFLAGS) --top-module cq_decoder --Mdir $(BUILD)/sim_$(1) \
	  -CFLAGS $(CXX_OPT) $(call cfg_flags,$(1)) -f $(RTL_LIST) $$(CHECKERS) $(TB_SRCS) $$(MODEL_SRCS) \
	  > $(BUILD)/sim_$(1).build.log 2>&1 || (tail -40 $(BUILD)/sim_$(1).build.log; exit 1)
endef

$(foreach c,$(TOP_CONFIGS),$(eval $(call top_build,$(c))))
$(foreach c,$(ENGINE_CONFIGS),$(eval $(call engine_build,$(c))))
$(foreach c,$(SIM_CONFIGS),$(eval $(call sim_build,$(c))))

$(COMMON_LIB): $(MODEL_SRCS) $(MODEL_HDRS)
	mkdir -p $(COMMON_DIR) && $(MAKE) -C $(COMMON_DIR) -f $(VERILATOR_ROOT_DIR)/include/verilated.mk $(COMMON_MAKEFLAGS) $(COMMON_OBJS) \
	  > $(BUILD)/common.build.log 2>&1 || (tail -40 $(BUILD)/common.build.log; exit 1)
	cd $(COMMON_DIR) && rm -f $@ && $(AR) rcs $@ $(COMMON_OBJS)

.PHONY: build build-top build-engine build-sim
build-top: $(foreach c,$(TOP_CONFIGS),$(call TOP_BIN,$(c)))
build-engine: $(foreach c,$(ENGINE_CONFIGS),$(call ENGINE_BIN,$(c)))
build-sim: $(foreach c,$(SIM_CONFIGS),$(call SIM_BIN,$(c)))
build: build-top build-engine build-sim

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# Each run writes its log and never stops make, so every test runs and the
# summary decides. A run is named KIND_CONFIG_TEST, with .sN for seed N.
TOP_TESTS := random_paced random_b2b budget core_edge_chain corner_cluster final_round_positions final_seams \
             final_seams_after_reset short_after_long output_stall out_of_order lengths \
             reset_mid_traffic reset_apb_first_cycle reset_storm protocol enable_toggle weight_write overflow mixed cases ring_status \
             overflow_boundary registers reset_first_beat reset_one_cycle defect_limit

# overflow_boundary and registers need windows that can pass the defect limit,
# so they run at D = 17 and in the -m32 build only. seam_overflow runs a case
# file written for the -m32 build, in that build alone. The simulator runs two
# tests of its own build, d17z included, which builds in seconds.
RUNS := top_d5z_all top_d5x_all \
        top_d5z-m32_all top_d5z-e1_all top_d5z-r16_all top_d5z_seq_wrap \
        $(addprefix top_d17z_,$(TOP_TESTS)) \
        top_d17z_random_b2b.s2 top_d17z_random_b2b.s3 top_d17z_random_paced.s2 \
        top_d17z_mixed.s2 top_d17z_mixed.s3 top_d17z_mixed.s4 \
        top_d17z_smoke top_d5z-m32_overflow_boundary top_d5z-m32_registers top_d5z-m32_seam_overflow \
        top_d17x_random_paced top_d17x_final_round_positions \
        sim_d5z_smoke sim_d17z_random_paced \
        engine_d5z_all engine_d5z-m32_all engine_d17z_all engine_d17z_tags.s2 engine_d17z_budget

run_base = $(firstword $(subst ., ,$(1)))
run_seed = $(patsubst s%,%,$(word 2,$(subst ., ,$(1))))
run_cfg  = $(word 2,$(subst _, ,$(call run_base,$(1))))
run_kind = $(word 1,$(subst _, ,$(1)))
run_test = $(patsubst $(call run_kind,$(1))_$(call run_cfg,$(1))_%,%,$(call run_base,$(1)))
run_bin  = $(call $(if $(filter top,$(call run_kind,$(1))),TOP_BIN,$(if $(filter sim,$(call run_kind,$(1))),SIM_BIN,ENGINE_BIN)),$(call run_cfg,$(1)))
run_args = $(if $(call run_seed,$(1)),+seed=$(call run_seed,$(1)),$(SEED_ARG))

SEED_ARG = $(if $(SEED),+seed=$(SEED))
EXTRA   ?=

define run_rule
$(BUILD)/logs/$(1).log: $(call run_bin,$(1)) FORCE
	@mkdir -p $(BUILD)/logs
	@rm -rf $(BUILD)/coverage/$(1) && mkdir -p $(BUILD)/coverage/$(1)
	@echo "run $(1)"
	@cd $(BUILD)/logs && CQ_COVERAGE_PREFIX=$(BUILD)/coverage/$(1)/coverage timeout 900 $(call run_bin,$(1)) \
	  $(RUN_FLAGS) +test=$(call run_test,$(1)) $(call run_args,$(1)) $(EXTRA) > $$@ 2>&1; echo "exit $$$$?" >> $$@
	@grep -E '^(PASS|FAIL) ' $$@ | sed 's/^/  $(1): /' || true

.PHONY: run-$(1)
run-$(1): $(BUILD)/logs/$(1).log
	@$(DV_DIR)/summary.sh $$<
endef

# The all runs of d5z and d5x begin with the smoke test, on the same build and
# seed and with a model and context of its own, so make test leaves out the
# smoke runs of those builds, which test-smoke keeps.
SMOKE_RUNS := top_d5z_smoke top_d5x_smoke

$(foreach r,$(RUNS) $(SMOKE_RUNS),$(eval $(call run_rule,$(r))))

# ASAP7 RAM views on the macro models, whose read data is valid for one
# cycle only
RAM_BIN     := $(BUILD)/ram/Vtb_ram_views
RAM_SOURCES  = $(DV_DIR)/ram/tb_ram_views.sv $(wildcard $(ROOT)/rtl/asap7/*.v) $(wildcard $(DV_DIR)/models/*.v)

$(RAM_BIN): $(RAM_SOURCES) $(ROOT)/rtl/cq_ram_tiling.vh
	@mkdir -p $(BUILD)/ram
	cd $(ROOT) && $(VERILATOR) --binary --timing -Wno-fatal -x-assign unique --x-initial unique \
	  --build-jobs 4 -Irtl --top-module tb_ram_views --Mdir $(BUILD)/ram $(RAM_SOURCES) \
	  > $(BUILD)/ram.build.log 2>&1 || (tail -40 $(BUILD)/ram.build.log; exit 1)

$(BUILD)/logs/ram_views.log: $(RAM_BIN) FORCE
	@mkdir -p $(BUILD)/logs
	@echo "run ram_views"
	@cd $(BUILD)/logs && timeout 300 $(RAM_BIN) +verilator+rand+reset+2 > $@ 2>&1; echo "exit $$?" >> $@
	@grep -E '^(PASS|FAIL) ' $@ | sed 's/^/  ram_views: /' || true

FORCE:

# ----------------------------------------------------------------------------
# Entry points
# ----------------------------------------------------------------------------
.PHONY: test test-top test-engine test-sim clean

# D = 17 builds are the longest, so their runs are listed first and start first
RUNS_D17   := $(foreach r,$(RUNS),$(if $(findstring _d17,$(r)),$(r)))
RUNS_ORDER := $(RUNS_D17) $(filter-out $(RUNS_D17),$(RUNS))

test: $(foreach r,$(RUNS_ORDER),$(BUILD)/logs/$(r).log) $(BUILD)/logs/ram_views.log
	@$(DV_DIR)/summary.sh $^

test-top: $(foreach r,$(filter top_%,$(RUNS)),$(BUILD)/logs/$(r).log)
	@$(DV_DIR)/summary.sh $^

test-engine: $(foreach r,$(filter engine_%,$(RUNS)),$(BUILD)/logs/$(r).log)
	@$(DV_DIR)/summary.sh $^

# Per-test shortcuts: make test-NAME runs one top-level test at D = 17
$(foreach t,$(TOP_TESTS),$(eval test-$(t): run-top_d17z_$(t)))
test-smoke: run-top_d5z_smoke run-top_d5x_smoke

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
# The runs whose data the coverage report merges: every test of the default
# and smoke groups in the coverage builds, and at the defect limit of 32 the
# seam overflow case alone. The D = 17 runs of the limits group and the
# further seeds write data too, which is not merged.
COVERAGE_RUNS := top_d5z_all top_d5x_all top_d17z_smoke \
                 $(addprefix top_d17z_,$(filter-out overflow_boundary registers,$(TOP_TESTS))) \
                 top_d5z-m32_seam_overflow
COVERAGE_LOGS := $(foreach r,$(COVERAGE_RUNS),$(BUILD)/logs/$(r).log)

.PHONY: coverage-runs coverage-check
coverage-runs: $(COVERAGE_LOGS)
	@$(DV_DIR)/summary.sh $^

coverage-check:
	@$(DV_DIR)/summary.sh $(COVERAGE_LOGS)

# ----------------------------------------------------------------------------
# Cycle budget
# ----------------------------------------------------------------------------
# The engine runs again with +window_counts, which prints the model's counts
# and the cycles of every peeled window beside the engine checker's counts.
BUDGET_RUNS := engine_d5z_all engine_d5z-m32_all engine_d17z_all engine_d17z_budget

define budget_rule
$(BUILD)/budget/$(1).log: $(call run_bin,$(1)) FORCE
	@mkdir -p $(BUILD)/budget
	@echo "run $(1) with window counts"
	@cd $(BUILD)/budget && timeout 900 $(call run_bin,$(1)) $(RUN_FLAGS) +test=$(call run_test,$(1)) \
	  $(call run_args,$(1)) +window_counts > $$@ 2>&1; echo "exit $$$$?" >> $$@
endef

$(foreach r,$(BUDGET_RUNS),$(eval $(call budget_rule,$(r))))

.PHONY: engine-budget
engine-budget: $(foreach r,$(BUDGET_RUNS),$(BUILD)/budget/$(r).log)
	@$(DV_DIR)/summary.sh $^
	@python3 $(DV_DIR)/engine/budget_report.py $^

# ----------------------------------------------------------------------------
# The simulator, through its Verilator-compatible front end
# ----------------------------------------------------------------------------
SIM_TEST ?= smoke
SIM_CFG  ?= d5z
SIM_DIR  := $(BUILD)/sim_$(SIM_CFG)

test-sim:
	@mkdir -p $(SIM_DIR)
	cd $(ROOT) && $(SIM_VERILATE) $(VFLAGS) --top-module cq_decoder --Mdir $(SIM_DIR) \
	  -CFLAGS $(CXX_OPT) $(call cfg_flags,$(SIM_CFG),top) -f $(RTL_LIST) $(CHECKERS) $(TB_SRCS) $(MODEL_SRCS) \
	  > $(SIM_DIR)/build.log 2>&1 || (tail -40 $(SIM_DIR)/build.log; exit 1)
	cd $(SIM_DIR) && $(SIM_DIR)/Vcq_decoder $(RUN_FLAGS) +test=$(SIM_TEST) $(SEED_ARG) $(EXTRA) > $(SIM_DIR)/run.log 2>&1; \
	  echo "exit $$?" >> $(SIM_DIR)/run.log
	@$(DV_DIR)/summary.sh $(SIM_DIR)/run.log

clean:
	rm -rf $(BUILD)
