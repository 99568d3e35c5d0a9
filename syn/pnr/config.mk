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

# Corners. The flow reads the WC libraries alone, and every step then
# gives each corner a timing mode of its own (scenes.tcl), so that the port
# clock of each corner follows the tree of that corner.
export CORNER                   = WC
export LAYOUT_CORNERS           = WC BC
export WC_LIB_FILES             = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES             = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION        ?= 50
export CORE_ASPECT_RATIO        = 1
export CORE_MARGIN              = 2
export PLACE_DENSITY_LB_ADDON  ?= 0.20

# Units whose ports need a longer die edge than their cells give
ifeq ($(UNIT),sit_regs)
export CORE_UTILIZATION         = 30
endif
ifeq ($(UNIT),sit_reorder)
export CORE_UTILIZATION         = 30
endif

# The lane ports of the K-best mode give the LLR unit 20,214 port pins,
# which need a die perimeter of 1,941 um. At 4 % the die gave 1,795 um.
ifeq ($(UNIT),sit_llr)
export CORE_UTILIZATION         = 3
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

# The dispatch unit's input vec_i reaches the write data of the queue
# macros through a few cells, and the macros' clock pins lie late on the
# tree. Laid out without a second hold repair, that path missed hold at BC
# by 1.55 ps on the routed wires, so hold is repaired again on the
# extracted wires after detailed routing.
ifeq ($(UNIT),sit_sched)
export POST_DETAIL_ROUTE_TCL    = $(abspath $(LAYOUT_DIR)/route_hold.tcl)
endif

# Hooks
LAYOUT_SCENES                   = $(abspath $(LAYOUT_DIR)/scenes.tcl)
LAYOUT_STEPS                    = FLOORPLAN MACRO_PLACE PDN GLOBAL_PLACE_SKIP_IO IO_PLACEMENT \
                                  GLOBAL_PLACE RESIZE DETAIL_PLACE REPAIR_TIMING_POST_PLACE \
                                  GLOBAL_ROUTE DETAIL_ROUTE FILLCELL DENSITY_FILL FINAL_REPORT
$(foreach step,$(LAYOUT_STEPS),$(eval export PRE_$(step)_TCL = $(LAYOUT_SCENES)))

export PRE_CTS_TCL              = $(abspath $(LAYOUT_DIR)/reset_delay.tcl)
export POST_FINAL_REPORT_TCL    = $(abspath $(LAYOUT_DIR)/signoff.tcl)

# ============================================================================
# QR unit
# ============================================================================

# The QR unit (about 854,000 cells) is laid out with the recipe of the
# K-best lane, which holds as many cells. In release 2.0 the buffering and
# the detailed placement took 10.0 GB and 9.4 GB with both corner modes, and
# clock tree synthesis stopped at 10.5 GB, each while other jobs filled the
# machine. Every step up to and including global routing therefore runs in
# the WC mode alone (wc_cts.tcl), because before the tree both modes hold
# the same constraints and the slow libraries give the larger slews, loads
# and delays, and hold at BC is repaired after global routing in a BC scene
# (grt_bc_hold.tcl). Placement is timing-driven in the WC mode. The K-best
# lane takes the same hooks.
ifneq ($(filter $(UNIT),sit_qrd sit_kbest),)
export PRE_FLOORPLAN_TCL        =
export PRE_MACRO_PLACE_TCL      =
export PRE_PDN_TCL              =
export PRE_GLOBAL_PLACE_SKIP_IO_TCL =
export PRE_IO_PLACEMENT_TCL     =
export PRE_GLOBAL_PLACE_TCL     =
export PRE_RESIZE_TCL           =
export PRE_DETAIL_PLACE_TCL     =
export PRE_CTS_TCL              = $(abspath $(LAYOUT_DIR)/wc_cts.tcl)
export PRE_GLOBAL_ROUTE_TCL     =
export POST_GLOBAL_ROUTE_TCL    = $(abspath $(LAYOUT_DIR)/grt_bc_hold.tcl)
export PRE_DETAIL_ROUTE_TCL     =
endif

# ============================================================================
# K-best lane
# ============================================================================

# The single lane of the reduced build holds about 809,000 cells, as many as
# the QR unit. Every step up to and including clock tree synthesis runs in
# the WC mode alone (wc_cts.tcl), as for the QR unit, whose buffering and
# detailed placement took 9.4 to 10.0 GB in both modes. Global routing
# runs in the WC mode alone too, because in both modes it grew past 12 GB
# in its setup repair, and hold at BC is repaired after it in a BC scene
# (grt_bc_hold.tcl). The placement is timing-driven, since on wire length
# alone the lane missed WC setup by 297 ps after clock tree synthesis, on
# the load enable from load_valid_i and the slot select of the leaf unit.
#
# The 57 macros, 22 RAMs with over 500 pins on one edge and 35 register
# files, get a 6 um halo. At 4 um the macro placer foresaw more wires
# between the macros than their channels hold. After placement each macro
# is moved onto the track grid (kbest_macro_align.tcl), because without it
# the router left 4,488 violations, the worst at the register file pins.
ifeq ($(UNIT),sit_kbest)
export MACRO_PLACE_HALO         = 6 6
export POST_MACRO_PLACE_TCL     = $(abspath $(LAYOUT_DIR)/kbest_macro_align.tcl)
endif
