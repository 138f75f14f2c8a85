// =============================================================================
// kz_wbr.sv : wrapper boundary register of one memory
// =============================================================================

module kz_wbr
  import kz_pkg::*;
#(
    parameter kz_mem_cfg_t CFG = KZ_DEFAULT_CFG[0]
) (
    input logic clk_i,
    input logic rst_ni,
    input logic wbr_clk_i,

    // Mode levels on clk_i
    input logic functional_i,
    input logic apply_i,
    input logic extest_i,
    input logic access_i,

    // Cell controls
    input  logic parallel_i,
    input  logic shift_i,
    input  logic capture_in_i,
    input  logic capture_out_i,
    input  logic si_i,
    output logic so_o,

    // System side
    input  kz_sys_req_t                                   sys_req_i,
    input  kz_sys_req_t [KZ_PORTS_MAX-1:1]                sys_port_req_i,
    output logic        [   KZ_DATA_W-1:0]                sys_rdata_o,
    output logic        [KZ_PORTS_MAX-1:1][KZ_DATA_W-1:0] sys_port_rdata_o,

    // Test side
    input  kz_mem_req_t                                         test_req_i,
    input  kz_mem_port_req_t [KZ_PORTS_MAX-1:1]                 test_port_req_i,
    output logic             [KZ_PORTS_MAX-1:0][KZ_TDATA_W-1:0] test_rdata_o,

    // Memory pins
    output kz_mem_req_t                                         mem_req_o,
    input  logic             [  KZ_TDATA_W-1:0]                 mem_rdata_i,
    output kz_mem_port_req_t [KZ_PORTS_MAX-1:1]                 mem_port_req_o,
    input  logic             [KZ_PORTS_MAX-1:1][KZ_TDATA_W-1:0] mem_port_rdata_i,

    // Ring access refused for a port conflict, one clk_i cycle
    output logic ring_conflict_o
);

  `include "kz_assert.svh"

  // ---------------------------------------------------------------------------
  // Cell counts
  // ---------------------------------------------------------------------------
  // Port 0 keeps the segment of a single-port memory, also in a ROM, whose
  // we, wdata, wmask, spare and raw cells never reach the pins. Every further port
  // follows with CE, WE if it writes, the address, data and mask if it
  // writes and spare_row if the memory has spare rows, then its read data if
  // it reads.
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned WIDTH      = 32'(CFG.width);
  localparam int unsigned TEST_W     = 32'(CFG.width) + 32'(CFG.spare_cols);
  localparam int unsigned ADDR_BITS  = 32'(CFG.depth_log2);
  localparam int unsigned PORTS      = kz_port_count(CFG);
  localparam logic        SPARE_ROWS = CFG.spare_rows != '0;
  localparam int unsigned MAX_IN     = 4 + ADDR_BITS + 2 * TEST_W;
  localparam logic        ROM        = kz_is_rom(CFG);
  // verilog_format: on

  function automatic logic write_cells(input int unsigned port);
    return (port == 0) || kz_port_writes(CFG, port);
  endfunction

  function automatic logic port_spare(input int unsigned port);
    return (port == 0) || SPARE_ROWS;
  endfunction

  function automatic int unsigned in_cells(input int unsigned port);
    int unsigned cells;
    cells = 1 + ADDR_BITS + (port_spare(port) ? 1 : 0) + ((port == 0) ? 1 : 0);
    if (write_cells(port)) cells += 1 + 2 * TEST_W;
    return cells;
  endfunction

  function automatic int unsigned out_cells(input int unsigned port);
    return ((port == 0) || kz_port_reads(CFG, port)) ? TEST_W : 0;
  endfunction

  function automatic int unsigned port_offset(input int unsigned port);
    int unsigned offset = 0;
    for (int unsigned p = 0; p < port; p++) offset += in_cells(p) + out_cells(p);
    return offset;
  endfunction

  localparam int unsigned LENGTH = port_offset(PORTS);

  // Input cell order of one port, cell 0 first
  function automatic logic [MAX_IN-1:0] pack(input kz_mem_req_t req, input int unsigned port);
    logic        [MAX_IN-1:0] cells;
    int unsigned              k;
    cells    = '0;
    cells[0] = req.ce;
    k        = 1;
    if (write_cells(port)) begin
      cells[k] = req.we;
      k++;
    end
    for (int unsigned i = 0; i < ADDR_BITS; i++) begin
      cells[k] = req.addr[i];
      k++;
    end
    if (write_cells(port)) begin
      for (int unsigned b = 0; b < TEST_W; b++) begin
        cells[k] = req.wdata[b];
        k++;
      end
      for (int unsigned b = 0; b < TEST_W; b++) begin
        cells[k] = req.wmask[b];
        k++;
      end
    end
    if (port_spare(port)) begin
      cells[k] = req.spare_row;
      k++;
    end
    if (port == 0) begin
      cells[k] = req.raw;
    end
    return cells;
  endfunction

  function automatic kz_mem_req_t unpack(input logic [MAX_IN-1:0] cells, input int unsigned port);
    kz_mem_req_t req;
    int unsigned k;
    req    = '0;
    req.ce = cells[0];
    k      = 1;
    if (write_cells(port)) begin
      req.we = cells[k];
      k++;
    end
    for (int unsigned i = 0; i < ADDR_BITS; i++) begin
      req.addr[i] = cells[k];
      k++;
    end
    if (write_cells(port)) begin
      for (int unsigned b = 0; b < TEST_W; b++) begin
        req.wdata[b] = cells[k];
        k++;
      end
      for (int unsigned b = 0; b < TEST_W; b++) begin
        req.wmask[b] = cells[k];
        k++;
      end
    end
    if (port_spare(port)) begin
      req.spare_row = cells[k];
      k++;
    end
    if (port == 0) begin
      req.raw = cells[k];
    end
    return req;
  endfunction

  // ---------------------------------------------------------------------------
  // Terminals of every port
  // ---------------------------------------------------------------------------
  // The system side has no spare-column bits, no spare_row and no raw pin, so
  // those cells see a constant zero in functional mode. Entries of ports the
  // memory lacks have no cells to feed.
  /* verilator lint_off UNUSEDSIGNAL */
  kz_sys_req_t [KZ_PORTS_MAX-1:0]                 sys_in;
  kz_mem_req_t [KZ_PORTS_MAX-1:0]                 sys_req;
  kz_mem_req_t [KZ_PORTS_MAX-1:0]                 test_req;
  logic        [KZ_PORTS_MAX-1:0][KZ_TDATA_W-1:0] mem_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    sys_in[0]    = sys_req_i;
    test_req[0]  = test_req_i;
    mem_rdata[0] = mem_rdata_i;
    for (int unsigned p = 1; p < KZ_PORTS_MAX; p++) begin
      sys_in[p]    = sys_port_req_i[p];
      test_req[p]  = '{
          ce: test_port_req_i[p].ce,
          we: test_port_req_i[p].we,
          addr: test_port_req_i[p].addr,
          wdata: test_port_req_i[p].wdata,
          wmask: test_port_req_i[p].wmask,
          spare_row: test_port_req_i[p].spare_row,
          raw: 1'b0
      };
      mem_rdata[p] = mem_port_rdata_i[p];
    end

    for (int unsigned p = 0; p < KZ_PORTS_MAX; p++) begin
      sys_req[p]    = '0;
      sys_req[p].ce = sys_in[p].ce;
      for (int unsigned i = 0; i < ADDR_BITS; i++) sys_req[p].addr[i] = sys_in[p].addr[i];
      if (!ROM) begin
        sys_req[p].we = sys_in[p].we;
        for (int unsigned b = 0; b < WIDTH; b++) begin
          sys_req[p].wdata[b] = sys_in[p].wdata[b];
          sys_req[p].wmask[b] = sys_in[p].wmask[b];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cells and serial chain
  // ---------------------------------------------------------------------------
  // chain[k] is the cell at segment bit k. Shifting moves every cell one
  // place toward so_o, and si_i enters the last cell of the last port.
  logic        [      LENGTH:0]                 chain;
  kz_mem_req_t [KZ_PORTS_MAX-1:0]                 cell_req;
  kz_mem_req_t [KZ_PORTS_MAX-1:0]                 cell_state;
  logic        [KZ_PORTS_MAX-1:0][KZ_TDATA_W-1:0] out_q;

  assign chain[LENGTH] = si_i;

  for (genvar p = 0; p < KZ_PORTS_MAX; p++) begin : g_port
    if (p < PORTS) begin : g_cells
      // verilog_format: off  Verible does not align localparam values
      localparam int unsigned OFFSET  = port_offset(p);
      localparam int unsigned NUM_IN  = in_cells(p);
      localparam int unsigned NUM_OUT = out_cells(p);
      // verilog_format: on

      logic [NUM_IN-1:0] in_cfi;
      logic [NUM_IN-1:0] in_parallel;
      logic [NUM_IN-1:0] in_cfo;

      assign in_cfi      = NUM_IN'(pack(sys_req[p], p));
      assign in_parallel = NUM_IN'(pack(test_req[p], p));

      for (genvar i = 0; i < NUM_IN; i++) begin : g_in
        kz_wbr_in_cell u_cell (
            .clk_i           (wbr_clk_i),
            .rst_ni          (rst_ni),
            .parallel_shift_i(parallel_i),
            .serial_shift_i  (shift_i),
            .capture_i       (capture_in_i),
            .test_mode_i     (!functional_i),
            .cfi_i           (in_cfi[i]),
            .parallel_i      (in_parallel[i]),
            .cti_i           (chain[OFFSET+i+1]),
            .cfo_o           (in_cfo[i]),
            .cto_o           (chain[OFFSET+i])
        );
      end

      assign cell_req[p]   = unpack(MAX_IN'(in_cfo), p);
      assign cell_state[p] = unpack(MAX_IN'(chain[OFFSET+:NUM_IN]), p);

      for (genvar b = 0; b < NUM_OUT; b++) begin : g_out
        kz_wbr_out_cell u_cell (
            .clk_i           (wbr_clk_i),
            .rst_ni          (rst_ni),
            .parallel_shift_i(parallel_i),
            .serial_shift_i  (shift_i),
            .capture_i       (capture_out_i),
            .cfi_i           (mem_rdata[p][b]),
            .cti_i           (chain[OFFSET+NUM_IN+b+1]),
            .cto_o           (chain[OFFSET+NUM_IN+b])
        );

        assign out_q[p][b] = chain[OFFSET+NUM_IN+b];
      end

      if (NUM_OUT < KZ_TDATA_W) begin : g_out_unused
        assign out_q[p][KZ_TDATA_W-1:NUM_OUT] = '0;
      end
    end else begin : g_absent
      assign cell_req[p]   = '0;
      assign cell_state[p] = '0;
      assign out_q[p]      = '0;
    end
  end

  assign so_o = chain[0];

  // ---------------------------------------------------------------------------
  // Ring conflict
  // ---------------------------------------------------------------------------
  // A write-enabled port and another enabled port on one word would hit a
  // macro without conflict handling, so such a ring access is dropped. The
  // spare_row cells only count where the memory has spare rows.
  //
  // conflict_q samples the cells on clk_i while ring test clocks them by
  // WRCK. The cells are still for several clk_i cycles before an access
  // pulse, because the update behind it first passes a synchronizer, so the
  // sample that the pulse uses is settled. Registering the check keeps it
  // off the CE path to the memory.
  logic conflict;
  logic conflict_q;
  logic ring_conflict_q;

  always_comb begin
    conflict = 1'b0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned q = 0; q < PORTS; q++) begin
        if (p != q && cell_state[p].ce && cell_state[p].we && cell_state[q].ce
            && (cell_state[p].addr == cell_state[q].addr)
            && (!SPARE_ROWS || (cell_state[p].spare_row == cell_state[q].spare_row))) begin
          conflict = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conflict_q      <= 1'b0;
      ring_conflict_q <= 1'b0;
    end else begin
      conflict_q      <= conflict;
      ring_conflict_q <= access_i && conflict_q;
    end
  end

  assign ring_conflict_o = ring_conflict_q;

  // ---------------------------------------------------------------------------
  // Memory pins
  // ---------------------------------------------------------------------------
  // CE and WE from the cells pass only while functional_i, apply_i or a
  // conflict-free access_i is high. All three levels contain ready_i, so a
  // reset turns CE and WE off without a clock edge. A ROM takes only CE and
  // the address from its cells.
  logic                           drive;
  kz_mem_req_t [KZ_PORTS_MAX-1:0] pins;

  assign drive = functional_i || apply_i || (access_i && !conflict_q);

  always_comb begin
    for (int unsigned p = 0; p < KZ_PORTS_MAX; p++) begin
      pins[p]    = cell_req[p];
      pins[p].ce = cell_req[p].ce && drive;
      pins[p].we = cell_req[p].we && drive;
    end
    if (ROM) begin
      pins[0]      = '0;
      pins[0].ce   = cell_req[0].ce && drive;
      pins[0].addr = cell_req[0].addr;
    end
  end

  assign mem_req_o = pins[0];

  for (genvar p = 1; p < KZ_PORTS_MAX; p++) begin : g_pins
    assign mem_port_req_o[p] = '{
            ce: pins[p].ce,
            we: pins[p].we,
            addr: pins[p].addr,
            wdata: pins[p].wdata,
            wmask: pins[p].wmask,
            spare_row: pins[p].spare_row
        };
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic [KZ_PORTS_MAX-1:0][KZ_DATA_W-1:0] sys_rdata;

  always_comb begin
    sys_rdata = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (kz_port_reads(CFG, p)) begin
        for (int unsigned b = 0; b < WIDTH; b++) begin
          sys_rdata[p][b] = (functional_i && mem_rdata[p][b]) || (extest_i && out_q[p][b]);
        end
      end
    end
  end

  assign sys_rdata_o  = sys_rdata[0];
  assign test_rdata_o = out_q;

  for (genvar p = 1; p < KZ_PORTS_MAX; p++) begin : g_rdata
    assign sys_port_rdata_o[p] = sys_rdata[p];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [KZ_PORTS_MAX-1:0] sys_ce;
  logic [KZ_PORTS_MAX-1:0] pin_ce;
  logic [KZ_PORTS_MAX-1:0] sys_we;
  logic [KZ_PORTS_MAX-1:0] pin_we;

  always_comb begin
    for (int unsigned p = 0; p < KZ_PORTS_MAX; p++) begin
      sys_ce[p] = (p < PORTS) && sys_req[p].ce;
      sys_we[p] = (p < PORTS) && kz_port_writes(CFG, p) && sys_req[p].we;
      pin_ce[p] = pins[p].ce;
      pin_we[p] = pins[p].we;
    end
  end

  `KZ_ASSERT_NEVER(a_functional_and_apply, functional_i && apply_i, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_access_mode, access_i && (functional_i || apply_i || extest_i), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_extest_mode, extest_i && (functional_i || apply_i), clk_i, rst_ni)
  `KZ_ASSERT(a_functional_ce, !functional_i || (pin_ce == sys_ce), clk_i, rst_ni)
  `KZ_ASSERT(a_functional_we, !functional_i || (pin_we == sys_we), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_conflict_access, access_i && conflict_q && (pin_ce != '0), clk_i, rst_ni)

  // A ROM drives no pin but CE and the address
  logic rom_other_pins;

  assign rom_other_pins = mem_req_o.we || mem_req_o.spare_row || mem_req_o.raw ||
                          (mem_req_o.wdata != '0) || (mem_req_o.wmask != '0);

  `KZ_ASSERT_NEVER(a_rom_pins, ROM && rom_other_pins, clk_i, rst_ni)

endmodule
