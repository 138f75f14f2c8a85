// =============================================================================
// kz_pkg.sv : shared Konstanz-MBIST types and constants
// =============================================================================

package kz_pkg;

  // ---------------------------------------------------------------------------
  // Instance limits
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned KZ_NUM_MEMS      = 16;
  localparam int unsigned KZ_MEM_IDX_W     = 4;
  localparam int unsigned KZ_ADDR_W        = 14;   // 16,384 words
  localparam int unsigned KZ_DATA_W        = 72;
  localparam int unsigned KZ_SPARE_MAX     = 4;
  localparam int unsigned KZ_TDATA_W       = KZ_DATA_W + KZ_SPARE_MAX;
  localparam int unsigned KZ_ROW_W         = KZ_ADDR_W;
  localparam int unsigned KZ_COL_W         = 4;    // column mux up to 16
  localparam int unsigned KZ_BIT_IDX_W     = 7;    // data bit index 0..75
  localparam int unsigned KZ_SPARE_IDX_W   = 2;
  localparam int unsigned KZ_STEP_W        = KZ_ADDR_W;
  localparam int unsigned KZ_LOG2_W        = 4;    // holds log2 of a depth, 0..14
  localparam int unsigned KZ_WEIGHT_W      = 4;
  localparam int unsigned KZ_LANE_W        = 8;
  localparam int unsigned KZ_PORTS_MAX     = 4;    // ports of one memory
  localparam int unsigned KZ_PORT_W        = 2;
  localparam int unsigned KZ_PORT_PASS_W   = 2;    // port passes 0..2
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Sequencer and microcode
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned KZ_UCODE_DEPTH   = 32;
  localparam int unsigned KZ_UCODE_ADDR_W  = 5;
  localparam int unsigned KZ_UCODE_W       = 32;
  localparam int unsigned KZ_OPS_PER_ELEM  = 6;
  localparam int unsigned KZ_OP_IDX_W      = 3;
  localparam int unsigned KZ_ALG_W         = 4;
  localparam int unsigned KZ_NUM_ALGS      = 7;    // 0 = instruction RAM, 1..6 built in
  localparam int unsigned KZ_PAUSE_W       = 24;
  localparam int unsigned KZ_SESSION_W     = 6;    // up to 64 sessions
  localparam int unsigned KZ_BUDGET_W      = 6;    // run-time session power cap
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Diagnosis
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned KZ_PENDING_DEPTH = 16;   // Q, pending-op queue and fail buffers
  localparam int unsigned KZ_PENDING_CNT_W = 5;
  localparam int unsigned KZ_FIFO_DEPTH    = 32;
  localparam int unsigned KZ_FIFO_CNT_W    = 6;
  localparam int unsigned KZ_COUNT_W       = 27;   // fail counters and stop-on-nth count
  localparam int unsigned KZ_SEQ_W         = 16;   // record sequence number
  localparam int unsigned KZ_CYCLE_W       = 32;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Pipeline timing, in clk_i cycles after the sequencer issue register (S0)
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned KZ_BUS_STAGES    = 2;    // forward and return stage count
  localparam int unsigned KZ_AGEN_CYCLE    = 3;    // kz_agen output register valid
  localparam int unsigned KZ_MEM_CYCLE     = 4;    // WBR input cells drive the memory pins
  localparam int unsigned KZ_CMP_CYCLE     = 8;    // collar syndrome register valid
  localparam int unsigned KZ_FAIL_LAT      = 10;   // fail vector at the kz_diag inputs
  localparam int unsigned KZ_GRANT_LAT     = 5;    // grant register to syndrome at kz_diag
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Transparent marches
  // ---------------------------------------------------------------------------
  // B, the idle cycles between an element's first read and its first write in
  // the test pass. A read at S3 has its word in the base register at
  // KZ_CMP_CYCLE, and the write must not reach S3 before that cycle.
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned KZ_TM_BUBBLES    = KZ_CMP_CYCLE - KZ_AGEN_CYCLE - 1;
  // verilog_format: on

  // Built-in algorithms that may run transparently, bit a for algorithm a
  localparam logic [15:0] KZ_ALG_TRANSPARENT = 16'b0000_0000_0001_1110;

  // Built-in algorithms whose ops carry companion reads, bit a for algorithm a
  localparam logic [15:0] KZ_ALG_COMPANION = 16'b0000_0000_0100_0000;

  typedef enum logic {
    KZ_PASS_PREDICT = 1'b0,
    KZ_PASS_TEST    = 1'b1
  } kz_pass_e;

  // ---------------------------------------------------------------------------
  // Memory configuration
  // ---------------------------------------------------------------------------
  // Physical row bit i is taken from logical row bit row_perm[i] and then
  // inverted where row_inv[i] is set. Columns work alike. Permutations must
  // stay inside the bits the memory owns.
  typedef struct packed {
    logic [KZ_ROW_W-1:0][3:0] row_perm;
    logic [KZ_ROW_W-1:0]      row_inv;
    logic [KZ_COL_W-1:0][1:0] col_perm;
    logic [KZ_COL_W-1:0]      col_inv;
  } kz_scramble_t;

  typedef struct packed {
    logic [KZ_LOG2_W-1:0]   depth_log2;    // 6..14
    logic [6:0]             width;         // 8..72
    logic [2:0]             mux_log2;      // 0..4
    logic [1:0]             read_latency;  // 1 or 2
    logic [2:0]             spare_rows;    // 0..4
    logic [2:0]             spare_cols;    // 0..4
    logic [KZ_WEIGHT_W-1:0] weight;
    logic [1:0]             rw_ports;      // 0..2
    logic [1:0]             w_ports;       // 0..2
    logic [1:0]             r_ports;       // 0..3
    kz_scramble_t           scramble;
  } kz_mem_cfg_t;

  typedef kz_mem_cfg_t [KZ_NUM_MEMS-1:0] kz_cluster_cfg_t;

  // verilog_format: off  Verible does not keep the columns of the scramble tables
  localparam kz_scramble_t KZ_SCRAMBLE_NONE = '{
    row_perm: {4'd13, 4'd12, 4'd11, 4'd10, 4'd9, 4'd8, 4'd7,
               4'd6,  4'd5,  4'd4,  4'd3,  4'd2, 4'd1, 4'd0},
    row_inv:  '0,
    col_perm: {2'd3, 2'd2, 2'd1, 2'd0},
    col_inv:  '0
  };

  // Rows 0 and 1 swapped, row 0 inverted, columns 0 and 1 swapped
  localparam kz_scramble_t KZ_SCRAMBLE_SWAP = '{
    row_perm: {4'd13, 4'd12, 4'd11, 4'd10, 4'd9, 4'd8, 4'd7,
               4'd6,  4'd5,  4'd4,  4'd3,  4'd2, 4'd0, 4'd1},
    row_inv:  14'h0001,
    col_perm: {2'd3, 2'd2, 2'd0, 2'd1},
    col_inv:  '0
  };

  // Row bits 1 and 2 swapped, column 0 inverted
  localparam kz_scramble_t KZ_SCRAMBLE_FOLD = '{
    row_perm: {4'd13, 4'd12, 4'd11, 4'd10, 4'd9, 4'd8, 4'd7,
               4'd6,  4'd5,  4'd4,  4'd3,  4'd1, 4'd2, 4'd0},
    row_inv:  '0,
    col_perm: {2'd3, 2'd2, 2'd1, 2'd0},
    col_inv:  4'h1
  };
  // verilog_format: on

  function automatic kz_mem_cfg_t kz_mem(
      input int unsigned depth_log2, input int unsigned width, input int unsigned mux_log2,
      input int unsigned latency, input int unsigned spare_rows, input int unsigned spare_cols,
      input int unsigned weight, input kz_scramble_t scramble);
    kz_mem_cfg_t cfg;
    cfg.depth_log2   = KZ_LOG2_W'(depth_log2);
    cfg.width        = 7'(width);
    cfg.mux_log2     = 3'(mux_log2);
    cfg.read_latency = 2'(latency);
    cfg.spare_rows   = 3'(spare_rows);
    cfg.spare_cols   = 3'(spare_cols);
    cfg.weight       = KZ_WEIGHT_W'(weight);
    cfg.rw_ports     = 2'd1;
    cfg.w_ports      = 2'd0;
    cfg.r_ports      = 2'd0;
    cfg.scramble     = scramble;
    return cfg;
  endfunction

  // One read-only port and no spares
  function automatic kz_mem_cfg_t kz_rom(input int unsigned depth_log2, input int unsigned width,
                                         input int unsigned mux_log2, input int unsigned latency,
                                         input int unsigned weight, input kz_scramble_t scramble);
    kz_mem_cfg_t cfg;
    cfg          = kz_mem(depth_log2, width, mux_log2, latency, 0, 0, weight, scramble);
    cfg.rw_ports = 2'd0;
    cfg.r_ports  = 2'd1;
    return cfg;
  endfunction

  // Ports numbered read-write first, then write-only, then read-only
  function automatic kz_mem_cfg_t kz_ports(input kz_mem_cfg_t base, input int unsigned rw_ports,
                                           input int unsigned w_ports, input int unsigned r_ports);
    kz_mem_cfg_t cfg;
    cfg          = base;
    cfg.rw_ports = 2'(rw_ports);
    cfg.w_ports  = 2'(w_ports);
    cfg.r_ports  = 2'(r_ports);
    return cfg;
  endfunction

  // verilog_format: off  Verible does not keep the columns of the cluster tables
  // Representative radar cluster, memory 0 first
  //                                 log2 width mux lat Rs Cs wt scramble
  localparam kz_cluster_cfg_t KZ_DEFAULT_CFG = '{
    15: kz_mem(10, 12, 2, 1, 2, 2, 1, KZ_SCRAMBLE_NONE),
    14: kz_ports(kz_mem(8, 48, 1, 2, 2, 2, 2, KZ_SCRAMBLE_FOLD), 0, 1, 3),
    13: kz_mem(13, 16, 4, 1, 2, 2, 2, KZ_SCRAMBLE_NONE),
    12: kz_mem(9, 64, 2, 2, 4, 4, 3, KZ_SCRAMBLE_SWAP),
    11: kz_ports(kz_mem(11, 40, 3, 2, 0, 2, 2, KZ_SCRAMBLE_NONE), 0, 2, 1),
    10: kz_ports(kz_mem(10, 8, 2, 1, 2, 0, 1, KZ_SCRAMBLE_FOLD), 0, 1, 1),
    9:  kz_mem(12, 72, 2, 2, 2, 2, 4, KZ_SCRAMBLE_NONE),
    8:  kz_mem(7, 24, 1, 1, 2, 2, 1, KZ_SCRAMBLE_FOLD),
    7:  kz_mem(13, 36, 3, 2, 4, 4, 3, KZ_SCRAMBLE_FOLD),
    6:  kz_ports(kz_mem(8, 16, 1, 1, 0, 0, 1, KZ_SCRAMBLE_NONE), 0, 1, 2),
    5:  kz_ports(kz_mem(9, 32, 2, 1, 2, 2, 2, KZ_SCRAMBLE_SWAP), 2, 0, 0),
    4:  kz_mem(11, 64, 3, 2, 2, 2, 3, KZ_SCRAMBLE_NONE),
    3:  kz_mem(10, 72, 2, 2, 4, 4, 3, KZ_SCRAMBLE_SWAP),
    2:  kz_mem(12, 16, 2, 1, 2, 2, 2, KZ_SCRAMBLE_SWAP),
    1:  kz_mem(14, 32, 4, 2, 2, 2, 4, KZ_SCRAMBLE_FOLD),
    0:  kz_ports(kz_mem(6, 8, 0, 1, 0, 0, 1, KZ_SCRAMBLE_NONE), 0, 2, 2)
  };

  // Reduced cluster for layout and gate-level simulation. It keeps sixteen
  // slots with both read latencies and all three scrambles, but RAMs of only
  // 64 to 256 words of mostly 8 bits and at most 2 spares of each kind.
  // Memory 5 is a two-port SRAM, memory 6 a 1R1W register file, and memories
  // 9 and 11 are ROMs, in slots that the earlier tests on this cluster do not
  // name.
  //                                 log2 width mux lat Rs Cs wt scramble
  localparam kz_cluster_cfg_t KZ_PNR_CFG = '{
    15: kz_mem(7, 8, 1, 1, 1, 1, 1, KZ_SCRAMBLE_NONE),
    14: kz_mem(6, 8, 1, 2, 1, 0, 2, KZ_SCRAMBLE_FOLD),
    13: kz_mem(8, 8, 2, 1, 0, 1, 2, KZ_SCRAMBLE_NONE),
    12: kz_mem(7, 8, 2, 2, 2, 2, 3, KZ_SCRAMBLE_SWAP),
    11: kz_rom(12, 16, 2, 1, 2, KZ_SCRAMBLE_SWAP),
    10: kz_mem(7, 8, 1, 1, 1, 0, 1, KZ_SCRAMBLE_FOLD),
    9:  kz_rom(9, 12, 1, 2, 4, KZ_SCRAMBLE_NONE),
    8:  kz_mem(6, 8, 1, 1, 0, 0, 1, KZ_SCRAMBLE_FOLD),
    7:  kz_mem(8, 8, 2, 2, 0, 1, 3, KZ_SCRAMBLE_FOLD),
    6:  kz_ports(kz_mem(6, 8, 1, 1, 0, 0, 1, KZ_SCRAMBLE_NONE), 0, 1, 1),
    5:  kz_ports(kz_mem(7, 16, 2, 1, 1, 1, 2, KZ_SCRAMBLE_SWAP), 2, 0, 0),
    4:  kz_mem(8, 8, 2, 2, 0, 0, 3, KZ_SCRAMBLE_NONE),
    3:  kz_mem(7, 8, 2, 2, 1, 1, 3, KZ_SCRAMBLE_SWAP),
    2:  kz_mem(8, 8, 2, 1, 0, 0, 2, KZ_SCRAMBLE_SWAP),
    1:  kz_mem(8, 8, 2, 2, 1, 1, 4, KZ_SCRAMBLE_FOLD),
    0:  kz_mem(6, 8, 0, 1, 0, 0, 1, KZ_SCRAMBLE_NONE)
  };
  // verilog_format: on

  localparam int unsigned KZ_DEFAULT_BUDGET = 40;

  // ---------------------------------------------------------------------------
  // ROM signatures
  // ---------------------------------------------------------------------------
  // Expected signature of memory m in bits M-1:0 of entry m, M being the
  // MISR width of the ROM. Entries of RAMs are ignored.
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned KZ_ROM_SIG_W     = KZ_DATA_W;
  localparam int unsigned KZ_SIG_MIN_W     = 32;   // KZ_MISR_MIN_W of kz_misr_pkg
  // verilog_format: on

  typedef logic [KZ_NUM_MEMS-1:0][KZ_ROM_SIG_W-1:0] kz_rom_sig_table_t;

  localparam kz_rom_sig_table_t KZ_DEFAULT_ROM_SIG = '0;

  // ---------------------------------------------------------------------------
  // Microcode
  // ---------------------------------------------------------------------------
  // Operation nibble. A write carries its value and lane mask, a read the
  // expected value of even and odd byte lanes. Zero ends an op list.
  typedef enum logic [1:0] {
    KZ_LANES_ALL  = 2'd0,
    KZ_LANES_EVEN = 2'd1,
    KZ_LANES_ODD  = 2'd2
  } kz_lanes_e;

  typedef struct packed {
    logic       write;
    logic [2:0] arg;    // write: {value, lanes}; read: {even, odd, 1'b1}
  } kz_uop_t;

  // verilog_format: off  Verible does not align localparam values
  localparam kz_uop_t KZ_UOP_NONE = 4'h0;
  localparam kz_uop_t KZ_UOP_R0   = 4'b0001;
  localparam kz_uop_t KZ_UOP_R1   = 4'b0111;
  localparam kz_uop_t KZ_UOP_R10  = 4'b0101;  // even lanes 1, odd lanes 0
  localparam kz_uop_t KZ_UOP_R01  = 4'b0011;  // even lanes 0, odd lanes 1
  localparam kz_uop_t KZ_UOP_W0   = 4'b1000;
  localparam kz_uop_t KZ_UOP_W1   = 4'b1100;
  localparam kz_uop_t KZ_UOP_W0E  = 4'b1001;
  localparam kz_uop_t KZ_UOP_W1E  = 4'b1101;
  localparam kz_uop_t KZ_UOP_W0O  = 4'b1010;
  localparam kz_uop_t KZ_UOP_W1O  = 4'b1110;
  // verilog_format: on

  // Companion read beside an op, on the pass's companion port
  typedef enum logic [1:0] {
    KZ_COMP_NONE = 2'd0,
    KZ_COMP_NEXT = 2'd1,  // the address the element visits next
    KZ_COMP_SAME = 2'd2   // the op's own address, beside reads only
  } kz_comp_e;

  // pol holds the expected value of the even (bit 0) and odd (bit 1) byte lanes
  typedef struct packed {
    kz_comp_e   kind;
    logic [1:0] pol;
  } kz_comp_t;

  // Companion word of one instruction, comp[0] beside ops[0]
  typedef kz_comp_t [KZ_OPS_PER_ELEM-1:0] kz_comp_word_t;

  localparam int unsigned KZ_COMP_W = $bits(kz_comp_word_t);

  typedef enum logic [1:0] {
    KZ_INSN_ELEM  = 2'd0,
    KZ_INSN_PAUSE = 2'd1,
    KZ_INSN_LOOP  = 2'd2,
    KZ_INSN_END   = 2'd3
  } kz_insn_kind_e;

  typedef enum logic [1:0] {
    KZ_DIR_UP   = 2'd0,
    KZ_DIR_DOWN = 2'd1,
    KZ_DIR_ANY  = 2'd2
  } kz_dir_e;

  // Element: ops[0] runs first. Loop: ops[0][KZ_UCODE_ADDR_W-1:0] is the label.
  // restore marks an element after which a transparent test pass has given
  // every word its original value again.
  typedef struct packed {
    kz_insn_kind_e                 kind;
    kz_dir_e                       dir;
    logic [2:0]                    count;
    logic                          restore;
    kz_uop_t [KZ_OPS_PER_ELEM-1:0] ops;
  } kz_insn_t;

  // ---------------------------------------------------------------------------
  // Setup and run configuration
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    KZ_BG_SOLID   = 4'b0001,
    KZ_BG_CHECKER = 4'b0010,
    KZ_BG_ROW     = 4'b0100,
    KZ_BG_COLUMN  = 4'b1000
  } kz_bg_set_e;

  typedef enum logic [1:0] {
    KZ_BGI_SOLID   = 2'd0,
    KZ_BGI_CHECKER = 2'd1,
    KZ_BGI_ROW     = 2'd2,
    KZ_BGI_COLUMN  = 2'd3
  } kz_bg_e;

  typedef enum logic {
    KZ_ORDER_FAST_COLUMN = 1'b0,
    KZ_ORDER_FAST_ROW    = 1'b1
  } kz_order_e;

  typedef enum logic [1:0] {
    KZ_STOP_NONE  = 2'd0,
    KZ_STOP_FIRST = 2'd1,
    KZ_STOP_NTH   = 2'd2
  } kz_stop_e;

  // KZ_SETUP data register, bit 0 shifted out first
  typedef struct packed {
    logic                   companions;    // algorithm 0 carries companion reads
    logic                   transparent;
    logic [KZ_BUDGET_W-1:0] budget;        // 0 selects POWER_BUDGET
    logic [KZ_PAUSE_W-1:0]  pause_cycles;
    logic [KZ_COUNT_W-1:0]  stop_count;
    kz_stop_e               stop_mode;
    logic                   spare_region;
    logic                   raw;
    logic                   record_en;
    kz_order_e              order;
    logic [3:0]             bg_set;
    logic [KZ_ALG_W-1:0]    alg;
    logic [KZ_NUM_MEMS-1:0] mem_mask;
  } kz_setup_t;

  localparam int unsigned KZ_SETUP_W = $bits(kz_setup_t);

  // Static for the whole run except the session fields, broadcast beside
  // the op stream. rom marks a ROM session.
  typedef struct packed {
    logic                      rom;
    logic                      companions;
    logic [KZ_PORT_PASS_W-1:0] port_pass;
    logic                      transparent;
    kz_order_e                 order;
    logic                      raw;
    logic                      spare_region;
    logic                      record_en;
    logic [KZ_NUM_MEMS-1:0]    session_mask;
    logic [KZ_SESSION_W-1:0]   session;
  } kz_run_cfg_t;

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  // KZ_RUN data register codes. KZ_CMD_BYPASS is raised by the serial port
  // itself on a WS_BYPASS update and never shifted in.
  typedef enum logic [2:0] {
    KZ_CMD_NONE        = 3'd0,
    KZ_CMD_RUN         = 3'd1,
    KZ_CMD_ABORT       = 3'd2,
    KZ_CMD_RELEASE     = 3'd3,
    KZ_CMD_SOFT_REPAIR = 3'd4,
    KZ_CMD_CLEAR       = 3'd5,
    KZ_CMD_BYPASS      = 3'd7
  } kz_cmd_e;

  // ---------------------------------------------------------------------------
  // Broadcast op and its central context
  // ---------------------------------------------------------------------------
  // A transparent pass ends with one op that has valid low and pass_end
  // high. first marks the first read of an element at its address.
  typedef struct packed {
    logic                 valid;
    logic                 write;
    logic [1:0]           pol;       // [0] even byte lanes, [1] odd byte lanes
    kz_lanes_e            lanes;     // write lanes
    logic                 down;
    kz_bg_e               bg;
    logic [KZ_STEP_W-1:0] step;
    kz_pass_e             pass;
    logic                 first;
    logic                 pass_end;
    kz_comp_e             comp;
    logic [1:0]           comp_pol;
  } kz_op_t;

  typedef struct packed {
    logic [KZ_SESSION_W-1:0]    session;
    logic [KZ_PORT_PASS_W-1:0]  port_pass;
    kz_bg_e                     bg;
    logic [KZ_UCODE_ADDR_W-1:0] elem;
    logic [KZ_OP_IDX_W-1:0]     op_idx;
    kz_uop_t                    uop;
    kz_comp_e                   comp;
    logic                       down;
    logic [KZ_STEP_W-1:0]       step;
  } kz_ctx_t;

  // ---------------------------------------------------------------------------
  // Fail record, bit 0 shifted out first after the valid bit
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [KZ_TDATA_W-1:0]      syndrome;
    logic                       companion;
    logic [KZ_PORT_W-1:0]       port;
    logic [KZ_ADDR_W-1:0]       addr;
    kz_uop_t                    uop;
    logic [KZ_OP_IDX_W-1:0]     op_idx;
    logic [KZ_UCODE_ADDR_W-1:0] elem;
    kz_bg_e                     bg;
    logic [KZ_SESSION_W-1:0]    session;
    logic [KZ_MEM_IDX_W-1:0]    mem;
    logic [KZ_SEQ_W-1:0]        seq;
  } kz_record_t;

  localparam int unsigned KZ_RECORD_W = $bits(kz_record_t);

  // ---------------------------------------------------------------------------
  // Sticky errors
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    KZ_ERR_START_BUSY      = 0,
    KZ_ERR_START_MASK      = 1,
    KZ_ERR_START_ALG       = 2,
    KZ_ERR_START_NOT_READY = 3,
    KZ_ERR_UCODE_BUSY      = 4,
    KZ_ERR_NO_END          = 5,
    KZ_ERR_SERIAL_ABORT    = 6,
    KZ_ERR_SATURATED       = 7,
    KZ_ERR_FUSE_REFUSED    = 8,
    KZ_ERR_FUSE_VERIFY     = 9,
    KZ_ERR_OTP_CRC         = 10,
    KZ_ERR_OTP_NONE        = 11,
    KZ_ERR_REPAIR_REFUSED  = 12,
    KZ_ERR_CMD_REFUSED     = 13,
    KZ_ERR_START_TRANSP    = 14,
    KZ_ERR_RING_CONFLICT   = 15,
    KZ_ERR_PROGRAM         = 16
  } kz_err_e;

  localparam int unsigned KZ_ERR_W = 17;

  // ---------------------------------------------------------------------------
  // Repair path summary, part of the status snapshot
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [3:0] reserved;
    logic [2:0] pgm_slot;     // slot written by the last FUSE_PGM
    logic [2:0] loaded_slot;  // slot loaded at power-up
    logic       loaded;       // a repair record was loaded at power-up
    logic       pgm_fail;     // the last FUSE_PGM ended without a commit
    logic       pgm_done;     // the last FUSE_PGM committed its slot
    logic       pgm_busy;     // FUSE_PGM in progress
    logic       loading;      // power-up load in progress
    logic       ready;        // power-up load finished
  } kz_fuse_status_t;

  // ---------------------------------------------------------------------------
  // Status snapshot, bit 0 shifted out first
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                                   rom_session;
    logic [KZ_NUM_MEMS-1:0]                 rom_tested;
    logic [KZ_NUM_MEMS-1:0]                 content_lost;
    logic                                   content_risk;
    logic                                   abort_pending;
    logic                                   transparent;
    logic [KZ_NUM_MEMS-1:0][KZ_COUNT_W-1:0] fail_count;
    kz_fuse_status_t                        fuse;
    logic [6:0]                             reserved;
    logic [KZ_SESSION_W:0]                  session_count;    // up to 64
    logic [KZ_SESSION_W-1:0]                session;
    logic [KZ_CYCLE_W-1:0]                  run_cycles;
    logic [KZ_CYCLE_W-1:0]                  pause_cycles;
    logic [KZ_CYCLE_W-1:0]                  frozen_cycles;
    kz_ctx_t                                stop_point;
    logic [7:0]                             snapshot;
    logic [KZ_ERR_W-1:0]                    errors;
    logic [KZ_NUM_MEMS-1:0]                 solution_valid;
    logic [KZ_NUM_MEMS-1:0]                 repairable_mask;
    logic [KZ_NUM_MEMS-1:0]                 owned;
    logic [KZ_NUM_MEMS-1:0]                 fail_mask;
    logic [KZ_FIFO_CNT_W-1:0]               record_count;
    logic                                   wbr_on_wrck;
    logic                                   ready;
    logic                                   aborted;
    logic                                   stopped;
    logic                                   frozen;
    logic                                   records_waiting;
    logic                                   repairable;
    logic                                   go;
    logic                                   done;
    logic                                   busy;
  } kz_status_t;

  localparam int unsigned KZ_STATUS_W = $bits(kz_status_t);

  // Diagnosis summary gathered into the status snapshot
  typedef struct packed {
    logic [KZ_NUM_MEMS-1:0][KZ_COUNT_W-1:0] fail_count;
    logic [KZ_NUM_MEMS-1:0]                 fail_mask;
    logic [KZ_CYCLE_W-1:0]                  frozen_cycles;
    logic [KZ_CYCLE_W-1:0]                  pause_cycles;
    kz_ctx_t                                stop_point;
    logic [KZ_FIFO_CNT_W-1:0]               record_count;
    logic                                   stopped;
    logic                                   frozen;
    logic                                   saturated;
  } kz_diag_status_t;

  // ---------------------------------------------------------------------------
  // Wrapper instruction register
  // ---------------------------------------------------------------------------
  localparam int unsigned KZ_WIR_W = 4;

  typedef enum logic [KZ_WIR_W-1:0] {
    KZ_WIR_BYPASS      = 4'h0,
    KZ_WIR_EXTEST      = 4'h1,
    KZ_WIR_INTEST_RING = 4'h2,
    KZ_WIR_SETUP       = 4'h3,
    KZ_WIR_RUN         = 4'h4,
    KZ_WIR_STATUS      = 4'h5,
    KZ_WIR_DIAG        = 4'h6,
    KZ_WIR_UCODE       = 4'h7,
    KZ_WIR_REPAIR      = 4'h8,
    KZ_WIR_FUSE_PGM    = 4'h9,
    KZ_WIR_FUSE_READ   = 4'hA,
    KZ_WIR_ROM_SIG     = 4'hB
  } kz_wir_e;

  localparam logic [KZ_WIR_W-1:0] KZ_WIR_CAPTURE = 4'b0001;

  // KZ_UCODE data register
  // companion selects the companion word of the entry, data[KZ_COMP_W-1:0]
  typedef struct packed {
    logic [KZ_UCODE_W-1:0]      data;
    logic [KZ_UCODE_ADDR_W-1:0] addr;
    logic                       companion;
    logic                       write;
  } kz_ucode_dr_t;

  // KZ_ROM_SIG data register. An update takes index as the new selection.
  typedef struct packed {
    logic [KZ_ROM_SIG_W-1:0] signature;
    logic [KZ_MEM_IDX_W-1:0] index;
    logic                    rom;
    logic                    valid;
  } kz_rom_sig_dr_t;

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned KZ_UCODE_DR_W   = $bits(kz_ucode_dr_t);
  localparam int unsigned KZ_RUN_DR_W     = 3;
  localparam int unsigned KZ_DIAG_DR_W    = KZ_RECORD_W + 1;
  localparam int unsigned KZ_ROM_SIG_DR_W = $bits(kz_rom_sig_dr_t);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Memory ports
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 ce;
    logic                 we;
    logic [KZ_ADDR_W-1:0] addr;
    logic [KZ_DATA_W-1:0] wdata;
    logic [KZ_DATA_W-1:0] wmask;
  } kz_sys_req_t;

  // Spare-column bits follow the data bits, so bit W+j is spare column j
  typedef struct packed {
    logic                  ce;
    logic                  we;
    logic [KZ_ADDR_W-1:0]  addr;
    logic [KZ_TDATA_W-1:0] wdata;
    logic [KZ_TDATA_W-1:0] wmask;
    logic                  spare_row;
    logic                  raw;
  } kz_mem_req_t;

  // Ports 1 to 3 of a memory, without raw and repair pins
  typedef struct packed {
    logic                  ce;
    logic                  we;
    logic [KZ_ADDR_W-1:0]  addr;
    logic [KZ_TDATA_W-1:0] wdata;
    logic [KZ_TDATA_W-1:0] wmask;
    logic                  spare_row;
  } kz_mem_port_req_t;

  typedef struct packed {
    logic [KZ_SPARE_MAX-1:0]                   row_en;
    logic [KZ_SPARE_MAX-1:0][KZ_ROW_W-1:0]     row_addr;
    logic [KZ_SPARE_MAX-1:0]                   col_en;
    logic [KZ_SPARE_MAX-1:0][KZ_BIT_IDX_W-1:0] col_bit;
  } kz_repair_t;

  // ---------------------------------------------------------------------------
  // Redundancy analysis
  // ---------------------------------------------------------------------------
  // Run events for the analyzers. start comes with the accepted run, finish
  // once every fail of the run has passed the collars, and complete is set
  // with finish when the run was neither aborted nor stopped on the nth fail.
  typedef struct packed {
    logic                   start;
    logic                   finish;
    logic                   complete;
    logic                   transparent;
    logic                   raw;
    logic                   spare_region;
    logic [KZ_NUM_MEMS-1:0] mask;
  } kz_bira_ctl_t;

  // Cycles from finish to a final verdict
  localparam int unsigned KZ_BIRA_VERDICT_LAT = 9;

  typedef struct packed {
    kz_repair_t repair;
    logic       spares_tested;  // a complete spare-region run since rst_ni
    logic       repairable;
    logic       valid;
  } kz_bira_sol_t;

  // ---------------------------------------------------------------------------
  // Analyzer order table
  // ---------------------------------------------------------------------------
  // One word per sub-analyzer, sub-analyzer 0 first, and one letter per spare
  // in allocation order (R row, C column). Pairs up to 2 and 2 and pairs with
  // a single spare of one kind carry every order, the others the subset that
  // reached the repair-rate target in the scratch study.
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned KZ_BIRA_SUB_MAX = 17;
  localparam int unsigned KZ_BIRA_ORDER_W = 2 * KZ_SPARE_MAX;
  localparam int unsigned KZ_BIRA_TEXT_W  = 8 * 272;
  // verilog_format: on

  function automatic logic [KZ_BIRA_TEXT_W-1:0] kz_bira_order_text(input logic [2:0] rows,
                                                                   input logic [2:0] cols);
    // verilog_format: off  Verible splits a case expression in braces or parentheses
    unique case ({rows, cols})
      6'o00: return "";
      6'o01: return "C";
      6'o02: return "CC";
      6'o03: return "CCC";
      6'o04: return "CCCC";
      6'o10: return "R";
      6'o11: return "CR RC";
      6'o12: return "CCR CRC RCC";
      6'o13: return "CCCR CCRC CRCC RCCC";
      6'o14:
        return KZ_BIRA_TEXT_W'({"CCCCR CCCRC CCRCC CRCCC ",
                "RCCCC"});
      6'o20: return "RR";
      6'o21: return "CRR RCR RRC";
      6'o22:
        return KZ_BIRA_TEXT_W'({"CCRR CRCR RCCR CRRC ",
                "RRCC RCRC"});
      6'o23:
        return KZ_BIRA_TEXT_W'({"CCCRR CCRCR CRCCR CCRRC ",
                "RCCCR CRRCC"});
      6'o24:
        return KZ_BIRA_TEXT_W'({"CCCCRR CCCRCR CCRCCR CRCCRC ",
                "CCRRCC RCCCCR CRCCCR CCCRRC"});
      6'o30: return "RRR";
      6'o31: return "CRRR RRCR RCRR RRRC";
      6'o32:
        return KZ_BIRA_TEXT_W'({"CCRRR CRCRR CRRCR RRCCR ",
                "RCCRR RCRCR CRRRC"});
      6'o33:
        return KZ_BIRA_TEXT_W'({"CCCRRR CRRCCR CCRRCR RCCCRR ",
                "CCRCRR RRCCCR CRCCRR CRCRCR ",
                "CCRRRC RCCRCR"});
      6'o34:
        return KZ_BIRA_TEXT_W'({"CCCCRRR CCCRCRR CRRCCCR CCCRRCR ",
                "CCRCCRR RRCCCCR CCRRCCR CCRCRCR ",
                "CRCCCRR CRCCRCR CCRRRCC CRCRCCR ",
                "RCCCCRR CRCCRRC CCCRRRC"});
      6'o40: return "RRRR";
      6'o41:
        return KZ_BIRA_TEXT_W'({"CRRRR RRCRR RRRCR RCRRR ",
                "RRRRC"});
      6'o42:
        return KZ_BIRA_TEXT_W'({"CCRRRR CRRCRR CRCRRR CRRRCR ",
                "RCCRRR RRRCCR RRCCRR RCRRCR ",
                "RCRCRR RRCRCR"});
      6'o43:
        return KZ_BIRA_TEXT_W'({"CCCRRRR CRRCCRR CCRRRCR RRCCCRR ",
                "CCRCRRR CCRRCRR CRRRCCR CRCRRCR ",
                "CRRCRCR CRCRCRR RCCCRRR RCRRCCR ",
                "CRCCRRR RRCRCCR CCRRRRC RCCRCRR ",
                "RRRCCCR"});
      6'o44:
        return KZ_BIRA_TEXT_W'({"CRCRCRRC RCCCRCRR CRRRRCCC CRRCCRRC ",
                "CCRRRCCR CCRCRRRC RRCCRCRC CRCRRRCC ",
                "CRCCCRRR RRRCRCCC RRCCCRRC CRRRCCCR ",
                "CCCRCRRR RCRCCRRC"});
      default: return "";
    endcase
    // verilog_format: on
  endfunction

  // Letter p of word index sits in bit p, set for a row
  function automatic logic [KZ_BIRA_ORDER_W-1:0] kz_bira_order(
      input logic [2:0] rows, input logic [2:0] cols, input int unsigned index);
    logic [KZ_BIRA_TEXT_W-1:0]  text;
    logic [KZ_BIRA_ORDER_W-1:0] order;
    logic [7:0]                 letter;
    int unsigned                word;
    int unsigned                position;
    text     = kz_bira_order_text(rows, cols);
    order    = '0;
    word     = 0;
    position = 0;
    for (int c = KZ_BIRA_TEXT_W / 8 - 1; c >= 0; c--) begin
      letter = text[8*c+:8];
      if (letter == " ") begin
        word     = word + 1;
        position = 0;
      end else if (letter != 8'd0) begin
        if (word == index && position < KZ_BIRA_ORDER_W) begin
          order[position] = (letter == "R");
        end
        position = position + 1;
      end
    end
    return order;
  endfunction

  // An empty word still gives one sub-analyzer, which fails on any fail
  function automatic int unsigned kz_bira_subs(input logic [2:0] rows, input logic [2:0] cols);
    logic [KZ_BIRA_TEXT_W-1:0] text;
    int unsigned               words;
    text  = kz_bira_order_text(rows, cols);
    words = 1;
    for (int c = 0; c < KZ_BIRA_TEXT_W / 8; c++) begin
      if (text[8*c+:8] == " ") begin
        words = words + 1;
      end
    end
    return words;
  endfunction

  // Line table entries per spare pair. A pair with a single order needs no
  // more entries than spares, because its one allocator never frees a line.

  function automatic int unsigned kz_bira_row_lines(input logic [2:0] rows, input logic [2:0] cols);
    // verilog_format: off  Verible splits a case expression in braces or parentheses
    unique case ({rows, cols})
      6'o11:   return 2;
      6'o12:   return 3;
      6'o13:   return 4;
      6'o14:   return 5;
      6'o21:   return 4;
      6'o22:   return 5;
      6'o23:   return 6;
      6'o24:   return 6;
      6'o31:   return 5;
      6'o32:   return 6;
      6'o33:   return 8;
      6'o34:   return 10;
      6'o41:   return 6;
      6'o42:   return 8;
      6'o43:   return 10;
      6'o44:   return 10;
      default: return (rows > 0) ? 32'(rows) : 1;
    endcase
    // verilog_format: on
  endfunction

  function automatic int unsigned kz_bira_col_lines(input logic [2:0] rows, input logic [2:0] cols);
    // verilog_format: off  Verible splits a case expression in braces or parentheses
    unique case ({rows, cols})
      6'o11:   return 2;
      6'o12:   return 4;
      6'o13:   return 5;
      6'o14:   return 6;
      6'o21:   return 3;
      6'o22:   return 4;
      6'o23:   return 6;
      6'o24:   return 6;
      6'o31:   return 4;
      6'o32:   return 6;
      6'o33:   return 8;
      6'o34:   return 8;
      6'o41:   return 5;
      6'o42:   return 6;
      6'o43:   return 8;
      6'o44:   return 8;
      default: return (cols > 0) ? 32'(cols) : 1;
    endcase
    // verilog_format: on
  endfunction

  // ---------------------------------------------------------------------------
  // Read views for KZ_REPAIR and KZ_FUSE_READ
  // ---------------------------------------------------------------------------
  typedef enum logic {
    KZ_VIEW_REPAIR = 1'b0,
    KZ_VIEW_OTP    = 1'b1
  } kz_view_kind_e;

  typedef struct packed {
    logic [7:0]    index;  // memory index or OTP word address
    kz_view_kind_e kind;
  } kz_view_sel_t;

  localparam int unsigned KZ_VIEW_DATA_W = $bits(kz_repair_t) + $bits(kz_bira_sol_t);

  typedef struct packed {
    logic [KZ_VIEW_DATA_W-1:0] data;
    kz_view_sel_t              sel;
    logic                      valid;
  } kz_view_t;

  localparam int unsigned KZ_VIEW_W = $bits(kz_view_t);

  // ---------------------------------------------------------------------------
  // OTP array
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned KZ_OTP_ADDR_W     = 8;
  localparam int unsigned KZ_OTP_DATA_W     = 32;
  localparam int unsigned KZ_OTP_SLOTS      = 4;
  localparam int unsigned KZ_OTP_SLOT_WORDS = 64;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Repair record
  // ---------------------------------------------------------------------------
  // The commit word mixes ones and zeros so that a program cut short never
  // reads back as committed.
  // verilog_format: off  Verible does not align localparam values
  localparam logic [KZ_OTP_DATA_W-1:0] KZ_OTP_COMMIT    = 32'hA55A_C33C;
  localparam logic [7:0]               KZ_REC_FORMAT    = 8'h01;
  localparam logic [15:0]              KZ_CRC_INIT      = 16'hFFFF;
  localparam logic [15:0]              KZ_CRC_POLY      = 16'h1021;
  localparam int unsigned              KZ_ENTRY_WORDS   = 3;
  localparam int unsigned              KZ_REC_MAX_WORDS = KZ_ENTRY_WORDS * KZ_NUM_MEMS + 2;
  localparam int unsigned              KZ_SLOT_IDX_W    = 2;
  localparam int unsigned              KZ_SLOT_WORD_W   = 6;
  // verilog_format: on

  typedef struct packed {
    logic [10:0] reserved;
    logic [4:0]  entries;
    logic [7:0]  length;    // words, header and CRC included
    logic [7:0]  format;
  } kz_otp_header_t;

  // One repaired memory, three OTP words, lowest word first
  typedef struct packed {
    logic [KZ_SPARE_MAX-1:0][KZ_BIT_IDX_W-1:0] col_bit;
    logic [KZ_SPARE_MAX-1:0][KZ_ROW_W-1:0]     row_addr;
    logic [KZ_SPARE_MAX-1:0]                   col_en;
    logic [KZ_SPARE_MAX-1:0]                   row_en;
    logic [KZ_MEM_IDX_W-1:0]                   mem;
  } kz_otp_entry_t;

  // CRC-16/CCITT-FALSE step over one word, bit 31 first
  function automatic logic [15:0] kz_crc16_word(input logic [15:0] crc,
                                                input logic [KZ_OTP_DATA_W-1:0] word);
    logic [15:0] value;
    value = crc;
    for (int i = KZ_OTP_DATA_W - 1; i >= 0; i--) begin
      value = {value[14:0], 1'b0} ^ ((value[15] ^ word[i]) ? KZ_CRC_POLY : 16'h0000);
    end
    return value;
  endfunction

  // Drops the lines and row bits a memory lacks and the address of every
  // disabled line
  function automatic kz_repair_t kz_repair_clean(input kz_mem_cfg_t cfg, input kz_repair_t repair);
    kz_repair_t           clean;
    logic [KZ_LOG2_W-1:0] row_bits;
    logic [KZ_ROW_W-1:0]  row_mask;
    clean    = '0;
    row_bits = cfg.depth_log2 - KZ_LOG2_W'(cfg.mux_log2);
    row_mask = KZ_ROW_W'((15'd1 << row_bits) - 15'd1);
    for (int i = 0; i < KZ_SPARE_MAX; i++) begin
      if (i < int'(cfg.spare_rows) && repair.row_en[i]) begin
        clean.row_en[i]   = 1'b1;
        clean.row_addr[i] = repair.row_addr[i] & row_mask;
      end
      if (i < int'(cfg.spare_cols) && repair.col_en[i]) begin
        clean.col_en[i]  = 1'b1;
        clean.col_bit[i] = repair.col_bit[i];
      end
    end
    return clean;
  endfunction

  // ---------------------------------------------------------------------------
  // APB3 register offsets
  // ---------------------------------------------------------------------------
  localparam int unsigned KZ_APB_ADDR_W = 12;

  // verilog_format: off  Verible does not align localparam values
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_ID            = 12'h000;
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_CTRL          = 12'h004;
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_SETUP         = 12'h008;
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_PAUSE         = 12'h00C;
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_STATUS        = 12'h010;
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_ERRORS        = 12'h014;
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_FAIL_MASK     = 12'h018;
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_REPAIRABLE    = 12'h01C;
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_IRQ_STATUS    = 12'h020;
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_IRQ_ENABLE    = 12'h024;
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_FROZEN_CYCLES = 12'h028;
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_PAUSE_CYCLES  = 12'h02C;
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_RUN_CYCLES    = 12'h030;
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_SOFT_REPAIR   = 12'h034;
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_STOP_COUNT    = 12'h038;
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_OWNED         = 12'h03C;
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_CONTENT_LOST  = 12'h040;
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_ROM_SIG_SEL   = 12'h044;
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_ROM_SIG       = 12'h048;  // 3 words
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_FAIL_COUNT    = 12'h100;  // 16 words
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_UCODE         = 12'h200;  // 32 words
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_UCODE_COMP    = 12'h280;  // 32 words
  localparam logic [KZ_APB_ADDR_W-1:0] KZ_REG_REPAIR        = 12'h300;  // 4 words per memory
  // verilog_format: on

  localparam logic [31:0] KZ_ID_VALUE = 32'h4B5A_0103;  // KZ, version 1.3

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned KZ_APB_DATA_W      = 32;
  localparam int unsigned KZ_REPAIR_WORDS    = 4;
  localparam int unsigned KZ_ROM_SIG_WORDS   = 3;

  // CTRL command bits, one per write
  localparam int unsigned KZ_CTRL_ALG_LSB     = 16;
  localparam int unsigned KZ_CTRL_START       = 24;
  localparam int unsigned KZ_CTRL_ABORT       = 25;
  localparam int unsigned KZ_CTRL_RELEASE     = 26;
  localparam int unsigned KZ_CTRL_CLEAR       = 27;
  localparam int unsigned KZ_CTRL_SOFT_REPAIR = 28;

  // SETUP fields
  localparam int unsigned KZ_APB_SETUP_ORDER  = 4;
  localparam int unsigned KZ_APB_SETUP_RAW    = 5;
  localparam int unsigned KZ_APB_SETUP_SPARE  = 6;
  localparam int unsigned KZ_APB_SETUP_TRANSP = 7;
  localparam int unsigned KZ_APB_SETUP_STOP   = 8;
  localparam int unsigned KZ_APB_SETUP_COMP   = 10;
  localparam int unsigned KZ_APB_SETUP_BUDGET = 16;

  // STATUS bits above the session fields
  localparam int unsigned KZ_APB_STATUS_SESSION = 16;
  localparam int unsigned KZ_APB_STATUS_COUNT   = 22;
  localparam int unsigned KZ_APB_STATUS_TRANSP  = 29;
  localparam int unsigned KZ_APB_STATUS_PENDING = 30;
  localparam int unsigned KZ_APB_STATUS_RISK    = 31;

  // rom_tested beside fail_mask in FAIL_MASK
  localparam int unsigned KZ_APB_FAIL_MASK_TESTED = 16;

  // ROM_SIG_SEL, index in bits 3:0
  localparam int unsigned KZ_APB_ROM_SEL_VALID = 16;
  localparam int unsigned KZ_APB_ROM_SEL_ROM   = 17;

  // IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned KZ_IRQ_W     = 2;
  localparam int unsigned KZ_IRQ_DONE  = 0;
  localparam int unsigned KZ_IRQ_ERROR = 1;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Geometry helpers
  // ---------------------------------------------------------------------------
  function automatic logic [KZ_LOG2_W-1:0] kz_ceil_log2(input logic [2:0] value);
    unique case (value)
      3'd0, 3'd1: return KZ_LOG2_W'(0);
      3'd2:       return KZ_LOG2_W'(1);
      default:    return KZ_LOG2_W'(2);
    endcase
  endfunction

  // log2 of the visited depth D_i of one memory
  function automatic logic [KZ_LOG2_W-1:0] kz_visit_log2(input kz_mem_cfg_t cfg,
                                                         input logic spare_region);
    if (spare_region) begin
      return kz_ceil_log2(cfg.spare_rows) + KZ_LOG2_W'(cfg.mux_log2);
    end
    return cfg.depth_log2;
  endfunction

  // Logical word address of step k. A down element visits D_i - 1 - k, and
  // fast-row order puts the low index bits into the row field. In a
  // spare-region run the row field holds the spare index.
  function automatic logic [KZ_ADDR_W-1:0] kz_logical_addr(
      input kz_mem_cfg_t cfg, input logic spare_region, input kz_order_e order, input logic down,
      input logic [KZ_STEP_W-1:0] step);
    logic [KZ_LOG2_W-1:0] index_bits;
    logic [KZ_LOG2_W-1:0] row_bits;
    logic [KZ_ADDR_W-1:0] index_mask;
    logic [KZ_ADDR_W-1:0] index;
    logic [KZ_ADDR_W-1:0] row_mask;
    index_bits = kz_visit_log2(cfg, spare_region);
    row_bits   = index_bits - KZ_LOG2_W'(cfg.mux_log2);
    index_mask = KZ_ADDR_W'((15'd1 << index_bits) - 15'd1);
    row_mask   = KZ_ADDR_W'((15'd1 << row_bits) - 15'd1);
    index      = (step ^ {KZ_ADDR_W{down}}) & index_mask;
    if (order == KZ_ORDER_FAST_ROW) begin
      return ((index & row_mask) << cfg.mux_log2) | (index >> row_bits);
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Memory ports and port passes
  // ---------------------------------------------------------------------------
  // A ROM has one read-only port and nothing else
  function automatic logic kz_is_rom(input kz_mem_cfg_t cfg);
    return (cfg.rw_ports == 2'd0) && (cfg.w_ports == 2'd0) && (cfg.r_ports == 2'd1);
  endfunction

  // Either one or two read-write ports alone, or at least one write-only and
  // one read-only port, four ports at most, or a ROM without spares
  function automatic logic kz_ports_legal(input kz_mem_cfg_t cfg);
    if (cfg.rw_ports != 2'd0) begin
      return (cfg.rw_ports <= 2'd2) && (cfg.w_ports == 2'd0) && (cfg.r_ports == 2'd0);
    end
    if (cfg.w_ports == 2'd0) begin
      return kz_is_rom(cfg) && (cfg.spare_rows == 3'd0) && (cfg.spare_cols == 3'd0);
    end
    return (cfg.w_ports != 2'd0) && (cfg.w_ports <= 2'd2) && (cfg.r_ports != 2'd0) &&
        (3'(cfg.w_ports) + 3'(cfg.r_ports) <= 3'(KZ_PORTS_MAX));
  endfunction

  function automatic int unsigned kz_port_count(input kz_mem_cfg_t cfg);
    return 32'(cfg.rw_ports) + 32'(cfg.w_ports) + 32'(cfg.r_ports);
  endfunction

  function automatic logic kz_port_reads(input kz_mem_cfg_t cfg, input int unsigned port);
    return (port < 32'(cfg.rw_ports)) ||
        ((port >= 32'(cfg.w_ports)) && (port < kz_port_count(cfg)) && (cfg.rw_ports == 2'd0));
  endfunction

  function automatic logic kz_port_writes(input kz_mem_cfg_t cfg, input int unsigned port);
    return port < (32'(cfg.rw_ports) + 32'(cfg.w_ports));
  endfunction

  // A read-write memory has one pass per port, a register file
  // max(w_ports, r_ports) and a ROM one, which reads port 0 only
  function automatic int unsigned kz_port_passes(input kz_mem_cfg_t cfg);
    if (cfg.rw_ports != 2'd0) return 32'(cfg.rw_ports);
    return (cfg.w_ports > cfg.r_ports) ? 32'(cfg.w_ports) : 32'(cfg.r_ports);
  endfunction

  // A ROM has no write port and gets port 0, which never writes
  function automatic logic [KZ_PORT_W-1:0] kz_pass_write_port(input kz_mem_cfg_t cfg,
                                                              input int unsigned pass);
    if (cfg.rw_ports != 2'd0) return KZ_PORT_W'(pass);
    if (cfg.w_ports == 2'd0) return '0;
    return KZ_PORT_W'(pass % 32'(cfg.w_ports));
  endfunction

  function automatic logic [KZ_PORT_W-1:0] kz_pass_read_port(input kz_mem_cfg_t cfg,
                                                             input int unsigned pass);
    if (cfg.rw_ports != 2'd0) return KZ_PORT_W'(pass);
    return KZ_PORT_W'(32'(cfg.w_ports) + pass % 32'(cfg.r_ports));
  endfunction

  // The next read-capable port after the pass's read port, in cyclic order.
  // It equals the read port where the memory has only one read-capable port.
  function automatic logic [KZ_PORT_W-1:0] kz_pass_comp_port(input kz_mem_cfg_t cfg,
                                                             input int unsigned pass);
    if (cfg.rw_ports != 2'd0) return KZ_PORT_W'((pass + 1) % 32'(cfg.rw_ports));
    return KZ_PORT_W'(32'(cfg.w_ports) + (pass + 1) % 32'(cfg.r_ports));
  endfunction

  // Two read-capable ports, or a read-only port beside a write port
  function automatic logic kz_takes_companion(input kz_mem_cfg_t cfg);
    return (cfg.rw_ports == 2'd2) || ((cfg.rw_ports == 2'd0) && (cfg.w_ports != 2'd0));
  endfunction

  // Two read-capable ports, so a companion can ride beside a read
  function automatic logic kz_two_readers(input kz_mem_cfg_t cfg);
    return (cfg.rw_ports == 2'd2) || (cfg.r_ports >= 2'd2);
  endfunction

  // MISR width of a ROM or of a transparent run, at least 32 bits
  function automatic int unsigned kz_misr_width(input kz_mem_cfg_t cfg);
    return (32'(cfg.width) > KZ_SIG_MIN_W) ? 32'(cfg.width) : KZ_SIG_MIN_W;
  endfunction

  function automatic logic [KZ_NUM_MEMS-1:0] kz_rom_mask(input kz_cluster_cfg_t cluster);
    logic [KZ_NUM_MEMS-1:0] mask;
    for (int m = 0; m < KZ_NUM_MEMS; m++) mask[m] = kz_is_rom(cluster[m]);
    return mask;
  endfunction

  // Most port passes of any memory of a cluster
  function automatic int unsigned kz_cluster_passes(input kz_cluster_cfg_t cluster);
    int unsigned passes;
    passes = 1;
    for (int m = 0; m < KZ_NUM_MEMS; m++) begin
      if (kz_port_passes(cluster[m]) > passes) passes = kz_port_passes(cluster[m]);
    end
    return passes;
  endfunction

  // ---------------------------------------------------------------------------
  // Port widths of a cluster
  // ---------------------------------------------------------------------------
  // A field is at least one bit wide, so a cluster without spares of one kind
  // still gives legal types.

  typedef struct packed {
    int unsigned addr_w;
    int unsigned data_w;
    int unsigned tdata_w;     // data and spare columns, bit W+j being spare column j
    int unsigned spare_rows;
    int unsigned spare_cols;
    int unsigned row_w;       // row address of the memories with spare rows
    int unsigned bit_idx_w;
  } kz_port_widths_t;

  // A repair segment keeps every bit of a column index, whatever the width of
  // its memory, so the index is narrowed only in a cluster without columns.
  function automatic kz_port_widths_t kz_cluster_ports(input kz_cluster_cfg_t cluster);
    kz_port_widths_t widths;
    int unsigned     row_bits;
    widths = '{default: 1};
    for (int m = 0; m < KZ_NUM_MEMS; m++) begin
      row_bits = 32'(cluster[m].depth_log2) - 32'(cluster[m].mux_log2);
      if (32'(cluster[m].depth_log2) > widths.addr_w) widths.addr_w = 32'(cluster[m].depth_log2);
      if (32'(cluster[m].width) > widths.data_w) widths.data_w = 32'(cluster[m].width);
      if (32'(cluster[m].width) + 32'(cluster[m].spare_cols) > widths.tdata_w) begin
        widths.tdata_w = 32'(cluster[m].width) + 32'(cluster[m].spare_cols);
      end
      if (32'(cluster[m].spare_rows) > widths.spare_rows) begin
        widths.spare_rows = 32'(cluster[m].spare_rows);
      end
      if (32'(cluster[m].spare_cols) > widths.spare_cols) begin
        widths.spare_cols = 32'(cluster[m].spare_cols);
      end
      if (cluster[m].spare_rows != 0 && row_bits > widths.row_w) widths.row_w = row_bits;
      if (cluster[m].spare_cols != 0) widths.bit_idx_w = KZ_BIT_IDX_W;
    end
    return widths;
  endfunction

  // ---------------------------------------------------------------------------
  // Memory ports of the reduced cluster
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam kz_port_widths_t KZ_PNR_PORTS      = kz_cluster_ports(KZ_PNR_CFG);
  localparam int unsigned     KZ_PNR_ADDR_W     = KZ_PNR_PORTS.addr_w;
  localparam int unsigned     KZ_PNR_DATA_W     = KZ_PNR_PORTS.data_w;
  localparam int unsigned     KZ_PNR_TDATA_W    = KZ_PNR_PORTS.tdata_w;
  localparam int unsigned     KZ_PNR_SPARE_ROWS = KZ_PNR_PORTS.spare_rows;
  localparam int unsigned     KZ_PNR_SPARE_COLS = KZ_PNR_PORTS.spare_cols;
  localparam int unsigned     KZ_PNR_ROW_W      = KZ_PNR_PORTS.row_w;
  localparam int unsigned     KZ_PNR_BIT_IDX_W  = KZ_PNR_PORTS.bit_idx_w;
  // verilog_format: on

  typedef struct packed {
    logic                     ce;
    logic                     we;
    logic [KZ_PNR_ADDR_W-1:0] addr;
    logic [KZ_PNR_DATA_W-1:0] wdata;
    logic [KZ_PNR_DATA_W-1:0] wmask;
  } kz_pnr_sys_req_t;

  typedef struct packed {
    logic                      ce;
    logic                      we;
    logic [KZ_PNR_ADDR_W-1:0]  addr;
    logic [KZ_PNR_TDATA_W-1:0] wdata;
    logic [KZ_PNR_TDATA_W-1:0] wmask;
    logic                      spare_row;
    logic                      raw;
  } kz_pnr_mem_req_t;

  typedef struct packed {
    logic [KZ_PNR_SPARE_ROWS-1:0]                       row_en;
    logic [KZ_PNR_SPARE_ROWS-1:0][KZ_PNR_ROW_W-1:0]     row_addr;
    logic [KZ_PNR_SPARE_COLS-1:0]                       col_en;
    logic [KZ_PNR_SPARE_COLS-1:0][KZ_PNR_BIT_IDX_W-1:0] col_bit;
  } kz_pnr_repair_t;

  // Ports 1 to 3 of a cluster are numbered in memory order and then in port
  // order, leaving out the ports a memory does not have
  function automatic int unsigned kz_extra_port_base(input kz_cluster_cfg_t cluster,
                                                     input int unsigned mem);
    int unsigned base;
    base = 0;
    for (int unsigned m = 0; m < mem; m++) begin
      base += kz_port_count(cluster[m]) - 1;
    end
    return base;
  endfunction

  localparam int unsigned KZ_PNR_PORT_COUNT = kz_extra_port_base(KZ_PNR_CFG, KZ_NUM_MEMS);

  typedef struct packed {
    logic                      ce;
    logic                      we;
    logic [KZ_PNR_ADDR_W-1:0]  addr;
    logic [KZ_PNR_TDATA_W-1:0] wdata;
    logic [KZ_PNR_TDATA_W-1:0] wmask;
    logic                      spare_row;
  } kz_pnr_mem_port_req_t;

endpackage
