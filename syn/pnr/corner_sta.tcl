# Times a routed layout at one corner from its netlist and extracted parasitics.
# Environment: RESULTS (the flow's results folder), DESIGN_NAME, CORNER_LIBS

foreach lib $::env(CORNER_LIBS) {
  read_liberty $lib
}
read_verilog $::env(RESULTS)/6_final.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(RESULTS)/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS)/6_final.spef

# SLACK
report_parasitic_annotation
report_worst_slack -max -digits 2
report_tns -max -digits 2
report_worst_slack -min -digits 2
report_tns -min -digits 2
report_check_types -max_slew -max_capacitance -violators
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay min -group_path_count 5 -format end
report_checks -path_delay max -fields {fanout cap slew}
report_checks -path_delay min

# CLOCK CROSSINGS
# The paths between clk and pclk carry a maximum delay of their own
if {[llength [get_clocks -quiet pclk]] > 0} {
  foreach {from to} {clk pclk pclk clk} {
    report_checks -path_delay max -from [get_clocks $from] -to [get_clocks $to] -format full_clock_expanded
    report_checks -path_delay max -from [get_clocks $from] -to [get_clocks $to] -group_path_count 40 -format end
  }
  report_checks -path_delay min -from [get_clocks clk] -to [get_clocks pclk]
  report_checks -path_delay min -from [get_clocks pclk] -to [get_clocks clk]
}

# CLOCK LATENCY
# Earliest and latest arrival of the tree at the registers, which the flops
# on the far side of the ports must match
report_clock_latency
