// =============================================================================
// kz_bira_tb.sv : kz_bira unit testbench and repair-rate run
// =============================================================================

module kz_bira_tb
  import kz_pkg::*;
#(
    // Memory of KZ_DEFAULT_CFG whose geometry the analyzers take, or -1 for
    // 256 words of 16 bits with a mux of 4
    parameter int MEMORY = -1,

    // Spare rows of the pairs that are built and run, or -1 for every pair
    parameter int ROWS = -1
);

  // verilog_format: off  Verible does not align localparam values
  localparam kz_mem_cfg_t     Base       = (MEMORY < 0)
                                           ? kz_mem(8, 16, 2, 1, 0, 0, 1, KZ_SCRAMBLE_NONE)
                                           : KZ_DEFAULT_CFG[(MEMORY < 0) ? 0 : MEMORY];
  localparam int unsigned     SpareMax   = KZ_SPARE_MAX;
  localparam int unsigned     Pairs      = (SpareMax + 1) * (SpareMax + 1);
  localparam int unsigned     RowsFirst  = (ROWS < 0) ? 0 : ROWS;
  localparam int unsigned     RowsLast   = (ROWS < 0) ? SpareMax : ROWS;
  localparam int unsigned     PairFirst  = RowsFirst * (SpareMax + 1);
  localparam int unsigned     PairLast   = (RowsLast + 1) * (SpareMax + 1) - 1;
  localparam int unsigned     PairsRun   = PairLast - PairFirst + 1;
  localparam int unsigned     Target     = 1000;
  localparam int unsigned     RatePct    = 95;
  localparam longint unsigned Seed       = 64'h4B5A_B1A0;
  localparam realtime         ClkPeriod  = 12.5ns;
  // verilog_format: on

  logic        clk;
  logic        done       [Pairs];
  int unsigned maps       [Pairs];
  int unsigned repairable [Pairs];
  int unsigned repaired   [Pairs];
  int unsigned physical   [Pairs];
  int unsigned covered    [Pairs];
  int unsigned passed     [Pairs];
  int unsigned failed     [Pairs];

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // One analyzer per spare pair
  // ---------------------------------------------------------------------------
  for (genvar rows = RowsFirst; rows <= RowsLast; rows++) begin : g_rows
    for (genvar cols = 0; cols <= SpareMax; cols++) begin : g_cols
      localparam int unsigned Index = rows * (SpareMax + 1) + cols;
      kz_bira_lane #(
          .BASE      (Base),
          .SPARE_ROWS(rows),
          .SPARE_COLS(cols),
          .TARGET    (Target),
          .SEED      (Seed)
      ) u_lane (
          .clk_i              (clk),
          .done_o             (done[Index]),
          .maps_o             (maps[Index]),
          .repairable_o       (repairable[Index]),
          .repaired_o         (repaired[Index]),
          .physical_o         (physical[Index]),
          .physical_repaired_o(covered[Index]),
          .passed_o           (passed[Index]),
          .failed_o           (failed[Index])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Rate table and summary
  // ---------------------------------------------------------------------------
  function automatic real percent(input int unsigned part, input int unsigned whole);
    return (whole == 0) ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  initial begin
    int unsigned total_passed;
    int unsigned total_failed;
    int unsigned short_pairs;
    string       short_list;

    for (int unsigned i = PairFirst; i <= PairLast; i++) wait (done[i] == 1'b1);
    @(posedge clk);

    total_passed = 0;
    total_failed = 0;
    short_pairs  = 0;
    short_list   = "";
    $display("bira: %0d words of %0d bits, mux %0d", 1 << Base.depth_log2, Base.width,
             1 << Base.mux_log2);
    $display("bira: repair rate against the exhaustive allocator, target %0d%% of %0d maps",
             RatePct, Target);
    $display("bira: repairable counts maps with the usable spares the specification defines");
    $display("bira: physical counts maps where a faulty spare is used if its fails are covered");
    $display("bira: %3s %3s %6s %11s %9s %7s %7s %9s %9s %7s", "Rs", "Cs", "maps", "repairable",
             "repaired", "rate", "result", "physical", "repaired", "rate");
    for (int unsigned i = PairFirst; i <= PairLast; i++) begin
      bit met;
      met = repairable[i] >= Target && repaired[i] * 100 >= repairable[i] * RatePct;
      if (!met) begin
        short_pairs++;
        short_list = {
          short_list,
          $sformatf(
              " %0d/%0d (%0.2f%%)",
              i / (SpareMax + 1),
              i % (SpareMax + 1),
              percent(
                  repaired[i], repairable[i]
              )
          )
        };
      end
      $display("bira: %3d %3d %6d %11d %9d %7.2f %7s %9d %9d %7.2f", i / (SpareMax + 1),
               i % (SpareMax + 1), maps[i], repairable[i], repaired[i], percent(repaired[i],
                                                                                repairable[i]),
               met ? "met" : "MISSED", physical[i], covered[i], percent(covered[i], physical[i]));
      total_passed += passed[i];
      total_failed += failed[i];
    end
    if (short_pairs == 0) $display("bira: rate target met for all %0d spare pairs", PairsRun);
    else begin
      $display("bira: RATE TARGET MISSED for %0d of %0d spare pairs", short_pairs, PairsRun);
      $display("bira: missed pairs (Rs/Cs):%s", short_list);
    end
    $display("bira: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "bira: mismatches found");
    $finish;
  end

endmodule
