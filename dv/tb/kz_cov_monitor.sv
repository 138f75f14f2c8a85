// =============================================================================
// kz_cov_monitor.sv : functional coverage at the kz_top ports
// =============================================================================

module kz_cov_monitor
  import kz_pkg::*;
  import kz_tb_pkg::*;
  import kz_cov_pkg::*;
#(
    parameter kz_cluster_cfg_t MEM_CFG = KZ_DEFAULT_CFG
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            wrck_i,
    input logic                            wrstn_i,
    input logic                            selectwir_i,
    input logic                            shiftwr_i,
    input logic                            capturewr_i,
    input logic                            updatewr_i,
    input logic                            wsi_i,
    input logic                            wso_i,
    input logic                            psel_i,
    input logic                            penable_i,
    input logic                            pwrite_i,
    input logic        [KZ_APB_ADDR_W-1:0] paddr_i,
    input logic        [             31:0] pwdata_i,
    input logic        [             31:0] prdata_i,
    input logic                            pready_i,
    input logic                            pslverr_i,
    input logic                            otp_rd_i,
    input logic                            otp_pgm_i,
    input logic        [KZ_OTP_ADDR_W-1:0] otp_addr_i,
    input logic        [KZ_OTP_DATA_W-1:0] otp_wdata_i,
    input logic        [KZ_OTP_DATA_W-1:0] otp_rdata_i,
    input logic                            otp_busy_i,
    input logic        [  KZ_NUM_MEMS-1:0] lock_i,
    input kz_mem_req_t [  KZ_NUM_MEMS-1:0] mem_req_i,

    // Memory pins of ports 1 to 3
    input kz_mem_port_req_t [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1] mem_port_req_i
);

  // ---------------------------------------------------------------------------
  // Bin encodings
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    CORNER_STATUS_DURING_MARCH,
    CORNER_FIFO_FULL_DOWN_LAST,
    CORNER_RESET_MID_MARCH,
    CORNER_FAULTY_SPARE_ROW,
    CORNER_CHAIN_BYPASS,
    CORNER_TM_FAILING_VERDICT,
    CORNER_TM_DEFERRED_ABORT
  } corner_e;

  typedef enum int unsigned {
    TM_ABORT,
    TM_EXTEST,
    TM_INTEST_RING
  } tm_event_e;

  typedef enum int unsigned {
    SLOT_BLANK,
    SLOT_GOOD,
    SLOT_BAD_CRC,
    SLOT_UNCOMMITTED
  } slot_state_e;

  // Memory kinds by their port counts
  typedef enum int unsigned {
    KIND_1RW,
    KIND_2RW,
    KIND_1R1W,
    KIND_1R2W,
    KIND_2R1W,
    KIND_2R2W,
    KIND_3R1W,
    KIND_ROM
  } kind_e;

  // Companions as the pins show them
  typedef enum int unsigned {
    COMP_NEXT_WRITE,
    COMP_NEXT_READ,
    COMP_SAME_READ
  } comp_e;

  // First companion check that a program fails
  typedef enum int unsigned {
    PROG_NONE,
    PROG_FIRST_ELEMENT,
    PROG_AFTER_LOOP,
    PROG_SAME_WRITE,
    PROG_UNDECLARED,
    PROG_RAW,
    PROG_SPARE_REGION,
    PROG_RESERVED
  } prog_error_e;

  // Why a ROM of an ended run made no compare
  typedef enum int unsigned {
    ROM_ABORT,
    ROM_SERIAL_LOAD,
    ROM_STOP
  } rom_cause_e;

  // Signature readout, as the rom and valid bits show it
  typedef enum int unsigned {
    READOUT_NOT_ROM,
    READOUT_NOT_VALID,
    READOUT_VALID
  } readout_e;

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned RegContentLost = 19;
  localparam int unsigned RegUnmapped    = 20;
  localparam int unsigned RegUcodeComp   = 21;
  localparam int unsigned RegRomSigSel   = 22;
  localparam int unsigned RegRomSig      = 23;
  localparam int unsigned SlotsFull      = KZ_OTP_SLOTS;
  localparam int unsigned RunCeWindow    = 16;
  localparam int unsigned TmPassGap      = 5;    // idle cycles after a test pass
  localparam int unsigned TmAbortReach   = 48;   // cycles an abort that is not deferred may run on
  localparam logic [KZ_NUM_MEMS-1:0] RomMask = kz_rom_mask(MEM_CFG);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Covergroups
  // ---------------------------------------------------------------------------
  // alg_dir is 2 * alg + down. Retention has only elements of direction any,
  // which run up, so it has no down bin.
  // verilog_format: off  Verible does not align coverpoint bins
  covergroup cg_march with function sample (int unsigned alg_dir, bit order, int unsigned bg);
    cp_alg_dir: coverpoint alg_dir {
      bins ram_up         = {0};
      bins ram_down       = {1};
      bins march_c_up     = {2};
      bins march_c_down   = {3};
      bins mats_up        = {4};
      bins mats_down      = {5};
      bins raw_up         = {6};
      bins raw_down       = {7};
      bins byte_mask_up   = {8};
      bins byte_mask_down = {9};
      bins retention_up   = {10};
      bins companion_up   = {12};
      bins companion_down = {13};
    }
    cp_order: coverpoint order {
      bins fast_column = {0};
      bins fast_row    = {1};
    }
    cp_bg: coverpoint bg {
      bins solid        = {0};
      bins checkerboard = {1};
      bins row          = {2};
      bins column       = {3};
    }
    x_march: cross cp_alg_dir, cp_order, cp_bg;
  endgroup

  covergroup cg_memory with function sample (int unsigned mem, kz_mem_cfg_t cfg, bit raw,
                                              int unsigned kind);
    cp_mem: coverpoint mem {bins mem[] = {[0 : KZ_NUM_MEMS - 1]};}
    cp_kind: coverpoint kind {
      bins one_rw   = {KIND_1RW};
      bins two_rw   = {KIND_2RW};
      bins r1_w1    = {KIND_1R1W};
      bins r2_w1    = {KIND_2R1W};
      bins r2_w2    = {KIND_2R2W};
      bins r1_w2    = {KIND_1R2W};
      bins r3_w1    = {KIND_3R1W};
      bins rom      = {KIND_ROM};
    }
    cp_depth: coverpoint cfg.depth_log2 {bins depth_log2[] = {[6 : 14]};}
    cp_width: coverpoint cfg.width {bins width[] = {8, 12, 16, 24, 32, 36, 40, 48, 64, 72};}
    cp_mux: coverpoint cfg.mux_log2 {bins mux_log2[] = {[0 : 4]};}
    cp_latency: coverpoint cfg.read_latency {bins latency[] = {1, 2};}
    cp_raw: coverpoint raw {
      bins repaired = {0};
      bins raw      = {1};
    }
    x_latency_raw: cross cp_latency, cp_raw;
  endgroup

  covergroup cg_error with function sample (int unsigned index);
    cp_error: coverpoint index {
      bins start_busy      = {KZ_ERR_START_BUSY};
      bins start_mask      = {KZ_ERR_START_MASK};
      bins start_alg       = {KZ_ERR_START_ALG};
      bins start_not_ready = {KZ_ERR_START_NOT_READY};
      bins ucode_busy      = {KZ_ERR_UCODE_BUSY};
      bins no_end          = {KZ_ERR_NO_END};
      bins serial_abort    = {KZ_ERR_SERIAL_ABORT};
      bins saturated       = {KZ_ERR_SATURATED};
      bins fuse_refused    = {KZ_ERR_FUSE_REFUSED};
      bins fuse_verify     = {KZ_ERR_FUSE_VERIFY};
      bins otp_crc         = {KZ_ERR_OTP_CRC};
      bins otp_none        = {KZ_ERR_OTP_NONE};
      bins repair_refused  = {KZ_ERR_REPAIR_REFUSED};
      bins cmd_refused     = {KZ_ERR_CMD_REFUSED};
      bins start_transp    = {KZ_ERR_START_TRANSP};
      bins ring_conflict   = {KZ_ERR_RING_CONFLICT};
      bins program_error   = {KZ_ERR_PROGRAM};
    }
  endgroup

  covergroup cg_wir with function sample (int unsigned code, bit running);
    cp_code: coverpoint code {
      bins bypass      = {KZ_WIR_BYPASS};
      bins extest      = {KZ_WIR_EXTEST};
      bins intest_ring = {KZ_WIR_INTEST_RING};
      bins setup       = {KZ_WIR_SETUP};
      bins run         = {KZ_WIR_RUN};
      bins status      = {KZ_WIR_STATUS};
      bins diag        = {KZ_WIR_DIAG};
      bins ucode       = {KZ_WIR_UCODE};
      bins repair      = {KZ_WIR_REPAIR};
      bins fuse_pgm    = {KZ_WIR_FUSE_PGM};
      bins fuse_read   = {KZ_WIR_FUSE_READ};
      bins rom_sig     = {KZ_WIR_ROM_SIG};
      bins unused      = {[12 : 15]};
    }
    cp_running: coverpoint running {
      bins idle   = {0};
      bins in_run = {1};
    }
    x_wir: cross cp_code, cp_running;
  endgroup

  covergroup cg_apb with function sample (int unsigned reg_index, bit write);
    cp_register: coverpoint reg_index {
      bins id            = {0};
      bins ctrl          = {1};
      bins setup         = {2};
      bins pause         = {3};
      bins status        = {4};
      bins errors        = {5};
      bins fail_mask     = {6};
      bins repairable    = {7};
      bins irq_status    = {8};
      bins irq_enable    = {9};
      bins frozen_cycles = {10};
      bins pause_cycles  = {11};
      bins run_cycles    = {12};
      bins soft_repair   = {13};
      bins stop_count    = {14};
      bins owned         = {15};
      bins fail_count    = {16};
      bins ucode         = {17};
      bins repair        = {18};
      bins content_lost  = {RegContentLost};
      bins unmapped      = {RegUnmapped};
      bins ucode_comp    = {RegUcodeComp};
      bins rom_sig_sel   = {RegRomSigSel};
      bins rom_sig       = {RegRomSig};
    }
    cp_write: coverpoint write {
      bins read  = {0};
      bins write = {1};
    }
    x_apb: cross cp_register, cp_write;
  endgroup

  // Spare pairs of the default cluster: 0 is 0/0, 1 is 2/2, 2 is 4/4, 3 is
  // 2/0 and 4 is 0/2 (rows/columns)
  covergroup cg_verdict with function sample (int unsigned pair, bit repairable);
    cp_pair: coverpoint pair {
      bins rows0_cols0 = {0};
      bins rows2_cols2 = {1};
      bins rows4_cols4 = {2};
      bins rows2_cols0 = {3};
      bins rows0_cols2 = {4};
    }
    cp_repairable: coverpoint repairable {
      bins unrepairable = {0};
      bins repairable   = {1};
    }
    x_verdict: cross cp_pair, cp_repairable;
  endgroup

  covergroup cg_otp_burn with function sample (int unsigned slot);
    cp_slot: coverpoint slot {bins slot[] = {[0 : KZ_OTP_SLOTS - 1]};}
  endgroup

  covergroup cg_otp_request with function sample (int unsigned used);
    cp_used: coverpoint used {
      bins used[] = {[0 : KZ_OTP_SLOTS - 1]};
      bins full   = {SlotsFull};
    }
  endgroup

  covergroup cg_otp_load with function sample (int unsigned slot, int unsigned state);
    cp_slot: coverpoint slot {bins slot[] = {[0 : KZ_OTP_SLOTS - 1]};}
    cp_state: coverpoint state {
      bins blank       = {SLOT_BLANK};
      bins good        = {SLOT_GOOD};
      bins bad_crc     = {SLOT_BAD_CRC};
      bins uncommitted = {SLOT_UNCOMMITTED};
    }
  endgroup

  // Up to 22 sessions in the default cluster: every memory alone in each of
  // its port passes under a cap of 1
  covergroup cg_sessions with function sample (int unsigned count);
    cp_count: coverpoint count {bins sessions[] = {[1 : 22]};}
  endgroup

  // Port pass of a session as the pins of one memory show it, as 4 * kind +
  // pass
  covergroup cg_port_pass with function sample (int unsigned kind_pass);
    cp_kind_pass: coverpoint kind_pass {
      bins one_rw_pass0 = {4 * KIND_1RW};
      bins two_rw_pass0 = {4 * KIND_2RW};
      bins two_rw_pass1 = {4 * KIND_2RW + 1};
      bins r1_w1_pass0  = {4 * KIND_1R1W};
      bins r1_w2_pass0  = {4 * KIND_1R2W};
      bins r1_w2_pass1  = {4 * KIND_1R2W + 1};
      bins r2_w1_pass0  = {4 * KIND_2R1W};
      bins r2_w1_pass1  = {4 * KIND_2R1W + 1};
      bins r2_w2_pass0  = {4 * KIND_2R2W};
      bins r2_w2_pass1  = {4 * KIND_2R2W + 1};
      bins r3_w1_pass0  = {4 * KIND_3R1W};
      bins r3_w1_pass1  = {4 * KIND_3R1W + 1};
      bins r3_w1_pass2  = {4 * KIND_3R1W + 2};
    }
  endgroup

  // Companions issued on each kind, as 4 * kind + companion. A register file
  // with one read port takes companions beside writes only.
  covergroup cg_companion with function sample (int unsigned kind_comp);
    cp_kind_comp: coverpoint kind_comp {
      bins two_rw_next_write = {4 * KIND_2RW + COMP_NEXT_WRITE};
      bins two_rw_next_read  = {4 * KIND_2RW + COMP_NEXT_READ};
      bins two_rw_same_read  = {4 * KIND_2RW + COMP_SAME_READ};
      bins r1_w1_next_write  = {4 * KIND_1R1W + COMP_NEXT_WRITE};
      bins r1_w2_next_write  = {4 * KIND_1R2W + COMP_NEXT_WRITE};
      bins r2_w1_next_write  = {4 * KIND_2R1W + COMP_NEXT_WRITE};
      bins r2_w1_next_read   = {4 * KIND_2R1W + COMP_NEXT_READ};
      bins r2_w1_same_read   = {4 * KIND_2R1W + COMP_SAME_READ};
      bins r2_w2_next_write  = {4 * KIND_2R2W + COMP_NEXT_WRITE};
      bins r2_w2_next_read   = {4 * KIND_2R2W + COMP_NEXT_READ};
      bins r2_w2_same_read   = {4 * KIND_2R2W + COMP_SAME_READ};
      bins r3_w1_next_write  = {4 * KIND_3R1W + COMP_NEXT_WRITE};
      bins r3_w1_next_read   = {4 * KIND_3R1W + COMP_NEXT_READ};
      bins r3_w1_same_read   = {4 * KIND_3R1W + COMP_SAME_READ};
    }
  endgroup

  // Cause of a program error, sampled once the error bit shows
  covergroup cg_program_error with function sample (int unsigned cause);
    cp_cause: coverpoint cause {
      bins first_element = {PROG_FIRST_ELEMENT};
      bins after_loop    = {PROG_AFTER_LOOP};
      bins same_write    = {PROG_SAME_WRITE};
      bins undeclared    = {PROG_UNDECLARED};
      bins raw           = {PROG_RAW};
      bins spare_region  = {PROG_SPARE_REGION};
      bins reserved      = {PROG_RESERVED};
    }
  endgroup

  // Ring accesses of multi-port memories, as 2 * kind + conflict
  covergroup cg_ring with function sample (int unsigned kind_conflict);
    cp_kind_conflict: coverpoint kind_conflict {
      bins two_rw_access   = {2 * KIND_2RW};
      bins two_rw_conflict = {2 * KIND_2RW + 1};
      bins r1_w1_access    = {2 * KIND_1R1W};
      bins r1_w1_conflict  = {2 * KIND_1R1W + 1};
      bins r1_w2_access    = {2 * KIND_1R2W};
      bins r1_w2_conflict  = {2 * KIND_1R2W + 1};
      bins r2_w1_access    = {2 * KIND_2R1W};
      bins r2_w1_conflict  = {2 * KIND_2R1W + 1};
      bins r2_w2_access    = {2 * KIND_2R2W};
      bins r2_w2_conflict  = {2 * KIND_2R2W + 1};
      bins r3_w1_access    = {2 * KIND_3R1W};
      bins r3_w1_conflict  = {2 * KIND_3R1W + 1};
    }
  endgroup

  covergroup cg_corner with function sample (int unsigned corner);
    cp_corner: coverpoint corner {
      bins status_during_march = {CORNER_STATUS_DURING_MARCH};
      bins fifo_full_down_last = {CORNER_FIFO_FULL_DOWN_LAST};
      bins reset_mid_march     = {CORNER_RESET_MID_MARCH};
      bins faulty_spare_row    = {CORNER_FAULTY_SPARE_ROW};
      bins chain_bypass        = {CORNER_CHAIN_BYPASS};
      bins tm_failing_verdict  = {CORNER_TM_FAILING_VERDICT};
      bins tm_deferred_abort   = {CORNER_TM_DEFERRED_ABORT};
    }
  endgroup

  // Aborts and serial loads during a transparent run, by the pass seen at
  // the memory pins
  covergroup cg_transparent with function sample (int unsigned kind, bit test_pass);
    cp_event: coverpoint kind {
      bins abort       = {TM_ABORT};
      bins extest      = {TM_EXTEST};
      bins intest_ring = {TM_INTEST_RING};
    }
    cp_pass: coverpoint test_pass {
      bins prediction = {0};
      bins test       = {1};
    }
    x_transparent: cross cp_event, cp_pass;
  endgroup

  // Compare of a ROM at the end marker of its session, by read latency
  covergroup cg_rom_compare with function sample (bit mismatch, int unsigned latency);
    cp_result: coverpoint mismatch {
      bins match    = {0};
      bins mismatch = {1};
    }
    cp_latency: coverpoint latency {bins latency[] = {1, 2};}
    x_compare: cross cp_result, cp_latency;
  endgroup

  // A ROM of the mask left without a compare by the end of its run, and
  // whether any of its reads reached the pins
  covergroup cg_rom_early with function sample (int unsigned cause, bit reached);
    cp_cause: coverpoint cause {
      bins abort       = {ROM_ABORT};
      bins serial_load = {ROM_SERIAL_LOAD};
      bins stop        = {ROM_STOP};
    }
    cp_reached: coverpoint reached {
      bins before_session = {0};
      bins in_session     = {1};
    }
  endgroup

  covergroup cg_rom_readout with function sample (bit firmware, int unsigned state);
    cp_port: coverpoint firmware {
      bins tester   = {0};
      bins firmware = {1};
    }
    cp_state: coverpoint state {
      bins not_rom   = {READOUT_NOT_ROM};
      bins not_valid = {READOUT_NOT_VALID};
      bins valid     = {READOUT_VALID};
    }
    x_readout: cross cp_port, cp_state;
  endgroup
  // verilog_format: on

  cg_march       march_cov    = new();
  cg_memory      memory_cov   = new();
  cg_error       error_cov    = new();
  cg_wir         wir_cov      = new();
  cg_apb         apb_cov      = new();
  cg_verdict     verdict_cov  = new();
  cg_otp_burn    burn_cov     = new();
  cg_otp_request request_cov  = new();
  cg_otp_load    load_cov     = new();
  cg_sessions    sessions_cov = new();
  cg_corner      corner_cov   = new();
  cg_transparent tm_cov       = new();
  cg_port_pass   pass_cov     = new();
  cg_companion   comp_cov     = new();
  cg_program_error program_cov = new();
  cg_ring        ring_cov     = new();
  cg_rom_compare rom_compare_cov = new();
  cg_rom_early   rom_early_cov   = new();
  cg_rom_readout rom_readout_cov = new();

  // ---------------------------------------------------------------------------
  // Tracked state
  // ---------------------------------------------------------------------------
  kz_cov_wsp_decoder          wsp = new();
  kz_setup_t                  wsp_setup;
  kz_setup_t                  apb_setup;
  logic [31:0]                ucode[KZ_UCODE_DEPTH];
  kz_comp_word_t              ucode_comp[KZ_UCODE_DEPTH];

  // Program error expected of the last start, until the error bit shows
  prog_error_e                prog_pending;

  // Passes and companions of one run, each sampled once per memory
  logic [KZ_NUM_MEMS-1:0][3:0] passes_seen;
  logic [KZ_NUM_MEMS-1:0][3:0] comps_seen;

  // Run in progress, from its first test access until a status shows idle
  bit                         start_pending;
  kz_setup_t                  start_setup;
  bit                         run_active;
  kz_setup_t                  run_setup;
  logic [KZ_NUM_MEMS-1:0]     run_tested;
  int unsigned                since_test_access;

  // Record drain and the FIFO fill point
  logic [KZ_SEQ_W-1:0]        next_seq;
  bit                         fill_known;
  logic [KZ_SEQ_W-1:0]        fill_seq;
  bit                         record_held;
  kz_record_t                 held_record;

  // Pass of a transparent run, and an abort deferred in its test pass
  longint unsigned            clk_count;
  bit                         tm_test_pass;
  int unsigned                tm_idle;
  bit                         tm_abort_deferred;
  longint unsigned            tm_abort_cycle;
  bit                         tm_issue_went_on;

  // ROMs of the run, their reads at the pins and the events that end the
  // run, kept after it until a status or FAIL_MASK shows the tested bits
  logic [KZ_NUM_MEMS-1:0]     rom_run_mask;
  logic [KZ_NUM_MEMS-1:0]     rom_reached;
  bit                         rom_abort_seen;
  bit                         rom_serial_seen;
  bit                         rom_stopped;
  bit                         rom_pending;
  bit                         last_access_rom;

  // Reset during a march
  bit                         reset_in_march;
  bit                         spurious_write;

  // Scan that ended at this WRCK edge, and test accesses seen by then
  kz_scan_t                   scan_bits;
  int unsigned                scan_count;
  logic [KZ_WIR_W-1:0]        scan_code;
  longint unsigned            test_accesses;
  longint unsigned            status_capture_accesses;
  longint unsigned            scan_capture_accesses;

  // OTP image as read at power-up and programmed since
  logic [KZ_OTP_DATA_W-1:0]   otp_image[KZ_OTP_SLOTS*KZ_OTP_SLOT_WORDS];
  logic [KZ_OTP_SLOT_WORDS-1:0] slot_read[KZ_OTP_SLOTS];
  bit                         read_pending;
  bit                         read_issued;
  logic [KZ_OTP_ADDR_W-1:0]   read_addr;

  initial begin
    wsp_setup         = '0;
    apb_setup         = '0;
    foreach (ucode[i]) begin
      ucode[i]      = '0;
      ucode_comp[i] = '0;
    end
    prog_pending      = PROG_NONE;
    passes_seen       = '0;
    comps_seen        = '0;
    foreach (otp_image[i]) otp_image[i] = '0;
    start_pending     = 1'b0;
    run_active        = 1'b0;
    run_tested        = '0;
    since_test_access = RunCeWindow;
    reset_in_march    = 1'b0;
    spurious_write    = 1'b0;
    clk_count         = 0;
    read_pending      = 1'b0;
    read_issued       = 1'b0;
    scan_bits         = '0;
    scan_count        = 0;
    scan_code         = KZ_WIR_BYPASS;
    test_accesses     = 0;
    status_capture_accesses = 0;
    scan_capture_accesses   = 0;
    clear_core_state();
  end

  function automatic void clear_core_state();
    apb_setup     = '0;
    next_seq      = '0;
    fill_known    = 1'b0;
    record_held   = 1'b0;
    start_pending = 1'b0;
    run_active    = 1'b0;
    tm_clear();
    rom_clear();
    foreach (slot_read[i]) slot_read[i] = '0;
  endfunction

  function automatic void rom_clear();
    rom_run_mask    = '0;
    rom_reached     = '0;
    rom_abort_seen  = 1'b0;
    rom_serial_seen = 1'b0;
    rom_stopped     = 1'b0;
    rom_pending     = 1'b0;
    last_access_rom = 1'b0;
  endfunction

  function automatic void tm_clear();
    tm_test_pass      = 1'b0;
    tm_idle           = 0;
    tm_abort_deferred = 1'b0;
    tm_abort_cycle    = 0;
    tm_issue_went_on  = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Programs
  // ---------------------------------------------------------------------------
  // Instruction at addr of algorithm alg, the built-in ones as specified
  function automatic kz_insn_t program_insn(input int unsigned alg, input int unsigned addr);
    kz_insn_t insn;
    insn = '0;
    if (alg == 0) return kz_insn_t'(ucode[addr]);

    // Direction and operation count of every element
    // verilog_format: off  Verible splits a case expression in braces or parentheses
    case ({alg[2:0], addr[2:0]})
      {3'd1, 3'd0}, {3'd2, 3'd0}, {3'd3, 3'd0}, {3'd4, 3'd0}, {3'd5, 3'd0}, {3'd1, 3'd5},
          {3'd3, 3'd5}, {3'd5, 3'd4}:
      {insn.dir, insn.count} = {KZ_DIR_ANY, 3'd1};
      {3'd5, 3'd2}:                 {insn.dir, insn.count} = {KZ_DIR_ANY, 3'd2};
      {3'd1, 3'd1}, {3'd1, 3'd2}, {3'd2, 3'd1}: {insn.dir, insn.count} = {KZ_DIR_UP, 3'd2};
      {3'd1, 3'd3}, {3'd1, 3'd4}, {3'd2, 3'd2}: {insn.dir, insn.count} = {KZ_DIR_DOWN, 3'd2};
      {3'd3, 3'd1}, {3'd3, 3'd2}:   {insn.dir, insn.count} = {KZ_DIR_UP, 3'd6};
      {3'd3, 3'd3}, {3'd3, 3'd4}:   {insn.dir, insn.count} = {KZ_DIR_DOWN, 3'd6};
      {3'd4, 3'd1}:                 {insn.dir, insn.count} = {KZ_DIR_UP, 3'd5};
      {3'd4, 3'd2}:                 {insn.dir, insn.count} = {KZ_DIR_DOWN, 3'd5};
      {3'd5, 3'd1}, {3'd5, 3'd3}:   insn.kind = KZ_INSN_PAUSE;
      {3'd1, 3'd6}, {3'd2, 3'd3}, {3'd3, 3'd6}, {3'd4, 3'd3}, {3'd5, 3'd5}: insn.kind = KZ_INSN_LOOP;
      default:                      insn.kind = KZ_INSN_END;
    endcase
    // verilog_format: on
    return insn;
  endfunction

  // Algorithm 6 has the elements of March C-
  function automatic int unsigned program_alg(input int unsigned alg);
    return (alg == 6) ? 1 : alg;
  endfunction

  // Companion field of an op of a started run
  function automatic kz_comp_t program_comp(input int unsigned alg, input int unsigned addr,
                                            input int unsigned op);
    kz_comp_t comp;
    comp = '0;
    if (alg == 0) return ucode_comp[addr][op];
    if (alg != 6 || addr < 1 || addr > 5) return comp;
    comp.kind = (addr == 5) ? KZ_COMP_SAME : KZ_COMP_NEXT;
    comp.pol  = (addr == 2 || addr == 4) ? 2'b11 : 2'b00;
    return comp;
  endfunction

  // The companion check that the program of a run fails first, found by
  // walking its elements, pauses and loops
  function automatic prog_error_e program_error(input kz_setup_t setup);
    kz_insn_t    insn;
    kz_comp_t    comp;
    int unsigned pc;
    int unsigned bg_left;
    int unsigned steps;
    int unsigned count;
    bit          companions;
    bit          first;
    bit          jumped;
    if (setup.alg > 6 || (setup.alg == 6 && (setup.raw || setup.spare_region))) return PROG_NONE;
    companions = (setup.alg == 0) ? setup.companions : (setup.alg == 6);
    bg_left    = (setup.bg_set == '0) ? 0 : $countones(setup.bg_set) - 1;
    pc         = 0;
    first      = 1'b1;
    jumped     = 1'b0;
    for (steps = 0; steps < 4 * KZ_UCODE_DEPTH && pc < KZ_UCODE_DEPTH; steps++) begin
      insn = program_insn(program_alg(int'(setup.alg)), pc);
      case (insn.kind)
        KZ_INSN_ELEM: begin
          count = (insn.count == 0) ? 1 : (insn.count == 7) ? KZ_OPS_PER_ELEM : int'(insn.count);
          for (int unsigned op = 0; op < count; op++) begin
            comp = program_comp(int'(setup.alg), pc, op);
            if (comp.kind == KZ_COMP_NONE) continue;
            if (comp.kind != KZ_COMP_NEXT && comp.kind != KZ_COMP_SAME) return PROG_RESERVED;
            if (!companions) return PROG_UNDECLARED;
            if (setup.raw) return PROG_RAW;
            if (setup.spare_region) return PROG_SPARE_REGION;
            if (comp.kind == KZ_COMP_SAME && insn.ops[op].write) return PROG_SAME_WRITE;
            if (comp.kind == KZ_COMP_NEXT && first)
              return jumped ? PROG_AFTER_LOOP : PROG_FIRST_ELEMENT;
          end
          first = 1'b0;
          pc++;
        end
        KZ_INSN_LOOP: begin
          if (bg_left > 0) begin
            bg_left--;
            pc     = int'(insn[KZ_UCODE_ADDR_W-1:0]);
            first  = 1'b1;
            jumped = 1'b1;
          end else begin
            pc++;
          end
        end
        KZ_INSN_END: return PROG_NONE;
        default:     pc++;
      endcase
    end
    return PROG_NONE;
  endfunction

  // A run is asked for: the cause of its program error, if it has one, is
  // sampled once the error bit shows. A run of ROMs only runs no program.
  function automatic void start_asked(input kz_setup_t setup);
    start_pending = 1'b1;
    start_setup   = setup;
    prog_pending  = (setup.mem_mask & ~RomMask) != '0 ? program_error(setup) : PROG_NONE;
    rom_pending   = 1'b0;
  endfunction

  // Elements of a started run, once per background it runs
  function automatic void sample_march(input kz_setup_t setup);
    bit          has_loop;
    bit          has_down;
    bit          has_up;
    int unsigned alg;
    int unsigned first_bg;
    kz_insn_t    insn;
    alg      = int'(setup.alg);
    has_loop = 1'b0;
    has_down = 1'b0;
    has_up   = 1'b0;
    if (alg > 6) return;
    for (int unsigned addr = 0; addr < KZ_UCODE_DEPTH; addr++) begin
      insn = program_insn(program_alg(alg), addr);
      if (insn.kind == KZ_INSN_END) break;
      if (insn.kind == KZ_INSN_LOOP) has_loop = 1'b1;
      if (insn.kind == KZ_INSN_ELEM && insn.dir == KZ_DIR_DOWN) has_down = 1'b1;
      if (insn.kind == KZ_INSN_ELEM && insn.dir != KZ_DIR_DOWN) has_up = 1'b1;
    end
    // Without a loop only the first background runs
    first_bg = 0;
    while (first_bg < 3 && !setup.bg_set[first_bg]) first_bg++;
    if (setup.bg_set == '0) first_bg = 0;
    for (int unsigned bg = 0; bg < 4; bg++) begin
      if (bg != first_bg && !(has_loop && setup.bg_set[bg])) continue;
      if (has_up) march_cov.sample(2 * alg, setup.order, bg);
      if (has_down) march_cov.sample(2 * alg + 1, setup.order, bg);
    end
  endfunction

  function automatic bit element_down_last(input kz_record_t record);
    kz_insn_t    insn;
    int unsigned count;
    int unsigned deepest;
    insn  = program_insn(program_alg(int'(run_setup.alg)), int'(record.elem));
    count = (insn.count == 0) ? 1 : (insn.count == 7 ? 6 : int'(insn.count));
    deepest = 0;
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (run_setup.mem_mask[mem] && int'(MEM_CFG[mem].depth_log2) > deepest) begin
        deepest = int'(MEM_CFG[mem].depth_log2);
      end
    end
    return insn.kind == KZ_INSN_ELEM && insn.dir == KZ_DIR_DOWN &&
        int'(record.op_idx) == count - 1 && record.addr == '0 &&
        int'(MEM_CFG[record.mem].depth_log2) == deepest && !run_setup.spare_region;
  endfunction

  // ---------------------------------------------------------------------------
  // Observed status and errors
  // ---------------------------------------------------------------------------
  function automatic void sample_errors(input logic [KZ_ERR_W-1:0] errors);
    for (int unsigned bit_index = 0; bit_index < KZ_ERR_W; bit_index++) begin
      if (errors[bit_index] === 1'b1) error_cov.sample(bit_index);
    end
    if (errors[KZ_ERR_PROGRAM] === 1'b1 && prog_pending != PROG_NONE) begin
      program_cov.sample(prog_pending);
      prog_pending = PROG_NONE;
    end
  endfunction

  function automatic int unsigned spare_pair(input int unsigned mem);
    // verilog_format: off  Verible splits a case expression in braces or parentheses
    case ({MEM_CFG[mem].spare_rows, MEM_CFG[mem].spare_cols})
      {3'd0, 3'd0}: return 0;
      {3'd2, 3'd2}: return 1;
      {3'd4, 3'd4}: return 2;
      {3'd2, 3'd0}: return 3;
      default:      return 4;
    endcase
    // verilog_format: on
  endfunction

  // ---------------------------------------------------------------------------
  // Transparent runs
  // ---------------------------------------------------------------------------
  // A transparent run counts as busy while its memories saw a test access
  // in the last RunCeWindow cycles. A ROM session has no test pass, so an
  // event after a ROM read is not counted.
  function automatic bit tm_active();
    return run_active && run_setup.transparent && since_test_access < RunCeWindow &&
        !last_access_rom;
  endfunction

  function automatic void tm_abort();
    if (!tm_active()) return;
    tm_cov.sample(TM_ABORT, tm_test_pass);
    if (tm_test_pass && !tm_abort_deferred) begin
      tm_abort_deferred = 1'b1;
      tm_abort_cycle    = clk_count;
      tm_issue_went_on  = 1'b0;
    end
  endfunction

  // A serial load ends the run at once, also with an abort pending
  function automatic void tm_serial_load(input logic [KZ_WIR_W-1:0] code);
    if (!tm_active() || (code != KZ_WIR_EXTEST && code != KZ_WIR_INTEST_RING)) return;
    tm_cov.sample(code == KZ_WIR_EXTEST ? TM_EXTEST : TM_INTEST_RING, tm_test_pass);
    tm_abort_deferred = 1'b0;
  endfunction

  // Called before status_seen, while the run is still tracked
  function automatic void tm_status(input bit busy, input bit done, input bit go,
                                    input bit aborted);
    if (!run_active || !run_setup.transparent || busy || !done) return;
    if (!go && !aborted) corner_cov.sample(CORNER_TM_FAILING_VERDICT);
    if (aborted && tm_abort_deferred && tm_issue_went_on) begin
      corner_cov.sample(CORNER_TM_DEFERRED_ABORT);
    end
    tm_abort_deferred = 1'b0;
  endfunction

  // A prediction pass issues a read in every cycle, so its first idle cycle
  // at the pins opens the test pass. B idle cycles follow the first read of
  // a write element, and the test pass ends with the idle cycle after them.
  function automatic void tm_cycle(input bit access);
    if (!run_active || !run_setup.transparent) return;
    if (access) begin
      tm_idle = 0;
      if (tm_abort_deferred && clk_count > tm_abort_cycle + TmAbortReach) tm_issue_went_on = 1'b1;
    end else if (tm_idle < TmPassGap) begin
      tm_idle++;
      if (!tm_test_pass) tm_test_pass = 1'b1;
      else if (tm_idle == TmPassGap) tm_test_pass = 1'b0;
    end
  endfunction

  function automatic void status_seen(input bit busy, input bit done, input bit stopped,
                                      input int unsigned session_count);
    if (!busy) run_over(stopped);
    if (done && !busy) sessions_cov.sample(session_count);
  endfunction

  // ---------------------------------------------------------------------------
  // ROM sessions
  // ---------------------------------------------------------------------------
  function automatic void run_abort();
    if (run_active) rom_abort_seen = 1'b1;
    tm_abort();
  endfunction

  function automatic void run_over(input bit stopped);
    if (run_active && rom_run_mask != '0) rom_pending = 1'b1;
    if (rom_pending) rom_stopped = stopped;
    run_active = 1'b0;
  endfunction

  // Tested and fail bits of the ended run, from KZ_STATUS or FAIL_MASK. An
  // EXTEST or INTEST_RING load also sets aborted, so it is tested first.
  function automatic void rom_verdicts(input logic [KZ_NUM_MEMS-1:0] tested,
                                       input logic [KZ_NUM_MEMS-1:0] failed);
    if (!rom_pending) return;
    rom_pending = 1'b0;
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (!rom_run_mask[mem]) continue;
      if (tested[mem] === 1'b1) begin
        rom_compare_cov.sample(failed[mem] === 1'b1, int'(MEM_CFG[mem].read_latency));
      end else if (rom_serial_seen) begin
        rom_early_cov.sample(ROM_SERIAL_LOAD, rom_reached[mem]);
      end else if (rom_abort_seen) begin
        rom_early_cov.sample(ROM_ABORT, rom_reached[mem]);
      end else if (rom_stopped) begin
        rom_early_cov.sample(ROM_STOP, rom_reached[mem]);
      end
    end
  endfunction

  // rom above valid, in KZ_ROM_SIG as in ROM_SIG_SEL
  function automatic readout_e readout_state(input logic [1:0] rom_valid);
    if (rom_valid[1] !== 1'b1) return READOUT_NOT_ROM;
    return (rom_valid[0] === 1'b1) ? READOUT_VALID : READOUT_NOT_VALID;
  endfunction

  // ---------------------------------------------------------------------------
  // Wrapper serial port
  // ---------------------------------------------------------------------------
  // Status fields by position, because a peek shifts only the low bits
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned StatusErrorsLsb = 80;
  localparam int unsigned StatusCountLsb  = StatusErrorsLsb + KZ_ERR_W + 8 + $bits(kz_ctx_t) +
                                            3 * KZ_CYCLE_W + KZ_SESSION_W;
  localparam int unsigned StatusCountW    = KZ_SESSION_W + 1;
  // verilog_format: on

  // A status counts as shifted during a march when the capture saw busy and
  // the march still accessed a memory between the capture and the end of the
  // shift
  function automatic void wsp_scan_end();
    kz_scan_t    bits;
    int unsigned count;
    bits  = scan_bits;
    count = scan_count;
    case (scan_code)
      KZ_WIR_STATUS: begin
        if (count >= 1 && bits[0] === 1'b1 && test_accesses != scan_capture_accesses) begin
          corner_cov.sample(CORNER_STATUS_DURING_MARCH);
        end
        if (count >= 16 && bits[15:10] == 6'd32 && !fill_known) begin
          fill_known = 1'b1;
          fill_seq   = next_seq + KZ_SEQ_W'(31);
        end
        if (count >= StatusErrorsLsb + KZ_ERR_W) sample_errors(bits[StatusErrorsLsb+:KZ_ERR_W]);
        if (count >= 8) tm_status(bits[0], bits[1], bits[2], bits[7]);
        if (count >= StatusCountLsb + StatusCountW) begin
          status_seen(bits[0], bits[1], bits[6], int'(bits[StatusCountLsb+:StatusCountW]));
        end else if (count >= 1 && bits[0] === 1'b0) begin
          run_over(count >= 7 && bits[6] === 1'b1);
        end
        if (count >= KZ_STATUS_W) begin
          kz_status_t status;
          status = kz_status_t'(bits[KZ_STATUS_W-1:0]);
          rom_verdicts(status.rom_tested, status.fail_mask);
        end
      end
      KZ_WIR_ROM_SIG: begin
        if (count >= KZ_ROM_SIG_DR_W) rom_readout_cov.sample(1'b0, readout_state(bits[1:0]));
      end
      KZ_WIR_DIAG: begin
        record_held = 1'b0;
        if (count >= KZ_DIAG_DR_W && bits[0] === 1'b1) begin
          record_held = 1'b1;
          held_record = kz_record_t'(bits[KZ_DIAG_DR_W-1:1]);
          if (fill_known && held_record.seq == fill_seq) begin
            fill_known = 1'b0;
            if (element_down_last(held_record)) corner_cov.sample(CORNER_FIFO_FULL_DOWN_LAST);
          end
        end
      end
      KZ_WIR_REPAIR: begin
        if (count >= 12 && bits[0] && !bits[1] && int'(bits[9:2]) < KZ_NUM_MEMS && bits[10]) begin
          verdict_cov.sample(spare_pair(int'(bits[5:2])), bits[11]);
        end
      end
      default: ;
    endcase
  endfunction

  function automatic int unsigned slots_used();
    int unsigned used;
    used = 0;
    for (int unsigned slot = 0; slot < KZ_OTP_SLOTS; slot++) begin
      for (int unsigned word = 0; word < KZ_OTP_SLOT_WORDS; word++) begin
        if (otp_image[slot*KZ_OTP_SLOT_WORDS+word] != '0) begin
          used++;
          break;
        end
      end
    end
    return used;
  endfunction

  function automatic void wsp_dr_update();
    kz_scan_t bits;
    bits = wsp.stage;
    case (wsp.wir)
      KZ_WIR_SETUP:       wsp_setup = kz_setup_t'(bits[KZ_SETUP_W-1:0]);
      KZ_WIR_RUN: begin
        if (bits[KZ_RUN_DR_W-1:0] == KZ_CMD_RUN) start_asked(wsp_setup);
        if (bits[KZ_RUN_DR_W-1:0] == KZ_CMD_ABORT) run_abort();
      end
      KZ_WIR_UCODE: begin
        kz_ucode_dr_t word;
        word = kz_ucode_dr_t'(bits[KZ_UCODE_DR_W-1:0]);
        if (word.write && !run_active) begin
          if (word.companion) begin
            ucode_comp[word.addr] = word.data[KZ_COMP_W-1:0];
          end else begin
            ucode[word.addr]      = word.data;
            ucode_comp[word.addr] = '0;
          end
        end
      end
      KZ_WIR_INTEST_RING: sample_ring(bits);
      KZ_WIR_DIAG: begin
        if (record_held) next_seq = held_record.seq + 1'b1;
        record_held = 1'b0;
      end
      KZ_WIR_FUSE_PGM: begin
        if (bits[0]) request_cov.sample(slots_used());
      end
      default:            ;
    endcase
  endfunction

  function automatic void take_scan();
    scan_bits             = wsp.out_bits;
    scan_count            = wsp.out_count;
    scan_code             = wsp.scan_wir;
    scan_capture_accesses = status_capture_accesses;
  endfunction

  always @(posedge wrck_i) begin
    kz_cov_wsp_event_t event_bits;

    // The decoder clears its shifted bits on a capture, and the tester may
    // capture at the very edge that ends the previous shift. The bits are
    // therefore copied before the step.
    if (wsp.shifting && shiftwr_i !== 1'b1) take_scan();
    if (wrstn_i === 1'b1 && capturewr_i === 1'b1 && selectwir_i !== 1'b1 &&
        wsp.wir == KZ_WIR_STATUS) begin
      status_capture_accesses = test_accesses;
    end

    event_bits = wsp.step(wrstn_i, selectwir_i, shiftwr_i, capturewr_i, updatewr_i, wsi_i, wso_i);
    if (wrstn_i !== 1'b1) wsp_setup = '0;
    if (event_bits.scan_end) wsp_scan_end();
    if (event_bits.wir_update) begin
      wir_cov.sample(int'(wsp.wir), run_active);
      if (run_active && (wsp.wir == KZ_WIR_EXTEST || wsp.wir == KZ_WIR_INTEST_RING)) begin
        rom_serial_seen = 1'b1;
      end
      tm_serial_load(wsp.wir);
    end
    if (event_bits.dr_update) wsp_dr_update();
  end

  // A test can end right after its last shift, before the edge that would
  // report the end of that scan
  final begin
    if (wsp.shifting && !wsp.scan_select_wir) begin
      take_scan();
      wsp_scan_end();
    end
  end

  // ---------------------------------------------------------------------------
  // APB3
  // ---------------------------------------------------------------------------
  function automatic int unsigned apb_register(input logic [KZ_APB_ADDR_W-1:0] addr);
    if (addr[1:0] != 2'b00) return RegUnmapped;
    if (addr < 12'h040) return int'(addr[5:2]);
    if (addr == KZ_REG_CONTENT_LOST) return RegContentLost;
    if (addr == KZ_REG_ROM_SIG_SEL) return RegRomSigSel;
    if (addr >= KZ_REG_ROM_SIG && int'(addr) < int'(KZ_REG_ROM_SIG) + 4 * KZ_ROM_SIG_WORDS)
      return RegRomSig;
    if (addr >= 12'h100 && addr < 12'h140) return 16;
    if (addr >= 12'h200 && addr < 12'h280) return 17;
    if (addr >= 12'h280 && addr < 12'h300) return RegUcodeComp;
    if (addr >= 12'h300 && addr < 12'h400) return 18;
    return RegUnmapped;
  endfunction

  function automatic void apb_transfer();
    int unsigned reg_index;
    reg_index = apb_register(paddr_i);
    apb_cov.sample(reg_index, pwrite_i);
    if (pslverr_i) return;
    if (pwrite_i) begin
      case (reg_index)
        1: begin
          if (pwdata_i[24]) begin
            kz_setup_t setup;
            setup           = apb_setup;
            setup.mem_mask  = pwdata_i[15:0];
            setup.alg       = pwdata_i[19:16];
            setup.record_en = 1'b0;
            start_asked(setup);
          end
          if (pwdata_i[KZ_CTRL_ABORT]) run_abort();
        end
        2: begin
          apb_setup.bg_set       = pwdata_i[3:0];
          apb_setup.order        = kz_order_e'(pwdata_i[4]);
          apb_setup.raw          = pwdata_i[5];
          apb_setup.spare_region = pwdata_i[6];
          apb_setup.transparent  = pwdata_i[KZ_APB_SETUP_TRANSP];
          apb_setup.stop_mode    = kz_stop_e'(pwdata_i[9:8]);
          apb_setup.companions   = pwdata_i[KZ_APB_SETUP_COMP];
          apb_setup.budget       = pwdata_i[21:16];
        end
        3:            apb_setup.pause_cycles = pwdata_i[23:0];
        14:           apb_setup.stop_count = pwdata_i[KZ_COUNT_W-1:0];
        17: begin
          ucode[paddr_i[6:2]]      = pwdata_i;
          ucode_comp[paddr_i[6:2]] = '0;
        end
        RegUcodeComp: ucode_comp[paddr_i[6:2]] = pwdata_i[KZ_COMP_W-1:0];
        default:      ;
      endcase
    end else begin
      case (reg_index)
        4: begin
          tm_status(prdata_i[0], prdata_i[1], prdata_i[2], prdata_i[7]);
          status_seen(prdata_i[0], prdata_i[1], prdata_i[6],
                      int'(prdata_i[KZ_APB_STATUS_COUNT+:KZ_SESSION_W+1]));
        end
        5:       sample_errors(prdata_i[KZ_ERR_W-1:0]);
        6: begin
          rom_verdicts(prdata_i[KZ_APB_FAIL_MASK_TESTED+:KZ_NUM_MEMS], prdata_i[KZ_NUM_MEMS-1:0]);
        end
        RegRomSigSel: begin
          rom_readout_cov.sample(1'b1, readout_state(prdata_i[KZ_APB_ROM_SEL_VALID+:2]));
        end
        18: begin
          if (paddr_i[3:2] == 2'd0 && prdata_i[0]) begin
            verdict_cov.sample(spare_pair(int'(paddr_i[7:4])), prdata_i[1]);
          end
        end
        default: ;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // OTP port
  // ---------------------------------------------------------------------------
  function automatic logic [15:0] crc16(input int unsigned base, input int unsigned words);
    logic [15:0] crc;
    logic [31:0] word;
    crc = 16'hFFFF;
    for (int unsigned index = 0; index < words; index++) begin
      word = otp_image[base+index];
      for (int b = 31; b >= 0; b--) begin
        crc = (crc[15] ^ word[b]) ? ({crc[14:0], 1'b0} ^ 16'h1021) : {crc[14:0], 1'b0};
      end
    end
    return crc;
  endfunction

  function automatic slot_state_e slot_state(input int unsigned slot);
    int unsigned base;
    logic [31:0] header;
    int unsigned entries;
    int unsigned length;
    bit          blank;
    base  = slot * KZ_OTP_SLOT_WORDS;
    blank = 1'b1;
    for (int unsigned word = 0; word < KZ_OTP_SLOT_WORDS; word++) begin
      if (otp_image[base+word] != '0) blank = 1'b0;
    end
    if (blank) return SLOT_BLANK;
    if (otp_image[base+KZ_OTP_SLOT_WORDS-1] != KZ_OTP_COMMIT) return SLOT_UNCOMMITTED;
    header  = otp_image[base];
    entries = int'(header[20:16]);
    length  = int'(header[15:8]);
    if (header[7:0] != KZ_REC_FORMAT || header[31:21] != '0 || entries > KZ_NUM_MEMS ||
        length != 3 * entries + 2) begin
      return SLOT_BAD_CRC;
    end
    if (otp_image[base+length-1] != {16'h0, crc16(base, length - 1)}) return SLOT_BAD_CRC;
    return SLOT_GOOD;
  endfunction

  function automatic void otp_cycle();
    if (read_pending && !read_issued && otp_busy_i === 1'b0) begin
      int unsigned slot;
      int unsigned word;
      read_pending = 1'b0;
      slot = int'(read_addr) / KZ_OTP_SLOT_WORDS;
      word = int'(read_addr) % KZ_OTP_SLOT_WORDS;
      otp_image[read_addr] = otp_rdata_i;
      if (word == 0) slot_read[slot] = '0;
      slot_read[slot][word] = 1'b1;
      if (word == KZ_OTP_SLOT_WORDS - 1 && slot_read[slot] == '1) begin
        load_cov.sample(slot, slot_state(slot));
      end
    end
    read_issued = 1'b0;
    if (otp_rd_i === 1'b1) begin
      read_pending = 1'b1;
      read_issued  = 1'b1;
      read_addr    = otp_addr_i;
    end
    if (otp_pgm_i === 1'b1) begin
      otp_image[otp_addr_i] |= otp_wdata_i;
      if (otp_addr_i[5:0] == 6'(KZ_OTP_SLOT_WORDS - 1) && otp_wdata_i == KZ_OTP_COMMIT) begin
        burn_cov.sample(int'(otp_addr_i[7:6]));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Memory kinds and ports
  // ---------------------------------------------------------------------------
  function automatic kind_e kind_of(input kz_mem_cfg_t cfg);
    if (kz_is_rom(cfg)) return KIND_ROM;
    if (cfg.rw_ports == 2) return KIND_2RW;
    if (cfg.rw_ports != 0) return KIND_1RW;
    if (cfg.w_ports == 2) return (cfg.r_ports == 1) ? KIND_1R2W : KIND_2R2W;
    case (cfg.r_ports)
      2'd1:    return KIND_1R1W;
      2'd2:    return KIND_2R1W;
      default: return KIND_3R1W;
    endcase
  endfunction

  function automatic kz_mem_port_req_t port_pins(input int unsigned mem, input int unsigned port);
    kz_mem_port_req_t pins;
    if (port != 0) return mem_port_req_i[mem][port];
    pins.ce        = mem_req_i[mem].ce;
    pins.we        = mem_req_i[mem].we;
    pins.addr      = mem_req_i[mem].addr;
    pins.wdata     = mem_req_i[mem].wdata;
    pins.wmask     = mem_req_i[mem].wmask;
    pins.spare_row = mem_req_i[mem].spare_row;
    return pins;
  endfunction

  // The pass whose ports match those active in a cycle, when only one does.
  // A write beside a read is a write with its companion, and two reads are a
  // read with its companion, which leaves a two-port SRAM undecided.
  function automatic void sample_ports(input int unsigned mem);
    kz_mem_cfg_t      cfg;
    int unsigned      active[$];
    int               found;
    int unsigned      hits;
    int unsigned      comp;
    cfg = MEM_CFG[mem];

    // A ROM takes part in no port pass
    if (RomMask[mem]) return;
    if (passes_seen[mem] == 4'((1 << kz_port_passes(
            cfg
        )) - 1) && (kz_port_count(
            cfg
        ) == 1 || comps_seen[mem] == 4'b0111)) begin
      return;
    end
    for (int unsigned port = 0; port < kz_port_count(cfg); port++) begin
      if (port_pins(mem, port).ce === 1'b1) active.push_back(port);
    end
    if (active.size() == 0 || active.size() > 2) return;

    hits = 0;
    found   = -1;
    for (int unsigned pass = 0; pass < kz_port_passes(cfg); pass++) begin
      int unsigned write_port;
      int unsigned read_port;
      int unsigned comp_port;
      bit          match;
      write_port = kz_pass_write_port(cfg, pass);
      read_port  = kz_pass_read_port(cfg, pass);
      comp_port  = kz_pass_comp_port(cfg, pass);
      if (active.size() == 1) begin
        match = (port_pins(mem, active[0]).we === 1'b1) ? active[0] == write_port :
            active[0] == read_port;
      end else if (port_pins(mem, active[0]).we === 1'b1) begin
        match = active[0] == write_port && active[1] == comp_port;
      end else if (port_pins(mem, active[1]).we === 1'b1) begin
        match = active[1] == write_port && active[0] == comp_port;
      end else begin
        match = (active[0] == read_port && active[1] == comp_port) ||
            (active[1] == read_port && active[0] == comp_port);
      end
      if (match) begin
        hits++;
        found = pass;
      end
    end
    if (hits == 1 && !passes_seen[mem][found]) begin
      passes_seen[mem][found] = 1'b1;
      pass_cov.sample(4 * kind_of(cfg) + found);
    end

    if (active.size() != 2) return;
    if (port_pins(mem, active[0]).we === 1'b1 || port_pins(mem, active[1]).we === 1'b1) begin
      comp = COMP_NEXT_WRITE;
    end else if (port_pins(mem, active[0]).addr === port_pins(mem, active[1]).addr) begin
      comp = COMP_SAME_READ;
    end else begin
      comp = COMP_NEXT_READ;
    end
    if (!comps_seen[mem][comp]) begin
      comps_seen[mem][comp] = 1'b1;
      comp_cov.sample(4 * kind_of(cfg) + comp);
    end
  endfunction

  // Conflict rule of ring test on the cells shifted into the chain
  function automatic void sample_ring(input kz_scan_t bits);
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      kz_mem_port_req_t         cells[KZ_PORTS_MAX];
      kz_mem_req_t              port0;
      kz_ref_pkg::kz_ref_word_t rdata;
      int unsigned              count;
      bit                       any;
      bit                       conflict;
      count = kz_port_count(MEM_CFG[mem]);
      if (count < 2) continue;
      kz_ref_pkg::kz_ref_wbr_get(bits, kz_ref_pkg::kz_ref_wbr_offset(MEM_CFG, mem), MEM_CFG[mem],
                                 port0, rdata);
      cells[0]           = '0;
      cells[0].ce        = port0.ce;
      cells[0].we        = port0.we;
      cells[0].addr      = port0.addr;
      cells[0].spare_row = port0.spare_row;
      for (int unsigned port = 1; port < count; port++) begin
        kz_ref_pkg::kz_ref_wbr_get_port(bits, kz_ref_pkg::kz_ref_wbr_offset(MEM_CFG, mem),
                                        MEM_CFG[mem], port, cells[port], rdata);
      end
      any      = 1'b0;
      conflict = 1'b0;
      for (int unsigned port = 0; port < count; port++) begin
        any |= cells[port].ce;
        if (!cells[port].ce || !cells[port].we) continue;
        for (int unsigned other = 0; other < count; other++) begin
          if (other != port && cells[other].ce && cells[other].addr == cells[port].addr &&
              (MEM_CFG[mem].spare_rows == 0 || cells[other].spare_row == cells[port].spare_row)) begin
            conflict = 1'b1;
          end
        end
      end
      if (any) ring_cov.sample(2 * kind_of(MEM_CFG[mem]) + conflict);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Memory pins
  // ---------------------------------------------------------------------------
  function automatic bit spare_fault_at(input int unsigned mem, input logic [KZ_ADDR_W-1:0] addr);
    foreach (kz_fault_list[mem][i]) begin
      if (kz_fault_list[mem][i].site.spare && kz_fault_list[mem][i].site.addr == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void memory_cycle();
    bit serial;
    bit test_access;
    bit ram_access;
    serial      = (wsp.wir == KZ_WIR_EXTEST || wsp.wir == KZ_WIR_INTEST_RING);
    test_access = 1'b0;
    ram_access  = 1'b0;
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      bit ce;
      bit we;
      ce = 1'b0;
      we = 1'b0;
      for (int unsigned port = 0; port < kz_port_count(MEM_CFG[mem]); port++) begin
        ce |= port_pins(mem, port).ce === 1'b1;
        we |= port_pins(mem, port).ce === 1'b1 && port_pins(mem, port).we === 1'b1;
      end
      if (lock_i[mem] !== 1'b1 || !ce) continue;
      if (reset_in_march && we) spurious_write = 1'b1;
      if (serial) continue;
      test_access = 1'b1;
      if (!RomMask[mem]) ram_access = 1'b1;
      if (start_pending) begin
        start_pending = 1'b0;
        run_active    = 1'b1;
        run_setup     = start_setup;
        run_tested    = '0;
        passes_seen   = '0;
        comps_seen    = '0;
        fill_known    = 1'b0;
        tm_clear();
        rom_clear();
        rom_run_mask = run_setup.mem_mask & RomMask;
        if ((run_setup.mem_mask & ~RomMask) != '0) sample_march(run_setup);
      end
      if (run_active && RomMask[mem]) rom_reached[mem] = 1'b1;
      if (run_active && !run_tested[mem]) begin
        run_tested[mem] = 1'b1;
        memory_cov.sample(mem, MEM_CFG[mem], mem_req_i[mem].raw, kind_of(MEM_CFG[mem]));
      end
      if (run_active) sample_ports(mem);
      if (mem_req_i[mem].ce !== 1'b1) continue;
      if (mem_req_i[mem].spare_row && !mem_req_i[mem].we && spare_fault_at(
              mem, mem_req_i[mem].addr
          )) begin
        corner_cov.sample(CORNER_FAULTY_SPARE_ROW);
      end
    end
    tm_cycle(ram_access);
    if (test_access) begin
      last_access_rom = !ram_access;
      test_accesses++;
      since_test_access = 0;
    end else if (since_test_access < RunCeWindow) begin
      since_test_access++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sampling
  // ---------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    if (rst_ni !== 1'b1) begin
      if (run_active && since_test_access < RunCeWindow) begin
        reset_in_march = 1'b1;
        spurious_write = 1'b0;
      end
      clear_core_state();
      read_pending = 1'b0;
      read_issued  = 1'b0;
    end else begin
      clk_count++;
      if (psel_i === 1'b1 && penable_i === 1'b1 && pready_i === 1'b1) apb_transfer();
      otp_cycle();
      memory_cycle();
      if (reset_in_march && lock_i === '0) begin
        reset_in_march = 1'b0;
        if (!spurious_write) corner_cov.sample(CORNER_RESET_MID_MARCH);
      end
    end
  end

  // Writes during the reset itself, when the clocked block above is held
  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1 && reset_in_march) begin
      for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
        for (int unsigned port = 0; port < KZ_PORTS_MAX; port++) begin
          if (port_pins(mem, port).ce === 1'b1 && port_pins(mem, port).we === 1'b1) begin
            spurious_write = 1'b1;
          end
        end
      end
    end
  end

endmodule
