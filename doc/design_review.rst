====================
Design Review Record
====================

.. sectnum::

Findings
========

The architecture was reviewed before any RTL was written, by reviewers who
had only the requirements and the plan. Each row below is a failing case that
a reviewer worked through the plan, the change that was made, and the test or
run that covers it. A second reading of the plan later added rows 13 to 18.

The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - Fails wait for grants longer than a lockstep context line, so a record
       gets the context of a later operation. With a full FIFO and each memory
       failing on different operations about 176 contexts would need storage.
     - high
     - Pending-op queue of 16 entries holding context and remaining fail bits.
       A read is issued only while pending operations plus reads in flight
       stay below 16, and every fail buffer is 16 deep.
     - ``diag_disjoint_16``, ``dv/unit/diag``
   * - 2
     - A grant reaches the FIFO several cycles later, so once the FIFO is full
       each pop lets several grants out for one free entry and records are
       dropped.
     - high
     - A grant is issued only while the FIFO count plus grants in flight is
       below 32. An assertion checks that no write meets a full FIFO.
     - ``diag_grant_near_full``, ``diag_2000_fails``, assertion in every test
   * - 3
     - An APB run in the field with records on fills the FIFO, nobody drains
       it and done never comes. A tester that polls for busy low before
       draining hangs the same way.
     - high
     - APB runs are always go/no-go. Abort discards the pending queue. Status
       shows records waiting, and the tester drains while the run is busy.
     - ``diag_tester_polls_busy``, ``diag_abort_frozen``,
       ``diag_apb_post_2048``
   * - 4
     - After WS_EXTEST and a WRSTN with WRCK stopped, the WBR clock mux stays on
       WRCK and every later run fails good memories. WS_EXTEST loaded during a
       run leaves the WBR locked at speed.
     - high
     - WBR mode and mux select are levels from the current WIR and run state.
       WRSTN clears the WRCK-side select asynchronously, and a start is
       refused until the mux reports ``clk_i``.
     - ``extest_wrstn_stopped`` (WS_EXTEST, WRSTN with WRCK stopped, then a
       run that passes), ``extest_mid_run`` and ``wsp_extest_mid_run`` (abort,
       then external test), ``cmd_serial_abort``. ``dv/unit/wsp`` (select held
       while busy, WRSTN with WRCK stopped). ``dv/unit/clk_mux`` (switch-over
       at 17 clock phases and five WRCK half periods)
   * - 5
     - A burn interrupted by reset or a verify mismatch leaves a non-blank
       region with a bad CRC, every retry is refused and the die stays
       unrepaired.
     - high
     - Four OTP record slots. A burn writes the lowest blank slot, reads it
       back and programs the commit word last. Power-up waits for OTP busy to
       fall and takes the highest committed slot with a good CRC. An
       all-blank OTP means no repair and no error.
     - ``fuse_verify_mismatch``, ``fuse_cut_burn``, ``fuse_bad_crc``,
       ``fuse_slots_full``
   * - 6
     - A stuck bit in a 16,384-word memory over four backgrounds gives at
       least 131,072 failing reads, beyond a 16-bit counter.
     - high
     - 24-bit saturating counters and stop-on-nth count.
     - ``diag_gonogo_65k``
   * - 7
     - The customer's flow runs KZ_FUSE_PGM without a soft-repair command, so
       a record built from empty segments is burned and blocks later burns.
     - high
     - KZ_FUSE_PGM builds the record from valid BIRA solutions merged with the
       segments, loads the segments after the commit and is refused without a
       valid solution.
     - ``fuse_tester_flow``, ``fuse_pgm_no_soft_repair``
   * - 8
     - Status captured once after a long march returns the snapshot requested
       at the KZ_STATUS update, still showing busy.
     - medium
     - Free-running snapshot mailbox. A capture is at most 8 WRCK cycles old.
     - ``diag_status_once_after``
   * - 9
     - Soft repair after a raw run of one memory wipes the fused repair of
       another memory.
     - high
     - Per-memory solution-valid bit. Soft repair and the record use valid
       solutions only and leave other segments unchanged.
     - ``fuse_soft_repair_other``
   * - 10
     - Visiting the spare rows inside the March C- run adds ``10 * Rs * mux``
       cycles, beyond 10n + 40.
     - medium
     - Spare rows are tested in their own spare-region run. Spare columns
       ride along as extra data bits.
     - ``march_cminus_4096``, ``march_cminus_4096_raw`` (spare columns tested
       as data bits within the same bound), ``march_spare_region``
   * - 11
     - The default 16-memory instance is about 68,000 cells, above the
       40,000-cell line for layout.
     - medium
     - ``make synth`` on the full default cluster, ``make pnr`` on a reduced
       cluster from the same configuration and SDC.
     - ``make synth`` at the slow corner with the SDC of the layout
       (per-unit table). ``make pnr`` on ``KZ_PNR_CFG`` through the layout
       top ``kz_top_pnr``, synthesized flat: run C routed with 0 DRC and 0
       antenna violations and met setup and hold at both corners (+0.035 ns
       worst setup at the slow corner), on the tree before transparent
       marches. ``make gls`` on its routed netlist: the reset check and the
       21 tests of ``dv/gls/gls.list`` pass. The transparent RTL has not
       been laid out.
   * - 12
     - Exhaustive CRESTA at 4 and 4 spares needs 70 sub-analyzers per memory,
       and an arbitrary subset of orders has no bound on its shortfall.
     - high
     - Every order is built up to 2 and 2 and for pairs with a single spare
       of one kind. The other pairs carry a subset of orders chosen on random
       fault maps. The rows and bits that the sub-analyzers take are held
       once per memory in two small line tables, and each sub-analyzer keeps
       only a mask of table entries, so the 4 and 4 analyzer stays within its
       cell budget. Every pair reaches at least 95% with the table sizes
       chosen. The order table, the table sizes and the measured rates are in
       the interface specification.
     - ``dv/unit/bira`` (repair rate over random fault maps per spare pair,
       misses listed)
   * - 13
     - A later raw run replaces a memory's earlier repair, because the raw run
       bypasses it and the analysis gives the same spare to a new line, and
       KZ_FUSE_PGM burns the loss.
     - high
     - A raw main-array run loads the lines held on the repair pins into its
       analysis, and they keep their spare indices. New lines take the free
       spares only. Solution-valid is cleared at the start of the run and set
       when it completes.
     - ``bira_accumulate``, ``fuse_hot_cold``
   * - 14
     - KZ_FUSE_PGM shifts the repair registers through the chain while they
       drive live memories, so a memory in function sees its neighbours' bits
       as repair addresses.
     - high
     - Every segment of the repair chain has a shift stage and an update
       stage, and only the update stage drives the repair pins. The chain
       shifts at power-up and before a burn, and a soft repair captures into
       the shift stages. Only the segments of locked memories are updated,
       in one cycle. KZ_FUSE_PGM and soft repair are refused unless every
       memory whose repair would change is locked. A memory released during
       a burn keeps its segment until the next power-up.
     - ``fuse_pgm_traffic``, ``fuse_pins_steady`` (pins of memories in
       function checked every cycle through a soft repair of another memory),
       ``fuse_release_mid_burn``
   * - 15
     - One dead row marks every spare column unusable through its spare-column
       bits, and one dead column marks every spare row unusable, so a
       repairable memory is reported unrepairable.
     - high
     - A spare-column fail marks that column faulty only in a read that is
       not must-repair, and in a spare row only when that row is not faulty.
       Each spare row keeps up to Cs failing data bits and stays usable when
       the chosen columns cover them.
     - ``bira_dead_line``
   * - 16
     - A faulty spare row can be burned, because a main-array run never
       visits the spare rows and nothing ties the solution to a spare-region
       run.
     - high
     - Soft repair and KZ_FUSE_PGM are refused for a memory whose spare rows
       have not been tested since reset. Each spare-region run clears and
       rebuilds that memory's spare-row records, gives a new verdict and
       reassigns its spares.
     - ``bira_spare_stuck``, ``bira_spare_dead``, ``bira_main_spare_main``,
       ``bira_tester_flow``, ``fuse_pgm_no_spare_run``
   * - 17
     - A reset of ``rst_ni`` alone leaves a prefetched record in the WRCK
       domain. A new run writes record A, the tester drains the stale record,
       and its confirmation removes A. An odd command toggle repeats the last
       command the same way.
     - high
     - ``rst_ni`` also resets the WRCK half of every crossing, asserted
       asynchronously and released on WRCK. The WIR and the setup keep their
       contents.
     - ``diag_rst_mid_march``, ``cmd_start_after_rst`` (a RUN is the only
       command before ``rst_ni``, so a repeat shows as a refused start)
   * - 18
     - With three spare rows and a mux of 4, fast-row order in a spare-region
       run addresses a missing spare row 3 and never visits column 3.
     - medium
     - The visited depth of a spare-region run rounds the spare-row count up
       to a power of two, and CE stays low for spare indices at or above Rs.
     - ``dv/unit/agen`` (Rs = 3, mux 4, both orders)

