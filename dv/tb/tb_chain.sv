// =============================================================================
// tb_chain.sv : two kz_top instances on one wrapper chain
// =============================================================================

module tb_chain;

  import kz_pkg::*;
  import kz_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Harness settings
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned     NumInstances     = 2;
  localparam realtime         ClkPeriod        = 12.5;
  localparam realtime         WrckPeriod       = 50.17;
  localparam longint unsigned DefaultTimeout   = 2_000_000;
  localparam int unsigned     ResetCycles      = 8;
  localparam int unsigned     RepairLoadLimit  = 4_000;
  localparam int unsigned     Marker           = 64;
  localparam int unsigned     ExtestSwitch     = 10;   // WRCK cycles until the cells run on WRCK
  localparam int unsigned     ExtestAccessWait = 5;    // WRCK cycles from a ring update on
  // verilog_format: on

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
  logic [NumInstances-1:0][KZ_OTP_DATA_W-1:0] otp_rdata;
  logic [NumInstances-1:0]                otp_busy;
  int unsigned                            otp_errors[NumInstances];
  logic [NumInstances-1:0][KZ_NUM_MEMS-1:0][KZ_DATA_W-1:0] sys_rdata;
  logic [NumInstances-1:0][KZ_NUM_MEMS-1:0] lock;
  kz_mem_req_t [NumInstances-1:0][KZ_NUM_MEMS-1:0] mem_req;
  kz_repair_t [NumInstances-1:0][KZ_NUM_MEMS-1:0]  mem_repair;
  logic [NumInstances-1:0][KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1][KZ_DATA_W-1:0] sys_port_rdata;
  kz_mem_port_req_t [NumInstances-1:0][KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1] mem_port_req;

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
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .wrck_i          (wrck_i),
        .wrstn_i         (wrstn),
        .selectwir_i     (selectwir),
        .shiftwr_i       (shiftwr),
        .capturewr_i     (capturewr),
        .updatewr_i      (updatewr),
        .wsi_i           (wsi_chain[i]),
        .wso_o           (wsi_chain[i+1]),
        .psel_i          (1'b0),
        .penable_i       (1'b0),
        .pwrite_i        (1'b0),
        .paddr_i         ('0),
        .pwdata_i        ('0),
        .prdata_o        (prdata[i]),
        .pready_o        (pready[i]),
        .pslverr_o       (pslverr[i]),
        .irq_o           (irq[i]),
        .otp_rd_o        (otp_rd[i]),
        .otp_pgm_o       (otp_pgm[i]),
        .otp_addr_o      (otp_addr[i]),
        .otp_wdata_o     (otp_wdata[i]),
        .otp_rdata_i     (otp_rdata[i]),
        .otp_busy_i      (otp_busy[i]),
        .sys_req_i       ('0),
        .sys_rdata_o     (sys_rdata[i]),
        .lock_o          (lock[i]),
        .mem_req_o       (mem_req[i]),
        .mem_rdata_i     ('0),
        .mem_repair_o    (mem_repair[i]),
        .sys_port_req_i  ('0),
        .sys_port_rdata_o(sys_port_rdata[i]),
        .mem_port_req_o  (mem_port_req[i]),
        .mem_port_rdata_i('0)
    );

    // Blank OTP array, so power-up repair loads nothing
    kz_otp_model u_otp (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .rd_i         (otp_rd[i]),
        .pgm_i        (otp_pgm[i]),
        .addr_i       (otp_addr[i]),
        .wdata_i      (otp_wdata[i]),
        .rdata_o      (otp_rdata[i]),
        .busy_o       (otp_busy[i]),
        .error_count_o(otp_errors[i])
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

  kz_cov_chain #(
      .NUM_INSTANCES(NumInstances)
  ) u_cov_chain (
      .wrck_i     (wrck_i),
      .wrstn_i    (wrstn),
      .selectwir_i(selectwir),
      .shiftwr_i  (shiftwr),
      .capturewr_i(capturewr),
      .updatewr_i (updatewr),
      .wsi_chain_i(wsi_chain)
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
      if (((data_out >> offset) & ones(
              length + Marker - offset
          )) == (data_in & ones(
              length + Marker - offset
          ))) begin
        seen = offset;
        break;
      end
    end
    check(seen == int'(length), $sformatf("%s: length %0d, expected %0d", label, seen, length));
    check(
        (data_out & ones(length)) === (expected & ones(length)), $sformatf(
        "%s: capture 0x%0h, expected 0x%0h", label, data_out & ones(length), expected & ones(length)
        ));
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
    probe(1'b1, "chain WIR", NumInstances * KZ_WIR_W, kz_scan_t'({KZ_WIR_CAPTURE, KZ_WIR_CAPTURE}));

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

  // ---------------------------------------------------------------------------
  // External test along the chain
  // ---------------------------------------------------------------------------
  int unsigned ce_cycles[NumInstances][KZ_NUM_MEMS];

  always @(posedge clk_i) begin
    for (int i = 0; i < NumInstances; i++) begin
      for (int mem = 0; mem < KZ_NUM_MEMS; mem++) begin
        if (mem_req[i][mem].ce === 1'b1) ce_cycles[i][mem]++;
        for (int port = 1; port < KZ_PORTS_MAX; port++) begin
          if (mem_port_req[i][mem][port].ce === 1'b1) ce_cycles[i][mem]++;
        end
      end
    end
  end

  function automatic int unsigned ce_total(input int unsigned dut_index);
    int unsigned total = 0;
    foreach (ce_cycles[dut_index][mem]) total += ce_cycles[dut_index][mem];
    return total;
  endfunction

  // Input cells on the pins with CE and WE low, output cells on sys_rdata_o
  function automatic void check_extest_pins(input string label, input int unsigned dut_index,
                                            input kz_scan_t cells);
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      kz_mem_req_t                inputs;
      kz_ref_pkg::kz_ref_word_t   outputs;
      logic       [KZ_DATA_W-1:0] rdata;
      kz_ref_pkg::kz_ref_wbr_get(cells, kz_ref_pkg::kz_ref_wbr_offset(KZ_DEFAULT_CFG, mem),
                                 KZ_DEFAULT_CFG[mem], inputs, outputs);
      inputs.ce = 1'b0;
      inputs.we = 1'b0;
      rdata     = KZ_DATA_W'(outputs & kz_ref_pkg::kz_ref_low_bits(KZ_DEFAULT_CFG[mem].width));

      // Port 0 of a register file writes only, and its system read data is 0
      if (KZ_DEFAULT_CFG[mem].rw_ports == 0) rdata = '0;
      check(mem_req[dut_index][mem] === inputs, $sformatf(
            "%s: instance %0d mem %0d pins addr=0x%0h wdata=0x%0h, cells addr=0x%0h wdata=0x%0h",
            label,
            dut_index,
            mem,
            mem_req[dut_index][mem].addr,
            mem_req[dut_index][mem].wdata,
            inputs.addr,
            inputs.wdata
            ));
      check(sys_rdata[dut_index][mem] === rdata, $sformatf(
            "%s: instance %0d mem %0d sys_rdata_o 0x%0h, output cells 0x%0h",
            label,
            dut_index,
            mem,
            sys_rdata[dut_index][mem],
            rdata
            ));
    end
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      for (int unsigned port = 1; port < KZ_PORTS_MAX; port++) begin
        check_extest_port(label, dut_index, cells, mem, port);
      end
    end
    check(lock[dut_index] === '1, $sformatf(
          "%s: instance %0d lock_o 0x%04h", label, dut_index, lock[dut_index]));
  endfunction

  // Ports 1 to 3 as port 0. Pins without a cell, and every output of a port
  // the memory lacks, are 0, and so is the system read data of a port that
  // cannot read.
  function automatic void check_extest_port(input string label, input int unsigned dut_index,
                                            input kz_scan_t cells, input int unsigned mem,
                                            input int unsigned port);
    kz_mem_port_req_t           inputs;
    kz_ref_pkg::kz_ref_word_t   outputs;
    logic       [KZ_DATA_W-1:0] rdata;
    bit                         reads;
    kz_ref_pkg::kz_ref_wbr_get_port(cells, kz_ref_pkg::kz_ref_wbr_offset(KZ_DEFAULT_CFG, mem),
                                    KZ_DEFAULT_CFG[mem], port, inputs, outputs);
    inputs.ce = 1'b0;
    inputs.we = 1'b0;
    rdata     = KZ_DATA_W'(outputs & kz_ref_pkg::kz_ref_low_bits(KZ_DEFAULT_CFG[mem].width));
    reads     = port < kz_port_count(KZ_DEFAULT_CFG[mem]) && kz_port_reads(KZ_DEFAULT_CFG[mem], port);
    if (!reads) begin
      rdata = '0;
    end
    check(mem_port_req[dut_index][mem][port] === inputs, $sformatf(
          "%s: instance %0d mem %0d port %0d pins 0x%0h, cells 0x%0h",
          label,
          dut_index,
          mem,
          port,
          mem_port_req[dut_index][mem][port],
          inputs
          ));
    check(sys_port_rdata[dut_index][mem][port] === rdata, $sformatf(
          "%s: instance %0d mem %0d port %0d sys_rdata 0x%0h, output cells 0x%0h",
          label,
          dut_index,
          mem,
          port,
          sys_port_rdata[dut_index][mem][port],
          rdata
          ));
  endfunction

  // Cells of a request per memory, each with CE set where mask has its bit
  function automatic kz_scan_t ring_cells(input logic [KZ_NUM_MEMS-1:0] mask, input bit write);
    kz_scan_t bits;
    bits = '0;
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      kz_mem_req_t request;
      request       = '0;
      request.ce    = mask[mem];
      request.we    = write;
      request.addr  = KZ_ADDR_W'($urandom_range((1 << KZ_DEFAULT_CFG[mem].depth_log2) - 1));
      request.wdata = kz_ref_pkg::kz_ref_word_t'({$urandom(), $urandom(), $urandom()}) &
          kz_ref_pkg::kz_ref_low_bits(KZ_DEFAULT_CFG[mem].width);
      request.wmask = kz_ref_pkg::kz_ref_low_bits(KZ_DEFAULT_CFG[mem].width);
      kz_ref_pkg::kz_ref_wbr_put(bits, kz_ref_pkg::kz_ref_wbr_offset(KZ_DEFAULT_CFG, mem),
                                 KZ_DEFAULT_CFG[mem], request, '0);
    end
    return bits;
  endfunction

  // One instance in WS_EXTEST beside one in WS_BYPASS
  task automatic chain_extest(input int unsigned tested, input int unsigned length);
    /* verilator no_inline_task */
    string       label;
    kz_wir_e     codes[NumInstances];
    kz_scan_t    cells;
    kz_scan_t    data_in;
    kz_scan_t    data_out;
    int          low;
    int unsigned ce_before;

    label         = $sformatf("WS_EXTEST in instance %0d", tested);
    codes         = '{KZ_WIR_BYPASS, KZ_WIR_BYPASS};
    codes[tested] = KZ_WIR_EXTEST;
    u_wsp.wir(codes);
    u_wsp.idle(ExtestSwitch);
    check(lock[1-tested] === '0, $sformatf("%s: the bypassed instance is locked", label));

    // Length and capture, with every system request at 0
    probe(1'b0, label, length + 1, '0);

    // Shift a pattern into the tested dut_index, WBY takes one bit
    low     = (tested == 1) ? 0 : 1;
    cells   = random_bits() & ones(length);
    data_in = (tested == 1) ? (cells | (kz_scan_t'($urandom_range(1)) << length)) :
        ((cells << 1) | kz_scan_t'($urandom_range(1)));
    ce_before = ce_total(0) + ce_total(1);
    u_wsp.scan(1'b0, length + 1, data_in, data_out, 1'b0, 1'b1);
    repeat (2) @(posedge clk_i);
    check_extest_pins(label, tested, cells);
    check(ce_total(0) + ce_total(1) == ce_before, $sformatf("%s: a memory saw CE", label));

    // The next capture keeps the output cells and clears the input cells
    u_wsp.scan(1'b0, length + 1, '0, data_out, 1'b1, 1'b0);
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      kz_mem_req_t              inputs;
      kz_ref_pkg::kz_ref_word_t outputs;
      kz_mem_req_t              seen_inputs;
      kz_ref_pkg::kz_ref_word_t seen_outputs;
      int unsigned              offset;
      offset = kz_ref_pkg::kz_ref_wbr_offset(KZ_DEFAULT_CFG, mem);
      kz_ref_pkg::kz_ref_wbr_get(cells, offset, KZ_DEFAULT_CFG[mem], inputs, outputs);
      kz_ref_pkg::kz_ref_wbr_get(data_out >> low, offset, KZ_DEFAULT_CFG[mem], seen_inputs,
                                 seen_outputs);
      check(seen_inputs === '0 && seen_outputs === outputs, $sformatf(
            "%s: mem %0d captured inputs 0x%0h outputs 0x%0h, expected 0 and 0x%0h",
            label,
            mem,
            seen_inputs,
            seen_outputs,
            outputs
            ));
      for (int unsigned port = 1; port < kz_port_count(KZ_DEFAULT_CFG[mem]); port++) begin
        kz_mem_port_req_t port_cells;
        kz_mem_port_req_t seen_port_inputs;
        kz_ref_pkg::kz_ref_wbr_get_port(cells, offset, KZ_DEFAULT_CFG[mem], port, port_cells,
                                        outputs);
        kz_ref_pkg::kz_ref_wbr_get_port(data_out >> low, offset, KZ_DEFAULT_CFG[mem], port,
                                        seen_port_inputs, seen_outputs);
        check(seen_port_inputs === '0 && seen_outputs === outputs, $sformatf(
              "%s: mem %0d port %0d captured inputs 0x%0h outputs 0x%0h, expected 0 and 0x%0h",
              label,
              mem,
              port,
              seen_port_inputs,
              seen_outputs,
              outputs
              ));
      end
    end
  endtask

  // One instance in WS_INTEST_RING beside one in WS_BYPASS
  task automatic chain_ring(input int unsigned tested, input int unsigned length);
    /* verilator no_inline_task */
    string                  label;
    kz_wir_e                codes[NumInstances];
    kz_scan_t               data_in;
    kz_scan_t               data_out;
    logic [KZ_NUM_MEMS-1:0] mask;
    int unsigned            earlier[NumInstances][KZ_NUM_MEMS];

    label         = $sformatf("WS_INTEST_RING in instance %0d", tested);
    codes         = '{KZ_WIR_BYPASS, KZ_WIR_BYPASS};
    codes[tested] = KZ_WIR_INTEST_RING;
    u_wsp.wir(codes);
    u_wsp.idle(ExtestSwitch);
    probe(1'b0, label, length + 1, '0);

    for (int round = 0; round < 4; round++) begin
      mask    = KZ_NUM_MEMS'($urandom());
      data_in = ring_cells(mask, round[0]);
      if (tested == 0) data_in = data_in << 1;
      earlier = ce_cycles;

      // Shifting makes no access, the update exactly one per set CE cell
      u_wsp.scan(1'b0, length + 1, data_in, data_out, 1'b0, 1'b0);
      repeat (8) @(posedge clk_i);
      check(ce_cycles == earlier, $sformatf("%s: access while shifting", label));
      u_wsp.scan(1'b0, 0, '0, data_out, 1'b0, 1'b1);
      u_wsp.idle(ExtestAccessWait);
      for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
        check(ce_cycles[tested][mem] - earlier[tested][mem] == int'(mask[mem]), $sformatf(
              "%s round %0d: mem %0d CE for %0d cycles, expected %0d",
              label,
              round,
              mem,
              ce_cycles[tested][mem] - earlier[tested][mem],
              mask[mem]
              ));
        check(ce_cycles[1-tested][mem] == earlier[1-tested][mem], $sformatf(
              "%s: bypassed instance mem %0d saw CE", label, mem));
      end
    end
  endtask

  task automatic extest_chain();
    /* verilator no_inline_task */
    int unsigned length;
    length = kz_ref_pkg::kz_ref_wbr_length(KZ_DEFAULT_CFG);

    chain_extest(1, length);
    chain_ring(1, length);
    chain_extest(0, length);
    chain_ring(0, length);

    // Both back to function
    u_wsp.wir('{KZ_WIR_BYPASS, KZ_WIR_BYPASS});
    u_wsp.idle(ExtestSwitch);
    probe(1'b0, "WBY + WBY", 2, '0);
    check(lock === '0, $sformatf("after external test: lock_o 0x%0h", lock));
  endtask

  task automatic end_test(input string reason = "");
    errors += u_wsp.errors;
    foreach (otp_errors[i]) errors += otp_errors[i];
    if (reason != "") $display("TEST FAILED: %s", reason);
    else if (errors != 0) $display("TEST FAILED: %0d errors", errors);
    else $display("TEST PASSED");
    $finish;
    wait (1'b0);
  endtask

  task automatic watchdog();
    longint unsigned limit;
    if (!$value$plusargs("TIMEOUT_CYCLES=%d", limit)) limit = DefaultTimeout;

    // Sleep to two cycles earlier the limit, because a wait on the count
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

    // Both instances release their memories once the power-up repair load
    // of the blank OTP arrays has ended
    repeat (RepairLoadLimit) begin
      if (lock === '0) break;
      @(posedge clk_i);
    end
    check(lock === '0, $sformatf("power-up load: lock_o 0x%0h", lock));

    case (test_name)
      "wsp_chain_bypass": wsp_chain_bypass();
      "extest_chain":     extest_chain();
      default:            end_test($sformatf("unknown test %s", test_name));
    endcase
    end_test();
  end

endmodule
