# ============================================================================
# Makefile : BP engine unit testbench
# ============================================================================
ENGINE_DIR   := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ROOT         := $(abspath $(ENGINE_DIR)/../../..)
ENGINE_BUILD ?= $(ROOT)/build/bposd_engine
MODEL_DIR    ?= $(ROOT)/dv/bposd/model

VERILATOR    ?= verilator
IVERILOG     ?= iverilog
VVP          ?= vvp
CXX_OPT      := -O2
VFLAGS       := --cc --exe --build -Wno-fatal --assert -x-assign unique --x-initial unique \
                --build-jobs 4 -MAKEFLAGS "OPT_FAST=$(CXX_OPT) OPT_SLOW=-O1 OPT_GLOBAL=$(CXX_OPT)"
RUN_FLAGS    := +verilator+rand+reset+2

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
RTL_FILES    := $(addprefix $(ROOT)/rtl/,cq_ram_1r1w.v cq_bp_check_lane.v cq_bp_posterior.v \
                  cq_bp_engine.v)
RTL_INCS     := $(addprefix $(ROOT)/rtl/,cq_bp_defs.vh cq_bp_code.vh cq_bp_lane_defs.vh)
CHECKERS     := $(addprefix $(ROOT)/dv/bposd/checkers/,cq_bp_engine_checker.sv \
                  cq_bp_engine_binds.sv)
MODEL_SRCS    = $(filter-out %_test.cpp,$(wildcard $(MODEL_DIR)/*.cpp))
TB_SRCS      := $(ENGINE_DIR)/tb_bp_engine.cpp
X_TB         := $(ENGINE_DIR)/tb_bp_engine_x.v

# ----------------------------------------------------------------------------
# Configurations
# ----------------------------------------------------------------------------
# c0z is CODE 0 with Z checks, c1x CODE 1 with X checks. Each runs its own
# fixed seeds.
CONFIGS      := c0z c0x c1z c1x
SEEDS        ?= 1 2 3
CASES        ?= 150
cfg_code      = $(if $(findstring c1,$(1)),1,0)
cfg_type      = $(if $(findstring x,$(1)),1,0)
BIN           = $(ENGINE_BUILD)/$(1)/Vcq_bp_engine

.PHONY: test build clean test-x $(CONFIGS:%=test-%) $(X_CODES:%=test-x%)

build: $(foreach c,$(CONFIGS),$(call BIN,$(c)))
test: $(CONFIGS:%=test-%) test-x

define config_rules
$(call BIN,$(1)): $(RTL_FILES) $(RTL_INCS) $(CHECKERS) $(TB_SRCS) $$(MODEL_SRCS) $(MODEL_DIR)/cq_bp_model.h
	@test -n "$$(MODEL_SRCS)" || { echo "error: no model sources in $(MODEL_DIR)"; exit 1; }
	@mkdir -p $(ENGINE_BUILD)/$(1)
	$(VERILATOR) $(VFLAGS) --top-module cq_bp_engine --Mdir $(ENGINE_BUILD)/$(1) -I$(ROOT)/rtl \
	  -GCODE=$(call cfg_code,$(1)) -GCHECK_TYPE=$(call cfg_type,$(1)) \
	  -CFLAGS "-std=c++17 $(CXX_OPT) -I$(MODEL_DIR) -DCQ_CODE=$(call cfg_code,$(1)) \
	  -DCQ_CHECK_TYPE=$(call cfg_type,$(1))" \
	  $(RTL_FILES) $(CHECKERS) $(TB_SRCS) $$(MODEL_SRCS) \
	  > $(ENGINE_BUILD)/$(1).build.log 2>&1 || (tail -40 $(ENGINE_BUILD)/$(1).build.log; exit 1)

test-$(1): $(call BIN,$(1))
	@mkdir -p $(ENGINE_BUILD)/logs
	@status=0; for seed in $(SEEDS); do \
	  $(call BIN,$(1)) $(RUN_FLAGS) +seed=$$$$seed +cases=$(CASES) \
	    > $(ENGINE_BUILD)/logs/$(1)_s$$$$seed.log 2>&1 || status=1; \
	  echo "$(1) seed $$$$seed: $$$$(tail -1 $(ENGINE_BUILD)/logs/$(1)_s$$$$seed.log)"; \
	  grep -q "passed, 0 failed" $(ENGINE_BUILD)/logs/$(1)_s$$$$seed.log || status=1; \
	done; exit $$$$status
endef
$(foreach c,$(CONFIGS),$(eval $(call config_rules,$(c))))

# ----------------------------------------------------------------------------
# Four-state run
# ----------------------------------------------------------------------------
# The RAMs start unknown in the simulator, so an unknown bit in a result
# means that a word was used before it was written.
X_CODES      := 0 1

test-x: $(X_CODES:%=test-x%)

$(X_CODES:%=test-x%): test-x%: $(X_TB) $(RTL_FILES) $(RTL_INCS)
	@mkdir -p $(ENGINE_BUILD)/logs
	$(IVERILOG) -g2005 -I$(ROOT)/rtl -P tb_bp_engine_x.CODE=$* -s tb_bp_engine_x \
	  -o $(ENGINE_BUILD)/x$*.vvp $(X_TB) $(RTL_FILES)
	@$(VVP) -n $(ENGINE_BUILD)/x$*.vvp > $(ENGINE_BUILD)/logs/x$*.log 2>&1; \
	echo "four-state code $*: $$(grep -E 'passed, [0-9]+ failed' $(ENGINE_BUILD)/logs/x$*.log)"; \
	grep -q "passed, 0 failed" $(ENGINE_BUILD)/logs/x$*.log

clean:
	rm -rf $(ENGINE_BUILD)
