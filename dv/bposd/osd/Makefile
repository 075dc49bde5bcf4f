# ============================================================================
# Makefile : OSD unit testbenches
# ============================================================================
OSD_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ROOT    := $(abspath $(OSD_DIR)/../../..)
BUILD   ?= $(ROOT)/build/osd

# ----------------------------------------------------------------------------
# Tools and options
# ----------------------------------------------------------------------------
VERILATOR ?= verilator
MAKEFLAGS += --no-print-directory

# The harness compiles at -O2 for any host, so -march=native is never given.
CXX_OPT := -O2
VFLAGS  := --cc --exe --build -Wno-fatal --assert -x-assign unique --x-initial unique \
           --build-jobs 4 -MAKEFLAGS "OPT_FAST=$(CXX_OPT) OPT_SLOW=-O1 OPT_GLOBAL=$(CXX_OPT)"
RUN_FLAGS := +verilator+rand+reset+2

CHECKERS := $(ROOT)/dv/bposd/checkers/cq_osd_elim_checker.sv $(ROOT)/dv/bposd/checkers/cq_osd_order_checker.sv \
            $(ROOT)/dv/bposd/checkers/cq_osd_binds.sv

# ----------------------------------------------------------------------------
# Elimination array
# ----------------------------------------------------------------------------
# A configuration is K_MAX-R_MAX: both codes and a small array.
ELIM_CONFIGS := 128-256 64-128 8-16
ELIM_SEEDS   := 1 2 3
cfg_k = $(word 1,$(subst -, ,$(1)))
cfg_r = $(word 2,$(subst -, ,$(1)))
ELIM_BIN = $(BUILD)/elim_$(1)/Vcq_osd_elim

define elim_build
$(call ELIM_BIN,$(1)): $(ROOT)/rtl/cq_osd_elim.v $(ROOT)/rtl/cq_bp_defs.vh $(OSD_DIR)/tb_osd_elim.cpp $(CHECKERS)
	@mkdir -p $(BUILD)/elim_$(1)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) --top-module cq_osd_elim --Mdir $(BUILD)/elim_$(1) -Irtl \
	  -GK_MAX=$(call cfg_k,$(1)) -GR_MAX=$(call cfg_r,$(1)) \
	  -CFLAGS "-std=c++17 $(CXX_OPT) -DCQ_K_MAX=$(call cfg_k,$(1)) -DCQ_R_MAX=$(call cfg_r,$(1))" \
	  rtl/cq_osd_elim.v $(CHECKERS) $(OSD_DIR)/tb_osd_elim.cpp \
	  > $(BUILD)/elim_$(1).build.log 2>&1 || (tail -40 $(BUILD)/elim_$(1).build.log; exit 1)
endef
$(foreach c,$(ELIM_CONFIGS),$(eval $(call elim_build,$(c))))

ELIM_RUNS := $(foreach c,$(ELIM_CONFIGS),$(foreach s,$(ELIM_SEEDS),elim_$(c).s$(s)))

.PHONY: elim $(ELIM_RUNS)
.SECONDEXPANSION:
$(ELIM_RUNS): elim_%: $$(call ELIM_BIN,$$(basename $$*))
	$(call ELIM_BIN,$(basename $*)) $(RUN_FLAGS) +seed=$(patsubst .s%,%,$(suffix $*)) \
	  | tee $(BUILD)/elim_$*.log
	@grep -q '^PASS' $(BUILD)/elim_$*.log

elim: $(ELIM_RUNS)

# ----------------------------------------------------------------------------
# Order and eliminate against the reference model
# ----------------------------------------------------------------------------
# A configuration is CODE, check type and optionally other limits: c1z-s
# has K_MAX 8, R_MAX 16 and E_MAX 16 (examined limit), and c1z-w has K_MAX
# 128, R_MAX 128 and E_MAX 256 (row limit and exhausted scans).
ORDER_CONFIGS := c0z c0x c1z c1x c1z-s c1z-w
ORDER_SEEDS   := 1 2
MODEL_DIR     := $(ROOT)/dv/bposd/model
MODEL_SRCS    := $(MODEL_DIR)/cq_bp_code.cpp $(MODEL_DIR)/cq_bp_window.cpp $(MODEL_DIR)/cq_bp_stream.cpp
ORDER_RTL     := $(ROOT)/rtl/cq_osd_scan.v $(ROOT)/rtl/cq_osd_order.v $(ROOT)/rtl/cq_osd_elim.v
ORDER_CHECKERS := $(CHECKERS)
ocfg_code  = $(if $(findstring c1,$(1)),1,0)
ocfg_ct    = $(if $(findstring x,$(1)),1,0)
ocfg_lim   = $(if $(findstring -s,$(1)),8 16 16,$(if $(findstring -w,$(1)),128 128 256,))
ocfg_small = $(if $(call ocfg_lim,$(1)),-GK_MAX=$(word 1,$(call ocfg_lim,$(1))) \
               -GR_MAX=$(word 2,$(call ocfg_lim,$(1))) -GE_MAX=$(word 3,$(call ocfg_lim,$(1))))
ocfg_def   = $(if $(call ocfg_lim,$(1)),-DCQ_K_MAX=$(word 1,$(call ocfg_lim,$(1))) \
               -DCQ_R_MAX=$(word 2,$(call ocfg_lim,$(1))) -DCQ_E_MAX=$(word 3,$(call ocfg_lim,$(1))))
ORDER_BIN = $(BUILD)/order_$(1)/Vcq_osd_bench

define order_build
$(call ORDER_BIN,$(1)): $(ORDER_RTL) $(ROOT)/rtl/cq_bp_defs.vh $(ROOT)/rtl/cq_bp_code.vh $(OSD_DIR)/cq_osd_bench.sv \
    $(OSD_DIR)/tb_osd_order.cpp $(ORDER_CHECKERS) $(MODEL_SRCS) $(MODEL_DIR)/cq_bp_model.h
	@mkdir -p $(BUILD)/order_$(1)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) --top-module cq_osd_bench --Mdir $(BUILD)/order_$(1) -Irtl \
	  -GCODE=$(call ocfg_code,$(1)) -GCHECK_TYPE=$(call ocfg_ct,$(1)) $(call ocfg_small,$(1)) \
	  -CFLAGS "-std=c++17 $(CXX_OPT) -I$(MODEL_DIR) -DCQ_CODE=$(call ocfg_code,$(1)) \
	  -DCQ_CHECK_TYPE=$(call ocfg_ct,$(1)) $(call ocfg_def,$(1))" \
	  $(ORDER_RTL) $(OSD_DIR)/cq_osd_bench.sv $(ORDER_CHECKERS) $(OSD_DIR)/tb_osd_order.cpp $(MODEL_SRCS) \
	  > $(BUILD)/order_$(1).build.log 2>&1 || (tail -40 $(BUILD)/order_$(1).build.log; exit 1)
endef
$(foreach c,$(ORDER_CONFIGS),$(eval $(call order_build,$(c))))

ORDER_RUNS := $(foreach c,$(ORDER_CONFIGS),$(foreach s,$(ORDER_SEEDS),order_$(c).s$(s)))

.PHONY: order all $(ORDER_RUNS)
$(ORDER_RUNS): order_%: $$(call ORDER_BIN,$$(basename $$*))
	$(call ORDER_BIN,$(basename $*)) $(RUN_FLAGS) +seed=$(patsubst .s%,%,$(suffix $*)) \
	  | tee $(BUILD)/order_$*.log
	@grep -q '^PASS' $(BUILD)/order_$*.log

order: $(ORDER_RUNS)
all: elim order
