// =============================================================================
// cov_tests.svh : top-level tests for functional coverage bins
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int unsigned            CovLongMem     = 1;         // 16,384 words
localparam int unsigned            CovWirGap      = 6;         // WRCK cycles between WIR loads
localparam int unsigned            CovModeWait    = 12;        // WRCK cycles for the WBR mux
localparam int unsigned            CovAbortWait   = 60;        // WRCK cycles for an abort to end
localparam int unsigned            CovFifoDepth   = 32;
localparam logic [KZ_NUM_MEMS-1:0] CovSmallMask   = 16'h0001;  // memory 0, 64 x 8
localparam int unsigned            CovFifoMem     = 8;         // 128 x 24, single port
// verilog_format: on

// Memories from the smallest to the largest of the default cluster
localparam int unsigned CovBySize[KZ_NUM_MEMS] = '{
    0,
    8,
    6,
    14,
    5,
    12,
    3,
    10,
    15,
    4,
    11,
    2,
    9,
    7,
    13,
    1
};

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
task automatic cov_load_program(input logic [31:0] insns[$]);
  /* verilator no_inline_task */
  foreach (insns[i]) begin
    mp_ucode_write(i, insns[i]);
    march_model.load_ucode(i, insns[i]);
  end
endtask

task automatic cov_peek(output kz_status_t status);
  /* verilator no_inline_task */
  u_wsp.peek_status(MarchPeekBits, status);
endtask

// Loads one instruction of the single instance, whatever its code
task automatic cov_wir(input logic [KZ_WIR_W-1:0] code);
  /* verilator no_inline_task */
  logic [KZ_WIR_W-1:0] codes[];
  kz_scan_t            captured;
  codes    = new[1];
  codes[0] = code;
  u_wsp.wir_raw(codes, captured);
  check(captured[KZ_WIR_W-1:0] == KZ_WIR_CAPTURE, $sformatf(
        "WIR 0x%0h: captured 0x%0h", code, captured[KZ_WIR_W-1:0]));
  u_wsp.idle(CovWirGap);
endtask

// -----------------------------------------------------------------------------
// Every instruction loaded while idle and during a run
// -----------------------------------------------------------------------------
task automatic cov_wir_all();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;

  // Idle, the two external-test modes last
  for (int unsigned code = 0; code < 16; code++) begin
    if (code == int'(KZ_WIR_EXTEST) || code == int'(KZ_WIR_INTEST_RING)) continue;
    cov_wir(KZ_WIR_W'(code));
  end
  kz_func_state.serial = 1'b1;
  cov_wir(KZ_WIR_EXTEST);
  cov_wir(KZ_WIR_INTEST_RING);
  cov_wir(KZ_WIR_BYPASS);
  u_wsp.idle(CovModeWait);
  kz_func_state.serial = 1'b0;

  // During one long March C-, every code that leaves the run going
  setup = march_setup(16'(1 << CovLongMem), 1, 4'b0001, 1'b0);
  march_start(setup);
  u_wsp.idle(KZ_TB_STATUS_AGE + 2);
  cov_peek(status);
  check(status.busy, "wir_all: run not busy after the start");
  for (int unsigned code = 0; code < 16; code++) begin
    if (code == int'(KZ_WIR_EXTEST) || code == int'(KZ_WIR_INTEST_RING)) continue;
    cov_wir(KZ_WIR_W'(code));
  end
  cov_peek(status);
  check(status.busy, "wir_all: run ended while instructions were loaded");

  // WS_EXTEST aborts that run, WS_INTEST_RING a second one
  for (int unsigned mode = 0; mode < 2; mode++) begin
    if (mode == 1) begin
      march_start(setup);
      u_wsp.idle(KZ_TB_STATUS_AGE + 2);
      cov_peek(status);
      check(status.busy, "wir_all: second run not busy after the start");
    end
    kz_func_state.serial = 1'b1;
    cov_wir(mode == 0 ? KZ_WIR_EXTEST : KZ_WIR_INTEST_RING);
    u_wsp.idle(CovAbortWait);
    cov_wir(KZ_WIR_BYPASS);
    u_wsp.idle(CovModeWait);
    kz_func_state.serial = 1'b0;
    u_wsp.read_status(status);
    check(!status.busy && status.done && status.aborted, $sformatf(
          "wir_all: serial mode %0d did not abort the run (%s)", mode, kz_status_str(status)));
    check(status.errors[KZ_ERR_SERIAL_ABORT], $sformatf(
          "wir_all: KZ_ERR_SERIAL_ABORT not set by serial mode %0d", mode));
    u_wsp.run_cmd(KZ_CMD_CLEAR);
    u_wsp.idle(CovWirGap);
  end
  march_release();
endtask

// -----------------------------------------------------------------------------
// Every algorithm, order, background and direction on memory 0
// -----------------------------------------------------------------------------
task automatic cov_march_matrix();
  /* verilator no_inline_task */
  logic [31:0] insns[$];
  kz_setup_t   setup;
  kz_status_t  status;

  insns = '{
      kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0),
      kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0, KZ_UOP_W1),
      kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R1, KZ_UOP_W0),
      kz_ref_loop(0),
      kz_ref_end()
  };
  cov_load_program(insns);

  for (int unsigned alg = 0; alg < KZ_NUM_ALGS; alg++) begin
    for (int unsigned order = 0; order < 2; order++) begin
      setup       = march_setup(CovSmallMask, alg, 4'b1111);
      setup.order = kz_order_e'(order);
      march_run($sformatf("matrix alg %0d order %0d", alg, order), setup, status);
    end
  end
  march_release();
endtask

// -----------------------------------------------------------------------------
// Runs of 2 to 22 sessions
// -----------------------------------------------------------------------------
// A cap of 1 puts every memory in a session of its own, for each of its
// port passes, and a one-element program keeps the 16 runs short.
task automatic cov_sessions();
  /* verilator no_inline_task */
  logic [31:0]            insns[$];
  logic [KZ_NUM_MEMS-1:0] mask;
  kz_setup_t              setup;
  kz_status_t             status;

  insns = '{kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0), kz_ref_end()};
  cov_load_program(insns);
  march_model.power_budget = KZ_DEFAULT_BUDGET;

  mask = '0;
  for (int unsigned count = 1; count <= KZ_NUM_MEMS; count++) begin
    int unsigned sessions;
    mask[CovBySize[count-1]] = 1'b1;
    sessions = 0;
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (mask[mem]) sessions += mp_passes(mem);
    end
    setup        = march_setup(mask, 0, 4'b0001, 1'b0);
    setup.budget = KZ_BUDGET_W'(1);
    march_run($sformatf("sessions %0d", count), setup, status);
    check(int'(status.session_count) == sessions, $sformatf(
          "%0d memories: session_count %0d, expected %0d", count, status.session_count, sessions));
    march_release();
  end
