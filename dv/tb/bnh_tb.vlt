`verilator_config
// Testbench waivers. Class members and interface signals reached only through virtual interfaces
// look unused or undriven to lint.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/*"
lint_off -rule UNDRIVEN -file "*dv/tb/*"
// Several classes share one package file, as is usual for a testbench.
lint_off -rule DECLFILENAME -file "*dv/tb/*"
// Constructors name their arguments after the members they set.
lint_off -rule VARHIDDEN -file "*dv/tb/*"
lint_off -rule VARHIDDEN -file "*dv/tests/*"
// Counts mix int and longint; every value is far below 2^31.
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHEXPAND -file "*dv/tests/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/tests/*"
