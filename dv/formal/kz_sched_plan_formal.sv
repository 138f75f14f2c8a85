// =============================================================================
// kz_sched_plan_formal.sv : proof harness of kz_sched_plan
// =============================================================================

`include "kz_assert.svh"

module kz_sched_plan_formal
  import kz_pkg::*;
(
    input logic                   clk_i,
    input logic                   start_i,
    input logic [KZ_NUM_MEMS-1:0] mask_i,
    input logic [KZ_BUDGET_W-1:0] budget_i,
    input logic                   companions_i,
    input logic                   spare_region_i,
    input logic [ KZ_SESSION_W:0] index_i
);

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // Cluster under proof
`ifdef KZ_PLAN_WIDE
  localparam kz_cluster_cfg_t MEM_CFG = kz_plan_clusters_pkg::KZ_WIDE_CFG;
  localparam int unsigned POWER_BUDGET = kz_plan_clusters_pkg::KZ_WIDE_BUDGET;
`elsif KZ_PLAN_ROM
  localparam kz_cluster_cfg_t MEM_CFG = kz_plan_clusters_pkg::KZ_ROM_CFG;
  localparam int unsigned POWER_BUDGET = kz_plan_clusters_pkg::KZ_ROM_BUDGET;
`else
  localparam kz_cluster_cfg_t MEM_CFG = KZ_DEFAULT_CFG;
  localparam int unsigned POWER_BUDGET = KZ_DEFAULT_BUDGET;
`endif

  // kz_sched refuses a start with an empty mask
  `KZ_ASSUME(e_start_mask, !start_i || (mask_i != '0), clk_i, rst_ni)

  kz_sched_plan #(
      .MEM_CFG     (MEM_CFG),
      .POWER_BUDGET(POWER_BUDGET)
  ) u_plan (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .mask_i        (mask_i),
      .budget_i      (budget_i),
      .companions_i  (companions_i),
      .spare_region_i(spare_region_i),
      .index_i       (index_i),
      .session_mask_o(),
      .session_pass_o(),
      .session_rom_o (),
      .session_log2_o(),
      .ready_o       (),
      .exists_o      (),
      .count_o       ()
  );

endmodule
