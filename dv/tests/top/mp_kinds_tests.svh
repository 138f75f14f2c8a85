// =============================================================================
// mp_kinds_tests.svh : 1R2W and 3R1W register files of the default cluster
// =============================================================================

`ifndef KZ_MP_KINDS_TESTS_SVH
`define KZ_MP_KINDS_TESTS_SVH

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam int unsigned            KindsTwoWrite   = 11;        // 1R2W, 2,048 x 40, latency 2
localparam int unsigned            KindsThreeRead  = 14;        // 3R1W, 256 x 48, latency 2
localparam logic [KZ_NUM_MEMS-1:0] KindsMask       = 16'h4800;
localparam int unsigned            KindsReports    = 10;
localparam int unsigned            KindsDrainFirst = 'h40;      // first stuck word of the drain
localparam int unsigned            KindsDrainWords = 12;
localparam int unsigned            KindsWbrLength  = 2572;      // segment rules, default cluster
// verilog_format: on

function automatic logic [KZ_NUM_MEMS-1:0] kinds_bit(input int unsigned mem);
  return KZ_NUM_MEMS'(1) << mem;
endfunction

// Write, read and companion port of each pass, from the pass table of the
// specification
function automatic mp_pass_t kinds_spec_pass(input int unsigned mem, input int unsigned pass);
  mp_pass_t ports;
  ports = '{0, 0, 0};
  if (mem == KindsTwoWrite) begin
    if (pass == 0) ports = '{0, 2, 2};
    if (pass == 1) ports = '{1, 2, 2};
  end
  if (mem == KindsThreeRead) begin
    if (pass == 0) ports = '{0, 1, 2};
    if (pass == 1) ports = '{0, 2, 3};
    if (pass == 2) ports = '{0, 3, 1};
  end
  return ports;
endfunction

function automatic int unsigned kinds_spec_passes(input int unsigned mem);
  if (mem == KindsTwoWrite) return 2;
  if (mem == KindsThreeRead) return 3;
  return 1;
endfunction

function automatic logic [KZ_PORTS_MAX-1:0] kinds_spec_ports(
    input int unsigned mem, input int unsigned pass, input bit companions);
  logic [KZ_PORTS_MAX-1:0] ports;
  mp_pass_t                pass_ports;
  ports = '0;
  if (pass >= kinds_spec_passes(mem)) return ports;
  pass_ports                   = kinds_spec_pass(mem, pass);
  ports[pass_ports.write_port] = 1'b1;
  ports[pass_ports.read_port]  = 1'b1;
  if (companions) ports[pass_ports.comp_port] = 1'b1;
  return ports;
endfunction

// -----------------------------------------------------------------------------
// Cycle watch
// -----------------------------------------------------------------------------
// Counts the cycles in which two ports of a memory are active, split into
// cycles with a write and cycles with two reads, and flags a cycle with
// more than two active ports or a write beside another access of the same
// word. Reads and writes are also listed per port in the order in which
// the ports take over, which shows the port passes of a transparent run.
bit          kinds_watch;
bit          kinds_spare_only;
int unsigned kinds_write_pairs[KZ_NUM_MEMS];
int unsigned kinds_read_pairs[KZ_NUM_MEMS];
int unsigned kinds_watch_errors;
int unsigned kinds_read_order[KZ_NUM_MEMS][$];
int unsigned kinds_write_order[KZ_NUM_MEMS][$];

initial begin
  kinds_watch      = 1'b0;
  kinds_spare_only = 1'b0;
end

function automatic void kinds_watch_error(input string message);
  kinds_watch_errors++;
  if (kinds_watch_errors <= KindsReports) error(message);
  else errors++;
endfunction

function automatic void kinds_note(ref int unsigned order[$], input int unsigned port);
  if (order.size() == 0 || order[order.size()-1] != port) order.push_back(port);
endfunction

