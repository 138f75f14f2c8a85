// =============================================================================
// kz_diag_record.sv : record assembly and 32-entry record FIFO
// =============================================================================

`include "kz_assert.svh"

module kz_diag_record
  import kz_pkg::*;
#(
    parameter kz_cluster_cfg_t MEM_CFG = KZ_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Address mapping of the run, only order and spare_region are used
    /* verilator lint_off UNUSEDSIGNAL */
    input kz_run_cfg_t run_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Grant register of the pending-op queue
    input logic                       grant_valid_i,
    input logic    [KZ_MEM_IDX_W-1:0] grant_mem_i,
    input logic                       grant_comp_i,
    input kz_ctx_t                    grant_ctx_i,

    // Granted syndrome, KZ_GRANT_LAT cycles after the grant
    input logic [KZ_TDATA_W-1:0] syndrome_i,

    // FIFO head
    output logic       rec_valid_o,
    output kz_record_t rec_o,
    input  logic       rec_pop_i,

    output logic [KZ_FIFO_CNT_W-1:0] record_count_o,
    output logic                     busy_o
);

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned FIFO_PTR_W = $clog2(KZ_FIFO_DEPTH);
  localparam int unsigned PASSES     = 1 << KZ_PORT_PASS_W;
  localparam int unsigned INFO_W     = KZ_RECORD_W - KZ_TDATA_W;
  // Stage 1 holds the grant context, later stages the finished address
  localparam int unsigned ADDR_STAGE = 1;
  // verilog_format: on

  `KZ_ASSERT_INIT(a_grant_lat, KZ_GRANT_LAT > ADDR_STAGE + 1)

  typedef logic [KZ_NUM_MEMS-1:0][PASSES-1:0][KZ_PORT_W-1:0] port_table_t;

  // Port of a primary read and of a companion, by memory and port pass
  function automatic port_table_t port_table(input kz_cluster_cfg_t cfg, input logic companion);
    port_table_t ports;
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      for (int unsigned p = 0; p < PASSES; p++) begin
        ports[m][p] = companion ? kz_pass_comp_port(cfg[m], p) : kz_pass_read_port(cfg[m], p);
      end
    end
    return ports;
  endfunction

  // verilog_format: off  Verible does not align localparam values
  localparam port_table_t READ_PORTS = port_table(MEM_CFG, 1'b0);
  localparam port_table_t COMP_PORTS = port_table(MEM_CFG, 1'b1);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Grant context line
  // ---------------------------------------------------------------------------
  logic                       ctx_valid_q;
  logic    [KZ_MEM_IDX_W-1:0] ctx_mem_q;
  logic                       ctx_comp_q;
  kz_ctx_t                    ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q <= 1'b0;
    end else begin
      ctx_valid_q <= grant_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ctx_mem_q  <= grant_mem_i;
    ctx_comp_q <= grant_comp_i;
    ctx_q      <= grant_ctx_i;
  end

  // Step read
  // A next companion reads the step that the element visits after this one.
  // The sequencer issues none at the last step of a memory, so the increment
  // never leaves the memory's visited range.
  logic [KZ_STEP_W-1:0] read_step;

  assign read_step = (ctx_comp_q && (ctx_q.comp == KZ_COMP_NEXT)) ? ctx_q.step + 1'b1 : ctx_q.step;

  // Per-memory logical addresses
  // Each term is fixed wiring for its memory's constant geometry, so only the
  // final 16-way select is real logic.
  logic [KZ_NUM_MEMS-1:0][KZ_ADDR_W-1:0] mem_addr;

  always_comb begin
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      mem_addr[m] = kz_logical_addr(MEM_CFG[m], run_cfg_i.spare_region, run_cfg_i.order, ctx_q.down,
                                    read_step);
    end
  end

  kz_record_t fields;

  always_comb begin
    fields           = '0;
    fields.companion = ctx_comp_q;
    fields.port      = ctx_comp_q ? COMP_PORTS[ctx_mem_q][ctx_q.port_pass]
                                  : READ_PORTS[ctx_mem_q][ctx_q.port_pass];
    fields.addr      = mem_addr[ctx_mem_q];
    fields.uop       = ctx_q.uop;
    fields.op_idx    = ctx_q.op_idx;
    fields.elem      = ctx_q.elem;
    fields.bg        = ctx_q.bg;
    fields.session   = ctx_q.session;
    fields.mem       = ctx_mem_q;
  end

  localparam int unsigned LINE_LEN = KZ_GRANT_LAT - ADDR_STAGE;

  logic       [LINE_LEN-1:0] line_valid_q;
  kz_record_t [LINE_LEN-1:0] line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= '0;
    end else begin
      line_valid_q <= {line_valid_q[LINE_LEN-2:0], ctx_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    line_q <= {line_q[LINE_LEN-2:0], fields};
  end

  // ---------------------------------------------------------------------------
  // Record FIFO
  // ---------------------------------------------------------------------------
  // The record is stored in two arrays, syndrome and the other fields, to keep
  // each array within the flop-array size of kz_ram_1r1w.
  logic       [   FIFO_PTR_W-1:0] wr_ptr_q;
  logic       [   FIFO_PTR_W-1:0] rd_ptr_q;
  logic       [KZ_FIFO_CNT_W-1:0] count_q;
  logic       [     KZ_SEQ_W-1:0] seq_q;
  logic                           write;
  logic                           pop;
  kz_record_t                     wdata;
  logic       [   KZ_TDATA_W-1:0] rdata_syndrome;
  logic       [       INFO_W-1:0] rdata_info;

  assign write = line_valid_q[LINE_LEN-1];
  assign pop   = rec_pop_i && (count_q != '0);

  always_comb begin
    wdata          = line_q[LINE_LEN-1];
    wdata.syndrome = syndrome_i;
    wdata.seq      = seq_q;
  end

  kz_ram_1r1w #(
      .WIDTH(KZ_TDATA_W),
      .DEPTH(KZ_FIFO_DEPTH)
  ) u_fifo_syndrome (
      .clk_i  (clk_i),
      .we_i   (write),
      .waddr_i(wr_ptr_q),
      .wdata_i(wdata.syndrome),
      .raddr_i(rd_ptr_q),
      .rdata_o(rdata_syndrome)
  );

  kz_ram_1r1w #(
      .WIDTH(INFO_W),
      .DEPTH(KZ_FIFO_DEPTH)
  ) u_fifo_info (
      .clk_i  (clk_i),
      .we_i   (write),
      .waddr_i(wr_ptr_q),
      .wdata_i(wdata[INFO_W-1:0]),
      .raddr_i(rd_ptr_q),
      .rdata_o(rdata_info)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      seq_q    <= '0;
    end else begin
      if (write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
        seq_q    <= seq_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + KZ_FIFO_CNT_W'(write) - KZ_FIFO_CNT_W'(pop);
    end
  end

  assign rec_valid_o    = count_q != '0;
  assign rec_o          = kz_record_t'({rdata_syndrome, rdata_info});
  assign record_count_o = count_q;
  assign busy_o         = ctx_valid_q || (line_valid_q != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  typedef logic [KZ_NUM_MEMS-1:0][KZ_STEP_W-1:0] step_masks_t;

  function automatic step_masks_t main_step_masks(input kz_cluster_cfg_t cfg);
    step_masks_t masks;
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      masks[m] = KZ_STEP_W'((32'd1 << kz_visit_log2(cfg[m], 1'b0)) - 32'd1);
    end
    return masks;
  endfunction

  localparam step_masks_t MAIN_STEP_MASKS = main_step_masks(MEM_CFG);

  logic companion_line;

  assign companion_line = ctx_valid_q && ctx_comp_q;

  `KZ_ASSERT_NEVER(a_comp_kind, companion_line && !(ctx_q.comp inside {KZ_COMP_NEXT, KZ_COMP_SAME}),
                   clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_comp_step_range,
                   companion_line && ((read_step & ~MAIN_STEP_MASKS[ctx_mem_q]) != '0), clk_i,
                   rst_ni)
  `KZ_ASSERT_NEVER(a_write_full, write && (count_q == KZ_FIFO_CNT_W'(KZ_FIFO_DEPTH)), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_pop_empty, rec_pop_i && (count_q == '0), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_syndrome_stray, !write && (syndrome_i != '0), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_syndrome_missing, write && (syndrome_i == '0), clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(a_rec_valid_known, rec_valid_o, clk_i, rst_ni)

endmodule
