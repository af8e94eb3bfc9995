# =============================================================================
# signoff.tcl : slack per corner and routing figures of the final layout
# =============================================================================

# Each figure goes on one line of signoff.rpt, read by read_reports.py.
set report [open $::env(REPORTS_DIR)/signoff.rpt w]

foreach corner $::env(CORNERS) {
  puts $report [format "setup %s %.2f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold %s %.2f" $corner [worst_slack -min -corner $corner]]
}

# signal nets with two or more pins and no wire
set unrouted 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "routed_nets $routed"
puts $report "unrouted_nets $unrouted"
close $report
