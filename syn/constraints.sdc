# =============================================================================
# constraints.sdc : clock and port timing of the block and its units
# =============================================================================

# Times are in picoseconds, the unit of the PDK's libraries.
set clk_period 2222
set in_max     [expr {0.30 * $clk_period}]
set in_min     50
set out_max    [expr {0.30 * $clk_period}]
set out_min    50

create_clock -name clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

# launching registers of the minimum input delays
# In the block every input is driven by a register of a neighbouring unit on
# the same clock tree, so the minimum delays count from clk_launch, whose
# source latency stands for that register's clock latency. It stays 0 until
# the layout has built the tree, and the clock tree stage then sets it to the
# earliest clock arrival at the unit's registers (cts_repair.tcl). The maximum
# delays keep the ideal clock.
create_clock -name clk_launch -period $clk_period

# data inputs
# The reset input is left out here because its net is unbuffered until
# placement. Its delays are in reset.sdc, which the layout reads at the clock
# tree stage.
set data_inputs [list]
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "i_rst_n"} {
    lappend data_inputs $port
  }
}

set_input_delay  -max $in_max  -clock clk $data_inputs
set_input_delay  -min $in_min  -clock clk_launch -add_delay $data_inputs

# outputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

set_load 2.0 [all_outputs]
