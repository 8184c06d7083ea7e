# One 360 MHz clock shared with the network; ASAP7 units are picoseconds.
set clock_period 2778
set clock_port clk_i

create_clock -name clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 50 [get_clocks clk]

# PORTS
# Region lookups pass through a unit in the same cycle, so the input and output budgets
# together leave 40% of the cycle to a port-to-port path.
set input_max [expr {0.30 * $clock_period}]
set input_min 20
set output_max [expr {0.30 * $clock_period}]
set output_min 20

set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# EXCEPTIONS
# The tile number is a strap held constant while rst_ni is high (interface specification, Ports),
# so no path from it is timed.
set strap_ports [get_ports -quiet tile_id_i*]
if {[llength $strap_ports] > 0} {
  set_false_path -from $strap_ports
}
