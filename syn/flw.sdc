# =============================================================================
# flw.sdc : block timing constraints, times in ps
# =============================================================================

set clock_period 2500
set input_max    500
set input_min    50
set output_max   500
set output_min   50

# Clock
create_clock -name clk -period $clock_period [get_ports i_clk]

# Ports of a unit meet registers of the neighbouring units, which sit on the
# same balanced tree. The port delays are therefore taken from the clock at
# one register of the unit rather than at the clock port, so that once the
# clock is propagated both ends of a port path see the tree's insertion
# delay. Before the tree is built this is the ideal clock.
# A module without registers, taken alone, is timed from port to port.
set port_clock [list -clock clk]
set reference [lindex [all_registers -clock_pins] 0]
if {$reference ne ""} {
  lappend port_clock -reference_pin $reference
}

# Input and output delays, every port but the clock
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay  {*}$port_clock -max $input_max  $data_inputs
set_input_delay  {*}$port_clock -min $input_min  $data_inputs
set_output_delay {*}$port_clock -max $output_max [all_outputs]
set_output_delay {*}$port_clock -min $output_min [all_outputs]
