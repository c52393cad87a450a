export PLATFORM          = asap7
export DESIGN_NAME      ?= fb_home_slice
export DESIGN_NICKNAME   = $(DESIGN_NAME)

export SYN_DIR          := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
# A unit laid out alone takes the unit constraints
export SDC_FILE          = $(SYN_DIR)$(if $(filter fb_home_slice,$(DESIGN_NAME)),fb_home_slice.sdc,unit.sdc)

# Macros of the snoop filter, PLRU state and data buffer
export ADDITIONAL_LEFS   = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
                           $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                           $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS   = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
                           $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                           $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib

# CORNERS
export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*
export CORE_UTILIZATION  = 45
export PLACE_DENSITY     = 0.55

# The 68 macros of the SF pipe fill most of its die, and at 45 percent the clock tree spans about
# 470 um in 8 to 16 levels. A fuller core shortens the tree.
ifeq ($(DESIGN_NAME),fb_sf_pipe)
export CORE_UTILIZATION  = 65
endif

# REPAIR
# Times in ps. Setup is repaired to 30 ps because the routed wires came out later than their
# estimate (by 10.8 ps at a macro address pin of the data buffer). Hold is padded to 20 ps because
# the clock tree and the wires are only estimated when hold is repaired, and the routed design must
# still hold at BC.
export SETUP_SLACK_MARGIN = 30
export HOLD_SLACK_MARGIN = 20
export POST_CTS_TCL      = $(SYN_DIR)hold.tcl

# SIGNOFF FIGURES
export POST_FINAL_REPORT_TCL = $(SYN_DIR)signoff.tcl
