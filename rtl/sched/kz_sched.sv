// =============================================================================
// kz_sched.sv : run control, sessions, ownership and status
// =============================================================================

`include "kz_assert.svh"

module kz_sched
  import kz_pkg::*;
#(
    parameter kz_cluster_cfg_t MEM_CFG      = KZ_DEFAULT_CFG,
    parameter int unsigned     POWER_BUDGET = KZ_DEFAULT_BUDGET
) (
    input logic clk_i,
    input logic rst_ni,

    // Commands from the wrapper serial port
    input logic                            wsp_cmd_valid_i,
    input kz_cmd_e                         wsp_cmd_i,
    input kz_setup_t                       wsp_setup_i,
    input logic                            wsp_ucode_we_i,
    input logic                            wsp_ucode_comp_i,
    input logic      [KZ_UCODE_ADDR_W-1:0] wsp_ucode_addr_i,
    input logic      [     KZ_UCODE_W-1:0] wsp_ucode_data_i,
    input logic                            wir_extest_i,
    input logic                            wir_intest_ring_i,
    input logic                            wbr_on_clk_i,
    input logic                            ready_i,

    // Commands from the APB3 slave
    input  logic                            apb_cmd_valid_i,
    input  kz_cmd_e                         apb_cmd_i,
    input  kz_setup_t                       apb_setup_i,
    input  logic                            apb_ucode_we_i,
    input  logic                            apb_ucode_comp_i,
    input  logic      [KZ_UCODE_ADDR_W-1:0] apb_ucode_addr_i,
    input  logic      [     KZ_UCODE_W-1:0] apb_ucode_data_i,
    input  logic      [       KZ_ERR_W-1:0] apb_err_set_i,
    output logic                            apb_cmd_refused_o,
    output logic                            apb_ucode_refused_o,
    output logic                            apb_owner_o,
    output logic                            run_end_o,
    output logic                            err_event_o,

    // Redundancy analysis and repair path
    output kz_bira_ctl_t                      bira_ctl_o,
    input  kz_bira_sol_t    [KZ_NUM_MEMS-1:0] bira_sol_i,
    output logic                              soft_repair_o,
    input  logic                              fuse_busy_i,
    input  logic            [   KZ_ERR_W-1:0] fuse_err_set_i,
    input  kz_fuse_status_t                   fuse_status_i,

    // ROM compares
    input logic [KZ_NUM_MEMS-1:0] rom_tested_i,

    // Sequencer
    output logic                           seq_start_o,
    output logic     [       KZ_ALG_W-1:0] seq_alg_o,
    output logic     [                3:0] seq_bg_set_o,
    output logic     [     KZ_PAUSE_W-1:0] seq_pause_cycles_o,
    output logic     [      KZ_LOG2_W-1:0] seq_depth_log2_o,
    output logic                           seq_transparent_o,
    output kz_pass_e                       seq_pass_o,
    output logic     [ KZ_PORT_PASS_W-1:0] seq_port_pass_o,
    output logic                           seq_comp_allowed_o,
    output logic                           seq_abort_o,
    output logic                           seq_abort_now_o,
    output logic                           seq_ucode_we_o,
    output logic                           seq_ucode_comp_o,
    output logic     [KZ_UCODE_ADDR_W-1:0] seq_ucode_addr_o,
    output logic     [     KZ_UCODE_W-1:0] seq_ucode_data_o,
    input  logic                           seq_busy_i,
    input  logic                           seq_done_i,
    input  logic                           seq_no_end_i,
    input  logic                           seq_program_error_i,
    input  logic                           seq_abort_pending_i,
    input  logic                           seq_risk_i,

    // Run configuration
    output kz_run_cfg_t run_cfg_o,
    output kz_setup_t   run_setup_o,

    // Boundary register ring access refused
    input logic ring_conflict_i,

    // Diagnosis
    output logic            diag_start_o,
    output logic            diag_session_start_o,
    output logic            diag_abort_o,
    input  logic            diag_idle_i,
    input  kz_diag_status_t diag_status_i,

    // Memory ownership and status
    output logic       [KZ_NUM_MEMS-1:0] owned_o,
    output logic       [KZ_NUM_MEMS-1:0] testing_o,
    output logic                         busy_o,
    output logic                         content_risk_o,
    output kz_status_t                   status_o
);

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------
  // A RUN accepted in cycle 0 raises diag_start_o in cycle 1 (PLAN, while the
  // first session is closed and its depth computed) and seq_start_o in cycle
  // 2, so kz_diag is cleared before the first op. RUN covers every session,
  // and both passes of each session of a transparent run, and DRAIN waits
  // for the fail pipeline after the last one.
  typedef enum logic [2:0] {
    SCHED_IDLE    = 3'd0,
    SCHED_PLAN    = 3'd1,
    SCHED_RUN     = 3'd2,
    SCHED_DRAIN   = 3'd3,
    SCHED_VERDICT = 3'd4
  } sched_state_e;

  // The sequencer reports done one cycle after its last op, and a final write
  // is then still in the forward pipeline. The drain lasts at least
  // DRAIN_SKIP cycles, so ownership and testing_o hold until that write has
  // reached the memory pins.
  localparam int unsigned DRAIN_SKIP = KZ_MEM_CYCLE - 1;
  localparam int unsigned DRAIN_SKIP_W = $clog2(DRAIN_SKIP + 1);

  // A raw run stays busy until the analyzers hold their final verdict
  localparam int unsigned VERDICT_W = $clog2(KZ_BIRA_VERDICT_LAT + 1);

  localparam logic [KZ_NUM_MEMS-1:0] ROMS = kz_rom_mask(MEM_CFG);
  localparam logic HAS_ROMS = (ROMS != '0);

  sched_state_e                       state_q;
  sched_state_e                       state_d;
  logic         [   DRAIN_SKIP_W-1:0] skip_q;
  logic         [   DRAIN_SKIP_W-1:0] skip_d;
  logic         [      VERDICT_W-1:0] verdict_wait_q;
  logic         [      VERDICT_W-1:0] verdict_wait_d;
  kz_bira_ctl_t                       bira_ctl_q;
  kz_bira_ctl_t                       bira_ctl_d;
  kz_setup_t                          setup_q;
  kz_setup_t                          setup_d;
  kz_run_cfg_t                        run_cfg_q;
  kz_run_cfg_t                        run_cfg_d;
  logic         [      KZ_LOG2_W-1:0] depth_log2_q;
  logic         [      KZ_LOG2_W-1:0] depth_log2_d;
  logic                               seq_start_q;
  logic                               mask_apply_q;
  logic                               content_risk_q;
  logic                               seq_start_d;
  logic                               seq_abort_q;
  logic                               seq_abort_d;
  logic                               seq_abort_now_q;
  logic                               seq_abort_now_d;
  kz_pass_e                           pass_q;
  kz_pass_e                           pass_d;
  logic                               diag_start_q;
  logic                               diag_start_d;
  logic                               diag_abort_q;
  logic                               diag_abort_d;
  logic                               ucode_we_q;
  logic                               ucode_comp_q;
  logic         [KZ_UCODE_ADDR_W-1:0] ucode_addr_q;
  logic         [     KZ_UCODE_W-1:0] ucode_data_q;
  logic         [    KZ_NUM_MEMS-1:0] owned_q;
  logic         [    KZ_NUM_MEMS-1:0] owned_d;
  logic                               owner_apb_q;
  logic                               owner_apb_d;
  logic         [    KZ_NUM_MEMS-1:0] testing_q;
  logic         [    KZ_NUM_MEMS-1:0] testing_d;
  logic                               release_pending_q;
  logic                               release_pending_d;
  logic                               done_q;
  logic                               done_d;
  logic                               go_q;
  logic                               go_d;
  logic                               aborted_q;
  logic                               aborted_d;
  logic         [       KZ_ERR_W-1:0] errors_q;
  logic         [       KZ_ERR_W-1:0] errors_d;
  logic         [     KZ_CYCLE_W-1:0] run_cycles_q;
  logic         [     KZ_CYCLE_W-1:0] run_cycles_d;
  logic                               serial_q;
  logic                               saturated_q;
  logic                               wbr_on_wrck_q;

  // ---------------------------------------------------------------------------
  // Command decode
  // ---------------------------------------------------------------------------
  logic                               busy;
  logic                               serial_mode;
  logic                               serial_rise;
  logic                               wsp_run;
  logic                               apb_run;
  logic                               wsp_release;
  logic                               apb_release;
  logic                               wsp_release_refused;
  logic                               apb_release_refused;
  logic                               abort_request;
  logic                               release_request;
  logic                               repair_request;
  logic                               clear_request;
  logic                               wsp_ucode_write;
  logic                               apb_ucode_write;
  logic                               wsp_owns;
  logic                               apb_owns;

  assign busy = (state_q != SCHED_IDLE);
  assign serial_mode = wir_extest_i | wir_intest_ring_i;
  assign serial_rise = serial_mode & ~serial_q;

  assign wsp_owns = (owned_q != '0) & ~owner_apb_q;
  assign apb_owns = (owned_q != '0) & owner_apb_q;

  assign wsp_run = wsp_cmd_valid_i & (wsp_cmd_i == KZ_CMD_RUN);
  assign apb_run = apb_cmd_valid_i & (apb_cmd_i == KZ_CMD_RUN);

  // A WS_BYPASS update is routine on a daisy chain, so only an explicit
  // release from the wrong port is flagged.
  assign wsp_release = wsp_cmd_valid_i & (wsp_cmd_i inside {KZ_CMD_RELEASE, KZ_CMD_BYPASS});
  assign apb_release = apb_cmd_valid_i & (apb_cmd_i == KZ_CMD_RELEASE);
  assign wsp_release_refused = wsp_cmd_valid_i & (wsp_cmd_i == KZ_CMD_RELEASE) & apb_owns;
  assign apb_release_refused = apb_release & wsp_owns;
  assign release_request = wsp_release & ~apb_owns | apb_release & ~wsp_owns;

  assign abort_request = wsp_cmd_valid_i & (wsp_cmd_i == KZ_CMD_ABORT) |
                         apb_cmd_valid_i & (apb_cmd_i == KZ_CMD_ABORT);
  assign repair_request = wsp_cmd_valid_i & (wsp_cmd_i == KZ_CMD_SOFT_REPAIR) |
                          apb_cmd_valid_i & (apb_cmd_i == KZ_CMD_SOFT_REPAIR);
  assign clear_request = wsp_cmd_valid_i & (wsp_cmd_i == KZ_CMD_CLEAR) |
                         apb_cmd_valid_i & (apb_cmd_i == KZ_CMD_CLEAR);

  // The WSP wins a microcode write in the same cycle
  assign wsp_ucode_write = wsp_ucode_we_i & ~busy;
  assign apb_ucode_write = apb_ucode_we_i & ~busy & ~wsp_ucode_we_i;

  // ---------------------------------------------------------------------------
  // Start checks
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic busy;
    logic mask;
    logic alg;
    logic not_ready;
    logic owner;
    logic transp;
  } refuse_t;

  refuse_t   wsp_refuse;
  refuse_t   apb_refuse;
  logic      wsp_accept;
  logic      apb_accept;
  logic      accept;
  kz_setup_t start_setup;
  logic      abort_run;
  logic      abort_now;

  // The checks read only part of the setup
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic has_companions(input kz_setup_t setup);
    return KZ_ALG_COMPANION[setup.alg] | (setup.alg == '0) & setup.companions;
  endfunction

  // The analyzers take primary reads only, so a ROM algorithm with companions
  // is refused where they run. Algorithm 0 is refused later by the sequencer,
  // at the first companion it meets.
  function automatic refuse_t start_checks(input kz_setup_t setup, input logic busy_now,
                                           input logic not_ready, input logic other_owns);
    refuse_t refuse;
    refuse.busy      = busy_now;
    refuse.mask      = (setup.mem_mask == '0);
    refuse.alg       = (setup.alg >= KZ_ALG_W'(KZ_NUM_ALGS)) |
                       KZ_ALG_COMPANION[setup.alg] & (setup.raw | setup.spare_region);
    refuse.not_ready = not_ready;
    refuse.owner     = other_owns;
    refuse.transp    = setup.transparent & (~KZ_ALG_TRANSPARENT[setup.alg] |
                                            has_companions(setup) |
                                            (setup.bg_set[3:1] != '0) | setup.raw |
                                            setup.spare_region | setup.record_en |
                                            (setup.stop_mode != KZ_STOP_NONE));
    return refuse;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    logic not_ready;
    // The mux reports on a falling clk_i edge, so its state is taken one
    // cycle late to keep it off the APB response path. The WIR level already
    // refuses every start before the mux leaves clk_i.
    not_ready = ~ready_i | wbr_on_wrck_q | serial_mode;
    wsp_refuse = start_checks(wsp_setup_i, busy | fuse_busy_i, not_ready, apb_owns);
    apb_refuse = start_checks(apb_setup_i, busy | fuse_busy_i | wsp_run, not_ready, wsp_owns);
  end

  assign wsp_accept = wsp_run & (wsp_refuse == '0);
  assign apb_accept = apb_run & (apb_refuse == '0);
  assign accept = wsp_accept | apb_accept;
  assign start_setup = wsp_run ? wsp_setup_i : apb_setup_i;

  // Abort causes. The sequencer defers a command abort in the test pass of a
  // transparent run, but a serial abort or a program fault stops issue at
  // once.
  logic program_fault;

  assign program_fault = seq_no_end_i | seq_program_error_i;
  assign abort_run     = busy & (abort_request | serial_rise | program_fault);
  assign abort_now     = abort_run & (serial_rise | program_fault);

  // ---------------------------------------------------------------------------
  // Session planning
  // ---------------------------------------------------------------------------
  logic [    KZ_SESSION_W:0] plan_index;
  logic [   KZ_NUM_MEMS-1:0] plan_mask;
  logic [KZ_PORT_PASS_W-1:0] plan_pass;
  logic                      plan_rom;
  logic [     KZ_LOG2_W-1:0] plan_log2;
  logic                      plan_ready;
  logic                      plan_exists;
  logic [    KZ_SESSION_W:0] plan_count;

  assign plan_index = (state_q == SCHED_PLAN) ? '0 : {1'b0, run_cfg_q.session} + 1'b1;

  kz_sched_plan #(
      .MEM_CFG     (MEM_CFG),
      .POWER_BUDGET(POWER_BUDGET)
  ) u_plan (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (accept),
      .mask_i        (start_setup.mem_mask),
      .budget_i      (start_setup.budget),
      .companions_i  (has_companions(start_setup)),
      .spare_region_i(start_setup.spare_region),
      .index_i       (plan_index),
      .session_mask_o(plan_mask),
      .session_pass_o(plan_pass),
      .session_rom_o (plan_rom),
      .session_log2_o(plan_log2),
      .ready_o       (plan_ready),
      .exists_o      (plan_exists),
      .count_o       (plan_count)
  );

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------
  logic seq_finished;
  logic fails_in;
  logic run_end;
  logic restart;
  logic next_pass;
  logic next_session;
  logic test_pass;

  assign seq_finished = (skip_q == '0) & ~seq_busy_i & diag_idle_i;
  assign fails_in = (state_q == SCHED_DRAIN) & seq_finished;
  assign run_end = fails_in & ~run_cfg_q.raw | (state_q == SCHED_VERDICT) & (verdict_wait_q == '0);

  // The next pass or session starts from the done cycle of the sequencer
  // without waiting for the fails of the last one, which kz_diag keeps in
  // order. A transparent session restarts once for its test pass, and a ROM
  // session has one pass in every run.
  assign restart = (state_q == SCHED_RUN) & seq_done_i & ~abort_run & ~aborted_q &
                   ~diag_status_i.stopped;
  assign next_pass = restart & setup_q.transparent & ~run_cfg_q.rom & (pass_q == KZ_PASS_PREDICT);
  assign next_session = restart & ~next_pass & plan_exists;
  assign test_pass = (state_q == SCHED_RUN) & (pass_q == KZ_PASS_TEST);

  always_comb begin
    state_d         = state_q;
    skip_d          = skip_q;
    verdict_wait_d  = verdict_wait_q;
    setup_d         = setup_q;
    run_cfg_d       = run_cfg_q;
    depth_log2_d    = depth_log2_q;
    pass_d          = pass_q;
    seq_start_d     = 1'b0;
    seq_abort_d     = 1'b0;
    seq_abort_now_d = 1'b0;
    diag_start_d    = 1'b0;
    diag_abort_d    = abort_run;

    unique case (state_q)
      SCHED_IDLE: begin
        if (accept) begin
          state_d                = SCHED_PLAN;
          setup_d                = start_setup;
          pass_d                 = KZ_PASS_PREDICT;
          run_cfg_d.rom          = 1'b0;
          run_cfg_d.companions   = has_companions(start_setup);
          run_cfg_d.port_pass    = '0;
          run_cfg_d.transparent  = start_setup.transparent;
          run_cfg_d.order        = start_setup.order;
          run_cfg_d.raw          = start_setup.raw;
          run_cfg_d.spare_region = start_setup.spare_region;
          run_cfg_d.record_en    = start_setup.record_en;
          run_cfg_d.session_mask = '0;
          run_cfg_d.session      = '0;
          diag_start_d           = 1'b1;
        end
      end

      // An abort this early never reaches the sequencer, which has not
      // started yet, so the run drops straight into the drain.
      SCHED_PLAN: begin
        run_cfg_d.rom          = HAS_ROMS & plan_rom;
        run_cfg_d.session_mask = plan_mask;
        run_cfg_d.port_pass    = plan_pass;
        depth_log2_d           = plan_log2;
        skip_d                 = DRAIN_SKIP_W'(DRAIN_SKIP);
        if (abort_run) begin
          state_d = SCHED_DRAIN;
        end else begin
          state_d     = SCHED_RUN;
          seq_start_d = 1'b1;
        end
      end

      SCHED_RUN: begin
        seq_abort_d     = abort_run & ~abort_now & ~seq_done_i;
        seq_abort_now_d = abort_now & ~seq_done_i;
        if (next_pass) begin
          pass_d      = KZ_PASS_TEST;
          seq_start_d = 1'b1;
        end else if (next_session) begin
          run_cfg_d.rom          = HAS_ROMS & plan_rom;
          run_cfg_d.session_mask = plan_mask;
          run_cfg_d.session      = plan_index[KZ_SESSION_W-1:0];
          run_cfg_d.port_pass    = plan_pass;
          depth_log2_d           = plan_log2;
          pass_d                 = KZ_PASS_PREDICT;
          seq_start_d            = 1'b1;
        end else if (seq_done_i) begin
          state_d = SCHED_DRAIN;
        end
      end

      SCHED_DRAIN: begin
        if (skip_q != '0) begin
          skip_d = skip_q - 1'b1;
        end
        if (seq_finished) begin
          state_d        = run_cfg_q.raw ? SCHED_VERDICT : SCHED_IDLE;
          verdict_wait_d = VERDICT_W'(KZ_BIRA_VERDICT_LAT - 1);
        end
      end

      SCHED_VERDICT: begin
        if (verdict_wait_q != '0) begin
          verdict_wait_d = verdict_wait_q - 1'b1;
        end else begin
          state_d = SCHED_IDLE;
        end
      end

      default: state_d = SCHED_IDLE;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Analyzer events
  // ---------------------------------------------------------------------------
  // start follows the accepted run by one cycle with the run's flags. finish
  // comes when the last read of the last session has passed the collars. The
  // mask keeps its ROMs, which have no analyzer, because their collars clear
  // the signature and the tested bit on this start.
  always_comb begin
    bira_ctl_d          = bira_ctl_q;
    bira_ctl_d.start    = 1'b0;
    bira_ctl_d.finish   = fails_in;
    bira_ctl_d.complete = fails_in & ~aborted_q & ~abort_run & ~diag_status_i.stopped;
    if (accept) begin
      bira_ctl_d.start        = 1'b1;
      bira_ctl_d.transparent  = start_setup.transparent;
      bira_ctl_d.raw          = start_setup.raw;
      bira_ctl_d.spare_region = start_setup.spare_region;
      bira_ctl_d.mask         = start_setup.mem_mask;
    end
  end

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------
  logic release_apply;

  assign release_apply     = (release_request | release_pending_q) & (~busy | run_end);
  assign release_pending_d = (release_request | release_pending_q) & busy & ~run_end;

  always_comb begin
    owned_d     = owned_q;
    owner_apb_d = owner_apb_q;
    if (accept) begin
      owned_d     = owned_q | start_setup.mem_mask;
      owner_apb_d = apb_accept;
    end else if (release_apply) begin
      owned_d = '0;
    end
  end

  // A session's mask is applied to the slots two cycles after its sequencer
  // start. The pass-end op that follows the last op of the previous session
  // by one cycle must still find that session's memories testing, and the
  // first op of the new one is then still four cycles from the slots.
  always_comb begin
    testing_d = testing_q;
    if (state_d == SCHED_IDLE) begin
      testing_d = '0;
    end else if (mask_apply_q) begin
      testing_d = run_cfg_q.session_mask;
    end
  end

  // ---------------------------------------------------------------------------
  // Run result
  // ---------------------------------------------------------------------------
  logic fail_seen;

  assign fail_seen = |(diag_status_i.fail_mask & setup_q.mem_mask);

  always_comb begin
    done_d       = done_q;
    go_d         = go_q;
    aborted_d    = aborted_q | abort_run;
    run_cycles_d = run_cycles_q;

    if (accept) begin
      done_d       = 1'b0;
      go_d         = 1'b0;
      aborted_d    = 1'b0;
      run_cycles_d = KZ_CYCLE_W'(1'b1);
    end else if (busy && run_cycles_q != '1) begin
      run_cycles_d = run_cycles_q + 1'b1;
    end

    if (run_end) begin
      done_d = 1'b1;
      go_d   = ~fail_seen & ~aborted_d & ~diag_status_i.stopped;
    end
  end

  // ---------------------------------------------------------------------------
  // Sticky errors
  // ---------------------------------------------------------------------------
  // The saturation flag is taken on its rising edge, so a clear still takes
  // effect while a counter holds its maximum.
  logic [KZ_ERR_W-1:0] errors_set;
  logic [KZ_ERR_W-1:0] errors_in;

  refuse_t refused;
  logic    release_refused;

  assign refused         = (wsp_run ? wsp_refuse : '0) | (apb_run ? apb_refuse : '0);
  assign release_refused = wsp_release_refused | apb_release_refused;

  always_comb begin
    errors_set                         = '0;
    errors_set[KZ_ERR_START_BUSY]      = refused.busy;
    errors_set[KZ_ERR_START_MASK]      = refused.mask;
    errors_set[KZ_ERR_START_ALG]       = refused.alg;
    errors_set[KZ_ERR_START_NOT_READY] = refused.not_ready;
    errors_set[KZ_ERR_UCODE_BUSY]      = wsp_ucode_we_i & busy | apb_ucode_we_i & ~apb_ucode_write;
    errors_set[KZ_ERR_NO_END]          = busy & seq_no_end_i;
    errors_set[KZ_ERR_SERIAL_ABORT]    = busy & serial_rise;
    errors_set[KZ_ERR_SATURATED]       = diag_status_i.saturated & ~saturated_q;
    errors_set[KZ_ERR_CMD_REFUSED]     = refused.owner | release_refused;
    errors_set[KZ_ERR_START_TRANSP]    = refused.transp;
    errors_set[KZ_ERR_RING_CONFLICT]   = ring_conflict_i;
    errors_set[KZ_ERR_PROGRAM]         = busy & seq_program_error_i;
  end

  assign errors_in = errors_set | fuse_err_set_i | apb_err_set_i;
  assign errors_d  = (clear_request ? '0 : errors_q) | errors_in;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= SCHED_IDLE;
      skip_q            <= '0;
      verdict_wait_q    <= '0;
      bira_ctl_q        <= '0;
      setup_q           <= '0;
      run_cfg_q         <= '0;
      depth_log2_q      <= '0;
      seq_start_q       <= 1'b0;
      mask_apply_q      <= 1'b0;
      content_risk_q    <= 1'b0;
      seq_abort_q       <= 1'b0;
      seq_abort_now_q   <= 1'b0;
      pass_q            <= KZ_PASS_PREDICT;
      diag_start_q      <= 1'b0;
      diag_abort_q      <= 1'b0;
      ucode_we_q        <= 1'b0;
      ucode_comp_q      <= 1'b0;
      ucode_addr_q      <= '0;
      ucode_data_q      <= '0;
      owned_q           <= '0;
      owner_apb_q       <= 1'b0;
      testing_q         <= '0;
      release_pending_q <= 1'b0;
      done_q            <= 1'b0;
      go_q              <= 1'b0;
      aborted_q         <= 1'b0;
      errors_q          <= '0;
      run_cycles_q      <= '0;
      serial_q          <= 1'b0;
      saturated_q       <= 1'b0;
      wbr_on_wrck_q     <= 1'b0;
    end else begin
      state_q           <= state_d;
      skip_q            <= skip_d;
      verdict_wait_q    <= verdict_wait_d;
      bira_ctl_q        <= bira_ctl_d;
      setup_q           <= setup_d;
      run_cfg_q         <= run_cfg_d;
      depth_log2_q      <= depth_log2_d;
      seq_start_q       <= seq_start_d;
      mask_apply_q      <= seq_start_q;
      content_risk_q    <= seq_risk_i & (state_d != SCHED_IDLE);
      seq_abort_q       <= seq_abort_d;
      seq_abort_now_q   <= seq_abort_now_d;
      pass_q            <= pass_d;
      diag_start_q      <= diag_start_d;
      diag_abort_q      <= diag_abort_d;
      ucode_we_q        <= wsp_ucode_write | apb_ucode_write;
      ucode_comp_q      <= wsp_ucode_we_i ? wsp_ucode_comp_i : apb_ucode_comp_i;
      ucode_addr_q      <= wsp_ucode_we_i ? wsp_ucode_addr_i : apb_ucode_addr_i;
      ucode_data_q      <= wsp_ucode_we_i ? wsp_ucode_data_i : apb_ucode_data_i;
      owned_q           <= owned_d;
      owner_apb_q       <= owner_apb_d;
      testing_q         <= testing_d;
      release_pending_q <= release_pending_d;
      done_q            <= done_d;
      go_q              <= go_d;
      aborted_q         <= aborted_d;
      errors_q          <= errors_d;
      run_cycles_q      <= run_cycles_d;
      serial_q          <= serial_mode;
      saturated_q       <= diag_status_i.saturated;
      wbr_on_wrck_q     <= ~wbr_on_clk_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign seq_start_o = seq_start_q;
  assign seq_alg_o = setup_q.alg;
  assign seq_bg_set_o = setup_q.bg_set;
  assign seq_pause_cycles_o = setup_q.pause_cycles;
  assign seq_depth_log2_o = depth_log2_q;
  assign seq_transparent_o = setup_q.transparent & ~run_cfg_q.rom;
  assign seq_pass_o = pass_q;
  assign seq_port_pass_o = run_cfg_q.port_pass;
  assign seq_comp_allowed_o = run_cfg_q.companions & ~run_cfg_q.raw & ~run_cfg_q.spare_region;
  assign seq_abort_o = seq_abort_q;
  assign seq_abort_now_o = seq_abort_now_q;
  assign seq_ucode_we_o = ucode_we_q;
  assign seq_ucode_comp_o = ucode_comp_q;
  assign seq_ucode_addr_o = ucode_addr_q;
  assign seq_ucode_data_o = ucode_data_q;
  assign run_cfg_o = run_cfg_q;
  assign run_setup_o = setup_q;
  assign diag_start_o = diag_start_q;
  assign diag_session_start_o = diag_start_q;
  assign diag_abort_o = diag_abort_q;
  assign owned_o = owned_q;
  assign testing_o = testing_q;
  assign busy_o = busy;
  assign content_risk_o = content_risk_q;
  assign bira_ctl_o = bira_ctl_q;
  assign soft_repair_o = repair_request;
  assign apb_owner_o = apb_owns;
  assign run_end_o = run_end;
  assign err_event_o = (errors_in != '0);

  // Not gated with apb_cmd_valid_i, because kz_apb samples it only in the
  // cycle of its own command strobe
  always_comb begin
    unique case (apb_cmd_i)
      KZ_CMD_RUN:     apb_cmd_refused_o = (apb_refuse != '0);
      KZ_CMD_RELEASE: apb_cmd_refused_o = wsp_owns;
      default:        apb_cmd_refused_o = 1'b0;
    endcase
  end

  assign apb_ucode_refused_o = busy | wsp_ucode_we_i;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  // A serial abort of a test pass leaves the session's memories undefined
  logic [KZ_NUM_MEMS-1:0] lost_set;

  assign lost_set = (serial_rise & test_pass) ? run_cfg_q.session_mask : '0;

  kz_sched_status #(
      .MEM_CFG(MEM_CFG)
  ) u_status (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .owned_i        (owned_q),
      .busy_i         (busy),
      .done_i         (done_q),
      .go_i           (go_q),
      .aborted_i      (aborted_q),
      .ready_i        (ready_i),
      .wbr_on_wrck_i  (wbr_on_wrck_q),
      .errors_i       (errors_q),
      .run_cycles_i   (run_cycles_q),
      .session_i      (run_cfg_q.session),
      .session_count_i(plan_count),
      .transparent_i  (setup_q.transparent),
      .rom_session_i  (run_cfg_q.rom),
      .rom_tested_i   (rom_tested_i),
      .abort_pending_i(seq_abort_pending_i),
      .content_risk_i (content_risk_q),
      .clear_i        (clear_request),
      .run_mask_i     (setup_q.mem_mask),
      .lost_set_i     (lost_set),
      .diag_status_i  (diag_status_i),
      .fuse_status_i  (fuse_status_i),
      .bira_sol_i     (bira_sol_i),
      .status_o       (status_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_NEVER(a_testing_unowned, |(testing_q & ~owned_q), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_testing_outside, |(testing_q & ~setup_q.mem_mask), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_start_seq_busy, seq_start_q & seq_busy_i, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_start_state, seq_start_d & ~(state_q inside {SCHED_PLAN, SCHED_RUN}), clk_i,
                   rst_ni)
  `KZ_ASSERT_NEVER(a_start_aborted, seq_start_d & (abort_run | aborted_q), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_plan_late, seq_start_d & ~next_pass & ~plan_ready, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_session_empty, seq_start_d & ~next_pass & (plan_mask == '0), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_pass_normal, (pass_q == KZ_PASS_TEST) & ~setup_q.transparent, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_two_aborts, seq_abort_q & seq_abort_now_q, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_ucode_busy, ucode_we_q & seq_busy_i, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_two_starts, wsp_accept & apb_accept, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_start_empty, accept & (start_setup.mem_mask == '0), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_two_owners, accept & (owned_q != '0) & (owner_apb_q != apb_accept), clk_i,
                   rst_ni)
  `KZ_ASSERT(a_end_drained, ~(busy & (state_d == SCHED_IDLE)) | ~seq_busy_i & diag_idle_i, clk_i,
             rst_ni)
  `KZ_ASSERT(a_testing_busy, (testing_q == '0) | busy, clk_i, rst_ni)
  `KZ_ASSERT(a_session_planned, (state_q != SCHED_RUN) | ({1'b0, run_cfg_q.session} < plan_count),
             clk_i, rst_ni)
  `KZ_ASSERT(a_comp_run, ~seq_comp_allowed_o | run_cfg_q.companions & ~run_cfg_q.transparent,
             clk_i, rst_ni)

  // A session holds ROMs alone or RAMs alone, and a ROM session has one pass
  // on port 0
  `KZ_ASSERT(a_rom_session_roms, ~run_cfg_q.rom | ((run_cfg_q.session_mask & ~ROMS) == '0), clk_i,
             rst_ni)
  `KZ_ASSERT(a_ram_session_rams, run_cfg_q.rom | ((run_cfg_q.session_mask & ROMS) == '0), clk_i,
             rst_ni)
  `KZ_ASSERT(a_rom_session_pass,
             ~run_cfg_q.rom | (pass_q == KZ_PASS_PREDICT) & (run_cfg_q.port_pass == '0), clk_i,
             rst_ni)
  `KZ_ASSERT_NEVER(a_rom_test_pass, seq_start_d & run_cfg_d.rom & (pass_d == KZ_PASS_TEST), clk_i,
                   rst_ni)
  `KZ_ASSERT_NEVER(a_rom_before_ram, seq_start_d & run_cfg_q.rom & ~run_cfg_d.rom, clk_i, rst_ni)
  `KZ_ASSERT(a_rom_cluster, ~run_cfg_q.rom | HAS_ROMS, clk_i, rst_ni)
  `KZ_ASSERT(a_rom_plan, ~run_cfg_q.rom | (state_q != SCHED_PLAN), clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(a_outputs_known, {seq_start_o, seq_abort_o, seq_abort_now_o, seq_pass_o,
                                     seq_port_pass_o, seq_comp_allowed_o, diag_start_o,
                                     diag_abort_o, owned_o, testing_o, run_end_o}, clk_i, rst_ni)
  `KZ_COVER(c_next_session, next_session, clk_i, rst_ni)
  `KZ_COVER(c_next_pass, next_pass, clk_i, rst_ni)
  `KZ_COVER(c_test_lost, lost_set != '0, clk_i, rst_ni)
  `KZ_COVER(c_apb_start, apb_accept, clk_i, rst_ni)
  `KZ_COVER(c_rom_session, seq_start_d & run_cfg_d.rom, clk_i, rst_ni)

endmodule
