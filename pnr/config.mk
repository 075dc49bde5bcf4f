# ============================================================================
# config.mk : layout settings shared by every unit
# ============================================================================
# The unit comes from the command line as DESIGN_NAME, with its netlist as
# SYNTH_NETLIST_FILES and its macros as MACRO_NAMES (see the pnr target of
# the top Makefile).

PNR_CONFIG_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM          = asap7
export DESIGN_NAME      ?= cq_apb_regs
export DESIGN_NICKNAME   = $(DESIGN_NAME)
export SDC_FILE          = $(PNR_CONFIG_DIR)/units.sdc

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
MACRO_NAMES             ?=
export ADDITIONAL_LEFS   = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS   = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# Macros are placed in columns by a script (pnr/macro_columns.tcl),
# because the macro placer put their pins off the routing tracks.
export MACRO_PLACE_HALO  = 2 2
export MACRO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/macro_columns.tcl
export GDS_ALLOW_EMPTY   = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# Setup is signed off at the slow corner and hold at the fast one. The
# macros have one Liberty view, which serves both.
export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION  = 40
export PLACE_DENSITY     = 0.60

# Units with more port bits than every second track of their die edge can
# hold put their pins on every track.
PIN_BOUND_UNITS         := cq_bp_commit
ifneq ($(filter $(DESIGN_NAME),$(PIN_BOUND_UNITS)),)
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks
endif

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# Hold is repaired to 10 ps rather than to zero. The last repair runs on
# global routes, and detailed routing then took up to a few ps of hold
# slack at the fast corner.
export HOLD_SLACK_MARGIN = 10

# ----------------------------------------------------------------------------
# Hooks
# ----------------------------------------------------------------------------
export PRE_CTS_TCL           = $(PNR_CONFIG_DIR)/reset_timing.tcl
export PRE_DETAIL_ROUTE_TCL  = $(PNR_CONFIG_DIR)/macro_pin_strip.tcl
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)/signoff_report.tcl
