// =============================================================================
// kz_seq.sv : microcoded march sequencer
// =============================================================================

module kz_seq
  import kz_pkg::*;
#(
    localparam int unsigned BG_SET_W = $bits(kz_bg_set_e)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           start_i,
    input  logic     [       KZ_ALG_W-1:0] alg_i,
    input  logic     [       BG_SET_W-1:0] bg_set_i,
    input  logic     [     KZ_PAUSE_W-1:0] pause_cycles_i,
    input  logic     [      KZ_LOG2_W-1:0] depth_log2_i,
    input  logic     [   KZ_SESSION_W-1:0] session_i,
    input  logic     [ KZ_PORT_PASS_W-1:0] port_pass_i,
    input  logic                           rom_i,
    input  logic                           transparent_i,
    input  kz_pass_e                       pass_i,
    input  logic                           comp_allowed_i,
    input  logic                           abort_i,
    input  logic                           abort_now_i,
    input  logic                           stop_i,
    input  logic                           credit_i,
    input  logic                           ucode_we_i,
    input  logic                           ucode_comp_i,
    input  logic     [KZ_UCODE_ADDR_W-1:0] ucode_addr_i,
    input  logic     [     KZ_UCODE_W-1:0] ucode_data_i,
    output kz_op_t                         op_o,
    output kz_ctx_t                        ctx_o,
    output logic                           busy_o,
    output logic                           done_o,
    output logic                           no_end_o,
    output logic                           program_error_o,
    output logic                           pausing_o,
    output logic                           frozen_o,
    output logic                           abort_pending_o,
    output logic                           risk_o
);

  `include "kz_assert.svh"

  // ---------------------------------------------------------------------------
  // Local constants and types
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam logic [KZ_LOG2_W-1:0] LOG2_MAX    = KZ_LOG2_W'(KZ_STEP_W);
  localparam int unsigned          PC_W        = KZ_UCODE_ADDR_W + 1;
  localparam int unsigned          BG_W        = $bits(kz_bg_e);
  localparam logic [BG_SET_W-1:0]  BG_SOLID    = BG_SET_W'(KZ_BG_SOLID);
  localparam int unsigned          BUBBLE_W    = $clog2(KZ_TM_BUBBLES + 1);
  localparam int unsigned          RISK_W      = $clog2(KZ_MEM_CYCLE + 1);

  // Pauses collected between two elements. Each of at most four background
  // passes walks at most 31 pause entries, so 124 fits in seven bits.
  localparam int unsigned          PAUSE_CNT_W = 7;
  // verilog_format: on

  typedef enum logic [1:0] {
    SLOT_ELEM,
    SLOT_END,
    SLOT_NO_END,
    SLOT_ERROR
  } slot_kind_e;

  `KZ_ASSERT_INIT(step_width_a, KZ_STEP_W == KZ_ADDR_W)
  `KZ_ASSERT_INIT(bg_set_width_a, BG_SET_W == (1 << BG_W))

  // ---------------------------------------------------------------------------
  // Background order
  // ---------------------------------------------------------------------------
  function automatic kz_bg_e first_bg(input logic [BG_SET_W-1:0] set);
    first_bg = KZ_BGI_SOLID;
    for (int bg = BG_SET_W - 1; bg >= 0; bg--) begin
      if (set[bg]) begin
        first_bg = kz_bg_e'(bg);
      end
    end
  endfunction

  function automatic logic [BG_SET_W-1:0] bgs_above(input logic [BG_SET_W-1:0] set,
                                                    input kz_bg_e current);
    bgs_above = '0;
    for (int bg = 0; bg < BG_SET_W; bg++) begin
      if (BG_W'(bg) > current) begin
        bgs_above[bg] = set[bg];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Run setup
  // ---------------------------------------------------------------------------
  logic                      run_q;
  logic [      KZ_ALG_W-1:0] alg_q;
  logic [      BG_SET_W-1:0] bg_set_q;
  logic [    KZ_PAUSE_W-1:0] pause_len_q;
  logic [     KZ_STEP_W-1:0] step_penult_q;
  logic                      single_step_q;
  logic [  KZ_SESSION_W-1:0] session_q;
  logic [KZ_PORT_PASS_W-1:0] port_pass_q;
  logic                      rom_q;
  logic                      transparent_q;
  kz_pass_e                  pass_q;
  logic                      comp_allowed_q;
  logic [     KZ_LOG2_W-1:0] depth_log2;
  logic [       KZ_STEP_W:0] depth;
  logic [     KZ_STEP_W-1:0] step_max;
  logic                      start_transparent;
  logic [      BG_SET_W-1:0] start_bg_set;
  logic                      predict;
  logic                      test_pass;

  assign depth_log2 = (depth_log2_i > LOG2_MAX) ? LOG2_MAX : depth_log2_i;
  assign depth      = (KZ_STEP_W + 1)'(1) << depth_log2;
  assign step_max   = KZ_STEP_W'(depth - (KZ_STEP_W + 1)'(1));

  // A transparent start with an algorithm that cannot run transparently
  // starts a normal run, so the walker never meets an element that opens with
  // a write. A transparent run and a ROM session use the solid background
  // alone, and a ROM session is never transparent.
  assign start_transparent = transparent_i && KZ_ALG_TRANSPARENT[alg_i] && !rom_i;
  assign start_bg_set      = (start_transparent || rom_i) ? BG_SOLID : bg_set_i;

  assign predict   = transparent_q && (pass_q == KZ_PASS_PREDICT);
  assign test_pass = transparent_q && (pass_q == KZ_PASS_TEST);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alg_q          <= '0;
      bg_set_q       <= '0;
      pause_len_q    <= '0;
      step_penult_q  <= '0;
      single_step_q  <= 1'b0;
      session_q      <= '0;
      port_pass_q    <= '0;
      rom_q          <= 1'b0;
      transparent_q  <= 1'b0;
      pass_q         <= KZ_PASS_PREDICT;
      comp_allowed_q <= 1'b0;
    end else if (start_i && !run_q) begin
      alg_q          <= alg_i;
      bg_set_q       <= start_bg_set;
      pause_len_q    <= pause_cycles_i;
      step_penult_q  <= step_max - KZ_STEP_W'(1);
      single_step_q  <= (depth_log2 == '0);
      session_q      <= session_i;
      port_pass_q    <= port_pass_i;
      rom_q          <= rom_i;
      transparent_q  <= start_transparent;
      pass_q         <= start_transparent ? pass_i : KZ_PASS_PREDICT;
      comp_allowed_q <= comp_allowed_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue control
  // ---------------------------------------------------------------------------
  // The candidate registers hold the next op in the form it is issued, so the
  // credit check only gates the load of the issue register. The next element
  // waits in the slot and is taken in the same cycle as the last op of the
  // current one.
  logic                                                 cand_valid_q;
  kz_uop_t                                              cand_uop_q;
  kz_comp_t                                             cand_comp_q;
  logic       [                        KZ_OP_IDX_W-1:0] cand_idx_q;
  logic       [                        KZ_OP_IDX_W-1:0] cand_op_idx_q;
  logic       [                          KZ_STEP_W-1:0] cand_step_q;
  logic                                                 cand_last_op_q;
  logic                                                 cand_last_step_q;
  kz_uop_t    [                    KZ_OPS_PER_ELEM-1:0] elem_ops_q;
  kz_comp_t   [                    KZ_OPS_PER_ELEM-1:0] elem_comps_q;
  logic       [KZ_OPS_PER_ELEM-1:0][    KZ_OP_IDX_W-1:0] elem_op_idx_q;
  logic       [                        KZ_OP_IDX_W-1:0] elem_last_idx_q;
  logic                                                 elem_down_q;
  logic       [                    KZ_UCODE_ADDR_W-1:0] elem_addr_q;
  kz_bg_e                                               elem_bg_q;
  logic                                                 elem_bubble_q;
  logic                                                 elem_restore_q;

  logic                                                 slot_valid_q;
  slot_kind_e                                           slot_kind_q;
  kz_uop_t    [                    KZ_OPS_PER_ELEM-1:0] slot_ops_q;
  kz_comp_t   [                    KZ_OPS_PER_ELEM-1:0] slot_comps_q;
  logic       [KZ_OPS_PER_ELEM-1:0][    KZ_OP_IDX_W-1:0] slot_op_idx_q;
  logic       [                        KZ_OP_IDX_W-1:0] slot_last_idx_q;
  logic                                                 slot_down_q;
  logic       [                    KZ_UCODE_ADDR_W-1:0] slot_addr_q;
  kz_bg_e                                               slot_bg_q;
  logic       [                        PAUSE_CNT_W-1:0] slot_pauses_q;
  logic                                                 slot_bubble_q;
  logic                                                 slot_restore_q;

  logic                                                 pause_active_q;
  logic       [                         KZ_PAUSE_W-1:0] pause_left_q;
  logic       [                        PAUSE_CNT_W-1:0] pause_insns_q;
  logic       [                           BUBBLE_W-1:0] bubble_left_q;
  logic                                                 restore_end_q;
  logic                                                 pending_q;

  logic                                                 abort_at_once;
  logic                                                 stopping;
  logic                                                 live;
  logic                                                 ready;
  logic                                                 needs_credit;
  logic                                                 issue;
  logic                                                 hold;
  logic                                                 elem_done;
  logic                                                 waiting;
  logic                                                 pause_last;
  logic                                                 take_point;
  logic                                                 slot_pause_due;
  logic                                                 start_pause;
  logic                                                 take_elem;
  logic                                                 finish_prog;
  logic                                                 finish;
  logic                                                 start;
  logic                                                 pass_end;

  // A command abort in a test pass waits for the end of an element with the
  // restore mark, because the memories hold their own content only there.
  assign abort_at_once  = abort_i && !test_pass;
  assign start          = start_i && !run_q;
  assign stopping       = run_q && (stop_i || abort_now_i || abort_at_once ||
                                    (pending_q && restore_end_q));
  assign live           = run_q && !stopping;
  assign ready          = live && cand_valid_q && (bubble_left_q == '0);
  // ROM reads compare nothing, so they never wait for diagnosis credit
  assign needs_credit   = !rom_q && (!cand_uop_q.write || (cand_comp_q.kind != KZ_COMP_NONE));
  assign issue          = ready && (!needs_credit || credit_i);
  assign hold           = ready && needs_credit && !credit_i;
  assign elem_done      = issue && cand_last_op_q && cand_last_step_q;
  assign waiting        = live && !cand_valid_q && !pause_active_q;
  assign pause_last     = live && pause_active_q && (pause_left_q == KZ_PAUSE_W'(1)) &&
                          (pause_insns_q == PAUSE_CNT_W'(1));
  assign take_point     = elem_done || waiting || pause_last;
  assign slot_pause_due = slot_valid_q && (slot_pauses_q != '0) && (pause_len_q != '0);
  assign start_pause    = take_point && slot_pause_due;
  assign take_elem      = take_point && slot_valid_q && !slot_pause_due &&
                          (slot_kind_q == SLOT_ELEM);

  // END, NO_END and ERROR act only in a cycle without an op, so done_o
  // always follows the last op or pausing cycle by one cycle.
  assign finish_prog    = waiting && slot_valid_q && !slot_pause_due &&
                          (slot_kind_q != SLOT_ELEM);
  assign finish         = stopping || finish_prog;

  // An abort taken in the cycle of the END still ends the pass without a
  // verdict. The end of a ROM session is marked the same way.
  assign pass_end       = finish_prog && (slot_kind_q == SLOT_END) && (transparent_q || rom_q) &&
                          !pending_q && !abort_i;

  // ---------------------------------------------------------------------------
  // Walker
  // ---------------------------------------------------------------------------
  // Runs ahead of issue one instruction per cycle. Pauses and loops are
  // resolved here, and the walker stops only on an element or an end that
  // finds the slot full. An illegal element is put in the slot as an end, so
  // the run stops before its first op at no cost to legal programs.
  logic       [                               PC_W-1:0] pc_q;
  kz_insn_kind_e                                        insn_kind;
  logic                                                 insn_down;
  logic                                                 insn_restore;
  logic       [                    KZ_UCODE_ADDR_W-1:0] loop_label;
  logic                                                 past_end;
  kz_bg_e                                               walk_bg_q;
  logic                                                 walk_active_q;
  logic                                                 walk_first_q;
  logic       [                        PAUSE_CNT_W-1:0] walk_pauses_q;
  logic                                                 slot_free;
  logic       [                           BG_SET_W-1:0] walk_bgs_above;
  logic                                                 fill;
  slot_kind_e                                           fill_kind;
  kz_uop_t    [                    KZ_OPS_PER_ELEM-1:0] fill_ops;
  kz_comp_t   [                    KZ_OPS_PER_ELEM-1:0] fill_comps;
  logic       [KZ_OPS_PER_ELEM-1:0][    KZ_OP_IDX_W-1:0] fill_op_idx;
  logic       [                        KZ_OP_IDX_W-1:0] fill_last_idx;
  logic                                                 fill_write;
  logic                                                 program_error;
  logic                                                 walk_stop;
  logic                                                 walk_pause;
  logic                                                 walk_jump;
  logic                                                 walk_next;

  assign past_end       = pc_q[PC_W-1];
  assign slot_free      = !slot_valid_q || take_elem;
  assign walk_bgs_above = bgs_above(bg_set_q, walk_bg_q);

  always_comb begin
    fill       = 1'b0;
    fill_kind  = SLOT_ELEM;
    walk_stop  = 1'b0;
    walk_pause = 1'b0;
    walk_jump  = 1'b0;
    walk_next  = 1'b0;

    if (live && walk_active_q) begin
      if (past_end) begin
        fill      = slot_free;
        fill_kind = SLOT_NO_END;
        walk_stop = slot_free;
      end else begin
        unique case (insn_kind)
          KZ_INSN_ELEM: begin
            fill      = slot_free;
            fill_kind = program_error ? SLOT_ERROR : SLOT_ELEM;
            walk_stop = slot_free && program_error;
            walk_next = slot_free;
          end
          KZ_INSN_PAUSE: begin
            walk_pause = 1'b1;
            walk_next  = 1'b1;
          end
          KZ_INSN_LOOP: begin
            walk_jump = (walk_bgs_above != '0);
            walk_next = (walk_bgs_above == '0);
          end
          default: begin
            fill      = slot_free;
            fill_kind = SLOT_END;
            walk_stop = slot_free;
          end
        endcase
      end
    end
  end

  kz_seq_fetch u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ucode_we_i    (ucode_we_i),
      .ucode_comp_i  (ucode_comp_i),
      .ucode_addr_i  (ucode_addr_i),
      .ucode_data_i  (ucode_data_i),
      .alg_i         (alg_q),
      .rom_test_i    (rom_q),
      .addr_i        (pc_q[KZ_UCODE_ADDR_W-1:0]),
      .predict_i     (predict),
      .first_elem_i  (walk_first_q),
      .comp_allowed_i(comp_allowed_q),
      .kind_o        (insn_kind),
      .down_o        (insn_down),
      .restore_o     (insn_restore),
      .label_o       (loop_label),
      .ops_o         (fill_ops),
      .comps_o       (fill_comps),
      .op_idx_o      (fill_op_idx),
      .last_idx_o    (fill_last_idx),
      .write_o       (fill_write),
      .error_o       (program_error)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q          <= '0;
      walk_bg_q     <= KZ_BGI_SOLID;
      walk_active_q <= 1'b0;
      walk_first_q  <= 1'b0;
      walk_pauses_q <= '0;
    end else if (start) begin
      pc_q          <= start_transparent ? PC_W'(1) : '0;
      walk_bg_q     <= first_bg(start_bg_set);
      walk_active_q <= 1'b1;
      walk_first_q  <= 1'b1;
      walk_pauses_q <= '0;
    end else if (finish || walk_stop) begin
      walk_active_q <= 1'b0;
    end else begin
      if (walk_jump) begin
        pc_q         <= {1'b0, loop_label};
        walk_bg_q    <= first_bg(walk_bgs_above);
        walk_first_q <= 1'b1;
      end else if (walk_next) begin
        pc_q <= pc_q + PC_W'(1);
      end

      if (fill) begin
        walk_pauses_q <= '0;
        walk_first_q  <= 1'b0;
      end else if (walk_pause) begin
        walk_pauses_q <= walk_pauses_q + PAUSE_CNT_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q    <= 1'b0;
      slot_kind_q     <= SLOT_ELEM;
      slot_ops_q      <= '0;
      slot_comps_q    <= '0;
      slot_op_idx_q   <= '0;
      slot_last_idx_q <= '0;
      slot_down_q     <= 1'b0;
      slot_addr_q     <= '0;
      slot_bg_q       <= KZ_BGI_SOLID;
      slot_pauses_q   <= '0;
      slot_bubble_q   <= 1'b0;
      slot_restore_q  <= 1'b0;
    end else if (start || finish) begin
      slot_valid_q  <= 1'b0;
      slot_pauses_q <= '0;
    end else if (fill) begin
      slot_valid_q    <= 1'b1;
      slot_kind_q     <= fill_kind;
      slot_ops_q      <= fill_ops;
      slot_comps_q    <= fill_comps;
      slot_op_idx_q   <= fill_op_idx;
      slot_last_idx_q <= fill_last_idx;
      slot_down_q     <= insn_down;
      slot_addr_q     <= pc_q[KZ_UCODE_ADDR_W-1:0];
      slot_bg_q       <= walk_bg_q;
      slot_pauses_q   <= walk_pauses_q;
      slot_bubble_q   <= test_pass && fill_write;
      slot_restore_q  <= test_pass && insn_restore;
    end else if (take_elem) begin
      slot_valid_q <= 1'b0;
    end else if (start_pause) begin
      slot_pauses_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Pause timer
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pause_active_q <= 1'b0;
      pause_left_q   <= '0;
      pause_insns_q  <= '0;
    end else if (start || finish) begin
      pause_active_q <= 1'b0;
    end else if (start_pause) begin
      pause_active_q <= 1'b1;
      pause_left_q   <= pause_len_q;
      pause_insns_q  <= slot_pauses_q;
    end else if (pause_active_q) begin
      if (pause_left_q != KZ_PAUSE_W'(1)) begin
        pause_left_q <= pause_left_q - KZ_PAUSE_W'(1);
      end else if (pause_insns_q != PAUSE_CNT_W'(1)) begin
        pause_left_q  <= pause_len_q;
        pause_insns_q <= pause_insns_q - PAUSE_CNT_W'(1);
      end else begin
        pause_active_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test pass bubbles and deferred abort
  // ---------------------------------------------------------------------------
  // The bubbles follow op index 0 at every step of an element with a write,
  // so its first read reaches the base register before the write leaves S3.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bubble_left_q <= '0;
      restore_end_q <= 1'b0;
      pending_q     <= 1'b0;
    end else begin
      if (start || finish) begin
        bubble_left_q <= '0;
      end else if (issue && (cand_idx_q == '0) && elem_bubble_q) begin
        bubble_left_q <= BUBBLE_W'(KZ_TM_BUBBLES);
      end else if (bubble_left_q != '0) begin
        bubble_left_q <= bubble_left_q - BUBBLE_W'(1);
      end

      restore_end_q <= elem_done && elem_restore_q;

      if (start || finish) begin
        pending_q <= 1'b0;
      end else if (run_q && abort_i && test_pass) begin
        pending_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Element and step counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q     <= 1'b0;
      cand_uop_q       <= KZ_UOP_NONE;
      cand_comp_q      <= '0;
      cand_idx_q       <= '0;
      cand_op_idx_q    <= '0;
      cand_step_q      <= '0;
      cand_last_op_q   <= 1'b0;
      cand_last_step_q <= 1'b0;
      elem_ops_q       <= '0;
      elem_comps_q     <= '0;
      elem_op_idx_q    <= '0;
      elem_last_idx_q  <= '0;
      elem_down_q      <= 1'b0;
      elem_addr_q      <= '0;
      elem_bg_q        <= KZ_BGI_SOLID;
      elem_bubble_q    <= 1'b0;
      elem_restore_q   <= 1'b0;
    end else if (start || finish) begin
      cand_valid_q <= 1'b0;
    end else if (take_elem) begin
      cand_valid_q     <= 1'b1;
      cand_uop_q       <= slot_ops_q[0];
      cand_comp_q      <= slot_comps_q[0];
      cand_idx_q       <= '0;
      cand_op_idx_q    <= slot_op_idx_q[0];
      cand_step_q      <= '0;
      cand_last_op_q   <= (slot_last_idx_q == '0);
      cand_last_step_q <= single_step_q;
      elem_ops_q       <= slot_ops_q;
      elem_comps_q     <= slot_comps_q;
      elem_op_idx_q    <= slot_op_idx_q;
      elem_last_idx_q  <= slot_last_idx_q;
      elem_down_q      <= slot_down_q;
      elem_addr_q      <= slot_addr_q;
      elem_bg_q        <= slot_bg_q;
      elem_bubble_q    <= slot_bubble_q;
      elem_restore_q   <= slot_restore_q;
    end else if (elem_done) begin
      cand_valid_q <= 1'b0;
    end else if (issue) begin
      if (!cand_last_op_q) begin
        cand_uop_q     <= elem_ops_q[cand_idx_q+KZ_OP_IDX_W'(1)];
        cand_comp_q    <= elem_comps_q[cand_idx_q+KZ_OP_IDX_W'(1)];
        cand_idx_q     <= cand_idx_q + KZ_OP_IDX_W'(1);
        cand_op_idx_q  <= elem_op_idx_q[cand_idx_q+KZ_OP_IDX_W'(1)];
        cand_last_op_q <= (cand_idx_q + KZ_OP_IDX_W'(1) == elem_last_idx_q);
      end else begin
        cand_uop_q       <= elem_ops_q[0];
        cand_comp_q      <= elem_comps_q[0];
        cand_idx_q       <= '0;
        cand_op_idx_q    <= elem_op_idx_q[0];
        cand_step_q      <= cand_step_q + KZ_STEP_W'(1);
        cand_last_op_q   <= (elem_last_idx_q == '0);
        cand_last_step_q <= (cand_step_q == step_penult_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Content risk
  // ---------------------------------------------------------------------------
  // The risk falls KZ_MEM_CYCLE + 1 cycles after op_o shows the last op of an
  // element with the restore mark, unless a write is issued in between. A
  // running count is neither restarted by the next restore element nor cut
  // short by start_i, because the last write of the element reaches the pins
  // only at its end. A run that stops between restore marks leaves the risk
  // high, and the scheduler masks it once the run has ended.
  logic              risk_q;
  logic [RISK_W-1:0] risk_count_q;
  logic              risk_write;

  assign risk_write = issue && cand_uop_q.write && test_pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      risk_q       <= 1'b0;
      risk_count_q <= '0;
    end else begin
      if (risk_write) begin
        risk_count_q <= '0;
      end else if (restore_end_q && (risk_count_q == '0)) begin
        risk_count_q <= RISK_W'(KZ_MEM_CYCLE);
      end else if (risk_count_q != '0) begin
        risk_count_q <= risk_count_q - RISK_W'(1);
      end

      if (risk_write) begin
        risk_q <= 1'b1;
      end else if (risk_count_q == RISK_W'(1)) begin
        risk_q <= 1'b0;
      end else if (start && (risk_count_q == '0)) begin
        risk_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue register
  // ---------------------------------------------------------------------------
  kz_op_t  op_q;
  kz_ctx_t ctx_q;
  logic    done_q;
  logic    no_end_q;
  logic    error_q;
  logic    pausing_q;
  logic    frozen_q;
  kz_op_t  op_d;
  kz_ctx_t ctx_d;

  always_comb begin
    op_d          = op_q;
    op_d.valid    = 1'b0;
    op_d.pass_end = pass_end;
    ctx_d         = ctx_q;
    if (issue) begin
      op_d.valid    = 1'b1;
      op_d.write    = cand_uop_q.write;
      op_d.down     = elem_down_q;
      op_d.bg       = elem_bg_q;
      op_d.step     = cand_step_q;
      op_d.pass     = pass_q;
      op_d.first    = transparent_q && (cand_idx_q == '0);
      op_d.comp     = cand_comp_q.kind;
      op_d.comp_pol = cand_comp_q.pol;
      if (cand_uop_q.write) begin
        op_d.pol = {2{cand_uop_q.arg[2]}};
        op_d.lanes = (cand_uop_q.arg[1:0] == 2'b11) ? KZ_LANES_ALL
                                                     : kz_lanes_e'(cand_uop_q.arg[1:0]);
      end else begin
        op_d.pol   = {cand_uop_q.arg[1], cand_uop_q.arg[2]};
        op_d.lanes = KZ_LANES_ALL;
      end

      ctx_d.session   = session_q;
      ctx_d.port_pass = port_pass_q;
      ctx_d.bg        = elem_bg_q;
      ctx_d.elem      = elem_addr_q;
      ctx_d.op_idx    = cand_op_idx_q;
      ctx_d.uop       = cand_uop_q;
      ctx_d.comp      = cand_comp_q.kind;
      ctx_d.down      = elem_down_q;
      ctx_d.step      = cand_step_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q     <= 1'b0;
      op_q      <= '0;
      ctx_q     <= '0;
      done_q    <= 1'b0;
      no_end_q  <= 1'b0;
      error_q   <= 1'b0;
      pausing_q <= 1'b0;
      frozen_q  <= 1'b0;
    end else begin
      run_q     <= start || (run_q && !finish);
      op_q      <= op_d;
      ctx_q     <= ctx_d;
      done_q    <= finish;
      no_end_q  <= finish_prog && (slot_kind_q == SLOT_NO_END);
      error_q   <= finish_prog && (slot_kind_q == SLOT_ERROR);
      pausing_q <= live && pause_active_q;
      frozen_q  <= hold;
    end
  end

  assign op_o      = op_q;
  assign ctx_o     = ctx_q;
  assign busy_o    = run_q || done_q;
  assign done_o    = done_q;
  assign no_end_o  = no_end_q;
  assign pausing_o = pausing_q;
  assign frozen_o  = frozen_q;

  assign program_error_o = error_q;
  assign abort_pending_o = pending_q;
  assign risk_o          = risk_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_NEVER(start_while_busy_a, start_i && run_q, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(ucode_write_busy_a, ucode_we_i && busy_o, clk_i, rst_ni)
  `KZ_ASSERT(op_only_busy_a, op_o.valid |-> busy_o, clk_i, rst_ni)
  `KZ_ASSERT(read_needs_credit_a, op_o.valid && !op_o.write && !rom_q |-> $past(credit_i), clk_i,
             rst_ni)
  `KZ_ASSERT_NEVER(read_without_credit_a, issue && !cand_uop_q.write && !credit_i && !rom_q, clk_i,
                   rst_ni)
  `KZ_ASSERT(comp_needs_credit_a, op_o.valid && op_o.comp != KZ_COMP_NONE |-> $past(credit_i),
             clk_i, rst_ni)
  `KZ_ASSERT_NEVER(comp_without_credit_a, issue && needs_credit && !credit_i, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(same_beside_write_a, op_o.valid && op_o.write && op_o.comp == KZ_COMP_SAME,
                   clk_i, rst_ni)
  `KZ_ASSERT_NEVER(comp_not_allowed_a, op_o.valid && op_o.comp != KZ_COMP_NONE && !comp_allowed_q,
                   clk_i, rst_ni)
  `KZ_ASSERT(comp_none_pol_a, op_o.valid && op_o.comp == KZ_COMP_NONE |-> op_o.comp_pol == '0,
             clk_i, rst_ni)
  `KZ_ASSERT(step_in_range_a, op_o.valid |-> (op_o.step & ~(step_penult_q + KZ_STEP_W'(1))) == '0,
             clk_i, rst_ni)
  `KZ_ASSERT_NEVER(op_in_pause_a, op_o.valid && pausing_o, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(op_while_frozen_a, op_o.valid && frozen_o, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(frozen_in_pause_a, frozen_o && pausing_o, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(issue_in_pause_a, issue && pause_active_q, clk_i, rst_ni)
  `KZ_ASSERT(no_end_with_done_a, no_end_o |-> done_o, clk_i, rst_ni)
  `KZ_ASSERT(error_with_done_a, program_error_o |-> done_o && !no_end_o && !op_o.pass_end, clk_i,
             rst_ni)
  `KZ_ASSERT(no_op_after_error_a,
             program_error_o |-> !op_o.valid ##1 !op_o.valid ##1 !op_o.valid ##1 !op_o.valid,
             clk_i, rst_ni)
  `KZ_ASSERT(done_ends_run_a, done_o |-> !run_q, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(pause_count_wrap_a, walk_pause && walk_pauses_q == '1, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(take_empty_slot_a, take_elem && !slot_valid_q, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(predict_write_a, op_o.valid && op_o.write && predict, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(first_on_write_a, op_o.first && op_o.write, clk_i, rst_ni)
  `KZ_ASSERT(pass_end_idle_a, op_o.pass_end |-> done_o && !op_o.valid, clk_i, rst_ni)
  `KZ_ASSERT(pass_end_transparent_a, op_o.pass_end |-> transparent_q || rom_q, clk_i, rst_ni)
  `KZ_ASSERT(normal_op_fields_a,
             op_o.valid && !transparent_q |-> !op_o.first && op_o.pass == KZ_PASS_PREDICT, clk_i,
             rst_ni)
  `KZ_ASSERT(pending_in_test_a, abort_pending_o |-> test_pass && busy_o, clk_i, rst_ni)
  `KZ_ASSERT(bubble_in_test_a, bubble_left_q != '0 |-> test_pass, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(rom_transparent_a, rom_q && transparent_q, clk_i, rst_ni)
  `KZ_ASSERT(rom_read_only_a,
             op_o.valid && rom_q |-> !op_o.write && op_o.comp == KZ_COMP_NONE && !op_o.first,
             clk_i, rst_ni)
  `KZ_ASSERT_NEVER(rom_frozen_a, frozen_o && rom_q, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(rom_pausing_a, pausing_o && rom_q, clk_i, rst_ni)

  // A ROM session issues its 2n reads back to back, and only a session that
  // issued all of them without an abort or a stop ends with one marker
  localparam int unsigned ROM_COUNT_W = KZ_STEP_W + 2;

  logic [ROM_COUNT_W-1:0] rom_reads_q;
  logic [ROM_COUNT_W-1:0] rom_total;
  logic                   rom_cut_q;

  assign rom_total = single_step_q ? ROM_COUNT_W'(2)
                                   : (ROM_COUNT_W'(step_penult_q) + ROM_COUNT_W'(2)) << 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rom_reads_q <= '0;
      rom_cut_q   <= 1'b0;
    end else if (start) begin
      rom_reads_q <= '0;
      rom_cut_q   <= 1'b0;
    end else begin
      if (op_o.valid) rom_reads_q <= rom_reads_q + ROM_COUNT_W'(1);
      if (run_q && (abort_i || abort_now_i || stop_i)) rom_cut_q <= 1'b1;
    end
  end

  `KZ_ASSERT(rom_marker_complete_a, op_o.pass_end && rom_q |-> rom_reads_q == rom_total, clk_i,
             rst_ni)
  `KZ_ASSERT(rom_marker_once_a, done_o && rom_q && !rom_cut_q |-> op_o.pass_end, clk_i, rst_ni)
  `KZ_ASSERT(rom_no_bubble_a, rom_q && $past(op_o.valid) && !op_o.valid |-> done_o, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(rom_too_many_a, op_o.valid && rom_q && (rom_reads_q >= rom_total), clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(op_valid_known_a, op_o.valid, clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(busy_known_a, busy_o, clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(done_known_a, done_o, clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(error_known_a, program_error_o, clk_i, rst_ni)

endmodule
