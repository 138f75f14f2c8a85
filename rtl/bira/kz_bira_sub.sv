// =============================================================================
// kz_bira_sub.sv : one fixed-order spare allocator
// =============================================================================

module kz_bira_sub
  import kz_pkg::*;
#(
    parameter  int unsigned                       ROWS      = 2,
    parameter  int unsigned                       COLS      = 2,
    parameter  int unsigned                       ROW_W     = 8,
    parameter  int unsigned                       BIT_W     = 7,
    parameter  logic        [KZ_BIRA_ORDER_W-1:0] ORDER     = '0,
    localparam int unsigned                       ROW_SLOTS = (ROWS > 0) ? ROWS : 1,
    localparam int unsigned                       COL_SLOTS = (COLS > 0) ? COLS : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       clear_i,
    input logic [2:0] row_limit_i,
    input logic [2:0] col_limit_i,

    // Pre-decoded fail or spare-row check
    input logic                                 fail_i,
    input logic                                 check_i,
    input logic [KZ_SPARE_IDX_W-1:0]            check_row_i,
    input logic [         ROW_W-1:0]            row_i,
    input logic                                 must_i,
    input logic [     COL_SLOTS-1:0][BIT_W-1:0] bit_i,
    input logic [     COL_SLOTS-1:0]            bit_valid_i,

    output logic                               failed_o,
    output logic [             2:0]            row_count_o,
    output logic [   ROW_SLOTS-1:0][ROW_W-1:0] rows_o,
    output logic [             2:0]            col_count_o,
    output logic [   COL_SLOTS-1:0][BIT_W-1:0] cols_o,
    output logic [KZ_SPARE_MAX-1:0]            covered_o
);

  `include "kz_assert.svh"

  `KZ_ASSERT_INIT(a_spares, ROWS <= KZ_SPARE_MAX && COLS <= KZ_SPARE_MAX)

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                               failed_q;
  logic                               failed_d;
  logic [             2:0]            row_count_q;
  logic [             2:0]            row_count_d;
  logic [   ROW_SLOTS-1:0][ROW_W-1:0] rows_q;
  logic [   ROW_SLOTS-1:0][ROW_W-1:0] rows_d;
  logic [             2:0]            col_count_q;
  logic [             2:0]            col_count_d;
  logic [   COL_SLOTS-1:0][BIT_W-1:0] cols_q;
  logic [   COL_SLOTS-1:0][BIT_W-1:0] cols_d;
  logic [KZ_SPARE_MAX-1:0]            covered_q;
  logic [KZ_SPARE_MAX-1:0]            covered_d;

  // ---------------------------------------------------------------------------
  // Hits on lines already taken
  // ---------------------------------------------------------------------------
  logic                               row_hit;
  logic [   COL_SLOTS-1:0]            bit_hit;

  always_comb begin
    row_hit = 1'b0;
    for (int unsigned i = 0; i < ROW_SLOTS; i++) begin
      if (3'(i) < row_count_q && rows_q[i] == row_i) begin
        row_hit = 1'b1;
      end
    end
  end

  always_comb begin
    bit_hit = '0;
    for (int unsigned k = 0; k < COL_SLOTS; k++) begin
      for (int unsigned j = 0; j < COL_SLOTS; j++) begin
        if (3'(j) < col_count_q && cols_q[j] == bit_i[k]) begin
          bit_hit[k] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  // The bits of one read are walked in increasing order within the cycle, so
  // a fail in the next cycle already sees every line this one took.
  logic done;
  logic take_row;

  always_comb begin
    failed_d    = failed_q;
    row_count_d = row_count_q;
    rows_d      = rows_q;
    col_count_d = col_count_q;
    cols_d      = cols_q;
    covered_d   = covered_q;
    done        = 1'b0;
    take_row    = 1'b0;

    if (clear_i) begin
      failed_d    = 1'b0;
      row_count_d = '0;
      rows_d      = '0;
      col_count_d = '0;
      cols_d      = '0;
      covered_d   = '0;
    end else if (check_i) begin
      covered_d[check_row_i] = ((bit_valid_i & ~bit_hit) == '0);
    end else if (fail_i && !failed_q && !row_hit) begin
      if (must_i) begin
        if (row_count_q < row_limit_i) begin
          for (int unsigned i = 0; i < ROW_SLOTS; i++) begin
            if (3'(i) == row_count_q) begin
              rows_d[i] = row_i;
            end
          end
          row_count_d = row_count_q + 3'd1;
        end else begin
          failed_d = 1'b1;
        end
      end else begin
        for (int unsigned k = 0; k < COL_SLOTS; k++) begin
          if (!done && bit_valid_i[k] && !bit_hit[k]) begin
            if (row_count_d == row_limit_i && col_count_d == col_limit_i) begin
              failed_d = 1'b1;
              done     = 1'b1;
            end else begin
              take_row = ORDER[row_count_d+col_count_d];
              if (row_count_d == row_limit_i) begin
                take_row = 1'b0;
              end
              if (col_count_d == col_limit_i) begin
                take_row = 1'b1;
              end
              if (take_row) begin
                for (int unsigned i = 0; i < ROW_SLOTS; i++) begin
                  if (3'(i) == row_count_d) begin
                    rows_d[i] = row_i;
                  end
                end
                row_count_d = row_count_d + 3'd1;
                done        = 1'b1;
              end else begin
                for (int unsigned j = 0; j < COL_SLOTS; j++) begin
                  if (3'(j) == col_count_d) begin
                    cols_d[j] = bit_i[k];
                  end
                end
                col_count_d = col_count_d + 3'd1;
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q    <= 1'b0;
      row_count_q <= '0;
      rows_q      <= '0;
      col_count_q <= '0;
      cols_q      <= '0;
      covered_q   <= '0;
    end else begin
      failed_q    <= failed_d;
      row_count_q <= row_count_d;
      rows_q      <= rows_d;
      col_count_q <= col_count_d;
      cols_q      <= cols_d;
      covered_q   <= covered_d;
    end
  end

  assign failed_o    = failed_q;
  assign row_count_o = row_count_q;
  assign rows_o      = rows_q;
  assign col_count_o = col_count_q;
  assign cols_o      = cols_q;
  assign covered_o   = covered_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_NEVER(a_fail_and_check, fail_i && check_i, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_row_limit, row_count_q > row_limit_i && !clear_i, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_col_limit, col_count_q > col_limit_i && !clear_i, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_rows_over, row_count_q > 3'(ROWS), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_cols_over, col_count_q > 3'(COLS), clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(a_state_known, {failed_q, row_count_q, col_count_q}, clk_i, rst_ni)

endmodule
