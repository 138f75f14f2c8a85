// =============================================================================
// kz_fuse_seg.sv : repair segments, staging registers and repair checks
// =============================================================================

`include "kz_assert.svh"

module kz_fuse_seg
  import kz_pkg::*;
#(
    parameter kz_cluster_cfg_t MEM_CFG = KZ_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    input kz_bira_sol_t [KZ_NUM_MEMS-1:0] bira_sol_i,
    input logic         [KZ_NUM_MEMS-1:0] locked_i,

    // Segment updates
    input logic                   soft_apply_i,
    input logic [KZ_NUM_MEMS-1:0] load_i,

    // Staging updates
    input logic                          stage_merge_i,
    input logic                          stage_clear_i,
    input logic                          stage_write_i,
    input logic       [KZ_MEM_IDX_W-1:0] stage_mem_i,
    input kz_repair_t                    stage_repair_i,

    output kz_repair_t [KZ_NUM_MEMS-1:0] segment_o,
    output kz_repair_t [KZ_NUM_MEMS-1:0] staging_o,

    // Checks over the taken memories
    output logic                   any_taken_o,
    output logic                   unrepairable_o,
    output logic                   untested_o,
    output logic                   unlocked_change_o,
    output logic [KZ_NUM_MEMS-1:0] stage_unlocked_o
);

  // ---------------------------------------------------------------------------
  // Solutions and checks
  // ---------------------------------------------------------------------------
  kz_repair_t [KZ_NUM_MEMS-1:0] solution;
  kz_repair_t [KZ_NUM_MEMS-1:0] segment_q;
  kz_repair_t [KZ_NUM_MEMS-1:0] staging_q;
  logic       [KZ_NUM_MEMS-1:0] taken;
  logic       [KZ_NUM_MEMS-1:0] changed;
  logic       [KZ_NUM_MEMS-1:0] unrepairable;
  logic       [KZ_NUM_MEMS-1:0] untested;

  for (genvar m = 0; m < KZ_NUM_MEMS; m++) begin : g_check
    localparam logic HAS_SPARE_ROWS = (MEM_CFG[m].spare_rows != 3'd0);

    assign solution[m]         = kz_repair_clean(MEM_CFG[m], bira_sol_i[m].repair);
    assign taken[m]            = bira_sol_i[m].valid;
    assign changed[m]          = taken[m] && (solution[m] != segment_q[m]);
    assign unrepairable[m]     = taken[m] && !bira_sol_i[m].repairable;
    assign untested[m]         = taken[m] && HAS_SPARE_ROWS && !bira_sol_i[m].spares_tested;

    assign stage_unlocked_o[m] = (staging_q[m] != segment_q[m]) && !locked_i[m];
  end

  assign any_taken_o       = |taken;
  assign unrepairable_o    = |unrepairable;
  assign untested_o        = |untested;
  assign unlocked_change_o = |(changed & ~locked_i);

  // ---------------------------------------------------------------------------
  // Segments
  // ---------------------------------------------------------------------------
  // Every stored value is masked with the bits the memory has. The segment
  // and staging registers feed each other, so without the mask synthesis
  // cannot see that the absent bits stay 0 and keeps their flops.
  for (genvar m = 0; m < KZ_NUM_MEMS; m++) begin : g_segment
    localparam kz_repair_t Present = kz_repair_clean(MEM_CFG[m], '1);

    kz_repair_t segment_d;
    kz_repair_t staging_d;

    always_comb begin
      segment_d = segment_q[m];
      if (load_i[m]) segment_d = staging_q[m];
      else if (soft_apply_i && taken[m]) segment_d = solution[m];

      staging_d = staging_q[m];
      if (stage_merge_i) staging_d = taken[m] ? solution[m] : segment_q[m];
      else if (stage_clear_i) staging_d = '0;
      else if (stage_write_i && stage_mem_i == KZ_MEM_IDX_W'(m)) begin
        staging_d = kz_repair_clean(MEM_CFG[m], stage_repair_i);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        segment_q[m] <= '0;
        staging_q[m] <= '0;
      end else begin
        segment_q[m] <= segment_d & Present;
        staging_q[m] <= staging_d & Present;
      end
    end
  end

  assign segment_o = segment_q;
  assign staging_o = staging_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_NEVER(a_soft_and_load, soft_apply_i && |load_i, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_soft_unlocked, soft_apply_i && unlocked_change_o, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_stage_conflict, stage_merge_i && (stage_clear_i || stage_write_i), clk_i,
                   rst_ni)

  for (genvar m = 0; m < KZ_NUM_MEMS; m++) begin : g_assert
    `KZ_ASSERT(a_segment_clean, segment_q[m] == kz_repair_clean(MEM_CFG[m], segment_q[m]), clk_i,
               rst_ni)
  end

endmodule
