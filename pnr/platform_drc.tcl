proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "platform_drc.tcl: $name is not set"
  }
  return $::env($name)
}

# The routed layout is read again with the platform's own macro views, not the
# routing copies, and every design rule of the technology is checked on it.

# LOAD
read_lef [setting TECH_LEF]
foreach lef [setting SC_LEF] {
  read_lef $lef
}
foreach lef [setting PNR_PLATFORM_LEFS] {
  read_lef $lef
}
read_def [setting RESULTS_DIR]/6_final.def

# CHECK
set report [setting REPORTS_DIR]/6_platform_drc.rpt
file delete -force $report
drt::check_drc -output_file $report

# The report lists every violation. This line marks a check that ran to its end.
puts "PLATFORM_DRC checked $report"
