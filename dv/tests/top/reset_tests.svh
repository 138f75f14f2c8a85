// =============================================================================
// reset_tests.svh : wrapper reset and WIR mode crossings
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam realtime     ResetEdgeGuard     = 0.4;     // ns kept clear of every clk_i edge
localparam realtime     ResetFirstOffset   = 0.35;    // ns after the update edge
localparam realtime     ResetPopWindow     = 80.0;    // ns swept after a confirming update
localparam realtime     ResetCommandWindow = 75.0;    // ns swept after a command update
localparam realtime     ResetArrival       = 62.5;    // 5 clk_i cycles, latest command arrival
localparam int unsigned ResetRepeatWrck    = 8;       // WRCK cycles in which a repeat is allowed
localparam int unsigned ResetPopRuns       = 3;
localparam int unsigned ResetPopCells      = 10;      // stuck cells per run, three records each
localparam int unsigned ResetPopMem        = 8;       // 128 x 24, single port
localparam int unsigned ResetRepeatLimit   = 64;      // repeats allowed in one run
localparam realtime     ResetDenseStart    = 24.3;    // ns, dense sweep over the delivery
localparam realtime     ResetDenseWindow   = 20.0;
localparam int unsigned ResetRunTrials     = 24;
localparam int unsigned ResetRunDense      = 20;
localparam int unsigned ResetUcodeTrials   = 20;
localparam int unsigned ResetUcodeDense    = 16;
localparam int unsigned ResetUcodeEntry    = 1;
localparam int unsigned ResetAimSpan       = 80;      // WRCK cycles searched for a phase
localparam int unsigned ResetWirEdges      = 6;       // rising WRCK edges of a WIR scan
localparam int unsigned ResetEarlyEdges    = 7;       // WRCK edges left idle after the update
localparam int unsigned ResetLeaveWrck     = 8;       // WRCK cycles until the cells are on clk_i
localparam int unsigned ResetWrstnClk      = 8;       // clk_i cycles after wrstn_i, the same
localparam int unsigned ResetModeRounds    = 5;
localparam int unsigned ResetReportLimit   = 20;
localparam logic [KZ_NUM_MEMS-1:0] ResetTraffic = 16'h0120;  // memories 5 and 8
// verilog_format: on

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------
typedef enum int unsigned {
  RESET_FUNCTION,
  RESET_EXTEST,
  RESET_RING
} reset_mode_e;

// Mode watch, sampled at every rising clk_i edge
bit                     reset_mode_watch;
reset_mode_e            reset_mode_old;
reset_mode_e            reset_mode_new;
logic [KZ_NUM_MEMS-1:0] reset_mode_now;      // the last sample showed the new mode
logic [KZ_NUM_MEMS-1:0] reset_mode_left;     // a sample showed the new mode alone
longint unsigned        reset_mode_first;
longint unsigned        reset_mode_last;
bit                     reset_mode_frozen;
int unsigned            reset_mode_reports;

// Boundary register as shifted in, and what it drives in the two modes
kz_scan_t               reset_cells;
bit                     reset_cells_known;
bit                     reset_cells_moving;
kz_mem_req_t            reset_cell_req     [KZ_NUM_MEMS];
kz_mem_port_req_t       reset_cell_port    [KZ_NUM_MEMS][KZ_PORTS_MAX];
logic [KZ_DATA_W-1:0]   reset_cell_rdata   [KZ_NUM_MEMS][KZ_PORTS_MAX];

// System requests held on the memories without traffic
kz_sys_req_t            reset_held         [KZ_NUM_MEMS][KZ_PORTS_MAX];

realtime                reset_update_time;   // last UpdateWR edge
longint unsigned        reset_update_cycle;

initial begin
  reset_mode_watch   = 1'b0;
  reset_cells_known  = 1'b0;
  reset_cells_moving = 1'b0;
  reset_update_time  = 0.0;
  reset_update_cycle = 0;
end

