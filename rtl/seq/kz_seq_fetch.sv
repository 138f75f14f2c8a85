// =============================================================================
// kz_seq_fetch.sv : instruction fetch, element decode and companion checks
// =============================================================================

module kz_seq_fetch
  import kz_pkg::*;
(
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 ucode_we_i,
    input  logic                                                 ucode_comp_i,
    input  logic          [KZ_UCODE_ADDR_W-1:0]                  ucode_addr_i,
    input  logic          [     KZ_UCODE_W-1:0]                  ucode_data_i,
    input  logic          [       KZ_ALG_W-1:0]                  alg_i,
    input  logic                                                 rom_test_i,
    input  logic          [KZ_UCODE_ADDR_W-1:0]                  addr_i,
    input  logic                                                 predict_i,
    input  logic                                                 first_elem_i,
    input  logic                                                 comp_allowed_i,
    output kz_insn_kind_e                                        kind_o,
    output logic                                                 down_o,
    output logic                                                 restore_o,
    output logic          [KZ_UCODE_ADDR_W-1:0]                  label_o,
    output kz_uop_t       [KZ_OPS_PER_ELEM-1:0]                  ops_o,
    output kz_comp_word_t                                        comps_o,
    output logic          [KZ_OPS_PER_ELEM-1:0][KZ_OP_IDX_W-1:0] op_idx_o,
    output logic          [    KZ_OP_IDX_W-1:0]                  last_idx_o,
    output logic                                                 write_o,
    output logic                                                 error_o
);

  `include "kz_assert.svh"

  // verilog_format: off  Verible does not align localparam values
  localparam logic [KZ_ALG_W-1:0] ALG_RAM    = '0;
  localparam int unsigned         MAX_OP_IDX = KZ_OPS_PER_ELEM - 1;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // ROM test program
  // ---------------------------------------------------------------------------
  // Every ROM session runs up(R0) down(R0) end. It is no algorithm of the
  // setup, so neither table holds it.
  function automatic kz_insn_t rom_test_insn(input logic [KZ_UCODE_ADDR_W-1:0] addr);
    kz_insn_t insn;
    insn        = '0;
    insn.kind   = (addr > KZ_UCODE_ADDR_W'(1)) ? KZ_INSN_END : KZ_INSN_ELEM;
    insn.dir    = (addr == KZ_UCODE_ADDR_W'(1)) ? KZ_DIR_DOWN : KZ_DIR_UP;
    insn.count  = 3'd1;
    insn.ops[0] = KZ_UOP_R0;
    return insn;
  endfunction

  // ---------------------------------------------------------------------------
  // Instruction and companion words
  // ---------------------------------------------------------------------------
  logic          insn_we;
  kz_comp_word_t comp_wdata;
  kz_insn_t      ram_insn;
  kz_insn_t      rom_insn;
  kz_insn_t      test_insn;
  kz_insn_t      insn;
  kz_comp_word_t ram_comp;
  kz_comp_word_t rom_comp;
  kz_comp_word_t comp_word;

  // An instruction write clears the companion word of its entry, so a
  // program loaded without companion words has none.
  assign insn_we    = ucode_we_i && !ucode_comp_i;
  assign comp_wdata = ucode_comp_i ? ucode_data_i[KZ_COMP_W-1:0] : '0;

  kz_ram_1r1w #(
      .WIDTH(KZ_UCODE_W),
      .DEPTH(KZ_UCODE_DEPTH)
  ) u_ucode_ram (
      .clk_i  (clk_i),
      .we_i   (insn_we),
      .waddr_i(ucode_addr_i),
      .wdata_i(ucode_data_i),
      .raddr_i(addr_i),
      .rdata_o(ram_insn)
  );

  kz_ram_1r1w #(
      .WIDTH(KZ_COMP_W),
      .DEPTH(KZ_UCODE_DEPTH)
  ) u_comp_ram (
      .clk_i  (clk_i),
      .we_i   (ucode_we_i),
      .waddr_i(ucode_addr_i),
      .wdata_i(comp_wdata),
      .raddr_i(addr_i),
      .rdata_o(ram_comp)
  );

  kz_seq_rom u_rom (
      .alg_i (alg_i),
      .addr_i(addr_i),
      .insn_o(rom_insn),
      .comp_o(rom_comp)
  );

  assign test_insn = rom_test_insn(addr_i);

  always_comb begin
    if (rom_test_i) begin
      insn      = test_insn;
      comp_word = '0;
    end else if (alg_i == ALG_RAM) begin
      insn      = ram_insn;
      comp_word = ram_comp;
    end else begin
      insn      = rom_insn;
      comp_word = rom_comp;
    end
  end

  assign kind_o    = insn.kind;
  assign down_o    = (insn.dir == KZ_DIR_DOWN);
  assign restore_o = insn.restore;
  assign label_o   = insn[KZ_UCODE_ADDR_W-1:0];

  // ---------------------------------------------------------------------------
  // Op count
  // ---------------------------------------------------------------------------
  // Counts outside 1 to 6 are clamped, so stray microcode cannot run an
  // element without ops.
  logic [KZ_OP_IDX_W-1:0] last_idx;

  always_comb begin
    if (insn.count == '0) begin
      last_idx = '0;
    end else if (insn.count > KZ_OP_IDX_W'(KZ_OPS_PER_ELEM)) begin
      last_idx = KZ_OP_IDX_W'(MAX_OP_IDX);
    end else begin
      last_idx = insn.count - KZ_OP_IDX_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Companion checks
  // ---------------------------------------------------------------------------
  // Fields past the op count are dropped and NONE is passed with polarity 0,
  // so the slots never see a stale polarity or the reserved kind.
  kz_comp_word_t comps;
  logic          any_comp;
  logic          next_comp;
  logic          same_write;
  logic          reserved;

  always_comb begin
    comps      = '0;
    any_comp   = 1'b0;
    next_comp  = 1'b0;
    same_write = 1'b0;
    reserved   = 1'b0;
    for (int op = 0; op < KZ_OPS_PER_ELEM; op++) begin
      if (KZ_OP_IDX_W'(op) <= last_idx && comp_word[op].kind != KZ_COMP_NONE) begin
        comps[op] = comp_word[op];
        any_comp  = 1'b1;
        unique case (comp_word[op].kind)
          KZ_COMP_NEXT: next_comp = 1'b1;
          KZ_COMP_SAME: same_write |= insn.ops[op].write;
          default:      reserved = 1'b1;
        endcase
      end
    end
  end

  // A NEXT companion reads what the previous element of the background pass
  // left, and the first element after start or a loop jump has none.
  assign error_o = (any_comp && !comp_allowed_i) || same_write || reserved ||
                   (next_comp && first_elem_i);

  // ---------------------------------------------------------------------------
  // Op list
  // ---------------------------------------------------------------------------
  // Prediction keeps only the reads of an element, with their companions.
  // They are packed here, when the slot is filled, so issue needs no cycle and
  // no logic for the writes. Unused places read as 0000, which issues as R0.
  always_comb begin
    logic [KZ_OP_IDX_W-1:0] reads;

    reads      = '0;
    ops_o      = insn.ops;
    comps_o    = comps;
    last_idx_o = last_idx;
    write_o    = 1'b0;
    for (int op = 0; op < KZ_OPS_PER_ELEM; op++) begin
      op_idx_o[op] = KZ_OP_IDX_W'(op);
      if (KZ_OP_IDX_W'(op) <= last_idx && insn.ops[op].write) begin
        write_o = 1'b1;
      end
    end

    if (predict_i) begin
      ops_o   = '0;
      comps_o = '0;
      for (int op = 0; op < KZ_OPS_PER_ELEM; op++) begin
        if (KZ_OP_IDX_W'(op) <= last_idx && !insn.ops[op].write) begin
          ops_o[reads]    = insn.ops[op];
          comps_o[reads]  = comps[op];
          op_idx_o[reads] = KZ_OP_IDX_W'(op);
          reads           = reads + KZ_OP_IDX_W'(1);
        end
      end
      last_idx_o = (reads == '0) ? '0 : reads - KZ_OP_IDX_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic past_count;
  logic reserved_out;
  logic stray_pol;

  always_comb begin
    past_count   = 1'b0;
    reserved_out = 1'b0;
    stray_pol    = 1'b0;
    for (int op = 0; op < KZ_OPS_PER_ELEM; op++) begin
      if (KZ_OP_IDX_W'(op) > last_idx_o && comps_o[op] != '0) past_count = 1'b1;
      if (comps_o[op].kind == KZ_COMP_NONE && comps_o[op].pol != '0) stray_pol = 1'b1;
      if (!(comps_o[op].kind inside {KZ_COMP_NONE, KZ_COMP_NEXT, KZ_COMP_SAME})) begin
        reserved_out = 1'b1;
      end
    end
  end

  `KZ_ASSERT_NEVER(a_comp_past_count, past_count, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_comp_stray_pol, stray_pol, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_comp_reserved, reserved_out && !error_o, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_comp_without_permission, (comps_o != '0) && !comp_allowed_i && !error_o,
                   clk_i, rst_ni)

endmodule
