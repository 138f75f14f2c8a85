// =============================================================================
// tmctl_tests.svh : transparent run control, aborts and refusals
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int unsigned            TmctlCminus       = 1;
localparam int unsigned            TmctlMats         = 2;
localparam int unsigned            TmctlMarchRaw     = 3;
localparam int unsigned            TmctlByteMask     = 4;
localparam int unsigned            TmctlBubbles      = 4;        // B of the test pass
localparam int unsigned            TmctlEndBound     = 40;       // clk_i cycles, issue stop to run end
localparam int unsigned            TmctlCrossing     = 7;        // clk_i cycles, UpdateWR to arrival
localparam int unsigned            TmctlRiskFall     = 8;        // clk_i cycles, restoring write to fall
localparam int unsigned            TmctlRiskLead     = 8;        // clk_i cycles, issue ahead of the pins
localparam int unsigned            TmctlPlaceMargin  = 16;       // ops kept from an element boundary
localparam int unsigned            TmctlSettle       = 16;       // WRCK cycles for a command to land
localparam int unsigned            TmctlPollGap      = 16;       // clk_i cycles between STATUS polls
localparam longint unsigned        TmctlPollLimit    = 2_000_000;
localparam int unsigned            TmctlReportLimit  = 10;
localparam int unsigned            TmctlPendingBits  = KZ_STATUS_W - KZ_NUM_MEMS - 1;
localparam int unsigned            TmctlMem          = 6;        // 256 x 16, no spares
localparam int unsigned            TmctlShortMem     = 0;        // 64 x 8, no spares
localparam int unsigned            TmctlSpareMem     = 2;        // 4,096 x 16, 2 and 2 spares
localparam int unsigned            TmctlStuckAddr    = 'h37;
localparam int unsigned            TmctlStuckBit     = 5;
localparam logic [KZ_NUM_MEMS-1:0] TmctlMask         = 16'h0040;
localparam logic [KZ_NUM_MEMS-1:0] TmctlShortMask    = 16'h0001;
localparam logic [KZ_NUM_MEMS-1:0] TmctlPairMask     = 16'h0041;
localparam int unsigned            TmctlOtherAlgs[4] = '{0, 5, 6, 15};
// verilog_format: on

// -----------------------------------------------------------------------------
// Expected state
// -----------------------------------------------------------------------------
logic [KZ_NUM_MEMS-1:0] tmctl_owned;
bit                     tmctl_owner_apb;
logic [KZ_ERR_W-1:0]    tmctl_errors;
logic [KZ_NUM_MEMS-1:0] tmctl_lost;
logic [KZ_NUM_MEMS-1:0] tmctl_ran;  // memories whose output cells a run has written

function automatic logic [KZ_ERR_W-1:0] tmctl_bit(input kz_err_e index);
  return KZ_ERR_W'(1) << index;
endfunction

