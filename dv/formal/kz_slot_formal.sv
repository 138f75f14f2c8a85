// =============================================================================
// kz_slot_formal.sv : proof harness of kz_slot
// =============================================================================

module kz_slot_formal
  import kz_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    input logic                                            clk_i,
    input kz_op_t                                          op_i,
    input kz_run_cfg_t                                     run_cfg_i,
    input logic                                            flush_i,
    input logic                                            grant_i,
    input logic                                            ready_i,
    input logic                                            owned_i,
    input logic                                            testing_i,
    input kz_sys_req_t                                     sys_req_i,
    input logic         [  KZ_TDATA_W-1:0]                 mem_rdata_i,
    input kz_sys_req_t  [KZ_PORTS_MAX-1:1]                 sys_port_req_i,
    input logic         [KZ_PORTS_MAX-1:1][KZ_TDATA_W-1:0] mem_port_rdata_i,
    input kz_bira_ctl_t                                    bira_ctl_i,
    input kz_repair_t                                      segment_i,
    input logic                                            wbr_serial_i,
    input logic                                            wbr_ring_i,
    input logic                                            wbr_access_i,
    input logic                                            wbr_si_i,
    input logic                                            wbr_shift_i,
    input logic                                            wbr_capture_in_i,
    input logic                                            wbr_capture_out_i
);

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // The boundary register runs on clk_i, as the clock mux selects outside
  // the serial instructions
  kz_slot #(
      .CFG  (KZ_DEFAULT_CFG[INDEX]),
      .INDEX(INDEX)
  ) u_slot (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .op_i             (op_i),
      .run_cfg_i        (run_cfg_i),
      .flush_i          (flush_i),
      .grant_i          (grant_i),
      .fail_o           (),
      .comp_fail_o      (),
      .syndrome_o       (),
      .verdict_o        (),
      .ready_i          (ready_i),
      .owned_i          (owned_i),
      .testing_i        (testing_i),
      .sys_req_i        (sys_req_i),
      .sys_rdata_o      (),
      .sys_port_req_i   (sys_port_req_i),
      .sys_port_rdata_o (),
      .lock_o           (),
      .mem_req_o        (),
      .mem_rdata_i      (mem_rdata_i),
      .mem_port_req_o   (),
      .mem_port_rdata_i (mem_port_rdata_i),
      .bira_ctl_i       (bira_ctl_i),
      .segment_i        (segment_i),
      .bira_sol_o       (),
      .rom_tested_o     (),
      .rom_failed_o     (),
      .rom_sig_o        (),
      .wbr_clk_i        (clk_i),
      .wbr_serial_i     (wbr_serial_i),
      .wbr_ring_i       (wbr_ring_i),
      .wbr_access_i     (wbr_access_i),
      .wbr_si_i         (wbr_si_i),
      .wbr_so_o         (),
      .wbr_shift_i      (wbr_shift_i),
      .wbr_capture_in_i (wbr_capture_in_i),
      .wbr_capture_out_i(wbr_capture_out_i),
      .ring_conflict_o  ()
  );

endmodule
