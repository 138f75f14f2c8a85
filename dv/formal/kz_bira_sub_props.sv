// =============================================================================
// kz_bira_sub_props.sv : spare line properties of kz_bira_sub
// =============================================================================

`include "kz_assert.svh"

module kz_bira_sub_props
  import kz_pkg::*;
#(
    parameter  int unsigned ROWS      = 2,
    parameter  int unsigned COLS      = 2,
    parameter  int unsigned ROW_LINES = 4,
    parameter  int unsigned COL_LINES = 4,
    localparam int unsigned COL_SLOTS = (COLS > 0) ? COLS : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of kz_bira_sub
    input logic                                clear_i,
    input logic [          2:0]                row_limit_i,
    input logic [          2:0]                col_limit_i,
    input logic [ROW_LINES-1:0]                row_entry_i,
    input logic [COL_SLOTS-1:0][COL_LINES-1:0] bit_entry_i,
    // With one spare column or none the pair rule is empty
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [COL_SLOTS-1:0]                bit_valid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                failed_o,
    input logic [          2:0]                row_count_o,
    input logic [ROW_LINES-1:0]                rows_o,
    input logic [          2:0]                col_count_o,
    input logic [COL_LINES-1:0]                cols_o
);

  logic clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Analyzer and line tables
  // ---------------------------------------------------------------------------
  `KZ_ASSUME(e_row_limit, row_limit_i <= 3'(ROWS), clk_i, rst_ni)
  `KZ_ASSUME(e_col_limit, col_limit_i <= 3'(COLS), clk_i, rst_ni)
  `KZ_ASSUME(e_limits_still, clear_q || ((row_limit_i == $past(row_limit_i)
             ) && (col_limit_i == $past(col_limit_i))), clk_i, rst_ni)
  `KZ_ASSUME(e_row_entry, $countones(row_entry_i) <= 1, clk_i, rst_ni)

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_bit
    `KZ_ASSUME(e_bit_entry, $countones(bit_entry_i[k]) <= 1, clk_i, rst_ni)

    for (genvar l = k + 1; l < COL_SLOTS; l++) begin : g_other
      `KZ_ASSUME(e_bits_distinct,
                 !(bit_valid_i[k] && bit_valid_i[l]) || ((bit_entry_i[k] & bit_entry_i[l]) == '0),
                 clk_i, rst_ni)
    end
  end

  // ---------------------------------------------------------------------------
  // Spare lines
  // ---------------------------------------------------------------------------
  // A line taken twice would leave the count above the lines held. A take
  // with a full line table sets failed and holds no line.
  `KZ_ASSERT(a_rows_spare, row_count_o <= 3'(ROWS), clk_i, rst_ni)
  `KZ_ASSERT(a_cols_spare, col_count_o <= 3'(COLS), clk_i, rst_ni)
  `KZ_ASSERT(a_row_once, failed_o || (row_count_o == 3'($countones(rows_o))), clk_i, rst_ni)
  `KZ_ASSERT(a_col_once, failed_o || (col_count_o == 3'($countones(cols_o))), clk_i, rst_ni)

endmodule

bind kz_bira_sub kz_bira_sub_props #(
    .ROWS     (ROWS),
    .COLS     (COLS),
    .ROW_LINES(ROW_LINES),
    .COL_LINES(COL_LINES)
) u_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear_i),
    .row_limit_i(row_limit_i),
    .col_limit_i(col_limit_i),
    .row_entry_i(row_entry_i),
    .bit_entry_i(bit_entry_i),
    .bit_valid_i(bit_valid_i),
    .failed_o   (failed_o),
    .row_count_o(row_count_o),
    .rows_o     (rows_o),
    .col_count_o(col_count_o),
    .cols_o     (cols_o)
);
