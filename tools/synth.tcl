# File lists: one or more paths a line, "-f LIST" nests, "//" starts a comment
proc read_list {list_file} {
  set paths {}
  set chan [open $list_file r]
  set words {}
  foreach line [split [read $chan] "\n"] {
    regsub {//.*$} $line {} line
    lappend words {*}$line
  }
  close $chan
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      lappend paths {*}[read_list [lindex $words [incr i]]]
    } elseif {[string match {[-+]*} $word]} {
      error "synth.tcl: $list_file: option $word is not understood"
    } else {
      lappend paths $word
    }
  }
  return $paths
}

# ARGUMENTS
set top ""
set sdcs {}
set out ""
set threads 1
set params {}
set libs {}
set files {}
set stages ""
set argc [llength $argv]
for {set i 0} {$i < $argc} {incr i} {
  set word [lindex $argv $i]
  switch -- $word {
    -top     { set top [lindex $argv [incr i]] }
    -sdc     { lappend sdcs [lindex $argv [incr i]] }
    -out     { set out [lindex $argv [incr i]] }
    -threads { set threads [lindex $argv [incr i]] }
    -param   { lappend params [lindex $argv [incr i]] }
    -lib     { lappend libs [lindex $argv [incr i]] }
    -f       { lappend files {*}[read_list [lindex $argv [incr i]]] }
    -stages  { set stages [lindex $argv [incr i]] }
    default  { lappend files $word }
  }
}
foreach need {top sdcs out} {
  if {[llength [set $need]] == 0} {
    error "synth.tcl: [string trimright -$need s] is missing"
  }
}
if {[llength $libs] == 0} {
  error "synth.tcl: no -lib given"
}

# SOURCES
# Bound checkers are simulation only, and the macros come from their Liberty views
set sources {}
foreach path $files {
  if {[string match *_chk.sv $path] || [string match */models/* $path]} {
    continue
  }
  if {[lsearch -exact $sources $path] < 0} {
    lappend sources $path
  }
}
file mkdir $out

# LIBRARIES
# The first library sets the units, so the standard cells (ps) come before the macros (ns)
read_liberty {*}$libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# DESIGN
set rtl_options [list -top $top]
foreach assignment $params {
  lappend rtl_options -parameter $assignment
}
read_rtl {*}$rtl_options {*}$sources

# Registers keep their polarity, so equivalence checks can pair them
set_design_rules -same_polarity
set_thread_count $threads

# Paths are built for 95 % of the period. Each path is otherwise sized to just
# meet the estimate of the layout, and the timing of the whole chip over both
# clocks, which takes longer wires, can then miss the clock.
set_layout_estimate -figures {aim 0.95}

foreach sdc $sdcs {
  read_sdc $sdc
}
# The inner stages guide the equivalence checker
if {$stages eq ""} {
  synthesize
} else {
  synthesize -stages $stages
}

# RESULTS
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_cell_usage > $out/cells.txt
report_checks > $out/checks.txt
write_netlist $out/$top.v
