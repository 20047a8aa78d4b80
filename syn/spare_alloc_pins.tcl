# Pins of spare_alloc on a core of about 152 um square

# Clock at the middle of the bottom edge
set_io_pin_constraint -pin_names {clk} -region bottom:70-80

# Scrub slot and its taken flag
# The flag is a decode of the slot within the same cycle, so the port budgets leave the path
# 375 ps. We keep these pins together at one spot of the top edge to keep that path short.
set scrub_pins {alloc_hold_taken}
foreach port [get_ports hold_alloc_access*] {
  lappend scrub_pins [get_name $port]
}
set_io_pin_constraint -pin_names $scrub_pins -region top:50-70
