// =============================================================================
// march_tests.svh : top-level march tests against the reference model
// =============================================================================

import kz_ref_pkg::*;

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int unsigned MarchPeekBits    = 16;
localparam int unsigned MarchPollGap     = 20;    // WRCK cycles between status polls
localparam int unsigned MarchDrainMax    = 64;
localparam int unsigned MarchRunSlack    = 40;    // cycles beyond E * n
localparam int unsigned MarchCommandSkew = 8;     // crossing jitter of two commands
localparam int unsigned MarchReleaseWait = 12;    // WRCK cycles for a release to land
localparam int unsigned MarchTargetMem   = 2;
localparam int unsigned MarchLargestMem  = 1;
localparam int unsigned MarchSessionPct  = 102;
// verilog_format: on

kz_ref_model march_model;
logic [KZ_NUM_MEMS-1:0] march_owned;

// -----------------------------------------------------------------------------
// Setup and model helpers
// -----------------------------------------------------------------------------
function automatic kz_setup_t march_setup(
    input logic [KZ_NUM_MEMS-1:0] mask, input int unsigned alg, input logic [3:0] bg_set = 4'b0001,
    input bit record_en = 1'b1);
  kz_setup_t setup;
  setup           = '0;
  setup.mem_mask  = mask;
  setup.alg       = KZ_ALG_W'(alg);
  setup.bg_set    = bg_set;
  setup.order     = KZ_ORDER_FAST_COLUMN;
  setup.record_en = record_en;
  setup.stop_mode = KZ_STOP_NONE;
  return setup;
endfunction

// The model starts from the power-up contents of the memory models, so that
// faults that act on the first write are predicted too.
function automatic void march_seed_contents(input int unsigned mem);
  kz_ref_word_t test_bits;
  int unsigned  mux;
  test_bits = kz_ref_low_bits(kz_ref_test_width(MEM_CFG[mem], 1'b1));
  mux       = 1 << MEM_CFG[mem].mux_log2;
  for (int unsigned i = 0; i < (1 << MEM_CFG[mem].depth_log2); i++) begin
    march_model.preload(mem, 1'b0, i, kz_random_word(seed, mem, 1'b0, i) & test_bits);
  end
  for (int unsigned i = 0; i < KZ_SPARE_MAX * mux; i++) begin
    march_model.preload(mem, 1'b1, i, kz_random_word(seed, mem, 1'b1, i) & test_bits);
  end
endfunction

task automatic march_add_fault(input int unsigned mem, input kz_fault_t fault);
  /* verilator no_inline_task */
  add_fault(mem, fault);
  march_model.add_fault(mem, fault);
endtask

task automatic march_clear_faults();
  /* verilator no_inline_task */
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) clear_faults(mem);
  march_model.clear_faults();
endtask

task automatic march_begin();
  /* verilator no_inline_task */
  if (!kz_op_check.present) end_test("kz_op_monitor is not instantiated");
  if (!kz_func_state.present) end_test("kz_func_monitor is not instantiated");
  march_model = new(MEM_CFG);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) march_seed_contents(mem);
  march_owned               = '0;
  kz_func_state.run_mask    = '0;
  kz_func_state.owned       = '0;
  kz_func_state.owned_known = 1'b1;
endtask

// -----------------------------------------------------------------------------
// Run and wait
// -----------------------------------------------------------------------------
task automatic march_drain(ref kz_record_t records[$]);
  /* verilator no_inline_task */
  int unsigned previous;
  do begin
    previous = records.size();
    u_wsp.drain_records(records, MarchDrainMax);
  end while (records.size() != previous);
endtask

// Polls until the run has ended, draining records on the way
task automatic march_wait_done(ref kz_record_t records[$], output kz_status_t status);
  /* verilator no_inline_task */
  kz_status_t peek;
  u_wsp.idle(KZ_TB_STATUS_AGE + 2);
  forever begin
    u_wsp.peek_status(MarchPeekBits, peek);
    if (peek.records_waiting) u_wsp.drain_records(records, MarchDrainMax);
    else if (!peek.busy && peek.done) break;
    else u_wsp.idle(MarchPollGap);
  end
  march_drain(records);
  u_wsp.read_status(status);
endtask

task automatic march_start(input kz_setup_t setup);
  /* verilator no_inline_task */
  kz_func_state.owned_known = 1'b0;
  kz_func_state.run_mask    = setup.mem_mask;
  u_wsp.write_setup(setup);
  u_wsp.run_cmd(KZ_CMD_RUN);
endtask

// After the run the memories of the mask stay owned and locked
task automatic march_finish(input kz_setup_t setup, ref kz_record_t records[$],
                            output kz_status_t status);
  /* verilator no_inline_task */
  string messages[$];
  march_wait_done(records, status);
  march_owned               = march_owned | setup.mem_mask;
  kz_func_state.run_mask    = '0;
  kz_func_state.owned       = march_owned;
  kz_func_state.owned_known = 1'b1;
  kz_op_check.disarm(messages);
  foreach (messages[i]) error(messages[i]);
endtask

