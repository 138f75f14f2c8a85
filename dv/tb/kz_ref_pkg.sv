// =============================================================================
// kz_ref_pkg.sv : transaction-level reference model of the cluster
// =============================================================================

package kz_ref_pkg;
  import kz_pkg::*;
  import kz_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Expected pin access
  // ---------------------------------------------------------------------------
  typedef struct {
    bit                    we;
    bit                    spare_row;
    bit                    raw;
    logic [KZ_ADDR_W-1:0]  addr;
    logic [KZ_TDATA_W-1:0] wdata;      // write data, or expected data of a read
    logic [KZ_TDATA_W-1:0] wmask;      // write enables, or compared bits of a read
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
    KZ_REF_RETENTION
  } kz_ref_fault_kind_e;

  // value is the stuck value, the blocked transition (1 = up), the value
  // forced into a coupled victim, or the value that a retention cell loses.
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
    case (fault.kind)
      KZ_FAULT_STUCK_AT:     result.kind = KZ_REF_STUCK;
      KZ_FAULT_COUPLING:     result.kind = KZ_REF_COUPLING;
      KZ_FAULT_DECODER:      result.kind = KZ_REF_DECODER;
      KZ_FAULT_READ_DISTURB: result.kind = KZ_REF_DISTURB;
      KZ_FAULT_RETENTION:    result.kind = KZ_REF_RETENTION;
      default: begin
        result.kind  = KZ_REF_TRANSITION;
        result.value = fault.rising;
      end
    endcase
    return result;
  endfunction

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
    // Returns the read data (0 for writes) and the bits whose content is known.
    function kz_ref_word_t access (input bit we, input bit spare, input bit raw,
                                   input int unsigned addr, input kz_ref_word_t wdata,
                                   input kz_ref_word_t wmask, input longint unsigned now,
                                   output kz_ref_word_t rdata_known);
      int unsigned  index;
      kz_ref_word_t seen;
      kz_ref_word_t stuck;
      kz_ref_word_t enable;
      kz_ref_word_t previous;
      kz_ref_word_t rdata;
      kz_ref_word_t written;
      kz_ref_word_t victim_stuck;

      if (spare && ((addr >> cfg.mux_log2) & 3) >= int'(cfg.spare_rows)) spare_errors++;

      foreach (faults[i]) begin
        if (hits(i, KZ_REF_DECODER, spare, addr)) begin
          addr = faults[i].target_addr;
          break;
        end
      end
      index = slot(spare, addr);
      seen  = visible(raw);
      stuck = stuck_bits(spare, addr);

      // Retention decay
      foreach (faults[i]) begin
        int unsigned position;
        if (!hits(i, KZ_REF_RETENTION, spare, addr)) continue;
        position = faults[i].bit_index;
        if (known[index][position] && !stuck[position] && value[index][position] == faults[i].value &&
            now - faults[i].last_write > faults[i].threshold) begin
          value[index][position] = !faults[i].value;
        end
      end

      rdata_known = '1;
      if (we) begin
        written = wmask & seen;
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
        return '0;
      end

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
  // The budget field is placed in KZ_SETUP bits 83:78, above pause_cycles. It
  // is reached by position, so that the model also builds with a setup type
  // that ends at pause_cycles, where the field then reads 0.
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned KZ_REF_BUDGET_LSB  = 78;
  localparam int unsigned KZ_REF_BUDGET_W    = 6;
  localparam int unsigned KZ_REF_SESSION_GAP = 5;    // cycles without issue
  // verilog_format: on

  typedef logic [127:0] kz_ref_setup_bits_t;

  function automatic int unsigned kz_ref_setup_budget(input kz_setup_t setup);
    kz_ref_setup_bits_t bits = kz_ref_setup_bits_t'(setup);
    return int'(bits[KZ_REF_BUDGET_LSB+:KZ_REF_BUDGET_W]);
  endfunction

  function automatic kz_setup_t kz_ref_with_budget(input kz_setup_t setup,
                                                   input int unsigned budget);
    kz_ref_setup_bits_t bits = kz_ref_setup_bits_t'(setup);
    bits[KZ_REF_BUDGET_LSB+:KZ_REF_BUDGET_W] = KZ_REF_BUDGET_W'(budget);
    return kz_setup_t'(bits[KZ_SETUP_W-1:0]);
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
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Cluster model
  // ---------------------------------------------------------------------------
  // Memories of the mask are taken in index order. A memory joins the
  // current session while the summed weights stay within the budget,
  // otherwise it opens the next one. A memory heavier than the budget runs
  // alone. A budget of 0 puts every memory in one session.
  function automatic void kz_ref_plan_sessions(
      input kz_cluster_cfg_t cfg, input logic [KZ_NUM_MEMS-1:0] mask, input int unsigned limit,
      ref logic [KZ_NUM_MEMS-1:0] planned[$]);
    logic [KZ_NUM_MEMS-1:0] current;
    int unsigned            weight;
    planned.delete();
    current = '0;
    weight  = 0;
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (!mask[mem]) continue;
      if (limit != 0 && current != '0 && weight + int'(cfg[mem].weight) > limit) begin
        planned.push_back(current);
        current = '0;
        weight  = 0;
      end
      current[mem] = 1'b1;
      weight += int'(cfg[mem].weight);
    end
    if (current != '0) planned.push_back(current);
  endfunction

  class kz_ref_model;
    kz_cluster_cfg_t           cfg;
    kz_ref_memory              memories[KZ_NUM_MEMS];
    logic [31:0]               ucode[KZ_UCODE_DEPTH];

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
    kz_ctx_t                   stop_point;
    longint unsigned           issue_cycles;
    longint unsigned           ops_issued;
    longint unsigned           pause_total;
    int unsigned               largest_depth;
    kz_ref_access_t            accesses[KZ_NUM_MEMS][$];
    kz_ref_access_t            tail[KZ_NUM_MEMS][$];
    int unsigned               unknown_reads;
    kz_setup_t                 last_setup;

    // Sessions of the last run, with the issue cycles and depth of each.
    // power_budget stands for POWER_BUDGET, and 0 lifts the cap.
    int unsigned               power_budget;
    logic [KZ_NUM_MEMS-1:0]    sessions[$];
    longint unsigned           session_cycles[$];
    int unsigned               session_depths[$];

    // State kept across runs until reset()
    logic [KZ_ERR_W-1:0]       errors;
    logic [KZ_SEQ_W-1:0]       seq;
    longint unsigned           now;

    // Per-run working state
    protected kz_setup_t       setup;
    protected int unsigned     visit_log2[KZ_NUM_MEMS];
    protected bit              active[KZ_NUM_MEMS];
    protected int unsigned     fails_seen;
    protected int unsigned     stop_target;
    protected bit              stop_now;
    protected int unsigned     tail_left;
    protected int unsigned     session_index;

    function new(kz_cluster_cfg_t cluster_cfg);
      cfg        = cluster_cfg;
      tail_limit   = 256;
      power_budget = 0;
      foreach (memories[i]) memories[i] = new(cfg[i]);
      foreach (ucode[i]) ucode[i] = '0;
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

    function void load_ucode(int unsigned addr, logic [31:0] insn);
      ucode[addr%KZ_UCODE_DEPTH] = insn;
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

    // Error bit a start would raise, or -1 when it is accepted
    function int start_refusal(kz_setup_t start_setup, bit busy);
      if (busy) return KZ_ERR_START_BUSY;
      if (start_setup.mem_mask == '0) return KZ_ERR_START_MASK;
      if (int'(start_setup.alg) >= KZ_NUM_ALGS) return KZ_ERR_START_ALG;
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
        fail_count[i] = 0;
      end
      fail_mask     = '0;
      go            = 1'b0;
      stopped       = 1'b0;
      aborted       = 1'b0;
      no_end        = 1'b0;
      stop_point    = '0;
      issue_cycles  = 0;
      ops_issued    = 0;
      pause_total   = 0;
      largest_depth = 0;
      unknown_reads = 0;
      last_setup    = '0;
      session_index = 0;
      sessions.delete();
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
                                  int unsigned op_idx, kz_uop_t uop, kz_bg_e bg);
      stop_now = 1'b0;
      for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
        kz_ref_access_t access;
        kz_ref_word_t   test_bits;
        kz_ref_word_t   even_bits;
        kz_ref_word_t   odd_bits;
        kz_ref_word_t   pattern;
        kz_ref_word_t   rdata;
        kz_ref_word_t   rdata_known;
        kz_ref_word_t   syndrome;
        int unsigned    addr;
        int unsigned    row;
        bit             row_bit;
        bit             col_bit;

        if (!active[mem] || step >= (1 << visit_log2[mem])) continue;
        locate(mem, down, step, addr, row, row_bit, col_bit);
        if (setup.spare_region && row >= int'(cfg[mem].spare_rows)) continue;

        test_bits        = kz_ref_low_bits(kz_ref_test_width(cfg[mem], 1'b1));
        even_bits        = lane_bits(mem, 1'b0);
        odd_bits         = lane_bits(mem, 1'b1);
        pattern          = background(mem, bg, row_bit, col_bit);

        access.we        = uop.write;
        access.spare_row = setup.spare_region;
        access.raw       = setup.raw;
        access.addr      = KZ_ADDR_W'(addr);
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

        if (stopped) begin
          tail[mem].push_back(access);
          continue;
        end
        accesses[mem].push_back(access);

        rdata = memories[mem].access(
            access.we,
            access.spare_row,
            access.raw,
            addr,
            access.wdata,
            access.wmask,
            now,
            rdata_known
        );
        if (access.we) continue;
        if ((rdata_known & access.wmask) != access.wmask) unknown_reads++;
        syndrome = (rdata ^ access.wdata) & access.wmask;
        if (syndrome == '0 || stop_now) continue;

        // Counted fail
        fails_seen++;
        if (fail_count[mem] < KZ_REF_COUNT_MAX) fail_count[mem]++;
        if (fail_count[mem] == KZ_REF_COUNT_MAX) errors[KZ_ERR_SATURATED] = 1'b1;
        fail_mask[mem] = 1'b1;
        if (setup.record_en) begin
          kz_record_t record;
          record          = '0;
          record.seq      = seq;
          record.mem      = KZ_MEM_IDX_W'(mem);
          record.session  = KZ_SESSION_W'(session_index);
          record.bg       = bg;
          record.elem     = KZ_UCODE_ADDR_W'(elem);
          record.op_idx   = KZ_OP_IDX_W'(op_idx);
          record.uop      = uop;
          record.addr     = KZ_ADDR_W'(addr);
          record.syndrome = syndrome;
          records.push_back(record);
          seq++;
        end
        if (stop_target != 0 && fails_seen == stop_target) begin
          stop_now           = 1'b1;
          stop_point.session = KZ_SESSION_W'(session_index);
          stop_point.bg      = bg;
          stop_point.elem    = KZ_UCODE_ADDR_W'(elem);
          stop_point.op_idx  = KZ_OP_IDX_W'(op_idx);
          stop_point.uop     = uop;
          stop_point.down    = down;
          stop_point.step    = KZ_STEP_W'(step);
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

    function void plan_sessions(input logic [KZ_NUM_MEMS-1:0] mask, input int unsigned limit,
                                ref logic [KZ_NUM_MEMS-1:0] planned[$]);
      kz_ref_plan_sessions(cfg, mask, limit, planned);
    endfunction

    // -------------------------------------------------------------------------
    // Program execution
    // -------------------------------------------------------------------------
    function void run(kz_setup_t run_setup);
      longint unsigned start_cycles;

      clear_results();
      setup      = run_setup;
      last_setup = run_setup;
      plan_sessions(setup.mem_mask, session_cap(setup), sessions);

      case (setup.stop_mode)
        KZ_STOP_FIRST: stop_target = 1;
        KZ_STOP_NTH:   stop_target = (setup.stop_count == 0) ? 1 : int'(setup.stop_count);
        default:       stop_target = 0;
      endcase
      fails_seen = 0;
      tail_left  = 0;

      foreach (sessions[i]) begin
        if (stopped || aborted) break;
        session_index = i;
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

    protected function void run_session(logic [KZ_NUM_MEMS-1:0] session_mask);
      logic [31:0]       image[KZ_UCODE_DEPTH];
      kz_bg_e            backgrounds[$];
      int unsigned       bg_pos;
      int unsigned       pc;

      if (setup.alg == 0) image = ucode;
      else kz_ref_rom(int'(setup.alg), image);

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
            for (int unsigned step = 0; step < largest_depth; step++) begin
              for (int unsigned op = 0; op < count; op++) begin
                if (stopped && tail_left == 0) break;
                issue(pc, down, step, op, insn.ops[op], backgrounds[bg_pos]);
              end
            end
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
              pc = int'(image[pc][KZ_UCODE_ADDR_W-1:0]);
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
    // later access of a shifted stream would be reported again.
    function string observe(int unsigned mem, kz_mem_req_t req);
      kz_ref_access_t want;
      int unsigned    index;
      string          action;
      logic           same_data;
      if (!armed || !mask[mem] || broken[mem]) return "";
      index  = seen[mem];
      action = req.we ? "write" : "read";
      seen[mem]++;
      if (index >= expected[mem].size()) begin
        errors++;
        broken[mem] = 1'b1;
        return $sformatf(
            "op monitor: mem %0d access %0d is extra (%s 0x%0h spare_row=%b)",
            mem,
            index,
            action,
            req.addr,
            req.spare_row
        );
      end

      want      = expected[mem][index];
      same_data = !want.we || (req.wmask === want.wmask &&
                               (req.wdata & want.wmask) === (want.wdata & want.wmask));
      if (req.we === want.we && req.spare_row === want.spare_row && req.raw === want.raw &&
          req.addr === want.addr && same_data) begin
        return "";
      end
      errors++;
      broken[mem] = 1'b1;
      return $sformatf(
          {
            "op monitor: mem %0d access %0d seen %s addr=0x%0h spare_row=%b raw=%b ",
            "wdata=0x%0h wmask=0x%0h, expected we=%b addr=0x%0h spare_row=%b ",
            "raw=%b wdata=0x%0h wmask=0x%0h"
          },
          mem,
          index,
          action,
          req.addr,
          req.spare_row,
          req.raw,
          req.wdata,
          req.wmask,
          want.we,
          want.addr,
          want.spare_row,
          want.raw,
          want.wdata,
          want.wmask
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
  // the T read-data bits (output cells). Segments follow each other from
  // memory 0 at the WSO end.
  function automatic int unsigned kz_ref_wbr_segment(input kz_mem_cfg_t cfg);
    return 4 + int'(cfg.depth_log2) + 3 * kz_ref_test_width(cfg, 1'b1);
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

  // What the input cells of a memory take from a system request in WS_EXTEST
  function automatic kz_mem_req_t kz_ref_wbr_capture(input kz_mem_cfg_t cfg,
                                                     input kz_sys_req_t sys);
    kz_mem_req_t  req;
    kz_ref_word_t data_bits;
    data_bits  = kz_ref_low_bits(kz_ref_test_width(cfg, 1'b0));
    req        = '0;
    req.ce     = sys.ce;
    req.we     = sys.we;
    req.addr   = sys.addr & KZ_ADDR_W'((1 << cfg.depth_log2) - 1);
    req.wdata  = kz_ref_word_t'(sys.wdata) & data_bits;
    req.wmask  = kz_ref_word_t'(sys.wmask) & data_bits;
    return req;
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
