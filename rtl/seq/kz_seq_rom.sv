// =============================================================================
// kz_seq_rom.sv : built-in march algorithm table
// =============================================================================

module kz_seq_rom
  import kz_pkg::*;
(
    input  logic     [       KZ_ALG_W-1:0] alg_i,
    input  logic     [KZ_UCODE_ADDR_W-1:0] addr_i,
    output kz_insn_t                       insn_o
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
  // verilog_format: on

  `KZ_ASSERT_INIT(alg_count_a, ALG_RETENTION == KZ_ALG_W'(KZ_NUM_ALGS - 1))

  // ---------------------------------------------------------------------------
  // Instruction builders
  // ---------------------------------------------------------------------------
  // The op count is taken from the leading non-empty nibbles.
  function automatic kz_insn_t elem(
      input kz_dir_e dir, input kz_uop_t op0, input kz_uop_t op1 = KZ_UOP_NONE,
      input kz_uop_t op2 = KZ_UOP_NONE, input kz_uop_t op3 = KZ_UOP_NONE,
      input kz_uop_t op4 = KZ_UOP_NONE, input kz_uop_t op5 = KZ_UOP_NONE);
    kz_insn_t insn;
    insn      = '0;
    insn.kind = KZ_INSN_ELEM;
    insn.dir  = dir;
    insn.ops  = {op5, op4, op3, op2, op1, op0};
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

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------
  // Unlisted entries and algorithms 6 to 15 read as END, so a stray number
  // ends the run at once instead of running off the table.
  // verilog_format: off  Verible does not align the arguments of the microcode table
  always_comb begin
    unique case (alg_i)
      ALG_MARCH_C: begin
        unique case (addr_i)
          5'd0:    insn_o = elem(KZ_DIR_ANY,  KZ_UOP_W0);
          5'd1:    insn_o = elem(KZ_DIR_UP,   KZ_UOP_R0, KZ_UOP_W1);
          5'd2:    insn_o = elem(KZ_DIR_UP,   KZ_UOP_R1, KZ_UOP_W0);
          5'd3:    insn_o = elem(KZ_DIR_DOWN, KZ_UOP_R0, KZ_UOP_W1);
          5'd4:    insn_o = elem(KZ_DIR_DOWN, KZ_UOP_R1, KZ_UOP_W0);
          5'd5:    insn_o = elem(KZ_DIR_ANY,  KZ_UOP_R0);
          5'd6:    insn_o = control(KZ_INSN_LOOP, 5'd0);
          default: insn_o = END;
        endcase
      end

      ALG_MATS_PLUS: begin
        unique case (addr_i)
          5'd0:    insn_o = elem(KZ_DIR_ANY,  KZ_UOP_W0);
          5'd1:    insn_o = elem(KZ_DIR_UP,   KZ_UOP_R0, KZ_UOP_W1);
          5'd2:    insn_o = elem(KZ_DIR_DOWN, KZ_UOP_R1, KZ_UOP_W0);
          5'd3:    insn_o = control(KZ_INSN_LOOP, 5'd0);
          default: insn_o = END;
        endcase
      end

      ALG_MARCH_RAW: begin
        unique case (addr_i)
          5'd0:    insn_o = elem(KZ_DIR_ANY,  KZ_UOP_W0);
          5'd1:    insn_o = elem(KZ_DIR_UP,   KZ_UOP_R0, KZ_UOP_W0, KZ_UOP_R0,
                                              KZ_UOP_R0, KZ_UOP_W1, KZ_UOP_R1);
          5'd2:    insn_o = elem(KZ_DIR_UP,   KZ_UOP_R1, KZ_UOP_W1, KZ_UOP_R1,
                                              KZ_UOP_R1, KZ_UOP_W0, KZ_UOP_R0);
          5'd3:    insn_o = elem(KZ_DIR_DOWN, KZ_UOP_R0, KZ_UOP_W0, KZ_UOP_R0,
                                              KZ_UOP_R0, KZ_UOP_W1, KZ_UOP_R1);
          5'd4:    insn_o = elem(KZ_DIR_DOWN, KZ_UOP_R1, KZ_UOP_W1, KZ_UOP_R1,
                                              KZ_UOP_R1, KZ_UOP_W0, KZ_UOP_R0);
          5'd5:    insn_o = elem(KZ_DIR_ANY,  KZ_UOP_R0);
          5'd6:    insn_o = control(KZ_INSN_LOOP, 5'd0);
          default: insn_o = END;
        endcase
      end

      ALG_BYTE_MASK: begin
        unique case (addr_i)
          5'd0:    insn_o = elem(KZ_DIR_ANY,  KZ_UOP_W0);
          5'd1:    insn_o = elem(KZ_DIR_UP,   KZ_UOP_R0, KZ_UOP_W1E, KZ_UOP_R10,
                                              KZ_UOP_W1O, KZ_UOP_R1);
          5'd2:    insn_o = elem(KZ_DIR_DOWN, KZ_UOP_R1, KZ_UOP_W0O, KZ_UOP_R10,
                                              KZ_UOP_W0E, KZ_UOP_R0);
          5'd3:    insn_o = control(KZ_INSN_LOOP, 5'd0);
          default: insn_o = END;
        endcase
      end

      ALG_RETENTION: begin
        unique case (addr_i)
          5'd0:    insn_o = elem(KZ_DIR_ANY,  KZ_UOP_W0);
          5'd1:    insn_o = PAUSE;
          5'd2:    insn_o = elem(KZ_DIR_ANY,  KZ_UOP_R0, KZ_UOP_W1);
          5'd3:    insn_o = PAUSE;
          5'd4:    insn_o = elem(KZ_DIR_ANY,  KZ_UOP_R1);
          5'd5:    insn_o = control(KZ_INSN_LOOP, 5'd0);
          default: insn_o = END;
        endcase
      end

      default: insn_o = END;
    endcase
  end
  // verilog_format: on

endmodule
