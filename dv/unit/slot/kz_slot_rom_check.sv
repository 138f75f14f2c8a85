// =============================================================================
// kz_slot_rom_check.sv : one ROM kz_slot with its model and checks
// =============================================================================

module kz_slot_rom_check
  import kz_pkg::*;
#(
    parameter kz_mem_cfg_t CFG   = kz_rom(6, 8, 0, 1, 1, KZ_SCRAMBLE_NONE),
    parameter string       LABEL = "rom",
    // Word a holds a when IMAGE is 0, a hashed value otherwise
    parameter int unsigned IMAGE = 0
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned WIDTH       = 32'(CFG.width);
  localparam int unsigned ADDR_BITS   = 32'(CFG.depth_log2);
  localparam int unsigned DEPTH       = 1 << ADDR_BITS;
  localparam int unsigned LATENCY     = 32'(CFG.read_latency);
  localparam int unsigned MISR_W      = (WIDTH > 32) ? WIDTH : 32;
  localparam int unsigned FAIL_CYCLES = KZ_CMP_CYCLE - KZ_BUS_STAGES;
  localparam int unsigned INDEX       = 5;
  localparam int unsigned MAX_REPORT  = 12;
  localparam int unsigned FAULT_ADDR  = DEPTH / 2 + 1;
  localparam int unsigned FAULT_BIT   = WIDTH - 1;

  // Port 0 part of the boundary register, bit 0 nearest to so
  localparam int unsigned SEG_WE      = 1;
  localparam int unsigned SEG_ADDR    = 2;
  localparam int unsigned SEG_WDATA   = SEG_ADDR + ADDR_BITS;
  localparam int unsigned SEG_WMASK   = SEG_WDATA + WIDTH;
  localparam int unsigned SEG_SPARE   = SEG_WMASK + WIDTH;
  localparam int unsigned SEG_RAW     = SEG_SPARE + 1;
  localparam int unsigned SEG_RDATA   = SEG_RAW + 1;
  localparam int unsigned SEG_LENGTH  = 4 + ADDR_BITS + 3 * WIDTH;
  localparam int unsigned SCAN_W      = SEG_LENGTH;
  // verilog_format: on

  typedef logic [MISR_W-1:0] misr_t;
  typedef logic [SEG_LENGTH-1:0] segment_t;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Written from the signature rules: reads of words 0 to D-1 and D-1 to 0,
  // s' = (s << 1) ^ (s[M-1] ? P : 0) ^ d, with the polynomials
  // x^32 + x^22 + x^2 + x + 1 and x^40 + x^35 + x^2 + x + 1
  function automatic misr_t spec_poly();
    case (MISR_W)
      32:      return misr_t'((64'd1 << 22) | 64'd7);
      40:      return misr_t'((64'd1 << 35) | 64'd7);
      default: return '0;
    endcase
  endfunction

  function automatic logic [KZ_TDATA_W-1:0] image_word(input int unsigned addr);
    logic [63:0] value;
    if (IMAGE == 0) return KZ_TDATA_W'(addr);
    value = 64'(addr) * 64'h9E37_79B9_7F4A_7C15 + 64'h0123_4567_89AB_CDEF;
    value = value ^ (value >> 29);
    return KZ_TDATA_W'(value) & KZ_TDATA_W'((77'd1 << WIDTH) - 77'd1);
  endfunction

  function automatic misr_t misr_step(input misr_t state, input logic [KZ_TDATA_W-1:0] word);
    misr_t next = state << 1;
    if (state[MISR_W-1]) next ^= spec_poly();
    return next ^ misr_t'(word);
  endfunction

  function automatic misr_t image_signature();
    misr_t state = '0;
    for (int unsigned a = 0; a < DEPTH; a++) state = misr_step(state, image_word(a));
    for (int unsigned a = DEPTH; a > 0; a--) state = misr_step(state, image_word(a - 1));
    return state;
  endfunction

  localparam misr_t EXPECTED = image_signature();

  // ---------------------------------------------------------------------------
  // Slot and ROM
  // ---------------------------------------------------------------------------
  logic                                                rst_n;
  kz_op_t                                              op;
  kz_run_cfg_t                                         run_cfg;
  logic                                                flush;
  logic                                                owned;
  logic                                                testing;
  kz_bira_ctl_t                                        bira_ctl;
  kz_sys_req_t                                         sys_req;
  logic                                                wbr_serial;
  logic                                                wbr_ring;
  logic                                                wbr_access;
  logic                                                wbr_si;
  logic                                                wbr_shift;
  logic                                                wbr_capture_in;
  logic                                                wbr_capture_out;

  logic                                                fail;
  logic                                                comp_fail;
  logic                                                verdict;
  logic             [  KZ_TDATA_W-1:0]                 syndrome;
  logic             [   KZ_DATA_W-1:0]                 sys_rdata;
  logic             [KZ_PORTS_MAX-1:1][ KZ_DATA_W-1:0] sys_port_rdata;
  logic                                                lock;
  kz_mem_req_t                                         mem_req;
  kz_mem_port_req_t [KZ_PORTS_MAX-1:1]                 mem_port_req;
  logic             [  KZ_TDATA_W-1:0]                 mem_rdata;
  kz_bira_sol_t                                        bira_sol;
  logic                                                rom_tested;
  logic                                                rom_failed;
  logic             [KZ_ROM_SIG_W-1:0]                 rom_sig;
  logic                                                wbr_so;
  logic                                                ring_conflict;

  kz_slot #(
      .CFG      (CFG),
      .INDEX    (INDEX),
      .SIGNATURE(KZ_ROM_SIG_W'(EXPECTED))
  ) u_slot (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .op_i             (op),
      .run_cfg_i        (run_cfg),
      .flush_i          (flush),
      .grant_i          (1'b0),
      .fail_o           (fail),
      .comp_fail_o      (comp_fail),
      .syndrome_o       (syndrome),
      .verdict_o        (verdict),
      .ready_i          (rst_n),
      .owned_i          (owned),
      .testing_i        (testing),
      .sys_req_i        (sys_req),
      .sys_rdata_o      (sys_rdata),
      .sys_port_req_i   ('0),
      .sys_port_rdata_o (sys_port_rdata),
      .lock_o           (lock),
      .mem_req_o        (mem_req),
      .mem_rdata_i      (mem_rdata),
      .mem_port_req_o   (mem_port_req),
      .mem_port_rdata_i ('0),
      .bira_ctl_i       (bira_ctl),
      .segment_i        ('1),
      .bira_sol_o       (bira_sol),
      .rom_tested_o     (rom_tested),
      .rom_failed_o     (rom_failed),
      .rom_sig_o        (rom_sig),
      .wbr_clk_i        (clk_i),
      .wbr_serial_i     (wbr_serial),
      .wbr_ring_i       (wbr_ring),
      .wbr_access_i     (wbr_access),
      .wbr_si_i         (wbr_si),
      .wbr_so_o         (wbr_so),
      .wbr_shift_i      (wbr_shift),
      .wbr_capture_in_i (wbr_capture_in),
      .wbr_capture_out_i(wbr_capture_out),
      .ring_conflict_o  (ring_conflict)
  );

  // Read-only array with the read latency of the memory
  logic        [KZ_TDATA_W-1:0] content [DEPTH];
  logic        [KZ_TDATA_W-1:0] pipe    [LATENCY];
  int unsigned                  accesses;
  misr_t                        observed;

  always @(posedge clk_i) begin
    for (int unsigned s = LATENCY - 1; s > 0; s--) pipe[s] <= pipe[s-1];
    if (mem_req.ce) begin
      accesses++;
      pipe[0] <= content[32'(mem_req.addr)%DEPTH];
      if (owned && !wbr_serial) observed = misr_step(observed, content[32'(mem_req.addr)%DEPTH]);
    end
  end

  assign mem_rdata = pipe[LATENCY-1];

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  `include "dv/unit/slot/kz_slot_check.svh"  // from the root, where the bench is built

  int unsigned verdicts;

  // Never a compare, a record, an analyzer solution or a write, spare, raw
  // or repair pin, and no port beyond port 0
  always @(negedge clk_i) begin
    if (rst_n) begin
      check(!fail && !comp_fail && syndrome == '0, "a ROM read was compared");
      check(!bira_sol.valid && bira_sol == '0, "the ROM analyzer gave a solution");
      check(
          !mem_req.we && mem_req.wdata == '0 && mem_req.wmask == '0 && !mem_req.spare_row
            && !mem_req.raw,
          $sformatf("write, spare or raw pin driven: %h", mem_req));
      check(mem_port_req == '0 && sys_port_rdata == '0 && !ring_conflict,
            "a port beyond port 0 is driven");
      if (verdict) verdicts++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic accept(input bit in_mask);
    @(negedge clk_i);
    owned               = 1'b1;
    bira_ctl            = '0;
    bira_ctl.start      = 1'b1;
    bira_ctl.mask       = '1;
    bira_ctl.mask[INDEX] = in_mask;
    @(negedge clk_i);
    bira_ctl = '0;
    if (in_mask) begin
      check(!rom_tested && !rom_failed && rom_sig == '0,
            "tested or failed bit or signature kept at acceptance");
    end
    repeat (4) @(negedge clk_i);
  endtask

  // One ROM session over n steps. With stop_at below 2n the session ends
  // without its end marker, as an abort does.
  task automatic session(input int unsigned steps, input int unsigned stop_at, input bit spare,
                         input bit raw, output int unsigned marker_cycle);
    int unsigned issued;
    run_cfg              = '0;
    run_cfg.rom          = 1'b1;
    run_cfg.raw          = raw;
    run_cfg.spare_region = spare;
    run_cfg.record_en    = 1'b1;
    observed             = '0;
    issued               = 0;
    marker_cycle         = 0;
    for (int unsigned element = 0; element < 2; element++) begin
      for (int unsigned k = 0; k < steps; k++) begin
        if (issued == stop_at) break;
        @(negedge clk_i);
        testing   = 1'b1;
        op        = '0;
        op.valid  = 1'b1;
        op.down   = element[0];
        op.step   = KZ_STEP_W'(k);
        op.first  = 1'b1;
        issued++;
      end
    end
    @(negedge clk_i);
    op = '0;
    if (issued == 2 * steps) begin
      op.pass_end  = 1'b1;
      marker_cycle = 1;
      @(negedge clk_i);
      op = '0;
    end
    testing = 1'b0;
  endtask

  // Waits out the marker and checks the verdict cycle, the tested bit and
  // the signature
  task automatic finish(input bit marked, input misr_t wanted, input bit fails);
    int unsigned seen_at;
    int unsigned earlier;
    earlier  = verdicts;
    seen_at = 0;
    for (int unsigned c = 1; c <= FAIL_CYCLES + 12; c++) begin
      if (c == FAIL_CYCLES - 1) begin
        check(!marked || !rom_tested, "tested ahead of the end marker");
      end
      @(negedge clk_i);
      if (verdict && seen_at == 0) seen_at = c;
    end
    run_cfg = '0;
    if (!marked) begin
      check(!rom_tested && verdicts == earlier, $sformatf(
            "session without end marker: tested %b, %0d verdicts", rom_tested, verdicts - earlier));
      return;
    end
    check(rom_tested, "not tested after the end marker");
    check(rom_failed == fails, $sformatf("failed bit %b, expected %b", rom_failed, fails));
    check(rom_sig == KZ_ROM_SIG_W'(wanted), $sformatf("signature %h, expected %h", rom_sig, wanted
          ));
    check(verdicts - earlier == (fails ? 1 : 0), $sformatf(
          "%0d verdicts, expected %0d", verdicts - earlier, fails ? 1 : 0));
    if (fails) begin
      check(seen_at == FAIL_CYCLES - 1, $sformatf(
            "verdict %0d cycles after the end marker, expected %0d", seen_at + 1, FAIL_CYCLES));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Session without the rom flag
  // ---------------------------------------------------------------------------
  // The scheduler never puts a ROM into a RAM session. Its slot must still
  // sign only while run_cfg.rom is high, so a full up and down sweep with the
  // end marker leaves the tested bit, the signature and the verdict alone.
  task automatic ram_session_sweep();
    int unsigned earlier;
    earlier           = verdicts;
    run_cfg           = '0;
    run_cfg.record_en = 1'b1;
    for (int unsigned element = 0; element < 2; element++) begin
      for (int unsigned k = 0; k < DEPTH; k++) begin
        @(negedge clk_i);
        testing  = 1'b1;
        op       = '0;
        op.valid = 1'b1;
        op.down  = element[0];
        op.step  = KZ_STEP_W'(k);
        op.first = 1'b1;
      end
    end
    @(negedge clk_i);
    op          = '0;
    op.pass_end = 1'b1;
    @(negedge clk_i);
    op      = '0;
    testing = 1'b0;
    repeat (FAIL_CYCLES + 12) @(negedge clk_i);
    check(!rom_tested && rom_sig == '0 && verdicts == earlier, $sformatf(
          "session without the rom flag: tested %b, signature %h, %0d verdicts",
          rom_tested,
          rom_sig,
          verdicts - earlier
          ));
    run_cfg = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Functional and boundary register checks
  // ---------------------------------------------------------------------------
  task automatic functional(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk_i);
      sys_req = kz_sys_req_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      #1;
      check(!lock && mem_req.ce == sys_req.ce, "functional CE or lock");
      check(32'(mem_req.addr) == 32'(sys_req.addr) % DEPTH, "functional address");
      check(sys_rdata == KZ_DATA_W'(mem_rdata[WIDTH-1:0]), "functional read data");
    end
    sys_req = '0;
  endtask

  task automatic boundary();
    segment_t    shifted;
    segment_t    seen;
    int unsigned           start;
    int unsigned           addr;
    logic [KZ_TDATA_W-1:0] word;

    // External test: every write, spare and raw cell set, pins stay 0
    @(negedge clk_i);
    wbr_serial = 1'b1;
    wbr_ring   = 1'b0;
    shifted    = '1;
    addr       = 3;
    for (int unsigned i = 0; i < ADDR_BITS; i++) shifted[SEG_ADDR+i] = addr[i];
    wbr_scan(shifted, seen, SEG_LENGTH, 1'b0, 1'b0);
    #1;
    check(lock && !mem_req.ce && 32'(mem_req.addr) == addr, "EXTEST pins from the cells");
    check(sys_rdata == KZ_DATA_W'(shifted[SEG_RDATA+:WIDTH]), "EXTEST read data");

    // A segment of 4 + D + 3W cells: the ones shifted in come out after
    // exactly that many cycles
    wbr_scan('0, seen, SEG_LENGTH, 1'b0, 1'b0);
    check(seen == shifted, $sformatf("segment %h, expected %h", seen, shifted));

    // Capture of a writing system request loads 0 into the write cells
    sys_req       = '0;
    sys_req.ce    = 1'b1;
    sys_req.we    = 1'b1;
    sys_req.addr  = KZ_ADDR_W'(addr + 1);
    sys_req.wdata = '1;
    sys_req.wmask = '1;
    wbr_scan('0, seen, SEG_LENGTH, 1'b1, 1'b0);
    check(
        seen[0] && !seen[SEG_WE] && 32'(seen[SEG_ADDR+:ADDR_BITS]) == addr + 1
          && seen[SEG_RDATA-1:SEG_WDATA] == '0,
        $sformatf("EXTEST capture %h", seen));
    sys_req = '0;

    // Ring access with CE and WE cells set is a read
    @(negedge clk_i);
    wbr_ring = 1'b1;
    shifted  = '1;
    for (int unsigned i = 0; i < ADDR_BITS; i++) shifted[SEG_ADDR+i] = addr[i];
    wbr_scan(shifted, seen, SEG_LENGTH, 1'b0, 1'b0);
    start = accesses;
    @(negedge clk_i);
    wbr_access = 1'b1;
    @(negedge clk_i);
    wbr_access = 1'b0;
    repeat (3) @(negedge clk_i);
    check(accesses == start + 1, $sformatf("%0d ring accesses", accesses - start));
    wbr_scan('0, seen, SEG_LENGTH, 1'b0, 1'b1);
    word = image_word(addr);
    check(seen[SEG_RDATA+:WIDTH] == word[WIDTH-1:0], $sformatf(
          "ring read %h, expected %h", seen[SEG_RDATA+:WIDTH], word));
    @(negedge clk_i);
    wbr_serial = 1'b0;
    wbr_ring   = 1'b0;
    repeat (4) @(negedge clk_i);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned marker;
    int unsigned start;
    misr_t       faulty;

    passed          = 0;
    failed          = 0;
    verdicts        = 0;
    accesses        = 0;
    observed        = '0;
    done_o          = 1'b0;
    rst_n           = 1'b0;
    op              = '0;
    run_cfg         = '0;
    flush           = 1'b0;
    owned           = 1'b0;
    testing         = 1'b0;
    bira_ctl        = '0;
    sys_req         = '0;
    wbr_serial      = 1'b0;
    wbr_ring        = 1'b0;
    wbr_access      = 1'b0;
    wbr_si          = 1'b0;
    wbr_shift       = 1'b0;
    wbr_capture_in  = 1'b0;
    wbr_capture_out = 1'b0;
    foreach (content[a]) content[a] = image_word(a);
    foreach (pipe[s]) pipe[s] = '0;
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    if (IMAGE == 0 && DEPTH == 64 && WIDTH == 8) begin
      check(EXPECTED == misr_t'(32'h6398_14A4), $sformatf(
            "model signature %h of the 64-word example", EXPECTED));
    end

    // Functional transparency
    functional(200);

    // Fault-free session, every word read twice in plain word order
    accept(1'b1);
    start = accesses;
    session(DEPTH, 2 * DEPTH, 1'b0, 1'b0, marker);
    finish(marker != 0, EXPECTED, 1'b0);
    check(accesses - start == 2 * DEPTH, $sformatf("%0d reads", accesses - start));
    check(observed == EXPECTED, "the reads at the pins do not give the image signature");

    // A run without the ROM and a later session start keep both
    accept(1'b0);
    @(negedge clk_i);
    flush = 1'b1;
    @(negedge clk_i);
    flush = 1'b0;
    repeat (4) @(negedge clk_i);
    check(rom_tested && rom_sig == KZ_ROM_SIG_W'(EXPECTED), "kept through another run");

    // A faulty word in a raw session twice as long as the ROM
    content[FAULT_ADDR][FAULT_BIT] = !content[FAULT_ADDR][FAULT_BIT];
    faulty = '0;
    for (int unsigned a = 0; a < DEPTH; a++) faulty = misr_step(faulty, content[a]);
    for (int unsigned a = DEPTH; a > 0; a--) faulty = misr_step(faulty, content[a-1]);
    accept(1'b1);
    start = accesses;
    session(2 * DEPTH, 4 * DEPTH, 1'b0, 1'b1, marker);
    finish(marker != 0, faulty, 1'b1);
    check(accesses - start == 2 * DEPTH, $sformatf("%0d reads", accesses - start));

    // A session cut short makes no compare
    accept(1'b1);
    session(DEPTH, DEPTH + 3, 1'b0, 1'b0, marker);
    finish(marker != 0, '0, 1'b0);

    // A spare-region session reads nothing and makes no compare
    accept(1'b1);
    start = accesses;
    session(1 << CFG.mux_log2, 2 << CFG.mux_log2, 1'b1, 1'b0, marker);
    repeat (FAIL_CYCLES + 4) @(negedge clk_i);
    check(!rom_tested && accesses == start, "spare-region session compared or read");
    run_cfg = '0;

    // A ROM in a session without the rom flag signs nothing
    accept(1'b1);
    ram_session_sweep();

    // Repaired word, fault-free again, then a reset clears the result
    content[FAULT_ADDR][FAULT_BIT] = !content[FAULT_ADDR][FAULT_BIT];
    accept(1'b1);
    session(DEPTH, 2 * DEPTH, 1'b0, 1'b0, marker);
    finish(marker != 0, EXPECTED, 1'b0);
    @(negedge clk_i);
    rst_n = 1'b0;
    #1;
    check(!rom_tested && rom_sig == '0, "tested bit or signature kept through rst_ni");
    @(negedge clk_i);
    rst_n = 1'b1;
    owned = 1'b0;
    repeat (4) @(negedge clk_i);

    // Boundary register, then functional again
    boundary();
    functional(50);

    $display("slot %s: %0d passed, %0d failed", LABEL, passed, failed);
    done_o = 1'b1;
  end

endmodule
