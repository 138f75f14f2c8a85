// =============================================================================
// kz_wsp.sv : IEEE 1500 wrapper serial port and its crossings
// =============================================================================

module kz_wsp
  import kz_pkg::*;
#(
    parameter logic [KZ_NUM_MEMS-1:0] ROM_MASK = '0
) (
    // Wrapper serial port
    input  logic wrck_i,
    input  logic wrstn_i,
    input  logic selectwir_i,
    input  logic shiftwr_i,
    input  logic capturewr_i,
    input  logic updatewr_i,
    input  logic wsi_i,
    output logic wso_o,

    // BIST clock domain
    input  logic                             clk_i,
    input  logic                             rst_ni,
    output logic                             cmd_valid_o,
    output kz_cmd_e                          cmd_o,
    output kz_setup_t                        setup_o,
    output logic                             ucode_we_o,
    output logic                             ucode_comp_o,
    output logic       [KZ_UCODE_ADDR_W-1:0] ucode_addr_o,
    output logic       [     KZ_UCODE_W-1:0] ucode_data_o,
    output logic                             wir_extest_o,
    output logic                             wir_intest_ring_o,
    input  kz_status_t                       status_i,
    input  logic                             rec_valid_i,
    input  kz_record_t                       rec_i,
    output logic                             rec_pop_o,

    // Repair unit
    output logic         fuse_pgm_o,
    output logic         view_sel_valid_o,
    output kz_view_sel_t view_sel_o,
    input  kz_view_t     view_i,

    // Signature of every ROM
    input kz_rom_sig_table_t rom_sig_i,

    // Boundary register
    input  logic run_busy_i,
    output logic wbr_clk_o,
    output logic wbr_on_clk_o,
    output logic wbr_serial_o,
    output logic wbr_ring_o,
    output logic wbr_access_o,
    output logic wbr_shift_o,
    output logic wbr_capture_in_o,
    output logic wbr_capture_out_o,
    output logic wbr_si_o,
    input  logic wbr_so_i
);

  `include "kz_assert.svh"

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  // Both halves of every crossing are reset by either reset, so neither side
  // can see a toggle left over from before the other side restarted.
  logic both_rst_n;
  logic wrck_rst_n;
  logic wrck_crossing_rst_n;
  logic clk_rst_n;
  logic clk_crossing_rst_n;
  logic wrck_status_rst_n;

  assign both_rst_n = rst_ni && wrstn_i;

  kz_rst_sync u_wrck_rst_sync (
      .clk_i (wrck_i),
      .rst_ni(wrstn_i),
      .rst_no(wrck_rst_n)
  );

  kz_rst_sync u_wrck_crossing_rst_sync (
      .clk_i (wrck_i),
      .rst_ni(both_rst_n),
      .rst_no(wrck_crossing_rst_n)
  );

  // The status mailbox and the ring access only follow rst_ni, so a capture
  // right after a wrapper reset still returns the last snapshot instead of
  // zeros, and the reset makes no access.
  kz_rst_sync u_wrck_status_rst_sync (
      .clk_i (wrck_i),
      .rst_ni(rst_ni),
      .rst_no(wrck_status_rst_n)
  );

  kz_rst_sync u_clk_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(clk_rst_n)
  );

  // The wrstn_i term of the clk_i crossing reset is asserted and released at
  // a clk_i edge, because the clk_i halves drive registers that only rst_ni
  // clears. The WRCK halves still clear at once, so the clk_i halves act on a
  // word or an acknowledge only after it has stood long enough for this
  // reset to cancel one that the clear itself made.
  kz_crossing_rst_sync u_clk_crossing_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .late_rst_ni(wrstn_i),
      .rst_no     (clk_crossing_rst_n)
  );

  // ---------------------------------------------------------------------------
  // WRCK registers
  // ---------------------------------------------------------------------------
  logic         wir_serial;
  logic         wir_extest;
  logic         wir_ring;
  kz_setup_t    setup;
  kz_status_t   status_hold;
  kz_view_t     view_hold;
  logic         record_hold_valid;
  kz_record_t   record_hold;
  logic         send;
  kz_cmd_e      send_cmd;
  kz_ucode_dr_t send_ucode;
  logic         select;
  logic         select_pgm;
  logic         select_rom;
  kz_view_sel_t select_view;
  kz_rom_sig_dr_t rom_sig_hold;
  logic         diag_capture;
  logic         diag_update;
  logic         diag_abandon;
  logic         wbr_capture;
  logic         wbr_shift;
  logic         wbr_update;
  logic         wbr_so;

  kz_wsp_regs u_regs (
      .wrck_i        (wrck_i),
      .rst_ni        (wrck_rst_n),
      .selectwir_i   (selectwir_i),
      .shiftwr_i     (shiftwr_i),
      .capturewr_i   (capturewr_i),
      .updatewr_i    (updatewr_i),
      .wsi_i         (wsi_i),
      .wso_o         (wso_o),
      .wir_serial_o  (wir_serial),
      .wir_extest_o  (wir_extest),
      .wir_ring_o    (wir_ring),
      .setup_o       (setup),
      .status_i      (status_hold),
      .rec_valid_i   (record_hold_valid),
      .rec_i         (record_hold),
      .view_i        (view_hold),
      .rom_sig_i     (rom_sig_hold),
      .send_o        (send),
      .send_cmd_o    (send_cmd),
      .send_ucode_o  (send_ucode),
      .select_o      (select),
      .select_pgm_o  (select_pgm),
      .select_rom_o  (select_rom),
      .select_view_o (select_view),
      .diag_capture_o(diag_capture),
      .diag_update_o (diag_update),
      .diag_abandon_o(diag_abandon),
      .wbr_capture_o (wbr_capture),
      .wbr_shift_o   (wbr_shift),
      .wbr_update_o  (wbr_update),
      .wbr_so_i      (wbr_so)
  );

  // ---------------------------------------------------------------------------
  // Commands and microcode writes
  // ---------------------------------------------------------------------------
  kz_wsp_cmd u_cmd (
      .wrck_i      (wrck_i),
      .wrck_rst_ni (wrck_crossing_rst_n),
      .send_i      (send),
      .send_cmd_i  (send_cmd),
      .send_ucode_i(send_ucode),
      .setup_i     (setup),
      .clk_i       (clk_i),
      .clk_rst_ni  (clk_crossing_rst_n),
      .setup_rst_ni(clk_rst_n),
      .cmd_valid_o (cmd_valid_o),
      .cmd_o       (cmd_o),
      .setup_o     (setup_o),
      .ucode_we_o  (ucode_we_o),
      .ucode_comp_o(ucode_comp_o),
      .ucode_addr_o(ucode_addr_o),
      .ucode_data_o(ucode_data_o)
  );

  // ---------------------------------------------------------------------------
  // View selections and fuse programming
  // ---------------------------------------------------------------------------
  logic [KZ_MEM_IDX_W-1:0] rom_sel;

  kz_wsp_view u_view (
      .wrck_i          (wrck_i),
      .wrck_rst_ni     (wrck_crossing_rst_n),
      .select_i        (select),
      .select_pgm_i    (select_pgm),
      .select_rom_i    (select_rom),
      .select_view_i   (select_view),
      .clk_i           (clk_i),
      .clk_rst_ni      (clk_crossing_rst_n),
      .fuse_pgm_o      (fuse_pgm_o),
      .view_sel_valid_o(view_sel_valid_o),
      .view_sel_o      (view_sel_o),
      .sel_rst_ni      (clk_rst_n),
      .rom_sel_o       (rom_sel)
  );

  // ---------------------------------------------------------------------------
  // ROM signature view
  // ---------------------------------------------------------------------------
  // Registered on clk and sent with the status snapshot
  kz_rom_sig_dr_t rom_view_q;

  always_ff @(posedge clk_i or negedge clk_rst_n) begin
    if (!clk_rst_n) begin
      rom_view_q <= '0;
    end else begin
      rom_view_q.index     <= rom_sel;
      rom_view_q.rom       <= ROM_MASK[rom_sel];
      rom_view_q.valid     <= ROM_MASK[rom_sel] && status_i.rom_tested[rom_sel];
      rom_view_q.signature <= ROM_MASK[rom_sel] ? rom_sig_i[rom_sel] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Status and view snapshot
  // ---------------------------------------------------------------------------
  kz_wsp_mailbox u_mailbox (
      .clk_i      (clk_i),
      .clk_rst_ni (clk_rst_n),
      .status_i   (status_i),
      .view_i     (view_i),
      .rom_sig_i  (rom_view_q),
      .wrck_i     (wrck_i),
      .wrck_rst_ni(wrck_status_rst_n),
      .status_o   (status_hold),
      .view_o     (view_hold),
      .rom_sig_o  (rom_sig_hold)
  );

  // ---------------------------------------------------------------------------
  // Record prefetch
  // ---------------------------------------------------------------------------
  kz_wsp_prefetch u_prefetch (
      .clk_i       (clk_i),
      .clk_rst_ni  (clk_crossing_rst_n),
      .rec_valid_i (rec_valid_i),
      .rec_i       (rec_i),
      .rec_pop_o   (rec_pop_o),
      .wrck_i      (wrck_i),
      .wrck_rst_ni (wrck_crossing_rst_n),
      .capture_i   (diag_capture),
      .update_i    (diag_update),
      .abandon_i   (diag_abandon),
      .hold_valid_o(record_hold_valid),
      .hold_o      (record_hold)
  );

  // ---------------------------------------------------------------------------
  // Boundary register
  // ---------------------------------------------------------------------------
  kz_wsp_wbr u_wbr (
      .wrck_i             (wrck_i),
      .wrck_rst_ni        (wrck_crossing_rst_n),
      .wrck_access_rst_ni (wrck_status_rst_n),
      .wir_serial_i       (wir_serial),
      .wir_extest_i       (wir_extest),
      .wir_ring_i         (wir_ring),
      .capture_i          (wbr_capture),
      .shift_i            (wbr_shift),
      .update_i           (wbr_update),
      .so_o               (wbr_so),
      .wbr_shift_o        (wbr_shift_o),
      .wbr_capture_in_o   (wbr_capture_in_o),
      .wbr_capture_out_o  (wbr_capture_out_o),
      .wbr_so_i           (wbr_so_i),
      .clk_i              (clk_i),
      .clk_rst_ni         (clk_rst_n),
      .clk_crossing_rst_ni(clk_crossing_rst_n),
      .run_busy_i         (run_busy_i),
      .wir_extest_o       (wir_extest_o),
      .wir_intest_ring_o  (wir_intest_ring_o),
      .wbr_clk_o          (wbr_clk_o),
      .wbr_on_clk_o       (wbr_on_clk_o),
      .wbr_serial_o       (wbr_serial_o),
      .wbr_ring_o         (wbr_ring_o),
      .wbr_access_o       (wbr_access_o)
  );

  assign wbr_si_o = wsi_i;

endmodule
