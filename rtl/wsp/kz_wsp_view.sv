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
    input logic         select_rom_i,
    input kz_view_sel_t select_view_i,

    // clk side
    input  logic         clk_i,
    input  logic         clk_rst_ni,
    output logic         fuse_pgm_o,
    output logic         view_sel_valid_o,
    output kz_view_sel_t view_sel_o,

    // ROM signature selection, memory 0 after clk_rst_ni
    input  logic                    sel_rst_ni,
    output logic [KZ_MEM_IDX_W-1:0] rom_sel_o
);

  `include "kz_assert.svh"

  // ---------------------------------------------------------------------------
  // Selection word
  // ---------------------------------------------------------------------------
  localparam int unsigned SELECTION_W = 2 + $bits(kz_view_sel_t);

  logic         [SELECTION_W-1:0] selection;
  logic                           busy;
  logic                           valid;
  logic                           selection_rom;
  logic                           selection_pgm;
  kz_view_sel_t                   selection_view;

  assign {selection_rom, selection_pgm, selection_view} = selection;

  kz_handshake #(
      .WIDTH(SELECTION_W)
  ) u_handshake (
      .src_clk_i    (wrck_i),
      .src_rst_ni   (wrck_rst_ni),
      .src_send_i   (select_i),
      .src_data_i   ({select_rom_i, select_pgm_i, select_view_i}),
      .src_busy_o   (busy),
      .dst_clk_i    (clk_i),
      .dst_rst_ni   (clk_rst_ni),
      .dst_release_i(1'b1),
      .dst_valid_o  (valid),
      .dst_data_o   (selection)
  );

  // ---------------------------------------------------------------------------
  // Delivery on clk
  // ---------------------------------------------------------------------------
  // Delivery waits two cycles for the crossing reset, as in kz_wsp_cmd, so a
  // word taken while wrstn_i clears the WRCK half is never acted on
  logic [1:0] deliver_q;
  logic       deliver;

  always_ff @(posedge clk_i or negedge clk_rst_ni) begin
    if (!clk_rst_ni) begin
      deliver_q <= '0;
    end else begin
      deliver_q <= {deliver_q[0], valid};
    end
  end

  assign deliver          = deliver_q[1];
  assign fuse_pgm_o       = deliver && selection_pgm;
  assign view_sel_valid_o = deliver && !selection_pgm && !selection_rom;
  assign view_sel_o       = selection_view;

  // The crossing is reset by either domain, but the ROM selection only by
  // rst_ni, so it is kept through a wrapper reset
  logic [KZ_MEM_IDX_W-1:0] rom_sel_q;

  always_ff @(posedge clk_i or negedge sel_rst_ni) begin
    if (!sel_rst_ni) begin
      rom_sel_q <= '0;
    end else if (deliver && selection_rom) begin
      rom_sel_q <= selection_view.index[KZ_MEM_IDX_W-1:0];
    end
  end

  assign rom_sel_o = rom_sel_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // A selection while the last one is unacknowledged breaks the update spacing
  `KZ_ASSERT_NEVER(wsp_view_overrun_a, select_i && busy, wrck_i, wrck_rst_ni)
  `KZ_ASSERT_KNOWN(wsp_fuse_pgm_known_a, fuse_pgm_o, clk_i, clk_rst_ni)
  `KZ_ASSERT_KNOWN(wsp_view_valid_known_a, view_sel_valid_o, clk_i, clk_rst_ni)
  `KZ_ASSERT_NEVER(wsp_view_two_kinds_a, select_pgm_i && select_rom_i, wrck_i, wrck_rst_ni)
  `KZ_ASSERT_NEVER(wsp_rom_sel_kinds_a, deliver && selection_rom && selection_pgm, clk_i,
                   clk_rst_ni)

  // The ROM selection moves only with a delivered ROM selection, so neither a
  // wrapper reset nor a view selection changes it
  `KZ_ASSERT(wsp_rom_sel_hold_a, (rom_sel_q == $past(rom_sel_q)) || $past
             (deliver && selection_rom), clk_i, sel_rst_ni)
  `KZ_ASSERT_KNOWN(wsp_rom_sel_known_a, rom_sel_o, clk_i, sel_rst_ni)

endmodule
