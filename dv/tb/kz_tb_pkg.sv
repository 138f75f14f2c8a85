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
    KZ_FAULT_RETENTION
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
  typedef struct {
    kz_fault_kind_e kind;
    kz_cell_t       site;
    kz_cell_t       other;
    logic           value;
    logic           rising;
    longint         hold_cycles;
    longint         last_write;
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
        "seq=%0d mem=%0d session=%0d bg=%0d elem=%0d op=%0d uop=%04b addr=0x%0h syn=0x%0h",
        rec.seq,
        rec.mem,
        rec.session,
        rec.bg,
        rec.elem,
        rec.op_idx,
        rec.uop,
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
