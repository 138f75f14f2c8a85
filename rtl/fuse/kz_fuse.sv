// =============================================================================
// kz_fuse.sv : repair registers, OTP record and power-up repair
// =============================================================================

`include "kz_assert.svh"

module kz_fuse
  import kz_pkg::*;
  import kz_fuse_pkg::*;
#(
    parameter kz_cluster_cfg_t MEM_CFG = KZ_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // OTP array
    output logic                     otp_rd_o,
    output logic                     otp_pgm_o,
    output logic [KZ_OTP_ADDR_W-1:0] otp_addr_o,
    output logic [KZ_OTP_DATA_W-1:0] otp_wdata_o,
    input  logic [KZ_OTP_DATA_W-1:0] otp_rdata_i,
    input  logic                     otp_busy_i,

    // Commands and views
    input  logic         soft_repair_i,
    input  logic         fuse_pgm_i,
    input  logic         view_sel_valid_i,
    input  kz_view_sel_t view_sel_i,
    output kz_view_t     view_o,

    // Run state and analyzer solutions
    input logic                           run_busy_i,
    input logic         [KZ_NUM_MEMS-1:0] owned_i,
    input kz_bira_sol_t [KZ_NUM_MEMS-1:0] bira_sol_i,

    // Repair pins and status
    output kz_repair_t      [KZ_NUM_MEMS-1:0] segment_o,
    output logic                              ready_o,
    output logic                              busy_o,
    output logic            [   KZ_ERR_W-1:0] err_set_o,
    output kz_fuse_status_t                   status_o
);

  typedef enum logic [3:0] {
    ST_LOAD       = 4'd0,
    ST_LOAD_SHIFT = 4'd1,
    ST_LOAD_END   = 4'd2,
    ST_IDLE       = 4'd3,
    ST_VIEW       = 4'd4,
    ST_GATHER     = 4'd5,
    ST_PREP       = 4'd6,
    ST_PGM        = 4'd7,
    ST_VERIFY     = 4'd8,
    ST_COMMIT     = 4'd9,
    ST_CHECK      = 4'd10,
    ST_FINISH     = 4'd11
  } state_e;

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned COUNT_W     = KZ_OTP_ADDR_W + 1;
  localparam int unsigned SCAN_WORDS  = KZ_OTP_SLOTS * KZ_OTP_SLOT_WORDS;
  localparam int unsigned CHAIN_BITS  = kz_chain_width(MEM_CFG);
  localparam int unsigned SHIFT_W     = $clog2(CHAIN_BITS + 1);
  // verilog_format: on

  state_e                     state_q;
  logic   [      COUNT_W-1:0] count_q;
  logic   [KZ_SLOT_IDX_W-1:0] pgm_slot_q;
  logic   [ KZ_OTP_SLOTS-1:0] available_q;
  logic                       pgm_req_q;
  logic                       pgm_ok_q;
  logic                       ready_q;
  logic                       loaded_q;
  logic   [KZ_SLOT_IDX_W-1:0] loaded_slot_q;
  logic                       pgm_done_q;
  logic                       pgm_fail_q;
  logic   [KZ_OTP_DATA_W-1:0] expected_q;
  logic   [      SHIFT_W-1:0] shift_q;
  logic                       soft_update_q;
  logic   [     KZ_ERR_W-1:0] err_set;
  logic                       loading;
  logic                       pgm_busy;

  assign loading = state_q inside {ST_LOAD, ST_LOAD_SHIFT, ST_LOAD_END};
  assign pgm_busy = pgm_req_q || (state_q inside {ST_GATHER, ST_PREP, ST_PGM, ST_VERIFY,
                                                  ST_COMMIT, ST_CHECK, ST_FINISH});

  // ---------------------------------------------------------------------------
  // Repair chain and checks
  // ---------------------------------------------------------------------------
  logic                          soft_apply;
  logic                          chain_capture;
  logic                          chain_shift;
  logic                          chain_rotate;
  logic       [ KZ_NUM_MEMS-1:0] chain_update;
  logic                          last_shift;
  logic                          stage_clear;
  logic                          stage_write;
  logic       [KZ_MEM_IDX_W-1:0] stage_mem;
  kz_repair_t                    stage_repair;
  kz_repair_t [ KZ_NUM_MEMS-1:0] staging;
  logic                          any_taken;
  logic                          unrepairable;
  logic                          untested;
  logic                          unlocked_change;
  logic       [ KZ_NUM_MEMS-1:0] pending_unlocked;
  logic       [ KZ_NUM_MEMS-1:0] locked;
  logic                          repair_refused;

  assign locked = owned_i & {KZ_NUM_MEMS{!run_busy_i}};

  kz_fuse_chain #(
      .MEM_CFG(MEM_CFG)
  ) u_chain (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .bira_sol_i        (bira_sol_i),
      .locked_i          (locked),
      .capture_i         (chain_capture),
      .shift_i           (chain_shift),
      .rotate_i          (chain_rotate),
      .update_i          (chain_update),
      .stage_clear_i     (stage_clear),
      .stage_write_i     (stage_write),
      .stage_mem_i       (stage_mem),
      .stage_repair_i    (stage_repair),
      .segment_o         (segment_o),
      .staging_o         (staging),
      .any_taken_o       (any_taken),
      .unrepairable_o    (unrepairable),
      .untested_o        (untested),
      .unlocked_change_o (unlocked_change),
      .pending_unlocked_o(pending_unlocked)
  );

  // Refusal rules shared by soft repair and KZ_FUSE_PGM
  assign repair_refused = run_busy_i || !any_taken || unrepairable || untested || unlocked_change;

  // ---------------------------------------------------------------------------
  // OTP access engine
  // ---------------------------------------------------------------------------
  logic                     otp_req;
  logic                     otp_pgm;
  logic [KZ_OTP_ADDR_W-1:0] otp_addr;
  logic [KZ_OTP_DATA_W-1:0] otp_wdata;
  logic                     otp_accept;
  logic                     otp_done;
  logic [KZ_OTP_DATA_W-1:0] otp_rdata;

  kz_fuse_otp u_otp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (otp_req),
      .pgm_i      (otp_pgm),
      .addr_i     (otp_addr),
      .wdata_i    (otp_wdata),
      .accept_o   (otp_accept),
      .done_o     (otp_done),
      .rdata_o    (otp_rdata),
      .otp_rd_o   (otp_rd_o),
      .otp_pgm_o  (otp_pgm_o),
      .otp_addr_o (otp_addr_o),
      .otp_wdata_o(otp_wdata_o),
      .otp_rdata_i(otp_rdata_i),
      .otp_busy_i (otp_busy_i)
  );

  // ---------------------------------------------------------------------------
  // Record words
  // ---------------------------------------------------------------------------
  logic                      rec_start;
  logic [ KZ_OTP_DATA_W-1:0] rec_word;
  logic [KZ_SLOT_WORD_W-1:0] rec_length;
  logic [       COUNT_W-1:0] rec_words;

  assign rec_start = (state_q == ST_PREP) || (state_q == ST_PGM && otp_done && count_q == rec_words);
  assign rec_words = COUNT_W'(rec_length);

  kz_fuse_rec u_rec (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .staging_i(staging),
      .start_i  (rec_start),
      .next_i   (otp_accept && (state_q == ST_PGM || state_q == ST_VERIFY)),
      .word_o   (rec_word),
      .length_o (rec_length)
  );

  // ---------------------------------------------------------------------------
  // Power-up scan
  // ---------------------------------------------------------------------------
  logic                     load_found;
  logic [KZ_SLOT_IDX_W-1:0] load_slot;
  logic                     load_committed;
  logic [ KZ_OTP_SLOTS-1:0] load_blank;
  logic                     load_crc_error;

  kz_fuse_load u_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .word_valid_i  (otp_done && state_q == ST_LOAD),
      .addr_i        (otp_addr_o),
      .word_i        (otp_rdata),
      .stage_clear_o (stage_clear),
      .stage_write_o (stage_write),
      .stage_mem_o   (stage_mem),
      .stage_repair_o(stage_repair),
      .found_o       (load_found),
      .found_slot_o  (load_slot),
      .committed_o   (load_committed),
      .blank_o       (load_blank),
      .crc_error_o   (load_crc_error)
  );

  // ---------------------------------------------------------------------------
  // View selection
  // ---------------------------------------------------------------------------
  kz_view_sel_t                      view_sel_q;
  logic                              view_pending_q;
  logic                              view_valid_q;
  logic         [KZ_VIEW_DATA_W-1:0] view_repair_q;
  logic         [ KZ_OTP_DATA_W-1:0] view_word_q;
  logic                              view_otp;
  logic                              view_in_range;

  assign view_otp      = (view_sel_q.kind == KZ_VIEW_OTP);
  assign view_in_range = (view_sel_q.index < 8'(KZ_NUM_MEMS));

  // ---------------------------------------------------------------------------
  // OTP requests
  // ---------------------------------------------------------------------------
  logic                     mismatch;
  logic [KZ_SLOT_IDX_W-1:0] scan_slot;
  logic [KZ_SLOT_IDX_W-1:0] free_slot;

  assign mismatch  = otp_done && (otp_rdata != expected_q);
  assign scan_slot = ~count_q[KZ_OTP_ADDR_W-1:KZ_SLOT_WORD_W];

  // Lowest slot still available
  always_comb begin
    free_slot = '0;
    for (int s = KZ_OTP_SLOTS - 1; s >= 0; s--) begin
      if (available_q[s]) free_slot = KZ_SLOT_IDX_W'(s);
    end
  end

  always_comb begin
    otp_req   = 1'b0;
    otp_pgm   = 1'b0;
    otp_addr  = {pgm_slot_q, count_q[KZ_SLOT_WORD_W-1:0]};
    otp_wdata = rec_word;
    unique case (state_q)
      ST_LOAD: begin
        otp_req  = (count_q < COUNT_W'(SCAN_WORDS));
        otp_addr = {scan_slot, count_q[KZ_SLOT_WORD_W-1:0]};
      end
      ST_VIEW: begin
        otp_req  = (count_q == '0);
        otp_addr = view_sel_q.index;
      end
      ST_PGM: begin
        otp_req = (count_q < rec_words);
        otp_pgm = 1'b1;
      end
      ST_VERIFY: otp_req = (count_q < rec_words) && !mismatch;
      ST_COMMIT: begin
        otp_req   = (count_q == '0);
        otp_pgm   = 1'b1;
        otp_addr  = {pgm_slot_q, KZ_SLOT_WORD_W'(KZ_OTP_SLOT_WORDS - 1)};
        otp_wdata = KZ_OTP_COMMIT;
      end
      ST_CHECK: begin
        otp_req   = (count_q == '0);
        otp_addr  = {pgm_slot_q, KZ_SLOT_WORD_W'(KZ_OTP_SLOT_WORDS - 1)};
        otp_wdata = KZ_OTP_COMMIT;
      end
      default:   ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic pgm_decide;
  logic pgm_start;
  logic pgm_refuse;
  logic soft_refuse;

  assign pgm_decide = (state_q == ST_IDLE) && pgm_req_q && !soft_update_q;
  assign pgm_start = pgm_decide && !repair_refused && (available_q != '0);
  assign pgm_refuse = (pgm_decide && !pgm_start) || (fuse_pgm_i && (loading || pgm_busy));
  assign soft_refuse = soft_repair_i && (loading || pgm_busy || soft_update_q || repair_refused);
  assign soft_apply = soft_repair_i && !soft_refuse;

  // The chain is shifted for the power-up load and rotated once at the
  // start of a burn, which copies the merged values into the staging
  // register for the record builder.
  assign chain_capture = soft_apply || pgm_start;
  assign chain_shift   = (state_q == ST_LOAD_SHIFT) || (state_q == ST_GATHER);
  assign chain_rotate  = (state_q == ST_GATHER);
  assign last_shift    = (shift_q == SHIFT_W'(CHAIN_BITS - 1));

  always_comb begin
    chain_update = '0;
    if (state_q == ST_LOAD_END && load_found) chain_update = '1;
    if (soft_update_q || (state_q == ST_FINISH && pgm_ok_q)) chain_update = locked;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_LOAD;
      count_q       <= '0;
      pgm_slot_q    <= '0;
      available_q   <= '0;
      pgm_req_q     <= 1'b0;
      pgm_ok_q      <= 1'b0;
      ready_q       <= 1'b0;
      loaded_q      <= 1'b0;
      loaded_slot_q <= '0;
      pgm_done_q    <= 1'b0;
      pgm_fail_q    <= 1'b0;
      expected_q    <= '0;
      shift_q       <= '0;
      soft_update_q <= 1'b0;
    end else begin
      if (otp_accept) begin
        count_q    <= count_q + 1'b1;
        expected_q <= otp_wdata;
      end

      if (chain_shift) shift_q <= last_shift ? '0 : shift_q + 1'b1;
      soft_update_q <= soft_apply;

      // Burn requests
      if (fuse_pgm_i && !loading && !pgm_busy) begin
        pgm_req_q <= 1'b1;
      end else if (pgm_decide) begin
        pgm_req_q <= 1'b0;
      end

      unique case (state_q)
        ST_LOAD: if (otp_done && count_q == COUNT_W'(SCAN_WORDS)) state_q <= ST_LOAD_SHIFT;

        ST_LOAD_SHIFT: if (last_shift) state_q <= ST_LOAD_END;

        ST_LOAD_END: begin
          ready_q       <= 1'b1;
          loaded_q      <= load_found;
          loaded_slot_q <= load_found ? load_slot : '0;
          available_q   <= load_blank;
          state_q       <= ST_IDLE;
        end

        ST_IDLE: begin
          count_q <= '0;
          if (pgm_start) begin
            pgm_slot_q             <= free_slot;
            available_q[free_slot] <= 1'b0;
            pgm_done_q             <= 1'b0;
            pgm_fail_q             <= 1'b0;
            state_q                <= ST_GATHER;
          end else if (view_pending_q && !pgm_req_q) begin
            state_q <= ST_VIEW;
          end
        end

        ST_VIEW: if (otp_done) state_q <= ST_IDLE;

        ST_GATHER: if (last_shift) state_q <= ST_PREP;

        ST_PREP: state_q <= ST_PGM;

        ST_PGM: begin
          if (otp_done && count_q == rec_words) begin
            count_q <= '0;
            state_q <= ST_VERIFY;
          end
        end

        ST_VERIFY: begin
          if (mismatch) begin
            pgm_ok_q <= 1'b0;
            state_q  <= ST_FINISH;
          end else if (otp_done && count_q == rec_words) begin
            count_q <= '0;
            state_q <= ST_COMMIT;
          end
        end

        ST_COMMIT: begin
          if (otp_done) begin
            count_q <= '0;
            state_q <= ST_CHECK;
          end
        end

        ST_CHECK: begin
          if (otp_done) begin
            pgm_ok_q <= !mismatch;
            state_q  <= ST_FINISH;
          end
        end

        ST_FINISH: begin
          pgm_done_q <= pgm_ok_q;
          pgm_fail_q <= !pgm_ok_q;
          state_q    <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Views
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_sel_q     <= '0;
      view_pending_q <= 1'b0;
      view_valid_q   <= 1'b0;
      view_repair_q  <= '0;
      view_word_q    <= '0;
    end else if (view_sel_valid_i) begin
      view_sel_q     <= view_sel_i;
      view_pending_q <= (view_sel_i.kind == KZ_VIEW_OTP);
      view_valid_q   <= 1'b0;
    end else if (!view_otp) begin
      view_valid_q <= 1'b1;
      view_repair_q <= view_in_range ? {segment_o[view_sel_q.index[KZ_MEM_IDX_W-1:0]],
                                        bira_sol_i[view_sel_q.index[KZ_MEM_IDX_W-1:0]]} : '0;
    end else begin
      if (state_q == ST_IDLE && !pgm_start && !pgm_req_q) view_pending_q <= 1'b0;
      if (state_q == ST_VIEW && otp_done && !view_pending_q) begin
        view_word_q  <= otp_rdata;
        view_valid_q <= 1'b1;
      end
    end
  end

  always_comb begin
    view_o       = '0;
    view_o.valid = view_valid_q;
    view_o.sel   = view_sel_q;
    if (view_otp) begin
      view_o.data[KZ_OTP_DATA_W-1:0] = view_word_q;
      view_o.data[KZ_OTP_DATA_W+:$bits(kz_fuse_status_t)] = status_o;
      view_o.data[KZ_OTP_DATA_W+$bits(kz_fuse_status_t)+:KZ_OTP_SLOTS] = available_q;
    end else begin
      view_o.data = view_repair_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Errors and status
  // ---------------------------------------------------------------------------
  always_comb begin
    err_set = '0;
    err_set[KZ_ERR_FUSE_REFUSED] = pgm_refuse;
    err_set[KZ_ERR_FUSE_VERIFY] = (state_q == ST_FINISH) && !pgm_ok_q;
    err_set[KZ_ERR_OTP_CRC] = load_crc_error;
    err_set[KZ_ERR_OTP_NONE] = (state_q == ST_LOAD_END) && load_committed && !load_found;
    err_set[KZ_ERR_REPAIR_REFUSED] = soft_refuse
                                  || ((soft_update_q || (state_q == ST_FINISH && pgm_ok_q))
                                      && |pending_unlocked);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_set_o <= '0;
    end else begin
      err_set_o <= err_set;
    end
  end

  always_comb begin
    status_o             = '0;
    status_o.ready       = ready_q;
    status_o.loading     = loading;
    status_o.pgm_busy    = pgm_busy;
    status_o.pgm_done    = pgm_done_q;
    status_o.pgm_fail    = pgm_fail_q;
    status_o.loaded      = loaded_q;
    status_o.loaded_slot = 3'(loaded_slot_q);
    status_o.pgm_slot    = 3'(pgm_slot_q);
  end

  // The reset level also clears ready directly. A simulator that starts with
  // the synchronized reset already low sees no reset edge before the first
  // clock, and the memories must stay locked from the first instant.
  assign ready_o = ready_q && rst_ni;
  assign busy_o  = loading || pgm_busy || soft_update_q;

  // ---------------------------------------------------------------------------
  // Assertion bookkeeping
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int unsigned COMMIT_WORD = KZ_OTP_SLOT_WORDS - 1;

  // Chain shifts since the last capture or reset
  logic [SHIFT_W:0] shifts_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shifts_seen_q <= '0;
    end else if (chain_capture) begin
      shifts_seen_q <= '0;
    end else if (chain_shift) begin
      shifts_seen_q <= shifts_seen_q + 1'b1;
    end
  end

  // Words programmed into the last slot that took a program, and the ones
  // among them that read back equal, seen at the OTP ports only
  logic                                            watch_valid_q;
  logic [    KZ_SLOT_IDX_W-1:0]                    watch_slot_q;
  logic [KZ_OTP_SLOT_WORDS-1:0]                    programmed_q;
  logic [KZ_OTP_SLOT_WORDS-1:0]                    confirmed_q;
  logic [KZ_OTP_SLOT_WORDS-1:0][KZ_OTP_DATA_W-1:0] written_q;
  logic                                            read_wait_q;
  logic [    KZ_OTP_ADDR_W-1:0]                    read_addr_q;
  logic [    KZ_SLOT_IDX_W-1:0]                    request_slot;
  logic [   KZ_SLOT_WORD_W-1:0]                    request_word;
  logic [   KZ_SLOT_WORD_W-1:0]                    read_word;
  logic                                            read_back;
  logic                                            new_slot;

  assign request_slot = otp_addr_o[KZ_OTP_ADDR_W-1:KZ_SLOT_WORD_W];
  assign request_word = otp_addr_o[KZ_SLOT_WORD_W-1:0];
  assign read_word    = read_addr_q[KZ_SLOT_WORD_W-1:0];
  assign read_back    = read_wait_q && !otp_busy_i;
  assign new_slot     = !watch_valid_q || (request_slot != watch_slot_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_valid_q <= 1'b0;
      watch_slot_q  <= '0;
      programmed_q  <= '0;
      confirmed_q   <= '0;
      written_q     <= '0;
      read_wait_q   <= 1'b0;
      read_addr_q   <= '0;
    end else begin
      // Read-back
      if (otp_rd_o) begin
        read_wait_q <= 1'b1;
        read_addr_q <= otp_addr_o;
      end else if (read_back) begin
        read_wait_q <= 1'b0;
        if (watch_valid_q && read_addr_q[KZ_OTP_ADDR_W-1:KZ_SLOT_WORD_W] == watch_slot_q) begin
          confirmed_q[read_word] <= programmed_q[read_word]
                                 && (otp_rdata_i == written_q[read_word]);
        end
      end

      // Programs
      if (otp_pgm_o && new_slot) begin
        watch_valid_q              <= 1'b1;
        watch_slot_q               <= request_slot;
        programmed_q               <= '0;
        programmed_q[request_word] <= 1'b1;
        confirmed_q                <= '0;
        written_q                  <= '0;
        written_q[request_word]    <= otp_wdata_o;
      end else if (otp_pgm_o) begin
        programmed_q[request_word] <= 1'b1;
        confirmed_q[request_word]  <= 1'b0;
        written_q[request_word]    <= written_q[request_word] | otp_wdata_o;
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `KZ_ASSERT_KNOWN(a_ready_known, ready_o, clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(a_busy_known, busy_o, clk_i, rst_ni)
  `KZ_ASSERT_KNOWN(a_err_known, err_set_o, clk_i, rst_ni)
  `KZ_ASSERT(a_ready_stays, ready_o |=> ready_o, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_request_in_idle, otp_accept && state_q == ST_IDLE, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_request_while_shifting, otp_accept && chain_shift, clk_i, rst_ni)

  // OTP programs
  `KZ_ASSERT_NEVER(a_pgm_before_ready, otp_pgm_o && !ready_q, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_pgm_while_loading, otp_pgm_o && loading, clk_i, rst_ni)
  `KZ_ASSERT(a_pgm_after_idle, otp_pgm_o |-> !$past(otp_busy_i) && !read_wait_q, clk_i, rst_ni)
  `KZ_ASSERT_NEVER(a_pgm_outside_slot, otp_pgm_o && request_slot != pgm_slot_q, clk_i, rst_ni)
  // The record words are the programmed run from word 0 up
  // verilog_format: off  Verible joins the arguments of this macro call into one long line
  `KZ_ASSERT(a_commit_after_verify,
             otp_pgm_o && request_word == KZ_SLOT_WORD_W'(COMMIT_WORD)
             |-> !new_slot && programmed_q[0] && !programmed_q[COMMIT_WORD]
                 && ((programmed_q + 1'b1) & programmed_q) == '0
                 && (confirmed_q & programmed_q) == programmed_q,
             clk_i, rst_ni)
  // verilog_format: on

  // Chain
  `KZ_ASSERT_NEVER(a_capture_while_busy, chain_capture && (loading || soft_update_q), clk_i, rst_ni)
  `KZ_ASSERT(a_load_shifts, state_q == ST_LOAD_END |-> shifts_seen_q == (SHIFT_W + 1)'(CHAIN_BITS),
             clk_i, rst_ni)
  `KZ_ASSERT(a_gather_shifts, state_q == ST_PREP |-> shifts_seen_q == (SHIFT_W + 1)'(CHAIN_BITS),
             clk_i, rst_ni)

  // Repair pins change only for a locked memory or during the power-up
  // load, and never for a released memory that no run owns
  for (genvar m = 0; m < KZ_NUM_MEMS; m++) begin : g_assert
    `KZ_ASSERT(a_segment_locked,
               (segment_o[m] != $past(segment_o[m])) |-> ($past(locked[m]) || $past(loading)),
               clk_i, rst_ni)
    `KZ_ASSERT(a_function_steady, ready_q && !owned_i[m] |=> $stable(segment_o[m]), clk_i, rst_ni)
  end

  `KZ_COVER(c_burn_done, state_q == ST_FINISH && pgm_ok_q, clk_i, rst_ni)
  `KZ_COVER(c_burn_fail, state_q == ST_FINISH && !pgm_ok_q, clk_i, rst_ni)
  `KZ_COVER(c_load_found, state_q == ST_LOAD_END && load_found, clk_i, rst_ni)
  `KZ_COVER(c_crc_error, load_crc_error, clk_i, rst_ni)

endmodule
