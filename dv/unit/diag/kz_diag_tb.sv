// =============================================================================
// kz_diag_tb.sv : kz_diag and kz_bus unit testbench
// =============================================================================

module kz_diag_tb;

  import kz_pkg::*;
  import kz_diag_tb_pkg::*;

  // verilog_format: off  Verible does not align localparam values
  localparam kz_cluster_cfg_t MEM_CFG      = KZ_DEFAULT_CFG;
  localparam realtime         CLK_PERIOD   = 12.5ns;
  localparam int unsigned     SEED         = 32'h4B5A_D1A6;
  localparam int unsigned     ABORT_BOUND  = KZ_FAIL_LAT + 1;
  localparam int unsigned     RUN_TIMEOUT  = 400000;
  localparam int unsigned     SAT_HEADROOM = 3;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Clock, reset and bookkeeping
  // ---------------------------------------------------------------------------
  logic        clk;
  logic        rst_n;
  longint      cycle;
  int unsigned errors;
  int unsigned passed;
  int unsigned failed;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic void error(input string message);
    $display("%0t ERROR %s", $realtime, message);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                                               start;
  logic                                               session_start;
  logic                                               abort;
  kz_run_cfg_t                                        run_cfg;
  kz_stop_e                                           stop_mode;
  logic            [  KZ_COUNT_W-1:0]                 stop_count;
  kz_op_t                                             seq_op;
  kz_ctx_t                                            seq_ctx;
  logic                                               seq_pausing;
  logic                                               seq_frozen;
  logic                                               credit;
  logic                                               stop;
  logic                                               grant_valid;
  logic            [KZ_MEM_IDX_W-1:0]                 grant_mem;
  logic            [ KZ_NUM_MEMS-1:0]                 fail_vec;
  logic            [ KZ_NUM_MEMS-1:0]                 comp_fail_vec;
  logic            [  KZ_TDATA_W-1:0]                 grant_syndrome;
  logic                                               idle;
  logic                                               rec_valid;
  kz_record_t                                         rec;
  logic                                               rec_pop;
  kz_diag_status_t                                    status;
  kz_op_t                                             slot_op;
  // The collar model needs only record_en of the run configuration
  /* verilator lint_off UNUSEDSIGNAL */
  kz_run_cfg_t                                        slot_run_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                               slot_flush;
  logic            [ KZ_NUM_MEMS-1:0]                 slot_grant;
  logic            [ KZ_NUM_MEMS-1:0]                 slot_fail;
  logic            [ KZ_NUM_MEMS-1:0]                 slot_comp_fail;
  logic            [ KZ_NUM_MEMS-1:0][KZ_TDATA_W-1:0] slot_syndrome;
  logic            [ KZ_NUM_MEMS-1:0]                 slot_verdict;
  logic            [ KZ_NUM_MEMS-1:0]                 verdict_vec;

  kz_diag #(
      .MEM_CFG(MEM_CFG)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .start_i        (start),
      .session_start_i(session_start),
      .abort_i        (abort),
      .run_cfg_i      (run_cfg),
      .stop_mode_i    (stop_mode),
      .stop_count_i   (stop_count),
      .op_i           (seq_op),
      .ctx_i          (seq_ctx),
      .seq_pausing_i  (seq_pausing),
      .seq_frozen_i   (seq_frozen),
      .credit_o       (credit),
      .stop_o         (stop),
      .grant_valid_o  (grant_valid),
      .grant_mem_o    (grant_mem),
      .fail_i         (fail_vec),
      .comp_fail_i    (comp_fail_vec),
      .syndrome_i     (grant_syndrome),
      .verdict_i      (verdict_vec),
      .idle_o         (idle),
      .rec_valid_o    (rec_valid),
      .rec_o          (rec),
      .rec_pop_i      (rec_pop),
      .status_o       (status)
  );

  kz_bus u_bus (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .op_i         (seq_op),
      .run_cfg_i    (run_cfg),
      .flush_i      (session_start),
      .grant_valid_i(grant_valid),
      .grant_mem_i  (grant_mem),
      .op_o         (slot_op),
      .run_cfg_o    (slot_run_cfg),
      .flush_o      (slot_flush),
      .grant_o      (slot_grant),
      .fail_i       (slot_fail),
      .comp_fail_i  (slot_comp_fail),
      .syndrome_i   (slot_syndrome),
      .fail_o       (fail_vec),
      .comp_fail_o  (comp_fail_vec),
      .syndrome_o   (grant_syndrome),
      .verdict_i    (slot_verdict),
      .verdict_o    (verdict_vec)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  int unsigned                   ref_count      [KZ_NUM_MEMS];
  logic        [KZ_NUM_MEMS-1:0] ref_mask;
  int unsigned                   ref_total;
  bit                            ref_stopped;
  kz_ctx_t                       ref_stop_point;
  kz_record_t                    ref_records    [          $];
  int unsigned                   ref_seq;
  int unsigned                   next_records;

  function automatic void ref_clear_run();
    foreach (ref_count[m]) ref_count[m] = 0;
    ref_mask    = '0;
    ref_total   = 0;
    ref_stopped = 1'b0;
    ref_stop_point = '0;
  endfunction

  function automatic int unsigned stop_target();
    if (stop_mode == KZ_STOP_NTH && stop_count > 1) begin
      return int'(stop_count);
    end
    return 1;
  endfunction

  // An op takes credit when it reads or carries a companion. Only valid,
  // write and comp of the op are looked at.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit op_reads(input kz_op_t op);
    return op.valid && (!op.write || op.comp != KZ_COMP_NONE);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic void ref_read(input stream_op_t item, input int unsigned mem,
                                   input bit companion);
    kz_record_t  record;
    int unsigned pass;
    int unsigned step;
    if (ref_count[mem] < COUNT_MAX) begin
      ref_count[mem]++;
    end
    ref_mask[mem] = 1'b1;
    if (run_cfg.record_en) begin
      pass = int'(item.ctx.port_pass);
      step = int'(item.ctx.step);
      if (companion && item.ctx.comp == KZ_COMP_NEXT) begin
        step++;
      end
      record           = '0;
      record.mem       = KZ_MEM_IDX_W'(mem);
      record.session   = item.ctx.session;
      record.bg        = item.ctx.bg;
      record.elem      = item.ctx.elem;
      record.op_idx    = item.ctx.op_idx;
      record.uop       = item.ctx.uop;
      record.companion = companion;
      record.port      = KZ_PORT_W'(companion ? comp_port(MEM_CFG[mem], pass)
                                              : read_port(MEM_CFG[mem], pass));
      record.addr      = KZ_ADDR_W'(word_addr(
          MEM_CFG[mem],
          run_cfg.spare_region,
          run_cfg.order == KZ_ORDER_FAST_ROW,
          item.ctx.down,
          step
      ));
      record.syndrome  = companion ? item.comp_syndrome[mem] : item.syndrome[mem];
      ref_records.push_back(record);
      if (companion && item.ctx.comp == KZ_COMP_NEXT) begin
        next_records++;
      end
    end
    if (stop_mode != KZ_STOP_NONE) begin
      ref_total++;
      if (ref_total == stop_target()) begin
        ref_stopped    = 1'b1;
        ref_stop_point = item.ctx;
      end
    end
  endfunction

  // Fails are numbered in issue order, then memory index, then primary read
  // before companion
  function automatic void ref_issue(input stream_op_t item);
    if (item.op.pass_end) begin
      ref_mask = ref_mask | item.verdict;
    end
    if (!op_reads(item.op)) begin
      return;
    end
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      if (!ref_stopped && !item.op.write && item.fails[m]) begin
        ref_read(item, m, 1'b0);
      end
      if (!ref_stopped && item.comp_fails[m]) begin
        ref_read(item, m, 1'b1);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencer model
  // ---------------------------------------------------------------------------
  stream_op_t  stream            [$];
  bit          seq_enable;
  bit          seq_halted;
  int unsigned pause_permille;
  int unsigned tb_frozen_cycles;
  int unsigned tb_pause_cycles;
  int unsigned credit_low_cycles;
  longint      last_read_cycle;
  longint      last_end_cycle;
  longint      last_grant_cycle;
  longint      abort_cycle;
  longint      idle_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_op      <= '0;
      seq_ctx     <= '0;
      seq_pausing <= 1'b0;
      seq_frozen  <= 1'b0;
    end else begin
      seq_op.valid    <= 1'b0;
      seq_op.pass_end <= 1'b0;
      seq_pausing     <= 1'b0;
      seq_frozen      <= 1'b0;
      if (run_cfg.record_en && !credit) begin
        credit_low_cycles++;
      end
      if (stop || abort) begin
        seq_halted = 1'b1;
      end
      if (seq_enable && !seq_halted && stream.size() != 0) begin
        if ($urandom_range(999) < pause_permille) begin
          seq_pausing <= 1'b1;
          tb_pause_cycles++;
        end else if (op_reads(stream[0].op) && !credit && !run_cfg.rom) begin
          seq_frozen <= 1'b1;
          tb_frozen_cycles++;
        end else begin
          seq_op  <= stream[0].op;
          seq_ctx <= stream[0].ctx;
          ref_issue(stream[0]);
          collar_issue(stream[0]);
          if (op_reads(stream[0].op)) begin
            last_read_cycle = cycle + 1;
          end
          if (stream[0].op.pass_end) begin
            last_end_cycle = cycle + 1;
          end
          void'(stream.pop_front());
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Collar model
  // ---------------------------------------------------------------------------
  // The ops leave the bus in cycle N+2, and the fail register holds op N in
  // cycle N+8, so six stages follow the bus.
  localparam int unsigned COLLAR_STAGES = KZ_CMP_CYCLE - KZ_BUS_STAGES;

  stream_op_t                    forward      [            $];
  logic        [KZ_NUM_MEMS-1:0] end_forward  [            $];
  collar_op_t                    collar_pipe  [COLLAR_STAGES];
  logic        [ KZ_TDATA_W-1:0] fail_buffer  [  KZ_NUM_MEMS] [$];
  int unsigned                   buffer_peak;

  function automatic void collar_issue(input stream_op_t item);
    if (item.op.pass_end) begin
      end_forward.push_back(item.verdict);
    end else begin
      forward.push_back(item);
    end
  endfunction

  always_comb begin
    slot_fail = collar_pipe[COLLAR_STAGES-1].valid ? collar_pipe[COLLAR_STAGES-1].fails : '0;
    slot_comp_fail = collar_pipe[COLLAR_STAGES-1].valid ? collar_pipe[COLLAR_STAGES-1].comp_fails
                                                        : '0;
    slot_verdict = collar_pipe[COLLAR_STAGES-1].pass_end ? collar_pipe[COLLAR_STAGES-1].verdict
                                                         : '0;
  end

  always @(posedge clk or negedge rst_n) begin
    collar_op_t entry;
    if (!rst_n) begin
      foreach (collar_pipe[s]) collar_pipe[s] <= '{default: '0};
      foreach (fail_buffer[m]) fail_buffer[m].delete();
      forward.delete();
      end_forward.delete();
      slot_syndrome <= '0;
    end else begin
      // Ops arriving from the bus
      entry = '{default: '0};
      if (slot_op.valid) begin
        if (forward.size() == 0) begin
          error("bus delivered an op that was never issued");
        end else begin
          if (slot_op !== forward[0].op) begin
            error($sformatf("bus op %h, expected %h", slot_op, forward[0].op));
          end
          entry.valid         = op_reads(forward[0].op);
          entry.fails         = forward[0].fails;
          entry.syndrome      = forward[0].syndrome;
          entry.comp_fails    = forward[0].comp_fails;
          entry.comp_syndrome = forward[0].comp_syndrome;
          void'(forward.pop_front());
        end
      end else if (slot_op.pass_end) begin
        if (end_forward.size() == 0) begin
          error("bus delivered a pass end that was never issued");
        end else begin
          entry.pass_end = 1'b1;
          entry.verdict  = end_forward.pop_front();
        end
      end

      // Grant pops the buffer head
      for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
        if (slot_grant[m]) begin
          if (fail_buffer[m].size() == 0) begin
            error($sformatf("grant to empty fail buffer %0d", m));
            slot_syndrome[m] <= '0;
          end else begin
            slot_syndrome[m] <= fail_buffer[m].pop_front();
          end
        end else begin
          slot_syndrome[m] <= '0;
        end
      end

      // Push at the edge that loads the fail register, primary read first
      if (collar_pipe[COLLAR_STAGES-2].valid && slot_run_cfg.record_en) begin
        for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
          if (collar_pipe[COLLAR_STAGES-2].fails[m]) begin
            fail_buffer[m].push_back(collar_pipe[COLLAR_STAGES-2].syndrome[m]);
          end
          if (collar_pipe[COLLAR_STAGES-2].comp_fails[m]) begin
            fail_buffer[m].push_back(collar_pipe[COLLAR_STAGES-2].comp_syndrome[m]);
          end
          if (fail_buffer[m].size() > buffer_peak) begin
            buffer_peak = fail_buffer[m].size();
          end
          if (fail_buffer[m].size() > buffer_depth(MEM_CFG[m])) begin
            error($sformatf("fail buffer %0d overflow", m));
          end
        end
      end

      if (slot_flush) begin
        foreach (fail_buffer[m]) fail_buffer[m].delete();
      end

      collar_pipe[0] <= entry;
      for (int unsigned s = 1; s < COLLAR_STAGES; s++) begin
        collar_pipe[s] <= collar_pipe[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record drain
  // ---------------------------------------------------------------------------
  bit          drain_enable;
  int unsigned drain_permille;
  bit          stall_enable;
  int unsigned stall_left;
  int unsigned records_seen;
  int unsigned comp_records_seen;
  logic [7:0]  ports_seen;
  int unsigned writes_total;
  int unsigned write_run;
  int unsigned write_run_peak;
  int unsigned fifo_full_cycles;

  always @(negedge clk) begin
    rec_pop = 1'b0;
    if (rst_n) begin
      if (stall_left != 0) begin
        stall_left--;
      end else if (stall_enable && $urandom_range(999) < 2) begin
        stall_left = $urandom_range(400, 80);
      end
      if (rec_valid && drain_enable && stall_left == 0) begin
        if ($urandom_range(999) < drain_permille) begin
          check_record(rec);
          rec_pop = 1'b1;
        end
      end
      if (status.record_count == 6'(KZ_FIFO_DEPTH)) begin
        fifo_full_cycles++;
      end
      if (abort) begin
        abort_cycle = cycle;
      end
      if (grant_valid) begin
        last_grant_cycle = cycle;
      end
      if (idle) begin
        if (last_read_cycle + longint'(KZ_FAIL_LAT) >= cycle) begin
          error("idle_o high with a read in the fail pipeline");
        end
        if (last_end_cycle + longint'(KZ_FAIL_LAT) >= cycle) begin
          error("idle_o high before the verdicts of a pass end");
        end
        if (last_grant_cycle + longint'(KZ_GRANT_LAT) >= cycle) begin
          error("idle_o high with a grant in flight");
        end
        if (idle_cycle < 0) begin
          idle_cycle = cycle;
        end
      end else begin
        idle_cycle = -1;
      end
    end
  end

  function automatic void check_record(input kz_record_t seen);
    kz_record_t expected;
    records_seen++;
    if (seen.companion) begin
      comp_records_seen++;
    end
    ports_seen[{seen.companion, seen.port}] = 1'b1;
    if (ref_records.size() == 0) begin
      error($sformatf("unexpected record %s", record_text(seen)));
      return;
    end
    expected     = ref_records.pop_front();
    expected.seq = KZ_SEQ_W'(ref_seq);
    ref_seq++;
    if (seen !== expected) begin
      error($sformatf(
            "record\n    seen     %s\n    expected %s", record_text(seen), record_text(expected)));
    end
  endfunction

  // Back-to-back FIFO writes
  always @(posedge clk) begin
    if (rst_n && dut.u_record.write) begin
      writes_total++;
      write_run++;
      if (write_run > write_run_peak) begin
        write_run_peak = write_run;
      end
    end else begin
      write_run = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Verdict monitor
  // ---------------------------------------------------------------------------
  // In a run without failing reads, fail_mask may only gain the verdicts of
  // the cycle before, and every other diagnosis output stays at rest.
  bit                     verdict_watch;
  int unsigned            verdicts_seen;
  logic [KZ_NUM_MEMS-1:0] watch_mask;
  logic [KZ_NUM_MEMS-1:0] watch_verdict;

  always @(negedge clk) begin
    if (rst_n && verdict_watch) begin
      if (status.fail_mask != (watch_mask | watch_verdict)) begin
        error($sformatf(
              "fail_mask %h after mask %h and verdicts %h",
              status.fail_mask,
              watch_mask,
              watch_verdict
              ));
      end
      if (status.fail_count != '0 || status.record_count != '0 || status.stopped ||
          status.saturated || status.stop_point != '0 || status.frozen_cycles != '0) begin
        error("a verdict changed a counter, a record or the stop state");
      end
      if (grant_valid || rec_valid || stop) begin
        error("a verdict raised a grant, a record or a stop");
      end
      if (verdict_vec != '0) begin
        verdicts_seen++;
      end
    end
    watch_mask    = status.fail_mask;
    watch_verdict = verdict_vec;
  end

  // ---------------------------------------------------------------------------
  // Stream generation
  // ---------------------------------------------------------------------------
  function automatic int unsigned max_depth(input logic [KZ_NUM_MEMS-1:0] mask,
                                            input bit spare_region);
    int unsigned depth;
    depth = 1;
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      if (mask[m] && (1 << visited_bits(MEM_CFG[m], spare_region)) > depth) begin
        depth = 1 << visited_bits(MEM_CFG[m], spare_region);
      end
    end
    return depth;
  endfunction

  function automatic logic [KZ_TDATA_W-1:0] random_syndrome(input int unsigned mem);
    logic        [KZ_TDATA_W-1:0] value;
    int unsigned                  width;
    width = test_width(MEM_CFG[mem]);
    value = '0;
    while (value == '0) begin
      for (int unsigned b = 0; b < width; b++) begin
        value[b] = ($urandom_range(7) == 0);
      end
    end
    return value;
  endfunction

  function automatic kz_uop_t random_uop(input int unsigned read_permille);
    kz_uop_t uop;
    if ($urandom_range(999) < read_permille) begin
      uop = {1'b0, 1'($urandom), 1'($urandom), 1'b1};
    end else begin
      uop = {1'b1, 1'($urandom), 2'($urandom_range(2))};
    end
    return uop;
  endfunction

  // Companion beside an op, never a same companion beside a write
  function automatic kz_comp_e random_comp(input bit write, input int unsigned comp_permille);
    if (comp_permille == 0 || $urandom_range(999) >= comp_permille) begin
      return KZ_COMP_NONE;
    end
    if (write || $urandom_range(1) == 0) begin
      return KZ_COMP_NEXT;
    end
    return KZ_COMP_SAME;
  endfunction

  // Element-shaped stream with a random element address, 1 to 6 ops per step
  // and a run of consecutive steps in one direction. Companion fails follow
  // the slot's issue rules for the session's port pass.
  task automatic add_ops(
      input int unsigned count, input int unsigned read_permille, input int unsigned fail_permille,
      input logic [KZ_NUM_MEMS-1:0] always_fail = '0, input bit single = 1'b0,
      input int unsigned comp_permille = 0, input int unsigned comp_fail_permille = 0,
      input logic [KZ_NUM_MEMS-1:0] always_comp_fail = '0);
    int unsigned depth;
    int unsigned added;
    int unsigned pass;
    depth = max_depth(run_cfg.session_mask, run_cfg.spare_region);
    pass  = int'(run_cfg.port_pass);
    added = 0;
    while (added < count) begin
      kz_uop_t                           uops   [KZ_OPS_PER_ELEM];
      kz_comp_e                          comps  [KZ_OPS_PER_ELEM];
      int unsigned                       ops;
      int unsigned                       length;
      int unsigned                       first;
      logic        [KZ_UCODE_ADDR_W-1:0] elem;
      bit                                down;
      kz_bg_e                            bg;
      elem   = KZ_UCODE_ADDR_W'($urandom);
      ops    = $urandom_range(KZ_OPS_PER_ELEM, 1);
      down   = 1'($urandom);
      bg     = kz_bg_e'($urandom_range(3));
      length = $urandom_range(48, 1);
      first  = $urandom_range(depth - 1);
      foreach (uops[j]) uops[j] = random_uop(read_permille);
      foreach (comps[j]) comps[j] = random_comp(uops[j].write, comp_permille);
      for (int unsigned i = 0; i < length && added < count; i++) begin
        int unsigned step;
        step = (first + i) % depth;
        for (int unsigned j = 0; j < ops && added < count; j++) begin
          stream_op_t item;
          item              = '{default: '0};
          item.op.valid     = 1'b1;
          item.op.write     = uops[j].write;
          item.op.pol       = uops[j].write ? {2{uops[j].arg[2]}}
                                            : {uops[j].arg[1], uops[j].arg[2]};
          item.op.lanes     = uops[j].write ? kz_lanes_e'(uops[j].arg[1:0]) : KZ_LANES_ALL;
          item.op.down      = down;
          item.op.bg        = bg;
          item.op.step      = KZ_STEP_W'(step);
          item.op.comp      = comps[j];
          item.ctx.session  = run_cfg.session;
          item.ctx.port_pass = run_cfg.port_pass;
          item.ctx.bg       = bg;
          item.ctx.elem     = elem;
          item.ctx.op_idx   = KZ_OP_IDX_W'(j);
          item.ctx.uop      = uops[j];
          item.ctx.comp     = comps[j];
          item.ctx.down     = down;
          item.ctx.step     = KZ_STEP_W'(step);
          if (comps[j] != KZ_COMP_NONE) begin
            item.op.comp_pol = 2'($urandom);
          end
          if (!uops[j].write) begin
            for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
              bit active;
              bit hit;
              active = run_cfg.session_mask[m] && step_active(
                  MEM_CFG[m], run_cfg.spare_region, run_cfg.order == KZ_ORDER_FAST_ROW, down, step);
              hit = always_fail[m] || ($urandom_range(999) < fail_permille);
              if (active && hit) begin
                item.fails[m]    = 1'b1;
                item.syndrome[m] = random_syndrome(m);
              end
            end
          end
          if (comps[j] != KZ_COMP_NONE) begin
            for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
              bit active;
              bit hit;
              active = run_cfg.session_mask[m] && step_active(
                  MEM_CFG[m], run_cfg.spare_region, run_cfg.order == KZ_ORDER_FAST_ROW, down, step)
                  && comp_issued(
                  MEM_CFG[m], pass, uops[j].write, comps[j], run_cfg.spare_region, step);
              hit = always_comp_fail[m] || ($urandom_range(999) < comp_fail_permille);
              if (active && hit) begin
                item.comp_fails[m]    = 1'b1;
                item.comp_syndrome[m] = random_syndrome(m);
              end
            end
          end
          // Keep one failing read per op, picked at random
          if (single && item.comp_fails != '0) begin
            int unsigned keep;
            keep = $urandom_range(2 * KZ_NUM_MEMS - 1);
            while (!(keep % 2 == 0 ? item.fails[keep/2] : item.comp_fails[keep/2])) begin
              keep = (keep + 1) % (2 * KZ_NUM_MEMS);
            end
            if (keep % 2 == 0) begin
              item.fails = '0;
              item.comp_fails = '0;
              item.fails[keep/2] = 1'b1;
            end else begin
              item.fails = '0;
              item.comp_fails = '0;
              item.comp_fails[keep/2] = 1'b1;
            end
          end else if (single && item.fails != '0) begin
            int unsigned keep;
            keep = $urandom_range(KZ_NUM_MEMS - 1);
            while (!item.fails[keep]) begin
              keep = (keep + 1) % KZ_NUM_MEMS;
            end
            item.fails = '0;
            item.fails[keep] = 1'b1;
          end
          stream.push_back(item);
          added++;
        end
      end
    end
  endtask

  // One op at a given step with chosen fails, for directed cases. A fail that
  // the slot could not report is a bench error.
  task automatic add_op(input bit write, input kz_comp_e comp, input int unsigned step,
                        input bit down, input logic [KZ_NUM_MEMS-1:0] fails,
                        input logic [KZ_NUM_MEMS-1:0] comp_fails);
    stream_op_t item;
    int unsigned pass;
    pass               = int'(run_cfg.port_pass);
    item               = '{default: '0};
    item.op.valid      = 1'b1;
    item.op.write      = write;
    item.op.down       = down;
    item.op.step       = KZ_STEP_W'(step);
    item.op.comp       = comp;
    item.op.comp_pol   = (comp == KZ_COMP_NONE) ? 2'b00 : 2'b01;
    item.ctx.session   = run_cfg.session;
    item.ctx.port_pass = run_cfg.port_pass;
    item.ctx.elem      = KZ_UCODE_ADDR_W'(stream.size());
    item.ctx.op_idx    = KZ_OP_IDX_W'(write);
    item.ctx.uop       = write ? KZ_UOP_W1 : KZ_UOP_R0;
    item.ctx.comp      = comp;
    item.ctx.down      = down;
    item.ctx.step      = KZ_STEP_W'(step);
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      if (fails[m]) begin
        if (write) begin
          error("directed op fails a primary read beside a write");
        end
        item.fails[m]    = 1'b1;
        item.syndrome[m] = random_syndrome(m);
      end
      if (comp_fails[m]) begin
        if (!comp_issued(MEM_CFG[m], pass, write, comp, run_cfg.spare_region, step)) begin
          error($sformatf("directed companion fail on memory %0d is never issued", m));
        end
        item.comp_fails[m]    = 1'b1;
        item.comp_syndrome[m] = random_syndrome(m);
      end
    end
    stream.push_back(item);
  endtask

  // Pass end with a random set of failing signatures among the session's
  // memories, none at one time in four
  task automatic add_pass_end();
    stream_op_t item;
    item             = '{default: '0};
    item.op.pass_end = 1'b1;
    item.op.pass     = KZ_PASS_TEST;
    item.ctx.session = run_cfg.session;
    if ($urandom_range(3) != 0) begin
      for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
        item.verdict[m] = run_cfg.session_mask[m] && ($urandom_range(2) == 0);
      end
    end
    stream.push_back(item);
  endtask

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic begin_run(input logic record_en, input logic [KZ_NUM_MEMS-1:0] mask,
                           input kz_stop_e mode = KZ_STOP_NONE,
                           input logic [KZ_COUNT_W-1:0] count = '0);
    @(posedge clk);
    run_cfg.order        <= kz_order_e'($urandom_range(1));
    run_cfg.raw          <= 1'($urandom);
    run_cfg.spare_region <= 1'b0;
    run_cfg.record_en    <= record_en;
    run_cfg.session_mask <= mask;
    run_cfg.session      <= '0;
    run_cfg.port_pass    <= '0;
    stop_mode            <= mode;
    stop_count           <= count;
    start                <= 1'b1;
    session_start        <= 1'b1;
    @(posedge clk);
    start         <= 1'b0;
    session_start <= 1'b0;
    // Let the stop of an earlier run clear before the sequencer looks at it
    @(posedge clk);
    ref_clear_run();
    tb_frozen_cycles  = 0;
    tb_pause_cycles   = 0;
    credit_low_cycles = 0;
    seq_halted        = 1'b0;
    seq_enable        = 1'b1;
  endtask

  // A further session of the same run, started once the previous one is idle
  task automatic begin_session(input logic [KZ_NUM_MEMS-1:0] mask, input bit spare_region,
                               input logic [KZ_SESSION_W-1:0] session,
                               input logic [KZ_PORT_PASS_W-1:0] port_pass = '0);
    @(posedge clk);
    run_cfg.session_mask <= mask;
    run_cfg.spare_region <= spare_region;
    run_cfg.session      <= session;
    run_cfg.port_pass    <= port_pass;
    session_start        <= 1'b1;
    @(posedge clk);
    session_start <= 1'b0;
  endtask

  // Waits for the stream to be issued (or cut by stop) and diagnosis to idle
  task automatic end_session();
    int unsigned waited;
    waited = 0;
    while ((stream.size() != 0 && !seq_halted) || !idle || seq_op.valid) begin
      @(posedge clk);
      waited++;
      if (waited > RUN_TIMEOUT) begin
        error("timeout waiting for the session to end");
        return;
      end
    end
    stream.delete();
    @(posedge clk);
  endtask

  task automatic drain_all();
    int unsigned waited;
    drain_enable   = 1'b1;
    drain_permille = 1000;
    stall_enable   = 1'b0;
    stall_left     = 0;
    waited         = 0;
    while (rec_valid) begin
      @(posedge clk);
      waited++;
      if (waited > RUN_TIMEOUT) begin
        error("timeout draining records");
        return;
      end
    end
    @(posedge clk);
  endtask

  task automatic check_status(input bit check_records);
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      if (status.fail_count[m] != KZ_COUNT_W'(ref_count[m])) begin
        error($sformatf("fail_count[%0d] %0d, expected %0d", m, status.fail_count[m], ref_count[m]
              ));
      end
    end
    if (status.fail_mask != ref_mask) begin
      error($sformatf("fail_mask %h, expected %h", status.fail_mask, ref_mask));
    end
    if (status.stopped != ref_stopped || stop != ref_stopped) begin
      error($sformatf("stopped %0d, expected %0d", status.stopped, ref_stopped));
    end
    if (ref_stopped && status.stop_point != ref_stop_point) begin
      error($sformatf("stop_point %h, expected %h", status.stop_point, ref_stop_point));
    end
    if (status.frozen_cycles != tb_frozen_cycles) begin
      error($sformatf("frozen_cycles %0d, expected %0d", status.frozen_cycles, tb_frozen_cycles));
    end
    if (status.pause_cycles != tb_pause_cycles) begin
      error($sformatf("pause_cycles %0d, expected %0d", status.pause_cycles, tb_pause_cycles));
    end
    if (check_records && ref_records.size() != 0) begin
      error($sformatf("%0d expected records never arrived", ref_records.size()));
    end
  endtask

  task automatic reset_models();
    stream.delete();
    ref_records.delete();
    ref_clear_run();
    ref_seq          = 0;
    seq_enable       = 1'b0;
    seq_halted       = 1'b0;
    last_read_cycle  = -100;
    last_end_cycle   = -100;
    last_grant_cycle = -100;
  endtask

  task automatic report(input string name, input int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Random fails over two sessions with random drain and long stalls
  task automatic test_record_random(input int unsigned ops, input int unsigned fail_permille,
                                    input int unsigned drain_rate);
    int unsigned errors_before;
    errors_before  = errors;
    drain_enable   = 1'b1;
    drain_permille = drain_rate;
    stall_enable   = 1'b1;
    pause_permille = 5;
    begin_run(1'b1, 16'hFFFF);
    add_ops(ops, 600, fail_permille);
    end_session();
    begin_session(16'h5A5A, 1'b1, 1);
    add_ops(ops / 2, 600, fail_permille);
    end_session();
    drain_all();
    check_status(1'b1);
    pause_permille = 0;
    report($sformatf(
           "record_random fail=%0d/1000 drain=%0d/1000 frozen=%0d",
           fail_permille,
           drain_rate,
           tb_frozen_cycles
           ), errors_before);
  endtask

  // Each failing op fails one memory, so every op holds its own queue entry
  task automatic test_disjoint();
    int unsigned errors_before;
    errors_before  = errors;
    drain_enable   = 1'b1;
    drain_permille = 250;
    stall_enable   = 1'b1;
    begin_run(1'b1, 16'hFFFF);
    add_ops(5000, 800, 500, '0, 1'b1);
    end_session();
    drain_all();
    check_status(1'b1);
    report($sformatf("disjoint_fails frozen=%0d", tb_frozen_cycles), errors_before);
  endtask

  // Every memory fails every read, so records are written on every cycle
  task automatic test_back_to_back();
    int unsigned errors_before;
    errors_before  = errors;
    drain_enable   = 1'b1;
    drain_permille = 1000;
    stall_enable   = 1'b0;
    write_run_peak = 0;
    begin_run(1'b1, 16'hFFFF);
    add_ops(200, 1000, 1000);
    end_session();
    drain_all();
    check_status(1'b1);
    if (write_run_peak < KZ_FIFO_DEPTH) begin
      error($sformatf("longest run of back-to-back records %0d", write_run_peak));
    end
    report("back_to_back", errors_before);
  endtask

  // Reads in flight alone must never withdraw credit
  task automatic test_fail_free();
    int unsigned errors_before;
    errors_before = errors;
    drain_enable  = 1'b1;
    begin_run(1'b1, 16'hFFFF);
    add_ops(4000, 1000, 0);
    end_session();
    check_status(1'b1);
    if (credit_low_cycles != 0 || tb_frozen_cycles != 0) begin
      error($sformatf("fail-free march lost credit in %0d cycles", credit_low_cycles));
    end
    report("fail_free_credit", errors_before);
  endtask

  // Go/no-go with more than 65,535 fails on one memory
  task automatic test_go_nogo();
    int unsigned errors_before;
    int unsigned writes_before;
    errors_before = errors;
    writes_before = writes_total;
    drain_enable  = 1'b0;
    begin_run(1'b0, 16'hFFFF);
    add_ops(70000, 1000, 2, 16'h0002);
    end_session();
    check_status(1'b1);
    if (ref_count[1] <= 65535) begin
      error("go/no-go stream too short");
    end
    if (credit_low_cycles != 0 || writes_total != writes_before || rec_valid) begin
      error("go/no-go run froze or wrote records");
    end
    report($sformatf("go_nogo_count mem1=%0d", ref_count[1]), errors_before);
  endtask

  // Counter saturation from a preloaded value
  task automatic test_saturation();
    int unsigned errors_before;
    logic [KZ_NUM_MEMS-1:0][KZ_COUNT_W-1:0] preload;
    errors_before = errors;
    drain_enable  = 1'b0;
    begin_run(1'b0, 16'h0006);
    seq_enable = 1'b0;
    preload    = '0;
    preload[1] = KZ_COUNT_W'(COUNT_MAX - SAT_HEADROOM);
    preload[2] = KZ_COUNT_W'(COUNT_MAX - 100);
    @(negedge clk);
    force dut.u_intake.fail_count_q = preload;
    @(negedge clk);
    release dut.u_intake.fail_count_q;
    ref_count[1] = COUNT_MAX - SAT_HEADROOM;
    ref_count[2] = COUNT_MAX - 100;
    seq_enable   = 1'b1;
    add_ops(40, 1000, 0, 16'h0006);
    end_session();
    check_status(1'b1);
    if (!status.saturated || ref_count[1] != COUNT_MAX) begin
      error($sformatf("counter 1 at %0d, saturated %0d", status.fail_count[1], status.saturated));
    end
    report("counter_saturation", errors_before);
  endtask

  // Stop on the nth fail, in record order
  task automatic test_stop(input kz_stop_e mode, input logic [KZ_COUNT_W-1:0] count,
                           input logic record_en);
    int unsigned errors_before;
    errors_before  = errors;
    drain_enable   = 1'b1;
    drain_permille = 500;
    stall_enable   = 1'b0;
    begin_run(record_en, 16'hFFFF, mode, count);
    add_ops(3000, 800, 60);
    end_session();
    drain_all();
    check_status(1'b1);
    if (!ref_stopped) begin
      error("stream ended before the stop point");
    end
    report($sformatf("stop mode=%0d n=%0d record=%0d", mode, count, record_en), errors_before);
  endtask

  // Abort while the march is frozen on a full FIFO, or in full flow
  task automatic test_abort(input bit frozen, input bit companions = 1'b0);
    int unsigned errors_before;
    int unsigned waited;
    longint      took;
    errors_before  = errors;
    drain_enable   = !frozen;
    drain_permille = 600;
    stall_enable   = 1'b0;
    begin_run(1'b1, 16'hFFFF);
    if (companions) begin
      add_ops(4000, 700, frozen ? 150 : 30, '0, 1'b0, 700, frozen ? 150 : 30);
    end else begin
      add_ops(4000, 900, frozen ? 150 : 30);
    end
    waited = 0;
    while (frozen && !(seq_frozen && status.record_count == 6'(KZ_FIFO_DEPTH)) &&
           waited < RUN_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= RUN_TIMEOUT) begin
      error("march never froze");
    end
    wait_cycles(frozen ? 50 : 700);
    @(posedge clk);
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    waited = 0;
    while (!idle && waited < RUN_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    @(negedge clk);
    took = idle_cycle - abort_cycle;
    if (took > longint'(ABORT_BOUND)) begin
      error($sformatf("idle_o %0d cycles after abort, bound %0d", took, ABORT_BOUND));
    end
    stream.delete();
    drain_all();
    ref_records.delete();
    check_status(1'b1);
    report($sformatf(
           "abort frozen=%0d companions=%0d idle after %0d cycles", frozen, companions, took),
           errors_before);
  endtask

  // Go/no-go passes that end with verdicts only. Every pass end must hold
  // idle_o low up to its verdict slot and release it in the cycle after.
  task automatic test_verdict_only();
    int unsigned errors_before;
    longint      expected_idle;
    errors_before = errors;
    verdicts_seen = 0;
    drain_enable  = 1'b1;
    stall_enable  = 1'b0;
    begin_run(1'b0, 16'($urandom_range(16'hFFFF, 1)));
    verdict_watch = 1'b1;
    for (int unsigned pass = 0; pass < 8; pass++) begin
      add_ops($urandom_range(300, 1), 600, 0);
      add_pass_end();
      if (pass % 3 == 2) begin
        add_pass_end();
      end
    end
    end_session();
    expected_idle = last_end_cycle + longint'(KZ_FAIL_LAT) + 1;
    if (idle_cycle != expected_idle) begin
      error($sformatf("idle_o rose in cycle %0d, expected %0d", idle_cycle, expected_idle));
    end
    verdict_watch = 1'b0;
    check_status(1'b1);
    if (verdicts_seen == 0) begin
      error("no verdict reached kz_diag");
    end
    report($sformatf("verdict_only mask=%h", ref_mask), errors_before);
  endtask

  // Verdicts among failing reads with records and stop on the nth fail. The
  // reference model adds the verdicts to fail_mask only.
  task automatic test_verdict_mixed();
    int unsigned errors_before;
    errors_before  = errors;
    drain_enable   = 1'b1;
    drain_permille = 400;
    stall_enable   = 1'b1;
    begin_run(1'b1, 16'hFFFF, KZ_STOP_NTH, 400);
    for (int unsigned pass = 0; pass < 12; pass++) begin
      add_ops($urandom_range(400, 50), 700, 60);
      add_pass_end();
    end
    end_session();
    drain_all();
    check_status(1'b1);
    if (!ref_stopped) begin
      error("stream ended before the stop point");
    end
    report($sformatf("verdict_mixed frozen=%0d", tb_frozen_cycles), errors_before);
  endtask

  // A ROM session right behind a RAM session whose fails are still pending.
  // Its reads never wait for credit and reach no record, counter or stop
  // count, and the verdict of its end marker sets the ROM's fail_mask bit.
  task automatic test_rom_session(input logic [KZ_NUM_MEMS-1:0] roms, input bit fails);
    int unsigned errors_before;
    int unsigned frozen_before;
    int unsigned pending_peak;
    stream_op_t  item;
    errors_before  = errors;
    drain_enable   = 1'b1;
    drain_permille = 100;
    stall_enable   = 1'b1;
    begin_run(1'b1, ~roms, KZ_STOP_NTH, 27'd100000);
    add_ops(600, 800, 200);
    while (stream.size() != 0) @(posedge clk);
    frozen_before = tb_frozen_cycles;
    pending_peak  = 0;
    wait_cycles(5);
    @(posedge clk);
    run_cfg.rom          <= 1'b1;
    run_cfg.session_mask <= roms;
    @(posedge clk);
    for (int unsigned element = 0; element < 2; element++) begin
      for (int unsigned k = 0; k < 256; k++) begin
        item              = '{default: '0};
        item.op.valid     = 1'b1;
        item.op.down      = element[0];
        item.op.step      = KZ_STEP_W'(k);
        item.ctx.session  = run_cfg.session;
        item.ctx.uop      = KZ_UOP_R0;
        item.ctx.down     = element[0];
        item.ctx.step     = KZ_STEP_W'(k);
        stream.push_back(item);
      end
    end
    item             = '{default: '0};
    item.op.pass_end = 1'b1;
    item.verdict     = fails ? roms : '0;
    stream.push_back(item);
    while (stream.size() != 0) begin
      @(posedge clk);
      if (int'(dut.pending_count) > pending_peak) pending_peak = int'(dut.pending_count);
    end
    if (tb_frozen_cycles != frozen_before) begin
      error("a ROM read waited for credit");
    end
    if (pending_peak == 0) begin
      error("no RAM fail was pending during the ROM session");
    end
    end_session();
    @(posedge clk);
    run_cfg.rom <= 1'b0;
    drain_all();
    check_status(1'b1);
    report($sformatf("rom_session roms=%h fails=%0d pending=%0d", roms, fails, pending_peak),
           errors_before);
  endtask

  // Reset in mid-traffic, then a start in the first cycle after reset
  task automatic test_reset_mid_traffic();
    int unsigned errors_before;
    errors_before  = errors;
    drain_enable   = 1'b1;
    drain_permille = 300;
    stall_enable   = 1'b1;
    begin_run(1'b1, 16'hFFFF);
    add_ops(3000, 700, 80);
    wait_cycles(700);
    #(CLK_PERIOD / 4);
    rst_n = 1'b0;
    reset_models();
    wait_cycles(3);
    if (rec_valid || !credit || stop || grant_valid || !idle || status != '0) begin
      error("outputs not at reset values");
    end
    @(negedge clk);
    rst_n = 1'b1;
    start         <= 1'b1;
    session_start <= 1'b1;
    @(posedge clk);
    start         <= 1'b0;
    session_start <= 1'b0;
    ref_clear_run();
    tb_frozen_cycles = 0;
    tb_pause_cycles  = 0;
    seq_halted       = 1'b0;
    seq_enable       = 1'b1;
    add_ops(1500, 700, 50);
    end_session();
    drain_all();
    check_status(1'b1);
    report("reset_mid_traffic", errors_before);
  endtask

  // ---------------------------------------------------------------------------
  // Companion tests
  // ---------------------------------------------------------------------------
  // Companions on every op of a fail-free march must not withdraw credit
  task automatic test_fail_free_companion();
    int unsigned errors_before;
    errors_before = errors;
    drain_enable  = 1'b1;
    begin_run(1'b1, 16'hFFFF);
    add_ops(4000, 500, 0, '0, 1'b0, 1000, 0);
    end_session();
    check_status(1'b1);
    if (credit_low_cycles != 0 || tb_frozen_cycles != 0) begin
      error($sformatf("fail-free march with companions lost credit in %0d cycles", credit_low_cycles
            ));
    end
    report("fail_free_companion_credit", errors_before);
  endtask

  // Memories of at most 1,024 words that take companions (pass 0) or that
  // have the given pass
  function automatic logic [KZ_NUM_MEMS-1:0] pass_mask(input int unsigned pass);
    logic [KZ_NUM_MEMS-1:0] mask = '0;
    for (int unsigned m = 0; m < KZ_NUM_MEMS; m++) begin
      mask[m] = (pass == 0) ? kz_takes_companion(MEM_CFG[m]) : kz_port_passes(MEM_CFG[m]) > pass;
      if (MEM_CFG[m].depth_log2 > 10) mask[m] = 1'b0;
    end
    return mask;
  endfunction

  // Random primary and companion fails in every port pass with random drain
  // and long stalls. The later sessions hold the small multi-port memories
  // alone, so that a deeper memory does not dilute their fails, and every
  // port shows in the records as primary and as companion.
  task automatic test_companion_random(input int unsigned ops, input int unsigned fail_permille,
                                       input int unsigned comp_fail_permille,
                                       input int unsigned drain_rate);
    int unsigned errors_before;
    int unsigned comp_before;
    int unsigned next_before;
    errors_before  = errors;
    comp_before    = comp_records_seen;
    next_before    = next_records;
    ports_seen     = '0;
    drain_enable   = 1'b1;
    drain_permille = drain_rate;
    stall_enable   = 1'b1;
    pause_permille = 5;
    begin_run(1'b1, 16'hFFFF);
    add_ops(ops, 600, fail_permille, '0, 1'b0, 700, comp_fail_permille);
    end_session();
    begin_session(pass_mask(0), 1'b0, 1, 0);
    add_ops(ops / 2, 600, fail_permille, '0, 1'b0, 700, comp_fail_permille);
    end_session();
    for (int unsigned pass = 1; pass < kz_cluster_passes(MEM_CFG); pass++) begin
      begin_session(pass_mask(pass), 1'b0, KZ_SESSION_W'(pass + 1), KZ_PORT_PASS_W'(pass));
      add_ops(ops / 2, 600, fail_permille, '0, 1'b0, 700, comp_fail_permille);
      end_session();
    end
    drain_all();
    check_status(1'b1);
    pause_permille = 0;
    if (comp_records_seen == comp_before || next_records == next_before) begin
      error("no companion record or no next companion record");
    end
    if (ports_seen != 8'hFF) begin
      error($sformatf("ports seen %b, expected every port as primary and companion", ports_seen));
    end
    report($sformatf(
           "companion_random fail=%0d/1000 comp=%0d/1000 drain=%0d/1000 frozen=%0d",
           fail_permille,
           comp_fail_permille,
           drain_rate,
           tb_frozen_cycles
           ), errors_before);
  endtask

  // Every read and every companion fails, so most ops hold both bits of a
  // memory and records are written on every cycle
  task automatic test_companion_both();
    int unsigned errors_before;
    errors_before  = errors;
    drain_enable   = 1'b1;
    drain_permille = 1000;
    stall_enable   = 1'b0;
    write_run_peak = 0;
    begin_run(1'b1, 16'hFFFF);
    add_ops(300, 700, 1000, '0, 1'b0, 1000, 1000);
    end_session();
    drain_all();
    check_status(1'b1);
    if (write_run_peak < KZ_FIFO_DEPTH) begin
      error($sformatf("longest run of back-to-back records %0d", write_run_peak));
    end
    report("companion_both_bits", errors_before);
  endtask

  // Writes with next companions only on the multi-port memories, every
  // companion failing, drained slowly so the FIFO fills on companion fails
  // beside writes
  task automatic test_companion_writes();
    int unsigned errors_before;
    int unsigned full_before;
    errors_before  = errors;
    full_before    = fifo_full_cycles;
    drain_enable   = 1'b1;
    drain_permille = 5;
    stall_enable   = 1'b1;
    begin_run(1'b1, 16'h0461);
    add_ops(400, 0, 0, '0, 1'b0, 1000, 1000);
    end_session();
    drain_all();
    check_status(1'b1);
    if (fifo_full_cycles == full_before || tb_frozen_cycles == 0) begin
      error("companion fails beside writes never filled the FIFO");
    end
    report($sformatf("companion_writes_fifo_full frozen=%0d", tb_frozen_cycles), errors_before);
  endtask

  // A 1R1W register file whose read port is stuck: every read and every
  // companion beside a write fails, drained slowly with stalls
  task automatic test_stuck_read_port();
    int unsigned errors_before;
    int unsigned full_before;
    errors_before  = errors;
    full_before    = fifo_full_cycles;
    drain_enable   = 1'b1;
    drain_permille = 8;
    stall_enable   = 1'b1;
    begin_run(1'b1, 16'h0400);
    add_ops(1200, 500, 0, 16'h0400, 1'b0, 1000, 0, 16'h0400);
    end_session();
    drain_all();
    check_status(1'b1);
    if (fifo_full_cycles == full_before || tb_frozen_cycles == 0) begin
      error("the stuck read port never filled the FIFO");
    end
    report($sformatf("stuck_read_port_1r1w count=%0d frozen=%0d", ref_count[10], tb_frozen_cycles),
           errors_before);
  endtask

  // The nth fail is a companion: later fails of the same op, primary or
  // companion, are neither counted nor recorded
  task automatic test_stop_on_companion();
    int unsigned errors_before;
    kz_ctx_t     stop_ctx;
    errors_before  = errors;
    drain_enable   = 1'b1;
    drain_permille = 500;
    stall_enable   = 1'b0;
    begin_run(1'b1, 16'hFFFF, KZ_STOP_NTH, 2);
    add_op(1'b0, KZ_COMP_NONE, 5, 1'b0, 16'h0008, '0);
    add_op(1'b0, KZ_COMP_SAME, 6, 1'b0, 16'h0020, 16'h0021);
    stop_ctx = stream[1].ctx;
    add_ops(200, 600, 100, '0, 1'b0, 700, 100);
    end_session();
    drain_all();
    check_status(1'b1);
    if (!stop || status.stop_point != stop_ctx) begin
      error("run did not stop on the companion of memory 0");
    end
    if (status.fail_count[3] != 1 || status.fail_count[0] != 1 || status.fail_count[5] != 0 ||
        records_seen == 0) begin
      error($sformatf(
            "counts after the stop: mem3 %0d mem0 %0d mem5 %0d",
            status.fail_count[3],
            status.fail_count[0],
            status.fail_count[5]
            ));
    end
    report("stop_on_companion", errors_before);

    // First fail is a next companion beside a write on the 1R1W memory
    errors_before = errors;
    begin_run(1'b1, 16'hFFFF, KZ_STOP_FIRST, 0);
    add_op(1'b1, KZ_COMP_NEXT, 9, 1'b1, '0, 16'h0400);
    stop_ctx = stream[0].ctx;
    add_ops(200, 600, 100, '0, 1'b0, 700, 100);
    end_session();
    drain_all();
    check_status(1'b1);
    if (!stop || status.stop_point != stop_ctx || status.fail_count[10] != 1 ||
        status.fail_mask != 16'h0400) begin
      error("run did not stop on the companion beside a write");
    end
    report("stop_on_companion_beside_write", errors_before);
  endtask

  // Random stop on the nth fail with companion fails in the stream
  task automatic test_stop_companion_random(input logic [KZ_COUNT_W-1:0] count,
                                            input logic record_en);
    int unsigned errors_before;
    errors_before  = errors;
    drain_enable   = 1'b1;
    drain_permille = 500;
    stall_enable   = 1'b0;
    begin_run(record_en, 16'hFFFF, KZ_STOP_NTH, count);
    add_ops(3000, 700, 80, '0, 1'b0, 700, 80);
    end_session();
    drain_all();
    check_status(1'b1);
    if (!ref_stopped) begin
      error("stream ended before the stop point");
    end
    report($sformatf("stop_companion n=%0d record=%0d", count, record_en), errors_before);
  endtask

  // Counters at the 27-bit maximum: two fails per op on memories 0 and 5,
  // one on memory 3, from preloaded values just below the maximum. Memory 0
  // goes from one below the maximum to the maximum in one op.
  task automatic test_saturation_companion();
    int unsigned                            errors_before;
    logic [KZ_NUM_MEMS-1:0][KZ_COUNT_W-1:0] preload;
    errors_before = errors;
    drain_enable  = 1'b0;
    if (COUNT_MAX != COUNT_MAX_27 || KZ_COUNT_W != 27) begin
      error($sformatf("counter width %0d", KZ_COUNT_W));
    end
    begin_run(1'b0, 16'h0029);
    seq_enable = 1'b0;
    preload    = '0;
    preload[0] = KZ_COUNT_W'(COUNT_MAX_27 - 1);
    preload[3] = KZ_COUNT_W'(COUNT_MAX_27 - 2);
    preload[5] = KZ_COUNT_W'(COUNT_MAX_27 - 6);
    @(negedge clk);
    force dut.u_intake.fail_count_q = preload;
    @(negedge clk);
    release dut.u_intake.fail_count_q;
    ref_count[0] = COUNT_MAX_27 - 1;
    ref_count[3] = COUNT_MAX_27 - 2;
    ref_count[5] = COUNT_MAX_27 - 6;
    seq_enable   = 1'b1;
    for (int unsigned k = 0; k < 3; k++) begin
      add_op(1'b0, KZ_COMP_SAME, 2 * k, 1'b0, 16'h0029, 16'h0021);
    end
    end_session();
    check_status(1'b1);
    if (!status.saturated || status.fail_count[5] != KZ_COUNT_W'(COUNT_MAX_27)) begin
      error($sformatf("memory 5 at %0d, saturated %0d", status.fail_count[5], status.saturated));
    end
    add_op(1'b0, KZ_COMP_SAME, 7, 1'b0, 16'h0029, 16'h0021);
    end_session();
    check_status(1'b1);
    if (!status.saturated || status.fail_count[0] != KZ_COUNT_W'(COUNT_MAX_27) ||
        status.fail_count[3] != KZ_COUNT_W'(COUNT_MAX_27)) begin
      error($sformatf("memories 0 and 3 at %0d and %0d", status.fail_count[0], status.fail_count[3]
            ));
    end
    report("counter_saturation_27bit", errors_before);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    void'($urandom(SEED));
    errors           = 0;
    passed           = 0;
    failed           = 0;
    cycle            = 0;
    buffer_peak      = 0;
    writes_total     = 0;
    write_run        = 0;
    write_run_peak   = 0;
    records_seen     = 0;
    comp_records_seen = 0;
    ports_seen       = '0;
    next_records     = 0;
    fifo_full_cycles = 0;
    stall_left       = 0;
    stall_enable     = 1'b0;
    drain_enable     = 1'b0;
    verdict_watch    = 1'b0;
    verdicts_seen    = 0;
    watch_mask       = '0;
    watch_verdict    = '0;
    drain_permille   = 0;
    pause_permille   = 0;
    idle_cycle       = -1;
    abort_cycle      = 0;
    start            = 1'b0;
    session_start    = 1'b0;
    abort            = 1'b0;
    run_cfg          = '0;
    stop_mode        = KZ_STOP_NONE;
    stop_count       = '0;
    reset_models();
    rst_n = 1'b0;
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);

    test_fail_free();
    test_record_random(4000, 20, 400);
    test_record_random(4000, 150, 150);
    test_record_random(3000, 400, 900);
    test_disjoint();
    test_back_to_back();
    test_stop(KZ_STOP_FIRST, 0, 1'b1);
    test_stop(KZ_STOP_NTH, 0, 1'b1);
    test_stop(KZ_STOP_NTH, 37, 1'b1);
    test_stop(KZ_STOP_NTH, 211, 1'b0);
    test_abort(1'b1);
    test_abort(1'b0);
    test_verdict_only();
    test_verdict_only();
    test_verdict_mixed();
    test_reset_mid_traffic();
    test_saturation();
    test_go_nogo();

    test_fail_free_companion();
    test_companion_random(4000, 20, 20, 400);
    test_companion_random(4000, 100, 150, 150);
    test_companion_both();
    test_companion_writes();
    test_stuck_read_port();
    test_stop_on_companion();
    test_stop_companion_random(37, 1'b1);
    test_stop_companion_random(211, 1'b0);
    test_abort(1'b1, 1'b1);
    test_abort(1'b0, 1'b1);
    test_saturation_companion();

    test_rom_session(16'h0A00, 1'b1);
    test_rom_session(16'h0200, 1'b0);

    $display("fail buffer peak %0d, FIFO full for %0d cycles, %0d records checked", buffer_peak,
             fifo_full_cycles, records_seen);
    $display("diag: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || errors != 0) begin
      $fatal(1, "diag: %0d errors", errors);
    end
    $finish;
  end

endmodule
