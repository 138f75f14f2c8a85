// =============================================================================
// kz_apb_bfm.sv : APB3 master with random idle cycles
// =============================================================================

module kz_apb_bfm
  import kz_pkg::*;
(
    input  logic                     clk_i,
    output logic                     psel_o,
    output logic                     penable_o,
    output logic                     pwrite_o,
    output logic [KZ_APB_ADDR_W-1:0] paddr_o,
    output logic [             31:0] pwdata_o,
    input  logic [             31:0] prdata_i,
    input  logic                     pready_i,
    input  logic                     pslverr_i
);

  typedef logic [KZ_APB_ADDR_W-1:0] addr_t;

  typedef enum int unsigned {
    REQUEST_IDLE,
    REQUEST_READ,
    REQUEST_WRITE
  } request_kind_e;

  typedef struct packed {
    logic        psel;
    logic        penable;
    logic        pwrite;
    addr_t       paddr;
    logic [31:0] pwdata;
  } bus_t;

  // ---------------------------------------------------------------------------
  // Settings and results
  // ---------------------------------------------------------------------------
  // Idle cycles before each transfer are drawn from idle_min to idle_max
  int unsigned     idle_min;
  int unsigned     idle_max;

  int unsigned     errors;
  longint unsigned cycle;
  longint unsigned last_access_cycle;
  bit              checks_on;

  // ---------------------------------------------------------------------------
  // Pin copy
  // ---------------------------------------------------------------------------
  // The pins are copied from bus by an event, never written by a delayed
  // process, so that the slave logic is not evaluated on every simulator
  // event.
  bus_t bus;
  event bus_changed;

  always @(bus_changed) begin
    psel_o    = bus.psel;
    penable_o = bus.penable;
    pwrite_o  = bus.pwrite;
    paddr_o   = bus.paddr;
    pwdata_o  = bus.pwdata;
  end

  function automatic void drive();
    ->bus_changed;
  endfunction

  // Between transfers the address, direction and data lines carry noise, so
  // that a slave which ignores PSEL is caught.
  function automatic void drive_idle();
    bus.psel    = 1'b0;
    bus.penable = 1'b0;
    bus.pwrite  = 1'($urandom());
    bus.paddr   = addr_t'($urandom());
    bus.pwdata  = $urandom();
    drive();
  endfunction

  function automatic void error(input string message);
    $display("%t ERROR kz_apb_bfm: %s", $realtime, message);
    errors++;
  endfunction

  initial begin
    idle_min          = 0;
    idle_max          = 3;
    errors            = 0;
    cycle             = 0;
    last_access_cycle = 0;
    checks_on         = 1'b0;
    bus               = '0;
    drive();
    @(posedge clk_i);
    checks_on = 1'b1;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Access phase sampling
  // ---------------------------------------------------------------------------
  // The access phase is held until the rising edge where PREADY is high,
  // which ends the transfer. PRDATA and PSLVERR are taken on that edge,
  // before the slave's registers move.
  logic [31:0] sampled_rdata;
  logic        sampled_slverr;
  event        access_done;

  always @(posedge clk_i) begin
    if (psel_o && penable_o && pready_i === 1'b1) begin
      sampled_rdata     = prdata_i;
      sampled_slverr    = pslverr_i;
      last_access_cycle = cycle;
      ->access_done;
    end
  end

  // ---------------------------------------------------------------------------
  // Protocol checks
  // ---------------------------------------------------------------------------
  a_enable_needs_select :
  assert property (@(posedge clk_i) disable iff (!checks_on) penable_o |-> psel_o)
  else error("PENABLE without PSEL");

  a_setup_before_access :
  assert property (@(posedge clk_i) disable iff (!checks_on) psel_o && penable_o |-> $past(
      psel_o
  ) && (!$past(
      penable_o
  ) || $past(
      pready_i
  ) !== 1'b1))
  else error("access phase without a setup phase");

  a_access_follows_setup :
  assert property (@(posedge clk_i) disable iff (!checks_on)
                   psel_o && !penable_o |=> psel_o && penable_o)
  else error("setup phase not followed by an access phase");

  a_stable_control :
  assert property (@(posedge clk_i) disable iff (!checks_on) psel_o && penable_o |-> $stable(
      paddr_o
  ) && $stable(
      pwrite_o
  ))
  else error("PADDR or PWRITE changed in the access phase");

  a_stable_wdata :
  assert property (@(posedge clk_i) disable iff (!checks_on)
                   psel_o && penable_o && pwrite_o |-> $stable(
      pwdata_o
  ))
  else error("PWDATA changed in the access phase");

  // One wait state: PREADY is low in the first access cycle and high in the
  // second, also while the slave is in reset
  a_wait_first :
  assert property (@(posedge clk_i) disable iff (!checks_on) psel_o && penable_o && $past(
      psel_o && !penable_o
  ) |-> pready_i === 1'b0)
  else error($sformatf("PREADY=%b in the first access cycle", pready_i));

  a_ready_second :
  assert property (@(posedge clk_i) disable iff (!checks_on) psel_o && penable_o && $past(
      psel_o && penable_o
  ) |-> pready_i === 1'b1)
  else error($sformatf("PREADY=%b in the second access cycle", pready_i));

  a_response_known :
  assert property (@(posedge clk_i) disable iff (!checks_on) psel_o && penable_o |-> !$isunknown(
      pslverr_i
  ))
  else error("PSLVERR unknown in the access phase");

  a_rdata_known :
  assert property (@(posedge clk_i) disable iff (!checks_on)
                   psel_o && penable_o && !pwrite_o && pslverr_i === 1'b0 |->
                   !$isunknown(
      prdata_i
  ))
  else error($sformatf("PRDATA 0x%08h has unknown bits", prdata_i));

  a_ready_known :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(pready_i))
  else error("PREADY unknown");

  // ---------------------------------------------------------------------------
  // Transfer process
  // ---------------------------------------------------------------------------
  // Every transfer runs in this one process and the tasks below only post
  // requests to it, so that the transfer code is expanded once.
  request_kind_e request_kind;
  int unsigned   request_count;
  addr_t         request_addr;
  logic   [31:0] request_data;
  logic   [31:0] reply_data;
  logic          reply_slverr;
  bit            request_busy;
  realtime       fall_time;

  task automatic fall();
    @(negedge clk_i);
    fall_time = $realtime;
  endtask

  task automatic sync();
    if ($realtime != fall_time) fall();
  endtask

  initial begin
    int unsigned gap;
    request_busy = 1'b0;
    fall_time    = -1.0;
    forever begin
      wait (request_busy);
      sync();
      if (request_kind == REQUEST_IDLE) begin
        repeat (request_count) fall();
      end else begin
        gap = idle_min;
        if (idle_max > idle_min) gap += $urandom_range(idle_max - idle_min);
        repeat (gap) fall();

        // Setup phase
        bus.psel    = 1'b1;
        bus.penable = 1'b0;
        bus.pwrite  = request_kind == REQUEST_WRITE;
        bus.paddr   = request_addr;
        bus.pwdata  = (request_kind == REQUEST_WRITE) ? request_data : $urandom();
        drive();
        fall();

        // Access phase
        bus.penable = 1'b1;
        drive();
        @(access_done);
        reply_data   = sampled_rdata;
        reply_slverr = sampled_slverr;
        fall();
        drive_idle();
      end
      request_busy = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  // Tests may call from several processes at once, so each caller holds the
  // port from its request until it has read the reply.
  bit port_taken;

  initial port_taken = 1'b0;

  task automatic post(input request_kind_e kind);
    request_kind = kind;
    request_busy = 1'b1;
    wait (!request_busy);
  endtask

  task automatic write(input addr_t addr, input logic [31:0] data, output logic slverr);
    wait (!port_taken);
    port_taken   = 1'b1;
    request_addr = addr;
    request_data = data;
    post(REQUEST_WRITE);
    slverr     = reply_slverr;
    port_taken = 1'b0;
  endtask

  task automatic read(input addr_t addr, output logic [31:0] data, output logic slverr);
    wait (!port_taken);
    port_taken   = 1'b1;
    request_addr = addr;
    post(REQUEST_READ);
    data       = reply_data;
    slverr     = reply_slverr;
    port_taken = 1'b0;
  endtask

  task automatic idle(input int unsigned cycles);
    wait (!port_taken);
    port_taken    = 1'b1;
    request_count = cycles;
    post(REQUEST_IDLE);
    port_taken = 1'b0;
  endtask

  // Idle cycles before each following transfer
  function automatic void set_gap(input int unsigned minimum, input int unsigned maximum);
    idle_min = minimum;
    idle_max = maximum;
  endfunction

endmodule
