// =============================================================================
// review_tests.svh : run time, repair pin and wrapper reset tests
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
// verilog_format: off  Verible does not align localparam values
localparam longint unsigned        ReviewCminusWords   = 4096;
localparam longint unsigned        ReviewCminusLimit   = 10 * ReviewCminusWords + 40;
localparam int unsigned            ReviewReportLimit   = 10;
localparam int unsigned            ReviewRepairMem     = 8;
localparam int unsigned            ReviewRepairAddr    = 'h04B;
localparam int unsigned            ReviewFusedMems[2]  = '{9, 7};
localparam int unsigned            ReviewFusedAddrs[2] = '{'h2A5, 'h1234};
localparam int unsigned            ReviewFusedRows[2]  = '{1, 2};   // spare row index
localparam int unsigned            ReviewFusedCols[2]  = '{1, 3};   // spare column index
localparam int unsigned            ReviewFusedBits[2]  = '{37, 20};
localparam int unsigned            ReviewProgramBusy   = 80;       // clk_i cycles per OTP program
localparam int unsigned            ReviewReleaseAfter  = 1;        // programs before the release
localparam int unsigned            ReviewReleaseLand   = 8;        // clk_i cycles, update to effect
localparam logic [KZ_NUM_MEMS-1:0] ReviewWrstnRunMask  = 16'h0204;
localparam int unsigned            ReviewWrstnRounds   = 4;
localparam int unsigned            ReviewWrstnSpacing  = 400;      // clk_i cycles between pulses
localparam int unsigned            ReviewWrstnTail     = 40;       // clk_i cycles of traffic after
localparam int unsigned            ReviewResetEdges    = 2;        // WRCK edges that end wrstn_i
localparam int unsigned            ReviewStatusBits    = 48;       // status up to owned
// verilog_format: on

// -----------------------------------------------------------------------------
// Repair pin watch
// -----------------------------------------------------------------------------
// Pins of a memory in review_steady_mask must not move at all. Pins of any
// other memory may move only at an edge with lock_o high before and after.
// Memories in review_free_mask must keep lock_o low.
bit                           review_pin_watch;
logic [KZ_NUM_MEMS-1:0]       review_steady_mask;
logic [KZ_NUM_MEMS-1:0]       review_free_mask;
kz_repair_t [KZ_NUM_MEMS-1:0] review_pins_before;
logic [KZ_NUM_MEMS-1:0]       review_lock_before;
int unsigned                  review_pin_changes[KZ_NUM_MEMS];
longint unsigned              review_last_change[KZ_NUM_MEMS];
int unsigned                  review_pin_reports;

initial begin
  review_pin_watch   = 1'b0;
  review_steady_mask = '0;
  review_free_mask   = '0;
  review_pin_reports = 0;
end

function automatic void review_pin_error(input string message);
  review_pin_reports++;
  if (review_pin_reports <= ReviewReportLimit) error(message);
  else errors++;
endfunction

