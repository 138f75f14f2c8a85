// =============================================================================
// kz_agen_check.sv : one kz_agen with its reference model and scoreboard
// =============================================================================

module kz_agen_check
  import kz_pkg::*;
#(
    parameter kz_mem_cfg_t CFG   = KZ_DEFAULT_CFG[0],
    parameter string       LABEL = "agen"
) (
    input logic clk_i,
    input logic rst_ni,

    // Stimulus, sampled at the rising edge
    input kz_op_t      op_i,
    input kz_order_e   order_i,
    input logic        spare_region_i,
    input logic        raw_i,
    input logic        testing_i,
    input int unsigned op_idx_i,
    input logic        track_i,
    input logic        check_visits_i,
    input int unsigned num_ops_i,

    output int unsigned passed_o,
    output int unsigned failed_o
);

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned MAX_OPS    = 2;
  localparam int unsigned MAX_WORDS  = 1 << KZ_ADDR_W;
  localparam int unsigned MAX_REPORT = 10;

  localparam int unsigned TEST_W     = 32'(CFG.width) + 32'(CFG.spare_cols);
  localparam int unsigned COL_LOG2   = 32'(CFG.mux_log2);
  localparam int unsigned MUX        = 1 << COL_LOG2;
  localparam int unsigned DEPTH_LOG2 = 32'(CFG.depth_log2);
  localparam int unsigned SPARE_ROWS = 32'(CFG.spare_rows);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  kz_mem_req_t       req;
  logic              read;
  logic        [1:0] pol;
  kz_bg_e            bg;
  logic              row;
  logic              col;
  logic              first;
  kz_pass_e          pass;
  logic              pass_end;

  kz_agen #(
      .CFG(CFG)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .op_i          (op_i),
      .order_i       (order_i),
      .spare_region_i(spare_region_i),
      .raw_i         (raw_i),
      .testing_i     (testing_i),
      .req_o         (req),
      .read_o        (read),
      .pol_o         (pol),
      .bg_o          (bg),
      .row_o         (row),
      .col_o         (col),
      .first_o       (first),
      .pass_o        (pass),
      .pass_end_o    (pass_end)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Written from the addressing and background rules with integer arithmetic,
  // independent of kz_logical_addr.
  typedef struct {
    bit                  active;
    int unsigned         addr;
    bit                  row_bit;
    bit                  col_bit;
    bit [KZ_TDATA_W-1:0] data;
    bit [KZ_TDATA_W-1:0] mask;
  } model_t;

  function automatic int unsigned ceil_log2(input int unsigned value);
    int unsigned result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  function automatic int unsigned visit_log2(input bit spare_region);
    return spare_region ? ceil_log2(SPARE_ROWS) + COL_LOG2 : DEPTH_LOG2;
  endfunction

  function automatic model_t predict(input kz_op_t op, input kz_order_e order,
                                     input bit spare_region, input bit testing);
    model_t      result;
    int unsigned index_log2 = visit_log2(spare_region);
    int unsigned depth = 1 << index_log2;
    int unsigned row_log2 = index_log2 - COL_LOG2;
    int unsigned rows = 1 << row_log2;
    int unsigned step = 32'(op.step);
    int unsigned index;
    int unsigned row_field;
    int unsigned col_field;
    int unsigned row_phys;
    int unsigned col_phys;

    result        = '{default: '0};
    result.active = testing && op.valid && (step < depth);
    index         = op.down ? (depth - 1 - step) : step;

    if (order == KZ_ORDER_FAST_ROW) begin
      row_field = index % rows;
      col_field = index / rows;
    end else begin
      row_field = index / MUX;
      col_field = index % MUX;
    end
    result.addr = row_field * MUX + col_field;

    if (spare_region && (row_field >= SPARE_ROWS)) begin
      result.active = 1'b0;
    end

    // Scramble, with source bits outside the field reading as zero
    if (spare_region) begin
      row_phys = row_field;
    end else begin
      row_phys = 0;
      for (int unsigned i = 0; i < row_log2; i++) begin
        int unsigned source = 32'(CFG.scramble.row_perm[i]);
        bit          value = (source < row_log2) ? bit'((row_field >> source) & 1) : 1'b0;
        row_phys |= 32'(value ^ CFG.scramble.row_inv[i]) << i;
      end
    end

    col_phys = 0;
    for (int unsigned i = 0; i < COL_LOG2; i++) begin
      int unsigned source = 32'(CFG.scramble.col_perm[i]);
      bit          value = (source < COL_LOG2) ? bit'((col_field >> source) & 1) : 1'b0;
      col_phys |= 32'(value ^ CFG.scramble.col_inv[i]) << i;
    end

    result.row_bit = bit'(row_phys % 2);
    result.col_bit = (COL_LOG2 > 0) ? bit'(col_phys % 2) : 1'b0;

    for (int unsigned b = 0; b < TEST_W; b++) begin
      int unsigned column = b * MUX + col_phys;
      int unsigned lane = b / KZ_LANE_W;
      bit          row_odd = bit'(row_phys % 2);
      bit          col_odd = bit'(column % 2);
      bit          odd_lane = bit'(lane % 2);
      bit          background;
      bit          enabled;

      case (op.bg)
        KZ_BGI_SOLID:   background = 1'b0;
        KZ_BGI_CHECKER: background = row_odd ^ col_odd;
        KZ_BGI_ROW:     background = row_odd;
        default:        background = col_odd;
      endcase

      case (op.lanes)
        KZ_LANES_EVEN: enabled = !odd_lane;
        KZ_LANES_ODD:  enabled = odd_lane;
        default:       enabled = 1'b1;
      endcase

      result.data[b] = background ^ op.pol[odd_lane];
      result.mask[b] = op.write && enabled;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected outputs, one register stage like the design
  // ---------------------------------------------------------------------------
  kz_mem_req_t                       expect_req;
  logic                              expect_read;
  logic        [                1:0] expect_pol;
  kz_bg_e                            expect_bg;
  logic                              expect_row;
  logic                              expect_col;
  logic                              expect_first;
  kz_pass_e                          expect_pass;
  logic                              expect_pass_end;
  logic        [$clog2(MAX_OPS)-1:0] op_idx_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_req  <= '0;
      expect_read <= 1'b0;
      expect_pol  <= '0;
      expect_bg   <= KZ_BGI_SOLID;
      expect_row  <= 1'b0;
      expect_col  <= 1'b0;
      op_idx_q    <= '0;

      expect_first    <= 1'b0;
      expect_pass     <= KZ_PASS_PREDICT;
      expect_pass_end <= 1'b0;
    end else begin
      model_t model;
      model = predict(op_i, order_i, spare_region_i, testing_i);

      expect_req.ce <= model.active;
      expect_req.we <= model.active && op_i.write;
      expect_read   <= model.active && !op_i.write;
      if (model.active) begin
        expect_req.addr      <= KZ_ADDR_W'(model.addr);
        expect_req.wdata     <= model.data;
        expect_req.wmask     <= model.mask;
        expect_req.spare_row <= spare_region_i;
        expect_req.raw       <= raw_i;
        expect_pol           <= op_i.pol;
        expect_bg            <= op_i.bg;
        expect_row           <= model.row_bit;
        expect_col           <= model.col_bit;
      end
      op_idx_q <= $bits(op_idx_q)'(op_idx_i);

      // The pass is kept from the last active step or pass end
      expect_first    <= model.active && op_i.first;
      expect_pass_end <= testing_i && op_i.pass_end;
      if (model.active || (testing_i && op_i.pass_end)) begin
        expect_pass <= op_i.pass;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int unsigned  passed;
  int unsigned  failed;
  byte unsigned visits [MAX_OPS][MAX_WORDS];

  assign passed_o = passed;
  assign failed_o = failed;

  initial begin
    passed = 0;
    failed = 0;
    foreach (visits[j, a]) visits[j][a] = 0;
  end

  function automatic void report(input string what);
    if (failed < MAX_REPORT) begin
      $display("agen %s: %0t: %s", LABEL, $time, what);
    end
    failed++;
  endfunction

  // Cycle compare
  always @(negedge clk_i) begin
    if (req !== expect_req || read !== expect_read || pol !== expect_pol
        || bg !== expect_bg || row !== expect_row || col !== expect_col) begin
      report($sformatf(
             {
               "got ce %b we %b addr %h wdata %h wmask %h sr %b raw %b read %b",
               " pol %b bg %0d row %b col %b, expected ce %b we %b addr %h wdata %h",
               " wmask %h sr %b raw %b read %b pol %b bg %0d row %b col %b"
             },
             req.ce,
             req.we,
             req.addr,
             req.wdata,
             req.wmask,
             req.spare_row,
             req.raw,
             read,
             pol,
             bg,
             row,
             col,
             expect_req.ce,
             expect_req.we,
             expect_req.addr,
             expect_req.wdata,
             expect_req.wmask,
             expect_req.spare_row,
             expect_req.raw,
             expect_read,
             expect_pol,
             expect_bg,
             expect_row,
             expect_col
             ));
    end else begin
      passed++;
    end

    if (first !== expect_first || pass !== expect_pass || pass_end !== expect_pass_end) begin
      report($sformatf(
             "got first %b pass %0d pass_end %b, expected first %b pass %0d pass_end %b",
             first,
             pass,
             pass_end,
             expect_first,
             expect_pass,
             expect_pass_end
             ));
    end else begin
      passed++;
    end

    if (track_i && rst_ni && req.ce) begin
      visits[op_idx_q][32'(req.addr)]++;
    end
  end

  // Element coverage: every word of the visited region once per op, no other
  always @(posedge clk_i) begin
    if (check_visits_i) begin
      int unsigned errors;
      errors = 0;
      for (int unsigned j = 0; j < num_ops_i; j++) begin
        for (int unsigned a = 0; a < MAX_WORDS; a++) begin
          int unsigned wanted;
          if (spare_region_i) begin
            wanted = ((a / MUX) < SPARE_ROWS) ? 1 : 0;
          end else begin
            wanted = (a < (1 << DEPTH_LOG2)) ? 1 : 0;
          end
          if (32'(visits[j][a]) != wanted) begin
            if (errors == 0) begin
              report($sformatf(
                     "op %0d visited word %h %0d times, expected %0d", j, a, visits[j][a], wanted));
            end
            errors++;
          end
        end
      end
      if (errors == 0) begin
        passed++;
      end
      foreach (visits[j, a]) visits[j][a] = 0;
    end
  end

endmodule
