// =============================================================================
// kz_ref_pkg.sv : transaction-level reference model of the cluster
// =============================================================================

package kz_ref_pkg;
  import kz_pkg::*;
  import kz_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Expected pin access
  // ---------------------------------------------------------------------------
  // op numbers the issued ops of a run, so that the accesses of one op (a
  // primary and its companion) can be found again as one memory cycle.
  typedef struct {
    bit                    we;
    bit                    spare_row;
    bit                    raw;
    logic [KZ_ADDR_W-1:0]  addr;
    logic [KZ_TDATA_W-1:0] wdata;      // write data, or expected data of a read
    logic [KZ_TDATA_W-1:0] wmask;      // write enables, or compared bits of a read
    int unsigned           port;
    bit                    companion;
    longint unsigned       op;
  } kz_ref_access_t;

  typedef logic [KZ_TDATA_W-1:0] kz_ref_word_t;

  localparam int unsigned KZ_REF_COUNT_MAX = (1 << KZ_COUNT_W) - 1;

  function automatic kz_ref_word_t kz_ref_low_bits(input int unsigned count);
    if (count >= KZ_TDATA_W) return '1;
    return ~({KZ_TDATA_W{1'b1}} << count);
  endfunction

  // Compared bits of a memory, with or without the spare columns
  function automatic int unsigned kz_ref_test_width(input kz_mem_cfg_t cfg, input bit raw);
    return raw ? int'(cfg.width) + int'(cfg.spare_cols) : int'(cfg.width);
  endfunction

  // ---------------------------------------------------------------------------
  // Cell faults
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    KZ_REF_STUCK,
    KZ_REF_TRANSITION,
    KZ_REF_COUPLING,
    KZ_REF_DECODER,
    KZ_REF_DISTURB,
    KZ_REF_RETENTION,
    KZ_REF_DATA_OUT,
    KZ_REF_WRITE_READ,
    KZ_REF_READ_READ,
    KZ_REF_DOUBLE_READ
  } kz_ref_fault_kind_e;

  // value is the stuck value, the blocked transition (1 = up), the value
  // forced into a coupled victim, the value that a retention cell loses or
  // the value of a stuck data-out bit. The inter-port faults name their
  // aggressor word in aggressor_addr. port is -1 where a fault acts on
  // every port.
  typedef struct {
    kz_ref_fault_kind_e kind;
    bit                 spare;
    int unsigned        addr;
    int unsigned        bit_index;
    bit                 value;
    bit                 aggressor_spare;
    int unsigned        aggressor_addr;
    int unsigned        aggressor_bit;
    bit                 aggressor_up;
    int unsigned        target_addr;
    longint unsigned    threshold;
    longint unsigned    last_write;
    int                 port;
  } kz_ref_fault_t;

  // ---------------------------------------------------------------------------
  // Fault conversion from the testbench fault record
  // ---------------------------------------------------------------------------
  function automatic kz_ref_fault_t kz_ref_convert_fault(kz_fault_t fault);
    kz_ref_fault_t result;
    result.spare           = fault.site.spare;
    result.addr            = int'(fault.site.addr);
    result.bit_index       = int'(fault.site.bit_idx);
    result.value           = fault.value;
    result.aggressor_spare = fault.other.spare;
    result.aggressor_addr  = int'(fault.other.addr);
    result.aggressor_bit   = int'(fault.other.bit_idx);
    result.aggressor_up    = fault.rising;
    result.target_addr     = int'(fault.other.addr);
    result.threshold       = longint'(fault.hold_cycles);
    result.last_write      = 0;
    result.port            = fault.port;
    case (fault.kind)
      KZ_FAULT_STUCK_AT:     result.kind = KZ_REF_STUCK;
      KZ_FAULT_COUPLING:     result.kind = KZ_REF_COUPLING;
      KZ_FAULT_DECODER:      result.kind = KZ_REF_DECODER;
      KZ_FAULT_READ_DISTURB: result.kind = KZ_REF_DISTURB;
      KZ_FAULT_RETENTION:    result.kind = KZ_REF_RETENTION;
      KZ_FAULT_DATA_OUT:     result.kind = KZ_REF_DATA_OUT;
      KZ_FAULT_WRITE_READ:   result.kind = KZ_REF_WRITE_READ;
      KZ_FAULT_READ_READ:    result.kind = KZ_REF_READ_READ;
      KZ_FAULT_DOUBLE_READ:  result.kind = KZ_REF_DOUBLE_READ;
      default: begin
        result.kind  = KZ_REF_TRANSITION;
        result.value = fault.rising;
      end
    endcase
    return result;
  endfunction

  // One port access of a memory cycle, with its read data filled in
  typedef struct {
    int unsigned  port;
    bit           we;
    bit           spare;
    bit           raw;
    int unsigned  addr;
    kz_ref_word_t wdata;
    kz_ref_word_t wmask;
    kz_ref_word_t rdata;
    kz_ref_word_t known;
  } kz_ref_port_op_t;

  // ---------------------------------------------------------------------------
  // One memory: contents, faults and pin behaviour
  // ---------------------------------------------------------------------------
  class kz_ref_memory;
    kz_mem_cfg_t   cfg;
    int unsigned   words;
    int unsigned   spare_words;
    kz_ref_word_t  value[];
    kz_ref_word_t  known[];
    kz_ref_fault_t faults[$];
    int unsigned   spare_errors;

    function new(kz_mem_cfg_t mem_cfg);
      cfg         = mem_cfg;
      words       = 1 << cfg.depth_log2;
      spare_words = KZ_SPARE_MAX << int'(cfg.mux_log2);
      value       = new[words + spare_words];
      known       = new[words + spare_words];
      foreach (known[i]) begin
        value[i] = '0;
        known[i] = '0;
      end
      spare_errors = 0;
    endfunction

    function int unsigned slot(bit spare, int unsigned addr);
      if (spare) return words + (addr & (spare_words - 1));
      return addr & (words - 1);
    endfunction

    function kz_ref_word_t visible(bit raw);
      return kz_ref_low_bits(kz_ref_test_width(cfg, raw));
    endfunction

    function bit on_word(bit spare, int unsigned addr, bit fault_spare, int unsigned fault_addr);
      return spare == fault_spare && slot(spare, addr) == slot(fault_spare, fault_addr);
    endfunction

    function bit hits(int unsigned index, kz_ref_fault_kind_e kind, bit spare, int unsigned addr);
      return faults[index].kind == kind &&
          on_word(spare, addr, faults[index].spare, faults[index].addr);
    endfunction

    function kz_ref_word_t stuck_bits(bit spare, int unsigned addr);
      kz_ref_word_t bits = '0;
      foreach (faults[i]) begin
        if (hits(i, KZ_REF_STUCK, spare, addr)) begin
          bits[faults[i].bit_index] = 1'b1;
        end
      end
      return bits;
    endfunction

    // Cells start unknown, except stuck cells, which always read their value
    function void add_fault(kz_ref_fault_t fault);
      int unsigned index;
      faults.push_back(fault);
      if (fault.kind == KZ_REF_STUCK) begin
        index                         = slot(fault.spare, fault.addr);
        value[index][fault.bit_index] = fault.value;
        known[index][fault.bit_index] = 1'b1;
      end
    endfunction

    function void clear_faults();
      faults.delete();
    endfunction

    // -------------------------------------------------------------------------
    // Pin access
    // -------------------------------------------------------------------------
    // Word address after the decoder faults of the port
    function int unsigned target(bit spare, int unsigned addr, int unsigned port);
      foreach (faults[i]) begin
        if (hits(
                i, KZ_REF_DECODER, spare, addr
            ) && (faults[i].port < 0 || faults[i].port == int'(port))) begin
          return faults[i].target_addr;
        end
      end
      return addr;
    endfunction

    protected function void decay(bit spare, int unsigned addr, longint unsigned now);
      int unsigned  index;
      kz_ref_word_t stuck;
      index = slot(spare, addr);
      stuck = stuck_bits(spare, addr);
      foreach (faults[i]) begin
        int unsigned position;
        if (!hits(i, KZ_REF_RETENTION, spare, addr)) continue;
        position = faults[i].bit_index;
        if (known[index][position] && !stuck[position] && value[index][position] == faults[i].value &&
            now - faults[i].last_write > faults[i].threshold) begin
          value[index][position] = !faults[i].value;
        end
      end
    endfunction

    protected function void write_word(bit spare, bit raw, int unsigned addr, kz_ref_word_t wdata,
                                       kz_ref_word_t wmask, longint unsigned now);
      int unsigned  index;
      kz_ref_word_t stuck;
      kz_ref_word_t enable;
      kz_ref_word_t previous;
      kz_ref_word_t written;
      kz_ref_word_t victim_stuck;
      index   = slot(spare, addr);
      stuck   = stuck_bits(spare, addr);
      written = wmask & visible(raw);
      enable  = written & ~stuck;
      foreach (faults[i]) begin
        int unsigned position;
        if (!hits(i, KZ_REF_TRANSITION, spare, addr)) continue;
        position = faults[i].bit_index;
        if (value[index][position] != faults[i].value && wdata[position] == faults[i].value) begin
          enable[position] = 1'b0;
        end
      end

      previous     = value[index];
      value[index] = (value[index] & ~enable) | (wdata & enable);
      known[index] |= enable;

      foreach (faults[i]) begin
        if (hits(i, KZ_REF_RETENTION, spare, addr) && written[faults[i].bit_index]) begin
          faults[i].last_write = now;
        end
      end

      // Coupling acts after the write that moved the aggressor
      foreach (faults[i]) begin
        int unsigned victim;
        int unsigned aggressor;
        if (faults[i].kind != KZ_REF_COUPLING) continue;
        if (!on_word(spare, addr, faults[i].aggressor_spare, faults[i].aggressor_addr)) continue;
        aggressor = faults[i].aggressor_bit;
        if (previous[aggressor] == value[index][aggressor]) continue;
        if (value[index][aggressor] != faults[i].aggressor_up) continue;
        victim_stuck = stuck_bits(faults[i].spare, faults[i].addr);
        if (victim_stuck[faults[i].bit_index]) continue;
        victim                             = slot(faults[i].spare, faults[i].addr);
        value[victim][faults[i].bit_index] = faults[i].value;
        known[victim][faults[i].bit_index] = 1'b1;
      end
    endfunction

    protected function kz_ref_word_t read_word(bit spare, bit raw, int unsigned addr,
                                               output kz_ref_word_t rdata_known);
      int unsigned  index;
      kz_ref_word_t seen;
      kz_ref_word_t stuck;
      kz_ref_word_t rdata;
      index       = slot(spare, addr);
      seen        = visible(raw);
      stuck       = stuck_bits(spare, addr);
      rdata       = value[index] & seen;
      rdata_known = known[index] | ~seen;
      foreach (faults[i]) begin
        if (hits(
                i, KZ_REF_DISTURB, spare, addr
            ) && seen[faults[i].bit_index] && !stuck[faults[i].bit_index]) begin
          value[index][faults[i].bit_index] = !value[index][faults[i].bit_index];
        end
      end
      return rdata;
    endfunction

    // Stuck data-out bits of the port
    protected function void data_out(int unsigned port, bit raw, ref kz_ref_word_t rdata,
                                     ref kz_ref_word_t rdata_known);
      kz_ref_word_t seen = visible(raw);
      foreach (faults[i]) begin
        if (faults[i].kind != KZ_REF_DATA_OUT || faults[i].port != int'(port)) continue;
        if (!seen[faults[i].bit_index]) continue;
        rdata[faults[i].bit_index]       = faults[i].value;
        rdata_known[faults[i].bit_index] = 1'b1;
      end
    endfunction

    // Returns the read data (0 for writes) and the bits whose content is known.
    function kz_ref_word_t access (input bit we, input bit spare, input bit raw,
                                   input int unsigned addr, input kz_ref_word_t wdata,
                                   input kz_ref_word_t wmask, input longint unsigned now,
                                   output kz_ref_word_t rdata_known, input int unsigned port = 0);
      kz_ref_word_t rdata;
      if (spare && ((addr >> cfg.mux_log2) & 3) >= int'(cfg.spare_rows)) spare_errors++;
      addr = target(spare, addr, port);
      decay(spare, addr, now);
      rdata_known = '1;
      if (we) begin
        write_word(spare, raw, addr, wdata, wmask, now);
        return '0;
      end
      rdata = read_word(spare, raw, addr, rdata_known);
      data_out(port, raw, rdata, rdata_known);
      return rdata;
    endfunction

    // -------------------------------------------------------------------------
    // Several ports in one cycle
    // -------------------------------------------------------------------------
    // Every read sees the array before the writes of the cycle, and ports
    // that read one word share one array read. The block never writes a
    // word that another port accesses in the same cycle.
    function void cycle(ref kz_ref_port_op_t ops[$], input longint unsigned now);
      int unsigned  words[$];
      kz_ref_word_t known;
      foreach (ops[i]) begin
        if (ops[i].spare && ((ops[i].addr >> cfg.mux_log2) & 3) >= int'(cfg.spare_rows)) begin
          spare_errors++;
        end
        words.push_back(target(ops[i].spare, ops[i].addr, ops[i].port));
        decay(ops[i].spare, words[i], now);
        ops[i].rdata = '0;
        ops[i].known = '1;
      end

      // Array reads
      foreach (ops[i]) begin
        int readers;
        int first;
        if (ops[i].we) continue;
        readers = 0;
        first   = i;
        foreach (ops[j]) begin
          if (ops[j].we || ops[j].spare != ops[i].spare) continue;
          if (slot(ops[j].spare, words[j]) != slot(ops[i].spare, words[i])) continue;
          if (readers == 0) first = j;
          readers++;
        end
        if (first != i) continue;
        if (readers > 1) double_read(ops[i].spare, words[i]);
        ops[i].rdata = read_word(ops[i].spare, ops[i].raw, words[i], known);
        ops[i].known = known;
        foreach (ops[j]) begin
          if (j <= i || ops[j].we || ops[j].spare != ops[i].spare) continue;
          if (slot(ops[j].spare, words[j]) != slot(ops[i].spare, words[i])) continue;
          ops[j].rdata = ops[i].rdata;
          ops[j].known = ops[i].known;
        end
      end

      // Read data of each port
      foreach (ops[i]) begin
        kz_ref_word_t rdata;
        if (ops[i].we) continue;
        foreach (faults[f]) begin
          bit aggressor_writes;
          if (faults[f].kind != KZ_REF_WRITE_READ && faults[f].kind != KZ_REF_READ_READ) continue;
          if (ops[i].spare || slot(1'b0, words[i]) != slot(1'b0, faults[f].addr)) continue;
          aggressor_writes = faults[f].kind == KZ_REF_WRITE_READ;
          foreach (ops[j]) begin
            if (ops[j].port == ops[i].port || ops[j].we != aggressor_writes || ops[j].spare)
              continue;
            if (slot(1'b0, words[j]) != slot(1'b0, faults[f].aggressor_addr)) continue;
            if (visible(ops[i].raw) & (kz_ref_word_t'(1) << faults[f].bit_index)) begin
              ops[i].rdata[faults[f].bit_index] = !ops[i].rdata[faults[f].bit_index];
            end
          end
        end
        rdata = ops[i].rdata;
        known = ops[i].known;
        data_out(ops[i].port, ops[i].raw, rdata, known);
        ops[i].rdata = rdata;
        ops[i].known = known;
      end

      // Writes
      foreach (ops[i]) begin
        if (ops[i].we) begin
          write_word(ops[i].spare, ops[i].raw, words[i], ops[i].wdata, ops[i].wmask, now);
        end
      end
    endfunction

    // Two reads of one word in one cycle flip its double-read cells
    protected function void double_read(bit spare, int unsigned addr);
      int unsigned  index;
      kz_ref_word_t stuck;
      if (spare) return;
      index = slot(spare, addr);
      stuck = stuck_bits(spare, addr);
      foreach (faults[i]) begin
        if (hits(i, KZ_REF_DOUBLE_READ, spare, addr) && !stuck[faults[i].bit_index]) begin
          value[index][faults[i].bit_index] = !value[index][faults[i].bit_index];
        end
      end
    endfunction

    // Direct cell write for tests that need a known state
    function void preload(bit spare, int unsigned addr, kz_ref_word_t data);
      int unsigned index = slot(spare, addr);
      value[index] = (data & ~stuck_bits(spare, addr)) | (value[index] & stuck_bits(spare, addr));
      known[index] = '1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Session budget field
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned KZ_REF_SESSION_GAP = 5;    // cycles without issue
  // verilog_format: on

  function automatic int unsigned kz_ref_setup_budget(input kz_setup_t setup);
    return int'(setup.budget);
  endfunction

  function automatic kz_setup_t kz_ref_with_budget(input kz_setup_t setup,
                                                   input int unsigned budget);
    kz_setup_t result;
    result        = setup;
    result.budget = KZ_BUDGET_W'(budget);
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Built-in algorithms
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] kz_ref_elem(
      input kz_dir_e dir, input kz_uop_t op0, input kz_uop_t op1 = KZ_UOP_NONE,
      input kz_uop_t op2 = KZ_UOP_NONE, input kz_uop_t op3 = KZ_UOP_NONE,
      input kz_uop_t op4 = KZ_UOP_NONE, input kz_uop_t op5 = KZ_UOP_NONE);
    kz_insn_t insn;
    insn       = '0;
    insn.kind  = KZ_INSN_ELEM;
    insn.dir   = dir;
    insn.ops   = {op5, op4, op3, op2, op1, op0};
    insn.count = '0;
    for (int i = 0; i < KZ_OPS_PER_ELEM; i++) begin
      if (insn.ops[i] != KZ_UOP_NONE) insn.count = 3'(i + 1);
    end
    return insn;
  endfunction

  function automatic logic [31:0] kz_ref_pause();
    kz_insn_t insn;
    insn      = '0;
    insn.kind = KZ_INSN_PAUSE;
    return insn;
  endfunction

  function automatic logic [31:0] kz_ref_loop(input int unsigned label);
    logic [31:0] insn;
    insn        = '0;
    insn[31:30] = KZ_INSN_LOOP;
    insn[4:0]   = 5'(label);
    return insn;
  endfunction

  function automatic logic [31:0] kz_ref_end();
    logic [31:0] insn;
    insn        = '0;
    insn[31:30] = KZ_INSN_END;
    return insn;
  endfunction

  // Unused entries stay zero, which decodes as an empty up element.
  function automatic void kz_ref_rom(input int unsigned alg,
                                     output logic [31:0] image[KZ_UCODE_DEPTH]);
    foreach (image[i]) image[i] = '0;
    case (alg)
      1: begin
        image[0] = kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0);
        image[1] = kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0, KZ_UOP_W1);
        image[2] = kz_ref_elem(KZ_DIR_UP, KZ_UOP_R1, KZ_UOP_W0);
        image[3] = kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R0, KZ_UOP_W1);
        image[4] = kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R1, KZ_UOP_W0);
        image[5] = kz_ref_elem(KZ_DIR_ANY, KZ_UOP_R0);
        image[6] = kz_ref_loop(0);
        image[7] = kz_ref_end();
      end
      2: begin
        image[0] = kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0);
        image[1] = kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0, KZ_UOP_W1);
        image[2] = kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R1, KZ_UOP_W0);
        image[3] = kz_ref_loop(0);
        image[4] = kz_ref_end();
      end
      3: begin
        image[0] = kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0);
        image[1] = kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0, KZ_UOP_W0, KZ_UOP_R0, KZ_UOP_R0, KZ_UOP_W1,
                               KZ_UOP_R1);
        image[2] = kz_ref_elem(KZ_DIR_UP, KZ_UOP_R1, KZ_UOP_W1, KZ_UOP_R1, KZ_UOP_R1, KZ_UOP_W0,
                               KZ_UOP_R0);
        image[3] = kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R0, KZ_UOP_W0, KZ_UOP_R0, KZ_UOP_R0, KZ_UOP_W1,
                               KZ_UOP_R1);
        image[4] = kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R1, KZ_UOP_W1, KZ_UOP_R1, KZ_UOP_R1, KZ_UOP_W0,
                               KZ_UOP_R0);
        image[5] = kz_ref_elem(KZ_DIR_ANY, KZ_UOP_R0);
        image[6] = kz_ref_loop(0);
        image[7] = kz_ref_end();
      end
      4: begin
        image[0] = kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0);
        image[1] = kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0, KZ_UOP_W1E, KZ_UOP_R10, KZ_UOP_W1O, KZ_UOP_R1);
        image[2] =
            kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R1, KZ_UOP_W0O, KZ_UOP_R10, KZ_UOP_W0E, KZ_UOP_R0);
        image[3] = kz_ref_loop(0);
        image[4] = kz_ref_end();
      end
      5: begin
        image[0] = kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0);
        image[1] = kz_ref_pause();
        image[2] = kz_ref_elem(KZ_DIR_ANY, KZ_UOP_R0, KZ_UOP_W1);
        image[3] = kz_ref_pause();
        image[4] = kz_ref_elem(KZ_DIR_ANY, KZ_UOP_R1);
        image[5] = kz_ref_loop(0);
        image[6] = kz_ref_end();
      end
      6: begin
        image[0] = kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0);
        image[1] = kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0, KZ_UOP_W1);
        image[2] = kz_ref_elem(KZ_DIR_UP, KZ_UOP_R1, KZ_UOP_W0);
        image[3] = kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R0, KZ_UOP_W1);
        image[4] = kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R1, KZ_UOP_W0);
        image[5] = kz_ref_elem(KZ_DIR_ANY, KZ_UOP_R0);
        image[6] = kz_ref_loop(0);
        image[7] = kz_ref_end();
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Companion words
  // ---------------------------------------------------------------------------
  // pol[0] is the expected value of the even byte lanes, pol[1] of the odd
  function automatic kz_comp_t kz_ref_comp(input kz_comp_e kind, input logic [1:0] pol = 2'b00);
    kz_comp_t comp;
    comp.kind = kind;
    comp.pol  = (kind == KZ_COMP_NONE) ? 2'b00 : pol;
    return comp;
  endfunction

  // Companion polarity that expects what a read op expects
  function automatic logic [1:0] kz_ref_comp_pol(input kz_uop_t read);
    return {read.arg[1], read.arg[2]};
  endfunction

  function automatic kz_comp_word_t kz_ref_comp_word(
      input kz_comp_t comp0, input kz_comp_t comp1 = '0, input kz_comp_t comp2 = '0,
      input kz_comp_t comp3 = '0, input kz_comp_t comp4 = '0, input kz_comp_t comp5 = '0);
    return {comp5, comp4, comp3, comp2, comp1, comp0};
  endfunction

  // Companion words of the built-in algorithms, nX expecting X from the
  // previous element and s0 beside the final read
  function automatic void kz_ref_rom_comp(input int unsigned alg,
                                          output kz_comp_word_t image[KZ_UCODE_DEPTH]);
    kz_comp_t n0;
    kz_comp_t n1;
    kz_comp_t s0;
    foreach (image[i]) image[i] = '0;
    n0 = kz_ref_comp(KZ_COMP_NEXT, 2'b00);
    n1 = kz_ref_comp(KZ_COMP_NEXT, 2'b11);
    s0 = kz_ref_comp(KZ_COMP_SAME, 2'b00);
    if (alg == 6) begin
      image[1] = kz_ref_comp_word(n0, n0);
      image[2] = kz_ref_comp_word(n1, n1);
      image[3] = kz_ref_comp_word(n0, n0);
      image[4] = kz_ref_comp_word(n1, n1);
      image[5] = kz_ref_comp_word(s0);
    end
  endfunction

  function automatic bit kz_ref_alg_companions(input int unsigned alg);
    return alg < 16 && KZ_ALG_COMPANION[alg];
  endfunction

  // ---------------------------------------------------------------------------
  // Session planning
  // ---------------------------------------------------------------------------
  // Pass 0 of every memory of the mask is planned first, then pass 1 of the
  // memories that have one, then pass 2. Within a pass, memories are taken
  // in index order and a memory joins the current session while the summed
  // weights stay within the budget, otherwise it opens the next one. A
  // memory heavier than the budget runs alone, and a budget of 0 puts every
  // memory of the pass in one session. In a run with companions a memory
  // that takes them counts twice its weight. ROMs take part in no port pass
  // and follow as one more group under the same rule and their own weights,
  // with KZ_REF_ROM_PASS in passes.
  localparam int unsigned KZ_REF_ROM_PASS = KZ_PORTS_MAX - 1;

  function automatic int unsigned kz_ref_plan_weight(input kz_mem_cfg_t cfg, input bit companions);
    if (companions && kz_takes_companion(cfg)) return 2 * int'(cfg.weight);
    return int'(cfg.weight);
  endfunction

  // One group of memories packed into sessions of the given pass
  function automatic void kz_ref_plan_group(
      input kz_cluster_cfg_t cfg, input logic [KZ_NUM_MEMS-1:0] group, input int unsigned limit,
      input bit companions, input int unsigned pass, ref logic [KZ_NUM_MEMS-1:0] planned[$],
      ref int unsigned passes[$]);
    logic [KZ_NUM_MEMS-1:0] current;
    int unsigned            weight;
    int unsigned            own;
    current = '0;
    weight  = 0;
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (!group[mem]) continue;
      own = kz_ref_plan_weight(cfg[mem], companions);
      if (limit != 0 && current != '0 && weight + own > limit) begin
        planned.push_back(current);
        passes.push_back(pass);
        current = '0;
        weight  = 0;
      end
      current[mem] = 1'b1;
      weight += own;
    end
    if (current != '0) begin
      planned.push_back(current);
      passes.push_back(pass);
    end
  endfunction

  function automatic void kz_ref_plan_port_sessions(
      input kz_cluster_cfg_t cfg, input logic [KZ_NUM_MEMS-1:0] mask, input int unsigned limit,
      input bit companions, ref logic [KZ_NUM_MEMS-1:0] planned[$], ref int unsigned passes[$]);
    logic [KZ_NUM_MEMS-1:0] group;
    logic [KZ_NUM_MEMS-1:0] roms;
    planned.delete();
    passes.delete();
    roms = kz_rom_mask(cfg);

    // RAM port passes
    for (int unsigned pass = 0; pass < KZ_PORTS_MAX - 1; pass++) begin
      group = '0;
      for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
        group[mem] = mask[mem] && !roms[mem] && kz_port_passes(cfg[mem]) > pass;
      end
      kz_ref_plan_group(cfg, group, limit, companions, pass, planned, passes);
    end

    // ROM sessions, where a ROM counts its own weight also with companions
    kz_ref_plan_group(cfg, mask & roms, limit, 1'b0, KZ_REF_ROM_PASS, planned, passes);
  endfunction

  // Largest visited depth of a ROM session, the largest mux in a spare-region
  // run, where every ROM idles as a memory without spare rows
  function automatic int unsigned kz_ref_rom_depth(
      input kz_cluster_cfg_t cfg, input logic [KZ_NUM_MEMS-1:0] session, input bit spare_region);
    int unsigned depth;
    int unsigned own;
    depth = 0;
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (!session[mem]) continue;
      own = 1 << (spare_region ? int'(cfg[mem].mux_log2) : int'(cfg[mem].depth_log2));
      if (own > depth) depth = own;
    end
    return depth;
  endfunction

  function automatic void kz_ref_plan_sessions(
      input kz_cluster_cfg_t cfg, input logic [KZ_NUM_MEMS-1:0] mask, input int unsigned limit,
      ref logic [KZ_NUM_MEMS-1:0] planned[$]);
    int unsigned passes[$];
    kz_ref_plan_port_sessions(cfg, mask, limit, 1'b0, planned, passes);
  endfunction

  // ---------------------------------------------------------------------------
  // Ports of a pass
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned write_port;
    int unsigned read_port;
    int unsigned comp_port;
  } kz_ref_pass_ports_t;

  function automatic kz_ref_pass_ports_t kz_ref_pass_ports(input kz_mem_cfg_t cfg,
                                                           input int unsigned pass);
    kz_ref_pass_ports_t ports;
    ports.write_port = int'(kz_pass_write_port(cfg, pass));
    ports.read_port  = int'(kz_pass_read_port(cfg, pass));
    ports.comp_port  = int'(kz_pass_comp_port(cfg, pass));
    return ports;
  endfunction

  // ---------------------------------------------------------------------------
  // Cluster model
  // ---------------------------------------------------------------------------
  // Calls for tests:
  //   new(cfg), reset(), clear_errors()
  //   load_ucode(addr, insn)            also clears the companion word
  //   load_ucode_comp(addr, word)
  //   add_fault(mem, fault), clear_faults(), preload(mem, spare, addr, data)
  //   run(setup)                        sessions, records, counters, verdicts
  //   start_refusal(setup, busy)        first refusing check or -1
  //   refusal_bits(setup, busy)         every refusing check
  //   run_companions(setup), companions_allowed(setup)
  //   plan_sessions(mask, cap, masks), plan_port_sessions(mask, cap, comp, masks, passes)
  //   session_cap(setup), run_limit(), session_gaps()
  // Results: records, fail_count, fail_mask, go, stopped, aborted, no_end,
  // program_error, stop_point, issue_cycles, ops_issued, pause_total,
  // sessions, session_passes, session_cycles, session_depths, accesses,
  // tail, companion_reads, unknown_reads.
  class kz_ref_model;
    kz_cluster_cfg_t           cfg;
    kz_ref_memory              memories[KZ_NUM_MEMS];
    logic [31:0]               ucode[KZ_UCODE_DEPTH];
    kz_comp_word_t             ucode_comp[KZ_UCODE_DEPTH];

    // Ops that may still reach the pins after a stop-on-nth
    int unsigned               tail_limit;

    // Results of the last run
    kz_record_t                records[$];
    int unsigned               fail_count[KZ_NUM_MEMS];
    logic [KZ_NUM_MEMS-1:0]    fail_mask;
    bit                        go;
    bit                        stopped;
    bit                        aborted;
    bit                        no_end;
    bit                        program_error;
    kz_ctx_t                   stop_point;
    longint unsigned           issue_cycles;
    longint unsigned           ops_issued;
    longint unsigned           pause_total;
    int unsigned               largest_depth;
    kz_ref_access_t            accesses[KZ_NUM_MEMS][$];
    kz_ref_access_t            tail[KZ_NUM_MEMS][$];
    int unsigned               companion_reads[KZ_NUM_MEMS];
    int unsigned               unknown_reads;
    kz_setup_t                 last_setup;

    // Sessions of the last run, with the port pass, issue cycles and depth
    // of each. power_budget stands for POWER_BUDGET, and 0 lifts the cap.
    int unsigned               power_budget;
    logic [KZ_NUM_MEMS-1:0]    sessions[$];
    int unsigned               session_passes[$];
    longint unsigned           session_cycles[$];
    int unsigned               session_depths[$];

    // State kept across runs until reset()
    logic [KZ_ERR_W-1:0]       errors;
    logic [KZ_SEQ_W-1:0]       seq;
    longint unsigned           now;

    // Per-run working state
    protected kz_setup_t       setup;
    protected bit              comp_allowed;
    protected int unsigned     port_pass;
    protected int unsigned     visit_log2[KZ_NUM_MEMS];
    protected bit              active[KZ_NUM_MEMS];
    protected int unsigned     fails_seen;
    protected int unsigned     stop_target;
    protected bit              stop_now;
    protected int unsigned     tail_left;
    protected int unsigned     session_index;

    function new(kz_cluster_cfg_t cluster_cfg);
      cfg          = cluster_cfg;
      tail_limit   = 256;
      power_budget = 0;
      foreach (memories[i]) memories[i] = new(cfg[i]);
      foreach (ucode[i]) begin
        ucode[i]      = '0;
        ucode_comp[i] = '0;
      end
      reset();
      clear_results();
    endfunction

    function void reset();
      errors = '0;
      seq    = '0;
      now    = 0;
    endfunction

    function void clear_errors();
      errors = '0;
    endfunction

    // An instruction write clears the companion word of its entry
    function void load_ucode(int unsigned addr, logic [31:0] insn);
      ucode[addr%KZ_UCODE_DEPTH]      = insn;
      ucode_comp[addr%KZ_UCODE_DEPTH] = '0;
    endfunction

    function void load_ucode_comp(int unsigned addr, kz_comp_word_t word);
      ucode_comp[addr%KZ_UCODE_DEPTH] = word;
    endfunction

    function void add_fault(int unsigned mem, kz_fault_t fault);
      memories[mem].add_fault(kz_ref_convert_fault(fault));
    endfunction

    function void clear_faults();
      foreach (memories[i]) memories[i].clear_faults();
    endfunction

    function void preload(int unsigned mem, bit spare, int unsigned addr, kz_ref_word_t data);
      memories[mem].preload(spare, addr, data);
    endfunction

    // The ROM marks its algorithms, and the setup declares them for the RAM
    function bit run_companions(kz_setup_t run_setup);
      if (run_setup.alg == 0) return run_setup.companions;
      return kz_ref_alg_companions(int'(run_setup.alg));
    endfunction

    function bit companions_allowed(kz_setup_t run_setup);
      return run_companions(run_setup) && !run_setup.raw && !run_setup.spare_region;
    endfunction

    // Error bits a start would raise, zero when it is accepted
    function logic [KZ_ERR_W-1:0] refusal_bits(kz_setup_t start_setup, bit busy);
      logic [KZ_ERR_W-1:0] bits = '0;
      bit                  rom_companions;
      rom_companions = start_setup.alg != 0 && kz_ref_alg_companions(int'(start_setup.alg));
      if (busy) bits[KZ_ERR_START_BUSY] = 1'b1;
      if (start_setup.mem_mask == '0) bits[KZ_ERR_START_MASK] = 1'b1;
      if (int'(start_setup.alg) >= KZ_NUM_ALGS) bits[KZ_ERR_START_ALG] = 1'b1;
      if (rom_companions && (start_setup.raw || start_setup.spare_region)) begin
        bits[KZ_ERR_START_ALG] = 1'b1;
      end
      if (start_setup.transparent && run_companions(start_setup)) begin
        bits[KZ_ERR_START_TRANSP] = 1'b1;
      end
      return bits;
    endfunction

    // First error bit a start would raise, or -1 when it is accepted
    function int start_refusal(kz_setup_t start_setup, bit busy);
      logic [KZ_ERR_W-1:0] bits = refusal_bits(start_setup, busy);
      for (int i = 0; i < KZ_ERR_W; i++) begin
        if (bits[i]) return i;
      end
      return -1;
    endfunction

    // Cycle budget of a fail-free run, pauses and session gaps included
    function longint unsigned run_limit();
      return issue_cycles + session_gaps() + 40;
    endfunction

    // Cycles without issue between the sessions of the last run
    function longint unsigned session_gaps();
      if (sessions.size() < 2) return 0;
      return longint'(sessions.size() - 1) * KZ_REF_SESSION_GAP;
    endfunction

    protected function void clear_results();
      records.delete();
      foreach (accesses[i]) begin
        accesses[i].delete();
        tail[i].delete();
        fail_count[i]      = 0;
        companion_reads[i] = 0;
      end
      fail_mask     = '0;
      go            = 1'b0;
      stopped       = 1'b0;
      aborted       = 1'b0;
      no_end        = 1'b0;
      program_error = 1'b0;
      stop_point    = '0;
      issue_cycles  = 0;
      ops_issued    = 0;
      pause_total   = 0;
      largest_depth = 0;
      unknown_reads = 0;
      last_setup    = '0;
      session_index = 0;
      port_pass     = 0;
      sessions.delete();
      session_passes.delete();
      session_cycles.delete();
      session_depths.delete();
    endfunction

    // -------------------------------------------------------------------------
    // Geometry
    // -------------------------------------------------------------------------
    protected function int unsigned ceil_log2(int unsigned value);
      int unsigned result = 0;
      while ((1 << result) < value) result++;
      return result;
    endfunction

    // Logical address, spare index and physical row and column bit 0 at step k
    protected function void locate(input int unsigned mem, input bit down, input int unsigned step,
                                   output int unsigned addr, output int unsigned row,
                                   output bit row_bit, output bit col_bit);
      int unsigned  total_bits;
      int unsigned  col_bits;
      int unsigned  row_bits;
      int unsigned  index;
      int unsigned  col;
      kz_scramble_t scramble;

      total_bits = visit_log2[mem];
      col_bits   = int'(cfg[mem].mux_log2);
      row_bits   = total_bits - col_bits;
      scramble   = cfg[mem].scramble;
      index      = down ? (1 << total_bits) - 1 - step : step;

      if (setup.order == KZ_ORDER_FAST_ROW) begin
        row = index & ((1 << row_bits) - 1);
        col = index >> row_bits;
      end else begin
        row = index >> col_bits;
        col = index & ((1 << col_bits) - 1);
      end
      addr = (row << col_bits) | col;

      if (setup.spare_region) row_bit = row[0];
      else row_bit = row[int'(scramble.row_perm[0])] ^ scramble.row_inv[0];
      col_bit = (col_bits == 0) ? 1'b0 : col[int'(scramble.col_perm[0])] ^ scramble.col_inv[0];
    endfunction

    protected function kz_ref_word_t background(int unsigned mem, kz_bg_e bg, bit row_bit,
                                                bit col_bit);
      kz_ref_word_t test_bits;
      kz_ref_word_t row_word;
      kz_ref_word_t col_word;
      test_bits = kz_ref_low_bits(kz_ref_test_width(cfg[mem], 1'b1));
      row_word  = row_bit ? test_bits : '0;

      // Without a column mux the physical column is the bit index itself
      if (cfg[mem].mux_log2 == 0) begin
        col_word = '0;
        for (int b = 1; b < KZ_TDATA_W; b += 2) col_word[b] = 1'b1;
        col_word &= test_bits;
      end else begin
        col_word = col_bit ? test_bits : '0;
      end

      case (bg)
        KZ_BGI_CHECKER: return row_word ^ col_word;
        KZ_BGI_ROW:     return row_word;
        KZ_BGI_COLUMN:  return col_word;
        default:        return '0;
      endcase
    endfunction

    protected function kz_ref_word_t lane_bits(int unsigned mem, bit odd);
      kz_ref_word_t bits = '0;
      for (int b = 0; b < KZ_TDATA_W; b++) bits[b] = ((b / 8) % 2) == int'(odd);
      return bits & kz_ref_low_bits(kz_ref_test_width(cfg[mem], 1'b1));
    endfunction

    // -------------------------------------------------------------------------
    // One operation on every memory of the session
    // -------------------------------------------------------------------------
    protected function void issue(int unsigned elem, bit down, int unsigned step,
                                  int unsigned op_idx, kz_uop_t uop, kz_comp_t comp, kz_bg_e bg);
      stop_now = 1'b0;
      for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
        kz_ref_access_t     access;
        kz_ref_access_t     companion;
        kz_ref_access_t     cycle_accesses[$];
        kz_ref_port_op_t    port_ops[$];
        kz_ref_pass_ports_t ports;
        kz_ref_word_t       test_bits;
        kz_ref_word_t       even_bits;
        kz_ref_word_t       odd_bits;
        kz_ref_word_t       pattern;
        int unsigned        depth;
        int unsigned        addr;
        int unsigned        row;
        bit                 row_bit;
        bit                 col_bit;
        bit                 has_companion;

        depth = 1 << visit_log2[mem];
        if (!active[mem] || step >= depth) continue;
        locate(mem, down, step, addr, row, row_bit, col_bit);
        if (setup.spare_region && row >= int'(cfg[mem].spare_rows)) continue;

        ports     = kz_ref_pass_ports(cfg[mem], port_pass);
        test_bits = kz_ref_low_bits(kz_ref_test_width(cfg[mem], 1'b1));
        even_bits = lane_bits(mem, 1'b0);
        odd_bits  = lane_bits(mem, 1'b1);
        pattern   = background(mem, bg, row_bit, col_bit);

        access.we        = uop.write;
        access.spare_row = setup.spare_region;
        access.raw       = setup.raw;
        access.addr      = KZ_ADDR_W'(addr);
        access.port      = uop.write ? ports.write_port : ports.read_port;
        access.companion = 1'b0;
        access.op        = ops_issued;
        if (uop.write) begin
          case (kz_lanes_e'(uop.arg[1:0]))
            KZ_LANES_EVEN: access.wmask = even_bits;
            KZ_LANES_ODD:  access.wmask = odd_bits;
            default:       access.wmask = test_bits;
          endcase
          access.wdata = pattern ^ (uop.arg[2] ? test_bits : '0);
        end else begin
          access.wdata = pattern ^ (uop.arg[2] ? even_bits : '0) ^ (uop.arg[1] ? odd_bits : '0);
          access.wmask = kz_ref_low_bits(kz_ref_test_width(cfg[mem], setup.raw));
        end

        // Companion read on the pass's companion port
        has_companion = comp.kind != KZ_COMP_NONE && kz_takes_companion(cfg[mem]) &&
            ports.comp_port != access.port;
        if (has_companion && comp.kind == KZ_COMP_NEXT) begin
          if (step + 1 < depth) begin
            int unsigned next_row;
            locate(mem, down, step + 1, addr, next_row, row_bit, col_bit);
            if (setup.spare_region && next_row >= int'(cfg[mem].spare_rows)) has_companion = 1'b0;
          end else begin
            has_companion = 1'b0;
          end
        end
        if (has_companion) begin
          companion           = access;
          companion.we        = 1'b0;
          companion.addr      = KZ_ADDR_W'(addr);
          companion.port      = ports.comp_port;
          companion.companion = 1'b1;
          companion.wdata     = background(mem, bg, row_bit, col_bit) ^
              (comp.pol[0] ? even_bits : '0) ^ (comp.pol[1] ? odd_bits : '0);
          companion.wmask     = kz_ref_low_bits(kz_ref_test_width(cfg[mem], setup.raw));
        end

        // Both accesses of the op in port order, as the pins show them
        cycle_accesses.push_back(access);
        if (has_companion) begin
          if (companion.port < access.port) cycle_accesses.push_front(companion);
          else cycle_accesses.push_back(companion);
        end

        if (stopped) begin
          foreach (cycle_accesses[i]) tail[mem].push_back(cycle_accesses[i]);
          continue;
        end
        foreach (cycle_accesses[i]) begin
          kz_ref_port_op_t port_op;
          accesses[mem].push_back(cycle_accesses[i]);
          port_op.port  = cycle_accesses[i].port;
          port_op.we    = cycle_accesses[i].we;
          port_op.spare = cycle_accesses[i].spare_row;
          port_op.raw   = cycle_accesses[i].raw;
          port_op.addr  = int'(cycle_accesses[i].addr);
          port_op.wdata = cycle_accesses[i].wdata;
          port_op.wmask = cycle_accesses[i].wmask;
          port_ops.push_back(port_op);
        end
        if (has_companion) companion_reads[mem]++;

        if (port_ops.size() == 1) begin
          kz_ref_word_t known;
          port_ops[0].rdata = memories[mem].access(
              port_ops[0].we,
              port_ops[0].spare,
              port_ops[0].raw,
              port_ops[0].addr,
              port_ops[0].wdata,
              port_ops[0].wmask,
              now,
              known,
              port_ops[0].port
          );
          port_ops[0].known = known;
        end else begin
          memories[mem].cycle(port_ops, now);
        end

        // Primary read first, then the companion
        for (int pick = 0; pick < 2; pick++) begin
          foreach (cycle_accesses[i]) begin
            if (cycle_accesses[i].we || cycle_accesses[i].companion != (pick == 1)) continue;
            check_read(mem, elem, down, step, op_idx, uop, comp.kind, bg, cycle_accesses[i],
                       port_ops[i]);
          end
        end
      end

      if (stopped) begin
        if (tail_left > 0) tail_left--;
        return;
      end
      ops_issued++;
      issue_cycles++;
      now++;
      if (stop_now) begin
        stopped   = 1'b1;
        tail_left = tail_limit;
      end
    endfunction

    // Compare, count, record and stop on one read of the op
    protected function void check_read(
        int unsigned mem, int unsigned elem, bit down, int unsigned step, int unsigned op_idx,
        kz_uop_t uop, kz_comp_e comp, kz_bg_e bg, kz_ref_access_t access, kz_ref_port_op_t result);
      kz_ref_word_t syndrome;
      if ((result.known & access.wmask) != access.wmask) unknown_reads++;
      syndrome = (result.rdata ^ access.wdata) & access.wmask;
      if (syndrome == '0 || stop_now) return;

      fails_seen++;
      if (fail_count[mem] < KZ_REF_COUNT_MAX) fail_count[mem]++;
      if (fail_count[mem] == KZ_REF_COUNT_MAX) errors[KZ_ERR_SATURATED] = 1'b1;
      fail_mask[mem] = 1'b1;
      if (setup.record_en) begin
        kz_record_t record;
        record           = '0;
        record.seq       = seq;
        record.mem       = KZ_MEM_IDX_W'(mem);
        record.session   = KZ_SESSION_W'(session_index);
        record.bg        = bg;
        record.elem      = KZ_UCODE_ADDR_W'(elem);
        record.op_idx    = KZ_OP_IDX_W'(op_idx);
        record.uop       = uop;
        record.port      = KZ_PORT_W'(access.port);
        record.companion = access.companion;
        record.addr      = access.addr;
        record.syndrome  = syndrome;
        records.push_back(record);
        seq++;
      end
      if (stop_target != 0 && fails_seen == stop_target) begin
        stop_now             = 1'b1;
        stop_point.session   = KZ_SESSION_W'(session_index);
        stop_point.port_pass = KZ_PORT_PASS_W'(port_pass);
        stop_point.bg        = bg;
        stop_point.elem      = KZ_UCODE_ADDR_W'(elem);
        stop_point.op_idx    = KZ_OP_IDX_W'(op_idx);
        stop_point.uop       = uop;
        stop_point.comp      = comp;
        stop_point.down      = down;
        stop_point.step      = KZ_STEP_W'(step);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Session planning
    // -------------------------------------------------------------------------
    // A budget field of 0 selects POWER_BUDGET, any other value is capped by it
    function int unsigned session_cap(kz_setup_t run_setup);
      int unsigned field = kz_ref_setup_budget(run_setup);
      if (field == 0) return power_budget;
      if (power_budget != 0 && power_budget < field) return power_budget;
      return field;
    endfunction

    // Sessions of every port pass, without companion weights
    function void plan_sessions(input logic [KZ_NUM_MEMS-1:0] mask, input int unsigned limit,
                                ref logic [KZ_NUM_MEMS-1:0] planned[$]);
      kz_ref_plan_sessions(cfg, mask, limit, planned);
    endfunction

    function void plan_port_sessions(input logic [KZ_NUM_MEMS-1:0] mask, input int unsigned limit,
                                     input bit companions, ref logic [KZ_NUM_MEMS-1:0] planned[$],
                                     ref int unsigned passes[$]);
      kz_ref_plan_port_sessions(cfg, mask, limit, companions, planned, passes);
    endfunction

    // -------------------------------------------------------------------------
    // Program execution
    // -------------------------------------------------------------------------
    function void run(kz_setup_t run_setup);
      longint unsigned start_cycles;

      clear_results();
      setup        = run_setup;
      last_setup   = run_setup;
      comp_allowed = companions_allowed(setup);
      plan_port_sessions(setup.mem_mask, session_cap(setup), run_companions(setup), sessions,
                         session_passes);

      case (setup.stop_mode)
        KZ_STOP_FIRST: stop_target = 1;
        KZ_STOP_NTH:   stop_target = (setup.stop_count == 0) ? 1 : int'(setup.stop_count);
        default:       stop_target = 0;
      endcase
      fails_seen = 0;
      tail_left  = 0;

      // A stop near the end of a session can still let the tail into the
      // next one, so the tail runs on across sessions
      foreach (sessions[i]) begin
        if ((stopped && tail_left == 0) || aborted) break;

        // A ROM session issues 2n reads of its own and no RAM op. A stop
        // tail that is still running goes on into its reads.
        if (session_passes[i] == KZ_REF_ROM_PASS) begin
          int unsigned rom_depth;
          rom_depth = kz_ref_rom_depth(cfg, sessions[i], setup.spare_region);
          run_rom_session(sessions[i], rom_depth);
          if (stopped) break;
          issue_cycles += 2 * longint'(rom_depth);
          now += 2 * longint'(rom_depth);
          session_cycles.push_back(2 * longint'(rom_depth));
          session_depths.push_back(rom_depth);
          continue;
        end
        session_index = i;
        port_pass     = session_passes[i];
        start_cycles  = issue_cycles;
        run_session(sessions[i]);
        session_cycles.push_back(issue_cycles - start_cycles);
        session_depths.push_back(largest_depth);
      end
      largest_depth = 0;
      foreach (session_depths[i]) begin
        if (session_depths[i] > largest_depth) largest_depth = session_depths[i];
      end

      go = !aborted && !stopped && fail_mask == '0;
    endfunction

    // Every ROM of the session reads word k at step k of the up element and
    // word D-1-k at step k of the down element, through port 0 at the plain
    // word address with raw and spare_row low, and idles past its own depth.
    // A ROM compares no single read, so the reads carry no expected data. In
    // a spare-region run the session reads nothing. After a stop each cycle
    // with reads is one op of the tail.
    protected function void run_rom_session(logic [KZ_NUM_MEMS-1:0] session_mask,
                                            int unsigned depth);
      for (int unsigned half = 0; half < 2; half++) begin
        for (int unsigned step = 0; step < depth; step++) begin
          if (stopped && tail_left == 0) return;
          for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
            kz_ref_access_t access;
            int unsigned    words;
            words = 1 << cfg[mem].depth_log2;
            if (!session_mask[mem] || setup.spare_region || step >= words) continue;
            access.we        = 1'b0;
            access.spare_row = 1'b0;
            access.raw       = 1'b0;
            access.addr      = KZ_ADDR_W'((half == 0) ? step : words - 1 - step);
            access.wdata     = '0;
            access.wmask     = '0;
            access.port      = 0;
            access.companion = 1'b0;
            access.op        = ops_issued;
            if (stopped) tail[mem].push_back(access);
            else accesses[mem].push_back(access);
          end
          if (stopped) tail_left--;
          else ops_issued++;
        end
      end
    endfunction

    // The sequencer refuses an instruction before any of its ops is issued
    // when it runs a companion of the reserved kind 3, a companion is not
    // allowed in the run, a same companion sits beside a write, or a next
    // companion sits in the first element of the pass (first = the first
    // element after the start or after a loop jump).
    protected function bit bad_companions(kz_insn_t insn, kz_comp_word_t word, int unsigned count,
                                          bit first);
      for (int unsigned op = 0; op < count; op++) begin
        if (word[op].kind == KZ_COMP_NONE) continue;
        if (word[op].kind != KZ_COMP_NEXT && word[op].kind != KZ_COMP_SAME) return 1'b1;
        if (!comp_allowed) return 1'b1;
        if (word[op].kind == KZ_COMP_SAME && insn.ops[op].write) return 1'b1;
        if (word[op].kind == KZ_COMP_NEXT && first) return 1'b1;
      end
      return 1'b0;
    endfunction

    protected function void run_session(logic [KZ_NUM_MEMS-1:0] session_mask);
      logic          [31:0] image     [KZ_UCODE_DEPTH];
      kz_comp_word_t        comp_image[KZ_UCODE_DEPTH];
      kz_bg_e               backgrounds[$];
      int unsigned          bg_pos;
      int unsigned          pc;
      bit                   first;

      if (setup.alg == 0) begin
        image      = ucode;
        comp_image = ucode_comp;
      end else begin
        kz_ref_rom(int'(setup.alg), image);
        kz_ref_rom_comp(int'(setup.alg), comp_image);
      end

      for (int i = 0; i < 4; i++) begin
        if (setup.bg_set[i]) backgrounds.push_back(kz_bg_e'(i));
      end
      if (backgrounds.size() == 0) backgrounds.push_back(KZ_BGI_SOLID);

      largest_depth = 0;
      foreach (active[i]) begin
        active[i] = session_mask[i];
        if (setup.spare_region) begin
          if (cfg[i].spare_rows == 0) active[i] = 1'b0;
          visit_log2[i] = ceil_log2(int'(cfg[i].spare_rows)) + int'(cfg[i].mux_log2);
        end else begin
          visit_log2[i] = int'(cfg[i].depth_log2);
        end
        if (active[i] && (1 << visit_log2[i]) > largest_depth) largest_depth = 1 << visit_log2[i];
      end

      bg_pos = 0;
      pc     = 0;
      first  = 1'b1;

      forever begin
        kz_insn_t insn;
        if (stopped && tail_left == 0) break;
        if (pc >= KZ_UCODE_DEPTH) begin
          if (!stopped) begin
            no_end                = 1'b1;
            aborted               = 1'b1;
            errors[KZ_ERR_NO_END] = 1'b1;
          end
          break;
        end

        insn = image[pc];
        case (insn.kind)
          KZ_INSN_ELEM: begin
            int unsigned count = (int'(insn.count) > KZ_OPS_PER_ELEM) ? KZ_OPS_PER_ELEM : int'(insn.count);
            bit down = insn.dir == KZ_DIR_DOWN;
            if (bad_companions(insn, comp_image[pc], count, first)) begin
              if (!stopped) begin
                program_error          = 1'b1;
                aborted                = 1'b1;
                errors[KZ_ERR_PROGRAM] = 1'b1;
              end
              break;
            end
            for (int unsigned step = 0; step < largest_depth; step++) begin
              for (int unsigned op = 0; op < count; op++) begin
                if (stopped && tail_left == 0) break;
                issue(pc, down, step, op, insn.ops[op], comp_image[pc][op], backgrounds[bg_pos]);
              end
            end
            first = 1'b0;
            pc++;
          end
          KZ_INSN_PAUSE: begin
            if (!stopped) begin
              issue_cycles += longint'(setup.pause_cycles);
              pause_total += longint'(setup.pause_cycles);
              now += longint'(setup.pause_cycles);
            end
            pc++;
          end
          KZ_INSN_LOOP: begin
            if (bg_pos + 1 < backgrounds.size()) begin
              bg_pos++;
              pc    = int'(image[pc][KZ_UCODE_ADDR_W-1:0]);
              first = 1'b1;
            end else begin
              pc++;
            end
          end
          default: break;
        endcase
      end

    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Pin access checker, shared by the op monitor and the tests
  // ---------------------------------------------------------------------------
  // The queue of each memory holds the accesses that must happen, followed by
  // those that may still follow a stop or an abort.
  class kz_ref_pin_checker;
    bit                     present;
    bit                     armed;
    logic [KZ_NUM_MEMS-1:0] mask;
    kz_ref_access_t         expected[KZ_NUM_MEMS][$];
    int unsigned            required[KZ_NUM_MEMS];
    int unsigned            seen[KZ_NUM_MEMS];
    bit                     broken[KZ_NUM_MEMS];
    int unsigned            errors;

    function new();
      present = 1'b0;
      armed   = 1'b0;
      mask    = '0;
      errors  = 0;
    endfunction

    function void arm(kz_ref_model model, bit prefix_only = 1'b0);
      mask = model.last_setup.mem_mask;
      foreach (expected[i]) begin
        expected[i] = model.accesses[i];
        required[i] = prefix_only ? 0 : expected[i].size();
        foreach (model.tail[i][j]) expected[i].push_back(model.tail[i][j]);
        seen[i]     = 0;
        broken[i]   = 1'b0;
      end
      errors = 0;
      armed  = 1'b1;
    endfunction

    // Memories in the mask that must see no access at all
    function void arm_quiet(logic [KZ_NUM_MEMS-1:0] quiet_mask);
      mask = quiet_mask;
      foreach (expected[i]) begin
        expected[i].delete();
        required[i] = 0;
        seen[i]     = 0;
        broken[i]   = 1'b0;
      end
      errors = 0;
      armed  = 1'b1;
    endfunction

    // Returns an error message, or an empty string when the access matches.
    // A memory is no longer compared after its first mismatch, because every
    // later access of a shifted stream would be reported again. The ports of
    // one memory are observed in increasing port order within a cycle.
    function string observe(int unsigned mem, kz_mem_req_t req);
      return observe_port(mem, 0, req.we, req.spare_row, req.raw, req.addr, req.wdata, req.wmask);
    endfunction

    // Only port 0 has the raw pin, and it acts on every port of the memory,
    // so an access of ports 1 to 3 is compared with the raw pin of port 0.
    function string observe_extra(int unsigned mem, int unsigned port, kz_mem_port_req_t req,
                                  logic raw);
      return observe_port(mem, port, req.we, req.spare_row, raw, req.addr, req.wdata, req.wmask);
    endfunction

    function string observe_port(int unsigned mem, int unsigned port, logic we, logic spare_row,
                                 logic raw, logic [KZ_ADDR_W-1:0] addr,
                                 logic [KZ_TDATA_W-1:0] wdata, logic [KZ_TDATA_W-1:0] wmask);
      kz_ref_access_t want;
      int unsigned    index;
      string          action;
      logic           same_data;
      if (!armed || !mask[mem] || broken[mem]) return "";
      index  = seen[mem];
      action = we ? "write" : "read";
      seen[mem]++;
      if (index >= expected[mem].size()) begin
        errors++;
        broken[mem] = 1'b1;
        return $sformatf(
            "op monitor: mem %0d access %0d is extra (port %0d %s 0x%0h spare_row=%b)",
            mem,
            index,
            port,
            action,
            addr,
            spare_row
        );
      end

      want      = expected[mem][index];
      same_data = !want.we || (wmask === want.wmask && (wdata & want.wmask) === (want.wdata & want.wmask));
      if (port == want.port && we === want.we && spare_row === want.spare_row &&
          raw === want.raw && addr === want.addr && same_data) begin
        return "";
      end
      errors++;
      broken[mem] = 1'b1;
      return $sformatf(
          {
            "op monitor: mem %0d access %0d seen port %0d %s addr=0x%0h spare_row=%b raw=%b ",
            "wdata=0x%0h wmask=0x%0h, expected port %0d we=%b addr=0x%0h spare_row=%b ",
            "raw=%b wdata=0x%0h wmask=0x%0h companion=%b"
          },
          mem,
          index,
          port,
          action,
          addr,
          spare_row,
          raw,
          wdata,
          wmask,
          want.port,
          want.we,
          want.addr,
          want.spare_row,
          want.raw,
          want.wdata,
          want.wmask,
          want.companion
      );
    endfunction

    // Ends the check and lists the memories that missed accesses
    function void disarm(ref string messages[$]);
      messages.delete();
      if (!armed) return;
      foreach (expected[i]) begin
        if (mask[i] && !broken[i] && seen[i] < required[i]) begin
          errors++;
          messages.push_back(
              $sformatf("op monitor: mem %0d saw %0d of %0d accesses", i, seen[i], required[i]));
        end
      end
      armed = 1'b0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Wrapper boundary register
  // ---------------------------------------------------------------------------
  // The segment of a memory with D address bits and test width T holds, from
  // the WSO end: ce, we, addr, wdata, wmask, spare_row, raw (input cells) and
  // the T read-data bits (output cells) of port 0. Ports 1 to 3 follow in
  // port order with ce, we if the port writes, addr, wdata and wmask if it
  // writes, spare_row if the memory has spare rows, and the read data if it
  // reads. Segments follow each other from memory 0 at the WSO end.
  function automatic int unsigned kz_ref_wbr_port_length(input kz_mem_cfg_t cfg,
                                                         input int unsigned port);
    int unsigned width = kz_ref_test_width(cfg, 1'b1);
    int unsigned cells;
    if (port == 0) return 4 + int'(cfg.depth_log2) + 3 * width;
    if (port >= kz_port_count(cfg)) return 0;
    cells = 1 + int'(cfg.depth_log2);
    if (kz_port_writes(cfg, port)) cells += 1 + 2 * width;
    if (cfg.spare_rows != 0) cells += 1;
    if (kz_port_reads(cfg, port)) cells += width;
    return cells;
  endfunction

  // First cell of a port inside its memory's segment
  function automatic int unsigned kz_ref_wbr_port_offset(input kz_mem_cfg_t cfg,
                                                         input int unsigned port);
    int unsigned offset = 0;
    for (int unsigned p = 0; p < port; p++) offset += kz_ref_wbr_port_length(cfg, p);
    return offset;
  endfunction

  function automatic int unsigned kz_ref_wbr_segment(input kz_mem_cfg_t cfg);
    return kz_ref_wbr_port_offset(cfg, KZ_PORTS_MAX);
  endfunction

  function automatic int unsigned kz_ref_wbr_offset(input kz_cluster_cfg_t cfg,
                                                    input int unsigned mem);
    int unsigned offset = 0;
    for (int unsigned i = 0; i < mem; i++) offset += kz_ref_wbr_segment(cfg[i]);
    return offset;
  endfunction

  function automatic int unsigned kz_ref_wbr_length(input kz_cluster_cfg_t cfg);
    return kz_ref_wbr_offset(cfg, KZ_NUM_MEMS);
  endfunction

  // Cells of port 1 to 3 of the memory whose segment starts at offset
  function automatic void kz_ref_wbr_put_port(
      ref kz_scan_t bits, input int unsigned offset, input kz_mem_cfg_t cfg,
      input int unsigned port, input kz_mem_port_req_t req, input kz_ref_word_t rdata);
    int unsigned depth_bits = int'(cfg.depth_log2);
    int unsigned width      = kz_ref_test_width(cfg, 1'b1);
    int unsigned position   = offset + kz_ref_wbr_port_offset(cfg, port);
    if (port == 0 || port >= kz_port_count(cfg)) return;
    bits[position++] = req.ce;
    if (kz_port_writes(cfg, port)) bits[position++] = req.we;
    for (int unsigned i = 0; i < depth_bits; i++) bits[position++] = req.addr[i];
    if (kz_port_writes(cfg, port)) begin
      for (int unsigned i = 0; i < width; i++) bits[position++] = req.wdata[i];
      for (int unsigned i = 0; i < width; i++) bits[position++] = req.wmask[i];
    end
    if (cfg.spare_rows != 0) bits[position++] = req.spare_row;
    if (kz_port_reads(cfg, port)) begin
      for (int unsigned i = 0; i < width; i++) bits[position++] = rdata[i];
    end
  endfunction

  // Cells a port lacks read as 0
  function automatic void kz_ref_wbr_get_port(
      input kz_scan_t bits, input int unsigned offset, input kz_mem_cfg_t cfg,
      input int unsigned port, output kz_mem_port_req_t req, output kz_ref_word_t rdata);
    int unsigned depth_bits = int'(cfg.depth_log2);
    int unsigned width      = kz_ref_test_width(cfg, 1'b1);
    int unsigned position   = offset + kz_ref_wbr_port_offset(cfg, port);
    req   = '0;
    rdata = '0;
    if (port == 0 || port >= kz_port_count(cfg)) return;
    req.ce = bits[position++];
    if (kz_port_writes(cfg, port)) req.we = bits[position++];
    for (int unsigned i = 0; i < depth_bits; i++) req.addr[i] = bits[position++];
    if (kz_port_writes(cfg, port)) begin
      for (int unsigned i = 0; i < width; i++) req.wdata[i] = bits[position++];
      for (int unsigned i = 0; i < width; i++) req.wmask[i] = bits[position++];
    end
    if (cfg.spare_rows != 0) req.spare_row = bits[position++];
    if (kz_port_reads(cfg, port)) begin
      for (int unsigned i = 0; i < width; i++) rdata[i] = bits[position++];
    end
  endfunction

  // What the input cells of port 1 to 3 take from a system request in
  // WS_EXTEST. Cells the port lacks stay 0.
  function automatic kz_mem_port_req_t kz_ref_wbr_capture_port(
      input kz_mem_cfg_t cfg, input int unsigned port, input kz_sys_req_t sys);
    kz_mem_port_req_t req;
    kz_ref_word_t     data_bits;
    data_bits = kz_ref_low_bits(kz_ref_test_width(cfg, 1'b0));
    req       = '0;
    if (port == 0 || port >= kz_port_count(cfg)) return req;
    req.ce   = sys.ce;
    req.addr = sys.addr & KZ_ADDR_W'((1 << cfg.depth_log2) - 1);
    if (kz_port_writes(cfg, port)) begin
      req.we    = sys.we;
      req.wdata = kz_ref_word_t'(sys.wdata) & data_bits;
      req.wmask = kz_ref_word_t'(sys.wmask) & data_bits;
    end
    return req;
  endfunction

  // A ring access is not performed when one port has its ce and we cells set
  // and another port its ce cell, at the same D address bits and spare_row.
  // Cells a port lacks count as 0.
  function automatic bit kz_ref_ring_conflict(input kz_mem_cfg_t cfg, input kz_mem_req_t req,
                                              input kz_mem_port_req_t [KZ_PORTS_MAX-1:1] port_req);
    logic [KZ_ADDR_W-1:0] addr_bits;
    bit                   ce   [KZ_PORTS_MAX];
    bit                   we   [KZ_PORTS_MAX];
    bit                   spare[KZ_PORTS_MAX];
    logic [KZ_ADDR_W-1:0] addr [KZ_PORTS_MAX];
    addr_bits = KZ_ADDR_W'((1 << cfg.depth_log2) - 1);
    for (int unsigned p = 0; p < KZ_PORTS_MAX; p++) begin
      if (p == 0) begin
        ce[p]    = req.ce;
        we[p]    = req.we;
        spare[p] = cfg.spare_rows != 0 && req.spare_row;
        addr[p]  = req.addr & addr_bits;
      end else begin
        ce[p]    = p < kz_port_count(cfg) && port_req[p].ce;
        we[p]    = kz_port_writes(cfg, p) && port_req[p].we;
        spare[p] = cfg.spare_rows != 0 && port_req[p].spare_row;
        addr[p]  = port_req[p].addr & addr_bits;
      end
    end
    for (int unsigned p = 0; p < KZ_PORTS_MAX; p++) begin
      if (!ce[p] || !we[p]) continue;
      for (int unsigned q = 0; q < KZ_PORTS_MAX; q++) begin
        if (q != p && ce[q] && addr[q] == addr[p] && spare[q] == spare[p]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Bits above D and T are dropped on the way in and read 0 on the way out
  function automatic void kz_ref_wbr_put(ref kz_scan_t bits, input int unsigned offset,
                                         input kz_mem_cfg_t cfg, input kz_mem_req_t req,
                                         input kz_ref_word_t rdata);
    int unsigned depth_bits = int'(cfg.depth_log2);
    int unsigned width      = kz_ref_test_width(cfg, 1'b1);
    int unsigned position   = offset;
    bits[position++] = req.ce;
    bits[position++] = req.we;
    for (int unsigned i = 0; i < depth_bits; i++) bits[position++] = req.addr[i];
    for (int unsigned i = 0; i < width; i++) bits[position++] = req.wdata[i];
    for (int unsigned i = 0; i < width; i++) bits[position++] = req.wmask[i];
    bits[position++] = req.spare_row;
    bits[position++] = req.raw;
    for (int unsigned i = 0; i < width; i++) bits[position++] = rdata[i];
  endfunction

  function automatic void kz_ref_wbr_get(input kz_scan_t bits, input int unsigned offset,
                                         input kz_mem_cfg_t cfg, output kz_mem_req_t req,
                                         output kz_ref_word_t rdata);
    int unsigned depth_bits = int'(cfg.depth_log2);
    int unsigned width      = kz_ref_test_width(cfg, 1'b1);
    int unsigned position   = offset;
    req   = '0;
    rdata = '0;
    req.ce = bits[position++];
    req.we = bits[position++];
    for (int unsigned i = 0; i < depth_bits; i++) req.addr[i] = bits[position++];
    for (int unsigned i = 0; i < width; i++) req.wdata[i] = bits[position++];
    for (int unsigned i = 0; i < width; i++) req.wmask[i] = bits[position++];
    req.spare_row = bits[position++];
    req.raw       = bits[position++];
    for (int unsigned i = 0; i < width; i++) rdata[i] = bits[position++];
  endfunction

  // Set by the tests while WS_EXTEST may drive sys_rdata_o of a locked memory
  // from its output cells
  bit kz_ref_external_test = 1'b0;

  // What the input cells of a memory take from a system request in WS_EXTEST.
  // Port 0 of a ROM cannot write, so its we, wdata and wmask cells take 0.
  function automatic kz_mem_req_t kz_ref_wbr_capture(input kz_mem_cfg_t cfg,
                                                     input kz_sys_req_t sys);
    kz_mem_req_t  req;
    kz_ref_word_t data_bits;
    data_bits  = kz_ref_low_bits(kz_ref_test_width(cfg, 1'b0));
    req        = '0;
    req.ce     = sys.ce;
    req.addr   = sys.addr & KZ_ADDR_W'((1 << cfg.depth_log2) - 1);
    if (kz_port_writes(cfg, 0)) begin
      req.we    = sys.we;
      req.wdata = kz_ref_word_t'(sys.wdata) & data_bits;
      req.wmask = kz_ref_word_t'(sys.wmask) & data_bits;
    end
    return req;
  endfunction

  // Port 0 pins that follow the input cells in external and ring test. A ROM
  // drives we, wdata, wmask, spare_row and raw 0 in every mode, whatever its
  // cells hold.
  function automatic kz_mem_req_t kz_ref_wbr_pins(input kz_mem_cfg_t cfg, input kz_mem_req_t cells);
    kz_mem_req_t pins;
    pins = cells;
    if (!kz_port_writes(cfg, 0)) begin
      pins.we    = 1'b0;
      pins.wdata = '0;
      pins.wmask = '0;
    end
    if (kz_is_rom(cfg)) begin
      pins.spare_row = 1'b0;
      pins.raw       = 1'b0;
    end
    return pins;
  endfunction

  // ---------------------------------------------------------------------------
  // Transparency monitor settings, written by the tests
  // ---------------------------------------------------------------------------
  // run_mask lists the memories allowed to see CE while locked. Tests that do
  // not manage it leave every memory allowed. owned is checked against lock_o
  // only while owned_known is set.
  class kz_ref_func_state;
    bit                     present;
    logic [KZ_NUM_MEMS-1:0] run_mask;
    bit                     owned_known;
    logic [KZ_NUM_MEMS-1:0] owned;
    bit                     serial;  // WS_EXTEST or WS_INTEST_RING may be in effect

    function new();
      present     = 1'b0;
      run_mask    = '1;
      owned_known = 1'b0;
      owned       = '0;
      serial      = 1'b0;
    endfunction
  endclass

  kz_ref_pin_checker kz_op_check = new();
  kz_ref_func_state kz_func_state = new();

endpackage
