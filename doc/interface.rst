==========================================
Konstanz-MBIST Interface Specification
==========================================

.. sectnum::

Design
======

Konstanz-MBIST tests up to 16 external single-port SRAMs in parallel at one
operation per memory per clock. A microcoded sequencer issues one broadcast
operation per cycle. Each memory slot turns it into an address, write data and
expected data, applies it through the wrapper boundary register and compares
the read data locally. Failing reads return to a central diagnosis unit, which
counts them and turns them into ordered fail records for the tester.

Two ports control the engine. The IEEE 1500 wrapper serial port (WSP) runs on
``wrck_i`` and is the tester's path. The APB3 slave runs on ``clk_i`` and is
the firmware's path for power-on self-test. Every memory pin passes through
the block, so the memories sit outside it and the block is transparent to the
system logic whenever a memory is not under test.

This document describes the behaviour visible at the ports. Features that are
not part of this release are listed in section 13 together with the rules
they will follow.

Clocks and resets
=================

The block has two clocks and two resets, listed in the table below.

==========  ========================================================
Signal      Description
==========  ========================================================
clk_i       BIST, memory and APB clock, 80 MHz nominal
wrck_i      Wrapper clock, 20 MHz nominal, asynchronous to clk_i
rst_ni      Active-low asynchronous reset of the clk_i domain
wrstn_i     Active-low asynchronous reset of the wrapper (WRSTN)
==========  ========================================================

The crossings between the two domains need ``clk_i`` to run at least twice
as fast as ``wrck_i``. All timing rules in section 5 assume that ratio.

Both resets are asserted asynchronously and released synchronously inside the
block. A reset ends at the second rising edge of its clock after the reset
input rises, so the first access that is accepted comes at the third rising
edge. For ``wrstn_i`` this means that WSP controls are ignored at the first
two rising WRCK edges after the release. After ``rst_ni`` rises, a command
whose update comes at the third rising WRCK edge or later is taken. After
``rst_ni`` the status reads busy, done, go, stopped and aborted as 0 and
``session_count`` as 1. A reset of one domain alone has the
effects given below.

=========================  ==================================================
Reset                      Effect
=========================  ==================================================
``rst_ni`` alone           Any run stops at once. CE and WE of every memory
                           go inactive in the same instant and every memory
                           is locked. Counters, fail mask, record FIFO,
                           record sequence number, ownership and sticky
                           errors are cleared. The WIR and the KZ_SETUP
                           update stage keep their contents, but every
                           crossing is reset on both sides, so a record
                           prefetched into the WRCK domain before the reset
                           is discarded and no command is repeated. The
                           memories return to function when the reset ends.
``wrstn_i`` alone          The WIR returns to WS_BYPASS and every WSP
                           register clears, including the KZ_SETUP update
                           stage. A run in progress continues and its
                           results stay readable. The status snapshot keeps
                           refreshing through the reset, so the first
                           capture after it shows the current state. No
                           command is produced by the reset. A record that was prefetched but not
                           confirmed is offered again, with the same
                           sequence number.
=========================  ==================================================

While ``rst_ni`` is asserted, and until its release has passed the internal
synchronizer, every memory is locked (``lock_o`` high) and system requests
are dropped. No port accepts a transfer while the logic behind it is in
reset.

Ports
=====

The top level is ``kz_top``. Its parameters are listed below.

============  ====================  ============================================
Parameter     Default               Description
============  ====================  ============================================
MEM_CFG       KZ_DEFAULT_CFG        Geometry of the 16 memories (section 4.1)
POWER_BUDGET  KZ_DEFAULT_BUDGET     Session power budget in weight units
============  ====================  ============================================

The ports are listed below. Types come from the package ``kz_pkg``. Arrays
indexed by memory have 16 entries, and memory 0 is the least significant.

=================  ===  ==========================  ===============================
Port               Dir  Type or width               Description
=================  ===  ==========================  ===============================
clk_i              in   1                           BIST clock
rst_ni             in   1                           clk_i reset, active low
wrck_i             in   1                           WRCK
wrstn_i            in   1                           WRSTN, active low
selectwir_i        in   1                           SelectWIR
shiftwr_i          in   1                           ShiftWR
capturewr_i        in   1                           CaptureWR
updatewr_i         in   1                           UpdateWR
wsi_i              in   1                           WSI
wso_o              out  1                           WSO, changes on falling WRCK
psel_i             in   1                           APB3 PSEL
penable_i          in   1                           APB3 PENABLE
pwrite_i           in   1                           APB3 PWRITE
paddr_i            in   12                          APB3 PADDR
pwdata_i           in   32                          APB3 PWDATA
prdata_o           out  32                          APB3 PRDATA
pready_o           out  1                           APB3 PREADY
pslverr_o          out  1                           APB3 PSLVERR
irq_o              out  1                           Done and error interrupt
otp_rd_o           out  1                           OTP read strobe
otp_pgm_o          out  1                           OTP program strobe
otp_addr_o         out  8                           OTP word address
otp_wdata_o        out  32                          OTP bits to program
otp_rdata_i        in   32                          OTP read data
otp_busy_i         in   1                           OTP busy
sys_req_i          in   kz_sys_req_t [16]           System request per memory
sys_rdata_o        out  [16][72]                    System read data per memory
lock_o             out  [16]                        Memory locked out of function
mem_req_o          out  kz_mem_req_t [16]           Memory pins per memory
mem_rdata_i        in   [16][76]                    Memory read data per memory
mem_repair_o       out  kz_repair_t [16]            Repair pins per memory
=================  ===  ==========================  ===============================

