// =============================================================================
// kz_wsp_bfm.sv : IEEE 1500 serial port driver for a wrapper chain
// =============================================================================

module kz_wsp_bfm
  import kz_pkg::*;
  import kz_tb_pkg::*;
#(
  parameter int unsigned NUM_INSTANCES = 1
) (
  input  logic wrck_i,
  output logic wrstn_o,
  output logic selectwir_o,
  output logic shiftwr_o,
  output logic capturewr_o,
  output logic updatewr_o,
  output logic wsi_o,
  input  logic wso_i
);


  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic [KZ_WIR_W-1:0] current_wir[NUM_INSTANCES];
  bit                  wir_known;

  longint unsigned     rise_count;
  longint unsigned     last_update_rise;
  longint unsigned     last_confirm_rise;
  realtime             fall_time;

  int unsigned         errors;
  int unsigned         shift_count;
  bit                  scan_interrupted;

  // WRSTN falls just after time 0, because a reset that is low from the
  // start gives asynchronous-reset flops no edge to act on.
  initial begin
    wrstn_o           = 1'b1;
    selectwir_o       = 1'b0;
    shiftwr_o         = 1'b0;
    capturewr_o       = 1'b0;
    updatewr_o        = 1'b0;
    wsi_o             = 1'b0;
    wir_known         = 1'b0;
    rise_count        = 0;
    last_update_rise  = 0;
    last_confirm_rise = 0;
    fall_time         = -1.0;
    errors            = 0;
    shift_count       = 0;
    scan_interrupted  = 1'b0;
    #0.001;
    wrstn_o = 1'b0;
  end

  always @(posedge wrck_i) rise_count <= rise_count + 1;

  // ---------------------------------------------------------------------------
  // Edge alignment
  // ---------------------------------------------------------------------------
  // Every task starts and ends right after a falling edge, so a task that
  // follows another one drives its first control for the very next rising
  // edge.
  task automatic fall();
    @(negedge wrck_i);
    fall_time = $realtime;
  endtask

  task automatic sync();
    if ($realtime != fall_time) fall();
  endtask

  // Index of the rising edge that acts on controls driven now
  function automatic longint unsigned next_rise();
    return rise_count + 1;
  endfunction

  task automatic drive_idle();
    selectwir_o = 1'b0;
    shiftwr_o   = 1'b0;
    capturewr_o = 1'b0;
    updatewr_o  = 1'b0;
    wsi_o       = 1'b0;
  endtask

  task automatic idle(input int unsigned cycles);
    sync();
    drive_idle();
    repeat (cycles) fall();
  endtask

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  task automatic forget_wir();
    foreach (current_wir[i]) current_wir[i] = KZ_WIR_BYPASS;
    wir_known = 1'b1;
  endtask

  task automatic reset_wsp(input int unsigned cycles = 2);
    sync();
    drive_idle();
    wrstn_o = 1'b0;
    repeat (cycles) fall();
    wrstn_o = 1'b1;
    forget_wir();
  endtask

  // Asserts WRSTN at once, wherever the clock is, and releases it on a
  // falling edge. A scan running in parallel stops at its next falling edge.
  task automatic pulse_wrstn(input int unsigned cycles = 2);
    wrstn_o = 1'b0;
    repeat (cycles) fall();
    wrstn_o = 1'b1;
    forget_wir();
  endtask

  // ---------------------------------------------------------------------------
  // Scan engine
  // ---------------------------------------------------------------------------
  task automatic scan(input bit select_wir, input int unsigned length, input kz_scan_t data_in,
                      output kz_scan_t data_out, input bit capture = 1'b1,
                      input bit update = 1'b1);
    data_out         = '0;
    scan_interrupted = 1'b0;
    if (length > KZ_TB_SCAN_MAX) begin
      $display("%t ERROR kz_wsp_bfm: scan of %0d bits exceeds %0d", $realtime, length,
               KZ_TB_SCAN_MAX);
      errors++;
      return;
    end
    sync();
    drive_idle();
    selectwir_o = select_wir;

    // Capture
    if (capture) begin
      capturewr_o = 1'b1;
      fall();
      capturewr_o = 1'b0;
    end

    // Shift, sampling WSO on the edge that shifts
    for (int unsigned i = 0; i < length; i++) begin
      if (!wrstn_o) break;
      shiftwr_o = 1'b1;
      wsi_o     = data_in[i];
      @(posedge wrck_i);
      data_out[i] = wso_i;
      if (wrstn_o && $isunknown(wso_i)) begin
        $display("%t ERROR kz_wsp_bfm: WSO unknown at shift %0d", $realtime, i);
        errors++;
      end
      shift_count++;
      fall();
    end
    shiftwr_o = 1'b0;
    wsi_o     = 1'b0;

    // Update
    if (!wrstn_o) begin
      scan_interrupted = 1'b1;
      drive_idle();
      return;
    end
    if (update) begin
      while (next_rise() < last_update_rise + 64'(KZ_TB_COMMAND_GAP)) fall();
      updatewr_o       = 1'b1;
      last_update_rise = next_rise();
      fall();
      updatewr_o = 1'b0;
    end
    selectwir_o = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Chain access
  // ---------------------------------------------------------------------------
  // Instance 0 takes WSI, so its register sits at the top of the
  // concatenation and the last instance's bit 0 leaves first.
  task automatic wir_raw(input logic [KZ_WIR_W-1:0] codes[], output kz_scan_t captured);
    kz_scan_t data_in;
    data_in = '0;
    foreach (codes[i]) begin
      data_in[(NUM_INSTANCES-1-i)*KZ_WIR_W+:KZ_WIR_W] = codes[i];
    end
    scan(1'b1, NUM_INSTANCES * KZ_WIR_W, data_in, captured);
    if (!scan_interrupted) begin
      foreach (codes[i]) current_wir[i] = codes[i];
    end
  endtask

  task automatic wir(input kz_wir_e codes[]);
    logic [KZ_WIR_W-1:0] raw[];
    kz_scan_t captured;
    raw = new[NUM_INSTANCES];
    foreach (raw[i]) raw[i] = codes[i];
    wir_raw(raw, captured);
  endtask

  task automatic wir1(input kz_wir_e code);
    kz_wir_e codes[] = '{code};
    wir(codes);
  endtask

  task automatic dr(input int unsigned len_per_instance[], input kz_scan_t data_in,
                    output kz_scan_t data_out);
    int unsigned total;
    total = 0;
    foreach (len_per_instance[i]) total += len_per_instance[i];
    scan(1'b0, total, data_in, data_out);
  endtask

  // Loads the WIR of a single instance only when it changes
  task automatic select(input kz_wir_e code);
    if (!wir_known || current_wir[0] != code) wir1(code);
  endtask

  // ---------------------------------------------------------------------------
  // Single-instance registers
  // ---------------------------------------------------------------------------
  task automatic write_setup(input kz_setup_t setup);
    kz_scan_t data_out;
    select(KZ_WIR_SETUP);
    scan(1'b0, KZ_SETUP_W, kz_scan_t'(setup), data_out);
  endtask

  task automatic read_setup(output kz_setup_t setup);
    kz_scan_t data_out;
    select(KZ_WIR_SETUP);
    scan(1'b0, KZ_SETUP_W, '0, data_out, 1'b1, 1'b0);
    setup = data_out[KZ_SETUP_W-1:0];
  endtask

  task automatic run_cmd(input kz_cmd_e cmd);
    kz_scan_t data_out;
    select(KZ_WIR_RUN);
    scan(1'b0, KZ_RUN_DR_W, kz_scan_t'(cmd), data_out);
  endtask

  task automatic read_status(output kz_status_t status);
    kz_scan_t data_out;
    select(KZ_WIR_STATUS);
    scan(1'b0, KZ_STATUS_W, '0, data_out, 1'b1, 1'b0);
    status = data_out[KZ_STATUS_W-1:0];
  endtask

  // Captures the status and shifts only its low bits, for fast polling
  task automatic peek_status(input int unsigned bits, output kz_status_t status);
    kz_scan_t data_out;
    select(KZ_WIR_STATUS);
    scan(1'b0, bits, '0, data_out, 1'b1, 1'b0);
    status = data_out[KZ_STATUS_W-1:0];
  endtask

  task automatic read_record(output bit valid, output kz_record_t rec);
    kz_scan_t data_out;
    select(KZ_WIR_DIAG);
    while (next_rise() < last_confirm_rise + 64'(KZ_TB_DIAG_GAP)) fall();
    scan(1'b0, KZ_DIAG_DR_W, '0, data_out);
    valid = data_out[0];
    rec   = data_out[KZ_DIAG_DR_W-1:1];
    if (valid && !scan_interrupted) last_confirm_rise = last_update_rise;
  endtask

  task automatic drain_records(ref kz_record_t records[$], input int unsigned max);
    bit         valid;
    kz_record_t rec;
    for (int unsigned i = 0; i < max; i++) begin
      read_record(valid, rec);
      if (!valid) break;
      records.push_back(rec);
    end
  endtask

  task automatic ucode_write(input logic [KZ_UCODE_ADDR_W-1:0] addr,
                             input logic [KZ_UCODE_W-1:0] data);
    kz_ucode_dr_t word;
    kz_scan_t     data_out;
    word.data  = data;
    word.addr  = addr;
    word.write = 1'b1;
    select(KZ_WIR_UCODE);
    scan(1'b0, KZ_UCODE_DR_W, kz_scan_t'(word), data_out);
  endtask

endmodule
