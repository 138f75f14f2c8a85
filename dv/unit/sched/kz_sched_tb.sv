// =============================================================================
// kz_sched_tb.sv : session planner and scheduler unit testbench
// =============================================================================

module kz_sched_tb;
  import kz_pkg::*;

  // ---------------------------------------------------------------------------
  // Clusters
  // ---------------------------------------------------------------------------
  // The wide and ROM clusters are those of the planner proof
  localparam kz_cluster_cfg_t WIDE_CFG = kz_plan_clusters_pkg::KZ_WIDE_CFG;
  localparam kz_cluster_cfg_t ROM_CFG = kz_plan_clusters_pkg::KZ_ROM_CFG;

  localparam int unsigned DEFAULT_BUDGET = KZ_DEFAULT_BUDGET;
  localparam int unsigned WIDE_BUDGET = kz_plan_clusters_pkg::KZ_WIDE_BUDGET;
  localparam int unsigned ROM_BUDGET = kz_plan_clusters_pkg::KZ_ROM_BUDGET;
  localparam int unsigned NUM_DUTS = 4;
  localparam int unsigned RUNS = 400;

  // ---------------------------------------------------------------------------
  // Clock and DUTs
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [KZ_NUM_MEMS-1:0]    mask;
    logic [KZ_PORT_PASS_W-1:0] pass;
    logic                      rom;
    logic [KZ_LOG2_W-1:0]      log2;
  } session_t;

  logic                                           clk;
  logic                                           rst_n;
  logic                                           start;
  logic [    KZ_NUM_MEMS-1:0]                     mask;
  logic [    KZ_BUDGET_W-1:0]                     budget;
  logic                                           companions;
  logic                                           spare_region;
  logic [       NUM_DUTS-1:0][  KZ_SESSION_W:0]   index;
  logic [       NUM_DUTS-1:0][ KZ_NUM_MEMS-1:0]   session_mask;
  logic [       NUM_DUTS-1:0][KZ_PORT_PASS_W-1:0] session_pass;
  logic [       NUM_DUTS-1:0]                     session_rom;
  logic [       NUM_DUTS-1:0][   KZ_LOG2_W-1:0]   session_log2;
  logic [       NUM_DUTS-1:0]                     ready;
  logic [       NUM_DUTS-1:0]                     exists;
  logic [       NUM_DUTS-1:0][  KZ_SESSION_W:0]   count;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // One planner per cluster with its own lookup index
  function automatic kz_cluster_cfg_t cluster_of(input int unsigned dut);
    case (dut)
      0:       return KZ_DEFAULT_CFG;
      1:       return WIDE_CFG;
      2:       return KZ_PNR_CFG;
      default: return ROM_CFG;
    endcase
  endfunction

  function automatic int unsigned budget_of(input int unsigned dut);
    case (dut)
      1:       return WIDE_BUDGET;
      3:       return ROM_BUDGET;
      default: return DEFAULT_BUDGET;
    endcase
  endfunction

  for (genvar d = 0; d < NUM_DUTS; d++) begin : g_dut
    kz_sched_plan #(
        .MEM_CFG     (cluster_of(d)),
        .POWER_BUDGET(budget_of(d))
    ) u_plan (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .start_i       (start),
        .mask_i        (mask),
        .budget_i      (budget),
        .companions_i  (companions),
        .spare_region_i(spare_region),
        .index_i       (index[d]),
        .session_mask_o(session_mask[d]),
        .session_pass_o(session_pass[d]),
        .session_rom_o (session_rom[d]),
        .session_log2_o(session_log2[d]),
        .ready_o       (ready[d]),
        .exists_o      (exists[d]),
        .count_o       (count[d])
    );
  end

  // Scheduler and sequencer on the layout cluster, with its own stimulus
  int unsigned run_passed;
  int unsigned run_failed;
  logic        run_done;

  kz_sched_run_check u_run (
      .clk_i   (clk),
      .passed_o(run_passed),
      .failed_o(run_failed),
      .done_o  (run_done)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int passed;
  int failed;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("sched: FAIL %s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expected plan
  // ---------------------------------------------------------------------------
  // Written from the port and weight rules of the interface specification:
  // passes of a read-write memory are its ports, those of a register file the
  // larger of its write and read port counts. A memory with two read-capable
  // ports or a register file counts twice in a run with companions. A ROM
  // (one read-only port and nothing else) takes no port pass. The ROMs of the
  // run follow the last pass as one more group, each at its own weight, and
  // in a spare-region run a ROM session steps over the largest column mux.
  // The functions read only some fields of a memory.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit rom_of(input kz_mem_cfg_t cfg);
    return (cfg.rw_ports == 0) && (cfg.w_ports == 0) && (cfg.r_ports == 1);
  endfunction

  function automatic int unsigned passes_of(input kz_mem_cfg_t cfg);
    int unsigned w;
    int unsigned r;
    if (cfg.rw_ports != 0) return int'(cfg.rw_ports);
    w = int'(cfg.w_ports);
    r = int'(cfg.r_ports);
    return (w > r) ? w : r;
  endfunction

  function automatic int unsigned weight_of(input kz_mem_cfg_t cfg, input bit doubled);
    bit takes;
    takes = (cfg.rw_ports == 2) || (cfg.rw_ports == 0) && !rom_of(cfg);
    return (doubled && takes) ? 2 * int'(cfg.weight) : int'(cfg.weight);
  endfunction

  function automatic int unsigned depth_of(input kz_mem_cfg_t cfg, input bit spare);
    if (!spare) return int'(cfg.depth_log2);
    if (rom_of(cfg)) return int'(cfg.mux_log2);
    if (cfg.spare_rows == 0) return 0;
    return $clog2(int'(cfg.spare_rows)) + int'(cfg.mux_log2);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic void expected_plan(
      input kz_cluster_cfg_t cfg, input int unsigned power, input logic [KZ_NUM_MEMS-1:0] run_mask,
      input int unsigned run_budget, input bit doubled, input bit spare, ref session_t plan[$]);
    int unsigned cap;
    session_t    current;
    int unsigned sum;
    plan.delete();
    cap = (run_budget == 0 || run_budget > power) ? power : run_budget;
    for (int unsigned p = 0; p < 4; p++) begin
      bit rom_group;
      rom_group = (p == 3);
      current   = '{mask: '0, pass: rom_group ? '0 : KZ_PORT_PASS_W'(p), rom: rom_group, log2: '0};
      sum       = 0;
      for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
        if (!run_mask[m] || (rom_of(cfg[m]) != rom_group)) continue;
        if (!rom_group && passes_of(cfg[m]) <= p) continue;
        if (current.mask != '0 && sum + weight_of(cfg[m], doubled) > cap) begin
          plan.push_back(current);
          current = '{mask: '0, pass: current.pass, rom: rom_group, log2: '0};
          sum     = 0;
        end
        current.mask[m] = 1'b1;
        sum += weight_of(cfg[m], doubled);
        if (depth_of(cfg[m], spare) > int'(current.log2)) begin
          current.log2 = KZ_LOG2_W'(depth_of(cfg[m], spare));
        end
      end
      if (current.mask != '0) plan.push_back(current);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One run
  // ---------------------------------------------------------------------------
  // The lookups follow the scheduler: index 0 in the cycle after the start,
  // then each index in turn after a random gap, taken when ready_o is high.
  task automatic run_plan(input logic [KZ_NUM_MEMS-1:0] run_mask,
                          input logic [KZ_BUDGET_W-1:0] run_budget, input bit doubled,
                          input bit spare, input int unsigned max_gap, input string name);
    session_t expected[NUM_DUTS][$];
    int unsigned next[NUM_DUTS];
    int unsigned cycles;
    bit done;

    for (int d = 0; d < NUM_DUTS; d++) begin
      expected_plan(cluster_of(d), budget_of(d), run_mask, int'(run_budget), doubled, spare,
                    expected[d]);
    end

    @(negedge clk);
    start        = 1'b1;
    mask         = run_mask;
    budget       = run_budget;
    companions   = doubled;
    spare_region = spare;
    index        = '0;
    @(negedge clk);
    start        = 1'b0;
    mask         = KZ_NUM_MEMS'($urandom());
    budget       = KZ_BUDGET_W'($urandom());
    companions   = 1'($urandom());
    spare_region = 1'($urandom());

    next   = '{default: 0};
    cycles = 0;
    done   = 1'b0;
    while (!done && cycles < 400) begin
      done = 1'b1;
      for (int d = 0; d < NUM_DUTS; d++) begin
        if (next[d] < expected[d].size()) begin
          done = 1'b0;
          check(exists[d], $sformatf("%s dut %0d session %0d exists", name, d, next[d]));
          if (ready[d]) begin
            check(session_mask[d] == expected[d][next[d]].mask, $sformatf(
                  "%s dut %0d session %0d mask %h, expected %h",
                  name,
                  d,
                  next[d],
                  session_mask[d],
                  expected[d][next[d]].mask
                  ));
            check(session_pass[d] == expected[d][next[d]].pass, $sformatf(
                  "%s dut %0d session %0d pass %0d, expected %0d",
                  name,
                  d,
                  next[d],
                  session_pass[d],
                  expected[d][next[d]].pass
                  ));
            check(session_rom[d] == expected[d][next[d]].rom, $sformatf(
                  "%s dut %0d session %0d rom %0d, expected %0d",
                  name,
                  d,
                  next[d],
                  session_rom[d],
                  expected[d][next[d]].rom
                  ));
            check(session_log2[d] == expected[d][next[d]].log2, $sformatf(
                  "%s dut %0d session %0d depth %0d, expected %0d",
                  name,
                  d,
                  next[d],
                  session_log2[d],
                  expected[d][next[d]].log2
                  ));
            next[d]++;
            index[d] = (KZ_SESSION_W + 1)'(next[d]);
          end
        end
      end
      if (!done && max_gap > 0) begin
        repeat ($urandom_range(max_gap, 0)) @(negedge clk);
      end
      @(negedge clk);
      cycles++;
    end

    // After the last session the planner has no more and counts them all
    for (int d = 0; d < NUM_DUTS; d++) begin
      check(next[d] == expected[d].size(), $sformatf(
            "%s dut %0d looked up %0d of %0d sessions", name, d, next[d], expected[d].size()));
      check(!exists[d] && !ready[d], $sformatf("%s dut %0d no session after the last", name, d));
      check(count[d] == (KZ_SESSION_W + 1)'(expected[d].size()), $sformatf(
            "%s dut %0d count %0d, expected %0d", name, d, count[d], expected[d].size()));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  initial begin
    passed       = 0;
    failed       = 0;
    rst_n        = 1'b0;
    start        = 1'b0;
    mask         = '0;
    budget       = '0;
    companions   = 1'b0;
    spare_region = 1'b0;
    index        = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Directed plans
    run_plan('1, KZ_BUDGET_W'(0), 1'b0, 1'b0, 0, "all, default cap");
    run_plan('1, KZ_BUDGET_W'(8), 1'b0, 1'b0, 0, "all, cap 8");
    run_plan('1, KZ_BUDGET_W'(8), 1'b1, 1'b0, 0, "all, cap 8, companions");
    run_plan('1, KZ_BUDGET_W'(1), 1'b1, 1'b0, 0, "all, cap 1, companions");
    run_plan('1, KZ_BUDGET_W'(0), 1'b1, 1'b0, 2, "all, default cap, companions");
    run_plan('1, KZ_BUDGET_W'(63), 1'b1, 1'b1, 1, "all, cap 63, companions, spare region");
    run_plan(16'h0001, KZ_BUDGET_W'(0), 1'b1, 1'b0, 0, "memory 0 alone");
    run_plan(16'h0461, KZ_BUDGET_W'(2), 1'b1, 1'b0, 3, "multi-port memories, cap 2");
    run_plan(16'h8000, KZ_BUDGET_W'(0), 1'b0, 1'b1, 0, "memory 15, spare region");

    // ROM groups: ROMs alone, ROMs after three passes, companions and spare
    // rows, a cap of 1 for the longest plan, and single ROMs
    run_plan(16'hA526, KZ_BUDGET_W'(0), 1'b0, 1'b0, 0, "ROMs alone");
    run_plan(16'hA526, KZ_BUDGET_W'(3), 1'b1, 1'b1, 1, "ROMs alone, cap 3, spare region");
    run_plan('1, KZ_BUDGET_W'(1), 1'b0, 1'b0, 0, "all, cap 1");
    run_plan('1, KZ_BUDGET_W'(1), 1'b1, 1'b1, 2, "all, cap 1, companions, spare region");
    run_plan('1, KZ_BUDGET_W'(9), 1'b1, 1'b0, 0, "all, cap 9, companions");
    run_plan(16'h0A00, KZ_BUDGET_W'(0), 1'b1, 1'b0, 0, "memories 9 and 11");
    run_plan(16'h0200, KZ_BUDGET_W'(0), 1'b0, 1'b1, 0, "memory 9, spare region");
    run_plan(16'h2001, KZ_BUDGET_W'(5), 1'b0, 1'b0, 3, "memories 0 and 13, cap 5");
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      run_plan(KZ_NUM_MEMS'(1) << m, KZ_BUDGET_W'($urandom()), 1'($urandom()), 1'($urandom()),
               $urandom_range(2, 0), $sformatf("memory %0d alone", m));
    end

    // Random plans, with gaps that let the planner run ahead or keep pace
    for (int run = 0; run < RUNS; run++) begin
      logic [KZ_NUM_MEMS-1:0] run_mask;
      run_mask = KZ_NUM_MEMS'($urandom());
      if (run_mask == '0) run_mask = KZ_NUM_MEMS'(1) << $urandom_range(KZ_NUM_MEMS - 1, 0);
      run_plan(run_mask, KZ_BUDGET_W'($urandom()), 1'($urandom()), 1'($urandom()), $urandom_range(
               3, 0), $sformatf("random run %0d", run));
    end

    wait (run_done);
    passed += int'(run_passed);
    failed += int'(run_failed);
    $display("sched: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
