// =============================================================================
// kz_seq_rom.sv : built-in march algorithm table
// =============================================================================

module kz_seq_rom
  import kz_pkg::*;
(
    input  logic          [       KZ_ALG_W-1:0] alg_i,
    input  logic          [KZ_UCODE_ADDR_W-1:0] addr_i,
    output kz_insn_t                            insn_o,
    output kz_comp_word_t                       comp_o
);

  `include "kz_assert.svh"

  // ---------------------------------------------------------------------------
  // Algorithm numbers
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam logic [KZ_ALG_W-1:0] ALG_MARCH_C   = 4'd1;
  localparam logic [KZ_ALG_W-1:0] ALG_MATS_PLUS = 4'd2;
  localparam logic [KZ_ALG_W-1:0] ALG_MARCH_RAW = 4'd3;
  localparam logic [KZ_ALG_W-1:0] ALG_BYTE_MASK = 4'd4;
  localparam logic [KZ_ALG_W-1:0] ALG_RETENTION = 4'd5;
  localparam logic [KZ_ALG_W-1:0] ALG_COMPANION = 4'd6;
  // verilog_format: on

  `KZ_ASSERT_INIT(alg_count_a, ALG_COMPANION == KZ_ALG_W'(KZ_NUM_ALGS - 1))

  // ---------------------------------------------------------------------------
  // Instruction builders
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam logic RESTORE    = 1'b1;
  localparam logic NO_RESTORE = 1'b0;
  // verilog_format: on

  // The op count is taken from the leading non-empty nibbles.
  function automatic kz_insn_t elem(
      input kz_dir_e dir, input logic restore, input kz_uop_t op0, input kz_uop_t op1 = KZ_UOP_NONE,
      input kz_uop_t op2 = KZ_UOP_NONE, input kz_uop_t op3 = KZ_UOP_NONE,
      input kz_uop_t op4 = KZ_UOP_NONE, input kz_uop_t op5 = KZ_UOP_NONE);
    kz_insn_t insn;
    insn         = '0;
    insn.kind    = KZ_INSN_ELEM;
    insn.dir     = dir;
    insn.restore = restore;
    insn.ops     = {op5, op4, op3, op2, op1, op0};
    for (int op = 0; op < KZ_OPS_PER_ELEM; op++) begin
      if (insn.ops[op] != KZ_UOP_NONE && insn.count == 3'(op)) begin
        insn.count = 3'(op + 1);
      end
    end
    return insn;
  endfunction

  function automatic kz_insn_t control(input kz_insn_kind_e kind,
                                       input logic [KZ_UCODE_ADDR_W-1:0] label = '0);
    kz_insn_t insn;
    insn                      = '0;
    insn.kind                 = kind;
    insn[KZ_UCODE_ADDR_W-1:0] = label;
    return insn;
  endfunction

  localparam kz_insn_t PAUSE = control(KZ_INSN_PAUSE);
  localparam kz_insn_t END = control(KZ_INSN_END);

  // Companion words, c0 beside op 0
  function automatic kz_comp_word_t companions(input kz_comp_t c0, input kz_comp_t c1 = '0,
                                               input kz_comp_t c2 = '0, input kz_comp_t c3 = '0,
                                               input kz_comp_t c4 = '0, input kz_comp_t c5 = '0);
    return {c5, c4, c3, c2, c1, c0};
  endfunction

  // verilog_format: off  Verible does not align localparam values
  localparam kz_comp_t N0 = '{kind: KZ_COMP_NEXT, pol: 2'b00};
  localparam kz_comp_t N1 = '{kind: KZ_COMP_NEXT, pol: 2'b11};
  localparam kz_comp_t S0 = '{kind: KZ_COMP_SAME, pol: 2'b00};
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------
  // Unlisted entries and algorithms 7 to 15 read as END, so a stray number
  // ends the run at once instead of running off the table.
  // verilog_format: off  Verible does not align the arguments of the microcode table
  function automatic kz_insn_t program_word(input logic [KZ_ALG_W-1:0] alg,
                                            input logic [KZ_UCODE_ADDR_W-1:0] addr);
    kz_insn_t word;
    unique case (alg)
      ALG_MARCH_C: begin
        unique case (addr)
          5'd0:    word = elem(KZ_DIR_ANY,  NO_RESTORE, KZ_UOP_W0);
          5'd1:    word = elem(KZ_DIR_UP,   NO_RESTORE, KZ_UOP_R0, KZ_UOP_W1);
          5'd2:    word = elem(KZ_DIR_UP,   RESTORE,    KZ_UOP_R1, KZ_UOP_W0);
          5'd3:    word = elem(KZ_DIR_DOWN, NO_RESTORE, KZ_UOP_R0, KZ_UOP_W1);
          5'd4:    word = elem(KZ_DIR_DOWN, RESTORE,    KZ_UOP_R1, KZ_UOP_W0);
          5'd5:    word = elem(KZ_DIR_ANY,  RESTORE,    KZ_UOP_R0);
          5'd6:    word = control(KZ_INSN_LOOP, 5'd0);
          default: word = END;
        endcase
      end

      ALG_MATS_PLUS: begin
        unique case (addr)
          5'd0:    word = elem(KZ_DIR_ANY,  NO_RESTORE, KZ_UOP_W0);
          5'd1:    word = elem(KZ_DIR_UP,   NO_RESTORE, KZ_UOP_R0, KZ_UOP_W1);
          5'd2:    word = elem(KZ_DIR_DOWN, RESTORE,    KZ_UOP_R1, KZ_UOP_W0);
          5'd3:    word = control(KZ_INSN_LOOP, 5'd0);
          default: word = END;
        endcase
      end

      ALG_MARCH_RAW: begin
        unique case (addr)
          5'd0:    word = elem(KZ_DIR_ANY,  NO_RESTORE, KZ_UOP_W0);
          5'd1:    word = elem(KZ_DIR_UP,   NO_RESTORE, KZ_UOP_R0, KZ_UOP_W0, KZ_UOP_R0,
                                                        KZ_UOP_R0, KZ_UOP_W1, KZ_UOP_R1);
          5'd2:    word = elem(KZ_DIR_UP,   RESTORE,    KZ_UOP_R1, KZ_UOP_W1, KZ_UOP_R1,
                                                        KZ_UOP_R1, KZ_UOP_W0, KZ_UOP_R0);
          5'd3:    word = elem(KZ_DIR_DOWN, NO_RESTORE, KZ_UOP_R0, KZ_UOP_W0, KZ_UOP_R0,
                                                        KZ_UOP_R0, KZ_UOP_W1, KZ_UOP_R1);
          5'd4:    word = elem(KZ_DIR_DOWN, RESTORE,    KZ_UOP_R1, KZ_UOP_W1, KZ_UOP_R1,
                                                        KZ_UOP_R1, KZ_UOP_W0, KZ_UOP_R0);
          5'd5:    word = elem(KZ_DIR_ANY,  RESTORE,    KZ_UOP_R0);
          5'd6:    word = control(KZ_INSN_LOOP, 5'd0);
          default: word = END;
        endcase
      end

      ALG_BYTE_MASK: begin
        unique case (addr)
          5'd0:    word = elem(KZ_DIR_ANY,  NO_RESTORE, KZ_UOP_W0);
          5'd1:    word = elem(KZ_DIR_UP,   NO_RESTORE, KZ_UOP_R0, KZ_UOP_W1E, KZ_UOP_R10,
                                                        KZ_UOP_W1O, KZ_UOP_R1);
          5'd2:    word = elem(KZ_DIR_DOWN, RESTORE,    KZ_UOP_R1, KZ_UOP_W0O, KZ_UOP_R10,
                                                        KZ_UOP_W0E, KZ_UOP_R0);
          5'd3:    word = control(KZ_INSN_LOOP, 5'd0);
          default: word = END;
        endcase
      end

      ALG_RETENTION: begin
        unique case (addr)
          5'd0:    word = elem(KZ_DIR_ANY,  NO_RESTORE, KZ_UOP_W0);
          5'd1:    word = PAUSE;
          5'd2:    word = elem(KZ_DIR_ANY,  NO_RESTORE, KZ_UOP_R0, KZ_UOP_W1);
          5'd3:    word = PAUSE;
          5'd4:    word = elem(KZ_DIR_ANY,  NO_RESTORE, KZ_UOP_R1);
          5'd5:    word = control(KZ_INSN_LOOP, 5'd0);
          default: word = END;
        endcase
      end

      ALG_COMPANION: begin
        unique case (addr)
          5'd0:    word = elem(KZ_DIR_ANY,  NO_RESTORE, KZ_UOP_W0);
          5'd1:    word = elem(KZ_DIR_UP,   NO_RESTORE, KZ_UOP_R0, KZ_UOP_W1);
          5'd2:    word = elem(KZ_DIR_UP,   NO_RESTORE, KZ_UOP_R1, KZ_UOP_W0);
          5'd3:    word = elem(KZ_DIR_DOWN, NO_RESTORE, KZ_UOP_R0, KZ_UOP_W1);
          5'd4:    word = elem(KZ_DIR_DOWN, NO_RESTORE, KZ_UOP_R1, KZ_UOP_W0);
          5'd5:    word = elem(KZ_DIR_ANY,  NO_RESTORE, KZ_UOP_R0);
          5'd6:    word = control(KZ_INSN_LOOP, 5'd0);
          default: word = END;
        endcase
      end

      default: word = END;
    endcase
    return word;
  endfunction

  // A NEXT companion expects what the previous element left at the address
  // visited next.
  function automatic kz_comp_word_t companion_word(input logic [KZ_ALG_W-1:0] alg,
                                                   input logic [KZ_UCODE_ADDR_W-1:0] addr);
    kz_comp_word_t word;
    word = '0;
    if (alg == ALG_COMPANION) begin
      unique case (addr)
        5'd1:    word = companions(N0, N0);
        5'd2:    word = companions(N1, N1);
        5'd3:    word = companions(N0, N0);
        5'd4:    word = companions(N1, N1);
        5'd5:    word = companions(S0);
        default: word = '0;
      endcase
    end
    return word;
  endfunction
  // verilog_format: on

  assign insn_o = program_word(alg_i, addr_i);
  assign comp_o = companion_word(alg_i, addr_i);

  // ---------------------------------------------------------------------------
  // Transparent programs
  // ---------------------------------------------------------------------------
  // A transparent run skips entry 0 and needs a read at the head of every
  // other element to load the base register. Only the programs that may run
  // transparently carry restore marks. Direction and count are not checked,
  // hence the waiver.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit transparent_table_ok();
    kz_insn_t word;
    for (int alg = 0; alg < KZ_NUM_ALGS; alg++) begin
      for (int addr = 0; addr < KZ_UCODE_DEPTH; addr++) begin
        word = program_word(KZ_ALG_W'(alg), KZ_UCODE_ADDR_W'(addr));
        if (word.kind == KZ_INSN_ELEM) begin
          if (KZ_ALG_TRANSPARENT[alg] && addr != 0 && word.ops[0].write) return 1'b0;
          if (!KZ_ALG_TRANSPARENT[alg] && word.restore) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  `KZ_ASSERT_INIT(transparent_table_a, transparent_table_ok())

  // ---------------------------------------------------------------------------
  // Companion programs
  // ---------------------------------------------------------------------------
  // KZ_ALG_COMPANION must name exactly the algorithms with companions, none
  // of them transparent, because the scheduler refuses starts by the flag.
  // Every program must pass the sequencer's own check: no companion in its
  // first element, no NEXT in the element a loop reaches and no SAME beside a
  // write. Ops past the count are ignored by the sequencer and must carry no
  // companion here either.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit loop_target_next(input int alg, input int label);
    kz_insn_t      word;
    kz_comp_word_t comp;
    for (int addr = label; addr < KZ_UCODE_DEPTH; addr++) begin
      word = program_word(KZ_ALG_W'(alg), KZ_UCODE_ADDR_W'(addr));
      comp = companion_word(KZ_ALG_W'(alg), KZ_UCODE_ADDR_W'(addr));
      if (word.kind == KZ_INSN_ELEM) begin
        for (int op = 0; op < KZ_OPS_PER_ELEM; op++) begin
          if (comp[op].kind == KZ_COMP_NEXT) return 1'b1;
        end
        return 1'b0;
      end
      if (word.kind != KZ_INSN_PAUSE) return 1'b0;
    end
    return 1'b0;
  endfunction

  function automatic bit companion_table_ok();
    kz_insn_t      word;
    kz_comp_word_t comp;
    bit            has_comp;
    bit            first_elem;
    if ((KZ_ALG_COMPANION & KZ_ALG_TRANSPARENT) != '0) return 1'b0;
    if ((KZ_ALG_COMPANION >> KZ_NUM_ALGS) != '0) return 1'b0;
    for (int alg = 0; alg < KZ_NUM_ALGS; alg++) begin
      has_comp   = 1'b0;
      first_elem = 1'b1;
      for (int addr = 0; addr < KZ_UCODE_DEPTH; addr++) begin
        word = program_word(KZ_ALG_W'(alg), KZ_UCODE_ADDR_W'(addr));
        comp = companion_word(KZ_ALG_W'(alg), KZ_UCODE_ADDR_W'(addr));
        if (word.kind != KZ_INSN_ELEM && comp != '0) return 1'b0;
        if (word.kind == KZ_INSN_LOOP) begin
          if (loop_target_next(alg, int'(word[KZ_UCODE_ADDR_W-1:0]))) return 1'b0;
        end
        if (word.kind == KZ_INSN_ELEM) begin
          for (int op = 0; op < KZ_OPS_PER_ELEM; op++) begin
            if (comp[op].kind != KZ_COMP_NONE) begin
              if (first_elem || op >= int'(word.count)) return 1'b0;
              if (comp[op].kind == KZ_COMP_SAME && word.ops[op].write) return 1'b0;
              if (!(comp[op].kind inside {KZ_COMP_NEXT, KZ_COMP_SAME})) return 1'b0;
              has_comp = 1'b1;
            end
          end
          first_elem = 1'b0;
        end
      end
      if (has_comp != KZ_ALG_COMPANION[alg]) return 1'b0;
    end
    return 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  `KZ_ASSERT_INIT(companion_table_a, companion_table_ok())

endmodule
