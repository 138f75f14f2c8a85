// =============================================================================
// kz_fuse_load.sv : power-up slot scan and record decoder
// =============================================================================

`include "kz_assert.svh"

module kz_fuse_load
  import kz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Words read during the scan
    input logic                     word_valid_i,
    input logic [KZ_OTP_ADDR_W-1:0] addr_i,
    input logic [KZ_OTP_DATA_W-1:0] word_i,

    // Staging writes
    output logic                          stage_clear_o,
    output logic                          stage_write_o,
    output logic       [KZ_MEM_IDX_W-1:0] stage_mem_o,
    output kz_repair_t                    stage_repair_o,

    // Result
    output logic                     found_o,
    output logic [KZ_SLOT_IDX_W-1:0] found_slot_o,
    output logic                     committed_o,
    output logic [ KZ_OTP_SLOTS-1:0] blank_o,
    output logic                     crc_error_o
);

  // ---------------------------------------------------------------------------
  // Word position
  // ---------------------------------------------------------------------------
  logic [KZ_SLOT_WORD_W-1:0] word_index;
  logic [ KZ_SLOT_IDX_W-1:0] slot;
  logic                      first_word;
  logic                      commit_word;

  assign word_index  = addr_i[KZ_SLOT_WORD_W-1:0];
  assign slot        = addr_i[KZ_OTP_ADDR_W-1:KZ_SLOT_WORD_W];
  assign first_word  = word_valid_i && (word_index == '0);
  assign commit_word = word_valid_i && (word_index == KZ_SLOT_WORD_W'(KZ_OTP_SLOT_WORDS - 1));

  // ---------------------------------------------------------------------------
  // Header check
  // ---------------------------------------------------------------------------
  kz_otp_header_t       header_q;
  logic                 header_ok;
  logic           [7:0] crc_index;
  logic                 body_word;
  logic                 crc_word;

  assign header_ok = (header_q.format == KZ_REC_FORMAT) && (header_q.reserved == '0)
                  && (header_q.entries <= 5'(KZ_NUM_MEMS))
                  && (header_q.length == {2'b00, header_q.entries, 1'b0} + {3'b000, header_q.entries}
                      + 8'd2);
  assign crc_index = header_q.length - 8'd1;
  assign body_word = word_valid_i && (word_index != '0) && (8'(word_index) < crc_index);
  assign crc_word = word_valid_i && (word_index != '0) && (8'(word_index) == crc_index);

  // ---------------------------------------------------------------------------
  // Slot scan
  // ---------------------------------------------------------------------------
  logic          [             15:0] crc_q;
  logic                              crc_ok_q;
  logic                              blank_q;
  logic          [              1:0] part_q;
  logic          [KZ_OTP_DATA_W-1:0] part0_q;
  logic          [KZ_OTP_DATA_W-1:0] part1_q;
  kz_otp_entry_t                     entry;
  logic                              committed;
  logic                              slot_good;

  assign entry     = {word_i, part1_q, part0_q};
  assign committed = commit_word && (word_i == KZ_OTP_COMMIT);
  assign slot_good = header_ok && crc_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_q <= '0;
      crc_q    <= KZ_CRC_INIT;
      crc_ok_q <= 1'b0;
      blank_q  <= 1'b0;
      part_q   <= '0;
      part0_q  <= '0;
      part1_q  <= '0;
    end else if (first_word) begin
      header_q <= word_i;
      crc_q    <= kz_crc16_word(KZ_CRC_INIT, word_i);
      crc_ok_q <= 1'b0;
      blank_q  <= (word_i == '0);
      part_q   <= '0;
    end else if (word_valid_i) begin
      blank_q <= blank_q && (word_i == '0);

      // Entry words
      if (body_word) begin
        crc_q <= kz_crc16_word(crc_q, word_i);
        unique case (part_q)
          2'd0:    part0_q <= word_i;
          2'd1:    part1_q <= word_i;
          default: ;
        endcase
        part_q <= (part_q == 2'(KZ_ENTRY_WORDS - 1)) ? 2'd0 : part_q + 2'd1;
      end

      // CRC word
      if (crc_word) crc_ok_q <= (word_i == {16'h0000, crc_q});
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_o      <= 1'b0;
      found_slot_o <= '0;
      committed_o  <= 1'b0;
      blank_o      <= '0;
      crc_error_o  <= 1'b0;
    end else begin
      crc_error_o <= committed && !found_o && !slot_good;
      if (commit_word) blank_o[slot] <= blank_q && (word_i == '0);
      if (committed) committed_o <= 1'b1;
      if (committed && !found_o && slot_good) begin
        found_o      <= 1'b1;
        found_slot_o <= slot;
      end
    end
  end

  // Only the slot being decoded touches the staging registers, and only
  // until a good slot has been found.
  assign stage_clear_o = first_word && !found_o;
  assign stage_write_o = body_word && header_ok && !found_o && (part_q == 2'(KZ_ENTRY_WORDS - 1));
  assign stage_mem_o   = entry.mem;

  always_comb begin
    stage_repair_o          = '0;
    stage_repair_o.row_en   = entry.row_en;
    stage_repair_o.row_addr = entry.row_addr;
    stage_repair_o.col_en   = entry.col_en;
    stage_repair_o.col_bit  = entry.col_bit;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_INIT(a_slot_map, KZ_OTP_SLOTS * KZ_OTP_SLOT_WORDS == 2 ** KZ_OTP_ADDR_W)
  `KZ_ASSERT_INIT(a_slot_word_w, 2 ** KZ_SLOT_WORD_W == KZ_OTP_SLOT_WORDS)
  `KZ_ASSERT_NEVER(a_write_and_clear, stage_write_o && stage_clear_o, clk_i, rst_ni)
  `KZ_ASSERT(a_found_stays, found_o |=> found_o, clk_i, rst_ni)

endmodule
