// =============================================================================
// kz_clk_mux_tb.sv : glitch check of the clock mux
// =============================================================================

module kz_clk_mux_tb;

  logic clk0 = 0;
  logic clk1 = 0;
  logic clk1_run = 1;
  logic rst0_n = 0;
  logic rst1_n = 0;
  logic sel = 0;
  logic clk_out;
  logic on_clk0;
  int   errors = 0;

  always #6.25 clk0 = !clk0;
  always #25.3 if (clk1_run) clk1 = !clk1;

  kz_clk_mux dut (
    .clk0_i    (clk0),
    .rst0_ni   (rst0_n),
    .clk1_i    (clk1),
    .rst1_ni   (rst1_n),
    .sel_i     (sel),
    .clk_o     (clk_out),
    .on_clk0_o (on_clk0)
  );

  // Every output phase must last at least the shorter source half period
  realtime last_edge = 0;
  always @(clk_out) begin
    if ($realtime - last_edge < 6.2 && $realtime > 100) begin
      errors++;
      $display("%t FAIL pulse of %0.2f ns", $realtime, $realtime - last_edge);
    end
    last_edge = $realtime;
  end

  always @(posedge clk0) begin
    if (dut.enable0_q && dut.enable1_q) begin
      errors++;
      $display("%t FAIL both enables", $realtime);
    end
  end

  initial begin
    #40 rst0_n = 1;
    rst1_n = 1;
    for (int i = 0; i < 20; i++) begin
      #($urandom_range(200, 900) + 0.37);
      sel = !sel;
    end
    #1000;
    if (!on_clk0) sel = 0;
    #1000;
    sel = 1;
    #1000;
    if (on_clk0) begin
      errors++;
      $display("FAIL did not reach clk1");
    end

    // clk1 stops high, then rst1 alone must bring back clk0
    @(posedge clk1);
    clk1_run = 0;
    #100;
    sel    = 0;
    rst1_n = 0;
    #200;
    if (!on_clk0) begin
      errors++;
      $display("FAIL no return to clk0 with clk1 stopped");
    end
    if (errors == 0) $display("clk_mux: 1 passed, 0 failed");
    else $fatal(1, "clk_mux: 0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

endmodule
