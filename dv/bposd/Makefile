# ============================================================================
# Makefile : BP+OSD top-level testbench
# ============================================================================
BP_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
DV_DIR  := $(abspath $(BP_DIR)/..)
ROOT    := $(abspath $(BP_DIR)/../..)
BUILD   ?= $(ROOT)/build/bposd
SHELL   := /bin/bash

# ----------------------------------------------------------------------------
# Tools and options
# ----------------------------------------------------------------------------
VERILATOR ?= verilator
JOBS      ?= 4

# The fast code, the harness and the model compile at -O1, and the slow code
# at -O0. The slow code holds the file that registers the coverage points,
# which takes minutes at -O1. A c0z coverage build then takes about 100
# CPU-seconds more than at -O0 throughout, and its tests run in about 45
# CPU-seconds against over 300.
# -march=native is never given.
CXX_OPT    ?= -O1
OPT_SLOW   ?= -O0
OPT_GLOBAL ?= $(CXX_OPT)

# Precompiled headers are not built. With few jobs the model compiles as one
# fast and one slow file, so the two headers take about as long to
# precompile as they save.
NO_PCH    := VK_PCH_I_FAST= VK_PCH_I_SLOW= -o Vcq_bposd__pch.h.fast.gch -o Vcq_bposd__pch.h.slow.gch
VFLAGS    := --cc --exe --build -Wno-fatal --assert -x-assign unique --x-initial unique --build-jobs $(JOBS) \
             -MAKEFLAGS "OPT_FAST=$(CXX_OPT) OPT_SLOW=$(OPT_SLOW) OPT_GLOBAL=$(OPT_GLOBAL) $(NO_PCH)"
RUN_FLAGS := +verilator+rand+reset+2

# The Verilator runtime and the harness are the same in every build, so
# ccache serves them where it is found.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE       ?= ccache
export CCACHE_DIR     ?= $(ROOT)/build/ccache
export CCACHE_BASEDIR ?= $(ROOT)
endif

TEST  ?= all
SEED  ?=
SEED_ARG = $(if $(SEED),+seed=$(SEED))
EXTRA ?=

# Tests that fail for a shown fault of the RTL or the specification, one a
# line with the reason; they run and report, but do not fail the target
KNOWN   := $(BP_DIR)/known_failures.txt
SUMMARY := $(DV_DIR)/seq/summary.sh

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
RTL_LIST  := $(ROOT)/rtl/cq_bposd.f
RTL_FILES  = $(addprefix $(ROOT)/,$(filter rtl/%.v,$(shell cat $(RTL_LIST) 2>/dev/null)))
RTL_INCS  := $(ROOT)/rtl/cq_bp_defs.vh $(ROOT)/rtl/cq_bp_code.vh $(wildcard $(ROOT)/rtl/cq_bp_logicals.vh)

