# Konstanz-MBIST

Konstanz-MBIST is a memory BIST and repair subsystem with IEEE 1500 wrappers
for IHP SG13G2. One instance tests up to 16 external memories in parallel at
one operation per memory per clock (80 MHz `clk_i`), driven from the tester
through the wrapper serial port (20 MHz `wrck_i`, asynchronous) or from
firmware through APB3. A memory can be a single-port SRAM, a two-port SRAM
(2RW), a register file with up to four ports (1R1W, 1R2W, 2R1W, 2R2W or
3R1W) or a ROM, which is read in full and checked by a signature of its
content. Every RAM has its own redundancy analyzer, and the repair found is
burned into an OTP array and loaded again at power-up.

This is version 1.3 (ID register 0x4B5A_0103), which adds ROM testing by
MISR signature to version 1.2. Version 1.2 added two-port SRAMs and
multi-port register files, and version 1.1 transparent, non-destructive
marches for periodic in-field test. The release checks that are not
complete are listed under known issues.

```
 WSP (WRCK) --> kz_wsp --+                                  +--> kz_diag --> record FIFO --> kz_wsp (KZ_DIAG)
 APB3 --------> kz_apb --+--> kz_sched -----> kz_seq -----> kz_bus (2 forward stages, 2 return stages)
 OTP array <--> kz_fuse -+   (sessions,      (ops with         |   (primary and companion fail bits)
                  |           port passes,    companions,      |
                  |           ROM sessions)   ROM program)     |
                  | repair chain      - - - - - - - - - - - - -v- - - - - - - - - - - - - - - - - -
                  +--> serial in -->  | kz_slot x16: kz_agen -> kz_wbr <-> memory i, ports 0 to 3 |
                       shift/update   |   kz_collar (compare, companion compare, MISR) -> kz_bira |
                                      |   ROM: MISR against the expected signature, tested bit    |
 WRCK -- kz_clk_mux -- boundary chain | kz_wbr cells of every port, one chain through 16 slots    |
                                      - - - - - - - - - - - - - - - - - - - - - - - - - - - - - - -
```

## Features

- IEEE 1500 wrapper serial port with WS_BYPASS, WS_EXTEST and WS_INTEST_RING
  on one 2,572-bit boundary register (default cluster) that holds the cells
  of every memory port and is clocked through a glitch-free clock mux, and
  the KZ_SETUP, KZ_RUN, KZ_STATUS, KZ_DIAG, KZ_UCODE, KZ_REPAIR, KZ_FUSE_PGM,
  KZ_FUSE_READ and KZ_ROM_SIG instructions. Every crossing that holds a
  word (commands, views, status, fail records and ROM signatures) uses one
  toggle handshake module, `kz_handshake`. A wrapper reset clears the
  `clk_i` side of the crossings at a `clk_i` edge, and the WIR mode bits
  cross as one pair, so neither shows an intermediate state to the logic
  that only `rst_ni` resets.
- APB3 slave with one wait state and registered PREADY, PSLVERR and PRDATA,
  a level interrupt for done and errors, functional lockout of the memories
  under test, and a C register header in `sw/kz_regs.h`.
- Microcoded march sequencer with a 32-entry instruction RAM, a companion
  word beside every entry, and built-in March C-, MATS+, March RAW, a
  byte-mask march, a retention march and March C- with companion reads
  (algorithm 6), one operation per clock with no bubble between elements.
- Multi-port memories. A memory with several ports runs the whole program
  once per port pass, each pass with its own write and read port and in a
  session of its own. A companion read on a second port of the memory, in
  the cycle of the operation, covers faults between ports. Algorithm 6
  carries companions, and the setup bit `companions` declares them for a
  program in the instruction RAM. A companion that is undeclared or
  misplaced ends the run with KZ_ERR_PROGRAM. A ring access in which one
  port writes the word that another port accesses is not performed and sets
  KZ_ERR_RING_CONFLICT.
