// =============================================================================
// rom_tests.svh : ROM sessions, signatures and their readout
// =============================================================================

import kz_ref_rom_pkg::*;

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int unsigned     RomPollGap     = 16;      // clk_i cycles between APB polls
localparam longint unsigned RomPollLimit   = 50_000;
localparam int unsigned     RomSelectAge   = 12;      // WRCK cycles, selecting update to capture
localparam int unsigned     RomSelectTries = 4;
localparam int unsigned     RomPinLead     = KZ_MEM_CYCLE;  // issue to the memory pins
localparam int unsigned     RomStopSlack   = 2;       // clk_i cycles, arrival to the last read
localparam int unsigned     RomCrossing    = 7;       // clk_i cycles, UpdateWR to arrival
localparam int unsigned     RomStopOps     = 16;      // ops issued after the nth fail
localparam int unsigned     RomResetEdges  = 2;       // WRCK edges that end wrstn_i
localparam int unsigned     RomWbrSettle   = 32;      // WRCK cycles until the WBR runs on WRCK
localparam int unsigned     RomRamMem      = 2;       // 256 x 8, one port pass
localparam int unsigned     RomTwoPassMem  = 5;       // two-port SRAM, two port passes
localparam int unsigned     RomQuietMem    = 0;       // RAM kept free of faults
localparam int unsigned     RomSolvedMem   = 13;      // spare columns only
localparam int unsigned     RomSpareMem    = 1;       // one spare row
localparam int              RomGapFirst    = -5;      // abort arrival less the last RAM pin cycle
localparam int              RomGapLast     = 1;
localparam int              RomGapRomFrom  = -2;      // the status names the ROM session
localparam int unsigned     RomGapQuiet    = 16;      // clk_i cycles watched after a run
localparam int unsigned     RomStuckAddr   = 'h13;
localparam int unsigned     RomStuckBit    = 3;
localparam int unsigned     RomAbortReads  = 300;     // reads of the large ROM before an abort
localparam int unsigned     RomTightBudget = 4;
localparam int unsigned     RomPairBudget  = 6;
localparam int unsigned     RomTrafficRuns = 2;
localparam int unsigned     RomStatusPolls = 64;      // KZ_STATUS reads during one run
localparam longint unsigned RomWaitSlack   = 20_000;  // clk_i cycles of polling and draining
// verilog_format: on

kz_ref_rom_model        rom_model;
logic [KZ_NUM_MEMS-1:0] rom_roms;
int unsigned            rom_small;   // memory 9 of the layout cluster, 512 x 12, latency 2
int unsigned            rom_large;   // memory 11, 4,096 x 16, latency 1, SWAP

// -----------------------------------------------------------------------------
// Pin watch
// -----------------------------------------------------------------------------
// Every access of every memory with its cycle, and content_risk_o in each
// cycle in which a ROM reads
typedef struct {
  longint unsigned cycle;
  int unsigned     port;
  bit              we;
  int unsigned     addr;
} rom_pin_t;

bit              rom_watching;
rom_pin_t        rom_pins      [KZ_NUM_MEMS][$];
int unsigned     rom_risk_reads;

initial rom_watching = 1'b0;

