==========================================
kz_seq Microcoded March Sequencer
==========================================

.. sectnum::

Design
======

kz_seq issues one broadcast march operation per ``clk_i`` cycle from a
32-entry instruction RAM (algorithm 0) or from a ROM of five built-in
algorithms. It is built from three parts that run concurrently:

- The walker fetches one instruction per cycle, resolves pauses and loops,
  and writes the next element (or the end of the program) into a one-entry
  slot. It runs ahead of issue and stops only when it reaches an element or
  an end while the slot is full.
- The element counters hold the op that is issued next, with its op index and
  step, and flags that tell whether it is the last op of the step and the last
  step of the element. The slot is taken in the same cycle as the last op of
  the current element.
- The issue register (S0) loads that op when it may be issued and drives
  ``op_o`` and ``ctx_o``.

The instruction RAM is a ``kz_ram_1r1w`` flop array of 32 words of 32 bits.
It is written through ``ucode_we_i`` and keeps its contents through
``rst_ni``. The ROM is the constant table in ``kz_seq_rom``.

Ports
=====

The ports are listed below. Every output is registered.

================  ===  ===============  =============================================
Port              Dir  Width            Description
================  ===  ===============  =============================================
clk_i             in   1                BIST clock
rst_ni            in   1                Asynchronous reset, active low
start_i           in   1                Start pulse, ignored while a run is active
alg_i             in   KZ_ALG_W         Algorithm, latched at start
bg_set_i          in   4                Background set, latched at start
pause_cycles_i    in   KZ_PAUSE_W       Length of one pause, latched at start
depth_log2_i      in   KZ_LOG2_W        log2 of D_max, latched at start
session_i         in   KZ_SESSION_W     Session number for ``ctx_o``, latched at start
abort_i           in   1                Ends issue at once
stop_i            in   1                Ends issue at once (stop-on-nth reached)
credit_i          in   1                A read may be issued in this cycle
ucode_we_i        in   1                Instruction RAM write strobe
ucode_addr_i      in   KZ_UCODE_ADDR_W  Instruction RAM write address
ucode_data_i      in   KZ_UCODE_W       Instruction RAM write data
op_o              out  kz_op_t          Broadcast op, ``valid`` high in issue cycles
ctx_o             out  kz_ctx_t         Context of ``op_o``
busy_o            out  1                Run active, up to and including the done cycle
done_o            out  1                One-cycle pulse at the end of a run
no_end_o          out  1                With ``done_o`` when the program ran past entry 31
pausing_o         out  1                Cycle spent in a retention pause
frozen_o          out  1                Cycle lost because a read waited for credit
================  ===  ===============  =============================================

Operation
=========

Op stream
---------

A run starts with the program entry 0 and the lowest background of
``bg_set_i`` (solid when the set is empty). For each element, the step k runs
from 0 to D_max-1 with D_max = 2^depth_log2_i (depth_log2_i above 14 is
taken as 14), and all ops of the element are issued at step k in order before
step k+1 begins. Direction ``any`` runs up.

The fields of every issued op are set as shown in the table below.

==================  ==========================================================
Field               Value
==================  ==========================================================
op.write            Nibble bit 3
op.pol (write)      The written value in both bits
op.pol (read)       Bit 0 from nibble bit 2 (even lanes), bit 1 from bit 1
op.lanes (write)    Nibble bits 1:0, with 3 issued as KZ_LANES_ALL
op.lanes (read)     KZ_LANES_ALL
op.down, ctx.down   High in a down element
op.bg, ctx.bg       Current background
op.step, ctx.step   k
ctx.elem            Program address of the element
ctx.op_idx          Index of the op within the element
ctx.uop             The op nibble
ctx.session         ``session_i`` latched at start
==================  ==========================================================

When ``op_o.valid`` is low the other fields of ``op_o`` and ``ctx_o`` keep
the values of the last issued op.

Control instructions
--------------------

