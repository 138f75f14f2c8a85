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
  kz_record_t offer_q;
  logic       request_q;
  logic       pending_q;
  logic       pop_q;
  logic       popped_q;
  logic       acknowledge_q;
  logic       acknowledge_sync;
  logic       offer;
  logic       confirmed;

  kz_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_acknowledge_sync (
      .clk_i (clk_i),
      .rst_ni(clk_rst_ni),
      .d_i   (acknowledge_q),
      .q_o   (acknowledge_sync)
  );

  // The FIFO shows its next head in the cycle after the pop, so no offer is
  // made while pop_q is high
  assign offer     = rec_valid_i && !pending_q && !pop_q;
  assign confirmed = pending_q && acknowledge_sync == request_q;

  always_ff @(posedge clk_i or negedge clk_rst_ni) begin
    if (!clk_rst_ni) begin
      offer_q   <= '0;
      request_q <= 1'b0;
      pending_q <= 1'b0;
      pop_q     <= 1'b0;
      popped_q  <= 1'b0;
    end else begin
      pop_q <= confirmed;
      if (offer) begin
        offer_q   <= rec_i;
        request_q <= !request_q;
        pending_q <= 1'b1;
      end else if (confirmed) begin
        pending_q <= 1'b0;
        popped_q  <= 1'b1;
      end
    end
  end

  assign rec_pop_o = pop_q;

  // ---------------------------------------------------------------------------
  // Holding register on WRCK
  // ---------------------------------------------------------------------------
  kz_record_t hold_q;
  logic       hold_valid_q;
  logic       captured_q;
  logic       request_sync;
  logic       copy;
  logic       confirm;

  kz_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_request_sync (
      .clk_i (wrck_i),
      .rst_ni(wrck_rst_ni),
      .d_i   (request_q),
      .q_o   (request_sync)
  );

  assign copy    = request_sync != acknowledge_q && !hold_valid_q;
  assign confirm = update_i && captured_q;

  // offer_q is read without a synchronizer. It holds still from its request
  // toggle until the confirming acknowledge has crossed back.
  always_ff @(posedge wrck_i or negedge wrck_rst_ni) begin
    if (!wrck_rst_ni) begin
      hold_q        <= '0;
      hold_valid_q  <= 1'b0;
      acknowledge_q <= 1'b0;
    end else if (copy) begin
      hold_q       <= offer_q;
      hold_valid_q <= 1'b1;
    end else if (confirm) begin
      hold_valid_q  <= 1'b0;
      acknowledge_q <= !acknowledge_q;
    end
  end

  // Only a capture that loaded a valid record arms the confirm. The flag sits
  // on the crossing reset so a record captured before rst_ni can never pop the
  // first record after it.
  always_ff @(posedge wrck_i or negedge wrck_rst_ni) begin
    if (!wrck_rst_ni) begin
      captured_q <= 1'b0;
    end else if (capture_i) begin
      captured_q <= hold_valid_q;
    end else if (update_i || abandon_i) begin
      captured_q <= 1'b0;
    end
  end

  assign hold_valid_o = hold_valid_q;
  assign hold_o       = hold_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_NEVER(wsp_pop_empty_a, rec_pop_o && !rec_valid_i, clk_i, clk_rst_ni)
  `KZ_ASSERT_NEVER(wsp_confirm_empty_a, confirm && !hold_valid_q, wrck_i, wrck_rst_ni)
  `KZ_ASSERT_NEVER(wsp_copy_confirm_a, copy && confirm, wrck_i, wrck_rst_ni)
  `KZ_ASSERT_KNOWN(wsp_pop_known_a, rec_pop_o, clk_i, clk_rst_ni)

  // acknowledge_q is read across domains on purpose: an offer must never be
  // made while the WRCK side still holds an unconfirmed record
  `KZ_ASSERT_NEVER(wsp_rec_overrun_a, offer && (acknowledge_q != request_q), clk_i, clk_rst_ni)

  // A FIFO that has not advanced after a pop would hand the same record out twice
  `KZ_ASSERT_NEVER(wsp_rec_repeat_a, offer && popped_q && rec_i.seq == offer_q.seq, clk_i,
                   clk_rst_ni)

endmodule
