# Layout of gaur-xpf on ASAP7

# Design and constraints, with the block named on the make command line
export PLATFORM          = asap7
export DESIGN_NAME      ?= gx_xpf
export DESIGN_NICKNAME  ?= gx_xpf
export SDC_FILE          = $(dir $(DESIGN_CONFIG))../gx_xpf.sdc

# Time setup at the slow corner and hold at the fast one
export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros, every shape that the wrappers can pick
export ADDITIONAL_LEFS   = $(sort $(wildcard $(PLATFORM_DIR)/lef/fake*.lef))
export ADDITIONAL_LIBS   = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fake*.lib))
export GDS_ALLOW_EMPTY   = fake.*

# Leave room beside each macro for the wires to its pins
export MACRO_PLACE_HALO  = 4 4

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY_LB_ADDON = 0.20
export TNS_END_PERCENT   = 100

# Put pins on every track, as a unit can have more pins than its die has
# second tracks
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks

# Time the reset once placement has buffered it, repair hold in full after
# the clock tree, and give the macros more hold margin until detailed routing
export PRE_CTS_TCL       = $(dir $(DESIGN_CONFIG))pre_cts.tcl
export POST_CTS_TCL      = $(dir $(DESIGN_CONFIG))hold_repair.tcl
export POST_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))post_grt.tcl
export HOLD_SLACK_MARGIN = 20

# Report the figures that the layout run checks
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))figures.tcl
