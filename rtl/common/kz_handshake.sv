// =============================================================================
// kz_handshake.sv : held-word toggle handshake between two clocks
// =============================================================================

module kz_handshake #(
    parameter int unsigned WIDTH = 1
) (
    // Source side
    input  logic             src_clk_i,
    input  logic             src_rst_ni,
    input  logic             src_send_i,
    input  logic [WIDTH-1:0] src_data_i,
    output logic             src_busy_o,

    // Destination side
    input  logic             dst_clk_i,
    input  logic             dst_rst_ni,
    input  logic             dst_release_i,
    output logic             dst_valid_o,
    output logic [WIDTH-1:0] dst_data_o
);

  `include "kz_assert.svh"

  // ---------------------------------------------------------------------------
  // Source
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] held_q;
  logic             request_q;
  logic             acknowledge_q;
  logic             acknowledge_sync;
  logic             busy;
  logic             accept;

  kz_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_acknowledge_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (acknowledge_q),
      .q_o   (acknowledge_sync)
  );

  assign busy   = request_q != acknowledge_sync;
  assign accept = src_send_i && !busy;

  // A send while busy is dropped. The destination may be reading held_q at
  // any time until the acknowledge is back, so the word must not move.
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      held_q    <= '0;
      request_q <= 1'b0;
    end else if (accept) begin
      held_q    <= src_data_i;
      request_q <= !request_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Destination
  // ---------------------------------------------------------------------------
  logic             request_sync;
  logic             taken_q;
  logic             arrived;
  logic             valid_q;
  logic [WIDTH-1:0] data_q;

  kz_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_request_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (request_q),
      .q_o   (request_sync)
  );

  assign arrived = request_sync != taken_q;

  // held_q is read here without a synchronizer. It was written with the
  // request toggle and cannot change before the acknowledge below is back.
  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      taken_q <= 1'b0;
      valid_q <= 1'b0;
      data_q  <= '0;
    end else begin
      taken_q <= request_sync;
      valid_q <= arrived;
      if (arrived) begin
        data_q <= held_q;
      end
    end
  end

  // The acknowledge follows the request at the first edge with dst_release_i
  // high, which is the take itself when the input is tied high
  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      acknowledge_q <= 1'b0;
    end else if (dst_release_i) begin
      acknowledge_q <= request_sync;
    end
  end

  assign src_busy_o  = busy;
  assign dst_valid_o = valid_q;
  assign dst_data_o  = data_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // One side may be cleared a few cycles before the other, and the toggles
  // that the clear makes are not transfers, so the checks that follow a
  // toggle across wait until both sides are out of reset.
  logic both_rst_n;

  assign both_rst_n = src_rst_ni && dst_rst_ni;

  // Word held from the toggle until the acknowledge is back
  `KZ_ASSERT(handshake_held_a, !$past(busy) || held_q == $past(held_q), src_clk_i, src_rst_ni)

  // An acknowledge only ever ends the toggle in flight
  `KZ_ASSERT(handshake_ack_once_a, $past(busy) || acknowledge_sync == $past(acknowledge_sync),
             src_clk_i, both_rst_n)

  // No new toggle reaches the destination before the last word was released
  `KZ_ASSERT_NEVER(handshake_take_once_a, arrived && taken_q != acknowledge_q, dst_clk_i,
                   both_rst_n)

  `KZ_ASSERT_KNOWN(handshake_busy_known_a, busy, src_clk_i, src_rst_ni)
  `KZ_ASSERT_KNOWN(handshake_valid_known_a, dst_valid_o, dst_clk_i, dst_rst_ni)

endmodule
