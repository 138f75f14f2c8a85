// =============================================================================
// kz_clk_mux_tb.sv : glitch check of the clock mux
// =============================================================================

module kz_clk_mux_tb;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  // clk0 is clk_i at 80 MHz. clk1 is WRCK at several ratios and is restarted
  // at a new phase for every trial.
  // verilog_format: off  Verible does not align localparam values
  localparam realtime Half0       = 6.25;
  localparam int      NumPhases   = 17;
  localparam int      NumSwitches = 4;
  // verilog_format: on

  realtime half1_list[3] = '{25.3, 12.5, 13.1};

  logic    clk0 = 0;
  logic    clk1 = 0;
  logic    clk1_run = 0;
  realtime half1 = 25.3;
  realtime phase1 = 0;
  event    clk1_restart;

  always #(Half0) clk0 = !clk0;

  initial begin
    forever begin
      @(clk1_restart);
      clk1 = 0;
      #(phase1);
      while (clk1_run) begin
        #(half1);
        if (clk1_run) clk1 = !clk1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic rst0_n = 0;
  logic rst1_n = 0;
  logic sel = 0;
  logic clk_out;
  logic on_clk0;
  logic on_clk1;
  int   errors = 0;

  kz_clk_mux dut (
      .clk0_i       (clk0),
      .rst0_ni      (rst0_n),
      .switch_rst_ni(rst0_n),
      .clk1_i       (clk1),
      .rst1_ni      (rst1_n),
      .sel_i        (sel),
      .clk_o        (clk_out),
      .on_clk0_o    (on_clk0),
      .on_clk1_o    (on_clk1)
  );

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("%t FAIL %s", $realtime, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------
  // Every output phase lasts at least the shorter source half period, and
  // every rising output edge is a rising edge of the enabled source.
  realtime last_edge = 0;
  realtime last_rise0 = -1;
  realtime last_rise1 = -1;
  realtime shortest = 1.0e9;
  bit      checking = 0;
  int      edges0 = 0;
  int      edges1 = 0;

  always @(posedge clk0) last_rise0 = $realtime;
  always @(posedge clk1) last_rise1 = $realtime;

  always @(clk_out) begin
    realtime width;
    width = $realtime - last_edge;
    if (checking) begin
      if (width < shortest) shortest = width;
      if (width < Half0 - 0.01) fail($sformatf("output phase of %0.3f ns", width));
    end
    last_edge = $realtime;
  end

  always @(posedge clk_out) begin
    #0;
    if (checking) begin
      if ($realtime == last_rise0 && on_clk0) edges0++;
      else if ($realtime == last_rise1 && on_clk1) edges1++;
      else fail("rising output edge without a rising edge of the enabled source");
    end
  end

  always @(posedge clk0 or posedge clk1) begin
    if (on_clk0 && on_clk1) fail("both enables");
  end

  // ---------------------------------------------------------------------------
  // Trials
  // ---------------------------------------------------------------------------
  // sel is a clk0 level in the design, so it changes just after a clk0 edge,
  // at a varying number of clk0 cycles into the clk1 period.
  task automatic switch_to(input logic target, input int delay_cycles);
    repeat (delay_cycles) @(posedge clk0);
    #0.1;
    sel = target;
    for (int step = 0; step < 400 && (target ? !on_clk1 : !on_clk0); step++) #(Half0);
    if (target ? !on_clk1 : !on_clk0) fail($sformatf("no switch to clk%0d", target));

    // The output must follow the new source for a while
    edges0 = 0;
    edges1 = 0;
    #(8 * half1);
    if (target ? (edges1 == 0 || edges0 != 0) : (edges0 == 0 || edges1 != 0)) begin
      fail($sformatf("after switch to clk%0d: %0d clk0 and %0d clk1 edges", target, edges0, edges1
           ));
    end
  endtask

  task automatic trial(input realtime half, input realtime phase, input int seed);
    clk1_run = 0;
    checking = 0;
    #(3 * half1);
    rst0_n = 0;
    rst1_n = 0;
    sel    = 0;
    half1  = half;
    phase1 = phase;
    clk1_run = 1;
    ->clk1_restart;
    #(4 * half);
    rst0_n = 1;
    rst1_n = 1;
    wait (on_clk0);
    last_edge = $realtime;
    checking  = 1;
    for (int i = 0; i < NumSwitches; i++) begin
      switch_to(1'b1, (seed + 3 * i) % 7);
      switch_to(1'b0, (seed + 5 * i) % 7);
    end
    checking = 0;
  endtask

  initial begin
    int trials;
    trials = 0;
    foreach (half1_list[r]) begin
      for (int p = 0; p < NumPhases; p++) begin
        trial(half1_list[r], 2.0 * half1_list[r] * p / NumPhases, p + r);
        trials++;
      end
    end
    $display("%0d trials, shortest output phase %0.3f ns", trials, shortest);

    // clk1 stops high, then rst1 alone brings back clk0 without a clk1 edge
    half1    = 25.3;
    phase1   = 1.3;
    clk1_run = 1;
    ->clk1_restart;
    sel = 1;
    wait (on_clk1);
    @(posedge clk1);
    clk1_run = 0;
    #100;
    sel    = 0;
    rst1_n = 0;
    #(8 * 2 * Half0);
    if (!on_clk0) fail("no return to clk0 with clk1 stopped");
    if (on_clk1) fail("clk1 still enabled in reset");

    if (errors == 0) $display("clk_mux: 1 passed, 0 failed");
    else $fatal(1, "clk_mux: 0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "clk_mux: 0 passed, 1 failed (time-out)");
  end

endmodule
