# ============================================================================
# Makefile : lint, tests, synthesis lint and synthesis of both blocks
# ============================================================================

include tools/tools.mk
include syn/asap7.mk
include tools/pnr.mk
include dv/bposd/logicals.mk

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

# Sequencer: its own top and file lists, linted and elaborated beside the
# decoder
SEQ_TOP         := cq_sequencer
SEQ_LIST        := rtl/cq_sequencer.f
SEQ_ASAP7_LIST  := rtl/cq_sequencer_asap7.f
SEQ_BUILDS      := seq_d17 seq_d3 seq_d5
PARAMS_seq_d17  := D=17
PARAMS_seq_d3   := D=3
PARAMS_seq_d5   := D=5

# BP+OSD decoder: its own top and file lists, at both codes and check types
BPOSD_TOP        := cq_bposd
BPOSD_LIST       := rtl/cq_bposd.f
BPOSD_ASAP7_LIST := rtl/cq_bposd_asap7.f
BPOSD_BUILDS     := bp_c0_z bp_c0_x bp_c1_z bp_c1_x
PARAMS_bp_c0_z   := CODE=0 CHECK_TYPE=0
PARAMS_bp_c0_x   := CODE=0 CHECK_TYPE=1
PARAMS_bp_c1_z   := CODE=1 CHECK_TYPE=0
PARAMS_bp_c1_x   := CODE=1 CHECK_TYPE=1

# ----------------------------------------------------------------------------
# Blocks for lint and the synthesis lint
# ----------------------------------------------------------------------------
# Each block names its top, its file lists, its shipped builds, the build of
# its asap7 view and the builds that the Verilog-2005 parse reads. Every build
# name is unique across the blocks. A new block joins by this list and its
# own lines.
LINT_BLOCKS         := decoder sequencer bposd

decoder_TOP         := $(TOP)
decoder_LIST        := $(RTL_LIST)
decoder_ASAP7_LIST  := $(ASAP7_LIST)
decoder_BUILDS      := $(BUILDS)
decoder_ASAP7       := asap7
decoder_V2005       := d3
PARAMS_asap7        := $(PARAMS_d17)

sequencer_TOP       := $(SEQ_TOP)
sequencer_LIST      := $(SEQ_LIST)
sequencer_ASAP7_LIST := $(SEQ_ASAP7_LIST)
sequencer_BUILDS    := $(SEQ_BUILDS)
sequencer_ASAP7     := seq_asap7
sequencer_V2005     := $(SEQ_BUILDS)
PARAMS_seq_asap7    := $(PARAMS_seq_d17)

bposd_TOP           := $(BPOSD_TOP)
bposd_LIST          := $(BPOSD_LIST)
bposd_ASAP7_LIST    := $(BPOSD_ASAP7_LIST)
bposd_BUILDS        := $(BPOSD_BUILDS)
bposd_ASAP7         := bp_asap7
bposd_V2005         := $(BPOSD_BUILDS)
PARAMS_bp_asap7     := $(PARAMS_bp_c0_z)

LINT_BUILDS   = $(foreach block,$(LINT_BLOCKS),$($(block)_BUILDS) $($(block)_ASAP7))
V2005_BUILDS  = $(foreach block,$(LINT_BLOCKS),$($(block)_V2005))

# ----------------------------------------------------------------------------
# Open lint tools
# ----------------------------------------------------------------------------
VERILATOR       ?= verilator
SLANG           ?= slang
LINT_DIR        := $(BUILD_DIR)/lint
VERILATOR_WAIVERS := lint/verilator.vlt
SLANG_WAIVERS   := lint/slang.f

