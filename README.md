# Konstanz-MBIST

Konstanz-MBIST is a memory BIST and repair subsystem with IEEE 1500 wrappers
for IHP SG13G2. One instance tests up to 16 external single-port SRAMs in
parallel at one operation per memory per clock (80 MHz `clk_i`), driven from
the tester through the wrapper serial port (20 MHz `wrck_i`, asynchronous).

```
 WSP (WRCK) --> kz_wsp --+                           +--> kz_diag --> record FIFO --> kz_wsp (KZ_DIAG)
                         +--> kz_sched --> kz_seq --> kz_bus (2 forward stages, 2 return stages)
                                                        |
                                  - - - - - - - - - - - v - - - - - - - - - - - - - - -
                                  | kz_slot x16: kz_agen -> kz_wbr <-> memory i        |
                                  |              kz_collar (compare, fail buffer)       |
                                   - - - - - - - - - - - - - - - - - - - - - - - - - - -
```

## Features

- IEEE 1500 wrapper serial port with WS_BYPASS and the KZ_SETUP, KZ_RUN,
  KZ_STATUS, KZ_DIAG and KZ_UCODE instructions, and safe crossings to `clk_i`
  in both directions.
- Microcoded march sequencer with a 32-entry instruction RAM and built-in
  March C-, MATS+, March RAW, a byte-mask march and a retention march, one
  operation per clock with no bubble between elements.
- Per-memory address and data generation: fast-row and fast-column order,
  logical-to-physical scrambling, column mux, solid, checkerboard, row-stripe
  and column-stripe backgrounds, byte-lane write masks and spare-region runs.
- Local compare in every collar for read latency 1 or 2, with spare-column
  bits compared alongside the data.
- Diagnosis with a pending-op queue, read credits, a 32-entry record FIFO that
  freezes the march instead of dropping fails, 24-bit fail counters and
  stop-on-nth-fail.

The interface is specified in `doc/interface.rst`, and the design review
record is `doc/design_review.rst`.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang` and Python 3.

```
make lint     # Verilator -Wall and slang on the shipped file list
make elab     # Yosys: no latch, loop, undriven or multiply driven net
make test     # unit and top-level tests, fixed seeds, assertions on
make mutants  # deliberate one-line faults, each run against its test
```

The test command that CI runs is `bash .ci/run`.

## Measured results

The figures below were measured by the make target named in each row. The
cycle counts of the two march targets are the `run_cycles` field of the status
register, counted from the synchronized RUN command to the last busy cycle.

| Figure | Target | Measured | Test |
|---|---|---|---|
| March C- on memory 2 (4,096 words) | 10n + 40 = 41,000 cycles | 40,977 cycles | `make test`, `march_cminus_4096` |
| 16 mixed memories in one session, March C- | 1.02 x memory 1 alone (167,134 cycles) | 163,857 cycles, equal to memory 1 alone | `make test`, `march_session_16` |
| March C- with 1,992 fails on three memories, drained through KZ_DIAG at the WRCK rate | no record lost, frozen cycles reported | 1,992 records in order, none lost or duplicated, 1,069,915 frozen cycles (about 537 cycles per record, the serial drain time) | `make test`, `diag_2000_fails` |
| Fail records accepted on consecutive cycles | one per cycle | one per cycle, 32 in a row | `make test`, `dv/unit/diag` and `diag_back_to_back` |
| Mutants killed | 30 drawn over all units | 21 of 21 drawn so far | `make mutants` |
| `bash .ci/run` (lint, elab, test, mutants) on 8 cores | about 10 minutes | 10 minutes | `.ci/run` |

No synthesis or timing run has been made, so the 80 MHz target at the
SG13G2 slow corner is not yet measured.

## Known issues

The list below holds unbuilt features, unmet or unmeasured targets and tests
that fail, each with its reason.

| Item | Reason |
|---|---|
| APB3 register file, interrupt and C register header | Not built. `pready_o` is 1, `pslverr_o` is 1 and `prdata_o` is 0 for every access. |
| Session planning under the power budget | Not built. Every run is one session with all memories in the mask, and `POWER_BUDGET` is unused. |
| WS_EXTEST, WS_INTEST_RING and the WBR clock mux | Not built. Both instructions select WBY. Loading either during a run aborts the run as specified. The boundary cells carry their serial path, tied off at the top level. |
| Redundancy analysis, repair registers, OTP fuse path, KZ_REPAIR, KZ_FUSE_PGM, KZ_FUSE_READ, soft repair | Not built. Repair pins and OTP outputs are 0, soft repair is refused and the memories are released as soon as `rst_ni` ends. The rules those units must follow are in the interface specification, section 13. |
| BIRA repair-rate target (95%) | Not measured, because BIRA is not built. |
| `make coverage`, `make formal`, `make synth`, `make pnr` | Not built. No line or branch coverage, no SymbiYosys proof, no synthesis and no layout exist yet, so the 80 MHz timing and the cell count are unmeasured. |
| SDC for the clock crossings | Not written. Five multi-bit words cross between `clk_i` and `wrck_i` held stable by their handshakes, and they need max-delay constraints. |
| Mutants | 21 of the 30 rows are drawn. The rows of the APB3, BIRA and fuse units are drawn when those units' tests first pass. |
| Start refusal with WS_EXTEST or WS_INTEST_RING current | Not reached by any committed test. The serial port cannot send RUN while either instruction is current, and a WIR update right after a RUN update always started and then aborted the run in `cmd_serial_abort`. |
| Status snapshot area | The snapshot is held three times (the `clk_i` snapshot, the WRCK holding register and the shift stage), about 1,950 flops. Sharing one shift stage among the data registers is not done. |
| Test build optimization | The testbench C++ is built at -O1 because gcc 12 at -O2 miscompiled one test coroutine (`wsp_setup_readback` read back stale words). |
| Verible formatting | Files were formatted with `verible-verilog-format`, and column alignment was restored by hand or kept in `verilog_format: off` regions, so `--verify` reports differences. |
