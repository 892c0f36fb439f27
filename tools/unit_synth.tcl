proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "unit_synth.tcl: $name is not set"
  }
  return $::env($name)
}

proc list_files {list_file root} {
  set files {}
  set channel [open $list_file r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    lappend files [file join $root $line]
  }
  close $channel
  return $files
}

# SETTINGS
set root [setting SYNTH_ROOT]
set top [setting UNIT_TOP]
set out [setting UNIT_OUT]
file mkdir $out
set_thread_count [setting SYNTH_THREADS]

# LIBRARIES
foreach lib [setting SYNTH_CELL_LIBS] {
  read_liberty -dont_use [setting SYNTH_DONT_USE] $lib
}
foreach lib [setting SYNTH_MACRO_LIBS] {
  read_liberty $lib
}
read_lef [setting SYNTH_LEFS]

# DESIGN
set parameters {}
if {[info exists ::env(UNIT_PARAMETERS)]} {
  foreach assignment $::env(UNIT_PARAMETERS) {
    lappend parameters -parameter $assignment
  }
}
read_rtl -top $top -ignore_assertions {*}$parameters [list_files [setting SYNTH_FILE_LIST] $root]
if {[info exists ::env(UNIT_RESET)] && $::env(UNIT_RESET) ne ""} {
  set_reset_inputs $::env(UNIT_RESET)
}
set_design_rules -same_polarity
read_sdc [setting UNIT_SDC]

# The stages are the equivalence checker's hints for the routed netlist.
synthesize -stages $out/stages

# NETLIST AND REPORTS
write_netlist $out/$top.v
report_results > $out/results.rpt
report_design_area > $out/area.rpt
