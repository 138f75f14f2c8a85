// =============================================================================
// kz_wsp_mailbox.sv : free-running status and view snapshot to WRCK
// =============================================================================

module kz_wsp_mailbox
  import kz_pkg::*;
(
    input logic           clk_i,
    input logic           clk_rst_ni,
    input kz_status_t     status_i,
    input kz_view_t       view_i,
    input kz_rom_sig_dr_t rom_sig_i,

    input  logic           wrck_i,
    input  logic           wrck_rst_ni,
    output kz_status_t     status_o,
    output kz_view_t       view_o,
    output kz_rom_sig_dr_t rom_sig_o
);

  `include "kz_assert.svh"

  // ---------------------------------------------------------------------------
  // Snapshot on clk
  // ---------------------------------------------------------------------------
  // A new snapshot is sent in the first cycle the last one is acknowledged.
  // Its number is counted here, so that each number reaches WRCK once.
  localparam int unsigned SNAPSHOT_W = $bits(kz_status_t) + $bits(kz_view_t) + KZ_ROM_SIG_DR_W;

  logic                        busy;
  logic                        valid;
  logic       [           7:0] number_q;
  kz_status_t                  status;
  logic       [SNAPSHOT_W-1:0] snapshot;

  always_comb begin
    status          = status_i;
    status.snapshot = number_q + 8'd1;
  end

  always_ff @(posedge clk_i or negedge clk_rst_ni) begin
    if (!clk_rst_ni) begin
      number_q <= '0;
    end else if (!busy) begin
      number_q <= number_q + 8'd1;
    end
  end

  kz_handshake #(
      .WIDTH(SNAPSHOT_W)
  ) u_handshake (
      .src_clk_i    (clk_i),
      .src_rst_ni   (clk_rst_ni),
      .src_send_i   (1'b1),
      .src_data_i   ({status, view_i, rom_sig_i}),
      .src_busy_o   (busy),
      .dst_clk_i    (wrck_i),
      .dst_rst_ni   (wrck_rst_ni),
      .dst_release_i(1'b1),
      .dst_valid_o  (valid),
      .dst_data_o   (snapshot)
  );

  assign {status_o, view_o, rom_sig_o} = snapshot;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT(wsp_snapshot_step_a, !valid || status_o.snapshot == 8'($past(status_o.snapshot) + 1),
             wrck_i, wrck_rst_ni)

endmodule
