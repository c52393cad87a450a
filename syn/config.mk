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

# The build is passed on by the layout target. The Large build's SF pipe has 68 macros and the
# Small build's 36.
export SLICE_BUILD      ?= large

# SF PIPE
# The macros fill most of the die. A core at 65 percent instead of 45 left the clock tree as deep,
# and with the registered macro pins it left hold repair no room for its buffers, which stopped
# with hold failing by up to 191 ps. The pin registers take inputs at 55 percent of the period
# into flops behind a clock tree of 300 to 430 ps, so every such path is padded for hold. The core
# is set to 50 percent to give those buffers room. The setting holds for either count of macros.
ifeq ($(DESIGN_NAME),fb_sf_pipe)
export CORE_UTILIZATION  = 50
endif

# DATA BUFFER
# The routed data buffer was left with two end-of-line spacing faults on M4, the layer of the macro
# pins. The global router keeps 45 instead of 25 percent of M4 free, and the macros get a wider
# halo, so that wires reach their pins with room to spare. The floorplan step sets up the global
# router, and the layers are set again before global routing, which runs in a step of its own.
ifeq ($(DESIGN_NAME),fb_databuf)
export FASTROUTE_TCL     = $(SYN_DIR)fastroute.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)fastroute.tcl
export M4_ROUTING_ADJUSTMENT = 0.45
export MACRO_PLACE_HALO  = 5 5
endif

# BACK-INVALIDATION UNIT
# With its link request port the unit has about 2,940 pins, and a core at 45 percent leaves a die
# edge that takes only 2,856 of them at every second track, so its pins take every track.
ifeq ($(DESIGN_NAME),fb_backinv)
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks
endif

# REPAIR
# Times in ps. Setup is repaired to 30 ps because the routed wires came out later than their
# estimate (by 10.8 ps at a macro address pin of the data buffer). Hold is padded to 20 ps because
# the clock tree and the wires are only estimated when hold is repaired, and the routed design must
# still hold at BC.
export SETUP_SLACK_MARGIN = 30
export HOLD_SLACK_MARGIN = 20
# The SF pipe missed hold at BC by 4.3 ps after routing. Its deep clock tree over the macros moves
# more between the estimate and the routed wires, so its hold is padded to 60 ps. At 45 ps a run
# with the stash case registered at P3 still missed hold at BC by 6.4 ps at a macro write-data pin,
# because the repair after global routing stopped at its buffer limit, and the runs before it held
# by about 1 ps.
ifeq ($(DESIGN_NAME),fb_sf_pipe)
export HOLD_SLACK_MARGIN = 60
endif
export POST_CTS_TCL      = $(SYN_DIR)hold.tcl
# The border ports take the register latencies in the hook after the tree is built, so the repair of
# the clock tree step runs in that hook, behind the change, and not before it.
export SKIP_CTS_REPAIR_TIMING = 1

# SIGNOFF FIGURES
export POST_FINAL_REPORT_TCL = $(SYN_DIR)signoff.tcl
