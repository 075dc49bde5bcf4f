# ============================================================================
# asap7.mk : ASAP7 slow corner libraries and macros for synthesis
# ============================================================================

FLOW_HOME      ?= /opt/orfs/flow
ASAP7_DIR      ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR  ?= $(ASAP7_DIR)/lib/NLDM
ASAP7_VT       ?= RVT

# ----------------------------------------------------------------------------
# Standard cells, slow corner (SS, 0.63 V, 100 C)
# ----------------------------------------------------------------------------
# The sequential library goes first because the first library read sets
# the time unit, and the fake RAM libraries count in nanoseconds.
ASAP7_VT_TAG   := $(patsubst %VT,%,$(ASAP7_VT))
ASAP7_WC_LIBS  := \
    $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_$(ASAP7_VT_TAG)VT_SS_nldm_220123.lib \
    $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_$(ASAP7_VT_TAG)VT_SS_nldm_211120.lib.gz \
    $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_$(ASAP7_VT_TAG)VT_SS_nldm_220122.lib.gz \
    $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_$(ASAP7_VT_TAG)VT_SS_nldm_211120.lib.gz \
    $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_$(ASAP7_VT_TAG)VT_SS_nldm_211120.lib.gz

# Same cells as the platform bars from layout
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# ----------------------------------------------------------------------------
# RAM macros
# ----------------------------------------------------------------------------
# The macros are the fakeram and fakeregfile cells that the asap7 RAM views
# instantiate. Their libraries are read after the standard cells.
ASAP7_MACROS    = $(sort $(shell cat $(ASAP7_RAM_FILES) /dev/null 2>/dev/null | \
                    grep -oE '\<fake(ram|regfile)[0-9]*_[0-9]+x[0-9]+\>'))
ASAP7_MACRO_LIBS = $(foreach macro,$(ASAP7_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
