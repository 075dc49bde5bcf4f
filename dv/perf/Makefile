# ============================================================================
# Makefile : measured throughput, latency, burst and low-weight targets
# ============================================================================
PERF_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
DV_DIR   := $(abspath $(PERF_DIR)/..)
ROOT     := $(abspath $(DV_DIR)/..)
BUILD    ?= $(ROOT)/build/perf

include $(ROOT)/tools/tools.mk

# ----------------------------------------------------------------------------
# Tools and options
# ----------------------------------------------------------------------------
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
MAKEFLAGS += --jobs=$(JOBS) --no-print-directory

# The same options as the testbench build, so -march=native is never given,
# and the slow code is compiled at -O0 (dv/Makefile).
CXX_OPT   := -O2
VFLAGS    := --cc --exe --build -Wno-fatal --assert -x-assign unique --x-initial unique \
             --build-jobs 4 -MAKEFLAGS "OPT_FAST=$(CXX_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(CXX_OPT)"
RUN_FLAGS := +verilator+rand+reset+2

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
RTL_LIST     := $(ROOT)/rtl/cq_decoder.f
RTL_FILES     = $(addprefix $(ROOT)/,$(filter rtl/%.v,$(shell cat $(RTL_LIST) 2>/dev/null)))
CHECKERS      = $(sort $(wildcard $(DV_DIR)/checkers/*.sv))
MODEL_SRCS    = $(filter-out %/cq_model_test.cpp %/cq_case_search.cpp,$(wildcard $(DV_DIR)/model/*.cpp))
MODEL_HDRS    = $(wildcard $(DV_DIR)/model/*.h)
PERF_SRCS    := $(DV_DIR)/tb/bench.cpp $(PERF_DIR)/targets.cpp
PERF_HDRS    := $(DV_DIR)/tb/bench.h $(DV_DIR)/tb/bits.h $(ROOT)/include/cq_regs.h
CXX_INCLUDES := -I$(DV_DIR)/model -I$(DV_DIR)/tb -I$(ROOT)/include

# Product build: D = 17, Z checks, four engines, eight ring slots
PARAMS       := -GD=17 -GCHECK_TYPE=0 -GMAX_DEFECTS=1024 -GNUM_ENGINES=4 -GRING_SLOTS=8
DEFINES      := -DCQ_D=17 -DCQ_CHECK_TYPE=0 -DCQ_MAX_DEFECTS=1024 -DCQ_NUM_ENGINES=4 -DCQ_RING_SLOTS=8
CFG_FLAGS    := $(PARAMS) -CFLAGS "-std=c++17 $(CXX_INCLUDES) $(DEFINES)"

PERF_BIN     := $(BUILD)/top_d17z/Vcq_decoder

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
$(PERF_BIN): $(RTL_LIST) $(RTL_FILES) $(CHECKERS) $(PERF_SRCS) $(PERF_HDRS) $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(BUILD)/top_d17z
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) --top-module cq_decoder --Mdir $(BUILD)/top_d17z \
	  $(CFG_FLAGS) -f $(RTL_LIST) $(CHECKERS) $(PERF_SRCS) $(MODEL_SRCS) \
	  > $(BUILD)/top_d17z.build.log 2>&1 || (tail -40 $(BUILD)/top_d17z.build.log; exit 1)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# A run writes its log and never stops make, and the summary decides. The
# low-weight cases run at the reset weights and at the other equal weights.
MEASUREMENTS    := throughput latency burst low_weight
LOW_WEIGHT_RUNS := low_weight low_weight_w11 low_weight_w33 low_weight_w44
RUNS            := throughput latency burst $(LOW_WEIGHT_RUNS)
SEED_ARG         = $(if $(SEED),+seed=$(SEED))
EXTRA           ?=

run_test    = $(if $(findstring low_weight,$(1)),low_weight,$(1))
run_weights = $(if $(filter low_weight_w%,$(1)),+weights=$(patsubst low_weight_w%,%,$(1)))

define perf_rule
$(BUILD)/logs/$(1).log: $(PERF_BIN) FORCE
	@mkdir -p $(BUILD)/logs
	@echo "run $(1)"
	@cd $(BUILD)/logs && timeout 1800 $(PERF_BIN) $(RUN_FLAGS) +test=$(call run_test,$(1)) $(call run_weights,$(1)) \
	  $$(SEED_ARG) $$(EXTRA) > $$@ 2>&1; echo "exit $$$$?" >> $$@
	@grep -E '^  figure |^(PASS|FAIL) ' $$@ | sed 's/^ */  $(1): /' || true
endef

$(foreach r,$(RUNS),$(eval $(call perf_rule,$(r))))

define perf_target
.PHONY: perf-$(subst _,-,$(1))
perf-$(subst _,-,$(1)): $(if $(filter low_weight,$(1)),$(foreach r,$(LOW_WEIGHT_RUNS),$(BUILD)/logs/$(r).log),$(BUILD)/logs/$(1).log)
	@$(DV_DIR)/summary.sh $$^
endef

$(foreach m,$(MEASUREMENTS),$(eval $(call perf_target,$(m))))

# Throughput across WEIGHTS (Ws digit first) at the default seed and one more.
# Not part of make test, because the target is claimed at the reset weights
# only. Each run prints one line, and a log without its result line fails.
WEIGHT_PAIRS := 22 14 41 13 31 24 42 44 11
WEIGHT_SEEDS := 41 7
WEIGHT_LOGS  := $(foreach w,$(WEIGHT_PAIRS),$(foreach s,$(WEIGHT_SEEDS),$(BUILD)/logs/throughput_w$(w)_s$(s).log))

define weights_rule
$(BUILD)/logs/throughput_w$(1)_s$(2).log: $(PERF_BIN) FORCE
	@mkdir -p $(BUILD)/logs
	@cd $(BUILD)/logs && timeout 1800 $(PERF_BIN) $(RUN_FLAGS) +test=throughput +weights=$(1) +seed=$(2) \
	  $$(EXTRA) > $$@ 2>&1; echo "exit $$$$?" >> $$@
endef

$(foreach w,$(WEIGHT_PAIRS),$(foreach s,$(WEIGHT_SEEDS),$(eval $(call weights_rule,$(w),$(s)))))

.PHONY: perf-throughput-weights
perf-throughput-weights: $(WEIGHT_LOGS)
	@missing=0; for log in $^; do \
	  result=$$(sed -n 's/^  throughput result: //p' $$log); \
	  verdict=$$(sed -n 's/^\(PASS\|FAIL\) throughput .*/\1/p' $$log); \
	  [ -n "$$result" ] || { result="no result line"; missing=1; }; \
	  echo "$$(basename $$log .log): $$result, $${verdict:-FAIL} ($$(grep '^exit ' $$log))"; \
	done; [ $$missing -eq 0 ]

FORCE:

# ----------------------------------------------------------------------------
# Entry points
# ----------------------------------------------------------------------------
.PHONY: perf build clean perf-sim

perf: $(foreach r,$(RUNS),$(BUILD)/logs/$(r).log)
	@$(DV_DIR)/summary.sh $^

build: $(PERF_BIN)

# The same program on the simulator, through its Verilator-compatible front end
SIM_MEASUREMENT ?= throughput
SIM_DIR         := $(BUILD)/sim_d17z

perf-sim:
	@mkdir -p $(SIM_DIR)
	cd $(ROOT) && $(SIM_VERILATE) $(VFLAGS) --top-module cq_decoder --Mdir $(SIM_DIR) \
	  -CFLAGS $(CXX_OPT) $(CFG_FLAGS) -f $(RTL_LIST) $(CHECKERS) $(PERF_SRCS) $(MODEL_SRCS) \
	  > $(SIM_DIR)/build.log 2>&1 || (tail -40 $(SIM_DIR)/build.log; exit 1)
	cd $(SIM_DIR) && $(SIM_DIR)/Vcq_decoder $(RUN_FLAGS) +test=$(SIM_MEASUREMENT) $(SEED_ARG) $(EXTRA) \
	  > $(SIM_DIR)/run.log 2>&1; echo "exit $$?" >> $(SIM_DIR)/run.log
	@$(DV_DIR)/summary.sh $(SIM_DIR)/run.log

clean:
	rm -rf $(BUILD)
