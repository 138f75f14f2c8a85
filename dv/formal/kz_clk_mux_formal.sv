// =============================================================================
// kz_clk_mux_formal.sv : proof harness of kz_clk_mux
// =============================================================================

module kz_clk_mux_formal (
    input logic fast_clk_i,
    input logic slow_clk_i,
    input logic stop_i,
    input logic rst0_ni,
    input logic rst1_ni,
    input logic switch_rst_ni,
    input logic sel_i
);

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  // clk0 stands for clk_i and clk1 for WRCK, which may stop at any time
  logic clk0;
  logic clk1;
  logic clk1_stopped;
  logic model_rst_n;

  kz_formal_clocks u_clocks (
      .fast_clk_i(fast_clk_i),
      .slow_clk_i(slow_clk_i),
      .rst_no    (model_rst_n)
  );

  kz_formal_clock_stop u_clk1_stop (
      .clk_i    (slow_clk_i),
      .stop_i   (stop_i),
      .clk_o    (clk1),
      .stopped_o(clk1_stopped)
  );

  assign clk0 = fast_clk_i;

  // ---------------------------------------------------------------------------
  // Mux
  // ---------------------------------------------------------------------------
  logic sel_q;
  logic on_clk0;
  logic on_clk1;

  // The select is a clk0 register cleared by the switch reset, as in the block
  always_ff @(posedge clk0 or negedge switch_rst_ni) begin
    if (!switch_rst_ni) begin
      sel_q <= 1'b0;
    end else begin
      sel_q <= sel_i;
    end
  end

  kz_clk_mux u_mux (
      .clk0_i       (clk0),
      .rst0_ni      (rst0_ni),
      .switch_rst_ni(switch_rst_ni),
      .clk1_i       (clk1),
      .rst1_ni      (rst1_ni),
      .sel_i        (sel_q),
      .clk_o        (),
      .on_clk0_o    (on_clk0),
      .on_clk1_o    (on_clk1)
  );

  // ---------------------------------------------------------------------------
  // Previous step
  // ---------------------------------------------------------------------------
  localparam int unsigned WATCHED = 4;

  logic [WATCHED-1:0] watched;
  logic [WATCHED-1:0] watched_before;
  logic               rst1_before;
  logic               switch_rst_before;
  logic               on_clk0_before;
  logic               on_clk1_before;

  assign watched = {rst1_ni, switch_rst_ni, on_clk0, on_clk1};

  for (genvar index = 0; index < WATCHED; index++) begin : g_past
    kz_formal_past u_past (
        .d_i(watched[index]),
        .q_o(watched_before[index])
    );
  end

  assign {rst1_before, switch_rst_before, on_clk0_before, on_clk1_before} = watched_before;

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  // Each reset asserts in any step. rst1_ni releases only while clk1 is high,
  // from the step of its rising edge on, where a kz_rst_sync flop releases it.
  // clk0 changes in every step, so the two clk0 resets may release in any
  // step. rst0_ni holds the other two, as the block reset does, and the switch
  // reset begins only while rst1_ni is asserted (rule of kz_clk_mux).
  always_comb begin
    if (!model_rst_n) begin
      m_model_rst : assume (!rst0_ni);
    end
    if (!rst0_ni) begin
      m_rst0_holds : assume (!rst1_ni && !switch_rst_ni);
    end
    if (rst1_ni && !rst1_before) begin
      m_rst1_release : assume (clk1);
    end
    if (!switch_rst_ni && switch_rst_before) begin
      m_switch_rst_begin : assume (!rst1_ni);
    end
  end

  // rst1_ni, once asserted, also holds until the switch reset has begun, as
  // in the block. Without this rule a short rst1_ni pulse lets the clk0 side
  // take the falling acknowledge for the end of a switch while the clk1 side
  // takes the request again, and both clocks are enabled.
  logic joining;
  logic joining_next;

  assign joining_next = switch_rst_ni && (joining || (!rst1_ni && rst1_before));

  kz_formal_past u_joining (
      .d_i(joining_next),
      .q_o(joining)
  );

  always_comb begin
    if (joining) begin
      m_rst1_held : assume (!rst1_ni);
    end
  end

  // ---------------------------------------------------------------------------
  // Glitch-free output
  // ---------------------------------------------------------------------------
  // Checked in every step, not only at clk0 edges. A reset clears its enable
  // at once and may cut a high phase short, so that change is left out.
  always_comb begin
    a_one_enable : assert (!(on_clk0 && on_clk1));
    if (on_clk0 != on_clk0_before && rst0_ni) begin
      a_enable0_low : assert (!clk0);
    end
    if (on_clk1 != on_clk1_before && rst1_ni) begin
      a_enable1_low : assert (!clk1);
    end
  end

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  // Worst case: the select changes at the edge that raises the request. The
  // request is held until acknowledged and its fall makes the same round
  // trip before the clk0 enable rises. With 6-step WRCK phases each WRCK
  // crossing takes up to 31 steps (a missed edge, two periods and a high
  // phase) and each acknowledge up to 5 more, 73 steps in all, so enable0 is
  // set before the 37th rising clk0 edge after the change. The proof fails
  // with 36.
  localparam int unsigned SETTLE = 37;

  logic       settle_rst_n;
  logic [5:0] settle_q;

  assign settle_rst_n = rst0_ni && rst1_ni && switch_rst_ni && !clk1_stopped;

  always_ff @(posedge clk0 or negedge settle_rst_n) begin
    if (!settle_rst_n) begin
      settle_q <= '0;
    end else if (sel_i != sel_q) begin
      settle_q <= '0;
    end else if (settle_q != 6'(SETTLE)) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  always_comb begin
    if (settle_q == 6'(SETTLE)) begin
      a_settled : assert (sel_q ? on_clk1 : on_clk0);
    end
  end

endmodule