Transparent marches
===================

The design of transparent marches was reviewed in the same way before its
RTL was written, by one reviewer who had the requirements and the plan's
section on transparent runs. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 19
     - WS_EXTEST is loaded early in the test pass of a transparent March RAW
       on 16,384 words. An abort deferred to the next restore point keeps the
       boundary register in parallel test for about 327,000 cycles, so every
       capture, shift and update of the tester acts in the wrong mode.
     - high
     - A WS_EXTEST or WS_INTEST_RING load ends a transparent run at once in
       either pass, sets ``content_lost`` for the session in the test pass
       and leaves the content undefined. Abort commands keep the deferred
       restore.
     - ``tmctl_extest_test``, ``tmctl_extest_predict``
   * - 20
     - A raw run finds memory 2 clean and repairable. A later transparent run
       fails it while the analyzer keeps its solution, so soft repair applies
       the empty solution and KZ_FUSE_PGM burns a record that misses the new
       fault.
     - medium
     - A transparent run clears ``solution_valid`` of every memory in its
       mask, so soft repair and KZ_FUSE_PGM are refused for them until a
       raw run.
     - ``tmctl_solution_stale``
   * - 21
     - An intermittent read error in the first read of an element is written
       back through the base register. The memory fails, but a retest
       predicts the corrupted word and passes.
     - medium
     - A failing signature sets ``content_lost``, and the specification
       states that the content of a failing memory is undefined and must be
       reloaded.
     - ``tm_fault_disturb``
   * - 22
     - ``rst_ni`` pulsed in the middle of test-pass element 1 leaves half the
       words inverted, and the reset clears every trace of the run, so
       function resumes on corrupted data.
     - medium
     - The block output ``content_risk_o`` is high from the first write of a
       test pass until the pass ends or reaches a restore point, so the
       integration can treat a reset in that window as a loss of content.
     - ``tmctl_rst_test``, ``tmctl_risk_window``
   * - 23
     - A transparent run on a memory with a stuck cell records and counts
       nothing, against the rule that every failing read is recorded or
       counted.
     - low
     - The rule applies to the other runs. A transparent run reports one
       verdict per memory in ``fail_mask``.
     - ``tmctl_faulty_no_records``

