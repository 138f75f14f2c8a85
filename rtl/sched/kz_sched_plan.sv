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
    input logic                   companions_i,
    input logic                   spare_region_i,

    // Session lookup
    input  logic [    KZ_SESSION_W:0] index_i,
    output logic [   KZ_NUM_MEMS-1:0] session_mask_o,
    output logic [KZ_PORT_PASS_W-1:0] session_pass_o,
    output logic                      session_rom_o,
    output logic [     KZ_LOG2_W-1:0] session_log2_o,
    output logic                      ready_o,
    output logic                      exists_o,
    output logic [    KZ_SESSION_W:0] count_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // Sixteen doubled weights of at most 15 sum to 480, so sums and the cap fit
  // in nine bits. A larger POWER_BUDGET acts as 511.
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned      SUM_W      = 9;
  localparam int unsigned      LEVELS     = $clog2(KZ_NUM_MEMS);
  localparam int unsigned      CAP_MAX    = (1 << SUM_W) - 1;
  localparam logic [SUM_W-1:0] BUDGET_CAP = SUM_W'((POWER_BUDGET > CAP_MAX) ? CAP_MAX
                                                                            : POWER_BUDGET);
  localparam int unsigned      PASSES     = kz_cluster_passes(MEM_CFG);
  // verilog_format: on

  // A ROM has one session, where a RAM can have one per pass
  localparam logic [KZ_NUM_MEMS-1:0] ROMS = kz_rom_mask(MEM_CFG);

  // verilog_format: off  Verible does not align localparam values
  localparam logic             HAS_ROMS   = (ROMS != '0);
  localparam int unsigned      ROM_COUNT  = $countones(ROMS);
  localparam int unsigned      COUNT_MAX  = (KZ_NUM_MEMS - ROM_COUNT) * PASSES + ROM_COUNT;
  // verilog_format: on

  `KZ_ASSERT_INIT(a_passes_fit, PASSES <= (1 << KZ_PORT_PASS_W))
  `KZ_ASSERT_INIT(a_sessions_fit, COUNT_MAX < (1 << KZ_SESSION_W))

  // RAMs with a given port pass, and memory weights with and without
  // companions. A ROM takes part in no port pass and never takes companions.
  logic [     PASSES-1:0][KZ_NUM_MEMS-1:0] pass_mask;
  logic [KZ_NUM_MEMS-1:0][      SUM_W-1:0] weight_single;
  logic [KZ_NUM_MEMS-1:0][      SUM_W-1:0] weight_double;

  always_comb begin
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      for (int unsigned p = 0; p < PASSES; p++) begin
        pass_mask[p][m] = !ROMS[m] && (kz_port_passes(MEM_CFG[m]) > p);
      end
      weight_single[m] = SUM_W'(MEM_CFG[m].weight);
      weight_double[m] = (kz_takes_companion(MEM_CFG[m]) && !ROMS[m]) ?
          SUM_W'(MEM_CFG[m].weight) << 1 : SUM_W'(MEM_CFG[m].weight);
    end
  end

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
  // session where the sum first exceeds the cap. Pass 0 of every RAM of the
  // run is planned first, then pass 1 of the RAMs that have one, and so on.
  // The ROMs of the run follow as one more group, the ROM group.
  logic [   KZ_NUM_MEMS-1:0]                     left_q;
  logic                                          sum_valid_q;
  logic [   KZ_NUM_MEMS-1:0]                     pending_q;
  logic [   KZ_NUM_MEMS-1:0][         SUM_W-1:0] prefix_q;
  logic [         SUM_W-1:0]                     cap_q;
  logic                                          double_q;
  logic [   KZ_NUM_MEMS-1:0]                     run_mask_q;
  logic [    KZ_SESSION_W:0]                     count_q;
  logic [KZ_PORT_PASS_W-1:0]                     pass_q;
  logic [        PASSES-1:0][    KZ_SESSION_W:0] first_q;
  logic                                          spare_q;
  logic                                          rom_group_q;
  logic [    KZ_SESSION_W:0]                     rom_first_q;

  logic                                          load;
  logic [   KZ_NUM_MEMS-1:0]                     load_mask;
  logic                                          load_double;
  logic [   KZ_NUM_MEMS-1:0][         SUM_W-1:0] prefix;
  logic                                          start_roms;
  logic [   KZ_NUM_MEMS-1:0]                     start_mask;
  logic                                          rom_group;
  logic [    KZ_SESSION_W:0]                     rom_first;

  // A cluster without ROMs keeps the ROM group state constant
  assign rom_group = HAS_ROMS && rom_group_q;
  assign rom_first = HAS_ROMS ? rom_first_q : '1;

  // A run of ROMs alone opens with the ROM group
  assign start_roms  = HAS_ROMS && ((mask_i & ~ROMS) == '0);
  assign start_mask  = start_roms ? mask_i : (mask_i & ~ROMS);

  assign load        = start_i || (!sum_valid_q && (left_q != '0));
  assign load_mask   = start_i ? start_mask : left_q;
  assign load_double = start_i ? companions_i : double_q;

  // Inclusive prefix sum in log2(16) adder levels
  always_comb begin
    logic [KZ_NUM_MEMS-1:0][SUM_W-1:0] level;
    logic [KZ_NUM_MEMS-1:0][SUM_W-1:0] next_level;
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      level[m] = !load_mask[m] ? '0 : load_double ? weight_double[m] : weight_single[m];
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
  logic [KZ_NUM_MEMS-1:0] rest;
  logic [KZ_NUM_MEMS-1:0] next_pass_mask;
  logic [KZ_NUM_MEMS-1:0] run_roms;
  logic                   close;
  logic                   pass_done;
  logic                   pass_step;
  logic                   rom_step;

  assign lowest = pending_q & (~pending_q + 1'b1);
  assign close  = sum_valid_q && !start_i;

  always_comb begin
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      fits[m] = (prefix_q[m] <= cap_q);
    end
  end

  assign take = pending_q & (fits | lowest);
  assign rest = pending_q & ~take;

  // The RAMs of the next port pass, none after the last one and none in the
  // ROM group
  always_comb begin
    next_pass_mask = '0;
    for (int unsigned p = 1; p < PASSES; p++) begin
      if (!rom_group && (32'(pass_q) + 1 == p)) begin
        next_pass_mask = run_mask_q & pass_mask[p];
      end
    end
  end

  assign run_roms  = run_mask_q & ROMS;
  assign pass_done = close && (rest == '0);
  assign pass_step = pass_done && (next_pass_mask != '0);
  assign rom_step  = pass_done && !rom_group && (next_pass_mask == '0) && (run_roms != '0);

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
      double_q    <= 1'b0;
      run_mask_q  <= '0;
      count_q     <= (KZ_SESSION_W + 1)'(1);
      pass_q      <= '0;
      first_q     <= '1;
      first_q[0]  <= '0;
      spare_q     <= 1'b0;
      rom_group_q <= 1'b0;
      rom_first_q <= '1;
    end else begin
      sum_valid_q <= load;
      if (load) begin
        pending_q <= load_mask;
        prefix_q  <= prefix;
      end

      if (start_i) begin
        left_q     <= '0;
        cap_q      <= start_cap;
        double_q   <= companions_i;
        run_mask_q <= mask_i;
        count_q    <= '0;
        pass_q     <= '0;
        first_q    <= '1;
        first_q[0]  <= '0;
        spare_q     <= spare_region_i;
        rom_group_q <= start_roms;
        rom_first_q <= start_roms ? '0 : '1;
      end else if (close) begin
        left_q  <= pass_step ? next_pass_mask : rom_step ? run_roms : rest;
        count_q <= count_q + 1'b1;
        if (rom_step) begin
          rom_group_q <= 1'b1;
          rom_first_q <= count_q + 1'b1;
        end
        if (pass_step) begin
          pass_q <= pass_q + 1'b1;
          for (int unsigned p = 1; p < PASSES; p++) begin
            if (32'(pass_q) + 1 == p) begin
              first_q[p] <= count_q + 1'b1;
            end
          end
        end
      end else if (load) begin
        left_q <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Session of each memory and pass
  // ---------------------------------------------------------------------------
  // A RAM has one session per port pass and a ROM one session in the ROM
  // group, held in place of pass 0. The sessions are emptied at the start of
  // a run, so a pass not planned yet matches no index. A pass that the
  // memory does not have stays empty.
  localparam logic [KZ_SESSION_W-1:0] NONE = '1;

  logic [KZ_NUM_MEMS-1:0][PASSES-1:0][KZ_SESSION_W-1:0] session_of;
  logic [KZ_NUM_MEMS-1:0]                               planned_mask;

  for (genvar m = 0; m < KZ_NUM_MEMS; m++) begin : g_mem
    localparam int unsigned MEM_PASSES = kz_port_passes(MEM_CFG[m]);
    localparam logic IS_ROM = ROMS[m];

    logic [MEM_PASSES-1:0] match;

    for (genvar p = 0; p < PASSES; p++) begin : g_pass
      if (p < MEM_PASSES) begin : g_held
        logic [KZ_SESSION_W-1:0] session_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            session_q <= NONE;
          end else if (start_i) begin
            session_q <= NONE;
          end else if (close && take[m] && (IS_ROM || (32'(pass_q) == p))) begin
            session_q <= count_q[KZ_SESSION_W-1:0];
          end
        end

        assign session_of[m][p] = session_q;
        assign match[p]         = ({1'b0, session_q} == index_i);
      end else begin : g_none
        assign session_of[m][p] = NONE;
      end
    end

    assign planned_mask[m] = run_mask_q[m] && (match != '0);
  end

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  // A session closed in this cycle is passed on directly, so the first
  // session of a run is available one cycle after the start.
  logic                      fresh;
  logic                      planning;
  logic [KZ_PORT_PASS_W-1:0] planned_pass;
  logic                      planned_rom;

  assign fresh    = close && (count_q == index_i);
  assign planning = sum_valid_q || (left_q != '0);

  always_comb begin
    planned_pass = '0;
    for (int unsigned p = 0; p < PASSES; p++) begin
      if (index_i >= first_q[p]) begin
        planned_pass = KZ_PORT_PASS_W'(p);
      end
    end
  end

  // A ROM session reads port 0
  assign planned_rom    = (index_i >= rom_first);
  assign session_rom_o  = fresh ? rom_group : planned_rom;
  assign session_mask_o = fresh ? take : planned_mask;
  assign session_pass_o = session_rom_o ? '0 : fresh ? pass_q : planned_pass;
  assign ready_o        = fresh || (index_i < count_q);
  assign exists_o       = planning || (index_i < count_q);
  assign count_o        = count_q;

  // ---------------------------------------------------------------------------
  // Session depth
  // ---------------------------------------------------------------------------
  // Largest visited depth over the session looked up. A RAM without spare
  // rows is idle in a spare-region run and does not widen the session. A ROM
  // idles too, but its session still steps over its column mux.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_depth
    logic [KZ_LOG2_W-1:0] node[KZ_NUM_MEMS>>level];

    if (level == 0) begin : g_leaf
      for (genvar m = 0; m < KZ_NUM_MEMS; m++) begin : g_mem
        localparam logic [KZ_LOG2_W-1:0] MAIN_LOG2 = kz_visit_log2(MEM_CFG[m], 1'b0);
        localparam logic [KZ_LOG2_W-1:0] SPARE_LOG2 = kz_visit_log2(MEM_CFG[m], 1'b1);
        localparam logic SPARE_USED = (MEM_CFG[m].spare_rows != '0) || ROMS[m];

        logic [KZ_LOG2_W-1:0] visit_log2;

        assign visit_log2 = !spare_q ? MAIN_LOG2 : SPARE_USED ? SPARE_LOG2 : '0;
        assign node[m]    = session_mask_o[m] ? visit_log2 : '0;
      end
    end else begin : g_max
      for (genvar n = 0; n < (KZ_NUM_MEMS >> level); n++) begin : g_node
        logic [KZ_LOG2_W-1:0] left;
        logic [KZ_LOG2_W-1:0] right;

        assign left    = g_depth[level-1].node[2*n];
        assign right   = g_depth[level-1].node[2*n+1];
        assign node[n] = (left > right) ? left : right;
      end
    end
  end

  assign session_log2_o = g_depth[LEVELS].node[0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [KZ_NUM_MEMS-1:0] pass_members;
  logic [ KZ_SESSION_W:0] pass_first;
  logic [KZ_NUM_MEMS-1:0] remaining;
  logic [ KZ_MEM_IDX_W:0] boundary;

  // The group being planned is a RAM pass or the ROM group
  always_comb begin
    pass_members = '0;
    pass_first   = '0;
    for (int unsigned p = 0; p < PASSES; p++) begin
      if (32'(pass_q) == p) begin
        pass_members = run_mask_q & pass_mask[p];
        pass_first   = first_q[p];
      end
    end
    if (rom_group) begin
      pass_members = run_roms;
      pass_first   = rom_first;
    end
  end

  // Lowest memory of the current group still to plan, KZ_NUM_MEMS for none
  assign remaining = left_q | (sum_valid_q ? pending_q : '0);

  always_comb begin
    boundary = (KZ_MEM_IDX_W + 1)'(KZ_NUM_MEMS);
    for (int m = KZ_NUM_MEMS - 1; m >= 0; m--) begin
      if (remaining[m]) begin
        boundary = (KZ_MEM_IDX_W + 1)'(m);
      end
    end
  end

  // RAM passes before the current one are planned in full and later ones not
  // at all. A RAM of the current pass is planned, left or pending, and a
  // planned session is closed and lies within the sessions of its pass, all
  // of them before the ROM group.
  for (genvar m = 0; m < KZ_NUM_MEMS; m++) begin : g_check_mem
    if (ROMS[m]) begin : g_rom
      logic                  planned;
      logic                  member;
      logic [KZ_SESSION_W:0] session;

      assign planned = (session_of[m][0] != NONE);
      assign member  = run_mask_q[m];
      assign session = {1'b0, session_of[m][0]};

      `KZ_ASSERT(a_rom_closed, !planned || member && (rom_first <= session) && (session < count_q),
                 clk_i, rst_ni)
      `KZ_ASSERT(a_rom_later, rom_group || !planned, clk_i, rst_ni)
      `KZ_ASSERT(a_rom_below, !planned || ((KZ_MEM_IDX_W + 1)'(m) < boundary), clk_i, rst_ni)
      `KZ_ASSERT(a_rom_now, !rom_group || !member || ($countones(
                 {planned, left_q[m], sum_valid_q && pending_q[m]}) == 1), clk_i, rst_ni)
    end else begin : g_ram
      for (genvar p = 0; p < PASSES; p++) begin : g_check_pass
        logic                  planned;
        logic                  member;
        logic [KZ_SESSION_W:0] session;
        logic [KZ_SESSION_W:0] pass_end;

        assign planned  = (session_of[m][p] != NONE);
        assign member   = run_mask_q[m] && pass_mask[p][m];
        assign session  = {1'b0, session_of[m][p]};
        assign pass_end = (p + 1 < PASSES) ? first_q[(p+1)%PASSES] : rom_first;

        `KZ_ASSERT(a_planned_closed, !planned || member && (session < count_q), clk_i, rst_ni)
        `KZ_ASSERT(
            a_planned_pass,
            !planned || (first_q[p] <= session) && (session < pass_end) && (session < rom_first),
            clk_i, rst_ni)
        `KZ_ASSERT(a_pass_before, (32'(pass_q) <= p) || !member || planned, clk_i, rst_ni)
        `KZ_ASSERT(a_group_before, !rom_group || !member || planned, clk_i, rst_ni)
        if (p > 0) begin : g_later
          `KZ_ASSERT(a_pass_after, (32'(pass_q) >= p) || !planned, clk_i, rst_ni)
        end
        `KZ_ASSERT(
            a_planned_below,
            (32'(pass_q) != p) || rom_group || !planned || ((KZ_MEM_IDX_W + 1)'(m) < boundary),
            clk_i, rst_ni)
        `KZ_ASSERT(a_pass_now, (32'(pass_q) != p) || !member || ($countones(
                   {planned, left_q[m], sum_valid_q && pending_q[m]}) == 1), clk_i, rst_ni)
      end
    end
  end

  // The first session of every pass so far, in rising order. Memories are
  // planned in index order and every session takes one at least, so a pass
  // has no more sessions than memories below the first one still to plan.
  for (genvar p = 1; p < PASSES; p++) begin : g_check_first
    `KZ_ASSERT(a_first_rising, (32'(pass_q) < p) || (first_q[p-1] < first_q[p]), clk_i, rst_ni)
    `KZ_ASSERT(a_first_step,
               (32'(pass_q) < p) || ({1'b0, first_q[p]} <= {1'b0, first_q[p-1]} +
               (KZ_SESSION_W + 2)'(KZ_NUM_MEMS)),
               clk_i, rst_ni)
    `KZ_ASSERT(a_first_empty, (32'(pass_q) >= p) || (first_q[p] == '1), clk_i, rst_ni)
    `KZ_ASSERT(a_first_members,
               (32'(pass_q) < p) || ({1'b0, first_q[p]} <= {1'b0, first_q[p-1]} +
               (KZ_SESSION_W + 2)'($countones(
               run_mask_q & pass_mask[p-1]))), clk_i, rst_ni)
  end

  // The ROM group follows the last RAM pass, or opens a run of ROMs alone
  if (HAS_ROMS) begin : g_check_group
    logic                  run_has_rams;
    logic [KZ_SESSION_W:0] last_first;
    logic [KZ_NUM_MEMS-1:0] last_members;

    assign run_has_rams = ((run_mask_q & ~ROMS) != '0);

    always_comb begin
      last_first   = '0;
      last_members = '0;
      for (int unsigned p = 0; p < PASSES; p++) begin
        if (32'(pass_q) == p) begin
          last_first   = first_q[p];
          last_members = pass_mask[p];
        end
      end
    end

    `KZ_ASSERT(a_group_first, rom_group || (rom_first == '1), clk_i, rst_ni)
    `KZ_ASSERT(a_group_after,
               !rom_group || (run_has_rams ? (last_first < rom_first) &&
               ({1'b0, rom_first} <= {1'b0, last_first} + (KZ_SESSION_W + 2)'(KZ_NUM_MEMS))
               : (rom_first == '0) && (pass_q == '0)),
               clk_i, rst_ni)
    `KZ_ASSERT(a_group_members,
               !rom_group || !run_has_rams || ({1'b0, rom_first} <= {1'b0, last_first} +
               (KZ_SESSION_W + 2)'($countones(
               run_mask_q & ~ROMS & last_members))), clk_i, rst_ni)
    `KZ_ASSERT(a_group_roms, !rom_group || (run_roms != '0), clk_i, rst_ni)
    `KZ_ASSERT(a_group_rams, run_has_rams || rom_group || (run_mask_q == '0), clk_i, rst_ni)
  end

  `KZ_ASSERT(a_first_zero, first_q[0] == '0, clk_i, rst_ni)
  `KZ_ASSERT(a_first_counted, pass_first <= count_q, clk_i, rst_ni)
  `KZ_ASSERT(a_pass_sessions,
             {1'b0, count_q} <= {1'b0, pass_first} + (KZ_SESSION_W + 2)'(boundary), clk_i, rst_ni)
  `KZ_ASSERT(
      a_pass_planned,
      (run_mask_q == '0) || {1'b0, count_q} <= {1'b0, pass_first} + (KZ_SESSION_W + 2)'($countones
      (pass_members & ~remaining)), clk_i, rst_ni)
  `KZ_ASSERT(a_sets_in_pass, ((left_q | (sum_valid_q ? pending_q : '0)) & ~pass_members) == '0,
             clk_i, rst_ni)
  `KZ_ASSERT(a_plan_done, planning || (next_pass_mask == '0), clk_i, rst_ni)
  `KZ_ASSERT(a_plan_roms, planning || rom_group || (run_roms == '0), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_take_empty, close && (pending_q != '0) && (take == '0), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_close_empty, close && (pending_q == '0), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_count_over, count_q > (KZ_SESSION_W + 1)'(COUNT_MAX), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_pass_over, 32'(pass_q) >= PASSES, clk_i, rst_ni)
  `KZ_ASSERT(a_take_in_run, !close || ((take & ~run_mask_q) == '0), clk_i, rst_ni)
  `KZ_ASSERT(a_take_in_pass, !close || ((take & ~pass_members) == '0), clk_i, rst_ni)
  `KZ_ASSERT(a_session_kind, !ready_o || ((session_mask_o & (session_rom_o ? ~ROMS : ROMS)) == '0),
             clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(a_plan_known, {ready_o, exists_o, count_o, session_pass_o, session_rom_o},
                   clk_i, rst_ni)

endmodule
