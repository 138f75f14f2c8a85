// =============================================================================
// tb_chain.f : file list of the two-instance chain testbench
// =============================================================================
--timescale 1ns/1ps
-f rtl/kz_top.f
+incdir+dv/tb
dv/tb/kz_tb_pkg.sv
dv/tb/kz_ref_pkg.sv
dv/tb/kz_otp_model.sv
dv/tb/kz_wsp_bfm.sv
dv/tb/kz_cov_pkg.sv
dv/tb/kz_cov_chain.sv
dv/tb/tb_chain.sv
dv/formal/kz_apb_props.sv
dv/formal/kz_bira_spares_props.sv
dv/formal/kz_bira_sub_props.sv
dv/formal/kz_diag_props.sv
dv/formal/kz_fuse_props.sv
dv/formal/kz_handshake_props.sv
dv/formal/kz_rom_props.sv
dv/formal/kz_sched_props.sv
dv/formal/kz_slot_props.sv
