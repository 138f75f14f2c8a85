// =============================================================================
// kz_bira_spares.sv : spare-row records and spare usability
// =============================================================================

module kz_bira_spares
  import kz_pkg::*;
#(
    parameter  int unsigned ROWS      = 2,
    parameter  int unsigned COLS      = 2,
    parameter  int unsigned BIT_W     = 7,
    localparam int unsigned ROW_SLOTS = (ROWS > 0) ? ROWS : 1,
    localparam int unsigned COL_SLOTS = (COLS > 0) ? COLS : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                      main_start_i,
    input logic                                      spare_start_i,
    input logic [KZ_SPARE_MAX-1:0]                   held_col_en_i,
    input logic [KZ_SPARE_MAX-1:0][KZ_BIT_IDX_W-1:0] held_col_bit_i,

    // Check word of one spare row, read during the verdict
    input  logic [KZ_SPARE_IDX_W-1:0]            replay_row_i,
    output logic [     COL_SLOTS-1:0][BIT_W-1:0] replay_bits_o,
    output logic [     COL_SLOTS-1:0]            replay_valid_o,

    // Decoded operation (S10)
    input logic                                 op_main_i,
    input logic                                 op_spare_i,
    input logic [KZ_SPARE_IDX_W-1:0]            op_index_i,
    input logic                                 op_must_i,
    input logic [     COL_SLOTS-1:0][BIT_W-1:0] op_bits_i,
    input logic [     COL_SLOTS-1:0]            op_valid_i,
    input logic [     COL_SLOTS-1:0]            op_cols_i,

    output logic [KZ_SPARE_MAX-1:0] rows_sound_o,
    output logic [KZ_SPARE_MAX-1:0] cols_usable_o
);

  `include "kz_assert.svh"

  localparam logic [KZ_SPARE_MAX-1:0] ROW_MASK = KZ_SPARE_MAX'((32'd1 << ROWS) - 32'd1);
  localparam logic [KZ_SPARE_MAX-1:0] COL_MASK = KZ_SPARE_MAX'((32'd1 << COLS) - 32'd1);

  `KZ_ASSERT_INIT(a_spares, ROWS <= KZ_SPARE_MAX && COLS <= KZ_SPARE_MAX)

  // ---------------------------------------------------------------------------
  // Check words
  // ---------------------------------------------------------------------------
  logic [ROW_SLOTS-1:0][COL_SLOTS-1:0][BIT_W-1:0] record_bits_q;
  logic [ROW_SLOTS-1:0][COL_SLOTS-1:0]            record_valid_q;
  logic [ROW_SLOTS-1:0]                           record_faulty_q;
  logic [ROW_SLOTS-1:0][COL_SLOTS-1:0]            record_cols_q;

  always_comb begin
    replay_bits_o  = '0;
    replay_valid_o = '0;
    for (int unsigned i = 0; i < ROW_SLOTS; i++) begin
      if (32'(replay_row_i) == i) begin
        replay_bits_o  = record_bits_q[i];
        replay_valid_o = record_valid_q[i];
      end
    end
    for (int unsigned k = 0; k < COL_SLOTS; k++) begin
      for (int unsigned j = 0; j < KZ_SPARE_MAX; j++) begin
        if (held_col_en_i[j] && held_col_bit_i[j] == KZ_BIT_IDX_W'(replay_bits_o[k])) begin
          replay_valid_o[k] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Spare-row records and spare-column flags
  // ---------------------------------------------------------------------------
  logic [ROW_SLOTS-1:0][COL_SLOTS-1:0][BIT_W-1:0] record_bits_d;
  logic [ROW_SLOTS-1:0][COL_SLOTS-1:0]            record_valid_d;
  logic [ROW_SLOTS-1:0]                           record_faulty_d;
  logic [ROW_SLOTS-1:0][COL_SLOTS-1:0]            record_cols_d;
  logic [COL_SLOTS-1:0]                           main_cols_q;
  logic [COL_SLOTS-1:0]                           main_cols_d;
  logic [COL_SLOTS-1:0][    BIT_W-1:0]            record_now_bits;
  logic [COL_SLOTS-1:0]                           record_now_valid;
  logic [COL_SLOTS-1:0]                           fresh;
  logic [COL_SLOTS-1:0][          2:0]            fresh_rank;
  logic [          2:0]                           record_count;
  logic [          2:0]                           fresh_count;

  // Records fill from slot 0 and the bits of one read differ, so every new
  // bit finds its slot from its rank among the new bits in parallel.
  always_comb begin
    record_now_bits  = '0;
    record_now_valid = '0;
    for (int unsigned i = 0; i < ROW_SLOTS; i++) begin
      if (32'(op_index_i) == i) begin
        record_now_bits  = record_bits_q[i];
        record_now_valid = record_valid_q[i];
      end
    end
    fresh = '0;
    for (int unsigned k = 0; k < COL_SLOTS; k++) begin
      fresh[k] = op_valid_i[k];
      for (int unsigned s = 0; s < COL_SLOTS; s++) begin
        if (record_now_valid[s] && record_now_bits[s] == op_bits_i[k]) begin
          fresh[k] = 1'b0;
        end
      end
    end
    fresh_rank = '0;
    for (int unsigned k = 1; k < COL_SLOTS; k++) begin
      fresh_rank[k] = fresh_rank[k-1] + 3'(fresh[k-1]);
    end
    record_count = 3'($countones(record_now_valid));
    fresh_count  = 3'($countones(fresh));
  end

  always_comb begin
    record_bits_d   = record_bits_q;
    record_valid_d  = record_valid_q;
    record_faulty_d = record_faulty_q;
    record_cols_d   = record_cols_q;
    main_cols_d     = main_cols_q;

    if (spare_start_i) begin
      record_bits_d   = '0;
      record_valid_d  = '0;
      record_faulty_d = '0;
      record_cols_d   = '0;
    end else if (op_spare_i) begin
      for (int unsigned i = 0; i < ROW_SLOTS; i++) begin
        if (ROW_MASK[i] && 32'(op_index_i) == i) begin
          record_cols_d[i] = record_cols_q[i] | op_cols_i;
          if (op_must_i || (4'(record_count) + 4'(fresh_count) > 4'(COLS))) begin
            record_faulty_d[i] = 1'b1;
          end
          if (!op_must_i) begin
            for (int unsigned k = 0; k < COL_SLOTS; k++) begin
              for (int unsigned t = 0; t < COL_SLOTS; t++) begin
                if (fresh[k] && record_count + fresh_rank[k] == 3'(t)) begin
                  record_bits_d[i][t]  = op_bits_i[k];
                  record_valid_d[i][t] = 1'b1;
                end
              end
            end
          end
        end
      end
    end

    if (main_start_i) begin
      main_cols_d = '0;
    end else if (op_main_i && !op_must_i) begin
      main_cols_d = main_cols_q | op_cols_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_bits_q   <= '0;
      record_valid_q  <= '0;
      record_faulty_q <= '0;
      record_cols_q   <= '0;
      main_cols_q     <= '0;
    end else begin
      record_bits_q   <= record_bits_d;
      record_valid_q  <= record_valid_d;
      record_faulty_q <= record_faulty_d;
      record_cols_q   <= record_cols_d;
      main_cols_q     <= main_cols_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Spare usability
  // ---------------------------------------------------------------------------
  always_comb begin
    rows_sound_o  = '0;
    cols_usable_o = COL_MASK;
    for (int unsigned i = 0; i < ROW_SLOTS; i++) begin
      rows_sound_o[i] = ROW_MASK[i] && !record_faulty_q[i];
    end
    for (int unsigned j = 0; j < COL_SLOTS; j++) begin
      if (main_cols_q[j]) begin
        cols_usable_o[j] = 1'b0;
      end
      for (int unsigned i = 0; i < ROW_SLOTS; i++) begin
        if (ROW_MASK[i] && !record_faulty_q[i] && record_cols_q[i][j]) begin
          cols_usable_o[j] = 1'b0;
        end
      end
    end
    cols_usable_o = cols_usable_o & COL_MASK;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_NEVER(a_sound_past_spares, (rows_sound_o & ~ROW_MASK) != '0, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_usable_past_spares, (cols_usable_o & ~COL_MASK) != '0, clk_i, rst_ni)

  for (genvar i = 0; i < ROW_SLOTS; i++) begin : g_record
    // A record fills from slot 0 and never holds a bit twice
    for (genvar t = 1; t < COL_SLOTS; t++) begin : g_fill
      `KZ_ASSERT_NEVER(a_record_gap, record_valid_q[i][t] && !record_valid_q[i][t-1], clk_i, rst_ni)
      for (genvar s = 0; s < t; s++) begin : g_other
        `KZ_ASSERT_NEVER(a_record_twice,
                         record_valid_q[i][t] && record_valid_q[i][s]
                         && record_bits_q[i][t] == record_bits_q[i][s],
                         clk_i, rst_ni)
      end
    end
    if (i >= ROWS) begin : g_missing
      `KZ_ASSERT_NEVER(a_missing_row_recorded,
                       record_faulty_q[i] || record_valid_q[i] != '0 || record_cols_q[i] != '0,
                       clk_i, rst_ni)
    end
  end

endmodule
