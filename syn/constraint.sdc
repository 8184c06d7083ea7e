# One 360 MHz clock shared with the network; ASAP7 units are picoseconds.
set clk_period 2778
set clock_port clk_i

create_clock -name clk -period $clk_period [get_ports $clock_port]
set_clock_uncertainty 50 [get_clocks clk]

# PORTS
# Region lookups pass through a unit in the same cycle, so the input and output budgets
# together leave 40% of the cycle to a port-to-port path.
set input_max [expr {0.30 * $clk_period}]
set input_min 20
set output_max [expr {0.30 * $clk_period}]
set output_min 20

# Port delays count from the clock at one of the unit's own flops, not at clk_i. A unit laid out alone
# has a clock tree of its own, and the neighbouring units in the tile launch and capture at about the
# same insertion delay. Counted from clk_i, every input to a flop would need the whole tree delay in
# hold buffers, which overruns the resizer's buffer limit on the crossbar queue.
set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
set reference {}
if {[llength $reference_pin] > 0} {
  set reference [list -reference_pin $reference_pin]
}

set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]
set_input_delay -clock clk -max $input_max {*}$reference $data_inputs
set_input_delay -clock clk -min $input_min {*}$reference $data_inputs
set_output_delay -clock clk -max $output_max {*}$reference [all_outputs]
set_output_delay -clock clk -min $output_min {*}$reference [all_outputs]

# EXCEPTIONS
# The tile number is a strap held constant while rst_ni is high (interface specification, Ports),
# so no path from it is timed.
set strap_ports [get_ports -quiet tile_id_i*]
if {[llength $strap_ports] > 0} {
  set_false_path -from $strap_ports
}
