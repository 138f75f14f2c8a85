// =============================================================================
// kz_bira.sv : redundancy analyzer of one memory
// =============================================================================

module kz_bira
  import kz_pkg::*;
#(
    parameter kz_mem_cfg_t CFG   = KZ_DEFAULT_CFG[1],
    parameter int unsigned INDEX = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input kz_bira_ctl_t ctl_i,
    input kz_repair_t   segment_i,

    // Compare stage of the collar (S8)
    input logic                  fail_i,
    input logic [KZ_TDATA_W-1:0] syndrome_i,
    input logic [  KZ_ROW_W-1:0] row_i,

    output kz_bira_sol_t sol_o
);

  `include "kz_assert.svh"

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned WIDTH     = 32'(CFG.width);
  localparam int unsigned ROWS      = 32'(CFG.spare_rows);
  localparam int unsigned COLS      = 32'(CFG.spare_cols);
  localparam int unsigned ROW_W     = 32'(CFG.depth_log2) - 32'(CFG.mux_log2);
  localparam int unsigned BIT_W     = $clog2(WIDTH);
  localparam int unsigned COL_SLOTS = (COLS > 0) ? COLS : 1;
  localparam int unsigned SUBS      = kz_bira_subs(CFG.spare_rows, CFG.spare_cols);
  localparam int unsigned ROW_LINES = kz_bira_row_lines(CFG.spare_rows, CFG.spare_cols);
  localparam int unsigned COL_LINES = kz_bira_col_lines(CFG.spare_rows, CFG.spare_cols);
  localparam int unsigned STEP_W    = 3;
  // verilog_format: on

  localparam logic [KZ_TDATA_W-1:0] TEST_MASK = KZ_TDATA_W'((77'd1 << (WIDTH + COLS)) - 77'd1);

  // Held lines keep only the bits the memory has, so the unused upper flops
  // of the held and solution registers fold away in synthesis.
  localparam logic [KZ_ROW_W-1:0] ROW_ADDR_MASK = KZ_ROW_W'((32'd1 << ROW_W) - 32'd1);
  localparam logic [KZ_BIT_IDX_W-1:0] COL_BIT_MASK = KZ_BIT_IDX_W'((32'd1 << BIT_W) - 32'd1);

  localparam logic [KZ_SPARE_MAX-1:0] ROW_MASK = KZ_SPARE_MAX'((32'd1 << ROWS) - 32'd1);
  localparam logic [KZ_SPARE_MAX-1:0] COL_MASK = KZ_SPARE_MAX'((32'd1 << COLS) - 32'd1);

  // Verdict steps after finish: four spare-row checks, select, assign. The
  // checks start one cycle after finish, so the last fail of the run has left
  // the two pre-decode stages before the records are read.
  localparam logic [STEP_W-1:0] STEP_IDLE = 3'd0;
  localparam logic [STEP_W-1:0] STEP_LAST_CHECK = 3'd4;
  localparam logic [STEP_W-1:0] STEP_SELECT = 3'd6;
  localparam logic [STEP_W-1:0] STEP_ASSIGN = 3'd7;

  `KZ_ASSERT_INIT(a_spares, ROWS <= KZ_SPARE_MAX && COLS <= KZ_SPARE_MAX)
  `KZ_ASSERT_INIT(a_subs, SUBS >= 1 && SUBS <= KZ_BIRA_SUB_MAX)
  `KZ_ASSERT_INIT(a_index, INDEX < KZ_NUM_MEMS)
  `KZ_ASSERT_INIT(a_latency, 32'(STEP_ASSIGN) + 2 <= KZ_BIRA_VERDICT_LAT)

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------
  logic                    member_q;
  logic                    spare_run_q;
  logic                    main_start;
  logic                    spare_start;
  kz_repair_t              held_q;
  logic       [       2:0] row_limit_q;
  logic       [       2:0] col_limit_q;
  logic       [STEP_W-1:0] step_q;
  logic       [STEP_W-1:0] step_d;
  logic                    verdict_spare_q;
  logic                    verdict_complete_q;
  logic                    verdict_start;
  logic                    transparent_start;

  assign main_start    = ctl_i.start && ctl_i.raw && ctl_i.mask[INDEX] && !ctl_i.spare_region;
  assign spare_start   = ctl_i.start && ctl_i.raw && ctl_i.mask[INDEX] && ctl_i.spare_region;
  assign verdict_start = ctl_i.finish && member_q;
  assign transparent_start = ctl_i.start && ctl_i.transparent && ctl_i.mask[INDEX];

  always_comb begin
    step_d = step_q;
    if (verdict_start) begin
      step_d = 3'd1;
    end else if (step_q == STEP_ASSIGN) begin
      step_d = STEP_IDLE;
    end else if (step_q != STEP_IDLE) begin
      step_d = step_q + 3'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q           <= 1'b0;
      spare_run_q        <= 1'b0;
      held_q             <= '0;
      row_limit_q        <= '0;
      col_limit_q        <= '0;
      step_q             <= STEP_IDLE;
      verdict_spare_q    <= 1'b0;
      verdict_complete_q <= 1'b0;
    end else begin
      step_q <= step_d;
      if (ctl_i.start) begin
        member_q    <= main_start || spare_start;
        spare_run_q <= ctl_i.spare_region;
      end else if (ctl_i.finish) begin
        member_q <= 1'b0;
      end
      if (main_start) begin
        held_q.row_en <= segment_i.row_en & ROW_MASK;
        held_q.col_en <= segment_i.col_en & COL_MASK;
        row_limit_q   <= 3'(ROWS) - 3'($countones(segment_i.row_en & ROW_MASK));
        col_limit_q   <= 3'(COLS) - 3'($countones(segment_i.col_en & COL_MASK));
        for (int unsigned i = 0; i < KZ_SPARE_MAX; i++) begin
          held_q.row_addr[i] <= (segment_i.row_en[i] && ROW_MASK[i])
                                ? (segment_i.row_addr[i] & ROW_ADDR_MASK) : '0;
          held_q.col_bit[i]  <= (segment_i.col_en[i] && COL_MASK[i])
                                ? (segment_i.col_bit[i] & COL_BIT_MASK) : '0;
        end
      end
      if (verdict_start) begin
        verdict_spare_q    <= spare_run_q;
        verdict_complete_q <= ctl_i.complete;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pre-decode (S8 to S9)
  // ---------------------------------------------------------------------------
  logic                 take;
  logic [    WIDTH-1:0] data_fail;
  logic [COL_SLOTS-1:0] spare_fail;
  logic [    WIDTH-1:0] held_cols;
  logic                 held_row_hit;
  logic [    WIDTH-1:0] search;
  logic                 must;

  assign take      = member_q && fail_i;
  assign data_fail = syndrome_i[WIDTH-1:0];
  assign must      = $countones(data_fail) > COLS;

  if (COLS > 0) begin : g_spare_fail
    assign spare_fail = syndrome_i[WIDTH+:COL_SLOTS];
  end else begin : g_no_spare_fail
    assign spare_fail = '0;
  end

  always_comb begin
    held_cols    = '0;
    held_row_hit = 1'b0;
    for (int unsigned j = 0; j < KZ_SPARE_MAX; j++) begin
      if (held_q.col_en[j] && 32'(held_q.col_bit[j]) < WIDTH) begin
        held_cols[held_q.col_bit[j][BIT_W-1:0]] = 1'b1;
      end
      if (held_q.row_en[j] && held_q.row_addr[j] == row_i) begin
        held_row_hit = 1'b1;
      end
    end
  end

  // A spare row keeps every failing data bit, a main row only those that no
  // held column repairs.
  assign search = spare_run_q ? data_fail : (data_fail & ~held_cols);

  logic                      pre_main_q;
  logic                      pre_sub_q;
  logic                      pre_spare_q;
  logic [         ROW_W-1:0] pre_row_q;
  logic [KZ_SPARE_IDX_W-1:0] pre_index_q;
  logic                      pre_must_q;
  logic [     COL_SLOTS-1:0] pre_cols_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_main_q  <= 1'b0;
      pre_sub_q   <= 1'b0;
      pre_spare_q <= 1'b0;
      pre_row_q   <= '0;
      pre_index_q <= '0;
      pre_must_q  <= 1'b0;
      pre_cols_q  <= '0;
    end else begin
      pre_main_q  <= take && !spare_run_q;
      pre_sub_q   <= take && !spare_run_q && !held_row_hit && (search != '0);
      pre_spare_q <= take && spare_run_q;
      if (take) begin
        pre_row_q   <= row_i[ROW_W-1:0];
        pre_index_q <= row_i[KZ_SPARE_IDX_W-1:0];
        pre_must_q  <= must;
        pre_cols_q  <= spare_fail;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Failing bit positions (S8 to S9)
  // ---------------------------------------------------------------------------
  logic [COL_SLOTS-1:0][BIT_W-1:0] found;
  logic [COL_SLOTS-1:0]            found_valid;

  kz_bira_find #(
      .WIDTH(WIDTH),
      .COLS (COLS)
  ) u_find (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .take_i       (take),
      .search_i     (search),
      .found_o      (found),
      .found_valid_o(found_valid)
  );

  // ---------------------------------------------------------------------------
  // Decoded operation (S10)
  // ---------------------------------------------------------------------------
  logic                                 replay;
  logic [KZ_SPARE_IDX_W-1:0]            replay_row;
  logic [     COL_SLOTS-1:0][BIT_W-1:0] replay_bits;
  logic [     COL_SLOTS-1:0]            replay_valid;

  logic                                 op_main_q;
  logic                                 op_sub_q;
  logic                                 op_spare_q;
  logic                                 op_check_q;
  logic [KZ_SPARE_IDX_W-1:0]            op_index_q;
  logic [         ROW_W-1:0]            op_row_q;
  logic                                 op_must_q;
  logic [     COL_SLOTS-1:0][BIT_W-1:0] op_bits_q;
  logic [     COL_SLOTS-1:0]            op_valid_q;
  logic [     COL_SLOTS-1:0]            op_cols_q;

  assign replay     = (step_q != STEP_IDLE) && (step_q <= STEP_LAST_CHECK);
  assign replay_row = KZ_SPARE_IDX_W'(step_q - 3'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_main_q  <= 1'b0;
      op_sub_q   <= 1'b0;
      op_spare_q <= 1'b0;
      op_check_q <= 1'b0;
      op_index_q <= '0;
      op_row_q   <= '0;
      op_must_q  <= 1'b0;
      op_bits_q  <= '0;
      op_valid_q <= '0;
      op_cols_q  <= '0;
    end else begin
      op_main_q  <= pre_main_q && !replay;
      op_sub_q   <= pre_sub_q && !replay;
      op_spare_q <= pre_spare_q && !replay;
      op_check_q <= replay;
      if (replay) begin
        op_index_q <= replay_row;
        op_must_q  <= 1'b0;
        op_bits_q  <= replay_bits;
        op_valid_q <= replay_valid;
        op_cols_q  <= '0;
      end else if (pre_main_q || pre_spare_q) begin
        op_index_q <= pre_index_q;
        op_row_q   <= pre_row_q;
        op_must_q  <= pre_must_q;
        op_bits_q  <= found;
        op_valid_q <= found_valid;
        op_cols_q  <= pre_cols_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Spare-row records and spare usability
  // ---------------------------------------------------------------------------
  logic [KZ_SPARE_MAX-1:0] rows_sound;
  logic [KZ_SPARE_MAX-1:0] cols_usable;

  kz_bira_spares #(
      .ROWS (ROWS),
      .COLS (COLS),
      .BIT_W(BIT_W)
  ) u_spares (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .main_start_i  (main_start),
      .spare_start_i (spare_start),
      .held_col_en_i (held_q.col_en),
      .held_col_bit_i(held_q.col_bit),
      .replay_row_i  (replay_row),
      .replay_bits_o (replay_bits),
      .replay_valid_o(replay_valid),
      .op_main_i     (op_main_q),
      .op_spare_i    (op_spare_q),
      .op_index_i    (op_index_q),
      .op_must_i     (op_must_q),
      .op_bits_i     (op_bits_q),
      .op_valid_i    (op_valid_q),
      .op_cols_i     (op_cols_q),
      .rows_sound_o  (rows_sound),
      .cols_usable_o (cols_usable)
  );

  // ---------------------------------------------------------------------------
  // Line tables (S10)
  // ---------------------------------------------------------------------------
  logic [     SUBS-1:0]                   sub_failed;
  logic [     SUBS-1:0][             2:0] sub_row_count;
  logic [     SUBS-1:0][   ROW_LINES-1:0] sub_rows;
  logic [     SUBS-1:0][             2:0] sub_col_count;
  logic [     SUBS-1:0][   COL_LINES-1:0] sub_cols;
  logic [     SUBS-1:0][KZ_SPARE_MAX-1:0] sub_covered;
  logic [     SUBS-1:0]                   sub_take_row;
  logic [     SUBS-1:0][   COL_SLOTS-1:0] sub_take_bit;
  logic [ROW_LINES-1:0]                   row_entry;
  logic [COL_SLOTS-1:0][   COL_LINES-1:0] bit_entry;
  logic [ROW_LINES-1:0][       ROW_W-1:0] row_table;
  logic [COL_LINES-1:0][       BIT_W-1:0] col_table;

  kz_bira_lines #(
      .SUBS     (SUBS),
      .COLS     (COLS),
      .ROW_W    (ROW_W),
      .BIT_W    (BIT_W),
      .ROW_LINES(ROW_LINES),
      .COL_LINES(COL_LINES)
  ) u_lines (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .fail_i     (op_sub_q),
      .row_i      (op_row_q),
      .bit_i      (op_bits_q),
      .bit_valid_i(op_valid_q),
      .failed_i   (sub_failed),
      .rows_i     (sub_rows),
      .cols_i     (sub_cols),
      .take_row_i (sub_take_row),
      .take_bit_i (sub_take_bit),
      .row_entry_o(row_entry),
      .bit_entry_o(bit_entry),
      .row_table_o(row_table),
      .col_table_o(col_table)
  );

  // ---------------------------------------------------------------------------
  // Sub-analyzers (S10)
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < SUBS; k++) begin : g_sub
    kz_bira_sub #(
        .ROWS     (ROWS),
        .COLS     (COLS),
        .ROW_LINES(ROW_LINES),
        .COL_LINES(COL_LINES),
        .ORDER    (kz_bira_order(CFG.spare_rows, CFG.spare_cols, k))
    ) u_sub (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (main_start),
        .row_limit_i(row_limit_q),
        .col_limit_i(col_limit_q),
        .fail_i     (op_sub_q),
        .check_i    (op_check_q),
        .check_row_i(op_index_q),
        .must_i     (op_must_q),
        .row_entry_i(row_entry),
        .bit_entry_i(bit_entry),
        .bit_valid_i(op_valid_q),
        .failed_o   (sub_failed[k]),
        .row_count_o(sub_row_count[k]),
        .rows_o     (sub_rows[k]),
        .col_count_o(sub_col_count[k]),
        .cols_o     (sub_cols[k]),
        .covered_o  (sub_covered[k]),
        .take_row_o (sub_take_row[k]),
        .take_bit_o (sub_take_bit[k])
    );
  end

  // ---------------------------------------------------------------------------
  // Select and assign
  // ---------------------------------------------------------------------------
  logic       sel_fit;
  kz_repair_t repair;

  kz_bira_select #(
      .ROWS     (ROWS),
      .COLS     (COLS),
      .SUBS     (SUBS),
      .ROW_W    (ROW_W),
      .BIT_W    (BIT_W),
      .ROW_LINES(ROW_LINES),
      .COL_LINES(COL_LINES)
  ) u_select (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .select_i     (step_q == STEP_SELECT),
      .assign_i     (step_q == STEP_ASSIGN),
      .held_i       (held_q),
      .rows_sound_i (rows_sound),
      .cols_usable_i(cols_usable),
      .failed_i     (sub_failed),
      .row_count_i  (sub_row_count),
      .rows_i       (sub_rows),
      .col_count_i  (sub_col_count),
      .cols_i       (sub_cols),
      .covered_i    (sub_covered),
      .row_table_i  (row_table),
      .col_table_i  (col_table),
      .fit_o        (sel_fit),
      .repair_o     (repair)
  );

  // ---------------------------------------------------------------------------
  // Solution
  // ---------------------------------------------------------------------------
  kz_repair_t repair_q;
  logic       repairable_q;
  logic       valid_q;
  logic       spares_tested_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_q        <= '0;
      repairable_q    <= 1'b0;
      valid_q         <= 1'b0;
      spares_tested_q <= 1'b0;
    end else begin
      // A transparent run leaves the analyzer idle but makes its solution
      // stale, so soft repair and burns wait for the next raw run.
      if (main_start || transparent_start) begin
        valid_q <= 1'b0;
      end
      if (spare_start) begin
        spares_tested_q <= 1'b0;
      end
      if (step_q == STEP_ASSIGN) begin
        repair_q     <= repair;
        repairable_q <= sel_fit;
        if (verdict_spare_q) begin
          spares_tested_q <= verdict_complete_q;
        end else begin
          valid_q <= verdict_complete_q;
        end
      end
    end
  end

  assign sol_o.repair        = repair_q;
  assign sol_o.repairable    = repairable_q;
  assign sol_o.valid         = valid_q;
  assign sol_o.spares_tested = (ROWS == 0) || spares_tested_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_KNOWN(a_sol_known, sol_o, clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(a_intake_known, take, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_syndrome_range, fail_i && (syndrome_i & ~TEST_MASK) != '0, clk_i, rst_ni)
  for (genvar i = 0; i < KZ_SPARE_MAX; i++) begin : g_held
    `KZ_ASSERT_NEVER(a_held_row_range,
                     main_start && segment_i.row_en[i] && ROW_MASK[i]
                     && (segment_i.row_addr[i] & ~ROW_ADDR_MASK) != '0,
                     clk_i, rst_ni)
    `KZ_ASSERT_NEVER(
        a_held_col_range,
        main_start && segment_i.col_en[i] && COL_MASK[i] && 32'(segment_i.col_bit[i]) >= WIDTH,
        clk_i, rst_ni)
  end

  `KZ_ASSERT_NEVER(a_op_at_check, replay && (op_main_q || op_spare_q || pre_main_q || pre_spare_q),
                   clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_fail_at_finish, take && ctl_i.finish, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_start_in_verdict, ctl_i.start && step_q != STEP_IDLE, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_row_past_spares, (sol_o.repair.row_en & ~ROW_MASK) != '0, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_col_past_spares, (sol_o.repair.col_en & ~COL_MASK) != '0, clk_i, rst_ni)

endmodule
