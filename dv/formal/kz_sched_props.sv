// =============================================================================
// kz_sched_props.sv : ownership, pass and session properties of kz_sched
// =============================================================================

`include "kz_assert.svh"

module kz_sched_props
  import kz_pkg::*;
#(
    parameter kz_cluster_cfg_t MEM_CFG = KZ_DEFAULT_CFG,
    parameter int unsigned     PASSES  = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Sequencer and diagnosis
    input logic seq_start_o,
    input logic seq_busy_i,
    input logic seq_done_i,
    input logic seq_no_end_i,
    input logic seq_program_error_i,
    input logic diag_idle_i,
    input logic stopped,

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
    input logic                                                     plan_sum_valid,
    input logic [KZ_NUM_MEMS-1:0]                                   plan_pending,
    input logic [KZ_NUM_MEMS-1:0]                                   plan_left,
    input logic [KZ_NUM_MEMS-1:0]                                   plan_run_mask,
    input logic [ KZ_SESSION_W:0]                                   plan_count,
    input logic                                                     plan_ready,
    input logic                                                     plan_exists,
    input logic [KZ_NUM_MEMS-1:0][    PASSES-1:0][KZ_SESSION_W-1:0] plan_session_of,
    input logic [     PASSES-1:0][KZ_SESSION_W:0]                   plan_first,
    input logic [ KZ_SESSION_W:0]                                   plan_rom_first,
    input logic                                                     rom_session,

    // Start checks
    input logic      wsp_run,
    input logic      apb_run,
    input logic      wsp_accept,
    input logic      apb_accept,
    input kz_setup_t wsp_setup,
    input kz_setup_t apb_setup,
    input logic      transp_error,
    input logic      alg_error,
    input kz_setup_t setup_q,

    // Port passes and companions
    input logic [KZ_PORT_PASS_W-1:0] port_pass_q,
    input logic [KZ_PORT_PASS_W-1:0] port_pass_d,
    input logic                      cfg_companions,
    input logic                      comp_allowed,
    input logic                      next_state_drain,
    input logic                      program_error,
    input logic                      ring_conflict_i,
    input logic                      ring_error,

    // Passes
    input logic                        run_state,
    input logic                        plan_state,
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

  // Companions and port passes of the cluster, written out apart from kz_pkg
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic companion_run(input kz_setup_t setup);
    return (setup.alg == 4'd6) || (setup.alg == 4'd0) && setup.companions;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // One read-only port and nothing else
  function automatic bit rom_of(input int unsigned mem);
    return (MEM_CFG[mem].rw_ports == 0) && (MEM_CFG[mem].w_ports == 0) &&
        (MEM_CFG[mem].r_ports == 1);
  endfunction

  function automatic int unsigned passes_of(input int unsigned mem);
    int unsigned rw;
    int unsigned w;
    int unsigned r;
    rw = 32'(MEM_CFG[mem].rw_ports);
    w  = 32'(MEM_CFG[mem].w_ports);
    r  = 32'(MEM_CFG[mem].r_ports);
    if (rw != 0) return rw;
    return (w > r) ? w : r;
  endfunction

  logic [KZ_NUM_MEMS-1:0] roms;

  always_comb begin
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) roms[m] = rom_of(m);
  end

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
  `KZ_ASSUME(e_seq_program_error, !seq_program_error_i || seq_done_i, clk_i, rst_ni)

  // The shortest session of the sequencer lasts longer than the two cycles
  // in which the next one is planned (a_plan_late checks it in simulation)
  `KZ_ASSUME(e_plan_ahead, !(run_state && seq_done_i && plan_exists && !plan_ready), clk_i, rst_ni)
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
  // depth, every restart of a transparent run changes the pass until the ROM
  // sessions, which have one pass, and no pass or session starts after an
  // abort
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
  `KZ_ASSERT(a_restart_flips,
             !(seq_start_d && run_state && transparent && !rom_session) || (pass_q != pass_d),
             clk_i, rst_ni)
  `KZ_ASSERT(a_pass_held, (pass_q == pass_d) || seq_start_d || !run_state, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_restart_aborted, seq_start_d && run_state && (abort_run || aborted_q), clk_i,
                   rst_ni)

  // ---------------------------------------------------------------------------
  // Aborts and content loss
  // ---------------------------------------------------------------------------
  // content_lost only grows between clears, and takes the session of a test
  // pass hit by a serial abort and every verdict of a transparent run, except
  // the verdict of a ROM, which loses nothing
  logic serial_in_test;

  assign serial_in_test = run_state && serial_rise && (pass_q == KZ_PASS_TEST);

  `KZ_ASSERT(a_abort_command, !seq_abort_d || abort_request, clk_i, rst_ni)
  `KZ_ASSERT(a_abort_now, !seq_abort_now_d || serial_rise || seq_no_end_i, clk_i, rst_ni)
  `KZ_ASSERT(a_lost_serial, !serial_in_test || ((session_mask & ~lost_d) == '0), clk_i, rst_ni)
  `KZ_ASSERT(a_lost_verdict,
             !transparent || ((fail_mask & ~fail_mask_q & run_mask & ~roms & ~lost_d) == '0),
             clk_i, rst_ni)
  `KZ_ASSERT(a_lost_rom, (lost_d & ~lost_q & roms) == '0, clk_i, rst_ni)
  `KZ_ASSERT(a_lost_clear, clear_request || ((lost_q & ~lost_d) == '0), clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Companion start checks and errors
  // ---------------------------------------------------------------------------
  logic wsp_comp_refused;
  logic apb_comp_refused;

  assign wsp_comp_refused = wsp_run && (wsp_setup.alg == 4'd6) &&
                            (wsp_setup.raw || wsp_setup.spare_region);
  assign apb_comp_refused = apb_run && (apb_setup.alg == 4'd6) &&
                            (apb_setup.raw || apb_setup.spare_region);

  `KZ_ASSERT_NEVER(a_comp_wsp_taken, wsp_accept && wsp_comp_refused, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_comp_apb_taken, apb_accept && apb_comp_refused, clk_i, rst_ni)
  `KZ_ASSERT(a_comp_error, !(wsp_comp_refused || apb_comp_refused) || alg_error, clk_i, rst_ni)

  logic wsp_comp_transparent;
  logic apb_comp_transparent;
  logic run_companions;

  assign wsp_comp_transparent = wsp_accept && wsp_setup.transparent && companion_run(wsp_setup);
  assign apb_comp_transparent = apb_accept && apb_setup.transparent && companion_run(apb_setup);
  assign run_companions       = companion_run(setup_q);

  `KZ_ASSERT_NEVER(a_comp_transparent, wsp_comp_transparent || apb_comp_transparent, clk_i, rst_ni)

  logic comp_expected;

  assign comp_expected = run_companions && !setup_q.raw && !setup_q.spare_region;

  `KZ_ASSERT(a_comp_flags, (cfg_companions == run_companions) && (comp_allowed == comp_expected),
             clk_i, rst_ni)

  // A program error ends the run at once with its own error, and a refused
  // ring access sets its error whether a run is active or not
  `KZ_ASSERT(a_program_end, !(run_state && seq_program_error_i) || next_state_drain && !seq_start_d,
             clk_i, rst_ni)
  `KZ_ASSERT(a_program_error, !(busy && seq_program_error_i) || program_error, clk_i, rst_ni)
  `KZ_ASSERT(a_ring_error, !ring_conflict_i || ring_error, clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Port passes
  // ---------------------------------------------------------------------------
  // Sessions run in index order, each with the memories the planner gave its
  // index in its own pass. A memory therefore runs each pass once, a pass
  // only after the session of the pass before it, and all its passes before
  // the last session of the run ends. ROM sessions follow every RAM session
  // and hold the ROMs the planner gave their index.
  logic session_start;
  logic last_session_end;

  assign session_start = seq_start_d && (pass_d == KZ_PASS_PREDICT);

  // The last session ends without an abort or a stop
  assign last_session_end = run_state && seq_done_i && !abort_run && !aborted_q && !stopped &&
                            !(transparent && !rom_session && (pass_q == KZ_PASS_PREDICT)) &&
                            !plan_exists;

  `KZ_ASSERT(a_port_index,
             !session_start || ({1'b0, session_d} == (plan_state ? '0 : {1'b0, session_q} + 1'b1)),
             clk_i, rst_ni)

  `KZ_ASSERT(a_rom_session_index,
             !(run_state && rom_session) || (plan_rom_first <= {1'b0, session_q}), clk_i, rst_ni)
  `KZ_ASSERT(a_rom_session_port, !(run_state && rom_session) || (port_pass_q == '0), clk_i, rst_ni)

  for (genvar m = 0; m < KZ_NUM_MEMS; m++) begin : g_mem
    localparam int unsigned MEM_PASSES = passes_of(m);
    localparam bit IS_ROM = rom_of(m);

    `KZ_ASSERT(a_port_rom_member,
               !(run_state && rom_session) || (session_mask[m] == (run_mask[m] && IS_ROM &&
               (plan_session_of[m][0] == session_q))),
               clk_i, rst_ni)

    `KZ_ASSERT(a_port_exists,
               !(session_start && session_mask_d[m]) || (32'(port_pass_d) < MEM_PASSES), clk_i,
               rst_ni)

    for (genvar p = 0; p < PASSES; p++) begin : g_pass
      logic [KZ_SESSION_W-1:0] planned_session;
      logic [ KZ_SESSION_W:0] pass_end;
      logic                    running;

      assign planned_session = plan_session_of[m][p];
      assign pass_end        = (p + 1 < PASSES) ? plan_first[(p+1)%PASSES] : plan_rom_first;
      assign running         = run_state && !rom_session && (32'(port_pass_q) == p);

      if (p > 0) begin : g_later
        `KZ_ASSERT(a_port_order,
                   !(running && session_mask[m]) ||
                   plan_session_of[m][p-1] != '1 && (plan_session_of[m][p-1] < session_q),
                   clk_i, rst_ni)
      end

      if (p < MEM_PASSES) begin : g_done
        `KZ_ASSERT(a_port_done,
                   !(last_session_end && run_mask[m]) || (planned_session != '1) &&
                   (planned_session <= session_q),
                   clk_i, rst_ni)
      end

      // Inductive strengthening: the session running is the one the planner
      // gave this index, within the sessions of its pass
      `KZ_ASSERT(a_port_member,
                 !running || (session_mask[m] == (run_mask[m] && (planned_session == session_q))),
                 clk_i, rst_ni)
      `KZ_ASSERT(a_port_in_pass,
                 !running || (plan_first[p] <= {1'b0, session_q}) && ({1'b0, session_q} < pass_end),
                 clk_i, rst_ni)
    end
  end

  // The plan state is the cycle after the start, with the first session
  // closing in the planner over the RAMs of the mask, or over its ROMs when
  // it holds nothing else
  logic [KZ_NUM_MEMS-1:0] first_set;
  logic                   plan_fresh;

  assign first_set  = ((plan_run_mask & ~roms) != '0) ? (plan_run_mask & ~roms) : plan_run_mask;
  assign plan_fresh = (plan_count == '0) && plan_sum_valid && (plan_pending == first_set);

  `KZ_ASSERT(a_port_clear, !plan_state || (session_q == '0) && plan_fresh, clk_i, rst_ni)
  `KZ_ASSERT(a_port_in_range, 32'(port_pass_q) < PASSES, clk_i, rst_ni)

endmodule

bind kz_sched kz_sched_props #(
    .MEM_CFG(MEM_CFG),
    .PASSES (kz_pkg::kz_cluster_passes(MEM_CFG))
) u_props (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .seq_start_o        (seq_start_o),
    .seq_busy_i         (seq_busy_i),
    .seq_done_i         (seq_done_i),
    .seq_no_end_i       (seq_no_end_i),
    .seq_program_error_i(seq_program_error_i),
    .diag_idle_i        (diag_idle_i),
    .stopped            (diag_status_i.stopped),
    .busy               (busy),
    .verdict            (state_q == SCHED_VERDICT),
    .accept             (accept),
    .run_end            (run_end),
    .start_mask         (start_setup.mem_mask),
    .owned_q            (owned_q),
    .owned_d            (owned_d),
    .testing_o          (testing_o),
    .run_mask           (setup_q.mem_mask),
    .session_mask       (run_cfg_q.session_mask),
    .plan_sum_valid     (u_plan.sum_valid_q),
    .plan_pending       (u_plan.pending_q),
    .plan_left          (u_plan.left_q),
    .plan_run_mask      (u_plan.run_mask_q),
    .plan_count         (u_plan.count_q),
    .plan_ready         (plan_ready),
    .plan_exists        (plan_exists),
    .plan_session_of    (u_plan.session_of),
    .plan_first         (u_plan.first_q),
    .plan_rom_first     (u_plan.rom_first),
    .rom_session        (run_cfg_q.rom),
    .wsp_run            (wsp_run),
    .apb_run            (apb_run),
    .wsp_accept         (wsp_accept),
    .apb_accept         (apb_accept),
    .wsp_setup          (wsp_setup_i),
    .apb_setup          (apb_setup_i),
    .transp_error       (errors_set[KZ_ERR_START_TRANSP]),
    .alg_error          (errors_set[KZ_ERR_START_ALG]),
    .setup_q            (setup_q),
    .port_pass_q        (run_cfg_q.port_pass),
    .port_pass_d        (run_cfg_d.port_pass),
    .cfg_companions     (run_cfg_q.companions),
    .comp_allowed       (seq_comp_allowed_o),
    .next_state_drain   (state_d == SCHED_DRAIN),
    .program_error      (errors_set[KZ_ERR_PROGRAM]),
    .ring_conflict_i    (ring_conflict_i),
    .ring_error         (errors_set[KZ_ERR_RING_CONFLICT]),
    .run_state          (state_q == SCHED_RUN),
    .plan_state         (state_q == SCHED_PLAN),
    .transparent        (setup_q.transparent),
    .cfg_transparent    (run_cfg_q.transparent),
    .bira_transparent   (bira_ctl_q.transparent),
    .pass_q             (pass_q),
    .pass_d             (pass_d),
    .seq_start_d        (seq_start_d),
    .session_mask_d     (run_cfg_d.session_mask),
    .session_q          (run_cfg_q.session),
    .session_d          (run_cfg_d.session),
    .depth_log2_q       (depth_log2_q),
    .depth_log2_d       (depth_log2_d),
    .aborted_q          (aborted_q),
    .abort_run          (abort_run),
    .abort_request      (abort_request),
    .serial_rise        (serial_rise),
    .seq_abort_d        (seq_abort_d),
    .seq_abort_now_d    (seq_abort_now_d),
    .clear_request      (clear_request),
    .fail_mask          (diag_status_i.fail_mask),
    .fail_mask_q        (u_status.fail_mask_q),
    .lost_q             (u_status.content_lost_q),
    .lost_d             (u_status.content_lost_d)
);
