// =============================================================================
// kz_ref_bira_pkg.sv : reference model of redundancy analysis
// =============================================================================

package kz_ref_bira_pkg;
  import kz_pkg::*;
  import kz_tb_pkg::*;
  import kz_ref_pkg::*;

  // ---------------------------------------------------------------------------
  // Analyzer geometry and reads
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned rows;
    int unsigned width;
    int unsigned mux_log2;
    int unsigned spare_rows;
    int unsigned spare_cols;
  } kz_bira_geom_t;

  // One read as the collar presents it at the compare stage. row is the
  // spare index in a spare-region run.
  typedef struct {
    int unsigned  row;
    kz_ref_word_t syndrome;
  } kz_bira_read_t;

  typedef struct {
    int unsigned row;
    int unsigned bit_index;
  } kz_bira_cell_t;

  function automatic kz_bira_geom_t kz_bira_geom(input kz_mem_cfg_t cfg);
    kz_bira_geom_t geom;
    geom.rows       = 1 << (int'(cfg.depth_log2) - int'(cfg.mux_log2));
    geom.width      = int'(cfg.width);
    geom.mux_log2   = int'(cfg.mux_log2);
    geom.spare_rows = int'(cfg.spare_rows);
    geom.spare_cols = int'(cfg.spare_cols);
    return geom;
  endfunction

  // Row of a pin address as the analyzer sees it, which in a spare-region
  // run is the spare index
  function automatic int unsigned kz_bira_row(input kz_mem_cfg_t cfg, input int unsigned addr);
    return addr >> cfg.mux_log2;
  endfunction

  function automatic string kz_bira_repair_str(input kz_repair_t repair);
    string text = "rows {";
    for (int j = 0; j < KZ_SPARE_MAX; j++) begin
      if (repair.row_en[j]) text = {text, $sformatf(" %0d:%0d", j, repair.row_addr[j])};
    end
    text = {text, " } cols {"};
    for (int j = 0; j < KZ_SPARE_MAX; j++) begin
      if (repair.col_en[j]) text = {text, $sformatf(" %0d:%0d", j, repair.col_bit[j])};
    end
    return {text, " }"};
  endfunction

  function automatic string kz_bira_sol_str(input kz_bira_sol_t sol);
    return $sformatf(
        "valid=%0b repairable=%0b tested=%0b %s",
        sol.valid,
        sol.repairable,
        sol.spares_tested,
        kz_bira_repair_str(
            sol.repair
        )
    );
  endfunction

  // ---------------------------------------------------------------------------
  // March over stuck cells
  // ---------------------------------------------------------------------------
  // Stuck-at faults only, solid background. Passing reads are left out, so
  // the stream holds the failing reads of the run in issue order.
  function automatic void kz_bira_march(input kz_bira_geom_t geom, input kz_fault_t faults[$],
                                        input int unsigned alg, input kz_order_e order,
                                        input bit spare_region, ref kz_bira_read_t reads[$]);
    logic [31:0]  image[KZ_UCODE_DEPTH];
    kz_ref_word_t stuck_mask[int unsigned];
    kz_ref_word_t stuck_value[int unsigned];
    int unsigned  words[$];
    int unsigned  mux;
    int unsigned  row_bits;
    int unsigned  test_bits;

    reads.delete();
    mux       = 1 << geom.mux_log2;
    row_bits  = $clog2(geom.rows);
    test_bits = geom.width + geom.spare_cols;
    if (spare_region) row_bits = (geom.spare_rows <= 1) ? 0 : $clog2(geom.spare_rows);

    // Faulty words of the region
    foreach (faults[i]) begin
      int unsigned addr;
      int unsigned position;
      if (faults[i].kind != KZ_FAULT_STUCK_AT || faults[i].site.spare != spare_region) continue;
      position = int'(faults[i].site.bit_idx);
      addr     = int'(faults[i].site.addr);
      if (position >= test_bits) continue;
      if (spare_region && (addr >> geom.mux_log2) >= geom.spare_rows) continue;
      if (!stuck_mask.exists(addr)) begin
        stuck_mask[addr]  = '0;
        stuck_value[addr] = '0;
      end
      stuck_mask[addr][position]  = 1'b1;
      stuck_value[addr][position] = faults[i].value;
    end

    // Visit order of the faulty words
    foreach (stuck_mask[addr]) words.push_back(addr);
    if (order == KZ_ORDER_FAST_ROW) begin
      words.sort(a) with (((a & (mux - 1)) << row_bits) | (a >> geom.mux_log2));
    end else begin
      words.sort();
    end

    kz_ref_rom(alg, image);
    for (int pc = 0; pc < KZ_UCODE_DEPTH; pc++) begin
      kz_insn_t    insn;
      int unsigned count;
      int unsigned total;
      insn = image[pc];
      if (insn.kind == KZ_INSN_END) break;
      if (insn.kind != KZ_INSN_ELEM) continue;
      count = (int'(insn.count) > KZ_OPS_PER_ELEM) ? KZ_OPS_PER_ELEM : int'(insn.count);
      total = words.size();
      for (int unsigned n = 0; n < total; n++) begin
        int unsigned addr;
        addr = (insn.dir == KZ_DIR_DOWN) ? words[total-1-n] : words[n];
        for (int unsigned op = 0; op < count; op++) begin
          kz_uop_t       uop;
          kz_ref_word_t  expected;
          kz_bira_read_t read;
          uop = insn.ops[op];
          if (uop.write) continue;
          expected      = uop.arg[2] ? '1 : '0;
          read.row      = addr >> geom.mux_log2;
          read.syndrome = stuck_mask[addr] & (stuck_value[addr] ^ expected);
          if (read.syndrome != '0) reads.push_back(read);
        end
      end
    end
  endfunction

  // Failing reads of one memory in a cluster run, found by replaying the
  // accesses of the cluster model on a fresh copy of the faulty memory.
  // Contents before the first write do not matter, because every built-in
  // algorithm writes each word before it reads it. The accesses of one op
  // are replayed as one memory cycle, and the analyzer takes primary reads
  // only.
  function automatic void kz_bira_replay(input kz_mem_cfg_t cfg, input kz_fault_t faults[$],
                                         input kz_ref_access_t accesses[$],
                                         ref kz_bira_read_t reads[$]);
    kz_ref_memory memory;
    int unsigned  first;
    reads.delete();
    memory = new(cfg);
    foreach (faults[i]) memory.add_fault(kz_ref_convert_fault(faults[i]));
    first = 0;
    while (first < accesses.size()) begin
      kz_ref_port_op_t ops[$];
      int unsigned     last;
      last = first;
      while (last + 1 < accesses.size() && accesses[last+1].op == accesses[first].op) last++;
      for (int unsigned i = first; i <= last; i++) begin
        kz_ref_port_op_t op;
        op.port  = accesses[i].port;
        op.we    = accesses[i].we;
        op.spare = accesses[i].spare_row;
        op.raw   = accesses[i].raw;
        op.addr  = int'(accesses[i].addr);
        op.wdata = accesses[i].wdata;
        op.wmask = accesses[i].wmask;
        ops.push_back(op);
      end
      if (ops.size() == 1) begin
        kz_ref_word_t known;
        ops[0].rdata = memory.access(
            ops[0].we,
            ops[0].spare,
            ops[0].raw,
            ops[0].addr,
            ops[0].wdata,
            ops[0].wmask,
            longint'(first),
            known,
            ops[0].port
        );
      end else begin
        memory.cycle(ops, longint'(first));
      end
      for (int unsigned i = first; i <= last; i++) begin
        kz_bira_read_t read;
        if (accesses[i].we || !accesses[i].raw || accesses[i].companion) continue;
        read.row      = kz_bira_row(cfg, int'(accesses[i].addr));
        read.syndrome = (ops[i-first].rdata ^ accesses[i].wdata) & accesses[i].wmask;
        if (read.syndrome != '0) reads.push_back(read);
      end
      first = last + 1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Fault map seen by a spare-region run and a main-array run
  // ---------------------------------------------------------------------------
  class kz_bira_map;
    kz_bira_geom_t geom;
    kz_bira_cell_t cells[$];                         // main-array data cells
    int unsigned   spare_col_rows[KZ_SPARE_MAX][$];  // main rows failing on spare column j
    bit            spare_col_marked[KZ_SPARE_MAX];   // failing outside a must-repair read
    kz_ref_word_t  spare_row_bits[KZ_SPARE_MAX];     // failing bits of spare row i

    function new(kz_bira_geom_t map_geom);
      geom = map_geom;
      foreach (spare_row_bits[i]) begin
        spare_row_bits[i]   = '0;
        spare_col_marked[i] = 1'b0;
      end
    endfunction

    function void add_spare_reads(kz_bira_read_t reads[$]);
      foreach (reads[i]) begin
        if (reads[i].row < KZ_SPARE_MAX) spare_row_bits[reads[i].row] |= reads[i].syndrome;
      end
    endfunction

    function void add_main_reads(kz_bira_read_t reads[$]);
      kz_ref_word_t seen[int unsigned];
      kz_ref_word_t data_bits;
      data_bits = kz_ref_low_bits(geom.width);
      foreach (reads[i]) begin
        kz_ref_word_t fresh;
        int unsigned  row = reads[i].row;
        if ($countones(reads[i].syndrome & data_bits) <= geom.spare_cols) begin
          for (int unsigned j = 0; j < geom.spare_cols; j++) begin
            if (reads[i].syndrome[geom.width+j]) spare_col_marked[j] = 1'b1;
          end
        end
        if (!seen.exists(row)) seen[row] = '0;
        fresh = reads[i].syndrome & ~seen[row];
        seen[row] |= fresh;
        for (int unsigned b = 0; b < geom.width + geom.spare_cols; b++) begin
          if (!fresh[b]) continue;
          if (b < geom.width) begin
            kz_bira_cell_t fail_cell;
            fail_cell.row       = row;
            fail_cell.bit_index = b;
            cells.push_back(fail_cell);
          end else begin
            spare_col_rows[b-geom.width].push_back(row);
          end
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Spare usability as the specification states it
    // -------------------------------------------------------------------------
    // A spare row with more failing data bits than spare columns is never
    // used. One with fewer is used only under column repairs of those bits.
    function bit spare_row_broken(int unsigned i);
      return $countones(spare_row_bits[i] & kz_ref_low_bits(geom.width)) > geom.spare_cols;
    endfunction

    function bit spare_col_usable(int unsigned j);
      if (spare_col_marked[j]) return 1'b0;
      for (int unsigned i = 0; i < geom.spare_rows; i++) begin
        if (!spare_row_broken(i) && spare_row_bits[i][geom.width+j]) return 1'b0;
      end
      return 1'b1;
    endfunction

    function string str();
      string text;
      text = $sformatf("%0d cells", cells.size());
      if (cells.size() <= 12) begin
        text = {text, " {"};
        foreach (cells[i]) text = {text, $sformatf(" r%0d.b%0d", cells[i].row, cells[i].bit_index)};
        text = {text, " }"};
      end
      for (int j = 0; j < KZ_SPARE_MAX; j++) begin
        if (spare_col_rows[j].size() != 0) begin
          text = {text, $sformatf(" spare col %0d fails on %0d rows", j, spare_col_rows[j].size())};
        end
        if (spare_row_bits[j] != '0) begin
          text = {text, $sformatf(" spare row %0d bits 0x%0h", j, spare_row_bits[j])};
        end
      end
      return text;
    endfunction

    // -------------------------------------------------------------------------
    // Repair check
    // -------------------------------------------------------------------------
    // Returns an empty string when the repair leaves no failing cell in any
    // accessed location, or the first reason it does not.
    function string check_repair(kz_repair_t repair);
      bit           row_used[int unsigned];
      bit           bit_used[int unsigned];
      kz_ref_word_t spare_bits_used;

      spare_bits_used = '0;
      for (int unsigned j = 0; j < KZ_SPARE_MAX; j++) begin
        int unsigned row      = int'(repair.row_addr[j]);
        int unsigned position = int'(repair.col_bit[j]);
        if (repair.row_en[j]) begin
          if (j >= geom.spare_rows) return $sformatf("row repair on missing spare row %0d", j);
          if (row >= geom.rows) begin
            return $sformatf("row repair %0d to row %0d beyond %0d rows", j, row, geom.rows);
          end
          if (row_used.exists(row)) return $sformatf("row %0d repaired twice", row);
          row_used[row] = 1'b1;
        end
        if (repair.col_en[j]) begin
          if (j >= geom.spare_cols) begin
            return $sformatf("column repair on missing spare column %0d", j);
          end
          if (position >= geom.width) begin
            return
                $sformatf("column repair %0d to bit %0d beyond %0d bits", j, position, geom.width);
          end
          if (bit_used.exists(position)) return $sformatf("bit %0d repaired twice", position);
          bit_used[position]            = 1'b1;
          spare_bits_used[geom.width+j] = 1'b1;
        end
      end

      // Main-array cells
      foreach (cells[i]) begin
        if (!row_used.exists(cells[i].row) && !bit_used.exists(cells[i].bit_index)) begin
          return $sformatf("cell r%0d.b%0d left unrepaired", cells[i].row, cells[i].bit_index);
        end
      end

      // Spare columns in use, on the rows that stay in the main array
      for (int unsigned j = 0; j < KZ_SPARE_MAX; j++) begin
        if (!repair.col_en[j]) continue;
        foreach (spare_col_rows[j][i]) begin
          if (!row_used.exists(spare_col_rows[j][i])) begin
            return $sformatf("spare column %0d fails on row %0d", j, spare_col_rows[j][i]);
          end
        end
      end

      // Spare rows in use, with their column repairs
      for (int unsigned j = 0; j < KZ_SPARE_MAX; j++) begin
        if (!repair.row_en[j]) continue;
        for (int unsigned b = 0; b < geom.width; b++) begin
          if (spare_row_bits[j][b] && !bit_used.exists(b)) begin
            return $sformatf("spare row %0d fails on bit %0d", j, b);
          end
        end
        if ((spare_row_bits[j] & spare_bits_used) != '0) begin
          return $sformatf("spare row %0d fails on a spare column in use", j);
        end
      end
      return "";
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Exhaustive allocator
  // ---------------------------------------------------------------------------
  // A search over every row or column choice for the first uncovered cell.
  // At a cover it looks for spare indices that hold it, adding lines with
  // the spares left over where a faulty spare needs them.
  class kz_bira_exhaustive;
    kz_bira_map  map;
    bit          specified;
    int unsigned row_pick[$];
    int unsigned bit_pick[$];
    int unsigned row_best[$];
    int unsigned bit_best[$];
    int unsigned spare_row_best[$];
    int unsigned spare_col_best[$];
    longint      visits;

    // With specified set the spares are judged by the usability rules of
    // the specification, otherwise by the cells they would actually bring in.
    function new(kz_bira_map fault_map, bit usable_as_specified);
      map       = fault_map;
      specified = usable_as_specified;
    endfunction

    protected function bit row_in(int unsigned row);
      foreach (row_pick[i]) if (row_pick[i] == row) return 1'b1;
      return 1'b0;
    endfunction

    protected function bit bit_in(int unsigned position);
      foreach (bit_pick[i]) if (bit_pick[i] == position) return 1'b1;
      return 1'b0;
    endfunction

    // Spare indices for the picked lines, or 0 when none fit
    protected function bit assign_spares();
      int unsigned need_rows = row_pick.size();
      int unsigned need_cols = bit_pick.size();
      for (int unsigned col_set = 0; col_set < (1 << map.geom.spare_cols); col_set++) begin
        int unsigned  rows_ok[$];
        int unsigned  cols_ok[$];
        kz_ref_word_t col_bits;
        bit           usable;
        if ($countones(col_set) != need_cols) continue;
        usable   = 1'b1;
        col_bits = '0;
        for (int unsigned j = 0; j < map.geom.spare_cols; j++) begin
          if (!col_set[j]) continue;
          col_bits[map.geom.width+j] = 1'b1;
          if (specified) begin
            if (!map.spare_col_usable(j)) usable = 1'b0;
          end else begin
            foreach (map.spare_col_rows[j][i]) begin
              if (!row_in(map.spare_col_rows[j][i])) usable = 1'b0;
            end
          end
          cols_ok.push_back(j);
        end
        if (!usable) continue;
        for (int unsigned j = 0; j < map.geom.spare_rows; j++) begin
          bit fits = specified ? !map.spare_row_broken(
              j
          ) : (map.spare_row_bits[j] & col_bits) == '0;
          for (int unsigned b = 0; b < map.geom.width; b++) begin
            if (map.spare_row_bits[j][b] && !bit_in(b)) fits = 1'b0;
          end
          if (fits) rows_ok.push_back(j);
        end
        if (rows_ok.size() < need_rows) continue;
        row_best       = row_pick;
        bit_best       = bit_pick;
        spare_row_best.delete();
        for (int unsigned i = 0; i < need_rows; i++) spare_row_best.push_back(rows_ok[i]);
        spare_col_best = cols_ok;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Extra lines only help a faulty spare: a row under a failing
    // spare-column cell, or a column under a failing spare-row bit.
    protected function bit extend(int unsigned from_row, int unsigned from_bit);
      if (assign_spares()) return 1'b1;
      if (!specified && row_pick.size() < map.geom.spare_rows) begin
        for (int unsigned j = 0; j < map.geom.spare_cols; j++) begin
          if (map.spare_col_rows[j].size() > map.geom.spare_rows) continue;
          foreach (map.spare_col_rows[j][i]) begin
            int unsigned row = map.spare_col_rows[j][i];
            if (row < from_row || row_in(row)) continue;
            row_pick.push_back(row);
            if (extend(row + 1, from_bit)) return 1'b1;
            void'(row_pick.pop_back());
          end
        end
      end
      if (bit_pick.size() < map.geom.spare_cols) begin
        for (int unsigned b = from_bit; b < map.geom.width; b++) begin
          bit wanted = 1'b0;
          for (int unsigned j = 0; j < map.geom.spare_rows; j++) wanted |= map.spare_row_bits[j][b];
          if (!wanted || bit_in(b)) continue;
          bit_pick.push_back(b);
          if (extend(from_row, b + 1)) return 1'b1;
          void'(bit_pick.pop_back());
        end
      end
      return 1'b0;
    endfunction

    protected function bit search(int unsigned start);
      int unsigned next = map.cells.size();
      visits++;
      for (int unsigned i = start; i < map.cells.size(); i++) begin
        if (!row_in(map.cells[i].row) && !bit_in(map.cells[i].bit_index)) begin
          next = i;
          break;
        end
      end
      if (next == map.cells.size()) return extend(0, 0);

      if (row_pick.size() < map.geom.spare_rows) begin
        row_pick.push_back(map.cells[next].row);
        if (search(next + 1)) return 1'b1;
        void'(row_pick.pop_back());
      end
      if (bit_pick.size() < map.geom.spare_cols) begin
        bit_pick.push_back(map.cells[next].bit_index);
        if (search(next + 1)) return 1'b1;
        void'(bit_pick.pop_back());
      end
      return 1'b0;
    endfunction

    function bit repairable();
      row_pick.delete();
      bit_pick.delete();
      row_best.delete();
      bit_best.delete();
      visits = 0;
      return search(0);
    endfunction

    // The repair found by repairable(), for the checker's own test
    function kz_repair_t repair();
      kz_repair_t result = '0;
      foreach (row_best[i]) begin
        result.row_en[spare_row_best[i]]   = 1'b1;
        result.row_addr[spare_row_best[i]] = KZ_ROW_W'(row_best[i]);
      end
      foreach (bit_best[i]) begin
        result.col_en[spare_col_best[i]]  = 1'b1;
        result.col_bit[spare_col_best[i]] = KZ_BIT_IDX_W'(bit_best[i]);
      end
      return result;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Order table
  // ---------------------------------------------------------------------------
  // Allocation orders of the sub-analyzers, sub-analyzer 0 first, copied from
  // the specification and not from the package table.
  function automatic string kz_bira_orders(input int unsigned rows, input int unsigned cols);
    // verilog_format: off  Verible splits a case expression in braces or parentheses
    case ({3'(rows), 3'(cols)})
      6'o00: return "-";
      6'o01: return "C";
      6'o02: return "CC";
      6'o03: return "CCC";
      6'o04: return "CCCC";
      6'o10: return "R";
      6'o11: return "CR RC";
      6'o12: return "CCR CRC RCC";
      6'o13: return "CCCR CCRC CRCC RCCC";
      6'o14: return "CCCCR CCCRC CCRCC CRCCC RCCCC";
      6'o20: return "RR";
      6'o21: return "CRR RCR RRC";
      6'o22: return "CCRR CRCR RCCR CRRC RRCC RCRC";
      6'o23: return "CCCRR CCRCR CRCCR CCRRC RCCCR CRRCC";
      6'o24: return {"CCCCRR CCCRCR CCRCCR CRCCRC CCRRCC RCCCCR CRCCCR CCCRRC"};
      6'o30: return "RRR";
      6'o31: return "CRRR RRCR RCRR RRRC";
      6'o32: return "CCRRR CRCRR CRRCR RRCCR RCCRR RCRCR CRRRC";
      6'o33: return {"CCCRRR CRRCCR CCRRCR RCCCRR CCRCRR RRCCCR CRCCRR CRCRCR CCRRRC ",
                     "RCCRCR"};
      6'o34: return {"CCCCRRR CCCRCRR CRRCCCR CCCRRCR CCRCCRR RRCCCCR CCRRCCR CCRCRCR ",
                     "CRCCCRR CRCCRCR CCRRRCC CRCRCCR RCCCCRR CRCCRRC CCCRRRC"};
      6'o40: return "RRRR";
      6'o41: return "CRRRR RRCRR RRRCR RCRRR RRRRC";
      6'o42: return {"CCRRRR CRRCRR CRCRRR CRRRCR RCCRRR RRRCCR RRCCRR RCRRCR RCRCRR ",
                     "RRCRCR"};
      6'o43: return {"CCCRRRR CRRCCRR CCRRRCR RRCCCRR CCRCRRR CCRRCRR CRRRCCR CRCRRCR ",
                     "CRRCRCR CRCRCRR RCCCRRR RCRRCCR CRCCRRR RRCRCCR CCRRRRC RCCRCRR ",
                     "RRRCCCR"};
      6'o44: return {"CRCRCRRC RCCCRCRR CRRRRCCC CRRCCRRC CCRRRCCR CCRCRRRC RRCCRCRC CRCRRRCC ",
                     "CRCCCRRR RRRCRCCC RRCCCRRC CRRRCCCR CCCRCRRR RCRCCRRC"};
      default: return "";
    endcase
    // verilog_format: on
  endfunction

  // Line table entries of a pair, rows then columns, copied from the
  // specification
  function automatic void kz_bira_lines(input int unsigned rows, input int unsigned cols,
                                        output int unsigned row_lines,
                                        output int unsigned col_lines);
    // verilog_format: off  Verible splits a case expression in braces or parentheses
    case ({3'(rows), 3'(cols)})
      6'o11: {row_lines, col_lines} = {32'd2, 32'd2};
      6'o12: {row_lines, col_lines} = {32'd3, 32'd4};
      6'o13: {row_lines, col_lines} = {32'd4, 32'd5};
      6'o14: {row_lines, col_lines} = {32'd5, 32'd6};
      6'o21: {row_lines, col_lines} = {32'd4, 32'd3};
      6'o22: {row_lines, col_lines} = {32'd5, 32'd4};
      6'o23: {row_lines, col_lines} = {32'd6, 32'd6};
      6'o24: {row_lines, col_lines} = {32'd6, 32'd6};
      6'o31: {row_lines, col_lines} = {32'd5, 32'd4};
      6'o32: {row_lines, col_lines} = {32'd6, 32'd6};
      6'o33: {row_lines, col_lines} = {32'd8, 32'd8};
      6'o34: {row_lines, col_lines} = {32'd10, 32'd8};
      6'o41: {row_lines, col_lines} = {32'd6, 32'd5};
      6'o42: {row_lines, col_lines} = {32'd8, 32'd6};
      6'o43: {row_lines, col_lines} = {32'd10, 32'd8};
      6'o44: {row_lines, col_lines} = {32'd10, 32'd8};
      default: begin
        row_lines = rows;
        col_lines = cols;
      end
    endcase
    // verilog_format: on
  endfunction

  // ---------------------------------------------------------------------------
  // Analyzer of one memory
  // ---------------------------------------------------------------------------
  // Rows and columns are held as entries of the model's line tables
  class kz_bira_sub;
    string       order;
    int unsigned rows[$];
    int unsigned cols[$];
    bit          failed;

    // Decision on the current fail, made before any table changes
    bit          take_row;
    int          take_cols[$];
    bit          give_up;

    function new(string sub_order);
      order = sub_order;
      clear();
    endfunction

    function void clear();
      rows.delete();
      cols.delete();
      failed = 1'b0;
    endfunction

    function bit has_row(int entry);
      foreach (rows[i]) if (int'(rows[i]) == entry) return 1'b1;
      return 1'b0;
    endfunction

    function bit has_col(int entry);
      foreach (cols[i]) if (int'(cols[i]) == entry) return 1'b1;
      return 1'b0;
    endfunction

    // row and entries give the table entry of the row and of each bit, -1
    // where the table has none
    function void decide(int row, bit must_repair, int entries[$], int unsigned free_rows,
                         int unsigned free_cols);
      int unsigned taken;
      take_row = 1'b0;
      give_up  = 1'b0;
      take_cols.delete();
      if (failed || (row >= 0 && has_row(row))) return;
      if (must_repair) begin
        if (rows.size() < free_rows) take_row = 1'b1;
        else give_up = 1'b1;
        return;
      end
      taken = 0;
      foreach (entries[i]) begin
        byte letter;
        if (entries[i] >= 0 && has_col(entries[i])) continue;
        if (rows.size() == free_rows && cols.size() + taken == free_cols) begin
          give_up = 1'b1;
          return;
        end
        letter = order[rows.size()+cols.size()+taken];
        if (letter == "R" && rows.size() == free_rows) letter = "C";
        if (letter == "C" && cols.size() + taken == free_cols) letter = "R";
        if (letter == "R") begin
          take_row = 1'b1;
          return;
        end
        take_cols.push_back(i);
        taken++;
      end
    endfunction

    function void apply(int row, int entries[$]);
      if (give_up) failed = 1'b1;
      if (take_row) begin
        if (row < 0) failed = 1'b1;
        else rows.push_back(row);
      end
      foreach (take_cols[n]) begin
        if (entries[take_cols[n]] < 0) failed = 1'b1;
        else cols.push_back(entries[take_cols[n]]);
      end
    endfunction

    // Entries in increasing order, as the solution takes them
    function void sorted(ref int unsigned row_list[$], ref int unsigned col_list[$]);
      row_list = rows;
      col_list = cols;
      row_list.sort();
      col_list.sort();
    endfunction
  endclass

  class kz_bira_model;
    kz_mem_cfg_t  cfg;
    int unsigned  width;
    int unsigned  spare_rows;
    int unsigned  spare_cols;
    kz_bira_sol_t sol;
    bit           exact;
    bit           records_known;

    // Held lines, loaded from the repair pins at a main-array start
    kz_repair_t   held;

    // Flags and records
    bit           col_flag[KZ_SPARE_MAX];
    int unsigned  record[KZ_SPARE_MAX][$];
    bit           row_faulty[KZ_SPARE_MAX];
    kz_ref_word_t row_spare_bits[KZ_SPARE_MAX];

    kz_bira_sub   subs[$];

    // Line tables, with the entries of live sub-analyzers marked
    int unsigned  row_lines;
    int unsigned  col_lines;
    int unsigned  row_table[];
    int unsigned  col_table[];
    bit           row_live[];
    bit           col_live[];

    function new(kz_mem_cfg_t mem_cfg);
      string orders;
      string word;
      cfg        = mem_cfg;
      width      = int'(cfg.width);
      spare_rows = int'(cfg.spare_rows);
      spare_cols = int'(cfg.spare_cols);
      orders     = {kz_bira_orders(spare_rows, spare_cols), " "};
      kz_bira_lines(spare_rows, spare_cols, row_lines, col_lines);
      row_table = new[row_lines];
      col_table = new[col_lines];
      row_live  = new[row_lines];
      col_live  = new[col_lines];
      word       = "";
      for (int i = 0; i < orders.len(); i++) begin
        if (orders[i] != " ") begin
          word = {word, string'(orders[i])};
        end else if (word != "") begin
          kz_bira_sub sub = new((word == "-") ? "" : word);
          subs.push_back(sub);
          word = "";
        end
      end
      reset();
    endfunction

    function void reset();
      sol           = '0;
      exact         = 1'b1;
      records_known = 1'b1;
      held          = '0;
      foreach (col_flag[j]) begin
        col_flag[j] = 1'b0;
        record[j].delete();
        row_faulty[j]     = 1'b0;
        row_spare_bits[j] = '0;
      end
      foreach (subs[k]) subs[k].clear();
      foreach (row_table[e]) row_table[e] = 0;
      foreach (col_table[e]) col_table[e] = 0;

      // Without spare rows spares_tested reads 1 at all times, reset included
      sol.spares_tested = spare_rows == 0;
    endfunction

    // A run that ended early leaves no valid solution, and contents that
    // depend on how far it got
    function void abandon(bit spare_region);
      if (spare_region) begin
        records_known = 1'b0;
        if (spare_rows > 0) sol.spares_tested = 1'b0;
      end else begin
        sol.valid = 1'b0;
      end
      exact = 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // Intake
    // -------------------------------------------------------------------------
    protected function bit held_row(int unsigned row);
      for (int i = 0; i < spare_rows; i++) begin
        if (held.row_en[i] && int'(held.row_addr[i]) == row) return 1'b1;
      end
      return 1'b0;
    endfunction

    protected function bit held_col(int unsigned position);
      for (int j = 0; j < spare_cols; j++) begin
        if (held.col_en[j] && int'(held.col_bit[j]) == position) return 1'b1;
      end
      return 1'b0;
    endfunction

    protected function int unsigned held_rows();
      int unsigned count = 0;
      for (int i = 0; i < spare_rows; i++) count += int'(held.row_en[i]);
      return count;
    endfunction

    protected function int unsigned held_cols();
      int unsigned count = 0;
      for (int j = 0; j < spare_cols; j++) count += int'(held.col_en[j]);
      return count;
    endfunction

    protected function void mark_live();
      foreach (row_live[e]) row_live[e] = 1'b0;
      foreach (col_live[e]) col_live[e] = 1'b0;
      foreach (subs[k]) begin
        if (subs[k].failed) continue;
        foreach (subs[k].rows[i]) row_live[subs[k].rows[i]] = 1'b1;
        foreach (subs[k].cols[i]) col_live[subs[k].cols[i]] = 1'b1;
      end
    endfunction

    // The live entry that holds a bit, -1 when none does
    protected function int col_entry(int unsigned position);
      foreach (col_table[e]) if (col_live[e] && col_table[e] == position) return e;
      return -1;
    endfunction

    protected function void take_main(kz_bira_read_t read);
      int unsigned data[$];
      int unsigned fresh[$];
      int          entries[$];
      int          row;
      int unsigned rank;
      bit          must_repair;
      bit          row_wanted;
      bit          bit_wanted[$];
      for (int unsigned b = 0; b < width; b++) if (read.syndrome[b]) data.push_back(b);
      must_repair = data.size() > spare_cols;

      if (!must_repair) begin
        for (int unsigned j = 0; j < spare_cols; j++) begin
          if (read.syndrome[width+j]) col_flag[j] = 1'b1;
        end
      end
      if (held_row(read.row)) return;
      foreach (data[i]) if (!held_col(data[i])) fresh.push_back(data[i]);
      if (fresh.size() == 0) return;

      // Table entries: the live one holding the line, else the lowest free
      // ones, new bits in increasing order
      mark_live();
      row = -1;
      foreach (row_table[e]) if (row_live[e] && row_table[e] == read.row) row = e;
      if (row < 0) begin
        foreach (row_live[e]) begin
          if (!row_live[e]) begin
            row = e;
            break;
          end
        end
      end
      rank = 0;
      if (!must_repair) begin
        foreach (fresh[i]) begin
          int entry = col_entry(fresh[i]);
          if (entry < 0) begin
            int unsigned seen = 0;
            foreach (col_live[e]) begin
              if (col_live[e]) continue;
              if (seen == rank) entry = e;
              seen++;
            end
            rank++;
          end
          entries.push_back(entry);
          bit_wanted.push_back(1'b0);
        end
      end

      row_wanted = 1'b0;
      foreach (subs[k]) begin
        subs[k].decide(row, must_repair, entries, spare_rows - held_rows(),
                       spare_cols - held_cols());
        row_wanted |= subs[k].take_row;
        foreach (subs[k].take_cols[n]) bit_wanted[subs[k].take_cols[n]] = 1'b1;
      end
      if (row_wanted && row >= 0) row_table[row] = read.row;
      foreach (entries[i]) if (bit_wanted[i] && entries[i] >= 0) col_table[entries[i]] = fresh[i];
      foreach (subs[k]) subs[k].apply(row, entries);
    endfunction

    protected function void take_spare(kz_bira_read_t read);
      int unsigned spare = read.row;
      if (spare >= spare_rows) return;
      for (int unsigned b = 0; b < width; b++) begin
        bit listed = 1'b0;
        if (!read.syndrome[b]) continue;
        foreach (record[spare][i]) if (record[spare][i] == b) listed = 1'b1;
        if (listed) continue;
        if (record[spare].size() < spare_cols) record[spare].push_back(b);
        else row_faulty[spare] = 1'b1;
      end
      for (int unsigned j = 0; j < spare_cols; j++) begin
        if (read.syndrome[width+j]) row_spare_bits[spare][j] = 1'b1;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Verdict
    // -------------------------------------------------------------------------
    protected function bit col_usable(int unsigned j);
      if (col_flag[j]) return 1'b0;
      for (int unsigned i = 0; i < spare_rows; i++) begin
        if (!row_faulty[i] && row_spare_bits[i][j]) return 1'b0;
      end
      return 1'b1;
    endfunction

    protected function bit row_usable(int unsigned i, kz_bira_sub sub);
      if (row_faulty[i]) return 1'b0;
      foreach (record[i][n]) begin
        if (!held_col(record[i][n]) && !sub.has_col(col_entry(record[i][n]))) return 1'b0;
      end
      return 1'b1;
    endfunction

    protected function void verdict();
      kz_repair_t repair;
      sol.repairable = 1'b0;
      sol.repair     = '0;
      mark_live();
      foreach (subs[k]) begin
        int unsigned new_rows[$];
        int unsigned new_cols[$];
        int unsigned free_rows[$];
        int unsigned free_cols[$];
        bit          fits;
        fits = !subs[k].failed;
        for (int unsigned i = 0; i < spare_rows; i++) begin
          bit usable = row_usable(i, subs[k]);
          if (held.row_en[i] && !usable) fits = 1'b0;
          if (!held.row_en[i] && usable) free_rows.push_back(i);
        end
        for (int unsigned j = 0; j < spare_cols; j++) begin
          bit usable = col_usable(j);
          if (held.col_en[j] && !usable) fits = 1'b0;
          if (!held.col_en[j] && usable) free_cols.push_back(j);
        end
        if (subs[k].rows.size() > free_rows.size()) fits = 1'b0;
        if (subs[k].cols.size() > free_cols.size()) fits = 1'b0;
        if (!fits) continue;

        repair = '0;
        for (int unsigned i = 0; i < spare_rows; i++) begin
          repair.row_en[i]   = held.row_en[i];
          repair.row_addr[i] = held.row_en[i] ? held.row_addr[i] : '0;
        end
        for (int unsigned j = 0; j < spare_cols; j++) begin
          repair.col_en[j]  = held.col_en[j];
          repair.col_bit[j] = held.col_en[j] ? held.col_bit[j] : '0;
        end
        subs[k].sorted(new_rows, new_cols);
        foreach (new_rows[n]) begin
          repair.row_en[free_rows[n]]   = 1'b1;
          repair.row_addr[free_rows[n]] = KZ_ROW_W'(row_table[new_rows[n]]);
        end
        foreach (new_cols[n]) begin
          repair.col_en[free_cols[n]]  = 1'b1;
          repair.col_bit[free_cols[n]] = KZ_BIT_IDX_W'(col_table[new_cols[n]]);
        end
        sol.repairable = 1'b1;
        sol.repair     = repair;
        return;
      end
    endfunction

    // -------------------------------------------------------------------------
    // One raw run
    // -------------------------------------------------------------------------
    // segment is the memory's repair pins at the start. Only the failing reads
    // are needed, in the order they reach the compare stage.
    function void run(bit spare_region, kz_bira_read_t reads[$], bit complete,
                      kz_repair_t segment = '0);
      if (spare_region) begin
        foreach (record[i]) begin
          record[i].delete();
          row_faulty[i]     = 1'b0;
          row_spare_bits[i] = '0;
        end
        if (spare_rows > 0) sol.spares_tested = 1'b0;
        foreach (reads[i]) take_spare(reads[i]);
      end else begin
        held      = segment;
        sol.valid = 1'b0;
        foreach (col_flag[j]) col_flag[j] = 1'b0;
        foreach (subs[k]) subs[k].clear();
        foreach (reads[i]) take_main(reads[i]);
      end

      verdict();
      if (spare_region) begin
        if (spare_rows > 0) sol.spares_tested = complete;
        records_known = complete;
      end else begin
        sol.valid = complete;
      end
      exact = complete && records_known;
    endfunction
  endclass

endpackage
