# =============================================================================
# bdz.sdc : clock and port constraints, units in picoseconds
# =============================================================================

set clock_period   2222
set latency         300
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
set_clock_latency $latency [get_clocks clk]

# =============================================================================
# Ports
# =============================================================================
# The neighbouring blocks' registers sit on a clock tree like this block's
# own, so each port is timed against the clock at one of this block's own
# registers, at each corner, give or take the skew that the tree is built to.
# Before the tree the pin carries the ideal latency above. For setup the
# clock's uncertainty covers that skew. For hold, inputs launch up to that
# skew early and outputs are captured up to that skew late.
set port_skew 50
set reference {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match */CLK [get_full_name $pin]]} {
    set reference $pin
    break
  }
}

# data ports and the synchronous reset
set_input_delay  -max $input_max -clock clk \
    -reference_pin $reference [all_inputs -no_clocks]
set_input_delay  -min [expr {$input_min - $port_skew}] -clock clk \
    -reference_pin $reference [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk \
    -reference_pin $reference [all_outputs]
set_output_delay -min [expr {$output_min - $port_skew}] -clock clk \
    -reference_pin $reference [all_outputs]

# Every port meets a kit buffer: inputs are driven by one, and each output
# drives the input of one (0.51 fF) and the wire to it.
set_driving_cell -lib_cell $port_cell -pin $port_pin [all_inputs]
set_load $port_load [all_outputs]
