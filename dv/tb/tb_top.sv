// =============================================================================
// tb_top.sv : top-level testbench for one kz_top instance
// =============================================================================

module tb_top;

  import kz_pkg::*;
  import kz_tb_pkg::*;


  // ---------------------------------------------------------------------------
  // Harness settings
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
`ifdef KZ_PNR_CLUSTER
  localparam kz_cluster_cfg_t   MEM_CFG        = KZ_PNR_CFG;
  localparam kz_rom_sig_table_t ROM_SIG        = kz_rom_pkg::KZ_PNR_ROM_SIG;
`else
  localparam kz_cluster_cfg_t   MEM_CFG        = KZ_DEFAULT_CFG;
  localparam kz_rom_sig_table_t ROM_SIG        = KZ_DEFAULT_ROM_SIG;
`endif
  localparam realtime         ClkPeriod        = 12.5;
  localparam realtime         WrckPeriod       = 50.17;
  localparam longint unsigned DefaultTimeout   = 20_000_000;
  localparam int unsigned     ResetCycles      = 8;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic                                   clk_i;
  logic                                   rst_ni;
  logic                                   wrck_i;
  logic                                   wrstn;
  logic                                   selectwir;
  logic                                   shiftwr;
  logic                                   capturewr;
  logic                                   updatewr;
  logic                                   wsi;
  logic                                   wso;

  logic                                   psel;
  logic                                   penable;
  logic                                   pwrite;
  logic [KZ_APB_ADDR_W-1:0]               paddr;
  logic [31:0]                            pwdata;
  logic [31:0]                            prdata;
  logic                                   pready;
  logic                                   pslverr;
  logic                                   irq;

  logic                                   otp_rd;
  logic                                   otp_pgm;
  logic [KZ_OTP_ADDR_W-1:0]               otp_addr;
  logic [KZ_OTP_DATA_W-1:0]               otp_wdata;
  logic [KZ_OTP_DATA_W-1:0]               otp_rdata;
  logic                                   otp_busy;

  kz_sys_req_t [KZ_NUM_MEMS-1:0]          sys_req;
  logic [KZ_NUM_MEMS-1:0][KZ_DATA_W-1:0]  sys_rdata;
  logic [KZ_NUM_MEMS-1:0]                 lock;
  kz_mem_req_t [KZ_NUM_MEMS-1:0]          mem_req;
  logic                                   content_risk;
  logic [KZ_NUM_MEMS-1:0][KZ_TDATA_W-1:0] mem_rdata;
  kz_repair_t [KZ_NUM_MEMS-1:0]           mem_repair;

  // Ports 1 to 3 of every memory
  kz_sys_req_t      [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1]                  sys_port_req;
  logic             [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1][ KZ_DATA_W-1:0] sys_port_rdata;
  kz_mem_port_req_t [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1]                  mem_port_req;
  logic             [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1][KZ_TDATA_W-1:0] mem_port_rdata;

  // ---------------------------------------------------------------------------
  // Harness state
  // ---------------------------------------------------------------------------
  longint unsigned                        seed;
  string                                  test_name;
  longint unsigned                        timeout_cycles;
  longint unsigned                        clk_cycles;
  int unsigned                            errors;
  int unsigned                            folded_errors;
  bit [KZ_NUM_MEMS-1:0]                   expect_no_access;
  bit                                     monitors_on;
  int unsigned                            mem_writes[KZ_NUM_MEMS];
  int unsigned                            mem_reads[KZ_NUM_MEMS];
  int unsigned                            mem_errors[KZ_NUM_MEMS];
  int unsigned                            sys_errors;
  int unsigned                            otp_errors;

  function automatic void error(input string message);
    $display("%t ERROR %s", $realtime, message);
    errors++;
  endfunction

  function automatic void check(input bit condition, input string message);
    if (!condition) error(message);
  endfunction

  // Errors of the BFM, driver and memories are folded into errors
  function automatic void fold_errors();
    int unsigned total;
    total = u_wsp.errors + u_apb.errors + sys_errors + otp_errors;
    foreach (mem_errors[i]) total += mem_errors[i];
    if (total != folded_errors) begin
      errors += total - folded_errors;
      folded_errors = total;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  initial begin
    clk_i = 1'b0;
    forever #(ClkPeriod / 2) clk_i = ~clk_i;
  end

  // WRCK starts at a seed-dependent phase, because it is asynchronous.
  // wrck_hold stops it low, as a tester that parks the clock, and
  // wrck_stretch lengthens the next low phase once, which moves WRCK against
  // clk_i. +WRCK_PERIOD=<ns> replaces WrckPeriod, which the timed tests assume.
  bit      wrck_hold;
  realtime wrck_stretch;
  realtime wrck_period;

  initial begin
    longint unsigned start_seed;
    realtime         phase;
    if (!$value$plusargs("SEED=%d", start_seed)) start_seed = 1;
    if (!$value$plusargs("WRCK_PERIOD=%f", wrck_period)) wrck_period = WrckPeriod;
    phase        = real'(kz_mix64(start_seed) % 64'd5000) / 100.0;
    wrck_i       = 1'b0;
    wrck_hold    = 1'b0;
    wrck_stretch = 0.0;
    /* verilator lint_off ZERODLY */
    #(phase);
    /* verilator lint_on ZERODLY */
    forever begin
      #(wrck_period / 2);
      if (!wrck_hold || wrck_i) wrck_i = ~wrck_i;
      if (!wrck_i && wrck_stretch > 0.0) begin
        #(wrck_stretch);
        wrck_stretch = 0.0;
      end
    end
  end

  always @(posedge clk_i) begin
    clk_cycles <= clk_cycles + 1;
    fold_errors();
  end

  // ---------------------------------------------------------------------------
  // Core reset pin
  // ---------------------------------------------------------------------------
  // rst_ni is copied from rst_n_value by an event, never written by a delayed
  // process. Design logic that reads such a variable is evaluated again on
  // every simulator event, and the reset fans out to every memory port.
  logic rst_n_value;
  event rst_n_changed;

  always @(rst_n_changed) rst_ni = rst_n_value;

  function automatic void drive_rst_n(input logic value);
    rst_n_value = value;
    ->rst_n_changed;
  endfunction

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  // ROM_SIG is passed before every top level has the parameter, and a
  // missing one must not stop the build of the tests that do not need it
  /* verilator lint_off PINNOTFOUND */
  kz_top #(
      .MEM_CFG     (MEM_CFG),
      .POWER_BUDGET(KZ_DEFAULT_BUDGET),
      .ROM_SIG     (ROM_SIG)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wrck_i          (wrck_i),
      .wrstn_i         (wrstn),
      .selectwir_i     (selectwir),
      .shiftwr_i       (shiftwr),
      .capturewr_i     (capturewr),
      .updatewr_i      (updatewr),
      .wsi_i           (wsi),
      .wso_o           (wso),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .irq_o           (irq),
      .otp_rd_o        (otp_rd),
      .otp_pgm_o       (otp_pgm),
      .otp_addr_o      (otp_addr),
      .otp_wdata_o     (otp_wdata),
      .otp_rdata_i     (otp_rdata),
      .otp_busy_i      (otp_busy),
      .sys_req_i       (sys_req),
      .sys_rdata_o     (sys_rdata),
      .lock_o          (lock),
      .mem_req_o       (mem_req),
      .mem_rdata_i     (mem_rdata),
      .mem_repair_o    (mem_repair),
      .sys_port_req_i  (sys_port_req),
      .sys_port_rdata_o(sys_port_rdata),
      .mem_port_req_o  (mem_port_req),
      .mem_port_rdata_i(mem_port_rdata),
      .content_risk_o  (content_risk)
  );
  /* verilator lint_on PINNOTFOUND */

  // ---------------------------------------------------------------------------
  // Memories
  // ---------------------------------------------------------------------------
  // Both models have main_array and poke, so the paths below fit either
  for (genvar i = 0; i < KZ_NUM_MEMS; i++) begin : g_mem
    if (kz_is_rom(MEM_CFG[i])) begin : g_model
      kz_rom_model #(
          .CFG  (MEM_CFG[i]),
          .INDEX(i)
      ) u_mem (
          .clk_i        (clk_i),
          .check_i      (monitors_on),
          .req_i        (mem_req[i]),
          .port_req_i   (mem_port_req[i]),
          .repair_i     (mem_repair[i]),
          .no_access_i  (expect_no_access[i]),
          .rdata_o      (mem_rdata[i]),
          .port_rdata_o (mem_port_rdata[i]),
          .write_count_o(mem_writes[i]),
          .read_count_o (mem_reads[i]),
          .error_count_o(mem_errors[i])
      );
    end else begin : g_model
      kz_sram_model #(
          .CFG  (MEM_CFG[i]),
          .INDEX(i)
      ) u_mem (
          .clk_i        (clk_i),
          .req_i        (mem_req[i]),
          .port_req_i   (mem_port_req[i]),
          .repair_i     (mem_repair[i]),
          .no_access_i  (expect_no_access[i]),
          .rdata_o      (mem_rdata[i]),
          .port_rdata_o (mem_port_rdata[i]),
          .write_count_o(mem_writes[i]),
          .read_count_o (mem_reads[i]),
          .error_count_o(mem_errors[i])
      );
    end
  end

  // Main-array word of any memory, for checks indexed at run time
  function automatic logic [KZ_TDATA_W-1:0] mem_peek(input int unsigned mem,
                                                     input int unsigned index);
    case (mem)
      0:       return g_mem[0].g_model.u_mem.main_array[index];
      1:       return g_mem[1].g_model.u_mem.main_array[index];
      2:       return g_mem[2].g_model.u_mem.main_array[index];
      3:       return g_mem[3].g_model.u_mem.main_array[index];
      4:       return g_mem[4].g_model.u_mem.main_array[index];
      5:       return g_mem[5].g_model.u_mem.main_array[index];
      6:       return g_mem[6].g_model.u_mem.main_array[index];
      7:       return g_mem[7].g_model.u_mem.main_array[index];
      8:       return g_mem[8].g_model.u_mem.main_array[index];
      9:       return g_mem[9].g_model.u_mem.main_array[index];
      10:      return g_mem[10].g_model.u_mem.main_array[index];
      11:      return g_mem[11].g_model.u_mem.main_array[index];
      12:      return g_mem[12].g_model.u_mem.main_array[index];
      13:      return g_mem[13].g_model.u_mem.main_array[index];
      14:      return g_mem[14].g_model.u_mem.main_array[index];
      15:      return g_mem[15].g_model.u_mem.main_array[index];
      default: return '0;
    endcase
  endfunction

  // Pins of any port in the port-0 bundle, raw taken from port 0
  function automatic kz_mem_req_t mem_pins(input int unsigned mem, input int unsigned port);
    kz_mem_req_t pins;
    if (port == 0) return mem_req[mem];
    pins           = '0;
    pins.ce        = mem_port_req[mem][port].ce;
    pins.we        = mem_port_req[mem][port].we;
    pins.addr      = mem_port_req[mem][port].addr;
    pins.wdata     = mem_port_req[mem][port].wdata;
    pins.wmask     = mem_port_req[mem][port].wmask;
    pins.spare_row = mem_port_req[mem][port].spare_row;
    pins.raw       = mem_req[mem].raw;
    return pins;
  endfunction

  function automatic logic [KZ_TDATA_W-1:0] mem_port_data(input int unsigned mem,
                                                          input int unsigned port);
    return (port == 0) ? mem_rdata[mem] : mem_port_rdata[mem][port];
  endfunction

  function automatic logic [KZ_DATA_W-1:0] sys_port_data(input int unsigned mem,
                                                         input int unsigned port);
    return (port == 0) ? sys_rdata[mem] : sys_port_rdata[mem][port];
  endfunction

  // Backdoor write of a main-array word, the counterpart of mem_peek
  function automatic void mem_poke(input int unsigned mem, input int unsigned index,
                                   input logic [KZ_TDATA_W-1:0] value);
    case (mem)
      0:       g_mem[0].g_model.u_mem.poke(index, value);
      1:       g_mem[1].g_model.u_mem.poke(index, value);
      2:       g_mem[2].g_model.u_mem.poke(index, value);
      3:       g_mem[3].g_model.u_mem.poke(index, value);
      4:       g_mem[4].g_model.u_mem.poke(index, value);
      5:       g_mem[5].g_model.u_mem.poke(index, value);
      6:       g_mem[6].g_model.u_mem.poke(index, value);
      7:       g_mem[7].g_model.u_mem.poke(index, value);
      8:       g_mem[8].g_model.u_mem.poke(index, value);
      9:       g_mem[9].g_model.u_mem.poke(index, value);
      10:      g_mem[10].g_model.u_mem.poke(index, value);
      11:      g_mem[11].g_model.u_mem.poke(index, value);
      12:      g_mem[12].g_model.u_mem.poke(index, value);
      13:      g_mem[13].g_model.u_mem.poke(index, value);
      14:      g_mem[14].g_model.u_mem.poke(index, value);
      15:      g_mem[15].g_model.u_mem.poke(index, value);
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Bus-functional models
  // ---------------------------------------------------------------------------
  kz_wsp_bfm #(
      .NUM_INSTANCES(1)
  ) u_wsp (
      .wrck_i     (wrck_i),
      .wrstn_o    (wrstn),
      .selectwir_o(selectwir),
      .shiftwr_o  (shiftwr),
      .capturewr_o(capturewr),
      .updatewr_o (updatewr),
      .wsi_o      (wsi),
      .wso_i      (wso)
  );

  kz_sys_driver #(
      .MEM_CFG(MEM_CFG)
  ) u_sys (
      .clk_i        (clk_i),
      .req_o        (sys_req),
      .rdata_i      (sys_rdata),
      .port_req_o   (sys_port_req),
      .port_rdata_i (sys_port_rdata),
      .lock_i       (lock),
      .error_count_o(sys_errors)
  );

  kz_apb_bfm u_apb (
      .clk_i    (clk_i),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  // APB3 master, single transfers
  task automatic apb_write(input logic [KZ_APB_ADDR_W-1:0] addr, input logic [31:0] data,
                           output logic slverr);
    u_apb.write(addr, data, slverr);
  endtask

  task automatic apb_read(input logic [KZ_APB_ADDR_W-1:0] addr, output logic [31:0] data,
                          output logic slverr);
    u_apb.read(addr, data, slverr);
  endtask

  // ---------------------------------------------------------------------------
  // OTP array
  // ---------------------------------------------------------------------------
  kz_otp_model u_otp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_i         (otp_rd),
      .pgm_i        (otp_pgm),
      .addr_i       (otp_addr),
      .wdata_i      (otp_wdata),
      .rdata_o      (otp_rdata),
      .busy_o       (otp_busy),
      .error_count_o(otp_errors)
  );

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  // Idle port values
  always @(posedge clk_i) begin
    if (monitors_on) begin
      if (!psel && (prdata !== '0 || pready !== 1'b1 || pslverr !== 1'b0 || $isunknown(irq))) begin
        error($sformatf(
              "APB outputs prdata=0x%0h pready=%b pslverr=%b irq=%b", prdata, pready, pslverr, irq
              ));
      end
      if ($isunknown(mem_repair)) error("mem_repair_o unknown");
      if ($isunknown(lock)) error("lock_o unknown");
      if ($isunknown(mem_port_req)) error("mem_port_req_o unknown");
      if ($isunknown(sys_port_rdata)) error("sys_port_rdata_o unknown");
    end
  end

  kz_op_monitor u_op_monitor (
      .clk_i         (clk_i),
      .mem_req_i     (mem_req),
      .mem_port_req_i(mem_port_req)
  );

  kz_func_monitor #(
      .MEM_CFG(MEM_CFG)
  ) u_func_monitor (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sys_req_i       (sys_req),
      .sys_rdata_i     (sys_rdata),
      .lock_i          (lock),
      .mem_req_i       (mem_req),
      .mem_rdata_i     (mem_rdata),
      .sys_port_req_i  (sys_port_req),
      .sys_port_rdata_i(sys_port_rdata),
      .mem_port_req_i  (mem_port_req),
      .mem_port_rdata_i(mem_port_rdata)
  );

  kz_cov_monitor #(
      .MEM_CFG(MEM_CFG)
  ) u_cov_monitor (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wrck_i        (wrck_i),
      .wrstn_i       (wrstn),
      .selectwir_i   (selectwir),
      .shiftwr_i     (shiftwr),
      .capturewr_i   (capturewr),
      .updatewr_i    (updatewr),
      .wsi_i         (wsi),
      .wso_i         (wso),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .prdata_i      (prdata),
      .pready_i      (pready),
      .pslverr_i     (pslverr),
      .otp_rd_i      (otp_rd),
      .otp_pgm_i     (otp_pgm),
      .otp_addr_i    (otp_addr),
      .otp_wdata_i   (otp_wdata),
      .otp_rdata_i   (otp_rdata),
      .otp_busy_i    (otp_busy),
      .lock_i        (lock),
      .mem_req_i     (mem_req),
      .mem_port_req_i(mem_port_req)
  );

  // Reset locks every memory and holds CE and WE low. The check runs in its
  // own process, so that only edges inside a reset wake a delayed process.
  event reset_sample;

  always @(posedge clk_i or negedge rst_ni) begin
    if (monitors_on && rst_ni === 1'b0)->reset_sample;
  end

  always begin
    @(reset_sample);
    #0.1;
    for (int i = 0; i < KZ_NUM_MEMS; i++) begin
      if (lock[i] !== 1'b1 || mem_req[i].ce !== 1'b0 || mem_req[i].we !== 1'b0) begin
        error($sformatf(
              "mem %0d not locked in reset (lock=%b ce=%b we=%b)",
              i,
              lock[i],
              mem_req[i].ce,
              mem_req[i].we
              ));
      end
      for (int port = 1; port < KZ_PORTS_MAX; port++) begin
        if (mem_port_req[i][port].ce !== 1'b0 || mem_port_req[i][port].we !== 1'b0) begin
          error($sformatf(
                "mem %0d port %0d active in reset (ce=%b we=%b)",
                i,
                port,
                mem_port_req[i][port].ce,
                mem_port_req[i][port].we
                ));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  task automatic wait_clk(input int unsigned cycles);
    repeat (cycles) @(posedge clk_i);
  endtask

  // Asserts rst_ni at once and releases it on a falling clk_i edge
  task automatic reset_core(input int unsigned cycles = ResetCycles);
    drive_rst_n(1'b0);
    repeat (cycles) @(negedge clk_i);
    drive_rst_n(1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Power-up repair load
  // ---------------------------------------------------------------------------
  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned     ResetEndEdge    = 2;        // rising clk_i edges that end rst_ni
  localparam longint unsigned RepairLoadLimit = 200_000;
  // verilog_format: on

  function automatic bit ports_idle(input int unsigned mem);
    for (int unsigned port = 1; port < KZ_PORTS_MAX; port++) begin
      if (mem_port_req[mem][port].ce !== 1'b0 || mem_port_req[mem][port].we !== 1'b0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Earliest edge after the release of rst_ni at which ready can rise
  function automatic longint unsigned repair_ready_edge();
    return ResetEndEdge + longint'(kz_ref_fuse_pkg::KZ_REF_FUSE_WORDS) *
        longint'(u_otp.read_cycles + kz_ref_fuse_pkg::KZ_REF_FUSE_IDLE_GAP) + 1;
  endfunction

  // Follows lock_o from the release of rst_ni (clk_cycles in released) until
  // every memory is back in function, and returns that edge counted from the
  // release. No run can own a memory during the load, so every memory must
  // stay locked with CE and WE low until then.
  task automatic wait_repair_load(input string label, input longint unsigned released,
                                  output longint unsigned ready_edge);
    /* verilator no_inline_task */
    int unsigned reports;
    reports = 0;
    forever begin
      ready_edge = clk_cycles - released;
      if (lock === '0) break;
      if (reports < 4 && lock !== '1) begin
        error($sformatf("%s: lock_o 0x%04h at edge %0d of the repair load", label, lock, ready_edge
              ));
        reports++;
      end
      for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
        if (reports < 4 && (mem_req[mem].ce !== 1'b0 || mem_req[mem].we !== 1'b0 || !ports_idle(
                mem
            ))) begin
          error($sformatf(
                "%s: mem %0d accessed at edge %0d of the repair load", label, mem, ready_edge));
          reports++;
        end
      end
      if (ready_edge > RepairLoadLimit) begin
        error($sformatf("%s: memories still locked %0d cycles after rst_ni", label, ready_edge));
        break;
      end
      @(posedge clk_i);
      #1;
    end
    check(ready_edge >= repair_ready_edge(), $sformatf(
          "%s: memories released at edge %0d after rst_ni, the load ends at edge %0d or later",
          label,
          ready_edge,
          repair_ready_edge()
          ));
    $display("%t %s: memories released at edge %0d after rst_ni", $realtime, label, ready_edge);
  endtask

  task automatic add_fault(input int unsigned mem, input kz_fault_t fault);
    kz_add_fault(mem, fault);
  endtask

  task automatic clear_faults(input int unsigned mem);
    kz_clear_faults(mem);
  endtask

  // ---------------------------------------------------------------------------
  // Main-array snapshots
  // ---------------------------------------------------------------------------
  localparam int unsigned SnapshotReports = 4;  // mismatches listed per memory

  logic [KZ_TDATA_W-1:0] tm_snapshot[KZ_NUM_MEMS][$];

  function automatic logic [KZ_TDATA_W-1:0] tm_random_word(input int unsigned mem);
    logic [KZ_TDATA_W-1:0] word;
    int unsigned           width;
    width = int'(MEM_CFG[mem].width) + int'(MEM_CFG[mem].spare_cols);
    word  = KZ_TDATA_W'({$urandom(), $urandom(), $urandom()});
    return word & ~({KZ_TDATA_W{1'b1}} << width);
  endfunction

  // Spare-column cells are filled too. The system driver forgets what it
  // wrote, because its read check would see the new words as corrupted. A
  // ROM keeps its image, which its expected signature is computed from, and
  // only its snapshot is taken.
  task automatic tm_fill_random(input logic [KZ_NUM_MEMS-1:0] mask);
    /* verilator no_inline_task */
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (!mask[mem]) continue;
      tm_snapshot[mem].delete();
      for (int unsigned index = 0; index < (1 << MEM_CFG[mem].depth_log2); index++) begin
        if (!kz_is_rom(MEM_CFG[mem])) mem_poke(mem, index, tm_random_word(mem));
        tm_snapshot[mem].push_back(mem_peek(mem, index));
      end
      u_sys.forget(mem);
    end
  endtask

  task automatic tm_check_content(input logic [KZ_NUM_MEMS-1:0] mask, input string label);
    /* verilator no_inline_task */
    int unsigned           words;
    int unsigned           differ;
    logic [KZ_TDATA_W-1:0] seen;
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (!mask[mem]) continue;
      words = 1 << MEM_CFG[mem].depth_log2;
      if (tm_snapshot[mem].size() != words) begin
        error($sformatf("%s: mem %0d has no snapshot to compare with", label, mem));
        continue;
      end
      differ = 0;
      for (int unsigned index = 0; index < words; index++) begin
        seen = mem_peek(mem, index);
        if (seen === tm_snapshot[mem][index]) continue;
        differ++;
        if (differ <= SnapshotReports) begin
          error($sformatf(
                "%s: mem %0d word 0x%0h holds 0x%0h, snapshot 0x%0h",
                label,
                mem,
                index,
                seen,
                tm_snapshot[mem][index]
                ));
        end
      end
      if (differ > SnapshotReports) begin
        error($sformatf("%s: mem %0d has %0d words changed in all", label, mem, differ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  `include "wsp_tests.svh"
  `include "march_tests.svh"
  `include "diag_tests.svh"
  `include "cmd_tests.svh"
  `include "fuse_tests.svh"
  `include "apb_tests.svh"
  `include "extest_tests.svh"
  `include "bira_tests.svh"
  `include "review_tests.svh"
  `include "cov_tests.svh"
  `include "meet_tests.svh"
  `include "tm_tests.svh"
  `include "tmctl_tests.svh"
  `include "gap_tests.svh"
  `include "mp_kinds_tests.svh"
  `include "rom_tests.svh"
  `include "reset_tests.svh"
  `include "wbr_clock_tests.svh"

  // One out-of-line function per group, so that no group is compiled into
  // the dispatch process
  task automatic dispatch_wsp(input string name, output bit known);
    /* verilator no_inline_task */
    run_wsp_test(name, known);
  endtask

  task automatic dispatch_march(input string name, output bit known);
    /* verilator no_inline_task */
    run_march_test(name, known);
  endtask

  task automatic dispatch_diag(input string name, output bit known);
    /* verilator no_inline_task */
    run_diag_test(name, known);
  endtask

  task automatic dispatch_cmd(input string name, output bit known);
    /* verilator no_inline_task */
    run_cmd_test(name, known);
  endtask

  task automatic dispatch_fuse(input string name, output bit known);
    /* verilator no_inline_task */
    run_fuse_test(name, known);
  endtask

  task automatic dispatch_apb(input string name, output bit known);
    /* verilator no_inline_task */
    run_apb_test(name, known);
  endtask

  task automatic dispatch_extest(input string name, output bit known);
    /* verilator no_inline_task */
    run_extest_test(name, known);
  endtask

  task automatic dispatch_bira(input string name, output bit known);
    /* verilator no_inline_task */
    run_bira_test(name, known);
  endtask

  task automatic dispatch_review(input string name, output bit known);
    /* verilator no_inline_task */
    run_review_test(name, known);
  endtask

  task automatic dispatch_cov(input string name, output bit known);
    /* verilator no_inline_task */
    run_cov_test(name, known);
  endtask

  // Hand-computed checks of the port model, no design run
  task automatic dispatch_port_model(input string name, output bit known);
    /* verilator no_inline_task */
    int unsigned failures;
    known = name == "port_model_selftest";
    if (!known) return;
    failures = kz_ref_port_check_pkg::kz_ref_port_selftest();
    if (failures != 0) error($sformatf("port model: %0d checks failed", failures));
  endtask

  task automatic end_test(input string reason = "");
    fold_errors();
    if (reason != "") $display("TEST FAILED: %s", reason);
    else if (errors != 0) $display("TEST FAILED: %0d errors", errors);
    else $display("TEST PASSED");
    $finish;

    // $finish takes effect at the end of the time step, so block here
    wait (1'b0);
  endtask

  task automatic watchdog();
    if (!$value$plusargs("TIMEOUT_CYCLES=%d", timeout_cycles)) timeout_cycles = DefaultTimeout;

    // Sleep to two cycles before the limit, because a wait on the count
    // alone would wake on every clock edge
    if (timeout_cycles > 2) #(real'(timeout_cycles - 2) * ClkPeriod);
    wait (clk_cycles >= timeout_cycles);
    end_test("watchdog");
  endtask

  initial begin
    bit known;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    void'($urandom(32'(seed)));
    $display("tb_top: test %s seed %0d", test_name, seed);

    // Idle ports
    clk_cycles       = 0;
    errors           = 0;
    folded_errors    = 0;
    expect_no_access = '0;
    monitors_on      = 1'b0;
    drive_rst_n(1'b1);
    fork
      watchdog();
    join_none

    // Give the asynchronous resets an edge at the start
    #0.001;
    drive_rst_n(1'b0);

    // Both resets from time 0
    fork
      u_wsp.reset_wsp(4);
      repeat (ResetCycles) @(negedge clk_i);
    join
    drive_rst_n(1'b1);
    monitors_on = 1'b1;
    wait_clk(ResetCycles);

    // Power-up repair keeps the memories locked while it reads the OTP. The
    // wait is bounded in cycles, so a reset that never ends fails here
    // instead of running into the wall-clock limit.
    while (lock !== '0) begin
      if (clk_cycles > longint'(ResetCycles) + RepairLoadLimit) begin
        end_test("memories still locked after the power-up repair load");
      end
      @(posedge clk_i);
    end

    // Dispatch
    known = 1'b0;
    if (test_name == "") end_test("no +TEST given");
    // Review tests go first, because the group dispatchers set up their
    // models for any name with their prefix
    dispatch_review(test_name, known);
    if (!known) dispatch_port_model(test_name, known);
    if (!known) dispatch_wsp(test_name, known);
    if (!known) dispatch_march(test_name, known);
    if (!known) dispatch_diag(test_name, known);
    if (!known) dispatch_cmd(test_name, known);
    if (!known) dispatch_fuse(test_name, known);
    if (!known) dispatch_apb(test_name, known);
    if (!known) dispatch_extest(test_name, known);
    if (!known) dispatch_bira(test_name, known);
    if (!known) dispatch_cov(test_name, known);
    if (!known) dispatch_meet(test_name, known);
    if (!known) dispatch_mp_kinds(test_name, known);
    if (!known) dispatch_tm(test_name, known);
    if (!known) dispatch_tmctl(test_name, known);
    if (!known) dispatch_gap(test_name, known);
    if (!known) dispatch_rom(test_name, known);
    if (!known) dispatch_reset(test_name, known);
    if (!known) dispatch_wbr(test_name, known);
    if (!known) end_test($sformatf("unknown test %s", test_name));
    end_test();
  end

endmodule
