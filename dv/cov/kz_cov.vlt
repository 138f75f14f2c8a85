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

// pass_ports, a constant function that sets localparams at elaboration, so
// the simulation never runs it
coverage_off -file "*rtl/slot/kz_agen.sv" -lines 99-113

// comp_beside, a constant function that sets localparams at elaboration
coverage_off -file "*rtl/slot/kz_agen.sv" -lines 122-129

// Raising arm of the port clash flag, which only a_port_clash reads. A clash
// in a test session is a design error, so the arm stays dead.
coverage_off -file "*rtl/slot/kz_agen.sv" -lines 424-426

// reading_ports, a constant function that sets a localparam at elaboration
coverage_off -file "*rtl/slot/kz_collar.sv" -lines 104-108

// in_cells, out_cells and port_offset, constant functions that size the
// ring at elaboration (write_cells and port_spare above them are also
// called at run time)
coverage_off -file "*rtl/slot/kz_wbr.sv" -lines 77-92

// companion_mems, a constant function that sets a localparam at elaboration
coverage_off -file "*rtl/diag/kz_diag_intake.sv" -lines 64-70

// port_table, a constant function that sets localparams at elaboration
coverage_off -file "*rtl/diag/kz_diag_record.sv" -lines 51-59

// main_step_masks, a constant function that sets a localparam of the
// assertions at elaboration
coverage_off -file "*rtl/diag/kz_diag_record.sv" -lines 217-223

// Checks of the constant program ROM, run only by initial assertions. They
// read no input of a test, so no test changes the lines they execute, and
// their failing returns need a broken table.
coverage_off -file "*rtl/seq/kz_seq_rom.sv" -lines 205-281

// Assertion bookkeeping of the companion words, whose flags rise only on a
// word that the assertions below it forbid
coverage_off -file "*rtl/seq/kz_seq_fetch.sv" -lines 218-229
