# ============================================================================
# config.mk : OpenROAD flow settings for one unit
# ============================================================================

# MS_UNIT names the unit and MS_NETLIST its synthesized netlist. Both are set
# by the top Makefile's pnr targets.
ifeq ($(strip $(MS_UNIT)),)
  $(error MS_UNIT is not set)
endif

MS_SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
include $(MS_SYN_DIR)libs.mk

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM        = asap7
export DESIGN_NAME     = $(MS_UNIT)
export DESIGN_NICKNAME = $(MS_UNIT)
export VERILOG_FILES   = $(MS_NETLIST)
export SDC_FILE        = $(abspath $(MS_SYN_DIR)ms.sdc)

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# RAM macros
# ----------------------------------------------------------------------------
# The fakeram and fakeregfile macros have no GDS of their own
export ADDITIONAL_LEFS  = $(SYN_MACRO_LEFS)
export ADDITIONAL_LIBS  = $(SYN_MACRO_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
# The units carry wide buses between them, so pins take every track
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks

# ----------------------------------------------------------------------------
# Repair
# ----------------------------------------------------------------------------
# Hold repair target, 25 ps past zero
export HOLD_SLACK_MARGIN = 25

# ----------------------------------------------------------------------------
# Per-unit settings
# ----------------------------------------------------------------------------
# The a-priori input holds 48 fakeregfile_64x64 macros (11,236 um^2) beside
# about 1,300 um^2 of cells. Its core is sized from the macros, each with
# its halo, plus twice the cell area, and is wide enough for 12 columns of
# macros with their halos.
ifeq ($(MS_UNIT),ms_llr_apri_in)
  export CORE_UTILIZATION =
  export DIE_AREA         = 0 0 156 156
  export CORE_AREA        = 2 2 154 154
endif

# Ports are timed against one of the unit's own registers at each corner
# (see the port clock in ms.sdc)
export MS_PORT_REFERENCE = 1

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(abspath $(MS_SYN_DIR)signoff.tcl)
