# Sorts the hold paths that miss after the clock tree, before any repair, by
# where they start: unit input ports, macro outputs or registers. Run in the
# flow's environment:
#   make -f $FLOW_HOME/Makefile ... run RUN_SCRIPT=syn/pnr/hold_starts.tcl
# Environment: HOLD_DB, the snapshot of the CTS step before repair
# (CTS_SNAPSHOTS=1; by default 4_1_pre_repair_hold_setup), or 3_place with
# HOLD_BUILD_TREE=1, which builds the tree here; HOLD_SDC, constraints in the
# results folder to time with instead of the snapshot's; HOLD_PATHS, the most
# endpoints counted at each corner.

source $::env(SCRIPTS_DIR)/load.tcl
set snapshot [expr {[info exists ::env(HOLD_DB)] ? $::env(HOLD_DB) : "4_1_pre_repair_hold_setup"}]
set constraints [expr {[info exists ::env(HOLD_SDC)] ? $::env(HOLD_SDC) : "$snapshot.sdc"}]
load_design $snapshot.odb $constraints
if {[info exists ::env(HOLD_BUILD_TREE)] && $::env(HOLD_BUILD_TREE)} {
  repair_clock_inverters
  clock_tree_synthesis -sink_clustering_enable -repair_clock_nets
}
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
# Earliest and latest arrival of the tree at the registers and macros
report_clock_latency