always @(posedge clk_i) begin
  if (rom_watching) begin
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (mem_req[mem].ce === 1'b1) begin
        rom_pins[mem].push_back('{clk_cycles, 0, mem_req[mem].we === 1'b1, int'(mem_req[mem].addr)
                                });
        if (rom_roms[mem] && content_risk !== 1'b0) rom_risk_reads++;
      end
      for (int unsigned port = 1; port < KZ_PORTS_MAX; port++) begin
        if (mem_port_req[mem][port].ce === 1'b1) begin
          rom_pins[mem].push_back('{clk_cycles, port, mem_port_req[mem][port].we === 1'b1,
                                  int'(mem_port_req[mem][port].addr)});
        end
      end
    end
  end
end

function automatic void rom_watch();
  foreach (rom_pins[mem]) rom_pins[mem].delete();
  rom_risk_reads = 0;
  rom_watching   = 1'b1;
endfunction

// Last access of any RAM, or -1
function automatic longint rom_last_ram_access();
  longint last = -1;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (rom_roms[mem] || rom_pins[mem].size() == 0) continue;
    if (longint'(rom_pins[mem][$].cycle) > last) last = longint'(rom_pins[mem][$].cycle);
  end
  return last;
endfunction

// -----------------------------------------------------------------------------
// Set-up
// -----------------------------------------------------------------------------
task automatic rom_begin();
  /* verilator no_inline_task */
  int unsigned found;
  apb_begin();
  rom_roms = kz_rom_mask(MEM_CFG);
  found    = 0;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!rom_roms[mem]) continue;
    if (found == 0) rom_small = mem;
    else rom_large = mem;
    found++;
  end
  if (found != 2)
    end_test("the ROM tests need the two ROMs of the layout cluster (KZ_PNR_CLUSTER)");
  rom_model = new(MEM_CFG, ROM_SIG);
  foreach (rom_model.load_errors[i]) error(rom_model.load_errors[i]);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) kz_rom_clear_faults(mem);
endtask

task automatic rom_add_fault(input int unsigned mem, input kz_rom_fault_t fault);
  /* verilator no_inline_task */
  kz_rom_add_fault(mem, fault);
  rom_model.add_fault(mem, fault);
endtask

task automatic rom_clear_faults();
  /* verilator no_inline_task */
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) kz_rom_clear_faults(mem);
  rom_model.clear_faults();
  march_clear_faults();
endtask

function automatic kz_setup_t rom_setup(input logic [KZ_NUM_MEMS-1:0] mask,
                                        input int unsigned alg = 1, input bit record_en = 1'b1);
  return march_setup(mask, alg, 4'b0001, record_en);
endfunction

// A fault that a complete ROM session must see, or the test itself is wrong
function automatic void rom_expect_detected(input string label, input int unsigned mem);
  kz_rom_sig_t seen;
  seen = rom_model.session_signature(mem);
  if (seen == rom_model.expected_signature(mem)) begin
    error($sformatf("%s: the model does not see the fault on mem %0d, pick another", label, mem));
  end
endfunction

// -----------------------------------------------------------------------------
// Runs
// -----------------------------------------------------------------------------
task automatic rom_start(input kz_setup_t setup);
  /* verilator no_inline_task */
  rom_model.run(march_model, setup);
  kz_op_check.arm(march_model, march_model.aborted || march_model.stopped);
  kz_op_check.mask &= ~rom_roms;
  rom_watch();
  march_start(setup);
endtask

// Polls until the run has ended, draining records on the way, for at most
// a few times the model's cycle budget
task automatic rom_wait_done(ref kz_record_t records[$], output kz_status_t status);
  /* verilator no_inline_task */
  kz_status_t      peek;
  longint unsigned start;
  longint unsigned limit;
  start = clk_cycles;
  limit = 4 * rom_run_limit() + RomWaitSlack;
  u_wsp.idle(KZ_TB_STATUS_AGE + 2);
  forever begin
    u_wsp.peek_status(MarchPeekBits, peek);
    if (clk_cycles - start > limit) begin
      error($sformatf(
            "run not done after %0d cycles, %0d records drained", clk_cycles - start, records.size()
            ));
      u_wsp.read_status(status);
      return;
    end
    if (peek.records_waiting) u_wsp.drain_records(records, MarchDrainMax);
    else if (!peek.busy && peek.done) break;
    else u_wsp.idle(MarchPollGap);
  end
  march_drain(records);
  u_wsp.read_status(status);
endtask

// After the run the memories of the mask stay owned and locked
task automatic rom_finish(input kz_setup_t setup, ref kz_record_t records[$],
                          output kz_status_t status);
  /* verilator no_inline_task */
  string messages[$];
  rom_wait_done(records, status);
  rom_watching              = 1'b0;
  march_owned               = march_owned | setup.mem_mask;
  kz_func_state.run_mask    = '0;
  kz_func_state.owned       = march_owned;
  kz_func_state.owned_known = 1'b1;
  kz_op_check.disarm(messages);
  foreach (messages[i]) error(messages[i]);
endtask

// Waits until a ROM has made the given number of reads in this run
task automatic rom_wait_reads(input string label, input int unsigned mem, input int unsigned count);
  /* verilator no_inline_task */
  longint unsigned start;
  start = clk_cycles;
  while (rom_pins[mem].size() < count) begin
    if (clk_cycles - start > RomPollLimit) begin
      error($sformatf("%s: mem %0d made %0d of %0d reads", label, mem, rom_pins[mem].size(), count
            ));
      return;
    end
    @(posedge clk_i);
  end
endtask

// Polls STATUS over APB until the run has ended
task automatic rom_wait_idle(input string label);
  /* verilator no_inline_task */
  apb_word_t       word;
  longint unsigned start;
  start = clk_cycles;
  forever begin
    apb_read_status(label, word);
    if (!apb_flag("STATUS_BUSY", word) && apb_flag("STATUS_DONE", word)) break;
    if (clk_cycles - start > RomPollLimit) begin
      error($sformatf("%s: run not done after %0d cycles, STATUS 0x%08h", label, RomPollLimit, word
            ));
      break;
    end
    apb_idle(RomPollGap);
  end
endtask

// -----------------------------------------------------------------------------
// Checks
// -----------------------------------------------------------------------------
// The RAM model counts 5 idle cycles before every session after the first,
// and a ROM session may add 6
function automatic longint rom_run_limit();
  return longint'(march_model.run_limit()) + longint'(rom_model.rom_sessions.size());
endfunction

// The end state of a run against both models. extra_errors are error bits
// the test caused besides the run.
function automatic void rom_check(input string label, input kz_status_t status,
                                  input kz_record_t records[$],
                                  input logic [KZ_ERR_W-1:0] extra_errors = '0);
  check(!status.busy && status.done, $sformatf("%s: not done (%s)", label, kz_status_str(status)));
  check(status.go == rom_model.go, $sformatf(
        "%s: go %b, expected %b", label, status.go, rom_model.go));
  check(status.aborted == rom_model.aborted, $sformatf(
        "%s: aborted %b, expected %b", label, status.aborted, rom_model.aborted));
  check(status.stopped == rom_model.stopped, $sformatf(
        "%s: stopped %b, expected %b", label, status.stopped, rom_model.stopped));
  check(status.fail_mask == rom_model.fail_mask, $sformatf(
        "%s: fail_mask 0x%04h, expected 0x%04h", label, status.fail_mask, rom_model.fail_mask));
  check(status.rom_tested == rom_model.tested, $sformatf(
        "%s: rom_tested 0x%04h, expected 0x%04h", label, status.rom_tested, rom_model.tested));
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    check(status.fail_count[mem] == KZ_COUNT_W'(march_model.fail_count[mem]), $sformatf(
          "%s: mem %0d fail_count %0d, expected %0d",
          label,
          mem,
          status.fail_count[mem],
          march_model.fail_count[mem]
          ));
  end
  check(
      status.errors == (march_model.errors | extra_errors), $sformatf(
      "%s: errors 0x%05h, expected 0x%05h", label, status.errors, march_model.errors | extra_errors
      ));
  check(status.record_count == 0 && !status.records_waiting, $sformatf(
        "%s: %0d records left after the drain", label, status.record_count));
  check((status.solution_valid & rom_roms) == '0 && (status.repairable_mask & rom_roms) == '0,
        $sformatf(
        "%s: solution_valid 0x%04h repairable_mask 0x%04h name a ROM",
        label,
        status.solution_valid,
        status.repairable_mask
        ));
  if (rom_model.rom_failed) begin
    check(!status.repairable, $sformatf("%s: repairable with a failing ROM", label));
  end
  if (march_model.stopped) begin
    check(status.stop_point == march_model.stop_point, $sformatf(
          "%s: stop_point 0x%0h, expected 0x%0h", label, status.stop_point, march_model.stop_point
          ));
  end
  check(int'(status.session_count) == march_model.sessions.size(), $sformatf(
        "%s: session_count %0d, expected %0d",
        label,
        status.session_count,
        march_model.sessions.size()
        ));
  if (!rom_model.aborted && !rom_model.stopped) begin
    check(int'(status.session) == march_model.sessions.size() - 1, $sformatf(
          "%s: session %0d, expected %0d", label, status.session, march_model.sessions.size() - 1));
    check(status.rom_session == rom_model.last_is_rom, $sformatf(
          "%s: rom_session %b after the run, expected %b",
          label,
          status.rom_session,
          rom_model.last_is_rom
          ));
    check(status.frozen_cycles == '0 || march_model.fail_mask != '0, $sformatf(
          "%s: frozen_cycles %0d without a RAM fail", label, status.frozen_cycles));
    if (march_model.fail_mask == '0) begin
      check(longint'(status.run_cycles) <= rom_run_limit(), $sformatf(
            "%s: run_cycles %0d above %0d", label, status.run_cycles, rom_run_limit()));
    end
  end
  check(march_model.unknown_reads == 0, $sformatf(
        "%s: model read %0d words of unknown content", label, march_model.unknown_reads));
  check(records.size() == march_model.records.size(), $sformatf(
        "%s: %0d records, expected %0d", label, records.size(), march_model.records.size()));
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
  foreach (records[i]) begin
    check(!rom_roms[records[i].mem], $sformatf(
          "%s: record of ROM %0d: %s", label, records[i].mem, kz_record_str(records[i])));
  end
endfunction

// The reads of every ROM session at the pins: each ROM of a session reads
// its words up and then down from the session's first cycle t0, at t0 + k
// and t0 + n + k, and the session begins 6 cycles after the last access of
// the session before it.
function automatic void rom_check_pins(input string label);
  longint          previous_last;
  longint          first;
  int unsigned     depth;
  int unsigned     words;
  int unsigned     bad;
  longint unsigned want_cycle;
  int unsigned     want_addr;
  previous_last = rom_last_ram_access();
  foreach (rom_model.rom_sessions[s]) begin
    depth = rom_model.rom_session_depths[s];
    first = -1;
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (!rom_model.rom_sessions[s][mem] || rom_pins[mem].size() == 0) continue;
      if (first < 0 || longint'(rom_pins[mem][0].cycle) < first) first = rom_pins[mem][0].cycle;
    end
    if (first < 0) begin
      error($sformatf("%s: ROM session %0d made no read", label, rom_model.rom_session_index[s]));
      continue;
    end
    if (previous_last >= 0) begin
      check(first == previous_last + KZ_ROM_SESSION_GAP, $sformatf(
            "%s: ROM session %0d begins %0d cycles after the last access before it, expected %0d",
            label,
            rom_model.rom_session_index[s],
            first - previous_last,
            KZ_ROM_SESSION_GAP
            ));
    end
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (!rom_model.rom_sessions[s][mem]) continue;
      words = rom_model.depth(mem);
      check(rom_pins[mem].size() == 2 * words, $sformatf(
            "%s: mem %0d made %0d reads, expected %0d", label, mem, rom_pins[mem].size(), 2 * words
            ));
      bad = 0;
      foreach (rom_pins[mem][i]) begin
        if (i >= 2 * words) break;
        if (i < words) begin
          want_cycle = first + i;
          want_addr  = i;
        end else begin
          want_cycle = first + depth + (i - words);
          want_addr  = 2 * words - 1 - i;
        end
        if (rom_pins[mem][i].cycle == want_cycle && rom_pins[mem][i].addr == want_addr &&
            !rom_pins[mem][i].we && rom_pins[mem][i].port == 0) begin
          continue;
        end
        bad++;
        if (bad <= 4) begin
          error($sformatf(
                "%s: mem %0d read %0d at cycle t0+%0d addr 0x%0h we=%b, expected t0+%0d addr 0x%0h",
                label,
                mem,
                i,
                longint'(rom_pins[mem][i].cycle) - first,
                rom_pins[mem][i].addr,
                rom_pins[mem][i].we,
                want_cycle - first,
                want_addr
                ));
        end
      end
      if (previous_last < first + 2 * depth - 1) previous_last = first + 2 * depth - 1;
    end
  end
endfunction

// No ROM of the mask read more than count words
function automatic void rom_check_few_reads(input string label, input int unsigned count);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!rom_roms[mem]) continue;
    check(
        rom_pins[mem].size() <= count, $sformatf(
        "%s: mem %0d made %0d reads, at most %0d expected", label, mem, rom_pins[mem].size(), count
        ));
  end
endfunction

// A ROM session that ended early leaves the MISR of the reads that reached
// each of its ROMs
function automatic void rom_note_early_end();
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (rom_model.run_roms[mem] && !rom_model.compared[mem]) begin
      rom_model.ended_after(mem, rom_pins[mem].size());
    end
  end
endfunction

// session and rom_session of a run that ended early
function automatic void rom_check_session(input string label, input kz_status_t status,
                                          input int unsigned session, input bit rom_session);
  check(int'(status.session) == session && status.rom_session == rom_session, $sformatf(
        "%s: session %0d rom_session %b, expected %0d and %b",
        label,
        status.session,
        status.rom_session,
        session,
        rom_session
        ));
endfunction

