// =============================================================================
// kz_diag_tb_pkg.sv : diagnosis testbench types and reference helpers
// =============================================================================

package kz_diag_tb_pkg;

  import kz_pkg::*;

  // The helpers read only the geometry fields of a memory configuration
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned COUNT_MAX = (1 << KZ_COUNT_W) - 1;

  localparam int unsigned COUNT_MAX_27 = 134217727;

  // One op of the sequencer stream with the fails its collars will report,
  // or a pass end with the failing signatures of the pass
  typedef struct {
    kz_op_t                                 op;
    kz_ctx_t                                ctx;
    logic [KZ_NUM_MEMS-1:0]                 fails;
    logic [KZ_NUM_MEMS-1:0][KZ_TDATA_W-1:0] syndrome;
    logic [KZ_NUM_MEMS-1:0]                 comp_fails;
    logic [KZ_NUM_MEMS-1:0][KZ_TDATA_W-1:0] comp_syndrome;
    logic [KZ_NUM_MEMS-1:0]                 verdict;
  } stream_op_t;

  // Collar-side copy of an op on its way to the compare stage
  typedef struct {
    logic                                   valid;
    logic [KZ_NUM_MEMS-1:0]                 fails;
    logic [KZ_NUM_MEMS-1:0][KZ_TDATA_W-1:0] syndrome;
    logic [KZ_NUM_MEMS-1:0]                 comp_fails;
    logic [KZ_NUM_MEMS-1:0][KZ_TDATA_W-1:0] comp_syndrome;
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
  // Ports
  // ---------------------------------------------------------------------------
  // Read-write ports come first, then write-only, then read-only ports
  function automatic bit register_file(input kz_mem_cfg_t cfg);
    return cfg.rw_ports == 0;
  endfunction

  function automatic int unsigned readers(input kz_mem_cfg_t cfg);
    return register_file(cfg) ? int'(cfg.r_ports) : int'(cfg.rw_ports);
  endfunction

  function automatic int unsigned first_reader(input kz_mem_cfg_t cfg);
    return register_file(cfg) ? int'(cfg.w_ports) : 0;
  endfunction

  function automatic int unsigned passes(input kz_mem_cfg_t cfg);
    if (!register_file(cfg)) begin
      return int'(cfg.rw_ports);
    end
    return (cfg.w_ports > cfg.r_ports) ? int'(cfg.w_ports) : int'(cfg.r_ports);
  endfunction

  function automatic int unsigned write_port(input kz_mem_cfg_t cfg, input int unsigned pass);
    return register_file(cfg) ? pass % int'(cfg.w_ports) : pass;
  endfunction

  function automatic int unsigned read_port(input kz_mem_cfg_t cfg, input int unsigned pass);
    return first_reader(cfg) + pass % readers(cfg);
  endfunction

  // The reader after the pass's read port, wrapping to the first reader
  function automatic int unsigned comp_port(input kz_mem_cfg_t cfg, input int unsigned pass);
    int unsigned port;
    port = read_port(cfg, pass) + 1;
    if (port == first_reader(cfg) + readers(cfg)) begin
      port = first_reader(cfg);
    end
    return port;
  endfunction

  function automatic bit has_comp_path(input kz_mem_cfg_t cfg);
    return readers(cfg) >= 2 || register_file(cfg);
  endfunction

  function automatic int unsigned buffer_depth(input kz_mem_cfg_t cfg);
    return (readers(cfg) >= 2) ? 2 * KZ_PENDING_DEPTH : KZ_PENDING_DEPTH;
  endfunction

  // The slot issues a companion where its port differs from the op's own port
  // and, for a next companion, the element has a further step in this memory
  function automatic bit comp_issued(input kz_mem_cfg_t cfg, input int unsigned pass,
                                     input bit write, input kz_comp_e comp, input bit spare_region,
                                     input int unsigned step);
    int unsigned own;
    if (comp == KZ_COMP_NONE || !has_comp_path(cfg)) begin
      return 1'b0;
    end
    own = write ? write_port(cfg, pass) : read_port(cfg, pass);
    if (comp_port(cfg, pass) == own) begin
      return 1'b0;
    end
    if (comp == KZ_COMP_NEXT && step + 1 >= (1 << visited_bits(cfg, spare_region))) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  function automatic string record_text(input kz_record_t record);
    return $sformatf(
        {
          "seq=%0d mem=%0d session=%0d bg=%0d elem=%0d op=%0d uop=%h addr=%h port=%0d",
          " comp=%0d syn=%h"
        },
        record.seq,
        record.mem,
        record.session,
        record.bg,
        record.elem,
        record.op_idx,
        record.uop,
        record.addr,
        record.port,
        record.companion,
        record.syndrome
    );
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
