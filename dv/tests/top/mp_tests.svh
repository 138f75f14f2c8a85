// =============================================================================
// mp_tests.svh : multi-port memories, port passes and companion reads
// =============================================================================

`ifndef KZ_MP_TESTS_SVH
`define KZ_MP_TESTS_SVH

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int unsigned            MpFourPort     = 0;         // 2R2W, 64 x 8
localparam int unsigned            MpTwoPort      = 5;         // 2RW, 512 x 32
localparam int unsigned            MpTwoRead      = 6;         // 2R1W, 256 x 16
localparam int unsigned            MpRegFile      = 10;        // 1R1W, 1,024 x 8
localparam int unsigned            MpSinglePort   = 8;         // 1RW, 128 x 24
localparam logic [KZ_NUM_MEMS-1:0] MpKindsMask    = 16'h0461;  // the four multi-port memories
localparam logic [KZ_NUM_MEMS-1:0] MpPassOneMask  = 16'h0061;  // memories with a pass 1
localparam int unsigned            MpSessionGap   = 6;         // last op to first op of the next
localparam int unsigned            MpPeekSession  = 253;       // status bits up to session_count
localparam int unsigned            MpPollGap      = 20;        // WRCK cycles between polls
localparam int unsigned            MpReportLimit  = 10;
localparam int unsigned            MpRingWait     = 5;         // WRCK cycles, ring update to capture
localparam int unsigned            MpRingError    = 8;         // clk_i cycles, update to error bit
localparam int unsigned            MpAbortBound   = 40;        // clk_i cycles, arrival to run end
localparam int unsigned            MpCommandSkew  = 8;         // crossing spread of two commands
localparam int unsigned            MpTimeSlack    = 100;
localparam int unsigned            MpRandomRuns   = 6;
// verilog_format: on

// Write, read and companion port of each pass of the default multi-port
// kinds
typedef struct {
  int unsigned write_port;
  int unsigned read_port;
  int unsigned comp_port;
} mp_pass_t;

function automatic mp_pass_t mp_spec_pass(input int unsigned mem, input int unsigned pass);
  mp_pass_t ports;
  // verilog_format: off  Verible splits a case expression in braces or parentheses
  case ({mem[3:0], pass[1:0]})
    {4'(MpFourPort), 2'd0}: ports = '{0, 2, 3};
    {4'(MpFourPort), 2'd1}: ports = '{1, 3, 2};
    {4'(MpTwoPort), 2'd0}:  ports = '{0, 0, 1};
    {4'(MpTwoPort), 2'd1}:  ports = '{1, 1, 0};
    {4'(MpTwoRead), 2'd0}:  ports = '{0, 1, 2};
    {4'(MpTwoRead), 2'd1}:  ports = '{0, 2, 1};
    {4'(MpRegFile), 2'd0}:  ports = '{0, 1, 1};
    default:                ports = '{0, 0, 0};
  endcase
  // verilog_format: on
  return ports;
endfunction

// One pass per read-write port, or the larger of the write and read port
// counts of a register file
function automatic int unsigned mp_passes(input int unsigned mem);
  if (MEM_CFG[mem].rw_ports != 0) return int'(MEM_CFG[mem].rw_ports);
  return (MEM_CFG[mem].w_ports > MEM_CFG[mem].r_ports) ? int'(MEM_CFG[mem].w_ports) :
      int'(MEM_CFG[mem].r_ports);
endfunction

function automatic int unsigned mp_port_count(input int unsigned mem);
  return kz_port_count(MEM_CFG[mem]);
endfunction

// First port of a memory that can read, for read-back through the system
function automatic int unsigned mp_read_port(input int unsigned mem);
  for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
    if (kz_port_reads(MEM_CFG[mem], port)) return port;
  end
  return 0;
endfunction

// -----------------------------------------------------------------------------
// Pins of every port
// -----------------------------------------------------------------------------
function automatic kz_mem_port_req_t mp_pins(input int unsigned mem, input int unsigned port);
  kz_mem_port_req_t pins;
  if (port != 0) return mem_port_req[mem][port];
  pins.ce        = mem_req[mem].ce;
  pins.we        = mem_req[mem].we;
  pins.addr      = mem_req[mem].addr;
  pins.wdata     = mem_req[mem].wdata;
  pins.wmask     = mem_req[mem].wmask;
  pins.spare_row = mem_req[mem].spare_row;
  return pins;
endfunction

function automatic logic [KZ_DATA_W-1:0] mp_sys_rdata(input int unsigned mem,
                                                      input int unsigned port);
  if (port == 0) return sys_rdata[mem];
  return sys_port_rdata[mem][port];
endfunction

function automatic logic [KZ_TDATA_W-1:0] mp_mem_rdata(input int unsigned mem,
                                                       input int unsigned port);
  if (port == 0) return mem_rdata[mem];
  return mem_port_rdata[mem][port];
endfunction

// -----------------------------------------------------------------------------
// System requests of every port
// -----------------------------------------------------------------------------
task automatic mp_sys_write(input int unsigned mem, input int unsigned port,
                            input int unsigned addr, input logic [KZ_DATA_W-1:0] data);
  /* verilator no_inline_task */
  u_sys.sys_port_write(mem, port, addr, data);
endtask

task automatic mp_sys_read(input int unsigned mem, input int unsigned port, input int unsigned addr,
                           output logic [KZ_DATA_W-1:0] data);
  /* verilator no_inline_task */
  u_sys.sys_port_read(mem, port, addr, data);
endtask

// Reads through the first port that can read, which is not port 0 on a
// register file
task automatic mp_sys_readback(input int unsigned mem, input int unsigned addr,
                               output logic [KZ_DATA_W-1:0] data);
  /* verilator no_inline_task */
  mp_sys_read(mem, mp_read_port(mem), addr, data);
endtask

function automatic void mp_sys_hold(input int unsigned mem, input int unsigned port,
                                    input kz_sys_req_t request);
  if (port == 0) u_sys.requests[mem] = request;
  else u_sys.port_requests[mem][port] = request;
  ->u_sys.requests_changed;
endfunction

function automatic void mp_sys_drop();
  u_sys.requests      = '0;
  u_sys.port_requests = '0;
  ->u_sys.requests_changed;
endfunction

