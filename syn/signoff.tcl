# =============================================================================
# signoff.tcl : slack per corner and routing figures of the final layout
# =============================================================================

# Each figure goes on one line of signoff.rpt, read by read_reports.py.
set report [open $::env(REPORTS_DIR)/signoff.rpt w]

# launch latency of the inputs at sign-off
# The clock tree stage took the latency from the placement estimate of the
# tree, which prices the clock wires above extraction. Where the routed tree
# reaches a register earlier, the checks below count the inputs from that
# earlier arrival.
set earliest {}
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_min_rise]
  if {$arrival ne {} && ($earliest eq {} || $arrival < $earliest)} {
    set earliest $arrival
  }
}
if {$earliest eq {}} {
  error "signoff.tcl: no clock arrival at any register"
}
set stage_file [open $::env(REPORTS_DIR)/launch_latency.rpt]
set launch_latency [lindex [gets $stage_file] 1]
close $stage_file
if {$earliest < $launch_latency} {
  set launch_latency [expr {floor($earliest)}]
  set_clock_latency -source $launch_latency [get_clocks clk_launch]
}
puts $report [format "clock_earliest %.2f" $earliest]
puts $report [format "launch_latency %.2f" $launch_latency]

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

# hold buffers of the repairs, by the name that the repair gives them
set hold_buffers 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[regexp {^hold\d+$} [$inst getName]]} {
    incr hold_buffers
  }
}
puts $report "hold_buffers $hold_buffers"
close $report
