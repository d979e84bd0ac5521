`verilator_config
// The testbenches, which are not design
coverage_off -file "*dv/*"
// Formal harnesses and the lookup checker bound from formal/
coverage_off -file "*formal/*"
// Bound checker modules, simulation-only assertion code
coverage_off -file "*rtl/*_chk.sv"
// Simulation models of the PDK's RAM macros, which are replaced by the macros on the chip
coverage_off -file "*rtl/models/*"
