// =============================================================================
// kz_ref_fuse_pkg.sv : reference model of repair segments and OTP records
// =============================================================================

package kz_ref_fuse_pkg;

  import kz_pkg::*;

  // ---------------------------------------------------------------------------
  // OTP layout
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned KZ_REF_FUSE_WORDS       = KZ_OTP_SLOTS * KZ_OTP_SLOT_WORDS;
  localparam int unsigned KZ_REF_FUSE_COMMIT_AT   = KZ_OTP_SLOT_WORDS - 1;
  localparam logic [31:0] KZ_REF_FUSE_COMMIT      = 32'hA55A_C33C;
  localparam logic [7:0]  KZ_REF_FUSE_FORMAT      = 8'h01;
  localparam int unsigned KZ_REF_FUSE_ENTRY_WORDS = 3;
  localparam int unsigned KZ_REF_FUSE_ROW_LSB     = 12;
  localparam int unsigned KZ_REF_FUSE_COL_LSB     = 68;
  localparam int unsigned KZ_REF_FUSE_COL_W       = 7;
  localparam int unsigned KZ_REF_FUSE_IDLE_GAP    = 3;    // cycles per word beyond busy
  // verilog_format: on

  typedef logic [KZ_OTP_DATA_W-1:0] kz_ref_otp_word_t;

  // One OTP request as the array sees it
  typedef struct {
    bit               burn;
    int unsigned      addr;
    kz_ref_otp_word_t data;
  } kz_ref_otp_op_t;

  // What a power-up load finds in one slot
  typedef enum int unsigned {
    KZ_REF_SLOT_BLANK,
    KZ_REF_SLOT_OPEN,
    KZ_REF_SLOT_BAD,
    KZ_REF_SLOT_GOOD
  } kz_ref_slot_e;

  // ---------------------------------------------------------------------------
  // CRC-16/CCITT-FALSE
  // ---------------------------------------------------------------------------
  function automatic logic [15:0] kz_ref_fuse_crc_step(input logic [15:0] crc,
                                                       input logic data_bit);
    logic feedback;
    feedback = crc[15] ^ data_bit;
    crc      = {crc[14:0], 1'b0};
    if (feedback) crc ^= 16'h1021;
    return crc;
  endfunction

  // Over whole words, bit 31 first
  function automatic logic [15:0] kz_ref_fuse_crc(input kz_ref_otp_word_t words[$]);
    logic [15:0] crc;
    crc = 16'hFFFF;
    foreach (words[i]) begin
      for (int b = KZ_OTP_DATA_W - 1; b >= 0; b--) crc = kz_ref_fuse_crc_step(crc, words[i][b]);
    end
    return crc;
  endfunction

  // Over bytes, for the published check value
  function automatic logic [15:0] kz_ref_fuse_crc_bytes(input byte unsigned data[$]);
    logic [15:0] crc;
    crc = 16'hFFFF;
    foreach (data[i]) begin
      for (int b = 7; b >= 0; b--) crc = kz_ref_fuse_crc_step(crc, data[i][b]);
    end
    return crc;
  endfunction

  // ---------------------------------------------------------------------------
  // Printing
  // ---------------------------------------------------------------------------
  function automatic string kz_ref_fuse_repair_str(input kz_repair_t repair);
    string text;
    text = $sformatf("rows %04b cols %04b", repair.row_en, repair.col_en);
    for (int i = 0; i < KZ_SPARE_MAX; i++) begin
      if (repair.row_en[i] || repair.row_addr[i] != '0) begin
        text = {text, $sformatf(" r%0d=0x%0h", i, repair.row_addr[i])};
      end
    end
    for (int j = 0; j < KZ_SPARE_MAX; j++) begin
      if (repair.col_en[j] || repair.col_bit[j] != '0) begin
        text = {text, $sformatf(" c%0d=%0d", j, repair.col_bit[j])};
      end
    end
    return text;
  endfunction

  function automatic string kz_ref_fuse_solution_str(input kz_bira_sol_t solution);
    return $sformatf(
        "valid=%b repairable=%b tested=%b %s",
        solution.valid,
        solution.repairable,
        solution.spares_tested,
        kz_ref_fuse_repair_str(
            solution.repair
        )
    );
  endfunction

  function automatic string kz_ref_fuse_status_str(input kz_fuse_status_t status);
    return $sformatf(
        {
          "ready=%b loading=%b pgm_busy=%b pgm_done=%b pgm_fail=%b loaded=%b ",
          "loaded_slot=%0d pgm_slot=%0d reserved=%0h"
        },
        status.ready,
        status.loading,
        status.pgm_busy,
        status.pgm_done,
        status.pgm_fail,
        status.loaded,
        status.loaded_slot,
        status.pgm_slot,
        status.reserved
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Cluster repair model
  // ---------------------------------------------------------------------------
  class kz_ref_fuse;
    kz_cluster_cfg_t       cfg;

    // State that the design holds
    kz_ref_otp_word_t      image[KZ_REF_FUSE_WORDS];
    kz_repair_t            segment[KZ_NUM_MEMS];
    kz_bira_sol_t          solution[KZ_NUM_MEMS];
    kz_fuse_status_t       status;
    logic [KZ_ERR_W-1:0]   errors;
    bit                    available[KZ_OTP_SLOTS];

    // Rows that the tests made must-repair, per memory
    logic [KZ_ROW_W-1:0]   fault_rows[KZ_NUM_MEMS][$];

    // A main-array run has started since rst_ni
    bit                    analyzed[KZ_NUM_MEMS];

    // Results of the last command
    kz_ref_otp_word_t      record[$];
    kz_ref_otp_op_t        ops[$];
    kz_ref_slot_e          found[KZ_OTP_SLOTS];
    bit                    accepted;

    function new(kz_cluster_cfg_t cluster_cfg);
      cfg = cluster_cfg;
      foreach (image[i]) image[i] = '0;
      foreach (fault_rows[m]) fault_rows[m].delete();
      reset();
      power_up();
    endfunction

    // -------------------------------------------------------------------------
    // Geometry
    // -------------------------------------------------------------------------
    function int unsigned row_bits(int unsigned mem);
      return int'(cfg[mem].depth_log2) - int'(cfg[mem].mux_log2);
    endfunction

    // Drops the bits the memory lacks and the address of every disabled line
    function kz_repair_t reduce(int unsigned mem, kz_repair_t repair);
      kz_repair_t kept;
      kept = '0;
      for (int i = 0; i < int'(cfg[mem].spare_rows); i++) begin
        if (repair.row_en[i]) begin
          kept.row_en[i]   = 1'b1;
          kept.row_addr[i] = repair.row_addr[i] & KZ_ROW_W'((1 << row_bits(mem)) - 1);
        end
      end
      for (int j = 0; j < int'(cfg[mem].spare_cols); j++) begin
        if (repair.col_en[j]) begin
          kept.col_en[j]  = 1'b1;
          kept.col_bit[j] = repair.col_bit[j];
        end
      end
      return kept;
    endfunction

    function void add_fault_row(int unsigned mem, logic [KZ_ROW_W-1:0] row);
      fault_rows[mem].push_back(row);
    endfunction

    // -------------------------------------------------------------------------
    // Resets
    // -------------------------------------------------------------------------
    // rst_ni clears segments, solutions, errors and status. The OTP keeps
    // its contents.
    function void reset();
      foreach (segment[m]) begin
        segment[m]                 = '0;
        solution[m]                = '0;
        solution[m].spares_tested  = cfg[m].spare_rows == 0 && !kz_is_rom(cfg[m]);
        analyzed[m]                = 1'b0;
      end
      status = '0;
      errors = '0;
      foreach (available[s]) available[s] = 1'b0;
    endfunction

    function logic [KZ_OTP_SLOTS-1:0] blank_mask();
      logic [KZ_OTP_SLOTS-1:0] mask;
      foreach (available[s]) mask[s] = available[s];
      return mask;
    endfunction

    function void clear_errors();
      errors = '0;
    endfunction

    // -------------------------------------------------------------------------
    // Record format
    // -------------------------------------------------------------------------
    function void entry_words(int unsigned mem, kz_repair_t repair, ref kz_ref_otp_word_t words[$]);
      logic [KZ_REF_FUSE_ENTRY_WORDS*KZ_OTP_DATA_W-1:0] entry;
      entry        = '0;
      entry[3:0]   = 4'(mem);
      entry[7:4]   = repair.row_en;
      entry[11:8]  = repair.col_en;
      for (int i = 0; i < KZ_SPARE_MAX; i++) begin
        entry[KZ_REF_FUSE_ROW_LSB+i*KZ_ROW_W+:KZ_ROW_W] = repair.row_addr[i];
        entry[KZ_REF_FUSE_COL_LSB+i*KZ_REF_FUSE_COL_W+:KZ_REF_FUSE_COL_W] = repair.col_bit[i];
      end
      for (int k = 0; k < KZ_REF_FUSE_ENTRY_WORDS; k++) begin
        words.push_back(entry[k*KZ_OTP_DATA_W+:KZ_OTP_DATA_W]);
      end
    endfunction

    // Header, one entry per memory with any enable set, CRC word
    function void build_record(kz_repair_t values[KZ_NUM_MEMS], ref kz_ref_otp_word_t words[$]);
      int unsigned entries;
      words.delete();
      entries = 0;
      foreach (values[m]) if (values[m].row_en != '0 || values[m].col_en != '0) entries++;
      words.push_back(
          {11'd0, 5'(entries), 8'(KZ_REF_FUSE_ENTRY_WORDS * entries + 2), KZ_REF_FUSE_FORMAT});
      foreach (values[m]) begin
        if (values[m].row_en != '0 || values[m].col_en != '0) begin
          entry_words(m, reduce(m, values[m]), words);
        end
      end
      words.push_back({16'd0, kz_ref_fuse_crc(words)});
    endfunction

    // Classifies slot s of the image and, for a good slot, decodes it
    function kz_ref_slot_e read_slot(int unsigned slot, ref kz_repair_t values[KZ_NUM_MEMS]);
      kz_ref_otp_word_t words[$];
      kz_ref_otp_word_t header;
      int unsigned      base;
      int unsigned      entries;
      int unsigned      length;
      bit               blank;
      base  = slot * KZ_OTP_SLOT_WORDS;
      blank = 1'b1;
      for (int i = 0; i < KZ_OTP_SLOT_WORDS; i++) if (image[base+i] != '0) blank = 1'b0;
      if (blank) return KZ_REF_SLOT_BLANK;
      if (image[base+KZ_REF_FUSE_COMMIT_AT] != KZ_REF_FUSE_COMMIT) return KZ_REF_SLOT_OPEN;

      header  = image[base];
      entries = int'(header[20:16]);
      length  = int'(header[15:8]);
      if (header[7:0] != KZ_REF_FUSE_FORMAT || header[31:21] != '0 || entries > KZ_NUM_MEMS ||
          length != KZ_REF_FUSE_ENTRY_WORDS * entries + 2) begin
        return KZ_REF_SLOT_BAD;
      end
      for (int i = 0; i < length - 1; i++) words.push_back(image[base+i]);
      if (image[base+length-1] != {16'd0, kz_ref_fuse_crc(words)}) return KZ_REF_SLOT_BAD;

      // A memory named twice takes its later entry
      foreach (values[m]) values[m] = '0;
      for (int e = 0; e < entries; e++) begin
        logic [KZ_REF_FUSE_ENTRY_WORDS*KZ_OTP_DATA_W-1:0] entry;
        kz_repair_t                                      repair;
        int unsigned                                     mem;
        for (int k = 0; k < KZ_REF_FUSE_ENTRY_WORDS; k++) begin
          entry[k*KZ_OTP_DATA_W+:KZ_OTP_DATA_W] = image[base+1+e*KZ_REF_FUSE_ENTRY_WORDS+k];
        end
        mem           = int'(entry[3:0]);
        repair        = '0;
        repair.row_en = entry[7:4];
        repair.col_en = entry[11:8];
        for (int i = 0; i < KZ_SPARE_MAX; i++) begin
          repair.row_addr[i] = entry[KZ_REF_FUSE_ROW_LSB+i*KZ_ROW_W+:KZ_ROW_W];
          repair.col_bit[i]  = entry[KZ_REF_FUSE_COL_LSB+i*KZ_REF_FUSE_COL_W+:KZ_REF_FUSE_COL_W];
        end
        values[mem] = reduce(mem, repair);
      end
      return KZ_REF_SLOT_GOOD;
    endfunction

    // Writes a committed record into slot s, as a finished burn leaves it
    function void write_slot(int unsigned slot, kz_repair_t values[KZ_NUM_MEMS]);
      kz_ref_otp_word_t words[$];
      int unsigned      base;
      base = slot * KZ_OTP_SLOT_WORDS;
      build_record(values, words);
      for (int i = 0; i < KZ_OTP_SLOT_WORDS; i++) image[base+i] = '0;
      foreach (words[i]) image[base+i] = words[i];
      image[base+KZ_REF_FUSE_COMMIT_AT] = KZ_REF_FUSE_COMMIT;
    endfunction

    // -------------------------------------------------------------------------
    // Power-up load
    // -------------------------------------------------------------------------
    // Slots are read from 3 down to 0. The first good committed slot wins, and
    // a bad committed slot met before it is flagged.
    function void power_up();
      kz_repair_t values[KZ_NUM_MEMS];
      kz_repair_t loaded_values[KZ_NUM_MEMS];
      bit         loaded;
      bit         committed;
      ops.delete();
      loaded    = 1'b0;
      committed = 1'b0;
      foreach (loaded_values[m]) loaded_values[m] = '0;
      for (int slot = KZ_OTP_SLOTS - 1; slot >= 0; slot--) begin
        for (int i = 0; i < KZ_OTP_SLOT_WORDS; i++) begin
          ops.push_back('{burn: 1'b0, addr: slot * KZ_OTP_SLOT_WORDS + i,
                        data: image[slot*KZ_OTP_SLOT_WORDS+i]});
        end
        found[slot]     = read_slot(slot, values);
        available[slot] = found[slot] == KZ_REF_SLOT_BLANK;
        if (loaded) continue;
        if (found[slot] == KZ_REF_SLOT_BAD) begin
          committed                = 1'b1;
          errors[KZ_ERR_OTP_CRC]   = 1'b1;
        end else if (found[slot] == KZ_REF_SLOT_GOOD) begin
          committed          = 1'b1;
          loaded             = 1'b1;
          loaded_values      = values;
          status.loaded_slot = 3'(slot);
        end
      end
      if (committed && !loaded) errors[KZ_ERR_OTP_NONE] = 1'b1;
      foreach (segment[m]) segment[m] = loaded_values[m];
      status.loaded  = loaded;
      status.loading = 1'b0;
      status.ready   = 1'b1;
    endfunction

    // Repair chain bits: every spare row holds its enable and row address,
    // every spare column its enable and data bit index
    function int unsigned chain_bits();
      int unsigned bits;
      bits = 0;
      foreach (cfg[m]) begin
        bits += int'(cfg[m].spare_rows) * (1 + row_bits(m));
        bits += int'(cfg[m].spare_cols) * (1 + KZ_REF_FUSE_COL_W);
      end
      return bits;
    endfunction

    // Cycles from the edge that issues the first read to ready. The chain
    // is shifted after the last read and then updated.
    function longint unsigned load_cycles(int unsigned read_busy);
      return longint'(KZ_REF_FUSE_WORDS) * longint'(read_busy + KZ_REF_FUSE_IDLE_GAP)
           + longint'(chain_bits()) + 1;
    endfunction

    // -------------------------------------------------------------------------
    // Runs
    // -------------------------------------------------------------------------
    // Only must-repair rows are placed by the tests, so every analyzer order
    // gives the same answer: each new row takes the lowest free spare row,
    // and the lines already held keep their indices. Spare rows are never
    // faulty here, so a spare-region verdict repeats the last main-array one.
    // A ROM gives its analyzer no read, and the analyzer never makes a
    // solution of it valid.
    function void run(kz_setup_t setup, bit complete);
      if (!setup.raw) return;
      for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
        if (!setup.mem_mask[mem] || kz_is_rom(cfg[mem])) continue;
        if (setup.spare_region) begin
          if (cfg[mem].spare_rows != 0) solution[mem].spares_tested = complete;
          if (!analyzed[mem]) begin
            solution[mem].repairable = 1'b1;
            solution[mem].repair     = '0;
          end
          continue;
        end
        analyzed[mem]            = 1'b1;
        solution[mem].valid      = 1'b0;
        solution[mem].repairable = 1'b0;
        solution[mem].repair     = '0;
        if (!complete) continue;
        solution[mem].valid      = 1'b1;
        solution[mem].repairable = 1'b1;
        solution[mem].repair     = segment[mem];
        foreach (fault_rows[mem][f]) begin
          bit held;
          bit placed;
          held = 1'b0;
          for (int i = 0; i < KZ_SPARE_MAX; i++) begin
            if (solution[mem].repair.row_en[i] &&
                solution[mem].repair.row_addr[i] == fault_rows[mem][f]) begin
              held = 1'b1;
            end
          end
          if (held) continue;
          placed = 1'b0;
          for (int i = 0; i < int'(cfg[mem].spare_rows) && !placed; i++) begin
            if (!solution[mem].repair.row_en[i]) begin
              solution[mem].repair.row_en[i]   = 1'b1;
              solution[mem].repair.row_addr[i] = fault_rows[mem][f];
              placed                           = 1'b1;
            end
          end
          if (!placed) solution[mem].repairable = 1'b0;
        end
        if (!solution[mem].repairable) solution[mem].repair = '0;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Soft repair and burn
    // -------------------------------------------------------------------------
    // Error bit of a refusal, or -1 when the command may go ahead. A memory is
    // locked when it is owned and no run is busy.
    function int refusal(logic [KZ_NUM_MEMS-1:0] owned, bit run_busy, kz_err_e code);
      bit any_valid;
      any_valid = 1'b0;
      for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
        if (!solution[mem].valid) continue;
        any_valid = 1'b1;
        if (!solution[mem].repairable) return code;
        if (cfg[mem].spare_rows != 0 && !solution[mem].spares_tested) return code;
        if (reduce(mem, solution[mem].repair) != segment[mem] && (!owned[mem] || run_busy)) begin
          return code;
        end
      end
      if (!any_valid) return code;
      if (run_busy) return code;
      return -1;
    endfunction

    function void soft_repair(logic [KZ_NUM_MEMS-1:0] owned, bit run_busy = 1'b0);
      int code;
      code     = refusal(owned, run_busy, KZ_ERR_REPAIR_REFUSED);
      accepted = code < 0;
      if (!accepted) begin
        errors[code] = 1'b1;
        return;
      end
      foreach (segment[m]) if (solution[m].valid) segment[m] = reduce(m, solution[m].repair);
    endfunction

    // stuck lists, per OTP word, the bits that never program
    function void burn(logic [KZ_NUM_MEMS-1:0] owned, kz_ref_otp_word_t stuck[],
                       bit run_busy = 1'b0);
      kz_repair_t  merged[KZ_NUM_MEMS];
      int          code;
      int          slot;
      int unsigned base;
      bit          mismatch;

      ops.delete();
      record.delete();
      code = refusal(owned, run_busy, KZ_ERR_FUSE_REFUSED);
      slot = -1;
      for (int s = 0; s < KZ_OTP_SLOTS && slot < 0; s++) if (available[s]) slot = s;
      if (code < 0 && slot < 0) code = KZ_ERR_FUSE_REFUSED;
      accepted = code < 0;
      if (!accepted) begin
        errors[code] = 1'b1;
        return;
      end

      foreach (merged[m])
      merged[m] = solution[m].valid ? reduce(m, solution[m].repair) : segment[m];
      build_record(merged, record);
      available[slot] = 1'b0;
      status.pgm_slot = 3'(slot);
      status.pgm_done = 1'b0;
      status.pgm_fail = 1'b0;
      base            = slot * KZ_OTP_SLOT_WORDS;

      // Program, read back, then commit
      foreach (record[i]) begin
        ops.push_back('{burn: 1'b1, addr: base + i, data: record[i]});
        image[base+i] |= record[i] & ~stuck[base+i];
      end
      mismatch = 1'b0;
      foreach (record[i]) begin
        ops.push_back('{burn: 1'b0, addr: base + i, data: image[base+i]});
        if (image[base+i] != record[i]) begin
          mismatch = 1'b1;
          break;
        end
      end
      if (!mismatch) begin
        ops.push_back('{burn: 1'b1, addr: base + KZ_REF_FUSE_COMMIT_AT, data: KZ_REF_FUSE_COMMIT
                      });
        image[base+KZ_REF_FUSE_COMMIT_AT] |= KZ_REF_FUSE_COMMIT & ~stuck[base+KZ_REF_FUSE_COMMIT_AT];
        ops.push_back('{burn: 1'b0, addr: base + KZ_REF_FUSE_COMMIT_AT,
                      data: image[base+KZ_REF_FUSE_COMMIT_AT]});
        mismatch = image[base+KZ_REF_FUSE_COMMIT_AT] != KZ_REF_FUSE_COMMIT;
      end

      if (mismatch) begin
        status.pgm_fail            = 1'b1;
        errors[KZ_ERR_FUSE_VERIFY] = 1'b1;
        return;
      end
      status.pgm_done = 1'b1;
      foreach (segment[m]) segment[m] = merged[m];
    endfunction

    // Burn stopped by rst_ni. The array keeps what was programmed, and the
    // slot stays unavailable until the next load finds it blank.
    function void take_image(kz_ref_otp_word_t words[KZ_REF_FUSE_WORDS]);
      image = words;
    endfunction
  endclass

endpackage
