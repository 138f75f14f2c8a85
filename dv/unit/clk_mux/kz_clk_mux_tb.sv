// =============================================================================
// kz_clk_mux_tb.sv : switch, pulse and reset checks of the clock mux
// =============================================================================

module kz_clk_mux_tb;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // clk0 is clk_i at 80 MHz. clk1 is WRCK at several ratios and is restarted
  // at a new phase for every trial.
  // verilog_format: off  Verible does not align localparam values
  localparam realtime Half0         = 6.25;
  localparam realtime Period0       = 2 * Half0;
  localparam int      NumPhases     = 17;
  localparam int      NumSwitches   = 4;
  localparam int      MaxPulse      = 40;
  localparam int      RandomCycles  = 40000;
  localparam int      IdleReturn    = 8;
  localparam int      ResetReturn   = 8;
  localparam int      QuietCycles   = 20;
  localparam int      StopSettled   = 5;
  // Two request edges of 2.5 clk1 cycles each and two acknowledges of 3 clk0 cycles
  localparam real     SettleCycles1 = 5.0;
  localparam real     SettleCycles0 = 6.0;
  // verilog_format: on

  realtime half1_list[5] = '{25.3, 12.5, 13.1, 25.0, 27.5};

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  // clk1 stops at the level it has when clk1_run falls and resumes from it.
  logic    clk0 = 0;
  logic    clk1 = 0;
  logic    clk1_run = 0;
  logic    clk1_active = 0;
  realtime half1 = 25.3;
  realtime period1 = 50.6;
  realtime phase1 = 0;
  realtime settle_bound = 0;

  always #(Half0) clk0 = !clk0;

  initial begin
    forever begin
      wait (clk1_run);
      clk1_active = 1;
      #(phase1);
      while (clk1_run) begin
        #(half1);
        if (clk1_run) clk1 = !clk1;
      end
      clk1_active = 0;
    end
  end

  task automatic clk1_stop();
    clk1_run = 0;
    wait (!clk1_active);
  endtask

  task automatic set_ratio(input realtime half);
    half1        = half;
    period1      = 2 * half;
    settle_bound = SettleCycles1 * period1 + SettleCycles0 * Period0;
  endtask

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic rst0_n = 0;
  logic rst1_n = 0;
  logic switch_rst_n = 0;
  logic sel = 0;
  logic clk_out;
  logic on_clk0;
  logic on_clk1;

  kz_clk_mux dut (
      .clk0_i       (clk0),
      .rst0_ni      (rst0_n),
      .switch_rst_ni(switch_rst_n),
      .clk1_i       (clk1),
      .rst1_ni      (rst1_n),
      .sel_i        (sel),
      .clk_o        (clk_out),
      .on_clk0_o    (on_clk0),
      .on_clk1_o    (on_clk1)
  );

  // ---------------------------------------------------------------------------
  // Failures
  // ---------------------------------------------------------------------------
  // Counted by kind, with the first few of each kind printed
  int    errors = 0;
  int    kinds[string];
  string trial = "";

  function automatic void fail(input string kind, input string message);
    errors++;
    if (kinds.exists(kind)) kinds[kind]++;
    else kinds[kind] = 1;
    if (kinds[kind] <= 3) begin
      $display("%t FAIL %s: %s (%s, clk1 half period %0.1f ns)", $realtime, kind, message, trial,
               half1);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------
  // Every output phase lasts at least the shorter source half period, and
  // every rising output edge is a rising edge of the enabled source. An
  // asynchronous reset may cut a phase, so the width check is off around the
  // reset trials.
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
      if (width < Half0 - 0.01) fail("short phase", $sformatf("output phase of %0.3f ns", width));
    end
    last_edge = $realtime;
  end

  always @(posedge clk_out) begin
    #0;
    if ($realtime == last_rise0 && on_clk0) edges0++;
    else if ($realtime == last_rise1 && on_clk1) edges1++;
    else if ($realtime > 0) fail("foreign edge", "rising output edge without a source edge");
  end

  always @(on_clk0 or on_clk1) begin
    if (on_clk0 === 1'b1 && on_clk1 === 1'b1) fail("both enables", "both enables high");
  end

  // ---------------------------------------------------------------------------
  // Settle monitor
  // ---------------------------------------------------------------------------
  // From every select change the mux must be on the selected source, with
  // the other one off, by settle_bound and stay there while the select holds.
  // A fall of the select with clk1 settled must be back on clk0 within
  // IdleReturn clk1 cycles.
  realtime sel_time = 0;
  realtime reach_time = 0;
  bit      watching = 0;
  bit      reached = 0;
  bit      frozen = 0;
  bit      late = 0;
  bit      idle_fall = 0;
  bit      idle_done = 0;
  int      clk1_held = 0;
  int      settles = 0;
  int      idle_returns = 0;
  realtime worst_settle = 0;
  real     worst_share = 0;
  real     worst_return = 0;

  function automatic bit on_target();
    if (sel) return on_clk1 === 1'b1 && on_clk0 === 1'b0;
    else return on_clk0 === 1'b1 && on_clk1 === 1'b0;
  endfunction

  function automatic void watch_start();
    sel_time   = $realtime;
    reach_time = $realtime;
    reached    = on_target();
    frozen     = 0;
    late       = 0;
    idle_fall  = 0;
    idle_done  = 0;
    watching   = 1;
  endfunction

  always @(posedge clk0) clk1_held = on_clk1 === 1'b1 ? clk1_held + 1 : 0;

  always @(sel) begin
    idle_fall  = !sel && clk1_held >= 3;
    idle_done  = 0;
    sel_time   = $realtime;
    reach_time = $realtime;
    reached    = on_target();
    frozen     = 0;
    late       = 0;
  end

  always @(on_clk0 or on_clk1) begin
    if (watching) begin
      if (frozen) fail("left source", $sformatf("enables changed while sel %0b held", sel));
      reached    = on_target();
      reach_time = $realtime;
      if (reached && idle_fall && !idle_done) begin
        real cycles;
        cycles = ($realtime - sel_time) / period1;
        idle_done = 1;
        idle_returns++;
        if (cycles > worst_return) worst_return = cycles;
        if (cycles > IdleReturn) begin
          fail("idle return", $sformatf("back on clk0 after %0.2f clk1 cycles", cycles));
        end
      end
    end
  end

  always @(posedge clk0) begin
    if (watching && !frozen && !late) begin
      if (idle_fall && !idle_done && $realtime - sel_time > IdleReturn * period1) begin
        idle_done = 1;
        fail("idle return", $sformatf("not on clk0 %0d clk1 cycles after sel fell", IdleReturn));
      end
      if ($realtime - sel_time > settle_bound) begin
        if (reached) begin
          realtime settle;
          settle = reach_time - sel_time;
          frozen = 1;
          settles++;
          if (settle > worst_settle) worst_settle = settle;
          if (settle / settle_bound > worst_share) worst_share = settle / settle_bound;
        end else begin
          late = 1;
          fail("settle", $sformatf(
               "not on clk%0d %0.1f ns after the select changed", sel, settle_bound));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Trial control
  // ---------------------------------------------------------------------------
  // sel is a clk0 level in the design, so it changes just after a clk0 edge.
  task automatic start(input realtime half, input realtime phase);
    watching = 0;
    checking = 0;
    clk1_stop();
    rst0_n       = 0;
    rst1_n       = 0;
    switch_rst_n = 0;
    sel          = 0;
    clk1         = 0;
    set_ratio(half);
    phase1   = phase;
    clk1_run = 1;
    #(4 * half);
    rst0_n       = 1;
    rst1_n       = 1;
    switch_rst_n = 1;
    wait (on_clk0);
    last_edge = $realtime;
    checking  = 1;
    watch_start();
  endtask

  task automatic set_sel(input logic value);
    @(posedge clk0);
    #0.1;
    sel = value;
  endtask

  // Waits out the settle bound, then the output must follow the selected
  // source alone for a few clk1 cycles
  task automatic hold(input string what);
    #(settle_bound + 2 * Period0);
    edges0 = 0;
    edges1 = 0;
    #(6 * half1);
    if (sel ? (edges1 == 0 || edges0 != 0) : (edges0 == 0 || edges1 != 0)) begin
      fail("output source", $sformatf(
           "%s: %0d clk0 and %0d clk1 edges on sel %0b", what, edges0, edges1, sel));
    end
  endtask

  task automatic switch_to(input logic target, input int delay_cycles);
    repeat (delay_cycles) @(posedge clk0);
    set_sel(target);
    hold($sformatf("switch to clk%0d", target));
  endtask

  task automatic pulse(input int cycles);
    set_sel(!sel);
    repeat (cycles - 1) @(posedge clk0);
    set_sel(!sel);
  endtask

  // ---------------------------------------------------------------------------
  // Random select
  // ---------------------------------------------------------------------------
  int unsigned random_state;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  // Mostly short levels, some long enough to settle
  function automatic int hold_cycles();
    int unsigned kind;
    kind = next_random() % 10;
    if (kind < 3) return 1 + int'(next_random() % 4);
    if (kind < 8) return 1 + int'(next_random() % MaxPulse);
    return MaxPulse + int'(next_random() % 80);
  endfunction

  // ---------------------------------------------------------------------------
  // Reset trials
  // ---------------------------------------------------------------------------
  // A request is raised and left at a stop point: a number of clk1 edges
  // after it rose, never past the second rising edge, so enable1_q is still
  // low. StopSettled leaves the mux on clk1 instead.
  int      enable1_rises = 0;
  int      rises_at_reset = 0;
  int      rst0_edges = 0;
  int      reset_trials = 0;
  real     worst_reset_return = 0;

  always @(posedge on_clk1) enable1_rises++;
  always @(posedge clk_out) if (rst0_n === 1'b0) rst0_edges++;

  task automatic raise_request(input int stop);
    set_sel(1'b1);
    if (stop == StopSettled) begin
      wait (on_clk1 === 1'b1);
      repeat (4) @(posedge clk0);
    end else begin
      int rises;
      rises = 0;
      @(posedge clk0);
      for (int e = 0; e < stop && rises < 2; e++) begin
        @(clk1);
        if (clk1) rises++;
      end
      if (on_clk1 === 1'b1) fail("setup", $sformatf("request not in flight at stop %0d", stop));
    end
  endtask

  // switch_rst_ni falls gap clk0 edges after rst1_ni, with the select, as
  // the crossing reset clears both in the design
  task automatic assert_resets(input int gap, input realtime offset, input string what);
    realtime asserted;
    realtime cycles;
    #(offset);
    rst1_n         = 0;
    rises_at_reset = enable1_rises;
    repeat (gap) @(posedge clk0);
    #0.1;
    switch_rst_n = 0;
    sel          = 0;
    asserted     = $realtime;
    for (int i = 0; i < 4 * ResetReturn && on_clk0 !== 1'b1; i++) @(on_clk0 or posedge clk0);
    cycles = ($realtime - asserted) / Period0;
    if (cycles > worst_reset_return) worst_reset_return = cycles;
    if (on_clk0 !== 1'b1 || cycles > ResetReturn) begin
      fail("reset return", $sformatf(
           "%s: not on clk0 %0d clk0 cycles after switch_rst_ni", what, ResetReturn));
    end
    reset_trials++;
  endtask

  // No clk1 enable from rst1_ni on, checked for QuietCycles clk1 cycles
  // after the releases, then the mux must still switch both ways
  task automatic quiet_then_switch(input string what);
    #(QuietCycles * period1);
    if (enable1_rises != rises_at_reset || on_clk1 !== 1'b0) begin
      fail("clk1 enabled", $sformatf("%s: clk1 side enabled with sel low", what));
    end
    if (on_clk0 !== 1'b1) begin
      fail("reset return", $sformatf("%s: not on clk0 after the reset", what));
      return;
    end
    @(posedge clk_out);
    checking = 1;
    watch_start();
    switch_to(1'b1, 1);
    switch_to(1'b0, 1);
  endtask

  // rst1_ni and switch_rst_ni with clk1 stopped, released before clk1 resumes
  task automatic reset_stopped(input int stop, input int gap, input realtime offset,
                               input bit switch_first);
    string what;
    what  = $sformatf("clk1 stopped, stop %0d, gap %0d", stop, gap);
    trial = what;
    raise_request(stop);
    clk1_run = 0;
    watching = 0;
    checking = 0;
    assert_resets(gap, offset, what);
    repeat (3) @(posedge clk0);
    if (switch_first) begin
      #0.1;
      switch_rst_n = 1;
      repeat (2) @(posedge clk0);
      rst1_n = 1;
    end else begin
      rst1_n = 1;
      repeat (2) @(posedge clk0);
      #0.1;
      switch_rst_n = 1;
    end
    clk1_stop();
    phase1   = offset;
    clk1_run = 1;
    quiet_then_switch(what);
  endtask

  // The same with clk1 running, rst1_ni released first
  task automatic reset_running(input int stop, input int gap, input realtime offset,
                               input int hold1, input int hold0);
    string what;
    what  = $sformatf("clk1 running, stop %0d, gap %0d", stop, gap);
    trial = what;
    raise_request(stop);
    watching = 0;
    checking = 0;
    assert_resets(gap, offset, what);
    repeat (hold1) @(posedge clk1);
    #0.1;
    rst1_n = 1;
    repeat (hold0) @(posedge clk0);
    #0.1;
    switch_rst_n = 1;
    quiet_then_switch(what);
  endtask

  // rst0_ni in the state given, with the two other resets as rst_ni asserts
  // them in the design, held for 20 clk0 and 4 clk1 cycles. The mux needs
  // rst0_ni asserted only with the others. Both resets of the clk0 side are
  // released at a clk0 edge, rst1_ni at a clk1 edge.
  task automatic reset_clk0(input int state, input realtime offset);
    int edges;
    trial = $sformatf("rst0_ni with the others, state %0d", state);
    case (state)
      0: ;
      1: raise_request(1);
      2: raise_request(StopSettled);
      default: begin
        raise_request(StopSettled);
        set_sel(1'b0);
        @(posedge clk0);
      end
    endcase
    watching = 0;
    checking = 0;
    @(posedge clk0);
    #(offset);
    rst0_n       = 0;
    rst0_edges   = 0;
    rst1_n       = 0;
    switch_rst_n = 0;
    sel          = 0;
    repeat (QuietCycles) @(posedge clk0);
    #(8 * half1);
    edges = rst0_edges;
    @(posedge clk0);
    #0.1;
    rst0_n       = 1;
    switch_rst_n = 1;
    @(posedge clk1);
    #0.1;
    rst1_n = 1;
    if (edges != 0) begin
      fail("clock in rst0", $sformatf("%0d output edges in rst0_ni", edges));
    end
    watch_start();
    hold(trial);
    reset_trials++;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  initial begin
    int trials;
    int pulses;
    int changes;
    int seed;

    $timeformat(-9, 2, " ns", 14);

    // Clean switches
    trials = 0;
    foreach (half1_list[r]) begin
      for (int p = 0; p < NumPhases; p++) begin
        trial = "clean switches";
        start(half1_list[r], 2.0 * half1_list[r] * p / NumPhases);
        for (int i = 0; i < NumSwitches; i++) begin
          switch_to(1'b1, (p + r + 3 * i) % 7);
          switch_to(1'b0, (p + r + 5 * i) % 7);
        end
        trials++;
      end
    end
    $display("clean switches: %0d trials, shortest output phase %0.3f ns", trials, shortest);

    // Select pulses in both directions
    pulses = 0;
    foreach (half1_list[r]) begin
      worst_settle = 0;
      worst_return = 0;
      for (int p = 0; p < NumPhases; p++) begin
        start(half1_list[r], 2.0 * half1_list[r] * p / NumPhases);
        for (int cycles = 1; cycles <= MaxPulse; cycles++) begin
          trial = $sformatf("pulse of %0d cycles from clk0", cycles);
          repeat ((cycles + p) % 4) @(posedge clk0);
          pulse(cycles);
          hold(trial);
          switch_to(1'b1, 0);
          trial = $sformatf("pulse of %0d cycles from clk1", cycles);
          repeat ((cycles + p) % 3) @(posedge clk0);
          pulse(cycles);
          hold(trial);
          switch_to(1'b0, 0);
          pulses += 2;
        end
      end
      $display(
          "pulses, clk1 half period %4.1f ns: worst settle %6.1f ns (bound %6.1f ns), %s %0.2f",
          half1, worst_settle, settle_bound, "worst return to clk0 in clk1 cycles", worst_return);
    end
    $display("pulses: %0d of 1 to %0d clk0 cycles, worst settle %0.2f of the bound", pulses,
             MaxPulse, worst_share);

    // Random select levels
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = 32'h9E37_79B9 ^ 32'(seed);
    changes = 0;
    settles = 0;
    idle_returns = 0;
    foreach (half1_list[r]) begin
      worst_settle = 0;
      worst_return = 0;
      trial = "random select";
      start(half1_list[r], 2.0 * half1_list[r] * (next_random() % 64) / 64);
      for (int cycle = 0; cycle < RandomCycles;) begin
        int cycles;
        cycles = hold_cycles();
        repeat (cycles - 1) @(posedge clk0);
        set_sel(!sel);
        cycle += cycles;
        changes++;
      end
      hold("end of random select");
      $display(
          "random, clk1 half period %4.1f ns: worst settle %6.1f ns (bound %6.1f ns), %s %0.2f",
          half1, worst_settle, settle_bound, "worst return to clk0 in clk1 cycles", worst_return);
    end
    $display("random: seed %0d, %0d select changes, %0d settled levels, %0d returns from clk1",
             seed, changes, settles, idle_returns);
    if (settles == 0 || idle_returns == 0) fail("coverage", "random select never settled");
    $display("worst settle over all %0.2f of the bound", worst_share);

    // Resets
    reset_trials = 0;
    foreach (half1_list[r]) begin
      for (int p = 0; p < 3; p++) begin
        for (int stop = 0; stop <= StopSettled; stop++) begin
          for (int gap = 1; gap <= 4; gap++) begin
            realtime offset;
            offset = 0.05 + (p * 4 + gap) * Period0 / 13.0;
            start(half1_list[r], 2.0 * half1_list[r] * (p * 6 + stop) / 18);
            reset_stopped(stop, gap, offset, (gap + p) % 2 == 0);
            start(half1_list[r], 2.0 * half1_list[r] * (p * 6 + stop) / 18);
            reset_running(stop, gap, stop == StopSettled ? offset : 0.05, 1 + gap % 3, 1 + p);
          end
        end
        for (int state = 0; state < 4; state++) begin
          start(half1_list[r], 2.0 * half1_list[r] * (p * 4 + state) / 12);
          reset_clk0(state, 0.05 + (p * 4 + state) * Period0 / 13.0);
        end
      end
    end
    $display("resets: %0d trials, back on clk0 at most %0.2f clk0 cycles after switch_rst_ni",
             reset_trials, worst_reset_return);

    foreach (kinds[kind]) $display("%s: %0d failures", kind, kinds[kind]);
    if (errors == 0) $display("clk_mux: 1 passed, 0 failed");
    else $fatal(1, "clk_mux: 0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

  initial begin
    #100ms;
    $fatal(1, "clk_mux: 0 passed, 1 failed (time-out)");
  end

endmodule