// -----------------------------------------------------------------------------
// Result checks
// -----------------------------------------------------------------------------
function automatic void march_check(input string label, input kz_status_t status,
                                    input kz_record_t records[$]);
  longint unsigned limit;
  check(!status.busy && status.done, $sformatf("%s: not done (%s)", label, kz_status_str(status)));
  check(status.go == march_model.go, $sformatf(
        "%s: go %b, expected %b", label, status.go, march_model.go));
  check(status.aborted == march_model.aborted, $sformatf(
        "%s: aborted %b, expected %b", label, status.aborted, march_model.aborted));
  check(status.stopped == march_model.stopped, $sformatf(
        "%s: stopped %b, expected %b", label, status.stopped, march_model.stopped));
  check(status.fail_mask == march_model.fail_mask, $sformatf(
        "%s: fail_mask 0x%04h, expected 0x%04h", label, status.fail_mask, march_model.fail_mask));
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    check(status.fail_count[mem] == KZ_COUNT_W'(march_model.fail_count[mem]), $sformatf(
          "%s: mem %0d fail_count %0d, expected %0d",
          label,
          mem,
          status.fail_count[mem],
          march_model.fail_count[mem]
          ));
  end
  check(status.errors == march_model.errors, $sformatf(
        "%s: errors 0x%04h, expected 0x%04h", label, status.errors, march_model.errors));
  check(status.owned == march_owned, $sformatf(
        "%s: owned 0x%04h, expected 0x%04h", label, status.owned, march_owned));
  check(status.record_count == 0 && !status.records_waiting, $sformatf(
        "%s: %0d records left after the drain", label, status.record_count));
  if (march_model.stopped) begin
    check(status.stop_point == march_model.stop_point, $sformatf(
          "%s: stop_point 0x%0h, expected 0x%0h", label, status.stop_point, march_model.stop_point
          ));
  end
  if (!march_model.aborted) begin
    check(status.pause_cycles == KZ_CYCLE_W'(march_model.pause_total), $sformatf(
          "%s: pause_cycles %0d, expected %0d", label, status.pause_cycles, march_model.pause_total
          ));
    check(longint'(status.run_cycles) >= longint'(march_model.issue_cycles), $sformatf(
          "%s: run_cycles %0d below the %0d issue cycles",
          label,
          status.run_cycles,
          march_model.issue_cycles
          ));
  end
  if (!march_model.aborted && !march_model.stopped && march_model.fail_mask == '0) begin
    check(status.frozen_cycles == '0, $sformatf(
          "%s: frozen_cycles %0d without a fail", label, status.frozen_cycles));
    limit = march_model.run_limit();
    check(longint'(status.run_cycles) <= longint'(limit), $sformatf(
          "%s: run_cycles %0d above %0d", label, status.run_cycles, limit));
  end
  check(march_model.unknown_reads == 0, $sformatf(
        "%s: model read %0d words of unknown content", label, march_model.unknown_reads));

  // Records in order
  check(records.size() == march_model.records.size(), $sformatf(
        "%s: %0d records, expected %0d", label, records.size(), march_model.records.size()));
  foreach (records[i]) begin
    string seen;
    string expected;
    if (i >= march_model.records.size() || records[i] === march_model.records[i]) continue;
    seen     = kz_record_str(records[i]);
    expected = kz_record_str(march_model.records[i]);
    error($sformatf("%s: record %0d is %s, expected %s", label, i, seen, expected));
    break;
  end
endfunction

// Predicts, runs and checks one march
task automatic march_run(input string label, input kz_setup_t setup, output kz_status_t status);
  /* verilator no_inline_task */
  kz_record_t records[$];
  march_model.run(setup);
  kz_op_check.arm(march_model);
  march_start(setup);
  march_finish(setup, records, status);
  march_check(label, status, records);
  $display("%t %s: run_cycles=%0d fails=0x%04h records=%0d go=%b", $realtime, label,
           status.run_cycles, status.fail_mask, records.size(), status.go);
endtask