function automatic void kinds_sample();
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    kz_mem_port_req_t pins[KZ_PORTS_MAX];
    int unsigned      active;
    int               writer;
    if (!KindsMask[mem]) continue;
    active = 0;
    writer = -1;
    for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
      pins[port] = mp_pins(mem, port);
      if (pins[port].ce !== 1'b1) continue;
      active++;
      if (kinds_spare_only && pins[port].spare_row !== 1'b1) begin
        kinds_watch_error(
            $sformatf(
            "cycle watch: mem %0d port %0d accesses the main array in a spare-region run", mem, port
            ));
      end
      if (pins[port].we === 1'b1) begin
        writer = int'(port);
        kinds_note(kinds_write_order[mem], port);
      end else begin
        kinds_note(kinds_read_order[mem], port);
      end
    end
    if (active > 2) begin
      kinds_watch_error($sformatf("cycle watch: mem %0d drives %0d ports in one cycle", mem, active
                        ));
    end
    if (active == 2 && writer >= 0) kinds_write_pairs[mem]++;
    if (active == 2 && writer < 0) kinds_read_pairs[mem]++;
    if (writer < 0) continue;
    for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
      if (int'(port) == writer || pins[port].ce !== 1'b1) continue;
      if (pins[port].addr == pins[writer].addr &&
          pins[port].spare_row == pins[writer].spare_row) begin
        kinds_watch_error($sformatf(
                          "cycle watch: mem %0d port %0d writes word 0x%0h while port %0d accesses it",
                          mem,
                          writer,
                          pins[writer].addr,
                          port
                          ));
      end
    end
  end
endfunction

always @(posedge clk_i) begin
  if (kinds_watch) kinds_sample();
end

function automatic void kinds_watch_start();
  foreach (kinds_write_pairs[mem]) begin
    kinds_write_pairs[mem] = 0;
    kinds_read_pairs[mem]  = 0;
    kinds_read_order[mem].delete();
    kinds_write_order[mem].delete();
  end
  kinds_watch = 1'b1;
endfunction

function automatic string kinds_order_str(input int unsigned order[$]);
  string text;
  text = "";
  foreach (order[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", order[i])};
  return text;
endfunction

// -----------------------------------------------------------------------------
// Record checks
// -----------------------------------------------------------------------------
// sessions[p] is the session that runs pass p of the memory. Every record
// of the memory must come from the session of one of its passes, from the
// read port of that pass or, for a companion, from its companion port.
// allowed and required hold one bit per pass and kind, bit 2p for the
// primary reads of pass p and bit 2p+1 for its companions.
function automatic void kinds_check_records(input string label, input kz_record_t records[$],
                                            input int unsigned mem, input int unsigned sessions[3],
                                            input logic [5:0] allowed, input logic [5:0] required);
  logic [5:0]  seen;
  int unsigned wrong;
  seen  = '0;
  wrong = 0;
  foreach (records[i]) begin
    mp_pass_t    ports;
    int          pass;
    int unsigned slot;
    int unsigned port;
    if (records[i].mem != KZ_MEM_IDX_W'(mem)) continue;
    pass = -1;
    for (int unsigned p = 0; p < kinds_spec_passes(mem); p++) begin
      if (records[i].session == KZ_SESSION_W'(sessions[p])) pass = int'(p);
    end
    if (pass >= 0) begin
      slot       = 2 * pass + int'(records[i].companion);
      ports      = kinds_spec_pass(mem, pass);
      port       = records[i].companion ? ports.comp_port : ports.read_port;
      seen[slot] = 1'b1;
      if (allowed[slot] && records[i].port == KZ_PORT_W'(port)) continue;
    end
    wrong++;
    if (wrong <= KindsReports) begin
      error($sformatf(
            "%s: mem %0d record %s, not a read of the pass's %s port in an allowed pass",
            label,
            mem,
            kz_record_str(
                records[i]
            ),
            records[i].companion ? "companion" : "read"
            ));
    end
  end
  check((seen & required) == required, $sformatf(
        "%s: mem %0d records cover passes and kinds %06b, expected at least %06b",
        label,
        mem,
        seen,
        required
        ));
endfunction

// Sessions of the passes under the default budget, where session s is pass
// s of both memories, and under a cap of 2, where each pass of each memory
// has a session of its own
localparam int unsigned KindsShared[3] = '{0, 1, 2};
localparam int unsigned KindsAloneTwoWrite[3] = '{0, 2, 99};
localparam int unsigned KindsAloneThreeRead[3] = '{1, 3, 4};

// -----------------------------------------------------------------------------
// Port passes of March C- and algorithm 6
// -----------------------------------------------------------------------------
// Both memories share sessions 0 and 1, and session 2 is pass 2 of the 3R1W
// register file alone. With companions, a cycle holds two ports beside
// every write whose next word exists, and on the 3R1W register file also
// beside every read whose next word exists and beside every read of
// element 5.
function automatic void kinds_check_pass_pins(input string label,
                                              input logic [KZ_NUM_MEMS-1:0] mask,
                                              input bit companions, input int unsigned backgrounds);
  check(mp_segments.size() == 3, $sformatf(
        "%s: %0d sessions at the pins, the plan has three", label, mp_segments.size()));
  for (int unsigned s = 0; s < mp_segments.size() && s < 3; s++) begin
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      logic [KZ_PORTS_MAX-1:0] expected;
      expected = mask[mem] ? kinds_spec_ports(mem, s, companions) : '0;
      check(mp_segments[s].ports[mem] == expected, $sformatf(
            "%s: session %0d mem %0d used ports %04b, the pass table gives %04b",
            label,
            s,
            mem,
            mp_segments[s].ports[mem],
            expected
            ));
    end
  end
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    int unsigned depth;
    int unsigned write_pairs;
    int unsigned read_pairs;
    if (!KindsMask[mem]) continue;
    depth       = mask[mem] ? 1 << MEM_CFG[mem].depth_log2 : 1;
    write_pairs = companions ? 4 * (depth - 1) * kinds_spec_passes(mem) * backgrounds : 0;
    read_pairs  = (companions && mask[mem] && mem == KindsThreeRead) ?
        (4 * (depth - 1) + depth) * kinds_spec_passes(mem) * backgrounds : 0;
    check(kinds_write_pairs[mem] == write_pairs && kinds_read_pairs[mem] == read_pairs, $sformatf(
          "%s: mem %0d had %0d writes and %0d reads beside a second port, expected %0d and %0d",
          label,
          mem,
          kinds_write_pairs[mem],
          kinds_read_pairs[mem],
          write_pairs,
          read_pairs
          ));
  end
endfunction

task automatic mp_kinds_passes();
  /* verilator no_inline_task */
  kz_setup_t              setup;
  kz_status_t             status;
  logic [KZ_NUM_MEMS-1:0] masks[4];
  int unsigned            algs[4] = '{1, 6, 6, 6};
  int unsigned            orders[4] = '{0, 0, 1, 0};
  logic [3:0]             backgrounds[4] = '{4'b0001, 4'b0001, 4'b0010, 4'b1100};

  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!KindsMask[mem]) continue;
    check(kz_port_count(MEM_CFG[mem]) == ((mem == KindsTwoWrite) ? 3 : 4) && kz_port_passes(
          MEM_CFG[mem]) == kinds_spec_passes(mem) && MEM_CFG[mem].read_latency == 2, $sformatf(
          "mem %0d has %0d ports, %0d passes and latency %0d",
          mem,
          kz_port_count(
              MEM_CFG[mem]
          ),
          kz_port_passes(
              MEM_CFG[mem]
          ),
          MEM_CFG[mem].read_latency
          ));
  end

  // The backgrounds other than solid depend on the physical address, and so
  // on the scramble of each memory. The 3R1W runs the stripes alone.
  masks = '{KindsMask, KindsMask, KindsMask, kinds_bit(KindsThreeRead)};
  foreach (algs[i]) begin
    string label;
    label       = $sformatf("alg %0d order %0d backgrounds %04b mask 0x%04h", algs[i], orders[i],
                            backgrounds[i], masks[i]);
    setup       = march_setup(masks[i], algs[i], backgrounds[i]);
    setup.order = kz_order_e'(orders[i]);
    kinds_watch_start();
    mp_clean_run(label, setup, status);
    kinds_watch = 1'b0;
    check(status.session_count == 3 && status.session == 2, $sformatf(
          "%s: session %0d of %0d, expected 2 of 3", label, status.session, status.session_count));
    kinds_check_pass_pins(label, masks[i], algs[i] == 6, $countones(backgrounds[i]));
  end
  check(kinds_watch_errors == 0, $sformatf("%0d cycle watch errors", kinds_watch_errors));
  march_release();
endtask

// -----------------------------------------------------------------------------
// Faults that only a later pass reaches
// -----------------------------------------------------------------------------
// Port 3 of the 3R1W register file is the companion port of pass 1 and the
// read port of pass 2, and port 1 of the 1R2W register file writes in
// pass 1 only. A decoder fault on either port therefore fails nothing in
// pass 0.
task automatic mp_kinds_port_fault();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  kz_record_t records[$];

  mp_add_fault(KindsThreeRead, kz_port_decoder(3, 1'b0, 'h21, 'h63));
  mp_add_fault(KindsTwoWrite, kz_port_decoder(1, 1'b0, 'h105, 'h342));

  setup = march_setup(KindsMask, 1, 4'b0001);
  mp_run("decoder march c-", setup, status, records);
  check(status.fail_mask == KindsMask, $sformatf(
        "decoder march c-: fail_mask 0x%04h", status.fail_mask));
  kinds_check_records("decoder march c-", records, KindsThreeRead, KindsShared, 6'b010000,
                      6'b010000);
  kinds_check_records("decoder march c-", records, KindsTwoWrite, KindsShared, 6'b000100,
                      6'b000100);

  setup.alg = 6;
  mp_run("decoder alg 6", setup, status, records);
  check(status.fail_mask == KindsMask, $sformatf("decoder alg 6: fail_mask 0x%04h", status.fail_mask
        ));
  kinds_check_records("decoder alg 6", records, KindsThreeRead, KindsShared, 6'b011000, 6'b011000);
  kinds_check_records("decoder alg 6", records, KindsTwoWrite, KindsShared, 6'b001100, 6'b000100);

  // Under a cap of 2 the five passes run one per session: pass 0 of memory
  // 11, then of memory 14, pass 1 of both, and pass 2 of memory 14
  setup.budget = 2;
  mp_run("decoder alg 6 cap 2", setup, status, records);
  check(status.fail_mask == KindsMask && status.session_count == 5, $sformatf(
        "decoder alg 6 cap 2: fail_mask 0x%04h in %0d sessions",
        status.fail_mask,
        status.session_count
        ));
  kinds_check_records("decoder alg 6 cap 2", records, KindsThreeRead, KindsAloneThreeRead,
                      6'b011000, 6'b011000);
  kinds_check_records("decoder alg 6 cap 2", records, KindsTwoWrite, KindsAloneTwoWrite, 6'b001100,
                      6'b000100);

  // A stuck read-data bit of port 3, stopped at the first fail
  march_clear_faults();
  mp_add_fault(KindsThreeRead, kz_data_out(3, 5, 1'b1));
  for (int unsigned alg = 1; alg <= 6; alg += 5) begin
    string label;
    bit    companion;
    label           = $sformatf("data out alg %0d", alg);
    companion       = alg == 6;
    setup           = march_setup(KindsMask, alg, 4'b0001);
    setup.stop_mode = KZ_STOP_FIRST;
    mp_run(label, setup, status, records);
    check(
        records.size() >= 1 && records[0].mem == KZ_MEM_IDX_W'(KindsThreeRead) &&
          records[0].port == KZ_PORT_W'(3) && records[0].companion == companion &&
          records[0].session == KZ_SESSION_W'(companion ? 1 : 2) &&
          records[0].syndrome == KZ_TDATA_W'(1 << 5),
        $sformatf(
        "%s: first record %s, expected port 3 %s in session %0d",
        label,
        (records.size() > 0) ? kz_record_str(
            records[0]
        ) : "missing",
        companion ? "companion" : "read",
        companion ? 1 : 2
        ));
    check(
        status.stopped && status.stop_point.port_pass == KZ_PORT_PASS_W'(companion ? 1 : 2) &&
          status.stop_point.comp == (companion ? KZ_COMP_NEXT : KZ_COMP_NONE),
        $sformatf(
        "%s: stopped %b in port pass %0d with companion kind %0d",
        label,
        status.stopped,
        status.stop_point.port_pass,
        status.stop_point.comp
        ));
  end
  march_release();
endtask

// -----------------------------------------------------------------------------
// Faults between ports
// -----------------------------------------------------------------------------
// Aggressor and victim are words that an up element of fast-column order
// visits one after the other, so a next companion reads the victim in the
// cycle in which the op accesses the aggressor. Only companions drive two
// ports of a memory in one cycle, so March C- finds none of the faults.
task automatic mp_kinds_interport();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  kz_record_t records[$];

  mp_add_fault(KindsTwoWrite, kz_write_read('h100, 'h101, 2));
  mp_add_fault(KindsThreeRead, kz_read_read('h30, 'h31, 9));
  mp_add_fault(KindsThreeRead, kz_double_read(kz_cell(1'b0, 'h2A, 4)));

  setup = march_setup(KindsMask, 1, 4'b0001);
  mp_run("march c-", setup, status, records);
  check(status.go && status.fail_mask == '0, $sformatf(
        "march c-: an inter-port fault failed without a second port (%s)", kz_status_str(status)));

  // Every pass of both memories fails in a companion
  setup.alg = 6;
  mp_run("alg 6", setup, status, records);
  check(status.fail_mask == KindsMask, $sformatf("alg 6: fail_mask 0x%04h", status.fail_mask));
  kinds_check_records("alg 6", records, KindsTwoWrite, KindsShared, 6'b001111, 6'b001010);
  kinds_check_records("alg 6", records, KindsThreeRead, KindsShared, 6'b111111, 6'b101010);
  march_release();
endtask

// -----------------------------------------------------------------------------
// Spare-region runs
// -----------------------------------------------------------------------------
// The 1R2W has no spare rows and idles through its sessions, and the 3R1W
// visits its spare rows through the ports of each of its three passes.
task automatic mp_kinds_spare();
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_status_t status;
  kz_record_t records[$];

  setup              = march_setup(KindsMask, 1, 4'b0011);
  setup.spare_region = 1'b1;
  kinds_watch_start();
  kinds_spare_only = 1'b1;
  mp_run("spare region", setup, status, records);
  kinds_watch = 1'b0;
  check(status.go && status.session_count == 3 && status.session == 2, $sformatf(
        "spare region: %s session %0d of %0d",
        kz_status_str(
            status
        ),
        status.session,
        status.session_count
        ));
  check(mp_segments.size() == 3, $sformatf(
        "spare region: %0d sessions at the pins, the plan has three", mp_segments.size()));
  for (int unsigned s = 0; s < mp_segments.size() && s < 3; s++) begin
    check(mp_segments[s].mask == kinds_bit(KindsThreeRead
          ) && mp_segments[s].ports[KindsThreeRead] == kinds_spec_ports(KindsThreeRead, s, 1'b0
          ) && mp_segments[s].last - mp_segments[s].first + 1 == march_model.session_cycles[s],
          $sformatf(
          "spare region: session %0d ran memories 0x%04h, ports %04b of mem 14 for %0d cycles",
          s,
          mp_segments[s].mask,
          mp_segments[s].ports[KindsThreeRead],
          mp_segments[s].last - mp_segments[s].first + 1
          ));
  end
  check(mp_ce_total(KindsTwoWrite) == 0, $sformatf(
        "spare region: the 1R2W without spare rows made %0d accesses", mp_ce_total(KindsTwoWrite)));

  // A stuck read-data bit of port 3 fails the spare rows in pass 2 only
  mp_add_fault(KindsThreeRead, kz_data_out(3, 40, 1'b1));
  kinds_watch_start();
  mp_run("spare region port fault", setup, status, records);
  kinds_watch      = 1'b0;
  kinds_spare_only = 1'b0;
  check(status.fail_mask == kinds_bit(KindsThreeRead), $sformatf(
        "spare region port fault: fail_mask 0x%04h", status.fail_mask));
  kinds_check_records("spare region port fault", records, KindsThreeRead, KindsShared, 6'b010000,
                      6'b010000);
  check(kinds_watch_errors == 0, $sformatf("%0d cycle watch errors", kinds_watch_errors));
  march_release();
endtask

// -----------------------------------------------------------------------------
// Run control in port pass 2
// -----------------------------------------------------------------------------
// March C- on the 3R1W alone runs pass 0 to 2 in sessions 0 to 2, and only
// pass 2 reads through port 3. An abort command or a WS_EXTEST update that
// comes once port 3 has begun ends the run in session 2.
localparam int unsigned KindsPortThreeReads = 5 * 256 * 2;  // March C-, two backgrounds

function automatic kz_setup_t kinds_pass_two_setup();
  return march_setup(kinds_bit(KindsThreeRead), 1, 4'b0011);
endfunction

task automatic kinds_pass_two_start(input kz_setup_t setup, output longint unsigned run_sent);
  /* verilator no_inline_task */
  longint unsigned start;
  march_model.run(setup);
  check(march_model.sessions.size() == 3 && march_model.session_passes[2] == 2,
        "the model plans the pass 2 run otherwise");
  kz_op_check.arm(march_model, 1'b1);
  mp_watch_start(setup.mem_mask);
  march_start(setup);
  run_sent = clk_cycles;
  start    = clk_cycles;
  while (mp_ce[KindsThreeRead][3] < 100 && clk_cycles - start < 200_000) @(posedge clk_i);
  check(mp_ce[KindsThreeRead][3] >= 100, "pass 2 of mem 14 did not start");
endtask

function automatic void kinds_check_cut(input string label, input kz_status_t status);
  check(status.session == 2 && status.session_count == 3, $sformatf(
        "%s: session %0d of %0d, expected 2 of 3", label, status.session, status.session_count));
  check(mp_ce[KindsThreeRead][3] < KindsPortThreeReads, $sformatf(
        "%s: port 3 made all %0d reads of pass 2", label, mp_ce[KindsThreeRead][3]));
endfunction

task automatic mp_kinds_pass2_control();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  kz_record_t      records[$];
  longint unsigned run_sent;
  longint unsigned abort_sent;
  string           messages[$];

  // Abort command
  setup = kinds_pass_two_setup();
  kinds_pass_two_start(setup, run_sent);
  u_wsp.run_cmd(KZ_CMD_ABORT);
  abort_sent = clk_cycles;
  march_finish(setup, records, status);
  mp_watch = 1'b0;
  check(status.aborted && !status.go && !status.stopped && status.errors == '0, $sformatf(
        "abort in pass 2: %s", kz_status_str(status)));
  check(
      longint'(status.run_cycles) <= longint'(abort_sent - run_sent + MpAbortBound + MpCommandSkew),
      $sformatf(
      "abort in pass 2: run_cycles %0d, abort sent %0d cycles after the run",
      status.run_cycles,
      abort_sent - run_sent
      ));
  kinds_check_cut("abort in pass 2", status);

  // WS_EXTEST update
  kinds_pass_two_start(setup, run_sent);
  expect_no_access     = ~setup.mem_mask;
  kz_func_state.serial = 1'b1;
  extest_enter(KZ_WIR_EXTEST, ExtestBusySwitch);
  mp_watch = 1'b0;
  kz_op_check.disarm(messages);
  foreach (messages[i]) error($sformatf("WS_EXTEST in pass 2: %s", messages[i]));
  expect_no_access = '1;
  check(lock === '1, $sformatf("WS_EXTEST in pass 2: lock_o 0x%04h in the mode", lock));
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
        status.errors == KZ_ERR_W'(1) << KZ_ERR_SERIAL_ABORT && status.owned == march_owned,
      $sformatf("WS_EXTEST in pass 2: %s errors 0x%05h", kz_status_str(status), status.errors));
  kinds_check_cut("WS_EXTEST in pass 2", status);
  check(lock === march_owned, $sformatf(
        "WS_EXTEST in pass 2: lock_o 0x%04h after leaving the mode", lock));
  u_wsp.run_cmd(KZ_CMD_CLEAR);
  march_model.clear_errors();

  // The memory stays owned and the next run passes
  march_run("after the aborts", march_setup(kinds_bit(KindsThreeRead), 6), status);
  march_release();
endtask

// -----------------------------------------------------------------------------
// Companion fails at a full record FIFO
// -----------------------------------------------------------------------------
// Bit 0 of neighbouring words of both memories is stuck at 1 at the same
// addresses, so one op fails on both memories and on the primary read and
// the companion of each. Issue freezes while the FIFO is full and the
// drain runs at the WRCK rate.
task automatic mp_kinds_drain();
  /* verilator no_inline_task */
  kz_setup_t   setup;
  kz_status_t  status;
  kz_status_t  peek;
  kz_record_t  records[$];
  string       messages[$];
  int unsigned companions[KZ_NUM_MEMS];
  int unsigned primaries[KZ_NUM_MEMS];
  int unsigned mixed;

  for (int unsigned addr = KindsDrainFirst; addr < KindsDrainFirst + KindsDrainWords; addr++) begin
    mp_add_fault(KindsTwoWrite, kz_stuck_at(kz_cell(1'b0, addr, 0), 1'b1));
    mp_add_fault(KindsThreeRead, kz_stuck_at(kz_cell(1'b0, addr, 0), 1'b1));
  end
  setup = march_setup(KindsMask, 6, 4'b0001);
  march_model.run(setup);
  check(march_model.records.size() > 4 * KZ_FIFO_DEPTH, $sformatf(
        "drain: the model gives only %0d records", march_model.records.size()));

  kz_op_check.arm(march_model);
  mp_watch_start(setup.mem_mask);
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
  mp_watch                  = 1'b0;
  march_owned               = march_owned | setup.mem_mask;
  kz_func_state.run_mask    = '0;
  kz_func_state.owned       = march_owned;
  kz_func_state.owned_known = 1'b1;
  kz_op_check.disarm(messages);
  foreach (messages[i]) error(messages[i]);
  march_check("drain", status, records);

  // Every record once, in order
  for (int unsigned i = 1; i < records.size(); i++) begin
    if (records[i].seq != records[i-1].seq + 1'b1) begin
      error($sformatf("drain: sequence %0d follows %0d", records[i].seq, records[i-1].seq));
      break;
    end
  end

  // Ports and syndromes per the pass table. The up elements visit one
  // address on both memories at each step, and the reads of such an op
  // must be recorded with the lower memory first.
  foreach (companions[mem]) begin
    companions[mem] = 0;
    primaries[mem]  = 0;
  end
  mixed = 0;
  foreach (records[i]) begin
    if (records[i].syndrome != KZ_TDATA_W'(1)) begin
      error($sformatf("drain: record %0d has syndrome 0x%0h", i, records[i].syndrome));
      break;
    end
    if (records[i].companion) companions[records[i].mem]++;
    else primaries[records[i].mem]++;
    if (i > 0 && mp_same_op(
            records[i-1], records[i]
        ) && records[i-1].mem != records[i].mem && !records[i-1].companion &&
            !records[i].companion && records[i-1].addr == records[i].addr) begin
      mixed++;
      check(records[i-1].mem < records[i].mem, $sformatf(
            "drain: record %0d of mem %0d follows mem %0d in one op",
            i,
            records[i].mem,
            records[i-1].mem
            ));
    end
  end
  kinds_check_records("drain", records, KindsTwoWrite, KindsShared, 6'b001111, 6'b001111);
  kinds_check_records("drain", records, KindsThreeRead, KindsShared, 6'b111111, 6'b111111);
  check(mixed > 0, "drain: no op failed on both memories");
  check(status.frozen_cycles != '0, "drain: issue never froze with the FIFO full");
  check(mp_segments.size() > 3, $sformatf(
        "drain: %0d stretches of issue, no resume after a freeze", mp_segments.size()));
  $display("%t drain: %0d records (mem 11 %0d+%0d, mem 14 %0d+%0d), frozen %0d cycles", $realtime,
           records.size(), primaries[KindsTwoWrite], companions[KindsTwoWrite],
           primaries[KindsThreeRead], companions[KindsThreeRead], status.frozen_cycles);
  march_release();
endtask

// -----------------------------------------------------------------------------
// Boundary register of the two register files
// -----------------------------------------------------------------------------
// Port starts and lengths from the segment rules: port 0 has 4 + D + 3T
// cells, a write-only port 2 + D + 2T and a read-only port 1 + D + T, each
// of ports 1 to 3 one more on a memory with spare rows.
task automatic kinds_extest_begin();
  /* verilator no_inline_task */
  int unsigned starts[KZ_NUM_MEMS][KZ_PORTS_MAX];
  int unsigned cells[KZ_NUM_MEMS][KZ_PORTS_MAX];
  int unsigned offsets[KZ_NUM_MEMS];
  apb_begin();
  extest_length = kz_ref_wbr_length(MEM_CFG);
  check(extest_length == KindsWbrLength && wsp_wbr_length() == KindsWbrLength, $sformatf(
        "wbr: %0d cells in the model, %0d by the WSP tests, %0d by the segment rules",
        extest_length,
        wsp_wbr_length(),
        KindsWbrLength
        ));
  foreach (starts[mem, port]) begin
    starts[mem][port] = 0;
    cells[mem][port]  = 0;
  end
  offsets[KindsTwoWrite]       = 1594;
  offsets[KindsThreeRead]      = 2174;
  cells[KindsTwoWrite][0]      = 141;
  starts[KindsTwoWrite][1]     = 141;
  cells[KindsTwoWrite][1]      = 97;
  starts[KindsTwoWrite][2]     = 238;
  cells[KindsTwoWrite][2]      = 54;
  cells[KindsThreeRead][0]     = 162;
  for (int unsigned port = 1; port < KZ_PORTS_MAX; port++) begin
    starts[KindsThreeRead][port] = 162 + 60 * (port - 1);
    cells[KindsThreeRead][port]  = 60;
  end
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!KindsMask[mem]) continue;
    check(kz_ref_wbr_offset(MEM_CFG, mem) == offsets[mem], $sformatf(
          "wbr: mem %0d starts at %0d, the segment rules give %0d",
          mem,
          kz_ref_wbr_offset(
              MEM_CFG, mem
          ),
          offsets[mem]
          ));
    for (int unsigned port = 0; port < KZ_PORTS_MAX; port++) begin
      check(kz_ref_wbr_port_length(MEM_CFG[mem], port
            ) == cells[mem][port] && (cells[mem][port] == 0 || kz_ref_wbr_port_offset(
            MEM_CFG[mem], port) == starts[mem][port]), $sformatf(
            "wbr: mem %0d port %0d at %0d with %0d cells, the segment rules give %0d and %0d",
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
  end
endtask

// -----------------------------------------------------------------------------
// Ring test access on every port
// -----------------------------------------------------------------------------
// The pins of an access cycle must carry the cells: CE, WE on a port that
// writes, address, and data and mask on a port that writes.
bit          kinds_ring_watch;
int unsigned kinds_ring_errors;

initial kinds_ring_watch = 1'b0;

always @(posedge clk_i) begin
  if (kinds_ring_watch) begin
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (!KindsMask[mem]) continue;
      for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
        kz_mem_port_req_t pins;
        kz_mem_port_req_t cells;
        pins  = mp_pins(mem, port);
        cells = mp_port_cells(mem, port);
        if (pins.ce !== 1'b1) continue;
        if (pins !== cells || (port == 0 && mem_req[mem].raw !== mp_cells0[mem].raw)) begin
          kinds_ring_errors++;
          if (kinds_ring_errors <= KindsReports) begin
            error($sformatf(
                  {
                    "ring pins: mem %0d port %0d ce=%b we=%b addr=0x%0h wdata=0x%0h ",
                    "wmask=0x%0h spare=%b, cells we=%b addr=0x%0h wdata=0x%0h wmask=0x%0h spare=%b"
                  },
                  mem,
                  port,
                  pins.ce,
                  pins.we,
                  pins.addr,
                  pins.wdata,
                  pins.wmask,
                  pins.spare_row,
                  cells.we,
                  cells.addr,
                  cells.wdata,
                  cells.wmask,
                  cells.spare_row
                  ));
          end
        end
      end
    end
  end
end

// System side in ring test: every port of both memories returns 0
function automatic void kinds_ring_system(input string label);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!KindsMask[mem]) continue;
    for (int unsigned port = 0; port < KZ_PORTS_MAX; port++) begin
      check(mp_sys_rdata(mem, port) === '0, $sformatf(
            "%s: mem %0d port %0d system read data 0x%0h in ring test",
            label,
            mem,
            port,
            mp_sys_rdata(
                mem, port
            )
            ));
    end
  end
  check(lock === '1, $sformatf("%s: lock_o 0x%04h in ring test", label, lock));
endfunction

// Output cells of the ports named in read against the words expected, and
// 0 on every port that cannot read. An idle read port is left out, because
// its read data pins hold no new read.
function automatic void kinds_ring_reads(input string label, input kz_scan_t captured,
                                         input logic [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:0] read,
                                         input kz_ref_word_t expected[KZ_NUM_MEMS][KZ_PORTS_MAX]);
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!KindsMask[mem]) continue;
    for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
      kz_ref_word_t seen;
      kz_ref_word_t want;
      if (kz_port_reads(MEM_CFG[mem], port) && !read[mem][port]) continue;
      seen = mp_captured_read(captured, mem, port);
      want = kz_port_reads(MEM_CFG[mem], port) ? expected[mem][port] : '0;
      check(seen === want, $sformatf(
            "%s: mem %0d port %0d output cells 0x%0h, expected 0x%0h", label, mem, port, seen, want
            ));
    end
  end
endfunction

// Words are written through every write port, read back through every read
// port and checked in the output cells
task automatic mp_kinds_ring();
  /* verilator no_inline_task */
  localparam int unsigned Y0 = 'h101;
  localparam int unsigned Y1 = 'h2C4;
  localparam int unsigned Y2 = 'h7F0;
  localparam int unsigned Y3 = 'h037;
  localparam int unsigned X0 = 'h11;
  localparam int unsigned X1 = 'hA2;
  kz_scan_t                                 captured;
  kz_ref_word_t                             expected[KZ_NUM_MEMS][KZ_PORTS_MAX];
  logic [KZ_NUM_MEMS-1:0][KZ_PORTS_MAX-1:0] read;
  kz_ref_word_t                             words[6];

  mp_clear_cells();
  foreach (expected[mem, port]) expected[mem][port] = '0;
  foreach (words[i]) words[i] = mp_random_word((i == 3 || i == 4) ? KindsThreeRead : KindsTwoWrite);
  u_apb.set_gap(0, 0);
  extest_enter(KZ_WIR_INTEST_RING);
  kinds_ring_errors = 0;
  kinds_ring_watch  = 1'b1;
  kinds_ring_system("ring entry");

  // Both write ports of the 1R2W and the write port of the 3R1W
  foreach (mp_cells0[m]) mp_ring_idle(m);
  mp_ring_set(KindsTwoWrite, 0, 1'b1, 1'b1, Y0, words[0]);
  mp_ring_set(KindsTwoWrite, 1, 1'b1, 1'b1, Y1, words[1]);
  mp_ring_set(KindsThreeRead, 0, 1'b1, 1'b1, X0, words[3]);
  mp_ring_access("writes", captured);
  kinds_ring_system("writes");
  kinds_ring_reads("writes", captured, '0, expected);

  // Three reads of one word beside a write of another, and a read of the
  // 1R2W beside a write through its port 1
  foreach (mp_cells0[m]) mp_ring_idle(m);
  mp_ring_set(KindsTwoWrite, 1, 1'b1, 1'b1, Y2, words[2]);
  mp_ring_set(KindsTwoWrite, 2, 1'b1, 1'b0, Y0);
  mp_ring_set(KindsThreeRead, 0, 1'b1, 1'b1, X1, words[4]);
  for (int unsigned port = 1; port < 4; port++) mp_ring_set(KindsThreeRead, port, 1'b1, 1'b0, X0);
  mp_ring_access("reads beside writes", captured);
  read                       = '0;
  read[KindsTwoWrite]        = 4'b0100;
  read[KindsThreeRead]       = 4'b1110;
  expected[KindsTwoWrite][2] = words[0];
  for (int unsigned port = 1; port < 4; port++) expected[KindsThreeRead][port] = words[3];
  kinds_ring_reads("reads beside writes", captured, read, expected);

  // Every read port on a word of its own, beside a port 0 write
  foreach (mp_cells0[m]) mp_ring_idle(m);
  mp_ring_set(KindsTwoWrite, 0, 1'b1, 1'b1, Y3, words[5]);
  mp_ring_set(KindsTwoWrite, 2, 1'b1, 1'b0, Y1);
  mp_ring_set(KindsThreeRead, 1, 1'b1, 1'b0, X1);
  mp_ring_set(KindsThreeRead, 2, 1'b1, 1'b0, X0);
  mp_ring_set(KindsThreeRead, 3, 1'b1, 1'b0, X1);
  mp_ring_access("separate reads", captured);
  expected[KindsTwoWrite][2]  = words[1];
  expected[KindsThreeRead][1] = words[4];
  expected[KindsThreeRead][2] = words[3];
  expected[KindsThreeRead][3] = words[4];
  kinds_ring_reads("separate reads", captured, read, expected);

  // The words of the second port 1 write and of the last port 0 write
  foreach (mp_cells0[m]) mp_ring_idle(m);
  mp_ring_set(KindsTwoWrite, 2, 1'b1, 1'b0, Y2);
  mp_ring_set(KindsThreeRead, 3, 1'b1, 1'b0, X0);
  mp_ring_access("read back", captured);
  read[KindsThreeRead]        = 4'b1000;
  expected[KindsTwoWrite][2]  = words[2];
  expected[KindsThreeRead][3] = words[3];
  kinds_ring_reads("read back", captured, read, expected);
  foreach (mp_cells0[m]) mp_ring_idle(m);
  mp_ring_set(KindsTwoWrite, 2, 1'b1, 1'b0, Y3);
  mp_ring_access("read back port 0", captured);
  read[KindsThreeRead]       = '0;
  expected[KindsTwoWrite][2] = words[5];
  kinds_ring_reads("read back port 0", captured, read, expected);

  // Conflicts: the two write ports of the 1R2W on one word, and a write and
  // a read of one word on the 3R1W
  foreach (mp_cells0[m]) mp_ring_idle(m);
  mp_ring_set(KindsTwoWrite, 0, 1'b1, 1'b1, 'h55, words[0]);
  mp_ring_set(KindsTwoWrite, 1, 1'b1, 1'b1, 'h55, words[1]);
  mp_ring_set(KindsThreeRead, 0, 1'b1, 1'b1, 'h56, words[3]);
  mp_ring_set(KindsThreeRead, 3, 1'b1, 1'b0, 'h56);
  check(mp_conflict(KindsTwoWrite) && mp_conflict(KindsThreeRead),
        "conflicts: the cells hold none");
  mp_ring_access("conflicts", captured);

  // The spare cell of port 0 does not count on the 1R2W, which has no spare
  // rows, and reads of one word on the 3R1W are no conflict
  foreach (mp_cells0[m]) mp_ring_idle(m);
  mp_ring_set(KindsTwoWrite, 0, 1'b1, 1'b1, 'h17, words[0], 1'b1);
  mp_ring_set(KindsTwoWrite, 2, 1'b1, 1'b0, 'h17);
  mp_ring_set(KindsThreeRead, 1, 1'b1, 1'b0, X1);
  mp_ring_set(KindsThreeRead, 2, 1'b1, 1'b0, X1);
  check(mp_conflict(KindsTwoWrite) && !mp_conflict(KindsThreeRead),
        "spare cell: the cells hold another conflict");
  mp_ring_access("spare cell without spare rows", captured);
  read[KindsTwoWrite]         = '0;
  read[KindsThreeRead]        = 4'b0110;
  expected[KindsThreeRead][1] = words[4];
  expected[KindsThreeRead][2] = words[4];
  kinds_ring_reads("spare cell without spare rows", captured, read, expected);

  // A spare-row write beside a main-array read at the same address bits of
  // the 3R1W is no conflict either
  foreach (mp_cells0[m]) mp_ring_idle(m);
  mp_ring_set(KindsThreeRead, 0, 1'b1, 1'b1, 'h1, words[4], 1'b1);
  mp_ring_set(KindsThreeRead, 2, 1'b1, 1'b0, 'h1);
  mp_ring_set(KindsThreeRead, 3, 1'b1, 1'b0, X1);
  check(!mp_conflict(KindsThreeRead), "spare row: the cells hold a conflict");
  mp_ring_access("spare row beside main array", captured);
  read[KindsThreeRead]        = 4'b1000;
  expected[KindsThreeRead][3] = words[4];
  kinds_ring_reads("spare row beside main array", captured, read, expected);

  kinds_ring_watch = 1'b0;
  check(kinds_ring_errors == 0, $sformatf("%0d ring pin errors", kinds_ring_errors));
  extest_leave(KZ_WIR_BYPASS);
  wait_clk(4);
  expect_no_access          = '0;
  kz_func_state.owned_known = 1'b1;
  check(lock === '0, $sformatf("after ring: lock_o 0x%04h", lock));
endtask

// -----------------------------------------------------------------------------
// External test on every port
// -----------------------------------------------------------------------------
// Input cells take the system request of their port as far as the port has
// the cells, data and mask below W only. The pins carry the input cells
// with CE and WE low, and a port that reads returns its output cells below
// W on the system side.
function automatic kz_mem_port_req_t kinds_capture(input int unsigned mem, input int unsigned port,
                                                   input kz_sys_req_t request);
  kz_mem_port_req_t cells;
  kz_ref_word_t     data_bits;
  data_bits  = kz_ref_low_bits(int'(MEM_CFG[mem].width));
  cells      = '0;
  cells.ce   = request.ce;
  cells.addr = request.addr & KZ_ADDR_W'((1 << MEM_CFG[mem].depth_log2) - 1);
  if (kz_port_writes(MEM_CFG[mem], port)) begin
    cells.we    = request.we;
    cells.wdata = kz_ref_word_t'(request.wdata) & data_bits;
    cells.wmask = kz_ref_word_t'(request.wmask) & data_bits;
  end
  return cells;
endfunction

function automatic kz_mem_port_req_t kinds_captured_cells(
    input kz_scan_t captured, input int unsigned mem, input int unsigned port,
    output kz_ref_word_t outputs, output logic raw);
  kz_mem_req_t      inputs;
  kz_mem_port_req_t cells;
  raw = 1'b0;
  if (port != 0) begin
    kz_ref_wbr_get_port(captured, kz_ref_wbr_offset(MEM_CFG, mem), MEM_CFG[mem], port, cells,
                        outputs);
    return cells;
  end
  kz_ref_wbr_get(captured, kz_ref_wbr_offset(MEM_CFG, mem), MEM_CFG[mem], inputs, outputs);
  cells.ce        = inputs.ce;
  cells.we        = inputs.we;
  cells.addr      = inputs.addr;
  cells.wdata     = inputs.wdata;
  cells.wmask     = inputs.wmask;
  cells.spare_row = inputs.spare_row;
  raw             = inputs.raw;
  return cells;
endfunction

task automatic mp_kinds_extest();
  /* verilator no_inline_task */
  kz_sys_req_t  requests[KZ_NUM_MEMS][KZ_PORTS_MAX];
  kz_ref_word_t previous[KZ_NUM_MEMS][KZ_PORTS_MAX];
  kz_scan_t     shifted;
  kz_scan_t     captured;

  mp_clear_cells();
  foreach (previous[mem, port]) previous[mem][port] = '0;
  expect_no_access = '1;
  extest_enter(KZ_WIR_EXTEST);
  mp_watch_start(KindsMask);

  for (int round = 0; round < 3; round++) begin
    string label;
    label = $sformatf("extest round %0d", round);

    // Requests on every port of both memories, also on the port 3 that
    // the 1R2W does not have
    foreach (requests[mem, port]) begin
      requests[mem][port] = KindsMask[mem] ? extest_random_request() : '0;
      mp_sys_hold(mem, port, requests[mem][port]);
    end

    // Random cells on every port of both memories, 0 elsewhere
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      kz_ref_word_t test_bits;
      if (!KindsMask[mem]) continue;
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
    extest_scan(shifted, captured, 1'b1, round == 2);

    // Captured cells of every port
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (!KindsMask[mem]) continue;
      for (int unsigned port = 0; port < mp_port_count(mem); port++) begin
        kz_mem_port_req_t seen;
        kz_mem_port_req_t expected;
        kz_ref_word_t     outputs;
        logic             raw;
        seen     = kinds_captured_cells(captured, mem, port, outputs, raw);
        expected = kinds_capture(mem, port, requests[mem][port]);
        check(seen === expected && raw === 1'b0, $sformatf(
              {
                "%s: mem %0d port %0d captured ce=%b we=%b addr=0x%0h wdata=0x%0h wmask=0x%0h ",
                "spare=%b raw=%b, system ce=%b we=%b addr=0x%0h wdata=0x%0h wmask=0x%0h"
              },
              label,
              mem,
              port,
              seen.ce,
              seen.we,
              seen.addr,
              seen.wdata,
              seen.wmask,
              seen.spare_row,
              raw,
              expected.ce,
              expected.we,
              expected.addr,
              expected.wdata,
              expected.wmask
              ));
        if (port == 0 || kz_port_reads(MEM_CFG[mem], port)) begin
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

    // Pins and system read data once the new cells are in
    wait_clk(2);
    for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (!KindsMask[mem]) continue;
      check(mem_req[mem].raw === mp_cells0[mem].raw, $sformatf(
            "%s: mem %0d raw pin %b, cell %b", label, mem, mem_req[mem].raw, mp_cells0[mem].raw));
      for (int unsigned port = 0; port < KZ_PORTS_MAX; port++) begin
        kz_mem_port_req_t     expected;
        logic [KZ_DATA_W-1:0] rdata;
        expected = '0;
        if (port < mp_port_count(mem)) begin
          expected    = mp_port_cells(mem, port);
          expected.ce = 1'b0;
          expected.we = 1'b0;
        end
        rdata = (port < mp_port_count(mem) && kz_port_reads(MEM_CFG[mem], port)) ?
            KZ_DATA_W'(mp_outputs[mem][port] & kz_ref_low_bits(int'(MEM_CFG[mem].width))) : '0;
        check(mp_pins(mem, port) === expected, $sformatf(
              {
                "%s: mem %0d port %0d pins ce=%b we=%b addr=0x%0h wdata=0x%0h wmask=0x%0h ",
                "spare=%b, cells addr=0x%0h wdata=0x%0h wmask=0x%0h spare=%b"
              },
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
  mp_watch = 1'b0;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!KindsMask[mem]) continue;
    check(mp_ce_total(mem) == 0, $sformatf("extest: mem %0d saw %0d accesses", mem, mp_ce_total(mem)
          ));
  end
  extest_leave(KZ_WIR_BYPASS);
  wait_clk(4);
  expect_no_access          = '0;
  kz_func_state.owned_known = 1'b1;
  check(lock === '0, $sformatf("after extest: lock_o 0x%04h", lock));
endtask

// -----------------------------------------------------------------------------
// Functional transparency while the serial port works
// -----------------------------------------------------------------------------
// Random traffic on one memory while every port of the other writes and
// reads back a word, then the other way round. The port watch checks every
// port of every memory bit for bit in every cycle.
task automatic kinds_serial_traffic(input int unsigned rounds);
  /* verilator no_inline_task */
  kz_setup_t  setup;
  kz_record_t records[$];
  for (int unsigned round = 0; round < rounds; round++) begin
    setup = kz_setup_t'({$urandom(), $urandom(), $urandom()});
    u_wsp.write_setup(setup);
    march_serial_noise(3, setup);
    u_wsp.drain_records(records, 2);
    u_wsp.run_cmd(KZ_CMD_RELEASE);
    u_wsp.run_cmd(KZ_CMD_CLEAR);
    u_wsp.wir1(kz_wir_e'(4'hC));
    u_wsp.idle(3);
    u_wsp.wir1(KZ_WIR_BYPASS);
  end
  check(records.size() == 0, "records without a run");
endtask

task automatic mp_kinds_functional();
  /* verilator no_inline_task */
  int unsigned mems[2] = '{KindsTwoWrite, KindsThreeRead};

  mp_watch_start(KindsMask);
  mp_func_watch = 1'b1;
  foreach (mems[i]) begin
    bit serial_done;
    u_sys.start_random(kinds_bit(mems[i]));
    serial_done = 1'b0;
    fork
      begin
        kinds_serial_traffic(4);
        serial_done = 1'b1;
      end
      begin
        while (!serial_done) mp_port_round_trip("while shifting", mems[1-i]);
      end
    join
    u_sys.stop_random();
  end
  mp_func_watch = 1'b0;
  mp_watch      = 1'b0;
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!KindsMask[mem]) continue;
    for (int unsigned port = 0; port < KZ_PORTS_MAX; port++) begin
      bit present;
      present = port < mp_port_count(mem);
      check(present ? mp_ce[mem][port] > 0 : mp_ce[mem][port] == 0, $sformatf(
            "mem %0d port %0d carried %0d requests", mem, port, mp_ce[mem][port]));
    end
  end
  check(mp_func_errors == 0, $sformatf("%0d transparency errors", mp_func_errors));
  check(lock === '0, $sformatf("lock_o 0x%04h without a run", lock));
endtask

// -----------------------------------------------------------------------------
// Transparent runs
// -----------------------------------------------------------------------------
// Each pass has a prediction and a test pass through the ports of the pass,
// so the read ports take over in pass order and the writes of the 1R2W
// move from port 0 to port 1. No cycle holds two ports.
function automatic void kinds_check_tm_ports(input string label);
  int unsigned reads[KZ_NUM_MEMS][$];
  int unsigned writes[KZ_NUM_MEMS][$];
  reads[KindsTwoWrite]   = '{2};
  writes[KindsTwoWrite]  = '{0, 1};
  reads[KindsThreeRead]  = '{1, 2, 3};
  writes[KindsThreeRead] = '{0};
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (!KindsMask[mem]) continue;
    check(kinds_read_order[mem] == reads[mem] && kinds_write_order[mem] == writes[mem], $sformatf(
          "%s: mem %0d reads through ports %s and writes through %s, expected %s and %s",
          label,
          mem,
          kinds_order_str(
              kinds_read_order[mem]
          ),
          kinds_order_str(
              kinds_write_order[mem]
          ),
          kinds_order_str(
              reads[mem]
          ),
          kinds_order_str(
              writes[mem]
          )
          ));
    check(kinds_write_pairs[mem] == 0 && kinds_read_pairs[mem] == 0, $sformatf(
          "%s: mem %0d drove two ports in %0d cycles",
          label,
          mem,
          kinds_write_pairs[mem] + kinds_read_pairs[mem]
          ));
  end
endfunction

task automatic mp_kinds_transparent();
  /* verilator no_inline_task */
  kz_status_t status;
  int unsigned algs[2] = '{1, 2};

  foreach (algs[i]) begin
    string label;
    label = $sformatf("transparent alg %0d", algs[i]);
    tm_fill(KindsMask);
    kinds_watch_start();
    tm_run(label, tm_setup(KindsMask, algs[i]), status);
    kinds_watch = 1'b0;
    check(status.go && status.session_count == 3 && status.content_lost == '0, $sformatf(
          "%s: %s session_count %0d", label, kz_status_str(status), status.session_count));
    kinds_check_tm_ports(label);
  end

  // A stuck read-data bit of port 3, read in pass 2 only, and a decoder
  // fault of write port 1, used in pass 1 only
  tm_add_fault(KindsThreeRead, kz_data_out(3, 9, 1'b0));
  tm_add_fault(KindsTwoWrite, kz_port_decoder(1, 1'b0, 'h2A, 'h5D3));
  tm_fill(KindsMask);
  kinds_watch_start();
  tm_run("transparent port faults", tm_setup(KindsMask, 1), status);
  kinds_watch = 1'b0;
  check(status.fail_mask == KindsMask && status.content_lost == KindsMask && !status.go, $sformatf(
        "transparent port faults: fail_mask 0x%04h content_lost 0x%04h go %b",
        status.fail_mask,
        status.content_lost,
        status.go
        ));
  kinds_check_tm_ports("transparent port faults");
  check(kinds_watch_errors == 0, $sformatf("%0d cycle watch errors", kinds_watch_errors));
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_mp_kinds_test(input string name, output bit known);
  /* verilator no_inline_task */
  known = 1'b1;
  if (name.len() < 9 || name.substr(0, 8) != "mp_kinds_") begin
    known = 1'b0;
    return;
  end
  case (name)
    "mp_kinds_ring", "mp_kinds_extest": kinds_extest_begin();
    default:                            march_begin();
  endcase
  march_model.power_budget = KZ_DEFAULT_BUDGET;
  kinds_watch_errors       = 0;
  case (name)
    "mp_kinds_passes":        mp_kinds_passes();
    "mp_kinds_port_fault":    mp_kinds_port_fault();
    "mp_kinds_interport":     mp_kinds_interport();
    "mp_kinds_spare":         mp_kinds_spare();
    "mp_kinds_pass2_control": mp_kinds_pass2_control();
    "mp_kinds_drain":         mp_kinds_drain();
    "mp_kinds_ring":          mp_kinds_ring();
    "mp_kinds_extest":        mp_kinds_extest();
    "mp_kinds_functional":    mp_kinds_functional();
    "mp_kinds_transparent": begin
      tm_begin();
      mp_kinds_transparent();
    end
    default:                  known = 1'b0;
  endcase
endtask

task automatic dispatch_mp_kinds(input string name, output bit known);
  /* verilator no_inline_task */
  run_mp_kinds_test(name, known);
endtask

`endif
