// =============================================================================
// cmd_tests.svh : top-level command, ownership and serial abort tests
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int unsigned            CmdPeekBits      = 48;       // busy up to owned
localparam int unsigned            CmdPollLimit     = 400;
localparam int unsigned            CmdSettle        = 16;       // WRCK cycles for a command to land
localparam int unsigned            CmdBusyWait      = 100;      // WRCK cycles into a long run
localparam int unsigned            CmdAbortBound    = 40;       // clk_i cycles after arrival
localparam int unsigned            CmdCommandSkew   = 8;        // crossing spread of two updates
localparam int unsigned            CmdReadyEdge     = 3;        // first WRCK edge taken after rst_ni
localparam int unsigned            CmdTrafficCycles = 3000;
localparam int unsigned            CmdReportLimit   = 10;
localparam int unsigned            CmdMatsAlg       = 2;
localparam logic [KZ_NUM_MEMS-1:0] CmdLongMask      = 16'h0041;  // memories 0 and 6
localparam logic [KZ_NUM_MEMS-1:0] CmdLockedMask    = 16'h0141;  // memories 0, 6 and 8
localparam logic [3:0]             CmdAllBgs        = 4'b1111;
// verilog_format: on

kz_ref_pkg::kz_ref_model cmd_model;
logic [KZ_NUM_MEMS-1:0]  cmd_owned;
logic [KZ_ERR_W-1:0]     cmd_errors;
longint unsigned         cmd_run_sent;

// -----------------------------------------------------------------------------
// Lock watchers
// -----------------------------------------------------------------------------
// Memories in cmd_hold_mask stay locked until the model's accesses have
// reached the pins. Memories in cmd_quiet_mask stay locked with quiet pins and
// zero read data.
bit [KZ_NUM_MEMS-1:0]    cmd_hold_mask;
bit [KZ_NUM_MEMS-1:0]    cmd_quiet_mask;
int unsigned             cmd_watch_errors;
int unsigned             cmd_quiet_requests;

function automatic void cmd_watch_error(input string message);
  cmd_watch_errors++;
  if (cmd_watch_errors <= CmdReportLimit) error(message);
  else errors++;
endfunction

