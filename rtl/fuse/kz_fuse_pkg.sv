// =============================================================================
// kz_fuse_pkg.sv : repair chain geometry and segment bit maps
// =============================================================================

package kz_fuse_pkg;

  import kz_pkg::*;

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned KZ_SEG_MAX   = $bits(kz_repair_t);
  localparam int unsigned KZ_SEG_POS_W = $clog2(KZ_SEG_MAX);
  // verilog_format: on

  // Position inside kz_repair_t of every shift-stage bit, bit 0 first
  typedef logic [KZ_SEG_MAX-1:0][KZ_SEG_POS_W-1:0] kz_seg_map_t;

  // The helpers read only the size and spare fields of a configuration.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned kz_seg_row_bits(input kz_mem_cfg_t cfg);
    return int'(cfg.depth_log2) - int'(cfg.mux_log2);
  endfunction

  function automatic int unsigned kz_seg_width(input kz_mem_cfg_t cfg);
    return int'(cfg.spare_rows) * (1 + kz_seg_row_bits(cfg)) +
        int'(cfg.spare_cols) * (1 + KZ_BIT_IDX_W);
  endfunction

  // Chain bits between the serial output and the first bit of memory mem
  function automatic int unsigned kz_seg_offset(input kz_cluster_cfg_t cfg, input int unsigned mem);
    int unsigned offset;
    offset = 0;
    for (int m = 0; m < KZ_NUM_MEMS; m++) begin
      if (m < int'(mem)) offset += kz_seg_width(cfg[m]);
    end
    return offset;
  endfunction

  function automatic int unsigned kz_chain_width(input kz_cluster_cfg_t cfg);
    return kz_seg_offset(cfg, KZ_NUM_MEMS);
  endfunction

  // Row enables, column enables, row addresses, then data bit indices, each
  // field LSB first. This is the order of the OTP entry without its absent
  // bits.
  function automatic kz_seg_map_t kz_seg_map(input kz_mem_cfg_t cfg);
    kz_seg_map_t map;
    int unsigned rows;
    int unsigned cols;
    int unsigned row_bits;
    int unsigned bit_index;
    kz_repair_t  probe;
    map       = '0;
    rows      = int'(cfg.spare_rows);
    cols      = int'(cfg.spare_cols);
    row_bits  = kz_seg_row_bits(cfg);
    bit_index = 0;

    // Enables
    for (int i = 0; i < int'(rows); i++) begin
      probe           = '0;
      probe.row_en[i] = 1'b1;
      map[bit_index]  = KZ_SEG_POS_W'($clog2(probe));
      bit_index++;
    end
    for (int j = 0; j < int'(cols); j++) begin
      probe           = '0;
      probe.col_en[j] = 1'b1;
      map[bit_index]  = KZ_SEG_POS_W'($clog2(probe));
      bit_index++;
    end

    // Addresses
    for (int i = 0; i < int'(rows); i++) begin
      for (int b = 0; b < int'(row_bits); b++) begin
        probe                = '0;
        probe.row_addr[i][b] = 1'b1;
        map[bit_index]       = KZ_SEG_POS_W'($clog2(probe));
        bit_index++;
      end
    end
    for (int j = 0; j < int'(cols); j++) begin
      for (int b = 0; b < KZ_BIT_IDX_W; b++) begin
        probe               = '0;
        probe.col_bit[j][b] = 1'b1;
        map[bit_index]      = KZ_SEG_POS_W'($clog2(probe));
        bit_index++;
      end
    end
    return map;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
