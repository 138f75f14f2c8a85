// =============================================================================
// kz_wsp_mailbox.sv : free-running status and view snapshot to WRCK
// =============================================================================

module kz_wsp_mailbox
  import kz_pkg::*;
(
    input logic       clk_i,
    input logic       clk_rst_ni,
    input kz_status_t status_i,
    input kz_view_t   view_i,

    input  logic       wrck_i,
    input  logic       wrck_rst_ni,
    output kz_status_t status_o,
    output kz_view_t   view_o
);

  `include "kz_assert.svh"

  // ---------------------------------------------------------------------------
  // Snapshot on clk
  // ---------------------------------------------------------------------------
  kz_status_t snapshot_q;
  kz_view_t   view_q;
  logic       request_q;
  logic       acknowledge_q;
  logic       acknowledge_sync;
  logic       load;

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

  assign load = acknowledge_sync == request_q;

  always_ff @(posedge clk_i or negedge clk_rst_ni) begin
    if (!clk_rst_ni) begin
      snapshot_q <= '0;
      view_q     <= '0;
      request_q  <= 1'b0;
    end else if (load) begin
      snapshot_q <= status_i;
      view_q     <= view_i;
      request_q  <= !request_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Holding register on WRCK
  // ---------------------------------------------------------------------------
  kz_status_t hold_q;
  kz_view_t   view_hold_q;
  logic       request_sync;
  logic       copy;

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

  assign copy = request_sync != acknowledge_q;

  // snapshot_q and view_q are read without a synchronizer. They hold still
  // from their request toggle until the acknowledge below has crossed back.
  always_ff @(posedge wrck_i or negedge wrck_rst_ni) begin
    if (!wrck_rst_ni) begin
      hold_q        <= '0;
      view_hold_q   <= '0;
      acknowledge_q <= 1'b0;
    end else if (copy) begin
      hold_q          <= snapshot_q;
      hold_q.snapshot <= hold_q.snapshot + 8'd1;
      view_hold_q     <= view_q;
      acknowledge_q   <= request_sync;
    end
  end

  assign status_o = hold_q;
  assign view_o   = view_hold_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // acknowledge_q is read across domains on purpose: a new snapshot must never
  // be loaded while the WRCK side has not copied the previous one
  `KZ_ASSERT_NEVER(wsp_status_overrun_a, load && (acknowledge_q != request_q), clk_i, clk_rst_ni)

endmodule
