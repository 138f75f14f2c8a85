// =============================================================================
// kz_wsp_prefetch.sv : one-record prefetch from clk to WRCK
// =============================================================================

module kz_wsp_prefetch
  import kz_pkg::*;
(
    input  logic       clk_i,
    input  logic       clk_rst_ni,
    input  logic       rec_valid_i,
    input  kz_record_t rec_i,
    output logic       rec_pop_o,

    input  logic       wrck_i,
    input  logic       wrck_rst_ni,
    input  logic       capture_i,
    input  logic       update_i,
    input  logic       abandon_i,
    output logic       hold_valid_o,
    output kz_record_t hold_o
);

  `include "kz_assert.svh"

  // ---------------------------------------------------------------------------
  // Offer on clk
  // ---------------------------------------------------------------------------
  logic                busy;
  logic                pending_q;
  logic                pop_q;
  logic                popped_q;
  logic [KZ_SEQ_W-1:0] offer_seq_q;
  logic                offer;
  logic                acknowledged;
  logic                acknowledged_q;
  logic                confirmed;

  // The FIFO shows its next head in the cycle after the pop, so no offer is
  // made while pop_q is high
  assign offer        = rec_valid_i && !pending_q && !pop_q;
  assign acknowledged = pending_q && !busy;

  // wrstn_i clears the WRCK half at once and this half up to three edges
  // later, and the cleared acknowledge can end the busy state on its way. A
  // confirm must therefore be seen at two edges, so the crossing reset
  // cancels such an acknowledge before it pops.
  assign confirmed    = acknowledged && acknowledged_q;

  always_ff @(posedge clk_i or negedge clk_rst_ni) begin
    if (!clk_rst_ni) begin
      acknowledged_q <= 1'b0;
      pending_q      <= 1'b0;
      pop_q          <= 1'b0;
      popped_q       <= 1'b0;
      offer_seq_q    <= '0;
    end else begin
      acknowledged_q <= acknowledged && !confirmed;
      pop_q          <= confirmed;
      if (offer) begin
        pending_q   <= 1'b1;
        offer_seq_q <= rec_i.seq;
      end else if (confirmed) begin
        pending_q <= 1'b0;
        popped_q  <= 1'b1;
      end
    end
  end

  assign rec_pop_o = pop_q;

  // ---------------------------------------------------------------------------
  // Crossing
  // ---------------------------------------------------------------------------
  // The acknowledge waits for the confirming update, so the record stays in
  // the FIFO until the tester has shifted it out
  logic       valid;
  logic       confirm;
  kz_record_t record;

  kz_handshake #(
      .WIDTH($bits(kz_record_t))
  ) u_handshake (
      .src_clk_i    (clk_i),
      .src_rst_ni   (clk_rst_ni),
      .src_send_i   (offer),
      .src_data_i   (rec_i),
      .src_busy_o   (busy),
      .dst_clk_i    (wrck_i),
      .dst_rst_ni   (wrck_rst_ni),
      .dst_release_i(confirm),
      .dst_valid_o  (valid),
      .dst_data_o   (record)
  );

  // ---------------------------------------------------------------------------
  // Holding register on WRCK
  // ---------------------------------------------------------------------------
  logic hold_valid;
  logic hold_valid_q;
  logic captured_q;

  assign hold_valid = valid || hold_valid_q;
  assign confirm    = update_i && captured_q;

  always_ff @(posedge wrck_i or negedge wrck_rst_ni) begin
    if (!wrck_rst_ni) begin
      hold_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= hold_valid && !confirm;
    end
  end

  // Only a capture that loaded a valid record arms the confirm. The flag sits
  // on the crossing reset so a record captured before rst_ni can never pop the
  // first record after it.
  always_ff @(posedge wrck_i or negedge wrck_rst_ni) begin
    if (!wrck_rst_ni) begin
      captured_q <= 1'b0;
    end else if (capture_i) begin
      captured_q <= hold_valid;
    end else if (update_i || abandon_i) begin
      captured_q <= 1'b0;
    end
  end

  assign hold_valid_o = hold_valid;
  assign hold_o       = record;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_NEVER(wsp_pop_empty_a, rec_pop_o && !rec_valid_i, clk_i, clk_rst_ni)
  `KZ_ASSERT_NEVER(wsp_offer_busy_a, offer && busy, clk_i, clk_rst_ni)
  `KZ_ASSERT_NEVER(wsp_confirm_empty_a, confirm && !hold_valid, wrck_i, wrck_rst_ni)
  `KZ_ASSERT_NEVER(wsp_arrive_held_a, valid && hold_valid_q, wrck_i, wrck_rst_ni)
  `KZ_ASSERT_KNOWN(wsp_pop_known_a, rec_pop_o, clk_i, clk_rst_ni)

  // A FIFO that has not advanced after a pop would hand the same record out twice
  `KZ_ASSERT_NEVER(wsp_rec_repeat_a, offer && popped_q && rec_i.seq == offer_seq_q, clk_i,
                   clk_rst_ni)

endmodule
