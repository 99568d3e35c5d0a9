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
SYNTH_DONT_USE := --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*'

# One netlist and log per unit, each timed against the 533 MHz clock
.PHONY: synth
synth:
	@mkdir -p $(BUILD)/synth
	@status=0; for unit in $(SYNTH_UNITS); do \
	  echo "synthesis of $$unit"; \
	  $(GATESYN) --top $$unit $(foreach l,$(SYNTH_LIBS) $(MACRO_LIBS),--lib $(l)) --threads $(SYNTH_THREADS) \
	    $(SYNTH_DONT_USE) --sdc syn/sit.sdc --same-polarity -o $(BUILD)/synth/$$unit.v \
	    $$(cat $(RTL_F)) > $(BUILD)/synth/$$unit.log 2>&1 || status=1; \
	  grep -E 'FLOW-04[0-6]' $(BUILD)/synth/$$unit.log; \
	done; exit $$status

# ============================================================================
# Layout
# ============================================================================

include tools/pnr.mk
