# ============================================================================
# Makefile : SymbiYosys proofs at distance 3
# ============================================================================

FORMAL_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ROOT       := $(abspath $(FORMAL_DIR)/..)
BUILD      ?= $(ROOT)/build/formal
SBY        ?= sby
SHELL      := /bin/bash

# Wall-clock limit of one proof in seconds. A proof that runs out fails.
# The limit leaves room for the other CI steps, which run beside the proofs.
PROOF_TIME ?= 900

# ----------------------------------------------------------------------------
# Proofs, as file:task
# ----------------------------------------------------------------------------
# Tasks in prove mode are unbounded, tasks in bmc mode are bounded at the
# depth in the .sby, and cover tasks show that the harness reaches the
# behaviour it constrains.
# Each task runs once with the Verilog front end of Yosys and once, as
# slang_TASK, with its slang front end.
# Tasks are listed longest first, so that the last jobs to start are short
# ones and parallel jobs end close together.
TASKS  := engine:cover engine:bmc dispatcher:bmc frame:prove \
          dispatcher:cover queue:prove reorder:prove union:prove \
          collect:bmc osd_elim:prove bp_ctrl:prove credit:prove \
          union:cover queue:cover collect:cover queue:time \
          credit:cover osd_elim:cover bp_ctrl:cover slots:prove \
          slots_reset:prove slots_reset:cover slots:cover reorder:cover \
          frame:cover
PROOFS := $(foreach t,$(TASKS),$(t) $(word 1,$(subst :, ,$(t))):slang_$(word 2,$(subst :, ,$(t))))

# Known failures run and are reported, and neither pass nor fail the
# target. None is listed.
KNOWN_FAILS :=
KNOWN_NAMES := $(foreach p,$(KNOWN_FAILS),$(subst :,_,$(p)))

proof_file = $(word 1,$(subst :, ,$(1)))
proof_task = $(word 2,$(subst :, ,$(1)))
proof_name = $(call proof_file,$(1))_$(call proof_task,$(1))

RESULTS := $(foreach p,$(PROOFS),$(BUILD)/$(call proof_name,$(p)).result)

.PHONY: formal clean $(RESULTS)

formal: $(RESULTS)
	@pass=0; fail=0; known=0; \
	for result in $(RESULTS); do \
	  name=$$(basename $$result .result); \
	  line=$$(cat $$result 2>/dev/null || echo "FAIL $$name (no result)"); \
	  case " $(KNOWN_NAMES) " in *" $$name "*) is_known=1 ;; *) is_known=0 ;; esac; \
	  if [ $$is_known -eq 1 ]; then known=$$((known + 1)); echo "KNOWN $$line"; \
	  else case "$$line" in \
	    PASS*) pass=$$((pass + 1)); echo "$$line" ;; \
	    *) fail=$$((fail + 1)); echo "$$line" ;; \
	  esac; fi; \
	done; \
	echo "$$pass passed, $$fail failed, $$known listed as known failures"; \
	test $$fail -eq 0

