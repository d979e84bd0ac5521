`verilator_config
// The generated netlist is not ours to lint.
lint_off -file "*build/gl/bnh_top_gates*.v"