A pause holds issue for ``pause_cycles_i`` cycles, and consecutive pauses
add up. With ``pause_cycles_i`` at 0 a pause costs nothing. A loop jumps to
the address in its bits 4:0 with the next higher background of the set while
one remains, and otherwise falls through. Because the background only rises,
a program jumps at most three times per run. An end instruction ends the run.
A program that reaches address 32 without an end ends the run with
``no_end_o``, after any pauses walked before that point.

Credit and stop
---------------

``credit_i`` is sampled in the cycle in which an op is loaded into S0, which
is the cycle before the op appears on ``op_o``. A read is loaded only while
``credit_i`` is high. Writes never wait for credit. A read that waits
produces a cycle with ``frozen_o`` high and ``op_o.valid`` low, and the next
cycle retries the same op. Every cycle of a run therefore shows at most one
of ``op_o.valid``, ``pausing_o`` and ``frozen_o``.

``abort_i`` or ``stop_i`` high in cycle c stops issue at once. The op on
``op_o`` in cycle c was issued before and stays valid, no op follows, and
``done_o`` is high in cycle c+1.

Timing
======

Cycle counts are given in the table below, with ``start_i`` high in cycle 0.
``c`` is the number of control instructions (pause and loop, counting each
fetch) that the walker passes between two elements, or before the first
element, and T is the number of cycles in which an element issues (E*D_max
plus its frozen cycles).

=======================================  ===================================================
Event                                    Cycle
=======================================  ===================================================
First op or first pausing cycle          4 + c
Program with no element and no pause     ``done_o`` in cycle 3 + c
Next element after the last op           Next cycle, after any pause cycles, when T >= c + 1
Extra cycles before the next element     At most max(0, c + 1 - T)
``done_o`` after the last op or pause    Next cycle, when T >= c
Extra cycles before ``done_o``           At most max(0, c - T), or max(0, c + 1 - T) after
                                         pauses
``done_o`` after ``abort_i``/``stop_i``  Next cycle
``busy_o``                               From cycle 1 up to and including the done cycle
=======================================  ===================================================

With at most three control instructions between two elements, an element of
at least four cycles never leaves a gap. Every element of the built-in
algorithms is followed by at most one control instruction, so issue has no gap as long as every element lasts at least two
cycles, and an element of one cycle (D_max = 1 and a single op) costs at most
one cycle. A March C- run over D_max = 4096 with full credit gives ``done_o``
in cycle 10n + 4.

Special cases
=============

The following cases are handled as listed:

- An element count of 0 runs one op and a count of 7 runs six ops. Nibbles
  within the count are issued as they are, and 0000 is issued as a read.
- The reserved instruction bit is ignored.
- Algorithm numbers 6 to 15 read as END at every address, so ``done_o``
  comes in cycle 3.
- A ``start_i`` while a run is active is ignored and flagged by an assertion.
- ``rst_ni`` clears every register except the instruction RAM.

Verification
============

The unit testbench is ``dv/unit/seq`` and is run as
``make -C dv/unit/seq BUILD=<dir>`` with the build placed in ``<dir>``. It
expands every program in a reference walker written from the instruction
format and the algorithm listing, and checks each cycle against it: every op
and context in order, every frozen cycle against the credit of the previous
cycle, every pausing cycle, bubbles (none allowed unless the timing table
permits them, and never above its bound), ``no_end_o`` and the cycle of
``done_o``.

The cases run are summarized below.

=====================  ===========================================================
Group                  Cases
=====================  ===========================================================
Built-in algorithms    All five, D_max 1, 2, 8, 64, 4096 and 16384, one to four
                       backgrounds, random credit with bursts, pause 0, 1, 2, 3, 7,
                       algorithms 7 and 15
Microcode RAM          Loops over 1 to 4 backgrounds with forward and backward
                       labels, consecutive pauses, pause before end, leading pause,
                       missing end, end at entry 0, a program of pauses and loops
                       only, 40 random programs with random credit
Abort, stop, reset     Abort in an element, in the first cycle, in a pause and while
                       frozen, stop in up and down elements, reset in an element
                       and in a pause followed by a start in the first cycle after
                       reset
=====================  ===========================================================
