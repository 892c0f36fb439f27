# CLOCK
create_clock -name clk -period 1667 [get_ports clk]

# PORT DELAYS
# Every port of the top and of a unit laid out alone meets a register on clk
# in the neighbouring block, which takes a fifth of the period on its side.
# For hold, an input changes no sooner than the neighbour's fastest
# clock-to-output, and an output must stay for the neighbour's hold time.
set port_max_delay 333
set input_min_delay 40
set output_hold_time 30

# The neighbour's registers sit on the same clock tree as the unit's own, so
# the delays count from the clock's arrival at one register of the unit, the
# first clock pin in name order. Against the ideal clock, the whole insertion
# delay of the unit's tree would count against input hold and output setup,
# and for input setup and output hold. Before the tree is built the clock is
# ideal at that pin as well. RAM macros count as registers here, and a unit
# with neither keeps the ideal clock.
set register_clock_pins {}
foreach pin [all_registers -clock_pins] {
  lappend register_clock_pins [get_full_name $pin]
}
set reference {}
if {[llength $register_clock_pins] > 0} {
  set reference [list -reference_pin [get_pins [lindex [lsort $register_clock_pins] 0]]]
}

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $port_max_delay -clock clk {*}$reference $data_inputs
set_input_delay -min $input_min_delay -clock clk {*}$reference $data_inputs
set_output_delay -max $port_max_delay -clock clk {*}$reference [all_outputs]
set_output_delay -min [expr {-$output_hold_time}] -clock clk {*}$reference [all_outputs]

# RESET BEFORE PLACEMENT
# The reset input drives every register of a unit through one unbuffered net
# until placement builds its buffer tree, so its paths are not timed through
# floorplan and global placement. pnr/time_resets.tcl takes this exception
# back before the clock tree, and every later step and report times rst_n with
# the delays above.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
