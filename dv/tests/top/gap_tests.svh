// =============================================================================
// gap_tests.svh : aborts between port passes, reserved companion kind
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int              GapFirstDelta  = -6;       // abort less the last op of session 0
localparam int              GapLastDelta   = 12;
localparam int unsigned     GapStuckWords  = 2;        // failing words at the top of memory 5
localparam int              GapWspAims[3]  = '{-9, -6, -3};  // UpdateWR less the last op
localparam int              GapIssueToPins = 5;        // issue cycle to pin cycle of an op
localparam int              GapNextStart   = 3;        // last issue of session s to session s+1
localparam int              GapStopPoints  = 1;        // steps up to this delta read stop_point
localparam longint unsigned GapStartLimit  = 100_000;  // clk_i cycles to the first op
localparam int unsigned     GapQuiet       = 16;       // clk_i cycles watched after a run
localparam logic [3:0]      GapReserved    = 4'hF;     // companion kind 3, both pol bits set
// verilog_format: on

function automatic bit gap_cluster_ok();
  if (MEM_CFG[MpTwoPort].rw_ports == 2 && MEM_CFG[MpSinglePort].rw_ports == 1 &&
      MEM_CFG[MpSinglePort].w_ports == 0 && MEM_CFG[MpSinglePort].r_ports == 0) begin
    return 1'b1;
  end
  error($sformatf(
        "mem %0d is no 2RW SRAM or mem %0d no 1RW SRAM in this cluster", MpTwoPort, MpSinglePort));
  return 1'b0;
endfunction

// -----------------------------------------------------------------------------
// Run geometry at the pins
// -----------------------------------------------------------------------------
// Memory 5 alone runs March C- in two sessions, pass 0 through port 0 and
// pass 1 through port 1. Every op takes one cycle at the pins, so op k sits
// at a fixed offset from the first access cycle of the APB start.
typedef struct {
  int              delta;
  longint unsigned arrival;
  int unsigned     ops;
  int unsigned     next_ops;
  int unsigned     expected_ops;
  int unsigned     session;
  int unsigned     expected_session;
  int unsigned     fails;
} gap_step_t;

// First and last op of session 0 in cycles after the start, op counts, and
// the op number of every failing read of the model
longint unsigned gap_first;
longint unsigned gap_last;
int unsigned gap_ops0;
int unsigned gap_ops_all;
longint unsigned gap_fail_ops[$];
gap_step_t gap_steps[$];

function automatic kz_setup_t gap_setup(input bit record_en);
  return march_setup(KZ_NUM_MEMS'(1) << MpTwoPort, 1, 4'b0001, record_en);
endfunction

// Pin cycle of op k, counted from the start
function automatic longint unsigned gap_pin_offset(input int unsigned op);
  if (op < gap_ops0) return gap_first + longint'(op);
  return gap_last + MpSessionGap + longint'(op - gap_ops0);
endfunction

