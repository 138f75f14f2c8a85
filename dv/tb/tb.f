// =============================================================================
// tb.f : file list of the top-level testbench
// =============================================================================
--timescale 1ns/1ps
-f rtl/kz_top.f
+incdir+dv/tb
+incdir+dv/tests/top
dv/tb/kz_tb_pkg.sv
dv/tb/kz_ref_pkg.sv
dv/tb/kz_ref_tm_pkg.sv
dv/tb/kz_ref_rom_pkg.sv
dv/tb/kz_ref_port_check_pkg.sv
dv/tb/kz_ref_fuse_pkg.sv
dv/tb/kz_ref_bira_pkg.sv
dv/tb/kz_sram_model.sv
dv/tb/kz_rom_model.sv
dv/tb/kz_otp_model.sv
dv/tb/kz_sys_driver.sv
dv/tb/kz_wsp_bfm.sv
dv/tb/kz_apb_bfm.sv
dv/tb/kz_op_monitor.sv
dv/tb/kz_func_monitor.sv
dv/tb/kz_cov_pkg.sv
dv/tb/kz_cov_monitor.sv
dv/tb/tb_top.sv
dv/formal/kz_apb_props.sv
dv/formal/kz_bira_spares_props.sv
dv/formal/kz_bira_sub_props.sv
dv/formal/kz_diag_props.sv
dv/formal/kz_fuse_props.sv
dv/formal/kz_handshake_props.sv
dv/formal/kz_rom_props.sv
dv/formal/kz_sched_props.sv
dv/formal/kz_seq_props.sv
dv/formal/kz_slot_props.sv
dv/tb/kz_apb_dpi.c
