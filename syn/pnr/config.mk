# Keady-VPU unit layout settings

PNR_HOME := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# Unit and its synthesized netlist, given by the Makefile
export PLATFORM            = asap7
export DESIGN_NAME         = $(PNR_UNIT)
export DESIGN_NICKNAME     = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_HOME)kdy_unit.sdc

# Rule that picks the register whose clock times the ports
export PNR_CLOCK_TCL       = $(PNR_HOME)clock_reference.tcl

# Two corners, slow for setup and fast for hold
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Reorder-buffer register files of the AXI master
# The platform ships no layout for these macros, so the merge leaves them
# empty.
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# A sub-block keeps to M5 for its power grid and its wires
# The unit above it runs its own M5 and M6 grid over the sub-block and
# connects to the sub-block's M5 stripes, so M6 and M7 must stay free.
ifeq ($(PNR_SUB_BLOCK),1)
export PDN_TCL           = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif

# Laid-out sub-blocks of a unit, placed as macros from their abstract views
ifneq ($(strip $(PNR_BLOCKS)),)
PNR_BLOCK_RESULTS = $(PNR_BLOCK_ROOT)/$(1)/results/asap7/$(1)/base
export ADDITIONAL_LEFS += $(foreach block,$(PNR_BLOCKS),$(call PNR_BLOCK_RESULTS,$(block))/$(block).lef)
export ADDITIONAL_GDS  += $(foreach block,$(PNR_BLOCKS),$(call PNR_BLOCK_RESULTS,$(block))/6_final.gds)
export WC_LIB_FILES    += $(foreach block,$(PNR_BLOCKS),$(call PNR_BLOCK_RESULTS,$(block))/$(block)_WC.lib)
export BC_LIB_FILES    += $(foreach block,$(PNR_BLOCKS),$(call PNR_BLOCK_RESULTS,$(block))/$(block)_BC.lib)
export PDN_TCL          = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
endif

# Floorplan and placement
export CORE_UTILIZATION  ?= 45
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60

# Repair hold to 20 ps before routing
# Extraction after detailed routing moves short paths by a few picoseconds,
# so a hold repair to exactly 0 ps leaves misses of 1 to 2 ps.
export HOLD_SLACK_MARGIN ?= 20

# Time the reset once placement has buffered it, and report each corner
export PRE_CTS_TCL           = $(PNR_HOME)reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(PNR_HOME)final_checks.tcl
