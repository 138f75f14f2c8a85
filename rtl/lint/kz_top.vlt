// =============================================================================
// kz_top.vlt : Verilator lint waivers for the shipped build
// =============================================================================

`verilator_config

// -----------------------------------------------------------------------------
// Shared package
// -----------------------------------------------------------------------------
// The package also serves the testbench and units not built yet, so some
// constants and some helper arguments have no user in the shipped build.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/kz_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/kz_pkg.sv"

// -----------------------------------------------------------------------------
// Assertions
// -----------------------------------------------------------------------------
// The assertion macros disable every property with the active-low reset,
// which the linter counts as a synchronous load of the reset net.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"

// -----------------------------------------------------------------------------
// Top level
// -----------------------------------------------------------------------------

// kz_diag reads only the stop fields of the latched setup. The sequencer
// takes its fields on ports of their own.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kz_top.sv" -match "*'run_setup'*"