// -----------------------------------------------------------------------------
// Signature readout
// -----------------------------------------------------------------------------
// Selects a memory through KZ_ROM_SIG and captures until the index matches
task automatic rom_wsp_sig(input string label, input int unsigned mem, output kz_rom_sig_dr_t dr,
                           input bit select = 1'b1);
  /* verilator no_inline_task */
  kz_rom_sig_dr_t request;
  kz_scan_t       data_out;
  request       = '0;
  request.index = KZ_MEM_IDX_W'(mem);
  u_wsp.select(KZ_WIR_ROM_SIG);
  if (select) begin
    u_wsp.scan(1'b0, KZ_ROM_SIG_DR_W, kz_scan_t'(request), data_out, 1'b1, 1'b1);
    u_wsp.idle(RomSelectAge);
  end
  for (int unsigned tries = 0; tries < RomSelectTries; tries++) begin
    u_wsp.scan(1'b0, KZ_ROM_SIG_DR_W, '0, data_out, 1'b1, 1'b0);
    dr = data_out[KZ_ROM_SIG_DR_W-1:0];
    if (!select || int'(dr.index) == mem) return;
    u_wsp.idle(RomSelectAge);
  end
  error($sformatf("%s: KZ_ROM_SIG shows index %0d after selecting %0d", label, dr.index, mem));
endtask

task automatic rom_apb_sig(input string label, input int unsigned mem, output apb_word_t sel,
                           output kz_rom_sig_t signature);
  /* verilator no_inline_task */
  apb_word_t word;
  apb_store(label, apb_reg("ROM_SIG_SEL"), apb_put("ROM_SIG_SEL_INDEX", mem));
  apb_load(label, apb_reg("ROM_SIG_SEL"), sel);
  signature = '0;
  for (int unsigned i = 0; i < apb_const("ROM_SIG_WORDS"); i++) begin
    apb_load(label, apb_array("ROM_SIG", i), word);
    if (i == 2) begin
      check((word & ~apb_mask("ROM_SIG_TOP")) == '0, $sformatf(
            "%s: ROM_SIG[2] 0x%08h has bits above 71", label, word));
      word &= apb_mask("ROM_SIG_TOP");
    end
    signature |= kz_rom_sig_t'(word) << (32 * i);
  end
endtask

// Both readouts of one memory against the model
task automatic rom_check_readout(input string label, input int unsigned mem);
  /* verilator no_inline_task */
  kz_rom_sig_dr_t dr;
  apb_word_t      sel;
  kz_rom_sig_t    signature;
  kz_rom_sig_t    expected;
  bit             is_rom;
  bit             valid;
  is_rom   = rom_roms[mem];
  valid    = is_rom && rom_model.tested[mem];
  expected = is_rom ? rom_model.signature[mem] : '0;

  rom_wsp_sig(label, mem, dr);
  check(dr.rom == is_rom && dr.valid == valid && int'(dr.index) == mem, $sformatf(
        "%s: KZ_ROM_SIG of mem %0d reads rom=%b valid=%b index=%0d, expected rom=%b valid=%b",
        label,
        mem,
        dr.rom,
        dr.valid,
        dr.index,
        is_rom,
        valid
        ));
  check(dr.signature == expected, $sformatf(
        "%s: KZ_ROM_SIG of mem %0d holds 0x%018h, expected 0x%018h",
        label,
        mem,
        dr.signature,
        expected
        ));

  rom_apb_sig(label, mem, sel, signature);
  check(
      apb_get("ROM_SIG_SEL_INDEX", sel) == mem && apb_flag("ROM_SIG_SEL_ROM", sel
      ) == is_rom && apb_flag("ROM_SIG_SEL_VALID", sel) == valid && (sel & ~(apb_mask(
      "ROM_SIG_SEL_INDEX") | apb_mask("ROM_SIG_SEL_ROM") | apb_mask("ROM_SIG_SEL_VALID"))) == '0,
      $sformatf(
      "%s: ROM_SIG_SEL 0x%08h for mem %0d, expected rom=%b valid=%b", label, sel, mem, is_rom, valid
      ));
  check(signature == expected, $sformatf(
        "%s: ROM_SIG of mem %0d holds 0x%018h, expected 0x%018h", label, mem, signature, expected));
endtask

// rom_tested in FAIL_MASK and KZ_STATUS agree
task automatic rom_check_apb_tested(input string label);
  /* verilator no_inline_task */
  apb_word_t word;
  apb_load(label, apb_reg("FAIL_MASK"), word);
  check(apb_get("FAIL_MASK", word) == rom_model.fail_mask && apb_get("FAIL_MASK_ROM_TESTED", word
        ) == rom_model.tested, $sformatf(
        "%s: FAIL_MASK 0x%08h, expected fail_mask 0x%04h rom_tested 0x%04h",
        label,
        word,
        rom_model.fail_mask,
        rom_model.tested
        ));
endtask

