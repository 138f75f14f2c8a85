// =============================================================================
// kz_sys_driver.sv : system-side memory requests and random traffic
// =============================================================================

module kz_sys_driver
  import kz_pkg::*;
  import kz_tb_pkg::*;
#(
    parameter kz_cluster_cfg_t MEM_CFG = KZ_DEFAULT_CFG
) (
    input  logic                                                           clk_i,
    output kz_sys_req_t [KZ_NUM_MEMS-1:0]                                  req_o,
    input  logic        [KZ_NUM_MEMS-1:0][   KZ_DATA_W-1:0]                rdata_i,
    output kz_sys_req_t [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1]                port_req_o,
    input  logic        [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1][KZ_DATA_W-1:0] port_rdata_i,
    input  logic        [KZ_NUM_MEMS-1:0]                                  lock_i,
    output int unsigned                                                    error_count_o
);


  typedef logic [KZ_DATA_W-1:0] data_t;

  // Written bits per memory, for the random-traffic read check
  typedef struct {
    data_t value;
    data_t known;
  } shadow_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  kz_sys_req_t [KZ_NUM_MEMS-1:0] requests;
  kz_sys_req_t [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:1] port_requests;
  shadow_t          shadow      [KZ_NUM_MEMS][int unsigned];
  bit               random_on   [KZ_NUM_MEMS];
  int unsigned      random_busy [KZ_NUM_MEMS];
  int unsigned      random_reads[KZ_NUM_MEMS];
  int unsigned      errors;
  int unsigned      percent_active;

  assign error_count_o = errors;

  // The processes below write requests and then trigger requests_changed,
  // never req_o itself. Design logic that reads a variable written by a
  // delayed process is evaluated again on every simulator event, and this
  // copy keeps the memory slots out of that.
  event requests_changed;

  always @(requests_changed) begin
    req_o      = requests;
    port_req_o = port_requests;
  end

  initial begin
    requests       = '0;
    port_requests  = '0;
    ->requests_changed;
    errors         = 0;
    percent_active = 60;
    foreach (random_on[i]) begin
      random_on[i]    = 1'b0;
      random_busy[i]  = 0;
      random_reads[i] = 0;
    end
  end

  function automatic int unsigned depth(input int unsigned mem);
    return 1 << MEM_CFG[mem].depth_log2;
  endfunction

  function automatic data_t data_mask(input int unsigned mem);
    return (data_t'(1) << MEM_CFG[mem].width) - data_t'(1);
  endfunction

  function automatic data_t random_data();
    return data_t'({$urandom(), $urandom(), $urandom()});
  endfunction

  function automatic int unsigned ports(input int unsigned mem);
    return kz_port_count(MEM_CFG[mem]);
  endfunction

  function automatic data_t read_data(input int unsigned mem, input int unsigned port);
    return (port == 0) ? rdata_i[mem] : port_rdata_i[mem][port];
  endfunction

  function automatic void set_request(input int unsigned mem, input int unsigned port,
                                      input kz_sys_req_t request);
    if (port == 0) requests[mem] = request;
    else port_requests[mem][port] = request;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed access
  // ---------------------------------------------------------------------------
  // Requests are driven on the falling clk_i edge and sampled by the memory
  // on the next rising edge.
  task automatic sys_write(input int unsigned mem, input int unsigned addr, input data_t data,
                           input data_t mask = '1);
    @(negedge clk_i);
    requests[mem].ce    = 1'b1;
    requests[mem].we    = 1'b1;
    requests[mem].addr  = KZ_ADDR_W'(addr);
    requests[mem].wdata = data;
    requests[mem].wmask = mask;
    ->requests_changed;
    @(negedge clk_i);
    requests[mem] = '0;
    ->requests_changed;
  endtask

  // A register file cannot read through port 0, so its first read-only port
  // reads instead
  task automatic sys_read(input int unsigned mem, input int unsigned addr, output data_t data);
    if (!kz_port_reads(MEM_CFG[mem], 0)) begin
      sys_port_read(mem, int'(MEM_CFG[mem].w_ports), addr, data);
      return;
    end
    @(negedge clk_i);
    requests[mem].ce    = 1'b1;
    requests[mem].we    = 1'b0;
    requests[mem].addr  = KZ_ADDR_W'(addr);
    requests[mem].wdata = '0;
    requests[mem].wmask = '0;
    ->requests_changed;
    @(negedge clk_i);
    requests[mem] = '0;
    ->requests_changed;
    repeat (int'(MEM_CFG[mem].read_latency) - 1) @(negedge clk_i);
    data = rdata_i[mem];
  endtask

  // The same through any port, port 0 included
  task automatic sys_port_write(input int unsigned mem, input int unsigned port,
                                input int unsigned addr, input data_t data, input data_t mask = '1);
    kz_sys_req_t request;
    @(negedge clk_i);
    request       = '0;
    request.ce    = 1'b1;
    request.we    = 1'b1;
    request.addr  = KZ_ADDR_W'(addr);
    request.wdata = data;
    request.wmask = mask;
    set_request(mem, port, request);
    ->requests_changed;
    @(negedge clk_i);
    set_request(mem, port, '0);
    ->requests_changed;
  endtask

  task automatic sys_port_read(input int unsigned mem, input int unsigned port,
                               input int unsigned addr, output data_t data);
    kz_sys_req_t request;
    @(negedge clk_i);
    request      = '0;
    request.ce   = 1'b1;
    request.addr = KZ_ADDR_W'(addr);
    set_request(mem, port, request);
    ->requests_changed;
    @(negedge clk_i);
    set_request(mem, port, '0);
    ->requests_changed;
    repeat (int'(MEM_CFG[mem].read_latency) - 1) @(negedge clk_i);
    data = read_data(mem, port);
  endtask

  // One request on every port in the same cycle, for the first cycle after
  // a reset. Read data comes back in data[port], 0 for a write.
  task automatic sys_all_ports(input int unsigned mem, input kz_sys_req_t request[KZ_PORTS_MAX],
                               output data_t data[KZ_PORTS_MAX]);
    @(negedge clk_i);
    for (int unsigned port = 0; port < KZ_PORTS_MAX; port++) set_request(mem, port, request[port]);
    ->requests_changed;
    @(negedge clk_i);
    for (int unsigned port = 0; port < KZ_PORTS_MAX; port++) set_request(mem, port, '0);
    ->requests_changed;
    repeat (int'(MEM_CFG[mem].read_latency) - 1) @(negedge clk_i);
    for (int unsigned port = 0; port < KZ_PORTS_MAX; port++) begin
      data[port] = (request[port].ce && !request[port].we) ? read_data(mem, port) : '0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  // Reads are checked against written bits only, and only when lock_o stayed
  // low from the request to the data. A locked memory must return 0.
  // The expected bits are taken when the read is issued, because a write to
  // the same address can be issued before the read data is sampled.
  task automatic random_check(input int unsigned mem, input int unsigned port,
                              input int unsigned addr, input bit locked_at_request,
                              input shadow_t expected);
    data_t data;
    bit    lock_seen;
    lock_seen = locked_at_request;
    repeat (int'(MEM_CFG[mem].read_latency)) begin
      @(negedge clk_i);
      lock_seen |= lock_i[mem];
    end
    data = read_data(mem, port);
    if (locked_at_request && lock_i[mem]) begin
      if (data != '0) begin
        $display("%t ERROR sys %0d port %0d: locked read returned 0x%0h", $realtime, mem, port,
                 data);
        errors++;
      end
    end else if (!lock_seen) begin
      if (((data ^ expected.value) & expected.known) != '0 || (data & ~data_mask(mem)) != '0) begin
        $display("%t ERROR sys %0d port %0d: read 0x%0h gave 0x%0h, expected 0x%0h on bits 0x%0h",
                 $realtime, mem, port, addr, data, expected.value, expected.known);
        errors++;
      end
    end
    random_reads[mem]++;
    random_busy[mem]--;
  endtask

  // Port 0 draws as a single-port memory always has. The other ports of a
  // multi-port memory follow in the same cycle, and a port whose address
  // meets a write of another port, or that would write a word another port
  // uses, stays idle for the cycle, because the macro leaves such a word
  // undefined.
  task automatic random_traffic(input int unsigned mem);
    while (random_on[mem]) begin
      int unsigned used_addr [$];
      bit          used_write[$];
      @(negedge clk_i);
      requests[mem]      = '0;
      port_requests[mem] = '0;
      ->requests_changed;
      if (!random_on[mem]) break;
      for (int unsigned port = 0; port < ports(mem); port++) begin
        if ($urandom_range(99) < percent_active) begin
          int unsigned addr;
          bit          write;
          bit          locked;
          bit          clash;
          data_t       data;
          data_t       mask;
          kz_sys_req_t request;
          addr   = $urandom_range(depth(mem) - 1);
          write  = 1'($urandom_range(1));
          locked = lock_i[mem];
          data   = random_data() & data_mask(mem);
          mask   = ($urandom_range(3) == 0) ? (random_data() & data_mask(mem)) : data_mask(mem);
          if (!kz_port_reads(MEM_CFG[mem], port)) write = 1'b1;
          if (!kz_port_writes(MEM_CFG[mem], port)) write = 1'b0;
          clash = 1'b0;
          foreach (used_addr[u]) begin
            if (used_addr[u] == addr && (write || used_write[u])) clash = 1'b1;
          end
          if (clash) continue;
          used_addr.push_back(addr);
          used_write.push_back(write);
          request       = '0;
          request.ce    = 1'b1;
          request.we    = write;
          request.addr  = KZ_ADDR_W'(addr);
          request.wdata = data;
          request.wmask = write ? mask : '0;
          set_request(mem, port, request);
          ->requests_changed;
          if (write && !locked) begin
            shadow_t entry;
            entry = shadow[mem].exists(addr) ? shadow[mem][addr] : '{value: '0, known: '0};
            entry.value = (entry.value & ~mask) | (data & mask);
            entry.known |= mask;
            shadow[mem][addr] = entry;
          end else if (!write) begin
            shadow_t     expected;
            int unsigned read_port;
            expected  = shadow[mem].exists(addr) ? shadow[mem][addr] : '{value: '0, known: '0};
            read_port = port;
            random_busy[mem]++;
            fork
              random_check(mem, read_port, addr, locked, expected);
            join_none
          end
        end
      end
    end
  endtask

  // One traffic process per memory, started here and not forked from a loop,
  // because the simulator shares a loop variable between forked processes.
  for (genvar mem = 0; mem < KZ_NUM_MEMS; mem++) begin : g_random
    initial begin
      @(negedge clk_i);
      forever begin
        wait (random_on[mem]);
        random_traffic(mem);
      end
    end
  end

  function automatic void start_random(input logic [KZ_NUM_MEMS-1:0] mask);
    foreach (random_on[mem]) begin
      if (mask[mem]) random_on[mem] = 1'b1;
    end
  endfunction

  // Stops at the next falling edge and waits for reads in flight
  task automatic stop_random();
    foreach (random_on[mem]) random_on[mem] = 1'b0;
    @(negedge clk_i);
    requests      = '0;
    port_requests = '0;
    ->requests_changed;
    foreach (random_busy[mem]) wait (random_busy[mem] == 0);
  endtask

  // Written bits go stale when a test writes the memory behind the system
  function automatic void forget(input int unsigned mem);
    shadow[mem].delete();
  endfunction

endmodule
