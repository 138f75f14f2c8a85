// =============================================================================
// kz_handshake_props.sv : held-word handshake properties of kz_handshake
// =============================================================================

`include "kz_assert.svh"

module kz_handshake_props #(
    parameter int unsigned WIDTH = 1
) (
    // Source side
    input logic             src_clk_i,
    input logic             src_rst_ni,
    input logic             accept,
    input logic [WIDTH-1:0] src_data_i,
    input logic [WIDTH-1:0] held_q,
    input logic             request_q,
    input logic [      1:0] acknowledge_stages,

    // Destination side
    input logic             dst_clk_i,
    input logic             dst_rst_ni,
    input logic             arrived,
    input logic             dst_valid_o,
    input logic [WIDTH-1:0] dst_data_o,
    input logic [      1:0] request_stages,
    input logic             taken_q,
    input logic             acknowledge_q
);

  logic [      1:0] sends_q;
  logic [      1:0] takes_q;
  logic [WIDTH-1:0] sent_q;
  logic [WIDTH-1:0] sent_prev_q;
  logic [WIDTH-1:0] taken_word;
  logic [      1:0] outstanding;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      sends_q     <= '0;
      sent_q      <= '0;
      sent_prev_q <= '0;
    end else if (accept) begin
      sends_q     <= sends_q + 1'b1;
      sent_q      <= src_data_i;
      sent_prev_q <= sent_q;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      takes_q <= '0;
    end else if (arrived) begin
      takes_q <= takes_q + 1'b1;
    end
  end

  // The toggle runs from request_q through the take and the acknowledge back
  // to the source, and this ring holds at most one edge at any time
  logic [6:0] ring;
  logic [5:0] ring_edges;
  logic       ring_ok;

  assign outstanding = sends_q - takes_q;
  assign ring        = {request_q, request_stages, taken_q, acknowledge_q, acknowledge_stages};
  assign ring_edges  = ring[6:1] ^ ring[5:0];
  assign ring_ok     = ($countones(ring_edges) <= 1) && (outstanding <= 2'd1) &&
                       ((outstanding == 2'd1) == (request_q != taken_q));
  // A word taken at the last edge may already be followed by a new send
  assign taken_word  = (outstanding == '0) ? sent_q : sent_prev_q;

  // The ring is checked while both sides are out of reset. A side cleared
  // later than the other may see the other's clear as a toggle.
  logic both_rst_n;

  assign both_rst_n = src_rst_ni && dst_rst_ni;

  // ---------------------------------------------------------------------------
  // Source side
  // ---------------------------------------------------------------------------
  `KZ_ASSERT(a_ring_src, ring_ok, src_clk_i, both_rst_n)
  `KZ_ASSERT(a_held_sent, held_q == sent_q, src_clk_i, src_rst_ni)

  // ---------------------------------------------------------------------------
  // Destination side
  // ---------------------------------------------------------------------------
  `KZ_ASSERT(a_ring_dst, ring_ok && (held_q == sent_q), dst_clk_i, both_rst_n)
  `KZ_ASSERT(a_take_once, !arrived || (outstanding == 2'd1), dst_clk_i, both_rst_n)
  `KZ_ASSERT(a_take_word, !dst_valid_o || (dst_data_o == taken_word), dst_clk_i, both_rst_n)

endmodule

bind kz_handshake kz_handshake_props #(
    .WIDTH(WIDTH)
) u_props (
    .src_clk_i         (src_clk_i),
    .src_rst_ni        (src_rst_ni),
    .accept            (accept),
    .src_data_i        (src_data_i),
    .held_q            (held_q),
    .request_q         (request_q),
    .acknowledge_stages({u_acknowledge_sync.stage_q[0], u_acknowledge_sync.stage_q[1]}),
    .dst_clk_i         (dst_clk_i),
    .dst_rst_ni        (dst_rst_ni),
    .arrived           (arrived),
    .dst_valid_o       (dst_valid_o),
    .dst_data_o        (dst_data_o),
    .request_stages    ({u_request_sync.stage_q[0], u_request_sync.stage_q[1]}),
    .taken_q           (taken_q),
    .acknowledge_q     (acknowledge_q)
);
