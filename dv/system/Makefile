# ============================================================================
# Makefile : system testbench of the sequencer and both decoders
# ============================================================================
SYS_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ROOT    := $(abspath $(SYS_DIR)/../..)
BUILD   ?= $(ROOT)/build/system
SHELL   := /bin/bash

include $(ROOT)/tools/tools.mk

# ----------------------------------------------------------------------------
# Tools and options
# ----------------------------------------------------------------------------
VERILATOR ?= verilator
JOBS      ?= 3
MAKEFLAGS += --jobs=$(JOBS) --no-print-directory

# The harness compiles for any host, so -march=native is never given.
# Verilator's slow code (construction, initial and settle) runs once and is
# compiled at -O0. The fast code and the harness are compiled at -O1: the
# two decoders' evaluation is grouped into one or two files of several
# megabytes, which take about five times as long at -O2 and run no faster.
# The options go in OPT_FAST, not in -CFLAGS, which would override
# OPT_SLOW; only the simulator's builds take -O2 in -CFLAGS.
CXX_OPT   := -O2
FAST_OPT  := -O1
VFLAGS    := --cc --exe --build -Wno-fatal --assert -x-assign unique --x-initial unique \
             --build-jobs $(JOBS) -MAKEFLAGS "OPT_FAST=$(FAST_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(CXX_OPT)"
RUN_FLAGS := +verilator+rand+reset+2

SEED_ARG   = $(if $(SEED),+seed=$(SEED))
EXTRA     ?=

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
DEC_LIST    := $(ROOT)/rtl/cq_decoder.f
SEQ_LIST    := $(ROOT)/rtl/cq_sequencer.f
list_files   = $(addprefix $(ROOT)/,$(filter rtl/%.v,$(shell cat $(1) 2>/dev/null)))

# Both lists name the RAM wrappers, so the system list keeps each file once
SYS_LIST    := $(BUILD)/cq_system.f