function automatic void tmctl_settle(input logic [KZ_NUM_MEMS-1:0] owned);
  tmctl_owned               = owned;
  kz_func_state.run_mask    = '0;
  kz_func_state.owned       = owned;
  kz_func_state.owned_known = 1'b1;
  if (owned == '0) tmctl_owner_apb = 1'b0;
endfunction

function automatic void tmctl_unsettle(input logic [KZ_NUM_MEMS-1:0] running);
  kz_func_state.owned_known = 1'b0;
  kz_func_state.run_mask    = running | tmctl_owned;
endfunction

// -----------------------------------------------------------------------------
// Transparent programs
// -----------------------------------------------------------------------------
// One executed element: its reads and writes per address and its mark
typedef struct {
  int unsigned reads;
  int unsigned writes;
  bit          restore;
} tmctl_elem_t;

function automatic bit tmctl_restore(input int unsigned alg, input int unsigned elem);
  case (alg)
    TmctlCminus, TmctlMarchRaw: return elem == 2 || elem == 4 || elem == 5;
    TmctlMats, TmctlByteMask:   return elem == 2;
    default:                    return 1'b0;
  endcase
endfunction

// Element 1 onward of the ROM program, up to its loop
function automatic void tmctl_program(input int unsigned alg, ref tmctl_elem_t elems[$]);
  logic        [         31:0] image[KZ_UCODE_DEPTH];
  kz_insn_t                    insn;
  tmctl_elem_t                 elem;
  int unsigned                 count;
  elems.delete();
  kz_ref_rom(alg, image);
  for (int unsigned addr = 1; addr < KZ_UCODE_DEPTH; addr++) begin
    insn = kz_insn_t'(image[addr]);
    if (insn.kind != KZ_INSN_ELEM) break;
    count = (insn.count == 0) ? 1 : (insn.count == 7) ? KZ_OPS_PER_ELEM : int'(insn.count);
    elem.reads   = 0;
    elem.writes  = 0;
    elem.restore = tmctl_restore(alg, addr);
    for (int unsigned op = 0; op < count; op++) begin
      if (insn.ops[op].write) elem.writes++;
      else elem.reads++;
    end
    elems.push_back(elem);
  end
endfunction

function automatic int unsigned tmctl_prediction_reads(input tmctl_elem_t elems[$]);
  int unsigned reads;
  reads = 0;
  foreach (elems[i]) reads += elems[i].reads;
  return reads;
endfunction

// Test-pass ops per address of elements 1 to last
function automatic int unsigned tmctl_ops_through(input tmctl_elem_t elems[$],
                                                  input int unsigned last);
  int unsigned ops;
  ops = 0;
  for (int unsigned i = 0; i < last && i < elems.size(); i++) begin
    ops += elems[i].reads + elems[i].writes;
  end
  return ops;
endfunction

function automatic int unsigned tmctl_writes_through(input tmctl_elem_t elems[$],
                                                     input int unsigned last);
  int unsigned writes;
  writes = 0;
  for (int unsigned i = 0; i < last && i < elems.size(); i++) writes += elems[i].writes;
  return writes;
endfunction

// Issue cycles of both passes over depth n
function automatic longint unsigned tmctl_issue_cycles(input tmctl_elem_t elems[$],
                                                       input int unsigned depth);
  longint unsigned per_address;
  per_address = 0;
  foreach (elems[i]) begin
    per_address += 2 * elems[i].reads + elems[i].writes;
    if (elems[i].writes != 0) per_address += TmctlBubbles;
  end
  return per_address * depth;
endfunction

// Access cycles of a complete session s at the pins
function automatic longint unsigned tmctl_session_accesses(input kz_setup_t setup,
                                                           input int unsigned s);
  tmctl_elem_t elems[$];
  int unsigned depths[$];
  int unsigned per_address;
  tmctl_program(setup.alg, elems);
  tmctl_plan(setup, depths);
  per_address = tmctl_prediction_reads(elems) + tmctl_ops_through(elems, elems.size());
  return longint'(per_address) * depths[s];
endfunction

// Largest visited depth of each planned session
function automatic void tmctl_plan(input kz_setup_t setup, ref int unsigned depths[$]);
  logic [KZ_NUM_MEMS-1:0] planned[$];
  int unsigned            depth;
  depths.delete();
  march_model.plan_sessions(setup.mem_mask, march_model.session_cap(setup), planned);
  foreach (planned[s]) begin
    depth = 0;
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (planned[s][mem] && (1 << MEM_CFG[mem].depth_log2) > depth) begin
        depth = 1 << MEM_CFG[mem].depth_log2;
      end
    end
    depths.push_back(depth);
  end
endfunction

function automatic kz_setup_t tmctl_setup(input logic [KZ_NUM_MEMS-1:0] mask,
                                          input int unsigned alg = TmctlCminus,
                                          input int unsigned budget = 0);
  kz_setup_t setup;
  setup             = march_setup(mask, alg, KZ_BG_SOLID, 1'b0);
  setup.budget      = KZ_BUDGET_W'(budget);
  setup.transparent = 1'b1;
  return setup;
endfunction

// -----------------------------------------------------------------------------
// Pin watch
// -----------------------------------------------------------------------------
// Cycles are counted as in the APB pin watch: an edge reports the cycle that
// it ends. An access on any port of a memory counts.
typedef struct {
  longint unsigned       cycle;
  int unsigned           mem;
  logic [KZ_ADDR_W-1:0]  addr;
  logic [KZ_TDATA_W-1:0] wdata;
  logic [KZ_TDATA_W-1:0] wmask;
} tmctl_write_t;

bit                     tmctl_watching;
logic [KZ_NUM_MEMS-1:0] tmctl_watch_mask;
longint unsigned        tmctl_watch_first;
longint unsigned        tmctl_watch_last;
longint unsigned        tmctl_access_cycles;
longint unsigned        tmctl_first_access;
longint unsigned        tmctl_last_access;
longint unsigned        tmctl_write_cycles[$];
tmctl_write_t           tmctl_writes[$];
logic                   tmctl_risk_start;
logic                   tmctl_risk_last;
longint unsigned        tmctl_risk_cycles[$];
logic                   tmctl_risk_levels[$];
int unsigned            tmctl_risk_errors;
bit                     tmctl_irq_seen;
longint unsigned        tmctl_irq_rise;
logic                   tmctl_irq_last;

// Port events, followed at all times
longint unsigned        tmctl_apb_access;
longint unsigned        tmctl_apb_accesses;
realtime                tmctl_update_time;
bit                     tmctl_update_pending;
longint unsigned        tmctl_update_cycle;
longint unsigned        tmctl_update_accesses;

initial begin
  tmctl_watching       = 1'b0;
  tmctl_update_pending = 1'b0;
  tmctl_update_cycle   = 0;
  tmctl_apb_access     = 0;
  tmctl_access_cycles  = 0;
end

function automatic void tmctl_risk_error(input string message);
  tmctl_risk_errors++;
  if (tmctl_risk_errors <= TmctlReportLimit) error(message);
  else errors++;
endfunction

function automatic void tmctl_sample();
  bit access;
  bit write;
  access = 1'b0;
  write  = 1'b0;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!tmctl_watch_mask[mem]) continue;
    for (int unsigned port = 0; port < KZ_PORTS_MAX; port++) begin
      kz_mem_port_req_t pins;
      pins = mp_pins(mem, port);
      if (pins.ce !== 1'b1) continue;
      access = 1'b1;
      if (pins.we === 1'b1) begin
        write = 1'b1;
        tmctl_writes.push_back('{cycle: clk_cycles, mem: mem, addr: pins.addr,
                               wdata: pins.wdata, wmask: pins.wmask});
      end
    end
  end
  if (access) begin
    if (tmctl_access_cycles == 0) tmctl_first_access = clk_cycles;
    tmctl_last_access = clk_cycles;
    tmctl_access_cycles++;
  end
  if (write) begin
    tmctl_write_cycles.push_back(clk_cycles);
    if (content_risk !== 1'b1) begin
      tmctl_risk_error($sformatf(
                       "cycle %0d: content_risk_o=%b with a transparent write at the pins",
                       clk_cycles,
                       content_risk
                       ));
    end
  end
  if (rst_ni === 1'b0 && content_risk !== 1'b0) begin
    tmctl_risk_error($sformatf("cycle %0d: content_risk_o=%b in reset", clk_cycles, content_risk));
  end

  // Level changes of content_risk_o
  if (content_risk !== tmctl_risk_last) begin
    tmctl_risk_cycles.push_back(clk_cycles);
    tmctl_risk_levels.push_back(content_risk);
  end
  tmctl_risk_last = content_risk;

  if (irq === 1'b1 && tmctl_irq_last !== 1'b1 && !tmctl_irq_seen) begin
    tmctl_irq_seen = 1'b1;
    tmctl_irq_rise = clk_cycles;
  end
  tmctl_irq_last   = irq;
  tmctl_watch_last = clk_cycles;
endfunction

always @(posedge wrck_i) begin
  if (updatewr === 1'b1 && wrstn === 1'b1) begin
    tmctl_update_time    = $realtime;
    tmctl_update_pending = 1'b1;
  end
end

always @(posedge clk_i) begin
  if (tmctl_update_pending && $realtime > tmctl_update_time) begin
    tmctl_update_cycle    = clk_cycles;
    tmctl_update_accesses = tmctl_access_cycles;
    tmctl_update_pending  = 1'b0;
  end
  if (psel === 1'b1 && penable === 1'b1 && pready === 1'b0) begin
    tmctl_apb_access   = clk_cycles;
    tmctl_apb_accesses = tmctl_access_cycles;
  end
  if (tmctl_watching) tmctl_sample();
end

function automatic void tmctl_watch(input logic [KZ_NUM_MEMS-1:0] mask);
  tmctl_watch_mask    = mask;
  tmctl_access_cycles = 0;
  tmctl_first_access  = 0;
  tmctl_last_access   = 0;
  tmctl_write_cycles.delete();
  tmctl_writes.delete();
  tmctl_risk_cycles.delete();
  tmctl_risk_levels.delete();
  tmctl_risk_errors = 0;
  tmctl_risk_start  = content_risk;
  tmctl_risk_last   = content_risk;
  tmctl_irq_seen    = 1'b0;
  tmctl_irq_rise    = 0;
  tmctl_irq_last    = irq;
  tmctl_watch_first = clk_cycles;
  tmctl_watch_last  = clk_cycles;
  check(content_risk === 1'b0, $sformatf("content_risk_o=%b before a run", content_risk));
  check(irq === 1'b0, "irq_o already high before a run");
  tmctl_watching = 1'b1;
endfunction

// Level of content_risk_o in a watched cycle
function automatic logic tmctl_risk_at(input longint cycle);
  logic level;
  level = tmctl_risk_start;
  foreach (tmctl_risk_cycles[i]) begin
    if (longint'(tmctl_risk_cycles[i]) > cycle) break;
    level = tmctl_risk_levels[i];
  end
  return level;
endfunction

function automatic void tmctl_expect_low(input string label, input longint first,
                                         input longint last, input string what);
  if (first > last) return;
  if (tmctl_risk_at(first) !== 1'b0) begin
    error($sformatf(
          "%s: content_risk_o=%b at cycle %0d, %s", label, tmctl_risk_at(first), first, what));
    return;
  end
  foreach (tmctl_risk_cycles[i]) begin
    if (longint'(tmctl_risk_cycles[i]) > first && longint'(tmctl_risk_cycles[i]) <= last &&
        tmctl_risk_levels[i] !== 1'b0) begin
      error($sformatf(
            "%s: content_risk_o rose at cycle %0d, %s (cycles %0d to %0d)",
            label,
            tmctl_risk_cycles[i],
            what,
            first,
            last
            ));
      return;
    end
  end
endfunction

task automatic tmctl_wait_accesses(input string label, input longint unsigned count);
  /* verilator no_inline_task */
  longint unsigned start;
  start = clk_cycles;
  while (tmctl_access_cycles < count) begin
    if (clk_cycles - start > TmctlPollLimit) begin
      error($sformatf(
            "%s: %0d accesses at the pins, waited for %0d", label, tmctl_access_cycles, count));
      return;
    end
    @(posedge clk_i);
  end
endtask

// -----------------------------------------------------------------------------
// Faults
// -----------------------------------------------------------------------------
task automatic tmctl_stuck(input int unsigned mem);
  /* verilator no_inline_task */
  logic [KZ_TDATA_W-1:0] word;
  int unsigned           addr;
  addr = TmctlStuckAddr % (1 << MEM_CFG[mem].depth_log2);
  word = mem_peek(mem, addr);
  add_fault(mem, kz_stuck_at(kz_cell(1'b0, addr, TmctlStuckBit), !word[TmctlStuckBit]));
endtask

// -----------------------------------------------------------------------------
// Port access
// -----------------------------------------------------------------------------
task automatic tmctl_wsp_idle(input int unsigned cycles);
  /* verilator no_inline_task */
  u_wsp.idle(cycles);
endtask

task automatic tmctl_wsp_setup(input kz_setup_t setup);
  /* verilator no_inline_task */
  u_wsp.write_setup(setup);
endtask

task automatic tmctl_wsp_command(input kz_cmd_e code);
  /* verilator no_inline_task */
  u_wsp.run_cmd(code);
endtask

task automatic tmctl_wsp_status(output kz_status_t status);
  /* verilator no_inline_task */
  u_wsp.read_status(status);
endtask

task automatic tmctl_wsp_peek(input int unsigned bits, output kz_status_t status);
  /* verilator no_inline_task */
  u_wsp.peek_status(bits, status);
endtask

task automatic tmctl_wsp_wir(input kz_wir_e code);
  /* verilator no_inline_task */
  u_wsp.wir1(code);
endtask

// A command shifted into KZ_RUN with its update held back. No other scan may
// come before tmctl_wsp_update, because all these registers share one shift
// stage.
task automatic tmctl_wsp_stage(input kz_cmd_e code);
  /* verilator no_inline_task */
  kz_scan_t unused;
  u_wsp.select(KZ_WIR_RUN);
  u_wsp.scan(1'b0, KZ_RUN_DR_W, kz_scan_t'(code), unused, 1'b1, 1'b0);
endtask

task automatic tmctl_wsp_update();
  /* verilator no_inline_task */
  kz_scan_t unused;
  u_wsp.scan(1'b0, 0, '0, unused, 1'b0, 1'b1);
  wait_clk(2);
endtask

task automatic tmctl_apb_word(input string label, input apb_addr_t addr, output apb_word_t data);
  /* verilator no_inline_task */
  apb_load(label, addr, data);
endtask

// -----------------------------------------------------------------------------
// Runs
// -----------------------------------------------------------------------------
// IRQ_STATUS.done is cleared before each run, so that irq_o rises in the
// first cycle after the run ends
task automatic tmctl_prepare(input logic [KZ_NUM_MEMS-1:0] mask);
  /* verilator no_inline_task */
  apb_store("irq clear", apb_reg("IRQ_STATUS"), apb_mask("IRQ_DONE") | apb_mask("IRQ_ERROR"));
  tm_fill_random(mask);
  tmctl_watch(mask);
endtask

task automatic tmctl_start(input string label, input kz_setup_t setup, input bit apb);
  /* verilator no_inline_task */
  tmctl_unsettle(setup.mem_mask);
  expect_no_access = ~(setup.mem_mask);
  if (apb) begin
    apb_write_setup(label, setup);
    apb_store(label, apb_reg("CTRL"), apb_ctrl(setup.mem_mask, setup.alg, "START"));
  end else begin
    tmctl_wsp_setup(setup);
    tmctl_wsp_command(KZ_CMD_RUN);
    wait_clk(TmctlCrossing + 1);
  end
  if (tmctl_owned == '0) tmctl_owner_apb = apb;
  tmctl_ran |= setup.mem_mask;
endtask

// Polls STATUS over APB until the run has ended
task automatic tmctl_wait_idle(input string label);
  /* verilator no_inline_task */
  apb_word_t       word;
  longint unsigned start;
  start = clk_cycles;
  forever begin
    apb_read_status(label, word);
    if (!apb_flag("STATUS_BUSY", word) && apb_flag("STATUS_DONE", word)) break;
    if (clk_cycles - start > TmctlPollLimit) begin
      error($sformatf(
            "%s: run not done after %0d cycles, STATUS 0x%08h", label, TmctlPollLimit, word));
      break;
    end
    apb_idle(TmctlPollGap);
  end
endtask

// Waits for the end, reads KZ_STATUS once it is younger than the end and
// stops the pin watch
task automatic tmctl_finish(input string label, input logic [KZ_NUM_MEMS-1:0] mask,
                            output kz_status_t status);
  /* verilator no_inline_task */
  tmctl_wait_idle(label);
  tmctl_wsp_idle(KZ_TB_STATUS_AGE + 2);
  tmctl_wsp_status(status);
  tmctl_watching   = 1'b0;
  expect_no_access = '0;
  tmctl_settle(tmctl_owned | mask);
  check(tmctl_irq_seen && tmctl_irq_rise > tmctl_last_access, $sformatf(
        "%s: irq_o rise %0d (seen %b), last access at cycle %0d",
        label,
        tmctl_irq_rise,
        tmctl_irq_seen,
        tmctl_last_access
        ));
  check(lock === tmctl_owned, $sformatf(
        "%s: lock_o 0x%04h, expected 0x%04h", label, lock, tmctl_owned));
endtask

// Run state at the end of a transparent run
function automatic void tmctl_check_end(input string label, input kz_status_t status,
                                        input logic [KZ_NUM_MEMS-1:0] mask, input bit aborted,
                                        input logic [KZ_NUM_MEMS-1:0] fail_mask);
  bit go;
  go = !aborted && fail_mask == '0;
  check(!status.busy && status.done, $sformatf("%s: not done: %s", label, kz_status_str(status)));
  check(status.go == go && status.aborted == aborted && !status.stopped, $sformatf(
        "%s: go %b aborted %b stopped %b, expected go %b aborted %b",
        label,
        status.go,
        status.aborted,
        status.stopped,
        go,
        aborted
        ));
  check(status.fail_mask == fail_mask, $sformatf(
        "%s: fail_mask 0x%04h, expected 0x%04h", label, status.fail_mask, fail_mask));
  check(status.transparent && !status.abort_pending && !status.content_risk, $sformatf(
        "%s: transparent %b abort_pending %b content_risk %b, expected 1 0 0",
        label,
        status.transparent,
        status.abort_pending,
        status.content_risk
        ));
  check(status.content_lost == tmctl_lost, $sformatf(
        "%s: content_lost 0x%04h, expected 0x%04h", label, status.content_lost, tmctl_lost));
  check(status.errors == tmctl_errors, $sformatf(
        "%s: errors 0x%04h, expected 0x%04h", label, status.errors, tmctl_errors));
  check(status.owned == tmctl_owned, $sformatf(
        "%s: owned 0x%04h, expected 0x%04h", label, status.owned, tmctl_owned));
  check(
      status.record_count == 0 && !status.records_waiting && !status.frozen &&
        status.frozen_cycles == '0 && status.stop_point == '0,
      $sformatf(
      "%s: records %0d waiting %b frozen %b frozen_cycles %0d stop_point 0x%0h in a transparent run",
      label,
      status.record_count,
      status.records_waiting,
      status.frozen,
      status.frozen_cycles,
      status.stop_point
      ));
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    check(status.fail_count[mem] == '0, $sformatf(
          "%s: mem %0d fail_count %0d in a transparent run", label, mem, status.fail_count[mem]));
  end
  check((status.solution_valid & mask) == '0, $sformatf(
        "%s: solution_valid 0x%04h after a transparent run on 0x%04h",
        label,
        status.solution_valid,
        mask
        ));
  check(content_risk === 1'b0, $sformatf("%s: content_risk_o=%b after the run", label, content_risk
        ));
endfunction

// Cycle budget and sessions of a complete run
function automatic void tmctl_check_time(input string label, input kz_status_t status,
                                         input kz_setup_t setup);
  tmctl_elem_t     elems[$];
  int unsigned     depths[$];
  longint unsigned issue;
  longint unsigned limit;
  tmctl_program(setup.alg, elems);
  tmctl_plan(setup, depths);
  issue = 0;
  foreach (depths[s]) issue += tmctl_issue_cycles(elems, depths[s]);
  limit = issue + 12 * depths.size() - 6 + TmctlEndBound;
  check(longint'(status.run_cycles) >= issue && longint'(status.run_cycles) <= limit, $sformatf(
        "%s: run_cycles %0d outside %0d to %0d", label, status.run_cycles, issue, limit));
  check(int'(status.session_count) == depths.size() && int'(status.session) == depths.size() - 1,
        $sformatf(
        "%s: session %0d of %0d, planned %0d",
        label,
        status.session,
        status.session_count,
        depths.size()
        ));
endfunction

// A complete run. Memories in faulty fail their signature and lose their
// content, the others keep theirs.
task automatic tmctl_run(input string label, input kz_setup_t setup, input bit apb,
                         input logic [KZ_NUM_MEMS-1:0] faulty, output kz_status_t status);
  /* verilator no_inline_task */
  tmctl_prepare(setup.mem_mask);
  tmctl_start(label, setup, apb);
  tmctl_finish(label, setup.mem_mask, status);
  tmctl_lost |= faulty & setup.mem_mask;
  tmctl_check_end(label, status, setup.mem_mask, 1'b0, faulty & setup.mem_mask);
  tmctl_check_time(label, status, setup);
  tm_check_content(setup.mem_mask & ~faulty, label);
  check(tmctl_risk_errors == 0, $sformatf(
        "%s: %0d writes with content_risk_o low", label, tmctl_risk_errors));
  $display("%t %s: run_cycles=%0d fail_mask=0x%04h content_lost=0x%04h go=%b", $realtime, label,
           status.run_cycles, status.fail_mask, status.content_lost, status.go);
endtask

task automatic tmctl_release(input string label);
  /* verilator no_inline_task */
  kz_func_state.owned_known = 1'b0;
  if (tmctl_owner_apb) apb_store(label, apb_reg("CTRL"), apb_ctrl('0, 0, "RELEASE"));
  else tmctl_wsp_command(KZ_CMD_RELEASE);
  tmctl_wsp_idle(TmctlSettle);
  tmctl_settle('0);
  check(lock === '0, $sformatf("%s: lock_o 0x%04h after the release", label, lock));
endtask

// Clear clears every error bit and content_lost
task automatic tmctl_clear(input string label, input bit apb);
  /* verilator no_inline_task */
  apb_word_t word;
  if (apb) apb_store(label, apb_reg("CTRL"), apb_ctrl('0, 0, "CLEAR"));
  else tmctl_wsp_command(KZ_CMD_CLEAR);
  tmctl_wsp_idle(TmctlSettle);
  tmctl_errors = '0;
  tmctl_lost   = '0;
  apb_errors   = '0;
  march_model.clear_errors();
  tmctl_apb_word(label, apb_reg("ERRORS"), word);
  check(word == '0, $sformatf("%s: ERRORS 0x%08h after the clear", label, word));
  tmctl_apb_word(label, apb_reg("CONTENT_LOST"), word);
  check(word == '0, $sformatf("%s: CONTENT_LOST 0x%08h after the clear", label, word));
endtask

task automatic tmctl_begin();
  /* verilator no_inline_task */
  extest_begin();
  u_apb.set_gap(0, 0);
  tmctl_owner_apb = 1'b0;
  tmctl_errors    = '0;
  tmctl_lost      = '0;
  tmctl_ran       = '0;
  tmctl_settle('0);
  apb_store("irq enable", apb_reg("IRQ_ENABLE"), apb_mask("IRQ_DONE"));
endtask

// -----------------------------------------------------------------------------
// Refused setups
// -----------------------------------------------------------------------------
// A refused start raises its bits and leaves the run state, the CTRL fields
// and every memory pin alone
task automatic tmctl_refused(input string label, input kz_setup_t setup, input bit apb,
                             input logic [KZ_ERR_W-1:0] raised);
  /* verilator no_inline_task */
  kz_status_t earlier;
  kz_status_t after;
  apb_word_t  ctrl_before;
  apb_word_t  ctrl_after;
  apb_word_t  word;
  string      messages[$];

  tmctl_wsp_status(earlier);
  tmctl_apb_word(label, apb_reg("CTRL"), ctrl_before);
  kz_op_check.arm_quiet('1);
  expect_no_access = '1;
  if (apb) begin
    apb_write_setup(label, setup);
    apb_store(label, apb_reg("CTRL"), apb_ctrl(setup.mem_mask, setup.alg, "START"), 1'b1);
    tmctl_apb_word(label, apb_reg("CTRL"), ctrl_after);
    check(ctrl_after == ctrl_before, $sformatf(
          "%s: CTRL 0x%08h after a refused start, 0x%08h before", label, ctrl_after, ctrl_before));
  end else begin
    tmctl_wsp_setup(setup);
    tmctl_wsp_command(KZ_CMD_RUN);
  end
  tmctl_wsp_idle(TmctlSettle);
  tmctl_wsp_status(after);
  expect_no_access = '0;
  kz_op_check.disarm(messages);
  foreach (messages[i]) error($sformatf("%s: %s", label, messages[i]));

  tmctl_errors |= raised;
  check(after.errors == tmctl_errors, $sformatf(
        "%s: errors 0x%04h, expected 0x%04h", label, after.errors, tmctl_errors));
  tmctl_apb_word(label, apb_reg("ERRORS"), word);
  check(KZ_ERR_W'(word) == tmctl_errors, $sformatf(
        "%s: ERRORS 0x%08h, expected 0x%04h", label, word, tmctl_errors));
  check(cmd_status_core(after) == cmd_status_core(earlier), $sformatf(
        "%s: refused start changed the status from %s to %s",
        label,
        kz_status_str(
            earlier
        ),
        kz_status_str(
            after
        )
        ));
  check(after.transparent == earlier.transparent && after.content_lost == earlier.content_lost,
        $sformatf("%s: transparent or content_lost changed", label));
  check(lock === tmctl_owned, $sformatf(
        "%s: lock_o 0x%04h, expected 0x%04h", label, lock, tmctl_owned));
  tmctl_clear({label, " clear"}, apb);
endtask

task automatic tmctl_refusals_port(input bit apb);
  /* verilator no_inline_task */
  string               port;
  kz_setup_t           base;
  kz_setup_t           setup;
  kz_status_t          status;
  logic [KZ_ERR_W-1:0] transp;

  port   = apb ? "APB" : "WSP";
  transp = tmctl_bit(KZ_ERR_START_TRANSP);
  base   = tmctl_setup(TmctlShortMask, TmctlMats);

  // No background bit runs solid
  setup        = base;
  setup.bg_set = '0;
  tmctl_run({port, " bg_set 0"}, setup, apb, '0, status);

  // Algorithms without a transparent program
  foreach (TmctlOtherAlgs[i]) begin
    setup     = base;
    setup.alg = KZ_ALG_W'(TmctlOtherAlgs[i]);
    check(!KZ_ALG_TRANSPARENT[TmctlOtherAlgs[i]], $sformatf(
          "KZ_ALG_TRANSPARENT marks algorithm %0d", TmctlOtherAlgs[i]));
    tmctl_refused($sformatf("%s alg %0d", port, TmctlOtherAlgs[i]), setup, apb,
                  TmctlOtherAlgs[i] >= KZ_NUM_ALGS ? transp | tmctl_bit(KZ_ERR_START_ALG) : transp);
  end

  // Backgrounds other than solid
  setup        = base;
  setup.bg_set = KZ_BG_CHECKER;
  tmctl_refused({port, " bg_set checkerboard"}, setup, apb, transp);
  setup.bg_set = KZ_BG_SOLID | KZ_BG_CHECKER;
  tmctl_refused({port, " bg_set solid and checkerboard"}, setup, apb, transp);
  setup.bg_set = 4'b1111;
  tmctl_refused({port, " bg_set all"}, setup, apb, transp);

  // Options a transparent run cannot take
  setup     = base;
  setup.raw = 1'b1;
  tmctl_refused({port, " raw"}, setup, apb, transp);
  setup              = base;
  setup.spare_region = 1'b1;
  tmctl_refused({port, " spare_region"}, setup, apb, transp);
  if (!apb) begin
    setup           = base;
    setup.record_en = 1'b1;
    tmctl_refused({port, " record_en"}, setup, apb, transp);
  end
  setup           = base;
  setup.stop_mode = KZ_STOP_FIRST;
  tmctl_refused({port, " stop first"}, setup, apb, transp);
  setup            = base;
  setup.stop_mode  = KZ_STOP_NTH;
  setup.stop_count = 5;
  tmctl_refused({port, " stop nth"}, setup, apb, transp);
  setup           = base;
  setup.stop_mode = kz_stop_e'(2'd3);
  tmctl_refused({port, " stop mode 3"}, setup, apb, transp);

  // Every failed check sets its bit
  setup          = base;
  setup.mem_mask = '0;
  setup.raw      = 1'b1;
  tmctl_refused({port, " empty mask and raw"}, setup, apb, transp | tmctl_bit(KZ_ERR_START_MASK));

  // The retention setup runs once it is no longer transparent
  setup             = base;
  setup.alg         = 5;
  setup.transparent = 1'b0;
  tmctl_prepare('0);
  tmctl_start({port, " retention, not transparent"}, setup, apb);
  tmctl_finish({port, " retention, not transparent"}, setup.mem_mask, status);
  check(status.go && !status.transparent, $sformatf(
        "%s retention, not transparent: go %b transparent %b", port, status.go, status.transparent
        ));
  tmctl_release({port, " release"});
endtask

task automatic tmctl_refusals();
  /* verilator no_inline_task */
  tmctl_refusals_port(1'b0);
  tmctl_refusals_port(1'b1);
endtask

// -----------------------------------------------------------------------------
// Aborts
// -----------------------------------------------------------------------------
// Sends an abort and returns its arrival cycle and the accesses seen at the
// pins before it. A WSP abort arrives within TmctlCrossing cycles of its
// UpdateWR edge, so the latest cycle is returned for it. It is staged
// beforehand with tmctl_wsp_stage.
task automatic tmctl_abort(input string label, input bit apb, output longint unsigned arrival,
                           output longint unsigned accesses);
  /* verilator no_inline_task */
  if (apb) begin
    apb_store(label, apb_reg("CTRL"), apb_ctrl('0, 0, "ABORT"));
    arrival  = tmctl_apb_access;
    accesses = tmctl_apb_accesses;
  end else begin
    tmctl_wsp_update();
    arrival  = tmctl_update_cycle + TmctlCrossing;
    accesses = tmctl_update_accesses;
  end
endtask

// abort_pending and busy while the abort waits for its restore mark
task automatic tmctl_check_pending(input string label, input bit apb);
  /* verilator no_inline_task */
  kz_status_t status;
  apb_word_t  word;
  if (apb) begin
    apb_read_status(label, word);
    check(apb_flag("STATUS_BUSY", word) && apb_flag("STATUS_ABORT_PENDING", word), $sformatf(
          "%s: STATUS 0x%08h, expected busy and abort_pending", label, word));
  end else begin
    tmctl_wsp_idle(KZ_TB_STATUS_AGE + 2);
    tmctl_wsp_peek(TmctlPendingBits, status);
    check(status.busy && status.abort_pending, $sformatf(
          "%s: busy %b abort_pending %b, expected both", label, status.busy, status.abort_pending));
  end
endtask

// Memories of the sessions after the first see no access once the run is
// aborted in the first
function automatic void tmctl_check_later(input string label, input kz_setup_t setup,
                                          input int unsigned reads_before[KZ_NUM_MEMS],
                                          input int unsigned writes_before[KZ_NUM_MEMS]);
  logic [KZ_NUM_MEMS-1:0] planned[$];
  march_model.plan_sessions(setup.mem_mask, march_model.session_cap(setup), planned);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!setup.mem_mask[mem] || planned[0][mem]) continue;
    check(mem_reads[mem] == reads_before[mem] && mem_writes[mem] == writes_before[mem], $sformatf(
          "%s: mem %0d of a later session saw %0d reads and %0d writes",
          label,
          mem,
          mem_reads[mem] - reads_before[mem],
          mem_writes[mem] - writes_before[mem]
          ));
  end
endfunction

// Abort in the prediction pass of the first session. Issue stops at once and
// the run ends within TmctlEndBound cycles of the arrival.
task automatic tmctl_predict_abort(input string label, input kz_setup_t setup, input bit apb_start,
                                   input bit apb_abort);
  /* verilator no_inline_task */
  tmctl_elem_t     elems[$];
  int unsigned     depths[$];
  longint unsigned prediction;
  longint unsigned arrival;
  longint unsigned accesses;
  kz_status_t      status;
  int unsigned     reads_before[KZ_NUM_MEMS];
  int unsigned     writes_before[KZ_NUM_MEMS];

  tmctl_program(setup.alg, elems);
  tmctl_plan(setup, depths);
  prediction = longint'(tmctl_prediction_reads(elems)) * depths[0];
  foreach (reads_before[mem]) begin
    reads_before[mem]  = mem_reads[mem];
    writes_before[mem] = mem_writes[mem];
  end

  tmctl_prepare(setup.mem_mask);
  tmctl_start(label, setup, apb_start);
  if (!apb_abort) tmctl_wsp_stage(KZ_CMD_ABORT);
  tmctl_wait_accesses(label, prediction / 2);
  tmctl_abort(label, apb_abort, arrival, accesses);
  check(accesses + TmctlPlaceMargin < prediction, $sformatf(
        "%s: abort placed after %0d of %0d prediction reads", label, accesses, prediction));
  tmctl_finish(label, setup.mem_mask, status);

  check(
      tmctl_write_cycles.size() == 0, $sformatf(
      "%s: %0d write cycles after an abort in the prediction pass", label, tmctl_write_cycles.size()
      ));
  check(tmctl_irq_rise <= arrival + TmctlEndBound, $sformatf(
        "%s: run ended at cycle %0d, %0d cycles after the abort arrived at %0d at the latest",
        label,
        tmctl_irq_rise,
        longint'(tmctl_irq_rise) - longint'(arrival),
        arrival
        ));
  tmctl_check_end(label, status, setup.mem_mask, 1'b1, '0);
  check(status.session == '0, $sformatf("%s: session %0d", label, status.session));
  tm_check_content(setup.mem_mask, label);
  tmctl_check_later(label, setup, reads_before, writes_before);
  $display("%t %s: abort at cycle %0d after %0d of %0d reads, run end %0d cycles later", $realtime,
           label, arrival, accesses, prediction, longint'(tmctl_irq_rise) - longint'(arrival));
endtask

task automatic tmctl_abort_predict();
  /* verilator no_inline_task */
  tmctl_predict_abort("WSP abort, WSP run", tmctl_setup(TmctlMask, TmctlCminus), 1'b0, 1'b0);
  tmctl_release("WSP release");
  tmctl_predict_abort("APB abort, APB run", tmctl_setup(TmctlMask, TmctlMats), 1'b1, 1'b1);
  tmctl_release("APB release");
  tmctl_predict_abort("APB abort, WSP run of two sessions", tmctl_setup(
                      TmctlPairMask, TmctlMarchRaw, 1), 1'b0, 1'b1);
  tmctl_release("WSP release");
endtask

// Abort in test-pass element elem (from 1) of the first session, at the
// given eighth of the element. Issue goes on to the end of the next element
// with the restore mark, which the access and write counts at the pins must
// show exactly, and the run ends within TmctlEndBound cycles of its last op.
task automatic tmctl_test_abort(input string label, input kz_setup_t setup, input bit apb_start,
                                input bit apb_abort, input int unsigned elem,
                                input int unsigned eighth, input bit again);
  /* verilator no_inline_task */
  tmctl_elem_t     elems[$];
  int unsigned     depths[$];
  int unsigned     depth;
  longint unsigned prediction;
  longint unsigned arrival;
  longint unsigned accesses;
  longint unsigned position;
  longint unsigned target;
  longint unsigned bound;
  longint unsigned first_op;
  longint unsigned last_op;
  longint unsigned expected_accesses;
  int unsigned     expected_writes;
  int unsigned     arrived;
  int unsigned     mark;
  kz_status_t      status;
  int unsigned     reads_before[KZ_NUM_MEMS];
  int unsigned     writes_before[KZ_NUM_MEMS];

  tmctl_program(setup.alg, elems);
  tmctl_plan(setup, depths);
  depth      = depths[0];
  prediction = longint'(tmctl_prediction_reads(elems)) * depth;
  target = prediction + longint'(tmctl_ops_through(elems, elem - 1)) * depth +
      longint'(tmctl_ops_through(elems, elem) - tmctl_ops_through(elems, elem - 1)) * depth *
      eighth / 8;
  foreach (reads_before[mem]) begin
    reads_before[mem]  = mem_reads[mem];
    writes_before[mem] = mem_writes[mem];
  end

  tmctl_prepare(setup.mem_mask);
  tmctl_start(label, setup, apb_start);
  if (!apb_abort) tmctl_wsp_stage(KZ_CMD_ABORT);
  tmctl_wait_accesses(label, target);
  tmctl_abort(label, apb_abort, arrival, accesses);

  // Element of the arrival, from the ops seen at the pins
  check(accesses >= prediction, $sformatf(
        "%s: abort placed after %0d accesses, the prediction pass has %0d",
        label,
        accesses,
        prediction
        ));
  position = accesses - prediction;
  arrived  = elems.size() + 1;
  for (int unsigned i = 1; i <= elems.size(); i++) begin
    if (position < longint'(tmctl_ops_through(elems, i)) * depth) begin
      arrived = i;
      break;
    end
  end
  first_op = longint'(tmctl_ops_through(elems, elem - 1)) * depth;
  last_op  = longint'(tmctl_ops_through(elems, elem)) * depth;
  check(
      arrived == elem && position >= first_op + TmctlPlaceMargin &&
        position + TmctlPlaceMargin < last_op,
      $sformatf(
      "%s: abort placed at test op %0d, wanted inside element %0d (ops %0d to %0d)",
      label,
      position,
      elem,
      first_op,
      last_op - 1
      ));
  mark = arrived;
  while (mark <= elems.size() && !elems[mark-1].restore) mark++;
  if (setup.alg == TmctlCminus) begin
    check(mark <= arrived + 2, $sformatf(
          "%s: restore mark %0d more than two elements after %0d", label, mark, arrived));
  end

  // A second abort while the first is pending changes nothing
  if (again) begin
    longint unsigned again_arrival;
    longint unsigned again_accesses;
    if (!apb_abort) tmctl_wsp_stage(KZ_CMD_ABORT);
    tmctl_abort({label, " again"}, apb_abort, again_arrival, again_accesses);
  end
  tmctl_check_pending(label, apb_abort);
  tmctl_finish(label, setup.mem_mask, status);

  // The pins show every op up to the end of the mark element and no more
  expected_accesses = prediction + longint'(tmctl_ops_through(elems, mark)) * depth;
  expected_writes   = tmctl_writes_through(elems, mark) * depth;
  check(tmctl_access_cycles == expected_accesses && tmctl_write_cycles.size() == expected_writes,
        $sformatf(
        "%s: %0d access and %0d write cycles, element %0d ends after %0d and %0d",
        label,
        tmctl_access_cycles,
        tmctl_write_cycles.size(),
        mark,
        expected_accesses,
        expected_writes
        ));
  bound = tmctl_last_access + TmctlEndBound;
  check(tmctl_irq_rise > tmctl_last_access && tmctl_irq_rise <= bound, $sformatf(
        "%s: run ended at cycle %0d, the last op of element %0d reached the pins at %0d",
        label,
        tmctl_irq_rise,
        mark,
        tmctl_last_access
        ));
  tmctl_check_end(label, status, setup.mem_mask, 1'b1, '0);
  check(status.session == '0, $sformatf("%s: session %0d", label, status.session));
  tm_check_content(setup.mem_mask, label);
  tmctl_check_later(label, setup, reads_before, writes_before);
  $display(
      "%t %s: abort in element %0d at cycle %0d, element %0d ended at %0d, run end %0d cycles after the abort (bound %0d)",
      $realtime, label, arrived, arrival, mark, tmctl_last_access,
      longint'(tmctl_irq_rise) - longint'(arrival), longint'(bound) - longint'(arrival));
endtask

task automatic tmctl_abort_test();
  /* verilator no_inline_task */
  tmctl_test_abort("WSP abort in element 1", tmctl_setup(TmctlMask, TmctlCminus), 1'b0, 1'b0, 1, 4,
                   1'b1);
  tmctl_release("WSP release");
  tmctl_test_abort("APB abort in element 3", tmctl_setup(TmctlMask, TmctlCminus), 1'b1, 1'b1, 3, 3,
                   1'b0);
  tmctl_test_abort("APB abort in element 5", tmctl_setup(TmctlMask, TmctlCminus), 1'b1, 1'b1, 5, 2,
                   1'b0);
  tmctl_release("APB release");
  tmctl_test_abort("APB abort of a WSP March RAW", tmctl_setup(TmctlShortMask, TmctlMarchRaw), 1'b0,
                   1'b1, 1, 4, 1'b0);
  tmctl_release("WSP release");
  tmctl_test_abort("WSP abort of an APB run of two sessions", tmctl_setup(
                   TmctlPairMask, TmctlCminus, 1), 1'b1, 1'b0, 3, 4, 1'b0);
  tmctl_release("APB release");
endtask

// -----------------------------------------------------------------------------
// WS_EXTEST and WS_INTEST_RING during a run
// -----------------------------------------------------------------------------
// External test after the run: input cells capture the held system requests,
// output cells keep their value, 0 for a memory that no run has used since
// rst_ni when outputs_known is set
task automatic tmctl_extest_cells(input string label, input bit outputs_known);
  /* verilator no_inline_task */
  kz_sys_req_t  requests[KZ_NUM_MEMS];
  kz_mem_req_t  inputs[KZ_NUM_MEMS];
  kz_ref_word_t outputs[KZ_NUM_MEMS];
  kz_scan_t     shifted;
  kz_scan_t     captured;

  expect_no_access = '1;
  extest_hold_requests(requests);
  shifted = extest_random_cells(inputs, outputs);
  extest_scan(shifted, captured);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    extest_check_segment(label, captured, mem, kz_ref_wbr_capture(MEM_CFG[mem], requests[mem]), '0,
                         outputs_known && !tmctl_ran[mem]);
  end
  wait_clk(2);
  extest_check_pins(label, inputs, outputs);
  extest_drop_requests();
  tmctl_ran = '1;
endtask

// Ring test after the run: the pins follow the input cells with CE and WE
// low, and a capture keeps the input cells
task automatic tmctl_ring_cells(input string label);
  /* verilator no_inline_task */
  kz_mem_req_t  inputs[KZ_NUM_MEMS];
  kz_ref_word_t outputs[KZ_NUM_MEMS];
  kz_scan_t     shifted;
  kz_scan_t     captured;

  expect_no_access = '1;
  shifted = extest_random_cells(inputs, outputs);
  extest_scan(shifted, captured, 1'b1, 1'b0);
  wait_clk(2);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    kz_mem_req_t expected;
    expected    = kz_ref_wbr_pins(MEM_CFG[mem], inputs[mem]);
    expected.ce = 1'b0;
    expected.we = 1'b0;
    check(mem_req[mem] === expected && sys_rdata[mem] === '0, $sformatf(
          "%s: mem %0d pins ce=%b we=%b addr=0x%0h sys_rdata=0x%0h, cells addr=0x%0h",
          label,
          mem,
          mem_req[mem].ce,
          mem_req[mem].we,
          mem_req[mem].addr,
          sys_rdata[mem],
          expected.addr
          ));
  end
  check(lock === '1, $sformatf("%s: lock_o 0x%04h in ring test", label, lock));
  extest_scan('0, captured, 1'b1, 1'b0);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    extest_check_segment(label, captured, mem, inputs[mem], '0, 1'b0);
  end
  tmctl_ran = '1;
endtask

// A serial mode loaded in the prediction pass or early in test-pass element
// 1, after an APB abort when pending is set. The run ends at once, and in
// the test pass content_lost is set for the session.
task automatic tmctl_serial_case(input string label, input kz_wir_e code, input bit test_pass,
                                 input bit pending);
  /* verilator no_inline_task */
  tmctl_elem_t     elems[$];
  kz_setup_t       setup;
  longint unsigned prediction;
  longint unsigned target;
  longint unsigned arrival;
  longint unsigned accesses;
  longint unsigned frozen;
  longint unsigned loaded;
  kz_status_t      status;
  apb_word_t       word;
  int unsigned     depth;
  bit              ended;

  setup = tmctl_setup(TmctlMask, TmctlCminus);
  depth = 1 << MEM_CFG[TmctlMem].depth_log2;
  tmctl_program(setup.alg, elems);
  prediction = longint'(tmctl_prediction_reads(elems)) * depth;
  target = test_pass ? prediction + longint'(tmctl_ops_through(elems, 1)) * depth / 4 :
      prediction / 2;

  tmctl_prepare(setup.mem_mask);
  tmctl_start(label, setup, 1'b0);
  tmctl_wait_accesses(label, target);
  if (pending) begin
    tmctl_abort(label, 1'b1, arrival, accesses);
    tmctl_check_pending(label, 1'b1);
  end

  // Load the mode and wait until the cells have left clk_i
  extest_enter(code, ExtestBusySwitch);
  loaded = tmctl_update_cycle;
  frozen = tmctl_access_cycles;
  tmctl_wait_idle(label);
  tmctl_watching = 1'b0;
  check(tmctl_access_cycles == frozen, $sformatf(
        "%s: %0d accesses %0d WRCK cycles after the WIR update, %0d at the end",
        label,
        frozen,
        ExtestBusySwitch,
        tmctl_access_cycles
        ));
  check(tmctl_irq_seen && tmctl_irq_rise > loaded && tmctl_irq_rise > tmctl_last_access, $sformatf(
        "%s: irq_o rise %0d (seen %b), WIR update at cycle %0d, last access at %0d",
        label,
        tmctl_irq_rise,
        tmctl_irq_seen,
        loaded,
        tmctl_last_access
        ));
  if (test_pass) begin
    check(tmctl_write_cycles.size() > 0 && tmctl_write_cycles.size() < depth, $sformatf(
          "%s: %0d write cycles, the load came in element 1", label, tmctl_write_cycles.size()));
  end else begin
    check(tmctl_write_cycles.size() == 0, $sformatf(
          "%s: %0d write cycles in the prediction pass", label, tmctl_write_cycles.size()));
  end
  tmctl_expect_low(label, longint'(tmctl_irq_rise), longint'(tmctl_watch_last), "after the run");

  // Result over APB, the WIR holds the mode
  tmctl_errors |= tmctl_bit(KZ_ERR_SERIAL_ABORT);
  if (test_pass) tmctl_lost |= setup.mem_mask;
  apb_readout(label);
  ended = apb_flag("STATUS_DONE", apb_status) && apb_flag("STATUS_ABORTED", apb_status) &&
      !apb_flag("STATUS_GO", apb_status);
  check(ended && apb_flag("STATUS_TRANSPARENT", apb_status) && !apb_flag(
        "STATUS_ABORT_PENDING", apb_status) && !apb_flag("STATUS_CONTENT_RISK", apb_status),
        $sformatf("%s: STATUS 0x%08h", label, apb_status));
  check(apb_seen_errors == tmctl_errors && apb_seen_fail_mask == '0, $sformatf(
        "%s: ERRORS 0x%04h FAIL_MASK 0x%04h, expected 0x%04h and 0",
        label,
        apb_seen_errors,
        apb_seen_fail_mask,
        tmctl_errors
        ));
  check(apb_seen_owned == (tmctl_owned | setup.mem_mask) && !apb_seen_owner_apb, $sformatf(
        "%s: OWNED 0x%04h apb=%b", label, apb_seen_owned, apb_seen_owner_apb));
  tmctl_apb_word(label, apb_reg("CONTENT_LOST"), word);
  check(word == 32'(tmctl_lost), $sformatf(
        "%s: CONTENT_LOST 0x%08h, expected 0x%04h", label, word, tmctl_lost));
  if (!test_pass) tm_check_content(setup.mem_mask, label);

  // The boundary register in the mode
  if (code == KZ_WIR_EXTEST) tmctl_extest_cells({label, " cells"}, tmctl_ran == setup.mem_mask);
  else tmctl_ring_cells({label, " cells"});

  // Back in KZ_SETUP the run's memories are locked again
  extest_leave(KZ_WIR_SETUP);
  wait_clk(4);
  expect_no_access = '0;
  tmctl_settle(tmctl_owned | setup.mem_mask);
  check(lock === tmctl_owned, $sformatf("%s: lock_o 0x%04h after leaving the mode", label, lock));
  tmctl_wsp_status(status);
  tmctl_check_end(label, status, setup.mem_mask, 1'b1, '0);
  $display(
      "%t %s: WIR update at cycle %0d, %0d accesses and %0d write cycles up to cycle %0d, run end at %0d",
      $realtime, label, loaded, tmctl_access_cycles, tmctl_write_cycles.size(), tmctl_last_access,
      tmctl_irq_rise);
  tmctl_clear({label, " clear"}, 1'b0);
endtask

task automatic tmctl_extest_predict();
  /* verilator no_inline_task */
  tmctl_serial_case("WS_EXTEST in the prediction pass", KZ_WIR_EXTEST, 1'b0, 1'b0);
  tmctl_serial_case("WS_INTEST_RING in the prediction pass", KZ_WIR_INTEST_RING, 1'b0, 1'b0);
  tmctl_release("release");
endtask

task automatic tmctl_extest_test();
  /* verilator no_inline_task */
  tmctl_serial_case("WS_EXTEST in the test pass", KZ_WIR_EXTEST, 1'b1, 1'b0);
  tmctl_serial_case("WS_INTEST_RING in the test pass", KZ_WIR_INTEST_RING, 1'b1, 1'b0);
  tmctl_serial_case("WS_EXTEST with an abort pending", KZ_WIR_EXTEST, 1'b1, 1'b1);
  tmctl_release("release");
endtask

// -----------------------------------------------------------------------------
// rst_ni during a transparent run
// -----------------------------------------------------------------------------
// Asserts rst_ni between two clk_i edges and waits for the power-up load
task automatic tmctl_reset(input string label);
  /* verilator no_inline_task */
  longint unsigned released;
  longint unsigned ready_edge;
  @(negedge clk_i);
  drive_rst_n(1'b0);
  kz_func_state.run_mask    = '0;
  kz_func_state.owned       = '0;
  kz_func_state.owned_known = 1'b0;
  #1;
  check(content_risk === 1'b0, $sformatf("%s: content_risk_o=%b in reset", label, content_risk));
  repeat (ResetCycles) @(negedge clk_i);
  drive_rst_n(1'b1);
  released = clk_cycles;
  tmctl_settle('0);
  tmctl_errors     = '0;
  tmctl_lost       = '0;
  expect_no_access = '0;
  march_model.reset();
  wait_repair_load(label, released, ready_edge);
  tmctl_watching = 1'b0;
  apb_store(label, apb_reg("IRQ_ENABLE"), apb_mask("IRQ_DONE"));
endtask

task automatic tmctl_after_reset(input string label);
  /* verilator no_inline_task */
  apb_word_t word;
  bit        idle;
  apb_read_status(label, word);
  idle = !apb_flag("STATUS_BUSY", word) && !apb_flag("STATUS_DONE", word);
  check(idle && !apb_flag("STATUS_CONTENT_RISK", word) && !apb_flag("STATUS_ABORT_PENDING", word),
        $sformatf("%s: STATUS 0x%08h after rst_ni", label, word));
  tmctl_apb_word(label, apb_reg("CONTENT_LOST"), word);
  check(word == '0, $sformatf("%s: CONTENT_LOST 0x%08h after rst_ni", label, word));
  check(content_risk === 1'b0 && lock === '0, $sformatf(
        "%s: content_risk_o=%b lock_o 0x%04h after the load", label, content_risk, lock));
endtask

task automatic tmctl_rst_test();
  /* verilator no_inline_task */
  kz_setup_t             setup;
  tmctl_elem_t           elems[$];
  logic [KZ_TDATA_W-1:0] data_bits;
  logic [KZ_TDATA_W-1:0] expected;
  longint unsigned       prediction;
  longint unsigned       reset_cycle;
  int unsigned           depth;
  int unsigned           inverted;
  int unsigned           wrong;

  setup     = tmctl_setup(TmctlMask, TmctlCminus);
  depth     = 1 << MEM_CFG[TmctlMem].depth_log2;
  data_bits = kz_ref_low_bits(MEM_CFG[TmctlMem].width);
  tmctl_program(setup.alg, elems);
  prediction = longint'(tmctl_prediction_reads(elems)) * depth;

  // Reset halfway through test-pass element 1
  tmctl_prepare(setup.mem_mask);
  tmctl_start("test pass", setup, 1'b0);
  tmctl_wait_accesses("test pass", prediction + longint'(tmctl_ops_through(elems, 1)) * depth / 2);
  @(negedge clk_i);
  check(content_risk === 1'b1, $sformatf(
        "test pass: content_risk_o=%b before rst_ni, after %0d writes",
        content_risk,
        tmctl_write_cycles.size()
        ));
  reset_cycle = clk_cycles;
  tmctl_reset("test pass");
  tmctl_after_reset("test pass");
  tmctl_expect_low("test pass", longint'(reset_cycle) + 1, longint'(tmctl_watch_last),
                   "after rst_ni");

  // Element 1 (R0, W1) has written the inverse of each word it passed, from
  // address 0 up, and left the others
  inverted = tmctl_writes.size();
  check(inverted > 0 && inverted < depth, $sformatf(
        "test pass: %0d writes of element 1 before rst_ni", inverted));
  foreach (tmctl_writes[i]) begin
    expected = (tm_snapshot[TmctlMem][i] ^ data_bits) & data_bits;
    if (tmctl_writes[i].addr != KZ_ADDR_W'(i) || (tmctl_writes[i].wdata & data_bits) !== expected ||
        (tmctl_writes[i].wmask & data_bits) !== data_bits) begin
      error($sformatf(
            "test pass: write %0d to 0x%0h data 0x%0h mask 0x%0h, expected 0x%0h to 0x%0h",
            i,
            tmctl_writes[i].addr,
            tmctl_writes[i].wdata,
            tmctl_writes[i].wmask,
            expected,
            i
            ));
      break;
    end
  end
  wrong = 0;
  foreach (tm_snapshot[TmctlMem][i]) begin
    expected = tm_snapshot[TmctlMem][i] ^ (i < inverted ? data_bits : '0);
    if (mem_peek(TmctlMem, i) !== expected) begin
      wrong++;
      if (wrong <= 3) begin
        error($sformatf(
              "test pass: mem %0d word 0x%0h is 0x%0h after rst_ni, expected 0x%0h",
              TmctlMem,
              i,
              mem_peek(
                  TmctlMem, i
              ),
              expected
              ));
      end
    end
  end
  $display("%t test pass: rst_ni after %0d inverted words, %0d words differ from the prediction",
           $realtime, inverted, wrong);

  // Reset halfway through the prediction pass
  tmctl_prepare(setup.mem_mask);
  tmctl_start("prediction pass", setup, 1'b0);
  tmctl_wait_accesses("prediction pass", prediction / 2);
  @(negedge clk_i);
  reset_cycle = clk_cycles;
  tmctl_reset("prediction pass");
  tmctl_after_reset("prediction pass");
  check(tmctl_write_cycles.size() == 0, $sformatf(
        "prediction pass: %0d write cycles", tmctl_write_cycles.size()));
  tmctl_expect_low("prediction pass", longint'(tmctl_watch_first), longint'(tmctl_watch_last),
                   "in a run reset in its prediction pass");
  tm_check_content(setup.mem_mask, "prediction pass");
endtask

// -----------------------------------------------------------------------------
// content_risk_o window
// -----------------------------------------------------------------------------
// First cycle from first to last with the output low, or -1
function automatic longint tmctl_first_low(input longint first, input longint last);
  if (tmctl_risk_at(first) === 1'b0) return first;
  foreach (tmctl_risk_cycles[i]) begin
    if (longint'(tmctl_risk_cycles[i]) > last) break;
    if (longint'(tmctl_risk_cycles[i]) > first && tmctl_risk_levels[i] === 1'b0) begin
      return longint'(tmctl_risk_cycles[i]);
    end
  end
  return -1;
endfunction

// The output must be high at every write, which the pin watch checks, and
// fall within TmctlRiskFall cycles after the last write of an element with
// the restore mark reaches the pins. The write is issued before it reaches
// the pins, so the bound holds with room. The output may rise again for the
// next element with writes, but not earlier than the issue of that
// element's first read, which is up to TmctlRiskLead cycles before the read
// reaches the pins and B + 1 cycles before the first write.
function automatic void tmctl_check_risk(input string label, input kz_setup_t setup);
  tmctl_elem_t     elems[$];
  int unsigned     depths[$];
  int unsigned     index;
  int unsigned     count;
  longint          low_from;
  longint          first;
  longint          last;
  tmctl_program(setup.alg, elems);
  tmctl_plan(setup, depths);
  index    = 0;
  low_from = longint'(tmctl_watch_first);
  foreach (depths[s]) begin
    foreach (elems[e]) begin
      if (elems[e].writes == 0) continue;
      count = elems[e].writes * depths[s];
      if (index + count > tmctl_write_cycles.size()) begin
        error($sformatf(
              "%s: %0d write cycles, session %0d element %0d needs %0d more",
              label,
              tmctl_write_cycles.size(),
              s,
              e + 1,
              index + count - tmctl_write_cycles.size()
              ));
        return;
      end
      first = longint'(tmctl_write_cycles[index]);
      last  = longint'(tmctl_write_cycles[index+count-1]);
      index += count;
      if (low_from >= 0) begin
        tmctl_expect_low(label, low_from,
                         first - longint'(TmctlBubbles + 1) - longint'(TmctlRiskLead) - 1,
                         $sformatf("before session %0d element %0d", s, e + 1));
      end
      low_from = -1;
      if (elems[e].restore) begin
        low_from = tmctl_first_low(last + 1, last + TmctlRiskFall);
        check(low_from >= 0, $sformatf(
              "%s: content_risk_o high from cycle %0d to %0d, after the last write of session %0d element %0d",
              label,
              last + 1,
              last + TmctlRiskFall,
              s,
              e + 1
              ));
      end
    end
  end
  check(index == tmctl_write_cycles.size(), $sformatf(
        "%s: %0d write cycles, the program has %0d", label, tmctl_write_cycles.size(), index));
  if (low_from >= 0) begin
    tmctl_expect_low(label, low_from, longint'(tmctl_watch_last), "after the last restore mark");
  end
  check(tmctl_risk_at(longint'(tmctl_irq_rise)) === 1'b0, $sformatf(
        "%s: content_risk_o high in cycle %0d after the run", label, tmctl_irq_rise));
  check(tmctl_risk_errors == 0, $sformatf(
        "%s: %0d writes with content_risk_o low", label, tmctl_risk_errors));
endfunction

task automatic tmctl_risk_window();
  /* verilator no_inline_task */
  kz_status_t status;
  kz_setup_t  setup;
  for (int unsigned alg = TmctlCminus; alg <= TmctlByteMask; alg++) begin
    string label;
    label = $sformatf("alg %0d", alg);
    setup = tmctl_setup(TmctlMask, alg);
    tmctl_run(label, setup, alg % 2 == 0, '0, status);
    tmctl_check_risk(label, setup);
    tmctl_release({label, " release"});
  end
  setup = tmctl_setup(TmctlPairMask, TmctlCminus, 1);
  tmctl_run("two sessions", setup, 1'b0, '0, status);
  tmctl_check_risk("two sessions", setup);
  tmctl_release("release");
endtask

// -----------------------------------------------------------------------------
// Stale analyzer solution
// -----------------------------------------------------------------------------
// A clean raw analysis gives a valid, repairable solution. A transparent run
// on the same memory, now faulty, clears it, so that soft repair and
// KZ_FUSE_PGM find no solution and refuse.
task automatic tmctl_solution_stale();
  /* verilator no_inline_task */
  logic [KZ_NUM_MEMS-1:0] mask;
  kz_status_t             status;
  kz_setup_t              setup;
  apb_word_t              word;

  mask = KZ_NUM_MEMS'(1) << TmctlSpareMem;
  fuse_analyze("clean", mask);
  fuse_read_status(status);
  check(status.solution_valid == mask && status.repairable_mask == mask && status.repairable,
        $sformatf(
        "clean: solution_valid 0x%04h repairable_mask 0x%04h repairable %b",
        status.solution_valid,
        status.repairable_mask,
        status.repairable
        ));
  fuse_check_repair_views("clean", mask);

  // Transparent run with a new stuck cell
  tmctl_settle(fuse_owned);
  tmctl_stuck(TmctlSpareMem);
  setup = tmctl_setup(mask, TmctlCminus);
  tmctl_prepare(mask);
  tmctl_start("transparent", setup, 1'b0);
  tmctl_wait_accesses("transparent", 1);
  tmctl_apb_word("transparent", apb_reg("SOFT_REPAIR"), word);
  check((KZ_NUM_MEMS'(word) & mask) == '0, $sformatf(
        "transparent: SOFT_REPAIR 0x%08h once the run has issued", word));
  tmctl_finish("transparent", mask, status);
  tmctl_lost |= mask;
  tmctl_check_end("transparent", status, mask, 1'b0, mask);
  check(status.repairable_mask == '0 && !status.repairable, $sformatf(
        "transparent: repairable_mask 0x%04h repairable %b without a valid solution",
        status.repairable_mask,
        status.repairable
        ));
  fuse_settled(tmctl_owned);
  fuse_model.solution[TmctlSpareMem].valid = 1'b0;
  fuse_check_repair_views("transparent", mask);

  // Neither repair path takes the stale solution
  fuse_soft_repair("stale soft repair");
  check(fuse_model.errors[KZ_ERR_REPAIR_REFUSED], "stale soft repair: the model took it");
  fuse_program("stale burn", status);
  check(fuse_model.errors[KZ_ERR_FUSE_REFUSED] && u_otp.log.size() == 0, $sformatf(
        "stale burn: %0d OTP requests", u_otp.log.size()));
  check(status.content_lost == mask, $sformatf(
        "stale burn: content_lost 0x%04h", status.content_lost));
  fuse_release("release");
endtask

// -----------------------------------------------------------------------------
// Failing signature
// -----------------------------------------------------------------------------
task automatic tmctl_faulty_no_records();
  /* verilator no_inline_task */
  kz_status_t status;
  kz_setup_t  setup;
  kz_record_t record;
  bit         valid;
  apb_word_t  word;

  // Both memories in the session of each port pass, the stuck memory fails
  // alone
  tmctl_stuck(TmctlMem);
  setup = tmctl_setup(TmctlPairMask, TmctlCminus);
  tmctl_run("one session per pass", setup, 1'b0, TmctlMask, status);
  u_wsp.read_record(valid, record);
  check(!valid, $sformatf("one session per pass: KZ_DIAG holds %s", kz_record_str(record)));
  tmctl_release("one session per pass release");

  // Two sessions over APB, the verdict of the first is there while the
  // second runs
  clear_faults(TmctlMem);
  tmctl_stuck(TmctlShortMem);
  setup = tmctl_setup(TmctlPairMask, TmctlCminus, 1);
  tmctl_prepare(setup.mem_mask);
  tmctl_start("two sessions", setup, 1'b1);
  tmctl_apb_word("two sessions", apb_reg("FAIL_MASK"), word);
  check(word == '0, $sformatf("two sessions: FAIL_MASK 0x%08h once the run is accepted", word));
  tmctl_wait_accesses("two sessions", tmctl_session_accesses(setup, 0) + 20);
  tmctl_apb_word("two sessions", apb_reg("FAIL_MASK"), word);
  apb_read_status("two sessions", apb_status);
  check(apb_flag("STATUS_BUSY", apb_status) && KZ_NUM_MEMS'(word) == TmctlShortMask, $sformatf(
        "two sessions: FAIL_MASK 0x%08h STATUS 0x%08h in the second session", word, apb_status));
  tmctl_finish("two sessions", setup.mem_mask, status);
  tmctl_lost |= TmctlShortMask;
  tmctl_check_end("two sessions", status, setup.mem_mask, 1'b0, TmctlShortMask);
  tmctl_check_time("two sessions", status, setup);
  tm_check_content(TmctlMask, "two sessions");
  apb_readout("two sessions");
  foreach (apb_seen_fail_count[mem]) begin
    check(apb_seen_fail_count[mem] == 0, $sformatf(
          "two sessions: FAIL_COUNT[%0d] %0d", mem, apb_seen_fail_count[mem]));
  end
  check(apb_get("STATUS_RECORD_COUNT", apb_status) == 0 && apb_seen_fail_mask == TmctlShortMask,
        $sformatf("two sessions: STATUS 0x%08h FAIL_MASK 0x%04h", apb_status, apb_seen_fail_mask));
  u_wsp.read_record(valid, record);
  check(!valid, $sformatf("two sessions: KZ_DIAG holds %s", kz_record_str(record)));
  tmctl_release("two sessions release");
endtask

// -----------------------------------------------------------------------------
// content_lost
// -----------------------------------------------------------------------------
task automatic tmctl_check_lost(input string label, input bit transparent);
  /* verilator no_inline_task */
  kz_status_t status;
  apb_word_t  word;
  tmctl_wsp_idle(KZ_TB_STATUS_AGE + 2);
  tmctl_wsp_status(status);
  check(status.content_lost == tmctl_lost && status.transparent == transparent, $sformatf(
        "%s: KZ_STATUS content_lost 0x%04h transparent %b, expected 0x%04h and %b",
        label,
        status.content_lost,
        status.transparent,
        tmctl_lost,
        transparent
        ));
  tmctl_apb_word(label, apb_reg("CONTENT_LOST"), word);
  check(word == 32'(tmctl_lost), $sformatf(
        "%s: CONTENT_LOST 0x%08h, expected 0x%04h", label, word, tmctl_lost));
  apb_read_status(label, word);
  check(apb_flag("STATUS_TRANSPARENT", word) == transparent && !apb_flag(
        "STATUS_ABORT_PENDING", word) && !apb_flag("STATUS_CONTENT_RISK", word), $sformatf(
        "%s: STATUS 0x%08h, transparent %b", label, word, transparent));
endtask

task automatic tmctl_content_lost_clear();
  /* verilator no_inline_task */
  kz_status_t status;
  kz_setup_t  setup;
  apb_word_t  word;

  tmctl_stuck(TmctlMem);
  tmctl_run("faulty", tmctl_setup(TmctlMask), 1'b0, TmctlMask, status);
  tmctl_check_lost("faulty", 1'b1);

  // Accepted runs leave it set
  tmctl_run("clean", tmctl_setup(TmctlShortMask), 1'b0, '0, status);
  tmctl_check_lost("clean", 1'b1);
  setup = march_setup(TmctlShortMask, TmctlMats, KZ_BG_SOLID, 1'b0);
  tmctl_prepare('0);
  tmctl_start("not transparent", setup, 1'b0);
  tmctl_finish("not transparent", setup.mem_mask, status);
  check(status.go && !status.transparent, $sformatf(
        "not transparent: go %b transparent %b", status.go, status.transparent));
  tmctl_check_lost("not transparent", 1'b0);

  // Clear through KZ_RUN
  tmctl_clear("WSP clear", 1'b0);
  tmctl_check_lost("WSP clear", 1'b0);
  tmctl_release("WSP release");

  // Again over APB, cleared through CTRL
  tmctl_run("APB faulty", tmctl_setup(TmctlMask), 1'b1, TmctlMask, status);
  tmctl_check_lost("APB faulty", 1'b1);
  apb_store("CONTENT_LOST write", apb_reg("CONTENT_LOST"), '0, 1'b1);
  tmctl_apb_word("CONTENT_LOST write", apb_reg("CONTENT_LOST"), word);
  check(word == 32'(TmctlMask), $sformatf("CONTENT_LOST 0x%08h after a refused write", word));
  tmctl_clear("APB clear", 1'b1);
  tmctl_check_lost("APB clear", 1'b1);
  tmctl_release("APB release");
endtask

// -----------------------------------------------------------------------------
// Transparent starts from both ports
// -----------------------------------------------------------------------------
// As meet_apb_wsp_run, with transparent runs on both sides
task automatic tmctl_race_trial(input string label, input int k, output meet_obs_t obs);
  /* verilator no_inline_task */
  apb_word_t       status;
  bit              wsp_taken;
  longint unsigned write_cycle;

  tm_fill_random(MeetWspMask | MeetApbMask);
  kz_func_state.owned_known = 1'b0;
  kz_func_state.run_mask    = MeetWspMask | MeetApbMask;
  u_wsp.select(KZ_WIR_RUN);
  u_wsp.idle(MeetQuiet);
  meet_watch();
  fork
    u_wsp.run_cmd(KZ_CMD_RUN);
    meet_ctrl_at(k, KZ_RUN_DR_W, apb_ctrl(MeetApbMask, TmctlMats, "START"), obs.slverr);
  join
  obs.k = int'(meet_setup_cycle + 1) - int'(meet_update_cycle);
  meet_check_update(label);
  write_cycle = meet_setup_cycle + 1;
  meet_wait_quiet(label, status);
  meet_read_errors(label, obs.errors);
  obs.start_taken   = apb_ce_seen[8] || apb_lock_rise[8] != 0;
  wsp_taken         = apb_ce_seen[0] || apb_lock_rise[0] != 0;
  obs.other_taken   = wsp_taken;
  obs.arrival_known = wsp_taken;
  obs.arrival       = int'(apb_lock_rise[0] - meet_apb_latency) - int'(meet_update_cycle);

  check(obs.slverr === !obs.start_taken, $sformatf(
        "%s: start %s with PSLVERR=%b", label, obs.start_taken ? "taken" : "refused", obs.slverr));
  check(obs.start_taken != wsp_taken, $sformatf(
        "%s: %s run taken (%s)", label, wsp_taken ? "both" : "no", meet_obs_str(obs)));
  if (obs.start_taken) begin
    check(apb_lock_rise[8] == write_cycle + meet_apb_latency, $sformatf(
          "%s: APB start locked after %0d cycles, alone it took %0d",
          label,
          apb_lock_rise[8] - write_cycle,
          meet_apb_latency
          ));
  end
  check(apb_flag("STATUS_DONE", status) && apb_flag("STATUS_GO", status) && apb_flag(
        "STATUS_TRANSPARENT", status), $sformatf(
        "%s: run not done with go and transparent, STATUS 0x%08h", label, status));
  tm_check_content((wsp_taken ? MeetWspMask : '0) | (obs.start_taken ? MeetApbMask : '0), label);
  apb_race_cleanup(wsp_taken, obs.start_taken);

  meet_trials++;
  meet_log.push_back(obs);
  check(obs.k == k, $sformatf("%s: write placed at k=%0d, wanted %0d", label, obs.k, k));
  $display("%t %s: %s", $realtime, label, meet_obs_str(obs));
endtask

task automatic tmctl_both_ports_start();
  /* verilator no_inline_task */
  logic      slverr;
  apb_word_t unused;
  apb_word_t status;

  meet_log.delete();
  meet_trials        = 0;
  meet_arrival       = 0;
  meet_arrival_known = 1'b0;
  apb_write_setup("setup", tmctl_setup(MeetApbMask, TmctlMats));
  u_wsp.write_setup(tmctl_setup(MeetWspMask, TmctlMats));

  // Lock latency of a lone APB start
  kz_func_state.owned_known = 1'b0;
  kz_func_state.run_mask    = MeetWspMask | MeetApbMask;
  meet_watch();
  apb_transfer(1'b1, apb_reg("CTRL"), apb_ctrl(MeetApbMask, TmctlMats, "START"), unused, slverr);
  wait_clk(MeetLanding * 2);
  check(slverr === 1'b0 && apb_lock_rise[8] > meet_setup_cycle, $sformatf(
        "lone APB start: PSLVERR=%b lock_o 0x%04h", slverr, lock));
  meet_apb_latency = apb_lock_rise[8] - meet_setup_cycle - 1;
  meet_wait_quiet("lone APB start", status);
  apb_race_cleanup(1'b0, 1'b1);

  // Arrival of a lone WSP start
  kz_func_state.owned_known = 1'b0;
  u_wsp.select(KZ_WIR_RUN);
  u_wsp.idle(MeetQuiet);
  meet_watch();
  u_wsp.run_cmd(KZ_CMD_RUN);
  wait_clk(MeetLanding * 2);
  check(lock[0] === 1'b1 && apb_lock_rise[0] > meet_update_cycle, $sformatf(
        "lone WSP start: lock_o 0x%04h", lock));
  meet_arrival       = int'(apb_lock_rise[0] - meet_apb_latency) - int'(meet_update_cycle);
  meet_arrival_known = 1'b1;
  meet_wait_quiet("lone WSP start", status);
  apb_race_cleanup(1'b1, 1'b0);
  $display("%t transparent starts: APB locks after %0d cycles, WSP arrives %0d after the update",
           $realtime, meet_apb_latency, meet_arrival);

  for (int d = -int'(MeetReach); d <= int'(MeetReach); d++) begin
    meet_obs_t obs;
    tmctl_race_trial($sformatf("transparent trial %0d", meet_trials), meet_arrival + d, obs);
  end
  meet_note_arrivals(MEET_RUN);
  meet_judge(MEET_RUN, meet_arrival);
  tmctl_settle('0);
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_tmctl_test(input string name, output bit known);
  /* verilator no_inline_task */
  known = 1'b1;
  if (name.len() < 6 || name.substr(0, 5) != "tmctl_") begin
    known = 1'b0;
    return;
  end
  tmctl_begin();
  case (name)
    "tmctl_refusals":           tmctl_refusals();
    "tmctl_abort_predict":      tmctl_abort_predict();
    "tmctl_abort_test":         tmctl_abort_test();
    "tmctl_extest_predict":     tmctl_extest_predict();
    "tmctl_extest_test":        tmctl_extest_test();
    "tmctl_rst_test":           tmctl_rst_test();
    "tmctl_risk_window":        tmctl_risk_window();
    "tmctl_faulty_no_records":  tmctl_faulty_no_records();
    "tmctl_content_lost_clear": tmctl_content_lost_clear();
    "tmctl_both_ports_start":   tmctl_both_ports_start();
    "tmctl_solution_stale": begin
      fuse_begin();
      tmctl_solution_stale();
    end
    default:                    known = 1'b0;
  endcase
endtask

task automatic dispatch_tmctl(input string name, output bit known);
  /* verilator no_inline_task */
  run_tmctl_test(name, known);
  if (!known) dispatch_mp(name, known);
endtask

// The multi-port tests are reached through this file's dispatcher
`include "mp_tests.svh"
