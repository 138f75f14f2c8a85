// =============================================================================
// kz_wsp_view.sv : view selection and fuse request from WRCK to clk
// =============================================================================

module kz_wsp_view
  import kz_pkg::*;
(
    // WRCK side
    input logic         wrck_i,
    input logic         wrck_rst_ni,
    input logic         select_i,
    input logic         select_pgm_i,
    input kz_view_sel_t select_view_i,

    // clk side
    input  logic         clk_i,
    input  logic         clk_rst_ni,
    output logic         fuse_pgm_o,
    output logic         view_sel_valid_o,
    output kz_view_sel_t view_sel_o
);

  `include "kz_assert.svh"

  // ---------------------------------------------------------------------------
  // Message and toggle on WRCK
  // ---------------------------------------------------------------------------
  logic         message_pgm_q;
  kz_view_sel_t message_view_q;
  logic         toggle_q;

  always_ff @(posedge wrck_i or negedge wrck_rst_ni) begin
    if (!wrck_rst_ni) begin
      message_pgm_q  <= 1'b0;
      message_view_q <= '0;
      toggle_q       <= 1'b0;
    end else if (select_i) begin
      message_pgm_q  <= select_pgm_i;
      message_view_q <= select_view_i;
      toggle_q       <= !toggle_q;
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

  // The message flops are read without a synchronizer. They were written
  // before the toggle and stay still until the next selection, which the
  // 4 WRCK update spacing keeps clear of this read.
  logic         fuse_pgm_q;
  logic         view_sel_valid_q;
  kz_view_sel_t view_sel_q;

  always_ff @(posedge clk_i or negedge clk_rst_ni) begin
    if (!clk_rst_ni) begin
      seen_q           <= 1'b0;
      fuse_pgm_q       <= 1'b0;
      view_sel_valid_q <= 1'b0;
      view_sel_q       <= '0;
    end else begin
      seen_q           <= toggle_sync;
      fuse_pgm_q       <= arrived && message_pgm_q;
      view_sel_valid_q <= arrived && !message_pgm_q;
      if (arrived && !message_pgm_q) begin
        view_sel_q <= message_view_q;
      end
    end
  end

  assign fuse_pgm_o       = fuse_pgm_q;
  assign view_sel_valid_o = view_sel_valid_q;
  assign view_sel_o       = view_sel_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // seen_q is read across domains on purpose. A selection while the clk side
  // has not taken the previous one means the update spacing was broken.
  `KZ_ASSERT_NEVER(wsp_view_overrun_a, select_i && (toggle_q != seen_q), wrck_i, wrck_rst_ni)
  `KZ_ASSERT_NEVER(wsp_view_pgm_both_a, fuse_pgm_q && view_sel_valid_q, clk_i, clk_rst_ni)
  `KZ_ASSERT_KNOWN(wsp_fuse_pgm_known_a, fuse_pgm_o, clk_i, clk_rst_ni)
  `KZ_ASSERT_KNOWN(wsp_view_valid_known_a, view_sel_valid_o, clk_i, clk_rst_ni)

endmodule
