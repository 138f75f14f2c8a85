// =============================================================================
// kz_wsp_wbr.sv : boundary register clock, modes and ring access
// =============================================================================

module kz_wsp_wbr
  import kz_pkg::*;
(
    // WRCK side
    input  logic wrck_i,
    input  logic wrck_rst_ni,
    input  logic wrck_access_rst_ni,
    input  logic wir_serial_i,
    input  logic wir_extest_i,
    input  logic wir_ring_i,
    input  logic capture_i,
    input  logic shift_i,
    input  logic update_i,
    output logic so_o,
    output logic wbr_shift_o,
    output logic wbr_capture_in_o,
    output logic wbr_capture_out_o,
    input  logic wbr_so_i,

    // clk side
    input  logic clk_i,
    input  logic clk_rst_ni,
    input  logic clk_crossing_rst_ni,
    input  logic run_busy_i,
    output logic wir_extest_o,
    output logic wir_intest_ring_o,
    output logic wbr_clk_o,
    output logic wbr_on_clk_o,
    output logic wbr_serial_o,
    output logic wbr_ring_o,
    output logic wbr_access_o
);

  `include "kz_assert.svh"

  // The select waits this many idle cycles after a run, so the slots have
  // applied their last test word before the cells stop loading.
  localparam int unsigned RUN_TAIL = KZ_MEM_CYCLE;

  // ---------------------------------------------------------------------------
  // Instruction levels on clk
  // ---------------------------------------------------------------------------
  // A WIR update can change both bits at once, and each synchronizer bit may
  // resolve a cycle apart. A pair is taken only after two equal samples, so
  // no mode of neither instruction is ever acted on.
  logic [1:0] mode_sync;
  logic [1:0] mode_last_q;
  logic [1:0] mode_q;
  logic       serial;
  logic       ring;

  kz_sync #(
      .WIDTH      (2),
      .STAGES     (2),
      .RESET_VALUE(2'b00)
  ) u_wir_sync (
      .clk_i (clk_i),
      .rst_ni(clk_crossing_rst_ni),
      .d_i   ({wir_ring_i, wir_serial_i}),
      .q_o   (mode_sync)
  );

  always_ff @(posedge clk_i or negedge clk_crossing_rst_ni) begin
    if (!clk_crossing_rst_ni) begin
      mode_last_q <= 2'b00;
      mode_q      <= 2'b00;
    end else begin
      mode_last_q <= mode_sync;
      if (mode_sync == mode_last_q) begin
        mode_q <= mode_sync;
      end
    end
  end

  assign {ring, serial} = mode_q;

  assign wir_extest_o      = serial && !ring;
  assign wir_intest_ring_o = serial && ring;

  // ---------------------------------------------------------------------------
  // Mux select
  // ---------------------------------------------------------------------------
  logic [RUN_TAIL-1:0] busy_tail_q;
  logic                select;
  logic                select_q;
  logic                ring_q;

  always_ff @(posedge clk_i or negedge clk_rst_ni) begin
    if (!clk_rst_ni) begin
      busy_tail_q <= '0;
    end else begin
      busy_tail_q <= {busy_tail_q[RUN_TAIL-2:0], run_busy_i};
    end
  end

  // The select falls with the synchronized serial bit, two cycles ahead of
  // the mode pair, so that a return to clk_i that must first finish a switch
  // to WRCK still ends within 8 WRCK cycles at a clock ratio of 2. A single
  // falling bit needs no pair check. The ring mode is shown only with the
  // select, so the pair never reads as neither instruction.
  assign select = serial && mode_sync[0] && !run_busy_i && busy_tail_q == '0;

  // The modes follow the WIR reset through the crossing reset, which is
  // asserted at a clk_i edge
  always_ff @(posedge clk_i or negedge clk_crossing_rst_ni) begin
    if (!clk_crossing_rst_ni) begin
      select_q <= 1'b0;
      ring_q   <= 1'b0;
    end else begin
      select_q <= select;
      ring_q   <= ring && select;
    end
  end

  assign wbr_serial_o = select_q;
  assign wbr_ring_o   = ring_q;

  // ---------------------------------------------------------------------------
  // Clock mux
  // ---------------------------------------------------------------------------
  // The WRCK side is cleared by either reset without a WRCK edge, and the
  // switch state by the crossing reset, which either reset asserts a few
  // clk_i edges later, while the WRCK side is still held. So the cells fall
  // back to clk_i even when WRCK has stopped.
  logic on_clk;
  logic on_wrck;

  kz_clk_mux u_clk_mux (
      .clk0_i       (clk_i),
      .rst0_ni      (clk_rst_ni),
      .switch_rst_ni(clk_crossing_rst_ni),
      .clk1_i       (wrck_i),
      .rst1_ni      (wrck_rst_ni),
      .sel_i        (select_q),
      .clk_o        (wbr_clk_o),
      .on_clk0_o    (on_clk),
      .on_clk1_o    (on_wrck)
  );

  assign wbr_on_clk_o      = on_clk && !select_q;

  // ---------------------------------------------------------------------------
  // Cell controls on WRCK
  // ---------------------------------------------------------------------------
  assign wbr_shift_o       = shift_i && on_wrck;
  assign wbr_capture_in_o  = capture_i && on_wrck && wir_extest_i;
  assign wbr_capture_out_o = capture_i && on_wrck && wir_ring_i;
  assign so_o              = wbr_so_i && on_wrck;

  // ---------------------------------------------------------------------------
  // Ring access
  // ---------------------------------------------------------------------------
  // Both halves are reset by rst_ni alone. A toggle made by wrstn_i would
  // reach the slots' CE and WE pins as an access, and the access carries no
  // word that a wrapper reset could cut, so an update made before the reset
  // is still performed.
  logic access_toggle_q;

  always_ff @(posedge wrck_i or negedge wrck_access_rst_ni) begin
    if (!wrck_access_rst_ni) begin
      access_toggle_q <= 1'b0;
    end else if (update_i && on_wrck && wir_ring_i) begin
      access_toggle_q <= !access_toggle_q;
    end
  end

  logic access_sync;
  logic access_seen_q;
  logic access_q;

  kz_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_access_sync (
      .clk_i (clk_i),
      .rst_ni(clk_rst_ni),
      .d_i   (access_toggle_q),
      .q_o   (access_sync)
  );

  always_ff @(posedge clk_i or negedge clk_rst_ni) begin
    if (!clk_rst_ni) begin
      access_seen_q <= 1'b0;
      access_q      <= 1'b0;
    end else begin
      access_seen_q <= access_sync;
      access_q      <= access_sync != access_seen_q && select_q && ring_q;
    end
  end

  assign wbr_access_o = access_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // access_seen_q is read across domains on purpose. An update, capture or
  // shift while an access is still on its way breaks the ring test wait.
  logic access_pending;

  assign access_pending = access_toggle_q != access_seen_q;

  `KZ_ASSERT_NEVER(wsp_ring_update_a, update_i && wir_ring_i && access_pending, wrck_i,
                   wrck_access_rst_ni)
  `KZ_ASSERT_NEVER(wsp_ring_shift_a, shift_i && wir_ring_i && access_pending, wrck_i,
                   wrck_access_rst_ni)
  `KZ_ASSERT_NEVER(wsp_wbr_select_busy_a, select_q && run_busy_i, clk_i, clk_rst_ni)
  `KZ_ASSERT_KNOWN(wsp_wbr_on_clk_known_a, wbr_on_clk_o, clk_i, clk_rst_ni)

endmodule
