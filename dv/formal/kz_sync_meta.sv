// =============================================================================
// kz_sync_meta.sv : kz_sync with a free first-stage resolution
// =============================================================================

// Read in place of rtl/common/kz_sync.sv. Each bit enters the first stage
// through kz_sync_meta_step, which may hold back a change for one edge, so
// the bits of one word can resolve a cycle apart.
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

  logic [WIDTH-1:0] first;
  logic [STAGES-1:0][WIDTH-1:0] stage_q;

  for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_bit
    kz_sync_meta_step u_step (
        .d_i(d_i[bit_index]),
        .q_o(first[bit_index])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {STAGES{RESET_VALUE}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], first};
    end
  end

  assign q_o = stage_q[STAGES-1];

endmodule
