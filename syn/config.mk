# ============================================================================
# config.mk
# Layout settings of the layout build for the stock flow
# ============================================================================

UTM_SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))

export DESIGN_NAME      = utm_top
export DESIGN_NICKNAME  = utm
export PLATFORM         = asap7

# The netlist comes from the synthesis step of make pnr
export SDC_FILE         = $(UTM_SYN_DIR)/utm.sdc

# ----------------------------------------------------------------------------
# Corners and macros
# ----------------------------------------------------------------------------

export CORNER           = WC
export CORNERS          = WC BC
export ADDITIONAL_LEFS  = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef) \
                                 $(wildcard $(PLATFORM_DIR)/lef/fakeregfile_*.lef))
export ADDITIONAL_LIBS  = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib) \
                                 $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeregfile_*.lib))
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55

# Reset recovery and removal are timed from the first repair after placement
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(UTM_SYN_DIR)/time_resets.tcl
export PRE_CTS_TCL                      = $(UTM_SYN_DIR)/time_resets.tcl

# Worst paths of each corner for the layout check
export POST_FINAL_REPORT_TCL            = $(UTM_SYN_DIR)/corners.tcl

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------

# Hold is repaired on global-route parasitics, and the routed clock tree
# moves the skew at some endpoints, so hold is repaired with a margin. At
# 30 ps a few endpoints ended about 5 ps short after routing. At 40 ps with a
# hold uncertainty of 50 ps, the repair after the clock tree stopped at its
# buffer limit, and 20 ps of hold uncertainty left it room.
export HOLD_SLACK_MARGIN = 40

# ----------------------------------------------------------------------------
# Global routing
# ----------------------------------------------------------------------------

# Drivers still past their slew or load limit after the repairs of global
# routing get a buffer, because repair_design leaves nets whose driver is a
# logic constant alone
export POST_GLOBAL_ROUTE_TCL = $(UTM_SYN_DIR)/buffer_slow_nets.tcl
