# =============================================================================
# macros_slice.tcl : RAM macros of one slice, in both forms
# =============================================================================
# Every macro stands upright in one of three rows, turned so that its pin edge
# faces a 17 um channel on its right, as in the channel scheduler. Left to the
# placer, two tracker macros were stacked 0.3 um apart with the pins of one
# under the body of the other, and the router left shorts at those pins. The
# placer skips macros placed here, so MACRO_PLACE_HALO gives these no halo and
# the channels are kept by their spacing alone.
set pitch    25.488
set first_x  20.304

# Place a list of macros left to right from column 'start' of a row
proc place_row {names start y} {
  global pitch first_x
  set column $start
  foreach name $names {
    place_macro -macro_name $name -location [list [expr {$first_x + $column * $pitch}] $y] \
      -orientation MY
    incr column
  }
}

proc ram_name {path col size} {
  return "$path.g_macro.g_bank\\\[0\\\].g_col\\\[$col\\\].g_$size.u_macro"
}

# =============================================================================
# Bottom row: tag update buffer and allocation filter
# =============================================================================
set bottom {}
foreach way {0 1 2 3} {
  foreach col {0 1 2} {
    lappend bottom [ram_name "u_ctrl.u_pipe.u_ubuf.g_way\\\[$way\\\].u_ram" $col 256x34]
  }
}

# The filter table is one 256x34 macro at 256 sets. In the DRAM-tag form its
# 4096 entries take two 2048x39 banks, which are wider and get a wider pitch,
# and only that form's config reads their view.
if {[[ord::get_db] findMaster fakeram7_2048x39] == "NULL"} {
  lappend bottom [ram_name u_ctrl.u_filter.u_table 0 256x34]
  place_row $bottom 0 9.456
} else {
  place_row $bottom 0 9.456
  foreach bank {0 1} {
    set name "u_ctrl.u_filter.u_table.g_macro.g_bank\\\[$bank\\\].g_col\\\[0\\\].g_2048x39.u_macro"
    set x [expr {$first_x + 12 * $pitch + $bank * 38.0}]
    place_macro -macro_name $name -location [list $x 9.456] -orientation MY
  }
}

# =============================================================================
# Top row: write buffer and tracker store, tops 9.5 um below the die edge
# =============================================================================
set top_edge [expr {[ord::dbu_to_microns [[[ord::get_db_block] getDieArea] yMax]] - 9.456}]
set top {}
foreach col {0 1 2 3 4 5 6 7 8} {
  lappend top [ram_name u_data.u_datapath.u_wbuf $col 64x64]
}
place_row $top 0 [expr {$top_edge - 28.0}]
set tracker {}
foreach col {0 1 2} {
  lappend tracker [ram_name u_ctrl.u_tracker.u_wait.u_store $col 128x64]
}
place_row $tracker 9 [expr {$top_edge - 33.6}]

# =============================================================================
# Second row from the top: fill buffers and eviction buffer
# =============================================================================
set second {}
foreach buffer {0 1} {
  foreach col {0 1 2 3} {
    lappend second [ram_name "u_data.u_datapath.g_fbuf\\\[$buffer\\\].u_fbuf" $col 64x64]
  }
}
foreach col {0 1 2 3} {
  lappend second [ram_name u_data.u_evict.u_buf $col 64x64]
}
place_row $second 0 [expr {$top_edge - 33.6 - 20.0 - 28.0}]
