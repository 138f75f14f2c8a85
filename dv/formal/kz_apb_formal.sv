// =============================================================================
// kz_apb_formal.sv : proof harness of kz_apb
// =============================================================================

module kz_apb_formal
  import kz_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  psel_i,
    input logic                                  penable_i,
    input logic                                  pwrite_i,
    input logic              [KZ_APB_ADDR_W-1:0] paddr_i,
    input logic              [KZ_APB_DATA_W-1:0] pwdata_i,
    input logic                                  cmd_refused_i,
    input logic                                  ucode_refused_i,
    input logic                                  run_end_i,
    input logic                                  err_event_i,
    input logic                                  apb_owner_i,
    input kz_status_t                            status_i,
    input kz_bira_sol_t      [  KZ_NUM_MEMS-1:0] bira_sol_i,
    input kz_rom_sig_table_t                     rom_sig_i
);

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // The ROMs of the layout cluster
  kz_apb #(
      .ROM_MASK(kz_rom_mask(KZ_PNR_CFG))
  ) u_apb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .prdata_o       (),
      .pready_o       (),
      .pslverr_o      (),
      .irq_o          (),
      .cmd_valid_o    (),
      .cmd_o          (),
      .setup_o        (),
      .ucode_we_o     (),
      .ucode_addr_o   (),
      .ucode_data_o   (),
      .err_set_o      (),
      .cmd_refused_i  (cmd_refused_i),
      .ucode_refused_i(ucode_refused_i),
      .run_end_i      (run_end_i),
      .err_event_i    (err_event_i),
      .apb_owner_i    (apb_owner_i),
      .status_i       (status_i),
      .bira_sol_i     (bira_sol_i),
      .rom_sig_i      (rom_sig_i)
  );

endmodule
