// =============================================================================
// wsp_tests.svh : wrapper serial port tests
// =============================================================================

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int unsigned WspMarker    = 64;   // random bits pushed behind a register
localparam int unsigned WspPeekBits  = 16;
localparam int unsigned WspPollLimit = 2000;
localparam int unsigned WspSettle    = 4;    // WRCK cycles after a WRSTN release
localparam int unsigned WspResetEdges = 2;   // rising WRCK edges that end a reset
localparam int unsigned WspWbrSettle = 8;    // WRCK cycles until the WBR runs on WRCK

// MATS+ on memory 0: three writes and two reads per address, background
// and port pass
localparam int unsigned WspRunMem    = 0;
localparam int unsigned WspMatsOps   = 5;
localparam int unsigned WspMatsW     = 3;
localparam int unsigned WspMatsR     = 2;
localparam int unsigned WspRunSlack  = 40;
localparam int unsigned WspSnapshotBits = 105;  // status up to the snapshot counter
// verilog_format: on

function automatic kz_setup_t wsp_run_setup(input logic [3:0] bg_set);
  kz_setup_t setup;
  setup              = '0;
  setup.mem_mask     = KZ_NUM_MEMS'(1) << WspRunMem;
  setup.alg          = KZ_ALG_W'(2);
  setup.bg_set       = bg_set;
  setup.order        = KZ_ORDER_FAST_COLUMN;
  setup.record_en    = 1'b1;
  setup.stop_mode    = KZ_STOP_NONE;
  return setup;
endfunction

// Boundary register segment of one memory: 4 + D + 3T cells of port 0,
// then for every further port 2 + D + 3T if it reads and writes, 2 + D + 2T
// if it only writes and 1 + D + T if it only reads, each with one more cell
// when the memory has spare rows
function automatic int unsigned wsp_segment_length(input int unsigned mem);
  int unsigned depth_bits;
  int unsigned test_w;
  int unsigned length;
  depth_bits = MEM_CFG[mem].depth_log2;
  test_w     = MEM_CFG[mem].width + MEM_CFG[mem].spare_cols;
  length     = 4 + depth_bits + 3 * test_w;
  for (int unsigned port = 1; port < kz_port_count(MEM_CFG[mem]); port++) begin
    if (port < MEM_CFG[mem].rw_ports) length += 2 + depth_bits + 3 * test_w;
    else if (port < MEM_CFG[mem].w_ports) length += 2 + depth_bits + 2 * test_w;
    else length += 1 + depth_bits + test_w;
    if (MEM_CFG[mem].spare_rows != 0) length++;
  end
  return length;
endfunction

function automatic int unsigned wsp_wbr_length();
  int unsigned length;
  length = 0;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) length += wsp_segment_length(mem);
  return length;
endfunction

function automatic kz_scan_t wsp_random_bits();
  kz_scan_t bits;
  for (int i = 0; i < KZ_TB_SCAN_MAX; i += 32) bits[i+:32] = $urandom();
  return bits;
endfunction

