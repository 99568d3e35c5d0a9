# ============================================================================
# gls.mk : Gate-level run of the reduced top on the simulator
# ============================================================================

GLS_DIR     := $(BUILD)/gls
GLS_TEST    ?= identity_hard
GLS_SEED    ?= 1
GLS_THREADS ?= 4

# ASAP7 cell models of the platform. The typical-corner files carry the same
# functions as the slow-corner libraries of the synthesis.
GLS_CELL_DIR    ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS := $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(GLS_CELL_DIR)/empty.v
GLS_MODEL_SRC   := $(filter-out %selftest.cc %_passes.cc,$(wildcard dv/model/*.cc))

# ============================================================================
# Netlist of the reduced configuration
# ============================================================================

# The netlist module is renamed, so that the bench reaches it through the
# RTL ports and parameter of dv/gls/sit_top_gates.sv.
.PHONY: gls gls-netlist gls-sim
gls: gls-sim

gls-netlist:
	@mkdir -p $(GLS_DIR)
	@start=$$(date +%s); \
	$(GATESYN) tools/synth.tcl top=sit_top netlist=$(GLS_DIR)/sit_top.v \
	  reports=$(GLS_DIR)/synth sdc=syn/sit.sdc filelist=$(RTL_F) \
	  threads=$(GLS_THREADS) "parameters=CFG=sit_pkg::SIT_CFG_SMALL" \
	  "libs=$(SYNTH_LIBS) $(MACRO_LIBS)" "dont_use=$(SYNTH_DONT_USE)" \
	  > $(GLS_DIR)/synth.log 2>&1 || { tail -20 $(GLS_DIR)/synth.log; exit 1; }; \
	echo "synthesis run time $$(( $$(date +%s) - start )) s" | tee -a $(GLS_DIR)/synth.log; \
	grep -E 'FLOW-04[0-2]' $(GLS_DIR)/synth.log
	sed -E 's/^module sit_top\b/module sit_top_netlist/' $(GLS_DIR)/sit_top.v \
	  > $(GLS_DIR)/sit_top_netlist.v
	@test "$$(grep -c '^module sit_top_netlist\b' $(GLS_DIR)/sit_top_netlist.v)" = 1 \
	  || { echo "gls: no module sit_top in the netlist"; exit 1; }

# ============================================================================
# One top-level test from an unknown start state
# ============================================================================

# Four states, no drawn start values, cells without their timing. The run
# passes only with the test's pass line and no unknown control output.
gls-sim: gls-netlist
	@start=$$(date +%s); \
	$(POPPY_SIM) -nospecify -DSIT_CFG_SMALL --threads $(GLS_THREADS) \
	  rtl/sit_pkg.sv dv/gls/sit_top_gates.sv $(GLS_DIR)/sit_top_netlist.v \
	  $(GLS_CELL_MODELS) $(MACROS) -f dv/tb/bench.f $(GLS_MODEL_SRC) \
	  --top tb --seed $(GLS_SEED) +TEST=$(GLS_TEST) > $(GLS_DIR)/$(GLS_TEST).log 2>&1; \
	status=$$?; \
	echo "simulation run time $$(( $$(date +%s) - start )) s, exit $$status" \
	  | tee -a $(GLS_DIR)/$(GLS_TEST).log; \
	grep -E '^gate-level control outputs' $(GLS_DIR)/$(GLS_TEST).log; \
	if [ $$status -eq 0 ] && grep -q '^TEST PASSED: $(GLS_TEST)$$' $(GLS_DIR)/$(GLS_TEST).log \
	    && grep -q ' 0 with an unknown value$$' $(GLS_DIR)/$(GLS_TEST).log \
	    && ! grep -q 'TEST FAILED' $(GLS_DIR)/$(GLS_TEST).log; then \
	  echo "gls: $(GLS_TEST) passed on the netlist"; \
	else \
	  grep -m5 -E 'ERROR|Error|TEST FAILED|unknown' $(GLS_DIR)/$(GLS_TEST).log; \
	  echo "gls: $(GLS_TEST) failed on the netlist, see $(GLS_DIR)/$(GLS_TEST).log"; exit 1; \
	fi
