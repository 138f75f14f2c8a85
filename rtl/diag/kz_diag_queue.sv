// =============================================================================
// kz_diag_queue.sv : pending-op queue and fail buffer grants
// =============================================================================

`include "kz_assert.svh"

module kz_diag_queue
  import kz_pkg::*;
#(
    // The proof of the queue runs a smaller instance
    parameter  int unsigned NUM_MEMS   = KZ_NUM_MEMS,
    parameter  int unsigned DEPTH      = KZ_PENDING_DEPTH,
    parameter  int unsigned FIFO_DEPTH = KZ_FIFO_DEPTH,
    localparam int unsigned MEM_IDX_W  = $clog2(NUM_MEMS),
    localparam int unsigned COUNT_W    = $clog2(DEPTH) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Run control
    input logic start_i,
    input logic session_start_i,
    input logic abort_i,
    input logic record_en_i,

    // Counted fails from the intake
    input logic                   push_valid_i,
    input kz_ctx_t                push_ctx_i,
    input logic    [NUM_MEMS-1:0] push_bits_i,
    input logic    [NUM_MEMS-1:0] push_comp_bits_i,

    // Record FIFO slot returned by a pop
    input logic fifo_pop_i,

    // Grant register
    output logic                    grant_valid_o,
    output logic    [MEM_IDX_W-1:0] grant_mem_o,
    output logic                    grant_comp_o,
    output kz_ctx_t                 grant_ctx_o,

    // Occupancy for credit and idle
    output logic [COUNT_W-1:0] pending_count_o
);

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned ENTRY_W      = $bits(kz_ctx_t) + 2 * NUM_MEMS;
  localparam int unsigned PTR_W        = $clog2(DEPTH);
  localparam int unsigned READS        = 2 * NUM_MEMS;
  localparam int unsigned READ_W       = MEM_IDX_W + 1;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH) + 1;
  // verilog_format: on

  typedef struct packed {
    kz_ctx_t             ctx;
    logic [NUM_MEMS-1:0] comp_bits;
    logic [NUM_MEMS-1:0] bits;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Queue storage
  // ---------------------------------------------------------------------------
  logic   [           PTR_W-1:0] wr_ptr_q;
  logic   [           PTR_W-1:0] rd_ptr_q;
  logic   [         COUNT_W-1:0] count_q;
  logic                          aborted_q;
  logic                          push;
  logic   [         ENTRY_W-1:0] head_rdata;
  entry_t                        head;

  assign push = push_valid_i && record_en_i && !aborted_q && !abort_i;

  kz_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_pending (
      .clk_i  (clk_i),
      .we_i   (push),
      .waddr_i(wr_ptr_q),
      .wdata_i({push_ctx_i, push_comp_bits_i, push_bits_i}),
      .raddr_i(rd_ptr_q),
      .rdata_o(head_rdata)
  );

  assign head = entry_t'(head_rdata);

  // ---------------------------------------------------------------------------
  // Head walk
  // ---------------------------------------------------------------------------
  // The walk vector puts the primary read of memory m at position 2m and its
  // companion at 2m + 1, so the lowest bit left is the next record.
  logic [ FIFO_COUNT_W-1:0] reserved_q;
  logic [        READS-1:0] walk;
  logic [        READS-1:0] granted_q;
  logic [        READS-1:0] remaining;
  logic [        READS-1:0] lowest;
  logic [       READ_W-1:0] lowest_idx;
  logic                     last_bit;
  logic                     fifo_room;
  logic                     grant;
  logic                     retire;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      walk[2*m]   = head.bits[m];
      walk[2*m+1] = head.comp_bits[m];
    end
  end

  assign remaining = walk & ~granted_q;
  assign lowest    = remaining & (~remaining + 1'b1);
  assign last_bit  = (remaining & ~lowest) == '0;

  always_comb begin
    lowest_idx = '0;
    for (int unsigned i = 0; i < READS; i++) begin
      if (lowest[i]) begin
        lowest_idx |= READ_W'(i);
      end
    end
  end

  // Every grant reserves a FIFO slot, so its syndrome can always be written
  assign fifo_room = reserved_q < FIFO_COUNT_W'(FIFO_DEPTH);
  assign grant     = (count_q != '0) && !aborted_q && !abort_i && fifo_room;
  assign retire    = grant && last_bit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      count_q   <= '0;
      granted_q <= '0;
    end else if (abort_i) begin
      rd_ptr_q  <= wr_ptr_q;
      count_q   <= '0;
      granted_q <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (retire) begin
        rd_ptr_q  <= rd_ptr_q + 1'b1;
        granted_q <= '0;
      end else if (grant) begin
        granted_q <= granted_q | lowest;
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(retire);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q <= 1'b0;
    end else if (abort_i) begin
      aborted_q <= 1'b1;
    end else if (start_i || session_start_i) begin
      aborted_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + FIFO_COUNT_W'(grant) - FIFO_COUNT_W'(fifo_pop_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Grant register
  // ---------------------------------------------------------------------------
  logic                    grant_valid_q;
  logic    [MEM_IDX_W-1:0] grant_mem_q;
  logic                    grant_comp_q;
  kz_ctx_t                 grant_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_q <= 1'b0;
      grant_mem_q   <= '0;
      grant_comp_q  <= 1'b0;
    end else begin
      grant_valid_q <= grant;
      if (grant) begin
        grant_mem_q  <= lowest_idx[READ_W-1:1];
        grant_comp_q <= lowest_idx[0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      grant_ctx_q <= head.ctx;
    end
  end

  assign grant_valid_o = grant_valid_q;
  assign grant_mem_o   = grant_mem_q;
  assign grant_comp_o  = grant_comp_q;
  assign grant_ctx_o   = grant_ctx_q;

  assign pending_count_o = count_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_NEVER(a_push_full, push && (count_q == COUNT_W'(DEPTH)), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_push_empty_bits, push && ((push_bits_i | push_comp_bits_i) == '0), clk_i,
                   rst_ni)
  `KZ_ASSERT_NEVER(a_grant_no_bit, grant && (remaining == '0), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_grant_twice, grant && ((lowest & granted_q) != '0), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_retire_incomplete, retire && ((granted_q | lowest) != walk), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_reserve_over, reserved_q > FIFO_COUNT_W'(FIFO_DEPTH), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_session_busy, session_start_i && (count_q != '0), clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(a_grant_known, grant_valid_o, clk_i, rst_ni)

endmodule
