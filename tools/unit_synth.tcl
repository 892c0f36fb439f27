source [file join [file dirname [info script]] synth_procs.tcl]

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

# Buffer trees as in the full run, so that a unit's slack is read on the same
# netlist model. The router takes them out and builds its own.
set_layout_estimate -figures {hand_over 0 pin_trees 4}
read_sdc [setting UNIT_SDC]

# The layout SDC leaves rst_n untimed until placement has buffered it.
# Synthesis builds its own buffer trees, so it times rst_n from the start.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  unset_path_exceptions -from $reset_ports
}

# The stages are the equivalence checker's hints for the routed netlist.
synthesize -stages $out/stages

# NETLIST AND REPORTS
write_netlist $out/$top.v
report_results > $out/results.rpt
report_design_area > $out/area.rpt
report_checks -path_count 1 > $out/worst_path.rpt
if {[llength $reset_ports] > 0} {
  report_checks -path_count 1 -from $reset_ports > $out/reset_path.rpt
}
