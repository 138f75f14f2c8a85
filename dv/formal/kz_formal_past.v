// =============================================================================
// kz_formal_past.v : value of a bit one global step earlier
// =============================================================================

// Read with read_verilog -formal, as the gclk attribute is needed here. The
// output is 0 in the first step.
module kz_formal_past (
    input  wire d_i,
    output reg  q_o
);

  (* gclk *) reg global_clk;

  initial q_o = 1'b0;

  always @(posedge global_clk) begin
    q_o <= d_i;
  end

endmodule
