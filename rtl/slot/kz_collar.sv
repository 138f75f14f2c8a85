// =============================================================================
// kz_collar.sv : read alignment, compare and fail buffer
// =============================================================================

module kz_collar
  import kz_pkg::*;
  import kz_misr_pkg::*;
#(
    parameter kz_mem_cfg_t                    CFG       = KZ_DEFAULT_CFG[0],
    parameter logic        [KZ_ROM_SIG_W-1:0] SIGNATURE = '0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic record_en_i,
    input logic transparent_i,
    input logic flush_i,
    input logic grant_i,

    // ROM session and acceptance of a run with this memory, read by a ROM only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rom_i,
    input logic start_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Expected-data descriptors from kz_agen (S3)
    input logic                        read_i,
    input logic     [KZ_PORTS_MAX-1:0] read_port_i,
    input logic                        raw_i,
    input logic     [             1:0] pol_i,
    input kz_bg_e                      bg_i,
    input logic                        row_i,
    input logic                        col_i,
    input logic                        comp_read_i,
    input logic     [KZ_PORTS_MAX-1:0] comp_port_i,
    // Only slots whose memory takes companions read these
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     [             1:0] comp_pol_i,
    input logic                        comp_row_i,
    input logic                        comp_col_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        first_i,
    input kz_pass_e                    pass_i,
    input logic                        pass_end_i,

    // Row field of the primary read's pin address (S3)
    input logic [KZ_ROW_W-1:0] row_addr_i,

    // Output cells of every port, S6 for latency 1 and S7 for latency 2
    input logic [KZ_PORTS_MAX-1:0][KZ_TDATA_W-1:0] rdata_i,

    output logic                  fail_o,
    output logic                  comp_fail_o,
    output logic [KZ_TDATA_W-1:0] syndrome_o,

    // Every failing primary read for the analyzer (S8)
    output logic [KZ_TDATA_W-1:0] cmp_syndrome_o,
    output logic [  KZ_ROW_W-1:0] cmp_row_o,

    // Failing signature of a transparent pass or a ROM (S8), base word
    output logic                  verdict_o,
    output logic [KZ_TDATA_W-1:0] base_o,

    // ROM tested and failed bits and signature
    output logic                    rom_tested_o,
    output logic                    rom_failed_o,
    output logic [KZ_ROM_SIG_W-1:0] rom_sig_o
);

  `include "kz_assert.svh"

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned MAX_LATENCY   = 2;
  localparam int unsigned LATENCY       = 32'(CFG.read_latency);
  localparam int unsigned WIDTH         = 32'(CFG.width);
  localparam int unsigned TEST_W        = 32'(CFG.width) + 32'(CFG.spare_cols);
  localparam int unsigned EXPECT_STAGES = KZ_CMP_CYCLE - 1 - KZ_AGEN_CYCLE;
  localparam int unsigned SELECT_STAGE  = EXPECT_STAGES - 1 - (MAX_LATENCY - LATENCY);
  localparam int unsigned MAIN_ROW_W    = 32'(CFG.depth_log2) - 32'(CFG.mux_log2);
  localparam int unsigned ROW_W         = (MAIN_ROW_W > KZ_SPARE_IDX_W) ? MAIN_ROW_W : KZ_SPARE_IDX_W;
  localparam int unsigned MISR_W        = (WIDTH > KZ_MISR_MIN_W) ? WIDTH : KZ_MISR_MIN_W;
  localparam logic        ROM           = kz_is_rom(CFG);

  localparam logic [KZ_TDATA_W-1:0] WIDTH_MASK = KZ_TDATA_W'((77'd1 << WIDTH) - 77'd1);
  localparam logic [KZ_TDATA_W-1:0] TEST_MASK  = KZ_TDATA_W'((77'd1 << TEST_W) - 77'd1);
  localparam logic [    MISR_W-1:0] MISR_POLY  = MISR_W'(kz_misr_poly(MISR_W));
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Ports and fail buffer size
  // ---------------------------------------------------------------------------
  // Where two ports read, one op can fail twice, so the buffer holds two
  // entries per queue slot and takes two in one cycle.
  // verilog_format: off  Verible does not align localparam values
  localparam logic        COMPANIONS = kz_takes_companion(CFG);
  localparam int unsigned BANKS      = kz_two_readers(CFG) ? 2 : 1;
  localparam int unsigned DEPTH      = BANKS * KZ_PENDING_DEPTH;
  localparam int unsigned PTR_W      = $clog2(DEPTH);
  localparam int unsigned COUNT_W    = PTR_W + 1;
  // verilog_format: on

  typedef logic [KZ_PORTS_MAX-1:0] port_set_t;

  function automatic port_set_t reading_ports();
    port_set_t ports = '0;
    for (int unsigned p = 0; p < kz_port_count(CFG); p++) ports[p] = kz_port_reads(CFG, p);
    return ports;
  endfunction

  // verilog_format: off  Verible does not align localparam values
  localparam port_set_t READERS    = reading_ports();
  localparam logic      ONE_READER = $countones(READERS) == 1;
  // verilog_format: on

  `KZ_ASSERT_INIT(a_latency, LATENCY >= 1 && LATENCY <= MAX_LATENCY)
  `KZ_ASSERT_INIT(a_depth_pow2, DEPTH == (1 << PTR_W))
  `KZ_ASSERT_INIT(a_misr_poly, MISR_W <= KZ_MISR_MAX_W && MISR_POLY[0])

  // ---------------------------------------------------------------------------
  // Expected-data pipeline (S4 to S7)
  // ---------------------------------------------------------------------------
  // A transparent run compacts its reads into the signature instead of
  // comparing them, so they travel as sign and never as read. A ROM
  // compares no read and has a signature path of its own.
  typedef struct packed {
    logic       read;
    logic       raw;
    logic [1:0] pol;
    kz_bg_e     bg;
    logic       row;
    logic       col;
    logic       sign;
    logic       first;
    kz_pass_e   pass;
    logic       pass_end;
  } expect_t;

  expect_t [EXPECT_STAGES-1:0] expect_q;
  expect_t                     compare;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
    end else begin
      expect_q[0] <= '{
          read: read_i && !transparent_i && !ROM,
          raw: raw_i,
          pol: pol_i,
          bg: bg_i,
          row: row_i,
          col: col_i,
          sign: read_i && transparent_i && !ROM,
          first: first_i,
          pass: pass_i,
          pass_end: pass_end_i && transparent_i && !ROM
      };
      for (int unsigned s = 1; s < EXPECT_STAGES; s++) begin
        expect_q[s] <= expect_q[s-1];
      end
    end
  end

  assign compare = expect_q[EXPECT_STAGES-1];

  // The read port travels only as far as the read data select
  port_set_t [SELECT_STAGE:0] read_port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_port_q <= '0;
    end else begin
      read_port_q[0] <= read_port_i;
      for (int unsigned s = 1; s <= SELECT_STAGE; s++) begin
        read_port_q[s] <= read_port_q[s-1];
      end
    end
  end

  // The row rides beside the descriptor at the memory's own row width
  logic [EXPECT_STAGES-1:0][ROW_W-1:0] row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
    end else begin
      row_q[0] <= row_addr_i[ROW_W-1:0];
      for (int unsigned s = 1; s < EXPECT_STAGES; s++) begin
        row_q[s] <= row_q[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port select and read latency alignment
  // ---------------------------------------------------------------------------
  // The port selects are registered one-hot values, so the select costs one
  // AND-OR level ahead of the compare.
  function automatic logic [KZ_TDATA_W-1:0] port_data(input port_set_t ports);
    logic [KZ_TDATA_W-1:0] data = '0;
    for (int unsigned p = 0; p < KZ_PORTS_MAX; p++) begin
      if (READERS[p] && (ONE_READER || ports[p])) data |= rdata_i[p];
    end
    return data;
  endfunction

  logic [KZ_TDATA_W-1:0] read_data;

  if (LATENCY < MAX_LATENCY) begin : g_align
    logic [KZ_TDATA_W-1:0] align_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        align_q <= '0;
      end else begin
        align_q <= port_data(read_port_q[SELECT_STAGE]);
      end
    end

    assign read_data = align_q;
  end else begin : g_direct
    assign read_data = port_data(read_port_q[SELECT_STAGE]);
  end

  // ---------------------------------------------------------------------------
  // Compare (S7)
  // ---------------------------------------------------------------------------
  // Spare-column bits are only visible in raw mode, so without raw they are
  // left out of the compare.
  logic [KZ_TDATA_W-1:0] expected;
  logic [KZ_TDATA_W-1:0] syndrome;
  logic                  fail_d;

  kz_pattern #(
      .CFG(CFG)
  ) u_pattern (
      .bg_i  (compare.bg),
      .pol_i (compare.pol),
      .row_i (compare.row),
      .col_i (compare.col),
      .data_o(expected)
  );

  assign syndrome = (read_data ^ expected) & (compare.raw ? TEST_MASK : WIDTH_MASK);
  assign fail_d   = compare.read && (syndrome != '0);

  // ---------------------------------------------------------------------------
  // Companion compare (S7)
  // ---------------------------------------------------------------------------
  // A companion is a plain read of the background with its own polarity. Its
  // descriptor and port travel like those of the primary read.
  logic              comp_fail_d;
  logic [TEST_W-1:0] comp_entry;

  if (COMPANIONS) begin : g_companion
    typedef struct packed {
      logic       read;
      logic [1:0] pol;
      logic       row;
      logic       col;
    } comp_t;

    comp_t     [EXPECT_STAGES-1:0] comp_q;
    port_set_t [ SELECT_STAGE:0]   port_q;
    logic      [   KZ_TDATA_W-1:0] comp_data;
    logic      [   KZ_TDATA_W-1:0] comp_expected;
    logic      [   KZ_TDATA_W-1:0] comp_syndrome;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        comp_q <= '0;
        port_q <= '0;
      end else begin
        comp_q[0] <= '{read: comp_read_i, pol: comp_pol_i, row: comp_row_i, col: comp_col_i};
        port_q[0] <= comp_port_i;
        for (int unsigned s = 1; s < EXPECT_STAGES; s++) begin
          comp_q[s] <= comp_q[s-1];
        end
        for (int unsigned s = 1; s <= SELECT_STAGE; s++) begin
          port_q[s] <= port_q[s-1];
        end
      end
    end

    if (LATENCY < MAX_LATENCY) begin : g_align
      logic [KZ_TDATA_W-1:0] align_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          align_q <= '0;
        end else begin
          align_q <= port_data(port_q[SELECT_STAGE]);
        end
      end

      assign comp_data = align_q;
    end else begin : g_direct
      assign comp_data = port_data(port_q[SELECT_STAGE]);
    end

    kz_pattern #(
        .CFG(CFG)
    ) u_pattern (
        .bg_i  (compare.bg),
        .pol_i (comp_q[EXPECT_STAGES-1].pol),
        .row_i (comp_q[EXPECT_STAGES-1].row),
        .col_i (comp_q[EXPECT_STAGES-1].col),
        .data_o(comp_expected)
    );

    assign comp_syndrome = (comp_data ^ comp_expected) & WIDTH_MASK;
    assign comp_fail_d   = comp_q[EXPECT_STAGES-1].read && (comp_syndrome != '0);
    assign comp_entry    = comp_syndrome[TEST_W-1:0];
  end else begin : g_no_companion
    assign comp_fail_d = 1'b0;
    assign comp_entry  = '0;
  end

  // ---------------------------------------------------------------------------
  // Fail bits (S8)
  // ---------------------------------------------------------------------------
  logic fail_q;
  logic comp_fail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q      <= 1'b0;
      comp_fail_q <= 1'b0;
    end else begin
      fail_q      <= fail_d;
      comp_fail_q <= comp_fail_d;
    end
  end

  assign fail_o      = fail_q;
  assign comp_fail_o = comp_fail_q;

  // ---------------------------------------------------------------------------
  // Analyzer intake (S8)
  // ---------------------------------------------------------------------------
  // Loaded on every failing primary read, records on or off, so the analyzer
  // never depends on the fail buffer or on grants.
  logic [TEST_W-1:0] cmp_syndrome_q;
  logic [ ROW_W-1:0] cmp_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_syndrome_q <= '0;
      cmp_row_q      <= '0;
    end else if (fail_d) begin
      cmp_syndrome_q <= syndrome[TEST_W-1:0];
      cmp_row_q      <= row_q[EXPECT_STAGES-1];
    end
  end

  assign cmp_syndrome_o = KZ_TDATA_W'(cmp_syndrome_q);
  assign cmp_row_o      = KZ_ROW_W'(cmp_row_q);

  // ---------------------------------------------------------------------------
  // Fail buffer
  // ---------------------------------------------------------------------------
  // The push happens at the edge that loads fail_q, so the entry is in the
  // buffer by the time the fail bit leaves the collar. The primary syndrome
  // of an op goes in ahead of its companion syndrome.
  logic [           1:0] push;
  logic                  pop;
  logic [     PTR_W-1:0] write_ptr_q;
  logic [     PTR_W-1:0] read_ptr_q;
  logic [   COUNT_W-1:0] count_q;
  logic [    TEST_W-1:0] lead_entry;
  logic [    TEST_W-1:0] head;
  logic [KZ_TDATA_W-1:0] syndrome_d;
  logic [KZ_TDATA_W-1:0] syndrome_q;

  assign push[0]    = fail_d && record_en_i && !flush_i;
  assign push[1]    = comp_fail_d && record_en_i && !flush_i;
  assign pop        = grant_i && !flush_i;
  assign lead_entry = push[0] ? syndrome[TEST_W-1:0] : comp_entry;

  if (BANKS == 1) begin : g_one_bank
    kz_ram_1r1w #(
        .WIDTH(TEST_W),
        .DEPTH(DEPTH)
    ) u_buffer (
        .clk_i  (clk_i),
        .we_i   (push != '0),
        .waddr_i(write_ptr_q),
        .wdata_i(lead_entry),
        .raddr_i(read_ptr_q),
        .rdata_o(head)
    );
  end else begin : g_two_banks
    // Entry e sits in bank e[0] at row e >> 1. The bank of the write pointer
    // takes the first entry of a cycle and the other bank the second.
    logic [      PTR_W-2:0] next_row;
    logic [1:0][TEST_W-1:0] bank_head;

    assign next_row = write_ptr_q[PTR_W-1:1] + (PTR_W - 1)'(write_ptr_q[0]);

    for (genvar b = 0; b < 2; b++) begin : g_bank
      logic lead;

      assign lead = write_ptr_q[0] == 1'(b);

      kz_ram_1r1w #(
          .WIDTH(TEST_W),
          .DEPTH(DEPTH / 2)
      ) u_buffer (
          .clk_i  (clk_i),
          .we_i   (lead ? (push != '0) : (push == 2'b11)),
          .waddr_i(lead ? write_ptr_q[PTR_W-1:1] : next_row),
          .wdata_i(lead ? lead_entry : comp_entry),
          .raddr_i(read_ptr_q[PTR_W-1:1]),
          .rdata_o(bank_head[b])
      );
    end

    assign head = bank_head[read_ptr_q[0]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + PTR_W'(push[0]) + PTR_W'(push[1]);
      read_ptr_q  <= read_ptr_q + PTR_W'(pop);
      count_q     <= count_q + COUNT_W'(push[0]) + COUNT_W'(push[1]) - COUNT_W'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Granted syndrome
  // ---------------------------------------------------------------------------
  assign syndrome_d = grant_i ? KZ_TDATA_W'(head) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syndrome_q <= '0;
    end else begin
      syndrome_q <= syndrome_d;
    end
  end

  assign syndrome_o = syndrome_q;

  // ---------------------------------------------------------------------------
  // Base word and signature (S7)
  // ---------------------------------------------------------------------------
  // The prediction pass compacts what a fault-free test pass will read, which
  // is the read data with the lane values of the read applied. Spare columns
  // are never compacted.
  logic [ WIDTH-1:0] restored;
  logic [ WIDTH-1:0] compacted;
  logic [ WIDTH-1:0] base_q;
  logic [MISR_W-1:0] misr_next;
  logic [MISR_W-1:0] misr_q;
  logic [MISR_W-1:0] predicted_q;
  logic              verdict_q;
  logic              rom_fail;

  assign restored  = read_data[WIDTH-1:0] ^ expected[WIDTH-1:0];
  assign compacted = (compare.pass == KZ_PASS_PREDICT) ? restored : read_data[WIDTH-1:0];
  assign misr_next = {misr_q[MISR_W-2:0], 1'b0} ^ (misr_q[MISR_W-1] ? MISR_POLY : '0)
                     ^ MISR_W'(compacted);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
    end else if (compare.sign && compare.first) begin
      base_q <= restored;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      misr_q <= '0;
    end else if (flush_i || compare.pass_end) begin
      misr_q <= '0;
    end else if (compare.sign) begin
      misr_q <= misr_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Pass end and verdict (S8)
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      predicted_q <= '0;
    end else if (compare.pass_end && (compare.pass == KZ_PASS_PREDICT)) begin
      predicted_q <= misr_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_q <= 1'b0;
    end else begin
      verdict_q <= (compare.pass_end && (compare.pass == KZ_PASS_TEST) && (misr_q != predicted_q))
          || rom_fail;
    end
  end

  assign verdict_o = verdict_q;
  assign base_o    = KZ_TDATA_W'(base_q);

  // ---------------------------------------------------------------------------
  // ROM signature (S7) and verdict (S8)
  // ---------------------------------------------------------------------------
  // The markers travel beside the expect pipeline, so a read meets its data
  // and the end marker meets the signature of the last read. The signature
  // and the tested bit are kept until the next run with this memory starts.
  logic                    rom_tested;
  logic                    rom_failed;
  logic [KZ_ROM_SIG_W-1:0] rom_sig;

  if (ROM) begin : g_rom
    localparam logic [MISR_W-1:0] EXPECTED = SIGNATURE[MISR_W-1:0];

    typedef struct packed {
      logic sign;
      logic last;
    } rom_step_t;

    rom_step_t [EXPECT_STAGES-1:0] step_q;
    rom_step_t                     step;
    logic      [       MISR_W-1:0] sig_next;
    logic      [       MISR_W-1:0] sig_q;
    logic                          tested_q;
    logic                          failed_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        step_q <= '0;
      end else begin
        step_q[0] <= '{sign: read_i && rom_i, last: pass_end_i && rom_i};
        for (int unsigned s = 1; s < EXPECT_STAGES; s++) begin
          step_q[s] <= step_q[s-1];
        end
      end
    end

    assign step     = step_q[EXPECT_STAGES-1];
    assign sig_next = {sig_q[MISR_W-2:0], 1'b0} ^ (sig_q[MISR_W-1] ? MISR_POLY : '0)
                      ^ MISR_W'(read_data[WIDTH-1:0]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sig_q    <= '0;
        tested_q <= 1'b0;
        failed_q <= 1'b0;
      end else if (start_i) begin
        sig_q    <= '0;
        tested_q <= 1'b0;
        failed_q <= 1'b0;
      end else if (step.last) begin
        tested_q <= 1'b1;
        failed_q <= failed_q || (sig_q != EXPECTED);
      end else if (step.sign) begin
        sig_q <= sig_next;
      end
    end

    assign rom_fail   = step.last && !start_i && (sig_q != EXPECTED);
    assign rom_tested = tested_q;
    assign rom_failed = failed_q;
    assign rom_sig    = KZ_ROM_SIG_W'(sig_q);

    `KZ_ASSUME(e_rom_marker_alone, !(rom_i && read_i && pass_end_i), clk_i, rst_ni)
    `KZ_ASSERT_NEVER(a_rom_sign_at_end, step.sign && step.last, clk_i, rst_ni)
    `KZ_ASSERT(a_rom_verdict_failed, !verdict_q || failed_q, clk_i, rst_ni)
  end else begin : g_ram
    assign rom_fail   = 1'b0;
    assign rom_tested = 1'b0;
    assign rom_failed = 1'b0;
    assign rom_sig    = '0;
  end

  assign rom_tested_o = rom_tested;
  assign rom_failed_o = rom_failed;
  assign rom_sig_o    = rom_sig;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [COUNT_W+1:0] filled;

  assign filled = (COUNT_W + 2)'(count_q) + (COUNT_W + 2)'(push[0]) + (COUNT_W + 2)'(push[1])
                - (COUNT_W + 2)'(pop);

  `KZ_ASSERT_KNOWN(a_grant_known, grant_i, clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(a_fail_known, fail_q, clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(a_comp_fail_known, comp_fail_q, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_push_full, (push != '0) && (filled > (COUNT_W + 2)'(DEPTH)), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_two_pushes, (BANKS == 1) && (push == 2'b11), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_grant_empty, grant_i && (count_q == '0), clk_i, rst_ni)
  `KZ_ASSERT(a_syndrome_idle, $past(grant_i) || (syndrome_o == '0), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_row_range, (row_addr_i >> ROW_W) != '0, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_count_range, count_q > COUNT_W'(DEPTH), clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(a_verdict_known, verdict_q, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_read_and_sign, compare.read && compare.sign, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_sign_at_pass_end, compare.sign && compare.pass_end, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_comp_transparent, comp_read_i && transparent_i, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_comp_raw, comp_read_i && raw_i, clk_i, rst_ni)
  // Yosys reads no $onehot, so the proofs see this form
  function automatic logic single_port(input port_set_t ports);
    return (ports != '0) && ((ports & (ports - 1'b1)) == '0);
  endfunction

  `KZ_ASSERT_NEVER(a_read_port, read_i && !single_port(read_port_i & READERS), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_comp_port, comp_read_i && !single_port(comp_port_i & READERS), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_comp_taken, comp_read_i && !COMPANIONS, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_rom_compare, ROM && (fail_q || comp_fail_q || (push != '0)), clk_i, rst_ni)

endmodule
