// =============================================================================
// kz_bus.sv : two-stage op broadcast and fail return bus
// =============================================================================

`include "kz_assert.svh"

module kz_bus
  import kz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Sequencer and diagnosis side
    input kz_op_t                         op_i,
    input kz_run_cfg_t                    run_cfg_i,
    input logic                           flush_i,
    input logic                           grant_valid_i,
    input logic        [KZ_MEM_IDX_W-1:0] grant_mem_i,

    // Slot side, forward
    output kz_op_t                        op_o,
    output kz_run_cfg_t                   run_cfg_o,
    output logic                          flush_o,
    output logic        [KZ_NUM_MEMS-1:0] grant_o,

    // Slot side, return
    input logic [KZ_NUM_MEMS-1:0]                 fail_i,
    input logic [KZ_NUM_MEMS-1:0]                 comp_fail_i,
    input logic [KZ_NUM_MEMS-1:0][KZ_TDATA_W-1:0] syndrome_i,
    input logic [KZ_NUM_MEMS-1:0]                 verdict_i,

    // Diagnosis side, return
    output logic [KZ_NUM_MEMS-1:0] fail_o,
    output logic [KZ_NUM_MEMS-1:0] comp_fail_o,
    output logic [ KZ_TDATA_W-1:0] syndrome_o,
    output logic [KZ_NUM_MEMS-1:0] verdict_o
);

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned SYN_GROUPS     = 4;
  localparam int unsigned SYN_GROUP_SIZE = KZ_NUM_MEMS / SYN_GROUPS;
  localparam int unsigned LAST           = KZ_BUS_STAGES - 1;
  // verilog_format: on

  // The syndrome OR is split over exactly two return stages
  `KZ_ASSERT_INIT(a_two_stages, KZ_BUS_STAGES == 2)
  `KZ_ASSERT_INIT(a_groups_even, SYN_GROUPS * SYN_GROUP_SIZE == KZ_NUM_MEMS)

  // ---------------------------------------------------------------------------
  // Forward stages
  // ---------------------------------------------------------------------------
  kz_op_t      [KZ_BUS_STAGES-1:0]                  op_q;
  kz_run_cfg_t [KZ_BUS_STAGES-1:0]                  run_cfg_q;
  logic        [KZ_BUS_STAGES-1:0]                  flush_q;
  logic        [KZ_BUS_STAGES-1:0][KZ_NUM_MEMS-1:0] grant_q;
  logic        [  KZ_NUM_MEMS-1:0]                  grant_onehot;

  always_comb begin
    grant_onehot = '0;
    if (grant_valid_i) begin
      grant_onehot[grant_mem_i] = 1'b1;
    end
  end

  // Op payload carries no reset, only its valid and pass_end bits do
  always_ff @(posedge clk_i) begin
    op_q[0] <= op_i;
    for (int unsigned s = 1; s < KZ_BUS_STAGES; s++) begin
      op_q[s] <= op_q[s-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_cfg_q <= '0;
      flush_q   <= '0;
      grant_q   <= '0;
    end else begin
      run_cfg_q[0] <= run_cfg_i;
      flush_q[0]   <= flush_i;
      grant_q[0]   <= grant_onehot;
      for (int unsigned s = 1; s < KZ_BUS_STAGES; s++) begin
        run_cfg_q[s] <= run_cfg_q[s-1];
        flush_q[s]   <= flush_q[s-1];
        grant_q[s]   <= grant_q[s-1];
      end
    end
  end

  logic [KZ_BUS_STAGES-1:0] op_valid_q;
  logic [KZ_BUS_STAGES-1:0] op_pass_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q    <= '0;
      op_pass_end_q <= '0;
    end else begin
      op_valid_q    <= {op_valid_q[LAST-1:0], op_i.valid};
      op_pass_end_q <= {op_pass_end_q[LAST-1:0], op_i.pass_end};
    end
  end

  always_comb begin
    op_o          = op_q[LAST];
    op_o.valid    = op_valid_q[LAST];
    op_o.pass_end = op_pass_end_q[LAST];
  end

  assign run_cfg_o = run_cfg_q[LAST];
  assign flush_o   = flush_q[LAST];
  assign grant_o   = grant_q[LAST];

  // ---------------------------------------------------------------------------
  // Return stages
  // ---------------------------------------------------------------------------
  logic [KZ_BUS_STAGES-1:0][KZ_NUM_MEMS-1:0] fail_q;
  logic [KZ_BUS_STAGES-1:0][KZ_NUM_MEMS-1:0] comp_fail_q;
  logic [KZ_BUS_STAGES-1:0][KZ_NUM_MEMS-1:0] verdict_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q      <= '0;
      comp_fail_q <= '0;
      verdict_q   <= '0;
    end else begin
      fail_q      <= {fail_q[LAST-1:0], fail_i};
      comp_fail_q <= {comp_fail_q[LAST-1:0], comp_fail_i};
      verdict_q   <= {verdict_q[LAST-1:0], verdict_i};
    end
  end

  assign fail_o      = fail_q[LAST];
  assign comp_fail_o = comp_fail_q[LAST];
  assign verdict_o   = verdict_q[LAST];

  // Only the granted collar drives a non-zero syndrome, so an OR selects it.
  // Groups of four are merged in the first stage and the groups in the second.
  logic [SYN_GROUPS-1:0][KZ_TDATA_W-1:0] group_or;
  logic [SYN_GROUPS-1:0][KZ_TDATA_W-1:0] group_or_q;
  logic [KZ_TDATA_W-1:0]                 syndrome_or;
  logic [KZ_TDATA_W-1:0]                 syndrome_q;

  always_comb begin
    group_or = '0;
    for (int unsigned g = 0; g < SYN_GROUPS; g++) begin
      for (int unsigned m = 0; m < SYN_GROUP_SIZE; m++) begin
        group_or[g] |= syndrome_i[g*SYN_GROUP_SIZE+m];
      end
    end
  end

  always_comb begin
    syndrome_or = '0;
    for (int unsigned g = 0; g < SYN_GROUPS; g++) begin
      syndrome_or |= group_or_q[g];
    end
  end

  always_ff @(posedge clk_i) begin
    group_or_q <= group_or;
    syndrome_q <= syndrome_or;
  end

  assign syndrome_o = syndrome_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [KZ_NUM_MEMS-1:0] syndrome_nonzero;

  always_comb begin
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      syndrome_nonzero[m] = |syndrome_i[m];
    end
  end

  `KZ_ASSERT_KNOWN(a_grant_known, grant_o, clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(a_fail_known, fail_o, clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(a_comp_fail_known, comp_fail_o, clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(a_verdict_known, verdict_o, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_pass_end_valid, op_i.pass_end && op_i.valid, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_grant_onehot, !$onehot0(grant_o), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_one_syndrome, !$onehot0(syndrome_nonzero), clk_i, rst_ni)

endmodule