The system request and memory pin bundles are listed below.

=====================  =====  ===============================================
Field                  Width  Description
=====================  =====  ===============================================
sys_req_i.ce           1      Chip enable
sys_req_i.we           1      Write enable (read when low)
sys_req_i.addr         14     Word address
sys_req_i.wdata        72     Write data
sys_req_i.wmask        72     Bit write enables
mem_req_o.ce           1      Chip enable
mem_req_o.we           1      Write enable
mem_req_o.addr         14     Word address
mem_req_o.wdata        76     Write data, spare-column bits above the width
mem_req_o.wmask        76     Bit write enables
mem_req_o.spare_row    1      Access a spare row instead of a main row
mem_req_o.raw          1      Repair bypassed and spare columns visible
=====================  =====  ===============================================

Bits that a memory does not have are driven 0 on every output and ignored on
every input.

Memories
========

Geometry
--------

Each memory is described by one ``kz_mem_cfg_t`` entry, whose fields are
listed below.

============  ===========  =================================================
Field         Range        Meaning
============  ===========  =================================================
depth_log2    6 to 14      log2 of the word count D
width         8 to 72      Data width W
mux_log2      0 to 4       log2 of the column mux
read_latency  1 or 2       Cycles from the address edge to read data
spare_rows    0 to 4       Spare rows Rs
spare_cols    0 to 4       Spare columns Cs
weight        0 to 15      Power weight for session planning
scramble      see below    Logical-to-physical address mapping
============  ===========  =================================================

A word address holds a row field (upper ``depth_log2 - mux_log2`` bits) and a
column select (lower ``mux_log2`` bits). The scramble maps them to the
physical row and column inside the macro. Physical row bit i equals logical
row bit ``row_perm[i]`` inverted where ``row_inv[i]`` is set, and physical
column-select bit i equals logical column bit ``col_perm[i]`` inverted where
``col_inv[i]`` is set. A permutation only names bits that the memory has.
Data bit b at physical column select c sits in physical column
``b * mux + c``.

The default cluster ``KZ_DEFAULT_CFG`` is listed below. Scramble NONE is the
identity. SWAP exchanges row bits 0 and 1, inverts row bit 0 and exchanges
column bits 0 and 1. FOLD exchanges row bits 1 and 2 and inverts column bit 0.

======  =======  =====  ===  =======  ==  ==  ======  ========
Memory  Words    Width  Mux  Latency  Rs  Cs  Weight  Scramble
======  =======  =====  ===  =======  ==  ==  ======  ========
0       64       8      1    1        0   0   1       NONE
1       16,384   32     16   2        2   2   4       FOLD
2       4,096    16     4    1        2   2   2       SWAP
3       1,024    72     4    2        4   4   3       SWAP
4       2,048    64     8    2        2   2   3       NONE
5       512      32     4    1        2   2   2       SWAP
6       256      16     2    1        0   0   1       NONE
7       8,192    36     8    2        4   4   3       FOLD
8       128      24     2    1        2   2   1       FOLD
9       4,096    72     4    2        2   2   4       NONE
10      1,024    8      4    1        2   0   1       FOLD
11      2,048    40     8    1        0   2   2       NONE
12      512      64     4    2        4   4   3       SWAP
13      8,192    16     16   1        2   2   2       NONE
14      256      48     2    2        2   2   2       FOLD
15      1,024    12     4    1        2   2   1       NONE
======  =======  =====  ===  =======  ==  ==  ======  ========

Memory pins
-----------

Every memory is a synchronous single-port SRAM. At a rising ``clk_i`` edge
with CE high, WE high writes the bits whose write enable is set and WE low
reads. Read data is valid ``read_latency`` cycles after that edge. With
``spare_row`` high the access goes to spare row ``addr[mux_log2 +: 2]`` at
column select ``addr[mux_log2-1:0]``. With ``raw`` high the memory's repair
is bypassed and its spare columns appear as data bits W to W+Cs-1, so the
test width is W+Cs bits. With ``raw`` low the repair pins apply and only W
bits are visible.

Modes
-----

Each memory is in one of the modes below at any time.

==============  ==========================================  =====================================================
Mode            Condition                                   Behaviour
==============  ==========================================  =====================================================
Functional      not owned and not in reset                  Memory pins equal the system request bit for bit
                                                            below W, spare_row and raw low, sys_rdata_o
                                                            equals the memory read data for bits below W
                                                            and 0 above. lock_o low.
Locked          owned and not tested, or in reset           CE and WE low, system requests dropped,
                                                            sys_rdata_o zero, lock_o high.
Parallel test   owned and part of the running session       Pins driven by the boundary register with one new
                                                            operation per cycle. System side as locked.
==============  ==========================================  =====================================================

After a release, a memory turns functional once its last test operation has
been applied, which is at most 3 ``clk_i`` cycles after the release takes
effect. ``lock_o`` stays high until then.

