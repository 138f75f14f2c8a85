// =============================================================================
// kz_reset_tb.sv : netlist reset check from unknown flop values
// =============================================================================

`timescale 1ns / 1ps

module kz_reset_tb;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam realtime     ClkPeriod     = 12.5;
  localparam realtime     WrckPeriod    = 50.17;
  localparam int unsigned ResetCycles   = 8;
  localparam int unsigned LoadLimit     = 200_000;
  localparam int unsigned SettleCycles  = 16;
  localparam int unsigned OtpBusyCycles = 3;
  // verilog_format: on

  `include "kz_reset_ports.svh"

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned NumMems    = $bits(lock_o);
  localparam int unsigned MemReqBits = $bits(mem_req_o) / NumMems;
  // verilog_format: on

  int unsigned        errors;
  int unsigned        cycles;
  logic [NumMems-1:0] released;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  initial begin
    clk_i = 1'b0;
    forever #(ClkPeriod / 2) clk_i = ~clk_i;
  end

  initial begin
    wrck_i = 1'b0;
    #(7.3);
    forever #(WrckPeriod / 2) wrck_i = ~wrck_i;
  end

  // ---------------------------------------------------------------------------
  // Blank OTP array
  // ---------------------------------------------------------------------------
  // Busy rises at the edge that samples a request and reads return zero.
  int unsigned otp_remaining;

  always @(posedge clk_i) begin
    if (otp_remaining > 0) begin
      otp_remaining <= otp_remaining - 1;
      otp_busy_i    <= (otp_remaining > 1);
    end else if (otp_rd_o === 1'b1 || otp_pgm_o === 1'b1) begin
      otp_remaining <= OtpBusyCycles;
      otp_busy_i    <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Memory pins until release
  // ---------------------------------------------------------------------------
  // A memory is released when its lock_o falls. Until then its CE and WE
  // must be a known low at every change of the memory pins.
  task automatic check_memory_pins();
    for (int mem = 0; mem < NumMems; mem++) begin
      if (!released[mem]) begin
        if (mem_req_o[mem*MemReqBits+MemReqBits-1] !== 1'b0 ||
            mem_req_o[mem*MemReqBits+MemReqBits-2] !== 1'b0) begin
          $display("%t ERROR mem %0d accessed before release (ce=%b we=%b)", $realtime, mem,
                   mem_req_o[mem*MemReqBits+MemReqBits-1], mem_req_o[mem*MemReqBits+MemReqBits-2]);
          errors++;
        end
        if (lock_o[mem] === 1'b0) released[mem] = 1'b1;
      end
    end
  endtask

  bit pins_checked;

  always @(mem_req_o or lock_o) begin
    if (pins_checked) begin
      #0.01;
      check_memory_pins();
    end
  end

  always @(posedge clk_i) cycles <= cycles + 1;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned unknown;
    errors        = 0;
    cycles        = 0;
    released      = '0;
    pins_checked  = 1'b0;
    otp_remaining = 0;

    // Every flop starts unknown, and both resets are asserted at once
    zero_inputs();
    rst_ni  = 1'b0;
    wrstn_i = 1'b0;
    #1;
    pins_checked = 1'b1;
    check_memory_pins();

    repeat (ResetCycles) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(negedge wrck_i);
    wrstn_i = 1'b1;

    // Power-up load
    while (released !== '1 && cycles < LoadLimit) begin
      @(posedge clk_i);
      check_memory_pins();
    end
    if (released !== '1) begin
      $display("%t ERROR memories 0x%h still locked after %0d cycles", $realtime, ~released,
               cycles);
      errors++;
    end else begin
      $display("%t memories released %0d cycles after time 0", $realtime, cycles);
    end

    repeat (SettleCycles) @(negedge clk_i);
    check_outputs_known(unknown);
    errors += unknown;

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
