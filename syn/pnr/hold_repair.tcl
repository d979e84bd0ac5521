# HOLD BUFFERS
# The flow's own repair adds at most 20 % of the cells as hold buffers. This
# pass after the clock tree lifts that cap to 40 % for a unit that needs more,
# then legalizes the new buffers. Reaching the cap is an error of
# repair_timing; the layout goes on, and the hold that is left is reported at
# sign-off.
estimate_parasitics -placement
if {[catch {repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 40 -verbose} message]} {
  puts "hold repair after the clock tree stopped: $message"
}
detailed_placement
check_placement -verbose
