// =============================================================================
// kz_agen_check.sv : one kz_agen with its reference model and scoreboard
// =============================================================================

module kz_agen_check
  import kz_pkg::*;
#(
    parameter kz_mem_cfg_t CFG   = KZ_DEFAULT_CFG[0],
    parameter string       LABEL = "agen"
) (
    input logic clk_i,
    input logic rst_ni,

    // Stimulus, sampled at the rising edge
    input kz_op_t                           op_i,
    input kz_order_e                        order_i,
    input logic                             spare_region_i,
    input logic                             raw_i,
    input logic                             transparent_i,
    input logic        [KZ_PORT_PASS_W-1:0] port_pass_i,
    input logic                             rom_session_i,
    input logic                             testing_i,
    input int unsigned                      op_idx_i,
    input logic                             track_i,
    input logic                             check_visits_i,
    input int unsigned                      num_ops_i,

    output int unsigned passed_o,
    output int unsigned failed_o
);

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned MAX_OPS    = 2;
  localparam int unsigned MAX_WORDS  = 1 << KZ_ADDR_W;
  localparam int unsigned MAX_REPORT = 10;
  localparam int unsigned PORTS_MAX  = KZ_PORTS_MAX;

  localparam int unsigned TEST_W     = 32'(CFG.width) + 32'(CFG.spare_cols);
  localparam int unsigned COL_LOG2   = 32'(CFG.mux_log2);
  localparam int unsigned MUX        = 1 << COL_LOG2;
  localparam int unsigned DEPTH_LOG2 = 32'(CFG.depth_log2);
  localparam int unsigned SPARE_ROWS = 32'(CFG.spare_rows);
  localparam int unsigned RW_PORTS   = 32'(CFG.rw_ports);
  localparam int unsigned W_PORTS    = 32'(CFG.w_ports);
  localparam int unsigned R_PORTS    = 32'(CFG.r_ports);

  // A ROM has one read-only port and nothing else
  localparam bit          IS_ROM     = (RW_PORTS == 0) && (W_PORTS == 0) && (R_PORTS == 1);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Port rules
  // ---------------------------------------------------------------------------
  // Written from the port numbering and pass rules, independent of the kz_pkg
  // port functions
  function automatic int unsigned port_count();
    return RW_PORTS + W_PORTS + R_PORTS;
  endfunction

  function automatic int unsigned pass_count();
    if (RW_PORTS > 0) return RW_PORTS;
    return (W_PORTS > R_PORTS) ? W_PORTS : R_PORTS;
  endfunction

  function automatic bit port_writes(input int unsigned port);
    return (RW_PORTS > 0) ? (port < RW_PORTS) : (port < W_PORTS);
  endfunction

  function automatic int unsigned write_port(input int unsigned pass);
    return (RW_PORTS > 0) ? pass : pass % W_PORTS;
  endfunction

  function automatic int unsigned read_port(input int unsigned pass);
    return (RW_PORTS > 0) ? pass : W_PORTS + pass % R_PORTS;
  endfunction

  // The read-capable ports in cyclic order, starting after the read port
  function automatic int unsigned comp_port(input int unsigned pass);
    int unsigned readers[$];
    int unsigned own;
    if (RW_PORTS > 0) begin
      for (int unsigned p = 0; p < RW_PORTS; p++) readers.push_back(p);
    end else begin
      for (int unsigned p = W_PORTS; p < W_PORTS + R_PORTS; p++) readers.push_back(p);
    end
    own = read_port(pass);
    foreach (readers[i]) begin
      if (readers[i] == own) return readers[(i+1)%readers.size()];
    end
    return own;
  endfunction

  function automatic bit takes_companion();
    return (RW_PORTS == 2) || (RW_PORTS == 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  // Memories without the session's pass stay out of the session, and a
  // session holds either ROMs alone or RAMs alone
  logic                                   testing;
  kz_mem_req_t                            req;
  kz_mem_port_req_t [   PORTS_MAX-1:1]    port_req;
  kz_mem_req_t      [   PORTS_MAX-1:0]    pins;
  logic                                   read;
  logic             [   PORTS_MAX-1:0]    read_sel;
  logic             [               1:0]  pol;
  kz_bg_e                                 bg;
  logic                                   row;
  logic                                   col;
  logic                                   comp_read;
  logic             [   PORTS_MAX-1:0]    comp_sel;
  logic             [               1:0]  comp_pol;
  logic                                   comp_row;
  logic                                   comp_col;
  logic                                   first;
  kz_pass_e                               pass;
  logic                                   pass_end;

  assign testing = testing_i && (32'(port_pass_i) < pass_count()) && (rom_session_i == IS_ROM);

  kz_agen #(
      .CFG(CFG)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .op_i          (op_i),
      .order_i       (order_i),
      .spare_region_i(spare_region_i),
      .raw_i         (raw_i),
      .transparent_i (transparent_i),
      .port_pass_i   (port_pass_i),
      .testing_i     (testing),
      .req_o         (req),
      .port_req_o    (port_req),
      .read_o        (read),
      .read_port_o   (read_sel),
      .pol_o         (pol),
      .bg_o          (bg),
      .row_o         (row),
      .col_o         (col),
      .comp_read_o   (comp_read),
      .comp_port_o   (comp_sel),
      .comp_pol_o    (comp_pol),
      .comp_row_o    (comp_row),
      .comp_col_o    (comp_col),
      .first_o       (first),
      .pass_o        (pass),
      .pass_end_o    (pass_end)
  );

  always_comb begin
    pins[0] = req;
    for (int unsigned p = 1; p < PORTS_MAX; p++) begin
      pins[p]           = '0;
      pins[p].ce        = port_req[p].ce;
      pins[p].we        = port_req[p].we;
      pins[p].addr      = port_req[p].addr;
      pins[p].wdata     = port_req[p].wdata;
      pins[p].wmask     = port_req[p].wmask;
      pins[p].spare_row = port_req[p].spare_row;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Written from the addressing and background rules with integer arithmetic,
  // independent of kz_logical_addr. A ROM reads the plain word address, k up
  // and D-1-k down, whatever the order, and no background or scramble applies
  // to it.
  typedef struct {
    bit                  active;
    int unsigned         addr;
    bit                  row_bit;
    bit                  col_bit;
    bit [KZ_TDATA_W-1:0] data;
    bit [KZ_TDATA_W-1:0] mask;
  } model_t;

  function automatic int unsigned ceil_log2(input int unsigned value);
    int unsigned result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  function automatic int unsigned visit_log2(input bit spare_region);
    return spare_region ? ceil_log2(SPARE_ROWS) + COL_LOG2 : DEPTH_LOG2;
  endfunction

  function automatic model_t predict(input kz_op_t op, input int unsigned step,
                                     input kz_order_e order, input bit spare_region,
                                     input bit enabled);
    model_t      result;
    int unsigned index_log2 = visit_log2(spare_region);
    int unsigned depth = 1 << index_log2;
    int unsigned row_log2 = index_log2 - COL_LOG2;
    int unsigned rows = 1 << row_log2;
    int unsigned index;
    int unsigned row_field;
    int unsigned col_field;
    int unsigned row_phys;
    int unsigned col_phys;

    if (IS_ROM) order = KZ_ORDER_FAST_COLUMN;
    result        = '{default: '0};
    result.active = enabled && op.valid && (step < depth);
    index         = op.down ? (depth - 1 - step) : step;

    if (order == KZ_ORDER_FAST_ROW) begin
      row_field = index % rows;
      col_field = index / rows;
    end else begin
      row_field = index / MUX;
      col_field = index % MUX;
    end
    result.addr = row_field * MUX + col_field;

    if (spare_region && (row_field >= SPARE_ROWS)) begin
      result.active = 1'b0;
    end

    // Scramble, with source bits outside the field reading as zero
    if (spare_region) begin
      row_phys = row_field;
    end else begin
      row_phys = 0;
      for (int unsigned i = 0; i < row_log2; i++) begin
        int unsigned source = 32'(CFG.scramble.row_perm[i]);
        bit          value = (source < row_log2) ? bit'((row_field >> source) & 1) : 1'b0;
        row_phys |= 32'(value ^ CFG.scramble.row_inv[i]) << i;
      end
    end

    col_phys = 0;
    for (int unsigned i = 0; i < COL_LOG2; i++) begin
      int unsigned source = 32'(CFG.scramble.col_perm[i]);
      bit          value = (source < COL_LOG2) ? bit'((col_field >> source) & 1) : 1'b0;
      col_phys |= 32'(value ^ CFG.scramble.col_inv[i]) << i;
    end

    result.row_bit = IS_ROM ? 1'b0 : bit'(row_phys % 2);
    result.col_bit = (COL_LOG2 > 0 && !IS_ROM) ? bit'(col_phys % 2) : 1'b0;

    for (int unsigned b = 0; b < TEST_W; b++) begin
      int unsigned column = b * MUX + col_phys;
      int unsigned lane = b / KZ_LANE_W;
      bit          row_odd = bit'(row_phys % 2);
      bit          col_odd = bit'(column % 2);
      bit          odd_lane = bit'(lane % 2);
      bit          background;
      bit          enabled;

      case (op.bg)
        KZ_BGI_SOLID:   background = 1'b0;
        KZ_BGI_CHECKER: background = row_odd ^ col_odd;
        KZ_BGI_ROW:     background = row_odd;
        default:        background = col_odd;
      endcase

      case (op.lanes)
        KZ_LANES_EVEN: enabled = !odd_lane;
        KZ_LANES_ODD:  enabled = odd_lane;
        default:       enabled = 1'b1;
      endcase

      result.data[b] = background ^ op.pol[odd_lane];
      result.mask[b] = op.write && enabled;
    end
    return result;
  endfunction

  // Companion of one op: issued, port, logical address and background bits
  typedef struct {
    bit          issue;
    int unsigned port;
    int unsigned addr;
    bit          row_bit;
    bit          col_bit;
  } comp_model_t;

  function automatic comp_model_t predict_comp(
      input kz_op_t op, input model_t primary, input kz_order_e order, input bit spare_region,
      input bit raw, input bit transparent, input int unsigned port_pass);
    comp_model_t result;
    int unsigned own;
    model_t      next;
    result      = '{default: 0};
    result.port = comp_port(port_pass);
    own         = op.write ? write_port(port_pass) : read_port(port_pass);
    if (!primary.active || !takes_companion() || spare_region || raw || transparent
        || result.port == own) begin
      return result;
    end
    if (op.comp == KZ_COMP_SAME && !op.write) begin
      result.issue   = 1'b1;
      result.addr    = primary.addr;
      result.row_bit = primary.row_bit;
      result.col_bit = primary.col_bit;
    end else if (op.comp == KZ_COMP_NEXT && 32'(op.step) + 1 < (1 << DEPTH_LOG2)) begin
      next           = predict(op, 32'(op.step) + 1, order, 1'b0, 1'b1);
      result.issue   = 1'b1;
      result.addr    = next.addr;
      result.row_bit = next.row_bit;
      result.col_bit = next.col_bit;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected outputs, one register stage like the design
  // ---------------------------------------------------------------------------
  // Address, data and mask of a port hold while it is idle. A companion
  // clears the mask and keeps the data.
  kz_mem_req_t [PORTS_MAX-1:0]                       expect_pins;
  logic                                              expect_read;
  int unsigned                                       expect_read_port;
  logic        [          1:0]                       expect_pol;
  kz_bg_e                                            expect_bg;
  logic                                              expect_row;
  logic                                              expect_col;
  logic                                              expect_comp_read;
  int unsigned                                       expect_comp_port;
  logic        [          1:0]                       expect_comp_pol;
  logic                                              expect_comp_row;
  logic                                              expect_comp_col;
  logic                                              expect_first;
  kz_pass_e                                          expect_pass;
  logic                                              expect_pass_end;
  logic        [$clog2(MAX_OPS)-1:0]                 op_idx_q;
  int unsigned                                       primary_port_q;
  int unsigned                                       comp_port_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_pins      <= '0;
      expect_read      <= 1'b0;
      expect_read_port <= PORTS_MAX;
      expect_pol       <= '0;
      expect_bg        <= KZ_BGI_SOLID;
      expect_row       <= 1'b0;
      expect_col       <= 1'b0;
      expect_comp_read <= 1'b0;
      expect_comp_port <= PORTS_MAX;
      expect_comp_pol  <= '0;
      expect_comp_row  <= 1'b0;
      expect_comp_col  <= 1'b0;
      op_idx_q         <= '0;
      primary_port_q   <= PORTS_MAX;
      comp_port_q      <= PORTS_MAX;

      expect_first    <= 1'b0;
      expect_pass     <= KZ_PASS_PREDICT;
      expect_pass_end <= 1'b0;
    end else begin
      model_t                     model;
      comp_model_t                comp;
      int unsigned                primary;
      int unsigned                pass_index;
      kz_mem_req_t [PORTS_MAX-1:0] next_pins;
      pass_index = 32'(port_pass_i);
      model      = predict(op_i, 32'(op_i.step), order_i, spare_region_i, testing);
      comp       = predict_comp(op_i, model, order_i, spare_region_i, raw_i, transparent_i,
                                pass_index);
      primary    = op_i.write ? write_port(pass_index) : read_port(pass_index);

      next_pins  = expect_pins;
      for (int unsigned p = 0; p < PORTS_MAX; p++) begin
        next_pins[p].ce = 1'b0;
        next_pins[p].we = 1'b0;
      end
      if (model.active) begin
        next_pins[primary].ce    = 1'b1;
        next_pins[primary].we    = op_i.write;
        next_pins[primary].addr  = KZ_ADDR_W'(model.addr);
        next_pins[primary].wdata = port_writes(primary) ? model.data : '0;
        next_pins[primary].wmask = port_writes(primary) ? model.mask : '0;
        next_pins[primary].spare_row = (primary == 0 || SPARE_ROWS > 0) && spare_region_i &&
                                       !IS_ROM;
        next_pins[0].raw         = raw_i && !IS_ROM;
      end
      if (comp.issue) begin
        next_pins[comp.port].ce        = 1'b1;
        next_pins[comp.port].addr      = KZ_ADDR_W'(comp.addr);
        next_pins[comp.port].wmask     = '0;
        next_pins[comp.port].spare_row = 1'b0;
      end
      expect_pins      <= next_pins;
      expect_read      <= model.active && !op_i.write;
      expect_comp_read <= comp.issue;
      if (model.active) begin
        expect_read_port <= read_port(pass_index);
        expect_pol       <= op_i.pol;
        expect_bg        <= op_i.bg;
        expect_row       <= model.row_bit;
        expect_col       <= model.col_bit;
      end
      if (comp.issue) begin
        expect_comp_port <= comp.port;
        expect_comp_pol  <= op_i.comp_pol;
        expect_comp_row  <= comp.row_bit;
        expect_comp_col  <= comp.col_bit;
      end
      op_idx_q       <= $bits(op_idx_q)'(op_idx_i);
      primary_port_q <= model.active ? primary : PORTS_MAX;
      comp_port_q    <= comp.issue ? comp.port : PORTS_MAX;

      // The pass is kept from the last active step or pass end. A ROM takes no
      // pass end in a spare-region run, where it idles.
      expect_first    <= model.active && op_i.first;
      expect_pass_end <= testing && op_i.pass_end && !(IS_ROM && spare_region_i);
      if (model.active || (testing && op_i.pass_end && !(IS_ROM && spare_region_i))) begin
        expect_pass <= op_i.pass;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int unsigned  passed;
  int unsigned  failed;
  byte unsigned visits     [MAX_OPS][MAX_WORDS];
  byte unsigned comp_visits[MAX_OPS][MAX_WORDS];

  assign passed_o = passed;
  assign failed_o = failed;

  initial begin
    passed = 0;
    failed = 0;
    foreach (visits[j, a]) begin
      visits[j][a]      = 0;
      comp_visits[j][a] = 0;
    end
  end

  function automatic void report(input string what);
    if (failed < MAX_REPORT) begin
      $display("agen %s: %0t: %s", LABEL, $time, what);
    end
    failed++;
  endfunction

  // A port number past the last port gives no bit
  function automatic logic [PORTS_MAX-1:0] port_bit(input int unsigned port);
    logic [PORTS_MAX-1:0] one = 1;
    return one << port;
  endfunction

  // Cycle compare
  always @(negedge clk_i) begin
    for (int unsigned p = 0; p < PORTS_MAX; p++) begin
      if (pins[p] !== expect_pins[p]) begin
        report($sformatf(
               {
                 "port %0d got ce %b we %b addr %h wdata %h wmask %h sr %b raw %b, expected",
                 " ce %b we %b addr %h wdata %h wmask %h sr %b raw %b"
               },
               p,
               pins[p].ce,
               pins[p].we,
               pins[p].addr,
               pins[p].wdata,
               pins[p].wmask,
               pins[p].spare_row,
               pins[p].raw,
               expect_pins[p].ce,
               expect_pins[p].we,
               expect_pins[p].addr,
               expect_pins[p].wdata,
               expect_pins[p].wmask,
               expect_pins[p].spare_row,
               expect_pins[p].raw
               ));
      end else begin
        passed++;
      end
    end

    if (read !== expect_read || read_sel !== port_bit(
            expect_read_port
        ) || pol !== expect_pol || bg !== expect_bg || row !== expect_row ||
            col !== expect_col) begin
      report($sformatf(
             {
               "got read %b port %b pol %b bg %0d row %b col %b, expected read %b port %0d",
               " pol %b bg %0d row %b col %b"
             },
             read,
             read_sel,
             pol,
             bg,
             row,
             col,
             expect_read,
             expect_read_port,
             expect_pol,
             expect_bg,
             expect_row,
             expect_col
             ));
    end else begin
      passed++;
    end

    if (comp_read !== expect_comp_read || comp_sel !== port_bit(
            expect_comp_port
        ) || comp_pol !== expect_comp_pol || comp_row !== expect_comp_row ||
            comp_col !== expect_comp_col) begin
      report($sformatf(
             {
               "got companion %b port %b pol %b row %b col %b, expected companion %b port %0d",
               " pol %b row %b col %b"
             },
             comp_read,
             comp_sel,
             comp_pol,
             comp_row,
             comp_col,
             expect_comp_read,
             expect_comp_port,
             expect_comp_pol,
             expect_comp_row,
             expect_comp_col
             ));
    end else begin
      passed++;
    end

    if (first !== expect_first || pass !== expect_pass || pass_end !== expect_pass_end) begin
      report($sformatf(
             "got first %b pass %0d pass_end %b, expected first %b pass %0d pass_end %b",
             first,
             pass,
             pass_end,
             expect_first,
             expect_pass,
             expect_pass_end
             ));
    end else begin
      passed++;
    end

    // The op's own port counts as a visit, the companion port as a companion
    if (track_i && rst_ni) begin
      if (primary_port_q < PORTS_MAX && pins[primary_port_q].ce) begin
        visits[op_idx_q][32'(pins[primary_port_q].addr)]++;
      end
      if (comp_port_q < PORTS_MAX && pins[comp_port_q].ce) begin
        comp_visits[op_idx_q][32'(pins[comp_port_q].addr)]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Element coverage
  // ---------------------------------------------------------------------------
  // Every word of the visited region once per op and no other. A NEXT
  // companion visits every word but the element's first, a SAME companion
  // every word, and neither where the companion port is the op's own.
  kz_op_t      element_ops     [MAX_OPS];
  int unsigned element_pass;
  logic        element_comp_ok;
  kz_order_e   element_order;

  always @(posedge clk_i) begin
    if (track_i && op_i.valid) begin
      element_ops[op_idx_i] = op_i;
      element_pass          = 32'(port_pass_i);
      element_comp_ok       = !spare_region_i && !raw_i && !transparent_i && testing;
      element_order         = IS_ROM ? KZ_ORDER_FAST_COLUMN : order_i;
    end
  end

  always @(posedge clk_i) begin
    if (check_visits_i) begin
      int unsigned errors;
      int unsigned first_addr;
      errors = 0;
      for (int unsigned j = 0; j < num_ops_i; j++) begin
        kz_op_t      op;
        int unsigned own;
        bit          companion;
        op         = element_ops[j];
        own        = op.write ? write_port(element_pass) : read_port(element_pass);
        companion  = element_comp_ok && takes_companion() && comp_port(element_pass) != own;
        op.step    = '0;
        first_addr = predict(op, 0, element_order, 1'b0, 1'b1).addr;
        for (int unsigned a = 0; a < MAX_WORDS; a++) begin
          int unsigned wanted;
          int unsigned comp_wanted;
          if (!testing) begin
            wanted = 0;
          end else if (spare_region_i) begin
            wanted = ((a / MUX) < SPARE_ROWS) ? 1 : 0;
          end else begin
            wanted = (a < (1 << DEPTH_LOG2)) ? 1 : 0;
          end
          comp_wanted = 0;
          if (companion && a < (1 << DEPTH_LOG2)) begin
            if (op.comp == KZ_COMP_SAME && !op.write) comp_wanted = 1;
            if (op.comp == KZ_COMP_NEXT && a != first_addr) comp_wanted = 1;
          end
          if (32'(visits[j][a]) != wanted || 32'(comp_visits[j][a]) != comp_wanted) begin
            if (errors == 0) begin
              report($sformatf(
                     "op %0d visited word %h %0d and %0d times, expected %0d and %0d",
                     j,
                     a,
                     visits[j][a],
                     comp_visits[j][a],
                     wanted,
                     comp_wanted
                     ));
            end
            errors++;
          end
        end
      end
      if (errors == 0) begin
        passed++;
      end
      foreach (visits[j, a]) begin
        visits[j][a]      = 0;
        comp_visits[j][a] = 0;
      end
    end
  end

endmodule
