# ============================================================================
# gls.mk : Gate-level run of the reduced top on the simulator
# ============================================================================

GLS_DIR     := $(BUILD)/gls
GLS_TEST    ?= kbest_equiv_depth_first
GLS_THREADS ?= 3
GLS_WALL    ?= 14400
GLS_TIME    ?= /usr/bin/time

# Modules built once, each with the ports of the text. The flat build of
# the reduced top was killed for memory above 6 GB on a shared machine, and
# the K-best lane adds about 0.8 million cells, so it is kept as well.
GLS_KEEP    ?= sit_tse sit_qrd_row sit_kbest_lane

# Configuration, seed and options of the test, from the top-level list
GLS_LIST        := dv/tests/tests.list
GLS_ENTRY       := $(shell awk '$$1 == "$(GLS_TEST)" { print; exit }' $(GLS_LIST))
GLS_CONFIG      := $(word 2,$(GLS_ENTRY))
GLS_SEED        ?= $(word 3,$(GLS_ENTRY))
GLS_OPTIONS     := $(wordlist 4,$(words $(GLS_ENTRY)),$(GLS_ENTRY))
GLS_PLUSARGS    := $(filter +%,$(GLS_OPTIONS))
GLS_UNSUPPORTED := $(filter-out +%,$(GLS_OPTIONS))