# Every checker of the folder with its binds, and the testbench taps
CHECKERS   = $(sort $(wildcard $(BP_DIR)/checkers/*.sv))
PROBES     = $(sort $(wildcard $(BP_DIR)/tb/*.sv))

MODEL_DIR ?= $(BP_DIR)/model
MODEL_SRCS = $(filter-out %_test.cpp %_main.cpp,$(wildcard $(MODEL_DIR)/*.cpp))
MODEL_HDRS = $(wildcard $(MODEL_DIR)/*.h)
TB_SRCS   := $(sort $(wildcard $(BP_DIR)/tb/*.cpp))
TB_HDRS   := $(wildcard $(BP_DIR)/tb/*.h) $(DV_DIR)/tb/bits.h

CXX_INCLUDES := -I$(BP_DIR)/tb -I$(MODEL_DIR) -I$(DV_DIR)/tb

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
# A name holds the code (c0 [[144,12,12]], c1 [[72,12,6]]) and the check
# type (z, x).
BUILD_NAMES := c0z c0x c1z c1x
cfg_code = $(if $(findstring c1,$(1)),1,0)
cfg_ct   = $(if $(findstring x,$(1)),1,0)

# Coverage builds: line coverage and the cover points, whose runs in make
# test give the coverage report its data (dv/coverage)
COVERAGE_BUILDS ?= c0z c1x
COVERAGE_DUMP   := $(addprefix $(DV_DIR)/coverage/,cq_coverage_dump.sv cq_coverage_dump.cpp cq_coverage_bind_bposd.sv)
build_coverage   = $(if $(filter $(1),$(COVERAGE_BUILDS)),--coverage-line --coverage-user $(COVERAGE_DUMP))

# Builds that make test runs: the two coverage builds, which hold both codes
# and both check types between them. The other two cost more CPU time than
# the CI has for this block, so they run with test-all.
TEST_BUILDS ?= $(COVERAGE_BUILDS)

rtl_bin = $(BUILD)/$(1)/Vcq_bposd
BINS    = $(foreach name,$(BUILD_NAMES),$(call rtl_bin,$(name)))

define rtl_build
$(call rtl_bin,$(1)): $(RTL_LIST) $$(RTL_FILES) $(RTL_INCS) $$(CHECKERS) $$(PROBES) $(TB_SRCS) $(TB_HDRS) \
                      $$(MODEL_SRCS) $$(MODEL_HDRS) $(if $(call build_coverage,$(1)),$(COVERAGE_DUMP))
	@mkdir -p $(BUILD)/$(1)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) $(call build_coverage,$(1)) --top-module cq_bposd --Mdir $(BUILD)/$(1) \
	  -GCODE=$(call cfg_code,$(1)) -GCHECK_TYPE=$(call cfg_ct,$(1)) +incdir+$(ROOT)/rtl \
	  -CFLAGS "-std=c++17 $(CXX_INCLUDES) -DCQ_BP_CODE=$(call cfg_code,$(1)) \
	  -DCQ_BP_CHECK_TYPE=$(call cfg_ct,$(1))" \
	  -f $(RTL_LIST) $$(CHECKERS) $$(PROBES) $(TB_SRCS) $$(MODEL_SRCS) \
	  > $(BUILD)/$(1).build.log 2>&1 || (tail -40 $(BUILD)/$(1).build.log; exit 1)
endef

$(foreach name,$(BUILD_NAMES),$(eval $(call rtl_build,$(name))))

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# One run of TEST (a name, a comma list, all or perf) in one build, its log
# closed by the exit code. A coverage build writes its data under coverage/,
# named by the log. $(1) build, $(2) log suffix, $(3) tests
define run_one
(rm -rf $(BUILD)/coverage/run_$(1)$(2); mkdir -p $(BUILD)/coverage/run_$(1)$(2); \
 cd $(BUILD)/logs && CQ_COVERAGE_PREFIX=$(BUILD)/coverage/run_$(1)$(2)/coverage \
  $(call rtl_bin,$(1)) $(RUN_FLAGS) $(SEED_ARG) +test=$(3) $(EXTRA) \
  > $(BUILD)/logs/run_$(1)$(2).log 2>&1; echo "exit $$?" >> $(BUILD)/logs/run_$(1)$(2).log)
endef

# ----------------------------------------------------------------------------
# Entry points
# ----------------------------------------------------------------------------
.PHONY: build test test-all test-known perf-bposd-stream perf-bposd-latency coverage-runs coverage-check list clean \
        logs-cleared $(BUILD_NAMES:%=run-%)

build: $(BINS)

# Each build of TEST_BUILDS once. A run starts once its own binary is
# built, and make's job count sets how many go side by side. The summary
# ends with the one "N passed, N failed" line.
logs-cleared:
	@mkdir -p $(BUILD)/logs && rm -f $(BUILD)/logs/run_*.log

$(BUILD_NAMES:%=run-%): run-%: $(BUILD)/%/Vcq_bposd logs-cleared
	@$(call run_one,$*,,$(TEST))

test: $(TEST_BUILDS:%=run-%)
	@$(SUMMARY) $(KNOWN) $(foreach name,$(TEST_BUILDS),$(BUILD)/logs/run_$(name).log)

# The same in all four builds
test-all:
	@$(MAKE) --no-print-directory test TEST_BUILDS="$(BUILD_NAMES)"

# The listed known failures alone, each expected to fail still
test-known: $(BINS)
	@mkdir -p $(BUILD)/logs && rm -f $(BUILD)/logs/run_*.log
	@tests=$$(grep -v '^#' $(KNOWN) | awk 'NF {sub(/@.*/, "", $$1); print $$1}' | sort -u | paste -sd, -); \
	if [ -z "$$tests" ]; then echo "no known failures listed"; echo "0 passed, 0 failed"; exit 0; fi; \
	$(foreach name,$(BUILD_NAMES),$(call run_one,$(name),_known,$$tests);) \
	$(SUMMARY) $(KNOWN) $(BUILD)/logs/run_*_known.log

# Measured targets: the figures are printed by each build's run
perf-bposd-stream: $(BINS)
	@mkdir -p $(BUILD)/logs && rm -f $(BUILD)/logs/run_*_stream.log
	@$(foreach name,$(BUILD_NAMES),$(call run_one,$(name),_stream,perf_stream) &) wait
	@for log in $(BUILD)/logs/run_*_stream.log; do echo "$$(basename $$log .log):"; \
	  grep -E '^  perf_stream|^  error' $$log | sed 's/^/  /'; done
	@$(SUMMARY) $(KNOWN) $(BUILD)/logs/run_*_stream.log

perf-bposd-latency: $(BINS)
	@mkdir -p $(BUILD)/logs && rm -f $(BUILD)/logs/run_*_latency.log
	@$(foreach name,$(BUILD_NAMES),$(call run_one,$(name),_latency,perf_latency) &) wait
	@for log in $(BUILD)/logs/run_*_latency.log; do echo "$$(basename $$log .log):"; \
	  grep -E '^  perf_latency|^  E_MAX|^  error' $$log | sed 's/^/  /'; done
	@$(SUMMARY) $(KNOWN) $(BUILD)/logs/run_*_latency.log

# Coverage: the runs whose data the coverage report merges, every test of the
# default list in each coverage build
COVERAGE_RUNS := $(addprefix run_,$(COVERAGE_BUILDS))
COVERAGE_LOGS := $(foreach run,$(COVERAGE_RUNS),$(BUILD)/logs/$(run).log)

coverage-runs:
	@$(MAKE) --no-print-directory test TEST_BUILDS="$(COVERAGE_BUILDS)" TEST=all

coverage-check:
	@$(SUMMARY) $(KNOWN) $(COVERAGE_LOGS)

list: $(call rtl_bin,c1z)
	@$(call rtl_bin,c1z) +list

clean:
	rm -rf $(BUILD)
