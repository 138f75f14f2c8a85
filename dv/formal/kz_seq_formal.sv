// =============================================================================
// kz_seq_formal.sv : proof harness of kz_seq
// =============================================================================

module kz_seq_formal
  import kz_pkg::*;
(
    input logic                           clk_i,
    input logic                           start_i,
    input logic     [       KZ_ALG_W-1:0] alg_i,
    input logic     [                3:0] bg_set_i,
    input logic     [     KZ_PAUSE_W-1:0] pause_cycles_i,
    input logic     [      KZ_LOG2_W-1:0] depth_log2_i,
    input logic     [   KZ_SESSION_W-1:0] session_i,
    input logic     [ KZ_PORT_PASS_W-1:0] port_pass_i,
    input logic                           rom_i,
    input logic                           transparent_i,
    input kz_pass_e                       pass_i,
    input logic                           comp_allowed_i,
    input logic                           abort_i,
    input logic                           abort_now_i,
    input logic                           stop_i,
    input logic                           credit_i,
    input logic                           ucode_we_i,
    input logic                           ucode_comp_i,
    input logic     [KZ_UCODE_ADDR_W-1:0] ucode_addr_i,
    input logic     [     KZ_UCODE_W-1:0] ucode_data_i
);

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  kz_seq u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .alg_i          (alg_i),
      .bg_set_i       (bg_set_i),
      .pause_cycles_i (pause_cycles_i),
      .depth_log2_i   (depth_log2_i),
      .session_i      (session_i),
      .port_pass_i    (port_pass_i),
      .rom_i          (rom_i),
      .transparent_i  (transparent_i),
      .pass_i         (pass_i),
      .comp_allowed_i (comp_allowed_i),
      .abort_i        (abort_i),
      .abort_now_i    (abort_now_i),
      .stop_i         (stop_i),
      .credit_i       (credit_i),
      .ucode_we_i     (ucode_we_i),
      .ucode_comp_i   (ucode_comp_i),
      .ucode_addr_i   (ucode_addr_i),
      .ucode_data_i   (ucode_data_i),
      .op_o           (),
      .ctx_o          (),
      .busy_o         (),
      .done_o         (),
      .no_end_o       (),
      .program_error_o(),
      .pausing_o      (),
      .frozen_o       (),
      .abort_pending_o(),
      .risk_o         ()
  );

endmodule
