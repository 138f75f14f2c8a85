// =============================================================================
// apb_tests.svh : APB3 register, firmware and session tests
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int unsigned     ApbGapMax       = 3;       // random idle cycles between transfers
localparam int unsigned     ApbPollGap      = 16;      // clk_i cycles between STATUS polls
localparam longint unsigned ApbPollLimit    = 1_000_000;
localparam int unsigned     ApbReleaseWait  = 8;       // clk_i cycles for a release to land
localparam int unsigned     ApbSettle       = 16;      // WRCK cycles for a WSP command to land
localparam int unsigned     ApbResetCycles  = 8;
localparam int unsigned     ApbRefusedEdges = 4;       // rising edges after rst_ni that still refuse
localparam int unsigned     ApbRandomProbes = 300;
localparam int unsigned     ApbRaceOffsets  = 12;
localparam int unsigned     ApbRaceRounds   = 4;
localparam int unsigned     ApbMatsAlg      = 2;
localparam int unsigned     ApbTightBudget  = 8;
// verilog_format: on

// -----------------------------------------------------------------------------
// Register header through DPI-C
// -----------------------------------------------------------------------------
import "DPI-C" function int kz_dpi_header_present();
import "DPI-C" function int kz_dpi_register(
  input  string name,
  output int    offset
);
import "DPI-C" function int kz_dpi_array(
  input  string name,
  input  int    index,
  input  int    word,
  output int    offset
);
import "DPI-C" function int kz_dpi_constant(
  input  string name,
  output int    value
);
import "DPI-C" function int kz_dpi_field(
  input  string name,
  output int    shift,
  output int    mask
);

// verilog_format: off  Verible does not align typedefs
typedef logic [KZ_APB_ADDR_W-1:0] apb_addr_t;
typedef logic [31:0]              apb_word_t;
// verilog_format: on

// A name missing from the header fails the test and points at an unmapped word
localparam apb_addr_t ApbNowhere = 12'hFFC;

function automatic apb_addr_t apb_reg(input string name);
  int offset;
  if (kz_dpi_register(name, offset) == 0) begin
    error($sformatf("kz_regs.h has no register %s", name));
    return ApbNowhere;
  end
  return apb_addr_t'(offset);
endfunction

function automatic apb_addr_t apb_array(input string name, input int unsigned index,
                                        input int unsigned word = 0);
  int offset;
  if (kz_dpi_array(name, index, word, offset) == 0) begin
    error($sformatf("kz_regs.h has no array %s", name));
    return ApbNowhere;
  end
  return apb_addr_t'(offset);
endfunction

function automatic int unsigned apb_const(input string name);
  int value;
  if (kz_dpi_constant(name, value) == 0) error($sformatf("kz_regs.h has no constant %s", name));
  return int'(value);
endfunction

function automatic apb_word_t apb_mask(input string name);
  int shift;
  int mask;
  if (kz_dpi_field(name, shift, mask) == 0) error($sformatf("kz_regs.h has no field %s", name));
  return apb_word_t'(mask);
endfunction

// Field value placed by the header's shift and mask
function automatic apb_word_t apb_put(input string name, input longint unsigned value);
  int        shift;
  int        mask;
  apb_word_t word;
  if (kz_dpi_field(name, shift, mask) == 0) begin
    error($sformatf("kz_regs.h has no field %s", name));
    return '0;
  end
  word = apb_word_t'(value << shift);
  if ((word & ~apb_word_t'(mask)) != '0 || (value >> (32 - shift)) != 0) begin
    error($sformatf("value 0x%0h does not fit field %s", value, name));
  end
  return word & apb_word_t'(mask);
endfunction

function automatic int unsigned apb_get(input string name, input apb_word_t word);
  int shift;
  int mask;
  if (kz_dpi_field(name, shift, mask) == 0) begin
    error($sformatf("kz_regs.h has no field %s", name));
    return 0;
  end
  return int'((word & apb_word_t'(mask)) >> shift);
endfunction

function automatic bit apb_flag(input string name, input apb_word_t word);
  return apb_get(name, word) != 0;
endfunction

// -----------------------------------------------------------------------------
// Bus access
// -----------------------------------------------------------------------------
// Every transfer goes through this one task, so that the BFM tasks are
// expanded once.
task automatic apb_transfer(input bit write, input apb_addr_t addr, input apb_word_t wdata,
                            output apb_word_t rdata, output logic slverr);
  /* verilator no_inline_task */
  rdata = '0;
  if (write) u_apb.write(addr, wdata, slverr);
  else u_apb.read(addr, rdata, slverr);
endtask

