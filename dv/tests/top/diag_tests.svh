// =============================================================================
// diag_tests.svh : top-level diagnosis and reset tests
// =============================================================================

// -----------------------------------------------------------------------------
// Test settings
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int unsigned DIAG_PEEK_BITS     = 16;      // busy up to record_count
localparam int unsigned DIAG_ABORT_BOUND   = 40;      // clk_i cycles after arrival
localparam int unsigned DIAG_SYNC_JITTER   = 3;       // crossing phase spread
localparam int unsigned DIAG_START_SETTLE  = 16;      // WRCK cycles after a command
localparam int unsigned DIAG_RUN_MARGIN    = 64;      // clk_i cycles for crossings
localparam int unsigned DIAG_CAPTURE_SLACK = 4;       // run_cycles spread allowed
localparam int unsigned DIAG_READY_WRCK    = 8;       // RUN after rst_ni must be taken
localparam int unsigned DIAG_READY_EDGE    = 3;       // first WRCK edge taken after rst_ni
localparam int unsigned DIAG_RESET_EDGES   = 2;       // WRCK edges ignored after wrstn_i
localparam int unsigned DIAG_POLL_LIMIT    = 20000;
localparam int unsigned DIAG_RECORD_LIMIT  = 100000;
localparam int unsigned DIAG_MIN_CYCLES    = 1000;    // shortest test in clk_i cycles
// verilog_format: on

