// =============================================================================
// kz_apb_props.sv : APB3 response and command properties of kz_apb
// =============================================================================

`include "kz_assert.svh"

module kz_apb_props
  import kz_pkg::*;
#(
    parameter logic [KZ_NUM_MEMS-1:0] ROM_MASK = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of kz_apb
    input logic                           psel_i,
    input logic                           penable_i,
    input logic                           pwrite_i,
    input logic       [KZ_APB_ADDR_W-1:0] paddr_i,
    input logic       [KZ_APB_DATA_W-1:0] pwdata_i,
    input logic       [KZ_APB_DATA_W-1:0] prdata_o,
    input logic                           pready_o,
    input logic                           pslverr_o,
    input logic                           cmd_valid_o,
    input kz_cmd_e                        cmd_o,
    input logic                           ucode_we_o,
    input logic                           cmd_refused_i,
    input logic                           ucode_refused_i,
    input kz_setup_t                      setup_o,
    input kz_status_t                     status_i,

    // CTRL register
    input logic [KZ_NUM_MEMS-1:0] ctrl_mask_q,
    input logic [   KZ_ALG_W-1:0] ctrl_alg_q,

    // SETUP register
    input logic setup_transparent_q,

    // IRQ_STATUS register
    input logic [KZ_IRQ_W-1:0] irq_status_q,

    // ROM signature readout
    input kz_rom_sig_table_t                    rom_sig_i,
    input logic              [KZ_MEM_IDX_W-1:0] rom_sel_q
);

  localparam int unsigned CMD_W = KZ_CTRL_SOFT_REPAIR - KZ_CTRL_START + 1;

  logic                         setup;
  logic                         access;
  logic                         ctrl_write;
  logic                         ctrl_read;
  logic                         last;
  logic                         plain_write;
  logic    [        CMD_W-1:0] command_bits;
  logic                         command_multi;
  kz_cmd_e                      expected_cmd;
  logic    [              1:0] commands_q;
  logic    [KZ_APB_DATA_W-1:0] ctrl_value;
  logic    [KZ_APB_DATA_W-1:0] ctrl_written;
  logic                         setup_seen_q;
  logic                         after_setup_q;
  logic                         first;
  logic    [KZ_APB_DATA_W-1:0] ctrl_first_q;
  logic                         setup_write;
  logic                         setup_read;
  logic                         transparent_first_q;
  logic                         status_read;
  logic    [              2:0] status_flags;
  logic    [              2:0] status_flags_q;
  logic                         lost_write;
  logic                         lost_read;
  logic    [  KZ_NUM_MEMS-1:0] lost_first_q;
  logic                         irq_read;
  logic    [     KZ_IRQ_W-1:0] irq_first_q;
  logic                         irq_read_back;

  assign setup         = psel_i && !penable_i;
  assign access        = psel_i && penable_i;
  assign ctrl_write    = access && pwrite_i && (paddr_i == KZ_REG_CTRL);
  assign ctrl_read     = access && !pwrite_i && (paddr_i == KZ_REG_CTRL);
  assign last          = access && pready_o;
  assign command_bits  = pwdata_i[KZ_CTRL_SOFT_REPAIR:KZ_CTRL_START];
  assign command_multi = $countones(command_bits) > 1;
  assign setup_write   = access && pwrite_i && (paddr_i == KZ_REG_SETUP);
  assign setup_read    = access && !pwrite_i && (paddr_i == KZ_REG_SETUP);
  assign status_read   = access && !pwrite_i && (paddr_i == KZ_REG_STATUS);
  assign lost_write    = access && pwrite_i && (paddr_i == KZ_REG_CONTENT_LOST);
  assign lost_read     = access && !pwrite_i && (paddr_i == KZ_REG_CONTENT_LOST);
  assign irq_read      = access && !pwrite_i && (paddr_i == KZ_REG_IRQ_STATUS);
  assign irq_read_back = prdata_o == KZ_APB_DATA_W'(irq_first_q);
  assign status_flags  = {status_i.content_risk, status_i.abort_pending, status_i.transparent};

  // Writes that no check refuses
  assign plain_write = pwrite_i && ((paddr_i inside {KZ_REG_SETUP, KZ_REG_PAUSE, KZ_REG_IRQ_STATUS,
                                                      KZ_REG_IRQ_ENABLE, KZ_REG_STOP_COUNT}) ||
                                    ((paddr_i == KZ_REG_CTRL) && (command_bits == '0)));

  always_comb begin
    unique case (command_bits)
      5'b00001: expected_cmd = KZ_CMD_RUN;
      5'b00010: expected_cmd = KZ_CMD_ABORT;
      5'b00100: expected_cmd = KZ_CMD_RELEASE;
      5'b01000: expected_cmd = KZ_CMD_CLEAR;
      5'b10000: expected_cmd = KZ_CMD_SOFT_REPAIR;
      default:  expected_cmd = KZ_CMD_NONE;
    endcase
  end

  always_comb begin
    ctrl_value                            = '0;
    ctrl_value[KZ_NUM_MEMS-1:0]           = ctrl_mask_q;
    ctrl_value[KZ_CTRL_ALG_LSB+:KZ_ALG_W] = ctrl_alg_q;
  end

  assign ctrl_written = pwdata_i & (KZ_APB_DATA_W'((1 << KZ_NUM_MEMS) - 1) |
                                    (KZ_APB_DATA_W'((1 << KZ_ALG_W) - 1) << KZ_CTRL_ALG_LSB));

  // A setup phase sampled out of reset since reset, and the first access
  // cycle, which follows every setup phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_seen_q  <= 1'b0;
      after_setup_q <= 1'b0;
    end else begin
      after_setup_q <= setup;
      if (setup) setup_seen_q <= 1'b1;
    end
  end

  assign first = access && after_setup_q;

  // Register values in the last first access cycle, in which a read takes
  // its register value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_first_q        <= '0;
      transparent_first_q <= 1'b0;
      status_flags_q      <= '0;
      lost_first_q        <= '0;
      irq_first_q         <= '0;
    end else if (first) begin
      ctrl_first_q        <= ctrl_value;
      transparent_first_q <= setup_transparent_q;
      status_flags_q      <= status_flags;
      lost_first_q        <= status_i.content_lost;
      irq_first_q         <= irq_status_q;
    end
  end

  // Commands started since the last setup phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commands_q <= '0;
    end else if (setup) begin
      commands_q <= '0;
    end else if (cmd_valid_o && (commands_q != '1)) begin
      commands_q <= commands_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Master
  // ---------------------------------------------------------------------------
  `KZ_ASSUME(e_setup_first, !access || $past(setup) || $past(access && !pready_o), clk_i, rst_ni)
  `KZ_ASSUME(e_access_next, !$past(setup) || access, clk_i, rst_ni)
  `KZ_ASSUME(e_access_held, !$past(access && !pready_o) || access, clk_i, rst_ni)
  `KZ_ASSUME(e_addr_stable, !access || (paddr_i == $past(paddr_i)), clk_i, rst_ni)
  `KZ_ASSUME(e_write_stable, !access || (pwrite_i == $past(pwrite_i)), clk_i, rst_ni)
  `KZ_ASSUME(e_wdata_stable, !(access && pwrite_i) || (pwdata_i == $past(pwdata_i)), clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  `KZ_ASSERT(a_pready_wait, !(access && $past(setup)) || !pready_o, clk_i, rst_ni)
  `KZ_ASSERT(a_pready_other, (access && $past(setup)) || pready_o, clk_i, rst_ni)
  `KZ_ASSERT(a_pslverr_access, !pslverr_o || last, clk_i, rst_ni)
  `KZ_ASSERT(a_prdata_read, (access && !pwrite_i) || (prdata_o == '0), clk_i, rst_ni)
  `KZ_ASSERT(a_prdata_second, !first || (prdata_o == '0), clk_i, rst_ni)
  `KZ_ASSERT(a_prdata_error, !pslverr_o || (prdata_o == '0), clk_i, rst_ni)
  `KZ_ASSERT(a_plain_taken, !(last && plain_write && setup_seen_q) || !pslverr_o, clk_i, rst_ni)
  `KZ_ASSERT(a_misaligned, !(last && (paddr_i[1:0] != 2'b00)) || pslverr_o, clk_i, rst_ni)
  `KZ_ASSERT(a_ctrl_read,
             !(ctrl_read && last && setup_seen_q) || (!pslverr_o && (prdata_o == ctrl_first_q)),
             clk_i, rst_ni)
  `KZ_ASSERT(a_irq_read, !(irq_read && last && setup_seen_q) || (!pslverr_o && irq_read_back),
             clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  `KZ_ASSERT(a_cmd_in_write, !cmd_valid_o || (ctrl_write && $past(setup)), clk_i, rst_ni)
  `KZ_ASSERT(a_cmd_decoded,
             !cmd_valid_o || ((expected_cmd != KZ_CMD_NONE) && (cmd_o == expected_cmd)), clk_i,
             rst_ni)
  `KZ_ASSERT(a_cmd_once, (commands_q + 2'(cmd_valid_o)) <= 2'd1, clk_i, rst_ni)
  `KZ_ASSERT(a_cmd_multi_none, !(ctrl_write && command_multi) || !cmd_valid_o, clk_i, rst_ni)
  `KZ_ASSERT(a_cmd_multi_refused, !(ctrl_write && command_multi && last) || pslverr_o, clk_i,
             rst_ni)
  `KZ_ASSERT(a_cmd_refused, !$past(cmd_valid_o) || (pslverr_o == $past(cmd_refused_i)), clk_i,
             rst_ni)
  `KZ_ASSERT(a_ucode_in_write, !ucode_we_o || (access && pwrite_i && $past(setup) && !cmd_valid_o),
             clk_i, rst_ni)
  `KZ_ASSERT(a_ucode_refused, !$past(ucode_we_o) || (pslverr_o == $past(ucode_refused_i)), clk_i,
             rst_ni)

  // ---------------------------------------------------------------------------
  // CTRL store
  // ---------------------------------------------------------------------------
  `KZ_ASSERT(a_ctrl_refused_keeps,
             !(ctrl_write && last && pslverr_o) || (ctrl_value == ctrl_first_q), clk_i, rst_ni)
  `KZ_ASSERT(a_ctrl_taken_stores,
             !(ctrl_write && last && !pslverr_o) || (ctrl_value == ctrl_written), clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Transparent run fields
  // ---------------------------------------------------------------------------
  logic transp_written;
  logic transp_read_back;
  logic status_flags_read;
  logic lost_read_back;

  assign transp_written    = setup_transparent_q == pwdata_i[KZ_APB_SETUP_TRANSP];
  assign transp_read_back  = prdata_o[KZ_APB_SETUP_TRANSP] == transparent_first_q;
  assign status_flags_read = prdata_o[KZ_APB_DATA_W-1:KZ_APB_STATUS_TRANSP] ==
                             (KZ_APB_DATA_W - KZ_APB_STATUS_TRANSP)'(status_flags_q);
  assign lost_read_back    = prdata_o == KZ_APB_DATA_W'(lost_first_q);

  `KZ_ASSERT(a_transp_stores, !(setup_write && last && !pslverr_o) || transp_written, clk_i, rst_ni)
  `KZ_ASSERT(a_transp_read,
             !(setup_read && last && setup_seen_q) || (!pslverr_o && transp_read_back), clk_i,
             rst_ni)
  `KZ_ASSERT(a_transp_forward, setup_o.transparent == setup_transparent_q, clk_i, rst_ni)
  `KZ_ASSERT(a_status_flags,
             !(status_read && last && setup_seen_q) || (!pslverr_o && status_flags_read), clk_i,
             rst_ni)
  `KZ_ASSERT(a_lost_read, !(lost_read && last && setup_seen_q) || (!pslverr_o && lost_read_back),
             clk_i, rst_ni)
  `KZ_ASSERT(a_lost_refused, !(lost_write && last) || pslverr_o, clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // ROM fields
  // ---------------------------------------------------------------------------
  // A read returns the values of its first access cycle. ROM_SIG_SEL stores
  // its index only, and a read that follows shows the new selection.
  localparam int unsigned SIG_WORDS_W = KZ_ROM_SIG_WORDS * KZ_APB_DATA_W;

  logic                                         sel_write;
  logic                                         sel_read;
  logic                                         sig_read;
  logic                                         sig_write;
  logic                                         sig_addr;
  logic                                         mask_read;
  logic [KZ_APB_DATA_W-1:0]                     sel_value;
  logic [KZ_ROM_SIG_WORDS-1:0][KZ_APB_DATA_W-1:0] sig_words;
  logic [KZ_APB_DATA_W-1:0]                     mask_value;
  logic [KZ_APB_DATA_W-1:0]                     sel_first_q;
  logic [KZ_ROM_SIG_WORDS-1:0][KZ_APB_DATA_W-1:0] sig_first_q;
  logic [KZ_APB_DATA_W-1:0]                     mask_first_q;
  logic [1:0]                                   sig_word;

  assign sel_write = access && pwrite_i && (paddr_i == KZ_REG_ROM_SIG_SEL);
  assign sel_read  = access && !pwrite_i && (paddr_i == KZ_REG_ROM_SIG_SEL);
  assign sig_word  = 2'((paddr_i - KZ_REG_ROM_SIG) >> 2);
  assign sig_addr  = paddr_i inside {KZ_REG_ROM_SIG, KZ_REG_ROM_SIG + 12'd4, KZ_REG_ROM_SIG + 12'd8};
  assign sig_read  = access && !pwrite_i && sig_addr;
  assign sig_write = access && pwrite_i && sig_addr;
  assign mask_read = access && !pwrite_i && (paddr_i == KZ_REG_FAIL_MASK);

  always_comb begin
    sel_value                       = '0;
    sel_value[KZ_MEM_IDX_W-1:0]     = rom_sel_q;
    sel_value[KZ_APB_ROM_SEL_VALID] = ROM_MASK[rom_sel_q] && status_i.rom_tested[rom_sel_q];
    sel_value[KZ_APB_ROM_SEL_ROM]   = ROM_MASK[rom_sel_q];
    sig_words = ROM_MASK[rom_sel_q] ? SIG_WORDS_W'(rom_sig_i[rom_sel_q]) : '0;
    mask_value = {status_i.rom_tested, status_i.fail_mask};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_first_q  <= '0;
      sig_first_q  <= '0;
      mask_first_q <= '0;
    end else if (first) begin
      sel_first_q  <= sel_value;
      sig_first_q  <= sig_words;
      mask_first_q <= mask_value;
    end
  end

  `KZ_ASSERT(a_rom_sel_stores,
             !(sel_write && last && !pslverr_o) || (rom_sel_q == pwdata_i[KZ_MEM_IDX_W-1:0]),
             clk_i, rst_ni)
  `KZ_ASSERT(a_rom_sel_read,
             !(sel_read && last && setup_seen_q) || (!pslverr_o && (prdata_o == sel_first_q)),
             clk_i, rst_ni)
  `KZ_ASSERT(
      a_rom_sig_read,
      !(sig_read && last && setup_seen_q) || (!pslverr_o && (prdata_o == sig_first_q[sig_word])),
      clk_i, rst_ni)
  `KZ_ASSERT(a_rom_sig_refused, !(sig_write && last) || pslverr_o, clk_i, rst_ni)
  `KZ_ASSERT(a_fail_mask_read,
             !(mask_read && last && setup_seen_q) || (!pslverr_o && (prdata_o == mask_first_q)),
             clk_i, rst_ni)

endmodule

bind kz_apb kz_apb_props #(
    .ROM_MASK(ROM_MASK)
) u_props (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .psel_i             (psel_i),
    .penable_i          (penable_i),
    .pwrite_i           (pwrite_i),
    .paddr_i            (paddr_i),
    .pwdata_i           (pwdata_i),
    .prdata_o           (prdata_o),
    .pready_o           (pready_o),
    .pslverr_o          (pslverr_o),
    .cmd_valid_o        (cmd_valid_o),
    .cmd_o              (cmd_o),
    .ucode_we_o         (ucode_we_o),
    .cmd_refused_i      (cmd_refused_i),
    .ucode_refused_i    (ucode_refused_i),
    .setup_o            (setup_o),
    .status_i           (status_i),
    .ctrl_mask_q        (ctrl_mask_q),
    .ctrl_alg_q         (ctrl_alg_q),
    .setup_transparent_q(setup_q.transparent),
    .irq_status_q       (irq_status_q),
    .rom_sig_i          (rom_sig_i),
    .rom_sel_q          (rom_sel_q)
);
