// =============================================================================
// kz_rom_props.sv : ROM tested and failed bit properties of kz_collar
// =============================================================================

`include "kz_assert.svh"

module kz_rom_props
  import kz_pkg::*;
  import kz_misr_pkg::*;
#(
    parameter kz_mem_cfg_t                    CFG       = KZ_DEFAULT_CFG[0],
    parameter logic        [KZ_ROM_SIG_W-1:0] SIGNATURE = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of kz_collar
    input logic                                    read_i,
    input logic                                    pass_end_i,
    input logic                                    rom_i,
    input logic                                    start_i,
    // Port 0 only, up to the ROM width
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [KZ_PORTS_MAX-1:0][KZ_TDATA_W-1:0] rdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                    fail_o,
    input logic                                    comp_fail_o,
    input logic                                    verdict_o,
    input logic                                    rom_tested_o,
    input logic                                    rom_failed_o,
    input logic [KZ_ROM_SIG_W-1:0]                 rom_sig_o
);

  // verilog_format: off  Verible does not align localparam values
  localparam logic        ROM     = kz_is_rom(CFG);
  localparam int unsigned STAGES  = KZ_CMP_CYCLE - 1 - KZ_AGEN_CYCLE;  // kz_agen to the compare
  localparam int unsigned WIDTH   = 32'(CFG.width);
  localparam int unsigned LATENCY = 32'(CFG.read_latency);
  localparam int unsigned MISR_W  = (WIDTH > KZ_MISR_MIN_W) ? WIDTH : KZ_MISR_MIN_W;

  localparam logic [MISR_W-1:0] POLY     = MISR_W'(kz_misr_poly(MISR_W));
  localparam logic [MISR_W-1:0] EXPECTED = SIGNATURE[MISR_W-1:0];
  // verilog_format: on

  function automatic logic [MISR_W-1:0] misr_next(input logic [MISR_W-1:0] state,
                                                  input logic [WIDTH-1:0] word);
    return {state[MISR_W-2:0], 1'b0} ^ (state[MISR_W-1] ? POLY : '0) ^ MISR_W'(word);
  endfunction

  // ---------------------------------------------------------------------------
  // End markers, reads and read data at the compare stage
  // ---------------------------------------------------------------------------
  // Port 0 is the ROM's only port. Its data comes one cycle ahead of the
  // compare at read latency 1, so it is held here for one cycle.
  logic [STAGES-1:0] marker_q;
  logic [STAGES-1:0] read_q;
  logic [ WIDTH-1:0] early_word_q;
  logic [ WIDTH-1:0] word;
  logic [MISR_W-1:0] signature;
  logic [MISR_W-1:0] stepped;
  logic              at_end;
  logic              at_read;
  logic              mismatch;
  logic              end_failed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_q     <= '0;
      read_q       <= '0;
      early_word_q <= '0;
    end else begin
      marker_q     <= {marker_q[STAGES-2:0], pass_end_i && rom_i};
      read_q       <= {read_q[STAGES-2:0], read_i && rom_i};
      early_word_q <= rdata_i[0][WIDTH-1:0];
    end
  end

  assign word      = (LATENCY == 1) ? early_word_q : rdata_i[0][WIDTH-1:0];
  assign signature = rom_sig_o[MISR_W-1:0];
  assign at_end    = ROM && marker_q[STAGES-1] && !start_i;
  assign at_read   = ROM && read_q[STAGES-1];
  assign mismatch  = signature != EXPECTED;

  // Values that the end marker or a read gives the next cycle
  assign end_failed = rom_failed_o || mismatch;
  assign stepped    = misr_next(signature, word);

  // ---------------------------------------------------------------------------
  // Tested and failed bits
  // ---------------------------------------------------------------------------
  // Either bit rises only at the end marker and falls only at the acceptance
  // of a run with the ROM, which also clears the signature. At the end marker
  // the tested bit is set and the failed bit takes the signature compare.
  `KZ_ASSERT(a_rom_tested_rise, !rom_tested_o || $past(rom_tested_o) || $past(at_end), clk_i,
             rst_ni)
  `KZ_ASSERT(a_rom_tested_fall, rom_tested_o || !$past(rom_tested_o) || $past(start_i), clk_i,
             rst_ni)
  `KZ_ASSERT(a_rom_failed_rise, !rom_failed_o || $past(rom_failed_o) || $past(at_end), clk_i,
             rst_ni)
  `KZ_ASSERT(a_rom_failed_fall, rom_failed_o || !$past(rom_failed_o) || $past(start_i), clk_i,
             rst_ni)
  `KZ_ASSERT(a_rom_end_tested, !$past(at_end) || rom_tested_o, clk_i, rst_ni)
  `KZ_ASSERT(a_rom_end_failed, !$past(at_end) || (rom_failed_o == $past(end_failed)), clk_i, rst_ni)
  `KZ_ASSERT(a_rom_start_clears, !$past(start_i)
             || (!rom_tested_o && !rom_failed_o && (rom_sig_o == '0)), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_rom_failed_untested, rom_failed_o && !rom_tested_o, clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------
  // The verdict of a ROM is the failing compare at its end marker, one cycle
  // late
  `KZ_ASSERT(a_rom_verdict_end, !ROM || (verdict_o == $past(at_end && mismatch)), clk_i, rst_ni)
  `KZ_ASSERT(a_rom_verdict_rise, !rom_failed_o || $past(rom_failed_o) || verdict_o, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_rom_compare, ROM && (fail_o || comp_fail_o), clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Signature
  // ---------------------------------------------------------------------------
  // Every read of the ROM session steps the MISR with its word, and nothing
  // else moves it apart from the acceptance
  `KZ_ASSERT(a_rom_sig_hold, (rom_sig_o == $past(rom_sig_o)) || $past(at_read) || $past(start_i),
             clk_i, rst_ni)
  `KZ_ASSERT(a_rom_sig_step, !$past(at_read && !start_i) || (signature == $past(stepped)), clk_i,
             rst_ni)
  `KZ_ASSERT_NEVER(a_rom_sig_width, (rom_sig_o >> MISR_W) != '0, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_ram_rom_bits, !ROM && (rom_tested_o || rom_failed_o || (rom_sig_o != '0)),
                   clk_i, rst_ni)

endmodule

bind kz_collar kz_rom_props #(
    .CFG      (CFG),
    .SIGNATURE(SIGNATURE)
) u_rom_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .read_i      (read_i),
    .pass_end_i  (pass_end_i),
    .rom_i       (rom_i),
    .start_i     (start_i),
    .rdata_i     (rdata_i),
    .fail_o      (fail_o),
    .comp_fail_o (comp_fail_o),
    .verdict_o   (verdict_o),
    .rom_tested_o(rom_tested_o),
    .rom_failed_o(rom_failed_o),
    .rom_sig_o   (rom_sig_o)
);
