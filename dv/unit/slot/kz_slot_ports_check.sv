// =============================================================================
// kz_slot_ports_check.sv : one multi-port kz_slot with its model and checks
// =============================================================================

module kz_slot_ports_check
  import kz_pkg::*;
#(
    parameter kz_mem_cfg_t CFG   = KZ_DEFAULT_CFG[0],
    parameter string       LABEL = "ports"
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned PORTS_MAX   = KZ_PORTS_MAX;
  localparam int unsigned WIDTH       = 32'(CFG.width);
  localparam int unsigned TEST_W      = 32'(CFG.width) + 32'(CFG.spare_cols);
  localparam int unsigned ADDR_BITS   = 32'(CFG.depth_log2);
  localparam int unsigned DEPTH       = 1 << ADDR_BITS;
  localparam int unsigned COL_LOG2    = 32'(CFG.mux_log2);
  localparam int unsigned MUX         = 1 << COL_LOG2;
  localparam int unsigned ROW_LOG2    = ADDR_BITS - COL_LOG2;
  localparam int unsigned SPARE_ROWS  = 32'(CFG.spare_rows);
  localparam int unsigned RW_PORTS    = 32'(CFG.rw_ports);
  localparam int unsigned W_PORTS     = 32'(CFG.w_ports);
  localparam int unsigned R_PORTS     = 32'(CFG.r_ports);
  localparam int unsigned PORTS       = RW_PORTS + W_PORTS + R_PORTS;
  localparam int unsigned FAIL_CYCLES = KZ_CMP_CYCLE - KZ_BUS_STAGES;
  localparam int unsigned Q           = KZ_PENDING_DEPTH;
  localparam int unsigned MAX_REPORT  = 12;
  localparam int unsigned MAX_SEG     = 4 * (4 + KZ_ADDR_W + 3 * KZ_TDATA_W);
  localparam int unsigned SCAN_W      = MAX_SEG;

  // Fault sites: a stuck-at-1 cell seen by every port, and a data-out bit of
  // one port stuck at 1 at one word
  localparam int unsigned ARRAY_ADDR  = DEPTH / 2 + 3;
  localparam int unsigned ARRAY_BIT   = 0;
  localparam int unsigned PORT_ADDR   = 5;
  localparam int unsigned PORT_BIT    = 1;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Port rules
  // ---------------------------------------------------------------------------
  // Written from the port numbering and pass rules, independent of kz_pkg
  function automatic int unsigned pass_count();
    if (RW_PORTS > 0) return RW_PORTS;
    return (W_PORTS > R_PORTS) ? W_PORTS : R_PORTS;
  endfunction

  function automatic bit port_writes(input int unsigned port);
    return (RW_PORTS > 0) ? (port < RW_PORTS) : (port < W_PORTS);
  endfunction

  function automatic bit port_reads(input int unsigned port);
    return (RW_PORTS > 0) ? (port < RW_PORTS) : (port >= W_PORTS && port < PORTS);
  endfunction

  function automatic int unsigned write_port(input int unsigned pass);
    return (RW_PORTS > 0) ? pass : pass % W_PORTS;
  endfunction

  function automatic int unsigned read_port(input int unsigned pass);
    return (RW_PORTS > 0) ? pass : W_PORTS + pass % R_PORTS;
  endfunction

  function automatic int unsigned first_reader();
    return (RW_PORTS > 0) ? 0 : W_PORTS;
  endfunction

  function automatic int unsigned reader_count();
    return (RW_PORTS > 0) ? RW_PORTS : R_PORTS;
  endfunction

  function automatic int unsigned comp_port(input int unsigned pass);
    int unsigned own;
    own = read_port(pass) - first_reader();
    return first_reader() + (own + 1) % reader_count();
  endfunction

  function automatic bit takes_companion();
    return (RW_PORTS == 2) || (RW_PORTS == 0);
  endfunction

  function automatic int unsigned buffer_depth();
    return ((RW_PORTS == 2) || (R_PORTS >= 2)) ? 2 * Q : Q;
  endfunction

  // ---------------------------------------------------------------------------
  // Addressing and backgrounds
  // ---------------------------------------------------------------------------
  function automatic int unsigned logical(input int unsigned step, input bit down,
                                          input kz_order_e order);
    int unsigned index;
    int unsigned rows;
    index = down ? DEPTH - 1 - step : step;
    rows  = 1 << ROW_LOG2;
    if (order == KZ_ORDER_FAST_ROW) return (index % rows) * MUX + index / rows;
    return index;
  endfunction

  function automatic bit background(input kz_bg_e bg, input int unsigned addr,
                                    input int unsigned bit_index);
    int unsigned row_field;
    int unsigned col_field;
    int unsigned row_phys;
    int unsigned col_phys;
    bit          row_odd;
    bit          col_odd;
    row_field = addr / MUX;
    col_field = addr % MUX;
    row_phys  = 0;
    for (int unsigned i = 0; i < ROW_LOG2; i++) begin
      int unsigned source;
      bit          value;
      source = 32'(CFG.scramble.row_perm[i]);
      value  = (source < ROW_LOG2) ? bit'((row_field >> source) & 1) : 1'b0;
      row_phys |= 32'(value ^ CFG.scramble.row_inv[i]) << i;
    end
    col_phys = 0;
    for (int unsigned i = 0; i < COL_LOG2; i++) begin
      int unsigned source;
      bit          value;
      source = 32'(CFG.scramble.col_perm[i]);
      value  = (source < COL_LOG2) ? bit'((col_field >> source) & 1) : 1'b0;
      col_phys |= 32'(value ^ CFG.scramble.col_inv[i]) << i;
    end
    row_odd = bit'(row_phys % 2);
    col_odd = bit'((bit_index * MUX + col_phys) % 2);
    case (bg)
      KZ_BGI_SOLID:   return 1'b0;
      KZ_BGI_CHECKER: return row_odd ^ col_odd;
      KZ_BGI_ROW:     return row_odd;
      default:        return col_odd;
    endcase
  endfunction

  function automatic logic [KZ_TDATA_W-1:0] ones(input int unsigned bits);
    return KZ_TDATA_W'((77'd1 << bits) - 77'd1);
  endfunction

  function automatic logic [KZ_TDATA_W-1:0] pattern(input kz_bg_e bg, input logic [1:0] pol,
                                                    input int unsigned addr);
    logic [KZ_TDATA_W-1:0] word;
    word = '0;
    for (int unsigned b = 0; b < TEST_W; b++) begin
      word[b] = background(bg, addr, b) ^ pol[(b/KZ_LANE_W)%2];
    end
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Slot and memory
  // ---------------------------------------------------------------------------
  logic                                                rst_n;
  kz_op_t                                              op;
  kz_run_cfg_t                                         run_cfg;
  logic                                                flush;
  logic                                                grant;
  logic                                                owned;
  logic                                                testing;
  kz_sys_req_t                                         sys_req;
  kz_sys_req_t      [PORTS_MAX-1:1]                    sys_port_req;
  logic                                                wbr_serial;
  logic                                                wbr_ring;
  logic                                                wbr_access;
  logic                                                wbr_si;
  logic                                                wbr_shift;
  logic                                                wbr_capture_in;
  logic                                                wbr_capture_out;

  logic                                                fail;
  logic                                                comp_fail;
  logic             [KZ_TDATA_W-1:0]                   syndrome;
  logic             [ KZ_DATA_W-1:0]                   sys_rdata;
  logic             [PORTS_MAX-1:1][  KZ_DATA_W-1:0]   sys_port_rdata;
  logic                                                lock;
  kz_mem_req_t                                         mem_req;
  kz_mem_port_req_t [PORTS_MAX-1:1]                    mem_port_req;
  kz_mem_req_t      [PORTS_MAX-1:0]                    pins;
  logic             [PORTS_MAX-1:0][ KZ_TDATA_W-1:0]   sram_rdata;
  logic             [PORTS_MAX-1:1][ KZ_TDATA_W-1:0]   noise;
  logic             [PORTS_MAX-1:1][ KZ_TDATA_W-1:0]   port_rdata;
  logic                                                wbr_so;
  logic                                                ring_conflict;

  kz_slot #(
      .CFG(CFG)
  ) u_slot (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .op_i             (op),
      .run_cfg_i        (run_cfg),
      .flush_i          (flush),
      .grant_i          (grant),
      .fail_o           (fail),
      .comp_fail_o      (comp_fail),
      .syndrome_o       (syndrome),
      .verdict_o        (),
      .ready_i          (rst_n),
      .owned_i          (owned),
      .testing_i        (testing),
      .sys_req_i        (sys_req),
      .sys_rdata_o      (sys_rdata),
      .sys_port_req_i   (sys_port_req),
      .sys_port_rdata_o (sys_port_rdata),
      .lock_o           (lock),
      .mem_req_o        (mem_req),
      .mem_rdata_i      (sram_rdata[0]),
      .mem_port_req_o   (mem_port_req),
      .mem_port_rdata_i (port_rdata),
      .bira_ctl_i       ('0),
      .segment_i        ('0),
      .bira_sol_o       (),
      .rom_tested_o     (),
      .rom_failed_o     (),
      .rom_sig_o        (),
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

  always_comb begin
    pins[0] = mem_req;
    for (int unsigned p = 1; p < PORTS_MAX; p++) begin
      pins[p]           = '0;
      pins[p].ce        = mem_port_req[p].ce;
      pins[p].we        = mem_port_req[p].we;
      pins[p].addr      = mem_port_req[p].addr;
      pins[p].wdata     = mem_port_req[p].wdata;
      pins[p].wmask     = mem_port_req[p].wmask;
      pins[p].spare_row = mem_port_req[p].spare_row;
      port_rdata[p]     = sram_rdata[p] | noise[p];
    end
  end

  kz_slot_mp_sram #(
      .CFG(CFG)
  ) u_sram (
      .clk_i   (clk_i),
      .driven_i(lock),
      .req_i   (pins),
      .rdata_o (sram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  `include "dv/unit/slot/kz_slot_check.svh"  // from the root, where the bench is built

  // Expected fail bits per issued op, aligned to the fail registers
  logic [FAIL_CYCLES-1:0] expect_fail;
  logic [FAIL_CYCLES-1:0] expect_comp_fail;
  logic                   next_fail;
  logic                   next_comp_fail;
  logic [ KZ_TDATA_W-1:0] pushed            [$];
  logic                   checking;

  always @(posedge clk_i) begin
    expect_fail      <= {expect_fail[FAIL_CYCLES-2:0], next_fail};
    expect_comp_fail <= {expect_comp_fail[FAIL_CYCLES-2:0], next_comp_fail};
  end

  always @(negedge clk_i) begin
    if (checking) begin
      check(fail === expect_fail[FAIL_CYCLES-1], $sformatf(
            "fail %b, expected %b", fail, expect_fail[FAIL_CYCLES-1]));
      check(comp_fail === expect_comp_fail[FAIL_CYCLES-1], $sformatf(
            "companion fail %b, expected %b", comp_fail, expect_comp_fail[FAIL_CYCLES-1]));
    end
  end

  // A port that cannot write never sees WE, and no cycle the slot drives
  // writes a word that another port accesses
  always @(negedge clk_i) begin
    if (rst_n) begin
      for (int unsigned p = 0; p < PORTS_MAX; p++) begin
        if (!port_writes(p) && (pins[p].we || pins[p].wmask != '0 || pins[p].wdata != '0)) begin
          check(1'b0, $sformatf("port %0d drives write pins", p));
        end
        if (p >= PORTS && pins[p] != '0) check(1'b0, $sformatf("absent port %0d driven", p));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference memory
  // ---------------------------------------------------------------------------
  logic [KZ_TDATA_W-1:0] shadow         [DEPTH];
  int unsigned           model_accesses [PORTS_MAX];

  function automatic logic [KZ_TDATA_W-1:0] model_read(input int unsigned port,
                                                       input int unsigned addr);
    logic [KZ_TDATA_W-1:0] word;
    word = shadow[addr];
    if (addr == ARRAY_ADDR) word[ARRAY_BIT] = 1'b1;
    if (addr == PORT_ADDR && port == PORTS - 1) word[PORT_BIT] = 1'b1;
    return word & ones(WIDTH);
  endfunction

  // ---------------------------------------------------------------------------
  // Op issue
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       write;
    logic [1:0] pol;
    kz_comp_e   comp;
    logic [1:0] comp_pol;
  } march_op_t;

  function automatic march_op_t mop(input bit write, input bit value,
                                    input kz_comp_e comp = KZ_COMP_NONE,
                                    input bit comp_value = 1'b0);
    march_op_t result;
    result.write    = write;
    result.pol      = {value, value};
    result.comp     = comp;
    result.comp_pol = (comp == KZ_COMP_NONE) ? 2'b00 : {comp_value, comp_value};
    return result;
  endfunction

  // One op at step k: the model takes the primary access on the pass's port
  // and the companion where the rules issue one. The memory model applies a
  // port fault to every word, so it is set only around the reads of
  // PORT_ADDR through the faulty port.
  task automatic issue(input march_op_t mo, input int unsigned step, input bit down,
                       input kz_order_e order, input kz_bg_e bg, input int unsigned pass);
    int unsigned           addr;
    int unsigned           own;
    int unsigned           other;
    logic [KZ_TDATA_W-1:0] word;
    logic [KZ_TDATA_W-1:0] syndrome_model;
    bit                    companion;
    int unsigned           comp_addr;

    addr = logical(step, down, order);
    own  = mo.write ? write_port(pass) : read_port(pass);

    @(negedge clk_i);
    op          = '0;
    op.valid    = 1'b1;
    op.write    = mo.write;
    op.pol      = mo.pol;
    op.lanes    = KZ_LANES_ALL;
    op.down     = down;
    op.bg       = bg;
    op.step     = KZ_STEP_W'(step);
    op.pass     = KZ_PASS_TEST;
    op.first    = 1'b0;
    op.comp     = mo.comp;
    op.comp_pol = mo.comp_pol;

    next_fail      = 1'b0;
    next_comp_fail = 1'b0;
    model_accesses[own]++;
    other     = comp_port(pass);
    companion = takes_companion() && (other != own) && !run_cfg.raw
             && ((mo.comp == KZ_COMP_NEXT && step + 1 < DEPTH)
              || (mo.comp == KZ_COMP_SAME && !mo.write));
    comp_addr = (mo.comp == KZ_COMP_NEXT) ? logical(step + 1, down, order) : addr;

    if (mo.write) begin
      shadow[addr] = pattern(bg, mo.pol, addr) & ones(WIDTH);
    end else begin
      word           = model_read(own, addr);
      syndrome_model = (word ^ pattern(bg, mo.pol, addr)) & ones(WIDTH);
      next_fail      = (syndrome_model != '0);
      if (next_fail && run_cfg.record_en) pushed.push_back(syndrome_model);
    end

    if (companion) begin
      model_accesses[other]++;
      word           = model_read(other, comp_addr);
      syndrome_model = (word ^ pattern(bg, mo.comp_pol, comp_addr)) & ones(WIDTH);
      next_comp_fail = (syndrome_model != '0);
      if (next_comp_fail && run_cfg.record_en) pushed.push_back(syndrome_model);
    end

    // The port fault shows for reads of PORT_ADDR through the faulty port,
    // in the cycle the memory samples the array
    if ((!mo.write && own == PORTS - 1 && addr == PORT_ADDR)
        || (companion && other == PORTS - 1 && comp_addr == PORT_ADDR)) begin
      fork
        begin
          repeat (2) @(negedge clk_i);
          u_sram.port_stuck[PORTS-1] = KZ_TDATA_W'(1) << PORT_BIT;
          @(negedge clk_i);
          u_sram.port_stuck[PORTS-1] = '0;
        end
      join_none
    end
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk_i);
      op             = '0;
      next_fail      = 1'b0;
      next_comp_fail = 1'b0;
    end
  endtask

  // One element over every word. testing is high exactly while its ops are
  // on the bus, and the per-port access counts are checked afterwards.
  task automatic element(input march_op_t ops[$], input bit down, input kz_order_e order,
                         input kz_bg_e bg, input int unsigned pass, input int unsigned steps);
    int unsigned start[PORTS_MAX];
    foreach (start[p]) begin
      start[p]          = u_sram.accesses[p];
      model_accesses[p] = 0;
    end
    run_cfg.port_pass = KZ_PORT_PASS_W'(pass);
    run_cfg.order     = order;
    for (int unsigned k = 0; k < steps; k++) begin
      foreach (ops[j]) begin
        issue(ops[j], k, down, order, bg, pass);
        testing = 1'b1;
      end
    end
    @(negedge clk_i);
    testing        = 1'b0;
    op             = '0;
    next_fail      = 1'b0;
    next_comp_fail = 1'b0;
    idle(KZ_CMP_CYCLE);
    for (int unsigned p = 0; p < PORTS_MAX; p++) begin
      int unsigned made;
      made = u_sram.accesses[p] - start[p];
      check(made == model_accesses[p], $sformatf(
            "pass %0d port %0d made %0d accesses, expected %0d", pass, p, made, model_accesses[p]));
    end
  endtask

  // Pop every pushed syndrome in order, one grant every other cycle
  task automatic drain();
    while (pushed.size() > 0) begin
      logic [KZ_TDATA_W-1:0] wanted;
      wanted = pushed.pop_front();
      @(negedge clk_i);
      grant = 1'b1;
      @(negedge clk_i);
      grant = 1'b0;
      check(syndrome === wanted, $sformatf("syndrome %h, expected %h", syndrome, wanted));
      @(negedge clk_i);
      check(syndrome === '0, $sformatf("syndrome %h without grant", syndrome));
    end
    check(32'(u_slot.u_collar.count_q) == 0, $sformatf(
          "%0d entries left in the fail buffer", u_slot.u_collar.count_q));
  endtask

  // March C- with companions on the pattern of the built-in algorithm, with
  // NEXT companions in both directions and SAME companions beside reads
  task automatic companion_march(input int unsigned pass, input kz_order_e order, input kz_bg_e bg);
    march_op_t ops[$];
    ops = {mop(1'b1, 1'b0)};
    element(ops, 1'b0, order, bg, pass, DEPTH);
    ops = {mop(1'b0, 1'b0, KZ_COMP_NEXT, 1'b0), mop(1'b1, 1'b1, KZ_COMP_NEXT, 1'b0)};
    element(ops, 1'b0, order, bg, pass, DEPTH);
    drain();
    ops = {mop(1'b0, 1'b1, KZ_COMP_NEXT, 1'b1), mop(1'b1, 1'b0, KZ_COMP_NEXT, 1'b1)};
    element(ops, 1'b0, order, bg, pass, DEPTH);
    drain();
    ops = {mop(1'b0, 1'b0, KZ_COMP_NEXT, 1'b0), mop(1'b1, 1'b1, KZ_COMP_NEXT, 1'b0)};
    element(ops, 1'b1, order, bg, pass, DEPTH);
    drain();
    ops = {mop(1'b0, 1'b1, KZ_COMP_NEXT, 1'b1), mop(1'b1, 1'b0, KZ_COMP_NEXT, 1'b1)};
    element(ops, 1'b1, order, bg, pass, DEPTH);
    drain();
    ops = {mop(1'b0, 1'b0, KZ_COMP_SAME, 1'b0)};
    element(ops, 1'b0, order, bg, pass, DEPTH);
    ops = {mop(1'b0, 1'b0, KZ_COMP_SAME, 1'b0)};
    element(ops, 1'b1, order, bg, pass, DEPTH);
    drain();
  endtask

  // Every op of the element fails twice where two ports read, once
  // otherwise, so the buffer ends exactly full before the first grant
  task automatic buffer_full();
    march_op_t   ops       [$];
    int unsigned depth;
    depth = buffer_depth();
    ops   = {mop(1'b1, 1'b0)};
    element(ops, 1'b0, KZ_ORDER_FAST_COLUMN, KZ_BGI_SOLID, 0, DEPTH);
    if (depth == 2 * Q) begin
      ops = {mop(1'b0, 1'b1, KZ_COMP_SAME, 1'b1)};
    end else begin
      ops = {mop(1'b1, 1'b0, KZ_COMP_NEXT, 1'b1)};
    end
    element(ops, 1'b0, KZ_ORDER_FAST_COLUMN, KZ_BGI_SOLID, 0, Q);
    check(pushed.size() == depth, $sformatf("model pushed %0d entries", pushed.size()));
    check(32'(u_slot.u_collar.count_q) == depth, $sformatf(
          "fail buffer holds %0d entries, expected %0d", u_slot.u_collar.count_q, depth));
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Functional and locked checks
  // ---------------------------------------------------------------------------
  function automatic kz_mem_req_t functional_pins(input kz_sys_req_t req, input int unsigned port);
    kz_mem_req_t result;
    result = '0;
    if (port >= PORTS) return result;
    result.ce = req.ce;
    for (int unsigned i = 0; i < ADDR_BITS; i++) result.addr[i] = req.addr[i];
    if (port_writes(port)) begin
      result.we = req.we;
      for (int unsigned b = 0; b < WIDTH; b++) begin
        result.wdata[b] = req.wdata[b];
        result.wmask[b] = req.wmask[b];
      end
    end
    return result;
  endfunction

  function automatic kz_sys_req_t random_request();
    return kz_sys_req_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
  endfunction

  task automatic random_system(input int unsigned cycles, input bit locked);
    repeat (cycles) begin
      @(negedge clk_i);
      sys_req = random_request();
      for (int unsigned p = 1; p < PORTS_MAX; p++) begin
        sys_port_req[p] = random_request();
        noise[p]        = (p >= PORTS) ? KZ_TDATA_W'({$urandom, $urandom, $urandom}) : '0;
      end
      wbr_si          = 1'($urandom);
      wbr_shift       = 1'($urandom);
      wbr_capture_in  = 1'($urandom);
      wbr_capture_out = 1'($urandom);
      #1;
      for (int unsigned p = 0; p < PORTS_MAX; p++) begin
        kz_sys_req_t           req;
        logic [ KZ_DATA_W-1:0] rdata;
        logic [ KZ_DATA_W-1:0] wanted;
        logic [KZ_TDATA_W-1:0] memory;
        req    = (p == 0) ? sys_req : sys_port_req[p];
        rdata  = (p == 0) ? sys_rdata : sys_port_rdata[p];
        memory = (p == 0) ? sram_rdata[0] : port_rdata[p];
        wanted = port_reads(p) ? KZ_DATA_W'(memory[WIDTH-1:0]) : '0;
        if (locked) begin
          check(!pins[p].ce && !pins[p].we && lock && rdata == '0, $sformatf(
                "port %0d not locked", p));
        end else begin
          check(pins[p] === functional_pins(req, p) && !lock, $sformatf(
                "port %0d pins %h, expected %h", p, pins[p], functional_pins(req, p)));
          check(rdata === wanted, $sformatf("port %0d read data %h, expected %h", p, rdata, wanted
                ));
        end
      end
    end
    sys_req         = '0;
    sys_port_req    = '0;
    noise           = '0;
    wbr_shift       = 1'b0;
    wbr_capture_in  = 1'b0;
    wbr_capture_out = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Ring test
  // ---------------------------------------------------------------------------
  // Segment layout from the boundary register rules: port 0 as a single-port
  // memory, then every further port with CE, WE where it writes, address,
  // data and mask where it writes, spare_row where the memory has spare rows
  // and read data where it reads
  typedef logic [MAX_SEG-1:0] segment_t;

  function automatic int unsigned segment_length();
    int unsigned length;
    length = 4 + ADDR_BITS + 3 * TEST_W;
    for (int unsigned p = 1; p < PORTS; p++) begin
      length += 1 + ADDR_BITS + ((SPARE_ROWS > 0) ? 1 : 0);
      if (port_writes(p)) length += 1 + 2 * TEST_W;
      if (port_reads(p)) length += TEST_W;
    end
    return length;
  endfunction

  function automatic segment_t request_bits(input kz_mem_req_t req[PORTS_MAX]);
    segment_t    bits;
    int unsigned k;
    bits = '0;
    k    = 0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      bits[k++] = req[p].ce;
      if (p == 0 || port_writes(p)) bits[k++] = req[p].we;
      for (int unsigned i = 0; i < ADDR_BITS; i++) bits[k++] = req[p].addr[i];
      if (p == 0 || port_writes(p)) begin
        for (int unsigned b = 0; b < TEST_W; b++) bits[k++] = req[p].wdata[b];
        for (int unsigned b = 0; b < TEST_W; b++) bits[k++] = req[p].wmask[b];
      end
      if (p == 0 || SPARE_ROWS > 0) bits[k++] = req[p].spare_row;
      if (p == 0) bits[k++] = req[p].raw;
      if (p == 0 || port_reads(p)) k += TEST_W;
    end
    return bits;
  endfunction

  function automatic logic [KZ_TDATA_W-1:0] read_bits(input segment_t bits,
                                                      input int unsigned port);
    int unsigned           k;
    logic [KZ_TDATA_W-1:0] data;
    k    = 0;
    data = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      k += 1 + ADDR_BITS;
      if (p == 0 || port_writes(p)) k += 1 + 2 * TEST_W;
      if (p == 0 || SPARE_ROWS > 0) k++;
      if (p == 0) k++;
      if (p == 0 || port_reads(p)) begin
        if (p == port) begin
          for (int unsigned b = 0; b < TEST_W; b++) data[b] = bits[k+b];
        end
        k += TEST_W;
      end
    end
    return data;
  endfunction

  // One access pulse. With a conflict no port moves and the conflict output
  // is high for exactly one cycle.
  task automatic ring_access(input kz_mem_req_t req[PORTS_MAX], input bit conflict,
                             output segment_t seen);
    int unsigned start[PORTS_MAX];
    int unsigned pulses;
    foreach (start[p]) start[p] = u_sram.accesses[p];
    wbr_scan(request_bits(req), seen, segment_length(), 1'b0, 1'b0);
    @(negedge clk_i);
    wbr_access = 1'b1;
    pulses     = 0;
    repeat (5) begin
      @(negedge clk_i);
      wbr_access = 1'b0;
      if (ring_conflict) pulses++;
    end
    check(pulses == (conflict ? 1 : 0), $sformatf(
          "ring conflict high %0d cycles, expected %0d", pulses, conflict));
    for (int unsigned p = 0; p < PORTS; p++) begin
      int unsigned wanted;
      wanted = start[p] + ((req[p].ce && !conflict) ? 1 : 0);
      check(u_sram.accesses[p] == wanted, $sformatf(
            "ring access made %0d accesses on port %0d, expected %0d",
            u_sram.accesses[p] - start[p],
            p,
            wanted - start[p]
            ));
    end
    wbr_scan('0, seen, segment_length(), 1'b0, 1'b1);
  endtask

  function automatic kz_mem_req_t ring_write(input int unsigned addr,
                                             input logic [KZ_TDATA_W-1:0] data);
    kz_mem_req_t req;
    req       = '0;
    req.ce    = 1'b1;
    req.we    = 1'b1;
    req.addr  = KZ_ADDR_W'(addr);
    req.wdata = data;
    req.wmask = ones(TEST_W);
    return req;
  endfunction

  function automatic kz_mem_req_t ring_read(input int unsigned addr);
    kz_mem_req_t req;
    req      = '0;
    req.ce   = 1'b1;
    req.addr = KZ_ADDR_W'(addr);
    return req;
  endfunction

  task automatic ring();
    kz_mem_req_t           req      [PORTS_MAX];
    segment_t              seen;
    logic [KZ_TDATA_W-1:0] data;
    int unsigned           writer;
    int unsigned           reader;
    int unsigned           addr;

    @(negedge clk_i);
    wbr_serial = 1'b1;
    wbr_ring   = 1'b1;
    writer     = write_port(0);
    reader     = comp_port(0);
    addr       = 37 % DEPTH;
    data       = KZ_TDATA_W'({$urandom, $urandom, $urandom}) & ones(WIDTH);

    // A write and a read of another word, both performed
    foreach (req[p]) req[p] = '0;
    req[writer]     = ring_write(addr, data);
    req[reader]     = ring_read(addr + 1);
    req[0].raw      = 1'b0;
    ring_access(req, 1'b0, seen);
    check(u_sram.main_array[addr] == data, $sformatf(
          "ring write left %h, expected %h", u_sram.main_array[addr], data));

    // Every read-capable port reads the word, which is no conflict
    foreach (req[p]) req[p] = port_reads(p) ? ring_read(addr) : '0;
    ring_access(req, 1'b0, seen);
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (port_reads(p)) begin
        check(read_bits(seen, p) == data, $sformatf(
              "ring read on port %0d %h, expected %h", p, read_bits(seen, p), data));
      end
    end

    // A write beside a read of the same word is refused
    foreach (req[p]) req[p] = '0;
    req[writer] = ring_write(addr, ~data & ones(WIDTH));
    req[reader] = ring_read(addr);
    ring_access(req, 1'b1, seen);
    check(u_sram.main_array[addr] == data, "refused ring write changed the word");

    // Two writes of one word are refused
    if (port_writes(1)) begin
      foreach (req[p]) req[p] = '0;
      req[0] = ring_write(addr, ~data & ones(WIDTH));
      req[1] = ring_write(addr, '0);
      ring_access(req, 1'b1, seen);
      check(u_sram.main_array[addr] == data, "refused double write changed the word");
    end

    // A spare row and a main row of one address are different words
    if (SPARE_ROWS > 0) begin
      foreach (req[p]) req[p] = '0;
      req[writer]           = ring_write(addr % MUX, data);
      req[writer].spare_row = 1'b1;
      req[reader]           = ring_read(addr % MUX);
      ring_access(req, 1'b0, seen);
    end

    // The next access without a conflict is performed
    foreach (req[p]) req[p] = '0;
    req[reader] = ring_read(addr);
    ring_access(req, 1'b0, seen);
    check(read_bits(seen, reader) == data, $sformatf(
          "ring read after a conflict %h, expected %h", read_bits(seen, reader), data));

    // No CE gives no access
    foreach (req[p]) req[p] = '0;
    req[writer].we = 1'b1;
    ring_access(req, 1'b0, seen);

    @(negedge clk_i);
    wbr_serial = 1'b0;
    wbr_ring   = 1'b0;
    shadow[addr] = data;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    passed          = 0;
    failed          = 0;
    done_o          = 1'b0;
    rst_n           = 1'b0;
    op              = '0;
    run_cfg         = '0;
    flush           = 1'b0;
    grant           = 1'b0;
    owned           = 1'b0;
    testing         = 1'b0;
    sys_req         = '0;
    sys_port_req    = '0;
    noise           = '0;
    wbr_serial      = 1'b0;
    wbr_ring        = 1'b0;
    wbr_access      = 1'b0;
    wbr_si          = 1'b0;
    wbr_shift       = 1'b0;
    wbr_capture_in  = 1'b0;
    wbr_capture_out = 1'b0;
    next_fail       = 1'b0;
    next_comp_fail  = 1'b0;
    checking        = 1'b0;
    foreach (shadow[a]) shadow[a] = '0;
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    // Every port transparent in functional mode, serial controls toggling
    random_system(400, 1'b0);

    // Ring accesses on every port, with and without conflicts
    ring();
    random_system(20, 1'b0);
    check(u_sram.clashes == 0, $sformatf("%0d clashes at the pins", u_sram.clashes));

    // Locked
    @(negedge clk_i);
    owned = 1'b1;
    random_system(50, 1'b1);
    u_sram.clashes           = 0;
    u_sram.stuck_one[ARRAY_ADDR] = KZ_TDATA_W'(1) << ARRAY_BIT;

    // Companion marches in every port pass and both orders, records on
    @(negedge clk_i);
    checking          = 1'b1;
    run_cfg.record_en = 1'b1;
    flush             = 1'b1;
    @(negedge clk_i);
    flush = 1'b0;
    for (int unsigned pass = 0; pass < pass_count(); pass++) begin
      companion_march(pass, KZ_ORDER_FAST_COLUMN, KZ_BGI_SOLID);
      companion_march(pass, KZ_ORDER_FAST_ROW, KZ_BGI_CHECKER);
    end

    // The fail buffer fills to its depth
    buffer_full();

    check(u_sram.clashes == 0, $sformatf("%0d clashes in test", u_sram.clashes));
    checking = 1'b0;
    run_cfg  = '0;
    @(negedge clk_i);
    owned = 1'b0;
    random_system(50, 1'b0);

    $display("slot %s: %0d passed, %0d failed", LABEL, passed, failed);
    done_o = 1'b1;
  end

endmodule
