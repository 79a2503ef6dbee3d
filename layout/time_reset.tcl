# Reset timing after placement

# Take back the reset cut of the SDC, since placement has buffered rst_n
set reset_inputs [get_ports -quiet rst_n]
if {[llength $reset_inputs] > 0} {
  unset_path_exceptions -from $reset_inputs
  puts "time_reset: rst_n is timed from here on"
}
