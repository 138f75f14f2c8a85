// =============================================================================
// kz_top_gls.sv : kz_top shell around the kz_top_pnr netlist
// =============================================================================

`include "kz_assert.svh"

module kz_top
  import kz_pkg::*;
#(
    parameter kz_cluster_cfg_t MEM_CFG      = KZ_PNR_CFG,
    parameter int unsigned     POWER_BUDGET = KZ_DEFAULT_BUDGET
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
    input  kz_sys_req_t [KZ_NUM_MEMS-1:0]                sys_req_i,
    output logic        [KZ_NUM_MEMS-1:0][KZ_DATA_W-1:0] sys_rdata_o,
    output logic        [KZ_NUM_MEMS-1:0]                lock_o,

    // Memory pins
    output kz_mem_req_t [KZ_NUM_MEMS-1:0]                 mem_req_o,
    input  logic        [KZ_NUM_MEMS-1:0][KZ_TDATA_W-1:0] mem_rdata_i,
    output kz_repair_t  [KZ_NUM_MEMS-1:0]                 mem_repair_o,

    // Ports 1 to 3 of each memory
    input  kz_sys_req_t      [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1]                 sys_port_req_i,
    output logic             [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1][ KZ_DATA_W-1:0] sys_port_rdata_o,
    output kz_mem_port_req_t [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1]                 mem_port_req_o,
    input  logic             [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1][KZ_TDATA_W-1:0] mem_port_rdata_i,

    // Transparent test pass with memory content at risk
    output logic content_risk_o
);

  // The netlist is built from KZ_PNR_CFG and the default budget. A testbench
  // on any other cluster would check memories that are not there.
  `KZ_ASSERT_INIT(a_cluster, MEM_CFG == KZ_PNR_CFG)
  `KZ_ASSERT_INIT(a_budget, POWER_BUDGET == KZ_DEFAULT_BUDGET)

  // ---------------------------------------------------------------------------
  // Memory ports of the netlist
  // ---------------------------------------------------------------------------
  // The netlist has only the bits of KZ_PNR_CFG. The bits it lacks are
  // ignored on input and 0 on output, as the interface requires.
  kz_pnr_sys_req_t [KZ_NUM_MEMS-1:0]                     netlist_sys_req;
  logic            [KZ_NUM_MEMS-1:0][ KZ_PNR_DATA_W-1:0] netlist_sys_rdata;
  kz_pnr_mem_req_t [KZ_NUM_MEMS-1:0]                     netlist_mem_req;
  logic            [KZ_NUM_MEMS-1:0][KZ_PNR_TDATA_W-1:0] netlist_mem_rdata;
  kz_pnr_repair_t  [KZ_NUM_MEMS-1:0]                     netlist_mem_repair;

  always_comb begin
    for (int m = 0; m < KZ_NUM_MEMS; m++) begin
      netlist_sys_req[m].ce    = sys_req_i[m].ce;
      netlist_sys_req[m].we    = sys_req_i[m].we;
      netlist_sys_req[m].addr  = sys_req_i[m].addr[KZ_PNR_ADDR_W-1:0];
      netlist_sys_req[m].wdata = sys_req_i[m].wdata[KZ_PNR_DATA_W-1:0];
      netlist_sys_req[m].wmask = sys_req_i[m].wmask[KZ_PNR_DATA_W-1:0];
      netlist_mem_rdata[m]     = mem_rdata_i[m][KZ_PNR_TDATA_W-1:0];
    end
  end

  always_comb begin
    mem_repair_o = '0;
    for (int m = 0; m < KZ_NUM_MEMS; m++) begin
      sys_rdata_o[m]         = KZ_DATA_W'(netlist_sys_rdata[m]);
      mem_req_o[m].ce        = netlist_mem_req[m].ce;
      mem_req_o[m].we        = netlist_mem_req[m].we;
      mem_req_o[m].addr      = KZ_ADDR_W'(netlist_mem_req[m].addr);
      mem_req_o[m].wdata     = KZ_TDATA_W'(netlist_mem_req[m].wdata);
      mem_req_o[m].wmask     = KZ_TDATA_W'(netlist_mem_req[m].wmask);
      mem_req_o[m].spare_row = netlist_mem_req[m].spare_row;
      mem_req_o[m].raw       = netlist_mem_req[m].raw;
      for (int i = 0; i < KZ_PNR_SPARE_ROWS; i++) begin
        mem_repair_o[m].row_en[i]   = netlist_mem_repair[m].row_en[i];
        mem_repair_o[m].row_addr[i] = KZ_ROW_W'(netlist_mem_repair[m].row_addr[i]);
      end
      for (int j = 0; j < KZ_PNR_SPARE_COLS; j++) begin
        mem_repair_o[m].col_en[j]  = netlist_mem_repair[m].col_en[j];
        mem_repair_o[m].col_bit[j] = KZ_BIT_IDX_W'(netlist_mem_repair[m].col_bit[j]);
      end
    end
  end

  // Ports 1 to 3 of the netlist, one pin group per port that the cluster has
  kz_pnr_sys_req_t      [KZ_PNR_PORT_COUNT-1:0]                     netlist_sys_port_req;
  logic                 [KZ_PNR_PORT_COUNT-1:0][ KZ_PNR_DATA_W-1:0] netlist_sys_port_rdata;
  kz_pnr_mem_port_req_t [KZ_PNR_PORT_COUNT-1:0]                     netlist_mem_port_req;
  logic                 [KZ_PNR_PORT_COUNT-1:0][KZ_PNR_TDATA_W-1:0] netlist_mem_port_rdata;

  for (genvar m = 0; m < KZ_NUM_MEMS; m++) begin : g_mem
    for (genvar p = 1; p < KZ_PORTS_MAX; p++) begin : g_port
      if (p < kz_port_count(KZ_PNR_CFG[m])) begin : g_pin
        localparam int unsigned PIN = kz_extra_port_base(KZ_PNR_CFG, m) + p - 1;

        assign netlist_sys_port_req[PIN].ce    = sys_port_req_i[m][p].ce;
        assign netlist_sys_port_req[PIN].we    = sys_port_req_i[m][p].we;
        assign netlist_sys_port_req[PIN].addr  = sys_port_req_i[m][p].addr[KZ_PNR_ADDR_W-1:0];
        assign netlist_sys_port_req[PIN].wdata = sys_port_req_i[m][p].wdata[KZ_PNR_DATA_W-1:0];
        assign netlist_sys_port_req[PIN].wmask = sys_port_req_i[m][p].wmask[KZ_PNR_DATA_W-1:0];
        assign netlist_mem_port_rdata[PIN]     = mem_port_rdata_i[m][p][KZ_PNR_TDATA_W-1:0];

        assign sys_port_rdata_o[m][p]         = KZ_DATA_W'(netlist_sys_port_rdata[PIN]);
        assign mem_port_req_o[m][p].ce        = netlist_mem_port_req[PIN].ce;
        assign mem_port_req_o[m][p].we        = netlist_mem_port_req[PIN].we;
        assign mem_port_req_o[m][p].addr      = KZ_ADDR_W'(netlist_mem_port_req[PIN].addr);
        assign mem_port_req_o[m][p].wdata     = KZ_TDATA_W'(netlist_mem_port_req[PIN].wdata);
        assign mem_port_req_o[m][p].wmask     = KZ_TDATA_W'(netlist_mem_port_req[PIN].wmask);
        assign mem_port_req_o[m][p].spare_row = netlist_mem_port_req[PIN].spare_row;
      end else begin : g_absent
        assign sys_port_rdata_o[m][p] = '0;
        assign mem_port_req_o[m][p]   = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  kz_top_netlist u_netlist (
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
      .sys_req_i       (netlist_sys_req),
      .sys_rdata_o     (netlist_sys_rdata),
      .lock_o          (lock_o),
      .mem_req_o       (netlist_mem_req),
      .mem_rdata_i     (netlist_mem_rdata),
      .mem_repair_o    (netlist_mem_repair),
      .sys_port_req_i  (netlist_sys_port_req),
      .sys_port_rdata_o(netlist_sys_port_rdata),
      .mem_port_req_o  (netlist_mem_port_req),
      .mem_port_rdata_i(netlist_mem_port_rdata),
      .content_risk_o  (content_risk_o)
  );

  // The testbench build does not flag port width mismatches, so a netlist from
  // another package would lose or pad bits without these checks.
  `KZ_ASSERT_INIT(a_sys_req_w, $bits(u_netlist.sys_req_i) == $bits(netlist_sys_req))
  `KZ_ASSERT_INIT(a_sys_rdata_w, $bits(u_netlist.sys_rdata_o) == $bits(netlist_sys_rdata))
  `KZ_ASSERT_INIT(a_mem_req_w, $bits(u_netlist.mem_req_o) == $bits(netlist_mem_req))
  `KZ_ASSERT_INIT(a_mem_rdata_w, $bits(u_netlist.mem_rdata_i) == $bits(netlist_mem_rdata))
  `KZ_ASSERT_INIT(a_mem_repair_w, $bits(u_netlist.mem_repair_o) == $bits(netlist_mem_repair))
  `KZ_ASSERT_INIT(a_sys_port_req_w, $bits(u_netlist.sys_port_req_i) == $bits(netlist_sys_port_req))
  `KZ_ASSERT_INIT(a_sys_port_rdata_w, $bits(u_netlist.sys_port_rdata_o) == $bits
                  (netlist_sys_port_rdata))
  `KZ_ASSERT_INIT(a_mem_port_req_w, $bits(u_netlist.mem_port_req_o) == $bits(netlist_mem_port_req))
  `KZ_ASSERT_INIT(a_mem_port_rdata_w, $bits(u_netlist.mem_port_rdata_i) == $bits
                  (netlist_mem_port_rdata))

endmodule
