// =============================================================================
// meet_tests.svh : APB starts and reads meeting serial requests, first accesses
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int unsigned            MeetReach       = 2;        // cycles either side of a meeting
localparam int unsigned            MeetQuiet       = 8;        // WRCK cycles before a trial
localparam int unsigned            MeetLanding     = 16;       // clk_i cycles for a request to land
localparam longint unsigned        MeetQuietLimit  = 20_000;   // clk_i cycles
localparam int                     MeetLateK       = 12;       // write cycle far after the update
localparam int                     MeetFirstK      = -3;       // first write cycle of a plain sweep
localparam int                     MeetLastK       = 9;        // last write cycle of a plain sweep
localparam int unsigned            MeetCrossing    = 7;        // clk_i cycles of a request crossing
localparam int unsigned            MeetFirstSetup  = 3;        // first accepted setup edge after rst_ni
localparam int unsigned            MeetFaultMem    = 8;
localparam int unsigned            MeetFaultAddr   = 'h04B;
localparam int unsigned            MeetReadBase    = 200;      // OTP words read by KZ_FUSE_READ
localparam int unsigned            MeetWrstnFalls  = 3;        // WRCK falls of a wrapper reset
localparam int unsigned            MeetWrstnProbes = 24;       // transfers around a wrapper reset
localparam int                     MeetReadFirstD  = -1;       // request in the second access cycle
localparam int                     MeetReadLastD   = 2;        // request before the setup cycle
localparam logic [KZ_NUM_MEMS-1:0] MeetWspMask     = 16'h0001;
localparam logic [KZ_NUM_MEMS-1:0] MeetApbMask     = 16'h0100;
localparam int unsigned            MeetStartMem    = 0;
localparam logic [KZ_NUM_MEMS-1:0] MeetStartMask   = 16'h0001;
localparam logic [KZ_NUM_MEMS-1:0] MeetFaultMask   = 16'h0100;
// verilog_format: on

typedef enum int unsigned {
  MEET_RUN,
  MEET_PGM,
  MEET_READ,
  MEET_REPAIR
} meet_kind_e;

// One trial: k is the APB write cycle minus the first clk_i edge after the
// UpdateWR edge. The other request is the WSP run, the burn, the view read
// or the soft repair.
typedef struct {
  int                  k;
  logic                slverr;
  bit                  start_taken;
  bit                  other_taken;
  logic [KZ_ERR_W-1:0] errors;
  bit                  arrival_known;
  int                  arrival;
} meet_obs_t;

kz_ref_pkg::kz_ref_model meet_model;
meet_obs_t               meet_log[$];
int                      meet_arrival;
bit                      meet_arrival_known;
longint unsigned         meet_apb_latency;
int unsigned             meet_trials;

// -----------------------------------------------------------------------------
// Cycle monitors
// -----------------------------------------------------------------------------
// Cycles are numbered as in the BFM and the pin watch: an edge reports the
// cycle that it ends.
longint unsigned              meet_setup_cycle;
longint unsigned              meet_update_cycle;
longint                       meet_update_predicted;
realtime                      meet_update_time;
bit                           meet_update_pending;
bit                           meet_repair_moved;
longint unsigned              meet_repair_cycle;
kz_repair_t [KZ_NUM_MEMS-1:0] meet_repair_before;

initial begin
  meet_setup_cycle    = 0;
  meet_update_cycle   = 0;
  meet_update_pending = 1'b0;
  meet_repair_moved   = 1'b1;
end

