// =============================================================================
// kz_rst_sync_tb.sv : four-state check of the reset synchronizer
// =============================================================================

module kz_rst_sync_tb;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // Stages is the depth of the specification. The bench counts clock edges
  // against it and never reads the depth of the design.
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned Stages     = 2;
  localparam realtime     HalfPeriod = 6.25;
  localparam realtime     Period     = 2 * HalfPeriod;
  localparam realtime     Settle     = 0.1;
  localparam int unsigned ExtraEdges = 4;
  localparam realtime     Watchdog   = 50_000.0;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  // The clock stops low once clock_on falls and restarts on its own grid
  logic        clk = 1'b0;
  bit          clock_on = 1'b1;
  int unsigned rising_edges = 0;
  realtime     last_rise = 0.0;

  initial begin
    forever begin
      #(HalfPeriod);
      if (clock_on || clk) clk = ~clk;
    end
  end

  always @(posedge clk) begin
    rising_edges++;
    last_rise = $realtime;
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic rst_n = 1'b1;
  logic rst_sync_n;

  kz_rst_sync u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned failed = 0;
  bit          armed = 1'b0;

  task automatic tally(input bit good, input string what);
    if (good) begin
      passed++;
    end else begin
      failed++;
      $display("%t FAIL %s: rst_no is %b, rst_ni is %b", $realtime, what, rst_sync_n, rst_n);
    end
  endtask

  task automatic expect_level(input logic level, input string what);
    tally(rst_sync_n === level, what);
  endtask

  // Every change after the first reset. A rise must come with a rising edge
  // of clk_i outside reset, and a fall only with rst_ni low.
  always @(rst_sync_n) begin
    if (armed) begin
      if ($isunknown(rst_sync_n)) begin
        tally(1'b0, "output changed to an unknown value");
      end else if (rst_sync_n === 1'b1) begin
        tally(rst_n === 1'b1 && last_rise == $realtime, "rise away from a rising clock edge");
      end else begin
        tally(rst_n === 1'b0, "fall while rst_ni is high");
      end
    end
  end

  // Both clock edges after the first reset
  always @(clk) begin
    if (armed) tally(!$isunknown(rst_sync_n), "unknown output at a clock edge");
  end

  // ---------------------------------------------------------------------------
  // Reset steps
  // ---------------------------------------------------------------------------
  // Wait for a phase after the last rising edge, in the next cycle once
  // that phase has passed. The delay after a new edge is the phase itself,
  // because last_rise may not be written yet when this task resumes.
  task automatic wait_phase(input realtime phase);
    realtime elapsed;
    elapsed = $realtime - last_rise;
    if (elapsed >= phase) begin
      @(posedge clk);
      #(phase);
    end else begin
      #(phase - elapsed);
    end
  endtask

  // The output is checked a moment after the assert, before any further edge
  task automatic assert_reset(input realtime phase);
    int unsigned edges;
    wait_phase(phase);
    edges = rising_edges;
    armed = 1'b1;
    rst_n = 1'b0;
    #(Settle);
    tally(rising_edges == edges, $sformatf("no clock edge in the %0.2f ns after assert", Settle));
    expect_level(1'b0, $sformatf("assert at %0.2f ns after the edge", phase));
  endtask

  task automatic hold_reset(input int unsigned edges);
    repeat (edges) begin
      @(posedge clk);
      #(Settle);
      expect_level(1'b0, "held in reset");
    end
  endtask

  // Release, then count the rising edges from the release
  task automatic release_reset(input realtime phase, input int unsigned edges_to_check);
    wait_phase(phase);
    rst_n = 1'b1;
    #(Settle);
    expect_level(1'b0, $sformatf("release at %0.2f ns after the edge", phase));
    for (int unsigned edge_count = 1; edge_count <= edges_to_check; edge_count++) begin
      @(posedge clk);
      #(Settle);
      expect_level(edge_count >= Stages, $sformatf("rising edge %0d after release", edge_count));
    end
  endtask

  // Phases are in ns after a rising edge of clk_i. With no edge held, the
  // release follows the assert in the same cycle.
  task automatic pulse(input realtime assert_phase, input int unsigned edges_held,
                       input realtime release_phase);
    assert_reset(assert_phase);
    hold_reset(edges_held);
    release_reset(release_phase, Stages + ExtraEdges);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned edges;

    // Unknown flops shift in ones before the first reset, unchecked
    repeat (3) @(posedge clk);

    // Assert, edges held, release
    pulse(3.0, 4, 1.0);
    pulse(9.0, 0, 11.5);
    pulse(6.25, 2, 6.25);
    pulse(0.5, 1, 12.0);
    pulse(11.0, 3, 0.3);
    pulse(4.0, 0, 4.6);
    pulse(12.2, 1, 9.7);
    pulse(7.7, 6, 12.3);

    // Assert again before the output has risen
    assert_reset(5.0);
    release_reset(8.0, Stages - 1);
    assert_reset(2.4);
    hold_reset(1);
    release_reset(3.3, Stages + ExtraEdges);

    // Assert and release with the clock stopped low
    clock_on = 1'b0;
    wait (clk == 1'b0);
    #(3 * Period);
    edges = rising_edges;
    rst_n = 1'b0;
    #(Settle);
    expect_level(1'b0, "assert with the clock stopped");
    #(2 * Period);
    rst_n = 1'b1;
    #(4 * Period);
    tally(rising_edges == edges, "no clock edge while stopped");
    expect_level(1'b0, "release with the clock stopped");
    clock_on = 1'b1;
    for (int unsigned edge_count = 1; edge_count <= Stages + ExtraEdges; edge_count++) begin
      @(posedge clk);
      #(Settle);
      expect_level(edge_count >= Stages, $sformatf("rising edge %0d after restart", edge_count));
    end

    $display("rst_sync: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "rst_sync: %0d checks failed", failed);
    $finish;
  end

  initial begin
    #(Watchdog);
    $display("rst_sync: %0d passed, %0d failed, watchdog at %0.0f ns", passed, failed + 1,
             Watchdog);
    $fatal(1, "rst_sync: watchdog");
  end

endmodule