always @(posedge wrck_i) begin
  if (updatewr === 1'b1) begin
    reset_update_time  = $realtime;
    reset_update_cycle = clk_cycles;
  end
end

// -----------------------------------------------------------------------------
// Wrapper reset timing
// -----------------------------------------------------------------------------
// Time since the last rising clk_i edge, which come at 6.25 ns and every
// 12.5 ns after it
function automatic realtime reset_clk_phase(input realtime moment);
  realtime since;
  since = moment - ClkPeriod / 2;
  return since - ClkPeriod * $floor(since / ClkPeriod);
endfunction

// Moves a moment forward until it is at least ResetEdgeGuard away from
// either clk_i edge, so that the reset never meets a sampling edge in zero
// time
function automatic realtime reset_clear_of_edges(input realtime moment);
  realtime half;
  realtime into;
  half = ClkPeriod / 2;
  into = moment - half * $floor(moment / half);
  if (into < ResetEdgeGuard) return moment + ResetEdgeGuard - into;
  if (into > half - ResetEdgeGuard) return moment + half - into + ResetEdgeGuard;
  return moment;
endfunction

// Waits for the next update of a data register and pulses wrstn_i offset
// after that edge. With offered_only set the pulse only follows a KZ_DIAG scan
// that shifted out a valid record, which the first shifted bit tells.
// dropped returns the distance from the update edge, or -1 without a pulse.
task automatic reset_drop_after_update(input realtime offset, input bit offered_only,
                                       output realtime dropped);
  /* verilator no_inline_task */
  bit      offered;
  realtime update_edge;
  dropped = -1.0;
  offered = 1'b1;
  if (offered_only) begin
    do @(posedge wrck_i); while (!(shiftwr === 1'b1 && selectwir === 1'b0));
    offered = wso === 1'b1;
  end
  do @(posedge wrck_i); while (!(updatewr === 1'b1 && selectwir === 1'b0));
  update_edge = $realtime;
  if (!offered) return;
  /* verilator lint_off ZERODLY */
  #(reset_clear_of_edges(update_edge + offset) - $realtime);
  /* verilator lint_on ZERODLY */
  dropped = $realtime - update_edge;
  u_wsp.pulse_wrstn(2);
endtask

function automatic realtime reset_sweep(input realtime window, input int unsigned index,
                                        input int unsigned count);
  return ResetFirstOffset + window * real'(index % count) / real'(count - 1);
endfunction

// The whole window first, then finer steps over the cycles of the delivery
function automatic realtime reset_command_offset(
    input int unsigned index, input int unsigned coarse, input int unsigned dense);
  if (index < coarse) return reset_sweep(ResetCommandWindow, index, coarse);
  return ResetDenseStart + ResetDenseWindow * real'(index - coarse) / real'(dense - 1);
endfunction

// =============================================================================
// Record drain across the pop
// =============================================================================
// One capture, shift and update of KZ_DIAG, with wrstn_i pulsed after the
// update when the capture held a record
task automatic reset_pop_step(input realtime offset, output bit valid, output kz_record_t rec,
                              output realtime dropped);
  /* verilator no_inline_task */
  fork
    diag_read_record(valid, rec);
    reset_drop_after_update(offset, 1'b1, dropped);
  join
  diag_idle(DIAG_RESET_EDGES);
endtask

// Drains the records of one run, one wrapper reset per confirmed record. The
// status record count taken after each reset must tell whether the next
// capture repeats the confirmed record or moves on.
task automatic reset_pop_drain(input string label, ref kz_record_t expected[$],
                               ref int unsigned step, input int unsigned steps,
                               ref int unsigned repeats, ref realtime offsets[$],
                               output bit drained);
  /* verilator no_inline_task */
  int unsigned next;
  int unsigned count;
  int unsigned total;
  int unsigned captures;
  bit          valid;
  bit          may_repeat;
  kz_record_t  rec;
  kz_status_t  status;
  realtime     offset;
  realtime     dropped;
  realtime     last_dropped;

  total        = expected.size();
  last_dropped = -1.0;
  next       = 0;
  count      = total;
  may_repeat = 1'b0;
  captures   = 0;
  forever begin
    offset = reset_sweep(ResetPopWindow, step, steps);
    reset_pop_step(offset, valid, rec, dropped);
    captures++;

    // Place the record against the model
    if (!valid) begin
      check(count == 0 && next == total, $sformatf(
            "%s: capture returned valid 0 with record_count %0d and %0d of %0d records drained",
            label,
            count,
            next,
            total
            ));
      break;
    end
    if (next < total && rec === expected[next]) begin
      check(count == total - next, $sformatf(
            "%s: record seq %0d offered with record_count %0d, expected %0d",
            label,
            rec.seq,
            count,
            total - next
            ));
      next++;
    end else if (next > 0 && rec === expected[next-1]) begin
      check(may_repeat, $sformatf(
            "%s: record seq %0d offered again without a wrapper reset in %0d WRCK cycles of its confirmation",
            label,
            rec.seq,
            ResetRepeatWrck
            ));
      check(count == total - next + 1, $sformatf(
            "%s: record seq %0d offered again with record_count %0d, expected %0d",
            label,
            rec.seq,
            count,
            total - next + 1
            ));
      repeats++;
      $display("%t %s: record seq %0d offered again after the reset at %0.2f ns", $realtime, label,
               rec.seq, last_dropped);
    end else begin
      int found;
      found = -1;
      foreach (expected[i]) begin
        if (expected[i] === rec) found = i;
      end
      if (next < total) begin
        error($sformatf(
              "%s: record %0d of the run differs in%s\n  seen     %s\n  expected %s",
              label,
              next,
              diag_check.record_diff(
                  rec, expected[next]
              ),
              kz_record_str(
                  rec
              ),
              kz_record_str(
                  expected[next]
              )
              ));
      end else begin
        error($sformatf("%s: record after the last one of the run: %s", label, kz_record_str(rec)));
      end
      if (found > int'(next)) begin
        error($sformatf("%s: records %0d to %0d of the run lost", label, next, found - 1));
        next = found + 1;
      end else if (found < 0) begin
        break;
      end
    end

    // The reset must have followed the confirming update
    if (dropped < 0.0) begin
      error($sformatf("%s: no wrapper reset after the record seq %0d", label, rec.seq));
      break;
    end
    offsets.push_back(dropped);
    last_dropped = dropped;
    may_repeat   = dropped < real'(ResetRepeatWrck) * WrckPeriod;
    step++;

    // Records left after the reset, the confirmed one included or not
    diag_idle(KZ_TB_STATUS_AGE);
    diag_peek_status(DIAG_PEEK_BITS, status);
    count = int'(status.record_count);
    check(status.records_waiting == (count != 0), $sformatf(
          "%s: records_waiting %0b with record_count %0d", label, status.records_waiting, count));
    check(count == total - next || count == total - next + 1, $sformatf(
          "%s: record_count %0d after the reset that followed seq %0d, expected %0d or %0d",
          label,
          count,
          rec.seq,
          total - next,
          total - next + 1
          ));
    if (captures > total + ResetRepeatLimit) begin
      error($sformatf("%s: %0d captures for %0d records", label, captures, total));
      break;
    end
  end
  drained = next == total;
  check(drained, $sformatf("%s: %0d of %0d records drained", label, next, total));
endtask

task automatic reset_wrstn_pop();
  /* verilator no_inline_task */
  kz_setup_t   setup;
  kz_status_t  status;
  kz_record_t  expected[$];
  realtime     offsets[$];
  realtime     earliest;
  realtime     latest;
  int unsigned step;
  int unsigned steps;
  int unsigned repeats;
  int unsigned records;
  bit          drained;

  setup   = diag_setup(16'(1) << ResetPopMem, 1, KZ_BG_SOLID, 1'b1);
  steps   = ResetPopRuns * 3 * ResetPopCells;
  step    = 0;
  repeats = 0;
  records = 0;

  // Three runs that each leave thirty records in the FIFO
  for (int unsigned run = 0; run < ResetPopRuns; run++) begin
    string label;
    label = $sformatf("run %0d", run);
    diag_clear_faults();
    for (int unsigned site = 0; site < ResetPopCells; site++) begin
      diag_stuck(ResetPopMem, 12 * site + 4 * run + 1, (7 * site + 3 * run) % 24, 1'b1);
    end
    diag_start(setup);
    diag_wait_idle(status);
    expected = diag_model.records;
    check(expected.size() == 3 * ResetPopCells, $sformatf(
          "%s: model predicts %0d records", label, expected.size()));
    check(int'(status.record_count) == expected.size() && status.records_waiting, $sformatf(
          "%s: record_count %0d before the drain, model %0d",
          label,
          status.record_count,
          expected.size()
          ));
    diag_check.final_status(status, label);
    diag_check.accesses(1'b0, label);

    // Records left behind would stall the next run, so stop here
    reset_pop_drain(label, expected, step, steps, repeats, offsets, drained);
    records += expected.size();
    if (!drained) return;
  end

  diag_read_status(status);
  diag_check.drained_status(status, "after the drains");

  earliest = ResetPopWindow;
  latest   = 0.0;
  foreach (offsets[i]) begin
    if (offsets[i] < earliest) earliest = offsets[i];
    if (offsets[i] > latest) latest = offsets[i];
  end
  check(offsets.size() >= records, $sformatf(
        "%0d wrapper resets for %0d records", offsets.size(), records));
  $display("%t pop: %0d records, %0d resets from %0.2f to %0.2f ns after the update, %0d repeats",
           $realtime, records, offsets.size(), earliest, latest, repeats);
endtask

// =============================================================================
// Command and microcode write across the delivery
// =============================================================================
kz_ref_pkg::kz_ref_access_t reset_variant_accesses[2][KZ_NUM_MEMS][$];
int unsigned                reset_variant_fails   [2][KZ_NUM_MEMS];
bit                         reset_variant_go      [2];

function automatic void reset_keep_variant(input int unsigned index);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    reset_variant_accesses[index][mem] = diag_model.accesses[mem];
    reset_variant_fails[index][mem]    = diag_model.fail_count[mem];
  end
  reset_variant_go[index] = diag_model.go;
endfunction

function automatic bit reset_seen_matches(input int unsigned index);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (diag_check.seen[mem].size() != reset_variant_accesses[index][mem].size()) return 1'b0;
    foreach (diag_check.seen[mem][i]) begin
      if (!diag_check.same_access(diag_check.seen[mem][i], reset_variant_accesses[index][mem][i]))
        return 1'b0;
    end
  end
  return 1'b1;
endfunction

function automatic bit reset_variants_differ();
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (reset_variant_accesses[0][mem].size() != reset_variant_accesses[1][mem].size()) return 1'b1;
    foreach (reset_variant_accesses[0][mem][i]) begin
      if (!diag_check.same_access(
              reset_variant_accesses[0][mem][i], reset_variant_accesses[1][mem][i]
          )) begin
        return 1'b1;
      end
    end
  end
  return 1'b0;
endfunction

function automatic int unsigned reset_seen_total();
  int unsigned total;
  total = 0;
  foreach (diag_check.seen[mem]) total += diag_check.seen[mem].size();
  return total;
endfunction

// A run that was not started leaves the result of the one before it
function automatic void reset_same_result(input string label, input kz_status_t status,
                                          input kz_status_t previous);
  check(
      !status.busy && status.done == previous.done && status.go == previous.go &&
          status.stopped == previous.stopped && status.aborted == previous.aborted &&
          status.errors == '0 && status.owned == previous.owned &&
          status.fail_mask == previous.fail_mask && status.run_cycles == previous.run_cycles &&
          status.session_count == previous.session_count,
      $sformatf(
      "%s: no run started, yet the status moved\n  now    %s\n  before %s",
      label,
      kz_status_str(
          status
      ),
      kz_status_str(
          previous
      )
      ));
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    check(status.fail_count[mem] == previous.fail_count[mem], $sformatf(
          "%s: no run started, fail_count[%0d] %0d, before %0d",
          label,
          mem,
          status.fail_count[mem],
          previous.fail_count[mem]
          ));
  end
endfunction

// A RUN update with wrstn_i pulsed offset after it. The run either starts
// with the setup that was sent, which the pins and the status show against
// the model, or leaves no trace.
task automatic reset_run_trial(input string label, input kz_setup_t setup, input realtime offset,
                               ref kz_status_t previous, output bit started);
  /* verilator no_inline_task */
  kz_status_t status;
  realtime    dropped;

  diag_write_setup(setup);
  diag_check.clear_seen();
  diag_watch = 1'b1;
  fork
    diag_run_cmd(KZ_CMD_RUN);
    reset_drop_after_update(offset, 1'b0, dropped);
  join
  diag_idle(DIAG_RESET_EDGES);
  diag_model.run(setup);
  diag_idle(DIAG_START_SETTLE);
  diag_wait_idle(status);

  started = reset_seen_total() != 0;
  if (started) begin
    diag_check.final_status(status, label);
    diag_check.accesses(1'b0, label);
    check(status.owned == (previous.owned | setup.mem_mask), $sformatf(
          "%s: owned 0x%04h, expected 0x%04h", label, status.owned, previous.owned | setup.mem_mask
          ));
  end else begin
    reset_same_result(label, status, previous);
  end
  check(started || dropped < ResetArrival + ResetEdgeGuard, $sformatf(
        "%s: wrapper reset %0.2f ns after the update, when the command had arrived, and no run",
        label,
        dropped
        ));
  $display("%t %s: wrstn_i %0.2f ns after the RUN update (clk_i phase %0.2f ns), run %s",
           $realtime, label, dropped, reset_clk_phase(reset_update_time + dropped),
           started ? "started" : "not started");
  previous = status;
endtask

// A microcode write of entry ResetUcodeEntry with wrstn_i pulsed offset
// after its update, then a run of the RAM image. Its pins and status must
// be those of the old word or of the new one.
task automatic reset_ucode_trial(input string label, input logic [KZ_UCODE_W-1:0] words[2],
                                 input kz_setup_t setup, input realtime offset,
                                 ref int unsigned held, output bit taken);
  /* verilator no_inline_task */
  kz_status_t  status;
  realtime     dropped;
  int unsigned written;
  int          matched;

  written = 1 - held;
  fork
    diag_ucode_write(KZ_UCODE_ADDR_W'(ResetUcodeEntry), words[written]);
    reset_drop_after_update(offset, 1'b0, dropped);
  join
  diag_idle(DIAG_RESET_EDGES);

  diag_check.clear_seen();
  diag_watch = 1'b1;
  diag_write_setup(setup);
  diag_run_cmd(KZ_CMD_RUN);
  diag_idle(DIAG_START_SETTLE);
  diag_wait_idle(status);

  matched = -1;
  if (reset_seen_matches(written)) matched = int'(written);
  else if (reset_seen_matches(held)) matched = int'(held);
  taken = matched == int'(written);
  if (matched < 0) begin
    error($sformatf(
          "%s: the image run matches neither word of entry %0d (%0d accesses)",
          label,
          ResetUcodeEntry,
          reset_seen_total()
          ));
  end else begin
    check(
        !status.busy && status.done && !status.aborted && status.errors == '0 &&
            status.go == reset_variant_go[matched] &&
            int'(status.fail_count[ResetPopMem]) == reset_variant_fails[matched][ResetPopMem],
        $sformatf(
        "%s: status of the image run with the %s word: %s",
        label,
        taken ? "new" : "old",
        kz_status_str(
            status
        )
        ));
    held = matched;
  end
  check(taken || dropped < ResetArrival + ResetEdgeGuard, $sformatf(
        "%s: wrapper reset %0.2f ns after the update, when the write had arrived, and the old word kept",
        label,
        dropped
        ));
  $display("%t %s: wrstn_i %0.2f ns after the KZ_UCODE update, entry holds the %s word", $realtime,
           label, dropped, taken ? "new" : "old");
endtask

task automatic reset_wrstn_command();
  /* verilator no_inline_task */
  kz_setup_t             setups[2];
  kz_setup_t             program_setup;
  kz_status_t            previous;
  kz_status_t            status;
  logic [KZ_UCODE_W-1:0] image[$];
  logic [KZ_UCODE_W-1:0] words[2];
  int unsigned           held;
  int unsigned           started_runs;
  int unsigned           taken_writes;
  bit                    started;
  bit                    taken;

  // Two setups with different memories, algorithms and results
  diag_stuck(ResetPopMem, 3, 4, 1'b1);
  diag_stuck(ResetPopMem, 77, 20, 1'b1);
  diag_stuck(0, 9, 6, 1'b1);
  setups[0]                = diag_setup(16'h0100, 1, KZ_BG_SOLID, 1'b0);
  setups[1]                = diag_setup(16'h0101, 2, KZ_BG_SOLID | KZ_BG_CHECKER, 1'b0);
  setups[1].order          = KZ_ORDER_FAST_ROW;

  // Result to compare a run that did not start with
  diag_start(setups[1]);
  diag_wait_idle(previous);
  diag_check.final_status(previous, "first run");
  diag_check.accesses(1'b0, "first run");

  // RUN updates with wrstn_i across the delivery
  started_runs = 0;
  for (int unsigned trial = 0; trial < ResetRunTrials + ResetRunDense; trial++) begin
    reset_run_trial($sformatf("run trial %0d", trial), setups[trial%2], reset_command_offset(
                    trial, ResetRunTrials, ResetRunDense), previous, started);
    if (started) started_runs++;
  end

  // Microcode writes of one entry, alternating between two elements
  diag_clear_faults();
  words[0] = kz_ref_pkg::kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0, KZ_UOP_W1);
  words[1] = kz_ref_pkg::kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R0, KZ_UOP_W0, KZ_UOP_W1);
  image  = '{
      kz_ref_pkg::kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0),
      words[0],
      kz_ref_pkg::kz_ref_elem(KZ_DIR_ANY, KZ_UOP_R1),
      kz_ref_pkg::kz_ref_end()
  };
  diag_load_ucode(image);
  program_setup = diag_setup(16'(1) << ResetPopMem, 0, KZ_BG_SOLID, 1'b0);
  for (int unsigned index = 0; index < 2; index++) begin
    diag_model.load_ucode(ResetUcodeEntry, words[index]);
    diag_model.run(program_setup);
    reset_keep_variant(index);
  end
  check(reset_variants_differ(), "testbench: the two words give the same pins");
  held         = 0;
  taken_writes = 0;
  for (int unsigned trial = 0; trial < ResetUcodeTrials + ResetUcodeDense; trial++) begin
    reset_ucode_trial($sformatf("ucode trial %0d", trial), words, program_setup,
                      reset_command_offset(trial, ResetUcodeTrials, ResetUcodeDense), held, taken);
    if (taken) taken_writes++;
  end
  diag_model.load_ucode(ResetUcodeEntry, words[held]);

  // A normal run with records afterwards
  diag_stuck(ResetPopMem, 40, 11, 1'b1);
  diag_stuck(ResetPopMem, 41, 12, 1'b0);
  diag_stuck(0, 17, 1, 1'b1);
  diag_start(diag_setup(16'h0101, 1, KZ_BG_SOLID | KZ_BG_CHECKER, 1'b1));
  diag_finish_run("run after the trials", status);

  $display("%t command: %0d of %0d runs started, %0d of %0d microcode writes taken", $realtime,
           started_runs, ResetRunTrials + ResetRunDense, taken_writes,
           ResetUcodeTrials + ResetUcodeDense);
endtask

// =============================================================================
// WIR mode changes under system traffic
// =============================================================================
// Functional: every port follows its system request and the memory read data
function automatic bit reset_function_ok(input int unsigned mem);
  kz_ref_word_t         data_bits;
  logic [KZ_ADDR_W-1:0] addr_bits;
  if (lock[mem] !== 1'b0 || mem_req[mem].raw !== 1'b0) return 1'b0;
  data_bits = kz_ref_low_bits(int'(MEM_CFG[mem].width));
  addr_bits = KZ_ADDR_W'((1 << MEM_CFG[mem].depth_log2) - 1);
  for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
    kz_sys_req_t          request;
    kz_mem_port_req_t     pins;
    logic [KZ_DATA_W-1:0] rdata;
    bit                   writes;
    request = (port == 0) ? sys_req[mem] : sys_port_req[mem][port];
    pins    = mp_pins(mem, port);
    writes  = kz_port_writes(MEM_CFG[mem], port);
    rdata   = kz_port_reads(MEM_CFG[mem], port) ?
        KZ_DATA_W'(mp_mem_rdata(mem, port) & data_bits) : '0;
    if (pins.ce !== request.ce || pins.we !== (writes ? request.we : 1'b0) ||
        pins.spare_row !== 1'b0 || (pins.addr & addr_bits) !== (request.addr & addr_bits)) begin
      return 1'b0;
    end
    if (writes && ((pins.wdata & data_bits) !== (kz_ref_word_t'(request.wdata) & data_bits) ||
                   (pins.wmask & data_bits) !== (kz_ref_word_t'(request.wmask) & data_bits))) begin
      return 1'b0;
    end
    if (!writes && (pins.wdata !== '0 || pins.wmask !== '0)) return 1'b0;
    if (mp_sys_rdata(mem, port) !== rdata) return 1'b0;
  end
  return 1'b1;
endfunction

// External or ring test: pins from the input cells with CE and WE low, and
// sys_rdata_o from the output cells or zero. While the cells shift, or
// before they are known, only what does not depend on them is compared.
function automatic bit reset_serial_ok(input int unsigned mem, input bit ring);
  bit exact;
  if (lock[mem] !== 1'b1) return 1'b0;
  exact = reset_cells_known && !reset_cells_moving;
  for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
    kz_mem_port_req_t pins;
    pins = mp_pins(mem, port);
    if (pins.ce !== 1'b0 || pins.we !== 1'b0) return 1'b0;
    if (ring && mp_sys_rdata(mem, port) !== '0) return 1'b0;
    if (!exact) continue;
    if (port == 0 && mem_req[mem] !== reset_cell_req[mem]) return 1'b0;
    if (port != 0 && mem_port_req[mem][port] !== reset_cell_port[mem][port]) return 1'b0;
    if (!ring && mp_sys_rdata(mem, port) !== reset_cell_rdata[mem][port]) return 1'b0;
  end
  return 1'b1;
endfunction

function automatic bit reset_mode_ok(input int unsigned mem, input reset_mode_e mode);
  for (int unsigned port = mp_port_count(mem); port < KZ_PORTS_MAX; port++) begin
    if (mem_port_req[mem][port] !== '0 || sys_port_rdata[mem][port] !== '0) return 1'b0;
  end
  case (mode)
    RESET_FUNCTION: return reset_function_ok(mem);
    RESET_EXTEST:   return reset_serial_ok(mem, 1'b0);
    default:        return reset_serial_ok(mem, 1'b1);
  endcase
endfunction

function automatic void reset_mode_report(input int unsigned mem, input string what);
  reset_mode_reports++;
  if (reset_mode_reports > ResetReportLimit) begin
    errors++;
    return;
  end
  error($sformatf(
        "modes %s to %s: mem %0d %s: lock=%b ce=%b we=%b addr=0x%0h raw=%b sys_rdata=0x%0h, cells addr=0x%0h rdata=0x%0h",
        reset_mode_old.name(),
        reset_mode_new.name(),
        mem,
        what,
        lock[mem],
        mem_req[mem].ce,
        mem_req[mem].we,
        mem_req[mem].addr,
        mem_req[mem].raw,
        sys_rdata[mem],
        reset_cell_req[mem].addr,
        reset_cell_rdata[mem][0]
        ));
endfunction

function automatic void reset_check_modes();
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    bit old_ok;
    bit new_ok;
    old_ok = reset_mode_ok(mem, reset_mode_old);
    new_ok = (reset_mode_new == reset_mode_old) ? old_ok : reset_mode_ok(mem, reset_mode_new);
    reset_mode_now[mem] = new_ok;
    if (!old_ok && !new_ok) begin
      reset_mode_report(mem, "in neither mode");
    end else if (new_ok && !old_ok && !reset_mode_left[mem]) begin
      reset_mode_left[mem] = 1'b1;
      if (reset_mode_left == KZ_NUM_MEMS'(1) << mem) reset_mode_first = clk_cycles;
      if (!reset_mode_frozen) reset_mode_last = clk_cycles;
    end else if (old_ok && !new_ok && reset_mode_left[mem]) begin
      reset_mode_report(mem, "back in the old mode");
    end
  end
endfunction

always @(posedge clk_i) begin
  if (reset_mode_watch) reset_check_modes();
end

// -----------------------------------------------------------------------------
// Boundary register contents
// -----------------------------------------------------------------------------
// Memory 0's CE cell leaves first and is kept 0, because WSO may still be
// gated at the 8th edge. Memories with traffic keep their output cells 0,
// since the system driver expects a locked read to return 0.
function automatic kz_scan_t reset_random_cells();
  kz_scan_t bits;
  bits = '0;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    int unsigned          offset;
    kz_ref_word_t         test_bits;
    logic [KZ_ADDR_W-1:0] addr_bits;
    kz_mem_req_t          inputs;
    kz_ref_word_t         outputs;
    offset       = kz_ref_wbr_offset(MEM_CFG, mem);
    test_bits    = kz_ref_low_bits(kz_ref_test_width(MEM_CFG[mem], 1'b1));
    addr_bits    = KZ_ADDR_W'((1 << MEM_CFG[mem].depth_log2) - 1);
    inputs       = kz_mem_req_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                                  $urandom()});
    inputs.addr  = inputs.addr & addr_bits;
    inputs.wdata = inputs.wdata & test_bits;
    inputs.wmask = inputs.wmask & test_bits;
    if (mem == 0) inputs.ce = 1'b0;
    outputs = ResetTraffic[mem] ? '0 : kz_ref_word_t'({$urandom(), $urandom(), $urandom()}) &
        test_bits;
    kz_ref_wbr_put(bits, offset, MEM_CFG[mem], inputs, outputs);
    for (int unsigned port = 1; port < mp_port_count(mem); port++) begin
      kz_mem_port_req_t cells;
      cells       = kz_mem_port_req_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                                        $urandom()});
      cells.addr  = cells.addr & addr_bits;
      cells.wdata = cells.wdata & test_bits;
      cells.wmask = cells.wmask & test_bits;
      outputs     = ResetTraffic[mem] ? '0 :
          kz_ref_word_t'({$urandom(), $urandom(), $urandom()}) & test_bits;
      kz_ref_wbr_put_port(bits, offset, MEM_CFG[mem], port, cells, outputs);
    end
  end
  return bits;
endfunction

// Pins and system read data that the cells give in the two modes
function automatic void reset_decode_cells();
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    int unsigned  offset;
    kz_ref_word_t data_bits;
    kz_mem_req_t  inputs;
    kz_ref_word_t outputs;
    offset    = kz_ref_wbr_offset(MEM_CFG, mem);
    data_bits = kz_ref_low_bits(int'(MEM_CFG[mem].width));
    kz_ref_wbr_get(reset_cells, offset, MEM_CFG[mem], inputs, outputs);
    reset_cell_req[mem]      = kz_ref_wbr_pins(MEM_CFG[mem], inputs);
    reset_cell_req[mem].ce   = 1'b0;
    reset_cell_req[mem].we   = 1'b0;
    reset_cell_rdata[mem][0] = kz_port_reads(MEM_CFG[mem], 0) ? KZ_DATA_W'(outputs & data_bits) :
        '0;
    for (int unsigned port = 1; port < KZ_PORTS_MAX; port++) begin
      kz_mem_port_req_t cells;
      cells   = '0;
      outputs = '0;
      if (port < mp_port_count(mem)) begin
        kz_ref_wbr_get_port(reset_cells, offset, MEM_CFG[mem], port, cells, outputs);
      end
      cells.ce                    = 1'b0;
      cells.we                    = 1'b0;
      reset_cell_port[mem][port]  = cells;
      reset_cell_rdata[mem][port] = (port < mp_port_count(mem) && kz_port_reads(MEM_CFG[mem], port)) ?
          KZ_DATA_W'(outputs & data_bits) : '0;
    end
  end
endfunction

function automatic void reset_hold_requests();
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (ResetTraffic[mem]) continue;
    for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
      mp_sys_hold(mem, port, reset_held[mem][port]);
    end
  end
endfunction

// Shifts a new random content through the whole chain. What comes out must
// be the content shifted in before, whatever modes came in between. In
// external test the shifted bits pass the output cells of the memories with
// traffic, and the system driver would take them for a locked read that is
// not 0, so the traffic pauses for the shift.
task automatic reset_refill(input string label);
  /* verilator no_inline_task */
  kz_scan_t shifted;
  kz_scan_t captured;
  bit       pause;
  shifted            = reset_random_cells();
  pause              = reset_mode_new == RESET_EXTEST;
  if (pause) u_sys.stop_random();
  reset_cells_moving = 1'b1;
  u_wsp.scan(1'b0, extest_length, shifted, captured, 1'b0, 1'b0);
  if (reset_cells_known) begin
    check((captured & wsp_ones(extest_length)) === reset_cells, $sformatf(
          "%s: the chain shifted out other cells than were shifted in before", label));
  end
  reset_cells        = shifted;
  reset_cells_known  = 1'b1;
  reset_decode_cells();
  reset_cells_moving = 1'b0;
  if (pause) begin
    reset_hold_requests();
    u_sys.start_random(ResetTraffic);
  end
endtask

// -----------------------------------------------------------------------------
// Transitions
// -----------------------------------------------------------------------------
function automatic kz_wir_e reset_mode_code(input reset_mode_e mode);
  case (mode)
    RESET_EXTEST: return KZ_WIR_EXTEST;
    RESET_RING:   return KZ_WIR_INTEST_RING;
    default:      return KZ_WIR_BYPASS;
  endcase
endfunction

// Distance of two clk_i phases around the cycle
function automatic realtime reset_phase_distance(input realtime first, input realtime second);
  realtime distance;
  distance = (first > second) ? first - second : second - first;
  return (distance > ClkPeriod / 2) ? ClkPeriod - distance : distance;
endfunction

// Idles until the rising WRCK edge edges_ahead from the next falling edge
// lands at the given time after a rising clk_i edge, and returns that time
task automatic reset_aim(input realtime phase, input int unsigned edges_ahead,
                         output realtime aimed);
  /* verilator no_inline_task */
  realtime     fall_time;
  realtime     best_distance;
  int unsigned best;
  u_wsp.idle(1);
  fall_time     = $realtime;
  best          = 0;
  best_distance = ClkPeriod;
  for (int unsigned cycles = 0; cycles < ResetAimSpan; cycles++) begin
    realtime edge_time;
    edge_time = fall_time + (real'(cycles + edges_ahead) - 0.5) * WrckPeriod;
    if (reset_phase_distance(reset_clk_phase(edge_time), phase) < best_distance) begin
      best_distance = reset_phase_distance(reset_clk_phase(edge_time), phase);
      best          = cycles;
    end
  end
  aimed = fall_time + (real'(best + edges_ahead) - 0.5) * WrckPeriod;
  if (best != 0) u_wsp.idle(best);
endtask

function automatic void reset_arm(input reset_mode_e target);
  reset_mode_new    = target;
  reset_mode_left   = '0;
  reset_mode_first  = 0;
  reset_mode_last   = 0;
  reset_mode_frozen = 1'b0;
endfunction

// Memories that tell the modes apart only once the cells move are left out
// of the switch-over times
function automatic void reset_mode_freeze();
  reset_mode_frozen = 1'b1;
endfunction

// One WIR update from the current mode to target, with its update edge at
// the given clk_i phase
task automatic reset_wir_step(input reset_mode_e target, input realtime phase);
  /* verilator no_inline_task */
  string           label;
  apb_word_t       word;
  realtime         aimed;
  longint unsigned update_rise;
  longint unsigned update_cycle;

  label = $sformatf("%s to %s at %0.1f ns", reset_mode_old.name(), target.name(), phase);
  reset_aim(phase, ResetWirEdges, aimed);
  reset_arm(target);
  u_wsp.wir1(reset_mode_code(target));
  update_rise  = u_wsp.last_update_rise;
  update_cycle = reset_update_cycle;
  check(reset_update_time - aimed < 0.001 && aimed - reset_update_time < 0.001, $sformatf(
        "%s: testbench aimed the update at %0.3f ns, it came at %0.3f ns",
        label,
        aimed,
        reset_update_time
        ));

  if (target == RESET_FUNCTION) begin
    // Back on clk_i within 8 WRCK cycles, and functional by then
    /* verilator lint_off ZERODLY */
    #(reset_update_time + real'(ResetLeaveWrck) * WrckPeriod - $realtime);
    /* verilator lint_on ZERODLY */
    check(reset_mode_now == '1, $sformatf(
          "%s: memories 0x%04h not functional %0d WRCK cycles after the update",
          label,
          ~reset_mode_now,
          ResetLeaveWrck
          ));
    apb_read_status(label, word);
    check(!apb_flag("STATUS_WBR_ON_WRCK", word), $sformatf(
          "%s: cells not on clk_i %0d WRCK cycles after the update, STATUS 0x%08h",
          label,
          ResetLeaveWrck,
          word
          ));
  end else begin
    // Nothing is shifted before the 8th edge, and the memories must be in the
    // new mode by then
    u_wsp.idle(ResetEarlyEdges);
    check(u_wsp.next_rise() == update_rise + 64'(ResetEarlyEdges) + 1, $sformatf(
          "%s: testbench starts the shift at edge %0d after the update",
          label,
          u_wsp.next_rise() - update_rise
          ));
    check(reset_mode_now == '1, $sformatf(
          "%s: memories 0x%04h not in the new mode by the 8th WRCK edge", label, ~reset_mode_now));
    reset_mode_freeze();

    // The shift from the 8th edge on acts, and the status shows the cells on
    // WRCK
    fork
      reset_refill(label);
      begin
        while (u_wsp.rise_count < update_rise + 64'(ResetEarlyEdges) + 1) @(posedge wrck_i);
        @(posedge clk_i);
        apb_read_status(label, word);
        check(apb_flag("STATUS_WBR_ON_WRCK", word), $sformatf(
              "%s: cells not on WRCK after the 8th WRCK edge, STATUS 0x%08h", label, word));
      end
    join
  end
  check(reset_mode_left != '0, $sformatf("%s: no memory told the two modes apart", label));
  if (reset_mode_left != '0) begin
    $display(
        "%t %s: update at clk_i phase %0.2f ns, modes changed %0d to %0d clk_i cycles after it",
        $realtime, label, reset_clk_phase(reset_update_time), reset_mode_first - update_cycle,
        reset_mode_last - update_cycle);
  end
  reset_mode_old = target;
endtask

// wrstn_i from external or ring test, dropped at the given time after a
// rising clk_i edge. The cells return to clk_i within 8 clk_i cycles.
task automatic reset_wrstn_step(input realtime phase);
  /* verilator no_inline_task */
  string           label;
  apb_word_t       word;
  longint unsigned dropped;

  label = $sformatf("wrstn_i from %s at %0.1f ns", reset_mode_old.name(), phase);
  reset_arm(RESET_FUNCTION);
  @(posedge clk_i);
  /* verilator lint_off ZERODLY */
  #(phase);
  /* verilator lint_on ZERODLY */
  dropped = clk_cycles;
  fork
    u_wsp.pulse_wrstn(2);
    begin
      wait_clk(ResetWrstnClk);
      check(reset_mode_now == '1, $sformatf(
            "%s: memories 0x%04h not functional %0d clk_i cycles after wrstn_i",
            label,
            ~reset_mode_now,
            ResetWrstnClk
            ));
      apb_read_status(label, word);
      check(!apb_flag("STATUS_WBR_ON_WRCK", word), $sformatf(
            "%s: cells not on clk_i %0d clk_i cycles after wrstn_i, STATUS 0x%08h",
            label,
            ResetWrstnClk,
            word
            ));
    end
  join
  u_wsp.idle(DIAG_RESET_EDGES);
  check(reset_mode_left != '0, $sformatf("%s: no memory told the two modes apart", label));
  if (reset_mode_left != '0) begin
    $display("%t %s: modes changed %0d to %0d clk_i cycles after it", $realtime, label,
             reset_mode_first - dropped, reset_mode_last - dropped);
  end
  reset_mode_old    = RESET_FUNCTION;
  reset_cells_known = 1'b0;
endtask

task automatic reset_wir_modes();
  /* verilator no_inline_task */
  reset_mode_e path  [6];
  realtime     phases[ResetModeRounds];

  path   = '{RESET_RING, RESET_FUNCTION, RESET_RING, RESET_EXTEST, RESET_FUNCTION, RESET_EXTEST};
  phases = '{0.6, 3.1, 5.7, 8.6, 11.7};

  // Functional memories with traffic, reads held on the others
  u_apb.set_gap(0, 0);
  kz_func_state.serial = 1'b1;
  kz_ref_external_test = 1'b1;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    for (int unsigned port = 0; port < KZ_PORTS_MAX; port++) begin
      reset_held[mem][port] = '0;
      if (port < mp_port_count(mem) && kz_port_reads(MEM_CFG[mem], port)) begin
        reset_held[mem][port].ce   = 1'b1;
        reset_held[mem][port].addr = KZ_ADDR_W'($urandom_range((1 << MEM_CFG[mem].depth_log2) - 1));
      end
    end
  end
  reset_hold_requests();
  u_sys.start_random(ResetTraffic);
  wait_clk(20);

  reset_mode_old    = RESET_FUNCTION;
  reset_mode_new    = RESET_FUNCTION;
  reset_mode_left   = '0;
  reset_cells_known = 1'b0;
  reset_mode_watch  = 1'b1;

  // Every direction at every phase, starting and ending in external test
  reset_wir_step(RESET_EXTEST, phases[0]);
  for (int unsigned round = 0; round < ResetModeRounds; round++) begin
    foreach (path[i]) reset_wir_step(path[i], phases[(round+i)%ResetModeRounds]);
  end

  // wrstn_i from both modes
  reset_wrstn_step(2.9);
  reset_wir_step(RESET_RING, phases[1]);
  reset_wrstn_step(9.4);
  reset_wir_step(RESET_EXTEST, phases[3]);
  reset_wrstn_step(6.9);
  reset_wir_step(RESET_RING, phases[4]);
  reset_wrstn_step(0.8);

  // Function again, with the transparency monitor back on
  wait_clk(20);
  reset_mode_watch = 1'b0;
  u_sys.stop_random();
  mp_sys_drop();
  kz_ref_external_test = 1'b0;
  kz_func_state.serial = 1'b0;
  wait_clk(100);
  check(lock === '0, $sformatf("lock_o 0x%04h at the end", lock));
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (ResetTraffic[mem]) begin
      check(u_sys.random_reads[mem] > 0, $sformatf("no system read of memory %0d was checked", mem
            ));
    end
  end
  $display("%t modes: %0d mode reports", $realtime, reset_mode_reports);
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_reset_test(input string name, output bit known);
  /* verilator no_inline_task */
  known = name.len() > 6 && name.substr(0, 5) == "reset_";
  if (!known) return;
  diag_watch              = 1'b0;
  diag_model              = new(MEM_CFG);
  diag_model.power_budget = KZ_DEFAULT_BUDGET;
  diag_check              = new(diag_model);
  reset_mode_reports      = 0;
  case (name)
    "reset_wrstn_pop":     reset_wrstn_pop();
    "reset_wrstn_command": reset_wrstn_command();
    "reset_wir_modes": begin
      extest_begin();
      reset_wir_modes();
    end
    default:               known = 1'b0;
  endcase
  errors += diag_check.errors;
endtask

task automatic dispatch_reset(input string name, output bit known);
  /* verilator no_inline_task */
  run_reset_test(name, known);
endtask
