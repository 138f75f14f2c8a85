// =============================================================================
// kz_sram_model.sv : behavioural single-port SRAM with spares and faults
// =============================================================================

module kz_sram_model
  import kz_pkg::*;
  import kz_tb_pkg::*;
#(
    parameter kz_mem_cfg_t CFG   = KZ_DEFAULT_CFG[0],
    parameter int unsigned INDEX = 0
) (
    input  logic                         clk_i,
    input  kz_mem_req_t                  req_i,
    input  kz_repair_t                   repair_i,
    input  logic                         no_access_i,
    output logic        [KZ_TDATA_W-1:0] rdata_o,
    output int unsigned                  write_count_o,
    output int unsigned                  read_count_o,
    output int unsigned                  error_count_o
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
  // verilog_format: on

  typedef logic [KZ_TDATA_W-1:0] word_t;

  localparam word_t DataMask = (word_t'(1) << Width) - word_t'(1);
  localparam word_t TestMask = (word_t'(1) << TestWidth) - word_t'(1);

  // Where one access lands
  typedef struct {
    bit spare;
    int index;
  } place_t;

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

  word_t           stage_data;
  bit              stage_valid;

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
    rdata_o     = '0;
    stage_data  = '0;
    stage_valid = 1'b0;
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
  function automatic bit decode(output place_t place);
    logic [KZ_ADDR_W-1:0] addr;
    int                   spare_row;
    int                   column;
    addr   = req_i.addr;
    column = int'(addr) % Mux;

    // Decoder faults move the whole access
    foreach (kz_fault_list[INDEX][f]) begin
      if (kz_fault_list[INDEX][f].kind == KZ_FAULT_DECODER &&
          kz_fault_list[INDEX][f].site.spare == req_i.spare_row &&
          kz_fault_list[INDEX][f].site.addr == addr) begin
        addr = kz_fault_list[INDEX][f].other.addr;
        break;
      end
    end

    if (req_i.spare_row) begin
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
    if (!req_i.raw) begin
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
  // Clocked access
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    place_t place;
    word_t  value;
    word_t  cells;
    word_t  mask;
    bit     read_now;
    read_now = 1'b0;
    value    = '0;
    cycle++;

    if (req_i.ce === 1'b1) begin
      if (no_access_i) begin
        error($sformatf(
              "%s of 0x%0h while no access is expected", req_i.we ? "write" : "read", req_i.addr));
      end
      if ($isunknown(
              req_i.we
          ) || $isunknown(
              req_i.addr
          ) || $isunknown(
              req_i.spare_row
          ) || $isunknown(
              req_i.raw
          )) begin
        error("unknown control or address with CE high");
      end else begin
        decay();
        if (decode(place)) begin
          if (req_i.raw) begin
            cells = req_i.wdata & TestMask;
            mask  = req_i.wmask & TestMask;
          end else begin
            check_repair_pins();
            cells = to_cells(req_i.wdata);
            mask  = to_cells(req_i.wmask);
          end
          if (req_i.we) begin
            if ($isunknown(req_i.wdata & req_i.wmask) || $isunknown(req_i.wmask)) begin
              error("unknown write data or mask");
            end
            write_cells(place, cells, mask);
            writes++;
          end else begin
            cells = read_cells(place);
            value = req_i.raw ? (cells & TestMask) : from_cells(cells);
            reads++;
          end
        end
        read_now = !req_i.we;
      end
    end else if (req_i.ce !== 1'b0) begin
      error("CE unknown");
    end

    // Read pipeline
    if (Latency == 1) begin
      if (read_now) rdata_o <= value;
    end else begin
      if (stage_valid) rdata_o <= stage_data;
      stage_valid <= read_now;
      if (read_now) stage_data <= value;
    end
  end

endmodule
