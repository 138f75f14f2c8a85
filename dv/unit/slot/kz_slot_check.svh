// =============================================================================
// kz_slot_check.svh : scoreboard and segment scan of a slot check
// =============================================================================

// Included in the body of a check module that declares LABEL, MAX_REPORT,
// SCAN_W, the outputs passed_o and failed_o, and the boundary register
// signals of its slot

// -----------------------------------------------------------------------------
// Scoreboard
// -----------------------------------------------------------------------------
int unsigned passed;
int unsigned failed;

assign passed_o = passed;
assign failed_o = failed;

function automatic void check(input bit condition, input string what);
  if (condition) begin
    passed++;
  end else begin
    if (failed < MAX_REPORT) $display("slot %s: %0t: %s", LABEL, $time, what);
    failed++;
  end
endfunction

// -----------------------------------------------------------------------------
// Segment scan
// -----------------------------------------------------------------------------
// Optional captures, then one shift of length cells, cell 0 nearest to so
task automatic wbr_scan(input logic [SCAN_W-1:0] data_in, output logic [SCAN_W-1:0] data_out,
                        input int unsigned length, input bit capture_in, input bit capture_out);
  data_out = '0;
  if (capture_in || capture_out) begin
    @(negedge clk_i);
    wbr_capture_in  = capture_in;
    wbr_capture_out = capture_out;
    @(negedge clk_i);
    wbr_capture_in  = 1'b0;
    wbr_capture_out = 1'b0;
  end
  for (int unsigned i = 0; i < length; i++) begin
    data_out[i] = wbr_so;
    wbr_si      = data_in[i];
    wbr_shift   = 1'b1;
    @(negedge clk_i);
  end
  wbr_shift = 1'b0;
  wbr_si    = 1'b0;
endtask
