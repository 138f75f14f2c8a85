// =============================================================================
// kz_ref_tm_pkg.sv : reference model of transparent march runs
// =============================================================================

package kz_ref_tm_pkg;
  import kz_pkg::*;
  import kz_tb_pkg::*;
  import kz_ref_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned KZ_TM_SIG_W     = 72;   // widest MISR
  localparam int unsigned KZ_TM_SIG_MIN   = 32;   // narrowest MISR
  localparam int unsigned KZ_TM_BUBBLES   = 4;    // B, idle cycles after a first read
  localparam int unsigned KZ_TM_PASS_GAP  = 6;    // last op of one pass to first of the next
  localparam int unsigned KZ_TM_RUN_SLACK = 40;
  // verilog_format: on

  typedef logic [KZ_TM_SIG_W-1:0] kz_tm_sig_t;

  // One expected access at the pins of a memory. Reads carry no data. cycle
  // is the issue cycle counted from the first operation of the run.
  typedef struct packed {
    logic [KZ_PORT_W-1:0] port;
    logic                 write;
    logic [KZ_ADDR_W-1:0] addr;
    logic [KZ_DATA_W-1:0] data;
    logic [KZ_DATA_W-1:0] mask;
    logic [31:0]          cycle;
  } kz_tm_access_t;

  // One executed element of a transparent program
  typedef struct {
    int unsigned pc;
    bit          down;
    int unsigned count;
    kz_uop_t     ops[KZ_OPS_PER_ELEM];
    int unsigned reads;
    int unsigned first_read;
    bit          has_write;
    bit          restore;
  } kz_tm_elem_t;

  // ---------------------------------------------------------------------------
  // Signature register
  // ---------------------------------------------------------------------------
  function automatic int unsigned kz_tm_sig_width(input kz_mem_cfg_t cfg);
    return (int'(cfg.width) > KZ_TM_SIG_MIN) ? int'(cfg.width) : KZ_TM_SIG_MIN;
  endfunction

  // Coefficients of x^0 to x^(M-1), the x^M term implied
  function automatic kz_tm_sig_t kz_tm_poly(input int unsigned width);
    // verilog_format: off  Verible splits the hexadecimal groups
    case (width)
      32:      return KZ_TM_SIG_W'(72'h40_0007);
      33:      return KZ_TM_SIG_W'(72'h2001);
      34:      return KZ_TM_SIG_W'(72'h800_0007);
      35:      return KZ_TM_SIG_W'(72'h5);
      36:      return KZ_TM_SIG_W'(72'h801);
      37:      return KZ_TM_SIG_W'(72'h207);
      38:      return KZ_TM_SIG_W'(72'h200B);
      39:      return KZ_TM_SIG_W'(72'h11);
      40:      return KZ_TM_SIG_W'(72'h8_0000_0007);
      41:      return KZ_TM_SIG_W'(72'h9);
      42:      return KZ_TM_SIG_W'(72'h2000_0007);
      43:      return KZ_TM_SIG_W'(72'h1007);
      44:      return KZ_TM_SIG_W'(72'h40_0000_000B);
      45:      return KZ_TM_SIG_W'(72'h1B);
      46:      return KZ_TM_SIG_W'(72'h20B);
      47:      return KZ_TM_SIG_W'(72'h21);
      48:      return KZ_TM_SIG_W'(72'h1000_000B);
      49:      return KZ_TM_SIG_W'(72'h201);
      50:      return KZ_TM_SIG_W'(72'h1_0007);
      51:      return KZ_TM_SIG_W'(72'h1000_0007);
      52:      return KZ_TM_SIG_W'(72'h9);
      53:      return KZ_TM_SIG_W'(72'h47);
      54:      return KZ_TM_SIG_W'(72'h2_0007);
      55:      return KZ_TM_SIG_W'(72'h100_0001);
      56:      return KZ_TM_SIG_W'(72'h400_0000_0007);
      57:      return KZ_TM_SIG_W'(72'h81);
      58:      return KZ_TM_SIG_W'(72'h8_0001);
      59:      return KZ_TM_SIG_W'(72'h100_0007);
      60:      return KZ_TM_SIG_W'(72'h3);
      61:      return KZ_TM_SIG_W'(72'h27);
      62:      return KZ_TM_SIG_W'(72'h1000_000B);
      63:      return KZ_TM_SIG_W'(72'h3);
      64:      return KZ_TM_SIG_W'(72'h807);
      65:      return KZ_TM_SIG_W'(72'h4_0001);
      66:      return KZ_TM_SIG_W'(72'h2_0007);
      67:      return KZ_TM_SIG_W'(72'h27);
      68:      return KZ_TM_SIG_W'(72'h201);
      69:      return KZ_TM_SIG_W'(72'h4_0000_0007);
      70:      return KZ_TM_SIG_W'(72'h2B);
      71:      return KZ_TM_SIG_W'(72'h41);
      72:      return KZ_TM_SIG_W'(72'h80_0000_0000_0000_0013);
      default: return '0;
    endcase
    // verilog_format: on
  endfunction

  function automatic kz_tm_sig_t kz_tm_sig_step(input kz_tm_sig_t state, input int unsigned width,
                                                input kz_ref_word_t data);
    kz_tm_sig_t keep;
    kz_tm_sig_t next;
    keep = (width >= KZ_TM_SIG_W) ? '1 : ~({KZ_TM_SIG_W{1'b1}} << width);
    next = (state << 1) ^ kz_tm_sig_t'(data);
    if (state[width-1]) next ^= kz_tm_poly(width);
    return next & keep;
  endfunction

  // ---------------------------------------------------------------------------
  // Lane words
  // ---------------------------------------------------------------------------
  // D(p): data bit b takes the value of byte lane b / 8, even lanes from
  // p[0] and odd lanes from p[1]
  function automatic kz_ref_word_t kz_tm_lane_word(input kz_mem_cfg_t cfg, input logic [1:0] pol);
    kz_ref_word_t word;
    word = '0;
    for (int b = 0; b < int'(cfg.width); b++) word[b] = ((b / 8) % 2 == 0) ? pol[0] : pol[1];
    return word;
  endfunction

  function automatic logic [1:0] kz_tm_read_pol(input kz_uop_t uop);
    return {uop.arg[1], uop.arg[2]};
  endfunction

  function automatic logic [1:0] kz_tm_write_lanes(input kz_uop_t uop);
    case (kz_lanes_e'(uop.arg[1:0]))
      KZ_LANES_EVEN: return 2'b01;
      KZ_LANES_ODD:  return 2'b10;
      default:       return 2'b11;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Setup checks and programs
  // ---------------------------------------------------------------------------
  function automatic bit kz_tm_alg_ok(input int unsigned alg);
    return alg >= 1 && alg <= 4;
  endfunction

  // A setup that passes the transparent start checks
  function automatic bit kz_tm_setup_ok(input kz_setup_t setup);
    if (!kz_tm_alg_ok(int'(setup.alg))) return 1'b0;
    if (setup.bg_set > 4'b0001) return 1'b0;
    if (setup.raw || setup.spare_region || setup.record_en) return 1'b0;
    return setup.stop_mode == KZ_STOP_NONE;
  endfunction

  function automatic bit kz_tm_restore_mark(input int unsigned alg, input int unsigned pc);
    case (alg)
      1, 3:    return pc == 2 || pc == 4 || pc == 5;
      2, 4:    return pc == 2;
      default: return 1'b0;
    endcase
  endfunction

  // Elements of the ROM program from entry 1. With a single background
  // every loop falls through.
  function automatic void kz_tm_program(input int unsigned alg, ref kz_tm_elem_t elements[$]);
    logic        [31:0] image[KZ_UCODE_DEPTH];
    kz_insn_t           insn;
    kz_tm_elem_t        element;
    int unsigned        pc;
    elements.delete();
    kz_ref_rom(alg, image);
    pc = 1;
    while (pc < KZ_UCODE_DEPTH) begin
      insn = image[pc];
      if (insn.kind == KZ_INSN_END) break;
      if (insn.kind == KZ_INSN_ELEM) begin
        element.pc         = pc;
        element.down       = insn.dir == KZ_DIR_DOWN;
        element.count      = (insn.count == 0) ? 1 : int'(insn.count);
        element.reads      = 0;
        element.first_read = KZ_OPS_PER_ELEM;
        element.has_write  = 1'b0;
        element.restore    = kz_tm_restore_mark(alg, pc);
        if (element.count > KZ_OPS_PER_ELEM) element.count = KZ_OPS_PER_ELEM;
        for (int unsigned op = 0; op < KZ_OPS_PER_ELEM; op++) element.ops[op] = insn.ops[op];
        for (int unsigned op = 0; op < element.count; op++) begin
          if (element.ops[op].write) begin
            element.has_write = 1'b1;
          end else begin
            element.reads++;
            if (element.first_read == KZ_OPS_PER_ELEM) element.first_read = op;
          end
        end
        elements.push_back(element);
      end
      pc++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Issue cycles of one pass over depth n
  // ---------------------------------------------------------------------------
  function automatic longint unsigned kz_tm_predict_cycles(input kz_tm_elem_t elements[$],
                                                           input int unsigned depth);
    longint unsigned total = 0;
    foreach (elements[e]) total += longint'(elements[e].reads) * depth;
    return total;
  endfunction

  function automatic longint unsigned kz_tm_test_cycles(input kz_tm_elem_t elements[$],
                                                        input int unsigned depth);
    longint unsigned total = 0;
    foreach (elements[e]) begin
      total += longint'(elements[e].count + (elements[e].has_write ? KZ_TM_BUBBLES : 0)) * depth;
    end
    return total;
  endfunction

  // Logical word address at step k of a main-array run
  function automatic int unsigned kz_tm_address(input kz_mem_cfg_t cfg, input kz_order_e order,
                                                input bit down, input int unsigned step);
    int unsigned total_bits;
    int unsigned col_bits;
    int unsigned row_bits;
    int unsigned index;
    total_bits = int'(cfg.depth_log2);
    col_bits   = int'(cfg.mux_log2);
    row_bits   = total_bits - col_bits;
    index      = down ? (1 << total_bits) - 1 - step : step;
    if (order == KZ_ORDER_FAST_ROW) begin
      return ((index & ((1 << row_bits) - 1)) << col_bits) | (index >> row_bits);
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Cluster model
  // ---------------------------------------------------------------------------
  class kz_ref_tm_model;
    kz_cluster_cfg_t        cfg;
    kz_ref_memory           memories[KZ_NUM_MEMS];
    int unsigned            power_budget;
    bit                     keep_accesses;
    bit                     check_restore;

    // Results of the last run
    bit                     refused;
    logic [KZ_NUM_MEMS-1:0] fail_mask;
    bit                     go;
    kz_tm_sig_t             predicted[KZ_NUM_MEMS];
    kz_tm_sig_t             signature[KZ_NUM_MEMS];
    kz_tm_elem_t            elements[$];
    logic [KZ_NUM_MEMS-1:0] sessions[$];
    int unsigned            session_passes[$];
    int unsigned            session_depths[$];
    longint unsigned        predict_cycles[$];
    longint unsigned        test_cycles[$];
    longint unsigned        issue_cycles;
    longint unsigned        span_cycles;
    kz_tm_access_t          accesses[KZ_NUM_MEMS][$];
    int unsigned            unknown_reads;
    int unsigned            restore_misses[KZ_NUM_MEMS];

    // Kept across runs
    logic [KZ_NUM_MEMS-1:0] content_lost;
    longint unsigned        now;

    protected kz_setup_t    setup;
    protected kz_ref_word_t origin[];

    function new(kz_cluster_cfg_t cluster_cfg);
      cfg           = cluster_cfg;
      power_budget  = KZ_DEFAULT_BUDGET;
      keep_accesses = 1'b1;
      check_restore = 1'b0;
      content_lost  = '0;
      now           = 0;
      foreach (memories[i]) memories[i] = new(cfg[i]);
      clear_results();
    endfunction

    function void preload(int unsigned mem, int unsigned addr, kz_ref_word_t data);
      memories[mem].preload(1'b0, addr, data);
    endfunction

    function void add_fault(int unsigned mem, kz_fault_t fault);
      memories[mem].add_fault(kz_ref_convert_fault(fault));
    endfunction

    function void clear_faults();
      foreach (memories[i]) memories[i].clear_faults();
    endfunction

    function kz_ref_word_t content(int unsigned mem, int unsigned addr);
      return memories[mem].value[memories[mem].slot(1'b0, addr)];
    endfunction

    function int unsigned depth(int unsigned mem);
      return 1 << cfg[mem].depth_log2;
    endfunction

    // Issue cycles, the gaps between passes and sessions, and the slack
    // A ROM session has one pass, so it adds one gap
    function longint unsigned run_limit();
      int unsigned passes;
      if (sessions.size() == 0) return KZ_TM_RUN_SLACK;
      passes = 0;
      foreach (session_passes[s]) passes += (session_passes[s] == KZ_REF_ROM_PASS) ? 1 : 2;
      return issue_cycles + longint'(passes - 1) * KZ_TM_PASS_GAP + KZ_TM_RUN_SLACK;
    endfunction

    protected function void clear_results();
      refused       = 1'b0;
      fail_mask     = '0;
      go            = 1'b0;
      issue_cycles  = 0;
      span_cycles   = 0;
      unknown_reads = 0;
      elements.delete();
      sessions.delete();
      session_passes.delete();
      session_depths.delete();
      predict_cycles.delete();
      test_cycles.delete();
      foreach (accesses[i]) begin
        accesses[i].delete();
        predicted[i]      = '0;
        signature[i]      = '0;
        restore_misses[i] = 0;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Session planning
    // -------------------------------------------------------------------------
    function int unsigned session_cap(kz_setup_t run_setup);
      int unsigned field = int'(run_setup.budget);
      if (field == 0 || field > power_budget) return power_budget;
      return field;
    endfunction

    function void plan_sessions(input logic [KZ_NUM_MEMS-1:0] mask, input int unsigned cap,
                                ref logic [KZ_NUM_MEMS-1:0] planned[$]);
      kz_ref_plan_sessions(cfg, mask, cap, planned);
    endfunction

    // Every port pass is a session of its own with both passes of the run
    function void plan_port_sessions(input logic [KZ_NUM_MEMS-1:0] mask, input int unsigned cap,
                                     ref logic [KZ_NUM_MEMS-1:0] planned[$],
                                     ref int unsigned passes[$]);
      kz_ref_plan_port_sessions(cfg, mask, cap, 1'b0, planned, passes);
    endfunction

    // -------------------------------------------------------------------------
    // Run
    // -------------------------------------------------------------------------
    function void run(kz_setup_t run_setup);
      longint unsigned start;
      longint unsigned predict_start;
      longint unsigned test_start;
      int unsigned     largest;

      clear_results();
      setup = run_setup;
      if (!kz_tm_setup_ok(setup)) begin
        refused = 1'b1;
        return;
      end
      kz_tm_program(int'(setup.alg), elements);
      plan_port_sessions(setup.mem_mask, session_cap(setup), sessions, session_passes);

      start = 0;
      foreach (sessions[s]) begin
        // ROM sessions read 2n words with no prediction pass
        if (session_passes[s] == KZ_REF_ROM_PASS) begin
          largest = kz_ref_rom_depth(cfg, sessions[s], 1'b0);
          for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
            if (sessions[s][mem]) run_rom(mem, largest, start);
          end
          session_depths.push_back(largest);
          predict_cycles.push_back(0);
          test_cycles.push_back(2 * longint'(largest));
          issue_cycles += 2 * longint'(largest);
          span_cycles = start + 2 * longint'(largest);
          start       = span_cycles - 1 + KZ_TM_PASS_GAP;
          continue;
        end
        largest = 0;
        for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
          if (sessions[s][mem] && depth(mem) > largest) largest = depth(mem);
        end
        session_depths.push_back(largest);
        predict_cycles.push_back(kz_tm_predict_cycles(elements, largest));
        test_cycles.push_back(kz_tm_test_cycles(elements, largest));
        predict_start = start;
        test_start    = predict_start + predict_cycles[s] - 1 + KZ_TM_PASS_GAP;
        for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
          if (sessions[s][mem]) begin
            run_memory(mem, session_passes[s], largest, predict_start, test_start);
          end
        end
        issue_cycles += predict_cycles[s] + test_cycles[s];
        span_cycles = test_start + test_cycles[s];
        start       = span_cycles - 1 + KZ_TM_PASS_GAP;
      end

      content_lost |= fail_mask;
      go = fail_mask == '0;
      now += span_cycles;
    endfunction

    // The memories of a session are independent, so each one runs both of
    // its passes on its own, with the issue cycles of the shared schedule.
    // The port pass gives the write port and the read port.
    protected function void run_memory(int unsigned mem, int unsigned port_pass,
                                       int unsigned largest, longint unsigned predict_start,
                                       longint unsigned test_start);
      int unsigned     words;
      int unsigned     width;
      longint unsigned cycle;
      kz_tm_sig_t      state;
      kz_ref_word_t    base;
      kz_ref_word_t    data_bits;
      kz_ref_word_t    rdata;
      kz_ref_word_t    wdata;
      kz_ref_word_t    wmask;
      int unsigned     addr;
      kz_uop_t         uop;
      int unsigned     write_port;
      int unsigned     read_port;

      write_port = int'(kz_pass_write_port(cfg[mem], port_pass));
      read_port  = int'(kz_pass_read_port(cfg[mem], port_pass));
      words      = depth(mem);
      width     = kz_tm_sig_width(cfg[mem]);
      data_bits = kz_ref_low_bits(int'(cfg[mem].width));
      if (check_restore) begin
        origin = new[words];
        foreach (origin[i]) origin[i] = content(mem, i);
      end

      // Prediction pass
      state = '0;
      cycle = predict_start;
      foreach (elements[e]) begin
        for (int unsigned step = 0; step < largest; step++) begin
          for (int unsigned op = 0; op < elements[e].count; op++) begin
            uop = elements[e].ops[op];
            if (uop.write) continue;
            if (step < words) begin
              addr  = kz_tm_address(cfg[mem], setup.order, elements[e].down, step);
              rdata = read(mem, read_port, addr, cycle);
              state = kz_tm_sig_step(state, width,
                                     rdata ^ kz_tm_lane_word(cfg[mem], kz_tm_read_pol(uop)));
            end
            cycle++;
          end
        end
      end
      predicted[mem] = state;

      // Test pass
      state = '0;
      base  = '0;
      cycle = test_start;
      foreach (elements[e]) begin
        for (int unsigned step = 0; step < largest; step++) begin
          addr = kz_tm_address(cfg[mem], setup.order, elements[e].down, step);
          for (int unsigned op = 0; op < elements[e].count; op++) begin
            uop = elements[e].ops[op];
            if (step < words) begin
              if (uop.write) begin
                wdata = base ^ kz_tm_lane_word(cfg[mem], {2{uop.arg[2]}});
                wmask = kz_tm_lane_word(cfg[mem], kz_tm_write_lanes(uop));
                write(mem, write_port, addr, wdata & data_bits, wmask, cycle);
              end else begin
                rdata = read(mem, read_port, addr, cycle);
                state = kz_tm_sig_step(state, width, rdata);
                if (op == elements[e].first_read) begin
                  base = rdata ^ kz_tm_lane_word(cfg[mem], kz_tm_read_pol(uop));
                end
              end
            end
            cycle++;
            if (op == elements[e].first_read && elements[e].has_write) cycle += KZ_TM_BUBBLES;
          end
        end
        if (check_restore && elements[e].restore) begin
          for (int unsigned i = 0; i < words; i++) begin
            if (content(mem, i) != origin[i]) restore_misses[mem]++;
          end
        end
      end
      signature[mem] = state;
      if (signature[mem] != predicted[mem]) fail_mask[mem] = 1'b1;
    endfunction

    // A ROM reads word k at step k of the up element and word D-1-k at step k
    // of the down element, n steps after it. Its words are compared as a
    // signature by the ROM model, so the reads carry no data here.
    protected function void run_rom(int unsigned mem, int unsigned largest, longint unsigned start);
      kz_tm_access_t access;
      int unsigned   words;
      if (!keep_accesses) return;
      words = depth(mem);
      for (int unsigned half = 0; half < 2; half++) begin
        for (int unsigned step = 0; step < words; step++) begin
          access       = '0;
          access.addr  = KZ_ADDR_W'((half == 0) ? step : words - 1 - step);
          access.cycle = 32'(start + longint'(half) * longint'(largest) + longint'(step));
          accesses[mem].push_back(access);
        end
      end
    endfunction

    protected function kz_ref_word_t read(int unsigned mem, int unsigned port, int unsigned addr,
                                          longint unsigned cycle);
      kz_ref_word_t  rdata;
      kz_ref_word_t  known;
      kz_tm_access_t access;
      rdata = memories[mem].access(1'b0, 1'b0, 1'b0, addr, '0, '0, now + cycle, known, port);
      if ((known & kz_ref_low_bits(int'(cfg[mem].width))) != kz_ref_low_bits(int'(cfg[mem].width)))
        unknown_reads++;
      if (keep_accesses) begin
        access       = '0;
        access.port  = KZ_PORT_W'(port);
        access.addr  = KZ_ADDR_W'(addr);
        access.cycle = 32'(cycle);
        accesses[mem].push_back(access);
      end
      return rdata;
    endfunction

    protected function void write(int unsigned mem, int unsigned port, int unsigned addr,
                                  kz_ref_word_t wdata, kz_ref_word_t wmask, longint unsigned cycle);
      kz_ref_word_t  known;
      kz_tm_access_t access;
      void'(memories[mem].access(1'b1, 1'b0, 1'b0, addr, wdata, wmask, now + cycle, known, port));
      if (keep_accesses) begin
        access.port  = KZ_PORT_W'(port);
        access.write = 1'b1;
        access.addr  = KZ_ADDR_W'(addr);
        access.data  = KZ_DATA_W'(wdata);
        access.mask  = KZ_DATA_W'(wmask);
        access.cycle = 32'(cycle);
        accesses[mem].push_back(access);
      end
    endfunction
  endclass

endpackage
