# HOLD BUFFERS
# With 50 ps of uncertainty on the hold check, a register that feeds itself
# through one gate needs a hold buffer, and a unit of such counters wants more
# buffers than the 20 % of its cells that the flow's own repair may add. This
# pass after the clock tree lifts that cap, then legalizes the new buffers.
# Reaching the cap is an error of repair_timing; the layout goes on, and the
# hold that is left is reported at sign-off.
estimate_parasitics -placement
if {[catch {repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 40 -verbose} message]} {
  puts "hold repair after the clock tree stopped: $message"
}
detailed_placement
check_placement -verbose
