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

  # The APB bridge crosses by a four-phase handshake of levels through
  # two-flop synchronizers, and the request fields (req_write_q, req_addr_q,
  # req_wdata_q) and the read data (rdata_c_q) cross beside the levels with no
  # synchronizer. They are read only after the level that follows them has
  # passed its synchronizer, so every path between the clocks is bounded to
  # one period of the capturing clock, from flop to flop without the latency
  # of either tree. The clocks have no phase relation, so hold between them
  # is not timed.
  set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks pclk] $pclk_period
  set_max_delay -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk] $clk_period
  set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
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

# TREE REFERENCE
# The flops on the far side of every clk port, in the SoC and in the
# neighbouring units, hang from the same balanced tree as this unit's
# registers. Both delays of these ports therefore count from the clock's
# arrival at one register of this unit (the first clock pin by name), which
# follows the tree at each corner, so neither setup nor hold is credited with
# a latency that the far side does not have. Before the clock tree is built
# the reference arrives with the ideal clock, and synthesis reads it as the
# clock itself.
proc tree_reference {clock} {
  set pins {}
  if {[catch {
    foreach pin [all_registers -clock $clock -edge_triggered -clock_pins] {
      set master [get_property [get_cells -of_objects $pin] ref_name]
      if {![string match fake* $master]} {
        lappend pins [get_full_name $pin]
      }
    }
  }]} {
    return ""
  }
  return [lindex [lsort $pins] 0]
}

# The far side holds its outputs 20 ps after the edge and needs its inputs
# held as long
proc port_delays {clock reference input_max output_max inputs outputs} {
  set from {}
  if {$reference ne ""} {
    set from [list -reference_pin [get_pins $reference]]
  }
  if {[llength $inputs] > 0} {
    set_input_delay -max $input_max -clock $clock {*}$from [get_ports $inputs]
    set_input_delay -min 20 -clock $clock {*}$from [get_ports $inputs]
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max $output_max -clock $clock {*}$from [get_ports $outputs]
    set_output_delay -min -20 -clock $clock {*}$from [get_ports $outputs]
  }
}

set reference [tree_reference clk]

# CHIP PORTS
# The SoC spends up to 30 % of the cycle outside the block. The APB ports count
# from the pclk port, because pclk's source need not share the tree.
port_delays clk $reference [expr {0.3 * $clk_period}] [expr {0.3 * $clk_period}] $chip_in $chip_out
if {$has_pclk} {
  port_delays pclk "" [expr {0.3 * $pclk_period}] [expr {0.3 * $pclk_period}] $apb_in $apb_out
}

# UNIT PORTS
# A path between two units is timed in both layouts, so the budgets on its
# two sides add up to one period: a unit output leaves unit_output_share of the
# cycle to the unit that reads it, and a unit input takes the rest. A
# combinational path from a unit input to a unit output, like a path through
# three units in the chip, has no time left and fails. The core reset of a
# unit comes from the reset synchronizer's flop and is timed as data.
#
# The cycle is split in half. By the synthesis estimate of each unit, 70 %
# left to the reader missed the output paths of ingress, the transmit store,
# the ACK unit and the HARQ receiver by 150 to 600 ps. At half the worst path
# between a register and a unit port missed by 72 ps, but in the HARQ
# receiver, whose link-down input missed by 309 ps (105 ps at 70 %).
set unit_output_share 0.5
port_delays clk $reference [expr {(1.0 - $unit_output_share) * $clk_period}] \
  [expr {$unit_output_share * $clk_period}] $unit_in $unit_out

# RESETS
# The chip's resets and the APB reset enter through synchronizers, whose
# release is timed inside
if {[llength $apb_in] > 0 && [llength $chip_in] > 0} {
  set_false_path -from [get_ports {rst_n presetn}]
} elseif {[llength [get_ports -quiet presetn]] > 0} {
  set_false_path -from [get_ports presetn]
}
