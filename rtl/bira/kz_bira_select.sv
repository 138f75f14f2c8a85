// =============================================================================
// kz_bira_select.sv : verdict select and spare assignment
// =============================================================================

module kz_bira_select
  import kz_pkg::*;
#(
    parameter  int unsigned ROWS      = 2,
    parameter  int unsigned COLS      = 2,
    parameter  int unsigned SUBS      = 6,
    parameter  int unsigned ROW_W     = 8,
    parameter  int unsigned BIT_W     = 7,
    parameter  int unsigned ROW_LINES = 5,
    parameter  int unsigned COL_LINES = 4,
    localparam int unsigned ROW_SLOTS = (ROWS > 0) ? ROWS : 1,
    localparam int unsigned COL_SLOTS = (COLS > 0) ? COLS : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Verdict steps
    input logic select_i,
    input logic assign_i,

    input kz_repair_t                    held_i,
    input logic       [KZ_SPARE_MAX-1:0] rows_sound_i,
    input logic       [KZ_SPARE_MAX-1:0] cols_usable_i,

    // Sub-analyzers and line tables
    input logic [     SUBS-1:0]                   failed_i,
    input logic [     SUBS-1:0][             2:0] row_count_i,
    input logic [     SUBS-1:0][   ROW_LINES-1:0] rows_i,
    input logic [     SUBS-1:0][             2:0] col_count_i,
    input logic [     SUBS-1:0][   COL_LINES-1:0] cols_i,
    input logic [     SUBS-1:0][KZ_SPARE_MAX-1:0] covered_i,
    input logic [ROW_LINES-1:0][       ROW_W-1:0] row_table_i,
    input logic [COL_LINES-1:0][       BIT_W-1:0] col_table_i,

    // Held from the select step until the next one
    output logic       fit_o,
    output kz_repair_t repair_o
);

  `include "kz_assert.svh"

  `KZ_ASSERT_INIT(a_spares, ROWS <= KZ_SPARE_MAX && COLS <= KZ_SPARE_MAX)

  // ---------------------------------------------------------------------------
  // Select: the first sub-analyzer that fits
  // ---------------------------------------------------------------------------
  logic [        SUBS-1:0][KZ_SPARE_MAX-1:0] fit_rows;
  logic [KZ_SPARE_MAX-1:0]                   free_cols;
  logic [        SUBS-1:0]                   fit;
  logic [        SUBS-1:0]                   first_fit;
  logic                                      held_cols_ok;
  logic [KZ_SPARE_MAX-1:0]                   pick_rows;
  logic [   ROW_LINES-1:0]                   pick_row_mask;
  logic [   COL_LINES-1:0]                   pick_col_mask;

  assign held_cols_ok = (held_i.col_en & ~cols_usable_i) == '0;
  assign free_cols    = cols_usable_i & ~held_i.col_en;

  always_comb begin
    for (int unsigned k = 0; k < SUBS; k++) begin
      fit_rows[k] = rows_sound_i & covered_i[k] & ~held_i.row_en;
      fit[k] = !failed_i[k] && held_cols_ok
          && ((held_i.row_en & ~(rows_sound_i & covered_i[k])) == '0)
          && (row_count_i[k] <= 3'($countones(fit_rows[k]))) &&
          (col_count_i[k] <= 3'($countones(free_cols)));
    end
  end

  // One-hot pick, so that the masks pass through a single AND-OR
  always_comb begin
    first_fit     = fit & ~(fit - SUBS'(1));
    pick_rows     = '0;
    pick_row_mask = '0;
    pick_col_mask = '0;
    for (int unsigned k = 0; k < SUBS; k++) begin
      if (first_fit[k]) begin
        pick_rows     = pick_rows | fit_rows[k];
        pick_row_mask = pick_row_mask | rows_i[k];
        pick_col_mask = pick_col_mask | cols_i[k];
      end
    end
  end

  logic                    sel_fit_q;
  logic [KZ_SPARE_MAX-1:0] sel_rows_q;
  logic [KZ_SPARE_MAX-1:0] sel_cols_q;
  logic [   ROW_LINES-1:0] sel_row_mask_q;
  logic [   COL_LINES-1:0] sel_col_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_fit_q      <= 1'b0;
      sel_rows_q     <= '0;
      sel_cols_q     <= '0;
      sel_row_mask_q <= '0;
      sel_col_mask_q <= '0;
    end else if (select_i) begin
      sel_fit_q      <= fit != '0;
      sel_rows_q     <= pick_rows;
      sel_cols_q     <= free_cols;
      sel_row_mask_q <= pick_row_mask;
      sel_col_mask_q <= pick_col_mask;
    end
  end

  // ---------------------------------------------------------------------------
  // New lines in entry order
  // ---------------------------------------------------------------------------
  logic [ROW_SLOTS-1:0][ROW_W-1:0] sel_row_list;
  logic [COL_SLOTS-1:0][BIT_W-1:0] sel_col_list;
  logic [          2:0]            sel_row_count;
  logic [          2:0]            sel_col_count;

  always_comb begin
    sel_row_list  = '0;
    sel_col_list  = '0;
    sel_row_count = '0;
    sel_col_count = '0;
    for (int unsigned e = 0; e < ROW_LINES; e++) begin
      if (sel_row_mask_q[e]) begin
        for (int unsigned t = 0; t < ROW_SLOTS; t++) begin
          if (3'(t) == sel_row_count) begin
            sel_row_list[t] = row_table_i[e];
          end
        end
        sel_row_count = sel_row_count + 3'd1;
      end
    end
    for (int unsigned e = 0; e < COL_LINES; e++) begin
      if (sel_col_mask_q[e]) begin
        for (int unsigned t = 0; t < COL_SLOTS; t++) begin
          if (3'(t) == sel_col_count) begin
            sel_col_list[t] = col_table_i[e];
          end
        end
        sel_col_count = sel_col_count + 3'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assign: new lines to free usable spares in index order
  // ---------------------------------------------------------------------------
  kz_repair_t repair;
  logic [2:0] next_row;
  logic [2:0] next_col;

  always_comb begin
    repair   = '0;
    next_row = '0;
    next_col = '0;
    if (sel_fit_q) begin
      repair = held_i;
      for (int unsigned i = 0; i < KZ_SPARE_MAX; i++) begin
        if (sel_rows_q[i] && next_row < sel_row_count) begin
          repair.row_en[i] = 1'b1;
          for (int unsigned t = 0; t < ROW_SLOTS; t++) begin
            if (3'(t) == next_row) begin
              repair.row_addr[i] = KZ_ROW_W'(sel_row_list[t]);
            end
          end
          next_row = next_row + 3'd1;
        end
        if (sel_cols_q[i] && next_col < sel_col_count) begin
          repair.col_en[i] = 1'b1;
          for (int unsigned t = 0; t < COL_SLOTS; t++) begin
            if (3'(t) == next_col) begin
              repair.col_bit[i] = KZ_BIT_IDX_W'(sel_col_list[t]);
            end
          end
          next_col = next_col + 3'd1;
        end
      end
    end
  end

  assign fit_o    = sel_fit_q;
  assign repair_o = repair;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_NEVER(a_faulty_row_used,
                   assign_i && sel_fit_q && ((repair.row_en & ~rows_sound_i) != '0), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_faulty_col_used,
                   assign_i && sel_fit_q && ((repair.col_en & ~cols_usable_i) != '0), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(
      a_lines_left,
      assign_i && sel_fit_q && (next_row != sel_row_count || next_col != sel_col_count), clk_i,
      rst_ni)
  `KZ_ASSERT_NEVER(a_select_and_assign, select_i && assign_i, clk_i, rst_ni)

  for (genvar i = 0; i < KZ_SPARE_MAX; i++) begin : g_unique
    for (genvar j = i + 1; j < KZ_SPARE_MAX; j++) begin : g_pair
      `KZ_ASSERT_NEVER(a_row_twice,
                       assign_i && repair.row_en[i] && repair.row_en[j]
                       && repair.row_addr[i] == repair.row_addr[j],
                       clk_i, rst_ni)
      `KZ_ASSERT_NEVER(a_col_twice,
                       assign_i && repair.col_en[i] && repair.col_en[j]
                       && repair.col_bit[i] == repair.col_bit[j],
                       clk_i, rst_ni)
    end
  end

  `KZ_COVER(c_verdict_repairable, assign_i && sel_fit_q, clk_i, rst_ni)
  `KZ_COVER(c_verdict_unrepairable, assign_i && !sel_fit_q, clk_i, rst_ni)

endmodule