- ROM testing by MISR signature. The ROMs of a run's mask are read in ROM
  sessions after its RAM sessions, every word ascending and then descending
  at one read per clock, with the plain word address at the pins. Each ROM's
  collar compacts its reads into a MISR of at least 32 bits and its width
  and compares it at the end of the session with the expected signature, a
  constant of the instance that `rtl/pkg/kz_rom_signature.py` computes from
  the ROM image (it also writes the generated table `rtl/pkg/kz_rom_pkg.sv`).
  A tested bit per ROM is set only by a complete session, so a run ended
  early never compares a partial signature. The signature is read through
  KZ_ROM_SIG and the APB registers ROM_SIG_SEL and ROM_SIG. A ROM makes no
  fail record, no counter increment and no analyzer activity.
- Every memory pin passes through the block. Port 0 uses `sys_req_i`,
  `sys_rdata_o`, `mem_req_o` and `mem_rdata_i`, and ports 1 to 3 of every
  memory use `sys_port_req_i`, `sys_port_rdata_o`, `mem_port_req_o` and
  `mem_port_rdata_i`.
- Transparent marches: March C-, MATS+, March RAW and the byte-mask march
  run without destroying the memories' content, for firmware self-test in the
  field. Each session runs a read-only prediction pass and a test pass, every
  collar compacts its reads into a MISR of at least 32 bits and the width,
  and a failing signature sets the memory's fail bit and its content-lost
  bit. An abort waits for the next restore point, and `content_risk_o` is
  high while a test pass holds changed words.
- Sessions planned under the instance power budget (memory weights). Pass 0
  of the memories of the mask is planned first, then pass 1 and pass 2, and
  within a pass the memories are packed in index order and a session is
  closed at the first memory that does not fit. In a run with companions a
  memory that takes them counts twice its weight. A run has at most 48
  sessions, numbered in a 6-bit field, and they run back to back with a
  6-cycle gap.
- Per-memory address and data generation: fast-row and fast-column order,
  logical-to-physical scrambling, column mux, four data backgrounds,
  byte-lane write masks and spare-region runs.
- Local compare in every collar for read latency 1 or 2, with spare-column
  bits compared alongside the data and a second compare for the companion
  read.
- Diagnosis with a pending-op queue, read credits, a 32-entry record FIFO that
  freezes the march instead of dropping fails, 27-bit fail counters and
  stop-on-nth-fail with a 27-bit count. A record names the port of the
  failing read and tells a companion from the read of the operation.
- Redundancy analysis in every slot: parallel fixed-order sub-analyzers that
  share one row table and one column table per memory, take one failing read
  per cycle, detect must-repair rows, never assign a faulty spare, and add
  to the repairs already held.
- A 554-bit repair register chain (default cluster) whose segments each have
  a shift and an update stage, soft repair, a compressed cluster repair record
  with CRC-16 in one of four OTP slots closed by a commit word, read-back
  verify, and power-up repair before the memories are released.

The interface is given in the Konstanz-MBIST Interface Specification, and
the synthesis, layout, crossings and formal set-up in Konstanz-MBIST
Implementation, both under `doc/`. The findings of the design reviews are
kept in the Design Review Record.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
Yices, Python 3, ccache, Icarus Verilog 13 for `make gls`
and the `unit/rst_sync` bench, and OpenROAD-flow-scripts with the IHP SG13G2
platform for `make synth` and `make pnr`.

```
make lint       # Verilator -Wall and slang, the format and the ROM signature table
make elab       # Yosys: no latch, loop, undriven or multiply driven net
make test       # unit and top-level tests, fixed seeds, assertions on
make formal     # SymbiYosys proofs (k-induction and PDR)
make formal-words                    # the word checks of the wrapper reset proof, outside CI
make mutants    # deliberate one-line faults, each run against its tests or proof
make format     # Verible layout of every .sv and .svh file (make lint checks it)
make coverage   # make test, then the per-unit line, branch and functional coverage
make coverage-toggle                 # toggle coverage in a build of its own, not gated
make bira-rates                      # analyzer repair rates on the geometry of memory 3
make synth BUILD=/outside/the/repo   # ORFS synthesis, per-unit cells, slow-corner timing
make pnr   BUILD=/outside/the/repo   # ORFS layout of the reduced cluster KZ_PNR_CFG
make gls   BUILD=/outside/the/repo   # reset check and tests on the make pnr netlist
```

