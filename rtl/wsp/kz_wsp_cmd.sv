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
    output logic      [KZ_UCODE_ADDR_W-1:0] ucode_addr_o,
    output logic      [     KZ_UCODE_W-1:0] ucode_data_o
);

  `include "kz_assert.svh"

  // ---------------------------------------------------------------------------
  // Message and toggle on WRCK
  // ---------------------------------------------------------------------------
  kz_cmd_e      message_cmd_q;
  kz_ucode_dr_t message_ucode_q;
  logic         toggle_q;

  always_ff @(posedge wrck_i or negedge wrck_rst_ni) begin
    if (!wrck_rst_ni) begin
      message_cmd_q   <= KZ_CMD_NONE;
      message_ucode_q <= '0;
      toggle_q        <= 1'b0;
    end else if (send_i) begin
      message_cmd_q   <= send_cmd_i;
      message_ucode_q <= send_ucode_i;
      toggle_q        <= !toggle_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Delivery on clk
  // ---------------------------------------------------------------------------
  logic toggle_sync;
  logic seen_q;
  logic arrived;

  kz_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_toggle_sync (
      .clk_i (clk_i),
      .rst_ni(clk_rst_ni),
      .d_i   (toggle_q),
      .q_o   (toggle_sync)
  );

  assign arrived = toggle_sync != seen_q;

  // The message words and setup_i are read without a synchronizer. They were
  // written at least one toggle synchronization earlier and stay still until
  // the next send, which the 4 WRCK update spacing keeps clear of this read.
  logic                          cmd_valid_q;
  kz_cmd_e                       cmd_q;
  logic                          ucode_we_q;
  logic    [KZ_UCODE_ADDR_W-1:0] ucode_addr_q;
  logic    [     KZ_UCODE_W-1:0] ucode_data_q;

  always_ff @(posedge clk_i or negedge clk_rst_ni) begin
    if (!clk_rst_ni) begin
      seen_q       <= 1'b0;
      cmd_valid_q  <= 1'b0;
      cmd_q        <= KZ_CMD_NONE;
      ucode_we_q   <= 1'b0;
      ucode_addr_q <= '0;
      ucode_data_q <= '0;
    end else begin
      seen_q      <= toggle_sync;
      cmd_valid_q <= arrived && !message_ucode_q.write;
      ucode_we_q  <= arrived && message_ucode_q.write;
      if (arrived && message_ucode_q.write) begin
        ucode_addr_q <= message_ucode_q.addr;
        ucode_data_q <= message_ucode_q.data;
      end
      if (arrived && !message_ucode_q.write) begin
        cmd_q <= message_cmd_q;
      end
    end
  end

  // Setup keeps its value through a WRCK reset so a running session still
  // sees the setup it was started with
  kz_setup_t setup_q;

  always_ff @(posedge clk_i or negedge setup_rst_ni) begin
    if (!setup_rst_ni) begin
      setup_q <= '0;
    end else if (arrived && !message_ucode_q.write) begin
      setup_q <= setup_i;
    end
  end

  assign cmd_valid_o  = cmd_valid_q;
  assign cmd_o        = cmd_q;
  assign setup_o      = setup_q;
  assign ucode_we_o   = ucode_we_q;
  assign ucode_addr_o = ucode_addr_q;
  assign ucode_data_o = ucode_data_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // seen_q is read across domains here on purpose. A send while the clk side
  // has not taken the previous message means the update spacing was broken.
  `KZ_ASSERT_NEVER(wsp_cmd_overrun_a, send_i && (toggle_q != seen_q), wrck_i, wrck_rst_ni)
  `KZ_ASSERT_NEVER(wsp_cmd_ucode_both_a, cmd_valid_q && ucode_we_q, clk_i, clk_rst_ni)
  `KZ_ASSERT_KNOWN(wsp_cmd_valid_known_a, cmd_valid_o, clk_i, clk_rst_ni)
  `KZ_ASSERT_KNOWN(wsp_ucode_we_known_a, ucode_we_o, clk_i, clk_rst_ni)

endmodule
