# ============================================================================
# pnr.mk : Layout and equivalence recipes of every unit
# ============================================================================

LAYPNR       ?= laypnr
EQCHECK      ?= eqcheck

PNR_UNITS    ?= sit_tse sit_sched sit_llr sit_qrd_row sit_qrd_sort sit_regs sit_rot sit_reorder sit_ingress sit_chmem sit_mon \
                sit_kbest
PNR_THREADS  ?= 4
PNR_DIR      := $(abspath $(BUILD))/pnr
PNR_CONFIG   := $(abspath syn/pnr/config.mk)
PNR_CHECK    := python3 syn/pnr/check_layout.py
PNR_EQ_WALL  ?= 1800

# The proofs of the eight-stream engine and QR unit hold about twice the
# cells of release 1.0, whose proofs took 1,400 to 2,400 s and 800 to 900 s
# of CPU time, so a loaded machine stretches them past the common budget.
PNR_EQ_WALL_sit_tse ?= 3600
PNR_EQ_WALL_sit_qrd ?= 3600
PNR_EQ_WALL_sit_kbest ?= 3600

# Top parameters of a unit laid out at a reduced size. The K-best unit is
# laid out as the single lane of the reduced build.
PNR_PARAMS_sit_kbest ?= CFG=sit_pkg::SIT_CFG_SMALL

# The QR unit is laid out by its units. Its row processor takes the
# parameters and tag type (row_tag_t) that sit_qrd gives it, by default at
# row 0, the largest of the eight rows after synthesis. Another row is
# chosen by PNR_QRD_ROW, because a tag type given on the command line
# reaches the flow's own make, whose shell cannot take its braces.
PNR_QRD_ROW  ?= 0
PNR_PARAMS_sit_qrd_row ?= ROW=$(PNR_QRD_ROW) NUM_SLOTS=5 \
  tag_t=struct@packed@{logic@wide;@logic@[2:0]@ctx;@logic@[2:0]@res;@logic@[2:0]@row;@logic@[3:0]@n_streams;@logic@[3:0]@n_antennas;}
PNR_PARAMS   ?= $(PNR_PARAMS_$*)

# A value with blanks, such as a struct type, is one word of PNR_PARAMS
# with each blank written as @.
PNR_PARAM_FLAGS = $(foreach p,$(PNR_PARAMS),-G '$(subst @, ,$(p))')

# Free memory wanted before a layout starts, in GB
PNR_MEMORY   ?= 4

# Libraries of the equivalence check, slow corner and macros
comma        := ,
empty        :=
space        := $(empty) $(empty)
PNR_EQ_LIBS   = $(subst $(space),$(comma)$(space),$(foreach l,$(SYNTH_LIBS) $(MACRO_LIBS),'$(l)'))

# The flow's stages run one after another. Under a parallel make the flow
# stopped before its floorplan with no rule for the floorplan constraints.
PNR_FLOW = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(PNR_DIR)/$* UNIT=$* \
  OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_THREADS) \
  POST_FLOORPLAN_TCL=$(abspath tools/pnr_align.tcl) \
  SYNTH_NETLIST_FILES=$(PNR_DIR)/$*/netlist.v $(PNR_FLOW_ARGS_$*)

# The K-best lane's macros keep their whole halo on every side, so that the
# layout can move each one onto the track grid without touching another.
PNR_FLOW_ARGS_sit_kbest = RTLMP_ARGS="-halo_width 6 -halo_height 6 -use_full_halo -target_util 0.522"

# ============================================================================
# All units, one after the other
# ============================================================================

# Every unit is laid out from scratch, one at a time, and a failed unit does
# not stop the units after it.
.PHONY: pnr
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  rm -rf $(PNR_DIR)/$$unit; \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	$(PNR_CHECK) --summary $(PNR_DIR) $(PNR_UNITS) | tee $(PNR_DIR)/summary.txt; \
	exit $$status

# ============================================================================
# One unit
# ============================================================================

.PHONY: pnr-%
pnr-%: $(PNR_DIR)/%/equivalence.log
	@$(PNR_CHECK) --unit $* $(PNR_DIR)/$*

# Synthesis with the stages that guide the equivalence check
$(PNR_DIR)/%/netlist.v:
	@mkdir -p $(@D)/eq/in
	@while [ $$(free -g | awk '/^Mem:/ { print $$7 }') -lt $(PNR_MEMORY) ]; do \
	  echo "$*: waiting for $(PNR_MEMORY) GB of free memory"; sleep 30; done
	@date +%s > $(@D)/start
	$(GATESYN) --top $* $(PNR_PARAM_FLAGS) \
	  $(foreach l,$(SYNTH_LIBS) $(MACRO_LIBS),--lib $(l)) --threads $(PNR_THREADS) \
	  $(foreach p,$(SYNTH_DONT_USE),--dont-use '$(p)') \
	  --sdc syn/pnr/sit_pnr.sdc --same-polarity --stages $(@D)/eq/in/stages \
	  -o $@ $$(cat $(RTL_F)) > $(@D)/synth.log 2>&1

# Reference of the equivalence check, the RTL with the macros as boxes
$(PNR_DIR)/%/eq/in/ref.v:
	@mkdir -p $(@D)
	$(GATESYN) ref --top $* $(PNR_PARAM_FLAGS) \
	  $(foreach l,$(MACRO_LIBS),--lib $(l)) --findings $(@D)/findings.txt \
	  -o $@ $$(cat $(RTL_F)) > $(@D)/../ref.log 2>&1

# Floorplan to GDS
$(PNR_DIR)/%/layout.done: $(PNR_DIR)/%/netlist.v
	$(PNR_FLOW) finish > $(@D)/flow.log 2>&1 || { tail -20 $(@D)/flow.log; exit 1; }
	@date +%s > $@

# Routed netlist against the RTL
$(PNR_DIR)/%/equivalence.log: $(PNR_DIR)/%/layout.done $(PNR_DIR)/%/eq/in/ref.v
	cp $(PNR_DIR)/$*/results/asap7/$*/base/6_final.v $(PNR_DIR)/$*/eq/in/routed.v
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$*'"; \
	   echo "verilog_design2_top: '$*'"; \
	   echo "liberty_files: [$(PNR_EQ_LIBS)]"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   echo "hints: ['in/stages']"; \
	   echo "threads: $(PNR_THREADS)"; \
	   echo "budget_wall_s: $(or $(PNR_EQ_WALL_$*),$(PNR_EQ_WALL))"; \
	   echo "report_json: 'report.json'"; \
	 } > $(PNR_DIR)/$*/eq/job.yaml
	cd $(PNR_DIR)/$*/eq && $(EQCHECK) --config job.yaml > $(PNR_DIR)/$*/equivalence.run 2>&1; \
	  echo "exit $$?" >> $(PNR_DIR)/$*/equivalence.run
	@date +%s > $(PNR_DIR)/$*/end
	@mv $(PNR_DIR)/$*/equivalence.run $@

.PRECIOUS: $(PNR_DIR)/%/netlist.v $(PNR_DIR)/%/eq/in/ref.v $(PNR_DIR)/%/layout.done $(PNR_DIR)/%/equivalence.log
