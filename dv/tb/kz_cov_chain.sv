// =============================================================================
// kz_cov_chain.sv : functional coverage of two instances on one chain
// =============================================================================

module kz_cov_chain
  import kz_pkg::*;
  import kz_cov_pkg::*;
#(
    parameter int unsigned NUM_INSTANCES = 2
) (
    input logic                   wrck_i,
    input logic                   wrstn_i,
    input logic                   selectwir_i,
    input logic                   shiftwr_i,
    input logic                   capturewr_i,
    input logic                   updatewr_i,
    input logic [NUM_INSTANCES:0] wsi_chain_i
);

  // Same encoding and bin names as in kz_cov_monitor, so that the merged
  // data holds one set of corner bins
  localparam int unsigned CornerChainBypass = 4;

  // verilog_format: off  Verible does not align coverpoint bins
  covergroup cg_corner with function sample (int unsigned corner);
    cp_corner: coverpoint corner {
      bins status_during_march = {0};
      bins fifo_full_down_last = {1};
      bins reset_mid_march     = {2};
      bins faulty_spare_row    = {3};
      bins chain_bypass        = {CornerChainBypass};
    }
  endgroup
  // verilog_format: on

  cg_corner          corner_cov = new();
  kz_cov_wsp_decoder wsp[NUM_INSTANCES];

  initial foreach (wsp[i]) wsp[i] = new();

  // A data register update reaches one instance while another sits in
  // WS_BYPASS
  always @(posedge wrck_i) begin
    kz_cov_wsp_event_t event_bits[NUM_INSTANCES];
    int unsigned       bypassed;
    int unsigned       updated;
    bypassed = 0;
    updated  = 0;
    for (int unsigned i = 0; i < NUM_INSTANCES; i++) begin
      event_bits[i] = wsp[i].step(wrstn_i, selectwir_i, shiftwr_i, capturewr_i, updatewr_i,
                                  wsi_chain_i[i], wsi_chain_i[i+1]);
      if (wsp[i].wir == KZ_WIR_BYPASS) bypassed++;
      else if (event_bits[i].dr_update) updated++;
    end
    if (bypassed > 0 && updated > 0) corner_cov.sample(CornerChainBypass);
  end

endmodule