// One complete run through the WSP with every check
task automatic rom_run(input string label, input kz_setup_t setup, output kz_status_t status,
                       input logic [KZ_ERR_W-1:0] extra_errors = '0);
  /* verilator no_inline_task */
  kz_record_t records[$];
  rom_start(setup);
  rom_finish(setup, records, status);
  rom_check(label, status, records, extra_errors);
  if (!rom_model.aborted && !rom_model.stopped && !setup.spare_region) rom_check_pins(label);
  rom_check_apb_tested(label);
  $display("%t %s: run_cycles=%0d sessions=%0d fail_mask=0x%04h rom_tested=0x%04h go=%b",
           $realtime, label, status.run_cycles, status.session_count, status.fail_mask,
           status.rom_tested, status.go);
endtask

// =============================================================================
// Model self-check, no design run
// =============================================================================
task automatic rom_model_selftest();
  /* verilator no_inline_task */
  kz_rom_sig_t            state;
  kz_rom_word_t           words        [$];
  kz_rom_sig_t            steps        [4];
  kz_rom_word_t           inputs       [4];
  logic [KZ_NUM_MEMS-1:0] planned      [$];
  int unsigned            passes       [$];
  kz_rom_fault_t          faults       [6];
  kz_rom_sig_t            plain;
  kz_mem_cfg_t            cfg;
  int unsigned            mem;

  // Four reads of a 32-bit ROM, the example of the MISR section
  inputs = '{32'h8000_0001, 32'h4000_0002, 32'h0123_4567, 32'hFEDC_BA98};
  steps  = '{32'h8000_0001, 32'h4040_0007, 32'h81A3_4569, 32'hFDDA_304D};
  state  = '0;
  foreach (inputs[i]) begin
    state = kz_rom_misr_step(state, 32, inputs[i]);
    check(state == steps[i], $sformatf(
          "MISR example read %0d: 0x%08h, expected 0x%08h", i, state, steps[i]));
  end

  // 64 words of 8 bits holding their address
  for (int unsigned a = 0; a < 64; a++) words.push_back(kz_rom_word_t'(a));
  plain = kz_rom_plain_signature(words, 32);
  check(plain == 72'h6398_14A4, $sformatf("64-word example 0x%0h, expected 0x639814A4", plain));

  // Both images against the constant of the signature script
  foreach (rom_model.load_errors[i]) error(rom_model.load_errors[i]);
  for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
    if (!rom_roms[m]) continue;
    check(rom_model.fault_free(m) == kz_rom_pkg::KZ_PNR_ROM_SIG[m], $sformatf(
          "mem %0d: model signature 0x%018h, KZ_PNR_ROM_SIG 0x%018h",
          m,
          rom_model.fault_free(
              m
          ),
          kz_rom_pkg::KZ_PNR_ROM_SIG[m]
          ));
    check(ROM_SIG[m] == kz_rom_pkg::KZ_PNR_ROM_SIG[m], $sformatf(
          "mem %0d: the testbench passes ROM_SIG 0x%018h", m, ROM_SIG[m]));
    $display("mem %0d: %0d words, signature 0x%0h", m, rom_model.depth(m), rom_model.fault_free(m));
  end

  // ROMs follow the RAM passes, and the cap splits them by weight
  kz_ref_plan_port_sessions(MEM_CFG, '1, KZ_DEFAULT_BUDGET, 1'b0, planned, passes);
  check(
      planned.size() == 3 && passes[2] == KZ_REF_ROM_PASS && planned[2] == rom_roms &&
          passes[1] == 1 && (planned[0] & rom_roms) == '0,
      $sformatf("plan of the whole cluster: %0d sessions, last 0x%04h", planned.size(), planned[$]
      ));
  kz_ref_plan_port_sessions(MEM_CFG, rom_roms, RomTightBudget, 1'b0, planned, passes);
  check(
      planned.size() == 2 && planned[0] == KZ_NUM_MEMS'(1) << rom_small &&
          planned[1] == KZ_NUM_MEMS'(1) << rom_large,
      $sformatf("plan of the ROMs with cap %0d: %0d sessions", RomTightBudget, planned.size()));
  kz_ref_plan_port_sessions(MEM_CFG, rom_roms, RomPairBudget, 1'b1, planned, passes);
  check(planned.size() == 1 && planned[0] == rom_roms, $sformatf(
        "plan of the ROMs with cap %0d and companions: %0d sessions", RomPairBudget, planned.size()
        ));
  kz_ref_plan_port_sessions(MEM_CFG, rom_roms, RomPairBudget - 1, 1'b0, planned, passes);
  check(planned.size() == 2, $sformatf(
        "plan of the ROMs with cap %0d: %0d sessions", RomPairBudget - 1, planned.size()));

  // Every fault class changes the signature of its ROM
  faults = '{
      kz_rom_data_out(11, 1'b1),
      kz_rom_bit('h123, 7),
      kz_rom_alias('h40, 'h41),
      kz_rom_wired_or('h10, 'h11),
      kz_rom_no_word('h1FF),
      kz_rom_slow('h100)
  };
  foreach (faults[f]) begin
    mem = (f % 2 == 0) ? rom_small : rom_large;
    rom_model.clear_faults();
    rom_model.add_fault(mem, faults[f]);
    rom_expect_detected(kz_rom_fault_str(faults[f]), mem);
  end

  // Read values of the fault classes by hand
  cfg = MEM_CFG[rom_small];
  rom_model.clear_faults();
  rom_model.add_fault(rom_small, kz_rom_alias(5, 6));
  check(rom_model.read(rom_small, 5) == rom_model.images[rom_small][6], "alias read");
  rom_model.clear_faults();
  rom_model.add_fault(rom_small, kz_rom_wired_or(5, 6));
  check(rom_model.read(rom_small, 5
        ) == (rom_model.images[rom_small][5] | rom_model.images[rom_small][6]), "wired-OR read");
  rom_model.clear_faults();
  rom_model.add_fault(rom_small, kz_rom_no_word(5));
  check(rom_model.read(rom_small, 5) == '0, "read of a word that is not selected");
  rom_model.clear_faults();
  rom_model.add_fault(rom_small, kz_rom_slow(5));
  void'(rom_model.read(rom_small, 4));
  check(rom_model.read(rom_small, 5) == rom_model.images[rom_small][4], "slow read");
  rom_model.clear_faults();
  rom_model.add_fault(rom_small, kz_rom_bit(5, cfg.width - 1));
  check(rom_model.read(rom_small, 5
        ) == (rom_model.images[rom_small][5] ^ (kz_rom_word_t'(1) << (cfg.width - 1))),
        "bit fault read");
  rom_model.clear_faults();
  rom_model.add_fault(rom_small, kz_rom_data_out(0, 1'b1));
  check(rom_model.read(rom_small, 5) == (rom_model.images[rom_small][5] | 1), "data-out read");
  rom_model.clear_faults();
endtask

// =============================================================================
// Fault-free ROMs, both in one ROM session
// =============================================================================
// Memory 9 (512 words, latency 2) and memory 11 (4,096 words, latency 1)
// share the session, so memory 9 idles past word 511 in each element. The
// tested bits must be visible at most 12 cycles after the last read is
// issued, which FAIL_MASK is polled for from the start of the session.
task automatic rom_only_pass();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  kz_record_t      records[$];
  apb_word_t       word;
  longint          seen_at;
  longint          last_read;
  longint unsigned limit;
  longint unsigned start;

  u_apb.set_gap(0, 0);
  setup = rom_setup(rom_roms);
  rom_start(setup);
  check(rom_model.rom_sessions.size() == 1 && march_model.sessions.size() == 1,
        "the model plans more than one session for the two ROMs");
  rom_wait_reads("tested bits", rom_large, 2 * rom_model.depth(rom_large) - 64);
  seen_at = -1;
  start   = clk_cycles;
  while (seen_at < 0) begin
    apb_load("tested bits", apb_reg("FAIL_MASK"), word);
    if (apb_get("FAIL_MASK_ROM_TESTED", word) == rom_roms) begin
      seen_at = longint'(clk_cycles);
    end else if (clk_cycles - start > RomPollLimit) begin
      error(
          $sformatf(
          "tested bits 0x%04h after %0d cycles", apb_get("FAIL_MASK_ROM_TESTED", word), RomPollLimit
          ));
      break;
    end
  end
  rom_finish(setup, records, status);
  rom_check("both ROMs", status, records);
  rom_check_pins("both ROMs");

  // The bits are due 8 cycles after the last read reaches the pins. A read
  // returns its first access cycle, up to 5 cycles before it ends, and the
  // reads follow each other every 3 cycles.
  last_read = longint'(rom_pins[rom_large][$].cycle);
  if (seen_at >= 0) begin
    $display("%t tested bits read %0d cycles after the last read at the pins", $realtime,
             seen_at - last_read);
    check(seen_at - last_read <= longint'(KZ_ROM_RESULT_LAT) - longint'(RomPinLead) + 6, $sformatf(
          "tested bits read %0d cycles after the last read at the pins", seen_at - last_read));
  end
  limit = 2 * rom_model.rom_session_depths[0] + KZ_ROM_RUN_SLACK;
  check(longint'(status.run_cycles) <= longint'(limit), $sformatf(
        "run_cycles %0d above 2n + 40 = %0d", status.run_cycles, limit));
  check(status.go && status.rom_session && status.session_count == 1, $sformatf(
        "ROM-only run: %s rom_session=%b", kz_status_str(status), status.rom_session));
  rom_check_apb_tested("both ROMs");
  u_apb.set_gap(0, ApbGapMax);
endtask

// =============================================================================
// Signature readout through KZ_ROM_SIG and ROM_SIG
// =============================================================================
task automatic rom_sig_readout();
  /* verilator no_inline_task */
  kz_setup_t      setup;
  kz_status_t     status;
  kz_rom_sig_dr_t dr;
  apb_word_t      sel;
  kz_rom_sig_t    signature;

  // Before any run the ROMs read valid 0, and a RAM reads all zero
  rom_check_readout("before a run", RomQuietMem);
  rom_check_readout("before a run", rom_small);

  setup = rom_setup(rom_roms);
  rom_run("readout run", setup, status);
  for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
    if (!rom_roms[m]) continue;
    check(rom_model.signature[m] == rom_model.fault_free(m
          ) && rom_model.signature[m] == kz_rom_pkg::KZ_PNR_ROM_SIG[m], $sformatf(
          "mem %0d: model 0x%018h, fault-free 0x%018h, KZ_PNR_ROM_SIG 0x%018h",
          m,
          rom_model.signature[m],
          rom_model.fault_free(
              m
          ),
          kz_rom_pkg::KZ_PNR_ROM_SIG[m]
          ));
    rom_check_readout("after the run", m);
  end
  rom_check_readout("after the run", RomQuietMem);

  // Each port keeps its own selection
  rom_apb_sig("own selection", rom_large, sel, signature);
  rom_wsp_sig("own selection", rom_small, dr);
  apb_load("own selection", apb_reg("ROM_SIG_SEL"), sel);
  check(apb_get("ROM_SIG_SEL_INDEX", sel) == rom_large, $sformatf(
        "ROM_SIG_SEL index %0d after a KZ_ROM_SIG selection of %0d",
        apb_get(
            "ROM_SIG_SEL_INDEX", sel
        ),
        rom_small
        ));
  u_wsp.idle(RomSelectAge);
  rom_wsp_sig("own selection", rom_small, dr, 1'b0);
  check(int'(dr.index) == rom_small && dr.signature == kz_rom_pkg::KZ_PNR_ROM_SIG[rom_small],
        $sformatf("KZ_ROM_SIG index %0d after an APB selection of %0d", dr.index, rom_large));

  // A run without the ROMs keeps their tested bits and signatures
  setup = rom_setup(KZ_NUM_MEMS'(1) << RomQuietMem);
  rom_run("RAM run", setup, status);
  check(status.rom_tested == rom_roms, $sformatf(
        "rom_tested 0x%04h after a run without ROMs", status.rom_tested));
  rom_check_readout("after a RAM run", rom_small);
  rom_check_readout("after a RAM run", rom_large);
endtask

// =============================================================================
// One fault class on one ROM
// =============================================================================
task automatic rom_fault(input string kind);
  /* verilator no_inline_task */
  kz_setup_t     setup;
  kz_status_t    status;
  kz_rom_fault_t fault;
  int unsigned   mem;
  case (kind)
    "data_out": begin
      mem   = rom_small;
      fault = kz_rom_data_out(MEM_CFG[mem].width - 1, 1'b1);
    end
    "bit": begin
      mem   = rom_large;
      fault = kz_rom_bit('h123, 7);
    end
    "alias": begin
      mem   = rom_small;
      fault = kz_rom_alias('h40, 'h41);
    end
    "wired_or": begin
      mem   = rom_large;
      fault = kz_rom_wired_or('h10, 'h11);
    end
    "no_word": begin
      mem   = rom_large;
      fault = kz_rom_no_word(rom_model.depth(rom_large) - 1);
    end
    default: begin
      mem   = rom_small;
      fault = kz_rom_slow('h100);
    end
  endcase
  rom_add_fault(mem, fault);
  rom_expect_detected(kind, mem);

  setup = rom_setup(rom_roms);
  rom_run($sformatf("%s on mem %0d", kz_rom_fault_str(fault), mem), setup, status);
  check(
      status.fail_mask == KZ_NUM_MEMS'(1) << mem && !status.go && !status.repairable &&
          status.rom_tested == rom_roms,
      $sformatf("%s: %s rom_tested=0x%04h", kind, kz_status_str(status), status.rom_tested));
  rom_check_readout(kind, rom_small);
  rom_check_readout(kind, rom_large);

  // The same ROM passes again without the fault
  rom_clear_faults();
  rom_run($sformatf("mem %0d without the fault", mem), setup, status);
  check(status.go && status.fail_mask == '0, $sformatf("%s removed: %s", kind, kz_status_str(status)
        ));
endtask

// =============================================================================
// A mask of RAMs and ROMs
// =============================================================================
// March C- on the whole cluster with a stuck cell in a RAM and a wrong bit
// in a ROM. KZ_STATUS is read during the RAM sessions and during the ROM
// session to see rom_session follow session.
task automatic rom_mixed_mask();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  kz_status_t during;
  kz_record_t records[$];
  bit         seen_ram;
  bit         seen_rom;

  march_add_fault(RomRamMem, kz_stuck_at(kz_cell(1'b0, RomStuckAddr, RomStuckBit), 1'b1));
  rom_add_fault(rom_large, kz_rom_bit('h777, 2));
  setup = rom_setup('1);
  rom_start(setup);
  seen_ram = 1'b0;
  seen_rom = 1'b0;
  for (int unsigned polls = 0; polls < RomStatusPolls && !seen_rom; polls++) begin
    u_wsp.read_status(during);
    if (!during.busy && during.done) break;
    if (!during.busy) continue;
    if (during.session < rom_model.rom_session_index[0]) begin
      seen_ram = 1'b1;
      check(!during.rom_session, $sformatf("rom_session 1 in RAM session %0d", during.session));
    end else begin
      seen_rom = 1'b1;
      check(during.rom_session, $sformatf("rom_session 0 in ROM session %0d", during.session));
    end
  end
  check(seen_ram && seen_rom, $sformatf(
        "KZ_STATUS seen in a RAM session %b and in the ROM session %b", seen_ram, seen_rom));
  rom_finish(setup, records, status);
  rom_check("RAMs and ROMs", status, records);
  rom_check_pins("RAMs and ROMs");
  check(status.fail_mask == ((KZ_NUM_MEMS'(1) << RomRamMem) | (KZ_NUM_MEMS'(1) << rom_large)),
        $sformatf("fail_mask 0x%04h", status.fail_mask));
  rom_check_readout("RAMs and ROMs", rom_large);
  rom_check_apb_tested("RAMs and ROMs");
endtask

// =============================================================================
// Power budget across ROM sessions
// =============================================================================
task automatic rom_budget_split();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;

  // A cap of 4 splits the RAMs and puts each ROM in its own session
  setup        = rom_setup('1, 2);
  setup.budget = KZ_BUDGET_W'(RomTightBudget);
  rom_run("cap 4", setup, status);
  check(
      rom_model.rom_sessions.size() == 2 && rom_model.rom_sessions[0] ==
          KZ_NUM_MEMS'(1) << rom_small && rom_model.rom_sessions[1] ==
          KZ_NUM_MEMS'(1) << rom_large,
      "the model does not split the ROMs under cap 4");
  $display("%t cap 4: %0d sessions, ROM sessions %0d and %0d", $realtime, status.session_count,
           rom_model.rom_session_index[0], rom_model.rom_session_index[1]);

  // A cap of 5 still splits them, and 6 joins them
  setup        = rom_setup(rom_roms);
  setup.budget = KZ_BUDGET_W'(RomPairBudget - 1);
  rom_run("cap 5", setup, status);
  check(status.session_count == 2, $sformatf("cap 5: %0d sessions", status.session_count));
  setup.budget = KZ_BUDGET_W'(RomPairBudget);
  rom_run("cap 6", setup, status);
  check(status.session_count == 1, $sformatf("cap 6: %0d sessions", status.session_count));
endtask

// =============================================================================
// Abort and WS_EXTEST in a ROM session
// =============================================================================
// The run holds a failing RAM and a failing ROM, so the RAM verdicts of the
// earlier sessions must stay and the ROM must make no compare.
task automatic rom_end_in_session(input bit extest, input bit ring = 1'b0);
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  kz_record_t      records[$];
  apb_word_t       word;
  longint unsigned arrival;
  string           label;

  label = !extest ? "abort in the ROM session" :
      ring ? "WS_INTEST_RING in the ROM session" : "WS_EXTEST in the ROM session";
  march_add_fault(RomRamMem, kz_stuck_at(kz_cell(1'b0, RomStuckAddr, RomStuckBit), 1'b1));
  rom_add_fault(rom_large, kz_rom_bit('h10, 0));
  setup = rom_setup((KZ_NUM_MEMS'(1) << RomRamMem) | rom_roms);
  rom_start(setup);
  rom_wait_reads(label, rom_large, RomAbortReads);

  if (extest) begin
    kz_func_state.serial = 1'b1;
    u_wsp.wir1(ring ? KZ_WIR_INTEST_RING : KZ_WIR_EXTEST);
    arrival = clk_cycles + RomCrossing;
  end else begin
    apb_store(label, apb_reg("CTRL"), apb_ctrl('0, 0, "ABORT"));
    arrival = clk_cycles;
  end
  wait_clk(KZ_ROM_ABORT_END);
  check(longint'(rom_pins[rom_large][$].cycle) <= longint'(arrival + RomPinLead + RomStopSlack),
        $sformatf(
        "%s: last ROM read at cycle %0d, the end arrived by %0d",
        label,
        rom_pins[rom_large][$].cycle,
        arrival
        ));
  apb_read_status(label, word);
  check(!apb_flag("STATUS_BUSY", word) && apb_flag("STATUS_ABORTED", word), $sformatf(
        "%s: STATUS 0x%08h 40 cycles after the end arrived", label, word));

  // Ring test makes an access at every UpdateWR, also that of the next WIR
  // load, which is no ROM session read
  if (ring) rom_watching = 1'b0;
  if (extest) begin
    u_wsp.wir1(KZ_WIR_STATUS);
    u_wsp.idle(RomWbrSettle);
    kz_func_state.serial = 1'b0;
  end
  rom_model.end_in_session(rom_model.rom_session_index[0]);
  rom_finish(setup, records, status);
  rom_check(label, status, records, extest ? KZ_ERR_W'(1) << KZ_ERR_SERIAL_ABORT : '0);
  check(rom_pins[rom_large].size() < 2 * rom_model.depth(rom_large), $sformatf(
        "%s: the ROM session made all its reads", label));
  check(status.rom_tested == '0 && (status.fail_mask & rom_roms) == '0 && status.content_lost == '0,
        $sformatf(
        "%s: rom_tested 0x%04h fail_mask 0x%04h content_lost 0x%04h",
        label,
        status.rom_tested,
        status.fail_mask,
        status.content_lost
        ));
  check(status.fail_mask[RomRamMem], $sformatf("%s: the RAM verdict was lost", label));
  rom_check_session(label, status, rom_model.rom_session_index[0], 1'b1);
  rom_note_early_end();
  rom_check_readout(label, rom_large);
  rom_check_apb_tested(label);
endtask

// =============================================================================
// rst_ni in a ROM session
// =============================================================================
// A complete run first leaves tested bits, signatures and both selections
// set. rst_ni in the next run's ROM session clears them. The first APB
// transfer that is accepted reads ROM_SIG_SEL, and a system read of memory
// 9 held through the reset reaches the ROM in the first cycle it is free.
task automatic rom_rst_session();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  kz_rom_sig_dr_t  dr;
  apb_word_t       sel;
  apb_word_t       word;
  kz_rom_sig_t     signature;
  logic            slverr;
  longint unsigned asserted;
  longint unsigned released;
  longint unsigned ready_edge;
  int unsigned     reads_before;
  int unsigned     address;

  setup = rom_setup(rom_roms);
  rom_run("before the reset", setup, status);
  rom_wsp_sig("before the reset", rom_large, dr);
  rom_apb_sig("before the reset", rom_small, sel, signature);
  check(apb_flag("ROM_SIG_SEL_VALID", sel) && dr.valid, "no valid signature before the reset");

  rom_start(setup);
  rom_wait_reads("rst_ni", rom_large, RomAbortReads);
  address = 'h55;
  u_apb.set_gap(1, 1);
  fork
    apb_reset_core(asserted, released);
    begin
      @(negedge clk_i);
      u_sys.requests[rom_small]      = '0;
      u_sys.requests[rom_small].ce   = 1'b1;
      u_sys.requests[rom_small].addr = KZ_ADDR_W'(address);
      ->u_sys.requests_changed;
    end
  join

  // Count from the release, because the session read at the edge of the last
  // poll can be counted before or after that poll returns
  reads_before = mem_reads[rom_small];
  rom_watching = 1'b0;
  kz_op_check.armed = 1'b0;
  apb_transfer(1'b0, apb_reg("ROM_SIG_SEL"), '0, sel, slverr);
  check(slverr === 1'b0 && sel == '0, $sformatf(
        "first APB read after rst_ni: ROM_SIG_SEL 0x%08h PSLVERR=%b", sel, slverr));
  u_apb.set_gap(0, ApbGapMax);
  wait_repair_load("rst_ni in the ROM session", released, ready_edge);
  @(negedge clk_i);
  @(negedge clk_i);
  u_sys.requests[rom_small] = '0;
  ->u_sys.requests_changed;
  wait_clk(4);
  check(mem_reads[rom_small] - reads_before == 1, $sformatf(
        "%0d reads reached memory %0d after the release, expected exactly 1",
        mem_reads[rom_small] - reads_before,
        rom_small
        ));
  check(sys_rdata[rom_small] == KZ_DATA_W'(rom_model.images[rom_small][address]), $sformatf(
        "first read after rst_ni returned 0x%0h, the image holds 0x%0h",
        sys_rdata[rom_small],
        rom_model.images[rom_small][address]
        ));

  // Everything of the ROMs is cleared
  rom_model.reset();
  march_model.reset();
  march_owned               = '0;
  kz_func_state.owned       = '0;
  kz_func_state.owned_known = 1'b1;
  apb_load("after rst_ni", apb_reg("FAIL_MASK"), word);
  check(word == '0, $sformatf("FAIL_MASK 0x%08h after rst_ni", word));
  u_wsp.idle(KZ_TB_STATUS_AGE + 2);
  rom_wsp_sig("after rst_ni", 0, dr, 1'b0);
  check(dr.index == '0 && !dr.valid && !dr.rom, $sformatf(
        "KZ_ROM_SIG after rst_ni: index %0d valid %b rom %b", dr.index, dr.valid, dr.rom));
  u_wsp.read_status(status);
  check(status.rom_tested == '0 && !status.busy && !status.done && status.owned == '0, $sformatf(
        "status after rst_ni: %s rom_tested=0x%04h", kz_status_str(status), status.rom_tested));
  rom_check_session("after rst_ni", status, 0, 1'b0);
  rom_check_readout("after rst_ni", rom_small);
  rom_check_readout("after rst_ni", rom_large);

  // A new run compares again
  rom_run("after rst_ni", setup, status);
endtask

// =============================================================================
// wrstn_i in a ROM session
// =============================================================================
// The session goes on and compares. The first WSP access after the reset
// loads KZ_ROM_SIG, whose selection was kept.
task automatic rom_wrstn_session();
  /* verilator no_inline_task */
  kz_setup_t      setup;
  kz_status_t     status;
  kz_record_t     records[$];
  kz_rom_sig_dr_t dr;
  logic [KZ_WIR_W-1:0] codes[];
  kz_scan_t       captured;

  rom_wsp_sig("before the run", rom_large, dr);
  setup = rom_setup(rom_roms);
  rom_start(setup);
  rom_wait_reads("wrstn_i", rom_large, RomAbortReads);
  u_wsp.pulse_wrstn(3);
  u_wsp.idle(RomResetEdges);
  codes    = new[1];
  codes[0] = KZ_WIR_ROM_SIG;
  u_wsp.wir_raw(codes, captured);
  check(captured[KZ_WIR_W-1:0] === KZ_WIR_CAPTURE, $sformatf(
        "WIR captured %b in the first cycle after wrstn_i", captured[KZ_WIR_W-1:0]));
  u_wsp.idle(KZ_TB_STATUS_AGE + 2);
  rom_wsp_sig("after wrstn_i", rom_large, dr, 1'b0);
  check(int'(dr.index) == rom_large && dr.rom, $sformatf(
        "KZ_ROM_SIG after wrstn_i: index %0d rom %b, expected the kept selection %0d",
        dr.index,
        dr.rom,
        rom_large
        ));
  rom_finish(setup, records, status);
  rom_check("wrstn_i in the ROM session", status, records);
  rom_check_pins("wrstn_i in the ROM session");
  check(status.go && status.rom_tested == rom_roms, $sformatf(
        "after wrstn_i: %s rom_tested=0x%04h", kz_status_str(status), status.rom_tested));
  rom_check_readout("after wrstn_i", rom_large);
endtask

// =============================================================================
// Functional transparency of a ROM port under serial activity
// =============================================================================
// The ROMs stay in function while the WSP selects and captures KZ_ROM_SIG,
// reads KZ_STATUS and runs a RAM. Random reads and directed requests with
// WE and write data set reach the ROM as reads, and the system sees the
// image word.
task automatic rom_func_transparency();
  /* verilator no_inline_task */
  kz_setup_t            setup;
  kz_status_t           status;
  kz_record_t           records[$];
  kz_rom_sig_dr_t       dr;
  logic [KZ_DATA_W-1:0] data;
  int unsigned          addr;
  int unsigned          mem;
  int unsigned          reads_before[KZ_NUM_MEMS];

  foreach (reads_before[m]) reads_before[m] = mem_reads[m];
  u_sys.start_random(rom_roms);
  for (int unsigned round = 0; round < RomTrafficRuns; round++) begin
    setup = rom_setup(KZ_NUM_MEMS'(1) << RomQuietMem, 2);
    rom_start(setup);
    rom_wsp_sig("traffic", round % 2 == 0 ? rom_small : rom_large, dr);
    u_wsp.read_status(status);
    u_wsp.write_setup(setup);
    rom_finish(setup, records, status);
    check(status.go && status.owned == (KZ_NUM_MEMS'(1) << RomQuietMem), $sformatf(
          "RAM run beside ROM traffic: %s", kz_status_str(status)));
    check(lock[rom_small] === 1'b0 && lock[rom_large] === 1'b0, "a ROM is locked");
  end
  u_sys.stop_random();

  // Directed reads, with WE and write data set on half of them
  for (int unsigned i = 0; i < 64; i++) begin
    mem  = (i % 2 == 0) ? rom_small : rom_large;
    addr = $urandom_range(rom_model.depth(mem) - 1);
    if (i % 4 < 2) begin
      u_sys.sys_read(mem, addr, data);
    end else begin
      u_sys.sys_write(mem, addr, KZ_DATA_W'({$urandom(), $urandom(), $urandom()}), '1);
      repeat (int'(MEM_CFG[mem].read_latency) - 1) @(negedge clk_i);
      data = sys_rdata[mem];
    end
    check(data == KZ_DATA_W'(rom_model.images[mem][addr]), $sformatf(
          "system read of mem %0d word 0x%0h gave 0x%0h, the image holds 0x%0h",
          mem,
          addr,
          data,
          rom_model.images[mem][addr]
          ));
  end
  check(
      mem_reads[rom_small] > reads_before[rom_small] &&
          mem_reads[rom_large] > reads_before[rom_large],
      "the ROMs saw no system read");
  check(mem_writes[rom_small] == 0 && mem_writes[rom_large] == 0, "a ROM was written");
endtask

// =============================================================================
// No record or counter change from a ROM
// =============================================================================
// A failing ROM in record mode with stop on the first fail: no record, no
// count, no stop. Then a failing RAM beside it is counted alone.
task automatic rom_no_records();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;

  rom_add_fault(rom_small, kz_rom_bit('h20, 1));
  setup           = rom_setup((KZ_NUM_MEMS'(1) << RomQuietMem) | rom_roms);
  setup.stop_mode = KZ_STOP_FIRST;
  rom_run("failing ROM, stop on first", setup, status);
  check(
      !status.stopped && status.fail_mask == KZ_NUM_MEMS'(1) << rom_small &&
          status.fail_count[rom_small] == '0 && status.frozen_cycles == '0,
      $sformatf("failing ROM: %s", kz_status_str(status)));

  march_add_fault(RomRamMem, kz_stuck_at(kz_cell(1'b0, RomStuckAddr, RomStuckBit), 1'b0));
  setup = rom_setup((KZ_NUM_MEMS'(1) << RomRamMem) | rom_roms);
  rom_run("failing RAM and ROM", setup, status);
  check(
      status.fail_count[rom_small] == '0 && status.fail_count[rom_large] == '0 &&
          status.fail_count[RomRamMem] != '0,
      $sformatf("failing RAM and ROM: %s", kz_status_str(status)));
endtask

// =============================================================================
// Transparent run with ROMs
// =============================================================================
// The ROM session follows the test pass of the last RAM session, with no
// prediction pass, and content_risk_o stays low while a ROM reads. An abort
// in the ROM session stops issue at once without abort_pending, and the
// RAMs keep the content the test passes restored.
task automatic rom_transparent(input bit abort);
  /* verilator no_inline_task */
  kz_setup_t              setup;
  kz_status_t             status;
  logic [KZ_NUM_MEMS-1:0] rams;
  apb_word_t              word;
  longint unsigned        arrival;

  tm_begin();
  tm_model.power_budget = KZ_DEFAULT_BUDGET;
  rams                  = (KZ_NUM_MEMS'(1) << RomQuietMem) | (KZ_NUM_MEMS'(1) << RomRamMem);
  tm_fill(rams);
  setup             = march_setup(rams | rom_roms, 1, 4'b0000, 1'b0);
  setup.transparent = 1'b1;
  rom_model.run_transparent(tm_model, setup);
  check(!tm_model.refused, "the transparent model refuses the setup");
  rom_watch();
  kz_func_state.owned_known = 1'b0;
  kz_func_state.run_mask    = setup.mem_mask | march_owned;
  u_wsp.write_setup(setup);
  u_wsp.run_cmd(KZ_CMD_RUN);

  // An abort in the ROM session is not deferred, because nothing needs to
  // be restored there
  if (abort) begin
    rom_wait_reads("transparent abort", rom_large, RomAbortReads);
    apb_store("transparent abort", apb_reg("CTRL"), apb_ctrl('0, 0, "ABORT"));
    arrival = clk_cycles;
    apb_read_status("transparent abort", word);
    check(!apb_flag("STATUS_ABORT_PENDING", word), $sformatf(
          "abort_pending set by an abort in the ROM session, STATUS 0x%08h", word));
    wait_clk(KZ_ROM_ABORT_END);
    check(longint'(rom_pins[rom_large][$].cycle) <= longint'(arrival + RomPinLead + RomStopSlack),
          $sformatf(
          "transparent abort: last ROM read at cycle %0d, the abort arrived by %0d",
          rom_pins[rom_large][$].cycle,
          arrival
          ));
    apb_read_status("transparent abort", word);
    check(!apb_flag("STATUS_BUSY", word) && apb_flag("STATUS_ABORTED", word), $sformatf(
          "transparent abort: STATUS 0x%08h 40 cycles after the abort arrived", word));
    rom_model.end_in_session(rom_model.rom_session_index[0]);
  end
  tm_wait_done("transparent with ROMs", tm_model.run_limit() + TmDoneMargin, status);
  rom_watching              = 1'b0;
  march_owned               = march_owned | setup.mem_mask;
  kz_func_state.run_mask    = '0;
  kz_func_state.owned       = march_owned;
  kz_func_state.owned_known = 1'b1;

  check(
      !status.busy && status.done && status.transparent && status.go == rom_model.go &&
          status.aborted == abort && !status.abort_pending && status.fail_mask == rom_model.fail_mask && status.rom_tested == rom_model.tested &&
          status.rom_session && status.content_lost == '0,
      $sformatf(
      "transparent with ROMs: %s rom_tested=0x%04h go expected %b",
      kz_status_str(
          status
      ),
      status.rom_tested,
      rom_model.go
      ));
  check(abort || longint'(status.run_cycles) <= longint'(tm_model.run_limit()), $sformatf(
        "transparent with ROMs: run_cycles %0d above %0d", status.run_cycles, tm_model.run_limit()
        ));
  check(int'(status.session_count) == tm_model.sessions.size(), $sformatf(
        "transparent with ROMs: %0d sessions, expected %0d",
        status.session_count,
        tm_model.sessions.size()
        ));
  check(rom_risk_reads == 0, $sformatf("content_risk_o high during %0d ROM reads", rom_risk_reads));
  if (!abort) rom_check_pins("transparent with ROMs");
  else rom_note_early_end();
  tm_check_content(rams, "transparent with ROMs");
  rom_check_readout("transparent with ROMs", rom_small);
  rom_check_readout("transparent with ROMs", rom_large);
endtask

// =============================================================================
// The SWAP ROM, whose scramble shapes no address
// =============================================================================
// Memory 11 alone with fast-row order and every background set, which play
// no part in a ROM session
task automatic rom_swap_scramble();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;

  check(MEM_CFG[rom_large].scramble == KZ_SCRAMBLE_SWAP, "memory 11 is not the SWAP ROM");
  setup        = march_setup(KZ_NUM_MEMS'(1) << rom_large, 1, 4'b1111);
  setup.order  = KZ_ORDER_FAST_ROW;
  rom_run("SWAP ROM", setup, status);
  check(status.go && status.rom_tested == KZ_NUM_MEMS'(1) << rom_large, $sformatf(
        "SWAP ROM: %s", kz_status_str(status)));
  rom_check_readout("SWAP ROM", rom_large);
  check(rom_model.signature[rom_large] == kz_rom_pkg::KZ_PNR_ROM_SIG[rom_large], $sformatf(
        "SWAP ROM: model signature 0x%0h", rom_model.signature[rom_large]));
endtask

// =============================================================================
// 2n + 40 for the 4,096-word ROM alone
// =============================================================================
task automatic rom_target_4096();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  longint unsigned limit;

  setup = rom_setup(KZ_NUM_MEMS'(1) << rom_large);
  rom_run("4,096-word ROM", setup, status);
  limit = 2 * rom_model.depth(rom_large) + KZ_ROM_RUN_SLACK;
  $display("%t 4,096-word ROM alone: run_cycles %0d, 2n + 40 = %0d", $realtime, status.run_cycles,
           limit);
  march_target("rom_4096", status.run_cycles, limit);
endtask

// =============================================================================
// Design-review cases
// =============================================================================
// Stop on the nth fail, n being the last fail of the run, which comes from
// the last read of the RAM session. The stop is seen after the ROM session
// has started, so the ROMs make no compare although memory 11 fails.
task automatic rom_review_stop_last_read();
  /* verilator no_inline_task */
  kz_setup_t   setup;
  kz_status_t  status;
  int unsigned total;
  int unsigned last_addr;
  logic [KZ_SEQ_W-1:0] seq_before;

  last_addr = (1 << MEM_CFG[RomRamMem].depth_log2) - 1;
  march_add_fault(RomRamMem, kz_stuck_at(kz_cell(1'b0, last_addr, 0), 1'b1));
  rom_add_fault(rom_large, kz_rom_bit('h10, 0));
  setup = rom_setup((KZ_NUM_MEMS'(1) << RomRamMem) | rom_roms);
  seq_before = march_model.seq;
  march_model.run(setup);
  march_model.seq = seq_before;
  total = march_model.fail_count[RomRamMem];
  check(
      march_model.records.size() != 0 && march_model.records[$].addr == last_addr &&
          march_model.records[$].elem == 5,
      "the last fail is not the last read of the session");
  setup.stop_mode  = KZ_STOP_NTH;
  setup.stop_count = KZ_COUNT_W'(total);
  rom_run("stop on the last RAM read", setup, status);
  check(status.stopped && status.rom_tested == '0 && (status.fail_mask & rom_roms) == '0, $sformatf(
        "stop on the last RAM read: %s rom_tested=0x%04h", kz_status_str(status), status.rom_tested
        ));
  $display("%t stop on the last RAM read: %0d and %0d ROM reads after the stop", $realtime,
           rom_pins[rom_small].size(), rom_pins[rom_large].size());
  rom_check_few_reads("stop on the last RAM read", RomStopOps);
  rom_check_session("stop on the last RAM read", status, rom_model.rom_session_index[0], 1'b1);
  rom_note_early_end();
  rom_check_readout("stop on the last RAM read", rom_large);
endtask

// Stop on the first fail in the first of two RAM sessions: no later
// session starts and no ROM reads
task automatic rom_review_stopped_before();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;

  march_add_fault(RomRamMem, kz_stuck_at(kz_cell(1'b0, RomStuckAddr, RomStuckBit), 1'b1));
  setup           = rom_setup((KZ_NUM_MEMS'(1) << RomRamMem) | (KZ_NUM_MEMS'(1) << RomTwoPassMem) |
                              rom_roms);
  setup.stop_mode = KZ_STOP_FIRST;
  rom_run("stopped before the ROM sessions", setup, status);
  check(status.stopped && status.rom_tested == '0 && (status.fail_mask & rom_roms) == '0, $sformatf(
        "stopped before the ROM sessions: %s", kz_status_str(status)));
  rom_check_few_reads("stopped before the ROM sessions", 0);
  rom_note_early_end();
  rom_check_session("stopped before the ROM sessions", status, march_model.stop_point.session,
                    1'b0);
  check(status.fail_mask == march_model.fail_mask && status.fail_mask[RomRamMem], $sformatf(
        "stopped before the ROM sessions: RAM fail_mask 0x%04h, expected 0x%04h",
        status.fail_mask,
        march_model.fail_mask
        ));
  rom_check_readout("stopped before the ROM sessions", rom_small);
  rom_check_readout("stopped before the ROM sessions", rom_large);
endtask

// KZ_FUSE_PGM in a ROM session is refused and the OTP sees nothing
task automatic rom_fuse_pgm_refused();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  kz_record_t records[$];

  // A raw run gives a RAM without spare rows a valid solution, so that only
  // the busy run can refuse the burn
  setup     = rom_setup(KZ_NUM_MEMS'(1) << RomSolvedMem, 2);
  setup.raw = 1'b1;
  rom_run("raw run", setup, status);
  check(status.solution_valid[RomSolvedMem] && status.repairable_mask[RomSolvedMem], $sformatf(
        "raw run: mem %0d has no valid repairable solution", RomSolvedMem));

  setup = rom_setup(rom_roms);
  rom_start(setup);
  rom_wait_reads("KZ_FUSE_PGM", rom_large, RomAbortReads);
  u_otp.clear_log();
  u_wsp.post_scan(1'b1, KZ_WIR_FUSE_PGM, 1, kz_scan_t'(1), 1'b1, 1'b1, 1'b0);
  rom_finish(setup, records, status);
  rom_check("KZ_FUSE_PGM in the ROM session", status, records, KZ_ERR_W'(1) << KZ_ERR_FUSE_REFUSED);
  rom_check_pins("KZ_FUSE_PGM in the ROM session");
  u_wsp.idle(KZ_TB_STATUS_AGE);
  check(u_otp.log.size() == 0 && u_otp.reads == 0 && u_otp.programs == 0, $sformatf(
        "the OTP saw %0d accesses after KZ_FUSE_PGM in the ROM session", u_otp.log.size()));
  check(!status.fuse.pgm_busy && !status.fuse.pgm_done, $sformatf(
        "KZ_FUSE_PGM refused but fuse status pgm_busy=%b pgm_done=%b",
        status.fuse.pgm_busy,
        status.fuse.pgm_done
        ));
endtask

// =============================================================================
// Readout during a ROM session
// =============================================================================
// Whether the MISR of the first k reads of a ROM session equals value for
// some k up to count
function automatic bit rom_some_prefix(input int unsigned mem, input kz_rom_sig_t value,
                                       input int unsigned count);
  kz_rom_sig_t state;
  int unsigned width;
  int unsigned words;
  width = kz_rom_misr_width(MEM_CFG[mem]);
  words = rom_model.depth(mem);
  state = '0;
  for (int unsigned i = 0; i <= count && i <= 2 * words; i++) begin
    if (state == value) return 1'b1;
    if (i < 2 * words) begin
      state =
          kz_rom_misr_step(state, width, rom_model.read(mem, i < words ? i : 2 * words - 1 - i));
    end
  end
  return 1'b0;
endfunction

// A complete run leaves both ROMs valid. The next run clears valid at its
// acceptance, and until the compare both readouts show the MISR of the
// reads made so far.
task automatic rom_readout_in_session();
  /* verilator no_inline_task */
  kz_setup_t      setup;
  kz_status_t     status;
  kz_record_t     records[$];
  kz_rom_sig_dr_t dr;
  apb_word_t      sel;
  kz_rom_sig_t    signature;

  setup = rom_setup(rom_roms);
  rom_run("first run", setup, status);
  rom_check_readout("first run", rom_small);
  rom_check_readout("first run", rom_large);

  rom_start(setup);
  rom_wait_reads("in the session", rom_large, RomAbortReads);
  rom_apb_sig("in the session", rom_large, sel, signature);
  check(apb_flag("ROM_SIG_SEL_ROM", sel) && !apb_flag("ROM_SIG_SEL_VALID", sel) && rom_some_prefix(
        rom_large, signature, rom_pins[rom_large].size()), $sformatf(
        "ROM_SIG_SEL 0x%08h and ROM_SIG 0x%018h of mem %0d in its session after %0d reads",
        sel,
        signature,
        rom_large,
        rom_pins[rom_large].size()
        ));
  rom_wsp_sig("in the session", rom_small, dr);
  check(dr.rom && !dr.valid && rom_some_prefix(rom_small, dr.signature, rom_pins[rom_small].size()),
        $sformatf(
        "KZ_ROM_SIG of mem %0d in its session: valid %b signature 0x%018h after %0d reads",
        rom_small,
        dr.valid,
        dr.signature,
        rom_pins[rom_small].size()
        ));
  check(rom_pins[rom_large].size() < 2 * rom_model.depth(rom_large),
        "the ROM session ended before the readout in it");

  rom_finish(setup, records, status);
  rom_check("after the readout in the session", status, records);
  rom_check_pins("after the readout in the session");
  rom_check_readout("after the session", rom_small);
  rom_check_readout("after the session", rom_large);
endtask

// =============================================================================
// Spare-region run with ROMs
// =============================================================================
// Memory 1 visits its spare row. The ROMs issue no read and make no compare,
// so the tested bits and signatures of the run before are cleared.
task automatic rom_spare_region();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;

  setup = rom_setup(rom_roms);
  rom_run("before the spare-region run", setup, status);

  setup              = rom_setup((KZ_NUM_MEMS'(1) << RomSpareMem) | rom_roms);
  setup.spare_region = 1'b1;
  rom_run("spare-region run", setup, status);
  check(status.go && status.rom_tested == '0 && (status.fail_mask & rom_roms) == '0, $sformatf(
        "spare-region run: %s rom_tested=0x%04h", kz_status_str(status), status.rom_tested));
  rom_check_few_reads("spare-region run", 0);
  rom_note_early_end();
  rom_check_readout("spare-region run", rom_small);
  rom_check_readout("spare-region run", rom_large);
endtask

// =============================================================================
// Abort in the gap before the ROM session
// =============================================================================
// Memory 0 and both ROMs, the abort placed around P, the cycle in which the
// last RAM op drives the pins. An arrival in P-5 to P lets every RAM op
// through and no ROM read, and one in P+1, the issue cycle of the first ROM
// read, lets exactly that read through. The status names the ROM session
// from P-2 on.
task automatic rom_abort_gap();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  kz_record_t      records[$];
  longint unsigned ram_span;
  longint unsigned planned;
  longint unsigned arrival;
  longint unsigned start;
  int unsigned     reads;
  int unsigned     ram_ops;
  bit              named_rom;
  string           label;

  // The abort must reach the bus in the planned cycle, without random idle
  // cycles before its setup phase
  u_apb.set_gap(0, 0);
  setup = rom_setup((KZ_NUM_MEMS'(1) << RomQuietMem) | rom_roms);
  rom_run("gap measure", setup, status);
  ram_ops  = rom_pins[RomQuietMem].size();
  ram_span = rom_pins[RomQuietMem][$].cycle - rom_pins[RomQuietMem][0].cycle;

  for (int delta = RomGapFirst; delta <= RomGapLast; delta++) begin
    label = $sformatf("abort at P%s%0d", delta < 0 ? "" : "+", delta);
    rom_start(setup);
    start = clk_cycles;
    while (rom_pins[RomQuietMem].size() == 0 && clk_cycles - start < RomPollLimit) begin
      @(posedge clk_i);
    end
    if (rom_pins[RomQuietMem].size() == 0) begin
      error($sformatf("%s: memory %0d made no access", label, RomQuietMem));
      return;
    end
    planned = longint'(rom_pins[RomQuietMem][0].cycle + ram_span) + delta;
    gap_wait_until(label, planned);
    gap_apb_command(label, apb_ctrl('0, 0, "ABORT"), arrival);
    check(arrival == planned, $sformatf(
          "%s: abort in cycle %0d, planned for %0d", label, arrival, planned));
    rom_model.end_in_session(rom_model.rom_session_index[0]);
    rom_finish(setup, records, status);
    wait_clk(RomGapQuiet);
    rom_check(label, status, records);

    // Every RAM op, and a ROM read only when issued in the arrival cycle
    reads = (delta > 0) ? 1 : 0;
    check(rom_pins[RomQuietMem].size() == ram_ops, $sformatf(
          "%s: memory %0d made %0d accesses", label, RomQuietMem, rom_pins[RomQuietMem].size()));
    check(rom_pins[rom_small].size() == reads && rom_pins[rom_large].size() == reads, $sformatf(
          "%s: %0d and %0d ROM reads, expected %0d",
          label,
          rom_pins[rom_small].size(),
          rom_pins[rom_large].size(),
          reads
          ));
    named_rom = delta >= RomGapRomFrom;
    rom_check_session(label, status, named_rom ? rom_model.rom_session_index[0] : 0, named_rom);
    check(status.rom_tested == '0 && (status.fail_mask & rom_roms) == '0, $sformatf(
          "%s: rom_tested 0x%04h fail_mask 0x%04h", label, status.rom_tested, status.fail_mask));
    rom_note_early_end();
    rom_check_readout(label, rom_small);
    rom_check_readout(label, rom_large);
  end
  u_apb.set_gap(0, ApbGapMax);
endtask

// =============================================================================
// ROMs only, with a broken instruction RAM program
// =============================================================================
// The ROM sessions never run the instruction RAM, so neither a program
// without an end nor the companions bit raises a program error.
task automatic rom_only_no_end();
  /* verilator no_inline_task */
  kz_setup_t   setup;
  kz_status_t  status;
  logic [31:0] image[$];

  for (int unsigned i = 0; i < KZ_UCODE_DEPTH; i++) begin
    image.push_back(kz_ref_elem((i % 2) ? KZ_DIR_DOWN : KZ_DIR_UP, KZ_UOP_W0, KZ_UOP_R0));
  end
  march_load(image);
  setup            = rom_setup(rom_roms, 0);
  setup.companions = 1'b1;
  rom_run("ROMs only, program without end", setup, status);
  check(status.go && status.rom_tested == rom_roms && status.errors == '0, $sformatf(
        "ROMs only, program without end: %s rom_tested=0x%04h errors=0x%05h",
        kz_status_str(
            status
        ),
        status.rom_tested,
        status.errors
        ));
  rom_check_readout("ROMs only, program without end", rom_small);
  rom_check_readout("ROMs only, program without end", rom_large);
endtask

// =============================================================================
// Dispatch
// =============================================================================
task automatic dispatch_rom(input string name, output bit known);
  /* verilator no_inline_task */
  known = name.len() > 4 && name.substr(0, 3) == "rom_";
  if (!known) return;
  rom_begin();
  case (name)
    "rom_model_selftest":        rom_model_selftest();
    "rom_only_pass":             rom_only_pass();
    "rom_sig_readout":           rom_sig_readout();
    "rom_fault_data_out":        rom_fault("data_out");
    "rom_fault_bit":             rom_fault("bit");
    "rom_fault_alias":           rom_fault("alias");
    "rom_fault_wired_or":        rom_fault("wired_or");
    "rom_fault_no_word":         rom_fault("no_word");
    "rom_fault_slow":            rom_fault("slow");
    "rom_mixed_mask":            rom_mixed_mask();
    "rom_budget_split":          rom_budget_split();
    "rom_abort_session":         rom_end_in_session(1'b0);
    "rom_extest_session":        rom_end_in_session(1'b1);
    "rom_ring_session":          rom_end_in_session(1'b1, 1'b1);
    "rom_rst_session":           rom_rst_session();
    "rom_wrstn_session":         rom_wrstn_session();
    "rom_func_transparency":     rom_func_transparency();
    "rom_no_records":            rom_no_records();
    "rom_transparent":           rom_transparent(1'b0);
    "rom_transparent_abort":     rom_transparent(1'b1);
    "rom_swap_scramble":         rom_swap_scramble();
    "rom_target_4096":           rom_target_4096();
    "rom_review_stop_last_read": rom_review_stop_last_read();
    "rom_review_stopped_before": rom_review_stopped_before();
    "rom_fuse_pgm_refused":      rom_fuse_pgm_refused();
    "rom_readout_in_session":    rom_readout_in_session();
    "rom_spare_region":          rom_spare_region();
    "rom_abort_gap":             rom_abort_gap();
    "rom_only_no_end":           rom_only_no_end();
    default:                     known = 1'b0;
  endcase
endtask
