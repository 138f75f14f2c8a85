// =============================================================================
// kz_wsp_reset_formal.sv : wrapper reset proof of the WSP crossings
// =============================================================================

`include "kz_assert.svh"

module kz_wsp_reset_formal
  import kz_pkg::*;
(
    input logic fast_clk_i,
    input logic slow_clk_i,
    input logic wrstn_i,

    // Commands and microcode writes
    input logic         send_i,
    input kz_cmd_e      send_cmd_i,
    input kz_ucode_dr_t send_ucode_i,
    input kz_setup_t    setup_i,

    // View selections and programming requests
    input logic         select_i,
    input logic         select_pgm_i,
    input logic         select_rom_i,
    input kz_view_sel_t select_view_i,

    // Record drain
    input logic       capture_i,
    input logic       update_i,
    input logic       abandon_i,
    input logic       fifo_fill_i,
    input kz_record_t fifo_record_i
);

  // ---------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------
  // rst_ni ends once after the start and stays high, while wrstn_i is free in
  // every step. The resets are built as in kz_wsp.
  logic clk_i;
  logic wrck_i;
  logic rst_n;
  logic both_rst_n;
  logic wrck_crossing_rst_n;
  logic clk_rst_n;
  logic clk_crossing_rst_n;

  kz_formal_clocks u_clocks (
      .fast_clk_i(fast_clk_i),
      .slow_clk_i(slow_clk_i),
      .rst_no    (rst_n)
  );

  assign clk_i      = fast_clk_i;
  assign wrck_i     = slow_clk_i;
  assign both_rst_n = rst_n && wrstn_i;

  kz_rst_sync u_wrck_crossing_rst_sync (
      .clk_i (wrck_i),
      .rst_ni(both_rst_n),
      .rst_no(wrck_crossing_rst_n)
  );

  kz_rst_sync u_clk_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .rst_no(clk_rst_n)
  );

  kz_crossing_rst_sync u_clk_crossing_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .late_rst_ni(wrstn_i),
      .rst_no     (clk_crossing_rst_n)
  );

  // Both halves are in reset, so nothing sent before can still arrive
  logic cleared;

  assign cleared = !clk_crossing_rst_n && !wrck_crossing_rst_n;

  // ---------------------------------------------------------------------------
  // Record FIFO
  // ---------------------------------------------------------------------------
  // The head moves only at a sampled pop, and every new head carries the
  // next sequence number
  logic                rec_pop;
  logic                head_valid_q;
  kz_record_t          head_q;
  logic [KZ_SEQ_W-1:0] head_seq_q;
  kz_record_t          rec;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_q       <= '0;
      head_seq_q   <= '0;
    end else begin
      if (rec_pop) begin
        head_seq_q <= head_seq_q + 1'b1;
      end
      if (rec_pop || !head_valid_q) begin
        head_valid_q <= fifo_fill_i;
        head_q       <= fifo_record_i;
      end
    end
  end

  always_comb begin
    rec     = head_q;
    rec.seq = head_seq_q;
  end

  // ---------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------
  logic                               cmd_valid;
  kz_cmd_e                            cmd;
  kz_setup_t                          setup;
  logic                               ucode_we;
  logic                               ucode_comp;
  logic         [KZ_UCODE_ADDR_W-1:0] ucode_addr;
  logic         [     KZ_UCODE_W-1:0] ucode_data;
  logic                               fuse_pgm;
  logic                               view_sel_valid;
  kz_view_sel_t                       view_sel;
  logic         [   KZ_MEM_IDX_W-1:0] rom_sel;
  logic                               hold_valid;
  kz_record_t                         hold;

  kz_wsp_cmd u_cmd (
      .wrck_i      (wrck_i),
      .wrck_rst_ni (wrck_crossing_rst_n),
      .send_i      (send_i),
      .send_cmd_i  (send_cmd_i),
      .send_ucode_i(send_ucode_i),
      .setup_i     (setup_i),
      .clk_i       (clk_i),
      .clk_rst_ni  (clk_crossing_rst_n),
      .setup_rst_ni(clk_rst_n),
      .cmd_valid_o (cmd_valid),
      .cmd_o       (cmd),
      .setup_o     (setup),
      .ucode_we_o  (ucode_we),
      .ucode_comp_o(ucode_comp),
      .ucode_addr_o(ucode_addr),
      .ucode_data_o(ucode_data)
  );

  kz_wsp_view u_view (
      .wrck_i          (wrck_i),
      .wrck_rst_ni     (wrck_crossing_rst_n),
      .select_i        (select_i),
      .select_pgm_i    (select_pgm_i),
      .select_rom_i    (select_rom_i),
      .select_view_i   (select_view_i),
      .clk_i           (clk_i),
      .clk_rst_ni      (clk_crossing_rst_n),
      .fuse_pgm_o      (fuse_pgm),
      .view_sel_valid_o(view_sel_valid),
      .view_sel_o      (view_sel),
      .sel_rst_ni      (clk_rst_n),
      .rom_sel_o       (rom_sel)
  );

  kz_wsp_prefetch u_prefetch (
      .clk_i       (clk_i),
      .clk_rst_ni  (clk_crossing_rst_n),
      .rec_valid_i (head_valid_q),
      .rec_i       (rec),
      .rec_pop_o   (rec_pop),
      .wrck_i      (wrck_i),
      .wrck_rst_ni (wrck_crossing_rst_n),
      .capture_i   (capture_i),
      .update_i    (update_i),
      .abandon_i   (abandon_i),
      .hold_valid_o(hold_valid),
      .hold_o      (hold)
  );

  // ---------------------------------------------------------------------------
  // Tester rules
  // ---------------------------------------------------------------------------
  // Updates that send a command, and selecting updates, are each at least 4
  // WRCK cycles apart. Capture, update and abandon of KZ_DIAG exclude each
  // other, and a selection is of one kind.
  logic [2:0] send_since_q;
  logic [2:0] select_since_q;

  always_ff @(posedge wrck_i or negedge rst_n) begin
    if (!rst_n) begin
      send_since_q   <= '1;
      select_since_q <= '1;
    end else begin
      if (send_i) begin
        send_since_q <= '0;
      end else if (send_since_q != '1) begin
        send_since_q <= send_since_q + 1'b1;
      end
      if (select_i) begin
        select_since_q <= '0;
      end else if (select_since_q != '1) begin
        select_since_q <= select_since_q + 1'b1;
      end
    end
  end

  `KZ_ASSUME(m_send_spacing, !send_i || send_since_q >= 3'd3, wrck_i, 1'b1)
  `KZ_ASSUME(m_select_spacing, !select_i || select_since_q >= 3'd3, wrck_i, 1'b1)
  `KZ_ASSUME(m_select_kind, !(select_pgm_i && select_rom_i), wrck_i, 1'b1)
  `KZ_ASSUME(m_diag_one, $countones({capture_i, update_i, abandon_i}) <= 1, wrck_i, 1'b1)

  // ---------------------------------------------------------------------------
  // Changes at clk_i edges only
  // ---------------------------------------------------------------------------
  // A value taken just after each rising edge must still be there just before
  // the next one, so nothing that rst_ni-only logic samples moves between edges
  localparam int unsigned CMD_W = 1 + $bits(kz_cmd_e) + $bits(kz_setup_t);
  localparam int unsigned UCODE_W = 2 + KZ_UCODE_ADDR_W + KZ_UCODE_W;
  localparam int unsigned VIEW_W = 2 + $bits(kz_view_sel_t) + KZ_MEM_IDX_W;

  logic [  CMD_W-1:0] cmd_watch;
  logic [UCODE_W-1:0] ucode_watch;
  logic [ VIEW_W-1:0] view_watch;
  logic               pop_after_q;
  logic [  CMD_W-1:0] cmd_after_q;
  logic [UCODE_W-1:0] ucode_after_q;
  logic [ VIEW_W-1:0] view_after_q;

  assign cmd_watch   = {cmd_valid, cmd, setup};
  assign ucode_watch = {ucode_we, ucode_comp, ucode_addr, ucode_data};
  assign view_watch  = {fuse_pgm, view_sel_valid, view_sel, rom_sel};

  always_ff @(negedge clk_i) begin
    pop_after_q   <= rec_pop;
    cmd_after_q   <= cmd_watch;
    ucode_after_q <= ucode_watch;
    view_after_q  <= view_watch;
  end

  `KZ_ASSERT(a_edge_pop, rec_pop == pop_after_q, clk_i, clk_rst_n)
  `KZ_ASSERT(a_edge_cmd, cmd_watch == cmd_after_q, clk_i, clk_rst_n)
  `KZ_ASSERT(a_edge_ucode, ucode_watch == ucode_after_q, clk_i, clk_rst_n)
  `KZ_ASSERT(a_edge_view, view_watch == view_after_q, clk_i, clk_rst_n)

  // ---------------------------------------------------------------------------
  // Commands delivered as sent
  // ---------------------------------------------------------------------------
  typedef struct packed {
    kz_cmd_e      cmd;
    kz_ucode_dr_t ucode;
    kz_setup_t    setup;
  } message_t;

  logic     [1:0] sends_q;
  logic     [1:0] deliveries_q;
  logic     [1:0] cmd_outstanding;
  logic           delivered;
  message_t       sent_q;

  always_ff @(posedge wrck_i or negedge rst_n) begin
    if (!rst_n) begin
      sends_q <= '0;
      sent_q  <= '0;
    end else if (send_i && wrck_crossing_rst_n) begin
      sends_q <= sends_q + 1'b1;
      sent_q  <= '{cmd: send_cmd_i, ucode: send_ucode_i, setup: setup_i};
    end
  end

  assign delivered = cmd_valid || ucode_we;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      deliveries_q <= '0;
    end else if (cleared) begin
      deliveries_q <= sends_q;
    end else if (delivered) begin
      deliveries_q <= deliveries_q + 1'b1;
    end
  end

  assign cmd_outstanding = sends_q - deliveries_q;

  `KZ_ASSERT(a_cmd_outstanding, cmd_outstanding <= 2'd1, clk_i, rst_n)
  `KZ_ASSERT(a_cmd_sent, !delivered || cmd_outstanding == 2'd1, clk_i, rst_n)

  logic cmd_match;
  logic ucode_match;

  assign cmd_match = !sent_q.ucode.write && cmd == sent_q.cmd && setup == sent_q.setup;
  assign ucode_match = sent_q.ucode.write && ucode_comp == sent_q.ucode.companion &&
      ucode_addr == sent_q.ucode.addr && ucode_data == sent_q.ucode.data;

  `KZ_ASSERT(a_cmd_word, !cmd_valid || cmd_match, clk_i, rst_n)
  `KZ_ASSERT(a_ucode_word, !ucode_we || ucode_match, clk_i, rst_n)

  // ---------------------------------------------------------------------------
  // Selections delivered as sent
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic         rom;
    logic         pgm;
    kz_view_sel_t view;
  } selection_t;

  logic       [1:0] selects_q;
  logic       [1:0] select_deliveries_q;
  logic       [1:0] select_outstanding;
  logic             select_delivered;
  selection_t       selected_q;

  always_ff @(posedge wrck_i or negedge rst_n) begin
    if (!rst_n) begin
      selects_q  <= '0;
      selected_q <= '0;
    end else if (select_i && wrck_crossing_rst_n) begin
      selects_q  <= selects_q + 1'b1;
      selected_q <= '{rom: select_rom_i, pgm: select_pgm_i, view: select_view_i};
    end
  end

  // A ROM selection shows only in rom_sel_o, one edge after the delivery, so
  // the delivery is taken from the view unit itself
  assign select_delivered = u_view.deliver;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      select_deliveries_q <= '0;
    end else if (cleared) begin
      select_deliveries_q <= selects_q;
    end else if (select_delivered) begin
      select_deliveries_q <= select_deliveries_q + 1'b1;
    end
  end

  assign select_outstanding = selects_q - select_deliveries_q;

  `KZ_ASSERT(a_select_outstanding, select_outstanding <= 2'd1, clk_i, rst_n)
  `KZ_ASSERT(a_select_sent, !select_delivered || select_outstanding == 2'd1, clk_i, rst_n)

  logic selection_match;

  assign selection_match = fuse_pgm == selected_q.pgm && view_sel == selected_q.view &&
      view_sel_valid == (!selected_q.pgm && !selected_q.rom);

  `KZ_ASSERT(a_select_word, !select_delivered || selection_match, clk_i, rst_n)

  // ---------------------------------------------------------------------------
  // Pops only after a confirm
  // ---------------------------------------------------------------------------
  // The tester confirms a record with an update that follows a capture of a
  // valid record. A wrapper reset may drop a confirm that has not yet popped.
  logic                captured_q;
  logic [KZ_SEQ_W-1:0] captured_seq_q;
  logic [KZ_SEQ_W-1:0] confirmed_seq_q;
  logic [         1:0] confirms_q;
  logic [         1:0] pops_q;
  logic [         1:0] pop_outstanding;
  logic                confirm;

  assign confirm = update_i && captured_q && wrck_crossing_rst_n;

  always_ff @(posedge wrck_i or negedge rst_n) begin
    if (!rst_n) begin
      captured_q      <= 1'b0;
      captured_seq_q  <= '0;
      confirmed_seq_q <= '0;
      confirms_q      <= '0;
    end else begin
      if (!wrck_crossing_rst_n) begin
        captured_q <= 1'b0;
      end else if (capture_i) begin
        captured_q     <= hold_valid;
        captured_seq_q <= hold.seq;
      end else if (update_i || abandon_i) begin
        captured_q <= 1'b0;
      end
      if (confirm) begin
        confirms_q      <= confirms_q + 1'b1;
        confirmed_seq_q <= captured_seq_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pops_q <= '0;
    end else if (cleared) begin
      pops_q <= confirms_q;
    end else if (rec_pop) begin
      pops_q <= pops_q + 1'b1;
    end
  end

  assign pop_outstanding = confirms_q - pops_q;

  `KZ_ASSERT(a_pop_outstanding, pop_outstanding <= 2'd1, clk_i, rst_n)
  `KZ_ASSERT(a_pop_confirmed, !rec_pop || pop_outstanding == 2'd1, clk_i, rst_n)
  `KZ_ASSERT(a_pop_record, !rec_pop || head_seq_q == confirmed_seq_q, clk_i, rst_n)

endmodule
