# Synthesis and timing of one build

# Fetch a required setting
proc require_env {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "synth: $name is not set"
    exit 2
  }
  return $::env($name)
}

# Read a file list as the simulators do, with paths from the repository root
proc read_file_list {path} {
  set handle [open $path r]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    lappend words {*}$line
  }
  close $handle

  set index 0
  while {$index < [llength $words]} {
    set word [lindex $words $index]
    incr index
    if {$word eq "-f"} {
      read_file_list [lindex $words $index]
      incr index
    } elseif {[regexp {^-G(\w+)=(.*)$} $word -> name value]} {
      dict set ::list_params $name $value
    } elseif {[regexp {^\+incdir\+(.*)$} $word -> dirs]} {
      lappend ::list_dirs {*}[split [string trimright $dirs +] +]
    } elseif {[string match {[-+]*} $word]} {
      puts stderr "synth: $path: option $word is not understood"
      exit 2
    } elseif {[string match rtl/checkers/* $word]} {
      # Leave the bound checkers out, because they only watch the design in
      # simulation and their bound arithmetic need not be synthesizable
      lappend ::list_skipped $word
    } else {
      lappend ::list_sources $word
    }
  }
}

set file_list [require_env SYNTH_FILE_LIST]
set sdc_file [require_env SYNTH_SDC]
set out_dir [require_env SYNTH_OUT_DIR]
set top [require_env SYNTH_TOP]
set libs [require_env SYNTH_LIBS]
set reset_port ""
if {[info exists ::env(SYNTH_RESET)]} {
  set reset_port $::env(SYNTH_RESET)
}
set dont_use {}
if {[info exists ::env(SYNTH_DONT_USE)]} {
  set dont_use $::env(SYNTH_DONT_USE)
}
set threads 1
if {[info exists ::env(SYNTH_THREADS)]} {
  set threads $::env(SYNTH_THREADS)
}
file mkdir $out_dir

# Load the slow corner
puts "synth: libraries: [llength $libs] files"
read_liberty {*}$libs
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}

# Name the sources and the build parameters
set ::list_sources {}
set ::list_skipped {}
set ::list_params [dict create]
set ::list_dirs {}
read_file_list $file_list
puts "synth: $file_list: [llength $::list_sources] sources, [llength $::list_skipped] checkers left out"
set read_options [list -top $top -ignore_assertions]
dict for {name value} $::list_params {
  puts "synth: parameter $name = $value"
  lappend read_options -parameter $name=$value
}
foreach dir [lsort -unique $::list_dirs] {
  lappend read_options -include $dir
}
# Group the cells by module on request, with the logic still optimised across
# borders. Nets that cross a kept border are left unbuffered in the timing
# with ideal clocks, so the timing run stays flat.
set unit_counts 0
if {[info exists ::env(SYNTH_UNITS)] && $::env(SYNTH_UNITS) eq "1"} {
  set unit_counts 1
  set_keep_hierarchy -all -across
}

# Keep each register's polarity and the stage records for the equivalence
# check on request
set synth_options {}
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  set_design_rules -same_polarity
  file mkdir $::env(SYNTH_STAGES)
  lappend synth_options -stages $::env(SYNTH_STAGES)
}

read_rtl {*}$read_options {*}$::list_sources

# Constrain
set_thread_count $threads
if {$reset_port ne ""} {
  set_reset_inputs $reset_port
} else {
  puts "synth: $top has no reset input"
}
read_sdc $sdc_file

# Build
# Synthesis sizes the logic against its estimate of the layout, which counts
# the buffers that layout will add on nets of high fan-out but leaves them out
# of the netlist, so the netlist timed with ideal clocks can come out slower
# than the estimate. Aiming at 93% of the period leaves room for those nets.
# The constraints and every check below still use the full period.
set_layout_estimate -figures {aim 0.93}
puts "synth: synthesizing $top on $threads threads"
synthesize {*}$synth_options
write_netlist -flat $out_dir/$top.v

# Report
report_results > $out_dir/results.txt
report_checks -path_count 20 > $out_dir/paths.txt
# List every endpoint within the watch margin, one line each
set watch_margin 100
if {[info exists ::env(SYNTH_WATCH_MARGIN)] && $::env(SYNTH_WATCH_MARGIN) ne ""} {
  set watch_margin $::env(SYNTH_WATCH_MARGIN)
}
report_checks -path_count 100000 -slack_max $watch_margin -format end > $out_dir/endpoints.txt
report_estimate > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt

# Count the cells of each unit instance of the top
if {$unit_counts} {
  set unit_cells [dict create]
  foreach cell [get_cells *] {
    set name [get_full_name $cell]
    set slash [string first / $name]
    if {$slash < 0} {
      dict incr unit_cells "(top)"
    } else {
      dict incr unit_cells [string range $name 0 [expr {$slash - 1}]]
    }
  }
  set cores 0
  if {[dict exists $::list_params NUM_CORES]} {
    set cores [dict get $::list_params NUM_CORES]
  }
  set handle [open $out_dir/units.txt w]
  puts $handle [format "%-20s %10s %14s" instance cells "cells per core"]
  foreach unit [lsort [dict keys $unit_cells]] {
    set count [dict get $unit_cells $unit]
    set per_core [expr {$cores > 0 ? [format "%.0f" [expr {double($count) / $cores}]] : "-"}]
    set line [format "%-20s %10d %14s" $unit $count $per_core]
    puts $handle $line
    puts "synth: unit $line"
  }
  close $handle
} else {
  puts "synth: cells per unit not counted (make synth SYNTH_UNITS=1 counts them)"
}

# Collect the figures
proc first_match {path pattern} {
  set handle [open $path r]
  set text [read $handle]
  close $handle
  if {[regexp -line $pattern $text -> value]} {
    return $value
  }
  return ""
}
set cells [first_match $out_dir/results.txt {^cells\s+(\d+)}]
set estimate_slack [first_match $out_dir/estimate.txt {^Path .* slack (-?[0-9.]+)}]
set ideal_slack [worst_slack -max]

# Judge the timing
if {$ideal_slack >= 1e29 || $estimate_slack eq ""} {
  puts "synth: $top: $cells cells, no timed path"
  puts "synth: FAILED, nothing was timed"
  exit 1
}
puts [format "synth: %s: %s cells, worst setup slack %.1f ps with layout estimate, %.1f ps with ideal clocks" \
  $top $cells $estimate_slack $ideal_slack]
if {$estimate_slack < 0 || $ideal_slack < 0} {
  # A unit synthesized for layout is judged by the layout's own timing
  if {[info exists ::env(SYNTH_SLACK_CHECK)] && $::env(SYNTH_SLACK_CHECK) eq "0"} {
    puts "synth: negative slack, left to the layout to judge"
    exit 0
  }
  puts "synth: FAILED, negative slack (paths in $out_dir/estimate.txt and paths.txt)"
  exit 1
}
puts "synth: timing met"