// Offset at which the shifted-in bits reappear at WSO, or -1
function automatic int wsp_find_length(input kz_scan_t data_in, input kz_scan_t data_out,
                                       input int unsigned total);
  for (int offset = 0; offset + WspMarker / 2 <= int'(total); offset++) begin
    bit match = 1'b1;
    for (int k = 0; offset + k < int'(total); k++) begin
      if (data_out[offset+k] !== data_in[k]) begin
        match = 1'b0;
        break;
      end
    end
    if (match) return offset;
  end
  return -1;
endfunction

// Capture and shift without update, then check length and capture value
task automatic wsp_probe(input bit select_wir, input string label, input int unsigned length,
                         input kz_scan_t expected, input kz_scan_t care);
  /* verilator no_inline_task */
  kz_scan_t data_in;
  kz_scan_t data_out;
  kz_scan_t window;
  int       seen;
  data_in = wsp_random_bits();
  u_wsp.scan(select_wir, length + WspMarker, data_in, data_out, 1'b1, 1'b0);
  seen = wsp_find_length(data_in, data_out, length + WspMarker);
  check(seen == int'(length), $sformatf("%s: length %0d, expected %0d", label, seen, length));
  window = data_out & ((kz_scan_t'(1) << length) - kz_scan_t'(1));
  check(!$isunknown(window), $sformatf("%s: unknown bits in the capture", label));
  check(((window ^ expected) & care) == '0, $sformatf(
        "%s: capture 0x%0h, expected 0x%0h under mask 0x%0h", label, window, expected & care, care
        ));
endtask

function automatic kz_scan_t wsp_ones(input int unsigned length);
  return (kz_scan_t'(1) << length) - kz_scan_t'(1);
endfunction

// Fields of an idle status that are fixed in this release
function automatic kz_status_t wsp_release_care();
  kz_status_t care;
  care                 = '0;
  care.busy            = '1;
  care.repairable      = '1;
  care.wbr_on_wrck     = '1;
  care.repairable_mask = '1;
  care.solution_valid  = '1;
  care.session         = '1;
  care.reserved        = '1;
  return care;
endfunction

// Polls busy, then reads a snapshot that is surely younger than the end
task automatic wsp_wait_idle(output kz_status_t status);
  /* verilator no_inline_task */
  int unsigned polls;
  polls = 0;
  do begin
    u_wsp.peek_status(WspPeekBits, status);
    polls++;
  end while (status.busy && polls < WspPollLimit);
  check(!status.busy, "run still busy after the poll limit");
  u_wsp.idle(KZ_TB_STATUS_AGE);
  u_wsp.read_status(status);
endtask

// Checks a finished fault-free MATS+ run on the run memory, one session per
// port pass, with the gap of 5 idle cycles between sessions
task automatic wsp_check_clean_run(input kz_status_t status, input int unsigned passes,
                                   input int unsigned writes_before,
                                   input int unsigned reads_before);
  /* verilator no_inline_task */
  int unsigned depth;
  int unsigned ops;
  int unsigned sessions;
  int unsigned gaps;
  sessions = mp_passes(WspRunMem);
  passes   = passes * sessions;
  gaps     = 5 * (sessions - 1);
  depth    = 1 << MEM_CFG[WspRunMem].depth_log2;
  ops      = WspMatsOps * depth * passes;
  check(!status.busy && status.done && status.go, $sformatf("run end: %s", kz_status_str(status)));
  check(!status.aborted && !status.stopped && status.fail_mask == '0 && status.errors == '0,
        $sformatf("run flags: %s", kz_status_str(status)));
  check(status.fail_count[WspRunMem] == '0, "fail count of the run memory");
  check(status.record_count == '0, "records after a clean run");
  check(status.owned[WspRunMem], "run memory not owned after the run");
  check(int'(status.session_count) == sessions, $sformatf(
        "session count %0d, expected %0d", status.session_count, sessions));
  check(status.run_cycles >= ops + gaps && status.run_cycles <= ops + gaps + WspRunSlack, $sformatf(
        "run_cycles %0d outside %0d..%0d", status.run_cycles, ops + gaps, ops + gaps + WspRunSlack
        ));
  check(mem_writes[WspRunMem] - writes_before == WspMatsW * depth * passes, $sformatf(
        "memory writes %0d, expected %0d",
        mem_writes[WspRunMem] - writes_before,
        WspMatsW * depth * passes
        ));
  check(mem_reads[WspRunMem] - reads_before == WspMatsR * depth * passes, $sformatf(
        "memory reads %0d, expected %0d",
        mem_reads[WspRunMem] - reads_before,
        WspMatsR * depth * passes
        ));
endtask

function automatic int unsigned wsp_passes(input logic [3:0] bg_set);
  return (bg_set == '0) ? 1 : $countones(bg_set);
endfunction

// -----------------------------------------------------------------------------
// WIR capture and length
// -----------------------------------------------------------------------------
task automatic wsp_wir_capture();
  /* verilator no_inline_task */
  wsp_probe(1'b1, "WIR", KZ_WIR_W, kz_scan_t'(KZ_WIR_CAPTURE), wsp_ones(KZ_WIR_W));

  // The probe must not have changed the instruction
  wsp_probe(1'b0, "WBY after WIR probe", 1, '0, '1);
endtask

// -----------------------------------------------------------------------------
// Data register lengths and capture values of every code
// -----------------------------------------------------------------------------
task automatic wsp_dr_lengths();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t care;
  kz_status_t expected;
  kz_wir_e    code;

  setup = kz_setup_t'({$urandom(), $urandom(), $urandom()});
  u_wsp.write_setup(setup);

  care           = wsp_release_care();
  care.ready     = 1'b1;
  expected       = '0;
  expected.ready = 1'b1;

  for (int unsigned value = 0; value < (1 << KZ_WIR_W); value++) begin
    string label;
    code  = kz_wir_e'(value);
    label = $sformatf("code 0x%0h", value);
    if (code inside {KZ_WIR_EXTEST, KZ_WIR_INTEST_RING}) kz_ref_pkg::kz_func_state.serial = 1'b1;
    u_wsp.wir1(code);
    if (!(code inside {KZ_WIR_EXTEST, KZ_WIR_INTEST_RING}) && kz_ref_pkg::kz_func_state.serial) begin
      u_wsp.idle(WspSettle);
      kz_ref_pkg::kz_func_state.serial = 1'b0;
    end
    case (code)
      KZ_WIR_EXTEST, KZ_WIR_INTEST_RING: begin
        u_wsp.idle(WspWbrSettle);
        wsp_probe(1'b0, label, wsp_wbr_length(), '0, '0);
      end
      KZ_WIR_REPAIR, KZ_WIR_FUSE_READ: wsp_probe(1'b0, label, KZ_VIEW_W, '0, '0);
      KZ_WIR_SETUP: wsp_probe(1'b0, label, KZ_SETUP_W, kz_scan_t'(setup), '1);
      KZ_WIR_RUN: wsp_probe(1'b0, label, KZ_RUN_DR_W, '0, '1);
      KZ_WIR_STATUS: wsp_probe(1'b0, label, KZ_STATUS_W, kz_scan_t'(expected), kz_scan_t'(care));
      KZ_WIR_DIAG: wsp_probe(1'b0, label, KZ_DIAG_DR_W, '0, '1);
      KZ_WIR_UCODE: wsp_probe(1'b0, label, KZ_UCODE_DR_W, '0, '1);
      // Memory 0 is selected and is no ROM
      KZ_WIR_ROM_SIG: wsp_probe(1'b0, label, KZ_ROM_SIG_DR_W, '0, '1);
      default: wsp_probe(1'b0, label, 1, '0, '1);
    endcase
  end

  // Probes never update, so the setup is unchanged
  u_wsp.wir1(KZ_WIR_SETUP);
  wsp_probe(1'b0, "setup after probes", KZ_SETUP_W, kz_scan_t'(setup), '1);
  u_wsp.wir1(KZ_WIR_BYPASS);
endtask

// -----------------------------------------------------------------------------
// KZ_SETUP read-back
// -----------------------------------------------------------------------------
task automatic wsp_setup_readback();
  /* verilator no_inline_task */
  kz_setup_t written;
  kz_setup_t seen;
  kz_setup_t again;
  kz_status_t status;

  for (int round = 0; round < 8; round++) begin
    case (round)
      0:       written = '0;
      1:       written = '1;
      default: written = kz_setup_t'({$urandom(), $urandom(), $urandom()});
    endcase
    u_wsp.write_setup(written);
    u_wsp.read_setup(seen);
    u_wsp.read_setup(again);
    check(seen == written, $sformatf("setup read 0x%0h, wrote 0x%0h", seen, written));
    check(again == written, "second capture of the setup differs");
  end

  // Setup updates alone start nothing
  u_wsp.idle(KZ_TB_STATUS_AGE);
  u_wsp.read_status(status);
  check(!status.busy && !status.done && status.owned == '0, $sformatf(
        "setup alone changed the run state: %s", kz_status_str(status)));
endtask

// -----------------------------------------------------------------------------
// Status while a march runs and after it ends
// -----------------------------------------------------------------------------
task automatic wsp_status_run();
  /* verilator no_inline_task */
  kz_setup_t   setup;
  kz_status_t  during;
  kz_status_t  after;
  kz_status_t  first;
  kz_status_t  second;
  kz_status_t  released;
  int unsigned writes_before;
  int unsigned reads_before;
  int unsigned depth;

  setup         = wsp_run_setup(KZ_BG_SOLID);
  depth         = 1 << MEM_CFG[WspRunMem].depth_log2;
  writes_before = mem_writes[WspRunMem];
  reads_before  = mem_reads[WspRunMem];
  expect_no_access = ~(KZ_NUM_MEMS'(1) << WspRunMem);

  u_wsp.write_setup(setup);
  u_wsp.run_cmd(KZ_CMD_RUN);

  // Full status shifted out while the march runs
  u_wsp.wir1(KZ_WIR_STATUS);
  u_wsp.idle(KZ_TB_STATUS_AGE);
  u_wsp.read_status(during);
  check(during.busy && !during.done, $sformatf("status during the run: %s", kz_status_str(during)));
  check(during.ready && during.owned[WspRunMem], "run memory not owned during the run");
  check(lock[WspRunMem] === 1'b1, "lock_o low on the memory under test");

  wsp_wait_idle(after);
  wsp_check_clean_run(after, 1, writes_before, reads_before);

  // The counter has 8 bits and a full status read takes about as long as 256
  // refreshes, so the captures above can show the same value. Two short
  // captures follow each other within 256 WRCK cycles, in which the counter
  // moves at least once and cannot come round.
  u_wsp.peek_status(WspSnapshotBits, first);
  u_wsp.peek_status(WspSnapshotBits, second);
  $display("%t snapshot %0d during the run, %0d after it, then %0d and %0d", $realtime,
           during.snapshot, after.snapshot, first.snapshot, second.snapshot);
  check(second.snapshot != first.snapshot, $sformatf(
        "snapshot counter did not move over a shift of %0d bits (%0d)",
        WspSnapshotBits,
        first.snapshot
        ));

  // Solid W0 is the last write
  for (int unsigned addr = 0; addr < depth; addr++) begin
    logic [KZ_TDATA_W-1:0] word;
    word = mem_peek(WspRunMem, addr);
    if (word != '0) begin
      error($sformatf("memory word 0x%0h holds 0x%0h after MATS+", addr, word));
      break;
    end
  end

  // A WS_BYPASS update releases the memory
  u_wsp.wir1(KZ_WIR_BYPASS);
  u_wsp.idle(KZ_TB_STATUS_AGE);
  u_wsp.read_status(released);
  check(released.owned == '0, $sformatf("owned after release: %s", kz_status_str(released)));
  check(lock[WspRunMem] === 1'b0, "lock_o still high after release");
  check(released.done && released.go, "release cleared the run result");
endtask

// -----------------------------------------------------------------------------
// WRSTN alone in the middle of a shift
// -----------------------------------------------------------------------------
task automatic wsp_wrstn_mid_shift();
  /* verilator no_inline_task */
  kz_setup_t   setup;
  kz_status_t  status;
  kz_scan_t    data_out;
  int unsigned writes_before;
  int unsigned reads_before;
  logic [3:0]  bg_set;

  bg_set        = 4'b1111;
  setup         = wsp_run_setup(bg_set);
  writes_before = mem_writes[WspRunMem];
  reads_before  = mem_reads[WspRunMem];
  expect_no_access = ~(KZ_NUM_MEMS'(1) << WspRunMem);

  u_wsp.write_setup(setup);
  u_wsp.run_cmd(KZ_CMD_RUN);

  // Reset arrives after 20 bits of a new setup
  u_wsp.wir1(KZ_WIR_SETUP);
  fork
    u_wsp.scan(1'b0, KZ_SETUP_W, wsp_random_bits(), data_out);
    begin
      automatic int unsigned start = u_wsp.shift_count;
      wait (u_wsp.shift_count == start + 20);
      #(WrckPeriod / 4);
      u_wsp.pulse_wrstn(2);
    end
  join
  check(u_wsp.scan_interrupted, "the setup scan was not cut by the reset");

  // WIR back at WS_BYPASS. The first cycle after release is left to
  // wsp_first_access, so that one fault does not fail two tests.
  u_wsp.idle(WspSettle);
  wsp_probe(1'b0, "WBY after WRSTN", 1, '0, '1);

  // The run goes on
  u_wsp.wir1(KZ_WIR_STATUS);
  u_wsp.peek_status(WspPeekBits, status);
  check(status.busy, $sformatf("run not busy after WRSTN: %s", kz_status_str(status)));

  // Setup update stage cleared
  u_wsp.wir1(KZ_WIR_SETUP);
  wsp_probe(1'b0, "setup after WRSTN", KZ_SETUP_W, '0, '1);

  wsp_wait_idle(status);
  wsp_check_clean_run(status, wsp_passes(bg_set), writes_before, reads_before);

  u_wsp.wir1(KZ_WIR_BYPASS);
endtask

// -----------------------------------------------------------------------------
// rst_ni alone in the middle of a shift
// -----------------------------------------------------------------------------
task automatic wsp_rstn_mid_shift();
  /* verilator no_inline_task */
  kz_setup_t       first;
  kz_setup_t       second;
  kz_setup_t       seen;
  kz_status_t      status;
  kz_scan_t        data_out;
  longint unsigned released;
  longint unsigned ready_edge;

  first  = wsp_run_setup(4'b1111);
  second = kz_setup_t'({$urandom(), $urandom(), $urandom()});
  expect_no_access = ~(KZ_NUM_MEMS'(1) << WspRunMem);
  u_wsp.write_setup(first);
  u_wsp.run_cmd(KZ_CMD_RUN);

  // Reset the clk_i domain after 20 bits of the second setup. The serial
  // port goes on during the repair load.
  u_wsp.wir1(KZ_WIR_SETUP);
  fork
    begin
      u_wsp.scan(1'b0, KZ_SETUP_W, kz_scan_t'(second), data_out);
      check(!u_wsp.scan_interrupted, "scan cut by rst_ni");
      check(data_out[KZ_SETUP_W-1:0] == first, "capture before rst_ni lost the first setup");

      // WIR and setup kept, so no WIR load here
      wsp_probe(1'b0, "setup after rst_ni", KZ_SETUP_W, kz_scan_t'(second), '1);
      u_wsp.read_setup(seen);
      check(seen == second, $sformatf("setup 0x%0h after rst_ni, expected 0x%0h", seen, second));
    end
    begin
      automatic int unsigned start = u_wsp.shift_count;
      wait (u_wsp.shift_count == start + 20);
      #(WrckPeriod / 3);
      expect_no_access = '1;
      reset_core();
      released = clk_cycles;
      wait_repair_load("rst_ni mid-shift", released, ready_edge);
    end
  join

  // The run stopped and the clk_i side is cleared
  u_wsp.wir1(KZ_WIR_STATUS);
  u_wsp.idle(KZ_TB_STATUS_AGE);
  u_wsp.read_status(status);
  check(!status.busy && status.ready && status.fuse.ready && status.owned == '0, $sformatf(
        "status after rst_ni: %s", kz_status_str(status)));
  check(status.fail_mask == '0 && status.record_count == '0 && status.errors == '0,
        "clk_i state not cleared by rst_ni");
  check(lock == '0, $sformatf("memories locked after rst_ni: 0x%0h", lock));

  u_wsp.wir1(KZ_WIR_BYPASS);
  wait_clk(64);
  expect_no_access = '0;
endtask

// -----------------------------------------------------------------------------
// First access after each reset
// -----------------------------------------------------------------------------
task automatic wsp_first_access();
  /* verilator no_inline_task */
  kz_scan_t                captured;
  logic [KZ_WIR_W-1:0]     codes[];
  kz_setup_t               setup;
  kz_setup_t               seen;
  logic [KZ_DATA_W-1:0]    data;
  logic [KZ_DATA_W-1:0]    written;
  int unsigned             writes_before;
  int unsigned             address;
  longint unsigned         released;
  longint unsigned         ready_edge;

  // WRSTN, then a WIR capture on the third rising edge, the first one after
  // the reset has ended
  codes = new[1];
  codes[0] = KZ_WIR_SETUP;
  u_wsp.pulse_wrstn(3);
  u_wsp.idle(WspResetEdges);
  u_wsp.wir_raw(codes, captured);
  check(captured[KZ_WIR_W-1:0] === KZ_WIR_CAPTURE, $sformatf(
        "WIR captured %b in the first cycle after the WRSTN reset", captured[KZ_WIR_W-1:0]));
  wsp_probe(1'b0, "setup after first WIR load", KZ_SETUP_W, '0, '1);

  // On a miss, report how many idle cycles the wrapper needed
  if (captured[KZ_WIR_W-1:0] !== KZ_WIR_CAPTURE) begin
    for (int unsigned settle = WspResetEdges + 1; settle <= 2 * WspSettle; settle++) begin
      u_wsp.pulse_wrstn(3);
      u_wsp.idle(settle);
      u_wsp.wir_raw(codes, captured);
      if (captured[KZ_WIR_W-1:0] === KZ_WIR_CAPTURE) begin
        $display("%t NOTE first WIR capture after WRSTN works after %0d idle WRCK cycles",
                 $realtime, settle);
        break;
      end
    end
  end

  // Reload, so that a lost first load does not hide the rst_ni case
  u_wsp.wir1(KZ_WIR_SETUP);
  setup = kz_setup_t'({$urandom(), $urandom(), $urandom()});
  u_wsp.write_setup(setup);

  // rst_ni with a system write held from the start of the reset
  address          = 5;
  written          = KZ_DATA_W'({$urandom(), $urandom(), $urandom()}) &
                     ((KZ_DATA_W'(1) << MEM_CFG[0].width) - KZ_DATA_W'(1));
  writes_before    = mem_writes[0];
  expect_no_access = '1;
  fork
    reset_core();
    begin
      @(negedge clk_i);
      u_sys.requests[0].ce    = 1'b1;
      u_sys.requests[0].we    = 1'b1;
      u_sys.requests[0].addr  = KZ_ADDR_W'(address);
      u_sys.requests[0].wdata = written;
      u_sys.requests[0].wmask = '1;
      ->u_sys.requests_changed;
    end
  join
  released = clk_cycles;
  fork
    u_wsp.read_setup(seen);
    begin
      wait_repair_load("system write held through rst_ni", released, ready_edge);
      expect_no_access[0] = 1'b0;

      // Held for one more edge, which must carry the write
      @(negedge clk_i);
      @(negedge clk_i);
      u_sys.requests[0] = '0;
      ->u_sys.requests_changed;
    end
  join
  check(seen == setup, "setup capture in the first WRCK cycle after rst_ni");
  check(mem_writes[0] - writes_before == 1, $sformatf(
        "%0d writes reached memory 0, expected exactly 1", mem_writes[0] - writes_before));
  mp_sys_readback(0, address, data);
  check(data == written, $sformatf(
        "first write after rst_ni: read 0x%0h, expected 0x%0h", data, written));
  expect_no_access = '0;
endtask

// -----------------------------------------------------------------------------
// Functional memories stay transparent under serial-port traffic
// -----------------------------------------------------------------------------
task automatic wsp_functional_traffic();
  /* verilator no_inline_task */
  kz_status_t  status;
  kz_setup_t   setup;
  kz_record_t  records[$];
  int unsigned writes_before[KZ_NUM_MEMS];
  int unsigned reads_before[KZ_NUM_MEMS];

  foreach (writes_before[i]) begin
    writes_before[i] = mem_writes[i];
    reads_before[i]  = mem_reads[i];
  end
  u_sys.start_random('1);

  // Every instruction but a run, with updates
  for (int round = 0; round < 3; round++) begin
    setup = kz_setup_t'({$urandom(), $urandom(), $urandom()});
    u_wsp.write_setup(setup);
    u_wsp.read_status(status);
    check(status.owned == '0 && !status.busy, "serial traffic took a memory");
    u_wsp.drain_records(records, 4);
    u_wsp.run_cmd(KZ_CMD_RELEASE);
    u_wsp.run_cmd(KZ_CMD_CLEAR);
    u_wsp.wir1(kz_wir_e'(4'hD));
    u_wsp.idle(3);
    u_wsp.wir1(KZ_WIR_BYPASS);
  end
  check(records.size() == 0, "records without a run");

  u_sys.stop_random();
  check(lock == '0, $sformatf("lock_o 0x%0h without a run", lock));
  for (int i = 0; i < KZ_NUM_MEMS; i++) begin
    check(mem_writes[i] > writes_before[i] && mem_reads[i] > reads_before[i], $sformatf(
          "memory %0d saw no system traffic", i));
    check(u_sys.random_reads[i] > 0, $sformatf("no system read of memory %0d was checked", i));
  end
endtask

// -----------------------------------------------------------------------------
// Ring test access and external test through the whole chain
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int unsigned WspRingMem  = 2;
localparam int unsigned WspRingAddr = 1234;
localparam int unsigned WspRingWait = 4;    // WRCK cycles after an UpdateWR
// verilog_format: on

function automatic int unsigned wsp_segment_offset(input int unsigned mem);
  int unsigned offset;
  offset = 0;
  for (int unsigned m = 0; m < mem; m++) offset += wsp_segment_length(m);
  return offset;
endfunction

// Segment bits of one memory request, bit 0 first
function automatic kz_scan_t wsp_segment(input int unsigned mem, input kz_mem_req_t req);
  kz_scan_t    bits;
  int unsigned depth_bits;
  int unsigned test_w;
  depth_bits = MEM_CFG[mem].depth_log2;
  test_w     = MEM_CFG[mem].width + MEM_CFG[mem].spare_cols;
  bits       = '0;
  bits[0]    = req.ce;
  bits[1]    = req.we;
  for (int unsigned i = 0; i < depth_bits; i++) bits[2+i] = req.addr[i];
  for (int unsigned b = 0; b < test_w; b++) begin
    bits[2+depth_bits+b]        = req.wdata[b];
    bits[2+depth_bits+test_w+b] = req.wmask[b];
  end
  bits[2+depth_bits+2*test_w] = req.spare_row;
  bits[3+depth_bits+2*test_w] = req.raw;
  return bits;
endfunction

task automatic wsp_ring_extest();
  /* verilator no_inline_task */
  kz_mem_req_t           req;
  kz_sys_req_t           sys;
  kz_scan_t              data_in;
  kz_scan_t              data_out;
  kz_scan_t              segment;
  logic [KZ_TDATA_W-1:0] word;
  int unsigned           length;
  int unsigned           offset;
  int unsigned           rdata_at;
  int unsigned           test_w;
  int unsigned           width;
  int unsigned           writes_before;
  int unsigned           reads_before;

  length   = wsp_wbr_length();
  offset   = wsp_segment_offset(WspRingMem);
  width    = MEM_CFG[WspRingMem].width;
  test_w   = width + MEM_CFG[WspRingMem].spare_cols;
  rdata_at = offset + 4 + MEM_CFG[WspRingMem].depth_log2 + 2 * test_w;
  word     = KZ_TDATA_W'({$urandom(), $urandom(), $urandom()}) &
             ((KZ_TDATA_W'(1) << test_w) - KZ_TDATA_W'(1));
  kz_ref_pkg::kz_func_state.serial = 1'b1;

  // Raw write and raw read of one word, one access per update
  u_wsp.wir1(KZ_WIR_INTEST_RING);
  u_wsp.idle(WspWbrSettle);
  check(lock == '1, $sformatf("lock_o 0x%04h in ring test", lock));
  writes_before = mem_writes[WspRingMem];
  reads_before  = mem_reads[WspRingMem];
  req           = '0;
  req.ce        = 1'b1;
  req.we        = 1'b1;
  req.raw       = 1'b1;
  req.addr      = KZ_ADDR_W'(WspRingAddr);
  req.wdata     = word;
  req.wmask     = '1;
  data_in       = wsp_segment(WspRingMem, req) << offset;
  u_wsp.scan(1'b0, length, data_in, data_out);
  u_wsp.idle(WspRingWait);
  req.we    = 1'b0;
  req.wdata = '0;
  data_in   = wsp_segment(WspRingMem, req) << offset;
  u_wsp.scan(1'b0, length, data_in, data_out);
  u_wsp.idle(WspRingWait);
  u_wsp.scan(1'b0, length, data_in, data_out, 1'b1, 1'b0);
  check(mem_writes[WspRingMem] - writes_before == 1 && mem_reads[WspRingMem] - reads_before == 1,
        $sformatf(
        "ring test made %0d writes and %0d reads, expected one of each",
        mem_writes[WspRingMem] - writes_before,
        mem_reads[WspRingMem] - reads_before
        ));
  segment = (data_out >> rdata_at) & ((kz_scan_t'(1) << test_w) - 1);
  check(segment == kz_scan_t'(word), $sformatf("ring read 0x%0h, expected 0x%0h", segment, word));

  // External test: capture the system request, drive the system read data
  u_wsp.wir1(KZ_WIR_EXTEST);
  u_wsp.idle(WspWbrSettle);
  sys       = '0;
  sys.ce    = 1'b1;
  sys.we    = 1'b1;
  sys.addr  = KZ_ADDR_W'($urandom());
  sys.wdata = KZ_DATA_W'({$urandom(), $urandom(), $urandom()});
  sys.wmask = KZ_DATA_W'({$urandom(), $urandom(), $urandom()});
  u_sys.requests[WspRingMem] = sys;
  ->u_sys.requests_changed;
  writes_before = mem_writes[WspRingMem];
  data_in = '0;
  for (int unsigned b = 0; b < test_w; b++) data_in[rdata_at+b] = word[b];
  u_wsp.scan(1'b0, length, data_in, data_out, 1'b1, 1'b0);
  req       = '0;
  req.ce    = sys.ce;
  req.we    = sys.we;
  req.addr  = sys.addr & ((KZ_ADDR_W'(1) << MEM_CFG[WspRingMem].depth_log2) - 1);
  req.wdata = KZ_TDATA_W'(sys.wdata) & ((KZ_TDATA_W'(1) << width) - 1);
  req.wmask = KZ_TDATA_W'(sys.wmask) & ((KZ_TDATA_W'(1) << width) - 1);
  segment   = (data_out >> offset) & ((kz_scan_t'(1) << (rdata_at - offset)) - 1);
  check(segment == wsp_segment(WspRingMem, req), $sformatf(
        "EXTEST capture 0x%0h, expected 0x%0h", segment, wsp_segment(WspRingMem, req)));
  check(sys_rdata[WspRingMem] == KZ_DATA_W'(word & ((KZ_TDATA_W'(1) << width) - 1)), $sformatf(
        "EXTEST sys_rdata 0x%0h, expected 0x%0h", sys_rdata[WspRingMem], word));
  check(mem_req[WspRingMem].ce == 1'b0 && mem_writes[WspRingMem] == writes_before,
        "memory accessed in EXTEST");
  u_sys.requests[WspRingMem] = '0;
  ->u_sys.requests_changed;

  // Back to function
  u_wsp.wir1(KZ_WIR_BYPASS);
  u_wsp.idle(WspWbrSettle);
  kz_ref_pkg::kz_func_state.serial = 1'b0;
  check(lock == '0, $sformatf("lock_o 0x%04h after WS_BYPASS", lock));
endtask

// -----------------------------------------------------------------------------
// WS_EXTEST loaded during a run aborts it, then external test works
// -----------------------------------------------------------------------------
localparam int unsigned WspAbortSettle = 32;  // WRCK cycles until the WBR runs on WRCK

task automatic wsp_extest_mid_run();
  /* verilator no_inline_task */
  kz_setup_t   setup;
  kz_status_t  status;
  kz_sys_req_t sys;
  kz_mem_req_t req;
  kz_scan_t    data_out;
  kz_scan_t    segment;
  int unsigned offset;
  int unsigned width;
  int unsigned writes_before;

  setup            = wsp_run_setup(4'b1111);
  expect_no_access = ~(KZ_NUM_MEMS'(1) << WspRunMem);
  u_wsp.write_setup(setup);
  u_wsp.run_cmd(KZ_CMD_RUN);
  u_wsp.wir1(KZ_WIR_STATUS);
  u_wsp.peek_status(WspPeekBits, status);
  check(status.busy, $sformatf("run not busy: %s", kz_status_str(status)));

  // The load aborts the run, and every memory enters external test
  kz_ref_pkg::kz_func_state.serial = 1'b1;
  u_wsp.wir1(KZ_WIR_EXTEST);
  u_wsp.idle(WspAbortSettle);
  check(lock == '1, $sformatf("lock_o 0x%04h in external test after the abort", lock));

  offset        = wsp_segment_offset(WspRingMem);
  width         = MEM_CFG[WspRingMem].width;
  sys           = '0;
  sys.ce        = 1'b1;
  sys.addr      = KZ_ADDR_W'($urandom());
  sys.wdata     = KZ_DATA_W'({$urandom(), $urandom(), $urandom()});
  sys.wmask     = KZ_DATA_W'({$urandom(), $urandom(), $urandom()});
  writes_before = mem_writes[WspRingMem] + mem_reads[WspRingMem];
  u_sys.requests[WspRingMem] = sys;
  ->u_sys.requests_changed;
  u_wsp.scan(1'b0, wsp_wbr_length(), '0, data_out, 1'b1, 1'b0);
  u_sys.requests[WspRingMem] = '0;
  ->u_sys.requests_changed;
  req       = '0;
  req.ce    = sys.ce;
  req.addr  = sys.addr & ((KZ_ADDR_W'(1) << MEM_CFG[WspRingMem].depth_log2) - 1);
  req.wdata = KZ_TDATA_W'(sys.wdata) & ((KZ_TDATA_W'(1) << width) - 1);
  req.wmask = KZ_TDATA_W'(sys.wmask) & ((KZ_TDATA_W'(1) << width) - 1);
  segment   = (data_out >> offset) & ((kz_scan_t'(1) << (4 + MEM_CFG[WspRingMem].depth_log2 +
              2 * (width + MEM_CFG[WspRingMem].spare_cols))) - 1);
  check(
      segment == wsp_segment(WspRingMem, req), $sformatf(
      "EXTEST capture after the abort 0x%0h, expected 0x%0h", segment, wsp_segment(WspRingMem, req)
      ));
  check(mem_writes[WspRingMem] + mem_reads[WspRingMem] == writes_before,
        "system request reached the memory in EXTEST");

  // The run ended aborted and its memory stays owned
  u_wsp.wir1(KZ_WIR_STATUS);
  u_wsp.idle(WspWbrSettle + KZ_TB_STATUS_AGE);
  kz_ref_pkg::kz_func_state.serial = 1'b0;
  u_wsp.read_status(status);
  check(!status.busy && status.done && status.aborted && !status.go, $sformatf(
        "run after the EXTEST load: %s", kz_status_str(status)));
  check(status.errors == KZ_ERR_W'(1) << KZ_ERR_SERIAL_ABORT, $sformatf(
        "errors 0x%04h after the EXTEST load", status.errors));
  check(status.owned == KZ_NUM_MEMS'(1) << WspRunMem && !status.wbr_on_wrck, $sformatf(
        "ownership or WBR clock after the EXTEST load: %s", kz_status_str(status)));

  u_wsp.wir1(KZ_WIR_BYPASS);
  u_wsp.idle(WspWbrSettle);
  check(lock == '0, $sformatf("lock_o 0x%04h after WS_BYPASS", lock));
  expect_no_access = '0;
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_wsp_test(input string name, output bit known);
  /* verilator no_inline_task */
  known = 1'b1;
  case (name)
    "wsp_wir_capture":        wsp_wir_capture();
    "wsp_dr_lengths":         wsp_dr_lengths();
    "wsp_setup_readback":     wsp_setup_readback();
    "wsp_status_run":         wsp_status_run();
    "wsp_wrstn_mid_shift":    wsp_wrstn_mid_shift();
    "wsp_rstn_mid_shift":     wsp_rstn_mid_shift();
    "wsp_first_access":       wsp_first_access();
    "wsp_functional_traffic": wsp_functional_traffic();
    "wsp_ring_extest":        wsp_ring_extest();
    "wsp_extest_mid_run":     wsp_extest_mid_run();
    default:                  known = 1'b0;
  endcase
endtask
