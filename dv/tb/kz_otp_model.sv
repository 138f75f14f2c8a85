// =============================================================================
// kz_otp_model.sv : behavioural 256 x 32 one-time-programmable array
// =============================================================================

module kz_otp_model
  import kz_pkg::*;
#(
    parameter int unsigned WORDS = 1 << KZ_OTP_ADDR_W
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            rd_i,
    input  logic                            pgm_i,
    input  logic        [KZ_OTP_ADDR_W-1:0] addr_i,
    input  logic        [KZ_OTP_DATA_W-1:0] wdata_i,
    output logic        [KZ_OTP_DATA_W-1:0] rdata_o,
    output logic                            busy_o,
    output int unsigned                     error_count_o
);


  typedef logic [KZ_OTP_DATA_W-1:0] word_t;

  // One accepted request, with the edge that took it
  typedef struct {
    longint unsigned cycle;
    bit              burn;
    int unsigned     addr;
    word_t           data;
  } access_t;

  // ---------------------------------------------------------------------------
  // Timing, in clk_i cycles of busy
  // ---------------------------------------------------------------------------
  int unsigned     read_cycles;
  int unsigned     program_cycles;
  int unsigned     power_on_cycles;

  // ---------------------------------------------------------------------------
  // Array and faults
  // ---------------------------------------------------------------------------
  word_t           cells      [WORDS];
  word_t           stuck_blank[WORDS];

  // ---------------------------------------------------------------------------
  // Operation in flight
  // ---------------------------------------------------------------------------
  bit              active;
  bit              active_burn;
  int unsigned     active_addr;
  word_t           active_data;
  int unsigned     remaining;
  bit              busy_before;
  word_t           read_data;

  // ---------------------------------------------------------------------------
  // Log and counters
  // ---------------------------------------------------------------------------
  access_t         log[$];
  longint unsigned cycle;
  int unsigned     reads;
  int unsigned     programs;
  int unsigned     errors;
  int unsigned     reported;

  assign error_count_o = errors;

  function automatic void error(input string message);
    errors++;
    reported++;
    if (reported <= 20) $display("%t ERROR otp: %s", $realtime, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Set-up from the tests
  // ---------------------------------------------------------------------------
  function automatic void blank_all();
    foreach (cells[i]) cells[i] = '0;
  endfunction

  function automatic void clear_faults();
    foreach (stuck_blank[i]) stuck_blank[i] = '0;
  endfunction

  function automatic void preload(input int unsigned addr, input word_t data);
    cells[addr] = data;
  endfunction

  function automatic word_t peek(input int unsigned addr);
    return cells[addr];
  endfunction

  // The bit never programs and keeps reading 0
  function automatic void add_stuck_blank(input int unsigned addr, input int unsigned bit_idx);
    stuck_blank[addr][bit_idx] = 1'b1;
  endfunction

  function automatic void set_timing(input int unsigned read_busy, input int unsigned program_busy,
                                     input int unsigned power_on_busy);
    read_cycles     = read_busy;
    program_cycles  = program_busy;
    power_on_cycles = power_on_busy;
  endfunction

  function automatic void clear_log();
    log.delete();
    reads    = 0;
    programs = 0;
  endfunction

  // Busy for power_on_cycles from the next edge, as after a supply ramp
  function automatic void power_on();
    active    = 1'b0;
    remaining = power_on_cycles;
  endfunction

  initial begin
    read_cycles     = 1;
    program_cycles  = 8;
    power_on_cycles = 4;
    cycle           = 0;
    errors          = 0;
    reported        = 0;
    read_data       = '0;
    rdata_o         = '0;
    busy_before     = 1'b1;
    blank_all();
    clear_faults();
    clear_log();
    power_on();
    busy_o = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  function automatic void accept(input bit burn);
    access_t     entry;
    int unsigned addr;
    addr = int'(addr_i);
    if ($isunknown(addr_i)) begin
      error("request with an unknown address");
      return;
    end
    if (burn && $isunknown(wdata_i)) begin
      error($sformatf("program of word %0d with unknown data", addr));
      return;
    end
    if (burn && (cells[addr] & ~wdata_i) != '0) begin
      error($sformatf(
            "program of word %0d with 0x%08h would clear bits of 0x%08h", addr, wdata_i, cells[addr]
            ));
    end
    entry.cycle = cycle;
    entry.burn  = burn;
    entry.addr  = addr;
    entry.data  = burn ? wdata_i : cells[addr];
    log.push_back(entry);
    active      = 1'b1;
    active_burn = burn;
    active_addr = addr;
    active_data = burn ? (cells[addr] | (wdata_i & ~stuck_blank[addr])) : '0;
    remaining   = burn ? program_cycles : read_cycles;
    if (burn) programs++;
    else reads++;
  endfunction

  // Read data is only defined from the end of a read to the next request, so
  // it carries noise in between to catch a block that samples it early.
  always @(posedge clk_i) begin
    cycle++;
    read_data = rdata_o;

    if (rst_ni === 1'b1 && ($isunknown(rd_i) || $isunknown(pgm_i))) begin
      error($sformatf("rd=%b pgm=%b unknown", rd_i, pgm_i));
    end else if (rd_i === 1'b1 || pgm_i === 1'b1) begin
      if (rst_ni !== 1'b1) error("request while rst_ni is asserted");
      if (rd_i === 1'b1 && pgm_i === 1'b1) begin
        error("read and program in one cycle");
      end else if (busy_o || busy_before) begin
        error($sformatf(
              "%s of word %0d with busy high in this or the previous cycle",
              pgm_i ? "program" : "read",
              addr_i
              ));
      end else begin
        accept(pgm_i === 1'b1);
        read_data = word_t'({$urandom()});
      end
    end else if (remaining != 0) begin
      remaining--;
      if (remaining == 0 && active) begin
        if (active_burn) cells[active_addr] = active_data;
        else read_data = cells[active_addr];
        active = 1'b0;
      end
    end

    busy_before = busy_o;
    busy_o  <= remaining != 0;
    rdata_o <= read_data;
  end

endmodule
