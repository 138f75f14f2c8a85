// =============================================================================
// kz_wsp_tb.sv : wrapper serial port unit testbench
// =============================================================================

module kz_wsp_tb;
  import kz_pkg::*;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  real clk_half;
  real wrck_half = 25.0;

  logic clk = 0;
  logic wrck = 0;
  logic clk_run = 1;
  logic wrck_run = 1;

  initial begin
    if (!$value$plusargs("clk_half=%f", clk_half)) clk_half = 6.25;
    #3.1;
    forever begin
      #(clk_half);
      if (clk_run) clk = !clk;
    end
  end

  initial begin
    forever begin
      #(wrck_half);
      if (wrck_run) wrck = !wrck;
    end
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                       rst_n = 0;
  logic                       wrstn = 0;
  logic                       selectwir = 0;
  logic                       shiftwr = 0;
  logic                       capturewr = 0;
  logic                       updatewr = 0;
  logic                       wsi = 0;
  logic                       wso;
  logic                       cmd_valid;
  kz_cmd_e                    cmd;
  kz_setup_t                  setup;
  logic                       ucode_we;
  logic [KZ_UCODE_ADDR_W-1:0] ucode_addr;
  logic [KZ_UCODE_W-1:0]      ucode_data;
  logic                       wir_extest;
  logic                       wir_intest_ring;
  kz_status_t                 status;
  logic                       rec_valid;
  kz_record_t                 rec;
  logic                       rec_pop;

  kz_wsp dut (
    .wrck_i            (wrck),
    .wrstn_i           (wrstn),
    .selectwir_i       (selectwir),
    .shiftwr_i         (shiftwr),
    .capturewr_i       (capturewr),
    .updatewr_i        (updatewr),
    .wsi_i             (wsi),
    .wso_o             (wso),
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .cmd_valid_o       (cmd_valid),
    .cmd_o             (cmd),
    .setup_o           (setup),
    .ucode_we_o        (ucode_we),
    .ucode_addr_o      (ucode_addr),
    .ucode_data_o      (ucode_data),
    .wir_extest_o      (wir_extest),
    .wir_intest_ring_o (wir_intest_ring),
    .status_i          (status),
    .rec_valid_i       (rec_valid),
    .rec_i             (rec),
    .rec_pop_o         (rec_pop)
  );

  int errors = 0;

  task automatic check(input bit cond, input string what);
    if (!cond) begin
      errors++;
      $display("%t FAIL %s", $time, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Status source: cycle counter in run_cycles
  // ---------------------------------------------------------------------------
  logic [31:0] clk_count = 0;
  always @(posedge clk) clk_count <= clk_count + 1;

  always_comb begin
    status            = '0;
    status.run_cycles = clk_count;
    status.busy       = 1'b1;
    status.snapshot   = 8'hA5;  // must be replaced by the port's own counter
  end

  // ---------------------------------------------------------------------------
  // Record FIFO model
  // ---------------------------------------------------------------------------
  kz_record_t fifo[$];
  int         pops = 0;

  assign rec_valid = fifo.size() > 0;
  assign rec       = rec_valid ? fifo[0] : '0;

  always @(posedge clk) begin
    if (rec_pop) begin
      if (fifo.size() == 0) check(0, "pop from empty FIFO");
      else void'(fifo.pop_front());
      pops++;
    end
  end

  function automatic kz_record_t make_record(input int seq);
    kz_record_t r;
    r          = '0;
    r.seq      = KZ_SEQ_W'(seq);
    r.mem      = KZ_MEM_IDX_W'(seq * 7);
    r.addr     = KZ_ADDR_W'(seq * 913 + 5);
    r.syndrome = KZ_TDATA_W'({$urandom, $urandom, $urandom});
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Command monitor and expected messages
  // ---------------------------------------------------------------------------
  typedef struct {
    bit        ucode;
    kz_cmd_e   cmd;
    kz_setup_t setup;
    logic [KZ_UCODE_ADDR_W-1:0] addr;
    logic [KZ_UCODE_W-1:0] data;
  } message_t;

  message_t expected[$];
  int       received = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      check(!$isunknown({cmd_valid, ucode_we, rec_pop}), "X on clk outputs");
      check(!(cmd_valid && ucode_we), "command and microcode in one cycle");
    end
    if (cmd_valid === 1'b1 || ucode_we === 1'b1) begin
      received++;
      if (expected.size() == 0) begin
        check(0, $sformatf("unexpected message cmd=%0d ucode_we=%0b", cmd, ucode_we));
      end else begin
        message_t m;
        m = expected.pop_front();
        check(m.ucode == ucode_we, "message kind");
        if (m.ucode) begin
          check(ucode_addr == m.addr && ucode_data == m.data, "microcode address and data");
        end else begin
          check(cmd == m.cmd, $sformatf("command %0d expected %0d", cmd, m.cmd));
          check(setup == m.setup, "setup with command");
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Serial driver
  // ---------------------------------------------------------------------------
  // Controls change after the falling edge, WSO is read before the rising edge.
  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(negedge wrck);
      {selectwir, capturewr, shiftwr, updatewr} = '0;
    end
  endtask

  task automatic scan(input bit ir, input int width, input logic [1023:0] data_in,
                      output logic [1023:0] data_out, input bit do_update = 1);
    data_out = '0;
    @(negedge wrck);
    selectwir = ir;
    capturewr = 1;
    shiftwr   = 0;
    updatewr  = 0;
    for (int i = 0; i < width; i++) begin
      @(negedge wrck);
      capturewr = 0;
      shiftwr   = 1;
      wsi       = data_in[i];
      @(posedge wrck);
      data_out[i] = wso;
    end
    @(negedge wrck);
    shiftwr  = 0;
    updatewr = do_update;
    @(negedge wrck);
    updatewr  = 0;
    selectwir = 0;
  endtask

  task automatic load_wir(input logic [KZ_WIR_W-1:0] code);
    logic [1023:0] out;
    scan(1, KZ_WIR_W, 1024'(code), out);
    check(out[KZ_WIR_W-1:0] == KZ_WIR_CAPTURE, "WIR capture value");
    if (code == KZ_WIR_BYPASS) expected.push_back('{0, KZ_CMD_BYPASS, setup_model, 0, 0});
  endtask

  kz_setup_t setup_model = '0;

  task automatic write_setup(input kz_setup_t value);
    logic [1023:0] out;
    load_wir(KZ_WIR_SETUP);
    scan(0, KZ_SETUP_W, 1024'(value), out);
    check(out[KZ_SETUP_W-1:0] == setup_model, "setup read-back");
    setup_model = value;
  endtask

  task automatic send_run(input logic [2:0] code);
    logic [1023:0] out;
    load_wir(KZ_WIR_RUN);
    scan(0, KZ_RUN_DR_W, 1024'(code), out);
    check(out[KZ_RUN_DR_W-1:0] == '0, "run capture value");
    if (code != 0 && code != 7) expected.push_back('{0, kz_cmd_e'(code), setup_model, 0, 0});
  endtask

  task automatic diag_drain(output kz_record_t r, output bit valid, input bit do_update = 1);
    logic [1023:0] out;
    scan(0, KZ_DIAG_DR_W, '0, out, do_update);
    valid = out[0];
    r     = out[KZ_DIAG_DR_W-1:1];
  endtask

  task automatic wait_quiet();
    idle(12);
    check(expected.size() == 0, $sformatf("%0d messages missing", expected.size()));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  logic [1023:0] out;
  kz_record_t    r;
  bit            valid;
  int            next_seq;
  int            age;
  int            max_age = 0;
  int            last_snapshot;

  initial begin
    #200;
    rst_n = 1;
    wrstn = 1;
    idle(10);

    // Bypass and WIR capture
    load_wir(KZ_WIR_BYPASS);
    wait_quiet();
    scan(0, 8, 1024'hC5, out);
    check(out[0] == 1'b0, "WBY captures 0");
    check(out[7:1] == 7'h45, "WBY one-bit delay");

    // Unused codes act as bypass
    load_wir(4'hC);
    scan(0, 4, 1024'hA, out);
    check(out[3:0] == 4'b0100, "unused code routes WBY");

    // Setup and a run command
    write_setup('{budget: 6'h2A, pause_cycles: 24'h123456, stop_count: 24'hABCDEF,
                  stop_mode: KZ_STOP_NTH, spare_region: 1'b0, raw: 1'b1, record_en: 1'b1,
                  order: KZ_ORDER_FAST_ROW, bg_set: 4'b0110, alg: 4'd1, mem_mask: 16'hF00D});
    write_setup('{budget: 6'h00, pause_cycles: 24'h000010, stop_count: 24'h000003,
                  stop_mode: KZ_STOP_FIRST, spare_region: 1'b1, raw: 1'b0, record_en: 1'b0,
                  order: KZ_ORDER_FAST_COLUMN, bg_set: 4'b1001, alg: 4'd2, mem_mask: 16'h0421});
    send_run(3'd1);
    wait_quiet();
    send_run(3'd0);
    send_run(3'd7);
    send_run(3'd2);
    send_run(3'd5);
    wait_quiet();

    // Updates closer than the rule allows, to see the overrun check fire
    if ($test$plusargs("overrun")) begin
      load_wir(KZ_WIR_UCODE);
      scan(0, KZ_UCODE_DR_W, 1024'({32'h5, 5'd1, 1'b1}), out);
      @(negedge wrck);
      updatewr = 1;
      @(negedge wrck);
      @(negedge wrck);
      updatewr = 0;
      idle(10);
    end

    // Microcode writes, back to back at the minimum spacing
    load_wir(KZ_WIR_UCODE);
    scan(0, KZ_UCODE_DR_W, 1024'({32'hDEADBEEF, 5'd17, 1'b1}), out);
    check(out[KZ_UCODE_DR_W-1:0] == '0, "ucode capture value");
    expected.push_back('{1, KZ_CMD_NONE, setup_model, 5'd17, 32'hDEADBEEF});
    repeat (3) begin
      idle(2);
      @(negedge wrck);
      updatewr = 1;
      @(negedge wrck);
      updatewr = 0;
      expected.push_back('{1, KZ_CMD_NONE, setup_model, 5'd17, 32'hDEADBEEF});
    end
    scan(0, KZ_UCODE_DR_W, 1024'({32'h1, 5'd3, 1'b0}), out);
    wait_quiet();

    // Instruction levels
    load_wir(KZ_WIR_EXTEST);
    idle(3);
    check(wir_extest && !wir_intest_ring, "EXTEST level");
    load_wir(KZ_WIR_INTEST_RING);
    idle(3);
    check(!wir_extest && wir_intest_ring, "INTEST_RING level");
    load_wir(KZ_WIR_BYPASS);
    idle(3);
    check(!wir_extest && !wir_intest_ring, "levels clear on BYPASS");
    wait_quiet();

    // Status snapshots and their age
    load_wir(KZ_WIR_STATUS);
    last_snapshot = -1;
    for (int i = 0; i < 40; i++) begin
      kz_status_t s;
      int now;
      idle($urandom_range(0, 3));
      @(negedge wrck);
      capturewr = 1;
      @(posedge wrck);
      now = clk_count;
      #1;
      @(negedge wrck);
      capturewr = 0;
      for (int b = 0; b < KZ_STATUS_W; b++) begin
        @(negedge wrck);
        shiftwr = 1;
        @(posedge wrck);
        out[b] = wso;
      end
      @(negedge wrck);
      shiftwr = 0;
      s   = out[KZ_STATUS_W-1:0];
      age = now - int'(s.run_cycles);
      if (age > max_age) max_age = age;
      check(s.busy, "status busy bit");
      check(s.snapshot != 8'hA5 || i > 0, "snapshot field replaced");
      check(int'(s.snapshot) != last_snapshot, "snapshot counter advances");
      last_snapshot = s.snapshot;
    end
    $display("status age max %0d clk cycles (%0.2f WRCK)", max_age,
             max_age * clk_half / wrck_half);
    check(max_age * clk_half / wrck_half <= 8.0, "status age within 8 WRCK");

    // Record drain
    next_seq = 0;
    for (int i = 0; i < 20; i++) fifo.push_back(make_record(i));
    load_wir(KZ_WIR_DIAG);
    idle(8);
    for (int i = 0; i < 20; i++) begin
      kz_record_t want;
      want = make_record(0);
      diag_drain(r, valid);
      if (!valid) begin
        i--;
        continue;
      end
      check(r.seq == KZ_SEQ_W'(next_seq), $sformatf("record seq %0d expected %0d", r.seq, next_seq));
      next_seq++;
    end
    idle(8);
    diag_drain(r, valid);
    check(!valid && r == '0, "empty FIFO captures zero");
    check(pops == 20, $sformatf("pops %0d", pops));

    // Update-to-capture distance
    for (int i = 20; i < 30; i++) fifo.push_back(make_record(i));
    idle(10);
    begin
      int gap;
      for (gap = 0; gap < 12; gap++) begin
        diag_drain(r, valid);
        check(valid && r.seq == KZ_SEQ_W'(next_seq), "record before gap test");
        next_seq++;
        idle(gap);
        diag_drain(r, valid, 0);
        if (valid) break;
      end
      // scan ends one cycle after the update, and starts with capture one cycle later
      $display("first valid capture %0d WRCK cycles after the confirming update", gap + 2);
      check(gap + 2 <= 8, "record returned within 8 WRCK");
      load_wir(KZ_WIR_DIAG);
    end

    // WRCK reset between capture and update offers the record again
    begin
      kz_record_t first;
      int pops_before;
      diag_drain(first, valid, 0);
      check(valid, "record before wrstn");
      pops_before = pops;
      @(negedge wrck);
      wrstn = 0;
      idle(3);
      wrstn = 1;
      idle(4);
      check(dut.u_regs.wir_q == KZ_WIR_BYPASS, "wrstn resets WIR");
      check(setup == setup_model, "clk setup kept through wrstn");
      setup_model = '0;
      load_wir(KZ_WIR_SETUP);
      scan(0, KZ_SETUP_W, '0, out);
      check(out[KZ_SETUP_W-1:0] == '0, "wrstn clears setup");
      load_wir(KZ_WIR_DIAG);
      idle(8);
      diag_drain(r, valid);
      check(valid && r == first, "same record after wrstn");
      idle(4);
      check(pops == pops_before + 1, "one pop after wrstn and confirm");
      next_seq = int'(r.seq) + 1;
    end

    // rst_ni between capture and update cannot remove the next record
    begin
      kz_record_t stale;
      kz_record_t fresh;
      int pops_before;
      idle(8);
      diag_drain(stale, valid, 0);
      check(valid, "record before rst_ni");
      @(posedge clk);
      rst_n = 0;
      fifo.delete();
      #100;
      @(negedge clk);
      rst_n = 1;
      fresh = make_record(0);
      fresh.addr = 14'h3A7;
      fifo.push_back(fresh);
      pops_before = pops;
      @(negedge wrck);
      updatewr = 1;
      @(negedge wrck);
      updatewr = 0;
      idle(10);
      check(pops == pops_before, "stale confirm popped a new record");
      check(fifo.size() == 1, "new record still in FIFO");
      check(dut.u_regs.wir_q == KZ_WIR_DIAG, "WIR kept through rst_ni");
      diag_drain(r, valid);
      check(valid && r == fresh, "new record after rst_ni");
      idle(10);
      check(pops == pops_before + 1, "new record popped once");
      load_wir(KZ_WIR_SETUP);
      scan(0, KZ_SETUP_W, '0, out);
      check(out[KZ_SETUP_W-1:0] == '0, "setup read-back after rst_ni");
    end

    // No message from either reset
    wait_quiet();
    check(received > 0, "messages seen");
    idle(10);
    if (errors == 0) $display("wsp: 1 passed, 0 failed (%0d messages, %0d pops)", received, pops);
    else $fatal(1, "wsp: 0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "wsp: 0 passed, 1 failed (time-out)");
  end

endmodule
