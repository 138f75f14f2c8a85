// =============================================================================
// kz_top.vlt : Verilator lint waivers for the shipped build
// =============================================================================

`verilator_config

// -----------------------------------------------------------------------------
// Shared package
// -----------------------------------------------------------------------------
// The package also serves the testbench, so some constants have no user in
// the shipped build, and some helper functions read only part of their
// arguments.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/kz_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/kz_pkg.sv"

// The signature table belongs to the layout cluster and has no user when the
// default cluster is built.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/kz_rom_pkg.sv"

// -----------------------------------------------------------------------------
// Top level
// -----------------------------------------------------------------------------

// kz_diag reads only the stop fields of the latched setup. The sequencer
// takes its fields on ports of their own.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kz_top.sv" -match "*'run_setup'*"
