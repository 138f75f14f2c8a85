// =============================================================================
// kz_sched_formal.sv : proof harness of kz_sched
// =============================================================================

module kz_sched_formal
  import kz_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  wsp_cmd_valid_i,
    input kz_cmd_e                               wsp_cmd_i,
    input kz_setup_t                             wsp_setup_i,
    input logic                                  wsp_ucode_we_i,
    input logic                                  wsp_ucode_comp_i,
    input logic            [KZ_UCODE_ADDR_W-1:0] wsp_ucode_addr_i,
    input logic            [     KZ_UCODE_W-1:0] wsp_ucode_data_i,
    input logic                                  wir_extest_i,
    input logic                                  wir_intest_ring_i,
    input logic                                  wbr_on_clk_i,
    input logic                                  ready_i,
    input logic                                  apb_cmd_valid_i,
    input kz_cmd_e                               apb_cmd_i,
    input kz_setup_t                             apb_setup_i,
    input logic                                  apb_ucode_we_i,
    input logic                                  apb_ucode_comp_i,
    input logic            [KZ_UCODE_ADDR_W-1:0] apb_ucode_addr_i,
    input logic            [     KZ_UCODE_W-1:0] apb_ucode_data_i,
    input logic            [       KZ_ERR_W-1:0] apb_err_set_i,
    input kz_bira_sol_t    [    KZ_NUM_MEMS-1:0] bira_sol_i,
    input logic                                  fuse_busy_i,
    input logic            [       KZ_ERR_W-1:0] fuse_err_set_i,
    input kz_fuse_status_t                       fuse_status_i,
    input logic            [    KZ_NUM_MEMS-1:0] rom_tested_i,
    input logic                                  seq_busy_i,
    input logic                                  seq_done_i,
    input logic                                  seq_no_end_i,
    input logic                                  seq_program_error_i,
    input logic                                  seq_abort_pending_i,
    input logic                                  seq_risk_i,
    input logic                                  ring_conflict_i,
    input logic                                  diag_idle_i,
    input kz_diag_status_t                       diag_status_i
);

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // The layout cluster adds ROM sessions to a two-port SRAM and a register
  // file
`ifdef KZ_SCHED_ROM
  localparam kz_cluster_cfg_t MEM_CFG = KZ_PNR_CFG;
`else
  localparam kz_cluster_cfg_t MEM_CFG = KZ_DEFAULT_CFG;
`endif

  kz_sched #(
      .MEM_CFG(MEM_CFG)
  ) u_sched (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .wsp_cmd_valid_i     (wsp_cmd_valid_i),
      .wsp_cmd_i           (wsp_cmd_i),
      .wsp_setup_i         (wsp_setup_i),
      .wsp_ucode_we_i      (wsp_ucode_we_i),
      .wsp_ucode_comp_i    (wsp_ucode_comp_i),
      .wsp_ucode_addr_i    (wsp_ucode_addr_i),
      .wsp_ucode_data_i    (wsp_ucode_data_i),
      .wir_extest_i        (wir_extest_i),
      .wir_intest_ring_i   (wir_intest_ring_i),
      .wbr_on_clk_i        (wbr_on_clk_i),
      .ready_i             (ready_i),
      .apb_cmd_valid_i     (apb_cmd_valid_i),
      .apb_cmd_i           (apb_cmd_i),
      .apb_setup_i         (apb_setup_i),
      .apb_ucode_we_i      (apb_ucode_we_i),
      .apb_ucode_comp_i    (apb_ucode_comp_i),
      .apb_ucode_addr_i    (apb_ucode_addr_i),
      .apb_ucode_data_i    (apb_ucode_data_i),
      .apb_err_set_i       (apb_err_set_i),
      .bira_sol_i          (bira_sol_i),
      .fuse_busy_i         (fuse_busy_i),
      .fuse_err_set_i      (fuse_err_set_i),
      .fuse_status_i       (fuse_status_i),
      .rom_tested_i        (rom_tested_i),
      .seq_busy_i          (seq_busy_i),
      .seq_done_i          (seq_done_i),
      .seq_no_end_i        (seq_no_end_i),
      .seq_program_error_i (seq_program_error_i),
      .ring_conflict_i     (ring_conflict_i),
      .seq_abort_pending_i (seq_abort_pending_i),
      .seq_risk_i          (seq_risk_i),
      .diag_idle_i         (diag_idle_i),
      .diag_status_i       (diag_status_i),
      .apb_cmd_refused_o   (),
      .apb_ucode_refused_o (),
      .apb_owner_o         (),
      .run_end_o           (),
      .err_event_o         (),
      .bira_ctl_o          (),
      .soft_repair_o       (),
      .seq_start_o         (),
      .seq_alg_o           (),
      .seq_bg_set_o        (),
      .seq_pause_cycles_o  (),
      .seq_depth_log2_o    (),
      .seq_transparent_o   (),
      .seq_pass_o          (),
      .seq_port_pass_o     (),
      .seq_comp_allowed_o  (),
      .seq_abort_o         (),
      .seq_abort_now_o     (),
      .seq_ucode_we_o      (),
      .seq_ucode_comp_o    (),
      .seq_ucode_addr_o    (),
      .seq_ucode_data_o    (),
      .run_cfg_o           (),
      .run_setup_o         (),
      .diag_start_o        (),
      .diag_session_start_o(),
      .diag_abort_o        (),
      .owned_o             (),
      .testing_o           (),
      .busy_o              (),
      .content_risk_o      (),
      .status_o            ()
  );

endmodule
