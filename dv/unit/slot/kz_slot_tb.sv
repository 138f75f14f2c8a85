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

  // Transparent runs, slots 0 and 1 and the short slot
  localparam int unsigned TM_SLOTS     = 3;
  localparam int unsigned SHORT        = 2;
  localparam int unsigned BUBBLES      = 4;
  localparam int unsigned PASS_GAP     = 6;
  localparam int unsigned MISR_MAX_W   = 72;
  localparam int unsigned IDLE_MARGIN  = 8;
  localparam int unsigned CORRUPT_ADDR = 100;
  localparam int unsigned CORRUPT_BIT  = 37;
  // verilog_format: on

  // Multi-port slots: 2RW, 1R1W, 2R1W and 2R2W, each checked against its own
  // model
  localparam int unsigned NUM_KINDS = 4;

  //                                               log2 width mux lat Rs Cs wt scramble
  localparam kz_mem_cfg_t [NUM_KINDS-1:0] KIND_CFGS = '{
      0: kz_ports(kz_mem(7, 16, 2, 1, 1, 1, 1, KZ_SCRAMBLE_SWAP), 2, 0, 0),
      1: kz_ports(kz_mem(8, 8, 2, 2, 2, 0, 1, KZ_SCRAMBLE_FOLD), 0, 1, 1),
      2: kz_ports(kz_mem(6, 16, 1, 1, 0, 0, 1, KZ_SCRAMBLE_NONE), 0, 1, 2),
      3: kz_ports(kz_mem(6, 8, 0, 2, 0, 0, 1, KZ_SCRAMBLE_NONE), 0, 2, 2)
  };

  localparam string KIND_NAMES[NUM_KINDS] = '{"2RW", "1R1W", "2R1W", "2R2W"};

  // The short slot is 40 bits wide, which makes its MISR as wide as the word.
  // It is half as deep as the session and idles through the second half of
  // every element.
  localparam kz_mem_cfg_t SHORT_CFG = kz_mem(7, 40, 1, 2, 1, 1, 1, KZ_SCRAMBLE_SWAP);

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
  logic        [NUM_SLOTS-1:0]                 verdict;

  logic                                        tm_checking;
  logic        [KZ_TDATA_W-1:0]                spare_noise;
  logic        [KZ_TDATA_W-1:0]                short_spare_noise;
  logic                                        short_fail;
  logic        [KZ_TDATA_W-1:0]                short_syndrome;
  logic                                        short_verdict;
  kz_mem_req_t                                 short_req;
  logic        [KZ_TDATA_W-1:0]                short_rdata;

  // Ports 1 to 3, which a single-port memory lacks
  kz_sys_req_t      [KZ_PORTS_MAX-1:1]                                 sys_port_req;
  logic             [KZ_PORTS_MAX-1:1][KZ_TDATA_W-1:0]                 port_noise;
  logic             [   TM_SLOTS-1:0]                                  comp_fail;
  logic             [   TM_SLOTS-1:0]                                  ring_conflict;
  logic             [   TM_SLOTS-1:0][KZ_PORTS_MAX-1:1][KZ_DATA_W-1:0] sys_port_rdata;
  kz_mem_port_req_t [   TM_SLOTS-1:0][KZ_PORTS_MAX-1:1]                mem_port_req;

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
        .comp_fail_o      (comp_fail[s]),
        .syndrome_o       (syndrome[s]),
        .verdict_o        (verdict[s]),
        .ready_i          (rst_n),
        .owned_i          (owned),
        .testing_i        (testing),
        .sys_req_i        (sys_req),
        .sys_rdata_o      (sys_rdata[s]),
        .sys_port_req_i   (sys_port_req),
        .sys_port_rdata_o (sys_port_rdata[s]),
        .lock_o           (lock[s]),
        .mem_req_o        (mem_req[s]),
        .mem_rdata_i      (mem_rdata[s] | spare_noise),
        .mem_port_req_o   (mem_port_req[s]),
        .mem_port_rdata_i (port_noise),
        .wbr_clk_i        (clk),
        .wbr_serial_i     (wbr_serial),
        .wbr_ring_i       (wbr_ring),
        .wbr_access_i     (wbr_access),
        .wbr_si_i         (wbr_si),
        .wbr_so_o         (wbr_so[s]),
        .wbr_shift_i      (wbr_shift),
        .wbr_capture_in_i (wbr_capture_in),
        .wbr_capture_out_i(wbr_capture_out),
        .ring_conflict_o  (ring_conflict[s])
    );

    kz_slot_sram #(
        .CFG(CFGS[s])
    ) u_sram (
        .clk_i  (clk),
        .req_i  (mem_req[s]),
        .rdata_o(mem_rdata[s])
    );
  end

  // Its fail buffer stays empty, and it is never granted
  kz_slot #(
      .CFG(SHORT_CFG)
  ) u_short (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .op_i             (op),
      .run_cfg_i        (run_cfg),
      .flush_i          (flush),
      .grant_i          (1'b0),
      .fail_o           (short_fail),
      .comp_fail_o      (comp_fail[SHORT]),
      .syndrome_o       (short_syndrome),
      .verdict_o        (short_verdict),
      .ready_i          (rst_n),
      .owned_i          (owned),
      .testing_i        (testing),
      .sys_req_i        (sys_req),
      .sys_rdata_o      (),
      .sys_port_req_i   (sys_port_req),
      .sys_port_rdata_o (sys_port_rdata[SHORT]),
      .lock_o           (),
      .mem_req_o        (short_req),
      .mem_rdata_i      (short_rdata | short_spare_noise),
      .mem_port_req_o   (mem_port_req[SHORT]),
      .mem_port_rdata_i (port_noise),
      .bira_ctl_i       ('0),
      .segment_i        ('0),
      .bira_sol_o       (),
      .rom_tested_o     (),
      .rom_failed_o     (),
      .rom_sig_o        (),
      .wbr_clk_i        (clk),
      .wbr_serial_i     (wbr_serial),
      .wbr_ring_i       (wbr_ring),
      .wbr_access_i     (wbr_access),
      .wbr_si_i         (wbr_si),
      .wbr_so_o         (),
      .wbr_shift_i      (wbr_shift),
      .wbr_capture_in_i (wbr_capture_in),
      .wbr_capture_out_i(wbr_capture_out),
      .ring_conflict_o  (ring_conflict[SHORT])
  );

  kz_slot_sram #(
      .CFG(SHORT_CFG)
  ) u_short_sram (
      .clk_i  (clk),
      .req_i  (short_req),
      .rdata_o(short_rdata)
  );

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

  // A single-port slot drives every bit of ports 1 to 3 to zero and never
  // fails a companion or refuses a ring access
  always @(negedge clk) begin
    if (rst_n) begin
      for (int unsigned s = 0; s < TM_SLOTS; s++) begin
        check(mem_port_req[s] == '0 && sys_port_rdata[s] == '0, $sformatf(
              "slot %0d drives a port it lacks", s));
        check(!comp_fail[s] && !ring_conflict[s], $sformatf(
              "slot %0d companion fail %b ring conflict %b", s, comp_fail[s], ring_conflict[s]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Multi-port slots
  // ---------------------------------------------------------------------------
  logic        [NUM_KINDS-1:0] kind_done;
  int unsigned                 kind_passed[NUM_KINDS];
  int unsigned                 kind_failed[NUM_KINDS];

  for (genvar k = 0; k < NUM_KINDS; k++) begin : g_kind
    kz_slot_ports_check #(
        .CFG  (KIND_CFGS[k]),
        .LABEL(KIND_NAMES[k])
    ) u_check (
        .clk_i   (clk),
        .done_o  (kind_done[k]),
        .passed_o(kind_passed[k]),
        .failed_o(kind_failed[k])
    );
  end

  // ROM slots: the 64-word example of the specification at latency 1, and a
  // 40-bit ROM at latency 2 with a scramble that must not touch its addresses
  localparam int unsigned NUM_ROMS = 2;

  //                                             log2 width mux lat wt scramble
  localparam kz_mem_cfg_t [NUM_ROMS-1:0] ROM_CFGS = '{
      0: kz_rom(6, 8, 0, 1, 1, KZ_SCRAMBLE_NONE),
      1: kz_rom(7, 40, 1, 2, 2, KZ_SCRAMBLE_SWAP)
  };

  localparam string ROM_NAMES[NUM_ROMS] = '{"ROM 64x8", "ROM 128x40"};

  logic        [NUM_ROMS-1:0] rom_done;
  int unsigned                rom_passed[NUM_ROMS];
  int unsigned                rom_failed[NUM_ROMS];

  for (genvar r = 0; r < NUM_ROMS; r++) begin : g_rom
    kz_slot_rom_check #(
        .CFG  (ROM_CFGS[r]),
        .LABEL(ROM_NAMES[r]),
        .IMAGE(r)
    ) u_check (
        .clk_i   (clk),
        .done_o  (rom_done[r]),
        .passed_o(rom_passed[r]),
        .failed_o(rom_failed[r])
    );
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
      sys_req = kz_sys_req_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      for (int unsigned p = 1; p < KZ_PORTS_MAX; p++) begin
        sys_port_req[p] = kz_sys_req_t'({$urandom, $urandom, $urandom, $urandom, $urandom,
                                          $urandom});
        port_noise[p]   = KZ_TDATA_W'({$urandom, $urandom, $urandom});
      end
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

    @(negedge clk);
    wbr_serial = 1'b1;
    wbr_ring   = 1'b0;
    foreach (accesses[s]) accesses[s] = sram_accesses(s);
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
  // Transparent runs, reference model
  // ---------------------------------------------------------------------------
  // Written from the rules for transparent marches: the base word of an
  // element's first read, writes through the base word and one MISR per memory
  // with the polynomial of its width.
  typedef struct packed {
    logic       write;
    logic [1:0] pol;
    kz_lanes_e  lanes;
  } march_op_t;

  typedef struct packed {
    logic                            down;
    logic [2:0]                      count;
    march_op_t [KZ_OPS_PER_ELEM-1:0] ops;
  } march_elem_t;

  typedef struct packed {
    logic                  valid;
    logic [1:0]            slot;
    logic [2:0]            elem;
    logic [KZ_STEP_W-1:0]  step;
    logic [2:0]            op;
    logic [KZ_TDATA_W-1:0] flip;
  } read_flip_t;

  typedef struct packed {
    logic [KZ_ADDR_W-1:0]  addr;
    logic [KZ_TDATA_W-1:0] data;
    logic [KZ_TDATA_W-1:0] mask;
  } pin_write_t;

  typedef struct packed {
    logic                                valid;
    logic [TM_SLOTS-1:0]                 verdict;
    logic [TM_SLOTS-1:0][MISR_MAX_W-1:0] misr;
    logic [TM_SLOTS-1:0][MISR_MAX_W-1:0] predicted;
  } pass_close_t;

  // Geometry of each slot
  int unsigned           tm_width        [TM_SLOTS];
  int unsigned           tm_test_w       [TM_SLOTS];
  int unsigned           tm_depth        [TM_SLOTS];
  int unsigned           tm_misr_w       [TM_SLOTS];
  logic [MISR_MAX_W-1:0] tm_poly         [TM_SLOTS];

  // Model state
  logic [KZ_TDATA_W-1:0] model_content   [TM_SLOTS][DEPTH];
  logic [KZ_TDATA_W-1:0] model_stuck_one [TM_SLOTS][DEPTH];
  logic [KZ_TDATA_W-1:0] model_stuck_zero[TM_SLOTS][DEPTH];
  logic [KZ_TDATA_W-1:0] model_base      [TM_SLOTS];
  logic [MISR_MAX_W-1:0] model_misr      [TM_SLOTS];
  logic [MISR_MAX_W-1:0] model_predicted [TM_SLOTS];
  int unsigned           model_accesses  [TM_SLOTS];
  logic [KZ_TDATA_W-1:0] model_flip      [TM_SLOTS];
  pin_write_t            expected_writes [TM_SLOTS][$];

  // x^32 + x^22 + x^2 + x + 1 and x^40 + x^35 + x^2 + x + 1
  function automatic logic [MISR_MAX_W-1:0] spec_poly(input int unsigned width);
    case (width)
      32:      return (MISR_MAX_W'(1) << 22) | MISR_MAX_W'(7);
      40:      return (MISR_MAX_W'(1) << 35) | MISR_MAX_W'(7);
      default: $fatal(1, "slot: no polynomial for width %0d in the bench", width);
    endcase
    return '0;
  endfunction

  function automatic logic [MISR_MAX_W-1:0] misr_step(input int unsigned slot,
                                                      input logic [MISR_MAX_W-1:0] state,
                                                      input logic [KZ_TDATA_W-1:0] word);
    int unsigned           width = tm_misr_w[slot];
    logic [MISR_MAX_W-1:0] keep = MISR_MAX_W'((73'd1 << width) - 73'd1);
    logic [MISR_MAX_W-1:0] next = (state << 1) & keep;
    if (state[width-1]) next ^= tm_poly[slot];
    return next ^ MISR_MAX_W'(word & ones(tm_width[slot]));
  endfunction

  function automatic logic [KZ_TDATA_W-1:0] ones(input int unsigned bits);
    return KZ_TDATA_W'((77'd1 << bits) - 77'd1);
  endfunction

  function automatic logic [KZ_TDATA_W-1:0] lane_value(input logic [1:0] pol,
                                                       input int unsigned bits);
    logic [KZ_TDATA_W-1:0] word = '0;
    for (int unsigned b = 0; b < bits; b++) word[b] = pol[(b/KZ_LANE_W)%2];
    return word;
  endfunction

  function automatic logic [KZ_TDATA_W-1:0] lane_select(input kz_lanes_e lanes,
                                                        input int unsigned bits);
    logic [KZ_TDATA_W-1:0] mask = '0;
    for (int unsigned b = 0; b < bits; b++) begin
      int unsigned odd = (b / KZ_LANE_W) % 2;
      mask[b] = (lanes == KZ_LANES_EVEN) ? (odd == 0) : (lanes == KZ_LANES_ODD) ? (odd == 1) : 1'b1;
    end
    return mask;
  endfunction

  function automatic logic [KZ_TDATA_W-1:0] model_read(input int unsigned slot,
                                                       input int unsigned addr);
    logic [KZ_TDATA_W-1:0] word = model_content[slot][addr];
    word = (word | model_stuck_one[slot][addr]) & ~model_stuck_zero[slot][addr];
    return word & ones(tm_width[slot]);
  endfunction

  // One issued op at every memory that reaches that step
  function automatic void model_op(input march_op_t mop, input bit down, input int unsigned step,
                                   input bit first, input kz_pass_e pass);
    for (int unsigned s = 0; s < TM_SLOTS; s++) begin
      int unsigned           addr;
      logic [KZ_TDATA_W-1:0] word;
      logic [KZ_TDATA_W-1:0] restored;
      logic [KZ_TDATA_W-1:0] visible;
      pin_write_t            write;
      if (step >= tm_depth[s]) continue;
      addr = down ? tm_depth[s] - 1 - step : step;
      model_accesses[s]++;
      if (!mop.write) begin
        word     = model_read(s, addr) ^ model_flip[s];
        restored = (word ^ lane_value(mop.pol, tm_width[s])) & ones(tm_width[s]);
        if (first) model_base[s] = restored;
        model_misr[s] = misr_step(s, model_misr[s], (pass == KZ_PASS_PREDICT) ? restored : word);
      end else begin
        write.addr = KZ_ADDR_W'(addr);
        write.data = (model_base[s] ^ lane_value(mop.pol, tm_test_w[s])) & ones(tm_test_w[s]);
        write.mask = lane_select(mop.lanes, tm_test_w[s]);
        expected_writes[s].push_back(write);
        visible                = write.mask & ones(tm_width[s]);
        model_content[s][addr] = (model_content[s][addr] & ~visible) | (write.data & visible);
      end
    end
  endfunction

  function automatic pass_close_t model_close(input kz_pass_e pass);
    pass_close_t close = '0;
    close.valid = 1'b1;
    for (int unsigned s = 0; s < TM_SLOTS; s++) begin
      close.misr[s] = model_misr[s];
      if (pass == KZ_PASS_PREDICT) begin
        model_predicted[s] = model_misr[s];
      end else begin
        close.verdict[s] = (model_misr[s] != model_predicted[s]);
      end
      close.predicted[s] = model_predicted[s];
      model_misr[s]      = '0;
    end
    return close;
  endfunction

  // ---------------------------------------------------------------------------
  // Transparent runs, access to the memories and collars
  // ---------------------------------------------------------------------------
  function automatic logic [KZ_TDATA_W-1:0] memory_word(input int unsigned slot,
                                                        input int unsigned addr);
    case (slot)
      0:       return g_slot[0].u_sram.main_array[addr];
      1:       return g_slot[1].u_sram.main_array[addr];
      default: return u_short_sram.main_array[addr];
    endcase
  endfunction

  function automatic void memory_load(input int unsigned slot, input int unsigned addr,
                                      input logic [KZ_TDATA_W-1:0] word);
    case (slot)
      0:       g_slot[0].u_sram.main_array[addr] = word;
      1:       g_slot[1].u_sram.main_array[addr] = word;
      default: u_short_sram.main_array[addr] = word;
    endcase
    model_content[slot][addr] = word;
  endfunction

  function automatic void sram_stuck(input int unsigned slot, input int unsigned addr,
                                     input logic [KZ_TDATA_W-1:0] one,
                                     input logic [KZ_TDATA_W-1:0] zero);
    case (slot)
      0: begin
        g_slot[0].u_sram.stuck_one[addr]  = one;
        g_slot[0].u_sram.stuck_zero[addr] = zero;
      end
      1: begin
        g_slot[1].u_sram.stuck_one[addr]  = one;
        g_slot[1].u_sram.stuck_zero[addr] = zero;
      end
      default: begin
        u_short_sram.stuck_one[addr]  = one;
        u_short_sram.stuck_zero[addr] = zero;
      end
    endcase
  endfunction

  function automatic void memory_stuck(input int unsigned slot, input int unsigned addr,
                                       input logic [KZ_TDATA_W-1:0] one,
                                       input logic [KZ_TDATA_W-1:0] zero);
    sram_stuck(slot, addr, one, zero);
    model_stuck_one[slot][addr]  = one;
    model_stuck_zero[slot][addr] = zero;
  endfunction

  // The memory model only knows stuck-at cells, so one read is corrupted by
  // a cell stuck at the inverted value in exactly the cycle that the read
  // samples the array, two cycles after the op enters the slot.
  task automatic flip_read(input int unsigned slot, input int unsigned addr,
                           input logic [KZ_TDATA_W-1:0] flip);
    logic [KZ_TDATA_W-1:0] word = model_content[slot][addr];
    fork
      begin
        repeat (2) @(negedge clk);
        sram_stuck(slot, addr, flip & ~word, flip & word);
        @(negedge clk);
        sram_stuck(slot, addr, '0, '0);
      end
    join_none
  endtask

  function automatic int unsigned memory_accesses(input int unsigned slot);
    return (slot == SHORT) ? u_short_sram.accesses : sram_accesses(slot);
  endfunction

  function automatic logic [MISR_MAX_W-1:0] collar_misr(input int unsigned slot);
    case (slot)
      0:       return MISR_MAX_W'(g_slot[0].u_slot.u_collar.misr_q);
      1:       return MISR_MAX_W'(g_slot[1].u_slot.u_collar.misr_q);
      default: return MISR_MAX_W'(u_short.u_collar.misr_q);
    endcase
  endfunction

  function automatic logic [MISR_MAX_W-1:0] collar_predicted(input int unsigned slot);
    case (slot)
      0:       return MISR_MAX_W'(g_slot[0].u_slot.u_collar.predicted_q);
      1:       return MISR_MAX_W'(g_slot[1].u_slot.u_collar.predicted_q);
      default: return MISR_MAX_W'(u_short.u_collar.predicted_q);
    endcase
  endfunction

  function automatic int unsigned collar_pending(input int unsigned slot);
    case (slot)
      0:       return 32'(g_slot[0].u_slot.u_collar.count_q);
      1:       return 32'(g_slot[1].u_slot.u_collar.count_q);
      default: return 32'(u_short.u_collar.count_q);
    endcase
  endfunction

  function automatic logic [KZ_TDATA_W-1:0] collar_intake(input int unsigned slot);
    case (slot)
      0:       return g_slot[0].u_slot.cmp_syndrome;
      1:       return g_slot[1].u_slot.cmp_syndrome;
      default: return u_short.cmp_syndrome;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Transparent runs, monitors
  // ---------------------------------------------------------------------------
  // Pass ends travel beside the fail pipeline. The collar holds the final
  // signature one cycle before the verdict leaves it.
  kz_mem_req_t [TM_SLOTS-1:0]                 tm_pins;
  logic        [TM_SLOTS-1:0]                 tm_verdict;
  pass_close_t                                next_close;
  pass_close_t                                last_close;
  pass_close_t [FAIL_CYCLES-1:0]              close_q;

  // The spare-column read bits are high in transparent runs, and no signature
  // may take them up
  assign spare_noise       = tm_checking ? (ones(TEST_W) & ~ones(WIDTH)) : '0;
  assign short_spare_noise = tm_checking ? (ones(tm_test_w[SHORT]) & ~ones(tm_width[SHORT])) : '0;

  assign tm_pins    = {short_req, mem_req[1], mem_req[0]};
  assign tm_verdict = {short_verdict, verdict};

  always @(posedge clk) begin
    close_q <= {close_q[FAIL_CYCLES-2:0], next_close};
  end

  always @(negedge clk) begin
    if (rst_n) begin
      pass_close_t           signature;
      pass_close_t           verdict_stage;
      logic [MISR_MAX_W-1:0] state;
      logic [MISR_MAX_W-1:0] predicted;
      signature     = close_q[FAIL_CYCLES-2];
      verdict_stage = close_q[FAIL_CYCLES-1];
      check(!short_fail && short_syndrome == '0, "short slot fails");
      for (int unsigned s = 0; s < TM_SLOTS; s++) begin
        logic wanted;
        wanted = verdict_stage.valid && verdict_stage.verdict[s];
        check(tm_verdict[s] === wanted, $sformatf(
              "slot %0d verdict %b, expected %b", s, tm_verdict[s], wanted));
        state     = collar_misr(s);
        predicted = collar_predicted(s);
        if (signature.valid) begin
          check(state == signature.misr[s], $sformatf(
                "slot %0d signature %h at the pass end, expected %h", s, state, signature.misr[s]));
        end
        if (verdict_stage.valid) begin
          check(predicted == verdict_stage.predicted[s] && state == '0, $sformatf(
                "slot %0d predicted %h and MISR %h after the pass end", s, predicted, state));
        end
      end
    end
  end

  // Every write at the pins, with the base word applied
  always @(negedge clk) begin
    if (rst_n && tm_checking) begin
      for (int unsigned s = 0; s < TM_SLOTS; s++) begin
        if (tm_pins[s].we) begin
          if (expected_writes[s].size() == 0) begin
            check(1'b0, $sformatf(
                  "slot %0d writes %h at %h, none expected", s, tm_pins[s].wdata, tm_pins[s].addr));
          end else begin
            pin_write_t            wanted;
            logic [KZ_TDATA_W-1:0] keep;
            logic [KZ_TDATA_W-1:0] data;
            logic [KZ_TDATA_W-1:0] mask;
            wanted = expected_writes[s].pop_front();
            keep   = ones(tm_test_w[s]);
            data   = tm_pins[s].wdata & keep;
            mask   = tm_pins[s].wmask & keep;
            check(tm_pins[s].addr == wanted.addr && data == wanted.data && mask == wanted.mask,
                  $sformatf(
                  "slot %0d writes %h mask %h at %h, expected %h mask %h at %h",
                  s,
                  data,
                  mask,
                  tm_pins[s].addr,
                  wanted.data,
                  wanted.mask,
                  wanted.addr
                  ));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Transparent runs, op issue
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam march_op_t R0  = '{write: 1'b0, pol: 2'b00, lanes: KZ_LANES_ALL};
  localparam march_op_t R1  = '{write: 1'b0, pol: 2'b11, lanes: KZ_LANES_ALL};
  localparam march_op_t R10 = '{write: 1'b0, pol: 2'b01, lanes: KZ_LANES_ALL};
  localparam march_op_t W0  = '{write: 1'b1, pol: 2'b00, lanes: KZ_LANES_ALL};
  localparam march_op_t W1  = '{write: 1'b1, pol: 2'b11, lanes: KZ_LANES_ALL};
  localparam march_op_t W0E = '{write: 1'b1, pol: 2'b00, lanes: KZ_LANES_EVEN};
  localparam march_op_t W1E = '{write: 1'b1, pol: 2'b11, lanes: KZ_LANES_EVEN};
  localparam march_op_t W0O = '{write: 1'b1, pol: 2'b00, lanes: KZ_LANES_ODD};
  localparam march_op_t W1O = '{write: 1'b1, pol: 2'b11, lanes: KZ_LANES_ODD};
  // verilog_format: on

  function automatic march_elem_t march_elem(input bit down, input int unsigned count,
                                             input march_op_t op0, input march_op_t op1 = '0,
                                             input march_op_t op2 = '0, input march_op_t op3 = '0,
                                             input march_op_t op4 = '0, input march_op_t op5 = '0);
    march_elem_t result = '0;
    result.down  = down;
    result.count = 3'(count);
    result.ops   = {op5, op4, op3, op2, op1, op0};
    return result;
  endfunction

  // Element 0 of each march is left out, as in a transparent run
  function automatic void march_cminus(output march_elem_t march[$]);
    march = {};
    march.push_back(march_elem(1'b0, 2, R0, W1));
    march.push_back(march_elem(1'b0, 2, R1, W0));
    march.push_back(march_elem(1'b1, 2, R0, W1));
    march.push_back(march_elem(1'b1, 2, R1, W0));
    march.push_back(march_elem(1'b0, 1, R0));
  endfunction

  function automatic void march_byte_mask(output march_elem_t march[$]);
    march = {};
    march.push_back(march_elem(1'b0, 5, R0, W1E, R10, W1O, R1));
    march.push_back(march_elem(1'b1, 5, R1, W0O, R10, W0E, R0));
  endfunction

  function automatic void march_raw(output march_elem_t march[$]);
    march = {};
    march.push_back(march_elem(1'b0, 6, R0, W0, R0, R0, W1, R1));
    march.push_back(march_elem(1'b0, 6, R1, W1, R1, R1, W0, R0));
    march.push_back(march_elem(1'b1, 6, R0, W0, R0, R0, W1, R1));
    march.push_back(march_elem(1'b1, 6, R1, W1, R1, R1, W0, R0));
    march.push_back(march_elem(1'b0, 1, R0));
  endfunction

  task automatic tm_issue(input march_op_t mop, input bit down, input int unsigned step,
                          input bit first, input kz_pass_e pass);
    @(negedge clk);
    op          = '0;
    op.valid    = 1'b1;
    op.write    = mop.write;
    op.pol      = mop.pol;
    op.lanes    = mop.lanes;
    op.down     = down;
    op.bg       = KZ_BGI_SOLID;
    op.step     = KZ_STEP_W'(step);
    op.pass     = pass;
    op.first    = first;
    next_close  = '0;
    model_op(mop, down, step, first, pass);
  endtask

  task automatic tm_idle(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      op         = '0;
      next_close = '0;
    end
  endtask

  // The prediction pass issues the reads only, one per cycle. The test pass
  // issues every op and waits BUBBLES cycles after the first read of a step
  // in an element with a write. The pass end follows the last op.
  task automatic tm_pass(input march_elem_t march[$], input kz_pass_e pass,
                         input read_flip_t corrupt);
    int unsigned           accesses[TM_SLOTS];
    logic [MISR_MAX_W-1:0] idle_misr;
    foreach (accesses[s]) begin
      accesses[s]       = memory_accesses(s);
      model_accesses[s] = 0;
    end

    foreach (march[e]) begin
      march_elem_t current = march[e];
      bit          has_write = 1'b0;
      for (int unsigned j = 0; j < current.count; j++) has_write |= current.ops[j].write;

      for (int unsigned k = 0; k < DEPTH; k++) begin
        // The short memory idles here, so its MISR must hold
        if (k == tm_depth[SHORT] + IDLE_MARGIN) idle_misr = collar_misr(SHORT);
        for (int unsigned j = 0; j < current.count; j++) begin
          if (pass == KZ_PASS_PREDICT && current.ops[j].write) continue;
          if (corrupt.valid && corrupt.elem == 3'(e) && corrupt.step == KZ_STEP_W'(k)
              && corrupt.op == 3'(j)) begin
            int unsigned slot = 32'(corrupt.slot);
            int unsigned addr = current.down ? tm_depth[slot] - 1 - k : k;
            model_flip[slot] = corrupt.flip;
            tm_issue(current.ops[j], current.down, k, j == 0, pass);
            flip_read(slot, addr, corrupt.flip);
          end else begin
            tm_issue(current.ops[j], current.down, k, j == 0, pass);
          end
          foreach (model_flip[s]) model_flip[s] = '0;
          if (pass == KZ_PASS_TEST && j == 0 && has_write) tm_idle(BUBBLES);
        end
      end
      check(collar_misr(SHORT) == idle_misr, $sformatf(
            "short slot MISR moved from %h while idle", idle_misr));
    end

    @(negedge clk);
    op          = '0;
    op.pass     = pass;
    op.pass_end = 1'b1;
    next_close  = model_close(pass);
    last_close  = next_close;
    tm_idle(PASS_GAP - 2);

    foreach (accesses[s]) begin
      int unsigned made = memory_accesses(s) - accesses[s];
      check(made == model_accesses[s], $sformatf(
            "slot %0d made %0d accesses in a pass, expected %0d", s, made, model_accesses[s]));
    end
  endtask

  // Both passes of one session. With stuck set, a stuck-at-0 cell above bit 31
  // of the short memory appears for the test pass only, and flip corrupts one
  // read of the test pass.
  task automatic tm_session(input march_elem_t march[$], input bit stuck, input read_flip_t flip,
                            input logic [TM_SLOTS-1:0] verdicts);
    logic [KZ_TDATA_W-1:0] original[TM_SLOTS][DEPTH];
    for (int unsigned s = 0; s < TM_SLOTS; s++) begin
      for (int unsigned a = 0; a < tm_depth[s]; a++) original[s][a] = memory_word(s, a);
    end

    tm_pass(march, KZ_PASS_PREDICT, '0);
    if (stuck) memory_stuck(SHORT, CORRUPT_ADDR, '0, KZ_TDATA_W'(1) << CORRUPT_BIT);
    tm_pass(march, KZ_PASS_TEST, flip);
    if (stuck) memory_stuck(SHORT, CORRUPT_ADDR, '0, '0);

    for (int unsigned s = 0; s < TM_SLOTS; s++) begin
      int unsigned errors = 0;
      int unsigned restored = 0;
      check(last_close.verdict[s] == verdicts[s], $sformatf(
            "slot %0d model verdict %b, scenario %b", s, last_close.verdict[s], verdicts[s]));
      check(expected_writes[s].size() == 0, $sformatf(
            "slot %0d left %0d writes unissued", s, expected_writes[s].size()));
      check(collar_pending(s) == 0, $sformatf("slot %0d pushed into its fail buffer", s));
      for (int unsigned a = 0; a < tm_depth[s]; a++) begin
        if (memory_word(s, a) != model_content[s][a]) errors++;
        if (memory_word(s, a) == original[s][a]) restored++;
      end
      check(errors == 0, $sformatf("slot %0d holds %0d words unlike the model", s, errors));
      if (!verdicts[s]) begin
        check(restored == tm_depth[s], $sformatf(
              "slot %0d restored %0d of %0d words", s, restored, tm_depth[s]));
      end
    end
  endtask

  task automatic transparent_runs();
    march_elem_t           march[$];
    read_flip_t            flip;
    logic [KZ_TDATA_W-1:0] intake [TM_SLOTS];
    logic [KZ_TDATA_W-1:0] word;

    tm_width  = '{WIDTH, WIDTH, 32'(SHORT_CFG.width)};
    tm_test_w = '{TEST_W, TEST_W, 32'(SHORT_CFG.width) + 32'(SHORT_CFG.spare_cols)};
    tm_depth  = '{DEPTH, DEPTH, 1 << SHORT_CFG.depth_log2};
    for (int unsigned s = 0; s < TM_SLOTS; s++) begin
      tm_misr_w[s]       = (tm_width[s] > 32) ? tm_width[s] : 32;
      tm_poly[s]         = spec_poly(tm_misr_w[s]);
      model_base[s]      = '0;
      model_misr[s]      = '0;
      model_predicted[s] = '0;
      model_flip[s]      = '0;
      intake[s]          = collar_intake(s);
      for (int unsigned a = 0; a < tm_depth[s]; a++) begin
        memory_load(s, a, KZ_TDATA_W'({$urandom, $urandom, $urandom}) & ones(tm_test_w[s]));
        memory_stuck(s, a, '0, '0);
      end
    end

    // record_en is set, which a transparent start refuses, so that a stray
    // push into a fail buffer would show
    @(negedge clk);
    owned               = 1'b1;
    testing             = 1'b1;
    tm_checking         = 1'b1;
    run_cfg             = '0;
    run_cfg.transparent = 1'b1;
    run_cfg.record_en   = 1'b1;
    flush               = 1'b1;
    @(negedge clk);
    flush = 1'b0;

    // Fault-free March C-
    march_cminus(march);
    tm_session(march, 1'b0, '0, 3'b000);

    // Byte mask with a stuck-at-1 cell in slot 1 through both passes, and a
    // read of the short memory corrupted in the test pass
    word            = memory_word(1, STUCK_ADDR);
    word[STUCK_BIT] = 1'b0;
    memory_load(1, STUCK_ADDR, word);
    memory_stuck(1, STUCK_ADDR, KZ_TDATA_W'(1) << STUCK_BIT, '0);

    word              = memory_word(SHORT, CORRUPT_ADDR);
    word[CORRUPT_BIT] = 1'b1;
    memory_load(SHORT, CORRUPT_ADDR, word);
    march_byte_mask(march);
    tm_session(march, 1'b1, '0, 3'b110);
    memory_stuck(1, STUCK_ADDR, '0, '0);

    // Fault-free March RAW over the content the faults left
    march_raw(march);
    tm_session(march, 1'b0, '0, 3'b000);

    // March RAW with one read of slot 0 corrupted in the test pass, the third
    // op of its element and not a first read
    flip       = '0;
    flip.valid = 1'b1;
    flip.slot  = 2'd0;
    flip.elem  = 3'd0;
    flip.step  = KZ_STEP_W'(33);
    flip.op    = 3'd2;
    flip.flip  = KZ_TDATA_W'(1) << 5;
    tm_session(march, 1'b0, flip, 3'b001);

    tm_idle(FAIL_CYCLES);
    for (int unsigned s = 0; s < TM_SLOTS; s++) begin
      check(collar_intake(s) == intake[s], $sformatf("slot %0d analyzer intake moved", s));
    end
    tm_checking = 1'b0;
    testing     = 1'b0;
    run_cfg     = '0;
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
    sys_port_req  = '0;
    port_noise    = '0;
    wbr_serial      = 1'b0;
    wbr_ring        = 1'b0;
    wbr_access      = 1'b0;
    wbr_si          = 1'b0;
    wbr_shift       = 1'b0;
    wbr_capture_in  = 1'b0;
    wbr_capture_out = 1'b0;
    next_fail     = 1'b0;
    next_syndrome = '0;
    next_close    = '0;
    last_close    = '0;
    tm_checking   = 1'b0;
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

    // Transparent sessions, then a normal run whose writes must not take up
    // the base word that the last session left
    transparent_runs();
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      memory_stuck(s, STUCK_ADDR, KZ_TDATA_W'(1) << STUCK_BIT, '0);
      memory_stuck(s, SPARE_ADDR, '0, KZ_TDATA_W'(1) << SPARE_BIT);
    end
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    element(write_op(1'b1, KZ_LANES_ALL));
    element(read_op(1'b1, 1'b1));
    element(write_op(1'b0, KZ_LANES_ODD));
    element(read_op(1'b1, 1'b0));
    element(write_op(1'b0, KZ_LANES_EVEN));
    element(read_op(1'b0, 1'b0));
    owned = 1'b0;
    random_system(20, 1'b0);

    wait (kind_done == '1);
    for (int unsigned k = 0; k < NUM_KINDS; k++) begin
      passed += kind_passed[k];
      failed += kind_failed[k];
    end
    wait (rom_done == '1);
    for (int unsigned r = 0; r < NUM_ROMS; r++) begin
      passed += rom_passed[r];
      failed += rom_failed[r];
    end
    $display("slot: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "slot: mismatches found");
    end
    $finish;
  end

endmodule
