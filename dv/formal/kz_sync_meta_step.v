// =============================================================================
// kz_sync_meta_step.v : free resolution of a change just before an edge
// =============================================================================

// Read with read_verilog -formal, as the gclk attribute and $anyseq are needed
// here. A flop takes the value of the step before its edge. If the input
// changed in that step, the flop may take the old value instead, chosen freely.
// A change one step earlier is half a clk_i period old and always resolves.
module kz_sync_meta_step (
    input  wire d_i,
    output wire q_o
);

  (* gclk *) reg global_clk;

  reg  d_prev_q;
  wire late = $anyseq;

  always @(posedge global_clk) begin
    d_prev_q <= d_i;
  end

  assign q_o = late ? d_prev_q : d_i;

endmodule
