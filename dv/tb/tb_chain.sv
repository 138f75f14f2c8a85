// =============================================================================
// tb_chain.sv : two kz_top instances on one wrapper chain
// =============================================================================

module tb_chain;

  import kz_pkg::*;
  import kz_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Harness settings
  // ---------------------------------------------------------------------------
  localparam int unsigned     NumInstances   = 2;
  localparam realtime         ClkPeriod      = 12.5;
  localparam realtime         WrckPeriod     = 50.17;
  localparam longint unsigned DefaultTimeout = 2_000_000;
  localparam int unsigned     ResetCycles    = 8;
  localparam int unsigned     Marker         = 64;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic                                   clk_i;
  logic                                   rst_ni;
  logic                                   wrck_i;
  logic                                   wrstn;
  logic                                   selectwir;
  logic                                   shiftwr;
  logic                                   capturewr;
  logic                                   updatewr;
  logic [NumInstances:0]                  wsi_chain;

  // Outputs of the two instances are observed by name only
  logic [NumInstances-1:0][31:0]          prdata;
  logic [NumInstances-1:0]                pready;
  logic [NumInstances-1:0]                pslverr;
  logic [NumInstances-1:0]                irq;
  logic [NumInstances-1:0]                otp_rd;
  logic [NumInstances-1:0]                otp_pgm;
  logic [NumInstances-1:0][KZ_OTP_ADDR_W-1:0] otp_addr;
  logic [NumInstances-1:0][KZ_OTP_DATA_W-1:0] otp_wdata;
  logic [NumInstances-1:0][KZ_NUM_MEMS-1:0][KZ_DATA_W-1:0] sys_rdata;
  logic [NumInstances-1:0][KZ_NUM_MEMS-1:0] lock;
  kz_mem_req_t [NumInstances-1:0][KZ_NUM_MEMS-1:0] mem_req;
  kz_repair_t [NumInstances-1:0][KZ_NUM_MEMS-1:0]  mem_repair;

  longint unsigned                        seed;
  string                                  test_name;
  longint unsigned                        clk_cycles;
  int unsigned                            errors;

  function automatic void error(input string message);
    $display("%t ERROR %s", $realtime, message);
    errors++;
  endfunction

  function automatic void check(input bit condition, input string message);
    if (!condition) error(message);
  endfunction

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  initial begin
    clk_i = 1'b0;
    forever #(ClkPeriod / 2) clk_i = ~clk_i;
  end

  initial begin
    longint unsigned start_seed;
    realtime         phase;
    if (!$value$plusargs("SEED=%d", start_seed)) start_seed = 1;
    phase  = real'(kz_mix64(start_seed) % 64'd5000) / 100.0;
    wrck_i = 1'b0;
    /* verilator lint_off ZERODLY */
    #(phase);
    /* verilator lint_on ZERODLY */
    forever #(WrckPeriod / 2) wrck_i = ~wrck_i;
  end

  always @(posedge clk_i) clk_cycles <= clk_cycles + 1;

  // ---------------------------------------------------------------------------
  // Chain, instance 0 first
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < NumInstances; i++) begin : g_inst
    kz_top #(
      .MEM_CFG     (KZ_DEFAULT_CFG),
      .POWER_BUDGET(KZ_DEFAULT_BUDGET)
    ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wrck_i      (wrck_i),
      .wrstn_i     (wrstn),
      .selectwir_i (selectwir),
      .shiftwr_i   (shiftwr),
      .capturewr_i (capturewr),
      .updatewr_i  (updatewr),
      .wsi_i       (wsi_chain[i]),
      .wso_o       (wsi_chain[i+1]),
      .psel_i      (1'b0),
      .penable_i   (1'b0),
      .pwrite_i    (1'b0),
      .paddr_i     ('0),
      .pwdata_i    ('0),
      .prdata_o    (prdata[i]),
      .pready_o    (pready[i]),
      .pslverr_o   (pslverr[i]),
      .irq_o       (irq[i]),
      .otp_rd_o    (otp_rd[i]),
      .otp_pgm_o   (otp_pgm[i]),
      .otp_addr_o  (otp_addr[i]),
      .otp_wdata_o (otp_wdata[i]),
      .otp_rdata_i ('0),
      .otp_busy_i  (1'b0),
      .sys_req_i   ('0),
      .sys_rdata_o (sys_rdata[i]),
      .lock_o      (lock[i]),
      .mem_req_o   (mem_req[i]),
      .mem_rdata_i ('0),
      .mem_repair_o(mem_repair[i])
    );
  end

  kz_wsp_bfm #(
    .NUM_INSTANCES(NumInstances)
  ) u_wsp (
    .wrck_i     (wrck_i),
    .wrstn_o    (wrstn),
    .selectwir_o(selectwir),
    .shiftwr_o  (shiftwr),
    .capturewr_o(capturewr),
    .updatewr_o (updatewr),
    .wsi_o      (wsi_chain[0]),
    .wso_i      (wsi_chain[NumInstances])
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic kz_scan_t random_bits();
    kz_scan_t bits;
    for (int i = 0; i < KZ_TB_SCAN_MAX; i += 32) bits[i+:32] = $urandom();
    return bits;
  endfunction

  function automatic kz_scan_t ones(input int unsigned length);
    return (kz_scan_t'(1) << length) - kz_scan_t'(1);
  endfunction

  // Capture and shift without update, then check length and capture value
  task automatic probe(input bit select_wir, input string label, input int unsigned length,
                       input kz_scan_t expected);
    /* verilator no_inline_task */
    kz_scan_t data_in;
    kz_scan_t data_out;
    int       seen;
    data_in = random_bits();
    u_wsp.scan(select_wir, length + Marker, data_in, data_out, 1'b1, 1'b0);
    seen = -1;
    for (int offset = 0; offset + Marker / 2 <= int'(length + Marker); offset++) begin
      if (((data_out >> offset) & ones(length + Marker - offset)) ==
          (data_in & ones(length + Marker - offset))) begin
        seen = offset;
        break;
      end
    end
    check(seen == int'(length), $sformatf("%s: length %0d, expected %0d", label, seen, length));
    check((data_out & ones(length)) === (expected & ones(length)),
          $sformatf("%s: capture 0x%0h, expected 0x%0h", label, data_out & ones(length),
                    expected & ones(length)));
  endtask

  function automatic kz_setup_t random_setup();
    return kz_setup_t'({$urandom(), $urandom(), $urandom()});
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // One instance in WS_BYPASS and the other in KZ_SETUP, both ways round
  task automatic wsp_chain_bypass();
    kz_setup_t   setup[NumInstances];
    kz_scan_t    data_in;
    kz_scan_t    data_out;
    int unsigned lengths[];

    foreach (setup[i]) setup[i] = random_setup();

    // Chain WIR captures 0001 per instance
    probe(1'b1, "chain WIR", NumInstances * KZ_WIR_W,
          kz_scan_t'({KZ_WIR_CAPTURE, KZ_WIR_CAPTURE}));

    // Instance 1 in KZ_SETUP, instance 0 in WS_BYPASS
    u_wsp.wir('{KZ_WIR_BYPASS, KZ_WIR_SETUP});
    probe(1'b0, "WBY + setup", 1 + KZ_SETUP_W, '0);
    lengths = '{1, KZ_SETUP_W};
    data_in = '0;
    data_in[KZ_SETUP_W-1:0] = setup[1];
    data_in[KZ_SETUP_W]     = 1'b1;
    u_wsp.dr(lengths, data_in, data_out);
    probe(1'b0, "WBY + setup read", 1 + KZ_SETUP_W, kz_scan_t'(setup[1]));

    // Instance 0 in KZ_SETUP, instance 1 in WS_BYPASS
    u_wsp.wir('{KZ_WIR_SETUP, KZ_WIR_BYPASS});
    probe(1'b0, "setup + WBY", KZ_SETUP_W + 1, '0);
    lengths = '{KZ_SETUP_W, 1};
    data_in = '0;
    data_in[0]            = 1'b1;
    data_in[KZ_SETUP_W:1] = setup[0];
    u_wsp.dr(lengths, data_in, data_out);
    probe(1'b0, "setup + WBY read", KZ_SETUP_W + 1, kz_scan_t'({setup[0], 1'b0}));

    // Both in KZ_SETUP: each kept its own value
    u_wsp.wir('{KZ_WIR_SETUP, KZ_WIR_SETUP});
    probe(1'b0, "setup + setup", 2 * KZ_SETUP_W, kz_scan_t'({setup[0], setup[1]}));

    // An unused code acts as WS_BYPASS in the chain
    u_wsp.wir('{KZ_WIR_SETUP, kz_wir_e'(4'hC)});
    probe(1'b0, "setup + unused", KZ_SETUP_W + 1, kz_scan_t'({setup[0], 1'b0}));

    u_wsp.wir('{KZ_WIR_BYPASS, KZ_WIR_BYPASS});
    probe(1'b0, "WBY + WBY", 2, '0);
  endtask

  task automatic end_test(input string reason = "");
    errors += u_wsp.errors;
    if (reason != "") $display("TEST FAILED: %s", reason);
    else if (errors != 0) $display("TEST FAILED: %0d errors", errors);
    else $display("TEST PASSED");
    $finish;
    wait (1'b0);
  endtask

  task automatic watchdog();
    longint unsigned limit;
    if (!$value$plusargs("TIMEOUT_CYCLES=%d", limit)) limit = DefaultTimeout;

    // Sleep to two cycles before the limit, because a wait on the count
    // alone would wake on every clock edge
    if (limit > 2) #(real'(limit - 2) * ClkPeriod);
    wait (clk_cycles >= limit);
    end_test("watchdog");
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    void'($urandom(32'(seed)));
    $display("tb_chain: test %s seed %0d", test_name, seed);
    clk_cycles = 0;
    errors     = 0;
    rst_ni     = 1'b1;
    fork
      watchdog();
    join_none

    // Give the asynchronous resets an edge at the start
    #0.001;
    rst_ni = 1'b0;
    fork
      u_wsp.reset_wsp(4);
      repeat (ResetCycles) @(negedge clk_i);
    join
    rst_ni = 1'b1;
    repeat (ResetCycles) @(posedge clk_i);

    case (test_name)
      "wsp_chain_bypass": wsp_chain_bypass();
      default:            end_test($sformatf("unknown test %s", test_name));
    endcase
    end_test();
  end

endmodule
