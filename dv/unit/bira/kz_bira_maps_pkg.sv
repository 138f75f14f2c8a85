// =============================================================================
// kz_bira_maps_pkg.sv : random fault maps for the analyzer testbench
// =============================================================================

package kz_bira_maps_pkg;
  import kz_pkg::*;
  import kz_tb_pkg::*;
  import kz_ref_bira_pkg::*;

  // ---------------------------------------------------------------------------
  // Fault mix, in percent of the drawn faults
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned MapCellPct        = 40;
  localparam int unsigned MapRowPct         = 20;
  localparam int unsigned MapColumnPct      = 20;
  localparam int unsigned MapClusterPct     = 20;
  localparam int unsigned MapSparePct       = 25;   // maps with a faulty spare
  localparam int unsigned MapClusterMax     = 3;    // rows and bits of a cluster
  localparam int unsigned MapWholeBitPct    = 15;   // columns that span every column select
  localparam int unsigned MapMatsPct        = 50;   // maps marched with MATS+
  localparam int unsigned MapRawPct         = 10;   // maps marched with March RAW
  localparam int unsigned MapBruteRowsMax   = 10;   // failing rows for the subset search
  // verilog_format: on

  typedef enum int unsigned {
    KZ_MAP_CELL,
    KZ_MAP_ROW,
    KZ_MAP_COLUMN,
    KZ_MAP_CLUSTER,
    KZ_MAP_SPARE_CELL,
    KZ_MAP_SPARE_ROW
  } kz_map_kind_e;

  // ---------------------------------------------------------------------------
  // Generator
  // ---------------------------------------------------------------------------
  // Draws from its own splitmix stream, so that a map depends only on its
  // seed and not on the order in which parallel processes draw.
  class kz_bira_map_gen;
    kz_bira_geom_t   geom;
    longint unsigned state;
    kz_fault_t       faults[$];
    string           summary;

    function new(kz_bira_geom_t map_geom);
      geom = map_geom;
    endfunction

    function int unsigned draw(int unsigned limit);
      state = kz_mix64(state);
      return (limit == 0) ? 0 : int'(state % longint'(limit));
    endfunction

    protected function int unsigned depth();
      return geom.rows << geom.mux_log2;
    endfunction

    protected function int unsigned test_width();
      return geom.width + geom.spare_cols;
    endfunction

    protected function void stuck(bit spare, int unsigned row, int unsigned column,
                                  int unsigned position, bit value);
      faults.push_back(kz_stuck_at(kz_cell(spare, (row << geom.mux_log2) | column, position), value
                       ));
    endfunction

    // -------------------------------------------------------------------------
    // Fault shapes
    // -------------------------------------------------------------------------
    protected function void add_cell();
      stuck(1'b0, draw(geom.rows), draw(1 << geom.mux_log2), draw(test_width()), 1'(draw(2)));
      summary = {summary, " cell"};
    endfunction

    protected function void add_row();
      kz_fault_t line[$];
      kz_dead_row(geom.width + geom.spare_cols, geom.mux_log2, 1'b0, draw(geom.rows), 1'(draw(2)),
                  line);
      foreach (line[i]) faults.push_back(line[i]);
      summary = {summary, " row"};
    endfunction

    // Most columns are one physical column, the others a whole data bit
    protected function void add_column();
      kz_fault_t   line[$];
      int unsigned position = draw(test_width());
      bit          value = 1'(draw(2));
      if (draw(100) >= MapWholeBitPct) begin
        int unsigned column = draw(1 << geom.mux_log2);
        for (int unsigned row = 0; row < geom.rows; row++) begin
          stuck(1'b0, row, column, position, value);
        end
      end else begin
        kz_dead_bit(depth(), position, value, line);
        foreach (line[i]) faults.push_back(line[i]);
      end
      summary = {summary, " column"};
    endfunction

    protected function void add_cluster();
      int unsigned height = 1 + draw(MapClusterMax);
      int unsigned span = 1 + draw(MapClusterMax);
      int unsigned top = draw(geom.rows - height + 1);
      int unsigned left = draw(test_width() - span + 1);
      int unsigned column = draw(1 << geom.mux_log2);
      for (int unsigned row = top; row < top + height; row++) begin
        for (int unsigned position = left; position < left + span; position++) begin
          stuck(1'b0, row, column, position, 1'(draw(2)));
        end
      end
      summary = {summary, $sformatf(" cluster%0dx%0d", height, span)};
    endfunction

    protected function void add_spare();
      kz_fault_t line[$];
      if (geom.spare_rows == 0 || draw(2) == 0) begin
        // A faulty spare column, whole or a single cell
        int unsigned position;
        if (geom.spare_cols == 0) return;
        position = geom.width + draw(geom.spare_cols);
        if (draw(2) == 0) begin
          kz_dead_bit(depth(), position, 1'(draw(2)), line);
          foreach (line[i]) faults.push_back(line[i]);
          summary = {summary, " dead-spare-col"};
        end else begin
          stuck(1'b0, draw(geom.rows), draw(1 << geom.mux_log2), position, 1'(draw(2)));
          summary = {summary, " spare-col-cell"};
        end
      end else if (draw(2) == 0) begin
        kz_dead_row(test_width(), geom.mux_log2, 1'b1, draw(geom.spare_rows), 1'(draw(2)), line);
        foreach (line[i]) faults.push_back(line[i]);
        summary = {summary, " dead-spare-row"};
      end else begin
        stuck(1'b1, draw(geom.spare_rows), draw(1 << geom.mux_log2), draw(test_width()), 1'(draw(2
              )));
        summary = {summary, " spare-row-cell"};
      end
    endfunction

    // -------------------------------------------------------------------------
    // One map
    // -------------------------------------------------------------------------
    // The fault count grows with the spares, so that about half of the maps
    // can be repaired at every spare pair.
    function void make(longint unsigned seed, int unsigned count_max);
      int unsigned count;
      faults.delete();
      summary = "";
      state   = seed;
      count   = draw(count_max + 1);
      for (int unsigned i = 0; i < count; i++) begin
        int unsigned pick = draw(100);
        if (pick < MapCellPct) add_cell();
        else if (pick < MapCellPct + MapRowPct) add_row();
        else if (pick < MapCellPct + MapRowPct + MapColumnPct) add_column();
        else add_cluster();
      end
      if (draw(100) < MapSparePct) add_spare();
      if (summary == "") summary = " clean";
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // One map with its streams and predictions
  // ---------------------------------------------------------------------------
  class kz_bira_case;
    kz_mem_cfg_t       cfg;
    kz_bira_geom_t     geom;
    kz_bira_map_gen    gen;
    longint unsigned   seed;
    kz_order_e         order;
    int unsigned       alg;
    kz_bira_read_t     spare_reads[$];
    kz_bira_read_t     main_reads[$];
    kz_bira_map        map;
    bit                can_repair;
    bit                can_repair_physical;
    int                second_opinion;
    kz_bira_model      model;
    kz_bira_sol_t      expected;

    // MATS+ for half of the maps keeps the streams short, and March RAW
    // gives runs of failing reads of one word
    function int unsigned pick_alg(int unsigned percent);
      if (percent < MapMatsPct) return 2;
      if (percent < MapMatsPct + MapRawPct) return 3;
      return 1;
    endfunction

    function new(kz_mem_cfg_t mem_cfg);
      cfg  = mem_cfg;
      geom = kz_bira_geom(cfg);
      gen  = new(geom);
    endfunction

    function void prepare(longint unsigned map_seed, int unsigned count_max);
      kz_bira_exhaustive search;
      kz_bira_exhaustive physical;
      seed = map_seed;
      gen.make(seed, count_max);
      order = kz_order_e'(gen.draw(2));
      alg   = pick_alg(gen.draw(100));
      kz_bira_march(geom, gen.faults, alg, order, 1'b1, spare_reads);
      kz_bira_march(geom, gen.faults, alg, order, 1'b0, main_reads);
      map = new(geom);
      map.add_spare_reads(spare_reads);
      map.add_main_reads(main_reads);
      search              = new(map, 1'b1);
      physical            = new(map, 1'b0);
      can_repair          = search.repairable();
      can_repair_physical = physical.repairable();
      second_opinion      = brute_force();
      model          = new(cfg);
      model.run(1'b1, spare_reads, 1'b1);
      model.run(1'b0, main_reads, 1'b1);
      expected = model.sol;
    endfunction

    // Every subset of the failing rows, for maps with few of them and no
    // faulty spare. Returns -1 where the map is out of its reach.
    function int brute_force();
      int unsigned rows[$];
      bit          listed[int unsigned];
      for (int j = 0; j < KZ_SPARE_MAX; j++) begin
        if (map.spare_row_bits[j] != '0 || map.spare_col_rows[j].size() != 0) return -1;
      end
      foreach (map.cells[i]) begin
        if (!listed.exists(map.cells[i].row)) rows.push_back(map.cells[i].row);
        listed[map.cells[i].row] = 1'b1;
      end
      if (rows.size() > MapBruteRowsMax) return -1;
      for (int unsigned subset = 0; subset < (1 << rows.size()); subset++) begin
        bit chosen[int unsigned];
        bit needed[int unsigned];
        if ($countones(subset) > geom.spare_rows) continue;
        foreach (rows[i]) if (subset[i]) chosen[rows[i]] = 1'b1;
        foreach (map.cells[i]) begin
          if (!chosen.exists(map.cells[i].row)) needed[map.cells[i].bit_index] = 1'b1;
        end
        if (needed.num() <= geom.spare_cols) return 1;
      end
      return 0;
    endfunction
  endclass

endpackage