# ----------------------------------------------------------------------------
# One proof
# ----------------------------------------------------------------------------
# Only an sby exit of 0 with a PASS status passes. A missing tool, an error,
# an unknown result or the time limit all fail.
define proof_rule
$(BUILD)/$(call proof_name,$(1)).result:
	@mkdir -p $(BUILD)
	@rm -f $$@
	@name=$(call proof_name,$(1)); file=$(call proof_file,$(1)); task=$(call proof_task,$(1)); \
	mode=$$$${task#slang_}; \
	depth=$$$$(sed -n "s/^$$$$mode: depth //p" $(FORMAL_DIR)/$$$$file.sby); \
	kind=$$$$(sed -n "s/^$$$$mode: mode //p" $(FORMAL_DIR)/$$$$file.sby); \
	if [ "$$$$kind" = prove ]; then \
	  bound=$$$$(test -n "$$$$depth" && echo "unbounded, induction depth $$$$depth" || echo "unbounded"); \
	else \
	  bound=$$$$(test -n "$$$$depth" && echo "depth $$$$depth" || echo "depth unset"); \
	fi; \
	if ! command -v $(SBY) >/dev/null 2>&1; then \
	  echo "FAIL $$$$name: $(SBY) is not on PATH" > $$@; exit 0; \
	fi; \
	echo "sby $$$$file $$$$task ($$$$bound)"; \
	cd $(FORMAL_DIR) && TMPDIR=/tmp timeout $(PROOF_TIME) $(SBY) -f -d $(BUILD)/$$$$name $$$$file.sby $$$$task \
	  > $(BUILD)/$$$$name.log 2>&1; rc=$$$$?; \
	status=$$$$(head -n 1 $(BUILD)/$$$$name/status 2>/dev/null | cut -d ' ' -f 1); \
	test $$$$rc -eq 124 && status=TIMEOUT; \
	if [ $$$$rc -eq 0 ] && [ "$$$$status" = PASS ]; then \
	  echo "PASS $$$$name ($$$$bound)" > $$@; \
	else \
	  echo "FAIL $$$$name ($$$$bound): status $$$${status:-none}, exit $$$$rc, log $(BUILD)/$$$$name.log" > $$@; \
	fi
endef

$(foreach p,$(PROOFS),$(eval $(call proof_rule,$(p))))

# ----------------------------------------------------------------------------
# Equivalence of synthesized units with their RTL
# ----------------------------------------------------------------------------
# Each unit is synthesized at D = 17 for the ASAP7 slow corner and checked
# against its RTL. Only a proof passes.
include $(ROOT)/tools/tools.mk
include $(ROOT)/syn/asap7.mk

EQUIV_DIR   ?= $(ROOT)/build/equiv
EQUIV_UNITS := cq_commit_reorder cq_edge_support

EQUIV_PARAMS_cq_commit_reorder  := D=17 NUM_ENGINES=4 MAX_DEFECTS=1024 RING_SLOTS=8
EQUIV_SOURCES_cq_commit_reorder := $(ROOT)/rtl/cq_commit_reorder.v

# The edge banks are compared at the pins of their RAM wrapper. The
# stabilizer table is read past its end only for stabilizer numbers that do
# not exist, where the RTL gives x, so those x may take any value.
EQUIV_PARAMS_cq_edge_support   := D=17 CHECK_TYPE=0 MAX_DEFECTS=1024 RING_SLOTS=8
EQUIV_SOURCES_cq_edge_support  := $(ROOT)/rtl/cq_ram_1rw.v $(ROOT)/rtl/cq_stab_rom.v \
                                  $(ROOT)/rtl/cq_edge_support.v
EQUIV_BOXES_cq_edge_support    := cq_ram_1rw
EQUIV_X_cq_edge_support        := 1

EQUIV_RESULTS := $(foreach u,$(EQUIV_UNITS),$(EQUIV_DIR)/$(u).result)

.PHONY: equiv $(EQUIV_RESULTS)

equiv: $(EQUIV_RESULTS)
	@pass=0; fail=0; \
	for result in $(EQUIV_RESULTS); do \
	  line=$$(cat $$result 2>/dev/null || echo "FAIL $$(basename $$result .result) (no result)"); \
	  echo "$$line"; \
	  case "$$line" in PASS*) pass=$$((pass + 1)) ;; *) fail=$$((fail + 1)) ;; esac; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

$(EQUIV_RESULTS): $(EQUIV_DIR)/%.result:
	@mkdir -p $(EQUIV_DIR)
	@rm -f $@
	@echo "equivalence $* ($(EQUIV_PARAMS_$*))"
	@if $(EQUIV_ENV) EQUIV_BLACKBOX="$(EQUIV_BOXES_$*)" EQUIV_ALLOW_X="$(EQUIV_X_$*)" \
	     $(EQUIV_SCRIPT) $(EQUIV_DIR)/$* $* "$(EQUIV_PARAMS_$*)" "$(ROOT)/rtl" \
	     "$(ASAP7_WC_LIBS)" "$(ASAP7_DONT_USE)" $(EQUIV_SOURCES_$*) > $(EQUIV_DIR)/$*.log 2>&1; then \
	  echo "PASS $*: netlist equivalent to RTL" > $@; \
	else \
	  echo "FAIL $*: log $(EQUIV_DIR)/$*.log" > $@; \
	fi

clean:
	rm -rf $(BUILD)
