// =============================================================================
// kz_slot_ports_formal.sv : proof harness of the kz_slot port properties
// =============================================================================

`include "kz_assert.svh"

module kz_slot_ports_formal
  import kz_pkg::*;
#(
    parameter int unsigned KIND = 0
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

  // ---------------------------------------------------------------------------
  // Memories
  // ---------------------------------------------------------------------------
  // A two-port SRAM with a spare row and column, and a 2R2W register file
  //                                             log2 width mux lat Rs Cs wt scramble
  localparam kz_mem_cfg_t [1:0] KINDS = '{
      0: kz_ports(kz_mem(6, 8, 1, 1, 1, 1, 1, KZ_SCRAMBLE_SWAP), 2, 0, 0),
      1: kz_ports(kz_mem(6, 8, 0, 1, 0, 0, 1, KZ_SCRAMBLE_NONE), 0, 2, 2)
  };

  localparam int unsigned SETTLE = KZ_MEM_CYCLE - KZ_BUS_STAGES;

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The cells are shifted and captured only in the serial instructions, and
  // an access pulse follows the last shift or capture by several cycles, as
  // the wrapper serial port ensures.
  logic [SETTLE-1:0] testing_q;
  logic              moved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      testing_q <= '0;
      moved_q   <= 1'b0;
    end else begin
      testing_q <= {testing_q[SETTLE-2:0], testing_i};
      moved_q   <= wbr_shift_i || wbr_capture_in_i;
    end
  end

  `KZ_ASSUME(e_testing_owned, !testing_i || owned_i, clk_i, rst_ni)
  `KZ_ASSUME(e_serial_idle, !wbr_serial_i || (!testing_i && (testing_q == '0)), clk_i, rst_ni)
  `KZ_ASSUME(e_serial_cells,
             !(wbr_shift_i || wbr_capture_in_i || wbr_capture_out_i) || wbr_serial_i, clk_i, rst_ni)
  `KZ_ASSUME(e_access_settled, !wbr_access_i || !moved_q, clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Slot
  // ---------------------------------------------------------------------------
  // The boundary register runs on clk_i, which also covers ring test with
  // WRCK in step with clk_i
  kz_slot #(
      .CFG  (KINDS[KIND]),
      .INDEX(KIND)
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
