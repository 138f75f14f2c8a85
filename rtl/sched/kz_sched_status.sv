// =============================================================================
// kz_sched_status.sv : status snapshot and content loss record
// =============================================================================

`include "kz_assert.svh"

module kz_sched_status
  import kz_pkg::*;
#(
    parameter kz_cluster_cfg_t MEM_CFG = KZ_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Run state
    input logic [ KZ_NUM_MEMS-1:0] owned_i,
    input logic                    busy_i,
    input logic                    done_i,
    input logic                    go_i,
    input logic                    aborted_i,
    input logic                    ready_i,
    input logic                    wbr_on_wrck_i,
    input logic [    KZ_ERR_W-1:0] errors_i,
    input logic [  KZ_CYCLE_W-1:0] run_cycles_i,
    input logic [KZ_SESSION_W-1:0] session_i,
    input logic [  KZ_SESSION_W:0] session_count_i,
    input logic                    transparent_i,
    input logic                    abort_pending_i,
    input logic                    content_risk_i,
    input logic                    rom_session_i,

    // Tested bits of the ROMs
    input logic [KZ_NUM_MEMS-1:0] rom_tested_i,

    // Content loss
    input logic                   clear_i,
    input logic [KZ_NUM_MEMS-1:0] run_mask_i,
    input logic [KZ_NUM_MEMS-1:0] lost_set_i,

    // Other units, of which saturated is taken by the error logic
    /* verilator lint_off UNUSEDSIGNAL */
    input kz_diag_status_t                   diag_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input kz_fuse_status_t                   fuse_status_i,
    input kz_bira_sol_t    [KZ_NUM_MEMS-1:0] bira_sol_i,

    output kz_status_t status_o
);

  // ---------------------------------------------------------------------------
  // Content lost
  // ---------------------------------------------------------------------------
  // A failing signature shows as a new fail_mask bit, and the bit is passed
  // to the status in the same cycle so that both fields rise together. Only
  // a rising bit counts, which lets a clear take effect after the verdict.
  // The fail bit of a ROM marks a failing ROM signature, and a ROM never
  // loses content.
  localparam logic [KZ_NUM_MEMS-1:0] ROMS = kz_rom_mask(MEM_CFG);

  logic [KZ_NUM_MEMS-1:0] fail_mask_q;
  logic [KZ_NUM_MEMS-1:0] lost_now;
  logic [KZ_NUM_MEMS-1:0] content_lost_q;
  logic [KZ_NUM_MEMS-1:0] content_lost_d;

  always_comb begin
    lost_now = lost_set_i;
    if (transparent_i) begin
      lost_now = lost_now | (diag_status_i.fail_mask & ~fail_mask_q & run_mask_i & ~ROMS);
    end
  end

  assign content_lost_d = (clear_i ? '0 : content_lost_q) | lost_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_mask_q    <= '0;
      content_lost_q <= '0;
    end else begin
      fail_mask_q    <= diag_status_i.fail_mask;
      content_lost_q <= content_lost_d;
    end
  end

  // ---------------------------------------------------------------------------
  // ROM tested bits
  // ---------------------------------------------------------------------------
  // A collar sets its tested bit in the cycle after its compare, but the
  // verdict of the compare reaches fail_mask TESTED_DELAY cycles later. The
  // bit is held back by as much, so a failing ROM never reads as tested with
  // its fail bit still clear. A run start clears it at once.
  localparam int unsigned TESTED_DELAY = KZ_FAIL_LAT + 1 - KZ_CMP_CYCLE;

  `KZ_ASSERT_INIT(a_tested_delay, TESTED_DELAY >= 2)

  logic [TESTED_DELAY-1:0][KZ_NUM_MEMS-1:0] tested_q;
  logic [ KZ_NUM_MEMS-1:0]                  rom_tested;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tested_q <= '0;
    end else begin
      tested_q <= {tested_q[TESTED_DELAY-2:0], rom_tested_i & ROMS};
    end
  end

  assign rom_tested = rom_tested_i & tested_q[TESTED_DELAY-1] & ROMS;

  // ---------------------------------------------------------------------------
  // Snapshot
  // ---------------------------------------------------------------------------
  // Diagnosis fields are taken straight from the kz_diag registers to avoid
  // a second copy of the fail counters. A failing ROM leaves the cluster
  // unrepairable until the next run clears fail_mask.
  always_comb begin
    status_o                 = '0;
    status_o.busy            = busy_i;
    status_o.done            = done_i;
    status_o.go              = go_i;
    status_o.records_waiting = (diag_status_i.record_count != '0);
    status_o.frozen          = diag_status_i.frozen;
    status_o.stopped         = diag_status_i.stopped;
    status_o.aborted         = aborted_i;
    status_o.ready           = ready_i;
    status_o.wbr_on_wrck     = wbr_on_wrck_i;
    status_o.record_count    = diag_status_i.record_count;
    status_o.fail_mask       = diag_status_i.fail_mask;
    status_o.owned           = owned_i;
    status_o.errors          = errors_i;
    status_o.stop_point      = diag_status_i.stop_point;
    status_o.frozen_cycles   = diag_status_i.frozen_cycles;
    status_o.pause_cycles    = diag_status_i.pause_cycles;
    status_o.run_cycles      = run_cycles_i;
    status_o.session         = session_i;
    status_o.session_count   = session_count_i;
    status_o.fail_count      = diag_status_i.fail_count;
    status_o.fuse            = fuse_status_i;
    status_o.transparent     = transparent_i;
    status_o.abort_pending   = abort_pending_i;
    status_o.content_risk    = content_risk_i;
    status_o.content_lost    = content_lost_q | lost_now;
    status_o.rom_tested      = rom_tested;
    status_o.rom_session     = rom_session_i;
    for (int m = 0; m < KZ_NUM_MEMS; m++) begin
      status_o.solution_valid[m]  = bira_sol_i[m].valid;
      status_o.repairable_mask[m] = bira_sol_i[m].valid & bira_sol_i[m].repairable;
    end
    status_o.repairable = (status_o.solution_valid != '0) &&
                          (status_o.repairable_mask == status_o.solution_valid) &&
                          ((diag_status_i.fail_mask & ROMS) == '0);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT(a_lost_sticky, clear_i || ((content_lost_q & ~content_lost_d) == '0), clk_i, rst_ni)
  `KZ_ASSERT(a_lost_kept, (lost_now & ~content_lost_d) == '0, clk_i, rst_ni)
  `KZ_ASSERT(a_lost_in_run, (lost_now & ~run_mask_i) == '0, clk_i, rst_ni)
  `KZ_ASSERT(a_lost_no_rom, (lost_now & ROMS) == '0, clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(a_lost_known, content_lost_q, clk_i, rst_ni)

endmodule
