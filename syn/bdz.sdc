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

# data ports and the synchronous reset
set_input_delay  -max $input_max  -clock clk [all_inputs -no_clocks]
set_input_delay  -min $input_min  -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
