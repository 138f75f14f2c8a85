// =============================================================================
// bira_tests.svh : top-level redundancy analysis tests
// =============================================================================

import kz_ref_bira_pkg::*;

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int unsigned            BiraViewWait   = 12;        // WRCK cycles, update to capture
localparam int unsigned            BiraViewTries  = 4;
localparam int unsigned            BiraAbortWait  = 400;       // WRCK cycles into the march
localparam int unsigned            BiraResetWait  = 300;
localparam int unsigned            BiraStopCount  = 3;
localparam int unsigned            BiraReadyPolls = 100;
localparam int unsigned            BiraReadyGap   = 20;        // WRCK cycles between polls
localparam int unsigned            BiraRepairWait = 12;        // WRCK cycles for a soft repair
localparam int unsigned            BiraRowMem     = 2;         // 4,096 x 16, mux 4, 2 and 2 spares
localparam int unsigned            BiraWideMem    = 12;        // 512 x 64, mux 4, 4 and 4 spares
localparam int unsigned            BiraBusyMem    = 5;         // 512 x 32, mux 4, 2 and 2 spares
localparam logic [KZ_NUM_MEMS-1:0] BiraShortMask  = 16'hDF7D;  // memories 1, 7 and 13 left out
// verilog_format: on

kz_bira_model bira_models[KZ_NUM_MEMS];
kz_repair_t bira_segments[KZ_NUM_MEMS];

// -----------------------------------------------------------------------------
// Model helpers
// -----------------------------------------------------------------------------
task automatic bira_begin();
  /* verilator no_inline_task */
  march_begin();
  foreach (bira_models[mem]) begin
    bira_models[mem]   = new(MEM_CFG[mem]);
    bira_segments[mem] = '0;
  end
endtask

