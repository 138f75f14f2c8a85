// =============================================================================
// kz_fuse_formal.sv : proof harness of kz_fuse
// =============================================================================

module kz_fuse_formal
  import kz_pkg::*;
(
    input logic                             clk_i,
    input logic         [KZ_OTP_DATA_W-1:0] otp_rdata_i,
    input logic                             otp_busy_i,
    input logic                             soft_repair_i,
    input logic                             fuse_pgm_i,
    input logic                             view_sel_valid_i,
    input kz_view_sel_t                     view_sel_i,
    input logic                             run_busy_i,
    input logic         [  KZ_NUM_MEMS-1:0] owned_i,
    input kz_bira_sol_t [  KZ_NUM_MEMS-1:0] bira_sol_i
);

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  kz_fuse u_fuse (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .otp_rdata_i     (otp_rdata_i),
      .otp_busy_i      (otp_busy_i),
      .soft_repair_i   (soft_repair_i),
      .fuse_pgm_i      (fuse_pgm_i),
      .view_sel_valid_i(view_sel_valid_i),
      .view_sel_i      (view_sel_i),
      .run_busy_i      (run_busy_i),
      .owned_i         (owned_i),
      .bira_sol_i      (bira_sol_i),
      .otp_rd_o        (),
      .otp_pgm_o       (),
      .otp_addr_o      (),
      .otp_wdata_o     (),
      .view_o          (),
      .segment_o       (),
      .ready_o         (),
      .busy_o          (),
      .err_set_o       (),
      .status_o        ()
  );

endmodule
