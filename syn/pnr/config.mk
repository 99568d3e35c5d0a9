# ============================================================================
# config.mk : Layout settings of one unit, ASAP7
# ============================================================================

# Unit and netlist
UNIT                           ?= sit_tse
LAYOUT_DIR                     := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM                 = asap7
export DESIGN_NAME              = $(UNIT)
export DESIGN_NICKNAME          = $(UNIT)
export SDC_FILE                 = $(abspath $(LAYOUT_DIR)/sit_pnr.sdc)

# RAM wrapper macros
LAYOUT_MACROS                   = fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64

export ADDITIONAL_LEFS          = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS          = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY          = fake.*
export MACRO_PLACE_HALO         = 2 2

# Corners
export CORNER                   = WC
export CORNERS                  = WC BC
export WC_LIB_FILES             = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES             = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION        ?= 50
export CORE_ASPECT_RATIO        = 1
export CORE_MARGIN              = 2
export PLACE_DENSITY_LB_ADDON  ?= 0.20

# Units whose ports need a longer die edge than their cells give
ifeq ($(UNIT),sit_regs)
export CORE_UTILIZATION         = 35
endif
ifeq ($(UNIT),sit_reorder)
export CORE_UTILIZATION         = 30
endif
ifeq ($(UNIT),sit_llr)
export CORE_UTILIZATION         = 4
endif

# RAM macros in one aligned array, pins clear of M5 tracks
ifneq ($(filter $(UNIT),sit_reorder sit_sched),)
export MACRO_PLACEMENT_TCL      = $(abspath $(LAYOUT_DIR)/macro_array.tcl)
endif

# Routability-driven placement is left off to keep the largest units within
# the run time. At half utilization the router has room without it.
export GPL_ROUTABILITY_DRIVEN  ?= 0

# Timing repair
export HOLD_SLACK_MARGIN       ?= 10
export SETUP_SLACK_MARGIN      ?= 0
export SKIP_LAST_GASP          ?= 1

# The dispatch event output events_o[7] is combinational from ctx_free_i,
# and its port clock takes the early tree of BC and the late tree of WC. On
# estimated wires that spread leaves repair no setup slack to pad the hold
# of this path, so hold is repaired again on the extracted routed wires.
ifeq ($(UNIT),sit_sched)
export POST_DETAIL_ROUTE_TCL    = $(abspath $(LAYOUT_DIR)/route_hold.tcl)
endif

# Hooks
export PRE_CTS_TCL              = $(abspath $(LAYOUT_DIR)/reset_delay.tcl)
export POST_FINAL_REPORT_TCL    = $(abspath $(LAYOUT_DIR)/signoff.tcl)
