// =============================================================================
// kz_bira_spares_props.sv : spare-row record properties of kz_bira_spares
// =============================================================================

`include "kz_assert.svh"

module kz_bira_spares_props
  import kz_pkg::*;
#(
    parameter  int unsigned ROWS      = 2,
    parameter  int unsigned COLS      = 2,
    parameter  int unsigned BIT_W     = 7,
    localparam int unsigned COL_SLOTS = (COLS > 0) ? COLS : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of kz_bira_spares
    input logic                               spare_start_i,
    input logic                               op_main_i,
    input logic                               op_spare_i,
    // With one spare column or none the pair rule is empty
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [   COL_SLOTS-1:0][BIT_W-1:0] op_bits_i,
    input logic [   COL_SLOTS-1:0]            op_valid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [KZ_SPARE_MAX-1:0]            rows_sound_o
);

  // ---------------------------------------------------------------------------
  // Decoded operation
  // ---------------------------------------------------------------------------
  `KZ_ASSUME(e_main_or_spare, !(op_main_i && op_spare_i), clk_i, rst_ni)

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_bit
    for (genvar l = k + 1; l < COL_SLOTS; l++) begin : g_other
      `KZ_ASSUME(e_bits_distinct,
                 !(op_spare_i && op_valid_i[k] && op_valid_i[l]) || (op_bits_i[k] != op_bits_i[l]),
                 clk_i, rst_ni)
    end
  end

  // ---------------------------------------------------------------------------
  // Spare rows
  // ---------------------------------------------------------------------------
  // A faulty spare row is found only by the spare-region run, so it stays
  // unusable until the next one starts.
  logic                    spare_start_q;
  logic [KZ_SPARE_MAX-1:0] rows_sound_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spare_start_q <= 1'b0;
      rows_sound_q  <= '1;
    end else begin
      spare_start_q <= spare_start_i;
      rows_sound_q  <= rows_sound_o;
    end
  end

  `KZ_ASSERT(a_sound_on_start, spare_start_q || ((rows_sound_o & ~rows_sound_q) == '0), clk_i,
             rst_ni)

endmodule

bind kz_bira_spares kz_bira_spares_props #(
    .ROWS (ROWS),
    .COLS (COLS),
    .BIT_W(BIT_W)
) u_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .spare_start_i(spare_start_i),
    .op_main_i    (op_main_i),
    .op_spare_i   (op_spare_i),
    .op_bits_i    (op_bits_i),
    .op_valid_i   (op_valid_i),
    .rows_sound_o (rows_sound_o)
);
