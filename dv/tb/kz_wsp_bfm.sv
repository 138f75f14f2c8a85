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


  typedef logic [KZ_WIR_W-1:0] wir_code_t;

  typedef enum int unsigned {
    REQUEST_IDLE,
    REQUEST_RESET,
    REQUEST_SELECT,
    REQUEST_SCAN
  } request_kind_e;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  wir_code_t           current_wir[NUM_INSTANCES];
  bit                  wir_known;

  longint unsigned     rise_count;
  longint unsigned     last_update_rise;
  longint unsigned     last_confirm_rise;
  realtime             fall_time;

  int unsigned         errors;
  int unsigned         shift_count;
  bit                  scan_interrupted;

  // ---------------------------------------------------------------------------
  // Request to the scan process
  // ---------------------------------------------------------------------------
  request_kind_e       request_kind;
  int unsigned         request_count;
  bit                  request_select;
  wir_code_t           request_select_code;
  bit                  request_select_wir;
  bit                  request_capture;
  bit                  request_update;
  bit                  request_record;
  bit                  request_wir_load;
  wir_code_t           request_wir_codes[NUM_INSTANCES];
  kz_scan_t            request_data;
  kz_scan_t            reply_data;
  bit                  request_busy;

  // wrstn_o is copied from wrstn_value by an event, never written by a
  // delayed process, to keep the reset fan-out of the design out of the
  // logic that is evaluated on every simulator event.
  logic wrstn_value;
  event wrstn_changed;

  always @(wrstn_changed) wrstn_o = wrstn_value;

  function automatic void drive_wrstn(input logic value);
    wrstn_value = value;
    ->wrstn_changed;
  endfunction

  // WRSTN falls just after time 0, because a reset that is low from the
  // start gives asynchronous-reset flops no edge to act on.
  initial begin
    drive_wrstn(1'b1);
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
    drive_wrstn(1'b0);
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

  task automatic forget_wir();
    foreach (current_wir[i]) current_wir[i] = KZ_WIR_BYPASS;
    wir_known = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Scan engine
  // ---------------------------------------------------------------------------
  task automatic scan_engine(input bit select_wir, input int unsigned length,
                             input kz_scan_t data_in, output kz_scan_t data_out, input bit capture,
                             input bit update);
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

  // Instance 0 takes WSI, so its register sits at the top of the
  // concatenation and the last instance's bit 0 leaves first.
  function automatic kz_scan_t wir_bits(input wir_code_t codes[NUM_INSTANCES]);
    kz_scan_t bits;
    bits = '0;
    foreach (codes[i]) bits[(NUM_INSTANCES-1-i)*KZ_WIR_W+:KZ_WIR_W] = codes[i];
    return bits;
  endfunction

  // ---------------------------------------------------------------------------
  // Scan process
  // ---------------------------------------------------------------------------
  // Every sequence runs in this one process and the tasks below only post
  // requests to it. Tasks are inlined at each call site by the simulator, and
  // this keeps the scan engine to two copies however often tests call it.
  initial begin
    kz_scan_t  select_out;
    wir_code_t select_codes[NUM_INSTANCES];
    request_busy = 1'b0;
    forever begin
      wait (request_busy);
      case (request_kind)
        REQUEST_IDLE: begin
          sync();
          drive_idle();
          repeat (request_count) fall();
        end

        REQUEST_RESET: begin
          sync();
          drive_idle();
          drive_wrstn(1'b0);
          repeat (request_count) fall();
          drive_wrstn(1'b1);
          forget_wir();
        end

        default: begin
          // Instruction of a single instance, loaded only when it changes
          if (request_select && (!wir_known || current_wir[0] != request_select_code)) begin
            foreach (select_codes[i]) select_codes[i] = KZ_WIR_BYPASS;
            select_codes[0] = request_select_code;
            scan_engine(1'b1, NUM_INSTANCES * KZ_WIR_W, wir_bits(select_codes), select_out, 1'b1,
                        1'b1);
            if (!scan_interrupted) current_wir = select_codes;
          end

          if (request_record) begin
            while (next_rise() < last_confirm_rise + 64'(KZ_TB_DIAG_GAP)) fall();
          end

          if (request_kind == REQUEST_SCAN) begin
            scan_engine(request_select_wir, request_count, request_data, reply_data,
                        request_capture, request_update);
          end

          if (request_wir_load && !scan_interrupted) current_wir = request_wir_codes;
          if (request_record && reply_data[0] && !scan_interrupted) begin
            last_confirm_rise = last_update_rise;
          end
        end
      endcase
      request_busy = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  // Both waits use the same expression at every call site, because each
  // distinct wait expression adds a trigger that is evaluated on every event.
  task automatic post(input request_kind_e kind);
    wait (!request_busy);
    request_kind = kind;
    request_busy = 1'b1;
    wait (!request_busy);
  endtask

  task automatic post_scan(input bit select, input kz_wir_e code, input int unsigned length,
                           input kz_scan_t data_in, input bit capture, input bit update,
                           input bit record);
    request_select      = select;
    request_select_code = code;
    request_select_wir  = 1'b0;
    request_wir_load    = 1'b0;
    request_count       = length;
    request_data        = data_in;
    request_capture     = capture;
    request_update      = update;
    request_record      = record;
    post(REQUEST_SCAN);
  endtask

  task automatic idle(input int unsigned cycles);
    request_count = cycles;
    post(REQUEST_IDLE);
  endtask

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  task automatic reset_wsp(input int unsigned cycles = 2);
    request_count = cycles;
    post(REQUEST_RESET);
  endtask

  // Asserts WRSTN at once, wherever the clock is, and releases it on a
  // falling edge. A scan running in parallel stops at its next falling edge.
  task automatic pulse_wrstn(input int unsigned cycles = 2);
    drive_wrstn(1'b0);
    repeat (cycles) fall();
    drive_wrstn(1'b1);
    forget_wir();
  endtask

  // ---------------------------------------------------------------------------
  // Chain access
  // ---------------------------------------------------------------------------
  task automatic scan(input bit select_wir, input int unsigned length, input kz_scan_t data_in,
                      output kz_scan_t data_out, input bit capture = 1'b1, input bit update = 1'b1);
    request_select     = 1'b0;
    request_select_wir = select_wir;
    request_wir_load   = 1'b0;
    request_count      = length;
    request_data       = data_in;
    request_capture    = capture;
    request_update     = update;
    request_record     = 1'b0;
    post(REQUEST_SCAN);
    data_out = reply_data;
  endtask

  task automatic wir_raw(input logic [KZ_WIR_W-1:0] codes[], output kz_scan_t captured);
    foreach (request_wir_codes[i]) request_wir_codes[i] = codes[i];
    request_select     = 1'b0;
    request_select_wir = 1'b1;
    request_wir_load   = 1'b1;
    request_count      = NUM_INSTANCES * KZ_WIR_W;
    request_data       = wir_bits(request_wir_codes);
    request_capture    = 1'b1;
    request_update     = 1'b1;
    request_record     = 1'b0;
    post(REQUEST_SCAN);
    captured = reply_data;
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
    request_select      = 1'b1;
    request_select_code = code;
    request_wir_load    = 1'b0;
    request_record      = 1'b0;
    post(REQUEST_SELECT);
  endtask

  // ---------------------------------------------------------------------------
  // Single-instance registers
  // ---------------------------------------------------------------------------
  task automatic write_setup(input kz_setup_t setup);
    post_scan(1'b1, KZ_WIR_SETUP, KZ_SETUP_W, kz_scan_t'(setup), 1'b1, 1'b1, 1'b0);
  endtask

  task automatic read_setup(output kz_setup_t setup);
    post_scan(1'b1, KZ_WIR_SETUP, KZ_SETUP_W, '0, 1'b1, 1'b0, 1'b0);
    setup = reply_data[KZ_SETUP_W-1:0];
  endtask

  task automatic run_cmd(input kz_cmd_e cmd);
    post_scan(1'b1, KZ_WIR_RUN, KZ_RUN_DR_W, kz_scan_t'(cmd), 1'b1, 1'b1, 1'b0);
  endtask

  task automatic read_status(output kz_status_t status);
    post_scan(1'b1, KZ_WIR_STATUS, KZ_STATUS_W, '0, 1'b1, 1'b0, 1'b0);
    status = reply_data[KZ_STATUS_W-1:0];
  endtask

  // Captures the status and shifts only its low bits, for fast polling
  task automatic peek_status(input int unsigned bits, output kz_status_t status);
    post_scan(1'b1, KZ_WIR_STATUS, bits, '0, 1'b1, 1'b0, 1'b0);
    status = reply_data[KZ_STATUS_W-1:0];
  endtask

  task automatic read_record(output bit valid, output kz_record_t rec);
    post_scan(1'b1, KZ_WIR_DIAG, KZ_DIAG_DR_W, '0, 1'b1, 1'b1, 1'b1);
    valid = reply_data[0];
    rec   = reply_data[KZ_DIAG_DR_W-1:1];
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

  // An instruction write clears the companion word of the entry
  task automatic ucode_write(input logic [KZ_UCODE_ADDR_W-1:0] addr,
                             input logic [KZ_UCODE_W-1:0] data);
    kz_ucode_dr_t word;
    word       = '0;
    word.data  = data;
    word.addr  = addr;
    word.write = 1'b1;
    post_scan(1'b1, KZ_WIR_UCODE, KZ_UCODE_DR_W, kz_scan_t'(word), 1'b1, 1'b1, 1'b0);
  endtask

  task automatic ucode_comp_write(input logic [KZ_UCODE_ADDR_W-1:0] addr,
                                  input kz_comp_word_t comp);
    kz_ucode_dr_t word;
    word           = '0;
    word.data      = KZ_UCODE_W'(comp);
    word.addr      = addr;
    word.companion = 1'b1;
    word.write     = 1'b1;
    post_scan(1'b1, KZ_WIR_UCODE, KZ_UCODE_DR_W, kz_scan_t'(word), 1'b1, 1'b1, 1'b0);
  endtask

endmodule
