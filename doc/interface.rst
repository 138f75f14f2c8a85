==========================================
Konstanz-MBIST Interface Specification
==========================================

.. sectnum::

Design
======

Konstanz-MBIST tests up to 16 external memories in parallel at one operation
per memory per clock. A memory is a single-port SRAM, a two-port SRAM, a
register file with up to four ports or a ROM. A microcoded sequencer issues one
broadcast operation per cycle. Each memory slot turns it into an address,
write data and expected data, applies it through the wrapper boundary register
and compares the read data locally. Failing reads return to a central
diagnosis unit, which counts them and turns them into ordered fail records for
the tester. A ROM is read in full and checked by a signature of its content.

Two ports control the engine. The IEEE 1500 wrapper serial port (WSP) runs on
``wrck_i`` and is the tester's path. The APB3 slave runs on ``clk_i`` and is
the firmware's path for power-on self-test. Every memory pin passes through
the block, so the memories sit outside it and the block is transparent to the
system logic whenever a memory is not under test.

This document describes the behaviour visible at the ports.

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
``rst_ni`` alone           Any run stops at once. CE and WE of every port
                           go inactive in the same instant and every memory
                           is locked. Counters, fail mask, record FIFO,
                           record sequence number, ownership, sticky
                           errors, ROM tested bits, ROM signatures and both
                           signature selections are cleared. The WIR and the KZ_SETUP
                           update stage keep their contents, but every
                           crossing is reset on both sides, so a record
                           prefetched into the WRCK domain before the reset
                           is discarded and no command is repeated.
                           Analyzer solutions and repair segments clear.
                           The memories return to function once the
                           power-up repair load has ended (section 20).
``wrstn_i`` alone          The WIR returns to WS_BYPASS and every WSP
                           register clears, including the KZ_SETUP update
                           stage. A run in progress continues and its
                           results stay readable. The status snapshot keeps
                           refreshing through the reset, so the first
                           capture after it shows the current state. No
                           command is produced by the reset. A command,
                           microcode write or selection whose update came
                           before the reset is delivered whole or not at
                           all. A record that was prefetched but not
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
ROM_SIG       KZ_DEFAULT_ROM_SIG    Expected signature per memory, used for ROMs
                                    (section 23.7)
============  ====================  ============================================

The ports are listed below. Types come from the package ``kz_pkg``. Arrays
indexed by memory have 16 entries, and memory 0 is the least significant.
Arrays indexed by memory and port have three entries per memory, for ports
1 to 3, and port 1 is the least significant within a memory.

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
sys_port_req_i     in   kz_sys_req_t [16][3]        System request of ports 1 to 3
sys_port_rdata_o   out  [16][3][72]                 System read data of ports 1 to 3
mem_port_req_o     out  kz_mem_port_req_t [16][3]   Memory pins of ports 1 to 3
mem_port_rdata_i   in   [16][3][76]                 Memory read data of ports 1 to 3
content_risk_o     out  1                           Memory content differs from its
                                                    original in a transparent test
                                                    pass (section 21.8)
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

Port 0 of every memory uses ``sys_req_i``, ``sys_rdata_o``, ``mem_req_o``
and ``mem_rdata_i``. Ports 1 to 3 use the bundles indexed by memory and
port, which have the same fields as those of port 0 except ``raw``
(``kz_mem_port_req_t``). ``raw`` and ``mem_repair_o`` exist on port 0 only
and act on every port of the memory. ``lock_o`` covers every port of its
memory. Every port of a memory has the memory's read latency and runs on
``clk_i`` whenever the block tests the memory, and the integration must
connect it that way.

Bits that a memory does not have are driven 0 on every output and ignored on
every input, and so are the inputs of a port that the memory does not have
and ``we``, ``wdata`` and ``wmask`` of the system request of a port that
cannot write. The outputs below are driven 0.

==================================  ===================================================
Case                                Outputs driven 0
==================================  ===================================================
Port that the memory does not have  Every field of ``mem_port_req_o``, and
                                    ``sys_port_rdata_o``
Port that cannot write              ``we``, ``wdata`` and ``wmask`` of its memory pins
Port that cannot read               Its system read data, also for port 0 of a
                                    register file
Memory without spare rows           ``spare_row`` of ports 1 to 3
ROM                                 ``spare_row`` and ``raw`` of port 0 and every bit
                                    of ``mem_repair_o``
==================================  ===================================================

Port 0 of a register file cannot read but keeps its read-data cells in the
boundary register (section 16.1), which capture ``mem_rdata_i``. The
integration must therefore tie ``mem_rdata_i`` of such a memory to 0.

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
rw_ports      0 to 2       Read-write ports
w_ports       0 to 2       Write-only ports
r_ports       0 to 3       Read-only ports
scramble      see below    Logical-to-physical address mapping
============  ===========  =================================================

A memory has one or two read-write ports and no other port, or no
read-write port, one or two write-only ports, at least one read-only port
and at most four ports in all, or exactly one read-only port and no other
port. The last kind is a ROM, which has no spare rows or columns (section
23). Every slot checks this rule at elaboration.
Ports are numbered from 0, read-write ports first, then write-only ports,
then read-only ports. The legal kinds are listed below.

=====  ========  ========  ========  ===========================================
Kind   rw_ports  w_ports   r_ports   Ports
=====  ========  ========  ========  ===========================================
1RW    1         0         0         0 read-write (single-port SRAM)
2RW    2         0         0         0 and 1 read-write (two-port SRAM)
1R1W   0         1         1         0 write, 1 read
1R2W   0         2         1         0 and 1 write, 2 read
2R1W   0         1         2         0 write, 1 and 2 read
2R2W   0         2         2         0 and 1 write, 2 and 3 read
3R1W   0         1         3         0 write, 1 to 3 read
ROM    0         0         1         0 read (section 23)
=====  ========  ========  ========  ===========================================

A memory with ``rw_ports`` 0 and at least one write-only port is called a
register file in this document.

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

======  =======  =====  ===  =======  ==  ==  ======  ========  =====
Memory  Words    Width  Mux  Latency  Rs  Cs  Weight  Scramble  Kind
======  =======  =====  ===  =======  ==  ==  ======  ========  =====
0       64       8      1    1        0   0   1       NONE      2R2W
1       16,384   32     16   2        2   2   4       FOLD      1RW
2       4,096    16     4    1        2   2   2       SWAP      1RW
3       1,024    72     4    2        4   4   3       SWAP      1RW
4       2,048    64     8    2        2   2   3       NONE      1RW
5       512      32     4    1        2   2   2       SWAP      2RW
6       256      16     2    1        0   0   1       NONE      2R1W
7       8,192    36     8    2        4   4   3       FOLD      1RW
8       128      24     2    1        2   2   1       FOLD      1RW
9       4,096    72     4    2        2   2   4       NONE      1RW
10      1,024    8      4    1        2   0   1       FOLD      1R1W
11      2,048    40     8    2        0   2   2       NONE      1R2W
12      512      64     4    2        4   4   3       SWAP      1RW
13      8,192    16     16   1        2   2   2       NONE      1RW
14      256      48     2    2        2   2   2       FOLD      3R1W
15      1,024    12     4    1        2   2   1       NONE      1RW
======  =======  =====  ===  =======  ==  ==  ======  ========  =====

Memory pins
-----------

Every port of a memory is synchronous. At a rising ``clk_i`` edge with CE
high, WE high writes the bits whose write enable is set and WE low reads. A
port that cannot write has no WE and always reads, and a port that cannot
read does nothing with WE low. Read data is valid ``read_latency`` cycles
after that edge on the read data of the same port. With ``spare_row`` high
the access goes to spare row ``addr[mux_log2 +: 2]`` at column select
``addr[mux_log2-1:0]``. With ``raw`` high the memory's repair is bypassed
and its spare columns appear as data bits W to W+Cs-1 on every port, so the
test width is W+Cs bits. With ``raw`` low the repair pins apply to every
port and only W bits are visible.

The ports of a memory act independently in one cycle, except that a write
through one port and any access through another port to the same word in
the same cycle leave the word and the read data undefined. Two-port macros
such as those of the IHP SG13G2 PDK have no conflict handling.

Modes
-----

Each memory is in one of the modes below at any time, and the mode applies
to every port of the memory at once.

==============  ==========================================  =====================================================
Mode            Condition                                   Behaviour
==============  ==========================================  =====================================================
Functional      not owned and not in reset                  The memory pins of every port equal its system
                                                            request bit for bit below W, spare_row and raw
                                                            low. The system read data of every port that
                                                            reads equals its memory read data for bits below
                                                            W and 0 above. lock_o low.
Locked          owned and not tested, or in reset           CE and WE of every port low, system requests
                                                            dropped, system read data zero, lock_o high.
Parallel test   owned and part of the running session       Pins of every port driven by the boundary
                                                            register with one new operation per cycle
                                                            (section 22). System side as locked.
==============  ==========================================  =====================================================

After a release, a memory turns functional once its last test operation has
been applied, which is at most 3 ``clk_i`` cycles after the release takes
effect. ``lock_o`` stays high until then.

The transition from functional to locked happens without any memory access,
so an owned memory never sees a write that the system did not request or the
test did not issue. In functional mode the memory pins stay transparent
whatever the serial port does, because functional mode is left only through
ownership, reset, or the external-test instructions WS_EXTEST and
WS_INTEST_RING. Their two modes are described in section External test.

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

Every data register except the boundary register uses one shared shift
stage. An update therefore acts on the bits last captured or shifted in any
of them, and the tester shifts the complete value of a register, after
selecting it, before each update. An update repeated without a scan in
between acts on the same bits again.

Instructions
------------

The WIR is 4 bits wide, captures ``0001`` and resets to WS_BYPASS. A new
instruction takes effect on its update. The codes are listed below.

====  ===============  ==========  =============================================
Code  Instruction      DR length   Data register
====  ===============  ==========  =============================================
0x0   WS_BYPASS        1           WBY, captures 0
0x1   WS_EXTEST        2,572       Boundary register (External test)
0x2   WS_INTEST_RING   2,572       Boundary register (External test)
0x3   KZ_SETUP         89          Setup (section 6), captures its update stage
0x4   KZ_RUN           3           Command code (section 7), captures 0
0x5   KZ_STATUS        744         Status snapshot (section 8)
0x6   KZ_DIAG          134         Valid bit and fail record (section 9)
0x7   KZ_UCODE         39          Microcode write (section 10.3), captures 0
0x8   KZ_REPAIR        197         Read view of a memory's repair (section 5.6)
0x9   KZ_FUSE_PGM      1           Fuse programming request, captures 0
0xA   KZ_FUSE_READ     197         Read view of an OTP word (section 5.6)
0xB   KZ_ROM_SIG       78          Signature of a selected ROM (section 23.5)
0xC+  unused           1           WBY
====  ===============  ==========  =============================================

The lengths follow from the packed types in ``kz_pkg`` (``KZ_SETUP_W``,
``KZ_RUN_DR_W``, ``KZ_STATUS_W``, ``KZ_DIAG_DR_W``, ``KZ_UCODE_DR_W``,
``KZ_VIEW_W``, ``KZ_ROM_SIG_DR_W``). The boundary register length is that of the default cluster
and follows from the memory geometry as given in section External test.

Updates that send a command
---------------------------

An update of KZ_RUN with a code from 1 to 6, an update of KZ_UCODE with the
write bit set and every WIR update with code 0x0, also while WS_BYPASS is
current, each send one command to the ``clk_i`` domain. Commands are
delivered in order, and each arrives in the ``clk_i`` domain within 7
``clk_i`` cycles of its UpdateWR edge. Two such updates must be at least 4
WRCK cycles apart. If they come closer, the later command can be lost. A
command carries the KZ_SETUP update stage as it was at its own UpdateWR
edge, so a KZ_SETUP update followed by KZ_RUN needs no extra wait.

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

Read views
----------

KZ_REPAIR and KZ_FUSE_READ share one read view (``kz_view_t``) of the repair
unit. The view is refreshed continuously from the ``clk_i`` domain in the
same way as the status snapshot, so a capture of either register loads the
view as it was no more than 8 WRCK cycles before the CaptureWR edge. Both
registers have the layout below, bit 0 first.

=======  =====  ==============================================================
Bits     Field  Meaning
=======  =====  ==============================================================
0        valid  The data belongs to the kind and index of this view
1        kind   0 repair of a memory (KZ_REPAIR), 1 OTP word (KZ_FUSE_READ)
9:2      index  Memory index for kind 0, OTP word address for kind 1
104:10   sol    Kind 0: analyzer solution of the memory (``kz_bira_sol_t``)
196:105  seg    Kind 0: repair segment of the memory (``kz_repair_t``)
=======  =====  ==============================================================

For kind 1 the OTP word is held in bits 41:10. The other data bits of kind 1
are described with the repair unit.

An update of KZ_REPAIR or KZ_FUSE_READ selects what the view shows. The
index is taken from bits 9:2 of the shifted value and the kind from the
instruction, whatever bits 0 and 1 hold. The selection reaches the
``clk_i`` domain within 7 ``clk_i`` cycles of the UpdateWR edge, and the
repair unit presents the new kind and index within 4 further cycles. A
capture taken at least 12 WRCK cycles after the selecting update therefore
shows the new kind and index. The tester compares kind and index with its
selection and captures again while they differ or while ``valid`` is 0,
which it can be for as long as the OTP word is being read. A capture that
follows no selecting update shows the last selection made by either
register.

An update of KZ_FUSE_PGM with bit 0 set sends one programming request to
the repair unit, which arrives within 7 ``clk_i`` cycles of the UpdateWR
edge. An update with bit 0 clear sends nothing. Selecting updates and
programming requests use their own crossing, separate from the commands, and
two of them must be at least 4 WRCK cycles apart. If they come closer, the
later one can be lost. A reset of either domain sends nothing, and the
selection held by the repair unit is kept through a wrapper reset.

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
56:30    stop_count    n for stop on nth fail (0 and 1 mean the first)
80:57    pause_cycles  Length of each retention pause in clk_i cycles
86:81    budget        Session power cap in weight units, 0 for
                       POWER_BUDGET (section Sessions)
87       transparent   Transparent, non-destructive run (section 21)
88       companions    The instruction RAM program has companion reads
                       (section 22.4)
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
4     soft repair  Copy the valid analyzer solutions into the repair
                   registers, or refuse (section 18)
5     clear        Clear every sticky error bit and ``content_lost``
6     reserved     No action
7     (bypass)     Sent by a WS_BYPASS update, acts as release. Shifted into
                   KZ_RUN it has no effect.
====  ===========  ==============================================================

A run is accepted when no run is busy, the repair path is not busy, the memory
mask is not zero, the algorithm exists and, for algorithm 6, neither ``raw``
nor ``spare_region`` is set (section 22.4), the memories are out of reset, the
WIR does not hold WS_EXTEST or WS_INTEST_RING and no memory is owned by an APB
run, and, for a transparent run, the checks of section 21.2 pass. On
acceptance every memory in the mask becomes owned and stays owned until a
release. Memories owned by an earlier run stay owned. A refused run changes
nothing but its error bit.

Status
======

The KZ_STATUS register (``kz_status_t``) is listed below, bit 0 first.

=========  ===============  ==================================================
Bits       Field            Meaning
=========  ===============  ==================================================
0          busy             A run is in progress
1          done             A run has ended since the last accepted start
2          go               done, no failing read or failing signature, not
                            aborted, not stopped
3          repairable       Some solution is valid, every valid solution
                            is repairable (section 17) and no ROM failed
                            its signature (section 23.4)
4          records_waiting  The record FIFO is not empty
5          frozen           Issue is held for diagnosis credit
6          stopped          The stop-on-nth condition ended the run
7          aborted          The run ended by abort, by a missing end or by a
                            program error
8          ready            The memories are out of reset
9          wbr_on_wrck      The boundary register is not clocked by clk_i
15:10      record_count     Records in the FIFO, 0 to 32
31:16      fail_mask        Memories with at least one counted fail, or with
                            a failing signature in a transparent run or a
                            ROM session
