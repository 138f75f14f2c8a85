// =============================================================================
// kz_sched_run_check.sv : scheduler and sequencer runs with ROM sessions
// =============================================================================

module kz_sched_run_check
  import kz_pkg::*;
(
    input  logic        clk_i,
    output int unsigned passed_o,
    output int unsigned failed_o,
    output logic        done_o
);

  // ---------------------------------------------------------------------------
  // Cluster
  // ---------------------------------------------------------------------------
  // The layout cluster holds ROMs 9 (512 words, mux 2) and 11 (4,096 words,
  // mux 4), a two-port SRAM and a register file
  localparam kz_cluster_cfg_t MEM_CFG = KZ_PNR_CFG;

  // Written from the ROM testing chapter of the interface specification,
  // apart from kz_pkg
  function automatic bit rom_of(input int unsigned m);
    return (MEM_CFG[m].rw_ports == 0) && (MEM_CFG[m].w_ports == 0) && (MEM_CFG[m].r_ports == 1);
  endfunction

  function automatic logic [15:0] roms();
    logic [15:0] mask;
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) mask[m] = rom_of(m);
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  logic                                  rst_n;
  logic                                  cmd_valid;
  kz_cmd_e                               cmd;
  kz_setup_t                             setup;
  logic                                  wir_extest;
  logic                                  credit;
  logic                                  stop;
  logic                                  seq_start;
  logic            [     KZ_ALG_W-1:0]   seq_alg;
  logic            [              3:0]   seq_bg_set;
  logic            [   KZ_PAUSE_W-1:0]   seq_pause_cycles;
  logic            [    KZ_LOG2_W-1:0]   seq_depth_log2;
  logic                                  seq_transparent;
  kz_pass_e                              seq_pass;
  logic            [KZ_PORT_PASS_W-1:0]  seq_port_pass;
  logic                                  seq_comp_allowed;
  logic                                  seq_abort;
  logic                                  seq_abort_now;
  logic                                  seq_busy;
  logic                                  seq_done;
  logic                                  seq_no_end;
  logic                                  seq_program_error;
  logic                                  seq_abort_pending;
  logic                                  seq_risk;
  kz_run_cfg_t                           run_cfg;
  kz_op_t                                op;
  logic                                  busy;
  logic                                  content_risk;
  kz_status_t                            status;
  kz_diag_status_t                       diag_status;
  kz_bira_sol_t    [  KZ_NUM_MEMS-1:0]   bira_sol;
  kz_fuse_status_t                       fuse_status;

  assign bira_sol    = '0;
  assign fuse_status = '0;

  // kz_diag stays busy until the fail bits of the last read or marker have
  // arrived, KZ_FAIL_LAT cycles after the sequencer output
  logic [KZ_FAIL_LAT:0] in_flight_q;
  logic                 diag_idle;

  always_ff @(posedge clk_i) begin
    in_flight_q <= {in_flight_q[KZ_FAIL_LAT-1:0], op.valid || op.pass_end};
  end

  assign diag_idle = (in_flight_q == '0) && !op.valid && !op.pass_end;

  // The collar of a ROM of a ROM session outside a spare-region run sets its
  // tested bit KZ_CMP_CYCLE cycles after the end marker leaves the sequencer,
  // and the verdict of a failing ROM is in fail_mask of kz_diag one cycle
  // after it reaches the kz_diag inputs. Both clear when a run starts.
  logic [        KZ_NUM_MEMS-1:0] failing_roms;
  logic [KZ_FAIL_LAT-1:0][15:0]   marker_q;
  logic [        KZ_NUM_MEMS-1:0] rom_tested_q;
  logic [        KZ_NUM_MEMS-1:0] rom_fail_q;
  logic                           busy_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      marker_q     <= '0;
      rom_tested_q <= '0;
      rom_fail_q   <= '0;
      busy_q       <= 1'b0;
    end else begin
      busy_q   <= busy;
      marker_q <= {
        marker_q[KZ_FAIL_LAT-2:0],
        (op.pass_end && run_cfg.rom && !run_cfg.spare_region) ? run_cfg.session_mask : 16'h0
      };
      if (busy && !busy_q) begin
        rom_tested_q <= '0;
        rom_fail_q   <= '0;
      end else begin
        rom_tested_q <= rom_tested_q | marker_q[KZ_CMP_CYCLE-2];
        rom_fail_q   <= rom_fail_q | (marker_q[KZ_FAIL_LAT-1] & failing_roms);
      end
    end
  end

  always_comb begin
    diag_status           = '0;
    diag_status.stopped   = stop;
    diag_status.fail_mask = rom_fail_q;
  end

  kz_sched #(
      .MEM_CFG(MEM_CFG)
  ) u_sched (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .wsp_cmd_valid_i     (1'b0),
      .wsp_cmd_i           (KZ_CMD_NONE),
      .wsp_setup_i         ('0),
      .wsp_ucode_we_i      (1'b0),
      .wsp_ucode_comp_i    (1'b0),
      .wsp_ucode_addr_i    ('0),
      .wsp_ucode_data_i    ('0),
      .wir_extest_i        (wir_extest),
      .wir_intest_ring_i   (1'b0),
      .wbr_on_clk_i        (1'b1),
      .ready_i             (1'b1),
      .apb_cmd_valid_i     (cmd_valid),
      .apb_cmd_i           (cmd),
      .apb_setup_i         (setup),
      .apb_ucode_we_i      (1'b0),
      .apb_ucode_comp_i    (1'b0),
      .apb_ucode_addr_i    ('0),
      .apb_ucode_data_i    ('0),
      .apb_err_set_i       ('0),
      .apb_cmd_refused_o   (),
      .apb_ucode_refused_o (),
      .apb_owner_o         (),
      .run_end_o           (),
      .err_event_o         (),
      .bira_ctl_o          (),
      .bira_sol_i          (bira_sol),
      .soft_repair_o       (),
      .fuse_busy_i         (1'b0),
      .fuse_err_set_i      ('0),
      .fuse_status_i       (fuse_status),
      .rom_tested_i        (rom_tested_q),
      .seq_start_o         (seq_start),
      .seq_alg_o           (seq_alg),
      .seq_bg_set_o        (seq_bg_set),
      .seq_pause_cycles_o  (seq_pause_cycles),
      .seq_depth_log2_o    (seq_depth_log2),
      .seq_transparent_o   (seq_transparent),
      .seq_pass_o          (seq_pass),
      .seq_port_pass_o     (seq_port_pass),
      .seq_comp_allowed_o  (seq_comp_allowed),
      .seq_abort_o         (seq_abort),
      .seq_abort_now_o     (seq_abort_now),
      .seq_ucode_we_o      (),
      .seq_ucode_comp_o    (),
      .seq_ucode_addr_o    (),
      .seq_ucode_data_o    (),
      .seq_busy_i          (seq_busy),
      .seq_done_i          (seq_done),
      .seq_no_end_i        (seq_no_end),
      .seq_program_error_i (seq_program_error),
      .seq_abort_pending_i (seq_abort_pending),
      .seq_risk_i          (seq_risk),
      .run_cfg_o           (run_cfg),
      .run_setup_o         (),
      .ring_conflict_i     (1'b0),
      .diag_start_o        (),
      .diag_session_start_o(),
      .diag_abort_o        (),
      .diag_idle_i         (diag_idle),
      .diag_status_i       (diag_status),
      .owned_o             (),
      .testing_o           (),
      .busy_o              (busy),
      .content_risk_o      (content_risk),
      .status_o            (status)
  );

  kz_seq u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .start_i        (seq_start),
      .alg_i          (seq_alg),
      .bg_set_i       (seq_bg_set),
      .pause_cycles_i (seq_pause_cycles),
      .depth_log2_i   (seq_depth_log2),
      .session_i      (run_cfg.session),
      .port_pass_i    (seq_port_pass),
      .rom_i          (run_cfg.rom),
      .transparent_i  (seq_transparent),
      .pass_i         (seq_pass),
      .comp_allowed_i (seq_comp_allowed),
      .abort_i        (seq_abort),
      .abort_now_i    (seq_abort_now),
      .stop_i         (stop),
      .credit_i       (credit),
      .ucode_we_i     (1'b0),
      .ucode_comp_i   (1'b0),
      .ucode_addr_i   ('0),
      .ucode_data_i   ('0),
      .op_o           (op),
      .ctx_o          (),
      .busy_o         (seq_busy),
      .done_o         (seq_done),
      .no_end_o       (seq_no_end),
      .program_error_o(seq_program_error),
      .pausing_o      (),
      .frozen_o       (),
      .abort_pending_o(seq_abort_pending),
      .risk_o         (seq_risk)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int unsigned passed;
  int unsigned failed;
  string       run_name;

  assign passed_o = passed;
  assign failed_o = failed;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("sched: FAIL %s: %s", run_name, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Op stream monitor
  // ---------------------------------------------------------------------------
  // Every cycle at the sequencer output is taken with the run configuration
  // beside it, as the bus carries both with the same delay. A group of ops is
  // one pass of one session.
  typedef struct {
    int          start;          // cycle of the first op
    int          last;           // cycle of the last op
    int          reads;
    int          writes;
    int          marker;         // cycle of the end marker, -1 for none
    bit          rom;
    bit          rom_at_marker;
    bit          risk;           // content_risk_o high in an op cycle
    bit          status_rom;     // status.rom_session equal to rom in every op cycle
    kz_pass_e    pass;
    logic [5:0]  session;
    logic [15:0] mask;
  } seen_t;

  seen_t                  seen[$];
  int                     cycle;
  int                     last_rom_read;
  logic [KZ_NUM_MEMS-1:0] tested_seen;

  always @(posedge clk_i) begin
    cycle++;
    if (rst_n && op.valid) begin
      if (seen.size() == 0 || run_cfg.session != seen[$].session || run_cfg.rom != seen[$].rom ||
          op.pass != seen[$].pass) begin
        seen_t entry;
        entry.start         = cycle;
        entry.last          = cycle;
        entry.reads         = 0;
        entry.writes        = 0;
        entry.marker        = -1;
        entry.rom_at_marker = 1'b0;
        entry.risk          = 1'b0;
        entry.rom        = run_cfg.rom;
        entry.pass       = op.pass;
        entry.session    = run_cfg.session;
        entry.mask       = run_cfg.session_mask;
        entry.status_rom = 1'b1;
        seen.push_back(entry);
      end
      seen[$].last = cycle;
      if (op.write) seen[$].writes++;
      else seen[$].reads++;
      if (content_risk) seen[$].risk = 1'b1;
      if (status.rom_session != run_cfg.rom) seen[$].status_rom = 1'b0;
    end
    if (rst_n && op.pass_end && seen.size() != 0) begin
      seen[$].marker        = cycle;
      seen[$].rom_at_marker = run_cfg.rom;
    end

    // A ROM reads as tested at most 12 cycles after the last read of its
    // session, before the run ends, and never ahead of its fail bit
    if (rst_n && op.valid && run_cfg.rom) last_rom_read = cycle;
    if (rst_n && ((status.rom_tested & ~tested_seen) != '0)) begin
      check(busy && cycle - last_rom_read <= 12, $sformatf(
            "tested bits %h seen %0d cycles after the last ROM read, busy %b",
            status.rom_tested & ~tested_seen,
            cycle - last_rom_read,
            busy
            ));
      check((status.rom_tested & failing_roms & ~status.fail_mask) == '0, $sformatf(
            "tested bits %h ahead of fail_mask %h", status.rom_tested, status.fail_mask));
    end
    tested_seen = rst_n ? status.rom_tested : '0;
  end

  // ---------------------------------------------------------------------------
  // Expected sessions
  // ---------------------------------------------------------------------------
  // The RAM passes as in the planner model of kz_sched_tb, then the ROMs of
  // the mask by the same joining rule at their own weight. A ROM session
  // steps over its deepest ROM, or over its largest mux in a spare-region
  // run.
  typedef struct {
    logic [15:0] mask;
    bit          rom;
    int          n;
  } plan_t;

  function automatic int unsigned passes_of(input int unsigned m);
    int unsigned w;
    int unsigned r;
    if (MEM_CFG[m].rw_ports != 0) return int'(MEM_CFG[m].rw_ports);
    w = int'(MEM_CFG[m].w_ports);
    r = int'(MEM_CFG[m].r_ports);
    return (w > r) ? w : r;
  endfunction

  function automatic void plan(input logic [15:0] mask, input bit spare, ref plan_t sessions[$]);
    plan_t       current;
    int unsigned sum;
    sessions.delete();
    for (int unsigned group = 0; group < 4; group++) begin
      bit rom_group;
      rom_group = (group == 3);
      current   = '{mask: '0, rom: rom_group, n: 1};
      sum       = 0;
      for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
        int log2;
        if (!mask[m] || (rom_of(m) != rom_group)) continue;
        if (!rom_group && passes_of(m) <= group) continue;
        if (current.mask != '0 && sum + int'(MEM_CFG[m].weight) > KZ_DEFAULT_BUDGET) begin
          sessions.push_back(current);
          current = '{mask: '0, rom: rom_group, n: 1};
          sum     = 0;
        end
        current.mask[m] = 1'b1;
        sum += int'(MEM_CFG[m].weight);
        if (!spare) log2 = int'(MEM_CFG[m].depth_log2);
        else if (rom_group) log2 = int'(MEM_CFG[m].mux_log2);
        else if (MEM_CFG[m].spare_rows == 0) log2 = 0;
        else log2 = $clog2(int'(MEM_CFG[m].spare_rows)) + int'(MEM_CFG[m].mux_log2);
        if ((1 << log2) > current.n) current.n = 1 << log2;
      end
      if (current.mask != '0) sessions.push_back(current);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  typedef enum int {
    END_NONE,
    END_ABORT,
    END_EXTEST,
    END_STOP
  } end_e;

  // One run of March C- on the solid background with random credit. The end
  // event, if any, comes end_offset cycles after the first op of the group
  // end_group.
  task automatic run(input string name, input logic [15:0] mask, input bit transparent,
                     input bit spare, input end_e ending, input int end_group,
                     input int end_offset);
    plan_t    sessions[$];
    plan_t    groups[$];
    kz_pass_e passes[$];
    int       end_cycle;
    int       wait_cycles;
    bit       ended;
    bit       aborted;
    bit       stopped;
    logic     [KZ_NUM_MEMS-1:0] tested_expected;

    run_name = name;
    plan(mask, spare, sessions);
    foreach (sessions[s]) begin
      groups.push_back(sessions[s]);
      passes.push_back(KZ_PASS_PREDICT);
      if (transparent && !sessions[s].rom) begin
        groups.push_back(sessions[s]);
        passes.push_back(KZ_PASS_TEST);
      end
    end
    seen.delete();

    @(negedge clk_i);
    setup              = '0;
    setup.mem_mask     = mask;
    setup.alg          = 4'd1;
    setup.bg_set       = 4'b0001;
    setup.transparent  = transparent;
    setup.spare_region = spare;
    setup.record_en    = !transparent;
    cmd_valid          = 1'b1;
    cmd                = KZ_CMD_RUN;
    @(negedge clk_i);
    cmd_valid = 1'b0;
    check(busy, "run accepted");

    end_cycle   = -1;
    wait_cycles = 0;
    ended       = 1'b0;
    while (busy && wait_cycles < 400000) begin
      cmd_valid = 1'b0;
      if (!ended && ending != END_NONE && seen.size() > end_group &&
          cycle == seen[end_group].start + end_offset) begin
        ended     = 1'b1;
        end_cycle = cycle;
        unique case (ending)
          END_ABORT: begin
            cmd_valid = 1'b1;
            cmd       = KZ_CMD_ABORT;
          end
          END_EXTEST: wir_extest = 1'b1;
          default:    stop = 1'b1;
        endcase
      end
      if (status.abort_pending && seen.size() != 0 && seen[$].rom) begin
        check(1'b0, "abort_pending in a ROM session");
      end
      credit = ($urandom_range(0, 3) != 0);
      @(negedge clk_i);
      wait_cycles++;
    end
    aborted    = status.aborted;
    stopped    = status.stopped;
    if (ending == END_ABORT || ending == END_EXTEST) begin
      check(cycle - end_cycle <= 40, $sformatf(
            "run ends %0d cycles after the abort", cycle - end_cycle));
    end
    cmd_valid  = 1'b0;
    wir_extest = 1'b0;
    stop       = 1'b0;
    check(!busy, "run ended");
    check(ended == (ending != END_NONE), "end event reached");

    // Every pass of every session in plan order, up to the group of the end
    // event, and none after it
    if (ended) begin
      check(seen.size() == end_group + 1, $sformatf(
            "%0d groups, expected %0d up to the end event", seen.size(), end_group + 1));
    end else begin
      check(seen.size() == groups.size(), $sformatf(
            "%0d groups, expected %0d", seen.size(), groups.size()));
    end

    for (int i = 0; i < seen.size() && i < groups.size(); i++) begin
      bit hit;
      hit = ended && (i == seen.size() - 1);
      check(
          seen[i].mask == groups[i].mask && seen[i].rom == groups[i].rom &&
            seen[i].pass == passes[i],
          $sformatf(
          "group %0d mask %h rom %0b pass %0d, expected %h %0b %0d",
          i,
          seen[i].mask,
          seen[i].rom,
          seen[i].pass,
          groups[i].mask,
          groups[i].rom,
          passes[i]
          ));
      check(seen[i].status_rom, $sformatf("status rom_session in group %0d", i));

      // A read that starts a RAM pass may wait for credit
      if (i > 0) begin
        if (seen[i].rom || !transparent) begin
          check(seen[i].start - seen[i-1].last == 6, $sformatf(
                "group %0d starts %0d cycles after the last op before it",
                i,
                seen[i].start - seen[i-1].last
                ));
        end else begin
          check(seen[i].start - seen[i-1].last >= 6, $sformatf(
                "group %0d starts %0d cycles after the last op before it",
                i,
                seen[i].start - seen[i-1].last
                ));
        end
      end

      if (seen[i].rom) begin
        check(seen[i].writes == 0, $sformatf("ROM session %0d writes", i));
        check(!seen[i].risk, $sformatf("content_risk_o in ROM session %0d", i));
        check(seen[i].last - seen[i].start + 1 == seen[i].reads, $sformatf(
              "ROM session %0d: %0d reads over %0d cycles",
              i,
              seen[i].reads,
              seen[i].last - seen[i].start + 1
              ));
        if (!hit) begin
          check(seen[i].reads == 2 * groups[i].n, $sformatf(
                "ROM session %0d: %0d reads, expected %0d", i, seen[i].reads, 2 * groups[i].n));
          check(seen[i].marker == seen[i].last + 1 && seen[i].rom_at_marker, $sformatf(
                "ROM session %0d: marker in cycle %0d, last read %0d, rom %0b",
                i,
                seen[i].marker,
                seen[i].last,
                seen[i].rom_at_marker
                ));
        end else begin
          check(seen[i].reads < 2 * groups[i].n && seen[i].marker < 0, $sformatf(
                "ROM session %0d cut by the end event: %0d reads, marker %0d",
                i,
                seen[i].reads,
                seen[i].marker
                ));
          check(seen[i].last <= end_cycle + 2, $sformatf(
                "ROM session %0d: read in cycle %0d after the event in cycle %0d",
                i,
                seen[i].last,
                end_cycle
                ));
        end
      end
    end

    // A run of ROM sessions alone ends within the sum of 2n over its sessions,
    // 6 cycles for each session after the first and 40 cycles
    if (ending == END_NONE && (mask & ~roms()) == '0) begin
      int bound;
      bound = 40 + 6 * (sessions.size() - 1);
      foreach (sessions[s]) bound += 2 * sessions[s].n;
      check(int'(status.run_cycles) <= bound, $sformatf(
            "run_cycles %0d, bound %0d", status.run_cycles, bound));
    end

    // The ROMs of every ROM session that issued all its reads are tested, and
    // a failing one among them fails the run
    tested_expected = '0;
    for (int i = 0; i < groups.size(); i++) begin
      if (groups[i].rom && !spare && (!ended || i < end_group)) begin
        tested_expected |= groups[i].mask;
      end
    end
    check(
        status.rom_tested == tested_expected && status.fail_mask == (tested_expected & failing_roms),
        $sformatf(
        "rom_tested %h fail_mask %h, expected %h and %h",
        status.rom_tested,
        status.fail_mask,
        tested_expected,
        tested_expected & failing_roms
        ));

    unique case (ending)
      END_NONE:
      check(status.done && (status.go == ((tested_expected & failing_roms) == '0)) && !aborted,
            "done and go");
      END_STOP: check(status.done && stopped && !status.go, "stopped");
      default: check(status.done && aborted && !status.go, "aborted");
    endcase
    if (ending == END_EXTEST) begin
      check(status.errors[KZ_ERR_SERIAL_ABORT], "serial abort error");
    end
    check(status.content_lost == '0, "no content lost");
    check(status.session_count == 7'(sessions.size()), $sformatf(
          "session_count %0d, expected %0d", status.session_count, sessions.size()));
    $display("sched: run %-36s %0d sessions, %0d passes seen, run_cycles %0d, %0d failed so far",
             name, sessions.size(), seen.size(), status.run_cycles, failed);
    repeat (4) @(negedge clk_i);
  endtask

  // ---------------------------------------------------------------------------
  // Runs
  // ---------------------------------------------------------------------------
  initial begin
    passed     = 0;
    failed     = 0;
    cycle      = 0;
    done_o     = 1'b0;
    rst_n      = 1'b0;
    cmd_valid  = 1'b0;
    cmd        = KZ_CMD_NONE;
    setup      = '0;
    wir_extest = 1'b0;
    credit     = 1'b1;
    stop       = 1'b0;
    failing_roms  = '0;
    last_rom_read = 0;
    tested_seen   = '0;
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;
    repeat (2) @(negedge clk_i);

    run("ROMs alone", 16'h0A00, 1'b0, 1'b0, END_NONE, 0, 0);
    run("ROM 11 alone", 16'h0800, 1'b0, 1'b0, END_NONE, 0, 0);
    run("RAMs and ROMs", 16'hFFFF, 1'b0, 1'b0, END_NONE, 0, 0);
    run("transparent with ROMs", 16'h0A61, 1'b1, 1'b0, END_NONE, 0, 0);
    run("spare region with ROMs", 16'h1A21, 1'b0, 1'b1, END_NONE, 0, 0);
    run("abort in a ROM session", 16'h0A01, 1'b0, 1'b0, END_ABORT, 1, 100);
    run("abort in a transparent ROM session", 16'h0A01, 1'b1, 1'b0, END_ABORT, 2, 30);
    run("extest in a ROM session", 16'h0801, 1'b0, 1'b0, END_EXTEST, 1, 500);
    run("stop in a ROM session", 16'h0A01, 1'b0, 1'b0, END_STOP, 1, 7);
    run("RAMs after aborted ROMs", 16'h0021, 1'b0, 1'b0, END_NONE, 0, 0);

    // ROM 9 fails its signature
    failing_roms = 16'h0200;
    run("failing ROM 9", 16'h0A00, 1'b0, 1'b0, END_NONE, 0, 0);
    run("failing ROM 9 after RAMs", 16'h0221, 1'b0, 1'b0, END_NONE, 0, 0);
    run("failing ROM 9, transparent", 16'h0A61, 1'b1, 1'b0, END_NONE, 0, 0);
    run("failing ROM 9, spare region", 16'h0A21, 1'b0, 1'b1, END_NONE, 0, 0);
    run("failing ROM 9, abort", 16'h0A01, 1'b0, 1'b0, END_ABORT, 1, 100);
    failing_roms = '0;
    done_o = 1'b1;
  end

endmodule
