// =============================================================================
// extest_tests.svh : boundary register, external test and ring test
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int unsigned ExtestSwitch     = 10;   // WRCK cycles until the cells run on WRCK
localparam int unsigned ExtestBusySwitch = 34;   // the same with a run busy
localparam int unsigned ExtestLeave      = 10;   // WRCK cycles until the cells are back on clk_i
localparam int unsigned ExtestAccessWait = 5;    // WRCK cycles from a ring update to the capture
localparam int unsigned ExtestRingRounds = 6;
localparam int unsigned ExtestMuxCycles  = 10;   // clk_i cycles for WRSTN to move the mux
// verilog_format: on

int unsigned extest_length;

// -----------------------------------------------------------------------------
// Boundary register access
// -----------------------------------------------------------------------------
task automatic extest_enter(input kz_wir_e code, input int unsigned wait_cycles = ExtestSwitch);
  /* verilator no_inline_task */
  kz_func_state.owned_known   = 1'b0;
  kz_func_state.run_mask      = '1;
  kz_ref_external_test = 1'b1;
  u_wsp.wir1(code);
  u_wsp.idle(wait_cycles);
endtask

task automatic extest_leave(input kz_wir_e code = KZ_WIR_SETUP);
  /* verilator no_inline_task */
  u_wsp.wir1(code);
  u_wsp.idle(ExtestLeave);
  kz_ref_external_test = 1'b0;
endtask

