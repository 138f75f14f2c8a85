// =============================================================================
// kz_diag_props.sv : record FIFO, grant and verdict properties of kz_diag
// =============================================================================

`include "kz_assert.svh"

module kz_diag_props
  import kz_pkg::*;
#(
    parameter kz_cluster_cfg_t MEM_CFG = KZ_DEFAULT_CFG,
    parameter int unsigned     READS   = 2 * KZ_NUM_MEMS,
    parameter int unsigned     ENTRY_W = $bits(kz_ctx_t) + READS
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of kz_diag
    input logic                     start_i,
    input logic                     session_start_i,
    input logic                     record_en,
    input logic                     read_issued,
    input logic                     credit_o,
    input logic                     grant_valid_o,
    input logic [  KZ_NUM_MEMS-1:0] fail_i,
    input logic [  KZ_NUM_MEMS-1:0] comp_fail_i,
    input logic [   KZ_TDATA_W-1:0] syndrome_i,
    input logic                     pass_end,
    input logic [  KZ_NUM_MEMS-1:0] verdict_i,
    input logic                     idle_o,
    input logic                     rec_valid_o,
    input logic                     rec_pop_i,
    input logic [KZ_FIFO_CNT_W-1:0] record_count,

    // Read tracking of the intake
    input logic [     KZ_FAIL_LAT-1:0] read_pipe,
    input logic [KZ_PENDING_CNT_W-1:0] in_flight,
    input logic [     KZ_NUM_MEMS-1:0] fail_mask,
    input logic                        stopped,
    input logic [      KZ_COUNT_W-1:0] stop_remaining,

    // Pending-op queue
    // Only the fail bits of each entry are checked, primary bits in the low
    // half and companion bits above them
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [        KZ_PENDING_DEPTH-1:0][ENTRY_W-1:0] entries,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [$clog2(KZ_PENDING_DEPTH)-1:0]              queue_wr_ptr,
    input logic [$clog2(KZ_PENDING_DEPTH)-1:0]              queue_rd_ptr,
    input logic [        KZ_PENDING_CNT_W-1:0]              queue_count,
    input logic [                   READS-1:0]              granted,
    input logic                                             grant,
    input logic [                   READS-1:0]              lowest,
    input logic                                             retire,
    input logic [                   READS-1:0]              head_walk,
    input logic [           KZ_FIFO_CNT_W-1:0]              reserved,

    // Record FIFO
    input logic                             write,
    input logic                             ctx_valid,
    input logic [         KZ_GRANT_LAT-2:0] line_valid,
    input logic [$clog2(KZ_FIFO_DEPTH)-1:0] wr_ptr,
    input logic [$clog2(KZ_FIFO_DEPTH)-1:0] rd_ptr
);

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned FIFO_PTR_W  = $clog2(KZ_FIFO_DEPTH);
  localparam int unsigned LEVEL_W     = KZ_FIFO_CNT_W + 1;
  localparam int unsigned TRACK_W     = KZ_PENDING_CNT_W + 1;
  localparam int unsigned QUEUE_PTR_W = $clog2(KZ_PENDING_DEPTH);
  // verilog_format: on

  function automatic logic [KZ_NUM_MEMS-1:0] companion_mems(input kz_cluster_cfg_t cfg);
    logic [KZ_NUM_MEMS-1:0] mems;
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      mems[m] = kz_takes_companion(cfg[m]);
    end
    return mems;
  endfunction

  localparam logic [KZ_NUM_MEMS-1:0] COMP_MEMS = companion_mems(MEM_CFG);

  // ---------------------------------------------------------------------------
  // Reference delay lines and counters
  // ---------------------------------------------------------------------------
  logic [  KZ_FAIL_LAT-1:0] read_delay_q;
  logic [  KZ_FAIL_LAT-1:0] end_delay_q;
  logic [  KZ_NUM_MEMS-1:0] verdict_q;
  logic                     start_q;
  logic [ KZ_GRANT_LAT-1:0] grant_delay_q;
  logic [      LEVEL_W-1:0] level_q;
  logic                     popped;
  logic                     credit_past_q;
  logic [KZ_FIFO_CNT_W-1:0] records_on_way;

  assign popped         = rec_pop_i && rec_valid_o;
  assign records_on_way = KZ_FIFO_CNT_W'($countones({grant_valid_o, ctx_valid, line_valid}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_delay_q   <= '0;
      end_delay_q    <= '0;
      verdict_q      <= '0;
      start_q        <= 1'b0;
      grant_delay_q  <= '0;
      level_q        <= '0;
      credit_past_q  <= 1'b1;
    end else begin
      credit_past_q <= credit_o;
      read_delay_q  <= {read_delay_q[KZ_FAIL_LAT-2:0], read_issued};
      end_delay_q   <= {end_delay_q[KZ_FAIL_LAT-2:0], pass_end};
      verdict_q     <= verdict_i;
      start_q       <= start_i;
      grant_delay_q <= {grant_delay_q[KZ_GRANT_LAT-2:0], grant_valid_o};
      level_q       <= level_q + LEVEL_W'(write) - LEVEL_W'(popped);
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  `KZ_ASSUME(e_read_credit, !(record_en && read_issued) || $past(credit_o), clk_i, rst_ni)
  `KZ_ASSUME(e_fail_late, read_delay_q[KZ_FAIL_LAT-1] || ((fail_i | comp_fail_i) == '0), clk_i,
             rst_ni)
  `KZ_ASSUME(e_comp_fail_slot, (comp_fail_i & ~COMP_MEMS) == '0, clk_i, rst_ni)
  `KZ_ASSUME(e_verdict_late, end_delay_q[KZ_FAIL_LAT-1] || (verdict_i == '0), clk_i, rst_ni)
  `KZ_ASSUME(e_syndrome_late, grant_delay_q[KZ_GRANT_LAT-1] == (syndrome_i != '0), clk_i, rst_ni)
  `KZ_ASSUME(e_pop_valid, !rec_pop_i || rec_valid_o, clk_i, rst_ni)
  `KZ_ASSUME(e_session_idle, !session_start_i || idle_o, clk_i, rst_ni)
  `KZ_ASSUME(e_record_en_idle, (record_en == $past(record_en)) || $past(idle_o), clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Record FIFO
  // ---------------------------------------------------------------------------
  `KZ_ASSERT(a_fifo_level, record_count == KZ_FIFO_CNT_W'(level_q), clk_i, rst_ni)
  `KZ_ASSERT(a_fifo_bound, level_q <= LEVEL_W'(KZ_FIFO_DEPTH), clk_i, rst_ni)
  `KZ_ASSERT(a_fifo_pointers, wr_ptr - rd_ptr == level_q[FIFO_PTR_W-1:0], clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_fifo_write_full, write && (level_q == LEVEL_W'(KZ_FIFO_DEPTH)), clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Grants
  // ---------------------------------------------------------------------------
  // Every grant writes exactly one record, KZ_GRANT_LAT cycles later. A
  // grant takes one fail bit of the head entry that was not granted before,
  // and the entry retires with the grant that takes its last bit.
  logic grant_fresh;

  assign grant_fresh = (lowest != '0) && ((lowest & (lowest - 1'b1)) == '0) &&
                       ((lowest & ~(head_walk & ~granted)) == '0);

  `KZ_ASSERT(a_grant_writes, write == grant_delay_q[KZ_GRANT_LAT-1], clk_i, rst_ni)
  `KZ_ASSERT(a_grant_fresh, !grant || grant_fresh, clk_i, rst_ni)
  `KZ_ASSERT(a_entry_complete, !retire || ((granted | lowest) == head_walk), clk_i, rst_ni)
  `KZ_ASSERT(a_reserve_balance, reserved == record_count + records_on_way, clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------
  `KZ_ASSERT(a_flight_count, in_flight == KZ_PENDING_CNT_W'($countones(read_pipe)), clk_i, rst_ni)
  // A read may be issued in any cycle after a credit, so two credits and the
  // tracked reads must fit the queue
  `KZ_ASSERT(
      a_credit_budget,
      !record_en || (TRACK_W'(in_flight) + TRACK_W'(queue_count) + TRACK_W'(credit_past_q) + TRACK_W'(credit_o) <= TRACK_W'(KZ_PENDING_DEPTH)),
      clk_i, rst_ni)
  `KZ_ASSERT(a_queue_unused, record_en || (queue_count == '0), clk_i, rst_ni)
  `KZ_ASSERT(a_stop_remaining, stopped || (stop_remaining != '0), clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Verdicts
  // ---------------------------------------------------------------------------
  // A pass end holds idle_o low up to its verdict slot, and the verdicts are
  // in fail_mask one cycle later
  `KZ_ASSERT(a_end_busy, !(pass_end || (end_delay_q != '0)) || !idle_o, clk_i, rst_ni)
  `KZ_ASSERT(a_verdict_mask, start_q || ((verdict_q & ~fail_mask) == '0), clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Pending-op queue
  // ---------------------------------------------------------------------------
  `KZ_ASSERT(a_queue_bound, queue_count <= KZ_PENDING_CNT_W'(KZ_PENDING_DEPTH), clk_i, rst_ni)
  `KZ_ASSERT(a_queue_pointers, queue_wr_ptr - queue_rd_ptr == queue_count[QUEUE_PTR_W-1:0], clk_i,
             rst_ni)
  `KZ_ASSERT(a_granted_head, (granted & ~head_walk) == '0, clk_i, rst_ni)
  `KZ_ASSERT(a_granted_partial, (queue_count == '0) || (granted != head_walk), clk_i, rst_ni)
  `KZ_ASSERT(a_granted_empty, (queue_count != '0) || (granted == '0), clk_i, rst_ni)

  // Every stored entry holds at least one failing read
  for (genvar e = 0; e < KZ_PENDING_DEPTH; e++) begin : g_entry
    logic [QUEUE_PTR_W-1:0] offset;

    assign offset = QUEUE_PTR_W'(e) - queue_rd_ptr;

    `KZ_ASSERT(a_entry_bits,
               (KZ_PENDING_CNT_W'(offset) >= queue_count) || (entries[e][READS-1:0] != '0), clk_i,
               rst_ni)
  end

endmodule

bind kz_diag kz_diag_props #(
    .MEM_CFG(MEM_CFG)
) u_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (start_i),
    .session_start_i(session_start_i),
    .record_en      (run_cfg_i.record_en),
    .read_issued    (read_issued),
    .credit_o       (credit_o),
    .grant_valid_o  (grant_valid_o),
    .fail_i         (fail_i),
    .comp_fail_i    (comp_fail_i),
    .syndrome_i     (syndrome_i),
    .pass_end       (op_i.pass_end),
    .verdict_i      (verdict_i),
    .idle_o         (idle_o),
    .rec_valid_o    (rec_valid_o),
    .rec_pop_i      (rec_pop_i),
    .record_count   (record_count),
    .read_pipe      (u_intake.read_pipe_q),
    .in_flight      (u_intake.in_flight_q),
    .fail_mask      (u_intake.fail_mask_q),
    .stopped        (u_intake.stopped_q),
    .stop_remaining (u_intake.remaining_q),
    .entries        (u_queue.u_pending.mem_q),
    .queue_wr_ptr   (u_queue.wr_ptr_q),
    .queue_rd_ptr   (u_queue.rd_ptr_q),
    .queue_count    (u_queue.count_q),
    .granted        (u_queue.granted_q),
    .grant          (u_queue.grant),
    .lowest         (u_queue.lowest),
    .retire         (u_queue.retire),
    .head_walk      (u_queue.walk),
    .reserved       (u_queue.reserved_q),
    .write          (u_record.write),
    .ctx_valid      (u_record.ctx_valid_q),
    .line_valid     (u_record.line_valid_q),
    .wr_ptr         (u_record.wr_ptr_q),
    .rd_ptr         (u_record.rd_ptr_q)
);
