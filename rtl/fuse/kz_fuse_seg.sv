// =============================================================================
// kz_fuse_seg.sv : one repair segment of the chain
// =============================================================================

`include "kz_assert.svh"

module kz_fuse_seg
  import kz_pkg::*;
  import kz_fuse_pkg::*;
#(
    parameter kz_mem_cfg_t CFG = KZ_DEFAULT_CFG[1]
) (
    input logic clk_i,
    input logic rst_ni,

    // Chain
    input  logic shift_i,
    input  logic serial_i,
    output logic serial_o,

    // Capture and update
    input  logic       capture_i,
    input  kz_repair_t capture_value_i,
    input  logic       update_i,
    output kz_repair_t segment_o,
    output logic       pending_o
);

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned Width = kz_seg_width(CFG);
  localparam kz_seg_map_t Map   = kz_seg_map(CFG);
  // verilog_format: on

  logic       [Width-1:0] capture_bits;
  logic       [Width-1:0] shift_q;
  logic       [Width-1:0] update_q;
  kz_repair_t             clean;

  // Bits the memory lacks never enter the segment
  assign clean = kz_repair_clean(CFG, capture_value_i);

  for (genvar k = 0; k < Width; k++) begin : g_pack
    assign capture_bits[k] = clean[Map[k]];
  end

  // Shift stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q <= '0;
    end else if (capture_i) begin
      shift_q <= capture_bits;
    end else if (shift_i) begin
      shift_q <= {serial_i, shift_q[Width-1:1]};
    end
  end

  // Update stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q <= '0;
    end else if (update_i) begin
      update_q <= shift_q;
    end
  end

  always_comb begin
    segment_o = '0;
    for (int k = 0; k < int'(Width); k++) segment_o[Map[k]] = update_q[k];
  end

  assign serial_o  = shift_q[0];
  assign pending_o = (shift_q != update_q);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_INIT(a_width_fits, Width >= 2 && Width <= KZ_SEG_MAX)
  `KZ_ASSERT_NEVER(a_capture_and_shift, capture_i && shift_i, clk_i, rst_ni)
  `KZ_ASSERT(a_update_only, !$past(update_i) |-> $stable(update_q), clk_i, rst_ni)
  `KZ_ASSERT(a_segment_clean, segment_o == kz_repair_clean(CFG, segment_o), clk_i, rst_ni)

endmodule
