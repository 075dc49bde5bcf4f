# ============================================================================
# out_units.mk : lint and register test of the BP+OSD commit and registers
# ============================================================================
# Included by the top Makefile, or run alone from the repository root with
# make -f dv/bposd/out_units.mk TARGET.

VERILATOR        ?= verilator
SLANG            ?= slang
VERIBLE_FORMAT   ?= verible-verilog-format
VERIBLE_LINT     ?= verible-verilog-lint
IVERILOG         ?= iverilog
BUILD_DIR        ?= build

BP_OUT_RTL       := rtl/cq_bp_commit.v rtl/cq_bp_regs.v
BP_OUT_CHECKERS  := dv/bposd/checkers/cq_bp_commit_checker.sv \
                    dv/bposd/checkers/cq_bp_regs_checker.sv \
                    dv/bposd/checkers/cq_bp_out_binds.sv
BP_OUT_TOPS      := cq_bp_commit cq_bp_regs
BP_OUT_BUILDS    := c0z c0x c1z c1x
bp_code           = $(if $(findstring c1,$(1)),1,0)
bp_check          = $(if $(findstring x,$(1)),1,0)
BP_OUT_DIR       := $(BUILD_DIR)/bp_out

.PHONY: lint-bp-out test-bp-regs \
        $(BP_OUT_BUILDS:%=lint-bp-out-%) $(BP_OUT_BUILDS:%=test-bp-regs-%)

# ----------------------------------------------------------------------------
# Lint at both codes and both check types
# ----------------------------------------------------------------------------
lint-bp-out: $(BP_OUT_BUILDS:%=lint-bp-out-%)
	@for file in $(BP_OUT_RTL) $(BP_OUT_CHECKERS); do \
	  $(VERIBLE_FORMAT) --flagfile lint/verible_format.flags --verify $$file || exit 1; \
	done
	@$(VERIBLE_LINT) --rules_config lint/verible_lint.rules $(BP_OUT_RTL) $(BP_OUT_CHECKERS)
	@$(IVERILOG) -g2005 -Irtl -o /dev/null $(BP_OUT_RTL)
	@echo "verible and iverilog: $(BP_OUT_RTL) $(BP_OUT_CHECKERS)"

$(BP_OUT_BUILDS:%=lint-bp-out-%): lint-bp-out-%:
	@for top in $(BP_OUT_TOPS); do \
	  echo "lint $$top CODE=$(call bp_code,$*) CHECK_TYPE=$(call bp_check,$*)"; \
	  $(VERILATOR) --lint-only -Wall lint/verilator.vlt -Irtl --top-module $$top \
	    -GCODE=$(call bp_code,$*) -GCHECK_TYPE=$(call bp_check,$*) \
	    $(BP_OUT_RTL) $(BP_OUT_CHECKERS) || exit 1; \
	  $(SLANG) --quiet -Werror -f lint/slang.f --top $$top \
	    -G CODE=$(call bp_code,$*) -G CHECK_TYPE=$(call bp_check,$*) \
	    $(BP_OUT_RTL) $(BP_OUT_CHECKERS) || exit 1; \
	done

# ----------------------------------------------------------------------------
# Register map unit test
# ----------------------------------------------------------------------------
BP_REGS_TB := dv/bposd/regs/tb_bp_regs.cpp

test-bp-regs: $(BP_OUT_BUILDS:%=test-bp-regs-%)

$(BP_OUT_BUILDS:%=test-bp-regs-%): test-bp-regs-%: $(BP_REGS_TB) $(BP_OUT_RTL) $(BP_OUT_CHECKERS) \
                                                  include/cq_bp_regs.h
	@mkdir -p $(BP_OUT_DIR)/regs_$*
	@$(VERILATOR) --cc --exe --build --assert -Wno-fatal -Wno-lint -Wno-style \
	  -x-assign unique --x-initial unique --build-jobs 4 \
	  -Irtl --top-module cq_bp_regs -GCODE=$(call bp_code,$*) -GCHECK_TYPE=$(call bp_check,$*) \
	  -CFLAGS "-O1 -I$(CURDIR)/include -DBP_CODE=$(call bp_code,$*) -DBP_CHECK_TYPE=$(call bp_check,$*)" \
	  --Mdir $(BP_OUT_DIR)/regs_$* -o Vtb_bp_regs \
	  rtl/cq_bp_regs.v dv/bposd/checkers/cq_bp_regs_checker.sv dv/bposd/checkers/cq_bp_out_binds.sv \
	  $(CURDIR)/$(BP_REGS_TB) > $(BP_OUT_DIR)/regs_$*.build.log 2>&1 \
	  || { tail -40 $(BP_OUT_DIR)/regs_$*.build.log; exit 1; }
	@$(BP_OUT_DIR)/regs_$*/Vtb_bp_regs +verilator+rand+reset+2 > $(BP_OUT_DIR)/regs_$*.log 2>&1; \
	  status=$$?; cat $(BP_OUT_DIR)/regs_$*.log; exit $$status
