// =============================================================================
// kz_cov_pkg.sv : wrapper serial port decoder for coverage
// =============================================================================

package kz_cov_pkg;
  import kz_pkg::*;
  import kz_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Register lengths
  // ---------------------------------------------------------------------------
  // The cluster is chosen by the same define as in tb_top. The chain bench
  // is always built without it and has the default cluster.
`ifdef KZ_PNR_CLUSTER
  localparam kz_cluster_cfg_t KZ_COV_CFG = KZ_PNR_CFG;
`else
  localparam kz_cluster_cfg_t KZ_COV_CFG = KZ_DEFAULT_CFG;
`endif

  localparam int unsigned KZ_COV_WBR_W = kz_ref_pkg::kz_ref_wbr_length(KZ_COV_CFG);

  function automatic int unsigned kz_cov_dr_length(input logic [KZ_WIR_W-1:0] wir);
    case (wir)
      KZ_WIR_EXTEST, KZ_WIR_INTEST_RING: return KZ_COV_WBR_W;
      KZ_WIR_SETUP:                      return KZ_SETUP_W;
      KZ_WIR_RUN:                        return KZ_RUN_DR_W;
      KZ_WIR_STATUS:                     return KZ_STATUS_W;
      KZ_WIR_DIAG:                       return KZ_DIAG_DR_W;
      KZ_WIR_UCODE:                      return KZ_UCODE_DR_W;
      KZ_WIR_REPAIR, KZ_WIR_FUSE_READ:   return KZ_VIEW_W;
      KZ_WIR_ROM_SIG:                    return KZ_ROM_SIG_DR_W;
      default:                           return 1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Pin-level decoder of one instance
  // ---------------------------------------------------------------------------
  // step() is called at every rising WRCK edge with the pins of the instance
  // and reports what that edge completed.
  typedef struct packed {
    bit wir_update;  // wir holds the instruction just loaded
    bit scan_end;    // out_bits holds the bits shifted out since the capture
    bit dr_update;   // stage holds the data register value just updated
  } kz_cov_wsp_event_t;

  class kz_cov_wsp_decoder;
    logic [KZ_WIR_W-1:0] wir;
    logic [KZ_WIR_W-1:0] wir_stage;

    // Data register scan of the current instruction
    logic [KZ_WIR_W-1:0] scan_wir;
    bit                  scan_select_wir;
    bit                  shifting;
    kz_scan_t            stage;
    kz_scan_t            out_bits;
    int unsigned         out_count;

    function new();
      reset();
    endfunction

    function void reset();
      wir       = KZ_WIR_BYPASS;
      wir_stage = '0;
      scan_wir  = KZ_WIR_BYPASS;
      shifting  = 1'b0;
      stage     = '0;
      out_bits  = '0;
      out_count = 0;
    endfunction

    function kz_cov_wsp_event_t step(input logic wrstn, input logic selectwir, input logic shiftwr,
                                     input logic capturewr, input logic updatewr, input logic wsi,
                                     input logic wso);
      kz_cov_wsp_event_t event_bits;
      int unsigned       length;
      event_bits = '0;
      if (wrstn !== 1'b1) begin
        reset();
        return event_bits;
      end

      // Shift ended at the previous edge
      if (shifting && shiftwr !== 1'b1) begin
        shifting             = 1'b0;
        event_bits.scan_end  = !scan_select_wir;
      end

      // Capture
      if (capturewr === 1'b1) begin
        if (selectwir === 1'b1) wir_stage = KZ_WIR_CAPTURE;
        scan_wir        = wir;
        scan_select_wir = (selectwir === 1'b1);
        out_bits        = '0;
        out_count       = 0;
      end

      // Shift, WSI entering at the top of the selected register
      if (shiftwr === 1'b1) begin
        if (!shifting) begin
          scan_wir        = wir;
          scan_select_wir = (selectwir === 1'b1);
        end
        shifting = 1'b1;
        if (selectwir === 1'b1) begin
          wir_stage = {wsi, wir_stage[KZ_WIR_W-1:1]};
        end else begin
          length = kz_cov_dr_length(wir);
          stage  = stage >> 1;
          stage[length-1] = wsi;
          if (out_count < KZ_TB_SCAN_MAX) out_bits[out_count] = wso;
          out_count++;
        end
      end

      // Update
      if (updatewr === 1'b1) begin
        if (selectwir === 1'b1) begin
          wir                   = wir_stage;
          event_bits.wir_update = 1'b1;
        end else begin
          scan_wir             = wir;
          event_bits.dr_update = 1'b1;
        end
      end
      return event_bits;
    endfunction
  endclass

endpackage
