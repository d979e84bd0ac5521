# HOLD BUFFERS
# With 50 ps of uncertainty on the hold check, a register that feeds itself
# through one gate needs a hold buffer, and a unit of such counters wants more
# buffers than the 20 % of its cells that the flow's own repair may add. This
# pass after the clock tree lifts that cap, then legalizes the new buffers.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 40 -verbose
detailed_placement
check_placement -verbose
