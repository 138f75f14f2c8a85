// =============================================================================
// kz_sched_tb.vlt : Verilator waivers for the scheduler testbench
// =============================================================================

`verilator_config

// Shared package constants and helpers that this unit does not use
lint_off -rule UNUSEDPARAM -file "*kz_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*kz_pkg.sv"

// The assertion macros sample rst_ni in disable iff, next to the async reset
lint_off -rule SYNCASYNCNET -file "*kz_sched_plan.sv"
lint_off -rule SYNCASYNCNET -file "*kz_sched.sv"
lint_off -rule SYNCASYNCNET -file "*kz_seq.sv"

// The run check leaves the outputs it does not watch open, reads only some
// fields of the op, the run configuration and the status, and fills its
// monitor queue from a clocked block
lint_off -rule PINCONNECTEMPTY -file "*kz_sched_run_check.sv"
lint_off -rule UNUSEDSIGNAL -file "*kz_sched_run_check.sv"
lint_off -rule BLKSEQ -file "*kz_sched_run_check.sv"
