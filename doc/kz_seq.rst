==========================================
kz_seq Microcoded March Sequencer
==========================================

.. sectnum::

Design
======

kz_seq issues one broadcast march operation per ``clk_i`` cycle from a
32-entry instruction RAM (algorithm 0) or from a ROM of six built-in
algorithms. It is built from three parts that run concurrently:

- The walker fetches one instruction and its companion word per cycle,
  resolves pauses and loops, and writes the next element (or the end of the
  program) into a one-entry slot. It runs ahead of issue and stops only when
  it reaches an element or an end while the slot is full. Whatever depends on
  the element alone is settled here: in a prediction pass the writes are
  removed from the op list, flags record whether the element holds a write
  and whether it carries the restore mark, and the companion checks of
  section 3.3 are made.
- The element counters hold the op that is issued next, with its op index and
  step, and flags that tell whether it is the last op of the step and the last
  step of the element. The slot is taken in the same cycle as the last op of
  the current element.
- The issue register (S0) loads that op when it may be issued and drives
  ``op_o`` and ``ctx_o``.

The instruction RAM is a ``kz_ram_1r1w`` flop array of 32 words of 32 bits,
and a second array of 32 words of KZ_COMP_W (24) bits beside it holds the
companion word of each entry. Both are written through ``ucode_we_i`` and
keep their contents through ``rst_ni``. The ROM is the constant table in
``kz_seq_rom``, which gives an instruction and a companion word for every
algorithm and address. Fetch, element decode and the companion checks are
placed in ``kz_seq_fetch``. A transparent run is executed as two separate
runs of the sequencer, a prediction pass and a test pass, which the
scheduler starts one after the other. A ROM session is a run of its own with
a fixed program that the fetch supplies in place of both tables (section
3.8).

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
port_pass_i       in   KZ_PORT_PASS_W   Port pass for ``ctx_o``, latched at start
rom_i             in   1                ROM session, latched at start
transparent_i     in   1                Transparent pass, latched at start
pass_i            in   kz_pass_e        Prediction or test pass, latched at start
comp_allowed_i    in   1                The run may carry companions, latched at start
abort_i           in   1                Ends issue at once, in a test pass at a restore mark
abort_now_i       in   1                Ends issue at once in any pass
stop_i            in   1                Ends issue at once (stop-on-nth reached)
credit_i          in   1                A read or an op with a companion may be issued in
                                        this cycle
ucode_we_i        in   1                Microcode write strobe
ucode_comp_i      in   1                The write goes to the companion word alone
ucode_addr_i      in   KZ_UCODE_ADDR_W  Microcode write address
ucode_data_i      in   KZ_UCODE_W       Instruction word, or the companion word in bits
                                        KZ_COMP_W-1:0
op_o              out  kz_op_t          Broadcast op, ``valid`` high in issue cycles
ctx_o             out  kz_ctx_t         Context of ``op_o``
busy_o            out  1                Run active, up to and including the done cycle
done_o            out  1                One-cycle pulse at the end of a run
no_end_o          out  1                With ``done_o`` when the program ran past entry 31
program_error_o   out  1                With ``done_o`` when the run met an illegal
                                        companion
pausing_o         out  1                Cycle spent in a retention pause
frozen_o          out  1                Cycle lost because a read or an op with a
                                        companion waited for credit
abort_pending_o   out  1                A deferred abort waits for a restore mark
risk_o            out  1                The memories may differ from their content
                                        before the pass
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
op.pass             ``pass_i`` latched at start, KZ_PASS_PREDICT in a normal run
op.first            High on op index 0 of every step in a transparent pass
op.pass_end         Low on every issued op (section 3.5)
op.comp, ctx.comp   Companion kind at the op's index (section 3.3)
op.comp_pol         Companion polarity at the op's index, 0 with KZ_COMP_NONE
ctx.elem            Program address of the element
ctx.op_idx          Index of the op within the element
ctx.uop             The op nibble
ctx.session         ``session_i`` latched at start
ctx.port_pass       ``port_pass_i`` latched at start
==================  ==========================================================

