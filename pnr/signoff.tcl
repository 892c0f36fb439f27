proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "signoff.tcl: $name is not set"
  }
  return $::env($name)
}

set results [setting RESULTS_DIR]
set corners [setting CORNERS]

# LOAD
define_corners {*}$corners
foreach corner $corners {
  foreach lib [setting ${corner}_LIB_FILES] {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
source [setting PLATFORM_DIR]/setRC.tcl
read_spef $results/6_final.spef

# CELLS
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isCore] && ![$master isFiller] && ![string match "TAPCELL*" [$master getName]]} {
    incr cells
  }
}

# NETS
# A net of one pin has nothing to route.
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
set wiring_faults [check_wiring]

# REPORT
puts "SIGNOFF cells $cells"
puts "SIGNOFF macros $macros"
puts "SIGNOFF signal_nets $signal_nets"
puts "SIGNOFF routed_nets $routed_nets"
puts "SIGNOFF wiring_faults $wiring_faults"
foreach corner $corners {
  puts [format "SIGNOFF setup_slack %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts [format "SIGNOFF hold_slack %s %.1f" $corner [worst_slack -min -corner $corner]]
}
foreach corner $corners {
  puts "SIGNOFF path setup $corner"
  report_checks -path_delay max -corner $corner -format full -digits 1
  puts "SIGNOFF path hold $corner"
  report_checks -path_delay min -corner $corner -format full -digits 1
}
