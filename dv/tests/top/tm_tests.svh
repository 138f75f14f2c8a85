// =============================================================================
// tm_tests.svh : transparent march runs and signatures
// =============================================================================

import kz_ref_tm_pkg::*;

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int unsigned            TmPeekBits    = 16;
localparam int unsigned            TmPollGap     = 20;        // WRCK cycles between polls
localparam int unsigned            TmDoneMargin  = 400;       // clk_i cycles past the bound
localparam int unsigned            TmReports     = 4;         // mismatches listed per memory
localparam logic [KZ_NUM_MEMS-1:0] TmValidMask   = 16'h0141;  // given a solution by a raw run
localparam logic [KZ_NUM_MEMS-1:0] TmSmallMask   = 16'hDF7D;  // up to 4,096 words
localparam logic [KZ_NUM_MEMS-1:0] TmMixedMask   = 16'h4C89;  // 64 to 8,192 words
localparam int unsigned            TmBudget      = 8;
localparam int unsigned            TmTimedMem    = 2;
localparam int unsigned            TmTargetSlack = 100;
localparam logic [KZ_NUM_MEMS-1:0] TmModelMask   = 16'h4125;
localparam int unsigned            TmModelDepth  = 4096;

// APB fields of transparent runs
localparam logic [KZ_APB_ADDR_W-1:0] TmRegContentLost     = 12'h040;
localparam int unsigned              TmSetupTransparent   = 7;
localparam int unsigned              TmStatusTransparent  = 29;
localparam int unsigned              TmStatusAbortPending = 30;
localparam int unsigned              TmStatusContentRisk  = 31;
localparam int unsigned              TmOwnedApb           = 16;
// verilog_format: on

kz_ref_tm_model         tm_model;
logic [KZ_NUM_MEMS-1:0] tm_owned;
logic [KZ_NUM_MEMS-1:0] tm_valid;

// -----------------------------------------------------------------------------
// Pin watch
// -----------------------------------------------------------------------------
// Every access of a run memory, on any of its ports, is compared with the
// model in order, and its cycle is compared with the model's issue cycle
// counted from the first access of the run. A transparent write must find
// content_risk_o high.
bit                     tm_watch;
logic [KZ_NUM_MEMS-1:0] tm_watch_mask;
int unsigned            tm_seen[KZ_NUM_MEMS];
bit                     tm_broken[KZ_NUM_MEMS];
bit                     tm_late[KZ_NUM_MEMS];
longint                 tm_first_cycle;
int unsigned            tm_risk_misses;

initial tm_watch = 1'b0;

