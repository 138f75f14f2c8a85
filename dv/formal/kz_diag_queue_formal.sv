// =============================================================================
// kz_diag_queue_formal.sv : proof harness of the pending-op queue
// =============================================================================

module kz_diag_queue_formal
  import kz_pkg::*;
#(
    parameter int unsigned NUM_MEMS   = 4,
    parameter int unsigned DEPTH      = 4,
    parameter int unsigned FIFO_DEPTH = 4
) (
    input logic                   clk_i,
    input logic                   start_i,
    input logic                   session_start_i,
    input logic                   abort_i,
    input logic                   record_en_i,
    input logic                   push_valid_i,
    input kz_ctx_t                push_ctx_i,
    input logic    [NUM_MEMS-1:0] push_bits_i,
    input logic    [NUM_MEMS-1:0] push_comp_bits_i,
    input logic                   fifo_pop_i
);

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  kz_diag_queue #(
      .NUM_MEMS  (NUM_MEMS),
      .DEPTH     (DEPTH),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .session_start_i (session_start_i),
      .abort_i         (abort_i),
      .record_en_i     (record_en_i),
      .push_valid_i    (push_valid_i),
      .push_ctx_i      (push_ctx_i),
      .push_bits_i     (push_bits_i),
      .push_comp_bits_i(push_comp_bits_i),
      .fifo_pop_i      (fifo_pop_i),
      .grant_valid_o   (),
      .grant_mem_o     (),
      .grant_comp_o    (),
      .grant_ctx_o     (),
      .pending_count_o ()
  );

endmodule
