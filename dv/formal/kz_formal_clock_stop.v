// =============================================================================
// kz_formal_clock_stop.v : clock that may stop for good
// =============================================================================

// Read with read_verilog -formal, as the gclk attribute is needed here. From
// the step after stop_i is first high, clk_o holds the level it had in that
// step, so stopping makes no edge. The clock may stop high or low.
module kz_formal_clock_stop (
    input  wire clk_i,
    input  wire stop_i,
    output wire clk_o,
    output wire stopped_o
);

  (* gclk *) reg global_clk;

  reg stopped_q = 1'b0;
  reg level_q = 1'b0;

  always @(posedge global_clk) begin
    stopped_q <= stopped_q || stop_i;
    level_q   <= clk_o;
  end

  assign clk_o     = stopped_q ? level_q : clk_i;
  assign stopped_o = stopped_q;

endmodule