# Verible formatting and style of every RTL file
VERIBLE_FORMAT  ?= verible-verilog-format
VERIBLE_LINT    ?= verible-verilog-lint
VERIBLE_FLAGS   := lint/verible_format.flags
VERIBLE_RULES   := lint/verible_lint.rules
VERIBLE_FILES    = $(sort $(wildcard rtl/*.v rtl/asap7/*.v))

# Icarus in its Verilog-2005 mode refuses SystemVerilog in the RTL
IVERILOG        ?= iverilog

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

.PHONY: ci test-total $(TEST_NAMES:%=suite-%) ci-step-lint ci-step-formal ci-step-coverage ci-step-mutants \
        tools-check lint lint-verilator lint-slang lint-format lint-verible lint-v2005 test perf model-test formal equiv coverage mutants elab synth clean help \
        pnr pnr-unit gate gate-smoke gate-reset gate-seq-smoke gate-seq-reset \
        $(LINT_BUILDS:%=lint-verilator-%) $(LINT_BUILDS:%=lint-slang-%) $(LINT_BUILDS:%=elab-%) \
        $(V2005_BUILDS:%=lint-v2005-%) synth-seq synth-bposd perf-seq-stream perf-seq-burst \
        perf-bposd-stream perf-bposd-latency

help:
	@echo "make lint   Verilator and slang lint of every shipped build, Verible format and lint"
	@echo "make test   testbenches (dv/Makefile) and the measured targets"
	@echo "make perf   throughput, latency, burst and low-weight targets at D=17"
	@echo "make perf-seq-stream, perf-seq-burst  sequencer with two decoders at D=17"
	@echo "make perf-bposd-stream, perf-bposd-latency  BP+OSD stream and latency targets"
	@echo "make elab   synthesis lint: latches, loops, undriven and multiple drivers"
	@echo "make synth  synthesis at D=17 with four engines, ASAP7 slow corner"
	@echo "make synth-seq  synthesis of the sequencer at D=17, ASAP7 slow corner"
	@echo "make pnr    layout and equivalence of the decoder units (UNIT=NAME for one, BLOCK=sequencer or bposd)"
	@echo "make gate   decoder and sequencer netlists: one test each and reset from unknown state"
	@echo "make formal    SymbiYosys proofs at D=3"
	@echo "make equiv     equivalence of synthesized units with their RTL"
	@echo "make coverage  line and branch coverage of the RTL"
	@echo "make mutants   the mutant table against its tests"
	@echo "make ci        lint, elab, formal, coverage, mutants and test side by side (CI_CORES=N)"

# ============================================================================
# CI
# ============================================================================
# The parts of make ci run side by side through .ci/steps.py, each as a
# ci-step-NAME target with CI_STEP_JOBS jobs of its own. A step is written
# as NAME:SHARE, its job count being SHARE eighths of the cores, and the
# longest steps are listed first. CI_AFTER_NAME names the steps that NAME
# waits for. Every step runs, any failed step fails ci, and the test total
# is printed last.
CI_CORES     ?= $(shell nproc 2>/dev/null || echo 2)
CI_LOAD      ?= 1.5
CI_DIR       := $(BUILD_DIR)/ci
CI_STEP_JOBS ?= 1

# The mutants take their baseline from the logs and builds of the decoder's
# and the sequencer's testbenches, and coverage merges the data of the
# coverage builds' runs, so both wait for those suites. The decoder's suite
# and the mutants then hold the longest chain, so each takes every core of a
# small machine. The proofs run as one job there for about half an hour, so
# they start beside the decoder's suite. A test suite missing here gets a
# share of 2.
CI_SHARES := test-dv:8 formal:2 test-dv_seq:2 test-dv_bposd:2 mutants:8 test-dv_system:2 lint:2 test-dv_perf:2 \
             test-dv_model:1 test-dv_seq_model:1 test-dv_bposd_model:1 coverage:1
CI_AFTER_mutants  := test-dv test-dv_seq test-dv_bposd
CI_AFTER_coverage := test-dv test-dv_seq test-dv_system test-dv_bposd
CI_LISTED  = $(foreach step,$(CI_SHARES),$(word 1,$(subst :, ,$(step))))
ci_after   = $(if $(CI_AFTER_$(1)),:$(subst $(eval) ,+,$(strip $(CI_AFTER_$(1)))))
CI_STEPS   = $(foreach step,$(CI_SHARES),$(step)$(call ci_after,$(word 1,$(subst :, ,$(step))))) \
             $(addsuffix :2,$(filter-out $(CI_LISTED),$(TEST_NAMES:%=test-%)))

# Compiler cache
# The mutant builds compile the same testbench and Verilator runtime once
# per configuration again, and once more for each row that keeps a copy of
# its own, so ccache serves them from build/ccache where it is found.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE       ?= ccache
export CCACHE_DIR     ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
endif

ci:
	$(call require_files,.ci/steps.py)
	@rm -rf $(CI_DIR) $(TEST_LOGS)
	@$(PYTHON) .ci/steps.py --make "$(MAKE)" --cores $(CI_CORES) --load $(CI_LOAD) --log-dir $(CI_DIR) \
	  --total test-total $(CI_STEPS)

# Lint and the synthesis lint share the macro stubs, so they are one step.
# Its longest targets are named first, longest first, so that with two jobs
# the last target to start is a short one. Verilator and slang spend most of
# the step elaborating the D = 17 decoder's constant tables.
LINT_FIRST := lint-verilator-d17 lint-verilator-asap7 lint-slang-d17 lint-slang-asap7 \
              lint-verilator-seq_d17 lint-verilator-seq_asap7 lint-v2005-seq_d17 \
              lint-verilator-bp_c0_z lint-verilator-bp_asap7 lint-verilator-bp_c0_x

ci-step-lint:
	$(MAKE) --no-print-directory -k -j$(CI_STEP_JOBS) --output-sync=target $(LINT_FIRST) lint elab

ci-step-formal:
	$(MAKE) --no-print-directory formal FORMAL_JOBS=$(CI_STEP_JOBS)

ci-step-coverage:
	$(call require_files,dv/coverage/Makefile)
	$(MAKE) --no-print-directory -C dv/coverage coverage-reuse

ci-step-mutants:
	$(MAKE) --no-print-directory mutants MUTANT_JOBS=$(CI_STEP_JOBS)

ci-step-test-%:
	@$(MAKE) --no-print-directory suite-$* JOBS=$(CI_STEP_JOBS); \
	name=$*; $(suite_counts); exit $$code

tools-check:
	$(call require_tools,$(VERILATOR) $(SLANG) $(VERIBLE_FORMAT) $(VERIBLE_LINT) $(IVERILOG) $(PYTHON) $(TEAM_TOOLS))
	@echo "tools found: $(VERILATOR) $(SLANG) $(VERIBLE_FORMAT) $(VERIBLE_LINT) $(IVERILOG) $(PYTHON) $(TEAM_TOOLS)"

# ============================================================================
# Lint
# ============================================================================
lint: lint-verilator lint-slang lint-format lint-verible lint-v2005 lint-bp-logicals
lint-verilator: $(LINT_BUILDS:%=lint-verilator-%)
lint-slang: $(LINT_BUILDS:%=lint-slang-%)

# The RTL is Verilog-2005. Icarus in that mode refuses SystemVerilog while
# it parses. The decoder's small D = 3 build serves for all of its builds,
# because the distance-17 geometry takes minutes to elaborate there.
lint-v2005: $(V2005_BUILDS:%=lint-v2005-%)

# Lint of one build: $(1) block, $(2) build, $(3) file list, $(4) further
# files. The asap7 view reads the port-only macro modules.
define lint_rules
lint-verilator-$(2): $(4)
	$$(call require_tools,$$(VERILATOR))
	$$(call require_files,$(3) $$(VERILATOR_WAIVERS))
	$(if $(4),$$(call require_macros))
	@mkdir -p $$(LINT_DIR)
	@echo "verilator lint $(2) ($$(PARAMS_$(2)))"
	@$$(VERILATOR) --lint-only -Wall --top-module $$($(1)_TOP) $$(VERILATOR_WAIVERS) \
	  $$(addprefix -G,$$(PARAMS_$(2))) -f $(3) $(4) > $$(LINT_DIR)/verilator_$(2).log 2>&1 \
	  || { cat $$(LINT_DIR)/verilator_$(2).log; exit 1; }

lint-slang-$(2): $(4)
	$$(call require_tools,$$(SLANG))
	$$(call require_files,$(3) $$(SLANG_WAIVERS))
	$(if $(4),$$(call require_macros))
	@mkdir -p $$(LINT_DIR)
	@echo "slang $(2) ($$(PARAMS_$(2)))"
	@$$(SLANG) --quiet -Werror --top $$($(1)_TOP) -f $$(SLANG_WAIVERS) $$(addprefix -G ,$$(PARAMS_$(2))) \
	  -f $(3) $(4) > $$(LINT_DIR)/slang_$(2).log 2>&1 \
	  || { cat $$(LINT_DIR)/slang_$(2).log; exit 1; }

elab-$(2): $(4)
	$$(call require_tools,$$(SYNTH))
	$$(call require_files,$(3))
	$(if $(4),$$(call require_macros))
	@mkdir -p $$(ELAB_DIR)
	@echo "synthesis lint $(2) ($$(PARAMS_$(2)))"
	@$$(SYNTH_LINT) --top $$($(1)_TOP) $$(addprefix -G ,$$(PARAMS_$(2))) -f $(3) \
	  $(if $(4),$$(SYNTH_LINT_MODEL) $(4) $$(addprefix $$(SYNTH_LINT_BLACKBOX) ,$$(ASAP7_MACROS))) \
	  > $$(ELAB_DIR)/$(2).log 2>&1 \
	  || { cat $$(ELAB_DIR)/$(2).log; exit 1; }
endef

define v2005_rule
lint-v2005-$(2):
	$$(call require_tools,$$(IVERILOG))
	$$(call require_files,$(3))
	@mkdir -p $$(LINT_DIR)
	@echo "verilog-2005 elaboration $(2) ($$(PARAMS_$(2)))"
	@$$(IVERILOG) -g2005 -o /dev/null -s $$($(1)_TOP) -I rtl $$(addprefix -P$$($(1)_TOP).,$$(PARAMS_$(2))) \
	  $$$$(grep '^rtl/.*\.v$$$$' $(3)) > $$(LINT_DIR)/v2005_$(2).log 2>&1 \
	  || { cat $$(LINT_DIR)/v2005_$(2).log; exit 1; }
endef

$(foreach block,$(LINT_BLOCKS), \
  $(foreach build,$($(block)_BUILDS),$(eval $(call lint_rules,$(block),$(build),$($(block)_LIST)))) \
  $(foreach build,$($(block)_ASAP7),$(eval $(call lint_rules,$(block),$(build),$($(block)_ASAP7_LIST),$(MACRO_STUBS)))) \
  $(foreach build,$($(block)_V2005),$(eval $(call v2005_rule,$(block),$(build),$($(block)_LIST)))))

# Verible prints nothing for a file that passes. A file it cannot parse
# still exits 0 from the format check, so any output counts as a failure.
lint-format:
	$(call require_tools,$(VERIBLE_FORMAT))
	$(call require_files,$(VERIBLE_FLAGS))
	@test -n "$(VERIBLE_FILES)" || { echo "error: no RTL file for the format check"; exit 1; }
	@mkdir -p $(LINT_DIR)
	@echo "verible format check ($(words $(VERIBLE_FILES)) files)"
	@rm -f $(LINT_DIR)/verible_format.log; failed=""; \
	for file in $(VERIBLE_FILES); do \
	  output=$$($(VERIBLE_FORMAT) --flagfile=$(VERIBLE_FLAGS) --verify $$file 2>&1); \
	  status=$$?; \
	  if [ $$status -ne 0 ] || [ -n "$$output" ]; then \
	    failed="$$failed $$file"; \
	    echo "$$file: exit $$status $$output" >> $(LINT_DIR)/verible_format.log; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then \
	  echo "error: not in Verible format (details in $(LINT_DIR)/verible_format.log):"; \
	  for file in $$failed; do echo "  $$file"; done; \
	  exit 1; \
	fi

lint-verible:
	$(call require_tools,$(VERIBLE_LINT))
	$(call require_files,$(VERIBLE_RULES))
	@test -n "$(VERIBLE_FILES)" || { echo "error: no RTL file for Verible lint"; exit 1; }
	@mkdir -p $(LINT_DIR)
	@echo "verible lint ($(words $(VERIBLE_FILES)) files)"
	@$(VERIBLE_LINT) --rules_config=$(VERIBLE_RULES) $(VERIBLE_FILES) \
	  > $(LINT_DIR)/verible_lint.log 2>&1 \
	  || { cat $(LINT_DIR)/verible_lint.log; exit 1; }

# Port-only macro modules for lint, made from the macros' Liberty files
$(MACRO_STUBS): syn/liberty_stubs.py $(ASAP7_RAM_FILES)
	$(call require_macros)
	@mkdir -p $(dir $@)
	$(PYTHON) syn/liberty_stubs.py -o $@ $(ASAP7_MACRO_LIBS)

# ============================================================================
# Tests
# ============================================================================
# Each suite ends with its own "N passed, N failed" line, and its log and
# exit code go to build/test. The total adds them up. A suite without that
# line, or that fails without a failed test, counts as one failure.
TEST_SUITES := dv/model:model-test dv/perf:perf dv:test dv/seq/model:model-test dv/seq:test dv/system:test \
               dv/bposd/model:test dv/bposd:test
TEST_LOGS   := $(BUILD_DIR)/test
suite_dir    = $(word 1,$(subst :, ,$(1)))
suite_target = $(word 2,$(subst :, ,$(1)))
suite_name   = $(subst /,_,$(call suite_dir,$(1)))
TEST_NAMES  := $(foreach suite,$(TEST_SUITES),$(call suite_name,$(suite)))

# One suite, whose own failure is left to the total
define suite_rule
suite-$(call suite_name,$(1)):
	$$(call require_files,$(call suite_dir,$(1))/Makefile)
	@mkdir -p $(TEST_LOGS); rm -f $(TEST_LOGS)/$(call suite_name,$(1)).status; start=$$$$(date +%s); \
	$$(MAKE) --no-print-directory -C $(call suite_dir,$(1)) $(call suite_target,$(1)) 2>&1 \
	  | tee $(TEST_LOGS)/$(call suite_name,$(1)).log; code=$$$${PIPESTATUS[0]}; \
	echo "$$$$code $$$$(( $$$$(date +%s) - start ))" > $(TEST_LOGS)/$(call suite_name,$(1)).status
endef
$(foreach suite,$(TEST_SUITES),$(eval $(call suite_rule,$(suite))))

test:
	@rm -rf $(TEST_LOGS)
	@for name in $(TEST_NAMES); do $(MAKE) --no-print-directory suite-$$name; done
	@$(MAKE) --no-print-directory test-total

# Counts of one suite from its log and status file: sets p, f and code
define suite_counts
log=$(TEST_LOGS)/$$name.log; p=0; f=1; code=1; seconds=0; \
if [ ! -f $(TEST_LOGS)/$$name.status ] || [ ! -f $$log ]; then \
  echo "error: suite $$name did not run"; \
else \
  read code seconds < $(TEST_LOGS)/$$name.status; \
  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1); \
  p=$$(echo "$$line" | awk '{print $$1 + 0}'); f=$$(echo "$$line" | awk '{print $$3 + 0}'); \
  if [ -z "$$line" ]; then \
    f=$$((f + 1)); code=1; echo "error: suite $$name printed no 'N passed, N failed' line"; \
  elif [ "$$code" -ne 0 ] && [ "$$f" -eq 0 ]; then \
    f=1; echo "error: suite $$name exited $$code"; \
  fi; \
fi
endef

test-total:
	@status=0; passed=0; failed=0; \
	for name in $(TEST_NAMES); do \
	  $(suite_counts); \
	  printf "suite %-14s %5d passed %3d failed %6d s\n" $$name $$p $$f $$seconds; \
	  [ "$$code" -eq 0 ] || status=1; passed=$$((passed + p)); failed=$$((failed + f)); \
	done; \
	echo "test: $$passed passed, $$failed failed"; \
	exit $$status

model-test:
	$(call require_files,dv/model/Makefile)
	$(MAKE) -C dv/model model-test

FORMAL_JOBS ?= 3

formal:
	$(call require_files,formal/Makefile)
	$(MAKE) -C formal -j$(FORMAL_JOBS) formal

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

# The sequencer with both decoders: stream and burst targets
perf-seq-stream perf-seq-burst:
	$(call require_files,dv/system/Makefile)
	$(MAKE) -C dv/system $@

# BP+OSD stream and latency targets, on the builds of its testbench
perf-bposd-stream perf-bposd-latency:
	$(call require_files,dv/bposd/Makefile)
	$(MAKE) -C dv/bposd $@

perf-%:
	$(call require_files,dv/perf/Makefile)
	$(MAKE) -C dv/perf perf-$*

# ============================================================================
# Synthesis lint
# ============================================================================
ELAB_DIR := $(BUILD_DIR)/elab

elab: $(LINT_BUILDS:%=elab-%)

# ============================================================================
# Synthesis
# ============================================================================
SYNTH_DIR     := $(BUILD_DIR)/synth
SYNTH_PARAMS  := D=17 CHECK_TYPE=0 NUM_ENGINES=4
SYNTH_SDC     := syn/cq_decoder.sdc

# Macro limits of the specification (RAM map and access schedule): an
# engine slice is one u_engine instance with everything below it.
SYNTH_SLICE_INSTANCE := u_engine
SYNTH_SLICE_MACROS   := 64
SYNTH_DESIGN_MACROS  := 300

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
	  --slice-instance $(SYNTH_SLICE_INSTANCE) --slice-macro-limit $(SYNTH_SLICE_MACROS) \
	  --macro-limit $(SYNTH_DESIGN_MACROS) \
	  | tee $(SYNTH_DIR)/summary.rpt

# The sequencer is synthesized whole at full size, with its own
# constraints. Its macro limit is the design's.
SEQ_SYNTH_DIR    := $(BUILD_DIR)/synth_seq
SEQ_SYNTH_PARAMS := D=17 NUM_FEEDLINES=80
SEQ_SYNTH_SDC    := syn/cq_sequencer.sdc

synth-seq:
	$(call require_tools,$(SYNTH) $(PYTHON))
	$(call require_macros)
	$(call require_files,$(SEQ_ASAP7_LIST) $(SEQ_SYNTH_SDC) $(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS))
	@mkdir -p $(SEQ_SYNTH_DIR)
	@echo "synthesis of $(SEQ_TOP) ($(SEQ_SYNTH_PARAMS)), log in $(SEQ_SYNTH_DIR)/synth.log"
	@SYN_TOP=$(SEQ_TOP) SYN_FILELIST=$(SEQ_ASAP7_LIST) SYN_PARAMS="$(SEQ_SYNTH_PARAMS)" \
	  SYN_LIBS="$(ASAP7_WC_LIBS)" SYN_MACRO_LIBS="$(ASAP7_MACRO_LIBS)" \
	  SYN_MACROS="$(ASAP7_MACROS)" SYN_DONT_USE="$(ASAP7_DONT_USE)" \
	  SYN_SDC=$(SEQ_SYNTH_SDC) SYN_OUT=$(SEQ_SYNTH_DIR) SYN_THREADS=$(SYNTH_THREADS) \
	  $(SYNTH_RUN) $(SEQ_SYNTH_DIR)/synth.run.json $(SYNTH_SCRIPT) \
	  > $(SEQ_SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -n 40 $(SEQ_SYNTH_DIR)/synth.log; echo "error: synthesis failed"; exit 1; }
	@$(PYTHON) $(SYNTH_REPORT) --out $(SEQ_SYNTH_DIR) --top $(SEQ_TOP) --log $(SEQ_SYNTH_DIR)/synth.log \
	  --liberty $(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS) --macros $(ASAP7_MACROS) \
	  --macro-limit $(SYNTH_DESIGN_MACROS) --worst-paths 10 \
	  | tee $(SEQ_SYNTH_DIR)/summary.rpt

# The BP+OSD decoder is synthesized whole at full size, with its own
# constraints and the design's macro limit.
BPOSD_SYNTH_DIR    := $(BUILD_DIR)/synth_bposd
BPOSD_SYNTH_PARAMS := CODE=0 CHECK_TYPE=0
BPOSD_SYNTH_SDC    := syn/cq_bposd.sdc

synth-bposd:
	$(call require_tools,$(SYNTH) $(PYTHON))
	$(call require_macros)
	$(call require_files,$(BPOSD_ASAP7_LIST) $(BPOSD_SYNTH_SDC) $(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS))
	@mkdir -p $(BPOSD_SYNTH_DIR)
	@echo "synthesis of $(BPOSD_TOP) ($(BPOSD_SYNTH_PARAMS)), log in $(BPOSD_SYNTH_DIR)/synth.log"
	@SYN_TOP=$(BPOSD_TOP) SYN_FILELIST=$(BPOSD_ASAP7_LIST) SYN_PARAMS="$(BPOSD_SYNTH_PARAMS)" \
	  SYN_LIBS="$(ASAP7_WC_LIBS)" SYN_MACRO_LIBS="$(ASAP7_MACRO_LIBS)" \
	  SYN_MACROS="$(ASAP7_MACROS)" SYN_DONT_USE="$(ASAP7_DONT_USE)" \
	  SYN_SDC=$(BPOSD_SYNTH_SDC) SYN_OUT=$(BPOSD_SYNTH_DIR) SYN_THREADS=$(SYNTH_THREADS) \
	  $(SYNTH_RUN) $(BPOSD_SYNTH_DIR)/synth.run.json $(SYNTH_SCRIPT) \
	  > $(BPOSD_SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -n 40 $(BPOSD_SYNTH_DIR)/synth.log; echo "error: synthesis failed"; exit 1; }
	@$(PYTHON) $(SYNTH_REPORT) --out $(BPOSD_SYNTH_DIR) --top $(BPOSD_TOP) --log $(BPOSD_SYNTH_DIR)/synth.log \
	  --liberty $(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS) --macros $(ASAP7_MACROS) \
	  --macro-limit $(SYNTH_DESIGN_MACROS) --worst-paths 10 \
	  | tee $(BPOSD_SYNTH_DIR)/summary.rpt

# ============================================================================
# Layout
# ============================================================================
# Each unit is synthesized on its own, laid out by the stock flow at the
# slow corner with hold at the fast one, checked from the flow's reports
# and proved equal to its RTL. UNIT=NAME lays out one unit, which need not
# be in the list. Every run starts from an empty folder. BLOCK=sequencer
# lays out the sequencer, which fits the flow whole, from the same config
# and SDC, and BLOCK=bposd the BP+OSD decoder unit by unit at CODE = 0.
BLOCK         ?= decoder
PNR_CONFIG    := pnr/config.mk
PNR_SDC       := pnr/units.sdc
PNR_CHECK     := pnr/check_layout.py
PNR_CORES     ?= 2
UNIT          ?=

# Units and file list of each block
PNR_UNITS_decoder   := cq_apb_regs cq_frame_out cq_commit_reorder cq_syn_ingest cq_defect_store \
                       cq_dispatcher cq_cluster_engine
PNR_LIST_decoder    := $(ASAP7_LIST)
PNR_DIR_decoder     := $(BUILD_DIR)/pnr
PNR_UNITS_sequencer := $(SEQ_TOP)
PNR_LIST_sequencer  := $(SEQ_ASAP7_LIST)
PNR_DIR_sequencer   := $(BUILD_DIR)/pnr_seq
PNR_UNITS_bposd     := cq_bp_regs cq_bp_commit cq_bp_ingest cq_bp_window cq_osd_order cq_osd_elim cq_bp_engine
PNR_LIST_bposd      := $(BPOSD_ASAP7_LIST)
PNR_DIR_bposd       := $(BUILD_DIR)/pnr_bposd
PNR_PARAMS_decoder   := D=17
PNR_PARAMS_sequencer := D=17
PNR_PARAMS_bposd     := CODE=0 CHECK_TYPE=0

# Units that take no check type
PNR_PARAMS_bposd_cq_bp_ingest := CODE=0
PNR_PARAMS_bposd_cq_osd_elim  := CODE=0

PNR_UNITS      = $(PNR_UNITS_$(BLOCK))
PNR_LIST       = $(PNR_LIST_$(BLOCK))
PNR_DIR        = $(PNR_DIR_$(BLOCK))
PNR_PARAMS     = $(or $(PNR_PARAMS_$(BLOCK)_$(UNIT)),$(PNR_PARAMS_$(BLOCK)))
PNR_RUN_UNITS  = $(or $(UNIT),$(PNR_UNITS))
FLOW_MAKEFILE := $(FLOW_HOME)/Makefile

# One unit's folders
pnr_dir         = $(abspath $(PNR_DIR)/$(1))
pnr_flow_dir    = $(call pnr_dir,$(1))/flow
pnr_results_dir = $(call pnr_flow_dir,$(1))/results/asap7/$(1)/base

# Copy of the file list's sources and include files into folder $(1), with
# a list of their absolute paths as $(1)/files.f
pnr_copy_sources = \
	( for file in $$(grep -v '^+' $(PNR_LIST)) \
	              $$(sed -n 's/^+incdir+//p' $(PNR_LIST) | xargs -r -I{} find {} -maxdepth 1 -name '*.vh'); do \
	    cp --parents $$file $(1)/ || exit 1; \
	  done \
	  && sed -e "s|^+incdir+|+incdir+$(1)/|" -e "/^+/!s|^\([^[:space:]]\)|$(1)/\1|" $(PNR_LIST) > $(1)/files.f )

pnr:
	@test -n "$(PNR_UNITS)" || { echo "error: BLOCK=$(BLOCK) is not decoder, sequencer or bposd"; exit 1; }
	$(call require_tools,$(SYNTH) $(PNR) $(EQUIV) $(PYTHON))
	$(call require_macros)
	$(call require_files,$(FLOW_MAKEFILE) $(PNR_CONFIG) $(PNR_SDC) $(PNR_CHECK) $(PNR_LIST))
	@status=0; \
	for unit in $(PNR_RUN_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit BLOCK=$(BLOCK) UNIT=$$unit || status=1; \
	done; \
	echo; \
	$(PYTHON) $(PNR_CHECK) --table $(foreach unit,$(PNR_RUN_UNITS),$(call pnr_dir,$(unit))/layout.json) \
	  | tee $(PNR_DIR)/summary.rpt || status=1; \
	exit $$status

# Steps of one unit: synthesis, layout, report check, equivalence. A failed
# check does not stop the equivalence run, and status.txt records each.
# Synthesis and the reference read one copy of the sources, taken when the
# unit starts, because an edit or a merge in the work tree between the two
# reads would have the check compare two versions of the RTL.
pnr-unit:
	@test -n "$(UNIT)" || { echo "error: pnr-unit needs UNIT=NAME"; exit 1; }
	@test -n "$(PNR_LIST)" || { echo "error: BLOCK=$(BLOCK) is not decoder, sequencer or bposd"; exit 1; }
	@dir=$(call pnr_dir,$(UNIT)); results=$(call pnr_results_dir,$(UNIT)); \
	rm -rf $$dir; mkdir -p $$dir/synth $$results $$dir/equiv/in $$dir/src; \
	start=$$(date +%s); status=0; \
	$(call pnr_copy_sources,$$dir/src) \
	  || { echo "error: $(UNIT): sources of $(PNR_LIST) not copied"; \
	       echo "layout not-run" > $$dir/status.txt; exit 1; }; \
	source="$$(git rev-parse --short HEAD 2>/dev/null || echo unknown)"; \
	if [ -n "$$(git status --porcelain -- $$(sed 's/^+incdir+//' $(PNR_LIST)) 2>/dev/null)" ]; then \
	  source="$$source-modified"; fi; \
	echo "$(UNIT): synthesis ($(PNR_PARAMS)) of the sources at $$source, log in $$dir/synth/synth.log"; \
	$(call PNR_SYNTH,$$dir/synth,$(UNIT),$$dir/src/files.f,$(PNR_PARAMS),$(PNR_SDC)) \
	  > $$dir/synth/synth.log 2>&1 \
	  || { tail -n 20 $$dir/synth/synth.log; echo "error: $(UNIT): synthesis failed"; \
	       echo "layout not-run" > $$dir/status.txt; exit 1; }; \
	macros="$$(grep -oE '\<fake(ram|regfile)[0-9]*_[0-9]+x[0-9]+\>' $$dir/synth/$(UNIT).v | sort -u | tr '\n' ' ')"; \
	echo "$(UNIT): layout with macros: $${macros:-none}, log in $$dir/flow.log"; \
	cp $$dir/synth/$(UNIT).v $$results/1_2_yosys.v; \
	cp $(PNR_SDC) $$results/1_2_yosys.sdc; \
	flow_start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(FLOW_MAKEFILE) finish \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(UNIT) WORK_HOME=$$dir/flow \
	  SYNTH_NETLIST_FILES=$$dir/synth/$(UNIT).v MACRO_NAMES="$$macros" \
	  NUM_CORES=$(PNR_CORES) $(PNR_FLOW_TOOLS) \
	  -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc \
	  > $$dir/flow.log 2>&1; flow_status=$$?; \
	flow_seconds=$$(( $$(date +%s) - flow_start )); \
	if [ $$flow_status -ne 0 ]; then \
	  tail -n 30 $$dir/flow.log; echo "error: $(UNIT): layout flow failed"; \
	  layout=failed; status=1; \
	elif $(PYTHON) $(PNR_CHECK) --unit $(UNIT) --json $$dir/layout.json \
	    --reports $$dir/flow/reports/asap7/$(UNIT)/base --logs $$dir/flow/logs/asap7/$(UNIT)/base \
	    --results $$results; then \
	  layout=met; \
	else \
	  layout=unmet; status=1; \
	fi; \
	equivalence=not-run; \
	if [ -s $$results/6_final.v ]; then \
	  echo "$(UNIT): equivalence of the routed netlist, log in $$dir/equiv/equiv.log"; \
	  cp $$results/6_final.v $$dir/equiv/in/net.v; \
	  cp -r $$dir/synth/stages $$dir/equiv/in/stages; \
	  if $(call PNR_REF,$$dir/equiv/in,$(UNIT),$$dir/src/files.f,$(PNR_PARAMS)) > $$dir/equiv/ref.log 2>&1 \
	     && $(call PNR_EQUIV_JOB,$$dir/equiv/job.yaml,$(UNIT),$$dir/equiv/in/findings.txt) \
	     && ( cd $$dir/equiv && $(call PNR_EQUIV,job.yaml) > run.log 2>&1 ); then \
	    equivalence=proved; \
	  else \
	    equivalence=failed; status=1; tail -n 5 $$dir/equiv/ref.log $$dir/equiv/run.log 2>/dev/null; \
	  fi; \
	fi; \
	seconds=$$(( $$(date +%s) - start )); \
	printf "layout %s\nequivalence %s\nsource %s\nflow_seconds %s\nseconds %s\n" \
	  $$layout $$equivalence $$source $$flow_seconds $$seconds > $$dir/status.txt; \
	echo "$(UNIT): layout $$layout, equivalence $$equivalence, $$seconds s"; \
	exit $$status

# ============================================================================
# Gate level
# ============================================================================
# The synthesized decoder and sequencer at D = 17 each run one top-level
# test bit-exact against their models, and from unknown state must leave
# reset with every control output known. The bound checkers are left out,
# because they read signals inside the units that the netlist does not
# keep.
GATE_DIR          := $(BUILD_DIR)/gate
GATE_NETLIST      := $(SYNTH_DIR)/$(TOP).v
GATE_CELLS        := $(GATE_DIR)/cells.v
GATE_KIT_CELLS     = $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_$(ASAP7_VT)_TT_*.v)
GATE_MACRO_MODELS  = $(addprefix dv/models/,$(addsuffix .v,$(ASAP7_MACROS)))
GATE_RESET_TB     := pnr/tb_gate_reset.sv
GATE_TEST         ?= smoke
GATE_RTL           = $(filter rtl/%,$(shell cat $(ASAP7_LIST) 2>/dev/null)) $(wildcard rtl/*.vh)
GATE_MODEL_SRCS    = $(filter-out %/cq_model_test.cpp %/cq_case_search.cpp,$(wildcard dv/model/*.cpp))
GATE_CXX_FLAGS    := -std=c++17 -O2 -I$(abspath dv/model) -I$(abspath dv/tb) -I$(abspath include) \
                     -DCQ_D=17 -DCQ_CHECK_TYPE=0 -DCQ_MAX_DEFECTS=1024 -DCQ_NUM_ENGINES=4 -DCQ_RING_SLOTS=8
GATE_VFLAGS       := --cc --exe --build -Wno-fatal -x-assign unique --x-initial unique --build-jobs 2 \
                     -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1"

gate: gate-smoke gate-reset gate-seq-smoke gate-seq-reset

$(GATE_NETLIST): $(GATE_RTL) $(ASAP7_LIST) $(SYNTH_SDC)
	$(MAKE) --no-print-directory synth

$(GATE_CELLS): $(ASAP7_WC_LIBS)
	$(call require_tools,$(SYNTH))
	@mkdir -p $(dir $@)
	$(call GATE_MODELS,$@) > $(GATE_DIR)/cells.log 2>&1 || { cat $(GATE_DIR)/cells.log; exit 1; }

gate-smoke: $(GATE_NETLIST) $(GATE_CELLS)
	$(call require_tools,$(SIM))
	$(call require_macros)
	$(call require_files,$(GATE_MACRO_MODELS) dv/tb/bench.cpp dv/tb/tests.cpp dv/summary.sh)
	@rm -rf $(GATE_DIR)/smoke; mkdir -p $(GATE_DIR)/smoke
	@echo "gate-level $(GATE_TEST) test of $(GATE_NETLIST), log in $(GATE_DIR)/smoke"
	@$(GATE_VERILATE) $(GATE_VFLAGS) --top-module $(TOP) --Mdir $(GATE_DIR)/smoke -CFLAGS "$(GATE_CXX_FLAGS)" \
	  $(GATE_NETLIST) $(GATE_CELLS) $(GATE_MACRO_MODELS) dv/tb/bench.cpp dv/tb/tests.cpp $(GATE_MODEL_SRCS) \
	  > $(GATE_DIR)/smoke/build.log 2>&1 || { tail -n 40 $(GATE_DIR)/smoke/build.log; exit 1; }
	@cd $(GATE_DIR)/smoke && ./V$(TOP) +verilator+rand+reset+2 +cases=$(abspath dv/tests/cases) \
	  +test=$(GATE_TEST) > run.log 2>&1; echo "exit $$?" >> run.log
	@dv/summary.sh $(GATE_DIR)/smoke/run.log

gate-reset: $(GATE_NETLIST)
	$(call require_tools,$(SIM))
	$(call require_macros)
	$(call require_files,$(GATE_RESET_TB) $(GATE_KIT_CELLS) $(GATE_MACRO_MODELS))
	@rm -rf $(GATE_DIR)/reset; mkdir -p $(GATE_DIR)/reset
	@echo "gate-level reset from unknown state, log in $(GATE_DIR)/reset/run.log"
	@cd $(GATE_DIR)/reset && $(call GATE_SIM,tb_gate_reset) $(abspath $(GATE_RESET_TB) $(GATE_NETLIST)) \
	  $(GATE_KIT_CELLS) $(abspath $(GATE_MACRO_MODELS)) > run.log 2>&1 \
	  || { tail -n 20 run.log; echo "error: gate-level reset run failed"; exit 1; }
	@grep -q '^PASS gate_reset' $(GATE_DIR)/reset/run.log \
	  || { tail -n 20 $(GATE_DIR)/reset/run.log; echo "error: no pass line in the reset run"; exit 1; }
	@grep '^PASS gate_reset' $(GATE_DIR)/reset/run.log

# Sequencer netlist of make synth-seq, with the testbench of dv/seq and its
# list of known failures, so SEQ_GATE_TEST=all judges as the RTL run does
SEQ_GATE_NETLIST   := $(SEQ_SYNTH_DIR)/$(SEQ_TOP).v
SEQ_GATE_RESET_TB  := pnr/tb_gate_reset_seq.sv
SEQ_GATE_TEST      ?= noise_z_reset
SEQ_GATE_RTL        = $(filter rtl/%,$(shell cat $(SEQ_ASAP7_LIST) 2>/dev/null)) $(wildcard rtl/*.vh)
SEQ_GATE_TB_SRCS    = $(sort $(wildcard dv/seq/tb/*.cpp))
SEQ_GATE_MODEL_SRCS = $(filter-out %_test.cpp %_main.cpp,$(wildcard dv/seq/model/*.cpp)) \
                      $(addprefix dv/model/,cq_geometry.cpp cq_window.cpp cq_stream.cpp)
SEQ_GATE_CXX_FLAGS := -std=c++17 -O2 -I$(abspath dv/seq/tb) -I$(abspath dv/seq/model) -I$(abspath dv/model) \
                      -DCQ_SEQ_RTL -DCQ_D=17

$(SEQ_GATE_NETLIST): $(SEQ_GATE_RTL) $(SEQ_ASAP7_LIST) $(SEQ_SYNTH_SDC)
	$(MAKE) --no-print-directory synth-seq

gate-seq-smoke: $(SEQ_GATE_NETLIST) $(GATE_CELLS)
	$(call require_tools,$(SIM))
	$(call require_macros)
	$(call require_files,$(GATE_MACRO_MODELS) $(SEQ_GATE_TB_SRCS) $(SEQ_GATE_MODEL_SRCS) dv/seq/summary.sh \
	  dv/seq/known_failures.txt)
	@rm -rf $(GATE_DIR)/seq_smoke; mkdir -p $(GATE_DIR)/seq_smoke
	@echo "gate-level $(SEQ_GATE_TEST) test of $(SEQ_GATE_NETLIST), log in $(GATE_DIR)/seq_smoke"
	@$(GATE_VERILATE) $(GATE_VFLAGS) --top-module $(SEQ_TOP) --Mdir $(GATE_DIR)/seq_smoke \
	  -CFLAGS "$(SEQ_GATE_CXX_FLAGS)" $(SEQ_GATE_NETLIST) $(GATE_CELLS) $(GATE_MACRO_MODELS) \
	  $(SEQ_GATE_TB_SRCS) $(SEQ_GATE_MODEL_SRCS) \
	  > $(GATE_DIR)/seq_smoke/build.log 2>&1 || { tail -n 40 $(GATE_DIR)/seq_smoke/build.log; exit 1; }
	@cd $(GATE_DIR)/seq_smoke && ./V$(SEQ_TOP) +verilator+rand+reset+2 +test=$(SEQ_GATE_TEST) \
	  > run.log 2>&1; echo "exit $$?" >> run.log
	@dv/seq/summary.sh dv/seq/known_failures.txt $(GATE_DIR)/seq_smoke/run.log

gate-seq-reset: $(SEQ_GATE_NETLIST)
	$(call require_tools,$(SIM))
	$(call require_macros)
	$(call require_files,$(SEQ_GATE_RESET_TB) $(GATE_KIT_CELLS) $(GATE_MACRO_MODELS))
	@rm -rf $(GATE_DIR)/seq_reset; mkdir -p $(GATE_DIR)/seq_reset
	@echo "gate-level sequencer reset from unknown state, log in $(GATE_DIR)/seq_reset/run.log"
	@cd $(GATE_DIR)/seq_reset && $(call GATE_SIM,tb_gate_reset_seq) $(abspath $(SEQ_GATE_RESET_TB) $(SEQ_GATE_NETLIST)) \
	  $(GATE_KIT_CELLS) $(abspath $(GATE_MACRO_MODELS)) > run.log 2>&1 \
	  || { tail -n 20 run.log; echo "error: gate-level sequencer reset run failed"; exit 1; }
	@grep -q '^PASS gate_reset_seq' $(GATE_DIR)/seq_reset/run.log \
	  || { tail -n 20 $(GATE_DIR)/seq_reset/run.log; echo "error: no pass line in the sequencer reset run"; exit 1; }
	@grep '^PASS gate_reset_seq' $(GATE_DIR)/seq_reset/run.log

clean:
	rm -rf $(BUILD_DIR)