The transition from functional to locked happens without any memory access,
so an owned memory never sees a write that the system did not request or the
test did not issue. In functional mode the memory pins stay transparent
whatever the serial port does, because functional mode is left only through
ownership or reset.

Wrapper serial port
===================

Protocol
--------

The WSP follows IEEE 1500. Every action happens on the rising WRCK edge while
its control signal is high. SelectWIR high routes CaptureWR, ShiftWR and
UpdateWR to the wrapper instruction register (WIR), otherwise to the data
register selected by the current instruction. Capture loads the capture value
into the register's shift stage. Shift moves the shift stage one bit toward
WSO, so bit 0 leaves first and WSI enters at the most significant bit. Update
copies the shift stage into the update stage. WSO is bit 0 of the selected
shift stage and changes on the falling WRCK edge.

Instructions
------------

The WIR is 4 bits wide, captures ``0001`` and resets to WS_BYPASS. A new
instruction takes effect on its update. The codes are listed below.

====  ===============  ==========  =============================================
Code  Instruction      DR length   Data register
====  ===============  ==========  =============================================
0x0   WS_BYPASS        1           WBY, captures 0
0x1   WS_EXTEST        1           WBY in this release (section 13)
0x2   WS_INTEST_RING   1           WBY in this release (section 13)
0x3   KZ_SETUP         78          Setup (section 6), captures its update stage
0x4   KZ_RUN           3           Command code (section 7), captures 0
0x5   KZ_STATUS        649         Status snapshot (section 8)
0x6   KZ_DIAG          129         Valid bit and fail record (section 9)
0x7   KZ_UCODE         38          Microcode write (section 10.3), captures 0
0x8   KZ_REPAIR        1           WBY in this release
0x9   KZ_FUSE_PGM      1           WBY in this release
0xA   KZ_FUSE_READ     1           WBY in this release
0xB+  unused           1           WBY
====  ===============  ==========  =============================================

The lengths follow from the packed types in ``kz_pkg`` (``KZ_SETUP_W``,
``KZ_RUN_DR_W``, ``KZ_STATUS_W``, ``KZ_DIAG_DR_W``, ``KZ_UCODE_DR_W``).

Updates that send a command
---------------------------

An update of KZ_RUN with a non-zero code, an update of KZ_UCODE with the
write bit set and a WIR update that makes WS_BYPASS current each send one
command to the ``clk_i`` domain. Commands are delivered in order, and each
arrives in the ``clk_i`` domain within 5 ``clk_i`` cycles of its UpdateWR
edge. Two such
updates must be at least 4 WRCK cycles apart. If they come closer, either
command can be lost. A command samples the KZ_SETUP update stage when it is
delivered, so a KZ_SETUP update followed by KZ_RUN needs no extra wait.

Status capture
--------------

The status snapshot is refreshed continuously and never waits for the tester.
A capture of KZ_STATUS shows the state of the ``clk_i`` domain at a point no
more than 8 WRCK cycles before the CaptureWR edge. A single capture taken at
least 8 WRCK cycles after a run has ended therefore shows it ended, without
any earlier capture. The ``snapshot`` field increments with every refresh.

Record drain
------------

A capture of KZ_DIAG loads the oldest record not yet confirmed, with bit 0
set, or all zeros when none is waiting. An update that follows a capture of a
valid record confirms it and removes it from the FIFO. A capture that comes
less than 8 WRCK cycles after a confirming update may return valid 0 although
records are waiting, and the tester then captures again. A reset of the
wrapper between capture and update leaves the record in the FIFO, and it is
offered again with the same sequence number. A wrapper reset that follows a
confirming update by less than 8 WRCK cycles can also repeat that record, so
the tester discards a record whose sequence number it has already seen.

Setup
=====

The KZ_SETUP register (``kz_setup_t``) is listed below, bit 0 first.

=======  ============  =====================================================
Bits     Field         Meaning
=======  ============  =====================================================
15:0     mem_mask      Memories in the run, bit i for memory i
19:16    alg           Algorithm number (section 10.1)
23:20    bg_set        Data backgrounds: bit 0 solid, 1 checkerboard,
                       2 row stripe, 3 column stripe
24       order         0 fast column, 1 fast row
25       record_en     1 writes fail records, 0 is go/no-go
26       raw           Repair bypassed, spare columns tested
27       spare_region  Visit the spare rows instead of the main array
29:28    stop_mode     0 none, 1 stop on first fail, 2 stop on nth fail
53:30    stop_count    n for stop on nth fail (0 and 1 mean the first)
77:54    pause_cycles  Length of each retention pause in clk_i cycles
=======  ============  =====================================================

A run uses the setup delivered with its RUN command. Later KZ_SETUP updates
affect only later runs.

Commands
========

The KZ_RUN codes are listed below.

====  ===========  ==============================================================
Code  Command      Action
====  ===========  ==============================================================
0     none         No action
1     run          Start a run with the current setup, or refuse it (section 12)
2     abort        Stop issue, let issued operations finish, end the run
3     release      Return every owned memory to function, after the run if busy
4     soft repair  Refused in this release (KZ_ERR_REPAIR_REFUSED)
5     clear        Clear every sticky error bit
6     reserved     No action
7     (bypass)     Sent by a WS_BYPASS update, acts as release. Shifted into
                   KZ_RUN it has no effect.
====  ===========  ==============================================================

