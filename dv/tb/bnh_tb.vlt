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
// Each RAM macro model stays a module of its own, so that its code is emitted once and shared by
// every instance instead of once for each of the hundreds of macros of a large build.
no_inline -module "fakeram7_256x256"
no_inline -module "fakeram7_2048x39"
no_inline -module "fakeregfile_128x64"