// -----------------------------------------------------------------------------
// Microcode through the WSP
// -----------------------------------------------------------------------------
// The data register is built here with every field set, so that an
// instruction write never carries a stray companion bit.
task automatic mp_ucode_write(input int unsigned addr, input logic [KZ_UCODE_W-1:0] data,
                              input bit companion = 1'b0);
  /* verilator no_inline_task */
  kz_ucode_dr_t word;
  word           = '0;
  word.write     = 1'b1;
  word.companion = companion;
  word.addr      = KZ_UCODE_ADDR_W'(addr);
  word.data      = data;
  u_wsp.post_scan(1'b1, KZ_WIR_UCODE, KZ_UCODE_DR_W, kz_scan_t'(word), 1'b1, 1'b1, 1'b0);
endtask

// Companion field, pol bit 0 for the even byte lanes and bit 1 for the odd
// ones
function automatic kz_comp_t mp_comp(input kz_comp_e kind, input bit even = 1'b0,
                                     input bit odd = 1'b0);
  kz_comp_t comp;
  comp.kind = kind;
  comp.pol  = (kind == KZ_COMP_NONE) ? 2'b00 : {odd, even};
  return comp;
endfunction

function automatic kz_comp_word_t mp_comp_word(input kz_comp_t comp0, input kz_comp_t comp1 = '0);
  kz_comp_word_t word;
  word    = '0;
  word[0] = comp0;
  word[1] = comp1;
  return word;
endfunction

// A program of instructions and companion words, loaded into the design
// and the march model
task automatic mp_load(input logic [31:0] insns[$], input kz_comp_word_t comps[$]);
  /* verilator no_inline_task */
  foreach (insns[i]) begin
    mp_ucode_write(i, insns[i]);
    march_model.load_ucode(i, insns[i]);
  end
  foreach (comps[i]) begin
    if (i >= insns.size() || comps[i] == '0) continue;
    mp_ucode_write(i, 32'(comps[i]), 1'b1);
    march_model.load_ucode_comp(i, comps[i]);
  end
endtask

// -----------------------------------------------------------------------------
// Pin watch
// -----------------------------------------------------------------------------
// Counts the accesses of every port and splits the run into the stretches
// of consecutive cycles with an access, which are its sessions when no fail
// freezes issue.
typedef struct {
  longint unsigned                          first;
  longint unsigned                          last;
  logic [KZ_NUM_MEMS-1:0]                   mask;
  logic [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:0] ports;
} mp_segment_t;

bit                     mp_watch;
logic [KZ_NUM_MEMS-1:0] mp_watch_mask;
int unsigned            mp_ce[KZ_NUM_MEMS][KZ_PORTS_MAX];
int unsigned            mp_writes[KZ_NUM_MEMS][KZ_PORTS_MAX];
longint unsigned        mp_first_ce[KZ_NUM_MEMS][KZ_PORTS_MAX];
longint unsigned        mp_last_ce[KZ_NUM_MEMS][KZ_PORTS_MAX];
mp_segment_t            mp_segments[$];
int unsigned            mp_pin_errors;

// Resumed issue after a gap, for the drain test
bit                     mp_gap_watch;
longint unsigned        mp_gap_last;
int unsigned            mp_gap_resumes;
int unsigned            mp_gap_write_resumes;

initial begin
  mp_watch      = 1'b0;
  mp_gap_watch  = 1'b0;
  mp_pin_errors = 0;
end

function automatic void mp_pin_error(input string message);
  mp_pin_errors++;
  if (mp_pin_errors <= MpReportLimit) error(message);
  else errors++;
endfunction

function automatic void mp_sample();
  bit          any;
  mp_segment_t segment;
  any = 1'b0;
  segment.mask  = '0;
  segment.ports = '0;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!mp_watch_mask[mem]) continue;
    for (int unsigned port = 0; port < KZ_PORTS_MAX; port++) begin
      kz_mem_port_req_t pins;
      pins = mp_pins(mem, port);
      if (port >= mp_port_count(mem)) begin
        if (pins !== '0)
          mp_pin_error($sformatf("mem %0d has no port %0d but drives it", mem, port));
        continue;
      end

      // Pins that a port lacks stay 0 in every cycle
      if (!kz_port_writes(
              MEM_CFG[mem], port
          ) && (pins.we !== 1'b0 || pins.wdata !== '0 || pins.wmask !== '0)) begin
        mp_pin_error($sformatf(
                     "mem %0d port %0d cannot write but drives we=%b wdata=0x%0h wmask=0x%0h",
                     mem,
                     port,
                     pins.we,
                     pins.wdata,
                     pins.wmask
                     ));
      end
      if (port != 0 && MEM_CFG[mem].spare_rows == 0 && pins.spare_row !== 1'b0) begin
        mp_pin_error($sformatf("mem %0d has no spare rows but port %0d drives spare_row", mem, port
                     ));
      end
      if (pins.ce !== 1'b1) continue;
      if (mp_ce[mem][port] == 0) mp_first_ce[mem][port] = clk_cycles;
      mp_last_ce[mem][port] = clk_cycles;
      mp_ce[mem][port]++;
      if (pins.we === 1'b1) mp_writes[mem][port]++;
      any                       = 1'b1;
      segment.mask[mem]         = 1'b1;
      segment.ports[mem][port]  = 1'b1;
    end
  end
  if (!any) return;
  if (mp_segments.size() == 0 || clk_cycles > mp_segments[mp_segments.size()-1].last + 1) begin
    segment.first = clk_cycles;
    segment.last  = clk_cycles;
    mp_segments.push_back(segment);
  end else begin
    segment.first = mp_segments[mp_segments.size()-1].first;
    segment.last  = clk_cycles;
    segment.mask |= mp_segments[mp_segments.size()-1].mask;
    segment.ports |= mp_segments[mp_segments.size()-1].ports;
    mp_segments[mp_segments.size()-1] = segment;
  end
endfunction

// A register file resumes after a freeze either at a read or at a write
// with its companion, which credit must hold as well
function automatic void mp_gap_sample();
  kz_mem_port_req_t write_pins;
  kz_mem_port_req_t read_pins;
  write_pins = mp_pins(MpRegFile, 0);
  read_pins  = mp_pins(MpRegFile, 1);
  if (write_pins.ce !== 1'b1 && read_pins.ce !== 1'b1) return;
  if (mp_gap_last != 0 && clk_cycles > mp_gap_last + 1) begin
    mp_gap_resumes++;
    if (write_pins.ce === 1'b1 && read_pins.ce === 1'b1) mp_gap_write_resumes++;
  end
  mp_gap_last = clk_cycles;
endfunction

always @(posedge clk_i) begin
  if (mp_watch) mp_sample();
  if (mp_gap_watch) mp_gap_sample();
end

function automatic void mp_watch_start(input logic [KZ_NUM_MEMS-1:0] mask);
  foreach (mp_ce[mem, port]) begin
    mp_ce[mem][port]       = 0;
    mp_writes[mem][port]   = 0;
    mp_first_ce[mem][port] = 0;
    mp_last_ce[mem][port]  = 0;
  end
  mp_segments.delete();
  mp_watch_mask = mask;
  mp_watch      = 1'b1;
endfunction

function automatic int unsigned mp_ce_total(input int unsigned mem);
  int unsigned total;
  total = 0;
  for (int unsigned port = 0; port < KZ_PORTS_MAX; port++) total += mp_ce[mem][port];
  return total;
endfunction

// Ports each memory uses in session s of the last model run, from the op
// numbers of its accesses. The programs of these tests have no pause.
function automatic logic [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:0] mp_model_ports(input int unsigned s);
  logic [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:0] ports;
  longint unsigned                          first_op;
  longint unsigned                          end_op;
  first_op = 0;
  for (int unsigned i = 0; i < s; i++) first_op += march_model.session_cycles[i];
  end_op = first_op + march_model.session_cycles[s];
  ports  = '0;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    foreach (march_model.accesses[mem][i]) begin
      if (march_model.accesses[mem][i].op >= first_op && march_model.accesses[mem][i].op < end_op)
        ports[mem][march_model.accesses[mem][i].port] = 1'b1;
    end
  end
  return ports;
endfunction

// Sessions at the pins against the last model run: memories, ports, length
// and the gap between sessions
function automatic void mp_check_segments(input string label);
  check(mp_segments.size() == march_model.sessions.size(), $sformatf(
        "%s: %0d sessions at the pins, the model plans %0d",
        label,
        mp_segments.size(),
        march_model.sessions.size()
        ));
  foreach (mp_segments[s]) begin
    logic [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:0] ports;
    if (s >= march_model.sessions.size()) break;
    ports = mp_model_ports(s);
    check(mp_segments[s].mask == march_model.sessions[s], $sformatf(
          "%s: session %0d ran memories 0x%04h at the pins, planned 0x%04h",
          label,
          s,
          mp_segments[s].mask,
          march_model.sessions[s]
          ));
    check(mp_segments[s].last - mp_segments[s].first + 1 == march_model.session_cycles[s],
          $sformatf(
          "%s: session %0d spans %0d cycles at the pins, expected %0d",
          label,
          s,
          mp_segments[s].last - mp_segments[s].first + 1,
          march_model.session_cycles[s]
          ));
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      check(mp_segments[s].ports[mem] == ports[mem], $sformatf(
            "%s: session %0d mem %0d used ports %04b, expected %04b",
            label,
            s,
            mem,
            mp_segments[s].ports[mem],
            ports[mem]
            ));
    end
    if (s > 0) begin
      check(mp_segments[s].first - mp_segments[s-1].last == MpSessionGap, $sformatf(
            "%s: session %0d starts %0d cycles after session %0d ends",
            label,
            s,
            mp_segments[s].first - mp_segments[s-1].last,
            s - 1
            ));
    end
  end
endfunction

// Ports of pass j of a memory, with the companion port when the run issues
// companions there
function automatic logic [KZ_PORTS_MAX-1:0] mp_spec_ports(
    input int unsigned mem, input int unsigned pass, input bit companions);
  logic [KZ_PORTS_MAX-1:0] ports;
  mp_pass_t                pass_ports;
  pass_ports                        = mp_spec_pass(mem, pass);
  ports                             = '0;
  ports[pass_ports.write_port]      = 1'b1;
  ports[pass_ports.read_port]       = 1'b1;
  if (companions) ports[pass_ports.comp_port] = 1'b1;
  return ports;
endfunction

// -----------------------------------------------------------------------------
// Runs
// -----------------------------------------------------------------------------
// Predicts, runs and checks one march as march_run does, and keeps the
// drained records
task automatic mp_run(input string label, input kz_setup_t setup, output kz_status_t status,
                      ref kz_record_t records[$]);
  /* verilator no_inline_task */
  records.delete();
  march_model.run(setup);
  kz_op_check.arm(march_model);
  mp_watch_start(setup.mem_mask);
  march_start(setup);
  march_finish(setup, records, status);
  mp_watch = 1'b0;
  march_check(label, status, records);
  $display("%t %s: run_cycles=%0d sessions=%0d fails=0x%04h records=%0d go=%b", $realtime, label,
           status.run_cycles, status.session_count, status.fail_mask, records.size(), status.go);
endtask

// A fault-free run, whose sessions are also checked at the pins
task automatic mp_clean_run(input string label, input kz_setup_t setup, output kz_status_t status);
  /* verilator no_inline_task */
  kz_record_t records[$];
  mp_run(label, setup, status, records);
  check(status.go && march_model.go, $sformatf(
        "%s: a fault-free run failed (%s)", label, kz_status_str(status)));
  mp_check_segments(label);
endtask

function automatic void mp_add_fault(input int unsigned mem, input kz_fault_t fault);
  kz_add_fault(mem, fault);
  march_model.add_fault(mem, fault);
endfunction

// Passes of each default kind
function automatic int unsigned mp_spec_passes(input int unsigned mem);
  if (mem == MpFourPort || mem == MpTwoPort || mem == MpTwoRead) return 2;
  return 1;
endfunction

// -----------------------------------------------------------------------------
// March C- and algorithm 6 on every kind
// -----------------------------------------------------------------------------
// A single-port memory runs beside the four kinds and never gets a companion
localparam logic [KZ_NUM_MEMS-1:0] MpKindsRunMask = MpKindsMask | (16'h1 << MpSinglePort);

// Under the default budget pass 0 of every memory is session 0 and pass 1
// of memories 0, 5 and 6 is session 1
function automatic void mp_check_passes(input string label, input bit companions);
  check(mp_segments.size() == 2, $sformatf(
        "%s: %0d sessions at the pins, the plan has two", label, mp_segments.size()));
  if (mp_segments.size() != 2) return;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!MpKindsMask[mem]) continue;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      logic [KZ_PORTS_MAX-1:0] expected;
      expected = (pass < mp_spec_passes(mem)) ? mp_spec_ports(mem, pass, companions) : '0;
      check(mp_segments[pass].ports[mem] == expected, $sformatf(
            "%s: pass %0d of mem %0d used ports %04b, the specification gives %04b",
            label,
            pass,
            mem,
            mp_segments[pass].ports[mem],
            expected
            ));
    end
    if (companions) begin
      check(march_model.companion_reads[mem] > 0, $sformatf(
            "%s: the model issues no companion on mem %0d", label, mem));
    end
  end
  check(mp_segments[0].ports[MpSinglePort] == 4'b0001 && !mp_segments[1].mask[MpSinglePort],
        $sformatf(
        "%s: the single-port memory used ports %04b and %04b",
        label,
        mp_segments[0].ports[MpSinglePort],
        mp_segments[1].ports[MpSinglePort]
        ));
  check(march_model.companion_reads[MpSinglePort] == 0, $sformatf(
        "%s: the model gives the single-port memory a companion", label));
endfunction

task automatic mp_cminus_kinds();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (MpKindsMask[mem]) begin
      check(kz_port_passes(MEM_CFG[mem]) == mp_spec_passes(mem), $sformatf(
            "mem %0d has %0d port passes, the specification gives %0d",
            mem,
            kz_port_passes(
                MEM_CFG[mem]
            ),
            mp_spec_passes(
                mem
            )
            ));
    end
  end
  for (int unsigned alg = 1; alg <= 6; alg += 5) begin
    for (int unsigned order = 0; order < 2; order++) begin
      string label;
      label       = $sformatf("alg %0d order %0d", alg, order);
      setup       = march_setup(MpKindsRunMask, alg, (alg == 1) ? 4'b0011 : 4'b1100);
      setup.order = kz_order_e'(order);
      mp_clean_run(label, setup, status);
      check(status.session_count == 2 && status.session == 1, $sformatf(
            "%s: session %0d of %0d, expected 1 of 2", label, status.session, status.session_count
            ));
      mp_check_passes(label, alg == 6);
    end
  end
  march_release();
endtask

// -----------------------------------------------------------------------------
// Companion reads over several backgrounds
// -----------------------------------------------------------------------------
// The RAM program writes the odd lanes to 0 in element 2, so element 3 reads
// even lanes 1 and odd lanes 0 through the read and through both companion
// kinds. It loops back to element 0, which has no companion.
function automatic void mp_lane_program(ref logic [31:0] insns[$], ref kz_comp_word_t comps[$]);
  insns = '{
      kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0),
      kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0, KZ_UOP_W1),
      kz_ref_elem(KZ_DIR_UP, KZ_UOP_R1, KZ_UOP_W0O),
      kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R10, KZ_UOP_W0),
      kz_ref_elem(KZ_DIR_ANY, KZ_UOP_R0),
      kz_ref_loop(0),
      kz_ref_end()
  };
  comps = '{
      '0,
      mp_comp_word(mp_comp(KZ_COMP_NEXT), mp_comp(KZ_COMP_NEXT)),
      mp_comp_word(mp_comp(KZ_COMP_NEXT, 1'b1, 1'b1), mp_comp(KZ_COMP_NEXT, 1'b1, 1'b1)),
      mp_comp_word(mp_comp(KZ_COMP_SAME, 1'b1, 1'b0), mp_comp(KZ_COMP_NEXT, 1'b1, 1'b0)),
      mp_comp_word(mp_comp(KZ_COMP_SAME)),
      '0,
      '0
  };
endfunction

task automatic mp_comp_backgrounds();
  /* verilator no_inline_task */
  kz_setup_t     setup;
  kz_status_t    status;
  logic   [31:0] insns[$];
  kz_comp_word_t comps[$];

  // Algorithm 6 on fault-free memories over every background
  for (int unsigned order = 0; order < 2; order++) begin
    setup       = march_setup(MpKindsRunMask, 6, 4'b1111);
    setup.order = kz_order_e'(order);
    mp_clean_run($sformatf("alg 6 order %0d", order), setup, status);
    mp_check_passes($sformatf("alg 6 order %0d", order), 1'b1);
  end

  // A RAM program with companions of both kinds and mixed lane values
  mp_lane_program(insns, comps);
  mp_load(insns, comps);
  for (int unsigned order = 0; order < 2; order++) begin
    setup            = march_setup(MpKindsRunMask, 0, 4'b0110);
    setup.order      = kz_order_e'(order);
    setup.companions = 1'b1;
    mp_clean_run($sformatf("lane program order %0d", order), setup, status);
    mp_check_passes($sformatf("lane program order %0d", order), 1'b1);
  end
  march_release();
endtask

// -----------------------------------------------------------------------------
// Faults of one port
// -----------------------------------------------------------------------------
// Every record of a memory with a port fault must come from the read port
// of the pass named, and from its session, which is the pass itself under
// the default budget
function automatic void mp_check_port_records(input string label, input kz_record_t records[$],
                                              input int unsigned mem, input int unsigned port,
                                              input int unsigned pass);
  int unsigned seen;
  seen = 0;
  foreach (records[i]) begin
    if (records[i].mem != KZ_MEM_IDX_W'(mem)) continue;
    seen++;
    check(
        records[i].port == KZ_PORT_W'(port) && !records[i].companion &&
          records[i].session == KZ_SESSION_W'(pass),
        $sformatf(
        "%s: mem %0d record %s, expected a read of port %0d in session %0d",
        label,
        mem,
        kz_record_str(
            records[i]
        ),
        port,
        pass
        ));
  end
  check(seen > 0, $sformatf("%s: no record of mem %0d", label, mem));
endfunction

// A stuck read-data bit on one read port of each kind. A stuck port fails
// nearly every read through it, so the runs that keep records stop on the
// first fail: its session and port show which pass finds the fault, and a
// first fail in pass 1 means that pass 0 found nothing.
task automatic mp_fault_data_out();
  /* verilator no_inline_task */
  int unsigned mems[4]  = '{MpTwoPort, MpTwoRead, MpFourPort, MpRegFile};
  int unsigned ports[4] = '{1, 2, 3, 1};
  int unsigned passes[4] = '{1, 1, 1, 0};
  kz_setup_t   setup;
  kz_status_t  status;
  kz_record_t  records[$];

  mp_add_fault(MpTwoPort, kz_data_out(1, 7, 1'b1));
  mp_add_fault(MpTwoRead, kz_data_out(2, 3, 1'b0));
  mp_add_fault(MpFourPort, kz_data_out(3, 5, 1'b1));
  mp_add_fault(MpRegFile, kz_data_out(1, 2, 1'b0));

  // Every fail counted, without records
  for (int unsigned alg = 1; alg <= 6; alg += 5) begin
    setup = march_setup(MpKindsMask, alg, 4'b0001, 1'b0);
    mp_run($sformatf("alg %0d go/no-go", alg), setup, status, records);
    check(status.fail_mask == MpKindsMask, $sformatf(
          "alg %0d go/no-go: fail_mask 0x%04h", alg, status.fail_mask));
  end

  foreach (mems[i]) begin
    string label;

    // March C- finds the fault only in the pass that reads through the port
    label           = $sformatf("march c- mem %0d", mems[i]);
    setup           = march_setup(KZ_NUM_MEMS'(1) << mems[i], 1, 4'b0001);
    setup.stop_mode = KZ_STOP_FIRST;
    mp_run(label, setup, status, records);
    mp_check_port_records(label, records, mems[i], ports[i], passes[i]);
    check(
        status.stopped && status.stop_point.port_pass == passes[i] && status.stop_point.comp ==
          KZ_COMP_NONE,
        $sformatf(
        "%s: stopped %b in port pass %0d", label, status.stopped, status.stop_point.port_pass));

    // Algorithm 6 finds it in pass 0 through the companion port
    if (passes[i] == 0) continue;
    label     = $sformatf("alg 6 mem %0d", mems[i]);
    setup.alg = 6;
    mp_run(label, setup, status, records);
    check(
        records.size() == 1 && records[0].companion && records[0].port == KZ_PORT_W'(ports[i]) &&
          records[0].session == '0 && status.stop_point.port_pass == 0,
        $sformatf(
        "%s: first fail %s", label, (records.size() > 0) ? kz_record_str(records[0]) : "missing"));
  end
  march_release();
endtask

// A decoder fault of one port moves the accesses of that port only. On a
// write port the pass's read port makes the failing read.
task automatic mp_fault_decoder();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  kz_record_t records[$];

  mp_add_fault(MpTwoPort, kz_port_decoder(1, 1'b0, 'h40, 'h41));
  mp_add_fault(MpTwoRead, kz_port_decoder(2, 1'b0, 'h10, 'h90));
  mp_add_fault(MpFourPort, kz_port_decoder(1, 1'b0, 'h05, 'h06));
  mp_add_fault(MpRegFile, kz_port_decoder(0, 1'b0, 'h20, 'h24));

  for (int unsigned order = 0; order < 2; order++) begin
    string label;
    label       = $sformatf("march c- order %0d", order);
    setup       = march_setup(MpKindsMask, 1, 4'b0001);
    setup.order = kz_order_e'(order);
    mp_run(label, setup, status, records);
    check(status.fail_mask == MpKindsMask, $sformatf("%s: fail_mask 0x%04h", label, status.fail_mask
          ));
    mp_check_port_records(label, records, MpTwoPort, 1, 1);
    mp_check_port_records(label, records, MpTwoRead, 2, 1);
    mp_check_port_records(label, records, MpFourPort, 3, 1);
    mp_check_port_records(label, records, MpRegFile, 1, 0);
  end
  march_release();
endtask

// -----------------------------------------------------------------------------
// Faults between ports
// -----------------------------------------------------------------------------
// The aggressor and the victim are words that an up element of fast-column
// order visits one after the other, so a next companion reads the victim
// in the cycle in which the op accesses the aggressor.
task automatic mp_fault_interport();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  kz_record_t records[$];
  int unsigned companions[KZ_NUM_MEMS];

  mp_add_fault(MpTwoPort, kz_write_read('h20, 'h21, 3));
  mp_add_fault(MpTwoRead, kz_read_read('h30, 'h31, 9));
  mp_add_fault(MpFourPort, kz_double_read(kz_cell(1'b0, 'h2A, 4)));
  mp_add_fault(MpRegFile, kz_write_read('h100, 'h101, 2));

  // Plain March C- never drives two ports of a memory in one cycle
  setup = march_setup(MpKindsMask, 1, 4'b0011);
  mp_run("march c-", setup, status, records);
  check(status.go && status.fail_mask == '0, $sformatf(
        "march c-: an inter-port fault failed without a second port (%s)", kz_status_str(status)));

  // Algorithm 6 finds all three classes
  setup.alg = 6;
  mp_run("alg 6", setup, status, records);
  check(status.fail_mask == MpKindsMask, $sformatf("alg 6: fail_mask 0x%04h", status.fail_mask));
  foreach (companions[mem]) companions[mem] = 0;
  foreach (records[i]) if (records[i].companion) companions[records[i].mem]++;
  check(companions[MpTwoPort] > 0 && companions[MpRegFile] > 0 && companions[MpTwoRead] > 0,
        "alg 6: a write-read or read-read fault failed without a companion record");

  // The other address order runs against the model
  setup.order = KZ_ORDER_FAST_ROW;
  mp_run("alg 6 fast row", setup, status, records);
  march_release();
endtask

// -----------------------------------------------------------------------------
// Both reads of one op fail
// -----------------------------------------------------------------------------
// A stuck cell at the same word of two memories fails the read and the same
// companion of element 5 on both, so four records of one op follow each
// other: memory 5 before memory 6, the read before its companion.
function automatic bit mp_same_op(input kz_record_t first, input kz_record_t second);
  return first.session == second.session && first.bg == second.bg &&
      first.elem == second.elem && first.op_idx == second.op_idx && first.uop == second.uop;
endfunction

task automatic mp_both_reads();
  /* verilator no_inline_task */
  localparam int unsigned Addr = 'h33;
  kz_setup_t  setup;
  kz_status_t status;
  kz_record_t records[$];
  int unsigned groups;

  mp_add_fault(MpTwoPort, kz_stuck_at(kz_cell(1'b0, Addr, 0), 1'b1));
  mp_add_fault(MpTwoRead, kz_stuck_at(kz_cell(1'b0, Addr, 0), 1'b1));
  setup = march_setup(KZ_NUM_MEMS'(1) << MpTwoPort | KZ_NUM_MEMS'(1) << MpTwoRead, 6, 4'b0001);
  mp_run("same word", setup, status, records);

  groups = 0;
  for (int unsigned i = 0; i + 3 < records.size(); i++) begin
    mp_pass_t ports[2];
    int unsigned pass;
    if (records[i].elem != 5 || records[i].addr != KZ_ADDR_W'(Addr)) continue;
    if (records[i].mem != MpTwoPort || records[i].companion) continue;
    groups++;
    pass     = int'(records[i].session);
    ports[0] = mp_spec_pass(MpTwoPort, pass);
    ports[1] = mp_spec_pass(MpTwoRead, pass);
    for (int unsigned k = 0; k < 4; k++) begin
      kz_record_t record;
      int unsigned mem;
      int unsigned port;
      record = records[i+k];
      mem    = (k < 2) ? MpTwoPort : MpTwoRead;
      port   = (k % 2 == 0) ? ports[k/2].read_port : ports[k/2].comp_port;
      check(mp_same_op(records[i], record
            ) && record.mem == KZ_MEM_IDX_W'(mem) && record.companion == (k % 2 == 1) &&
                record.port == KZ_PORT_W'(port) && record.addr == KZ_ADDR_W'(Addr) &&
                record.seq == records[i].seq + KZ_SEQ_W'(k),
            $sformatf(
            "same word: record %0d of the op is %s, expected mem %0d port %0d companion %0d",
            k,
            kz_record_str(
                record
            ),
            mem,
            port,
            k % 2
            ));
    end
  end
  check(groups == 2, $sformatf("same word: %0d ops with four records, expected one per pass", groups
        ));
  march_release();
endtask

// -----------------------------------------------------------------------------
// Register file with stuck cells, drained at the WRCK rate
// -----------------------------------------------------------------------------
// Bit 0 of 128 neighbouring words of the 1R1W register file is stuck at 1,
// so the reads that expect 0 fail together with the next companions beside
// the writes before them. Credit must hold a write with its companion while
// the FIFO is full.
localparam int unsigned MpDrainFirst = 'h100;
localparam int unsigned MpDrainWords = 128;

task automatic mp_rf_stuck_read_drain();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  kz_status_t      peek;
  kz_record_t      records[$];
  string           messages[$];
  int unsigned     companions;
  bit              gap;

  // A stuck read port failed every other read of the memory, which drained
  // for longer than the test timeout on a loaded machine. 128 words still
  // fill the FIFO twenty times: per word the R0 of elements 1, 3 and 5 and
  // the companions beside the W1 of elements 1 and 3.
  for (int unsigned addr = MpDrainFirst; addr < MpDrainFirst + MpDrainWords; addr++) begin
    mp_add_fault(MpRegFile, kz_stuck_at(kz_cell(1'b0, addr, 0), 1'b1));
  end
  setup = march_setup(KZ_NUM_MEMS'(1) << MpRegFile, 6, 4'b0001);
  march_model.run(setup);
  check(march_model.records.size() == 5 * MpDrainWords, $sformatf(
        "drain: the model gives %0d records, the stuck words %0d",
        march_model.records.size(),
        5 * MpDrainWords
        ));

  kz_op_check.arm(march_model);
  mp_watch_start(setup.mem_mask);
  mp_gap_last          = 0;
  mp_gap_resumes       = 0;
  mp_gap_write_resumes = 0;
  mp_gap_watch         = 1'b1;
  march_start(setup);

  // Drain as fast as the port allows while the run goes on
  u_wsp.idle(KZ_TB_STATUS_AGE + 2);
  forever begin
    int unsigned drained;
    drained = records.size();
    u_wsp.drain_records(records, KZ_FIFO_DEPTH);
    if (records.size() != drained) continue;
    u_wsp.peek_status(MarchPeekBits, peek);
    if (!peek.busy && peek.done && !peek.records_waiting) break;
  end
  march_drain(records);
  u_wsp.read_status(status);
  mp_gap_watch = 1'b0;
  mp_watch     = 1'b0;
  march_owned               = march_owned | setup.mem_mask;
  kz_func_state.run_mask    = '0;
  kz_func_state.owned       = march_owned;
  kz_func_state.owned_known = 1'b1;
  kz_op_check.disarm(messages);
  foreach (messages[i]) error(messages[i]);
  march_check("drain", status, records);

  // Every record once and in order
  for (int unsigned i = 1; i < records.size(); i++) begin
    if (records[i].seq != records[i-1].seq + 1'b1) begin
      error($sformatf("drain: sequence %0d follows %0d", records[i].seq, records[i-1].seq));
      break;
    end
  end

  // Only bit 0 of the read port fails, on primary reads and companions alike
  companions = 0;
  foreach (records[i]) begin
    if (records[i].port != KZ_PORT_W'(1) || records[i].syndrome != KZ_TDATA_W'(1)) begin
      error($sformatf(
            "drain: record %0d has port %0d syndrome 0x%0h", i, records[i].port, records[i].syndrome
            ));
      break;
    end
    if (records[i].companion) companions++;
  end
  check(companions == 2 * MpDrainWords && records.size() == 5 * MpDrainWords, $sformatf(
        "drain: %0d of %0d records are companions, expected %0d of %0d",
        companions,
        records.size(),
        2 * MpDrainWords,
        5 * MpDrainWords
        ));
  gap = status.frozen_cycles != '0;
  check(gap, "drain: issue never froze with the FIFO full");
  check(mp_gap_write_resumes > 0, $sformatf(
        "drain: issue resumed %0d times after a freeze, never at a write with its companion",
        mp_gap_resumes
        ));
  $display("%t drain: %0d records, frozen %0d cycles, %0d resumes of which %0d at a write",
           $realtime, records.size(), status.frozen_cycles, mp_gap_resumes, mp_gap_write_resumes);
  march_release();
endtask

// -----------------------------------------------------------------------------
// Stop on a companion fail
// -----------------------------------------------------------------------------
// A write-read fault of the two-port SRAM fails only companions, two in each
// pass, so the third fail is the first companion of pass 1
task automatic mp_stop_companion();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  kz_record_t records[$];
  mp_pass_t   pass_one;

  mp_add_fault(MpTwoPort, kz_write_read('h20, 'h21, 3));
  pass_one = mp_spec_pass(MpTwoPort, 1);

  setup            = march_setup(KZ_NUM_MEMS'(1) << MpTwoPort, 6, 4'b0001);
  setup.stop_mode  = KZ_STOP_NTH;
  setup.stop_count = 3;
  mp_run("stop on 3rd", setup, status, records);
  check(status.stopped && records.size() == 3, $sformatf(
        "stop on 3rd: stopped %b with %0d records", status.stopped, records.size()));
  if (records.size() == 3) begin
    check(
        records[2].companion && records[2].port == KZ_PORT_W'(pass_one.comp_port) &&
          records[2].session == 1 && records[2].elem == 1 && records[2].uop == KZ_UOP_W1,
        $sformatf("stop on 3rd: last record %s", kz_record_str(records[2])));
  end
  check(
      status.stop_point.port_pass == 1 && status.stop_point.comp == KZ_COMP_NEXT &&
        status.stop_point.session == 1,
      $sformatf(
      "stop on 3rd: stop_point session %0d pass %0d companion kind %0d",
      status.stop_point.session,
      status.stop_point.port_pass,
      status.stop_point.comp
      ));

  setup.stop_mode = KZ_STOP_FIRST;
  setup.record_en = 1'b0;
  mp_run("stop on first", setup, status, records);
  check(
      status.stopped && status.stop_point.port_pass == 0 &&
        status.stop_point.comp == KZ_COMP_NEXT && status.fail_count[MpTwoPort] == 1,
      $sformatf("stop on first: %s", kz_status_str(status)));
  march_release();
endtask

// -----------------------------------------------------------------------------
// Raw runs across port passes
// -----------------------------------------------------------------------------
// A stuck read-data bit of port 1 fails every read of pass 1 on one data
// bit, which the analyzer sees as a column. The solution is given once the
// last session of the memory has ended.
task automatic mp_raw_repair();
  /* verilator no_inline_task */
  localparam logic [KZ_NUM_MEMS-1:0] Mask = KZ_NUM_MEMS'(1) << MpTwoPort |
      KZ_NUM_MEMS'(1) << MpRegFile;
  kz_setup_t   setup;
  kz_status_t  status;
  kz_status_t  peek;
  kz_record_t  records[$];
  string       messages[$];
  bit          seen_pass_one;
  int unsigned polls;

  mp_add_fault(MpTwoPort, kz_data_out(1, 9, 1'b1));
  mp_add_fault(MpTwoPort, kz_stuck_at(kz_cell(1'b0, 'h123, 20), 1'b0));
  mp_add_fault(MpRegFile, kz_stuck_at(kz_cell(1'b0, 'h2F0, 4), 1'b1));

  // Spare rows first, so that the solutions can be used
  bira_run("spare region", bira_setup(Mask, 1'b1));

  // Main array, with solution_valid watched while pass 1 runs
  setup = bira_setup(Mask);
  march_model.run(setup);
  kz_op_check.arm(march_model);
  march_start(setup);
  seen_pass_one = 1'b0;
  polls         = 0;
  u_wsp.idle(KZ_TB_STATUS_AGE + 2);
  do begin
    u_wsp.peek_status(MpPeekSession, peek);
    polls++;
    if (peek.busy && peek.session == 1) begin
      seen_pass_one = 1'b1;
      check(!peek.solution_valid[MpTwoPort], $sformatf(
            "main array: solution of mem %0d valid while its pass 1 runs", MpTwoPort));
    end
    u_wsp.idle(MpPollGap);
  end while (peek.busy && polls < 100_000);
  check(seen_pass_one, "main array: no status capture in the session of pass 1");
  march_finish(setup, records, status);
  march_check("main array", status, records);
  bira_predict(setup);
  bira_check("main array");
  check(status.solution_valid[MpTwoPort] && status.solution_valid[MpRegFile], $sformatf(
        "main array: solution_valid 0x%04h after the run", status.solution_valid));
  check(bira_models[MpTwoPort].sol.repair.col_en != '0, $sformatf(
        "main array: the model repairs no column of mem %0d", MpTwoPort));

  // Soft repair of both memories
  bira_soft_repair("soft repair");
  march_release();
endtask

// -----------------------------------------------------------------------------
// Start refusals
// -----------------------------------------------------------------------------
// A refused start raises exactly its bits, changes nothing else and touches
// no pin
task automatic mp_refused(input string label, input kz_setup_t setup,
                          input logic [KZ_ERR_W-1:0] bits);
  /* verilator no_inline_task */
  kz_status_t previous;
  kz_status_t after;
  string      messages[$];
  u_wsp.run_cmd(KZ_CMD_CLEAR);
  march_model.clear_errors();
  u_wsp.idle(KZ_TB_STATUS_AGE + 2);
  u_wsp.read_status(previous);
  kz_op_check.arm_quiet('1);
  mp_watch_start('1);
  kz_func_state.run_mask = '0;
  u_wsp.write_setup(setup);
  u_wsp.run_cmd(KZ_CMD_RUN);
  u_wsp.idle(KZ_TB_STATUS_AGE + 8);
  u_wsp.read_status(after);
  mp_watch = 1'b0;
  kz_op_check.disarm(messages);
  foreach (messages[i]) error(messages[i]);
  check(after.errors == bits, $sformatf(
        "%s: errors 0x%05h, expected 0x%05h", label, after.errors, bits));
  check(march_status_core(after) == march_status_core(previous), $sformatf(
        "%s: status changed from %s to %s", label, kz_status_str(previous), kz_status_str(after)));
  check(march_model.refusal_bits(setup, 1'b0) == bits, $sformatf(
        "%s: the model refuses with 0x%05h", label, march_model.refusal_bits(setup, 1'b0)));
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    check(mp_ce_total(mem) == 0, $sformatf("%s: mem %0d accessed", label, mem));
  end
endtask

task automatic mp_start_refusals();
  /* verilator no_inline_task */
  kz_setup_t           setup;
  kz_setup_t           other;
  kz_status_t          status;
  kz_record_t          records[$];
  logic [KZ_ERR_W-1:0] start_alg;
  logic [KZ_ERR_W-1:0] transp;
  logic [31:0]         unused;
  logic                slverr;

  start_alg = KZ_ERR_W'(1) << KZ_ERR_START_ALG;
  transp    = KZ_ERR_W'(1) << KZ_ERR_START_TRANSP;

  // Algorithm 6 with raw or spare_region, algorithm 7, a transparent
  // algorithm 6 and every check at once
  setup     = march_setup(MpKindsMask, 6, 4'b0001, 1'b0);
  setup.raw = 1'b1;
  mp_refused("alg 6 raw", setup, start_alg);
  setup              = march_setup(MpKindsMask, 6, 4'b0001, 1'b0);
  setup.spare_region = 1'b1;
  mp_refused("alg 6 spare region", setup, start_alg);
  mp_refused("alg 7", march_setup(MpKindsMask, 7, 4'b0001, 1'b0), start_alg);
  setup             = march_setup(MpKindsMask, 6, 4'b0001, 1'b0);
  setup.transparent = 1'b1;
  mp_refused("alg 6 transparent", setup, transp);
  setup.raw          = 1'b1;
  setup.spare_region = 1'b1;
  setup.mem_mask     = '0;
  mp_refused("alg 6 everything", setup, start_alg | transp | KZ_ERR_W'(1) << KZ_ERR_START_MASK);

  // A start while algorithm 6 runs
  u_wsp.run_cmd(KZ_CMD_CLEAR);
  march_model.clear_errors();
  setup = march_setup(MpKindsMask, 6, 4'b0011);
  march_model.run(setup);
  kz_op_check.arm(march_model);
  march_start(setup);
  u_wsp.idle(200);
  other = march_setup(KZ_NUM_MEMS'(1) << MpSinglePort, 6);
  u_wsp.write_setup(other);
  u_wsp.run_cmd(KZ_CMD_RUN);
  march_model.errors[KZ_ERR_START_BUSY] = 1'b1;
  march_finish(setup, records, status);
  march_check("start while alg 6 runs", status, records);
  march_release();

  // The same refusals through CTRL
  u_wsp.run_cmd(KZ_CMD_CLEAR);
  march_model.clear_errors();
  u_apb.set_gap(0, 0);
  apb_transfer(1'b1, KZ_REG_SETUP, 32'(KZ_BG_SOLID) | (32'(1) << KZ_APB_SETUP_RAW), unused, slverr);
  check(slverr === 1'b0, "SETUP write refused");
  apb_transfer(1'b1, KZ_REG_CTRL,
               (32'(1) << KZ_CTRL_START) | (32'(6) << KZ_CTRL_ALG_LSB) | 32'(MpKindsMask), unused,
               slverr);
  check(slverr === 1'b1, "APB start of alg 6 with raw taken");
  apb_transfer(1'b1, KZ_REG_SETUP, 32'(KZ_BG_SOLID) | (32'(1) << KZ_APB_SETUP_SPARE), unused,
               slverr);
  apb_transfer(1'b1, KZ_REG_CTRL,
               (32'(1) << KZ_CTRL_START) | (32'(6) << KZ_CTRL_ALG_LSB) | 32'(MpKindsMask), unused,
               slverr);
  check(slverr === 1'b1, "APB start of alg 6 with spare_region taken");
  apb_transfer(1'b1, KZ_REG_SETUP, 32'(KZ_BG_SOLID) | (32'(1) << KZ_APB_SETUP_TRANSP), unused,
               slverr);
  apb_transfer(1'b1, KZ_REG_CTRL,
               (32'(1) << KZ_CTRL_START) | (32'(6) << KZ_CTRL_ALG_LSB) | 32'(MpKindsMask), unused,
               slverr);
  check(slverr === 1'b1, "APB start of a transparent alg 6 taken");
  apb_transfer(1'b0, KZ_REG_ERRORS, '0, unused, slverr);
  check(KZ_ERR_W'(unused) == (start_alg | transp), $sformatf("APB refusals: ERRORS 0x%08h", unused
        ));
  check(lock === '0, $sformatf("APB refusals: lock_o 0x%04h", lock));
  apb_transfer(1'b1, KZ_REG_SETUP, '0, unused, slverr);
  apb_transfer(1'b1, KZ_REG_CTRL, 32'(1) << KZ_CTRL_CLEAR, unused, slverr);
endtask

// -----------------------------------------------------------------------------
// Program errors
// -----------------------------------------------------------------------------
// Runs a program that the model ends with a program error, or not, and
// checks that the pins show exactly the ops before the offending
// instruction
task automatic mp_prog_run(input string label, input kz_setup_t setup, input bit failing,
                           output kz_status_t status);
  /* verilator no_inline_task */
  kz_record_t records[$];
  u_wsp.run_cmd(KZ_CMD_CLEAR);
  march_model.clear_errors();
  march_model.run(setup);
  check(march_model.program_error == failing, $sformatf(
        "%s: the model gives program error %b", label, march_model.program_error));
  kz_op_check.arm(march_model);
  mp_watch_start(setup.mem_mask);
  march_start(setup);
  march_finish(setup, records, status);
  mp_watch = 1'b0;
  march_check(label, status, records);
  if (failing) begin
    check(
        status.done && status.aborted && !status.go && !status.stopped &&
          status.errors == KZ_ERR_W'(1) << KZ_ERR_PROGRAM && status.session == '0,
        $sformatf("%s: %s errors 0x%05h", label, kz_status_str(status), status.errors));
  end else begin
    check(status.go && !status.aborted && status.errors == '0, $sformatf(
          "%s: %s errors 0x%05h", label, kz_status_str(status), status.errors));
  end
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    check(mp_ce_total(mem) == march_model.accesses[mem].size(), $sformatf(
          "%s: mem %0d made %0d accesses, the model %0d",
          label,
          mem,
          mp_ce_total(
              mem
          ),
          march_model.accesses[mem].size()
          ));
  end
  $display("%t %s: aborted=%b errors=0x%05h run_cycles=%0d", $realtime, label, status.aborted,
           status.errors, status.run_cycles);
endtask

// Writes of the run at the pins, every port of every memory
function automatic int unsigned mp_write_total(input int unsigned mem);
  int unsigned total;
  total = 0;
  for (int unsigned port = 0; port < KZ_PORTS_MAX; port++) total += mp_writes[mem][port];
  return total;
endfunction

function automatic kz_setup_t mp_comp_setup(input logic [KZ_NUM_MEMS-1:0] mask,
                                            input logic [3:0] bg_set = 4'b0001);
  kz_setup_t setup;
  setup            = march_setup(mask, 0, bg_set);
  setup.companions = 1'b1;
  return setup;
endfunction

// A next companion in the first element a session executes
task automatic mp_prog_error_first();
  /* verilator no_inline_task */
  logic   [31:0] insns[$];
  kz_comp_word_t comps[$];
  kz_setup_t     setup;
  kz_status_t    status;

  // Element 0 itself
  insns = '{kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0), kz_ref_end()};
  comps = '{mp_comp_word(mp_comp(KZ_COMP_NEXT)), '0};
  mp_load(insns, comps);
  mp_prog_run("next in element 0", mp_comp_setup(MpKindsMask), 1'b1, status);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    check(mp_ce_total(mem) == 0, $sformatf("next in element 0: mem %0d accessed", mem));
  end

  // The first element after a pause
  insns = '{kz_ref_pause(), kz_ref_elem(KZ_DIR_UP, KZ_UOP_W0, KZ_UOP_R0), kz_ref_end()};
  comps = '{'0, mp_comp_word(mp_comp(KZ_COMP_NEXT), mp_comp(KZ_COMP_NEXT)), '0};
  mp_load(insns, comps);
  setup              = mp_comp_setup(MpKindsMask);
  setup.pause_cycles = 50;
  mp_prog_run("next after a pause", setup, 1'b1, status);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    check(mp_ce_total(mem) == 0, $sformatf("next after a pause: mem %0d accessed", mem));
  end

  // The same companions in the second element are allowed
  insns = '{
      kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0),
      kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0, KZ_UOP_W1),
      kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R1, KZ_UOP_W0),
      kz_ref_elem(KZ_DIR_ANY, KZ_UOP_R0),
      kz_ref_end()
  };
  comps = '{
      '0,
      mp_comp_word(mp_comp(KZ_COMP_NEXT), mp_comp(KZ_COMP_NEXT)),
      mp_comp_word(mp_comp(KZ_COMP_NEXT, 1'b1, 1'b1), mp_comp(KZ_COMP_NEXT, 1'b1, 1'b1)),
      mp_comp_word(mp_comp(KZ_COMP_SAME)),
      '0
  };
  mp_load(insns, comps);
  mp_prog_run("next in element 1", mp_comp_setup(MpKindsMask), 1'b0, status);
  march_release();
endtask

// A next companion in the first element executed after a loop jump. The
// first background runs elements 0 and 1, and the run ends before the
// second background repeats element 1.
task automatic mp_prog_error_loop();
  /* verilator no_inline_task */
  logic   [31:0] insns[$];
  kz_comp_word_t comps[$];
  kz_status_t    status;
  int unsigned   depth;

  insns = '{
      kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0),
      kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0, KZ_UOP_W1),
      kz_ref_loop(1),
      kz_ref_end()
  };
  comps = '{'0, mp_comp_word(mp_comp(KZ_COMP_NEXT), mp_comp(KZ_COMP_NEXT)), '0, '0};
  mp_load(insns, comps);
  mp_prog_run("loop to the next companion", mp_comp_setup(MpKindsMask, 4'b0011), 1'b1, status);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!MpKindsMask[mem]) continue;
    depth = 1 << MEM_CFG[mem].depth_log2;
    check(mp_write_total(mem) == 2 * depth, $sformatf(
          "loop to the next companion: mem %0d made %0d writes, one background gives %0d",
          mem,
          mp_write_total(
              mem
          ),
          2 * depth
          ));
  end

  // One background falls through the loop
  mp_prog_run("loop not taken", mp_comp_setup(MpKindsMask, 4'b0001), 1'b0, status);

  // A loop to element 0, which has no companion
  insns[2] = kz_ref_loop(0);
  mp_load(insns, comps);
  mp_prog_run("loop to element 0", mp_comp_setup(MpKindsMask, 4'b0011), 1'b0, status);
  march_release();
endtask

// Companions in a RAM program that the setup does not declare. The
// companions bit is ignored for the built-in algorithms.
task automatic mp_prog_error_undeclared();
  /* verilator no_inline_task */
  logic   [31:0] insns[$];
  kz_comp_word_t comps[$];
  kz_setup_t     setup;
  kz_status_t    status;

  insns = '{
      kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0),
      kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0),
      kz_ref_end()
  };
  comps = '{'0, mp_comp_word(mp_comp(KZ_COMP_SAME)), '0};
  mp_load(insns, comps);
  setup = march_setup(MpKindsMask, 0);
  mp_prog_run("undeclared", setup, 1'b1, status);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!MpKindsMask[mem]) continue;
    check(mp_ce_total(mem) == 1 << MEM_CFG[mem].depth_log2, $sformatf(
          "undeclared: mem %0d made %0d accesses, element 0 alone gives %0d",
          mem,
          mp_ce_total(
              mem
          ),
          1 << MEM_CFG[mem].depth_log2
          ));
  end
  mp_prog_run("declared", mp_comp_setup(MpKindsMask), 1'b0, status);

  // March C- with the bit set runs as March C-
  setup            = march_setup(MpKindsMask, 1);
  setup.companions = 1'b1;
  setup.budget     = 4;
  mp_prog_run("march c- with the bit", setup, 1'b0, status);
  check(status.session_count == 3, $sformatf(
        "march c- with the bit: %0d sessions, single weights give 3", status.session_count));
  march_release();
endtask

// A same companion beside a write
task automatic mp_prog_error_same_write();
  /* verilator no_inline_task */
  logic   [31:0] insns[$];
  kz_comp_word_t comps[$];
  kz_status_t    status;

  insns = '{
      kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0),
      kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0, KZ_UOP_W1),
      kz_ref_end()
  };
  comps = '{'0, mp_comp_word(mp_comp(KZ_COMP_NONE), mp_comp(KZ_COMP_SAME)), '0};
  mp_load(insns, comps);
  mp_prog_run("same beside a write", mp_comp_setup(MpKindsMask), 1'b1, status);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!MpKindsMask[mem]) continue;
    check(mp_ce_total(mem) == 1 << MEM_CFG[mem].depth_log2, $sformatf(
          "same beside a write: mem %0d made %0d accesses", mem, mp_ce_total(mem)));
  end
  march_release();
endtask

// A companion in a raw or a spare-region run. The start is accepted and the
// program ends at the first companion.
task automatic mp_prog_error_raw();
  /* verilator no_inline_task */
  logic   [31:0] insns[$];
  kz_comp_word_t comps[$];
  kz_setup_t     setup;
  kz_status_t    status;

  insns = '{
      kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0),
      kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0),
      kz_ref_end()
  };
  comps = '{'0, mp_comp_word(mp_comp(KZ_COMP_SAME)), '0};
  mp_load(insns, comps);

  setup     = mp_comp_setup(MpKindsMask);
  setup.raw = 1'b1;
  check(march_model.refusal_bits(setup, 1'b0) == '0, "raw: the model refuses the start");
  mp_prog_run("raw", setup, 1'b1, status);

  setup.raw          = 1'b0;
  setup.spare_region = 1'b1;
  mp_prog_run("spare region", setup, 1'b1, status);

  // Without a companion field both run
  comps = '{'0, '0, '0};
  mp_load(insns, comps);
  setup.spare_region = 1'b0;
  setup.raw          = 1'b1;
  mp_prog_run("raw without companions", setup, 1'b0, status);
  march_release();
endtask

// -----------------------------------------------------------------------------
// Session plans with and without companions
// -----------------------------------------------------------------------------
// The plans are worked out here from the planning rule, then held against
// the model and the pins.
function automatic void mp_expect_plan(input string label, input logic [KZ_NUM_MEMS-1:0] masks[$],
                                       input int unsigned passes[$]);
  check(march_model.sessions.size() == masks.size(), $sformatf(
        "%s: the model plans %0d sessions, the specification %0d",
        label,
        march_model.sessions.size(),
        masks.size()
        ));
  foreach (masks[s]) begin
    if (s >= march_model.sessions.size()) break;
    check(march_model.sessions[s] == masks[s] && march_model.session_passes[s] == passes[s],
          $sformatf(
          "%s: the model plans session %0d as memories 0x%04h in pass %0d, expected 0x%04h in pass %0d",
          label,
          s,
          march_model.sessions[s],
          march_model.session_passes[s],
          masks[s],
          passes[s]
          ));
  end
endfunction

task automatic mp_weight_run(input string label, input kz_setup_t setup,
                             input logic [KZ_NUM_MEMS-1:0] masks[$], input int unsigned passes[$]);
  /* verilator no_inline_task */
  kz_status_t status;
  march_model.run(setup);
  mp_expect_plan(label, masks, passes);
  mp_clean_run(label, setup, status);
  check(int'(status.session_count) == masks.size() && int'(status.session) == masks.size() - 1,
        $sformatf(
        "%s: session %0d of %0d, planned %0d",
        label,
        status.session,
        status.session_count,
        masks.size()
        ));
  march_release();
endtask

task automatic mp_session_weights();
  /* verilator no_inline_task */
  logic   [31:0] insns[$];
  kz_comp_word_t comps[$];
  kz_setup_t     setup;

  // The four kinds under a cap of 4, with single and doubled weights. The
  // companions bit leaves March C- at single weights.
  setup        = march_setup(MpKindsMask, 1);
  setup.budget = 4;
  mp_weight_run("march c- cap 4", setup, '{16'h0061, 16'h0400, 16'h0061}, '{0, 0, 1});
  setup.companions = 1'b1;
  mp_weight_run("march c- cap 4 with the bit", setup, '{16'h0061, 16'h0400, 16'h0061}, '{0, 0, 1});
  setup.alg = 6;
  mp_weight_run("alg 6 cap 4", setup, '{16'h0001, 16'h0020, 16'h0440, 16'h0001, 16'h0020, 16'h0040},
                '{0, 0, 0, 1, 1, 1});

  // The example plan, all 16 memories under a cap of 8, with a short
  // program with and without its companion
  insns = '{kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0), kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0), kz_ref_end()};
  comps = '{'0, '0, '0};
  mp_load(insns, comps);
  setup        = march_setup('1, 0);
  setup.budget = 8;
  mp_weight_run("example without companions", setup,
                '{16'h0007, 16'h0038, 16'h01C0, 16'h0E00, 16'hF000, 16'h4861, 16'h4000},
                '{0, 0, 0, 0, 0, 1, 2});
  comps = '{'0, mp_comp_word(mp_comp(KZ_COMP_SAME)), '0};
  mp_load(insns, comps);
  setup.companions = 1'b1;
  mp_weight_run("example with companions", setup,
                '{
                    16'h0007,
                    16'h0018,
                    16'h0060,
                    16'h0380,
                    16'h0C00,
                    16'h3000,
                    16'hC000,
                    16'h0061,
                    16'h4800,
                    16'h4000
                },
                '{0, 0, 0, 0, 0, 0, 0, 1, 1, 2});
endtask

// -----------------------------------------------------------------------------
// Transparent runs
// -----------------------------------------------------------------------------
// A memory of the run whose pass 1 reads through a port that pass 0 does not
// read, memory 6 and port 2 on the default cluster, or -1
function automatic int mp_pass1_reader(output int unsigned port);
  for (int unsigned i = 0; i <= KZ_NUM_MEMS; i++) begin
    int unsigned mem;
    mem = (i == 0) ? MpTwoRead : i - 1;
    if (!MpKindsRunMask[mem] || kz_port_passes(MEM_CFG[mem]) < 2) continue;
    if (kz_pass_read_port(MEM_CFG[mem], 1) == kz_pass_read_port(MEM_CFG[mem], 0)) continue;
    port = int'(kz_pass_read_port(MEM_CFG[mem], 1));
    return int'(mem);
  end
  port = 0;
  return -1;
endfunction

// Each pass of a memory has its own prediction and test pass. A stuck
// read-data bit of the read port of pass 1 fails the signature of that pass.
task automatic mp_transparent();
  /* verilator no_inline_task */
  kz_status_t  status;
  kz_setup_t   setup;
  int          faulty;
  int unsigned port;
  for (int unsigned alg = 1; alg <= 4; alg++) begin
    tm_fill('1);
    tm_run($sformatf("transparent alg %0d", alg), tm_setup(MpKindsRunMask, alg), status);
    check(status.go && status.session_count == 2 && status.content_lost == '0, $sformatf(
          "transparent alg %0d: %s session_count %0d",
          alg,
          kz_status_str(
              status
          ),
          status.session_count
          ));
  end

  faulty = mp_pass1_reader(port);
  if (faulty < 0) end_test("mp_transparent needs a memory whose pass 1 has a read port of its own");
  tm_add_fault(faulty, kz_data_out(port, 4, 1'b1));
  tm_fill('1);
  tm_run("transparent port fault", tm_setup(MpKindsRunMask, 1), status);
  check(tm_model.fail_mask == KZ_NUM_MEMS'(1) << faulty && status.fail_mask == tm_model.fail_mask,
        $sformatf(
        "transparent port fault on mem %0d port %0d: fail_mask 0x%04h, model 0x%04h",
        faulty,
        port,
        status.fail_mask,
        tm_model.fail_mask
        ));

  // Algorithm 6 is refused
  setup = tm_setup(MpKindsRunMask, 6);
  mp_refused("transparent alg 6", setup, KZ_ERR_W'(1) << KZ_ERR_START_TRANSP);
endtask

// -----------------------------------------------------------------------------
// Boundary register of every port
// -----------------------------------------------------------------------------
// Starts of ports 1 to 3 in their segment and their cell counts in the
// default cluster
task automatic mp_check_wbr_layout();
  /* verilator no_inline_task */
  int unsigned starts[KZ_NUM_MEMS][KZ_PORTS_MAX];
  int unsigned cells[KZ_NUM_MEMS][KZ_PORTS_MAX];
  int unsigned lengths[KZ_NUM_MEMS] = '{88, 120, 70, 242, 213, 229, 110, 137, 89, 238, 58, 292, 217,
                                        71, 342, 56};
  int unsigned offset;
  if (MEM_CFG != KZ_DEFAULT_CFG) return;
  foreach (starts[mem, port]) begin
    starts[mem][port] = 0;
    cells[mem][port]  = 0;
  end
  starts[0][1] = 34;
  cells[0][1]  = 24;
  starts[0][2] = 58;
  cells[0][2]  = 15;
  starts[0][3] = 73;
  cells[0][3]  = 15;
  starts[5][1] = 115;
  cells[5][1]  = 114;
  starts[6][1] = 60;
  cells[6][1]  = 25;
  starts[6][2] = 85;
  cells[6][2]  = 25;
  starts[10][1] = 38;
  cells[10][1]  = 20;
  starts[11][1] = 141;
  cells[11][1]  = 97;
  starts[11][2] = 238;
  cells[11][2]  = 54;
  starts[14][1] = 162;
  cells[14][1]  = 60;
  starts[14][2] = 222;
  cells[14][2]  = 60;
  starts[14][3] = 282;
  cells[14][3]  = 60;
  offset = 0;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    check(kz_ref_wbr_offset(MEM_CFG, mem) == offset && kz_ref_wbr_segment(MEM_CFG[mem]
          ) == lengths[mem], $sformatf(
          "wbr: mem %0d segment at %0d of %0d cells, specified at %0d of %0d",
          mem,
          kz_ref_wbr_offset(
              MEM_CFG, mem
          ),
          kz_ref_wbr_segment(
              MEM_CFG[mem]
          ),
          offset,
          lengths[mem]
          ));
    for (int unsigned port = 1; port < KZ_PORTS_MAX; port++) begin
      check(kz_ref_wbr_port_length(MEM_CFG[mem], port
            ) == cells[mem][port] && (cells[mem][port] == 0 || kz_ref_wbr_port_offset(
            MEM_CFG[mem], port) == starts[mem][port]), $sformatf(
            "wbr: mem %0d port %0d at %0d with %0d cells, specified at %0d with %0d",
            mem,
            port,
            kz_ref_wbr_port_offset(
                MEM_CFG[mem], port
            ),
            kz_ref_wbr_port_length(
                MEM_CFG[mem], port
            ),
            starts[mem][port],
            cells[mem][port]
            ));
    end
    offset += lengths[mem];
  end
  check(kz_ref_wbr_length(MEM_CFG) == 2572, $sformatf(
        "wbr: %0d cells, specified 2,572", kz_ref_wbr_length(MEM_CFG)));
endtask

// Cells of every port of every memory, kept here between scans
kz_mem_req_t      mp_cells0[KZ_NUM_MEMS];
kz_mem_port_req_t mp_cells[KZ_NUM_MEMS][KZ_PORTS_MAX];
kz_ref_word_t     mp_outputs[KZ_NUM_MEMS][KZ_PORTS_MAX];

function automatic void mp_clear_cells();
  foreach (mp_cells0[mem]) mp_cells0[mem] = '0;
  foreach (mp_cells[mem, port]) begin
    mp_cells[mem][port]   = '0;
    mp_outputs[mem][port] = '0;
  end
endfunction

function automatic kz_scan_t mp_cell_bits();
  kz_scan_t bits;
  bits = '0;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    int unsigned offset;
    offset = kz_ref_wbr_offset(MEM_CFG, mem);
    kz_ref_wbr_put(bits, offset, MEM_CFG[mem], mp_cells0[mem], mp_outputs[mem][0]);
    for (int unsigned port = 1; port < mp_port_count(mem); port++) begin
      kz_ref_wbr_put_port(bits, offset, MEM_CFG[mem], port, mp_cells[mem][port],
                          mp_outputs[mem][port]);
    end
  end
  return bits;
endfunction

// The cells of port p as the port has them: we, data and mask only on a
// port that writes, spare_row only on a memory with spare rows. Port 0 has
// every cell, and those of a ROM other than ce and addr never reach a pin.
function automatic kz_mem_port_req_t mp_port_cells(input int unsigned mem, input int unsigned port);
  kz_mem_port_req_t cells;
  kz_mem_req_t      pins;
  if (port == 0) begin
    pins            = kz_ref_wbr_pins(MEM_CFG[mem], mp_cells0[mem]);
    cells.ce        = pins.ce;
    cells.we        = pins.we;
    cells.addr      = pins.addr;
    cells.wdata     = pins.wdata;
    cells.wmask     = pins.wmask;
    cells.spare_row = pins.spare_row;
    return cells;
  end
  cells = mp_cells[mem][port];
  if (!kz_port_writes(MEM_CFG[mem], port)) begin
    cells.we    = 1'b0;
    cells.wdata = '0;
    cells.wmask = '0;
  end
  if (MEM_CFG[mem].spare_rows == 0) cells.spare_row = 1'b0;
  return cells;
endfunction

// Conflict rule of ring test: a port with ce and we set and another port
// with ce set carry the same address bits and, on a memory with spare rows,
// the same spare_row
function automatic bit mp_conflict(input int unsigned mem);
  for (int unsigned writer = 0; writer < mp_port_count(mem); writer++) begin
    kz_mem_port_req_t first;
    first = mp_port_cells(mem, writer);
    if (!first.ce || !first.we) continue;
    for (int unsigned other = 0; other < mp_port_count(mem); other++) begin
      kz_mem_port_req_t second;
      if (other == writer) continue;
      second = mp_port_cells(mem, other);
      if (second.ce && second.addr == first.addr &&
          (MEM_CFG[mem].spare_rows == 0 || second.spare_row == first.spare_row)) begin
        return 1'b1;
      end
    end
  end
  return 1'b0;
endfunction

// A ring request of one port. Writes set every bit of the test width and
// raw, so that a read returns the whole word.
function automatic void mp_ring_set(input int unsigned mem, input int unsigned port, input bit ce,
                                    input bit we, input int unsigned addr,
                                    input kz_ref_word_t data = '0, input bit spare = 1'b0);
  kz_ref_word_t test_bits;
  test_bits = kz_ref_low_bits(kz_ref_test_width(MEM_CFG[mem], 1'b1));
  if (port == 0) begin
    mp_cells0[mem]           = '0;
    mp_cells0[mem].ce        = ce;
    mp_cells0[mem].we        = we;
    mp_cells0[mem].addr      = KZ_ADDR_W'(addr);
    mp_cells0[mem].wdata     = we ? data & test_bits : '0;
    mp_cells0[mem].wmask     = we ? test_bits : '0;
    mp_cells0[mem].spare_row = spare;
    mp_cells0[mem].raw       = 1'b1;
  end else begin
    mp_cells[mem][port]           = '0;
    mp_cells[mem][port].ce        = ce;
    mp_cells[mem][port].we        = we;
    mp_cells[mem][port].addr      = KZ_ADDR_W'(addr);
    mp_cells[mem][port].wdata     = we ? data & test_bits : '0;
    mp_cells[mem][port].wmask     = we ? test_bits : '0;
    mp_cells[mem][port].spare_row = spare;
  end
endfunction

function automatic void mp_ring_idle(input int unsigned mem);
  for (int unsigned port = 0; port < KZ_PORTS_MAX; port++) mp_ring_set(mem, port, 1'b0, 1'b0, 0);
  mp_cells0[mem].raw = 1'b1;
endfunction

function automatic kz_ref_word_t mp_random_word(input int unsigned mem);
  return kz_ref_word_t'({$urandom(), $urandom(), $urandom()}) &
      kz_ref_low_bits(kz_ref_test_width(MEM_CFG[mem], 1'b1));
endfunction

// One ring update of the cells, then a capture. Conflicting memories must
// see no CE at all and set the error bit within MpRingError cycles, every
// other port with ce set makes exactly one access.
task automatic mp_ring_access(input string label, output kz_scan_t captured);
  /* verilator no_inline_task */
  kz_scan_t               shifted;
  kz_scan_t               unused;
  logic [KZ_NUM_MEMS-1:0] conflicts;
  logic [31:0]            word;
  logic                   slverr;

  conflicts = '0;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) conflicts[mem] = mp_conflict(mem);
  apb_transfer(1'b1, KZ_REG_CTRL, 32'(1) << KZ_CTRL_CLEAR, word, slverr);
  shifted          = mp_cell_bits();
  expect_no_access = '1;
  extest_scan(shifted, unused, 1'b0, 1'b0);
  wait_clk(4);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    bit any;
    any = 1'b0;
    for (int unsigned port = 0; port < mp_port_count(mem); port++)
    any |= mp_port_cells(mem, port).ce;
    if (any && !conflicts[mem]) expect_no_access[mem] = 1'b0;
  end
  mp_watch_start('1);
  extest_update();

  // The error bit as it stands MpRingError cycles after the UpdateWR edge
  while (clk_cycles < tmctl_update_cycle + MpRingError) begin
    @(posedge clk_i);
    #1;
  end
  apb_transfer(1'b0, KZ_REG_ERRORS, '0, word, slverr);
  check(
      word[KZ_ERR_RING_CONFLICT] == (conflicts != '0) && word[KZ_ERR_W-1:0] ==
        (KZ_ERR_W'(conflicts != '0) << KZ_ERR_RING_CONFLICT),
      $sformatf(
      "%s: ERRORS 0x%05h %0d cycles after the update, conflicts 0x%04h",
      label,
      word,
      MpRingError,
      conflicts
      ));
  u_wsp.idle(MpRingWait);
  mp_watch         = 1'b0;
  expect_no_access = '1;

  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
      kz_mem_port_req_t cells;
      int unsigned      want;
      cells = mp_port_cells(mem, port);
      want  = (cells.ce && !conflicts[mem]) ? 1 : 0;
      check(mp_ce[mem][port] == want && mp_writes[mem][port] == (want != 0 && cells.we ? 1 : 0),
            $sformatf(
            "%s: mem %0d port %0d made %0d accesses and %0d writes, expected %0d%s",
            label,
            mem,
            port,
            mp_ce[mem][port],
            mp_writes[mem][port],
            want,
            conflicts[mem] ? " (conflict)" : ""
            ));
    end
  end
  extest_scan(shifted, captured, 1'b1, 1'b0);
endtask

// Read data of port p in a capture
function automatic kz_ref_word_t mp_captured_read(input kz_scan_t captured, input int unsigned mem,
                                                  input int unsigned port);
  kz_mem_req_t      req;
  kz_mem_port_req_t port_req;
  kz_ref_word_t     rdata;
  if (port == 0)
    kz_ref_wbr_get(captured, kz_ref_wbr_offset(MEM_CFG, mem), MEM_CFG[mem], req, rdata);
  else
    kz_ref_wbr_get_port(captured, kz_ref_wbr_offset(MEM_CFG, mem), MEM_CFG[mem], port, port_req,
                        rdata);
  return rdata;
endfunction

// Ring test memories taken from the built cluster: the first memory of each
// multi-port kind, and the first single-port memory
function automatic void mp_ring_memories(output int unsigned mems[$], output int unsigned other);
  mems  = {};
  other = KZ_NUM_MEMS;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    bit known;
    if (mp_port_count(mem) == 1) begin
      if (other == KZ_NUM_MEMS) other = mem;
      continue;
    end
    known = 1'b0;
    foreach (mems[i]) begin
      known |= MEM_CFG[mems[i]].rw_ports == MEM_CFG[mem].rw_ports &&
          MEM_CFG[mems[i]].w_ports == MEM_CFG[mem].w_ports &&
          MEM_CFG[mems[i]].r_ports == MEM_CFG[mem].r_ports;
    end
    if (!known) mems.push_back(mem);
  end
endfunction

// Port other than port 0 that reads, the first for rank 0
function automatic int unsigned mp_other_reader(input int unsigned mem, input int unsigned rank);
  int unsigned seen;
  seen = 0;
  for (int unsigned port = 1; port < mp_port_count(mem); port++) begin
    if (!kz_port_reads(MEM_CFG[mem], port)) continue;
    if (seen == rank) return port;
    seen++;
  end
  return 0;
endfunction

function automatic int unsigned mp_last_reader(input int unsigned mem);
  for (int unsigned port = mp_port_count(mem) - 1; port > 0; port--) begin
    if (kz_port_reads(MEM_CFG[mem], port)) return port;
  end
  return 0;
endfunction

function automatic int unsigned mp_count_ports(input int unsigned mem, input bit writes);
  int unsigned count;
  count = 0;
  for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
    if (writes ? kz_port_writes(MEM_CFG[mem], port) : kz_port_reads(MEM_CFG[mem], port)) count++;
  end
  return count;
endfunction

function automatic string mp_kind_name(input int unsigned mem);
  if (MEM_CFG[mem].rw_ports != 0) return $sformatf("%0dRW", MEM_CFG[mem].rw_ports);
  return $sformatf("%0dR%0dW", MEM_CFG[mem].r_ports, MEM_CFG[mem].w_ports);
endfunction

task automatic mp_ring_conflict();
  /* verilator no_inline_task */
  kz_scan_t     captured;
  kz_ref_word_t words[KZ_NUM_MEMS][4];
  int unsigned  addrs[KZ_NUM_MEMS][4];
  int unsigned  kinds[$];
  int unsigned  other;
  int unsigned  other_mask;
  int unsigned  picked[$];

  mp_ring_memories(kinds, other);
  check(kinds.size() != 0 && other < KZ_NUM_MEMS, $sformatf(
        "ring: %0d multi-port kinds and single-port memory %0d in the cluster", kinds.size(), other
        ));
  if (kinds.size() == 0 || other >= KZ_NUM_MEMS) return;
  other_mask = (1 << MEM_CFG[other].depth_log2) - 1;
  foreach (kinds[k]) begin
    $display("%t ring: mem %0d, %s, read latency %0d, %0d spare rows", $realtime, kinds[k],
             mp_kind_name(kinds[k]), MEM_CFG[kinds[k]].read_latency, MEM_CFG[kinds[k]].spare_rows);
  end
  $display("%t ring: single-port mem %0d", $realtime, other);

  mp_check_wbr_layout();
  mp_clear_cells();
  u_apb.set_gap(0, 0);
  extest_enter(KZ_WIR_INTEST_RING);

  // A conflict on each kind, beside a write to a single-port memory
  foreach (kinds[k]) begin
    int unsigned mem;
    int unsigned reader;
    string       label;
    mem    = kinds[k];
    reader = mp_other_reader(mem, 0);
    label  = $sformatf("conflict on mem %0d", mem);
    foreach (mp_cells0[m]) mp_ring_idle(m);
    mp_ring_set(mem, 0, 1'b1, 1'b1, 'h11 + k, mp_random_word(mem));
    mp_ring_set(mem, reader, 1'b1, 1'b0, 'h11 + k);
    mp_ring_set(other, 0, 1'b1, 1'b1, ('h100 + k) & other_mask, mp_random_word(other));
    check(mp_conflict(mem), $sformatf("%s: the cells hold no conflict", label));
    mp_ring_access(label, captured);

    // The next update without a conflict is made
    mp_ring_set(mem, 0, 1'b1, 1'b1, 'h11 + k, mp_random_word(mem));
    mp_ring_set(mem, reader, 1'b1, 1'b0, 'h12 + k);
    mp_ring_set(other, 0, 1'b0, 1'b0, 0);
    mp_ring_access({label, ", then apart"}, captured);
  end

  // Two writes of one word on the first two write ports
  picked = {};
  foreach (kinds[k]) begin
    int unsigned mem;
    mem = kinds[k];
    if (mp_count_ports(mem, 1'b1) < 2) continue;
    picked.push_back(mem);
    foreach (mp_cells0[m]) mp_ring_idle(m);
    mp_ring_set(mem, 0, 1'b1, 1'b1, 'h21, mp_random_word(mem));
    mp_ring_set(mem, 1, 1'b1, 1'b1, 'h21, mp_random_word(mem));
    check(mp_conflict(mem), $sformatf("two writes on mem %0d: the cells hold no conflict", mem));
    mp_ring_access($sformatf("two writes of one word on mem %0d", mem), captured);
  end
  if (picked.size() == 0)
    $display("%t ring: no memory with two write ports, two writes not run", $realtime);

  // On a memory without spare rows the spare cell of port 0 does not count
  picked = {};
  foreach (kinds[k]) begin
    int unsigned mem;
    int unsigned reader;
    mem = kinds[k];
    if (MEM_CFG[mem].spare_rows != 0) continue;
    reader = mp_last_reader(mem);
    picked.push_back(mem);
    foreach (mp_cells0[m]) mp_ring_idle(m);
    mp_ring_set(mem, 0, 1'b1, 1'b1, 'h27, mp_random_word(mem), 1'b1);
    mp_ring_set(mem, reader, 1'b1, 1'b0, 'h27);
    check(mp_conflict(mem), $sformatf("spare cell on mem %0d: the cells hold no conflict", mem));
    mp_ring_access($sformatf("spare cell without spare rows on mem %0d", mem), captured);
  end
  if (picked.size() == 0)
    $display(
        "%t ring: no multi-port memory without spare rows, spare cell case not run", $realtime
    );

  // Two reads of one word are no conflict
  picked = {};
  foreach (mp_cells0[m]) mp_ring_idle(m);
  foreach (kinds[k]) begin
    int unsigned mem;
    int unsigned first;
    int unsigned second;
    mem = kinds[k];
    if (mp_count_ports(mem, 1'b0) < 2) continue;
    first  = kz_port_reads(MEM_CFG[mem], 0) ? 0 : mp_other_reader(mem, 0);
    second = mp_other_reader(mem, (first == 0) ? 0 : 1);
    picked.push_back(mem);
    mp_ring_set(mem, first, 1'b1, 1'b0, 'h21);
    mp_ring_set(mem, second, 1'b1, 1'b0, 'h21);
    check(!mp_conflict(mem), $sformatf("two reads on mem %0d: the cells hold a conflict", mem));
  end
  if (picked.size() == 0)
    $display("%t ring: no memory with two read ports, two reads not run", $realtime);
  else mp_ring_access("two reads of one word", captured);

  // Nor is a spare-row write beside a main-array read of the same address
  // bits
  picked = {};
  foreach (mp_cells0[m]) mp_ring_idle(m);
  foreach (kinds[k]) begin
    int unsigned mem;
    mem = kinds[k];
    if (MEM_CFG[mem].spare_rows == 0) continue;
    picked.push_back(mem);
    mp_ring_set(mem, 0, 1'b1, 1'b1, 'h1, mp_random_word(mem), 1'b1);
    mp_ring_set(mem, mp_other_reader(mem, 0), 1'b1, 1'b0, 'h1);
    check(!mp_conflict(mem), $sformatf("spare row on mem %0d: the cells hold a conflict", mem));
  end
  if (picked.size() == 0)
    $display("%t ring: no multi-port memory with spare rows, spare row case not run", $realtime);
  else mp_ring_access("spare row beside main array", captured);

  // Every port of every kind in one access, each on a word of its own
  foreach (mp_cells0[m]) mp_ring_idle(m);
  foreach (kinds[k]) begin
    int unsigned mem;
    mem = kinds[k];
    for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
      addrs[mem][port] = 'h40 + 4 * port + k;
      words[mem][port] = mp_random_word(mem);
      mp_ring_set(mem, port, 1'b1, kz_port_writes(MEM_CFG[mem], port), addrs[mem][port],
                  words[mem][port]);
    end
  end
  mp_ring_access("every port", captured);

  // Read back what the write ports wrote, through every read port
  foreach (mp_cells0[m]) mp_ring_idle(m);
  foreach (kinds[k]) begin
    int unsigned mem;
    int unsigned writers;
    mem     = kinds[k];
    writers = 0;
    for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
      if (kz_port_writes(MEM_CFG[mem], port)) writers++;
    end
    for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
      if (!kz_port_reads(MEM_CFG[mem], port)) continue;
      mp_ring_set(mem, port, 1'b1, 1'b0, addrs[mem][port%writers]);
    end
  end
  mp_ring_access("read back", captured);
  foreach (kinds[k]) begin
    int unsigned mem;
    int unsigned writers;
    mem     = kinds[k];
    writers = 0;
    for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
      if (kz_port_writes(MEM_CFG[mem], port)) writers++;
    end
    for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
      kz_ref_word_t seen;
      kz_ref_word_t expected;
      seen     = mp_captured_read(captured, mem, port);
      expected = kz_port_reads(MEM_CFG[mem], port) ? words[mem][port%writers] : '0;
      check(seen == expected, $sformatf(
            "read back: mem %0d port %0d output cells 0x%0h, expected 0x%0h",
            mem,
            port,
            seen,
            expected
            ));
    end
  end

  extest_leave(KZ_WIR_BYPASS);
  wait_clk(4);
  expect_no_access          = '0;
  kz_func_state.owned_known = 1'b1;
  check(lock === '0, $sformatf("after ring: lock_o 0x%04h", lock));
endtask

// -----------------------------------------------------------------------------
// External test of ports 1 to 3
// -----------------------------------------------------------------------------
// Input cells of a port take its system request, as far as the port has
// the cells. The pins follow the input cells with CE and WE low, and the
// system read data of a port that reads follows its output cells below W.
task automatic mp_extest_ports();
  /* verilator no_inline_task */
  kz_sys_req_t  requests[KZ_NUM_MEMS][KZ_PORTS_MAX];
  kz_ref_word_t previous[KZ_NUM_MEMS][KZ_PORTS_MAX];
  kz_scan_t     shifted;
  kz_scan_t     captured;

  mp_check_wbr_layout();
  mp_clear_cells();
  foreach (previous[mem, port]) previous[mem][port] = '0;
  expect_no_access = '1;
  extest_enter(KZ_WIR_EXTEST);

  for (int round = 0; round < 2; round++) begin
    string label;
    label = $sformatf("extest ports round %0d", round);

    // Requests held on every port, also on ports a memory does not have
    foreach (requests[mem, port]) begin
      requests[mem][port] = extest_random_request();
      mp_sys_hold(mem, port, requests[mem][port]);
    end

    // Random cells on every port
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      kz_ref_word_t test_bits;
      test_bits = kz_ref_low_bits(kz_ref_test_width(MEM_CFG[mem], 1'b1));
      mp_cells0[mem]       = kz_mem_req_t'({$urandom(), $urandom(), $urandom(), $urandom(),
                                            $urandom(), $urandom()});
      mp_cells0[mem].addr  = mp_cells0[mem].addr & KZ_ADDR_W'((1 << MEM_CFG[mem].depth_log2) - 1);
      mp_cells0[mem].wdata = mp_cells0[mem].wdata & test_bits;
      mp_cells0[mem].wmask = mp_cells0[mem].wmask & test_bits;
      for (int unsigned port = 0; port < KZ_PORTS_MAX; port++) begin
        mp_outputs[mem][port] = mp_random_word(mem);
        if (port == 0) continue;
        mp_cells[mem][port]       = kz_mem_port_req_t'({$urandom(), $urandom(), $urandom(),
                                                        $urandom(), $urandom(), $urandom()});
        mp_cells[mem][port].addr  = mp_cells[mem][port].addr &
            KZ_ADDR_W'((1 << MEM_CFG[mem].depth_log2) - 1);
        mp_cells[mem][port].wdata = mp_cells[mem][port].wdata & test_bits;
        mp_cells[mem][port].wmask = mp_cells[mem][port].wmask & test_bits;
      end
    end
    shifted = mp_cell_bits();
    extest_scan(shifted, captured, 1'b1, round == 1);

    // Captured input cells and output cells of ports 1 to 3
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      for (int unsigned port = 1; port < mp_port_count(mem); port++) begin
        kz_mem_port_req_t seen;
        kz_mem_port_req_t expected;
        kz_ref_word_t     outputs;
        kz_ref_wbr_get_port(captured, kz_ref_wbr_offset(MEM_CFG, mem), MEM_CFG[mem], port, seen,
                            outputs);
        expected = kz_ref_wbr_capture_port(MEM_CFG[mem], port, requests[mem][port]);
        check(seen === expected, $sformatf(
              "%s: mem %0d port %0d captured ce=%b we=%b addr=0x%0h wdata=0x%0h wmask=0x%0h, system ce=%b we=%b addr=0x%0h wdata=0x%0h wmask=0x%0h",
              label,
              mem,
              port,
              seen.ce,
              seen.we,
              seen.addr,
              seen.wdata,
              seen.wmask,
              expected.ce,
              expected.we,
              expected.addr,
              expected.wdata,
              expected.wmask
              ));
        if (kz_port_reads(MEM_CFG[mem], port)) begin
          check(outputs === previous[mem][port], $sformatf(
                "%s: mem %0d port %0d output cells 0x%0h, expected 0x%0h",
                label,
                mem,
                port,
                outputs,
                previous[mem][port]
                ));
        end
      end
    end

    // Pins and system read data after the shift
    wait_clk(2);
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      for (int unsigned port = 0; port < KZ_PORTS_MAX; port++) begin
        kz_mem_port_req_t     expected;
        logic [KZ_DATA_W-1:0] rdata;
        if (port < mp_port_count(mem)) begin
          expected    = mp_port_cells(mem, port);
          expected.ce = 1'b0;
          expected.we = 1'b0;
        end else begin
          expected = '0;
        end
        rdata = (port < mp_port_count(mem) && kz_port_reads(MEM_CFG[mem], port)) ?
            KZ_DATA_W'(mp_outputs[mem][port] & kz_ref_low_bits(MEM_CFG[mem].width)) : '0;
        check(mp_pins(mem, port) === expected, $sformatf(
              "%s: mem %0d port %0d pins ce=%b we=%b addr=0x%0h wdata=0x%0h wmask=0x%0h spare=%b, cells addr=0x%0h wdata=0x%0h wmask=0x%0h spare=%b",
              label,
              mem,
              port,
              mp_pins(
                  mem, port
              ).ce,
              mp_pins(
                  mem, port
              ).we,
              mp_pins(
                  mem, port
              ).addr,
              mp_pins(
                  mem, port
              ).wdata,
              mp_pins(
                  mem, port
              ).wmask,
              mp_pins(
                  mem, port
              ).spare_row,
              expected.addr,
              expected.wdata,
              expected.wmask,
              expected.spare_row
              ));
        check(mp_sys_rdata(mem, port) === rdata, $sformatf(
              "%s: mem %0d port %0d system read data 0x%0h, expected 0x%0h",
              label,
              mem,
              port,
              mp_sys_rdata(
                  mem, port
              ),
              rdata
              ));
      end
    end
    check(lock === '1, $sformatf("%s: lock_o 0x%04h", label, lock));
    foreach (previous[mem, port]) previous[mem][port] = mp_outputs[mem][port];
  end

  mp_sys_drop();
  extest_leave(KZ_WIR_BYPASS);
  wait_clk(4);
  expect_no_access          = '0;
  kz_func_state.owned_known = 1'b1;
  check(lock === '0, $sformatf("after extest: lock_o 0x%04h", lock));
  foreach (mem_writes[mem]) begin
    check(mem_writes[mem] == 0 && mem_reads[mem] == 0, $sformatf(
          "after extest: mem %0d saw %0d writes and %0d reads", mem, mem_writes[mem], mem_reads[mem]
          ));
  end
endtask

// -----------------------------------------------------------------------------
// Functional transparency of every port
// -----------------------------------------------------------------------------
// Checked at every clk_i edge while mp_func_watch is set: the pins of ports
// 1 to 3 follow the system request bit for bit below W and D, and the system
// read data follows the memory read data below W on a port that reads and
// is 0 on one that cannot read, port 0 of a register file included.
bit          mp_func_watch;
int unsigned mp_func_errors;

initial begin
  mp_func_watch  = 1'b0;
  mp_func_errors = 0;
end

function automatic void mp_func_error(input string message);
  mp_func_errors++;
  if (mp_func_errors <= MpReportLimit) error({"port transparency: ", message});
  else errors++;
endfunction

function automatic void mp_func_sample();
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    kz_ref_word_t         data_bits;
    logic [KZ_ADDR_W-1:0] addr_bits;
    data_bits = kz_ref_low_bits(MEM_CFG[mem].width);
    addr_bits = KZ_ADDR_W'((1 << MEM_CFG[mem].depth_log2) - 1);
    if (lock[mem] !== 1'b0) begin
      mp_func_error($sformatf("mem %0d lock_o=%b", mem, lock[mem]));
      continue;
    end
    if (!kz_port_reads(MEM_CFG[mem], 0) && sys_rdata[mem] !== '0) begin
      mp_func_error($sformatf(
                    "mem %0d port 0 cannot read but sys_rdata_o is 0x%0h", mem, sys_rdata[mem]));
    end
    for (int unsigned port = 1; port < KZ_PORTS_MAX; port++) begin
      kz_sys_req_t      sys;
      kz_mem_port_req_t pins;
      kz_ref_word_t     want_data;
      kz_ref_word_t     want_mask;
      logic             want_we;
      pins = mem_port_req[mem][port];
      if (port >= mp_port_count(mem)) begin
        if (pins !== '0 || sys_port_rdata[mem][port] !== '0) begin
          mp_func_error($sformatf("mem %0d has no port %0d but drives it", mem, port));
        end
        continue;
      end
      sys       = sys_port_req[mem][port];
      want_we   = kz_port_writes(MEM_CFG[mem], port) ? sys.we : 1'b0;
      want_data = kz_port_writes(MEM_CFG[mem], port) ? kz_ref_word_t'(sys.wdata) & data_bits : '0;
      want_mask = kz_port_writes(MEM_CFG[mem], port) ? kz_ref_word_t'(sys.wmask) & data_bits : '0;
      if (pins.ce !== sys.ce || pins.we !== want_we || pins.spare_row !== 1'b0 ||
          (pins.addr & addr_bits) !== (sys.addr & addr_bits) ||
          (pins.wdata & data_bits) !== want_data || (pins.wmask & data_bits) !== want_mask ||
          (pins.wdata & ~kz_ref_low_bits(
              KZ_DATA_W
          )) !== '0 || (pins.wmask & ~kz_ref_low_bits(
              KZ_DATA_W
          )) !== '0) begin
        mp_func_error($sformatf(
                      "mem %0d port %0d pins ce=%b we=%b addr=0x%0h wdata=0x%0h wmask=0x%0h, system ce=%b we=%b addr=0x%0h wdata=0x%0h wmask=0x%0h",
                      mem,
                      port,
                      pins.ce,
                      pins.we,
                      pins.addr,
                      pins.wdata,
                      pins.wmask,
                      sys.ce,
                      sys.we,
                      sys.addr,
                      sys.wdata,
                      sys.wmask
                      ));
      end
      if (sys_port_rdata[mem][port] !== (kz_port_reads(
              MEM_CFG[mem], port
          ) ? KZ_DATA_W'(mem_port_rdata[mem][port] & data_bits) : '0)) begin
        mp_func_error($sformatf(
                      "mem %0d port %0d system read data 0x%0h, memory 0x%0h",
                      mem,
                      port,
                      sys_port_rdata[mem][port],
                      mem_port_rdata[mem][port]
                      ));
      end
    end
  end
endfunction

always @(posedge clk_i) begin
  if (mp_func_watch && rst_ni === 1'b1) mp_func_sample();
end

// Writes one word through every write port and reads each back through
// every read port
task automatic mp_port_round_trip(input string label, input int unsigned mem);
  /* verilator no_inline_task */
  logic [KZ_DATA_W-1:0] data;
  logic [KZ_DATA_W-1:0] seen;
  int unsigned          addr;
  for (int unsigned writer = 0; writer < mp_port_count(mem); writer++) begin
    if (!kz_port_writes(MEM_CFG[mem], writer)) continue;
    addr = $urandom_range((1 << MEM_CFG[mem].depth_log2) - 1);
    data = KZ_DATA_W'({$urandom(), $urandom(), $urandom()}) &
        ((KZ_DATA_W'(1) << MEM_CFG[mem].width) - KZ_DATA_W'(1));
    mp_sys_write(mem, writer, addr, data);
    for (int unsigned reader = 0; reader < mp_port_count(mem); reader++) begin
      if (!kz_port_reads(MEM_CFG[mem], reader)) continue;
      mp_sys_read(mem, reader, addr, seen);
      check(seen === data, $sformatf(
            "%s: mem %0d word 0x%0h written through port %0d reads 0x%0h through port %0d, expected 0x%0h",
            label,
            mem,
            addr,
            writer,
            seen,
            reader,
            data
            ));
    end
  end
endtask

task automatic mp_functional_ports();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_record_t records[$];
  bit         serial_done;

  mp_watch_start('1);
  mp_func_watch = 1'b1;
  u_sys.start_random(~MpKindsMask);
  serial_done = 1'b0;
  fork
    begin
      // Serial traffic of every kind but a run and the external-test modes
      for (int unsigned round = 0; round < 12; round++) begin
        setup = kz_setup_t'({$urandom(), $urandom(), $urandom()});
        u_wsp.write_setup(setup);
        march_serial_noise(4, setup);
        u_wsp.drain_records(records, 2);
        u_wsp.run_cmd(KZ_CMD_RELEASE);
        u_wsp.run_cmd(KZ_CMD_CLEAR);
        u_wsp.wir1(kz_wir_e'(4'hC));
        u_wsp.idle(3);
        u_wsp.wir1(KZ_WIR_BYPASS);
      end
      serial_done = 1'b1;
    end
    begin
      while (!serial_done) begin
        for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
          if (MpKindsMask[mem]) mp_port_round_trip("while shifting", mem);
        end
      end
    end
  join
  u_sys.stop_random();
  mp_func_watch = 1'b0;
  mp_watch      = 1'b0;
  check(records.size() == 0, "records without a run");
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
      check(mp_ce[mem][port] > 0, $sformatf("mem %0d port %0d carried no request", mem, port));
    end
  end
  check(lock === '0, $sformatf("lock_o 0x%04h without a run", lock));
endtask

// -----------------------------------------------------------------------------
// Run control in port pass 1
// -----------------------------------------------------------------------------
// Under a cap of 2 memories 0, 5 and 6 run one at a time, pass 0 in
// sessions 0 to 2 and pass 1 in sessions 3 to 5. The events come in session
// 4, pass 1 of memory 5, so that session 5, the only user of port 2 of
// memory 6, never starts.
localparam int unsigned MpPassOneSession = 4;

function automatic kz_setup_t mp_pass_one_setup();
  kz_setup_t setup;
  setup        = march_setup(MpPassOneMask, 1, 4'b1111);
  setup.budget = 2;
  return setup;
endfunction

// Starts the run and returns once memory 5 has run some way through port 1
task automatic mp_pass_one_start(input kz_setup_t setup, input bit prefix_only,
                                 output longint unsigned run_sent);
  /* verilator no_inline_task */
  longint unsigned start;
  march_model.run(setup);
  check(
      march_model.sessions.size() == 6 && march_model.sessions[MpPassOneSession] ==
        KZ_NUM_MEMS'(1) << MpTwoPort && march_model.session_passes[MpPassOneSession] == 1,
      "the model plans the pass 1 run otherwise");
  kz_op_check.arm(march_model, prefix_only);
  mp_watch_start(setup.mem_mask);
  march_start(setup);
  run_sent = clk_cycles;
  start    = clk_cycles;
  while (mp_ce[MpTwoPort][1] < 200 && clk_cycles - start < 2_000_000) @(posedge clk_i);
  check(mp_ce[MpTwoPort][1] >= 200, "pass 1 of mem 5 did not start");
endtask

// Nothing of session 5 reached the pins
function automatic void mp_check_no_later(input string label);
  check(mp_ce[MpTwoRead][2] == 0, $sformatf(
        "%s: port 2 of mem 6 made %0d accesses after the run ended in session 4",
        label,
        mp_ce[MpTwoRead][2]
        ));
endfunction

task automatic mp_abort_pass1();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  kz_record_t      records[$];
  longint unsigned run_sent;
  longint unsigned abort_sent;

  setup = mp_pass_one_setup();
  mp_pass_one_start(setup, 1'b1, run_sent);
  u_wsp.run_cmd(KZ_CMD_ABORT);
  abort_sent = clk_cycles;
  march_finish(setup, records, status);
  mp_watch = 1'b0;
  check(status.aborted && !status.go && !status.stopped && status.errors == '0, $sformatf(
        "abort in pass 1: %s", kz_status_str(status)));
  check(status.session == MpPassOneSession && status.session_count == 6, $sformatf(
        "abort in pass 1: session %0d of %0d", status.session, status.session_count));
  check(
      longint'(status.run_cycles) <= longint'(abort_sent - run_sent + MpAbortBound + MpCommandSkew),
      $sformatf(
      "abort in pass 1: run_cycles %0d, abort sent %0d cycles after the run",
      status.run_cycles,
      abort_sent - run_sent
      ));
  mp_check_no_later("abort in pass 1");

  // The memories stay owned and the next run passes
  march_run("after the abort", march_setup(MpPassOneMask, 6), status);
  march_release();
endtask

task automatic mp_serial_pass1_one(input kz_wir_e code);
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  longint unsigned run_sent;
  string           label;
  string           messages[$];

  label = (code == KZ_WIR_EXTEST) ? "WS_EXTEST in pass 1" : "WS_INTEST_RING in pass 1";
  setup = mp_pass_one_setup();
  mp_pass_one_start(setup, 1'b1, run_sent);
  expect_no_access = ~setup.mem_mask;
  kz_func_state.serial = 1'b1;
  extest_enter(code, ExtestBusySwitch);
  mp_watch = 1'b0;
  kz_op_check.disarm(messages);
  foreach (messages[i]) error($sformatf("%s: %s", label, messages[i]));
  expect_no_access = '1;
  check(lock === '1, $sformatf("%s: lock_o 0x%04h in the mode", label, lock));
  extest_leave(KZ_WIR_SETUP);
  wait_clk(4);
  expect_no_access          = '0;
  kz_func_state.serial      = 1'b0;
  march_owned               = march_owned | setup.mem_mask;
  kz_func_state.run_mask    = '0;
  kz_func_state.owned       = march_owned;
  kz_func_state.owned_known = 1'b1;
  u_wsp.idle(KZ_TB_STATUS_AGE + 2);
  u_wsp.read_status(status);
  check(
      status.done && status.aborted && !status.go &&
        status.errors == KZ_ERR_W'(1) << KZ_ERR_SERIAL_ABORT && status.owned == march_owned &&
        status.session == MpPassOneSession,
      $sformatf(
      "%s: %s session %0d errors 0x%05h",
      label,
      kz_status_str(
          status
      ),
      status.session,
      status.errors
      ));
  mp_check_no_later(label);
  check(lock === march_owned, $sformatf("%s: lock_o 0x%04h after leaving the mode", label, lock));
  u_wsp.run_cmd(KZ_CMD_CLEAR);
  march_model.clear_errors();
endtask

task automatic mp_serial_pass1();
  /* verilator no_inline_task */
  kz_status_t status;
  mp_serial_pass1_one(KZ_WIR_EXTEST);
  mp_serial_pass1_one(KZ_WIR_INTEST_RING);
  march_run("after the serial aborts", march_setup(MpPassOneMask, 1), status);
  march_release();
endtask

// rst_ni in pass 1: CE and WE of every port fall in the same instant
bit mp_reset_watch;
event mp_reset_event;

initial mp_reset_watch = 1'b0;

always @(posedge clk_i or negedge rst_ni) begin
  if (mp_reset_watch && rst_ni === 1'b0)->mp_reset_event;
end

always begin
  @(mp_reset_event);
  #0.1;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    for (int unsigned port = 1; port < KZ_PORTS_MAX; port++) begin
      if (mem_port_req[mem][port].ce !== 1'b0 || mem_port_req[mem][port].we !== 1'b0) begin
        mp_pin_error($sformatf(
                     "mem %0d port %0d ce=%b we=%b in reset",
                     mem,
                     port,
                     mem_port_req[mem][port].ce,
                     mem_port_req[mem][port].we
                     ));
      end
    end
  end
end

task automatic mp_rst_pass1();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  longint unsigned run_sent;
  longint unsigned released;
  longint unsigned ready_edge;
  string           messages[$];

  setup = mp_pass_one_setup();
  mp_pass_one_start(setup, 1'b1, run_sent);

  // Clear the run mask on a falling edge, so that the transparency monitor
  // never samples the running pins without it
  @(negedge clk_i);
  mp_reset_watch         = 1'b1;
  kz_func_state.run_mask = '0;
  reset_core();
  released = clk_cycles;
  mp_reset_watch = 1'b0;
  mp_watch       = 1'b0;
  kz_op_check.disarm(messages);
  foreach (messages[i]) error(messages[i]);
  march_model.reset();
  march_owned               = '0;
  kz_func_state.owned       = '0;
  kz_func_state.owned_known = 1'b1;
  wait_repair_load("rst_ni in pass 1", released, ready_edge);
  mp_check_no_later("rst_ni in pass 1");
  check(lock === '0, $sformatf("rst_ni in pass 1: lock_o 0x%04h after the load", lock));

  // Every port works in function, and a new run starts from sequence 0
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (MpKindsMask[mem]) mp_port_round_trip("after rst_ni", mem);
  end
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) u_sys.forget(mem);
  mp_add_fault(MpTwoRead, kz_stuck_at(kz_cell(1'b0, 'h44, 2), 1'b1));
  march_run("after rst_ni", march_setup(MpPassOneMask, 6), status);
  check(march_model.records.size() > 0 && march_model.records[0].seq == 0,
        "after rst_ni: the model expects records numbered from 0");
  march_release();
endtask

// wrstn_i in pass 1: the run goes on through every remaining session
task automatic mp_wrstn_pass1();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  kz_record_t      records[$];
  longint unsigned run_sent;

  mp_add_fault(MpTwoRead, kz_stuck_at(kz_cell(1'b0, 'h21, 5), 1'b0));
  setup = mp_pass_one_setup();
  mp_pass_one_start(setup, 1'b0, run_sent);
  u_wsp.pulse_wrstn(3);
  u_wsp.idle(4);
  march_finish(setup, records, status);
  mp_watch = 1'b0;
  march_check("wrstn_i in pass 1", status, records);
  check(mp_ce[MpTwoRead][2] > 0 && status.session == 5, $sformatf(
        "wrstn_i in pass 1: session 5 did not run (session %0d)", status.session));
  march_release();
endtask

// -----------------------------------------------------------------------------
// First access after each reset
// -----------------------------------------------------------------------------
// Ports that write take a write and the others a read. Port 1 of the
// two-port SRAM reads, so that both roles meet on one memory.
function automatic bit mp_first_writes(input int unsigned mem, input int unsigned port);
  if (MEM_CFG[mem].rw_ports == 2 && port == 1) return 1'b0;
  return kz_port_writes(MEM_CFG[mem], port);
endfunction

task automatic mp_first_access();
  /* verilator no_inline_task */
  kz_sys_req_t          request;
  logic [KZ_DATA_W-1:0] stored[KZ_NUM_MEMS][KZ_PORTS_MAX];
  logic [KZ_DATA_W-1:0] written[KZ_NUM_MEMS][KZ_PORTS_MAX];
  logic [KZ_DATA_W-1:0] seen;
  logic [KZ_DATA_W-1:0] data_bits;
  int unsigned          writes_before[KZ_NUM_MEMS];
  int unsigned          reads_before[KZ_NUM_MEMS];
  int unsigned          write_ports[KZ_NUM_MEMS];
  int unsigned          read_ports[KZ_NUM_MEMS];
  longint unsigned      released;
  longint unsigned      ready_edge;
  longint unsigned      first_free;
  longint unsigned      held_from;
  longint unsigned      held_to;

  // Words for the reads, written through port 0 beforehand
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!MpKindsMask[mem]) continue;
    data_bits        = (KZ_DATA_W'(1) << MEM_CFG[mem].width) - KZ_DATA_W'(1);
    write_ports[mem] = 0;
    read_ports[mem]  = 0;
    for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
      stored[mem][port]  = KZ_DATA_W'({$urandom(), $urandom(), $urandom()}) & data_bits;
      written[mem][port] = KZ_DATA_W'({$urandom(), $urandom(), $urandom()}) & data_bits;
      if (mp_first_writes(mem, port)) write_ports[mem]++;
      else begin
        read_ports[mem]++;
        mp_sys_write(mem, 0, 'h30 + port, stored[mem][port]);
      end
    end
  end

  // rst_ni with every request held from the start of the reset
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    writes_before[mem] = mem_writes[mem];
    reads_before[mem]  = mem_reads[mem];
  end
  expect_no_access = '1;
  mp_watch_start(MpKindsMask);
  fork
    reset_core();
    begin
      @(negedge clk_i);
      for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
        if (!MpKindsMask[mem]) continue;
        for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
          request       = '0;
          request.ce    = 1'b1;
          request.we    = mp_first_writes(mem, port);
          request.addr  = KZ_ADDR_W'(request.we ? 'h10 + port : 'h30 + port);
          request.wdata = request.we ? written[mem][port] : '0;
          request.wmask = request.we ? '1 : '0;
          mp_sys_hold(mem, port, request);
        end
      end
    end
  join
  released = clk_cycles;
  wait_repair_load("held requests through rst_ni", released, ready_edge);
  expect_no_access = '0;
  first_free       = clk_cycles;

  // The first edge with the memories released carries every request, and
  // the reads of latency 1 are out at the falling edge after it
  @(negedge clk_i);
  @(negedge clk_i);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!MpKindsMask[mem]) continue;
    for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
      if (mp_first_writes(mem, port)) continue;
      check(mp_sys_rdata(mem, port) === stored[mem][port], $sformatf(
            "after rst_ni: mem %0d port %0d read 0x%0h in the first cycle, expected 0x%0h",
            mem,
            port,
            mp_sys_rdata(
                mem, port
            ),
            stored[mem][port]
            ));
    end
  end
  mp_sys_drop();
  mp_watch = 1'b0;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!MpKindsMask[mem]) continue;
    check(
        mem_writes[mem] - writes_before[mem] == write_ports[mem] &&
          mem_reads[mem] - reads_before[mem] == read_ports[mem],
        $sformatf(
        "after rst_ni: mem %0d made %0d writes and %0d reads, expected %0d and %0d",
        mem,
        mem_writes[mem] - writes_before[mem],
        mem_reads[mem] - reads_before[mem],
        write_ports[mem],
        read_ports[mem]
        ));
    for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
      check(mp_ce[mem][port] == 1 && mp_first_ce[mem][port] == first_free, $sformatf(
            "after rst_ni: mem %0d port %0d made %0d accesses, first at cycle %0d, released at %0d",
            mem,
            port,
            mp_ce[mem][port],
            mp_first_ce[mem][port],
            first_free
            ));
      if (mp_first_writes(mem, port)) begin
        mp_sys_readback(mem, 'h10 + port, seen);
        check(seen === written[mem][port], $sformatf(
              "after rst_ni: mem %0d word 0x%0h written in the first cycle reads 0x%0h, expected 0x%0h",
              mem,
              'h10 + port,
              seen,
              written[mem][port]
              ));
      end
    end
  end

  // wrstn_i while every port carries a request in every cycle
  mp_watch_start(MpKindsMask);
  mp_func_watch = 1'b1;
  @(negedge clk_i);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!MpKindsMask[mem]) continue;
    for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
      request       = '0;
      request.ce    = 1'b1;
      request.we    = mp_first_writes(mem, port);
      request.addr  = KZ_ADDR_W'(request.we ? 'h18 + port : 'h30 + port);
      request.wdata = request.we ? written[mem][port] : '0;
      request.wmask = request.we ? '1 : '0;
      mp_sys_hold(mem, port, request);
    end
  end
  held_from = clk_cycles;
  u_wsp.pulse_wrstn(3);
  repeat (2) @(posedge wrck_i);
  wait_clk(4);
  @(negedge clk_i);
  mp_sys_drop();
  held_to       = clk_cycles;
  mp_func_watch = 1'b0;
  mp_watch      = 1'b0;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!MpKindsMask[mem]) continue;
    for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
      check(mp_ce[mem][port] == held_to - held_from, $sformatf(
            "wrstn_i: mem %0d port %0d made %0d accesses in %0d cycles of requests",
            mem,
            port,
            mp_ce[mem][port],
            held_to - held_from
            ));
    end
  end
  check(lock === '0, $sformatf("wrstn_i: lock_o 0x%04h", lock));
endtask

// -----------------------------------------------------------------------------
// Random runs with mixed kinds
// -----------------------------------------------------------------------------
// Memories of up to 2,048 words, so that a run stays short
localparam logic [KZ_NUM_MEMS-1:0] MpRandomPool = 16'hDD79;

// Valid programs with companions: the lane program, March C- with
// companions beside reads only, and one with a pause
function automatic void mp_random_program(input int unsigned pick, ref logic [31:0] insns[$],
                                          ref kz_comp_word_t comps[$]);
  case (pick)
    0: mp_lane_program(insns, comps);
    1: begin
      insns = '{
          kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W1),
          kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R1, KZ_UOP_W0, KZ_UOP_R0),
          kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0, KZ_UOP_W1),
          kz_ref_loop(0),
          kz_ref_end()
      };
      comps = '{
          '0,
          mp_comp_word(mp_comp(KZ_COMP_NEXT, 1'b1, 1'b1), mp_comp(KZ_COMP_NONE)),
          mp_comp_word(mp_comp(KZ_COMP_SAME)),
          '0,
          '0
      };
      comps[1][2] = mp_comp(KZ_COMP_SAME);
    end
    default: begin
      insns = '{
          kz_ref_elem(KZ_DIR_UP, KZ_UOP_W0),
          kz_ref_pause(),
          kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0, KZ_UOP_W1),
          kz_ref_elem(KZ_DIR_DOWN, KZ_UOP_R1),
          kz_ref_end()
      };
      comps = '{
          '0,
          '0,
          mp_comp_word(mp_comp(KZ_COMP_SAME), mp_comp(KZ_COMP_NEXT)),
          mp_comp_word(mp_comp(KZ_COMP_NEXT, 1'b1, 1'b1)),
          '0
      };
    end
  endcase
endfunction

// A fault of a random class on a random memory of the mask
function automatic void mp_random_fault(input logic [KZ_NUM_MEMS-1:0] mask);
  int unsigned mem;
  int unsigned words;
  int unsigned addr;
  int unsigned bit_index;
  int unsigned port;
  do mem = $urandom_range(KZ_NUM_MEMS - 1); while (!mask[mem]);
  words     = 1 << MEM_CFG[mem].depth_log2;
  addr      = $urandom_range(words - 2);
  bit_index = $urandom_range(int'(MEM_CFG[mem].width) - 1);
  port      = $urandom_range(mp_port_count(mem) - 1);
  case (($urandom_range(
      5
  ) < 2 || mp_port_count(
      mem
  ) == 1) ? 0 : $urandom_range(
      1, 5
  ))
    0:       mp_add_fault(mem, kz_stuck_at(kz_cell(1'b0, addr, bit_index), 1'($urandom())));
    1: begin
      port = mp_read_port(mem) + $urandom_range(mp_port_count(mem) - 1 - mp_read_port(mem));
      mp_add_fault(mem, kz_data_out(port, bit_index, 1'($urandom())));
    end
    2:       mp_add_fault(mem, kz_port_decoder(port, 1'b0, addr, $urandom_range(words - 1)));
    3:       mp_add_fault(mem, kz_write_read(addr, addr + 1, bit_index));
    4:       mp_add_fault(mem, kz_read_read(addr, addr + 1, bit_index));
    default: mp_add_fault(mem, kz_double_read(kz_cell(1'b0, addr, bit_index)));
  endcase
endfunction

task automatic mp_random();
  /* verilator no_inline_task */
  logic   [31:0]          insns[$];
  kz_comp_word_t          comps[$];
  kz_setup_t              setup;
  kz_status_t             status;
  kz_record_t             records[$];
  logic [KZ_NUM_MEMS-1:0] mask;
  int unsigned            algs[6] = '{0, 1, 2, 3, 4, 6};

  for (int unsigned run = 0; run < MpRandomRuns; run++) begin
    string label;
    march_clear_faults();
    do begin
      mask = KZ_NUM_MEMS'($urandom()) & MpRandomPool;
    end while ((mask & MpKindsMask) == '0);
    setup       = march_setup(mask, algs[$urandom_range(5)], 4'($urandom_range(1, 15)));
    setup.order = kz_order_e'($urandom_range(1));
    if ($urandom_range(1)) setup.budget = KZ_BUDGET_W'($urandom_range(2, 8));
    if (setup.alg == 3) setup.bg_set = KZ_BG_SOLID;
    if ($countones(setup.bg_set) > 2) setup.bg_set &= 4'b0011;
    if (setup.alg == 0) begin
      mp_random_program($urandom_range(2), insns, comps);
      mp_load(insns, comps);
      setup.companions   = 1'b1;
      setup.pause_cycles = 64;
    end
    if ($urandom_range(3) == 0) begin
      setup.stop_mode  = KZ_STOP_NTH;
      setup.stop_count = KZ_COUNT_W'($urandom_range(1, 40));
    end
    repeat ($urandom_range(3)) mp_random_fault(mask);

    // A stuck port fails nearly every read, too many records to drain
    foreach (kz_fault_list[mem]) begin
      foreach (kz_fault_list[mem][i]) begin
        if (kz_fault_list[mem][i].kind == KZ_FAULT_DATA_OUT) setup.record_en = 1'b0;
      end
    end
    label = $sformatf(
        "random %0d mask 0x%04h alg %0d bg %04b order %0d budget %0d",
        run,
        mask,
        setup.alg,
        setup.bg_set,
        setup.order,
        setup.budget
    );
    mp_run(label, setup, status, records);
    if (march_model.fail_mask == '0 && setup.pause_cycles == 0) mp_check_segments(label);
    if (run % 2 == 1) march_release();
  end
  march_release();
endtask

// -----------------------------------------------------------------------------
// Cycle targets
// -----------------------------------------------------------------------------
task automatic mp_cminus_2rw_time();
  /* verilator no_inline_task */
  kz_status_t      status;
  longint unsigned depth;
  depth = 1 << MEM_CFG[MpTwoPort].depth_log2;
  mp_clean_run("march c- mem 5", march_setup(KZ_NUM_MEMS'(1) << MpTwoPort, 1), status);
  check(status.session_count == 2, $sformatf(
        "march c- mem 5: %0d sessions, one per port pass expected", status.session_count));
  march_target("mp_cminus_2rw_time", status.run_cycles, 20 * depth + MpTimeSlack);
endtask

// Algorithm 6 with a cap of 4, which holds the doubled weight of memory 5
task automatic mp_comp_2rw_time();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  longint unsigned plain;
  setup        = march_setup(KZ_NUM_MEMS'(1) << MpTwoPort, 1);
  setup.budget = KZ_BUDGET_W'(2 * MEM_CFG[MpTwoPort].weight);
  mp_clean_run("march c- mem 5", setup, status);
  plain     = status.run_cycles;
  setup.alg = 6;
  mp_clean_run("alg 6 mem 5", setup, status);
  check(status.session_count == 2, $sformatf("alg 6 mem 5: %0d sessions", status.session_count));
  march_target("mp_comp_2rw_time", status.run_cycles, plain);
endtask

// -----------------------------------------------------------------------------
// Companion words
// -----------------------------------------------------------------------------
// Written through KZ_UCODE and through UCODE_COMP, cleared by an instruction
// write, and refused with the word kept while a run is busy
task automatic mp_ucode_comp();
  /* verilator no_inline_task */
  logic   [31:0] insns[$];
  kz_comp_word_t comps[$];
  kz_setup_t     setup;
  kz_setup_t     busy_setup;
  kz_status_t    status;
  kz_record_t    records[$];
  logic   [31:0] unused;
  logic          slverr;

  // A program whose companions fail on a stuck read port
  mp_add_fault(MpTwoPort, kz_data_out(1, 4, 1'b1));
  insns = '{
      kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0),
      kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0, KZ_UOP_W1),
      kz_ref_elem(KZ_DIR_ANY, KZ_UOP_R1),
      kz_ref_end()
  };
  comps = '{
      '0,
      mp_comp_word(mp_comp(KZ_COMP_SAME), mp_comp(KZ_COMP_NEXT)),
      mp_comp_word(mp_comp(KZ_COMP_SAME, 1'b1, 1'b1)),
      '0
  };
  mp_load(insns, comps);
  setup           = mp_comp_setup(KZ_NUM_MEMS'(1) << MpTwoPort);
  setup.record_en = 1'b0;
  mp_run("companion words", setup, status, records);
  check(
      march_model.companion_reads[MpTwoPort] > 0 && status.fail_count[MpTwoPort] >
        KZ_COUNT_W'(1 << MEM_CFG[MpTwoPort].depth_log2),
      $sformatf("companion words: fail_count %0d", status.fail_count[MpTwoPort]));

  // An instruction write clears the companion word of its entry
  mp_ucode_write(2, insns[2]);
  march_model.load_ucode(2, insns[2]);
  mp_run("entry 2 rewritten", setup, status, records);

  // Companion writes from both ports while busy are refused
  busy_setup = march_setup(KZ_NUM_MEMS'(1) << MpTwoRead, 1, 4'b1111);
  march_model.run(busy_setup);
  kz_op_check.arm(march_model);
  march_start(busy_setup);
  u_wsp.idle(100);
  mp_ucode_write(1, '0, 1'b1);
  u_apb.set_gap(0, 0);
  apb_transfer(1'b1, KZ_REG_UCODE_COMP + KZ_APB_ADDR_W'(4), 32'h00FF_FFFF, unused, slverr);
  check(slverr === 1'b1, "UCODE_COMP write while busy taken");
  march_model.errors[KZ_ERR_UCODE_BUSY] = 1'b1;
  march_finish(busy_setup, records, status);
  march_check("companion writes while busy", status, records);
  u_wsp.run_cmd(KZ_CMD_CLEAR);
  march_model.clear_errors();
  mp_run("words kept", setup, status, records);

  // The same program written over APB and started over APB
  foreach (insns[i]) begin
    apb_transfer(1'b1, KZ_REG_UCODE + KZ_APB_ADDR_W'(4 * i), insns[i], unused, slverr);
    check(slverr === 1'b0, $sformatf("UCODE[%0d] write refused", i));
    march_model.load_ucode(i, insns[i]);
  end
  apb_transfer(1'b0, KZ_REG_UCODE_COMP + KZ_APB_ADDR_W'(4), '0, unused, slverr);
  check(slverr === 1'b0 && unused == '0, $sformatf(
        "UCODE_COMP read PSLVERR=%b PRDATA=0x%08h", slverr, unused));
  foreach (comps[i]) begin
    if (comps[i] == '0) continue;
    apb_transfer(1'b1, KZ_REG_UCODE_COMP + KZ_APB_ADDR_W'(4 * i), {8'hA5, 24'(comps[i])}, unused,
                 slverr);
    check(slverr === 1'b0, $sformatf("UCODE_COMP[%0d] write refused", i));
    march_model.load_ucode_comp(i, comps[i]);
  end
  march_release();
  apb_run("apb companion words", setup);
  check(
      apb_seen_fail_count[MpTwoPort] == march_model.fail_count[MpTwoPort] &&
        march_model.companion_reads[MpTwoPort] > 0,
      "apb companion words: companions not run");
  apb_release("apb companion words release");
endtask

// -----------------------------------------------------------------------------
// Stop on a fail beside a second fail of the same op
// -----------------------------------------------------------------------------
// A double-read cell in the last word of the two-port SRAM fails the read
// and the same companion of the last op of each session, so fails 1 and 2
// share an op at the end of pass 0 and fail 3 is the read of the last op of
// the run. Once fail n is seen at most MpStopTail ops follow, which at the
// end of pass 0 lie in the session of pass 1.
localparam int unsigned MpStopTail = 16;

task automatic mp_stop_double();
  /* verilator no_inline_task */
  kz_setup_t   setup;
  kz_status_t  status;
  kz_record_t  records[$];
  int unsigned last;
  int unsigned depth;

  depth = 1 << MEM_CFG[MpTwoPort].depth_log2;
  last  = depth - 1;
  mp_add_fault(MpTwoPort, kz_double_read(kz_cell(1'b0, last, 3)));
  march_model.tail_limit = MpStopTail;

  for (int unsigned nth = 1; nth <= 3; nth++) begin
    string           label;
    int unsigned     pass;
    longint unsigned after;
    kz_ctx_t         point;
    label            = $sformatf("stop on fail %0d", nth);
    setup            = march_setup(KZ_NUM_MEMS'(1) << MpTwoPort, 6);
    setup.stop_mode  = (nth == 1) ? KZ_STOP_FIRST : KZ_STOP_NTH;
    setup.stop_count = KZ_COUNT_W'(nth);
    mp_run(label, setup, status, records);
    pass = (nth - 1) / 2;

    // Fail n and the fails before it, every later one left out
    check(
        status.stopped && !status.aborted && status.fail_count[MpTwoPort] == KZ_COUNT_W'(nth) &&
          records.size() == nth,
        $sformatf(
        "%s: stopped %b fail_count %0d with %0d records",
        label,
        status.stopped,
        status.fail_count[MpTwoPort],
        records.size()
        ));
    foreach (records[i]) begin
      mp_pass_t ports;
      ports = mp_spec_pass(MpTwoPort, i / 2);
      check(
          records[i].seq == records[0].seq + KZ_SEQ_W'(i) && records[i].mem == MpTwoPort &&
            records[i].session == KZ_SESSION_W'(i / 2) && records[i].elem == 5 &&
            records[i].op_idx == 0 && records[i].uop == KZ_UOP_R0 &&
            records[i].addr == KZ_ADDR_W'(last) && records[i].companion == (i % 2 == 1) &&
            records[i].port == KZ_PORT_W'((i % 2 == 1) ? ports.comp_port : ports.read_port) &&
            records[i].syndrome == KZ_TDATA_W'(1 << 3),
          $sformatf("%s: record %0d is %s", label, i, kz_record_str(records[i])));
    end

    // Context of the op that held fail n
    point           = '0;
    point.session   = KZ_SESSION_W'(pass);
    point.port_pass = KZ_PORT_PASS_W'(pass);
    point.elem      = 5;
    point.uop       = KZ_UOP_R0;
    point.comp      = KZ_COMP_SAME;
    point.step      = KZ_STEP_W'(last);
    check(status.stop_point == point, $sformatf(
          "%s: stop_point 0x%0h, expected 0x%0h", label, status.stop_point, point));

    // Every session up to that op ran in full, and at most MpStopTail ops
    // came after it
    after = 0;
    foreach (mp_segments[s]) begin
      longint unsigned length;
      length = mp_segments[s].last - mp_segments[s].first + 1;
      if (s <= pass) begin
        check(length == 10 * depth, $sformatf(
              "%s: session %0d ran %0d cycles at the pins, March C- has %0d",
              label,
              s,
              length,
              10 * depth
              ));
      end else begin
        after += length;
      end
    end
    check(mp_segments.size() > pass && after <= MpStopTail, $sformatf(
          "%s: %0d ops after the op of fail %0d, %0d sessions at the pins",
          label,
          after,
          nth,
          mp_segments.size()
          ));
    $display("%t %s: %0d ops after the stop", $realtime, label, after);
  end
  march_release();
endtask

// -----------------------------------------------------------------------------
// Program error with fails pending
// -----------------------------------------------------------------------------
// Stuck read-data bits fail every read of element 1, which fills the FIFO.
// Element 2 holds a same companion beside a write, so the run ends once
// element 1 has been issued. Every fail of element 1 is counted, and the
// records form a prefix of the fail list, because the pending queue is
// dropped at the end.
task automatic mp_prog_error_fails();
  /* verilator no_inline_task */
  localparam logic [KZ_NUM_MEMS-1:0] Mask = KZ_NUM_MEMS'(1) << MpFourPort |
      KZ_NUM_MEMS'(1) << MpTwoRead;
  logic   [31:0] insns[$];
  kz_comp_word_t comps[$];
  kz_setup_t     setup;
  kz_status_t    status;
  kz_record_t    records[$];

  insns = '{
      kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0),
      kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0),
      kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0, KZ_UOP_W1),
      kz_ref_end()
  };
  comps = '{'0, '0, mp_comp_word(mp_comp(KZ_COMP_NONE), mp_comp(KZ_COMP_SAME)), '0};
  mp_load(insns, comps);
  mp_add_fault(MpFourPort, kz_data_out(2, 1, 1'b1));
  mp_add_fault(MpTwoRead, kz_data_out(1, 6, 1'b1));

  for (int record_en = 1; record_en >= 0; record_en--) begin
    string  label;
    string  messages[$];
    label            = $sformatf("record_en %0d", record_en);
    setup            = mp_comp_setup(Mask);
    setup.record_en  = 1'(record_en);
    u_wsp.run_cmd(KZ_CMD_CLEAR);
    march_model.clear_errors();
    march_model.run(setup);
    check(
        march_model.program_error && march_model.fail_count[MpFourPort] == 64 &&
            march_model.fail_count[MpTwoRead] == 256,
        $sformatf(
        "%s: the model gives program error %b and %0d and %0d fails",
        label,
        march_model.program_error,
        march_model.fail_count[MpFourPort],
        march_model.fail_count[MpTwoRead]
        ));
    kz_op_check.arm(march_model);
    mp_watch_start(Mask);
    records.delete();
    march_start(setup);
    march_finish(setup, records, status);
    mp_watch = 1'b0;

    check(
        status.done && !status.busy && status.aborted && !status.go && !status.stopped &&
          status.errors == KZ_ERR_W'(1) << KZ_ERR_PROGRAM,
        $sformatf("%s: %s errors 0x%05h", label, kz_status_str(status), status.errors));
    check(status.fail_mask == march_model.fail_mask, $sformatf(
          "%s: fail_mask 0x%04h, expected 0x%04h", label, status.fail_mask, march_model.fail_mask));
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      check(status.fail_count[mem] == KZ_COUNT_W'(march_model.fail_count[mem]), $sformatf(
            "%s: mem %0d fail_count %0d, every fail of element 1 gives %0d",
            label,
            mem,
            status.fail_count[mem],
            march_model.fail_count[mem]
            ));
    end
    check(status.record_count == 0 && !status.records_waiting, $sformatf(
          "%s: %0d records left after the drain", label, status.record_count));
    if (record_en == 0) begin
      check(records.size() == 0, $sformatf("%s: %0d records in go/no-go", label, records.size()));
    end else begin
      check(status.frozen_cycles != '0, $sformatf("%s: issue never froze", label));
      check(records.size() <= march_model.records.size(), $sformatf(
            "%s: %0d records, the run has %0d fails",
            label,
            records.size(),
            march_model.records.size()
            ));
      foreach (records[i]) begin
        if (i >= march_model.records.size() || records[i] === march_model.records[i]) continue;
        error($sformatf(
              "%s: record %0d is %s, expected %s",
              label,
              i,
              kz_record_str(
                  records[i]
              ),
              kz_record_str(
                  march_model.records[i]
              )
              ));
        break;
      end
    end

    // Element 1 in full, nothing of element 2 or of pass 1
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      check(mp_ce_total(mem) == march_model.accesses[mem].size(), $sformatf(
            "%s: mem %0d made %0d accesses, elements 0 and 1 give %0d",
            label,
            mem,
            mp_ce_total(
                mem
            ),
            march_model.accesses[mem].size()
            ));
    end
    check(mp_ce[MpFourPort][1] == 0 && mp_ce[MpFourPort][3] == 0 && mp_ce[MpTwoRead][2] == 0,
          $sformatf("%s: a port of pass 1 was accessed", label));
    $display("%t %s: %0d of %0d fails recorded, frozen %0d cycles", $realtime, label,
             records.size(), march_model.records.size(), status.frozen_cycles);
  end
  march_release();
endtask

// -----------------------------------------------------------------------------
// Program checks without a multi-port memory
// -----------------------------------------------------------------------------
// The checks depend on the program and the setup alone, so a single-port
// memory finds the same program errors. A memory whose companion port is
// its read port never gets a companion beside a read.
task automatic mp_prog_error_single_port();
  /* verilator no_inline_task */
  localparam logic [KZ_NUM_MEMS-1:0] Single = KZ_NUM_MEMS'(1) << MpSinglePort;
  localparam logic [KZ_NUM_MEMS-1:0] RegFile = KZ_NUM_MEMS'(1) << MpRegFile;
  logic   [31:0] insns[$];
  kz_comp_word_t comps[$];
  kz_setup_t     setup;
  kz_status_t    status;

  // A same companion beside a read, declared and not declared
  insns = '{kz_ref_elem(KZ_DIR_ANY, KZ_UOP_W0), kz_ref_elem(KZ_DIR_UP, KZ_UOP_R0), kz_ref_end()};
  comps = '{'0, mp_comp_word(mp_comp(KZ_COMP_SAME)), '0};
  mp_load(insns, comps);
  mp_prog_run("undeclared on 1RW", march_setup(Single, 0), 1'b1, status);
  mp_prog_run("declared on 1RW", mp_comp_setup(Single), 1'b0, status);
  check(march_model.companion_reads[MpSinglePort] == 0 && status.session_count == 1, $sformatf(
        "declared on 1RW: %0d companions, %0d sessions",
        march_model.companion_reads[MpSinglePort],
        status.session_count
        ));
  mp_prog_run("declared on 1R1W", mp_comp_setup(RegFile), 1'b0, status);
  check(march_model.companion_reads[MpRegFile] == 0 && mp_ce[MpRegFile][1] == 1024, $sformatf(
        "declared on 1R1W: %0d companions in the model, %0d reads through port 1",
        march_model.companion_reads[MpRegFile],
        mp_ce[MpRegFile][1]
        ));

  // A next companion in element 0, and a same companion beside a write
  comps = '{mp_comp_word(mp_comp(KZ_COMP_NEXT)), '0, '0};
  mp_load(insns, comps);
  mp_prog_run("next in element 0 on 1RW", mp_comp_setup(Single), 1'b1, status);
  check(mp_ce_total(MpSinglePort) == 0, "next in element 0 on 1RW: the memory was accessed");
  comps = '{mp_comp_word(mp_comp(KZ_COMP_SAME)), '0, '0};
  mp_load(insns, comps);
  mp_prog_run("same beside a write on 1RW", mp_comp_setup(Single), 1'b1, status);

  // Algorithm 6 runs as March C- on a single-port memory, and is refused
  // with raw like anywhere else
  setup = march_setup(Single, 6, 4'b0011);
  mp_prog_run("alg 6 on 1RW", setup, 1'b0, status);
  check(mp_ce[MpSinglePort][0] == 2 * 10 * 128 && march_model.companion_reads[MpSinglePort] == 0,
        $sformatf("alg 6 on 1RW: %0d accesses", mp_ce[MpSinglePort][0]));
  setup.raw = 1'b1;
  mp_refused("alg 6 raw on 1RW", setup, KZ_ERR_W'(1) << KZ_ERR_START_ALG);
  march_release();
endtask

// -----------------------------------------------------------------------------
// APB abort in port pass 1
// -----------------------------------------------------------------------------
task automatic mp_apb_abort_pass1();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  kz_record_t      records[$];
  longint unsigned run_sent;
  longint unsigned abort_sent;
  logic   [31:0]   unused;
  logic            slverr;

  u_apb.set_gap(0, 0);
  setup = mp_pass_one_setup();
  mp_pass_one_start(setup, 1'b1, run_sent);
  apb_transfer(1'b1, KZ_REG_CTRL, 32'(1) << KZ_CTRL_ABORT, unused, slverr);
  abort_sent = clk_cycles;
  check(slverr === 1'b0, "CTRL.abort of a WSP run refused");
  march_finish(setup, records, status);
  mp_watch = 1'b0;
  check(status.aborted && !status.go && !status.stopped && status.errors == '0, $sformatf(
        "APB abort in pass 1: %s errors 0x%05h", kz_status_str(status), status.errors));
  check(status.session == MpPassOneSession && status.session_count == 6, $sformatf(
        "APB abort in pass 1: session %0d of %0d", status.session, status.session_count));
  check(
      longint'(status.run_cycles) <= longint'(abort_sent - run_sent + MpAbortBound + MpCommandSkew),
      $sformatf(
      "APB abort in pass 1: run_cycles %0d, abort taken %0d cycles after the run was sent",
      status.run_cycles,
      abort_sent - run_sent
      ));
  mp_check_no_later("APB abort in pass 1");
  march_run("after the APB abort", march_setup(MpPassOneMask, 6), status);
  march_release();
endtask

// -----------------------------------------------------------------------------
// Spare-region runs across port passes
// -----------------------------------------------------------------------------
// Memories without spare rows idle through their sessions, so pass 1 runs
// memory 5 alone through port 1. A run of memories that all lack spare rows
// plans the same two sessions and touches no memory.
task automatic mp_spare_passes();
  /* verilator no_inline_task */
  localparam logic [KZ_NUM_MEMS-1:0] Idle = KZ_NUM_MEMS'(1) << MpFourPort |
      KZ_NUM_MEMS'(1) << MpTwoRead;
  kz_setup_t   setup;
  kz_status_t  status;
  kz_record_t  records[$];

  for (int unsigned order = 0; order < 2; order++) begin
    string label;
    label              = $sformatf("spare region order %0d", order);
    setup              = march_setup(MpKindsRunMask, 1, 4'b0011);
    setup.order        = kz_order_e'(order);
    setup.spare_region = 1'b1;
    mp_run(label, setup, status, records);
    check(status.go && status.session_count == 2 && status.session == 1, $sformatf(
          "%s: %s session %0d of %0d",
          label,
          kz_status_str(
              status
          ),
          status.session,
          status.session_count
          ));
    check(mp_segments.size() == 2, $sformatf(
          "%s: %0d sessions at the pins", label, mp_segments.size()));
    if (mp_segments.size() != 2) continue;
    check(
        mp_segments[0].mask == (MpKindsRunMask & ~Idle) && mp_segments[1].mask == KZ_NUM_MEMS'(1)
          << MpTwoPort,
        $sformatf(
        "%s: memories 0x%04h and 0x%04h at the pins",
        label,
        mp_segments[0].mask,
        mp_segments[1].mask
        ));
    check(
        mp_segments[0].ports[MpTwoPort] == 4'b0001 && mp_segments[1].ports[MpTwoPort] == 4'b0010 &&
            mp_segments[0].ports[MpRegFile] == 4'b0011,
        $sformatf(
        "%s: mem 5 used ports %04b and %04b, mem 10 %04b",
        label,
        mp_segments[0].ports[MpTwoPort],
        mp_segments[1].ports[MpTwoPort],
        mp_segments[0].ports[MpRegFile]
        ));
    foreach (mp_segments[s]) begin
      check(mp_segments[s].last - mp_segments[s].first + 1 == march_model.session_cycles[s],
            $sformatf(
            "%s: session %0d spans %0d cycles, expected %0d",
            label,
            s,
            mp_segments[s].last - mp_segments[s].first + 1,
            march_model.session_cycles[s]
            ));
    end
    check(mp_segments[1].first - mp_segments[0].last == MpSessionGap, $sformatf(
          "%s: session 1 starts %0d cycles after session 0",
          label,
          mp_segments[1].first - mp_segments[0].last
          ));
    check(mp_ce_total(MpFourPort) == 0 && mp_ce_total(MpTwoRead) == 0, $sformatf(
          "%s: a memory without spare rows was accessed", label));
  end

  // Elements without a step may pause issue, so the bound of a run over
  // depth n does not apply and run_cycles is only reported
  setup              = march_setup(Idle, 1, 4'b0011);
  setup.spare_region = 1'b1;
  march_model.run(setup);
  kz_op_check.arm(march_model);
  mp_watch_start('1);
  records.delete();
  march_start(setup);
  march_finish(setup, records, status);
  mp_watch = 1'b0;
  check(
      status.done && !status.busy && status.go && !status.aborted && !status.stopped &&
        status.fail_mask == '0 && status.errors == '0 && status.owned == march_owned &&
        records.size() == 0 && march_model.go,
      $sformatf(
      "no spare rows: %s errors 0x%05h, %0d records",
      kz_status_str(
          status
      ),
      status.errors,
      records.size()
      ));
  check(status.session_count == 2 && status.session == 1 && mp_segments.size() == 0, $sformatf(
        "no spare rows: session %0d of %0d, %0d stretches of accesses",
        status.session,
        status.session_count,
        mp_segments.size()
        ));
  $display("%t no spare rows: run_cycles=%0d", $realtime, status.run_cycles);
  march_release();
endtask

// -----------------------------------------------------------------------------
// Repair through every port
// -----------------------------------------------------------------------------
// Cell faults that the spares cover. After the soft repair the repair pins
// act on every port, so plain runs pass through both passes of memory 5 and
// with companions. The model carries no fault for those runs.
function automatic int unsigned mp_fail_count_of(input int unsigned mem);
  return march_model.fail_count[mem];
endfunction

task automatic mp_repair_ports();
  /* verilator no_inline_task */
  localparam logic [KZ_NUM_MEMS-1:0] Mask = KZ_NUM_MEMS'(1) << MpTwoPort |
      KZ_NUM_MEMS'(1) << MpRegFile;
  kz_setup_t  setup;
  kz_status_t status;

  march_add_fault(MpTwoPort, kz_stuck_at(kz_cell(1'b0, 'h123, 20), 1'b0));
  march_add_fault(MpTwoPort, kz_stuck_at(kz_cell(1'b0, 'h0A5, 7), 1'b1));
  march_add_fault(MpTwoPort, kz_stuck_at(kz_cell(1'b0, 'h0A6, 7), 1'b1));
  march_add_fault(MpRegFile, kz_stuck_at(kz_cell(1'b0, 'h2F0, 4), 1'b1));
  march_add_fault(MpRegFile, kz_stuck_at(kz_cell(1'b0, 'h011, 0), 1'b0));

  bira_run("spare region", bira_setup(Mask, 1'b1));
  bira_run("main array", bira_setup(Mask));
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!Mask[mem]) continue;
    check(bira_models[mem].sol.valid && bira_models[mem].sol.repairable, $sformatf(
          "main array: the model gives mem %0d no repairable solution", mem));
  end
  bira_soft_repair("soft repair");

  // raw acts on every port, so a raw run bypasses the repair also where
  // port 0 is idle and finds every fault again
  bira_run("raw after the repair", bira_setup(Mask));
  check(mp_fail_count_of(MpTwoPort) > 0 && mp_fail_count_of(MpRegFile) > 0,
        "raw after the repair: the model finds no fault");

  march_model.clear_faults();
  setup = march_setup(Mask, 1, 4'b0011);
  mp_clean_run("march c- repaired", setup, status);
  setup.alg   = 6;
  setup.order = KZ_ORDER_FAST_ROW;
  mp_clean_run("alg 6 repaired", setup, status);
  check(mp_ce[MpTwoPort][1] > 0 && mp_segments.size() == 2, $sformatf(
        "alg 6 repaired: %0d accesses of port 1, %0d sessions",
        mp_ce[MpTwoPort][1],
        mp_segments.size()
        ));
  march_release();
endtask

// -----------------------------------------------------------------------------
// Double fails on several memories at a full FIFO
// -----------------------------------------------------------------------------
// Sixteen neighbouring words stuck at 1 on four memories of one session fail
// reads and companions together, up to seven fails in one op, while the
// records leave at the WRCK rate
task automatic mp_double_fail_drain();
  /* verilator no_inline_task */
  localparam logic [KZ_NUM_MEMS-1:0] Mask = MpKindsMask;
  int unsigned mems[4] = '{MpFourPort, MpTwoPort, MpTwoRead, MpRegFile};
  int unsigned bits[4] = '{2, 9, 13, 5};
  kz_setup_t   setup;
  kz_status_t  status;
  kz_record_t  records[$];
  int unsigned group;
  int unsigned largest;

  foreach (mems[i]) begin
    for (int unsigned addr = 'h08; addr < 'h18; addr++) begin
      mp_add_fault(mems[i], kz_stuck_at(kz_cell(1'b0, addr, bits[i]), 1'b1));
    end
  end
  setup = march_setup(Mask, 6, 4'b0001);
  mp_run("double fails", setup, status, records);

  // Expected from the program: 128 fails per pass on memories 0, 5 and 6,
  // 80 on the register file with companions beside writes only
  check(records.size() == 3 * 2 * 128 + 80, $sformatf(
        "double fails: %0d records, the stuck words give %0d", records.size(), 3 * 2 * 128 + 80));
  check(status.frozen_cycles != '0, "double fails: issue never froze");
  for (int unsigned i = 1; i < records.size(); i++) begin
    if (records[i].seq != records[i-1].seq + 1'b1) begin
      error($sformatf("double fails: sequence %0d follows %0d", records[i].seq, records[i-1].seq));
      break;
    end
  end

  // Records of one op follow each other in memory order, the read of a
  // memory before its companion
  group   = 1;
  largest = 1;
  for (int unsigned i = 1; i < records.size(); i++) begin
    if (mp_same_op(
            records[i-1], records[i]
        ) && {records[i].mem, records[i].companion} >
            {records[i-1].mem, records[i-1].companion}) begin
      group++;
    end else begin
      group = 1;
    end
    if (group > largest) largest = group;
  end
  check(largest == 7, $sformatf("double fails: at most %0d records of one op, expected 7", largest
        ));
  $display("%t double fails: %0d records, frozen %0d cycles", $realtime, records.size(),
           status.frozen_cycles);
  march_release();
endtask

// -----------------------------------------------------------------------------
// Transparent run stopped in port pass 1
// -----------------------------------------------------------------------------
// Memory 5 alone runs a transparent March C- in two sessions. An abort in
// test-pass element 1 of pass 1 waits for the restore mark of element 2,
// and WS_EXTEST loaded at the same point ends the run at once and sets
// content_lost for the session. Neither gives a verdict for pass 1.
localparam int unsigned MpTmInto = 300;  // port 1 accesses into test-pass element 1

task automatic mp_tm_pass1_start(input kz_setup_t setup, input string label);
  /* verilator no_inline_task */
  longint unsigned start;
  longint unsigned target;
  int unsigned     depth;
  depth  = 1 << MEM_CFG[MpTwoPort].depth_log2;
  target = 5 * depth + MpTmInto;
  tm_fill(setup.mem_mask);
  tm_valid &= ~setup.mem_mask;
  mp_watch_start(setup.mem_mask);
  kz_func_state.owned_known = 1'b0;
  kz_func_state.run_mask    = setup.mem_mask | tm_owned;
  u_wsp.write_setup(setup);
  u_wsp.run_cmd(KZ_CMD_RUN);
  start = clk_cycles;
  while (mp_ce[MpTwoPort][1] < target && clk_cycles - start < 200_000) @(posedge clk_i);
  check(mp_ce[MpTwoPort][1] >= target, $sformatf("%s: pass 1 did not reach its test pass", label));
  check(mp_ce[MpTwoPort][0] == 14 * depth && mp_writes[MpTwoPort][0] == 4 * depth, $sformatf(
        "%s: pass 0 made %0d accesses and %0d writes through port 0, expected %0d and %0d",
        label,
        mp_ce[MpTwoPort][0],
        mp_writes[MpTwoPort][0],
        14 * depth,
        4 * depth
        ));
endtask

function automatic void mp_tm_settle(input logic [KZ_NUM_MEMS-1:0] mask);
  tm_owned                  = tm_owned | mask;
  kz_func_state.run_mask    = '0;
  kz_func_state.owned       = tm_owned;
  kz_func_state.owned_known = 1'b1;
endfunction

task automatic mp_tm_pass1();
  /* verilator no_inline_task */
  localparam logic [KZ_NUM_MEMS-1:0] Mask = KZ_NUM_MEMS'(1) << MpTwoPort;
  kz_setup_t       setup;
  kz_status_t      status;
  logic   [31:0]   word;
  logic            slverr;
  int unsigned     depth;
  int unsigned     frozen;

  depth = 1 << MEM_CFG[MpTwoPort].depth_log2;
  u_apb.set_gap(0, 0);
  setup = tm_setup(Mask, 1);

  // Abort, deferred to the end of element 2 of the test pass
  mp_tm_pass1_start(setup, "abort");
  u_wsp.run_cmd(KZ_CMD_ABORT);
  wait_clk(MpCommandSkew);
  apb_transfer(1'b0, KZ_REG_STATUS, '0, word, slverr);
  check(word[0] && word[KZ_APB_STATUS_PENDING] && word[KZ_APB_STATUS_TRANSP], $sformatf(
        "abort: STATUS 0x%08h after the abort, expected busy and abort_pending", word));
  tm_wait_done("abort", 100_000, status);
  mp_watch = 1'b0;
  mp_tm_settle(Mask);
  check(
      status.done && status.aborted && !status.go && !status.stopped && !status.abort_pending &&
        status.transparent && status.errors == '0 && status.fail_mask == '0 &&
        status.content_lost == '0 && status.session == 1 && status.session_count == 2,
      $sformatf(
      "abort: %s errors 0x%05h fail_mask 0x%04h content_lost 0x%04h session %0d of %0d",
      kz_status_str(
          status
      ),
      status.errors,
      status.fail_mask,
      status.content_lost,
      status.session,
      status.session_count
      ));
  check(mp_ce[MpTwoPort][1] == 9 * depth && mp_writes[MpTwoPort][1] == 2 * depth, $sformatf(
        "abort: port 1 made %0d accesses and %0d writes, elements 1 and 2 end after %0d and %0d",
        mp_ce[MpTwoPort][1],
        mp_writes[MpTwoPort][1],
        9 * depth,
        2 * depth
        ));
  check(mp_last_ce[MpTwoPort][0] < mp_first_ce[MpTwoPort][1], $sformatf(
        "abort: port 0 in use up to cycle %0d, port 1 from cycle %0d",
        mp_last_ce[MpTwoPort][0],
        mp_first_ce[MpTwoPort][1]
        ));
  check(content_risk === 1'b0, "abort: content_risk_o high after the run");
  tm_check_content(Mask, "abort");

  // WS_EXTEST at the same point
  mp_tm_pass1_start(setup, "WS_EXTEST");
  expect_no_access     = ~Mask;
  kz_func_state.serial = 1'b1;
  extest_enter(KZ_WIR_EXTEST, ExtestBusySwitch);
  frozen = mp_ce[MpTwoPort][1];
  wait_clk(MpAbortBound);
  apb_transfer(1'b0, KZ_REG_STATUS, '0, word, slverr);
  check(!word[0] && word[1] && word[7] && !word[2] && !word[KZ_APB_STATUS_PENDING], $sformatf(
        "WS_EXTEST: STATUS 0x%08h in the mode, expected done and aborted", word));
  apb_transfer(1'b0, KZ_REG_CONTENT_LOST, '0, word, slverr);
  check(word == 32'(Mask), $sformatf("WS_EXTEST: CONTENT_LOST 0x%08h", word));
  check(mp_ce[MpTwoPort][1] == frozen && mp_ce[MpTwoPort][1] < 9 * depth, $sformatf(
        "WS_EXTEST: port 1 made %0d accesses after the mode took effect, %0d before",
        mp_ce[MpTwoPort][1] - frozen,
        frozen
        ));
  mp_watch         = 1'b0;
  expect_no_access = '1;
  extest_leave(KZ_WIR_SETUP);
  wait_clk(4);
  expect_no_access     = '0;
  kz_func_state.serial = 1'b0;
  mp_tm_settle(Mask);
  u_wsp.idle(KZ_TB_STATUS_AGE + 2);
  u_wsp.read_status(status);
  check(
      status.done && status.aborted && !status.go && status.fail_mask == '0 &&
        status.content_lost == Mask && status.errors == KZ_ERR_W'(1) << KZ_ERR_SERIAL_ABORT &&
        status.session == 1 && !status.content_risk,
      $sformatf(
      "WS_EXTEST: %s errors 0x%05h fail_mask 0x%04h content_lost 0x%04h session %0d",
      kz_status_str(
          status
      ),
      status.errors,
      status.fail_mask,
      status.content_lost,
      status.session
      ));
  check(content_risk === 1'b0, "WS_EXTEST: content_risk_o high after the run");
  check(lock === tm_owned, $sformatf("WS_EXTEST: lock_o 0x%04h after leaving the mode", lock));
  u_wsp.run_cmd(KZ_CMD_CLEAR);
  u_wsp.idle(KZ_TB_STATUS_AGE + 2);
  u_wsp.read_status(status);
  check(status.content_lost == '0 && status.errors == '0, $sformatf(
        "clear: content_lost 0x%04h errors 0x%05h", status.content_lost, status.errors));
endtask

// -----------------------------------------------------------------------------
// Stop on a read whose companion field is not issued
// -----------------------------------------------------------------------------
// The first fail of algorithm 6 on the 1R1W register file and on a
// single-port memory is the R0 of word 0, whose next companion neither
// memory issues. The stop point still gives the field's kind.
task automatic mp_stop_unissued();
  /* verilator no_inline_task */
  int unsigned mems[2] = '{MpRegFile, MpSinglePort};
  int unsigned ports[2] = '{1, 0};
  kz_setup_t   setup;
  kz_status_t  status;
  kz_record_t  records[$];

  mp_add_fault(MpRegFile, kz_stuck_at(kz_cell(1'b0, 0, 3), 1'b1));
  mp_add_fault(MpSinglePort, kz_stuck_at(kz_cell(1'b0, 0, 5), 1'b1));
  march_model.tail_limit = MpStopTail;
  foreach (mems[i]) begin
    string label;
    label           = $sformatf("stop on mem %0d", mems[i]);
    setup           = march_setup(KZ_NUM_MEMS'(1) << mems[i], 6);
    setup.stop_mode = KZ_STOP_FIRST;
    mp_run(label, setup, status, records);
    check(
        records.size() == 1 && !records[0].companion && records[0].port == KZ_PORT_W'(ports[i]) &&
          records[0].elem == 1 && records[0].op_idx == 0 && records[0].addr == '0,
        $sformatf(
        "%s: records %0d, first %s",
        label,
        records.size(),
        (records.size() > 0) ? kz_record_str(
            records[0]
        ) : "missing"
        ));
    check(
        status.stopped && status.stop_point.comp == KZ_COMP_NEXT && status.stop_point.elem == 1 &&
          status.stop_point.op_idx == 0 && status.stop_point.step == '0 &&
          status.stop_point.port_pass == '0,
        $sformatf("%s: stopped %b stop_point 0x%0h", label, status.stopped, status.stop_point));
    check(mp_ce_total(mems[i]) <= (1 << MEM_CFG[mems[i]].depth_log2) + 1 + 2 * MpStopTail,
          $sformatf(
          "%s: %0d accesses, element 0 and the read of word 0 give %0d",
          label,
          mp_ce_total(
              mems[i]
          ),
          (1 << MEM_CFG[mems[i]].depth_log2) + 1
          ));
  end
  march_release();
endtask

// -----------------------------------------------------------------------------
// Commands while port pass 1 runs
// -----------------------------------------------------------------------------
// A KZ_SETUP update, a start, a microcode write and a release, all sent in
// session 4. The run keeps its setup and finishes every session, the start
// and the write are refused, and the release is applied when the run ends.
task automatic mp_pass1_commands();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_setup_t       other;
  kz_status_t      status;
  kz_status_t      peek;
  kz_record_t      records[$];
  string           messages[$];
  longint unsigned run_sent;

  setup = mp_pass_one_setup();
  mp_pass_one_start(setup, 1'b0, run_sent);
  other = march_setup(KZ_NUM_MEMS'(1) << MpSinglePort, 2);
  u_wsp.write_setup(other);
  u_wsp.run_cmd(KZ_CMD_RUN);
  mp_ucode_write(31, kz_ref_end());
  u_wsp.run_cmd(KZ_CMD_RELEASE);
  march_model.errors[KZ_ERR_START_BUSY] = 1'b1;
  march_model.errors[KZ_ERR_UCODE_BUSY] = 1'b1;
  u_wsp.idle(KZ_TB_STATUS_AGE + 2);
  u_wsp.peek_status(MpPeekSession, peek);
  check(peek.busy && peek.owned == setup.mem_mask && lock === setup.mem_mask, $sformatf(
        "commands in pass 1: busy %b owned 0x%04h lock_o 0x%04h after the release",
        peek.busy,
        peek.owned,
        lock
        ));
  check(peek.session >= MpPassOneSession, $sformatf(
        "commands in pass 1: sent in session %0d", peek.session));

  // The release takes effect at the end of the run
  march_wait_done(records, status);
  mp_watch                  = 1'b0;
  march_owned               = '0;
  kz_func_state.run_mask    = '0;
  kz_func_state.owned       = '0;
  kz_func_state.owned_known = 1'b1;
  kz_op_check.disarm(messages);
  foreach (messages[i]) error($sformatf("commands in pass 1: %s", messages[i]));
  march_check("commands in pass 1", status, records);
  check(lock === '0, $sformatf("commands in pass 1: lock_o 0x%04h after the run", lock));
  check(mp_ce[MpTwoRead][2] > 0 && status.session == 5 && status.go, $sformatf(
        "commands in pass 1: %s, session %0d", kz_status_str(status), status.session));
  u_wsp.run_cmd(KZ_CMD_CLEAR);
  march_model.clear_errors();
endtask

// -----------------------------------------------------------------------------
// Algorithm 6 started over APB
// -----------------------------------------------------------------------------
// The doubled weights under a cap of 4 give seven sessions, worked out here
// from the planning rule, and a stuck read-data bit of port 2 of the 2R1W
// register file fails in both passes
task automatic mp_apb_alg6();
  /* verilator no_inline_task */
  logic [KZ_NUM_MEMS-1:0] masks[7] = '{16'h0001, 16'h0020, 16'h0140, 16'h0400, 16'h0001, 16'h0020,
                                       16'h0040};
  kz_setup_t              setup;

  u_apb.set_gap(0, 0);
  mp_add_fault(MpTwoRead, kz_data_out(2, 4, 1'b1));
  setup        = march_setup(MpKindsRunMask, 6, 4'b0011, 1'b0);
  setup.budget = 4;
  apb_run("apb alg 6", setup);
  check(march_model.sessions.size() == 7, $sformatf(
        "apb alg 6: the model plans %0d sessions", march_model.sessions.size()));
  foreach (masks[s]) begin
    if (s >= march_model.sessions.size()) break;
    check(march_model.sessions[s] == masks[s] && march_model.session_passes[s] == ((s < 4) ? 0 : 1),
          $sformatf(
          "apb alg 6: the model plans session %0d as 0x%04h in pass %0d",
          s,
          march_model.sessions[s],
          march_model.session_passes[s]
          ));
  end
  check(apb_seen_fail_mask == KZ_NUM_MEMS'(1) << MpTwoRead, $sformatf(
        "apb alg 6: FAIL_MASK 0x%04h", apb_seen_fail_mask));
  apb_release("apb alg 6 release");
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_mp_test(input string name, output bit known);
  /* verilator no_inline_task */
  known = 1'b1;
  if (name.len() < 3 || name.substr(0, 2) != "mp_") begin
    known = 1'b0;
    return;
  end
  case (name)
    "mp_raw_repair", "mp_repair_ports":                  bira_begin();
    "mp_ring_conflict", "mp_extest_ports":               extest_begin();
    "mp_start_refusals", "mp_ucode_comp", "mp_apb_alg6": apb_begin();
    default:                                             march_begin();
  endcase
  march_model.power_budget = KZ_DEFAULT_BUDGET;
  case (name)
    "mp_cminus_kinds":           mp_cminus_kinds();
    "mp_comp_backgrounds":       mp_comp_backgrounds();
    "mp_fault_data_out":         mp_fault_data_out();
    "mp_fault_decoder":          mp_fault_decoder();
    "mp_fault_interport":        mp_fault_interport();
    "mp_both_reads":             mp_both_reads();
    "mp_rf_stuck_read_drain":    mp_rf_stuck_read_drain();
    "mp_stop_companion":         mp_stop_companion();
    "mp_raw_repair":             mp_raw_repair();
    "mp_start_refusals":         mp_start_refusals();
    "mp_prog_error_first":       mp_prog_error_first();
    "mp_prog_error_loop":        mp_prog_error_loop();
    "mp_prog_error_undeclared":  mp_prog_error_undeclared();
    "mp_prog_error_same_write":  mp_prog_error_same_write();
    "mp_prog_error_raw":         mp_prog_error_raw();
    "mp_session_weights":        mp_session_weights();
    "mp_transparent": begin
      tm_begin();
      mp_transparent();
    end
    "mp_ring_conflict":          mp_ring_conflict();
    "mp_extest_ports":           mp_extest_ports();
    "mp_functional_ports":       mp_functional_ports();
    "mp_abort_pass1":            mp_abort_pass1();
    "mp_serial_pass1":           mp_serial_pass1();
    "mp_rst_pass1":              mp_rst_pass1();
    "mp_wrstn_pass1":            mp_wrstn_pass1();
    "mp_first_access":           mp_first_access();
    "mp_random":                 mp_random();
    "mp_cminus_2rw_time":        mp_cminus_2rw_time();
    "mp_comp_2rw_time":          mp_comp_2rw_time();
    "mp_ucode_comp":             mp_ucode_comp();
    "mp_stop_double":            mp_stop_double();
    "mp_prog_error_fails":       mp_prog_error_fails();
    "mp_prog_error_single_port": mp_prog_error_single_port();
    "mp_apb_abort_pass1":        mp_apb_abort_pass1();
    "mp_spare_passes":           mp_spare_passes();
    "mp_repair_ports":           mp_repair_ports();
    "mp_double_fail_drain":      mp_double_fail_drain();
    "mp_stop_unissued":          mp_stop_unissued();
    "mp_pass1_commands":         mp_pass1_commands();
    "mp_apb_alg6":               mp_apb_alg6();
    "mp_tm_pass1": begin
      tm_begin();
      mp_tm_pass1();
    end
    default:                     known = 1'b0;
  endcase
endtask

task automatic dispatch_mp(input string name, output bit known);
  /* verilator no_inline_task */
  run_mp_test(name, known);
endtask

`endif
