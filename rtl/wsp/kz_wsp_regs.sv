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

    output logic       [KZ_WIR_W-1:0] wir_o,
    output kz_setup_t                 setup_o,
    input  kz_status_t                status_i,
    input  logic                      rec_valid_i,
    input  kz_record_t                rec_i,

    output logic         send_o,
    output kz_cmd_e      send_cmd_o,
    output kz_ucode_dr_t send_ucode_o,

    output logic diag_capture_o,
    output logic diag_update_o,
    output logic diag_abandon_o
);

  `include "kz_assert.svh"

  typedef enum logic [2:0] {
    DR_BYPASS = 3'd0,
    DR_SETUP  = 3'd1,
    DR_RUN    = 3'd2,
    DR_STATUS = 3'd3,
    DR_DIAG   = 3'd4,
    DR_UCODE  = 3'd5
  } dr_e;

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

  // Codes without a data register in this release fall back to WBY
  always_comb begin
    unique case (wir_q)
      KZ_WIR_SETUP:  dr_select = DR_SETUP;
      KZ_WIR_RUN:    dr_select = DR_RUN;
      KZ_WIR_STATUS: dr_select = DR_STATUS;
      KZ_WIR_DIAG:   dr_select = DR_DIAG;
      KZ_WIR_UCODE:  dr_select = DR_UCODE;
      default:       dr_select = DR_BYPASS;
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
  logic [KZ_WIR_W-1:0] wir_shift_q;

  always_ff @(posedge wrck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wir_shift_q <= '0;
      wir_q       <= KZ_WIR_BYPASS;
    end else begin
      if (capture_wir) begin
        wir_shift_q <= KZ_WIR_CAPTURE;
      end else if (shift_wir) begin
        wir_shift_q <= {wsi_i, wir_shift_q[KZ_WIR_W-1:1]};
      end
      if (update_wir) begin
        wir_q <= wir_shift_q;
      end
    end
  end

  assign wir_o = wir_q;

  // ---------------------------------------------------------------------------
  // Data register shift stages
  // ---------------------------------------------------------------------------
  logic                            bypass_q;
  kz_setup_t                       setup_shift_q;
  kz_setup_t                       setup_q;
  logic         [ KZ_RUN_DR_W-1:0] run_shift_q;
  kz_status_t                      status_shift_q;
  logic         [KZ_DIAG_DR_W-1:0] diag_shift_q;
  kz_ucode_dr_t                    ucode_shift_q;
  logic         [KZ_DIAG_DR_W-1:0] diag_capture;

  assign diag_capture = rec_valid_i ? {rec_i, 1'b1} : '0;

  always_ff @(posedge wrck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q       <= 1'b0;
      setup_shift_q  <= '0;
      run_shift_q    <= '0;
      status_shift_q <= '0;
      diag_shift_q   <= '0;
      ucode_shift_q  <= '0;
    end else if (capture_dr) begin
      unique case (dr_select)
        DR_SETUP:  setup_shift_q <= setup_q;
        DR_RUN:    run_shift_q <= '0;
        DR_STATUS: status_shift_q <= status_i;
        DR_DIAG:   diag_shift_q <= diag_capture;
        DR_UCODE:  ucode_shift_q <= '0;
        default:   bypass_q <= 1'b0;
      endcase
    end else if (shift_dr) begin
      unique case (dr_select)
        DR_SETUP:  setup_shift_q <= {wsi_i, setup_shift_q[KZ_SETUP_W-1:1]};
        DR_RUN:    run_shift_q <= {wsi_i, run_shift_q[KZ_RUN_DR_W-1:1]};
        DR_STATUS: status_shift_q <= {wsi_i, status_shift_q[KZ_STATUS_W-1:1]};
        DR_DIAG:   diag_shift_q <= {wsi_i, diag_shift_q[KZ_DIAG_DR_W-1:1]};
        DR_UCODE:  ucode_shift_q <= {wsi_i, ucode_shift_q[KZ_UCODE_DR_W-1:1]};
        default:   bypass_q <= wsi_i;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Setup update stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge wrck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= '0;
    end else if (update_dr && dr_select == DR_SETUP) begin
      setup_q <= setup_shift_q;
    end
  end

  assign setup_o = setup_q;

  // ---------------------------------------------------------------------------
  // Updates that send a message
  // ---------------------------------------------------------------------------
  logic    send_bypass;
  logic    send_run;
  logic    send_ucode;
  kz_cmd_e run_code;

  assign run_code = kz_cmd_e'(run_shift_q);
  assign send_bypass = update_wir && wir_shift_q == KZ_WIR_BYPASS;
  assign send_run    = update_dr && dr_select == DR_RUN &&
                       run_code != KZ_CMD_NONE && run_code != KZ_CMD_BYPASS;
  assign send_ucode = update_dr && dr_select == DR_UCODE && ucode_shift_q.write;

  assign send_o = send_bypass || send_run || send_ucode;

  always_comb begin
    send_cmd_o   = KZ_CMD_NONE;
    send_ucode_o = '0;
    if (send_bypass) begin
      send_cmd_o = KZ_CMD_BYPASS;
    end else if (send_run) begin
      send_cmd_o = run_code;
    end else if (send_ucode) begin
      send_ucode_o = ucode_shift_q;
    end
  end

  // ---------------------------------------------------------------------------
  // KZ_DIAG events
  // ---------------------------------------------------------------------------
  assign diag_capture_o = capture_dr && dr_select == DR_DIAG;
  assign diag_update_o  = update_dr && dr_select == DR_DIAG;
  assign diag_abandon_o = (capturewr_i && !diag_capture_o) || update_wir;

  // ---------------------------------------------------------------------------
  // Serial output
  // ---------------------------------------------------------------------------
  logic serial_out;
  logic wso_q;

  always_comb begin
    if (selectwir_i) begin
      serial_out = wir_shift_q[0];
    end else begin
      unique case (dr_select)
        DR_SETUP:  serial_out = setup_shift_q[0];
        DR_RUN:    serial_out = run_shift_q[0];
        DR_STATUS: serial_out = status_shift_q[0];
        DR_DIAG:   serial_out = diag_shift_q[0];
        DR_UCODE:  serial_out = ucode_shift_q[0];
        default:   serial_out = bypass_q;
      endcase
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
  `KZ_ASSERT_KNOWN(wsp_wso_known_a, wso_o, wrck_i, rst_ni)
  `KZ_ASSERT_KNOWN(wsp_send_known_a, send_o, wrck_i, rst_ni)

endmodule
