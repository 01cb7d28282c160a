set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)

# Sources of a file list whose paths count from its own folder, as with -F
proc list_sources {list_file} {
  set folder [file dirname $list_file]
  set channel [open $list_file]
  set words [regsub -all -line {//.*$|#.*$} [read $channel] {}]
  close $channel
  set sources [list]
  set nested 0
  foreach word $words {
    if {$word eq "-F"} {
      set nested 1
    } elseif {$nested} {
      lappend sources {*}[list_sources [file join $folder $word]]
      set nested 0
    } elseif {[string index $word 0] eq "-"} {
      error "$list_file: option $word is not taken here"
    } else {
      lappend sources [file join $folder $word]
    }
  }
  return $sources
}

# LIBRARIES
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $::env(SYNTH_DONT_USE)

# DESIGN
set rtl_options [list -top $top]
foreach param $::env(SYNTH_PARAMS) {
  lappend rtl_options -parameter $param
}
read_rtl {*}$rtl_options {*}[list_sources $::env(SYNTH_FILES)]

# Keep registers in their own polarity so that equivalence checks can pair them.
set_design_rules -same_polarity
set_reset_inputs rst_n
set_thread_count $::env(SYNTH_THREADS)

link_design $top
read_sdc $::env(SYNTH_SDC)

# Build buffer trees for wide nets here, so that the netlist is timed with the
# hold and write fan-out already buffered. Goal speed keeps fast adders on the
# loop instead of trading the spare time for area.
set_layout_estimate -figures {pin_trees 16}
synthesize -goal speed

# RESULTS
write_netlist $out/$top.v
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -as_given -path_count 20 > $out/timing.rpt
report_checks -as_given -path_count 1000000 -format end > $out/endpoints.rpt
report_tns -as_given > $out/tns.rpt
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_memories > $out/memories.rpt

# SUMMARY
set cells 0
set macros [dict create]
set channel [open $out/cells.rpt]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^\s*(\d+)\s+\S+\s+cells$} $line -> count]} {
    set cells $count
  } elseif {[regexp {^\s*(\d+)\s+\S+\s+(fake\S+)$} $line -> count name]} {
    dict incr macros $name $count
  }
}
close $channel
set macro_total 0
dict for {name count} $macros {
  incr macro_total $count
}

# With goal speed the estimate is timed at the period it reached, not at the
# SDC period, so the run is decided by the netlist timed at the SDC period.
set estimate ""
set channel [open $out/estimate.rpt]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^Path from .*, slack (-?[0-9.]+)$} $line -> slack]} {
    if {$estimate eq "" || $slack < $estimate} {
      set estimate $slack
    }
  }
}
close $channel
set netlist_slack [format %.1f [worst_slack -max -as_given]]

# Worst endpoint slack of each unit instance
set unit_slack [dict create]
set channel [open $out/endpoints.rpt]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^Endpoint ([^ .]+)[. ].*, slack (-?[0-9.]+)} $line -> unit slack]} {
    if {![dict exists $unit_slack $unit] || $slack < [dict get $unit_slack $unit]} {
      dict set unit_slack $unit $slack
    }
  }
}
close $channel

set channel [open $out/summary.txt w]
puts $channel "setup slack by the layout estimate at the period reached: $estimate ps"
puts $channel "setup slack of the netlist at 3000 ps: $netlist_slack ps"
puts $channel "cells: $cells"
puts $channel "macros: $macro_total"
dict for {name count} $macros {
  puts $channel "  $name: $count"
}
puts $channel "worst endpoint slack by unit:"
foreach unit [lsort [dict keys $unit_slack]] {
  puts $channel "  $unit: [format %.1f [dict get $unit_slack $unit]] ps"
}
close $channel

if {$cells == 0 || $estimate eq ""} {
  puts "ERROR: cell count or estimated slack missing from the reports"
  exit 1
}
if {$netlist_slack < 0} {
  puts "ERROR: setup slack $netlist_slack ps on the synthesized netlist"
  exit 1
}