A run is accepted when no run is busy, the memory mask is not zero, the
algorithm exists, the memories are out of reset and the WIR does not hold
WS_EXTEST or WS_INTEST_RING. On acceptance every memory in the mask becomes
owned and stays owned until a release. Memories owned by an earlier run stay
owned. A refused run changes nothing but its error bit.

Status
======

The KZ_STATUS register (``kz_status_t``) is listed below, bit 0 first.

=========  ===============  ==================================================
Bits       Field            Meaning
=========  ===============  ==================================================
0          busy             A run is in progress
1          done             A run has ended since the last accepted start
2          go               done, no failing read, not aborted, not stopped
3          repairable       0 in this release
4          records_waiting  The record FIFO is not empty
5          frozen           Issue is held for diagnosis credit
6          stopped          The stop-on-nth condition ended the run
7          aborted          The run ended by abort or by a program error
8          ready            The memories are out of reset
9          wbr_on_wrck      0 in this release
15:10      record_count     Records in the FIFO, 0 to 32
31:16      fail_mask        Memories with at least one counted fail
47:32      owned            Memories owned by a run
63:48      repairable_mask  0 in this release
79:64      solution_valid   0 in this release
95:80      errors           Sticky error bits (section 12)
103:96     snapshot         Snapshot refresh counter
136:104    stop_point       Context of the nth fail (kz_ctx_t, section 9)
168:137    frozen_cycles    Cycles with issue held for credit
200:169    pause_cycles     Cycles spent in retention pauses
232:201    run_cycles       Cycles of the last or current run
236:233    session          Current session, 0 in this release
240:237    session_count    Sessions of the run, 1 in this release
248:241    reserved         0
264:249    fuse             Repair path summary (``kz_fuse_status_t``), 0 in this release
648:265    fail_count       24-bit saturating fail counter per memory,
                            memory 0 in bits 288:265
=========  ===============  ==================================================

``run_cycles`` counts ``clk_i`` cycles from the cycle in which the RUN
command arrives in the ``clk_i`` domain up to and including the last busy
cycle. In record mode a run stays busy until the last record of the run has
entered the FIFO, so the tester drains while busy is high. Counters and flags of a run are cleared when the next run is accepted.

Fail records
============

Format
------

A fail record (``kz_record_t``) describes one failing read of one memory. Its
fields are listed below, bit 0 first. In the KZ_DIAG register the record sits
in bits 128:1 above the valid bit.

=======  ========  ===========================================================
Bits     Field     Meaning
=======  ========  ===========================================================
15:0     seq       Sequence number, +1 per record, from 0 after rst_ni
19:16    mem       Memory index
23:20    session   Session index
25:24    bg        Background index: 0 solid, 1 checkerboard, 2 row, 3 column
30:26    elem      Program address of the element
33:31    op_idx    Position of the operation in the element, from 0
37:34    uop       Operation nibble (section 10.2)
51:38    addr      Logical word address (section 10.4)
127:52   syndrome  Read data XOR expected data over the test width
=======  ========  ===========================================================

The stop point in the status has the layout of ``kz_ctx_t``: step in bits
13:0, direction (1 down) in bit 14, uop in bits 18:15, op_idx in bits 21:19,
elem in bits 26:22, bg in bits 28:27 and session in bits 32:29.

Order and loss
--------------

Records are written in the order in which their operations were issued, and
for one operation in increasing memory index. Every failing read of a memory
in the run is counted once and, in record mode, recorded once. None is lost
or duplicated. When the FIFO is full, issue freezes until the tester drains
it, and then resumes at exactly the next operation. The FIFO holds 32 records.
Records of an earlier run stay in the FIFO until they are drained or
``rst_ni`` is asserted.

Fail counting
-------------

Each failing read increments its memory's counter once, whatever the number
of failing bits. A counter saturates at 2^24-1 and sets error bit
KZ_ERR_SATURATED. A read fails when any of the W+Cs compared bits (W bits
with ``raw`` low) differs from the expected value.

With ``stop_mode`` set, fails are numbered in record order. The nth fail is
counted and recorded, and every later fail in the same run is neither
counted nor recorded. Issue stops, at most 16 operations are issued after
the one that contained the nth fail, those still reach the memories, the run
ends with ``stopped`` set, and ``stop_point`` holds the
context of the operation that contained the nth fail.

With ``record_en`` low no record is written and issue never freezes, but
counters, fail mask and stop-on-nth behave the same.

March execution
===============

Algorithms
-----------

The algorithms are listed below. The notation gives each element's direction
(up, down, or any, which runs up) and its operations in order. ``n`` is the
session's largest visited depth.

===  ===========  ================================================================  ======
Alg  Name         Program                                                           Issue
===  ===========  ================================================================  ======
0    RAM          The 32-entry instruction RAM                                      -
1    March C-     0 any(W0) 1 up(R0,W1) 2 up(R1,W0) 3 down(R0,W1) 4 down(R1,W0)     10n
                  5 any(R0) 6 loop 0 7 end
2    MATS+        0 any(W0) 1 up(R0,W1) 2 down(R1,W0) 3 loop 0 4 end                5n
3    March RAW    0 any(W0) 1 up(R0,W0,R0,R0,W1,R1) 2 up(R1,W1,R1,R1,W0,R0)         26n
                  3 down(R0,W0,R0,R0,W1,R1) 4 down(R1,W1,R1,R1,W0,R0) 5 any(R0)
                  6 loop 0 7 end
