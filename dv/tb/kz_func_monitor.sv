// =============================================================================
// kz_func_monitor.sv : functional-mode transparency and lock checks
// =============================================================================

module kz_func_monitor
  import kz_pkg::*;
  import kz_ref_pkg::*;
#(
    parameter kz_cluster_cfg_t MEM_CFG = KZ_DEFAULT_CFG
) (
    input logic                                                                 clk_i,
    input logic                                                                 rst_ni,
    input kz_sys_req_t      [KZ_NUM_MEMS-1:0]                                   sys_req_i,
    input logic             [KZ_NUM_MEMS-1:0][   KZ_DATA_W-1:0]                 sys_rdata_i,
    input logic             [KZ_NUM_MEMS-1:0]                                   lock_i,
    input kz_mem_req_t      [KZ_NUM_MEMS-1:0]                                   mem_req_i,
    input logic             [KZ_NUM_MEMS-1:0][  KZ_TDATA_W-1:0]                 mem_rdata_i,
    input kz_sys_req_t      [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1]                 sys_port_req_i,
    input logic             [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1][ KZ_DATA_W-1:0] sys_port_rdata_i,
    input kz_mem_port_req_t [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1]                 mem_port_req_i,
    input logic             [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1][KZ_TDATA_W-1:0] mem_port_rdata_i
);

  typedef logic [KZ_TDATA_W-1:0] word_t;

  // ---------------------------------------------------------------------------
  // Reset release window
  // ---------------------------------------------------------------------------
  // lock_o may stay high for a few cycles after rst_ni rises while the
  // release passes the internal synchronizer.
  localparam int unsigned ReleaseCycles = 8;

  // The power-up repair load then keeps every memory locked until the OTP
  // has been read, which depends on the OTP timing of the test.
  localparam int unsigned LoadCycles = 20_000;

  int unsigned since_reset;
  int unsigned reported;
  bit          loading;

  initial begin
    kz_func_state.present = 1'b1;
    since_reset           = 0;
    reported              = 0;
    loading               = 1'b1;
  end

  function automatic word_t low_bits(input int unsigned count);
    return ~({KZ_TDATA_W{1'b1}} << count);
  endfunction

  function automatic void report(input string message);
    reported++;
    if (reported <= 20) tb_top.error({"func monitor: ", message});
    else tb_top.errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Functional mode
  // ---------------------------------------------------------------------------
  // Bits the memory has must follow the request exactly. Data and mask bits
  // between W and 72 may be passed on or driven 0, and spare-column bits
  // must be 0. Port 0 of a ROM cannot write, so its WE, write data and mask
  // are 0 whatever the request holds.
  function automatic void check_transparent(input int unsigned mem);
    kz_sys_req_t                 sys;
    kz_mem_req_t                 pins;
    word_t                       data_bits;
    word_t                       free_bits;
    word_t                       sys_wdata;
    word_t                       sys_wmask;
    logic        [KZ_ADDR_W-1:0] addr_bits;
    sys       = sys_req_i[mem];
    pins      = mem_req_i[mem];
    data_bits = low_bits(MEM_CFG[mem].width);
    free_bits = low_bits(KZ_DATA_W) & ~data_bits;
    sys_wdata = word_t'(sys.wdata);
    sys_wmask = word_t'(sys.wmask);
    addr_bits = KZ_ADDR_W'((1 << MEM_CFG[mem].depth_log2) - 1);
    if (!kz_port_writes(MEM_CFG[mem], 0)) begin
      sys.we    = 1'b0;
      sys_wdata = '0;
      sys_wmask = '0;
      free_bits = '0;
    end

    if (pins.ce !== sys.ce || pins.we !== sys.we || pins.spare_row !== 1'b0 || pins.raw !== 1'b0) begin
      report($sformatf(
             "mem %0d control ce=%b we=%b spare_row=%b raw=%b, system ce=%b we=%b",
             mem,
             pins.ce,
             pins.we,
             pins.spare_row,
             pins.raw,
             sys.ce,
             sys.we
             ));
    end
    if ((pins.addr & addr_bits) !== (sys.addr & addr_bits) ||
        ((pins.addr & ~addr_bits) !== '0 && pins.addr !== sys.addr)) begin
      report($sformatf("mem %0d addr 0x%0h, system 0x%0h", mem, pins.addr, sys.addr));
    end
    if ((pins.wdata & data_bits) !== (sys_wdata & data_bits) ||
        ((pins.wdata & free_bits) !== '0 && (pins.wdata & free_bits) !== (sys_wdata & free_bits)) ||
        (pins.wdata & ~low_bits(
            KZ_DATA_W
        )) !== '0) begin
      report($sformatf("mem %0d wdata 0x%0h, system 0x%0h", mem, pins.wdata, sys.wdata));
    end
    if ((pins.wmask & data_bits) !== (sys_wmask & data_bits) ||
        ((pins.wmask & free_bits) !== '0 && (pins.wmask & free_bits) !== (sys_wmask & free_bits)) ||
        (pins.wmask & ~low_bits(
            KZ_DATA_W
        )) !== '0) begin
      report($sformatf("mem %0d wmask 0x%0h, system 0x%0h", mem, pins.wmask, sys.wmask));
    end
    if (!kz_port_reads(MEM_CFG[mem], 0)) begin
      if (sys_rdata_i[mem] !== '0) begin
        report($sformatf("mem %0d sys_rdata 0x%0h of a port that cannot read", mem, sys_rdata_i[mem]
               ));
      end
    end else if (sys_rdata_i[mem] !== KZ_DATA_W'(mem_rdata_i[mem] & data_bits)) begin
      report($sformatf(
             "mem %0d sys_rdata 0x%0h, memory 0x%0h", mem, sys_rdata_i[mem], mem_rdata_i[mem]));
    end
  endfunction

  // Ports 1 to 3 in functional mode. A port that cannot write has WE, write
  // data and mask at 0, and one that cannot read returns 0.
  function automatic void check_port_transparent(input int unsigned mem, input int unsigned port);
    kz_sys_req_t                      sys;
    kz_mem_port_req_t                 pins;
    word_t                            data_bits;
    word_t                            free_bits;
    word_t                            sys_wdata;
    word_t                            sys_wmask;
    logic             [KZ_ADDR_W-1:0] addr_bits;
    bit                               writes;
    sys       = sys_port_req_i[mem][port];
    pins      = mem_port_req_i[mem][port];
    data_bits = low_bits(MEM_CFG[mem].width);
    free_bits = low_bits(KZ_DATA_W) & ~data_bits;
    sys_wdata = word_t'(sys.wdata);
    sys_wmask = word_t'(sys.wmask);
    addr_bits = KZ_ADDR_W'((1 << MEM_CFG[mem].depth_log2) - 1);
    writes    = kz_port_writes(MEM_CFG[mem], port);

    if (pins.ce !== sys.ce || pins.we !== (writes ? sys.we : 1'b0) || pins.spare_row !== 1'b0) begin
      report($sformatf(
             "mem %0d port %0d control ce=%b we=%b spare_row=%b, system ce=%b we=%b",
             mem,
             port,
             pins.ce,
             pins.we,
             pins.spare_row,
             sys.ce,
             sys.we
             ));
    end
    if ((pins.addr & addr_bits) !== (sys.addr & addr_bits) ||
        ((pins.addr & ~addr_bits) !== '0 && pins.addr !== sys.addr)) begin
      report($sformatf("mem %0d port %0d addr 0x%0h, system 0x%0h", mem, port, pins.addr, sys.addr
             ));
    end
    if (!writes) begin
      if (pins.wdata !== '0 || pins.wmask !== '0) begin
        report($sformatf(
               "mem %0d port %0d wdata 0x%0h wmask 0x%0h on a port that cannot write",
               mem,
               port,
               pins.wdata,
               pins.wmask
               ));
      end
    end else begin
      if ((pins.wdata & data_bits) !== (sys_wdata & data_bits) ||
          ((pins.wdata & free_bits) !== '0 && (pins.wdata & free_bits) !== (sys_wdata & free_bits)) ||
          (pins.wdata & ~low_bits(
              KZ_DATA_W
          )) !== '0) begin
        report($sformatf(
               "mem %0d port %0d wdata 0x%0h, system 0x%0h", mem, port, pins.wdata, sys.wdata));
      end
      if ((pins.wmask & data_bits) !== (sys_wmask & data_bits) ||
          ((pins.wmask & free_bits) !== '0 && (pins.wmask & free_bits) !== (sys_wmask & free_bits)) ||
          (pins.wmask & ~low_bits(
              KZ_DATA_W
          )) !== '0) begin
        report($sformatf(
               "mem %0d port %0d wmask 0x%0h, system 0x%0h", mem, port, pins.wmask, sys.wmask));
      end
    end
    if (!kz_port_reads(MEM_CFG[mem], port)) begin
      if (sys_port_rdata_i[mem][port] !== '0) begin
        report($sformatf(
               "mem %0d port %0d sys_rdata 0x%0h of a port that cannot read",
               mem,
               port,
               sys_port_rdata_i[mem][port]
               ));
      end
    end else if (sys_port_rdata_i[mem][port] !== KZ_DATA_W'(mem_port_rdata_i[mem][port] & data_bits)) begin
      report($sformatf(
             "mem %0d port %0d sys_rdata 0x%0h, memory 0x%0h",
             mem,
             port,
             sys_port_rdata_i[mem][port],
             mem_port_rdata_i[mem][port]
             ));
    end
  endfunction

  // Ports the memory lacks are driven 0 in every mode
  function automatic void check_missing_ports(input int unsigned mem);
    for (int unsigned port = kz_port_count(MEM_CFG[mem]); port < KZ_PORTS_MAX; port++) begin
      if (mem_port_req_i[mem][port] !== '0 || sys_port_rdata_i[mem][port] !== '0) begin
        report($sformatf(
               "mem %0d port %0d, which the memory lacks, drives pins 0x%0h sys_rdata 0x%0h",
               mem,
               port,
               mem_port_req_i[mem][port],
               sys_port_rdata_i[mem][port]
               ));
      end
    end
  endfunction

  // Locked: every port quiet on both sides
  function automatic void check_ports_locked(input int unsigned mem);
    for (int unsigned port = 1; port < kz_port_count(MEM_CFG[mem]); port++) begin
      if (sys_port_rdata_i[mem][port] !== '0 && !kz_ref_external_test) begin
        report(
            $sformatf(
            "mem %0d port %0d locked with sys_rdata 0x%0h", mem, port, sys_port_rdata_i[mem][port]
            ));
      end
      if ((mem_port_req_i[mem][port].ce !== 1'b0 || mem_port_req_i[mem][port].we !== 1'b0) &&
          !kz_func_state.run_mask[mem]) begin
        report($sformatf(
               "mem %0d port %0d locked with ce=%b we=%b outside a run",
               mem,
               port,
               mem_port_req_i[mem][port].ce,
               mem_port_req_i[mem][port].we
               ));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sampling
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) since_reset = 0;
    else if (since_reset < LoadCycles) since_reset++;
    if (rst_ni !== 1'b1) loading = 1'b1;
    else if (lock_i === '0) loading = 1'b0;

    // The external-test modes drive the pins from the boundary register
    if (rst_ni === 1'b1 && !kz_func_state.serial) begin
      for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
        check_missing_ports(mem);
        if (lock_i[mem] === 1'b0) begin
          check_transparent(mem);
          for (int unsigned port = 1; port < kz_port_count(MEM_CFG[mem]); port++) begin
            check_port_transparent(mem, port);
          end
          if (kz_func_state.owned_known && kz_func_state.owned[mem]) begin
            report($sformatf("mem %0d owned but lock_o low", mem));
          end
        end else if (lock_i[mem] === 1'b1) begin
          if (sys_rdata_i[mem] !== '0 && !kz_ref_external_test) begin
            report($sformatf("mem %0d locked with sys_rdata 0x%0h", mem, sys_rdata_i[mem]));
          end
          if ((mem_req_i[mem].ce !== 1'b0 || mem_req_i[mem].we !== 1'b0) &&
              !kz_func_state.run_mask[mem]) begin
            report($sformatf(
                   "mem %0d locked with ce=%b we=%b outside a run",
                   mem,
                   mem_req_i[mem].ce,
                   mem_req_i[mem].we
                   ));
          end
          check_ports_locked(mem);
          if (kz_func_state.owned_known && !kz_func_state.owned[mem] && since_reset >= ReleaseCycles &&
              !(loading && since_reset < LoadCycles)) begin
            report($sformatf("mem %0d not owned but lock_o high", mem));
          end
        end else begin
          report($sformatf("mem %0d lock_o=%b", mem, lock_i[mem]));
        end
      end
    end
  end

endmodule
