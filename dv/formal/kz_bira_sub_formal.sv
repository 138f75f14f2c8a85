// =============================================================================
// kz_bira_sub_formal.sv : proof harness of kz_bira_sub
// =============================================================================

module kz_bira_sub_formal
  import kz_pkg::*;
#(
    parameter  int unsigned                       ROWS      = 2,
    parameter  int unsigned                       COLS      = 2,
    parameter  logic        [KZ_BIRA_ORDER_W-1:0] ORDER     = '0,
    localparam int unsigned                       ROW_LINES = 4,
    localparam int unsigned                       COL_LINES = 4,
    localparam int unsigned                       COL_SLOTS = (COLS > 0) ? COLS : 1
) (
    input logic                                     clk_i,
    input logic                                     clear_i,
    input logic [               2:0]                row_limit_i,
    input logic [               2:0]                col_limit_i,
    input logic                                     fail_i,
    input logic                                     check_i,
    input logic [KZ_SPARE_IDX_W-1:0]                check_row_i,
    input logic                                     must_i,
    input logic [     ROW_LINES-1:0]                row_entry_i,
    input logic [     COL_SLOTS-1:0][COL_LINES-1:0] bit_entry_i,
    input logic [     COL_SLOTS-1:0]                bit_valid_i
);

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  kz_bira_sub #(
      .ROWS     (ROWS),
      .COLS     (COLS),
      .ROW_LINES(ROW_LINES),
      .COL_LINES(COL_LINES),
      .ORDER    (ORDER)
  ) u_sub (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .row_limit_i(row_limit_i),
      .col_limit_i(col_limit_i),
      .fail_i     (fail_i && !check_i),
      .check_i    (check_i),
      .check_row_i(check_row_i),
      .must_i     (must_i),
      .row_entry_i(row_entry_i),
      .bit_entry_i(bit_entry_i),
      .bit_valid_i(bit_valid_i),
      .failed_o   (),
      .row_count_o(),
      .rows_o     (),
      .col_count_o(),
      .cols_o     (),
      .covered_o  (),
      .take_row_o (),
      .take_bit_o ()
  );

endmodule
