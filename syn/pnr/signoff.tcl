set summary_file $::env(REPORTS_DIR)/signoff.txt
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set failures [list]

# ROUTING
set routed 0
set unrouted [list]
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  } else {
    incr routed
  }
}
if {[llength $unrouted] > 0} {
  lappend failures "[llength $unrouted] nets without wires, first [lindex $unrouted 0]"
}

# ROUTER DRC
# The router rewrites this report after its last pass, so it holds what is left.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set drc_count 0
if {![file exists $drc_file]} {
  lappend failures "router DRC report missing"
  set drc_count unknown
} else {
  set channel [open $drc_file]
  foreach line [split [read $channel] "\n"] {
    if {[string match "violation type:*" [string trim $line]]} {
      incr drc_count
    }
  }
  close $channel
  if {$drc_count > 0} {
    lappend failures "$drc_count router DRC violations"
  }
}

# TIMING
set timing [dict create]
foreach corner $::env(CORNERS) {
  foreach side {max min} {
    set slack [worst_slack -$side -corner $corner]
    set total [total_negative_slack -$side -corner $corner]
    dict set timing $corner $side [list $slack $total]
    if {$slack < 0} {
      set check [expr {$side eq "max" ? "setup" : "hold"}]
      lappend failures "$check slack [format %.1f $slack] ps at corner $corner"
    }
  }
}
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded \
  > $::env(REPORTS_DIR)/signoff_setup.rpt
report_checks -path_delay min -group_path_count 5 -format full_clock_expanded \
  > $::env(REPORTS_DIR)/signoff_hold.rpt

# ELECTRICAL LIMITS
set limit_violations [dict create]
dict set limit_violations slew [sta::max_slew_violation_count]
dict set limit_violations capacitance [sta::max_capacitance_violation_count]
dict set limit_violations fanout [sta::max_fanout_violation_count]
dict for {kind count} $limit_violations {
  if {$count > 0} {
    lappend failures "$count max $kind violations"
  }
}

# SIZE
set cells 0
set physical 0
set macros 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] eq "CORE"} {
    incr cells
  } else {
    incr physical
  }
}
set die [$block getDieArea]
set die_width [expr {double([$die dx]) / $units}]
set die_height [expr {double([$die dy]) / $units}]

# SUMMARY
set channel [open $summary_file w]
puts $channel "routed nets: $routed"
puts $channel "unrouted nets: [llength $unrouted]"
puts $channel "router DRC violations: $drc_count"
foreach corner $::env(CORNERS) {
  lassign [dict get $timing $corner max] slack total
  puts $channel [format "setup at %s: worst %.1f ps, total %.1f ps" $corner $slack $total]
  lassign [dict get $timing $corner min] slack total
  puts $channel [format "hold at %s: worst %.1f ps, total %.1f ps" $corner $slack $total]
}
dict for {kind count} $limit_violations {
  puts $channel "max $kind violations: $count"
}
puts $channel "standard cells: $cells"
puts $channel "macros: $macros"
puts $channel "physical cells (taps, fill, decaps): $physical"
puts $channel [format "die: %.2f um x %.2f um" $die_width $die_height]
foreach failure $failures {
  puts $channel "FAIL: $failure"
}
close $channel

if {[llength $failures] > 0} {
  error "sign-off checks failed, see $summary_file"
}
