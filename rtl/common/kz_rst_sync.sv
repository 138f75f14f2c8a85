// =============================================================================
// kz_rst_sync.sv : asynchronous-assert, synchronous-release reset
// =============================================================================

module kz_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "kz_assert.svh"

  localparam int unsigned STAGES = 2;

  // Assertions place this reset in disable iff, which Verilator counts as a
  // synchronous use of the flops and flags on every unit that checks under it
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0] stage_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = stage_q[STAGES-1];

endmodule
