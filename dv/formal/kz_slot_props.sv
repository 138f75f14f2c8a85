// =============================================================================
// kz_slot_props.sv : memory pin properties of kz_slot
// =============================================================================

`include "kz_assert.svh"

module kz_slot_props
  import kz_pkg::*;
#(
    parameter kz_mem_cfg_t CFG = KZ_DEFAULT_CFG[0]
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of kz_slot
    input logic        ready_i,
    input logic        owned_i,
    input logic        testing_i,
    input logic        wbr_serial_i,
    input kz_sys_req_t sys_req_i,
    input logic        lock_o,
    input kz_mem_req_t mem_req_o
);

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned SETTLE    = KZ_MEM_CYCLE - KZ_BUS_STAGES;  // testing_i to the pins
  localparam int unsigned WIDTH     = 32'(CFG.width);
  localparam int unsigned ADDR_BITS = 32'(CFG.depth_log2);
  localparam logic        ROM       = kz_is_rom(CFG);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Functional request at the pins
  // ---------------------------------------------------------------------------
  kz_mem_req_t expected;

  always_comb begin
    expected    = '0;
    expected.ce = sys_req_i.ce;
    for (int unsigned i = 0; i < ADDR_BITS; i++) begin
      expected.addr[i] = sys_req_i.addr[i];
    end
    if (!ROM) begin
      expected.we = sys_req_i.we;
      for (int unsigned b = 0; b < WIDTH; b++) begin
        expected.wdata[b] = sys_req_i.wdata[b];
        expected.wmask[b] = sys_req_i.wmask[b];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ownership and session history
  // ---------------------------------------------------------------------------
  logic [SETTLE-1:0] owned_q;
  logic [SETTLE-1:0] testing_q;
  logic              released;
  logic              idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q   <= '0;
      testing_q <= '0;
    end else begin
      owned_q   <= {owned_q[SETTLE-2:0], owned_i};
      testing_q <= {testing_q[SETTLE-2:0], testing_i};
    end
  end

  assign released = ready_i && !wbr_serial_i && !owned_i && (owned_q == '0);
  assign idle     = ready_i && !wbr_serial_i && !testing_i && (testing_q == '0);

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  `KZ_ASSUME(e_testing_owned, !testing_i || owned_i, clk_i, rst_ni)
  `KZ_ASSUME(e_serial_idle, !wbr_serial_i || (!testing_i && (testing_q == '0)), clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Pins
  // ---------------------------------------------------------------------------
  // A memory is functional at most SETTLE cycles after its release
  `KZ_ASSERT(a_unowned_pins, !released || (mem_req_o == expected), clk_i, rst_ni)
  `KZ_ASSERT(a_unowned_unlocked, !released || !lock_o, clk_i, rst_ni)
  `KZ_ASSERT(a_owned_quiet, !(idle && owned_i) || (!mem_req_o.ce && !mem_req_o.we), clk_i, rst_ni)
  `KZ_ASSERT(
      a_test_ce_owned,
      !((mem_req_o.ce || mem_req_o.we) && lock_o) || owned_i || (owned_q != '0) || wbr_serial_i,
      clk_i, rst_ni)

endmodule

bind kz_slot kz_slot_props #(
    .CFG(CFG)
) u_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ready_i     (ready_i),
    .owned_i     (owned_i),
    .testing_i   (testing_i),
    .wbr_serial_i(wbr_serial_i),
    .sys_req_i   (sys_req_i),
    .lock_o      (lock_o),
    .mem_req_o   (mem_req_o)
);
