// =============================================================================
// kz_wbr_in_cell.sv : compact boundary cell for a memory input
// =============================================================================

module kz_wbr_in_cell (
    input logic clk_i,
    input logic rst_ni,

    // Cell controls
    input logic parallel_shift_i,
    input logic serial_shift_i,
    input logic capture_i,
    input logic test_mode_i,

    // Terminals
    input  logic cfi_i,
    input  logic parallel_i,
    input  logic cti_i,
    output logic cfo_o,
    output logic cto_o
);

  `include "kz_assert.svh"

  logic cell_d;
  logic cell_q;

  // Parallel shift wins so that a serial control can never disturb a march
  always_comb begin
    cell_d = cell_q;
    if (parallel_shift_i) begin
      cell_d = parallel_i;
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

  assign cfo_o = test_mode_i ? cell_q : cfi_i;
  assign cto_o = cell_q;

  `KZ_ASSERT_KNOWN(a_mode_known, test_mode_i, clk_i, rst_ni)

endmodule
