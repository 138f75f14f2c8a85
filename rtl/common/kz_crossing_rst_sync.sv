// =============================================================================
// kz_crossing_rst_sync.sv : reset with a second term asserted on the clock
// =============================================================================

module kz_crossing_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic late_rst_ni,
    output logic rst_no
);

  `include "kz_assert.svh"

  localparam int unsigned STAGES = 2;

  // ---------------------------------------------------------------------------
  // Pulse hold
  // ---------------------------------------------------------------------------
  // A late_rst_ni pulse of any width clears hold_q at once and stays visible
  // until two edges after its release, so the synchronizer below never
  // misses it.
  logic              hold_rst_n;
  logic [STAGES-1:0] hold_q;

  assign hold_rst_n = rst_ni && late_rst_ni;

  always_ff @(posedge clk_i or negedge hold_rst_n) begin
    if (!hold_rst_n) begin
      hold_q <= '0;
    end else begin
      hold_q <= {hold_q[STAGES-2:0], 1'b1};
    end
  end

  // ---------------------------------------------------------------------------
  // Synchronizer
  // ---------------------------------------------------------------------------
  // rst_ni clears at once. The late term is sampled like data, so it is
  // asserted and released at a clock edge and its path is timed.
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0] stage_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], hold_q[STAGES-1]};
    end
  end

  assign rst_no = stage_q[STAGES-1];

endmodule
