# Mudskipper-PMU timing constraints

# Clock
# ASAP7 libraries count time in picoseconds.
set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]

# Clock uncertainty
# Hold compares two edges of the same cycle, so it carries no jitter and
# keeps only a margin for skew between clock trees.
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port groups
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]
set reset_inputs [get_ports -quiet rst_n]

# Input budget
# Every input is launched by a flop in a neighbouring block, whose clock-to-q
# and wiring may take 30 % of the cycle. The minimum is a fast flop on a short
# wire behind a clock tree like this block's own, whose insertion delay at the
# fast corner is about 45 ps. ext_hot_async feeds the first synchronizer flop
# directly and meets the same budget without an exception.
set_input_delay -clock clk -max 660 $data_inputs
set_input_delay -clock clk -min 60 $data_inputs

# Output budget
# Every output is captured by a flop in a neighbouring block, which keeps 30 %
# of the cycle for its wiring and setup. The negative minimum is the hold time
# of that flop with no wire delay in front of it.
set_output_delay -clock clk -max 660 $data_outputs
set_output_delay -clock clk -min -20 $data_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# Reset before placement
# rst_n is synchronous and reaches every control register through one net,
# which stays unbuffered until placement repairs it. Its paths are cut here so
# that synthesis and the floorplan time data pins only, and the layout takes
# the cut back once the reset tree is built (layout/time_reset.tcl).
if {[llength $reset_inputs] > 0} {
  set_false_path -from $reset_inputs
}
