# =============================================================================
# bdz.sdc : clock and port constraints, units in picoseconds
# =============================================================================

set clock_period   2222
set clock_latency   300
set setup_margin     50
set hold_margin      10
set input_max       600
set input_min        50
set output_max      600
set output_min       50

# Hold compares launch and capture on one edge, so jitter cancels and only a
# skew allowance is kept beyond the propagated tree.
create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty -setup $setup_margin [get_clocks clk]
set_clock_uncertainty -hold  $hold_margin  [get_clocks clk]

# =============================================================================
# Port clock
# =============================================================================
# The neighbouring blocks' registers sit on a clock tree like this block's own,
# so the ports are timed from a virtual clock with the slow corner's insertion
# delay as source latency. The ideal clock carries the same estimate until the
# tree is built, which keeps input hold from being judged against a launch at
# zero latency. One latency serves both corners, so at the fast corner outputs
# are held against a capture later than a neighbour's tree would give.
create_clock -name io_clk -period $clock_period
set_clock_latency -source $clock_latency [get_clocks io_clk]
set_clock_latency $clock_latency [get_clocks clk]
set_clock_uncertainty -setup $setup_margin [get_clocks io_clk]
set_clock_uncertainty -hold  $hold_margin  [get_clocks io_clk]

# =============================================================================
# Ports
# =============================================================================
# data ports and the synchronous reset
set_input_delay  -max $input_max  -clock io_clk [all_inputs -no_clocks]
set_input_delay  -min $input_min  -clock io_clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock io_clk [all_outputs]
set_output_delay -min $output_min -clock io_clk [all_outputs]
