// =============================================================================
// kz_diag.sv : fail aggregation, credit and record FIFO
// =============================================================================

`include "kz_assert.svh"

module kz_diag
  import kz_pkg::*;
#(
    parameter kz_cluster_cfg_t MEM_CFG = KZ_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Run control
    input logic                         start_i,
    input logic                         session_start_i,
    input logic                         abort_i,
    input kz_run_cfg_t                  run_cfg_i,
    input kz_stop_e                     stop_mode_i,
    input logic        [KZ_COUNT_W-1:0] stop_count_i,

    // Sequencer
    input  kz_op_t  op_i,
    input  kz_ctx_t ctx_i,
    input  logic    seq_pausing_i,
    input  logic    seq_frozen_i,
    output logic    credit_o,
    output logic    stop_o,

    // Bus
    output logic                    grant_valid_o,
    output logic [KZ_MEM_IDX_W-1:0] grant_mem_o,
    input  logic [ KZ_NUM_MEMS-1:0] fail_i,
    input  logic [ KZ_NUM_MEMS-1:0] comp_fail_i,
    input  logic [  KZ_TDATA_W-1:0] syndrome_i,
    input  logic [ KZ_NUM_MEMS-1:0] verdict_i,

    // Scheduler
    output logic idle_o,

    // Record drain
    output logic       rec_valid_o,
    output kz_record_t rec_o,
    input  logic       rec_pop_i,

    output kz_diag_status_t status_o
);

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned            TRACK_W  = KZ_PENDING_CNT_W + 1;
  localparam logic [KZ_NUM_MEMS-1:0] ROM_MEMS = kz_rom_mask(MEM_CFG);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Fail intake
  // ---------------------------------------------------------------------------
  logic                                           push_valid;
  kz_ctx_t                                        push_ctx;
  logic    [     KZ_NUM_MEMS-1:0]                 push_bits;
  logic    [     KZ_NUM_MEMS-1:0]                 push_comp_bits;
  logic    [KZ_PENDING_CNT_W-1:0]                 reads_in_flight;
  logic                                           rom_reads;
  kz_ctx_t                                        stop_point;
  logic    [     KZ_NUM_MEMS-1:0][KZ_COUNT_W-1:0] fail_count;
  logic    [     KZ_NUM_MEMS-1:0]                 fail_mask;
  logic                                           saturated;
  logic    [      KZ_CYCLE_W-1:0]                 frozen_cycles;
  logic    [      KZ_CYCLE_W-1:0]                 pause_cycles;

  kz_diag_intake #(
      .MEM_CFG(MEM_CFG)
  ) u_intake (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start_i),
      .rom_i            (run_cfg_i.rom),
      .stop_mode_i      (stop_mode_i),
      .stop_count_i     (stop_count_i),
      .op_i             (op_i),
      .ctx_i            (ctx_i),
      .seq_pausing_i    (seq_pausing_i),
      .seq_frozen_i     (seq_frozen_i),
      .fail_i           (fail_i),
      .comp_fail_i      (comp_fail_i),
      .verdict_i        (verdict_i),
      .push_valid_o     (push_valid),
      .push_ctx_o       (push_ctx),
      .push_bits_o      (push_bits),
      .push_comp_bits_o (push_comp_bits),
      .reads_in_flight_o(reads_in_flight),
      .rom_reads_o      (rom_reads),
      .stop_o           (stop_o),
      .stop_point_o     (stop_point),
      .fail_count_o     (fail_count),
      .fail_mask_o      (fail_mask),
      .saturated_o      (saturated),
      .frozen_cycles_o  (frozen_cycles),
      .pause_cycles_o   (pause_cycles)
  );

  // ---------------------------------------------------------------------------
  // Pending-op queue
  // ---------------------------------------------------------------------------
  logic                           fifo_pop;
  logic                           grant_comp;
  kz_ctx_t                        grant_ctx;
  logic    [KZ_PENDING_CNT_W-1:0] pending_count;

  assign fifo_pop = rec_pop_i && rec_valid_o;

  kz_diag_queue u_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .session_start_i (session_start_i),
      .abort_i         (abort_i),
      .record_en_i     (run_cfg_i.record_en),
      .push_valid_i    (push_valid),
      .push_ctx_i      (push_ctx),
      .push_bits_i     (push_bits),
      .push_comp_bits_i(push_comp_bits),
      .fifo_pop_i      (fifo_pop),
      .grant_valid_o   (grant_valid_o),
      .grant_mem_o     (grant_mem_o),
      .grant_comp_o    (grant_comp),
      .grant_ctx_o     (grant_ctx),
      .pending_count_o (pending_count)
  );

  // ---------------------------------------------------------------------------
  // Record FIFO
  // ---------------------------------------------------------------------------
  logic [KZ_FIFO_CNT_W-1:0] record_count;
  logic                     record_busy;

  kz_diag_record #(
      .MEM_CFG(MEM_CFG)
  ) u_record (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .run_cfg_i     (run_cfg_i),
      .grant_valid_i (grant_valid_o),
      .grant_mem_i   (grant_mem_o),
      .grant_comp_i  (grant_comp),
      .grant_ctx_i   (grant_ctx),
      .syndrome_i    (syndrome_i),
      .rec_valid_o   (rec_valid_o),
      .rec_o         (rec_o),
      .rec_pop_i     (rec_pop_i),
      .record_count_o(record_count),
      .busy_o        (record_busy)
  );

  // ---------------------------------------------------------------------------
  // Read credit
  // ---------------------------------------------------------------------------
  // A read here is any op with a read or a companion field, because a write
  // with a companion can fail too. tracked = reads in flight + pending
  // entries, and it grows by at most the read in op_i per cycle. credit_q in
  // cycle t+1 admits a read that shows in op_i in cycle t+2, and a read
  // admitted by credit_q in cycle t may still show in t+1. Hence
  //   tracked(t+3) <= tracked_q(t) + read(t) + credit_q(t) + 1 <= Q.
  // A fail-free march holds KZ_FAIL_LAT = 10 reads in flight, so the sum is
  // 12 and credit stays high, leaving 4 entries of headroom for failing ops.
  // Collar fail buffers are bounded by the same count, twice over where a
  // memory has two readers. A retired entry pops its last buffer 3 cycles
  // after retiring, before any read admitted later can push (9 cycles after
  // its credit), so retired entries need no credit. A pass end is tracked
  // like a read until its verdict has arrived. The reads of a ROM session
  // take no credit, because they can never fail.
  logic               read_issued;
  logic [TRACK_W-1:0] tracked;
  logic [TRACK_W-1:0] credit_load;
  logic               credit_q;

  assign read_issued = (op_i.valid && !run_cfg_i.rom &&
                        (!op_i.write || (op_i.comp != KZ_COMP_NONE))) || op_i.pass_end;
  assign tracked     = TRACK_W'(reads_in_flight) + TRACK_W'(pending_count);
  assign credit_load = tracked + TRACK_W'(read_issued) + TRACK_W'(credit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= 1'b1;
    end else begin
      credit_q <= !run_cfg_i.record_en || (credit_load < TRACK_W'(KZ_PENDING_DEPTH));
    end
  end

  assign credit_o = credit_q;

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------
  // After abort_i the queue is empty one cycle later and the last grant has
  // written its record six cycles later, so the last read sets the bound.
  // With no op issued after the abort cycle, idle_o is high no later than
  // KZ_FAIL_LAT + 1 = 11 cycles after it. The same bound follows a pass end,
  // whose verdicts have then set fail_mask. The reads of a ROM session hold
  // idle_o low while in flight, although they take no credit.
  assign idle_o   = (tracked == '0) && !grant_valid_o && !record_busy && !read_issued &&
                    !rom_reads && !(run_cfg_i.rom && op_i.valid);

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  always_comb begin
    status_o               = '0;
    status_o.fail_count    = fail_count;
    status_o.fail_mask     = fail_mask;
    status_o.frozen_cycles = frozen_cycles;
    status_o.pause_cycles  = pause_cycles;
    status_o.stop_point    = stop_point;
    status_o.record_count  = record_count;
    status_o.stopped       = stop_o;
    status_o.frozen        = seq_frozen_i;
    status_o.saturated     = saturated;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The end marker of a ROM session is issued without credit, also behind a
  // full queue of RAM fails, so it may take one entry over the bound.
  logic [KZ_FAIL_LAT-1:0] rom_marker_q;
  logic                   rom_marker;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rom_marker_q <= '0;
    end else begin
      rom_marker_q <= {rom_marker_q[KZ_FAIL_LAT-2:0], op_i.pass_end && run_cfg_i.rom};
    end
  end

  assign rom_marker = (rom_marker_q != '0) || (op_i.pass_end && run_cfg_i.rom);

  `KZ_ASSERT_NEVER(a_pending_flight, tracked > TRACK_W'(KZ_PENDING_DEPTH) + TRACK_W'(rom_marker),
                   clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_read_without_credit,
                   run_cfg_i.record_en && !run_cfg_i.rom && read_issued && !$past(credit_q), clk_i,
                   rst_ni)
  `KZ_ASSERT_KNOWN(a_credit_known, credit_o, clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(a_idle_known, idle_o, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_rom_grant, grant_valid_o && ROM_MEMS[grant_mem_o], clk_i, rst_ni)
  `KZ_ASSUME(e_rom_read_only, !(run_cfg_i.rom && op_i.valid && op_i.write), clk_i, rst_ni)
  `KZ_ASSUME(e_rom_marker_alone, !(run_cfg_i.rom && op_i.valid && op_i.pass_end), clk_i, rst_ni)

endmodule
