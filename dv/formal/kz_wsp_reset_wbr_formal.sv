// =============================================================================
// kz_wsp_reset_wbr_formal.sv : WIR mode crossing proof of kz_wsp_wbr
// =============================================================================

`include "kz_assert.svh"

module kz_wsp_reset_wbr_formal
  import kz_pkg::*;
(
    input logic       fast_clk_i,
    input logic       slow_clk_i,
    input logic       wrstn_i,
    input logic       wir_update_i,
    input logic [1:0] wir_mode_i,
    input logic       capture_i,
    input logic       shift_i,
    input logic       update_i,
    input logic       wbr_so_i,
    input logic       run_busy_i,
    input logic       wrck_stop_i
);

  // ---------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------
  logic clk_i;
  logic wrck_i;
  logic rst_n;
  logic both_rst_n;
  logic wrck_rst_n;
  logic wrck_crossing_rst_n;
  logic wrck_access_rst_n;
  logic clk_rst_n;
  logic clk_crossing_rst_n;

  kz_formal_clocks u_clocks (
      .fast_clk_i(fast_clk_i),
      .slow_clk_i(slow_clk_i),
      .rst_no    (rst_n)
  );

  // The tester may stop WRCK at any time, high or low
  kz_formal_clock_stop u_wrck_stop (
      .clk_i    (slow_clk_i),
      .stop_i   (wrck_stop_i),
      .clk_o    (wrck_i),
      .stopped_o()
  );

  assign clk_i      = fast_clk_i;
  assign both_rst_n = rst_n && wrstn_i;

  kz_rst_sync u_wrck_rst_sync (
      .clk_i (wrck_i),
      .rst_ni(wrstn_i),
      .rst_no(wrck_rst_n)
  );

  kz_rst_sync u_wrck_crossing_rst_sync (
      .clk_i (wrck_i),
      .rst_ni(both_rst_n),
      .rst_no(wrck_crossing_rst_n)
  );

  kz_rst_sync u_wrck_access_rst_sync (
      .clk_i (wrck_i),
      .rst_ni(rst_n),
      .rst_no(wrck_access_rst_n)
  );

  kz_rst_sync u_clk_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .rst_no(clk_rst_n)
  );

  kz_crossing_rst_sync u_clk_crossing_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .late_rst_ni(wrstn_i),
      .rst_no     (clk_crossing_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Instruction levels on WRCK
  // ---------------------------------------------------------------------------
  // Modes as {ring, serial}: WS_BYPASS and every other instruction 00,
  // WS_EXTEST 01, WS_INTEST_RING 11. wrstn_i makes WS_BYPASS current.
  localparam logic [1:0] MODE_BYPASS = 2'b00;
  localparam logic [1:0] MODE_EXTEST = 2'b01;
  localparam logic [1:0] MODE_RING = 2'b11;

  logic [1:0] mode_q;
  logic [2:0] update_since_q = '1;

  always_ff @(posedge wrck_i or negedge wrck_rst_n) begin
    if (!wrck_rst_n) begin
      mode_q <= MODE_BYPASS;
    end else if (wir_update_i) begin
      mode_q <= wir_mode_i;
    end
  end

  always_ff @(posedge wrck_i) begin
    if (wir_update_i || update_i) begin
      update_since_q <= '0;
    end else if (update_since_q != '1) begin
      update_since_q <= update_since_q + 1'b1;
    end
  end

  // The WIR holds one of the three codes from the start
  `KZ_ASSUME(m_mode_code, wir_mode_i != 2'b10, wrck_i, 1'b1)
  `KZ_ASSUME(m_mode_held, mode_q != 2'b10, clk_i, 1'b1)

  // UpdateWR edges are at least 4 WRCK cycles apart, and the tester waits as
  // long after one before a CaptureWR or a ShiftWR
  `KZ_ASSUME(m_update_one, !(wir_update_i && update_i), wrck_i, 1'b1)
  `KZ_ASSUME(m_update_spacing, !(wir_update_i || update_i) || update_since_q >= 3'd3, wrck_i, 1'b1)
  `KZ_ASSUME(m_update_wait, !(capture_i || shift_i) || update_since_q >= 3'd3, wrck_i, 1'b1)
  `KZ_ASSUME(m_capture_shift, !(capture_i && (shift_i || update_i)) && !(shift_i && update_i),
             wrck_i, 1'b1)

  // ---------------------------------------------------------------------------
  // Boundary register control
  // ---------------------------------------------------------------------------
  logic wir_extest;
  logic wir_intest_ring;
  logic wbr_clk;
  logic wbr_on_clk;
  logic wbr_serial;
  logic wbr_ring;
  logic wbr_access;

  kz_wsp_wbr u_wbr (
      .wrck_i             (wrck_i),
      .wrck_rst_ni        (wrck_crossing_rst_n),
      .wrck_access_rst_ni (wrck_access_rst_n),
      .wir_serial_i       (mode_q[0]),
      .wir_extest_i       (mode_q == MODE_EXTEST),
      .wir_ring_i         (mode_q[1]),
      .capture_i          (capture_i),
      .shift_i            (shift_i),
      .update_i           (update_i),
      .so_o               (),
      .wbr_shift_o        (),
      .wbr_capture_in_o   (),
      .wbr_capture_out_o  (),
      .wbr_so_i           (wbr_so_i),
      .clk_i              (clk_i),
      .clk_rst_ni         (clk_rst_n),
      .clk_crossing_rst_ni(clk_crossing_rst_n),
      .run_busy_i         (run_busy_i),
      .wir_extest_o       (wir_extest),
      .wir_intest_ring_o  (wir_intest_ring),
      .wbr_clk_o          (wbr_clk),
      .wbr_on_clk_o       (wbr_on_clk),
      .wbr_serial_o       (wbr_serial),
      .wbr_ring_o         (wbr_ring),
      .wbr_access_o       (wbr_access)
  );

  // The switch state of the clock mux is cleared only while its WRCK side is
  // held in reset (rule of kz_clk_mux)
  logic switch_rst_n_q;

  always_ff @(posedge clk_i) begin
    switch_rst_n_q <= clk_crossing_rst_n;
  end

  `KZ_ASSERT(a_switch_rst_in_wrck_rst,
             clk_crossing_rst_n || !switch_rst_n_q || !wrck_crossing_rst_n, clk_i, 1'b1)

  // Each WRCK-side reset also holds until the switch reset has begun, and
  // the clk_i reset holds both. The kz_clk_mux proof assumes these rules.
  logic wrck_rst_before;
  logic joining;
  logic joining_next;

  kz_formal_past u_wrck_rst_before (
      .d_i(wrck_crossing_rst_n),
      .q_o(wrck_rst_before)
  );

  assign joining_next = clk_crossing_rst_n && (joining || (!wrck_crossing_rst_n && wrck_rst_before));

  kz_formal_past u_joining (
      .d_i(joining_next),
      .q_o(joining)
  );

  always_comb begin
    if (joining) begin
      a_wrck_rst_held : assert (!wrck_crossing_rst_n);
    end
    if (!clk_rst_n) begin
      a_clk_rst_holds : assert (!clk_crossing_rst_n && !wrck_crossing_rst_n);
    end
  end

  // No run starts while the cells are on WRCK
  `KZ_ASSUME(m_run_refused, !(wbr_serial && run_busy_i), clk_i, 1'b1)

  // ---------------------------------------------------------------------------
  // Modes recently held by the WIR
  // ---------------------------------------------------------------------------
  // A mode counts as current for WINDOW clk_i edges after the last edge that
  // saw it in the WIR, which covers the crossing and a late bit. Updates are
  // further apart, so only the old and the new instruction are ever allowed.
  // The clk_i side restarts in WS_BYPASS after its reset.
  localparam int unsigned WINDOW = 8;

  logic [3:0] bypass_age_q;
  logic [3:0] extest_age_q;
  logic [3:0] ring_age_q;
  logic [5:0] busy_seen_q;
  logic       bypass_ok;
  logic       extest_ok;
  logic       ring_ok;
  logic       busy_recent;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      bypass_age_q <= 4'(WINDOW);
      extest_age_q <= '0;
      ring_age_q   <= '0;
      busy_seen_q  <= '0;
    end else begin
      bypass_age_q <= (mode_q == MODE_BYPASS || !clk_crossing_rst_n) ? 4'(WINDOW) :
          bypass_age_q - (bypass_age_q != '0);
      extest_age_q <= (mode_q == MODE_EXTEST) ? 4'(WINDOW) : extest_age_q - (extest_age_q != '0);
      ring_age_q   <= (mode_q == MODE_RING) ? 4'(WINDOW) : ring_age_q - (ring_age_q != '0);
      busy_seen_q  <= {busy_seen_q[4:0], run_busy_i};
    end
  end

  assign bypass_ok   = bypass_age_q != '0 || mode_q == MODE_BYPASS;
  assign extest_ok   = extest_age_q != '0 || mode_q == MODE_EXTEST;
  assign ring_ok     = ring_age_q != '0 || mode_q == MODE_RING;
  assign busy_recent = busy_seen_q != '0 || run_busy_i;

  // ---------------------------------------------------------------------------
  // Only modes of the old or the new instruction
  // ---------------------------------------------------------------------------
  // A busy run holds the select on clk_i in either serial mode, and the ring
  // mode is shown only with the select
  `KZ_ASSERT(a_mode_decode, wir_extest ? extest_ok : (wir_intest_ring ? ring_ok : bypass_ok),
             clk_i, rst_n)
  `KZ_ASSERT(a_mode_serial, !wbr_serial || (wbr_ring ? ring_ok : extest_ok), clk_i, rst_n)
  `KZ_ASSERT(a_mode_ring, wbr_serial || !wbr_ring, clk_i, rst_n)
  `KZ_ASSERT(a_mode_clk, wbr_serial || bypass_ok || ((extest_ok || ring_ok) && busy_recent), clk_i,
             rst_n)

  // ---------------------------------------------------------------------------
  // Changes at clk_i edges only
  // ---------------------------------------------------------------------------
  logic [4:0] watch;
  logic [4:0] watch_after_q;

  assign watch = {wir_extest, wir_intest_ring, wbr_serial, wbr_ring, wbr_access};

  always_ff @(negedge clk_i) begin
    watch_after_q <= watch;
  end

  `KZ_ASSERT(a_edge_modes, watch == watch_after_q, clk_i, clk_rst_n)

  // ---------------------------------------------------------------------------
  // WBR clock times
  // ---------------------------------------------------------------------------
  localparam int unsigned SWITCH_EDGES = 8;

  // Rising WRCK edges after the last UpdateWR edge of the WIR out of rst_n.
  // An update made while the WIR is held in reset does not count, as mode_q
  // ignores it.
  logic       update_rst_n;
  logic       update_seen_q;
  logic [1:0] update_mode_q;
  logic [3:0] update_edges_q;
  logic       update_toggle_q;

  assign update_rst_n = rst_n && wrck_rst_n;

  always_ff @(posedge wrck_i or negedge update_rst_n) begin
    if (!update_rst_n) begin
      update_seen_q   <= 1'b0;
      update_mode_q   <= MODE_BYPASS;
      update_edges_q  <= '0;
      update_toggle_q <= 1'b0;
    end else if (wir_update_i) begin
      update_seen_q   <= 1'b1;
      update_mode_q   <= wir_mode_i;
      update_edges_q  <= '0;
      update_toggle_q <= !update_toggle_q;
    end else if (update_edges_q != 4'(SWITCH_EDGES)) begin
      update_edges_q <= update_edges_q + 1'b1;
    end
  end

  // A run at a clk_i edge after the update
  logic toggle_seen_q;
  logic busy_after_q;

  always_ff @(posedge clk_i) begin
    toggle_seen_q <= update_toggle_q;
    busy_after_q  <= run_busy_i || (busy_after_q && toggle_seen_q == update_toggle_q);
  end

  // clk_i edges after the last assertion of wrstn_i out of rst_n, watched
  // while the WIR holds a non-serial instruction
  logic       wrstn_before;
  logic       wrstn_fell;
  logic       wrstn_watch;
  logic       wrstn_watch_next;
  logic [3:0] wrstn_edges_q;

  kz_formal_past u_wrstn_before (
      .d_i(wrstn_i),
      .q_o(wrstn_before)
  );

  assign wrstn_fell       = wrstn_before && !wrstn_i && rst_n;
  assign wrstn_watch_next = wrstn_fell || (wrstn_watch && !mode_q[0]);

  kz_formal_past u_wrstn_watch (
      .d_i(wrstn_watch_next),
      .q_o(wrstn_watch)
  );

  always_ff @(posedge clk_i or posedge wrstn_fell) begin
    if (wrstn_fell) begin
      wrstn_edges_q <= '0;
    end else if (wrstn_edges_q != 4'(SWITCH_EDGES)) begin
      wrstn_edges_q <= wrstn_edges_q + 1'b1;
    end
  end

  // Each time holds in every step from the given edge on, until the next
  // event of its kind
  always_comb begin
    if (update_seen_q && !update_mode_q[0] && update_edges_q == 4'(SWITCH_EDGES)) begin
      a_time_leave : assert (wbr_on_clk);
    end
    if (update_seen_q && update_mode_q[0] && !busy_after_q &&
        update_edges_q == 4'(SWITCH_EDGES)) begin
      a_time_enter : assert (wbr_clk == wrck_i);
    end
    if (wrstn_watch && !mode_q[0] && wrstn_edges_q == 4'(SWITCH_EDGES)) begin
      a_time_wrstn : assert (wbr_on_clk);
    end
  end

endmodule