endtask

// -----------------------------------------------------------------------------
// Repairable and unrepairable verdicts of every spare pair
// -----------------------------------------------------------------------------
// One memory per pair: 0 (0/0), 2 (2/2), 3 (4/4), 10 (2/0) and 11 (0/2).
// Stuck cells on a diagonal, one more than the spares, cannot be repaired.
task automatic cov_verdicts();
  /* verilator no_inline_task */
  localparam int unsigned Mems[5] = '{0, 2, 3, 10, 11};
  logic [KZ_NUM_MEMS-1:0] mask;
  mask = '0;
  foreach (Mems[i]) mask[Mems[i]] = 1'b1;

  for (int unsigned pass = 0; pass < 2; pass++) begin
    march_clear_faults();
    foreach (Mems[i]) begin
      int unsigned mem;
      int unsigned count;
      int unsigned mux_log2;
      mem      = Mems[i];
      mux_log2 = int'(MEM_CFG[mem].mux_log2);
      count    = (pass == 0) ? (mem == 0 ? 0 : 1) :
          int'(MEM_CFG[mem].spare_rows) + int'(MEM_CFG[mem].spare_cols) + 1;
      for (int unsigned index = 0; index < count; index++) begin
        march_add_fault(mem, kz_stuck_at(kz_cell(1'b0, (3 * index) << mux_log2, index), 1'b1));
      end
    end
    bira_run($sformatf("verdicts pass %0d", pass), bira_setup(mask));
    foreach (Mems[i]) begin
      kz_bira_sol_t sol;
      sol = bira_models[Mems[i]].sol;
      check(sol.valid && sol.repairable == (pass == 0), $sformatf(
            "verdicts pass %0d: mem %0d model valid=%b repairable=%b",
            pass,
            Mems[i],
            sol.valid,
            sol.repairable
            ));
    end
    march_release();
  end
endtask

// -----------------------------------------------------------------------------
// FIFO filled by the last operation of a down element
// -----------------------------------------------------------------------------
// Memory 8 is read downward once by a single-read element. Stuck bits on 32
// words, word 0 among them, make the read of word 0 the 32nd fail, and no
// record is drained before the status shows a full FIFO. Memory 8 has one
// port, so the run is one session.
task automatic cov_fifo_full_down();
  /* verilator no_inline_task */
  logic [31:0] insns[$];
  kz_setup_t   setup;
  kz_status_t  status;
  kz_record_t  records[$];
  string       messages[$];

  insns = '{kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0), kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R0), kz_ref_end()};
  cov_load_program(insns);
  for (int unsigned word = 0; word < CovFifoDepth; word++) begin
    march_add_fault(CovFifoMem, kz_stuck_at(kz_cell(1'b0, 2 * word, word % 8), 1'b1));
  end

  setup = march_setup(KZ_NUM_MEMS'(1) << CovFifoMem, 0);
  march_model.run(setup);
  check(march_model.records.size() == CovFifoDepth, $sformatf(
        "fifo_full_down: model gives %0d records", march_model.records.size()));
  kz_op_check.arm(march_model);
  march_start(setup);

  // Full and ended, then drained
  u_wsp.idle(KZ_TB_STATUS_AGE + 2);
  do begin
    u_wsp.idle(MarchPollGap);
    cov_peek(status);
  end while (status.busy);
  check(int'(status.record_count) == CovFifoDepth, $sformatf(
        "fifo_full_down: %0d records after the run", status.record_count));
  march_finish(setup, records, status);
  march_check("fifo_full_down", status, records);
  check(
      records.size() == CovFifoDepth && records[CovFifoDepth-1].addr == '0 &&
        records[CovFifoDepth-1].elem == 1,
      "fifo_full_down: last record is not word 0 of element 1");
  march_release();
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_cov_test(input string name, output bit known);
  /* verilator no_inline_task */
  known = 1'b1;
  if (name.len() < 4 || name.substr(0, 3) != "cov_") begin
    known = 1'b0;
    return;
  end
  bira_begin();
  case (name)
    "cov_wir_all":        cov_wir_all();
    "cov_march_matrix":   cov_march_matrix();
    "cov_sessions":       cov_sessions();
    "cov_verdicts":       cov_verdicts();
    "cov_fifo_full_down": cov_fifo_full_down();
    default:              known = 1'b0;
  endcase
endtask
