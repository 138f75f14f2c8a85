// =============================================================================
// kz_rom_formal.sv : proof harness of a ROM collar
// =============================================================================

module kz_rom_formal
  import kz_pkg::*;
#(
    parameter int unsigned INDEX = 9
) (
    input logic                                        clk_i,
    input logic                                        record_en_i,
    input logic                                        transparent_i,
    input logic                                        flush_i,
    input logic                                        rom_i,
    input logic                                        start_i,
    input logic                                        read_i,
    input logic                                        raw_i,
    input logic     [             1:0]                 pol_i,
    input kz_bg_e                                      bg_i,
    input logic                                        row_i,
    input logic                                        col_i,
    input logic                                        first_i,
    input kz_pass_e                                    pass_i,
    input logic                                        pass_end_i,
    input logic     [KZ_PORTS_MAX-1:0][KZ_TDATA_W-1:0] rdata_i
);

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // A ROM reads port 0 only, never takes a companion and is never granted,
  // because it pushes no fail. Its row field is the plain word row.
  kz_collar #(
      .CFG      (KZ_PNR_CFG[INDEX]),
      .SIGNATURE(kz_rom_pkg::KZ_PNR_ROM_SIG[INDEX])
  ) u_collar (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .record_en_i   (record_en_i),
      .transparent_i (transparent_i),
      .flush_i       (flush_i),
      .grant_i       (1'b0),
      .rom_i         (rom_i),
      .start_i       (start_i),
      .read_i        (read_i),
      .read_port_i   (KZ_PORTS_MAX'(1)),
      .raw_i         (raw_i),
      .pol_i         (pol_i),
      .bg_i          (bg_i),
      .row_i         (row_i),
      .col_i         (col_i),
      .comp_read_i   (1'b0),
      .comp_port_i   ('0),
      .comp_pol_i    ('0),
      .comp_row_i    (1'b0),
      .comp_col_i    (1'b0),
      .first_i       (first_i),
      .pass_i        (pass_i),
      .pass_end_i    (pass_end_i),
      .row_addr_i    ('0),
      .rdata_i       (rdata_i),
      .fail_o        (),
      .comp_fail_o   (),
      .syndrome_o    (),
      .cmp_syndrome_o(),
      .cmp_row_o     (),
      .verdict_o     (),
      .base_o        (),
      .rom_tested_o  (),
      .rom_failed_o  (),
      .rom_sig_o     ()
  );

endmodule
