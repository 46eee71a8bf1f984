# ==============================================================================
# config.mk : layout settings for every unit on ASAP7
# ==============================================================================
SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# ------------------------------------------------------------------------------
# Design
# ------------------------------------------------------------------------------
export PLATFORM            = asap7
export DESIGN_NAME        ?= pjt_top
export SYNTH_NETLIST_FILES ?= $(WORK_HOME)/synth/netlist.v
export SDC_FILE            = $(SYN_DIR)pjt_top.sdc

# ------------------------------------------------------------------------------
# Corners (slow corner for setup, fast corner for hold)
# ------------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ------------------------------------------------------------------------------
# Floorplan and placement
# ------------------------------------------------------------------------------
export CORE_UTILIZATION = 40
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.65

# Pins sit one track apart, because the register and tagger units have more
# pins than their die edges hold at the default two.
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks

# ------------------------------------------------------------------------------
# Timing repair
# ------------------------------------------------------------------------------
# Hold is repaired to 10 ps past zero, because detailed routing moves the
# fast corner after the last repair at global route.
export HOLD_SLACK_MARGIN = 10

# ------------------------------------------------------------------------------
# Hooks
# ------------------------------------------------------------------------------
export PRE_FLOORPLAN_TCL     = $(SYN_DIR)reset_sync_polarity.tcl
export PRE_CTS_TCL           = $(SYN_DIR)reset_timing.tcl
export POST_CTS_TCL          = $(SYN_DIR)hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)corner_report.tcl
