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

# The harness compiles at -O2 for any host, so -march=native is never given.
CXX_OPT   := -O2
VFLAGS    := --cc --exe --build -Wno-fatal --assert -x-assign unique --x-initial unique \
             --build-jobs $(JOBS) -MAKEFLAGS "OPT_FAST=$(CXX_OPT) OPT_SLOW=-O1 OPT_GLOBAL=$(CXX_OPT)"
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
TB_SRCS       := $(addprefix $(SEQ_DIR)/tb/,seq_agents.cpp seq_bench.cpp seq_devices.cpp seq_tests.cpp seq_tests_cover.cpp)
TB_HDRS       := $(wildcard $(SEQ_DIR)/tb/*.h)

CXX_INCLUDES  := -I$(SEQ_DIR)/tb -I$(SEQ_DIR)/model -I$(DV_DIR)/model

RTL_BIN   := $(BUILD)/rtl/Vcq_sequencer
SIM_BIN   := $(BUILD)/sim/Vcq_sequencer
MODEL_BIN := $(BUILD)/model_only/seq_tb

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
$(RTL_BIN): $(wildcard $(RTL_LIST)) $(RTL_FILES) $(ROOT)/rtl/cq_seq_defs.vh $(CHECKERS) $(TB_SRCS) $(TB_HDRS) \
            $(SEQ_MODEL_SRCS) $(SEQ_MODEL_HDRS) $(DEC_MODEL_SRCS) $(DEC_MODEL_HDRS)
	@mkdir -p $(BUILD)/rtl
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) --top-module cq_sequencer --Mdir $(BUILD)/rtl \
	  -CFLAGS "-std=c++17 $(CXX_OPT) $(CXX_INCLUDES) -DCQ_SEQ_RTL" \
	  $(RTL_ARGS) $(CHECKERS) $(TB_SRCS) $(SEQ_MODEL_SRCS) $(DEC_MODEL_SRCS) \
	  > $(BUILD)/rtl.build.log 2>&1 || (tail -40 $(BUILD)/rtl.build.log; exit 1)

# The same testbench built by the simulator's Verilator-compatible front end
$(SIM_BIN): $(wildcard $(RTL_LIST)) $(RTL_FILES) $(ROOT)/rtl/cq_seq_defs.vh $(CHECKERS) $(TB_SRCS) $(TB_HDRS) \
            $(SEQ_MODEL_SRCS) $(SEQ_MODEL_HDRS) $(DEC_MODEL_SRCS) $(DEC_MODEL_HDRS)
	@mkdir -p $(BUILD)/sim
	cd $(ROOT) && $(SIM_VERILATE) $(VFLAGS) --top-module cq_sequencer --Mdir $(BUILD)/sim \
	  -CFLAGS "-std=c++17 $(CXX_OPT) $(CXX_INCLUDES) -DCQ_SEQ_RTL" \
	  $(RTL_ARGS) $(CHECKERS) $(TB_SRCS) $(SEQ_MODEL_SRCS) $(DEC_MODEL_SRCS) \
	  > $(BUILD)/sim.build.log 2>&1 || (tail -40 $(BUILD)/sim.build.log; exit 1)

# The agents against the model alone, without the RTL
$(MODEL_BIN): $(TB_SRCS) $(TB_HDRS) $(SEQ_MODEL_SRCS) $(SEQ_MODEL_HDRS) $(DEC_MODEL_SRCS) $(DEC_MODEL_HDRS)
	@mkdir -p $(dir $@)
	$(CXX) -std=c++17 $(CXX_OPT) -Wall $(CXX_INCLUDES) $(TB_SRCS) $(SEQ_MODEL_SRCS) $(DEC_MODEL_SRCS) -o $@

# ----------------------------------------------------------------------------
# Entry points
# ----------------------------------------------------------------------------
.PHONY: build build-model build-sim test test-seeds test-known test-model test-sim list clean

build: $(RTL_BIN)
build-model: $(MODEL_BIN)
build-sim: $(SIM_BIN)

# One build, then every test (or TEST=name SEED=n). The log keeps the exit
# code, and the summary ends with the "N passed, N failed" line.
test: $(RTL_BIN)
	@mkdir -p $(BUILD)/logs
	@cd $(BUILD)/logs && $(RTL_BIN) $(RUN_FLAGS) +test=$(TEST) $(SEED_ARG) $(EXTRA) > $(BUILD)/logs/$(TEST).log 2>&1; \
	  echo "exit $$?" >> $(BUILD)/logs/$(TEST).log
	@$(SUMMARY) $(KNOWN) $(BUILD)/logs/$(TEST).log

# Every test once per seed of SEEDS
test-seeds: $(RTL_BIN)
	@mkdir -p $(BUILD)/logs
	@for seed in $(SEEDS); do \
	  log=$(BUILD)/logs/$(TEST)_seed$$seed.log; \
	  (cd $(BUILD)/logs && $(RTL_BIN) $(RUN_FLAGS) +test=$(TEST) +seed=$$seed $(EXTRA) > $$log 2>&1; \
	   echo "exit $$?" >> $$log); \
	done
	@$(SUMMARY) $(KNOWN) $(foreach seed,$(SEEDS),$(BUILD)/logs/$(TEST)_seed$(seed).log)

# The listed known failures alone, each expected to fail still
test-known: $(RTL_BIN)
	@mkdir -p $(BUILD)/logs
	@tests=$$(grep -v '^#' $(KNOWN) | awk 'NF {print $$1}' | paste -sd, -); \
	if [ -z "$$tests" ]; then echo "no known failures listed"; echo "0 passed, 0 failed"; exit 0; fi; \
	cd $(BUILD)/logs && $(RTL_BIN) $(RUN_FLAGS) +test=$$tests $(EXTRA) > $(BUILD)/logs/known.log 2>&1; \
	  echo "exit $$?" >> $(BUILD)/logs/known.log
	@$(SUMMARY) $(KNOWN) $(BUILD)/logs/known.log

test-sim: $(SIM_BIN)
	@mkdir -p $(BUILD)/logs
	@cd $(BUILD)/logs && $(SIM_BIN) $(RUN_FLAGS) +test=$(TEST) $(SEED_ARG) $(EXTRA) > $(BUILD)/logs/sim_$(TEST).log 2>&1; \
	  echo "exit $$?" >> $(BUILD)/logs/sim_$(TEST).log
	@$(SUMMARY) $(KNOWN) $(BUILD)/logs/sim_$(TEST).log

# The model against itself, so every test is expected to pass
test-model: $(MODEL_BIN)
	@mkdir -p $(BUILD)/logs
	@cd $(BUILD)/logs && $(MODEL_BIN) +test=$(TEST) $(SEED_ARG) $(EXTRA) > $(BUILD)/logs/model_$(TEST).log 2>&1; \
	  echo "exit $$?" >> $(BUILD)/logs/model_$(TEST).log
	@$(SUMMARY) /dev/null $(BUILD)/logs/model_$(TEST).log

list: $(MODEL_BIN)
	@$(MODEL_BIN) +list

clean:
	rm -rf $(BUILD)
