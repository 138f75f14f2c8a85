// =============================================================================
// kz_bira_lane.sv : one kz_bira fed random fault maps
// =============================================================================

module kz_bira_lane
  import kz_pkg::*;
  import kz_tb_pkg::*;
  import kz_ref_pkg::*;
  import kz_ref_bira_pkg::*;
  import kz_bira_maps_pkg::*;
#(
    parameter kz_mem_cfg_t     BASE       = kz_mem(8, 16, 2, 1, 0, 0, 1, KZ_SCRAMBLE_NONE),
    parameter int unsigned     SPARE_ROWS = 2,
    parameter int unsigned     SPARE_COLS = 2,
    parameter int unsigned     TARGET     = 1000,
    parameter longint unsigned SEED       = 1
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned maps_o,
    output int unsigned repairable_o,
    output int unsigned repaired_o,
    output int unsigned physical_o,
    output int unsigned physical_repaired_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);

  // verilog_format: off  Verible does not align localparam values
  localparam kz_mem_cfg_t CFG           = kz_mem(BASE.depth_log2, BASE.width, BASE.mux_log2,
                                                 BASE.read_latency, SPARE_ROWS, SPARE_COLS,
                                                 BASE.weight, BASE.scramble);
  localparam int unsigned Index         = (SPARE_ROWS * 5 + SPARE_COLS) % KZ_NUM_MEMS;
  localparam int unsigned MapLimit      = 40 * TARGET;
  localparam int unsigned CountMax      = 1 + (3 * (SPARE_ROWS + SPARE_COLS)) / 2;
  localparam int unsigned GapMax        = 4;    // cycles without a fail between fails
  localparam int unsigned BurstPct      = 70;   // fails sent back to back
  localparam int unsigned FinishMax     = 3;    // extra cycles before finish
  localparam int unsigned ReportMax     = 20;
  localparam int unsigned ExtraReadsMax = 200;  // longest stream given further runs
  localparam int unsigned HeldPct       = 10;
  localparam int unsigned IgnoredPct    = 5;
  localparam int unsigned IncompletePct = 5;
  localparam int unsigned ResetPct      = 3;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                  rst_n;
  kz_bira_ctl_t          ctl;
  kz_repair_t            segment;
  logic                  read_fail;
  logic [KZ_TDATA_W-1:0] read_syndrome;
  logic [  KZ_ROW_W-1:0] read_row;
  kz_bira_sol_t          sol;

  kz_bira #(
      .CFG  (CFG),
      .INDEX(Index)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .ctl_i     (ctl),
      .segment_i (segment),
      .fail_i    (read_fail),
      .syndrome_i(read_syndrome),
      .row_i     (read_row),
      .sol_o     (sol)
  );

  // ---------------------------------------------------------------------------
  // Drive one run
  // ---------------------------------------------------------------------------
  kz_bira_case     trial;
  kz_bira_geom_t   geom;
  longint unsigned stream_state;

  function automatic int unsigned pick(input int unsigned limit);
    stream_state = kz_mix64(stream_state);
    return (limit == 0) ? 0 : int'(stream_state % longint'(limit));
  endfunction

  task automatic idle_cycle();
    @(negedge clk_i);
    ctl.start     = 1'b0;
    ctl.finish    = 1'b0;
    ctl.complete  = 1'b0;
    read_fail     = 1'b0;
    read_syndrome = '0;
    read_row      = KZ_ROW_W'(pick(geom.rows));
  endtask

  // The last read comes at least 2 cycles before finish. The segment holds
  // its value only in the start cycle, because the analyzer samples it there.
  task automatic drive_run(input bit spare_region, input kz_bira_read_t reads[$],
                           input bit complete = 1'b1, input bit selected = 1'b1,
                           input bit raw = 1'b1, input kz_repair_t held = '0);
    @(negedge clk_i);
    ctl.start        = 1'b1;
    ctl.finish       = 1'b0;
    ctl.complete     = 1'b0;
    ctl.raw          = raw;
    ctl.spare_region = spare_region;
    ctl.mask         = KZ_NUM_MEMS'(pick(1 << KZ_NUM_MEMS));
    ctl.mask[Index]  = selected;
    segment          = held;
    read_fail        = 1'b0;
    read_syndrome    = '0;

    foreach (reads[i]) begin
      int unsigned gap = (pick(100) < BurstPct) ? 0 : pick(GapMax + 1);
      repeat (gap) idle_cycle();
      @(negedge clk_i);
      ctl.start     = 1'b0;
      segment       = random_lines();
      read_fail     = 1'b1;
      read_syndrome = reads[i].syndrome;
      read_row      = KZ_ROW_W'(reads[i].row);
    end

    repeat (1 + pick(FinishMax)) idle_cycle();
    @(negedge clk_i);
    segment      = random_lines();
    ctl.finish   = 1'b1;
    ctl.complete = complete;
    @(negedge clk_i);
    ctl.finish   = 1'b0;
    ctl.complete = 1'b0;
    repeat (KZ_BIRA_VERDICT_LAT) @(negedge clk_i);
  endtask

  // Starts a main-array run and asserts rst_ni after some of its reads
  task automatic drive_reset(input kz_bira_read_t reads[$]);
    int unsigned cut = pick(reads.size() + 1);
    @(negedge clk_i);
    ctl.start        = 1'b1;
    ctl.raw          = 1'b1;
    ctl.spare_region = 1'b0;
    ctl.mask[Index]  = 1'b1;
    for (int unsigned i = 0; i < cut; i++) begin
      @(negedge clk_i);
      ctl.start     = 1'b0;
      read_fail     = 1'b1;
      read_syndrome = reads[i].syndrome;
      read_row      = KZ_ROW_W'(reads[i].row);
    end
    @(negedge clk_i);
    ctl.start = 1'b0;
    read_fail = 1'b0;
    rst_n     = 1'b0;
    @(negedge clk_i);
    rst_n = 1'b1;
    repeat (2) @(negedge clk_i);
  endtask

  // Held lines on distinct rows and bits, enables on missing spares included.
  // A segment never holds one row or bit twice, because it comes from a
  // solution.
  function automatic kz_repair_t random_lines();
    kz_repair_t  lines;
    int unsigned row_span = geom.rows / KZ_SPARE_MAX;
    int unsigned bit_span = geom.width / KZ_SPARE_MAX;
    lines = '0;
    for (int j = 0; j < KZ_SPARE_MAX; j++) begin
      lines.row_en[j]   = (pick(3) == 0);
      lines.row_addr[j] = KZ_ROW_W'(j * row_span + pick(row_span));
      lines.col_en[j]   = (pick(3) == 0);
      lines.col_bit[j]  = KZ_BIT_IDX_W'(j * bit_span + pick(bit_span));
    end
    return lines;
  endfunction

  // ---------------------------------------------------------------------------
  // Map loop
  // ---------------------------------------------------------------------------
  int unsigned maps;
  int unsigned repairable;
  int unsigned repaired;
  int unsigned physical;
  int unsigned physical_repaired;
  int unsigned passed;
  int unsigned failed;
  int unsigned misses;
  bit          done;

  assign done_o              = done;
  assign maps_o              = maps;
  assign repairable_o        = repairable;
  assign repaired_o          = repaired;
  assign physical_o          = physical;
  assign physical_repaired_o = physical_repaired;
  assign passed_o            = passed;
  assign failed_o            = failed;

  function automatic void report(input string kind, input string detail);
    if (kind != "miss" && failed > ReportMax) return;
    $display("bira Rs=%0d Cs=%0d %s: seed 0x%016h,%s, %s", SPARE_ROWS, SPARE_COLS, kind,
             trial.seed, trial.gen.summary, detail);
  endfunction

  function automatic void compare(input string kind, input kz_bira_sol_t expected);
    if (sol !== expected) begin
      failed++;
      report(kind, $sformatf("expected %s, seen %s", kz_bira_sol_str(expected), kz_bira_sol_str(sol)
             ));
    end else begin
      passed++;
    end
  endfunction

  initial begin
    geom              = kz_bira_geom(CFG);
    trial             = new(CFG);
    stream_state      = kz_mix64(SEED ^ 64'h5EED_0B1A);
    maps              = 0;
    repairable        = 0;
    repaired          = 0;
    physical          = 0;
    physical_repaired = 0;
    passed            = 0;
    failed            = 0;
    misses            = 0;
    done              = 1'b0;
    rst_n             = 1'b0;
    ctl               = '0;
    segment           = '0;
    read_fail         = 1'b0;
    read_syndrome     = '0;
    read_row          = '0;
    repeat (3) @(negedge clk_i);

    while (repairable < TARGET && maps < MapLimit) begin
      string         why;
      int unsigned   extra;
      int unsigned   cut;
      kz_repair_t    held;
      kz_bira_read_t part[$];

      trial.prepare(kz_mix64(SEED ^ (64'(maps) << 8) ^ (64'(SPARE_ROWS) << 4) ^ 64'(SPARE_COLS)),
                    CountMax);
      if (trial.second_opinion >= 0) begin
        if (trial.second_opinion != int'(trial.can_repair) ||
            trial.second_opinion != int'(trial.can_repair_physical)) begin
          failed++;
          report("allocator disagrees with the subset search", trial.map.str());
        end else begin
          passed++;
        end
      end

      // Fresh analyzer for every map
      @(negedge clk_i);
      rst_n = 1'b0;
      @(negedge clk_i);
      rst_n = 1'b1;
      drive_run(1'b1, trial.spare_reads);
      drive_run(1'b0, trial.main_reads);

      // Checks
      maps++;
      compare("mismatch", trial.expected);
      if (sol.repairable) begin
        why = trial.map.check_repair(sol.repair);
        if (why != "") begin
          failed++;
          report("bad repair", why);
        end
      end
      if (trial.can_repair) begin
        repairable++;
        if (sol.valid && sol.repairable) begin
          repaired++;
        end else begin
          misses++;
          report("miss", trial.map.str());
        end
      end else if (sol.repairable) begin
        failed++;
        report("repaired a map the allocator calls unrepairable", trial.map.str());
      end
      if (trial.can_repair_physical) begin
        physical++;
        if (sol.valid && sol.repairable) physical_repaired++;
      end

      // Further runs on the same map
      extra = pick(100);
      if (trial.main_reads.size() > ExtraReadsMax) extra = 100;
      if (extra < HeldPct) begin
        held = (sol.repairable && pick(2) == 0) ? sol.repair : random_lines();
        trial.model.run(1'b0, trial.main_reads, 1'b1, held);
        drive_run(1'b0, trial.main_reads, 1'b1, 1'b1, 1'b1, held);
        compare("held lines", trial.model.sol);
      end else if (extra < HeldPct + IgnoredPct) begin
        drive_run(1'(pick(2)), trial.main_reads, 1'b1, 1'(pick(2)), 1'b0);
        drive_run(1'b0, trial.main_reads, 1'b1, 1'b0, 1'b1);
        compare("run ignored", trial.model.sol);
      end else if (extra < HeldPct + IgnoredPct + IncompletePct) begin
        cut = pick(trial.main_reads.size() + 1);
        part.delete();
        for (int unsigned i = 0; i < cut; i++) part.push_back(trial.main_reads[i]);
        trial.model.run(1'b0, part, 1'b0);
        drive_run(1'b0, part, 1'b0);
        compare("incomplete run", trial.model.sol);
      end else if (extra < HeldPct + IgnoredPct + IncompletePct + ResetPct) begin
        trial.model.reset();
        drive_reset(trial.main_reads);
        compare("reset in a run", trial.model.sol);
      end
    end

    done = 1'b1;
  end

endmodule
