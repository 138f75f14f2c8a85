// =============================================================================
// kz_sched_props.sv : ownership and transparent run properties of kz_sched
// =============================================================================

`include "kz_assert.svh"

module kz_sched_props
  import kz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Sequencer and diagnosis
    input logic seq_start_o,
    input logic seq_busy_i,
    input logic seq_done_i,
    input logic seq_no_end_i,
    input logic diag_idle_i,

    // Ownership
    input logic                   busy,
    input logic                   verdict,
    input logic                   accept,
    input logic                   run_end,
    input logic [KZ_NUM_MEMS-1:0] start_mask,
    input logic [KZ_NUM_MEMS-1:0] owned_q,
    input logic [KZ_NUM_MEMS-1:0] owned_d,
    input logic [KZ_NUM_MEMS-1:0] testing_o,
    input logic [KZ_NUM_MEMS-1:0] run_mask,
    input logic [KZ_NUM_MEMS-1:0] session_mask,

    // Session planner
    input logic                   plan_sum_valid,
    input logic [KZ_NUM_MEMS-1:0] plan_pending,
    input logic [KZ_NUM_MEMS-1:0] plan_left,
    input logic [KZ_NUM_MEMS-1:0] plan_run_mask,
    input logic [ KZ_SESSION_W:0] plan_count,

    // Start checks
    input logic      wsp_run,
    input logic      apb_run,
    input logic      wsp_accept,
    input logic      apb_accept,
    input kz_setup_t wsp_setup,
    input kz_setup_t apb_setup,
    input logic      transp_error,

    // Passes
    input logic                        run_state,
    input logic                        transparent,
    input logic                        cfg_transparent,
    input logic                        bira_transparent,
    input kz_pass_e                    pass_q,
    input kz_pass_e                    pass_d,
    input logic                        seq_start_d,
    input logic     [ KZ_NUM_MEMS-1:0] session_mask_d,
    input logic     [KZ_SESSION_W-1:0] session_q,
    input logic     [KZ_SESSION_W-1:0] session_d,
    input logic     [   KZ_LOG2_W-1:0] depth_log2_q,
    input logic     [   KZ_LOG2_W-1:0] depth_log2_d,
    input logic                        aborted_q,
    input logic                        abort_run,

    // Aborts
    input logic abort_request,
    input logic serial_rise,
    input logic seq_abort_d,
    input logic seq_abort_now_d,

    // Content loss
    input logic                   clear_request,
    input logic [KZ_NUM_MEMS-1:0] fail_mask,
    input logic [KZ_NUM_MEMS-1:0] fail_mask_q,
    input logic [KZ_NUM_MEMS-1:0] lost_q,
    input logic [KZ_NUM_MEMS-1:0] lost_d
);

  localparam int unsigned PLAN_W = KZ_SESSION_W + 2;

  // Setups that cannot run transparently, written out apart from the RTL.
  // The check reads only part of the setup.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic transparent_refused(input kz_setup_t setup);
    logic alg_ok;
    logic bg_ok;
    alg_ok = (setup.alg == 4'd1) || (setup.alg == 4'd2) || (setup.alg == 4'd3) ||
             (setup.alg == 4'd4);
    bg_ok  = (setup.bg_set == 4'd0) || (setup.bg_set == 4'd1);
    return setup.transparent && (!alg_ok || !bg_ok || setup.raw || setup.spare_region ||
                                 setup.record_en || (setup.stop_mode != KZ_STOP_NONE));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic                   seq_busy_q;
  logic                   seq_start_q;
  logic                   seq_done_q;
  logic                   diag_idle_q;
  logic [KZ_NUM_MEMS-1:0] taken;
  logic [KZ_NUM_MEMS-1:0] dropped;

  assign taken   = owned_d & ~owned_q;
  assign dropped = owned_q & ~owned_d;

  // ---------------------------------------------------------------------------
  // Sequencer and diagnosis
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_busy_q  <= 1'b0;
      seq_start_q <= 1'b0;
      seq_done_q  <= 1'b0;
      diag_idle_q <= 1'b1;
    end else begin
      seq_busy_q  <= seq_busy_i;
      seq_start_q <= seq_start_o;
      seq_done_q  <= seq_done_i;
      diag_idle_q <= diag_idle_i;
    end
  end

  `KZ_ASSUME(e_seq_rise, !seq_busy_i || seq_busy_q || seq_start_q, clk_i, rst_ni)
  `KZ_ASSUME(e_seq_done, !seq_done_i || seq_busy_i, clk_i, rst_ni)
  `KZ_ASSUME(e_seq_after_done, !seq_done_q || !seq_busy_i, clk_i, rst_ni)
  `KZ_ASSUME(e_seq_no_end, !seq_no_end_i || seq_done_i, clk_i, rst_ni)
  `KZ_ASSUME(e_diag_wake, diag_idle_i || !diag_idle_q || seq_busy_i, clk_i, rst_ni)

  // The sequencer is started and runs only inside a run
  `KZ_ASSERT(a_seq_in_run, !(seq_busy_i || seq_busy_q || seq_start_q) || busy, clk_i, rst_ni)
  `KZ_ASSERT(a_verdict_quiet, !verdict || (diag_idle_q && !seq_busy_q && !seq_start_q), clk_i,
             rst_ni)

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------
  `KZ_ASSERT(a_owned_taken, (taken == '0) || (accept && ((taken & ~start_mask) == '0)), clk_i,
             rst_ni)
  `KZ_ASSERT(a_owned_dropped, (dropped == '0) || !busy || run_end, clk_i, rst_ni)
  `KZ_ASSERT(a_owned_all, (dropped == '0) || (owned_d == '0), clk_i, rst_ni)
  `KZ_ASSERT(a_testing_owned, (testing_o & ~owned_q) == '0, clk_i, rst_ni)
  `KZ_ASSERT(a_run_owned, !busy || ((run_mask & ~owned_q) == '0), clk_i, rst_ni)
  `KZ_ASSERT(a_session_in_run, (session_mask & ~run_mask) == '0, clk_i, rst_ni)
  `KZ_ASSERT(a_plan_run_mask, plan_run_mask == run_mask, clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Session planner
  // ---------------------------------------------------------------------------
  // Every closed session takes at least one memory of the run mask
  `KZ_ASSERT(a_plan_one_set, !plan_sum_valid || ((plan_left == '0) && (plan_pending != '0)), clk_i,
             rst_ni)
  `KZ_ASSERT(a_plan_in_run, ((plan_pending | plan_left) & ~plan_run_mask) == '0, clk_i, rst_ni)
  `KZ_ASSERT(a_plan_budget, PLAN_W'(plan_count) + PLAN_W'($countones(plan_left)
             ) + PLAN_W'(plan_sum_valid ? $countones(plan_pending) : 0) <= PLAN_W'(KZ_NUM_MEMS),
             clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Transparent start checks
  // ---------------------------------------------------------------------------
  logic wsp_transp_refused;
  logic apb_transp_refused;

  assign wsp_transp_refused = wsp_run && transparent_refused(wsp_setup);
  assign apb_transp_refused = apb_run && transparent_refused(apb_setup);

  `KZ_ASSERT_NEVER(a_transp_wsp_taken, wsp_accept && wsp_transp_refused, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_transp_apb_taken, apb_accept && apb_transp_refused, clk_i, rst_ni)
  `KZ_ASSERT(a_transp_error, transp_error == (wsp_transp_refused || apb_transp_refused), clk_i,
             rst_ni)

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------
  // A test pass follows the prediction pass of the same session at the same
  // depth, every restart of a transparent run changes the pass, and no pass
  // or session starts after an abort
  logic test_start;
  logic same_session;

  assign test_start   = seq_start_d && (pass_d == KZ_PASS_TEST);
  assign same_session = (session_mask_d == session_mask) && (session_d == session_q) &&
                        (depth_log2_d == depth_log2_q);

  `KZ_ASSERT(a_pass_transparent, (pass_q == KZ_PASS_PREDICT) || transparent, clk_i, rst_ni)
  `KZ_ASSERT(a_cfg_transparent,
             (cfg_transparent == transparent) && (bira_transparent == transparent), clk_i, rst_ni)
  `KZ_ASSERT(a_test_from_predict,
             !test_start || (run_state && seq_done_i && (pass_q == KZ_PASS_PREDICT)), clk_i, rst_ni)
  `KZ_ASSERT(a_test_same_session, !test_start || same_session, clk_i, rst_ni)
  `KZ_ASSERT(a_restart_flips, !(seq_start_d && run_state && transparent) || (pass_q != pass_d),
             clk_i, rst_ni)
  `KZ_ASSERT(a_pass_held, (pass_q == pass_d) || seq_start_d || !run_state, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_restart_aborted, seq_start_d && run_state && (abort_run || aborted_q), clk_i,
                   rst_ni)

  // ---------------------------------------------------------------------------
  // Aborts and content loss
  // ---------------------------------------------------------------------------
  // content_lost only grows between clears, and takes the session of a test
  // pass hit by a serial abort and every verdict of a transparent run
  logic serial_in_test;

  assign serial_in_test = run_state && serial_rise && (pass_q == KZ_PASS_TEST);

  `KZ_ASSERT(a_abort_command, !seq_abort_d || abort_request, clk_i, rst_ni)
  `KZ_ASSERT(a_abort_now, !seq_abort_now_d || serial_rise || seq_no_end_i, clk_i, rst_ni)
  `KZ_ASSERT(a_lost_serial, !serial_in_test || ((session_mask & ~lost_d) == '0), clk_i, rst_ni)
  `KZ_ASSERT(a_lost_verdict,
             !transparent || ((fail_mask & ~fail_mask_q & run_mask & ~lost_d) == '0), clk_i, rst_ni)
  `KZ_ASSERT(a_lost_clear, clear_request || ((lost_q & ~lost_d) == '0), clk_i, rst_ni)

endmodule

bind kz_sched kz_sched_props u_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .seq_start_o     (seq_start_o),
    .seq_busy_i      (seq_busy_i),
    .seq_done_i      (seq_done_i),
    .seq_no_end_i    (seq_no_end_i),
    .diag_idle_i     (diag_idle_i),
    .busy            (busy),
    .verdict         (state_q == SCHED_VERDICT),
    .accept          (accept),
    .run_end         (run_end),
    .start_mask      (start_setup.mem_mask),
    .owned_q         (owned_q),
    .owned_d         (owned_d),
    .testing_o       (testing_o),
    .run_mask        (setup_q.mem_mask),
    .session_mask    (run_cfg_q.session_mask),
    .plan_sum_valid  (u_plan.sum_valid_q),
    .plan_pending    (u_plan.pending_q),
    .plan_left       (u_plan.left_q),
    .plan_run_mask   (u_plan.run_mask_q),
    .plan_count      (u_plan.count_q),
    .wsp_run         (wsp_run),
    .apb_run         (apb_run),
    .wsp_accept      (wsp_accept),
    .apb_accept      (apb_accept),
    .wsp_setup       (wsp_setup_i),
    .apb_setup       (apb_setup_i),
    .transp_error    (errors_set[KZ_ERR_START_TRANSP]),
    .run_state       (state_q == SCHED_RUN),
    .transparent     (setup_q.transparent),
    .cfg_transparent (run_cfg_q.transparent),
    .bira_transparent(bira_ctl_q.transparent),
    .pass_q          (pass_q),
    .pass_d          (pass_d),
    .seq_start_d     (seq_start_d),
    .session_mask_d  (run_cfg_d.session_mask),
    .session_q       (run_cfg_q.session),
    .session_d       (run_cfg_d.session),
    .depth_log2_q    (depth_log2_q),
    .depth_log2_d    (depth_log2_d),
    .aborted_q       (aborted_q),
    .abort_run       (abort_run),
    .abort_request   (abort_request),
    .serial_rise     (serial_rise),
    .seq_abort_d     (seq_abort_d),
    .seq_abort_now_d (seq_abort_now_d),
    .clear_request   (clear_request),
    .fail_mask       (diag_status_i.fail_mask),
    .fail_mask_q     (u_status.fail_mask_q),
    .lost_q          (u_status.content_lost_q),
    .lost_d          (u_status.content_lost_d)
);