always @(posedge clk_i) begin
  for (int mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (cmd_hold_mask[mem] && lock[mem] !== 1'b1 &&
        kz_ref_pkg::kz_op_check.seen[mem] < kz_ref_pkg::kz_op_check.required[mem]) begin
      cmd_watch_error($sformatf(
                      "mem %0d lock_o=%b after %0d of %0d run accesses",
                      mem,
                      lock[mem],
                      kz_ref_pkg::kz_op_check.seen[mem],
                      kz_ref_pkg::kz_op_check.required[mem]
                      ));
    end
    if (cmd_quiet_mask[mem]) begin
      if (sys_req[mem].ce === 1'b1) cmd_quiet_requests++;
      if (lock[mem] !== 1'b1 || mem_req[mem].ce !== 1'b0 || mem_req[mem].we !== 1'b0 ||
          sys_rdata[mem] !== '0) begin
        cmd_watch_error($sformatf(
                        "owned mem %0d lock_o=%b ce=%b we=%b sys_rdata=0x%0h",
                        mem,
                        lock[mem],
                        mem_req[mem].ce,
                        mem_req[mem].we,
                        sys_rdata[mem]
                        ));
      end
      for (int port = 1; port < KZ_PORTS_MAX; port++) begin
        if (mem_port_req[mem][port].ce !== 1'b0 || mem_port_req[mem][port].we !== 1'b0 ||
            sys_port_rdata[mem][port] !== '0) begin
          cmd_watch_error($sformatf(
                          "owned mem %0d port %0d ce=%b we=%b sys_rdata=0x%0h",
                          mem,
                          port,
                          mem_port_req[mem][port].ce,
                          mem_port_req[mem][port].we,
                          sys_port_rdata[mem][port]
                          ));
        end
      end
    end
  end
end

// -----------------------------------------------------------------------------
// Serial port requests
// -----------------------------------------------------------------------------
// One server process makes every BFM call, so that each BFM task is expanded
// once in this file and not at every call site.
typedef enum int unsigned {
  CMD_WSP_IDLE,
  CMD_WSP_SETUP,
  CMD_WSP_READ_SETUP,
  CMD_WSP_COMMAND,
  CMD_WSP_SHIFT_CODE,
  CMD_WSP_STATUS,
  CMD_WSP_PEEK,
  CMD_WSP_UCODE,
  CMD_WSP_WIR,
  CMD_WSP_STAGE_WIR,
  CMD_WSP_QUICK_WIR,
  CMD_WSP_UPDATE_AT
} cmd_wsp_e;

cmd_wsp_e                   cmd_request;
int unsigned                cmd_request_count;
kz_setup_t                  cmd_request_setup;
logic [KZ_RUN_DR_W-1:0]     cmd_request_code;
kz_wir_e                    cmd_request_wir;
logic [KZ_UCODE_ADDR_W-1:0] cmd_request_addr;
logic [KZ_UCODE_W-1:0]      cmd_request_insn;
longint unsigned            cmd_request_rise;
kz_status_t                 cmd_reply_status;
kz_setup_t                  cmd_reply_setup;
longint unsigned            cmd_reply_rise;
longint unsigned            cmd_reply_previous;
longint unsigned            cmd_requests_sent;
longint unsigned            cmd_requests_done;

initial begin
  kz_scan_t data_out;
  cmd_requests_sent = 0;
  cmd_requests_done = 0;
  forever begin
    wait (cmd_requests_sent != cmd_requests_done);
    case (cmd_request)
      CMD_WSP_IDLE:       u_wsp.idle(cmd_request_count);
      CMD_WSP_SETUP:      u_wsp.write_setup(cmd_request_setup);
      CMD_WSP_READ_SETUP: u_wsp.read_setup(cmd_reply_setup);
      CMD_WSP_COMMAND: begin
        u_wsp.select(KZ_WIR_RUN);
        u_wsp.scan(1'b0, KZ_RUN_DR_W, kz_scan_t'(cmd_request_code), data_out);
      end
      CMD_WSP_SHIFT_CODE: begin
        u_wsp.select(KZ_WIR_RUN);
        u_wsp.scan(1'b0, KZ_RUN_DR_W, kz_scan_t'(cmd_request_code), data_out, 1'b1, 1'b0);
      end
      CMD_WSP_STATUS:     u_wsp.read_status(cmd_reply_status);
      CMD_WSP_PEEK:       u_wsp.peek_status(cmd_request_count, cmd_reply_status);
      CMD_WSP_UCODE:      mp_ucode_write(cmd_request_addr, cmd_request_insn);
      CMD_WSP_WIR:        u_wsp.wir1(cmd_request_wir);

      // WIR shift stage loaded, update held back
      CMD_WSP_STAGE_WIR: begin
        u_wsp.scan(1'b1, KZ_WIR_W, kz_scan_t'(cmd_request_wir), data_out, 1'b1, 1'b0);
      end

      // Update of a staged WIR at the next rising edge. A WIR update that
      // makes WS_EXTEST or WS_INTEST_RING current sends no command, so the
      // BFM's command gap is lifted for it.
      CMD_WSP_QUICK_WIR: begin
        cmd_reply_previous     = u_wsp.last_update_rise;
        u_wsp.last_update_rise = 0;
        u_wsp.scan(1'b1, 0, '0, data_out, 1'b0, 1'b1);
        u_wsp.current_wir[0] = cmd_request_wir;
        cmd_reply_rise       = u_wsp.last_update_rise;
      end

      // Update of the shifted KZ_RUN code at a given rising edge
      default: begin
        u_wsp.sync();
        while (u_wsp.next_rise() < cmd_request_rise) u_wsp.fall();
        u_wsp.scan(1'b0, 0, '0, data_out, 1'b0, 1'b1);
        cmd_reply_rise = u_wsp.last_update_rise;
      end
    endcase
    cmd_requests_done++;
  end
end

task automatic cmd_send(input cmd_wsp_e request);
  /* verilator no_inline_task */
  cmd_request = request;
  cmd_requests_sent++;
  wait (cmd_requests_done == cmd_requests_sent);
endtask

task automatic cmd_idle(input int unsigned cycles);
  /* verilator no_inline_task */
  cmd_request_count = cycles;
  cmd_send(CMD_WSP_IDLE);
endtask

task automatic cmd_write_setup(input kz_setup_t setup);
  /* verilator no_inline_task */
  cmd_request_setup = setup;
  cmd_send(CMD_WSP_SETUP);
endtask

task automatic cmd_read_setup(output kz_setup_t setup);
  /* verilator no_inline_task */
  cmd_send(CMD_WSP_READ_SETUP);
  setup = cmd_reply_setup;
endtask

task automatic cmd_command(input logic [KZ_RUN_DR_W-1:0] code);
  /* verilator no_inline_task */
  cmd_request_code = code;
  cmd_send(CMD_WSP_COMMAND);
endtask

task automatic cmd_read_status(output kz_status_t status);
  /* verilator no_inline_task */
  cmd_send(CMD_WSP_STATUS);
  status = cmd_reply_status;
endtask

task automatic cmd_peek_status(output kz_status_t status);
  /* verilator no_inline_task */
  cmd_request_count = CmdPeekBits;
  cmd_send(CMD_WSP_PEEK);
  status = cmd_reply_status;
endtask

task automatic cmd_ucode_write(input int unsigned addr, input logic [KZ_UCODE_W-1:0] insn);
  /* verilator no_inline_task */
  cmd_request_addr = KZ_UCODE_ADDR_W'(addr);
  cmd_request_insn = insn;
  cmd_send(CMD_WSP_UCODE);
endtask

task automatic cmd_wir(input kz_wir_e code);
  /* verilator no_inline_task */
  cmd_request_wir = code;
  cmd_send(CMD_WSP_WIR);
endtask

// -----------------------------------------------------------------------------
// Setup and status helpers
// -----------------------------------------------------------------------------
function automatic kz_setup_t cmd_setup(input logic [KZ_NUM_MEMS-1:0] mask,
                                        input int unsigned alg = CmdMatsAlg,
                                        input logic [3:0] bg_set = 4'b0001);
  kz_setup_t setup;
  setup           = '0;
  setup.mem_mask  = mask;
  setup.alg       = KZ_ALG_W'(alg);
  setup.bg_set    = bg_set;
  setup.order     = KZ_ORDER_FAST_COLUMN;
  setup.record_en = 1'b1;
  setup.stop_mode = KZ_STOP_NONE;
  return setup;
endfunction

function automatic logic [KZ_ERR_W-1:0] cmd_bit(input kz_err_e index);
  return KZ_ERR_W'(1) << index;
endfunction

// Fields that only a run, a release or an error may change
function automatic kz_status_t cmd_status_core(input kz_status_t status);
  status.errors      = '0;
  status.snapshot    = '0;
  status.wbr_on_wrck = '0;
  return status;
endfunction

function automatic void cmd_check_end(input string label, input kz_status_t status,
                                      input bit aborted);
  check(!status.busy && status.done, $sformatf("%s: run not ended: %s", label, kz_status_str(status)
        ));
  check(status.aborted == aborted && status.go == !aborted && !status.stopped, $sformatf(
        "%s: aborted %b go %b stopped %b, expected aborted %b",
        label,
        status.aborted,
        status.go,
        status.stopped,
        aborted
        ));
  check(status.fail_mask == '0 && status.record_count == 0 && !status.records_waiting, $sformatf(
        "%s: fails on a fault-free cluster: %s", label, kz_status_str(status)));
  check(status.owned == cmd_owned, $sformatf(
        "%s: owned 0x%04h, expected 0x%04h", label, status.owned, cmd_owned));
  check(status.errors == cmd_errors, $sformatf(
        "%s: errors 0x%04h, expected 0x%04h", label, status.errors, cmd_errors));
  check(int'(status.session_count) == cmd_model.sessions.size(), $sformatf(
        "%s: session_count %0d, planned %0d", label, status.session_count, cmd_model.sessions.size()
        ));
  if (!aborted) begin
    check(
        longint'(status.run_cycles) >= longint'(cmd_model.issue_cycles) &&
          longint'(status.run_cycles) <= longint'(cmd_model.run_limit()),
        $sformatf(
        "%s: run_cycles %0d outside %0d..%0d",
        label,
        status.run_cycles,
        cmd_model.issue_cycles,
        cmd_model.run_limit()
        ));
  end
endfunction

function automatic void cmd_check_lock(input string label, input logic [KZ_NUM_MEMS-1:0] locked);
  check(lock === locked, $sformatf("%s: lock_o 0x%04h, expected 0x%04h", label, lock, locked));
endfunction

// Tells the transparency monitor what is owned once it is settled
function automatic void cmd_settled(input logic [KZ_NUM_MEMS-1:0] owned);
  cmd_owned                             = owned;
  kz_ref_pkg::kz_func_state.run_mask    = '0;
  kz_ref_pkg::kz_func_state.owned       = owned;
  kz_ref_pkg::kz_func_state.owned_known = 1'b1;
endfunction

function automatic void cmd_unsettled();
  kz_ref_pkg::kz_func_state.owned_known = 1'b0;
endfunction

task automatic cmd_begin();
  /* verilator no_inline_task */
  if (!kz_ref_pkg::kz_op_check.present) end_test("kz_op_monitor is not instantiated");
  if (!kz_ref_pkg::kz_func_state.present) end_test("kz_func_monitor is not instantiated");
  cmd_model          = new(MEM_CFG);
  cmd_errors         = '0;
  cmd_hold_mask      = '0;
  cmd_quiet_mask     = '0;
  cmd_watch_errors   = 0;
  cmd_quiet_requests = 0;
  cmd_settled('0);
endtask

// -----------------------------------------------------------------------------
// Runs
// -----------------------------------------------------------------------------
// An aborted run may stop anywhere, so its accesses are only a prefix
task automatic cmd_start(input kz_setup_t setup, input bit prefix_only = 1'b0);
  /* verilator no_inline_task */
  cmd_model.run(setup);
  kz_ref_pkg::kz_op_check.arm(cmd_model, prefix_only);
  cmd_unsettled();
  kz_ref_pkg::kz_func_state.run_mask = setup.mem_mask;
  cmd_write_setup(setup);
  cmd_command(KZ_CMD_RUN);
  cmd_run_sent = clk_cycles;
endtask

task automatic cmd_expect_busy(input string label);
  /* verilator no_inline_task */
  kz_status_t status;
  cmd_peek_status(status);
  check(status.busy, $sformatf("%s: the run ended too early (%s)", label, kz_status_str(status)));
endtask

// Polls until the run has ended and then reads a snapshot younger than the end
task automatic cmd_wait_done(input string label, output kz_status_t status);
  /* verilator no_inline_task */
  int unsigned polls;
  string       messages[$];
  cmd_idle(KZ_TB_STATUS_AGE + 2);
  polls = 0;
  do begin
    cmd_peek_status(status);
    polls++;
  end while ((status.busy || !status.done) && polls < CmdPollLimit);
  check(!status.busy && status.done, $sformatf("%s: run still busy after %0d polls", label, polls));
  cmd_idle(KZ_TB_STATUS_AGE);
  cmd_read_status(status);
  kz_ref_pkg::kz_op_check.disarm(messages);
  foreach (messages[i]) error($sformatf("%s: %s", label, messages[i]));
  check(cmd_model.unknown_reads == 0, $sformatf("%s: model read unknown contents", label));
endtask

// A full run that ends by itself and leaves its memories owned
task automatic cmd_run(input string label, input kz_setup_t setup, output kz_status_t status);
  /* verilator no_inline_task */
  cmd_start(setup);
  cmd_wait_done(label, status);
  cmd_settled(cmd_owned | setup.mem_mask);
  cmd_check_end(label, status, 1'b0);
  cmd_check_lock(label, cmd_owned);
  $display("%t %s: run_cycles=%0d owned=0x%04h", $realtime, label, status.run_cycles, status.owned);
endtask

task automatic cmd_release(input string label);
  /* verilator no_inline_task */
  kz_status_t status;
  cmd_unsettled();
  cmd_command(KZ_CMD_RELEASE);
  cmd_idle(CmdSettle);
  cmd_settled('0);
  cmd_check_lock(label, '0);
  cmd_read_status(status);
  check(status.owned == '0, $sformatf("%s: owned 0x%04h after release", label, status.owned));
endtask

// A command that must leave everything but the error bits alone
task automatic cmd_no_effect(input string label, input logic [KZ_RUN_DR_W-1:0] code,
                             input logic [KZ_ERR_W-1:0] raised);
  /* verilator no_inline_task */
  kz_status_t earlier;
  kz_status_t after;
  string      messages[$];
  cmd_read_status(earlier);
  kz_ref_pkg::kz_op_check.arm_quiet('1);
  cmd_command(code);
  cmd_idle(CmdSettle);
  cmd_read_status(after);
  kz_ref_pkg::kz_op_check.disarm(messages);
  foreach (messages[i]) error($sformatf("%s: %s", label, messages[i]));
  cmd_errors |= raised;
  check(after.errors == cmd_errors, $sformatf(
        "%s: errors 0x%04h, expected 0x%04h", label, after.errors, cmd_errors));
  check(cmd_status_core(after) == cmd_status_core(earlier), $sformatf(
        "%s: status changed from %s to %s", label, kz_status_str(earlier), kz_status_str(after)));
  cmd_check_lock(label, cmd_owned);
endtask

// Writes and reads back one random word of each memory of the mask
task automatic cmd_functional(input string label, input logic [KZ_NUM_MEMS-1:0] mask);
  /* verilator no_inline_task */
  logic [KZ_DATA_W-1:0] data;
  logic [KZ_DATA_W-1:0] seen;
  int unsigned          addr;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!mask[mem]) continue;
    addr = $urandom_range((1 << MEM_CFG[mem].depth_log2) - 1);
    data = KZ_DATA_W'({$urandom(), $urandom(), $urandom()});
    data &= (KZ_DATA_W'(1) << MEM_CFG[mem].width) - KZ_DATA_W'(1);
    u_sys.sys_write(mem, addr, data);
    mp_sys_readback(mem, addr, seen);
    check(seen === data, $sformatf(
          "%s: mem %0d word 0x%0h read 0x%0h after writing 0x%0h", label, mem, addr, seen, data));
  end
endtask

// -----------------------------------------------------------------------------
// Serial abort
// -----------------------------------------------------------------------------
task automatic cmd_serial_abort_one(input kz_wir_e mode);
  /* verilator no_inline_task */
  string           label;
  kz_setup_t       setup;
  kz_setup_t       race_setup;
  kz_status_t      status;
  kz_status_t      earlier;
  longint unsigned abort_sent;
  longint unsigned limit;
  int unsigned     issued[KZ_NUM_MEMS];

  label = (mode == KZ_WIR_EXTEST) ? "WS_EXTEST" : "WS_INTEST_RING";
  cmd_command(KZ_CMD_CLEAR);
  cmd_errors = '0;

  // Abort a long run
  setup = cmd_setup(CmdLongMask, CmdMatsAlg, CmdAllBgs);
  cmd_start(setup, 1'b1);
  cmd_idle(CmdBusyWait);
  cmd_expect_busy(label);
  kz_ref_pkg::kz_func_state.serial = 1'b1;
  cmd_wir(mode);
  abort_sent = clk_cycles;
  cmd_idle(2 * CmdSettle);
  cmd_check_lock({label, " current"}, '1);
  foreach (issued[mem]) issued[mem] = kz_ref_pkg::kz_op_check.seen[mem];

  cmd_wait_done({label, " abort"}, status);
  kz_ref_pkg::kz_func_state.serial = 1'b0;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!setup.mem_mask[mem]) continue;
    check(
        issued[mem] == kz_ref_pkg::kz_op_check.seen[mem] &&
          issued[mem] < cmd_model.accesses[mem].size(),
        $sformatf(
        "%s abort: mem %0d had %0d accesses %0d WRCK cycles after the update, %0d at the end",
        label,
        mem,
        issued[mem],
        2 * CmdSettle,
        kz_ref_pkg::kz_op_check.seen[mem]
        ));
  end
  cmd_settled(cmd_owned | setup.mem_mask);
  cmd_errors[KZ_ERR_SERIAL_ABORT] = 1'b1;
  cmd_check_end({label, " abort"}, status, 1'b1);
  limit = abort_sent - cmd_run_sent + longint'(CmdAbortBound) + longint'(CmdCommandSkew);
  check(longint'(status.run_cycles) <= longint'(limit), $sformatf(
        "%s abort: run_cycles %0d above %0d", label, status.run_cycles, limit));
  cmd_check_lock({label, " abort"}, cmd_owned);

  // RUN whose update is followed at the next WRCK edge by the mode's update.
  // The WIR code waits in the WIR shift stage while the RUN code is shifted.
  earlier     = status;
  race_setup = cmd_setup(16'h0100);
  cmd_model.run(race_setup);
  kz_ref_pkg::kz_op_check.arm(cmd_model, 1'b1);
  cmd_unsettled();
  kz_ref_pkg::kz_func_state.run_mask = race_setup.mem_mask;
  cmd_write_setup(race_setup);
  cmd_wir(KZ_WIR_RUN);
  cmd_request_wir = mode;
  cmd_send(CMD_WSP_STAGE_WIR);
  cmd_command(KZ_CMD_RUN);
  kz_ref_pkg::kz_func_state.serial = 1'b1;
  cmd_send(CMD_WSP_QUICK_WIR);
  check(cmd_reply_rise == cmd_reply_previous + 1, $sformatf(
        "%s race: WIR update %0d WRCK edges after the RUN update",
        label,
        cmd_reply_rise - cmd_reply_previous
        ));
  cmd_idle(CmdSettle);
  cmd_read_status(status);
  kz_ref_pkg::kz_func_state.serial = 1'b0;
  begin
    string messages[$];
    kz_ref_pkg::kz_op_check.disarm(messages);
    foreach (messages[i]) error($sformatf("%s race: %s", label, messages[i]));
  end

  // Either outcome is accepted, because the RUN and the WIR update cross
  // separately. A refused RUN changes only its error bit, and an accepted one
  // must be aborted by the mode.
  if (status.errors[KZ_ERR_START_NOT_READY]) begin
    $display("%t %s race: RUN refused", $realtime, label);
    cmd_errors[KZ_ERR_START_NOT_READY] = 1'b1;
    cmd_settled(cmd_owned);
    check(status.errors == cmd_errors, $sformatf(
          "%s race: errors 0x%04h, expected 0x%04h", label, status.errors, cmd_errors));
    check(cmd_status_core(status) == cmd_status_core(earlier), $sformatf(
          "%s race: refused RUN changed the status from %s to %s",
          label,
          kz_status_str(
              earlier
          ),
          kz_status_str(
              status
          )
          ));
  end else begin
    $display("%t %s race: RUN accepted and aborted", $realtime, label);
    cmd_settled(cmd_owned | race_setup.mem_mask);
    check(
        !status.busy && status.done && status.aborted && status.owned == cmd_owned &&
          status.errors == cmd_errors,
        $sformatf("%s race: neither refused nor aborted: %s", label, kz_status_str(status)));
  end
  cmd_check_lock({label, " race"}, cmd_owned);

  // WS_BYPASS releases every owned memory
  cmd_unsettled();
  cmd_wir(KZ_WIR_BYPASS);
  cmd_idle(CmdSettle);
  cmd_settled('0);
  cmd_check_lock({label, " bypass"}, '0);
  cmd_read_status(status);
  check(status.owned == '0 && !status.busy, $sformatf("%s bypass: %s", label, kz_status_str(status)
        ));
  cmd_functional({label, " bypass"}, CmdLongMask | race_setup.mem_mask);
endtask

task automatic cmd_serial_abort();
  /* verilator no_inline_task */
  cmd_serial_abort_one(KZ_WIR_EXTEST);
  cmd_serial_abort_one(KZ_WIR_INTEST_RING);
endtask

// -----------------------------------------------------------------------------
// Deferred release
// -----------------------------------------------------------------------------
task automatic cmd_release_deferred_one(input bit bypass);
  /* verilator no_inline_task */
  string      label;
  kz_setup_t  setup;
  kz_status_t status;

  label = bypass ? "WS_BYPASS" : "release";
  setup = cmd_setup(CmdLongMask, CmdMatsAlg, CmdAllBgs);
  cmd_start(setup);
  cmd_idle(CmdBusyWait);
  cmd_expect_busy(label);
  cmd_hold_mask = setup.mem_mask;

  if (bypass) cmd_wir(KZ_WIR_BYPASS);
  else cmd_command(KZ_CMD_RELEASE);
  cmd_idle(CmdSettle);
  cmd_peek_status(status);
  check(status.busy && status.owned == setup.mem_mask, $sformatf(
        "%s during the run: %s", label, kz_status_str(status)));
  cmd_check_lock({label, " during the run"}, setup.mem_mask);

  // The release lands when the run ends, with no further command
  cmd_wait_done(label, status);
  cmd_hold_mask = '0;
  cmd_idle(CmdSettle);
  cmd_settled('0);
  cmd_check_end(label, status, 1'b0);
  cmd_check_lock({label, " after the run"}, '0);
  cmd_read_status(status);
  check(status.owned == '0 && status.go && status.errors == '0, $sformatf(
        "%s after the run: %s", label, kz_status_str(status)));
  cmd_functional({label, " after the run"}, setup.mem_mask);
endtask

task automatic cmd_release_deferred();
  /* verilator no_inline_task */
  cmd_release_deferred_one(1'b0);
  cmd_release_deferred_one(1'b1);
endtask

// -----------------------------------------------------------------------------
// Ownership across runs
// -----------------------------------------------------------------------------
task automatic cmd_owned_accumulate();
  /* verilator no_inline_task */
  kz_status_t status;
  cmd_run("first mask", cmd_setup(16'h0001), status);
  cmd_run("second mask", cmd_setup(16'h0140), status);
  check(status.owned == 16'h0141, $sformatf("second mask: owned 0x%04h", status.owned));
  cmd_run("overlapping mask", cmd_setup(16'h0021), status);
  check(status.owned == 16'h0161, $sformatf("overlapping mask: owned 0x%04h", status.owned));
  cmd_release("release all");
  cmd_functional("release all", 16'h0161);
endtask

// -----------------------------------------------------------------------------
// Refused and empty commands
// -----------------------------------------------------------------------------
task automatic cmd_soft_repair_refused();
  /* verilator no_inline_task */
  kz_status_t status;
  cmd_no_effect("soft repair idle", KZ_CMD_SOFT_REPAIR, cmd_bit(KZ_ERR_REPAIR_REFUSED));
  cmd_run("own", cmd_setup(16'h0001), status);
  cmd_no_effect("soft repair owned", KZ_CMD_SOFT_REPAIR, cmd_bit(KZ_ERR_REPAIR_REFUSED));

  // During a run the refusal leaves the march alone
  cmd_command(KZ_CMD_CLEAR);
  cmd_errors = '0;
  cmd_start(cmd_setup(CmdLongMask, CmdMatsAlg, CmdAllBgs));
  cmd_idle(CmdBusyWait);
  cmd_expect_busy("soft repair busy");
  cmd_command(KZ_CMD_SOFT_REPAIR);
  cmd_wait_done("soft repair busy", status);
  cmd_settled(cmd_owned | CmdLongMask);
  cmd_errors[KZ_ERR_REPAIR_REFUSED] = 1'b1;
  cmd_check_end("soft repair busy", status, 1'b0);
  cmd_check_lock("soft repair busy", cmd_owned);
endtask

task automatic cmd_reserved_code();
  /* verilator no_inline_task */
  kz_status_t status;
  cmd_no_effect("code 6 idle", 3'd6, '0);
  cmd_run("own", cmd_setup(16'h0041), status);
  cmd_no_effect("code 6 owned", 3'd6, '0);
  cmd_no_effect("code 0 owned", KZ_CMD_NONE, '0);

  // Code 6 during a run
  cmd_start(cmd_setup(CmdLongMask, CmdMatsAlg, CmdAllBgs));
  cmd_idle(CmdBusyWait);
  cmd_expect_busy("code 6 busy");
  cmd_command(3'd6);
  cmd_wait_done("code 6 busy", status);
  cmd_settled(cmd_owned);
  cmd_check_end("code 6 busy", status, 1'b0);
  cmd_check_lock("code 6 busy", cmd_owned);
endtask

task automatic cmd_clear_errors();
  /* verilator no_inline_task */
  kz_status_t earlier;
  kz_status_t status;
  kz_setup_t  setup;

  // Sticky bits collect
  cmd_no_effect("code 0 idle", KZ_CMD_NONE, '0);
  cmd_write_setup(cmd_setup('0));
  cmd_no_effect("empty mask", KZ_CMD_RUN, cmd_bit(KZ_ERR_START_MASK));
  cmd_write_setup(cmd_setup(16'h0001, 9));
  cmd_no_effect("alg 9", KZ_CMD_RUN, cmd_bit(KZ_ERR_START_ALG));
  cmd_no_effect("soft repair", KZ_CMD_SOFT_REPAIR, cmd_bit(KZ_ERR_REPAIR_REFUSED));

  // Refusals during a run add their bits
  setup = cmd_setup(CmdLongMask, CmdMatsAlg, CmdAllBgs);
  cmd_start(setup);
  cmd_idle(CmdBusyWait);
  cmd_expect_busy("busy refusals");
  cmd_command(KZ_CMD_RUN);
  cmd_ucode_write(KZ_UCODE_DEPTH - 1, '0);
  cmd_wait_done("busy refusals", status);
  cmd_settled(cmd_owned | setup.mem_mask);
  cmd_errors |= cmd_bit(KZ_ERR_START_BUSY) | cmd_bit(KZ_ERR_UCODE_BUSY);
  cmd_check_end("busy refusals", status, 1'b0);

  // Clear leaves every other field alone
  earlier = status;
  cmd_command(KZ_CMD_CLEAR);
  cmd_idle(CmdSettle);
  cmd_read_status(status);
  cmd_errors = '0;
  check(status.errors == '0, $sformatf("clear: errors 0x%04h", status.errors));
  check(cmd_status_core(status) == cmd_status_core(earlier), $sformatf(
        "clear: status changed from %s to %s", kz_status_str(earlier), kz_status_str(status)));
  cmd_check_lock("clear", cmd_owned);

  // A later error shows alone
  cmd_write_setup(cmd_setup('0));
  cmd_no_effect("after clear", KZ_CMD_RUN, cmd_bit(KZ_ERR_START_MASK));

  // Clear during a run
  cmd_start(setup);
  cmd_idle(CmdBusyWait);
  cmd_expect_busy("clear busy");
  cmd_command(KZ_CMD_CLEAR);
  cmd_wait_done("clear busy", status);
  cmd_settled(cmd_owned);
  cmd_errors = '0;
  cmd_check_end("clear busy", status, 1'b0);
endtask

// -----------------------------------------------------------------------------
// Microcode write while busy
// -----------------------------------------------------------------------------
task automatic cmd_ucode_busy();
  /* verilator no_inline_task */
  logic [KZ_UCODE_W-1:0] words[$];
  kz_status_t            status;

  words = '{
      kz_ref_pkg::kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W1),
      kz_ref_pkg::kz_ref_elem(KZ_DIR_UP, KZ_UOP_R1, KZ_UOP_W0),
      kz_ref_pkg::kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R0, KZ_UOP_W1),
      kz_ref_pkg::kz_ref_elem(KZ_DIR_ANY, KZ_UOP_R1),
      kz_ref_pkg::kz_ref_end()
  };
  foreach (words[i]) begin
    cmd_ucode_write(i, words[i]);
    cmd_model.load_ucode(i, words[i]);
  end

  // Entries 0 and 4 written during a built-in run, model left unchanged
  cmd_start(cmd_setup(CmdLongMask, CmdMatsAlg, CmdAllBgs));
  cmd_idle(CmdBusyWait);
  cmd_expect_busy("ucode busy");
  cmd_ucode_write(0, kz_ref_pkg::kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0));
  cmd_ucode_write(4, kz_ref_pkg::kz_ref_elem(KZ_DIR_UP, KZ_UOP_W0));
  cmd_wait_done("ucode busy", status);
  cmd_settled(cmd_owned | CmdLongMask);
  cmd_errors[KZ_ERR_UCODE_BUSY] = 1'b1;
  cmd_check_end("ucode busy", status, 1'b0);

  cmd_command(KZ_CMD_CLEAR);
  cmd_errors = '0;
  cmd_run("original program", cmd_setup(16'h0001, 0), status);
  check(cmd_model.issue_cycles == 6 * 64 * mp_spec_passes(0), $sformatf(
        "original program: model issued %0d cycles", cmd_model.issue_cycles));
endtask

// -----------------------------------------------------------------------------
// rst_ni alone with memories owned
// -----------------------------------------------------------------------------
// Releases rst_ni on a falling clk_i edge just after a rising WRCK edge and
// returns the index of that WRCK edge.
task automatic cmd_reset_aligned(output longint unsigned last_rise);
  /* verilator no_inline_task */
  drive_rst_n(1'b0);
  repeat (ResetCycles) @(negedge clk_i);
  @(posedge wrck_i);
  #1;
  @(negedge clk_i);
  drive_rst_n(1'b1);
  last_rise = u_wsp.rise_count;
endtask

localparam int unsigned CmdLoadPeekBits = 276;  // busy up to fuse

// Status captured while the repair load keeps every memory locked
function automatic void cmd_check_loading(input string label, input kz_status_t status);
  check(
      !status.busy && !status.done && !status.go && !status.stopped && !status.aborted &&
        !status.ready && !status.fuse.ready && status.owned == '0 && status.fail_mask == '0 &&
        status.record_count == 0 && status.errors == cmd_errors,
      $sformatf(
      "%s: %s fuse.ready=%b, expected errors 0x%04h",
      label,
      kz_status_str(
          status
      ),
      status.fuse.ready,
      cmd_errors
      ));
endfunction

task automatic cmd_start_after_rst();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_setup_t       kept;
  kz_status_t      status;
  longint unsigned last_rise;
  longint unsigned released;
  longint unsigned ready_edge;
  string           messages[$];

  cmd_run("own", cmd_setup(16'h0041), status);

  // rst_ni alone clears ownership and the run state
  cmd_unsettled();
  kz_ref_pkg::kz_func_state.owned = '0;
  reset_core();
  released = clk_cycles;
  cmd_model.reset();
  cmd_settled('0);
  cmd_errors = '0;
  fork
    wait_repair_load("after rst_ni", released, ready_edge);
    begin
      cmd_request_count = CmdLoadPeekBits;
      cmd_send(CMD_WSP_PEEK);
      cmd_check_loading("after rst_ni, loading", cmd_reply_status);
    end
  join
  cmd_check_lock("after rst_ni", '0);
  cmd_idle(KZ_TB_STATUS_AGE + 2);
  cmd_read_status(status);
  check(!status.busy && !status.done && !status.go && !status.stopped && !status.aborted, $sformatf(
        "after rst_ni: %s", kz_status_str(status)));
  check(
      status.session_count == KZ_SESSION_W'(1) && status.errors == '0 &&
        status.owned == '0 && status.fail_mask == '0 && status.record_count == 0 &&
        status.ready && status.fuse.ready,
      $sformatf("after rst_ni: %s session_count=%0d", kz_status_str(status), status.session_count));
  cmd_functional("after rst_ni", 16'h0041);

  // RUN code shifted before a second rst_ni and updated at the third WRCK
  // edge, which falls inside the repair load
  setup = cmd_setup(16'h0001);
  cmd_write_setup(setup);
  cmd_request_code = KZ_CMD_RUN;
  cmd_send(CMD_WSP_SHIFT_CODE);
  cmd_reset_aligned(last_rise);
  released = clk_cycles;
  cmd_model.reset();
  cmd_settled('0);
  kz_ref_pkg::kz_op_check.arm_quiet('1);
  fork
    wait_repair_load("RUN at the third edge", released, ready_edge);
    begin
      cmd_request_rise = last_rise + longint'(CmdReadyEdge);
      cmd_send(CMD_WSP_UPDATE_AT);
      check(cmd_reply_rise == cmd_request_rise, $sformatf(
            "RUN update at WRCK edge %0d after rst_ni, wanted %0d",
            cmd_reply_rise - last_rise,
            CmdReadyEdge
            ));
      cmd_errors = cmd_bit(KZ_ERR_START_NOT_READY) | cmd_bit(KZ_ERR_START_BUSY);
      cmd_request_count = CmdLoadPeekBits;
      cmd_send(CMD_WSP_PEEK);
      cmd_check_loading("RUN at the third edge", cmd_reply_status);
    end
  join
  kz_ref_pkg::kz_op_check.disarm(messages);
  foreach (messages[i]) error($sformatf("RUN at the third edge: %s", messages[i]));
  cmd_check_lock("RUN at the third edge", '0);

  // First RUN after the load, with the setup kept through rst_ni
  cmd_model.run(setup);
  kz_ref_pkg::kz_op_check.arm(cmd_model);
  cmd_unsettled();
  kz_ref_pkg::kz_func_state.run_mask = setup.mem_mask;
  cmd_command(KZ_CMD_RUN);
  cmd_wait_done("first RUN after the load", status);
  cmd_settled(setup.mem_mask);
  cmd_check_end("first RUN after the load", status, 1'b0);
  cmd_check_lock("first RUN after the load", setup.mem_mask);

  // The setup update stage kept its contents through rst_ni
  cmd_read_setup(kept);
  check(kept == setup, $sformatf("setup 0x%0h after rst_ni, written 0x%0h", kept, setup));
  cmd_release("release");
endtask

// -----------------------------------------------------------------------------
// Locked memories under system traffic
// -----------------------------------------------------------------------------
task automatic cmd_locked_no_access();
  /* verilator no_inline_task */
  kz_status_t                  status;
  kz_setup_t                   setup;
  logic       [KZ_TDATA_W-1:0] image[KZ_NUM_MEMS][$];
  string                       messages[$];
  int unsigned                 writes_before[KZ_NUM_MEMS];
  int unsigned                 reads_before[KZ_NUM_MEMS];

  setup = cmd_setup(CmdLockedMask);
  cmd_run("own", setup, status);

  // Contents and access counts before the traffic
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    writes_before[mem] = mem_writes[mem];
    reads_before[mem]  = mem_reads[mem];
    if (!CmdLockedMask[mem]) continue;
    for (int unsigned i = 0; i < (1 << MEM_CFG[mem].depth_log2); i++) begin
      image[mem].push_back(mem_peek(mem, i));
    end
  end

  // Random requests on every memory, with serial traffic beside them
  expect_no_access = CmdLockedMask;
  cmd_quiet_mask   = CmdLockedMask;
  kz_ref_pkg::kz_op_check.arm_quiet(CmdLockedMask);
  u_sys.start_random('1);
  cmd_read_status(status);
  cmd_write_setup(cmd_setup(16'h0002));
  cmd_read_status(status);
  wait_clk(CmdTrafficCycles);
  u_sys.stop_random();
  cmd_quiet_mask   = '0;
  expect_no_access = '0;
  kz_ref_pkg::kz_op_check.disarm(messages);
  foreach (messages[i]) error(messages[i]);

  check(cmd_quiet_requests > CmdTrafficCycles, $sformatf(
        "only %0d system requests reached the owned memories", cmd_quiet_requests));
  check(status.owned == CmdLockedMask && !status.busy, $sformatf(
        "during traffic: %s", kz_status_str(status)));
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (CmdLockedMask[mem]) begin
      check(mem_writes[mem] == writes_before[mem] && mem_reads[mem] == reads_before[mem], $sformatf(
            "owned mem %0d saw %0d writes and %0d reads",
            mem,
            mem_writes[mem] - writes_before[mem],
            mem_reads[mem] - reads_before[mem]
            ));
      foreach (image[mem][i]) begin
        if (mem_peek(mem, i) !== image[mem][i]) begin
          error($sformatf(
                "owned mem %0d word 0x%0h changed from 0x%0h to 0x%0h",
                mem,
                i,
                image[mem][i],
                mem_peek(
                    mem, i
                )
                ));
          break;
        end
      end
    end else begin
      check(mem_writes[mem] > writes_before[mem] && mem_reads[mem] > reads_before[mem], $sformatf(
            "free mem %0d saw no system traffic", mem));
      check(u_sys.random_reads[mem] > 0, $sformatf("no read of free mem %0d was checked", mem));
    end
  end

  // Released, the owned memories carry traffic again
  cmd_release("release");
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) u_sys.forget(mem);
  u_sys.start_random(CmdLockedMask);
  wait_clk(CmdTrafficCycles);
  u_sys.stop_random();
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (CmdLockedMask[mem]) begin
      check(mem_writes[mem] > writes_before[mem], $sformatf(
            "released mem %0d saw no system write", mem));
    end
  end
endtask

// -----------------------------------------------------------------------------
// Abort while the sessions are planned
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam logic [KZ_NUM_MEMS-1:0] CmdPlanMask        = 16'h0141;  // 0, 6 and 8, weight 1 each
localparam int unsigned            CmdPlanBudget      = 1;         // one memory per session
localparam int unsigned            CmdPlanSessions    = 5;         // pass 0 of three, pass 1 of two
localparam int unsigned            CmdPlanOffsets     = 20;        // clk_i cycles swept
localparam int unsigned            CmdPlanRounds      = 2;
localparam int unsigned            CmdPlanLead        = 4;         // WRCK edges before the update
localparam int unsigned            CmdPlanReleaseWait = 8;         // clk_i cycles
// verilog_format: on

typedef enum int unsigned {
  CMD_PLAN_IGNORED,
  CMD_PLAN_EMPTY,
  CMD_PLAN_PREFIX
} cmd_plan_e;

int unsigned cmd_plan_outcomes[3];

function automatic kz_setup_t cmd_plan_setup(input bit record_en);
  kz_setup_t setup;
  setup           = cmd_setup(CmdPlanMask);
  setup.record_en = record_en;
  setup.budget    = KZ_BUDGET_W'(CmdPlanBudget);
  return setup;
endfunction

function automatic logic [31:0] cmd_ctrl(input logic [KZ_NUM_MEMS-1:0] mask,
                                         input int unsigned command);
  logic [31:0] word;
  word = 32'(mask) | (32'(CmdMatsAlg) << KZ_CTRL_ALG_LSB);
  word[command] = 1'b1;
  return word;
endfunction

task automatic cmd_apb_write(input string label, input logic [KZ_APB_ADDR_W-1:0] addr,
                             input logic [31:0] data);
  /* verilator no_inline_task */
  logic [31:0] unused;
  logic        slverr;
  apb_transfer(1'b1, addr, data, unused, slverr);
  check(slverr === 1'b0, $sformatf("%s: write 0x%08h to 0x%03h got PSLVERR", label, data, addr));
endtask

// Arms the pin check with every access of the planned run, of which an
// aborted run must show a prefix
task automatic cmd_plan_arm(input kz_setup_t setup);
  /* verilator no_inline_task */
  cmd_model.run(setup);
  check(cmd_model.sessions.size() == CmdPlanSessions, $sformatf(
        "the model plans %0d sessions", cmd_model.sessions.size()));
  kz_ref_pkg::kz_op_check.arm(cmd_model, 1'b1);
  cmd_unsettled();
  kz_ref_pkg::kz_func_state.run_mask = setup.mem_mask;
endtask

// Sorts the ended run into an ignored abort, an abort before the first
// operation or an abort after some, and checks it against that case
function automatic cmd_plan_e cmd_plan_check(input string label, input kz_status_t status,
                                             input longint unsigned abort_bound);
  int unsigned planned;
  int unsigned seen_total;
  int unsigned seen;
  cmd_plan_e   outcome;

  planned    = cmd_model.sessions.size();
  seen_total = 0;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (CmdPlanMask[mem]) seen_total += kz_ref_pkg::kz_op_check.seen[mem];
  end

  check(!status.busy && status.done, $sformatf("%s: run not ended: %s", label, kz_status_str(status)
        ));
  check(status.fail_mask == '0 && status.record_count == 0 && !status.records_waiting, $sformatf(
        "%s: fails or records on a fault-free cluster: %s", label, kz_status_str(status)));
  check(status.owned == cmd_owned, $sformatf(
        "%s: owned 0x%04h, expected 0x%04h", label, status.owned, cmd_owned));
  check(status.errors == cmd_errors, $sformatf(
        "%s: errors 0x%04h, expected 0x%04h", label, status.errors, cmd_errors));

  // An abort that came before the start has no effect
  if (!status.aborted) begin
    outcome = CMD_PLAN_IGNORED;
    check(status.go && !status.stopped, $sformatf("%s: %s", label, kz_status_str(status)));
    check(
        int'(status.session_count) == planned && int'(status.session) == planned - 1, $sformatf(
        "%s: session %0d of %0d, planned %0d", label, status.session, status.session_count, planned
        ));
    check(
        longint'(status.run_cycles) >= longint'(cmd_model.issue_cycles) &&
          longint'(status.run_cycles) <= longint'(cmd_model.run_limit()),
        $sformatf(
        "%s: run_cycles %0d outside %0d..%0d",
        label,
        status.run_cycles,
        cmd_model.issue_cycles,
        cmd_model.run_limit()
        ));
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (!CmdPlanMask[mem]) continue;
      seen = kz_ref_pkg::kz_op_check.seen[mem];
      check(seen == cmd_model.accesses[mem].size(), $sformatf(
            "%s: mem %0d saw %0d of %0d accesses", label, mem, seen, cmd_model.accesses[mem].size()
            ));
    end
    return outcome;
  end

  // Aborted in the first session, so no later session starts
  outcome = (seen_total == 0) ? CMD_PLAN_EMPTY : CMD_PLAN_PREFIX;
  check(!status.go && !status.stopped, $sformatf("%s: %s", label, kz_status_str(status)));
  check(status.session == '0 && status.session_count >= 1 && status.session_count <= planned,
        $sformatf(
        "%s: session %0d of %0d after an abort in session 0",
        label,
        status.session,
        status.session_count
        ));
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!CmdPlanMask[mem] || cmd_model.sessions[0][mem]) continue;
    seen = kz_ref_pkg::kz_op_check.seen[mem];
    check(seen == 0, $sformatf(
          "%s: mem %0d of a later session saw %0d accesses after the abort", label, mem, seen));
  end
  check(longint'(status.run_cycles) <= longint'(abort_bound), $sformatf(
        "%s: run_cycles %0d above %0d", label, status.run_cycles, abort_bound));
  return outcome;
endfunction

// The memories stay owned after the run and return to function on a release
task automatic cmd_plan_release(input string label, input bit apb_owner);
  /* verilator no_inline_task */
  kz_status_t status;
  cmd_check_lock(label, cmd_owned);
  if (apb_owner) begin
    cmd_unsettled();
    cmd_apb_write(label, KZ_REG_CTRL, cmd_ctrl('0, KZ_CTRL_RELEASE));
    wait_clk(CmdPlanReleaseWait);
    cmd_settled('0);
    cmd_check_lock(label, '0);
    cmd_idle(KZ_TB_STATUS_AGE + 2);
    cmd_read_status(status);
    check(status.owned == '0, $sformatf("%s: owned 0x%04h after release", label, status.owned));
  end else begin
    cmd_release(label);
  end
  cmd_functional(label, CmdPlanMask);
endtask

// WSP start, APB abort a swept number of cycles after the RUN update
task automatic cmd_plan_abort_apb(input int unsigned offset);
  /* verilator no_inline_task */
  string           label;
  kz_setup_t       setup;
  kz_status_t      status;
  longint unsigned update_cycle;
  longint unsigned abort_cycle;
  cmd_plan_e       outcome;

  label = $sformatf("APB abort at offset %0d", offset);
  setup = cmd_plan_setup(1'b1);
  cmd_plan_arm(setup);
  fork
    cmd_command(KZ_CMD_RUN);
    begin
      wait (updatewr === 1'b1 && selectwir === 1'b0);
      update_cycle = clk_cycles;
      repeat (offset) @(negedge clk_i);
      cmd_apb_write(label, KZ_REG_CTRL, cmd_ctrl('0, KZ_CTRL_ABORT));
      abort_cycle = clk_cycles;
    end
  join
  cmd_wait_done(label, status);
  cmd_settled(cmd_owned | setup.mem_mask);
  outcome =
      cmd_plan_check(label, status, abort_cycle - update_cycle + CmdAbortBound + CmdCommandSkew);
  cmd_plan_outcomes[outcome]++;
  $display("%t %s: %s, run_cycles=%0d", $realtime, label, outcome.name(), status.run_cycles);
  cmd_plan_release(label, 1'b0);
endtask

// APB start a swept number of cycles around the update of a WSP abort
task automatic cmd_plan_abort_wsp(input int unsigned offset);
  /* verilator no_inline_task */
  string           label;
  kz_setup_t       setup;
  kz_status_t      status;
  longint unsigned update_rise;
  longint unsigned update_cycle;
  longint unsigned start_cycle;
  longint unsigned bound;
  cmd_plan_e       outcome;

  label = $sformatf("WSP abort at offset %0d", offset);
  setup = cmd_plan_setup(1'b0);
  cmd_plan_arm(setup);
  cmd_request_code = KZ_CMD_ABORT;
  cmd_send(CMD_WSP_SHIFT_CODE);
  update_rise = u_wsp.next_rise() + CmdPlanLead;
  fork
    begin
      cmd_request_rise = update_rise;
      cmd_send(CMD_WSP_UPDATE_AT);
      check(cmd_reply_rise == update_rise, $sformatf(
            "%s: abort update at WRCK edge %0d, wanted %0d", label, cmd_reply_rise, update_rise));
    end
    begin
      wait (u_wsp.rise_count == update_rise);
      update_cycle = clk_cycles;
    end
    begin
      wait (u_wsp.rise_count == update_rise - CmdPlanLead);
      repeat (offset) @(negedge clk_i);
      cmd_apb_write(label, KZ_REG_CTRL, cmd_ctrl(setup.mem_mask, KZ_CTRL_START));
      start_cycle = clk_cycles;
    end
  join
  cmd_wait_done(label, status);
  cmd_settled(cmd_owned | setup.mem_mask);
  bound = CmdAbortBound + CmdCommandSkew;
  if (update_cycle > start_cycle) bound += update_cycle - start_cycle;
  outcome = cmd_plan_check(label, status, bound);
  cmd_plan_outcomes[outcome]++;
  $display("%t %s: %s, run_cycles=%0d", $realtime, label, outcome.name(), status.run_cycles);
  cmd_plan_release(label, 1'b1);
endtask

task automatic cmd_plan_report(input string label);
  /* verilator no_inline_task */
  $display("%t %s: %0d ignored, %0d before the first operation, %0d after some", $realtime, label,
           cmd_plan_outcomes[CMD_PLAN_IGNORED], cmd_plan_outcomes[CMD_PLAN_EMPTY],
           cmd_plan_outcomes[CMD_PLAN_PREFIX]);
  check(cmd_plan_outcomes[CMD_PLAN_EMPTY] > 0, $sformatf(
        "%s: no abort landed between the start and the first operation", label));
endtask

task automatic cmd_abort_planning();
  /* verilator no_inline_task */
  u_apb.set_gap(0, 0);
  cmd_write_setup(cmd_plan_setup(1'b1));
  foreach (cmd_plan_outcomes[i]) cmd_plan_outcomes[i] = 0;
  for (int unsigned round = 0; round < CmdPlanRounds; round++) begin
    for (int unsigned offset = 0; offset < CmdPlanOffsets; offset++) cmd_plan_abort_apb(offset);
  end
  cmd_plan_report("APB abort of a WSP run");

  cmd_apb_write("APB setup", KZ_REG_SETUP, 32'h1 | (32'(CmdPlanBudget) << KZ_APB_SETUP_BUDGET));
  foreach (cmd_plan_outcomes[i]) cmd_plan_outcomes[i] = 0;
  for (int unsigned round = 0; round < CmdPlanRounds; round++) begin
    for (int unsigned offset = 0; offset < CmdPlanOffsets; offset++) cmd_plan_abort_wsp(offset);
  end
  cmd_plan_report("WSP abort of an APB run");
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_cmd_test(input string name, output bit known);
  known = 1'b1;
  if (name.len() < 4 || name.substr(0, 3) != "cmd_") begin
    known = 1'b0;
    return;
  end
  cmd_begin();
  case (name)
    "cmd_serial_abort":        cmd_serial_abort();
    "cmd_release_deferred":    cmd_release_deferred();
    "cmd_owned_accumulate":    cmd_owned_accumulate();
    "cmd_soft_repair_refused": cmd_soft_repair_refused();
    "cmd_clear_errors":        cmd_clear_errors();
    "cmd_reserved_code":       cmd_reserved_code();
    "cmd_ucode_busy":          cmd_ucode_busy();
    "cmd_start_after_rst":     cmd_start_after_rst();
    "cmd_locked_no_access":    cmd_locked_no_access();
    "cmd_abort_planning":      cmd_abort_planning();
    default:                   known = 1'b0;
  endcase
endtask
