// =============================================================================
// waivers.vlt
// Lint waivers, each with its reason
// =============================================================================

`verilator_config

// The package holds the constants of every build, and each build uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/ew_pkg.sv"

// Concurrent assertions name the asynchronous reset in disable iff, which the
// linter counts as a synchronous use of the reset net
lint_off -rule SYNCASYNCNET

// The SRAM macro is a black box, so its ports have no logic behind them
lint_off -file "*syn/fakeram7_64x256_bb.sv"
lint_off -file "*syn/fakeregfile_32x46_bb.sv"
lint_off -file "*syn/fakeregfile_64x64_bb.sv"
