// =============================================================================
// kz_slot_tb.sv : kz_slot directed unit testbench
// =============================================================================

module kz_slot_tb;
  import kz_pkg::*;

  // ---------------------------------------------------------------------------
  // Slots under test, identical except for the read latency
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_SLOTS = 2;

  localparam kz_mem_cfg_t [NUM_SLOTS-1:0] CFGS = '{
      0: kz_mem(8, 20, 2, 1, 2, 2, 1, KZ_SCRAMBLE_NONE),
      1: kz_mem(8, 20, 2, 2, 2, 2, 1, KZ_SCRAMBLE_NONE)
  };

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned WIDTH       = 20;
  localparam int unsigned TEST_W      = 22;
  localparam int unsigned DEPTH       = 256;
  localparam int unsigned FAIL_CYCLES = KZ_CMP_CYCLE - KZ_BUS_STAGES;
  localparam int unsigned STUCK_ADDR  = 5;
  localparam int unsigned STUCK_BIT   = 3;
  localparam int unsigned SPARE_ADDR  = 9;
  localparam int unsigned SPARE_BIT   = WIDTH;
  localparam int unsigned MAX_REPORT  = 20;

  // Boundary register segment, bit 0 nearest to so
  localparam int unsigned ADDR_BITS   = 8;
  localparam int unsigned SEG_WDATA   = 2 + ADDR_BITS;
  localparam int unsigned SEG_WMASK   = SEG_WDATA + TEST_W;
  localparam int unsigned SEG_SPARE   = SEG_WMASK + TEST_W;
  localparam int unsigned SEG_RAW     = SEG_SPARE + 1;
  localparam int unsigned SEG_RDATA   = SEG_RAW + 1;
  localparam int unsigned SEG_LENGTH  = SEG_RDATA + TEST_W;
  localparam int unsigned RING_ADDR   = 77;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Clock, stimulus and slots
  // ---------------------------------------------------------------------------
  logic                                        clk;
  logic                                        rst_n;
  kz_op_t                                      op;
  kz_run_cfg_t                                 run_cfg;
  logic                                        flush;
  logic                                        grant;
  logic                                        owned;
  logic                                        testing;
  kz_sys_req_t                                 sys_req;
  logic                                        wbr_serial;
  logic                                        wbr_ring;
  logic                                        wbr_access;
  logic                                        wbr_si;
  logic                                        wbr_shift;
  logic                                        wbr_capture_in;
  logic                                        wbr_capture_out;

  logic        [NUM_SLOTS-1:0]                 fail;
  logic        [NUM_SLOTS-1:0][KZ_TDATA_W-1:0] syndrome;
  logic        [NUM_SLOTS-1:0][ KZ_DATA_W-1:0] sys_rdata;
  logic        [NUM_SLOTS-1:0]                 lock;
  kz_mem_req_t [NUM_SLOTS-1:0]                 mem_req;
  logic        [NUM_SLOTS-1:0][KZ_TDATA_W-1:0] mem_rdata;
  logic        [NUM_SLOTS-1:0]                 wbr_so;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    kz_slot #(
        .CFG(CFGS[s])
    ) u_slot (
        .clk_i            (clk),
        .rst_ni           (rst_n),
        .op_i             (op),
        .run_cfg_i        (run_cfg),
        .flush_i          (flush),
        .grant_i          (grant),
        .fail_o           (fail[s]),
        .syndrome_o       (syndrome[s]),
        .ready_i          (rst_n),
        .owned_i          (owned),
        .testing_i        (testing),
        .sys_req_i        (sys_req),
        .sys_rdata_o      (sys_rdata[s]),
        .lock_o           (lock[s]),
        .mem_req_o        (mem_req[s]),
        .mem_rdata_i      (mem_rdata[s]),
        .wbr_clk_i        (clk),
        .wbr_serial_i     (wbr_serial),
        .wbr_ring_i       (wbr_ring),
        .wbr_access_i     (wbr_access),
        .wbr_si_i         (wbr_si),
        .wbr_so_o         (wbr_so[s]),
        .wbr_shift_i      (wbr_shift),
        .wbr_capture_in_i (wbr_capture_in),
        .wbr_capture_out_i(wbr_capture_out)
    );

    kz_slot_sram #(
        .CFG(CFGS[s])
    ) u_sram (
        .clk_i  (clk),
        .req_i  (mem_req[s]),
        .rdata_o(mem_rdata[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int unsigned passed;
  int unsigned failed;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      if (failed < MAX_REPORT) $display("slot: %0t: %s", $time, what);
      failed++;
    end
  endfunction

  // Expected fail bit and syndrome per issued op, aligned to the fail register
  logic [FAIL_CYCLES-1:0]                 expect_fail;
  logic [FAIL_CYCLES-1:0][KZ_TDATA_W-1:0] expect_syndrome;
  logic                                   next_fail;
  logic [ KZ_TDATA_W-1:0]                 next_syndrome;
  logic [ KZ_TDATA_W-1:0]                 pushed          [$];
  logic                                   record_q;

  always @(posedge clk) begin
    expect_fail     <= {expect_fail[FAIL_CYCLES-2:0], next_fail};
    expect_syndrome <= {expect_syndrome[FAIL_CYCLES-2:0], next_syndrome};
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        check(fail[s] === expect_fail[FAIL_CYCLES-1], $sformatf(
              "slot %0d fail %b, expected %b", s, fail[s], expect_fail[FAIL_CYCLES-1]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference memory and march
  // ---------------------------------------------------------------------------
  logic [KZ_TDATA_W-1:0] shadow[DEPTH];

  function automatic logic [KZ_TDATA_W-1:0] lane_word(input logic [1:0] pol);
    logic [KZ_TDATA_W-1:0] word = '0;
    for (int unsigned b = 0; b < TEST_W; b++) word[b] = pol[(b/KZ_LANE_W)%2];
    return word;
  endfunction

  function automatic logic [KZ_TDATA_W-1:0] lane_mask(input kz_lanes_e lanes);
    logic [KZ_TDATA_W-1:0] mask = '0;
    for (int unsigned b = 0; b < TEST_W; b++) begin
      int unsigned odd = (b / KZ_LANE_W) % 2;
      mask[b] = (lanes == KZ_LANES_EVEN) ? (odd == 0) : (lanes == KZ_LANES_ODD) ? (odd == 1) : 1'b1;
    end
    return mask;
  endfunction

  // One element over every word, solid background, fast column, up. testing is
  // high exactly while the element's ops are on the bus.
  task automatic element(input kz_op_t template);
    logic        [KZ_TDATA_W-1:0] visible;
    int unsigned                  accesses[NUM_SLOTS];
    visible     = KZ_TDATA_W'((77'd1 << (run_cfg.raw ? TEST_W : WIDTH)) - 77'd1);
    accesses[0] = g_slot[0].u_sram.accesses;
    accesses[1] = g_slot[1].u_sram.accesses;
    for (int unsigned k = 0; k < DEPTH; k++) begin
      @(negedge clk);
      testing  = 1'b1;
      op       = template;
      op.valid = 1'b1;
      op.bg    = KZ_BGI_SOLID;
      op.step  = KZ_STEP_W'(k);
      if (op.write) begin
        logic [KZ_TDATA_W-1:0] mask = lane_mask(op.lanes) & visible;
        shadow[k]     = (shadow[k] & ~mask) | (lane_word(op.pol) & mask);
        next_fail     = 1'b0;
        next_syndrome = '0;
      end else begin
        logic [KZ_TDATA_W-1:0] word = shadow[k];
        if (k == STUCK_ADDR) word[STUCK_BIT] = 1'b1;
        if (k == SPARE_ADDR) word[SPARE_BIT] = 1'b0;
        next_syndrome = (word ^ lane_word(op.pol)) & visible;
        next_fail     = (next_syndrome != '0);
        if (next_fail && run_cfg.record_en) pushed.push_back(next_syndrome);
      end
    end
    @(negedge clk);
    testing       = 1'b0;
    op            = '0;
    next_fail     = 1'b0;
    next_syndrome = '0;
    repeat (KZ_CMP_CYCLE) @(negedge clk);
    accesses[0] = g_slot[0].u_sram.accesses - accesses[0];
    accesses[1] = g_slot[1].u_sram.accesses - accesses[1];
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      check(accesses[s] == DEPTH, $sformatf(
            "slot %0d made %0d memory accesses for %0d ops", s, accesses[s], DEPTH));
    end
  endtask

  function automatic kz_op_t write_op(input bit value, input kz_lanes_e lanes);
    kz_op_t result = '0;
    result.write = 1'b1;
    result.pol   = {value, value};
    result.lanes = lanes;
    return result;
  endfunction

  function automatic kz_op_t read_op(input bit even, input bit odd);
    kz_op_t result = '0;
    result.pol = {odd, even};
    return result;
  endfunction

  // Pop every pushed syndrome, one grant every other cycle
  task automatic drain();
    while (pushed.size() > 0) begin
      logic [KZ_TDATA_W-1:0] wanted = pushed.pop_front();
      @(negedge clk);
      grant = 1'b1;
      @(negedge clk);
      grant = 1'b0;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        check(syndrome[s] === wanted, $sformatf(
              "slot %0d syndrome %h, expected %h", s, syndrome[s], wanted));
      end
      @(negedge clk);
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        check(syndrome[s] === '0, $sformatf("slot %0d syndrome %h without grant", s, syndrome[s]));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Functional and locked checks
  // ---------------------------------------------------------------------------
  function automatic kz_mem_req_t functional_pins(input kz_sys_req_t req);
    kz_mem_req_t pins = '0;
    pins.ce = req.ce;
    pins.we = req.we;
    for (int unsigned i = 0; i < 8; i++) pins.addr[i] = req.addr[i];
    for (int unsigned b = 0; b < WIDTH; b++) begin
      pins.wdata[b] = req.wdata[b];
      pins.wmask[b] = req.wmask[b];
    end
    return pins;
  endfunction

  task automatic random_system(input int unsigned cycles, input bit locked);
    repeat (cycles) begin
      @(negedge clk);
      sys_req     = kz_sys_req_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      wbr_si          = 1'($urandom);
      wbr_shift       = 1'($urandom);
      wbr_capture_in  = 1'($urandom);
      wbr_capture_out = 1'($urandom);
      #1;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (locked) begin
          check(!mem_req[s].ce && !mem_req[s].we && lock[s] && sys_rdata[s] == '0, $sformatf(
                "slot %0d not locked", s));
        end else begin
          check(mem_req[s] === functional_pins(sys_req) && !lock[s], $sformatf(
                "slot %0d pins %h, expected %h", s, mem_req[s], functional_pins(sys_req)));
          check(sys_rdata[s] === KZ_DATA_W'(mem_rdata[s][WIDTH-1:0]), $sformatf(
                "slot %0d read data %h", s, sys_rdata[s]));
        end
      end
    end
    wbr_shift       = 1'b0;
    wbr_capture_in  = 1'b0;
    wbr_capture_out = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Boundary register in the serial modes
  // ---------------------------------------------------------------------------
  typedef logic [SEG_LENGTH-1:0] segment_t;

  function automatic int unsigned sram_accesses(input int unsigned slot);
    return (slot == 0) ? g_slot[0].u_sram.accesses : g_slot[1].u_sram.accesses;
  endfunction

  // Optional capture, then one full shift. Both slots take the same bits.
  task automatic wbr_scan(input segment_t data_in, output segment_t data_out[NUM_SLOTS],
                          input bit capture_in, input bit capture_out);
    if (capture_in || capture_out) begin
      @(negedge clk);
      wbr_capture_in  = capture_in;
      wbr_capture_out = capture_out;
      @(negedge clk);
      wbr_capture_in  = 1'b0;
      wbr_capture_out = 1'b0;
    end
    for (int unsigned i = 0; i < SEG_LENGTH; i++) begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) data_out[s][i] = wbr_so[s];
      wbr_si    = data_in[i];
      wbr_shift = 1'b1;
      @(negedge clk);
    end
    wbr_shift = 1'b0;
    wbr_si    = 1'b0;
  endtask

  function automatic segment_t request_bits(input kz_mem_req_t req);
    segment_t bits = '0;
    bits[0] = req.ce;
    bits[1] = req.we;
    for (int unsigned i = 0; i < ADDR_BITS; i++) bits[2+i] = req.addr[i];
    for (int unsigned b = 0; b < TEST_W; b++) begin
      bits[SEG_WDATA+b] = req.wdata[b];
      bits[SEG_WMASK+b] = req.wmask[b];
    end
    bits[SEG_SPARE] = req.spare_row;
    bits[SEG_RAW]   = req.raw;
    return bits;
  endfunction

  function automatic kz_mem_req_t cell_pins(input segment_t bits);
    kz_mem_req_t pins = '0;
    for (int unsigned i = 0; i < ADDR_BITS; i++) pins.addr[i] = bits[2+i];
    for (int unsigned b = 0; b < TEST_W; b++) begin
      pins.wdata[b] = bits[SEG_WDATA+b];
      pins.wmask[b] = bits[SEG_WMASK+b];
    end
    pins.spare_row = bits[SEG_SPARE];
    pins.raw       = bits[SEG_RAW];
    return pins;
  endfunction

  function automatic segment_t random_segment();
    segment_t bits;
    for (int unsigned i = 0; i < SEG_LENGTH; i += 32) bits[i+:32] = $urandom;
    return bits;
  endfunction

  // Output cells drive the system read data, CE and WE stay low, and the
  // input cells capture the system request.
  task automatic extest();
    segment_t    shifted;
    segment_t    seen[NUM_SLOTS];
    segment_t    expected;
    kz_sys_req_t req;
    int unsigned accesses[NUM_SLOTS];
    foreach (accesses[s]) accesses[s] = sram_accesses(s);

    @(negedge clk);
    wbr_serial = 1'b1;
    wbr_ring   = 1'b0;
    for (int round = 0; round < 4; round++) begin
      shifted = random_segment();
      req     = kz_sys_req_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      sys_req = req;
      wbr_scan(shifted, seen, 1'b0, 1'b0);
      #1;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        check(lock[s] && !mem_req[s].ce && !mem_req[s].we, $sformatf(
              "slot %0d EXTEST lock %b ce %b we %b", s, lock[s], mem_req[s].ce, mem_req[s].we));
        check(mem_req[s] == cell_pins(shifted), $sformatf(
              "slot %0d EXTEST pins %h, expected %h", s, mem_req[s], cell_pins(shifted)));
        check(sys_rdata[s] == KZ_DATA_W'(shifted[SEG_RDATA+:WIDTH]), $sformatf(
              "slot %0d EXTEST read data %h", s, sys_rdata[s]));
      end

      // Capture, then shift out
      expected                            = request_bits(functional_pins(req));
      expected[SEG_LENGTH-1:SEG_RDATA]    = shifted[SEG_LENGTH-1:SEG_RDATA];
      wbr_scan('0, seen, 1'b1, 1'b0);
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        check(seen[s] == expected, $sformatf(
              "slot %0d EXTEST capture %h, expected %h", s, seen[s], expected));
      end
    end
    foreach (accesses[s]) begin
      check(sram_accesses(s) == accesses[s], $sformatf("slot %0d memory accessed in EXTEST", s));
    end
    sys_req = '0;
  endtask

  // One access per access pulse with the pins held in the input cells
  task automatic ring_access(input kz_mem_req_t req, output segment_t seen[NUM_SLOTS]);
    int unsigned accesses[NUM_SLOTS];
    foreach (accesses[s]) accesses[s] = sram_accesses(s);
    wbr_scan(request_bits(req), seen, 1'b0, 1'b0);
    foreach (accesses[s]) begin
      check(sram_accesses(s) == accesses[s], $sformatf("slot %0d accessed while shifting", s));
    end
    @(negedge clk);
    wbr_access = 1'b1;
    @(negedge clk);
    wbr_access = 1'b0;
    repeat (3) @(negedge clk);
    foreach (accesses[s]) begin
      check(sram_accesses(s) == accesses[s] + (req.ce ? 1 : 0), $sformatf(
            "slot %0d made %0d accesses for one pulse", s, sram_accesses(s) - accesses[s]));
    end
    wbr_scan('0, seen, 1'b0, 1'b1);
  endtask

  task automatic ring();
    kz_mem_req_t           req;
    segment_t              seen[NUM_SLOTS];
    logic [KZ_TDATA_W-1:0] data;

    @(negedge clk);
    wbr_serial = 1'b1;
    wbr_ring   = 1'b1;
    data       = KZ_TDATA_W'({$urandom, $urandom, $urandom}) & ((KZ_TDATA_W'(1) << TEST_W) - 1);

    // Raw write, then raw and normal reads of the same word
    req       = '0;
    req.ce    = 1'b1;
    req.we    = 1'b1;
    req.raw   = 1'b1;
    req.addr  = KZ_ADDR_W'(RING_ADDR);
    req.wdata = data;
    req.wmask = '1;
    ring_access(req, seen);
    req.we    = 1'b0;
    req.wdata = '0;
    ring_access(req, seen);
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      check(!lock[s] == 1'b0, $sformatf("slot %0d not locked in ring test", s));
      check(seen[s][SEG_RDATA+:TEST_W] == data[TEST_W-1:0], $sformatf(
            "slot %0d ring read %h, expected %h", s, seen[s][SEG_RDATA+:TEST_W], data));
    end
    req.raw = 1'b0;
    ring_access(req, seen);
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      check(seen[s][SEG_RDATA+:TEST_W] == TEST_W'(data[WIDTH-1:0]), $sformatf(
            "slot %0d ring read without raw %h", s, seen[s][SEG_RDATA+:TEST_W]));
    end

    // A CE cell of 0 gives no access
    req.ce = 1'b0;
    req.we = 1'b1;
    ring_access(req, seen);
    shadow[RING_ADDR] = data;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    passed        = 0;
    failed        = 0;
    rst_n         = 1'b0;
    op            = '0;
    run_cfg       = '0;
    flush         = 1'b0;
    grant         = 1'b0;
    owned         = 1'b0;
    testing       = 1'b0;
    sys_req       = '0;
    wbr_serial      = 1'b0;
    wbr_ring        = 1'b0;
    wbr_access      = 1'b0;
    wbr_si          = 1'b0;
    wbr_shift       = 1'b0;
    wbr_capture_in  = 1'b0;
    wbr_capture_out = 1'b0;
    next_fail     = 1'b0;
    next_syndrome = '0;
    foreach (shadow[a]) shadow[a] = '0;
    #1;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      check(!mem_req[s].ce && lock[s], $sformatf("slot %0d active in reset", s));
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Functional mode with the serial controls toggling
    random_system(300, 1'b0);

    // Reset mid-cycle turns CE and WE off at once
    @(negedge clk);
    sys_req.ce = 1'b1;
    sys_req.we = 1'b1;
    #2;
    rst_n = 1'b0;
    #1;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      check(!mem_req[s].ce && !mem_req[s].we && lock[s], $sformatf(
            "slot %0d CE or WE after reset", s));
    end
    @(negedge clk);
    rst_n = 1'b1;
    random_system(20, 1'b0);

    // Cells that captured an access must not replay it when the slot is taken
    @(negedge clk);
    sys_req.ce     = 1'b1;
    sys_req.we     = 1'b1;
    wbr_capture_in = 1'b1;
    @(negedge clk);
    wbr_capture_in = 1'b0;
    owned          = 1'b1;
    #1;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      check(!mem_req[s].ce && !mem_req[s].we && lock[s], $sformatf(
            "slot %0d replays a captured access", s));
    end

    // Locked
    random_system(100, 1'b1);
    sys_req                                            = '0;

    // Parallel test in raw mode with record on
    g_slot[0].u_sram.stuck_one[STUCK_ADDR][STUCK_BIT]  = 1'b1;
    g_slot[1].u_sram.stuck_one[STUCK_ADDR][STUCK_BIT]  = 1'b1;
    g_slot[0].u_sram.stuck_zero[SPARE_ADDR][SPARE_BIT] = 1'b1;
    g_slot[1].u_sram.stuck_zero[SPARE_ADDR][SPARE_BIT] = 1'b1;

    @(negedge clk);
    run_cfg.raw       = 1'b1;
    run_cfg.record_en = 1'b1;
    flush             = 1'b1;
    @(negedge clk);
    flush = 1'b0;

    element(write_op(1'b0, KZ_LANES_ALL));
    element(read_op(1'b0, 1'b0));
    element(write_op(1'b1, KZ_LANES_ALL));
    element(read_op(1'b1, 1'b1));
    element(write_op(1'b0, KZ_LANES_EVEN));
    element(read_op(1'b0, 1'b1));
    drain();

    // Record off pushes nothing, and a flush empties the buffer
    run_cfg.record_en = 1'b0;
    element(read_op(1'b0, 1'b1));
    run_cfg.record_en = 1'b1;
    element(read_op(1'b0, 1'b1));
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    pushed.delete();
    element(write_op(1'b1, KZ_LANES_ALL));
    element(read_op(1'b1, 1'b1));
    drain();

    // Without raw the spare-column bits are neither written nor compared
    run_cfg.raw = 1'b0;
    element(write_op(1'b1, KZ_LANES_ALL));
    element(read_op(1'b1, 1'b1));
    drain();

    // Locked after the test, then back to function
    random_system(20, 1'b1);
    owned = 1'b0;
    random_system(20, 1'b0);

    // Serial modes, then back to function
    extest();
    ring();
    @(negedge clk);
    wbr_serial = 1'b0;
    wbr_ring   = 1'b0;
    random_system(20, 1'b0);

    $display("slot: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "slot: mismatches found");
    end
    $finish;
  end

endmodule
