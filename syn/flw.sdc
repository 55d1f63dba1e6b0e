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

# Input and output delays, every port but the clock
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
