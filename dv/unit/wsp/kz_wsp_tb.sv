// =============================================================================
// kz_wsp_tb.sv : wrapper serial port unit testbench
// =============================================================================

module kz_wsp_tb;
  import kz_pkg::*;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  real clk_half;
  real wrck_half = 25.0;

  logic clk = 0;
  logic wrck = 0;
  logic clk_run = 1;
  logic wrck_run = 1;

  initial begin
    if (!$value$plusargs("clk_half=%f", clk_half)) clk_half = 6.25;
    #3.1;
    forever begin
      #(clk_half);
      if (clk_run) clk = !clk;
    end
  end

  initial begin
    forever begin
      #(wrck_half);
      if (wrck_run) wrck = !wrck;
    end
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                       rst_n = 0;
  logic                       wrstn = 0;
  logic                       selectwir = 0;
  logic                       shiftwr = 0;
  logic                       capturewr = 0;
  logic                       updatewr = 0;
  logic                       wsi = 0;
  logic                       wso;
  logic                       cmd_valid;
  kz_cmd_e                    cmd;
  kz_setup_t                  setup;
  logic                       ucode_we;
  logic                       ucode_comp;
  logic [KZ_UCODE_ADDR_W-1:0] ucode_addr;
  logic [KZ_UCODE_W-1:0]      ucode_data;
  logic                       wir_extest;
  logic                       wir_intest_ring;
  kz_status_t                 status;
  logic                       rec_valid;
  kz_record_t                 rec;
  logic                       rec_pop;
  logic                       fuse_pgm;
  logic                       view_sel_valid;
  kz_view_sel_t               view_sel;
  kz_view_t                   view;
  logic                       run_busy = 0;
  logic                       wbr_clk;
  logic                       wbr_on_clk;
  logic                       wbr_serial;
  logic                       wbr_ring;
  logic                       wbr_access;
  logic                       wbr_shift;
  logic                       wbr_capture_in;
  logic                       wbr_capture_out;
  logic                       wbr_si;
  logic                       wbr_so;

  // ---------------------------------------------------------------------------
  // ROM signatures
  // ---------------------------------------------------------------------------
  // Memories 1, 9 and 11 are ROMs, of which 1 and 11 are tested. Every entry
  // holds a pattern of its index, also where the memory is not a ROM.
  // verilog_format: off  Verible does not align localparam values
  localparam logic [KZ_NUM_MEMS-1:0] RomMask   = 16'h0A02;
  localparam logic [KZ_NUM_MEMS-1:0] RomTested = 16'h0802;
  // verilog_format: on

  kz_rom_sig_table_t rom_sig;

  always_comb begin
    for (int m = 0; m < KZ_NUM_MEMS; m++) begin
      rom_sig[m] = {8'(m) ^ 8'h5A, 32'hC0DE_0000 | 32'(m), 32'h1234_5678 ^ (32'(m) << 8)};
    end
  end

  function automatic kz_rom_sig_dr_t rom_view_of(input int unsigned m);
    kz_rom_sig_dr_t result;
    result.index     = KZ_MEM_IDX_W'(m);
    result.rom       = RomMask[m];
    result.valid     = RomMask[m] && RomTested[m];
    result.signature = RomMask[m] ? rom_sig[m] : '0;
    return result;
  endfunction

  kz_wsp #(
      .ROM_MASK(RomMask)
  ) dut (
      .wrck_i           (wrck),
      .wrstn_i          (wrstn),
      .selectwir_i      (selectwir),
      .shiftwr_i        (shiftwr),
      .capturewr_i      (capturewr),
      .updatewr_i       (updatewr),
      .wsi_i            (wsi),
      .wso_o            (wso),
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cmd_valid_o      (cmd_valid),
      .cmd_o            (cmd),
      .setup_o          (setup),
      .ucode_we_o       (ucode_we),
      .ucode_comp_o     (ucode_comp),
      .ucode_addr_o     (ucode_addr),
      .ucode_data_o     (ucode_data),
      .wir_extest_o     (wir_extest),
      .wir_intest_ring_o(wir_intest_ring),
      .status_i         (status),
      .rec_valid_i      (rec_valid),
      .rec_i            (rec),
      .rec_pop_o        (rec_pop),
      .fuse_pgm_o       (fuse_pgm),
      .view_sel_valid_o (view_sel_valid),
      .view_sel_o       (view_sel),
      .view_i           (view),
      .rom_sig_i        (rom_sig),
      .run_busy_i       (run_busy),
      .wbr_clk_o        (wbr_clk),
      .wbr_on_clk_o     (wbr_on_clk),
      .wbr_serial_o     (wbr_serial),
      .wbr_ring_o       (wbr_ring),
      .wbr_access_o     (wbr_access),
      .wbr_shift_o      (wbr_shift),
      .wbr_capture_in_o (wbr_capture_in),
      .wbr_capture_out_o(wbr_capture_out),
      .wbr_si_o         (wbr_si),
      .wbr_so_i         (wbr_so)
  );

  int errors = 0;

  task automatic report(input string name, input int errors_before);
    $display("%s: %s (%0d errors)", name, errors == errors_before ? "passed" : "failed",
             errors - errors_before);
  endtask

  task automatic check(input bit cond, input string what);
    if (!cond) begin
      errors++;
      $display("%t FAIL %s", $time, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Status source: cycle counter in run_cycles
  // ---------------------------------------------------------------------------
  logic [31:0] clk_count = 0;
  always @(posedge clk) clk_count <= clk_count + 1;

  always_comb begin
    status            = '0;
    status.run_cycles = clk_count;
    status.busy       = 1'b1;
    status.snapshot   = 8'hA5;  // must be replaced by the port's own counter

    // Fields at the top of the register
    status.content_lost  = 16'hC3A5;
    status.content_risk  = 1'b1;
    status.abort_pending = 1'b0;
    status.transparent   = 1'b1;
    status.rom_tested    = RomTested;
  end

  // ---------------------------------------------------------------------------
  // Record FIFO model
  // ---------------------------------------------------------------------------
  kz_record_t fifo[$];
  int         pops = 0;

  assign rec_valid = fifo.size() > 0;
  assign rec       = rec_valid ? fifo[0] : '0;

  // With the audit on, records leave in sequence order, each exactly once
  bit         pop_audit = 0;
  int         pop_next;

  always @(posedge clk) begin
    if (rec_pop) begin
      if (fifo.size() == 0) begin
        check(0, "pop from empty FIFO");
      end else begin
        if (pop_audit) begin
          check(int'(fifo[0].seq) == pop_next, $sformatf(
                "popped record %0d, expected %0d", fifo[0].seq, pop_next));
          pop_next = int'(fifo[0].seq) + 1;
        end
        void'(fifo.pop_front());
      end
      pops++;
    end
  end

  // Rises of any width, also one that the crossing reset clears at its edge
  int pop_rises = 0;

  always @(posedge rec_pop) pop_rises++;

  function automatic kz_record_t make_record(input int seq);
    kz_record_t r;
    r          = '0;
    r.seq      = KZ_SEQ_W'(seq);
    r.mem      = KZ_MEM_IDX_W'(seq * 7);
    r.addr     = KZ_ADDR_W'(seq * 913 + 5);
    r.syndrome = KZ_TDATA_W'({$urandom, $urandom, $urandom});
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Command monitor and expected messages
  // ---------------------------------------------------------------------------
  typedef struct {
    bit                         ucode;
    kz_cmd_e                    cmd;
    kz_setup_t                  setup;
    logic [KZ_UCODE_ADDR_W-1:0] addr;
    logic [KZ_UCODE_W-1:0]      data;
    bit                         companion;
  } message_t;

  // A message in optional may be delivered once, or not at all
  message_t expected[$];
  message_t optional[$];
  int       received = 0;
  int       optional_taken = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      check(!$isunknown({cmd_valid, ucode_we, rec_pop}), "X on clk outputs");
      check(!(cmd_valid && ucode_we), "command and microcode in one cycle");
    end
    if (cmd_valid === 1'b1 || ucode_we === 1'b1) begin
      received++;
      if (expected.size() == 0 && optional.size() == 0) begin
        check(0, $sformatf("unexpected message cmd=%0d ucode_we=%0b", cmd, ucode_we));
      end else begin
        message_t m;
        if (expected.size() > 0) begin
          m = expected.pop_front();
        end else begin
          m = optional.pop_front();
          optional_taken++;
        end
        check(m.ucode == ucode_we, "message kind");
        if (m.ucode) begin
          check(ucode_addr == m.addr && ucode_data == m.data, "microcode address and data");
          check(ucode_comp == m.companion, "microcode companion select");
        end else begin
          check(cmd == m.cmd, $sformatf("command %0d expected %0d", cmd, m.cmd));
          check(setup == m.setup, "setup with command");
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Repair unit model
  // ---------------------------------------------------------------------------
  // The view follows the selection two cycles later. Its data is a fixed
  // pattern of kind and index, so a capture names what it shows.
  localparam int unsigned ViewLatency = 2;

  function automatic kz_view_t view_of(input kz_view_sel_t sel);
    kz_view_t result;
    result       = '0;
    result.valid = 1'b1;
    result.sel   = sel;
    for (int unsigned b = 0; b < KZ_VIEW_DATA_W; b += 16) begin
      result.data[b+:8] = sel.index ^ 8'(b);
    end
    result.data[KZ_VIEW_DATA_W-1] = sel.kind;
    return result;
  endfunction

  kz_view_sel_t               selected = '0;
  kz_view_sel_t [ViewLatency-1:0] selected_q = '0;
  kz_view_sel_t               selections[$];
  int                         pgm_requests = 0;
  int                         pgm_expected = 0;

  always @(posedge clk) begin
    if (view_sel_valid === 1'b1) begin
      selected = view_sel;
      if (selections.size() == 0) begin
        check(0, $sformatf("unexpected view selection %0d/%0d", view_sel.kind, view_sel.index));
      end else begin
        kz_view_sel_t want;
        want = selections.pop_front();
        check(view_sel == want, $sformatf(
              "view selection %0d/%0d, expected %0d/%0d",
              view_sel.kind,
              view_sel.index,
              want.kind,
              want.index
              ));
      end
    end
    if (fuse_pgm === 1'b1) pgm_requests++;
    if (rst_n === 1'b1) check(!$isunknown({view_sel_valid, fuse_pgm}), "X on repair outputs");
    selected_q <= {selected_q[ViewLatency-2:0], selected};
  end

  assign view = view_of(selected_q[ViewLatency-1]);

  // ---------------------------------------------------------------------------
  // Boundary chain model
  // ---------------------------------------------------------------------------
  // A short chain on the WBR clock. Input cells capture ChainIn, output cells
  // capture ChainOut, so a capture shows which of the two was taken.
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned      ChainLength = 37;
  localparam int unsigned      ChainInputs = 20;
  localparam logic [36:0]      ChainIn     = 37'h00_000A_5C3E;
  localparam logic [36:0]      ChainOut    = 37'h15_A5A0_0000;
  // verilog_format: on

  logic [ChainLength-1:0] chain_q = '0;
  int                     wbr_edges = 0;
  int                     accesses = 0;

  always @(posedge wbr_clk) begin
    wbr_edges++;
    if (wbr_shift) begin
      chain_q <= {wbr_si, chain_q[ChainLength-1:1]};
    end else begin
      if (wbr_capture_in) chain_q[ChainInputs-1:0] <= ChainIn[ChainInputs-1:0];
      if (wbr_capture_out) begin
        chain_q[ChainLength-1:ChainInputs] <= ChainOut[ChainLength-1:ChainInputs];
      end
    end
  end

  assign wbr_so = chain_q[0];

  always @(posedge clk) begin
    if (wbr_access === 1'b1) begin
      accesses++;
      check(wbr_serial && wbr_ring, "access outside ring test");
    end
    if (rst_n === 1'b1) begin
      check(!$isunknown({wbr_on_clk, wbr_serial, wbr_ring, wbr_access}), "X on WBR levels");
      check(!(wbr_serial && run_busy), "WBR select while a run is busy");
    end
  end

  // No phase of the WBR clock may be shorter than the shorter source phase.
  // A reset clears the mux enables at once and may cut the phase it lands
  // in, which the cells, reset at the same time, do not see.
  realtime wbr_last_edge = 0;
  realtime wbr_short = 1.0e9;

  always @(wbr_clk) begin
    if ($realtime - wbr_last_edge < wbr_short && rst_n && wrstn && $realtime > 400) begin
      wbr_short = $realtime - wbr_last_edge;
    end
    wbr_last_edge = $realtime;
  end

  // ---------------------------------------------------------------------------
  // WBR clock in rst_ni
  // ---------------------------------------------------------------------------
  // No rising edge while rst_n is low. The bench drops rst_n just after a
  // rising clk_i edge, so the WBR clock edge of that clk_i edge can come in
  // the same time step once rst_n has fallen. Edges at the fall are counted
  // apart and allowed, because they belong to the clk_i edge at which rst_n
  // is asserted.
  realtime rst_fall = 0;
  realtime rst_low_edges[$];

  always @(negedge rst_n) rst_fall = $realtime;

  always @(posedge wbr_clk) begin
    if (rst_n === 1'b0) rst_low_edges.push_back($realtime);
  end

  // Called in the time step of the rst_n rise
  task automatic rst_clock_check(input string name);
    int in_reset;
    int at_fall;
    in_reset = 0;
    at_fall = 0;
    foreach (rst_low_edges[i]) begin
      if (rst_low_edges[i] == rst_fall) at_fall++;
      else if (rst_low_edges[i] > rst_fall && rst_low_edges[i] < $realtime) in_reset++;
    end
    rst_low_edges.delete();
    $display("WBR clock in %s: %0d rising edges, %0d at the fall", name, in_reset, at_fall);
    check(in_reset == 0, $sformatf("%0d WBR clock edges in %s", in_reset, name));
  endtask

  // ---------------------------------------------------------------------------
  // Crossing outputs on clk_i edges
  // ---------------------------------------------------------------------------
  // Every clk_i output of a crossing feeds registers that only rst_ni clears,
  // so it may change at a rising clk_i edge and at no other time, whatever
  // wrstn_i does.
  string   section = "";
  realtime clk_rise = -1.0;
  int      off_edge[string];

  always @(posedge clk) clk_rise = $realtime;

  task automatic edge_check(input string name);
    if (rst_n === 1'b1 && $realtime != clk_rise) begin
      string key;
      key = $sformatf("%s changed between clk_i edges (%s)", name, section);
      errors++;
      if (off_edge.exists(key)) off_edge[key]++;
      else off_edge[key] = 1;
      if (off_edge[key] <= 2) $display("%t FAIL %s", $time, key);
    end
  endtask

  always @(rec_pop) edge_check("rec_pop_o");
  always @(cmd_valid) edge_check("cmd_valid_o");
  always @(cmd) edge_check("cmd_o");
  always @(setup) edge_check("setup_o");
  always @(ucode_we) edge_check("ucode_we_o");
  always @(ucode_comp) edge_check("ucode_comp_o");
  always @(ucode_addr) edge_check("ucode_addr_o");
  always @(ucode_data) edge_check("ucode_data_o");
  always @(view_sel_valid) edge_check("view_sel_valid_o");
  always @(view_sel) edge_check("view_sel_o");
  always @(fuse_pgm) edge_check("fuse_pgm_o");
  always @(wbr_access) edge_check("wbr_access_o");
  always @(wbr_serial) edge_check("wbr_serial_o");
  always @(wbr_ring) edge_check("wbr_ring_o");
  always @(wir_extest) edge_check("wir_extest_o");
  always @(wir_intest_ring) edge_check("wir_intest_ring_o");

  // ---------------------------------------------------------------------------
  // WIR mode monitor
  // ---------------------------------------------------------------------------
  // Modes as {ring, serial}. Across one WIR update the WBR pair and the
  // instruction levels each show the old or the new mode, and every one of
  // the four outputs changes at most once.
  logic [1:0] mode_old;
  logic [1:0] mode_new;
  logic [1:0] mode_skewed;
  bit         mode_watch = 0;
  bit         skew_seen;
  logic [3:0] mode_outputs_q;
  int         mode_changes[4];
  string      mode_names[4] = '{"wir_extest_o", "wir_intest_ring_o", "wbr_serial_o", "wbr_ring_o"};

  function automatic logic [1:0] mode_of(input logic [KZ_WIR_W-1:0] code);
    case (code)
      KZ_WIR_EXTEST:      return 2'b01;
      KZ_WIR_INTEST_RING: return 2'b11;
      default:            return 2'b00;
    endcase
  endfunction

  function automatic logic [1:0] levels_of(input logic [1:0] mode);
    return {mode[1] && mode[0], !mode[1] && mode[0]};
  endfunction

  logic [1:0] wbr_mode;
  logic [1:0] wir_levels;
  logic [3:0] mode_outputs;

  assign wbr_mode     = {wbr_ring, wbr_serial};
  assign wir_levels   = {wir_intest_ring, wir_extest};
  assign mode_outputs = {wbr_mode, wir_levels};

  always @(posedge clk) begin
    if (mode_watch) begin
      check(wbr_mode == mode_old || wbr_mode == mode_new, $sformatf(
            "WBR ring and serial %b between modes %b and %b", wbr_mode, mode_old, mode_new));
      check(wir_levels == levels_of(mode_old) || wir_levels == levels_of(mode_new), $sformatf(
            "WIR levels %b between modes %b and %b", wir_levels, mode_old, mode_new));
      for (int i = 0; i < 4; i++) begin
        if (mode_outputs[i] != mode_outputs_q[i]) begin
          mode_changes[i]++;
          check(mode_changes[i] == 1, $sformatf(
                "%s pulses between modes %b and %b", mode_names[i], mode_old, mode_new));
        end
      end
      if (dut.u_wbr.u_wir_sync.q_o == mode_skewed) skew_seen = 1;
    end else begin
      mode_changes = '{default: 0};
    end
    mode_outputs_q = mode_outputs;
  end

  // ---------------------------------------------------------------------------
  // Serial driver
  // ---------------------------------------------------------------------------
  // Controls change after the falling edge, WSO is read before the rising edge.
  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(negedge wrck);
      {selectwir, capturewr, shiftwr, updatewr} = '0;
    end
  endtask

  task automatic scan(input bit ir, input int width, input logic [1023:0] data_in,
                      output logic [1023:0] data_out, input bit do_update = 1);
    data_out = '0;
    @(negedge wrck);
    selectwir = ir;
    capturewr = 1;
    shiftwr   = 0;
    updatewr  = 0;
    for (int i = 0; i < width; i++) begin
      @(negedge wrck);
      capturewr = 0;
      shiftwr   = 1;
      wsi       = data_in[i];
      @(posedge wrck);
      data_out[i] = wso;
    end
    @(negedge wrck);
    shiftwr  = 0;
    updatewr = do_update;
    @(negedge wrck);
    updatewr  = 0;
    selectwir = 0;
  endtask

  task automatic load_wir(input logic [KZ_WIR_W-1:0] code);
    logic [1023:0] out;
    scan(1, KZ_WIR_W, 1024'(code), out);
    check(out[KZ_WIR_W-1:0] == KZ_WIR_CAPTURE, "WIR capture value");
    if (code == KZ_WIR_BYPASS) expected.push_back('{0, KZ_CMD_BYPASS, setup_model, 0, 0, 0});
  endtask

  kz_setup_t setup_model = '0;

  task automatic write_setup(input kz_setup_t value);
    logic [1023:0] out;
    load_wir(KZ_WIR_SETUP);
    scan(0, KZ_SETUP_W, 1024'(value), out);
    check(out[KZ_SETUP_W-1:0] == setup_model, "setup read-back");
    setup_model = value;
  endtask

  task automatic send_run(input logic [2:0] code);
    logic [1023:0] out;
    load_wir(KZ_WIR_RUN);
    scan(0, KZ_RUN_DR_W, 1024'(code), out);
    check(out[KZ_RUN_DR_W-1:0] == '0, "run capture value");
    if (code != 0 && code != 7) expected.push_back('{0, kz_cmd_e'(code), setup_model, 0, 0, 0});
  endtask

  task automatic diag_drain(output kz_record_t r, output bit valid, input bit do_update = 1);
    logic [1023:0] out;
    scan(0, KZ_DIAG_DR_W, '0, out, do_update);
    valid = out[0];
    r     = out[KZ_DIAG_DR_W-1:1];
  endtask

  task automatic wait_quiet();
    idle(12);
    check(expected.size() == 0, $sformatf("%0d messages missing", expected.size()));
  endtask

  // ---------------------------------------------------------------------------
  // Wrapper reset and synchronizer skew
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned ResetEdges  = 6;
  localparam int unsigned ResetPhases = 12;
  // verilog_format: on

  realtime    update_time;
  realtime    drop_time;
  logic [2:0] at_drop;

  // Drops wrstn_i a number of clk_i edges and a fraction of a clk_i period
  // after the next data register update. The phases stay clear of the edges.
  task automatic drop_wrstn(input int edges, input int phase);
    do @(posedge wrck); while (!updatewr || selectwir);
    update_time = $realtime;
    repeat (edges) @(posedge clk);
    #((phase + 0.5) * 2.0 * clk_half / ResetPhases);
    at_drop   = {rec_pop, cmd_valid, ucode_we};
    wrstn     = 0;
    drop_time = $realtime;
  endtask

  task automatic release_wrstn();
    idle(3);
    wrstn = 1;
    idle(4);
    setup_model = '0;
  endtask

  // Holds the first stage of the clk_i crossing reset high for one more clk_i
  // edge after wrstn_i falls, as when that stage resolves late, so the reset
  // is asserted at the third edge instead of the second. Forced as in
  // skew_mode below.
  int late_edges;

  task automatic late_crossing_reset();
    @(posedge clk);
    #(clk_half / 2);
    force dut.u_clk_crossing_rst_sync.stage_q = 2'b11;
    #(clk_half / 4);
    release dut.u_clk_crossing_rst_sync.stage_q;
    late_edges = 1;
    while (dut.u_clk_crossing_rst_sync.rst_no === 1'b1 && late_edges < 8) begin
      @(posedge clk);
      late_edges++;
      #(clk_half / 2);
    end
  endtask

  // Holds one bit of the first mode synchronizer stage at its old value for
  // one more clk_i edge. The whole stage vector is forced for part of the
  // cycle and keeps the forced value after the release until the next edge.
  logic [1:0][1:0] skew_stages;

  task automatic skew_mode(input int lag);
    wait ({dut.u_wbr.wir_ring_i, dut.u_wbr.wir_serial_i} == mode_new);
    do begin
      @(posedge clk);
      #(clk_half / 2);
    end while (dut.u_wbr.u_wir_sync.stage_q[0] != mode_new);
    skew_stages         = dut.u_wbr.u_wir_sync.stage_q;
    skew_stages[0]      = mode_new;
    skew_stages[0][lag] = mode_old[lag];
    force dut.u_wbr.u_wir_sync.stage_q = skew_stages;
    #(clk_half / 4);
    release dut.u_wbr.u_wir_sync.stage_q;
  endtask

  // ---------------------------------------------------------------------------
  // WIR sweep
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned SweepReturn = 8;
  localparam int unsigned SweepEnter  = 8;
  localparam int unsigned SweepWait   = 24;
  // verilog_format: on

  int      both_enables = 0;
  int      sweep_late = 0;
  int      sweep_both[2] = '{0, 0};
  string   sweep_case = "";
  realtime wir_update_time = 0;
  event    wir_updated;

  // Checked at every change of either enable, which covers every clk_i edge
  always @(dut.u_wbr.u_clk_mux.enable0_q or dut.u_wbr.u_clk_mux.enable1_q) begin
    if (dut.u_wbr.u_clk_mux.enable0_q === 1'b1 && dut.u_wbr.u_clk_mux.enable1_q === 1'b1) begin
      both_enables++;
      errors++;
      if (both_enables <= 3) begin
        $display("%t FAIL both WBR mux enables high (%s%s)", $time, section, sweep_case);
      end
    end
  end

  realtime on_clk_rise = 0;

  always @(posedge wbr_on_clk) on_clk_rise = $realtime;

  always @(posedge wrck) begin
    if (selectwir && updatewr) begin
      wir_update_time = $realtime;
      ->wir_updated;
    end
  end

  // Stretches one low phase of WRCK, so the next case meets clk_i at
  // another phase
  task automatic stretch_wrck(input real extra);
    real half;
    half = wrck_half;
    @(posedge wrck);
    #1;
    wrck_half = half + extra;
    @(negedge wrck);
    #1;
    wrck_half = half;
  endtask

  // A scan to WS_BYPASS whose update comes gap WRCK cycles after the one
  // just made. A gap of 4 leaves room for three shift cycles only, which
  // still clear the WIR shift stage of either mode code.
  task automatic bypass_after(input int gap);
    int bits;
    bits = gap - 1 < KZ_WIR_W ? gap - 1 : KZ_WIR_W;
    for (int k = 1; k <= gap; k++) begin
      if (k > 1) @(negedge wrck);
      selectwir = 1;
      capturewr = k == gap - bits - 1;
      shiftwr   = k >= gap - bits && k < gap;
      wsi       = 0;
      updatewr  = k == gap;
    end
    expected.push_back('{0, KZ_CMD_BYPASS, setup_model, 0, 0, 0});
    @(negedge wrck);
    {selectwir, capturewr, shiftwr, updatewr} = '0;
  endtask

  // One update into a WBR mode, run_busy_i falling fall clk_i edges after it
  // (none with fall 0), then the scan back to WS_BYPASS. Returns the time
  // from the second update to wbr_on_clk_o high for good, in WRCK cycles.
  task automatic wir_case(input logic [KZ_WIR_W-1:0] code, input int gap, input int fall,
                          input real extra, output real cycles);
    realtime period;
    realtime update;
    realtime settled;
    int both_before;
    period = 2.0 * wrck_half;
    stretch_wrck(extra);
    sweep_case  = $sformatf(", WIR %0h gap %0d busy fall %0d", code, gap, fall);
    both_before = both_enables;
    run_busy = fall > 0;
    fork
      begin
        load_wir(code);
        bypass_after(gap);
      end
      begin
        @(wir_updated);
        if (fall > 0) begin
          repeat (fall) @(posedge clk);
          run_busy <= 0;
        end else if (gap > SweepEnter) begin
          repeat (SweepEnter) @(posedge wrck);
          check(dut.u_wbr.on_wrck, $sformatf(
                "WIR %0h: WBR not on WRCK at the %0dth WRCK edge", code, SweepEnter));
        end
      end
    join
    check(dut.u_regs.wir_q == KZ_WIR_BYPASS, "WIR sweep ends in WS_BYPASS");
    update = wir_update_time;
    while ($realtime - update < SweepWait * period) @(posedge clk);
    settled = on_clk_rise > update ? on_clk_rise : update;
    cycles  = wbr_on_clk ? (settled - update) / period : SweepWait;
    if (both_enables != both_before) sweep_both[fall>0]++;
    if (cycles > SweepReturn) begin
      sweep_late++;
      errors++;
      if (sweep_late <= 5) begin
        $display("%t FAIL WIR %0h gap %0d busy fall %0d: WBR back on clk_i %0.2f WRCK cycles %s",
                 $time, code, gap, fall, cycles, "after the update");
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  logic [1023:0] out;
  kz_record_t    r;
  bit            valid;
  int            next_seq;
  int            age;
  int            max_age = 0;
  int            last_snapshot;
  int            errors_before;

  initial begin
    #200;
    rst_n = 1;
    wrstn = 1;
    rst_clock_check("the first rst_ni");
    idle(10);

    // Bypass and WIR capture
    load_wir(KZ_WIR_BYPASS);
    wait_quiet();
    scan(0, 8, 1024'hC5, out);
    check(out[0] == 1'b0, "WBY captures 0");
    check(out[7:1] == 7'h45, "WBY one-bit delay");

    // Unused codes act as bypass
    load_wir(4'hC);
    scan(0, 4, 1024'hA, out);
    check(out[3:0] == 4'b0100, "unused code routes WBY");

    // Setup and a run command
    write_setup('{companions: 1'b0, transparent: 1'b1, budget: 6'h2A, pause_cycles: 24'h123456,
                stop_count: 27'hABCDEF, stop_mode: KZ_STOP_NTH, spare_region: 1'b0, raw: 1'b1,
                record_en: 1'b1, order: KZ_ORDER_FAST_ROW, bg_set: 4'b0110, alg: 4'd1,
                mem_mask: 16'hF00D});
    write_setup('{companions: 1'b1, transparent: 1'b1, budget: 6'h00, pause_cycles: 24'h000010,
                stop_count: 27'h000003, stop_mode: KZ_STOP_FIRST, spare_region: 1'b1, raw: 1'b0,
                record_en: 1'b0, order: KZ_ORDER_FAST_COLUMN, bg_set: 4'b1001, alg: 4'd2,
                mem_mask: 16'h0421});
    send_run(3'd1);
    wait_quiet();
    send_run(3'd0);
    send_run(3'd7);
    send_run(3'd2);
    send_run(3'd5);
    wait_quiet();

    // Updates closer than the rule allows, to see the overrun check fire
    if ($test$plusargs("overrun")) begin
      load_wir(KZ_WIR_UCODE);
      scan(0, KZ_UCODE_DR_W, 1024'({32'h5, 5'd1, 1'b0, 1'b1}), out);
      @(negedge wrck);
      updatewr = 1;
      @(negedge wrck);
      @(negedge wrck);
      updatewr = 0;
      idle(10);
    end

    // Microcode writes, back to back at the minimum spacing
    load_wir(KZ_WIR_UCODE);
    scan(0, KZ_UCODE_DR_W, 1024'({32'hDEADBEEF, 5'd17, 1'b0, 1'b1}), out);
    check(out[KZ_UCODE_DR_W-1:0] == '0, "ucode capture value");
    expected.push_back('{1, KZ_CMD_NONE, setup_model, 5'd17, 32'hDEADBEEF, 0});
    repeat (3) begin
      idle(2);
      @(negedge wrck);
      updatewr = 1;
      @(negedge wrck);
      updatewr = 0;
      expected.push_back('{1, KZ_CMD_NONE, setup_model, 5'd17, 32'hDEADBEEF, 0});
    end
    scan(0, KZ_UCODE_DR_W, 1024'({32'h1, 5'd3, 1'b0, 1'b0}), out);
    wait_quiet();

    // Companion words: bit 0 write, bit 1 companion select, bits 6:2 entry
    // and bits 38:7 data, of which the companion word uses 23:0
    check(KZ_UCODE_DR_W == 39, $sformatf("KZ_UCODE length %0d", KZ_UCODE_DR_W));
    scan(0, 39, 1024'(39'h55_E6F7_8927), out);
    expected.push_back('{1, KZ_CMD_NONE, setup_model, 5'd9, 32'hABCD_EF12, 1});
    wait_quiet();
    idle(2);
    scan(0, 39, 1024'(39'h55_E6F7_8925), out);
    expected.push_back('{1, KZ_CMD_NONE, setup_model, 5'd9, 32'hABCD_EF12, 0});
    wait_quiet();
    idle(2);
    scan(0, 39, 1024'(39'h00_0000_0002), out);
    wait_quiet();

    // The companions bit is the last bit of KZ_SETUP and travels with a run
    begin
      logic [1023:0] setup_bits;
      kz_setup_t     comp_setup;
      check(KZ_SETUP_W == 89, $sformatf("KZ_SETUP length %0d", KZ_SETUP_W));
      setup_bits            = '0;
      setup_bits[88]        = 1'b1;
      setup_bits[15:0]      = 16'h0021;
      setup_bits[19:16]     = 4'd6;
      comp_setup            = '0;
      comp_setup.companions = 1'b1;
      comp_setup.mem_mask   = 16'h0021;
      comp_setup.alg        = 4'd6;
      load_wir(KZ_WIR_SETUP);
      scan(0, KZ_SETUP_W, setup_bits, out);
      check(out[KZ_SETUP_W-1:0] == setup_model, "setup read-back before companions");
      setup_model = comp_setup;
      scan(0, KZ_SETUP_W, setup_bits, out);
      check(out[88] && out[87:20] == '0 && out[19:0] == 20'h6_0021,
            "setup read-back of the companions bit");
      send_run(3'd1);
      wait_quiet();
      check(setup.companions && setup.mem_mask == 16'h0021 && setup.alg == 4'd6,
            "companions bit delivered with the run");
    end

    // Instruction levels
    load_wir(KZ_WIR_EXTEST);
    idle(3);
    check(wir_extest && !wir_intest_ring, "EXTEST level");
    load_wir(KZ_WIR_INTEST_RING);
    idle(3);
    check(!wir_extest && wir_intest_ring, "INTEST_RING level");
    load_wir(KZ_WIR_BYPASS);
    idle(3);
    check(!wir_extest && !wir_intest_ring, "levels clear on BYPASS");
    wait_quiet();

    // Status snapshots and their age
    load_wir(KZ_WIR_STATUS);
    last_snapshot = -1;
    for (int i = 0; i < 40; i++) begin
      kz_status_t s;
      int now;
      idle($urandom_range(0, 3));
      @(negedge wrck);
      capturewr = 1;
      @(posedge wrck);
      now = clk_count;
      #1;
      @(negedge wrck);
      capturewr = 0;
      for (int b = 0; b < KZ_STATUS_W; b++) begin
        @(negedge wrck);
        shiftwr = 1;
        @(posedge wrck);
        out[b] = wso;
      end
      @(negedge wrck);
      shiftwr = 0;
      s   = out[KZ_STATUS_W-1:0];
      age = now - int'(s.run_cycles);
      if (age > max_age) max_age = age;
      check(s.busy, "status busy bit");
      check(s.content_lost == 16'hC3A5, "status content_lost");
      check(s.content_risk && !s.abort_pending && s.transparent, "status transparent run flags");
      check(s.snapshot != 8'hA5 || i > 0, "snapshot field replaced");
      check(int'(s.snapshot) != last_snapshot, "snapshot counter advances");
      last_snapshot = s.snapshot;
    end
    $display("status age max %0d clk cycles (%0.2f WRCK)", max_age, max_age * clk_half / wrck_half);
    check(max_age * clk_half / wrck_half <= 8.0, "status age within 8 WRCK");

    // Record drain
    next_seq = 0;
    for (int i = 0; i < 20; i++) fifo.push_back(make_record(i));
    load_wir(KZ_WIR_DIAG);
    idle(8);
    for (int i = 0; i < 20; i++) begin
      kz_record_t want;
      want = make_record(0);
      diag_drain(r, valid);
      if (!valid) begin
        i--;
        continue;
      end
      check(r.seq == KZ_SEQ_W'(next_seq), $sformatf("record seq %0d expected %0d", r.seq, next_seq
            ));
      next_seq++;
    end
    idle(8);
    diag_drain(r, valid);
    check(!valid && r == '0, "empty FIFO captures zero");
    check(pops == 20, $sformatf("pops %0d", pops));

    // Record layout: valid in bit 0, then seq, mem, session, bg, elem, op_idx,
    // uop, addr in bits 54:41, port in 56:55, companion in 57, syndrome above
    begin
      kz_record_t probe;
      check(KZ_DIAG_DR_W == 134, $sformatf("KZ_DIAG length %0d", KZ_DIAG_DR_W));
      probe           = '0;
      probe.seq       = 16'hBEEF;
      probe.session   = 6'h2D;
      probe.addr      = 14'h1234;
      probe.port      = 2'd2;
      probe.companion = 1'b1;
      probe.syndrome  = 76'h1;
      fifo.push_back(probe);
      idle(10);
      scan(0, KZ_DIAG_DR_W, '0, out);
      check(
          out[0] && out[16:1] == 16'hBEEF && out[26:21] == 6'h2D && out[54:41] == 14'h1234 &&
                out[56:55] == 2'd2 && out[57] && out[133:58] == 76'h1,
          "record field positions in KZ_DIAG");
      idle(10);
      check(pops == 21, "layout probe popped once");
    end

    // Update-to-capture distance
    for (int i = 20; i < 30; i++) fifo.push_back(make_record(i));
    idle(10);
    begin
      int gap;
      for (gap = 0; gap < 12; gap++) begin
        diag_drain(r, valid);
        check(valid && r.seq == KZ_SEQ_W'(next_seq), "record before gap test");
        next_seq++;
        idle(gap);
        diag_drain(r, valid, 0);
        if (valid) break;
      end
      // scan ends one cycle after the update, and starts with capture one cycle later
      $display("first valid capture %0d WRCK cycles after the confirming update", gap + 2);
      check(gap + 2 <= 8, "record returned within 8 WRCK");
      load_wir(KZ_WIR_DIAG);
    end

    // WRCK reset between capture and update offers the record again
    section = "wrstn between capture and update";
    begin
      kz_record_t first;
      int pops_before;
      diag_drain(first, valid, 0);
      check(valid, "record before wrstn");
      pops_before = pops;
      @(negedge wrck);
      wrstn = 0;
      idle(3);
      wrstn = 1;
      idle(4);
      check(dut.u_regs.wir_q == KZ_WIR_BYPASS, "wrstn resets WIR");
      check(setup == setup_model, "clk setup kept through wrstn");
      setup_model = '0;
      load_wir(KZ_WIR_SETUP);
      scan(0, KZ_SETUP_W, '0, out);
      check(out[KZ_SETUP_W-1:0] == '0, "wrstn clears setup");
      load_wir(KZ_WIR_DIAG);
      idle(8);
      diag_drain(r, valid);
      check(valid && r == first, "same record after wrstn");
      idle(4);
      check(pops == pops_before + 1, "one pop after wrstn and confirm");
      next_seq = int'(r.seq) + 1;
    end
    section = "";

    // rst_ni between capture and update cannot remove the next record
    begin
      kz_record_t stale;
      kz_record_t fresh;
      int pops_before;
      idle(8);
      diag_drain(stale, valid, 0);
      check(valid, "record before rst_ni");
      @(posedge clk);
      rst_n = 0;
      fifo.delete();
      #100;
      @(negedge clk);
      rst_n = 1;
      rst_clock_check("rst_ni after a capture");
      fresh = make_record(0);
      fresh.addr = 14'h3A7;
      fifo.push_back(fresh);
      pops_before = pops;
      @(negedge wrck);
      updatewr = 1;
      @(negedge wrck);
      updatewr = 0;
      idle(10);
      check(pops == pops_before, "stale confirm popped a new record");
      check(fifo.size() == 1, "new record still in FIFO");
      check(dut.u_regs.wir_q == KZ_WIR_DIAG, "WIR kept through rst_ni");
      diag_drain(r, valid);
      check(valid && r == fresh, "new record after rst_ni");
      idle(10);
      check(pops == pops_before + 1, "new record popped once");
      load_wir(KZ_WIR_SETUP);
      scan(0, KZ_SETUP_W, '0, out);
      check(out[KZ_SETUP_W-1:0] == '0, "setup read-back after rst_ni");
    end

    // An update without a capture, or after an abandoned capture, confirms
    // nothing, so every record is shifted out before it is popped
    begin
      kz_record_t held;
      int pops_before;
      for (int i = 40; i < 43; i++) fifo.push_back(make_record(i));
      load_wir(KZ_WIR_DIAG);
      idle(10);
      pops_before = pops;
      diag_drain(r, valid);
      check(valid && r.seq == KZ_SEQ_W'(40), "record 40 before the lone updates");
      idle(10);
      @(negedge wrck);
      updatewr = 1;
      @(negedge wrck);
      updatewr = 0;
      idle(10);
      check(pops == pops_before + 1, "update without capture popped a record");
      diag_drain(held, valid, 0);
      check(valid && held.seq == KZ_SEQ_W'(41), "record 41 after an update without capture");

      load_wir(KZ_WIR_DIAG);
      idle(4);
      @(negedge wrck);
      updatewr = 1;
      @(negedge wrck);
      updatewr = 0;
      idle(10);
      check(pops == pops_before + 1, "update after an abandoned capture popped a record");
      diag_drain(r, valid);
      check(valid && r == held, "record 41 again after the abandoned capture");
      idle(10);
      diag_drain(r, valid);
      check(valid && r.seq == KZ_SEQ_W'(42), "record 42 after record 41");
      idle(10);
      check(pops == pops_before + 3 && fifo.size() == 0, "each record popped once");
    end

    // View registers: lengths and capture values
    wait_quiet();
    load_wir(KZ_WIR_REPAIR);
    scan(0, KZ_VIEW_W + 8, 1024'hA5, out, 0);
    check(out[KZ_VIEW_W+:8] == 8'hA5, "KZ_REPAIR length");
    check(kz_view_t'(out[KZ_VIEW_W-1:0]) == view_of('0), "KZ_REPAIR captures the view");
    load_wir(KZ_WIR_FUSE_READ);
    scan(0, KZ_VIEW_W + 8, 1024'h3C, out, 0);
    check(out[KZ_VIEW_W+:8] == 8'h3C, "KZ_FUSE_READ length");
    load_wir(KZ_WIR_FUSE_PGM);
    scan(0, 9, 1024'hFF, out, 0);
    check(out[8:0] == 9'h1FE, "KZ_FUSE_PGM length and capture 0");

    // View selections, each captured 12 WRCK cycles after its update
    for (int i = 0; i < 16; i++) begin
      kz_view_sel_t want;
      kz_view_t     seen;
      logic [1023:0] data;
      want.kind  = (i % 3 == 1) ? KZ_VIEW_OTP : KZ_VIEW_REPAIR;
      want.index = 8'($urandom);
      load_wir(want.kind == KZ_VIEW_OTP ? KZ_WIR_FUSE_READ : KZ_WIR_REPAIR);
      data = 1024'(view_of('{index: want.index, kind: kz_view_kind_e'(!want.kind)}));
      selections.push_back(want);
      scan(0, KZ_VIEW_W, data, out);
      idle(11);
      scan(0, KZ_VIEW_W, '0, out, 0);
      seen = kz_view_t'(out[KZ_VIEW_W-1:0]);
      check(seen == view_of(want), $sformatf(
            "view after selection %0d: %0d/%0d valid %0b",
            i,
            seen.sel.kind,
            seen.sel.index,
            seen.valid
            ));
    end
    check(selections.size() == 0, "view selections missing");

    // KZ_ROM_SIG: length, memory 0 after reset, then selections captured 12
    // WRCK cycles after their update. The update takes bits 5:2 whatever the
    // other bits hold, and it selects no repair view.
    load_wir(KZ_WIR_ROM_SIG);
    scan(0, KZ_ROM_SIG_DR_W + 8, 1024'h96, out, 0);
    check(out[KZ_ROM_SIG_DR_W+:8] == 8'h96, "KZ_ROM_SIG length");
    check(kz_rom_sig_dr_t'(out[KZ_ROM_SIG_DR_W-1:0]) == rom_view_of(0),
          "KZ_ROM_SIG selects memory 0 after reset");
    for (int i = 0; i < 20; i++) begin
      kz_rom_sig_dr_t shifted;
      kz_rom_sig_dr_t seen;
      int unsigned    m;
      case (i)
        0:       m = 9;
        1:       m = 11;
        2:       m = 1;
        default: m = $urandom_range(KZ_NUM_MEMS - 1);
      endcase
      shifted       = kz_rom_sig_dr_t'({$urandom, $urandom, $urandom});
      shifted.index = KZ_MEM_IDX_W'(m);
      scan(0, KZ_ROM_SIG_DR_W, 1024'(shifted), out);
      idle(11);
      scan(0, KZ_ROM_SIG_DR_W, '0, out, 0);
      seen = kz_rom_sig_dr_t'(out[KZ_ROM_SIG_DR_W-1:0]);
      check(seen == rom_view_of(m), $sformatf(
            "KZ_ROM_SIG after selecting %0d: index %0d rom %0b valid %0b signature %h",
            m,
            seen.index,
            seen.rom,
            seen.valid,
            seen.signature
            ));
    end
    check(selections.size() == 0, "selection from KZ_ROM_SIG");

    // A repair view selection leaves the ROM selection alone
    begin
      kz_view_sel_t    want;
      kz_rom_sig_dr_t  kept;
      kz_rom_sig_dr_t  seen;
      kept = kz_rom_sig_dr_t'(out[KZ_ROM_SIG_DR_W-1:0]);
      want = '{index: 8'd11, kind: KZ_VIEW_REPAIR};
      load_wir(KZ_WIR_REPAIR);
      selections.push_back(want);
      scan(0, KZ_VIEW_W, 1024'(view_of(want)), out);
      idle(11);
      load_wir(KZ_WIR_ROM_SIG);
      scan(0, KZ_ROM_SIG_DR_W, '0, out, 0);
      seen = kz_rom_sig_dr_t'(out[KZ_ROM_SIG_DR_W-1:0]);
      check(seen == kept, "KZ_REPAIR selection changed the ROM selection");
      check(selections.size() == 0, "view selection missing");
    end

    // Fuse programming requests, only with bit 0 set
    load_wir(KZ_WIR_FUSE_PGM);
    for (int i = 0; i < 6; i++) begin
      scan(0, 1, 1024'(i % 2), out);
      check(out[0] == 1'b0, "KZ_FUSE_PGM capture");
      pgm_expected += i % 2;
      idle(2);
    end
    idle(8);
    check(pgm_requests == pgm_expected, $sformatf(
          "%0d fuse requests, expected %0d", pgm_requests, pgm_expected));
    check(selections.size() == 0, "selection from KZ_FUSE_PGM");

    // External test: the WBR clock changes over within 8 WRCK cycles
    check(wbr_on_clk && !wbr_serial, "WBR not on clk_i before external test");
    load_wir(KZ_WIR_EXTEST);
    begin
      int edges;
      edges = 0;
      while (!dut.u_wbr.on_wrck && edges < 40) begin
        @(posedge wrck);
        edges++;
      end
      $display("WBR on WRCK after %0d WRCK edges", edges + 1);
      check(edges + 1 <= 8, "WBR on WRCK within 8 WRCK cycles");
    end
    check(!wbr_on_clk && wbr_serial && !wbr_ring, "external test levels");
    scan(0, ChainLength + 8, 1024'h5B, out, 0);
    check(out[ChainInputs-1:0] == ChainIn[ChainInputs-1:0], "EXTEST capture of the input cells");
    check(out[ChainLength+:8] == 8'h5B, "chain length through WSO");

    // Ring test: one access per update, none from shifting
    load_wir(KZ_WIR_INTEST_RING);
    idle(4);
    check(wbr_serial && wbr_ring, "ring test levels");
    accesses = 0;
    for (int i = 0; i < 5; i++) begin
      scan(0, ChainLength, 1024'($urandom), out);
      idle(4);
    end
    scan(0, ChainLength, '0, out, 0);
    check(out[ChainLength-1:ChainInputs] == ChainOut[ChainLength-1:ChainInputs],
          "ring capture of the output cells");
    idle(4);
    check(accesses == 5, $sformatf("%0d ring accesses for 5 updates", accesses));

    // Back to clk_i within 8 WRCK cycles
    load_wir(KZ_WIR_BYPASS);
    begin
      int edges;
      edges = 0;
      while (!wbr_on_clk && edges < 40) begin
        @(posedge wrck);
        edges++;
      end
      $display("WBR back on clk_i after %0d WRCK edges", edges + 1);
      check(edges + 1 <= 8, "WBR back on clk_i within 8 WRCK cycles");
    end
    wait_quiet();

    // A busy run holds the WBR on clk_i until it has ended
    run_busy = 1;
    load_wir(KZ_WIR_EXTEST);
    idle(20);
    check(wir_extest && wbr_on_clk && !wbr_serial, "WBR left clk_i during a run");
    run_busy = 0;
    idle(10);
    check(!wbr_on_clk && wbr_serial, "WBR not on WRCK after the run");

    // WRSTN with WRCK stopped returns the mux to clk_i
    section = "wrstn with WRCK stopped";
    @(negedge wrck);
    wrck_run = 0;
    @(posedge clk);
    wrstn = 0;
    begin
      int cycles;
      cycles = 0;
      while (!wbr_on_clk && cycles < 40) begin
        @(posedge clk);
        cycles++;
      end
      $display("WBR back on clk_i %0d clk_i cycles after WRSTN with WRCK stopped", cycles);
      check(cycles <= 8, "WBR back on clk_i within 8 clk_i cycles of WRSTN");
    end
    wrck_run = 1;
    idle(3);
    wrstn = 1;
    idle(4);
    setup_model = '0;
    $display("shortest WBR clock phase %0.2f ns", wbr_short);

    // The ROM selection is kept through the wrapper reset
    section = "ROM selection through wrstn";
    begin
      kz_rom_sig_dr_t shifted;
      kz_rom_sig_dr_t seen;
      load_wir(KZ_WIR_ROM_SIG);
      shifted       = '0;
      shifted.index = KZ_MEM_IDX_W'(11);
      scan(0, KZ_ROM_SIG_DR_W, 1024'(shifted), out);
      idle(11);
      wrstn = 0;
      idle(3);
      wrstn = 1;
      idle(4);
      load_wir(KZ_WIR_ROM_SIG);
      scan(0, KZ_ROM_SIG_DR_W, '0, out, 0);
      seen = kz_rom_sig_dr_t'(out[KZ_ROM_SIG_DR_W-1:0]);
      check(seen == rom_view_of(11), "KZ_ROM_SIG selection lost through WRSTN");
    end
    section = "";
    check(wbr_short >= clk_half - 0.01, "WBR clock phase shorter than a source phase");

    report("earlier tests", 0);

    // Wrapper reset in the cycles around a record pop
    section = "wrstn around a record pop";
    errors_before = errors;
    begin
      kz_record_t           records[int];
      bit [ResetPhases-1:0] hit;
      int                   first_seq;
      int                   pushed;
      int                   last_seq;
      int                   repeats;
      int                   in_pop;
      realtime              confirm_time;
      realtime              reset_time;
      check(fifo.size() == 0, "FIFO empty before the pop sweep");
      first_seq = 200;
      pushed    = first_seq;
      last_seq  = first_seq - 1;
      repeats   = 0;
      in_pop    = 0;
      hit       = '0;
      pop_next  = first_seq;
      pop_audit = 1;
      for (int edges = 1; edges <= ResetEdges; edges++) begin
        for (int phase = 0; phase < ResetPhases; phase++) begin
          while (fifo.size() < 2) begin
            records[pushed] = make_record(pushed);
            fifo.push_back(records[pushed]);
            pushed++;
          end
          load_wir(KZ_WIR_DIAG);
          idle(8);
          fork
            drop_wrstn(edges, phase);
            diag_drain(r, valid);
          join
          check(valid, $sformatf("no record offered (edge %0d phase %0d)", edges, phase));
          if (valid && int'(r.seq) == last_seq) begin
            repeats++;
            check(reset_time - confirm_time < 16.0 * wrck_half, $sformatf(
                  "record %0d offered again %0.1f ns after its confirm",
                  r.seq,
                  reset_time - confirm_time
                  ));
          end else if (valid) begin
            check(int'(r.seq) == last_seq + 1, $sformatf(
                  "record %0d after record %0d", r.seq, last_seq));
          end
          check(!valid || (records.exists(int'(r.seq)) && r == records[int'(r.seq)]), $sformatf(
                "record %0d not offered whole", r.seq));
          if (valid) last_seq = int'(r.seq);
          confirm_time = update_time;
          reset_time   = drop_time;
          if (at_drop[2]) begin
            in_pop++;
            hit[phase] = 1'b1;
          end
          release_wrstn();
        end
      end

      // Drain as usual
      load_wir(KZ_WIR_DIAG);
      idle(8);
      for (int tries = 0; last_seq < pushed - 1 && tries < 40; tries++) begin
        diag_drain(r, valid);
        if (!valid) continue;
        check(int'(r.seq) == last_seq + 1 && r == records[int'(r.seq)], $sformatf(
              "drained record %0d after record %0d", r.seq, last_seq));
        last_seq = int'(r.seq);
      end
      idle(8);
      diag_drain(r, valid);
      check(!valid, "record left after the drain");
      check(fifo.size() == 0 && pop_next == pushed, $sformatf(
            "%0d records popped of %0d", pop_next - first_seq, pushed - first_seq));
      check(&hit, $sformatf("phases with a reset in the pop cycle %b", hit));
      pop_audit = 0;
      $display("wrstn around a record pop: %0d resets, %0d in the pop cycle, %0d records again",
               ResetEdges * ResetPhases, in_pop, repeats);
    end

    report(section, errors_before);

    // Wrapper reset between capture and update with the clk_i crossing reset
    // a cycle late. The cleared acknowledge of the WRCK half ends the busy
    // state of a second offer a cycle before that reset, and the record must
    // not pop, not even for a pulse that the reset cuts at its edge.
    section = "wrstn before a confirm, crossing reset late";
    errors_before = errors;
    begin
      kz_record_t held;
      int         early;
      int         pops_before;
      int         rises_before;
      check(fifo.size() == 0, "FIFO empty before the late reset cases");
      early = 0;
      for (int first = 0; first < 2; first++) begin
        for (int phase = 0; phase < 4; phase++) begin
          int seq;
          seq = 300 + 8 * first + 2 * phase;

          // Both halves from reset, then one or two offers
          wrstn = 0;
          release_wrstn();
          fifo.push_back(make_record(seq));
          if (first) fifo.push_back(make_record(seq + 1));
          load_wir(KZ_WIR_DIAG);
          idle(8);
          if (first) begin
            diag_drain(r, valid);
            check(valid && r.seq == KZ_SEQ_W'(seq), $sformatf(
                  "record %0d before the late reset", seq));
            idle(8);
          end
          diag_drain(held, valid, 0);
          check(valid && held.seq == KZ_SEQ_W'(seq + first), $sformatf(
                "record %0d captured before the late reset", seq + first));
          pops_before  = pops;
          rises_before = pop_rises;

          @(posedge clk);
          #((phase + 0.5) * 2.0 * clk_half / 4);
          wrstn = 0;
          fork
            late_crossing_reset();
            begin
              wait (dut.u_prefetch.busy === 1'b0 || dut.u_clk_crossing_rst_sync.rst_no !== 1'b1);
              if (dut.u_clk_crossing_rst_sync.rst_no === 1'b1) early++;
            end
          join
          check(late_edges == 3, $sformatf(
                "crossing reset after %0d clk_i edges, expected 3", late_edges));
          release_wrstn();
          idle(8);
          check(pop_rises == rises_before && pops == pops_before, $sformatf(
                "record %0d popped without a confirm (%0d rises, %0d pops)",
                held.seq,
                pop_rises - rises_before,
                pops - pops_before
                ));

          // The same record again, confirmed as usual
          load_wir(KZ_WIR_DIAG);
          idle(8);
          diag_drain(r, valid);
          check(valid && r == held, $sformatf("record %0d not offered again", held.seq));
          idle(8);
          check(pops == pops_before + 1 && fifo.size() == 0, $sformatf(
                "record %0d popped %0d times after its confirm", held.seq, pops - pops_before));
        end
      end
      check(early == 4, $sformatf("%0d of 8 offers ended busy before the crossing reset", early));
      $display("wrstn before a confirm, crossing reset late: 8 resets, %0d acknowledged early",
               early);
    end

    report(section, errors_before);

    // Wrapper reset in the cycles around a KZ_RUN delivery
    section = "wrstn around a KZ_RUN delivery";
    errors_before = errors;
    begin
      bit        [ResetPhases-1:0] hit;
      int                          delivered;
      int                          in_valid;
      kz_setup_t                   kept;
      delivered = 0;
      in_valid  = 0;
      hit       = '0;
      kept      = setup;
      for (int edges = 1; edges <= ResetEdges; edges++) begin
        for (int phase = 0; phase < ResetPhases; phase++) begin
          kz_setup_t value;
          int        taken;
          value = kz_setup_t'({$urandom, $urandom, $urandom});
          write_setup(value);
          load_wir(KZ_WIR_RUN);
          optional.push_back('{0, KZ_CMD_RUN, value, 0, 0, 0});
          taken = optional_taken;
          fork
            drop_wrstn(edges, phase);
            scan(0, KZ_RUN_DR_W, 1024'(KZ_CMD_RUN), out);
          join
          release_wrstn();
          if (optional_taken > taken) begin
            delivered++;
            kept = value;
          end
          optional.delete();
          check(setup == kept, $sformatf("setup after wrstn (edge %0d phase %0d)", edges, phase));
          if (at_drop[1]) begin
            in_valid++;
            hit[phase] = 1'b1;
          end
        end
      end
      check(&hit, $sformatf("phases with a reset in the command cycle %b", hit));
      $display("wrstn around a KZ_RUN delivery: %0d resets, %0d in the delivery cycle, %0d taken",
               ResetEdges * ResetPhases, in_valid, delivered);
    end

    report(section, errors_before);

    // Wrapper reset in the cycles around a microcode write
    section = "wrstn around a KZ_UCODE write";
    errors_before = errors;
    begin
      bit [ResetPhases-1:0] hit;
      int                   delivered;
      int                   in_write;
      delivered = 0;
      in_write  = 0;
      hit       = '0;
      for (int edges = 1; edges <= ResetEdges; edges++) begin
        for (int phase = 0; phase < ResetPhases; phase++) begin
          kz_ucode_dr_t word;
          int           taken;
          word       = kz_ucode_dr_t'({$urandom, $urandom});
          word.write = 1'b1;
          load_wir(KZ_WIR_UCODE);
          optional.push_back('{1, KZ_CMD_NONE, setup_model, word.addr, word.data, word.companion});
          taken = optional_taken;
          fork
            drop_wrstn(edges, phase);
            scan(0, KZ_UCODE_DR_W, 1024'(word), out);
          join
          release_wrstn();
          if (optional_taken > taken) delivered++;
          optional.delete();
          if (at_drop[0]) begin
            in_write++;
            hit[phase] = 1'b1;
          end
        end
      end
      check(&hit, $sformatf("phases with a reset in the write cycle %b", hit));
      $display("wrstn around a KZ_UCODE write: %0d resets, %0d in the write cycle, %0d taken",
               ResetEdges * ResetPhases, in_write, delivered);
    end

    report(section, errors_before);

    // A run and a microcode write as usual after the resets
    section = "after the wrapper resets";
    errors_before = errors;
    write_setup('{companions: 1'b0, transparent: 1'b0, budget: 6'h11, pause_cycles: 24'h000400,
                stop_count: 27'h000001, stop_mode: KZ_STOP_FIRST, spare_region: 1'b0, raw: 1'b0,
                record_en: 1'b1, order: KZ_ORDER_FAST_ROW, bg_set: 4'b0011, alg: 4'd3,
                mem_mask: 16'h8001});
    send_run(3'd1);
    wait_quiet();
    load_wir(KZ_WIR_UCODE);
    scan(0, KZ_UCODE_DR_W, 1024'({32'h0BAD_F00D, 5'd30, 1'b0, 1'b1}), out);
    expected.push_back('{1, KZ_CMD_NONE, setup_model, 5'd30, 32'h0BAD_F00D, 0});
    wait_quiet();

    report(section, errors_before);

    // WIR mode skew: each bit of the mode synchronizer resolving a cycle late
    section = "WIR mode skew";
    errors_before = errors;
    begin
      logic [KZ_WIR_W-1:0] codes[3];
      int                  skews;
      codes = '{KZ_WIR_BYPASS, KZ_WIR_EXTEST, KZ_WIR_INTEST_RING};
      skews = 0;
      for (int old_index = 0; old_index < 3; old_index++) begin
        for (int new_index = 0; new_index < 3; new_index++) begin
          for (int lag = 0; lag < 2; lag++) begin
            if (old_index == new_index) continue;
            load_wir(codes[old_index]);
            idle(4);
            mode_old         = mode_of(codes[old_index]);
            mode_new         = mode_of(codes[new_index]);
            mode_skewed      = mode_new;
            mode_skewed[lag] = mode_old[lag];
            skew_seen        = 0;
            mode_watch       = 1;
            fork
              load_wir(codes[new_index]);
              skew_mode(lag);
            join
            idle(4);
            mode_watch = 0;
            check(wbr_mode == mode_new && wir_levels == levels_of(mode_new), $sformatf(
                  "modes after WIR %0h to %0h", codes[old_index], codes[new_index]));
            if (mode_skewed != mode_old && mode_skewed != mode_new) begin
              skews++;
              check(skew_seen, $sformatf("skew %b not injected", mode_skewed));
            end
          end
        end
      end
      load_wir(KZ_WIR_BYPASS);
      wait_quiet();
      check(skews == 4, $sformatf("%0d updates with both mode bits apart", skews));
      $display("WIR mode skew: 12 updates, %0d with both mode bits apart", skews);
    end

    report(section, errors_before);

    // WIR sweep: a mode update, then WS_BYPASS 4 to 10 WRCK cycles later,
    // with run_busy_i falling at every clk_i edge around the two updates
    section = "WIR sweep";
    errors_before = errors;
    begin
      logic [KZ_WIR_W-1:0] codes[2];
      int                  cases;
      int                  falls;
      real                 cycles;
      real                 worst_busy;
      real                 worst_idle;
      codes      = '{KZ_WIR_EXTEST, KZ_WIR_INTEST_RING};
      cases      = 0;
      worst_busy = 0;
      worst_idle = 0;
      for (int gap = 4; gap <= 10; gap++) begin
        falls = int'($ceil(gap * wrck_half / clk_half)) + 14;
        foreach (codes[c]) begin
          for (int fall = 1; fall <= falls; fall++) begin
            wir_case(codes[c], gap, fall, 3.1 * (cases % 8), cycles);
            if (cycles > worst_busy) worst_busy = cycles;
            cases++;
          end
          for (int phase = 0; phase < 8; phase++) begin
            wir_case(codes[c], gap, 0, 3.1 * phase, cycles);
            if (cycles > worst_idle) worst_idle = cycles;
            cases++;
          end
        end
      end
      wait_quiet();
      check(wbr_short >= clk_half - 0.01, "WBR clock phase shorter than a source phase");
      $display(
          "WIR sweep: %0d cases, back on clk_i after at most %0.2f WRCK cycles with %s %0.2f %s",
          cases, worst_busy, "run_busy_i and", worst_idle, "without");
      $display("WIR sweep: %0d cases late, %0d cases with both mux enables high (%0d %s)",
               sweep_late, sweep_both[0] + sweep_both[1], sweep_both[1], "with run_busy_i");
      sweep_case = "";
    end

    report(section, errors_before);

    // No message from either reset
    section = "";
    wait_quiet();
    check(received > 0, "messages seen");
    idle(10);
    foreach (off_edge[key]) $display("%s: %0d times", key, off_edge[key]);
    if (errors == 0) $display("wsp: 1 passed, 0 failed (%0d messages, %0d pops)", received, pops);
    else $fatal(1, "wsp: 0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

  initial begin
    #10ms;
    $fatal(1, "wsp: 0 passed, 1 failed (time-out)");
  end

endmodule
