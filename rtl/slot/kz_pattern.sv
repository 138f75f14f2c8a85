// =============================================================================
// kz_pattern.sv : test data word from a background descriptor
// =============================================================================

module kz_pattern
  import kz_pkg::*;
#(
    parameter kz_mem_cfg_t CFG = KZ_DEFAULT_CFG[0]
) (
    input  kz_bg_e                  bg_i,
    input  logic   [           1:0] pol_i,
    input  logic                    row_i,
    input  logic                    col_i,
    output logic   [KZ_TDATA_W-1:0] data_o
);

  `include "kz_assert.svh"

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned TEST_W    = 32'(CFG.width) + 32'(CFG.spare_cols);
  localparam int unsigned LANE_LOG2 = $clog2(KZ_LANE_W);
  // verilog_format: on

  `KZ_ASSERT_INIT(a_test_width, TEST_W <= KZ_TDATA_W)

  always_comb begin
    logic column;
    logic background;
    data_o = '0;
    for (int unsigned b = 0; b < TEST_W; b++) begin
      // Bit b sits in physical column b*mux + col, so with a mux the column
      // parity is that of the column select and without one that of b.
      column = (CFG.mux_log2 == 0) ? b[0] : col_i;

      unique case (bg_i)
        KZ_BGI_CHECKER: background = row_i ^ column;
        KZ_BGI_ROW:     background = row_i;
        KZ_BGI_COLUMN:  background = column;
        default:        background = 1'b0;
      endcase

      data_o[b] = background ^ pol_i[b[LANE_LOG2]];
    end
  end

endmodule
