// =============================================================================
// wbr_clock_tests.svh : WBR clock mux under close WIR updates
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int unsigned WbrLeaveWrck   = 8;       // WRCK cycles until the cells are on clk_i
localparam int unsigned WbrGapFirst    = 5;       // update gap of a WIR scan without capture
localparam int unsigned WbrGapLast     = 10;
localparam int unsigned WbrGapShort    = 4;       // update gap of a 3-bit WIR shift
localparam int unsigned WbrScanEdges   = KZ_WIR_W + 2;  // capture, shift and update
localparam int unsigned WbrArrival     = 7;       // clk_i cycles from UpdateWR to arrival
localparam int unsigned WbrAbortEnd    = 40;      // clk_i cycles from an abort's arrival to the end
localparam int unsigned WbrLeadIn      = 2;       // clk_i cycles swept past the run's end
localparam int unsigned WbrFineGapLast = 6;       // wider gaps are swept in coarse steps
localparam int unsigned WbrCoarseWrck  = 2;       // WRCK cycles of a coarse step
localparam int unsigned WbrCutTrials   = 2;       // runs cut short before the sweep stops
localparam int unsigned WbrJitter      = 2;       // clk_i cycles of the RUN crossing
localparam int unsigned WbrCloseCycles = 8;       // clk_i cycles before the second update
localparam int unsigned WbrWatchAfter  = 4;       // clk_i cycles polled past the limit
localparam int unsigned WbrReadSettle  = 3;       // clk_i cycles from a read's start to its data
localparam int unsigned WbrRounds      = 3;
localparam int unsigned WbrStatusBits  = 10;      // KZ_STATUS up to wbr_on_wrck
`ifdef KZ_PNR_CLUSTER
localparam logic [KZ_NUM_MEMS-1:0] WbrOneMask  = 16'h0100;  // 64 x 8
localparam logic [KZ_NUM_MEMS-1:0] WbrTailMask = 16'h4001;  // 64 x 8, read latencies 1 and 2
`else
localparam logic [KZ_NUM_MEMS-1:0] WbrOneMask  = 16'h0100;  // 128 x 24
localparam logic [KZ_NUM_MEMS-1:0] WbrTailMask = 16'h0001;  // 64 x 8 2R2W, two port passes
`endif
// verilog_format: on

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------
typedef struct {
  realtime   moment;  // start of the read
  apb_word_t word;
} wbr_sample_t;

typedef enum int unsigned {
  WBR_BEFORE,
  WBR_BETWEEN,
  WBR_AFTER
} wbr_place_e;

realtime     wbr_update_time;  // last UpdateWR edge
realtime     wbr_end_time;  // first rise of irq_o after the clear
int unsigned wbr_ends;
bit          wbr_watching;
bit          wbr_second_done;
realtime     wbr_watch_until;
wbr_sample_t wbr_samples[$];

// Sweep summary by gap
int unsigned wbr_before[WbrGapLast+1];
int unsigned wbr_between[WbrGapLast+1];
int unsigned wbr_close[WbrGapLast+1];
int unsigned wbr_after[WbrGapLast+1];
int unsigned wbr_trials[WbrGapLast+1];
int unsigned wbr_on_trials;
realtime     wbr_back_latest;

initial begin
  wbr_update_time = 0.0;
  wbr_end_time    = 0.0;
  wbr_ends        = 0;
  wbr_watching    = 1'b0;
  wbr_second_done = 1'b0;
  wbr_watch_until = 0.0;
end

always @(posedge wrck_i) begin
  if (updatewr === 1'b1) wbr_update_time = $realtime;
end

always @(posedge irq) begin
  if (wbr_ends == 0) wbr_end_time = $realtime;
  wbr_ends++;
end

function automatic string wbr_name(input kz_wir_e code);
  case (code)
    KZ_WIR_EXTEST:      return "WS_EXTEST";
    KZ_WIR_INTEST_RING: return "WS_INTEST_RING";
    KZ_WIR_BYPASS:      return "WS_BYPASS";
    KZ_WIR_STATUS:      return "KZ_STATUS";
    KZ_WIR_SETUP:       return "KZ_SETUP";
    default:            return code.name();
  endcase
endfunction

function automatic real wbr_wrck(input realtime span);
  return span / wrck_period;
endfunction

task automatic wbr_begin();
  /* verilator no_inline_task */
  realtime phase;
  apb_begin();
  u_apb.set_gap(0, 0);
  apb_store("irq enable", apb_reg("IRQ_ENABLE"), apb_mask("IRQ_DONE"));
  foreach (wbr_trials[gap]) begin
    wbr_before[gap]  = 0;
    wbr_between[gap] = 0;
    wbr_close[gap]   = 0;
    wbr_after[gap]   = 0;
    wbr_trials[gap]  = 0;
  end
  wbr_on_trials   = 0;
  wbr_back_latest = -1.0;
  phase           = real'(kz_mix64(seed) % 64'd5000) / 100.0;
  $display("%t wbr: WRCK period %0.2f ns, start phase %0.2f ns", $realtime, wrck_period, phase);
endtask

// -----------------------------------------------------------------------------
// Serial sequence
// -----------------------------------------------------------------------------
// The first instruction comes by a complete WIR scan. The second is shifted
// without capture, so that its update follows the first by gap edges, five
// at the least. A gap of four shifts three bits only, and bit 0 of the new
// code is then bit 3 of the first one left in the WIR shift stage, which is
// 0 for both modes.
task automatic wbr_pair(input int unsigned lead, input realtime stretch, input kz_wir_e first,
                        input kz_wir_e second, input int unsigned gap, output realtime first_time,
                        output realtime second_time, output longint unsigned edges);
  /* verilator no_inline_task */
  kz_scan_t        unused;
  longint unsigned first_rise;
  wrck_stretch = stretch;
  if (lead != 0) u_wsp.idle(lead);
  wbr_watching              = 1'b1;
  kz_func_state.serial      = 1'b1;
  kz_ref_external_test      = 1'b1;
  kz_func_state.owned_known = 1'b0;
  u_wsp.wir1(first);
  first_time = wbr_update_time;
  first_rise = u_wsp.last_update_rise;

  if (gap == WbrGapShort) begin
    u_wsp.scan(1'b1, KZ_WIR_W - 1, kz_scan_t'(second) >> 1, unused, 1'b0, 1'b1);
  end else begin
    if (gap > WbrGapFirst) u_wsp.idle(gap - WbrGapFirst);
    u_wsp.scan(1'b1, KZ_WIR_W, kz_scan_t'(second), unused, 1'b0, 1'b1);
  end
  u_wsp.current_wir[0] = second;
  second_time          = wbr_update_time;
  edges                = u_wsp.last_update_rise - first_rise;
  wbr_watch_until      = second_time + real'(WbrLeaveWrck) * wrck_period +
      real'(WbrWatchAfter) * ClkPeriod;
  wbr_second_done      = 1'b1;
endtask

// KZ_RUN becomes current five edges after the second update, and the RUN
// code still in the shared shift stage is updated again at the 8th edge.
// The BFM's command gap is lifted for that update, because the WIR update
// before it sends no command. The op check moves from the broken-off run to
// the new one first.
task automatic wbr_run_at_limit(input bit with_run, output longint unsigned edges);
  /* verilator no_inline_task */
  kz_scan_t        unused;
  longint unsigned second_rise;
  string           messages[$];
  second_rise = u_wsp.last_update_rise;
  u_wsp.scan(1'b1, KZ_WIR_W, kz_scan_t'(KZ_WIR_RUN), unused, 1'b0, 1'b1);
  u_wsp.current_wir[0] = KZ_WIR_RUN;
  u_wsp.idle(WbrLeaveWrck - KZ_WIR_W - 2);
  if (with_run) begin
    kz_op_check.disarm(messages);
    foreach (messages[i]) error(messages[i]);
    kz_op_check.arm(march_model);
  end
  u_wsp.last_update_rise = 0;
  u_wsp.scan(1'b0, 0, '0, unused, 1'b0, 1'b1);
  edges = u_wsp.last_update_rise - second_rise;
endtask

// STATUS read back to back from the first scan until past the limit
task automatic wbr_watch();
  /* verilator no_inline_task */
  apb_word_t word;
  realtime   moment;
  wbr_samples.delete();
  wait (wbr_watching);
  while (!wbr_second_done || $realtime < wbr_watch_until) begin
    moment = $realtime;
    apb_read_status("watch", word);
    wbr_samples.push_back('{moment, word});
  end
endtask

// -----------------------------------------------------------------------------
// Run end and release
// -----------------------------------------------------------------------------
// Model check, release and clear
task automatic wbr_finish(input string label, input kz_setup_t setup);
  /* verilator no_inline_task */
  kz_status_t status;
  string      messages[$];
  apb_wait_done(label);
  apb_owner_apb = 1'b0;
  apb_settled(setup.mem_mask);
  kz_op_check.disarm(messages);
  foreach (messages[i]) error($sformatf("%s: %s", label, messages[i]));
  apb_readout(label);
  check(!apb_seen_errors[KZ_ERR_START_NOT_READY], $sformatf(
        "%s: RUN refused with KZ_ERR_START_NOT_READY, ERRORS 0x%05h", label, apb_seen_errors));
  apb_check_run(label);

  // Serial status snapshot
  u_wsp.peek_status(WbrStatusBits, status);
  check(!status.busy && !status.wbr_on_wrck, $sformatf(
        "%s: KZ_STATUS after the run busy=%b wbr_on_wrck=%b", label, status.busy, status.wbr_on_wrck
        ));

  kz_func_state.owned_known = 1'b0;
  u_wsp.run_cmd(KZ_CMD_RELEASE);
  u_wsp.run_cmd(KZ_CMD_CLEAR);
  u_wsp.idle(MarchReleaseWait);
  march_model.clear_errors();
  apb_settled('0);
  expect_no_access = '0;
  check(lock === '0, $sformatf("%s: lock_o 0x%04h after the release", label, lock));
endtask

function automatic void wbr_clear_irq_count();
  wbr_ends     = 0;
  wbr_end_time = 0.0;
endfunction

// A plain run, which gives the time from its RUN update to its end
task automatic wbr_calibrate(input string label, input kz_setup_t setup, output realtime length);
  /* verilator no_inline_task */
  realtime run_time;
  apb_store(label, apb_reg("IRQ_STATUS"), apb_mask("IRQ_DONE") | apb_mask("IRQ_ERROR"));
  wbr_clear_irq_count();
  march_model.run(setup);
  kz_op_check.arm(march_model);
  expect_no_access          = ~setup.mem_mask;
  kz_func_state.owned_known = 1'b0;
  kz_func_state.run_mask    = setup.mem_mask;
  u_wsp.run_cmd(KZ_CMD_RUN);
  run_time = wbr_update_time;
  wait_clk(WbrArrival + 1);
  wbr_finish(label, setup);
  check(wbr_ends == 1, $sformatf("%s: %0d done interrupts", label, wbr_ends));
  length = wbr_end_time - run_time;
  $display("%t %s: run ends %0.1f ns (%0.2f WRCK cycles) after its RUN update", $realtime, label,
           length, wbr_wrck(length));
endtask

// -----------------------------------------------------------------------------
// One pair of updates
// -----------------------------------------------------------------------------
// With a run, lead idle WRCK cycles and a stretched WRCK low phase separate
// its RUN update from the first scan, and run_length returns the time from
// that update to the run's end. Without, the RUN code is only shifted in,
// for the update at the limit.
task automatic wbr_trial(input string label, input kz_setup_t setup, input bit with_run,
                         input int unsigned lead, input realtime stretch, input kz_wir_e first,
                         input kz_wir_e second, input int unsigned gap, output realtime run_length);
  /* verilator no_inline_task */
  kz_scan_t        unused;
  realtime         run_time;
  realtime         first_time;
  realtime         second_time;
  realtime         limit_time;
  realtime         last_on;
  realtime         end_offset;
  longint unsigned gap_edges;
  longint unsigned run_edges;
  apb_word_t       last_before;
  int unsigned     late_reads;
  int unsigned     early_reads;
  bit              aborted;
  wbr_place_e      place;
  string           placed;

  // Cleared done interrupt, model and monitors
  apb_store(label, apb_reg("IRQ_STATUS"), apb_mask("IRQ_DONE") | apb_mask("IRQ_ERROR"));
  wbr_clear_irq_count();
  march_model.run(setup);
  kz_op_check.arm(march_model, with_run);
  expect_no_access          = ~setup.mem_mask;
  kz_func_state.owned_known = 1'b0;
  kz_func_state.run_mask    = setup.mem_mask;
  wbr_watching              = 1'b0;
  wbr_second_done           = 1'b0;
  run_length = -1.0;
  if (with_run) begin
    u_wsp.run_cmd(KZ_CMD_RUN);
    run_time = wbr_update_time;
  end else begin
    u_wsp.select(KZ_WIR_RUN);
    u_wsp.scan(1'b0, KZ_RUN_DR_W, kz_scan_t'(KZ_CMD_RUN), unused, 1'b1, 1'b0);
  end

  fork
    begin
      wbr_pair(lead, stretch, first, second, gap, first_time, second_time, gap_edges);
      wbr_run_at_limit(with_run, run_edges);
    end
    wbr_watch();
  join
  kz_func_state.serial = 1'b0;
  kz_ref_external_test = 1'b0;
  limit_time           = second_time + real'(WbrLeaveWrck) * wrck_period;
  check(gap_edges == gap, $sformatf("%s: second update %0d edges after the first", label, gap_edges
        ));
  check(run_edges == WbrLeaveWrck, $sformatf(
        "%s: RUN update %0d edges after the second update", label, run_edges));

  // Cells on clk_i from the limit on
  last_on     = -1.0;
  last_before = '0;
  late_reads  = 0;
  early_reads = 0;
  foreach (wbr_samples[i]) begin
    if (apb_flag("STATUS_WBR_ON_WRCK", wbr_samples[i].word)) last_on = wbr_samples[i].moment;
    if (wbr_samples[i].moment >= limit_time) begin
      late_reads++;
      check(!apb_flag("STATUS_WBR_ON_WRCK", wbr_samples[i].word), $sformatf(
            "%s: wbr_on_wrck set in a STATUS read %0.1f ns after the second update, limit %0.1f ns",
            label,
            wbr_samples[i].moment - second_time,
            limit_time - second_time
            ));
    end else begin
      early_reads++;
      if (wbr_samples[i].moment + real'(WbrReadSettle) * ClkPeriod <= limit_time) begin
        last_before = wbr_samples[i].word;
      end
    end
  end
  check(late_reads != 0 && early_reads != 0, $sformatf(
        "%s: %0d STATUS reads before the limit and %0d after", label, early_reads, late_reads));
  if (last_on >= 0.0) begin
    wbr_on_trials++;
    if (last_on - second_time > wbr_back_latest) wbr_back_latest = last_on - second_time;
  end

  // Run end against the first update
  placed  = "";
  aborted = 1'b0;
  if (with_run) begin
    check(wbr_ends == 1, $sformatf("%s: %0d done interrupts before the limit", label, wbr_ends));
    end_offset = wbr_end_time - second_time;
    run_length = wbr_end_time - run_time;
    aborted    = apb_flag("STATUS_ABORTED", last_before);
    check(!apb_flag("STATUS_BUSY", last_before) && apb_flag("STATUS_DONE", last_before), $sformatf(
          "%s: run not ended before the limit, STATUS 0x%08h", label, last_before));
    check(apb_flag("STATUS_GO", last_before) == !aborted, $sformatf(
          "%s: go and aborted disagree, STATUS 0x%08h", label, last_before));
    if (wbr_end_time < first_time) begin
      check(!aborted, $sformatf("%s: run ended before the first update but was aborted", label));
    end else if (wbr_end_time >= first_time + real'(WbrArrival + 1) * ClkPeriod) begin
      check(aborted, $sformatf(
            "%s: run busy %0.1f ns after the first update and not aborted",
            label,
            wbr_end_time - first_time
            ));
    end
    if (aborted) begin
      check(
          wbr_end_time - first_time <= real'(WbrArrival + WbrAbortEnd + 1) * ClkPeriod, $sformatf(
          "%s: aborted run ended %0.1f ns after the first update", label, wbr_end_time - first_time
          ));
    end
    march_model.errors[KZ_ERR_SERIAL_ABORT] = aborted;

    if (wbr_end_time < first_time) place = WBR_BEFORE;
    else if (wbr_end_time < second_time) place = WBR_BETWEEN;
    else place = WBR_AFTER;
    wbr_trials[gap]++;
    case (place)
      WBR_BEFORE: wbr_before[gap]++;
      WBR_AFTER:  wbr_after[gap]++;
      default: begin
        wbr_between[gap]++;
        if (-end_offset <= real'(WbrCloseCycles) * ClkPeriod) wbr_close[gap]++;
      end
    endcase
    placed = $sformatf(
        ", run %s, ended %0.1f ns from the second update",
        aborted ? "aborted" : "complete",
        end_offset
    );
  end else begin
    wbr_trials[gap]++;
  end
  $display("%t %s: update gap %0d%s, wbr_on_wrck last seen %s", $realtime, label, gap_edges,
           placed, (last_on < 0.0) ? "never" : $sformatf("%0.1f ns from the second update",
                                                         last_on - second_time));

  // Run started at the limit
  wait_clk(WbrArrival + 1);
  wbr_finish(label, setup);
endtask

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
task automatic wbr_summary(input bit with_run);
  /* verilator no_inline_task */
  for (int unsigned gap = WbrGapShort; gap <= WbrGapLast; gap++) begin
    if (wbr_trials[gap] == 0) continue;
    if (with_run) begin
      $display(
          "%t gap %0d: %0d trials, run ended before the first update %0d, between %0d (%0d close to the second), after the second %0d",
          $realtime, gap, wbr_trials[gap], wbr_before[gap], wbr_between[gap], wbr_close[gap],
          wbr_after[gap]);
    end else begin
      $display("%t gap %0d: %0d trials", $realtime, gap, wbr_trials[gap]);
    end
  end
  if (wbr_on_trials == 0) begin
    $display("%t wbr_on_wrck never seen", $realtime);
  end else begin
    $display(
        "%t wbr_on_wrck seen in %0d trials, at the latest %0.1f ns (%0.2f WRCK cycles) after the second update",
        $realtime, wbr_on_trials, wbr_back_latest, wbr_wrck(wbr_back_latest));
  end
endtask

// A run of mask broken off by each mode. The first update is placed offset
// clk_i cycles before the run's natural end, from a few cycles after it to
// where the abort decides the end, for every gap up to last_gap.
task automatic wbr_switch_run_gap(input logic [KZ_NUM_MEMS-1:0] mask, input int unsigned last_gap);
  /* verilator no_inline_task */
  kz_setup_t   setup;
  realtime     length;
  realtime     run_length;
  kz_wir_e     modes      [2];
  kz_wir_e     seconds    [3];
  int unsigned count;
  int unsigned close_total;

  modes   = '{KZ_WIR_EXTEST, KZ_WIR_INTEST_RING};
  seconds = '{KZ_WIR_BYPASS, KZ_WIR_STATUS, KZ_WIR_SETUP};
  setup   = march_setup(mask, ApbMatsAlg, 4'b0001, 1'b0);
  u_wsp.write_setup(setup);
  wbr_calibrate("calibration", setup, length);

  count = 0;
  foreach (modes[mode]) begin
    for (int unsigned gap = WbrGapShort; gap <= last_gap; gap++) begin
      int unsigned cut;
      int          step;
      step = (gap <= WbrFineGapLast) ? 1 : int'(real'(WbrCoarseWrck) * wrck_period / ClkPeriod);
      cut  = 0;
      for (
          int offset = -int'(WbrLeadIn);
          cut < WbrCutTrials && offset <= int'(WbrArrival + WbrAbortEnd + WbrLeadIn);
          offset += step
      ) begin
        string   label;
        string   mode_name;
        string   second_name;
        kz_wir_e second;
        realtime target;
        realtime stretch;
        int      lead;
        second      = (gap == WbrGapShort) ? KZ_WIR_BYPASS : seconds[count%3];
        target      = length - real'(offset) * ClkPeriod;
        lead        = int'($floor(target / wrck_period)) - int'(WbrScanEdges);
        stretch     = target - real'(lead + int'(WbrScanEdges)) * wrck_period;
        mode_name   = wbr_name(modes[mode]);
        second_name = wbr_name(second);
        label = $sformatf("%s then %s, gap %0d, offset %0d", mode_name, second_name, gap, offset);
        if (lead < 1) begin
          error($sformatf("testbench: %s needs %0d idle WRCK cycles", label, lead));
          break;
        end
        wbr_trial(label, setup, 1'b1, lead, stretch, modes[mode], second, gap, run_length);
        if (run_length < length - real'(WbrJitter) * ClkPeriod) cut++;
        else cut = 0;
        count++;
      end
    end
  end

  // Sweep coverage
  wbr_summary(1'b1);
  close_total = 0;
  for (int unsigned gap = WbrGapShort; gap <= last_gap; gap++) begin
    check(wbr_before[gap] != 0 && wbr_between[gap] + wbr_after[gap] != 0, $sformatf(
          "sweep: gap %0d has %0d run ends before the first update and %0d after it",
          gap,
          wbr_before[gap],
          wbr_between[gap] + wbr_after[gap]
          ));
    close_total += wbr_close[gap];
  end
  check(close_total != 0, $sformatf(
        "sweep: no run ended within %0d clk_i cycles before a second update", WbrCloseCycles));
endtask

// The same pairs with no run, down to the shortest gap
task automatic wbr_switch_no_run();
  /* verilator no_inline_task */
  kz_setup_t   setup;
  kz_wir_e     modes  [2];
  kz_wir_e     seconds[3];
  realtime     stretch;
  realtime     unused;
  int unsigned count;

  modes   = '{KZ_WIR_EXTEST, KZ_WIR_INTEST_RING};
  seconds = '{KZ_WIR_BYPASS, KZ_WIR_STATUS, KZ_WIR_SETUP};
  setup   = march_setup(WbrOneMask, ApbMatsAlg, 4'b0001, 1'b0);
  u_wsp.write_setup(setup);
  count = 0;
  for (int unsigned round = 0; round < WbrRounds; round++) begin
    foreach (modes[mode]) begin
      for (int unsigned gap = WbrGapShort; gap <= WbrGapLast; gap++) begin
        foreach (seconds[index]) begin
          string label;
          string mode_name;
          string second_name;
          if (gap == WbrGapShort && seconds[index] != KZ_WIR_BYPASS) continue;
          mode_name   = wbr_name(modes[mode]);
          second_name = wbr_name(seconds[index]);
          label = $sformatf("round %0d, %s then %s, gap %0d", round, mode_name, second_name, gap);
          stretch = real'(count % 8) * ClkPeriod / 8.0;
          wbr_trial(label, setup, 1'b0, 0, stretch, modes[mode], seconds[index], gap, unused);
          count++;
        end
      end
    end
  end
  wbr_summary(1'b0);
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_wbr_test(input string name, output bit known);
  /* verilator no_inline_task */
  known = 1'b1;
  if (name.len() > 4 && name.substr(0, 3) == "wbr_") wbr_begin();
  case (name)
    "wbr_switch_run_gap":      wbr_switch_run_gap(WbrOneMask, WbrGapLast);
    "wbr_switch_run_gap_tail": wbr_switch_run_gap(WbrTailMask, WbrFineGapLast);
    "wbr_switch_no_run":       wbr_switch_no_run();
    default:                   known = 1'b0;
  endcase
endtask

task automatic dispatch_wbr(input string name, output bit known);
  /* verilator no_inline_task */
  run_wbr_test(name, known);
endtask