// Ops whose pin cycle comes before the given one
function automatic int unsigned gap_ops_before(input longint offset);
  int unsigned count;
  count = 0;
  while (count < gap_ops_all && longint'(gap_pin_offset(count)) < offset) count++;
  return count;
endfunction

// Session 1 starts GapNextStart cycles after the last op of session 0 is
// issued, and STATUS names it from then on
function automatic int unsigned gap_expected_session(input longint arrival);
  if (arrival >= longint'(gap_last) - GapIssueToPins + GapNextStart) return 1;
  return 0;
endfunction

function automatic int unsigned gap_fails_before(input int unsigned ops);
  int unsigned count;
  count = 0;
  foreach (gap_fail_ops[i]) if (gap_fail_ops[i] < longint'(ops)) count++;
  return count;
endfunction

// Op number of a model record of March C- on memory 5 alone, from its
// session, element, address and op index
function automatic longint unsigned gap_record_op(input kz_record_t record);
  logic     [31:0] image[KZ_UCODE_DEPTH];
  kz_insn_t        insn;
  longint unsigned op;
  int unsigned     depth;
  int unsigned     step;
  kz_ref_rom(1, image);
  depth = 1 << MEM_CFG[MpTwoPort].depth_log2;
  op    = 0;
  for (int unsigned s = 0; s < record.session; s++) op += march_model.session_cycles[s];
  for (int unsigned elem = 0; elem < record.elem; elem++) begin
    insn = image[elem];
    if (insn.kind == KZ_INSN_ELEM) op += longint'(insn.count) * longint'(depth);
  end
  insn = image[record.elem];
  step = (insn.dir == KZ_DIR_DOWN) ? depth - 1 - int'(record.addr) : int'(record.addr);
  return op + longint'(step) * longint'(insn.count) + longint'(record.op_idx);
endfunction

// Bit 0 of the top words is stuck at 1, so the last reads of each session
// fail. The model run with records gives the op of every fail.
task automatic gap_prepare();
  /* verilator no_inline_task */
  int unsigned          depth;
  logic [KZ_SEQ_W-1:0] seq;
  depth = 1 << MEM_CFG[MpTwoPort].depth_log2;
  seq   = march_model.seq;
  for (int unsigned word = 1; word <= GapStuckWords; word++) begin
    march_add_fault(MpTwoPort, kz_stuck_at(kz_cell(1'b0, depth - word, 0), 1'b1));
  end
  march_model.run(gap_setup(1'b1));
  gap_fail_ops.delete();
  foreach (march_model.records[i]) gap_fail_ops.push_back(gap_record_op(march_model.records[i]));
  gap_ops_all = int'(march_model.ops_issued);
  gap_ops0    = int'(march_model.session_cycles[0]);
  march_model.seq = seq;
  check(march_model.sessions.size() == 2 && gap_fail_ops.size() == 6 * GapStuckWords, $sformatf(
        "the model plans %0d sessions with %0d fails",
        march_model.sessions.size(),
        gap_fail_ops.size()
        ));
  $display("%t gap: %0d ops in session 0, %0d in all, fails at ops %p", $realtime, gap_ops0,
           gap_ops_all, gap_fail_ops);
endtask

// -----------------------------------------------------------------------------
// APB runs and commands
// -----------------------------------------------------------------------------
// The BFM drives the setup phase on the falling edge after the call, so a
// call just after a rising edge gives the next cycle as first access cycle
task automatic gap_apb_command(input string label, input apb_word_t ctrl,
                               output longint unsigned access);
  /* verilator no_inline_task */
  apb_word_t unused;
  logic      slverr;
  @(posedge clk_i);
  #1;
  access = clk_cycles + 1;
  apb_transfer(1'b1, KZ_REG_CTRL, ctrl, unused, slverr);
  check(slverr === 1'b0, $sformatf("%s: CTRL 0x%08h refused", label, ctrl));
endtask

// Waits until a command issued next has its first access cycle at the
// given cycle
task automatic gap_wait_until(input string label, input longint unsigned access);
  /* verilator no_inline_task */
  while (clk_cycles + 2 < access) begin
    @(posedge clk_i);
    #1;
  end
  check(clk_cycles + 2 == access, $sformatf(
        "%s: cannot place a transfer in cycle %0d, now %0d", label, access, clk_cycles));
endtask

task automatic gap_apb_start(input string label, input bit prefix_only,
                             output longint unsigned start);
  /* verilator no_inline_task */
  kz_setup_t setup;
  setup = gap_setup(1'b0);
  march_model.run(setup);
  kz_op_check.arm(march_model, prefix_only);
  kz_func_state.owned_known = 1'b0;
  kz_func_state.run_mask    = setup.mem_mask;
  apb_write_setup(label, setup);
  mp_watch_start(setup.mem_mask);
  gap_apb_command(label, apb_ctrl(setup.mem_mask, setup.alg, "START"), start);
endtask

task automatic gap_apb_finish(input string label);
  /* verilator no_inline_task */
  string messages[$];
  apb_wait_done(label);
  apb_owner_apb = 1'b1;
  apb_settled(KZ_NUM_MEMS'(1) << MpTwoPort);
  kz_op_check.disarm(messages);
  foreach (messages[i]) error($sformatf("%s: %s", label, messages[i]));
  apb_readout(label);
endtask

task automatic gap_wait_first(input string label);
  /* verilator no_inline_task */
  longint unsigned start;
  start = clk_cycles;
  while (mp_ce[MpTwoPort][0] == 0 && clk_cycles - start < GapStartLimit) @(posedge clk_i);
  check(mp_ce[MpTwoPort][0] != 0, $sformatf("%s: the run never reached the pins", label));
endtask

// Every data bit of memory 5 is 0 once element 4 of session 0 has ended,
// apart from the stuck words. An earlier abort leaves a pattern that this
// check does not follow.
function automatic void gap_check_content(input string label, input int unsigned ops);
  int unsigned           depth;
  int unsigned           reported;
  logic [KZ_TDATA_W-1:0] data_bits;
  logic [KZ_TDATA_W-1:0] seen;
  depth     = 1 << MEM_CFG[MpTwoPort].depth_log2;
  data_bits = kz_ref_low_bits(MEM_CFG[MpTwoPort].width);
  reported  = 0;
  if (ops + depth < gap_ops0) return;
  for (int unsigned word = 0; word < depth - GapStuckWords; word++) begin
    seen = mem_peek(MpTwoPort, word) & data_bits;
    if (seen == '0) continue;
    reported++;
    if (reported <= 4) begin
      error($sformatf(
            "%s: mem %0d word 0x%0h holds 0x%0h after the run", label, MpTwoPort, word, seen));
    end
  end
endfunction

// -----------------------------------------------------------------------------
// Abort steps
// -----------------------------------------------------------------------------
// A full run gives the place of session 0 and of the gap at the pins
task automatic gap_measure();
  /* verilator no_inline_task */
  longint unsigned start;
  gap_apb_start("measure", 1'b0, start);
  gap_apb_finish("measure");
  mp_watch = 1'b0;
  apb_check_run("measure");
  mp_check_segments("measure");
  if (mp_segments.size() == 2) begin
    gap_first = mp_segments[0].first - start;
    gap_last  = mp_segments[0].last - start;
    check(mp_segments[0].ports[MpTwoPort] == 4'b0001 && mp_segments[1].ports[MpTwoPort] == 4'b0010,
          $sformatf(
          "measure: ports %04b and %04b",
          mp_segments[0].ports[MpTwoPort],
          mp_segments[1].ports[MpTwoPort]
          ));
  end
  $display(
      "%t gap: session 0 at the pins from cycle %0d to %0d after the start, session 1 from %0d",
      $realtime, gap_first, gap_last, mp_first_ce[MpTwoPort][1] - start);
  apb_release("measure release");
endtask

// One aborted run. The abort's first access cycle is placed delta cycles
// after the last op of session 0 at the pins.
task automatic gap_apb_step(input string label, input longint delta, output gap_step_t step);
  /* verilator no_inline_task */
  longint unsigned start;
  longint unsigned planned;
  longint unsigned ended;
  int unsigned     fails;

  gap_apb_start(label, 1'b1, start);
  gap_wait_first(label);
  check(mp_first_ce[MpTwoPort][0] - start == gap_first, $sformatf(
        "%s: first op %0d cycles after the start, %0d in the measured run",
        label,
        mp_first_ce[MpTwoPort][0] - start,
        gap_first
        ));
  step.delta   = int'(delta);
  planned      = longint'(start + gap_last) + delta;
  gap_wait_until(label, planned);
  gap_apb_command(label, apb_ctrl('0, 0, "ABORT"), step.arrival);
  check(step.arrival == planned, $sformatf(
        "%s: abort in cycle %0d, planned for %0d", label, step.arrival, planned));
  gap_apb_finish(label);

  // Ops at the pins, back to back from the start
  step.ops          = mp_ce_total(MpTwoPort);
  step.next_ops     = mp_ce[MpTwoPort][1];
  step.session      = apb_get("STATUS_SESSION", apb_status);
  step.fails        = apb_seen_fail_count[MpTwoPort];
  step.expected_ops = gap_ops_before(longint'(step.arrival - start) + GapIssueToPins + 1);
  step.expected_session = gap_expected_session(longint'(step.arrival - start));
  check(
      mp_ce[MpTwoPort][0] == ((step.ops < gap_ops0) ? step.ops : gap_ops0), $sformatf(
      "%s: %0d ops through port 0 and %0d through port 1", label, mp_ce[MpTwoPort][0], step.next_ops
      ));
  if (step.ops > 0) begin
    check(mp_last_ce[MpTwoPort][step.next_ops>0] - start == gap_pin_offset(step.ops - 1), $sformatf(
          "%s: the last of %0d ops at the pins %0d cycles after the start",
          label,
          step.ops,
          mp_last_ce[MpTwoPort][step.next_ops>0] - start
          ));
  end

  // STATUS of an aborted run, verdicts and counters of the ops issued
  fails = gap_fails_before(step.ops);
  check(!apb_flag("STATUS_BUSY", apb_status) && apb_flag("STATUS_DONE", apb_status) && !apb_flag(
        "STATUS_GO", apb_status) && apb_flag("STATUS_ABORTED", apb_status) && !apb_flag(
        "STATUS_STOPPED", apb_status) && !apb_flag("STATUS_FROZEN", apb_status), $sformatf(
        "%s: STATUS 0x%08h", label, apb_status));
  check(apb_get("STATUS_SESSION_COUNT", apb_status) == 2 && step.session == step.expected_session,
        $sformatf(
        "%s: session %0d of %0d, expected %0d",
        label,
        step.session,
        apb_get(
            "STATUS_SESSION_COUNT", apb_status
        ),
        step.expected_session
        ));
  check(apb_seen_errors == '0 && apb_seen_frozen_cycles == 0, $sformatf(
        "%s: ERRORS 0x%05h FROZEN_CYCLES %0d", label, apb_seen_errors, apb_seen_frozen_cycles));
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    check(apb_seen_fail_count[mem] == ((mem == MpTwoPort) ? fails : 0), $sformatf(
          "%s: FAIL_COUNT[%0d] %0d, the model gives %0d over the first %0d ops",
          label,
          mem,
          apb_seen_fail_count[mem],
          (mem == MpTwoPort) ? fails : 0,
          step.ops
          ));
  end
  check(apb_seen_fail_mask == ((fails != 0) ? KZ_NUM_MEMS'(1) << MpTwoPort : '0), $sformatf(
        "%s: FAIL_MASK 0x%04h", label, apb_seen_fail_mask));

  // The run ends within the abort bound of the arrival
  ended = start + apb_seen_run_cycles - 1;
  check(ended <= step.arrival + MpAbortBound, $sformatf(
        "%s: last busy cycle %0d, abort in cycle %0d", label, ended, step.arrival));

  // No further access, the memory owned and locked until the release
  wait_clk(GapQuiet);
  check(mp_ce_total(MpTwoPort
        ) == step.ops && lock[MpTwoPort] === 1'b1 && apb_seen_owned == KZ_NUM_MEMS'(1) << MpTwoPort,
        $sformatf(
        "%s: %0d accesses and lock_o %b after the run, OWNED 0x%04h",
        label,
        mp_ce_total(
            MpTwoPort
        ),
        lock[MpTwoPort],
        apb_seen_owned
        ));
  if (step.delta <= GapStopPoints) begin
    kz_status_t status;
    u_wsp.read_status(status);
    check(status.stop_point == '0, $sformatf(
          "%s: stop_point 0x%0h after an abort", label, status.stop_point));
  end
  mp_watch = 1'b0;

  // Released without a stray write
  gap_check_content(label, step.ops);
  apb_release({label, " release"});
endtask

// Ops at the pins against the issue rule, and a table of the steps in the log
function automatic void gap_judge_apb();
  int switch_delta;
  switch_delta = GapLastDelta + 1;
  foreach (gap_steps[i]) begin
    gap_step_t step;
    step = gap_steps[i];
    $display(
        "GAP apb delta %0d ops %0d (expected %0d) session-1 ops %0d session %0d (expected %0d) fails %0d",
        step.delta, step.ops, step.expected_ops, step.next_ops, step.session,
        step.expected_session, step.fails);
    if (step.next_ops > 0 && step.delta < switch_delta) switch_delta = step.delta;
    check(step.ops == step.expected_ops, $sformatf(
          "abort %0d cycles after the last op of session 0: %0d ops at the pins, %0d expected",
          step.delta,
          step.ops,
          step.expected_ops
          ));
    if (i > 0) begin
      check(step.ops >= gap_steps[i-1].ops, $sformatf(
            "abort %0d cycles after the last op of session 0: %0d ops, %0d one cycle earlier",
            step.delta,
            step.ops,
            gap_steps[i-1].ops
            ));
    end
  end
  $display(
      "%t gap: the first APB abort that lets session 1 reach the pins comes %0d cycles after the last op of session 0",
      $realtime, switch_delta);
endfunction

task automatic gap_abort_apb();
  /* verilator no_inline_task */
  gap_step_t step;
  if (!gap_cluster_ok()) return;
  u_apb.set_gap(0, 0);
  gap_prepare();
  gap_measure();
  gap_steps.delete();
  gap_apb_step("abort in session 0", -longint'(gap_ops0 / 2), step);
  gap_steps.push_back(step);
  for (int delta = GapFirstDelta; delta <= GapLastDelta; delta++) begin
    gap_apb_step($sformatf("abort at %0d", delta), delta, step);
    gap_steps.push_back(step);
  end
  gap_judge_apb();
  clear_faults(MpTwoPort);
  march_model.clear_faults();
  mp_port_round_trip("after the aborts", MpTwoPort);
endtask

// -----------------------------------------------------------------------------
// Abort after a transparent test pass
// -----------------------------------------------------------------------------
// A stuck cell fails the signature of both sessions. An abort in P-4 to P
// lets session 0 give its verdict, while one in P-5 meets the last issue of
// the test pass, is deferred and ends the run without a verdict.
task automatic gap_tm_step(input string label, input kz_setup_t setup, input bit full,
                           input longint delta, output longint unsigned start, output bit verdict);
  /* verilator no_inline_task */
  longint unsigned planned;
  longint unsigned arrival;
  apb_word_t       word;
  logic      [KZ_NUM_MEMS-1:0] lost;

  tm_fill_random(setup.mem_mask);
  kz_func_state.owned_known = 1'b0;
  kz_func_state.run_mask    = setup.mem_mask;
  apb_write_setup(label, setup);
  mp_watch_start(setup.mem_mask);
  gap_apb_command(label, apb_ctrl(setup.mem_mask, setup.alg, "START"), start);
  if (!full) begin
    gap_wait_first(label);
    planned = longint'(start + gap_last) + delta;
    gap_wait_until(label, planned);
    gap_apb_command(label, apb_ctrl('0, 0, "ABORT"), arrival);
    check(arrival == planned, $sformatf(
          "%s: abort in cycle %0d, planned for %0d", label, arrival, planned));
  end
  apb_wait_done(label);
  mp_watch      = 1'b0;
  apb_owner_apb = 1'b1;
  apb_settled(setup.mem_mask);
  apb_readout(label);
  apb_load(label, apb_reg("CONTENT_LOST"), word);
  lost    = KZ_NUM_MEMS'(apb_get("CONTENT_LOST", word));
  verdict = apb_seen_fail_mask[MpTwoPort];
  check(lost == apb_seen_fail_mask && (apb_seen_fail_mask & ~setup.mem_mask) == '0, $sformatf(
        "%s: CONTENT_LOST 0x%04h with FAIL_MASK 0x%04h", label, lost, apb_seen_fail_mask));
  $display("GAP transparent %s: ops %0d and %0d, session %0d, FAIL_MASK 0x%04h", label,
           mp_ce[MpTwoPort][0], mp_ce[MpTwoPort][1], apb_get("STATUS_SESSION", apb_status),
           apb_seen_fail_mask);
endtask

task automatic gap_abort_transparent();
  /* verilator no_inline_task */
  localparam int Deltas[5] = '{-5, -4, -3, -2, 0};
  kz_setup_t       setup;
  longint unsigned start;
  int unsigned     ops0;
  bit              verdict;

  if (!gap_cluster_ok()) return;
  u_apb.set_gap(0, 0);
  setup             = gap_setup(1'b0);
  setup.transparent = 1'b1;
  march_add_fault(MpTwoPort, kz_stuck_at(kz_cell(1'b0, 3, 1), 1'b1));

  // A full run fails both sessions and gives the last op of session 0
  gap_tm_step("transparent full run", setup, 1'b1, 0, start, verdict);
  ops0      = mp_ce[MpTwoPort][0];
  gap_first = mp_first_ce[MpTwoPort][0] - start;
  gap_last  = mp_last_ce[MpTwoPort][0] - start;
  check(verdict && !apb_flag("STATUS_ABORTED", apb_status
        ) && mp_ce[MpTwoPort][1] > 0 && mp_writes[MpTwoPort][1] > 0, $sformatf(
        "transparent full run: STATUS 0x%08h", apb_status));
  apb_clear("transparent full run clear");
  apb_release("transparent full run release");

  foreach (Deltas[i]) begin
    string label;
    label = $sformatf("transparent abort at %0d", Deltas[i]);
    gap_tm_step(label, setup, 1'b0, Deltas[i], start, verdict);
    check(apb_flag("STATUS_DONE", apb_status) && apb_flag("STATUS_ABORTED", apb_status
          ) && !apb_flag("STATUS_BUSY", apb_status) && !apb_flag("STATUS_GO", apb_status
          ) && !apb_flag("STATUS_ABORT_PENDING", apb_status), $sformatf(
          "%s: STATUS 0x%08h", label, apb_status));
    check(verdict == (Deltas[i] != -5), $sformatf(
          "%s: session 0 verdict %b, expected %b", label, verdict, Deltas[i] != -5));
    check(mp_ce[MpTwoPort][0] == ops0 && mp_ce[MpTwoPort][1] == 0, $sformatf(
          "%s: %0d ops of session 0 (%0d in the full run) and %0d of session 1",
          label,
          mp_ce[MpTwoPort][0],
          ops0,
          mp_ce[MpTwoPort][1]
          ));
    check(apb_get("STATUS_SESSION", apb_status) == gap_expected_session(
          longint'(gap_last) + Deltas[i]), $sformatf(
          "%s: session %0d, expected %0d",
          label,
          apb_get(
              "STATUS_SESSION", apb_status
          ),
          gap_expected_session(
              longint'(gap_last) + Deltas[i]
          )
          ));
    apb_clear({label, " clear"});
    apb_release({label, " release"});
  end
endtask

// -----------------------------------------------------------------------------
// Abort through the WSP
// -----------------------------------------------------------------------------
// The WSP run writes records, and its abort is sent so that the UpdateWR
// edge falls at the cycle given relative to the last op of session 0. The
// crossing is not seen, so each step is judged by the ops that reached the
// pins: the records are a prefix of the model's, the counters those of the
// ops issued, and STATUS names session 1 whenever it reached the pins.
task automatic gap_wsp_step(input string label, input longint lead, output gap_step_t step);
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  kz_record_t      records[$];
  longint unsigned last;
  longint unsigned update;
  int unsigned     fails;
  int unsigned     records_due;
  logic [KZ_SEQ_W-1:0] seq;

  setup = gap_setup(1'b1);
  seq   = march_model.seq;
  march_model.run(setup);
  kz_op_check.arm(march_model, 1'b1);
  mp_watch_start(setup.mem_mask);
  march_start(setup);
  gap_wait_first(label);
  last = mp_first_ce[MpTwoPort][0] + gap_last - gap_first;
  while (longint'(clk_cycles) < longint'(last) - lead) @(posedge clk_i);
  meet_update_cycle = 0;
  u_wsp.run_cmd(KZ_CMD_ABORT);
  wait_clk(2);
  update = meet_update_cycle;
  march_finish(setup, records, status);
  mp_watch = 1'b0;

  step.delta    = int'(longint'(update) - longint'(last));
  step.arrival  = update;
  step.ops      = mp_ce_total(MpTwoPort);
  step.next_ops = mp_ce[MpTwoPort][1];
  step.session  = int'(status.session);
  step.fails    = int'(status.fail_count[MpTwoPort]);
  fails         = gap_fails_before(step.ops);
  $display(
      "GAP wsp update %0d cycles after the last op of session 0, ops %0d session-1 ops %0d session %0d fails %0d records %0d",
      step.delta, step.ops, step.next_ops, step.session, step.fails, records.size());
  check(
      status.done && !status.busy && status.aborted && !status.go && !status.stopped &&
        status.errors == '0 && status.session_count == 2 && status.stop_point == '0,
      $sformatf(
      "%s: %s session %0d errors 0x%05h",
      label,
      kz_status_str(
          status
      ),
      status.session,
      status.errors
      ));
  check(
      mp_ce[MpTwoPort][0] == ((step.ops < gap_ops0) ? step.ops : gap_ops0), $sformatf(
      "%s: %0d ops through port 0 and %0d through port 1", label, mp_ce[MpTwoPort][0], step.next_ops
      ));

  // Session 0 short of ops reads 0, session 1 at the pins reads 1, and an
  // arrival in the gap reads either, by its cycle
  if (step.ops < gap_ops0) step.expected_session = 0;
  else if (step.next_ops > 0) step.expected_session = 1;
  else step.expected_session = step.session;
  check(step.session == step.expected_session && step.session <= 1, $sformatf(
        "%s: session %0d with %0d ops of session 0 and %0d of session 1 at the pins",
        label,
        step.session,
        mp_ce[MpTwoPort][0],
        step.next_ops
        ));
  check(
      step.fails == fails && status.fail_mask == ((fails != 0) ? KZ_NUM_MEMS'(1) << MpTwoPort : '0),
      $sformatf(
      "%s: fail_count %0d, the model gives %0d over the first %0d ops",
      label,
      step.fails,
      fails,
      step.ops
      ));

  // Records form a prefix of the model's list over the ops issued
  records_due = 0;
  foreach (march_model.records[i]) if (gap_fail_ops[i] < longint'(step.ops)) records_due++;
  check(records.size() <= records_due, $sformatf(
        "%s: %0d records, the ops issued give %0d", label, records.size(), records_due));
  foreach (records[i]) begin
    if (i >= march_model.records.size() || records[i] === march_model.records[i]) continue;
    error($sformatf(
          "%s: record %0d is %s, expected %s",
          label,
          i,
          kz_record_str(
              records[i]
          ),
          kz_record_str(
              march_model.records[i]
          )
          ));
    break;
  end
  check(status.record_count == 0 && !status.records_waiting, $sformatf(
        "%s: %0d records left after the drain", label, status.record_count));
  march_model.seq = seq + KZ_SEQ_W'(records.size());

  gap_check_content(label, step.ops);
  march_release();
  check(lock === '0, $sformatf("%s: lock_o 0x%04h after the release", label, lock));
endtask

// A first trial, sent early, gives the lead from the call to the UpdateWR
// edge. The measured run gives the place of session 0.
task automatic gap_abort_wsp();
  /* verilator no_inline_task */
  gap_step_t step;
  longint    lead;
  if (!gap_cluster_ok()) return;
  u_apb.set_gap(0, 0);
  gap_prepare();
  gap_measure();
  lead = 200;
  gap_wsp_step("WSP abort early", lead, step);
  lead += longint'(step.delta);
  foreach (GapWspAims[i]) begin
    gap_wsp_step($sformatf("WSP abort aimed at %0d", GapWspAims[i]), lead - GapWspAims[i], step);
  end
  clear_faults(MpTwoPort);
  march_model.clear_faults();
  mp_port_round_trip("after the WSP aborts", MpTwoPort);
endtask

// -----------------------------------------------------------------------------
// Reserved companion kind
// -----------------------------------------------------------------------------
// Loads the design through the WSP or APB, and the model
task automatic gap_load(input string label, input bit apb, input logic [31:0] insns[$],
                        input kz_comp_word_t comps[$]);
  /* verilator no_inline_task */
  foreach (insns[i]) begin
    if (apb) apb_store(label, apb_array("UCODE", i), insns[i]);
    else mp_ucode_write(i, insns[i]);
    march_model.load_ucode(i, insns[i]);
  end
  foreach (comps[i]) begin
    if (i >= insns.size() || comps[i] == '0) continue;
    if (apb) apb_store(label, apb_array("UCODE_COMP", i), 32'(comps[i]));
    else mp_ucode_write(i, 32'(comps[i]), 1'b1);
    march_model.load_ucode_comp(i, comps[i]);
  end
endtask

// Accesses of the run through each port of memory 5, reads and writes
function automatic void gap_check_ports(input string label, input int unsigned writes,
                                        input int unsigned reads, input int unsigned others);
  int unsigned port0_reads;
  port0_reads = mp_ce[MpTwoPort][0] - mp_writes[MpTwoPort][0];
  check(mp_writes[MpTwoPort][0] == writes && port0_reads == reads && mp_ce[MpTwoPort][1] == others,
        $sformatf(
        "%s: mem %0d made %0d writes and %0d reads through port 0 and %0d accesses through port 1, expected %0d, %0d and %0d",
        label,
        MpTwoPort,
        mp_writes[MpTwoPort][0],
        port0_reads,
        mp_ce[MpTwoPort][1],
        writes,
        reads,
        others
        ));
endfunction

task automatic gap_reserved_kind();
  /* verilator no_inline_task */
  logic   [31:0] insns[$];
  kz_comp_word_t comps[$];
  kz_comp_word_t word;
  kz_setup_t     setup;
  kz_status_t    status;
  int unsigned   depth;

  if (!gap_cluster_ok()) return;
  depth = 1 << MEM_CFG[MpTwoPort].depth_log2;

  // The field as firmware builds it from the register header
  check(32'(GapReserved) == (apb_put("COMP_KIND", 3) | apb_put("COMP_POL", 3)), $sformatf(
        "kind 3 with both pol bits is 0x%0h, the header gives 0x%0h",
        GapReserved,
        apb_put(
            "COMP_KIND", 3
        ) | apb_put(
            "COMP_POL", 3
        )
        ));

  insns = '{
      kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0),
      kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0, KZ_UOP_W1),
      kz_ref_elem(KZ_DIR_ANY, KZ_UOP_R1, KZ_UOP_W0),
      kz_ref_end()
  };

  // Beside a read of element 1, companions declared: element 0 alone runs
  word    = '0;
  word[0] = kz_comp_t'(GapReserved);
  comps   = '{'0, word, '0, '0};
  gap_load("beside a read", 1'b0, insns, comps);
  mp_prog_run("kind 3 beside a read", mp_comp_setup(KZ_NUM_MEMS'(1) << MpTwoPort), 1'b1, status);
  gap_check_ports("kind 3 beside a read", depth, 0, 0);

  // Beside a write, pol bits clear, companions not declared
  word    = '0;
  word[1] = kz_comp_t'(GapReserved & 4'hC);
  comps   = '{'0, word, '0, '0};
  gap_load("beside a write", 1'b0, insns, comps);
  setup = march_setup(KZ_NUM_MEMS'(1) << MpTwoPort, 0);
  mp_prog_run("kind 3 undeclared", setup, 1'b1, status);
  gap_check_ports("kind 3 undeclared", depth, 0, 0);

  // In element 0 nothing runs, on a single-port memory beside memory 5 too
  word    = '0;
  word[0] = kz_comp_t'(GapReserved);
  comps   = '{word, '0, '0, '0};
  gap_load("element 0", 1'b0, insns, comps);
  setup = mp_comp_setup(KZ_NUM_MEMS'(1) << MpTwoPort | KZ_NUM_MEMS'(1) << MpSinglePort);
  mp_prog_run("kind 3 in element 0", setup, 1'b1, status);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    check(mp_ce_total(mem) == 0, $sformatf("kind 3 in element 0: mem %0d accessed", mem));
  end
  march_release();

  // Through the APB registers, after an element with legal next companions.
  // Elements 0 and 1 run in session 0 and pass 1 never starts.
  word    = '0;
  word[0] = kz_comp_t'(GapReserved);
  comps   = '{'0, mp_comp_word(mp_comp(KZ_COMP_NEXT), mp_comp(KZ_COMP_NEXT)), word, '0};
  gap_load("apb", 1'b1, insns, comps);
  setup = mp_comp_setup(KZ_NUM_MEMS'(1) << MpTwoPort);
  apb_clear("apb clear");
  mp_watch_start(setup.mem_mask);
  apb_start("kind 3 over APB", setup);
  apb_finish("kind 3 over APB", setup);
  mp_watch = 1'b0;
  apb_check_run("kind 3 over APB");
  check(march_model.program_error && apb_flag("STATUS_ABORTED", apb_status
        ) && apb_seen_errors == KZ_ERR_W'(1) << KZ_ERR_PROGRAM && apb_get(
        "STATUS_SESSION", apb_status) == 0, $sformatf(
        "kind 3 over APB: STATUS 0x%08h ERRORS 0x%05h", apb_status, apb_seen_errors));
  check(
      mp_writes[MpTwoPort][0] == 2 * depth && mp_ce[MpTwoPort][0] == 3 * depth &&
        mp_ce[MpTwoPort][1] == 2 * (depth - 1) && mp_writes[MpTwoPort][1] == 0,
      $sformatf(
      "kind 3 over APB: %0d accesses and %0d writes through port 0, %0d accesses through port 1",
      mp_ce[MpTwoPort][0],
      mp_writes[MpTwoPort][0],
      mp_ce[MpTwoPort][1]
      ));
  apb_release("kind 3 over APB release");
  apb_clear("apb clear after");

  // The same program with a same companion runs through both passes
  word[0] = mp_comp(KZ_COMP_SAME, 1'b1, 1'b1);
  comps[2] = word;
  gap_load("apb legal", 1'b1, insns, comps);
  mp_watch_start(setup.mem_mask);
  apb_run("same instead of kind 3", setup);
  mp_watch = 1'b0;
  check(apb_flag("STATUS_GO", apb_status
        ) && mp_ce[MpTwoPort][1] > 0 && mp_writes[MpTwoPort][1] == 3 * depth, $sformatf(
        "same instead of kind 3: STATUS 0x%08h, %0d writes through port 1",
        apb_status,
        mp_writes[MpTwoPort][1]
        ));
  apb_release("reserved kind release");
endtask

// -----------------------------------------------------------------------------
// March C- through both passes of memory 5
// -----------------------------------------------------------------------------
// Sessions, ports, gap and verdicts against the model on whichever cluster
// is built, with a stuck cell that fails in both passes
task automatic gap_cminus_2rw();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  kz_record_t records[$];
  if (!gap_cluster_ok()) return;
  march_add_fault(MpTwoPort, kz_stuck_at(kz_cell(1'b0, 3, 1), 1'b1));
  setup = march_setup(KZ_NUM_MEMS'(1) << MpTwoPort, 1);
  mp_run("march c- mem 5", setup, status, records);
  mp_check_segments("march c- mem 5");
  check(
      status.session_count == 2 && status.session == 1 && status.fail_mask ==
        KZ_NUM_MEMS'(1) << MpTwoPort && records.size() == 6,
      $sformatf(
      "march c- mem 5: session %0d of %0d, fail_mask 0x%04h, %0d records",
      status.session,
      status.session_count,
      status.fail_mask,
      records.size()
      ));
  foreach (records[i]) begin
    check(records[i].port == ((records[i].session == 0) ? 0 : 1) && !records[i].companion,
          $sformatf("march c- mem 5: record %0d is %s", i, kz_record_str(records[i])));
  end
  if (mp_segments.size() == 2) begin
    check(mp_segments[0].ports[MpTwoPort] == 4'b0001 && mp_segments[1].ports[MpTwoPort] == 4'b0010,
          $sformatf(
          "march c- mem 5: ports %04b and %04b",
          mp_segments[0].ports[MpTwoPort],
          mp_segments[1].ports[MpTwoPort]
          ));
  end
  march_release();
  clear_faults(MpTwoPort);
  march_model.clear_faults();
  mp_port_round_trip("march c- mem 5 released", MpTwoPort);
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_gap_test(input string name, output bit known);
  /* verilator no_inline_task */
  known = 1'b1;
  if (name.len() < 4 || name.substr(0, 3) != "gap_") begin
    known = 1'b0;
    return;
  end
  apb_begin();
  march_model.power_budget = KZ_DEFAULT_BUDGET;
  case (name)
    "gap_abort_apb":         gap_abort_apb();
    "gap_abort_wsp":         gap_abort_wsp();
    "gap_reserved_kind":     gap_reserved_kind();
    "gap_cminus_2rw":        gap_cminus_2rw();
    "gap_abort_transparent": gap_abort_transparent();
    default:                 known = 1'b0;
  endcase
endtask

task automatic dispatch_gap(input string name, output bit known);
  /* verilator no_inline_task */
  run_gap_test(name, known);
endtask
