// =============================================================================
// kz_top_gls.sv : kz_top shell around the gate-level netlist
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
    output kz_repair_t  [KZ_NUM_MEMS-1:0]                 mem_repair_o
);

  // The netlist is built from KZ_PNR_CFG and the default budget. A testbench
  // on any other cluster would check memories that are not there.
  `KZ_ASSERT_INIT(a_cluster, MEM_CFG == KZ_PNR_CFG)
  `KZ_ASSERT_INIT(a_budget, POWER_BUDGET == KZ_DEFAULT_BUDGET)

  kz_top_netlist u_netlist (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wrck_i      (wrck_i),
      .wrstn_i     (wrstn_i),
      .selectwir_i (selectwir_i),
      .shiftwr_i   (shiftwr_i),
      .capturewr_i (capturewr_i),
      .updatewr_i  (updatewr_i),
      .wsi_i       (wsi_i),
      .wso_o       (wso_o),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pwdata_i    (pwdata_i),
      .prdata_o    (prdata_o),
      .pready_o    (pready_o),
      .pslverr_o   (pslverr_o),
      .irq_o       (irq_o),
      .otp_rd_o    (otp_rd_o),
      .otp_pgm_o   (otp_pgm_o),
      .otp_addr_o  (otp_addr_o),
      .otp_wdata_o (otp_wdata_o),
      .otp_rdata_i (otp_rdata_i),
      .otp_busy_i  (otp_busy_i),
      .sys_req_i   (sys_req_i),
      .sys_rdata_o (sys_rdata_o),
      .lock_o      (lock_o),
      .mem_req_o   (mem_req_o),
      .mem_rdata_i (mem_rdata_i),
      .mem_repair_o(mem_repair_o)
  );

endmodule
