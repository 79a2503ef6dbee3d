# Mudskipper-PMU unit layout on ASAP7

# Unit and netlist
# make pnr sets DESIGN_NAME, DESIGN_NICKNAME and SYNTH_NETLIST_FILES for each
# unit of syn/layout/units.mk.
LAYOUT_HOME := $(abspath $(dir $(DESIGN_CONFIG)))
export PLATFORM = asap7
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(LAYOUT_HOME)/../msk_pmu.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.1

# Pins
# The floorplan stage does not see the placer's layers, so they are passed
# to syn/layout/floorplan.tcl again, which sizes the core for the pins.
export IO_PLACER_H = M4
export IO_PLACER_V = M5
export PIN_LAYERS = $(IO_PLACER_H) $(IO_PLACER_V)

# Timing repair
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 10

# Hooks
# The core is sized for the pins before the floorplan, the reset is timed
# from the repair after placement on, hold is repaired to the end after clock
# tree synthesis, and the figures of the finished unit are written for
# syn/layout/figures.py.
export PRE_FLOORPLAN_TCL = $(LAYOUT_HOME)/floorplan.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(LAYOUT_HOME)/time_reset.tcl
export PRE_CTS_TCL = $(LAYOUT_HOME)/time_reset.tcl
export POST_CTS_TCL = $(LAYOUT_HOME)/repair_hold.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_HOME)/figures.tcl
