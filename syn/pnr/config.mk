# Layout of the chip or of one unit from its synthesis netlist. The caller
# gives DESIGN_NAME and SYNTH_NETLIST_FILES.

PNR_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM     = asap7
export DESIGN_NAME ?= bnh_top
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(abspath $(PNR_DIR)constraints.sdc)

# MACROS
MACRO_VIEWS = fakeram7_256x256 fakeram7_2048x39 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(MACRO_VIEWS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACRO_VIEWS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 10 10
export GDS_ALLOW_EMPTY  = fake.*

# The platform's grid, with M5 kept off the macros' pin columns
export PDN_TCL = $(abspath $(PNR_DIR)pdn.tcl)

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND REPAIR
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# Hold is repaired to 10 ps above zero, because the fast corner is signed off
# from the routed parasitics and not from the estimate that repair uses. A unit
# whose hold moves further after detailed routing asks for more (Makefile)
export HOLD_SLACK_MARGIN ?= 10
export POST_CTS_TCL       = $(abspath $(PNR_DIR)hold_repair.tcl)
export SETUP_SLACK_MARGIN = 0