4    Byte mask    0 any(W0) 1 up(R0,W1E,R10,W1O,R1) 2 down(R1,W0O,R10,W0E,R0)       11n
                  3 loop 0 4 end
5    Retention    0 any(W0) 1 pause 2 any(R0,W1) 3 pause 4 any(R1) 5 loop 0 6 end   4n
===  ===========  ================================================================  ======

W1E writes 1 to the even byte lanes only, W0O writes 0 to the odd lanes only,
and R10 expects 1 in the even lanes and 0 in the odd lanes. Issue counts are
for one background, and each loop pass repeats them.

Instruction format
------------------

An instruction (``kz_insn_t``) is 32 bits wide. Bits 31:30 give the kind: 0
element, 1 pause, 2 loop, 3 end. For an element, bits 29:28 give the
direction (0 up, 1 down, 2 any), bits 27:25 the operation count (1 to 6) and
bits 23:0 six operation nibbles, the first in bits 3:0. A loop carries its
label (a program address) in bits 4:0. An element count of 0 runs one
operation and a count of 7 runs six. The operation nibbles are listed below,
and a nibble 0000 inside the count acts as R0.

======  =============================================
Nibble  Operation
======  =============================================
0000    none
0001    read, expect 0 in all lanes (R0)
0111    read, expect 1 in all lanes (R1)
0101    read, expect 1 in even and 0 in odd lanes (R10)
0011    read, expect 0 in even and 1 in odd lanes (R01)
1000    write 0 to all lanes (W0)
1100    write 1 to all lanes (W1)
1001    write 0 to even lanes (W0E)
1101    write 1 to even lanes (W1E)
1010    write 0 to odd lanes (W0O)
1110    write 1 to odd lanes (W1O)
======  =============================================

A pause holds issue for ``pause_cycles`` cycles. A loop jumps to its label
with the next background of ``bg_set`` (in increasing bit order) while one
remains, and otherwise falls through. The first background is the lowest set
bit of ``bg_set``, or solid when ``bg_set`` is zero. A program that reaches
the end of the 32 entries without an end instruction ends the run with
``aborted`` set and error bit KZ_ERR_NO_END.

Microcode load
--------------

The KZ_UCODE register (``kz_ucode_dr_t``) holds the write bit in bit 0, the
entry address in bits 5:1 and the instruction in bits 37:6. An update with the
write bit set writes the entry while no run is busy, and is refused with
KZ_ERR_UCODE_BUSY otherwise. The RAM keeps its contents through ``rst_ni``.

Operation order and addressing
------------------------------

Within an element the step k runs from 0 to n-1, and all operations of the
element are applied at step k before step k+1 begins. A memory's visited
depth D_i is its word count in a main-array run. In a spare-region run it is
``2^ceil(log2(Rs)) * mux``, and a memory with no spare rows is idle. A memory
takes part at step k only when k < D_i. In a spare-region run it also needs a
spare index below Rs. Otherwise CE stays low at that step.

The logical word address at step k is formed as follows, with
``m = log2(D_i)``, ``c = mux_log2`` and ``r = m - c``:

1. The index j is k for an up element and ``D_i - 1 - k`` for a down element.
2. In fast-column order the address is j. In fast-row order the row field is
   ``j[r-1:0]`` and the column select is ``j[m-1:r]``.
3. In a spare-region run the row field is the spare index, ``spare_row`` is
   high and the address pins carry the spare index above the column select.

Every address of a memory therefore receives every operation of every element
exactly once, in the stated order. A session of several memories runs for the
largest visited depth, and short memories idle past their own end.

Data backgrounds
----------------

For test bit b (0 to W+Cs-1) at physical row ``row_p`` and physical column
``pc = b * mux + col_p`` the background bit is 0 for solid, ``row_p[0] ^
pc[0]`` for checkerboard, ``row_p[0]`` for row stripe and ``pc[0]`` for
column stripe. In a spare-region run ``row_p`` is the spare index. The data
bit is the background bit XOR the operation's value for the bit's byte lane
(lane ``b / 8``, even or odd). A write enables the lanes it names for all
W+Cs bits. A read compares all W+Cs bits against the same formula.

Run timing
----------

Issue never pauses between elements, on a change of direction or on a loop
or end instruction while each element lasts at least 4 cycles. With no fail
and no pause, a run of E operations per address over depth n ends within
``E * n + 40`` cycles of ``run_cycles``. A pause adds exactly
``pause_cycles`` cycles. The cycles added by freezing are counted in
``frozen_cycles``.

Diagnosis under load
====================

A failing read enters a pending queue with its operation context. Syndromes
are collected from the memories one per cycle in record order. When the
pending queue and the reads in flight reach the queue depth, no further read
is issued until the queue drains, so the march freezes instead of dropping
fails. An abort discards the pending queue, because those fails are already
counted, and the run ends within 40 cycles of the command's arrival in the
``clk_i`` domain. Records that reach the FIFO after an abort form a prefix of
the run's fail list in record order.

Errors
======

Each error sets a sticky bit of the ``errors`` field. The clear command
clears them all. A refused run sets the bit of every check that it failed.
The bits are listed below.

