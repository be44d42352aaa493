# =============================================================================
# synth.tcl : gatesyn script for the full design and layout blocks
# =============================================================================

# =============================================================================
# Arguments
# =============================================================================
array set opt {
  threads  1
  effort   medium
  params   {}
  defines  {}
  dont_use {}
  reset    {}
  paths    10
  stages   {}
  keep     {}
}
foreach word $argv {
  set cut [string first = $word]
  if {$cut < 1} {
    error "synth.tcl: '$word' is not key=value"
  }
  set opt([string range $word 0 [expr {$cut - 1}]]) [string range $word [expr {$cut + 1}] end]
}
foreach key {top list sdc out libs} {
  if {![info exists opt($key)]} {
    error "synth.tcl: $key= is missing"
  }
}
file mkdir $opt(out)

# File list entries are files and +define+ words, relative to the working folder
proc read_file_list {path} {
  set files {}
  set defines {}
  set handle [open $path]
  foreach line [split [read $handle] \n] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      if {[regexp {^\+define\+(.+)$} $word -> names]} {
        foreach name [split [string trimright $names +] +] {
          lappend defines $name
        }
      } else {
        lappend files $word
      }
    }
  }
  close $handle
  return [list $files $defines]
}

# =============================================================================
# Libraries and rules
# =============================================================================
foreach lib $opt(libs) {
  read_liberty $lib
}
if {[llength $opt(dont_use)] > 0} {
  set_dont_use $opt(dont_use)
}
set_thread_count $opt(threads)
set_design_rules -same_polarity -no_loops
if {$opt(reset) ne ""} {
  set_reset_inputs $opt(reset)
}

# =============================================================================
# Design
# =============================================================================
lassign [read_file_list $opt(list)] files list_defines
set read_args [list -top $opt(top)]
foreach name [concat $list_defines $opt(defines)] {
  lappend read_args -define $name
}
foreach assignment $opt(params) {
  lappend read_args -parameter $assignment
}
read_rtl {*}$read_args $files
if {[llength $opt(keep)] > 0} {
  set_keep_hierarchy -ports $opt(keep)
}
link_design $opt(top)
read_sdc $opt(sdc)

# Inner stages guide the equivalence check and leave the netlist unchanged
set build_args [list -effort $opt(effort)]
if {$opt(stages) ne ""} {
  lappend build_args -stages $opt(stages)
}
synthesize {*}$build_args
write_netlist $opt(out)/$opt(top).v

# =============================================================================
# Reports
# =============================================================================
proc section {name} {
  puts "@@@@ section $name"
}

section results
report_results

section cells
report_cell_usage -flat

section memories
report_memories

section worst
report_worst_slack -as_given
report_tns -as_given

# Endpoints are grouped by unit, the instance path of u_ names below the top,
# two levels deep and three inside a slice.
proc unit_of {name} {
  set levels {}
  foreach part [split $name .] {
    if {[string match u_* $part]} {
      lappend levels [regsub {\[.*$} $part {}]
    }
  }
  set depth [expr {[lindex $levels 0] eq "u_slice" ? 3 : 2}]
  set levels [lrange $levels 0 [expr {$depth - 1}]]
  if {[llength $levels] == 0} {
    return top
  }
  return [join $levels .]
}

array set unit_pins {}
foreach pin [all_registers -edge_triggered -data_pins] {
  set cell [get_full_name [get_cells -of_objects $pin]]
  lappend unit_pins([unit_of $cell]) $pin
}
foreach macro [get_cells -hierarchical -filter "is_memory == true" -quiet] {
  foreach pin [get_pins -of_objects $macro -filter "direction == input" -quiet] {
    lappend unit_pins([unit_of [get_full_name $macro]]) $pin
  }
}
set unit_pins(ports) [all_outputs]

foreach unit [lsort [array names unit_pins]] {
  section "unit $unit [llength $unit_pins($unit)]"
  report_checks -as_given -format end -path_count $opt(paths) -to $unit_pins($unit)
}

foreach unit [lsort [array names unit_pins]] {
  section "path $unit"
  report_checks -as_given -path_count 1 -to $unit_pins($unit)
}

section end