When ``op_o.valid`` is low the other fields of ``op_o`` and ``ctx_o`` keep
the values of the last issued op, and ``op_o.pass_end`` is low outside the
cycle given in section 3.5.

Control instructions
--------------------

A pause holds issue for ``pause_cycles_i`` cycles, and consecutive pauses
add up. With ``pause_cycles_i`` at 0 a pause costs nothing. A loop jumps to
the address in its bits 4:0 with the next higher background of the set while
one remains, and otherwise falls through. Because the background only rises,
a program jumps at most three times per run. An end instruction ends the run.
A program that reaches address 32 without an end ends the run with
``no_end_o``, after any pauses walked before that point.

Companions
----------

Every entry of a program has a companion word with one field of four bits
per op, op 0 in bits 3:0. A field asks for a companion read on the pass's
companion port in the cycle of its op, and the slots decide where one is
issued. Its layout is given in the table below.

====  ============  ===========================================================
Bits  Field         Value
====  ============  ===========================================================
3:2   ``kind``      0 none, 1 ``next`` (the address the element visits next),
                    2 ``same`` (the op's own address), 3 reserved
1:0   ``pol``       Expected value of even lanes in bit 0 and of odd lanes in
                    bit 1, in the order of ``op_o.pol``
====  ============  ===========================================================

``op_o.comp_pol`` is the ``pol`` field as it stands. Fields past the op
count of the element are ignored, and the words beside pause, loop and end
entries have no effect. In a prediction pass the fields travel with the
reads they belong to.

A write with ``ucode_comp_i`` low writes the instruction word of the entry
and clears its companion word in the same cycle, so a program that never
writes companion words has none. A write with ``ucode_comp_i`` high writes
only the companion word, from bits 23:0 of ``ucode_data_i``. After power-up
both words of an entry are undefined until the entry is written.

An element is illegal in any of the cases listed below:

- Any companion while ``comp_allowed_i`` was low at start.
- A ``same`` companion beside a write.
- A ``next`` companion in the first element after start or in the first
  element after a loop jump, because the word it reads then holds power-up
  content or the previous background.
- The reserved kind.

The walker checks every element when it fetches it, and an illegal element
ends the run in the way a missing end does. No op of it is issued, pauses
walked before it still run, and ``done_o`` and ``program_error_o`` are high
in the cycle after the last op or pausing cycle. Legal programs lose no
cycle to the checks.

Algorithm 6 is March C- with companions and is listed below, where nX is a
``next`` companion that expects X and sX a ``same`` companion that expects
X. It carries no restore marks and cannot run transparently.

=====  =========  ==================
Entry  Direction  Ops and companions
=====  =========  ==================
0      any        W0
1      up         R0 n0, W1 n0
2      up         R1 n1, W0 n1
3      down       R0 n0, W1 n0
4      down       R1 n1, W0 n1
5      any        R0 s0
6      loop 0
7      end
=====  =========  ==================

KZ_ALG_COMPANION marks the algorithms whose ROM entries carry companions.
An initial assertion in ``kz_seq_rom`` checks that the flag matches the
table and names no transparent algorithm, and that every ROM program would
pass the checks above, with no companion at all in its first element.

Credit and stop
---------------

``credit_i`` is sampled in the cycle in which an op is loaded into S0, which
is the cycle before the op appears on ``op_o``. A read, and a write with a
companion, is loaded only while ``credit_i`` is high. Other writes never
wait for credit. The sequencer does not know which memories of the session
take companions, so a write with a companion field also waits in a session
of single-port memories, where no memory issues the companion. An op that
waits produces a cycle with ``frozen_o`` high and ``op_o.valid`` low, and
the next cycle retries the same op. Every cycle of a run therefore shows at
most one of ``op_o.valid``, ``pausing_o`` and ``frozen_o``.

``abort_i``, ``abort_now_i`` or ``stop_i`` high in cycle c stops issue at
once. The op on ``op_o`` in cycle c was issued before and stays valid, no op
follows, and ``done_o`` is high in cycle c+1. In the test pass of a
transparent run ``abort_i`` is deferred (section 3.6).

Transparent passes
------------------

A start with ``transparent_i`` high and an algorithm of KZ_ALG_TRANSPARENT
(1 to 4) runs one pass of a transparent march, chosen by ``pass_i``. With
any other algorithm both inputs are ignored and a normal run starts. A
transparent pass starts at program entry 1, because element 0 only
initializes the memory, and it uses the solid background whatever
``bg_set_i`` holds, so the loop instruction falls through. The two passes
issue as listed below.

==========  ====================================================================
Pass        Issue
==========  ====================================================================
Prediction  The reads of every element in program order, one per cycle. Writes
            take no cycle and no bubble is added.
Test        Every op. After op index 0 at each step of an element that holds a
            write, KZ_TM_BUBBLES (4) cycles pass without issue.
==========  ====================================================================

Every element that a transparent pass executes begins with a read, which an
initial assertion in ``kz_seq_rom`` checks. ``op_o.first`` therefore marks
the first read of an element at its address in both passes. Credit, frozen
cycles and the element timing of section 4 apply as in a normal run, and the
bubble cycles show neither ``frozen_o`` nor ``pausing_o``.

A pass that ends at its END instruction gives ``op_o.pass_end`` high for one
cycle, together with ``done_o`` and with ``op_o.valid`` low. A pass that
ends by ``abort_i``, ``abort_now_i``, ``stop_i``, a missing end or a program
error gives no ``pass_end``, and neither does a pass in which ``abort_i`` is high in the
cycle the END is reached.

Restore marks
-------------

An element with the restore mark leaves every word with its original value
once it has been applied at every address. The marks of the ROM are listed
below. Algorithms 5 and 6 carry none, and the mark is ignored in the
instruction RAM and in every run other than a test pass.

===  ===========  ================
Alg  Name         Restore marks
===  ===========  ================
1    March C-     Elements 2, 4, 5
2    MATS+        Element 2
3    March RAW    Elements 2, 4, 5
4    Byte mask    Element 2
===  ===========  ================

In the test pass ``abort_i`` is held pending, and ``abort_pending_o`` rises
in the cycle after the abort. Issue goes on to the end of the first element
with the restore mark whose last op (at its last step) appears on ``op_o``
after the abort cycle, which can be the element in progress. Issue then
stops as on an abort: ``done_o`` is high in the cycle after ``op_o`` shows
that op, and ``abort_pending_o`` is low from the ``done_o`` cycle on. A
second ``abort_i`` while the abort is pending has no effect, while
``abort_now_i`` and ``stop_i`` still end the pass at once.

Content risk
------------

``risk_o`` rises in the cycle in which ``op_o`` shows a write of a test
pass. It falls KZ_MEM_CYCLE + 1 (5) cycles after ``op_o`` shows the last op
of an element with the restore mark, when no write has been issued since,
so the last write of the element has reached the memory pins. The count is
started by the first restore element after a write and is not restarted by
the next one. ``done_o`` and ``start_i`` clear ``risk_o`` in the following
cycle when no count is running, and a running count ends as timed. ``rst_ni``
clears it at once.

ROM sessions
------------

A start with ``rom_i`` high runs the ROM test program in place of the
program of ``alg_i``, which is listed below. ``alg_i``, ``bg_set_i``,
``pause_cycles_i``, ``transparent_i``, ``pass_i`` and ``comp_allowed_i`` are
ignored, and the instruction and companion RAMs are neither read nor
changed.

=====  =========  ==================
Entry  Direction  Ops and companions
=====  =========  ==================
0      up         R0
1      down       R0
2      end
=====  =========  ==================

The run issues 2n reads over D_max = n in 2n consecutive cycles, the first
in cycle 4 after ``start_i``, so ``done_o`` comes in cycle 2n + 4. The reads
take no credit, and ``frozen_o`` and ``pausing_o`` stay low. Every op has
``pass`` KZ_PASS_PREDICT, ``first`` 0, background solid and no companion,
and the context gives element 0 or 1, op index 0 and the nibble R0.

The end of the program is marked as the end of a transparent pass, by
``op_o.pass_end`` high with ``done_o`` and with ``op_o.valid`` low, in the
cycle after the last read. ``abort_i``, ``abort_now_i`` and ``stop_i`` end
the run at once as in a normal run, ``abort_i`` is never deferred, and a run
ended this way, or with ``abort_i`` in the cycle after its last read, gives
no ``pass_end``.

Timing
======

Cycle counts are given in the table below, with ``start_i`` high in cycle 0.
``c`` is the number of control instructions (pause and loop, counting each
fetch) that the walker passes between two elements, or before the first
element, and T is the number of cycles in which an element issues (E*D_max
plus its frozen and bubble cycles).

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
``done_o`` after an abort or stop        Next cycle
Illegal element                          As an end instruction at its place
``done_o`` after a deferred abort        Cycle after ``op_o`` shows the last op of the
                                         restore element
First op of a transparent pass           4
``busy_o``                               From cycle 1 up to and including the done cycle
=======================================  ===================================================

With at most three control instructions between two elements, an element of
at least four cycles never leaves a gap. Every element of the built-in
algorithms is followed by at most one control instruction, so issue has no gap as long as every element lasts at least two
cycles, and an element of one cycle (D_max = 1 and a single op) costs at most
one cycle. A March C- run over D_max = 4096 with full credit gives ``done_o``
in cycle 10n + 4, and so does a run of algorithm 6.

With full credit a transparent pass over D_max = n issues for the number of
cycles listed below and gives ``done_o`` in the cycle after its last op,
which is cycle 4 plus that number.

===  ===========  ==========  ==========
Alg  Name         Prediction  Test
===  ===========  ==========  ==========
1    March C-     5n          25n
2    MATS+        2n          12n
3    March RAW    17n         41n
4    Byte mask    6n          18n
===  ===========  ==========  ==========

Special cases
=============

The following cases are handled as listed:

- An element count of 0 runs one op and a count of 7 runs six ops. Nibbles
  within the count are issued as they are, and 0000 is issued as a read.
- A transparent start with algorithm 0, 5 or 6 runs as a normal run, with
  ``op.pass`` and ``op.first`` low.
- Algorithm numbers 7 to 15 read as END at every address, so ``done_o``
  comes in cycle 3.
- A field of kind none is issued with ``comp_pol`` 0, whatever its ``pol``
  bits hold.
- A ``start_i`` while a run is active is ignored and flagged by an assertion.
- ``rst_ni`` clears every register except the instruction and companion
  word RAMs.

Verification
============

The unit testbench is ``dv/unit/seq`` and is run as
``make -C dv/unit/seq BUILD=<dir>`` with the build placed in ``<dir>``. It
expands every program in a reference walker written from the instruction
and companion formats, the companion rules and the algorithm listings, and
checks each cycle against it: every op and context in order with its
companion fields, every frozen cycle against the credit of the previous
cycle, every pausing cycle, bubbles (none allowed unless the timing table
permits them, and never above its bound), ``no_end_o``,
``program_error_o`` and the cycle of ``done_o``. For transparent passes the walker starts at entry 1, drops the
writes of a prediction pass, adds the idle cycles of a test pass and marks
the restore points from the listing of the interface specification. The
testbench then also checks ``pass``, ``first`` and ``pass_end`` of every
cycle, ``abort_pending_o``, and ``risk_o`` against a model of its rise and
fall that runs past ``done_o``. Several done cycles and ``risk_o`` edges are
compared with values worked out by hand from the specification.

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
Transparent passes     Both passes of algorithms 1 to 4 at D_max 1, 8 and 64 (with
                       random credit), March C- at 4096, ``risk_o`` edges, a
                       background set other than solid, transparent starts of
                       algorithms 0 and 5
ROM sessions           D_max 1, 2, 4, 64, 512, 4096 and 16384 with random credit
                       (none at all at 512) and random run inputs beside them,
                       abort in the up and the down element and in the cycle after
                       the last read, ``abort_now_i``, stop, reset, an abort with
                       ``transparent_i`` and a test pass at the inputs, and a test
                       pass, a ROM session, a march, two ROM sessions and a
                       companion run each started in the cycle after the done
                       cycle of the one before
Transparent abort      Abort and ``abort_now_i`` in a prediction pass, deferred
                       abort in the first element, with and after the last op of
                       a restore element, in the last element and in the cycle
                       of the END, a second abort while pending, ``abort_now_i``
                       with and without a pending abort, stop and reset in a test
                       pass
Restart after a test   ``abort_now_i`` and ``stop_i`` in a bubble of a test pass
pass                   and a deferred abort, each followed by a prediction pass or
                       a plain march started in the first cycle after ``done_o``,
                       with a ``risk_o`` count that runs past that start
Abort, stop, reset     Abort in an element, in the first cycle, in a pause and while
                       frozen, stop in up and down elements, reset in an element
                       and in a pause followed by a start in the first cycle after
                       reset
Companion algorithm    Algorithm 6 at D_max 1, 2, 8, 64, 1024 and 4096 with one to
                       four backgrounds and random credit, a frozen write with a
                       companion, companions not allowed, a transparent start, stop
                       and abort
Companion credit       A write with a ``next`` companion held by credit low in the
                       cycle of its issue while a plain write is not, and 64 such
                       writes between plain writes under a pool of 16 credits held
                       for 20 cycles each, with the done cycles worked out by hand
Companion RAM          Companion words written after the program, cleared by an
                       instruction write, written alone and written then cleared,
                       words beside control entries, fields past the op count with
                       companions allowed and not allowed
Program error          ``same`` beside a write, also after a pause, ``next`` at
                       start and after leading pauses, ``next`` at the loop target
                       with two, three and four backgrounds and behind a pause,
                       a legal loop target with a ``same`` companion, companions
                       not allowed, the reserved kind
Random companions      24 random programs with random companion words, mostly
                       allowed
=====================  ===========================================================

The proof ``dv/formal/kz_seq.sby`` runs k-induction on ``kz_seq`` with all
inputs unconstrained, so it covers any algorithm, program, companion word,
credit pattern and abort.
Its properties are in ``kz_seq_props.sv``, which the unit testbench binds as
well. They are listed below.

=====================  ===========================================================
Property               Statement
=====================  ===========================================================
a_predict_write        No write is issued in a prediction pass
a_pass_end_valid       ``op_o.pass_end`` is never high with ``op_o.valid``
a_first_write          ``op_o.first`` is never set on a write
a_pass_end_done        ``op_o.pass_end`` comes only with ``done_o`` of a
                       transparent pass
a_pass_end_aborted     No ``pass_end`` after an abort or stop of the same run
a_at_once              ``abort_now_i``, ``stop_i`` and an undeferred ``abort_i``
                       give ``done_o`` and no op in the next cycle
a_pending_test         ``abort_pending_o`` is high only during a test pass
a_comp_credit          An op with a companion is issued only with credit in the
                       cycle before
a_same_write           No ``same`` companion is issued beside a write
a_comp_allowed         No companion is issued in a run that does not allow them
a_error_op             No op comes with ``program_error_o``
a_error_after          No op follows ``program_error_o`` before the next start
a_rom_write            A ROM session issues reads without companions alone
a_rom_frozen           A ROM session never shows ``frozen_o``
a_rom_pending          ``abort_pending_o`` is never high in a ROM session
=====================  ===========================================================

``kz_seq.sv`` states the credit, ``same`` and program error rules once more
as concurrent assertions with ``$past`` and cycle delays, which only
simulation checks. The same holds for the ROM session rules that need a read
count: the end marker follows exactly 2n reads, a complete ROM session that
met no abort or stop ends with one marker, and no cycle without a read lies
between the first read and ``done_o``.