===  =======================  ==============================================
Bit  Name                     Cause and action
===  =======================  ==============================================
0    KZ_ERR_START_BUSY        Run while busy, refused
1    KZ_ERR_START_MASK        Run with an empty mask, refused
2    KZ_ERR_START_ALG         Run with algorithm 6 to 15, refused
3    KZ_ERR_START_NOT_READY   Run while in reset or with WS_EXTEST or
                              WS_INTEST_RING current, refused
4    KZ_ERR_UCODE_BUSY        Microcode write while busy, refused
5    KZ_ERR_NO_END            Program without end, run aborted
6    KZ_ERR_SERIAL_ABORT      WS_EXTEST or WS_INTEST_RING loaded while busy,
                              run aborted, memories stay owned
7    KZ_ERR_SATURATED         A fail counter saturated
12   KZ_ERR_REPAIR_REFUSED    Soft repair refused
===  =======================  ==============================================

Bits 8 to 11 and 13 to 15 are reserved for the fuse path and read 0.

Meeting requests
================

The outcome where two requests meet on one resource is listed below.

==============================================  ==============================================
Case                                            Outcome
==============================================  ==============================================
RUN while a run is busy                         Refused, KZ_ERR_START_BUSY
ABORT while idle                                No effect
RELEASE or WS_BYPASS update while busy          Applied when the run ends
KZ_SETUP update while busy                      Affects the next run only
Microcode write while busy                      Refused, KZ_ERR_UCODE_BUSY
KZ_STATUS capture during a run                  Allowed, never delays issue
KZ_DIAG drain during a run                      Allowed, the freeze lifts as records leave
WS_EXTEST or WS_INTEST_RING update while busy   Run aborted, KZ_ERR_SERIAL_ABORT
WS_EXTEST update right after a RUN update       Refused with KZ_ERR_START_NOT_READY, or
                                                started and aborted with KZ_ERR_SERIAL_ABORT
Two command updates closer than 4 WRCK cycles   Not allowed, either command can be lost
WSP and APB start in the same cycle             The WSP start wins (APB not in this release)
``rst_ni`` during a KZ_DIAG shift               Capture afterwards returns valid 0
``wrstn_i`` during a KZ_DIAG shift              The record is offered again
==============================================  ==============================================

Redundancy analysis
===================

Every memory has its own analyzer (``kz_bira``) beside its collar. It
follows every read of a raw run at the compare stage, allocates spare rows
and spare columns while the march runs and gives the memory's verdict once
the run has ended. The verdict is held as a solution (``kz_bira_sol_t``),
which the repair path copies into the repair pins and which KZ_REPAIR reads.
Runs with ``raw`` low leave the analyzers unchanged.

In this section W, Rs and Cs are the width, spare rows and spare columns of
one memory. The row of a read is the row field of the word address on the
memory pins (``addr >> mux_log2``), which is the value the repair pins
compare against. In a spare-region run it is the spare index. A spare row
replaces one row, and a spare column replaces one data bit b below W at every
column select (``col_bit`` = b).

Run events
----------

An analyzer acts on the start and the finish of a raw run whose mask holds
its memory, as listed below. ``complete`` is high at the finish when the run
ended without abort and without stop on the nth fail.

=========================  ====================================================
Event                      Action
=========================  ====================================================
Start, main-array run      The held lines are loaded, every sub-analyzer is
                           emptied, ``valid`` and the main-array column flags
                           are cleared.
Start, spare-region run    The spare-row records are cleared. ``spares_tested``
                           is cleared when Rs > 0.
Finish, main-array run     Verdict. ``valid`` is set to ``complete``.
Finish, spare-region run   Verdict. ``spares_tested`` is set to ``complete``
                           when Rs > 0. ``valid`` is unchanged.
=========================  ====================================================

The held lines are the enabled entries of the memory's repair pins
(``mem_repair_o``) in the start cycle, with row entries at and above Rs and
column entries at and above Cs ignored. They stay at their spare indices, so
a later run adds repairs and never replaces an earlier one.

Intake
------

Every failing read of the run is taken, one per memory per cycle, back to
back, whether records are on or off and whether the record FIFO is full. For
a failing read, D is the set of failing data bits below W and S the set of
failing spare-column bits (bit W+j is spare column j). The read is a
must-repair read when D holds more than Cs bits.

In a main-array run a failing read is handled by the rules below, in order.

1. If the read is not a must-repair read, every spare column in S is marked
   faulty in the main-array column flags.
2. If the row equals the row of an enabled held row, nothing else happens.
3. D' is D without the bits of the enabled held columns. If D' is empty,
   nothing else happens.
