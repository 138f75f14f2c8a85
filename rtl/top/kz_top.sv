// =============================================================================
// kz_top.sv : Konstanz-MBIST instance with sixteen memory slots
// =============================================================================

`include "kz_assert.svh"

module kz_top
  import kz_pkg::*;
#(
    parameter kz_cluster_cfg_t   MEM_CFG      = KZ_DEFAULT_CFG,
    parameter int unsigned       POWER_BUDGET = KZ_DEFAULT_BUDGET,
    parameter kz_rom_sig_table_t ROM_SIG      = KZ_DEFAULT_ROM_SIG
) (
    input logic clk_i,
    input logic rst_ni,

    // Wrapper serial port
    input  logic wrck_i,
    input  logic wrstn_i,
    input  logic selectwir_i,
    input  logic shiftwr_i,
    input  logic capturewr_i,
    input  logic updatewr_i,
    input  logic wsi_i,
    output logic wso_o,

    // APB3 slave
    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic [KZ_APB_ADDR_W-1:0] paddr_i,
    input  logic [             31:0] pwdata_i,
    output logic [             31:0] prdata_o,
    output logic                     pready_o,
    output logic                     pslverr_o,
    output logic                     irq_o,

    // OTP array
    output logic                     otp_rd_o,
    output logic                     otp_pgm_o,
    output logic [KZ_OTP_ADDR_W-1:0] otp_addr_o,
    output logic [KZ_OTP_DATA_W-1:0] otp_wdata_o,
    input  logic [KZ_OTP_DATA_W-1:0] otp_rdata_i,
    input  logic                     otp_busy_i,

    // System side of each memory
    input  kz_sys_req_t [KZ_NUM_MEMS-1:0]                sys_req_i,
    output logic        [KZ_NUM_MEMS-1:0][KZ_DATA_W-1:0] sys_rdata_o,
    output logic        [KZ_NUM_MEMS-1:0]                lock_o,

    // Memory pins
    output kz_mem_req_t [KZ_NUM_MEMS-1:0]                 mem_req_o,
    input  logic        [KZ_NUM_MEMS-1:0][KZ_TDATA_W-1:0] mem_rdata_i,
    output kz_repair_t  [KZ_NUM_MEMS-1:0]                 mem_repair_o,

    // Ports 1 to 3 of each memory, system side and memory pins
    input  kz_sys_req_t      [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1]                 sys_port_req_i,
    output logic             [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1][ KZ_DATA_W-1:0] sys_port_rdata_o,
    output kz_mem_port_req_t [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1]                 mem_port_req_o,
    input  logic             [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1][KZ_TDATA_W-1:0] mem_port_rdata_i,

    // Transparent test pass with memory content at risk
    output logic content_risk_o
);

  localparam logic [KZ_NUM_MEMS-1:0] ROM_MASK = kz_rom_mask(MEM_CFG);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic rst_clk_n;

  kz_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_clk_n)
  );

  // ---------------------------------------------------------------------------
  // Wrapper serial port
  // ---------------------------------------------------------------------------
  logic                       wsp_cmd_valid;
  kz_cmd_e                    wsp_cmd;
  kz_setup_t                  wsp_setup;
  logic                       wsp_ucode_we;
  logic                       wsp_ucode_comp;
  logic [KZ_UCODE_ADDR_W-1:0] wsp_ucode_addr;
  logic [KZ_UCODE_W-1:0]      wsp_ucode_data;
  logic                       wir_extest;
  logic                       wir_intest_ring;
  kz_status_t                 status;
  logic [KZ_NUM_MEMS-1:0]     rom_tested;
  logic [KZ_NUM_MEMS-1:0]     rom_failed;
  kz_rom_sig_table_t          rom_sig;
  logic                       rec_valid;
  kz_record_t                 rec;
  logic                       rec_pop;
  kz_view_t                   view;
  logic                       fuse_pgm;
  logic                       view_sel_valid;
  kz_view_sel_t               view_sel;
  logic                       wbr_clk;
  logic                       wbr_on_clk;
  logic                       wbr_serial;
  logic                       wbr_ring;
  logic                       wbr_access;
  logic                       wbr_shift;
  logic                       wbr_capture_in;
  logic                       wbr_capture_out;
  logic [KZ_NUM_MEMS:0]       wbr_chain;


  kz_wsp #(
      .ROM_MASK(ROM_MASK)
  ) u_wsp (
      .wrck_i           (wrck_i),
      .wrstn_i          (wrstn_i),
      .selectwir_i      (selectwir_i),
      .shiftwr_i        (shiftwr_i),
      .capturewr_i      (capturewr_i),
      .updatewr_i       (updatewr_i),
      .wsi_i            (wsi_i),
      .wso_o            (wso_o),
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_o      (wsp_cmd_valid),
      .cmd_o            (wsp_cmd),
      .setup_o          (wsp_setup),
      .ucode_we_o       (wsp_ucode_we),
      .ucode_comp_o     (wsp_ucode_comp),
      .ucode_addr_o     (wsp_ucode_addr),
      .ucode_data_o     (wsp_ucode_data),
      .wir_extest_o     (wir_extest),
      .wir_intest_ring_o(wir_intest_ring),
      .status_i         (status),
      .rec_valid_i      (rec_valid),
      .rec_i            (rec),
      .rec_pop_o        (rec_pop),
      .fuse_pgm_o       (fuse_pgm),
      .view_sel_valid_o (view_sel_valid),
      .view_sel_o       (view_sel),
      .view_i           (view),
      .rom_sig_i        (rom_sig),
      .run_busy_i       (status.busy),
      .wbr_clk_o        (wbr_clk),
      .wbr_on_clk_o     (wbr_on_clk),
      .wbr_serial_o     (wbr_serial),
      .wbr_ring_o       (wbr_ring),
      .wbr_access_o     (wbr_access),
      .wbr_shift_o      (wbr_shift),
      .wbr_capture_in_o (wbr_capture_in),
      .wbr_capture_out_o(wbr_capture_out),
      .wbr_si_o         (wbr_chain[KZ_NUM_MEMS]),
      .wbr_so_i         (wbr_chain[0])
  );

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------
  logic                       seq_start;
  logic [KZ_ALG_W-1:0]        seq_alg;
  logic [3:0]                 seq_bg_set;
  logic [KZ_PAUSE_W-1:0]      seq_pause_cycles;
  logic [KZ_LOG2_W-1:0]       seq_depth_log2;
  logic                       seq_abort;
  logic                       seq_abort_now;
  logic                       seq_transparent;
  kz_pass_e                   seq_pass;
  logic [KZ_PORT_PASS_W-1:0]  seq_port_pass;
  logic                       seq_comp_allowed;
  logic                       seq_abort_pending;
  logic                       seq_risk;
  logic                       sched_content_risk;
  logic                       seq_ucode_we;
  logic                       seq_ucode_comp;
  logic [KZ_UCODE_ADDR_W-1:0] seq_ucode_addr;
  logic [KZ_UCODE_W-1:0]      seq_ucode_data;
  logic                       seq_busy;
  logic                       seq_done;
  logic                       seq_no_end;
  logic                       seq_program_error;
  logic                       seq_pausing;
  logic                       seq_frozen;
  kz_run_cfg_t                run_cfg;
  kz_setup_t                  run_setup;
  logic                       diag_start;
  logic                       diag_session_start;
  logic                       diag_abort;
  logic                       diag_idle;
  kz_diag_status_t            diag_status;
  logic [KZ_NUM_MEMS-1:0]     owned;
  logic [KZ_NUM_MEMS-1:0]     testing;
  logic                           ready;
  logic                           soft_repair;
  logic                           fuse_busy;
  logic [KZ_ERR_W-1:0]            fuse_err_set;
  kz_fuse_status_t                fuse_status;
  kz_bira_sol_t [KZ_NUM_MEMS-1:0] bira_sol;
  kz_repair_t [KZ_NUM_MEMS-1:0]   segment;
  logic                           apb_cmd_valid;
  kz_cmd_e                        apb_cmd;
  kz_setup_t                      apb_setup;
  logic                           apb_ucode_we;
  logic                           apb_ucode_comp;
  logic [KZ_UCODE_ADDR_W-1:0]     apb_ucode_addr;
  logic [KZ_UCODE_W-1:0]          apb_ucode_data;
  logic [KZ_ERR_W-1:0]            apb_err_set;
  logic                           apb_cmd_refused;
  logic                           apb_ucode_refused;
  logic                           apb_owner;
  logic                           run_end;
  logic                           err_event;
  logic                           run_busy;
  kz_bira_ctl_t                   bira_ctl;
  logic [KZ_NUM_MEMS-1:0]         slot_ring_conflict;
  logic                           ring_conflict;

  // A refused ring access in any slot sets one sticky error
  assign ring_conflict = |slot_ring_conflict;

  kz_sched #(
      .MEM_CFG     (MEM_CFG),
      .POWER_BUDGET(POWER_BUDGET)
  ) u_sched (
      .clk_i               (clk_i),
      .rst_ni              (rst_clk_n),
      .wsp_cmd_valid_i     (wsp_cmd_valid),
      .wsp_cmd_i           (wsp_cmd),
      .wsp_setup_i         (wsp_setup),
      .wsp_ucode_we_i      (wsp_ucode_we),
      .wsp_ucode_comp_i    (wsp_ucode_comp),
      .wsp_ucode_addr_i    (wsp_ucode_addr),
      .wsp_ucode_data_i    (wsp_ucode_data),
      .wir_extest_i        (wir_extest),
      .wir_intest_ring_i   (wir_intest_ring),
      .wbr_on_clk_i        (wbr_on_clk),
      .ready_i             (ready),
      .apb_cmd_valid_i     (apb_cmd_valid),
      .apb_cmd_i           (apb_cmd),
      .apb_setup_i         (apb_setup),
      .apb_ucode_we_i      (apb_ucode_we),
      .apb_ucode_comp_i    (apb_ucode_comp),
      .apb_ucode_addr_i    (apb_ucode_addr),
      .apb_ucode_data_i    (apb_ucode_data),
      .apb_err_set_i       (apb_err_set),
      .apb_cmd_refused_o   (apb_cmd_refused),
      .apb_ucode_refused_o (apb_ucode_refused),
      .apb_owner_o         (apb_owner),
      .run_end_o           (run_end),
      .err_event_o         (err_event),
      .bira_ctl_o          (bira_ctl),
      .bira_sol_i          (bira_sol),
      .soft_repair_o       (soft_repair),
      .fuse_busy_i         (fuse_busy),
      .fuse_err_set_i      (fuse_err_set),
      .fuse_status_i       (fuse_status),
      .rom_tested_i        (rom_tested),
      .seq_start_o         (seq_start),
      .seq_alg_o           (seq_alg),
      .seq_bg_set_o        (seq_bg_set),
      .seq_pause_cycles_o  (seq_pause_cycles),
      .seq_depth_log2_o    (seq_depth_log2),
      .seq_abort_o         (seq_abort),
      .seq_abort_now_o     (seq_abort_now),
      .seq_transparent_o   (seq_transparent),
      .seq_pass_o          (seq_pass),
      .seq_port_pass_o     (seq_port_pass),
      .seq_comp_allowed_o  (seq_comp_allowed),
      .seq_abort_pending_i (seq_abort_pending),
      .seq_risk_i          (seq_risk),
      .content_risk_o      (sched_content_risk),
      .seq_ucode_we_o      (seq_ucode_we),
      .seq_ucode_comp_o    (seq_ucode_comp),
      .seq_ucode_addr_o    (seq_ucode_addr),
      .seq_ucode_data_o    (seq_ucode_data),
      .seq_busy_i          (seq_busy),
      .seq_done_i          (seq_done),
      .seq_no_end_i        (seq_no_end),
      .seq_program_error_i (seq_program_error),
      .run_cfg_o           (run_cfg),
      .run_setup_o         (run_setup),
      .ring_conflict_i     (ring_conflict),
      .diag_start_o        (diag_start),
      .diag_session_start_o(diag_session_start),
      .diag_abort_o        (diag_abort),
      .diag_idle_i         (diag_idle),
      .diag_status_i       (diag_status),
      .owned_o             (owned),
      .testing_o           (testing),
      .busy_o              (run_busy),
      .status_o            (status)
  );

  // ---------------------------------------------------------------------------
  // APB3 slave
  // ---------------------------------------------------------------------------
  kz_apb #(
      .ROM_MASK(ROM_MASK)
  ) u_apb (
      .clk_i          (clk_i),
      .rst_ni         (rst_clk_n),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .irq_o          (irq_o),
      .cmd_valid_o    (apb_cmd_valid),
      .cmd_o          (apb_cmd),
      .setup_o        (apb_setup),
      .ucode_we_o     (apb_ucode_we),
      .ucode_comp_o   (apb_ucode_comp),
      .ucode_addr_o   (apb_ucode_addr),
      .ucode_data_o   (apb_ucode_data),
      .err_set_o      (apb_err_set),
      .cmd_refused_i  (apb_cmd_refused),
      .ucode_refused_i(apb_ucode_refused),
      .run_end_i      (run_end),
      .err_event_i    (err_event),
      .apb_owner_i    (apb_owner),
      .status_i       (status),
      .bira_sol_i     (bira_sol),
      .rom_sig_i      (rom_sig)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  kz_op_t  seq_op;
  kz_ctx_t seq_ctx;
  logic    diag_credit;
  logic    diag_stop;

  kz_seq u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_clk_n),
      .start_i        (seq_start),
      .alg_i          (seq_alg),
      .bg_set_i       (seq_bg_set),
      .pause_cycles_i (seq_pause_cycles),
      .depth_log2_i   (seq_depth_log2),
      .session_i      (run_cfg.session),
      .transparent_i  (seq_transparent),
      .pass_i         (seq_pass),
      .port_pass_i    (seq_port_pass),
      .rom_i          (run_cfg.rom),
      .comp_allowed_i (seq_comp_allowed),
      .abort_i        (seq_abort),
      .abort_now_i    (seq_abort_now),
      .stop_i         (diag_stop),
      .credit_i       (diag_credit),
      .ucode_we_i     (seq_ucode_we),
      .ucode_comp_i   (seq_ucode_comp),
      .ucode_addr_i   (seq_ucode_addr),
      .ucode_data_i   (seq_ucode_data),
      .op_o           (seq_op),
      .ctx_o          (seq_ctx),
      .busy_o         (seq_busy),
      .done_o         (seq_done),
      .no_end_o       (seq_no_end),
      .program_error_o(seq_program_error),
      .pausing_o      (seq_pausing),
      .frozen_o       (seq_frozen),
      .abort_pending_o(seq_abort_pending),
      .risk_o         (seq_risk)
  );

  // ---------------------------------------------------------------------------
  // Diagnosis
  // ---------------------------------------------------------------------------
  logic                    grant_valid;
  logic [KZ_MEM_IDX_W-1:0] grant_mem;
  logic [KZ_NUM_MEMS-1:0]  fail_vec;
  logic [KZ_NUM_MEMS-1:0]  comp_fail_vec;
  logic [KZ_NUM_MEMS-1:0]  verdict_vec;
  logic [KZ_TDATA_W-1:0]   grant_syndrome;

  kz_diag #(
      .MEM_CFG(MEM_CFG)
  ) u_diag (
      .clk_i          (clk_i),
      .rst_ni         (rst_clk_n),
      .start_i        (diag_start),
      .session_start_i(diag_session_start),
      .abort_i        (diag_abort),
      .run_cfg_i      (run_cfg),
      .stop_mode_i    (run_setup.stop_mode),
      .stop_count_i   (run_setup.stop_count),
      .op_i           (seq_op),
      .ctx_i          (seq_ctx),
      .seq_pausing_i  (seq_pausing),
      .seq_frozen_i   (seq_frozen),
      .credit_o       (diag_credit),
      .stop_o         (diag_stop),
      .grant_valid_o  (grant_valid),
      .grant_mem_o    (grant_mem),
      .fail_i         (fail_vec),
      .comp_fail_i    (comp_fail_vec),
      .verdict_i      (verdict_vec),
      .syndrome_i     (grant_syndrome),
      .idle_o         (diag_idle),
      .rec_valid_o    (rec_valid),
      .rec_o          (rec),
      .rec_pop_i      (rec_pop),
      .status_o       (diag_status)
  );

  // ---------------------------------------------------------------------------
  // Broadcast bus
  // ---------------------------------------------------------------------------
  kz_op_t                                 slot_op;
  kz_run_cfg_t                            slot_run_cfg;
  logic                                   slot_flush;
  logic [KZ_NUM_MEMS-1:0]                 slot_grant;
  logic [KZ_NUM_MEMS-1:0]                 slot_fail;
  logic [KZ_NUM_MEMS-1:0]                 slot_comp_fail;
  logic [KZ_NUM_MEMS-1:0]                 slot_verdict;
  logic [KZ_NUM_MEMS-1:0][KZ_TDATA_W-1:0] slot_syndrome;

  kz_bus u_bus (
      .clk_i        (clk_i),
      .rst_ni       (rst_clk_n),
      .op_i         (seq_op),
      .run_cfg_i    (run_cfg),
      .flush_i      (diag_session_start),
      .grant_valid_i(grant_valid),
      .grant_mem_i  (grant_mem),
      .op_o         (slot_op),
      .run_cfg_o    (slot_run_cfg),
      .flush_o      (slot_flush),
      .grant_o      (slot_grant),
      .fail_i       (slot_fail),
      .comp_fail_i  (slot_comp_fail),
      .syndrome_i   (slot_syndrome),
      .verdict_i    (slot_verdict),
      .fail_o       (fail_vec),
      .comp_fail_o  (comp_fail_vec),
      .syndrome_o   (grant_syndrome),
      .verdict_o    (verdict_vec)
  );

  // ---------------------------------------------------------------------------
  // Memory slots
  // ---------------------------------------------------------------------------
  for (genvar m = 0; m < KZ_NUM_MEMS; m++) begin : g_slot
    kz_slot #(
        .CFG      (MEM_CFG[m]),
        .INDEX    (m),
        .SIGNATURE(ROM_SIG[m])
    ) u_slot (
        .clk_i            (clk_i),
        .rst_ni           (rst_clk_n),
        .op_i             (slot_op),
        .run_cfg_i        (slot_run_cfg),
        .flush_i          (slot_flush),
        .grant_i          (slot_grant[m]),
        .ready_i          (ready),
        .owned_i          (owned[m]),
        .testing_i        (testing[m]),
        .fail_o           (slot_fail[m]),
        .comp_fail_o      (slot_comp_fail[m]),
        .syndrome_o       (slot_syndrome[m]),
        .verdict_o        (slot_verdict[m]),
        .sys_req_i        (sys_req_i[m]),
        .sys_rdata_o      (sys_rdata_o[m]),
        .lock_o           (lock_o[m]),
        .mem_req_o        (mem_req_o[m]),
        .mem_rdata_i      (mem_rdata_i[m]),
        .sys_port_req_i   (sys_port_req_i[m]),
        .sys_port_rdata_o (sys_port_rdata_o[m]),
        .mem_port_req_o   (mem_port_req_o[m]),
        .mem_port_rdata_i (mem_port_rdata_i[m]),
        .ring_conflict_o  (slot_ring_conflict[m]),
        .bira_ctl_i       (bira_ctl),
        .segment_i        (segment[m]),
        .bira_sol_o       (bira_sol[m]),
        .rom_tested_o     (rom_tested[m]),
        .rom_failed_o     (rom_failed[m]),
        .rom_sig_o        (rom_sig[m]),
        .wbr_clk_i        (wbr_clk),
        .wbr_serial_i     (wbr_serial),
        .wbr_ring_i       (wbr_ring),
        .wbr_access_i     (wbr_access),
        .wbr_si_i         (wbr_chain[m+1]),
        .wbr_so_o         (wbr_chain[m]),
        .wbr_shift_i      (wbr_shift),
        .wbr_capture_in_i (wbr_capture_in),
        .wbr_capture_out_i(wbr_capture_out)
    );
  end

  // ---------------------------------------------------------------------------
  // Repair registers and OTP
  // ---------------------------------------------------------------------------
  kz_fuse #(
      .MEM_CFG(MEM_CFG)
  ) u_fuse (
      .clk_i           (clk_i),
      .rst_ni          (rst_clk_n),
      .otp_rd_o        (otp_rd_o),
      .otp_pgm_o       (otp_pgm_o),
      .otp_addr_o      (otp_addr_o),
      .otp_wdata_o     (otp_wdata_o),
      .otp_rdata_i     (otp_rdata_i),
      .otp_busy_i      (otp_busy_i),
      .soft_repair_i   (soft_repair),
      .fuse_pgm_i      (fuse_pgm),
      .view_sel_valid_i(view_sel_valid),
      .view_sel_i      (view_sel),
      .view_o          (view),
      .run_busy_i      (run_busy),
      .owned_i         (owned),
      .bira_sol_i      (bira_sol),
      .segment_o       (segment),
      .ready_o         (ready),
      .busy_o          (fuse_busy),
      .err_set_o       (fuse_err_set),
      .status_o        (fuse_status)
  );

  // A ROM has no repair segment
  for (genvar m = 0; m < KZ_NUM_MEMS; m++) begin : g_repair
    assign mem_repair_o[m] = ROM_MASK[m] ? '0 : segment[m];
  end

  assign content_risk_o = sched_content_risk;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_KNOWN(a_lock_known, lock_o, clk_i, rst_clk_n)
  `KZ_ASSERT_KNOWN(a_content_risk_known, content_risk_o, clk_i, rst_clk_n)
  `KZ_ASSERT_NEVER(a_test_unowned, |(testing & ~owned), clk_i, rst_clk_n)
  `KZ_ASSERT_NEVER(a_rom_tested_ram, (rom_tested & ~ROM_MASK) != '0, clk_i, rst_clk_n)
  `KZ_ASSERT_NEVER(a_rom_session_mask, run_cfg.rom && ((run_cfg.session_mask & ~ROM_MASK) != '0),
                   clk_i, rst_clk_n)
  `KZ_ASSERT_NEVER(a_rom_failed_go, status.go && ((status.fail_mask & ROM_MASK) != '0), clk_i,
                   rst_clk_n)

  // A ROM reads as tested only once its verdict is in fail_mask. A later run
  // without the ROM clears the fail bit and keeps the tested bit.
  `KZ_ASSERT_NEVER(a_rom_tested_early, (status.rom_tested & ~$past(status.rom_tested)
                   & rom_failed & ~status.fail_mask) != '0, clk_i, rst_clk_n)
  `KZ_ASSERT_NEVER(a_rom_fail_untested, (status.fail_mask & ROM_MASK & ~status.rom_tested) != '0,
                   clk_i, rst_clk_n)

endmodule
