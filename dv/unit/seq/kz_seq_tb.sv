// =============================================================================
// kz_seq_tb.sv : kz_seq unit testbench
// =============================================================================

module kz_seq_tb;
  import kz_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  localparam int unsigned PROG_LEN = 32;

  // Transparent timing from the interface specification: B idle cycles in the
  // test pass, and the memory pins driven at S4
  localparam int SPEC_BUBBLES = 4;
  localparam int SPEC_PINS_CYCLE = 4;

  logic                          clk;
  logic                          rst_n;
  logic                          start;
  logic    [       KZ_ALG_W-1:0] alg;
  logic    [                3:0] bg_set;
  logic    [     KZ_PAUSE_W-1:0] pause_cycles;
  logic    [      KZ_LOG2_W-1:0] depth_log2;
  logic    [   KZ_SESSION_W-1:0] session;
  logic                          transparent;
  kz_pass_e                      pass;
  logic                          abort;
  logic                          abort_now;
  logic                          stop;
  logic                          credit;
  logic                          ucode_we;
  logic    [KZ_UCODE_ADDR_W-1:0] ucode_addr;
  logic    [     KZ_UCODE_W-1:0] ucode_data;
  kz_op_t                        op;
  kz_ctx_t                       ctx;
  logic                          busy;
  logic                          done;
  logic                          no_end;
  logic                          pausing;
  logic                          frozen;
  logic                          abort_pending;
  logic                          risk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  kz_seq dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .start_i        (start),
      .alg_i          (alg),
      .bg_set_i       (bg_set),
      .pause_cycles_i (pause_cycles),
      .depth_log2_i   (depth_log2),
      .session_i      (session),
      .transparent_i  (transparent),
      .pass_i         (pass),
      .abort_i        (abort),
      .abort_now_i    (abort_now),
      .stop_i         (stop),
      .credit_i       (credit),
      .ucode_we_i     (ucode_we),
      .ucode_addr_i   (ucode_addr),
      .ucode_data_i   (ucode_data),
      .op_o           (op),
      .ctx_o          (ctx),
      .busy_o         (busy),
      .done_o         (done),
      .no_end_o       (no_end),
      .pausing_o      (pausing),
      .frozen_o       (frozen),
      .abort_pending_o(abort_pending),
      .risk_o         (risk)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int          passed;
  int          failed;
  int          errors;
  string       case_name;
  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic void seed(input int unsigned value);
    rng_state = value * 32'h9E37_79B9 + 32'h1234_5677;
    void'(rnd());
  endfunction

  function automatic void error(input string text);
    errors++;
    if (errors <= 10) begin
      $display("  ERROR %s: %s", case_name, text);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Instruction encoding
  // ---------------------------------------------------------------------------
  // Words are built from the instruction format table directly, not from the
  // package structs, so an error in a struct would show up as a mismatch.
  typedef logic [31:0] word_t;
  typedef word_t prog_t[PROG_LEN];

  localparam word_t W_PAUSE = 32'h4000_0000;
  localparam word_t W_END = 32'hC000_0000;

  localparam string OP_NAMES[10] = '{
      "R0",
      "R1",
      "R10",
      "R01",
      "W0",
      "W1",
      "W0E",
      "W1E",
      "W0O",
      "W1O"
  };

  function automatic logic [3:0] nibble(input string name);
    case (name)
      "R0":    return 4'b0001;
      "R1":    return 4'b0111;
      "R10":   return 4'b0101;
      "R01":   return 4'b0011;
      "W0":    return 4'b1000;
      "W1":    return 4'b1100;
      "W0E":   return 4'b1001;
      "W1E":   return 4'b1101;
      "W0O":   return 4'b1010;
      "W1O":   return 4'b1110;
      default: $fatal(1, "unknown op %s", name);
    endcase
    return 4'b0000;
  endfunction

  function automatic word_t w_loop(input int label);
    return 32'h8000_0000 | word_t'(label);
  endfunction

  // Element from a direction name and a comma-separated op list
  function automatic word_t w_elem(input string dir, input string ops);
    word_t word;
    int    count;
    string name;
    word  = '0;
    count = 0;
    name  = "";
    case (dir)
      "up":    word[29:28] = 2'd0;
      "down":  word[29:28] = 2'd1;
      "any":   word[29:28] = 2'd2;
      default: $fatal(1, "unknown direction %s", dir);
    endcase
    for (int i = 0; i <= ops.len(); i++) begin
      if (i == ops.len() || ops[i] == ",") begin
        word[4*count+:4] = nibble(name);
        count++;
        name = "";
      end else begin
        name = {name, string'(ops[i])};
      end
    end
    word[27:25] = 3'(count);
    return word;
  endfunction

  function automatic word_t w_restore(input word_t word);
    return word | 32'h0100_0000;
  endfunction

  // ---------------------------------------------------------------------------
  // Built-in algorithm listing
  // ---------------------------------------------------------------------------
  function automatic void builtin(input int number, output prog_t prog);
    foreach (prog[i]) prog[i] = W_END;
    case (number)
      1: begin
        prog[0] = w_elem("any", "W0");
        prog[1] = w_elem("up", "R0,W1");
        prog[2] = w_restore(w_elem("up", "R1,W0"));
        prog[3] = w_elem("down", "R0,W1");
        prog[4] = w_restore(w_elem("down", "R1,W0"));
        prog[5] = w_restore(w_elem("any", "R0"));
        prog[6] = w_loop(0);
        prog[7] = W_END;
      end
      2: begin
        prog[0] = w_elem("any", "W0");
        prog[1] = w_elem("up", "R0,W1");
        prog[2] = w_restore(w_elem("down", "R1,W0"));
        prog[3] = w_loop(0);
        prog[4] = W_END;
      end
      3: begin
        prog[0] = w_elem("any", "W0");
        prog[1] = w_elem("up", "R0,W0,R0,R0,W1,R1");
        prog[2] = w_restore(w_elem("up", "R1,W1,R1,R1,W0,R0"));
        prog[3] = w_elem("down", "R0,W0,R0,R0,W1,R1");
        prog[4] = w_restore(w_elem("down", "R1,W1,R1,R1,W0,R0"));
        prog[5] = w_restore(w_elem("any", "R0"));
        prog[6] = w_loop(0);
        prog[7] = W_END;
      end
      4: begin
        prog[0] = w_elem("any", "W0");
        prog[1] = w_elem("up", "R0,W1E,R10,W1O,R1");
        prog[2] = w_restore(w_elem("down", "R1,W0O,R10,W0E,R0"));
        prog[3] = w_loop(0);
        prog[4] = W_END;
      end
      5: begin
        prog[0] = w_elem("any", "W0");
        prog[1] = W_PAUSE;
        prog[2] = w_elem("any", "R0,W1");
        prog[3] = W_PAUSE;
        prog[4] = w_elem("any", "R1");
        prog[5] = w_loop(0);
        prog[6] = W_END;
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Reference expansion
  // ---------------------------------------------------------------------------
  // An item is one expected cycle: an op, a pausing cycle or an idle cycle of
  // a transparent test pass.
  typedef struct {
    bit      pause;
    bit      idle;
    bit      restore_last;
    kz_op_t  op;
    kz_ctx_t ctx;
  } item_t;

  item_t exp_q[$];
  bit    exp_no_end;
  int    exp_lead;
  int    exp_bound;
  int    exp_ops;
  int    exp_idle;
  int    exp_pause_cycles;

  function automatic int max0(input int value);
    return (value > 0) ? value : 0;
  endfunction

  function automatic item_t op_item(
      input logic [3:0] uop, input logic [1:0] bg, input bit down, input logic [KZ_STEP_W-1:0] step,
      input logic [KZ_UCODE_ADDR_W-1:0] elem, input logic [KZ_OP_IDX_W-1:0] index);
    item_t item;
    item.pause        = 1'b0;
    item.idle         = 1'b0;
    item.restore_last = 1'b0;
    item.op           = '0;
    item.ctx          = '0;
    item.op.valid     = 1'b1;
    item.op.write     = uop[3];
    item.op.down      = down;
    item.op.bg        = kz_bg_e'(bg);
    item.op.step      = step;
    if (uop[3]) begin
      item.op.pol = {uop[2], uop[2]};
      item.op.lanes = (uop[1:0] == 2'd1) ? KZ_LANES_EVEN :
                      (uop[1:0] == 2'd2) ? KZ_LANES_ODD : KZ_LANES_ALL;
    end else begin
      item.op.pol[0] = uop[2];
      item.op.pol[1] = uop[1];
      item.op.lanes  = KZ_LANES_ALL;
    end
    item.ctx.session = session;
    item.ctx.bg      = kz_bg_e'(bg);
    item.ctx.elem    = elem;
    item.ctx.op_idx  = index;
    item.ctx.uop     = uop;
    item.ctx.down    = down;
    item.ctx.step    = step;
    return item;
  endfunction

  // Walks the program as the instruction format describes and queues every
  // op and pause cycle. exp_bound is the documented worst-case number of
  // bubble cycles, which is zero unless some element issues for fewer cycles
  // than the control instructions behind it need. A transparent run starts at
  // entry 1 with the solid background. Its prediction pass keeps the reads
  // only, and its test pass idles for B cycles after the first op of every
  // step of an element that holds a write.
  function automatic void expand(input prog_t prog, input logic [3:0] set, input int pause,
                                 input int log2, input bit transp, input kz_pass_e run_pass);
    int    pc;
    int    bg;
    int    depth;
    int    control;
    int    pauses;
    int    last_cycles;
    bit    seen;
    bit    ended;
    item_t pause_item;
    item_t idle_item;

    exp_q.delete();
    exp_no_end        = 1'b0;
    exp_lead          = 0;
    exp_bound         = 0;
    exp_ops           = 0;
    exp_idle          = 0;
    exp_pause_cycles  = 0;
    pause_item        = '{default: '0};
    pause_item.pause  = 1'b1;
    idle_item         = '{default: '0};
    idle_item.idle    = 1'b1;

    pc                = transp ? 1 : 0;
    depth             = 1 << log2;
    control           = 0;
    pauses            = 0;
    last_cycles       = 0;
    seen              = 1'b0;
    ended             = 1'b0;
    bg                = 0;
    for (int b = 3; b >= 0; b--) begin
      if (set[b]) bg = b;
    end

    while (!ended) begin
      if (pc >= PROG_LEN) begin
        exp_no_end = 1'b1;
        ended      = 1'b1;
      end else begin
        case (prog[pc][31:30])
          2'd0: begin
            int count;
            int first_read;
            int cycles;
            bit down;
            bit has_write;
            bit restore;
            count = int'(prog[pc][27:25]);
            if (count == 0) count = 1;
            if (count > 6) count = 6;
            down       = (prog[pc][29:28] == 2'd1);
            restore    = transp && run_pass == KZ_PASS_TEST && prog[pc][24];
            has_write  = 1'b0;
            first_read = -1;
            for (int j = count - 1; j >= 0; j--) begin
              if (prog[pc][4*j+3]) has_write = 1'b1;
              else first_read = j;
            end
            if (!seen) exp_lead = control;
            else exp_bound += max0(control + 1 - last_cycles);
            repeat (pauses * pause) exp_q.push_back(pause_item);
            exp_pause_cycles += pauses * pause;
            cycles = 0;
            for (int k = 0; k < depth; k++) begin
              for (int j = 0; j < count; j++) begin
                item_t item;
                if (transp && run_pass == KZ_PASS_PREDICT && prog[pc][4*j+3]) continue;
                item = op_item(
                    prog[pc][4*j+:4],
                    2'(bg),
                    down,
                    KZ_STEP_W'(k),
                    KZ_UCODE_ADDR_W'(pc),
                    KZ_OP_IDX_W'(j)
                );
                item.op.pass         = transp ? run_pass : KZ_PASS_PREDICT;
                item.op.first        = transp && j == first_read;
                item.restore_last    = restore && k == depth - 1 && j == count - 1;
                exp_q.push_back(item);
                exp_ops++;
                cycles++;
                if (transp && run_pass == KZ_PASS_TEST && j == 0 && has_write) begin
                  repeat (SPEC_BUBBLES) exp_q.push_back(idle_item);
                  exp_idle += SPEC_BUBBLES;
                  cycles += SPEC_BUBBLES;
                end
              end
            end
            last_cycles = cycles;
            control     = 0;
            pauses      = 0;
            seen        = 1'b1;
            pc++;
          end
          2'd1: begin
            pauses++;
            control++;
            pc++;
          end
          2'd2: begin
            int next_bg;
            next_bg = -1;
            control++;
            for (int b = 3; b > bg; b--) begin
              if (set[b]) next_bg = b;
            end
            if (next_bg >= 0) begin
              bg = next_bg;
              pc = int'(prog[pc][4:0]);
            end else begin
              pc++;
            end
          end
          default: ended = 1'b1;
        endcase
      end
    end

    if (!seen) begin
      exp_lead = control;
    end else if (pauses != 0 && pause != 0) begin
      exp_bound += max0(control + 1 - last_cycles);
    end else begin
      exp_bound += max0(control - last_cycles);
    end
    repeat (pauses * pause) exp_q.push_back(pause_item);
    exp_pause_cycles += pauses * pause;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  prog_t ram_image;

  task automatic idle_inputs();
    start        = 1'b0;
    alg          = '0;
    bg_set       = '0;
    pause_cycles = '0;
    depth_log2   = '0;
    session      = '0;
    transparent  = 1'b0;
    pass         = KZ_PASS_PREDICT;
    abort        = 1'b0;
    abort_now    = 1'b0;
    stop         = 1'b0;
    credit       = 1'b1;
    ucode_we     = 1'b0;
    ucode_addr   = '0;
    ucode_data   = '0;
  endtask

  task automatic load_ram(input prog_t prog);
    for (int i = 0; i < PROG_LEN; i++) begin
      @(negedge clk);
      ucode_we   = 1'b1;
      ucode_addr = KZ_UCODE_ADDR_W'(i);
      ucode_data = prog[i];
    end
    @(negedge clk);
    ucode_we  = 1'b0;
    ram_image = prog;
  endtask

  // Credit pattern: random low cycles plus occasional long bursts
  int credit_low_pct;
  int burst_left;

  function automatic logic next_credit();
    if (credit_low_pct == 0) return 1'b1;
    if (burst_left > 0) begin
      burst_left--;
      return 1'b0;
    end
    if (rnd() % 1000 < 8) begin
      burst_left = 4 + int'(rnd() % 40);
      return 1'b0;
    end
    return (rnd() % 100) >= credit_low_pct;
  endfunction

  // ---------------------------------------------------------------------------
  // One run, checked cycle by cycle
  // ---------------------------------------------------------------------------
  // Outputs are sampled and inputs driven at the falling edge. An op seen in
  // cycle t was decided in cycle t-1, so a read needs credit from cycle t-1.
  typedef enum int {
    END_NORMAL,
    END_ABORT,
    END_STOP,
    END_RESET
  } end_e;

  typedef struct {
    string      name;
    int         alg;
    logic [3:0] bg_set;
    int         pause;
    int         log2;
    int         low_pct;
    int         seed;
    end_e       ending;
    int         end_at;       // cycles after start for abort, stop or reset
    bit         transparent;
    kz_pass_e   pass;
    bit         abort_last;   // abort in the cycle that shows the last op
    int         abort2_at;    // second abort, 0 for none
    int         now_at;       // abort_now, 0 for none
    int         expect_done;  // hand-computed done cycle, 0 for none
    int         risk_rise;    // hand-computed risk_o edges, 0 for none
    int         risk_fall;
    bit         restart;      // next case starts in the cycle after done
    string      heading;
    bit         load;
    prog_t      prog;
  } case_t;

  int last_run_cycles;
  bit start_now;

  // A running risk count outlives the run, so a back-to-back start takes it
  // over, with its fall cycle counted from the new start
  bit risk_carry;
  int risk_carry_at;

  task automatic run_case(input case_t tc);
    prog_t prog;
    int    t;
    int    first;
    int    limit;
    int    bubbles;
    int    frozen_cycles;
    int    pausing_cycles;
    int    ops_seen;
    int    idle_seen;
    int    last_item_cycle;
    int    end_cycle;
    int    done_cycle;
    bit    prev_credit;
    bit    done_seen;
    bit    ended_early;
    bit    transp;
    bit    test_run;
    bit    deferred;
    bit    abort_fired;
    int    pending_from;
    bit    risk_exp;
    int    risk_clear_at;
    int    risk_rise;
    int    risk_fall;
    bit    pass_end_exp;
    bit    pending_exp;
    item_t head;

    case_name = tc.name;
    errors    = 0;
    seed(tc.seed);
    credit_low_pct = tc.low_pct;
    burst_left     = 0;
    session        = KZ_SESSION_W'(rnd());

    // The built-in programs of algorithms 1 to 4 are the ones that run
    // transparently
    transp         = tc.transparent && tc.alg >= 1 && tc.alg <= 4;
    test_run       = transp && tc.pass == KZ_PASS_TEST;

    if (tc.alg == 0) prog = ram_image;
    else builtin(tc.alg, prog);
    expand(prog, transp ? 4'b0001 : tc.bg_set, tc.pause, tc.log2, transp, tc.pass);

    // Start pulse, in the first cycle after a reset when one was just released
    if (!start_now) @(negedge clk);
    start_now    = 1'b0;
    start        = 1'b1;
    alg          = KZ_ALG_W'(tc.alg);
    bg_set       = tc.bg_set;
    pause_cycles = KZ_PAUSE_W'(tc.pause);
    depth_log2   = KZ_LOG2_W'(tc.log2);
    transparent  = tc.transparent;
    pass         = tc.pass;
    credit       = next_credit();
    prev_credit  = credit;
    @(negedge clk);
    start           = 1'b0;
    alg             = KZ_ALG_W'(rnd());
    bg_set          = 4'(rnd());
    transparent     = 1'(rnd());
    pass            = kz_pass_e'(rnd());

    first           = 4 + exp_lead;
    limit           = first + 64 + exp_bound + 40 * (exp_q.size() + 1);
    bubbles         = 0;
    frozen_cycles   = 0;
    pausing_cycles  = 0;
    ops_seen        = 0;
    idle_seen       = 0;
    last_item_cycle = 0;
    end_cycle       = -1;
    done_cycle      = -1;
    done_seen       = 1'b0;
    ended_early     = 1'b0;
    deferred        = 1'b0;
    abort_fired     = 1'b0;
    pending_from    = -1;
    risk_exp        = risk_carry;
    risk_clear_at   = risk_carry ? risk_carry_at : -1;
    risk_carry      = 1'b0;
    risk_rise       = -1;
    risk_fall       = -1;

    last_run_cycles = -1;
    for (t = 1; t <= limit; t++) begin
      // Reset in mid-run
      if (tc.ending == END_RESET && t == tc.end_at) begin
        rst_n = 1'b0;
        repeat (3) begin
          @(negedge clk);
          if (busy || done || op.valid || pausing || frozen || no_end || abort_pending || risk) begin
            error("outputs active during reset");
          end
        end
        rst_n = 1'b1;
        if (busy || done || op.valid || pausing || frozen || no_end || abort_pending || risk) begin
          error("outputs active at reset release");
        end
        stop      = 1'b0;
        abort     = 1'b0;
        abort_now = 1'b0;
        start_now = 1'b1;
        break;
      end

      // Content risk: up with a shown test write, down PINS + 1 cycles after
      // the first restore element end that follows it unless a write is shown
      // meanwhile. A run that stops between restore marks leaves it high until
      // the next start.
      if (t == risk_clear_at) begin
        risk_exp      = 1'b0;
        risk_clear_at = -1;
      end
      if (test_run && op.valid && op.write) begin
        risk_exp      = 1'b1;
        risk_clear_at = -1;
      end
      if (risk !== risk_exp)
        error($sformatf("risk_o %0b in cycle %0d, expected %0b", risk, t, risk_exp));
      if (risk && risk_rise < 0) risk_rise = t;
      if (!risk && risk_rise >= 0 && risk_fall < 0) risk_fall = t;

      // Deferred abort
      pending_exp = deferred && pending_from > 0 && t >= pending_from && !done && !done_seen;
      if (abort_pending !== pending_exp) begin
        error($sformatf("abort_pending_o %0b in cycle %0d", abort_pending, t));
      end

      // Checks for cycle t
      if (done_seen) begin
        if (busy || done || op.valid || pausing || frozen || op.pass_end) begin
          error("activity after done");
        end
        if (!transp || tc.restart || t > done_cycle + SPEC_PINS_CYCLE + 2) break;
        @(negedge clk);
        continue;
      end

      if (!busy) error($sformatf("busy low in cycle %0d", t));

      if (done) begin
        done_seen    = 1'b1;
        done_cycle   = t;
        pass_end_exp = transp && !ended_early && !deferred && !exp_no_end;
        if (op.valid || pausing || frozen) error("done together with issue activity");
        if (op.pass_end !== pass_end_exp) begin
          error($sformatf("pass_end %0b, expected %0b", op.pass_end, pass_end_exp));
        end
        if (ended_early) begin
          if (t != end_cycle + 1) error($sformatf("done %0d cycles after stop", t - end_cycle));
          if (no_end) error("no_end after abort or stop");
        end else begin
          if (exp_q.size() != 0) error($sformatf("done with %0d items left", exp_q.size()));
          if (no_end != exp_no_end)
            error($sformatf("no_end %0b, expected %0b", no_end, exp_no_end));
          if (ops_seen == 0 && exp_pause_cycles == 0 && t != 3 + exp_lead) begin
            error($sformatf("done in cycle %0d on an empty program", t));
          end
          bubbles += (ops_seen + pausing_cycles == 0) ? 0 : t - last_item_cycle - 1;
          if (bubbles > exp_bound) begin
            error($sformatf("%0d bubble cycles, documented bound %0d", bubbles, exp_bound));
          end
          if (deferred) begin
            if (t != last_item_cycle + 1) begin
              error($sformatf("done in cycle %0d, last op in cycle %0d", t, last_item_cycle));
            end
          end else if (ops_seen + pausing_cycles != 0 && exp_bound == 0 &&
                       t != first + exp_ops + exp_idle + exp_pause_cycles + frozen_cycles) begin
            error($sformatf(
                  "done in cycle %0d, expected %0d",
                  t,
                  first + exp_ops + exp_idle + exp_pause_cycles + frozen_cycles
                  ));
          end
        end
        if (tc.expect_done != 0 && t != tc.expect_done) begin
          error($sformatf(
                "done in cycle %0d, expected from the specification %0d", t, tc.expect_done));
        end
        last_run_cycles = t;
      end else if (op.pass_end) begin
        error($sformatf("pass_end without done in cycle %0d", t));
      end else if (no_end) begin
        error("no_end without done");
      end else if (ended_early && t > end_cycle) begin
        if (op.valid || pausing || frozen) error("issue after abort or stop");
      end else if (t < first) begin
        if (op.valid || pausing || frozen) error($sformatf("activity in cycle %0d", t));
      end else if (op.valid) begin
        if (exp_q.size() == 0 || exp_q[0].pause || exp_q[0].idle) begin
          error($sformatf("unexpected op in cycle %0d", t));
        end else begin
          head = exp_q.pop_front();
          if (op !== head.op || ctx !== head.ctx) begin
            error($sformatf(
                  "op %0d: got op %h ctx %h, expected op %h ctx %h",
                  ops_seen,
                  op,
                  ctx,
                  head.op,
                  head.ctx
                  ));
          end
          if (!op.write && !prev_credit) error("read issued without credit");
          if (frozen || pausing) error("op together with frozen or pausing");
          if (head.restore_last && risk_clear_at < 0) risk_clear_at = t + SPEC_PINS_CYCLE + 1;
        end
        ops_seen++;
        last_item_cycle = t;
      end else if (frozen) begin
        frozen_cycles++;
        if (pausing) error("frozen and pausing together");
        if (exp_q.size() == 0 || exp_q[0].pause || exp_q[0].idle || exp_q[0].op.write ||
            prev_credit) begin
          error($sformatf("frozen in cycle %0d without a waiting read", t));
        end
        last_item_cycle = t;
      end else if (pausing) begin
        if (exp_q.size() == 0 || !exp_q[0].pause) begin
          error($sformatf("unexpected pausing in cycle %0d", t));
        end else begin
          void'(exp_q.pop_front());
        end
        pausing_cycles++;
        last_item_cycle = t;
      end else if (exp_q.size() != 0 && exp_q[0].idle) begin
        void'(exp_q.pop_front());
        idle_seen++;
        last_item_cycle = t;
      end else if (exp_q.size() != 0) begin
        bubbles++;
        if (exp_bound == 0) error($sformatf("bubble in cycle %0d", t));
      end

      // Inputs for cycle t
      credit = next_credit();
      prev_credit = credit;
      abort = 1'b0;
      if (tc.ending == END_ABORT && !abort_fired &&
          (tc.abort_last ? (ops_seen != 0 && exp_q.size() == 0) : t == tc.end_at)) begin
        abort       = 1'b1;
        abort_fired = 1'b1;
        if (test_run) begin
          // Issue goes on to the end of the first element with the restore
          // mark whose last op is still to come
          int last;
          last = -1;
          foreach (exp_q[i]) begin
            if (last < 0 && exp_q[i].restore_last) last = i;
          end
          if (last >= 0) begin
            exp_q        = exp_q[0:last];
            pending_from = t + 1;
          end
          exp_no_end = 1'b0;
          deferred   = 1'b1;
        end else if (!done_seen) begin
          ended_early = 1'b1;
          end_cycle   = t;
        end
      end
      if (tc.abort2_at != 0 && t == tc.abort2_at) abort = 1'b1;
      abort_now = (tc.now_at != 0 && t == tc.now_at);
      if (abort_now && !ended_early) begin
        ended_early = 1'b1;
        end_cycle   = t;
      end
      if (tc.ending == END_STOP && t == tc.end_at) stop = 1'b1;
      if (tc.ending == END_STOP && t == tc.end_at && !done_seen) begin
        ended_early = 1'b1;
        end_cycle   = t;
      end

      // A restart case stops in a bubble, so the op just shown was op 0 of an
      // element with a write
      if (tc.restart && ended_early && t == end_cycle &&
          (exp_q.size() == 0 || !exp_q[0].idle)) begin
        error($sformatf("cycle %0d of the stop is not a bubble", t));
      end
      @(negedge clk);
    end

    if (t > limit) error("time-out");
    if (tc.ending != END_RESET && !done_seen) error("no done");
    if (tc.ending != END_RESET && risk !== risk_exp) begin
      error($sformatf("risk_o %0b after the run, expected %0b", risk, risk_exp));
    end
    if (pausing_cycles != exp_pause_cycles && !ended_early && tc.ending != END_RESET) begin
      error($sformatf("%0d pausing cycles, expected %0d", pausing_cycles, exp_pause_cycles));
    end
    if (ended_early && ops_seen == 0 && exp_ops != 0 && tc.end_at > first) begin
      error("nothing issued before abort or stop");
    end
    if (tc.risk_rise != 0 && risk_rise != tc.risk_rise) begin
      error($sformatf("risk_o rose in cycle %0d, expected %0d", risk_rise, tc.risk_rise));
    end
    if (tc.risk_fall != 0 && risk_fall != tc.risk_fall) begin
      error($sformatf("risk_o fell in cycle %0d, expected %0d", risk_fall, tc.risk_fall));
    end

    abort     = 1'b0;
    abort_now = 1'b0;
    stop      = 1'b0;

    // Back-to-back start in the first cycle with busy_o low
    if (tc.restart && done_seen) begin
      start_now     = 1'b1;
      risk_carry    = risk_exp && risk_clear_at > t;
      risk_carry_at = risk_clear_at - t;
    end
    if (errors == 0) begin
      passed++;
      $display(
          "  pass %-30s ops %6d  frozen %5d  pausing %4d  idle %4d  bubbles %0d of %0d  %s %0d",
          tc.name, ops_seen, frozen_cycles, pausing_cycles, idle_seen, bubbles, exp_bound,
          (tc.ending == END_RESET) ? "reset" : "done",
          (tc.ending == END_RESET) ? t : last_run_cycles);
    end else begin
      failed++;
      $display("  FAIL %-34s (%0d errors)", tc.name, errors);
    end
  endtask

  function automatic case_t mk(input string name, input int number, input logic [3:0] set,
                               input int pause, input int log2, input int low_pct,
                               input int seed_value, input end_e ending = END_NORMAL,
                               input int end_at = 0);
    case_t tc;
    tc.name        = name;
    tc.alg         = number;
    tc.bg_set      = set;
    tc.pause       = pause;
    tc.log2        = log2;
    tc.low_pct     = low_pct;
    tc.seed        = seed_value;
    tc.ending      = ending;
    tc.end_at      = end_at;
    tc.transparent = 1'b0;
    tc.pass        = KZ_PASS_PREDICT;
    tc.abort_last  = 1'b0;
    tc.abort2_at   = 0;
    tc.now_at      = 0;
    tc.expect_done = 0;
    tc.risk_rise   = 0;
    tc.risk_fall   = 0;
    tc.restart     = 1'b0;
    tc.heading     = "";
    tc.load        = 1'b0;
    return tc;
  endfunction

  // Transparent pass of a built-in algorithm
  function automatic case_t mk_pass(input string name, input int number, input kz_pass_e run_pass,
                                    input int log2, input int low_pct, input int seed_value,
                                    input end_e ending = END_NORMAL, input int end_at = 0);
    case_t tc;
    tc             = mk(name, number, 4'b0001, 0, log2, low_pct, seed_value, ending, end_at);
    tc.transparent = 1'b1;
    tc.pass        = run_pass;
    return tc;
  endfunction

  // Issue cycles per address of each pass, from the run timing table of the
  // transparent marches
  function automatic int spec_cycles(input int number, input kz_pass_e run_pass);
    case (number)
      1:       return (run_pass == KZ_PASS_PREDICT) ? 5 : 25;
      2:       return (run_pass == KZ_PASS_PREDICT) ? 2 : 12;
      3:       return (run_pass == KZ_PASS_PREDICT) ? 17 : 41;
      4:       return (run_pass == KZ_PASS_PREDICT) ? 6 : 18;
      default: return 0;
    endcase
  endfunction

  // The list is built first and run from one call site, which keeps the
  // generated model small.
  case_t cases[$];
  string next_heading = "";

  function automatic void add(input case_t tc);
    tc.heading   = next_heading;
    next_heading = "";
    cases.push_back(tc);
  endfunction

  function automatic void add_with_program(input case_t tc, input prog_t prog);
    tc.load = 1'b1;
    tc.prog = prog;
    add(tc);
  endfunction

  // ---------------------------------------------------------------------------
  // Random microcode
  // ---------------------------------------------------------------------------
  function automatic prog_t random_program(input bit with_end);
    prog_t prog;
    int    length;
    length = 2 + int'(rnd() % 14);
    for (int i = 0; i < PROG_LEN; i++) begin
      int pick;
      pick = int'(rnd() % 100);
      if (pick < 62) begin
        string ops;
        int    count;
        count = 1 + int'(rnd() % 6);
        ops   = OP_NAMES[rnd()%10];
        for (int j = 1; j < count; j++) ops = {ops, ",", OP_NAMES[rnd()%10]};
        prog[i] = w_elem((rnd() % 3 == 0) ? "any" : (rnd() % 2 == 0) ? "up" : "down", ops);
        if (rnd() % 8 == 0) prog[i][24] = 1'b1;
        if (rnd() % 16 == 0) prog[i][27:25] = (rnd() % 2 == 0) ? 3'd0 : 3'd7;
      end else if (pick < 80) begin
        prog[i] = W_PAUSE;
      end else begin
        prog[i] = w_loop(int'(rnd() % PROG_LEN));
      end
      if (with_end && i == length) prog[i] = W_END;
    end
    return prog;
  endfunction

  // ---------------------------------------------------------------------------
  // Test list
  // ---------------------------------------------------------------------------
  localparam string ALG_NAMES[5] = '{"ram", "march_c", "mats_plus", "march_raw", "byte_mask"};
  localparam string PASS_NAMES[2] = '{"predict", "test"};

  initial begin
    prog_t prog;
    case_t tc;
    int    march_c_cycles;

    passed        = 0;
    failed        = 0;
    start_now     = 1'b0;
    risk_carry    = 1'b0;
    risk_carry_at = -1;

    // Built-in algorithms
    next_heading = "Built-in algorithms";
    add(mk("march_c_d64_solid", 1, 4'b0001, 0, 6, 0, 1));
    add(mk("march_c_d64_all_bg_credit", 1, 4'b1111, 0, 6, 30, 2));
    add(mk("march_c_d4096_checker", 1, 4'b0010, 0, 12, 0, 3));
    add(mk("march_c_d4096_credit", 1, 4'b0101, 0, 12, 20, 4));
    add(mk("march_c_d1", 1, 4'b1111, 0, 0, 0, 5));
    add(mk("march_c_d2_credit", 1, 4'b1001, 0, 1, 40, 6));
    add(mk("mats_plus_d64", 2, 4'b0110, 0, 6, 0, 7));
    add(mk("mats_plus_d2_credit", 2, 4'b0101, 0, 1, 50, 8));
    add(mk("mats_plus_d16384_credit", 2, 4'b0001, 0, 14, 15, 9));
    add(mk("march_raw_d64_credit", 3, 4'b0011, 0, 6, 30, 10));
    add(mk("march_raw_d1", 3, 4'b1000, 0, 0, 0, 11));
    add(mk("byte_mask_d64_credit", 4, 4'b1000, 0, 6, 25, 12));
    add(mk("byte_mask_d1_credit", 4, 4'b1111, 0, 0, 60, 13));
    add(mk("retention_d64_pause7", 5, 4'b0110, 7, 6, 0, 14));
    add(mk("retention_d64_pause1_credit", 5, 4'b1111, 1, 6, 30, 15));
    add(mk("retention_pause0", 5, 4'b0011, 0, 6, 10, 16));
    add(mk("retention_d1_pause3", 5, 4'b0001, 3, 0, 0, 17));
    add(mk("retention_d2_pause2_credit", 5, 4'b1010, 2, 1, 50, 18));
    add(mk("empty_bg_set_is_solid", 1, 4'b0000, 0, 3, 0, 19));
    add(mk("alg_7_ends_at_once", 7, 4'b0001, 5, 6, 0, 20));
    add(mk("alg_15_ends_at_once", 15, 4'b1111, 5, 6, 0, 21));

    // Loops with forward and backward labels, pauses in a row, pause before END
    next_heading = "Microcode RAM";
    foreach (prog[i]) prog[i] = 32'h0BAD_F00D;
    prog[0]  = W_PAUSE;
    prog[1]  = w_elem("any", "W1");
    prog[2]  = w_elem("down", "R1,W0,R0");
    prog[3]  = W_PAUSE;
    prog[4]  = W_PAUSE;
    prog[5]  = w_loop(9);
    prog[6]  = w_elem("up", "R01,W1O");
    prog[7]  = w_loop(1);
    prog[8]  = W_END;
    prog[9]  = w_elem("up", "R0");
    prog[10] = w_loop(6);
    prog[11] = W_PAUSE;
    prog[12] = W_END;
    add_with_program(mk("ram_loops_one_bg", 0, 4'b0100, 4, 3, 0, 30), prog);
    add(mk("ram_loops_two_bg", 0, 4'b0011, 4, 3, 25, 31));
    add(mk("ram_loops_three_bg", 0, 4'b1101, 2, 2, 25, 32));
    add(mk("ram_loops_four_bg", 0, 4'b1111, 5, 4, 25, 33));
    add(mk("ram_loops_pause0", 0, 4'b1111, 0, 4, 0, 34));
    add(mk("ram_loops_d1", 0, 4'b1111, 1, 0, 30, 35));
    tc             = mk("ram_transparent_runs_normal", 0, 4'b0011, 4, 3, 0, 41);
    tc.transparent = 1'b1;
    tc.pass        = KZ_PASS_TEST;
    add(tc);

    foreach (prog[i]) prog[i] = w_elem("up", "W0,R0");
    prog[30] = W_PAUSE;
    prog[31] = w_elem("down", "R0");
    add_with_program(mk("ram_missing_end", 0, 4'b0001, 3, 2, 20, 36), prog);
    add(mk("ram_missing_end_pause0", 0, 4'b0001, 0, 0, 0, 37));

    foreach (prog[i]) prog[i] = W_PAUSE;
    prog[2] = w_loop(0);
    add_with_program(mk("ram_no_elements_no_end", 0, 4'b1011, 2, 6, 0, 38), prog);

    foreach (prog[i]) prog[i] = W_END;
    prog[0] = W_PAUSE;
    add_with_program(mk("ram_pause_then_end", 0, 4'b0001, 6, 6, 0, 39), prog);
    prog[0] = W_END;
    add_with_program(mk("ram_end_first", 0, 4'b0001, 6, 6, 0, 40), prog);

    // Random microcode, every eighth program without END
    next_heading = "Random microcode";
    for (int i = 0; i < 40; i++) begin
      seed(100 + i);
      prog = random_program(i % 8 != 7);
      tc = mk(
          $sformatf(
              "ram_random_%0d", i
          ),
          0,
          4'(rnd()),
          int'(rnd() % 4),
          int'(rnd() % 7),
          int'(rnd() % 3) * 25,
          200 + i
      );
      add_with_program(tc, prog);
    end

    // Transparent passes, done cycle from the transparent run timing table
    next_heading = "Transparent passes";
    for (int number = 1; number <= 4; number++) begin
      for (int p = 0; p < 2; p++) begin
        for (int i = 0; i < 2; i++) begin
          int log2;
          log2 = 3 * i;
          tc = mk_pass(
              $sformatf(
                  "%s_%s_d%0d", ALG_NAMES[number], PASS_NAMES[p], 1 << log2
              ),
              number,
              kz_pass_e'(p),
              log2,
              0,
              300 + 10 * number + 2 * p + i
          );
          tc.expect_done = 4 + spec_cycles(number, kz_pass_e'(p)) * (1 << log2);
          add(tc);
        end
        add(mk_pass(
            $sformatf(
                "%s_%s_d64_credit", ALG_NAMES[number], PASS_NAMES[p]
            ),
            number,
            kz_pass_e'(p),
            6,
            30,
            340 + 10 * number + p
            ));
      end
    end

    tc             = mk_pass("march_c_predict_d4096", 1, KZ_PASS_PREDICT, 12, 0, 360);
    tc.expect_done = 4 + 5 * 4096;
    add(tc);
    tc             = mk_pass("march_c_test_d4096", 1, KZ_PASS_TEST, 12, 0, 361);
    tc.expect_done = 4 + 25 * 4096;
    add(tc);

    // First write shown in cycle 9, last W0 of element 2 in cycle 99
    tc             = mk_pass("march_c_test_d8_risk", 1, KZ_PASS_TEST, 3, 0, 362);
    tc.expect_done = 4 + 25 * 8;
    tc.risk_rise   = 9;
    tc.risk_fall   = 99 + 5;
    add(tc);

    // Last W0 of element 2 in cycle 27
    tc             = mk_pass("mats_plus_test_d2_risk", 2, KZ_PASS_TEST, 1, 0, 363);
    tc.expect_done = 4 + 12 * 2;
    tc.risk_rise   = 9;
    tc.risk_fall   = 27 + 5;
    add(tc);

    tc             = mk_pass("transparent_bg_set_solid_only", 1, KZ_PASS_TEST, 3, 0, 364);
    tc.bg_set      = 4'b1111;
    tc.expect_done = 4 + 25 * 8;
    add(tc);
    tc             = mk_pass("transparent_empty_bg_set", 4, KZ_PASS_PREDICT, 3, 0, 365);
    tc.bg_set      = 4'b0000;
    tc.expect_done = 4 + 6 * 8;
    add(tc);
    tc             = mk_pass("transparent_retention_runs_normal", 5, KZ_PASS_TEST, 3, 0, 366);
    tc.bg_set      = 4'b0011;
    tc.pause       = 3;
    add(tc);

    // Aborts in a March C- test pass over 8 words. Element 2 issues in
    // cycles 52 to 99 and element 4 in cycles 148 to 195.
    next_heading = "Transparent abort";
    add(mk_pass("abort_predict_at_once", 1, KZ_PASS_PREDICT, 3, 0, 370, END_ABORT, 20));
    tc        = mk_pass("abort_now_predict", 1, KZ_PASS_PREDICT, 3, 0, 371);
    tc.now_at = 20;
    add(tc);
    tc             = mk_pass("defer_in_first_element", 1, KZ_PASS_TEST, 3, 0, 372, END_ABORT, 20);
    tc.abort2_at   = 60;
    tc.expect_done = 100;
    add(tc);
    tc             = mk_pass("defer_with_last_op", 1, KZ_PASS_TEST, 3, 0, 373, END_ABORT, 98);
    tc.expect_done = 100;
    add(tc);
    tc             = mk_pass("defer_after_last_op", 1, KZ_PASS_TEST, 3, 0, 374, END_ABORT, 99);
    tc.expect_done = 196;
    add(tc);
    tc             = mk_pass("defer_in_last_element", 1, KZ_PASS_TEST, 3, 0, 375, END_ABORT, 198);
    tc.expect_done = 204;
    add(tc);
    tc             = mk_pass("defer_at_end", 1, KZ_PASS_TEST, 3, 0, 376, END_ABORT);
    tc.abort_last  = 1'b1;
    tc.expect_done = 204;
    add(tc);
    tc             = mk_pass("abort_now_test", 1, KZ_PASS_TEST, 3, 0, 377);
    tc.now_at      = 70;
    tc.expect_done = 71;
    add(tc);
    tc             = mk_pass("abort_now_while_pending", 1, KZ_PASS_TEST, 3, 0, 378, END_ABORT, 20);
    tc.now_at      = 60;
    tc.expect_done = 61;
    add(tc);
    tc             = mk_pass("defer_mats_plus", 2, KZ_PASS_TEST, 3, 0, 379, END_ABORT, 10);
    tc.expect_done = 100;
    add(tc);
    add(mk_pass("defer_march_raw_credit", 3, KZ_PASS_TEST, 4, 30, 380, END_ABORT, 150));
    add(mk_pass("defer_byte_mask_credit", 4, KZ_PASS_TEST, 5, 20, 381, END_ABORT, 200));
    add(mk_pass("stop_in_test", 1, KZ_PASS_TEST, 3, 0, 382, END_STOP, 30));
    add(mk_pass("reset_in_test", 1, KZ_PASS_TEST, 3, 0, 383, END_RESET, 50));
    add(mk_pass("test_right_after_reset", 3, KZ_PASS_TEST, 2, 0, 384));

    // Test passes of March C- over 8 words that end in the cycle after op 0
    // of a step, each followed by a run that starts in the first cycle after
    // done_o. Element 1 shows op 0 of step k in cycle 4 + 6k and element 2 in
    // cycle 52 + 6k. The deferred abort ends at the restore end of element 2,
    // which is not in a bubble, with the risk count still running.
    next_heading = "Restart after a test pass";
    tc             = mk_pass("abort_now_in_bubble", 1, KZ_PASS_TEST, 3, 0, 390);
    tc.now_at      = 70;
    tc.expect_done = 71;
    tc.restart     = 1'b1;
    add(tc);
    tc             = mk_pass("predict_after_abort_now", 1, KZ_PASS_PREDICT, 3, 0, 391);
    tc.expect_done = 4 + 5 * 8;
    add(tc);
    tc             = mk_pass("abort_now_in_first_bubble", 1, KZ_PASS_TEST, 3, 0, 392);
    tc.now_at      = 4;
    tc.expect_done = 5;
    tc.restart     = 1'b1;
    add(tc);
    tc             = mk("march_c_after_abort_now", 1, 4'b0001, 0, 3, 0, 393);
    tc.expect_done = 4 + 10 * 8;
    add(tc);
    tc             = mk_pass("stop_in_bubble", 1, KZ_PASS_TEST, 3, 0, 394, END_STOP, 28);
    tc.expect_done = 29;
    tc.restart     = 1'b1;
    add(tc);
    tc             = mk_pass("predict_after_stop", 1, KZ_PASS_PREDICT, 3, 0, 395);
    tc.expect_done = 4 + 5 * 8;
    add(tc);
    tc             = mk_pass("stop_in_last_bubble", 1, KZ_PASS_TEST, 3, 0, 396, END_STOP, 94);
    tc.expect_done = 95;
    tc.restart     = 1'b1;
    add(tc);
    tc             = mk("march_c_after_stop", 1, 4'b0001, 0, 3, 0, 397);
    tc.expect_done = 4 + 10 * 8;
    add(tc);
    tc             = mk_pass("defer_then_restart", 1, KZ_PASS_TEST, 3, 0, 398, END_ABORT, 60);
    tc.expect_done = 100;
    tc.risk_rise   = 9;
    tc.restart     = 1'b1;
    add(tc);
    tc             = mk_pass("predict_after_defer", 1, KZ_PASS_PREDICT, 3, 0, 399);
    tc.expect_done = 4 + 5 * 8;
    tc.risk_fall   = 3;
    add(tc);

    // Abort, stop and reset in mid-run
    next_heading = "Abort, stop and reset";
    add(mk("abort_mid_element", 1, 4'b0011, 0, 6, 30, 50, END_ABORT, 301));
    add(mk("abort_first_cycle", 1, 4'b0011, 0, 6, 0, 51, END_ABORT, 1));
    add(mk("abort_in_pause", 5, 4'b0001, 40, 4, 0, 52, END_ABORT, 4 + 16 + 10));
    add(mk("abort_while_frozen", 3, 4'b0001, 0, 6, 95, 53, END_ABORT, 200));
    add(mk("stop_mid_element", 1, 4'b1111, 0, 8, 20, 54, END_STOP, 2345));
    add(mk("stop_mid_down_element", 4, 4'b0001, 0, 6, 20, 55, END_STOP, 500));
    add(mk("stop_in_pause", 5, 4'b0011, 30, 4, 0, 60, END_STOP, 4 + 16 + 7));
    add(mk("reset_mid_run", 1, 4'b1111, 0, 6, 30, 56, END_RESET, 700));
    add(mk("run_right_after_reset", 0, 4'b0001, 0, 6, 30, 57));
    add(mk("reset_in_pause", 5, 4'b0001, 50, 4, 0, 58, END_RESET, 4 + 16 + 5));
    add(mk("march_c_right_after_reset", 1, 4'b0001, 0, 6, 0, 59));

    // Run
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    march_c_cycles = 0;

    foreach (cases[i]) begin
      if (cases[i].heading != "") $display("%s", cases[i].heading);
      if (cases[i].load) load_ram(cases[i].prog);
      run_case(cases[i]);
      if (cases[i].name == "march_c_d4096_checker") march_c_cycles = last_run_cycles;
    end

    // March C- target on 4096 words, start to done
    if (march_c_cycles != 10 * 4096 + 4) begin
      $display("  FAIL march_c_d4096 took %0d cycles, expected 10n + 4", march_c_cycles);
      failed++;
    end else begin
      $display("  pass march_c_d4096 start to done in 10n + 4 cycles");
      passed++;
    end

    $display("seq: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "kz_seq unit test failed");
    $finish;
  end

endmodule