// Capture and shift the whole chain, update only when asked
task automatic extest_scan(input kz_scan_t data_in, output kz_scan_t data_out,
                           input bit capture = 1'b1, input bit update = 1'b0);
  /* verilator no_inline_task */
  u_wsp.scan(1'b0, extest_length, data_in, data_out, capture, update);
endtask

// A lone UpdateWR of the chain
task automatic extest_update();
  /* verilator no_inline_task */
  kz_scan_t unused;
  u_wsp.scan(1'b0, 0, '0, unused, 1'b0, 1'b1);
endtask

function automatic kz_sys_req_t extest_random_request();
  kz_sys_req_t request;
  request.ce    = 1'($urandom());
  request.we    = 1'($urandom());
  request.addr  = KZ_ADDR_W'($urandom());
  request.wdata = KZ_DATA_W'({$urandom(), $urandom(), $urandom()});
  request.wmask = KZ_DATA_W'({$urandom(), $urandom(), $urandom()});
  return request;
endfunction

// System requests held still on every memory
function automatic void extest_hold_requests(ref kz_sys_req_t requests[KZ_NUM_MEMS]);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    requests[mem]       = extest_random_request();
    u_sys.requests[mem] = requests[mem];
  end
  ->u_sys.requests_changed;
endfunction

function automatic void extest_drop_requests();
  u_sys.requests = '0;
  ->u_sys.requests_changed;
endfunction

// Random cell values within each memory's own bits
function automatic kz_scan_t extest_random_cells(output kz_mem_req_t inputs[KZ_NUM_MEMS],
                                                 output kz_ref_word_t outputs[KZ_NUM_MEMS]);
  kz_scan_t bits;
  bits = '0;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    kz_ref_word_t test_bits;
    test_bits = kz_ref_low_bits(kz_ref_test_width(MEM_CFG[mem], 1'b1));
    inputs[mem].ce        = 1'($urandom());
    inputs[mem].we        = 1'($urandom());
    inputs[mem].addr      = KZ_ADDR_W'($urandom()) & KZ_ADDR_W'((1 << MEM_CFG[mem].depth_log2) - 1);
    inputs[mem].wdata     = kz_ref_word_t'({$urandom(), $urandom(), $urandom()}) & test_bits;
    inputs[mem].wmask     = kz_ref_word_t'({$urandom(), $urandom(), $urandom()}) & test_bits;
    inputs[mem].spare_row = 1'($urandom());
    inputs[mem].raw       = 1'($urandom());
    outputs[mem]          = kz_ref_word_t'({$urandom(), $urandom(), $urandom()}) & test_bits;
    kz_ref_wbr_put(bits, kz_ref_wbr_offset(MEM_CFG, mem), MEM_CFG[mem], inputs[mem], outputs[mem]);
  end
  return bits;
endfunction

// Captured segment of one memory against expected input and output cells
function automatic void extest_check_segment(input string label, input kz_scan_t captured,
                                             input int unsigned mem, input kz_mem_req_t inputs,
                                             input kz_ref_word_t outputs, input bit check_outputs);
  kz_mem_req_t  seen_inputs;
  kz_ref_word_t seen_outputs;
  kz_ref_wbr_get(captured, kz_ref_wbr_offset(MEM_CFG, mem), MEM_CFG[mem], seen_inputs,
                 seen_outputs);
  check(seen_inputs === inputs, $sformatf(
        {
          "%s: mem %0d input cells ce=%b we=%b addr=0x%0h wdata=0x%0h wmask=0x%0h spare=%b ",
          "raw=%b, expected ce=%b we=%b addr=0x%0h wdata=0x%0h wmask=0x%0h spare=%b raw=%b"
        },
        label,
        mem,
        seen_inputs.ce,
        seen_inputs.we,
        seen_inputs.addr,
        seen_inputs.wdata,
        seen_inputs.wmask,
        seen_inputs.spare_row,
        seen_inputs.raw,
        inputs.ce,
        inputs.we,
        inputs.addr,
        inputs.wdata,
        inputs.wmask,
        inputs.spare_row,
        inputs.raw
        ));
  if (check_outputs) begin
    check(seen_outputs === outputs, $sformatf(
          "%s: mem %0d output cells 0x%0h, expected 0x%0h", label, mem, seen_outputs, outputs));
  end
endfunction

// In external test the memory pins carry the input cells with CE and WE low,
// and sys_rdata_o carries the output cells below W. Port 0 of a register
// file cannot read, so its system read data stays 0, and the cells of a ROM
// that no pin has stay off the pins.
function automatic void extest_check_pins(input string label,
                                          input kz_mem_req_t inputs[KZ_NUM_MEMS],
                                          input kz_ref_word_t outputs[KZ_NUM_MEMS]);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    kz_mem_req_t          expected;
    logic [KZ_DATA_W-1:0] rdata;
    expected    = kz_ref_wbr_pins(MEM_CFG[mem], inputs[mem]);
    expected.ce = 1'b0;
    expected.we = 1'b0;
    rdata       = kz_port_reads(MEM_CFG[mem], 0) ?
        KZ_DATA_W'(outputs[mem] & kz_ref_low_bits(MEM_CFG[mem].width)) : '0;
    check(mem_req[mem] === expected, $sformatf(
          {
            "%s: mem %0d pins addr=0x%0h wdata=0x%0h wmask=0x%0h spare=%b raw=%b ce=%b we=%b, ",
            "cells addr=0x%0h wdata=0x%0h wmask=0x%0h spare=%b raw=%b"
          },
          label,
          mem,
          mem_req[mem].addr,
          mem_req[mem].wdata,
          mem_req[mem].wmask,
          mem_req[mem].spare_row,
          mem_req[mem].raw,
          mem_req[mem].ce,
          mem_req[mem].we,
          expected.addr,
          expected.wdata,
          expected.wmask,
          expected.spare_row,
          expected.raw
          ));
    check(sys_rdata[mem] === rdata, $sformatf(
          "%s: mem %0d sys_rdata_o 0x%0h, output cells 0x%0h", label, mem, sys_rdata[mem], rdata));
  end
  check(lock === '1, $sformatf("%s: lock_o 0x%04h in external test", label, lock));
endfunction

// Boundary register length from the segment formula of every port
function automatic int unsigned extest_spec_length();
  return wsp_wbr_length();
endfunction

task automatic extest_begin();
  /* verilator no_inline_task */
  int unsigned specified;
  apb_begin();
  specified = extest_spec_length();
  if (MEM_CFG == KZ_DEFAULT_CFG) begin
    check(specified == 2572, $sformatf(
          "segment formula gives %0d bits, the default cluster has 2,572", specified));
  end
  extest_length = kz_ref_wbr_length(MEM_CFG);
  check(extest_length == specified, $sformatf(
        "boundary register of %0d bits, specified %0d", extest_length, specified));
endtask

// -----------------------------------------------------------------------------
// External test
// -----------------------------------------------------------------------------
// Input cells capture the held system requests, output cells keep what was
// shifted in and drive sys_rdata_o, and no memory sees CE
task automatic extest_capture_shift();
  /* verilator no_inline_task */
  kz_sys_req_t  requests[KZ_NUM_MEMS];
  kz_mem_req_t  inputs[KZ_NUM_MEMS];
  kz_ref_word_t outputs[KZ_NUM_MEMS];
  kz_mem_req_t  next_inputs[KZ_NUM_MEMS];
  kz_ref_word_t next_outputs[KZ_NUM_MEMS];
  kz_scan_t     shifted;
  kz_scan_t     captured;
  apb_word_t    word;

  expect_no_access = '1;
  extest_enter(KZ_WIR_EXTEST);
  extest_hold_requests(requests);
  apb_read_status("extest", word);
  check(apb_flag("STATUS_WBR_ON_WRCK", word), $sformatf("extest: STATUS 0x%08h", word));
  foreach (outputs[mem]) outputs[mem] = '0;

  // Two rounds, the second finds the output cells of the first
  for (int round = 0; round < 2; round++) begin
    string label = $sformatf("extest round %0d", round);
    shifted = extest_random_cells(next_inputs, next_outputs);
    extest_scan(shifted, captured, 1'b1, round == 1);
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      extest_check_segment(label, captured, mem, kz_ref_wbr_capture(MEM_CFG[mem], requests[mem]),
                           outputs[mem], 1'b1);
    end
    check((captured >> extest_length) == '0, $sformatf(
          "%s: bits beyond the %0d-bit chain", label, extest_length));
    wait_clk(2);
    extest_check_pins(label, next_inputs, next_outputs);
    inputs  = next_inputs;
    outputs = next_outputs;
    extest_hold_requests(requests);
  end

  // Capture without shift leaves the output cells on the pins
  u_wsp.scan(1'b0, 0, '0, captured, 1'b1, 1'b0);
  wait_clk(2);
  foreach (inputs[mem]) inputs[mem] = kz_ref_wbr_capture(MEM_CFG[mem], requests[mem]);
  extest_check_pins("capture only", inputs, outputs);

  // Back to function: no write reached a memory and the pins are transparent
  extest_drop_requests();
  extest_leave(KZ_WIR_BYPASS);
  wait_clk(4);
  expect_no_access = '0;
  kz_func_state.owned_known = 1'b1;
  check(lock === '0, $sformatf("after extest: lock_o 0x%04h", lock));
  foreach (mem_writes[mem])
    check(mem_writes[mem] == 0 && mem_reads[mem] == 0, $sformatf(
          "after extest: mem %0d saw %0d writes and %0d reads", mem, mem_writes[mem], mem_reads[mem]
          ));
  u_sys.start_random('1);
  wait_clk(1000);
  u_sys.stop_random();
endtask

// -----------------------------------------------------------------------------
// Ring test
// -----------------------------------------------------------------------------
// A read of a register file goes through its first read port, because its
// port 0 only writes. raw stays in the cells of port 0.
function automatic bit extest_port_read(input int unsigned mem, input kz_mem_req_t request);
  return request.ce && !request.we && !kz_port_reads(MEM_CFG[mem], 0);
endfunction

function automatic kz_mem_req_t extest_port0_request(input int unsigned mem,
                                                     input kz_mem_req_t request);
  if (extest_port_read(mem, request)) request.ce = 1'b0;
  return request;
endfunction

function automatic kz_mem_port_req_t extest_read_request(input kz_mem_req_t request);
  kz_mem_port_req_t read;
  read           = '0;
  read.ce        = 1'b1;
  read.addr      = request.addr;
  read.spare_row = request.spare_row;
  return read;
endfunction

// The read of a ring access in the output cells of the port that made it
function automatic void extest_check_read(input string label, input kz_scan_t captured,
                                          input int unsigned mem, input kz_mem_req_t request,
                                          input kz_ref_word_t expected);
  kz_mem_port_req_t seen;
  kz_ref_word_t     rdata;
  if (!extest_port_read(mem, request)) begin
    extest_check_segment(label, captured, mem, request, expected, 1'b1);
    return;
  end
  extest_check_segment(label, captured, mem, extest_port0_request(mem, request), '0, 1'b1);
  kz_ref_wbr_get_port(captured, kz_ref_wbr_offset(MEM_CFG, mem), MEM_CFG[mem], mp_read_port(mem),
                      seen, rdata);
  check(seen === extest_read_request(request) && rdata === expected, $sformatf(
        "%s: mem %0d port %0d cells ce=%b addr=0x%0h read 0x%0h, expected addr 0x%0h read 0x%0h",
        label,
        mem,
        mp_read_port(
            mem
        ),
        seen.ce,
        seen.addr,
        rdata,
        request.addr,
        expected
        ));
endfunction

// One request per memory in the input cells, applied by an update
task automatic extest_ring_access(input string label, input kz_mem_req_t requests[KZ_NUM_MEMS],
                                  output kz_scan_t captured);
  /* verilator no_inline_task */
  kz_scan_t    shifted;
  int unsigned writes[KZ_NUM_MEMS];
  int unsigned reads[KZ_NUM_MEMS];
  shifted = '0;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    kz_ref_wbr_put(shifted, kz_ref_wbr_offset(MEM_CFG, mem), MEM_CFG[mem], extest_port0_request(
                   mem, requests[mem]), '0);
    if (extest_port_read(mem, requests[mem])) begin
      kz_ref_wbr_put_port(shifted, kz_ref_wbr_offset(MEM_CFG, mem), MEM_CFG[mem], mp_read_port(mem),
                          extest_read_request(requests[mem]), '0);
    end
    writes[mem] = mem_writes[mem];
    reads[mem]  = mem_reads[mem];
  end

  // Shifting never reaches a memory
  expect_no_access = '1;
  extest_scan(shifted, captured, 1'b0, 1'b0);
  wait_clk(4);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (requests[mem].ce) expect_no_access[mem] = 1'b0;
  end
  extest_update();
  u_wsp.idle(ExtestAccessWait);
  expect_no_access = '1;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    int unsigned want_writes;
    int unsigned want_reads;
    want_writes = (requests[mem].ce && requests[mem].we) ? 1 : 0;
    want_reads  = (requests[mem].ce && !requests[mem].we) ? 1 : 0;
    check(mem_writes[mem] - writes[mem] == want_writes && mem_reads[mem] - reads[mem] == want_reads,
          $sformatf(
          "%s: mem %0d saw %0d writes and %0d reads, expected %0d and %0d",
          label,
          mem,
          mem_writes[mem] - writes[mem],
          mem_reads[mem] - reads[mem],
          want_writes,
          want_reads
          ));
  end

  // The capture loads the read data into the output cells
  extest_scan(shifted, captured, 1'b1, 1'b0);
endtask

task automatic extest_intest_ring();
  /* verilator no_inline_task */
  kz_mem_req_t  requests[KZ_NUM_MEMS];
  kz_mem_req_t  reads[KZ_NUM_MEMS];
  kz_ref_word_t expected[KZ_NUM_MEMS];
  kz_ref_word_t known;
  kz_scan_t     captured;
  kz_scan_t     shifted;
  kz_scan_t     unused;
  int unsigned  writes_before[KZ_NUM_MEMS];
  bit           writer[KZ_NUM_MEMS];

  extest_enter(KZ_WIR_INTEST_RING);
  check(lock === '1, $sformatf("ring: lock_o 0x%04h", lock));

  for (int unsigned round = 0; round < ExtestRingRounds; round++) begin
    string label = $sformatf("ring round %0d", round);

    // Writes to about half of the memories, raw or through the repair
    foreach (requests[mem]) begin
      kz_ref_word_t test_bits;
      test_bits         = kz_ref_low_bits(kz_ref_test_width(MEM_CFG[mem], 1'b1));
      writer[mem]       = 1'($urandom());
      requests[mem]     = '0;
      requests[mem].ce  = writer[mem];
      requests[mem].we  = 1'b1;
      requests[mem].raw = (round % 2) == 0;
      requests[mem].addr = KZ_ADDR_W'($urandom_range((1 << MEM_CFG[mem].depth_log2) - 1));
      requests[mem].wdata = kz_ref_word_t'({$urandom(), $urandom(), $urandom()}) & test_bits;
      requests[mem].wmask = (round < 2) ? test_bits :
          kz_ref_word_t'({$urandom(), $urandom(), $urandom()}) & test_bits;
      if (!requests[mem].raw) begin
        requests[mem].wdata &= kz_ref_low_bits(MEM_CFG[mem].width);
        requests[mem].wmask &= kz_ref_low_bits(MEM_CFG[mem].width);
      end
      if (writer[mem]) begin
        void'(march_model.memories[mem].access(
            1'b1,
            1'b0,
            requests[mem].raw,
            int'(requests[mem].addr),
            requests[mem].wdata,
            requests[mem].wmask,
            march_model.now,
            known
        ));
      end
    end
    extest_ring_access({label, " write"}, requests, captured);

    // Reads of the written words, or of a power-up word elsewhere
    foreach (reads[mem]) begin
      reads[mem]    = requests[mem];
      reads[mem].ce = 1'b1;
      reads[mem].we = 1'b0;
      reads[mem].wdata = '0;
      reads[mem].wmask = '0;
      if (!writer[mem]) begin
        reads[mem].addr = KZ_ADDR_W'($urandom_range((1 << MEM_CFG[mem].depth_log2) - 1));
      end
      expected[mem] = march_model.memories[mem].access(
          1'b0, 1'b0, reads[mem].raw, int'(reads[mem].addr), '0, '0, march_model.now, known);
      if (known != '1) error($sformatf("%s: model holds unknown bits of mem %0d", label, mem));
    end
    extest_ring_access({label, " read"}, reads, captured);
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      extest_check_read({label, " read"}, captured, mem, reads[mem], expected[mem]);
    end
  end

  // A shift with CE and WE set in every segment and no update writes nothing
  foreach (requests[mem]) begin
    requests[mem]    = '0;
    requests[mem].ce = 1'b1;
    requests[mem].we = 1'b1;
    writes_before[mem] = mem_writes[mem];
  end
  shifted = '1;
  expect_no_access = '1;
  for (int i = 0; i < 3; i++) begin
    extest_scan(shifted, unused, 1'b0, 1'b0);
    extest_scan(~shifted, unused, 1'b1, 1'b0);
  end
  wait_clk(8);
  foreach (writes_before[mem])
    check(mem_writes[mem] == writes_before[mem], $sformatf(
          "ShiftWR: mem %0d written while shifting", mem));

  // Leaving the mode is no update of the chain, so it makes no access
  extest_leave(KZ_WIR_BYPASS);
  wait_clk(4);
  expect_no_access = '0;
  kz_func_state.owned_known = 1'b1;
  check(lock === '0, $sformatf("after ring: lock_o 0x%04h", lock));
  foreach (writes_before[mem])
    check(mem_writes[mem] == writes_before[mem], $sformatf("leaving ring: mem %0d written", mem));

  // The contents written through the ring are read back by the system
  foreach (reads[mem]) begin
    logic [KZ_DATA_W-1:0] data;
    logic [KZ_DATA_W-1:0] want;
    want = KZ_DATA_W'(march_model.memories[mem].access(1'b0, 1'b0, 1'b0, int'(reads[mem].addr), '0,
                                                       '0, march_model.now, known));
    mp_sys_readback(mem, reads[mem].addr, data);
    check(data === want, $sformatf(
          "after ring: mem %0d word 0x%0h reads 0x%0h, expected 0x%0h",
          mem,
          reads[mem].addr,
          data,
          want
          ));
  end
endtask

// -----------------------------------------------------------------------------
// WRSTN with WRCK stopped
// -----------------------------------------------------------------------------
// The cells run on WRCK when the tester parks WRCK and asserts WRSTN. The mux
// must return to clk_i without WRCK, so that an APB run passes.
task automatic extest_wrstn_stopped();
  /* verilator no_inline_task */
  kz_setup_t setup;
  apb_word_t word;

  setup = march_setup(16'h0104, apb_const("ALG_MARCH_CMINUS"), 4'b0011, 1'b0);

  // Parked in WS_EXTEST on WRCK
  extest_enter(KZ_WIR_EXTEST);
  apb_read_status("parked", word);
  check(apb_flag("STATUS_WBR_ON_WRCK", word), $sformatf("parked: STATUS 0x%08h", word));
  wrck_hold = 1'b1;
  wait_clk(20);
  u_wsp.drive_wrstn(1'b0);
  wait_clk(ExtestMuxCycles);
  apb_read_status("wrstn", word);
  check(!apb_flag("STATUS_WBR_ON_WRCK", word), $sformatf(
        "wrstn: cells still on WRCK %0d cycles after WRSTN, STATUS 0x%08h", ExtestMuxCycles, word));
  kz_ref_external_test = 1'b0;
  kz_func_state.owned_known   = 1'b1;
  wait_clk(2);
  check(lock === '0, $sformatf("wrstn: lock_o 0x%04h with the WIR reset", lock));

  // An APB run passes with WRCK still stopped
  apb_run("run after wrstn", setup);
  check(apb_flag("STATUS_GO", apb_status), "run after wrstn: a fault-free run failed");
  apb_release("run after wrstn release");

  // WRCK back and WRSTN released
  wrck_hold = 1'b0;
  u_wsp.drive_wrstn(1'b1);
  u_wsp.forget_wir();
  u_wsp.idle(4);

  // WRCK parked before the mux has left WRCK: starts are refused until WRSTN,
  // while the memories are functional at once
  extest_enter(KZ_WIR_EXTEST);
  u_wsp.wir1(KZ_WIR_SETUP);
  wrck_hold = 1'b1;
  wait_clk(40);
  kz_ref_external_test = 1'b0;
  kz_func_state.owned_known   = 1'b1;
  apb_read_status("parked early", word);
  check(apb_flag("STATUS_WBR_ON_WRCK", word), $sformatf(
        "parked early: the mux left WRCK without WRCK, STATUS 0x%08h", word));
  check(lock === '0, $sformatf("parked early: lock_o 0x%04h after leaving WS_EXTEST", lock));
  apb_write_setup("refused start", apb_run_setup(setup));
  apb_store("refused start", apb_reg("CTRL"), apb_ctrl(setup.mem_mask, setup.alg, "START"), 1'b1);
  wait_clk(8);
  apb_load("refused start", apb_reg("ERRORS"), word);
  check(word == apb_err("START_NOT_READY"), $sformatf("refused start: ERRORS 0x%08h", word));
  check(lock === '0, $sformatf("refused start: lock_o 0x%04h", lock));
  apb_clear("refused start clear");
  u_wsp.drive_wrstn(1'b0);
  wait_clk(ExtestMuxCycles);
  apb_read_status("late wrstn", word);
  check(!apb_flag("STATUS_WBR_ON_WRCK", word), $sformatf("late wrstn: STATUS 0x%08h", word));
  apb_run("run after late wrstn", setup);
  apb_release("run after late wrstn release");
  wrck_hold = 1'b0;
  u_wsp.drive_wrstn(1'b1);
  u_wsp.forget_wir();
  u_wsp.idle(4);
endtask

// -----------------------------------------------------------------------------
// WS_EXTEST loaded during a run
// -----------------------------------------------------------------------------
task automatic extest_mid_run();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_sys_req_t     requests[KZ_NUM_MEMS];
  kz_mem_req_t     inputs[KZ_NUM_MEMS];
  kz_ref_word_t    outputs[KZ_NUM_MEMS];
  kz_scan_t        shifted;
  kz_scan_t        captured;
  apb_word_t       word;
  kz_status_t      status;
  string           messages[$];

  setup = march_setup(16'h0006, 1, 4'b1111);
  march_model.run(setup);
  kz_op_check.arm(march_model, 1'b1);
  march_start(setup);
  u_wsp.idle(100);
  apb_read_status("mid run", word);
  check(apb_flag("STATUS_BUSY", word), "mid run: the run ended too early");

  // The run is aborted and the cells follow once it has ended
  expect_no_access = ~setup.mem_mask;
  extest_enter(KZ_WIR_EXTEST, ExtestBusySwitch);
  extest_hold_requests(requests);
  apb_readout("mid run");
  check(!apb_flag("STATUS_BUSY", apb_status) && apb_flag("STATUS_ABORTED", apb_status) && !apb_flag(
        "STATUS_GO", apb_status), $sformatf("mid run: STATUS 0x%08h", apb_status));
  check(apb_seen_errors == KZ_ERR_W'(1) << KZ_ERR_SERIAL_ABORT, $sformatf(
        "mid run: ERRORS 0x%04h", apb_seen_errors));
  check(apb_seen_owned == setup.mem_mask && !apb_seen_owner_apb, $sformatf(
        "mid run: OWNED 0x%04h apb=%b", apb_seen_owned, apb_seen_owner_apb));
  check(apb_flag("STATUS_WBR_ON_WRCK", apb_status), $sformatf(
        "mid run: cells not on WRCK, STATUS 0x%08h", apb_status));
  kz_op_check.disarm(messages);
  foreach (messages[i]) error($sformatf("mid run: %s", messages[i]));
  expect_no_access = '1;

  // Then every memory, owned or not, is in external test
  shifted = extest_random_cells(inputs, outputs);
  extest_scan(shifted, captured);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    extest_check_segment("mid run capture", captured, mem, kz_ref_wbr_capture(
                         MEM_CFG[mem], requests[mem]), '0, !setup.mem_mask[mem]);
  end
  wait_clk(2);
  extest_check_pins("mid run shift", inputs, outputs);

  // Leaving locks the owned memories again and frees the others
  extest_drop_requests();
  extest_leave(KZ_WIR_SETUP);
  wait_clk(4);
  expect_no_access          = '0;
  march_owned               = setup.mem_mask;
  kz_func_state.run_mask    = '0;
  kz_func_state.owned       = setup.mem_mask;
  kz_func_state.owned_known = 1'b1;
  check(lock === setup.mem_mask, $sformatf("after mid run: lock_o 0x%04h", lock));

  // A run after the mux is back passes
  march_model.errors[KZ_ERR_SERIAL_ABORT] = 1'b1;
  march_run("after extest", march_setup(16'h0106, 2), status);
  march_release();
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_extest_test(input string name, output bit known);
  /* verilator no_inline_task */
  known = 1'b1;
  if (name.substr(0, 6) == "extest_") extest_begin();
  case (name)
    "extest_capture_shift": extest_capture_shift();
    "extest_intest_ring":   extest_intest_ring();
    "extest_wrstn_stopped": extest_wrstn_stopped();
    "extest_mid_run":       extest_mid_run();
    default:                known = 1'b0;
  endcase
endtask