task automatic march_release();
  /* verilator no_inline_task */
  kz_status_t status;
  kz_func_state.owned_known = 1'b0;
  u_wsp.run_cmd(KZ_CMD_RELEASE);
  u_wsp.idle(MarchReleaseWait);
  march_owned               = '0;
  kz_func_state.owned       = '0;
  kz_func_state.owned_known = 1'b1;
  u_wsp.read_status(status);
  check(status.owned == '0, $sformatf("release: owned 0x%04h", status.owned));
endtask

task automatic march_target(input string name, input longint unsigned measured,
                            input longint unsigned limit);
  /* verilator no_inline_task */
  bit pass = measured <= limit;
  $display("TARGET %s %0d %0d %s", name, measured, limit, pass ? "PASS" : "MISS");
  if (!pass) error($sformatf("target %s missed: %0d cycles, limit %0d", name, measured, limit));
endtask

// -----------------------------------------------------------------------------
// Model self-check on hand-computed cases
// -----------------------------------------------------------------------------
function automatic void march_expect(input string what, input longint seen, input longint expected);
  if (seen != expected)
    error($sformatf("reference model %s: %0d, expected %0d", what, seen, expected));
endfunction

// Port accesses of one memory in the last run of a model
function automatic int unsigned march_port_accesses(
    input kz_ref_model model, input int unsigned mem, input int unsigned port, input bit write);
  int unsigned count;
  count = 0;
  foreach (model.accesses[mem][i]) begin
    if (model.accesses[mem][i].port == port && model.accesses[mem][i].we == write) count++;
  end
  return count;
endfunction

// MATS+ and March C- on memory 0 (64 x 8, no mux, 2R2W) and memory 2, no
// design run. Memory 0 runs its two port passes: pass 0 writes through
// port 0 and reads through port 2, pass 1 writes through port 1 and reads
// through port 3.
task automatic march_model_selftest();
  /* verilator no_inline_task */
  kz_ref_model model;
  kz_setup_t   setup;

  model = new(KZ_DEFAULT_CFG);

  // Fault-free MATS+
  setup = march_setup(16'h0001, 2);
  model.run(setup);
  march_expect("clean go", model.go, 1);
  march_expect("clean accesses", model.accesses[0].size(), 2 * 320);
  march_expect("clean cycles", model.issue_cycles, 2 * 320);
  march_expect("clean sessions", model.sessions.size(), 2);
  march_expect("pass 0 writes", march_port_accesses(model, 0, 0, 1'b1), 192);
  march_expect("pass 0 reads", march_port_accesses(model, 0, 2, 1'b0), 128);
  march_expect("pass 1 writes", march_port_accesses(model, 0, 1, 1'b1), 192);
  march_expect("pass 1 reads", march_port_accesses(model, 0, 3, 1'b0), 128);

  // Stuck-at 0 at 0x15 bit 3 fails the R1 of element 2 only, once per pass
  model.add_fault(0, kz_stuck_at(kz_cell(1'b0, 'h15, 3), 1'b0));
  model.run(setup);
  march_expect("sa0 records", model.records.size(), 2);
  march_expect("sa0 addr", model.records[0].addr, 'h15);
  march_expect("sa0 syndrome", model.records[0].syndrome, 'h08);
  march_expect("sa0 elem", model.records[0].elem, 2);
  march_expect("sa0 uop", model.records[0].uop, KZ_UOP_R1);
  march_expect("sa0 seq", model.records[0].seq, 0);
  march_expect("sa0 port", model.records[0].port, 2);
  march_expect("sa0 pass 1 session", model.records[1].session, 1);
  march_expect("sa0 pass 1 port", model.records[1].port, 3);
  march_expect("sa0 go", model.go, 0);

  // Stuck-at 1 fails the R0 of element 1, sequence continues
  model.clear_faults();
  model.add_fault(0, kz_stuck_at(kz_cell(1'b0, 'h15, 3), 1'b1));
  model.run(setup);
  march_expect("sa1 elem", model.records[0].elem, 1);
  march_expect("sa1 seq", model.records[0].seq, 2);

  // Checkerboard without mux alternates by row and bit
  model.clear_faults();
  setup.bg_set = 4'b0010;
  model.run(setup);
  march_expect("checker addr 0", model.accesses[0][0].wdata, 'hAA);
  march_expect("checker addr 1", model.accesses[0][1].wdata, 'h55);
  setup.bg_set = 4'b1111;
  model.run(setup);
  march_expect("four backgrounds", model.issue_cycles, 2 * 4 * 320);

  // Fast-row order and a down element on memory 2 (mux 4)
  setup       = march_setup(16'h0004, 1);
  setup.order = KZ_ORDER_FAST_ROW;
  model.run(setup);
  march_expect("fast row step 1", model.accesses[2][1].addr, 4);
  march_expect("fast row step 1024", model.accesses[2][1024].addr, 1);
  march_expect("down first", model.accesses[2][5*4096].addr, 'hFFF);

  // Spare region: memory 0 idle, memory 2 two spare rows, memory 12 four
  setup              = march_setup(16'h1005, 1);
  setup.spare_region = 1'b1;
  model.run(setup);
  march_expect("spare idle", model.accesses[0].size(), 0);
  march_expect("spare mem 2", model.accesses[2].size(), 80);
  march_expect("spare mem 12", model.accesses[12].size(), 160);

  // Retention with and without a pause longer than the hold time
  setup              = march_setup(16'h0001, 5);
  setup.pause_cycles = 5000;
  model.add_fault(0, kz_retention(kz_cell(1'b0, 5, 0), 1'b0, 1000));
  model.run(setup);
  march_expect("retention fails", model.fail_count[0], 2);
  march_expect("retention elem", model.records[0].elem, 2);
  march_expect("retention cycles", model.issue_cycles, 2 * (4 * 64 + 10000));
  setup.pause_cycles = 0;
  model.run(setup);
  march_expect("retention short", model.fail_count[0], 0);

  // Stop on the second fail of two stuck cells, in pass 0
  model.clear_faults();
  model.add_fault(0, kz_stuck_at(kz_cell(1'b0, 3, 1), 1'b0));
  model.add_fault(0, kz_stuck_at(kz_cell(1'b0, 9, 1), 1'b0));
  setup            = march_setup(16'h0001, 1);
  setup.stop_mode  = KZ_STOP_NTH;
  setup.stop_count = 2;
  model.run(setup);
  march_expect("stop", model.stopped, 1);
  march_expect("stop step", model.stop_point.step, 9);
  march_expect("stop elem", model.stop_point.elem, 2);
  march_expect("stop prefix", model.accesses[0].size(), 64 + 128 + 2 * 9 + 1);

  // Byte mask: stuck-at 1 in odd lane bit 9 of memory 2
  model.clear_faults();
  model.add_fault(2, kz_stuck_at(kz_cell(1'b0, 7, 9), 1'b1));
  model.run(march_setup(16'h0004, 4));
  march_expect("byte mask fails", model.fail_count[2], 4);
  march_expect("byte mask syndrome", model.records[0].syndrome, 'h200);
  march_expect("byte mask W1E", model.accesses[2][4096+1].wmask, 'h300FF);

  // Read disturb escapes March C- and is caught four reads later by March RAW
  model.clear_faults();
  model.add_fault(0, kz_read_disturb(kz_cell(1'b0, 40, 2)));
  model.run(march_setup(16'h0001, 1));
  march_expect("disturb march c-", model.fail_count[0], 0);
  model.run(march_setup(16'h0001, 3));
  march_expect("disturb march raw", model.fail_count[0], 2 * 8);

  // Program without end, which ends the run in the session of pass 0
  model.clear_faults();
  for (int unsigned i = 0; i < KZ_UCODE_DEPTH; i++) begin
    model.load_ucode(i, kz_ref_elem(KZ_DIR_UP, KZ_UOP_W0));
  end
  model.run(march_setup(16'h0001, 0));
  march_expect("no end", model.no_end && model.aborted && model.errors[KZ_ERR_NO_END], 1);
  march_expect("no end cycles", model.issue_cycles, 32 * 64);
endtask

// -----------------------------------------------------------------------------
// Built-in algorithms and backgrounds
// -----------------------------------------------------------------------------
task automatic march_alg_all(input int unsigned alg);
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  setup              = march_setup('1, alg);
  setup.pause_cycles = 200;
  march_run($sformatf("alg %0d", alg), setup, status);
endtask

// Every background and order on all memories up to 4,096 words, then the
// three largest with a checkerboard and column stripe in fast-row order
localparam logic [KZ_NUM_MEMS-1:0] MarchSmallMask = 16'hDF7D;

task automatic march_backgrounds();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  for (int order = 0; order < 2; order++) begin
    for (int bg = 0; bg < 5; bg++) begin
      setup       = march_setup(MarchSmallMask, 2, (bg == 4) ? 4'b1111 : 4'(1 << bg));
      setup.order = kz_order_e'(order);
      march_run($sformatf("order %0d bg_set %04b", order, setup.bg_set), setup, status);
    end
  end
  setup       = march_setup(~MarchSmallMask, 2, 4'b1010);
  setup.order = KZ_ORDER_FAST_ROW;
  march_run("large memories", setup, status);
endtask

// -----------------------------------------------------------------------------
// Faults
// -----------------------------------------------------------------------------
localparam logic [KZ_NUM_MEMS-1:0] MarchFaultMask = 16'h4125;

task automatic march_fault_runs(input string label, input bit with_raw);
  /* verilator no_inline_task */
  kz_status_t                   status;
  logic       [KZ_NUM_MEMS-1:0] detected;
  march_run({label, " march c-"}, march_setup(MarchFaultMask, 1, 4'b0011), status);
  detected = status.fail_mask;
  if (with_raw) begin
    march_run({label, " march raw"}, march_setup(MarchFaultMask, 3), status);
    detected |= status.fail_mask;
  end
  march_run({label, " mats+ row stripe"}, march_setup(MarchFaultMask, 2, 4'b0100), status);
  detected |= status.fail_mask;
  check(detected != '0, $sformatf("%s: no fault detected", label));
endtask

task automatic march_fault_stuck();
  /* verilator no_inline_task */
  march_add_fault(0, kz_stuck_at(kz_cell(1'b0, 'h15, 3), 1'b0));
  march_add_fault(2, kz_stuck_at(kz_cell(1'b0, 'h7A3, 9), 1'b1));
  march_add_fault(8, kz_stuck_at(kz_cell(1'b0, 'h40, 23), 1'b0));
  march_add_fault(14, kz_stuck_at(kz_cell(1'b0, 'hFF, 47), 1'b1));
  march_fault_runs("stuck-at", 1'b0);
endtask

task automatic march_fault_transition();
  /* verilator no_inline_task */
  march_add_fault(0, kz_transition(kz_cell(1'b0, 'h10, 0), 1'b1));
  march_add_fault(5, kz_transition(kz_cell(1'b0, 'h1F0, 31), 1'b0));
  march_add_fault(14, kz_transition(kz_cell(1'b0, 'h80, 20), 1'b1));
  march_fault_runs("transition", 1'b0);
endtask

task automatic march_fault_coupling();
  /* verilator no_inline_task */
  march_add_fault(2, kz_coupling(kz_cell(1'b0, 'h100, 2), 1'b1, kz_cell(1'b0, 'h300, 2), 1'b1));
  march_add_fault(5, kz_coupling(kz_cell(1'b0, 'h1FF, 0), 1'b0, kz_cell(1'b0, 'h000, 5), 1'b1));
  march_add_fault(8, kz_coupling(kz_cell(1'b0, 'h10, 4), 1'b1, kz_cell(1'b0, 'h10, 5), 1'b0));
  march_fault_runs("coupling", 1'b0);
endtask

task automatic march_fault_decoder();
  /* verilator no_inline_task */
  march_add_fault(0, kz_decoder(1'b0, 'h20, 'h21));
  march_add_fault(8, kz_decoder(1'b0, 'h05, 'h45));
  march_add_fault(14, kz_decoder(1'b0, 'h10, 'h11));
  march_fault_runs("decoder", 1'b0);
endtask

task automatic march_fault_disturb();
  /* verilator no_inline_task */
  march_add_fault(0, kz_read_disturb(kz_cell(1'b0, 'h33, 1)));
  march_add_fault(2, kz_read_disturb(kz_cell(1'b0, 'h444, 15)));
  march_add_fault(14, kz_read_disturb(kz_cell(1'b0, 'h20, 40)));
  march_fault_runs("read disturb", 1'b1);
endtask

// Faults only in odd byte lanes, found by the byte-mask algorithm
task automatic march_byte_mask();
  /* verilator no_inline_task */
  kz_status_t status;
  march_add_fault(3, kz_stuck_at(kz_cell(1'b0, 'h12, 12), 1'b0));
  march_add_fault(9, kz_stuck_at(kz_cell(1'b0, 'hABC, 60), 1'b1));
  march_add_fault(12, kz_transition(kz_cell(1'b0, 'h1C, 30), 1'b1));
  march_run("byte mask", march_setup(16'h1208, 4, 4'b0011), status);
  check(status.fail_mask == 16'h1208, $sformatf("byte mask: fail_mask 0x%04h", status.fail_mask));
endtask

// Hold time far above the element time and far below the pause
task automatic march_retention();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  march_add_fault(0, kz_retention(kz_cell(1'b0, 5, 0), 1'b0, 3000));
  march_add_fault(6, kz_retention(kz_cell(1'b0, 200, 7), 1'b1, 3000));
  setup              = march_setup(16'h0041, 5);
  setup.pause_cycles = 20000;
  march_run("retention long pause", setup, status);
  check(status.fail_mask == 16'h0041, $sformatf("retention: fail_mask 0x%04h", status.fail_mask));
  setup.pause_cycles = 0;
  march_run("retention no pause", setup, status);
  check(status.fail_mask == '0, $sformatf("retention: fail_mask 0x%04h", status.fail_mask));
endtask

task automatic march_stop_nth();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  march_add_fault(0, kz_stuck_at(kz_cell(1'b0, 3, 1), 1'b0));
  march_add_fault(2, kz_stuck_at(kz_cell(1'b0, 3, 1), 1'b0));
  march_add_fault(8, kz_stuck_at(kz_cell(1'b0, 9, 7), 1'b1));
  setup            = march_setup(16'h0105, 1);
  setup.stop_mode  = KZ_STOP_NTH;
  setup.stop_count = 3;
  march_run("stop on 3rd", setup, status);
  setup.stop_mode = KZ_STOP_FIRST;
  setup.record_en = 1'b0;
  march_run("stop on first, no records", setup, status);
endtask

// -----------------------------------------------------------------------------
// Spare rows and raw access
// -----------------------------------------------------------------------------
task automatic march_spare_region();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  march_add_fault(3, kz_stuck_at(kz_cell(1'b1, (3 << 2) | 1, 5), 1'b1));
  march_add_fault(15, kz_stuck_at(kz_cell(1'b1, (1 << 2) | 2, 0), 1'b0));
  setup              = march_setup(16'h904C, 1, 4'b0011);
  setup.spare_region = 1'b1;
  march_run("spare region", setup, status);
  check(status.fail_mask == 16'h8008, $sformatf("spare region: fail_mask 0x%04h", status.fail_mask
        ));
  setup.raw   = 1'b1;
  setup.order = KZ_ORDER_FAST_ROW;
  march_run("spare region raw", setup, status);
endtask

task automatic march_raw_column();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  march_add_fault(2, kz_stuck_at(kz_cell(1'b0, 100, 17), 1'b1));
  march_add_fault(9, kz_stuck_at(kz_cell(1'b0, 7, 73), 1'b0));
  setup     = march_setup(16'h0204, 2);
  setup.raw = 1'b1;
  march_run("raw", setup, status);
  check(status.fail_mask == 16'h0204, $sformatf("raw: fail_mask 0x%04h", status.fail_mask));
  setup.raw = 1'b0;
  march_run("not raw", setup, status);
  check(status.fail_mask == '0, $sformatf("not raw: fail_mask 0x%04h", status.fail_mask));
endtask

// -----------------------------------------------------------------------------
// Microcode
// -----------------------------------------------------------------------------
task automatic march_load(input logic [31:0] image[$]);
  /* verilator no_inline_task */
  foreach (image[i]) begin
    mp_ucode_write(i, image[i]);
    march_model.load_ucode(i, image[i]);
  end
endtask

task automatic march_ucode();
  /* verilator no_inline_task */
  kz_setup_t setup;
  kz_status_t status;
  logic [31:0] image[$];

  // Short program looping over every background
  image = '{
      kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0),
      kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0, KZ_UOP_W1),
      kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R1, KZ_UOP_W0, KZ_UOP_R0),
      kz_ref_loop(0),
      kz_ref_end()
  };
  march_load(image);
  march_add_fault(8, kz_stuck_at(kz_cell(1'b0, 'h21, 3), 1'b1));
  march_run("ucode loop", march_setup(16'h0105, 0, 4'b1111), status);

  // Loop to a later label with a pause and lane reads; the data left by the
  // first background fails under the next one.
  image = '{
      kz_ref_elem(KZ_DIR_UP, KZ_UOP_W1),
      kz_ref_elem(KZ_DIR_ANY, KZ_UOP_R1, KZ_UOP_W0E),
      kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R01, KZ_UOP_W1),
      kz_ref_loop(1),
      kz_ref_pause(),
      kz_ref_elem(KZ_DIR_UP, KZ_UOP_R1, KZ_UOP_W0O, KZ_UOP_R10, KZ_UOP_W0, KZ_UOP_R0),
      kz_ref_end()
  };
  march_load(image);
  setup              = march_setup(16'h0001, 0, 4'b0110);
  setup.pause_cycles = 100;
  march_run("ucode label 1", setup, status);
  check(march_model.fail_mask != '0, "ucode label 1: the model predicts no fail");
endtask

task automatic march_ucode_no_end();
  /* verilator no_inline_task */
  kz_status_t status;
  logic [31:0] image[$];
  for (int unsigned i = 0; i < KZ_UCODE_DEPTH; i++) begin
    image.push_back(kz_ref_elem((i % 2) ? KZ_DIR_DOWN : KZ_DIR_UP, KZ_UOP_W0, KZ_UOP_R0));
  end
  march_load(image);
  march_run("no end", march_setup(16'h0001, 0), status);
  check(status.aborted && status.errors[KZ_ERR_NO_END] && !status.go, $sformatf(
        "no end: %s", kz_status_str(status)));
endtask

// Writes whose lane bits are both set act on every lane. The first program
// is loaded through KZ_UCODE and the second through the APB window.
// verilog_format: off  Verible does not align localparam values
localparam kz_uop_t                MarchUopW0All  = 4'b1011;
localparam kz_uop_t                MarchUopW1All  = 4'b1111;
localparam logic [KZ_NUM_MEMS-1:0] MarchLanesMask = 16'h4121;  // 1 to 6 byte lanes
localparam logic [KZ_NUM_MEMS-1:0] MarchLanesRaw  = 16'h1008;  // four spare columns each
// verilog_format: on

// Every word of the run's memories against the model, stuck cells left out
function automatic void march_check_contents(input string label, input kz_setup_t setup);
  kz_ref_word_t expected;
  kz_ref_word_t care;
  kz_ref_word_t seen;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!setup.mem_mask[mem]) continue;
    for (int unsigned addr = 0; addr < (1 << MEM_CFG[mem].depth_log2); addr++) begin
      expected = march_model.memories[mem].value[addr];
      care = march_model.memories[mem].visible(setup.raw) & march_model.memories[mem].known[addr] &
          ~march_model.memories[mem].stuck_bits(1'b0, addr);
      seen = mem_peek(mem, addr);
      if (((seen ^ expected) & care) != '0) begin
        error($sformatf(
              "%s: mem %0d word 0x%0h holds 0x%0h, expected 0x%0h over 0x%0h",
              label,
              mem,
              addr,
              seen,
              expected,
              care
              ));
        break;
      end
    end
  end
endfunction

task automatic march_load_apb(input logic [31:0] image[$]);
  /* verilator no_inline_task */
  logic [31:0] unused;
  logic        slverr;
  foreach (image[i]) begin
    apb_transfer(1'b1, KZ_REG_UCODE + KZ_APB_ADDR_W'(4 * i), image[i], unused, slverr);
    check(slverr === 1'b0, $sformatf("UCODE[%0d] write got PSLVERR", i));
    march_model.load_ucode(i, image[i]);
  end
endtask

task automatic march_ucode_all_lanes();
  /* verilator no_inline_task */
  kz_setup_t   setup;
  kz_status_t  status;
  logic [31:0] image[$];

  // Lane writes between all-lane writes, over two backgrounds
  image = '{
      kz_ref_elem(KZ_DIR_ANY, MarchUopW1All),
      kz_ref_elem(KZ_DIR_UP, KZ_UOP_R1, MarchUopW0All, KZ_UOP_R0),
      kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R0, KZ_UOP_W1E, KZ_UOP_R10, MarchUopW1All, KZ_UOP_R1),
      kz_ref_elem(KZ_DIR_UP, KZ_UOP_R1, KZ_UOP_W0O, KZ_UOP_R10, MarchUopW0All, KZ_UOP_R0),
      kz_ref_loop(0),
      kz_ref_end()
  };
  march_load(image);
  march_run("all lanes clean", march_setup(MarchLanesMask, 0, 4'b0011), status);
  check(status.go, $sformatf("all lanes clean: %s", kz_status_str(status)));
  march_check_contents("all lanes clean", march_setup(MarchLanesMask, 0));

  // An odd-lane cell stuck at 0 and an even-lane cell that cannot rise
  march_add_fault(5, kz_stuck_at(kz_cell(1'b0, 'h1A7, 13), 1'b0));
  march_add_fault(14, kz_transition(kz_cell(1'b0, 'h3C, 35), 1'b1));
  march_run("all lanes faults", march_setup(MarchLanesMask, 0, 4'b0011), status);
  check(status.fail_mask == 16'h4020, $sformatf(
        "all lanes faults: fail_mask 0x%04h", status.fail_mask));
  march_check_contents("all lanes faults", march_setup(MarchLanesMask, 0));
  march_clear_faults();

  // Raw run through the APB window, spare columns included in every lane
  image = '{
      kz_ref_elem(KZ_DIR_ANY, MarchUopW0All),
      kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R0, MarchUopW1All, KZ_UOP_R1),
      kz_ref_elem(KZ_DIR_UP, KZ_UOP_R1, KZ_UOP_W0E, MarchUopW1All, KZ_UOP_R1, MarchUopW0All),
      kz_ref_elem(KZ_DIR_ANY, KZ_UOP_R0),
      kz_ref_end()
  };
  march_load_apb(image);
  march_add_fault(3, kz_stuck_at(kz_cell(1'b0, 'h2F1, 74), 1'b1));
  setup       = march_setup(MarchLanesRaw, 0, 4'b1000);
  setup.raw   = 1'b1;
  setup.order = KZ_ORDER_FAST_ROW;
  march_run("all lanes raw", setup, status);
  check(status.fail_mask == 16'h0008, $sformatf("all lanes raw: fail_mask 0x%04h", status.fail_mask
        ));
  march_check_contents("all lanes raw", setup);
endtask

// -----------------------------------------------------------------------------
// Abort, refused starts and reset
// -----------------------------------------------------------------------------
task automatic march_abort();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  kz_record_t      records    [$];
  string           messages   [$];
  longint unsigned run_sent;
  longint unsigned abort_sent;

  setup = march_setup('1, 1);
  march_model.run(setup);
  kz_op_check.arm(march_model, 1'b1);
  march_start(setup);
  run_sent = clk_cycles;
  u_wsp.idle(300);
  u_wsp.run_cmd(KZ_CMD_ABORT);
  abort_sent = clk_cycles;
  march_finish(setup, records, status);

  check(status.aborted && !status.go && !status.stopped, $sformatf(
        "abort: %s", kz_status_str(status)));
  check(status.fail_mask == '0 && records.size() == 0, "abort: fails on a fault-free cluster");
  check(status.errors == '0, $sformatf("abort: errors 0x%04h", status.errors));
  check(
      longint'(status.run_cycles) <=
        longint'(abort_sent - run_sent + MarchRunSlack + MarchCommandSkew),
      $sformatf(
      "abort: run_cycles %0d, abort sent %0d cycles after the run",
      status.run_cycles,
      abort_sent - run_sent
      ));

  // The memories are still owned and a new run starts cleanly
  march_run("after abort", march_setup(16'h0001, 2), status);
endtask

function automatic kz_status_t march_status_core(input kz_status_t status);
  status.errors   = '0;
  status.snapshot = '0;
  return status;
endfunction

// A refused start changes its error bit and nothing else, and touches no pin
task automatic march_refused_one(input string label, input kz_setup_t setup,
                                 input kz_err_e bit_index);
  /* verilator no_inline_task */
  kz_status_t previous;
  kz_status_t after;
  string      messages [$];
  u_wsp.run_cmd(KZ_CMD_CLEAR);
  march_model.clear_errors();
  u_wsp.read_status(previous);
  kz_op_check.arm_quiet('1);
  kz_func_state.run_mask = '0;
  u_wsp.write_setup(setup);
  u_wsp.run_cmd(KZ_CMD_RUN);
  u_wsp.idle(KZ_TB_STATUS_AGE + 8);
  u_wsp.read_status(after);
  kz_op_check.disarm(messages);
  foreach (messages[i]) error(messages[i]);
  check(after.errors == KZ_ERR_W'(1) << bit_index, $sformatf(
        "%s: errors 0x%04h, expected bit %0d", label, after.errors, bit_index));
  check(march_status_core(after) == march_status_core(previous), $sformatf(
        "%s: status changed from %s to %s", label, kz_status_str(previous), kz_status_str(after)));
  check(march_model.start_refusal(setup, 1'b0) == int'(bit_index), $sformatf(
        "%s: model disagrees on the refusal", label));
endtask

task automatic march_refused();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  kz_record_t records[$];

  // RUN while busy leaves the running march alone
  march_add_fault(2, kz_stuck_at(kz_cell(1'b0, 'h123, 4), 1'b1));
  setup = march_setup(16'h0006, 1);
  march_model.run(setup);
  kz_op_check.arm(march_model);
  march_start(setup);
  u_wsp.idle(100);
  u_wsp.write_setup(march_setup(16'h0001, 2));
  u_wsp.run_cmd(KZ_CMD_RUN);
  march_model.errors[KZ_ERR_START_BUSY] = 1'b1;
  march_finish(setup, records, status);
  march_check("start while busy", status, records);

  march_refused_one("empty mask", march_setup('0, 1), KZ_ERR_START_MASK);
  march_refused_one("alg 7", march_setup(16'h0001, 7), KZ_ERR_START_ALG);
  march_refused_one("alg 15", march_setup(16'h0001, 15), KZ_ERR_START_ALG);

  // The clear command leaves every bit at 0
  u_wsp.run_cmd(KZ_CMD_CLEAR);
  march_model.clear_errors();
  u_wsp.idle(KZ_TB_STATUS_AGE + 2);
  u_wsp.read_status(status);
  check(status.errors == '0, $sformatf("clear: errors 0x%04h", status.errors));
endtask

// rst_ni alone in mid-march: no spurious access, memories back in function
task automatic march_reset_mid();
  /* verilator no_inline_task */
  kz_setup_t   setup;
  kz_status_t  status;
  string       messages[$];
  int unsigned passes;

  setup = march_setup('1, 1);
  march_model.run(setup);
  kz_op_check.arm(march_model, 1'b1);
  march_start(setup);
  u_wsp.idle(200);

  kz_func_state.run_mask = '0;
  reset_core();
  kz_op_check.disarm(messages);
  foreach (messages[i]) error(messages[i]);
  march_model.reset();
  march_owned               = '0;
  kz_func_state.owned       = '0;
  kz_func_state.owned_known = 1'b1;

  // Quiet period: no CE anywhere while the system side is idle
  kz_op_check.arm_quiet('1);
  wait_clk(2000);
  kz_op_check.disarm(messages);
  foreach (messages[i]) error(messages[i]);
  check(lock == '0, $sformatf("reset: lock_o 0x%04h after the release", lock));

  u_wsp.idle(KZ_TB_STATUS_AGE + 2);
  u_wsp.read_status(status);
  check(
      !status.busy && status.owned == '0 && status.fail_mask == '0 &&
        status.errors == '0 && status.record_count == 0,
      $sformatf("reset: %s", kz_status_str(status)));

  // Transparent under system traffic
  u_sys.start_random('1);
  wait_clk(3000);
  u_sys.stop_random();

  // A new run numbers its records from 0. The stuck cell of memory 0 fails
  // the R0 of MATS+ once in each port pass.
  march_clear_faults();
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) u_sys.forget(mem);
  march_add_fault(0, kz_stuck_at(kz_cell(1'b0, 'h2A, 6), 1'b1));
  march_run("after reset", march_setup(16'h0001, 2), status);
  passes = mp_passes(0);
  check(march_model.records.size() == passes, $sformatf(
        "after reset: the model expects %0d records, one per port pass, and has %0d",
        passes,
        march_model.records.size()
        ));
  foreach (march_model.records[i]) begin
    check(march_model.records[i].seq == KZ_SEQ_W'(i) && march_model.records[i].session == i,
          $sformatf(
          "after reset: model record %0d has seq %0d in session %0d",
          i,
          march_model.records[i].seq,
          march_model.records[i].session
          ));
  end
endtask

// -----------------------------------------------------------------------------
// Functional transparency
// -----------------------------------------------------------------------------
task automatic march_serial_noise(input int unsigned rounds, input kz_setup_t setup);
  /* verilator no_inline_task */
  kz_status_t status;
  kz_setup_t  readback;
  for (int unsigned i = 0; i < rounds; i++) begin
    // verilog_format: off  Verible splits a case expression in braces or parentheses
    case ($urandom_range(2))
      0:       u_wsp.read_status(status);
      1:       u_wsp.read_setup(readback);
      default: u_wsp.write_setup(setup);
    endcase
    // verilog_format: on
    u_wsp.idle($urandom_range(20));
  end
endtask

task automatic march_transparency();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  kz_record_t records[$];

  // Traffic and serial activity with no memory owned
  u_sys.start_random('1);
  march_serial_noise(20, march_setup(16'h0005, 2));
  u_sys.stop_random();

  // A run on memories 0 and 2 while the others carry traffic
  setup = march_setup(16'h0005, 1, 4'b0011);
  march_model.run(setup);
  kz_op_check.arm(march_model);
  u_sys.start_random(~setup.mem_mask);
  march_start(setup);
  march_serial_noise(10, setup);
  march_finish(setup, records, status);
  march_check("transparency run", status, records);
  march_serial_noise(10, setup);
  u_sys.stop_random();

  // Owned memories drop system requests
  kz_op_check.arm_quiet(setup.mem_mask);
  u_sys.start_random(setup.mem_mask);
  wait_clk(1000);
  u_sys.stop_random();
  begin
    string messages[$];
    kz_op_check.disarm(messages);
    foreach (messages[i]) error(messages[i]);
  end

  // Released, every memory carries traffic again
  march_release();
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) u_sys.forget(mem);
  u_sys.start_random('1);
  march_serial_noise(20, setup);
  u_sys.stop_random();
endtask

// -----------------------------------------------------------------------------
// Cycle targets
// -----------------------------------------------------------------------------
task automatic march_cminus_4096();
  /* verilator no_inline_task */
  kz_status_t status;
  march_run("march c- mem 2", march_setup(KZ_NUM_MEMS'(1) << MarchTargetMem, 1), status);
  march_target("march_cminus_4096", status.run_cycles, 10 * 4096 + 40);
endtask

// Session 0 of a run of all 16 memories holds pass 0 of every memory, and
// the later sessions the further passes of the multi-port ones. They issue
// their ops after those of session 0 at the same distance as at the pins,
// and the run ends no earlier than the last op, so run_cycles less that
// distance bounds the cycles from the start of run_cycles to the issue of
// the last op of session 0 from above.
task automatic march_session_16();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  longint unsigned session;
  longint unsigned total;
  longint unsigned largest;
  int unsigned     last;
  setup = march_setup('1, 1);
  mp_clean_run("march c- all", setup, status);
  total = status.run_cycles;
  check(
      mp_segments.size() == march_model.sessions.size() && mp_segments.size() > 1 &&
        mp_segments[0].mask == '1,
      $sformatf(
      "march c- all: %0d sessions, the model plans %0d, the first of memories 0x%04h",
      mp_segments.size(),
      march_model.sessions.size(),
      (mp_segments.size() > 0) ? mp_segments[0].mask : '0
      ));
  last    = mp_segments.size() - 1;
  session = (last > 0) ? total - (mp_segments[last].last - mp_segments[0].last) : total;
  march_run("march c- mem 1", march_setup(KZ_NUM_MEMS'(1) << MarchLargestMem, 1), status);
  largest = status.run_cycles;
  $display(
      "%t march_session_16: session 0 within %0d cycles, run total %0d cycles, memory 1 alone %0d",
      $realtime, session, total, largest);
  march_target("march_session_16", session, largest * MarchSessionPct / 100);
endtask

// -----------------------------------------------------------------------------
// Sessions under a run-time cap
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int unsigned MarchSessionBudget = 8;
localparam int unsigned MarchSessionGap    = 6;   // last op of one session to first of the next
// verilog_format: on

// The plan is formed here from the planning rule of the specification:
// pass 0 of every memory, then pass 1 and pass 2 of the memories that have
// them, and the pins of every port show where each session begins and ends.
task automatic march_session_gap();
  /* verilator no_inline_task */
  kz_setup_t              setup;
  kz_status_t             status;
  kz_record_t             records[$];
  logic [KZ_NUM_MEMS-1:0] planned[$];
  int unsigned            planned_passes[$];
  logic [KZ_NUM_MEMS-1:0] current;
  int unsigned            weight;

  for (int unsigned pass = 0; pass < 3; pass++) begin
    current = '0;
    weight  = 0;
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (pass >= mp_passes(mem)) continue;
      if (current != '0 && weight + MEM_CFG[mem].weight > MarchSessionBudget) begin
        planned.push_back(current);
        planned_passes.push_back(pass);
        current = '0;
        weight  = 0;
      end
      current[mem] = 1'b1;
      weight += MEM_CFG[mem].weight;
    end
    if (current != '0) begin
      planned.push_back(current);
      planned_passes.push_back(pass);
    end
  end

  setup        = march_setup('1, 1, 4'b0001, 1'b0);
  setup.budget = KZ_BUDGET_W'(MarchSessionBudget);
  mp_watch_start('1);
  march_start(setup);
  march_finish(setup, records, status);
  mp_watch = 1'b0;

  check(!status.busy && status.done && status.go, $sformatf("sessions: %s", kz_status_str(status)));
  check(records.size() == 0, "sessions: records written with records off");
  check(int'(status.session_count) == planned.size(), $sformatf(
        "sessions: session_count %0d, planned %0d", status.session_count, planned.size()));
  check(int'(status.session) == planned.size() - 1, $sformatf(
        "sessions: last session %0d, planned %0d", status.session, planned.size() - 1));
  check(mp_segments.size() == planned.size(), $sformatf(
        "sessions: %0d sessions at the pins, planned %0d", mp_segments.size(), planned.size()));
  foreach (mp_segments[session]) begin
    if (session >= planned.size()) break;
    check(mp_segments[session].mask == planned[session], $sformatf(
          "sessions: session %0d ran memories 0x%04h, planned 0x%04h",
          session,
          mp_segments[session].mask,
          planned[session]
          ));

    // Every memory of a session of pass 0 starts with it, and so does the
    // write port of a later pass when no earlier pass wrote through it, as
    // in a read-write memory or a register file with two write ports
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      longint unsigned first;
      int unsigned     pass;
      int unsigned     port;
      bit              written;
      if (!planned[session][mem]) continue;
      pass  = planned_passes[session];
      first = 0;
      if (pass == 0) begin
        for (int unsigned p = 0; p < kz_port_count(MEM_CFG[mem]); p++) begin
          if (mp_ce[mem][p] != 0 && (first == 0 || mp_first_ce[mem][p] < first)) begin
            first = mp_first_ce[mem][p];
          end
        end
      end else begin
        port    = kz_ref_pass_ports(MEM_CFG[mem], pass).write_port;
        written = 1'b0;
        for (int unsigned earlier = 0; earlier < pass; earlier++) begin
          if (kz_ref_pass_ports(MEM_CFG[mem], earlier).write_port == port) written = 1'b1;
        end
        if (written) continue;
        first = mp_first_ce[mem][port];
      end
      check(first == mp_segments[session].first, $sformatf(
            "sessions: memory %0d starts at %0d, its session at %0d",
            mem,
            first,
            mp_segments[session].first
            ));
    end
    if (session > 0) begin
      $display("%t session %0d: gap %0d cycles", $realtime, session,
               mp_segments[session].first - mp_segments[session-1].last);
      check(mp_segments[session].first - mp_segments[session-1].last == MarchSessionGap, $sformatf(
            "sessions: gap before session %0d is %0d cycles",
            session,
            mp_segments[session].first - mp_segments[session-1].last
            ));
    end
  end
  march_release();
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_march_test(input string name, output bit known);
  /* verilator no_inline_task */
  known = 1'b1;
  if (name.substr(0, 5) == "march_" && name != "march_model_selftest") march_begin();
  case (name)
    "march_model_selftest":   march_model_selftest();
    "march_cminus_all":       march_alg_all(1);
    "march_mats_all":         march_alg_all(2);
    "march_raw_all":          march_alg_all(3);
    "march_byte_all":         march_alg_all(4);
    "march_retention_all":    march_alg_all(5);
    "march_backgrounds":      march_backgrounds();
    "march_fault_stuck":      march_fault_stuck();
    "march_fault_transition": march_fault_transition();
    "march_fault_coupling":   march_fault_coupling();
    "march_fault_decoder":    march_fault_decoder();
    "march_fault_disturb":    march_fault_disturb();
    "march_byte_mask":        march_byte_mask();
    "march_retention":        march_retention();
    "march_stop_nth":         march_stop_nth();
    "march_spare_region":     march_spare_region();
    "march_raw_column":       march_raw_column();
    "march_ucode":            march_ucode();
    "march_ucode_no_end":     march_ucode_no_end();
    "march_ucode_all_lanes":  march_ucode_all_lanes();
    "march_abort":            march_abort();
    "march_refused":          march_refused();
    "march_reset_mid":        march_reset_mid();
    "march_transparency":     march_transparency();
    "march_cminus_4096":      march_cminus_4096();
    "march_session_16":       march_session_16();
    "march_session_gap":      march_session_gap();
    default:                  known = 1'b0;
  endcase
endtask
