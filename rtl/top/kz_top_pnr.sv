// =============================================================================
// kz_top_pnr.sv : layout top with the memory ports of KZ_PNR_CFG
// =============================================================================

`include "kz_assert.svh"

module kz_top_pnr
  import kz_pkg::*;
#(
    parameter kz_rom_sig_table_t ROM_SIG = kz_rom_pkg::KZ_PNR_ROM_SIG
) (
    input logic clk_i,
    input logic rst_ni,

    // Wrapper serial port
    input  logic wrck_i,
    input  logic wrstn_i,
    input  logic selectwir_i,
    input  logic shiftwr_i,
    input  logic capturewr_i,
    input  logic updatewr_i,
    input  logic wsi_i,
    output logic wso_o,

    // APB3 slave
    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic [KZ_APB_ADDR_W-1:0] paddr_i,
    input  logic [             31:0] pwdata_i,
    output logic [             31:0] prdata_o,
    output logic                     pready_o,
    output logic                     pslverr_o,
    output logic                     irq_o,

    // OTP array
    output logic                     otp_rd_o,
    output logic                     otp_pgm_o,
    output logic [KZ_OTP_ADDR_W-1:0] otp_addr_o,
    output logic [KZ_OTP_DATA_W-1:0] otp_wdata_o,
    input  logic [KZ_OTP_DATA_W-1:0] otp_rdata_i,
    input  logic                     otp_busy_i,

    // System side of each memory
    input  kz_pnr_sys_req_t [KZ_NUM_MEMS-1:0]                    sys_req_i,
    output logic            [KZ_NUM_MEMS-1:0][KZ_PNR_DATA_W-1:0] sys_rdata_o,
    output logic            [KZ_NUM_MEMS-1:0]                    lock_o,

    // Memory pins
    output kz_pnr_mem_req_t [KZ_NUM_MEMS-1:0]                     mem_req_o,
    input  logic            [KZ_NUM_MEMS-1:0][KZ_PNR_TDATA_W-1:0] mem_rdata_i,
    output kz_pnr_repair_t  [KZ_NUM_MEMS-1:0]                     mem_repair_o,

    // Ports 1 to 3 that the memories have, numbered by kz_extra_port_base
    input  kz_pnr_sys_req_t      [KZ_PNR_PORT_COUNT-1:0]                     sys_port_req_i,
    output logic                 [KZ_PNR_PORT_COUNT-1:0][ KZ_PNR_DATA_W-1:0] sys_port_rdata_o,
    output kz_pnr_mem_port_req_t [KZ_PNR_PORT_COUNT-1:0]                     mem_port_req_o,
    input  logic                 [KZ_PNR_PORT_COUNT-1:0][KZ_PNR_TDATA_W-1:0] mem_port_rdata_i,

    // Transparent test pass with memory content at risk
    output logic content_risk_o
);

  // ---------------------------------------------------------------------------
  // Port widths
  // ---------------------------------------------------------------------------
  // The default cluster must still fill the ports of kz_top. Its repair rows
  // need only 10 of the KZ_ROW_W bits, so that field is checked as a bound.
  // verilog_format: off  Verible breaks the function calls apart
  localparam kz_port_widths_t DefaultPorts = kz_cluster_ports(KZ_DEFAULT_CFG);

  localparam bit DefaultFits = DefaultPorts.addr_w     == KZ_ADDR_W
                            && DefaultPorts.data_w     == KZ_DATA_W
                            && DefaultPorts.tdata_w    == KZ_TDATA_W
                            && DefaultPorts.spare_rows == KZ_SPARE_MAX
                            && DefaultPorts.spare_cols == KZ_SPARE_MAX
                            && DefaultPorts.row_w      <= KZ_ROW_W
                            && DefaultPorts.bit_idx_w  == KZ_BIT_IDX_W;

  localparam bit PnrFits     = KZ_PNR_ADDR_W     <= KZ_ADDR_W
                            && KZ_PNR_DATA_W     <= KZ_DATA_W
                            && KZ_PNR_TDATA_W    <= KZ_TDATA_W
                            && KZ_PNR_SPARE_ROWS <= KZ_SPARE_MAX
                            && KZ_PNR_SPARE_COLS <= KZ_SPARE_MAX
                            && KZ_PNR_ROW_W      <= KZ_ROW_W
                            && KZ_PNR_BIT_IDX_W  <= KZ_BIT_IDX_W;
  // verilog_format: on

  if (!DefaultFits) begin : g_default_widths
    $error("kz_top_pnr: port widths of KZ_DEFAULT_CFG differ from kz_top");
  end

  if (!PnrFits) begin : g_pnr_widths
    $error("kz_top_pnr: port widths of KZ_PNR_CFG exceed kz_top");
  end

  // ---------------------------------------------------------------------------
  // Full-width memory ports
  // ---------------------------------------------------------------------------
  kz_sys_req_t [KZ_NUM_MEMS-1:0]                 top_sys_req;
  logic        [KZ_NUM_MEMS-1:0][ KZ_DATA_W-1:0] top_sys_rdata;
  kz_mem_req_t [KZ_NUM_MEMS-1:0]                 top_mem_req;
  logic        [KZ_NUM_MEMS-1:0][KZ_TDATA_W-1:0] top_mem_rdata;
  kz_repair_t  [KZ_NUM_MEMS-1:0]                 top_mem_repair;

  kz_sys_req_t      [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1]                 top_sys_port_req;
  logic             [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1][ KZ_DATA_W-1:0] top_sys_port_rdata;
  kz_mem_port_req_t [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1]                 top_mem_port_req;
  logic             [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1][KZ_TDATA_W-1:0] top_mem_port_rdata;

  // Absent input bits tied low
  always_comb begin
    for (int m = 0; m < KZ_NUM_MEMS; m++) begin
      top_sys_req[m].ce    = sys_req_i[m].ce;
      top_sys_req[m].we    = sys_req_i[m].we;
      top_sys_req[m].addr  = KZ_ADDR_W'(sys_req_i[m].addr);
      top_sys_req[m].wdata = KZ_DATA_W'(sys_req_i[m].wdata);
      top_sys_req[m].wmask = KZ_DATA_W'(sys_req_i[m].wmask);
      top_mem_rdata[m]     = KZ_TDATA_W'(mem_rdata_i[m]);
    end
  end

  // Outputs cut to the bits of the cluster
  always_comb begin
    for (int m = 0; m < KZ_NUM_MEMS; m++) begin
      sys_rdata_o[m]         = top_sys_rdata[m][KZ_PNR_DATA_W-1:0];
      mem_req_o[m].ce        = top_mem_req[m].ce;
      mem_req_o[m].we        = top_mem_req[m].we;
      mem_req_o[m].addr      = top_mem_req[m].addr[KZ_PNR_ADDR_W-1:0];
      mem_req_o[m].wdata     = top_mem_req[m].wdata[KZ_PNR_TDATA_W-1:0];
      mem_req_o[m].wmask     = top_mem_req[m].wmask[KZ_PNR_TDATA_W-1:0];
      mem_req_o[m].spare_row = top_mem_req[m].spare_row;
      mem_req_o[m].raw       = top_mem_req[m].raw;
      for (int i = 0; i < KZ_PNR_SPARE_ROWS; i++) begin
        mem_repair_o[m].row_en[i]   = top_mem_repair[m].row_en[i];
        mem_repair_o[m].row_addr[i] = top_mem_repair[m].row_addr[i][KZ_PNR_ROW_W-1:0];
      end
      for (int j = 0; j < KZ_PNR_SPARE_COLS; j++) begin
        mem_repair_o[m].col_en[j]  = top_mem_repair[m].col_en[j];
        mem_repair_o[m].col_bit[j] = top_mem_repair[m].col_bit[j][KZ_PNR_BIT_IDX_W-1:0];
      end
    end
  end

  // Ports 1 to 3, those a memory lacks tied low
  for (genvar m = 0; m < KZ_NUM_MEMS; m++) begin : g_mem
    for (genvar p = 1; p < KZ_PORTS_MAX; p++) begin : g_port
      if (p < kz_port_count(KZ_PNR_CFG[m])) begin : g_pin
        localparam int unsigned PIN = kz_extra_port_base(KZ_PNR_CFG, m) + p - 1;

        assign top_sys_port_req[m][p].ce    = sys_port_req_i[PIN].ce;
        assign top_sys_port_req[m][p].we    = sys_port_req_i[PIN].we;
        assign top_sys_port_req[m][p].addr  = KZ_ADDR_W'(sys_port_req_i[PIN].addr);
        assign top_sys_port_req[m][p].wdata = KZ_DATA_W'(sys_port_req_i[PIN].wdata);
        assign top_sys_port_req[m][p].wmask = KZ_DATA_W'(sys_port_req_i[PIN].wmask);
        assign top_mem_port_rdata[m][p]     = KZ_TDATA_W'(mem_port_rdata_i[PIN]);

        assign sys_port_rdata_o[PIN]         = top_sys_port_rdata[m][p][KZ_PNR_DATA_W-1:0];
        assign mem_port_req_o[PIN].ce        = top_mem_port_req[m][p].ce;
        assign mem_port_req_o[PIN].we        = top_mem_port_req[m][p].we;
        assign mem_port_req_o[PIN].addr      = top_mem_port_req[m][p].addr[KZ_PNR_ADDR_W-1:0];
        assign mem_port_req_o[PIN].wdata     = top_mem_port_req[m][p].wdata[KZ_PNR_TDATA_W-1:0];
        assign mem_port_req_o[PIN].wmask     = top_mem_port_req[m][p].wmask[KZ_PNR_TDATA_W-1:0];
        assign mem_port_req_o[PIN].spare_row = top_mem_port_req[m][p].spare_row;
      end else begin : g_absent
        assign top_sys_port_req[m][p]   = '0;
        assign top_mem_port_rdata[m][p] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  kz_top #(
      .MEM_CFG(KZ_PNR_CFG),
      .ROM_SIG(ROM_SIG)
  ) u_top (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wrck_i          (wrck_i),
      .wrstn_i         (wrstn_i),
      .selectwir_i     (selectwir_i),
      .shiftwr_i       (shiftwr_i),
      .capturewr_i     (capturewr_i),
      .updatewr_i      (updatewr_i),
      .wsi_i           (wsi_i),
      .wso_o           (wso_o),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o),
      .otp_rd_o        (otp_rd_o),
      .otp_pgm_o       (otp_pgm_o),
      .otp_addr_o      (otp_addr_o),
      .otp_wdata_o     (otp_wdata_o),
      .otp_rdata_i     (otp_rdata_i),
      .otp_busy_i      (otp_busy_i),
      .sys_req_i       (top_sys_req),
      .sys_rdata_o     (top_sys_rdata),
      .lock_o          (lock_o),
      .mem_req_o       (top_mem_req),
      .mem_rdata_i     (top_mem_rdata),
      .mem_repair_o    (top_mem_repair),
      .sys_port_req_i  (top_sys_port_req),
      .sys_port_rdata_o(top_sys_port_rdata),
      .mem_port_req_o  (top_mem_port_req),
      .mem_port_rdata_i(top_mem_port_rdata),
      .content_risk_o  (content_risk_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The interface drives every bit a memory lacks to 0, so the bits and ports
  // cut off above must be 0 and widening the ports again must give kz_top's
  // values.
  // The checks take a reset synchronizer of their own, because rst_ni is
  // asynchronous and kz_top keeps its synchronized copy inside.
  logic rst_clk_n;

  kz_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_clk_n)
  );

  logic        [KZ_NUM_MEMS-1:0][KZ_DATA_W-1:0] kept_sys_rdata;
  kz_mem_req_t [KZ_NUM_MEMS-1:0]                kept_mem_req;
  kz_repair_t  [KZ_NUM_MEMS-1:0]                kept_mem_repair;

  always_comb begin
    kept_mem_repair = '0;
    for (int m = 0; m < KZ_NUM_MEMS; m++) begin
      kept_sys_rdata[m]         = KZ_DATA_W'(sys_rdata_o[m]);
      kept_mem_req[m].ce        = mem_req_o[m].ce;
      kept_mem_req[m].we        = mem_req_o[m].we;
      kept_mem_req[m].addr      = KZ_ADDR_W'(mem_req_o[m].addr);
      kept_mem_req[m].wdata     = KZ_TDATA_W'(mem_req_o[m].wdata);
      kept_mem_req[m].wmask     = KZ_TDATA_W'(mem_req_o[m].wmask);
      kept_mem_req[m].spare_row = mem_req_o[m].spare_row;
      kept_mem_req[m].raw       = mem_req_o[m].raw;
      for (int i = 0; i < KZ_PNR_SPARE_ROWS; i++) begin
        kept_mem_repair[m].row_en[i]   = mem_repair_o[m].row_en[i];
        kept_mem_repair[m].row_addr[i] = KZ_ROW_W'(mem_repair_o[m].row_addr[i]);
      end
      for (int j = 0; j < KZ_PNR_SPARE_COLS; j++) begin
        kept_mem_repair[m].col_en[j]  = mem_repair_o[m].col_en[j];
        kept_mem_repair[m].col_bit[j] = KZ_BIT_IDX_W'(mem_repair_o[m].col_bit[j]);
      end
    end
  end

  logic             [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1][KZ_DATA_W-1:0] kept_sys_port_rdata;
  kz_mem_port_req_t [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1]                kept_mem_port_req;

  for (genvar m = 0; m < KZ_NUM_MEMS; m++) begin : g_kept
    for (genvar p = 1; p < KZ_PORTS_MAX; p++) begin : g_port
      if (p < kz_port_count(KZ_PNR_CFG[m])) begin : g_pin
        localparam int unsigned PIN = kz_extra_port_base(KZ_PNR_CFG, m) + p - 1;

        assign kept_sys_port_rdata[m][p]         = KZ_DATA_W'(sys_port_rdata_o[PIN]);
        assign kept_mem_port_req[m][p].ce        = mem_port_req_o[PIN].ce;
        assign kept_mem_port_req[m][p].we        = mem_port_req_o[PIN].we;
        assign kept_mem_port_req[m][p].addr      = KZ_ADDR_W'(mem_port_req_o[PIN].addr);
        assign kept_mem_port_req[m][p].wdata     = KZ_TDATA_W'(mem_port_req_o[PIN].wdata);
        assign kept_mem_port_req[m][p].wmask     = KZ_TDATA_W'(mem_port_req_o[PIN].wmask);
        assign kept_mem_port_req[m][p].spare_row = mem_port_req_o[PIN].spare_row;
      end else begin : g_absent
        assign kept_sys_port_rdata[m][p] = '0;
        assign kept_mem_port_req[m][p]   = '0;
      end
    end
  end

  `KZ_ASSERT(a_sys_rdata_cut, kept_sys_rdata == top_sys_rdata, clk_i, rst_clk_n)
  `KZ_ASSERT(a_sys_port_rdata_cut, kept_sys_port_rdata == top_sys_port_rdata, clk_i, rst_clk_n)
  `KZ_ASSERT(a_mem_port_req_cut, kept_mem_port_req == top_mem_port_req, clk_i, rst_clk_n)
  `KZ_ASSERT(a_mem_req_cut, kept_mem_req == top_mem_req, clk_i, rst_clk_n)
  `KZ_ASSERT(a_mem_repair_cut, kept_mem_repair == top_mem_repair, clk_i, rst_clk_n)

endmodule
