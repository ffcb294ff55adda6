# =============================================================================
# config.mk : layout settings of mcc_top units for the stock flow
# =============================================================================

SYN_CONFIG_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM        = asap7
export DESIGN_NAME    ?= mcc_top
export DESIGN_NICKNAME = mcc
export SDC_FILE        = $(SYN_CONFIG_DIR)/constraints.sdc

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Memory macros
# -----------------------------------------------------------------------------

MEMORY_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
                fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
                fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS  = $(foreach macro,$(MEMORY_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MEMORY_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Floorplan, placement and repair
# -----------------------------------------------------------------------------

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export TNS_END_PERCENT   = 100

# Units have wide buses on small dies, so pins take every track
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks

# The 128x64 register files of the arbiter's address map and response side
# are placed by script, in columns whose pin edges face channels of cells,
# with every pin on a routing track
ifeq ($(DESIGN_NAME),mcc_mem_arbiter)
export MACRO_PLACEMENT_TCL = $(SYN_CONFIG_DIR)/macro_place.tcl
endif

# The tracker pool's fast-corner hold slack falls by a few ps from clock tree
# synthesis to the routed design, so its hold repair keeps a margin
ifeq ($(DESIGN_NAME),mcc_tracker_pool)
export HOLD_SLACK_MARGIN = 20
endif

# The reset port is timed from placement on, after its net is buffered; the
# flow reloads the floorplan constraints at each placement step, and writes
# them out with the reset delays from clock tree synthesis on.
export PRE_RESIZE_TCL                   = $(SYN_CONFIG_DIR)/reset_timing.tcl
export PRE_DETAIL_PLACE_TCL             = $(SYN_CONFIG_DIR)/reset_timing.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(SYN_CONFIG_DIR)/reset_timing.tcl
export PRE_CTS_TCL                      = $(SYN_CONFIG_DIR)/reset_timing.tcl
export POST_CTS_TCL                     = $(SYN_CONFIG_DIR)/hold_repair.tcl

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

export POST_FINAL_REPORT_TCL = $(SYN_CONFIG_DIR)/signoff_report.tcl
