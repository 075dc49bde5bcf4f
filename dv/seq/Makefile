# ============================================================================
# Makefile : sequencer top-level testbench
# ============================================================================
SEQ_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
DV_DIR  := $(abspath $(SEQ_DIR)/..)
ROOT    := $(abspath $(SEQ_DIR)/../..)
BUILD   ?= $(ROOT)/build/seq
SHELL   := /bin/bash

include $(ROOT)/tools/tools.mk

# ----------------------------------------------------------------------------
# Tools and options
# ----------------------------------------------------------------------------
VERILATOR ?= verilator
CXX       ?= g++
JOBS      ?= 3

# Options are for any host, so -march=native is never given. The model and
# harness of a Verilator build compile at OPT_FAST. At -O1 a D = 17 build
# takes about a third less CPU time than at -O2, more than its runs lose.
# Verilator's slow code (construction, initial and settle) and its runtime
# library run little and are compiled at -O0. OPT_FAST must not go in
# -CFLAGS, which would override OPT_SLOW. The model-only and simulator
# builds take CXX_OPT.
CXX_OPT    := -O2
OPT_FAST   := -O1
OPT_SLOW   := -O0
OPT_GLOBAL := -O0

# Precompiled headers are not built. With few jobs the model compiles as one
# fast and one slow file, so the two headers take about as long to
# precompile as they save.
NO_PCH    := VK_PCH_I_FAST= VK_PCH_I_SLOW= -o Vcq_sequencer__pch.h.fast.gch -o Vcq_sequencer__pch.h.slow.gch
VFLAGS    := --cc --exe --build -Wno-fatal --assert -x-assign unique --x-initial unique --build-jobs $(JOBS) \
             -MAKEFLAGS "OPT_FAST=$(OPT_FAST) OPT_SLOW=$(OPT_SLOW) OPT_GLOBAL=$(OPT_GLOBAL) $(NO_PCH)"
RUN_FLAGS := +verilator+rand+reset+2

TEST  ?= all
SEED  ?=
SEEDS ?= 1 2 3 4 5
SEED_ARG = $(if $(SEED),+seed=$(SEED))
EXTRA ?=

# Tests that fail for a shown fault of the RTL or the specification, one a
# line with the reason; they run and report, but do not fail the target
KNOWN   := $(SEQ_DIR)/known_failures.txt
SUMMARY := $(SEQ_DIR)/summary.sh

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
# Verilator runs in ROOT, so the file list's rtl/ paths resolve there. A
# copy of the RTL builds with ROOT=<copy> BUILD=<copy>/dv, and the testbench
# and models are still taken from beside this file.
RTL_LIST     := $(ROOT)/rtl/cq_sequencer.f
RTL_FALLBACK := rtl/cq_ram_1rw.v rtl/cq_ram_1r1w.v \
                $(patsubst $(ROOT)/%,%,$(sort $(wildcard $(ROOT)/rtl/cq_seq_*.v))) rtl/cq_sequencer.v
RTL_ARGS      = $(if $(wildcard $(RTL_LIST)),-f $(RTL_LIST),+incdir+rtl $(RTL_FALLBACK))
RTL_FILES     = $(if $(wildcard $(RTL_LIST)), \
                  $(addprefix $(ROOT)/,$(filter rtl/%.v,$(shell cat $(RTL_LIST)))), \
                  $(addprefix $(ROOT)/,$(RTL_FALLBACK)))

