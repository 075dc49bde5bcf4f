# ============================================================================
# Makefile : SymbiYosys proofs at distance 3
# ============================================================================

FORMAL_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ROOT       := $(abspath $(FORMAL_DIR)/..)
BUILD      ?= $(ROOT)/build/formal
SBY        ?= sby
SHELL      := /bin/bash

# Wall-clock limit of one proof in seconds. A proof that runs out fails.
PROOF_TIME ?= 420

# ----------------------------------------------------------------------------
# Proofs, as file:task
# ----------------------------------------------------------------------------
# prove tasks are unbounded, bmc tasks are bounded at the depth in the .sby,
# and cover tasks show that the harness reaches the behaviour it constrains.
PROOFS := reorder:prove reorder:cover \
          dispatcher:bmc dispatcher:cover \
          engine:bmc engine:cover

proof_file = $(word 1,$(subst :, ,$(1)))
proof_task = $(word 2,$(subst :, ,$(1)))
proof_name = $(call proof_file,$(1))_$(call proof_task,$(1))

RESULTS := $(foreach p,$(PROOFS),$(BUILD)/$(call proof_name,$(p)).result)

.PHONY: formal clean $(RESULTS)

formal: $(RESULTS)
	@pass=0; fail=0; \
	for result in $(RESULTS); do \
	  line=$$(cat $$result 2>/dev/null || echo "FAIL $$(basename $$result .result) (no result)"); \
	  echo "$$line"; \
	  case "$$line" in PASS*) pass=$$((pass + 1)) ;; *) fail=$$((fail + 1)) ;; esac; \
	done; \
	echo "$$pass passed, $$fail failed"; \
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
	depth=$$$$(sed -n "s/^$$$$task: depth //p" $(FORMAL_DIR)/$$$$file.sby); \
	bound=$$$$(test -n "$$$$depth" && echo "depth $$$$depth" || echo "unbounded"); \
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

clean:
	rm -rf $(BUILD)
