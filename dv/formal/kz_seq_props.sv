// =============================================================================
// kz_seq_props.sv : op stream properties of kz_seq
// =============================================================================

`include "kz_assert.svh"

module kz_seq_props
  import kz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ports of kz_seq
    input logic start_i,
    input logic abort_i,
    input logic abort_now_i,
    input logic stop_i,
    input logic credit_i,
    input logic done_o,
    input logic frozen_o,
    input logic program_error_o,
    input logic abort_pending_o,

    // Fields of op_o
    input logic     op_valid,
    input logic     op_write,
    input logic     op_first,
    input logic     op_pass_end,
    input kz_comp_e op_comp,

    // Run setup
    input logic                         run,
    input logic                         rom,
    input logic                         transparent,
    input kz_pass_e                     pass,
    input logic     [     KZ_ALG_W-1:0] alg,
    input logic     [              2:0] bg_above_solid,
    input logic     [KZ_UCODE_ADDR_W:0] pc,
    input logic                         comp_allowed,

    // Slot and candidate
    input logic                                slot_valid,
    input logic                                slot_elem,
    input kz_uop_t       [KZ_OPS_PER_ELEM-1:0] slot_ops,
    input kz_comp_word_t                       slot_comps,
    input logic          [    KZ_OP_IDX_W-1:0] slot_last_idx,
    input logic                                cand_valid,
    input logic                                cand_write,
    input kz_comp_e                            cand_comp,
    input logic          [    KZ_OP_IDX_W-1:0] cand_idx,
    input logic                                cand_last_op,
    input kz_uop_t       [KZ_OPS_PER_ELEM-1:0] elem_ops,
    input kz_comp_word_t                       elem_comps,
    input logic          [    KZ_OP_IDX_W-1:0] elem_last_idx
);

  localparam logic [KZ_OP_IDX_W-1:0] MAX_OP_IDX = KZ_OP_IDX_W'(KZ_OPS_PER_ELEM - 1);

  logic predict;
  logic test_pass;
  logic slot_write;
  logic elem_write;
  logic ended_q;
  logic at_once_q;
  logic credit_q;
  logic error_seen_q;
  logic slot_same_write;
  logic elem_same_write;
  logic slot_comp;
  logic elem_comp;

  assign predict   = transparent && (pass == KZ_PASS_PREDICT);
  assign test_pass = transparent && (pass == KZ_PASS_TEST);

  always_comb begin
    slot_write      = 1'b0;
    elem_write      = 1'b0;
    slot_same_write = 1'b0;
    elem_same_write = 1'b0;
    slot_comp       = 1'b0;
    elem_comp       = 1'b0;
    for (int op = 0; op < KZ_OPS_PER_ELEM; op++) begin
      slot_write |= slot_ops[op].write;
      elem_write |= elem_ops[op].write;
      slot_same_write |= slot_ops[op].write && (slot_comps[op].kind == KZ_COMP_SAME);
      elem_same_write |= elem_ops[op].write && (elem_comps[op].kind == KZ_COMP_SAME);
      slot_comp |= (slot_comps[op].kind != KZ_COMP_NONE);
      elem_comp |= (elem_comps[op].kind != KZ_COMP_NONE);
    end
  end

  // ---------------------------------------------------------------------------
  // Run history
  // ---------------------------------------------------------------------------
  // ended_q marks a run that met an abort or a stop, at_once_q the cycle after
  // a request that ends issue at once, and error_seen_q a run ended by a
  // program error, up to the next start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q      <= 1'b0;
      at_once_q    <= 1'b0;
      credit_q     <= 1'b0;
      error_seen_q <= 1'b0;
    end else begin
      if (start_i && !run) begin
        ended_q <= 1'b0;
      end else if (run && (abort_i || abort_now_i || stop_i)) begin
        ended_q <= 1'b1;
      end
      at_once_q <= run && (abort_now_i || stop_i || (abort_i && !test_pass));
      credit_q  <= credit_i;

      if (start_i && !run) begin
        error_seen_q <= 1'b0;
      end else if (program_error_o) begin
        error_seen_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Op stream
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_NEVER(a_predict_write, op_valid && op_write && predict, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_pass_end_valid, op_pass_end && op_valid, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_first_write, op_first && op_write, clk_i, rst_ni)
  `KZ_ASSERT(a_pass_end_done, !op_pass_end || (done_o && (transparent || rom)), clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // ROM sessions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_NEVER(a_rom_write, op_valid && rom && (op_write || (op_comp != KZ_COMP_NONE)), clk_i,
                   rst_ni)
  `KZ_ASSERT_NEVER(a_rom_frozen, frozen_o && rom, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_rom_pending, abort_pending_o && rom, clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Companions and program error
  // ---------------------------------------------------------------------------
  `KZ_ASSERT(a_comp_credit, !(op_valid && op_comp != KZ_COMP_NONE) || credit_q, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_same_write, op_valid && op_write && op_comp == KZ_COMP_SAME, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_comp_allowed, op_valid && op_comp != KZ_COMP_NONE && !comp_allowed, clk_i,
                   rst_ni)
  `KZ_ASSERT_NEVER(a_error_op, program_error_o && op_valid, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_error_after, error_seen_q && op_valid, clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_NEVER(a_pass_end_aborted, op_pass_end && ended_q, clk_i, rst_ni)
  `KZ_ASSERT(a_at_once, !at_once_q || (done_o && !op_valid), clk_i, rst_ni)
  `KZ_ASSERT(a_pending_test, !abort_pending_o || (test_pass && run), clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Induction strengthening
  // ---------------------------------------------------------------------------
  // The ROM is read only from entry 1 of a transparent algorithm, and the
  // prediction slot, element and candidate hold reads alone. The op index
  // stays inside the element, so the candidate never reads past the op list.
  `KZ_ASSERT(i_op_in_run, !op_valid || run, clk_i, rst_ni)
  `KZ_ASSERT(i_slot_count, !(slot_valid && slot_elem) || (slot_last_idx <= MAX_OP_IDX), clk_i,
             rst_ni)
  `KZ_ASSERT(i_elem_count, !cand_valid || (elem_last_idx <= MAX_OP_IDX), clk_i, rst_ni)
  `KZ_ASSERT(i_cand_index, !cand_valid || (cand_idx <= elem_last_idx), clk_i, rst_ni)
  `KZ_ASSERT(i_cand_last, !cand_valid || (cand_last_op == (cand_idx == elem_last_idx)), clk_i,
             rst_ni)
  `KZ_ASSERT(i_transparent_alg, !transparent || (alg inside {4'd1, 4'd2, 4'd3, 4'd4}), clk_i,
             rst_ni)
  `KZ_ASSERT(i_transparent_solid, !transparent || (bg_above_solid == '0), clk_i, rst_ni)
  `KZ_ASSERT(i_transparent_pc, !transparent || (pc != '0), clk_i, rst_ni)
  `KZ_ASSERT(i_slot_reads, !(slot_valid && predict) || !slot_write, clk_i, rst_ni)
  `KZ_ASSERT(i_elem_reads, !(cand_valid && predict) || (!elem_write && !cand_write), clk_i, rst_ni)
  `KZ_ASSERT(i_slot_head, !(slot_valid && slot_elem && transparent) || !slot_ops[0].write, clk_i,
             rst_ni)
  `KZ_ASSERT(i_elem_head, !(cand_valid && transparent) || !elem_ops[0].write, clk_i, rst_ni)
  `KZ_ASSERT(i_cand_head, !(cand_valid && transparent && cand_idx == '0) || !cand_write, clk_i,
             rst_ni)
  `KZ_ASSERT(i_ended_pending, !(run && ended_q) || abort_pending_o, clk_i, rst_ni)

  // A ROM session is never transparent and holds no write or companion
  `KZ_ASSERT(i_rom_normal, !rom || !transparent, clk_i, rst_ni)
  `KZ_ASSERT(i_rom_slot, !(rom && slot_valid && slot_elem) || !slot_write && !slot_comp, clk_i,
             rst_ni)
  `KZ_ASSERT(
      i_rom_elem,
      !(rom && cand_valid) || !elem_write && !elem_comp && !cand_write && (cand_comp == KZ_COMP_NONE),
      clk_i, rst_ni)

  // Slot, element and candidate never hold a SAME companion beside a write,
  // nor any companion in a run that does not allow them. A program error ends
  // the run, and no run follows before the next start.
  `KZ_ASSERT(i_slot_same, !(slot_valid && slot_elem) || !slot_same_write, clk_i, rst_ni)
  `KZ_ASSERT(i_elem_same,
             !cand_valid || (!elem_same_write && !(cand_write && cand_comp == KZ_COMP_SAME)),
             clk_i, rst_ni)
  `KZ_ASSERT(i_slot_allowed, !(slot_valid && slot_elem && !comp_allowed) || !slot_comp, clk_i,
             rst_ni)
  `KZ_ASSERT(i_elem_allowed,
             !(cand_valid && !comp_allowed) || (!elem_comp && cand_comp == KZ_COMP_NONE), clk_i,
             rst_ni)
  `KZ_ASSERT(i_error_done, !program_error_o || (done_o && !run), clk_i, rst_ni)
  `KZ_ASSERT(i_error_seen, !error_seen_q || !run, clk_i, rst_ni)

endmodule

bind kz_seq kz_seq_props u_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (start_i),
    .abort_i        (abort_i),
    .abort_now_i    (abort_now_i),
    .stop_i         (stop_i),
    .credit_i       (credit_i),
    .done_o         (done_o),
    .frozen_o       (frozen_o),
    .program_error_o(program_error_o),
    .abort_pending_o(abort_pending_o),
    .op_valid       (op_o.valid),
    .op_write       (op_o.write),
    .op_first       (op_o.first),
    .op_pass_end    (op_o.pass_end),
    .op_comp        (op_o.comp),
    .run            (run_q),
    .rom            (rom_q),
    .transparent    (transparent_q),
    .pass           (pass_q),
    .alg            (alg_q),
    .bg_above_solid (bg_set_q[3:1]),
    .pc             (pc_q),
    .comp_allowed   (comp_allowed_q),
    .slot_valid     (slot_valid_q),
    .slot_elem      (slot_kind_q == SLOT_ELEM),
    .slot_ops       (slot_ops_q),
    .slot_comps     (slot_comps_q),
    .slot_last_idx  (slot_last_idx_q),
    .cand_valid     (cand_valid_q),
    .cand_write     (cand_uop_q.write),
    .cand_comp      (cand_comp_q.kind),
    .cand_idx       (cand_idx_q),
    .cand_last_op   (cand_last_op_q),
    .elem_ops       (elem_ops_q),
    .elem_comps     (elem_comps_q),
    .elem_last_idx  (elem_last_idx_q)
);