# Bound checkers of the sequencer, every one of them
CHECKERS      = $(sort $(wildcard $(SEQ_DIR)/checkers/*.sv))

SEQ_MODEL_SRCS = $(filter-out %_test.cpp %_main.cpp,$(wildcard $(SEQ_DIR)/model/*.cpp))
SEQ_MODEL_HDRS = $(wildcard $(SEQ_DIR)/model/*.h)
DEC_MODEL_SRCS := $(DV_DIR)/model/cq_geometry.cpp $(DV_DIR)/model/cq_window.cpp $(DV_DIR)/model/cq_stream.cpp
DEC_MODEL_HDRS := $(DV_DIR)/model/cq_model.h
TB_SRCS       := $(sort $(wildcard $(SEQ_DIR)/tb/*.cpp))
TB_HDRS       := $(wildcard $(SEQ_DIR)/tb/*.h)

CXX_INCLUDES  := -I$(SEQ_DIR)/tb -I$(SEQ_DIR)/model -I$(DV_DIR)/model

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
# The shipped size (D = 17), the small sizes of SMALL_DS, and a build whose
# time starts 6,000 cycles before it wraps at 2^48, so every test program
# crosses the wrap. Each has its own RTL and model-only binary.
SMALL_DS    ?= 3 5
WRAP_D      ?= 17
WRAP_RESET  ?= FFFFFFFFE890
BUILD_NAMES := d17 $(SMALL_DS:%=d%) wrap

d17_FLAGS               :=
wrap_FLAGS              := -GD=$(WRAP_D) "-GTIME_RESET=48'h$(WRAP_RESET)"
d17_DEFINES             := -DCQ_D=17
wrap_DEFINES            := -DCQ_D=$(WRAP_D) -DCQ_TIME_RESET=0x$(WRAP_RESET)ull
$(foreach d,$(SMALL_DS),$(eval d$(d)_FLAGS := -GD=$(d))$(eval d$(d)_DEFINES := -DCQ_D=$(d)))

# The D = 17 binary keeps its folder, which the mutant runs read.
d17_DIR                 := rtl
wrap_DIR                := rtl_wrap
$(foreach d,$(SMALL_DS),$(eval d$(d)_DIR := rtl_d$(d)))

# Builds that make test and test-seeds run on the RTL; the others run
# against the model alone until their RTL is in
RTL_BUILDS   ?= $(BUILD_NAMES)
MODEL_BUILDS ?= $(filter-out $(RTL_BUILDS),$(BUILD_NAMES))

# Coverage builds: line coverage and the cover points, whose runs in make
# test give the coverage report its data (dv/coverage)
COVERAGE_BUILDS ?= d17
COVERAGE_DUMP   := $(addprefix $(DV_DIR)/coverage/,cq_coverage_dump.sv cq_coverage_dump.cpp cq_coverage_bind_sequencer.sv)
build_coverage   = $(if $(filter $(1),$(COVERAGE_BUILDS)),--coverage-line --coverage-user $(COVERAGE_DUMP))

rtl_bin   = $(BUILD)/$($(1)_DIR)/Vcq_sequencer
model_bin = $(BUILD)/model_$(1)/seq_tb
RTL_BIN   := $(call rtl_bin,d17)
SIM_BIN   := $(BUILD)/sim/Vcq_sequencer

RTL_DEPS   = $(wildcard $(RTL_LIST)) $(RTL_FILES) $(ROOT)/rtl/cq_seq_defs.vh $(ROOT)/rtl/cq_seq_time.vh $(CHECKERS) $(TB_SRCS) $(TB_HDRS) \
             $(SEQ_MODEL_SRCS) $(SEQ_MODEL_HDRS) $(DEC_MODEL_SRCS) $(DEC_MODEL_HDRS)
MODEL_DEPS = $(TB_SRCS) $(TB_HDRS) $(SEQ_MODEL_SRCS) $(SEQ_MODEL_HDRS) $(DEC_MODEL_SRCS) $(DEC_MODEL_HDRS)

define rtl_build
$(call rtl_bin,$(1)): $(RTL_DEPS) $(if $(call build_coverage,$(1)),$(COVERAGE_DUMP))
	@mkdir -p $(BUILD)/$($(1)_DIR)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) $(call build_coverage,$(1)) $($(1)_FLAGS) --top-module cq_sequencer \
	  --Mdir $(BUILD)/$($(1)_DIR) \
	  -CFLAGS "-std=c++17 $(CXX_INCLUDES) -DCQ_SEQ_RTL $($(1)_DEFINES)" \
	  $(RTL_ARGS) $(CHECKERS) $(TB_SRCS) $(SEQ_MODEL_SRCS) $(DEC_MODEL_SRCS) \
	  > $(BUILD)/$(1).build.log 2>&1 || (tail -40 $(BUILD)/$(1).build.log; exit 1)
endef

define model_build
$(call model_bin,$(1)): $(MODEL_DEPS)
	@mkdir -p $$(dir $$@)
	$(CXX) -std=c++17 $(CXX_OPT) -Wall $(CXX_INCLUDES) $($(1)_DEFINES) $(TB_SRCS) $(SEQ_MODEL_SRCS) $(DEC_MODEL_SRCS) -o $$@
endef

$(foreach name,$(BUILD_NAMES),$(eval $(call rtl_build,$(name))))
$(foreach name,$(BUILD_NAMES),$(eval $(call model_build,$(name))))

# The same testbench built by the simulator's Verilator-compatible front end
$(SIM_BIN): $(RTL_DEPS)
	@mkdir -p $(BUILD)/sim
	cd $(ROOT) && $(SIM_VERILATE) $(VFLAGS) --top-module cq_sequencer --Mdir $(BUILD)/sim \
	  -CFLAGS "-std=c++17 $(CXX_OPT) $(CXX_INCLUDES) -DCQ_SEQ_RTL" \
	  $(RTL_ARGS) $(CHECKERS) $(TB_SRCS) $(SEQ_MODEL_SRCS) $(DEC_MODEL_SRCS) \
	  > $(BUILD)/sim.build.log 2>&1 || (tail -40 $(BUILD)/sim.build.log; exit 1)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# One run of a binary: TEST in its build, the log named by the build. A named
# test runs only in the builds that list it, and a name no build lists fails.
# A coverage build writes its data under coverage/, named by the log.
# $(1) binary, $(2) log, $(3) extra arguments
define run_one
tests=$(TEST); \
if [ "$(TEST)" != all ]; then \
  tests=$$($(1) +list | grep -Fx -f <(echo "$(TEST)" | tr , '\n') | paste -sd, -); \
fi; \
data=$(BUILD)/coverage/$(basename $(notdir $(2))); rm -rf $$data; \
if [ -n "$$tests" ]; then \
  mkdir -p $$data; \
  (cd $(BUILD)/logs && CQ_COVERAGE_PREFIX=$$data/coverage $(1) $(3) +test=$$tests $(EXTRA) > $(2) 2>&1; \
   echo "exit $$?" >> $(2)); \
else rm -f $(2); fi
endef

ALL_LOGS = $(wildcard $(BUILD)/logs/run_*.log)
check_named = $(if $(filter all,$(TEST)),,if [ -z "$$(ls $(BUILD)/logs/run_*.log 2>/dev/null)" ]; then \
  echo "FAIL no build runs $(TEST)"; echo "0 passed, 1 failed"; exit 1; fi;)

# ----------------------------------------------------------------------------
# Entry points
# ----------------------------------------------------------------------------
.PHONY: build build-model build-sim build-all test test-seeds test-known test-model test-sim list clean logs-cleared \
        $(BUILD_NAMES:%=run-%) $(BUILD_NAMES:%=run-%-model)

build: $(RTL_BIN)
build-model: $(foreach name,$(BUILD_NAMES),$(call model_bin,$(name)))
build-sim: $(SIM_BIN)
build-all: $(foreach name,$(BUILD_NAMES),$(call rtl_bin,$(name)))

# Every build once: TEST (default all) in the RTL builds of RTL_BUILDS and
# against the model in the others. Each run starts once its own binary is
# built, so with two jobs a run overlaps the next build; the coverage build
# goes first because it takes longest. The summary ends with the one
# "N passed, N failed" line.
RUNS = $(RTL_BUILDS:%=run-%) $(MODEL_BUILDS:%=run-%-model)

logs-cleared:
	@mkdir -p $(BUILD)/logs && rm -f $(BUILD)/logs/run_*.log

define run_rules
run-$(1): $(call rtl_bin,$(1)) logs-cleared
	@$$(call run_one,$(call rtl_bin,$(1)),$(BUILD)/logs/run_$(1).log,$(RUN_FLAGS) $$(SEED_ARG))

run-$(1)-model: $(call model_bin,$(1)) logs-cleared
	@$$(call run_one,$(call model_bin,$(1)),$(BUILD)/logs/run_$(1)_model.log,$$(SEED_ARG))
endef
$(foreach name,$(BUILD_NAMES),$(eval $(call run_rules,$(name))))

test: $(filter $(COVERAGE_BUILDS:%=run-%),$(RUNS)) $(filter-out $(COVERAGE_BUILDS:%=run-%),$(RUNS))
	@$(check_named) $(SUMMARY) $(KNOWN) $(BUILD)/logs/run_*.log

# Every test once per seed of SEEDS, in the same builds
test-seeds: $(foreach name,$(RTL_BUILDS),$(call rtl_bin,$(name))) $(foreach name,$(MODEL_BUILDS),$(call model_bin,$(name)))
	@mkdir -p $(BUILD)/logs && rm -f $(BUILD)/logs/run_*.log
	@for seed in $(SEEDS); do \
	  $(foreach name,$(RTL_BUILDS),$(call run_one,$(call rtl_bin,$(name)),$(BUILD)/logs/run_$(name)_seed$$seed.log,$(RUN_FLAGS) +seed=$$seed);) \
	  $(foreach name,$(MODEL_BUILDS),$(call run_one,$(call model_bin,$(name)),$(BUILD)/logs/run_$(name)_model_seed$$seed.log,+seed=$$seed);) \
	done
	@$(check_named) $(SUMMARY) $(KNOWN) $(BUILD)/logs/run_*.log

# The listed known failures alone, each expected to fail still
test-known: $(RTL_BIN)
	@mkdir -p $(BUILD)/logs
	@tests=$$(grep -v '^#' $(KNOWN) | awk 'NF {sub(/@.*/, "", $$1); print $$1}' | sort -u | paste -sd, -); \
	if [ -z "$$tests" ]; then echo "no known failures listed"; echo "0 passed, 0 failed"; exit 0; fi; \
	(cd $(BUILD)/logs && $(RTL_BIN) $(RUN_FLAGS) +test=$$tests $(EXTRA) > $(BUILD)/logs/run_d17_known.log 2>&1; \
	  echo "exit $$?" >> $(BUILD)/logs/run_d17_known.log); \
	$(SUMMARY) $(KNOWN) $(BUILD)/logs/run_d17_known.log

