# Bonham-DLL timing constraints. ASAP7 times are in picoseconds.

set clk_period 2604
set pclk_period 5000

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name pclk -period $pclk_period [get_ports pclk]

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

set_clock_uncertainty 50 [get_clocks clk]
set_clock_uncertainty 50 [get_clocks pclk]

# Client and baseband ports: the neighbouring block spends up to 30 % of the
# cycle outside, and holds its outputs 20 ps after the edge
set clk_in [delete_from_list [all_inputs] [get_ports {clk pclk rst_n presetn psel penable pwrite paddr* pwdata*}]]
set clk_out [delete_from_list [all_outputs] [get_ports {prdata* pready pslverr}]]
set_input_delay -max [expr {0.3 * $clk_period}] -clock clk $clk_in
set_input_delay -min 20 -clock clk $clk_in
set_output_delay -max [expr {0.3 * $clk_period}] -clock clk $clk_out
set_output_delay -min -20 -clock clk $clk_out

set apb_in [get_ports {psel penable pwrite paddr* pwdata*}]
set apb_out [get_ports {prdata* pready pslverr}]
set_input_delay -max [expr {0.3 * $pclk_period}] -clock pclk $apb_in
set_input_delay -min 20 -clock pclk $apb_in
set_output_delay -max [expr {0.3 * $pclk_period}] -clock pclk $apb_out
set_output_delay -min -20 -clock pclk $apb_out

# Resets enter through synchronizers; their release is timed inside
set_false_path -from [get_ports {rst_n presetn}]
