// =============================================================================
// fuse_tests.svh : repair register, OTP and tester flow tests
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int unsigned            FusePeekBits         = 276;      // status up to the fuse field
localparam int unsigned            FuseBusyBits         = 16;
localparam int unsigned            FusePollGap          = 20;       // WRCK cycles between polls
localparam int unsigned            FusePollLimit        = 2000;
localparam int unsigned            FuseDrainMax         = 64;
localparam int unsigned            FuseSettle           = 16;       // WRCK cycles for a command
localparam int unsigned            FuseResetEdges       = 2;        // WRCK edges ignored after WRSTN
localparam int unsigned            FuseViewWait         = 12;       // WRCK cycles, update to capture
localparam int unsigned            FuseViewTries        = 8;
localparam int unsigned            FuseFirstEdge        = 3;        // first clk_i edge out of reset
localparam int unsigned            FuseReleaseSlack     = 4;        // clk_i cycles, ready to lock_o
localparam int unsigned            FuseReadyLimit       = 200_000;  // clk_i cycles
localparam int unsigned            FuseReportLimit      = 10;
localparam int unsigned            FuseMarchCMinus      = 1;
localparam int unsigned            FuseMats             = 2;
localparam int unsigned            FuseCutAfter         = 4;        // programs before a reset
localparam int unsigned            FuseBlankLsb         = 48;       // KZ_FUSE_READ blank slot bits
localparam int unsigned            FuseReadLatencies[3] = '{1, 3, 6};
localparam logic [KZ_NUM_MEMS-1:0] FuseAllMems          = '1;
// verilog_format: on

kz_ref_pkg::kz_ref_model      fuse_march;
kz_ref_pkg::kz_ref_model      fuse_clean;
kz_ref_fuse_pkg::kz_ref_fuse  fuse_model;
logic [KZ_NUM_MEMS-1:0]       fuse_owned;
longint unsigned              fuse_ready_cycles;
longint unsigned              fuse_rise_edge;
longint unsigned              fuse_busy_low_edge;

// -----------------------------------------------------------------------------
// Repair pin watcher
// -----------------------------------------------------------------------------
// Memories in fuse_static_mask must keep the repair pins they had when the
// mask was set, because nothing may change them in that window.
logic [KZ_NUM_MEMS-1:0]       fuse_static_mask;
kz_repair_t [KZ_NUM_MEMS-1:0] fuse_static_pins;
int unsigned                  fuse_watch_errors;

initial begin
  fuse_static_mask  = '0;
  fuse_watch_errors = 0;
end

