// =============================================================================
// kz_agen.sv : per-memory address and data generation
// =============================================================================

module kz_agen
  import kz_pkg::*;
#(
    parameter kz_mem_cfg_t CFG = KZ_DEFAULT_CFG[0]
) (
    input logic clk_i,
    input logic rst_ni,

    input kz_op_t                         op_i,
    input kz_order_e                      order_i,
    input logic                           spare_region_i,
    input logic                           raw_i,
    input logic                           transparent_i,
    input logic      [KZ_PORT_PASS_W-1:0] port_pass_i,
    input logic                           testing_i,

    // Memory requests (S3)
    output kz_mem_req_t                         req_o,
    output kz_mem_port_req_t [KZ_PORTS_MAX-1:1] port_req_o,

    // Primary read descriptor (S3)
    output logic                      read_o,
    output logic   [KZ_PORTS_MAX-1:0] read_port_o,
    output logic   [             1:0] pol_o,
    output kz_bg_e                    bg_o,
    output logic                      row_o,
    output logic                      col_o,

    // Companion read descriptor (S3)
    output logic                    comp_read_o,
    output logic [KZ_PORTS_MAX-1:0] comp_port_o,
    output logic [             1:0] comp_pol_o,
    output logic                    comp_row_o,
    output logic                    comp_col_o,

    // Transparent-run markers (S3)
    output logic     first_o,
    output kz_pass_e pass_o,
    output logic     pass_end_o
);

  `include "kz_assert.svh"

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned TEST_W     = 32'(CFG.width) + 32'(CFG.spare_cols);
  localparam int unsigned MUX_LOG2   = 32'(CFG.mux_log2);
  localparam int unsigned MAIN_LOG2  = 32'(CFG.depth_log2);
  localparam int unsigned SPARE_LOG2 = 32'(kz_visit_log2(CFG, 1'b1));
  localparam int unsigned ROW_LOG2   = MAIN_LOG2 - MUX_LOG2;
  localparam int unsigned LANE_LOG2  = $clog2(KZ_LANE_W);

  localparam logic [KZ_STEP_W-1:0] MAIN_MASK  = KZ_STEP_W'((32'd1 << MAIN_LOG2) - 32'd1);
  localparam logic [KZ_STEP_W-1:0] SPARE_MASK = KZ_STEP_W'((32'd1 << SPARE_LOG2) - 32'd1);
  // verilog_format: on

  localparam logic [KZ_SPARE_MAX-1:0] SPARE_ROWS = KZ_SPARE_MAX'((32'd1 << CFG.spare_rows) - 32'd1);

  // A ROM takes part only in ROM sessions, where it reads the plain word
  // address in fast-column order. Its compare uses no background, so its
  // scramble is never applied.
  localparam logic IS_ROM = kz_is_rom(CFG);

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned ROW_SOURCE = 32'(CFG.scramble.row_perm[0]);
  localparam int unsigned COL_SOURCE = 32'(CFG.scramble.col_perm[0]);
  localparam logic ROW_INVERT        = CFG.scramble.row_inv[0];
  localparam logic COL_INVERT        = CFG.scramble.col_inv[0];
  // verilog_format: on

  `KZ_ASSERT_INIT(a_depth_range, MAIN_LOG2 >= MUX_LOG2 + 1 && MAIN_LOG2 <= KZ_ADDR_W)
  `KZ_ASSERT_INIT(a_test_width, TEST_W <= KZ_TDATA_W)

  // ---------------------------------------------------------------------------
  // Pass table
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned PORTS      = kz_port_count(CFG);
  localparam int unsigned PASSES     = kz_port_passes(CFG);
  localparam int unsigned NUM_PASSES = 1 << KZ_PORT_PASS_W;
  localparam logic        COMPANIONS = kz_takes_companion(CFG);
  // verilog_format: on

  typedef logic [KZ_PORTS_MAX-1:0] port_set_t;

  typedef enum int unsigned {
    WRITE_PORT,
    READ_PORT,
    COMP_PORT
  } port_role_e;

  // A pass number the memory lacks takes the ports of pass 0
  function automatic port_set_t [NUM_PASSES-1:0] pass_ports(input port_role_e role);
    port_set_t   [NUM_PASSES-1:0] ports;
    int unsigned                  pass;
    logic        [ KZ_PORT_W-1:0] port;
    for (int unsigned j = 0; j < NUM_PASSES; j++) begin
      pass = (j < PASSES) ? j : 0;
      unique case (role)
        WRITE_PORT: port = kz_pass_write_port(CFG, pass);
        READ_PORT:  port = kz_pass_read_port(CFG, pass);
        default:    port = kz_pass_comp_port(CFG, pass);
      endcase
      ports[j] = port_set_t'(1) << port;
    end
    return ports;
  endfunction

  // verilog_format: off  Verible does not align localparam values
  localparam port_set_t [NUM_PASSES-1:0] WRITE_PORTS = pass_ports(WRITE_PORT);
  localparam port_set_t [NUM_PASSES-1:0] READ_PORTS  = pass_ports(READ_PORT);
  localparam port_set_t [NUM_PASSES-1:0] COMP_PORTS  = pass_ports(COMP_PORT);
  // verilog_format: on

  // A companion rides only on a port other than the op's own
  function automatic logic [NUM_PASSES-1:0] comp_beside(input port_role_e role);
    logic [NUM_PASSES-1:0] allowed;
    for (int unsigned j = 0; j < NUM_PASSES; j++) begin
      allowed[j] = COMPANIONS &&
          (COMP_PORTS[j] != ((role == WRITE_PORT) ? WRITE_PORTS[j] : READ_PORTS[j]));
    end
    return allowed;
  endfunction

  // verilog_format: off  Verible does not align localparam values
  localparam logic [NUM_PASSES-1:0] COMP_BESIDE_WRITE = comp_beside(WRITE_PORT);
  localparam logic [NUM_PASSES-1:0] COMP_BESIDE_READ  = comp_beside(READ_PORT);
  // verilog_format: on

  `KZ_ASSERT_INIT(a_ports_legal, kz_ports_legal(CFG))

  port_set_t write_port;
  port_set_t read_port;
  port_set_t comp_port;

  assign write_port = WRITE_PORTS[port_pass_i];
  assign read_port  = READ_PORTS[port_pass_i];
  assign comp_port  = COMP_PORTS[port_pass_i];

  // ---------------------------------------------------------------------------
  // Address and activity
  // ---------------------------------------------------------------------------
  kz_order_e                 order;
  logic [     KZ_ADDR_W-1:0] logical;
  logic [      KZ_ROW_W-1:0] row_field;
  logic [      KZ_COL_W-1:0] col_field;
  logic [KZ_SPARE_IDX_W-1:0] spare_index;
  logic                      in_range;
  logic                      spare_ok;
  logic                      active;
  logic                      pass_end;
  logic                      row_bit;
  logic                      col_bit;

  assign order   = IS_ROM ? KZ_ORDER_FAST_COLUMN : order_i;
  assign logical = kz_logical_addr(CFG, spare_region_i, order, op_i.down, op_i.step);

  assign in_range = spare_region_i ? ((op_i.step & ~SPARE_MASK) == '0)
                                   : ((op_i.step & ~MAIN_MASK) == '0);

  assign spare_index = logical[MUX_LOG2+:KZ_SPARE_IDX_W];
  assign spare_ok = !spare_region_i || SPARE_ROWS[spare_index];
  assign active = testing_i && op_i.valid && in_range && spare_ok;
  // A ROM idles through a spare-region run, so no marker reaches its compare
  assign pass_end = testing_i && op_i.pass_end && !(IS_ROM && spare_region_i);

  // A permutation entry that points past the memory's own row or column bits
  // reads a zero from the extended field instead of a neighbouring field.
  assign row_field = KZ_ROW_W'(logical >> MUX_LOG2) & KZ_ROW_W'((32'd1 << ROW_LOG2) - 32'd1);
  assign col_field = KZ_COL_W'(logical & KZ_ADDR_W'((32'd1 << MUX_LOG2) - 32'd1));

  // Only bit 0 of the physical row and column select reaches the backgrounds
  assign row_bit = IS_ROM ? 1'b0 : spare_region_i ? spare_index[0]
                                                  : row_field[ROW_SOURCE] ^ ROW_INVERT;
  assign col_bit = (IS_ROM || MUX_LOG2 == 0) ? 1'b0 : col_field[COL_SOURCE] ^ COL_INVERT;

  // ---------------------------------------------------------------------------
  // Companion address
  // ---------------------------------------------------------------------------
  // Companions never run in raw, spare-region or transparent runs, so the
  // second mapping covers the main array only. A write never takes a SAME
  // companion, and NEXT stops at the memory's own last step, so the two
  // accesses of one op never meet on one word.
  logic                 comp_issue;
  logic [KZ_ADDR_W-1:0] comp_addr;
  logic                 comp_row_bit;
  logic                 comp_col_bit;

  if (COMPANIONS) begin : g_companion
    logic [KZ_ADDR_W-1:0] next_logical;
    logic [ KZ_ROW_W-1:0] next_row_field;
    logic [ KZ_COL_W-1:0] next_col_field;
    logic                 next_row_bit;
    logic                 next_col_bit;
    logic                 last_step;
    logic                 allowed;
    logic                 wanted;

    assign next_logical = kz_logical_addr(CFG, 1'b0, order_i, op_i.down,
                                          op_i.step + KZ_STEP_W'(1));

    assign next_row_field = KZ_ROW_W'(next_logical >> MUX_LOG2)
                          & KZ_ROW_W'((32'd1 << ROW_LOG2) - 32'd1);
    assign next_col_field = KZ_COL_W'(next_logical & KZ_ADDR_W'((32'd1 << MUX_LOG2) - 32'd1));
    assign next_row_bit   = next_row_field[ROW_SOURCE] ^ ROW_INVERT;
    assign next_col_bit   = (MUX_LOG2 == 0) ? 1'b0 : next_col_field[COL_SOURCE] ^ COL_INVERT;

    assign last_step = (op_i.step & MAIN_MASK) == MAIN_MASK;
    assign allowed   = op_i.write ? COMP_BESIDE_WRITE[port_pass_i] : COMP_BESIDE_READ[port_pass_i];
    assign wanted    = ((op_i.comp == KZ_COMP_NEXT) && !last_step)
                    || ((op_i.comp == KZ_COMP_SAME) && !op_i.write);

    assign comp_issue = active && allowed && wanted && !spare_region_i && !raw_i && !transparent_i;

    assign comp_addr    = (op_i.comp == KZ_COMP_NEXT) ? next_logical : logical;
    assign comp_row_bit = (op_i.comp == KZ_COMP_NEXT) ? next_row_bit : row_bit;
    assign comp_col_bit = (op_i.comp == KZ_COMP_NEXT) ? next_col_bit : col_bit;
  end else begin : g_no_companion
    assign comp_issue   = 1'b0;
    assign comp_addr    = '0;
    assign comp_row_bit = 1'b0;
    assign comp_col_bit = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Data and byte-lane mask
  // ---------------------------------------------------------------------------
  logic [KZ_TDATA_W-1:0] data;
  logic [KZ_TDATA_W-1:0] mask;
  logic                  even_lanes;
  logic                  odd_lanes;

  kz_pattern #(
      .CFG(CFG)
  ) u_pattern (
      .bg_i  (op_i.bg),
      .pol_i (op_i.pol),
      .row_i (row_bit),
      .col_i (col_bit),
      .data_o(data)
  );

  assign even_lanes = op_i.write && (op_i.lanes != KZ_LANES_ODD);
  assign odd_lanes  = op_i.write && (op_i.lanes != KZ_LANES_EVEN);

  always_comb begin
    mask = '0;
    for (int unsigned b = 0; b < TEST_W; b++) begin
      mask[b] = b[LANE_LOG2] ? odd_lanes : even_lanes;
    end
  end

  // ---------------------------------------------------------------------------
  // Port requests
  // ---------------------------------------------------------------------------
  // Address, data and descriptor load only on an active step, so idle ports
  // and the steps past a short memory's end leave the pins still. A port
  // that cannot write keeps WE, data and mask at zero, and raw lives on
  // port 0 only.
  port_set_t                      primary;
  port_set_t                      companion;
  kz_mem_req_t [KZ_PORTS_MAX-1:0] port_d;
  kz_mem_req_t [KZ_PORTS_MAX-1:0] port_q;

  assign primary   = active ? (op_i.write ? write_port : read_port) : '0;
  assign companion = comp_issue ? comp_port : '0;

  always_comb begin
    port_d = port_q;
    for (int unsigned p = 0; p < KZ_PORTS_MAX; p++) begin
      port_d[p].ce = primary[p] || companion[p];
      port_d[p].we = primary[p] && op_i.write;
      if (primary[p]) begin
        port_d[p].addr      = logical;
        port_d[p].wdata     = data;
        port_d[p].wmask     = mask;
        port_d[p].spare_row = spare_region_i;
      end else if (companion[p]) begin
        port_d[p].addr      = comp_addr;
        port_d[p].wmask     = '0;
        port_d[p].spare_row = 1'b0;
      end

      if (!kz_port_writes(CFG, p)) begin
        port_d[p].we    = 1'b0;
        port_d[p].wdata = '0;
        port_d[p].wmask = '0;
      end
      if (p != 0) begin
        port_d[p].raw = 1'b0;
        if (CFG.spare_rows == '0) port_d[p].spare_row = 1'b0;
      end
      if (p >= PORTS) port_d[p] = '0;
    end

    if (active) begin
      port_d[0].raw = raw_i;
    end

    // A ROM drives raw and spare_row low in every run
    if (IS_ROM) begin
      port_d[0].raw       = 1'b0;
      port_d[0].spare_row = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Output register (S3)
  // ---------------------------------------------------------------------------
  logic              read_q;
  port_set_t         read_port_q;
  logic        [1:0] pol_q;
  kz_bg_e            bg_q;
  logic              row_q;
  logic              col_q;
  logic              comp_read_q;
  port_set_t         comp_port_q;
  logic        [1:0] comp_pol_q;
  logic              comp_row_q;
  logic              comp_col_q;
  logic              first_q;
  kz_pass_e          pass_q;
  logic              pass_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_q      <= '0;
      read_q      <= 1'b0;
      read_port_q <= '0;
      pol_q       <= '0;
      bg_q        <= KZ_BGI_SOLID;
      row_q       <= 1'b0;
      col_q       <= 1'b0;

      comp_read_q <= 1'b0;
      comp_port_q <= '0;
      comp_pol_q  <= '0;
      comp_row_q  <= 1'b0;
      comp_col_q  <= 1'b0;

      first_q    <= 1'b0;
      pass_q     <= KZ_PASS_PREDICT;
      pass_end_q <= 1'b0;
    end else begin
      port_q      <= port_d;
      read_q      <= active && !op_i.write;
      comp_read_q <= comp_issue;

      first_q    <= active && op_i.first;
      pass_end_q <= pass_end;
      if (active || pass_end) begin
        pass_q <= op_i.pass;
      end

      if (active) begin
        read_port_q <= read_port;
        pol_q       <= op_i.pol;
        bg_q        <= op_i.bg;
        row_q       <= row_bit;
        col_q       <= col_bit;
      end

      if (comp_issue) begin
        comp_port_q <= comp_port;
        comp_pol_q  <= op_i.comp_pol;
        comp_row_q  <= comp_row_bit;
        comp_col_q  <= comp_col_bit;
      end
    end
  end

  assign req_o = port_q[0];

  for (genvar p = 1; p < KZ_PORTS_MAX; p++) begin : g_port_out
    assign port_req_o[p] = '{
            ce: port_q[p].ce,
            we: port_q[p].we,
            addr: port_q[p].addr,
            wdata: port_q[p].wdata,
            wmask: port_q[p].wmask,
            spare_row: port_q[p].spare_row
        };
  end

  assign read_o      = read_q;
  assign read_port_o = read_port_q;
  assign pol_o       = pol_q;
  assign bg_o        = bg_q;
  assign row_o       = row_q;
  assign col_o       = col_q;

  assign comp_read_o = comp_read_q;
  assign comp_port_o = comp_port_q;
  assign comp_pol_o  = comp_pol_q;
  assign comp_row_o  = comp_row_q;
  assign comp_col_o  = comp_col_q;

  assign first_o    = first_q;
  assign pass_o     = pass_q;
  assign pass_end_o = pass_end_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic      comp_asked;
  port_set_t port_ce;
  port_set_t port_we;
  logic      port_clash;

  assign comp_asked = testing_i && op_i.valid && (op_i.comp != KZ_COMP_NONE);

  always_comb begin
    port_clash = 1'b0;
    for (int unsigned p = 0; p < KZ_PORTS_MAX; p++) begin
      port_ce[p] = port_q[p].ce;
      port_we[p] = port_q[p].we;
      for (int unsigned q = 0; q < KZ_PORTS_MAX; q++) begin
        if (p != q && port_q[p].we && port_q[q].ce && (port_q[p].addr == port_q[q].addr)) begin
          port_clash = 1'b1;
        end
      end
    end
  end

  `KZ_ASSERT_KNOWN(a_ce_known, port_ce, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_read_and_write, read_q && (port_we != '0), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_we_without_ce, (port_we & ~port_ce) != '0, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_two_writes, !$onehot0(port_we), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_port_clash, port_clash, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_comp_own_port, (primary & companion) != '0, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_pass_range, active && (32'(port_pass_i) >= PASSES), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_comp_transparent, comp_asked && transparent_i, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_comp_raw, comp_asked && raw_i, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_comp_spare_region, comp_asked && spare_region_i, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_same_beside_write, comp_asked && op_i.write && (op_i.comp == KZ_COMP_SAME),
                   clk_i, rst_ni)

  // A ROM only reads, at step k going up and at D-1-k going down
  if (IS_ROM) begin : g_rom_check
    logic [KZ_ADDR_W-1:0] plain;

    assign plain = KZ_ADDR_W'(op_i.down ? MAIN_MASK - op_i.step : op_i.step);

    `KZ_ASSERT_NEVER(a_rom_write, active && op_i.write, clk_i, rst_ni)
    `KZ_ASSERT_NEVER(a_rom_companion, comp_issue, clk_i, rst_ni)
    `KZ_ASSERT(a_rom_plain, !active || spare_region_i || (logical == plain), clk_i, rst_ni)
    `KZ_ASSERT_NEVER(a_rom_spare, active && spare_region_i, clk_i, rst_ni)
    `KZ_ASSERT_NEVER(a_rom_pins,
                     port_q[0].we || port_q[0].raw || port_q[0].spare_row ||
                     (port_q[0].wmask != '0) || (port_q[0].wdata != '0),
                     clk_i, rst_ni)
  end

  for (genvar p = 0; p < KZ_PORTS_MAX; p++) begin : g_port_check
    `KZ_ASSERT_NEVER(a_step_past_depth, port_q[p].ce && ((port_q[p].addr & ~MAIN_MASK) != '0),
                     clk_i, rst_ni)
  end

endmodule
