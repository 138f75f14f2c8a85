// =============================================================================
// kz_fuse_props.sv : OTP programming properties of kz_fuse
// =============================================================================

`include "kz_assert.svh"

module kz_fuse_props
  import kz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // OTP port
    input logic                     otp_rd_o,
    input logic                     otp_pgm_o,
    input logic [KZ_OTP_ADDR_W-1:0] otp_addr_o,
    input logic [KZ_OTP_DATA_W-1:0] otp_wdata_o,
    input logic                     otp_busy_i,
    input logic                     ready_o,

    // Programming sequence
    input logic                      pgm_start,
    input logic [ KZ_SLOT_IDX_W-1:0] free_slot,
    input logic [  KZ_OTP_SLOTS-1:0] available,
    input logic                      verify_done,
    input logic                      mismatch,
    input logic [KZ_SLOT_WORD_W-1:0] rec_length,
    input logic                      programming,
    input logic                      loading,
    input logic                      preparing,
    input logic                      in_idle,
    input logic                      single_access,
    input logic                      rec_entries_ok,
    input logic                      in_pgm,
    input logic                      in_verify,
    input logic                      in_commit,
    input logic [   KZ_OTP_ADDR_W:0] count,
    input logic                      engine_busy,
    input logic                      engine_pgm,
    input logic                      engine_done,
    input logic [ KZ_SLOT_IDX_W-1:0] pgm_slot
);

  localparam logic [KZ_SLOT_WORD_W-1:0] COMMIT_WORD = KZ_SLOT_WORD_W'(KZ_OTP_SLOT_WORDS - 1);

  logic                      strobe_q;
  logic                      busy_q;
  logic [ KZ_SLOT_IDX_W-1:0] selected_q;
  logic [KZ_SLOT_WORD_W-1:0] programmed_q;
  logic [KZ_SLOT_WORD_W-1:0] verified_q;
  logic                      mismatch_q;
  logic                      commit;

  assign commit = otp_pgm_o && (otp_addr_o[KZ_SLOT_WORD_W-1:0] == COMMIT_WORD) &&
                  (otp_wdata_o == KZ_OTP_COMMIT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q     <= 1'b0;
      busy_q       <= 1'b1;
      selected_q   <= '0;
      programmed_q <= '0;
      verified_q   <= '0;
      mismatch_q   <= 1'b0;
    end else begin
      strobe_q <= otp_rd_o || otp_pgm_o;
      busy_q   <= otp_busy_i;
      if (pgm_start) begin
        selected_q   <= free_slot;
        programmed_q <= '0;
        verified_q   <= '0;
        mismatch_q   <= 1'b0;
      end else begin
        if (otp_pgm_o && !commit) begin
          programmed_q <= programmed_q + 1'b1;
        end
        if (verify_done && !mismatch) begin
          verified_q <= verified_q + 1'b1;
        end
        if (verify_done && mismatch) begin
          mismatch_q <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OTP array
  // ---------------------------------------------------------------------------
  `KZ_ASSUME(e_busy_after_strobe, !strobe_q || otp_busy_i, clk_i, rst_ni)
  `KZ_ASSUME(e_busy_rise, !otp_busy_i || busy_q || strobe_q, clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Programming
  // ---------------------------------------------------------------------------
  `KZ_ASSERT(a_pgm_ready, !otp_pgm_o || ready_o, clk_i, rst_ni)
  `KZ_ASSERT(a_pgm_otp_idle, !otp_pgm_o || (!otp_busy_i && !busy_q), clk_i, rst_ni)
  `KZ_ASSERT(a_pgm_blank_slot, !pgm_start || available[free_slot], clk_i, rst_ni)
  `KZ_ASSERT(a_ready_after_load, loading || ready_o, clk_i, rst_ni)
  `KZ_ASSERT(a_pgm_in_sequence, !otp_pgm_o || programming, clk_i, rst_ni)
  `KZ_ASSERT(
      a_pgm_count,
      !in_pgm || ((count <= (KZ_OTP_ADDR_W + 1)'(rec_length)) && ((KZ_OTP_ADDR_W + 1)'(programmed_q) + (KZ_OTP_ADDR_W + 1)'(engine_pgm) == count) && (verified_q == '0) && !mismatch_q),
      clk_i, rst_ni)
  `KZ_ASSERT(
      a_verify_count,
      !in_verify || ((count <= (KZ_OTP_ADDR_W + 1)'(rec_length)) && (programmed_q == rec_length) && ((KZ_OTP_ADDR_W + 1)'(verified_q) + (KZ_OTP_ADDR_W + 1)'(engine_busy || engine_done) == count) && !mismatch_q),
      clk_i, rst_ni)
  `KZ_ASSERT(
      a_commit_count,
      !in_commit || ((programmed_q == rec_length) && (verified_q == rec_length) && !mismatch_q),
      clk_i, rst_ni)
  `KZ_ASSERT(a_idle_clean, !in_idle || (!engine_busy && !engine_done), clk_i, rst_ni)
  `KZ_ASSERT(a_single_count, !single_access || (!engine_busy && !engine_done) || (count == 9'd1),
             clk_i, rst_ni)
  `KZ_ASSERT(
      a_prepare_clean,
      !preparing || ((count == '0) && (programmed_q == '0) && (verified_q == '0) && !mismatch_q && !engine_busy && !engine_done),
      clk_i, rst_ni)
  `KZ_ASSERT(a_record_length, !programming || preparing || rec_entries_ok, clk_i, rst_ni)
  `KZ_ASSERT(a_pgm_selected, !programming || (selected_q == pgm_slot), clk_i, rst_ni)
  `KZ_ASSERT(a_pgm_slot, !otp_pgm_o || (otp_addr_o[KZ_OTP_ADDR_W-1:KZ_SLOT_WORD_W] == selected_q),
             clk_i, rst_ni)
  `KZ_ASSERT(a_commit_verified,
             !commit || ((programmed_q == rec_length) && (verified_q == rec_length) && !mismatch_q),
             clk_i, rst_ni)

endmodule

// verilog_format: off  Verible does not align the ports of a bind statement
bind kz_fuse kz_fuse_props u_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .otp_rd_o      (otp_rd_o),
    .otp_pgm_o     (otp_pgm_o),
    .otp_addr_o    (otp_addr_o),
    .otp_wdata_o   (otp_wdata_o),
    .otp_busy_i    (otp_busy_i),
    .ready_o       (ready_o),
    .pgm_start     (pgm_start),
    .free_slot     (free_slot),
    .available     (available_q),
    .verify_done   (otp_done && (state_q == ST_VERIFY)),
    .mismatch      (mismatch),
    .rec_length    (rec_length),
    .programming   (state_q inside {ST_GATHER, ST_PREP, ST_PGM, ST_VERIFY, ST_COMMIT, ST_CHECK,
                                    ST_FINISH}),
    .loading       (loading),
    .preparing     (state_q inside {ST_GATHER, ST_PREP}),
    .in_idle       (state_q inside {ST_LOAD_SHIFT, ST_LOAD_END, ST_IDLE, ST_FINISH}),
    .single_access (state_q inside {ST_VIEW, ST_COMMIT, ST_CHECK}),
    .rec_entries_ok(u_rec.entries_q == u_rec.repaired_count),
    .in_pgm        (state_q == ST_PGM),
    .in_verify     (state_q == ST_VERIFY),
    .in_commit     (state_q == ST_COMMIT),
    .count         (count_q),
    .engine_busy   (u_otp.state_q != '0),
    .engine_pgm    (u_otp.pgm_q),
    .engine_done   (otp_done),
    .pgm_slot      (pgm_slot_q)
);
// verilog_format: on
