# =============================================================================
# cts_repair.tcl : input launch latency and repair after the clock tree
# =============================================================================

# launch latency of the inputs
# clk_launch takes the earliest clock arrival at a register of the unit, which
# is that of the fast corner, so no input is launched later than the registers
# it feeds. One value serves both corners. It is set here, behind the tree,
# because the tree step lets the whole tree wait for a virtual clock that
# already has a latency. write_sdc keeps a source latency for the later stages.
set launch_latency {}
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_min_rise]
  if {$arrival ne {} && ($launch_latency eq {} || $arrival < $launch_latency)} {
    set launch_latency $arrival
  }
}
if {$launch_latency eq {}} {
  error "cts_repair.tcl: no clock arrival at any register"
}
set launch_latency [expr {floor($launch_latency)}]
set_clock_latency -source $launch_latency [get_clocks clk_launch]

set report [open $::env(REPORTS_DIR)/launch_latency.rpt w]
puts $report "launch_latency $launch_latency"
close $report

# repair of the clock tree stage
# The flow's own repair of this stage is skipped (SKIP_CTS_REPAIR_TIMING) and
# run here instead, after the latency above.
repair_timing_helper
detailed_placement
check_placement -verbose

# second hold repair
# The flow's repair stops at a buffer count of a fifth of the cells. Units
# whose storage arrays hold their value through a mux exceed that under the
# clock uncertainty, so hold is repaired once more here with a higher limit.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
