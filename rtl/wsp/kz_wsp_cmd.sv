// =============================================================================
// kz_wsp_cmd.sv : command and microcode crossing from WRCK to clk
// =============================================================================

module kz_wsp_cmd
  import kz_pkg::*;
(
    // WRCK side
    input logic         wrck_i,
    input logic         wrck_rst_ni,
    input logic         send_i,
    input kz_cmd_e      send_cmd_i,
    input kz_ucode_dr_t send_ucode_i,
    input kz_setup_t    setup_i,

    // clk side
    input  logic                            clk_i,
    input  logic                            clk_rst_ni,
    input  logic                            setup_rst_ni,
    output logic                            cmd_valid_o,
    output kz_cmd_e                         cmd_o,
    output kz_setup_t                       setup_o,
    output logic                            ucode_we_o,
    output logic                            ucode_comp_o,
    output logic      [KZ_UCODE_ADDR_W-1:0] ucode_addr_o,
    output logic      [     KZ_UCODE_W-1:0] ucode_data_o
);

  `include "kz_assert.svh"

  // ---------------------------------------------------------------------------
  // Message word
  // ---------------------------------------------------------------------------
  // The setup travels with every command, so a KZ_SETUP update made before
  // the sending update is the one delivered.
  localparam int unsigned MESSAGE_W = $bits(kz_cmd_e) + $bits(kz_ucode_dr_t) + $bits(kz_setup_t);

  logic         [MESSAGE_W-1:0] message_send;
  logic         [MESSAGE_W-1:0] message;
  logic                         busy;
  logic                         valid;
  kz_cmd_e                      message_cmd;
  kz_ucode_dr_t                 message_ucode;
  kz_setup_t                    message_setup;

  assign message_send = {send_cmd_i, send_ucode_i, setup_i};
  assign {message_cmd, message_ucode, message_setup} = message;

  kz_handshake #(
      .WIDTH(MESSAGE_W)
  ) u_handshake (
      .src_clk_i    (wrck_i),
      .src_rst_ni   (wrck_rst_ni),
      .src_send_i   (send_i),
      .src_data_i   (message_send),
      .src_busy_o   (busy),
      .dst_clk_i    (clk_i),
      .dst_rst_ni   (clk_rst_ni),
      .dst_release_i(1'b1),
      .dst_valid_o  (valid),
      .dst_data_o   (message)
  );

  // ---------------------------------------------------------------------------
  // Delivery on clk
  // ---------------------------------------------------------------------------
  // wrstn_i clears the WRCK half at once, held word included, and this half
  // up to three edges later. A word taken in that window may be a cleared
  // one, so delivery waits two cycles, by which time the crossing reset has
  // cancelled it. The word stays in the handshake until the next take.
  logic [1:0] deliver_q;

  always_ff @(posedge clk_i or negedge clk_rst_ni) begin
    if (!clk_rst_ni) begin
      deliver_q <= '0;
    end else begin
      deliver_q <= {deliver_q[0], valid};
    end
  end

  assign cmd_valid_o  = deliver_q[1] && !message_ucode.write;
  assign ucode_we_o   = deliver_q[1] && message_ucode.write;
  assign ucode_comp_o = message_ucode.companion;
  assign cmd_o        = message_cmd;
  assign ucode_addr_o = message_ucode.addr;
  assign ucode_data_o = message_ucode.data;

  // The setup is kept on the clk reset alone, so a WRCK reset during a
  // session leaves the setup it was started with
  kz_setup_t setup_q;

  always_ff @(posedge clk_i or negedge setup_rst_ni) begin
    if (!setup_rst_ni) begin
      setup_q <= '0;
    end else if (cmd_valid_o) begin
      setup_q <= message_setup;
    end
  end

  assign setup_o = cmd_valid_o ? message_setup : setup_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // A send while the last message is unacknowledged breaks the update spacing
  `KZ_ASSERT_NEVER(wsp_cmd_overrun_a, send_i && busy, wrck_i, wrck_rst_ni)
  `KZ_ASSERT_KNOWN(wsp_cmd_valid_known_a, cmd_valid_o, clk_i, clk_rst_ni)
  `KZ_ASSERT_KNOWN(wsp_ucode_we_known_a, ucode_we_o, clk_i, clk_rst_ni)

endmodule
