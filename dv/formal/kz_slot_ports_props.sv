// =============================================================================
// kz_slot_ports_props.sv : port conflict properties of kz_slot
// =============================================================================

`include "kz_assert.svh"

module kz_slot_ports_props
  import kz_pkg::*;
#(
    parameter kz_mem_cfg_t CFG = KZ_DEFAULT_CFG[0]
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of kz_slot
    input logic                                lock_o,
    input kz_mem_req_t                         mem_req_o,
    input kz_mem_port_req_t [KZ_PORTS_MAX-1:1] mem_port_req_o
);

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned PORTS      = 32'(CFG.rw_ports) + 32'(CFG.w_ports) + 32'(CFG.r_ports);
  localparam logic        SPARE_ROWS = CFG.spare_rows != '0;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Pins of every port
  // ---------------------------------------------------------------------------
  logic [KZ_PORTS_MAX-1:0]                ce;
  logic [KZ_PORTS_MAX-1:0]                we;
  logic [KZ_PORTS_MAX-1:0][KZ_ADDR_W-1:0] addr;
  logic [KZ_PORTS_MAX-1:0]                spare_row;
  logic                                   clash;

  always_comb begin
    ce[0]        = mem_req_o.ce;
    we[0]        = mem_req_o.we;
    addr[0]      = mem_req_o.addr;
    spare_row[0] = mem_req_o.spare_row;
    for (int unsigned p = 1; p < KZ_PORTS_MAX; p++) begin
      ce[p]        = mem_port_req_o[p].ce;
      we[p]        = mem_port_req_o[p].we;
      addr[p]      = mem_port_req_o[p].addr;
      spare_row[p] = mem_port_req_o[p].spare_row;
    end

    // A write through one port and any access through another to one word
    clash = 1'b0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned q = 0; q < PORTS; q++) begin
        if ((p != q) && ce[p] && we[p] && ce[q] && (addr[p] == addr[q])
            && (!SPARE_ROWS || (spare_row[p] == spare_row[q]))) begin
          clash = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The slot drives the pins whenever it locks the memory out of function
  `KZ_ASSERT_NEVER(a_no_clash, lock_o && clash, clk_i, rst_ni)

endmodule

bind kz_slot kz_slot_ports_props #(
    .CFG(CFG)
) u_ports_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lock_o        (lock_o),
    .mem_req_o     (mem_req_o),
    .mem_port_req_o(mem_port_req_o)
);
