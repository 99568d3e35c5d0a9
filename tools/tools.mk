# ============================================================================
# tools.mk : Commands of the team simulator and synthesis tools
# ============================================================================

POPPY   ?= poppy

# Simulator of the top-level tests and the mutant runs
SIM     ?= poppy
GATESYN ?= gatesyn

# Simulation: compile and run in one step, exit status 1 on $error or a
# failed assertion
POPPY_SIM = $(POPPY) sim

# Random start state of the design under test, every bit drawn from the seed
POPPY_RAND_INIT = --two-state=random:1 --two-state-module sit_top

# Shared library of DPI routines, named without its suffix. The compile
# cache of the simulator refuses designs with foreign code, so the runner
# builds the reference model once and loads it in every test.
POPPY_DPI_LIB = -sv_lib

# Commands that continuous integration checks before it starts
TEAM_TOOLS = $(POPPY) $(GATESYN)

# ============================================================================
# Elaboration check
# ============================================================================

# Refuses latches, combinational loops, undriven and multiply driven nets.
# Macro simulation models are read as trusted cells.
.PHONY: elab
elab:
	@mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches \
	  $(foreach m,$(MACROS),--ours $(m)) -f $(RTL_F) 2>&1 | tee $(BUILD)/elab/lint.log; \
	  exit $${PIPESTATUS[0]}

# ============================================================================
# Synthesis
# ============================================================================

# ASAP7 slow corner, regular threshold voltage
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS    := $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_*.lib.gz) \
                 $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_*.lib.gz) \
                 $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_*.lib.gz) \
                 $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_*.lib.gz) \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
MACRO_LIBS    := $(foreach m,fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64,\
                   $(ASAP7_LIB_DIR)/$(m).lib)
SYNTH_UNITS   ?= sit_regs sit_mon sit_ingress sit_qrd sit_chmem sit_rot sit_sched sit_tse sit_llr sit_reorder
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# One netlist, log and report folder per unit, each timed against the
# 533 MHz clock. The reports hold the worst SYNTH_PATHS endpoints with their
# paths, the estimate behind the slack and the area by instance.
SYNTH_PATHS   ?= 20
SYNTH_DEFINES ?=
SYNTH_REPORT_UNITS ?= u_regs. u_ingress. u_qrd. u_chmem. u_rot. u_sched. g_engine u_llr. \
                      u_reorder. u_mon. u_kbest

# Modules kept as blocks, each built once for all its places with the ports
# of the text (SYNTH_KEEP=sit_tse is the hierarchical run of the top)
SYNTH_KEEP    ?=

.PHONY: synth
synth:
	@mkdir -p $(BUILD)/synth
	@status=0; for unit in $(SYNTH_UNITS); do \
	  echo "synthesis of $$unit"; \
	  start=$$(date +%s); \
	  $(GATESYN) tools/synth.tcl top=$$unit netlist=$(BUILD)/synth/$$unit.v \
	    reports=$(BUILD)/synth/$$unit sdc=syn/sit.sdc filelist=$(RTL_F) \
	    threads=$(SYNTH_THREADS) paths=$(SYNTH_PATHS) "defines=$(SYNTH_DEFINES)" \
	    "units=$(SYNTH_REPORT_UNITS)" "keep=$(SYNTH_KEEP)" \
	    "libs=$(SYNTH_LIBS) $(MACRO_LIBS)" "dont_use=$(SYNTH_DONT_USE)" \
	    > $(BUILD)/synth/$$unit.log 2>&1 || status=1; \
	  echo "run time $$(( $$(date +%s) - start )) s" >> $(BUILD)/synth/$$unit.log; \
	  grep -E 'FLOW-04[0-6]|^run time' $(BUILD)/synth/$$unit.log; \
	done; exit $$status

# ============================================================================
# Gate-level run, outside CI
# ============================================================================

include tools/gls.mk

# ============================================================================
# Layout
# ============================================================================

include tools/pnr.mk
