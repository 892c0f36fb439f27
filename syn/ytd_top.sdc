# CLOCK
create_clock -name clk -period 1667 [get_ports clk]

# PORT DELAYS
# Every port meets a register of the neighbouring block on clk. The neighbour
# takes a fifth of the period on its side of each port. For hold, an input
# changes no sooner than the neighbour's fastest clock-to-output, and an output
# must stay for the neighbour's hold time.
set port_max_delay 333
set input_min_delay 40
set output_hold_time 30

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -max $port_max_delay -clock clk $data_inputs
set_input_delay -min $input_min_delay -clock clk $data_inputs
set_output_delay -max $port_max_delay -clock clk [all_outputs]
set_output_delay -min [expr {-$output_hold_time}] -clock clk [all_outputs]
