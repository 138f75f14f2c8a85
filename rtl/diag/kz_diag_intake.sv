// =============================================================================
// kz_diag_intake.sv : fail intake, stop-on-nth and fail counters
// =============================================================================

`include "kz_assert.svh"

module kz_diag_intake
  import kz_pkg::*;
#(
    parameter kz_cluster_cfg_t MEM_CFG = KZ_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Run control
    input logic                      start_i,
    input logic                      rom_i,
    input kz_stop_e                  stop_mode_i,
    input logic     [KZ_COUNT_W-1:0] stop_count_i,

    // Sequencer issue register, read for valid, write, comp and pass_end only
    /* verilator lint_off UNUSEDSIGNAL */
    input kz_op_t  op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input kz_ctx_t ctx_i,
    input logic    seq_pausing_i,
    input logic    seq_frozen_i,

    // Fails and failing signatures, KZ_FAIL_LAT cycles after their op
    input logic [KZ_NUM_MEMS-1:0] fail_i,
    input logic [KZ_NUM_MEMS-1:0] comp_fail_i,
    input logic [KZ_NUM_MEMS-1:0] verdict_i,

    // Counted fails towards the pending-op queue
    output logic                      push_valid_o,
    output kz_ctx_t                   push_ctx_o,
    output logic    [KZ_NUM_MEMS-1:0] push_bits_o,
    output logic    [KZ_NUM_MEMS-1:0] push_comp_bits_o,

    // Tracking and results
    output logic    [KZ_PENDING_CNT_W-1:0]                 reads_in_flight_o,
    output logic                                           rom_reads_o,
    output logic                                           stop_o,
    output kz_ctx_t                                        stop_point_o,
    output logic    [     KZ_NUM_MEMS-1:0][KZ_COUNT_W-1:0] fail_count_o,
    output logic    [     KZ_NUM_MEMS-1:0]                 fail_mask_o,
    output logic                                           saturated_o,
    output logic    [      KZ_CYCLE_W-1:0]                 frozen_cycles_o,
    output logic    [      KZ_CYCLE_W-1:0]                 pause_cycles_o
);

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned           RING_W      = $bits(kz_ctx_t);
  localparam int unsigned           RING_PTR_W  = $clog2(KZ_FAIL_LAT);
  localparam int unsigned           READS       = 2 * KZ_NUM_MEMS;
  localparam int unsigned           PREFIX_W    = $clog2(READS) + 1;
  localparam int unsigned           PREFIX_LVLS = $clog2(READS);
  localparam logic [RING_PTR_W-1:0] RING_LAST   = RING_PTR_W'(KZ_FAIL_LAT - 1);
  localparam logic [KZ_COUNT_W-1:0] COUNT_MAX   = '1;
  localparam logic [KZ_CYCLE_W-1:0] CYCLE_MAX   = '1;
  // verilog_format: on

  // Memories whose slot has a companion compare path
  function automatic logic [KZ_NUM_MEMS-1:0] companion_mems(input kz_cluster_cfg_t cfg);
    logic [KZ_NUM_MEMS-1:0] mems;
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      mems[m] = kz_takes_companion(cfg[m]);
    end
    return mems;
  endfunction

  // verilog_format: off  Verible does not align localparam values
  localparam logic [KZ_NUM_MEMS-1:0] COMP_MEMS = companion_mems(MEM_CFG);
  localparam logic [KZ_NUM_MEMS-1:0] ROM_MEMS  = kz_rom_mask(MEM_CFG);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Read tracking
  // ---------------------------------------------------------------------------
  // Every op that reads, as a read or through a companion, takes a slot. A
  // pass end takes one too, so its verdicts arrive with intake_valid. The
  // reads of a ROM session compare nothing and take no slot, but its end
  // marker does.
  logic                        read_issued;
  logic                        rom_read;
  logic [     KZ_FAIL_LAT-1:0] read_pipe_q;
  logic [     KZ_FAIL_LAT-1:0] rom_pipe_q;
  logic                        intake_valid;
  logic [KZ_PENDING_CNT_W-1:0] in_flight_q;
  logic [KZ_PENDING_CNT_W-1:0] in_flight_d;

  assign rom_read     = rom_i && op_i.valid;
  assign read_issued  = (op_i.valid && !rom_i && (!op_i.write || (op_i.comp != KZ_COMP_NONE))) ||
                        op_i.pass_end;
  assign intake_valid = read_pipe_q[KZ_FAIL_LAT-1];

  always_comb begin
    in_flight_d = in_flight_q;
    if (read_issued && !intake_valid) begin
      in_flight_d = in_flight_q + 1'b1;
    end else if (!read_issued && intake_valid) begin
      in_flight_d = in_flight_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pipe_q <= '0;
      rom_pipe_q  <= '0;
      in_flight_q <= '0;
    end else begin
      read_pipe_q <= {read_pipe_q[KZ_FAIL_LAT-2:0], read_issued};
      rom_pipe_q  <= {rom_pipe_q[KZ_FAIL_LAT-2:0], rom_read};
      in_flight_q <= in_flight_d;
    end
  end

  assign reads_in_flight_o = in_flight_q;
  assign rom_reads_o       = rom_pipe_q != '0;

  // ---------------------------------------------------------------------------
  // Context ring
  // ---------------------------------------------------------------------------
  // The ring is as long as the fail latency, so the entry about to be
  // overwritten is the context of the op whose fail vector arrives now.
  logic    [RING_PTR_W-1:0] ring_ptr_q;
  logic    [    RING_W-1:0] ring_rdata;
  kz_ctx_t                  intake_ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_ptr_q <= '0;
    end else if (ring_ptr_q == RING_LAST) begin
      ring_ptr_q <= '0;
    end else begin
      ring_ptr_q <= ring_ptr_q + 1'b1;
    end
  end

  kz_ram_1r1w #(
      .WIDTH(RING_W),
      .DEPTH(KZ_FAIL_LAT)
  ) u_ctx_ring (
      .clk_i  (clk_i),
      .we_i   (1'b1),
      .waddr_i(ring_ptr_q),
      .wdata_i(ctx_i),
      .raddr_i(ring_ptr_q),
      .rdata_o(ring_rdata)
  );

  assign intake_ctx = kz_ctx_t'(ring_rdata);

  // ---------------------------------------------------------------------------
  // Stop-on-nth
  // ---------------------------------------------------------------------------
  // Fails are numbered in record order, so the primary read of memory m sits
  // at position 2m of the walk vector and its companion at 2m + 1.
  logic    [KZ_NUM_MEMS-1:0]               comp_vec;
  logic    [      READS-1:0]               fail_vec;
  logic    [      READS-1:0][PREFIX_W-1:0] prefix;
  logic                                    stop_enabled;
  logic    [ KZ_COUNT_W-1:0]               stop_target;
  logic    [ KZ_COUNT_W-1:0]               remaining_q;
  logic                                    remaining_large;
  logic    [      READS-1:0]               in_window;
  logic                                    stop_hit;
  logic    [      READS-1:0]               counted;
  logic    [   PREFIX_W-1:0]               counted_total;
  logic                                    stopped_q;
  kz_ctx_t                                 stop_point_q;

  assign comp_vec = comp_fail_i & COMP_MEMS;

  always_comb begin
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      fail_vec[2*m]   = intake_valid && fail_i[m];
      fail_vec[2*m+1] = intake_valid && comp_vec[m];
    end
  end

  // Inclusive prefix count in log2(32) adder levels
  always_comb begin
    logic [READS-1:0][PREFIX_W-1:0] level;
    logic [READS-1:0][PREFIX_W-1:0] next_level;
    for (int unsigned i = 0; i < READS; i++) begin
      level[i] = PREFIX_W'(fail_vec[i]);
    end
    for (int unsigned l = 0; l < PREFIX_LVLS; l++) begin
      next_level = level;
      for (int unsigned i = 1 << l; i < READS; i++) begin
        next_level[i] = level[i] + level[i-(1<<l)];
      end
      level = next_level;
    end
    prefix = level;
  end

  // The fail count still allowed is loaded at start_i and counted down, so the
  // intake path holds one 27-bit carry chain only. The setup must be valid in
  // the start_i cycle.
  assign stop_enabled = (stop_mode_i == KZ_STOP_FIRST) || (stop_mode_i == KZ_STOP_NTH);
  assign stop_target     = ((stop_mode_i == KZ_STOP_NTH) && (stop_count_i > KZ_COUNT_W'(1)))
                           ? stop_count_i : KZ_COUNT_W'(1);
  assign remaining_large = |remaining_q[KZ_COUNT_W-1:PREFIX_W];

  always_comb begin
    for (int unsigned i = 0; i < READS; i++) begin
      in_window[i] = remaining_large || (prefix[i] <= remaining_q[PREFIX_W-1:0]);
    end
  end

  assign stop_hit = stop_enabled && !stopped_q && !remaining_large &&
                    (prefix[READS-1] >= remaining_q[PREFIX_W-1:0]);

  always_comb begin
    if (stopped_q) begin
      counted = '0;
    end else if (stop_enabled) begin
      counted = fail_vec & in_window;
    end else begin
      counted = fail_vec;
    end
  end

  assign counted_total = stop_hit ? remaining_q[PREFIX_W-1:0] : prefix[READS-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q  <= KZ_COUNT_W'(1);
      stopped_q    <= 1'b0;
      stop_point_q <= '0;
    end else if (start_i) begin
      remaining_q  <= stop_target;
      stopped_q    <= 1'b0;
      stop_point_q <= '0;
    end else if (stop_enabled && !stopped_q) begin
      remaining_q <= remaining_q - KZ_COUNT_W'(counted_total);
      if (stop_hit) begin
        stopped_q    <= 1'b1;
        stop_point_q <= intake_ctx;
      end
    end
  end

  assign stop_o       = stopped_q;
  assign stop_point_o = stop_point_q;

  // Counted fails by memory
  logic [KZ_NUM_MEMS-1:0] counted_primary;
  logic [KZ_NUM_MEMS-1:0] counted_comp;

  always_comb begin
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      counted_primary[m] = counted[2*m];
      counted_comp[m]    = counted[2*m+1];
    end
  end

  assign push_valid_o     = |counted;
  assign push_ctx_o       = intake_ctx;
  assign push_bits_o      = counted_primary;
  assign push_comp_bits_o = counted_comp;

  // ---------------------------------------------------------------------------
  // Fail counters
  // ---------------------------------------------------------------------------
  // A failing signature only marks its memory. It is never counted, so it
  // cannot reach the queue, the stop count or a saturated counter. A memory
  // can count two fails in one cycle, its primary read and its companion.
  logic [KZ_NUM_MEMS-1:0][KZ_COUNT_W-1:0] fail_count_q;
  logic [KZ_NUM_MEMS-1:0][KZ_COUNT_W-1:0] fail_count_d;
  logic [KZ_NUM_MEMS-1:0]                 fail_mask_q;
  logic [KZ_NUM_MEMS-1:0]                 saturated;

  always_comb begin
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      logic [KZ_COUNT_W:0] sum;
      sum = {1'b0, fail_count_q[m]} + (KZ_COUNT_W + 1)'(counted_primary[m]) +
          (KZ_COUNT_W + 1)'(counted_comp[m]);
      fail_count_d[m] = sum[KZ_COUNT_W] ? COUNT_MAX : sum[KZ_COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_count_q <= '0;
      fail_mask_q  <= '0;
    end else if (start_i) begin
      fail_count_q <= '0;
      fail_mask_q  <= '0;
    end else begin
      fail_count_q <= fail_count_d;
      fail_mask_q  <= fail_mask_q | counted_primary | counted_comp | verdict_i;
    end
  end

  always_comb begin
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      saturated[m] = (fail_count_q[m] == COUNT_MAX);
    end
  end

  assign fail_count_o = fail_count_q;
  assign fail_mask_o  = fail_mask_q;
  assign saturated_o  = |saturated;

  // ---------------------------------------------------------------------------
  // Cycle counters
  // ---------------------------------------------------------------------------
  logic [KZ_CYCLE_W-1:0] frozen_cycles_q;
  logic [KZ_CYCLE_W-1:0] pause_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frozen_cycles_q <= '0;
      pause_cycles_q  <= '0;
    end else if (start_i) begin
      frozen_cycles_q <= '0;
      pause_cycles_q  <= '0;
    end else begin
      if (seq_frozen_i && (frozen_cycles_q != CYCLE_MAX)) begin
        frozen_cycles_q <= frozen_cycles_q + 1'b1;
      end
      if (seq_pausing_i && (pause_cycles_q != CYCLE_MAX)) begin
        pause_cycles_q <= pause_cycles_q + 1'b1;
      end
    end
  end

  assign frozen_cycles_o = frozen_cycles_q;
  assign pause_cycles_o  = pause_cycles_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_NEVER(a_flight_over, in_flight_q > KZ_PENDING_CNT_W'(KZ_FAIL_LAT), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_stale_fail, !intake_valid && ((fail_i | comp_fail_i) != '0), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_comp_fail_slot, (comp_fail_i & ~COMP_MEMS) != '0, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_stale_verdict, !intake_valid && (verdict_i != '0), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_remaining_zero, stop_enabled && !stopped_q && (remaining_q == '0), clk_i,
                   rst_ni)
  `KZ_ASSERT_KNOWN(a_stop_known, stop_o, clk_i, rst_ni)

  // A ROM session reaches neither the queue nor a counter nor the stop count
  logic rom_intake;

  assign rom_intake = rom_pipe_q[KZ_FAIL_LAT-1];

  `KZ_ASSERT_NEVER(a_rom_fail, rom_intake && ((fail_i | comp_fail_i) != '0), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_rom_counted, rom_intake && (push_valid_o || (counted_total != '0)), clk_i,
                   rst_ni)
  `KZ_ASSERT_NEVER(a_rom_mem_counted, ((counted_primary | counted_comp) & ROM_MEMS) != '0, clk_i,
                   rst_ni)

  for (genvar m = 0; m < KZ_NUM_MEMS; m++) begin : g_rom_count
    `KZ_ASSERT_NEVER(a_rom_mem_count, ROM_MEMS[m] && (fail_count_q[m] != '0), clk_i, rst_ni)
  end

endmodule
