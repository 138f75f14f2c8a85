// =============================================================================
// kz_sram_model.sv : behavioural multi-port SRAM with spares and faults
// =============================================================================

module kz_sram_model
  import kz_pkg::*;
  import kz_tb_pkg::*;
#(
    parameter kz_mem_cfg_t CFG   = KZ_DEFAULT_CFG[0],
    parameter int unsigned INDEX = 0
) (
    input  logic                                                clk_i,
    input  kz_mem_req_t                                         req_i,
    input  kz_mem_port_req_t [KZ_PORTS_MAX-1:1]                 port_req_i,
    input  kz_repair_t                                          repair_i,
    input  logic                                                no_access_i,
    output logic             [  KZ_TDATA_W-1:0]                 rdata_o,
    output logic             [KZ_PORTS_MAX-1:1][KZ_TDATA_W-1:0] port_rdata_o,
    output int unsigned                                         write_count_o,
    output int unsigned                                         read_count_o,
    output int unsigned                                         error_count_o
);


  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int Depth      = 1 << CFG.depth_log2;
  localparam int MuxLog2    = int'(CFG.mux_log2);
  localparam int Mux        = 1 << MuxLog2;
  localparam int Width      = int'(CFG.width);
  localparam int SpareRows  = int'(CFG.spare_rows);
  localparam int SpareCols  = int'(CFG.spare_cols);
  localparam int TestWidth  = Width + SpareCols;
  localparam int SpareWords = KZ_SPARE_MAX * Mux;
  localparam int Latency    = int'(CFG.read_latency);
  localparam int Ports      = int'(kz_port_count(CFG));
  // verilog_format: on

  typedef logic [KZ_TDATA_W-1:0] word_t;

  localparam word_t DataMask = (word_t'(1) << Width) - word_t'(1);
  localparam word_t TestMask = (word_t'(1) << TestWidth) - word_t'(1);

  // Where one access lands
  typedef struct {
    bit spare;
    int index;
  } place_t;

  // One port in one cycle, port 0 included
  typedef struct {
    bit                   ce;
    bit                   we;
    logic [KZ_ADDR_W-1:0] addr;
    word_t                wdata;
    word_t                wmask;
    bit                   spare_row;
    bit                   valid;
    place_t               place;
    word_t                rdata;
  } port_access_t;

  // ---------------------------------------------------------------------------
  // Storage and counters
  // ---------------------------------------------------------------------------
  word_t           main_array [Depth];
  word_t           spare_array[SpareWords];

  longint unsigned cycle;
  int unsigned     writes;
  int unsigned     reads;
  int unsigned     errors;
  longint unsigned seed;

  word_t           stage_data [KZ_PORTS_MAX];
  bit              stage_valid[KZ_PORTS_MAX];
  word_t           read_out   [KZ_PORTS_MAX];

  assign write_count_o = writes;
  assign read_count_o  = reads;
  assign error_count_o = errors;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    for (int i = 0; i < Depth; i++) begin
      main_array[i] = kz_random_word(seed, INDEX, 1'b0, i) & TestMask;
    end
    for (int i = 0; i < SpareWords; i++) begin
      spare_array[i] = kz_random_word(seed, INDEX, 1'b1, i) & TestMask;
    end
    cycle       = 0;
    writes      = 0;
    reads       = 0;
    errors      = 0;
    foreach (read_out[p]) begin
      read_out[p]    = '0;
      stage_data[p]  = '0;
      stage_valid[p] = 1'b0;
    end
  end

  assign rdata_o = read_out[0];
  for (genvar p = 1; p < KZ_PORTS_MAX; p++) begin : g_rdata
    assign port_rdata_o[p] = read_out[p];
  end

  function automatic void error(input string message);
    $display("%t ERROR mem %0d: %s", $realtime, INDEX, message);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Faults
  // ---------------------------------------------------------------------------
  task automatic add_fault(input kz_fault_t fault);
    kz_add_fault(INDEX, fault);
  endtask

  task automatic clear_faults();
    kz_clear_faults(INDEX);
  endtask

  function automatic place_t cell_place(input kz_cell_t site);
    place_t place;
    place.spare = site.spare;
    if (site.spare) begin
      place.index = int'(site.addr[MuxLog2+:KZ_SPARE_IDX_W]) * Mux + int'(site.addr) % Mux;
    end else begin
      place.index = int'(site.addr) % Depth;
    end
    return place;
  endfunction

  function automatic bit same_place(input place_t a, input place_t b);
    return a.spare == b.spare && a.index == b.index;
  endfunction

  function automatic word_t load(input place_t place);
    return place.spare ? spare_array[place.index] : main_array[place.index];
  endfunction

  function automatic void store(input place_t place, input word_t value);
    if (place.spare) spare_array[place.index] = value & TestMask;
    else main_array[place.index] = value & TestMask;
  endfunction

  function automatic void force_stuck(input place_t place);
    word_t value;
    value = load(place);
    foreach (kz_fault_list[INDEX][f]) begin
      if (kz_fault_list[INDEX][f].kind == KZ_FAULT_STUCK_AT && same_place(
              cell_place(kz_fault_list[INDEX][f].site), place
          )) begin
        value[kz_fault_list[INDEX][f].site.bit_idx] = kz_fault_list[INDEX][f].value;
      end
    end
    store(place, value);
  endfunction

  // Backdoor write of one main-array word. Stuck cells keep their value, so
  // the word reads back as the array holds it.
  function automatic void poke(input int index, input word_t value);
    place_t place;
    place.spare = 1'b0;
    place.index = index;
    store(place, value);
    force_stuck(place);
  endfunction

  // Cells decay when they hold the weak value longer than their hold time
  function automatic void decay();
    foreach (kz_fault_list[INDEX][f]) begin
      if (kz_fault_list[INDEX][f].kind == KZ_FAULT_RETENTION) begin
        place_t place;
        word_t  value;
        int     bit_idx;
        place   = cell_place(kz_fault_list[INDEX][f].site);
        bit_idx = int'(kz_fault_list[INDEX][f].site.bit_idx);
        value   = load(place);
        if (kz_fault_list[INDEX][f].last_write < 0) begin
          kz_fault_list[INDEX][f].last_write = longint'(cycle);
        end else if (value[bit_idx] == kz_fault_list[INDEX][f].value &&
                     longint'(cycle) - kz_fault_list[INDEX][f].last_write >
                     kz_fault_list[INDEX][f].hold_cycles) begin
          value[bit_idx] = ~kz_fault_list[INDEX][f].value;
          store(place, value);
          force_stuck(place);
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cell-level write and read
  // ---------------------------------------------------------------------------
  function automatic void write_cells(input place_t place, input word_t data, input word_t mask);
    word_t old_value;
    word_t new_value;
    old_value = load(place);
    new_value = (old_value & ~mask) | (data & mask);

    // Transition faults
    foreach (kz_fault_list[INDEX][f]) begin
      if (kz_fault_list[INDEX][f].kind == KZ_FAULT_TRANSITION && same_place(
              cell_place(kz_fault_list[INDEX][f].site), place
          )) begin
        int bit_idx = int'(kz_fault_list[INDEX][f].site.bit_idx);
        if (old_value[bit_idx] != new_value[bit_idx] &&
            new_value[bit_idx] == kz_fault_list[INDEX][f].rising) begin
          new_value[bit_idx] = old_value[bit_idx];
        end
      end
    end
    store(place, new_value);
    force_stuck(place);
    new_value = load(place);

    // Write times for retention
    foreach (kz_fault_list[INDEX][f]) begin
      if (kz_fault_list[INDEX][f].kind == KZ_FAULT_RETENTION && same_place(
              cell_place(kz_fault_list[INDEX][f].site), place
          ) && mask[kz_fault_list[INDEX][f].site.bit_idx]) begin
        kz_fault_list[INDEX][f].last_write = longint'(cycle);
      end
    end

    // Coupling from aggressors in this word
    foreach (kz_fault_list[INDEX][f]) begin
      if (kz_fault_list[INDEX][f].kind == KZ_FAULT_COUPLING && same_place(
              cell_place(kz_fault_list[INDEX][f].other), place
          )) begin
        int bit_idx = int'(kz_fault_list[INDEX][f].other.bit_idx);
        if (old_value[bit_idx] != new_value[bit_idx] &&
            new_value[bit_idx] == kz_fault_list[INDEX][f].rising) begin
          place_t victim;
          word_t  value;
          victim = cell_place(kz_fault_list[INDEX][f].site);
          value  = load(victim);
          value[kz_fault_list[INDEX][f].site.bit_idx] = kz_fault_list[INDEX][f].value;
          store(victim, value);
          force_stuck(victim);
        end
      end
    end
  endfunction

  function automatic word_t read_cells(input place_t place);
    word_t value;
    word_t disturbed;
    force_stuck(place);
    value     = load(place);
    disturbed = value;
    foreach (kz_fault_list[INDEX][f]) begin
      if (kz_fault_list[INDEX][f].kind == KZ_FAULT_READ_DISTURB && same_place(
              cell_place(kz_fault_list[INDEX][f].site), place
          )) begin
        disturbed[kz_fault_list[INDEX][f].site.bit_idx] =
            ~value[kz_fault_list[INDEX][f].site.bit_idx];
      end
    end
    store(place, disturbed);
    force_stuck(place);
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Pin decode
  // ---------------------------------------------------------------------------
  function automatic bit decode(input int port, input port_access_t access, input bit raw,
                                output place_t place);
    logic [KZ_ADDR_W-1:0] addr;
    int                   spare_row;
    int                   column;
    addr   = access.addr;
    column = int'(addr) % Mux;

    // Decoder faults move the whole access
    foreach (kz_fault_list[INDEX][f]) begin
      if (kz_fault_list[INDEX][f].kind == KZ_FAULT_DECODER &&
          (kz_fault_list[INDEX][f].port < 0 || kz_fault_list[INDEX][f].port == port) &&
          kz_fault_list[INDEX][f].site.spare == access.spare_row &&
          kz_fault_list[INDEX][f].site.addr == addr) begin
        addr = kz_fault_list[INDEX][f].other.addr;
        break;
      end
    end

    if (access.spare_row) begin
      spare_row = int'(addr[MuxLog2+:KZ_SPARE_IDX_W]);
      if (spare_row >= SpareRows) begin
        error($sformatf("access to spare row %0d of %0d", spare_row, SpareRows));
        return 1'b0;
      end
      if ((addr >> (MuxLog2 + KZ_SPARE_IDX_W)) != 0) begin
        error($sformatf("spare-row address 0x%0h has bits above the spare index", addr));
        return 1'b0;
      end
      place.spare = 1'b1;
      place.index = spare_row * Mux + int'(addr) % Mux;
      return 1'b1;
    end

    if (int'(addr) >= Depth) begin
      error($sformatf("address 0x%0h beyond %0d words", addr, Depth));
      return 1'b0;
    end
    place.spare = 1'b0;
    place.index = int'(addr);

    // Row repair
    if (!raw) begin
      for (int j = 0; j < KZ_SPARE_MAX; j++) begin
        if (repair_i.row_en[j] && repair_i.row_addr[j] == KZ_ROW_W'(addr >> MuxLog2)) begin
          if (j >= SpareRows) begin
            error($sformatf("row repair uses missing spare row %0d", j));
            return 1'b0;
          end
          place.spare = 1'b1;
          place.index = j * Mux + column;
          break;
        end
      end
    end
    return 1'b1;
  endfunction

  // Column repair moves data bit col_bit to spare column W+j
  function automatic word_t to_cells(input word_t pins);
    word_t cells;
    cells = pins & DataMask;
    for (int j = 0; j < SpareCols; j++) begin
      if (repair_i.col_en[j]) begin
        cells[Width+j]            = pins[repair_i.col_bit[j]];
        cells[repair_i.col_bit[j]] = 1'b0;
      end
    end
    return cells;
  endfunction

  function automatic word_t from_cells(input word_t cells);
    word_t pins;
    pins = cells & DataMask;
    for (int j = 0; j < SpareCols; j++) begin
      if (repair_i.col_en[j]) pins[repair_i.col_bit[j]] = cells[Width+j];
    end
    return pins & DataMask;
  endfunction

  function automatic void check_repair_pins();
    for (int j = 0; j < KZ_SPARE_MAX; j++) begin
      if (repair_i.col_en[j] && (j >= SpareCols || int'(repair_i.col_bit[j]) >= Width)) begin
        error($sformatf("column repair %0d to bit %0d is out of range", j, repair_i.col_bit[j]));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Inter-port faults
  // ---------------------------------------------------------------------------
  function automatic bit main_word(input place_t place, input kz_cell_t site);
    return !place.spare && !site.spare && place.index == int'(site.addr) % Depth;
  endfunction

  // Two ports reading one word in the cycle flip its double-read cells
  function automatic void double_read(input place_t place);
    word_t value;
    value = load(place);
    foreach (kz_fault_list[INDEX][f]) begin
      if (kz_fault_list[INDEX][f].kind == KZ_FAULT_DOUBLE_READ && main_word(
              place, kz_fault_list[INDEX][f].site
          )) begin
        value[kz_fault_list[INDEX][f].site.bit_idx] = ~value[kz_fault_list[INDEX][f].site.bit_idx];
      end
    end
    store(place, value);
    force_stuck(place);
  endfunction

  // Bits of the read of port p that an access of another port inverts
  function automatic word_t neighbour_flips(input int p, input port_access_t access[KZ_PORTS_MAX]);
    word_t flips;
    flips = '0;
    foreach (kz_fault_list[INDEX][f]) begin
      kz_fault_kind_e kind;
      kind = kz_fault_list[INDEX][f].kind;
      if (kind != KZ_FAULT_WRITE_READ && kind != KZ_FAULT_READ_READ) continue;
      if (!main_word(access[p].place, kz_fault_list[INDEX][f].site)) continue;
      for (int q = 0; q < Ports; q++) begin
        if (q == p || !access[q].valid || access[q].we != (kind == KZ_FAULT_WRITE_READ)) continue;
        if (main_word(access[q].place, kz_fault_list[INDEX][f].other)) begin
          flips[kz_fault_list[INDEX][f].site.bit_idx] = 1'b1;
        end
      end
    end
    return flips;
  endfunction

  function automatic word_t data_out(input int p, input word_t pins);
    word_t value;
    value = pins;
    foreach (kz_fault_list[INDEX][f]) begin
      if (kz_fault_list[INDEX][f].kind == KZ_FAULT_DATA_OUT && kz_fault_list[INDEX][f].port == p) begin
        value[kz_fault_list[INDEX][f].site.bit_idx] = kz_fault_list[INDEX][f].value;
      end
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Port roles
  // ---------------------------------------------------------------------------
  function automatic port_access_t pins_of(input int p);
    port_access_t access;
    if (p == 0) begin
      access.ce        = req_i.ce === 1'b1;
      access.we        = req_i.we === 1'b1;
      access.addr      = req_i.addr;
      access.wdata     = req_i.wdata;
      access.wmask     = req_i.wmask;
      access.spare_row = req_i.spare_row === 1'b1;
    end else begin
      access.ce        = port_req_i[p].ce === 1'b1;
      access.we        = port_req_i[p].we === 1'b1;
      access.addr      = port_req_i[p].addr;
      access.wdata     = port_req_i[p].wdata;
      access.wmask     = port_req_i[p].wmask;
      access.spare_row = port_req_i[p].spare_row === 1'b1;
    end
    access.valid       = 1'b0;
    access.place.spare = 1'b0;
    access.place.index = 0;
    access.rdata       = '0;
    return access;
  endfunction

  function automatic logic port_ce(input int p);
    return (p == 0) ? req_i.ce : port_req_i[p].ce;
  endfunction

  // Control pins of an enabled port must be known, and the port must be able
  // to do what it is asked
  function automatic bit port_pins_ok(input int p);
    bit known;
    if (p == 0) begin
      known = !$isunknown(req_i.we) && !$isunknown(req_i.addr) && !$isunknown(req_i.spare_row) &&
          !$isunknown(req_i.raw);
    end else begin
      known = !$isunknown(port_req_i[p].we) && !$isunknown(port_req_i[p].addr) &&
          !$isunknown(port_req_i[p].spare_row) && !$isunknown(req_i.raw);
    end
    if (!known) begin
      error($sformatf("port %0d: unknown control or address with CE high", p));
      return 1'b0;
    end
    if (p >= Ports) begin
      error($sformatf("port %0d: CE high on a port the memory does not have", p));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Clocked access
  // ---------------------------------------------------------------------------
  // All reads of a cycle see the array before its writes. Ports that read one
  // word share one array read, so a read-disturb cell flips once.
  always @(posedge clk_i) begin
    port_access_t access   [KZ_PORTS_MAX];
    bit           read_now [KZ_PORTS_MAX];
    word_t        cells;
    word_t        mask;
    bit           raw;
    bit           any;
    cycle++;
    any = 1'b0;
    raw = req_i.raw === 1'b1;

    for (int p = 0; p < KZ_PORTS_MAX; p++) begin
      access[p]   = pins_of(p);
      read_now[p] = 1'b0;
      if (port_ce(p) === 1'b1) begin
        if (no_access_i) begin
          error($sformatf(
                "port %0d: %s of 0x%0h while no access is expected",
                p,
                access[p].we ? "write" : "read",
                access[p].addr
                ));
        end
        if (!port_pins_ok(p)) begin
          access[p].ce = 1'b0;
          continue;
        end
        // A read-only port has no WE pin and reads, but the block must drive
        // WE low there. A write-only port does nothing with WE low.
        if (access[p].we && !kz_port_writes(CFG, p)) begin
          error($sformatf("port %0d: WE high on a port that cannot write", p));
          access[p].we = 1'b0;
        end
        if (!access[p].we && !kz_port_reads(CFG, p)) begin
          access[p].ce = 1'b0;
          continue;
        end
        any = 1'b1;
      end else if (port_ce(p) !== 1'b0) begin
        error($sformatf("port %0d: CE unknown", p));
      end
    end

    // Same word written through one port and accessed through another
    for (int p = 0; p < Ports; p++) begin
      if (!access[p].ce || !access[p].we) continue;
      for (int q = 0; q < Ports; q++) begin
        if (q == p || !access[q].ce) continue;
        if (access[q].addr == access[p].addr && access[q].spare_row == access[p].spare_row) begin
          string region;
          string action;
          region = access[p].spare_row ? "spare row" : "main array";
          action = access[q].we ? "writes" : "reads";
          error($sformatf(
                "port %0d writes %s word 0x%0h while port %0d %s it",
                p,
                region,
                access[p].addr,
                q,
                action
                ));
        end
      end
    end

    if (any) begin
      decay();
      if (!raw) check_repair_pins();
      for (int p = 0; p < Ports; p++) begin
        if (access[p].ce) access[p].valid = decode(p, access[p], raw, access[p].place);
      end

      // Reads
      for (int p = 0; p < Ports; p++) begin
        int readers;
        int first;
        if (!access[p].valid || access[p].we) continue;
        readers = 0;
        first   = p;
        for (int q = 0; q < Ports; q++) begin
          if (!access[q].valid || access[q].we) continue;
          if (!same_place(access[q].place, access[p].place)) continue;
          if (readers == 0) first = q;
          readers++;
        end
        if (first == p) begin
          if (readers > 1) double_read(access[p].place);
          cells = read_cells(access[p].place);
          for (int q = p; q < Ports; q++) begin
            if (access[q].valid && !access[q].we && same_place(
                    access[q].place, access[p].place
                )) begin
              access[q].rdata = cells;
            end
          end
        end
      end
      for (int p = 0; p < Ports; p++) begin
        if (!access[p].valid || access[p].we) continue;
        cells = access[p].rdata ^ neighbour_flips(p, access);
        access[p].rdata = data_out(p, raw ? (cells & TestMask) : from_cells(cells));
        reads++;
      end

      // Writes
      for (int p = 0; p < Ports; p++) begin
        if (!access[p].valid || !access[p].we) continue;
        if ($isunknown(access[p].wdata & access[p].wmask) || $isunknown(access[p].wmask)) begin
          error($sformatf("port %0d: unknown write data or mask", p));
        end
        if (raw) begin
          cells = access[p].wdata & TestMask;
          mask  = access[p].wmask & TestMask;
        end else begin
          cells = to_cells(access[p].wdata);
          mask  = to_cells(access[p].wmask);
        end
        write_cells(access[p].place, cells, mask);
        writes++;
      end
      for (int p = 0; p < Ports; p++) read_now[p] = access[p].ce && !access[p].we;
    end

    // Read pipeline per port
    for (int p = 0; p < KZ_PORTS_MAX; p++) begin
      if (Latency == 1) begin
        if (read_now[p]) read_out[p] <= access[p].rdata;
      end else begin
        if (stage_valid[p]) read_out[p] <= stage_data[p];
        stage_valid[p] <= read_now[p];
        if (read_now[p]) stage_data[p] <= access[p].rdata;
      end
    end
  end

endmodule
