// =============================================================================
// kz_agen_tb.sv : kz_agen unit testbench
// =============================================================================

module kz_agen_tb;
  import kz_pkg::*;

  // ---------------------------------------------------------------------------
  // Memories under test
  // ---------------------------------------------------------------------------
  // Row bits 0 and 5 and bits 1 and 2 exchanged, rows 0 and 3 inverted,
  // column bits 0 and 1 exchanged and column bit 1 inverted
  localparam kz_scramble_t SCRAMBLE_WIDE = '{
      row_perm: {
        4'd13, 4'd12, 4'd11, 4'd10, 4'd9, 4'd8, 4'd7, 4'd6, 4'd0, 4'd4, 4'd3, 4'd1, 4'd2, 4'd5
      },
      row_inv: 14'h0009,
      col_perm: {2'd3, 2'd2, 2'd0, 2'd1},
      col_inv: 4'h2
  };

  // Identity order with row bit 0 and column bit 0 inverted
  localparam kz_scramble_t SCRAMBLE_INVERT = '{
      row_perm: KZ_SCRAMBLE_NONE.row_perm,
      row_inv: 14'h0001,
      col_perm: KZ_SCRAMBLE_NONE.col_perm,
      col_inv: 4'h1
  };

  localparam int unsigned NUM_CFGS = 17;

  // Configurations 8 to 13 have several ports: 2RW, 1R1W, 2R1W, 2R2W, 1R2W
  // and 3R1W. Configurations 14 and up are ROMs with every scramble.
  //                                           log2 width mux lat Rs Cs wt scramble
  localparam kz_mem_cfg_t [NUM_CFGS-1:0] CFGS = '{
      16: kz_rom(8, 8, 3, 1, 1, SCRAMBLE_WIDE),
      15: kz_rom(12, 16, 2, 1, 2, KZ_SCRAMBLE_SWAP),
      14: kz_rom(9, 12, 1, 2, 4, KZ_SCRAMBLE_FOLD),
      13: kz_ports(kz_mem(7, 16, 1, 1, 1, 0, 1, SCRAMBLE_INVERT), 0, 1, 3),
      12: kz_ports(kz_mem(8, 8, 2, 2, 2, 1, 1, KZ_SCRAMBLE_SWAP), 0, 2, 1),
      11: kz_ports(kz_mem(6, 8, 0, 1, 0, 0, 1, KZ_SCRAMBLE_NONE), 0, 2, 2),
      10: kz_ports(kz_mem(8, 16, 1, 1, 0, 0, 1, KZ_SCRAMBLE_NONE), 0, 1, 2),
      9: kz_ports(kz_mem(10, 8, 2, 1, 2, 0, 1, KZ_SCRAMBLE_FOLD), 0, 1, 1),
      8: kz_ports(kz_mem(9, 32, 2, 1, 2, 2, 2, SCRAMBLE_WIDE), 2, 0, 0),
      0: kz_mem(6, 8, 0, 1, 0, 0, 1, KZ_SCRAMBLE_NONE),
      1: kz_mem(12, 16, 2, 1, 2, 2, 2, SCRAMBLE_WIDE),
      2: kz_mem(14, 32, 4, 2, 2, 2, 4, KZ_SCRAMBLE_FOLD),
      3: kz_mem(10, 72, 2, 2, 4, 4, 3, KZ_SCRAMBLE_SWAP),
      4: kz_mem(8, 12, 2, 1, 3, 1, 1, KZ_SCRAMBLE_FOLD),
      5: kz_mem(11, 40, 3, 1, 0, 2, 2, KZ_SCRAMBLE_NONE),
      6: kz_mem(7, 24, 1, 2, 1, 3, 1, SCRAMBLE_INVERT),
      7: kz_mem(7, 24, 1, 1, 2, 2, 1, KZ_SCRAMBLE_SWAP)
  };

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned MAX_OPS       = 2;
  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned DRAIN_CYCLES  = 3;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Clock, reset and stimulus
  // ---------------------------------------------------------------------------
  logic                             clk;
  logic                             rst_n;
  kz_op_t                           op;
  kz_order_e                        order;
  logic                             spare_region;
  logic                             raw;
  logic                             transparent;
  logic        [KZ_PORT_PASS_W-1:0] port_pass;
  logic                             rom_session;
  logic                             testing;
  int unsigned                      op_idx;
  logic                             track;
  logic                             check_visits;
  int unsigned                      num_ops;

  int unsigned                      passed       [NUM_CFGS];
  int unsigned                      failed       [NUM_CFGS];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  for (genvar c = 0; c < NUM_CFGS; c++) begin : g_check
    kz_agen_check #(
        .CFG  (CFGS[c]),
        .LABEL($sformatf("cfg%0d", c))
    ) u_check (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .op_i          (op),
        .order_i       (order),
        .spare_region_i(spare_region),
        .raw_i         (raw),
        .transparent_i (transparent),
        .port_pass_i   (port_pass),
        .rom_session_i (rom_session),
        .testing_i     (testing),
        .op_idx_i      (op_idx),
        .track_i       (track),
        .check_visits_i(check_visits),
        .num_ops_i     (num_ops),
        .passed_o      (passed[c]),
        .failed_o      (failed[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int unsigned ceil_log2(input int unsigned value);
    int unsigned result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  // Largest visited depth of the session, as the sequencer steps it
  function automatic int unsigned session_depth(input bit spare);
    int unsigned depth_log2 = 0;
    for (int unsigned c = 0; c < NUM_CFGS; c++) begin
      int unsigned log2 = spare ? ceil_log2(
          32'(CFGS[c].spare_rows)
      ) + 32'(CFGS[c].mux_log2) : 32'(CFGS[c].depth_log2);
      if (log2 > depth_log2) depth_log2 = log2;
    end
    return 1 << depth_log2;
  endfunction

  function automatic kz_op_t idle_op();
    kz_op_t result = '0;
    return result;
  endfunction

  task automatic idle(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      op = idle_op();
    end
  endtask

  // One march element: every op of the list at step k before step k+1. The
  // first op of a step is marked first, and a pass end follows the element.
  task automatic run_element(input bit spare, input kz_order_e element_order, input bit down,
                             input kz_bg_e background, input kz_op_t ops[MAX_OPS],
                             input int unsigned count, input kz_pass_e pass);
    int unsigned depth = session_depth(spare);
    @(negedge clk);
    spare_region = spare;
    order        = element_order;
    num_ops      = count;
    track        = 1'b1;
    for (int unsigned k = 0; k < depth; k++) begin
      for (int unsigned j = 0; j < count; j++) begin
        op       = ops[j];
        op.valid = 1'b1;
        op.down  = down;
        op.bg    = background;
        op.step  = KZ_STEP_W'(k);
        op.first = (j == 0);
        op.pass  = pass;
        op_idx   = j;
        @(negedge clk);
      end
    end
    op          = idle_op();
    op.pass     = pass;
    op.pass_end = 1'b1;
    @(negedge clk);
    op = idle_op();
    idle(DRAIN_CYCLES);
    check_visits = 1'b1;
    @(negedge clk);
    check_visits = 1'b0;
    track        = 1'b0;
  endtask

  function automatic kz_op_t write_op(input bit value, input logic [1:0] lanes);
    kz_op_t result = '0;
    result.write = 1'b1;
    result.pol   = {value, value};
    result.lanes = kz_lanes_e'(lanes);
    return result;
  endfunction

  function automatic kz_op_t read_op(input bit even, input bit odd);
    kz_op_t result = '0;
    result.pol = {odd, even};
    return result;
  endfunction

  function automatic kz_op_t with_comp(input kz_op_t base, input kz_comp_e kind);
    kz_op_t result = base;
    result.comp     = kind;
    result.comp_pol = (kind == KZ_COMP_NONE) ? 2'b00 : 2'($urandom);
    return result;
  endfunction

  // The sequencer never issues a companion in a raw, spare-region or
  // transparent run or in a ROM session, nor a SAME companion beside a write,
  // and a ROM session issues reads alone
  function automatic kz_op_t legal_comp(input kz_op_t base);
    kz_op_t result = base;
    if (spare_region || raw || transparent || rom_session || result.comp == 2'd3) begin
      result.comp = KZ_COMP_NONE;
    end
    if (rom_session) result.write = 1'b0;
    if (result.write && result.comp == KZ_COMP_SAME) result.comp = KZ_COMP_NEXT;
    if (result.comp == KZ_COMP_NONE) result.comp_pol = 2'b00;
    return result;
  endfunction

  function automatic kz_op_t random_op();
    kz_op_t result;
    result       = kz_op_t'({$urandom, $urandom});
    result.valid = ($urandom_range(0, 7) != 0);
    // verilog_format: off  Verible splits a case expression in braces or parentheses
    case ($urandom_range(0, 3))
      0:       result.step = KZ_STEP_W'($urandom_range(0, 63));
      1:       result.step = KZ_STEP_W'($urandom_range(0, 255));
      2:       result.step = KZ_STEP_W'($urandom_range(0, 4095));
      default: result.step = KZ_STEP_W'($urandom);
    endcase
    // verilog_format: on
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    kz_op_t      ops          [MAX_OPS];
    int unsigned elements;
    int unsigned total_passed;
    int unsigned total_failed;

    elements     = 0;
    total_passed = 0;
    total_failed = 0;

    rst_n        = 1'b0;
    op           = idle_op();
    order        = KZ_ORDER_FAST_COLUMN;
    spare_region = 1'b0;
    raw          = 1'b1;
    transparent  = 1'b0;
    port_pass    = '0;
    rom_session  = 1'b0;
    testing      = 1'b0;
    op_idx       = 0;
    track        = 1'b0;
    check_visits = 1'b0;
    num_ops      = 1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    // Structured elements over both regions, orders, directions and backgrounds
    testing = 1'b1;
    for (int unsigned spare = 0; spare < 2; spare++) begin
      for (int unsigned o = 0; o < 2; o++) begin
        for (int unsigned down = 0; down < 2; down++) begin
          for (int unsigned b = 0; b < 4; b++) begin
            ops[0] = write_op(1'($urandom), 2'(elements));
            ops[1] = read_op(1'($urandom), 1'($urandom));
            raw    = 1'($urandom);
            run_element(1'(spare), kz_order_e'(o), 1'(down), kz_bg_e'(b), ops,
                        (elements % 3 == 2) ? 1 : 2, kz_pass_e'(elements / 2 % 2));
            elements++;
          end
        end
      end
    end

    // Companion elements in every port pass: NEXT beside write and read, and
    // NEXT beside the write with SAME beside the read
    spare_region = 1'b0;
    raw          = 1'b0;
    for (int unsigned pass = 0; pass < 3; pass++) begin
      port_pass = KZ_PORT_PASS_W'(pass);
      for (int unsigned mode = 0; mode < 2; mode++) begin
        for (int unsigned o = 0; o < 2; o++) begin
          for (int unsigned down = 0; down < 2; down++) begin
            ops[0] = with_comp(write_op(1'($urandom), 2'd0), KZ_COMP_NEXT);
            ops[1] = with_comp(read_op(1'($urandom), 1'($urandom)),
                               (mode == 0) ? KZ_COMP_NEXT : KZ_COMP_SAME);
            run_element(1'b0, kz_order_e'(o), 1'(down), kz_bg_e'($urandom_range(0, 3)), ops, 2,
                        KZ_PASS_TEST);
            elements++;
          end
        end
      end
    end

    port_pass = '0;

    // ROM sessions: one read per step up and down over both regions, with
    // the order, raw and transparent flags of the run beside them
    rom_session = 1'b1;
    for (int unsigned spare = 0; spare < 2; spare++) begin
      for (int unsigned o = 0; o < 2; o++) begin
        for (int unsigned down = 0; down < 2; down++) begin
          ops[0]      = read_op(1'b0, 1'b0);
          raw         = 1'($urandom);
          transparent = 1'($urandom);
          run_element(1'(spare), kz_order_e'(o), 1'(down), kz_bg_e'($urandom_range(0, 3)), ops, 1,
                      KZ_PASS_PREDICT);
          elements++;
        end
      end
    end
    rom_session = 1'b0;
    raw         = 1'b0;
    transparent = 1'b0;

    // Random ops, run configuration and testing level, with resets in traffic
    for (int unsigned cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      @(negedge clk);
      if ($urandom_range(0, 99) == 0) begin
        order        = kz_order_e'($urandom_range(0, 1));
        spare_region = 1'($urandom);
        raw          = 1'($urandom);
        transparent  = ($urandom_range(0, 3) == 0);
        rom_session  = ($urandom_range(0, 3) == 0);
        port_pass    = rom_session ? '0 : KZ_PORT_PASS_W'($urandom_range(0, 2));
      end
      op      = legal_comp(random_op());
      testing = ($urandom_range(0, 9) != 0);
      if ($urandom_range(0, 4999) == 0) begin
        rst_n = 1'b0;
      end else begin
        rst_n = 1'b1;
      end
    end
    rst_n = 1'b1;
    idle(DRAIN_CYCLES);

    for (int unsigned c = 0; c < NUM_CFGS; c++) begin
      total_passed += passed[c];
      total_failed += failed[c];
    end
    $display("agen: %0d elements, %0d random cycles, %0d memories", elements, RANDOM_CYCLES,
             NUM_CFGS);
    $display("agen: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) begin
      $fatal(1, "agen: mismatches found");
    end
    $finish;
  end

endmodule
