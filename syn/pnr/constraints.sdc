# Layout constraints of the chip and of each unit laid out on its own. ASAP7 times are in picoseconds.

set clk_period 2604
set pclk_period 5000

# Jitter drops out of a hold check, which launches and captures on one edge,
# and after the clock tree its skew is timed, so hold keeps 20 ps for on-chip
# variation of the tree
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

set has_pclk [expr {[llength [get_ports -quiet pclk]] > 0}]
if {$has_pclk} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]
  set_clock_uncertainty -setup 50 [get_clocks pclk]
  set_clock_uncertainty -hold 20 [get_clocks pclk]

  # The APB bridge crosses by toggles and two-flop synchronizers, so no path
  # between the two clocks is timed
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]
}

# PORT GROUPS
proc port_names {patterns} {
  set names {}
  foreach pattern $patterns {
    foreach port [get_ports -quiet $pattern] {
      lappend names [get_full_name $port]
    }
  }
  return $names
}

proc other_ports {ports taken} {
  set names {}
  foreach port $ports {
    set name [get_full_name $port]
    if {[lsearch -exact $taken $name] < 0} {
      lappend names $name
    }
  }
  return $names
}

set apb_in [port_names {presetn psel penable pwrite paddr* pwdata*}]
set apb_out [port_names {prdata* pready pslverr}]
set chip_in [port_names {s_axis_tvalid* s_axis_tdata* s_axis_tkeep* s_axis_tlast* s_axis_tuser* m_axis_tready* bb_tx_ready bb_rx_*}]
set chip_out [port_names {s_axis_tready* m_axis_tvalid* m_axis_tdata* m_axis_tkeep* m_axis_tlast* m_axis_tuser* bb_tx_valid bb_tx_data* bb_tx_first bb_tx_last irq}]
set unit_in [other_ports [all_inputs] [concat $apb_in $chip_in clk pclk]]
set unit_out [other_ports [all_outputs] [concat $apb_out $chip_out]]

# CHIP PORTS
# The neighbouring block spends up to 30 % of the cycle outside, and holds its
# outputs 20 ps after the edge. The minimum delays of the client, baseband and
# irq ports are moved to the tree reference below, with the unit ports.
proc port_delays {clock period share inputs outputs} {
  if {[llength $inputs] > 0} {
    set_input_delay -max [expr {$share * $period}] -clock $clock [get_ports $inputs]
    set_input_delay -min 20 -clock $clock [get_ports $inputs]
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max [expr {$share * $period}] -clock $clock [get_ports $outputs]
    set_output_delay -min -20 -clock $clock [get_ports $outputs]
  }
}

port_delays clk $clk_period 0.3 $chip_in $chip_out
if {$has_pclk} {
  port_delays pclk $pclk_period 0.3 $apb_in $apb_out
}

# UNIT PORTS
# A unit laid out on its own gives its other ports the same budget, so a path
# that crosses two units is timed against these budgets only. The core reset
# of a unit comes from the reset synchronizer's flop and is timed as data.
#
# The neighbouring unit's flops hang from the same clock tree, so their
# outputs change one tree latency after the edge at the clock port, and their
# inputs are captured that late. The minimum delays of these ports are
# therefore taken from the clock's arrival at one register of this unit (the
# first clock pin by name), which follows the tree at each corner. Against
# the ideal edge, every input would miss hold by the whole latency of the
# tree. Before the clock tree is built the reference arrives at zero, as
# before; where no register is known yet (synthesis of the RTL) the plain
# delays stand.
#
# The client, baseband and irq ports on clk take the same reference. In the
# SoC the client logic, the modem interface and the interrupt controller are
# clocked from the balanced tree that clocks this block, so the flops behind
# these ports switch with this block's own registers and not at the clock
# port. Their maximum delays stay at the budget above.
proc tree_reference {clock} {
  set pins {}
  if {[catch {
    foreach pin [all_registers -clock $clock -edge_triggered -clock_pins] {
      set master [get_property [get_property $pin instance] ref_name]
      if {![string match fake* $master]} {
        lappend pins [get_full_name $pin]
      }
    }
  }]} {
    return ""
  }
  return [lindex [lsort $pins] 0]
}

port_delays clk $clk_period 0.3 $unit_in $unit_out
set reference [tree_reference clk]
if {$reference ne ""} {
  set tree_in [concat $chip_in $unit_in]
  set tree_out [concat $chip_out $unit_out]
  if {[llength $tree_in] > 0} {
    set_input_delay -min 20 -clock clk -reference_pin [get_pins $reference] [get_ports $tree_in]
  }
  if {[llength $tree_out] > 0} {
    set_output_delay -min -20 -clock clk -reference_pin [get_pins $reference] [get_ports $tree_out]
  }
}

# RESETS
# The chip's resets and the APB reset enter through synchronizers, whose
# release is timed inside
if {[llength $apb_in] > 0 && [llength $chip_in] > 0} {
  set_false_path -from [get_ports {rst_n presetn}]
} elseif {[llength [get_ports -quiet presetn]] > 0} {
  set_false_path -from [get_ports presetn]
}
