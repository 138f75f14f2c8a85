// =============================================================================
// kz_cov.vlt : coverage exclusions of make coverage
// =============================================================================

`verilator_config

// -----------------------------------------------------------------------------
// Testbench
// -----------------------------------------------------------------------------
// Line points are collected on the RTL only. Covergroups of the testbench
// stay on, because this switch leaves them alone.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"

// -----------------------------------------------------------------------------
// RTL lines
// -----------------------------------------------------------------------------
// dv/cov/report.py reads the comment above each range as its reason, and
// fails when a range leaves its file or still holds code points.

// Default arm of the controller state, which holds 12 of 16 encodings
coverage_off -file "*rtl/fuse/kz_fuse.sv" -lines 410

// Assertion bookkeeping of the OTP program path, left out of synthesis
coverage_off -file "*rtl/fuse/kz_fuse.sv" -lines 498-571

// Default arm of the request state, whose encoding 3 is never assigned
coverage_off -file "*rtl/fuse/kz_fuse_otp.sv" -lines 56

// Default arm, reached only by a next word after PH_END, which
// a_next_past_end forbids
coverage_off -file "*rtl/fuse/kz_fuse_rec.sv" -lines 127