always @(posedge clk_i) begin
  for (int mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (fuse_static_mask[mem] && mem_repair[mem] !== fuse_static_pins[mem]) begin
      fuse_watch_errors++;
      if (fuse_watch_errors <= FuseReportLimit) begin
        error($sformatf(
              "mem %0d repair pins changed to %s",
              mem,
              kz_ref_fuse_pkg::kz_ref_fuse_repair_str(
                  mem_repair[mem]
              )
              ));
      end else begin
        errors++;
      end
      fuse_static_pins[mem] = mem_repair[mem];
    end
  end
end

function automatic void fuse_hold_pins(input logic [KZ_NUM_MEMS-1:0] mask);
  fuse_static_pins = mem_repair;
  fuse_static_mask = mask;
endfunction

// -----------------------------------------------------------------------------
// Serial port access
// -----------------------------------------------------------------------------
task automatic fuse_idle(input int unsigned cycles);
  /* verilator no_inline_task */
  u_wsp.idle(cycles);
endtask

task automatic fuse_write_setup(input kz_setup_t setup);
  /* verilator no_inline_task */
  u_wsp.write_setup(setup);
endtask

task automatic fuse_command(input kz_cmd_e code);
  /* verilator no_inline_task */
  u_wsp.run_cmd(code);
endtask

task automatic fuse_read_status(output kz_status_t status);
  /* verilator no_inline_task */
  u_wsp.read_status(status);
endtask

task automatic fuse_peek_status(input int unsigned bits, output kz_status_t status);
  /* verilator no_inline_task */
  u_wsp.peek_status(bits, status);
endtask

task automatic fuse_wir(input kz_wir_e code);
  /* verilator no_inline_task */
  u_wsp.wir1(code);
endtask

task automatic fuse_pgm_update();
  /* verilator no_inline_task */
  u_wsp.post_scan(1'b1, KZ_WIR_FUSE_PGM, 1, kz_scan_t'(1), 1'b1, 1'b1, 1'b0);
endtask

task automatic fuse_drain(ref kz_record_t records[$]);
  /* verilator no_inline_task */
  int unsigned previous;
  do begin
    previous = records.size();
    u_wsp.drain_records(records, FuseDrainMax);
  end while (records.size() != previous);
endtask

// Selects a view, waits the stated time and captures it, again while the
// view is not valid for that selection. A capture shifts the selection back
// in without an update.
task automatic fuse_view(input kz_view_kind_e kind, input int unsigned index,
                         output kz_view_t view);
  /* verilator no_inline_task */
  kz_wir_e     code;
  kz_view_t    request;
  int unsigned tries;
  request           = '0;
  request.sel.kind  = kind;
  request.sel.index = 8'(index);
  code              = (kind == KZ_VIEW_OTP) ? KZ_WIR_FUSE_READ : KZ_WIR_REPAIR;
  u_wsp.post_scan(1'b1, code, KZ_VIEW_W, kz_scan_t'(request), 1'b1, 1'b1, 1'b0);
  u_wsp.idle(FuseViewWait);
  tries = 0;
  do begin
    u_wsp.post_scan(1'b1, code, KZ_VIEW_W, kz_scan_t'(request), 1'b1, 1'b0, 1'b0);
    view = u_wsp.reply_data[KZ_VIEW_W-1:0];
    tries++;
  end while ((!view.valid || view.sel != request.sel) && tries < FuseViewTries);
endtask

// -----------------------------------------------------------------------------
// Setup, faults and transparency state
// -----------------------------------------------------------------------------
function automatic kz_setup_t fuse_setup(input logic [KZ_NUM_MEMS-1:0] mask,
                                         input int unsigned alg = FuseMarchCMinus,
                                         input bit raw = 1'b0, input bit spare_region = 1'b0);
  kz_setup_t setup;
  setup              = '0;
  setup.mem_mask     = mask;
  setup.alg          = KZ_ALG_W'(alg);
  setup.bg_set       = KZ_BG_CHECKER;
  setup.order        = KZ_ORDER_FAST_ROW;
  setup.record_en    = 1'b1;
  setup.raw          = raw;
  setup.spare_region = spare_region;
  setup.stop_mode    = KZ_STOP_NONE;
  return setup;
endfunction

function automatic logic [KZ_ERR_W-1:0] fuse_bit(input kz_err_e index);
  return KZ_ERR_W'(1) << index;
endfunction

function automatic void fuse_settled(input logic [KZ_NUM_MEMS-1:0] owned);
  fuse_owned                            = owned;
  kz_ref_pkg::kz_func_state.run_mask    = '0;
  kz_ref_pkg::kz_func_state.owned       = owned;
  kz_ref_pkg::kz_func_state.owned_known = 1'b1;
endfunction

function automatic void fuse_unsettled();
  kz_ref_pkg::kz_func_state.owned_known = 1'b0;
endfunction

// Both models start from the power-up contents of the memory models
function automatic void fuse_seed_contents(input kz_ref_pkg::kz_ref_model model);
  kz_ref_pkg::kz_ref_word_t test_bits;
  int unsigned              mux;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    test_bits = kz_ref_pkg::kz_ref_low_bits(kz_ref_pkg::kz_ref_test_width(MEM_CFG[mem], 1'b1));
    mux       = 1 << MEM_CFG[mem].mux_log2;
    for (int unsigned i = 0; i < (1 << MEM_CFG[mem].depth_log2); i++) begin
      model.preload(mem, 1'b0, i, kz_random_word(seed, mem, 1'b0, i) & test_bits);
    end
    for (int unsigned i = 0; i < KZ_SPARE_MAX * mux; i++) begin
      model.preload(mem, 1'b1, i, kz_random_word(seed, mem, 1'b1, i) & test_bits);
    end
  end
endfunction

// A word whose bits 0 to Cs hold 0. Every read of 1 fails on more bits than
// the memory has spare columns, so the row must take a spare row.
task automatic fuse_dead_word(input int unsigned mem, input int unsigned pin_addr);
  /* verilator no_inline_task */
  kz_fault_t fault;
  for (int unsigned b = 0; b <= int'(MEM_CFG[mem].spare_cols); b++) begin
    fault = kz_stuck_at(kz_cell(1'b0, pin_addr, b), 1'b0);
    add_fault(mem, fault);
    fuse_march.add_fault(mem, fault);
  end
  fuse_model.add_fault_row(mem, KZ_ROW_W'(pin_addr >> MEM_CFG[mem].mux_log2));
endtask

task automatic fuse_begin();
  /* verilator no_inline_task */
  if (!kz_ref_pkg::kz_op_check.present) end_test("kz_op_monitor is not instantiated");
  if (!kz_ref_pkg::kz_func_state.present) end_test("kz_func_monitor is not instantiated");
  fuse_march = new(MEM_CFG);
  fuse_clean = new(MEM_CFG);
  fuse_seed_contents(fuse_march);
  fuse_seed_contents(fuse_clean);
  fuse_model        = new(MEM_CFG);
  fuse_static_mask  = '0;
  fuse_watch_errors = 0;
  fuse_settled('0);
endtask

// -----------------------------------------------------------------------------
// Cluster geometry
// -----------------------------------------------------------------------------
function automatic int unsigned fuse_rows(input int unsigned mem);
  return 1 << (int'(MEM_CFG[mem].depth_log2) - int'(MEM_CFG[mem].mux_log2));
endfunction

// Word addresses are written for the default cluster. A smaller memory takes
// the low address bits of the same word.
function automatic int unsigned fuse_fit(input int unsigned mem, input int unsigned addr);
  return addr % (1 << MEM_CFG[mem].depth_log2);
endfunction

function automatic int unsigned fuse_row_of(input int unsigned mem, input int unsigned addr);
  return fuse_fit(mem, addr) >> MEM_CFG[mem].mux_log2;
endfunction

function automatic bit fuse_has_spares(input int unsigned mem, input int unsigned rows,
                                       input int unsigned cols);
  return int'(MEM_CFG[mem].spare_rows) >= rows && int'(MEM_CFG[mem].spare_cols) >= cols;
endfunction

// A memory with at least the given spares. The wanted memory is kept when it
// has them, else the shallowest memory outside taken is used. Callers start
// taken with every memory they name, so that no replacement lands on one.
task automatic fuse_pick(input int unsigned wanted, input int unsigned rows,
                         input int unsigned cols, inout logic [KZ_NUM_MEMS-1:0] taken,
                         output int unsigned mem);
  /* verilator no_inline_task */
  int best;
  best = -1;
  if (fuse_has_spares(wanted, rows, cols)) begin
    best = int'(wanted);
  end else begin
    for (int candidate = 0; candidate < KZ_NUM_MEMS; candidate++) begin
      if (taken[candidate] || !fuse_has_spares(candidate, rows, cols)) continue;
      if (best < 0 || MEM_CFG[candidate].depth_log2 < MEM_CFG[best].depth_log2) best = candidate;
    end
  end
  if (best < 0) begin
    end_test(
        $sformatf(
        "no memory left with %0d spare rows and %0d spare columns for mem %0d", rows, cols, wanted
        ));
  end
  mem        = best;
  taken[mem] = 1'b1;
  if (mem != wanted) $display("%t mem %0d stands in for mem %0d", $realtime, mem, wanted);
endtask

// Dead word in a picked memory, with its row
task automatic fuse_pick_dead(input int unsigned wanted, input int unsigned addr,
                              input int unsigned rows, inout logic [KZ_NUM_MEMS-1:0] taken,
                              output int unsigned mem, output int unsigned row);
  /* verilator no_inline_task */
  fuse_pick(wanted, rows, 0, taken, mem);
  fuse_dead_word(mem, fuse_fit(mem, addr));
  row = fuse_row_of(mem, addr);
endtask

// Repair chain length from the segment formula
function automatic int unsigned fuse_chain_length();
  int unsigned length;
  length = 0;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    length += int'(MEM_CFG[mem].spare_rows) *
        (int'(MEM_CFG[mem].depth_log2) - int'(MEM_CFG[mem].mux_log2) + 1);
    length += 8 * int'(MEM_CFG[mem].spare_cols);
  end
  return length;
endfunction

// -----------------------------------------------------------------------------
// Checks against the model
// -----------------------------------------------------------------------------
function automatic void fuse_check_pins(input string label);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    check(mem_repair[mem] === fuse_model.segment[mem], $sformatf(
          "%s: mem %0d repair pins %s, expected %s",
          label,
          mem,
          kz_ref_fuse_pkg::kz_ref_fuse_repair_str(
              mem_repair[mem]
          ),
          kz_ref_fuse_pkg::kz_ref_fuse_repair_str(
              fuse_model.segment[mem]
          )
          ));
  end
endfunction

function automatic void fuse_check_otp(input string label);
  int unsigned reported;
  reported = 0;
  for (int unsigned addr = 0; addr < (1 << KZ_OTP_ADDR_W); addr++) begin
    if (u_otp.peek(addr) !== fuse_model.image[addr]) begin
      if (++reported <= FuseReportLimit) begin
        error($sformatf(
              "%s: OTP word %0d is 0x%08h, expected 0x%08h",
              label,
              addr,
              u_otp.peek(
                  addr
              ),
              fuse_model.image[addr]
              ));
      end else begin
        errors++;
      end
    end
  end
endfunction

function automatic void fuse_check_status(input string label, input kz_status_t status);
  kz_fuse_status_t expected;
  expected = fuse_model.status;
  check(status.errors == fuse_model.errors, $sformatf(
        "%s: errors 0x%04h, expected 0x%04h", label, status.errors, fuse_model.errors));
  check(status.fuse == expected, $sformatf(
        "%s: fuse status %s, expected %s",
        label,
        kz_ref_fuse_pkg::kz_ref_fuse_status_str(
            status.fuse
        ),
        kz_ref_fuse_pkg::kz_ref_fuse_status_str(
            expected
        )
        ));
endfunction

// KZ_REPAIR shows the analyzer solution and the segment of each memory
task automatic fuse_check_repair_views(input string label, input logic [KZ_NUM_MEMS-1:0] mask);
  /* verilator no_inline_task */
  kz_view_t     view;
  kz_bira_sol_t solution;
  kz_repair_t   segment;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!mask[mem]) continue;
    fuse_view(KZ_VIEW_REPAIR, mem, view);
    solution = view.data[$bits(kz_bira_sol_t)-1:0];
    segment  = view.data[$bits(kz_bira_sol_t)+:$bits(kz_repair_t)];
    check(view.valid && view.sel.kind == KZ_VIEW_REPAIR && view.sel.index == 8'(mem), $sformatf(
          "%s: KZ_REPAIR view of mem %0d has valid %b kind %0d index %0d",
          label,
          mem,
          view.valid,
          view.sel.kind,
          view.sel.index
          ));
    check(solution == fuse_model.solution[mem], $sformatf(
          "%s: mem %0d solution %s, expected %s",
          label,
          mem,
          kz_ref_fuse_pkg::kz_ref_fuse_solution_str(
              solution
          ),
          kz_ref_fuse_pkg::kz_ref_fuse_solution_str(
              fuse_model.solution[mem]
          )
          ));
    check(segment == fuse_model.segment[mem], $sformatf(
          "%s: mem %0d segment %s, expected %s",
          label,
          mem,
          kz_ref_fuse_pkg::kz_ref_fuse_repair_str(
              segment
          ),
          kz_ref_fuse_pkg::kz_ref_fuse_repair_str(
              fuse_model.segment[mem]
          )
          ));
  end
endtask

// KZ_FUSE_READ returns each OTP word of the given range. A KZ_REPAIR
// selection follows, so that no OTP read for the view is left pending.
task automatic fuse_check_otp_views(input string label, input int unsigned first,
                                    input int unsigned count);
  /* verilator no_inline_task */
  kz_view_t view;
  for (int unsigned addr = first; addr < first + count; addr++) begin
    fuse_view(KZ_VIEW_OTP, addr, view);
    check(view.valid && view.sel.kind == KZ_VIEW_OTP && view.sel.index == 8'(addr), $sformatf(
          "%s: KZ_FUSE_READ view of word %0d has valid %b kind %0d index %0d",
          label,
          addr,
          view.valid,
          view.sel.kind,
          view.sel.index
          ));
    check(view.data[KZ_OTP_DATA_W-1:0] === fuse_model.image[addr], $sformatf(
          "%s: KZ_FUSE_READ word %0d is 0x%08h, expected 0x%08h",
          label,
          addr,
          view.data[KZ_OTP_DATA_W-1:0],
          fuse_model.image[addr]
          ));
    check(view.data[KZ_OTP_DATA_W+:$bits(kz_fuse_status_t)] === fuse_model.status, $sformatf(
          "%s: KZ_FUSE_READ status %s, expected %s",
          label,
          kz_ref_fuse_pkg::kz_ref_fuse_status_str(
              view.data[KZ_OTP_DATA_W+:$bits(kz_fuse_status_t)]
          ),
          kz_ref_fuse_pkg::kz_ref_fuse_status_str(
              fuse_model.status
          )
          ));
    check(
        view.data[FuseBlankLsb+:KZ_OTP_SLOTS] === fuse_model.blank_mask() &&
          view.data[KZ_VIEW_DATA_W-1:FuseBlankLsb+KZ_OTP_SLOTS] === '0,
        $sformatf(
        "%s: KZ_FUSE_READ blank slots %04b, expected %04b",
        label,
        view.data[FuseBlankLsb+:KZ_OTP_SLOTS],
        fuse_model.blank_mask()
        ));
  end
  fuse_view(KZ_VIEW_REPAIR, 0, view);
endtask

// Writes and reads back every word of each listed row in function
task automatic fuse_functional_row(input string label, input int unsigned mem,
                                   input int unsigned row);
  /* verilator no_inline_task */
  logic [KZ_DATA_W-1:0] data;
  logic [KZ_DATA_W-1:0] seen;
  int unsigned          mux;
  mux = 1 << MEM_CFG[mem].mux_log2;
  for (int unsigned column = 0; column < mux; column++) begin
    data = KZ_DATA_W'({$urandom(), $urandom(), $urandom()});
    data &= (KZ_DATA_W'(1) << MEM_CFG[mem].width) - KZ_DATA_W'(1);
    u_sys.sys_write(mem, row * mux + column, data);
    mp_sys_readback(mem, row * mux + column, seen);
    check(seen === data, $sformatf(
          "%s: mem %0d word 0x%0h read 0x%0h after writing 0x%0h",
          label,
          mem,
          row * mux + column,
          seen,
          data
          ));
  end
endtask

task automatic fuse_functional_faults(input string label);
  /* verilator no_inline_task */
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    foreach (fuse_model.fault_rows[mem][i]) begin
      fuse_functional_row(label, mem, int'(fuse_model.fault_rows[mem][i]));
    end
  end
endtask

// -----------------------------------------------------------------------------
// Runs
// -----------------------------------------------------------------------------
task automatic fuse_wait_done(ref kz_record_t records[$], output kz_status_t status);
  /* verilator no_inline_task */
  kz_status_t  peek;
  int unsigned polls;
  fuse_idle(KZ_TB_STATUS_AGE + 2);
  polls = 0;
  forever begin
    fuse_peek_status(FuseBusyBits, peek);
    if (peek.records_waiting) fuse_drain(records);
    else if (!peek.busy && peek.done) break;
    else if (++polls > FusePollLimit) break;
    else fuse_idle(FusePollGap);
  end
  check(polls <= FusePollLimit, "run still busy after the poll limit");
  fuse_drain(records);
  fuse_idle(KZ_TB_STATUS_AGE);
  fuse_read_status(status);
endtask

// Predicts, runs and checks one march. A run on repaired memories uses the
// fault-free model, because repair hides every fault of those memories.
task automatic fuse_run(input string label, input kz_setup_t setup, output kz_status_t status,
                        input bit repaired = 1'b0);
  /* verilator no_inline_task */
  kz_ref_pkg::kz_ref_model model;
  kz_record_t              records[$];
  string                   messages[$];

  model = repaired ? fuse_clean : fuse_march;
  model.run(setup);
  kz_ref_pkg::kz_op_check.arm(model);
  fuse_unsettled();
  kz_ref_pkg::kz_func_state.run_mask = setup.mem_mask;
  fuse_write_setup(setup);
  fuse_command(KZ_CMD_RUN);
  fuse_wait_done(records, status);
  fuse_settled(fuse_owned | setup.mem_mask);
  kz_ref_pkg::kz_op_check.disarm(messages);
  foreach (messages[i]) error($sformatf("%s: %s", label, messages[i]));
  fuse_model.run(setup, !model.aborted && !model.stopped);

  check(!status.busy && status.done, $sformatf("%s: not done (%s)", label, kz_status_str(status)));
  check(status.go == model.go && status.fail_mask == model.fail_mask, $sformatf(
        "%s: go %b fail_mask 0x%04h, expected go %b fail_mask 0x%04h",
        label,
        status.go,
        status.fail_mask,
        model.go,
        model.fail_mask
        ));
  check(status.owned == fuse_owned, $sformatf(
        "%s: owned 0x%04h, expected 0x%04h", label, status.owned, fuse_owned));
  check(records.size() == model.records.size(), $sformatf(
        "%s: %0d records, expected %0d", label, records.size(), model.records.size()));
  foreach (records[i]) begin
    if (i < model.records.size() && records[i] !== model.records[i]) begin
      error($sformatf(
            "%s: record %0d is %s, expected %s",
            label,
            i,
            kz_record_str(
                records[i]
            ),
            kz_record_str(
                model.records[i]
            )
            ));
      break;
    end
  end
  check(model.unknown_reads == 0, $sformatf("%s: model read unknown contents", label));
  fuse_check_status(label, status);
  $display("%t %s: run_cycles=%0d fail_mask=0x%04h records=%0d go=%b", $realtime, label,
           status.run_cycles, status.fail_mask, records.size(), status.go);
endtask

// Spare-region run, then the raw main-array run
task automatic fuse_analyze(input string label, input logic [KZ_NUM_MEMS-1:0] mask);
  /* verilator no_inline_task */
  kz_status_t status;
  fuse_run({label, " spare region"}, fuse_setup(mask, FuseMarchCMinus, 1'b1, 1'b1), status);
  fuse_run({label, " raw"}, fuse_setup(mask, FuseMarchCMinus, 1'b1, 1'b0), status);
endtask

task automatic fuse_release(input string label);
  /* verilator no_inline_task */
  kz_status_t status;
  fuse_unsettled();
  fuse_command(KZ_CMD_RELEASE);
  fuse_idle(FuseSettle);
  fuse_settled('0);
  fuse_read_status(status);
  check(status.owned == '0, $sformatf("%s: owned 0x%04h after release", label, status.owned));
endtask

// -----------------------------------------------------------------------------
// Repair commands
// -----------------------------------------------------------------------------
// Polls until no repair command is in progress and reads the status
task automatic fuse_wait_idle(input string label, output kz_status_t status);
  /* verilator no_inline_task */
  int unsigned polls;
  fuse_idle(KZ_TB_STATUS_AGE + 2);
  polls = 0;
  do begin
    fuse_peek_status(FusePeekBits, status);
    if (!status.fuse.pgm_busy) break;
    fuse_idle(FusePollGap);
  end while (
  ++polls
  < FusePollLimit);
  check(!status.fuse.pgm_busy, $sformatf("%s: FUSE_PGM still busy after %0d polls", label, polls));
  fuse_idle(KZ_TB_STATUS_AGE);
  fuse_read_status(status);
endtask

// OTP requests since the log was cleared, against the model's list
function automatic void fuse_check_ops(input string label);
  int unsigned count;
  count = u_otp.log.size();
  check(count == fuse_model.ops.size(), $sformatf(
        "%s: %0d OTP requests, expected %0d", label, count, fuse_model.ops.size()));
  foreach (u_otp.log[i]) begin
    if (i >= fuse_model.ops.size()) break;
    if (u_otp.log[i].burn != fuse_model.ops[i].burn || u_otp.log[i].addr != fuse_model.ops[i].addr ||
        u_otp.log[i].data !== fuse_model.ops[i].data) begin
      error($sformatf(
            "%s: OTP request %0d is %s of word %0d with 0x%08h, expected %s of %0d with 0x%08h",
            label,
            i,
            u_otp.log[i].burn ? "program" : "read",
            u_otp.log[i].addr,
            u_otp.log[i].data,
            fuse_model.ops[i].burn ? "program" : "read",
            fuse_model.ops[i].addr,
            fuse_model.ops[i].data
            ));
      break;
    end
  end
endfunction

task automatic fuse_program(input string label, output kz_status_t status);
  /* verilator no_inline_task */
  fuse_model.burn(fuse_owned, u_otp.stuck_blank);
  u_otp.clear_log();
  fuse_pgm_update();
  fuse_wait_idle(label, status);
  fuse_check_status(label, status);
  fuse_check_otp(label);
  fuse_check_ops(label);
  fuse_check_pins(label);
  $display("%t %s: accepted=%b pgm_slot=%0d done=%b fail=%b errors=0x%04h", $realtime, label,
           fuse_model.accepted, status.fuse.pgm_slot, status.fuse.pgm_done, status.fuse.pgm_fail,
           status.errors);
endtask

task automatic fuse_soft_repair(input string label);
  /* verilator no_inline_task */
  kz_status_t status;
  fuse_model.soft_repair(fuse_owned);
  fuse_command(KZ_CMD_SOFT_REPAIR);
  fuse_idle(FuseSettle + KZ_TB_STATUS_AGE);
  fuse_read_status(status);
  fuse_check_status(label, status);
  fuse_check_pins(label);
endtask

// -----------------------------------------------------------------------------
// Power-up
// -----------------------------------------------------------------------------
// Waits for lock_o to fall and returns the OTP model's edge count at the
// first edge with every memory released
task automatic fuse_wait_release(input string label, output longint unsigned edge_count);
  /* verilator no_inline_task */
  longint unsigned start;
  start = clk_cycles;
  forever begin
    @(posedge clk_i);
    #1;
    if (lock === '0 || clk_cycles - start > FuseReadyLimit) break;
  end
  edge_count       = u_otp.cycle;
  expect_no_access = '0;
  check(lock === '0, $sformatf(
        "%s: memories still locked after %0d cycles", label, clk_cycles - start));
endtask

// Request timing of a load that no reset interrupted. The reset ends at the
// second edge after rst_ni rises, so the loader acts first at the third, or
// later when busy was high in the cycle before. Ready follows the stated load
// time from that edge.
function automatic void fuse_check_load_timing(input string label, input longint unsigned rise_edge,
                                               input longint unsigned busy_low_edge,
                                               input longint unsigned release_edge);
  longint unsigned issue_edge;
  longint unsigned ready_edge;
  longint unsigned period;
  issue_edge = rise_edge + FuseFirstEdge;
  if (busy_low_edge > issue_edge) issue_edge = busy_low_edge;
  period = u_otp.read_cycles + kz_ref_fuse_pkg::KZ_REF_FUSE_IDLE_GAP;
  if (u_otp.log.size() == 0) return;
  check(u_otp.log[0].cycle == issue_edge + 1, $sformatf(
        "%s: first OTP read taken at edge %0d after rst_ni, expected %0d",
        label,
        u_otp.log[0].cycle - rise_edge,
        issue_edge + 1 - rise_edge
        ));
  foreach (u_otp.log[i]) begin
    if (i > 0 && u_otp.log[i].cycle != u_otp.log[i-1].cycle + period) begin
      error($sformatf(
            "%s: OTP read %0d taken %0d cycles after the one before, expected %0d",
            label,
            i,
            u_otp.log[i].cycle - u_otp.log[i-1].cycle,
            period
            ));
      break;
    end
  end
  ready_edge = issue_edge + fuse_model.load_cycles(u_otp.read_cycles);
  fuse_ready_cycles = release_edge - issue_edge;
  $display(
      "TARGET fuse_load_L%0d %0d %0d %s", u_otp.read_cycles, fuse_ready_cycles,
      fuse_model.load_cycles(u_otp.read_cycles),
      release_edge >= ready_edge && release_edge <= ready_edge + FuseReleaseSlack ? "PASS" : "MISS");
  check(release_edge >= ready_edge && release_edge <= ready_edge + FuseReleaseSlack, $sformatf(
        "%s: memories released %0d cycles after the first read was issued, the load takes %0d",
        label,
        release_edge - issue_edge,
        fuse_model.load_cycles(
            u_otp.read_cycles
        )
        ));
endfunction

// Edge count at the release of rst_ni, and the first edge after it that
// follows a cycle with OTP busy low
task automatic fuse_reset_release();
  /* verilator no_inline_task */
  fuse_rise_edge = u_otp.cycle;
  fuse_busy_low_edge = fuse_rise_edge + 1;
  while (u_otp.busy_o) begin
    @(posedge clk_i);
    #1;
    fuse_busy_low_edge = u_otp.cycle + 1;
  end
endtask

// A word of memory 0, which has no spares, written through port 0 and read
// through port 2 in the first cycles with the memories released
// verilog_format: off  Verible does not align localparam values
localparam int unsigned FuseProbeMem  = 0;
localparam int unsigned FuseProbeAddr = 9;
// verilog_format: on

task automatic fuse_first_access(input string label);
  /* verilator no_inline_task */
  logic [KZ_DATA_W-1:0] data;
  logic [KZ_DATA_W-1:0] seen;
  data = KZ_DATA_W'($urandom()) & ((KZ_DATA_W'(1) << MEM_CFG[FuseProbeMem].width) - 1);
  u_sys.sys_write(FuseProbeMem, FuseProbeAddr, data);
  mp_sys_readback(FuseProbeMem, FuseProbeAddr, seen);
  check(seen === data, $sformatf(
        "%s: first access after the release read 0x%0h, wrote 0x%0h", label, seen, data));
endtask

// Asserts rst_ni. With ramp set the array also starts its power-on busy time.
task automatic fuse_reset_start(input bit ramp = 1'b0);
  /* verilator no_inline_task */
  fuse_unsettled();
  kz_ref_pkg::kz_func_state.owned = '0;
  drive_rst_n(1'b0);
  if (ramp) u_otp.power_on();
  repeat (ResetCycles) @(negedge clk_i);
endtask

// Releases rst_ni and predicts the load
task automatic fuse_reset_end();
  /* verilator no_inline_task */
  u_otp.clear_log();
  drive_rst_n(1'b1);
  fuse_march.reset();
  fuse_clean.reset();
  fuse_model.reset();
  fuse_model.power_up();
  fuse_reset_release();
endtask

// Waits for the release and checks the load
task automatic fuse_load_finish(input string label, input bit timed = 1'b1);
  /* verilator no_inline_task */
  kz_status_t      status;
  longint unsigned release_edge;
  fuse_wait_release(label, release_edge);
  fuse_first_access(label);
  fuse_settled('0);
  fuse_check_pins(label);
  fuse_check_ops(label);
  if (timed) fuse_check_load_timing(label, fuse_rise_edge, fuse_busy_low_edge, release_edge);
  fuse_idle(KZ_TB_STATUS_AGE + 2);
  fuse_read_status(status);
  check(status.ready && status.fuse.ready, $sformatf(
        "%s: not ready (%s)", label, kz_status_str(status)));
  fuse_check_status(label, status);
  $display("%t %s: released %0d cycles after rst_ni, loaded=%b slot=%0d errors=0x%04h", $realtime,
           label, release_edge - fuse_rise_edge, status.fuse.loaded, status.fuse.loaded_slot,
           status.errors);
endtask

// rst_ni alone, then the power-up load from the OTP
task automatic fuse_power_up(input string label, input bit timed = 1'b1, input bit ramp = 1'b0);
  /* verilator no_inline_task */
  fuse_reset_start(ramp);
  fuse_reset_end();
  fuse_load_finish(label, timed);
endtask

// -----------------------------------------------------------------------------
// OTP contents
// -----------------------------------------------------------------------------
function automatic kz_repair_t fuse_row_repair(input int unsigned index, input int unsigned row);
  kz_repair_t repair;
  repair                  = '0;
  repair.row_en[index]    = 1'b1;
  repair.row_addr[index]  = KZ_ROW_W'(row);
  return repair;
endfunction

// Writes a committed record into a slot of both the array and the model
function automatic void fuse_preload_slot(input int unsigned slot,
                                          input kz_repair_t values[KZ_NUM_MEMS]);
  fuse_model.write_slot(slot, values);
  for (int unsigned i = 0; i < KZ_OTP_SLOT_WORDS; i++) begin
    u_otp.preload(slot * KZ_OTP_SLOT_WORDS + i, fuse_model.image[slot*KZ_OTP_SLOT_WORDS+i]);
  end
endfunction

function automatic void fuse_preload_word(input int unsigned addr,
                                          input kz_ref_fuse_pkg::kz_ref_otp_word_t data);
  fuse_model.image[addr] = data;
  u_otp.preload(addr, data);
endfunction

function automatic void fuse_no_repair(output kz_repair_t values[KZ_NUM_MEMS]);
  foreach (values[m]) values[m] = '0;
endfunction

// -----------------------------------------------------------------------------
// Model self-check on hand-computed values
// -----------------------------------------------------------------------------
task automatic fuse_model_selftest();
  /* verilator no_inline_task */
  kz_ref_fuse_pkg::kz_ref_otp_word_t words[$];
  kz_repair_t                        values[KZ_NUM_MEMS];
  kz_repair_t                        decoded[KZ_NUM_MEMS];
  byte unsigned                      text[$];
  byte unsigned                      bytes[$];
  kz_ref_fuse_pkg::kz_ref_fuse       model;
  kz_ref_fuse_pkg::kz_ref_slot_e     found;
  logic [KZ_NUM_MEMS-1:0]            taken;
  int unsigned                       first;
  int unsigned                       second;
  int unsigned                       index;
  longint unsigned                   load;

  // Published check value of CRC-16/CCITT-FALSE
  text = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
  check(kz_ref_fuse_pkg::kz_ref_fuse_crc_bytes(text) == 16'h29B1, "CRC of 123456789 is not 0x29B1");

  // The hand-computed record and the dropped lines below need memory 5 to have
  // 1 to 3 spare rows, at most 2 spare columns and more than 0x12 rows
  check(fuse_has_spares(5, 1, 0) && !fuse_has_spares(5, 4, 0) && !fuse_has_spares(5, 0, 3
        ) && fuse_rows(5) > 'h12, "mem 5 does not fit the hand-computed record");

  // Memory 5 with spare row 0 on row 0x12
  model = new(MEM_CFG);
  fuse_no_repair(values);
  values[5] = fuse_row_repair(0, 'h12);
  model.build_record(values, words);
  check(words.size() == 5, $sformatf("one-entry record has %0d words", words.size()));
  if (words.size() == 5) begin
    check(
        words[0] == 32'h0001_0501 && words[1] == 32'h0001_2015 && words[2] == '0 &&
          words[3] == '0 && words[4] == 32'h0000_C227,
        $sformatf(
        "one-entry record %08h %08h %08h %08h %08h",
        words[0],
        words[1],
        words[2],
        words[3],
        words[4]
        ));
  end

  // Word-wise CRC equals the byte-wise one, most significant byte first
  words.delete();
  words = '{32'h0001_0501, 32'h0001_2015, 32'h0, 32'h0};
  foreach (words[i]) for (int b = 3; b >= 0; b--) bytes.push_back(words[i][8*b+:8]);
  check(kz_ref_fuse_pkg::kz_ref_fuse_crc(words) == kz_ref_fuse_pkg::kz_ref_fuse_crc_bytes(bytes),
        "word-wise and byte-wise CRC differ");

  // Bits the memory lacks and disabled lines are dropped
  values[5].row_addr[1] = 'h3F;
  values[5].row_en[3]   = 1'b1;
  values[5].col_en      = 4'b1100;
  values[5].row_addr[0] = 14'h3FFF;
  check(model.reduce(5, values[5]) == fuse_row_repair(0, fuse_rows(5) - 1), $sformatf(
        "mem 5 reduced to %s", kz_ref_fuse_pkg::kz_ref_fuse_repair_str(model.reduce(5, values[5]))
        ));

  // Round trip through a slot, then a broken CRC and a missing commit word.
  // Spare indices above 0 are used where the memory has them.
  taken = 16'h8008;
  fuse_pick(3, 2, 2, taken, first);
  fuse_pick(15, 1, 0, taken, second);
  fuse_no_repair(values);
  index                    = (MEM_CFG[first].spare_rows > 2) ? 2 : MEM_CFG[first].spare_rows - 1;
  values[first]            = fuse_row_repair(index, 'h41 % fuse_rows(first));
  values[first].col_en[1]  = 1'b1;
  values[first].col_bit[1] = 7'(70 % kz_ref_pkg::kz_ref_test_width(MEM_CFG[first], 1'b1));
  index                    = (MEM_CFG[second].spare_rows > 1) ? 1 : 0;
  values[second]           = fuse_row_repair(index, 'h9 % fuse_rows(second));
  model.write_slot(2, values);
  found = model.read_slot(2, decoded);
  check(found == kz_ref_fuse_pkg::KZ_REF_SLOT_GOOD && decoded == values,
        "slot 2 did not read back");
  model.image[2*KZ_OTP_SLOT_WORDS+7] ^= 32'h0000_0001;
  check(model.read_slot(2, decoded) == kz_ref_fuse_pkg::KZ_REF_SLOT_BAD, "bad CRC not found");
  model.image[2*KZ_OTP_SLOT_WORDS+KZ_OTP_SLOT_WORDS-1] = '0;
  check(model.read_slot(2, decoded) == kz_ref_fuse_pkg::KZ_REF_SLOT_OPEN, "open slot not found");

  // Power-up takes the newest good slot and flags a newer bad one
  taken = 16'h0100;
  fuse_pick(8, 2, 0, taken, first);
  model = new(MEM_CFG);
  fuse_no_repair(values);
  values[first] = fuse_row_repair(0, 5);
  model.write_slot(0, values);
  values[first] = fuse_row_repair(1, 6);
  model.write_slot(1, values);
  model.image[KZ_OTP_SLOT_WORDS+4] ^= 32'h8000_0000;
  model.reset();
  model.power_up();
  check(
      model.status.loaded && model.status.loaded_slot == 0 && model.segment[first] == fuse_row_repair(
      0, 5) && model.errors == fuse_bit(KZ_ERR_OTP_CRC
      ) && !model.available[0] && !model.available[1] && model.available[2] && model.available[3],
      $sformatf(
      "power-up: %s errors 0x%04h",
      kz_ref_fuse_pkg::kz_ref_fuse_status_str(
          model.status
      ),
      model.errors
      ));
  check(
      model.ops.size() == kz_ref_fuse_pkg::KZ_REF_FUSE_WORDS && model.ops[0].addr == 192 &&
        model.ops[255].addr == 63,
      "power-up read order");

  // Load time at L = 1 from the formula, 1,579 cycles on the default cluster
  load = longint'(KZ_OTP_SLOT_WORDS * KZ_OTP_SLOTS * (1 + 3) + fuse_chain_length() + 1);
  if (MEM_CFG == KZ_DEFAULT_CFG)
    check(load == 1579, $sformatf("load time formula gives %0d", load));
  check(model.load_cycles(1) == load, $sformatf(
        "load time %0d at L = 1, expected %0d", model.load_cycles(1), load));
endtask

// -----------------------------------------------------------------------------
// Blank OTP and power-up time
// -----------------------------------------------------------------------------
task automatic fuse_blank_otp();
  /* verilator no_inline_task */
  kz_status_t status;
  kz_view_t   view;
  fuse_read_status(status);
  fuse_check_status("first power-up", status);
  fuse_check_pins("first power-up");
  fuse_power_up("blank");
  fuse_check_otp_views("blank", 0, 2);
  fuse_check_otp_views("blank", 255, 1);
  fuse_check_repair_views("blank", FuseAllMems);
  fuse_view(KZ_VIEW_REPAIR, KZ_NUM_MEMS, view);
  check(view.valid && view.sel.index == 8'(KZ_NUM_MEMS) && view.data == '0, $sformatf(
        "KZ_REPAIR view of memory 16: valid %b index %0d data 0x%0h",
        view.valid,
        view.sel.index,
        view.data
        ));
  fuse_program("no solution", status);
  check(u_otp.log.size() == 0, "a refused burn accessed the OTP");
  fuse_functional_row("blank", 5, 3);
endtask

// Load time at several read latencies, and with busy held over the reset
task automatic fuse_power_up_time();
  /* verilator no_inline_task */
  kz_repair_t             values[KZ_NUM_MEMS];
  logic [KZ_NUM_MEMS-1:0] taken;
  int unsigned            mem;
  int unsigned            row;
  taken = '0;
  fuse_pick_dead(5, 'h21 * 4 + 1, 2, taken, mem, row);
  fuse_no_repair(values);
  values[mem] = fuse_row_repair(1, row);
  fuse_preload_slot(1, values);
  foreach (FuseReadLatencies[i]) begin
    u_otp.set_timing(FuseReadLatencies[i], 8, 4);
    fuse_power_up($sformatf("L = %0d", FuseReadLatencies[i]));
  end

  // The array ramps up during the reset and stays busy beyond its end
  u_otp.set_timing(2, 8, 40);
  fuse_power_up("busy after reset", 1'b1, 1'b1);
  fuse_functional_faults("busy after reset");
endtask

// Waits until the array has taken the given number of programs or reads
task automatic fuse_wait_otp(input string label, input bit burn, input int unsigned count);
  /* verilator no_inline_task */
  longint unsigned start;
  string           what;
  if (burn) what = "programs";
  else what = "reads";
  start = clk_cycles;
  while ((burn ? u_otp.programs : u_otp.reads) < count && clk_cycles - start < FuseReadyLimit) begin
    @(posedge clk_i);
  end
  if ((burn ? u_otp.programs : u_otp.reads) < count) begin
    end_test($sformatf(
             "%s: the OTP took no %0d %s within %0d cycles", label, count, what, FuseReadyLimit));
  end
endtask

// -----------------------------------------------------------------------------
// Tester flow
// -----------------------------------------------------------------------------
// The flow of the requirements on the whole cluster, with one dead word line
// in six memories. The spare rows are tested first, because neither repair
// command is accepted without that.
// verilog_format: off  Verible does not align localparam values
localparam int unsigned FuseFlowMems[6]  = '{2, 3, 5, 8, 10, 14};
localparam int unsigned FuseFlowWords[6] = '{'h3A7, 'h1F2, 'h0C5, 'h04B, 'h2D0, 'h09E};
// verilog_format: on

task automatic fuse_flow_faults(output logic [KZ_NUM_MEMS-1:0] faulty);
  /* verilator no_inline_task */
  logic [KZ_NUM_MEMS-1:0] taken;
  int unsigned            mem;
  int unsigned            row;
  taken = '0;
  foreach (FuseFlowMems[i]) taken[FuseFlowMems[i]] = 1'b1;
  faulty = '0;
  foreach (FuseFlowMems[i]) begin
    fuse_pick_dead(FuseFlowMems[i], FuseFlowWords[i], 1, taken, mem, row);
    faulty[mem] = 1'b1;
  end
endtask

task automatic fuse_tester_flow();
  /* verilator no_inline_task */
  kz_status_t             status;
  logic [KZ_NUM_MEMS-1:0] faulty;

  fuse_flow_faults(faulty);
  fuse_run("spare region", fuse_setup(FuseAllMems, FuseMarchCMinus, 1'b1, 1'b1), status);

  // KZ_SETUP, KZ_RUN, KZ_STATUS and KZ_DIAG
  fuse_run("raw march", fuse_setup(FuseAllMems, FuseMarchCMinus, 1'b1), status);
  check(!status.go && status.fail_mask == faulty && status.repairable, $sformatf(
        "raw march: go %b fail_mask 0x%04h repairable %b",
        status.go,
        status.fail_mask,
        status.repairable
        ));

  // KZ_REPAIR, KZ_FUSE_PGM, WS_BYPASS
  fuse_check_repair_views("KZ_REPAIR", FuseAllMems);
  fuse_program("KZ_FUSE_PGM", status);
  check(status.fuse.pgm_done && status.fuse.pgm_slot == 0, "KZ_FUSE_PGM did not commit slot 0");
  fuse_check_repair_views("after KZ_FUSE_PGM", faulty);
  fuse_unsettled();
  fuse_wir(KZ_WIR_BYPASS);
  fuse_idle(FuseSettle);
  fuse_settled('0);
  fuse_functional_faults("after WS_BYPASS");

  // rst_ni, power-up repair, then March C- with the faults still present
  fuse_power_up("power-up");
  check(fuse_model.status.loaded && fuse_model.status.loaded_slot == 0, "model loaded no record");
  fuse_run("repaired march", fuse_setup(FuseAllMems, FuseMarchCMinus), status, 1'b1);
  check(status.go, "March C- failed on the repaired cluster");
  fuse_release("release");
  fuse_functional_faults("after power-up");
endtask

// -----------------------------------------------------------------------------
// Burns
// -----------------------------------------------------------------------------
// Row 7 of the review: the burn takes the analyzer solution directly
task automatic fuse_pgm_no_soft_repair();
  /* verilator no_inline_task */
  kz_status_t             status;
  logic [KZ_NUM_MEMS-1:0] taken;
  int unsigned            mem;
  int unsigned            row;
  taken = '0;
  fuse_pick_dead(14, 'h09E, 1, taken, mem, row);
  fuse_analyze($sformatf("mem %0d", mem), KZ_NUM_MEMS'(1) << mem);
  fuse_program("burn", status);
  check(status.fuse.pgm_done, "burn without soft repair did not commit");
  fuse_release("release");
  fuse_functional_faults("after the burn");
  fuse_power_up("power-up");
  fuse_functional_faults("after power-up");
endtask

// Row 16 of the review: no burn and no soft repair without a spare-region run
task automatic fuse_pgm_no_spare_run();
  /* verilator no_inline_task */
  kz_status_t             status;
  logic [KZ_NUM_MEMS-1:0] taken;
  int unsigned            mem;
  int unsigned            row;
  taken = '0;
  fuse_pick_dead(8, 'h04B, 1, taken, mem, row);
  fuse_program("no solution", status);
  check(u_otp.log.size() == 0, "a burn without a solution accessed the OTP");
  fuse_run("raw only", fuse_setup(KZ_NUM_MEMS'(1) << mem, FuseMarchCMinus, 1'b1), status);
  fuse_program("spares untested", status);
  check(u_otp.log.size() == 0 && status.errors[KZ_ERR_FUSE_REFUSED],
        "burn with untested spares not refused");
  fuse_soft_repair("spares untested");

  fuse_analyze("tested", KZ_NUM_MEMS'(1) << mem);
  fuse_program("tested", status);
  check(status.fuse.pgm_done, "burn after the spare-region run did not commit");
  fuse_release("release");
  fuse_power_up("power-up");
  fuse_functional_faults("after power-up");
endtask

// A bit that will not program fails the read-back of a record word, then a
// commit word, and the third burn commits. The stuck record bit is the lowest
// one of the first entry word.
task automatic fuse_verify_mismatch();
  /* verilator no_inline_task */
  kz_status_t                        status;
  logic [KZ_NUM_MEMS-1:0]            taken;
  int unsigned                       mem;
  int unsigned                       row;
  int unsigned                       stuck;
  kz_ref_fuse_pkg::kz_ref_otp_word_t words[$];
  taken = '0;
  fuse_pick_dead(8, 'h04B, 1, taken, mem, row);
  fuse_model.entry_words(mem, fuse_row_repair(0, row), words);
  stuck = 0;
  while (!words[0][stuck]) stuck++;
  u_otp.add_stuck_blank(1, stuck);
  u_otp.add_stuck_blank(KZ_OTP_SLOT_WORDS + kz_ref_fuse_pkg::KZ_REF_FUSE_COMMIT_AT, 2);
  fuse_analyze($sformatf("mem %0d", mem), KZ_NUM_MEMS'(1) << mem);
  fuse_program("stuck record bit", status);
  check(status.fuse.pgm_fail && status.errors[KZ_ERR_FUSE_VERIFY], "record mismatch not reported");
  fuse_program("stuck commit bit", status);
  check(status.fuse.pgm_fail && status.fuse.pgm_slot == 1, "commit mismatch not reported");
  fuse_program("third slot", status);
  check(status.fuse.pgm_done && status.fuse.pgm_slot == 2, "third burn did not commit slot 2");
  fuse_release("release");
  fuse_power_up("power-up");
  check(fuse_model.status.loaded_slot == 2, "model did not load slot 2");
  fuse_functional_faults("after power-up");
endtask

// Every slot holds data, so a burn is refused without touching the OTP
task automatic fuse_slots_full();
  /* verilator no_inline_task */
  kz_status_t             status;
  kz_repair_t             values[KZ_NUM_MEMS];
  logic [KZ_NUM_MEMS-1:0] taken;
  int unsigned            first;
  int unsigned            first_row;
  int unsigned            second;
  int unsigned            second_row;
  int unsigned            mem;
  int unsigned            row;
  taken = 16'h4120;
  fuse_pick_dead(5, 'h0C5, 1, taken, first, first_row);
  fuse_pick_dead(14, 'h09E, 1, taken, second, second_row);
  fuse_pick_dead(8, 'h04B, 1, taken, mem, row);
  fuse_no_repair(values);
  values[first] = fuse_row_repair(0, first_row);
  fuse_preload_slot(0, values);
  values[second] = fuse_row_repair(0, second_row);
  fuse_preload_slot(2, values);
  fuse_preload_word(KZ_OTP_SLOT_WORDS + 5, 32'h0000_0100);
  fuse_preload_word(3 * KZ_OTP_SLOT_WORDS, 32'h0000_0501);
  fuse_power_up("power-up");
  check(fuse_model.status.loaded_slot == 2, "model did not load slot 2");
  fuse_check_otp_views("full", 64, 6);

  fuse_analyze($sformatf("mem %0d", mem), KZ_NUM_MEMS'(1) << mem);
  fuse_program("no blank slot", status);
  check(u_otp.log.size() == 0 && status.errors[KZ_ERR_FUSE_REFUSED], "burn with no blank slot");
  fuse_release("release");
  fuse_functional_row("full", first, first_row);
  fuse_functional_row("full", second, second_row);
endtask

// Slots 0 to 2 hold data, so the burn takes slot 3, and the next power-up
// loads it with the fused row of one memory and the new row of another
task automatic fuse_last_slot();
  /* verilator no_inline_task */
  kz_status_t             status;
  kz_repair_t             values[KZ_NUM_MEMS];
  logic [KZ_NUM_MEMS-1:0] taken;
  int unsigned            fused;
  int unsigned            fused_row;
  int unsigned            mem;
  int unsigned            row;
  taken = 16'h0120;
  fuse_pick_dead(5, 'h0C5, 1, taken, fused, fused_row);
  fuse_pick_dead(8, 'h04B, 1, taken, mem, row);
  fuse_no_repair(values);
  values[fused] = fuse_row_repair(0, fused_row);
  fuse_preload_slot(0, values);
  fuse_preload_word(KZ_OTP_SLOT_WORDS + 7, 32'h0000_0040);
  fuse_preload_slot(2, values);
  fuse_power_up("three slots used");
  check(fuse_model.status.loaded && fuse_model.status.loaded_slot == 2,
        "model did not load slot 2");

  fuse_analyze($sformatf("mem %0d", mem), KZ_NUM_MEMS'(1) << mem);
  fuse_program("last slot", status);
  check(status.fuse.pgm_done && status.fuse.pgm_slot == 3, "burn did not commit slot 3");
  fuse_release("release");
  fuse_power_up("power-up");
  check(fuse_model.status.loaded && fuse_model.status.loaded_slot == 3,
        "model did not load slot 3");
  fuse_check_otp_views("last slot", 3 * KZ_OTP_SLOT_WORDS, 8);
  fuse_functional_faults("after power-up");
endtask

// A committed slot with a bad CRC is skipped for an older good one, and with
// no good slot left the memories are released without repair
task automatic fuse_bad_crc();
  /* verilator no_inline_task */
  kz_repair_t                        values[KZ_NUM_MEMS];
  kz_ref_fuse_pkg::kz_ref_otp_word_t header;
  logic [KZ_NUM_MEMS-1:0]            taken;
  int unsigned                       mem;
  int unsigned                       row;
  taken = '0;
  fuse_pick_dead(5, 'h0C5, 2, taken, mem, row);
  fuse_no_repair(values);
  values[mem] = fuse_row_repair(0, row);
  fuse_preload_slot(0, values);
  values[mem] = fuse_row_repair(1, row);
  fuse_preload_slot(1, values);
  fuse_preload_word(KZ_OTP_SLOT_WORDS + 4, fuse_model.image[KZ_OTP_SLOT_WORDS+4] ^ 32'h0000_8000);
  fuse_power_up("bad CRC in slot 1");
  check(fuse_model.status.loaded_slot == 0, "model did not load slot 0");
  fuse_check_otp_views("bad CRC", KZ_OTP_SLOT_WORDS, 5);
  fuse_functional_faults("bad CRC in slot 1");

  // A wrong format with a matching CRC, and slot 0 broken as well
  fuse_preload_slot(2, values);
  header = fuse_model.image[2*KZ_OTP_SLOT_WORDS];
  header[7:0] = 8'h02;
  fuse_preload_word(2 * KZ_OTP_SLOT_WORDS, header);
  begin
    kz_ref_fuse_pkg::kz_ref_otp_word_t words[$];
    words.push_back(header);
    for (int i = 1; i < 4; i++) words.push_back(fuse_model.image[2*KZ_OTP_SLOT_WORDS+i]);
    fuse_preload_word(2 * KZ_OTP_SLOT_WORDS + 4, {16'd0, kz_ref_fuse_pkg::kz_ref_fuse_crc(words)});
  end
  fuse_preload_word(1, fuse_model.image[1] ^ 32'h0000_0010);
  fuse_power_up("no good slot");
  check(!fuse_model.status.loaded && fuse_model.errors[KZ_ERR_OTP_NONE], "model found a good slot");
endtask

// Row 13 of the review: a cold test adds a row to the fused one, and both
// are repaired after the second power-up
task automatic fuse_hot_cold();
  /* verilator no_inline_task */
  kz_status_t             status;
  logic [KZ_NUM_MEMS-1:0] taken;
  int unsigned            mem;
  int unsigned            row;
  taken = '0;
  fuse_pick_dead(12, 'h1A * 4 + 2, 2, taken, mem, row);
  fuse_analyze("hot", KZ_NUM_MEMS'(1) << mem);
  fuse_program("hot burn", status);
  fuse_release("hot release");
  fuse_power_up("hot power-up");

  fuse_dead_word(mem, fuse_fit(mem, 'h55 * 4 + 1));
  check(fuse_row_of(mem, 'h55 * 4 + 1) != row, "hot and cold dead words share a row");
  fuse_analyze("cold", KZ_NUM_MEMS'(1) << mem);
  fuse_check_repair_views("cold", KZ_NUM_MEMS'(1) << mem);
  check(fuse_model.solution[mem].repair.row_en == 4'b0011, "model did not add the cold row");
  fuse_program("cold burn", status);
  check(status.fuse.pgm_done && status.fuse.pgm_slot == 1, "cold burn did not commit slot 1");
  fuse_release("cold release");
  fuse_power_up("cold power-up");
  fuse_run("repaired march", fuse_setup(KZ_NUM_MEMS'(1) << mem, FuseMarchCMinus), status, 1'b1);
  check(status.go, "March C- failed on the repaired memory");
  fuse_release("release");
  fuse_functional_faults("after power-up");
endtask

// -----------------------------------------------------------------------------
// Soft repair
// -----------------------------------------------------------------------------
// Row 9 of the review: a soft repair of one memory leaves the fused repair
// of another in place, and a later burn keeps both
task automatic fuse_soft_repair_other();
  /* verilator no_inline_task */
  kz_status_t             status;
  logic [KZ_NUM_MEMS-1:0] taken;
  int unsigned            fused;
  int unsigned            mem;
  int unsigned            row;
  taken = 16'h4020;
  fuse_pick_dead(5, 'h0C5, 1, taken, fused, row);
  fuse_analyze($sformatf("mem %0d", fused), KZ_NUM_MEMS'(1) << fused);
  fuse_program("first burn", status);
  fuse_release("first release");
  fuse_power_up("first power-up");

  fuse_pick_dead(14, 'h09E, 1, taken, mem, row);
  fuse_analyze($sformatf("mem %0d", mem), KZ_NUM_MEMS'(1) << mem);
  fuse_soft_repair("soft repair");
  fuse_release("release");
  fuse_functional_faults("after soft repair");

  fuse_analyze($sformatf("mem %0d again", mem), KZ_NUM_MEMS'(1) << mem);
  fuse_program("both", status);
  fuse_release("both release");
  fuse_power_up("both power-up");
  fuse_functional_faults("after power-up");
endtask

// -----------------------------------------------------------------------------
// Traffic during a burn
// -----------------------------------------------------------------------------
// Row 14 of the review: the memories outside the burn carry random traffic,
// and their repair pins must not move
task automatic fuse_pgm_traffic();
  /* verilator no_inline_task */
  kz_status_t             status;
  kz_repair_t             values[KZ_NUM_MEMS];
  logic [KZ_NUM_MEMS-1:0] free;
  logic [KZ_NUM_MEMS-1:0] taken;
  int unsigned            fused;
  int unsigned            mem;
  int unsigned            row;
  taken = 16'h0120;
  fuse_pick_dead(5, 'h0C5, 1, taken, fused, row);
  fuse_no_repair(values);
  values[fused] = fuse_row_repair(0, row);
  fuse_preload_slot(0, values);
  fuse_power_up($sformatf("fused mem %0d", fused));

  fuse_pick_dead(8, 'h04B, 1, taken, mem, row);
  fuse_analyze($sformatf("mem %0d", mem), KZ_NUM_MEMS'(1) << mem);
  free = ~(KZ_NUM_MEMS'(1) << mem);
  u_otp.set_timing(1, 30, 4);
  fuse_hold_pins(free);
  u_sys.start_random(free);
  fuse_program("burn under traffic", status);
  u_sys.stop_random();
  fuse_hold_pins('0);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (free[mem]) check(u_sys.random_reads[mem] > 0, $sformatf("no checked read on mem %0d", mem));
  end
  check(status.fuse.pgm_done, "burn under traffic did not commit");
  fuse_release("release");
  fuse_power_up("power-up");
  fuse_functional_faults("after power-up");
endtask

// -----------------------------------------------------------------------------
// Resets during a burn
// -----------------------------------------------------------------------------
// Row 5 of the review: rst_ni inside a program operation. The array finishes
// that word and stays busy past the reset, so the load must wait for it.
task automatic fuse_cut_burn();
  /* verilator no_inline_task */
  kz_status_t                        status;
  kz_ref_fuse_pkg::kz_ref_otp_word_t earlier[kz_ref_fuse_pkg::KZ_REF_FUSE_WORDS];
  int unsigned                       programs;
  logic [KZ_NUM_MEMS-1:0]            taken;
  logic [KZ_NUM_MEMS-1:0]            mask;
  int unsigned                       mem;
  int unsigned                       row;

  taken = 16'h4100;
  mask  = '0;
  fuse_pick_dead(8, 'h04B, 1, taken, mem, row);
  mask[mem] = 1'b1;
  fuse_pick_dead(14, 'h09E, 1, taken, mem, row);
  mask[mem] = 1'b1;
  fuse_analyze("first", mask);
  u_otp.set_timing(1, 60, 4);
  earlier = fuse_model.image;
  fuse_model.burn(fuse_owned, u_otp.stuck_blank);
  u_otp.clear_log();
  fuse_pgm_update();
  fuse_wait_otp("cut burn", 1'b1, FuseCutAfter);
  wait_clk(10);

  // The programs taken so far, the last one still in flight
  fuse_reset_start();
  programs = 0;
  foreach (u_otp.log[i]) begin
    if (!u_otp.log[i].burn) continue;
    if (u_otp.log[i].addr != fuse_model.ops[programs].addr ||
        u_otp.log[i].data !== fuse_model.ops[programs].data) begin
      error($sformatf(
            "cut burn: program %0d went to word %0d with 0x%08h",
            programs,
            u_otp.log[i].addr,
            u_otp.log[i].data
            ));
    end
    earlier[u_otp.log[i].addr] |= u_otp.log[i].data;
    programs++;
  end
  check(programs == FuseCutAfter, $sformatf("cut burn: %0d programs before the reset", programs));
  fuse_model.take_image(earlier);
  check(u_otp.busy_o, "cut burn: the reset missed the program operation");
  fuse_reset_end();
  fuse_load_finish("after the cut");
  check(!fuse_model.status.loaded && fuse_model.errors == '0, "model loaded the cut slot");

  u_otp.set_timing(1, 8, 4);
  fuse_analyze("second", mask);
  fuse_program("second burn", status);
  check(status.fuse.pgm_done && status.fuse.pgm_slot == 1, "second burn did not commit slot 1");
  fuse_release("release");
  fuse_power_up("power-up");
  fuse_functional_faults("after power-up");
endtask

// wrstn_i alone during a burn leaves it running
task automatic fuse_wrstn_mid_burn();
  /* verilator no_inline_task */
  kz_status_t             status;
  logic [KZ_NUM_MEMS-1:0] taken;
  int unsigned            mem;
  int unsigned            row;
  taken = '0;
  fuse_pick_dead(8, 'h04B, 1, taken, mem, row);
  fuse_analyze($sformatf("mem %0d", mem), KZ_NUM_MEMS'(1) << mem);
  u_otp.set_timing(1, 60, 4);
  fuse_model.burn(fuse_owned, u_otp.stuck_blank);
  u_otp.clear_log();
  fuse_pgm_update();
  fuse_wait_otp("wrstn_i burn", 1'b1, FuseCutAfter);
  u_wsp.pulse_wrstn(3);
  u_wsp.idle(FuseResetEdges);
  fuse_peek_status(FusePeekBits, status);
  check(!status.busy && status.fuse.pgm_busy, $sformatf(
        "first capture after wrstn_i: busy %b pgm_busy %b", status.busy, status.fuse.pgm_busy));
  fuse_wait_idle("after wrstn_i", status);
  fuse_check_status("after wrstn_i", status);
  fuse_check_otp("after wrstn_i");
  fuse_check_ops("after wrstn_i");
  fuse_check_pins("after wrstn_i");
  fuse_release("release");
  fuse_power_up("power-up");
  fuse_functional_faults("after power-up");
endtask

// -----------------------------------------------------------------------------
// Resets during the power-up load
// -----------------------------------------------------------------------------
// rst_ni in the middle of a slow load restarts it. A start sent during the
// load fails both the ready and the busy check, and memories stay locked
// until the load ends.
task automatic fuse_rst_mid_load();
  /* verilator no_inline_task */
  kz_repair_t             values[KZ_NUM_MEMS];
  kz_setup_t              setup;
  kz_status_t             status;
  int unsigned            writes_before;
  logic [KZ_NUM_MEMS-1:0] taken;
  int unsigned            mem;
  int unsigned            row;

  taken = 16'h0120;
  fuse_pick_dead(5, 'h0C5, 1, taken, mem, row);
  fuse_no_repair(values);
  values[mem] = fuse_row_repair(0, row);
  fuse_preload_slot(0, values);
  setup = fuse_setup(16'h0100, FuseMats);
  fuse_write_setup(setup);
  u_otp.set_timing(8, 8, 4);

  fuse_reset_start();
  fuse_reset_end();
  expect_no_access = '1;
  writes_before    = mem_writes[mem];
  fork
    u_sys.sys_write(mem, fuse_fit(mem, 'h0C5), '1);
  join_none
  fuse_wait_otp("first load", 1'b0, FuseCutAfter * 8);
  check(lock === '1, $sformatf("lock_o 0x%04h during the load", lock));

  fuse_reset_start();
  fuse_reset_end();
  fuse_model.errors[KZ_ERR_START_NOT_READY] = 1'b1;
  fuse_model.errors[KZ_ERR_START_BUSY]      = 1'b1;
  fuse_command(KZ_CMD_RUN);
  fuse_peek_status(FusePeekBits, status);
  check(!status.busy && status.fuse.loading && !status.fuse.ready, $sformatf(
        "during the load: busy %b %s",
        status.busy,
        kz_ref_fuse_pkg::kz_ref_fuse_status_str(
            status.fuse
        )
        ));
  fuse_load_finish("second load");
  check(mem_writes[mem] == writes_before, $sformatf("a write reached mem %0d during the load", mem
        ));
  fuse_functional_faults("after the load");

  fuse_run("start after the load", setup, status);
  fuse_release("release");
endtask

// wrstn_i alone during the load changes nothing on the clk_i side
task automatic fuse_wrstn_mid_load();
  /* verilator no_inline_task */
  kz_repair_t             values[KZ_NUM_MEMS];
  kz_status_t             status;
  logic [KZ_NUM_MEMS-1:0] taken;
  int unsigned            mem;
  int unsigned            row;
  taken = '0;
  fuse_pick_dead(14, 'h09E, 2, taken, mem, row);
  fuse_no_repair(values);
  values[mem] = fuse_row_repair(1, row);
  fuse_preload_slot(3, values);
  u_otp.set_timing(8, 8, 4);
  fuse_reset_start();
  fuse_reset_end();
  fuse_wait_otp("load", 1'b0, FuseCutAfter * 8);
  u_wsp.pulse_wrstn(3);
  u_wsp.idle(FuseResetEdges);
  fuse_peek_status(FusePeekBits, status);
  check(status.fuse.loading && !status.fuse.ready, $sformatf(
        "first capture after wrstn_i: %s", kz_ref_fuse_pkg::kz_ref_fuse_status_str(status.fuse)));
  fuse_load_finish("load across wrstn_i");
  fuse_functional_faults("after the load");
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_fuse_test(input string name, output bit known);
  known = 1'b1;
  if (name.len() < 5 || name.substr(0, 4) != "fuse_") begin
    known = 1'b0;
    return;
  end
  fuse_begin();
  case (name)
    "fuse_model_selftest":     fuse_model_selftest();
    "fuse_blank_otp":          fuse_blank_otp();
    "fuse_power_up_time":      fuse_power_up_time();
    "fuse_tester_flow":        fuse_tester_flow();
    "fuse_pgm_no_soft_repair": fuse_pgm_no_soft_repair();
    "fuse_pgm_no_spare_run":   fuse_pgm_no_spare_run();
    "fuse_verify_mismatch":    fuse_verify_mismatch();
    "fuse_slots_full":         fuse_slots_full();
    "fuse_bad_crc":            fuse_bad_crc();
    "fuse_last_slot":          fuse_last_slot();
    "fuse_hot_cold":           fuse_hot_cold();
    "fuse_soft_repair_other":  fuse_soft_repair_other();
    "fuse_pgm_traffic":        fuse_pgm_traffic();
    "fuse_cut_burn":           fuse_cut_burn();
    "fuse_wrstn_mid_burn":     fuse_wrstn_mid_burn();
    "fuse_rst_mid_load":       fuse_rst_mid_load();
    "fuse_wrstn_mid_load":     fuse_wrstn_mid_load();
    default:                   known = 1'b0;
  endcase
endtask
