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
  logic    [ KZ_PORT_PASS_W-1:0] port_pass;
  logic                          rom;
  logic                          transparent;
  kz_pass_e                      pass;
  logic                          comp_allowed;
  logic                          abort;
  logic                          abort_now;
  logic                          stop;
  logic                          credit;
  logic                          ucode_we;
  logic                          ucode_comp;
  logic    [KZ_UCODE_ADDR_W-1:0] ucode_addr;
  logic    [     KZ_UCODE_W-1:0] ucode_data;
  kz_op_t                        op;
  kz_ctx_t                       ctx;
  logic                          busy;
  logic                          done;
  logic                          no_end;
  logic                          program_error;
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
      .port_pass_i    (port_pass),
      .rom_i          (rom),
      .transparent_i  (transparent),
      .pass_i         (pass),
      .comp_allowed_i (comp_allowed),
      .abort_i        (abort),
      .abort_now_i    (abort_now),
      .stop_i         (stop),
      .credit_i       (credit),
      .ucode_we_i     (ucode_we),
      .ucode_comp_i   (ucode_comp),
      .ucode_addr_i   (ucode_addr),
      .ucode_data_i   (ucode_data),
      .op_o           (op),
      .ctx_o          (ctx),
      .busy_o         (busy),
      .done_o         (done),
      .no_end_o       (no_end),
      .program_error_o(program_error),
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

  // Companion word: one nibble per op, op 0 in bits 3:0, with the kind in
  // bits 3:2 (1 next, 2 same, 3 reserved) and the expected even and odd lane
  // values in bits 1 and 0
  typedef logic [23:0] comp_word_t;
  typedef comp_word_t comp_prog_t[PROG_LEN];

  function automatic logic [3:0] comp_nibble(input string name);
    logic [1:0] kind;
    string      lanes;
    if (name == "-") return 4'b0000;
    case (name[0])
      "n":     kind = 2'd1;
      "s":     kind = 2'd2;
      "x":     kind = 2'd3;
      default: $fatal(1, "unknown companion %s", name);
    endcase
    lanes = name.substr(1, name.len() - 1);
    case (lanes)
      "0":     return {kind, 2'b00};
      "1":     return {kind, 2'b11};
      "10":    return {kind, 2'b10};
      "01":    return {kind, 2'b01};
      default: $fatal(1, "unknown companion %s", name);
    endcase
    return 4'b0000;
  endfunction

  // Companion word from a comma-separated list, "-" for none
  function automatic comp_word_t c_word(input string comps);
    comp_word_t word;
    int         index;
    string      name;
    word  = '0;
    index = 0;
    name  = "";
    for (int i = 0; i <= comps.len(); i++) begin
      if (i == comps.len() || comps[i] == ",") begin
        word[4*index+:4] = comp_nibble(name);
        index++;
        name = "";
      end else begin
        name = {name, string'(comps[i])};
      end
    end
    return word;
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
      6: begin
        prog[0] = w_elem("any", "W0");
        prog[1] = w_elem("up", "R0,W1");
        prog[2] = w_elem("up", "R1,W0");
        prog[3] = w_elem("down", "R0,W1");
        prog[4] = w_elem("down", "R1,W0");
        prog[5] = w_elem("any", "R0");
        prog[6] = w_loop(0);
        prog[7] = W_END;
      end
      default: ;
    endcase
  endfunction

  // Companions of the built-in algorithms, March C- with a next companion
  // beside every op after the first element and a same companion beside
  // the final reads
  function automatic void builtin_comps(input int number, output comp_prog_t comps);
    foreach (comps[i]) comps[i] = '0;
    if (number == 6) begin
      comps[1] = c_word("n0,n0");
      comps[2] = c_word("n1,n1");
      comps[3] = c_word("n0,n0");
      comps[4] = c_word("n1,n1");
      comps[5] = c_word("s0");
    end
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
  bit    exp_error;
  int    exp_lead;
  int    exp_bound;
  int    exp_ops;
  int    exp_idle;
  int    exp_pause_cycles;

  function automatic int max0(input int value);
    return (value > 0) ? value : 0;
  endfunction

  function automatic item_t op_item(
      input logic [3:0] uop, input logic [3:0] comp, input logic [1:0] bg, input bit down,
      input logic [KZ_STEP_W-1:0] step, input logic [KZ_UCODE_ADDR_W-1:0] elem,
      input logic [KZ_OP_IDX_W-1:0] index);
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
    item.op.comp      = kz_comp_e'(comp[3:2]);
    item.op.comp_pol  = (comp[3:2] == 2'd0) ? 2'b00 : comp[1:0];
    if (uop[3]) begin
      item.op.pol = {uop[2], uop[2]};
      item.op.lanes = (uop[1:0] == 2'd1) ? KZ_LANES_EVEN :
                      (uop[1:0] == 2'd2) ? KZ_LANES_ODD : KZ_LANES_ALL;
    end else begin
      item.op.pol[0] = uop[2];
      item.op.pol[1] = uop[1];
      item.op.lanes  = KZ_LANES_ALL;
    end
    item.ctx.session   = session;
    item.ctx.port_pass = port_pass;
    item.ctx.bg        = kz_bg_e'(bg);
    item.ctx.elem      = elem;
    item.ctx.op_idx    = index;
    item.ctx.uop       = uop;
    item.ctx.comp      = kz_comp_e'(comp[3:2]);
    item.ctx.down      = down;
    item.ctx.step      = step;
    return item;
  endfunction

  // Walks the program as the instruction format describes and queues every
  // op and pause cycle. exp_bound is the documented worst-case number of
  // bubble cycles, which is zero unless some element issues for fewer cycles
  // than the control instructions behind it need. A transparent run starts at
  // entry 1 with the solid background. Its prediction pass keeps the reads
  // only, and its test pass idles for B cycles after the first op of every
  // step of an element that holds a write. An element with an illegal
  // companion ends the program in place of its ops: a companion in a run
  // that does not allow them, a same companion beside a write, the reserved
  // kind, or a next companion in the first element after the start or after
  // a loop jump.
  function automatic void expand(input prog_t prog, input comp_prog_t comps, input logic [3:0] set,
                                 input int pause, input int log2, input bit transp,
                                 input kz_pass_e run_pass, input bit allowed);
    int    pc;
    int    bg;
    int    depth;
    int    control;
    int    pauses;
    int    last_cycles;
    bit    seen;
    bit    ended;
    bit    first_elem;
    item_t pause_item;
    item_t idle_item;

    exp_q.delete();
    exp_no_end        = 1'b0;
    exp_error         = 1'b0;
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
    first_elem        = 1'b1;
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
            bit illegal;
            count = int'(prog[pc][27:25]);
            if (count == 0) count = 1;
            if (count > 6) count = 6;
            illegal = 1'b0;
            for (int j = 0; j < count; j++) begin
              logic [1:0] kind;
              kind = comps[pc][4*j+2+:2];
              if (kind != 2'd0 && !allowed) illegal = 1'b1;
              if (kind == 2'd3) illegal = 1'b1;
              if (kind == 2'd2 && prog[pc][4*j+3]) illegal = 1'b1;
              if (kind == 2'd1 && first_elem) illegal = 1'b1;
            end
            if (illegal) begin
              exp_error = 1'b1;
              ended     = 1'b1;
              break;
            end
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
                    comps[pc][4*j+:4],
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
            first_elem  = 1'b0;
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
              bg         = next_bg;
              pc         = int'(prog[pc][4:0]);
              first_elem = 1'b1;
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

  // ROM session from the ROM testing chapter of the interface specification:
  // an up element and a down element of one read each over n = 2^log2 steps,
  // issued back to back on the solid background with no credit, pause or
  // background loop. The elements carry program addresses 0 and 1 and the
  // read R0.
  function automatic void expand_rom(input int log2);
    exp_q.delete();
    exp_no_end       = 1'b0;
    exp_error        = 1'b0;
    exp_lead         = 0;
    exp_bound        = 0;
    exp_ops          = 0;
    exp_idle         = 0;
    exp_pause_cycles = 0;
    for (int e = 0; e < 2; e++) begin
      for (int k = 0; k < (1 << log2); k++) begin
        exp_q.push_back(op_item(
                        4'b0001, 4'b0000, 2'd0, e == 1, KZ_STEP_W'(k), KZ_UCODE_ADDR_W'(e), '0));
        exp_ops++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  prog_t      ram_image;
  comp_prog_t comp_image;

  task automatic idle_inputs();
    start        = 1'b0;
    alg          = '0;
    bg_set       = '0;
    pause_cycles = '0;
    depth_log2   = '0;
    session      = '0;
    port_pass    = '0;
    rom          = 1'b0;
    transparent  = 1'b0;
    pass         = KZ_PASS_PREDICT;
    comp_allowed = 1'b0;
    abort        = 1'b0;
    abort_now    = 1'b0;
    stop         = 1'b0;
    credit       = 1'b1;
    ucode_we     = 1'b0;
    ucode_comp   = 1'b0;
    ucode_addr   = '0;
    ucode_data   = '0;
  endtask

  // Every instruction write clears the companion word of its entry
  task automatic write_insn(input logic [KZ_UCODE_ADDR_W-1:0] index, input word_t word);
    @(negedge clk);
    ucode_we          = 1'b1;
    ucode_comp        = 1'b0;
    ucode_addr        = index;
    ucode_data        = word;
    ram_image[index]  = word;
    comp_image[index] = '0;
  endtask

  // The bits above the companion word carry noise, which must be ignored
  task automatic write_comp(input logic [KZ_UCODE_ADDR_W-1:0] index, input comp_word_t word);
    @(negedge clk);
    ucode_we          = 1'b1;
    ucode_comp        = 1'b1;
    ucode_addr        = index;
    ucode_data        = {8'(rnd()), word};
    comp_image[index] = word;
  endtask

  task automatic ucode_idle();
    @(negedge clk);
    ucode_we   = 1'b0;
    ucode_comp = 1'(rnd());
    ucode_addr = KZ_UCODE_ADDR_W'(rnd());
    ucode_data = rnd();
  endtask

  task automatic load_ram(input prog_t prog);
    for (int i = 0; i < PROG_LEN; i++) write_insn(KZ_UCODE_ADDR_W'(i), prog[i]);
    ucode_idle();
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

  // A read or a companion needs credit, a plain write does not
  function automatic bit needs_credit(input logic write, input kz_comp_e comp);
    return !write || comp != KZ_COMP_NONE;
  endfunction

  // Credit pool in the manner of the pending queue: at most pool_size credit
  // ops show on op_o in any pool_window consecutive cycles. The credit of
  // cycle t admits an op that shows in cycle t+1, so it is high only while
  // the ops shown in the last pool_window - 1 cycles and cycle t leave room.
  int credit_shown[$];

  function automatic logic pool_credit(input int size, input int window, input int t);
    int held;
    held = 0;
    foreach (credit_shown[i]) begin
      if (credit_shown[i] > t - window) held++;
    end
    return held < size;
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
    bit         rom;          // ROM session
    bit         transparent;
    kz_pass_e   pass;
    bit         abort_last;   // abort in the cycle that shows the last op
    int         abort2_at;    // second abort, 0 for none
    int         now_at;       // abort_now, 0 for none
    int         expect_done;  // hand-computed done cycle, 0 for none
    int         risk_rise;    // hand-computed risk_o edges, 0 for none
    int         risk_fall;
    bit         restart;      // next case starts in the cycle after done
    bit         allowed;      // comp_allowed_i
    bit         write_stall;  // a write with a companion must wait for credit
    bit [63:0]  credit_low;   // credit low in these cycles, high in all others
    int         pool_size;    // credit pool, 0 for the random pattern
    int         pool_window;  // cycles a credit op holds its pool entry
    bit         error_case;   // the listing must end in a program error
    string      heading;
    bit         load;
    prog_t      prog;
    comp_prog_t comps;        // companion words written after the program
    bit [31:0]  comp_mask;
    bit [31:0]  rewrite;      // instruction words written again afterwards
  } case_t;

  int last_run_cycles;
  bit start_now;

  function automatic logic case_credit(input case_t tc, input int t);
    if (tc.pool_size != 0) return pool_credit(tc.pool_size, tc.pool_window, t);
    if (tc.credit_low != '0) return !(t < 64 && tc.credit_low[t]);
    return next_credit();
  endfunction

  // A running risk count outlives the run, so a back-to-back start takes it
  // over, with its fall cycle counted from the new start
  bit risk_carry;
  int risk_carry_at;

  task automatic run_case(input case_t tc);
    prog_t      prog;
    comp_prog_t comps;
    int    t;
    int    first;
    int    limit;
    int    bubbles;
    int    frozen_cycles;
    int    frozen_writes;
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
    credit_shown.delete();
    session        = KZ_SESSION_W'(rnd());
    port_pass      = KZ_PORT_PASS_W'(rnd() % 3);

    // The built-in programs of algorithms 1 to 4 are the ones that run
    // transparently, and a ROM session never does
    transp         = tc.transparent && tc.alg >= 1 && tc.alg <= 4 && !tc.rom;
    test_run       = transp && tc.pass == KZ_PASS_TEST;

    if (tc.alg == 0) begin
      prog  = ram_image;
      comps = comp_image;
    end else begin
      builtin(tc.alg, prog);
      builtin_comps(tc.alg, comps);
    end
    if (tc.rom) begin
      expand_rom(tc.log2);
    end else begin
      expand(prog, comps, transp ? 4'b0001 : tc.bg_set, tc.pause, tc.log2, transp, tc.pass,
             tc.allowed);
    end
    if (tc.error_case && !exp_error) error("the listing does not end in a program error");

    // Start pulse, in the first cycle after a reset when one was just released
    if (!start_now) @(negedge clk);
    start_now    = 1'b0;
    start        = 1'b1;
    alg          = KZ_ALG_W'(tc.alg);
    bg_set       = tc.bg_set;
    pause_cycles = KZ_PAUSE_W'(tc.pause);
    depth_log2   = KZ_LOG2_W'(tc.log2);
    rom          = tc.rom;
    transparent  = tc.transparent;
    pass         = tc.pass;
    comp_allowed = tc.allowed;
    credit       = case_credit(tc, 0);
    prev_credit  = credit;
    @(negedge clk);
    start           = 1'b0;
    rom             = 1'(rnd());
    alg             = KZ_ALG_W'(rnd());
    bg_set          = 4'(rnd());
    transparent     = 1'(rnd());
    pass            = kz_pass_e'(rnd());
    comp_allowed    = 1'(rnd());
    port_pass       = KZ_PORT_PASS_W'(rnd());

    first           = 4 + exp_lead;
    limit           = first + 64 + exp_bound + 40 * (exp_q.size() + 1);
    bubbles         = 0;
    frozen_cycles   = 0;
    frozen_writes   = 0;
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
          if (busy || done || op.valid || pausing || frozen || no_end || program_error ||
              abort_pending || risk) begin
            error("outputs active during reset");
          end
        end
        rst_n = 1'b1;
        if (busy || done || op.valid || pausing || frozen || no_end || program_error ||
            abort_pending || risk) begin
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
        pass_end_exp = (transp || tc.rom) && !ended_early && !deferred && !exp_no_end &&
                       !exp_error;
        if (op.valid || pausing || frozen) error("done together with issue activity");
        if (op.pass_end !== pass_end_exp) begin
          error($sformatf("pass_end %0b, expected %0b", op.pass_end, pass_end_exp));
        end
        if (ended_early) begin
          if (t != end_cycle + 1) error($sformatf("done %0d cycles after stop", t - end_cycle));
          if (no_end) error("no_end after abort or stop");
          if (program_error) error("program error after abort or stop");
        end else begin
          if (exp_q.size() != 0) error($sformatf("done with %0d items left", exp_q.size()));
          if (no_end != exp_no_end)
            error($sformatf("no_end %0b, expected %0b", no_end, exp_no_end));
          if (program_error != exp_error)
            error($sformatf("program_error %0b, expected %0b", program_error, exp_error));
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
      end else if (program_error) begin
        error("program_error without done");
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
          if (needs_credit(op.write, op.comp) && !prev_credit && !tc.rom)
            error("read or companion issued without credit");
          if (frozen || pausing) error("op together with frozen or pausing");
          if (head.restore_last && risk_clear_at < 0) risk_clear_at = t + SPEC_PINS_CYCLE + 1;
        end
        ops_seen++;
        last_item_cycle = t;
      end else if (frozen) begin
        frozen_cycles++;
        if (pausing) error("frozen and pausing together");
        if (tc.rom || exp_q.size() == 0 || exp_q[0].pause || exp_q[0].idle || prev_credit ||
            !needs_credit(
                exp_q[0].op.write, exp_q[0].op.comp
            )) begin
          error($sformatf("frozen in cycle %0d without a waiting read or companion", t));
        end else if (exp_q[0].op.write) begin
          frozen_writes++;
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
      if (op.valid && needs_credit(op.write, op.comp)) credit_shown.push_back(t);
      credit = case_credit(tc, t);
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
    if (tc.write_stall && frozen_writes == 0) error("no write with a companion waited for credit");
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
          "  pass %-30s ops %6d  frozen %5d  pausing %4d  idle %4d  bubbles %0d of %0d  %s %0d%s",
          tc.name, ops_seen, frozen_cycles, pausing_cycles, idle_seen, bubbles, exp_bound,
          (tc.ending == END_RESET) ? "reset" : "done",
          (tc.ending == END_RESET) ? t : last_run_cycles, exp_error ? "  program error" : "");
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
    tc.rom         = 1'b0;
    tc.transparent = 1'b0;
    tc.pass        = KZ_PASS_PREDICT;
    tc.abort_last  = 1'b0;
    tc.abort2_at   = 0;
    tc.now_at      = 0;
    tc.expect_done = 0;
    tc.risk_rise   = 0;
    tc.risk_fall   = 0;
    tc.restart     = 1'b0;
    tc.allowed     = 1'(seed_value);
    tc.write_stall = 1'b0;
    tc.credit_low  = '0;
    tc.pool_size   = 0;
    tc.pool_window = 0;
    tc.error_case  = 1'b0;
    tc.heading     = "";
    tc.load        = 1'b0;
    tc.comps       = '{default: '0};
    tc.comp_mask   = '0;
    tc.rewrite     = '0;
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

  // Run of the companion algorithm with companions allowed
  function automatic case_t mk_comp(input string name, input logic [3:0] set, input int log2,
                                    input int low_pct, input int seed_value,
                                    input end_e ending = END_NORMAL, input int end_at = 0);
    case_t tc;
    tc         = mk(name, 6, set, 0, log2, low_pct, seed_value, ending, end_at);
    tc.allowed = 1'b1;
    return tc;
  endfunction

  // Run of the instruction RAM that must end in a program error
  function automatic case_t mk_error(input string name, input logic [3:0] set, input int pause,
                                     input int log2, input bit allowed, input int seed_value,
                                     input int done_cycle);
    case_t tc;
    tc             = mk(name, 0, set, pause, log2, 0, seed_value);
    tc.allowed     = allowed;
    tc.error_case  = 1'b1;
    tc.expect_done = done_cycle;
    return tc;
  endfunction

  // ROM session over n = 2^log2 steps with random run inputs beside it, which
  // it must ignore. Its done cycle is 4 + 2n.
  function automatic case_t mk_rom(input string name, input int log2, input int low_pct,
                                   input int seed_value, input end_e ending = END_NORMAL,
                                   input int end_at = 0);
    case_t tc;
    seed(seed_value);
    tc             = mk(name, int'(rnd() % 16), 4'(rnd()), int'(rnd() % 8), log2, low_pct,
                        seed_value, ending, end_at);
    tc.rom         = 1'b1;
    tc.transparent = 1'(rnd());
    tc.pass        = kz_pass_e'(rnd());
    if (ending == END_NORMAL) tc.expect_done = 4 + 2 * (1 << log2);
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

  // Program first, then every companion word that is not empty
  function automatic void add_with_comps(input case_t tc, input prog_t prog,
                                         input comp_prog_t comps);
    tc.comps = comps;
    foreach (comps[i]) tc.comp_mask[i] = (comps[i] != '0);
    add_with_program(tc, prog);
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

  // Companions on random programs. Only some entries carry companion words,
  // and same companions beside writes and the reserved kind are rare, so
  // many programs run several elements before an error, if any.
  function automatic comp_prog_t random_comps(input prog_t prog);
    comp_prog_t comps;
    foreach (comps[i]) begin
      comps[i] = '0;
      if (rnd() % 5 < 2) begin
        for (int j = 0; j < 6; j++) begin
          int         pick;
          logic [1:0] kind;
          pick = int'(rnd() % 100);
          if (pick < 50) kind = 2'd0;
          else if (pick < 75) kind = 2'd1;
          else if (pick < 98) kind = 2'd2;
          else kind = 2'd3;
          if (kind == 2'd2 && prog[i][4*j+3] && rnd() % 8 != 0) kind = 2'd0;
          comps[i][4*j+:4] = {kind, 2'(rnd())};
        end
      end
    end
    return comps;
  endfunction

  // ---------------------------------------------------------------------------
  // Test list
  // ---------------------------------------------------------------------------
  localparam string ALG_NAMES[5] = '{"ram", "march_c", "mats_plus", "march_raw", "byte_mask"};
  localparam string PASS_NAMES[2] = '{"predict", "test"};

  initial begin
    prog_t      prog;
    comp_prog_t comps;
    case_t      tc;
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

    // Companion algorithm. Element 0 issues in cycles 4 to 3 + n, so a
    // run without companions allowed ends in cycle 4 + n.
    next_heading = "Companion algorithm";
    tc             = mk_comp("comp_d64_solid", 4'b0001, 6, 0, 500);
    tc.expect_done = 4 + 10 * 64;
    add(tc);
    tc             = mk_comp("comp_d8_two_bg", 4'b0101, 3, 0, 501);
    tc.expect_done = 4 + 2 * 10 * 8;
    add(tc);
    tc             = mk_comp("comp_d64_all_bg_credit", 4'b1111, 6, 30, 502);
    tc.write_stall = 1'b1;
    add(tc);
    tc             = mk_comp("comp_d8_checker_credit", 4'b0010, 3, 50, 503);
    tc.write_stall = 1'b1;
    add(tc);
    add(mk_comp("comp_d2_all_bg_credit", 4'b1111, 1, 40, 504));
    add(mk_comp("comp_d1_all_bg", 4'b1111, 0, 0, 505));
    add(mk_comp("comp_d1024_credit", 4'b1001, 10, 20, 506));
    tc             = mk_comp("comp_d4096_checker", 4'b0010, 12, 0, 507);
    tc.expect_done = 4 + 10 * 4096;
    add(tc);
    tc             = mk_comp("comp_not_allowed", 4'b0011, 3, 0, 508);
    tc.allowed     = 1'b0;
    tc.error_case  = 1'b1;
    tc.expect_done = 4 + 8;
    add(tc);
    tc             = mk_comp("comp_transparent_runs_normal", 4'b0011, 3, 20, 509);
    tc.transparent = 1'b1;
    tc.pass        = KZ_PASS_TEST;
    add(tc);
    add(mk_comp("comp_stop_mid_element", 4'b0011, 6, 20, 510, END_STOP, 300));
    add(mk_comp("comp_abort_while_frozen", 4'b0001, 6, 95, 511, END_ABORT, 200));

    // A write with a companion takes credit also in a session of single-port
    // memories, where no memory issues the companion, because the sequencer
    // sees only the companion field. At D_max = 4 element 0 issues in cycles
    // 4 to 7. Credit low in cycle 3 leaves the plain write alone, credit low
    // in cycle 7 holds the first write with a companion for one cycle.
    next_heading = "Companion credit on single-port memories";
    foreach (prog[i]) prog[i] = W_END;
    foreach (comps[i]) comps[i] = '0;
    prog[0]        = w_elem("any", "W0");
    prog[1]        = w_elem("up", "W1");
    comps[1]       = c_word("n0");
    tc             = mk("comp_write_credit_edge", 0, 4'b0001, 0, 2, 0, 512);
    tc.allowed     = 1'b1;
    tc.write_stall = 1'b1;
    tc.credit_low  = 64'h88;
    tc.expect_done = 4 + 4 + 1 + 4;
    add_with_comps(tc, prog, comps);

    // A pool of 16 entries held for 20 cycles admits 16 writes with a
    // companion and then freezes 5 cycles, so 64 of them take three waits.
    // The plain writes after them meet the full pool and never wait.
    prog[2]        = w_elem("up", "W0");
    tc             = mk("comp_write_credit_pool", 0, 4'b0001, 0, 6, 0, 513);
    tc.allowed     = 1'b1;
    tc.write_stall = 1'b1;
    tc.pool_size   = KZ_PENDING_DEPTH;
    tc.pool_window = 20;
    tc.expect_done = 4 + 64 + 64 + 3 * (20 + 1 - KZ_PENDING_DEPTH) + 64;
    add_with_comps(tc, prog, comps);

    // Companion words in the instruction RAM: written, cleared by an
    // instruction write to their entry, and written alone. Words beside
    // pause, loop and end entries have no effect.
    next_heading = "Companion RAM";
    foreach (prog[i]) prog[i] = W_END;
    foreach (comps[i]) comps[i] = c_word("s1,n0,x1,s10,n01,n1");
    prog[0]  = w_elem("any", "W1");
    prog[1]  = w_elem("up", "R1,W0E,R10");
    prog[2]  = W_PAUSE;
    prog[3]  = w_elem("down", "R10,W0,R0,W1O");
    prog[4]  = w_loop(0);
    prog[5]  = w_elem("any", "R01");
    prog[6]  = W_END;
    comps[0] = '0;
    comps[1] = c_word("n1,n01,s10");
    comps[3] = c_word("n10,-,s0,n1");
    comps[5] = c_word("s01");
    comps[7] = '0;
    tc       = mk("ram_comp_words", 0, 4'b0111, 2, 3, 25, 520);
    tc.allowed = 1'b1;
    add_with_comps(tc, prog, comps);
    tc         = mk("ram_comp_cleared", 0, 4'b0011, 1, 3, 0, 521);
    tc.allowed = 1'b1;
    tc.rewrite = 32'h0000_0002;
    add(tc);
    tc           = mk("ram_comp_written_alone", 0, 4'b1001, 0, 2, 30, 522);
    tc.allowed   = 1'b1;
    tc.comps[1]  = c_word("s1,-,n0");
    tc.comps[3]  = c_word("-,n1,-,n1");
    tc.comp_mask = 32'h0000_000A;
    add(tc);
    tc           = mk("ram_comp_write_then_clear", 0, 4'b0001, 0, 2, 0, 523);
    tc.allowed   = 1'b1;
    tc.comps[1]  = c_word("n0,n0,n0");
    tc.comps[3]  = c_word("s1");
    tc.comp_mask = 32'h0000_000A;
    tc.rewrite   = 32'h0000_0008;
    add(tc);

    // Fields past the op count are ignored, also with companions not allowed
    foreach (prog[i]) prog[i] = W_END;
    foreach (comps[i]) comps[i] = '0;
    prog[0]         = w_elem("any", "W0");
    prog[1]         = w_elem("up", "R0,W1");
    prog[1][23:8]   = 16'h8C8C;
    prog[2]         = w_elem("down", "R1");
    prog[2][27:25]  = 3'd0;
    prog[2][7:4]    = nibble("W0");
    prog[3]         = w_elem("any", "R1,W0,R0,W1,R1,W0");
    prog[3][27:25]  = 3'd7;
    comps[1]        = c_word("-,-,s0,x1,n0,s1");
    comps[2]        = c_word("n1,s0");
    comps[3]        = c_word("n1,-,s0,-,n1,-");
    tc              = mk("ram_comp_past_count", 0, 4'b0011, 0, 3, 20, 524);
    tc.allowed      = 1'b1;
    add_with_comps(tc, prog, comps);
    comps[2]        = '0;
    comps[3]        = '0;
    tc              = mk("ram_comp_past_count_not_allowed", 0, 4'b0011, 0, 3, 0, 525);
    tc.allowed      = 1'b0;
    tc.expect_done  = 4 + 8 + 16 + 8 + 48;
    add_with_comps(tc, prog, comps);

    // Program errors, with the done cycle worked out by hand for D_max = 8:
    // element 0 issues in cycles 4 to 11, so the error after it ends the run
    // in cycle 12 plus any pause cycles before the offending element.
    next_heading = "Program error";
    foreach (prog[i]) prog[i] = W_END;
    foreach (comps[i]) comps[i] = '0;
    prog[0]  = w_elem("any", "W0");
    prog[1]  = w_elem("up", "R0,W1");
    comps[1] = c_word("-,s1");
    add_with_comps(mk_error("error_same_beside_write", 4'b0001, 0, 3, 1'b1, 530, 12), prog, comps);
    prog[1]  = W_PAUSE;
    prog[2]  = w_elem("down", "R0,W1,R1");
    comps[1] = '0;
    comps[2] = c_word("s0,s1,s1");
    add_with_comps(mk_error("error_same_after_pause", 4'b0011, 5, 3, 1'b1, 531, 12 + 5), prog,
                   comps);

    foreach (prog[i]) prog[i] = W_END;
    foreach (comps[i]) comps[i] = '0;
    prog[0]  = w_elem("up", "R0");
    comps[0] = c_word("n0");
    add_with_comps(mk_error("error_next_at_start", 4'b0001, 0, 3, 1'b1, 532, 3), prog, comps);
    prog[0]  = W_PAUSE;
    prog[1]  = W_PAUSE;
    prog[2]  = w_elem("up", "W0,R0");
    comps[0] = '0;
    comps[2] = c_word("-,n0");
    add_with_comps(mk_error("error_next_after_pauses", 4'b0001, 3, 3, 1'b1, 533, 6 + 6), prog,
                   comps);

    // Next companions at the loop target. The first background runs every
    // element, including the target, which then follows element 0.
    foreach (prog[i]) prog[i] = W_END;
    foreach (comps[i]) comps[i] = '0;
    prog[0]  = w_elem("any", "W0");
    prog[1]  = w_elem("up", "R0,W1");
    prog[2]  = w_elem("down", "R1,W0");
    prog[3]  = w_loop(1);
    comps[1] = c_word("n0,n0");
    comps[2] = c_word("n1,n1");
    add_with_comps(mk_error("error_next_at_loop_three_bg", 4'b0111, 0, 3, 1'b1, 534, 4 + 8 + 16 + 16
                   ), prog, comps);
    add(mk_error("error_next_at_loop_two_bg", 4'b1010, 0, 3, 1'b1, 535, 4 + 8 + 16 + 16));
    tc         = mk("error_next_at_loop_one_bg_legal", 0, 4'b0100, 0, 3, 20, 536);
    tc.allowed = 1'b1;
    add(tc);
    foreach (prog[i]) prog[i] = W_END;
    prog[0]  = w_elem("any", "W0");
    prog[1]  = W_PAUSE;
    prog[2]  = w_elem("up", "R0,W1");
    prog[3]  = w_loop(1);
    comps[1] = '0;
    comps[2] = c_word("n0,n0");
    add_with_comps(mk_error(
                   "error_next_after_loop_pause", 4'b1111, 2, 3, 1'b1, 537, 4 + 8 + 2 + 16 + 2),
                   prog, comps);

    // A same companion at the loop target is legal, and the next companion
    // behind it follows an element of the same background pass
    foreach (prog[i]) prog[i] = W_END;
    foreach (comps[i]) comps[i] = '0;
    prog[0]  = w_elem("any", "W0");
    prog[1]  = w_elem("any", "R0");
    prog[2]  = w_elem("up", "R0,W1");
    prog[3]  = w_elem("down", "R1");
    prog[4]  = w_loop(1);
    comps[1] = c_word("s0");
    comps[2] = c_word("n0,n0");
    comps[3] = c_word("n1");
    tc             = mk("loop_target_same_legal", 0, 4'b1111, 0, 3, 0, 538);
    tc.allowed     = 1'b1;
    tc.expect_done = 4 + 40 + 3 * 32;
    add_with_comps(tc, prog, comps);
    tc            = mk("loop_target_same_legal_credit", 0, 4'b1011, 0, 4, 30, 539);
    tc.allowed    = 1'b1;
    add(tc);

    // Companions while they are not allowed, and the reserved kind
    foreach (prog[i]) prog[i] = W_END;
    foreach (comps[i]) comps[i] = '0;
    prog[0]  = w_elem("any", "W0");
    prog[1]  = w_elem("up", "R0");
    comps[1] = c_word("s0");
    add_with_comps(mk_error("error_not_allowed", 4'b0011, 0, 3, 1'b0, 540, 12), prog, comps);
    tc         = mk("same_allowed", 0, 4'b0011, 0, 3, 0, 541);
    tc.allowed = 1'b1;
    add(tc);
    comps[1] = c_word("x0");
    add_with_comps(mk_error("error_reserved_kind", 4'b0001, 0, 3, 1'b1, 542, 12), prog, comps);

    // Random microcode with random companions
    next_heading = "Random companions";
    for (int i = 0; i < 24; i++) begin
      seed(600 + i);
      prog  = random_program(i % 8 != 7);
      comps = random_comps(prog);
      tc = mk(
          $sformatf(
              "ram_random_comp_%0d", i
          ),
          0,
          4'(rnd()),
          int'(rnd() % 4),
          int'(rnd() % 7),
          int'(rnd() % 3) * 25,
          700 + i
      );
      tc.allowed = (rnd() % 10 != 0);
      add_with_comps(tc, prog, comps);
    end

    // ROM sessions with random credit and random run inputs beside them
    next_heading = "ROM sessions";
    add(mk_rom("rom_d1", 0, 0, 800));
    add(mk_rom("rom_d2_credit", 1, 50, 801));
    add(mk_rom("rom_d4_credit", 2, 90, 802));
    add(mk_rom("rom_d64_credit", 6, 30, 803));
    add(mk_rom("rom_d512_no_credit", 9, 100, 804));
    add(mk_rom("rom_d4096_credit", 12, 20, 805));
    add(mk_rom("rom_d16384", 14, 0, 806));
    add(mk_rom("rom_abort_up", 6, 0, 807, END_ABORT, 30));
    add(mk_rom("rom_abort_down", 6, 40, 808, END_ABORT, 100));
    tc            = mk_rom("rom_abort_last", 4, 0, 809, END_ABORT);
    tc.abort_last = 1'b1;
    add(tc);
    tc        = mk_rom("rom_abort_now", 5, 0, 810);
    tc.now_at = 50;
    tc.expect_done = 0;
    add(tc);
    add(mk_rom("rom_stop", 5, 10, 811, END_STOP, 60));
    add(mk_rom("rom_reset", 5, 0, 812, END_RESET, 40));
    add(mk_rom("rom_after_reset", 3, 0, 813));
    tc             = mk_rom("rom_transparent_test_abort", 6, 0, 814, END_ABORT, 40);
    tc.alg         = 1;
    tc.transparent = 1'b1;
    tc.pass        = KZ_PASS_TEST;
    add(tc);

    // A test pass, a ROM session and a march, each started in the cycle after
    // the done cycle of the one before
    tc          = mk_pass("test_before_rom", 1, KZ_PASS_TEST, 3, 0, 815);
    tc.restart  = 1'b1;
    add(tc);
    tc          = mk_rom("rom_after_test", 5, 40, 816);
    tc.restart  = 1'b1;
    add(tc);
    tc          = mk("march_after_rom", 1, 4'b0011, 0, 4, 20, 817);
    tc.restart  = 1'b1;
    add(tc);
    tc          = mk_rom("rom_after_march", 0, 0, 818);
    tc.restart  = 1'b1;
    add(tc);
    tc          = mk_rom("rom_after_rom", 1, 0, 819);
    tc.restart  = 1'b1;
    add(tc);
    add(mk_comp("companions_after_rom", 4'b0001, 3, 10, 820));

    // Run
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    march_c_cycles = 0;

    foreach (cases[i]) begin
      if (cases[i].heading != "") $display("%s", cases[i].heading);
      if (cases[i].load) load_ram(cases[i].prog);
      if (cases[i].comp_mask != '0 || cases[i].rewrite != '0) begin
        for (int e = 0; e < PROG_LEN; e++) begin
          if (cases[i].comp_mask[e]) write_comp(KZ_UCODE_ADDR_W'(e), cases[i].comps[e]);
        end
        for (int e = 0; e < PROG_LEN; e++) begin
          if (cases[i].rewrite[e]) write_insn(KZ_UCODE_ADDR_W'(e), ram_image[e]);
        end
        ucode_idle();
      end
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
