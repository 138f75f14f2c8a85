// =============================================================================
// kz_ref_rom_pkg.sv : reference model of ROM sessions and signatures
// =============================================================================

package kz_ref_rom_pkg;
  import kz_pkg::*;
  import kz_ref_pkg::*;
  import kz_ref_tm_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned KZ_ROM_SESSION_GAP = 6;    // last op of a session to the first read
  localparam int unsigned KZ_ROM_RESULT_LAT  = 12;   // last read to the tested and fail bits
  localparam int unsigned KZ_ROM_RUN_SLACK   = 40;
  localparam int unsigned KZ_ROM_ABORT_END   = 40;   // abort arrival to the end of the run
  // verilog_format: on

  typedef logic [KZ_ROM_SIG_W-1:0] kz_rom_sig_t;
  typedef logic [KZ_DATA_W-1:0] kz_rom_word_t;

  // ---------------------------------------------------------------------------
  // Faults
  // ---------------------------------------------------------------------------
  // Field use by kind:
  //   data out   bit_idx of every read at value
  //   bit        bit_idx of the word at addr inverted
  //   alias      a read of addr returns the word at other
  //   wired OR   a read of addr returns the OR of the words at addr and other
  //   no word    a read of addr selects no word and returns 0
  //   slow       a read of addr returns what the read before it returned
  typedef enum int unsigned {
    KZ_ROM_FAULT_DATA_OUT,
    KZ_ROM_FAULT_BIT,
    KZ_ROM_FAULT_ALIAS,
    KZ_ROM_FAULT_WIRED_OR,
    KZ_ROM_FAULT_NO_WORD,
    KZ_ROM_FAULT_SLOW
  } kz_rom_fault_kind_e;

  typedef struct {
    kz_rom_fault_kind_e kind;
    int unsigned        addr;
    int unsigned        other;
    int unsigned        bit_idx;
    logic               value;
  } kz_rom_fault_t;

  // Faults per memory, applied by the ROM models
  kz_rom_fault_t kz_rom_faults[KZ_NUM_MEMS][$];

  function automatic kz_rom_fault_t kz_rom_fault_blank(input kz_rom_fault_kind_e kind);
    kz_rom_fault_t fault;
    fault.kind    = kind;
    fault.addr    = 0;
    fault.other   = 0;
    fault.bit_idx = 0;
    fault.value   = 1'b0;
    return fault;
  endfunction

  function automatic kz_rom_fault_t kz_rom_data_out(input int unsigned bit_idx, input logic value);
    kz_rom_fault_t fault = kz_rom_fault_blank(KZ_ROM_FAULT_DATA_OUT);
    fault.bit_idx = bit_idx;
    fault.value   = value;
    return fault;
  endfunction

  function automatic kz_rom_fault_t kz_rom_bit(input int unsigned addr, input int unsigned bit_idx);
    kz_rom_fault_t fault = kz_rom_fault_blank(KZ_ROM_FAULT_BIT);
    fault.addr    = addr;
    fault.bit_idx = bit_idx;
    return fault;
  endfunction

  function automatic kz_rom_fault_t kz_rom_alias(input int unsigned addr, input int unsigned other);
    kz_rom_fault_t fault = kz_rom_fault_blank(KZ_ROM_FAULT_ALIAS);
    fault.addr  = addr;
    fault.other = other;
    return fault;
  endfunction

  function automatic kz_rom_fault_t kz_rom_wired_or(input int unsigned addr,
                                                    input int unsigned other);
    kz_rom_fault_t fault = kz_rom_fault_blank(KZ_ROM_FAULT_WIRED_OR);
    fault.addr  = addr;
    fault.other = other;
    return fault;
  endfunction

  function automatic kz_rom_fault_t kz_rom_no_word(input int unsigned addr);
    kz_rom_fault_t fault = kz_rom_fault_blank(KZ_ROM_FAULT_NO_WORD);
    fault.addr = addr;
    return fault;
  endfunction

  function automatic kz_rom_fault_t kz_rom_slow(input int unsigned addr);
    kz_rom_fault_t fault = kz_rom_fault_blank(KZ_ROM_FAULT_SLOW);
    fault.addr = addr;
    return fault;
  endfunction

  function automatic void kz_rom_add_fault(input int unsigned mem, input kz_rom_fault_t fault);
    kz_rom_faults[mem].push_back(fault);
  endfunction

  function automatic void kz_rom_clear_faults(input int unsigned mem);
    kz_rom_faults[mem].delete();
  endfunction

  function automatic string kz_rom_fault_str(input kz_rom_fault_t fault);
    case (fault.kind)
      KZ_ROM_FAULT_DATA_OUT: return $sformatf("data-out bit %0d at %b", fault.bit_idx, fault.value);
      KZ_ROM_FAULT_BIT: return $sformatf("bit %0d of word 0x%0h", fault.bit_idx, fault.addr);
      KZ_ROM_FAULT_ALIAS: return $sformatf("word 0x%0h reads 0x%0h", fault.addr, fault.other);
      KZ_ROM_FAULT_WIRED_OR:
      return $sformatf("word 0x%0h ORed with 0x%0h", fault.addr, fault.other);
      KZ_ROM_FAULT_NO_WORD: return $sformatf("word 0x%0h selects none", fault.addr);
      default: return $sformatf("slow access at 0x%0h", fault.addr);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Images
  // ---------------------------------------------------------------------------
  // One word per line in hexadecimal, address 0 first, exactly D lines
  function automatic string kz_rom_image_path(input int unsigned mem);
    return $sformatf("dv/tests/cases/rom_pnr_%0d.hex", mem);
  endfunction

  function automatic bit kz_rom_load(input string path, input kz_mem_cfg_t cfg,
                                     output kz_rom_word_t words[$], output string message);
    int          file;
    int          count;
    string       line;
    kz_rom_word_t value;
    int unsigned depth;
    words.delete();
    message = "";
    depth   = 1 << cfg.depth_log2;
    file    = $fopen(path, "r");
    if (file == 0) begin
      message = $sformatf("ROM image %s cannot be opened", path);
      return 1'b0;
    end
    while (!$feof(
        file
    )) begin
      line = "";
      if ($fgets(line, file) == 0) break;
      if (line.len() == 0 || line == "\n") continue;
      value = '0;
      count = $sscanf(line, "%h", value);
      if (count != 1) begin
        message = $sformatf("%s: line %0d is not a hexadecimal word", path, words.size() + 1);
        break;
      end
      if ((value >> cfg.width) != '0) begin
        message = $sformatf("%s: word %0d is wider than %0d bits", path, words.size(), cfg.width);
        break;
      end
      words.push_back(value);
    end
    $fclose(file);
    if (message == "" && words.size() != depth) begin
      message = $sformatf("%s holds %0d words, the ROM has %0d", path, words.size(), depth);
    end
    return message == "";
  endfunction

  // ---------------------------------------------------------------------------
  // Signatures
  // ---------------------------------------------------------------------------
  function automatic int unsigned kz_rom_misr_width(input kz_mem_cfg_t cfg);
    return kz_tm_sig_width(cfg);
  endfunction

  function automatic kz_rom_sig_t kz_rom_misr_step(
      input kz_rom_sig_t state, input int unsigned width, input kz_rom_word_t data);
    return kz_tm_sig_step(state, width, kz_ref_word_t'(data));
  endfunction

  // Words 0 to D-1 and then D-1 to 0 into a MISR that starts at 0
  function automatic kz_rom_sig_t kz_rom_plain_signature(input kz_rom_word_t words[$],
                                                         input int unsigned width);
    kz_rom_sig_t state;
    state = '0;
    foreach (words[a]) state = kz_rom_misr_step(state, width, words[a]);
    for (int a = words.size() - 1; a >= 0; a--) state = kz_rom_misr_step(state, width, words[a]);
    return state;
  endfunction

  // ---------------------------------------------------------------------------
  // ROM session model
  // ---------------------------------------------------------------------------
  // Calls for tests:
  //   new(cfg, rom_sig), load_errors, fault_free(mem), add_fault(mem, fault),
  //   clear_faults(), run(ram_model, setup), run_transparent(tm_model, setup),
  //   end_in_session(s), ended_after(mem, reads), reset(), read(mem, addr)
  // Results: tested, fail, signature (the readout, kept across runs as the
  // block keeps it), compared, fail_mask, go and rom_failed of the last run, and the
  // ROM sessions of the last run in rom_sessions, rom_session_index and
  // rom_session_depths.
  class kz_ref_rom_model;
    kz_cluster_cfg_t        cfg;
    kz_rom_sig_table_t      expected;
    logic [KZ_NUM_MEMS-1:0] roms;
    kz_rom_word_t           images[KZ_NUM_MEMS][$];
    string                  load_errors[$];
    kz_rom_fault_t          faults[KZ_NUM_MEMS][$];

    // Kept across runs
    logic [KZ_NUM_MEMS-1:0] tested;
    logic [KZ_NUM_MEMS-1:0] fail;
    kz_rom_sig_t            signature[KZ_NUM_MEMS];
    kz_rom_word_t           last_word[KZ_NUM_MEMS];

    // Last run
    logic [KZ_NUM_MEMS-1:0] ram_fail_mask;
    bit                     aborted;
    bit                     stopped;
    logic [KZ_NUM_MEMS-1:0] run_roms;
    logic [KZ_NUM_MEMS-1:0] compared;
    logic [KZ_NUM_MEMS-1:0] fail_mask;
    bit                     go;
    bit                     rom_failed;
    bit                     last_is_rom;
    logic [KZ_NUM_MEMS-1:0] rom_sessions[$];
    int unsigned            rom_session_index[$];
    int unsigned            rom_session_depths[$];

    function new(kz_cluster_cfg_t cluster_cfg, kz_rom_sig_table_t rom_sig);
      string message;
      cfg      = cluster_cfg;
      expected = rom_sig;
      roms     = kz_rom_mask(cfg);
      for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
        if (!roms[mem]) continue;
        if (!kz_rom_load(kz_rom_image_path(mem), cfg[mem], images[mem], message)) begin
          load_errors.push_back(message);
        end
      end
      reset();
      clear_results();
    endfunction

    function void reset();
      tested = '0;
      fail   = '0;
      foreach (signature[i]) begin
        signature[i] = '0;
        last_word[i] = '0;
      end
    endfunction

    protected function void clear_results();
      ram_fail_mask = '0;
      aborted       = 1'b0;
      stopped       = 1'b0;
      run_roms    = '0;
      compared    = '0;
      fail_mask   = '0;
      go          = 1'b0;
      rom_failed  = 1'b0;
      last_is_rom = 1'b0;
      rom_sessions.delete();
      rom_session_index.delete();
      rom_session_depths.delete();
    endfunction

    function void add_fault(int unsigned mem, kz_rom_fault_t fault);
      faults[mem].push_back(fault);
    endfunction

    function void clear_faults();
      foreach (faults[i]) faults[i].delete();
    endfunction

    function int unsigned depth(int unsigned mem);
      return 1 << cfg[mem].depth_log2;
    endfunction

    function kz_rom_sig_t fault_free(int unsigned mem);
      return kz_rom_plain_signature(images[mem], kz_rom_misr_width(cfg[mem]));
    endfunction

    // Expected signature of the instance in the MISR width of the ROM
    function kz_rom_sig_t expected_signature(int unsigned mem);
      int unsigned width = kz_rom_misr_width(cfg[mem]);
      return expected[mem] & ~({KZ_ROM_SIG_W{1'b1}} << width);
    endfunction

    // -------------------------------------------------------------------------
    // One read with the faults of the ROM
    // -------------------------------------------------------------------------
    protected function kz_rom_word_t content(int unsigned mem, int unsigned addr);
      kz_rom_word_t value;
      value = images[mem][addr%depth(mem)];
      foreach (faults[mem][f]) begin
        if (faults[mem][f].kind == KZ_ROM_FAULT_BIT && faults[mem][f].addr == addr) begin
          value[faults[mem][f].bit_idx] = ~value[faults[mem][f].bit_idx];
        end
      end
      return value;
    endfunction

    function kz_rom_word_t read(int unsigned mem, int unsigned addr);
      kz_rom_word_t value;
      bit           slow;
      bit           decoded;
      slow = 1'b0;
      foreach (faults[mem][f]) begin
        if (faults[mem][f].kind == KZ_ROM_FAULT_SLOW && faults[mem][f].addr == addr) slow = 1'b1;
      end
      if (slow) begin
        value = last_word[mem];
      end else begin
        value   = content(mem, addr);
        decoded = 1'b0;
        foreach (faults[mem][f]) begin
          if (decoded || faults[mem][f].addr != addr) continue;
          case (faults[mem][f].kind)
            KZ_ROM_FAULT_ALIAS: begin
              value   = content(mem, faults[mem][f].other);
              decoded = 1'b1;
            end
            KZ_ROM_FAULT_WIRED_OR: begin
              value   = value | content(mem, faults[mem][f].other);
              decoded = 1'b1;
            end
            KZ_ROM_FAULT_NO_WORD: begin
              value   = '0;
              decoded = 1'b1;
            end
            default: ;
          endcase
        end
      end
      foreach (faults[mem][f]) begin
        if (faults[mem][f].kind == KZ_ROM_FAULT_DATA_OUT) begin
          value[faults[mem][f].bit_idx] = faults[mem][f].value;
        end
      end
      value &= ~({KZ_DATA_W{1'b1}} << cfg[mem].width);
      last_word[mem] = value;
      return value;
    endfunction

    // The first count reads of a ROM session, up and then down
    function kz_rom_sig_t prefix_signature(int unsigned mem, int unsigned count);
      kz_rom_sig_t state;
      int unsigned width;
      int unsigned addr;
      width = kz_rom_misr_width(cfg[mem]);
      state = '0;
      for (int unsigned i = 0; i < count && i < 2 * depth(mem); i++) begin
        addr  = (i < depth(mem)) ? i : 2 * depth(mem) - 1 - i;
        state = kz_rom_misr_step(state, width, read(mem, addr));
      end
      return state;
    endfunction

    function kz_rom_sig_t session_signature(int unsigned mem);
      return prefix_signature(mem, 2 * depth(mem));
    endfunction

    // A session that ended early leaves the MISR of its reads in the readout
    function void ended_after(int unsigned mem, int unsigned count);
      signature[mem] = prefix_signature(mem, count);
    endfunction

    // -------------------------------------------------------------------------
    // Run
    // -------------------------------------------------------------------------
    // The RAM model runs the RAM sessions and plans the ROM sessions. Only a
    // run that is neither stopped nor aborted and not a spare-region run
    // reaches the end of its ROM sessions and compares.
    function void run(kz_ref_model ram, kz_setup_t setup);
      clear_results();
      ram.run(setup);
      plan(setup, ram.sessions, ram.session_passes);
      ram_fail_mask = ram.fail_mask;
      aborted       = ram.aborted;
      stopped       = ram.stopped;
      if (!stopped && !aborted && !setup.spare_region) compare();
      finish();
    endfunction

    // The same after a transparent run, whose ROM sessions follow the test
    // pass of the last RAM session
    function void run_transparent(kz_ref_tm_model tm, kz_setup_t setup);
      clear_results();
      tm.run(setup);
      if (tm.refused) return;
      plan(setup, tm.sessions, tm.session_passes);
      ram_fail_mask = tm.fail_mask;
      compare();
      finish();
    endfunction

    protected function void plan(kz_setup_t setup, logic [KZ_NUM_MEMS-1:0] sessions[$],
                                 int unsigned passes[$]);
      run_roms = setup.mem_mask & roms;
      tested &= ~run_roms;
      fail = '0;
      for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
        if (run_roms[mem]) signature[mem] = '0;
      end
      foreach (sessions[s]) begin
        if (passes[s] != KZ_REF_ROM_PASS) continue;
        rom_sessions.push_back(sessions[s]);
        rom_session_index.push_back(s);
        rom_session_depths.push_back(kz_ref_rom_depth(cfg, sessions[s], setup.spare_region));
      end
      last_is_rom = passes.size() != 0 && passes[passes.size()-1] == KZ_REF_ROM_PASS;
    endfunction

    protected function void compare();
      for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
        if (!run_roms[mem]) continue;
        signature[mem] = session_signature(mem);
        compared[mem]  = 1'b1;
        tested[mem]    = 1'b1;
        fail[mem]      = signature[mem] != expected_signature(mem);
      end
    endfunction

    // An abort, a WS_EXTEST or WS_INTEST_RING update or rst_ni in session s,
    // or a stop seen there. The ROMs of that session and of every later one
    // make no compare. Verdicts of earlier sessions stay.
    function void end_in_session(int unsigned session);
      foreach (rom_sessions[i]) begin
        if (rom_session_index[i] < session) continue;
        compared &= ~rom_sessions[i];
        tested &= ~rom_sessions[i];
        fail &= ~rom_sessions[i];
        for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
          if (rom_sessions[i][mem]) signature[mem] = '0;
        end
      end
      aborted = 1'b1;
      finish();
    endfunction

    protected function void finish();
      fail_mask  = ram_fail_mask | fail;
      rom_failed = fail != '0;
      go         = !aborted && !stopped && fail_mask == '0;
    endfunction

    // Cycles of the ROM sessions of the last run, gaps before them included
    function longint unsigned rom_cycles();
      longint unsigned cycles = 0;
      foreach (rom_session_depths[i]) cycles += 2 * rom_session_depths[i] + KZ_ROM_SESSION_GAP;
      return cycles;
    endfunction
  endclass

endpackage
