source $::env(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl

# MACRO PIN COLUMNS
# The RAM macros have their signal pins in one column on M4, 24 nm from the
# M4 supply rails inside the macro. Where an M5 track runs over that column,
# the router lands vias on the pins, and their M4 enclosure comes within the
# rail spacing. M5 is kept off each pin column, so every pin is reached by M4
# from outside the macro.
set block [ord::get_db_block]
set m5 [[ord::get_db_tech] findLayer M5]
set reach [ord::microns_to_dbu 0.036]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set xmin {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$iterm getBBox]
    if {$xmin eq {}} {
      lassign [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]] xmin ymin xmax ymax
    } else {
      set xmin [expr {min($xmin, [$box xMin])}]
      set ymin [expr {min($ymin, [$box yMin])}]
      set xmax [expr {max($xmax, [$box xMax])}]
      set ymax [expr {max($ymax, [$box yMax])}]
    }
  }
  if {$xmin eq {}} {
    continue
  }
  odb::dbObstruction_create $block $m5 [expr {$xmin - $reach}] $ymin [expr {$xmax + $reach}] $ymax
  puts "pin column of [$inst getName]: M5 kept off x [ord::dbu_to_microns $xmin] to [ord::dbu_to_microns $xmax] um"
}
