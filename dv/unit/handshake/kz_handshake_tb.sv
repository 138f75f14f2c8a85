// =============================================================================
// kz_handshake_tb.sv : held-word handshake in both directions
// =============================================================================

module kz_handshake_tb;

  localparam int unsigned Width = 40;
  localparam int unsigned Words = 300;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  real clk_half;
  real wrck_half = 25.0;

  logic clk = 0;
  logic wrck = 0;

  initial begin
    if (!$value$plusargs("clk_half=%f", clk_half)) clk_half = 6.25;
    // An offset of 3.17 ns keeps every clk_i edge off the WRCK edges at all
    // three ratios, so the edge counts below are exact
    #3.17;
    forever #(clk_half) clk = !clk;
  end

  always #(wrck_half) wrck = !wrck;

  // Edge counts, read in the other domain to measure latencies
  int clk_edges = 0;
  int wrck_edges = 0;

  always @(posedge clk) clk_edges <= clk_edges + 1;
  always @(posedge wrck) wrck_edges <= wrck_edges + 1;

  // ---------------------------------------------------------------------------
  // DUTs
  // ---------------------------------------------------------------------------
  // forward carries WRCK to clk_i with the acknowledge at the take, like the
  // commands. backward carries clk_i to WRCK with a release the testbench
  // holds back, like the record prefetch.
  logic             wrck_rst_n = 0;
  logic             clk_rst_n = 0;

  logic             forward_send = 0;
  logic [Width-1:0] forward_word = '0;
  logic             forward_busy;
  logic             forward_valid;
  logic [Width-1:0] forward_data;

  logic             backward_send = 0;
  logic [Width-1:0] backward_word = '0;
  logic             backward_busy;
  logic             backward_release = 1;
  logic             backward_valid;
  logic [Width-1:0] backward_data;

  kz_handshake #(
      .WIDTH(Width)
  ) u_forward (
      .src_clk_i    (wrck),
      .src_rst_ni   (wrck_rst_n),
      .src_send_i   (forward_send),
      .src_data_i   (forward_word),
      .src_busy_o   (forward_busy),
      .dst_clk_i    (clk),
      .dst_rst_ni   (clk_rst_n),
      .dst_release_i(1'b1),
      .dst_valid_o  (forward_valid),
      .dst_data_o   (forward_data)
  );

  kz_handshake #(
      .WIDTH(Width)
  ) u_backward (
      .src_clk_i    (clk),
      .src_rst_ni   (clk_rst_n),
      .src_send_i   (backward_send),
      .src_data_i   (backward_word),
      .src_busy_o   (backward_busy),
      .dst_clk_i    (wrck),
      .dst_rst_ni   (wrck_rst_n),
      .dst_release_i(backward_release),
      .dst_valid_o  (backward_valid),
      .dst_data_o   (backward_data)
  );

  int errors = 0;

  task automatic check(input bit cond, input string what);
    if (!cond) begin
      errors++;
      $display("%t FAIL %s", $time, what);
    end
  endtask

  function automatic logic [Width-1:0] random_word();
    return Width'({$urandom, $urandom});
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboards
  // ---------------------------------------------------------------------------
  // Every accepted send is pushed with the destination edge count at that
  // moment. Each delivery must match the oldest entry, and the take edge, one
  // before the edge that sees dst_valid_o, must be the third one after it.
  typedef struct {
    logic [Width-1:0] word;
    int               edges;
  } sent_t;

  sent_t forward_sent[$];
  sent_t backward_sent[$];
  int    forward_accepted = 0;
  int    forward_dropped = 0;
  int    forward_delivered = 0;
  int    backward_accepted = 0;
  int    backward_dropped = 0;
  int    backward_delivered = 0;
  int    forward_take_min = 99;
  int    forward_take_max = 0;
  int    backward_take_min = 99;
  int    backward_take_max = 0;

  // Source cycles from an accepted send to the first edge that sees busy low
  int    forward_turn_max = 0;
  int    backward_turn_max = 0;
  int    forward_turn = 0;
  int    backward_turn = 0;
  bit    measure_turn = 1;

  always @(posedge wrck) begin
    if (wrck_rst_n) begin
      if (forward_busy) begin
        forward_turn++;
      end else if (forward_turn > 0) begin
        if (measure_turn && forward_turn + 1 > forward_turn_max)
          forward_turn_max = forward_turn + 1;
        forward_turn = 0;
      end
      if (forward_send && !forward_busy) begin
        forward_sent.push_back('{forward_word, clk_edges});
        forward_accepted++;
      end else if (forward_send) begin
        forward_dropped++;
      end
    end
  end

  always @(posedge clk) begin
    if (clk_rst_n && forward_valid) begin
      forward_delivered++;
      if (forward_sent.size() == 0) begin
        check(0, "forward delivery without a send");
      end else begin
        sent_t sent;
        sent = forward_sent.pop_front();
        check(forward_data == sent.word, $sformatf(
              "forward word %h, expected %h", forward_data, sent.word));
        if (clk_edges - sent.edges < forward_take_min) forward_take_min = clk_edges - sent.edges;
        if (clk_edges - sent.edges > forward_take_max) forward_take_max = clk_edges - sent.edges;
      end
    end
  end

  always @(posedge clk) begin
    if (clk_rst_n) begin
      if (backward_busy) begin
        backward_turn++;
      end else if (backward_turn > 0) begin
        if (measure_turn && backward_turn + 1 > backward_turn_max) begin
          backward_turn_max = backward_turn + 1;
        end
        backward_turn = 0;
      end
      if (backward_send && !backward_busy) begin
        backward_sent.push_back('{backward_word, wrck_edges});
        backward_accepted++;
      end else if (backward_send) begin
        backward_dropped++;
      end
    end
  end

  // A word held back at the destination keeps the source busy
  bit backward_holding = 0;

  always @(posedge wrck) begin
    if (wrck_rst_n && backward_valid) begin
      backward_delivered++;
      if (backward_sent.size() == 0) begin
        check(0, "backward delivery without a send");
      end else begin
        sent_t sent;
        sent = backward_sent.pop_front();
        check(backward_data == sent.word, $sformatf(
              "backward word %h, expected %h", backward_data, sent.word));
        if (wrck_edges - sent.edges < backward_take_min) begin
          backward_take_min = wrck_edges - sent.edges;
        end
        if (wrck_edges - sent.edges > backward_take_max) begin
          backward_take_max = wrck_edges - sent.edges;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (clk_rst_n && wrck_rst_n && backward_holding) begin
      check(backward_busy, "backward source free while the word is held");
    end
  end

  // ---------------------------------------------------------------------------
  // Senders
  // ---------------------------------------------------------------------------
  // busy only changes on a source edge, so its value at the falling edge is
  // the one the next rising edge sees. send stays high until accepted and the
  // word changes in every cycle, so a dropped send that overwrote the held
  // word would be delivered instead.
  task automatic forward_burst(input int count, input int max_idle);
    repeat (count) begin
      repeat ($urandom_range(0, max_idle)) @(negedge wrck);
      @(negedge wrck);
      forward_send = 1;
      forward_word = random_word();
      while (forward_busy && wrck_rst_n) begin
        @(negedge wrck);
        forward_word = random_word();
      end
      @(negedge wrck);
      forward_send = 0;
      forward_word = random_word();
    end
  endtask

  task automatic backward_burst(input int count, input int max_idle);
    repeat (count) begin
      repeat ($urandom_range(0, max_idle)) @(negedge clk);
      @(negedge clk);
      backward_send = 1;
      backward_word = random_word();
      while (backward_busy && clk_rst_n) begin
        @(negedge clk);
        backward_word = random_word();
      end
      @(negedge clk);
      backward_send = 0;
      backward_word = random_word();
    end
  endtask

  // The release comes 0 to 6 WRCK cycles after each take, for one cycle
  task automatic hold_releases(input int count);
    repeat (count) begin
      @(posedge wrck);
      while (!backward_valid) @(posedge wrck);
      @(negedge wrck);
      backward_release = 0;
      backward_holding = 1;
      repeat ($urandom_range(0, 6)) @(negedge wrck);
      backward_release = 1;
      @(negedge wrck);
      backward_holding = 0;
      backward_release = 0;
    end
    backward_release = 1;
  endtask

  task automatic settle();
    repeat (12) @(negedge wrck);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  int forward_limit;
  int backward_limit;

  initial begin
    #200;
    @(negedge wrck) wrck_rst_n = 1;
    @(negedge clk) clk_rst_n = 1;
    repeat (4) @(negedge wrck);

    // Back to back and spaced sends, release tied high
    fork
      forward_burst(Words, 0);
      backward_burst(Words, 0);
    join
    fork
      forward_burst(Words / 3, 5);
      backward_burst(Words / 3, 20);
    join
    settle();
    check(forward_sent.size() == 0, "forward words missing");
    check(backward_sent.size() == 0, "backward words missing");

    // Destination holding back the release
    measure_turn = 0;
    backward_release = 0;
    fork
      backward_burst(Words / 3, 3);
      hold_releases(Words / 3);
    join
    settle();
    check(backward_sent.size() == 0, "held words missing");
    check(!backward_busy, "backward busy after the last release");

    // Both resets with words in flight, then traffic again
    fork
      forward_burst(1, 0);
      backward_burst(1, 0);
      begin
        wait (forward_busy && backward_busy);
        #2;
        wrck_rst_n = 0;
        clk_rst_n  = 0;
      end
    join
    forward_send  = 0;
    backward_send = 0;
    forward_sent.delete();
    backward_sent.delete();
    repeat (3) @(negedge wrck);
    @(negedge wrck) wrck_rst_n = 1;
    @(negedge clk) clk_rst_n = 1;
    settle();
    check(!forward_busy && !backward_busy, "busy after reset");
    forward_delivered  = 0;
    backward_delivered = 0;
    fork
      forward_burst(20, 2);
      backward_burst(20, 2);
    join
    settle();
    check(forward_delivered == 20 && backward_delivered == 20, $sformatf(
          "%0d and %0d words after reset, expected 20 each", forward_delivered, backward_delivered
          ));

    // Limits: the take at the third destination edge, and busy falling after
    // the second source edge that follows the take
    forward_limit  = int'($floor(3.0 * clk_half / wrck_half)) + 3;
    backward_limit = int'($floor(3.0 * wrck_half / clk_half)) + 3;
    $display("forward:  take at clk_i edge %0d to %0d, next send after %0d WRCK cycles (limit %0d)",
             forward_take_min, forward_take_max, forward_turn_max, forward_limit);
    $display("backward: take at WRCK edge %0d to %0d, next send after %0d clk_i cycles (limit %0d)",
             backward_take_min, backward_take_max, backward_turn_max, backward_limit);
    $display("dropped sends: %0d forward, %0d backward", forward_dropped, backward_dropped);
    check(forward_take_min == 3 && forward_take_max == 3,
          "forward take not at the third clk_i edge");
    check(backward_take_min == 3 && backward_take_max == 3,
          "backward take not at the third WRCK edge");
    check(forward_turn_max <= forward_limit, "forward turnaround above its limit");
    check(backward_turn_max <= backward_limit, "backward turnaround above its limit");
    check(forward_turn_max <= 4, "forward turnaround above 4 WRCK cycles");
    check(forward_dropped > 0 && backward_dropped > 0, "no send met a busy handshake");

    if (errors == 0) begin
      $display("handshake: 1 passed, 0 failed (%0d and %0d words)", forward_accepted,
               backward_accepted);
    end else begin
      $fatal(1, "handshake: 0 passed, 1 failed (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "handshake: 0 passed, 1 failed (time-out)");
  end

endmodule
