// =============================================================================
// kz_wbr_out_cell.sv : compact boundary cell for a memory output
// =============================================================================

module kz_wbr_out_cell (
    input logic clk_i,
    input logic rst_ni,

    // Cell controls
    input logic parallel_shift_i,
    input logic serial_shift_i,
    input logic capture_i,

    // Terminals
    input  logic cfi_i,
    input  logic cti_i,
    output logic cto_o
);

  `include "kz_assert.svh"

  logic cell_d;
  logic cell_q;

  // Parallel shift and capture both take the memory output, parallel shift
  // every cycle and ahead of the serial controls.
  always_comb begin
    cell_d = cell_q;
    if (parallel_shift_i) begin
      cell_d = cfi_i;
    end else if (serial_shift_i) begin
      cell_d = cti_i;
    end else if (capture_i) begin
      cell_d = cfi_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_q <= 1'b0;
    end else begin
      cell_q <= cell_d;
    end
  end

  assign cto_o = cell_q;

  `KZ_ASSERT_KNOWN(a_parallel_known, parallel_shift_i, clk_i, rst_ni)

endmodule
