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

# PARASITICS
# The flow falls back to global-route estimates when extraction is off, so the
# extracted SPEF must exist, and every driver with a load must be annotated
# from it. Unloaded macro and adder outputs have no wire and are not counted.
set spef_file $::env(RESULTS_DIR)/6_final.spef
set unannotated 0
if {![file exists $spef_file]} {
  lappend failures "no extracted parasitics, timing would rest on estimates"
  set parasitics "missing"
  set unannotated unknown
} else {
  set parasitics "extracted after routing"
  with_output_to_variable annotation {
    report_parasitic_annotation -report_unannotated
  }
  set listed 0
  foreach line [split $annotation "\n"] {
    set name [string trim $line]
    if {$name eq "" || [string match "Found *" $name]} {
      continue
    }
    incr listed
    set pin [get_pins -quiet $name]
    if {[llength $pin] == 0} {
      set pin [get_ports -quiet $name]
    }
    if {[llength $pin] != 1} {
      lappend failures "unannotated driver not found: $name"
      continue
    }
    set net [get_nets -quiet -of_objects $pin]
    if {[llength $net] == 1 && [llength [get_pins -quiet -of_objects $net]] +
        [llength [get_ports -quiet -of_objects $net]] > 1} {
      incr unannotated
    }
  }
  set found [regexp -all -inline {Found \d+ [a-z ]*drivers} $annotation]
  set total 0
  foreach count $found {
    incr total [lindex $count 1]
  }
  if {[llength $found] == 0 || $total != $listed} {
    lappend failures "parasitic annotation report not understood"
  }
  if {$unannotated > 0} {
    lappend failures "$unannotated loaded drivers without extracted parasitics"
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

# HOLD INPUT
# The downstream hold (the port down_*_hold) reaches the enable of every
# pipeline flop and memory, so its paths are split by endpoint into flops and
# macro pins, and every macro must be among the endpoints. A block without such
# an input skips this section.
set hold_input [dict create]
set hold_port [get_ports -quiet down_*_hold]
set all_macros [list]
foreach instance [$block getInsts] {
  if {[[$instance getMaster] isBlock]} {
    lappend all_macros [$instance getName]
  }
}
if {[llength $hold_port] > 1} {
  lappend failures "more than one port matches down_*_hold"
} elseif {[llength $hold_port] == 1} {
  foreach corner $::env(CORNERS) {
    foreach side {max min} {
      set ends [find_timing_paths -from $hold_port -path_delay $side \
        -corner $corner -group_path_count 1000000 -endpoint_path_count 1]
      set counts [dict create flop 0 macro 0]
      set worst [dict create flop "" macro ""]
      set reached [dict create]
      foreach path_end $ends {
        set instance [sta::sta_to_db_inst [[get_property $path_end endpoint] instance]]
        set kind [expr {[[$instance getMaster] isBlock] ? "macro" : "flop"}]
        set slack [get_property $path_end slack]
        dict incr counts $kind
        if {$kind eq "macro"} {
          dict set reached [$instance getName] 1
        }
        if {[dict get $worst $kind] eq "" || $slack < [dict get $worst $kind]} {
          dict set worst $kind $slack
        }
      }
      foreach kind {flop macro} {
        if {[dict get $counts $kind] == 0} {
          lappend failures "hold input times no $kind endpoint at corner $corner"
          dict set worst $kind unknown
        }
      }
      set missed 0
      foreach macro $all_macros {
        if {![dict exists $reached $macro]} {
          incr missed
        }
      }
      if {$missed > 0} {
        lappend failures "hold input times no pin of $missed macros at corner $corner"
      }
      dict set hold_input $corner $side [list $counts $worst [dict size $reached]]
    }
  }
  report_checks -from $hold_port -path_delay max -group_path_count 3 \
    -format full_clock_expanded > $::env(REPORTS_DIR)/signoff_hold_input.rpt
  report_checks -from $hold_port -path_delay min -group_path_count 3 \
    -format full_clock_expanded >> $::env(REPORTS_DIR)/signoff_hold_input.rpt
}

# PORT DELAYS
# Every port but the clock must have both a minimum and a maximum delay.
with_output_to_variable port_check {
  set ports_delayed [check_setup -verbose -no_input_delay -no_output_delay]
}
set port_file [open $::env(REPORTS_DIR)/signoff_ports.rpt w]
puts -nonewline $port_file $port_check
close $port_file
set undelayed 0
foreach {line count} [regexp -all -inline {There are (\d+) (?:input|output) ports missing} $port_check] {
  incr undelayed $count
}
if {!$ports_delayed && $undelayed == 0} {
  lappend failures "port delay check not understood"
  set undelayed unknown
} elseif {$undelayed > 0} {
  lappend failures "$undelayed ports without a minimum or maximum delay"
}

# INPUT TO OUTPUT
# Every output is driven from a register, so no path may run from an input to
# an output. Unconstrained paths count as well.
set feedthrough [llength [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] \
  -path_delay max -unconstrained -group_path_count 1000 -endpoint_path_count 1]]
if {$feedthrough > 0} {
  lappend failures "$feedthrough outputs reached from an input within a cycle"
}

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
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $::env(REPORTS_DIR)/signoff_limits.rpt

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
proc slack_text {slack} {
  if {$slack eq "unknown"} {
    return $slack
  }
  return [format "%.1f ps" $slack]
}

set channel [open $summary_file w]
puts $channel "routed nets: $routed"
puts $channel "unrouted nets: [llength $unrouted]"
puts $channel "router DRC violations: $drc_count"
puts $channel "parasitics: $parasitics, loaded drivers without them: $unannotated"
foreach corner $::env(CORNERS) {
  lassign [dict get $timing $corner max] slack total
  puts $channel [format "setup at %s: worst %.1f ps, total %.1f ps" $corner $slack $total]
  lassign [dict get $timing $corner min] slack total
  puts $channel [format "hold at %s: worst %.1f ps, total %.1f ps" $corner $slack $total]
}
foreach corner [dict keys $hold_input] {
  foreach side {max min} check {setup hold} {
    lassign [dict get $hold_input $corner $side] counts worst reached
    puts $channel [format "hold input %s at %s: %s to %d flops, %s to %d macro pins of %d of %d macros" \
      $check $corner [slack_text [dict get $worst flop]] [dict get $counts flop] \
      [slack_text [dict get $worst macro]] [dict get $counts macro] $reached [llength $all_macros]]
  }
}
puts $channel "ports without a minimum or maximum delay: $undelayed"
puts $channel "input to output paths: $feedthrough"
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
