# =============================================================================
# constraints.sdc : clock and port timing of mlh_top
# =============================================================================

# Times are in picoseconds, the unit of the PDK's libraries.
set clk_period 2222
set in_max     [expr {0.30 * $clk_period}]
set in_min     50
set out_max    [expr {0.30 * $clk_period}]
set out_min    50

create_clock -name clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

set inputs [all_inputs -no_clocks]

set_input_delay  -max $in_max  -clock clk $inputs
set_input_delay  -min $in_min  -clock clk $inputs
set_output_delay -max $out_max -clock clk [get_ports o_*]
set_output_delay -min $out_min -clock clk [get_ports o_*]

set_load 2.0 [get_ports o_*]
