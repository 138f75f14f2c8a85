// =============================================================================
// kz_fuse_rec.sv : repair record word source with CRC
// =============================================================================

`include "kz_assert.svh"

module kz_fuse_rec
  import kz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input kz_repair_t [KZ_NUM_MEMS-1:0] staging_i,

    // Word stream
    input  logic                      start_i,
    input  logic                      next_i,
    output logic [ KZ_OTP_DATA_W-1:0] word_o,
    output logic [KZ_SLOT_WORD_W-1:0] length_o
);

  typedef enum logic [1:0] {
    PH_HEADER = 2'd0,
    PH_ENTRY  = 2'd1,
    PH_CRC    = 2'd2,
    PH_END    = 2'd3
  } phase_e;

  // ---------------------------------------------------------------------------
  // Repaired memories
  // ---------------------------------------------------------------------------
  logic [KZ_NUM_MEMS-1:0] repaired;
  logic [            4:0] repaired_count;

  always_comb begin
    repaired_count = '0;
    for (int m = 0; m < KZ_NUM_MEMS; m++) begin
      repaired[m]    = |{staging_i[m].row_en, staging_i[m].col_en};
      repaired_count = repaired_count + 5'(repaired[m]);
    end
  end

  // ---------------------------------------------------------------------------
  // Next entry
  // ---------------------------------------------------------------------------
  logic          [KZ_NUM_MEMS-1:0] remaining_q;
  logic          [KZ_NUM_MEMS-1:0] first;
  kz_otp_entry_t                   first_entry;

  assign first = remaining_q & (~remaining_q + 1'b1);

  always_comb begin
    first_entry = '0;
    for (int m = 0; m < KZ_NUM_MEMS; m++) begin
      if (first[m]) begin
        first_entry.mem      = KZ_MEM_IDX_W'(m);
        first_entry.row_en   = staging_i[m].row_en;
        first_entry.row_addr = staging_i[m].row_addr;
        first_entry.col_en   = staging_i[m].col_en;
        first_entry.col_bit  = staging_i[m].col_bit;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Word sequence
  // ---------------------------------------------------------------------------
  phase_e                phase_q;
  logic           [ 1:0] part_q;
  logic           [ 4:0] entries_q;
  logic           [15:0] crc_q;
  kz_otp_entry_t         entry_q;
  kz_otp_header_t        header;
  logic                  last_part;

  assign length_o  = {entries_q, 1'b0} + {1'b0, entries_q} + 6'd2;
  assign last_part = (part_q == 2'(KZ_ENTRY_WORDS - 1));

  always_comb begin
    header         = '0;
    header.format  = KZ_REC_FORMAT;
    header.length  = 8'(length_o);
    header.entries = entries_q;
  end

  always_comb begin
    unique case (phase_q)
      PH_HEADER: word_o = header;
      PH_ENTRY:  word_o = entry_q[KZ_OTP_DATA_W*part_q+:KZ_OTP_DATA_W];
      PH_CRC:    word_o = {16'h0000, crc_q};
      default:   word_o = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= PH_END;
      part_q      <= '0;
      entries_q   <= '0;
      crc_q       <= KZ_CRC_INIT;
      entry_q     <= '0;
      remaining_q <= '0;
    end else if (start_i) begin
      phase_q     <= PH_HEADER;
      part_q      <= '0;
      entries_q   <= repaired_count;
      crc_q       <= KZ_CRC_INIT;
      remaining_q <= repaired;
    end else if (next_i) begin
      if (phase_q != PH_CRC && phase_q != PH_END) crc_q <= kz_crc16_word(crc_q, word_o);

      // Advance
      unique case (phase_q)
        PH_HEADER, PH_ENTRY: begin
          if (phase_q == PH_ENTRY && !last_part) begin
            part_q <= part_q + 2'd1;
          end else if (remaining_q != '0) begin
            phase_q     <= PH_ENTRY;
            part_q      <= '0;
            entry_q     <= first_entry;
            remaining_q <= remaining_q & ~first;
          end else begin
            phase_q <= PH_CRC;
          end
        end
        PH_CRC:  phase_q <= PH_END;
        default: phase_q <= PH_END;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_INIT(a_record_fits, KZ_REC_MAX_WORDS < KZ_OTP_SLOT_WORDS)
  `KZ_ASSERT_INIT(a_entry_width, $bits(kz_otp_entry_t) == KZ_ENTRY_WORDS * KZ_OTP_DATA_W)
  `KZ_ASSERT_NEVER(a_next_past_end, next_i && !start_i && phase_q == PH_END, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_part_range, phase_q == PH_ENTRY && part_q > 2'(KZ_ENTRY_WORDS - 1), clk_i,
                   rst_ni)

endmodule
