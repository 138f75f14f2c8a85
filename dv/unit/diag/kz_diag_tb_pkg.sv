// =============================================================================
// kz_diag_tb_pkg.sv : diagnosis testbench types and reference helpers
// =============================================================================

package kz_diag_tb_pkg;

  import kz_pkg::*;

  // The helpers read only the geometry fields of a memory configuration
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned COUNT_MAX = (1 << KZ_COUNT_W) - 1;

  // One op of the sequencer stream with the fails its collars will report,
  // or a pass end with the failing signatures of the pass
  typedef struct {
    kz_op_t                                 op;
    kz_ctx_t                                ctx;
    logic [KZ_NUM_MEMS-1:0]                 fails;
    logic [KZ_NUM_MEMS-1:0][KZ_TDATA_W-1:0] syndrome;
    logic [KZ_NUM_MEMS-1:0]                 verdict;
  } stream_op_t;

  // Collar-side copy of an op on its way to the compare stage
  typedef struct {
    logic                                   valid;
    logic [KZ_NUM_MEMS-1:0]                 fails;
    logic [KZ_NUM_MEMS-1:0][KZ_TDATA_W-1:0] syndrome;
    logic                                   pass_end;
    logic [KZ_NUM_MEMS-1:0]                 verdict;
  } collar_op_t;

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  function automatic int unsigned spare_row_bits(input int unsigned spare_rows);
    int unsigned bits;
    bits = 0;
    while ((1 << bits) < spare_rows) begin
      bits++;
    end
    return bits;
  endfunction

  function automatic int unsigned visited_bits(input kz_mem_cfg_t cfg, input bit spare_region);
    if (spare_region) begin
      return spare_row_bits(int'(cfg.spare_rows)) + int'(cfg.mux_log2);
    end
    return int'(cfg.depth_log2);
  endfunction

  // Word address of step k: a down element counts from the top of the
  // visited range, and fast-row order steps the row before the column.
  function automatic int unsigned word_addr(input kz_mem_cfg_t cfg, input bit spare_region,
                                            input bit fast_row, input bit down,
                                            input int unsigned step);
    int unsigned depth;
    int unsigned mux;
    int unsigned rows;
    int unsigned index;
    depth = 1 << visited_bits(cfg, spare_region);
    mux   = 1 << int'(cfg.mux_log2);
    rows  = depth / mux;
    index = down ? depth - 1 - step : step;
    if (fast_row) begin
      return (index % rows) * mux + index / rows;
    end
    return index;
  endfunction

  function automatic bit step_active(input kz_mem_cfg_t cfg, input bit spare_region,
                                     input bit fast_row, input bit down, input int unsigned step);
    int unsigned depth;
    int unsigned mux;
    depth = 1 << visited_bits(cfg, spare_region);
    mux   = 1 << int'(cfg.mux_log2);
    if (step >= depth) begin
      return 1'b0;
    end
    if (spare_region) begin
      return (word_addr(cfg, spare_region, fast_row, down, step) / mux) < int'(cfg.spare_rows);
    end
    return 1'b1;
  endfunction

  function automatic int unsigned test_width(input kz_mem_cfg_t cfg);
    return int'(cfg.width) + int'(cfg.spare_cols);
  endfunction

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  function automatic string record_text(input kz_record_t record);
    return $sformatf(
        "seq=%0d mem=%0d session=%0d bg=%0d elem=%0d op=%0d uop=%h addr=%h syn=%h",
        record.seq,
        record.mem,
        record.session,
        record.bg,
        record.elem,
        record.op_idx,
        record.uop,
        record.addr,
        record.syndrome
    );
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