47:32      owned            Memories owned by a run
63:48      repairable_mask  Memories whose valid solution is repairable
79:64      solution_valid   Memories with a valid analyzer solution
96:80      errors           Sticky error bits (section 12)
104:97     snapshot         Snapshot refresh counter
143:105    stop_point       Context of the nth fail (kz_ctx_t, section 9)
175:144    frozen_cycles    Cycles with issue held for credit
207:176    pause_cycles     Cycles spent in retention pauses
239:208    run_cycles       Cycles of the last or current run
245:240    session          Session being run, or the last one of an ended run
252:246    session_count    Sessions planned for the run, 1 to 48
259:253    reserved         0
275:260    fuse             Repair path summary (``kz_fuse_status_t``,
                            section 18)
707:276    fail_count       27-bit saturating fail counter per memory,
                            memory 0 in bits 302:276
708        transparent      The current or last run is transparent
709        abort_pending    An abort waits for a restore point (section 21.7)
710        content_risk     Level of ``content_risk_o`` (section 21.8)
726:711    content_lost     Memories whose content a transparent run left
                            undefined, sticky (section 21.6)
742:727    rom_tested       ROMs that made their compare in the last
                            run with them in its mask (section 23.4)
743        rom_session      ``session`` is a ROM session (section 23.2)
=========  ===============  ==================================================

``run_cycles`` counts ``clk_i`` cycles from the cycle in which the RUN
command arrives in the ``clk_i`` domain up to and including the last busy
cycle. In record mode a run stays busy until the last record of the run has
entered the FIFO, so the tester drains while busy is high. Counters and flags of a run are cleared when the next run is accepted,
except ``rom_tested``, which section 23.4 describes.

Fail records
============

Format
------

A fail record (``kz_record_t``) describes one failing read of one memory. Its
fields are listed below, bit 0 first. In the KZ_DIAG register the record sits
in bits 133:1 above the valid bit.

=======  =========  ===========================================================
Bits     Field      Meaning
=======  =========  ===========================================================
15:0     seq        Sequence number, +1 per record, from 0 after rst_ni
19:16    mem        Memory index
25:20    session    Session index
27:26    bg         Background index: 0 solid, 1 checkerboard, 2 row, 3 column
32:28    elem       Program address of the element
35:33    op_idx     Position of the operation in the element, from 0
39:36    uop        Operation nibble as programmed (section 10.2), 0000 also
                    where it acts as R0
53:40    addr       Logical word address read (sections 10.4 and 22.6)
55:54    port       Port that made the failing read, 0 for a single-port
                    memory (section 22.6)
56       companion  1 for a companion read, 0 for the read of the operation
132:57   syndrome   Read data XOR expected data over the test width
=======  =========  ===========================================================

The stop point in the status has the layout of ``kz_ctx_t``: step in bits
13:0, direction (1 down) in bit 14, companion kind in bits 16:15, uop in bits
20:17, op_idx in bits 23:21, elem in bits 28:24, bg in bits 30:29, port pass
in bits 32:31 and session in bits 38:33. The companion kind is that of the
operation's companion field (0 none, 1 next, 2 same), whether or not the
memory issued the companion.

Order and loss
--------------

Records are written in the order in which their operations were issued, for
one operation in increasing memory index, and for one memory the read of the
operation before its companion. Every failing read of a memory in the run is
counted once and, in record mode, recorded once. None is lost or duplicated.
When the FIFO is full, issue freezes until the tester drains it, and then
resumes at exactly the next operation. The FIFO holds 32 records. Records of
an earlier run stay in the FIFO until they are drained or ``rst_ni`` is
asserted.

Fail counting
-------------

Each failing read, companions included, increments its memory's counter
once, whatever the number of failing bits. A counter saturates at 2^27-1
and sets error bit KZ_ERR_SATURATED. A read fails when any of the W+Cs
compared bits (W bits with ``raw`` low) differs from the expected value.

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
6    March C-     March C- with companion reads (section 22.5)                      10n
     companions
===  ===========  ================================================================  ======

W1E writes 1 to the even byte lanes only, W0O writes 0 to the odd lanes only,
and R10 expects 1 in the even lanes and 0 in the odd lanes. Issue counts are
for one background and one session, and each loop pass repeats them.
Algorithms 7 to 15 do not exist.

Instruction format
------------------

An instruction (``kz_insn_t``) is 32 bits wide. Bits 31:30 give the kind: 0
element, 1 pause, 2 loop, 3 end. For an element, bits 29:28 give the
direction (0 up, 1 down, 2 any), bits 27:25 the operation count (1 to 6),
bit 24 the restore mark (section 21.3) and bits 23:0 six operation nibbles,
the first in bits 3:0. The restore mark is ignored in the instruction RAM,
whose programs never run transparently. Each instruction also has a companion
word (section 22.3), which is held apart from the 32 bits. A loop carries its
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
1011    write 0 to all lanes, as 1000
1111    write 1 to all lanes, as 1100
======  =============================================

A pause holds issue for ``pause_cycles`` cycles. A loop jumps to its label
with the next background of ``bg_set`` (in increasing bit order) while one
remains, and otherwise falls through. The first background is the lowest set
bit of ``bg_set``, or solid when ``bg_set`` is zero. A program that reaches
the end of the 32 entries without an end instruction ends the run with
``aborted`` set and error bit KZ_ERR_NO_END.

Microcode load
--------------

The KZ_UCODE register (``kz_ucode_dr_t``) is listed below, bit 0 first.

=====  =========  ==============================================================
Bits   Field      Meaning
=====  =========  ==============================================================
0      write      Write the entry on the update
1      companion  0 writes the instruction, 1 writes the companion word
6:2    addr       Entry address, 0 to 31
38:7   data       Instruction, or the companion word in bits 30:7
=====  =========  ==============================================================

An update with ``write`` set and ``companion`` 0 writes the instruction of
the entry and clears its companion word. An update with ``write`` and
``companion`` set writes the companion word of the entry from bits 30:7 and
leaves the instruction unchanged, and bits 38:31 are ignored. Either write
is taken while no run is busy and is refused with KZ_ERR_UCODE_BUSY
otherwise. Both kinds are microcode writes in the rest of this document.
The instruction RAM and the companion RAM keep their contents through
``rst_ni``.

Operation order and addressing
------------------------------

Within an element the step k runs from 0 to n-1, and all operations of the
element are applied at step k before step k+1 begins. A memory's visited
depth D_i is its word count in a main-array run. In a spare-region run it is
``2^ceil(log2(Rs)) * mux``, and a memory with no spare rows is idle and
counts as one word toward n, a ROM as its column mux. A memory takes part at
step k only when k < D_i. In a spare-region run it also needs a spare index
below Rs. Otherwise CE stays low at that step.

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
are collected from the memories one per cycle in record order. The queue depth
is 16 operations. An operation that has a read or a companion field of kind
next or same (section 22.6) takes credit. When the pending queue and the
operations in flight that take credit reach the queue depth, no further
operation that takes credit is issued until the queue drains, so the march
freezes instead of dropping fails. An abort discards the pending queue,
because those fails are already counted, and the run ends within 40 cycles of
the command's arrival in the ``clk_i`` domain. Records that reach the FIFO
after an abort form a prefix of the run's fail list in record order.

Errors
======

Each error sets a sticky bit of the ``errors`` field. The clear command
clears them all. A refused run sets the bit of every check that it failed.
The bits are listed below.

===  =======================  ==============================================
Bit  Name                     Cause and action
===  =======================  ==============================================
0    KZ_ERR_START_BUSY        Run while busy or while the repair path is
                              busy, or an APB start in the same cycle as
                              a WSP start, refused
1    KZ_ERR_START_MASK        Run with an empty mask, refused
2    KZ_ERR_START_ALG         Run with algorithm 7 to 15, or with algorithm
                              6 and ``raw`` or ``spare_region`` set, refused
3    KZ_ERR_START_NOT_READY   Run while in reset, with WS_EXTEST or
                              WS_INTEST_RING current, or before the boundary
                              register is back on clk_i, refused
4    KZ_ERR_UCODE_BUSY        Microcode write while busy, refused
5    KZ_ERR_NO_END            Program without end, run aborted
6    KZ_ERR_SERIAL_ABORT      WS_EXTEST or WS_INTEST_RING loaded while busy,
                              run aborted, memories stay owned
7    KZ_ERR_SATURATED         A fail counter saturated
8    KZ_ERR_FUSE_REFUSED      KZ_FUSE_PGM refused (section 19)
9    KZ_ERR_FUSE_VERIFY       Read-back mismatch during a burn
10   KZ_ERR_OTP_CRC           Committed OTP slot with a bad header or CRC
11   KZ_ERR_OTP_NONE          Committed OTP slots exist but none is good
12   KZ_ERR_REPAIR_REFUSED    Soft repair refused (section 18)
13   KZ_ERR_CMD_REFUSED       Start or release from the port that does not
                              own the memories, or a CTRL write with more
                              than one command bit, refused
14   KZ_ERR_START_TRANSP      Transparent run with a setup that cannot run
                              transparently (section 21.2), refused
15   KZ_ERR_RING_CONFLICT     Ring access with a port conflict, not
                              performed (section 16.3)
16   KZ_ERR_PROGRAM           Program error, run aborted (section 22.4)
===  =======================  ==============================================

Meeting requests
================

The outcome where two requests meet on one resource is listed below. A
start, release, abort, clear or soft repair has the same effect from either
port unless a row names the port. A WSP command meets other requests in the
cycle in which it arrives in the ``clk_i`` domain, and a KZ_FUSE_PGM request
or view selection in the cycle in which it reaches the repair unit. An APB
command or microcode write meets them in the first access cycle of its
transfer (section APB3 registers), and a row that names a cycle of an APB
request means that cycle. An APB request that is refused ends its transfer
with PSLVERR. An APB read meets other requests in its first access cycle,
whose register value it returns (section APB3 registers), and the rows of
APB reads below follow from that.

================================================  ==================================================
Case                                              Outcome
================================================  ==================================================
Start while a run is busy                         Refused, KZ_ERR_START_BUSY
Start while the repair path is busy               Refused, KZ_ERR_START_BUSY
WSP start taken in the cycle before the first     The APB start is refused with KZ_ERR_START_BUSY
access cycle of an APB start                      and KZ_ERR_CMD_REFUSED
WSP start in the first access cycle of an APB     The APB start is refused with KZ_ERR_START_BUSY,
start                                             the WSP start is decided by its own checks
WSP start in the cycle after the first access     The WSP start is refused with KZ_ERR_START_BUSY
cycle of an APB start that is taken               and KZ_ERR_CMD_REFUSED
APB start while memories are owned by a WSP run   Refused, KZ_ERR_CMD_REFUSED
WSP start while memories are owned by an APB run  Refused, KZ_ERR_CMD_REFUSED
Abort while idle                                  No effect
Abort in the test pass of a transparent run       Deferred to the next restore mark, with
                                                  ``abort_pending`` set (section 21.7)
WS_EXTEST or WS_INTEST_RING update while an       The run ends at once, ``content_lost`` is set for
abort is pending                                  the session (section 21.7)
Clear in the cycle in which a failing signature   The ``content_lost`` bit stays set
sets ``content_lost``
Abort in the cycle in which a start is taken      No effect, the run goes on
Abort of a run started by the other port          The run is aborted
Release while busy, from the owning port          Applied when the run ends
CTRL.release while a WSP run owns memories        Refused, KZ_ERR_CMD_REFUSED
KZ_RUN release while an APB run owns memories     No effect, KZ_ERR_CMD_REFUSED
WS_BYPASS update while an APB run owns memories   No effect
Release while no memory is owned                  No effect
CTRL write with more than one command bit         Refused, KZ_ERR_CMD_REFUSED, no command acts and
                                                  CTRL keeps its value
KZ_SETUP update or SETUP write while busy         Affects the next run only
Microcode write from either port while busy       Refused, KZ_ERR_UCODE_BUSY
Companion word write from either port while busy  Refused, KZ_ERR_UCODE_BUSY, the companion word
                                                  is unchanged
WSP microcode write in the first access cycle of  The WSP write is taken, the APB write is refused
an APB microcode write                            with KZ_ERR_UCODE_BUSY
Microcode write and a start in the same cycle     The write is taken and the run uses it
Clear from both ports in the same cycle           Every error bit is cleared once, and a bit set
                                                  in the same cycle stays set
Soft repair from either port                      Passed to the repair path, which decides
KZ_RUN soft repair in the cycle before the first  The APB start is refused with KZ_ERR_START_BUSY
access cycle of an APB start                      when the soft repair is applied, and is decided
                                                  by its own checks otherwise
KZ_RUN soft repair in the first access cycle of   The soft repair is decided as if no run were
an APB start that is taken                        started. If it is applied, no segment changes,
                                                  and KZ_ERR_REPAIR_REFUSED is set when a segment
                                                  would have changed
KZ_RUN soft repair after the first access cycle   Refused with KZ_ERR_REPAIR_REFUSED while the run
of an APB start that is taken                     is busy
KZ_FUSE_PGM request in the cycle before the       The APB start is refused with KZ_ERR_START_BUSY,
first access cycle of an APB start, or during a   the repair unit decides the burn
burn
KZ_FUSE_PGM request in the first access cycle of  The APB start is decided by its own checks. If it
an APB start, or later during the run it starts   is taken, the burn is refused with
                                                  KZ_ERR_FUSE_REFUSED
KZ_FUSE_READ or KZ_REPAIR selection in or next    No interaction, the APB start is decided by its
to the first access cycle of an APB start         own checks and the view is read
IRQ_STATUS clear in the cycle of a new event      The bit stays set
KZ_STATUS capture or APB read during a run        Allowed, never delays issue
WSP start taken in the setup cycle of an APB      The read shows the accepted run. STATUS reads
read                                              busy 1, done 0 and go 0
WSP start taken in the first or second access     The read shows the state before the start
cycle of an APB read
WSP abort in the setup, first or second access    The read shows ``abort_pending`` set by a
cycle of an APB read of STATUS                    deferred abort, and the end of the run (``busy``
                                                  0, ``aborted`` 1), each only when that change is
                                                  made at the edge that ends the setup cycle or
                                                  earlier
Counter increment in the setup, first or second   The read returns the count of its first access
access cycle of an APB read of FAIL_COUNT,        cycle. It includes an increment made at the edge
FROZEN_CYCLES, PAUSE_CYCLES or RUN_CYCLES         that ends the setup cycle, and not one made at
                                                  the edge that ends the first access cycle
Status change in the setup, first or second       Each field reads its value of the first access
access cycle of an APB read of STATUS, ERRORS,    cycle. A change made at the edge that ends the
FAIL_MASK, REPAIRABLE, SOFT_REPAIR, OWNED,        setup cycle shows, and one made at the edge that
CONTENT_LOST, REPAIR, ROM_SIG_SEL or ROM_SIG      ends the first access cycle does not
WSP clear taken in the setup cycle of an APB      The read shows every bit cleared, except a bit
read of ERRORS                                    set in the same cycle
WSP clear taken in the first or second access     The read shows the bits as before the clear
cycle of an APB read of ERRORS
IRQ event in the setup cycle of an APB read of    The read shows the bit set. An event sets its bit
IRQ_STATUS                                        at the edge that ends its cycle, the edge at
                                                  which ``irq_o`` rises when the bit is enabled
IRQ event in the first or second access cycle of  The read shows the bit as before the event. A
an APB read of IRQ_STATUS                         bit reads 1 exactly when it is set in the first
                                                  access cycle, which for an enabled bit is when
                                                  ``irq_o`` is high in that cycle
KZ_DIAG drain during a run                        Allowed, the freeze lifts as records leave
Operation with a companion field while the        Held by the credit rule (section 11) like a read,
record FIFO is full                               also a write. No fail is lost, and issue resumes
                                                  at that operation
