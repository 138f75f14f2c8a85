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
    input  kz_sys_req_t                 sys_req_i,
    output logic        [KZ_DATA_W-1:0] sys_rdata_o,

    // Test side
    input  kz_mem_req_t                  test_req_i,
    output logic        [KZ_TDATA_W-1:0] test_rdata_o,

    // Memory pins
    output kz_mem_req_t                  mem_req_o,
    input  logic        [KZ_TDATA_W-1:0] mem_rdata_i
);

  `include "kz_assert.svh"

  // ---------------------------------------------------------------------------
  // Cell positions
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned WIDTH        = 32'(CFG.width);
  localparam int unsigned TEST_W       = 32'(CFG.width) + 32'(CFG.spare_cols);
  localparam int unsigned ADDR_BITS    = 32'(CFG.depth_log2);
  localparam int unsigned IN_CE        = 0;
  localparam int unsigned IN_WE        = 1;
  localparam int unsigned IN_ADDR      = 2;
  localparam int unsigned IN_WDATA     = IN_ADDR + ADDR_BITS;
  localparam int unsigned IN_WMASK     = IN_WDATA + TEST_W;
  localparam int unsigned IN_SPARE_ROW = IN_WMASK + TEST_W;
  localparam int unsigned IN_RAW       = IN_SPARE_ROW + 1;
  localparam int unsigned NUM_IN       = IN_RAW + 1;
  localparam int unsigned NUM_OUT      = TEST_W;
  localparam int unsigned LENGTH       = NUM_IN + NUM_OUT;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Input terminals
  // ---------------------------------------------------------------------------
  // The system side has no spare-column bits, no spare_row and no raw pin, so
  // those cells see a constant zero in functional mode.
  logic [NUM_IN-1:0] in_cfi;
  logic [NUM_IN-1:0] in_parallel;
  logic [NUM_IN-1:0] in_cfo;

  always_comb begin
    in_cfi             = '0;
    in_parallel        = '0;

    in_cfi[IN_CE]      = sys_req_i.ce;
    in_cfi[IN_WE]      = sys_req_i.we;
    in_parallel[IN_CE] = test_req_i.ce;
    in_parallel[IN_WE] = test_req_i.we;

    for (int unsigned i = 0; i < ADDR_BITS; i++) begin
      in_cfi[IN_ADDR+i]      = sys_req_i.addr[i];
      in_parallel[IN_ADDR+i] = test_req_i.addr[i];
    end

    for (int unsigned b = 0; b < WIDTH; b++) begin
      in_cfi[IN_WDATA+b] = sys_req_i.wdata[b];
      in_cfi[IN_WMASK+b] = sys_req_i.wmask[b];
    end

    for (int unsigned b = 0; b < TEST_W; b++) begin
      in_parallel[IN_WDATA+b] = test_req_i.wdata[b];
      in_parallel[IN_WMASK+b] = test_req_i.wmask[b];
    end

    in_parallel[IN_SPARE_ROW] = test_req_i.spare_row;
    in_parallel[IN_RAW]       = test_req_i.raw;
  end

  // ---------------------------------------------------------------------------
  // Cells and serial chain
  // ---------------------------------------------------------------------------
  // chain[k] is the cell at segment bit k. Shifting moves every cell one
  // place toward so_o, and si_i enters the last output cell.
  logic [   LENGTH:0] chain;
  logic [NUM_OUT-1:0] out_q;

  assign chain[LENGTH] = si_i;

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
        .cti_i           (chain[i+1]),
        .cfo_o           (in_cfo[i]),
        .cto_o           (chain[i])
    );
  end

  for (genvar b = 0; b < NUM_OUT; b++) begin : g_out
    kz_wbr_out_cell u_cell (
        .clk_i           (wbr_clk_i),
        .rst_ni          (rst_ni),
        .parallel_shift_i(parallel_i),
        .serial_shift_i  (shift_i),
        .capture_i       (capture_out_i),
        .cfi_i           (mem_rdata_i[b]),
        .cti_i           (chain[NUM_IN+b+1]),
        .cto_o           (chain[NUM_IN+b])
    );

    assign out_q[b] = chain[NUM_IN+b];
  end

  assign so_o = chain[0];

  // ---------------------------------------------------------------------------
  // Memory pins
  // ---------------------------------------------------------------------------
  // CE and WE from the cells pass only while apply_i or access_i is high.
  // All three levels contain ready_i, so a reset turns CE and WE off without
  // a clock edge.
  always_comb begin
    mem_req_o    = '0;
    mem_req_o.ce = in_cfo[IN_CE] && (functional_i || apply_i || access_i);
    mem_req_o.we = in_cfo[IN_WE] && (functional_i || apply_i || access_i);

    for (int unsigned i = 0; i < ADDR_BITS; i++) begin
      mem_req_o.addr[i] = in_cfo[IN_ADDR+i];
    end

    for (int unsigned b = 0; b < TEST_W; b++) begin
      mem_req_o.wdata[b] = in_cfo[IN_WDATA+b];
      mem_req_o.wmask[b] = in_cfo[IN_WMASK+b];
    end

    mem_req_o.spare_row = in_cfo[IN_SPARE_ROW];
    mem_req_o.raw       = in_cfo[IN_RAW];
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  always_comb begin
    sys_rdata_o  = '0;
    test_rdata_o = '0;
    for (int unsigned b = 0; b < TEST_W; b++) begin
      if (b < WIDTH) begin
        sys_rdata_o[b] = (functional_i && mem_rdata_i[b]) || (extest_i && out_q[b]);
      end
      test_rdata_o[b] = out_q[b];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_NEVER(a_functional_and_apply, functional_i && apply_i, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_access_mode, access_i && (functional_i || apply_i || extest_i), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_extest_mode, extest_i && (functional_i || apply_i), clk_i, rst_ni)
  `KZ_ASSERT(a_functional_ce, !functional_i || (mem_req_o.ce == sys_req_i.ce), clk_i, rst_ni)
  `KZ_ASSERT(a_functional_we, !functional_i || (mem_req_o.we == sys_req_i.we), clk_i, rst_ni)

endmodule
