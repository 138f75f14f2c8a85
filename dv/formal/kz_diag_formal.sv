// =============================================================================
// kz_diag_formal.sv : proof harness of kz_diag
// =============================================================================

module kz_diag_formal
  import kz_pkg::*;
(
    input logic                          clk_i,
    input logic                          start_i,
    input logic                          session_start_i,
    input logic                          abort_i,
    input kz_run_cfg_t                   run_cfg_i,
    input kz_stop_e                      stop_mode_i,
    input logic        [ KZ_COUNT_W-1:0] stop_count_i,
    input kz_op_t                        op_i,
    input kz_ctx_t                       ctx_i,
    input logic                          seq_pausing_i,
    input logic                          seq_frozen_i,
    input logic        [KZ_NUM_MEMS-1:0] fail_i,
    input logic        [KZ_NUM_MEMS-1:0] comp_fail_i,
    input logic        [ KZ_TDATA_W-1:0] syndrome_i,
    input logic        [KZ_NUM_MEMS-1:0] verdict_i,
    input logic                          rec_pop_i
);

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  kz_diag u_diag (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .session_start_i(session_start_i),
      .abort_i        (abort_i),
      .run_cfg_i      (run_cfg_i),
      .stop_mode_i    (stop_mode_i),
      .stop_count_i   (stop_count_i),
      .op_i           (op_i),
      .ctx_i          (ctx_i),
      .seq_pausing_i  (seq_pausing_i),
      .seq_frozen_i   (seq_frozen_i),
      .credit_o       (),
      .stop_o         (),
      .grant_valid_o  (),
      .grant_mem_o    (),
      .fail_i         (fail_i),
      .comp_fail_i    (comp_fail_i),
      .syndrome_i     (syndrome_i),
      .verdict_i      (verdict_i),
      .idle_o         (),
      .rec_valid_o    (),
      .rec_o          (),
      .rec_pop_i      (rec_pop_i),
      .status_o       ()
  );

endmodule