4. Every sub-analyzer processes the fail (row, must-repair, D').

In a spare-region run a failing read of spare row i is recorded as follows.
The bits of D are added to the record of spare row i, which keeps up to Cs
distinct bits. A spare row whose reads fail on more than Cs distinct data
bits in total is faulty. The bits of S are added to the spare-column bits of
spare row i.

Sub-analyzers
-------------

A memory has one sub-analyzer for each order string of its spare pair in
the order table. Sub-analyzer k follows string O_k, which has Rs+Cs letters
R and C, position 0 first. It holds a list of new rows, a list of new
columns and a failed flag, all empty after ``rst_ni`` and after the start of
a main-array run. nr and nc are the lengths of the lists. RF is Rs minus the
number of enabled held rows and CF is Cs minus the number of enabled held
columns. A fail (row, must-repair, D') updates the sub-analyzer in a single
step as follows.

1. If failed is set or the row is in the row list, nothing happens.
2. A must-repair fail appends the row when nr < RF and sets failed
   otherwise.
3. Any other fail takes the bits of D' in increasing order. A bit that is in
   the column list is skipped. For any other bit, failed is set and the
   processing ends when nr = RF and nc = CF. Otherwise the letter at
   position nr + nc of O_k is used, where R counts as C when nr = RF and C
   counts as R when nc = CF. R appends the row and ends the processing of
   the read. C appends the bit and goes on with the next bit.

Order table
-----------

The order strings are listed below. Sub-analyzer k uses the kth string of
its pair, counted from 0. With every string of a pair present, and every
spare usable, the sub-analyzers repair every fault map that the spares can
repair. All strings are therefore built for up to 2 spare rows and 2 spare
columns and for pairs with one spare line of a kind. The other pairs use a
chosen subset.

=====  =====  ================================================================
Rs     Cs     Order strings, sub-analyzer 0 first
=====  =====  ================================================================
0      0      (one sub-analyzer with an empty string)
0      1      C
0      2      CC
0      3      CCC
0      4      CCCC
1      0      R
1      1      CR RC
1      2      CCR CRC RCC
1      3      CCCR CCRC CRCC RCCC
1      4      CCCCR CCCRC CCRCC CRCCC RCCCC
2      0      RR
2      1      CRR RCR RRC
2      2      CCRR CRCR RCCR CRRC RRCC RCRC
2      3      CCCRR CCRCR CRCCR CCRRC RCCCR CRRCC
2      4      CCCCRR CCCRCR CCRCCR CRCCRC CCRRCC RCCCCR CRCCCR CCCRRC
3      0      RRR
3      1      CRRR RRCR RCRR RRRC
3      2      CCRRR CRCRR CRRCR RRCCR RCCRR RCRCR CRRRC
3      3      CCCRRR CRRCCR CCRRCR RCCCRR CCRCRR RRCCCR CRCCRR CRCRCR CCRRRC
              RCCRCR
3      4      CCCCRRR CCCRCRR CRRCCCR CCCRRCR CCRCCRR RRCCCCR CCRRCCR CCRCRCR
              CRCCCRR CRCCRCR CCRRRCC CRCRCCR RCCCCRR CRCCRRC CCCRRRC
4      0      RRRR
4      1      CRRRR RRCRR RRRCR RCRRR RRRRC
4      2      CCRRRR CRRCRR CRCRRR CRRRCR RCCRRR RRRCCR RRCCRR RCRRCR RCRCRR
              RRCRCR
4      3      CCCRRRR CRRCCRR CCRRRCR RRCCCRR CCRCRRR CCRRCRR CRRRCCR CRCRRCR
              CRRCRCR CRCRCRR RCCCRRR RCRRCCR CRCCRRR RRCRCCR CCRRRRC RCCRCRR
              RRRCCCR
4      4      CCCCRRRR CCRRCCRR CRRCCCRR CCCRRRCR CCCRCRRR CCCRRCRR CRRRCCCR
              RRCCCCRR CCRCCRRR CRCCRRCR CCRCRCRR CCRRCRCR CCRRRCCR RRRCCCCR
              CRCRCCRR CRCCCRRR CCRCRRCR RCCCCRRR CRRCRCCR RCCRRCCR CCCRRRRC
              CRRCCRCR CRCCRCRR RCRCCCRR RCRRCCCR RRCRCCCR RCRCRCCR RRCCCRCR
              RCCCRCRR
=====  =====  ================================================================

The subsets were chosen in a scratch C++ model that is not part of the
repository. It built random fault maps on 64 rows, 16 data bits and a mux of
4 from single cells (50%), whole rows (15%), whole columns of one data bit at
one column select (15%) and 2 x 2 clusters of physical cells (20%). Failing
reads reached the sub-analyzers in address order, in fast-column or fast-row
order. For each pair the fault count was the one that left closest to half
of the maps repairable. Strings were added by greedy set cover on 4,000
repairable maps until they repaired 96.5% of a second set of 4,000. The
rates below were then measured on a third set of 10,000 maps, as the share of
the maps an exhaustive allocator finds repairable that the sub-analyzers
repair. Pairs not listed have every string built and repair every such map.

=====  =====  ======  ==========  =============  =======
Rs     Cs     Faults  Repairable  Sub-analyzers  Rate
=====  =====  ======  ==========  =============  =======
2      3      6       41.9%       6 of 10        96.9%
2      4      7       53.8%       8 of 15        97.7%
3      2      6       32.8%       7 of 10        98.1%
3      3      7       49.9%       10 of 20       96.3%
3      4      9       36.3%       15 of 35       96.0%
4      2      7       36.5%       10 of 15       98.1%
4      3      8       56.0%       17 of 35       96.9%
4      4      10      46.1%       29 of 70       97.1%
=====  =====  ======  ==========  =============  =======

The analyzer size grows with the number of sub-analyzers. A scratch Yosys
run (generic synthesis mapped to the IHP SG13G2 slow library, outside the
make targets) gave the cell counts below for three memories of the default
cluster. ``make synth`` gives the figure for the whole instance.

======  ==============  =====  ==============  =====  ======
Memory  Spares (Rs/Cs)  Width  Sub-analyzers   Flops  Cells
======  ==============  =====  ==============  =====  ======
2       2 / 2           16     6               426    3,128
9       2 / 2           72     6               554    4,746
3       4 / 4           72     29              2,640  33,186
======  ==============  =====  ==============  =====  ======

Spare usability
---------------

Usability is evaluated at every verdict from the flags and records that are
held at that time. Spare column j (j < Cs) is usable unless the main-array
column flags mark it or a spare row that is not faulty has bit j among its
spare-column bits. Spare row i (i < Rs) is usable for sub-analyzer k when it
is not faulty and every bit in its record is an enabled held column or in
the column list of sub-analyzer k. Before the first spare-region run after
``rst_ni`` every spare row is usable.

Verdict
-------

At a verdict the sub-analyzers are checked in table order. Sub-analyzer k
fits when all of the following hold:

- failed is clear,
- every enabled held row and held column sits on a spare usable for k,
- nr is at most the number of usable spare rows for k that hold no held row,
- nc is at most the number of usable spare columns that hold no held column.

The first sub-analyzer that fits gives the solution and ``repairable`` is
set. The held lines keep their spare indices. The new rows, in list order,
take the usable spare rows without a held row in increasing index order, and
the new columns do the same with the spare columns. When no sub-analyzer
fits, ``repairable`` is 0 and every repair field is 0. A memory with no spare
rows and no spare columns is therefore repairable only when no data bit
failed. Row and column fields whose enable is 0 read 0, and so does every
field of a spare index at or above Rs or Cs.

The solution is final ``KZ_BIRA_VERDICT_LAT`` (9) cycles after the last read
of the run has passed the compare stage. A raw run stays busy for these
cycles, so it reports done only with a final solution and its
``run_cycles`` is 9 larger than for the same run without raw.

Solution
--------

The solution fields are listed below, bit 0 first. KZ_REPAIR shows them for
memory m in data bits 94:0.

=======  ==============  ======================================================
Bits     Field           Meaning
=======  ==============  ======================================================
0        valid           Set when a raw main-array run of the memory
                         completes, cleared when one starts
1        repairable      The last verdict found a fitting sub-analyzer
2        spares_tested   A complete spare-region run since ``rst_ni`` and since
                         the start of the last one. Always 1 for Rs = 0.
30:3     col_bit         Data bit of spare column j in bits 7j+9:7j+3
34:31    col_en          Spare column j in use, bit 31 for j = 0
90:35    row_addr        Row of spare row i in bits 14i+48:14i+35
94:91    row_en          Spare row i in use, bit 91 for i = 0
=======  ==============  ======================================================

``valid``, ``repairable`` and the repair fields are 0 after ``rst_ni``, and
so is ``spares_tested`` for Rs > 0. ``repairable`` and the repair fields change only at a
verdict. Soft repair and KZ_FUSE_PGM use a solution only while ``valid`` is
set.

Analyzer ports
--------------

``kz_bira`` has the parameters ``CFG`` (the memory's ``kz_mem_cfg_t``) and
``INDEX`` (its bit in the run mask). Its ports are listed below.

===========  ===  ==============  ================================================
Port         Dir  Type or width   Description
===========  ===  ==============  ================================================
clk_i        in   1               Clock
rst_ni       in   1               Reset, active low
ctl_i        in   kz_bira_ctl_t   Run events
segment_i    in   kz_repair_t     The memory's repair pins, sampled at start
fail_i       in   1               The read at the compare stage failed
syndrome_i   in   76              Failing bits of that read over W+Cs
row_i        in   14              Row of that read
sol_o        out  kz_bira_sol_t   Solution
===========  ===  ==============  ================================================

``fail_i``, ``syndrome_i`` and ``row_i`` come from the collar's compare
register (S8). The analyzer takes reads from the cycle after start up to
finish, and the last read of a run must come at least 2 cycles before
finish. Inside the block finish follows the last read by at least 4 cycles.

Not in this release
===================

The units and features below are not built. Their ports hold fixed values:
``prdata_o`` 0, ``pready_o`` 1, ``pslverr_o`` 1, ``irq_o`` 0, every OTP
output 0 and every repair pin 0. Memories are released as soon as ``rst_ni``
ends because no repair is loaded.

- APB3 register file and interrupt.
- Session planning under the power budget. Every run is one session with all
  memories in the mask.
- WS_EXTEST and WS_INTEST_RING data paths and the WBR clock mux.
- Repair registers, KZ_REPAIR, KZ_FUSE_PGM, KZ_FUSE_READ and power-up soft
  repair from the OTP.

The following rules are fixed for those parts:

- KZ_FUSE_PGM reads the repair registers through a separate shift path, so the
  repair pins of a memory change only on a parallel update. It is refused
  unless every memory whose repair would change is locked.
- Soft repair and KZ_FUSE_PGM are refused for a memory whose spare rows have
  not been tested by a spare-region run since ``rst_ni``. Every spare-region
  run reassigns that memory's spares and updates its verdict.
