// =============================================================================
// kz_top.f : shipped source list of the Konstanz-MBIST instance
// =============================================================================

+incdir+rtl/common

// -----------------------------------------------------------------------------
// Package and wrappers
// -----------------------------------------------------------------------------
rtl/pkg/kz_misr_pkg.sv
rtl/pkg/kz_pkg.sv
rtl/pkg/kz_rom_pkg.sv
rtl/fuse/kz_fuse_pkg.sv
rtl/common/kz_sync.sv
rtl/common/kz_rst_sync.sv
rtl/common/kz_crossing_rst_sync.sv
rtl/common/kz_clk_mux.sv
rtl/common/kz_ram_1r1w.sv
rtl/common/kz_handshake.sv

// -----------------------------------------------------------------------------
// Units
// -----------------------------------------------------------------------------
rtl/wsp/kz_wsp.sv
rtl/wsp/kz_wsp_cmd.sv
rtl/wsp/kz_wsp_mailbox.sv
rtl/wsp/kz_wsp_prefetch.sv
rtl/wsp/kz_wsp_regs.sv
rtl/wsp/kz_wsp_view.sv
rtl/wsp/kz_wsp_wbr.sv
rtl/sched/kz_sched.sv
rtl/sched/kz_sched_plan.sv
rtl/sched/kz_sched_status.sv
rtl/apb/kz_apb.sv
rtl/seq/kz_seq.sv
rtl/seq/kz_seq_rom.sv
rtl/seq/kz_seq_fetch.sv
rtl/bus/kz_bus.sv
rtl/diag/kz_diag.sv
rtl/diag/kz_diag_intake.sv
rtl/diag/kz_diag_queue.sv
rtl/diag/kz_diag_record.sv
rtl/slot/kz_agen.sv
rtl/slot/kz_collar.sv
rtl/slot/kz_pattern.sv
rtl/slot/kz_slot.sv
rtl/slot/kz_wbr.sv
rtl/slot/kz_wbr_in_cell.sv
rtl/slot/kz_wbr_out_cell.sv
rtl/bira/kz_bira.sv
rtl/bira/kz_bira_sub.sv
rtl/bira/kz_bira_find.sv
rtl/bira/kz_bira_lines.sv
rtl/bira/kz_bira_spares.sv
rtl/bira/kz_bira_select.sv
rtl/fuse/kz_fuse.sv
rtl/fuse/kz_fuse_chain.sv
rtl/fuse/kz_fuse_load.sv
rtl/fuse/kz_fuse_otp.sv
rtl/fuse/kz_fuse_rec.sv
rtl/fuse/kz_fuse_seg.sv

// -----------------------------------------------------------------------------
// Top level
// -----------------------------------------------------------------------------
rtl/top/kz_top.sv
rtl/top/kz_top_pnr.sv
