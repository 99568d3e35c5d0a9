# ============================================================================
# Makefile : Situla-SD build, lint and test targets
# ============================================================================

SHELL     := bash
BUILD     ?= build
SEED      ?= 1
RTL_F     := rtl/sit.f
MACROS    := $(wildcard dv/macros/*.sv)
VLT       := rtl/sit_lint.vlt
TOP       := sit_top

SYNTH_THREADS ?= $(shell nproc)
VERILATOR ?= verilator
SLANG     ?= slang

# Team tool recipes: simulation, elaboration check, synthesis
include tools/tools.mk

.PHONY: all lint lint-verilator lint-slang test test-units test-top elab clean

all: lint test elab

# Continuous integration. Lint, elaboration, the tests, the proofs and the
# mutants run side by side and share one lock file per processor
# (CI_SLOTS), so that the longest runs of every suite start first and no run
# is crowded past its wall-clock limit. Each top-level test runs once: the
# coverage build decides pass or fail, and the tests of
# dv/coverage/skipped.list run on the simulator. The suite logs are cleared
# first, because the mutant run takes the results of the unchanged engine
# and QR benches from them.
CI_SLOTS_DIR := $(CURDIR)/$(BUILD)/slots
CI_LOGS_DIR  := $(CURDIR)/build/logs
SLOT_RUN     := bash dv/ci_slots.sh

.PHONY: ci test-ci lint-ci
ci:
	@rm -rf $(CI_SLOTS_DIR) $(CI_LOGS_DIR) && mkdir -p $(CI_SLOTS_DIR) && nproc > $(CI_SLOTS_DIR)/count
	CI_SLOTS=$(CI_SLOTS_DIR) MUTANT_BASE_LOGS=$(CI_LOGS_DIR) \
	  $(MAKE) -k -j4 -Otarget lint-ci test-ci formal mutants

# Verilator's lint takes one processor for a few minutes, slang and the
# elaboration check seconds
lint-ci:
	$(SLOT_RUN) 1 $(MAKE) --no-print-directory lint elab

test-ci:
	@bash dv/run_all.sh --ci $(SIM)

# ============================================================================
# Lint
# ============================================================================

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall $(VLT) -f $(RTL_F) $(MACROS) --top-module $(TOP)

lint-slang:
	$(SLANG) -q --top $(TOP) -f $(RTL_F) $(MACROS)

# ============================================================================
# Tests
# ============================================================================

test:
	@bash dv/run_all.sh $(SIM)

# ============================================================================
# Deliberate test bugs, each on a copy of the RTL
# ============================================================================

.PHONY: mutants
mutants:
	@bash dv/mutants/run.sh $(SIM)

# ============================================================================
# Formal proofs
# ============================================================================

.PHONY: formal
formal:
	@bash dv/formal/run.sh

# ============================================================================
# Line, branch and cover point coverage
# ============================================================================

.PHONY: coverage
coverage:
	@bash dv/coverage/run.sh

# ============================================================================
# Whole-netlist timing across the kept block borders
# ============================================================================

# Times the netlist of make synth SYNTH_UNITS=sit_top "SYNTH_KEEP=sit_tse
# sit_kbest". The engine is timed alone first, and its timing model then
# stands in every engine place of the top. A flat link of sixteen engines
# needs more memory than the machine has. The model of the K-best unit grew
# past 14 GB twice, so the top links its border logic instead, the cells from
# its ports to the first and last registers with every load of their nets.
# STA_STEPS can run a part of the steps. Each step reads only the modules it
# links, from the netlist split by module.
STA               ?= sta
STA_DIR           := $(BUILD)/sta_whole
STA_WIRE_PER_SINK ?= 0.177
STA_BLOCKS        ?= sit_tse sit_kbest
STA_MODELS        ?= sit_tse
STA_STEPS         ?= $(addprefix block-,$(STA_MODELS)) top
STA_RESIZE        ?= 0

.PHONY: sta-whole
sta-whole:
	@mkdir -p $(STA_DIR)/modules
	@if [ ! $(STA_DIR)/modules/.split -nt $(BUILD)/synth/sit_top.v ]; then \
	  rm -f $(STA_DIR)/modules/*.v; \
	  awk -v dir=$(STA_DIR)/modules '/^module /{name=$$2; sub(/\(.*/, "", name); \
	    out=dir "/" name ".v"} out!=""{print > out} /^endmodule/{close(out); out=""}' \
	    $(BUILD)/synth/sit_top.v && touch $(STA_DIR)/modules/.split; \
	fi
	@for step in $(STA_STEPS); do \
	  echo "timing step $$step"; \
	  if [ "$$step" = top ]; then \
	    netlists=$$(ls $(STA_DIR)/modules/*.v | grep -v $(foreach b,$(STA_BLOCKS),-e /$(b).v)); \
	    for block in $(filter-out $(STA_MODELS),$(STA_BLOCKS)); do \
	      python3 syn/interface_netlist.py $(STA_DIR)/modules/$$block.v \
	        $(STA_DIR)/$${block}_interface.v $(SYNTH_LIBS) $(MACRO_LIBS) \
	        > $(STA_DIR)/interface-$$block.log 2>&1 \
	        || { echo "sta-whole: border logic of $$block failed"; exit 1; }; \
	      netlists="$$netlists $(STA_DIR)/$${block}_interface.v"; \
	    done; \
	  else \
	    netlists=$(STA_DIR)/modules/$${step#block-}.v; \
	  fi; \
	  STA_STEP=$${step%%-*} STA_BLOCK=$${step#block-} STA_BLOCKS="$(STA_BLOCKS)" \
	  STA_MODELS="$(STA_MODELS)" STA_RESIZE=$(STA_RESIZE) \
	  STA_LIBS="$(SYNTH_LIBS) $(MACRO_LIBS)" \
	  STA_NETLISTS="$$netlists" STA_SDC=syn/sit.sdc \
	  STA_WIRE_RC_FILE=$(FLOW_HOME)/platforms/asap7/setRC.tcl \
	  STA_WIRE_PER_SINK=$(STA_WIRE_PER_SINK) STA_REPORTS=$(STA_DIR) \
	  $(STA) -no_init -exit syn/sta_whole.tcl > $(STA_DIR)/$$step.log 2>&1 \
	    || { echo "sta-whole: step $$step failed, see $(STA_DIR)/$$step.log"; exit 1; }; \
	done
	@if [ -f $(STA_DIR)/summary.txt ]; then cat $(STA_DIR)/summary.txt $(STA_DIR)/border_shared.txt; fi

# ============================================================================
# Continuous integration
# ============================================================================

OPEN_TOOLS := $(VERILATOR) verilator_coverage $(SLANG) sby yosys yosys-abc yices-smt2 bitwuzla

# Every command that the targets of .ci/run call, the team tools included
.PHONY: check-tools
check-tools:
	@status=0; for tool in $(OPEN_TOOLS) $(TEAM_TOOLS); do \
	  command -v $$tool >/dev/null 2>&1 || { echo "missing tool: $$tool"; status=1; }; \
	done; exit $$status

# ============================================================================
# Housekeeping
# ============================================================================

clean:
	rm -rf $(BUILD)
