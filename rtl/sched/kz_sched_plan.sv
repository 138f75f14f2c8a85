// =============================================================================
// kz_sched_plan.sv : session planning under the power budget
// =============================================================================

`include "kz_assert.svh"

module kz_sched_plan
  import kz_pkg::*;
#(
    parameter kz_cluster_cfg_t MEM_CFG      = KZ_DEFAULT_CFG,
    parameter int unsigned     POWER_BUDGET = KZ_DEFAULT_BUDGET
) (
    input logic clk_i,
    input logic rst_ni,

    // Run accepted this cycle
    input logic                   start_i,
    input logic [KZ_NUM_MEMS-1:0] mask_i,
    input logic [KZ_BUDGET_W-1:0] budget_i,

    // Session lookup
    input  logic [ KZ_SESSION_W:0] index_i,
    output logic [KZ_NUM_MEMS-1:0] session_mask_o,
    output logic                   ready_o,
    output logic                   exists_o,
    output logic [ KZ_SESSION_W:0] count_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // Sixteen weights of at most 15 sum to 240, so sums and the cap fit in
  // eight bits. A larger POWER_BUDGET acts as 255.
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned      SUM_W      = 8;
  localparam int unsigned      LEVELS     = $clog2(KZ_NUM_MEMS);
  localparam int unsigned      CAP_MAX    = (1 << SUM_W) - 1;
  localparam logic [SUM_W-1:0] BUDGET_CAP = SUM_W'((POWER_BUDGET > CAP_MAX) ? CAP_MAX
                                                                            : POWER_BUDGET);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Run cap
  // ---------------------------------------------------------------------------
  logic [SUM_W-1:0] start_cap;
  logic [SUM_W-1:0] budget;

  assign budget    = SUM_W'(budget_i);
  assign start_cap = (budget == '0 || budget > BUDGET_CAP) ? BUDGET_CAP : budget;

  // ---------------------------------------------------------------------------
  // Prefix stage
  // ---------------------------------------------------------------------------
  // The planner takes two cycles per session. The first sums the weights of
  // the memories still unplanned in index order, the second closes the
  // session where the sum first exceeds the cap.
  logic [KZ_NUM_MEMS-1:0]                   left_q;
  logic                                     sum_valid_q;
  logic [KZ_NUM_MEMS-1:0]                   pending_q;
  logic [KZ_NUM_MEMS-1:0][       SUM_W-1:0] prefix_q;
  logic [      SUM_W-1:0]                   cap_q;
  logic [KZ_NUM_MEMS-1:0]                   run_mask_q;
  logic [ KZ_SESSION_W:0]                   count_q;
  logic [KZ_NUM_MEMS-1:0][KZ_SESSION_W-1:0] session_of_q;

  logic                                     load;
  logic [KZ_NUM_MEMS-1:0]                   load_mask;
  logic [KZ_NUM_MEMS-1:0][       SUM_W-1:0] prefix;

  assign load      = start_i || (!sum_valid_q && (left_q != '0));
  assign load_mask = start_i ? mask_i : left_q;

  // Inclusive prefix sum in log2(16) adder levels
  always_comb begin
    logic [KZ_NUM_MEMS-1:0][SUM_W-1:0] level;
    logic [KZ_NUM_MEMS-1:0][SUM_W-1:0] next_level;
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      level[m] = load_mask[m] ? SUM_W'(MEM_CFG[m].weight) : '0;
    end
    for (int unsigned l = 0; l < LEVELS; l++) begin
      next_level = level;
      for (int unsigned m = 1 << l; m < KZ_NUM_MEMS; m++) begin
        next_level[m] = level[m] + level[m-(1<<l)];
      end
      level = next_level;
    end
    prefix = level;
  end

  // ---------------------------------------------------------------------------
  // Close stage
  // ---------------------------------------------------------------------------
  // Sums rise with the index, so the memories that fit under the cap are a
  // prefix of the pending set. The lowest pending memory always joins, which
  // lets a memory heavier than the cap run alone.
  logic [KZ_NUM_MEMS-1:0] lowest;
  logic [KZ_NUM_MEMS-1:0] fits;
  logic [KZ_NUM_MEMS-1:0] take;
  logic                   close;

  assign lowest = pending_q & (~pending_q + 1'b1);
  assign close  = sum_valid_q && !start_i;

  always_comb begin
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      fits[m] = (prefix_q[m] <= cap_q);
    end
  end

  assign take = pending_q & (fits | lowest);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q      <= '0;
      sum_valid_q <= 1'b0;
      pending_q   <= '0;
      prefix_q    <= '0;
      cap_q       <= '0;
      run_mask_q  <= '0;
      count_q     <= (KZ_SESSION_W + 1)'(1);
    end else begin
      sum_valid_q <= load;
      if (load) begin
        pending_q <= load_mask;
        prefix_q  <= prefix;
      end

      if (start_i) begin
        left_q     <= '0;
        cap_q      <= start_cap;
        run_mask_q <= mask_i;
        count_q    <= '0;
      end else if (close) begin
        left_q  <= pending_q & ~take;
        count_q <= count_q + 1'b1;
      end else if (load) begin
        left_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      session_of_q <= '0;
    end else if (close) begin
      for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
        if (take[m]) begin
          session_of_q[m] <= count_q[KZ_SESSION_W-1:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  // A session closed in this cycle is passed on directly, so the first
  // session of a run is available one cycle after the start.
  logic fresh;
  logic planning;

  assign fresh    = close && (count_q == index_i);
  assign planning = sum_valid_q || (left_q != '0);

  always_comb begin
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      session_mask_o[m] = run_mask_q[m] && ({1'b0, session_of_q[m]} == index_i);
    end
    if (fresh) begin
      session_mask_o = take;
    end
  end

  assign ready_o  = fresh || (index_i < count_q);
  assign exists_o = planning || (index_i < count_q);
  assign count_o  = count_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_NEVER(a_take_empty, close && (pending_q != '0) && (take == '0), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_close_empty, close && (pending_q == '0), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_count_over, count_q > (KZ_SESSION_W + 1)'(KZ_NUM_MEMS), clk_i, rst_ni)
  `KZ_ASSERT(a_take_in_run, !close || ((take & ~run_mask_q) == '0), clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(a_plan_known, {ready_o, exists_o, count_o}, clk_i, rst_ni)

endmodule
