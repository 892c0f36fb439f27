source [file join [file dirname [info script]] synth_procs.tcl]

# SETTINGS
set root [setting SYNTH_ROOT]
set top [setting SYNTH_TOP]
set out [setting SYNTH_OUT]
file mkdir $out

set_thread_count [setting SYNTH_THREADS]

# LIBRARIES
# The cell libraries go first, because the first file sets the time unit.
foreach lib [setting SYNTH_CELL_LIBS] {
  read_liberty -dont_use [setting SYNTH_DONT_USE] $lib
}
foreach lib [setting SYNTH_MACRO_LIBS] {
  read_liberty $lib
}
read_lef [setting SYNTH_LEFS]

# DESIGN
# Every module keeps its cells under its own path, so that the summary can
# count cells per unit. Logic is still optimized across module borders.
set_keep_hierarchy -all -across
read_rtl -top $top -ignore_assertions [list_files [setting SYNTH_FILE_LIST] $root]
set_reset_inputs [setting SYNTH_RESET]
set_design_rules -same_polarity

# Keep the buffer trees that synthesis builds, and build them for wide register
# and macro fan-outs too, so that the timing of the netlist as written is not
# that of unbuffered nets. The router takes them out and builds its own.
set_layout_estimate -figures {hand_over 0 pin_trees 4}
read_sdc [setting SYNTH_SDC]
read_sdc [setting SYNTH_MARGIN_SDC]

synthesize

# The margin counts for the build only, so the reports time the full period
set_clock_uncertainty -setup 0 [all_clocks]

# NETLIST
write_netlist -flat -paths $out/$top.v

# REPORTS
report_results > $out/results.rpt
report_design_area > $out/area.rpt
report_cell_usage -flat >> $out/area.rpt
report_cell_usage > $out/modules.rpt
report_memories > $out/memories.rpt
report_estimate > $out/estimate.rpt

# Endpoints: register data pins, macro inputs and output ports
set endpoints [concat [all_registers -data_pins] [all_outputs]]
set macros [get_cells -filter "is_macro == true" *]
foreach cell $macros {
  foreach pin [get_pins -of_objects $cell -filter "direction == input && is_clock == false"] {
    lappend endpoints $pin
  }
}

# Bits and copies of one register, macro pin or port form one group
proc endpoint_group {name} {
  regsub {\$[^/]*} $name "" name
  regsub -all {\[[0-9]+\]} $name "" name
  return $name
}

# Writes the path to one endpoint and returns its start, slack and logic levels
proc path_line {pin file} {
  report_checks -to $pin > $file.path
  set channel [open $file.path r]
  set text [read $channel]
  close $channel
  set channel [open $file a]
  puts -nonewline $channel $text
  close $channel
  file delete $file.path
  regexp {Startpoint ([^,[:space:]]+)} $text -> start
  set levels [regexp -all -line {^.* -> \S+ \(} $text]
  if {[string match "*/CLK" $start] || [string match "*/clk" $start] || [string match "*/rclk" $start]} {
    incr levels -1
  }
  return [format "%10.1f %4d  %s -> %s" [get_property $pin slack_max] $levels $start [get_full_name $pin]]
}

set worst [dict create]
foreach pin $endpoints {
  set slack [get_property $pin slack_max]
  set group [endpoint_group [get_full_name $pin]]
  if {![dict exists $worst $group] || $slack < [lindex [dict get $worst $group] 0]} {
    dict set worst $group [list $slack $pin]
  }
}
set ranked [lsort -real -index 0 [dict values $worst]]

# Ten worst paths to distinct endpoint groups
set table {}
close [open $out/worst_paths.rpt w]
foreach entry [lrange $ranked 0 9] {
  lappend table [path_line [lindex $entry 1] $out/worst_paths.rpt]
}

# Unit of a cell or pin name, by its longest unit prefix, or "top"
proc unit_of {name} {
  set owner top
  set length 0
  foreach unit [setting SYNTH_UNITS] {
    if {[string match "$unit*" $name] && [string length $unit] > $length} {
      set owner $unit
      set length [string length $unit]
    }
  }
  return $owner
}

# Worst path to each unit
set unit_worst [dict create]
foreach entry $ranked {
  set owner [unit_of [get_full_name [lindex $entry 1]]]
  if {![dict exists $unit_worst $owner]} {
    dict set unit_worst $owner [lindex $entry 1]
  }
}

# Cells, registers, macros and area per unit
set unit_names [concat [setting SYNTH_UNITS] top]
foreach unit $unit_names {
  dict set unit_cells $unit 0
  dict set unit_registers $unit 0
  dict set unit_macros $unit 0
  dict set unit_area $unit 0.0
}
foreach cell [get_cells *] {
  set unit [unit_of [get_full_name $cell]]
  dict incr unit_cells $unit
  dict set unit_area $unit [expr {[dict get $unit_area $unit] + [get_property $cell area]}]
}
foreach cell [all_registers -cells] {
  dict incr unit_registers [unit_of [get_full_name $cell]]
}
foreach cell $macros {
  dict incr unit_macros [unit_of [get_full_name $cell]]
}

set unit_table {}
close [open $out/unit_paths.rpt w]
foreach unit $unit_names {
  set counts [format "%8d %8d %4d %10.1f" [dict get $unit_cells $unit] [dict get $unit_registers $unit] \
    [dict get $unit_macros $unit] [dict get $unit_area $unit]]
  if {[dict exists $unit_worst $unit]} {
    lappend unit_table "[format %-22s $unit] $counts [path_line [dict get $unit_worst $unit] $out/unit_paths.rpt]"
  } else {
    lappend unit_table "[format %-22s $unit] $counts       no endpoint"
  }
}

# SUMMARY
set slack [worst_slack -max]
set channel [open $out/summary.rpt w]
puts $channel "macros [llength $macros]"
close $channel
report_results >> $out/summary.rpt
set channel [open $out/summary.rpt a]
puts $channel "\nworst paths to distinct endpoints (slack ps, logic levels, start -> end)"
puts $channel [join $table "\n"]
puts $channel "\nper unit: cells, registers, macros, area (um2), worst slack (ps), logic levels, start -> end"
puts $channel [join $unit_table "\n"]
close $channel

if {$slack < 0} {
  puts "synth.tcl: the clock is missed, worst setup slack $slack"
  exit 1
}
