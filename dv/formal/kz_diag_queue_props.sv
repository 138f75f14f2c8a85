// =============================================================================
// kz_diag_queue_props.sv : grant order and companion properties of the queue
// =============================================================================

`include "kz_assert.svh"

module kz_diag_queue_props
  import kz_pkg::*;
#(
    parameter int unsigned NUM_MEMS   = KZ_NUM_MEMS,
    parameter int unsigned DEPTH      = KZ_PENDING_DEPTH,
    parameter int unsigned FIFO_DEPTH = KZ_FIFO_DEPTH,
    parameter int unsigned MEM_IDX_W  = $clog2(NUM_MEMS),
    parameter int unsigned COUNT_W    = $clog2(DEPTH) + 1,
    parameter int unsigned READS      = 2 * NUM_MEMS,
    parameter int unsigned ENTRY_W    = $bits(kz_ctx_t) + READS
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of kz_diag_queue
    input logic                 abort_i,
    input logic                 session_start_i,
    input logic                 push_valid_i,
    input logic [ NUM_MEMS-1:0] push_bits_i,
    input logic [ NUM_MEMS-1:0] push_comp_bits_i,
    input logic                 fifo_pop_i,
    input logic                 grant_valid_o,
    input logic [MEM_IDX_W-1:0] grant_mem_o,
    input logic                 grant_comp_o,

    // Queue state
    // Only the fail bits of each entry are checked, primary bits in the low
    // half and companion bits above them
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [           DEPTH-1:0][ENTRY_W-1:0] entries,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [   $clog2(DEPTH)-1:0]              wr_ptr,
    input logic [   $clog2(DEPTH)-1:0]              rd_ptr,
    input logic [         COUNT_W-1:0]              count,
    input logic                                     push,
    input logic [           READS-1:0]              granted,
    input logic                                     grant,
    input logic [           READS-1:0]              lowest,
    input logic                                     retire,
    input logic [           READS-1:0]              head_walk,
    input logic [$clog2(FIFO_DEPTH):0]              reserved
);

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned QUEUE_PTR_W = $clog2(DEPTH);
  localparam int unsigned READ_IDX_W  = $clog2(READS);
  localparam int unsigned PENDING_W   = COUNT_W + 1;
  // verilog_format: on

  // Walk position of the grant, 2m for the primary read of memory m and
  // 2m + 1 for its companion
  logic [READ_IDX_W-1:0] grant_pos;

  always_comb begin
    grant_pos = '0;
    for (int unsigned i = 0; i < READS; i++) begin
      if (lowest[i]) begin
        grant_pos = READ_IDX_W'(i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Grants of the head entry
  // ---------------------------------------------------------------------------
  logic [READ_IDX_W-1:0] last_pos_q;
  logic                  grant_q;
  logic [READ_IDX_W-1:0] grant_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pos_q     <= '0;
      grant_q        <= 1'b0;
      grant_pos_q    <= '0;
    end else begin
      if (grant) begin
        last_pos_q <= grant_pos;
      end
      grant_q     <= grant;
      grant_pos_q <= grant_pos;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The credit check keeps a free entry for every push, the intake pushes
  // only ops with a counted fail, and the record FIFO pops only what was
  // granted
  `KZ_ASSUME(e_push_room, !push || (count < COUNT_W'(DEPTH)), clk_i, rst_ni)
  `KZ_ASSUME(e_push_bits, !push_valid_i || ((push_bits_i | push_comp_bits_i) != '0), clk_i, rst_ni)
  `KZ_ASSUME(e_pop_reserved, !fifo_pop_i || (reserved != '0), clk_i, rst_ni)
  `KZ_ASSUME(e_session_idle, !session_start_i || (count == '0), clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Queue state
  // ---------------------------------------------------------------------------
  `KZ_ASSERT(a_queue_bound, count <= COUNT_W'(DEPTH), clk_i, rst_ni)
  `KZ_ASSERT(a_queue_pointers, wr_ptr - rd_ptr == count[QUEUE_PTR_W-1:0], clk_i, rst_ni)
  `KZ_ASSERT(a_granted_head, (granted & ~head_walk) == '0, clk_i, rst_ni)
  `KZ_ASSERT(a_granted_partial, (count == '0) || (granted != head_walk), clk_i, rst_ni)
  `KZ_ASSERT(a_granted_empty, (count != '0) || (granted == '0), clk_i, rst_ni)
  `KZ_ASSERT(a_entry_complete, !retire || ((granted | lowest) == head_walk), clk_i, rst_ni)

  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    logic [QUEUE_PTR_W-1:0] offset;

    assign offset = QUEUE_PTR_W'(e) - rd_ptr;

    `KZ_ASSERT(a_entry_bits, (COUNT_W'(offset) >= count) || (entries[e][READS-1:0] != '0), clk_i,
               rst_ni)
  end

  // ---------------------------------------------------------------------------
  // Grant order
  // ---------------------------------------------------------------------------
  // One grant per cycle takes one fail bit that is still pending, and the
  // grants of one entry go up in memory index with the primary read of a
  // memory before its companion
  logic             grant_single;
  logic [READS-1:0] up_to_last;
  logic             prefix_granted;

  assign grant_single   = (lowest != '0) && ((lowest & (lowest - 1'b1)) == '0) &&
                          ((lowest & ~(head_walk & ~granted)) == '0);
  assign up_to_last     = READS'((64'd2 << last_pos_q) - 64'd1);
  assign prefix_granted = granted[last_pos_q] && ((granted & ~up_to_last) == '0) &&
                          ((head_walk & ~granted & up_to_last) == '0);

  `KZ_ASSERT(a_grant_single, !grant || grant_single, clk_i, rst_ni)
  `KZ_ASSERT(a_grant_order, !grant || (granted == '0) || (grant_pos > last_pos_q), clk_i, rst_ni)

  // Everything up to the last grant of the head entry is granted and nothing
  // above it
  `KZ_ASSERT(a_granted_prefix, (granted == '0) || prefix_granted, clk_i, rst_ni)
  `KZ_ASSERT(a_primary_first,
             !grant || !grant_pos[0] || !head_walk[grant_pos-1'b1] || granted[grant_pos-1'b1],
             clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Companion bits
  // ---------------------------------------------------------------------------
  // For one memory, companion fails pushed and not yet granted equal the
  // companion bits that the queue still holds, so none is lost or granted
  // twice. An abort discards them with the queue. The memory register has no
  // reset and keeps its value, so the proof takes it as any memory.
  logic [MEM_IDX_W-1:0] watch_q;
  logic [   PENDING_W-1:0] outstanding_q;
  logic [   PENDING_W-1:0] held;
  logic                    watch_granted;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_q;
  end

  assign watch_granted = grant && lowest[2*int'(watch_q)+1];

  always_comb begin
    logic [QUEUE_PTR_W-1:0] offset;
    held = '0;
    for (int unsigned e = 0; e < DEPTH; e++) begin
      offset = QUEUE_PTR_W'(e) - rd_ptr;
      if ((COUNT_W'(offset) < count) && entries[e][NUM_MEMS+int'(watch_q)]) begin
        held = held + 1'b1;
      end
    end
    if (granted[2*int'(watch_q)+1]) begin
      held = held - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (abort_i) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + PENDING_W'(push && push_comp_bits_i[int'(watch_q)]) -
          PENDING_W'(watch_granted);
    end
  end

  `KZ_ASSERT(a_comp_held, outstanding_q == held, clk_i, rst_ni)
  `KZ_ASSERT(a_comp_walk, head_walk[2*int'(watch_q)+1] == entries[rd_ptr][NUM_MEMS+int'(watch_q)],
             clk_i, rst_ni)

  // The grant register names the memory and the kind of the read granted
  `KZ_ASSERT(
      a_grant_register,
      (grant_valid_o == grant_q) && (!grant_q || ({grant_mem_o, grant_comp_o} == grant_pos_q)),
      clk_i, rst_ni)

endmodule

bind kz_diag_queue kz_diag_queue_props #(
    .NUM_MEMS  (NUM_MEMS),
    .DEPTH     (DEPTH),
    .FIFO_DEPTH(FIFO_DEPTH)
) u_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .abort_i         (abort_i),
    .session_start_i (session_start_i),
    .push_valid_i    (push_valid_i),
    .push_bits_i     (push_bits_i),
    .push_comp_bits_i(push_comp_bits_i),
    .fifo_pop_i      (fifo_pop_i),
    .grant_valid_o   (grant_valid_o),
    .grant_mem_o     (grant_mem_o),
    .grant_comp_o    (grant_comp_o),
    .entries         (u_pending.mem_q),
    .wr_ptr          (wr_ptr_q),
    .rd_ptr          (rd_ptr_q),
    .count           (count_q),
    .push            (push),
    .granted         (granted_q),
    .grant           (grant),
    .lowest          (lowest),
    .retire          (retire),
    .head_walk       (walk),
    .reserved        (reserved_q)
);