The test command that CI runs is `bash .ci/run` (lint with the format check,
elab, test, the coverage report, formal and mutants).

## Measured results

The figures below were measured by the make target named in each row. The
cycle counts of the march targets are the `run_cycles` field of the status
register, counted from the synchronized RUN command to the last busy cycle.

| Figure | Target | Measured | Make target, test |
|---|---|---|---|
| March C- on memory 2 (4,096 words) | 10n + 40 = 41,000 cycles | 40,977 cycles | `make test`, `march_cminus_4096` |
| Raw March C- on memory 2 (repair bypassed, spare columns tested) | 10n + 40 = 41,000 cycles | 40,986 cycles | `make test`, `march_cminus_4096_raw` |
| Transparent March C- on memory 2 (4,096 words), prediction and test pass | 30n + 100 = 122,980 cycles | 122,903 cycles, content unchanged | `make test`, `tm_cminus_4096_time` |
| First session of a March C- run on all 16 memories (port pass 0 of every memory) | 1.02 x memory 1 alone (167,134 cycles) | within 163,857 cycles, equal to memory 1 alone (an upper bound: the run total less the distance between the last operations of session 0 and of the last session). The whole run, with pass 1 of memories 0, 5, 6, 11 and 14 in a second session and pass 2 of memory 14 in a third, takes 186,907 cycles | `make test`, `march_session_16` |
| ROM signature test of the 4,096-word ROM alone (memory 11 of `KZ_PNR_CFG`, read latency 1) | 2n + 40 = 8,232 cycles | 8,210 cycles, signature equal to the expected constant | `make test`, `pnr/rom_target_4096` |
| March C- on memory 5 (512 words, two read-write ports) through both port passes | 20n + 100 = 10,340 cycles | 10,262 cycles in two sessions | `make test`, `mp_cminus_2rw_time` |
| March C- with companions (algorithm 6) on memory 5, budget that admits the doubled weight | no cycle more than March C- | 10,262 cycles, equal to March C- at the same budget | `make test`, `mp_comp_2rw_time` |
| March C- with fails on three memories, drained through KZ_DIAG at the WRCK rate | 2,000 fails, none lost, pause and resume cycles reported | 2,001 fails predicted by the reference model and 2,001 records drained in order, none lost or duplicated, 1,110,716 frozen cycles | `make test`, `diag_2000_fails` |
| Fail records accepted on consecutive cycles | one per cycle | one per cycle, 32 in a row | `make test`, `dv/unit/diag` and `diag_back_to_back` |
| BIRA repair rate on random fault maps that the exhaustive allocator repairs with the usable spares | at least 95% for every spare pair | 96.1% or more for all 25 pairs from 0 and 0 to 4 and 4 (lowest 96.1% at 4 and 4, then 97.4% at 3 and 3 and at 3 and 4), 1,000 repairable maps each | `make test`, `dv/unit/bira` |
| BIRA repair rate as above, on the geometry of memory 3 (1,024 words of 72 bits, mux 4) | at least 95% for every spare pair | 96.0% or more for all 25 pairs (lowest 96.0% at 4 and 4, then 98.0% at 3 and 4), 1,000 repairable maps each, no pair missed | `make bira-rates` (not in CI) |
| Analyzer cells, memories with 2 and 2 spares | at most 4,000 each | at most 3,695 (memory 9, 72 bits) | `make synth`, per-unit table |
| Analyzer cells, memories 3, 7 and 12 (4 and 4 spares) | at most 12,000 | 13,432, 11,815 and 12,593 (memories 3 and 12 missed, see known issues) | `make synth`, per-unit table |
| Sessions under a cap of 8 weights, all 16 memories, MATS+ | sum of the sessions' depths plus the stated gaps | 7 sessions (the sixth holds pass 1 of memories 0, 5, 6, 11 and 14, the seventh pass 2 of memory 14), 206,126 cycles, equal to the reference model's issue cycles plus gaps, 6 cycles between sessions | `make test`, `session_budget`, `march_session_gap` |
| Power-up repair load, blank OTP, read latency 1 | 64 x S x (L + 3) + N + 1 cycles with the 554-bit chain (specification) | 1,579 cycles | `make test`, `fuse_power_up_time` |
| Synthesis of the default cluster, slow corner (`sg13g2_stdcell_slow_1p08V_125C`), SDC of the layout | 80 MHz, slack at least 0 | Version 1.3 with the four-phase WBR clock mux (RTL of commit 4bbc58d): +1.380 ns worst (feedthrough), +5.213 ns on `clk_i` paths, +4.076 ns on `wrck_i`, +6.347 ns on crossings, 0 failing endpoints, no crossing without an exception, 274,004 cells (75,214 buffers), 42,100 flops, 1,873 s on four cores. The synthesis stage of layout run K gives the layout cluster 142,527 cells and 18,885 flops | `make synth` |
| Formal proofs | full proofs, none undecided | 30 of 30 proved by `make formal`: 25 by k-induction (kz_apb, kz_bira_spares at 2 and 4 spares, three kz_bira_sub orders, kz_diag, kz_diag_queue, kz_fuse, kz_handshake both ways, kz_rom on the two ROMs of `KZ_PNR_CFG`, kz_sched_control, kz_sched_passes, kz_sched_rom_control, kz_sched_rom_passes, kz_sched_plan on the default, a wide and a ROM cluster, kz_seq, kz_slot on memories 0 and 3, and kz_slot_ports on a 2RW and a 2R2W memory) and `kz_clk_mux` and the four tasks of `kz_wsp_reset` by PDR. `kz_wsp_reset` drops `wrstn_i` at any step while a synchronizer bit may resolve one edge late, and shows that the pop, command, microcode and view outputs change only at `clk_i` edges, that nothing is delivered or popped that was not sent or confirmed, that the WIR mode outputs show only the old or the new instruction, that the WBR clock mux never enables both clocks and that it switches within the times of the WBR clock table. `kz_clk_mux` takes the mux alone with any select and resets at any step, and shows that at most one enable is high, that each enable changes only while its clock is low, and that the mux reaches a held select within 37 `clk_i` edges. The three word checks of the same harness (every delivered word equals the word sent) are proved by `make formal-words` in 1,292, 188 and 22 s and are not run in CI for their time. `kz_rom` shows that the tested and fail bits of a ROM change only at its end marker and at the start of a run with it, that the fail bit takes the compare of the MISR with the expected signature there, and that every read of a ROM session steps the MISR. `kz_slot_ports` shows that no cycle that the slot drives writes a word through one port while another port of the memory accesses it | `make formal`, `make formal-words` |
| Mutants | at least 36 rows, three on every unit, at most two waived; new rows of each change drawn with `draw.py --since`, half in control logic, each killed or proved | 104 rows of deliberate test bugs. The eleven rows of the WBR clock mux change (M112 to M122, four in control logic) were drawn on its lines; ten are killed, M117 by a count of WBR clock edges in `rst_ni` added for it, and M116 (the switch reset of the acknowledge synchronizer tied off) is waived, because with the resets of `kz_wsp` it changes no output and only a late-resolving synchronizer would return the cells one cycle later, inside the specification's 8 cycles. The whole table was run by the CI run below: 94 killed, 9 proved, 1 waived. See Konstanz-MBIST Implementation, section Mutants | `make mutants`, `.ci/run` |
| Layout of `KZ_PNR_CFG` (layout top `kz_top_pnr`, synthesized flat), slow and fast corner | every net routed, no DRC or antenna violation, no negative setup or hold slack | Version 1.3 with the ROMs in slots 9 and 11 and the four-phase WBR clock mux (run K, RTL of commit 4bbc58d): 0 DRC and 0 antenna violations, setup +0.468 ns (slow) and +1.199 ns (fast), hold +0.189 ns (slow) and +0.037 ns (fast), no endpoint under 0.3 ns of slow-corner setup slack (the worst is the feedthrough `mem_port_rdata_i[3]` to `sys_port_rdata_o[3]`), 89,989 cells, 18,885 flops, 33.8% of a 2,317 x 2,313 um core, 1 h 19 min on 8 cores beside two-core builds. See Konstanz-MBIST Implementation, section Layout runs | `make pnr` |
| Gate-level tests on the routed netlist of `KZ_PNR_CFG` | pass | Version 1.3 with the four-phase WBR clock mux (run K): reset check from X passes (memories released after 1,663 cycles), and 31 of the 32 tests of `dv/gls/gls.list` pass, among them `wbr_switch_run_gap_tail`, `wbr_switch_no_run`, `reset_wir_modes` and `diag_wrstn_mid_drain`. `reset_wrstn_pop` fails at gate level, see known issues | `make gls` |
| Line and branch coverage, unit benches and top-level tests together | at least 90% per unit and for the block | Every unit 100% of lines and every unit 100% of branches except `kz_seq` at 99.4% (179 of 180, a prediction pass without reads), block 100% (2,778 of 2,778 lines) and 99.9% (1,099 of 1,100 branch arms), 14 exclusions with reasons, 10 of them constant functions of the multi-port code that only set parameters at elaboration. Every line and branch arm that ROM testing added is hit | `make coverage`, coverage phase of `.ci/run` |
| Cover points and functional bins | every one hit or listed | 11 of 11 `KZ_COVER` points, 452 of 455 bins. Every memory kind (the ROM included), port pass, companion kind, ring conflict kind, program error cause, ROM compare at both read latencies with and without a mismatch, early end of a ROM session and signature readout is hit. The 3 missed bins are listed: the fail counter saturation, and runs of 9 and of 16 sessions, which the session-count test steps over since memories 11 and 14 have more than one port pass | `make coverage`, coverage phase of `.ci/run` |
| `bash .ci/run` on a clean clone, empty HOME | under 30 minutes on 8 cores, at most 10,000 s of CPU (about 83 minutes on 2 cores) | Passed in 3,019 s with 16,948 s of CPU on 8 cores (commit c2cbac6, started beside `make gls` of run K): test 1,347 s (287 passed, 0 failed, 9,618 s CPU), coverage met, lint and elaboration clean, formal 30 of 30 in 413 s with the three word checks named as not run, mutants 1,241 s (104 rows decided, 94 killed, 9 proved, 1 waived, 6,818 s CPU). The commits after it change documents only. The wall-time aim is missed and the CPU aim is missed by 6,948 s, see known issues | `.ci/run` |

