# ============================================================================
# config.mk : OpenROAD flow settings for Ocotea-SM on ASAP7
# ============================================================================

# Set by the Makefile beside this file
#   SYN_TOP       top module (oc_sm or one unit)
#   SYN_SOURCES   expanded RTL file list
#   SYN_DEFINES   build defines (inference build)
#   SYN_PARAMS    top-level parameter overrides, name and value pairs
#   SYN_DIR       this folder

# ---- design ----
export PLATFORM           = asap7
export DESIGN_NAME        = $(SYN_TOP)
export DESIGN_NICKNAME    = ocotea
export VERILOG_FILES      = $(SYN_SOURCES)
export VERILOG_DEFINES    = $(SYN_DEFINES)
export VERILOG_TOP_PARAMS = $(SYN_PARAMS)
export SDC_FILE           = $(SYN_DIR)/constraint.sdc

# ---- synthesis ----
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =
# Keep the lanes and units as modules, so each is mapped once and the
# timing report names the unit a path runs through.
export SYNTH_HIERARCHICAL = 1

# ---- RAM macros ----
MACRO_NAMES = fakeram7_256x32 fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64

export ADDITIONAL_LEFS = $(foreach m,$(MACRO_NAMES),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACRO_NAMES),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# ---- corners ----
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ---- floorplan and placement ----
export CORE_UTILIZATION    = 40
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.55
export MACRO_PLACE_HALO    = 2 2
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_rows.tcl
# Room between a macro's pin edge and the die edge in a block of macros
# alone, in um
export OC_MACRO_CHANNEL    = 5

# ---- pins ----
# Pins keep two tracks apart, because pins on adjacent tracks break the
# metal spacing rule and the router cannot clear them. A unit whose ports
# do not fit its die at that spacing gets a larger die instead
# (die_size.tcl), and pins may use two layers on each side.
export OC_PIN_LAYERS_H     = M4 M6
export OC_PIN_LAYERS_V     = M5 M7
export IO_PLACER_H         = $(OC_PIN_LAYERS_H)
export IO_PLACER_V         = $(OC_PIN_LAYERS_V)
export PLACE_PINS_ARGS     = -min_distance 2 -min_distance_in_tracks
export PRE_FLOORPLAN_TCL   = $(SYN_DIR)/die_size.tcl

# ---- clock tree ----
# Macros are clustered in fours within 50 um under one leaf buffer. In
# oc_l1_bank, whose 64 macros stand in columns, pairs within 20 um left the
# macro clock pins 262 to 506 ps after the edge at the fast corner, and fours
# within 50 um 210 to 401 ps, against about 300 ps at the register that its
# input delays are timed from. The default (four within 84 um) had spread
# them over 312 to 663 ps when the macros were packed without channels.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -macro_clustering_size 4 -macro_clustering_max_diameter 50

# ---- timing repair ----
# Hold repair stops 15 ps above zero, because the flow does not repair after
# detailed routing, and routing took up to 11.1 ps of hold slack from the
# global-route estimate (oc_rf_bank, whose clock runs 300 um along its
# macro columns). With 20 ps the repair of oc_fetch reached the resizer's
# buffer limit after clock-tree synthesis with every endpoint already above
# zero. A unit without registers has the same margin, because routing took
# up to 4.1 ps from the port to port paths of oc_lsu_retire.
export HOLD_SLACK_MARGIN = 15
# Buffer limit of each hold repair pass as a share of the instance count,
# and the passes that may follow one stopped at the limit (repair_hold.tcl)
export OC_HOLD_BUFFER_PERCENT = 100
export OC_HOLD_REPAIR_PASSES  = 3
export PRE_CTS_TCL            = $(SYN_DIR)/repair_hold.tcl
export PRE_GLOBAL_ROUTE_TCL   = $(SYN_DIR)/repair_hold.tcl
