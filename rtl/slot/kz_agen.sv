// =============================================================================
// kz_agen.sv : per-memory address and data generation
// =============================================================================

module kz_agen
  import kz_pkg::*;
#(
    parameter kz_mem_cfg_t CFG = KZ_DEFAULT_CFG[0]
) (
    input logic clk_i,
    input logic rst_ni,

    input kz_op_t    op_i,
    input kz_order_e order_i,
    input logic      spare_region_i,
    input logic      raw_i,
    input logic      testing_i,

    // Memory request and expected-data descriptor (S3)
    output kz_mem_req_t       req_o,
    output logic              read_o,
    output logic        [1:0] pol_o,
    output kz_bg_e            bg_o,
    output logic              row_o,
    output logic              col_o,

    // Transparent-run markers (S3)
    output logic     first_o,
    output kz_pass_e pass_o,
    output logic     pass_end_o
);

  `include "kz_assert.svh"

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned TEST_W     = 32'(CFG.width) + 32'(CFG.spare_cols);
  localparam int unsigned MUX_LOG2   = 32'(CFG.mux_log2);
  localparam int unsigned MAIN_LOG2  = 32'(CFG.depth_log2);
  localparam int unsigned SPARE_LOG2 = 32'(kz_visit_log2(CFG, 1'b1));
  localparam int unsigned ROW_LOG2   = MAIN_LOG2 - MUX_LOG2;
  localparam int unsigned LANE_LOG2  = $clog2(KZ_LANE_W);

  localparam logic [KZ_STEP_W-1:0] MAIN_MASK  = KZ_STEP_W'((32'd1 << MAIN_LOG2) - 32'd1);
  localparam logic [KZ_STEP_W-1:0] SPARE_MASK = KZ_STEP_W'((32'd1 << SPARE_LOG2) - 32'd1);
  // verilog_format: on

  localparam logic [KZ_SPARE_MAX-1:0] SPARE_ROWS = KZ_SPARE_MAX'((32'd1 << CFG.spare_rows) - 32'd1);

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned ROW_SOURCE = 32'(CFG.scramble.row_perm[0]);
  localparam int unsigned COL_SOURCE = 32'(CFG.scramble.col_perm[0]);
  localparam logic ROW_INVERT        = CFG.scramble.row_inv[0];
  localparam logic COL_INVERT        = CFG.scramble.col_inv[0];
  // verilog_format: on

  `KZ_ASSERT_INIT(a_depth_range, MAIN_LOG2 >= MUX_LOG2 + 1 && MAIN_LOG2 <= KZ_ADDR_W)
  `KZ_ASSERT_INIT(a_test_width, TEST_W <= KZ_TDATA_W)

  // ---------------------------------------------------------------------------
  // Address and activity
  // ---------------------------------------------------------------------------
  logic [     KZ_ADDR_W-1:0] logical;
  logic [      KZ_ROW_W-1:0] row_field;
  logic [      KZ_COL_W-1:0] col_field;
  logic [KZ_SPARE_IDX_W-1:0] spare_index;
  logic                      in_range;
  logic                      spare_ok;
  logic                      active;
  logic                      pass_end;
  logic                      row_bit;
  logic                      col_bit;

  assign logical = kz_logical_addr(CFG, spare_region_i, order_i, op_i.down, op_i.step);

  assign in_range = spare_region_i ? ((op_i.step & ~SPARE_MASK) == '0)
                                   : ((op_i.step & ~MAIN_MASK) == '0);

  assign spare_index = logical[MUX_LOG2+:KZ_SPARE_IDX_W];
  assign spare_ok = !spare_region_i || SPARE_ROWS[spare_index];
  assign active = testing_i && op_i.valid && in_range && spare_ok;
  assign pass_end = testing_i && op_i.pass_end;

  // A permutation entry that points past the memory's own row or column bits
  // reads a zero from the extended field instead of a neighbouring field.
  assign row_field = KZ_ROW_W'(logical >> MUX_LOG2) & KZ_ROW_W'((32'd1 << ROW_LOG2) - 32'd1);
  assign col_field = KZ_COL_W'(logical & KZ_ADDR_W'((32'd1 << MUX_LOG2) - 32'd1));

  // Only bit 0 of the physical row and column select reaches the backgrounds
  assign row_bit = spare_region_i ? spare_index[0] : row_field[ROW_SOURCE] ^ ROW_INVERT;
  assign col_bit = (MUX_LOG2 == 0) ? 1'b0 : col_field[COL_SOURCE] ^ COL_INVERT;

  // ---------------------------------------------------------------------------
  // Data and byte-lane mask
  // ---------------------------------------------------------------------------
  logic [KZ_TDATA_W-1:0] data;
  logic [KZ_TDATA_W-1:0] mask;
  logic                  even_lanes;
  logic                  odd_lanes;

  kz_pattern #(
      .CFG(CFG)
  ) u_pattern (
      .bg_i  (op_i.bg),
      .pol_i (op_i.pol),
      .row_i (row_bit),
      .col_i (col_bit),
      .data_o(data)
  );

  assign even_lanes = op_i.write && (op_i.lanes != KZ_LANES_ODD);
  assign odd_lanes  = op_i.write && (op_i.lanes != KZ_LANES_EVEN);

  always_comb begin
    mask = '0;
    for (int unsigned b = 0; b < TEST_W; b++) begin
      mask[b] = b[LANE_LOG2] ? odd_lanes : even_lanes;
    end
  end

  // ---------------------------------------------------------------------------
  // Output register (S3)
  // ---------------------------------------------------------------------------
  // Address, data and descriptor load only on an active step, so idle memories
  // and the steps past a short memory's end leave the pins still.
  kz_mem_req_t       req_d;
  kz_mem_req_t       req_q;
  logic              read_q;
  logic        [1:0] pol_q;
  kz_bg_e            bg_q;
  logic              row_q;
  logic              col_q;
  logic              first_q;
  kz_pass_e          pass_q;
  logic              pass_end_q;

  always_comb begin
    req_d    = req_q;
    req_d.ce = active;
    req_d.we = active && op_i.write;
    if (active) begin
      req_d.addr      = logical;
      req_d.wdata     = data;
      req_d.wmask     = mask;
      req_d.spare_row = spare_region_i;
      req_d.raw       = raw_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q  <= '0;
      read_q <= 1'b0;
      pol_q  <= '0;
      bg_q   <= KZ_BGI_SOLID;
      row_q  <= 1'b0;
      col_q  <= 1'b0;

      first_q    <= 1'b0;
      pass_q     <= KZ_PASS_PREDICT;
      pass_end_q <= 1'b0;
    end else begin
      req_q  <= req_d;
      read_q <= active && !op_i.write;

      first_q    <= active && op_i.first;
      pass_end_q <= pass_end;
      if (active || pass_end) begin
        pass_q <= op_i.pass;
      end

      if (active) begin
        pol_q <= op_i.pol;
        bg_q  <= op_i.bg;
        row_q <= row_bit;
        col_q <= col_bit;
      end
    end
  end

  assign req_o  = req_q;
  assign read_o = read_q;
  assign pol_o  = pol_q;
  assign bg_o   = bg_q;
  assign row_o  = row_q;
  assign col_o  = col_q;

  assign first_o    = first_q;
  assign pass_o     = pass_q;
  assign pass_end_o = pass_end_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_KNOWN(a_ce_known, req_q.ce, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_read_and_write, read_q && req_q.we, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_we_without_ce, req_q.we && !req_q.ce, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_step_past_depth, req_q.ce && ((req_q.addr & ~MAIN_MASK) != '0), clk_i, rst_ni)

endmodule
