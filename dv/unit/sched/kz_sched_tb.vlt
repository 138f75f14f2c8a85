// =============================================================================
// kz_sched_tb.vlt : Verilator waivers for the session planner testbench
// =============================================================================

`verilator_config

// Shared package constants and helpers that this unit does not use
lint_off -rule UNUSEDPARAM -file "*kz_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*kz_pkg.sv"

// The assertion macros sample rst_ni in disable iff, next to the async reset
lint_off -rule SYNCASYNCNET -file "*kz_sched_plan.sv"