function automatic void tm_observe(input int unsigned mem, input int unsigned port);
  kz_tm_access_t    want;
  kz_mem_port_req_t req;
  kz_ref_word_t  data_bits;
  int unsigned   index;
  longint        offset;
  bit            same;

  if (tm_broken[mem]) return;
  req       = mp_pins(mem, port);
  index     = tm_seen[mem];
  data_bits = kz_ref_low_bits(int'(MEM_CFG[mem].width));
  tm_seen[mem]++;
  if (tm_first_cycle < 0) tm_first_cycle = longint'(clk_cycles);
  offset = longint'(clk_cycles) - tm_first_cycle;

  if (index >= tm_model.accesses[mem].size()) begin
    error($sformatf(
          "tm pins: mem %0d access %0d at offset %0d is extra (port %0d we=%b addr=0x%0h)",
          mem,
          index,
          offset,
          port,
          req.we,
          req.addr
          ));
    tm_broken[mem] = 1'b1;
    return;
  end
  want = tm_model.accesses[mem][index];

  same = port == want.port && req.we === want.write && req.addr === want.addr &&
      mem_req[mem].raw === 1'b0 && req.spare_row === 1'b0;
  if (want.write) begin
    same &= (req.wmask & data_bits) === kz_ref_word_t'(want.mask);
    same &= ((req.wdata ^ kz_ref_word_t'(want.data)) & kz_ref_word_t'(want.mask)) === '0;
  end
  if (!same) begin
    error($sformatf(
          {
            "tm pins: mem %0d access %0d seen port %0d we=%b addr=0x%0h raw=%b spare_row=%b ",
            "wdata=0x%0h wmask=0x%0h, expected port %0d we=%b addr=0x%0h wdata=0x%0h wmask=0x%0h"
          },
          mem,
          index,
          port,
          req.we,
          req.addr,
          mem_req[mem].raw,
          req.spare_row,
          req.wdata & data_bits,
          req.wmask & data_bits,
          want.port,
          want.write,
          want.addr,
          want.data,
          want.mask
          ));
    tm_broken[mem] = 1'b1;
    return;
  end

  if (!tm_late[mem] && offset != longint'(want.cycle)) begin
    error($sformatf(
          "tm pins: mem %0d access %0d (%s 0x%0h) at cycle %0d of the run, expected %0d",
          mem,
          index,
          want.write ? "write" : "read",
          want.addr,
          offset,
          want.cycle
          ));
    tm_late[mem] = 1'b1;
  end

  if (want.write && content_risk !== 1'b1) begin
    tm_risk_misses++;
    if (tm_risk_misses <= TmReports) begin
      error($sformatf(
            "tm pins: mem %0d write %0d at cycle %0d with content_risk_o=%b",
            mem,
            index,
            offset,
            content_risk
            ));
    end
  end
endfunction

always @(posedge clk_i) begin
  if (tm_watch) begin
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (!tm_watch_mask[mem]) continue;
      for (int unsigned port = 0; port < KZ_PORTS_MAX; port++) begin
        if (mp_pins(mem, port).ce === 1'b1) tm_observe(mem, port);
      end
    end
  end
end

function automatic void tm_arm(input logic [KZ_NUM_MEMS-1:0] mask);
  foreach (tm_seen[mem]) begin
    tm_seen[mem]   = 0;
    tm_broken[mem] = 1'b0;
    tm_late[mem]   = 1'b0;
  end
  tm_first_cycle = -1;
  tm_risk_misses = 0;
  tm_watch_mask  = mask;
  tm_watch       = 1'b1;
endfunction

function automatic void tm_disarm(input string label);
  tm_watch = 1'b0;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (tm_watch_mask[mem] && !tm_broken[mem] && tm_seen[mem] < tm_model.accesses[mem].size()) begin
      error($sformatf(
            "%s: mem %0d saw %0d of %0d accesses",
            label,
            mem,
            tm_seen[mem],
            tm_model.accesses[mem].size()
            ));
    end
  end
  if (tm_risk_misses > TmReports) begin
    error($sformatf("%s: %0d writes with content_risk_o low", label, tm_risk_misses));
  end
endfunction

// -----------------------------------------------------------------------------
// Setup and model
// -----------------------------------------------------------------------------
function automatic kz_setup_t tm_setup(input logic [KZ_NUM_MEMS-1:0] mask, input int unsigned alg);
  kz_setup_t setup;
  setup             = march_setup(mask, alg, 4'b0001, 1'b0);
  setup.transparent = 1'b1;
  return setup;
endfunction

task automatic tm_begin();
  /* verilator no_inline_task */
  if (!kz_func_state.present) end_test("kz_func_monitor is not instantiated");
  tm_model                  = new(MEM_CFG);
  tm_owned                  = '0;
  tm_valid                  = '0;
  kz_func_state.run_mask    = '0;
  kz_func_state.owned       = '0;
  kz_func_state.owned_known = 1'b1;
endtask

task automatic tm_add_fault(input int unsigned mem, input kz_fault_t fault);
  /* verilator no_inline_task */
  add_fault(mem, fault);
  tm_model.add_fault(mem, fault);
endtask

// Random words in the memories, and the same words in the model
task automatic tm_fill(input logic [KZ_NUM_MEMS-1:0] mask);
  /* verilator no_inline_task */
  tm_fill_random(mask);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!mask[mem]) continue;
    for (int unsigned addr = 0; addr < tm_model.depth(mem); addr++) begin
      tm_model.preload(mem, addr, mem_peek(mem, addr));
    end
  end
endtask

// Every word of one memory against the model's final content
function automatic void tm_check_model_content(input string label, input int unsigned mem);
  kz_ref_word_t seen;
  kz_ref_word_t expected;
  int unsigned  differ;
  differ = 0;
  for (int unsigned addr = 0; addr < tm_model.depth(mem); addr++) begin
    seen     = mem_peek(mem, addr);
    expected = tm_model.content(mem, addr);
    if (seen === expected) continue;
    differ++;
    if (differ <= TmReports) begin
      error($sformatf(
            "%s: mem %0d word 0x%0h holds 0x%0h, the model 0x%0h", label, mem, addr, seen, expected
            ));
    end
  end
  if (differ > TmReports)
    error($sformatf("%s: mem %0d differs from the model in %0d words", label, mem, differ));
endfunction

// -----------------------------------------------------------------------------
// Runs through the WSP
// -----------------------------------------------------------------------------
task automatic tm_wait_done(input string label, input longint unsigned limit,
                            output kz_status_t status);
  /* verilator no_inline_task */
  kz_status_t      peek;
  kz_record_t      records[$];
  longint unsigned start;
  start = clk_cycles;
  u_wsp.idle(KZ_TB_STATUS_AGE + 2);
  forever begin
    u_wsp.peek_status(TmPeekBits, peek);
    if (peek.records_waiting) u_wsp.drain_records(records, MarchDrainMax);
    else if (!peek.busy && peek.done) break;
    else if (clk_cycles - start > limit) begin
      error($sformatf("%s: not done after %0d cycles", label, clk_cycles - start));
      break;
    end else u_wsp.idle(TmPollGap);
  end
  u_wsp.read_status(status);
  foreach (records[i]) begin
    error($sformatf("%s: record written by a transparent run: %s", label, kz_record_str(records[i])
          ));
  end
endtask

// A raw MATS+ without faults gives the memories of the mask a valid solution
task automatic tm_set_valid(input logic [KZ_NUM_MEMS-1:0] mask);
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  setup                     = march_setup(mask, 2, 4'b0001, 1'b0);
  setup.raw                 = 1'b1;
  kz_func_state.owned_known = 1'b0;
  kz_func_state.run_mask    = mask | tm_owned;
  u_wsp.write_setup(setup);
  u_wsp.run_cmd(KZ_CMD_RUN);
  tm_wait_done("raw run", 1_000_000, status);
  tm_owned                  = tm_owned | mask;
  tm_valid                  = tm_valid | mask;
  kz_func_state.run_mask    = '0;
  kz_func_state.owned       = tm_owned;
  kz_func_state.owned_known = 1'b1;
  check(status.go && (status.solution_valid & mask) == mask, $sformatf(
        "raw run: go=%b solution_valid 0x%04h, expected 0x%04h set",
        status.go,
        status.solution_valid,
        mask
        ));
endtask

function automatic void tm_check_status(input string label, input kz_setup_t setup,
                                        input kz_status_t status);
  longint unsigned limit;
  limit = tm_model.run_limit();
  check(!status.busy && status.done, $sformatf("%s: not done (%s)", label, kz_status_str(status)));
  check(status.go == tm_model.go, $sformatf("%s: go %b, expected %b", label, status.go, tm_model.go
        ));
  check(!status.aborted && !status.stopped, $sformatf(
        "%s: aborted %b stopped %b", label, status.aborted, status.stopped));
  check(status.fail_mask == tm_model.fail_mask, $sformatf(
        "%s: fail_mask 0x%04h, expected 0x%04h", label, status.fail_mask, tm_model.fail_mask));
  check(
      status.content_lost == tm_model.content_lost, $sformatf(
      "%s: content_lost 0x%04h, expected 0x%04h", label, status.content_lost, tm_model.content_lost
      ));
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    check(status.fail_count[mem] == '0, $sformatf(
          "%s: mem %0d fail_count %0d", label, mem, status.fail_count[mem]));
  end
  check(status.record_count == 0 && !status.records_waiting, $sformatf(
        "%s: %0d records in the FIFO", label, status.record_count));
  check(!status.frozen && status.frozen_cycles == '0 && status.stop_point == '0, $sformatf(
        "%s: frozen=%b frozen_cycles=%0d stop_point=0x%0h",
        label,
        status.frozen,
        status.frozen_cycles,
        status.stop_point
        ));
  check(status.pause_cycles == '0, $sformatf("%s: pause_cycles %0d", label, status.pause_cycles));
  check(status.transparent && !status.abort_pending && !status.content_risk, $sformatf(
        "%s: transparent=%b abort_pending=%b content_risk=%b",
        label,
        status.transparent,
        status.abort_pending,
        status.content_risk
        ));
  check(content_risk === 1'b0, $sformatf("%s: content_risk_o=%b after the run", label, content_risk
        ));
  check(status.solution_valid == (tm_valid & ~setup.mem_mask), $sformatf(
        "%s: solution_valid 0x%04h, expected 0x%04h",
        label,
        status.solution_valid,
        tm_valid & ~setup.mem_mask
        ));
  check(status.errors == '0, $sformatf("%s: errors 0x%04h", label, status.errors));
  check(status.owned == tm_owned, $sformatf(
        "%s: owned 0x%04h, expected 0x%04h", label, status.owned, tm_owned));
  check(int'(status.session_count) == tm_model.sessions.size(), $sformatf(
        "%s: session_count %0d, planned %0d", label, status.session_count, tm_model.sessions.size()
        ));
  check(int'(status.session) == tm_model.sessions.size() - 1, $sformatf(
        "%s: last session %0d, planned %0d", label, status.session, tm_model.sessions.size() - 1));
  check(longint'(status.run_cycles) >= longint'(tm_model.issue_cycles), $sformatf(
        "%s: run_cycles %0d below the %0d issue cycles",
        label,
        status.run_cycles,
        tm_model.issue_cycles
        ));
  check(longint'(status.run_cycles) <= longint'(limit), $sformatf(
        "%s: run_cycles %0d above %0d", label, status.run_cycles, limit));
  check(tm_model.unknown_reads == 0, $sformatf(
        "%s: the model read %0d words of unknown content", label, tm_model.unknown_reads));
endfunction

task automatic tm_check_diag(input string label);
  /* verilator no_inline_task */
  bit         valid;
  kz_record_t record;
  u_wsp.read_record(valid, record);
  check(!valid, $sformatf("%s: KZ_DIAG holds a record: %s", label, kz_record_str(record)));
endtask

// Predicts, runs and checks one transparent run. The memories of the run
// that pass must hold their snapshot, the failing ones the model's words.
task automatic tm_run(input string label, input kz_setup_t setup, output kz_status_t status);
  /* verilator no_inline_task */
  tm_model.run(setup);
  if (tm_model.refused) begin
    error($sformatf("%s: the model refuses the setup", label));
    return;
  end
  tm_valid &= ~setup.mem_mask;
  tm_arm(setup.mem_mask);
  kz_func_state.owned_known = 1'b0;
  kz_func_state.run_mask    = setup.mem_mask | tm_owned;
  u_wsp.write_setup(setup);
  u_wsp.run_cmd(KZ_CMD_RUN);
  tm_wait_done(label, tm_model.run_limit() + TmDoneMargin, status);
  tm_disarm(label);
  tm_owned                  = tm_owned | setup.mem_mask;
  kz_func_state.run_mask    = '0;
  kz_func_state.owned       = tm_owned;
  kz_func_state.owned_known = 1'b1;

  tm_check_status(label, setup, status);
  tm_check_diag(label);
  tm_check_content(setup.mem_mask & ~tm_model.fail_mask, label);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (tm_model.fail_mask[mem]) tm_check_model_content(label, mem);
  end
  $display("%t %s: run_cycles=%0d bound=%0d sessions=%0d fail_mask=0x%04h go=%b", $realtime, label,
           status.run_cycles, tm_model.run_limit(), status.session_count, status.fail_mask,
           status.go);
endtask

// -----------------------------------------------------------------------------
// Model self-test
// -----------------------------------------------------------------------------
function automatic void tm_expect(input string what, input longint seen, input longint expected);
  if (seen != expected) error($sformatf("tm model %s: %0d, expected %0d", what, seen, expected));
endfunction

function automatic void tm_expect_sig(input string what, input kz_tm_sig_t seen,
                                      input kz_tm_sig_t expected);
  if (seen != expected) begin
    error($sformatf("tm model %s: 0x%0h, expected 0x%0h", what, seen, expected));
  end
endfunction

// Random words in the model only
function automatic void tm_model_fill(input kz_ref_tm_model model,
                                      input logic [KZ_NUM_MEMS-1:0] mask);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!mask[mem]) continue;
    for (int unsigned addr = 0; addr < model.depth(mem); addr++) begin
      model.preload(mem, addr, tm_random_word(mem));
    end
  end
endfunction

task automatic tm_model_selftest();
  /* verilator no_inline_task */
  int unsigned            n = TmModelDepth;
  kz_ref_tm_model         model;
  kz_tm_elem_t            elements[$];
  kz_tm_sig_t             state;
  kz_tm_sig_t             left;
  kz_tm_sig_t             right;
  kz_ref_word_t           words    [KZ_NUM_MEMS][];
  kz_ref_word_t           data;
  kz_setup_t              setup;
  logic [KZ_NUM_MEMS-1:0] planned  [$];
  int unsigned            reads    [4] = '{5, 2, 17, 6};
  int unsigned            predict  [4] = '{5, 2, 17, 6};
  int unsigned            test     [4] = '{25, 12, 41, 18};
  int unsigned            ops      [4] = '{9, 4, 25, 10};
  logic [KZ_NUM_MEMS-1:0] example  [7] = '{16'h0007, 16'h0038, 16'h01C0, 16'h0E00, 16'hF000,
                                            16'h4861, 16'h4000};
  int unsigned            passes   [KZ_NUM_MEMS];
  int unsigned            later_depths;

  // Polynomial table against the shared package
  for (int unsigned width = KZ_TM_SIG_MIN; width <= KZ_TM_SIG_W; width++) begin
    tm_expect_sig($sformatf("polynomial %0d", width), kz_tm_poly(width),
                  kz_tm_sig_t'(kz_misr_pkg::kz_misr_poly(width)));
  end

  // Single steps
  tm_expect_sig("step 32 feedback", kz_tm_sig_step(32'h8000_0000, 32, '0), 32'h0040_0007);
  tm_expect_sig("step 32 shift", kz_tm_sig_step(32'h0000_0001, 32, 'h5), 32'h0000_0007);
  tm_expect_sig("step 72 feedback", kz_tm_sig_step(72'h80_0000_0000_0000_0000, 72, '0),
                72'h80_0000_0000_0000_0013);
  tm_expect_sig("step 40 data", kz_tm_sig_step('0, 40, 'hFF_FFFF_FFFF), 40'hFF_FFFF_FFFF);

  // Linear over the data words
  left  = '0;
  right = '0;
  state = '0;
  for (int i = 0; i < 200; i++) begin
    kz_ref_word_t a;
    kz_ref_word_t b;
    a     = kz_ref_word_t'({$urandom(), $urandom()}) & kz_ref_low_bits(36);
    b     = kz_ref_word_t'({$urandom(), $urandom()}) & kz_ref_low_bits(36);
    left  = kz_tm_sig_step(left, 36, a);
    right = kz_tm_sig_step(right, 36, b);
    state = kz_tm_sig_step(state, 36, a ^ b);
  end
  tm_expect_sig("linearity", left ^ right, state);

  // Lane words
  tm_expect("D(10) width 12", kz_tm_lane_word(MEM_CFG[15], 2'b01), 'h0FF);
  tm_expect("D(01) width 24", kz_tm_lane_word(MEM_CFG[8], 2'b10), 'h00FF00);
  tm_expect("R10 polarity", kz_tm_read_pol(KZ_UOP_R10), 2'b01);
  tm_expect("R01 polarity", kz_tm_read_pol(KZ_UOP_R01), 2'b10);
  tm_expect("W0O lanes", kz_tm_write_lanes(KZ_UOP_W0O), 2'b10);

  // Programs and issue cycles of a pass over 4,096 words
  for (int unsigned alg = 1; alg <= 4; alg++) begin
    int unsigned total;
    kz_tm_program(alg, elements);
    total = 0;
    foreach (elements[e]) total += elements[e].reads;
    tm_expect($sformatf("alg %0d reads per address", alg), total, reads[alg-1]);
    tm_expect($sformatf("alg %0d prediction", alg), kz_tm_predict_cycles(elements, n),
              predict[alg-1] * n);
    tm_expect($sformatf("alg %0d test", alg), kz_tm_test_cycles(elements, n), test[alg-1] * n);
    tm_expect($sformatf("alg %0d first element", alg), elements[0].pc, 1);
    total = 0;
    foreach (elements[e]) total += elements[e].count;
    tm_expect($sformatf("alg %0d operations per address", alg), total, ops[alg-1]);
  end

  // Start checks
  tm_expect("setup ok", kz_tm_setup_ok(tm_setup(16'h0001, 1)), 1);
  setup        = tm_setup(16'h0001, 4);
  setup.bg_set = 4'b0000;
  tm_expect("bg_set 0", kz_tm_setup_ok(setup), 1);
  setup.bg_set = 4'b0010;
  tm_expect("bg_set 2", kz_tm_setup_ok(setup), 0);
  tm_expect("alg 0", kz_tm_setup_ok(tm_setup(16'h0001, 0)), 0);
  tm_expect("alg 5", kz_tm_setup_ok(tm_setup(16'h0001, 5)), 0);
  setup     = tm_setup(16'h0001, 1);
  setup.raw = 1'b1;
  tm_expect("raw", kz_tm_setup_ok(setup), 0);
  setup              = tm_setup(16'h0001, 1);
  setup.spare_region = 1'b1;
  tm_expect("spare region", kz_tm_setup_ok(setup), 0);
  setup           = tm_setup(16'h0001, 1);
  setup.record_en = 1'b1;
  tm_expect("record_en", kz_tm_setup_ok(setup), 0);
  setup           = tm_setup(16'h0001, 1);
  setup.stop_mode = KZ_STOP_FIRST;
  tm_expect("stop_mode", kz_tm_setup_ok(setup), 0);

  // Session plan of the specification's example, pass 1 of memories 0, 5,
  // 6, 11 and 14 and pass 2 of memory 14 last
  model = new(KZ_DEFAULT_CFG);
  setup = tm_setup('1, 1);
  setup.budget = KZ_BUDGET_W'(TmBudget);
  model.plan_sessions(setup.mem_mask, model.session_cap(setup), planned);
  tm_expect("example sessions", planned.size(), 7);
  foreach (planned[i]) begin
    if (i < 7) tm_expect($sformatf("example session %0d", i), planned[i], example[i]);
  end
  setup.budget = '0;
  model.plan_sessions(setup.mem_mask, model.session_cap(setup), planned);
  tm_expect("default budget sessions", planned.size(), 3);

  // Memories 0, 5 and 14 of the mask run a second pass over 512 words at
  // most, and memory 14 a third pass over its 256 words
  foreach (passes[mem]) passes[mem] = mp_passes(mem);
  later_depths = 512 + 256;

  // Fault-free runs keep every word and give equal signatures
  model.check_restore = 1'b1;
  tm_model_fill(model, TmModelMask);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!TmModelMask[mem]) continue;
    words[mem] = new[model.depth(mem)];
    foreach (words[mem][addr]) words[mem][addr] = model.content(mem, addr);
  end
  for (int unsigned alg = 1; alg <= 4; alg++) begin
    model.run(tm_setup(TmModelMask, alg));
    tm_expect($sformatf("alg %0d clean go", alg), model.go, 1);
    tm_expect($sformatf("alg %0d clean fail_mask", alg), model.fail_mask, 0);
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (!TmModelMask[mem]) continue;
      tm_expect($sformatf("alg %0d mem %0d restore points", alg, mem), model.restore_misses[mem],
                0);
      tm_expect($sformatf("alg %0d mem %0d accesses", alg, mem), model.accesses[mem].size(),
                passes[mem] * model.depth(mem) * (reads[alg-1] + ops[alg-1]));
      foreach (words[mem][addr]) begin
        if (model.content(mem, addr) != words[mem][addr]) begin
          error($sformatf("tm model alg %0d: mem %0d word 0x%0h changed", alg, mem, addr));
          break;
        end
      end
    end
    tm_expect($sformatf("alg %0d issue cycles", alg), model.issue_cycles,
              (predict[alg-1] + test[alg-1]) * (n + later_depths));
    tm_expect($sformatf("alg %0d bound", alg), model.run_limit(),
              (predict[alg-1] + test[alg-1]) * (n + later_depths) + 12 * 3 - 6 + 40);
  end

  // Issue cycles of a single March C- session: the test pass begins 6
  // cycles after the last prediction read, and B cycles follow each first read
  model.run(tm_setup(16'h0004, 1));
  tm_expect("first test op", model.accesses[2][5*n].cycle, 5 * n + 5);
  tm_expect("first write", model.accesses[2][5*n+1].cycle, 5 * n + 10);
  tm_expect("second read", model.accesses[2][5*n+2].cycle, 5 * n + 11);
  tm_expect("last op", model.accesses[2][14*n-1].cycle, 30 * n + 4);
  tm_expect("4,096 words bound", model.run_limit(), 30 * n + 46);
  tm_expect("second read addr", model.accesses[2][5*n+2].addr, 1);
  tm_expect("down element addr", model.accesses[2][5*n+4*n].addr, n - 1);

  // Transparent writes: element 1 of March C- writes the inverse back
  data = model.content(2, 0) ^ kz_ref_low_bits(16);
  tm_expect("W1 data", model.accesses[2][5*n+1].data, data & kz_ref_low_bits(16));
  tm_expect("W1 mask", model.accesses[2][5*n+1].mask, 'hFFFF);

  // Stuck-at and transition faults always fail, and the other memories pass
  model.check_restore = 1'b0;
  model.add_fault(2, kz_stuck_at(kz_cell(1'b0, 'h7A3, 9), 1'b1));
  model.add_fault(5, kz_transition(kz_cell(1'b0, 'h1F0, 31), 1'b0));
  for (int unsigned alg = 1; alg <= 4; alg++) begin
    model.run(tm_setup(TmModelMask, alg));
    tm_expect($sformatf("alg %0d faults fail_mask", alg), model.fail_mask, 16'h0024);
    tm_expect($sformatf("alg %0d faults go", alg), model.go, 0);
    if (model.signature[2] == model.predicted[2]) error("tm model: equal signatures with a fault");
  end
  tm_expect("content_lost", model.content_lost, 16'h0024);

  // Fast-row order visits every address once per element
  model.clear_faults();
  setup       = tm_setup(16'h0004, 2);
  setup.order = KZ_ORDER_FAST_ROW;
  model.run(setup);
  tm_expect("fast row go", model.go, 1);
  tm_expect("fast row step 1", model.accesses[2][1].addr, 4);
  tm_expect("fast row step 1024", model.accesses[2][1024].addr, 1);
endtask

// -----------------------------------------------------------------------------
// Algorithms on all memories
// -----------------------------------------------------------------------------
task automatic tm_alg_all(input string label, input int unsigned alg);
  /* verilator no_inline_task */
  kz_status_t status;
  tm_set_valid(TmValidMask);
  tm_fill('1);
  tm_run(label, tm_setup('1, alg), status);
  check(status.go && status.fail_mask == '0 && status.content_lost == '0, $sformatf(
        "%s: a fault-free cluster failed (%s)", label, kz_status_str(status)));
endtask

// -----------------------------------------------------------------------------
// One fault on one memory
// -----------------------------------------------------------------------------
// The fault is placed before the fill, so that a stuck cell holds its value
// in the snapshot. Every memory is filled, and those outside the run must
// keep their words too.
task automatic tm_fault(input string label, input int unsigned mem, input kz_fault_t fault,
                        input int unsigned alg);
  /* verilator no_inline_task */
  kz_status_t status;
  tm_add_fault(mem, fault);
  tm_fill('1);
  tm_run(label, tm_setup(TmSmallMask, alg), status);
  check(tm_model.fail_mask == (KZ_NUM_MEMS'(1) << mem), $sformatf(
        "%s: the model predicts fail_mask 0x%04h", label, tm_model.fail_mask));
  if (tm_model.fail_mask[mem]) begin
    check(status.content_lost[mem], $sformatf("%s: content_lost not set for mem %0d", label, mem));
  end
  tm_check_content(~TmSmallMask, {label, " outside the run"});
endtask

task automatic tm_fault_stuck();
  /* verilator no_inline_task */
  tm_fault("stuck-at", 2, kz_stuck_at(kz_cell(1'b0, 'h7A3, 9), 1'b1), 1);
endtask

task automatic tm_fault_transition();
  /* verilator no_inline_task */
  tm_fault("transition", 5, kz_transition(kz_cell(1'b0, 'h1F0, 31), 1'b0), 1);
endtask

// The victim lies above the aggressor, so one of the two rising writes of
// the aggressor finds the victim at 1 whatever the content
task automatic tm_fault_coupling();
  /* verilator no_inline_task */
  kz_fault_t fault;
  fault = kz_coupling(kz_cell(1'b0, 'h10, 4), 1'b1, kz_cell(1'b0, 'h52, 5), 1'b0);
  tm_fault("coupling", 8, fault, 1);
endtask

task automatic tm_fault_decoder();
  /* verilator no_inline_task */
  tm_fault("decoder", 14, kz_decoder(1'b0, 'h10, 'h91), 1);
endtask

task automatic tm_fault_disturb();
  /* verilator no_inline_task */
  tm_fault("read disturb", 3, kz_read_disturb(kz_cell(1'b0, 'h2C4, 61)), 3);
endtask

// -----------------------------------------------------------------------------
// Mixed session, sessions under a budget and the cycle target
// -----------------------------------------------------------------------------
task automatic tm_mixed_session();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  tm_set_valid(TmValidMask);
  tm_fill('1);
  setup       = tm_setup(TmMixedMask, 4);
  setup.order = KZ_ORDER_FAST_ROW;
  tm_run("mixed session", setup, status);
  check(status.go && int'(status.session_count) == tm_model.sessions.size(), $sformatf(
        "mixed session: %s, session_count %0d, the model plans %0d",
        kz_status_str(
            status
        ),
        status.session_count,
        tm_model.sessions.size()
        ));
  tm_check_content(~TmMixedMask, "mixed session outside the run");
endtask

task automatic tm_sessions_budget();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  tm_set_valid(TmValidMask);
  tm_fill('1);
  setup        = tm_setup(TmSmallMask, 2);
  setup.budget = KZ_BUDGET_W'(TmBudget);
  tm_run("sessions", setup, status);
  check(tm_model.sessions.size() == 6, $sformatf(
        "sessions: the model plans %0d sessions", tm_model.sessions.size()));
  check(status.go, $sformatf("sessions: %s", kz_status_str(status)));
  tm_check_content('1, "sessions, every memory");
endtask

task automatic tm_cminus_4096_time();
  /* verilator no_inline_task */
  kz_status_t      status;
  longint unsigned depth;
  tm_fill('1);
  tm_run("march c- mem 2", tm_setup(KZ_NUM_MEMS'(1) << TmTimedMem, 1), status);
  depth = tm_model.depth(TmTimedMem);
  $display("tm_cminus_4096_time: run_cycles %0d", status.run_cycles);
  check(tm_model.run_limit() == 30 * depth + 46, $sformatf(
        "tm_cminus_4096_time: model bound %0d", tm_model.run_limit()));
  march_target("tm_cminus_4096_time", status.run_cycles, 30 * depth + TmTargetSlack);
  tm_check_content('1, "march c- mem 2, every memory");
endtask

// -----------------------------------------------------------------------------
// Firmware flow through APB
// -----------------------------------------------------------------------------
task automatic tm_apb_flow();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  apb_word_t       word;
  apb_word_t       setup_word;
  bit              ended;
  bit              passed;
  longint unsigned start;
  longint unsigned limit;

  if (kz_dpi_header_present() == 0) end_test("kz_regs.h was not compiled into the testbench");
  u_apb.set_gap(0, ApbGapMax);
  tm_fill('1);
  setup = tm_setup(TmSmallMask, 1);
  tm_model.run(setup);
  check(!tm_model.refused, "apb flow: the model refuses the setup");

  // Setup, interrupt enable and start
  apb_store("apb flow", apb_reg("IRQ_ENABLE"), apb_mask("IRQ_DONE"));
  setup_word = apb_put("SETUP_BG_SET", 1) | (apb_word_t'(1) << TmSetupTransparent);
  apb_store("apb flow", apb_reg("SETUP"), setup_word);
  apb_store("apb flow", apb_reg("PAUSE"), '0);
  apb_store("apb flow", apb_reg("STOP_COUNT"), '0);
  tm_arm(setup.mem_mask);
  kz_func_state.owned_known = 1'b0;
  kz_func_state.run_mask    = setup.mem_mask;
  apb_store("apb flow", apb_reg("CTRL"), apb_ctrl(setup.mem_mask, 1, "START"));

  // Done interrupt
  start = clk_cycles;
  limit = tm_model.run_limit() + TmDoneMargin;
  while (irq !== 1'b1 && clk_cycles - start < limit) @(posedge clk_i);
  check(irq === 1'b1, $sformatf("apb flow: no interrupt within %0d cycles", limit));
  tm_disarm("apb flow");
  tm_owned                  = setup.mem_mask;
  kz_func_state.run_mask    = '0;
  kz_func_state.owned       = tm_owned;
  kz_func_state.owned_known = 1'b1;

  // Results
  apb_load("apb flow", apb_reg("IRQ_STATUS"), word);
  check(word == apb_mask("IRQ_DONE"), $sformatf("apb flow: IRQ_STATUS 0x%08h", word));
  apb_load("apb flow", apb_reg("STATUS"), word);
  ended  = !apb_flag("STATUS_BUSY", word) && apb_flag("STATUS_DONE", word);
  passed = apb_flag("STATUS_GO", word) && !apb_flag("STATUS_ABORTED", word);
  check(ended && passed && !apb_flag("STATUS_STOPPED", word), $sformatf(
        "apb flow: STATUS 0x%08h", word));
  check(word[TmStatusTransparent] && !word[TmStatusAbortPending], $sformatf(
        "apb flow: STATUS 0x%08h, transparent and abort_pending", word));
  check(!word[TmStatusContentRisk], $sformatf("apb flow: STATUS 0x%08h, content_risk", word));
  check(apb_get("STATUS_SESSION_COUNT", word) == tm_model.sessions.size(), $sformatf(
        "apb flow: session_count %0d", apb_get("STATUS_SESSION_COUNT", word)));
  check(apb_get("STATUS_RECORD_COUNT", word) == 0, $sformatf("apb flow: STATUS 0x%08h", word));
  apb_load("apb flow", apb_reg("FAIL_MASK"), word);
  check(word == '0, $sformatf("apb flow: FAIL_MASK 0x%08h", word));
  apb_load("apb flow", TmRegContentLost, word);
  check(word == '0, $sformatf("apb flow: CONTENT_LOST 0x%08h", word));
  apb_load("apb flow", apb_reg("ERRORS"), word);
  check(word == '0, $sformatf("apb flow: ERRORS 0x%08h", word));
  apb_load("apb flow", apb_reg("RUN_CYCLES"), word);
  check(word >= tm_model.issue_cycles && word <= tm_model.run_limit(), $sformatf(
        "apb flow: RUN_CYCLES %0d outside %0d to %0d",
        word,
        tm_model.issue_cycles,
        tm_model.run_limit()
        ));
  apb_load("apb flow", apb_reg("OWNED"), word);
  check(word == (apb_word_t'(setup.mem_mask) | (apb_word_t'(1) << TmOwnedApb)), $sformatf(
        "apb flow: OWNED 0x%08h", word));
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    apb_load("apb flow", apb_array("FAIL_COUNT", mem), word);
    check(word == '0, $sformatf("apb flow: FAIL_COUNT[%0d] 0x%08h", mem, word));
  end

  // Interrupt clear and release
  apb_store("apb flow", apb_reg("IRQ_STATUS"), apb_mask("IRQ_DONE"));
  wait_clk(2);
  check(irq === 1'b0, "apb flow: irq_o high after the W1C write");
  kz_func_state.owned_known = 1'b0;
  apb_store("apb flow", apb_reg("CTRL"), apb_ctrl('0, 0, "RELEASE"));
  wait_clk(ApbReleaseWait);
  tm_owned                  = '0;
  kz_func_state.owned       = '0;
  kz_func_state.owned_known = 1'b1;
  check(lock === '0, $sformatf("apb flow: lock_o 0x%04h after CTRL.release", lock));
  apb_load("apb flow", apb_reg("OWNED"), word);
  check(word == '0, $sformatf("apb flow: OWNED 0x%08h after CTRL.release", word));
  tm_check_content('1, "apb flow");
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_tm_test(input string name, output bit known);
  /* verilator no_inline_task */
  known = 1'b1;
  if (name.len() < 3 || name.substr(0, 2) != "tm_") begin
    known = 1'b0;
    return;
  end
  tm_begin();
  case (name)
    "tm_model_selftest":   tm_model_selftest();
    "tm_cminus_16":        tm_alg_all("march c- all", 1);
    "tm_mats_16":          tm_alg_all("mats+ all", 2);
    "tm_raw_16":           tm_alg_all("march raw all", 3);
    "tm_bytemask_16":      tm_alg_all("byte mask all", 4);
    "tm_fault_stuck":      tm_fault_stuck();
    "tm_fault_transition": tm_fault_transition();
    "tm_fault_coupling":   tm_fault_coupling();
    "tm_fault_decoder":    tm_fault_decoder();
    "tm_fault_disturb":    tm_fault_disturb();
    "tm_mixed_session":    tm_mixed_session();
    "tm_sessions_budget":  tm_sessions_budget();
    "tm_cminus_4096_time": tm_cminus_4096_time();
    "tm_apb_flow":         tm_apb_flow();
    default:               known = 1'b0;
  endcase
endtask

task automatic dispatch_tm(input string name, output bit known);
  /* verilator no_inline_task */
  run_tm_test(name, known);
endtask