function automatic kz_setup_t bira_setup(input logic [KZ_NUM_MEMS-1:0] mask,
                                         input bit spare_region = 1'b0, input int unsigned alg = 1);
  kz_setup_t setup;
  setup              = march_setup(mask, alg, 4'b0001, 1'b0);
  setup.raw          = 1'b1;
  setup.spare_region = spare_region;
  return setup;
endfunction

task automatic bira_dead_row(input int unsigned mem, input bit spare, input int unsigned row,
                             input logic value);
  /* verilator no_inline_task */
  kz_fault_t faults[$];
  kz_dead_row(int'(MEM_CFG[mem].width) + int'(MEM_CFG[mem].spare_cols), int'(MEM_CFG[mem].mux_log2),
              spare, row, value, faults);
  foreach (faults[i]) march_add_fault(mem, faults[i]);
endtask

task automatic bira_dead_bit(input int unsigned mem, input int unsigned position,
                             input logic value);
  /* verilator no_inline_task */
  kz_fault_t faults[$];
  kz_dead_bit(1 << MEM_CFG[mem].depth_log2, position, value, faults);
  foreach (faults[i]) march_add_fault(mem, faults[i]);
endtask

// Feeds the failing reads of the last model run to the analyzer models
function automatic void bira_predict(input kz_setup_t setup);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    kz_bira_read_t reads[$];
    if (!setup.mem_mask[mem] || !setup.raw) continue;
    kz_bira_replay(MEM_CFG[mem], kz_fault_list[mem], march_model.accesses[mem], reads);
    bira_models[mem].run(setup.spare_region, reads, 1'b1, bira_segments[mem]);
  end
endfunction

// A complete run, checked against both models
task automatic bira_run(input string label, input kz_setup_t setup);
  /* verilator no_inline_task */
  kz_status_t status;
  march_run(label, setup, status);
  bira_predict(setup);
  bira_check(label);
endtask

// rst_ni while idle, with the models following. The OTP is blank, so the
// power-up load leaves every segment empty.
task automatic bira_reset();
  /* verilator no_inline_task */
  string      messages[$];
  kz_status_t status;
  kz_func_state.run_mask = '0;
  reset_core();
  kz_op_check.disarm(messages);
  foreach (messages[i]) error(messages[i]);
  march_model.reset();
  march_owned               = '0;
  kz_func_state.owned       = '0;
  kz_func_state.owned_known = 1'b1;
  foreach (bira_models[mem]) begin
    bira_models[mem].reset();
    bira_segments[mem] = '0;
  end
  for (int unsigned poll = 0; poll < BiraReadyPolls; poll++) begin
    u_wsp.idle(BiraReadyGap);
    u_wsp.read_status(status);
    if (status.ready) break;
  end
  check(status.ready, "reset: ready did not rise after the power-up load");
endtask

// Soft repair copies every valid solution into its segment
task automatic bira_soft_repair(input string label);
  /* verilator no_inline_task */
  kz_status_t status;
  u_wsp.run_cmd(KZ_CMD_SOFT_REPAIR);
  u_wsp.idle(BiraRepairWait);
  u_wsp.read_status(status);
  check(!status.errors[KZ_ERR_REPAIR_REFUSED], $sformatf("%s: soft repair refused", label));
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (bira_models[mem].sol.valid) bira_segments[mem] = bira_models[mem].sol.repair;
    check(mem_repair[mem] == bira_segments[mem], $sformatf(
          "%s: mem %0d repair pins %s, expected %s",
          label,
          mem,
          kz_bira_repair_str(
              mem_repair[mem]
          ),
          kz_bira_repair_str(
              bira_segments[mem]
          )
          ));
  end
endtask

// -----------------------------------------------------------------------------
// KZ_REPAIR view
// -----------------------------------------------------------------------------
// The index is sent with an update, and the view is captured again while it
// still shows another selection or valid 0.
task automatic bira_view(input int unsigned mem, output kz_view_t view);
  /* verilator no_inline_task */
  kz_view_t request;
  request           = '0;
  request.sel.kind  = KZ_VIEW_REPAIR;
  request.sel.index = 8'(mem);
  u_wsp.post_scan(1'b1, KZ_WIR_REPAIR, KZ_VIEW_W, kz_scan_t'(request), 1'b1, 1'b1, 1'b0);
  u_wsp.idle(BiraViewWait);
  for (int unsigned attempt = 0; attempt < BiraViewTries; attempt++) begin
    u_wsp.post_scan(1'b1, KZ_WIR_REPAIR, KZ_VIEW_W, kz_scan_t'(request), 1'b1, 1'b0, 1'b0);
    view = u_wsp.reply_data[KZ_VIEW_W-1:0];
    if (view.valid && view.sel == request.sel) break;
  end
endtask

// Solution and segment of every memory through KZ_REPAIR, and the status
// masks. A memory whose last run ended early is checked for valid 0 only.
// repairable_mask is taken as valid and repairable, because a verdict of a
// spare-region run alone is not a result for the tester.
task automatic bira_check(input string label);
  /* verilator no_inline_task */
  kz_status_t             status;
  logic [KZ_NUM_MEMS-1:0] valid_mask;
  logic [KZ_NUM_MEMS-1:0] repairable_mask;
  logic [KZ_NUM_MEMS-1:0] known_mask;

  valid_mask      = '0;
  repairable_mask = '0;
  known_mask      = '0;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    kz_view_t     view;
    kz_bira_sol_t seen;
    kz_bira_sol_t expected;
    kz_repair_t   segment;
    expected = bira_models[mem].sol;
    bira_view(mem, view);
    seen    = view.data[$bits(kz_bira_sol_t)-1:0];
    segment = view.data[$bits(kz_bira_sol_t)+:$bits(kz_repair_t)];
    check(view.valid && view.sel.kind == KZ_VIEW_REPAIR && view.sel.index == 8'(mem), $sformatf(
          "%s: mem %0d view valid=%b kind=%0d index=%0d",
          label,
          mem,
          view.valid,
          view.sel.kind,
          view.sel.index
          ));
    if (bira_models[mem].exact) begin
      check(seen == expected, $sformatf(
            "%s: mem %0d solution %s, expected %s",
            label,
            mem,
            kz_bira_sol_str(
                seen
            ),
            kz_bira_sol_str(
                expected
            )
            ));
      known_mask[mem] = 1'b1;
    end else begin
      check(!seen.valid, $sformatf(
            "%s: mem %0d solution valid after a run that ended early", label, mem));
    end
    check(segment == bira_segments[mem], $sformatf(
          "%s: mem %0d segment %s, expected %s",
          label,
          mem,
          kz_bira_repair_str(
              segment
          ),
          kz_bira_repair_str(
              bira_segments[mem]
          )
          ));
    valid_mask[mem]      = expected.valid;
    repairable_mask[mem] = expected.valid && expected.repairable;
  end

  u_wsp.read_status(status);
  check(status.solution_valid == valid_mask, $sformatf(
        "%s: solution_valid 0x%04h, expected 0x%04h", label, status.solution_valid, valid_mask));
  check((status.repairable_mask & known_mask) == (repairable_mask & known_mask), $sformatf(
        "%s: repairable_mask 0x%04h, expected 0x%04h on 0x%04h",
        label,
        status.repairable_mask,
        repairable_mask,
        known_mask
        ));
endtask

// The solution of one memory holds exactly these lines, on any spare index
function automatic void bira_expect_lines(input string label, input int unsigned mem,
                                          input int rows[$], input int bits[$]);
  kz_bira_sol_t sol;
  int           seen_rows[$];
  int           seen_bits[$];
  sol = bira_models[mem].sol;
  for (int j = 0; j < KZ_SPARE_MAX; j++) begin
    if (sol.repair.row_en[j]) seen_rows.push_back(int'(sol.repair.row_addr[j]));
    if (sol.repair.col_en[j]) seen_bits.push_back(int'(sol.repair.col_bit[j]));
  end
  seen_rows.sort();
  seen_bits.sort();
  rows.sort();
  bits.sort();
  check(sol.valid && sol.repairable && seen_rows == rows && seen_bits == bits, $sformatf(
        "%s: model solution of mem %0d is %s", label, mem, kz_bira_sol_str(sol)));
endfunction

// -----------------------------------------------------------------------------
// Model self-check on hand-computed cases
// -----------------------------------------------------------------------------
function automatic kz_bira_read_t bira_read(input int unsigned row, input kz_ref_word_t syndrome);
  kz_bira_read_t read;
  read.row      = row;
  read.syndrome = syndrome;
  return read;
endfunction

function automatic void bira_expect_sol(input string what, input kz_bira_sol_t seen,
                                        input kz_bira_sol_t expected);
  if (seen != expected) begin
    error(
        $sformatf(
        "analyzer model %s: %s, expected %s", what, kz_bira_sol_str(seen), kz_bira_sol_str(expected)
        ));
  end
endfunction

// Memory 2 (16 bits, 2 and 2 spares) and memory 0 (no spares), no design run
task automatic bira_model_selftest();
  /* verilator no_inline_task */
  kz_bira_model  model;
  kz_bira_read_t reads[$];
  kz_bira_sol_t  expected;
  kz_repair_t    held;

  // Columns first in order CCRR, and a two-bit read ending on a row
  model = new(MEM_CFG[BiraRowMem]);
  reads = '{bira_read(5, 'h8), bira_read(9, 'h8), bira_read(7, 'h6)};
  model.run(1'b0, reads, 1'b1);
  expected                    = '0;
  expected.valid              = 1'b1;
  expected.repairable         = 1'b1;
  expected.repair.row_en[0]   = 1'b1;
  expected.repair.row_addr[0] = 7;
  expected.repair.col_en      = 4'b0011;
  expected.repair.col_bit[0]  = 3;
  expected.repair.col_bit[1]  = 1;
  bira_expect_sol("order CCRR", model.sol, expected);

  // Spare row 0 needs column 6 and spare row 1 is faulty, so a must-repair
  // row finds no spare
  model = new(MEM_CFG[BiraRowMem]);
  reads = '{bira_read(0, 'h40), bira_read(1, 'hFFFF)};
  model.run(1'b1, reads, 1'b1);
  reads = '{bira_read(40, 'hFFFF)};
  model.run(1'b0, reads, 1'b1);
  expected               = '0;
  expected.valid         = 1'b1;
  expected.spares_tested = 1'b1;
  bira_expect_sol("faulty spare rows", model.sol, expected);

  // Held row 99 on spare 1 and held column 5 on spare 0 stay, and entries
  // beyond the memory's spares are ignored
  model            = new(MEM_CFG[BiraRowMem]);
  held             = '0;
  held.row_en[1]   = 1'b1;
  held.row_addr[1] = 99;
  held.row_en[3]   = 1'b1;
  held.row_addr[3] = 7;
  held.col_en[0]   = 1'b1;
  held.col_bit[0]  = 5;
  reads            = '{bira_read(99, 'hE), bira_read(10, 'h20), bira_read(11, 'h100)};
  model.run(1'b0, reads, 1'b1, held);
  expected                    = '0;
  expected.valid              = 1'b1;
  expected.repairable         = 1'b1;
  expected.repair.row_en[1]   = 1'b1;
  expected.repair.row_addr[1] = 99;
  expected.repair.col_en      = 4'b0011;
  expected.repair.col_bit[0]  = 5;
  expected.repair.col_bit[1]  = 8;
  bira_expect_sol("held lines", model.sol, expected);

  // A spare-column fail marks spare column 1, but not inside a must-repair read
  model = new(MEM_CFG[BiraRowMem]);
  reads = '{bira_read(20, 'h20004), bira_read(30, 'h10007)};
  model.run(1'b0, reads, 1'b1);
  expected                    = '0;
  expected.valid              = 1'b1;
  expected.repairable         = 1'b1;
  expected.repair.row_en[0]   = 1'b1;
  expected.repair.row_addr[0] = 30;
  expected.repair.col_en[0]   = 1'b1;
  expected.repair.col_bit[0]  = 2;
  bira_expect_sol("spare column marks", model.sol, expected);

  // Without spares one failing bit is too many
  model = new(MEM_CFG[0]);
  reads = '{bira_read(3, 'h1)};
  model.run(1'b0, reads, 1'b1);
  expected               = '0;
  expected.valid         = 1'b1;
  expected.spares_tested = 1'b1;
  bira_expect_sol("no spares", model.sol, expected);
  reads.delete();
  model.run(1'b0, reads, 1'b1);
  expected.repairable = 1'b1;
  bira_expect_sol("no spares, no fail", model.sol, expected);