# ASAP7 cell models of the platform. The typical-corner files carry the same
# functions as the slow-corner libraries of the synthesis.
GLS_CELL_DIR    ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS := $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(GLS_CELL_DIR)/empty.v
GLS_MODEL_SRC   := $(filter-out %selftest.cc %_passes.cc,$(wildcard dv/model/*.cc))
GLS_NETLIST     := $(GLS_DIR)/sit_top_netlist.v
GLS_LOG         := $(GLS_DIR)/$(GLS_TEST).log
GLS_NAME        := $(firstword $(subst @, ,$(GLS_TEST)))

# ============================================================================
# Netlist of the reduced configuration
# ============================================================================

# The netlist module is renamed, so that the bench reaches it through the
# RTL ports and parameter of dv/gls/sit_top_gates.sv. It is built again only
# when the RTL, the constraints or the script change.
.PHONY: gls gls-netlist gls-sim
gls: gls-sim

gls-netlist: $(GLS_NETLIST)

$(GLS_NETLIST): $(shell cat $(RTL_F)) $(RTL_F) syn/sit.sdc tools/synth.tcl
	@mkdir -p $(GLS_DIR)
	@echo "tree $$(git rev-parse --short HEAD), changed: $$(git status --porcelain -- rtl syn/sit.sdc tools/synth.tcl | tr '\n' ' ')" \
	  | tee $(GLS_DIR)/synth.tree
	@start=$$(date +%s); \
	$(GLS_TIME) -f '%M' -o $(GLS_DIR)/synth.peak \
	$(GATESYN) tools/synth.tcl top=sit_top netlist=$(GLS_DIR)/sit_top.v \
	  reports=$(GLS_DIR)/synth sdc=syn/sit.sdc filelist=$(RTL_F) \
	  threads=$(GLS_THREADS) "parameters=CFG=sit_pkg::SIT_CFG_SMALL" "keep=$(GLS_KEEP)" \
	  "libs=$(SYNTH_LIBS) $(MACRO_LIBS)" "dont_use=$(SYNTH_DONT_USE)" \
	  > $(GLS_DIR)/synth.log 2>&1 || { tail -20 $(GLS_DIR)/synth.log; exit 1; }; \
	echo "synthesis run time $$(( $$(date +%s) - start )) s, peak memory $$(( $$(tail -1 $(GLS_DIR)/synth.peak) / 1024 )) MB" \
	  | tee -a $(GLS_DIR)/synth.log; \
	grep -E 'FLOW-04[0-2]' $(GLS_DIR)/synth.log
	sed -E 's/^module sit_top\b/module sit_top_netlist/' $(GLS_DIR)/sit_top.v > $@.tmp
	@test "$$(grep -c '^module sit_top_netlist\b' $@.tmp)" = 1 \
	  || { echo "gls: no module sit_top in the netlist"; rm -f $@.tmp; exit 1; }
	mv $@.tmp $@

# The same bench on the RTL top under the netlist's name, to tell a fault of
# the netlist from one of the bench
GLS_RTL_TOP := $(GLS_DIR)/rtl/sit_top_netlist.sv

$(GLS_RTL_TOP): rtl/sit_top.sv
	@mkdir -p $(dir $@)
	sed -E 's/^module sit_top\b/module sit_top_netlist/; s/CFG = SIT_CFG_DEFAULT/CFG = SIT_CFG_SMALL/' $< > $@

# ============================================================================
# One top-level test from an unknown start state
# ============================================================================

# Four states, no drawn start values, cells without their timing. A run
# passes only with the test's pass line, an exit status of 0, no failed
# assertion and no unknown control output. Arguments: design sources, log
# and what runs behind the bench.
define gls_run
	@if [ -z "$(GLS_ENTRY)" ]; then \
	  echo "gls: $(GLS_TEST) is not in $(GLS_LIST)"; exit 1; \
	elif [ "$(GLS_CONFIG)" != small ]; then \
	  echo "gls: $(GLS_TEST) runs on the $(GLS_CONFIG) configuration, the netlist is the reduced one"; \
	  exit 1; \
	elif [ -n "$(GLS_UNSUPPORTED)" ]; then \
	  echo "gls: options of $(GLS_TEST) not taken by the gate-level bench: $(GLS_UNSUPPORTED)"; \
	  exit 1; \
	fi
	@echo "gls: $(GLS_TEST) on the $(3), seed $(GLS_SEED), $(GLS_THREADS) threads, log $(2)"
	@start=$$(date +%s); \
	$(GLS_TIME) -f '%M' -o $(2).peak timeout $(GLS_WALL) $(POPPY_SIM) -nospecify -DSIT_CFG_SMALL --threads $(GLS_THREADS) \
	  $(1) dv/gls/sit_top_gates.sv $(MACROS) -f dv/tb/bench.f $(GLS_MODEL_SRC) \
	  --top tb --seed $(GLS_SEED) +TEST=$(GLS_NAME) $(GLS_PLUSARGS) > $(2) 2>&1; \
	status=$$?; \
	echo "simulation run time $$(( $$(date +%s) - start )) s, peak memory $$(( $$(tail -1 $(2).peak) / 1024 )) MB, exit $$status" \
	  | tee -a $(2); \
	[ $$status -ne 124 ] || echo "gls: wall-clock time-out after $(GLS_WALL) s"; \
	grep -E '^gate-level control outputs' $(2); \
	if [ $$status -eq 0 ] && grep -q '^TEST PASSED: $(GLS_NAME)$$' $(2) \
	    && grep -q ' 0 with an unknown value$$' $(2) \
	    && ! grep -q -E 'TEST FAILED|gls: ' $(2); then \
	  echo "gls: $(GLS_TEST) passed on the $(3)"; \
	else \
	  grep -m10 -E 'ERROR|Error|TEST FAILED|unknown|gls: ' $(2); \
	  echo "gls: $(GLS_TEST) failed on the $(3), see $(2)"; exit 1; \
	fi
endef

.PHONY: gls-rtl
gls-sim: $(GLS_NETLIST)
	$(call gls_run,rtl/sit_pkg.sv $(GLS_NETLIST) $(GLS_CELL_MODELS),$(GLS_LOG),netlist)

gls-rtl: $(GLS_RTL_TOP)
	$(call gls_run,$(filter-out rtl/sit_top.sv,$(shell cat $(RTL_F))) $(GLS_RTL_TOP),$(GLS_DIR)/rtl/$(GLS_TEST).log,RTL)
