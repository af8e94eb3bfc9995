# =============================================================================
# hold_repair.tcl : hold repair after the clock tree, with a higher buffer limit
# =============================================================================

# The flow's repair stops at a buffer count of a fifth of the cells. Units
# whose storage arrays hold their value through a mux exceed that under the
# clock uncertainty, so hold is repaired once more here with a higher limit.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
