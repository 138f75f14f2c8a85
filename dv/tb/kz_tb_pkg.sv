// =============================================================================
// kz_tb_pkg.sv : testbench types, memory faults and helpers
// =============================================================================

package kz_tb_pkg;

  import kz_pkg::*;

  // ---------------------------------------------------------------------------
  // Scan vectors
  // ---------------------------------------------------------------------------
  // Long enough for the status register of four chained instances
  localparam int unsigned KZ_TB_SCAN_MAX = 4096;

  // WSP rules the tester keeps
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned KZ_TB_COMMAND_GAP = 4;
  localparam int unsigned KZ_TB_DIAG_GAP    = 8;
  localparam int unsigned KZ_TB_STATUS_AGE  = 8;
  // verilog_format: on

  typedef logic [KZ_TB_SCAN_MAX-1:0] kz_scan_t;

  // ---------------------------------------------------------------------------
  // Memory faults
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    KZ_FAULT_STUCK_AT,
    KZ_FAULT_TRANSITION,
    KZ_FAULT_COUPLING,
    KZ_FAULT_DECODER,
    KZ_FAULT_READ_DISTURB,
    KZ_FAULT_RETENTION,
    KZ_FAULT_DATA_OUT,
    KZ_FAULT_WRITE_READ,
    KZ_FAULT_READ_READ,
    KZ_FAULT_DOUBLE_READ
  } kz_fault_kind_e;

  // A site is named by its region, its word address as seen on the memory
  // pins and its bit in the test word. Spare-row words use the pin address
  // of a spare-row access (spare row above the column select).
  typedef struct packed {
    logic                    spare;
    logic [KZ_ADDR_W-1:0]    addr;
    logic [KZ_BIT_IDX_W-1:0] bit_idx;
  } kz_cell_t;

  // Field use by kind:
  //   stuck-at      site, value
  //   transition    site, rising (1 blocks 0->1, 0 blocks 1->0)
  //   coupling      site is the victim, other the aggressor, rising its
  //                 triggering transition, value forced into the victim
  //   decoder       accesses to site.addr act on other.addr, bit unused
  //   read disturb  site
  //   retention     site, value that decays, hold_cycles
  //   data out      site.bit_idx of the read data of port, value
  //   write read    site is the victim, other the written aggressor word
  //   read read     site is the victim, other the aggressor word read beside it
  //   double read   site
  // port limits a decoder fault to one port and names the port of a data-out
  // fault. It is -1 for every other fault.
  typedef struct {
    kz_fault_kind_e kind;
    kz_cell_t       site;
    kz_cell_t       other;
    logic           value;
    logic           rising;
    longint         hold_cycles;
    longint         last_write;
    int             port;
  } kz_fault_t;

  // Faults per memory, applied by the memory models
  kz_fault_t kz_fault_list[KZ_NUM_MEMS][$];

  function automatic kz_cell_t kz_cell(input logic spare, input int unsigned addr,
                                       input int unsigned bit_idx);
    kz_cell_t site;
    site.spare   = spare;
    site.addr    = KZ_ADDR_W'(addr);
    site.bit_idx = KZ_BIT_IDX_W'(bit_idx);
    return site;
  endfunction

  function automatic kz_fault_t kz_fault_blank(input kz_fault_kind_e kind, input kz_cell_t site);
    kz_fault_t fault;
    fault.kind        = kind;
    fault.site        = site;
    fault.other       = '0;
    fault.value       = 1'b0;
    fault.rising      = 1'b0;
    fault.hold_cycles = 0;
    fault.last_write  = -1;
    fault.port        = -1;
    return fault;
  endfunction

  // ---------------------------------------------------------------------------
  // Fault constructors
  // ---------------------------------------------------------------------------
  function automatic kz_fault_t kz_stuck_at(input kz_cell_t site, input logic value);
    kz_fault_t fault = kz_fault_blank(KZ_FAULT_STUCK_AT, site);
    fault.value = value;
    return fault;
  endfunction

  function automatic kz_fault_t kz_transition(input kz_cell_t site, input logic rising);
    kz_fault_t fault = kz_fault_blank(KZ_FAULT_TRANSITION, site);
    fault.rising = rising;
    return fault;
  endfunction

  function automatic kz_fault_t kz_coupling(input kz_cell_t aggressor, input logic rising,
                                            input kz_cell_t victim, input logic value);
    kz_fault_t fault = kz_fault_blank(KZ_FAULT_COUPLING, victim);
    fault.other  = aggressor;
    fault.rising = rising;
    fault.value  = value;
    return fault;
  endfunction

  function automatic kz_fault_t kz_decoder(input logic spare, input int unsigned from_addr,
                                           input int unsigned to_addr);
    kz_fault_t fault = kz_fault_blank(KZ_FAULT_DECODER, kz_cell(spare, from_addr, 0));
    fault.other = kz_cell(spare, to_addr, 0);
    return fault;
  endfunction

  function automatic kz_fault_t kz_read_disturb(input kz_cell_t site);
    return kz_fault_blank(KZ_FAULT_READ_DISTURB, site);
  endfunction

  function automatic kz_fault_t kz_retention(input kz_cell_t site, input logic value,
                                             input longint hold_cycles);
    kz_fault_t fault = kz_fault_blank(KZ_FAULT_RETENTION, site);
    fault.value       = value;
    fault.hold_cycles = hold_cycles;
    return fault;
  endfunction

  // ---------------------------------------------------------------------------
  // Port faults
  // ---------------------------------------------------------------------------
  // Every read through the port returns bit_idx at value, whatever the cells
  // hold. The bit is counted on the read-data pins.
  function automatic kz_fault_t kz_data_out(input int unsigned port, input int unsigned bit_idx,
                                            input logic value);
    kz_fault_t fault = kz_fault_blank(KZ_FAULT_DATA_OUT, kz_cell(1'b0, 0, bit_idx));
    fault.port  = int'(port);
    fault.value = value;
    return fault;
  endfunction

  // Accesses through one port to from_addr act on to_addr
  function automatic kz_fault_t kz_port_decoder(input int unsigned port, input logic spare,
                                                input int unsigned from_addr,
                                                input int unsigned to_addr);
    kz_fault_t fault = kz_decoder(spare, from_addr, to_addr);
    fault.port = int'(port);
    return fault;
  endfunction

  // ---------------------------------------------------------------------------
  // Inter-port faults between physically adjacent main-array words
  // ---------------------------------------------------------------------------
  // A write of the aggressor word through one port inverts victim bit
  // bit_idx in the data of a read of the victim word through another port
  // in the same cycle. The cell keeps its value.
  function automatic kz_fault_t kz_write_read(input int unsigned aggressor_addr,
                                              input int unsigned victim_addr,
                                              input int unsigned bit_idx);
    kz_fault_t fault = kz_fault_blank(KZ_FAULT_WRITE_READ, kz_cell(1'b0, victim_addr, bit_idx));
    fault.other = kz_cell(1'b0, aggressor_addr, 0);
    return fault;
  endfunction

  // A read of the aggressor word through one port inverts victim bit
  // bit_idx in the data of a read of the victim word through another port
  // in the same cycle. The cell keeps its value.
  function automatic kz_fault_t kz_read_read(input int unsigned aggressor_addr,
                                             input int unsigned victim_addr,
                                             input int unsigned bit_idx);
    kz_fault_t fault = kz_fault_blank(KZ_FAULT_READ_READ, kz_cell(1'b0, victim_addr, bit_idx));
    fault.other = kz_cell(1'b0, aggressor_addr, 0);
    return fault;
  endfunction

  // Two reads of the word through two ports in one cycle flip the cell, and
  // both return the flipped value
  function automatic kz_fault_t kz_double_read(input kz_cell_t site);
    return kz_fault_blank(KZ_FAULT_DOUBLE_READ, site);
  endfunction

  // ---------------------------------------------------------------------------
  // Physical placement of main-array words
  // ---------------------------------------------------------------------------
  // The scramble places logical row bit row_perm[i] (inverted by row_inv[i])
  // in physical row bit i, and the column select alike. Bit b of the word at
  // physical column select c sits in physical column b * mux + c, so two words
  // are adjacent when they share the physical row and their column selects
  // differ by one, or share the column select and their physical rows differ
  // by one. A memory without a column mux has row neighbours only.
  typedef enum int unsigned {
    KZ_NEXT_ROW_UP,
    KZ_NEXT_ROW_DOWN,
    KZ_NEXT_COL_UP,
    KZ_NEXT_COL_DOWN
  } kz_neighbour_e;

  function automatic int unsigned kz_phys_row(input kz_mem_cfg_t cfg, input int unsigned addr);
    int unsigned row_bits = int'(cfg.depth_log2) - int'(cfg.mux_log2);
    int unsigned row      = addr >> cfg.mux_log2;
    int unsigned result   = 0;
    for (int unsigned i = 0; i < row_bits; i++) begin
      result |= (((row >> cfg.scramble.row_perm[i]) & 1) ^ int'(cfg.scramble.row_inv[i])) << i;
    end
    return result;
  endfunction

  function automatic int unsigned kz_phys_col(input kz_mem_cfg_t cfg, input int unsigned addr);
    int unsigned col    = addr & ((1 << cfg.mux_log2) - 1);
    int unsigned result = 0;
    for (int unsigned i = 0; i < int'(cfg.mux_log2); i++) begin
      result |= (((col >> cfg.scramble.col_perm[i]) & 1) ^ int'(cfg.scramble.col_inv[i])) << i;
    end
    return result;
  endfunction

  // Pin address of the word at a physical row and column select
  function automatic int unsigned kz_phys_addr(input kz_mem_cfg_t cfg, input int unsigned row_p,
                                               input int unsigned col_p);
    int unsigned row_bits = int'(cfg.depth_log2) - int'(cfg.mux_log2);
    int unsigned row      = 0;
    int unsigned col      = 0;
    for (int unsigned i = 0; i < row_bits; i++) begin
      row |= (((row_p >> i) & 1) ^ int'(cfg.scramble.row_inv[i])) << cfg.scramble.row_perm[i];
    end
    for (int unsigned i = 0; i < int'(cfg.mux_log2); i++) begin
      col |= (((col_p >> i) & 1) ^ int'(cfg.scramble.col_inv[i])) << cfg.scramble.col_perm[i];
    end
    return (row << cfg.mux_log2) | col;
  endfunction

  // Pin address of a physical neighbour, or -1 at the edge of the array
  function automatic int kz_phys_neighbour(input kz_mem_cfg_t cfg, input int unsigned addr,
                                           input kz_neighbour_e side);
    int row_p = int'(kz_phys_row(cfg, addr));
    int col_p = int'(kz_phys_col(cfg, addr));
    int rows  = 1 << (int'(cfg.depth_log2) - int'(cfg.mux_log2));
    int mux   = 1 << int'(cfg.mux_log2);
    case (side)
      KZ_NEXT_ROW_UP:   row_p++;
      KZ_NEXT_ROW_DOWN: row_p--;
      KZ_NEXT_COL_UP:   col_p++;
      default:          col_p--;
    endcase
    if (row_p < 0 || row_p >= rows || col_p < 0 || col_p >= mux) return -1;
    return int'(kz_phys_addr(cfg, row_p, col_p));
  endfunction

  function automatic bit kz_phys_adjacent(input kz_mem_cfg_t cfg, input int unsigned a,
                                          input int unsigned b);
    int row_a = int'(kz_phys_row(cfg, a));
    int row_b = int'(kz_phys_row(cfg, b));
    int col_a = int'(kz_phys_col(cfg, a));
    int col_b = int'(kz_phys_col(cfg, b));
    if (row_a == row_b) return col_a - col_b == 1 || col_b - col_a == 1;
    if (col_a == col_b) return row_a - row_b == 1 || row_b - row_a == 1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Line faults built from stuck cells
  // ---------------------------------------------------------------------------
  // A dead word line: every word of one row (main or spare) stuck over the
  // given test width, spare-column bits included.
  function automatic void kz_dead_row(input int unsigned test_width, input int unsigned mux_log2,
                                      input logic spare, input int unsigned row, input logic value,
                                      ref kz_fault_t faults[$]);
    for (int unsigned column = 0; column < (1 << mux_log2); column++) begin
      for (int unsigned position = 0; position < test_width; position++) begin
        faults.push_back(kz_stuck_at(kz_cell(spare, (row << mux_log2) | column, position), value));
      end
    end
  endfunction

  // A dead data bit: one bit stuck in every main-array word
  function automatic void kz_dead_bit(input int unsigned depth, input int unsigned position,
                                      input logic value, ref kz_fault_t faults[$]);
    for (int unsigned addr = 0; addr < depth; addr++) begin
      faults.push_back(kz_stuck_at(kz_cell(1'b0, addr, position), value));
    end
  endfunction

  function automatic void kz_add_fault(input int unsigned mem, input kz_fault_t fault);
    kz_fault_list[mem].push_back(fault);
  endfunction

  function automatic void kz_clear_faults(input int unsigned mem);
    kz_fault_list[mem].delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Deterministic random words
  // ---------------------------------------------------------------------------
  // splitmix64, so that memory contents depend only on +SEED and the site
  function automatic logic [63:0] kz_mix64(input logic [63:0] value);
    logic [63:0] z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic logic [KZ_TDATA_W-1:0] kz_random_word(
      input longint unsigned seed, input int unsigned mem, input logic spare,
      input int unsigned index);
    logic [63:0] key;
    logic [63:0] low;
    logic [63:0] high;
    key  = kz_mix64(seed ^ {31'd0, spare, 8'(mem), 24'(index)});
    low  = kz_mix64(key);
    high = kz_mix64(key ^ 64'h5555_AAAA_0F0F_F0F0);
    return KZ_TDATA_W'({high, low});
  endfunction

  // ---------------------------------------------------------------------------
  // Printing
  // ---------------------------------------------------------------------------
  function automatic string kz_record_str(input kz_record_t rec);
    return $sformatf(
        {
          "seq=%0d mem=%0d session=%0d bg=%0d elem=%0d op=%0d uop=%04b port=%0d ",
          "companion=%0b addr=0x%0h syn=0x%0h"
        },
        rec.seq,
        rec.mem,
        rec.session,
        rec.bg,
        rec.elem,
        rec.op_idx,
        rec.uop,
        rec.port,
        rec.companion,
        rec.addr,
        rec.syndrome
    );
  endfunction

  function automatic string kz_status_str(input kz_status_t status);
    return $sformatf(
        {
          "busy=%0b done=%0b go=%0b ready=%0b aborted=%0b stopped=%0b ",
          "frozen=%0b records=%0d fail_mask=0x%04h owned=0x%04h errors=0x%04h ",
          "run_cycles=%0d snapshot=%0d"
        },
        status.busy,
        status.done,
        status.go,
        status.ready,
        status.aborted,
        status.stopped,
        status.frozen,
        status.record_count,
        status.fail_mask,
        status.owned,
        status.errors,
        status.run_cycles,
        status.snapshot
    );
  endfunction

endpackage