The repair rate counts a faulty spare as unusable, as the analyzer does.
Counted against an allocator that may also use a faulty spare row whose
failing bits the chosen columns cover, the rate is lower for pairs with three
or four spare rows (91.96% at 4 and 4). The unit bench prints both.

## Known issues

The list below holds unbuilt features, unmet or unmeasured targets and tests
that fail, each with its reason.

| Item | Reason |
|---|---|
| Content risk and abort bounds seen at the pins | The transparent control tests see only the ports, so they check that `content_risk_o` falls within 8 cycles of the last write at the memory pins and that a deferred abort ends the run within 40 cycles of the restore element's last access at the pins. The specification counts both from the issue of the operation, four cycles earlier, so the tests are looser than the specification by that delay. The sequencer bench checks the fall cycle exactly. |
| Transparent tests on the default cluster | The `tm_` and `tmctl_` tests run on `KZ_DEFAULT_CFG`. Only `tmctl_refusals`, `tmctl_abort_test` and `tmctl_extest_test` also run on `KZ_PNR_CFG`, in the reference run of the mutant phase and in `make gls`. |
| Abort between the passes of a transparent session | The specification states that an abort arriving in the first or second cycle after the last prediction read is issued ends the run at once and a later one is deferred. This was seen in a scratch bench of the scheduler and sequencer, and no committed test lands an abort in those cycles. `gap_abort_transparent` covers the gap between two transparent sessions. |
| Transparent model scope | The reference model of transparent runs leaves out retention faults (its fault timing uses issue cycles) and checks `run_cycles` against the bounds of the specification, not to the cycle. Aborts, external-test loads and resets in mid-run are checked by the control tests against the specification, not by the model. |
| Unit-by-unit layout | The second layout attempt is set up (`make pnr KZ_UNIT=...`) but was not needed. Only `kz_apb` was routed with it (0 DRC, setup +0.477 ns, hold +0.127 ns at the fast corner), `kz_slot` was placed and `kz_wsp` passed clock tree synthesis. Each unit port may use 40% of its clock period, so two units on one path may together use more than a period, and an assembled block would have to be timed again. |
| Pin multiplexer selects | The mode levels that select every multiplexer of the memory pins (`ready_q` of `kz_fuse`, the boundary control's `wbr_serial_o`, the owned bits of the scheduler) are decoded in each slot and reach the memory and system pins through a fan-out tree after about 2.5 ns of clock insertion. Run H meets these paths only because the layout flow repairs setup to 0.1 ns of slack; before that setting they came out at 0.00 to 0.05 ns after clock tree synthesis. A registered select in each slot, loaded from the next state of these levels, would give margin by design and has not been built. |
| CI time | The CI run of the clock mux change took 16,948 s of CPU and 3,019 s of wall time on 8 cores, against the aims of 10,000 s and 30 minutes. On a 2-core machine it would take about 141 minutes, more than CI's 120, so the block passes CI only on the 8-core machine it runs on today. The two earlier attempts at the CPU aim reached 12,484 s (version 1.2) and 17,039 s (version 1.3), and no further attempt was made here. The test phase took 9,618 s (287 entries, the seven new WBR switch entries 267 s of them), and the mutant phase 6,818 s for 104 rows. The run shared the machine with `make gls` at its start, and no quiet or 2-core run was made. |
| Fuse program tie in `meet_apb_fuse_pgm` | The test cannot see the cycle in which a KZ_FUSE_PGM request reaches the repair unit, so it sweeps the APB start across it, checks that the outcome switches once from start taken to burn taken within 0 to 4 cycles after the update edge, and accepts either outcome at the switch. The tie itself (start taken, burn refused) is checked only through that switch point. |
| Analyzer cells at 4 and 4 spares | The `make synth` run of version 1.3 with the four-phase WBR clock mux counts 13,432 cells for memory 3, 11,815 for memory 7 and 12,593 for memory 12 against the 12,000 budget. The earlier run of version 1.3 had 13,531, 11,599 and 13,008, the runs of version 1.2 had 13,020, 11,793 and 12,477 and 13,487, 11,824 and 12,307, and the run of version 1.1 13,565, 12,278 and 12,922 with the same analyzer RTL, so the count varies by about 5% between runs of the flow. A scratch Yosys run with ABC had given 11,698 for memory 3, while the flow synthesizes with `-noabc`. The 4 and 4 pair was cut from 29 to 14 order strings for this budget, and fewer strings would cost repair rate (96.1% today). Every memory with 2 and 2 spares is within 4,000. |
| BIRA margin at 4 and 4 | The 4 and 4 pair repairs 96.1% of the maps on the unit bench geometry (256 words, 16 bits) and 96.0% on the geometry of memory 3 (1,024 words, 72 bits), close to the 95% target. The other memories of the default cluster are not measured. |
| BIRA rates of memory 3 outside CI | `make bira-rates` measures the rates on the geometry of memory 3 in a run of its own, because it took 1,213 s on the shared machine with its build (863 s of simulation, 696 s of processor time) and the CI run has no room for it on two cores. It is not part of `make test` or `.ci/run`. |
| BIRA rate against a physical allocator | Against an allocator that may use a faulty spare row whose failing bits the chosen columns cover, six pairs with three or four spare rows reach 91.96% to 94.87% (`make test`, `dv/unit/bira`). The specification counts a faulty spare as unusable. |
| Soft repair loads the chain in parallel | Power-up loads and burns shift the repair chain, but a soft repair captures the new values into the shift stages of the chain in one cycle and then updates the locked memories. A shift of the whole chain would hold the repair pins back by 554 cycles, while the specification lets them change in the second cycle after the request. |
| Formal proof limits | Each harness applies reset only at the start, except `kz_wsp_reset`, whose wrapper reset falls at any step, and `kz_clk_mux`, whose resets fall at any step. The handshake proofs treat synchronizer flops as ideal. `kz_wsp_reset` and `kz_clk_mux` let a synchronizer bit resolve one edge late, but not the first stage of `kz_crossing_rst_sync`, and they cover WRCK at 4 to 6 `clk_i` periods, not the 2:1 ratio that the specification allows, which only the unit bench of the serial port and a scratch simulation ran for the WBR clock. In that model the return to `clk_i` holds at 8 WRCK edges and fails at 7, so the bound has less than one WRCK cycle of margin there. Neither harness models reset skew. Further, two planner checks (`a_plan_late`, `a_session_empty`) and two record checks of `kz_diag_record` (`a_comp_kind`, `a_comp_step_range`, which check the context that the sequencer and the address generator send with an op) run in simulation only. `kz_wsp_mailbox` and `kz_wsp_regs`, `kz_bira` apart from `kz_bira_sub` and `kz_bira_spares`, and `kz_agen` are covered by simulation only, and so is `kz_collar` apart from its ROM signature, tested and fail bits (`kz_rom`). The MISR of a transparent pass, the base register and the transparent verdict are checked by the slot bench and the top-level tests only. The polynomial that `kz_rom` checks the MISR against comes from the same table as the RTL's. |
| Status snapshot area | `kz_wsp` holds the status three times (the `clk_i` snapshot, the WRCK holding register and the shift stage), 744 bits in version 1.3 with the ROM tested mask and `rom_session`, and 3,376 flops of `kz_wsp` in the `make synth` run of the multi-port tree (727 bits). Dropping a copy would make a repeated capture without an update older than the 8 WRCK cycles the specification allows. |
| Status age margin | At a `clk_i` to WRCK ratio of 2 the status capture age is bounded by 7.5 WRCK cycles against the 8 allowed, and a synchronizer that resolves late adds about 1.5 more. At 80 and 20 MHz the bound holds with margin. |
| Counter saturation at top level | No top-level test saturates a 27-bit fail counter, because one run on the default cluster gives a memory at most about 12.2 million failing reads (memory 1), against 134,217,727. Saturation is checked in the diagnosis unit bench, and the bin is listed in `dv/cov/known_misses.txt`. |
| External test cells of ports 1 to 3 in the older tests | The single-instance `extest_` tests and the ring check of the transparent control tests set and check the cells of port 0 only. Ports 1 to 3 are covered by `mp_extest_ports`, `mp_ring_conflict` and the chain test `extest_chain`. |
| First-session figure | The block does not show the cycle at which a run starts, so `march_session_16` bounds the end of session 0 from above (the run total less the distance between the last operations of sessions 0 and 1) instead of measuring it. |
| `reset_wrstn_pop` at gate level | The test places its stuck cells for memory 8 of the default cluster and requires the reference model to predict thirty records per run. On `KZ_PNR_CFG`, which `make gls` uses, the model predicts twelve, so the test fails there in all three runs before the resets start. It passes in `make test`. |
| Reference model, spare-region depth | The reference model treats a RAM without spare rows as idle in a spare-region run and gives such a session a depth of 0, while the specification and the RTL count that RAM as one word toward n. A spare-region session that holds only such RAMs would be predicted with no issue cycle. This was found by reading the model, and no test runs such a session. |
| Runt pulses under a wrapper reset | When a synchronizer resolves late, a command, selection or pop that the WRCK clear started can be registered on `clk_i` at the edge at which the crossing reset asserts and is then cleared a fraction of a cycle later. The delayed deliveries and the two-edge confirm keep such a pulse inside the crossing, and no register outside it samples one. This rests on reasoning and on the unit bench's forced late synchronizer case, not on a gate-level run with timing. |
| WBR clock under reset assertion | `rst_ni` and `wrstn_i` clear the enables of `kz_clk_mux` asynchronously, so a reset that falls while the selected clock is high cuts that clock pulse short at the cells (seen in the `kz_clk_mux` proof harness and in a scratch simulation of the mux with `kz_wsp_wbr`, as it was with the earlier mux). In the same scratch simulation, a `clk_i` switch reset that reaches the mux 0.5 ns before its WRCK reset left both enables high for up to 0.48 ns just after a falling `clk_i` edge, with no output pulse. Neither `clk_mux_both_a` nor the proofs model reset skew, and no gate-level run with timing has checked either case. |
| Switch reset margin at a clock ratio of 2 | The mux needs every switch reset to begin while its WRCK reset is asserted. After a short `wrstn_i` pulse the `clk_i` crossing reset asserts at the second or third `clk_i` edge, and the WRCK reset holds until the second WRCK edge after the release. At 80 and 20 MHz the margin is about 25 ns; at the ratio of 2 that the specification allows, a scratch simulation measured 2.8 ns. A late switch reset enabled both clocks only when it was delayed by a further WRCK period (75 ns at the ratio of 2), but the margin of the stated rule is small there. |
| Mutant draw rules | `draw.py` never draws a line in a reset branch, so no row changes a reset value. Wrong reset values are caught only by the tests, the X checks of the assertions and the gate-level reset check. |
| Mutant equivalence proofs | `equiv/<module>` proves a mutated module equal to the tree's by pairing flops and nets by name (Yosys `equiv_simple`), with X read as 0, from the first clock edge on. It takes only a module with one clock edge whose parameters its table gives per memory or per cluster of the two tops, compares no RTL assertions and says nothing about the power-up state before the first edge or about a cluster the repository does not build. Six rows (M029, M061, M088, M092, M095, M100) rest on it. |
| Test build optimization | The design and monitor C++ of the testbenches is built at -O1, and the files that hold only test tasks without optimization, because gcc 12 at -O2 miscompiled one test coroutine (`wsp_setup_readback` read back stale words). The construct has not been found. |
| ROMs on the layout cluster only | The default cluster stays sixteen RAMs so that the session-of-16 target keeps sixteen memories, so the ROM tests, the ROM target and every ROM cover bin run on `KZ_PNR_CFG` (`dv/tests/top_pnr.list`, built in `make test`). Both ROMs are at most 16 bits wide, so no top-level test runs a ROM whose MISR is wider than 32 bits. |
| Spare-region runs plan idle ROM sessions | A spare-region run plans the ROM sessions of its mask as any run does, each 2n cycles long with no read and no compare, and leaves the ROMs' tested bits 0. Planning none would give a run of ROMs only no session, which the 1 to 48 range of `session_count` does not allow, so the idle sessions stay. |
| Transparent corner bin and ROM verdicts | The coverage monitor samples `cg_corner.tm_failing_verdict` from the APB status, which cannot tell a failing ROM signature from a failing RAM signature, so a transparent run that fails only on a ROM would hit that bin. Whether `rom_transparent` hits it this way was not checked. |
| Verible formatting | `make lint` checks the layout against `rtl/lint/verible.flags`, but Verible cannot align `localparam` values, typedefs or coverpoint bins and splits a case on a concatenation, so 87 regions stay in `verilog_format: off`. It also puts every argument of a long call in the testbench on a line of its own. The layout was made with the Verible build of this machine (version `head`), and another Verible version may format some lines differently and fail `make lint`. |