WS_EXTEST or WS_INTEST_RING update while busy     Run aborted, KZ_ERR_SERIAL_ABORT
WS_EXTEST or WS_INTEST_RING update in a session   As in session 0: the run is aborted at once with
of port pass 1 or 2                               KZ_ERR_SERIAL_ABORT and no later session starts.
                                                  In a transparent test pass ``content_lost`` is
                                                  set for the session (section 21.7)
Abort from either port in a session of port pass  As in session 0: issue stops and no later
1 or 2                                            session starts, deferred to the next restore mark
                                                  in a transparent test pass
Abort in the gap between two sessions             Let P be the cycle in which the last operation
                                                  of session s drives the memory pins. An abort
                                                  that arrives in cycle P-5 to P lets every
                                                  operation of session s reach the pins and no
                                                  operation of session s+1. The run ends as after
                                                  any abort: ``busy`` 0, ``done`` 1, ``aborted``
                                                  1, ``go`` 0, counts and fail mask of the
                                                  operations issued kept, ``stop_point``
                                                  unchanged, no further CE and the memories owned
                                                  until a release. ``session`` reads s for an
                                                  arrival in P-5 to P-3 and s+1 for one in P-2 to
                                                  P (section 14.2). In a transparent run session
                                                  s gives its verdict, except for an arrival in
                                                  P-5
Abort in the cycle in which session s+1 issues    An abort in session s+1. That cycle is P+1, and
its first operation                               that operation drives the pins in cycle P+6. An
                                                  abort that arrives in cycle c from P+1 on lets
                                                  the operations of session s+1 up to pin cycle
                                                  c+5 through, and ``session`` reads s+1
``rst_ni`` in a session of port pass 1 or 2       As in session 0 (section 2): the run stops at
                                                  once, CE and WE of every port go inactive and
                                                  every memory is locked
``wrstn_i`` in a session of port pass 1 or 2      The run goes on through its remaining sessions
Ring access with a port conflict (section 16.3)   Not performed, every CE of that memory low,
                                                  KZ_ERR_RING_CONFLICT. The accesses of the other
                                                  memories are made
WS_EXTEST update right after a RUN update         Refused with KZ_ERR_START_NOT_READY, or
                                                  started and aborted with KZ_ERR_SERIAL_ABORT
Two command updates closer than 4 WRCK cycles     Not allowed, the later command can be lost
RUN update less than 8 WRCK cycles after the      Refused with KZ_ERR_START_NOT_READY, or
WIR update that leaves WS_EXTEST or               accepted
WS_INTEST_RING
KZ_REPAIR or KZ_FUSE_READ update while busy       Allowed, the view changes, the run goes on
KZ_FUSE_PGM update while busy                     Sent, the repair unit decides
``rst_ni`` during a KZ_DIAG shift                 Capture afterwards returns valid 0
``wrstn_i`` during a KZ_DIAG shift                The record is offered again
``rst_ni`` during an APB transfer                 No lasting effect. PSLVERR and PRDATA 0, unless
                                                  the reset comes in the second access cycle,
                                                  which gives the response registered at the end
                                                  of the first access cycle, for a read the
                                                  register value of that cycle
APB transfer with its setup phase sampled at the  PSLVERR and PRDATA 0, no effect
second rising edge after ``rst_ni`` rises or
earlier
APB read with its setup phase sampled at the      Taken. The read shows the state after the reset
third rising edge after ``rst_ni`` rises          (section 2) that its register has in the first
                                                  access cycle
``wrstn_i`` during an APB transfer                No effect. The transfer ends as without the
                                                  reset, and a read shows the register value of
                                                  its first access cycle
Stop, abort, WS_EXTEST or WS_INTEST_RING update,  As listed in sections 23.4 and 23.6
``rst_ni``, ``wrstn_i`` or KZ_FUSE_PGM request
in a ROM session
KZ_ROM_SIG capture less than 8 WRCK cycles after  Can show the signature of the earlier run with
a start with the selected ROM in its mask         ``valid`` 1. A later capture shows ``valid`` 0
arrives                                           until the ROM's compare
KZ_ROM_SIG capture less than 12 WRCK cycles       Can show the earlier selection, with its own
after a selecting update                          ``index``
KZ_ROM_SIG update or ROM_SIG_SEL write while      Allowed, the selection changes and the run goes
busy                                              on. Neither changes the other port's selection
KZ_ROM_SIG update and another selecting update    Not allowed, the later one can be lost
or a KZ_FUSE_PGM request closer than 4 WRCK
cycles
================================================  ==================================================

Sessions
========

Planning
--------

A run is split into sessions so that the memories exercised together stay
within the power budget, and so that every port of a multi-port memory is
tested in a port pass of its own (section 22.2). The cap of a run is the
instance parameter POWER_BUDGET when the setup field ``budget`` is 0, and
otherwise the smaller of ``budget`` and POWER_BUDGET.

A session holds one port pass. Pass 0 of the memories of the mask is planned
first, then pass 1 of every memory of the mask that has one, then pass 2.
ROMs take part in no port pass and are planned after pass 2 in ROM sessions
of their own (section 23.2). Within a pass the memories are taken in increasing index order. A memory
joins the current session when that session is empty or when the summed
weight of its memories, the new one included, stays at or below the cap.
Otherwise the current session is closed and the memory opens the next one.
The last session of a pass is closed at the end of the pass, so a session
never holds two passes. A memory heavier than the cap runs alone. Sessions
are numbered from 0 in the order in which they run, and a run has at most 48
of them.

In a run with companions (section 22.4), every memory that takes companions
counts twice its weight in every pass, because a companion is a second
access in the cycle. The plan depends only on the mask, the weights, the
port counts, the companions of the run and the cap, so it is the same in
spare-region runs, where a memory without spare rows idles through its
session.

KZ_DEFAULT_BUDGET is 40. The summed weight of the default cluster is 35, or
44 with companions. A run of all 16 default memories with the default cap is
therefore three sessions: pass 0 of all 16 memories, then pass 1 of memories
0, 5, 6, 11 and 14, then pass 2 of memory 14. With companions pass 0 is split
after memory 13, which gives four sessions. The plan of the default cluster
with all 16 memories and ``budget`` 8 is given below as an example, without
and with companions.

=======  ====  =================  ======  ====  =================  ======
\        Without companions               With companions
-------  -------------------------------  -------------------------------
Session  Pass  Memories           Weight  Pass  Memories           Weight
=======  ====  =================  ======  ====  =================  ======
0        0     0 to 2             7       0     0 to 2             8
1        0     3 to 5             8       0     3 and 4            6
2        0     6 to 8             5       0     5 and 6            6
3        0     9 to 11            7       0     7 to 9             8
4        0     12 to 15           8       0     10 and 11          6
5        1     0, 5, 6, 11, 14    8       0     12 and 13          5
6        2     14                 2       0     14 and 15          5
7        -     -                  -       1     0, 5 and 6         8
8        -     -                  -       1     11 and 14          8
9        -     -                  -       2     14                 4
=======  ====  =================  ======  ====  =================  ======

Execution
---------

Each session runs the whole program over its own largest visited depth and
uses the setup of the run. Only the memories of the current session are
exercised, through the ports of the session's pass (section 22.2). The other
memories of the run are owned and locked from the acceptance of the run, and
they stay owned until a release. The next session is planned while the current
one runs, and it starts without waiting for the fails of the current session
to be recorded.

With no freeze and no pause, the first operation of session s+1 is issued
exactly 6 cycles after the last operation of session s, leaving 5 cycles
without issue. This holds for every program that begins with an element, and
the built-in algorithms all do. The run ends after the last session, and
``run_cycles``, ``done`` and ``go`` describe the whole run.

An operation drives the memory pins 5 cycles after the cycle in which it is
issued. Outside the test pass of a transparent run, an abort stops issue
from the cycle after the one in which it arrives (section 13), so an
operation issued in that cycle or earlier still reaches the pins and no later
one does. Session s+1 starts 3 cycles after the last operation of session s
is issued, and the status names session s+1 from then on, also when an abort
ends the run before session s+1 has issued an operation.

The ``session`` field of a fail record, of the stop point and of the status
gives the session in which the operation was issued. ``session_count``
gives the number of sessions planned for the run. Planning takes 2 cycles
per session from the acceptance of the run, so a read in the first cycles of
a run can return a lower count.

Across sessions
---------------

Counters, the fail mask and the cycle counters cover the whole run and are
cleared only when a run is accepted. Records of all sessions follow the
order of section 9.2, in which every operation of session s comes before
every operation of session s+1.

- Stop-on-nth numbers the fails of the whole run. Once the nth fail is seen,
  issue stops and no later session starts. The nth fail can be seen after
  the next session has started, and the 16-operation bound of section 9.3
  still holds.
- An abort or a program error stops issue in the current session, and no
  later session starts. An abort that arrives after the last operation of
  session s is issued and before the first operation of session s+1 is
  issued ends the run without any operation of session s+1.
- A full record FIFO freezes issue in whichever session is running, and a
  freeze can hold the first read of a session.
- The redundancy analyzers see one start when the run is accepted and one
  finish after the last operation of the last session. Each memory is
  analysed over the operations of its own sessions, one per port pass.
- A release during a run of several sessions is applied when the run ends.

APB3 registers
==============

Transfers
---------

The APB3 slave gives firmware the same engine as the WSP. It runs on
``clk_i`` and adds exactly one wait state to every transfer. Every register
is a 32-bit word, and ``paddr_i[1:0]`` must be 0. A transfer has one setup
phase and an access phase of two cycles, as listed below. PREADY is low in
the first access cycle and high in every other cycle. PREADY, PSLVERR and
PRDATA are driven straight from flops.

=============  ======  =========================================================
Cycle          PREADY  Slave action
=============  ======  =========================================================
Setup          high    Address, direction and write data are sampled at the
                       rising edge that ends the cycle
First access   low     A write acts at the rising edge that ends the cycle,
                       and the response, with PRDATA of a read, is
                       registered at the same edge
Second access  high    PSLVERR and PRDATA hold the response, and the transfer
                       ends at the rising edge that ends the cycle
=============  ======  =========================================================

Register stores, CTRL commands and microcode writes all act at the end of
the first access cycle. A command or microcode write reaches the scheduler
in that cycle, and the scheduler takes or refuses it in the same cycle
(section Meeting requests). PSLVERR in the second access cycle reports this
decision, and a transfer that ends with PSLVERR low has been taken.

PRDATA of a read holds the value that its register has in the first access
cycle. That value includes every change made at the rising edge that ends
the setup cycle or at an earlier edge, and no change made at the rising
edge that ends the first access cycle or at a later edge. A read that
follows a write shows its effect, and section Meeting requests gives the
outcome of a read that meets another request or an event.

PSLVERR is high in the second access cycle of a transfer in any of the cases
below, and PRDATA is 0 then:

- The address is not in the register map or ``paddr_i[1:0]`` is not 0.
- A write goes to a read-only register.
- The write is refused (CTRL, UCODE and UCODE_COMP below).

A refused write changes nothing except the error bits that report its
refusal, and a refused CTRL write stores neither ``mem_mask`` nor ``alg``.
PSLVERR is low in every other cycle. PRDATA is 0 in every cycle other than
the second access cycle of a read, the first access cycle included.

Reserved bits read 0 and ignore writes. The microcode windows UCODE and
UCODE_COMP are write-only and read 0 without an error.

While ``rst_ni`` is asserted and until its release has passed the internal
synchronizer, no transfer is accepted. Transfers keep their wait state, and
each one ends with PSLVERR high and PRDATA 0 and has no effect. The first
transfer that is accepted is one whose setup phase is sampled at the third
rising ``clk_i`` edge after ``rst_ni`` rises or later. Its write acts at the
fourth edge, its read takes the register value of the cycle that ends at the
fourth edge, and it ends at the fifth. A transfer whose setup phase is
sampled at the second edge or earlier ends at the fourth edge or earlier
with PSLVERR high.

A transfer during which ``rst_ni`` is asserted has no lasting effect,
because the reset clears whatever its write changed and drops a microcode
write before it reaches the instruction RAM. It ends with PSLVERR high and
PRDATA 0, unless the reset is asserted in its second access cycle. Such a
transfer ends with the response registered at the end of its first access
cycle, before the reset, and a read with the register value of that cycle.
The registers below return to their reset values with ``rst_ni``.

Register map
------------

The registers are listed below. RO registers refuse writes, and W1C bits are
cleared by writing 1.

=============  ==============  ======  ===========  ================================================
Offset         Register        Access  Reset        Content
=============  ==============  ======  ===========  ================================================
0x000          ID              RO      0x4B5A_0103  Block identification
0x004          CTRL            RW      0            Memory mask, algorithm and commands
0x008          SETUP           RW      0            Run options
0x00C          PAUSE           RW      0            ``pause_cycles`` in bits 23:0
0x010          STATUS          RO                   Run state (below)
0x014          ERRORS          RO      0            ``errors`` in bits 16:0 (section 12)
0x018          FAIL_MASK       RO      0            ``fail_mask`` in bits 15:0, ``rom_tested`` in
                                                    bits 31:16
0x01C          REPAIRABLE      RO      0            ``repairable_mask`` in bits 15:0
0x020          IRQ_STATUS      W1C     0            Interrupt events (below)
0x024          IRQ_ENABLE      RW      0            Interrupt enables, same bits as IRQ_STATUS
0x028          FROZEN_CYCLES   RO      0            ``frozen_cycles``
0x02C          PAUSE_CYCLES    RO      0            ``pause_cycles`` of the status
0x030          RUN_CYCLES      RO      0            ``run_cycles``
0x034          SOFT_REPAIR     RO                   ``solution_valid`` in bits 15:0, ``fuse`` in
                                                    bits 31:16
0x038          STOP_COUNT      RW      0            ``stop_count`` in bits 26:0
0x03C          OWNED           RO      0            ``owned`` in bits 15:0, bit 16 set when the
                                                    owner is an APB run
0x040          CONTENT_LOST    RO      0            ``content_lost`` in bits 15:0
0x044          ROM_SIG_SEL     RW      0            Selection of the signature readout
                                                    (section 23.5)
0x048 + 4*i    ROM_SIG[i]      RO      0            Signature word i of the selected memory, 0 to 2
                                                    (section 23.5)
0x100 + 4*m    FAIL_COUNT[m]   RO      0            ``fail_count`` of memory m in bits 26:0
0x200 + 4*i    UCODE[i]        WO      0            Microcode entry i, 0 to 31
0x280 + 4*i    UCODE_COMP[i]   WO      0            Companion word of microcode entry i in bits
                                                    23:0
0x300 + 16*m   REPAIR[m]       RO      0            Four words of analyzer solution of memory m
=============  ==============  ======  ===========  ================================================

Every other address is unmapped. Status values are the same as those of
KZ_STATUS (section 8) and are read live, not from the snapshot.

The ID register holds the block code 0x4B5A (``KZ``) in bits 31:16, the
major version in bits 15:8 and the minor version in bits 7:0. This document
describes version 1.3, which adds ROM testing (section 23) to version 1.2.
Version 1.2 added multi-port memories (section 22) to 1.1, and version 1.1
added transparent runs (section 21) to 1.0.

Control
-------

The CTRL fields are listed below. The command bits read 0.

=====  ===========  ============================================================
Bits   Field        Meaning
=====  ===========  ============================================================
15:0   mem_mask     Memories of a run started by this write
19:16  alg          Algorithm of a run started by this write
24     start        Start a run
25     abort        Stop issue and end the run
26     release      Return every owned memory to function, after the run if busy
27     clear        Clear every sticky error bit
28     soft_repair  Send a soft-repair command to the repair path
=====  ===========  ============================================================

A CTRL write with none of bits 28:24 set only stores ``mem_mask`` and
``alg``. A write with more than one of them set is refused with
KZ_ERR_CMD_REFUSED. A start takes ``mem_mask`` and ``alg`` from the same
write and the other setup fields from SETUP, PAUSE and STOP_COUNT. An APB run
always has ``record_en`` 0, because nothing drains records in the field.