Multi-port memories
===================

The plan for two-port memories and multi-port register files was reviewed
against the requirements in the same way as the earlier parts, before its
RTL was written. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 24
     - The companion March C- runs with records on a 1R1W register file whose
       read port has a stuck data-out bit, and the tester drains at the WRCK
       rate. Every read and every companion beside a write fails. Credit
       counts reads only, so the writes with companions go on issuing once
       the pending queue is full, and about six more syndromes arrive than a
       fail buffer of depth 16 holds.
     - high
     - Credit counts every operation that has a read or a companion field,
       at issue and in flight, so a write with a companion is held like a
       read.
     - ``mp_rf_stuck_read_drain`` (FIFO full on writes with companions,
       drained at the WRCK rate, every record present once)
   * - 25
     - In WS_INTEST_RING on a two-port SRAM the tester shifts a write of word
       0x10 on port 0 and a read of word 0x10 on port 1 and updates. Both
       ports reach one word in one cycle, which the macro does not handle,
       and the planned proof that the block never drives such a cycle fails.
     - high
     - A ring access in which a writing port and another enabled port carry
       the same address is not performed. Every CE of the memory stays low
       and the sticky error KZ_ERR_RING_CONFLICT is set. The assertion and
       the proof cover the cycles that the block drives.
     - ``mp_ring_conflict`` (a conflict on each multi-port kind, no CE at the
       pins, error set, the next access without a conflict made), the slot
       port proof ``kz_slot_ports`` of ``make formal``
   * - 26
     - The companion March C- has a next companion beside the writes of its
       first element. The next word still holds power-up content there, and
       after the background loop it holds the previous background, so a
       fault-free memory fails at nearly every address.
     - high
     - The ROM algorithm has no companion in its first element. A next
       companion in the first element of a session or after a loop jump is
       a program error that ends the run before any operation of that
       instruction.
     - ``mp_comp_backgrounds`` (companion algorithm over several backgrounds
       on fault-free memories), ``mp_prog_error_first``,
       ``mp_prog_error_loop``
   * - 27
     - Pass 0 of all 16 memories runs in one session with companions.
       Memories 0, 5 and 6 access two ports in every operation and memory 10
       in every write, so the session draws well above its power budget. The
       instruction RAM cannot be searched at start for companions.
     - high
     - In a run with companions every memory that can take one counts twice
       its weight. The ROM marks its algorithms with companions, a setup bit
       declares them for the instruction RAM, and an undeclared companion
       ends the run with the program error.
     - ``mp_session_weights`` (plans with and without companions against the
       model), ``mp_prog_error_undeclared``
   * - 28
     - A RAM program fills the instruction RAM with elements of six
       operations, each with a companion, and runs four backgrounds on a
       16,384-word register file with three read ports. With every read
       failing, the memory gives about 73 million failing reads over its
       three port passes, beyond a 24-bit counter.
     - low
     - Fail counters and the stop-on-nth count widen to 27 bits.
     - ``dv/unit/diag`` (counter case at the new maximum and at saturation)