DEC_CHECKERS = $(sort $(wildcard $(ROOT)/dv/checkers/*.sv))
SEQ_CHECKERS = $(sort $(wildcard $(ROOT)/dv/seq/checkers/*.sv))

WRAPPERS    := $(SYS_DIR)/cq_system_pair.sv $(SYS_DIR)/cq_system_top.sv
TB_SRCS     := $(SYS_DIR)/system_bench.cpp $(SYS_DIR)/system_tests.cpp
TB_HDRS     := $(SYS_DIR)/system_bench.h $(ROOT)/dv/seq/tb/seq_asm.h $(ROOT)/include/cq_regs.h
MODEL_SRCS  := $(ROOT)/dv/seq/model/cq_seq_model.cpp $(ROOT)/dv/model/cq_geometry.cpp \
               $(ROOT)/dv/model/cq_window.cpp $(ROOT)/dv/model/cq_stream.cpp
MODEL_HDRS  := $(ROOT)/dv/seq/model/cq_seq_model.h $(ROOT)/dv/model/cq_model.h

CXX_INCLUDES := -I$(SYS_DIR) -I$(ROOT)/dv/seq/model -I$(ROOT)/dv/seq/tb -I$(ROOT)/dv/model -I$(ROOT)/include

SYS_BIN  := $(BUILD)/top/Vcq_system_top
PAIR_BIN := $(BUILD)/pair/Vcq_system_pair
COV_BIN  := $(SYS_BIN)
SIM_BIN  := $(BUILD)/sim/Vcq_system_top

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
$(SYS_LIST): $(DEC_LIST) $(SEQ_LIST)
	@mkdir -p $(BUILD)
	@test -f $(SEQ_LIST) || (echo "missing $(SEQ_LIST)"; exit 1)
	cat $(DEC_LIST) $(SEQ_LIST) | awk 'NF && !seen[$$0]++' > $@

# Sequencer RTL with the model in lockstep. The build carries line coverage
# and the cover points, and each run writes its data in its own folder under
# coverage/, from which the cases give the coverage report the sequencer's
# data from the system (dv/coverage).
COVERAGE_VFLAGS ?= --coverage-line --coverage-user $(COVERAGE_OFF)

# Coverage stays off outside the sequencer's files, because the coverage
# report reads only those and the c_seq_ points from these runs. Points in
# both decoders, the RAM wrappers and the decoder checkers would only add
# build and run time.
COVERAGE_OFF := $(BUILD)/coverage_off.vlt

$(COVERAGE_OFF): $(SYS_LIST)
	@mkdir -p $(BUILD)
	{ echo '`verilator_config'; \
	  for file in $$(grep -h '^rtl/.*\.v$$' $(SYS_LIST) | grep -v -e '^rtl/cq_seq_' -e '^rtl/cq_sequencer\.v$$'); do \
	    echo "coverage_off -file \"*$$file\""; \
	  done; \
	  echo 'coverage_off -file "*/dv/checkers/*"'; \
	  echo 'coverage_off -file "*/dv/system/*"'; } > $@

$(SYS_BIN): $(SYS_LIST) $(COVERAGE_OFF) $(call list_files,$(DEC_LIST)) $(call list_files,$(SEQ_LIST)) $(ROOT)/rtl/cq_seq_defs.vh $(ROOT)/rtl/cq_seq_time.vh \
            $(WRAPPERS) $(DEC_CHECKERS) $(SEQ_CHECKERS) $(TB_SRCS) $(TB_HDRS) $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(BUILD)/top
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) $(COVERAGE_VFLAGS) --top-module cq_system_top --Mdir $(BUILD)/top \
	  -CFLAGS "-std=c++17 $(CXX_INCLUDES) -DCQ_SYSTEM_SEQ_RTL" \
	  -f $(SYS_LIST) $(WRAPPERS) $(DEC_CHECKERS) $(SEQ_CHECKERS) $(TB_SRCS) $(MODEL_SRCS) \
	  > $(BUILD)/top.build.log 2>&1 || (tail -40 $(BUILD)/top.build.log; exit 1)

# The same testbench built by the simulator, whose build folder holds files
# of its own
$(SIM_BIN): $(SYS_LIST) $(call list_files,$(DEC_LIST)) $(call list_files,$(SEQ_LIST)) $(ROOT)/rtl/cq_seq_defs.vh $(ROOT)/rtl/cq_seq_time.vh \
            $(WRAPPERS) $(DEC_CHECKERS) $(SEQ_CHECKERS) $(TB_SRCS) $(TB_HDRS) $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(BUILD)/sim
	cd $(ROOT) && $(SIM_VERILATE) $(VFLAGS) --top-module cq_system_top --Mdir $(BUILD)/sim \
	  -CFLAGS "-std=c++17 $(CXX_OPT) $(CXX_INCLUDES) -DCQ_SYSTEM_SEQ_RTL" \
	  -f $(SYS_LIST) $(WRAPPERS) $(DEC_CHECKERS) $(SEQ_CHECKERS) $(TB_SRCS) $(MODEL_SRCS) \
	  > $(BUILD)/sim.build.log 2>&1 || (tail -40 $(BUILD)/sim.build.log; exit 1)

# The sequencer model in place of its RTL, driving both decoders
$(PAIR_BIN): $(call list_files,$(DEC_LIST)) $(SYS_DIR)/cq_system_pair.sv $(DEC_CHECKERS) $(TB_SRCS) $(TB_HDRS) \
             $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(BUILD)/pair
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) --top-module cq_system_pair --Mdir $(BUILD)/pair \
	  -CFLAGS "-std=c++17 $(CXX_INCLUDES)" \
	  -f $(DEC_LIST) $(SYS_DIR)/cq_system_pair.sv $(DEC_CHECKERS) $(TB_SRCS) $(MODEL_SRCS) \
	  > $(BUILD)/pair.build.log 2>&1 || (tail -40 $(BUILD)/pair.build.log; exit 1)

.PHONY: build build-pair build-sim
build: $(SYS_BIN)
build-sim: $(SIM_BIN)
build-pair: $(PAIR_BIN)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# A run is named BUILD_TEST, with .sN for seed N. Each writes its log and
# never stops make, so every run ends and the summary decides. A failing run
# listed in known_issues.tsv is reported and does not fail the target.
CASES        := short_z short_x frame_delay result_hold abort abort_sweep active_reset active_reset_400 active_reset_stall feed_forward soak reset_mid \
                irq_timing soak_irq readout_faults fifo_full fifo_full_abort
STREAM_RUNS  := top_stream_z top_stream_x
BURST_RUNS   := top_burst_z top_burst_x
CASE_RUNS    := $(addprefix top_,$(CASES))
PAIR_RUNS    := $(addprefix pair_,$(CASES) stream_z stream_x burst_z burst_x)
SIM_RUNS     := $(addprefix sim_,$(CASES))
SOAK_RUNS    := $(foreach s,2 3 4 5 6 7 8 9,top_soak.s$(s) top_soak_irq.s$(s) top_abort_sweep.s$(s) top_readout_faults.s$(s))

run_base = $(firstword $(subst ., ,$(1)))
run_seed = $(patsubst s%,%,$(word 2,$(subst ., ,$(1))))
run_kind = $(word 1,$(subst _, ,$(1)))
run_test = $(patsubst $(call run_kind,$(1))_%,%,$(call run_base,$(1)))
run_bin  = $(if $(filter top,$(call run_kind,$(1))),$(SYS_BIN),$(if $(filter sim,$(call run_kind,$(1))),$(SIM_BIN),$(PAIR_BIN)))
run_args = $(if $(call run_seed,$(1)),+seed=$(call run_seed,$(1)),$(SEED_ARG))

define run_rule
$(BUILD)/logs/$(1).log: $(call run_bin,$(1)) FORCE
	@mkdir -p $(BUILD)/logs
	@rm -rf $(BUILD)/coverage/$(1) && mkdir -p $(BUILD)/coverage/$(1)
	@echo "run $(1)"
	@cd $(BUILD)/coverage/$(1) && timeout 3600 $(call run_bin,$(1)) \
	  $(RUN_FLAGS) +test=$(call run_test,$(1)) $(call run_args,$(1)) $(EXTRA) > $$@ 2>&1; echo "exit $$$$?" >> $$@
	@grep -E '^(PASS|FAIL) |figure' $$@ | sed 's/^/  $(1): /' || true

.PHONY: run-$(1)
run-$(1): $(BUILD)/logs/$(1).log
	@$(SYS_DIR)/summary.sh $$<
endef

$(foreach r,$(STREAM_RUNS) $(BURST_RUNS) $(CASE_RUNS) $(PAIR_RUNS) $(SOAK_RUNS) $(SIM_RUNS),$(eval $(call run_rule,$(r))))

FORCE:

# ----------------------------------------------------------------------------
# Entry points
# ----------------------------------------------------------------------------
.PHONY: test perf-seq-stream perf-seq-burst test-pair test-sim soak coverage clean

test: $(foreach r,$(CASE_RUNS),$(BUILD)/logs/$(r).log)
	@$(SYS_DIR)/summary.sh $^

perf-seq-stream: $(foreach r,$(STREAM_RUNS),$(BUILD)/logs/$(r).log)
	@$(SYS_DIR)/summary.sh $^

perf-seq-burst: $(foreach r,$(BURST_RUNS),$(BUILD)/logs/$(r).log)
	@$(SYS_DIR)/summary.sh $^

# Further seeds of the random cases, longer than the per-landing set
soak: $(foreach r,$(SOAK_RUNS),$(BUILD)/logs/$(r).log)
	@$(SYS_DIR)/summary.sh $^

# The cases on the simulator's build
test-sim: $(foreach r,$(SIM_RUNS),$(BUILD)/logs/$(r).log)
	@$(SYS_DIR)/summary.sh $^

test-pair: $(foreach r,$(PAIR_RUNS),$(BUILD)/logs/$(r).log)
	@$(SYS_DIR)/summary.sh $^

# Coverage: the runs whose data the coverage report merges
COVERAGE_RUNS := $(CASE_RUNS)
COVERAGE_LOGS := $(foreach r,$(COVERAGE_RUNS),$(BUILD)/logs/$(r).log)

.PHONY: coverage-runs coverage-check
coverage-runs: $(COVERAGE_LOGS)
	@$(SYS_DIR)/summary.sh $^

coverage-check:
	@$(SYS_DIR)/summary.sh $(COVERAGE_LOGS)

# Line coverage of the sequencer's units over the cases and both targets
COV_TESTS := $(CASES) stream_z stream_x burst_z burst_x
coverage: $(COV_BIN)
	@rm -rf $(BUILD)/cov/runs && mkdir -p $(BUILD)/cov/runs
	@cd $(BUILD)/cov/runs && for t in $(COV_TESTS); do echo $$t; done | \
	  xargs -P $(JOBS) -I{} sh -c '$(COV_BIN) $(RUN_FLAGS) +test={} > {}.log 2>&1; echo "exit $$?" >> {}.log'
	@$(SYS_DIR)/summary.sh $(addprefix $(BUILD)/cov/runs/,$(addsuffix .log,$(COV_TESTS)))
	@cd $(BUILD)/cov/runs && verilator_coverage --write merged.dat coverage_*.dat
	@rm -rf $(BUILD)/cov/runs/annotated
	@cd $(ROOT) && verilator_coverage --annotate-all --annotate $(BUILD)/cov/runs/annotated \
	  $(BUILD)/cov/runs/merged.dat > /dev/null
	@$(SYS_DIR)/coverage_lines.sh $(BUILD)/cov/runs/annotated $(BUILD)/cov/runs/merged.dat $(ROOT)/rtl/cq_seq_*.v $(ROOT)/rtl/cq_sequencer.v

clean:
	rm -rf $(BUILD)
