# ============================================================================
# Makefile : reference model library and self-test
# ============================================================================

ROOT      ?= $(abspath ../..)
BUILD     ?= $(ROOT)/build/model
SVDPI_DIR ?= $(dir $(shell find /usr/share/verilator /opt -name svdpi.h -print -quit 2>/dev/null))
CXX       ?= g++
CXXFLAGS  ?= -O2 -std=c++17 -Wall -Wextra -fPIC -I$(SVDPI_DIR)

SOURCES   := $(filter-out sit_model_selftest.cc sit_model_passes.cc,$(wildcard *.cc))
OBJECTS   := $(patsubst %.cc,$(BUILD)/%.o,$(SOURCES))

.PHONY: all selftest check passes graceful clean

all: $(BUILD)/libsit_model.so $(BUILD)/libsit_model.a $(BUILD)/sit_model_selftest \
     $(BUILD)/sit_model_passes $(BUILD)/sit_model_graceful

$(BUILD)/%.o: %.cc $(wildcard *.h) | $(BUILD)
	$(CXX) $(CXXFLAGS) -c $< -o $@

$(BUILD)/libsit_model.so: $(OBJECTS)
	$(CXX) -shared -o $@ $^

$(BUILD)/libsit_model.a: $(OBJECTS)
	ar rcs $@ $^

$(BUILD)/sit_model_selftest: sit_model_selftest.cc $(BUILD)/libsit_model.a
	$(CXX) $(CXXFLAGS) $< $(BUILD)/libsit_model.a -o $@

$(BUILD)/sit_model_passes: sit_model_passes.cc sit_model_runner.h $(BUILD)/libsit_model.a
	$(CXX) $(CXXFLAGS) $< $(BUILD)/libsit_model.a -o $@

# Its source sits in a subfolder, because the simulator builds compile
# every source of this one
$(BUILD)/sit_model_graceful: graceful/sit_model_graceful.cc sit_model_runner.h \
                             $(BUILD)/libsit_model.a
	$(CXX) $(CXXFLAGS) -I. -I$(ROOT)/include $< $(BUILD)/libsit_model.a -o $@

selftest: $(BUILD)/sit_model_selftest
	$(BUILD)/sit_model_selftest

check: selftest $(BUILD)/libsit_model.so
	python3 check_qrd.py $(BUILD)/libsit_model.so

# Pass counts and bit errors of unstopped searches, 4x4 64-QAM
PASSES_ARGS ?= --vectors 10000 --seed 1
passes: $(BUILD)/sit_model_passes
	$(BUILD)/sit_model_passes $(PASSES_ARGS)

# Graceful-limits target on the model alone, one process per seed
GRACEFUL_SEEDS   ?= $(shell seq 1 96)
GRACEFUL_SYMBOLS ?= 8
GRACEFUL_JOBS    ?= 3
GRACEFUL_ARGS    ?=
GRACEFUL_DIR     := $(BUILD)/graceful
graceful: $(BUILD)/sit_model_graceful
	rm -rf $(GRACEFUL_DIR) && mkdir -p $(GRACEFUL_DIR)
	echo $(GRACEFUL_SEEDS) | tr ' ' '\n' | xargs -P $(GRACEFUL_JOBS) -I{} sh -c \
	  '$(BUILD)/sit_model_graceful --seed {} --symbols $(GRACEFUL_SYMBOLS) $(GRACEFUL_ARGS) \
	  > $(GRACEFUL_DIR)/seed_{}.txt'
	python3 graceful/graceful_summary.py $(GRACEFUL_DIR)/seed_*.txt

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
