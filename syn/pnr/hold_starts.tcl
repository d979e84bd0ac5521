# Sorts the hold paths that miss after the clock tree, before any repair, by
# where they start: unit input ports, macro outputs or registers. Run in the
# flow's environment on a snapshot of the CTS step (CTS_SNAPSHOTS=1):
#   make -f $FLOW_HOME/Makefile ... run RUN_SCRIPT=syn/pnr/hold_starts.tcl
# Environment: HOLD_DB (default 4_1_pre_repair_hold_setup), HOLD_PATHS (paths per corner)

source $::env(SCRIPTS_DIR)/load.tcl
set snapshot [expr {[info exists ::env(HOLD_DB)] ? $::env(HOLD_DB) : "4_1_pre_repair_hold_setup"}]
load_design $snapshot.odb $snapshot.sdc
set_propagated_clock [all_clocks]
estimate_parasitics -placement

set limit [expr {[info exists ::env(HOLD_PATHS)] ? $::env(HOLD_PATHS) : 200000}]

proc start_kind {path} {
  set start [get_property $path startpoint]
  if {[get_property $start is_port]} {
    return port
  }
  set master [get_property [get_property $start instance] ref_name]
  if {[string match fake* $master]} {
    return macro
  }
  return register
}

foreach corner $::env(CORNERS) {
  set paths [find_timing_paths -path_delay min -corner $corner -group_path_count $limit \
    -endpoint_path_count 1 -slack_max 0]
  array unset count
  array unset worst
  array unset sum
  foreach kind {port macro register} {
    set count($kind) 0
    set worst($kind) 0
    set sum($kind) 0
  }
  foreach path $paths {
    set kind [start_kind $path]
    set slack [get_property $path slack]
    incr count($kind)
    set sum($kind) [expr {$sum($kind) + $slack}]
    if {$slack < $worst($kind)} {
      set worst($kind) $slack
    }
  }
  puts "hold before repair at $corner: [llength $paths] endpoints miss"
  foreach kind {port macro register} {
    puts [format "hold start %-8s %s endpoints %6d worst %8.1f total %10.1f" \
      $kind $corner $count($kind) $worst($kind) $sum($kind)]
  }
  report_checks -path_delay min -corner $corner -group_path_count 3 -format full_clock_expanded
}

# CLOCK ARRIVAL
# Latency of the tree at the registers, and at each macro's clock pin
catch {report_clock_latency}
foreach macro [get_cells -filter "ref_name =~ fake*"] {
  report_checks -path_delay min -from [get_pins [get_full_name $macro]/clk] \
    -format full_clock_expanded -group_path_count 1
}
