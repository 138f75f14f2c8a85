// =============================================================================
// kz_ref_port_check_pkg.sv : hand-computed checks of the port model
// =============================================================================

package kz_ref_port_check_pkg;
  import kz_pkg::*;
  import kz_tb_pkg::*;
  import kz_ref_pkg::*;
  import kz_ref_tm_pkg::*;

  // ---------------------------------------------------------------------------
  // Memories of each kind in the default cluster
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned KZ_CHECK_2R2W = 0;    // 64 x 8, no mux
  localparam int unsigned KZ_CHECK_2RW  = 5;    // 512 x 32, mux 4, SWAP
  localparam int unsigned KZ_CHECK_2R1W = 6;    // 256 x 16, mux 2
  localparam int unsigned KZ_CHECK_1R1W = 10;   // 1,024 x 8, mux 4, FOLD
  // verilog_format: on

  int unsigned kz_check_failures;

  function automatic void kz_check(input string what, input longint seen, input longint expected);
    if (seen == expected) return;
    $display("ERROR port model %s: %0d, expected %0d", what, seen, expected);
    kz_check_failures++;
  endfunction

  function automatic kz_setup_t kz_check_setup(input logic [KZ_NUM_MEMS-1:0] mask,
                                               input int unsigned alg,
                                               input logic [3:0] bg_set = 4'b0001);
    kz_setup_t setup;
    setup           = '0;
    setup.mem_mask  = mask;
    setup.alg       = KZ_ALG_W'(alg);
    setup.bg_set    = bg_set;
    setup.order     = KZ_ORDER_FAST_COLUMN;
    setup.record_en = 1'b1;
    return setup;
  endfunction

  function automatic int unsigned kz_check_port_count(input kz_ref_model model,
                                                      input int unsigned mem,
                                                      input int unsigned port, input bit companion);
    int unsigned count = 0;
    foreach (model.accesses[mem][i]) begin
      if (model.accesses[mem][i].port == port && model.accesses[mem][i].companion == companion) begin
        count++;
      end
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Session plans
  // ---------------------------------------------------------------------------
  function automatic void kz_check_plans();
    logic [KZ_NUM_MEMS-1:0] masks[$];
    int unsigned            passes[$];

    // One session per pass without a cap
    kz_ref_plan_port_sessions(KZ_DEFAULT_CFG, '1, 0, 1'b0, masks, passes);
    kz_check("plan uncapped sessions", masks.size(), 3);
    kz_check("plan uncapped pass 1 mask", masks[1], 16'h4861);
    kz_check("plan uncapped pass 1", passes[1], 1);
    kz_check("plan uncapped pass 2 mask", masks[2], 16'h4000);
    kz_check("plan uncapped pass 2", passes[2], 2);

    // Budget 8, the five sessions of pass 0, one of pass 1 and one of pass 2
    kz_ref_plan_port_sessions(KZ_DEFAULT_CFG, '1, 8, 1'b0, masks, passes);
    kz_check("plan 8 sessions", masks.size(), 7);
    kz_check("plan 8 session 0", masks[0], 16'h0007);
    kz_check("plan 8 session 4", masks[4], 16'hF000);
    kz_check("plan 8 session 5", masks[5], 16'h4861);
    kz_check("plan 8 session 6", masks[6], 16'h4000);
    kz_check("plan 8 pass 6", passes[6], 2);

    // Budget 8 with companions: memories 0, 5, 6, 10, 11 and 14 count double
    kz_ref_plan_port_sessions(KZ_DEFAULT_CFG, '1, 8, 1'b1, masks, passes);
    kz_check("plan comp sessions", masks.size(), 10);
    kz_check("plan comp session 0", masks[0], 16'h0007);
    kz_check("plan comp session 1", masks[1], 16'h0018);
    kz_check("plan comp session 2", masks[2], 16'h0060);
    kz_check("plan comp session 3", masks[3], 16'h0380);
    kz_check("plan comp session 4", masks[4], 16'h0C00);
    kz_check("plan comp session 5", masks[5], 16'h3000);
    kz_check("plan comp session 6", masks[6], 16'hC000);
    kz_check("plan comp session 7", masks[7], 16'h0061);
    kz_check("plan comp session 8", masks[8], 16'h4800);
    kz_check("plan comp session 9", masks[9], 16'h4000);
    kz_check("plan comp pass 6", passes[6], 0);
    kz_check("plan comp pass 8", passes[8], 1);
    kz_check("plan comp pass 9", passes[9], 2);

    // The budget field of the setup, capped by POWER_BUDGET
    begin
      kz_ref_model model;
      kz_setup_t   setup;
      model              = new(KZ_DEFAULT_CFG);
      model.power_budget = KZ_DEFAULT_BUDGET;
      setup              = kz_ref_with_budget(kz_check_setup('1, 6), 8);
      kz_check("budget field", setup.budget, 8);
      kz_check("budget read", kz_ref_setup_budget(setup), 8);
      kz_check("budget cap", model.session_cap(setup), 8);
      model.plan_port_sessions(setup.mem_mask, model.session_cap(setup), model.run_companions(setup
                               ), masks, passes);
      kz_check("budget comp sessions", masks.size(), 10);
      setup = kz_ref_with_budget(setup, 0);
      model.plan_port_sessions(setup.mem_mask, model.session_cap(setup), model.run_companions(setup
                               ), masks, passes);
      kz_check("default budget comp sessions", masks.size(), 4);
    end

    // Memory 5 alone at weight 4 is heavier than a budget of 3
    kz_ref_plan_port_sessions(KZ_DEFAULT_CFG, 16'h0020, 3, 1'b1, masks, passes);
    kz_check("plan heavy sessions", masks.size(), 2);
  endfunction

  // ---------------------------------------------------------------------------
  // Port passes of every legal kind
  // ---------------------------------------------------------------------------
  // The pass table of the specification, as write, read and companion port of
  // passes 0 to 2, with 0 where a kind has no such pass
  function automatic void kz_check_kinds();
    // verilog_format: off  Verible does not keep the columns of the table
    int unsigned counts[7][3] = '{'{1, 0, 0}, '{2, 0, 0}, '{0, 1, 1}, '{0, 2, 1}, '{0, 1, 2},
                                  '{0, 2, 2}, '{0, 1, 3}};
    int unsigned ports_of[7][3][3] = '{
        '{'{0, 0, 0}, '{0, 0, 0}, '{0, 0, 0}},
        '{'{0, 0, 1}, '{1, 1, 0}, '{0, 0, 0}},
        '{'{0, 1, 1}, '{0, 0, 0}, '{0, 0, 0}},
        '{'{0, 2, 2}, '{1, 2, 2}, '{0, 0, 0}},
        '{'{0, 1, 2}, '{0, 2, 1}, '{0, 0, 0}},
        '{'{0, 2, 3}, '{1, 3, 2}, '{0, 0, 0}},
        '{'{0, 1, 2}, '{0, 2, 3}, '{0, 3, 1}}};
    int unsigned passes[7] = '{1, 2, 1, 2, 2, 2, 3};
    bit          companions[7] = '{0, 1, 1, 1, 1, 1, 1};
    bit          beside_reads[7] = '{0, 1, 0, 0, 1, 1, 1};
    string       names[7] = '{"1RW", "2RW", "1R1W", "1R2W", "2R1W", "2R2W", "3R1W"};
    // verilog_format: on
    kz_mem_cfg_t base;
    base = kz_mem(8, 16, 1, 1, 0, 0, 1, KZ_SCRAMBLE_NONE);
    foreach (counts[kind]) begin
      kz_mem_cfg_t cfg;
      cfg = kz_ports(base, counts[kind][0], counts[kind][1], counts[kind][2]);
      kz_check({names[kind], " legal"}, kz_ports_legal(cfg), 1);
      kz_check({names[kind], " passes"}, kz_port_passes(cfg), passes[kind]);
      kz_check({names[kind], " takes companions"}, kz_takes_companion(cfg), companions[kind]);
      for (int unsigned pass = 0; pass < passes[kind]; pass++) begin
        kz_ref_pass_ports_t ports;
        ports = kz_ref_pass_ports(cfg, pass);
        kz_check($sformatf("%s pass %0d write port", names[kind], pass), ports.write_port,
                 ports_of[kind][pass][0]);
        kz_check($sformatf("%s pass %0d read port", names[kind], pass), ports.read_port,
                 ports_of[kind][pass][1]);
        kz_check($sformatf("%s pass %0d companion port", names[kind], pass), ports.comp_port,
                 ports_of[kind][pass][2]);
        kz_check($sformatf("%s pass %0d companion beside reads", names[kind], pass),
                 companions[kind] && ports.comp_port != ports.read_port, beside_reads[kind]);
        kz_check($sformatf("%s pass %0d writes", names[kind], pass), kz_port_writes(
                 cfg, ports.write_port), 1);
        kz_check($sformatf("%s pass %0d reads", names[kind], pass), kz_port_reads(
                 cfg, ports.read_port) && kz_port_reads(cfg, ports.comp_port), 1);
      end
    end

    // Illegal mixes
    kz_check("rw with w illegal", kz_ports_legal(kz_ports(base, 1, 1, 0)), 0);
    kz_check("3R2W illegal", kz_ports_legal(kz_ports(base, 0, 2, 3)), 0);
    kz_check("write only illegal", kz_ports_legal(kz_ports(base, 0, 1, 0)), 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Fault-free runs on every kind
  // ---------------------------------------------------------------------------
  function automatic void kz_check_clean();
    kz_ref_model model;
    model = new(KZ_DEFAULT_CFG);

    // March C- through both ports of the two-port SRAM
    model.run(kz_check_setup(16'h0020, 1));
    kz_check("2rw sessions", model.sessions.size(), 2);
    kz_check("2rw cycles", model.issue_cycles, 2 * 10 * 512);
    kz_check("2rw port 0", kz_check_port_count(model, KZ_CHECK_2RW, 0, 1'b0), 5120);
    kz_check("2rw port 1", kz_check_port_count(model, KZ_CHECK_2RW, 1, 1'b0), 5120);
    kz_check("2rw go", model.go, 1);

    // Companion March C-: 4 x 2 x 511 next companions and 512 same per pass
    model.run(kz_check_setup(16'h0020, 6));
    kz_check("2rw comp cycles", model.issue_cycles, 2 * 10 * 512);
    kz_check("2rw comp reads", model.companion_reads[KZ_CHECK_2RW], 2 * 4600);
    kz_check("2rw comp pass 0 on port 1", kz_check_port_count(model, KZ_CHECK_2RW, 1, 1'b1), 4600);
    kz_check("2rw comp go", model.go, 1);
    kz_check("2rw comp unknown", model.unknown_reads, 0);

    // Pass 1 puts the companion on port 0, which comes first at the pins
    kz_check("2rw pass 1 first port", model.accesses[KZ_CHECK_2RW][9720].port, 1);
    kz_check("2rw pass 1 w0 companion", model.accesses[KZ_CHECK_2RW][9720].companion, 0);
    kz_check("2rw pass 1 element 1 port", model.accesses[KZ_CHECK_2RW][9720+512].port, 0);
    kz_check("2rw pass 1 element 1 companion", model.accesses[KZ_CHECK_2RW][9720+512].companion, 1);
    kz_check("2rw pass 1 element 1 next", model.accesses[KZ_CHECK_2RW][9720+512].addr, 1);

    // 1R1W: companions beside writes only, none beside the final reads
    model.run(kz_check_setup(16'h0400, 6));
    kz_check("1r1w sessions", model.sessions.size(), 1);
    kz_check("1r1w comp reads", model.companion_reads[KZ_CHECK_1R1W], 4 * 1023);
    kz_check("1r1w writes on port 0", kz_check_port_count(model, KZ_CHECK_1R1W, 0, 1'b0), 5 * 1024);
    kz_check("1r1w reads on port 1", kz_check_port_count(model, KZ_CHECK_1R1W, 1, 1'b0), 5 * 1024);
    kz_check("1r1w go", model.go, 1);

    // 2R1W: pass 0 reads port 1 beside port 2, pass 1 the other way round
    model.run(kz_check_setup(16'h0040, 6));
    kz_check("2r1w sessions", model.sessions.size(), 2);
    kz_check("2r1w comp reads", model.companion_reads[KZ_CHECK_2R1W], 2 * 2296);
    kz_check("2r1w port 2 companions", kz_check_port_count(model, KZ_CHECK_2R1W, 2, 1'b1), 2296);
    kz_check("2r1w port 2 reads", kz_check_port_count(model, KZ_CHECK_2R1W, 2, 1'b0), 5 * 256);
    kz_check("2r1w writes", kz_check_port_count(model, KZ_CHECK_2R1W, 0, 1'b0), 2 * 5 * 256);
    kz_check("2r1w go", model.go, 1);

    // 2R2W: one write port and one read port per pass
    model.run(kz_check_setup(16'h0001, 6, 4'b1111));
    kz_check("2r2w accesses", model.accesses[KZ_CHECK_2R2W].size(), 4 * 2 * 1208);
    kz_check("2r2w port 1 writes", kz_check_port_count(model, KZ_CHECK_2R2W, 1, 1'b0), 4 * 5 * 64);
    kz_check("2r2w port 3 companions", kz_check_port_count(model, KZ_CHECK_2R2W, 3, 1'b1), 4 * 568);
    kz_check("2r2w go", model.go, 1);

    // All four kinds in one run of all memories with every background
    model.run(kz_check_setup('1, 6, 4'b1111));
    kz_check("cluster go", model.go, 1);
    kz_check("cluster unknown", model.unknown_reads, 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Port faults
  // ---------------------------------------------------------------------------
  function automatic void kz_check_port_faults();
    kz_ref_model model;
    model = new(KZ_DEFAULT_CFG);

    // Data-out bit 3 of port 2 stuck at 1 fails the R0 of pass 0 only
    model.add_fault(KZ_CHECK_2R2W, kz_data_out(2, 3, 1'b1));
    model.run(kz_check_setup(16'h0001, 1));
    kz_check("dout fails", model.fail_count[KZ_CHECK_2R2W], 3 * 64);
    kz_check("dout port", model.records[0].port, 2);
    kz_check("dout session", model.records[0].session, 0);
    kz_check("dout syndrome", model.records[0].syndrome, 'h08);
    kz_check("dout last session", model.records[191].session, 0);

    // With companions pass 1 reads port 2 beside every n0 and s0
    model.run(kz_check_setup(16'h0001, 6));
    kz_check("dout comp fails", model.fail_count[KZ_CHECK_2R2W], 192 + 4 * 63 + 64);
    kz_check("dout comp record 192 session", model.records[192].session, 1);
    kz_check("dout comp record 192 port", model.records[192].port, 2);
    kz_check("dout comp record 192 companion", model.records[192].companion, 1);
    kz_check("dout comp record 192 addr", model.records[192].addr, 1);
    kz_check("dout comp record 192 uop", model.records[192].uop, KZ_UOP_R0);
    kz_check("dout comp record 193 uop", model.records[193].uop, KZ_UOP_W1);
    model.clear_faults();

    // A decoder fault of port 1 escapes pass 0 and fails in pass 1
    model.add_fault(KZ_CHECK_2RW, kz_port_decoder(1, 1'b0, 'h10, 'h20));
    model.run(kz_check_setup(16'h0020, 1));
    kz_check("decoder detected", model.fail_mask[KZ_CHECK_2RW], 1);
    kz_check("decoder session", model.records[0].session, 1);
    kz_check("decoder port", model.records[0].port, 1);
    model.clear_faults();

    // Stop on the first fail, in the second session
    model.add_fault(KZ_CHECK_2R1W, kz_data_out(2, 0, 1'b1));
    begin
      kz_setup_t setup;
      setup           = kz_check_setup(16'h0040, 6);
      setup.stop_mode = KZ_STOP_FIRST;
      model.run(setup);
    end
    kz_check("stop", model.stopped, 1);
    kz_check("stop pass", model.stop_point.port_pass, 0);
    kz_check("stop comp", model.stop_point.comp, KZ_COMP_NEXT);
    kz_check("stop elem", model.stop_point.elem, 1);
    kz_check("stop step", model.stop_point.step, 0);
    kz_check("stop records", model.records.size(), 1);
    kz_check("stop record companion", model.records[0].companion, 1);
    model.clear_faults();
  endfunction

  // ---------------------------------------------------------------------------
  // Inter-port faults
  // ---------------------------------------------------------------------------
  function automatic void kz_check_inter_port();
    kz_ref_model model;
    int          victim;
    model = new(KZ_DEFAULT_CFG);

    // FOLD inverts column bit 0, so words 4 and 5 are column neighbours
    victim = kz_phys_neighbour(KZ_DEFAULT_CFG[KZ_CHECK_1R1W], 4, KZ_NEXT_COL_DOWN);
    kz_check("fold neighbour", victim, 5);
    kz_check("fold adjacent", kz_phys_adjacent(KZ_DEFAULT_CFG[KZ_CHECK_1R1W], 4, 5), 1);
    kz_check("fold not adjacent", kz_phys_adjacent(KZ_DEFAULT_CFG[KZ_CHECK_1R1W], 5, 6), 0);
    kz_check("swap columns", kz_phys_adjacent(KZ_DEFAULT_CFG[KZ_CHECK_2RW], 0, 1), 0);
    kz_check("swap row up", kz_phys_neighbour(KZ_DEFAULT_CFG[KZ_CHECK_2RW], 0, KZ_NEXT_ROW_UP), 12);
    kz_check("swap row down", kz_phys_neighbour(KZ_DEFAULT_CFG[KZ_CHECK_2RW], 0, KZ_NEXT_ROW_DOWN),
             8);

    // A write of word 4 disturbs the read of word 5 beside W1 and W0 of the
    // up elements. A plain march never reads beside a write.
    model.add_fault(KZ_CHECK_1R1W, kz_write_read(4, 5, 6));
    model.run(kz_check_setup(16'h0400, 1));
    kz_check("write read march c-", model.fail_count[KZ_CHECK_1R1W], 0);
    model.run(kz_check_setup(16'h0400, 6));
    kz_check("write read fails", model.fail_count[KZ_CHECK_1R1W], 2);
    kz_check("write read elem", model.records[0].elem, 1);
    kz_check("write read op", model.records[0].op_idx, 1);
    kz_check("write read uop", model.records[0].uop, KZ_UOP_W1);
    kz_check("write read addr", model.records[0].addr, 5);
    kz_check("write read port", model.records[0].port, 1);
    kz_check("write read companion", model.records[0].companion, 1);
    kz_check("write read syndrome", model.records[0].syndrome, 'h40);
    model.clear_faults();

    // A read of word 3 beside a read of word 2 disturbs the read of word 2,
    // once in each of the four next elements of both passes
    model.add_fault(KZ_CHECK_2R1W, kz_read_read(3, 2, 5));
    model.run(kz_check_setup(16'h0040, 1));
    kz_check("read read march c-", model.fail_count[KZ_CHECK_2R1W], 0);
    model.run(kz_check_setup(16'h0040, 6));
    kz_check("read read fails", model.fail_count[KZ_CHECK_2R1W], 8);
    kz_check("read read primary", model.records[0].companion, 0);
    kz_check("read read primary port", model.records[0].port, 1);
    kz_check("read read down companion", model.records[2].companion, 1);
    kz_check("read read down addr", model.records[2].addr, 2);
    kz_check("read read pass 1 port", model.records[4].port, 2);
    model.clear_faults();

    // Two reads of word 0x33 in the final element flip bit 7 and both fail,
    // the primary read first whatever its port
    model.add_fault(KZ_CHECK_2RW, kz_double_read(kz_cell(1'b0, 'h33, 7)));
    model.run(kz_check_setup(16'h0020, 1));
    kz_check("double read march c-", model.fail_count[KZ_CHECK_2RW], 0);
    model.run(kz_check_setup(16'h0020, 6));
    kz_check("double read fails", model.fail_count[KZ_CHECK_2RW], 4);
    kz_check("double read elem", model.records[0].elem, 5);
    kz_check("double read syndrome", model.records[0].syndrome, 'h80);
    kz_check("double read pass 1 primary", model.records[2].port, 1);
    kz_check("double read pass 1 primary flag", model.records[2].companion, 0);
    kz_check("double read pass 1 companion", model.records[3].port, 0);
    kz_check("double read seq", model.records[3].seq, model.records[0].seq + 3);
    model.clear_faults();
  endfunction

  // ---------------------------------------------------------------------------
  // Refusals and program errors
  // ---------------------------------------------------------------------------
  function automatic void kz_check_programs();
    kz_ref_model model;
    kz_setup_t   setup;
    model = new(KZ_DEFAULT_CFG);

    setup     = kz_check_setup(16'h0400, 6);
    setup.raw = 1'b1;
    kz_check("raw companions refused", model.start_refusal(setup, 1'b0), KZ_ERR_START_ALG);
    setup              = kz_check_setup(16'h0400, 6);
    setup.spare_region = 1'b1;
    kz_check("spare companions refused", model.start_refusal(setup, 1'b0), KZ_ERR_START_ALG);
    setup             = kz_check_setup(16'h0400, 6);
    setup.transparent = 1'b1;
    kz_check("transparent companions refused", model.start_refusal(setup, 1'b0),
             KZ_ERR_START_TRANSP);
    kz_check("alg 7 refused", model.start_refusal(kz_check_setup(16'h0400, 7), 1'b0),
             KZ_ERR_START_ALG);
    kz_check("alg 6 taken", model.start_refusal(kz_check_setup(16'h0400, 6), 1'b0), -1);
    setup     = kz_check_setup(16'h0400, 0);
    setup.raw = 1'b1;
    kz_check("ram raw taken", model.start_refusal(setup, 1'b0), -1);

    // Next companion in the first element: nothing is issued
    model.load_ucode(0, kz_ref_elem(KZ_DIR_UP, KZ_UOP_W0));
    model.load_ucode_comp(0, kz_ref_comp_word(kz_ref_comp(KZ_COMP_NEXT, 2'b00)));
    model.load_ucode(1, kz_ref_end());
    setup            = kz_check_setup(16'h0400, 0);
    setup.companions = 1'b1;
    model.run(setup);
    kz_check("first next error", model.program_error, 1);
    kz_check("first next aborted", model.aborted, 1);
    kz_check("first next cycles", model.issue_cycles, 0);
    kz_check("first next bit", model.errors[KZ_ERR_PROGRAM], 1);

    // An instruction write clears the companion word of its entry
    model.clear_errors();
    model.load_ucode(0, kz_ref_elem(KZ_DIR_UP, KZ_UOP_W0));
    model.run(setup);
    kz_check("cleared word", model.program_error, 0);
    kz_check("cleared word go", model.go, 1);

    // Next companion at the loop target, reached with the second background
    model.load_ucode(0, kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0));
    model.load_ucode(1, kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0, KZ_UOP_W1));
    model.load_ucode_comp(1, kz_ref_comp_word(kz_ref_comp(KZ_COMP_NEXT, 2'b00)));
    model.load_ucode(2, kz_ref_loop(1));
    model.load_ucode(3, kz_ref_end());
    setup            = kz_check_setup(16'h0400, 0, 4'b0011);
    setup.companions = 1'b1;
    model.clear_errors();
    model.run(setup);
    kz_check("loop next error", model.program_error, 1);
    kz_check("loop next cycles", model.issue_cycles, 3 * 1024);
    kz_check("loop next companions", model.companion_reads[KZ_CHECK_1R1W], 0);

    // The same program with one background runs, but not when undeclared
    setup.bg_set = 4'b0001;
    model.run(setup);
    kz_check("one background go", model.go, 1);
    setup.companions = 1'b0;
    model.clear_errors();
    model.run(setup);
    kz_check("undeclared error", model.program_error, 1);
    kz_check("undeclared cycles", model.issue_cycles, 1024);
    setup.companions = 1'b1;
    setup.raw        = 1'b1;
    model.run(setup);
    kz_check("raw ram error", model.program_error, 1);

    // Same companion beside a write
    model.load_ucode(1, kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0, KZ_UOP_W1));
    model.load_ucode_comp(1, kz_ref_comp_word(
                          kz_ref_comp(KZ_COMP_NONE), kz_ref_comp(KZ_COMP_SAME, 2'b00)));
    setup     = kz_check_setup(16'h0400, 0);
    setup.companions = 1'b1;
    model.run(setup);
    kz_check("same beside write error", model.program_error, 1);

    // Lane polarity of a companion: pol bit 0 is the even lanes
    model.load_ucode(0, kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W1E));
    model.load_ucode(1, kz_ref_elem(KZ_DIR_UP, KZ_UOP_R10));
    model.load_ucode_comp(1, kz_ref_comp_word(kz_ref_comp(KZ_COMP_NEXT, kz_ref_comp_pol(KZ_UOP_R10))
                          ));
    model.load_ucode(2, kz_ref_end());
    setup            = kz_check_setup(16'h0020, 0);
    setup.companions = 1'b1;
    model.run(setup);
    kz_check("lane pol value", kz_ref_comp_pol(KZ_UOP_R10), 2'b01);
    kz_check("lane pol go", model.go, 1);
    kz_check("lane pol data", model.accesses[KZ_CHECK_2RW][513].wdata & 'hFFFF_FFFF, 'h00FF_00FF);
    kz_check("lane pol companion", model.accesses[KZ_CHECK_2RW][513].companion, 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Boundary register and transparent runs
  // ---------------------------------------------------------------------------
  function automatic void kz_check_wbr_tm();
    kz_ref_tm_model tm;
    kz_setup_t      setup;
    kz_check("wbr 2r2w", kz_ref_wbr_segment(KZ_DEFAULT_CFG[KZ_CHECK_2R2W]), 34 + 24 + 15 + 15);
    kz_check("wbr 2rw", kz_ref_wbr_segment(KZ_DEFAULT_CFG[KZ_CHECK_2RW]), 115 + 114);
    kz_check("wbr 2r1w", kz_ref_wbr_segment(KZ_DEFAULT_CFG[KZ_CHECK_2R1W]), 60 + 25 + 25);
    kz_check("wbr 1r1w", kz_ref_wbr_segment(KZ_DEFAULT_CFG[KZ_CHECK_1R1W]), 38 + 20);
    kz_check("wbr 1r1w port 1", kz_ref_wbr_port_offset(KZ_DEFAULT_CFG[KZ_CHECK_1R1W], 1), 38);

    // Ring conflicts compare the cells a port has
    begin
      kz_mem_req_t                         req;
      kz_mem_port_req_t [KZ_PORTS_MAX-1:1] port_req;
      req              = '0;
      port_req         = '0;
      req.ce           = 1'b1;
      req.we           = 1'b1;
      req.addr         = 'h10;
      port_req[1].ce   = 1'b1;
      port_req[1].addr = 'h10;
      kz_check("ring 2rw conflict", kz_ref_ring_conflict(KZ_DEFAULT_CFG[KZ_CHECK_2RW], req, port_req
               ), 1);
      kz_check("ring 1r1w conflict", kz_ref_ring_conflict(
               KZ_DEFAULT_CFG[KZ_CHECK_1R1W], req, port_req), 1);
      port_req[1].addr = 'h11;
      kz_check("ring other word", kz_ref_ring_conflict(KZ_DEFAULT_CFG[KZ_CHECK_2RW], req, port_req),
               0);
      req.we           = 1'b0;
      port_req[1].we   = 1'b1;
      port_req[1].addr = 'h10;
      kz_check("ring read port we", kz_ref_ring_conflict(
               KZ_DEFAULT_CFG[KZ_CHECK_1R1W], req, port_req), 0);
      kz_check("ring 2rw port 1 writes", kz_ref_ring_conflict(
               KZ_DEFAULT_CFG[KZ_CHECK_2RW], req, port_req), 1);
      port_req[1].spare_row = 1'b1;
      kz_check("ring spare row", kz_ref_ring_conflict(KZ_DEFAULT_CFG[KZ_CHECK_2RW], req, port_req),
               0);

      // Without spare rows the spare cell of port 0 is left out
      req              = '0;
      port_req         = '0;
      req.ce           = 1'b1;
      req.we           = 1'b1;
      req.spare_row    = 1'b1;
      req.addr         = 'h27;
      port_req[2].ce   = 1'b1;
      port_req[2].addr = 'h27;
      kz_check("ring spare cell without spare rows", kz_ref_ring_conflict(
               KZ_DEFAULT_CFG[KZ_CHECK_2R1W], req, port_req), 1);
      req              = '0;
      port_req         = '0;
      port_req[1].ce   = 1'b1;
      port_req[2].ce   = 1'b1;
      kz_check("ring two reads", kz_ref_ring_conflict(KZ_DEFAULT_CFG[KZ_CHECK_2R1W], req, port_req),
               0);
    end

    // A transparent March C- runs both passes in every port pass
    tm = new(KZ_DEFAULT_CFG);
    for (int unsigned i = 0; i < 512; i++) tm.preload(KZ_CHECK_2RW, i, 32'(i * 7919));
    setup     = kz_check_setup(16'h0020, 1);
    setup.record_en = 1'b0;
    tm.run(setup);
    kz_check("tm sessions", tm.sessions.size(), 2);
    kz_check("tm go", tm.go, 1);
    kz_check("tm accesses", tm.accesses[KZ_CHECK_2RW].size(), 2 * (5 + 9) * 512);
    kz_check("tm pass 1 port", tm.accesses[KZ_CHECK_2RW][14*512].port, 1);
    kz_check("tm content", tm.content(KZ_CHECK_2RW, 100), 100 * 7919);

    // A stuck data-out bit of port 1 fails the second pass only
    tm.add_fault(KZ_CHECK_2RW, kz_data_out(1, 4, 1'b1));
    tm.run(setup);
    kz_check("tm dout fails", tm.fail_mask[KZ_CHECK_2RW], 1);
  endfunction

  // Returns the number of failed checks
  function automatic int unsigned kz_ref_port_selftest();
    kz_check_failures = 0;
    kz_check_plans();
    kz_check_kinds();
    kz_check_clean();
    kz_check_port_faults();
    kz_check_inter_port();
    kz_check_programs();
    kz_check_wbr_tm();
    return kz_check_failures;
  endfunction

endpackage
