# =============================================================================
# config.mk : layout settings of one unit on ASAP7
# =============================================================================

# Given by the caller: UNIT (module), UNIT_TAG (folder name), UNIT_NETLIST
# (synthesized netlist), MACRO_NAMES (macros of the synthesis libraries).
SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM            = asap7
export DESIGN_NAME         = $(UNIT)
export DESIGN_NICKNAME     = $(UNIT_TAG)

# netlist from the project's synthesis step
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export VERILOG_FILES       = $(UNIT_NETLIST)

# constraints; the reset's delays join at the clock tree stage
export SDC_FILE            = $(SYN_DIR)constraints.sdc
export PRE_CTS_TCL         = $(SYN_DIR)reset.sdc
export POST_CTS_TCL        = $(SYN_DIR)cts_repair.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)signoff.tcl

# The repair of the clock tree stage runs in cts_repair.tcl, after the launch
# latency of the inputs has been taken from the tree.
export SKIP_CTS_REPAIR_TIMING = 1

# slow corner for optimization, fast corner for hold
export CORNER              = WC
export CORNERS             = WC BC
export ADDITIONAL_LEFS     = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY     = fake.*

# floorplan, by utilization unless the pins need a larger die (die_size.awk)
ifneq ($(filter-out 0,$(DIE_SIDE)),)
export DIE_AREA            = 0 0 $(DIE_SIDE) $(DIE_SIDE)
export CORE_AREA           = 2 2 $(CORE_END) $(CORE_END)
else
export CORE_UTILIZATION   ?= 45
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
endif

# pins on two layers each way
export IO_PLACER_H         = M4 M6
export IO_PLACER_V         = M5 M7
export PLACE_DENSITY_LB_ADDON ?= 0.20
export MACRO_PLACE_HALO    = 2 2

# Repair aims 20 ps past zero slack, because routing and extraction after the
# last repair move slack by a few ps either way.
export SETUP_SLACK_MARGIN  = 20
export HOLD_SLACK_MARGIN   = 20

export NUM_CORES          ?= 4