endtask

// -----------------------------------------------------------------------------
// Tester flow
// -----------------------------------------------------------------------------
// Spare test, then the main array in raw mode, with faults on four memories
task automatic bira_tester_flow();
  /* verilator no_inline_task */
  march_add_fault(3, kz_stuck_at(kz_cell(1'b0, 'h155, 9), 1'b1));
  march_add_fault(3, kz_stuck_at(kz_cell(1'b0, 'h2A0, 40), 1'b0));
  bira_dead_row(BiraRowMem, 1'b0, 77, 1'b0);
  march_add_fault(8, kz_stuck_at(kz_cell(1'b0, 'h11, 3), 1'b0));
  march_add_fault(8, kz_stuck_at(kz_cell(1'b0, 'h51, 3), 1'b1));
  march_add_fault(8, kz_stuck_at(kz_cell(1'b0, 'h20, 7), 1'b1));
  march_add_fault(10, kz_stuck_at(kz_cell(1'b0, 'h3FF, 2), 1'b1));
  march_add_fault(10, kz_stuck_at(kz_cell(1'b0, 'h100, 5), 1'b1));
  march_add_fault(10, kz_stuck_at(kz_cell(1'b0, 'h200, 6), 1'b0));

  bira_run("spare test", bira_setup(BiraShortMask, 1'b1));
  bira_run("main array", bira_setup(BiraShortMask));
endtask

// -----------------------------------------------------------------------------
// Dead word line and dead data bit
// -----------------------------------------------------------------------------
task automatic bira_dead_line();
  /* verilator no_inline_task */
  int rows[$];
  int bits[$];

  bira_dead_row(BiraBusyMem, 1'b0, 100, 1'b1);
  bira_dead_bit(BiraBusyMem, 11, 1'b0);
  bira_run("spare test", bira_setup(BiraShortMask, 1'b1));
  bira_run("dead line", bira_setup(BiraShortMask));
  rows = '{100};
  bits = '{11};
  bira_expect_lines("dead line", BiraBusyMem, rows, bits);
endtask

// -----------------------------------------------------------------------------
// Faulty spare rows
// -----------------------------------------------------------------------------
// Spare row 0 of memory 2 holds a stuck cell, and two dead main rows need
// both spare rows. The sub-analyzers hold no column under the stuck bit, so
// the memory is reported unrepairable. On memory 12 a stuck spare-column
// cell of spare row 2 takes spare column 2 out of use.
task automatic bira_spare_stuck();
  /* verilator no_inline_task */
  march_add_fault(BiraRowMem, kz_stuck_at(kz_cell(1'b1, 1, 6), 1'b1));
  bira_dead_row(BiraRowMem, 1'b0, 40, 1'b0);
  bira_dead_row(BiraRowMem, 1'b0, 41, 1'b1);
  march_add_fault(BiraWideMem, kz_stuck_at(kz_cell(1'b1, (2 << 2) | 3, 66), 1'b0));
  march_add_fault(BiraWideMem, kz_stuck_at(kz_cell(1'b0, 'h40, 17), 1'b1));
  bira_run("spare test", bira_setup(BiraShortMask, 1'b1));
  bira_run("main array", bira_setup(BiraShortMask));
endtask

// A dead spare word line leaves one usable spare row on memory 2 and three on
// memory 12
task automatic bira_spare_dead();
  /* verilator no_inline_task */
  bira_dead_row(BiraRowMem, 1'b1, 0, 1'b1);
  bira_dead_row(BiraRowMem, 1'b0, 500, 1'b0);
  bira_dead_row(BiraWideMem, 1'b1, 1, 1'b0);
  bira_dead_row(BiraWideMem, 1'b0, 3, 1'b1);
  bira_dead_row(BiraWideMem, 1'b0, 90, 1'b1);
  bira_dead_row(BiraWideMem, 1'b0, 127, 1'b0);
  bira_run("spare test", bira_setup(BiraShortMask, 1'b1));
  bira_run("main array", bira_setup(BiraShortMask));

  // A second dead main row is one too many for memory 2
  bira_dead_row(BiraRowMem, 1'b0, 501, 1'b0);
  bira_reset();
  bira_run("spare test again", bira_setup(BiraShortMask, 1'b1));
  bira_run("one row short", bira_setup(BiraShortMask));
endtask

// -----------------------------------------------------------------------------
// Main run before and after the spare test
// -----------------------------------------------------------------------------
task automatic bira_main_spare_main();
  /* verilator no_inline_task */
  march_add_fault(BiraRowMem, kz_stuck_at(kz_cell(1'b1, 2, 3), 1'b0));
  bira_dead_row(BiraRowMem, 1'b0, 12, 1'b1);
  march_add_fault(BiraBusyMem, kz_stuck_at(kz_cell(1'b0, 'h1F0, 30), 1'b1));
  bira_run("main first", bira_setup(BiraShortMask));
  bira_run("spare test", bira_setup(BiraShortMask, 1'b1));
  bira_run("main again", bira_setup(BiraShortMask));
endtask

// -----------------------------------------------------------------------------
// Two raw runs that add up
// -----------------------------------------------------------------------------
// The first solution goes to the segment by soft repair, and the second run
// keeps it on its spare index and adds the new row.
task automatic bira_accumulate();
  /* verilator no_inline_task */
  int rows[$];
  int bits[$];
  bira_dead_row(BiraRowMem, 1'b0, 200, 1'b0);
  bira_run("spare test", bira_setup(KZ_NUM_MEMS'(1) << BiraRowMem, 1'b1));
  bira_run("first rows", bira_setup(KZ_NUM_MEMS'(1) << BiraRowMem));
  bira_soft_repair("first rows");

  bira_dead_row(BiraRowMem, 1'b0, 900, 1'b1);
  bira_run("second rows", bira_setup(KZ_NUM_MEMS'(1) << BiraRowMem));
  rows = '{200, 900};
  bira_expect_lines("second rows", BiraRowMem, rows, bits);
  check(
      bira_models[BiraRowMem].sol.repair.row_en[0] &&
        bira_models[BiraRowMem].sol.repair.row_addr[0] == KZ_ROW_W'(200),
      "second rows: the held row left spare row 0");
endtask

// -----------------------------------------------------------------------------
// Runs that end early
// -----------------------------------------------------------------------------
task automatic bira_abort();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  kz_record_t records[$];

  march_add_fault(BiraRowMem, kz_stuck_at(kz_cell(1'b0, 'h10, 4), 1'b1));
  bira_run("complete", bira_setup(BiraShortMask));

  setup = bira_setup(BiraShortMask);
  march_model.run(setup);
  kz_op_check.arm(march_model, 1'b1);
  march_start(setup);
  u_wsp.idle(BiraAbortWait);
  u_wsp.run_cmd(KZ_CMD_ABORT);
  march_finish(setup, records, status);
  check(status.aborted, $sformatf("abort: %s", kz_status_str(status)));
  foreach (bira_models[mem]) begin
    if (setup.mem_mask[mem]) bira_models[mem].abandon(1'b0);
  end
  bira_check("aborted");
endtask

task automatic bira_stop_nth();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;

  march_add_fault(BiraBusyMem, kz_stuck_at(kz_cell(1'b0, 'h21, 4), 1'b1));
  march_add_fault(BiraBusyMem, kz_stuck_at(kz_cell(1'b0, 'h99, 8), 1'b0));
  setup            = bira_setup(BiraShortMask);
  setup.stop_mode  = KZ_STOP_NTH;
  setup.stop_count = KZ_COUNT_W'(BiraStopCount);
  march_run("stop on nth", setup, status);
  check(status.stopped, $sformatf("stop on nth: %s", kz_status_str(status)));
  foreach (bira_models[mem]) begin
    if (setup.mem_mask[mem]) bira_models[mem].abandon(1'b0);
  end
  bira_check("stop on nth");
endtask

// rst_ni in mid-run clears every solution, and a later run starts afresh
task automatic bira_reset_mid();
  /* verilator no_inline_task */
  kz_setup_t setup;

  march_add_fault(BiraRowMem, kz_stuck_at(kz_cell(1'b0, 'h400, 1), 1'b0));
  bira_run("before reset", bira_setup(BiraShortMask));

  setup = bira_setup(BiraShortMask);
  march_model.run(setup);
  kz_op_check.arm(march_model, 1'b1);
  march_start(setup);
  u_wsp.idle(BiraResetWait);
  bira_reset();
  bira_check("after reset");

  bira_run("spare test", bira_setup(BiraShortMask, 1'b1));
  bira_run("main array", bira_setup(BiraShortMask));
endtask

// -----------------------------------------------------------------------------
// Every read of one memory fails
// -----------------------------------------------------------------------------
// Bit 4 stuck at 0 and bit 21 stuck at 1 in every word fail every read, and
// two spare columns repair them.
task automatic bira_fail_every_read();
  /* verilator no_inline_task */
  int rows[$];
  int bits[$];
  bira_dead_bit(BiraBusyMem, 4, 1'b0);
  bira_dead_bit(BiraBusyMem, 21, 1'b1);
  bira_run("spare test", bira_setup('1, 1'b1));
  bira_run("every read", bira_setup('1));
  bits = '{4, 21};
  bira_expect_lines("every read", BiraBusyMem, rows, bits);
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_bira_test(input string name, output bit known);
  /* verilator no_inline_task */
  known = 1'b1;
  if (name.len() < 5 || name.substr(0, 4) != "bira_") begin
    known = 1'b0;
    return;
  end
  if (name != "bira_model_selftest") bira_begin();
  case (name)
    "bira_model_selftest":  bira_model_selftest();
    "bira_tester_flow":     bira_tester_flow();
    "bira_dead_line":       bira_dead_line();
    "bira_spare_stuck":     bira_spare_stuck();
    "bira_spare_dead":      bira_spare_dead();
    "bira_main_spare_main": bira_main_spare_main();
    "bira_accumulate":      bira_accumulate();
    "bira_abort":           bira_abort();
    "bira_stop_nth":        bira_stop_nth();
    "bira_reset_mid":       bira_reset_mid();
    "bira_fail_every_read": bira_fail_every_read();
    default:                known = 1'b0;
  endcase
endtask
