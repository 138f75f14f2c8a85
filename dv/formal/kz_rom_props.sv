// =============================================================================
// kz_rom_props.sv : ROM tested and failed bit properties of kz_collar
// =============================================================================

`include "kz_assert.svh"

module kz_rom_props
  import kz_pkg::*;
#(
    parameter kz_mem_cfg_t CFG = KZ_DEFAULT_CFG[0]
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of kz_collar
    input logic                    read_i,
    input logic                    pass_end_i,
    input logic                    rom_i,
    input logic                    start_i,
    input logic                    fail_o,
    input logic                    comp_fail_o,
    input logic                    verdict_o,
    input logic                    rom_tested_o,
    input logic                    rom_failed_o,
    input logic [KZ_ROM_SIG_W-1:0] rom_sig_o
);

  // verilog_format: off  Verible does not align localparam values
  localparam logic        ROM    = kz_is_rom(CFG);
  localparam int unsigned STAGES = KZ_CMP_CYCLE - 1 - KZ_AGEN_CYCLE;  // kz_agen to the compare
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // End markers and reads at the compare stage
  // ---------------------------------------------------------------------------
  logic [STAGES-1:0] marker_q;
  logic [STAGES-1:0] read_q;
  logic              at_end;
  logic              at_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_q <= '0;
      read_q   <= '0;
    end else begin
      marker_q <= {marker_q[STAGES-2:0], pass_end_i && rom_i};
      read_q   <= {read_q[STAGES-2:0], read_i && rom_i};
    end
  end

  assign at_end  = ROM && marker_q[STAGES-1] && !start_i;
  assign at_read = ROM && read_q[STAGES-1];

  // ---------------------------------------------------------------------------
  // Tested and failed bits
  // ---------------------------------------------------------------------------
  // Either bit rises only at the end marker and falls only at the acceptance
  // of a run with the ROM, which also clears the signature.
  `KZ_ASSERT(a_rom_tested_rise, !rom_tested_o || $past(rom_tested_o) || $past(at_end), clk_i,
             rst_ni)
  `KZ_ASSERT(a_rom_tested_fall, rom_tested_o || !$past(rom_tested_o) || $past(start_i), clk_i,
             rst_ni)
  `KZ_ASSERT(a_rom_failed_rise, !rom_failed_o || $past(rom_failed_o) || $past(at_end), clk_i,
             rst_ni)
  `KZ_ASSERT(a_rom_failed_fall, rom_failed_o || !$past(rom_failed_o) || $past(start_i), clk_i,
             rst_ni)
  `KZ_ASSERT(a_rom_end_tested, !$past(at_end) || rom_tested_o, clk_i, rst_ni)
  `KZ_ASSERT(a_rom_start_clears, !$past(start_i)
             || (!rom_tested_o && !rom_failed_o && (rom_sig_o == '0)), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_rom_failed_untested, rom_failed_o && !rom_tested_o, clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Verdict and signature
  // ---------------------------------------------------------------------------
  // The verdict follows a failing compare by one cycle, and the signature
  // moves only on a read of the ROM session or at the acceptance
  `KZ_ASSERT(a_rom_verdict_end, !ROM || !verdict_o || ($past(at_end) && rom_failed_o), clk_i,
             rst_ni)
  `KZ_ASSERT(a_rom_verdict_rise, !rom_failed_o || $past(rom_failed_o) || verdict_o, clk_i, rst_ni)
  `KZ_ASSERT(a_rom_sig_hold, (rom_sig_o == $past(rom_sig_o)) || $past(at_read) || $past(start_i),
             clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_rom_compare, ROM && (fail_o || comp_fail_o), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_ram_rom_bits, !ROM && (rom_tested_o || rom_failed_o || (rom_sig_o != '0)),
                   clk_i, rst_ni)

endmodule

bind kz_collar kz_rom_props #(
    .CFG(CFG)
) u_rom_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .read_i      (read_i),
    .pass_end_i  (pass_end_i),
    .rom_i       (rom_i),
    .start_i     (start_i),
    .fail_o      (fail_o),
    .comp_fail_o (comp_fail_o),
    .verdict_o   (verdict_o),
    .rom_tested_o(rom_tested_o),
    .rom_failed_o(rom_failed_o),
    .rom_sig_o   (rom_sig_o)
);