task automatic apb_store(input string label, input apb_addr_t addr, input apb_word_t data,
                         input bit refused = 1'b0);
  /* verilator no_inline_task */
  apb_word_t unused;
  logic      slverr;
  apb_transfer(1'b1, addr, data, unused, slverr);
  check(slverr === refused, $sformatf(
        "%s: write 0x%08h to 0x%03h PSLVERR=%b, expected %b", label, data, addr, slverr, refused));
endtask

task automatic apb_load(input string label, input apb_addr_t addr, output apb_word_t data);
  /* verilator no_inline_task */
  logic slverr;
  apb_transfer(1'b0, addr, '0, data, slverr);
  check(slverr === 1'b0, $sformatf("%s: read of 0x%03h PSLVERR=%b", label, addr, slverr));
endtask

task automatic apb_idle(input int unsigned cycles);
  /* verilator no_inline_task */
  u_apb.idle(cycles);
endtask

// -----------------------------------------------------------------------------
// Expected state
// -----------------------------------------------------------------------------
logic [KZ_ERR_W-1:0]    apb_errors;
logic [KZ_NUM_MEMS-1:0] apb_owned;
bit                     apb_owner_apb;

// Last register readout
apb_word_t              apb_status;
logic [KZ_ERR_W-1:0]    apb_seen_errors;
logic [KZ_NUM_MEMS-1:0] apb_seen_fail_mask;
logic [KZ_NUM_MEMS-1:0] apb_seen_owned;
bit                     apb_seen_owner_apb;
int unsigned            apb_seen_fail_count[KZ_NUM_MEMS];
longint unsigned        apb_seen_run_cycles;
longint unsigned        apb_seen_frozen_cycles;
longint unsigned        apb_seen_pause_cycles;
apb_word_t              apb_seen_irq;

function automatic logic [KZ_ERR_W-1:0] apb_err(input string name);
  return KZ_ERR_W'(apb_mask({"ERR_", name}));
endfunction

// Memories out of reset and one session planned
function automatic apb_word_t apb_reset_status();
  return apb_mask("STATUS_READY") | apb_put("STATUS_SESSION_COUNT", 1);
endfunction

function automatic apb_word_t apb_ctrl(input logic [KZ_NUM_MEMS-1:0] mask, input int unsigned alg,
                                       input string command = "");
  apb_word_t word;
  word = apb_put("CTRL_MEM_MASK", mask) | apb_put("CTRL_ALG", alg);
  if (command != "") word |= apb_mask({"CTRL_", command});
  return word;
endfunction

task automatic apb_begin();
  /* verilator no_inline_task */
  if (kz_dpi_header_present() == 0) end_test("kz_regs.h was not compiled into the testbench");
  march_begin();
  march_model.power_budget = KZ_DEFAULT_BUDGET;
  apb_errors    = '0;
  apb_owned     = '0;
  apb_owner_apb = 1'b0;
  u_apb.set_gap(0, ApbGapMax);
endtask

function automatic void apb_settled(input logic [KZ_NUM_MEMS-1:0] owned);
  apb_owned                 = owned;
  march_owned               = owned;
  kz_func_state.run_mask    = '0;
  kz_func_state.owned       = owned;
  kz_func_state.owned_known = 1'b1;
endfunction

// -----------------------------------------------------------------------------
// Readout
// -----------------------------------------------------------------------------
task automatic apb_read_status(input string label, output apb_word_t status);
  /* verilator no_inline_task */
  apb_load(label, apb_reg("STATUS"), status);
endtask

task automatic apb_readout(input string label);
  /* verilator no_inline_task */
  apb_word_t word;
  apb_read_status(label, apb_status);
  apb_load(label, apb_reg("ERRORS"), word);
  apb_seen_errors = KZ_ERR_W'(word);
  check(word[31:KZ_ERR_W] == '0, $sformatf("%s: ERRORS reserved bits 0x%08h", label, word));
  apb_load(label, apb_reg("FAIL_MASK"), word);
  apb_seen_fail_mask = KZ_NUM_MEMS'(apb_get("FAIL_MASK", word));
  apb_load(label, apb_reg("OWNED"), word);
  apb_seen_owned     = KZ_NUM_MEMS'(apb_get("OWNED_MEMS", word));
  apb_seen_owner_apb = apb_flag("OWNED_APB", word);
  apb_load(label, apb_reg("RUN_CYCLES"), word);
  apb_seen_run_cycles = word;
  apb_load(label, apb_reg("FROZEN_CYCLES"), word);
  apb_seen_frozen_cycles = word;
  apb_load(label, apb_reg("PAUSE_CYCLES"), word);
  apb_seen_pause_cycles = word;
  apb_load(label, apb_reg("IRQ_STATUS"), apb_seen_irq);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    apb_load(label, apb_array("FAIL_COUNT", mem), word);
    apb_seen_fail_count[mem] = apb_get("FAIL_COUNT", word);
  end
endtask

// Polls STATUS until the run has ended
task automatic apb_wait_done(input string label);
  /* verilator no_inline_task */
  longint unsigned start;
  start = clk_cycles;
  forever begin
    apb_read_status(label, apb_status);
    if (!apb_flag("STATUS_BUSY", apb_status) && apb_flag("STATUS_DONE", apb_status)) break;
    if (clk_cycles - start > ApbPollLimit) begin
      error($sformatf(
            "%s: run not done after %0d cycles, STATUS 0x%08h", label, ApbPollLimit, apb_status));
      break;
    end
    apb_idle(ApbPollGap);
  end
endtask

// -----------------------------------------------------------------------------
// Runs
// -----------------------------------------------------------------------------
task automatic apb_write_setup(input string label, input kz_setup_t setup);
  /* verilator no_inline_task */
  apb_word_t word;
  word = apb_put("SETUP_BG_SET", setup.bg_set) | apb_put("SETUP_ORDER", setup.order) |
      apb_put("SETUP_RAW", setup.raw) | apb_put("SETUP_SPARE_REGION", setup.spare_region) |
      apb_put("SETUP_STOP_MODE", setup.stop_mode) | apb_put("SETUP_BUDGET", setup.budget) |
      apb_put("SETUP_TRANSPARENT", setup.transparent) |
      (apb_word_t'(setup.companions) << KZ_APB_SETUP_COMP);
  apb_store(label, apb_reg("SETUP"), word);
  apb_store(label, apb_reg("PAUSE"), apb_put("PAUSE_CYCLES", setup.pause_cycles));
  apb_store(label, apb_reg("STOP_COUNT"), apb_put("STOP_COUNT", setup.stop_count));
endtask

// APB runs never write records
function automatic kz_setup_t apb_run_setup(input kz_setup_t setup);
  setup.record_en = 1'b0;
  return setup;
endfunction

task automatic apb_start(input string label, input kz_setup_t setup, input bit prefix_only = 1'b0);
  /* verilator no_inline_task */
  setup = apb_run_setup(setup);
  march_model.run(setup);
  kz_op_check.arm(march_model, prefix_only);
  kz_func_state.owned_known = 1'b0;
  kz_func_state.run_mask    = setup.mem_mask | apb_owned;
  apb_write_setup(label, setup);
  apb_store(label, apb_reg("CTRL"), apb_ctrl(setup.mem_mask, setup.alg, "START"));
endtask

task automatic apb_finish(input string label, input kz_setup_t setup);
  /* verilator no_inline_task */
  string messages[$];
  apb_wait_done(label);
  apb_owner_apb = 1'b1;
  apb_settled(apb_owned | setup.mem_mask);
  kz_op_check.disarm(messages);
  foreach (messages[i]) error($sformatf("%s: %s", label, messages[i]));
  apb_readout(label);
endtask

// Register readout against the model's last run
function automatic void apb_check_run(input string label);
  longint unsigned limit;
  check(!apb_flag("STATUS_BUSY", apb_status) && apb_flag("STATUS_DONE", apb_status), $sformatf(
        "%s: not done, STATUS 0x%08h", label, apb_status));
  check(apb_flag("STATUS_GO", apb_status) == march_model.go, $sformatf(
        "%s: go %b, expected %b", label, apb_flag("STATUS_GO", apb_status), march_model.go));
  check(apb_flag("STATUS_ABORTED", apb_status) == march_model.aborted, $sformatf(
        "%s: aborted %b, expected %b",
        label,
        apb_flag(
            "STATUS_ABORTED", apb_status
        ),
        march_model.aborted
        ));
  check(apb_flag("STATUS_STOPPED", apb_status) == march_model.stopped, $sformatf(
        "%s: stopped %b, expected %b",
        label,
        apb_flag(
            "STATUS_STOPPED", apb_status
        ),
        march_model.stopped
        ));
  check(!apb_flag("STATUS_RECORDS_WAITING", apb_status) && apb_get("STATUS_RECORD_COUNT", apb_status
        ) == 0, $sformatf("%s: an APB run wrote records, STATUS 0x%08h", label, apb_status));
  check(apb_get("STATUS_SESSION_COUNT", apb_status) == march_model.sessions.size(), $sformatf(
        "%s: session_count %0d, expected %0d",
        label,
        apb_get(
            "STATUS_SESSION_COUNT", apb_status
        ),
        march_model.sessions.size()
        ));
  if (!march_model.stopped && !march_model.aborted) begin
    check(apb_get("STATUS_SESSION", apb_status) == march_model.sessions.size() - 1, $sformatf(
          "%s: session %0d at the end, expected %0d",
          label,
          apb_get(
              "STATUS_SESSION", apb_status
          ),
          march_model.sessions.size() - 1
          ));
  end
  check(apb_seen_fail_mask == march_model.fail_mask, $sformatf(
        "%s: FAIL_MASK 0x%04h, expected 0x%04h", label, apb_seen_fail_mask, march_model.fail_mask));
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    check(apb_seen_fail_count[mem] == march_model.fail_count[mem], $sformatf(
          "%s: FAIL_COUNT[%0d] %0d, expected %0d",
          label,
          mem,
          apb_seen_fail_count[mem],
          march_model.fail_count[mem]
          ));
  end
  check(
      apb_seen_errors == (apb_errors | march_model.errors), $sformatf(
      "%s: ERRORS 0x%04h, expected 0x%04h", label, apb_seen_errors, apb_errors | march_model.errors
      ));
  check(apb_seen_owned == apb_owned && apb_seen_owner_apb == apb_owner_apb, $sformatf(
        "%s: OWNED 0x%04h apb=%b, expected 0x%04h apb=%b",
        label,
        apb_seen_owned,
        apb_seen_owner_apb,
        apb_owned,
        apb_owner_apb
        ));
  check(lock === apb_owned, $sformatf("%s: lock_o 0x%04h, expected 0x%04h", label, lock, apb_owned
        ));
  check(apb_seen_frozen_cycles == 0, $sformatf(
        "%s: FROZEN_CYCLES %0d without records", label, apb_seen_frozen_cycles));
  if (!march_model.aborted) begin
    check(
        apb_seen_pause_cycles == march_model.pause_total, $sformatf(
        "%s: PAUSE_CYCLES %0d, expected %0d", label, apb_seen_pause_cycles, march_model.pause_total
        ));
    check(apb_seen_run_cycles >= march_model.issue_cycles + march_model.session_gaps(), $sformatf(
          "%s: RUN_CYCLES %0d below %0d issue cycles",
          label,
          apb_seen_run_cycles,
          march_model.issue_cycles + march_model.session_gaps()
          ));
  end
  if (march_model.go) begin
    limit = march_model.run_limit();
    check(apb_seen_run_cycles <= limit, $sformatf(
          "%s: RUN_CYCLES %0d above %0d", label, apb_seen_run_cycles, limit));
  end
  check(march_model.unknown_reads == 0, $sformatf("%s: model read unknown contents", label));
endfunction

task automatic apb_run(input string label, input kz_setup_t setup);
  /* verilator no_inline_task */
  apb_start(label, setup);
  apb_finish(label, setup);
  apb_check_run(label);
  $display("%t %s: RUN_CYCLES=%0d FAIL_MASK=0x%04h sessions=%0d go=%b", $realtime, label,
           apb_seen_run_cycles, apb_seen_fail_mask, march_model.sessions.size(), apb_flag(
           "STATUS_GO", apb_status));
endtask

task automatic apb_release(input string label);
  /* verilator no_inline_task */
  apb_word_t word;
  kz_func_state.owned_known = 1'b0;
  apb_store(label, apb_reg("CTRL"), apb_ctrl('0, 0, "RELEASE"));
  wait_clk(ApbReleaseWait);
  apb_owner_apb = 1'b0;
  apb_settled('0);
  check(lock === '0, $sformatf("%s: lock_o 0x%04h after CTRL.release", label, lock));
  apb_load(label, apb_reg("OWNED"), word);
  check(word == '0, $sformatf("%s: OWNED 0x%08h after CTRL.release", label, word));
endtask

task automatic apb_clear(input string label);
  /* verilator no_inline_task */
  apb_word_t word;
  apb_store(label, apb_reg("CTRL"), apb_ctrl('0, 0, "CLEAR"));
  march_model.clear_errors();
  apb_errors = '0;
  apb_load(label, apb_reg("ERRORS"), word);
  check(word == '0, $sformatf("%s: ERRORS 0x%08h after CTRL.clear", label, word));
endtask

// Writes and reads back one random word of every memory of the mask
task automatic apb_functional(input string label, input logic [KZ_NUM_MEMS-1:0] mask);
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
// Pin watch
// -----------------------------------------------------------------------------
// First and last CE cycle of every memory on any of its ports and the cycle
// in which lock_o last rose, in the clk_i count that the BFM also uses.
bit                     apb_pin_watch;
longint unsigned        apb_first_ce[KZ_NUM_MEMS];
longint unsigned        apb_last_ce[KZ_NUM_MEMS];
bit                     apb_ce_seen[KZ_NUM_MEMS];
longint unsigned        apb_lock_rise[KZ_NUM_MEMS];
logic [KZ_NUM_MEMS-1:0] apb_lock_before;
longint unsigned        apb_irq_rise;
logic                   apb_irq_before;

initial apb_pin_watch = 1'b0;

always @(posedge clk_i) begin
  if (apb_pin_watch) begin
    for (int mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (mem_req[mem].ce === 1'b1 || mem_port_req[mem][1].ce === 1'b1 ||
          mem_port_req[mem][2].ce === 1'b1 || mem_port_req[mem][3].ce === 1'b1) begin
        if (!apb_ce_seen[mem]) apb_first_ce[mem] = clk_cycles;
        apb_ce_seen[mem] = 1'b1;
        apb_last_ce[mem] = clk_cycles;
      end
      if (lock[mem] === 1'b1 && apb_lock_before[mem] !== 1'b1) apb_lock_rise[mem] = clk_cycles;
    end
    apb_lock_before = lock;
    if (irq === 1'b1 && apb_irq_before !== 1'b1) apb_irq_rise = clk_cycles;
    apb_irq_before = irq;
  end
end

function automatic void apb_watch_pins();
  foreach (apb_ce_seen[mem]) begin
    apb_ce_seen[mem]   = 1'b0;
    apb_first_ce[mem]  = 0;
    apb_last_ce[mem]   = 0;
    apb_lock_rise[mem] = 0;
  end
  apb_lock_before = lock;
  apb_irq_rise    = 0;
  apb_irq_before  = irq;
  apb_pin_watch   = 1'b1;
endfunction

// -----------------------------------------------------------------------------
// Register map and header
// -----------------------------------------------------------------------------
// Offsets and fields of the interface specification, against the header
task automatic apb_expect_reg(input string name, input int unsigned offset);
  /* verilator no_inline_task */
  check(apb_reg(name) == apb_addr_t'(offset), $sformatf(
        "kz_regs.h: %s at 0x%03h, specified 0x%03h", name, apb_reg(name), offset));
endtask

task automatic apb_expect_field(input string name, input int unsigned msb, input int unsigned lsb);
  /* verilator no_inline_task */
  apb_word_t expected;
  expected = apb_word_t'(((64'd1 << (msb - lsb + 1)) - 1) << lsb);
  check(apb_mask(name) == expected, $sformatf(
        "kz_regs.h: %s mask 0x%08h, specified bits %0d:%0d", name, apb_mask(name), msb, lsb));
  check(apb_put(name, 1) == apb_word_t'(1) << lsb, $sformatf(
        "kz_regs.h: %s shift disagrees with its mask", name));
endtask

task automatic apb_regs_header();
  /* verilator no_inline_task */
  apb_word_t word;
  apb_word_t expected;
  string     reset_zero[$];

  // Offsets
  apb_expect_reg("ID", 'h000);
  apb_expect_reg("CTRL", 'h004);
  apb_expect_reg("SETUP", 'h008);
  apb_expect_reg("PAUSE", 'h00C);
  apb_expect_reg("STATUS", 'h010);
  apb_expect_reg("ERRORS", 'h014);
  apb_expect_reg("FAIL_MASK", 'h018);
  apb_expect_reg("REPAIRABLE", 'h01C);
  apb_expect_reg("IRQ_STATUS", 'h020);
  apb_expect_reg("IRQ_ENABLE", 'h024);
  apb_expect_reg("FROZEN_CYCLES", 'h028);
  apb_expect_reg("PAUSE_CYCLES", 'h02C);
  apb_expect_reg("RUN_CYCLES", 'h030);
  apb_expect_reg("SOFT_REPAIR", 'h034);
  apb_expect_reg("STOP_COUNT", 'h038);
  apb_expect_reg("OWNED", 'h03C);
  apb_expect_reg("CONTENT_LOST", 'h040);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    check(apb_array("FAIL_COUNT", mem) == apb_addr_t'('h100 + 4 * mem), $sformatf(
          "kz_regs.h: FAIL_COUNT[%0d] at 0x%03h", mem, apb_array("FAIL_COUNT", mem)));
    for (int unsigned word_index = 0; word_index < 4; word_index++) begin
      check(apb_array("REPAIR", mem, word_index) == apb_addr_t'('h300 + 16 * mem + 4 * word_index),
            $sformatf(
            "kz_regs.h: REPAIR[%0d] word %0d at 0x%03h",
            mem,
            word_index,
            apb_array(
                "REPAIR", mem, word_index
            )
            ));
    end
  end
  for (int unsigned entry = 0; entry < KZ_UCODE_DEPTH; entry++) begin
    check(apb_array("UCODE", entry) == apb_addr_t'('h200 + 4 * entry), $sformatf(
          "kz_regs.h: UCODE[%0d] at 0x%03h", entry, apb_array("UCODE", entry)));
    check(apb_array("UCODE_COMP", entry) == apb_addr_t'('h280 + 4 * entry), $sformatf(
          "kz_regs.h: UCODE_COMP[%0d] at 0x%03h", entry, apb_array("UCODE_COMP", entry)));
  end

  // Fields
  apb_expect_field("CTRL_MEM_MASK", 15, 0);
  apb_expect_field("CTRL_ALG", 19, 16);
  apb_expect_field("CTRL_START", 24, 24);
  apb_expect_field("CTRL_ABORT", 25, 25);
  apb_expect_field("CTRL_RELEASE", 26, 26);
  apb_expect_field("CTRL_CLEAR", 27, 27);
  apb_expect_field("CTRL_SOFT_REPAIR", 28, 28);
  apb_expect_field("SETUP_BG_SET", 3, 0);
  apb_expect_field("SETUP_ORDER", 4, 4);
  apb_expect_field("SETUP_RAW", 5, 5);
  apb_expect_field("SETUP_SPARE_REGION", 6, 6);
  apb_expect_field("SETUP_TRANSPARENT", 7, 7);
  apb_expect_field("SETUP_STOP_MODE", 9, 8);
  apb_expect_field("SETUP_COMPANIONS", 10, 10);
  apb_expect_field("SETUP_BUDGET", 21, 16);
  apb_expect_field("PAUSE_CYCLES", 23, 0);
  apb_expect_field("STOP_COUNT", 26, 0);
  apb_expect_field("STATUS_BUSY", 0, 0);
  apb_expect_field("STATUS_DONE", 1, 1);
  apb_expect_field("STATUS_GO", 2, 2);
  apb_expect_field("STATUS_REPAIRABLE", 3, 3);
  apb_expect_field("STATUS_RECORDS_WAITING", 4, 4);
  apb_expect_field("STATUS_FROZEN", 5, 5);
  apb_expect_field("STATUS_STOPPED", 6, 6);
  apb_expect_field("STATUS_ABORTED", 7, 7);
  apb_expect_field("STATUS_READY", 8, 8);
  apb_expect_field("STATUS_WBR_ON_WRCK", 9, 9);
  apb_expect_field("STATUS_RECORD_COUNT", 15, 10);
  apb_expect_field("STATUS_SESSION", 21, 16);
  apb_expect_field("STATUS_SESSION_COUNT", 28, 22);
  apb_expect_field("STATUS_TRANSPARENT", 29, 29);
  apb_expect_field("STATUS_ABORT_PENDING", 30, 30);
  apb_expect_field("STATUS_CONTENT_RISK", 31, 31);
  apb_expect_field("FAIL_MASK", 15, 0);
  apb_expect_field("REPAIRABLE", 15, 0);
  apb_expect_field("FAIL_COUNT", 26, 0);
  apb_expect_field("SOFT_REPAIR_VALID", 15, 0);
  apb_expect_field("SOFT_REPAIR_FUSE", 31, 16);
  apb_expect_field("OWNED_MEMS", 15, 0);
  apb_expect_field("OWNED_APB", 16, 16);
  apb_expect_field("CONTENT_LOST", 15, 0);
  apb_expect_field("REPAIR_VALID", 0, 0);
  apb_expect_field("REPAIR_REPAIRABLE", 1, 1);
  apb_expect_field("REPAIR_SPARES_TESTED", 2, 2);
  apb_expect_field("REPAIR_ROW_EN", 7, 4);
  apb_expect_field("REPAIR_COL_EN", 11, 8);
  apb_expect_field("REPAIR_ROW_ADDR_LO", 13, 0);
  apb_expect_field("REPAIR_ROW_ADDR_HI", 29, 16);
  for (int unsigned col = 0; col < KZ_SPARE_MAX; col++) begin
    apb_expect_field($sformatf("REPAIR_COL_BIT%0d", col), 8 * col + 6, 8 * col);
  end
  apb_expect_field("IRQ_DONE", 0, 0);
  apb_expect_field("IRQ_ERROR", 1, 1);
  apb_expect_field("ERR_START_BUSY", KZ_ERR_START_BUSY, KZ_ERR_START_BUSY);
  apb_expect_field("ERR_START_MASK", KZ_ERR_START_MASK, KZ_ERR_START_MASK);
  apb_expect_field("ERR_START_ALG", KZ_ERR_START_ALG, KZ_ERR_START_ALG);
  apb_expect_field("ERR_START_NOT_READY", KZ_ERR_START_NOT_READY, KZ_ERR_START_NOT_READY);
  apb_expect_field("ERR_UCODE_BUSY", KZ_ERR_UCODE_BUSY, KZ_ERR_UCODE_BUSY);
  apb_expect_field("ERR_NO_END", KZ_ERR_NO_END, KZ_ERR_NO_END);
  apb_expect_field("ERR_SERIAL_ABORT", KZ_ERR_SERIAL_ABORT, KZ_ERR_SERIAL_ABORT);
  apb_expect_field("ERR_SATURATED", KZ_ERR_SATURATED, KZ_ERR_SATURATED);
  apb_expect_field("ERR_REPAIR_REFUSED", KZ_ERR_REPAIR_REFUSED, KZ_ERR_REPAIR_REFUSED);
  apb_expect_field("ERR_CMD_REFUSED", KZ_ERR_CMD_REFUSED, KZ_ERR_CMD_REFUSED);
  apb_expect_field("ERR_START_TRANSP", 14, 14);
  apb_expect_field("ERR_RING_CONFLICT", 15, 15);
  apb_expect_field("ERR_PROGRAM", 16, 16);

  // Constants
  check(apb_const("ID_VALUE") == 32'h4B5A_0103, "kz_regs.h: KZ_ID_VALUE");
  check(apb_const("NUM_MEMS") == KZ_NUM_MEMS, "kz_regs.h: KZ_NUM_MEMS");
  check(apb_const("UCODE_DEPTH") == KZ_UCODE_DEPTH, "kz_regs.h: KZ_UCODE_DEPTH");
  check(apb_const("FAIL_COUNT_MAX") == KZ_REF_COUNT_MAX, "kz_regs.h: KZ_FAIL_COUNT_MAX");
  check(apb_const("ALG_MARCH_CMINUS") == 1 && apb_const("ALG_MATS_PLUS") == 2 && apb_const(
        "ALG_MARCH_RAW") == 3 && apb_const("ALG_BYTE_MASK") == 4 && apb_const("ALG_RETENTION"
        ) == 5 && apb_const("ALG_RAM") == 0 && apb_const("NUM_ALGS") == KZ_NUM_ALGS,
        "kz_regs.h: algorithm numbers");
  check(apb_const("BG_SOLID") == 1 && apb_const("BG_CHECKER") == 2 && apb_const("BG_ROW"
        ) == 4 && apb_const("BG_COLUMN") == 8, "kz_regs.h: background bits");
  check(apb_const("STOP_NONE") == 0 && apb_const("STOP_FIRST") == 1 && apb_const("STOP_NTH") == 2,
        "kz_regs.h: stop modes");
  check(apb_const("ORDER_FAST_COLUMN") == 0 && apb_const("ORDER_FAST_ROW") == 1,
        "kz_regs.h: address orders");

  // Reset values through the bus
  apb_load("ID", apb_reg("ID"), word);
  check(word == apb_const("ID_VALUE"), $sformatf("ID 0x%08h", word));
  reset_zero = '{
      "CTRL",
      "SETUP",
      "PAUSE",
      "ERRORS",
      "FAIL_MASK",
      "REPAIRABLE",
      "IRQ_STATUS",
      "IRQ_ENABLE",
      "FROZEN_CYCLES",
      "PAUSE_CYCLES",
      "RUN_CYCLES",
      "STOP_COUNT",
      "OWNED"
  };
  foreach (reset_zero[i]) begin
    apb_load(reset_zero[i], apb_reg(reset_zero[i]), word);
    check(word == '0, $sformatf("%s reads 0x%08h after reset", reset_zero[i], word));
  end
  // Only fuse.ready is set once the blank OTP has been loaded
  apb_load("SOFT_REPAIR", apb_reg("SOFT_REPAIR"), word);
  check(word == 32'h0001_0000, $sformatf("SOFT_REPAIR reads 0x%08h after reset", word));
  apb_read_status("STATUS", word);
  check(word == apb_reset_status(), $sformatf(
        "STATUS 0x%08h after reset, expected 0x%08h", word, apb_reset_status()));
  check(irq === 1'b0, "irq_o high after reset");

  // Read-write registers keep their fields and drop reserved bits
  apb_store("CTRL", apb_reg("CTRL"), apb_mask("CTRL_MEM_MASK") | apb_mask("CTRL_ALG"));
  apb_load("CTRL", apb_reg("CTRL"), word);
  check(word == (apb_mask("CTRL_MEM_MASK") | apb_mask("CTRL_ALG")), $sformatf(
        "CTRL reads 0x%08h after storing mask and algorithm", word));
  apb_store("CTRL", apb_reg("CTRL"), apb_ctrl(16'h1234, 5));
  apb_load("CTRL", apb_reg("CTRL"), word);
  check(word == apb_ctrl(16'h1234, 5), $sformatf("CTRL reads 0x%08h", word));
  expected = apb_mask("SETUP_BG_SET") | apb_mask("SETUP_ORDER") | apb_mask("SETUP_RAW") |
      apb_mask("SETUP_SPARE_REGION") | apb_mask("SETUP_STOP_MODE") | apb_mask("SETUP_BUDGET") |
      apb_mask("SETUP_TRANSPARENT") | apb_mask("SETUP_COMPANIONS");
  apb_store("SETUP", apb_reg("SETUP"), '1);
  apb_load("SETUP", apb_reg("SETUP"), word);
  check(word == expected, $sformatf("SETUP reads 0x%08h after writing ones", word));
  apb_store("PAUSE", apb_reg("PAUSE"), '1);
  apb_load("PAUSE", apb_reg("PAUSE"), word);
  check(word == apb_mask("PAUSE_CYCLES"), $sformatf("PAUSE reads 0x%08h", word));
  apb_store("STOP_COUNT", apb_reg("STOP_COUNT"), 32'hA5_5A5A5);
  apb_load("STOP_COUNT", apb_reg("STOP_COUNT"), word);
  check(word == (32'hA5_5A5A5 & apb_mask("STOP_COUNT")), $sformatf("STOP_COUNT reads 0x%08h", word
        ));
  apb_store("IRQ_ENABLE", apb_reg("IRQ_ENABLE"), '1);
  apb_load("IRQ_ENABLE", apb_reg("IRQ_ENABLE"), word);
  check(word == (apb_mask("IRQ_DONE") | apb_mask("IRQ_ERROR")), $sformatf(
        "IRQ_ENABLE reads 0x%08h", word));
  check(irq === 1'b0, "irq_o high with no event");

  // The microcode windows read 0 without an error
  apb_load("UCODE", apb_array("UCODE", 7), word);
  check(word == '0, $sformatf("UCODE[7] reads 0x%08h", word));
  apb_load("UCODE_COMP", apb_array("UCODE_COMP", 7), word);
  check(word == '0, $sformatf("UCODE_COMP[7] reads 0x%08h", word));

  // Nothing above started a run or raised an error
  apb_load("ERRORS", apb_reg("ERRORS"), word);
  check(word == '0, $sformatf("ERRORS 0x%08h after register writes", word));
  check(lock === '0, $sformatf("lock_o 0x%04h after register writes", lock));
endtask

// -----------------------------------------------------------------------------
// PSLVERR
// -----------------------------------------------------------------------------
// Mapped words of the specification, by class
typedef enum int unsigned {
  APB_UNMAPPED,
  APB_READ_ONLY,
  APB_READ_WRITE,
  APB_WRITE_ONLY
} apb_access_e;

function automatic apb_access_e apb_class(input apb_addr_t addr);
  if (addr[1:0] != 2'b00) return APB_UNMAPPED;
  case (addr)
    12'h000, 12'h010, 12'h014, 12'h018, 12'h01C, 12'h028, 12'h02C, 12'h030, 12'h034, 12'h03C,
        12'h040, 12'h048, 12'h04C, 12'h050:
    return APB_READ_ONLY;
    12'h004, 12'h008, 12'h00C, 12'h020, 12'h024, 12'h038, 12'h044: return APB_READ_WRITE;
    default: ;
  endcase
  if (addr >= 12'h100 && addr < 12'h140) return APB_READ_ONLY;
  if (addr >= 12'h200 && addr < 12'h300) return APB_WRITE_ONLY;
  if (addr >= 12'h300 && addr < 12'h400) return APB_READ_ONLY;
  return APB_UNMAPPED;
endfunction

// Word addresses of the map, each region as likely as the others
function automatic apb_addr_t apb_random_mapped();
  // verilog_format: off  Verible splits a case expression in braces or parentheses
  case ($urandom_range(4))
    0:       return apb_addr_t'(4 * $urandom_range(20));
    1:       return apb_addr_t'('h100 + 4 * $urandom_range(KZ_NUM_MEMS - 1));
    2:       return apb_addr_t'('h200 + 4 * $urandom_range(KZ_UCODE_DEPTH - 1));
    3:       return apb_addr_t'('h280 + 4 * $urandom_range(KZ_UCODE_DEPTH - 1));
    default: return apb_addr_t'('h300 + 4 * $urandom_range(4 * KZ_NUM_MEMS - 1));
  endcase
  // verilog_format: on
endfunction

// Read-only words take no write, unmapped words take nothing
task automatic apb_pslverr();
  /* verilator no_inline_task */
  apb_word_t   word;
  apb_word_t   previous;
  logic        slverr;
  apb_addr_t   addr;
  apb_access_e kind;
  apb_addr_t   fixed[$];
  int unsigned counts[4];

  fixed = '{
      12'h040,
      12'h044,
      12'h050,
      12'h054,
      12'h0FC,
      12'h140,
      12'h1FC,
      12'h280,
      12'h2FC,
      12'h300,
      12'h400,
      12'h800,
      12'hFFC,
      12'h001,
      12'h006,
      12'h013,
      12'h102,
      12'h303,
      12'h000,
      12'h010,
      12'h014,
      12'h018,
      12'h01C,
      12'h028,
      12'h02C,
      12'h030,
      12'h034,
      12'h03C,
      12'h13C,
      12'h3FC
  };
  foreach (counts[i]) counts[i] = 0;

  for (int unsigned probe = 0; probe < fixed.size() + ApbRandomProbes; probe++) begin
    if (probe < fixed.size()) addr = fixed[probe];
    else if ($urandom_range(1)) addr = apb_addr_t'($urandom());
    else addr = apb_random_mapped();
    kind = apb_class(addr);
    counts[kind]++;

    // Read
    apb_transfer(1'b0, addr, '0, word, slverr);
    if (kind == APB_UNMAPPED) begin
      check(slverr === 1'b1 && word == '0, $sformatf(
            "read of unmapped 0x%03h: PSLVERR=%b PRDATA=0x%08h", addr, slverr, word));
    end else begin
      check(slverr === 1'b0, $sformatf("read of 0x%03h: PSLVERR=%b", addr, slverr));
      if (kind == APB_WRITE_ONLY)
        check(word == '0, $sformatf("microcode window 0x%03h reads 0x%08h", addr, word));
    end

    // Write, only where it cannot start or change anything
    if (kind == APB_UNMAPPED || kind == APB_READ_ONLY) begin
      previous = word;
      apb_transfer(1'b1, addr, $urandom(), word, slverr);
      check(slverr === 1'b1, $sformatf(
            "write to %s 0x%03h: PSLVERR=%b",
            (kind == APB_UNMAPPED) ? "unmapped" : "read-only",
            addr,
            slverr
            ));
      if (kind == APB_READ_ONLY && addr != 12'h010) begin
        apb_transfer(1'b0, addr, '0, word, slverr);
        check(word == previous, $sformatf(
              "read-only 0x%03h changed from 0x%08h to 0x%08h", addr, previous, word));
      end
    end
  end
  $display("%t probes: %0d unmapped, %0d read-only, %0d read-write, %0d write-only", $realtime,
           counts[APB_UNMAPPED], counts[APB_READ_ONLY], counts[APB_READ_WRITE],
           counts[APB_WRITE_ONLY]);

  // A refused transfer sets no error bit and no interrupt event
  apb_load("ERRORS", apb_reg("ERRORS"), word);
  check(word == '0, $sformatf("ERRORS 0x%08h after refused transfers", word));
  apb_load("IRQ_STATUS", apb_reg("IRQ_STATUS"), word);
  check(word == '0, $sformatf("IRQ_STATUS 0x%08h after refused transfers", word));
  check(lock === '0, $sformatf("lock_o 0x%04h after refused transfers", lock));

  // CTRL with two command bits is refused and stores nothing
  apb_store("two commands", apb_reg("CTRL"), apb_ctrl(16'h0300, 1));
  apb_store("two commands", apb_reg("CTRL"), apb_ctrl(16'h0001, ApbMatsAlg, "START") | apb_mask(
            "CTRL_CLEAR"), 1'b1);
  wait_clk(4);
  apb_load("two commands", apb_reg("ERRORS"), word);
  check(word == apb_err("CMD_REFUSED"), $sformatf("two commands: ERRORS 0x%08h", word));
  apb_load("two commands", apb_reg("CTRL"), word);
  check(word == apb_ctrl(16'h0300, 1), $sformatf("two commands: CTRL 0x%08h", word));

  // Nor does a refused start
  apb_store("refused start", apb_reg("CTRL"), apb_ctrl('0, ApbMatsAlg, "START"), 1'b1);
  wait_clk(4);
  apb_load("refused start", apb_reg("ERRORS"), word);
  check(word == (apb_err("CMD_REFUSED") | apb_err("START_MASK")), $sformatf(
        "refused start: ERRORS 0x%08h", word));
  apb_load("refused start", apb_reg("CTRL"), word);
  check(word == apb_ctrl(16'h0300, 1), $sformatf("refused start: CTRL 0x%08h", word));
  apb_read_status("two commands", word);
  check(!apb_flag("STATUS_BUSY", word) && !apb_flag("STATUS_DONE", word), $sformatf(
        "two commands: a run started, STATUS 0x%08h", word));
  check(lock === '0, "two commands: memories locked");
endtask

// -----------------------------------------------------------------------------
// Firmware flow
// -----------------------------------------------------------------------------
// CTRL.start with a mask and a built-in algorithm, interrupt and poll, STATUS
// and fail counters, then release on a clean pass
task automatic apb_firmware_flow();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  apb_word_t       word;
  longint unsigned irq_cycle;
  longint unsigned done_cycle;

  apb_store("irq enable", apb_reg("IRQ_ENABLE"), apb_mask("IRQ_DONE") | apb_mask("IRQ_ERROR"));
  setup = march_setup(16'hA5C3, apb_const("ALG_MARCH_CMINUS"), 4'b0001, 1'b0);
  apb_watch_pins();
  apb_start("firmware", setup);

  // Interrupt, then STATUS
  apb_wait_done("firmware");
  done_cycle    = clk_cycles;
  irq_cycle     = apb_irq_rise;
  apb_pin_watch = 1'b0;
  check(irq === 1'b1 && irq_cycle != 0, "firmware: no done interrupt");
  apb_load("firmware", apb_reg("IRQ_STATUS"), word);
  check(word == apb_mask("IRQ_DONE"), $sformatf("firmware: IRQ_STATUS 0x%08h", word));

  apb_owner_apb = 1'b1;
  apb_settled(setup.mem_mask);
  begin
    string messages[$];
    kz_op_check.disarm(messages);
    foreach (messages[i]) error($sformatf("firmware: %s", messages[i]));
  end
  apb_readout("firmware");
  apb_check_run("firmware");
  check(apb_flag("STATUS_GO", apb_status), "firmware: a fault-free cluster failed");
  check(irq_cycle <= done_cycle, "firmware: interrupt after the polled done");

  // The interrupt clears with its bit and comes back only with the next event
  apb_store("irq clear", apb_reg("IRQ_STATUS"), apb_mask("IRQ_DONE"));
  wait_clk(2);
  check(irq === 1'b0, "irq_o still high after the W1C write");
  apb_load("irq clear", apb_reg("IRQ_STATUS"), word);
  check(word == '0, $sformatf("IRQ_STATUS 0x%08h after the W1C write", word));

  // Clean pass, so firmware releases
  apb_release("firmware release");
  apb_functional("firmware release", setup.mem_mask);

  // A masked interrupt still records its event
  apb_store("irq mask", apb_reg("IRQ_ENABLE"), '0);
  apb_run("masked irq", march_setup(16'h0001, apb_const("ALG_MATS_PLUS"), 4'b0001, 1'b0));
  check(irq === 1'b0, "masked irq: irq_o high");
  check(apb_seen_irq == apb_mask("IRQ_DONE"), $sformatf(
        "masked irq: IRQ_STATUS 0x%08h", apb_seen_irq));
  apb_store("irq enable late", apb_reg("IRQ_ENABLE"), apb_mask("IRQ_DONE"));
  wait_clk(2);
  check(irq === 1'b1, "irq_o low after enabling a pending event");
  apb_store("irq clear", apb_reg("IRQ_STATUS"), '1);
  wait_clk(2);
  check(irq === 1'b0, "irq_o high after clearing every event");
  apb_release("masked irq release");
endtask

// -----------------------------------------------------------------------------
// Fails read over APB
// -----------------------------------------------------------------------------
task automatic apb_fail_run();
  /* verilator no_inline_task */
  kz_setup_t   setup;
  kz_status_t  status;
  apb_word_t   word;
  int unsigned words[KZ_NUM_MEMS];

  // Sites folded into the words and bits of each memory
  foreach (words[mem]) words[mem] = 1 << MEM_CFG[mem].depth_log2;
  march_add_fault(2, kz_stuck_at(kz_cell(1'b0, 'h7A3 % words[2], 9 % MEM_CFG[2].width), 1'b1));
  march_add_fault(5, kz_transition(kz_cell(1'b0, 'h1F0 % words[5], 31 % MEM_CFG[5].width), 1'b0));
  march_add_fault(8, kz_stuck_at(kz_cell(1'b0, 'h40 % words[8], 23 % MEM_CFG[8].width), 1'b0));
  march_add_fault(14, kz_coupling(kz_cell(1'b0, 'h10, 4), 1'b1, kz_cell(1'b0, 'h10, 5), 1'b0));
  apb_store("irq enable", apb_reg("IRQ_ENABLE"), apb_mask("IRQ_DONE"));

  // Every setup field through the header: two backgrounds in fast-row order
  setup       = march_setup(16'h4164, apb_const("ALG_MARCH_CMINUS"), 4'b0011, 1'b0);
  setup.order = KZ_ORDER_FAST_ROW;
  apb_run("fails", setup);
  check(march_model.fail_mask == 16'h4124, $sformatf(
        "fails: the model predicts 0x%04h", march_model.fail_mask));
  check(!apb_flag("STATUS_GO", apb_status), "fails: go with faults");
  check(irq === 1'b1, "fails: no done interrupt");

  // The WSP sees the same run
  u_wsp.read_status(status);
  check(status.fail_mask == apb_seen_fail_mask && status.go == 1'b0 && status.owned == apb_owned,
        $sformatf("fails: KZ_STATUS disagrees with APB: %s", kz_status_str(status)));
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    check(status.fail_count[mem] == KZ_COUNT_W'(apb_seen_fail_count[mem]), $sformatf(
          "fails: KZ_STATUS fail_count[%0d] %0d, APB %0d",
          mem,
          status.fail_count[mem],
          apb_seen_fail_count[mem]
          ));
  end
  check(status.record_count == 0, "fails: an APB run wrote records");

  // Stop on the third fail, with the count from STOP_COUNT
  apb_store("irq clear", apb_reg("IRQ_STATUS"), '1);
  setup            = march_setup(16'h4124, apb_const("ALG_MATS_PLUS"), 4'b0001, 1'b0);
  setup.stop_mode  = KZ_STOP_NTH;
  setup.stop_count = 3;
  apb_run("stop on 3rd", setup);
  check(march_model.stopped, "stop on 3rd: the model does not stop");

  // Spare region and raw, with a pause in the retention march
  setup              = march_setup(16'h1008, apb_const("ALG_RETENTION"), 4'b0100, 1'b0);
  setup.spare_region = 1'b1;
  setup.raw          = 1'b1;
  setup.pause_cycles = 300;
  apb_run("spare region", setup);

  // Failing memories stay owned until firmware releases them
  apb_load("owned", apb_reg("OWNED"), word);
  check(apb_get("OWNED_MEMS", word) == apb_owned, $sformatf("owned: OWNED 0x%08h", word));
  apb_release("fails release");
endtask

// -----------------------------------------------------------------------------
// Sessions
// -----------------------------------------------------------------------------
// Sessions of the last run in the order of the model, with exact pin gaps,
// from the pins of every port
task automatic apb_check_sessions(input string label);
  /* verilator no_inline_task */
  mp_watch = 1'b0;
  mp_check_segments(label);
endtask

task automatic session_budget();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  longint unsigned overhead;
  longint unsigned expected;
  int unsigned     sessions;
  apb_word_t       word;

  // Fixed cost of one session, from a run of the smallest single-port memory
  setup = march_setup(16'h0100, apb_const("ALG_MATS_PLUS"), 4'b0001, 1'b0);
  apb_run("one session", setup);
  check(march_model.sessions.size() == 1, "one session: the model plans more than one session");
  overhead = apb_seen_run_cycles - march_model.issue_cycles;
  apb_release("one session release");

  // The planning example of the specification, pass 1 of memories 0, 5, 6,
  // 11 and 14 and then pass 2 of memory 14 in the last two sessions
  setup        = march_setup('1, apb_const("ALG_MATS_PLUS"), 4'b0001, 1'b0);
  setup.budget = ApbTightBudget;
  march_model.run(setup);
  check(
      march_model.sessions.size() == 7 && march_model.sessions[0] == 16'h0007 &&
        march_model.sessions[1] == 16'h0038 && march_model.sessions[2] == 16'h01C0 &&
        march_model.sessions[3] == 16'h0E00 && march_model.sessions[4] == 16'hF000 &&
        march_model.sessions[5] == 16'h4861 && march_model.session_passes[5] == 1 &&
        march_model.sessions[6] == 16'h4000 && march_model.session_passes[6] == 2,
      "model: the budget 8 plan differs from the specification");

  // All memories under budget 8, polled for the session in progress
  apb_watch_pins();
  mp_watch_start('1);
  apb_start("budget 8", setup);
  sessions = 0;
  do begin
    apb_read_status("budget 8", word);
    check(apb_get("STATUS_SESSION", word) >= sessions, $sformatf(
          "budget 8: session went back from %0d to %0d", sessions, apb_get("STATUS_SESSION", word)
          ));
    sessions = apb_get("STATUS_SESSION", word);
    apb_idle(200);
  end while (apb_flag(
      "STATUS_BUSY", word
  ));
  apb_finish("budget 8", setup);
  apb_pin_watch = 1'b0;
  apb_check_run("budget 8");
  apb_check_sessions("budget 8");
  expected = march_model.issue_cycles + march_model.session_gaps() + overhead;
  check(apb_seen_run_cycles == expected, $sformatf(
        "budget 8: RUN_CYCLES %0d, expected %0d (issue %0d, gaps %0d, fixed %0d)",
        apb_seen_run_cycles,
        expected,
        march_model.issue_cycles,
        march_model.session_gaps(),
        overhead
        ));
  $display("%t budget 8: RUN_CYCLES=%0d, issue %0d, gaps %0d, fixed %0d", $realtime,
           apb_seen_run_cycles, march_model.issue_cycles, march_model.session_gaps(), overhead);
  apb_release("budget 8 release");

  // Memories heavier than the cap run alone
  setup        = march_setup(16'h0292, apb_const("ALG_MATS_PLUS"), 4'b0001, 1'b0);
  setup.budget = 3;
  apb_watch_pins();
  mp_watch_start('1);
  apb_run("budget 3", setup);
  apb_pin_watch = 1'b0;
  apb_check_sessions("budget 3");
  apb_release("budget 3 release");

  // A budget above POWER_BUDGET is capped by it, which holds every memory of
  // pass 0 in one session
  setup        = march_setup('1, apb_const("ALG_MATS_PLUS"), 4'b0001, 1'b0);
  setup.budget = 63;
  apb_run("budget 63", setup);
  check(
      march_model.sessions.size() == 3 && march_model.sessions[0] == '1 &&
        march_model.sessions[1] == 16'h4861 && march_model.sessions[2] == 16'h4000,
      "budget 63: the model plans otherwise");
  apb_release("budget 63 release");
endtask

// Fail records of a WSP run carry the session in which their op was issued
task automatic session_records();
  /* verilator no_inline_task */
  kz_setup_t   setup;
  kz_status_t  status;
  bit          sessions_seen[int unsigned];
  int unsigned first_session;

  march_add_fault(0, kz_stuck_at(kz_cell(1'b0, 'h15, 3), 1'b0));
  march_add_fault(4, kz_stuck_at(kz_cell(1'b0, 'h2A0, 60), 1'b1));
  march_add_fault(8, kz_stuck_at(kz_cell(1'b0, 'h40, 23), 1'b0));
  march_add_fault(10, kz_transition(kz_cell(1'b0, 'h3F, 6), 1'b1));
  march_add_fault(15, kz_stuck_at(kz_cell(1'b0, 'h101, 11), 1'b1));
  setup        = march_setup(16'h8511, 1, 4'b0011);
  setup.budget = 3;
  march_run("records", setup, status);
  check(march_model.sessions.size() >= 3, $sformatf(
        "records: the model plans %0d sessions", march_model.sessions.size()));
  foreach (march_model.records[i]) sessions_seen[march_model.records[i].session] = 1'b1;
  check(sessions_seen.num() >= 3, "records: fewer than three sessions carry records");
  check(
      status.session_count == march_model.sessions.size() &&
        status.session == march_model.sessions.size() - 1,
      $sformatf(
      "records: session %0d of %0d, expected %0d",
      status.session,
      status.session_count,
      march_model.sessions.size()
      ));

  // Stop two fails into session 1, so the stop point names its session
  first_session = 0;
  foreach (march_model.records[i]) begin
    if (march_model.records[i].session == '0) first_session++;
  end
  setup.stop_mode  = KZ_STOP_NTH;
  setup.stop_count = KZ_COUNT_W'(first_session + 2);
  march_run("records stop", setup, status);
  check(march_model.stopped && march_model.stop_point.session != '0, $sformatf(
        "records stop: the model stops in session %0d", march_model.stop_point.session));
  march_release();
endtask

// -----------------------------------------------------------------------------
// Starts from both ports
// -----------------------------------------------------------------------------
// The WSP update is swept against the APB write over a range of offsets. The
// winner is the port whose memory locks, and the APB latency from a lone APB
// start tells in which cycle the APB start reached the scheduler.
localparam logic [KZ_NUM_MEMS-1:0] ApbRaceWsp = 16'h0001;
localparam logic [KZ_NUM_MEMS-1:0] ApbRaceApb = 16'h0100;

task automatic apb_race_cleanup(input bit wsp_owned, input bit apb_owned_now);
  /* verilator no_inline_task */
  kz_status_t status;
  do begin
    u_wsp.idle(20);
    u_wsp.peek_status(16, status);
  end while (status.busy);
  if (wsp_owned) u_wsp.run_cmd(KZ_CMD_RELEASE);
  if (apb_owned_now) apb_store("race release", apb_reg("CTRL"), apb_ctrl('0, 0, "RELEASE"));
  u_wsp.idle(ApbSettle);
  apb_store("race clear", apb_reg("CTRL"), apb_ctrl('0, 0, "CLEAR"));
  wait_clk(ApbReleaseWait);
  check(lock === '0, $sformatf("race: lock_o 0x%04h after the releases", lock));
endtask

task automatic apb_wsp_same_cycle();
  /* verilator no_inline_task */
  kz_setup_t       wsp_setup;
  kz_setup_t       apb_setup;
  longint unsigned apb_latency;
  longint unsigned apb_edge;
  longint unsigned predicted;
  logic            slverr;
  apb_word_t       unused;
  apb_word_t       errors_seen;
  int unsigned     wsp_wins;
  int unsigned     apb_wins;
  int unsigned     same_cycle;

  wsp_setup = march_setup(ApbRaceWsp, ApbMatsAlg);
  apb_setup = march_setup(ApbRaceApb, ApbMatsAlg, 4'b0001, 1'b0);
  kz_func_state.owned_known = 1'b0;
  kz_func_state.run_mask    = ApbRaceWsp | ApbRaceApb;
  u_apb.set_gap(0, 0);

  // Latency of a lone APB start to lock_o
  apb_write_setup("race", apb_setup);
  apb_watch_pins();
  apb_store("lone start", apb_reg("CTRL"), apb_ctrl(ApbRaceApb, ApbMatsAlg, "START"));
  apb_edge = u_apb.last_access_cycle;
  wait_clk(40);
  apb_latency = apb_lock_rise[8] - apb_edge;
  // The start acts one edge before the transfer ends, so the lock can rise at that end
  check(lock[8] === 1'b1 && apb_lock_rise[8] >= apb_edge,
        "race: the lone APB start took no memory");
  apb_race_cleanup(1'b0, 1'b1);

  wsp_wins   = 0;
  apb_wins   = 0;
  same_cycle = 0;
  u_wsp.write_setup(wsp_setup);
  // The WSP command lands on either of two cycles, depending on the WRCK
  // phase, so the offsets are swept again until one race ties
  for (int unsigned trial = 0; trial < ApbRaceRounds * ApbRaceOffsets; trial++) begin
    int unsigned offset;
    offset = trial % ApbRaceOffsets;
    if (trial >= ApbRaceOffsets && same_cycle > 0) break;
    apb_watch_pins();
    fork
      u_wsp.run_cmd(KZ_CMD_RUN);
      begin
        wait (updatewr === 1'b1 && selectwir === 1'b0);
        repeat (offset) @(negedge clk_i);
        apb_transfer(1'b1, apb_reg("CTRL"), apb_ctrl(ApbRaceApb, ApbMatsAlg, "START"), unused,
                     slverr);
        apb_edge = u_apb.last_access_cycle;
      end
    join
    wait_clk(60);
    predicted = apb_edge + apb_latency;
    apb_load("race errors", apb_reg("ERRORS"), errors_seen);

    if (lock[0] === 1'b1 && lock[8] !== 1'b1) begin
      wsp_wins++;
      check(slverr === 1'b1, $sformatf("race %0d: refused APB start without PSLVERR", offset));
      check(predicted >= apb_lock_rise[0], $sformatf(
            "race %0d: the APB start came %0d cycles ahead of the WSP start and lost",
            offset,
            apb_lock_rise[0] - predicted
            ));
      if (predicted == apb_lock_rise[0]) begin
        same_cycle++;
        check(errors_seen == apb_err("START_BUSY"), $sformatf(
              "race %0d: same cycle, ERRORS 0x%04h, expected START_BUSY only", offset, errors_seen
              ));
      end else begin
        check((errors_seen & apb_err("START_BUSY")) != '0, $sformatf(
              "race %0d: late APB start, ERRORS 0x%04h", offset, errors_seen));
      end
      apb_race_cleanup(1'b1, 1'b0);
    end else if (lock[8] === 1'b1 && lock[0] !== 1'b1) begin
      apb_wins++;
      check(slverr === 1'b0, $sformatf("race %0d: accepted APB start with PSLVERR", offset));
      check(apb_lock_rise[8] == predicted, $sformatf(
            "race %0d: APB start locked after %0d cycles, alone it took %0d",
            offset,
            apb_lock_rise[8] - apb_edge,
            apb_latency
            ));
      check((errors_seen & apb_err("START_BUSY")) != '0, $sformatf(
            "race %0d: late WSP start, ERRORS 0x%04h", offset, errors_seen));
      apb_race_cleanup(1'b0, 1'b1);
    end else begin
      error($sformatf("race %0d: lock_o 0x%04h, expected exactly one winner", offset, lock));
      apb_race_cleanup(lock[0] === 1'b1, lock[8] === 1'b1);
    end
  end
  apb_pin_watch = 1'b0;
  $display("%t race: WSP won %0d, APB won %0d, same cycle %0d", $realtime, wsp_wins, apb_wins,
           same_cycle);
  check(same_cycle > 0, "race: no race put both starts in the same cycle");
  check(apb_wins > 0, "race: the APB start never came first");
  apb_settled('0);
endtask

// -----------------------------------------------------------------------------
// Core reset under APB traffic
// -----------------------------------------------------------------------------
typedef struct packed {
  logic            write;
  apb_addr_t       addr;
  apb_word_t       wdata;
  apb_word_t       rdata;
  logic            slverr;
  longint unsigned cycle;
} apb_log_t;

apb_log_t apb_traffic_log[$];
bit       apb_traffic_on;

task automatic apb_traffic();
  /* verilator no_inline_task */
  apb_log_t entry;
  while (apb_traffic_on) begin
    entry.write = 1'b0;
    entry.wdata = '0;
    // verilog_format: off  Verible splits a case expression in braces or parentheses
    case ($urandom_range(3))
      0: entry.addr = apb_reg("ID");
      1: entry.addr = apb_reg("STATUS");
      2: entry.addr = apb_array("FAIL_COUNT", $urandom_range(KZ_NUM_MEMS - 1));
      default: begin
        entry.write = 1'b1;
        entry.addr  = apb_reg("IRQ_ENABLE");
        entry.wdata = apb_word_t'($urandom_range(1, 3));
      end
    endcase
    // verilog_format: on
    apb_transfer(entry.write, entry.addr, entry.wdata, entry.rdata, entry.slverr);
    entry.cycle = u_apb.last_access_cycle;
    apb_traffic_log.push_back(entry);
  end
endtask

// Access phases in cycles first..last must end in PSLVERR with PRDATA 0
function automatic void apb_check_traffic(input string label, input longint unsigned first,
                                          input longint unsigned last,
                                          output apb_word_t irq_enable);
  int unsigned refused;
  int unsigned taken;
  refused    = 0;
  taken      = 0;
  irq_enable = '0;
  foreach (apb_traffic_log[i]) begin
    apb_log_t entry;
    entry = apb_traffic_log[i];
    if (entry.cycle >= first && entry.cycle <= last) begin
      refused++;
      check(entry.slverr === 1'b1 && entry.rdata == '0, $sformatf(
            "%s: access in reset cycle %0d to 0x%03h PSLVERR=%b PRDATA=0x%08h",
            label,
            entry.cycle - first,
            entry.addr,
            entry.slverr,
            entry.rdata
            ));
    end else begin
      taken++;
      check(entry.slverr === 1'b0, $sformatf(
            "%s: access at cycle %0d to 0x%03h PSLVERR=%b",
            label,
            entry.cycle,
            entry.addr,
            entry.slverr
            ));
      if (!entry.write && entry.addr == apb_reg("ID")) begin
        check(entry.rdata == apb_const("ID_VALUE"), $sformatf(
              "%s: ID read 0x%08h", label, entry.rdata));
      end
      if (entry.write && entry.cycle > last) irq_enable = entry.wdata;
    end
  end
  check(refused > 0 && taken > 0, $sformatf(
        "%s: %0d refused and %0d taken transfers", label, refused, taken));
endfunction

// First cycle in which every memory is out of lock_o, once armed
bit              apb_free_watch;
longint unsigned apb_free_cycle;

initial apb_free_watch = 1'b0;

always @(posedge clk_i) begin
  if (apb_free_watch && apb_free_cycle == 0 && lock === '0) apb_free_cycle = clk_cycles;
end

// Asserts rst_ni on a falling edge and returns the clk_i count of its
// assertion and of its release
task automatic apb_reset_core(output longint unsigned asserted, output longint unsigned released);
  /* verilator no_inline_task */
  @(negedge clk_i);
  asserted               = clk_cycles;
  kz_func_state.run_mask = '0;
  reset_core(ApbResetCycles);
  released = clk_cycles;
endtask

task automatic apb_rst_mid_run();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  longint unsigned asserted;
  longint unsigned released;
  longint unsigned ready_edge;
  longint unsigned first_access;
  apb_word_t       word;
  apb_word_t       irq_enable;
  string           messages[$];
  longint unsigned polls;
  bit              ready_seen;

  // Long run with traffic from a second process
  setup = march_setup('1, apb_const("ALG_MARCH_CMINUS"), 4'b0011, 1'b0);
  apb_start("reset run", setup, 1'b1);
  apb_traffic_log.delete();
  apb_traffic_on = 1'b1;
  fork
    apb_traffic();
  join_none
  wait_clk(3000);

  apb_reset_core(asserted, released);
  fork
    wait_repair_load("reset", released, ready_edge);
    begin
      wait_clk(12);
      apb_traffic_on = 1'b0;
      u_apb.idle(1);
      kz_op_check.disarm(messages);
      foreach (messages[i]) error($sformatf("reset run: %s", messages[i]));
      march_model.reset();
      apb_errors    = '0;
      apb_owner_apb = 1'b0;
      apb_settled('0);

      // A transfer that ends on the first edge after the assertion had its
      // response registered before it. The last edge that refuses is the
      // fourth after the release.
      apb_check_traffic("reset traffic", asserted + 1, released + ApbRefusedEdges - 1, irq_enable);
      apb_load("reset", apb_reg("IRQ_ENABLE"), word);
      check(word == irq_enable, $sformatf(
            "reset: IRQ_ENABLE 0x%08h, expected 0x%08h", word, irq_enable));

      // Repair load still running
      apb_readout("reset, loading");
      check(apb_status == (apb_reset_status() & ~apb_mask("STATUS_READY")), $sformatf(
            "reset, loading: STATUS 0x%08h", apb_status));
      check(
          apb_seen_errors == '0 && apb_seen_owned == '0 && apb_seen_fail_mask == '0 &&
            apb_seen_run_cycles == 0,
          "reset, loading: run state survived rst_ni");

      // Back-to-back STATUS reads up to the first one whose first access
      // cycle comes after lock_o has fallen, which must show ready. A read
      // takes STATUS in its first access cycle, so this read can be the one
      // whose first access cycle is the first cycle with lock_o low.
      u_apb.set_gap(0, 0);
      apb_free_cycle = 0;
      apb_free_watch = 1'b1;
      polls          = 0;
      do begin
        apb_read_status("reset, load end", word);
        first_access = u_apb.last_access_cycle - 1;
        polls++;
      end while ((apb_free_cycle == 0 || first_access < apb_free_cycle) &&
                 polls < RepairLoadLimit / 3);
      apb_free_watch = 1'b0;
      ready_seen = apb_free_cycle != 0 && first_access >= apb_free_cycle;
      ready_seen &= apb_flag("STATUS_READY", word);
      check(ready_seen, $sformatf(
            {
              "reset, load end: lock_o low from cycle %0d, but the read with its first ",
              "access cycle at %0d shows STATUS 0x%08h"
            },
            apb_free_cycle,
            first_access,
            word
            ));
      $display("%t reset, load end: lock_o low from cycle %0d, read at %0d shows ready", $realtime,
               apb_free_cycle, first_access);
    end
  join

  // Memories released, so ready must read 1 in every read from here on
  u_apb.set_gap(0, 0);
  apb_read_status("reset, released", word);
  if (!apb_flag("STATUS_READY", word)) begin
    longint unsigned first_low;
    first_low = u_apb.last_access_cycle - released + 1;
    for (int attempt = 0; attempt < 64 && !apb_flag("STATUS_READY", word); attempt++) begin
      apb_read_status("reset, released", word);
    end
    error($sformatf(
          {
            "reset: lock_o low from edge %0d after rst_ni, but STATUS.ready reads 0 ",
            "in the read ending at edge %0d and 1 first in the read ending at edge %0d"
          },
          ready_edge,
          first_low,
          u_apb.last_access_cycle - released + 1
          ));
  end
  u_apb.set_gap(0, ApbGapMax);

  // Load done
  apb_readout("reset");
  check(apb_status == apb_reset_status(), $sformatf("reset: STATUS 0x%08h", apb_status));
  check(
      apb_seen_errors == '0 && apb_seen_owned == '0 && apb_seen_fail_mask == '0 &&
        apb_seen_run_cycles == 0,
      "reset: run state survived rst_ni");
  check(lock === '0, $sformatf("reset: lock_o 0x%04h", lock));

  // Memories carry functional traffic and the core takes a new run
  u_sys.start_random('1);
  wait_clk(2000);
  u_sys.stop_random();
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) u_sys.forget(mem);
  apb_store("irq off", apb_reg("IRQ_ENABLE"), '0);
  apb_run("after reset", march_setup(16'h0041, apb_const("ALG_MATS_PLUS"), 4'b0001, 1'b0));
  apb_release("after reset release");
endtask

// Reads ERRORS and OWNED after a transfer that must have left no run behind
task automatic apb_check_no_run(input string label, input logic [KZ_ERR_W-1:0] errors);
  /* verilator no_inline_task */
  apb_word_t word;
  apb_load(label, apb_reg("ERRORS"), word);
  check(KZ_ERR_W'(word) == errors, $sformatf(
        "%s: ERRORS 0x%08h, expected 0x%04h", label, word, errors));
  apb_load(label, apb_reg("OWNED"), word);
  check(word == '0, $sformatf("%s: OWNED 0x%08h", label, word));
endtask

// A transfer whose setup phase is sampled at the second rising edge after
// rst_ni ends on the fourth and is refused, one whose setup phase is sampled
// at the third ends on the fifth and is taken. A start taken by the
// slave then meets the repair load and is refused until the memories are
// released.
task automatic apb_first_access();
  /* verilator no_inline_task */
  longint unsigned     asserted;
  longint unsigned     released;
  longint unsigned     ready_edge;
  apb_word_t           data;
  logic                slverr;
  kz_setup_t           setup;
  logic [KZ_ERR_W-1:0] loading;

  // SETUP, PAUSE and STOP_COUNT hold their reset values of 0
  u_apb.set_gap(0, 0);
  setup   = apb_run_setup(march_setup(16'h0001, apb_const("ALG_MATS_PLUS"), 4'b0000));
  loading = apb_err("START_NOT_READY") | apb_err("START_BUSY");

  // Gap 0: the BFM drives setup on the first falling edge after the call
  apb_reset_core(asserted, released);
  apb_transfer(1'b0, apb_reg("ID"), '0, data, slverr);
  check(u_apb.last_access_cycle == released + ApbRefusedEdges - 1, $sformatf(
        "first access: access phase on edge %0d, expected %0d",
        u_apb.last_access_cycle - released + 1,
        ApbRefusedEdges
        ));
  check(slverr === 1'b1 && data == '0, $sformatf(
        "first access: ID read on the fourth edge PSLVERR=%b PRDATA=0x%08h", slverr, data));
  wait_repair_load("first access, ID on the fourth edge", released, ready_edge);

  // A start on the fourth edge has no effect
  apb_reset_core(asserted, released);
  apb_transfer(1'b1, apb_reg("CTRL"), apb_ctrl(setup.mem_mask, setup.alg, "START"), data, slverr);
  check(slverr === 1'b1, "first access: start on the fourth edge without PSLVERR");
  wait_repair_load("first access, start on the fourth edge", released, ready_edge);
  apb_check_no_run("first access, start on the fourth edge", '0);

  // Gap 1: a read on the fifth edge is taken during the repair load
  u_apb.set_gap(1, 1);
  apb_reset_core(asserted, released);
  apb_transfer(1'b0, apb_reg("ID"), '0, data, slverr);
  check(u_apb.last_access_cycle == released + ApbRefusedEdges, $sformatf(
        "first access: access phase on edge %0d, expected %0d",
        u_apb.last_access_cycle - released + 1,
        ApbRefusedEdges + 1
        ));
  check(slverr === 1'b0 && data == apb_const("ID_VALUE"), $sformatf(
        "first access: ID read on the fifth edge PSLVERR=%b PRDATA=0x%08h", slverr, data));
  wait_repair_load("first access, ID on the fifth edge", released, ready_edge);

  // A start on the fifth edge is refused by the repair path, which is busy
  apb_reset_core(asserted, released);
  apb_transfer(1'b1, apb_reg("CTRL"), apb_ctrl(setup.mem_mask, setup.alg, "START"), data, slverr);
  check(u_apb.last_access_cycle == released + ApbRefusedEdges, $sformatf(
        "first access: start access phase on edge %0d, expected %0d",
        u_apb.last_access_cycle - released + 1,
        ApbRefusedEdges + 1
        ));
  check(slverr === 1'b1 && data == '0, $sformatf(
        "first access: start during the repair load PSLVERR=%b PRDATA=0x%08h", slverr, data));
  u_apb.set_gap(0, 0);
  fork
    wait_repair_load("first access, start on the fifth edge", released, ready_edge);
    apb_check_no_run("first access, start during the repair load", loading);
  join

  // The first start after the release is taken and the run passes
  march_model.reset();
  march_model.run(setup);
  kz_op_check.arm(march_model);
  kz_func_state.owned_known = 1'b0;
  kz_func_state.run_mask    = setup.mem_mask;
  apb_transfer(1'b1, apb_reg("CTRL"), apb_ctrl(setup.mem_mask, setup.alg, "START"), data, slverr);
  check(slverr === 1'b0, $sformatf(
        "first access: first start after the repair load PSLVERR=%b", slverr));
  u_apb.set_gap(0, ApbGapMax);
  apb_errors = loading;
  apb_finish("first access", setup);
  apb_check_run("first access");
  apb_release("first access release");
endtask

// -----------------------------------------------------------------------------
// Transparency during an APB run
// -----------------------------------------------------------------------------
task automatic apb_transparency();
  /* verilator no_inline_task */
  kz_setup_t              setup;
  logic [KZ_NUM_MEMS-1:0] others;

  setup  = march_setup(16'h0C30, apb_const("ALG_MARCH_CMINUS"), 4'b0011, 1'b0);
  others = ~setup.mem_mask;
  u_sys.start_random(others);
  wait_clk(500);
  apb_start("transparency", setup);
  apb_finish("transparency", setup);
  apb_check_run("transparency");
  wait_clk(500);
  u_sys.stop_random();
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (others[mem]) begin
      check(u_sys.random_reads[mem] > 0, $sformatf("transparency: mem %0d read nothing", mem));
    end
  end

  // Released memories join the traffic
  apb_release("transparency release");
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) u_sys.forget(mem);
  u_sys.start_random('1);
  wait_clk(1000);
  u_sys.stop_random();
endtask

// -----------------------------------------------------------------------------
// Ownership across ports
// -----------------------------------------------------------------------------
task automatic apb_release_wrong_port();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  kz_record_t records[$];
  apb_word_t  word;

  // APB run: neither KZ_RUN release nor WS_BYPASS frees it
  setup = march_setup(16'h0003, apb_const("ALG_MATS_PLUS"), 4'b0001, 1'b0);
  apb_run("apb owner", setup);
  kz_func_state.owned_known = 1'b1;
  u_wsp.run_cmd(KZ_CMD_RELEASE);
  u_wsp.idle(ApbSettle);
  apb_errors |= apb_err("CMD_REFUSED");
  check(lock === 16'h0003, $sformatf("KZ_RUN release freed an APB run, lock_o 0x%04h", lock));
  u_wsp.wir1(KZ_WIR_BYPASS);
  u_wsp.idle(ApbSettle);
  check(lock === 16'h0003, $sformatf("WS_BYPASS freed an APB run, lock_o 0x%04h", lock));
  apb_load("apb owner", apb_reg("OWNED"), word);
  check(word == (apb_put("OWNED_MEMS", 16'h0003) | apb_mask("OWNED_APB")), $sformatf(
        "apb owner: OWNED 0x%08h", word));
  apb_load("apb owner", apb_reg("ERRORS"), word);
  check(word == apb_errors, $sformatf("apb owner: ERRORS 0x%08h, expected 0x%04h", word, apb_errors
        ));

  // A WSP start is refused while the APB run owns memories
  u_wsp.write_setup(march_setup(16'h0010, 2));
  u_wsp.run_cmd(KZ_CMD_RUN);
  u_wsp.idle(ApbSettle);
  apb_errors |= apb_err("CMD_REFUSED");
  check(lock === 16'h0003, $sformatf("WSP start beside an APB run, lock_o 0x%04h", lock));
  apb_clear("apb owner clear");
  apb_release("apb owner release");

  // WSP run: CTRL.release and an APB start are refused
  march_run("wsp owner", march_setup(16'h0030, 2), status);
  apb_owned = 16'h0030;
  apb_store("wsp owner", apb_reg("CTRL"), apb_ctrl('0, 0, "RELEASE"), 1'b1);
  apb_store("wsp owner", apb_reg("CTRL"), apb_ctrl(16'h0100, 2, "START"), 1'b1);
  wait_clk(ApbReleaseWait);
  check(lock === 16'h0030, $sformatf("wsp owner: lock_o 0x%04h", lock));
  apb_load("wsp owner", apb_reg("ERRORS"), word);
  check(word == apb_err("CMD_REFUSED"), $sformatf("wsp owner: ERRORS 0x%08h", word));
  apb_load("wsp owner", apb_reg("OWNED"), word);
  check(word == apb_put("OWNED_MEMS", 16'h0030), $sformatf("wsp owner: OWNED 0x%08h", word));

  // A release from the owning port while busy lands when the run ends
  setup = march_setup(16'h0030, 1);
  march_model.run(setup);
  march_model.errors[KZ_ERR_CMD_REFUSED] = 1'b1;
  kz_op_check.arm(march_model);
  march_start(setup);
  u_wsp.idle(100);
  u_wsp.run_cmd(KZ_CMD_RELEASE);
  march_wait_done(records, status);
  begin
    string messages[$];
    kz_op_check.disarm(messages);
    foreach (messages[i]) error($sformatf("deferred release: %s", messages[i]));
  end
  wait_clk(ApbReleaseWait);
  check(lock === '0, $sformatf("deferred release: lock_o 0x%04h", lock));
  apb_settled('0);
  march_check("deferred release", status, records);
  apb_clear("wsp owner clear");
endtask

// -----------------------------------------------------------------------------
// Microcode from one port while the other runs
// -----------------------------------------------------------------------------
task automatic apb_ucode_cross();
  /* verilator no_inline_task */
  logic [31:0] image[$];
  logic [31:0] intruder;
  kz_setup_t   setup;
  kz_status_t  status;
  kz_record_t  records[$];

  // Program written over APB and run over APB
  image = '{
      kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W1),
      kz_ref_elem(KZ_DIR_UP, KZ_UOP_R1, KZ_UOP_W0E, KZ_UOP_R01),
      kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R01, KZ_UOP_W0),
      kz_ref_loop(0),
      kz_ref_end()
  };
  foreach (image[i]) begin
    apb_store("ucode", apb_array("UCODE", i), image[i]);
    march_model.load_ucode(i, image[i]);
  end
  march_add_fault(5, kz_stuck_at(kz_cell(1'b0, 'h33, 12), 1'b1));
  apb_run("apb ucode", march_setup(16'h0021, 0, 4'b0011, 1'b0));
  apb_release("apb ucode release");

  // APB write during a WSP run is refused with PSLVERR
  intruder = kz_ref_elem(KZ_DIR_UP, KZ_UOP_W0, KZ_UOP_R1);
  setup    = march_setup(16'h0040, 1, 4'b1111);
  march_model.run(setup);
  kz_op_check.arm(march_model);
  march_start(setup);
  u_wsp.idle(40);
  apb_store("ucode during WSP run", apb_array("UCODE", 1), intruder, 1'b1);
  march_model.errors[KZ_ERR_UCODE_BUSY] = 1'b1;
  march_finish(setup, records, status);
  march_check("ucode during WSP run", status, records);
  march_release();
  u_wsp.run_cmd(KZ_CMD_CLEAR);
  march_model.clear_errors();
  u_wsp.idle(ApbSettle);
  apb_settled('0);

  // WSP write during an APB run is refused and raises the error interrupt
  apb_store("irq", apb_reg("IRQ_ENABLE"), apb_mask("IRQ_ERROR"));
  setup = march_setup(16'h0040, 1, 4'b1111, 1'b0);
  apb_start("ucode during APB run", setup);
  mp_ucode_write(1, intruder);
  u_wsp.idle(ApbSettle);
  check(irq === 1'b1, "ucode during APB run: no error interrupt");
  apb_errors |= apb_err("UCODE_BUSY");
  apb_finish("ucode during APB run", setup);
  apb_check_run("ucode during APB run");
  apb_store("irq", apb_reg("IRQ_ENABLE"), '0);
  apb_store("irq", apb_reg("IRQ_STATUS"), '1);
  apb_clear("ucode clear");
  apb_release("ucode during APB run release");

  // Both refused writes left the program alone
  apb_run("program kept", march_setup(16'h0021, 0, 4'b0011, 1'b0));
  apb_release("program kept release");
endtask

// -----------------------------------------------------------------------------
// Errors cleared from both ports
// -----------------------------------------------------------------------------
task automatic apb_clear_errors();
  /* verilator no_inline_task */
  apb_word_t  word;
  kz_status_t status;

  apb_store("irq", apb_reg("IRQ_ENABLE"), apb_mask("IRQ_ERROR"));

  // Refused APB starts: empty mask and an unknown algorithm
  apb_store("empty mask", apb_reg("CTRL"), apb_ctrl('0, 1, "START"), 1'b1);
  apb_store("alg 9", apb_reg("CTRL"), apb_ctrl(16'h0001, 9, "START"), 1'b1);
  wait_clk(4);
  apb_load("errors", apb_reg("ERRORS"), word);
  check(word == (apb_err("START_MASK") | apb_err("START_ALG")), $sformatf(
        "refused starts: ERRORS 0x%08h", word));
  check(irq === 1'b1, "refused starts: no error interrupt");
  u_wsp.idle(KZ_TB_STATUS_AGE + 2);
  u_wsp.read_status(status);
  check(status.errors == KZ_ERR_W'(word), $sformatf(
        "KZ_STATUS errors 0x%04h, APB 0x%04h", status.errors, word));

  // Cleared from the WSP, seen over APB
  u_wsp.run_cmd(KZ_CMD_CLEAR);
  u_wsp.idle(ApbSettle);
  apb_load("wsp clear", apb_reg("ERRORS"), word);
  check(word == '0, $sformatf("KZ_RUN clear: ERRORS 0x%08h", word));

  // The error event stays until written off, and a new error sets it again
  apb_load("irq", apb_reg("IRQ_STATUS"), word);
  check(word == apb_mask("IRQ_ERROR"), $sformatf("IRQ_STATUS 0x%08h", word));
  apb_store("irq", apb_reg("IRQ_STATUS"), apb_mask("IRQ_ERROR"));
  wait_clk(2);
  check(irq === 1'b0, "irq_o high after W1C");

  // Refused WSP start, cleared from APB, seen over the WSP
  u_wsp.write_setup(march_setup('0, 1));
  u_wsp.run_cmd(KZ_CMD_RUN);
  u_wsp.idle(ApbSettle);
  apb_load("wsp refusal", apb_reg("ERRORS"), word);
  check(word == apb_err("START_MASK"), $sformatf("WSP refusal: ERRORS 0x%08h", word));
  check(irq === 1'b1, "WSP refusal: no error interrupt");
  apb_clear("apb clear");
  u_wsp.idle(KZ_TB_STATUS_AGE + 2);
  u_wsp.read_status(status);
  check(status.errors == '0, $sformatf("CTRL.clear: KZ_STATUS errors 0x%04h", status.errors));

  // An error already set raises its event again
  apb_store("irq", apb_reg("IRQ_STATUS"), '1);
  apb_store("empty mask", apb_reg("CTRL"), apb_ctrl('0, 1, "START"), 1'b1);
  apb_store("irq", apb_reg("IRQ_STATUS"), '1);
  wait_clk(2);
  check(irq === 1'b0, "irq_o high after W1C");
  apb_store("empty mask again", apb_reg("CTRL"), apb_ctrl('0, 1, "START"), 1'b1);
  wait_clk(2);
  check(irq === 1'b1, "an error bit already set raised no event");
  apb_store("irq", apb_reg("IRQ_ENABLE"), '0);
  apb_store("irq", apb_reg("IRQ_STATUS"), '1);
  apb_clear("final clear");
endtask

// -----------------------------------------------------------------------------
// Firmware repair flow
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int unsigned            ApbRepairWait = 64;       // clk_i cycles for the repair path
localparam int unsigned            ApbLineMem    = 5;        // 512 x 32, mux 4, 2 and 2 spares
localparam int unsigned            ApbCellMem    = 2;        // 4,096 x 16, mux 4, 2 and 2 spares
localparam int unsigned            ApbLineRow    = 100;
localparam int unsigned            ApbCellAddr   = 'h7A3;
localparam int unsigned            ApbCellBit    = 9;
localparam logic [KZ_NUM_MEMS-1:0] ApbRepairMask = 16'h1024; // memory 12 runs without faults
// verilog_format: on

kz_ref_bira_pkg::kz_bira_model apb_bira[KZ_NUM_MEMS];
kz_repair_t                    apb_segments[KZ_NUM_MEMS];

// Analyzer models follow the failing reads of the last march model run
function automatic void apb_bira_predict(input kz_setup_t setup);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    kz_ref_bira_pkg::kz_bira_read_t reads[$];
    if (!setup.mem_mask[mem] || !setup.raw) continue;
    kz_ref_bira_pkg::kz_bira_replay(MEM_CFG[mem], kz_fault_list[mem], march_model.accesses[mem],
                                    reads);
    apb_bira[mem].run(setup.spare_region, reads, 1'b1, apb_segments[mem]);
  end
endfunction

// The four REPAIR[m] words of a solution
function automatic apb_word_t apb_repair_word(input kz_bira_sol_t sol, input int unsigned index);
  case (index)
    0: begin
      return apb_put("REPAIR_VALID", sol.valid) | apb_put("REPAIR_REPAIRABLE", sol.repairable) |
          apb_put("REPAIR_SPARES_TESTED", sol.spares_tested) |
          apb_put("REPAIR_ROW_EN", sol.repair.row_en) | apb_put("REPAIR_COL_EN", sol.repair.col_en);
    end
    1: begin
      return apb_put("REPAIR_ROW_ADDR_LO", sol.repair.row_addr[0]) |
          apb_put("REPAIR_ROW_ADDR_HI", sol.repair.row_addr[1]);
    end
    2: begin
      return apb_put("REPAIR_ROW_ADDR_LO", sol.repair.row_addr[2]) |
          apb_put("REPAIR_ROW_ADDR_HI", sol.repair.row_addr[3]);
    end
    default: begin
      apb_word_t word;
      word = '0;
      for (int unsigned col = 0; col < KZ_SPARE_MAX; col++) begin
        word |= apb_put($sformatf("REPAIR_COL_BIT%0d", col), sol.repair.col_bit[col]);
      end
      return word;
    end
  endcase
endfunction

// REPAIR[m] of every memory, SOFT_REPAIR and REPAIRABLE against the models
task automatic apb_check_solutions(input string label);
  /* verilator no_inline_task */
  apb_word_t              word;
  apb_word_t              status;
  logic [KZ_NUM_MEMS-1:0] valid_mask;
  logic [KZ_NUM_MEMS-1:0] repairable_mask;
  bit                     all_repairable;

  valid_mask      = '0;
  repairable_mask = '0;
  all_repairable  = 1'b1;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    kz_bira_sol_t expected;
    // A ROM has no analyzer, and its solution reads 0 in every field
    expected = kz_is_rom(MEM_CFG[mem]) ? '0 : apb_bira[mem].sol;
    check(apb_bira[mem].exact, $sformatf("%s: analyzer model of mem %0d is not exact", label, mem));
    for (int unsigned index = 0; index < apb_const("REPAIR_WORDS"); index++) begin
      apb_load(label, apb_array("REPAIR", mem, index), word);
      check(word == apb_repair_word(expected, index), $sformatf(
            "%s: REPAIR[%0d] word %0d 0x%08h, expected 0x%08h (%s)",
            label,
            mem,
            index,
            word,
            apb_repair_word(
                expected, index
            ),
            kz_ref_bira_pkg::kz_bira_sol_str(
                expected
            )
            ));
    end
    valid_mask[mem]      = expected.valid;
    repairable_mask[mem] = expected.valid && expected.repairable;
    if (expected.valid && !expected.repairable) all_repairable = 1'b0;
  end

  apb_load(label, apb_reg("SOFT_REPAIR"), word);
  check(apb_get("SOFT_REPAIR_VALID", word) == valid_mask, $sformatf(
        "%s: SOFT_REPAIR valid 0x%04h, expected 0x%04h",
        label,
        apb_get(
            "SOFT_REPAIR_VALID", word
        ),
        valid_mask
        ));
  apb_load(label, apb_reg("REPAIRABLE"), word);
  check(
      apb_get("REPAIRABLE", word) == repairable_mask, $sformatf(
      "%s: REPAIRABLE 0x%04h, expected 0x%04h", label, apb_get("REPAIRABLE", word), repairable_mask
      ));
  apb_read_status(label, status);
  check(apb_flag("STATUS_REPAIRABLE", status) == (valid_mask != '0 && all_repairable), $sformatf(
        "%s: STATUS.repairable %b with valid 0x%04h and repairable 0x%04h",
        label,
        apb_flag(
            "STATUS_REPAIRABLE", status
        ),
        valid_mask,
        repairable_mask
        ));
endtask

// Raw run over APB with the done interrupt, then the analyzer models
task automatic apb_raw_run(input string label, input bit spare_region);
  /* verilator no_inline_task */
  kz_setup_t setup;
  setup              = march_setup(ApbRepairMask, apb_const("ALG_MARCH_CMINUS"), 4'b0001, 1'b0);
  setup.raw          = 1'b1;
  setup.spare_region = spare_region;
  apb_store(label, apb_reg("IRQ_STATUS"), '1);
  apb_run(label, setup);
  check(irq === 1'b1, $sformatf("%s: no done interrupt", label));
  check(apb_seen_irq == apb_mask("IRQ_DONE"), $sformatf("%s: IRQ_STATUS 0x%08h", label, apb_seen_irq
        ));
  apb_bira_predict(setup);
  apb_check_solutions(label);
endtask

function automatic void apb_check_segments(input string label);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    check(mem_repair[mem] === apb_segments[mem], $sformatf(
          "%s: mem %0d repair pins %s, expected %s",
          label,
          mem,
          kz_ref_bira_pkg::kz_bira_repair_str(
              mem_repair[mem]
          ),
          kz_ref_bira_pkg::kz_bira_repair_str(
              apb_segments[mem]
          )
          ));
  end
endfunction

// CTRL.soft_repair always completes on the bus. A refusal by the repair path
// shows only as KZ_ERR_REPAIR_REFUSED afterwards.
task automatic apb_soft_repair_cmd(input string label, input bit refused);
  /* verilator no_inline_task */
  apb_word_t word;
  apb_store(label, apb_reg("IRQ_STATUS"), '1);
  apb_store(label, apb_reg("CTRL"), apb_ctrl('0, 0, "SOFT_REPAIR"));
  wait_clk(ApbRepairWait);
  if (!refused) begin
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (apb_bira[mem].sol.valid) apb_segments[mem] = apb_bira[mem].sol.repair;
    end
  end
  apb_load(label, apb_reg("ERRORS"), word);
  check(KZ_ERR_W'(word) == (refused ? apb_err("REPAIR_REFUSED") : '0), $sformatf(
        "%s: ERRORS 0x%08h after CTRL.soft_repair, refusal expected %b", label, word, refused));
  apb_load(label, apb_reg("IRQ_STATUS"), word);
  check(word == (refused ? apb_mask("IRQ_ERROR") : '0), $sformatf(
        "%s: IRQ_STATUS 0x%08h after CTRL.soft_repair", label, word));
  apb_check_segments(label);
endtask

task automatic apb_soft_repair();
  /* verilator no_inline_task */
  kz_fault_t              faults[$];
  kz_setup_t              setup;
  int unsigned            cell_mem;
  int unsigned            cell_addr;
  int unsigned            cell_bit;
  int unsigned            line_row;
  logic [KZ_NUM_MEMS-1:0] faulty;

  // Fault sites from the built cluster. The stuck cell goes to the first
  // memory of the run, other than the line memory, with a spare row and a
  // spare column, and both sites wrap into the memory's own geometry.
  cell_mem = ApbCellMem;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (ApbRepairMask[mem] && mem != ApbLineMem && MEM_CFG[mem].spare_rows != 0 &&
        MEM_CFG[mem].spare_cols != 0) begin
      cell_mem = mem;
      break;
    end
  end
  cell_addr = ApbCellAddr % (1 << MEM_CFG[cell_mem].depth_log2);
  cell_bit  = ApbCellBit % int'(MEM_CFG[cell_mem].width);
  line_row  = ApbLineRow % (1 << (MEM_CFG[ApbLineMem].depth_log2 - MEM_CFG[ApbLineMem].mux_log2));
  faulty    = KZ_NUM_MEMS'(1) << ApbLineMem | KZ_NUM_MEMS'(1) << cell_mem;
  check(MEM_CFG[ApbLineMem].spare_rows != 0 && MEM_CFG[cell_mem].spare_rows != 0,
        "the cluster has no memory with spares for the faults");
  $display("%t soft repair faults: mem %0d row %0d, mem %0d word 0x%0h bit %0d", $realtime,
           ApbLineMem, line_row, cell_mem, cell_addr, cell_bit);

  foreach (apb_bira[mem]) begin
    apb_bira[mem]     = new(MEM_CFG[mem]);
    apb_segments[mem] = '0;
  end
  apb_check_segments("blank OTP");

  // Pins of the memories without faults must never move
  fuse_static_pins = mem_repair;
  fuse_static_mask = ~faulty;

  // Faults
  kz_dead_row(int'(MEM_CFG[ApbLineMem].width) + int'(MEM_CFG[ApbLineMem].spare_cols),
              int'(MEM_CFG[ApbLineMem].mux_log2), 1'b0, line_row, 1'b1, faults);
  foreach (faults[i]) march_add_fault(ApbLineMem, faults[i]);
  march_add_fault(cell_mem, kz_stuck_at(kz_cell(1'b0, cell_addr, cell_bit), 1'b1));
  apb_store("irq enable", apb_reg("IRQ_ENABLE"), apb_mask("IRQ_DONE") | apb_mask("IRQ_ERROR"));

  // Refused with no valid solution
  apb_soft_repair_cmd("no solution", 1'b1);
  apb_clear("no solution clear");

  // Refused while the spare rows are untested
  apb_raw_run("main before spares", 1'b0);
  check(apb_bira[ApbLineMem].sol.valid && !apb_bira[ApbLineMem].sol.spares_tested,
        "main before spares: the model has spares_tested set");
  apb_soft_repair_cmd("spares untested", 1'b1);
  apb_clear("spares untested clear");

  // Spare region, then the main array
  apb_raw_run("spare region", 1'b1);
  apb_raw_run("main array", 1'b0);
  check(apb_bira[ApbLineMem].sol.repairable && apb_bira[cell_mem].sol.repairable,
        "main array: the model finds the faults unrepairable");
  check(apb_bira[ApbLineMem].sol.repair.row_en != '0, "main array: the model spends no spare row");

  // Soft repair of the owned memories
  apb_soft_repair_cmd("soft repair", 1'b0);
  check(mem_repair[ApbLineMem] != '0 && mem_repair[cell_mem] != '0,
        "soft repair: a faulty memory was left without repair");
  $display("%t soft repair: mem %0d %s, mem %0d %s", $realtime, ApbLineMem,
           kz_ref_bira_pkg::kz_bira_repair_str(mem_repair[ApbLineMem]), cell_mem,
           kz_ref_bira_pkg::kz_bira_repair_str(mem_repair[cell_mem]));

  // The repair hides every fault from a normal march, so the prediction is
  // taken from the march model with its faults removed. The memory models
  // keep them.
  march_model.clear_faults();
  setup = march_setup(ApbRepairMask, apb_const("ALG_MARCH_CMINUS"), 4'b0011, 1'b0);
  apb_store("repaired", apb_reg("IRQ_STATUS"), '1);
  apb_run("repaired", setup);
  check(apb_flag("STATUS_GO", apb_status), "repaired: the repaired memories failed");
  check(apb_seen_irq == apb_mask("IRQ_DONE"), $sformatf("repaired: IRQ_STATUS 0x%08h", apb_seen_irq
        ));
  apb_check_segments("repaired");

  // Released memories work on the repaired lines
  apb_release("repaired release");
  fuse_functional_row("repaired release", ApbLineMem, line_row);
  fuse_functional_row("repaired release", cell_mem, cell_addr >> MEM_CFG[cell_mem].mux_log2);
  apb_check_segments("repaired release");
  fuse_static_mask = '0;
endtask

// -----------------------------------------------------------------------------
// APB start in external test and ring test
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int unsigned ApbModeSwitch = 10;   // WRCK cycles until the cells run on WRCK
localparam int unsigned ApbModeLeave  = 10;   // WRCK cycles until the cells are back on clk_i
localparam int unsigned ApbRefuseWait = 64;   // clk_i cycles watched after a refused start
// verilog_format: on

task automatic apb_start_in_mode(input string label, input kz_wir_e code, input kz_setup_t setup);
  /* verilator no_inline_task */
  apb_word_t              status_before;
  apb_word_t              status_after;
  apb_word_t              word;
  logic [KZ_NUM_MEMS-1:0] lock_before;
  int unsigned            reads_before[KZ_NUM_MEMS];
  int unsigned            writes_before[KZ_NUM_MEMS];

  // Enter the mode
  kz_func_state.owned_known = 1'b0;
  kz_func_state.run_mask    = '1;
  kz_ref_external_test      = 1'b1;
  u_wsp.wir1(code);
  u_wsp.idle(ApbModeSwitch);
  apb_read_status(label, status_before);
  check(apb_flag("STATUS_WBR_ON_WRCK", status_before), $sformatf(
        "%s: cells not on WRCK, STATUS 0x%08h", label, status_before));
  lock_before = lock;
  check(lock_before === '1, $sformatf("%s: lock_o 0x%04h in the mode", label, lock_before));

  // Refused start
  apb_store(label, apb_reg("IRQ_STATUS"), '1);
  reads_before  = mem_reads;
  writes_before = mem_writes;
  apb_watch_pins();
  expect_no_access = '1;
  apb_write_setup(label, apb_run_setup(setup));
  apb_store(label, apb_reg("CTRL"), apb_ctrl(setup.mem_mask, setup.alg, "START"), 1'b1);
  wait_clk(ApbRefuseWait);
  apb_pin_watch = 1'b0;

  // Nothing but the error bit
  apb_check_no_run(label, apb_err("START_NOT_READY"));
  apb_read_status(label, status_after);
  check(status_after == status_before, $sformatf(
        "%s: STATUS 0x%08h, before the start 0x%08h", label, status_after, status_before));
  check(lock === lock_before, $sformatf(
        "%s: lock_o 0x%04h, before the start 0x%04h", label, lock, lock_before));
  apb_load(label, apb_reg("IRQ_STATUS"), word);
  check(word == apb_mask("IRQ_ERROR"), $sformatf("%s: IRQ_STATUS 0x%08h", label, word));
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    check(
        !apb_ce_seen[mem] && mem_reads[mem] == reads_before[mem] &&
          mem_writes[mem] == writes_before[mem],
        $sformatf(
        "%s: mem %0d accessed, CE seen %b, %0d reads and %0d writes",
        label,
        mem,
        apb_ce_seen[mem],
        mem_reads[mem] - reads_before[mem],
        mem_writes[mem] - writes_before[mem]
        ));
  end
  expect_no_access = '0;
  apb_clear(label);

  // WS_BYPASS, then the mux returns to clk_i
  u_wsp.wir1(KZ_WIR_BYPASS);
  u_wsp.idle(ApbModeLeave);
  kz_ref_external_test = 1'b0;
  apb_settled('0);
  apb_read_status(label, word);
  check(!apb_flag("STATUS_WBR_ON_WRCK", word), $sformatf(
        "%s: cells still on WRCK after WS_BYPASS, STATUS 0x%08h", label, word));
  check(lock === '0, $sformatf("%s: lock_o 0x%04h after WS_BYPASS", label, lock));

  // The same start is taken
  apb_run({label, " bypass"}, setup);
  check(apb_flag("STATUS_GO", apb_status), $sformatf("%s bypass: a fault-free run failed", label));
  apb_release({label, " release"});
endtask

task automatic apb_start_extest();
  /* verilator no_inline_task */
  kz_setup_t setup;
  setup = march_setup(16'h0104, apb_const("ALG_MARCH_CMINUS"), 4'b0001, 1'b0);
  apb_start_in_mode("extest", KZ_WIR_EXTEST, setup);
  apb_start_in_mode("ring", KZ_WIR_INTEST_RING, setup);
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
// Reads drive random PWDATA, and none of them may change a register
task automatic apb_read_keeps();
  /* verilator no_inline_task */
  string     names[$];
  apb_word_t first[$];
  apb_word_t word;

  names = '{"CTRL", "SETUP", "PAUSE", "STOP_COUNT", "IRQ_ENABLE"};
  apb_store("keep", apb_reg("CTRL"), apb_ctrl(16'h0041, apb_const("ALG_MATS_PLUS"), ""));
  apb_store("keep", apb_reg("SETUP"), apb_put("SETUP_BG_SET", 4'b0011) | apb_put("SETUP_ORDER", 1));
  apb_store("keep", apb_reg("PAUSE"), apb_put("PAUSE_CYCLES", 24'h00_0123));
  apb_store("keep", apb_reg("STOP_COUNT"), apb_put("STOP_COUNT", 24'h00_0456));
  apb_store("keep", apb_reg("IRQ_ENABLE"), 32'h0000_0001);

  foreach (names[i]) begin
    apb_load(names[i], apb_reg(names[i]), word);
    first.push_back(word);
  end

  // Several reads of each register, then an idle gap
  repeat (4) begin
    foreach (names[i]) apb_load(names[i], apb_reg(names[i]), word);
  end
  apb_idle(16);

  foreach (names[i]) begin
    apb_load(names[i], apb_reg(names[i]), word);
    check(word == first[i], $sformatf(
          "%s reads 0x%08h after reads, written value read 0x%08h", names[i], word, first[i]));
  end
  check(lock === '0, $sformatf("keep: lock_o 0x%04h after reads of CTRL", lock));
  apb_read_status("keep", word);
  check(!apb_flag("STATUS_BUSY", word), $sformatf("keep: STATUS 0x%08h", word));
endtask

task automatic run_apb_test(input string name, output bit known);
  /* verilator no_inline_task */
  known = 1'b1;
  if (name.substr(0, 3) == "apb_" || name.substr(0, 7) == "session_") apb_begin();
  case (name)
    "apb_regs_header":        apb_regs_header();
    "apb_pslverr":            apb_pslverr();
    "apb_firmware_flow":      apb_firmware_flow();
    "apb_fail_run":           apb_fail_run();
    "apb_wsp_same_cycle":     apb_wsp_same_cycle();
    "apb_rst_mid_run":        apb_rst_mid_run();
    "apb_first_access":       apb_first_access();
    "apb_transparency":       apb_transparency();
    "apb_release_wrong_port": apb_release_wrong_port();
    "apb_ucode_cross":        apb_ucode_cross();
    "apb_clear_errors":       apb_clear_errors();
    "apb_soft_repair":        apb_soft_repair();
    "apb_start_extest":       apb_start_extest();
    "apb_read_keeps":         apb_read_keeps();
    "session_budget":         session_budget();
    "session_records":        session_records();
    default:                  known = 1'b0;
  endcase
endtask
