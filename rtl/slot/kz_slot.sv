// =============================================================================
// kz_slot.sv : test slot of one memory
// =============================================================================

module kz_slot
  import kz_pkg::*;
#(
    parameter kz_mem_cfg_t                    CFG       = KZ_DEFAULT_CFG[0],
    parameter int unsigned                    INDEX     = 0,
    parameter logic        [KZ_ROM_SIG_W-1:0] SIGNATURE = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Broadcast bus
    input  kz_op_t                       op_i,
    // Session membership arrives as testing_i, so the session fields are unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  kz_run_cfg_t                  run_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         flush_i,
    input  logic                         grant_i,
    output logic                         fail_o,
    output logic                         comp_fail_o,
    output logic        [KZ_TDATA_W-1:0] syndrome_o,
    output logic                         verdict_o,

    // Ownership
    input logic ready_i,
    input logic owned_i,
    input logic testing_i,

    // System side
    input  kz_sys_req_t                                   sys_req_i,
    output logic        [   KZ_DATA_W-1:0]                sys_rdata_o,
    input  kz_sys_req_t [KZ_PORTS_MAX-1:1]                sys_port_req_i,
    output logic        [KZ_PORTS_MAX-1:1][KZ_DATA_W-1:0] sys_port_rdata_o,
    output logic                                          lock_o,

    // Memory pins
    output kz_mem_req_t                                         mem_req_o,
    input  logic             [  KZ_TDATA_W-1:0]                 mem_rdata_i,
    output kz_mem_port_req_t [KZ_PORTS_MAX-1:1]                 mem_port_req_o,
    input  logic             [KZ_PORTS_MAX-1:1][KZ_TDATA_W-1:0] mem_port_rdata_i,

    // Redundancy analysis, idle in a ROM
    /* verilator lint_off UNUSEDSIGNAL */
    input  kz_bira_ctl_t bira_ctl_i,
    input  kz_repair_t   segment_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output kz_bira_sol_t bira_sol_o,

    // ROM tested and failed bits and signature
    output logic                    rom_tested_o,
    output logic                    rom_failed_o,
    output logic [KZ_ROM_SIG_W-1:0] rom_sig_o,

    // Boundary register
    input  logic wbr_clk_i,
    input  logic wbr_serial_i,
    input  logic wbr_ring_i,
    input  logic wbr_access_i,
    input  logic wbr_si_i,
    output logic wbr_so_o,
    input  logic wbr_shift_i,
    input  logic wbr_capture_in_i,
    input  logic wbr_capture_out_i,
    output logic ring_conflict_o
);

  `include "kz_assert.svh"

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned          APPLY_DELAY = KZ_MEM_CYCLE - KZ_BUS_STAGES;
  localparam int unsigned          PORTS       = kz_port_count(CFG);
  localparam logic                 PORT0_READS = kz_port_reads(CFG, 0);
  localparam logic [KZ_DATA_W-1:0] WIDTH_MASK  = KZ_DATA_W'((73'd1 << CFG.width) - 73'd1);
  localparam logic                 ROM         = kz_is_rom(CFG);
  // verilog_format: on

  if (!kz_ports_legal(CFG)) begin : g_illegal_ports
    $error("kz_slot: memory %0d has an illegal port mix", INDEX);
  end

  // ---------------------------------------------------------------------------
  // Mode levels
  // ---------------------------------------------------------------------------
  // testing_i is delayed to the cycle in which the input cells drive the pins,
  // so an op accepted while testing_i was high always reaches the memory and
  // stale cell contents never do. A release waits for the delayed level too,
  // so a memory never turns functional while its last op is still applied.
  // The external-test levels take every memory out of function, owned or not.
  logic                   functional;
  logic                   apply;
  logic                   extest;
  logic                   access;
  logic                   parallel;
  logic [APPLY_DELAY-1:0] testing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      testing_q <= '0;
    end else begin
      testing_q <= {testing_q[APPLY_DELAY-2:0], testing_i};
    end
  end

  assign apply      = ready_i && testing_q[APPLY_DELAY-1];
  assign functional = ready_i && !owned_i && !apply && !wbr_serial_i;
  assign extest     = wbr_serial_i && !wbr_ring_i;
  assign access     = ready_i && wbr_serial_i && wbr_ring_i && wbr_access_i;
  assign parallel   = owned_i && !wbr_serial_i;
  assign lock_o     = !functional;

  // ---------------------------------------------------------------------------
  // Address and data generation (S3)
  // ---------------------------------------------------------------------------
  kz_mem_req_t                         test_req;
  kz_mem_port_req_t [KZ_PORTS_MAX-1:1] test_port_req;
  logic                                read;
  logic             [KZ_PORTS_MAX-1:0] read_port;
  logic             [             1:0] pol;
  kz_bg_e                              bg;
  logic                                row;
  logic                                col;
  logic                                comp_read;
  logic             [KZ_PORTS_MAX-1:0] comp_port;
  logic             [             1:0] comp_pol;
  logic                                comp_row;
  logic                                comp_col;
  logic                                first;
  kz_pass_e                            pass;
  logic                                pass_end;

  kz_agen #(
      .CFG(CFG)
  ) u_agen (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .op_i          (op_i),
      .order_i       (run_cfg_i.order),
      .spare_region_i(run_cfg_i.spare_region),
      .raw_i         (run_cfg_i.raw),
      .transparent_i (run_cfg_i.transparent),
      .port_pass_i   (run_cfg_i.port_pass),
      .testing_i     (testing_i),
      .req_o         (test_req),
      .port_req_o    (test_port_req),
      .read_o        (read),
      .read_port_o   (read_port),
      .pol_o         (pol),
      .bg_o          (bg),
      .row_o         (row),
      .col_o         (col),
      .comp_read_o   (comp_read),
      .comp_port_o   (comp_port),
      .comp_pol_o    (comp_pol),
      .comp_row_o    (comp_row),
      .comp_col_o    (comp_col),
      .first_o       (first),
      .pass_o        (pass),
      .pass_end_o    (pass_end)
  );

  // ---------------------------------------------------------------------------
  // Transparent write data (S3)
  // ---------------------------------------------------------------------------
  // The base word of an element's first read is in the collar by the time its
  // first write leaves kz_agen, because the sequencer holds the write back by
  // KZ_TM_BUBBLES cycles. Only the port that writes takes it.
  kz_mem_req_t                         cell_req;
  kz_mem_port_req_t [KZ_PORTS_MAX-1:1] cell_port_req;
  logic             [  KZ_TDATA_W-1:0] base;

  always_comb begin
    cell_req      = test_req;
    cell_port_req = test_port_req;
    if (run_cfg_i.transparent && test_req.we) begin
      cell_req.wdata = test_req.wdata ^ base;
    end
    for (int unsigned p = 1; p < KZ_PORTS_MAX; p++) begin
      if (run_cfg_i.transparent && test_port_req[p].we) begin
        cell_port_req[p].wdata = test_port_req[p].wdata ^ base;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Boundary register (S4 and S7)
  // ---------------------------------------------------------------------------
  logic [KZ_PORTS_MAX-1:0][KZ_TDATA_W-1:0] test_rdata;

  kz_wbr #(
      .CFG(CFG)
  ) u_wbr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wbr_clk_i       (wbr_clk_i),
      .functional_i    (functional),
      .apply_i         (apply),
      .extest_i        (extest),
      .access_i        (access),
      .parallel_i      (parallel),
      .shift_i         (wbr_shift_i),
      .capture_in_i    (wbr_capture_in_i),
      .capture_out_i   (wbr_capture_out_i),
      .si_i            (wbr_si_i),
      .so_o            (wbr_so_o),
      .sys_req_i       (sys_req_i),
      .sys_port_req_i  (sys_port_req_i),
      .sys_rdata_o     (sys_rdata_o),
      .sys_port_rdata_o(sys_port_rdata_o),
      .test_req_i      (cell_req),
      .test_port_req_i (cell_port_req),
      .test_rdata_o    (test_rdata),
      .mem_req_o       (mem_req_o),
      .mem_rdata_i     (mem_rdata_i),
      .mem_port_req_o  (mem_port_req_o),
      .mem_port_rdata_i(mem_port_rdata_i),
      .ring_conflict_o (ring_conflict_o)
  );

  // ---------------------------------------------------------------------------
  // Collar (S8)
  // ---------------------------------------------------------------------------
  // The repair pins compare the row field of the primary read's pin address,
  // which in a spare-region run is the spare index.
  logic [ KZ_ADDR_W-1:0] read_addr;
  logic [  KZ_ROW_W-1:0] test_row;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [KZ_TDATA_W-1:0] cmp_syndrome;
  logic [  KZ_ROW_W-1:0] cmp_row;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    read_addr = read_port[0] ? test_req.addr : '0;
    for (int unsigned p = 1; p < PORTS; p++) begin
      if (read_port[p]) read_addr |= test_port_req[p].addr;
    end
  end

  assign test_row = KZ_ROW_W'(read_addr >> CFG.mux_log2);

  // A ROM idles in a spare-region run, so its end marker makes no compare
  logic rom_session;
  logic run_start;

  assign rom_session = run_cfg_i.rom && !run_cfg_i.spare_region;
  assign run_start   = bira_ctl_i.start && bira_ctl_i.mask[INDEX];

  kz_collar #(
      .CFG      (CFG),
      .SIGNATURE(SIGNATURE)
  ) u_collar (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .record_en_i   (run_cfg_i.record_en),
      .transparent_i (run_cfg_i.transparent),
      .flush_i       (flush_i),
      .grant_i       (grant_i),
      .rom_i         (rom_session),
      .start_i       (run_start),
      .read_i        (read),
      .read_port_i   (read_port),
      .raw_i         (test_req.raw),
      .pol_i         (pol),
      .bg_i          (bg),
      .row_i         (row),
      .col_i         (col),
      .comp_read_i   (comp_read),
      .comp_port_i   (comp_port),
      .comp_pol_i    (comp_pol),
      .comp_row_i    (comp_row),
      .comp_col_i    (comp_col),
      .first_i       (first),
      .pass_i        (pass),
      .pass_end_i    (pass_end),
      .row_addr_i    (test_row),
      .rdata_i       (test_rdata),
      .fail_o        (fail_o),
      .comp_fail_o   (comp_fail_o),
      .syndrome_o    (syndrome_o),
      .cmp_syndrome_o(cmp_syndrome),
      .cmp_row_o     (cmp_row),
      .verdict_o     (verdict_o),
      .base_o        (base),
      .rom_tested_o  (rom_tested_o),
      .rom_failed_o  (rom_failed_o),
      .rom_sig_o     (rom_sig_o)
  );

  // ---------------------------------------------------------------------------
  // Redundancy analysis (S9 and later)
  // ---------------------------------------------------------------------------
  // A ROM has no spares and its collar never fails a read, so it has no
  // analyzer and its solution is never valid.
  if (ROM) begin : g_no_bira
    assign bira_sol_o = '0;
  end else begin : g_bira
    kz_bira #(
        .CFG  (CFG),
        .INDEX(INDEX)
    ) u_bira (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .ctl_i     (bira_ctl_i),
        .segment_i (segment_i),
        .fail_i    (fail_o),
        .syndrome_i(cmp_syndrome),
        .row_i     (cmp_row),
        .sol_o     (bira_sol_o)
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // A port that writes a word while another port of the memory accesses the
  // same word, counted where the block drives the pins
  kz_mem_req_t [KZ_PORTS_MAX-1:0] pins;
  logic        [KZ_PORTS_MAX-1:0] pin_ce;
  logic                           port_clash;

  always_comb begin
    pins[0] = mem_req_o;
    for (int unsigned p = 1; p < KZ_PORTS_MAX; p++) begin
      pins[p] = '{
          ce: mem_port_req_o[p].ce,
          we: mem_port_req_o[p].we,
          addr: mem_port_req_o[p].addr,
          wdata: mem_port_req_o[p].wdata,
          wmask: mem_port_req_o[p].wmask,
          spare_row: mem_port_req_o[p].spare_row,
          raw: 1'b0
      };
    end

    for (int unsigned p = 0; p < KZ_PORTS_MAX; p++) pin_ce[p] = pins[p].ce;

    port_clash = 1'b0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned q = 0; q < PORTS; q++) begin
        if (p != q && pins[p].ce && pins[p].we && pins[q].ce && (pins[p].addr == pins[q].addr)
            && ((CFG.spare_rows == '0) || (pins[p].spare_row == pins[q].spare_row))) begin
          port_clash = 1'b1;
        end
      end
    end
  end

  `KZ_ASSERT_NEVER(a_testing_unowned, testing_i && !owned_i, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_locked_access, !functional && !apply && !access && (pin_ce != '0), clk_i,
                   rst_ni)
  `KZ_ASSERT_NEVER(a_serial_apply, wbr_serial_i && apply, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_port_clash, !functional && port_clash, clk_i, rst_ni)
  `KZ_ASSERT(
      a_functional_rdata,
      !functional || !PORT0_READS || (sys_rdata_o == (mem_rdata_i[KZ_DATA_W-1:0] & WIDTH_MASK)),
      clk_i, rst_ni)
  `KZ_ASSERT(a_ring_conflict_access, !ring_conflict_o || $past(access), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_rom_analyzer, ROM && bira_sol_o.valid, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_rom_fail, ROM && (fail_o || comp_fail_o), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_rom_failed_untested, ROM && rom_failed_o && !rom_tested_o, clk_i, rst_ni)

  for (genvar p = 1; p < KZ_PORTS_MAX; p++) begin : g_port_check
    localparam logic PORT_READS = (p < PORTS) && kz_port_reads(CFG, p);

    logic [KZ_DATA_W-1:0] expected_rdata;

    assign expected_rdata = PORT_READS ? (mem_port_rdata_i[p][KZ_DATA_W-1:0] & WIDTH_MASK) : '0;

    `KZ_ASSERT(a_functional_port_rdata, !functional || (sys_port_rdata_o[p] == expected_rdata),
               clk_i, rst_ni)
  end

endmodule
