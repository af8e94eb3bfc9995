# =============================================================================
# die_size.awk : die side for units with more pins than the core edge holds
# =============================================================================

# Reads the synthesis statistics of one unit and prints the die side and the
# core's upper corner in um, or nothing when the core utilization sets the die.
# Pins are placed on two horizontal and two vertical layers at about 15 pins
# per um of edge.

/port bits$/ && !bits { bits = $1 }
/ cells$/ && !area { area = $2 }

END {
  margin = 2
  by_area = sqrt(area / 0.45) + 2 * margin
  by_pins = bits / 15 / 4 + 2 * margin
  if (by_pins > by_area) {
    side = int(by_pins) + 1
    printf "%d %d\n", side, side - margin
  } else {
    print "0 0"
  }
}
