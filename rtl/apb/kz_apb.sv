// =============================================================================
// kz_apb.sv : APB3 register file and interrupt
// =============================================================================

`include "kz_assert.svh"

module kz_apb
  import kz_pkg::*;
#(
    parameter logic [KZ_NUM_MEMS-1:0] ROM_MASK = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // APB3 slave
    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic [KZ_APB_ADDR_W-1:0] paddr_i,
    input  logic [KZ_APB_DATA_W-1:0] pwdata_i,
    output logic [KZ_APB_DATA_W-1:0] prdata_o,
    output logic                     pready_o,
    output logic                     pslverr_o,
    output logic                     irq_o,

    // Scheduler
    output logic                               cmd_valid_o,
    output kz_cmd_e                            cmd_o,
    output kz_setup_t                          setup_o,
    output logic                               ucode_we_o,
    output logic                               ucode_comp_o,
    output logic         [KZ_UCODE_ADDR_W-1:0] ucode_addr_o,
    output logic         [     KZ_UCODE_W-1:0] ucode_data_o,
    output logic         [       KZ_ERR_W-1:0] err_set_o,
    input  logic                               cmd_refused_i,
    input  logic                               ucode_refused_i,
    input  logic                               run_end_i,
    input  logic                               err_event_i,
    input  logic                               apb_owner_i,
    // The snapshot counter, the stop point and the reserved bits are WSP only
    /* verilator lint_off UNUSEDSIGNAL */
    input  kz_status_t                         status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kz_bira_sol_t [    KZ_NUM_MEMS-1:0] bira_sol_i,

    // Signature of every ROM
    input kz_rom_sig_table_t rom_sig_i
);

  // ---------------------------------------------------------------------------
  // Register decode
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned WORD_W            = KZ_APB_ADDR_W - 2;
  localparam int unsigned INDEX_W           = 6;
  localparam int unsigned BG_SET_W          = $bits(kz_bg_set_e);

  // REPAIR word layout
  localparam int unsigned REPAIR_ROW_EN     = 4;
  localparam int unsigned REPAIR_COL_EN     = 8;
  localparam int unsigned REPAIR_HIGH       = 16;
  localparam int unsigned REPAIR_COL_STRIDE = 8;
  // verilog_format: on

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_CTRL,
    REG_SETUP,
    REG_PAUSE,
    REG_STATUS,
    REG_ERRORS,
    REG_FAIL_MASK,
    REG_REPAIRABLE,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_FROZEN_CYCLES,
    REG_PAUSE_CYCLES,
    REG_RUN_CYCLES,
    REG_SOFT_REPAIR,
    REG_STOP_COUNT,
    REG_OWNED,
    REG_CONTENT_LOST,
    REG_ROM_SIG_SEL,
    REG_ROM_SIG,
    REG_FAIL_COUNT,
    REG_UCODE,
    REG_UCODE_COMP,
    REG_REPAIR
  } reg_e;

  typedef struct packed {
    logic [KZ_BUDGET_W-1:0] budget;
    logic                   companions;
    kz_stop_e               stop_mode;
    logic                   transparent;
    logic                   spare_region;
    logic                   raw;
    kz_order_e              order;
    logic [BG_SET_W-1:0]    bg_set;
  } apb_setup_t;

  // Word offsets of the four arrays
  // verilog_format: off  Verible does not align localparam values
  localparam logic [WORD_W-1:0] FAIL_COUNT_WORD = KZ_REG_FAIL_COUNT[KZ_APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] UCODE_WORD      = KZ_REG_UCODE[KZ_APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] UCODE_COMP_WORD = KZ_REG_UCODE_COMP[KZ_APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] REPAIR_WORD     = KZ_REG_REPAIR[KZ_APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] ROM_SIG_WORD    = KZ_REG_ROM_SIG[KZ_APB_ADDR_W-1:2];
  localparam int unsigned       REPAIR_COUNT    = KZ_NUM_MEMS * KZ_REPAIR_WORDS;
  // verilog_format: on

  reg_e               decode_reg;
  logic [INDEX_W-1:0] decode_index;
  logic [ WORD_W-1:0] paddr_word;

  assign paddr_word = paddr_i[KZ_APB_ADDR_W-1:2];

  always_comb begin
    decode_reg   = REG_NONE;
    decode_index = '0;

    unique case (paddr_i)
      KZ_REG_ID:            decode_reg = REG_ID;
      KZ_REG_CTRL:          decode_reg = REG_CTRL;
      KZ_REG_SETUP:         decode_reg = REG_SETUP;
      KZ_REG_PAUSE:         decode_reg = REG_PAUSE;
      KZ_REG_STATUS:        decode_reg = REG_STATUS;
      KZ_REG_ERRORS:        decode_reg = REG_ERRORS;
      KZ_REG_FAIL_MASK:     decode_reg = REG_FAIL_MASK;
      KZ_REG_REPAIRABLE:    decode_reg = REG_REPAIRABLE;
      KZ_REG_IRQ_STATUS:    decode_reg = REG_IRQ_STATUS;
      KZ_REG_IRQ_ENABLE:    decode_reg = REG_IRQ_ENABLE;
      KZ_REG_FROZEN_CYCLES: decode_reg = REG_FROZEN_CYCLES;
      KZ_REG_PAUSE_CYCLES:  decode_reg = REG_PAUSE_CYCLES;
      KZ_REG_RUN_CYCLES:    decode_reg = REG_RUN_CYCLES;
      KZ_REG_SOFT_REPAIR:   decode_reg = REG_SOFT_REPAIR;
      KZ_REG_STOP_COUNT:    decode_reg = REG_STOP_COUNT;
      KZ_REG_OWNED:         decode_reg = REG_OWNED;
      KZ_REG_CONTENT_LOST:  decode_reg = REG_CONTENT_LOST;
      KZ_REG_ROM_SIG_SEL:   decode_reg = REG_ROM_SIG_SEL;
      default: begin
        if (paddr_i[1:0] != 2'b00) begin
          decode_reg = REG_NONE;
        end else if (paddr_word >= ROM_SIG_WORD &&
                     paddr_word < ROM_SIG_WORD + WORD_W'(KZ_ROM_SIG_WORDS)) begin
          decode_reg   = REG_ROM_SIG;
          decode_index = INDEX_W'(paddr_word - ROM_SIG_WORD);
        end else if (paddr_word >= FAIL_COUNT_WORD &&
                     paddr_word < FAIL_COUNT_WORD + WORD_W'(KZ_NUM_MEMS)) begin
          decode_reg   = REG_FAIL_COUNT;
          decode_index = INDEX_W'(paddr_word - FAIL_COUNT_WORD);
        end else if (paddr_word >= UCODE_WORD &&
                     paddr_word < UCODE_WORD + WORD_W'(KZ_UCODE_DEPTH)) begin
          decode_reg   = REG_UCODE;
          decode_index = INDEX_W'(paddr_word - UCODE_WORD);
        end else if (paddr_word >= UCODE_COMP_WORD &&
                     paddr_word < UCODE_COMP_WORD + WORD_W'(KZ_UCODE_DEPTH)) begin
          decode_reg   = REG_UCODE_COMP;
          decode_index = INDEX_W'(paddr_word - UCODE_COMP_WORD);
        end else if (paddr_word >= REPAIR_WORD &&
                     paddr_word < REPAIR_WORD + WORD_W'(REPAIR_COUNT)) begin
          decode_reg   = REG_REPAIR;
          decode_index = INDEX_W'(paddr_word - REPAIR_WORD);
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------
  logic         [  KZ_NUM_MEMS-1:0] ctrl_mask_q;
  logic         [     KZ_ALG_W-1:0] ctrl_alg_q;
  apb_setup_t                       setup_q;
  logic         [   KZ_PAUSE_W-1:0] pause_q;
  logic         [   KZ_COUNT_W-1:0] stop_count_q;
  logic         [     KZ_IRQ_W-1:0] irq_enable_q;
  logic         [ KZ_MEM_IDX_W-1:0] rom_sel_q;
  logic         [     KZ_IRQ_W-1:0] irq_status_q;
  logic                             irq_q;

  // ---------------------------------------------------------------------------
  // Setup phase capture
  // ---------------------------------------------------------------------------
  // Only the decode is registered in the setup phase, and the read
  // multiplexer works from it in the first access cycle, so no APB input
  // reaches a flop beyond these in the cycle it arrives. A request captured
  // while the block was in reset never shows as valid.
  logic                       setup_phase;
  logic                       req_valid_q;
  logic                       req_write_q;
  reg_e                       req_reg_q;
  logic [        INDEX_W-1:0] req_index_q;
  logic [  KZ_APB_DATA_W-1:0] req_wdata_q;

  assign setup_phase = psel_i && !penable_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_write_q <= 1'b0;
      req_reg_q   <= REG_NONE;
      req_index_q <= '0;
      req_wdata_q <= '0;
    end else begin
      req_valid_q <= setup_phase;
      if (setup_phase) begin
        req_write_q <= pwrite_i;
        req_reg_q   <= decode_reg;
        req_index_q <= decode_index;
        req_wdata_q <= pwdata_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // First access cycle
  // ---------------------------------------------------------------------------
  logic                                     strobe;
  logic                                     write;
  logic                                     read_only;
  logic [KZ_CTRL_SOFT_REPAIR:KZ_CTRL_START] command_bits;
  logic                                     command_multi;
  logic                                     request_ctrl;
  logic                                     request_command;
  logic                                     request_ucode;
  logic                                     ctrl_write;
  logic                                     command_write;
  logic                                     refused;

  // APB3 always follows a setup phase with an access phase, so the first
  // access cycle is known from the registered setup alone. PSEL and PENABLE
  // are left out of the strobe to keep the input pins off the long paths
  // into the scheduler.
  assign strobe = req_valid_q;
  assign write = strobe && req_write_q;

  assign read_only = !(req_reg_q inside {REG_CTRL, REG_SETUP, REG_PAUSE, REG_IRQ_STATUS,
                                          REG_IRQ_ENABLE, REG_STOP_COUNT, REG_UCODE,
                                          REG_UCODE_COMP, REG_ROM_SIG_SEL});

  assign command_bits = req_wdata_q[KZ_CTRL_SOFT_REPAIR:KZ_CTRL_START];
  assign command_multi = (command_bits & (command_bits - 1'b1)) != '0;

  // Write decode
  assign request_ctrl    = req_write_q && (req_reg_q == REG_CTRL);
  assign request_command = request_ctrl && (command_bits != '0) && !command_multi;
  assign request_ucode   = req_write_q && (req_reg_q inside {REG_UCODE, REG_UCODE_COMP});
  assign ctrl_write      = strobe && request_ctrl;
  assign command_write   = strobe && request_command;

  always_comb begin
    cmd_o = KZ_CMD_NONE;
    case (1'b1)
      command_bits[KZ_CTRL_START]:       cmd_o = KZ_CMD_RUN;
      command_bits[KZ_CTRL_ABORT]:       cmd_o = KZ_CMD_ABORT;
      command_bits[KZ_CTRL_RELEASE]:     cmd_o = KZ_CMD_RELEASE;
      command_bits[KZ_CTRL_CLEAR]:       cmd_o = KZ_CMD_CLEAR;
      command_bits[KZ_CTRL_SOFT_REPAIR]: cmd_o = KZ_CMD_SOFT_REPAIR;
      default:                           cmd_o = KZ_CMD_NONE;
    endcase
  end

  assign cmd_valid_o  = command_write;
  assign ucode_we_o   = strobe && request_ucode;
  assign ucode_comp_o = req_reg_q == REG_UCODE_COMP;
  assign ucode_addr_o = req_index_q[KZ_UCODE_ADDR_W-1:0];
  assign ucode_data_o = req_wdata_q;

  always_comb begin
    err_set_o                     = '0;
    err_set_o[KZ_ERR_CMD_REFUSED] = ctrl_write && command_multi;
  end

  // The scheduler answers a command or microcode write in the cycle of the
  // strobe, so this is the decision it acts on
  assign refused = (req_reg_q == REG_NONE) || (req_write_q && read_only) ||
                   (request_ctrl && command_multi) || (request_command && cmd_refused_i) ||
                   (request_ucode && ucode_refused_i);

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  kz_bira_sol_t                     repair_sol;
  logic         [ KZ_MEM_IDX_W-1:0] repair_mem;
  logic         [KZ_APB_DATA_W-1:0] read_value;

  assign repair_mem = req_index_q[INDEX_W-1:2];
  assign repair_sol = bira_sol_i[repair_mem];

  // The signature of a memory that is not a ROM reads 0
  localparam int unsigned ROM_WORDS_W = KZ_ROM_SIG_WORDS * KZ_APB_DATA_W;

  logic                   rom_selected;
  logic [ROM_WORDS_W-1:0] rom_words;

  assign rom_selected = ROM_MASK[rom_sel_q];
  assign rom_words    = rom_selected ? ROM_WORDS_W'(rom_sig_i[rom_sel_q]) : '0;

  always_comb begin
    read_value = '0;
    unique case (req_reg_q)
      REG_ID:            read_value = KZ_ID_VALUE;
      REG_CTRL: begin
        read_value[KZ_NUM_MEMS-1:0]           = ctrl_mask_q;
        read_value[KZ_CTRL_ALG_LSB+:KZ_ALG_W] = ctrl_alg_q;
      end
      REG_SETUP: begin
        read_value[BG_SET_W-1:0]                     = setup_q.bg_set;
        read_value[KZ_APB_SETUP_ORDER]               = setup_q.order;
        read_value[KZ_APB_SETUP_RAW]                 = setup_q.raw;
        read_value[KZ_APB_SETUP_SPARE]               = setup_q.spare_region;
        read_value[KZ_APB_SETUP_TRANSP]              = setup_q.transparent;
        read_value[KZ_APB_SETUP_STOP+:2]             = setup_q.stop_mode;
        read_value[KZ_APB_SETUP_COMP]                = setup_q.companions;
        read_value[KZ_APB_SETUP_BUDGET+:KZ_BUDGET_W] = setup_q.budget;
      end
      REG_PAUSE:         read_value[KZ_PAUSE_W-1:0] = pause_q;
      REG_STATUS: begin
        read_value[KZ_APB_STATUS_SESSION-1:0]           = status_i[KZ_APB_STATUS_SESSION-1:0];
        read_value[KZ_APB_STATUS_SESSION+:KZ_SESSION_W] = status_i.session;
        read_value[KZ_APB_STATUS_COUNT+:KZ_SESSION_W+1] = status_i.session_count;
        read_value[KZ_APB_STATUS_TRANSP]                = status_i.transparent;
        read_value[KZ_APB_STATUS_PENDING]               = status_i.abort_pending;
        read_value[KZ_APB_STATUS_RISK]                  = status_i.content_risk;
      end
      REG_ERRORS:        read_value[KZ_ERR_W-1:0] = status_i.errors;
      REG_FAIL_MASK: begin
        read_value[KZ_NUM_MEMS-1:0]                      = status_i.fail_mask;
        read_value[KZ_APB_FAIL_MASK_TESTED+:KZ_NUM_MEMS] = status_i.rom_tested;
      end
      REG_REPAIRABLE:    read_value[KZ_NUM_MEMS-1:0] = status_i.repairable_mask;
      REG_IRQ_STATUS:    read_value[KZ_IRQ_W-1:0] = irq_status_q;
      REG_IRQ_ENABLE:    read_value[KZ_IRQ_W-1:0] = irq_enable_q;
      REG_FROZEN_CYCLES: read_value = status_i.frozen_cycles;
      REG_PAUSE_CYCLES:  read_value = status_i.pause_cycles;
      REG_RUN_CYCLES:    read_value = status_i.run_cycles;
      REG_SOFT_REPAIR: begin
        read_value[KZ_NUM_MEMS-1:0]                      = status_i.solution_valid;
        read_value[KZ_NUM_MEMS+:$bits(kz_fuse_status_t)] = status_i.fuse;
      end
      REG_STOP_COUNT:    read_value[KZ_COUNT_W-1:0] = stop_count_q;
      REG_OWNED: begin
        read_value[KZ_NUM_MEMS-1:0] = status_i.owned;
        read_value[KZ_NUM_MEMS]     = apb_owner_i;
      end
      REG_CONTENT_LOST:  read_value[KZ_NUM_MEMS-1:0] = status_i.content_lost;
      REG_ROM_SIG_SEL: begin
        read_value[KZ_MEM_IDX_W-1:0]    = rom_sel_q;
        read_value[KZ_APB_ROM_SEL_VALID] = rom_selected && status_i.rom_tested[rom_sel_q];
        read_value[KZ_APB_ROM_SEL_ROM]   = rom_selected;
      end
      REG_ROM_SIG:       read_value = rom_words[KZ_APB_DATA_W*req_index_q[1:0]+:KZ_APB_DATA_W];
      REG_FAIL_COUNT:    read_value[KZ_COUNT_W-1:0] = status_i.fail_count[req_index_q[3:0]];
      REG_REPAIR: begin
        unique case (req_index_q[1:0])
          2'd0: begin
            read_value[0]                           = repair_sol.valid;
            read_value[1]                           = repair_sol.repairable;
            read_value[2]                           = repair_sol.spares_tested;
            read_value[REPAIR_ROW_EN+:KZ_SPARE_MAX] = repair_sol.repair.row_en;
            read_value[REPAIR_COL_EN+:KZ_SPARE_MAX] = repair_sol.repair.col_en;
          end
          2'd1: begin
            read_value[0+:KZ_ROW_W]           = repair_sol.repair.row_addr[0];
            read_value[REPAIR_HIGH+:KZ_ROW_W] = repair_sol.repair.row_addr[1];
          end
          2'd2: begin
            read_value[0+:KZ_ROW_W]           = repair_sol.repair.row_addr[2];
            read_value[REPAIR_HIGH+:KZ_ROW_W] = repair_sol.repair.row_addr[3];
          end
          default: begin
            for (int unsigned col = 0; col < KZ_SPARE_MAX; col++) begin
              read_value[REPAIR_COL_STRIDE*col+:KZ_BIT_IDX_W] = repair_sol.repair.col_bit[col];
            end
          end
        endcase
      end
      default:           read_value = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  // These flops have no reset. Held by rst_ni they would keep PSLVERR either
  // high outside transfers or low in them, so reset reaches them through
  // req_valid_q instead, and a transfer keeps its wait state while in reset.
  logic                     ready_q;
  logic                     error_q;
  logic [KZ_APB_DATA_W-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    ready_q <= !setup_phase;
    error_q <= psel_i && penable_i && !ready_q && (!req_valid_q || refused);
    rdata_q <= (strobe && !req_write_q) ? read_value : '0;
  end

  assign pready_o  = ready_q;
  assign pslverr_o = error_q;
  assign prdata_o  = rdata_q;

  // ---------------------------------------------------------------------------
  // Run setup for an APB start
  // ---------------------------------------------------------------------------
  always_comb begin
    setup_o              = '0;
    setup_o.mem_mask     = req_wdata_q[KZ_NUM_MEMS-1:0];
    setup_o.alg          = req_wdata_q[KZ_CTRL_ALG_LSB+:KZ_ALG_W];
    setup_o.bg_set       = setup_q.bg_set;
    setup_o.order        = setup_q.order;
    setup_o.record_en    = 1'b0;
    setup_o.raw          = setup_q.raw;
    setup_o.spare_region = setup_q.spare_region;
    setup_o.transparent  = setup_q.transparent;
    setup_o.companions   = setup_q.companions;
    setup_o.stop_mode    = setup_q.stop_mode;
    setup_o.stop_count   = stop_count_q;
    setup_o.pause_cycles = pause_q;
    setup_o.budget       = setup_q.budget;
  end

  // ---------------------------------------------------------------------------
  // Writable registers
  // ---------------------------------------------------------------------------
  logic store;

  assign store = write && !refused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_mask_q  <= '0;
      ctrl_alg_q   <= '0;
      setup_q      <= '0;
      pause_q      <= '0;
      stop_count_q <= '0;
      irq_enable_q <= '0;
      rom_sel_q    <= '0;
    end else if (store) begin
      unique case (req_reg_q)
        REG_CTRL: begin
          ctrl_mask_q <= req_wdata_q[KZ_NUM_MEMS-1:0];
          ctrl_alg_q  <= req_wdata_q[KZ_CTRL_ALG_LSB+:KZ_ALG_W];
        end
        REG_SETUP: begin
          setup_q.bg_set       <= req_wdata_q[BG_SET_W-1:0];
          setup_q.order        <= kz_order_e'(req_wdata_q[KZ_APB_SETUP_ORDER]);
          setup_q.raw          <= req_wdata_q[KZ_APB_SETUP_RAW];
          setup_q.spare_region <= req_wdata_q[KZ_APB_SETUP_SPARE];
          setup_q.transparent  <= req_wdata_q[KZ_APB_SETUP_TRANSP];
          setup_q.stop_mode    <= kz_stop_e'(req_wdata_q[KZ_APB_SETUP_STOP+:2]);
          setup_q.companions   <= req_wdata_q[KZ_APB_SETUP_COMP];
          setup_q.budget       <= req_wdata_q[KZ_APB_SETUP_BUDGET+:KZ_BUDGET_W];
        end
        REG_PAUSE:       pause_q <= req_wdata_q[KZ_PAUSE_W-1:0];
        REG_STOP_COUNT:  stop_count_q <= req_wdata_q[KZ_COUNT_W-1:0];
        REG_IRQ_ENABLE:  irq_enable_q <= req_wdata_q[KZ_IRQ_W-1:0];
        REG_ROM_SIG_SEL: rom_sel_q <= req_wdata_q[KZ_MEM_IDX_W-1:0];
        default:         ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  logic [KZ_IRQ_W-1:0] irq_events;
  logic [KZ_IRQ_W-1:0] irq_clear;
  logic [KZ_IRQ_W-1:0] irq_status_d;
  logic [KZ_IRQ_W-1:0] irq_enable_d;

  always_comb begin
    irq_events               = '0;
    irq_events[KZ_IRQ_DONE]  = run_end_i;
    irq_events[KZ_IRQ_ERROR] = err_event_i;
  end

  assign irq_clear = (write && req_reg_q == REG_IRQ_STATUS) ? req_wdata_q[KZ_IRQ_W-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_events;
  assign irq_enable_d = (write && req_reg_q == REG_IRQ_ENABLE) ? req_wdata_q[KZ_IRQ_W-1:0]
                                                                : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT(a_access_after_setup, !(psel_i && penable_i) || $past(psel_i), clk_i, rst_ni)
  `KZ_ASSUME(a_setup_then_access, !req_valid_q || (psel_i && penable_i), clk_i, rst_ni)
  `KZ_ASSERT(a_wait_state, !strobe || !pready_o, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_error_data, pslverr_o && (prdata_o != '0), clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_cmd_and_ucode, cmd_valid_o && ucode_we_o, clk_i, rst_ni)
  `KZ_ASSERT(a_cmd_onehot, !cmd_valid_o || ($countones(command_bits) == 1), clk_i, rst_ni)
  `KZ_ASSERT(a_irq_level, irq_o == |(irq_status_q & irq_enable_q), clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(a_apb_known, {pready_o, pslverr_o, irq_o, cmd_valid_o, ucode_we_o}, clk_i,
                   rst_ni)
  `KZ_ASSERT_INIT(a_repair_index, REPAIR_COUNT <= (1 << INDEX_W))
  `KZ_ASSERT_NEVER(a_rom_sig_index,
                   (req_reg_q == REG_ROM_SIG) && (req_index_q >= INDEX_W'(KZ_ROM_SIG_WORDS)),
                   clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_rom_sig_ram, !rom_selected && (rom_words != '0), clk_i, rst_ni)

endmodule