ROM testing
===========

The plan for ROM testing was reviewed against the requirements in the same
way as the earlier parts. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 29
     - A stop on the nth fail seen after the ROM session has started, an
       abort or a WS_EXTEST load ends a ROM session after part of its reads.
       A compare of the partial signature fails a good ROM, and a ROM whose
       fail bit merely stays clear reads as passed.
     - high
     - Only a ROM session that has issued all its reads compares. Every ROM
       has a tested bit, set by its compare and cleared by ``rst_ni`` and
       when a run with the ROM is accepted, which the tester reads beside
       the fail bit.
     - ``rom_review_stop_last_read`` (nth fail in the last RAM read),
       ``rom_abort_session``, ``rom_extest_session``,
       ``rom_review_stopped_before``, ``rom_rst_session``
   * - 30
     - Two memories of the default cluster are turned into ROMs, so the
       session of sixteen memories no longer holds sixteen RAMs and its
       target measures another load.
     - medium
     - The default cluster keeps its sixteen RAMs. The two ROMs are placed
       in the layout cluster ``KZ_PNR_CFG``, on which the ROM tests run.
     - ``march_session_16`` (unchanged), the tests of the layout-cluster
       list
   * - 31
     - Memory 11 of the layout cluster is a ROM with the SWAP scramble. A
       slot that forms the ROM address through the scramble or the run's
       order reads the words in another order than the signature script, so
       a fault-free ROM fails.
     - high
     - A ROM session drives the plain word address, k up and ``D - 1 - k``
       down, whatever the scramble, the order and the backgrounds of the
       run.
     - ``rom_swap_scramble`` (memory 11 in fast-row order with every
       background, pin addresses and signature against the model and the
       script's constant)
   * - 32
     - KZ_FUSE_PGM arrives in a ROM session, when every RAM session of the
       run is over. The plan did not say whether the burn waits, starts on
       the RAM solutions while the run is busy or is refused.
     - medium
     - KZ_FUSE_PGM during a ROM session is refused with
       KZ_ERR_FUSE_REFUSED and no OTP access, as during any run.
     - ``rom_fuse_pgm_refused``

Wrapper crossings
=================

A review of the RTL of the wrapper serial port found faults 33 and 34 in its
clock domain crossings. Both occur at legal inputs, and simulation with ideal
synchronizers does not show them. The wrapper reset proof later found fault
35 in the WBR clock mux, at a select change that no testbench made. The
findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 33
     - ``wrstn_i`` cleared the ``clk_i`` halves of the command, view,
       prefetch and ring-access crossings at any instant, while their
       outputs fed registers that only ``rst_ni`` clears. A wrapper reset
       in the cycle of a record pop could leave the FIFO read pointer and
       count apart, and one in the cycle of a command or microcode write
       could load part of it.
     - high
     - The ``wrstn_i`` term of the ``clk_i`` crossing reset passes
       ``kz_crossing_rst_sync`` (pulse hold and two-stage synchronizer), so
       it is asserted and released at a ``clk_i`` edge and timed.
       ``rst_ni`` still clears at once. Commands and selections are
       delivered two cycles after the take and a pop needs the acknowledge
       at two edges, so a word zeroed or a toggle made by the WRCK clear is
       cancelled first. The ring access is reset by ``rst_ni`` alone.
     - ``dv/unit/wsp`` (``wrstn_i`` swept over 12 phases and 6 cycles
       around a pop, a KZ_RUN and a KZ_UCODE delivery, with a check that
       every listed output changes only at rising ``clk_i`` edges),
       ``reset_wrstn_pop``, ``reset_wrstn_command``
   * - 34
     - The serial and ring bits of the WIR crossed as two independent
       synchronizer bits. On a WIR update between WS_BYPASS and
       WS_INTEST_RING one bit could resolve a cycle before the other, and
       every slot showed external test for one cycle.
     - medium
     - ``kz_wsp_wbr`` takes the synchronized pair only after two equal
       samples, so only the modes of the old and the new instruction are
       acted on.
     - ``dv/unit/wsp`` (each synchronizer bit held back one cycle, every
       direction between WS_BYPASS, WS_EXTEST and WS_INTEST_RING),
       ``reset_wir_modes``
   * - 35
     - ``kz_clk_mux`` formed the request of each side from the enable of the
       other and passed it through a synchronizer. When the select fell
       before a switch to WRCK had finished, after a WIR update 4 WRCK cycles
       behind the one that entered WS_EXTEST or WS_INTEST_RING or after a run
       that had held the select back, a request already in the WRCK
       synchronizer was not withdrawn, and ``clk_i`` and WRCK were enabled
       together (``clk_mux_both_a``).
     - high
     - The ``clk_i`` side runs the switch as a four-phase handshake. Its
       registered request rises only once ``clk_i`` is disabled and the WRCK
       side is seen idle, and falls only once the WRCK enable is seen.
       ``clk_i`` is enabled only with request and acknowledge low, so a
       select change during a switch takes effect once the switch has
       finished. The ``clk_i`` crossing reset clears the request and the
       acknowledge (``switch_rst_ni``). It begins only while the WRCK reset
       is asserted, which holds until then, so the cells still return to
       ``clk_i`` with WRCK stopped. The select falls with the synchronized
       serial bit, two cycles ahead of the mode pair, so that a return that
       must first finish a switch to WRCK stays within 8 WRCK cycles at a
       clock ratio of 2, and the ring mode is shown only with the select.
     - ``kz_wsp_reset`` task modes with ``clk_mux_both_a`` kept, which fails
       on the old mux, the WBR clock times (``a_time_leave``,
       ``a_time_enter``, ``a_time_wrstn``), ``a_mode_ring`` and the reset
       rule (``a_switch_rst_in_wrck_rst``, ``a_wrck_rst_held``).
       ``kz_clk_mux`` proof (one enable, enables change only while their
       clock is low, settle within 37 ``clk_i`` edges, resets in any step,
       WRCK may stop). ``dv/unit/clk_mux`` (select pulses of 1 to 40
       ``clk_i`` cycles both ways at 17 phases and five WRCK half periods,
       seeded random select, settle bound, resets with a request in flight
       and WRCK stopped or running). ``dv/unit/wsp`` (WIR sweep of a mode
       update and WS_BYPASS 4 to 10 WRCK cycles later with ``run_busy_i``
       falling at every ``clk_i`` edge at three clock ratios, WBR clock
       edges in ``rst_ni``, WRSTN with WRCK stopped).
       ``wbr_switch_run_gap``, ``wbr_switch_no_run``
