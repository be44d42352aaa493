# =============================================================================
# final_checks.tcl : corner slacks and routed nets after extraction
# =============================================================================

set report_path $::env(REPORTS_DIR)/6_final_checks.rpt
set report [open $report_path w]

# =============================================================================
# Worst slack by corner
# =============================================================================
proc worst_slack {corner delay {from {}}} {
  set start {}
  if {$from ne ""} {
    set start [list -from $from]
  }
  set worst ""
  foreach path [find_timing_paths {*}$start -path_delay $delay -corner $corner \
                  -group_path_count 1 -sort_by_slack] {
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq ""} {
    return none
  }
  return [format %.2f $worst]
}

foreach corner [sta::corners] {
  set name [$corner name]
  puts $report "corner $name setup [worst_slack $name max] hold [worst_slack $name min]"
}

# Input hold on its own, because inputs launch a tree skew early
foreach corner [sta::corners] {
  set name [$corner name]
  puts $report "inputs corner $name hold [worst_slack $name min [all_inputs -no_clocks]]"
}

# =============================================================================
# Routed nets
# =============================================================================
# A net counts when it joins two or more pins, power and ground aside.
set block [ord::get_db_block]
set joined 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr joined
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts $report "unrouted [$net getName]"
  }
}
puts $report "nets $joined unrouted $unrouted"
close $report
puts "wrote $report_path"
