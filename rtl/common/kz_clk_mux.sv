// =============================================================================
// kz_clk_mux.sv : glitch-free mux of two asynchronous clocks
// =============================================================================

module kz_clk_mux (
    input  logic clk0_i,
    input  logic rst0_ni,
    input  logic clk1_i,
    input  logic rst1_ni,
    input  logic sel_i,
    output logic clk_o,
    output logic on_clk0_o,
    output logic on_clk1_o
);

  `include "kz_assert.svh"

  // sel_i must hold each value until the switch it asks for has finished. A
  // shorter pulse can leave a request in both synchronizers and enable both
  // clocks at once.
  logic want0;
  logic want1;
  logic want0_sync;
  logic want1_sync;
  logic enable0_q;
  logic enable1_q;

  // ---------------------------------------------------------------------------
  // clk0 side
  // ---------------------------------------------------------------------------
  assign want0 = !sel_i && !enable1_q;

  kz_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync0 (
      .clk_i (clk0_i),
      .rst_ni(rst0_ni),
      .d_i   (want0),
      .q_o   (want0_sync)
  );

  // Enables change on the falling edge, while the clock they gate is low
  always_ff @(negedge clk0_i or negedge rst0_ni) begin
    if (!rst0_ni) begin
      enable0_q <= 1'b0;
    end else begin
      enable0_q <= want0_sync;
    end
  end

  // ---------------------------------------------------------------------------
  // clk1 side
  // ---------------------------------------------------------------------------
  assign want1 = sel_i && !enable0_q;

  // rst1_ni clears this side without any clk1 edge, so the mux falls back
  // to clk0 even when clk1 has stopped
  kz_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync1 (
      .clk_i (clk1_i),
      .rst_ni(rst1_ni),
      .d_i   (want1),
      .q_o   (want1_sync)
  );

  always_ff @(negedge clk1_i or negedge rst1_ni) begin
    if (!rst1_ni) begin
      enable1_q <= 1'b0;
    end else begin
      enable1_q <= want1_sync;
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  assign clk_o     = (clk0_i && enable0_q) || (clk1_i && enable1_q);
  assign on_clk0_o = enable0_q;
  assign on_clk1_o = enable1_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_NEVER(clk_mux_both_a, enable0_q && enable1_q, clk0_i, rst0_ni)

endmodule
