# =============================================================================
# bdz.sdc : clock and port constraints, units in picoseconds
# =============================================================================

set clock_period   2222
set latency_slow    300
set latency_fast    110
set setup_margin     50
set hold_margin      10
set input_max       600
set input_min        50
set output_max      600
set output_min       50
set port_cell      BUFx2_ASAP7_75t_R
set port_pin       Y
set port_load      1.0

# Hold compares launch and capture on one edge, so jitter cancels and only a
# skew allowance is kept beyond the propagated tree.
create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty -setup $setup_margin [get_clocks clk]
set_clock_uncertainty -hold  $hold_margin  [get_clocks clk]

# The ideal clock carries the slow corner's insertion delay until the tree is
# built.
set_clock_latency $latency_slow [get_clocks clk]

# =============================================================================
# Port clocks
# =============================================================================
# The neighbouring blocks' registers sit on a clock tree like this block's
# own, so the ports are timed from virtual clocks whose source latency is that
# tree's insertion delay. Inputs launch late at the slow corner's delay for
# setup and early at the fast corner's for hold. The fast figure is the
# shortest branch of the channel block's own tree at BC after clock tree
# synthesis (110.6 ps). One SDC serves both corners, so input hold at WC is
# also judged against the early launch, which is pessimistic there.
#
# Outputs get a clock of their own at the slow corner's delay, because the
# timer takes a virtual clock's early latency also for the setup capture of
# outputs. At the fast corner outputs are therefore held against a capture
# later than a neighbour's tree would give.
create_clock -name in_clk -period $clock_period
set_clock_latency -source        $latency_slow [get_clocks in_clk]
set_clock_latency -source -early $latency_fast [get_clocks in_clk]

create_clock -name out_clk -period $clock_period
set_clock_latency -source $latency_slow [get_clocks out_clk]

foreach port_clock {in_clk out_clk} {
  set_clock_uncertainty -setup $setup_margin [get_clocks $port_clock]
  set_clock_uncertainty -hold  $hold_margin  [get_clocks $port_clock]
}

# =============================================================================
# Ports
# =============================================================================
# data ports and the synchronous reset
set_input_delay  -max $input_max  -clock in_clk  [all_inputs -no_clocks]
set_input_delay  -min $input_min  -clock in_clk  [all_inputs -no_clocks]
set_output_delay -max $output_max -clock out_clk [all_outputs]
set_output_delay -min $output_min -clock out_clk [all_outputs]

# Every port meets a kit buffer: inputs are driven by one, and each output
# drives the input of one (0.51 fF) and the wire to it.
set_driving_cell -lib_cell $port_cell -pin $port_pin [all_inputs]
set_load $port_load [all_outputs]
