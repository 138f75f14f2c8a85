// =============================================================================
// kz_ram_1r1w.sv : flop array with one write and one read port
// =============================================================================

module kz_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  `include "kz_assert.svh"

  localparam int unsigned MAX_BITS = 4096;

  // The layout flow turns larger arrays into macros, and there are none
  `KZ_ASSERT_INIT(ram_size_a, WIDTH * DEPTH <= MAX_BITS)

  logic [DEPTH-1:0][WIDTH-1:0] mem_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  assign rdata_o = mem_q[raddr_i];

endmodule
