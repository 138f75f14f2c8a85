// =============================================================================
// kz_fuse_otp.sv : one-word OTP access engine
// =============================================================================

`include "kz_assert.svh"

module kz_fuse_otp
  import kz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Requests from the sequencer
    input  logic                     req_i,
    input  logic                     pgm_i,
    input  logic [KZ_OTP_ADDR_W-1:0] addr_i,
    input  logic [KZ_OTP_DATA_W-1:0] wdata_i,
    output logic                     accept_o,
    output logic                     done_o,
    output logic [KZ_OTP_DATA_W-1:0] rdata_o,

    // OTP array
    output logic                     otp_rd_o,
    output logic                     otp_pgm_o,
    output logic [KZ_OTP_ADDR_W-1:0] otp_addr_o,
    output logic [KZ_OTP_DATA_W-1:0] otp_wdata_o,
    input  logic [KZ_OTP_DATA_W-1:0] otp_rdata_i,
    input  logic                     otp_busy_i
);

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_ISSUE = 2'd1,
    ST_WAIT  = 2'd2
  } state_e;

  // ---------------------------------------------------------------------------
  // Access state
  // ---------------------------------------------------------------------------
  state_e state_q;
  logic   finish;

  assign accept_o = (state_q == ST_IDLE) && req_i && !otp_busy_i;
  assign finish   = (state_q == ST_WAIT) && !otp_busy_i;

  // The OTP raises busy at the edge that samples the request, so the first
  // wait cycle always sees it high and the response is taken when it falls.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
    end else begin
      unique case (state_q)
        ST_IDLE:  if (accept_o) state_q <= ST_ISSUE;
        ST_ISSUE: state_q <= ST_WAIT;
        ST_WAIT:  if (finish) state_q <= ST_IDLE;
        default:  state_q <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Port registers
  // ---------------------------------------------------------------------------
  logic rd_q;
  logic pgm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q        <= 1'b0;
      pgm_q       <= 1'b0;
      otp_addr_o  <= '0;
      otp_wdata_o <= '0;
    end else begin
      rd_q  <= accept_o && !pgm_i;
      pgm_q <= accept_o && pgm_i;
      if (accept_o) begin
        otp_addr_o  <= addr_i;
        otp_wdata_o <= pgm_i ? wdata_i : '0;
      end
    end
  end

  // The strobes are also gated with the reset level, so that no request
  // leaves the block while the reset is low, even in a simulation that starts
  // with the reset already low and so sees no reset edge.
  assign otp_rd_o  = rd_q && rst_ni;
  assign otp_pgm_o = pgm_q && rst_ni;

  // Read data is registered once before the sequencer sees it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o  <= 1'b0;
      rdata_o <= '0;
    end else begin
      done_o <= finish;
      if (finish) rdata_o <= otp_rdata_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_NEVER(a_rd_and_pgm, otp_rd_o && otp_pgm_o, clk_i, rst_ni)
  `KZ_ASSERT(a_req_after_idle, (otp_rd_o || otp_pgm_o) |-> $past(!otp_busy_i), clk_i, rst_ni)
  `KZ_ASSERT(a_req_one_cycle, (otp_rd_o || otp_pgm_o) |=> !(otp_rd_o || otp_pgm_o), clk_i, rst_ni)
  `KZ_ASSERT(a_busy_after_req, (state_q == ST_ISSUE) |=> otp_busy_i, clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(a_req_known, {otp_rd_o, otp_pgm_o}, clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(a_busy_known, otp_busy_i, clk_i, rst_ni)

endmodule
