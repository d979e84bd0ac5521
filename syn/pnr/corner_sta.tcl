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

# CLOCK LATENCY
# Earliest and latest arrival of the tree at the registers, which the flops
# on the far side of the ports must match
report_clock_latency