always @(posedge clk_i) begin
  if (review_pin_watch) begin
    for (int mem = 0; mem < KZ_NUM_MEMS; mem++) begin
      if (mem_repair[mem] !== review_pins_before[mem]) begin
        review_pin_changes[mem]++;
        review_last_change[mem] = clk_cycles;
        if (review_steady_mask[mem]) begin
          review_pin_error($sformatf(
                           "cycle %0d: mem %0d repair pins moved from %s to %s",
                           clk_cycles,
                           mem,
                           kz_ref_fuse_pkg::kz_ref_fuse_repair_str(
                               review_pins_before[mem]
                           ),
                           kz_ref_fuse_pkg::kz_ref_fuse_repair_str(
                               mem_repair[mem]
                           )
                           ));
        end else if (review_lock_before[mem] !== 1'b1 || lock[mem] !== 1'b1) begin
          review_pin_error($sformatf(
                           "cycle %0d: mem %0d repair pins moved to %s with lock_o %b then %b",
                           clk_cycles,
                           mem,
                           kz_ref_fuse_pkg::kz_ref_fuse_repair_str(
                               mem_repair[mem]
                           ),
                           review_lock_before[mem],
                           lock[mem]
                           ));
        end
      end
      if (review_free_mask[mem] && lock[mem] !== 1'b0) begin
        review_pin_error(
            $sformatf("cycle %0d: mem %0d in function with lock_o %b", clk_cycles, mem, lock[mem]));
      end
    end
    review_pins_before = mem_repair;
    review_lock_before = lock;
  end
end

function automatic void review_watch_pins(input logic [KZ_NUM_MEMS-1:0] steady,
                                          input logic [KZ_NUM_MEMS-1:0] free);
  review_pins_before = mem_repair;
  review_lock_before = lock;
  review_steady_mask = steady;
  review_free_mask   = free;
  foreach (review_pin_changes[mem]) begin
    review_pin_changes[mem] = 0;
    review_last_change[mem] = 0;
  end
  review_pin_watch = 1'b1;
endfunction

function automatic void review_unwatch_pins();
  review_pin_watch = 1'b0;
endfunction

// -----------------------------------------------------------------------------
// March C- on 4,096 words in raw mode
// -----------------------------------------------------------------------------
// The plain run comes first for comparison only. The raw run also carries
// the analyzer verdict, whose latency is not fixed here.
task automatic review_cminus_raw();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  longint unsigned plain;

  setup = march_setup(KZ_NUM_MEMS'(1) << MarchTargetMem, 1);
  march_run("march c- mem 2", setup, status);
  plain = longint'(status.run_cycles);

  setup.raw = 1'b1;
  march_run("march c- mem 2 raw", setup, status);
  check(status.go, $sformatf("raw run: %s", kz_status_str(status)));
  $display("%t raw run_cycles %0d, plain %0d, raw adds %0d", $realtime, status.run_cycles, plain,
           longint'(status.run_cycles) - longint'(plain));
  march_target("march_cminus_4096_raw", longint'(status.run_cycles), ReviewCminusLimit);
endtask

// -----------------------------------------------------------------------------
// Repair pins of memories in function
// -----------------------------------------------------------------------------
// Fused repairs on memories 7 and 9, one row and one column each, on spare
// indices other than 0 where the memory has them
int unsigned            review_fused[2];
int unsigned            review_repair;
logic [KZ_NUM_MEMS-1:0] review_fused_mask;

// A memory with a spare row and a spare column stands in for a fused one,
// and one with a spare row for the repaired one, where the cluster lacks them
task automatic review_pick();
  /* verilator no_inline_task */
  logic [KZ_NUM_MEMS-1:0] taken;
  int unsigned            mem;
  taken = '0;
  foreach (ReviewFusedMems[i]) taken[ReviewFusedMems[i]] = 1'b1;
  taken[ReviewRepairMem] = 1'b1;
  review_fused_mask      = '0;
  foreach (ReviewFusedMems[i]) begin
    fuse_pick(ReviewFusedMems[i], 1, 1, taken, mem);
    review_fused[i]        = mem;
    review_fused_mask[mem] = 1'b1;
  end
  fuse_pick(ReviewRepairMem, 1, 0, taken, mem);
  review_repair = mem;
endtask

function automatic int unsigned review_spare(input int unsigned wanted, input int unsigned count);
  return (count > wanted) ? wanted : count - 1;
endfunction

function automatic void review_fused_values(output kz_repair_t values[KZ_NUM_MEMS]);
  int unsigned mem;
  int unsigned column;
  fuse_no_repair(values);
  foreach (review_fused[i]) begin
    mem    = review_fused[i];
    column = review_spare(ReviewFusedCols[i], MEM_CFG[mem].spare_cols);
    values[mem] = fuse_row_repair(review_spare(ReviewFusedRows[i], MEM_CFG[mem].spare_rows),
                                  fuse_row_of(mem, ReviewFusedAddrs[i]));
    values[mem].col_en[column]  = 1'b1;
    values[mem].col_bit[column] = KZ_BIT_IDX_W'(ReviewFusedBits[i] % MEM_CFG[mem].width);
  end
endfunction

task automatic review_fused_power_up();
  /* verilator no_inline_task */
  kz_repair_t values[KZ_NUM_MEMS];
  foreach (review_fused[i]) begin
    fuse_dead_word(review_fused[i], fuse_fit(review_fused[i], ReviewFusedAddrs[i]));
  end
  review_fused_values(values);
  fuse_preload_slot(0, values);
  fuse_power_up($sformatf("fused mems %0d and %0d", review_fused[1], review_fused[0]));
  for (int unsigned mem = 0; mem < KZ_NUM_MEMS; mem++) begin
    if (review_fused_mask[mem]) begin
      check(mem_repair[mem] != '0, $sformatf("mem %0d repair pins still 0 after the load", mem));
    end
  end
endtask

// Memory 8 is analyzed and soft repaired while memories 7 and 9 hold fused
// repairs. Every other memory stays in function with traffic.
task automatic fuse_pins_steady();
  /* verilator no_inline_task */
  logic [KZ_NUM_MEMS-1:0] free;
  kz_repair_t             original;
  longint unsigned        sent;
  longint unsigned        settled;
  int unsigned            mem;

  review_pick();
  mem = review_repair;
  review_fused_power_up();
  free = ~(KZ_NUM_MEMS'(1) << mem);
  for (int unsigned other = 0; other < KZ_NUM_MEMS; other++) u_sys.forget(other);
  review_watch_pins(free, free);
  u_sys.start_random(free);

  // Raw test, which keeps the memory owned
  fuse_dead_word(mem, fuse_fit(mem, ReviewRepairAddr));
  fuse_analyze($sformatf("mem %0d", mem), KZ_NUM_MEMS'(1) << mem);
  check(review_pin_changes[mem] == 0, $sformatf(
        "mem %0d repair pins moved %0d times during its runs", mem, review_pin_changes[mem]));
  check(lock[mem] === 1'b1, $sformatf("mem %0d not locked after its runs", mem));

  // Soft repair
  original = mem_repair[mem];
  sent     = clk_cycles;
  fuse_soft_repair($sformatf("soft repair mem %0d", mem));
  settled = clk_cycles;
  check(mem_repair[mem] != original, $sformatf(
        "mem %0d repair pins unchanged by the soft repair", mem));
  check(
      review_pin_changes[mem] > 0 &&
        review_last_change[mem] >= sent &&
        review_last_change[mem] <= settled,
      $sformatf(
      "mem %0d repair pins moved %0d times, last at cycle %0d, soft repair window %0d to %0d",
      mem,
      review_pin_changes[mem],
      review_last_change[mem],
      sent,
      settled
      ));
  $display("%t mem %0d repair pins moved %0d times, %0d cycles after the KZ_RUN scan began",
           $realtime, mem, review_pin_changes[mem], review_last_change[mem] - sent);

  // Release, then the watch ends with the traffic
  fuse_release("release");
  wait_clk(100);
  u_sys.stop_random();
  review_unwatch_pins();
  for (int unsigned other = 0; other < KZ_NUM_MEMS; other++) begin
    if (review_fused_mask[other]) begin
      check(u_sys.random_reads[other] > 0, $sformatf("no checked read on mem %0d", other));
    end
  end
  fuse_check_pins("after release");
  fuse_functional_faults("after soft repair");
endtask

// -----------------------------------------------------------------------------
// Release during a burn
// -----------------------------------------------------------------------------
// Memory 8 is released while its record is programmed. It keeps its empty
// segment, the burn commits with KZ_ERR_REPAIR_REFUSED, and the repair
// arrives with the next power-up.
task automatic fuse_release_mid_burn();
  /* verilator no_inline_task */
  kz_status_t             status;
  kz_repair_t             kept;
  logic [KZ_NUM_MEMS-1:0] free;
  int unsigned            programs;
  int unsigned            mem;

  review_pick();
  mem = review_repair;
  review_fused_power_up();
  fuse_dead_word(mem, fuse_fit(mem, ReviewRepairAddr));
  fuse_analyze($sformatf("mem %0d", mem), KZ_NUM_MEMS'(1) << mem);

  // Prediction: the burn as accepted, with the segment of the memory kept
  u_otp.set_timing(1, ReviewProgramBusy, 4);
  kept = fuse_model.segment[mem];
  fuse_model.burn(fuse_owned, u_otp.stuck_blank);
  check(fuse_model.accepted && fuse_model.status.pgm_done, "model refused the burn");
  fuse_model.segment[mem]                  = kept;
  fuse_model.errors[KZ_ERR_REPAIR_REFUSED] = 1'b1;

  // The memory carries no traffic, because its dead word stays unrepaired
  free = ~(KZ_NUM_MEMS'(1) << mem);
  for (int unsigned other = 0; other < KZ_NUM_MEMS; other++) u_sys.forget(other);
  review_watch_pins('1, free);
  u_sys.start_random(free);
  u_otp.clear_log();
  fuse_pgm_update();
  fuse_wait_otp("burn", 1'b1, ReviewReleaseAfter);
  fuse_unsettled();
  fuse_command(KZ_CMD_RELEASE);
  wait_clk(ReviewReleaseLand);
  programs = u_otp.programs;
  fuse_idle(FuseSettle);
  fuse_settled('0);
  check(programs < fuse_model.record.size(), $sformatf(
        "release landed after %0d of %0d record programs", programs, fuse_model.record.size()));
  $display("%t release landed after %0d of %0d record programs", $realtime, programs,
           fuse_model.record.size());

  fuse_wait_idle("after the burn", status);
  u_sys.stop_random();
  review_unwatch_pins();
  fuse_check_status("after the burn", status);
  fuse_check_otp("after the burn");
  fuse_check_ops("after the burn");
  fuse_check_pins("after the burn");
  check(status.owned == '0, $sformatf("owned 0x%04h after the release", status.owned));
  check(status.fuse.pgm_done && status.fuse.pgm_slot == 1, $sformatf(
        "burn did not commit slot 1: %s", kz_ref_fuse_pkg::kz_ref_fuse_status_str(status.fuse)));

  u_otp.set_timing(1, 8, 4);
  fuse_power_up("power-up");
  check(fuse_model.status.loaded_slot == 1, "model did not load slot 1");
  fuse_functional_faults("after power-up");
endtask

// -----------------------------------------------------------------------------
// wrstn_i alone under APB traffic
// -----------------------------------------------------------------------------
// An APB run goes on while wrstn_i is pulsed. Transfers of three cycles run
// back to back, so one ends in the first, second or third clk_i cycle after
// each reset has ended, and the WSP then captures the status at its first
// edge.
task automatic apb_wrstn_traffic();
  /* verilator no_inline_task */
  kz_setup_t       setup;
  kz_status_t      status;
  apb_word_t       word;
  apb_word_t       irq_enable;
  longint unsigned asserted[ReviewWrstnRounds];
  longint unsigned reset_end[ReviewWrstnRounds];
  int unsigned     first_access[ReviewWrstnRounds];
  int unsigned     in_reset;

  setup = march_setup(ReviewWrstnRunMask, ApbMatsAlg, 4'b0011, 1'b0);
  apb_start("wrstn run", setup);
  u_sys.start_random(~ReviewWrstnRunMask);
  wait_clk(ReviewWrstnTail);
  u_apb.set_gap(0, 0);
  apb_traffic_log.delete();
  apb_traffic_on = 1'b1;
  fork
    apb_traffic();
  join_none

  // Pulses at shifting clk_i phases
  for (int unsigned round = 0; round < ReviewWrstnRounds; round++) begin
    wait_clk(ReviewWrstnSpacing + round);
    asserted[round] = clk_cycles;
    u_wsp.pulse_wrstn(2 + round % 2);
    repeat (ReviewResetEdges) @(posedge wrck_i);
    reset_end[round] = clk_cycles;
    u_wsp.wir1(KZ_WIR_STATUS);
    u_wsp.peek_status(ReviewStatusBits, status);
    check(status.busy && status.owned == ReviewWrstnRunMask, $sformatf(
          "round %0d: first status capture after wrstn_i: %s", round, kz_status_str(status)));
  end
  wait_clk(ReviewWrstnTail);
  apb_traffic_on = 1'b0;
  u_apb.idle(1);

  // Every transfer taken, with the run busy throughout
  in_reset     = 0;
  irq_enable = '0;
  foreach (first_access[round]) first_access[round] = 0;
  foreach (apb_traffic_log[i]) begin
    apb_log_t entry;
    entry = apb_traffic_log[i];
    check(entry.slverr === 1'b0, $sformatf(
          "access at cycle %0d to 0x%03h PSLVERR=%b", entry.cycle, entry.addr, entry.slverr));
    if (!entry.write && entry.addr == apb_reg("ID")) begin
      check(entry.rdata == apb_const("ID_VALUE"), $sformatf(
            "ID read 0x%08h at cycle %0d", entry.rdata, entry.cycle));
    end
    if (!entry.write && entry.addr == apb_reg("STATUS")) begin
      check(apb_flag("STATUS_BUSY", entry.rdata), $sformatf(
            "STATUS 0x%08h at cycle %0d, run not busy", entry.rdata, entry.cycle));
    end
    if (entry.write) irq_enable = entry.wdata;
    foreach (asserted[round]) begin
      if (entry.cycle >= asserted[round] && entry.cycle <= reset_end[round]) in_reset++;
      if (entry.cycle >= reset_end[round] && entry.cycle <= reset_end[round] + 2) begin
        first_access[round]++;
      end
    end
  end
  check(in_reset > 0, "no APB transfer ended while wrstn_i was in effect");
  foreach (first_access[round]) begin
    check(first_access[round] > 0, $sformatf(
          "round %0d: %0d access phases in the three cycles after wrstn_i ended",
          round,
          first_access[round]
          ));
  end
  apb_load("wrstn", apb_reg("IRQ_ENABLE"), word);
  check(word == irq_enable, $sformatf("IRQ_ENABLE 0x%08h, expected 0x%08h", word, irq_enable));
  $display("%t %0d APB transfers, %0d of them with wrstn_i in effect", $realtime,
           apb_traffic_log.size(), in_reset);

  // The run ends as predicted and the WSP sees its result
  u_apb.set_gap(0, ApbGapMax);
  apb_store("irq off", apb_reg("IRQ_ENABLE"), '0);
  apb_finish("wrstn run", setup);
  apb_check_run("wrstn run");
  u_sys.stop_random();
  u_wsp.idle(KZ_TB_STATUS_AGE);
  u_wsp.read_status(status);
  check(
      !status.busy && status.done && status.go == march_model.go &&
        status.owned == ReviewWrstnRunMask,
      $sformatf("WSP status after the run: %s", kz_status_str(status)));
  apb_release("wrstn release");
  apb_functional("after release", '1);
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_review_test(input string name, output bit known);
  /* verilator no_inline_task */
  known = 1'b1;
  case (name)
    "march_cminus_4096_raw": begin
      march_begin();
      review_cminus_raw();
    end
    "fuse_pins_steady": begin
      fuse_begin();
      fuse_pins_steady();
    end
    "fuse_release_mid_burn": begin
      fuse_begin();
      fuse_release_mid_burn();
    end
    "apb_wrstn_traffic": begin
      apb_begin();
      apb_wrstn_traffic();
    end
    default: known = 1'b0;
  endcase
endtask