always @(posedge wrck_i) begin
  if (updatewr === 1'b1 && selectwir === 1'b0 && wrstn === 1'b1) begin
    meet_update_time    = $realtime;
    meet_update_pending = 1'b1;
  end
end

// An edge at the same instant as the UpdateWR edge does not count, so the
// first edge strictly later is taken in either event order
always @(posedge clk_i) begin
  if (psel === 1'b1 && penable === 1'b0) meet_setup_cycle = clk_cycles;
  if (meet_update_pending && $realtime > meet_update_time) begin
    meet_update_cycle   = clk_cycles;
    meet_update_pending = 1'b0;
  end
  if (!meet_repair_moved && mem_repair !== meet_repair_before) begin
    meet_repair_moved = 1'b1;
    meet_repair_cycle = clk_cycles;
  end
end

function automatic void meet_watch();
  apb_watch_pins();
  meet_update_cycle  = 0;
  meet_repair_before = mem_repair;
  meet_repair_moved  = 1'b0;
endfunction

// -----------------------------------------------------------------------------
// Trial helpers
// -----------------------------------------------------------------------------
// Waits for the capture of the next data register scan, predicts the first
// clk_i edge after its UpdateWR edge from the WRCK period and starts a
// transfer whose first access cycle comes k cycles after that edge. A write
// acts in that cycle and a read takes the register value of that cycle. The
// BFM drives setup on the falling edge after the call, so the call comes just
// after a rising edge.
task automatic meet_transfer_at(input int k, input int unsigned length, input bit write,
                                input apb_addr_t addr, input apb_word_t wdata,
                                output apb_word_t rdata, output logic slverr);
  /* verilator no_inline_task */
  realtime update_time;
  longint  setup;
  wait (capturewr === 1'b1 && selectwir === 1'b0);
  update_time = $realtime + (real'(length) + 1.5) * WrckPeriod;
  meet_update_predicted = longint'($floor((update_time - ClkPeriod / 2) / ClkPeriod)) + 1;
  setup = meet_update_predicted + longint'(k) - 1;
  do begin
    @(posedge clk_i);
    #1;
  end while (longint'(clk_cycles) < setup);
  check(longint'(clk_cycles) == setup, $sformatf(
        "cannot place the APB %s %0d cycles after the UpdateWR edge", write ? "write" : "read", k));
  apb_transfer(write, addr, wdata, rdata, slverr);
endtask

// A CTRL write that acts k cycles after the first clk_i edge after UpdateWR
task automatic meet_ctrl_at(input int k, input int unsigned length, input apb_word_t ctrl,
                            output logic slverr);
  /* verilator no_inline_task */
  apb_word_t unused;
  meet_transfer_at(k, length, 1'b1, apb_reg("CTRL"), ctrl, unused, slverr);
endtask

function automatic void meet_check_update(input string label);
  check(longint'(meet_update_cycle) == meet_update_predicted, $sformatf(
        "%s: first edge after UpdateWR at cycle %0d, predicted %0d",
        label,
        meet_update_cycle,
        meet_update_predicted
        ));
endfunction

// Accesses of the racing runs, checked on the pins in order. Nothing is
// required, and the counts are compared after the trial.
function automatic void meet_arm(input kz_setup_t setup);
  meet_model = new(MEM_CFG);
  meet_model.run(setup);
  kz_op_check.arm(meet_model, 1'b1);
  kz_func_state.owned_known = 1'b0;
  kz_func_state.run_mask    = setup.mem_mask | apb_owned;
endfunction

function automatic void meet_disarm(input string label);
  string messages[$];
  kz_op_check.disarm(messages);
  foreach (messages[i]) error($sformatf("%s: %s", label, messages[i]));
endfunction

// A memory ran the whole march or was never touched
function automatic void meet_check_accesses(input string label, input int unsigned mem,
                                            input bit taken);
  int unsigned expected;
  expected = taken ? meet_model.accesses[mem].size() : 0;
  check(kz_op_check.seen[mem] == expected, $sformatf(
        "%s: mem %0d saw %0d accesses, expected %0d", label, mem, kz_op_check.seen[mem], expected));
endfunction

// Polls until no run is busy and no burn is in progress
task automatic meet_wait_quiet(input string label, output apb_word_t status);
  /* verilator no_inline_task */
  apb_word_t       word;
  kz_fuse_status_t fuse;
  longint unsigned start;
  wait_clk(MeetLanding);
  start = clk_cycles;
  forever begin
    apb_read_status(label, status);
    apb_load(label, apb_reg("SOFT_REPAIR"), word);
    fuse = kz_fuse_status_t'(16'(apb_get("SOFT_REPAIR_FUSE", word)));
    if (!apb_flag("STATUS_BUSY", status) && !fuse.pgm_busy) break;
    if (clk_cycles - start > MeetQuietLimit) begin
      error($sformatf(
            "%s: still busy after %0d cycles, STATUS 0x%08h fuse %s",
            label,
            MeetQuietLimit,
            status,
            kz_ref_fuse_pkg::kz_ref_fuse_status_str(
                fuse
            )
            ));
      break;
    end
    apb_idle(ApbPollGap);
  end
endtask

task automatic meet_read_errors(input string label, output logic [KZ_ERR_W-1:0] errors);
  /* verilator no_inline_task */
  apb_word_t word;
  apb_load(label, apb_reg("ERRORS"), word);
  errors = KZ_ERR_W'(word);
endtask

task automatic meet_check_owned(input string label, input logic [KZ_NUM_MEMS-1:0] owned,
                                input bit by_apb);
  /* verilator no_inline_task */
  apb_word_t word;
  apb_load(label, apb_reg("OWNED"), word);
  check(apb_get("OWNED_MEMS", word) == owned && apb_flag("OWNED_APB", word) == by_apb, $sformatf(
        "%s: OWNED 0x%08h, expected memories 0x%04h apb=%b", label, word, owned, by_apb));
  check(lock === owned, $sformatf("%s: lock_o 0x%04h, expected 0x%04h", label, lock, owned));
endtask

// The APB run on MeetStartMask ended clean, or never started
task automatic meet_check_start(input string label, input meet_obs_t obs, input apb_word_t status);
  /* verilator no_inline_task */
  check(obs.slverr === !obs.start_taken, $sformatf(
        "%s: start %s with PSLVERR=%b", label, obs.start_taken ? "taken" : "refused", obs.slverr));
  meet_check_accesses(label, MeetStartMem, obs.start_taken);
  if (obs.start_taken) begin
    check(apb_flag("STATUS_DONE", status) && apb_flag("STATUS_GO", status), $sformatf(
          "%s: APB run not done with go, STATUS 0x%08h", label, status));
  end
endtask

function automatic string meet_obs_str(input meet_obs_t obs);
  return $sformatf(
      "k=%0d PSLVERR=%b start %s, other %s, ERRORS 0x%04h",
      obs.k,
      obs.slverr,
      obs.start_taken ? "taken" : "refused",
      obs.other_taken ? "taken" : "refused",
      obs.errors
  );
endfunction

// -----------------------------------------------------------------------------
// Spec outcome of a meeting
// -----------------------------------------------------------------------------
// d is the APB write cycle minus the cycle in which the other request
// arrives (WSP run) or reaches the repair unit (soft repair, burn).
function automatic void meet_expect(input meet_kind_e kind, input int d, output bit start_taken,
                                    output bit other_taken, output logic [KZ_ERR_W-1:0] errors);
  logic [KZ_ERR_W-1:0] busy;
  logic [KZ_ERR_W-1:0] refused;
  busy    = KZ_ERR_W'(1) << KZ_ERR_START_BUSY;
  refused = KZ_ERR_W'(1) << KZ_ERR_CMD_REFUSED;
  case (kind)
    // The WSP start wins a tie, and a start one cycle after a taken run sees
    // it busy and owned by the other port
    MEET_RUN: begin
      start_taken = d < 0;
      other_taken = d >= 0;
      errors      = (d == 0) ? busy : busy | refused;
    end

    // A run busy at the request refuses the burn, and a requested burn
    // makes the repair path busy
    MEET_PGM: begin
      start_taken = d < 0;
      other_taken = d >= 0;
      errors      = (d < 0) ? KZ_ERR_W'(1) << KZ_ERR_FUSE_REFUSED : busy;
    end

    // A run started up to the request cycle unlocks the memory before the
    // update, and the repair unit is busy only in the cycle between
    MEET_REPAIR: begin
      start_taken = d != 1;
      other_taken = d >= 1;
      errors      = (d <= 0) ? KZ_ERR_W'(1) << KZ_ERR_REPAIR_REFUSED : (d == 1) ? busy : '0;
    end

    default: begin
      start_taken = 1'b1;
      other_taken = 1'b1;
      errors      = '0;
    end
  endcase
endfunction

// -----------------------------------------------------------------------------
// Repair state for the burn and soft repair trials
// -----------------------------------------------------------------------------
// rst_ni with a blank OTP, then a spare-region and a main-array raw run over
// APB. Memory 8 then holds a valid solution that differs from its segment,
// and APB owns it.
task automatic meet_fresh_repair(input string label);
  /* verilator no_inline_task */
  longint unsigned asserted;
  longint unsigned released;
  longint unsigned ready_edge;
  kz_setup_t       setup;

  u_otp.blank_all();
  apb_reset_core(asserted, released);
  march_model.reset();
  apb_errors    = '0;
  apb_owner_apb = 1'b0;
  apb_settled('0);
  fuse_model = new(MEM_CFG);
  fuse_model.add_fault_row(MeetFaultMem,
                           KZ_ROW_W'(MeetFaultAddr >> MEM_CFG[MeetFaultMem].mux_log2));
  wait_repair_load(label, released, ready_edge);
  u_otp.clear_log();

  setup              = march_setup(MeetFaultMask, ApbMatsAlg, 4'b0001, 1'b0);
  setup.raw          = 1'b1;
  setup.spare_region = 1'b1;
  apb_run({label, " spare region"}, setup);
  fuse_model.run(setup, 1'b1);
  setup.spare_region = 1'b0;
  apb_run({label, " main array"}, setup);
  fuse_model.run(setup, 1'b1);
  check(
      fuse_model.solution[MeetFaultMem].valid && fuse_model.solution[MeetFaultMem].repair.row_en
        != '0,
      $sformatf("%s: the model has no row repair for mem %0d", label, MeetFaultMem));
  fuse_check_pins(label);
endtask

// Dead word of memory 8 in the memory and the march model
task automatic meet_fault();
  /* verilator no_inline_task */
  kz_fault_t fault;
  for (int unsigned b = 0; b <= int'(MEM_CFG[MeetFaultMem].spare_cols); b++) begin
    fault = kz_stuck_at(kz_cell(1'b0, MeetFaultAddr, b), 1'b0);
    add_fault(MeetFaultMem, fault);
    march_model.add_fault(MeetFaultMem, fault);
  end
endtask

// -----------------------------------------------------------------------------
// Trials
// -----------------------------------------------------------------------------
// WSP run on memory 0 against an APB run on memory 8
task automatic meet_trial_run(input string label, input int k, output meet_obs_t obs);
  /* verilator no_inline_task */
  apb_word_t       status;
  bit              wsp_taken;
  longint unsigned write_cycle;

  meet_arm(march_setup(MeetWspMask | MeetApbMask, ApbMatsAlg));
  u_wsp.select(KZ_WIR_RUN);
  u_wsp.idle(MeetQuiet);
  meet_watch();
  fork
    u_wsp.run_cmd(KZ_CMD_RUN);
    meet_ctrl_at(k, KZ_RUN_DR_W, apb_ctrl(MeetApbMask, ApbMatsAlg, "START"), obs.slverr);
  join
  obs.k = int'(meet_setup_cycle + 1) - int'(meet_update_cycle);
  meet_check_update(label);
  write_cycle = meet_setup_cycle + 1;
  meet_wait_quiet(label, status);
  meet_read_errors(label, obs.errors);
  obs.start_taken   = kz_op_check.seen[8] != 0 || apb_ce_seen[8] || apb_lock_rise[8] != 0;
  wsp_taken         = kz_op_check.seen[0] != 0 || apb_ce_seen[0] || apb_lock_rise[0] != 0;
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
  meet_check_accesses(label, 0, wsp_taken);
  meet_check_accesses(label, 8, obs.start_taken);
  check(apb_flag("STATUS_DONE", status) && apb_flag("STATUS_GO", status), $sformatf(
        "%s: run not done with go, STATUS 0x%08h", label, status));
  meet_disarm(label);
  if (obs.start_taken && !wsp_taken) meet_check_owned(label, MeetApbMask, 1'b1);
  if (wsp_taken && !obs.start_taken) meet_check_owned(label, MeetWspMask, 1'b0);
  apb_race_cleanup(wsp_taken, obs.start_taken);
endtask

// Burn requested through KZ_FUSE_PGM against an APB run on memory 0
task automatic meet_trial_pgm(input string label, input int k, output meet_obs_t obs);
  /* verilator no_inline_task */
  apb_word_t           status;
  apb_word_t           word;
  kz_fuse_status_t     fuse;
  logic [KZ_ERR_W-1:0] expected;

  meet_fresh_repair(label);
  meet_arm(apb_run_setup(march_setup(MeetStartMask, ApbMatsAlg)));
  apb_write_setup(label, march_setup(MeetStartMask, ApbMatsAlg));
  u_wsp.select(KZ_WIR_FUSE_PGM);
  u_wsp.idle(MeetQuiet);
  u_otp.clear_log();
  meet_watch();
  fork
    fuse_pgm_update();
    meet_ctrl_at(k, 1, apb_ctrl(MeetStartMask, ApbMatsAlg, "START"), obs.slverr);
  join
  obs.k = int'(meet_setup_cycle + 1) - int'(meet_update_cycle);
  meet_check_update(label);
  meet_wait_quiet(label, status);
  meet_read_errors(label, obs.errors);
  obs.start_taken   = kz_op_check.seen[MeetStartMem] != 0 || apb_ce_seen[MeetStartMem];
  obs.other_taken   = u_otp.log.size() != 0;
  obs.arrival_known = 1'b0;
  obs.arrival       = 0;

  // The burn itself follows the model, taken or refused for a busy run
  fuse_model.burn(apb_owned, u_otp.stuck_blank, !obs.other_taken);
  check(fuse_model.accepted == obs.other_taken, $sformatf(
        "%s: burn %s, the model %s it",
        label,
        obs.other_taken ? "taken" : "refused",
        fuse_model.accepted ? "takes" : "refuses"
        ));
  expected = fuse_model.errors;
  if (!obs.start_taken) expected[KZ_ERR_START_BUSY] = 1'b1;
  check(obs.errors == expected, $sformatf(
        "%s: ERRORS 0x%04h, expected 0x%04h (%s)", label, obs.errors, expected, meet_obs_str(obs)));
  apb_load(label, apb_reg("SOFT_REPAIR"), word);
  fuse = kz_fuse_status_t'(16'(apb_get("SOFT_REPAIR_FUSE", word)));
  check(fuse == fuse_model.status, $sformatf(
        "%s: fuse status %s, expected %s",
        label,
        kz_ref_fuse_pkg::kz_ref_fuse_status_str(
            fuse
        ),
        kz_ref_fuse_pkg::kz_ref_fuse_status_str(
            fuse_model.status
        )
        ));
  fuse_check_otp(label);
  fuse_check_ops(label);
  fuse_check_pins(label);
  meet_check_start(label, obs, status);
  meet_disarm(label);
  meet_check_owned(label, apb_owned | (obs.start_taken ? MeetStartMask : '0), 1'b1);
endtask

// KZ_FUSE_READ selection against an APB run on memory 0. The view read
// does not make the repair path busy.
task automatic meet_trial_read(input string label, input int k, output meet_obs_t obs);
  /* verilator no_inline_task */
  apb_word_t   status;
  kz_view_t    request;
  kz_view_t    view;
  int unsigned addr;
  int unsigned tries;
  logic [31:0] word;

  addr = MeetReadBase + meet_trials % ((1 << KZ_OTP_ADDR_W) - MeetReadBase);
  word = $urandom() | 32'h1;
  u_otp.preload(addr, word);
  request           = '0;
  request.sel.kind  = KZ_VIEW_OTP;
  request.sel.index = 8'(addr);

  meet_arm(apb_run_setup(march_setup(MeetStartMask, ApbMatsAlg)));
  apb_write_setup(label, march_setup(MeetStartMask, ApbMatsAlg));
  u_wsp.select(KZ_WIR_FUSE_READ);
  u_wsp.idle(MeetQuiet);
  u_otp.clear_log();
  meet_watch();
  fork
    u_wsp.post_scan(1'b1, KZ_WIR_FUSE_READ, KZ_VIEW_W, kz_scan_t'(request), 1'b1, 1'b1, 1'b0);
    meet_ctrl_at(k, KZ_VIEW_W, apb_ctrl(MeetStartMask, ApbMatsAlg, "START"), obs.slverr);
  join
  obs.k = int'(meet_setup_cycle + 1) - int'(meet_update_cycle);
  meet_check_update(label);

  u_wsp.idle(FuseViewWait);
  tries = 0;
  do begin
    u_wsp.post_scan(1'b1, KZ_WIR_FUSE_READ, KZ_VIEW_W, kz_scan_t'(request), 1'b1, 1'b0, 1'b0);
    view = u_wsp.reply_data[KZ_VIEW_W-1:0];
    tries++;
  end while ((!view.valid || view.sel != request.sel) && tries < FuseViewTries);
  meet_wait_quiet(label, status);
  meet_read_errors(label, obs.errors);
  obs.start_taken = kz_op_check.seen[MeetStartMem] != 0 || apb_ce_seen[MeetStartMem];
  obs.other_taken = view.valid && view.sel == request.sel && view.data[31:0] === word;
  obs.arrival_known = 1'b0;
  obs.arrival = 0;

  check(obs.other_taken, $sformatf(
        "%s: KZ_FUSE_READ of word %0d valid %b kind %0d index %0d data 0x%08h, expected 0x%08h",
        label,
        addr,
        view.valid,
        view.sel.kind,
        view.sel.index,
        view.data[31:0],
        word
        ));
  check(u_otp.log.size() == 1 && !u_otp.log[0].burn && u_otp.log[0].addr == addr, $sformatf(
        "%s: %0d OTP requests for one view read", label, u_otp.log.size()));
  check(obs.errors == '0, $sformatf("%s: ERRORS 0x%04h", label, obs.errors));
  meet_check_start(label, obs, status);
  meet_disarm(label);
  meet_check_owned(label, obs.start_taken ? MeetStartMask : '0, obs.start_taken);
  if (obs.start_taken) apb_release({label, " release"});
  apb_clear({label, " clear"});
endtask

// Soft repair through KZ_RUN code 4 against an APB run on memory 0
task automatic meet_trial_repair(input string label, input int k, output meet_obs_t obs);
  /* verilator no_inline_task */
  apb_word_t           status;
  logic [KZ_ERR_W-1:0] expected;

  meet_fresh_repair(label);
  meet_arm(apb_run_setup(march_setup(MeetStartMask, ApbMatsAlg)));
  apb_write_setup(label, march_setup(MeetStartMask, ApbMatsAlg));
  u_wsp.select(KZ_WIR_RUN);
  u_wsp.idle(MeetQuiet);
  meet_watch();
  fork
    u_wsp.run_cmd(KZ_CMD_SOFT_REPAIR);
    meet_ctrl_at(k, KZ_RUN_DR_W, apb_ctrl(MeetStartMask, ApbMatsAlg, "START"), obs.slverr);
  join
  obs.k = int'(meet_setup_cycle + 1) - int'(meet_update_cycle);
  meet_check_update(label);
  meet_wait_quiet(label, status);
  meet_read_errors(label, obs.errors);
  obs.start_taken = kz_op_check.seen[MeetStartMem] != 0 || apb_ce_seen[MeetStartMem];
  obs.other_taken = meet_repair_moved;

  // Segments hold the new values from the second cycle after the request
  // reaches the repair unit
  obs.arrival_known = meet_repair_moved;
  obs.arrival = int'(meet_repair_cycle) - 2 - int'(meet_update_cycle);

  fuse_model.soft_repair(apb_owned, !obs.other_taken);
  check(fuse_model.accepted == obs.other_taken, $sformatf(
        "%s: soft repair %s, the model %s it",
        label,
        obs.other_taken ? "taken" : "refused",
        fuse_model.accepted ? "takes" : "refuses"
        ));
  expected = fuse_model.errors;
  if (!obs.start_taken) expected[KZ_ERR_START_BUSY] = 1'b1;
  check(obs.errors == expected, $sformatf(
        "%s: ERRORS 0x%04h, expected 0x%04h (%s)", label, obs.errors, expected, meet_obs_str(obs)));
  fuse_check_pins(label);
  meet_check_start(label, obs, status);
  meet_disarm(label);
  meet_check_owned(label, apb_owned | (obs.start_taken ? MeetStartMask : '0), 1'b1);
endtask

task automatic meet_trial(input meet_kind_e kind, input int k, output meet_obs_t obs);
  /* verilator no_inline_task */
  string label;
  label = $sformatf("%s trial %0d", kind.name(), meet_trials);
  case (kind)
    MEET_RUN:  meet_trial_run(label, k, obs);
    MEET_PGM:  meet_trial_pgm(label, k, obs);
    MEET_READ: meet_trial_read(label, k, obs);
    default:   meet_trial_repair(label, k, obs);
  endcase
  meet_trials++;
  meet_log.push_back(obs);
  check(obs.k == k, $sformatf("%s: write placed at k=%0d, wanted %0d", label, obs.k, k));
  $display("%t %s: %s", $realtime, label, meet_obs_str(obs));
endtask

task automatic meet_place(input meet_kind_e kind, input int k);
  /* verilator no_inline_task */
  meet_obs_t obs;
  meet_trial(kind, k, obs);
endtask

// Every trial against the spec outcome for its distance to the meeting, and
// every distance from -MeetReach to MeetReach seen
function automatic void meet_judge(input meet_kind_e kind, input int meeting);
  bit                  start_taken;
  bit                  other_taken;
  logic [KZ_ERR_W-1:0] errors;
  bit                  seen[int];
  bit                  tie;
  foreach (meet_log[i]) begin
    int d;
    d       = meet_log[i].k - meeting;
    seen[d] = 1'b1;
    meet_expect(kind, d, start_taken, other_taken, errors);

    // The spec does not say whether a start in the request cycle of a burn
    // is refused or taken beside it, so both are accepted there
    tie = kind == MEET_PGM && d == 0 && meet_log[i].start_taken && meet_log[i].other_taken &&
        meet_log[i].errors == '0;
    check(
        tie || meet_log[i].start_taken == start_taken && meet_log[i].other_taken == other_taken &&
          meet_log[i].errors == errors,
        $sformatf(
        "%s at d=%0d: %s, expected start %s, other %s, ERRORS 0x%04h",
        kind.name(),
        d,
        meet_obs_str(
            meet_log[i]
        ),
        start_taken ? "taken" : "refused",
        other_taken ? "taken" : "refused",
        errors
        ));
  end
  for (int d = -int'(MeetReach); d <= int'(MeetReach); d++) begin
    check(seen.exists(d), $sformatf("%s: no trial at d=%0d", kind.name(), d));
  end
endfunction

// The arrival cycle from every trial that shows it, which must agree
function automatic void meet_note_arrivals(input meet_kind_e kind);
  foreach (meet_log[i]) begin
    if (!meet_log[i].arrival_known) continue;
    if (!meet_arrival_known) begin
      meet_arrival       = meet_log[i].arrival;
      meet_arrival_known = 1'b1;
    end
    check(meet_log[i].arrival == meet_arrival, $sformatf(
          "%s: request arrived %0d cycles after the UpdateWR edge, earlier %0d",
          kind.name(),
          meet_log[i].arrival,
          meet_arrival
          ));
  end
endfunction

// -----------------------------------------------------------------------------
// Meetings with an APB start
// -----------------------------------------------------------------------------
task automatic meet_apb_wsp_run();
  /* verilator no_inline_task */
  kz_setup_t apb_setup;
  logic      slverr;
  apb_word_t unused;

  apb_setup = apb_run_setup(march_setup(MeetApbMask, ApbMatsAlg));
  u_apb.set_gap(0, 0);
  apb_write_setup("meet", apb_setup);
  u_wsp.write_setup(march_setup(MeetWspMask, ApbMatsAlg));

  // Lock latency of a lone APB start
  meet_arm(march_setup(MeetWspMask | MeetApbMask, ApbMatsAlg));
  meet_watch();
  apb_transfer(1'b1, apb_reg("CTRL"), apb_ctrl(MeetApbMask, ApbMatsAlg, "START"), unused, slverr);
  wait_clk(MeetLanding * 2);
  check(slverr === 1'b0 && apb_lock_rise[8] > meet_setup_cycle, $sformatf(
        "lone APB start: PSLVERR=%b lock_o 0x%04h", slverr, lock));
  meet_apb_latency = apb_lock_rise[8] - meet_setup_cycle - 1;
  meet_disarm("lone APB start");
  apb_race_cleanup(1'b0, 1'b1);

  // Arrival of a lone WSP start, by the same latency
  meet_arm(march_setup(MeetWspMask | MeetApbMask, ApbMatsAlg));
  u_wsp.select(KZ_WIR_RUN);
  u_wsp.idle(MeetQuiet);
  meet_watch();
  u_wsp.run_cmd(KZ_CMD_RUN);
  wait_clk(MeetLanding * 2);
  check(lock[0] === 1'b1 && apb_lock_rise[0] > meet_update_cycle, $sformatf(
        "lone WSP start: lock_o 0x%04h", lock));
  meet_arrival       = int'(apb_lock_rise[0] - meet_apb_latency) - int'(meet_update_cycle);
  meet_arrival_known = 1'b1;
  meet_disarm("lone WSP start");
  apb_race_cleanup(1'b1, 1'b0);
  $display("%t meet: APB start locks after %0d cycles, WSP start arrives %0d after the update",
           $realtime, meet_apb_latency, meet_arrival);

  for (int d = -int'(MeetReach); d <= int'(MeetReach); d++) meet_place(MEET_RUN, meet_arrival + d);
  meet_note_arrivals(MEET_RUN);
  meet_judge(MEET_RUN, meet_arrival);

  // APB reads meeting the same WSP start, and the error event of a refused one
  for (int d = MeetReadFirstD; d <= MeetReadLastD; d++) meet_read_start(d);
  meet_read_irq();
  apb_settled('0);
endtask

// -----------------------------------------------------------------------------
// Meetings with an APB read
// -----------------------------------------------------------------------------
// A read takes the register value of its first access cycle. It shows a
// change made at the rising edge that ends its setup cycle, so that of a
// request or event in its setup cycle (d=1), and not one made at the edge
// that ends its first access cycle (d=0) or later (d=-1). d is the first
// access cycle of the read minus the cycle of the request or event.

// STATUS read against a WSP start on memory 0, taken meet_arrival cycles
// after the update. Up to the cycle in which the start is taken the read
// shows the state before it, from the next cycle on the run.
task automatic meet_read_start(input int d);
  /* verilator no_inline_task */
  string     label;
  apb_word_t status_before;
  apb_word_t word;
  apb_word_t status;
  logic      slverr;
  int        k;
  int        arrival;
  bit        run_seen;

  label = $sformatf("STATUS read at d=%0d of a WSP start", d);
  u_apb.set_gap(0, 0);
  meet_arm(march_setup(MeetWspMask, ApbMatsAlg));
  u_wsp.select(KZ_WIR_RUN);
  u_wsp.idle(MeetQuiet);
  apb_read_status(label, status_before);
  check(!apb_flag("STATUS_BUSY", status_before), $sformatf(
        "%s: busy before the start, STATUS 0x%08h", label, status_before));
  meet_watch();
  fork
    u_wsp.run_cmd(KZ_CMD_RUN);
    meet_transfer_at(meet_arrival + d, KZ_RUN_DR_W, 1'b0, apb_reg("STATUS"), '0, word, slverr);
  join
  k = int'(meet_setup_cycle + 1) - int'(meet_update_cycle);
  meet_check_update(label);
  check(k == meet_arrival + d, $sformatf(
        "%s: read placed at k=%0d, wanted %0d", label, k, meet_arrival + d));
  meet_wait_quiet(label, status);

  // The start was taken in the cycle of the lone start
  arrival = int'(apb_lock_rise[0] - meet_apb_latency) - int'(meet_update_cycle);
  check(apb_lock_rise[0] != 0 && arrival == meet_arrival, $sformatf(
        "%s: WSP start taken %0d cycles after the update, the lone start %0d",
        label,
        arrival,
        meet_arrival
        ));
  meet_check_accesses(label, 0, 1'b1);

  check(slverr === 1'b0, $sformatf("%s: PSLVERR=%b", label, slverr));
  if (d >= 1) begin
    run_seen = apb_flag("STATUS_BUSY", word) && !apb_flag("STATUS_DONE", word);
    run_seen &= !apb_flag("STATUS_GO", word);
    check(run_seen, $sformatf("%s: STATUS 0x%08h, expected busy 1, done 0 and go 0", label, word));
  end else begin
    check(
        word == status_before, $sformatf(
        "%s: STATUS 0x%08h, expected the state before the start 0x%08h", label, word, status_before
        ));
  end
  $display("%t %s: STATUS 0x%08h", $realtime, label, word);
  meet_disarm(label);
  apb_race_cleanup(1'b1, 1'b0);
endtask

// IRQ_STATUS read against the error event of a refused WSP start (empty
// mask). An event sets its bit at the edge that ends its cycle, and irq_o
// rises at the same edge, so the event cycle is the one before the first
// cycle with irq_o high, and a read shows the bit exactly when irq_o is high
// in its first access cycle.
task automatic meet_read_irq();
  /* verilator no_inline_task */
  string     label;
  apb_word_t event_bit;
  apb_word_t word;
  apb_word_t expected;
  logic      slverr;
  int        happen;
  int        k;

  event_bit = apb_mask("IRQ_ERROR");
  u_apb.set_gap(0, 0);
  apb_store("irq read", apb_reg("IRQ_STATUS"), '1);
  apb_store("irq read", apb_reg("IRQ_ENABLE"), event_bit);
  u_wsp.write_setup(march_setup('0, ApbMatsAlg));

  // Lone refused start
  u_wsp.select(KZ_WIR_RUN);
  u_wsp.idle(MeetQuiet);
  meet_watch();
  u_wsp.run_cmd(KZ_CMD_RUN);
  wait_clk(MeetLanding * 2);
  check(irq === 1'b1 && apb_irq_rise > meet_update_cycle, $sformatf(
        "irq read: refused WSP start raised no error interrupt, irq_o %b", irq));
  happen = int'(apb_irq_rise) - 1 - int'(meet_update_cycle);
  apb_store("irq read", apb_reg("IRQ_STATUS"), event_bit);
  $display("%t irq read: error event %0d cycles after the update", $realtime, happen);

  for (int d = MeetReadFirstD; d <= MeetReadLastD; d++) begin
    label = $sformatf("IRQ_STATUS read at d=%0d of an error event", d);
    u_wsp.idle(MeetQuiet);
    meet_watch();
    fork
      u_wsp.run_cmd(KZ_CMD_RUN);
      meet_transfer_at(happen + d, KZ_RUN_DR_W, 1'b0, apb_reg("IRQ_STATUS"), '0, word, slverr);
    join
    k = int'(meet_setup_cycle + 1) - int'(meet_update_cycle);
    meet_check_update(label);
    check(k == happen + d, $sformatf("%s: read placed at k=%0d, wanted %0d", label, k, happen + d));
    wait_clk(MeetLanding);
    check(int'(apb_irq_rise) - 1 - int'(meet_update_cycle) == happen, $sformatf(
          "%s: error event %0d cycles after the update, the lone event %0d",
          label,
          int'(apb_irq_rise) - 1 - int'(meet_update_cycle),
          happen
          ));
    expected = (d >= 1) ? event_bit : '0;
    check(slverr === 1'b0 && word == expected, $sformatf(
          "%s: PSLVERR=%b IRQ_STATUS 0x%08h, expected 0x%08h", label, slverr, word, expected));
    $display("%t %s: IRQ_STATUS 0x%08h", $realtime, label, word);
    apb_store(label, apb_reg("IRQ_STATUS"), event_bit);
  end

  apb_store("irq read", apb_reg("IRQ_ENABLE"), '0);
  apb_store("irq read", apb_reg("IRQ_STATUS"), '1);
  apb_clear("irq read clear");
  u_wsp.write_setup(march_setup(MeetWspMask, ApbMatsAlg));
endtask

// The request cycle of a burn shows on no pin, so the sweep runs over every
// write cycle that the 5-cycle crossing bound allows, and the first cycle in
// which the burn is taken is the meeting.
task automatic meet_apb_fuse_pgm();
  /* verilator no_inline_task */
  int meeting;
  u_apb.set_gap(0, 0);
  meet_fault();
  for (int k = MeetFirstK; k <= MeetLastK; k++) meet_place(MEET_PGM, k);

  // The first write cycle in which the burn is taken
  meeting = MeetLastK + 1;
  foreach (meet_log[i]) begin
    if (meet_log[i].other_taken && meet_log[i].k < meeting) meeting = meet_log[i].k;
  end
  check(meeting >= 0 && meeting < int'(MeetCrossing), $sformatf(
        "burn: first taken at k=%0d, the request arrives within %0d cycles", meeting, MeetCrossing
        ));
  meet_judge(MEET_PGM, meeting);
  apb_release("burn release");
endtask

// Every write cycle takes both, because a view read leaves the repair path free
task automatic meet_apb_fuse_read();
  /* verilator no_inline_task */
  u_apb.set_gap(0, 0);
  for (int k = MeetFirstK; k <= MeetLastK; k++) meet_place(MEET_READ, k);
  meet_judge(MEET_READ, (MeetFirstK + MeetLastK) / 2);
endtask

// The first trial is far after the request, takes both and shows the cycle in
// which the request reached the repair unit
task automatic meet_apb_soft_repair();
  /* verilator no_inline_task */
  u_apb.set_gap(0, 0);
  meet_fault();
  meet_place(MEET_REPAIR, MeetLateK);
  meet_note_arrivals(MEET_REPAIR);
  if (!meet_arrival_known) begin
    error("soft repair: the late trial changed no segment");
    return;
  end
  for (int d = -int'(MeetReach); d <= int'(MeetReach); d++) begin
    meet_place(MEET_REPAIR, meet_arrival + d);
  end
  meet_note_arrivals(MEET_REPAIR);
  meet_judge(MEET_REPAIR, meet_arrival);
  apb_release("soft repair release");
endtask

// -----------------------------------------------------------------------------
// First APB access after a reset
// -----------------------------------------------------------------------------
// rst_ni, with wrstn_i at the same time when both is set. The wrapper reset
// ends a few clk_i cycles after the core reset.
task automatic meet_reset(input bit both, output longint unsigned released);
  /* verilator no_inline_task */
  longint unsigned asserted;
  wait (wrstn === 1'b1);
  if (both) begin
    fork
      u_wsp.pulse_wrstn(MeetWrstnFalls);
    join_none
  end
  apb_reset_core(asserted, released);
endtask

// One transfer whose setup phase is sampled at the given rising edge after
// rst_ni rises. The BFM drives setup on the falling edge after the call and
// after each gap cycle.
task automatic meet_first_transfer(input string label, input longint unsigned released,
                                   input int unsigned setup_edge, input bit write,
                                   input apb_addr_t addr, input apb_word_t wdata,
                                   output apb_word_t rdata, output logic slverr);
  /* verilator no_inline_task */
  u_apb.set_gap(setup_edge - 2, setup_edge - 2);
  apb_transfer(write, addr, wdata, rdata, slverr);
  u_apb.set_gap(0, 0);
  check(meet_setup_cycle - released + 1 == setup_edge, $sformatf(
        "%s: setup phase sampled at edge %0d after rst_ni, wanted %0d",
        label,
        meet_setup_cycle - released + 1,
        setup_edge
        ));
endtask

task automatic meet_first_cases(input string label, input bit both);
  /* verilator no_inline_task */
  longint unsigned released;
  longint unsigned ready_edge;
  apb_word_t       data;
  apb_word_t       word;
  logic            slverr;
  apb_word_t       enables;
  apb_word_t       loading;
  apb_addr_t       status_reg;

  enables    = apb_mask("IRQ_DONE") | apb_mask("IRQ_ERROR");
  loading    = apb_reset_status() & ~apb_mask("STATUS_READY");
  status_reg = apb_reg("STATUS");

  // Setup on the second edge, refused
  meet_reset(both, released);
  meet_first_transfer({label, " ID at edge 2"}, released, MeetFirstSetup - 1, 1'b0, apb_reg("ID"),
                      '0, data, slverr);
  check(slverr === 1'b1 && data == '0, $sformatf(
        "%s: ID read with setup at edge 2 PSLVERR=%b PRDATA=0x%08h", label, slverr, data));
  meet_reset(both, released);
  meet_first_transfer({label, " IRQ_ENABLE at edge 2"}, released, MeetFirstSetup - 1, 1'b1, apb_reg(
                      "IRQ_ENABLE"), enables, data, slverr);
  check(slverr === 1'b1, $sformatf("%s: write with setup at edge 2 PSLVERR=%b", label, slverr));
  apb_load({label, " IRQ_ENABLE after edge 2"}, apb_reg("IRQ_ENABLE"), word);
  check(word == '0, $sformatf("%s: refused write left IRQ_ENABLE 0x%08h", label, word));

  // Setup on the third edge, taken
  meet_reset(both, released);
  meet_first_transfer({label, " ID at edge 3"}, released, MeetFirstSetup, 1'b0, apb_reg("ID"), '0,
                      data, slverr);
  check(slverr === 1'b0 && data == apb_const("ID_VALUE"), $sformatf(
        "%s: ID read with setup at edge 3 PSLVERR=%b PRDATA=0x%08h", label, slverr, data));

  // A read taken first after the reset shows the reset state of its first
  // access cycle, with the repair load still running. The boundary register
  // may still be switching back to clk_i then, so wbr_on_wrck is left out.
  meet_reset(both, released);
  meet_first_transfer({label, " STATUS at edge 3"}, released, MeetFirstSetup, 1'b0, status_reg, '0,
                      data, slverr);
  data &= ~apb_mask("STATUS_WBR_ON_WRCK");
  check(slverr === 1'b0 && data == loading, $sformatf(
        "%s: STATUS read with setup at edge 3 PSLVERR=%b PRDATA=0x%08h, expected 0x%08h",
        label,
        slverr,
        data,
        loading
        ));
  meet_reset(both, released);
  meet_first_transfer({label, " IRQ_ENABLE at edge 3"}, released, MeetFirstSetup, 1'b1, apb_reg(
                      "IRQ_ENABLE"), enables, data, slverr);
  check(slverr === 1'b0, $sformatf("%s: write with setup at edge 3 PSLVERR=%b", label, slverr));
  apb_load({label, " IRQ_ENABLE after edge 3"}, apb_reg("IRQ_ENABLE"), word);
  check(word == enables, $sformatf(
        "%s: IRQ_ENABLE 0x%08h after the write at edge 3, expected 0x%08h", label, word, enables));
  apb_store({label, " IRQ_ENABLE off"}, apb_reg("IRQ_ENABLE"), '0);
  wait_repair_load(label, released, ready_edge);
endtask

task automatic meet_apb_first_after_rst();
  /* verilator no_inline_task */
  meet_first_cases("rst_ni", 1'b0);
  meet_first_cases("rst_ni and wrstn_i", 1'b1);

  // The core takes a run after both resets
  u_apb.set_gap(0, ApbGapMax);
  apb_settled('0);
  march_model.reset();
  apb_run("after both resets", march_setup(MeetStartMask, ApbMatsAlg, 4'b0001, 1'b0));
  apb_release("after both resets release");
endtask

// The APB slave is not behind wrstn_i, so transfers in every cycle around a
// wrapper reset are taken, and a start during it runs
task automatic meet_apb_first_after_wrstn();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  longint unsigned released;
  apb_word_t       data;
  apb_word_t       value;
  logic            slverr;
  int unsigned     probes;
  bit              started;

  u_apb.set_gap(0, 0);
  setup = apb_run_setup(march_setup(MeetStartMask, ApbMatsAlg, 4'b0001, 1'b0));
  apb_write_setup("wrstn", setup);

  for (int unsigned round = 0; round < 2; round++) begin
    bit done;
    done    = 1'b0;
    started = 1'b0;
    probes  = 0;
    fork
      begin
        u_wsp.pulse_wrstn(MeetWrstnFalls);
        released = clk_cycles;
        done     = 1'b1;
      end
      begin
        // Reads and writes through the reset and past its end
        while (!done || probes < MeetWrstnProbes) begin
          value = apb_word_t'($urandom_range(1, 3));
          apb_transfer(1'b1, apb_reg("IRQ_ENABLE"), value, data, slverr);
          check(slverr === 1'b0, $sformatf(
                "wrstn: IRQ_ENABLE write at cycle %0d PSLVERR=%b", meet_setup_cycle, slverr));
          apb_transfer(1'b0, apb_reg("IRQ_ENABLE"), '0, data, slverr);
          check(slverr === 1'b0 && data == value, $sformatf(
                "wrstn: IRQ_ENABLE read at cycle %0d PSLVERR=%b PRDATA=0x%08h, expected 0x%08h",
                meet_setup_cycle,
                slverr,
                data,
                value
                ));
          apb_transfer(1'b0, apb_reg("ID"), '0, data, slverr);
          check(
              slverr === 1'b0 && data == apb_const("ID_VALUE"), $sformatf(
              "wrstn: ID read at cycle %0d PSLVERR=%b PRDATA=0x%08h", meet_setup_cycle, slverr, data
              ));
          if (done) probes++;
        end
      end
    join

    // A start inside the wrapper reset in the second round, right after it
    // in the first
    march_model.run(setup);
    kz_op_check.arm(march_model);
    kz_func_state.owned_known = 1'b0;
    kz_func_state.run_mask    = setup.mem_mask;
    if (round == 1) begin
      fork
        u_wsp.pulse_wrstn(MeetWrstnFalls * 4);
        begin
          wait_clk(4);
          apb_store("start in wrstn", apb_reg("CTRL"), apb_ctrl(setup.mem_mask, setup.alg, "START"
                    ));
        end
      join
    end else begin
      apb_store("start after wrstn", apb_reg("CTRL"), apb_ctrl(setup.mem_mask, setup.alg, "START"));
    end
    apb_finish($sformatf("wrstn round %0d", round), setup);
    apb_check_run($sformatf("wrstn round %0d", round));
    apb_release($sformatf("wrstn round %0d release", round));
    $display("%t wrstn round %0d: wrapper reset ended at cycle %0d", $realtime, round, released);
  end
  apb_store("irq off", apb_reg("IRQ_ENABLE"), '0);
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_meet_test(input string name, output bit known);
  /* verilator no_inline_task */
  known = 1'b1;
  if (name.len() < 5 || name.substr(0, 4) != "meet_") begin
    known = 1'b0;
    return;
  end
  apb_begin();
  fuse_begin();
  meet_log.delete();
  meet_trials        = 0;
  meet_arrival       = 0;
  meet_arrival_known = 1'b0;
  case (name)
    "meet_apb_wsp_run":           meet_apb_wsp_run();
    "meet_apb_fuse_pgm":          meet_apb_fuse_pgm();
    "meet_apb_fuse_read":         meet_apb_fuse_read();
    "meet_apb_soft_repair":       meet_apb_soft_repair();
    "meet_apb_first_after_rst":   meet_apb_first_after_rst();
    "meet_apb_first_after_wrstn": meet_apb_first_after_wrstn();
    default:                      known = 1'b0;
  endcase
endtask

task automatic dispatch_meet(input string name, output bit known);
  /* verilator no_inline_task */
  run_meet_test(name, known);
endtask
