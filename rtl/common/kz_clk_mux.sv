// =============================================================================
// kz_clk_mux.sv : glitch-free mux of two asynchronous clocks
// =============================================================================

module kz_clk_mux (
    input  logic clk0_i,
    input  logic rst0_ni,
    input  logic switch_rst_ni,
    input  logic clk1_i,
    input  logic rst1_ni,
    input  logic sel_i,
    output logic clk_o,
    output logic on_clk0_o,
    output logic on_clk1_o
);

  `include "kz_assert.svh"

  // The clk0 side runs the switch as a four-phase handshake with the clk1
  // side. The request rises only once enable0_q has fallen and the clk1 side
  // is seen idle, and it falls only once that side is seen enabled, so a
  // request is never withdrawn while it is on its way. enable0_q rises only
  // with the request and the acknowledge both low. sel_i is a clk0 level that
  // may change at any clk0 edge, and a change during a switch takes effect
  // once the switch has finished.
  //
  // rst0_ni clears enable0_q and must be asserted only with the two other
  // resets, so the output then has no clock. rst1_ni clears the clk1 side
  // without any clk1 edge. switch_rst_ni clears the request and the
  // acknowledge, so the clk0 side takes its clock back even when clk1 has
  // stopped. These two are asserted as a pair. Each assertion of
  // switch_rst_ni must begin while rst1_ni is asserted, and rst1_ni must hold
  // until switch_rst_ni has begun. The clk1 side is then clear and stays
  // clear, because no request is made in the switch reset. A lone rst1_ni
  // pulse would drop the acknowledge while the request is still high.
  logic req1_q;
  logic req1_sync;
  logic ack1;
  logic enable0_q;
  logic enable1_q;

  // ---------------------------------------------------------------------------
  // clk0 side
  // ---------------------------------------------------------------------------
  kz_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_ack1_sync (
      .clk_i (clk0_i),
      .rst_ni(switch_rst_ni),
      .d_i   (enable1_q),
      .q_o   (ack1)
  );

  always_ff @(posedge clk0_i or negedge switch_rst_ni) begin
    if (!switch_rst_ni) begin
      req1_q <= 1'b0;
    end else if (!req1_q) begin
      req1_q <= sel_i && !enable0_q && !ack1;
    end else begin
      req1_q <= sel_i || !ack1;
    end
  end

  // Enables change on the falling edge, while the clock they gate is low
  always_ff @(negedge clk0_i or negedge rst0_ni) begin
    if (!rst0_ni) begin
      enable0_q <= 1'b0;
    end else begin
      enable0_q <= !sel_i && !req1_q && !ack1;
    end
  end

  // ---------------------------------------------------------------------------
  // clk1 side
  // ---------------------------------------------------------------------------
  // rst1_ni clears this side without any clk1 edge
  kz_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_req1_sync (
      .clk_i (clk1_i),
      .rst_ni(rst1_ni),
      .d_i   (req1_q),
      .q_o   (req1_sync)
  );

  always_ff @(negedge clk1_i or negedge rst1_ni) begin
    if (!rst1_ni) begin
      enable1_q <= 1'b0;
    end else begin
      enable1_q <= req1_sync;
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
  `KZ_ASSERT_NEVER(clk_mux_req_enable0_a, req1_q && enable0_q, clk0_i, rst0_ni)

endmodule
