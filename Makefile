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
# Start the longest proofs first, so that none of them is left running alone
FORMAL_FIRST := tel_energy seq_cover seq_handshake seq_safety cap_floor
FORMAL_ALL = $(basename $(notdir $(FORMAL_PROOFS)))
FORMAL_NAMES = $(foreach name,$(FORMAL_FIRST),$(filter $(name),$(FORMAL_ALL))) \
	$(filter-out $(FORMAL_FIRST),$(FORMAL_ALL))
FORMAL_TIMEOUT ?= 3600
FORMAL_JOBS ?= $(NPROC)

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

.PHONY: all lint test elab synth formal coverage mutants sim-checks clean

all: lint test elab

# Each build and linter runs beside the others, into its own log
lint:
	@mkdir -p $(BUILD_DIR)/lint
	@pids=(); \
	for build in $(BUILDS); do \
	  list=rtl/$(TOP)_$$build.f; \
	  echo "lint: $$build build, Verilator and slang"; \
	  ( $(VERILATOR_LINT) $(LINT_WAIVERS) -f $$list --top-module $(TOP) \
	    > $(BUILD_DIR)/lint/$$build.verilator.log 2>&1 ) & pids+=($$!); \
	  ( $(SLANG_LINT) -f $$list --top $(TOP) \
	    > $(BUILD_DIR)/lint/$$build.slang.log 2>&1 ) & pids+=($$!); \
	done; \
	status=0; \
	for pid in "$${pids[@]}"; do wait $$pid || status=1; done; \
	for build in $(BUILDS); do \
	  for tool in verilator slang; do \
	    echo "lint: $$build build, $$tool"; \
	    cat $(BUILD_DIR)/lint/$$build.$$tool.log; \
	  done; \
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

# Proofs run side by side, each into its own log and verdict file
formal:
	@if [ -z "$(FORMAL_PROOFS)" ]; then echo "formal: no proofs in dv/formal"; exit 1; fi
	@mkdir -p $(BUILD_DIR)/formal
	@rm -f $(addprefix $(BUILD_DIR)/formal/,$(addsuffix .verdict,$(FORMAL_NAMES)))
	@echo "formal: $(words $(FORMAL_NAMES)) proofs, $(FORMAL_JOBS) at once"
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_NAMES)) || true
	@status=0; \
	for name in $(FORMAL_NAMES); do \
	  verdict=$(BUILD_DIR)/formal/$$name.verdict; \
	  if ! grep -q "^formal: $$name passed" $$verdict 2>/dev/null; then status=1; fi; \
	done; \
	if [ $$status -ne 0 ]; then echo "formal: FAILED"; exit 1; fi; \
	echo "formal: passed"

formal-%: dv/formal/%.sby
	@log=$(BUILD_DIR)/formal/$*.log; \
	verdict=$(BUILD_DIR)/formal/$*.verdict; \
	echo "formal: $* started, log $$log"; \
	start=$$(date +%s); \
	result=passed; \
	( cd dv/formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) \
	    sby -f --prefix $(abspath $(BUILD_DIR))/formal/$* $*.sby ) > $$log 2>&1 || result=FAILED; \
	grep -qE 'DONE \(' $$log || result="FAILED, no verdict"; \
	cpu=$$(sed -n 's/.*Elapsed process time.*(\([0-9]*\)).*/\1/p' $$log | tail -1); \
	echo "formal: $* $$result in $$(( $$(date +%s) - start )) s, $${cpu:-unknown} s of processor time" | tee $$verdict; \
	grep -E 'DONE \(|failed assertion|summary: .*(returned|successful|failed)' $$log | sed 's/^/  /' || true; \
	test "$$result" = passed

mutants:
	$(PYTHON) dv/mutants/run.py

# Checker run: the tests of dv/sim_checks.txt in the simulator that CHECK_SIM
# names, with every bound checker's assertions on
CHECK_TESTS = $(shell grep -v '^\#' dv/sim_checks.txt)

sim-checks:
	@test -n "$(SIM_COMMAND_$(CHECK_SIM))" || { echo "sim-checks: no simulator command for CHECK_SIM"; exit 1; }
	@test -n "$(CHECK_TESTS)" || { echo "sim-checks: no tests in dv/sim_checks.txt"; exit 1; }
	$(PYTHON) dv/run_tests.py --sim-command '$(SIM_COMMAND_$(CHECK_SIM))' \
	  --build-dir $(BUILD_DIR)/sim_checks $(foreach test,$(CHECK_TESTS),-k '^$(test)$$') -j $(NPROC)

clean:
	rm -rf $(addprefix $(BUILD_DIR)/,test elab lint synth formal mutants sim_checks ci)
