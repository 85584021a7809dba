# Layout of gaur-xpf on ASAP7

# Design, taken from the make command line for each block
export PLATFORM          = asap7
export DESIGN_NAME      ?= gx_xpf
export DESIGN_NICKNAME  ?= gx_xpf_small
export SDC_FILE          = $(dir $(DESIGN_CONFIG))constraints.sdc

# Time setup at the slow corner and hold at the fast one
export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros of both builds
GX_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
            fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 \
            fakeram7_64x28 fakeram_256x128 fakeram_256x64 fakeram_32x46 \
            fakeram_512x8 fakeram_64x20 fakeram_64x22 fakeregfile_128x64 \
            fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS   = $(foreach macro,$(GX_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS   = $(foreach macro,$(GX_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY   = fake.*
export MACRO_PLACE_HALO  = 2 2

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY_LB_ADDON = 0.20
export TNS_END_PERCENT   = 100

# Put pins on every track, as the control unit has more pins than a
# die of its area has second tracks
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks

# Time the reset once placement has buffered it, and repair hold in full
# after the clock tree
export PRE_CTS_TCL       = $(dir $(DESIGN_CONFIG))reset_delays.tcl
export POST_CTS_TCL      = $(dir $(DESIGN_CONFIG))hold_repair.tcl
export HOLD_SLACK_MARGIN = 10