test-sim: $(SIM_BIN)
	@mkdir -p $(BUILD)/logs
	@cd $(BUILD)/logs && $(SIM_BIN) $(RUN_FLAGS) +test=$(TEST) $(SEED_ARG) $(EXTRA) > $(BUILD)/logs/sim_$(TEST).log 2>&1; \
	  echo "exit $$?" >> $(BUILD)/logs/sim_$(TEST).log
	@$(SUMMARY) $(KNOWN) $(BUILD)/logs/sim_$(TEST).log

# The agents against the model alone in every build, so every test is
# expected to pass
test-model: $(foreach name,$(BUILD_NAMES),$(call model_bin,$(name)))
	@mkdir -p $(BUILD)/logs && rm -f $(BUILD)/logs/run_*.log
	@$(foreach name,$(BUILD_NAMES),$(call run_one,$(call model_bin,$(name)),$(BUILD)/logs/run_$(name)_model.log,$(SEED_ARG));)
	@$(check_named) $(SUMMARY) /dev/null $(BUILD)/logs/run_*.log

# Coverage: the runs whose data the coverage report merges
COVERAGE_RUNS := $(addprefix run_,$(COVERAGE_BUILDS))
COVERAGE_LOGS := $(foreach r,$(COVERAGE_RUNS),$(BUILD)/logs/$(r).log)

.PHONY: coverage-runs coverage-check
coverage-runs:
	@$(MAKE) --no-print-directory test RTL_BUILDS="$(COVERAGE_BUILDS)" MODEL_BUILDS= TEST=all

coverage-check:
	@$(SUMMARY) $(KNOWN) $(COVERAGE_LOGS)

list: $(foreach name,$(BUILD_NAMES),$(call model_bin,$(name)))
	@$(foreach name,$(BUILD_NAMES),echo "$(name):"; $(call model_bin,$(name)) +list | sed 's/^/  /';)

clean:
	rm -rf $(BUILD)
