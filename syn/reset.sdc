# =============================================================================
# reset.sdc : delays of the reset input once it is buffered
# =============================================================================

# Read after placement, when the reset net has its buffer tree. The reset is
# synchronous, so it is timed like any data input.
set reset_max [expr {0.30 * [get_property [get_clocks clk] period]}]
set reset_min 50

if {[llength [get_ports -quiet i_rst_n]] > 0} {
  set_input_delay -max $reset_max -clock clk [get_ports i_rst_n]
  set_input_delay -min $reset_min -clock clk_launch -add_delay [get_ports i_rst_n]
}
