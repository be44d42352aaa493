# =============================================================================
# bdz.sdc : clock and port constraints, units in picoseconds
# =============================================================================

set clock_period   2222
set input_max       600
set input_min        50
set output_max      600
set output_min       50

create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [remove_from_collection [all_inputs] [get_ports {i_clk i_rst_n}]]

# data ports
set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# reset: a synchronous input, timed like the data ports once the tree exists
set_input_delay  -max $input_max  -clock clk [get_ports i_rst_n]
set_input_delay  -min $input_min  -clock clk [get_ports i_rst_n]
