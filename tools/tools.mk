# Tool commands of the flow

# Elaboration check
# Chip rules refuse latches, combinational loops, undriven and multiply
# driven nets. A clock-gate wrapper holds the PDK's latch, so it is left as a
# black box once CLOCK_GATE_MODULE names it.
CLOCK_GATE_MODULE ?=
ELAB_OPTIONS := --rules chip --no-latches \
	$(if $(CLOCK_GATE_MODULE),--blackbox $(CLOCK_GATE_MODULE))
elab_command = gatesyn lint --top $(1) $(ELAB_OPTIONS) -f $(2)

# Synthesis and timing
# --no-guess stops the run where the tool would drop or default anything,
# such as an SDC line it cannot apply. SV-014 stays a warning, because the
# script keeps every module as a group of cells, and a module that a
# hierarchical name or a shared interface variable enters is then flattened
# into its parent.
SYNTH_UNITS ?= 0
synth_command = \
	SYNTH_TOP=$(1) \
	SYNTH_FILE_LIST=$(2) \
	SYNTH_SDC=$(3) \
	SYNTH_OUT_DIR=$(4) \
	SYNTH_LIBS="$(SLOW_LIB_FILES)" \
	SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
	SYNTH_RESET=$(RESET_PORT) \
	SYNTH_THREADS=$(NPROC) \
	SYNTH_UNITS=$(SYNTH_UNITS) \
	gatesyn --no-guess --allow SV-014 --run-record $(4)/run.json tools/synth.tcl

# Simulators for make test SIM=<name>
# Placeholders are filled in by dv/run_tests.py for every test.
# The design under test starts from a random state in two-state values, as
# it does in Verilator; the testbench stays in four states. Each name is the
# top of a build or the unit that a unit testbench instantiates.
TWO_STATE_MODULES := msk_pmu msk_power_estimator msk_rail_model \
	msk_ramp_limiter msk_capping_loop msk_budget_allocator msk_alloc_scan \
	msk_alloc_share msk_opp_sequencer msk_thermal msk_telemetry msk_regblock
SIM_COMMAND_poppy := poppy sim -f {filelist} +incdir+{incdir} --top {top} \
	--seed {seed} --cache {work} --stop-after-errors 1 \
	--two-state=random:{seed} $(addprefix --two-state-module ,$(TWO_STATE_MODULES)) \
	{plusargs}

# Simulator of the checker run
# The tests of dv/sim_checks.txt run in it with every bound checker's
# assertions on; Poppy stops a test at the first failed assertion.
CHECK_SIM := poppy

# Tool check
# Each flow target calls this with the tools it runs, so that a missing one
# fails the target before any report is read.
require_tools = for tool in $(1); do \
	command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done

# Layout
# The stock OpenROAD-flow-scripts flow runs with laypnr in OpenROAD's place,
# from the netlist of the unit's own synthesis. The synthesis keeps each
# register's polarity and writes its stages for the equivalence check, and a
# negative slack there is left to the layout to judge.
PNR_TOOLS := gatesyn laypnr yosys
unit_synth_command = SYNTH_STAGES=$(4)/stages SYNTH_SLACK_CHECK=0 \
	$(call synth_command,$(1),$(2),$(3),$(4))
layout_command = MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath layout/config.mk) DESIGN_NAME=$(1) DESIGN_NICKNAME=$(2) \
	SYNTH_NETLIST_FILES=$(abspath $(3)) WORK_HOME=$(abspath $(4)) NUM_CORES=$(NPROC) \
	OPENROAD_EXE=$$(command -v laypnr)

# Equivalence of routed units
# The reference is the unit's RTL as the synthesis reads it, and the stages
# of the unit's synthesis guide the proof. Only exit 0 passes.
EQUIV_TOOLS := gatesyn eqcheck
equiv_command = EQCHECK_THREADS=$(NPROC) tools/eqcheck_unit.sh $(1) $(2) $(3) $(4) $(5) $(SLOW_LIB_FILES)

# Gate-level simulation of the small build
# The kit's cell models run without their specify blocks, so the netlist
# starts from unknown values and switches with zero delay.
GATE_TOOLS := gatesyn poppy
GATE_CELL_MODELS = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
	$(PLATFORM_DIR)/verilog/stdcell/empty.v
GATE_SIM_COMMAND := poppy sim -nospecify -f {filelist} -f $(BUILD_DIR)/gate/shadow.f \
	+incdir+{incdir} --top {top} --seed {seed} --cache {work} --stop-after-errors 1 {plusargs}
gate_xcheck_command = poppy sim -nospecify -f $(1) --top $(2) --seed 1 --cache $(3)
