# Mudskipper-PMU build and checks

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

TOP := msk_pmu
BUILDS := large small
RESET_PORT := rst_n
NPROC := $(shell nproc 2>/dev/null || echo 2)
PYTHON ?= python3
BUILD_DIR := build

# Lint
LINT_WAIVERS := rtl/msk_pmu_waivers.vlt
VERILATOR_LINT := verilator --lint-only -Wall --quiet-stats
SLANG_LINT := slang --quiet -Werror

# Synthesis at the slow corner
SYNTH_BUILD := large
SDC := syn/msk_pmu.sdc
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
SLOW_LIB_FILES := \
	$(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
DONT_USE_CELLS := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Formal
FORMAL_PROOFS := $(sort $(wildcard dv/formal/*.sby))
FORMAL_TIMEOUT ?= 3600

# Tests
# SIM names a simulator command of tools/tools.mk; empty runs Verilator.
SIM ?=
TEST_ARGS ?=

include tools/tools.mk

ifneq ($(filter-out verilator,$(SIM)),)
ifeq ($(SIM_COMMAND_$(SIM)),)
$(error SIM=$(SIM) has no command in tools/tools.mk)
endif
export MSK_SIM_COMMAND := $(SIM_COMMAND_$(SIM))
endif

.PHONY: all lint test elab synth formal coverage mutants clean

all: lint test elab

lint:
	@status=0; \
	for build in $(BUILDS); do \
	  list=rtl/$(TOP)_$$build.f; \
	  echo "lint: $$build build, Verilator"; \
	  $(VERILATOR_LINT) $(LINT_WAIVERS) -f $$list --top-module $(TOP) || status=1; \
	  echo "lint: $$build build, slang"; \
	  $(SLANG_LINT) -f $$list --top $(TOP) || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "lint: FAILED"; exit 1; fi; \
	echo "lint: passed"

test:
	$(PYTHON) dv/run_tests.py $(TEST_ARGS)

coverage:
	$(PYTHON) dv/run_tests.py --coverage $(TEST_ARGS)

elab:
	@mkdir -p $(BUILD_DIR)/elab
	@status=0; \
	for build in $(BUILDS); do \
	  log=$(BUILD_DIR)/elab/$$build.log; \
	  echo "elab: $$build build, log $$log"; \
	  $(call elab_command,$(TOP),rtl/$(TOP)_$$build.f) > $$log 2>&1 || status=1; \
	  cat $$log; \
	done; \
	if [ $$status -ne 0 ]; then echo "elab: FAILED"; exit 1; fi; \
	echo "elab: passed"

synth:
	@test -d "$(LIB_DIR)" || { echo "synth: no libraries in $(LIB_DIR)"; exit 1; }
	@mkdir -p $(BUILD_DIR)/synth/$(SYNTH_BUILD)
	@echo "synth: $(SYNTH_BUILD) build at the slow corner, reports in $(BUILD_DIR)/synth/$(SYNTH_BUILD)"
	$(call synth_command,$(TOP),rtl/$(TOP)_$(SYNTH_BUILD).f,$(SDC),$(BUILD_DIR)/synth/$(SYNTH_BUILD)) \
	  2>&1 | tee $(BUILD_DIR)/synth/$(SYNTH_BUILD)/synth.log

formal:
	@if [ -z "$(FORMAL_PROOFS)" ]; then echo "formal: no proofs in dv/formal"; exit 1; fi
	@mkdir -p $(BUILD_DIR)/formal
	@status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  name=$$(basename $$proof .sby); \
	  log=$(BUILD_DIR)/formal/$$name.log; \
	  echo "formal: $$name, log $$log"; \
	  start=$$(date +%s); \
	  result=passed; \
	  ( cd $$(dirname $$proof) && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) \
	      sby -f --prefix $(abspath $(BUILD_DIR))/formal/$$name $$name.sby ) > $$log 2>&1 || result=FAILED; \
	  grep -E 'DONE \(|failed assertion' $$log || { echo "formal: $$name ended without a verdict"; result=FAILED; }; \
	  echo "formal: $$name $$result in $$(( $$(date +%s) - start )) s"; \
	  if [ $$result != passed ]; then status=1; fi; \
	done; \
	if [ $$status -ne 0 ]; then echo "formal: FAILED"; exit 1; fi; \
	echo "formal: passed"

mutants:
	$(PYTHON) dv/mutants/run.py

clean:
	rm -rf $(addprefix $(BUILD_DIR)/,test elab synth formal mutants)
