# ============================================================================
# tools.mk : Commands of the team simulator and synthesis tools
# ============================================================================

POPPY   ?= poppy
GATESYN ?= gatesyn

# Simulation: compile and run in one step, exit status 1 on $error or a
# failed assertion
POPPY_SIM = $(POPPY) sim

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
