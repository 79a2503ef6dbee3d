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

# Layout of the units in syn/layout/units.mk, outside CI
LAYOUT_DIR := $(BUILD_DIR)/layout
routed_netlist = $(LAYOUT_DIR)/$(1)/flow/results/asap7/$(1)/base/6_final.v
include syn/layout/units.mk

# Formal
# The proofs of FORMAL_RELEASE take hours on two cores, so they run in make
# formal-release before each release and make formal runs the others.
FORMAL_PROOFS := $(sort $(wildcard dv/formal/*.sby))
FORMAL_RELEASE := seq_safety seq_handshake seq_cover tel_energy
# Start the longest proofs first, so that none of them is left running alone
FORMAL_FIRST := tel_energy seq_cover seq_handshake seq_safety cap_floor
FORMAL_ALL = $(basename $(notdir $(FORMAL_PROOFS)))
formal_order = $(foreach name,$(FORMAL_FIRST),$(filter $(name),$(1))) \
	$(filter-out $(FORMAL_FIRST),$(1))
FORMAL_NAMES = $(call formal_order,$(filter-out $(FORMAL_RELEASE),$(FORMAL_ALL)))
FORMAL_RELEASE_NAMES = $(call formal_order,$(FORMAL_RELEASE))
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

.PHONY: all lint test elab synth pnr pnr-report equiv gate-netlist gate-test gate-xcheck formal formal-release coverage mutants sim-checks clean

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

# Layout
# Each unit is synthesized alone and laid out by the stock flow, one after
# another, and syn/layout/figures.py then judges every run. A unit that fails
# in any step fails make pnr, after the others have run.
LAYOUT_INPUTS := syn/layout/config.mk $(SDC) $(wildcard syn/layout/*.tcl)
unit_file_list = { $(foreach parameter,$($(1)_PARAMETERS),echo -G$(parameter);) \
	grep -v '^rtl/checkers/' rtl/$(TOP).f; \
	$(foreach source,$($(1)_SOURCES),echo $(source);) \
	$(if $($(1)_WRAPS),echo syn/layout/$($(1)_WRAPS)_flat.sv;) }
wrapper_arguments = --module $($(1)_WRAPS) --parameters $($(1)_PARAMETERS) \
	--output syn/layout/$($(1)_WRAPS)_flat.sv
figures = $(PYTHON) syn/layout/figures.py --layout-dir $(LAYOUT_DIR) --inputs $(LAYOUT_INPUTS)

pnr:
	@start=$$(date +%s); failed=""; \
	for unit in $(LAYOUT_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || { echo "pnr: $$unit FAILED"; failed="$$failed $$unit"; }; \
	done; \
	echo "pnr: $(words $(LAYOUT_UNITS)) units in $$(( $$(date +%s) - start )) s"; \
	status=0; $(MAKE) --no-print-directory pnr-report || status=1; \
	if [ -n "$$failed" ]; then echo "pnr: FAILED in a step for$$failed"; exit 1; fi; \
	exit $$status

pnr-report:
	@$(foreach unit,$(LAYOUT_UNITS),if [ -d $(LAYOUT_DIR)/$(unit) ]; then \
	  $(call unit_file_list,$(unit)) > $(LAYOUT_DIR)/$(unit)/current.f; fi;)
	$(figures) -- $(LAYOUT_UNITS)

pnr-%:
	@$(call require_tools,$(PNR_TOOLS))
	@test -n "$($*_TOP)" || { echo "pnr: no unit $* in syn/layout/units.mk"; exit 1; }
	@test -d "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME does not name the flow"; exit 1; }
	@$(if $($*_WRAPS),$(PYTHON) syn/layout/flat_wrapper.py $(call wrapper_arguments,$*) --check)
	@rm -rf $(LAYOUT_DIR)/$*
	@mkdir -p $(LAYOUT_DIR)/$*/synth
	@$(call unit_file_list,$*) > $(LAYOUT_DIR)/$*/unit.f
	@$(figures) --stamp $*
	@echo "pnr: $* ($($*_TOP) $($*_PARAMETERS)), synthesis"
	@$(call unit_synth_command,$($*_TOP),$(LAYOUT_DIR)/$*/unit.f,$(SDC),$(LAYOUT_DIR)/$*/synth) \
	  > $(LAYOUT_DIR)/$*/synth/synth.log 2>&1 || { tail -20 $(LAYOUT_DIR)/$*/synth/synth.log; exit 1; }
	@grep '^synth: $($*_TOP):' $(LAYOUT_DIR)/$*/synth/synth.log
	@echo "pnr: $*, layout from floorplan to the final report, log $(LAYOUT_DIR)/$*/layout.log"
	@start=$$(date +%s); \
	$(call layout_command,$($*_TOP),$*,$(LAYOUT_DIR)/$*/synth/$($*_TOP).v,$(LAYOUT_DIR)/$*/flow) \
	  > $(LAYOUT_DIR)/$*/layout.log 2>&1 || { tail -30 $(LAYOUT_DIR)/$*/layout.log; exit 1; }; \
	echo "pnr: $* laid out in $$(( $$(date +%s) - start )) s"

# Equivalence of every routed unit with its RTL
equiv:
	@$(call require_tools,$(EQUIV_TOOLS))
	@status=0; \
	$(foreach unit,$(LAYOUT_UNITS), \
	  echo "equiv: $(unit), routed netlist $(call routed_netlist,$(unit))"; \
	  $(call equiv_command,$($(unit)_TOP),$(LAYOUT_DIR)/$(unit)/unit.f,$(LAYOUT_DIR)/$(unit)/synth/stages,$(call routed_netlist,$(unit)),$(LAYOUT_DIR)/$(unit)/equiv) \
	    || { echo "equiv: $(unit) FAILED"; status=1; };) \
	if [ $$status -ne 0 ]; then echo "equiv: FAILED"; exit 1; fi; \
	echo "equiv: every routed unit is equivalent to its RTL"

# Gate-level checks of the small build
# The netlist is renamed so that it can run beside the RTL. The top-level
# test runs the RTL in the testbench with the netlist bound beside it, and
# every output of the netlist must equal every known output of the RTL.
GATE_DIR := $(BUILD_DIR)/gate
GATE_TEST := top_smoke_small

gate-netlist:
	@$(call require_tools,$(GATE_TOOLS))
	@mkdir -p $(GATE_DIR)/synth
	@echo "gate-netlist: small build, log $(GATE_DIR)/synth/synth.log"
	@SYNTH_SLACK_CHECK=0 $(call synth_command,$(TOP),rtl/$(TOP)_small.f,$(SDC),$(GATE_DIR)/synth) \
	  > $(GATE_DIR)/synth/synth.log 2>&1 || { tail -20 $(GATE_DIR)/synth/synth.log; exit 1; }
	@grep '^synth: $(TOP):' $(GATE_DIR)/synth/synth.log
	@sed 's/^module $(TOP)\b/module $(TOP)_gates/' $(GATE_DIR)/synth/$(TOP).v > $(GATE_DIR)/$(TOP)_gates.v
	@grep -q '^module $(TOP)_gates\b' $(GATE_DIR)/$(TOP)_gates.v || { echo "gate-netlist: no $(TOP) in the netlist"; exit 1; }
	@printf '%s\n' $(GATE_CELL_MODELS) $(abspath $(GATE_DIR))/$(TOP)_gates.v > $(GATE_DIR)/cells.f
	@{ echo "-f $(abspath $(GATE_DIR))/cells.f"; echo dv/gate/msk_gate_shadow.sv; } > $(GATE_DIR)/shadow.f
	@{ echo "-f $(abspath $(GATE_DIR))/cells.f"; echo rtl/pkg/msk_pkg.sv; echo dv/gate/msk_gate_xcheck_tb.sv; } \
	  > $(GATE_DIR)/xcheck.f

gate-test:
	@$(call require_tools,$(GATE_TOOLS))
	@test -f $(GATE_DIR)/shadow.f || { echo "gate-test: no netlist, run make gate-netlist"; exit 1; }
	$(PYTHON) dv/run_tests.py --sim-command '$(GATE_SIM_COMMAND)' --build-dir $(GATE_DIR)/test \
	  --no-known-issues -k '^(characterize|top_prepare|$(GATE_TEST))$$' -j 1
	@grep -E '^gate: [1-9][0-9]* cycles compared, 0 output mismatches' $(GATE_DIR)/test/logs/$(GATE_TEST).log \
	  || { echo "gate-test: FAILED, the netlist was not compared"; exit 1; }

gate-xcheck:
	@$(call require_tools,$(GATE_TOOLS))
	@test -f $(GATE_DIR)/xcheck.f || { echo "gate-xcheck: no netlist, run make gate-netlist"; exit 1; }
	@$(call gate_xcheck_command,$(GATE_DIR)/xcheck.f,msk_gate_xcheck_tb,$(GATE_DIR)/xcheck) \
	  2>&1 | tee $(GATE_DIR)/xcheck.log
	@grep -q '^xcheck: PASSED' $(GATE_DIR)/xcheck.log || { echo "gate-xcheck: FAILED"; exit 1; }

# Proofs run side by side, each into its own log and verdict file
# A proof of the list without a file fails, as does one without a verdict.
define formal_recipe
	@if [ -z "$(strip $(2))" ]; then echo "$(1): no proofs in dv/formal"; exit 1; fi
	@mkdir -p $(BUILD_DIR)/formal
	@rm -f $(addprefix $(BUILD_DIR)/formal/,$(addsuffix .verdict,$(2)))
	@echo "$(1): $(words $(2)) proofs ($(strip $(2))), $(FORMAL_JOBS) at once"
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-,$(2)) || true
	@status=0; \
	for name in $(strip $(2)); do \
	  verdict=$(BUILD_DIR)/formal/$$name.verdict; \
	  if ! grep -q "^formal: $$name passed" $$verdict 2>/dev/null; then \
	    echo "$(1): $$name has no passing verdict"; status=1; \
	  fi; \
	done; \
	if [ $$status -ne 0 ]; then echo "$(1): FAILED"; exit 1; fi; \
	echo "$(1): passed"
endef

formal:
	$(call formal_recipe,formal,$(FORMAL_NAMES))

formal-release:
	$(call formal_recipe,formal-release,$(FORMAL_RELEASE_NAMES))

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
	rm -rf $(addprefix $(BUILD_DIR)/,test elab lint synth layout gate formal mutants sim_checks ci)
