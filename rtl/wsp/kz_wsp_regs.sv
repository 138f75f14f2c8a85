// =============================================================================
// kz_wsp_regs.sv : WIR, WBY and data registers on WRCK
// =============================================================================

module kz_wsp_regs
  import kz_pkg::*;
(
    input  logic wrck_i,
    input  logic rst_ni,
    input  logic selectwir_i,
    input  logic shiftwr_i,
    input  logic capturewr_i,
    input  logic updatewr_i,
    input  logic wsi_i,
    output logic wso_o,

    output logic       wir_serial_o,
    output logic       wir_extest_o,
    output logic       wir_ring_o,
    output kz_setup_t  setup_o,
    input  kz_status_t status_i,
    input  logic       rec_valid_i,
    input  kz_record_t rec_i,
    input  kz_view_t   view_i,

    input kz_rom_sig_dr_t rom_sig_i,

    output logic         send_o,
    output kz_cmd_e      send_cmd_o,
    output kz_ucode_dr_t send_ucode_o,

    output logic         select_o,
    output logic         select_pgm_o,
    output logic         select_rom_o,
    output kz_view_sel_t select_view_o,

    output logic diag_capture_o,
    output logic diag_update_o,
    output logic diag_abandon_o,

    output logic wbr_capture_o,
    output logic wbr_shift_o,
    output logic wbr_update_o,
    input  logic wbr_so_i
);

  `include "kz_assert.svh"

  typedef enum logic [3:0] {
    DR_BYPASS    = 4'd0,
    DR_SETUP     = 4'd1,
    DR_RUN       = 4'd2,
    DR_STATUS    = 4'd3,
    DR_DIAG      = 4'd4,
    DR_UCODE     = 4'd5,
    DR_REPAIR    = 4'd6,
    DR_FUSE_PGM  = 4'd7,
    DR_FUSE_READ = 4'd8,
    DR_WBR       = 4'd9,
    DR_ROM_SIG   = 4'd10
  } dr_e;

  // Every register but the boundary register shifts through one stage as
  // wide as the longest of them
  localparam int unsigned SHIFT_W = KZ_STATUS_W;

  `KZ_ASSERT_INIT(wsp_shift_setup_a, SHIFT_W >= KZ_SETUP_W)
  `KZ_ASSERT_INIT(wsp_shift_diag_a, SHIFT_W >= KZ_DIAG_DR_W)
  `KZ_ASSERT_INIT(wsp_shift_ucode_a, SHIFT_W >= KZ_UCODE_DR_W)
  `KZ_ASSERT_INIT(wsp_shift_view_a, SHIFT_W >= KZ_VIEW_W)
  `KZ_ASSERT_INIT(wsp_shift_rom_sig_a, SHIFT_W >= KZ_ROM_SIG_DR_W)

  // ---------------------------------------------------------------------------
  // Control decode
  // ---------------------------------------------------------------------------
  logic [KZ_WIR_W-1:0] wir_q;
  dr_e                 dr_select;
  logic                capture_wir;
  logic                shift_wir;
  logic                update_wir;
  logic                capture_dr;
  logic                shift_dr;
  logic                update_dr;

  always_comb begin
    unique case (wir_q)
      KZ_WIR_EXTEST:      dr_select = DR_WBR;
      KZ_WIR_INTEST_RING: dr_select = DR_WBR;
      KZ_WIR_SETUP:       dr_select = DR_SETUP;
      KZ_WIR_RUN:         dr_select = DR_RUN;
      KZ_WIR_STATUS:      dr_select = DR_STATUS;
      KZ_WIR_DIAG:        dr_select = DR_DIAG;
      KZ_WIR_UCODE:       dr_select = DR_UCODE;
      KZ_WIR_REPAIR:      dr_select = DR_REPAIR;
      KZ_WIR_FUSE_PGM:    dr_select = DR_FUSE_PGM;
      KZ_WIR_FUSE_READ:   dr_select = DR_FUSE_READ;
      KZ_WIR_ROM_SIG:     dr_select = DR_ROM_SIG;
      default:            dr_select = DR_BYPASS;
    endcase
  end

  assign capture_wir = selectwir_i && capturewr_i;
  assign shift_wir   = selectwir_i && shiftwr_i;
  assign update_wir  = selectwir_i && updatewr_i;
  assign capture_dr  = !selectwir_i && capturewr_i;
  assign shift_dr    = !selectwir_i && shiftwr_i;
  assign update_dr   = !selectwir_i && updatewr_i;

  // ---------------------------------------------------------------------------
  // Wrapper instruction register
  // ---------------------------------------------------------------------------
  // The external-test levels are decoded into flops of their own, because
  // they cross into clk_i and a decode of wir_q could glitch on an update.
  logic [KZ_WIR_W-1:0] wir_shift_q;
  logic                wir_serial_q;
  logic                wir_extest_q;
  logic                wir_ring_q;

  always_ff @(posedge wrck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wir_shift_q  <= '0;
      wir_q        <= KZ_WIR_BYPASS;
      wir_serial_q <= 1'b0;
      wir_extest_q <= 1'b0;
      wir_ring_q   <= 1'b0;
    end else begin
      if (capture_wir) begin
        wir_shift_q <= KZ_WIR_CAPTURE;
      end else if (shift_wir) begin
        wir_shift_q <= {wsi_i, wir_shift_q[KZ_WIR_W-1:1]};
      end
      if (update_wir) begin
        wir_q        <= wir_shift_q;
        wir_serial_q <= wir_shift_q inside {KZ_WIR_EXTEST, KZ_WIR_INTEST_RING};
        wir_extest_q <= wir_shift_q == KZ_WIR_EXTEST;
        wir_ring_q   <= wir_shift_q == KZ_WIR_INTEST_RING;
      end
    end
  end

  assign wir_serial_o = wir_serial_q;
  assign wir_extest_o = wir_extest_q;
  assign wir_ring_o   = wir_ring_q;

  // ---------------------------------------------------------------------------
  // Capture values
  // ---------------------------------------------------------------------------
  kz_setup_t                    setup_q;
  logic      [KZ_DIAG_DR_W-1:0] diag_capture;
  logic      [     SHIFT_W-1:0] capture_value;

  assign diag_capture = rec_valid_i ? {rec_i, 1'b1} : '0;

  always_comb begin
    unique case (dr_select)
      DR_SETUP:     capture_value = SHIFT_W'(setup_q);
      DR_STATUS:    capture_value = SHIFT_W'(status_i);
      DR_DIAG:      capture_value = SHIFT_W'(diag_capture);
      DR_REPAIR:    capture_value = SHIFT_W'(view_i);
      DR_FUSE_READ: capture_value = SHIFT_W'(view_i);
      DR_ROM_SIG:   capture_value = SHIFT_W'(rom_sig_i);
      default:      capture_value = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Shared shift stage
  // ---------------------------------------------------------------------------
  // WSI enters at the top bit of the selected register. Bits above it keep
  // shifting down and are never seen at WSO.
  logic        [SHIFT_W-1:0] shift_q;
  logic        [SHIFT_W-1:0] shift_next;
  int unsigned               length;

  always_comb begin
    unique case (dr_select)
      DR_SETUP:     length = KZ_SETUP_W;
      DR_RUN:       length = KZ_RUN_DR_W;
      DR_STATUS:    length = KZ_STATUS_W;
      DR_DIAG:      length = KZ_DIAG_DR_W;
      DR_UCODE:     length = KZ_UCODE_DR_W;
      DR_REPAIR:    length = KZ_VIEW_W;
      DR_FUSE_READ: length = KZ_VIEW_W;
      DR_ROM_SIG:   length = KZ_ROM_SIG_DR_W;
      default:      length = 1;
    endcase
  end

  always_comb begin
    for (int unsigned i = 0; i < SHIFT_W; i++) begin
      if (i + 1 == length || i + 1 == SHIFT_W) begin
        shift_next[i] = wsi_i;
      end else begin
        shift_next[i] = shift_q[i+1];
      end
    end
  end

  always_ff @(posedge wrck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q <= '0;
    end else if (capture_dr && dr_select != DR_WBR) begin
      shift_q <= capture_value;
    end else if (shift_dr && dr_select != DR_WBR) begin
      shift_q <= shift_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Setup update stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge wrck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= '0;
    end else if (update_dr && dr_select == DR_SETUP) begin
      setup_q <= kz_setup_t'(shift_q[KZ_SETUP_W-1:0]);
    end
  end

  assign setup_o = setup_q;

  // ---------------------------------------------------------------------------
  // Updates that send a message
  // ---------------------------------------------------------------------------
  logic         send_bypass;
  logic         send_run;
  logic         send_ucode;
  kz_cmd_e      run_code;
  kz_ucode_dr_t ucode_shift;

  assign run_code = kz_cmd_e'(shift_q[KZ_RUN_DR_W-1:0]);
  assign ucode_shift = kz_ucode_dr_t'(shift_q[KZ_UCODE_DR_W-1:0]);
  assign send_bypass = update_wir && wir_shift_q == KZ_WIR_BYPASS;
  assign send_run    = update_dr && dr_select == DR_RUN &&
                       run_code != KZ_CMD_NONE && run_code != KZ_CMD_BYPASS;
  assign send_ucode = update_dr && dr_select == DR_UCODE && ucode_shift.write;

  assign send_o = send_bypass || send_run || send_ucode;

  always_comb begin
    send_cmd_o   = KZ_CMD_NONE;
    send_ucode_o = '0;
    if (send_bypass) begin
      send_cmd_o = KZ_CMD_BYPASS;
    end else if (send_run) begin
      send_cmd_o = run_code;
    end else if (send_ucode) begin
      send_ucode_o = ucode_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // View selections and fuse programming
  // ---------------------------------------------------------------------------
  localparam int unsigned INDEX_LSB = 1 + $bits(kz_view_kind_e);
  localparam int unsigned INDEX_W = $bits(select_view_o.index);

  // KZ_ROM_SIG holds its index in bits 5:2, the low bits of the view index
  logic select_repair;
  logic select_otp;
  logic select_pgm;
  logic select_rom;

  assign select_repair       = update_dr && dr_select == DR_REPAIR;
  assign select_otp          = update_dr && dr_select == DR_FUSE_READ;
  assign select_pgm          = update_dr && dr_select == DR_FUSE_PGM && shift_q[0];
  assign select_rom          = update_dr && dr_select == DR_ROM_SIG;

  assign select_o            = select_repair || select_otp || select_pgm || select_rom;
  assign select_pgm_o        = select_pgm;
  assign select_rom_o        = select_rom;
  assign select_view_o.index = shift_q[INDEX_LSB+:INDEX_W];
  assign select_view_o.kind  = select_otp ? KZ_VIEW_OTP : KZ_VIEW_REPAIR;

  // ---------------------------------------------------------------------------
  // KZ_DIAG events
  // ---------------------------------------------------------------------------
  assign diag_capture_o      = capture_dr && dr_select == DR_DIAG;
  assign diag_update_o       = update_dr && dr_select == DR_DIAG;
  assign diag_abandon_o      = (capturewr_i && !diag_capture_o) || update_wir;

  // ---------------------------------------------------------------------------
  // Boundary register controls
  // ---------------------------------------------------------------------------
  assign wbr_capture_o       = capture_dr && dr_select == DR_WBR;
  assign wbr_shift_o         = shift_dr && dr_select == DR_WBR;
  assign wbr_update_o        = update_dr && dr_select == DR_WBR;

  // ---------------------------------------------------------------------------
  // Serial output
  // ---------------------------------------------------------------------------
  logic serial_out;
  logic wso_q;

  always_comb begin
    if (selectwir_i) begin
      serial_out = wir_shift_q[0];
    end else if (dr_select == DR_WBR) begin
      serial_out = wbr_so_i;
    end else begin
      serial_out = shift_q[0];
    end
  end

  always_ff @(negedge wrck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wso_q <= 1'b0;
    end else begin
      wso_q <= serial_out;
    end
  end

  assign wso_o = wso_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_NEVER(wsp_capture_shift_a, capturewr_i && shiftwr_i, wrck_i, rst_ni)
  `KZ_ASSERT_NEVER(wsp_both_modes_a, wir_extest_q && wir_ring_q, wrck_i, rst_ni)
  `KZ_ASSERT_KNOWN(wsp_wso_known_a, wso_o, wrck_i, rst_ni)
  `KZ_ASSERT_KNOWN(wsp_send_known_a, send_o, wrck_i, rst_ni)
  `KZ_ASSERT_KNOWN(wsp_select_known_a, select_o, wrck_i, rst_ni)

endmodule