A start is refused for the reasons of section 7 and also when a WSP start
arrives in the same cycle (KZ_ERR_START_BUSY) or when memories are owned by
a WSP run (KZ_ERR_CMD_REFUSED). A refused start sets the bit of every check
that it failed. A release is refused with KZ_ERR_CMD_REFUSED while a WSP run
owns memories, and with no memory owned it has no effect. A soft repair is
never refused by the APB slave, and the repair path reports its own refusal
with KZ_ERR_REPAIR_REFUSED after the transfer has ended.

The SETUP fields are listed below. They take the meaning of the KZ_SETUP
fields with the same names (section 6), and ``budget`` is described in the
section Sessions.

=====  ============  ===========================================================
Bits   Field         Meaning
=====  ============  ===========================================================
3:0    bg_set        Data backgrounds
4      order         0 fast column, 1 fast row
5      raw           Repair bypassed, spare columns tested
6      spare_region  Visit the spare rows instead of the main array
7      transparent   Transparent, non-destructive run (section 21)
9:8    stop_mode     0 none, 1 stop on first fail, 2 stop on nth fail
10     companions    The instruction RAM program has companion reads
21:16  budget        Session power cap, 0 for POWER_BUDGET
=====  ============  ===========================================================

A write to UCODE[i] stores the instruction in entry i of the instruction RAM
and clears the companion word of entry i. A write to UCODE_COMP[i] stores
``pwdata_i[23:0]`` as the companion word of entry i (section 22.3), and bits
31:24 are ignored. Either write is taken when no run is busy and no WSP
microcode write arrives in the same cycle. Otherwise it is refused with
KZ_ERR_UCODE_BUSY.

Ownership
---------

The port that starts a run owns its memories until a release from the same
port. Memories owned by an earlier run of the same port stay owned, and a
start from the other port is refused while any memory is owned. A run
started through APB is released only by CTRL.release, and neither a KZ_RUN
release nor a WS_BYPASS update releases it. A run started through the WSP is
released only through the WSP. While a memory is owned, ``lock_o`` of that
memory is high and its system requests are dropped (section 4.3).

Status
------

The STATUS fields are listed below.

=====  ================  ========================================================
Bits   Field             Meaning
=====  ================  ========================================================
15:0   status[15:0]      Bits 15:0 of KZ_STATUS, from ``busy`` to ``record_count``
21:16  session           Session being run, or the last one of an ended run
28:22  session_count     Sessions planned for the run
29     transparent       ``transparent`` of KZ_STATUS
30     abort_pending     ``abort_pending`` of KZ_STATUS
31     content_risk      ``content_risk`` of KZ_STATUS
=====  ================  ========================================================

Each of the four REPAIR[m] words holds part of the analyzer solution of
memory m (``kz_bira_sol_t``), as listed below.

=======  =====  ===================================================
Offset   Bits   Field
=======  =====  ===================================================
+0x0     0      valid
+0x0     1      repairable
+0x0     2      spares_tested
+0x0     7:4    repair.row_en
+0x0     11:8   repair.col_en
+0x4     13:0   repair.row_addr[0]
+0x4     29:16  repair.row_addr[1]
+0x8     13:0   repair.row_addr[2]
+0x8     29:16  repair.row_addr[3]
+0xC     6:0    repair.col_bit[0]
+0xC     14:8   repair.col_bit[1]
+0xC     22:16  repair.col_bit[2]
+0xC     30:24  repair.col_bit[3]
=======  =====  ===================================================

Interrupt
---------

``irq_o`` is a level. It is high while any bit of IRQ_STATUS is set whose
bit in IRQ_ENABLE is set. It is driven from a flop that changes at the same
clock edge as the register bit that causes the change. An event sets its
IRQ_STATUS bit whatever the enable, and a write of 1 clears the bit unless
an event sets it in the same cycle. The IRQ_STATUS bits are listed below.

===  =====  =========================================================
Bit  Name   Set when
===  =====  =========================================================
0    done   A run of either port ends
1    error  An error bit is set, including one that was already set
===  =====  =========================================================

External test
=============

Boundary register
-----------------

Every memory pin passes through one cell of the wrapper boundary register
(WBR). The segments of the 16 memories form a single chain from WSI through
memory 15 down to memory 0 and on to WSO, so bit 0 of memory 0 leaves first.
The chain is the data register of WS_EXTEST and WS_INTEST_RING only. In every
other instruction its cells are neither shifted nor captured and WSO does not
see them.

A memory with D address bits (``depth_log2``) and a test width of T = W + Cs
bits has a port 0 part of 4 + D + 3T cells, whatever its kind. The cells of
port 0 are listed below, bit 0 nearest to WSO. Input cells drive the memory,
output cells take its read data.

=====================  ====  ======  ==========================================
Segment bits           Kind  Pin     Description
=====================  ====  ======  ==========================================
0                      in    ce      Chip enable
1                      in    we      Write enable
D+1:2                  in    addr    Address bits 0 to D-1
D+T+1:D+2              in    wdata   Write data bits 0 to T-1
D+2T+1:D+T+2           in    wmask   Bit write enables 0 to T-1
D+2T+2                 in    spare   ``spare_row``
D+2T+3                 in    raw     ``raw``
D+3T+3:D+2T+4          out   rdata   Read data bits 0 to T-1
=====================  ====  ======  ==========================================

The cells of ports 1 to 3 follow those of port 0 in the same segment, in
increasing port order. Each port has the cells below, in the order of
port 0 without ``raw`` and with only the pins that the port has. Every
field follows the previous one without a gap, least significant bit first.

======  =====  ============================  ====================================
Field   Cells  Present                       Pin
======  =====  ============================  ====================================
ce      1      Always                        Chip enable
we      1      The port can write            Write enable
addr    D      Always                        Address bits 0 to D-1
wdata   T      The port can write            Write data bits 0 to T-1
wmask   T      The port can write            Bit write enables 0 to T-1
spare   1      The memory has spare rows     ``spare_row``
rdata   T      The port can read             Read data bits 0 to T-1 (output)
======  =====  ============================  ====================================

A port that can write and read therefore has 2 + D + 3T cells, a write-only
port 2 + D + 2T, and a read-only port 1 + D + T, each with one more cell
when the memory has spare rows. The segments of the default cluster are
listed below. Memory m starts at the sum of the lengths of memories 0 to
m-1, and the register is 2,572 bits long.

======  ==  ==  ======  ======  ===========================================
Memory  D   T   Offset  Length  Ports 1 to 3 (start in segment, cells)
======  ==  ==  ======  ======  ===========================================
0       6   8   0       88      1 at 34 (24), 2 at 58 (15), 3 at 73 (15)
1       14  34  88      120
2       12  18  208     70
3       10  76  278     242
4       11  66  520     213
5       9   34  733     229     1 at 115 (114)
6       8   16  962     110     1 at 60 (25), 2 at 85 (25)
7       13  40  1,072   137
8       7   26  1,209   89
9       12  74  1,298   238
10      10  8   1,536   58      1 at 38 (20)
11      11  42  1,594   292     1 at 141 (97), 2 at 238 (54)
12      9   68  1,886   217
13      13  18  2,103   71
14      8   50  2,174   342     1 at 162 (60), 2 at 222 (60), 3 at 282 (60)
15      10  14  2,516   56
======  ==  ==  ======  ======  ===========================================

Modes
-----

While WS_EXTEST or WS_INTEST_RING is current and no run is busy, every memory
is in the mode of that instruction, whether it is owned or not. WS_EXTEST
gives external test and WS_INTEST_RING gives ring test, as listed below for
every port of the memory. In both modes the cells keep the value they held
when the mode began, which is 0 after ``rst_ni`` or the last test word of a
run, until the tester shifts new values in. UpdateWR changes no cell.

==============  ================================  ================================  ================================
Mode            Memory pins                       System side                       CaptureWR
==============  ================================  ================================  ================================
External test   CE and WE low. addr, wdata,       Requests dropped. sys_rdata_o     Input cells load the system
                wmask, spare_row and raw from     bit b is output cell b for b      request. Output cells keep
                the input cells.                  below W, 0 above. lock_o high.    their value.
Ring test       All pins from the input cells.    Requests dropped, sys_rdata_o     Output cells load the memory
                CE and WE high only in the        zero, lock_o high.                read data. Input cells keep
                access cycle of an UpdateWR.                                        their value.
==============  ================================  ================================  ================================

In external test the input cells of a port capture ``ce``, ``we``, the D
address bits and the W data and mask bits of the port's system request, as
far as the port has these cells. Data and mask cells at W and above,
``spare_row`` and ``raw`` capture 0. The cells sample the request on WRCK,
so it must be stable around the CaptureWR edge. A memory pin without a cell
(``we`` of a read-only port, ``spare_row`` of ports 1 to 3 of a memory
without spare rows) is driven 0, and the system read data of a port that
cannot read is 0 in both modes.

When the instruction changes away from WS_EXTEST or WS_INTEST_RING, a memory
that is not owned turns functional at once and an owned memory is locked
again. A run that is busy when either instruction is loaded is aborted with
KZ_ERR_SERIAL_ABORT, and the memories stay in parallel test until it has
ended. Its memories stay owned.

Ring test access
----------------

In ring test the tester shifts a complete memory request into the input
cells and then updates. Each UpdateWR of the chain with WS_INTEST_RING
current makes exactly one memory access with the pins held in the input
cells. CE and WE follow their cells for one ``clk_i`` cycle, which begins
within 4 ``clk_i`` cycles of the UpdateWR edge, and are low at every other
time, so shifting never reaches a memory. A ``ce`` cell of 0 gives no
access. The access follows the memory pin rules (section 4.2), so a read
with ``raw`` low returns W bits through the repair. On a multi-port memory
every port whose ``ce`` cell is 1 is driven in the same access cycle.

A ring access of a memory has a port conflict when one port has its ``ce``
and ``we`` cells at 1, another port has its ``ce`` cell at 1, and both carry
the same D address bits and, on a memory with spare rows, the same
``spare_row``. A port without a ``we`` cell never counts as writing, and the
``spare`` cells are left out of the comparison on a memory without spare
rows. A conflicting access is not performed: CE and WE of every
port of that memory stay low for it, and KZ_ERR_RING_CONFLICT is set within
8 ``clk_i`` cycles of the UpdateWR edge. The accesses of the other memories
in the same update are made, and the next update without a conflict is
performed as usual. A capture after a conflicting access loads the read data
pins as they are, which hold no new read.

The rule compares the address cells as they are. The tester must therefore
keep address bits ``mux_log2 + 2`` and above at 0 while ``spare_row`` is 1, so
that two accesses of one spare word always carry the same address.

After an UpdateWR the tester waits at least 4 WRCK cycles before the next
CaptureWR or ShiftWR. The CaptureWR that follows then loads the read data of
the access into the output cells. Two UpdateWR edges must be at least 4 WRCK
cycles apart.

WBR clock
---------

The cells are clocked through a glitch-free clock mux. The mux selects WRCK
while WS_EXTEST or WS_INTEST_RING is current and no run is busy, and
``clk_i`` at every other time. Its select and every cell mode are levels
taken from the current instruction and the run state, so they are
re-evaluated when a run ends and never depend on the order of updates.
Status bit ``wbr_on_wrck`` is set while the cells are not clocked by
``clk_i``, which includes the switch-over in either direction. Switching
needs WRCK and ``clk_i`` to run, and the times below assume the clock ratio
of section 2.

==============================================  ===============================================
Event                                           Cells clocked by the new source
==============================================  ===============================================
WIR update to WS_EXTEST or WS_INTEST_RING,      WRCK at the latest from the 8th rising WRCK
no run busy                                     edge after the UpdateWR edge
The same update while a run is busy             WRCK at the latest from the 32nd rising WRCK
                                                edge
WIR update to any other instruction             ``clk_i`` within 8 WRCK cycles
``wrstn_i`` asserted                            ``clk_i`` within 8 ``clk_i`` cycles, also with
                                                WRCK stopped
``rst_ni`` asserted                             No clock until ``rst_ni`` ends, then as for a
                                                WIR update if the instruction is still current
==============================================  ===============================================

The times are upper bounds, and the switch can come earlier. CaptureWR,
ShiftWR and UpdateWR that come before the cells are clocked by WRCK have no
effect, and WSO is 0 while the chain is selected but not on WRCK, so the
tester starts to scan from the edges given above. A run is
refused with KZ_ERR_START_NOT_READY until the mux reports ``clk_i`` again, so
a RUN update should follow the WIR update that leaves the mode by at least 8
WRCK cycles. If WRCK stops before the mux has returned, a run is refused
until ``wrstn_i`` is asserted.

Redundancy analysis
===================

Every memory has its own analyzer (``kz_bira``) beside its collar. It follows
every read of a raw run at the compare stage, in every port pass, allocates
spare rows and spare columns while the march runs and gives the memory's
verdict once the run has ended. The verdict is held as a solution
(``kz_bira_sol_t``), which the repair path copies into the repair pins and
which KZ_REPAIR reads. Runs with ``raw`` low leave the analyzers unchanged,
except that a transparent run clears ``valid`` (section 21.6). The analyzer
of a ROM never sets ``valid`` (section 23.4).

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
Start, transparent run     ``valid`` is cleared. Nothing else changes.
=========================  ====================================================

