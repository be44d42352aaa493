# =============================================================================
# macros_chan.tcl : register-file macros of the channel scheduler
# =============================================================================
# The five write-buffer columns stand in one row along the bottom edge, each
# turned so that its pin edge faces into the core and a 17 um channel. Left to
# the placer, one macro faced the die edge and its wires jammed round it. The
# placer skips macros placed here, so MACRO_PLACE_HALO gives these no halo and
# the channels are kept by their spacing alone.
set macro_x     {20.304 45.792 72.144 97.632 123.984}
set macro_y     9.456

foreach column {0 1 2 3 4} x $macro_x {
  place_macro -macro_name "u_wdata.u_buffer.g_macro.g_bank\\\[0\\\].g_col\\\[$column\\\].g_128x64.u_macro" \
    -location [list $x $macro_y] -orientation MY
}