// -----------------------------------------------------------------------------
// Checks against the model
// -----------------------------------------------------------------------------
// Kept in a class because Verilator inlines module functions at every call.
class diag_checker;
  kz_ref_pkg::kz_ref_model    model;
  kz_ref_pkg::kz_ref_access_t seen[KZ_NUM_MEMS][$];
  int unsigned                errors;

  function new(input kz_ref_pkg::kz_ref_model model);
    this.model = model;
    errors     = 0;
  endfunction

  function void fail(input string message);
    $display("%t ERROR diag: %s", $realtime, message);
    errors++;
  endfunction

  function void clear_seen();
    foreach (seen[mem]) seen[mem].delete();
  endfunction

  // Read pins carry no data, so only a write compares data and enables.
  // The raw pin of port 0 acts on every port and is logged with each access.
  function bit same_access(input kz_ref_pkg::kz_ref_access_t observed,
                           input kz_ref_pkg::kz_ref_access_t expected);
    if (observed.we !== expected.we || observed.spare_row !== expected.spare_row ||
        observed.raw !== expected.raw || observed.addr !== expected.addr ||
        observed.port != expected.port) begin
      return 1'b0;
    end
    if (!expected.we) return 1'b1;
    return observed.wmask === expected.wmask &&
           (observed.wdata & observed.wmask) === expected.wdata;
  endfunction

  function string access_str(input kz_ref_pkg::kz_ref_access_t access);
    return $sformatf(
        "port=%0d we=%0b spare_row=%0b raw=%0b addr=0x%0h wdata=0x%0h wmask=0x%0h",
        access.port,
        access.we,
        access.spare_row,
        access.raw,
        access.addr,
        access.wdata,
        access.wmask
    );
  endfunction

  // After a stop the model's tail lists what may still follow. After an
  // abort any prefix of the full run is allowed.
  function void accesses(input bit prefix_only, input string where);
    for (int mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      int unsigned expected_size;
      int unsigned tail_size;
      expected_size = model.accesses[mem].size();
      tail_size     = model.tail[mem].size();

      if (prefix_only) begin
        if (seen[mem].size() > expected_size) begin
          fail($sformatf(
               "%s: mem %0d saw %0d accesses, the full run has %0d",
               where,
               mem,
               seen[mem].size(),
               expected_size
               ));
        end
      end else if (seen[mem].size() < expected_size ||
                   seen[mem].size() > expected_size + tail_size) begin
        fail($sformatf(
             "%s: mem %0d saw %0d accesses, model %0d (tail %0d)",
             where,
             mem,
             seen[mem].size(),
             expected_size,
             tail_size
             ));
      end

      foreach (seen[mem][i]) begin
        kz_ref_pkg::kz_ref_access_t expected;
        if (i < expected_size) expected = model.accesses[mem][i];
        else if (i < expected_size + tail_size) expected = model.tail[mem][i-expected_size];
        else break;
        if (!same_access(seen[mem][i], expected)) begin
          fail($sformatf(
               "%s: mem %0d access %0d\n  seen     %s\n  expected %s",
               where,
               mem,
               i,
               access_str(
                   seen[mem][i]
               ),
               access_str(
                   expected
               )
               ));
          break;
        end
      end
    end
  endfunction

  function string record_diff(input kz_record_t observed, input kz_record_t expected);
    string fields;
    fields = "";
    if (observed.seq !== expected.seq) fields = {fields, " seq"};
    if (observed.mem !== expected.mem) fields = {fields, " mem"};
    if (observed.session !== expected.session) fields = {fields, " session"};
    if (observed.bg !== expected.bg) fields = {fields, " bg"};
    if (observed.elem !== expected.elem) fields = {fields, " elem"};
    if (observed.op_idx !== expected.op_idx) fields = {fields, " op_idx"};
    if (observed.uop !== expected.uop) fields = {fields, " uop"};
    if (observed.addr !== expected.addr) fields = {fields, " addr"};
    if (observed.port !== expected.port) fields = {fields, " port"};
    if (observed.companion !== expected.companion) fields = {fields, " companion"};
    if (observed.syndrome !== expected.syndrome) fields = {fields, " syndrome"};
    return fields;
  endfunction

  function void records(ref kz_record_t drained[$], input bit prefix_only, input string where);
    int unsigned expected_size;
    int unsigned count;
    expected_size = model.records.size();
    if (prefix_only ? drained.size() > expected_size : drained.size() != expected_size) begin
      fail($sformatf("%s: %0d records drained, model has %0d", where, drained.size(), expected_size
           ));
    end

    count = (drained.size() < expected_size) ? drained.size() : expected_size;
    for (int unsigned i = 0; i < count; i++) begin
      if (drained[i] !== model.records[i]) begin
        fail($sformatf(
             "%s: record %0d differs in%s\n  seen     %s\n  expected %s",
             where,
             i,
             record_diff(
                 drained[i], model.records[i]
             ),
             kz_record_str(
                 drained[i]
             ),
             kz_record_str(
                 model.records[i]
             )
             ));
        return;
      end
    end
  endfunction

  function void counters(input kz_status_t status, input string where);
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (status.fail_count[mem] != KZ_COUNT_W'(model.fail_count[mem])) begin
        fail($sformatf(
             "%s: fail_count[%0d] %0d, model %0d",
             where,
             mem,
             status.fail_count[mem],
             model.fail_count[mem]
             ));
      end
    end
    if (status.fail_mask !== model.fail_mask) begin
      fail($sformatf("%s: fail_mask 0x%04h, model 0x%04h", where, status.fail_mask, model.fail_mask
           ));
    end
  endfunction

  // Final status of a run that ended by itself
  function void final_status(input kz_status_t status, input string where);
    if (status.busy || !status.done) begin
      fail($sformatf("%s: run not ended: %s", where, kz_status_str(status)));
    end
    if (status.go !== model.go || status.stopped !== model.stopped) begin
      fail($sformatf(
           "%s: go %0b stopped %0b, model go %0b stopped %0b",
           where,
           status.go,
           status.stopped,
           model.go,
           model.stopped
           ));
    end
    if (model.stopped && status.stop_point !== model.stop_point) begin
      fail($sformatf(
           "%s: stop_point 0x%09h, model 0x%09h", where, status.stop_point, model.stop_point));
    end
    if (status.aborted || status.errors != '0) begin
      fail($sformatf("%s: aborted or errors: %s", where, kz_status_str(status)));
    end
    counters(status, where);
  endfunction

  // Status once a drain has emptied the FIFO
  function void drained_status(input kz_status_t status, input string where);
    if (status.record_count != 0 || status.records_waiting || status.frozen) begin
      fail($sformatf("%s: FIFO not empty after the drain: %s", where, kz_status_str(status)));
    end
  endfunction

  function int unsigned model_total();
    int unsigned total;
    total = 0;
    foreach (model.fail_count[mem]) total += model.fail_count[mem];
    return total;
  endfunction
endclass

kz_ref_pkg::kz_ref_model diag_model;
diag_checker             diag_check;
bit                      diag_watch;
longint unsigned         diag_start_cycle;

// -----------------------------------------------------------------------------
// Pin access log
// -----------------------------------------------------------------------------
// The ports of one memory are logged in increasing port order within a
// cycle, as the model lists the accesses of one op
always @(posedge clk_i) begin
  if (diag_watch) begin
    for (int mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      for (int port = 0; port < KZ_PORTS_MAX; port++) begin
        kz_mem_port_req_t pins;
        pins = mp_pins(mem, port);
        if (pins.ce === 1'b1) begin
          kz_ref_pkg::kz_ref_access_t access;
          access.port      = port;
          access.we        = pins.we;
          access.spare_row = pins.spare_row;
          access.raw       = mem_req[mem].raw;
          access.addr      = pins.addr;
          access.wdata     = pins.wdata;
          access.wmask     = pins.wmask;
          diag_check.seen[mem].push_back(access);
        end
      end
    end
  end
end

// -----------------------------------------------------------------------------
// Serial port requests
// -----------------------------------------------------------------------------
task automatic diag_idle(input int unsigned cycles);
  /* verilator no_inline_task */
  u_wsp.idle(cycles);
endtask

task automatic diag_write_setup(input kz_setup_t setup);
  /* verilator no_inline_task */
  u_wsp.write_setup(setup);
endtask

task automatic diag_run_cmd(input kz_cmd_e cmd);
  /* verilator no_inline_task */
  u_wsp.run_cmd(cmd);
endtask

task automatic diag_read_status(output kz_status_t status);
  /* verilator no_inline_task */
  u_wsp.read_status(status);
endtask

task automatic diag_peek_status(input int unsigned bits, output kz_status_t status);
  /* verilator no_inline_task */
  u_wsp.peek_status(bits, status);
endtask

task automatic diag_read_record(output bit valid, output kz_record_t rec);
  /* verilator no_inline_task */
  u_wsp.read_record(valid, rec);
endtask

task automatic diag_ucode_write(input logic [KZ_UCODE_ADDR_W-1:0] addr,
                                input logic [KZ_UCODE_W-1:0] data);
  /* verilator no_inline_task */
  mp_ucode_write(addr, data);
endtask

task automatic diag_reset_wsp();
  /* verilator no_inline_task */
  u_wsp.reset_wsp();
endtask

task automatic diag_select(input kz_wir_e code);
  /* verilator no_inline_task */
  u_wsp.select(code);
endtask

task automatic diag_scan(input int unsigned length, input kz_scan_t data_in,
                         output kz_scan_t data_out, input bit capture, input bit update);
  /* verilator no_inline_task */
  u_wsp.scan(1'b0, length, data_in, data_out, capture, update);
endtask

// -----------------------------------------------------------------------------
// Setup and faults
// -----------------------------------------------------------------------------
function automatic kz_setup_t diag_setup(input logic [KZ_NUM_MEMS-1:0] mem_mask,
                                         input int unsigned alg, input logic [3:0] bg_set,
                                         input logic record_en);
  kz_setup_t setup;
  setup           = '0;
  setup.mem_mask  = mem_mask;
  setup.alg       = KZ_ALG_W'(alg);
  setup.bg_set    = bg_set;
  setup.order     = KZ_ORDER_FAST_COLUMN;
  setup.record_en = record_en;
  setup.stop_mode = KZ_STOP_NONE;
  return setup;
endfunction

function automatic void diag_stuck(input int unsigned mem, input int unsigned addr,
                                   input int unsigned bit_idx, input logic value);
  kz_fault_t fault;
  fault = kz_stuck_at(kz_cell(1'b0, addr, bit_idx), value);
  kz_add_fault(mem, fault);
  diag_model.add_fault(mem, fault);
endfunction

function automatic void diag_clear_faults();
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) kz_clear_faults(mem);
  diag_model.clear_faults();
endfunction

// -----------------------------------------------------------------------------
// Run control
// -----------------------------------------------------------------------------
// diag_start_cycle holds the clk_i count right after the RUN update
task automatic diag_start(input kz_setup_t setup);
  /* verilator no_inline_task */
  diag_check.clear_seen();
  diag_watch = 1'b1;
  diag_write_setup(setup);
  diag_run_cmd(KZ_CMD_RUN);
  diag_start_cycle = clk_cycles;
  diag_model.run(setup);
  diag_idle(DIAG_START_SETTLE);
endtask

// Polls until the run has ended. The FIFO must have room for every record.
task automatic diag_wait_idle(output kz_status_t status);
  /* verilator no_inline_task */
  int unsigned polls;
  polls = 0;
  do begin
    diag_peek_status(DIAG_PEEK_BITS, status);
    polls++;
  end while (status.busy && polls < DIAG_POLL_LIMIT);
  if (status.busy) error("run still busy after the poll limit");
  diag_read_status(status);
endtask

// Polls until the march is held with a full FIFO
task automatic diag_wait_frozen(output kz_status_t status);
  /* verilator no_inline_task */
  int unsigned polls;
  polls = 0;
  do begin
    diag_peek_status(DIAG_PEEK_BITS, status);
    polls++;
  end while (!(status.frozen && int'(status.record_count) == KZ_FIFO_DEPTH) && status.busy &&
             polls < DIAG_POLL_LIMIT);
  if (!(status.frozen && int'(status.record_count) == KZ_FIFO_DEPTH && status.busy)) begin
    error($sformatf("march not frozen with a full FIFO: %s", kz_status_str(status)));
  end
endtask

// Drains while the run goes on and returns once it has ended with the FIFO
// empty. A status snapshot can be 8 WRCK cycles old, so one more KZ_DIAG
// capture follows the status that reports an empty FIFO.
task automatic diag_drain(ref kz_record_t records[$]);
  /* verilator no_inline_task */
  bit          valid;
  bit          last_try;
  kz_record_t  rec;
  kz_status_t  status;
  int unsigned polls;
  polls    = 0;
  last_try = 1'b0;
  forever begin
    diag_read_record(valid, rec);
    if (valid) begin
      records.push_back(rec);
      last_try = 1'b0;
      if (records.size() > DIAG_RECORD_LIMIT) begin
        error($sformatf("more than %0d records drained", DIAG_RECORD_LIMIT));
        return;
      end
      continue;
    end
    if (last_try) return;

    diag_peek_status(DIAG_PEEK_BITS, status);
    polls++;
    if (polls > DIAG_POLL_LIMIT) begin
      error("drain did not finish within the poll limit");
      return;
    end
    last_try = !status.busy && !status.records_waiting;
  end
endtask

// Drain, then compare records, status and pin accesses
task automatic diag_finish_run(input string where, output kz_status_t status);
  /* verilator no_inline_task */
  kz_record_t records[$];
  diag_drain(records);
  diag_read_status(status);
  diag_check.records(records, 1'b0, where);
  diag_check.final_status(status, where);
  diag_check.accesses(1'b0, where);
  diag_check.drained_status(status, where);
endtask

// -----------------------------------------------------------------------------
// Microcode
// -----------------------------------------------------------------------------
function automatic logic [KZ_UCODE_W-1:0] diag_element(input kz_dir_e dir, input kz_uop_t ops[$]);
  kz_insn_t insn;
  insn       = '0;
  insn.kind  = KZ_INSN_ELEM;
  insn.dir   = dir;
  insn.count = 3'(ops.size());
  foreach (ops[i]) insn.ops[i] = ops[i];
  return insn;
endfunction

function automatic logic [KZ_UCODE_W-1:0] diag_end_insn();
  kz_insn_t insn;
  insn      = '0;
  insn.kind = KZ_INSN_END;
  return insn;
endfunction

task automatic diag_load_ucode(input logic [KZ_UCODE_W-1:0] image[$]);
  /* verilator no_inline_task */
  foreach (image[i]) begin
    diag_ucode_write(KZ_UCODE_ADDR_W'(i), image[i]);
    diag_model.load_ucode(i, image[i]);
  end
endtask

// -----------------------------------------------------------------------------
// Records on consecutive cycles
// -----------------------------------------------------------------------------
// Ten stuck-at-1 cells on single-port memory 8 give 30 fails, so the FIFO
// never fills. Element 5 reads every cycle, so its ten fails arrive back to
// back. Memory 0 would fail in both of its port passes and fill the FIFO.
localparam int unsigned DIAG_BACK_MEM = 8;

task automatic diag_back_to_back();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      clean;
  kz_status_t      status;

  setup = diag_setup(16'(1) << DIAG_BACK_MEM, 1, KZ_BG_SOLID, 1'b1);

  // Reference run without faults
  diag_start(setup);
  diag_wait_idle(clean);
  diag_check.final_status(clean, "clean run");

  for (int unsigned addr = 0; addr < 10; addr++) diag_stuck(DIAG_BACK_MEM, addr, 3, 1'b1);
  diag_start(setup);
  diag_wait_idle(status);
  if (int'(status.record_count) != diag_model.records.size()) begin
    error($sformatf(
          "record_count %0d before the drain, model %0d",
          status.record_count,
          diag_model.records.size()
          ));
  end
  if (status.frozen_cycles != 0) begin
    error($sformatf("frozen for %0d cycles with room in the FIFO", status.frozen_cycles));
  end
  if (status.run_cycles != clean.run_cycles) begin
    error($sformatf("run_cycles %0d with fails, %0d without", status.run_cycles, clean.run_cycles));
  end
  $display("%t back to back: %0d records, run_cycles %0d with fails and %0d without, frozen %0d",
           $realtime, diag_model.records.size(), status.run_cycles, clean.run_cycles,
           status.frozen_cycles);
  diag_finish_run("back to back", status);
endtask

// -----------------------------------------------------------------------------
// Two thousand fails drained at the WRCK rate
// -----------------------------------------------------------------------------
// Stuck-at-1 cells fail the three R0 reads of March C- on a solid
// background, so each cell is worth three records, and three in each port
// pass of memories 0 and 6. The map gives 3 x 403 + 6 x 100 + 6 x 32 = 2,001.
task automatic diag_2000_fails();
  /* verilator no_inline_task */
  localparam int unsigned TargetFails = 2000;
  kz_setup_t       setup;
  kz_status_t      status;
  kz_record_t      records[$];
  int unsigned     total;

  for (int unsigned addr = 0; addr < 403; addr++) diag_stuck(15, addr * 2, addr % 12, 1'b1);
  for (int unsigned addr = 0; addr < 100; addr++) diag_stuck(6, 2 * addr, 0, 1'b1);
  for (int unsigned addr = 0; addr < 32; addr++) diag_stuck(0, 2 * addr, 7, 1'b1);

  setup = diag_setup(16'h8041, 1, KZ_BG_SOLID, 1'b1);
  diag_start(setup);
  total = diag_check.model_total();
  $display("TARGET diag_2000_fail_count %0d %0d %s", total, TargetFails,
           total >= TargetFails ? "PASS" : "MISS");
  if (total < TargetFails) begin
    error($sformatf("model predicts %0d fails, fewer than %0d", total, TargetFails));
  end

  diag_drain(records);
  diag_read_status(status);
  diag_check.records(records, 1'b0, "2000 fails");
  diag_check.final_status(status, "2000 fails");
  diag_check.accesses(1'b0, "2000 fails");
  for (int unsigned i = 1; i < records.size(); i++) begin
    if (records[i].seq != records[i-1].seq + 1'b1) begin
      error($sformatf("sequence gap after record %0d", i - 1));
      break;
    end
  end
  $display("TARGET diag_2000_records_drained %0d - INFO", records.size());
  $display("TARGET diag_2000_run_cycles %0d - INFO", status.run_cycles);
  $display("TARGET diag_2000_frozen_cycles %0d - INFO", status.frozen_cycles);
  $display("TARGET diag_2000_pause_cycles %0d - INFO", status.pause_cycles);
endtask

// -----------------------------------------------------------------------------
// FIFO full on the last read of a down element
// -----------------------------------------------------------------------------
// March RAW on memory 0. Up to the end of element 3 the stuck-at-0 cells at
// addresses 0 to 4 are worth five fails each and the stuck-at-1 cell at
// address 5 seven, so record 31 is the R1 at address 0 that closes element 3.
task automatic diag_fifo_full_down_last();
  /* verilator no_inline_task */
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned LastElem = 3;
  localparam int unsigned LastOp   = 5;
  // verilog_format: on
  kz_setup_t       setup;
  kz_status_t      status;
  kz_record_t      last;

  for (int unsigned addr = 0; addr < 5; addr++) diag_stuck(0, addr, 0, 1'b0);
  diag_stuck(0, 5, 0, 1'b1);
  setup = diag_setup(16'h0001, 3, KZ_BG_SOLID, 1'b1);
  diag_start(setup);

  if (diag_model.records.size() <= KZ_FIFO_DEPTH) begin
    error($sformatf("model predicts only %0d records", diag_model.records.size()));
    return;
  end
  last = diag_model.records[KZ_FIFO_DEPTH-1];
  if (last.mem != 0 || int'(last.elem) != LastElem || int'(last.op_idx) != LastOp ||
      last.addr != 0) begin
    error($sformatf("record 31 is not the last read of element 3: %s", kz_record_str(last)));
  end

  diag_wait_frozen(status);
  diag_finish_run("fill on down element", status);
  if (status.frozen_cycles == 0) error("frozen_cycles is 0 after a freeze");
endtask

// -----------------------------------------------------------------------------
// Sixteen memories failing on disjoint ops with a full FIFO
// -----------------------------------------------------------------------------
// Memory 0 fails at steps 0 to 39 of element 1 and fills the FIFO. Memory i
// then fails alone at step 41 + i while the FIFO is still full. A ROM has no
// single reads to fail and only runs its ROM session after the RAMs.
task automatic diag_disjoint_16();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;

  for (int unsigned addr = 0; addr < 40; addr++) diag_stuck(0, addr, 1, 1'b1);
  for (int unsigned mem = 1; mem < KZ_NUM_MEMS; mem++) begin
    if (!kz_is_rom(MEM_CFG[mem])) diag_stuck(mem, 41 + mem, 2, 1'b1);
  end
  setup = diag_setup(16'hFFFF, 1, KZ_BG_SOLID, 1'b1);
  diag_start(setup);

  diag_wait_frozen(status);
  diag_finish_run("disjoint 16", status);
endtask

// -----------------------------------------------------------------------------
// Grants against a nearly full FIFO
// -----------------------------------------------------------------------------
// Every memory fails at addresses 0 to 7, so element 1 offers sixteen
// records per read while the drain keeps the FIFO near full.
task automatic diag_grant_near_full();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;

  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    for (int unsigned addr = 0; addr < 8; addr++) diag_stuck(mem, addr, (addr + mem) % 8, 1'b1);
  end
  setup = diag_setup(16'hFFFF, 1, KZ_BG_SOLID, 1'b1);
  diag_start(setup);
  diag_finish_run("near full", status);
endtask

// -----------------------------------------------------------------------------
// Go/no-go beyond 65,535 fails
// -----------------------------------------------------------------------------
// A program that writes 1 and then reads 0 five times fails every read with
// no fault at all, 81,920 fails on the 16,384 words of memory 1.
task automatic diag_gonogo_65k();
  /* verilator no_inline_task */
  logic [KZ_UCODE_W-1:0] image[$];
  kz_uop_t         ops[$];
  kz_setup_t       setup;
  kz_status_t      status;
  kz_record_t      rec;
  bit              valid;

  ops = '{KZ_UOP_W1, KZ_UOP_R0, KZ_UOP_R0, KZ_UOP_R0, KZ_UOP_R0, KZ_UOP_R0};
  image.push_back(diag_element(KZ_DIR_UP, ops));
  image.push_back(diag_end_insn());
  diag_load_ucode(image);

  setup = diag_setup(16'h0002, 0, KZ_BG_SOLID, 1'b0);
  diag_start(setup);
  if (diag_model.fail_count[1] <= 65535) begin
    error($sformatf("model predicts only %0d fails", diag_model.fail_count[1]));
  end

  diag_wait_idle(status);
  diag_check.final_status(status, "go/no-go");
  diag_check.accesses(1'b0, "go/no-go");
  if (status.records_waiting || status.record_count != 0 || status.frozen_cycles != 0) begin
    error($sformatf("record written or freeze in go/no-go: %s", kz_status_str(status)));
  end
  diag_read_record(valid, rec);
  if (valid) error($sformatf("record offered in go/no-go: %s", kz_record_str(rec)));
endtask

// -----------------------------------------------------------------------------
// One status capture after a long march
// -----------------------------------------------------------------------------
task automatic diag_status_once_after();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  kz_record_t      records[$];

  diag_stuck(13, 100, 4, 1'b1);
  diag_stuck(13, 8000, 9, 1'b0);
  diag_stuck(3, 700, 70, 1'b1);
  diag_stuck(1, 16383, 31, 1'b0);
  setup = diag_setup(16'hFFFF, 1, KZ_BG_SOLID, 1'b1);
  diag_start(setup);

  // End of the run from the model, then the snapshot age
  wait_clk(int'(diag_model.run_limit()) + DIAG_RUN_MARGIN);
  diag_idle(KZ_TB_STATUS_AGE);
  diag_read_status(status);
  diag_check.final_status(status, "single capture");
  if (int'(status.record_count) != diag_model.records.size()) begin
    error($sformatf("record_count %0d, model %0d", status.record_count, diag_model.records.size()));
  end

  diag_drain(records);
  diag_check.records(records, 1'b0, "single capture");
  diag_check.accesses(1'b0, "single capture");
endtask

// -----------------------------------------------------------------------------
// Status captures during a march
// -----------------------------------------------------------------------------
task automatic diag_status_during();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      quiet;
  kz_status_t      status;
  kz_status_t      previous;
  int unsigned     busy_captures;

  for (int unsigned addr = 0; addr < 16384; addr += 512) begin
    diag_stuck(1, addr, (addr / 512) % 32, 1'b1);
  end
  for (int unsigned addr = 0; addr < 64; addr += 2) diag_stuck(0, addr, 5, 1'b1);
  setup = diag_setup(16'hFFFF, 1, KZ_BG_SOLID | KZ_BG_CHECKER, 1'b0);

  // Run without captures
  diag_start(setup);
  wait_clk(int'(diag_model.run_limit()) + DIAG_RUN_MARGIN);
  diag_idle(KZ_TB_STATUS_AGE);
  diag_read_status(quiet);
  diag_check.final_status(quiet, "quiet run");

  // Same run with back-to-back captures
  diag_start(setup);
  busy_captures = 0;
  previous      = '0;
  forever begin
    diag_read_status(status);
    if (!status.busy) break;
    busy_captures++;
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (status.fail_count[mem] < previous.fail_count[mem]) begin
        error($sformatf(
              "fail_count[%0d] fell from %0d to %0d",
              mem,
              previous.fail_count[mem],
              status.fail_count[mem]
              ));
      end
    end
    if (status.run_cycles < previous.run_cycles || status.done || status.frozen) begin
      error($sformatf("bad capture during the run: %s", kz_status_str(status)));
    end
    previous = status;
  end

  if (busy_captures < 3) error($sformatf("only %0d captures while busy", busy_captures));
  diag_check.final_status(status, "captured run");
  diag_check.accesses(1'b0, "captured run");
  if (status.run_cycles > quiet.run_cycles + DIAG_CAPTURE_SLACK ||
      status.run_cycles + DIAG_CAPTURE_SLACK < quiet.run_cycles) begin
    error($sformatf("run_cycles %0d with captures, %0d without", status.run_cycles, quiet.run_cycles
          ));
  end
endtask

// -----------------------------------------------------------------------------
// Wrapper reset during a KZ_DIAG shift
// -----------------------------------------------------------------------------
task automatic diag_wrstn_mid_drain();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  kz_record_t      records[$];
  kz_record_t      rec;
  bit              valid;

  for (int unsigned addr = 0; addr < 6; addr++) diag_stuck(8, addr * 3, addr, 1'b1);
  setup = diag_setup(16'h0100, 1, KZ_BG_SOLID, 1'b1);
  diag_start(setup);
  diag_wait_idle(status);

  // One record confirmed normally
  diag_read_record(valid, rec);
  if (!valid) error("no record offered before the wrapper reset");
  else records.push_back(rec);

  // The next one interrupted halfway through its shift. The second branch
  // only counts edges, because u_wsp.idle would drive the scan controls.
  fork
    diag_read_record(valid, rec);
    begin
      repeat (KZ_TB_DIAG_GAP + KZ_DIAG_DR_W / 2) @(negedge wrck_i);
      u_wsp.pulse_wrstn();
    end
  join
  if (!u_wsp.scan_interrupted) error("KZ_DIAG shift ended before the wrapper reset");
  diag_idle(2);

  // The run results survive and the record is offered again
  diag_drain(records);
  diag_read_status(status);
  diag_check.records(records, 1'b0, "wrapper reset");
  diag_check.final_status(status, "wrapper reset");
  diag_check.accesses(1'b0, "wrapper reset");
endtask

// -----------------------------------------------------------------------------
// Core reset in mid-march
// -----------------------------------------------------------------------------
// A KZ_DIAG capture and shift straddle rst_ni, and its update follows the
// release. Nothing may be confirmed by it, and the next run starts at
// sequence 0 with all of its records.
task automatic diag_rst_mid_march();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  kz_record_t      records[$];
  kz_record_t      rec;
  kz_scan_t        captured;
  kz_scan_t        data_out;
  bit              valid;
  longint unsigned released;
  longint unsigned ready_edge;

  for (int unsigned addr = 0; addr < 64; addr++) diag_stuck(0, addr, 6, 1'b1);
  setup = diag_setup(16'h0003, 1, KZ_BG_SOLID, 1'b1);
  diag_start(setup);
  diag_wait_frozen(status);

  diag_read_record(valid, rec);
  if (!valid || rec !== diag_model.records[0]) begin
    error($sformatf("first record before the reset: valid %0b %s", valid, kz_record_str(rec)));
  end
  diag_idle(KZ_TB_DIAG_GAP);

  // Capture and shift with rst_ni asserted halfway, then the update of the
  // stale capture right after the release, during the repair load
  fork
    begin
      diag_scan(KZ_DIAG_DR_W, '0, captured, 1'b1, 1'b0);
      diag_scan(0, '0, data_out, 1'b0, 1'b1);
      diag_peek_status(DIAG_PEEK_BITS, status);
      if (status.busy || status.ready || status.records_waiting || status.record_count != 0) begin
        error($sformatf("state during the repair load: %s", kz_status_str(status)));
      end
      diag_idle(KZ_TB_DIAG_GAP);
      diag_read_record(valid, rec);
      if (valid) error($sformatf("record offered after rst_ni: %s", kz_record_str(rec)));
    end
    begin
      repeat (KZ_DIAG_DR_W / 2) @(negedge wrck_i);
      fork
        reset_core();
        begin
          #0.1;
          diag_watch       = 1'b0;
          expect_no_access = '1;
        end
      join
      released = clk_cycles;
      diag_model.reset();
      wait_repair_load("rst_ni in mid-march", released, ready_edge);
    end
  join
  if (captured[0] !== 1'b1) error("KZ_DIAG capture before rst_ni was not a valid record");

  // Empty FIFO and cleared run state
  diag_idle(KZ_TB_STATUS_AGE + 2);
  diag_read_status(status);
  if (status.busy || status.records_waiting || status.record_count != 0 ||
      status.fail_mask != '0 || status.owned != '0 || status.errors != '0 || !status.ready) begin
    error($sformatf("state after rst_ni: %s", kz_status_str(status)));
  end
  foreach (status.fail_count[mem]) begin
    if (status.fail_count[mem] != 0) error($sformatf("fail_count[%0d] kept through rst_ni", mem));
  end
  if (lock !== '0) error($sformatf("memories still locked after rst_ni: 0x%04h", lock));
  expect_no_access = '0;

  // A new run keeps every record from sequence 0
  diag_clear_faults();
  for (int unsigned addr = 0; addr < 4; addr++) diag_stuck(8, 20 + addr, 23 - addr, 1'b1);
  setup = diag_setup(16'h0100, 1, KZ_BG_SOLID, 1'b1);
  diag_start(setup);
  diag_finish_run("run after rst_ni", status);
endtask

// -----------------------------------------------------------------------------
// First access after each reset
// -----------------------------------------------------------------------------
// The RUN code waits in the shift stage across rst_ni and its update comes
// the given number of WRCK cycles after the release. An early command may be
// dropped while the crossing leaves reset, and an update at the third rising
// WRCK edge after the release or later must arrive. Either way it meets the
// repair load, so it is refused with KZ_ERR_START_NOT_READY and
// KZ_ERR_START_BUSY and must never half start a run.
localparam int unsigned DIAG_ERROR_BITS = 97;  // busy up to errors

task automatic diag_run_after_rst(input kz_setup_t setup, input int unsigned delay);
  /* verilator no_inline_task */
  kz_status_t          status;
  kz_scan_t            data_out;
  logic [KZ_ERR_W-1:0] refused;
  longint unsigned     release_rise;
  longint unsigned     update_edge;
  longint unsigned     released;
  longint unsigned     ready_edge;
  string               label;

  label                           = $sformatf("RUN %0d WRCK after rst_ni", delay);
  refused                         = '0;
  refused[KZ_ERR_START_NOT_READY] = 1'b1;
  refused[KZ_ERR_START_BUSY]      = 1'b1;

  diag_select(KZ_WIR_RUN);
  diag_scan(KZ_RUN_DR_W, kz_scan_t'(KZ_CMD_RUN), data_out, 1'b1, 1'b0);
  reset_core();
  released     = clk_cycles;
  release_rise = u_wsp.rise_count;
  diag_model.reset();
  diag_check.clear_seen();
  diag_watch = 1'b1;
  fork
    wait_repair_load(label, released, ready_edge);
    begin
      if (delay != 0) diag_idle(delay);
      diag_scan(0, '0, data_out, 1'b0, 1'b1);
      update_edge = u_wsp.last_update_rise - release_rise;
      diag_idle(DIAG_START_SETTLE);
      diag_peek_status(DIAG_ERROR_BITS, status);
    end
  join

  // Refused during the load, or dropped when the update came too early
  if (status.busy || status.done || status.ready || status.owned != '0 ||
      status.records_waiting || status.fail_mask != '0) begin
    error($sformatf(
          "%s, update at WRCK edge %0d, during the repair load: %s",
          label,
          update_edge,
          kz_status_str(
              status
          )
          ));
  end
  if (delay >= DIAG_READY_WRCK || update_edge >= DIAG_READY_EDGE) begin
    if (status.errors != refused) begin
      error($sformatf(
            "%s, update at WRCK edge %0d: errors 0x%04h, expected 0x%04h",
            label,
            update_edge,
            status.errors,
            refused
            ));
    end
  end else if (status.errors != refused && status.errors != '0) begin
    error($sformatf(
          "%s, update at WRCK edge %0d: errors 0x%04h, expected 0 or 0x%04h",
          label,
          update_edge,
          status.errors,
          refused
          ));
  end
  diag_check.accesses(1'b1, label);
  $display("%t diag: %s, update at WRCK edge %0d, errors 0x%04h", $realtime, label, update_edge,
           status.errors);
endtask

task automatic diag_first_access_after_reset();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  kz_record_t      records[$];
  kz_record_t      later[$];
  kz_record_t      rec;
  bit              valid;
  int unsigned     delays[4] = '{0, 1, 2, DIAG_READY_WRCK};

  diag_stuck(8, 9, 17, 1'b1);
  diag_stuck(8, 77, 3, 1'b0);
  setup = diag_setup(16'h0100, 2, KZ_BG_SOLID, 1'b1);
  diag_write_setup(setup);

  // clk_i side, the setup update stage survives rst_ni
  foreach (delays[i]) diag_run_after_rst(setup, delays[i]);

  // Refusals cleared before the first RUN after the load
  diag_run_cmd(KZ_CMD_CLEAR);

  // WRCK side, a fresh run with its records waiting. The wrapper ignores the
  // first two rising WRCK edges after the release, so each access starts at
  // the third.
  diag_start(setup);
  diag_wait_idle(status);
  diag_reset_wsp();
  diag_idle(DIAG_RESET_EDGES);
  diag_read_record(valid, rec);
  if (!valid) error("first KZ_DIAG capture after wrstn_i returned valid 0");
  else records.push_back(rec);

  diag_reset_wsp();
  diag_idle(DIAG_RESET_EDGES);
  diag_read_status(status);
  diag_check.final_status(status, "status after wrstn_i");
  if (!status.ready) error("ready low after wrstn_i");

  // This reset follows the confirming update by less than 8 WRCK cycles, so
  // the confirmed record may be offered again. The tester drops it by its
  // sequence number, and any other repeat stays an error.
  diag_drain(later);
  if (records.size() != 0 && later.size() != 0 && later[0] === records[records.size()-1]) begin
    $display("%t diag: record seq %0d offered again after wrstn_i", $realtime, later[0].seq);
    void'(later.pop_front());
  end
  foreach (later[i]) records.push_back(later[i]);
  diag_check.records(records, 1'b0, "records after wrstn_i");
  diag_check.accesses(1'b0, "records after wrstn_i");
endtask

// -----------------------------------------------------------------------------
// Stop on the first or nth fail
// -----------------------------------------------------------------------------
// Memories 0 and 6 fail together at steps 0 to 19 of element 1, two fails
// every other cycle, so fail 37 lands while the FIFO is full.
task automatic diag_stop(input int unsigned nth);
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;

  for (int unsigned addr = 0; addr < 20; addr++) begin
    diag_stuck(0, addr, 2, 1'b1);
    diag_stuck(6, addr, 11, 1'b1);
  end
  setup = diag_setup(16'h0041, 1, KZ_BG_SOLID, 1'b1);
  if (nth == 1) begin
    setup.stop_mode = KZ_STOP_FIRST;
  end else begin
    setup.stop_mode  = KZ_STOP_NTH;
    setup.stop_count = KZ_COUNT_W'(nth);
  end
  diag_start(setup);
  if (!diag_model.stopped || diag_model.records.size() != nth) begin
    error(
        $sformatf(
        "model stops after %0d records, stopped %0b", diag_model.records.size(), diag_model.stopped
        ));
  end
  diag_finish_run($sformatf("stop on fail %0d", nth), status);
endtask

// -----------------------------------------------------------------------------
// Abort while frozen
// -----------------------------------------------------------------------------
// run_cycles starts when RUN arrives and both commands cross the same way,
// so the run must end within the bound after the RUN-to-ABORT distance.
task automatic diag_abort_frozen();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  kz_record_t      records[$];
  longint unsigned distance;
  int unsigned     recorded[KZ_NUM_MEMS];

  for (int unsigned addr = 0; addr < 64; addr++) diag_stuck(0, addr, 4, 1'b1);
  diag_stuck(1, 3, 0, 1'b1);
  setup = diag_setup(16'h0003, 1, KZ_BG_SOLID, 1'b1);
  diag_start(setup);
  diag_wait_frozen(status);

  diag_run_cmd(KZ_CMD_ABORT);
  distance = clk_cycles - diag_start_cycle;
  diag_idle(DIAG_START_SETTLE);
  diag_wait_idle(status);
  if (!status.done || !status.aborted || status.go || status.stopped) begin
    error($sformatf("abort not reported: %s", kz_status_str(status)));
  end
  if (longint'(status.run_cycles) > distance + DIAG_ABORT_BOUND + DIAG_SYNC_JITTER) begin
    error($sformatf("run_cycles %0d, abort sent %0d cycles after RUN", status.run_cycles, distance
          ));
  end

  diag_drain(records);
  diag_check.records(records, 1'b1, "abort");
  diag_check.accesses(1'b1, "abort");
  if (records.size() < KZ_FIFO_DEPTH) begin
    error($sformatf("only %0d records after the abort", records.size()));
  end

  // Counted fails cover the records and stay within the full run
  foreach (recorded[mem]) recorded[mem] = 0;
  foreach (records[i]) recorded[records[i].mem]++;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (int'(status.fail_count[mem]) < recorded[mem] ||
        int'(status.fail_count[mem]) > diag_model.fail_count[mem]) begin
      error($sformatf(
            "fail_count[%0d] %0d, %0d recorded, full run %0d",
            mem,
            status.fail_count[mem],
            recorded[mem],
            diag_model.fail_count[mem]
            ));
    end
  end
endtask

// -----------------------------------------------------------------------------
// Tester polling busy and draining on demand
// -----------------------------------------------------------------------------
// Power-on self-test over APB with many fails
// -----------------------------------------------------------------------------
localparam int unsigned DIAG_APB_POST_MEM = 4;

// Every word of memory 4 holds a stuck bit. An APB run has records off, so it
// reaches done although nobody drains.
task automatic diag_apb_post_2048();
  /* verilator no_inline_task */
  kz_setup_t   setup;
  kz_status_t  status;
  logic [31:0] value;
  logic        slverr;
  int unsigned polls;

  for (int unsigned addr = 0; addr < 2048; addr++)
    diag_stuck(DIAG_APB_POST_MEM, addr, addr % 64, 1'b1);
  setup = diag_setup(16'(1) << DIAG_APB_POST_MEM, 1, KZ_BG_SOLID, 1'b0);

  diag_check.clear_seen();
  diag_watch = 1'b1;
  apb_write(KZ_REG_SETUP, 32'(KZ_BG_SOLID), slverr);
  if (slverr) error("SETUP write refused");
  apb_write(KZ_REG_CTRL,
            (32'(1) << KZ_CTRL_START) | (32'(1) << KZ_CTRL_ALG_LSB) | 32'(setup.mem_mask), slverr);
  if (slverr) error("APB start refused");
  diag_start_cycle = clk_cycles;
  diag_model.run(setup);
  if (diag_model.fail_count[DIAG_APB_POST_MEM] < 2048) begin
    error($sformatf("model predicts only %0d fails", diag_model.fail_count[DIAG_APB_POST_MEM]));
  end

  polls = 0;
  do begin
    diag_idle(1);
    apb_read(KZ_REG_STATUS, value, slverr);
    polls++;
  end while (value[0] && polls < DIAG_POLL_LIMIT);
  if (value[0]) error("APB run still busy after the poll limit");
  if (!value[1]) error($sformatf("APB run not done, STATUS 0x%08h", value));

  apb_read(KZ_REG_FAIL_COUNT + 12'(4 * DIAG_APB_POST_MEM), value, slverr);
  if (value != diag_model.fail_count[DIAG_APB_POST_MEM]) begin
    error($sformatf("FAIL_COUNT %0d, model %0d", value, diag_model.fail_count[DIAG_APB_POST_MEM]));
  end

  diag_read_status(status);
  diag_check.final_status(status, "apb post");
  diag_check.accesses(1'b0, "apb post");
  if (status.records_waiting || status.record_count != 0 || status.frozen_cycles != 0) begin
    error($sformatf("record written or freeze in an APB run: %s", kz_status_str(status)));
  end
  apb_write(KZ_REG_CTRL, 32'(1) << KZ_CTRL_RELEASE, slverr);
  if (slverr) error("APB release refused");
endtask

// -----------------------------------------------------------------------------
task automatic diag_tester_polls_busy();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  kz_record_t      records[$];
  kz_record_t      rec;
  bit              valid;
  int unsigned     polls;

  for (int unsigned addr = 0; addr < 2048; addr += 64) begin
    diag_stuck(4, addr, (addr / 64) % 64, 1'b1);
  end
  for (int unsigned addr = 0; addr < 256; addr += 8) diag_stuck(14, addr, 47, 1'b0);
  setup = diag_setup(16'h4010, 1, KZ_BG_SOLID, 1'b1);
  diag_start(setup);

  polls = 0;
  forever begin
    diag_peek_status(DIAG_PEEK_BITS, status);
    polls++;
    if (status.records_waiting) begin
      do begin
        diag_read_record(valid, rec);
        if (valid) records.push_back(rec);
      end while (valid);
    end else if (!status.busy) begin
      break;
    end
    if (polls > DIAG_POLL_LIMIT) begin
      error("run did not complete under polling");
      break;
    end
  end

  diag_read_status(status);
  diag_check.records(records, 1'b0, "polled drain");
  diag_check.final_status(status, "polled drain");
  diag_check.accesses(1'b0, "polled drain");
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_diag_test(input string name, output bit known);
  /* verilator no_inline_task */
  longint unsigned first_cycle;
  first_cycle = clk_cycles;
  known       = 1'b1;
  diag_watch  = 1'b0;
  diag_model  = new(MEM_CFG);
  diag_check  = new(diag_model);
  case (name)
    "diag_back_to_back":             diag_back_to_back();
    "diag_2000_fails":               diag_2000_fails();
    "diag_fifo_full_down_last":      diag_fifo_full_down_last();
    "diag_disjoint_16":              diag_disjoint_16();
    "diag_grant_near_full":          diag_grant_near_full();
    "diag_gonogo_65k":               diag_gonogo_65k();
    "diag_status_once_after":        diag_status_once_after();
    "diag_status_during":            diag_status_during();
    "diag_wrstn_mid_drain":          diag_wrstn_mid_drain();
    "diag_rst_mid_march":            diag_rst_mid_march();
    "diag_first_access_after_reset": diag_first_access_after_reset();
    "diag_stop_first":               diag_stop(1);
    "diag_stop_nth_5":               diag_stop(5);
    "diag_stop_nth_37":              diag_stop(37);
    "diag_abort_frozen":             diag_abort_frozen();
    "diag_tester_polls_busy":        diag_tester_polls_busy();
    "diag_apb_post_2048":            diag_apb_post_2048();
    default:                         known = 1'b0;
  endcase
  errors += diag_check.errors;

  // Every test here spans at least one march, so a short one did not run
  if (known && clk_cycles - first_cycle < DIAG_MIN_CYCLES) begin
    error($sformatf("%s ended after %0d clk_i cycles", name, clk_cycles - first_cycle));
  end
endtask
