# ============================================================================
# Makefile : lint, tests, synthesis lint and synthesis of cq_decoder
# ============================================================================

include tools/tools.mk
include syn/asap7.mk

.DEFAULT_GOAL := ci
.DELETE_ON_ERROR:
SHELL        := /bin/bash
.SHELLFLAGS  := -o pipefail -c

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
TOP             := cq_decoder
RTL_LIST        := rtl/cq_decoder.f
ASAP7_LIST      := rtl/cq_decoder_asap7.f
ASAP7_RAM_FILES  = $(wildcard rtl/asap7/*.v)
BUILD_DIR       := build
MACRO_STUBS     := $(BUILD_DIR)/macros/asap7_macro_stubs.v
PYTHON          ?= python3

# Shipped builds: name and parameters of the top
BUILDS          := d17 d3 d5 d5_xcheck
PARAMS_d17      := D=17 CHECK_TYPE=0
PARAMS_d3       := D=3 CHECK_TYPE=0
PARAMS_d5       := D=5 CHECK_TYPE=0
PARAMS_d5_xcheck := D=5 CHECK_TYPE=1

# ----------------------------------------------------------------------------
# Open lint tools
# ----------------------------------------------------------------------------
VERILATOR       ?= verilator
SLANG           ?= slang
LINT_DIR        := $(BUILD_DIR)/lint
VERILATOR_WAIVERS := lint/verilator.vlt
SLANG_WAIVERS   := lint/slang.f
VERILATOR_LINT   = $(VERILATOR) --lint-only -Wall --top-module $(TOP) $(VERILATOR_WAIVERS)
SLANG_LINT       = $(SLANG) --quiet -Werror --top $(TOP) -f $(SLANG_WAIVERS)

# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
# A check that cannot run fails, so every command and input is looked up
# before it is used.
define require_tools
	@for tool in $(1); do \
	  command -v $$tool >/dev/null 2>&1 || { echo "error: $$tool is not on PATH"; exit 1; }; \
	done
endef

define require_files
	@for file in $(1); do \
	  test -s $$file || { echo "error: $$file is missing"; exit 1; }; \
	done
endef

# The asap7 view must name macros, and each needs its Liberty file.
define require_macros
	$(call require_files,$(ASAP7_LIST) $(ASAP7_RAM_FILES))
	@test -n "$(ASAP7_MACROS)" || { echo "error: the asap7 RAM views name no macro"; exit 1; }
	$(call require_files,$(ASAP7_MACRO_LIBS))
endef

.PHONY: ci tools-check lint lint-verilator lint-slang test perf model-test formal equiv coverage mutants elab synth clean help \
        $(BUILDS:%=lint-verilator-%) $(BUILDS:%=lint-slang-%) $(BUILDS:%=elab-%) \
        lint-verilator-asap7 lint-slang-asap7 elab-asap7

help:
	@echo "make lint   Verilator and slang lint of every shipped build"
	@echo "make test   testbenches (dv/Makefile) and the measured targets"
	@echo "make perf   throughput, latency, burst and low-weight targets at D=17"
	@echo "make elab   synthesis lint: latches, loops, undriven and multiple drivers"
	@echo "make synth  synthesis at D=17 with four engines, ASAP7 slow corner"
	@echo "make formal    SymbiYosys proofs at D=3"
	@echo "make equiv     equivalence of synthesized units with their RTL"
	@echo "make coverage  line and branch coverage of the RTL"
	@echo "make mutants   the mutant table against its tests"
	@echo "make ci        lint, test, elab, formal, coverage and mutants"

# Lint and the synthesis lint run in parallel, then the tests with their
# own parallel builds. Every part runs even when an earlier one fails.
CI_JOBS ?= $(shell nproc 2>/dev/null || echo 2)

ci:
	@status=0; \
	$(MAKE) --no-print-directory -j$(CI_JOBS) --output-sync=target lint elab || status=1; \
	$(MAKE) --no-print-directory formal || status=1; \
	$(MAKE) --no-print-directory coverage || status=1; \
	$(MAKE) --no-print-directory mutants || status=1; \
	$(MAKE) --no-print-directory test || status=1; \
	exit $$status

tools-check:
	$(call require_tools,$(VERILATOR) $(SLANG) $(PYTHON) $(TEAM_TOOLS))
	@echo "tools found: $(VERILATOR) $(SLANG) $(PYTHON) $(TEAM_TOOLS)"

# ============================================================================
# Lint
# ============================================================================
lint: lint-verilator lint-slang

lint-verilator: $(BUILDS:%=lint-verilator-%) lint-verilator-asap7
lint-slang: $(BUILDS:%=lint-slang-%) lint-slang-asap7

$(BUILDS:%=lint-verilator-%): lint-verilator-%:
	$(call require_tools,$(VERILATOR))
	$(call require_files,$(RTL_LIST) $(VERILATOR_WAIVERS))
	@mkdir -p $(LINT_DIR)
	@echo "verilator lint $* ($(PARAMS_$*))"
	@$(VERILATOR_LINT) $(addprefix -G,$(PARAMS_$*)) -f $(RTL_LIST) \
	  > $(LINT_DIR)/verilator_$*.log 2>&1 \
	  || { cat $(LINT_DIR)/verilator_$*.log; exit 1; }

lint-verilator-asap7: $(MACRO_STUBS)
	$(call require_tools,$(VERILATOR))
	$(call require_files,$(VERILATOR_WAIVERS))
	$(call require_macros)
	@mkdir -p $(LINT_DIR)
	@echo "verilator lint asap7 view ($(PARAMS_d17))"
	@$(VERILATOR_LINT) $(addprefix -G,$(PARAMS_d17)) -f $(ASAP7_LIST) $(MACRO_STUBS) \
	  > $(LINT_DIR)/verilator_asap7.log 2>&1 \
	  || { cat $(LINT_DIR)/verilator_asap7.log; exit 1; }

$(BUILDS:%=lint-slang-%): lint-slang-%:
	$(call require_tools,$(SLANG))
	$(call require_files,$(RTL_LIST) $(SLANG_WAIVERS))
	@mkdir -p $(LINT_DIR)
	@echo "slang $* ($(PARAMS_$*))"
	@$(SLANG_LINT) $(addprefix -G ,$(PARAMS_$*)) -f $(RTL_LIST) \
	  > $(LINT_DIR)/slang_$*.log 2>&1 \
	  || { cat $(LINT_DIR)/slang_$*.log; exit 1; }

lint-slang-asap7: $(MACRO_STUBS)
	$(call require_tools,$(SLANG))
	$(call require_files,$(SLANG_WAIVERS))
	$(call require_macros)
	@mkdir -p $(LINT_DIR)
	@echo "slang asap7 view ($(PARAMS_d17))"
	@$(SLANG_LINT) $(addprefix -G ,$(PARAMS_d17)) -f $(ASAP7_LIST) $(MACRO_STUBS) \
	  > $(LINT_DIR)/slang_asap7.log 2>&1 \
	  || { cat $(LINT_DIR)/slang_asap7.log; exit 1; }

# Port-only macro modules for lint, made from the macros' Liberty files
$(MACRO_STUBS): syn/liberty_stubs.py $(ASAP7_RAM_FILES)
	$(call require_macros)
	@mkdir -p $(dir $@)
	$(PYTHON) syn/liberty_stubs.py -o $@ $(ASAP7_MACRO_LIBS)

# ============================================================================
# Tests
# ============================================================================
test:
	$(call require_files,dv/Makefile dv/perf/Makefile)
	@status=0; \
	$(MAKE) -C dv/model model-test || status=1; \
	$(MAKE) -C dv/perf perf || status=1; \
	$(MAKE) -C dv test || status=1; \
	exit $$status

model-test:
	$(call require_files,dv/model/Makefile)
	$(MAKE) -C dv/model model-test

formal:
	$(call require_files,formal/Makefile)
	$(MAKE) -C formal -j3 formal

equiv:
	$(call require_files,formal/Makefile)
	$(MAKE) -C formal equiv

coverage:
	$(call require_files,dv/coverage/Makefile)
	$(MAKE) -C dv/coverage coverage

mutants:
	$(call require_files,dv/mutants/Makefile)
	$(MAKE) -C dv/mutants mutants

perf:
	$(call require_files,dv/perf/Makefile)
	$(MAKE) -C dv/perf perf

perf-%:
	$(call require_files,dv/perf/Makefile)
	$(MAKE) -C dv/perf perf-$*

# ============================================================================
# Synthesis lint
# ============================================================================
ELAB_DIR := $(BUILD_DIR)/elab

elab: $(BUILDS:%=elab-%) elab-asap7

$(BUILDS:%=elab-%): elab-%:
	$(call require_tools,$(SYNTH))
	$(call require_files,$(RTL_LIST))
	@mkdir -p $(ELAB_DIR)
	@echo "synthesis lint $* ($(PARAMS_$*))"
	@$(SYNTH_LINT) --top $(TOP) $(addprefix -G ,$(PARAMS_$*)) -f $(RTL_LIST) \
	  > $(ELAB_DIR)/$*.log 2>&1 \
	  || { cat $(ELAB_DIR)/$*.log; exit 1; }

elab-asap7: $(MACRO_STUBS)
	$(call require_tools,$(SYNTH))
	$(call require_macros)
	@mkdir -p $(ELAB_DIR)
	@echo "synthesis lint asap7 view ($(PARAMS_d17)), macros as black boxes"
	@$(SYNTH_LINT) --top $(TOP) $(addprefix -G ,$(PARAMS_d17)) -f $(ASAP7_LIST) \
	  $(SYNTH_LINT_MODEL) $(MACRO_STUBS) \
	  $(addprefix $(SYNTH_LINT_BLACKBOX) ,$(ASAP7_MACROS)) \
	  > $(ELAB_DIR)/asap7.log 2>&1 \
	  || { cat $(ELAB_DIR)/asap7.log; exit 1; }

# ============================================================================
# Synthesis
# ============================================================================
SYNTH_DIR     := $(BUILD_DIR)/synth
SYNTH_PARAMS  := D=17 CHECK_TYPE=0 NUM_ENGINES=4
SYNTH_SDC     := syn/cq_decoder.sdc

synth:
	$(call require_tools,$(SYNTH) $(PYTHON))
	$(call require_macros)
	$(call require_files,$(SYNTH_SDC) $(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS))
	@mkdir -p $(SYNTH_DIR)
	@echo "synthesis of $(TOP) ($(SYNTH_PARAMS)), log in $(SYNTH_DIR)/synth.log"
	@SYN_TOP=$(TOP) SYN_FILELIST=$(ASAP7_LIST) SYN_PARAMS="$(SYNTH_PARAMS)" \
	  SYN_LIBS="$(ASAP7_WC_LIBS)" SYN_MACRO_LIBS="$(ASAP7_MACRO_LIBS)" \
	  SYN_MACROS="$(ASAP7_MACROS)" SYN_DONT_USE="$(ASAP7_DONT_USE)" \
	  SYN_SDC=$(SYNTH_SDC) SYN_OUT=$(SYNTH_DIR) SYN_THREADS=$(SYNTH_THREADS) \
	  $(SYNTH_RUN) $(SYNTH_DIR)/synth.run.json $(SYNTH_SCRIPT) \
	  > $(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -n 40 $(SYNTH_DIR)/synth.log; echo "error: synthesis failed"; exit 1; }
	@$(PYTHON) $(SYNTH_REPORT) --out $(SYNTH_DIR) --top $(TOP) --log $(SYNTH_DIR)/synth.log \
	  --liberty $(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS) --macros $(ASAP7_MACROS) \
	  | tee $(SYNTH_DIR)/summary.rpt

clean:
	rm -rf $(BUILD_DIR)
