// =============================================================================
// kz_sync.sv : multi-flop level synchronizer
// =============================================================================

module kz_sync #(
    parameter int unsigned             WIDTH       = 1,
    parameter int unsigned             STAGES      = 2,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  `include "kz_assert.svh"

  `KZ_ASSERT_INIT(sync_stages_a, STAGES >= 2)

  logic [STAGES-1:0][WIDTH-1:0] stage_q;

  // Each bit is synchronized on its own. A multi-bit d_i must be gray coded
  // or held stable across the capture to avoid mixing old and new bits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {STAGES{RESET_VALUE}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], d_i};
    end
  end

  assign q_o = stage_q[STAGES-1];

endmodule
