// =============================================================================
// kz_bira_spares_formal.sv : proof harness of kz_bira_spares
// =============================================================================

module kz_bira_spares_formal
  import kz_pkg::*;
#(
    parameter  int unsigned ROWS      = 2,
    parameter  int unsigned COLS      = 2,
    parameter  int unsigned BIT_W     = 4,
    localparam int unsigned COL_SLOTS = (COLS > 0) ? COLS : 1
) (
    input logic                                        clk_i,
    input logic                                        main_start_i,
    input logic                                        spare_start_i,
    input logic [  KZ_SPARE_MAX-1:0]                   held_col_en_i,
    input logic [  KZ_SPARE_MAX-1:0][KZ_BIT_IDX_W-1:0] held_col_bit_i,
    input logic [KZ_SPARE_IDX_W-1:0]                   replay_row_i,
    input logic                                        op_main_i,
    input logic                                        op_spare_i,
    input logic [KZ_SPARE_IDX_W-1:0]                   op_index_i,
    input logic                                        op_must_i,
    input logic [     COL_SLOTS-1:0][       BIT_W-1:0] op_bits_i,
    input logic [     COL_SLOTS-1:0]                   op_valid_i,
    input logic [     COL_SLOTS-1:0]                   op_cols_i
);

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  kz_bira_spares #(
      .ROWS (ROWS),
      .COLS (COLS),
      .BIT_W(BIT_W)
  ) u_spares (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .main_start_i  (main_start_i),
      .spare_start_i (spare_start_i),
      .held_col_en_i (held_col_en_i),
      .held_col_bit_i(held_col_bit_i),
      .replay_row_i  (replay_row_i),
      .replay_bits_o (),
      .replay_valid_o(),
      .op_main_i     (op_main_i),
      .op_spare_i    (op_spare_i),
      .op_index_i    (op_index_i),
      .op_must_i     (op_must_i),
      .op_bits_i     (op_bits_i),
      .op_valid_i    (op_valid_i),
      .op_cols_i     (op_cols_i),
      .rows_sound_o  (),
      .cols_usable_o ()
  );

endmodule