The held lines are the enabled entries of the memory's repair pins
(``mem_repair_o``) in the start cycle, with row entries at and above Rs and
column entries at and above Cs ignored. They stay at their spare indices, so
a later run adds repairs and never replaces an earlier one. Held lines come
from earlier solutions, so no two enabled held rows carry the same row and
no two enabled held columns carry the same bit. The analyzer asserts this.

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
R and C, position 0 first. It holds a set of new rows, a set of new columns
and a failed flag, all empty after ``rst_ni`` and after the start of a
main-array run. The sets hold entries of the memory's line tables (`Line
tables`_), not addresses. nr and nc are the sizes of the sets. RF is Rs minus
the number of enabled held rows and CF is Cs minus the number of enabled held
columns. A fail (row, must-repair, D') updates the sub-analyzer in a single
step as follows.

1. If failed is set or the row's entry is in the row set, nothing happens.
2. A must-repair fail takes the row when nr < RF and sets failed otherwise.
3. Any other fail takes the bits of D' in increasing order. A bit whose
   entry is in the column set is skipped. For any other bit, failed is set
   and the processing ends when nr = RF and nc = CF. Otherwise the letter at
   position nr + nc of O_k is used, where R counts as C when nr = RF and C
   counts as R when nc = CF. R takes the row and ends the processing of the
   read. C takes the bit and goes on with the next bit.
4. A row or bit that is taken adds its entry to the set. When the line has
   no entry because its table is full, failed is set instead.

Line tables
-----------

The rows and bits taken by the sub-analyzers of a memory are held once, in
a row table and a column table, so that every line is compared once per read
and each sub-analyzer keeps one bit per entry. An entry is live while a
sub-analyzer whose failed flag is clear holds it in a set. Only live entries
are compared, and no two live entries of a table hold the same line.

Entries are found for every fail that reaches the sub-analyzers, from the
live entries before the fail, as follows.

1. The row's entry is the live entry that holds the row. When there is none,
   it is the lowest entry that is not live, and the row is written there if
   a sub-analyzer takes it.
2. A bit of D' that a live entry holds uses that entry. The other bits of D'
   are new bits, and in increasing order they use the lowest, second lowest
   and further entries that are not live. A new bit is written into its entry
   if a sub-analyzer takes it.
3. A line left without a free entry has no entry.

The table sizes are listed below. Pairs not listed have Rs row entries and Cs
column entries, because their single sub-analyzer never frees a line.

=====  =====  ===========  ==============
Rs     Cs     Row entries  Column entries
=====  =====  ===========  ==============
1      1      2            2
1      2      3            4
1      3      4            5
1      4      5            6
2      1      4            3
2      2      5            4
2      3      6            6
2      4      6            6
3      1      5            4
3      2      6            6
3      3      8            8
3      4      10           8
4      1      6            5
4      2      8            6
4      3      10           8
4      4      10           8
=====  =====  ===========  ==============

Order table
-----------

The order strings are listed below. Sub-analyzer k uses the kth string of
its pair, counted from 0. With every string of a pair present, every spare
usable and no line left without a table entry, the sub-analyzers repair
every fault map that the spares can repair. All strings are therefore built for up to 2 spare rows and 2 spare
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
4      4      CRCRCRRC RCCCRCRR CRRRRCCC CRRCCRRC CCRRRCCR CCRCRRRC RRCCRCRC
              CRCRRRCC CRCCCRRR RRRCRCCC RRCCCRRC CRRRCCCR CCCRCRRR RCRCCRRC
=====  =====  ================================================================

The subsets were chosen in a scratch C++ model that is not part of the
repository. It built random fault maps on 64 rows, 16 data bits and a mux of
4 from single cells (50%), whole rows (15%), whole columns of one data bit at
one column select (15%) and 2 x 2 clusters of physical cells (20%). Failing
reads reached the sub-analyzers in address order, in fast-column or fast-row
order. For each pair the fault count was the one that left closest to half
of the maps repairable. Strings were added by greedy set cover on 4,000
repairable maps until they repaired 96.5% of a second set of 4,000.

The strings of the 4 and 4 pair were chosen again for the line tables,
because 29 strings did not fit the cell budget of that pair. A scratch
SystemVerilog model ran all 70 strings over 1,500 repairable maps from
the map generator of the analyzer unit testbench, with seeds other than
those of the testbench. Greedy set cover took the 14 strings listed, which
repaired 98.2% of those maps with unlimited tables.

The line table sizes were chosen later, with a scratch SystemVerilog model
on the map generator of the analyzer unit testbench, and checked by that
testbench. With these sizes every pair up to 4 and 3 stays within 0.5
points of the rate that the same order strings reach with unlimited tables.
For the 4 and 4 pair the model gave the same rate with 10 and with 12 row
entries.

Repair rate
-----------

The repair rate is the share of the maps that the exhaustive allocator of
the reference model finds repairable, with the usable spares defined in
`Spare usability`_, that the analyzer repairs. A pair meets its target when
at least 95% of 1,000 repairable maps are repaired. The analyzer unit
testbench (``dv/run_tests.sh unit/bira``, part of ``make test``) measures it
on a memory of 256 words, 16 data bits and a mux of 4 without scramble, and
lists every miss. Its fault maps are built as described below.

A map holds stuck-at cells only. A main-array cell is named by its row (0 to
63), its column select (0 to 3) and its test bit b below T = W + Cs, so bits
W and above lie on the spare columns. Every row, column select, bit, stuck
value, size and choice below is drawn uniformly and independently unless a
share is given. The number of faults is drawn from 0 to
``1 + floor(3(Rs+Cs)/2)``, both included, and each fault is of a kind drawn
with the shares listed below.

========  =====  ==============================================================
Kind      Share  Stuck cells
========  =====  ==============================================================
Cell      40%    One cell, with its own value
Dead row  20%    All T bits of the 4 words of one row, with one value
Column    20%    One bit b in every row, at one column select (85%) or at every
                 column select (15%), with one value
Cluster   20%    h rows by s adjacent bits at one column select, h and s each
                 from 1 to 3, placed wholly inside the 64 rows and the T bits,
                 every cell with its own value
========  =====  ==============================================================

The bits of a cluster are adjacent test bits, so their physical columns are
4 apart (section 10.5). Faults may overlap, and a cell held by two faults
takes the value of the later one.

A quarter of the maps then receive one spare fault. It lies on the spare
columns when Rs = 0, and otherwise on the spare columns or the spare rows
with equal shares. A map without a spare of the chosen kind receives none. A
spare-column fault takes one spare column j and sticks bit W + j to one
value either in every main-array word (dead) or in one word, with equal
shares. A spare-row fault takes one spare row i below Rs and either sticks
all T bits of its 4 words to one value (dead) or one cell at any column
select and bit b, with equal shares. The spare rows are read only by the
spare-region run, as rows 0 to Rs-1, and a cell of a spare row on bit W + j
is a spare-column bit of that row. The spare columns are read with every
main-array word, so a spare fault on them, and every main fault on bits W
and above, shows as failing spare-column bits of main-array reads.

Each map is marched with one algorithm, MATS+ (50%), March RAW (10%) or
March C- (40%), on the solid background and in fast-column or fast-row
order. The analyzer is reset and then takes a spare-region run and a
main-array run with that algorithm and order, both complete and with no held
lines. A read fails on the bits of its word that are stuck at the complement
of its expected value. The failing reads reach the analyzer in issue order
(section 10.4), which is element by element, word by word in the direction
of the element and, at each word, in the order of the element's reads.
Passing reads leave the analyzer unchanged and are not sent.

Maps are drawn until 1,000 are repairable, and at most 40,000 are drawn. A
map that the exhaustive allocator cannot repair is left out of the rate, and
the testbench only checks that the analyzer does not repair it. A repairable
map counts as repaired when ``valid`` and ``repairable`` are set after the
main-array run. The counts measured by that run are listed below, with the
number of maps drawn.

=====  =====  =====  ==========  ========  =======
Rs     Cs     Drawn  Repairable  Repaired  Rate
=====  =====  =====  ==========  ========  =======
0      0      1,903  1,000       1,000     100.0%
0      1      1,874  1,000       1,000     100.0%
0      2      2,300  1,000       1,000     100.0%
0      3      2,391  1,000       1,000     100.0%
0      4      2,598  1,000       1,000     100.0%
1      0      1,901  1,000       1,000     100.0%
1      1      2,041  1,000       994       99.4%
1      2      1,812  1,000       988       98.8%
1      3      1,867  1,000       990       99.0%
1      4      1,823  1,000       995       99.5%
2      0      2,407  1,000       1,000     100.0%
2      1      1,875  1,000       999       99.9%
2      2      1,820  1,000       993       99.3%
2      3      1,693  1,000       977       97.7%
2      4      1,701  1,000       976       97.6%
3      0      2,347  1,000       1,000     100.0%
3      1      2,099  1,000       1,000     100.0%
3      2      1,731  1,000       981       98.1%
3      3      1,724  1,000       974       97.4%
3      4      1,591  1,000       974       97.4%
4      0      2,777  1,000       1,000     100.0%
4      1      1,939  1,000       999       99.9%
4      2      1,797  1,000       984       98.4%
4      3      1,620  1,000       985       98.5%
4      4      1,633  1,000       961       96.1%
=====  =====  =====  ==========  ========  =======

Analyzer size
-------------

Every line table entry adds one mask bit to each sub-analyzer, so the size
grows with the number of sub-analyzers times the table sizes. The cell counts
below come from a scratch Yosys script outside the make targets, which
synthesizes ``kz_bira`` alone for each memory of the default cluster
(``synth -flatten``, ``dfflibmap`` and ``abc`` to the IHP SG13G2 slow
library) and counts logic cells. ABC inserted no more than 4 buffers per
memory, and these are not counted. ``make synth`` gives the figure for the
whole instance. The analyzers of the default cluster add up to 59,289 cells.

======  =======  =====  ==============  =============  =====  ======
Memory  Words    Width  Spares (Rs/Cs)  Sub-analyzers  Flops  Cells
======  =======  =====  ==============  =============  =====  ======
0       64       8      0 / 0           1              53     181
1       16,384   32     2 / 2           6              365    2,725
2       4,096    16     2 / 2           6              349    2,483
3       1,024    72     4 / 4           14             1,075  11,698
4       2,048    64     2 / 2           6              359    3,101
5       512      32     2 / 2           6              332    2,522
6       256      16     0 / 0           1              59     208
7       8,192    36     4 / 4           14             1,013  10,359
8       128      24     2 / 2           6              321    2,416
9       4,096    72     2 / 2           6              397    3,352
10      1,024    8      2 / 0           1              127    603
11      2,048    40     0 / 2           1              132    995
12      512      64     4 / 4           14             1,004  11,106
13      8,192    16     2 / 2           6              338    2,436
14      256      48     2 / 2           6              348    2,805
15      1,024    12     2 / 2           6              327    2,299
======  =======  =====  ==============  =============  =====  ======

The budget is 4,000 cells for a memory with 2 spare rows and 2 spare columns
and 12,000 cells for the widest memory with 4 and 4 (memory 3). Pairs that
the default cluster does not use were not synthesized.

Spare usability
---------------

Usability is evaluated at every verdict from the flags and records that are
held at that time. Spare column j (j < Cs) is usable unless the main-array
column flags mark it or a spare row that is not faulty has bit j among its
spare-column bits. Spare row i (i < Rs) is usable for sub-analyzer k when it
is not faulty and every bit in its record is an enabled held column or held
by a live entry in the column set of sub-analyzer k. Before the first spare-region run after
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
set. The held lines keep their spare indices. The new rows, in increasing
order of their table entries, take the usable spare rows without a held row
in increasing index order, and the new columns do the same with the spare
columns. When no sub-analyzer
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
                         the start of the last one. Always 1 for a RAM with
                         Rs = 0, and always 0 for a ROM
30:3     col_bit         Data bit of spare column j in bits 7j+9:7j+3
34:31    col_en          Spare column j in use, bit 31 for j = 0
90:35    row_addr        Row of spare row i in bits 14i+48:14i+35
94:91    row_en          Spare row i in use, bit 91 for i = 0
=======  ==============  ======================================================

``valid``, ``repairable`` and the repair fields are 0 after ``rst_ni``, and
so is ``spares_tested`` for Rs > 0. ``repairable`` and the repair fields
change only at a verdict. Soft repair and KZ_FUSE_PGM use a solution only while ``valid`` is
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

Repair registers and soft repair
================================

Repair segments
---------------

Every memory has a repair segment that drives its ``mem_repair_o`` pins
(``kz_repair_t``). Spare row i is enabled by ``row_en[i]`` and replaces
physical row ``row_addr[i]``. Spare column j is enabled by ``col_en[j]`` and
replaces data bit ``col_bit[j]``. A segment holds only the bits its memory
has: ``row_en`` and ``row_addr`` for i below Rs, with R = ``depth_log2 -
mux_log2`` row address bits, and ``col_en`` and ``col_bit`` for j below Cs.
Every other bit of ``mem_repair_o`` is constant 0. A value written into a
segment loses the bits that the memory lacks and the address of every line
whose enable is 0.

A segment has a shift stage and an update stage, and only the update stage
drives the pins. In an update, the update stages of a chosen set of memories
take the values of their shift stages at the same ``clk_i`` edge, and every
other update stage keeps its value bit for bit. Outside the power-up load an
update includes only locked memories, so the pins of a memory in function
never change. ``rst_ni`` clears both stages of every segment, and the
power-up load (`Power-up repair`_) then fills them.

Repair chain
------------

The shift stages form one serial chain from the chain input through memory
15 down to memory 0 and on to the chain output. Every shift moves each bit
one place toward the output, so a full load shifts in the bits of memory 0
first, bit 0 first, and the last bit of memory 15 last. A memory without
spares has no segment. A segment is ``Rs * (R + 1) + 8 * Cs`` bits long, and
its fields are listed below from bit 0, the bit nearest to the output. Each
field is placed least significant bit first, and with E = Rs + Cs and
A = E + Rs * R the positions are as follows.

====================  =======================================================
Segment bits          Content
====================  =======================================================
Rs-1:0                ``row_en``, spare row 0 in bit 0
E-1:Rs                ``col_en``, spare column 0 in bit Rs
A-1:E                 ``row_addr[0]`` to ``row_addr[Rs-1]``, R bits each
A+7*Cs-1:A            ``col_bit[0]`` to ``col_bit[Cs-1]``, 7 bits each
====================  =======================================================

This is the order of an OTP entry (`Repair record`_) without the memory
number and without the bits the memory lacks. The chain of the default
cluster is 554 bits long. Its segments are listed below, and memory m starts
at the sum of the lengths of memories 0 to m-1.

======  ==  ==  ==  ======  ======
Memory  Rs  Cs  R   Offset  Length
======  ==  ==  ==  ======  ======
0       0   0   6   0       0
1       2   2   10  0       38
2       2   2   10  38      38
3       4   4   8   76      68
4       2   2   8   144     34
5       2   2   7   178     32
6       0   0   7   210     0
7       4   4   10  210     76
8       2   2   6   286     30
9       2   2   10  316     38
10      2   0   8   354     18
11      0   2   8   372     16
12      4   4   7   388     64
13      2   2   9   452     36
14      2   2   7   488     32
15      2   2   8   520     34
======  ==  ==  ==  ======  ======

The repair unit holds a staging register of the same length and layout next
to the chain. The chain input takes the staging output during the power-up
load, and the staging register takes the chain output whenever the chain
shifts. In a capture, every shift stage loads its merged value in parallel,
which is the memory's analyzer solution when that solution is valid and its
own update stage otherwise. The chain is used as listed below, where N is
the chain length.

==================  =========================================================
Operation           Chain activity
==================  =========================================================
Power-up load       N shifts from the staging register, then an update of
                    every segment when a record was loaded
Soft repair         A capture, then an update of the locked memories in the
                    next cycle
KZ_FUSE_PGM         A capture and one rotation of N shifts, output to input,
                    which copies the shift stages into the staging register.
                    After the commit, an update of the locked memories
==================  =========================================================

Soft repair
-----------

A soft repair is requested by KZ_RUN code 4. It captures the merged values
into the shift stages and updates the segments of the locked memories in
the next cycle. Every memory whose solution is valid takes that solution,
and every other segment keeps its value. The solution of a memory already
contains the repair lines held for it when its raw run started, so copying
it never drops an earlier repair. The segments hold their new values from
the second cycle after the request reaches the repair unit. The repair unit
reports busy in the cycle between, so a run start in that cycle is refused
with KZ_ERR_START_BUSY.

A memory is taken by a soft repair or by KZ_FUSE_PGM when its solution is
valid. A memory is changed when it is taken and its solution, reduced to the
bits the memory has, differs from its segment. A memory is locked when it is
owned and no run is busy. A soft repair is refused with
KZ_ERR_REPAIR_REFUSED, and no segment changes, in each of the cases below.

- No memory has a valid solution.
- A taken memory has ``repairable`` low.
- A taken memory with spare rows has ``spares_tested`` low, which means no
  complete spare-region run has covered it since ``rst_ni``.
- A changed memory is not locked, or a run is busy.
- The power-up load, a KZ_FUSE_PGM or the update of an earlier soft repair
  is in progress.

If a changed memory has lost its lock by the update, for example to a run
started in the cycle of the request, its segment keeps its old value and
KZ_ERR_REPAIR_REFUSED is set.

KZ_REPAIR view
--------------

KZ_REPAIR (0x8) and KZ_FUSE_READ (0xA) are data registers of ``KZ_VIEW_W``
(197) bits with the layout of ``kz_view_t``. Bit 0 (``valid``) is shifted out
first, bit 1 holds the kind (0 repair, 1 OTP), bits 9:2 the index and bits
196:10 the data. An update sends the shifted-in index with the register's kind
to the repair unit as the new view selection, and a later capture loads the
view. The captured kind and index identify what was read, and ``valid`` is 1
only when the data belongs to that selection.

For KZ_REPAIR the index is a memory number m. The view data is listed below.
Memory numbers 16 to 255 read as zero data with ``valid`` 1.

========  =============  ==================================================
Data      Field          Content
========  =============  ==================================================
0         valid          Solution of memory m is valid
1         repairable     Memory m can be repaired with its usable spares
2         spares_tested  Spare rows of memory m tested since ``rst_ni``
94:3      repair         Solution lines of memory m (``kz_repair_t``)
186:95    segment        Repair segment of memory m (``kz_repair_t``)
========  =============  ==================================================

Inside ``kz_repair_t`` the lowest bits are ``col_bit[0]`` (6:0) up to
``col_bit[3]`` (27:21), then ``col_en`` (31:28), ``row_addr[0]`` (45:32) up to
``row_addr[3]`` (87:74) and ``row_en`` (91:88). A KZ_REPAIR view is valid
from the second ``clk_i`` cycle after the selection reaches the repair unit,
and from then on it follows the segment and the solution one cycle late.

OTP interface and repair record
===============================

OTP port protocol
-----------------

The OTP array (256 words of 32 bits) is outside the block. Its bits read 0
when blank and can only be programmed from 0 to 1. The block drives it
through the ports below, all in the ``clk_i`` domain.

=============  ===  =====  ====================================================
Port           Dir  Width  Description
=============  ===  =====  ====================================================
otp_rd_o       out  1      Read request, high for exactly one cycle
otp_pgm_o      out  1      Program request, high for exactly one cycle
otp_addr_o     out  8      Word address, valid with a request
otp_wdata_o    out  32     Bits to set, valid with a program request
otp_rdata_i    in   32     Read data
otp_busy_i     in   1      Operation in progress
=============  ===  =====  ====================================================

A request is a one-cycle pulse of ``otp_rd_o`` or ``otp_pgm_o``, never both.
The OTP samples it at the rising edge that ends the request cycle and raises
``otp_busy_i`` at that same edge. Busy stays high for ``L`` cycles, where L is
at least 1 and may differ between reads and programs. A program sets every
bit that is 1 in ``otp_wdata_o`` and leaves the others. For a read,
``otp_rdata_i`` holds the word from the first cycle in which busy is low
again until the next request. ``otp_addr_o`` and ``otp_wdata_o`` keep their
values until the next request.

The block issues a request only in a cycle that follows a cycle with
``otp_busy_i`` low, and it has at most one request in flight. After a
response it leaves at least one idle cycle before the next request, so a
sequence of reads or programs runs at one word every ``L + 3`` cycles. The
OTP may hold busy high after its own power-up. It must not raise busy at any
other time without a request. ``rst_ni`` drops a request strobe at once, and
an operation that the OTP has already accepted completes inside the OTP.

Slots and commit word
---------------------

The OTP is divided into ``KZ_OTP_SLOTS`` (4) slots of ``KZ_OTP_SLOT_WORDS``
(64) words. Slot s occupies word addresses ``64*s`` to ``64*s + 63``. A record
is written from word 0 of its slot upward, and word 63 is the commit word. A
slot is committed when its commit word reads exactly 0xA55AC33C
(``KZ_OTP_COMMIT``), and any other value leaves it uncommitted. A slot is
blank when all of its 64 words read 0. The block programs only slots that
were blank at the last power-up load and have not been programmed since,
so it never programs a word that was read as non-blank. The commit word is
always the last word programmed in a slot.

Repair record
-------------

A repair record describes the whole cluster. It holds a header word, one
entry of three words for each repaired memory, in increasing memory order,
and a CRC word. A memory is repaired when any enable bit of its segment is
set. With n entries the record is ``3*n + 2`` words long, at most 50, so it
always fits a slot. The header word is listed below.

=====  ========  ===========================================================
Bits   Field     Content
=====  ========  ===========================================================
7:0    format    0x01
15:8   length    Record length in words, ``3*n + 2``, header and CRC included
20:16  entries   Number of entries n, 0 to 16
31:21  reserved  0
=====  ========  ===========================================================

An entry is a 96-bit value (``kz_otp_entry_t``). Its word k (0 to 2) holds
entry bits ``32*k + 31`` to ``32*k``. The fields are listed below. Each line
stays at its own spare index, so an entry loads back into exactly the
segment it was built from.

======  ===========  =====================================================
Bits    Field        Content
======  ===========  =====================================================
3:0     mem          Memory number
7:4     row_en       Row enables, bit i for spare row i
11:8    col_en       Column enables, bit j for spare column j
67:12   row_addr     Four 14-bit row addresses, spare row 0 in bits 25:12
95:68   col_bit      Four 7-bit data bit indices, spare column 0 in bits 74:68
======  ===========  =====================================================

Bits of a line whose enable is 0, and bits the memory lacks, are written as
0.

The CRC word holds the CRC in bits 15:0 and 0 in bits 31:16. The CRC is
CRC-16/CCITT-FALSE (polynomial 0x1021, initial value 0xFFFF, no reflection,
no final XOR) over the header and entry words in address order, each word
taken from bit 31 down to bit 0. This equals the standard byte-wise
CRC-16/CCITT-FALSE over the four bytes of each word, most significant byte
first.

Programming a record
--------------------

KZ_FUSE_PGM (0x9) is a 1-bit data register that captures 0. An update with
the bit set requests a burn. The record is built from a merged set of values:
each taken memory contributes its solution, and every other memory
contributes its current segment. The burn is refused with
KZ_ERR_FUSE_REFUSED, without any OTP access, in each of the cases below.

- No memory has a valid solution.
- A taken memory has ``repairable`` low.
- A taken memory with spare rows has ``spares_tested`` low.
- A changed memory is not locked, or a run is busy.
- No blank slot is left.
- The power-up load or another burn is in progress.

An accepted burn writes the first blank slot (the lowest number) in the steps
below. The status field ``fuse.pgm_busy`` stays high until the last step
ends, and a start is refused until then. The status bit ``busy`` belongs to
runs and stays low during a burn.

1. The merged values are captured into the shift stages, and one rotation
   of the chain copies them into the staging register. The slot is no
   longer blank for later burns, whatever the outcome.
2. Every record word is programmed in address order, the CRC word last.
3. Every record word is read back and compared with the value programmed.
   The first mismatch ends the burn.
4. The commit word is programmed and then read back.
5. The locked memories update their segments from the shift stages, which
   still hold the merged values.

A mismatch in step 3 or 4 ends the burn with ``pgm_fail`` set and
KZ_ERR_FUSE_VERIFY, leaves the slot uncommitted and the segments unchanged.
A later burn uses the next blank slot. A successful burn sets ``pgm_done``
and ``pgm_slot``. If a changed memory has lost its lock by step 5, its
segment keeps its old value, KZ_ERR_REPAIR_REFUSED is set and the memory
takes the new record at the next power-up. A ``rst_ni`` during a burn stops
it at once and can leave at most one uncommitted slot.

A burn requested while a KZ_FUSE_READ access is in flight starts after that
access.

KZ_FUSE_READ view
-----------------

For KZ_FUSE_READ the index is an OTP word address. The repair unit reads
that word when it is idle and presents it in the view data below. During a
power-up load or a burn the read waits until the sequence has ended. When it
is idle, ``valid`` rises at most ``L + 6`` cycles after the selection reaches
the repair unit. A new selection clears ``valid`` until its own word has been
read. The word is read once per selection, so a view taken before a burn
keeps its old word until the tester selects the address again.

=======  ===========  ==========================================================
Data     Field        Content
=======  ===========  ==========================================================
31:0     word         OTP word at the selected address
47:32    fuse status  Repair path status (``kz_fuse_status_t``), live
51:48    blank        Bit s set while slot s is available to a burn, live
186:52   reserved     0
=======  ===========  ==========================================================

Repair status and errors
------------------------

The repair path status ``kz_fuse_status_t`` appears in the ``fuse`` field of
KZ_STATUS and in the KZ_FUSE_READ view. Its fields are listed below.

=====  ===========  ===========================================================
Bits   Field        Meaning
=====  ===========  ===========================================================
0      ready        Power-up load finished, memories may be released
1      loading      Power-up load in progress
2      pgm_busy     A burn is requested or in progress
3      pgm_done     The last burn committed its slot
4      pgm_fail     The last burn ended without a commit
5      loaded       A record was loaded at power-up
8:6    loaded_slot  Slot loaded at power-up, 0 when none
11:9   pgm_slot     Slot of the last accepted burn
15:12  reserved     0
=====  ===========  ===========================================================

``pgm_done`` and ``pgm_fail`` clear when the next burn is accepted. A refused
burn changes no status field. The repair path sets the error bits below.

===  =======================  =================================================
Bit  Name                     Cause
===  =======================  =================================================
8    KZ_ERR_FUSE_REFUSED      KZ_FUSE_PGM refused
9    KZ_ERR_FUSE_VERIFY       Read-back mismatch during a burn
10   KZ_ERR_OTP_CRC           Committed slot with a bad header or CRC at
                              power-up, set once per such slot
11   KZ_ERR_OTP_NONE          Committed slots exist but none is good
12   KZ_ERR_REPAIR_REFUSED    Soft repair refused, or a segment not loaded
                              after a burn because its memory was released
===  =======================  =================================================

Power-up repair
===============

Load sequence
-------------

After ``rst_ni`` every memory stays locked until the repair segments are
loaded. The loader waits until ``otp_busy_i`` is low and then reads all 256
words, slot 3 first and slot 0 last, each slot from word 0 to word 63. The
first slot in this order that is committed and good is decoded into the
staging register, and older slots are read only to learn whether they are
blank. A committed slot is good when its header has format 0x01, reserved
bits 0, a length of ``3*n + 2`` with n at most 16, and a CRC word whose bits
15:0 hold the CRC and whose bits 31:16 are 0. After the last read the
staging register is shifted into the chain, and in the next cycle every
segment updates and ``ready`` (``ready_o`` of the repair unit and the
``fuse.ready`` status field) rises. When no slot was loaded the chain is
shifted all the same, but the segments keep their cleared values. The repair
unit reports busy during the load, so a run until then is refused with both
KZ_ERR_START_NOT_READY and KZ_ERR_START_BUSY.

The cases below decide the result of a load.

=================================  ===========================================
OTP contents                       Result
=================================  ===========================================
All slots blank                    No repair, no error, ``loaded`` 0
Good committed slot                Highest-numbered good slot loaded,
                                   ``loaded`` 1, ``loaded_slot`` set
Committed slot with a bad CRC      Skipped, KZ_ERR_OTP_CRC, an older good slot
                                   is used
Committed slots, none good         No repair, KZ_ERR_OTP_NONE, memories
                                   released
Uncommitted non-blank slot         Skipped without error
=================================  ===========================================

Memories without an entry in the loaded record get an empty segment. An entry
for a memory number that appears twice takes the later entry.

Load time
---------

The load reads ``64 * S`` words (S = ``KZ_OTP_SLOTS``) at one word every
``L + 3`` cycles, where L is the read busy time, and then shifts the N bits
of the chain at one bit per cycle. The first read request is issued at the
first rising ``clk_i`` edge at which the reset has ended and ``otp_busy_i``
was low in the cycle before. ``ready`` rises exactly
``64 * S * (L + 3) + N + 1`` cycles after that edge, which is 1,579 cycles
for the default cluster (S = 4, N = 554) and L = 1. The load errors reach
the error bits at most one cycle after ``ready`` rises.

Transparent marches
===================

Operation
---------

A transparent run tests memories in the field and leaves every word with the
value it held before the run, so firmware can run it periodically without
saving the memories. It is selected by the ``transparent`` bit of the setup
(KZ_SETUP bit 87, APB SETUP bit 7) and runs one of the built-in algorithms
March C-, MATS+, March RAW or the byte-mask march. Ownership, locking,
sessions and release are those of any other run.

The content of a memory is not known in advance, so the verdict comes from
signatures. Each session of a transparent run has two passes over the same
addresses in the same order. The prediction pass reads every word and
compacts what the test pass will read in a fault-free memory into a
multiple-input signature register (MISR) per memory. The test pass then runs
the march with its writes, compacts the words that it reads into the same
MISR and compares the result with the prediction. A memory fails when the
two signatures differ. No single read is compared, so a transparent run
writes no fail record, leaves the fail counters at 0 and gives the
redundancy analyzers nothing to analyse. The rule of section 9.2 that every
failing read is recorded or counted applies to the other runs only.

Start checks
------------

A transparent run is refused with KZ_ERR_START_TRANSP when any of the cases
below holds. The checks of section 7 apply as well, and a refused run sets
the bit of every check that it failed.

- ``alg`` is not 1, 2, 3 or 4, so algorithm 6 and the instruction RAM,
  which can carry companions, are refused.
- ``bg_set`` is neither 0 nor 1, so a background other than solid would run.
- ``raw``, ``spare_region`` or ``record_en`` is set.
- ``stop_mode`` is not 0.

Programs and restore points
---------------------------

A transparent run executes the ROM program of its algorithm from entry 1.
Element 0, which initializes the memory, is skipped, and the loop and end
instructions act as in other runs with the solid background only. Every
element that is executed begins with a read. An element carries the restore
mark when every word again holds its original value once the element has
been applied at every address. The marks of the built-in programs are
listed below, and the retention march and the instruction RAM cannot run
transparently.

===  ===========  ================  ==================
Alg  Name         Restore marks     Reads per address
===  ===========  ================  ==================
1    March C-     Elements 2, 4, 5  5
2    MATS+        Element 2         2
3    March RAW    Elements 2, 4, 5  17
4    Byte mask    Element 2         6
===  ===========  ================  ==================

For an operation with lane values ``p`` (``pol`` of ``kz_op_t``, even lanes
in bit 0 and odd lanes in bit 1), ``D(p)`` is the W-bit word whose bit b is
the value of the lane ``b / 8``. This is the solid-background data word of
section 10.5. Let ``a`` be the content of a word when the run starts. The
program is transformed as follows.

- A read with lane values ``p`` returns ``a ^ D(p)`` in a fault-free memory.
- The first read of each element at each address loads the memory's base
  register with its read data XOR ``D(p)`` of that read. In a fault-free
  memory this is ``a``.
- A write with value ``v`` writes the base register XOR ``D({v, v})`` on the
  lanes it names and leaves the other lanes unchanged.

In March C-, for example, element 1 (R0, W1) reads ``a`` and writes ``~a``,
and element 2 (R1, W0) reads ``~a`` and writes ``a`` back.

Passes
------

Each session runs its prediction pass and then its test pass, through the
ports of the session's port pass (section 22.7), both over the
session's largest visited depth n in the element and address order of
section 10.4. The passes are listed below.

==========  =================================================  ============================================
Pass        Issue                                              Compacted into the MISR
==========  =================================================  ============================================
Prediction  The reads of every executed element in program     Read data XOR ``D(p)`` of the read
            order, one per cycle. Writes and pauses are left
            out, and no cycle without issue is added.
Test        Every operation of every executed element, and     Read data
            B = 4 cycles without issue after the first read
            at every address of an element that contains a
            write
==========  =================================================  ============================================

B is the number of cycles from a read at the address generator output to
its word in the base register, less one, so a write reaches the address
generator output once the base register holds its word. The memories of a
session take part in both passes. A memory shorter than the session idles
past its own end in both passes, and its MISR stays unchanged while it
idles.

The first operation of the test pass is issued exactly 6 cycles after the
last read of the prediction pass, and the first read of the next session
exactly 6 cycles after the last operation of the test pass, as between the
sessions of other runs.

Signatures
----------

The MISR of a memory of width W has ``M = max(32, W)`` bits. It is cleared
when the run is accepted and after the end of every pass. For each read of
its own memory in pass order, with the compacted word ``d`` (W bits,
extended with zeros to M bits), the MISR ``s`` takes the value

``s' = (s << 1) ^ (s[M-1] ? P : 0) ^ d``

where the shift drops bit M-1 and P holds the coefficients of ``x^0`` to
``x^(M-1)`` of a primitive polynomial of degree M. Spare-column bits are never
compacted. At the end of the prediction pass the MISR is copied into the
predicted signature, and at the end of the test pass the MISR is compared
with it. The polynomials are listed below, and the package ``kz_misr_pkg``
holds the same table.

=====  ========================  ==================================
M      P (hexadecimal)           Polynomial
=====  ========================  ==================================
32     40_0007                   x^32 + x^22 + x^2 + x + 1
33     2001                      x^33 + x^13 + 1
34     800_0007                  x^34 + x^27 + x^2 + x + 1
35     5                         x^35 + x^2 + 1
36     801                       x^36 + x^11 + 1
37     207                       x^37 + x^9 + x^2 + x + 1
38     200B                      x^38 + x^13 + x^3 + x + 1
39     11                        x^39 + x^4 + 1
40     8_0000_0007               x^40 + x^35 + x^2 + x + 1
41     9                         x^41 + x^3 + 1
42     2000_0007                 x^42 + x^29 + x^2 + x + 1
43     1007                      x^43 + x^12 + x^2 + x + 1
44     40_0000_000B              x^44 + x^38 + x^3 + x + 1
45     1B                        x^45 + x^4 + x^3 + x + 1
46     20B                       x^46 + x^9 + x^3 + x + 1
47     21                        x^47 + x^5 + 1
48     1000_000B                 x^48 + x^28 + x^3 + x + 1
49     201                       x^49 + x^9 + 1
50     1_0007                    x^50 + x^16 + x^2 + x + 1
51     1000_0007                 x^51 + x^28 + x^2 + x + 1
52     9                         x^52 + x^3 + 1
53     47                        x^53 + x^6 + x^2 + x + 1
54     2_0007                    x^54 + x^17 + x^2 + x + 1
55     100_0001                  x^55 + x^24 + 1
56     400_0000_0007             x^56 + x^42 + x^2 + x + 1
57     81                        x^57 + x^7 + 1
58     8_0001                    x^58 + x^19 + 1
59     100_0007                  x^59 + x^24 + x^2 + x + 1
60     3                         x^60 + x + 1
61     27                        x^61 + x^5 + x^2 + x + 1
62     1000_000B                 x^62 + x^28 + x^3 + x + 1
63     3                         x^63 + x + 1
64     807                       x^64 + x^11 + x^2 + x + 1
65     4_0001                    x^65 + x^18 + 1
66     2_0007                    x^66 + x^17 + x^2 + x + 1
67     27                        x^67 + x^5 + x^2 + x + 1
68     201                       x^68 + x^9 + 1
69     4_0000_0007               x^69 + x^34 + x^2 + x + 1
70     2B                        x^70 + x^5 + x^3 + x + 1
71     41                        x^71 + x^6 + 1
72     80_0000_0000_0000_0013    x^72 + x^71 + x^4 + x + 1
=====  ========================  ==================================

Verdict and status
------------------

At the end of each test pass, every memory of the session whose signatures
differ sets its ``fail_mask`` bit. The bit is in FAIL_MASK and KZ_STATUS
at most 12 cycles after the last operation of the test pass and before the
run ends. ``go`` is set at the end of the run when no memory of the run has set
its bit and the run was not aborted. ``fail_count``, ``record_count``,
``stop_point``, ``stopped`` and ``frozen_cycles`` stay 0, and KZ_DIAG finds
no record.

The run clears ``solution_valid`` of every memory in its mask before its
first operation is issued, because the analyzers hold a solution for a
content that may have changed. Soft repair and KZ_FUSE_PGM then treat those
memories as having no solution (sections 18 and 19) until a raw run
analyses them again. ``repairable`` follows from the remaining solutions.

A memory whose signatures differ has undefined content, because a corrupted
first read is written back through the base register. Its bit of
``content_lost`` is set together with its ``fail_mask`` bit. The content of
a memory that passes equals its content before the run. ``content_lost`` is
sticky. The clear command clears it with the error bits, a bit set in the
same cycle stays set, and ``rst_ni`` clears it. An accepted run does not
clear it. ``transparent`` in KZ_STATUS shows whether the current or last
accepted run is transparent.

Abort, external test and reset
------------------------------

The outcome of an abort, of a WS_EXTEST or WS_INTEST_RING update while busy
and of ``rst_ni`` is listed below for each pass. A transparent run that ends
by any of them reports no verdict for the session in which it ends. Verdicts
of earlier sessions stay in ``fail_mask``.

=====================================  ==============  ==================================================
Event                                  Pass            Outcome
=====================================  ==============  ==================================================
Abort from either port                 Prediction      Issue stops at once, the run ends within 40 cycles
                                                       with ``aborted`` set. Content unchanged.
Abort from either port                 Test            ``abort_pending`` is set, and issue goes on to the
                                                       end of the next element with the restore mark
                                                       (the current one if it has the mark). Issue then
                                                       stops, the run ends within 40 cycles with
                                                       ``aborted`` set, and ``abort_pending`` clears.
                                                       Content unchanged.
Abort while ``abort_pending`` is set   Test            No further effect
WS_EXTEST or WS_INTEST_RING update     Prediction      As section 12: issue stops at once, the run ends
while busy                                             with ``aborted`` and KZ_ERR_SERIAL_ABORT. Content
                                                       unchanged.
WS_EXTEST or WS_INTEST_RING update     Test            As above, even with ``abort_pending`` set, and
while busy                                             ``content_lost`` is set for every memory of the
                                                       session. Content undefined.
``rst_ni``                             Any             Any run stops at once (section 2). In the test
                                                       pass the content of the session's memories is
                                                       undefined, which ``content_risk_o`` shows
                                                       (section 21.8).
=====================================  ==============  ==================================================

For these events a prediction pass begins when the run is accepted or in
the cycle after the last operation of the session before it, and a test pass
begins in the cycle after the last read of its prediction pass. A pass ends
with the cycle after its last operation. An abort in the cycles before the
first write of a test pass is therefore deferred as well, and a WS_EXTEST or
WS_INTEST_RING update in those cycles sets ``content_lost`` although nothing
has been written yet. An abort that arrives in the first or second cycle
after the last read of a prediction pass is issued still ends the run at
once, as in the prediction pass, and one that arrives later is deferred.
With the built-in programs, a deferred abort in March C- takes effect at
most two elements after the element in which it arrives.

Content risk output
-------------------

``content_risk_o`` is high while the memories of a transparent test pass may
hold a word that differs from its original value, so that the integration can
treat a ``rst_ni`` in that time as a loss of the memories' content. It rises
no later than the cycle in which the first write of a test pass, or the first
write after an element with the restore mark, drives the memory pins. It falls
no earlier than the cycle after the last write of an element with the restore
mark drives the memory pins, and at most 8 cycles after that write was issued.
When a WS_EXTEST or WS_INTEST_RING update ends a test pass between two restore
marks, it stays high until the run ends. It is low from the cycle after the
run ends, and ``rst_ni`` clears it. ``content_risk`` in KZ_STATUS and APB
STATUS bit 31 show the same level.

Run timing
----------

With no pause and no freeze, the issue cycles of each pass over depth n are
those listed below. A run of S sessions ends within the sum of its passes'
issue cycles, plus ``12 * S - 6`` cycles of the gaps of section 21.4, plus
40 cycles, of ``run_cycles``.

===  ===========  ==========  ===================  ===========
Alg  Name         Prediction  Test                 Total
===  ===========  ==========  ===================  ===========
1    March C-     5n          4(2+B)n + n = 25n    30n
2    MATS+        2n          2(2+B)n = 12n        14n
3    March RAW    17n         4(6+B)n + n = 41n    58n
4    Byte mask    6n          2(5+B)n = 18n        24n
===  ===========  ==========  ===================  ===========

A transparent March C- on one memory of 4,096 words therefore ends within
30n + 100 cycles of ``run_cycles``.

Multi-port memories
===================

Operation
---------

A memory with several ports (section 4.1) is tested through each of its
ports by running the whole program once per port pass. Port passes are
planned as sessions (section 14.1), so the op stream, the sequencer and the
session mechanics are those of single-port memories. A session holds one
port pass, and every memory of the session writes through the write port of
that pass and reads through its read port. The other ports of the memory
keep CE low in that session, except for companion reads.

Faults between ports need two ports active in one cycle. An operation of an
element can therefore carry a companion read, which a second port of the
memory performs in the same cycle as the operation. A companion costs no
issue cycle. It is compared like a read, and a failing companion is counted
and recorded as a failing read of its memory.

The block never drives a cycle in which one port writes a word while another
port of the same memory accesses that word. In parallel test this follows
from the companion rules below, and in ring test from the conflict rule of
section 16.3. In functional mode the system is responsible for it.

Port passes
-----------

A memory has ``P`` port passes, where ``P = rw_ports`` for a memory with
read-write ports and ``P = max(w_ports, r_ports)`` for a register file. The
ports of pass j (0 to P-1) are the following.

=================  ==================================  ====================================
Port               Read-write memory                   Register file
=================  ==================================  ====================================
Write port         j                                   ``j mod w_ports``
Read port          j                                   ``w_ports + (j mod r_ports)``
Companion port     ``(j + 1) mod rw_ports``            ``w_ports + ((j + 1) mod r_ports)``
=================  ==================================  ====================================

The companion port is the next read-capable port after the read port, in
cyclic order among the read-capable ports. It equals the read port when the
memory has only one read-capable port. The passes of every legal kind
follow from the rule and are listed below as write, read and companion
port.

=====  ======  ==========  ==========  ==========  ============================
Kind   Passes  Pass 0      Pass 1      Pass 2      Companions issued
=====  ======  ==========  ==========  ==========  ============================
1RW    1       0, 0, 0     -           -           Never
2RW    2       0, 0, 1     1, 1, 0     -           Beside every operation
1R1W   1       0, 1, 1     -           -           Beside writes only
1R2W   2       0, 2, 2     1, 2, 2     -           Beside writes only
2R1W   2       0, 1, 2     0, 2, 1     -           Beside every operation
2R2W   2       0, 2, 3     1, 3, 2     -           Beside every operation
3R1W   3       0, 1, 2     0, 2, 3     0, 3, 1     Beside every operation
=====  ======  ==========  ==========  ==========  ============================

A memory takes companions when it has two read-write ports or is a register
file. A ROM has no port pass and is read in ROM sessions (section 23.2). A
session of port pass j holds only memories that have a pass j. The default
cluster therefore has pass 1 for memories 0, 5, 6, 11 and 14, and pass 2 for
memory 14 alone.

Companion reads
---------------

Every instruction of a program has a companion word (``kz_comp_word_t``) of
24 bits beside it, which holds one 4-bit companion field for each operation
position. Field i sits in bits ``4i+3:4i`` and belongs to operation i of the
element. Its bits are listed below.

=====  =====  ============================================================
Bits   Field  Meaning
=====  =====  ============================================================
1:0    pol    Expected value of the even byte lanes in bit 0 and of the odd
              byte lanes in bit 1, as the ``pol`` of a read
3:2    kind   0 none, 1 next, 2 same, 3 reserved
=====  =====  ============================================================

Kind 3 must not be used. The fields of positions that the element does not
run (section 10.2 gives the count) and the companion words of pause, loop
and end instructions must be 0. The built-in algorithms 1 to 5 have no
companions.

A companion field of kind next or same is issued on a memory of the session
when all of the following hold:

- the run has companions and is neither a raw nor a spare-region run,
- the memory takes companions,
- the memory takes part in the operation (step k < D_i),
- the pass's companion port differs from the operation's own port, which is
  the write port for a write and the read port for a read,
- for kind next, step k+1 exists in the memory's own visited depth
  (k + 1 < D_i).

A single-port memory therefore never gets a companion, a register file with
one read port gets one only beside writes, and every other multi-port
memory gets one beside every operation that asks for it.

The address of a companion at step k is a logical word address of the same
memory, formed by the rules of section 10.4 from the index below and mapped
to the physical row and column by the memory's scramble.

=====  ==============================================  =======================
Kind   Address                                         Index j
=====  ==============================================  =======================
same   The address of the operation                    k (up), D_i-1-k (down)
next   The address that the element visits at step     k+1 (up), D_i-2-k
       k+1 in the memory                               (down)
=====  ==============================================  =======================

An element of direction any runs up. The expected data of a companion is
the background of section 10.5 at the companion's physical address XOR the
lane values of ``pol``, over all W bits, so a companion is a plain read of
the whole word. It fails when any of those bits differs.

A next companion reads the word that the element visits at the following
step, which still holds what the element before it left. ``pol`` must give
that value. A same companion beside a read reads the word that the
operation reads in the same cycle through the other port.

Companion programs
------------------

A run has companions when its algorithm is 6, or when its algorithm is 0 and
the setup bit ``companions`` (KZ_SETUP bit 88, APB SETUP bit 10) is set.
The bit is ignored for the algorithms 1 to 15. A run with companions is
planned with doubled weights (section 14.1), whether or not any companion is
issued.

A start is refused with KZ_ERR_START_ALG when the algorithm is 6 and
``raw`` or ``spare_region`` is set, because the redundancy analyzers take
one read per memory per cycle. Algorithm 6 cannot run transparently
(section 21.2).

The sequencer checks every instruction each time it fetches it. A program
error ends the run before any operation of the offending instruction is
issued, in each of the cases below.

- A same companion beside a write.
- A next companion in the first element that a session executes, or in the
  first element executed after a loop jump. A next companion there would
  read the content from before the session or the previous background.
- Any companion field of kind next or same while the run has no companions,
  or in a raw or a spare-region run. This covers a RAM program with
  companions that the setup does not declare.
- A companion field of kind 3 at a position that the element runs.

A program error sets ``aborted`` and KZ_ERR_PROGRAM. No operation of the
offending instruction is issued, every operation issued before it completes,
and the run then ends as after an abort command (section 11). No later
session starts. The checks depend on the program and the setup only,
not on the memories of the session.

The companion words of the instruction RAM are held in a companion RAM of
32 words beside it, written as in section 10.3. Writing an instruction
clears its companion word, so a program that never writes a companion word
has no companions.

March C- with companions
------------------------

Algorithm 6 is March C- with companion reads. Its program is listed below,
where ``+N0`` is a next companion expecting 0 in all lanes, ``+N1`` a next
companion expecting 1 and ``+S0`` a same companion expecting 0. The
companion word is given in hexadecimal.

=====  ==================  ====================  ===============
Entry  Instruction         Operations            Companion word
=====  ==================  ====================  ===============
0      Element, any        W0                    0x00_0000
1      Element, up         R0+N0, W1+N0          0x00_0044
2      Element, up         R1+N1, W0+N1          0x00_0077
3      Element, down       R0+N0, W1+N0          0x00_0044
4      Element, down       R1+N1, W0+N1          0x00_0077
5      Element, any        R0+S0                 0x00_0008
6      Loop 0
7      End
=====  ==================  ====================  ===============

It issues 10n operations per background, as March C-, and is not
transparent. With both address orders, the next companions beside writes
cover coupling between ports on the neighbouring row and column, the next
companions beside reads cover read disturb by a concurrent read of the
neighbour, and the same companions cover concurrent reads of one word.

Diagnosis
---------

A memory can fail twice in one operation, once in the read of the operation
(the primary read) and once in its companion. The fail vector at the
diagnosis unit carries a primary and a companion bit per memory, and the
pending queue holds both bits of every operation. Syndromes are collected
one per cycle, for the oldest operation first, in increasing memory index
and with the primary read of a memory before its companion. Records
therefore follow the order of section 9.2.

The credit rule of section 11 counts every operation that has a read or a
companion field of kind next or same, whether or not a memory of the session
issues the companion, because a write with a companion can fail as well. A
write with a companion field therefore takes credit also in a session that
holds only single-port memories.

A record of a multi-port memory has the fields below in addition to those of
a single-port memory. The other fields (``session``, ``bg``, ``elem``,
``op_idx`` and ``uop``) are those of the operation, also for a companion
beside a write.

=========  ====================================  ==============================
Field      Primary read                          Companion
=========  ====================================  ==============================
port       Read port of the session's pass       Companion port of that pass
companion  0                                     1
addr       Logical address of the operation      Logical address of the
                                                 companion (section 22.3)
syndrome   Read data XOR expected data           Companion data XOR expected
                                                 companion data
=========  ====================================  ==============================

A failing companion is counted, enters the fail mask and takes part in
stop-on-nth like any failing read (section 9.3), and a counter covers every
port pass of its memory in the run. The redundancy analyzer of a memory takes the primary reads of all its sessions
and gives its verdict after the last of them. Companions never reach it,
because they are not issued in raw runs. ``stop_point`` holds the context
of the operation, with its port pass and its companion kind.

Transparent runs
----------------

A transparent run on a multi-port memory runs a prediction pass and a test
pass (section 21.4) in every session, so every port pass has its own pair of
passes and its own signature comparison. The prediction pass reads through
the pass's read port. In the test pass the first read of an element at an
address loads the base register from the read port, and the writes go
through the write port. A memory fails when the signatures of any of its
sessions differ, and its ``content_lost`` bit is then set. A transparent run
has no companions.

Run timing and targets
----------------------

A run over several port passes has one session per pass, and the timing of
sections 10.6 and 14.2 applies to each. Companions add no issue cycle. The
targets below hold with no fail and no pause.

- March C- (algorithm 1) on memory 5 of the default cluster alone (n = 512,
  two sessions) ends within 20n + 100 cycles of ``run_cycles``.
- Algorithm 6 on memory 5 alone, with the same setup and a budget that
  holds the doubled weight, has a ``run_cycles`` no larger than that of
  March C-.
- In a March C- run of all 16 default memories with the default budget,
  session 0 holds pass 0 of every memory. The cycles from the start of
  ``run_cycles`` to the issue of its last operation are at most 1.02 times
  the ``run_cycles`` of March C- on memory 1 alone.

ROM testing
===========

Operation
---------

A ROM is a memory with one read-only port and no other port (section 4.1).
Its content is fixed in silicon, so the block does not compare single reads.
It reads every word of the ROM in a fixed order, compacts the words into a
multiple-input signature register (MISR) in the ROM's collar and compares the
final signature with an expected signature. The expected signature is a
constant of the instance (parameter ``ROM_SIG``), one per memory, which the
integration computes from the ROM image with the script of section 23.7.

A ROM is tested in ROM sessions of its own, which follow the RAM sessions of
every run that has the ROM in its mask, whatever the algorithm. A run whose
mask holds only ROMs has only ROM sessions. The ROM sessions need no setup
field, and a ROM is not an algorithm that can be selected. They run a fixed
program of their own and never the instruction RAM, so a run of ROMs only
sets no program error (KZ_ERR_NO_END or KZ_ERR_PROGRAM), whatever the
instruction RAM and ``companions`` hold.

A ROM has no spare rows or columns and any depth, width, column mux and read
latency of the geometry table. Its port is port 0 with the pins of
``mem_req_o`` and ``mem_rdata_i``. The outputs that a ROM drives 0 in every
mode are listed in section 3, and ``we``, ``wdata`` and ``wmask`` of its
system request are ignored. In functional mode the port is transparent as
for any port that reads (section 4.3).

ROM sessions
------------

The ROMs of the mask are planned after the last port pass of the RAMs, as one
more group, in increasing index order and by the joining rule of section
14.1 under the same cap. A session never holds a ROM and a RAM, and a ROM
counts its own weight, also in a run with companions. ROM sessions are
numbered on from the RAM sessions, so ``session`` and ``session_count``
include them, and a run still has at most 48 sessions, because a ROM has
one session where a RAM can have three. The status field ``rom_session``
shows whether ``session`` is a ROM session.

Every ROM session runs the same program over its largest visited depth n:
an up element and then a down element, each with one read per step and no
write. At step k (0 to n-1) a ROM of depth D takes part when k < D. It reads
word address k in the up element and ``D - 1 - k`` in the down element, so
it reads its words 0 to D-1 and then D-1 to 0, 2D reads in all. The address
pins carry this plain word address. The setup's ``order`` and ``bg_set``
play no part, nor does the memory's scramble, which shapes only data
backgrounds. A ROM shorter than n idles with CE low past its own end in each
element.

The down element follows the up element without a cycle between them, so a
session issues its 2n reads in 2n consecutive cycles. The reads of a ROM
session take no diagnosis credit (section 11) and are never frozen. A ROM
session has no background loop and no retention pause. In the cycle after
its last read the session issues an end marker, which travels down the
pipeline to the collars of its ROMs. The first read of a ROM session is
issued exactly 6 cycles after the last operation of the session before it,
as between other sessions, also while fails of that session are still
pending. The first read of the session that follows is issued exactly 6
cycles after its last read.

Signatures
----------

The MISR of a ROM of width W has ``M = max(32, W)`` bits, the width of
section 21.5, and uses the polynomial P of width M from the table of that
section. It is cleared by ``rst_ni`` and when a run with the ROM in its mask
is accepted. For each read of the ROM in the order of section 23.2, with
read data ``d`` (W bits, with zeros above bit W-1 up to bit M-1), the MISR
``s`` takes the value

``s' = (s << 1) ^ (s[M-1] ? P : 0) ^ d``

where the shift drops bit M-1. A word is never wider than the MISR. Only the
ROM's own reads advance its MISR, so it holds its value while the ROM idles
and after its session until the next run with the ROM in its mask is
accepted.

The example below follows the MISR of a ROM of width 32 (M = 32, P =
0x0040_0007) over its first four reads, which are the words at addresses 0
to 3. The MISR starts at 0.

====  ===========  ============================  ===========
Read  d            Shifted s, feedback applied   New s
====  ===========  ============================  ===========
0     0x8000_0001  0x0000_0000                   0x8000_0001
1     0x4000_0002  0x0040_0005                   0x4040_0007
2     0x0123_4567  0x8080_000E                   0x81A3_4569
3     0xFEDC_BA98  0x0306_8AD5                   0xFDDA_304D
====  ===========  ============================  ===========

A complete example is a ROM of 64 words and width 8 in which word a holds
the value a. Its 128 reads give the signature 0x6398_14A4.

Verdict and tested bits
-----------------------

Every ROM has a tested bit (``rom_tested`` in KZ_STATUS and FAIL_MASK). It is
cleared by ``rst_ni`` and when a run with the ROM in its mask is accepted.
When the end marker of a ROM session reaches a ROM's collar, every read of
that ROM has been compacted. The collar then compares the MISR with the
ROM's expected signature. When they differ, it sets the ROM's ``fail_mask``
bit. The tested bit rises in the cycle in which the verdict reaches
``fail_mask``, so the signature is final before ``valid`` of the readout
rises. Both bits are in FAIL_MASK and KZ_STATUS at most 13 cycles after the
last read of the session is issued (8 cycles after that read drives the
memory pins), and before the run ends.

A failing ROM makes the run fail (``go`` 0) and the cluster unrepairable
(``repairable`` 0 in KZ_STATUS and STATUS) until the next run is accepted. A
ROM session compares no single read, so it writes no fail record, changes
no fail counter, gives the redundancy analyzers nothing and never reaches
the stop-on-nth condition. The rule of section 9.2 that every failing read
is recorded or counted applies to RAMs only. A ROM's ``fail_count`` stays 0.

A ROM has no analyzer, so its solution reads 0 in every field,
``spares_tested`` included, and ``solution_valid`` and ``repairable_mask``
of a ROM are always 0. Soft repair and KZ_FUSE_PGM never take a ROM. A ROM
has no repair segment.

``go`` does not require that a ROM was tested. The tester and firmware read
the tested bits beside the fail bits. A run without the ROM in its mask
clears the ROM's fail bit with the rest of ``fail_mask`` but keeps its tested
bit and its signature, so the fail bit of a ROM gives the verdict of the last
run only when that run had the ROM in its mask.

Only a ROM session that has issued its end marker makes a compare, and it
makes it also when the run is stopped or aborted after the marker was
issued. A ROM session that ends before it makes none, so the fail bits of
its ROMs stay clear and their tested bits stay 0. An abort that arrives in
the cycle in which the last read is issued therefore leaves no compare,
although every read reached the pins. These ends are an abort, a stop on the
nth fail of an earlier session that is seen after the ROM session has
started, a WS_EXTEST or WS_INTEST_RING update and ``rst_ni``. A run that
ends before its ROM sessions, by any of these or by a program error, leaves
the tested bits of its ROMs 0 and their fail bits clear as well. ``wrstn_i``
does not end a run (section 2), and a ROM session goes on through it and
compares.

A stop on the nth fail counts every cycle in which a ROM session issues
reads as one operation of the bound of section 9.3, so at most 16 such
cycles follow the operation that contained the nth fail. The cycles between
two sessions count nothing.

A run that ends early keeps the verdicts of its RAM sessions as any run
does (section 14.3). ``fail_count``, the RAM bits of ``fail_mask`` and the
records cover the operations issued, ``stop_point`` is set only by a stop
(section 9.3), ``go`` is 0, and ``stopped`` or ``aborted`` is set.

Signature readout
-----------------

The signature of one memory at a time can be read by the tester through the
data register KZ_ROM_SIG (``kz_rom_sig_dr_t``, WIR code 0xB) and by firmware
through the APB registers ROM_SIG_SEL and ROM_SIG. The two ports hold
separate selections, and neither changes the other. The fields of
KZ_ROM_SIG are listed below, bit 0 first.

=======  =========  ==========================================================
Bits     Field      Meaning
=======  =========  ==========================================================
0        valid      The tested bit of the selected memory
1        rom        The selected memory is a ROM
5:2      index      Memory index of the selection
77:6     signature  Signature of the selected ROM in bits M-1:0, 0 above
=======  =========  ==========================================================

An update of KZ_ROM_SIG sends the index in bits 5:2 of the shifted value to
the ``clk_i`` domain as the new selection, whatever the other bits hold. It
uses the crossing of the view selections (section 5.6), so the 4 WRCK cycle
spacing of that section applies among selecting updates of KZ_REPAIR,
KZ_FUSE_READ and KZ_ROM_SIG and programming requests. The selection
reaches the ``clk_i`` domain within 7 ``clk_i`` cycles of the UpdateWR edge
and is presented within 4 further cycles. The presented value travels in
the status snapshot, so a capture of KZ_ROM_SIG loads it as it was no more
than 8 WRCK cycles before the CaptureWR edge. A capture taken at least 12
WRCK cycles after the selecting update therefore shows the new index. The
tester compares the index with its selection and captures again while they
differ. The selection is held in the ``clk_i`` domain. It is memory 0 after
``rst_ni`` and is kept through ``wrstn_i``, which clears only the shift
stage of KZ_ROM_SIG. A capture after ``wrstn_i`` shows the current state of
the selection.

The signature field shows the ROM's MISR (section 23.3), into which every
read of the ROM that drives its pins is compacted, also one that reaches the
pins after an abort or a stop. With ``valid`` 1 it is the final signature of
the ROM's last complete ROM session. With ``valid`` 0 it is 0 after
``rst_ni`` and from the acceptance of a run with the ROM in its mask, follows
the reads during the ROM session and, after a session that ended early,
holds the MISR of the reads made until the next run with the ROM is
accepted. A memory that is not a ROM reads ``rom`` 0, ``valid`` 0 and a
signature of 0.

Firmware selects the memory in ROM_SIG_SEL (0x044) and reads its signature
live from ROM_SIG[0] to ROM_SIG[2] (0x048 to 0x050). ROM_SIG[i] holds
signature bits ``32*i + 31`` to ``32*i``, and ROM_SIG[2] holds bits 71:64 in
its bits 7:0 and reads 0 in bits 31:8. The fields of ROM_SIG_SEL are listed
below, and its other bits read 0.

=====  ======  ======  =======================================================
Bits   Field   Access  Meaning
=====  ======  ======  =======================================================
3:0    index   RW      Memory index of the selection
16     valid   RO      The tested bit of the selected memory
17     rom     RO      The selected memory is a ROM
=====  ======  ======  =======================================================

A write of ROM_SIG_SEL changes only ``index``, and a read that follows it
shows the new selection. Once ``valid`` is 1, neither it nor the signature
changes until ``rst_ni`` or the acceptance of a run with the ROM in its
mask, so words read while ``valid`` stays 1 belong together. With ``valid``
0 the signature can change between the reads of two words.

Other runs and events
---------------------

The kinds of run and the events below act on ROM sessions as listed.

=====================================  ==========================================================
Run or event                           Effect on ROMs
=====================================  ==========================================================
Raw run                                ROM sessions run as in any other run. ``raw`` is driven 0
                                       on a ROM.
Spare-region run                       ROM sessions are planned as usual, and every ROM idles as
                                       a memory without spare rows does (section 10.4). A ROM
                                       session then lasts 2n cycles, n being the largest mux of
                                       its ROMs, issues no read and makes no compare. The run
                                       leaves the tested bits, fail bits and signatures of its
                                       ROMs 0.
Transparent run                        ROM sessions run unchanged after the test pass of the last
                                       RAM session, with no prediction pass, no restore mark and
                                       no bubble. ``content_risk_o`` stays low in them.
Run with companions                    Companions never apply to a ROM, which has one port.
Start refused for its algorithm or     Refused whole, ROMs included, also for a mask of only
mode (sections 7 and 21.2)             ROMs. The start checks do not depend on the ROMs.
Abort from either port in a ROM        Issue stops from the cycle after the one in which the
session                                abort arrives, also in a transparent run, where
                                       ``abort_pending`` is not set. A read issued in that cycle
                                       or earlier still reaches the pins, 5 cycles after its
                                       issue, and no later one does. The run ends within 40
                                       cycles of the arrival with ``aborted`` set, and no later
                                       session starts.
WS_EXTEST or WS_INTEST_RING update     As an abort that arrives one cycle after the new
in a ROM session                       instruction reaches the ``clk_i`` domain, with
                                       KZ_ERR_SERIAL_ABORT set (section 16.2). ``content_lost``
                                       is not set for a ROM.
``rst_ni`` in a ROM session            The run stops at once with the effects of section 2, which
                                       include the tested bits, the signatures and both
                                       signature selections.
``wrstn_i`` in a ROM session           The session goes on and compares. The KZ_ROM_SIG
                                       selection is kept (section 23.5).
KZ_FUSE_PGM during a ROM session       Refused with KZ_ERR_FUSE_REFUSED and no OTP access,
                                       because a run is busy (section 19.4).
=====================================  ==========================================================

In every case above that ends a ROM session, nothing needs to be restored.
The ROMs of that session and of every later session keep their tested bits
0 and their fail bits clear.

``rom_session`` is 1 exactly when ``session`` names a ROM session of the
plan, in every state of the block. After a run that ends early, ``session``
names the session of section 14.2, so an abort or a stop that takes effect
after the status has moved on to the first ROM session leaves ``session`` on
that ROM session and ``rom_session`` 1, although the session may have issued
no read. After ``rst_ni`` both read 0.

In external test and ring test a ROM has the port 0 part of 4 + D + 3T cells
of section 16.1, with T = W. Its ``we``, ``wdata``, ``wmask``, ``spare`` and
``raw`` cells capture 0 in external test and never reach the pins, so a ring
access with the ``ce`` cell at 1 is a read whatever the ``we`` cell holds. A
ROM never has a port conflict.

Expected signatures
-------------------

The script ``rtl/pkg/kz_rom_signature.py`` computes the expected signature
of a ROM from its image with the rules of section 23.3. An image is a text
file with exactly D lines, one word per line as hexadecimal digits without a
prefix, address 0 first, and every word below 2^W. The command

``python3 rtl/pkg/kz_rom_signature.py IMAGE WIDTH``

prints the signature in hexadecimal. The integration places the signatures
in ``ROM_SIG``, whose entry m is that of memory m in bits M-1:0. The entries
of memories that are not ROMs are ignored.

The default cluster has no ROM. The layout cluster ``KZ_PNR_CFG`` has the
two ROMs below, and its signatures are in ``KZ_PNR_ROM_SIG`` of the package
``kz_rom_pkg``, which the script writes from the two images.

======  =====  =====  ===  =======  ======  ========  ================================
Memory  Words  Width  Mux  Latency  Weight  Scramble  Image
======  =====  =====  ===  =======  ======  ========  ================================
9       512    12     2    2        4       NONE      ``dv/tests/cases/rom_pnr_9.hex``
11      4,096  16     4    1        2       SWAP      ``dv/tests/cases/rom_pnr_11.hex``
======  =====  =====  ===  =======  ======  ========  ================================

Run timing and targets
----------------------

With no pause and no freeze, a run of ROM sessions only ends within the sum
of 2n over its sessions, plus 6 cycles for each session after the first,
plus 40 cycles, of ``run_cycles``. A run of RAMs and ROMs adds 6 cycles and
2n for each ROM session to the time of its RAM sessions. The ROM test of the
4,096-word ROM of the layout cluster alone therefore ends within 2n + 40
cycles of ``run_cycles``.
