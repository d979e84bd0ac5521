`verilator_config
// Coverage counts the design only. The testbench, the bound checkers and the
// RAM macro simulation models are excluded as groups.
coverage_off -file "*dv/*"
coverage_off -file "*formal/*"
coverage_off -file "*rtl/*_chk.sv"
coverage_off -file "*rtl/models/*"
