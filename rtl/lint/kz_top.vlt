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
// Scheduler
// -----------------------------------------------------------------------------
// Every run is one session in this release, so the power budget has no user
// until session planning is built.
lint_off -rule UNUSEDPARAM -file "*rtl/sched/kz_sched.sv" -match "*POWER_BUDGET*"

// -----------------------------------------------------------------------------
// Top level
// -----------------------------------------------------------------------------
// The APB3 register file is not built, so its inputs end at the top level and
// the outputs are tied off.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kz_top.sv" -match "*'p*_i'*"

// The serial port has no port yet for the repair unit's read view.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kz_top.sv" -match "*'fuse_view'*"

// The boundary register chains stay open until the WS_EXTEST and
// WS_INTEST_RING data paths are built, so each serial output is left open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/kz_top.sv" -match "*'wbr_so_o'*"

// kz_diag reads only the stop fields of the latched setup. The sequencer
// takes its fields on ports of their own.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kz_top.sv" -match "*'run_setup'*"
