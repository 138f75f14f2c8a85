==========================================
Konstanz-MBIST Implementation
==========================================

.. sectnum::

Synthesis
=========

The full block (``kz_top`` with ``KZ_DEFAULT_CFG``, 16 memories) is
synthesized for IHP SG13G2 by the stock OpenROAD flow with the slang
front end. The units listed in `Cells per unit`_ are kept as modules of
their own and everything else is flattened into them or into ``kz_top``.
``make synth`` runs the flow in ``$(BUILD)/synth``, which must lie outside
the repository, and then times the netlist at the slow corner
(``sg13g2_stdcell_slow_1p08V_125C``) with the same SDC that the flow reads.
The configuration is ``syn/config.mk``, the constraints are
``syn/kz_top.sdc`` and the timing script is ``syn/sta.tcl``. ``make synth``
is not part of the CI run because it takes one to two hours.

The target prints the summary and writes it to ``$(BUILD)/synth/summary.txt``.
The timing reports are placed in ``$(BUILD)/synth/timing``. The target fails
in each of the cases below.

- The flow or the timing script stops with an error.
- The cell count, flop count or worst setup slack is missing from the summary.
- An exception of the SDC matches no register or port.
- A path between the ``clk_i`` and ``wrck_i`` clock groups is timed without
  an exception.
- The worst setup slack at the slow corner is negative.
- A unit of `Cells per unit`_ is not a module of its own in the netlist.

Clocks
======

The clocks are listed below. All are ideal until the clock trees are built,
and the uncertainty stands for their skew and jitter.

==========  ===========  ============  ===================  ==================
Clock       Period (ns)  Source        Setup uncertainty    Hold uncertainty
==========  ===========  ============  ===================  ==================
clk_i       12.5         ``clk_i``     0.30 ns              0.05 ns
wrck_i      50.0         ``wrck_i``    0.30 ns              0.05 ns
==========  ===========  ============  ===================  ==================

The boundary cells run on the output of ``kz_clk_mux``, which is ``clk_i``
during a march and while idle and ``wrck_i`` in WS_EXTEST and
WS_INTEST_RING. The mux enables one clock only after the other side has
been seen disabled (section Clock domain crossings, WBR clock mux), so the
cells never see both. No generated clock is defined on the mux,
because clock tree synthesis in this OpenROAD stops with a segmentation fault
on a generated clock at an internal combinational pin. Both clocks propagate
through the mux gates instead, every cell is timed against both, and the
paths that mix the two at a cell are set apart by the data and output pins of
the cell registers (section 4).

The two clocks form asynchronous groups declared with ``-allow_paths``,
because a plain asynchronous group also cancels every max-delay exception
between the clocks. Each path between the groups is then covered by one of
the exceptions in section 4, and hold is not checked between them.

Port delays
===========

Every port has a minimum and a maximum delay against the clock of its
domain, as listed below. The WSP pins belong to ``wrck_i`` and all other ports
to ``clk_i``. The tester samples ``wso_o`` on the rising WRCK edge after the
falling edge that launches it.

==================================  ======  ===========  ===========
Ports                               Clock   Max (ns)     Min (ns)
==================================  ======  ===========  ===========
clk_i domain inputs                 clk_i   5.0          0.5
clk_i domain outputs                clk_i   5.0          -0.2
WSP inputs and ``wrstn_i``          wrck_i  20.0         1.0
``wso_o``                           wrck_i  20.0         -1.0
==================================  ======  ===========  ===========

Inputs are driven by ``sg13g2_buf_4`` and outputs carry a load of 20 fF. A
unit laid out on its own takes the same delays at all of its ports (section
Layout, Unit-by-unit layout).

Timing exceptions
=================

The exceptions are listed below with their reasons. A crossing is found by
the source-domain registers of its instance, because synthesis renames a
register after the port it drives.

========================  ==============================================  ==========  ==================================
Exception                 Paths                                           Value       Reason
========================  ==============================================  ==========  ==================================
Command word              WRCK registers of ``u_cmd.u_handshake``         12.5 ns     Held until acknowledged
View selection            WRCK registers of ``u_view.u_handshake``        12.5 ns     Held until acknowledged
Status mailbox            clk_i registers of ``u_mailbox.u_handshake``    12.5 ns     Held until acknowledged
Snapshot number           ``u_mailbox.number_q`` to wrck_i                12.5 ns     Equal to the held number
Record prefetch           clk_i registers of ``u_prefetch.u_handshake``   12.5 ns     Held until confirmed
Synchronizer inputs       Into the first stage of ``kz_sync``             false       Metastability resolved by stage 2
Reset inputs              From ``rst_ni`` and ``wrstn_i``                 false       Asynchronous assertion
System to memory          ``sys_req_i`` to ``mem_req_o``, and             2.0 ns      Combinational WBR mux
                          ``sys_port_req_i`` to ``mem_port_req_o``
Memory to system          ``mem_rdata_i`` to ``sys_rdata_o``, and         2.0 ns      Combinational WBR mux
                          ``mem_port_rdata_i`` to ``sys_port_rdata_o``
WBR on WRCK               clk_i into a cell on wrck_i, and back           12.5 ns     Levels and a synchronized access
WSP to WBR on clk_i       wrck_i into a cell on clk_i, and back           false       Gated by the mux state
========================  ==============================================  ==========  ==================================

The four handshake exceptions cover every word that crosses (section 5).
The snapshot number of the held status word always equals ``number_q`` of
the mailbox, because both load in the same cycle, and synthesis of the ROM
tree kept ``number_q`` alone for both, so the number bits crossed from a
register outside the handshake. The fifth exception covers them with the
limit of the mailbox. The
destination takes a word no earlier than two of its own periods after the
request toggle, so the limit of one ``clk_i`` period leaves at least one
destination cycle to spare.

The WBR runs on ``wrck_i`` only in WS_EXTEST and WS_INTEST_RING with no run
active. The ``clk_i`` signals that meet the cells are then levels, the system
pins are static, and a ring access reaches the memory through a synchronized
pulse after the cells have settled, so these paths get the crossing limit.
The WSP controls and the chain output are gated by the mux state and never
meet the cells while they run on ``clk_i``.

A path into a cell is picked by the data pin of the cell register, which ends
it, and a path out of a cell by the output pin, which starts it. The launch
and capture clocks then tell the mux state. A path that a cell launches on one
clock and another cell captures on the other matches both kinds, and the
false path takes precedence over the crossing limit. The cells of ports 1 to
3 are found by the same pattern as those of port 0. The ring-conflict flop of
each boundary register samples the cells on ``clk_i`` and has no exception
of its own. Its path from a cell on ``wrck_i`` starts at a cell output pin
and therefore takes the crossing limit of WBR on WRCK (section Multi-port
memories, Timing).

The two feedthrough limits are the share of the ``clk_i`` cycle that the block
may use between a system pin and a memory pin. Because the port delays count
inside a port-to-port max delay, the SDC adds them to the share (12.0 ns in
all).

Clock domain crossings
======================

Every word that passes between ``clk_i`` and ``wrck_i`` crosses in a
``kz_handshake``. The source writes the word into its own register and flips
a request toggle. The register does not change again until the acknowledge
toggle has come back through a two-stage ``kz_sync``, and a send while
``src_busy_o`` is high is dropped. The destination takes the word into a
second register when its synchronized request differs from the last one
taken, raises ``dst_valid_o`` for one cycle and returns the acknowledge at the
first edge with ``dst_release_i`` high. Both halves of a handshake are
cleared by either reset, because a toggle left on one side would otherwise
deliver a word or an acknowledge that was never sent.

The WRCK halves are cleared at once by ``rst_ni`` or ``wrstn_i``, so they
clear also while WRCK is stopped. The ``clk_i`` halves are cleared at once by
``rst_ni``, which also clears every register they feed. Their ``wrstn_i`` term
comes through ``kz_crossing_rst_sync``, which holds a pulse of any width for
two edges and samples it in a two-stage synchronizer, so the clear is asserted
and released at a ``clk_i`` edge, 2 or 3 edges after ``wrstn_i`` falls, and
its path is timed. The outputs of the ``clk_i`` halves (pop, command, setup,
microcode write, view selection and programming request) feed registers that
only ``rst_ni`` clears, and they therefore change only at ``clk_i`` edges.

Between the two clears a ``clk_i`` half can take a held word that the WRCK
clear has zeroed, or see the clear of a toggle as a transfer. Both reach it
through synchronizers of the same depth as its own reset, so the
``clk_i`` halves wait until the crossing reset would have cancelled them.
``kz_wsp_cmd`` and ``kz_wsp_view`` deliver a word two cycles after the take,
and ``kz_wsp_prefetch`` pops a record only when the acknowledge has been
seen at two edges. The handshake checks that follow a toggle across are made
while both sides are out of reset.

The ring access crossing of ``kz_wsp_wbr`` carries no word, and its output
reaches the CE and WE pins of the slots without a register. Both of its
halves are reset by ``rst_ni`` alone, so a wrapper reset makes no access,
and an access whose update came before the reset is performed.

The WIR bits that select the boundary register mode (serial and ring) cross
in one two-bit ``kz_sync``. A WIR update between WS_BYPASS and
WS_INTEST_RING changes both bits, and each may resolve a cycle apart, so
``kz_wsp_wbr`` takes a new pair only after two equal synchronized samples.
This adds two ``clk_i`` cycles to a mode change, except to the fall of the
boundary register select (section WBR clock mux). The mode registers take the
crossing reset, so a wrapper reset returns them to WS_BYPASS at a ``clk_i``
edge.

The instances in ``kz_wsp`` are listed below.

==========================  ===========  ====  ==============================================
Instance                    Direction    Bits  Word and release
==========================  ===========  ====  ==============================================
``u_cmd.u_handshake``       WRCK to clk  131   Command, microcode write and KZ_SETUP update
                                               stage, released at the take
``u_view.u_handshake``      WRCK to clk  10    View selection or fuse programming request,
                                               released at the take
``u_mailbox.u_handshake``   clk to WRCK  924   Status snapshot and read view, released at the
                                               take and sent again once the source is free
``u_prefetch.u_handshake``  clk to WRCK  133   Oldest fail record, released by the update
                                               that confirms it
==========================  ===========  ====  ==============================================

The handshake needs no frequency ratio of its own. Its timing is given below
for synchronizers that settle within their two stages. A first stage that
resolves late adds one cycle of its clock to the step it serves.

=========================================  =================================================
Step                                       Timing
=========================================  =================================================
Send to take                               Third rising destination edge after the send,
                                           2 to 3 destination periods
Take to ``dst_valid_o``                    The destination cycle after the take, together
                                           with ``dst_data_o``
Acknowledge to ``src_busy_o`` low          Second rising source edge after the acknowledge
Send to next send, released at the take    At most floor(3 Tdst / Tsrc) + 3 source cycles
=========================================  =================================================

From WRCK to ``clk_i`` a new send is therefore taken 3 WRCK cycles after the
last one at 80 and 20 MHz, and 4 WRCK cycles after it for any ratio above
1.5, which meets the 4-cycle spacing of command and selection updates in the
interface. From ``clk_i`` to WRCK the turnaround is 15 ``clk_i`` cycles at 80
and 20 MHz and 9 at a ratio of 2. A status snapshot taken at a ``clk_i`` edge
is shown until the next one is taken in WRCK, at most 6 WRCK cycles plus
3 ``clk_i`` cycles later. For any ratio of 2 or more this stays under the
status age of 8 WRCK cycles given in the interface.

The properties below are asserted in every instance. Each is one expression
on the signals named, so that it can also be proved on the module alone.

=========================  ==========  ==================================================
Assertion                  Clock       Property
=========================  ==========  ==================================================
``handshake_held_a``       src_clk_i   ``held_q`` is stable in every cycle that follows
                                       one with ``busy`` (``src_busy_o``) high
``handshake_ack_once_a``   src_clk_i   ``acknowledge_sync`` changes only after a cycle
                                       with ``busy`` high
``handshake_take_once_a``  dst_clk_i   No request arrives (``arrived``) while
                                       ``taken_q`` differs from ``acknowledge_q``
=========================  ==========  ==================================================

The unit testbench (``make test``, ``unit/handshake``) runs one handshake in
each direction at the three clock ratios of the serial-port bench. It checks
the take edge, the turnaround against the bound above, that every accepted
word arrives once and in order, that a dropped send leaves the held word
alone, that a held release keeps the source busy, and that a reset with words
in flight delivers nothing.

WBR clock mux
-------------

The boundary cells are clocked by ``kz_clk_mux`` in ``kz_wsp_wbr``, which
gates ``clk_i`` and ``wrck_i`` with one enable each and ORs the two. The
``clk_i`` side runs every switch as a four-phase handshake with the WRCK
side. Each enable changes on the falling edge of the clock it gates, while
that clock is low.

The select of the mux is ``select_q`` of ``kz_wsp_wbr``, a ``clk_i``
register. It is high in the cycle after one in which all of the terms below
hold.

- The WIR mode pair shows WS_EXTEST or WS_INTEST_RING (``serial``).
- The synchronized serial bit (``mode_sync[0]``) is high.
- ``run_busy_i`` is low and has been low for the last ``RUN_TAIL`` cycles.

The select therefore rises with the mode pair and falls with the
synchronized serial bit, two cycles ahead of the pair. A single falling bit
needs no pair check, because only the instructions decoded as WS_BYPASS have
the serial bit low. A WIR update that leaves WS_EXTEST or WS_INTEST_RING
while a switch to WRCK is still under way makes the mux finish that switch
before it returns, and the early fall keeps this return within 8 WRCK
cycles at a clock ratio of 2. The ring mode (``ring_q``) is registered from
the ring bit of the pair and the same select terms, so ``wbr_ring_o`` is
high only together with ``wbr_serial_o``. ``wbr_on_clk_o`` is the ``clk_i``
enable of the mux with the select low.

The registers of the mux are listed below.

===============  ======  =======  =================  ============================================
Register         Clock   Edge     Reset              Next value
===============  ======  =======  =================  ============================================
``enable0_q``    clk_i   Falling  ``rst0_ni``        High with the select, the request and the
                                                     acknowledge all low
``req1_q``       clk_i   Rising   ``switch_rst_ni``  Rises with the select high and both
                                                     ``enable0_q`` and the acknowledge low, falls
                                                     with the select low and the acknowledge high
``u_ack1_sync``  clk_i   Rising   ``switch_rst_ni``  ``enable1_q`` through two stages, whose output
                                                     is the acknowledge (``ack1``)
``u_req1_sync``  wrck_i  Rising   ``rst1_ni``        ``req1_q`` through two stages
``enable1_q``    wrck_i  Falling  ``rst1_ni``        The synchronized request
===============  ======  =======  =================  ============================================

For a switch to WRCK the select rises, ``enable0_q`` falls at the next
falling ``clk_i`` edge, and the request rises at the rising edge after it.
The request passes ``u_req1_sync``, and ``enable1_q`` rises at the following
falling WRCK edge. For the return the request falls once the select is low
and the acknowledge is high. ``enable1_q`` follows it through the same
synchronizer, and ``enable0_q`` rises at the first falling ``clk_i`` edge
with the acknowledge low again. A request is therefore never withdrawn before
it has been acknowledged, and neither enable rises before the other side has
been seen low.

The select may change at any ``clk_i`` edge, and a change during a switch
takes effect once that switch has finished. A select that falls while the
request is on its way keeps the request high until ``enable1_q`` has risen
and has been acknowledged, and the mux then returns to ``clk_i``. A select
that rises again during a return raises a new request as soon as the
acknowledge has fallen, and ``clk_i`` is not enabled in between. The longest
return to ``clk_i`` therefore follows a select that falls just after the
request has risen, because the handshake then runs in both directions.

The resets of the mux are listed below.

=================  =============================  =============================================
Port               Reset in ``kz_wsp``            Clears
=================  =============================  =============================================
``rst0_ni``        ``rst_ni`` on ``clk_i``        ``enable0_q``, so the output has no clock
``rst1_ni``        ``rst_ni`` or ``wrstn_i`` on   ``u_req1_sync`` and ``enable1_q``, without a
                   WRCK, asserted at once         WRCK edge
``switch_rst_ni``  ``clk_i`` crossing reset       ``req1_q`` and ``u_ack1_sync``
=================  =============================  =============================================

``switch_rst_ni`` and ``rst1_ni`` must be asserted as a pair. Every
assertion of ``switch_rst_ni`` must begin while ``rst1_ni`` is asserted, and
``rst1_ni`` must hold until ``switch_rst_ni`` has begun. The request and the
acknowledge are then cleared only with the WRCK side clear, and the WRCK
side stays clear after ``rst1_ni`` because no request is made in the switch
reset. A switch reset with ``enable1_q`` high would let ``enable0_q`` rise
while WRCK is still enabled. A lone ``rst1_ni`` pulse would drop the
acknowledge while the request is still high, so the ``clk_i`` side would take
the switch as finished while the WRCK side takes the request again.
``rst0_ni`` must be asserted only together with the two other resets.

In ``kz_wsp``, ``rst_ni`` asserts all three resets at once. ``wrstn_i``
asserts ``rst1_ni`` at once and the crossing reset at the second or third
rising ``clk_i`` edge, at most 37.5 ns later at 80 MHz. ``rst1_ni`` is held
until the second rising WRCK edge after ``wrstn_i`` rises, which is at least
one WRCK period (50 ns at 20 MHz) after the rise, so both halves of the rule
hold at 80 and 20 MHz. At a clock ratio of 2 the margin between the two is
small, and the modes proof (section Formal proofs), which runs WRCK at 4 to 6
``clk_i`` periods, does not cover that ratio. With WRCK stopped, ``wrstn_i``
clears ``enable1_q`` at once and ``rst1_ni`` stays asserted. The crossing
reset then clears the select, the request and the acknowledge, and
``enable0_q`` rises at the next falling ``clk_i`` edge.

The assertions of the mux are listed below. Both are checked at rising
``clk_i`` edges outside the ``rst0_ni`` reset. The ``kz_clk_mux`` proof
checks the same two properties in every global step, together with the
phase and settle properties of its row in section Proof results.

=========================  ==================================================
Assertion                  Property
=========================  ==================================================
``clk_mux_both_a``         ``enable0_q`` and ``enable1_q`` are never high
                           together
``clk_mux_req_enable0_a``  ``req1_q`` and ``enable0_q`` are never high
                           together
=========================  ==================================================

The unit testbench of the mux (``unit/clk_mux``) runs ``clk_i`` at 80 MHz
and WRCK at half periods of 25.3, 12.5, 13.1, 25.0 and 27.5 ns. WRCK is
restarted at a new phase for every trial. The select changes just after a
rising ``clk_i`` edge, as the register in ``kz_wsp_wbr`` does. The cases
are listed below.

- Four switches in each direction at 17 phases for each half period.
- A select pulse of each length from 1 to 40 ``clk_i`` cycles, from
  ``clk_i`` and from WRCK, at 17 phases for each half period.
- A random select over 40,000 ``clk_i`` cycles for each half period, mostly
  in short levels. The seed is taken from ``+seed`` and is 1 by default.
- ``rst1_ni``, then ``switch_rst_ni`` 1 to 4 ``clk_i`` edges later, with
  a request stopped on its way to ``enable1_q`` or with the mux settled on
  WRCK. WRCK is stopped in one half of these trials and running in the
  other.
- ``rst0_ni`` together with the two other resets, in four states of the
  mux.

Every output phase must last at least half a ``clk_i`` period, every rising
output edge must be a rising edge of the enabled source, and the enables
must never be high together. The phase check is off around the reset
trials, because a reset may cut a phase short. After each select change the
mux must reach the selected source within 5 WRCK periods plus 6 ``clk_i``
periods (the settle bound, two request edges of 2.5 WRCK cycles and two
acknowledges of 3 ``clk_i`` cycles) and stay there while the select holds.
A fall of the select with the mux settled on WRCK must bring it back on
``clk_i`` within 8 WRCK cycles. After a switch reset it must be back on
``clk_i`` within 8 ``clk_i`` cycles, make no WRCK enable for 20 WRCK cycles
after the releases and then switch in both directions. No output edge may
come in ``rst0_ni``.

The figures printed by a run with seed 1 are listed below.

=======================================  ==========================================
Figure                                   Value
=======================================  ==========================================
Trials                                   85 switch, 6,800 pulse, 780 reset
Random select                            7,473 changes, 3,168 settled levels,
                                         1,512 returns from WRCK
Worst settle                             0.93 of the bound (306.2 ns of 328.0 ns)
Worst return from a settled WRCK         4.05 WRCK cycles (half period 13.1 ns)
Worst return after ``switch_rst_ni``     0.49 ``clk_i`` cycles
Shortest output phase, switch trials     6.25 ns
=======================================  ==========================================

The serial port bench (``unit/wsp``) runs ``kz_wsp`` with WRCK at 20 MHz
and ``clk_i`` half periods of 6.25, 12.5 and 11.9 ns. Its WIR sweep updates
the WIR to WS_EXTEST or WS_INTEST_RING and then scans WS_BYPASS with an
update 4 to 10 WRCK cycles later. In one set of cases ``run_busy_i`` falls
at each ``clk_i`` edge from the first update to 14 edges past the second.
In the other no run is busy, and the WRCK phase against ``clk_i`` is moved
in eight steps. Both enables of the mux are checked at every change.
``wbr_on_clk_o`` must be high within 8 WRCK cycles of the second update, and
without a run the WRCK enable must be high at the 8th rising WRCK edge after
the first update when the second comes later. The bench also counts rising
WBR clock edges inside its two ``rst_ni`` pulses, which must be none, and
requires the return to ``clk_i`` within 8 ``clk_i`` cycles of ``wrstn_i``
with WRCK stopped.

The sweep results of a run on the same tree are listed below, as the latest
return to ``clk_i`` after the second update. No case was late and none had
both enables high.

=====================  ======  ===============================  ===============================
``clk_i`` half period  Cases   Return with a run (WRCK cycles)  Return without (WRCK cycles)
=====================  ======  ===============================  ===============================
6.25 ns                700     6.11                             3.12
12.5 ns                504     7.70                             4.74
11.9 ns                520     7.68                             4.69
=====================  ======  ===============================  ===============================

Three top-level tests load the same update pairs through the serial port
of the whole block, with WRCK periods of 50.0 to 54.9 ns. In
``wbr_switch_run_gap`` a MATS+ run on memory 8 is busy when WS_EXTEST or
WS_INTEST_RING is loaded, and WS_BYPASS, KZ_STATUS or KZ_SETUP follows 4 to
10 WRCK cycles later. The first update is swept from two ``clk_i`` cycles
after the natural end of the run to where the abort decides the end.
``wbr_switch_run_gap_tail`` does the same for gaps of 4 to 6 WRCK cycles on
memories with a longer run tail, and ``wbr_switch_no_run`` loads the pairs
with no run. A gap of 4 WRCK cycles shifts only three WIR bits, so WS_BYPASS
is the only instruction that follows there. After every case STATUS is read
over APB, and ``wbr_on_wrck`` must be clear in every read that starts 8 WRCK
cycles or more after the second update. A RUN update at that 8th edge must
not be refused with KZ_ERR_START_NOT_READY, and its run must match the
reference model. The aborted run must report KZ_ERR_SERIAL_ABORT. The two run
tests fail on the mux of version 1.3 before the handshake, through
``clk_mux_both_a``, in 42 to 53 of their 137 to 177 cases.

Timing run
==========

The timing script reads the slow-corner Liberty, the netlist the flow wrote
and the SDC. It records the cell and flop counts of the netlist as
synthesized, then buffers high-fanout nets with ``repair_design
-pre_placement`` and times the result. The buffering is needed because ABC
leaves register outputs with over a thousand loads unbuffered, and the layout
flow buffers them after placement. The slack given by ``make synth`` is therefore the slack after
that buffering.

Note that the run has no wire parasitics, so wire delay is not included.
Recovery and removal checks are switched off, because the reset nets are not
buffered before placement. Hold and the fast corner are not checked by
``make synth``.

Results
=======

The figures below were measured by ``make synth`` on the complete block with
the redundancy analyzer, the fuse path, the session planner, the APB3 slave
and the WBR clock mux. The last column is the multi-port tree of version 1.2
and the column before it version 1.1 with the APB read multiplexer driven
from the registered decode. The first two runs are on the block before the
repair chain, the handshake crossings and the line-table analyzer, with a
flat netlist and with the units kept. The third is on the block with all
three. The fourth is version 1.0 with the one-wait-state APB slave and the
SDC of the layout, in which both clocks propagate through the WBR clock mux.
Every SDC lookup matched, every crossing path had an exception and no
endpoint failed 80 MHz at the slow corner.

=================================  ==========  ==========  ==========  ==========  ==========  ==========
Figure                             Flat        Units kept  Reworked    1.0         1.1         1.2
=================================  ==========  ==========  ==========  ==========  ==========  ==========
Cells as synthesized               498,144     343,903     206,106     207,031     218,554     264,435
Buffers among them                 271,554     117,217     42,868      42,957      45,235      72,816
Flops                              39,427      39,730      35,012      35,014      37,505      40,675
Latches                            0           0           0           0           0           0
Worst setup slack, slow corner     +0.445 ns   +0.720 ns   +0.720 ns   +1.380 ns   +1.380 ns   +1.380 ns
Worst setup slack, clk_i paths     +3.455 ns   +5.300 ns   +5.300 ns   +5.300 ns   +5.300 ns   +5.300 ns
Worst setup slack, wrck_i paths    +4.163 ns   +4.054 ns   +4.054 ns   +4.054 ns   +4.038 ns   +4.128 ns
Worst setup slack, feedthrough     +0.445 ns   +0.720 ns   +0.720 ns   +1.380 ns   +1.380 ns   +1.380 ns
Worst setup slack, crossings       +6.263 ns   +6.539 ns   +6.539 ns   +6.539 ns   +6.539 ns   +6.382 ns
Failing endpoints                  0           0           0           0           0           0
Run time on a shared machine       3,109 s     6,527 s     2,382 s     2,215 s     1,517 s     7,451 s
Cores                              4           2           2           2           2           2
=================================  ==========  ==========  ==========  ==========  ==========  ==========

Version 1.3, the ROM tree on the default cluster (which holds no ROM), gave
275,092 cells as synthesized, 75,334 of them buffers, 42,088 flops and no
latch, in 2,156 s on four cores beside a CI run. Its worst setup slack is
+1.380 ns on the feedthrough budget, +5.300 ns on ``clk_i`` paths,
+4.050 ns on ``wrck_i`` paths and +6.347 ns on crossings, with no failing
endpoint. Its first timing step found 7 crossings without an exception, the
snapshot number bits of the status mailbox (section Timing exceptions).
The timing step was run again on the same netlist with the corrected SDC
and found 15,823 crossing endpoints and none without an exception. The
analyzers of memories 3, 7 and 12 take 13,531, 11,599 and 13,008 cells, the
largest with 2 and 2 spares is memory 9 with 3,835, and ``kz_wsp`` takes
9,608 cells and 3,445 flops with the ROM signature in its mailbox. The
synthesis stage of the layout flow on ``KZ_PNR_CFG`` of version 1.3, with
its two ROMs, gave 142,202 cells (78,167 buffers, most of which the
floorplan removes) and 18,871 flops in 407 s.

The run of version 1.3 with the four-phase handshake of the WBR clock mux
(RTL of commit 4bbc58d) took 1,873 s on four cores beside two-core builds. It gave 274,004 cells as synthesized (75,214
buffers), 42,100 flops and no latch. Its worst setup slack at the slow
corner is +1.380 ns on the feedthrough budget, +5.213 ns on ``clk_i``
paths, +4.076 ns on ``wrck_i`` paths, +6.580 ns from ``clk_i`` to
``wrck_i`` and +6.347 ns from ``wrck_i`` to ``clk_i``. No endpoint fails,
and the 15,823 crossing endpoints all have an exception. The analyzers of
memories 3, 7 and 12 take 13,432, 11,815 and 12,593 cells, the largest with
2 and 2 spares is memory 9 with 3,695, and ``kz_wsp`` takes 9,765 cells and
3,457 flops. The synthesis stage of layout run K gave ``KZ_PNR_CFG``
142,527 cells (78,371 buffers) and 18,885 flops in 186 s.

The run of version 1.2 was made on the RTL of the multi-port tree as it is
released, on a machine that also ran a regression, which explains its run
time. Its summary (``$(BUILD)/synth/summary.txt``) gives 45,881 cells,
27,581 buffers and 3,170 flops more than version 1.1. An earlier run on the
tree before the assertions of the design review (commit 30d2648) gave
264,747 cells and the same slack figures, and the per-unit figures of this
section come from it. The two differ by at most 135 cells per unit
(``kz_diag``), within the spread of the flow. The worst slack stays at +1.380 ns on
the feedthrough budget, which paths of port 0 (``sys_req_i`` to
``mem_req_o``) and of ports 1 to 3 (``sys_port_req_i`` to
``mem_port_req_o``) reach alike. The ``clk_i`` paths keep +5.300 ns. The
worst crossing fell from +6.539 ns to +6.382 ns, on a path from a boundary
cell of memory 6 on ``wrck_i`` to ``mem_req_o`` under the exception WBR on
WRCK. The crossing check found 13,665 crossing endpoints (13,094 in version
1.1) and none without an exception, and no SDC lookup was left unmatched.
The setup check of the timing run of version 1.2 before memories 11 and 14
became register files reported 2,241 register clock pins that
see both clocks, one for every bit of the boundary register. Before the
fanout buffering of the timing run the worst slack was -429.152 ns
(-410.095 ns in version 1.1), and the buffering inserted 26,201 buffers,
which took the netlist to 290,636 cells (26,187 and 290,934 in the run on
30d2648).

The tightest unit of version 1.2 is ``kz_sched``, whose worst path into its
registers starts at ``penable_i`` and has +1.959 ns of slack through 31
levels (+2.371 ns in version 1.1). The figures per unit are written to
``$(BUILD)/synth/timing/unit_slack.txt``. The cells of version 1.2 are
given per unit in `Cells per unit`_, with the reasons for what grew.

The run of version 1.0 took 2,215 s beside two layout runs, with a peak of
873 MB in Yosys. Against the reworked run, ``kz_fuse`` grew to 14,411 cells,
``kz_sched`` to 2,847 and ``kz_apb`` fell to 3,093. The analyzers of
memories 3, 7 and 12 take 13,477, 12,170 and 12,692 cells, and the largest
with 2 and 2 spares is memory 9 with 3,775.

An earlier run on the complete block failed by 18.464 ns (353 endpoints),
almost all in the pre-decode of ``kz_bira``, which searched the failing bits
one after the other with a running count. The search was split into a
per-group stage and a merge stage, and the start checks of ``kz_sched`` now
take the WBR clock mux state from a register instead of the mux output,
which is launched on the falling edge of ``clk_i``.

The redundancy analyzers accounted for most of the cells of the first two
runs, because each of the 29 sub-analyzers of a memory with 4 spare rows and
4 spare columns held its own row addresses, bit positions and comparators.
In the reworked block the sub-analyzers keep masks into a row table and a
column table per memory, whose entries are compared once per read and freed
when no live sub-analyzer points at them, and the 4 and 4 pair carries 14
order strings instead of 29. Up to 2 spare columns the failing bit positions
come from a lowest-bit and a highest-bit encoder in the first pre-decode
stage, and above that from the two-stage group search. The cells of every
analyzer are given in the per-unit table below.

Redundancy analyzer
===================

Modules
-------

Each analyzer is one ``kz_bira`` instance in its slot. The steps of the
analysis sit in modules of their own below it, which synthesis flattens into
``kz_bira``, so the per-unit cell table counts them with the analyzer. The
modules are listed below.

==================  ==========================================================
Module              Content
==================  ==========================================================
``kz_bira``         Run state, held lines, pre-decode, decoded operation,
                    verdict steps and solution register
``kz_bira_find``    Failing bit positions of one read
``kz_bira_spares``  Spare-row records, main-array column flags, spare-row
                    check words and spare usability
``kz_bira_lines``   Row and column tables
``kz_bira_sub``     One sub-analyzer
``kz_bira_select``  First fitting sub-analyzer, new lines in entry order and
                    their assignment to the spares
==================  ==========================================================

The verdict steps are counted in ``kz_bira``. ``kz_bira_select`` registers
its choice in the select step and gives the repair in the assign step, in
which ``kz_bira`` loads it into the solution.

``kz_bira_spares`` asserts that a record fills from slot 0, never holds a
bit twice and stays empty for a spare row that the memory lacks.
``kz_bira_select`` asserts that a repair uses no faulty spare row and no
unusable spare column, assigns every new line and holds no row or data bit
twice.

Repair rate at the widest geometry
----------------------------------

``make bira-rates`` runs the analyzer unit testbench on the geometry of
memory 3 of ``KZ_DEFAULT_CFG``, 1,024 words of 72 bits with a mux of 4, for
every spare pair from 0 and 0 to 4 and 4. The map generator, its seeds, the
exhaustive allocator and the target of 95% of 1,000 repairable maps are
those of ``make test``. The run prints every miss and every pair below the
target, and it fails on either of these or on a mismatch against the
reference model. It is not part of ``make test`` or of the CI run, because
it took 1,213 s on the shared machine with its build, of which the
simulation took 863 s (696 s of processor time), and the CI time budget on
two cores cannot hold it.

The rates measured by ``make bira-rates`` are listed below.

=====  =====  ==========  ========  =======
Rs     Cs     Repairable  Repaired  Rate
=====  =====  ==========  ========  =======
0      0      1,000       1,000     100.0%
0      1      1,000       1,000     100.0%
0      2      1,000       1,000     100.0%
0      3      1,000       1,000     100.0%
0      4      1,000       1,000     100.0%
1      0      1,000       1,000     100.0%
1      1      1,000       993       99.3%
1      2      1,000       981       98.1%
1      3      1,000       989       98.9%
1      4      1,000       993       99.3%
2      0      1,000       1,000     100.0%
2      1      1,000       999       99.9%
2      2      1,000       993       99.3%
2      3      1,000       984       98.4%
2      4      1,000       985       98.5%
3      0      1,000       1,000     100.0%
3      1      1,000       999       99.9%
3      2      1,000       990       99.0%
3      3      1,000       985       98.5%
3      4      1,000       980       98.0%
4      0      1,000       1,000     100.0%
4      1      1,000       999       99.9%
4      2      1,000       987       98.7%
4      3      1,000       983       98.3%
4      4      1,000       960       96.0%
=====  =====  ==========  ========  =======

Every pair meets the target, and the lowest rate is 96.0% at 4 and 4. Against
an allocator that may also use a faulty spare row whose failing bits the
chosen columns cover, the lowest rate is 94.86%, also at 4 and 4.

Repair chain
============

The repair registers are built as a serial chain in ``kz_fuse_chain``. Each
memory with spares has one ``kz_fuse_seg``, which holds the shift stage and
the update stage of its segment, and a memory without spares has none. Only
the one-bit chain link and the shift, capture and update controls run from
the repair controller (``kz_fuse``) to the segments. The capture value of a
segment is formed from the solution of its own analyzer and from its own
update stage.

The staging register sits beside the chain, as one slice per memory in the
chain layout. The power-up decoder (``kz_fuse_load``) writes a whole slice
for each record entry, and the record builder (``kz_fuse_rec``) reads the
slices in parallel. Chain and staging register hold three flops per chain
bit, which is 1,662 flops for the 554-bit chain of the default cluster.

A soft repair captures into the shift stages instead of shifting the chain.
A shift would hold the repair pins back by the full chain length, while the
specification and firmware expect them to change in the second cycle after
the request. A burn rotates the chain before its first program, so the
staging register is complete when the record builder starts and the
programs still follow one another every ``L + 3`` cycles.

Concurrent assertions in ``kz_fuse`` check that every load shifts exactly
the chain length, that the segment of a released memory without an owner
never changes, and three properties of the OTP program path. No program is
issued while the OTP is busy, before ``ready`` or during the load. No word
is programmed outside the slot of the burn. The commit word is programmed
only after every record word of the slot has read back equal, which a
bookkeeping block watches at the OTP ports alone. These properties are
checked in simulation and proved as described in section Formal proofs.

The reworked column of the synthesis results includes the chain.

Transparent marches
===================

A transparent run reuses the op stream, the bus and the collars of every
other run. The units share its work as listed below.

==========  ==================================================================
Unit        Transparent work
==========  ==================================================================
kz_sched    Start checks, two sequencer starts per session (prediction and
            test), abort routing, ``content_lost`` and the new status fields
            (``kz_sched_status``)
kz_seq      Skipped element 0, read-only prediction pass, test-pass bubbles,
            deferred abort, pass-end op, ``risk_o``
kz_bus      ``pass`` and ``first`` in the op payload, ``pass_end`` beside
            ``valid``, verdict return stages
kz_agen     ``first``, ``pass`` and ``pass_end`` at S3
kz_collar   Base register, MISR, predicted signature and verdict at S8
kz_slot     Write data from the base register for the input cells
kz_diag     Verdicts into ``fail_mask``, pass-end op counted in flight
kz_bira     ``valid`` cleared on a transparent start
==========  ==================================================================

Sequencer
---------

The prediction pass removes the write nibbles of an element when the element
is taken into the slot register, so the issue path sees a packed list of
reads and loses no cycle. The slot register also holds two flags computed at
fill time, "element holds a write" and "restore". In the test pass a 3-bit
counter holds issue for ``KZ_TM_BUBBLES`` cycles after op index 0 of an
element with a write. A command abort in the test pass is kept in a pending
flag and acts as a stop when the last op of an element with the restore mark
is issued. ``abort_now_i`` and ``stop_i`` act at once.

The pass-end op leaves the issue register with ``valid`` low in the cycle
after the last op of a pass that ended at its end instruction. It is not
issued after an abort, so an aborted session gives no verdict. ``risk_o`` is
set by the first write of a test pass and falls ``KZ_MEM_CYCLE + 1`` cycles
after the last op of an element with the restore mark, one cycle after that
op's write has been applied at the pins. A start or done in the middle of
that count does not cut it short.

Scheduler
---------

The scheduler starts the test pass in the done cycle of the prediction pass
through the path that starts a new session, so both passes of a session are
6 cycles apart like two sessions. A session's memory mask reaches the slots
two cycles after the sequencer start. The pass-end op of the previous pass
arrives at the address generators one cycle after its last op and must still
find the memories of its own session testing.

Command aborts go to the sequencer's ``abort_i``, which defers them in a test
pass. Serial aborts (WS_EXTEST or WS_INTEST_RING loaded while busy) go to
``abort_now_i``. ``content_lost`` is a sticky register beside the status. It
takes every ``fail_mask`` bit that rises during a transparent run and the
session mask when a serial abort arrives in a test pass, counted from the
sequencer start of the test pass to its done cycle.

Collar
------

The expected-data descriptor carries a compared read (``read``) in other
runs and a compacted read (``sign``) in transparent runs, so the compare,
the fail buffer and the analyzer intake see no read of a transparent run. At
S7 a first read loads the base register with the read data XOR the solid
pattern of its lane values, and every read of the memory advances the MISR
by one step of the polynomial of ``kz_misr_pkg``. The MISR is cleared by the
run's flush and after every pass end. The predicted register is reset only,
because every prediction pass writes it before its test pass compares it.
The verdict is registered at S8 beside ``fail_o``, crosses the two return
stages of the bus and sets ``fail_mask`` in ``kz_diag`` one cycle later.

The slot XORs the base register into the write data that the address generator
gives the writing port, which for a solid background is ``D(v)``, before the
input cells take it at S4. With B = 4 a write reaches S3 in the cycle after
its first read has loaded the base register.

Multi-port memories
===================

A port pass runs as a session of its own, so the sequencer, the bus and the
session mechanics are those of single-port memories. Inside the slot the pass
number selects the ports that are driven, and a companion read is issued on a
second port in the cycle of its op. The collar compares the companion in a
second path and returns a second fail bit beside the first, which the
diagnosis unit treats as a further read of the same op. The units share the
work as listed below.

=============  ==============================================================
Unit           Multi-port work
=============  ==============================================================
kz_agen        Ports of the pass, companion decision and address, one request
               per port at S3
kz_wbr         Cells of ports 1 to 3, ring-conflict check
kz_slot        Pins of ports 1 to 3, row of the read port for the repair
               compare, port-clash assertion
kz_collar      Read-port select, companion compare, fail buffer of 2Q entries
kz_bus         Companion fail bits through the return stages
kz_seq         Companion fields beside the ops, credit for companions,
               program error
kz_seq_fetch   Companion RAM, companion words of the ROM, program checks
kz_sched       Start checks, companion permission, port pass of each
               session, ring-conflict and program errors
kz_sched_plan  Sessions planned pass by pass, doubled weights
kz_diag        Two fail bits per memory, port and companion fields of the
               records
kz_wsp         Companion select of microcode writes, ``companions`` setup bit
kz_apb         Companion window, SETUP bit 10, STATUS fields
kz_top         Ports 1 to 3 of every memory, OR of the ring conflicts
=============  ==============================================================

ROM testing
===========

A ROM session uses the op stream, the bus and the pass-end op of transparent
runs. The units of the slot, the verdict and the readout take the work listed
below.

==========  ==================================================================
Unit        ROM work
==========  ==================================================================
kz_wbr      Port 0 cells of a ROM as for a writing port, pins other than CE
            and the address driven 0, write cells capture 0
kz_collar   ROM MISR, tested and failed bits, verdict at S8
kz_slot     ROM session level, run start from ``bira_ctl_i``, no analyzer
kz_diag     No credit, slot or count for the reads of a ROM session, credit
            checks that pass the end marker of a ROM session
kz_wsp      KZ_ROM_SIG, selection through the view crossing, presented value
            in the snapshot
kz_apb      ROM_SIG_SEL, ROM_SIG and ``rom_tested`` in FAIL_MASK
kz_top      ``ROM_SIG``, ``rom_tested`` of the slots to the scheduler,
            ``run_cfg.rom`` to the sequencer, repair pins of a ROM at 0
==========  ==================================================================

The collar of a ROM carries two markers beside the expect pipeline, a read
and an end marker of a ROM session, so both reach S7 with the read data of
their op. A read advances the MISR, and the end marker compares it with
``SIGNATURE``, sets the tested bit and ORs a mismatch into the failed bit. A
mismatch also raises the verdict at S8, which sets ``fail_mask`` in
``kz_diag`` 12 cycles after the last read was issued. The acceptance of a
run with the ROM in its mask clears the MISR and both bits. The run flush
leaves them alone, so the signature is kept after the session. A ROM
collar never sets ``read`` or ``sign`` in its descriptor, so it compares no
read, pushes no fail and takes no part in a transparent pass.

Only the end marker makes a compare. It is issued by the sequencer after the
last read of a session that ran to its end, so an abort, a stop on the nth
fail, a serial abort and ``rst_ni`` give none. The slot passes the end
marker on only with ``spare_region`` low, because a ROM reads nothing in a
spare-region run. The reads of a ROM session take no diagnosis credit, and
the intake gives them no slot, while the end marker takes one as in a
transparent run. They keep ``idle_o`` low while they are in flight. The end
marker is issued without credit, also behind a queue that RAM fails of the
session before have filled, so the bound of the pending count allows one
entry more while a marker of a ROM session is in flight.

The serial port and the APB slave hold separate selections. The serial
selection travels with a third kind bit in the view crossing and is held on
``clk_i`` in ``kz_wsp_view``, reset by ``rst_ni`` only. ``kz_wsp`` registers
the presented value (``kz_rom_sig_dr_t``) one cycle later and sends it to
WRCK beside the status in the snapshot word. ``kz_apb`` reads the signature
of its selection in the first access cycle into the registered read data.

Pipeline stages
---------------

S0 is the issue register of the sequencer, and the fail bits of an op reach
``kz_diag`` at S10 (``KZ_FAIL_LAT``). The decisions that the feature adds are
made in the stages listed below.

==============  =============  ===============================================
Stage           Unit           Decision or work
==============  =============  ===============================================
Walker          kz_seq_fetch   Companion word read with its instruction,
                               fields past the op count dropped, program
                               checks
S0              kz_seq         Companion kind and polarity into the op, port
                               pass and kind into the context, credit for an
                               op with a read or a companion field
S3              kz_agen        Write, read and companion port of the pass,
                               companion issued or not and its address, the
                               requests of all ports registered
S4              kz_wbr         Input cells of every port loaded
S6 or S7        kz_collar      Output cells of the read port and of the
                               companion port selected, at S6 with a register
                               to S7 for latency 1 and at S7 for latency 2
S7              kz_collar      Primary and companion compare
S8              kz_collar      ``fail_o`` and ``comp_fail_o`` registered, both
                               syndromes pushed into the fail buffer
S10             kz_diag        Both bits counted, stop-on-nth window in record
                               order, both bits into the pending entry
Grant           kz_diag        Head walk over 32 positions, one grant a cycle
Record stage 1  kz_diag        Port, companion flag and step of the
                               companion address
==============  =============  ===============================================

No stage gains a cycle. The companion is decided and addressed in the logic
in front of the ``kz_agen`` output register, beside the primary address, and
leaves S3 in the same register. The companion compare runs beside the
primary compare at S7. In the sequencer the companion fields enter the slot,
element and candidate registers in the same cycles as the ops, so the issue
path only adds a kind compare to the credit check, which still gates the
load of the issue register alone. The program checks run in the walker ahead
of issue, and an element that fails them is placed in the slot as an error
entry. The error entry acts like an end, in the first cycle without a
candidate op, so a legal program loses no cycle between elements or on a
change of direction.

The ring-conflict check is not part of the op pipeline. It samples the input
cells in each ``clk_i`` cycle, as described under Boundary register below.

Registers
---------

The registers that the feature adds are listed below. A register marked
"companion slots" exists only where the memory takes companions
(``kz_takes_companion``), and one marked "two readers" only where two ports
can read (``kz_two_readers``). In the other slots the companion descriptor
of ``kz_agen`` and ``comp_fail_q`` of the collar hold a constant 0, and so
does ``conflict_q`` in a slot with one port.

=============  ==========================  ====================================  ================
Unit           Register                    Content                               Present in
=============  ==========================  ====================================  ================
kz_agen        ``port_q`` of ports 1 to 3  Requests of ports 1 to 3 at S3        Ports present
kz_agen        ``read_port_q``,            One-hot read and companion port       Every slot
               ``comp_port_q``
kz_agen        ``comp_read_q``,            Companion descriptor at S3            Every slot
               ``comp_pol_q``,
               ``comp_row_q``,
               ``comp_col_q``
kz_wbr         ``g_port[1..3]`` cells      Input and output cells                Ports present
kz_wbr         ``conflict_q``,             Conflict sample, refused access       Every slot
               ``ring_conflict_q``
kz_collar      ``read_port_q``             Read port up to the select stage      Every slot
kz_collar      ``comp_q``, ``port_q``      Companion descriptor and port         Companion slots
kz_collar      ``align_q`` of the          Companion data aligned to S7          Companion slots
               companion                                                         of latency 1
kz_collar      ``comp_fail_q``             Companion fail bit at S8              Every slot
kz_collar      Second fail-buffer bank     Q syndromes of the tested width       Two readers
kz_bus         ``comp_fail_q``             Two return stages of 16 bits          Instance
kz_seq         ``slot_comps_q``,           Companion fields of the slot, the     Instance
               ``elem_comps_q``,           element and the candidate op
               ``cand_comp_q``
kz_seq         ``port_pass_q``,            Pass and permission of the run,       Instance
               ``comp_allowed_q``,         first element after a start or a
               ``walk_first_q``,           loop jump, program error pulse
               ``error_q``
kz_seq_fetch   ``u_comp_ram``              32 companion words of 24 bits         Instance
kz_sched       ``ucode_comp_q``            Companion select of a microcode       Instance
                                           write
kz_sched_plan  ``double_q``, ``pass_q``,   Doubled weights, pass being planned,  Instance
               ``first_q``, ``spare_q``    first session of each pass, spare
                                           region for the depth
kz_sched_plan  ``session_q`` per pass      Session of each memory in each of     Instance
                                           its passes
kz_diag        ``comp_bits`` of the        Companion fail vector of each         Instance
               pending entries             pending op
kz_diag        ``grant_comp_q``,           Companion bit of the grant and of     Instance
               ``ctx_comp_q``              the record line
kz_apb         ``setup_q.companions``      SETUP bit 10                          Instance
=============  ==========================  ====================================  ================

The shared types also widen registers that exist already. The fail counters
and the stop count have 27 bits, the session number 6 bits, the context of
an op carries its port pass and companion kind, and the record holds 133 bits
with its port and companion flag.

Address generator
-----------------

``kz_agen`` turns the port pass into three one-hot port sets, taken from
constant tables that the pass functions of ``kz_pkg`` fill at elaboration
(``WRITE_PORTS``, ``READ_PORTS`` and ``COMP_PORTS``). A pass number that the
memory lacks takes the ports of pass 0, and ``a_pass_range`` asserts that an
active op never carries one. Two further tables tell, for each pass, whether
a companion may ride beside a write and beside a read. Both are set only
where the memory takes companions and the companion port differs from the
port of the op.

A companion is issued when the op is active at the memory, the table allows
it, its kind is next at a step below the memory's last step or same beside a
read, and the run is neither raw, spare-region nor transparent. A next
companion takes its address from a second copy of the main-array mapping at
step k+1 in the element's order, with its own row and column bits for the
background. A same companion takes the address and bits of the op.

The requests of all ports are formed in one loop. The primary port takes the
address, data, mask and ``spare_row`` of the op. The companion port takes its
own address with CE high, WE low, mask 0 and ``spare_row`` 0. A port that
cannot write has WE, data and mask forced to 0, ``raw`` exists on port 0 only,
and ports that the memory lacks are 0. Address and data of a port change only
on an active step, as on port 0.

The two accesses of one op never meet on one word, because a same companion
is never issued beside a write and a next companion addresses the following
step. ``a_port_clash`` checks this at the output register, and
``a_two_writes``, ``a_we_without_ce`` and ``a_step_past_depth`` check every
port.

Boundary register
-----------------

Port 0 keeps the segment of a single-port memory. The cells of ports 1 to 3
follow in port order, each port with ``ce``, ``we`` where it writes, the D
address bits, data and mask where it writes and ``spare_row`` where the
memory has spare rows, and then its read data where it reads. The cell
offsets and the segment length are computed at elaboration
(``port_offset``), and each port has its cells in a generate block of its own
(``g_port``). Port 0 of a register file keeps its read-data cells, but its
system read data is 0 because the port cannot read. The mode levels apply to
all ports at once.

The ring-conflict check compares the input cells of every pair of ports.
A pair conflicts when one port has ``ce`` and ``we`` at 1, the other has
``ce`` at 1, and both hold the same address and, where the memory has spare
rows, the same ``spare_row``. The result is registered on ``clk_i`` in
``conflict_q``, and the pins of an access cycle are driven only while
``conflict_q`` is low, which keeps the compare off the CE path. The access
pulse follows the last cell change by several ``clk_i`` cycles, because the
update behind it passes a synchronizer first, so the sample it uses has
settled. ``ring_conflict_o`` rises in the cycle after an access with
``conflict_q`` high, ``kz_top`` ORs it over the 16 slots, and ``kz_sched``
sets KZ_ERR_RING_CONFLICT at the next edge. Each slot drops only its own
access.

The repair compare of the collar takes the row of the read port's pin
address.

Three assertions guard the ports. ``a_port_clash`` of ``kz_slot`` forms the
same pair compare on the memory pins and must never hold while the memory is
not functional, which covers parallel test and ring test. It counts WE of
the writing port without its CE. ``a_conflict_access`` of ``kz_wbr`` asserts
that no CE reaches the pins in an access with ``conflict_q`` high, and
``a_ring_conflict_access`` of ``kz_slot`` that ``ring_conflict_o`` follows an
access cycle.

Collar
------

The read port travels beside the expected-data descriptor as a one-hot set
up to the read data select, and the companion port in the same way. The
select is one AND-OR level over the output cells of the ports that read, and
it is left out where only one port reads. The companion compare uses the
background of the op with its own polarity and row and column bits, over W
bits, because companions never run raw. The analyzer, the base register and
the MISR of a transparent run take the read data of the read port only.

The fail buffer holds 2Q entries where two ports can read, which is 32 for
memories 0, 5 and 6 of the default cluster, and Q (16) elsewhere. A buffer
of 2Q is built from two banks of Q. Entry e sits in bank e[0] at row e/2. In
a cycle with two fails the bank at the write pointer takes the primary
syndrome and the other bank the companion syndrome, and the pointer advances
by two. The head is read from the bank of the read pointer, and ``grant_i``
pops one entry a cycle, so the primary syndrome of an op is granted before
its companion syndrome. A register file with one read port keeps one bank of
Q, because its companions ride beside writes only and an op fails at most
once there (``a_two_pushes``).

``kz_bus`` passes ``comp_fail`` through the two return stages beside
``fail``, so both bits of an op reach ``kz_diag`` in the same cycle.

Sequencer
---------

``kz_seq_fetch`` holds the fetch of the sequencer: the instruction RAM, the
ROM, a companion RAM of 32 words of 24 bits beside the instruction RAM, the
op count clamp and the prediction packing. A microcode write with
``ucode_comp_i`` low writes the instruction and clears the companion word of
its entry, and one with ``ucode_comp_i`` high writes only the companion word
from the low 24 data bits. ``kz_seq_rom`` gives a companion word beside every
instruction, which is nonzero only in entries 1 to 5 of algorithm 6.

The fetch drops the fields past the op count and passes kind none with
polarity 0. It flags an element as a program error when a field holds the
reserved kind, when a same companion sits beside a write, when a next
companion sits in the first element after the start or a loop jump
(``walk_first_q``), or when any companion is present while the run does not
allow companions. In prediction the companion fields are packed together
with their reads.

``needs_credit`` is high for an op with a read or with a companion field of
kind next or same, so a write with a companion waits for credit like a read.
The issue register carries ``comp`` and ``comp_pol`` in the op and
``port_pass`` and ``comp`` in the context. The port pass and the companion
permission are taken at the start. ``error_q`` is registered together with
``done_o``, so no op of the offending instruction is issued
(``no_op_after_error_a``).

``kz_seq_rom`` checks its table at elaboration (``companion_table_a``).
``KZ_ALG_COMPANION`` must name exactly the algorithms that have companion
words and none that may run transparently, and every built-in program must
pass the checks of the fetch.

Scheduler
---------

A run has companions when the ROM flag of its algorithm is set or when it
runs algorithm 0 with the setup bit ``companions``. The start checks refuse a
ROM algorithm with companions in a raw or spare-region run with
KZ_ERR_START_ALG, and a transparent run with companions with
KZ_ERR_START_TRANSP. ``seq_comp_allowed_o`` is the companions flag of the run
without raw and spare region. A program error counts as a program fault like
a missing end, so it stops issue at once, sets ``aborted`` and
KZ_ERR_PROGRAM, and no further session starts. ``ring_conflict_i`` sets
KZ_ERR_RING_CONFLICT whether a run is busy or not. The companion select of a
microcode write is registered together with its address and data.

``kz_sched_plan`` plans pass 0 of every memory of the mask first, then pass 1
of the memories that have one, and so on, two cycles per session as before.
When the pending set of a pass is used up, the memories of the next pass are
loaded as the new set and the first session of that pass is kept in
``first_q``. Every memory holds one session register for each of its passes,
so a lookup gives the session mask from these registers and the pass from
``first_q``. In a run with companions the weights of the memories that take
companions are doubled, and the sums have 9 bits. The session count is at
most the number of RAMs times the largest number of passes in the cluster,
plus the number of ROMs (section ROM sessions), 48 for the default cluster. The depth tree of the session moved from ``kz_sched`` into
the planner and follows the mask that the lookup gives.

Diagnosis
---------

The credit of ``kz_diag`` and the read tracking of the intake count every op
with a read or a companion field, so a write with a companion takes a place
like a read whether or not a memory of the session issues the companion. The
fail buffers are bounded by the same count, twice over where a memory has
two readers.

At the intake the two fail vectors form a walk vector of 32 positions, the
primary read of memory m at 2m and its companion at 2m + 1, which is the
record order. The stop-on-nth window is a prefix count over that vector in
five adder levels. A fail counter adds both bits of its memory in one cycle
and saturates. The pending entry holds both vectors beside the context, the
head walk grants the lowest remaining position each cycle, and the grant
register carries the memory index and a companion bit.

The record line takes the port from two constant tables by memory and port
pass, the read port for a primary read and the companion port for a
companion. A next companion has its address formed from step k+1. The
record FIFO is split into a syndrome array and an array of the other fields,
because 32 records of 133 bits exceed the 4,096 bits of ``kz_ram_1r1w``.

Serial port, APB and top level
------------------------------

``kz_wsp`` carries the companion select of the KZ_UCODE data register and the
setup bit ``companions`` in the command word and brings out ``ucode_comp_o``.
``kz_apb`` decodes the window ``KZ_REG_UCODE_COMP`` (0x280, 32 words) as a
writable array that reads 0, and writes it through the microcode path with
``ucode_comp_o`` high, so the scheduler refuses it while busy as it does a
UCODE write. SETUP bit 10 holds ``companions``, and STATUS places the
session, the session count and its three flags at the ``KZ_APB_STATUS_``
positions of ``kz_pkg``.

``kz_top`` brings out ports 1 to 3 of every memory as four bundles indexed by
memory and port, and ORs ``ring_conflict_o`` of the slots into
``ring_conflict_i`` of the scheduler. ``kz_top_pnr`` brings out only the
ports that memories of ``KZ_PNR_CFG`` have, numbered in memory and then port
order (``kz_extra_port_base``), which are port 1 of memories 5 and 6. It ties
the other port inputs of ``kz_top`` to 0 and asserts that the port outputs
it leaves out are 0 (``a_sys_port_rdata_cut``, ``a_mem_port_req_cut``).

Port proof
----------

The proof ``kz_slot_ports`` (``dv/formal/kz_slot_ports.sby``) proves on
``kz_slot`` that no cycle with the memory locked out of function
(``lock_o`` high) writes through one port while another port accesses the
same word. The property module ``kz_slot_ports_props`` is bound into the
slot and compares CE, WE, the address and, where the memory has spare rows,
``spare_row`` of the pins of every pair of ports. Its property counts a
write only with CE high. The RTL assertions are left out of the read. The
two tasks are listed below.

=====  ==============================================================  =====
Task   Memory                                                          Depth
=====  ==============================================================  =====
rw2    Two-port SRAM of 64 words of 8 bits, column mux of 2, latency   8
       1, one spare row and one spare column, swap scramble
r2w2   2R2W register file of 64 words of 8 bits, no column mux, no     8
       spares
=====  ==============================================================  =====

``kz_collar`` and ``kz_bira`` are black boxes, so their outputs are free,
the base word of transparent runs among them. ``kz_agen`` and ``kz_wbr`` are
proved as written. The op stream, the run configuration and the system
requests are free in every cycle, so the proof also covers op streams that
the sequencer never issues, such as a same companion beside a write or a
pass number that the memory lacks. The boundary register runs on ``clk_i``,
and reset is applied in the first cycle only. The harness assumes the rules
below.

- ``testing_i`` is high only for an owned memory.
- The serial mode is entered only while ``testing_i`` is low and has been low
  for the two cycles of the apply delay.
- The cells are shifted or captured only in the serial mode.
- No access pulse comes in the cycle after a shift or an input capture.

Both tasks were proved, by k-induction at depth 8, with ``taskset -c 0,1
nice -n 5 python3 dv/formal/run.py --build <folder> kz_slot_ports_rw2
kz_slot_ports_r2w2`` on the current tree, in 10 s and 12 s. The proof does
not cover WRCK running apart from ``clk_i`` in ring test, register files of
the 1R1W and 2R1W kinds, or a reset during operation.

Timing
------

The boundary register of ports 1 to 3 needs two exceptions of its own, the
feedthrough limits from ``sys_port_req_i`` to ``mem_port_req_o`` and from
``mem_port_rdata_i`` to ``sys_port_rdata_o``. They take the share of port 0
(section Timing exceptions) and apply to the whole instance and to
``kz_slot``. The cells of ports 1 to 3 sit under the same generate names as
those of port 0 (``u_wbr.g_port[p].g_cells``), so the pattern of the two WBR
exceptions takes them without a lookup of their own.

``conflict_q`` is a new crossing. In ring test it samples on ``clk_i`` the
input cells, which then run on ``wrck_i``. The SDC gives it no exception of
its own. The path starts at a cell output pin, which the pattern of the WBR
outputs holds, so it takes the crossing limit of the exception WBR on WRCK.
The flop is not a synchronizer, and its sample counts only in an access
cycle, when the cells have been still for several ``clk_i`` cycles.

This was checked on two slot netlists outside the flow of ``make synth``.
``kz_slot`` with memory 5 of ``KZ_PNR_CFG`` (2RW) and with memory 0 of
``KZ_DEFAULT_CFG`` (2R2W) was synthesized by plain Yosys and ABC for the
slow-corner Liberty and read by OpenSTA with ``syn/kz_top.sdc``. Every lookup
matched, and every path between the clock groups had an exception (402 and
274 endpoints). The path from the cells to ``conflict_q`` took the crossing
limit and met it with 10.9 ns and 10.8 ns of slack. ``make synth`` of the
multi-port tree met every limit (section Synthesis, Results). ``make pnr``
has not been run on it. The slot of the
unit-by-unit layout carries memory 3, which has one port, so its ports 1 to 3
carry no logic.

ROM sessions
============

The ROM sessions of a run are planned by ``kz_sched_plan``, started by
``kz_sched`` with the ``rom`` flag of ``kz_run_cfg_t`` high, issued by
``kz_seq`` from a fixed program and addressed by ``kz_agen``. The work of
these units is listed below.

=============  ==============================================================
Unit           ROM session work
=============  ==============================================================
kz_sched_plan  ROM group after the last RAM pass, ``session_rom_o``, depth
               over the column mux in a spare-region run
kz_sched       ``run_cfg.rom``, one pass per ROM session, ``rom_session`` and
               ``rom_tested`` in the status, ROMs left out of the analyzer
               mask and of ``content_lost``
kz_seq         ROM test program, reads without credit, end marker
kz_agen        Plain word address, no order or scramble, ``raw`` and
               ``spare_row`` held at 0
=============  ==============================================================

Planning
--------

The planner keeps the ROMs out of every port pass (``pass_mask``). When the
last RAM pass of a run is planned and the mask holds ROMs, the ROMs of the
mask are loaded as the pending set of one more group, ``rom_group_q`` is set
and the first ROM session is kept in ``rom_first_q``. A mask of ROMs alone
starts in the ROM group. The group is planned by the same prefix and close
stages as a pass, so a session still takes two cycles. A ROM keeps its
session in the register of pass 0, and a lookup at or above ``rom_first_q``
gives ``session_rom_o`` high and pass 0. A ROM never takes the doubled
weight. In a spare-region run the depth of a ROM is its column mux, so a ROM
session runs 2n cycles with n the largest mux of its ROMs. The session count
is at most ``(16 - R) * P + R`` for R ROMs and P passes, which is at most 48
for every legal cluster. In a cluster without ROMs the group logic is tied off.

Run control
-----------

``kz_sched`` copies ``session_rom_o`` into ``run_cfg.rom`` together with the
session mask, in the plan state and at every session change. A ROM session
has one pass also in a transparent run, where it follows the test pass of
the last RAM session and is never restarted for a test pass, and
``seq_transparent_o`` is low in a ROM session. The abort
paths are those of a normal run. A command abort reaches the sequencer on
``seq_abort_o`` and is not deferred there, because a ROM session is no test
pass, and ``abort_pending`` stays low. ``pass_q`` is the prediction value in
a ROM session, so a serial abort sets no ``content_lost``.

The status takes ``rom_session`` from ``run_cfg.rom`` and ``rom_tested``
from ``rom_tested_i`` under the ROM mask of the cluster. A ROM fail bit in
``fail_mask`` clears ``repairable`` and never sets ``content_lost``. The
start mask of ``bira_ctl_o`` holds the ROMs of the run as well. A ROM slot
has no analyzer, and its collar takes the start with its mask bit as the
acceptance that clears its MISR and tested bit.

Sequencer
---------

``rom_q`` is latched at the start. ``kz_seq_fetch`` then returns the ROM test
program, up(R0) down(R0) end, from a constant function in place of the
instruction RAM and the built-in table, with no companion word, so the
walker, the slot and the issue register run unchanged. The background set is
forced to solid and the start is never transparent, and ``needs_credit`` is
low for every op of the run. The end entry gives ``pass_end`` as in a
transparent pass.

Interface to the collar
-----------------------

The timing of a complete ROM session at the sequencer (S0), the bus output
and the ``kz_agen`` output (S3) is listed below, with the last read at S0 in
cycle c.

=============================================  =====  ==========  =====
Event                                          S0     Bus output  S3
=============================================  =====  ==========  =====
Last read                                      c      c + 2       c + 3
End marker (``pass_end`` high, valid low)      c + 1  c + 3       c + 4
Last cycle with the session's ``run_cfg.rom``  c + 1  c + 3       -
=============================================  =====  ==========  =====

``run_cfg.rom`` rises four cycles before the first read of a ROM session at
both ends of the bus. ``kz_agen`` passes the marker only while its slot is
testing, so only the ROMs of the session see it. ``testing_o`` takes the
mask of the next session in cycle c + 4, after the marker has entered
``kz_agen`` in cycle c + 3.

Address generator
-----------------

A ROM slot (``kz_is_rom``) forms its address in fast-column order whatever
the setup holds, which gives step k in the up element and ``D - 1 - k`` in
the down element. The row and column bits of its descriptor are 0, so no
scramble or background shapes a ROM read, and ``raw`` and ``spare_row`` of
its port are 0 in every run. In a spare-region run a ROM has no spare index
and stays idle, and its ``kz_agen`` holds the end marker back, so its collar
makes no compare. A ROM is tested only while its slot is testing, and the
scheduler puts ROMs only into ROM sessions.

Verification
------------

The assertions added for ROM sessions are listed below.

=============  ==================================  ==============================
Unit           Assertion                           Statement
=============  ==================================  ==============================
kz_sched       ``a_rom_session_roms``,             A session holds ROMs alone or
               ``a_ram_session_rams``              RAMs alone
kz_sched       ``a_rom_session_pass``,             A ROM session has one pass, on
               ``a_rom_test_pass``                 port 0
kz_sched       ``a_rom_before_ram``                No RAM session follows a ROM
                                                   session
kz_sched_plan  ``a_rom_closed``, ``a_rom_later``,  ROMs are planned in the ROM
               ``a_group_before``,                 group only, after every RAM
               ``a_session_kind``                  pass, and a lookup never mixes
                                                   the kinds
kz_seq         ``rom_read_only_a``,                A ROM session issues reads
               ``rom_frozen_a``                    alone and never freezes
kz_seq         ``rom_marker_complete_a``,          One end marker after exactly
               ``rom_marker_once_a``,              2n reads in every complete ROM
               ``rom_no_bubble_a``                 session, no gap between reads
kz_agen        ``a_rom_write``, ``a_rom_plain``,   A ROM reads only, at the plain
               ``a_rom_pins``                      address, with ``we``,
                                                   ``wdata``, ``wmask``, ``raw``
                                                   and ``spare_row`` at 0
=============  ==================================  ==============================

The planner testbench checks a cluster of six ROMs between register files of
three passes and ``KZ_PNR_CFG`` against its own planning model, the
sequencer testbench runs ROM sessions against a model of the ROM test
program, and the ``kz_agen`` testbench has three ROMs that read in ROM
sessions only. The scheduler testbench also runs ``kz_sched`` with
``kz_seq`` on ``KZ_PNR_CFG`` with random credit, through ten runs of ROMs
alone, RAMs and ROMs, a transparent and a spare-region run, and an abort, a
transparent abort, a WS_EXTEST update and a stop in a ROM session. It checks
every pass against its own plan, the 6-cycle gaps, the 2n back-to-back reads
and the marker of every complete ROM session with ``run_cfg.rom`` high,
``rom_session`` and ``content_risk_o`` in ROM sessions, the end flags, the
``run_cycles`` bound of a run of ROMs alone and the 40-cycle end after an
abort. Its stand-in for ``kz_diag`` is idle ``KZ_FAIL_LAT`` cycles after the
last read or marker. The
planner proof has a third task on the ROM cluster, and the scheduler proofs
run a second time on ``KZ_PNR_CFG``. No top-level test runs a ROM session
yet.

Formal proofs
=============

The properties below are proved with SymbiYosys on single units. Each one is
written once, in a property module under ``dv/formal`` that is bound into its
unit. The ``KZ_ASSERT`` macros of ``rtl/common/kz_assert.svh`` turn it into a
one-expression clocked assertion when ``FORMAL`` is defined and into
concurrent SVA otherwise. The property files are listed in ``dv/tb/tb.f``,
``dv/tb/tb_chain.f`` and the unit makefiles, so Verilator checks the same
lines in every test that contains the unit. Rules that a unit takes from its
neighbours are written with ``KZ_ASSUME``. They are assumptions in a proof and
assertions in simulation, where the real neighbours must keep them. The
assertions already present in the RTL of a unit are proved together with its
property module.

Proof runs
----------

``make formal`` runs every ``.sby`` file of ``dv/formal`` one after the other
through ``dv/formal/run.py``. It prints one line per proof with its result,
run time and engine, with the depth for k-induction, and closes with
``formal: N passed, N failed``. Every proof uses ``mode prove``, so a bounded
check alone never passes. The engine is k-induction with smtbmc and Yices,
except for ``kz_clk_mux`` and the ``kz_wsp_reset`` proofs, which use the PDR
engine of ABC (``abc pdr``).
The runner refuses a file with another mode or engine, and counts a proof only
when SBY reports a successful k-induction or a PASS returned by ``abc pdr``.
The target fails in each of the cases below.

- A proof fails, stays undecided or runs longer than 30 minutes.
- The result line of a proof is missing or cannot be read.
- ``sby``, ``yosys``, ``yosys-smtbmc``, ``yices-smt2`` or the ``read_slang``
  front end of Yosys is missing.

The 16 proof files hold 33 proofs. ``make formal`` runs 30 of them, and
``make formal-words`` runs the three word checks of ``kz_wsp_reset_words``.
The work folders are placed in ``$(BUILD)/formal``. Every harness applies
reset in the first cycle only and leaves all other inputs free, except where
an assumption is listed. A reset during operation is therefore not covered,
apart from the wrapper reset in ``kz_wsp_reset`` and the three resets of
``kz_clk_mux``, which its harness asserts in any step.

The handshake proofs, ``kz_clk_mux`` and ``kz_wsp_reset`` use ``multiclock
on``. The model in ``dv/formal/kz_formal_clocks.v`` toggles ``clk_i`` on
every global step and holds each WRCK phase for four to six steps, which is
WRCK at 20 MHz against ``clk_i`` at 80 MHz in any phase. Reset ends after the
first rising edge of both clocks. Synchronizer flops are ideal in the
handshake proofs, so a capture that resolves one cycle late is covered by
``kz_clk_mux`` and ``kz_wsp_reset`` alone.

Wrapper reset proof
-------------------

The proof ``kz_wsp_reset`` (``dv/formal/kz_wsp_reset.sby``) checks the
crossings of ``kz_wsp`` while ``wrstn_i`` is asserted and released at any
time. The harness ``kz_wsp_reset_formal`` holds ``kz_wsp_cmd``,
``kz_wsp_view`` and ``kz_wsp_prefetch``, and ``kz_wsp_reset_wbr_formal``
holds ``kz_wsp_wbr``. Both build the resets as ``kz_wsp`` does, the ring
access of ``kz_wsp_wbr`` included, which is reset by a ``kz_rst_sync`` of
``rst_ni`` on WRCK and by the ``rst_ni`` reset of ``clk_i``. ``rst_ni`` ends
once after the start and stays high, and ``wrstn_i`` is free in every global
step. The record FIFO is a model whose head moves only at a pop and carries
the next sequence number. The status mailbox and the WIR are not part of the
proof, and the WIR mode is a register of the harness. In the modes task WRCK
passes ``dv/formal/kz_formal_clock_stop.v``, so the tester may stop it for
good in any step, high or low, without an edge.

``dv/formal/kz_sync_meta.sv`` is read in place of ``kz_sync``. Each bit
enters the first stage through ``kz_sync_meta_step``, which may pass the
value of the global step before an edge instead of the new one when the input
changed in that step. The bits of one word can therefore resolve a cycle
apart. A change one step (half a ``clk_i`` period) older always resolves.
The model has the limits below.

- The first stage of ``kz_rst_sync`` and ``kz_crossing_rst_sync`` is ideal.
  A reset that a late first stage asserts or releases one edge later than
  the model does is not covered, such as a ``clk_i`` crossing reset that
  asserts at the third edge after a ``wrstn_i`` fall.
- The WRCK period is 4 to 6 ``clk_i`` periods. Other clock ratios are not
  covered.
- The tester keeps the rules listed for ``kz_wsp_reset`` in section
  Assumptions and limits.

Clock mux proof
---------------

The proof ``kz_clk_mux`` (``dv/formal/kz_clk_mux.sby``) checks the WBR clock
mux alone on the clock model above, with ``kz_sync_meta`` in both of its
synchronizers. In the harness ``kz_clk_mux_formal`` the WRCK side runs on a
WRCK that passes ``kz_formal_clock_stop`` and may stop for good in any step.
The select is a ``clk_i`` register cleared by the switch reset, as in
``kz_wsp_wbr``, and its input is free. The harness asserts each of the three
resets in any step under the rules below, which are the rules of section WBR
clock mux.

- ``rst0_ni`` is asserted only together with ``rst1_ni`` and
  ``switch_rst_ni``.
- Every assertion of ``switch_rst_ni`` begins while ``rst1_ni`` is asserted.
- ``rst1_ni``, once asserted, holds until ``switch_rst_ni`` has begun.
- ``rst1_ni`` is released only while WRCK is high, as by a ``kz_rst_sync``
  flop at a rising WRCK edge. The two ``clk_i`` resets may be released in any
  step.

The modes task of ``kz_wsp_reset`` proves that the resets, built as in
``kz_wsp``, keep the first three rules. The settle bound of 37 rising
``clk_i`` edges covers the longest case in the model, a select that changes
at the edge that raises the request, so that the handshake runs in both
directions before ``enable0_q`` rises. The proof fails with a bound of 36.

Proof results
-------------

The proofs and their run times are listed below. The times were measured by
``taskset -c 0,1 make formal`` on two cores of a shared machine, where the
whole target took 37 s. The ``kz_bira_spares`` rows come from a later run
of the same target with all 13 proofs, which took 62 s on the loaded
machine. The depth is the induction length
in clock cycles, or in global steps for the handshake.

.. list-table::
   :header-rows: 1
   :widths: 14 24 40 10 6 6

   * - Unit
     - Configuration
     - Properties
     - Engine
     - Depth
     - Time (s)
   * - ``kz_diag``
     - 16 memories, full widths
     - A record is never written into a full FIFO. The FIFO count and the
       pointer distance equal the writes minus the reads. Every grant writes
       exactly one record, five cycles later, and a pending entry retires
       after exactly one grant per failing memory, none twice.
     - k-induction
     - 12
     - 10
   * - ``kz_apb``
     - As built
     - PREADY is low in the first access cycle and high in every other
       cycle. PSLVERR is raised only in the last cycle of a transfer, and
       PRDATA is nonzero only in the second access cycle of a read. A read
       of CTRL, of the SETUP bit ``transparent``, of the three STATUS flags
       of transparent runs, of CONTENT_LOST or of IRQ_STATUS returns the
       value of its first access cycle. A CTRL write starts at most
       one command, which is the one its single set bit names, and a write
       with several command bits starts none and gets PSLVERR. PSLVERR of a
       command or microcode write is the refusal of the scheduler in the
       first access cycle, and a refused CTRL write keeps the CTRL value.
       A ROM_SIG_SEL write stores the index, and a read of ROM_SIG_SEL,
       ROM_SIG or FAIL_MASK returns the value of its first access cycle.
       A write of ROM_SIG gets PSLVERR.
     - k-induction
     - 4
     - 5
   * - ``kz_rom``
     - ``kz_collar`` of memories 9 and 11 of ``KZ_PNR_CFG`` (ROMs, read
       latency 2 and 1)
     - The tested and failed bits of a ROM rise only when an end marker of a
       ROM session reaches the compare stage and fall only at the
       acceptance of a run with the ROM, which also clears the signature.
       Failed implies tested. The verdict follows a failing compare by one
       cycle, and the signature moves only on a read of the ROM session or
       at the acceptance. No read of a ROM is compared.
     - k-induction
     - 8
     - 2 and 1
   * - ``kz_sched``
     - 16 memories, ``KZ_DEFAULT_CFG``
     - Memories are taken only by an accepted start and only from its mask.
       They are given back only while idle or at the end of the run, and a
       memory under test is always owned.
     - k-induction
     - 8
     - 3
   * - ``kz_slot``
     - Memory 0 (64 words of 8 bits, no spares)
     - A memory that is not owned has the system request on its pins bit for
       bit, and is unlocked, from the second cycle after its release. An owned
       memory outside a session sees CE and WE low. A CE or WE that is not
       the system's reaches the pins only while the memory is owned or within
       two cycles of its release.
     - k-induction
     - 4
     - 2
   * - ``kz_slot``
     - Memory 3 (1,024 words of 72 bits, 4 spare rows and columns)
     - As for memory 0.
     - k-induction
     - 4
     - 5
   * - ``kz_handshake``
     - WRCK source, ``clk_i`` destination, 4-bit word, release free
     - The word held for the destination does not change from its request
       toggle until the acknowledge is back. Every accepted send is taken
       exactly once, with the word that was sent, and an acknowledge only
       ends the toggle in flight.
     - k-induction
     - 24
     - 2
   * - ``kz_handshake``
     - ``clk_i`` source, WRCK destination, otherwise as above
     - As above.
     - k-induction
     - 24
     - 2
   * - ``kz_bira_sub``
     - 2 spare rows and 2 spare columns, order CRCR, row and column tables
       of 4 entries
     - The row and column counts never exceed the spares or the limits. No
       row or column is taken twice, so each count equals the lines held
       until the sub-analyzer fails.
     - k-induction
     - 6
     - 1
   * - ``kz_bira_sub``
     - As above, order RRCC
     - As above.
     - k-induction
     - 6
     - 1
   * - ``kz_bira_sub``
     - 4 spare rows and 4 spare columns, order CRCRCRCR, same tables
     - As above.
     - k-induction
     - 6
     - 2
   * - ``kz_bira_spares``
     - 2 spare rows and 2 spare columns, 4-bit positions
     - A spare-row record fills from slot 0 and never holds a bit twice. A
       spare row that was found faulty is sound again only after the start
       of a spare-region run.
     - k-induction
     - 4
     - 1
   * - ``kz_bira_spares``
     - 4 spare rows and 4 spare columns, 7-bit positions
     - As above.
     - k-induction
     - 4
     - 6
   * - ``kz_fuse``
     - 16 memories, ``KZ_DEFAULT_CFG``, repair chain
     - The OTP is never programmed while it is busy or before the power-up
       load has finished. Every programmed word lies in the slot selected at
       the start, which was blank. The commit word is programmed only after
       every record word was programmed and read back equal.
     - k-induction
     - 10
     - 7
   * - ``kz_sched`` (passes)
     - 16 memories, ``KZ_DEFAULT_CFG``, the planner's own assertions
       assumed
     - Every session starts with the next session index, and a memory
       enters a session only in a port pass that it has. Pass p of a memory
       runs only after its pass p-1, and every pass of every memory of the
       mask has run when the last session ends. A start of algorithm 6 in a
       raw or spare-region run is refused with the algorithm error, and no
       run with companions is taken as transparent. A program error ends
       the run at once with its own error, and a ring conflict sets its
       error.
     - k-induction
     - 8
     - 42
   * - ``kz_sched`` (control and passes)
     - 16 memories, ``KZ_PNR_CFG`` with its ROMs 9 and 11, the planner's
       own assertions assumed
     - As for ``KZ_DEFAULT_CFG``, and a session holds ROMs alone or RAMs
       alone, a ROM session runs one pass on port 0 after every RAM session
       and holds exactly the ROMs the planner gave its index, and a ROM
       never takes ``content_lost``.
     - k-induction
     - 8
     - 7 and 12
   * - ``kz_sched_plan``
     - ``KZ_DEFAULT_CFG``, and a wide cluster of every port kind (3R1W
       and 1R2W among them, up to three passes) with a budget above the
       largest weight sum
     - The planner closes sessions pass by pass. A memory is planned into a
       session of its own pass only, the first session of each pass follows
       the last of the pass before, no closed session is empty, and the
       session count stays within the session field.
     - k-induction
     - 4
     - 62 and 83
   * - ``kz_sched_plan``
     - A cluster of six ROMs and ten RAMs, six of them 3R1W files, budget
       12
     - As above, and the ROMs are planned only in the ROM group after the
       last RAM pass, never beside a RAM, and each pass or group has no more
       sessions than members.
     - k-induction
     - 4
     - 40
   * - ``kz_diag_queue``
     - 16 memories, primary and companion fail bits
     - One grant per cycle takes one pending fail bit. The grants of one
       entry go up in memory index, with the primary read of a memory before
       its companion, and the head entry retires only after its last grant.
     - k-induction
     - 6
     - 2
   * - ``kz_slot_ports``
     - Memory 5 of ``KZ_PNR_CFG`` (2RW), and a 2R2W register file
     - No cycle that the slot drives, in parallel test or in a ring access,
       writes a word through one port while another port of the memory
       accesses the same word.
     - k-induction
     - 8
     - 9 and 8
   * - ``kz_wsp_reset`` (edges)
     - ``kz_wsp_cmd``, ``kz_wsp_view`` and ``kz_wsp_prefetch``, late
       synchronizer bits, ``wrstn_i`` free
     - The pop, command, setup, microcode and view outputs change only at
       rising ``clk_i`` edges.
     - PDR
     - n/a
     - 3
   * - ``kz_wsp_reset`` (sent)
     - As above
     - No command, microcode write or selection is delivered without a send,
       and at most one of each is outstanding. The RTL assertions of
       ``kz_wsp_cmd`` and ``kz_wsp_view`` hold.
     - PDR
     - n/a
     - 97
   * - ``kz_wsp_reset`` (drain)
     - As above
     - Pops never exceed confirms, where a wrapper reset may drop a confirm
       that has not popped, and each pop removes the record whose sequence
       number was confirmed. The RTL assertions of ``kz_wsp_prefetch`` hold.
     - PDR
     - n/a
     - 165
   * - ``kz_wsp_reset_words`` (cmd, ucode, select)
     - As above, one task each for commands, microcode writes and
       selections, run by ``make formal-words``
     - Each delivered command with its setup, microcode write, programming
       request and view selection equals the last word sent. The ROM
       selection register is not compared.
     - PDR
     - n/a
     - 679, 318 and 22
   * - ``kz_wsp_reset`` (modes)
     - ``kz_wsp_wbr``, late synchronizer bits, ``wrstn_i`` free, WRCK may
       stop
     - The WIR mode outputs show only a mode that the WIR held within the
       last 8 ``clk_i`` edges, change only at rising ``clk_i`` edges, and
       show the ring mode only with the select (``a_mode_ring``). The cells
       are on ``clk_i`` from the 8th rising WRCK edge after a WIR update to
       an instruction other than WS_EXTEST and WS_INTEST_RING
       (``a_time_leave``), on WRCK from the 8th after an update to one of
       the two with no run after it (``a_time_enter``), and on ``clk_i``
       from the 8th rising ``clk_i`` edge after ``wrstn_i`` falls, also with
       WRCK stopped (``a_time_wrstn``). Each assertion of the ``clk_i``
       crossing reset begins while the WRCK crossing reset is asserted
       (``a_switch_rst_in_wrck_rst``), which holds until then
       (``a_wrck_rst_held``), and the ``clk_i`` reset holds both. The RTL
       assertions of ``kz_wsp_wbr`` and ``kz_clk_mux`` hold,
       ``clk_mux_both_a`` included.
     - PDR
     - n/a
     - 35
   * - ``kz_clk_mux``
     - The mux alone, select registered on ``clk_i``, late synchronizer
       bits, resets in any step, WRCK may stop
     - At most one enable is high in every step, and each enable changes
       only while its clock is low, except when its reset clears it. From
       the 37th rising ``clk_i`` edge after a select change the mux is on
       the selected clock while no reset is asserted and WRCK runs. The RTL
       assertions of ``kz_clk_mux`` hold.
     - PDR
     - n/a
     - 14

The multi-port rows were measured by one ``make formal`` run of the
multi-port tree on the shared machine, where all 20 proofs took 281 s of
proof time. The ``kz_rom`` and ``kz_apb`` rows come from ``python3
dv/formal/run.py`` on the ROM collar tree, which also proved ``kz_diag``,
``kz_diag_queue``, ``kz_seq``, both ``kz_sched`` tasks, both ``kz_slot``
tasks and both ``kz_slot_ports`` tasks again. The rows of the ROM cluster and
of ``KZ_PNR_CFG`` were measured by ``dv/formal/run.py`` runs of the
scheduler, planner and sequencer proofs alone on the same machine. On the
merged ROM tree, ``dv/formal/run.py`` proved ``kz_diag``,
``kz_diag_queue``, ``kz_apb``, ``kz_seq``, both ``kz_rom`` tasks, the four
``kz_sched`` tasks, the three ``kz_sched_plan`` tasks and both ``kz_slot``
tasks again. The analyzer, fuse, handshake and ``kz_slot_ports`` proofs were
not run there.
``make formal`` was not run on any of these trees as a whole.

The ``kz_wsp_reset`` rows come from one ``python3 dv/formal/run.py`` run of
all 32 proofs on the tree with the two-cycle delivery of ``kz_wsp_cmd`` and
``kz_wsp_view``, one proof at a time on the shared machine. Every proof
passed, in 1,398 s of proof time, of which ``kz_wsp_reset`` took 1,290 s.
The three word checks did not finish within the 30 minutes of the runner
as one task, and they take 17 minutes as three. They are therefore kept in
``kz_wsp_reset_words.sby``, which ``make formal`` names as not run and
``make formal-words`` runs, so they are not part of CI. The modes and
``kz_clk_mux`` rows were measured on the tree with the handshake of the WBR
clock mux and its early select fall, by a two-core run of these two proofs
alone. ``a_time_leave`` fails when its bound is cut to 7 WRCK edges, so the
return to ``clk_i`` has less than one WRCK cycle to spare in the model.

Order strings are written from position 0, as in the Sub-analyzers section
of the Konstanz-MBIST Interface Specification.

Assumptions and limits
----------------------

Every proof rests on the environment rules of its property module. The rules
that go beyond the port protocols are listed below. Each is checked in
simulation wherever the unit runs, except where stated.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Rule
   * - ``kz_diag``
     - A read needs the credit of the cycle before. Fail bits arrive exactly
       ``KZ_FAIL_LAT`` cycles after a read and a syndrome exactly
       ``KZ_GRANT_LAT`` cycles after a grant. ``record_en`` changes and a
       session starts only while the unit is idle. A ROM session issues no
       write, and its end marker has ``valid`` low.
   * - ``kz_collar`` (``kz_rom``)
     - A read and an end marker of a ROM session never come in one cycle.
       The harness reads port 0 only, never grants and sends no companion.
   * - ``kz_sched``
     - The sequencer turns busy only after a start, is idle in the cycle
       after its done pulse, and diagnosis leaves idle only while the
       sequencer is busy.
   * - ``kz_slot``
     - ``testing_i`` is high only for an owned memory, and the serial mode
       starts only after ``testing_i`` has been low for two cycles.
   * - ``kz_bira_sub``
     - The limits stay at or below the spares and change only after a clear.
       A table entry is one-hot or zero, and the entries of the valid bits
       of one read are distinct.
   * - ``kz_bira_spares``
     - A decoded operation is never both a main-array and a spare-region
       fail, and the valid bit positions of one spare-region fail are
       distinct.
   * - ``kz_fuse``
     - The OTP raises busy in the cycle after a request and never without
       one. Busy may still be high when a reset ends.
   * - ``kz_wsp_reset``
     - Updates that send a command or microcode write are at least 4 WRCK
       cycles apart, and so are updates that send a selection. A selection
       is never both a programming request and a ROM selection. Capture,
       update and abandon of KZ_DIAG come one at a time.
   * - ``kz_wsp_reset`` (modes)
     - The WIR holds WS_BYPASS, WS_EXTEST, WS_INTEST_RING or an instruction
       decoded as WS_BYPASS. Instruction and data register updates are at
       least 4 WRCK cycles apart, and a capture or shift waits as long after
       either. Capture, shift and update come one at a time. No run starts
       while the boundary cells are on WRCK.
   * - ``kz_clk_mux``
     - The reset rules of section Clock mux proof. They are not checked in
       simulation, and the modes task of ``kz_wsp_reset`` proves them of the
       resets of ``kz_wsp``.

The slot proof treats ``kz_agen``, ``kz_collar`` and ``kz_bira`` as black
boxes, so the test request is free. ``kz_sched_plan`` is part of the
scheduler proof, but its checks ``a_plan_late`` and ``a_session_empty`` are
removed from it, because they rely on a session lasting longer than the two
cycles the planner needs per session, which free sequencer inputs do not
guarantee. They stay checked in simulation. The fuse proof reads the
``rtl/fuse`` files with their own assertions left out, since several of them
use sequence operators, so only the properties above are proved there.

The rules of ``kz_wsp_reset`` are tester rules and are kept in its harnesses
only. Simulation checks a send into a busy crossing
(``wsp_cmd_overrun_a``), a selection of two kinds (``wsp_view_two_kinds_a``)
and a capture together with a shift (``wsp_capture_shift_a``), but not the
update spacing itself.

The crossings are proved on ``kz_handshake``, which carries the command,
microcode, status, view and record words of the serial port.
``kz_wsp_cmd``, ``kz_wsp_view``, ``kz_wsp_prefetch`` and ``kz_wsp_wbr`` are
also proved in ``kz_wsp_reset``. ``kz_wsp_mailbox`` and the other units of
``rtl/wsp`` are covered by simulation only.

Mutants
=======

The mutant table ``dv/mutants/mutants.tsv`` holds deliberate test bugs. Each
row is a one-line fault on the RTL, with the file, the drawn line, the old
and the new text and the tests that must catch it. ``dv/mutants/run.py``
applies a row to a copy of the tree under ``$(BUILD)/mutants`` and runs the
row's tests there, so the RTL itself never holds a fault. ``make mutants``
runs every row, and ``bash .ci/run`` runs ``make mutants``.

Drawing rows
------------

``dv/mutants/draw.py`` draws the rows of one unit from the logic lines of its
sources, with half of them on control lines and a fixed seed per unit. The
fault operators swap ``==`` and ``!=``, ``&&`` and ``||``, ``<`` and ``<=``,
``>`` and ``>=``, ``&`` and ``|``, a ``- 1`` and a ``+ 1``, ``1'b0`` and
``1'b1`` and negate the condition of an ``if``. A ``_q`` register that is
loaded from a single signal, such as its ``_d`` or a synchronizer output, is
made to hold its value (hold). A port connection of a single signal to an
active-low reset port, whose name contains ``rst`` and ends in ``_ni``, is
tied to ``1'b1`` (reset-off), so that the instance never sees that reset.
Reset branches are not drawn, so no row changes a reset value. With
``--since`` only lines added or changed since a revision are drawn. New rows
are appended with the next free number. The fault of a row is never edited. A
surviving row's test column gains the test or proof that decides it, and the
comments of the table record every other change to a test column.

A row whose line has moved is applied where its old text occurs once in the
file, or else where that text is the whole line once, or else at the whole
line nearest the drawn line number. A row whose text is the whole line of
several branches names the line above its own in a comment of the table
(``# M004 sits below: ...``) and is applied only there. A draw skips the
drawn line of every row and the line where a moved row applies now.

Results
-------

Each row ends with one of the results below. Only killed, proved and waived
rows let ``make mutants`` pass.

==================  ==========================================================
Result              Meaning
==================  ==========================================================
killed              A named test fails with the fault: a check of the test, an
                    RTL or bound assertion, or the cycle watchdog of the
                    testbench
proved              Every named test passes and ``equiv/<module>`` proves the
                    mutated module equal to the tree's at its ports
waived              The row survives and the table argues it in a
                    ``# M<nn> is waived`` comment; at most two rows may be
survived            The row survives and is neither proved nor waived
not run             The fault cannot be placed, a named test does not exist,
                    the build fails, a wall-clock limit is reached, the
                    reference run fails or a proof cannot run
==================  ==========================================================

A wall-clock time-out and a build error never count as a kill.

Equivalence proofs
------------------

``dv/mutants/equiv.py`` reads the named module from the tree and from the
mutated copy, each in a Yosys run of its own with the ``read_slang`` front
end and the RTL assertions left out. Both are flattened, their memories are
mapped to flops and X is read as 0, which covers the unused arms of
``unique`` case statements. ``equiv_make`` pairs the flops and nets of the two
versions by name, and ``equiv_simple`` proves every pair equal in a cycle
when the paired flops and inputs were equal in the cycle before. From a
power-up state in which the paired flops agree, the two versions are
therefore equal from the first clock edge on, with or without a reset.
Only ``equiv_status`` reporting every pair proven counts. Pairs whose merged
net drives nothing are removed before the proof, so that a fault in logic
that never reaches a port, such as a request field that a port bundle
drops, can be proved. Every port and every flop on a path to a port stays
paired.

A module is proved at the parameter values that ``kz_top`` and
``kz_top_pnr`` give it. A module with a memory configuration
(``kz_mem_cfg_t``) is proved once for each memory of ``KZ_DEFAULT_CFG`` and
of ``KZ_PNR_CFG``, 32 versions in all, and takes the other parameters of
that memory from the same top, such as ``SIGNATURE`` of ``kz_collar`` from
the top's expected signature table (0 on the default cluster). A module
with a cluster configuration (``kz_cluster_cfg_t``) or a value derived from
it, such as ``ROM_MASK`` of ``kz_apb`` and ``kz_wsp`` from
``kz_rom_mask``, is proved once for each of the two clusters. A
``localparam`` of the module header is not a parameter and is passed over.
The row is proved only when every version is. The proof then holds for
every instance in ``kz_top`` and ``kz_top_pnr``, but not for a cluster that
the repository does not build.

The proof is refused in the cases below, and a refused proof fails the run.

- The fault lies outside the file of the named module, so that the module
  might not be the only user of the changed code.
- The module has a parameter that the table of ``equiv.py`` does not give
  per memory or per cluster (``INDEX`` of ``kz_slot``, for example), so
  that only its default would be proved.
- The module has more than one clock or clock edge, or the fault moves a
  flop to another clock.
- The copy holds the same sources as the tree.

A fault that adds X bits to a source line, such as a constant index outside
its vector, is never proved. Slang would refuse such a select as an error, so
it is read with that error turned into a warning, and the X bits of each
line are counted in both versions.

The proof compares values, not assertions. A fault that changes internal
state but no value can be proved equivalent and still be killed by an
assertion on that state, so a proof runs only after the row's tests have
passed. The proof also says nothing about the power-up state itself,
before the first clock edge.

Before the proof was used in the table, it was run on every row of the
table with the module of the row's file, and on planted faults. Of the 49
rows then in the table, 16 came out not proved, 2 read X and 31 were refused
(30 for parameters, 1 for a second clock edge). No row that a test kills
came out proved. Planted faults in a flop without reset and in a
counter compare near its maximum came out not proved, and faults in a
package function, in another file and in a parameterized module, a flop
moved to the falling clock edge and added X bits were refused. One planted
fault came out proved although a simulation could see it, a ``PSLVERR``
masked by ``PREADY`` in ``kz_apb``, which differs only in a power-up state
before the first clock edge.

When the configuration versions and the removal of dead pairs were added,
the proof was run again on the 68 rows then in the table. Of these, 28 came
out not proved, 3 read X, 7 came out proved and 30 were refused (23 for
parameters, 3 for a second clock edge and 4 for faults that add or remove
flops). No row that a check of a test kills came out proved. Four of the
proved rows widen a select or shift that the assignment cuts back (M029,
M061 and M075) or set a field that no port carries (M059). The other
three (M067, M068 and M070) change only the table check behind the initial
assertion of ``kz_seq_rom`` and are killed by that assertion. M010 came out
equivalent for memory 0 of ``KZ_DEFAULT_CFG``, which has no column
multiplexer, and not proved for memory 1, so a proof of one version would
not have been enough.

Table history
-------------

Rows have left the table when their line was rewritten or when they did not
build, and two rows left while their line was still in the RTL. The rows that left or came back are
listed below. Every row that had survived its drawn tests and left while its
line was still in the RTL is back in the table. M030 left again, for good,
when its line was rewritten.

=======  ===============================  ====================================
Row      Fault                            History
=======  ===============================  ====================================
M001     ``kz_wsp_cmd`` microcode write   Killed. Left when the file was
         enable ``&&`` to ``||``          rewritten, and M042 and M043 were
                                          drawn for the unit
M002     ``kz_wsp_mailbox`` acknowledge   Killed. Left when the file was
         reset value 0 to 1               rewritten
M009     ``kz_agen`` request register     Killed. Left when the request
         held instead of loaded           register became the per-port
                                          ``port_q``
M013     ``kz_wbr`` read data width       Killed. Left when the width check
         check negated                    became the bound of the read loop
M014     ``kz_slot`` lock ``||`` to       Left when its line was rewritten,
         ``&&``                           before the first recorded result
M018     ``kz_diag_intake`` fail count    Killed. Left when the fail counters
         incremented by 0                 came to add companion fails
M020     ``kz_sched`` abort causes        Killed. Left when the abort causes
         ``|`` to ``&``                   came to take the program error
M027     ``kz_fuse`` record end ``&&``    Killed, then taken out when its text
         to ``||``                        came to occur twice, and put back
                                          when rows could be placed by whole
                                          line. It then survived its two
                                          remaining tests and names
                                          ``fuse_pgm_no_soft_repair``
M029     ``kz_apb`` ``irq_clear``         Survived and was waived as
         part-select widened by two       equivalent, then taken out with the
                                          argument that the wider select is cut
                                          back by the assignment. M032 was
                                          drawn in its place and
                                          ``draw.py`` left such faults out of
                                          later draws. The line is unchanged,
                                          so the row came back unchanged at
                                          the end of the table and is proved
M030     ``kz_apb`` ``req_index_q``       As M029, with M033 drawn in its
         part-select widened by two       place. Its select reaches one bit
                                          above ``decode_index``, which the
                                          assignment drops. Came back
                                          unchanged and was proved. Left
                                          again when the read-decode change,
                                          which drives the read multiplexer
                                          from the registered decode,
                                          rewrote its line without a
                                          part-select
M031     ``kz_apb`` write check ``&&``    Survived its drawn tests, was killed
         to ``||``                        by ``apb_read_keeps`` written for it,
                                          and left when the APB wait state
                                          rewrote its line. M044 was drawn in
                                          its place. It came back with the
                                          same fault on the line that now
                                          decides whether an access writes
                                          its register (``store``)
M033     ``kz_apb`` command write         Killed. Left with M031, and M045 was
         ``!=`` to ``==``                 drawn in its place
M045     ``kz_apb`` UCODE write check     Killed. Left when the check came to
         ``&&`` to ``||``                 take the UCODE_COMP window, and
                                          M079 was drawn on the new line with
                                          the same fault
M053     ``kz_diag_intake`` fail mask     Killed. Left when the fail mask came
         ``|`` to ``&``                   to take companion fails
M054     ``kz_diag_intake`` read issue    Killed. Left when companion reads
         ``&&`` to ``||``                 came to take a tracking slot
M065     ``kz_wbr`` ring conflict         Never run. Left when the conflict
         spare-row term ``||`` to ``&&``  check moved to the cell contents,
                                          and M082 was drawn in its place
M075     ``kz_bus`` fail return stage     Left undecided because
         index past the shift             ``unit/diag`` does not build it, and
                                          M083 was drawn in its place. Came
                                          back under its old id without
                                          ``unit/diag``, naming
                                          ``diag_disjoint_16`` and
                                          ``equiv/kz_bus``
M050     ``kz_collar`` transparent        Killed. Left when ROM testing made
         verdict ``!=`` to ``==``         the verdict also take the ROM fail,
                                          and M096 was drawn on the new line
M051     ``kz_collar`` compare read       Killed. Left when ROM testing made
         flag ``&&`` to ``||``            the read flag leave ROMs out
M082     ``kz_wbr`` write cell count      Killed. Left when ROM testing made
         condition negated                the count ask ``write_cells``,
                                          which M086 negates at another use
M091     ``kz_sched_plan`` pass mask      Never run. Does not build in
         index ``- 1`` to ``+ 1``         ``unit/sched``, whose Verilator run
                                          treats warnings as errors. M102
                                          was drawn in its place
M102     ``kz_sched_plan`` generate       Never run. Does not build for the
         condition negated                same reason, and M103 was drawn in
                                          its place
=======  ===============================  ====================================

When the rows on the top-level testbench moved to ``KZ_PNR_CFG``, six tests
written for the default cluster left the columns that named them. They came
back once the tests took their geometry from the cluster of the testbench.
M004 was drawn on the ``cand_valid_q`` clear at the start or end of a run.
Later edits put two more lines of the same text above it, and the row was
applied to the reset branch of the register, where an assertion still
killed it. It now names its branch and is killed there by ``unit/seq``.

M046 and M047 were drawn on the first of two whole lines of their text in
``kz_seq``. The companion RAM and the program error moved both lines up, so
that the nearest whole line became the other one, and both rows now name
the line above their own. ``unit/seq`` kills both on their own lines. M008
was drawn on the ``if (active)`` that loaded the request fields of
``kz_agen``. The per-port request logic moved the address, data and mask
under ``if (primary[p])``, and the row now lands on the ``if (active)`` that
still loads ``raw`` on port 0, where ``unit/agen`` kills it.

M081 was drawn on the second of two whole lines of its text in
``kz_wsp_prefetch``, the clear of ``captured_q`` on an update or abandon.
The ``acknowledged_q`` register of the crossing reset change moved both
lines down, so that the nearest whole line became the reset branch. The row
now names the line above its own and is killed by ``unit/wsp`` on its own
line again.

Multi-port rows
---------------

Rows M057 to M083 were drawn for two-port memories and multi-port register
files, with ``--since`` on the lines that the change added or changed.
``kz_slot.sv`` is a unit of its own for the draw. The changed lines of the
``wsp`` unit carry no operator, so M081 was drawn from all of its lines, and
M083 replaced M075 from all lines of ``kz_bus`` before M075 came back. No
top row was drawn, because the changed lines of ``kz_top.sv`` carry no
operator and ``kz_top_pnr.sv`` is simulated only as a netlist. Every row
except M081 lies on a line that the change added or changed. Of the 26
rows, 17 are in control logic by the rule of ``draw.py``, which counts M061
as control only because the name ``comp_entry`` matches its enable pattern.
Rows on port, companion and ring logic name top-level tests that reach the
2RW memory 5 and the 1R1W memory 6 of ``KZ_PNR_CFG`` beside their unit
bench. The results of the last run are listed below.

=======  ======  =======  ==================================  =========================
Row      Unit    Logic    Fault                               Result
=======  ======  =======  ==================================  =========================
M057     agen    control  Request clear past the port count   Killed by ``unit/agen``
                          negated
M058     agen    control  Companion row bit of NEXT and SAME  Killed by ``unit/agen``
                          swapped
M059     agen    data     ``raw`` set on ports 1 to 3         Proved, ``equiv/kz_agen``
M060     collar  control  Companion compare built for the     Killed by ``unit/slot``
                          other memories
M061     collar  control  ``comp_entry`` select widened by    Proved,
                          two                                 ``equiv/kz_collar``
M062     collar  data     Companion column bit taken past     Killed by ``unit/slot``
                          the descriptor pipe
M063     wbr     control  System read data of reading ports   Killed by ``unit/slot``
                          negated
M064     wbr     control  Output cells of port 0 only when    Killed by ``unit/slot``
                          it reads
M066     slot    control  Transparent write data of ports 1   Killed by ``tm_cminus_16``
                          to 3 negated
M067     seq     control  Companion table check on other      Killed by ``unit/seq``
                          words than elements
M068     seq     control  Transparent companion check         Killed by ``unit/seq``
                          inverted
M069     seq     data     NEXT companion not seen by the      Killed by ``unit/seq``
                          fetch
M070     seq     data     Loop target scan past the program   Killed by ``unit/seq``
                          reports NEXT
M071     sched   control  Member check of the current pass    Killed by ``unit/sched``
                          negated
M072     sched   control  First session taken for the pass    Killed by ``unit/sched``
                          before the next
M073     sched   data     ``exists_o`` one session past the   Killed by ``unit/sched``
                          count
M074     sched   data     Plan load on an empty rest          Killed by ``unit/sched``
M075     bus     control  Fail return stage index past the    Proved, ``equiv/kz_bus``
                          shift
M076     diag    control  Fail mask only from primary and     Killed by ``unit/diag``
                          companion fails together
M077     diag    control  Lowest grant index from every       Killed by ``unit/diag``
                          other bit
M078     diag    data     Companion fail on every intake      Killed by ``unit/diag``
M079     apb     data     UCODE write check ``&&`` to ``||``  Killed by
                                                              ``apb_regs_header``
M080     apb     data     UCODE_COMP window one word longer   Killed by ``apb_pslverr``
M081     wsp     control  Record confirm flag set on an       Killed by ``unit/wsp``
                          update or abandon
M082     wbr     control  Write cells for ports that cannot   Killed by ``unit/slot``
                          write
M083     bus     control  Companion fail return stage index   Proved, ``equiv/kz_bus``
                          past the shift
=======  ======  =======  ==================================  =========================

M060, M062, M064, M076 and M078 were first run against their unit bench
alone, before the top-level testbench held the multi-port tests, and the
bench killed each of them. ``apb_soft_repair`` left the column of M080
before the row was first run, because it fails on ``KZ_PNR_CFG`` without a
fault in the raw runs of the 2RW memory 5. Those runs pass now that the op
monitor compares ``raw`` on port 0 only, but the test still fails on that
cluster, because its stuck cell in memory 2 lies outside the memory, so M080
is decided by a fixed probe of word 0x300 in ``apb_pslverr``.

A run of the whole table on the multi-port tree, two rows at a time on the
shared machine with the unit coverage builds as they were before the fix of
section Regression run time, took 14,326 s (33,020 s CPU) and decided every
row: 65 killed and 5 proved (M029, M059, M061, M075 and M083), none
survived. Its reference run on ``KZ_PNR_CFG`` passed in 1,165 s.

Crossing reset rows
-------------------

Rows M106 to M111 were drawn with ``--since`` on the lines that the wrapper
serial port changed so that ``wrstn_i`` can fall at any instant (section
Clock domain crossings). The ``wsp`` unit then held 17 such lines, 7 of
them in control logic, and six rows were drawn, three of them in control
logic. No row fell on ``kz_wsp_wbr`` or on ``kz_handshake``, whose only
changed logic line gates two assertions. The rows already on the unit
(M003, M042, M043, M081, M084 and M085) were run again on the changed RTL.
Each row of the unit is listed below with its result. The times are wall and
CPU seconds of one row at a time on 2 cores, with the build cache filled by
one run of the unmutated bench.

=======  =======  ===================================  ==================================  ===========
Row      Logic    Fault                                Result                              Time (CPU)
=======  =======  ===================================  ==================================  ===========
M106     control  Microcode write whenever the held    Killed by ``unit/wsp``, message     26 s (27 s)
                  word is one, delivered or not        kind and command with a write
M107     control  View selection whenever the held     Killed by ``unit/wsp``, unexpected  25 s (26 s)
                  word is not a ROM selection          view selections
M108     control  Acknowledge taken at one edge        Killed by ``unit/wsp`` after a new  22 s (23 s)
                                                       case, see Survivors
M109     data     Programming request whenever the     Killed by ``unit/wsp``, fuse        19 s (21 s)
                  held word is one, delivered or not   request count
M110     data     Acknowledge whenever the handshake   Killed by ``wsp_pop_empty_a``       6 s (8 s)
                  is idle, with no record offered
M111     data     Crossing reset hold cleared only by  Killed by ``a_ring_src`` of         24 s (37 s)
                  both resets together                 ``kz_handshake_props``
M003     data     Command send of bypass and run       Killed by ``unit/wsp``, missing     34 s (51 s)
                  ``||`` to ``&&``                     and wrong commands
M042     control  Destination take negated             Killed by ``wsp_snapshot_step_a``   8 s (10 s)
                                                       in ``unit/wsp``
M043     data     Source accept ``&&`` to ``||``       Killed by ``unit/handshake``        1 s (1 s)
M081     control  Record confirm flag set on an        Killed by ``unit/wsp``, record      18 s (20 s)
                  update or abandon                    order
M084     control  ROM view valid ``&&`` to ``||``      Killed by ``unit/wsp``, KZ_ROM_SIG  23 s (25 s)
                                                       valid bit
M085     data     Repair and OTP view select ``||``    Killed by ``unit/wsp``, selection   21 s (24 s)
                  to ``&&``                            from KZ_FUSE_PGM
=======  =======  ===================================  ==================================  ===========

The twelve rows took 230 s of wall time and 273 s of CPU in all. M108
survived its first run and is killed by the case added for it. The other
five new rows were killed in their first run.

Clock mux rows
--------------

Rows M112 to M119 were drawn with ``--since`` on the lines that the
four-phase handshake of the WBR clock mux added or changed, five on
``kz_clk_mux.sv`` (``wbr`` unit) and three on ``kz_wsp_wbr.sv`` (``wsp``
unit). The rows on ``kz_wsp_wbr.sv`` are the three reset connections of the
mux, drawn by the reset-off operator. Rows M120 to M122 were drawn in the
same way on the lines of ``kz_wsp_wbr.sv`` that the early fall of the select
and the ring mode rule added or changed. Six of the eleven rows are in
control logic. Each row is listed below with its result. The times are wall
and CPU seconds of one row at a time on 2 cores, without a compiler cache.

=======  ======  =======  ===================================  ==================================  ===========
Row      Unit    Logic    Fault                                Result                              Time (CPU)
=======  ======  =======  ===================================  ==================================  ===========
M112     wbr     control  ``enable1_q`` held                   Killed by ``unit/clk_mux``, never   22 s (28 s)
                                                               on WRCK
M113     wbr     control  ``enable0_q`` select term ``&&``     Killed by ``unit/clk_mux``, stays   22 s (27 s)
                          to ``||``                            on ``clk_i``
M114     wbr     control  Request falls at the acknowledge     Killed by ``clk_mux_both_a`` in     11 s (17 s)
                          or with the select low               ``unit/clk_mux``
M115     wbr     control  Request rises whenever the           Killed by ``clk_mux_both_a`` in     14 s (21 s)
                          acknowledge is low                   ``unit/clk_mux``
M116     wbr     data     Acknowledge synchronizer without     Survived, waived                    54 s (80 s)
                          the switch reset
M117     wsp     data     ``rst0_ni`` of the mux tied off      Killed by ``unit/wsp``, WBR clock   39 s (59 s)
                                                               edges in ``rst_ni``
M118     wsp     data     ``rst1_ni`` of the mux tied off      Killed by ``clk_mux_both_a`` in     31 s (49 s)
                                                               ``unit/wsp``, ``wrstn_i`` with
                                                               WRCK stopped
M119     wsp     data     ``switch_rst_ni`` of the mux tied    Killed by ``unit/wsp``, no return   40 s (59 s)
                          off                                  to ``clk_i`` after ``wrstn_i``
                                                               with WRCK stopped
M120     wsp     control  Ring mode with every select          Killed by ``unit/wsp``, ring mode   39 s (59 s)
                                                               shown in WS_EXTEST
M121     wsp     control  ``select_q`` held                    Killed by ``unit/wsp``, never on    45 s (64 s)
                                                               WRCK
M122     wsp     data     Select only in the tail of a run     Killed by ``unit/wsp``, not on      44 s (62 s)
                                                               WRCK at the 8th WRCK edge
=======  ======  =======  ===================================  ==================================  ===========

The eleven rows took 361 s of wall time and 525 s of CPU in all. M116 and
M117 are argued under Survivors.

Survivors
---------

Every row that has survived its drawn tests is listed below with what now
decides it.

=======  ===============================  ====================================
Row      Fault                            Decided by
=======  ===============================  ====================================
M027     Record end of ``kz_fuse``        Killed by ``fuse_pgm_no_soft_repair``
M029     Widened ``irq_clear`` select     Proved, ``equiv/kz_apb``
M030     Widened ``req_index_q`` select   Proved, ``equiv/kz_apb``, until the
                                          row left with its line
M031     APB write check                  Killed by ``apb_read_keeps`` before
                                          the row left, and on its new line by
                                          ``apb_pslverr``
M035     Run end of ``kz_sched``          Killed by ``wsp_status_run``
M041     ``kz_rst_sync`` output read      Killed by ``unit/rst_sync``
         from ``stage_q[STAGES+1]``
M046     Bubble count of ``kz_seq`` kept  Killed by ``unit/seq``
         past the end of a run
M059     ``raw`` of ``kz_agen`` set on    Proved, ``equiv/kz_agen``
         ports 1 to 3
M061     Widened ``comp_entry`` select    Proved, ``equiv/kz_collar``
M066     Transparent write data of ports  Killed by ``tm_cminus_16``
         1 to 3 in ``kz_slot``
M080     UCODE_COMP window of ``kz_apb``  Killed by ``apb_pslverr``
         one word longer
M081     Record confirm flag of           Killed by ``unit/wsp``
         ``kz_wsp_prefetch``
M083     Companion fail return stage of   Proved, ``equiv/kz_bus``
         ``kz_bus`` past the shift
M108     Acknowledge of                   Killed by ``unit/wsp``
         ``kz_wsp_prefetch`` taken at
         one edge
M116     Acknowledge synchronizer of      Waived
         ``kz_clk_mux`` without the
         switch reset
M117     ``rst0_ni`` of the WBR clock     Killed by ``unit/wsp``
         mux tied off
=======  ===============================  ====================================

M041 reads a bit outside the two-flop vector. Verilator folds a constant
index outside its vector back into it, so every Verilator test sees the
unmutated bit, and the row was waived as equivalent in simulation. The
language reads X there. ``unit/rst_sync`` runs the synchronizer in Icarus
Verilog, which keeps X, and checks that ``rst_no`` is a known 0 in reset and
a known 1 from the second clock edge after release.

M046 keeps the test-pass bubble count after the run ends. The count runs out
before the first op of any later run, so the ports of ``kz_seq`` are equal,
and the row was waived as equivalent in simulation. When a test pass stops
right after the op that starts the bubbles and a prediction pass or a plain
march starts in the first cycle after ``done_o``, the remaining count meets
a run that is not a test pass and ``bubble_in_test_a`` fails. The restart
cases of ``unit/seq`` do exactly that.

M059 sets ``raw`` in the port 1 to 3 requests of ``kz_agen``. Only port 0
carries ``raw`` to the pins, so no test can see it, and the proof covers
all 32 memory versions. M061 widens a select that the assignment cuts back.
M066 passed ``unit/slot``, and its drawn top-level tests run no
transparent march, so it names ``tm_cminus_16`` alone, which kills it. M040
also names ``unit/rst_sync``, which kills it before its top-level tests
run. A row's unit benches run before its top-level tests, and the
top-level tests run only when no bench has killed the row, so a row that
a bench kills no longer builds the top-level testbench. M083 reads a stage
past the top of the two-stage return shift, which the assignment cuts back.

M080 makes 0x300, the first REPAIR word, decode as a companion word. No
test that passes on ``KZ_PNR_CFG`` without a fault touches that word.
``apb_pslverr`` probes it only by chance, and ``apb_soft_repair``, which
reads every REPAIR word, fails there. A fixed probe of 0x300 in
``apb_pslverr`` passes without the fault and kills the row, because the
write to the read-only word then gets no ``PSLVERR``. That probe is now part
of the fixed list of ``apb_pslverr``.

M081 sets the record confirm flag of ``kz_wsp_prefetch`` on an update or an
abandoned capture instead of clearing it. The flag is loaded again by every
KZ_DIAG capture, and every update of the drawn bench followed one. A case of
``unit/wsp`` now pulses UpdateWR alone, once after a confirming update and
once after a KZ_DIAG capture abandoned by a WIR scan, and checks that no
record is popped in either.

M108 keeps ``acknowledged_q`` of ``kz_wsp_prefetch`` high, so a record pops
when the acknowledge has been seen at one edge. The clear of the WRCK half
ends the busy state of every second offer, and the drawn bench asserts the
``clk_i`` crossing reset at the same edge as the cleared acknowledge arrives,
so the row survived. A case of ``unit/wsp`` now holds the first stage of
that reset for one more edge, the 3-edge case of section Clock domain
crossings, and resets the wrapper between capture and update. With the
fault, ``rec_pop_o`` rises at the edge where the crossing reset clears it,
a pulse of no width in simulation that no FIFO edge samples. The case counts
every rise of ``rec_pop_o`` and fails on one without a confirm, in 4 of its
8 resets at each clock ratio. Without the fault it passes.

M116 leaves the acknowledge synchronizer of ``kz_clk_mux`` out of the
switch reset. In ``kz_wsp`` every switch reset begins while the WRCK side is
held, at the second ``clk_i`` edge after a ``wrstn_i`` fall or together
with ``rst_ni``, and by then the synchronizer has taken the cleared WRCK
enable. With ideal synchronizers no output of ``kz_wsp_wbr`` changes. A
first stage that resolves one edge late brings the cells back on ``clk_i``
one cycle later, within the 8 ``clk_i`` cycles that the WBR clock section
of the Konstanz-MBIST Interface Specification allows. ``unit/clk_mux``, which
asserts the switch reset as early as one ``clk_i`` edge after ``rst1_ni``,
measures a return 1.49 ``clk_i`` cycles after ``switch_rst_ni`` with the
fault, against 0.49 without it. No check taken from the specification
fails, so the row is waived. ``equiv.py`` refuses ``kz_clk_mux``, which has
three clock edges, so the row cannot be proved.

M117 ties off ``rst0_ni`` of the mux, so ``enable0_q`` rises once the
crossing reset has cleared the switch and the cells run on ``clk_i`` while
``rst_ni`` is low. It survived its first run, and the count of WBR clock
edges in ``rst_ni`` added to ``unit/wsp`` for it kills it (section Clock
domain crossings, WBR clock mux).

The table holds 104 rows, all run at least once. The last run of the whole
table, on the tree before the crossing reset change, decided its 87 rows
(78 killed, 9 proved). The six rows drawn for that change are killed, and of
the eleven rows of the clock mux ten are killed and M116 is waived. That
gives 94 killed, 9 proved and 1 waived. The whole table was not run again
on the changed trees. The 12 rows of the ``wsp`` unit were run on the tree
of the crossing reset change, and the 11 rows of the clock mux on the tree
with the early select fall.

Coverage
========

Every bench of ``make test`` (the unit benches, ``tb_top`` and ``tb_chain``)
is built by Verilator with line and user coverage
(``--coverage-line --coverage-user``) and with assertions on. Each entry
leaves one data file in ``$(BUILD)/coverage``, named after its result file
(``unit_seq.dat``, ``top_march_cminus_all_s1.dat``). A unit bench that runs
more than once, once per clock ratio, is merged into its one file.
``unit/rst_sync`` runs on Icarus Verilog, which keeps X and writes no
coverage data, so a coverage build also runs the same bench on a Verilator
model, and both runs must pass. ``make coverage-report`` merges the files of the last ``make test`` in the
same ``BUILD`` with ``verilator_coverage``, prints the tables below and
writes the missed lines and branch arms of every file to
``$(BUILD)/coverage/misses.txt``. ``make coverage`` runs ``make test`` and
then the report. In CI the coverage phase follows the test phase and reads
only the data that it left. The mutant runs call ``dv/run_tests.sh``
without ``COVERAGE=1`` and build without coverage.

Toggle coverage is not part of the gating build, because with it the
top-level testbench took 37 to 44 minutes to build. ``make coverage-toggle``
builds every bench with ``--coverage-toggle`` added in
``$(BUILD)/toggle``, runs the same entries and prints a toggle column that
is not gated. It is not run in CI.

Code points
-----------

Verilator writes one point per piece of code with the number of times it
ran. A line of the data file holds the key and the count of one point. The
key gives the file (``f``), line (``l``), column (``n``), type (``t``),
comment (``o``), hierarchy (``h``) and the source lines that the point
stands for (``S``, for example ``105-107`` or ``117,119,126-131``). The points
that ``--coverage-line`` and ``--coverage-user`` produce are listed below, as
read from the data files of this version (5.052).

======================================  ==========  =====================  ======================================
Code                                    Type        Comment                Points
======================================  ==========  =====================  ======================================
Straight-line statements of a process   line        ``block``              One per block
``if`` with or without ``else``         branch      ``if``, ``else``       Two, the ``else`` also when none is
                                                                           written
``if`` ... ``else if`` ... ``else``     line        ``elsif``, ``if``,     One per arm, ``elsif`` for every
                                                    ``else``               condition but the last, ``else`` at
                                                                           the line of the last condition
``case`` item, ``default`` included     line        ``case``               One per item
Conditional operator ``?:``             branch      ``cond_then``,         Two
                                                    ``cond_else``
``KZ_COVER`` property                   user        Property name          One
Covergroup bin, cross bins included     covergroup  None                   One, ``h`` holds group, point and bin
======================================  ==========  =====================  ======================================

The type field therefore does not separate lines from branches. The arms of
an ``else if`` chain and of a ``case`` are line points, while a lone ``if``
and a conditional operator give branch points, and an ``else if`` chain
without a final ``else`` ends in a pair of branch points. A continuous
assignment gives no point of its own, only its conditional operators do.
``dv/cov/report.py`` ignores the type of code points and derives both
figures as follows.

- A line is a source line named in the ``S`` field of a line or branch
  point. It is hit when at least one point that names it has a count above
  zero. An unwritten ``else`` names no line.
- A branch is a line or branch point whose comment is not ``block``. A lone
  ``if`` therefore counts two branches, a chain of n conditions n + 1, a
  ``case`` one per item and a conditional operator two.
- The points of every instance and every bench are folded onto their file,
  line, column and comment, so that a point is hit when any instance in any
  bench hit it. Code in a generate branch that no instance builds gives no
  point and is not counted.

An assertion gives no point, and neither does its action block. Each unit
owns the files of its folder under ``rtl``, except that ``kz_agen`` also
owns ``kz_pattern``, ``kz_wbr`` owns the boundary cells and
``kz_clk_mux``, ``kz_collar`` owns ``kz_slot``, and ``kz_top`` owns the
rest of ``rtl/common`` and ``rtl/pkg``.

Targets
-------

The report fails unless each of the following holds, or the shortfall is
listed in ``dv/cov/known_misses.txt`` with its figure and reason.

- Every unit and the whole block reach 90% of their lines and 90% of their
  branches.
- Every ``KZ_COVER`` point is hit.
- Every bin of ``kz_cov_monitor`` and ``kz_cov_chain`` is hit, crosses
  included.

It also fails when an entry of ``make test`` left no data file, when a
testbench was not built, when a line of a data file cannot be read or holds
an unknown type or comment, and when a point lies inside an exclusion,
which happens when a bench was built without ``dv/cov/kz_cov.vlt`` or an
excluded range has moved.

Exclusions
----------

``dv/cov/kz_cov.vlt`` is read by every instrumented build. It switches
line coverage off for the testbench files, which leaves their covergroups
in place, and excludes the RTL lines listed below. The reason of each
exclusion is the comment above it, and the report prints every exclusion
with the first line of its range. A generate branch that the default
cluster does not build needs no exclusion, because it gives no point.

==================  =========  ========================================  ========================================
File                Lines      Code                                      Reason
==================  =========  ========================================  ========================================
``kz_fuse.sv``      410        ``default`` arm of the controller state   The state holds 12 of 16 encodings
``kz_fuse.sv``      498-571    Assertion bookkeeping of the OTP program  Left out of synthesis, read only by
                               path (```ifndef SYNTHESIS``)              assertions
``kz_fuse_otp.sv``  56         ``default`` arm of the request state      Encoding 3 is never assigned
``kz_fuse_rec.sv``  127        ``default`` arm of the record phase       Taken only by a next word after
                                                                         ``PH_END``, which ``a_next_past_end``
                                                                         forbids
==================  =========  ========================================  ========================================

Coverage results
----------------

The coverage phase of ``bash .ci/run`` on the multi-port tree (version
1.2, default cluster) merged the 14 unit bench entries and the 219
top-level and chain tests of ``make test``, all of which passed. The units
are listed below, with lines and branches as hit and total after the
exclusions above.

==========  ========================  ====================  ======
Unit        Lines                     Branches              Cover
==========  ========================  ====================  ======
kz_wsp      154 of 154 (100%)         84 of 84 (100%)       None
kz_apb      185 of 185 (100%)         76 of 76 (100%)       None
kz_sched    352 of 352 (100%)         110 of 110 (100%)     4 of 4
kz_seq      433 of 433 (100%)         167 of 168 (99.4%)    None
kz_bus      58 of 58 (100%)           10 of 10 (100%)       None
kz_agen     97 of 97 (100%)           55 of 55 (100%)       None
kz_wbr      143 of 143 (100%)         40 of 40 (100%)       None
kz_collar   154 of 154 (100%)         59 of 59 (100%)       None
kz_diag     216 of 216 (100%)         72 of 72 (100%)       None
kz_bira     449 of 449 (100%)         166 of 166 (100%)     2 of 2
kz_fuse     320 of 320 (100%)         151 of 151 (100%)     4 of 4
kz_top      37 of 37 (100%)           18 of 18 (100%)       None
Block       2,598 of 2,598 (100%)     1,008 of 1,009        10 of 10
                                      (99.9%)
==========  ========================  ====================  ======

The missed arm is ``kz_seq_fetch.sv`` line 177, a prediction pass of an
element without reads. Ten of the 14 exclusions are constant functions of
the multi-port code (port tables, cell counts, companion masks), which set
parameters at elaboration and never run in simulation, and one is the arm
that raises the port clash flag of ``kz_agen``, which only an assertion
reads. Of the 418 functional bins 401 were hit. The 17 others are listed in
``dv/cov/known_misses.txt``: 15 belong to the 1R2W and 3R1W kinds, which
neither cluster of the testbench has, one is the saturated fail counter
and one the reserved companion kind, which only the sequencer bench drives.
In the first coverage run of the merged tree the port passes and
companions were sampled from an open input, because the coverage monitor
was not connected to ports 1 to 3. It is now.

The figures of version 1.0 follow. They were measured by the coverage
phase of ``bash .ci/run``
(``make coverage-report`` after ``make test``) on the default cluster, over
the 12 unit bench entries and the 141 top-level and chain tests of
``make test``, all of which passed. Lines and branches are given as hit and
total after the exclusions above. The cover column counts the ``KZ_COVER``
points of the unit.

==========  ========================  ====================  ======
Unit        Lines                     Branches              Cover
==========  ========================  ====================  ======
kz_wsp      154 of 154 (100%)         84 of 84 (100%)       None
kz_apb      169 of 169 (100%)         75 of 75 (100%)       None
kz_sched    260 of 262 (99.2%)        75 of 76 (98.7%)      2 of 2
kz_seq      284 of 284 (100%)         105 of 106 (99.1%)    None
kz_bus      51 of 51 (100%)           10 of 10 (100%)       None
kz_agen     49 of 49 (100%)           23 of 23 (100%)       None
kz_wbr      73 of 73 (100%)           20 of 20 (100%)       None
kz_collar   63 of 63 (100%)           22 of 22 (100%)       None
kz_diag     195 of 195 (100%)         71 of 71 (100%)       None
kz_bira     449 of 449 (100%)         166 of 166 (100%)     2 of 2
kz_fuse     320 of 320 (100%)         151 of 151 (100%)     4 of 4
kz_top      37 of 37 (100%)           18 of 18 (100%)       None
Block       2,104 of 2,106 (99.9%)    820 of 822 (99.8%)    8 of 8
==========  ========================  ====================  ======

Two lines and two branches are missed, in two places that a test can
reach. In ``kz_sched`` (lines 364 and 365) no test aborts a run while the
scheduler is in ``SCHED_PLAN``. In ``kz_seq`` (line 451) no write
instruction selects all lanes (``arg[1:0]`` equal to 3).

The functional bins of ``kz_cov_monitor`` and ``kz_cov_chain`` were hit
as given below. The one missed bin is listed in ``dv/cov/known_misses.txt``
with its reason.

===================  ===========  =========================================
Covergroup           Bins hit     Missed bins
===================  ===========  =========================================
``cg_apb``           62 of 62     None
``cg_corner``        5 of 5       None
``cg_error``         13 of 14     ``saturated``, unreachable at the top
                                  level
``cg_march``         105 of 105   None
``cg_memory``        48 of 48     None
``cg_otp_burn``      4 of 4       None
``cg_otp_load``      8 of 8       None
``cg_otp_request``   5 of 5       None
``cg_sessions``      16 of 16     None
``cg_verdict``       17 of 17     None
``cg_wir``           38 of 38     None
Total                321 of 322
===================  ===========  =========================================

The cost of the coverage build is given below in CPU seconds. The
instrumented column was measured by ``make coverage`` and the
uninstrumented one by ``dv/run_tests.sh`` without ``COVERAGE=1``, on the
same tree and the same shared 8-core machine, with other builds running.
Both ran with ``JOBS=2``, ``TB_JOBS=2``, ``CHAIN_JOBS=1`` and
``UNIT_JOBS=1`` and started from an empty compiler cache. The runs are
the total less the builds, so they include the unit bench runs and, for
the instrumented column, the report of about 7 s.

==============================  ==============  ================
Step                            Instrumented    Uninstrumented
==============================  ==============  ================
``tb_top`` build                753 s           628 s
``tb_chain`` build              481 s           367 s
Unit bench builds               555 s           493 s
Runs                            3,090 s         1,942 s
Total CPU time                  4,878 s         3,431 s
Wall time                       2,130 s         1,323 s
==============================  ==============  ================

Corner cases
------------

Each corner case of the requirements has one bin of the ``cg_corner``
covergroup. ``kz_cov_monitor`` samples the first four in ``tb_top`` from the
ports of the block and the fault lists of the memory models, and
``kz_cov_chain`` samples the chain case in ``tb_chain``. Both covergroups
carry the same bin names, so the merged data of ``make coverage`` holds one
set. The bins, the condition that samples each and the top-level tests that
hit it are listed below.

=========================  =========================================  ==============================
Bin                        Sampled when                               Tests
=========================  =========================================  ==============================
``status_during_march``    A KZ_STATUS capture shows ``busy``, and a  ``diag_status_during``,
                           memory takes a test operation before the   ``cov_wir_all``
                           shift of that capture ends
``fifo_full_down_last``    The record that a KZ_STATUS capture shows  ``cov_fifo_full_down``,
                           as the 32nd in the FIFO is drained, and    ``diag_fifo_full_down_last``
                           it is the last operation of a down
                           element at address 0 of the deepest
                           memory of a main-array run
``reset_mid_march``        ``rst_ni`` falls within 16 cycles of a     ``march_reset_mid``,
                           test operation of a run, and ``lock_o``    ``bira_reset_mid``,
                           returns to 0 with no write at any memory   ``apb_rst_mid_run``
                           during the reset or while it stays locked
``faulty_spare_row``       A spare-row read reaches a word on which   ``bira_spare_stuck``,
                           the memory model carries a fault           ``bira_spare_dead``
``chain_bypass``           A data register update reaches one         ``wsp_chain_bypass``,
                           instance while the other holds WS_BYPASS   ``extest_chain``
=========================  =========================================  ==============================

The hits were read from the coverage data files of every entry of
``dv/tests/top.list`` and of the two chain tests, run on ``tb_top`` and
``tb_chain`` built with ``--coverage-user`` and otherwise the flags of
``dv/run_tests.sh``. The coverage phase of ``bash .ci/run`` confirmed every
corner bin on the merged data of ``make test``.

Cells per unit
==============

``make synth`` keeps the units below as modules of their own
(``SYNTH_KEEP_MODULES`` in ``syn/config.mk``), so that the netlist can be
counted per instance. ``syn/unit_cells.py`` reads the synthesized netlist and
writes the counts to ``$(BUILD)/synth/units.txt``, and ``make synth`` fails
when a unit is missing from the netlist. The cells of a unit include its
flops. Buffers and delay cells are counted apart, both those that ABC
inserts to drive large fanouts and those that connect a tie cell to a unit
output, and the share is taken of the cells of the whole block without
them. A kept unit is optimized on its own, so a constant at one of its
inputs is not propagated into it, and a constant at one of its outputs is
not propagated out of it.

Version 1.2
-----------

The tables below compare the multi-port tree of version 1.2 with version
1.1, both measured by ``make synth`` (the runs of 264,747 and 218,554 cells
in section Results), before memories 11 and 14 of the default cluster became
register files. The first table gives the units outside the slots and
the slot units summed over the 16 slots. The block row leaves out the 93
tie cells of version 1.2 and the 92 of version 1.1.

==============  ========  ======  =======  ======  ========  ======  =======  ======
\               Version 1.1                        Version 1.2
--------------  ---------------------------------  ---------------------------------
Unit            Cells     Flops   Buffers  Share   Cells     Flops   Buffers  Share
==============  ========  ======  =======  ======  ========  ======  =======  ======
kz_wsp             9,033   3,171      845    5.2%     9,398   3,376      899    4.9%
kz_sched           2,804     488      927    1.6%     3,924     570    1,195    2.0%
kz_apb             1,772     184      325    1.0%     1,842     189      341    1.0%
kz_seq             4,229   1,325      608    2.4%     7,278   2,160    1,033    3.8%
kz_bus               985     580      102    0.6%     1,035     630      127    0.5%
kz_diag           16,717   6,044    9,028    9.7%    18,483   6,527   10,007    9.6%
kz_fuse           14,396   2,272    4,017    8.3%    14,389   2,272    4,051    7.5%
kz_agen (16)       2,260     481    2,530    1.3%     3,060     647   10,747    1.6%
kz_wbr (16)       14,164   2,003    5,859    8.2%    15,649   2,249   21,171    8.2%
kz_collar (16)    36,247  14,317    6,955   20.9%    39,595  15,415    7,611   20.7%
kz_bira (16)      68,087   6,606   13,879   39.3%    66,915   6,606   13,377   34.9%
kz_top glue        2,533      34      160    1.5%    10,102      34    2,425    5.3%
Block            173,227  37,505   45,235  100.0%   191,670  40,675   72,984  100.0%
==============  ========  ======  =======  ======  ========  ======  =======  ======

The second table gives the cells of each slot unit, flops included and
buffers excluded. Memories 0, 5, 6 and 10 were the multi-port memories of
the default cluster in that run, and the other twelve were single-port SRAMs
(1RW).

====  =====  ======  =====  ======  ======  ======  =====  ======  ======
\     \      Version 1.1                    Version 1.2
----  -----  -----------------------------  -----------------------------
Slot  Kind   agen    wbr    collar  bira    agen    wbr    collar  bira
====  =====  ======  =====  ======  ======  ======  =====  ======  ======
0     2R2W       86    276     757     226     281    673   1,238     226
1     1RW       152    848   2,008   3,032     154    848   2,030   3,129
2     1RW       136    496   1,285   2,704     138    496   1,321   2,674
3     1RW       155  1,686   4,334  13,565     152  1,686   4,510  13,487
4     1RW       156  1,497   3,785   3,540     158  1,497   3,874   3,375
5     2RW       150    809   2,031   2,808     362  1,473   3,844   2,986
6     2R1W      120    436   1,167     261     339    781   2,085     315
7     1RW       161    954   2,316  12,278     163    954   2,378  11,824
8     1RW       140    626   1,821   2,877     141    626   1,662   2,699
9     1RW       142  1,672   4,262   3,627     144  1,672   4,278   3,820
10    1R1W      136    308     780     639     293    387     856     629
11    1RW       118    993   2,492   1,171     120    993   2,453   1,142
12    1RW       145  1,511   3,839  12,922     147  1,511   3,775  12,307
13    1RW       164    504   1,270   2,636     166    504   1,284   2,657
14    1RW       149  1,137   2,953   3,251     150  1,137   2,910   3,070
15    1RW       150    411   1,147   2,550     152    411   1,097   2,575
====  =====  ======  =====  ======  ======  ======  =====  ======  ======

A later ``make synth`` run took the released tree, with memory 11 a 1R2W
and memory 14 a 3R1W register file at read latency 2. It met 80 MHz with
+1.380 ns worst slack (feedthrough), +5.300 ns on ``clk_i`` and +4.128 ns on
``wrck_i``, no failing endpoint and no crossing without an exception, and
gave 271,179 cells (73,631 buffers) and 41,999 flops in 2,062 s with four
cores. Slot 11 grew to 334, 2,376, 2,599 and 1,134 cells (agen, wbr, collar
and bira) and slot 14 to 445, 2,341, 5,349 and 3,042 cells, because both now
have the boundary cells of their extra ports, the port tables of the
address generator and the companion compare in the collar. The analyzers
of memories 3, 7 and 12 took 13,020, 11,793 and 12,477 cells in this run.

The changes from version 1.1 and their causes are listed below.

==============  ===================================================================
Unit            Change and cause
==============  ===================================================================
kz_wsp          365 cells and 205 flops more. The status is 727 bits long instead of 668 and is
                held three times, and the fail record of the prefetch has 133 bits
                instead of 128.
kz_sched        1,120 cells and 82 flops more. The planner plans pass by pass with
                doubled weights and holds a session register for every pass of
                every memory.
kz_apb          70 cells more, for the companion window, SETUP bit 10 and the
                wider STATUS fields.
kz_seq          3,049 cells and 835 flops more. The companion RAM of 32 words of
                24 bits takes 768 flops, the slot, element and candidate
                registers carry the companion fields, and the fetch makes the
                program checks.
kz_bus          50 cells more, all of them flops, for the companion fail bits
                in the return stages and the wider op and context.
kz_diag         1,766 cells and 483 flops more, for the second fail bit of every
                memory in the intake and the pending entries, the record of 133
                bits in the FIFO and the fail counters of 27 bits.
kz_fuse         No change in RTL, 7 cells fewer.
kz_agen         157 to 219 cells more in slots 0, 5, 6 and 10, for the port tables
                of the passes, the companion decision, the address of a next
                companion and the request registers of ports 1 to 3. The
                single-port slots are unchanged within a few cells.
kz_wbr          The cells of ports 1 to 3 in slots 0, 5, 6 and 10, 238 boundary
                cells in all for a register of 2,241 bits, and the ring-conflict
                check with its two flops per slot. The single-port slots are
                unchanged.
kz_collar       481 to 1,813 cells more in slots 0, 5 and 6, for the companion
                compare path and the second fail-buffer bank of 16 syndromes of
                the test width (128, 544 and 256 flops). Slot 10 keeps one bank
                and grows by 76 cells and 17 flops. The single-port slots move by
                -159 to +176 cells with their flops unchanged.
kz_bira         No change in RTL. The counts move between runs of the flow.
kz_top glue     7,569 cells more, 7,296 of them in the transparent write data
                of ``kz_slot``, which is flattened into ``kz_top``. The XOR
                with the base word is formed for all four ports of every slot
                (4,864 XNOR and 4,864 NAND3 cells, against 1,216 XNOR and 1,216
                NAND2 cells for port 0 in version 1.1), because ``kz_agen`` is
                kept and the glue cannot see that a port which the memory lacks
                never writes.
==============  ===================================================================

Of the 72,984 buffers of version 1.2, 30,755 connect a tie cell to a unit
output (7,725 of 45,235 in version 1.1), 9,336 of them in ``kz_agen`` and
17,459 in ``kz_wbr``. They hold the outputs of the ports that a memory
lacks at 0 across the boundary of a kept unit, for example 507 request bits
of ``kz_agen`` in every single-port slot. The glue XOR above and these
buffers follow from keeping the units, which the layout does not do
(section Layout, Flow). The tie buffers and the glue cells were counted in
the netlist that ``make synth`` wrote (``1_2_yosys.v``), by the driver of
every buffer input and by the cell type, which no make target does.

The analyzers of the memories with 4 spare rows and 4 spare columns take
13,487 cells (memory 3), 11,824 (memory 7) and 12,307 (memory 12), so
memories 3 and 12 exceed the budget of 12,000 cells and memory 7 is within
it. The other analyzers take 226 to 3,820 cells, and the largest with 2 and
2 spares is memory 9 with 3,820, within 4,000.

Versions 1.0 and 1.1
--------------------

The tables below give version 1.0 of the default cluster as measured by
``make synth``. Before is the block of the column Units kept in section
Results, with the analyzer that held its row addresses and bit positions
per sub-analyzer and the parallel repair registers. After is the block
with the line-table analyzer, the repair chain and the handshake crossings.
The first table gives the units outside the slots and the slot units summed
over the 16 slots.

==============  ========  ======  =======  ======  ========  ======  =======  ======
\               Before                             After
--------------  ---------------------------------  ---------------------------------
Unit            Cells     Flops   Buffers  Share   Cells     Flops   Buffers  Share
==============  ========  ======  =======  ======  ========  ======  =======  ======
kz_wsp             8,318   2,928      779    3.7%     8,805   3,110      826    5.4%
kz_sched           2,670     450      923    1.2%     2,632     450      887    1.6%
kz_apb             3,248     167      526    1.4%     3,248     167      526    2.0%
kz_seq             3,602   1,236      517    1.6%     3,643   1,236      517    2.2%
kz_bus               945     540       82    0.4%       945     540       82    0.6%
kz_diag           16,717   6,044    9,094    7.4%    16,666   6,044    9,028   10.2%
kz_fuse           12,930   1,705    3,873    5.7%    13,420   2,272    3,919    8.2%
kz_agen (16)       2,133     433    2,535    0.9%     2,129     433    2,529    1.3%
kz_wbr (16)       14,164   2,003    5,859    6.3%    14,164   2,003    5,859    8.7%
kz_collar (16)    29,579  12,117    4,995   13.1%    29,579  12,117    4,995   18.1%
kz_bira (16)     131,986  12,073   88,212   58.3%    67,791   6,606   13,700   41.6%
kz_top glue          101      34       23    0.0%       101      34       23    0.1%
Block            226,393  39,730  117,418  100.0%   163,123  35,012   42,891  100.0%
==============  ========  ======  =======  ======  ========  ======  =======  ======

The second table gives the cells of each slot unit, flops included and
buffers excluded.

====  ======  =====  ======  ======  ======  =====  ======  ======
\     Before                         After
----  -----------------------------  -----------------------------
Slot  agen    wbr    collar  bira    agen    wbr    collar  bira
====  ======  =====  ======  ======  ======  =====  ======  ======
0         79    276     487     143      79    276     487     214
1        144    848   1,702   3,763     144    848   1,702   3,081
2        129    496     991   3,243     129    496     991   2,739
3        134  1,686   4,326  33,966     133  1,686   4,326  13,582
4        150  1,497   3,018   4,263     150  1,497   3,018   3,386
5        143    809   1,664   3,372     143    809   1,664   2,794
6        113    436     905     137     113    436     905     342
7        154    954   1,899  32,258     154    954   1,899  11,899
8        133    626   1,327   3,182     133    626   1,327   2,662
9        135  1,672   3,460   4,943     135  1,672   3,460   3,957
10       129    308     517     602     129    308     517     633
11       111    993   2,008   1,443     110    993   2,008   1,108
12       138  1,511   3,106  30,814     138  1,511   3,106  12,782
13       157    504     988   3,115     155    504     988   2,659
14       140  1,137   2,320   3,850     140  1,137   2,320   3,374
15       144    411     861   2,892     144    411     861   2,579
====  ======  =====  ======  ======  ======  =====  ======  ======

Version 1.1 adds the transparent marches, mostly in the collars. ``make
synth`` of version 1.1 gave 220,527 cells (45,348 of them ABC buffers) and
37,491 flops, with +1.380 ns worst setup slack at the slow corner (the
feedthrough budget), +5.300 ns on ``clk_i`` paths and no failing endpoint,
in 1,691 s on four cores beside the regression. The collars grew from 29,579
to 36,247 cells and from 12,117 to 14,317 flops in all, because each holds a
MISR of at least 32 bits, the predicted signature and a base register of its
width. The collar of each slot is listed below, cells without buffers, with
the After column above as 1.0.

====  ======  ======  ======
Slot  1.0     1.1     Flops
====  ======  ======  ======
0        487     757     300
1      1,702   2,008     816
2        991   1,285     530
3      4,326   4,334   1,682
4      3,018   3,785   1,478
5      1,664   2,031     835
6        905   1,167     473
7      1,899   2,316     936
8      1,327   1,821     670
9      3,460   4,262   1,656
10       517     780     314
11     2,008   2,492   1,016
12     3,106   3,839   1,509
13       988   1,270     525
14     2,320   2,953   1,137
15       861   1,147     440
====  ======  ======  ======

``make synth`` was run again on version 1.1 with the APB read multiplexer
driven from the registered decode, after layout run E had ended, with two
cores beside other builds. It gave 218,554 cells (45,235 of them ABC
buffers) and 37,505 flops, +1.380 ns worst setup slack at the slow corner
(the feedthrough budget), +5.300 ns on ``clk_i`` paths, +4.038 ns on
``wrck_i`` paths and no failing endpoint, in 1,517 s. ``kz_apb`` fell from
3,248 to 1,772 cells, because the read data is no longer registered beside
the decode in the setup phase. The analyzers of the memories with 4 spare
rows and 4 spare columns gave 13,565 cells (memory 3), 12,278 (memory 7)
and 12,922 (memory 12), and the other analyzers 226 to 3,627 cells, with the
analyzer RTL unchanged since the After run. The count of memory 7 moved from
11,899 in the After run and 11,695 in the version 1.1 run to 12,278 in this
one, so it varies by about 5 % between runs of the flow on one analyzer.

The synthesis of the before run took 5,412 s on two cores of the shared
machine, against 3,109 s for the flat netlist on four, and that of the
after run 1,727 s. Keeping the units leaves 117,217 ABC buffers instead of
271,554, and 226,393 other cells, about as many as the flat netlist.

The analyzers take the largest share of the block. In the before run they
took 131,986 cells (58.3 %), and the three memories with 4 spare rows and 4
spare columns (3, 7 and 12) took 30,814 to 33,966 cells each, 13.6 % to
15.0 % of the block apiece, because each of their 29 sub-analyzers held its
own row addresses, bit positions and comparators. In the after run the
analyzers take 67,791 cells (41.6 %) and no single analyzer reaches 10 %.
Memories 3 and 12 still exceed the budget of 12,000 cells for 4 and 4
spares, with 13,582 and 12,782 cells, while memory 7 takes 11,899. Every
memory with 2 and 2 spares now stays within 4,000 cells, the largest being
memory 9 with 3,957.

The collars take 29,579 cells, 18.1 % of the block after the rework, though
no single collar exceeds 3 %. About 9,500 of their 12,117 flops are the fail
buffers, which held 16 syndromes of the tested width (data and spare
columns) per memory in that run.

``kz_diag`` takes 16,666 cells after the rework, 10.2 % of the block. About
4,100 of its 6,044 flops hold the record FIFO, 32 records of 128 bits in
flops behind the RAM wrapper, and much of its logic is the 32-to-1 read
multiplexer of that FIFO.

``kz_wsp`` is larger than its job needs. Its 3,110 flops after the rework
(2,928 before) hold the 649-bit status three times, in the ``clk_i`` snapshot, in the WRCK hold register and
in the shift register of the data registers. One of these copies is more
than the capture needs, and the view is held in the same way.

Layout
======

Reduced cluster
---------------

The default cluster is too large to route on the build machines, so
``make pnr`` lays out ``kz_top`` with ``KZ_PNR_CFG`` from ``kz_pkg``. It is
still one instance with 16 slots. Its memories are shallower and narrower
and have at most 2 spare rows and 2 spare columns. Both read latencies and
all three scrambles remain. The memories and their weights are listed below.

======  =====  =====  ===  =======  ==========  =============  ========  ======
Memory  Words  Width  Mux  Latency  Spare rows  Spare columns  Scramble  Weight
======  =====  =====  ===  =======  ==========  =============  ========  ======
0       64     8      1    1        0           0              none      1
1       256    8      4    2        1           1              fold      4
2       256    8      4    1        0           0              swap      2
3       128    8      4    2        1           1              swap      3
4       256    8      4    2        0           0              none      3
5       128    16     4    1        1           1              swap      2
6       64     8      2    1        0           0              none      1
7       256    8      4    2        0           1              fold      3
8       64     8      2    1        0           0              fold      1
9       512    12     2    2        0           0              none      4
10      128    8      2    1        1           0              fold      1
11      4,096  16     4    1        0           0              swap      2
12      128    8      4    2        2           2              swap      3
13      256    8      4    1        0           1              none      2
14      64     8      2    2        1           0              fold      2
15      128    8      2    1        1           1              none      1
======  =====  =====  ===  =======  ==========  =============  ========  ======

Memory 5 is a two-port SRAM with two read-write ports, memory 6 a 1R1W
register file, and memories 9 and 11 are ROMs. Every other memory has one
read-write port. The layout runs of this document were made before memories
5 and 6 had their extra ports, with both as single-port SRAMs of the same
geometry, and before memories 9 and 11 became ROMs, when both were
single-port SRAMs of 256 words and 8 bits with mux 4 (memory 9 with one
spare row and one spare column, memory 11 without spares).

``KZ_CLUSTER=pnr`` in ``syn/config.mk`` selects the cluster. The layout
top is then ``kz_top_pnr`` (``rtl/top/kz_top_pnr.sv``), which holds
``kz_top`` with ``KZ_PNR_CFG`` as instance ``u_top``. By the interface
specification, an output bit that a memory does not have is 0 and such an
input bit is ignored, so the layout top brings out only the bits that at
least one memory of the cluster has. It ties the other input bits of
``kz_top`` to 0 and asserts in simulation that the output bits it leaves out
are 0. The port names are those of ``kz_top``, and the SDC finds its
registers by patterns that allow the extra level, so the SDC of ``make
synth`` applies unchanged. The design nickname stays ``kz_top``, which keeps
the result folders of the flow.

The port widths follow from the cluster through functions of ``kz_pkg``
(``kz_cluster_ports``), which give the widest field over
the memories. The narrow bundles are ``kz_pnr_sys_req_t``,
``kz_pnr_mem_req_t`` and ``kz_pnr_repair_t``, with the field names and order
of the full ones. Their widths are listed below.

=========================================================  =======  =====================  =======
Ports and fields                                           Default  Rule                   Reduced
=========================================================  =======  =====================  =======
``sys_req_i.addr``, ``mem_req_o.addr``                     14       Largest depth_log2     12
``sys_req_i.wdata``, ``sys_req_i.wmask``, ``sys_rdata_o``  72       Largest W              16
``mem_req_o.wdata``, ``mem_req_o.wmask``, ``mem_rdata_i``  76       Largest W + Cs         17
``mem_repair_o.row_en``                                    4        Largest Rs             2
``mem_repair_o.row_addr``                                  14       Largest R with Rs > 0  6
``mem_repair_o.col_en``                                    4        Largest Cs             2
``mem_repair_o.col_bit``                                   7        7 if any Cs > 0        7
=========================================================  =======  =====================  =======

R is the row address width ``depth_log2 - mux_log2`` of a memory. The same
rules give 10 row address bits for the default cluster, where
``kz_repair_t`` has 14. A repair segment holds all 7 bits of a column index
whatever the width of its memory, so ``col_bit`` keeps its width. The layout
top has 2,984 pins where ``kz_top`` has 32,200.

The reduced cluster is larger than planned. Its synthesis in ``make pnr``
on the current tree gave 64,744 cells without buffers, 18,608 of them flops,
and 27,252 buffers from ABC. The units outside the slots take 40,804 of
these cells whatever the cluster, ``kz_diag`` (16,210) and ``kz_wsp``
(8,805) the most, so no choice of memories can bring the block much below
45,000 cells. ``kz_diag`` spends most of its 5,936 flops on the record FIFO,
32 records of 128 bits in flops behind the RAM wrapper.

Flow
----

``make pnr`` runs the stock flow from synthesis through detailed routing and
the final report in ``$(BUILD)/pnr``, which must lie outside the repository.
It uses the configuration and SDC of ``make synth`` and every core that
``nproc`` reports, or ``PNR_CORES`` when it is given. The settings that
differ from the platform defaults are listed below.

=======================  ==========================  ==========================================
Setting                  Value                       Reason
=======================  ==========================  ==========================================
``CORE_UTILIZATION``     40 %                        Room for the buffers of placement and CTS
``CORE_MARGIN``          20 um                       Power ring of the IHP platform
``PRE_FLOORPLAN_TCL``    ``syn/kz_floorplan.tcl``    Core of a unit sized for its pins
``IO_PLACER_H``          Metal3                      One pin layer on the left and right edges
``IO_PLACER_V``          Metal4                      No pins on Metal2, the cells' access layer
``PLACE_PINS_ARGS``      3 tracks apart              Pins spread instead of packed
``PDN_TCL``              ``syn/kz_pdn.tcl``          Metal1 rails kept out of the ring
``REMOVE_ABC_BUFFERS``   1                           Floorplan repair on wire loads is too slow
``SYNTH_KEEP_MODULES``   empty for the layout        Constant unit inputs removed, not tied
``PLACE_DENSITY``        0.50                        Cells spread over the core
``FASTROUTE_TCL``        ``syn/kz_fastroute.tcl``    Metal2 and Metal3 at 40 % and 60 %
                                                     capacity in global routing
``CORNERS``              slow, fast                  Setup and hold at both corners
``HOLD_SLACK_MARGIN``    0.05 ns                     Hold buffers left for the port paths
=======================  ==========================  ==========================================

The layout netlist is synthesized flat, while ``make synth`` keeps the units
as modules for its per-unit table. A kept module is optimized alone, so the
inputs that the reduced memories leave constant at the slot units, and at
``kz_diag`` and ``kz_wsp``, kept their logic and a tie cell each (12,463 tie
cells after the floorplan of run B, 7,629 in run C, most of them now on the
reset pins of flops without a reset). Placement spreads the cells at a
density of 0.50 instead of the platform's 0.65, which left the first rows
short of Metal2 tracks for pin access. Global routing reduces the capacity of
Metal2 by 60 % and of Metal3 by 40 %, where the platform takes 5 % off every
layer, so that Metal4 and Metal5 carry their share. With the platform setting
global routing had put about 1 % of the routes on Metal4 and Metal5, and the
detailed router could not fit the rest on Metal2 and Metal3.

The buffers that ABC inserts are removed at the floorplan, because the
timing repair there works on wire-load estimates and took longer than the
placement on this netlist. The placed netlist is buffered again by
``repair_design``.

The reasons for the pin and power grid settings are given in the section
Routing violations below. ``syn/kz_pdn.tcl`` is the platform grid with one
change: the Metal1 rails stop at the core edge and reach the ring only
through the TopMetal1 stripes, which ``check_power_grid`` finds connected.

``syn/pnr_report.tcl`` reads the routed database with its extracted
parasitics and the reports of the router, and writes
``$(BUILD)/pnr/summary.txt``. It times the layout at the slow
(``sg13g2_stdcell_slow_1p08V_125C``) and the fast
(``sg13g2_stdcell_fast_1p32V_m40C``) corner with propagated clocks. The
target fails in each of the cases below.

- The flow stops with an error.
- A figure of the results table is missing from the reports.
- A worst setup or hold slack is negative at either corner.
- The router leaves a DRC violation, or an antenna violation remains.

The hold margin was 0.2 ns in the first layout run. The hold repair after
clock tree synthesis then spent its whole buffer allowance (15,363 buffers)
on register-to-register paths and stopped with the memory read data inputs
still 0.76 ns short of hold at the boundary cells, whose clock passes the
mux and its own tree. At 0.05 ns the same repair inserted 390 buffers and
met hold everywhere.

Routing violations
------------------

The first detailed routing pass of the two earlier runs left about 80,000
violations, mostly Metal2 shorts and spacing near the edge pins. To find the
cause, run A repeated the earlier settings through the first pass and its
databases were read after the floorplan, the pin placement and global
routing. The findings are listed below, with the same figures for run B,
which has the changes of the sections Reduced cluster and Flow.

=========================================  ==========================  ==========================
Figure                                     Run A (earlier settings)    Run B (current settings)
=========================================  ==========================  ==========================
Signal pins                                9,303                       2,599
Pins on the bottom edge                    2,532 Metal2, 2,532 Metal4  756 Metal4
Pins on the top edge                       786 Metal2, 76 Metal4       941 Metal4
Pins on the left edge                      1,476 Metal3, 1,415 Metal5  659 Metal3
Pins on the right edge                     486 Metal3                  243 Metal3
Spacing within a run of pins               0.84 um (Metal2, Metal4),   1.26 um (Metal4),
                                           0.96 um (Metal3, Metal5)    1.44 um (Metal3)
Rail via stacks in the ring                1,106                       0
Tie cells after the floorplan              16,302                      12,463
Tie cells that drive an output port        4,610                       737
=========================================  ==========================  ==========================

The pin placer put the pins of each edge at the minimum spacing of their
layer, two layers deep. The whole bottom edge held Metal2 pins 0.84 um apart
above Metal4 pins at the same spacing, and Metal2 is the layer on which the
router reaches the pins of the cells in the first rows. The platform power
grid extends every Metal1 rail into the ring and joins it there with a via
stack up to TopMetal1, one at each end of every rail, so each row end on the
left and right edges blocked Metal2 to Metal5 where the pins of those edges
come in. No tie net drove more than one port, because the floorplan gives
every constant output a tie cell of its own, but those 4,610 cells sat in
the first rows next to their pins. About 70 % of the 9,303 pins carry bits
that no memory of the reduced cluster has.

Run B removes all three. The layout top brings out only the bits that a
memory of the cluster has, the pins are placed on one layer per side at
least three tracks apart with Metal2 left to the cells, and the power grid
keeps the rails out of the ring.

These changes did not lower the first-pass count much. The router prints
its count as the pass goes on, and run B followed run A closely, as listed
below, and ended the pass with 75,833 violations against the 80,360 of the
earlier second run. The crowded edges were therefore not what the first
pass fails on.

===================  ==============  ==============
Part of first pass   Run A           Run B
===================  ==============  ==============
30 %                 14,747          15,453
50 %                 14,747          15,453
60 %                 30,089          30,789
70 %                 30,089          30,789
80 %                 \-              47,777
100 %                \-              64,691
End of pass          \-              75,833
===================  ==============  ==============

The router's own table at the end of the pass gives the violations of run B
by type and layer, listed below. Nine in ten lie on Metal2.

===============  ======  ======  ======  ======  ======
Type             Metal1  Metal2  Metal3  Metal4  Metal5
===============  ======  ======  ======  ======  ======
Metal spacing    830     33,504  396     3       4
Short            0       26,640  3,138   8       11
Recheck          168     8,997   1,901   74      2
Other            0       7       0       0       0
===============  ======  ======  ======  ======  ======

A further 150 lie on the Via1 and Via2 cuts (83 on Via1, 67 on Via2).

The same pass laid 2,193,543 um of wire on Metal2 and 2,175,992 um on
Metal3, but only 121,426 um on Metal4 and 86,504 um on Metal5. Global
routing had already put 22 % of the Metal2 and 26 % of the Metal3 capacity
to use and about 1 % of Metal4 and Metal5, because the platform reduces the
capacity of every layer by only 5 % and the router keeps its routes low
while nothing overflows. Metal2 is also the layer on which every cell pin is
reached, so the detailed router finds it full wherever the placement is
dense. This is the systematic cause that the measurements point to. No
layout run has been made with a fix.

A global routing of the clock tree database of run B alone, with the
capacity of Metal2 reduced by 60 % and of Metal3 by 40 %, took 30 s and
moved the demand as listed below, with the same wire length and no overflow.
Its effect on detailed routing has not been measured.

=======  ===================  ======================
Layer    Demand, platform     Demand, reduced Metal2
         setting              and Metal3
=======  ===================  ======================
Metal2   335,199              205,870
Metal3   342,010              274,857
Metal4   13,386               137,828
Metal5   13,368               83,339
=======  ===================  ======================

The marker report of the first pass was not written, because
``-drc_report_iter_step 1`` writes it only when the pass has ended and run B
was stopped as its second pass began, so the location of the markers and
the nets they sit on are not known.

Layout runs
-----------

Run C took the tree with the flat layout netlist, the placement density and
the global routing layers of section Flow, before the transparent marches
were added to the RTL, and routed it completely with every core of the build
machine. Other builds and tests shared the machine with it, so
its stage times are those of a loaded machine. Run D took version 1.1, with
transparent marches, and the same settings. Run E took version 1.1 with the
APB read multiplexer driven from the registered decode and the same
settings again. Runs D and E ran with every core while
other builds and tests kept to two of them, and in run E those two cores
carried a load of about 30 runnable processes. The stage times are listed
below with the peak memory of each stage, as ``syn/pnr_report.tcl`` writes
them.

=======================  ====================  ====================  ====================
Stage                    Run C                 Run D                 Run E
=======================  ====================  ====================  ====================
Synthesis                252 s, 0.5 GB         306 s, 0.6 GB         317 s, 0.6 GB
Floorplan                100 s, 0.6 GB         126 s, 0.7 GB         130 s, 0.7 GB
Placement                1,105 s, 1.2 GB       985 s, 1.2 GB         1,056 s, 1.2 GB
Clock tree synthesis     288 s, 1.0 GB         305 s, 1.0 GB         290 s, 1.0 GB
Global routing           1,211 s, 2.1 GB       839 s, 2.2 GB         918 s, 2.2 GB
Detailed routing         5,741 s, 5.3 GB       4,414 s, 5.7 GB       5,689 s, 6.0 GB
Fill                     15 s, 0.6 GB          18 s, 0.7 GB          22 s, 0.6 GB
Final report             1,054 s, 4.6 GB       1,050 s, 5.0 GB       1,129 s, 4.9 GB
Whole run                2 h 43 min            2 h 16 min            2 h 41 min
=======================  ====================  ====================  ====================

Detailed routing includes 1,360 s of pin access before the first pass in
run C and 430 s in run D. The violations left after each pass are listed
below. The first group is the routing proper, and the groups that follow are
the antenna repair, each of which inserts diodes and routes again.

===================  ============================  ============================  ============================
Routing              Run C                         Run D                         Run E
===================  ============================  ============================  ============================
Routing              28,660, 5,690, 4,550, 89, 5,  31,145, 5,882, 4,508, 41, 0   29,862, 5,536, 4,413, 125, 1,
                     3, 3, 0                                                     0
Antenna repair 1     322, 52, 30, 0                452, 39, 29, 0                470, 48, 33, 0
Antenna repair 2     24, 2                         15, 0                         42, 1, 0
Antenna repair 3     4, 0                          (none)                        (none)
===================  ============================  ============================  ============================

The first pass of run C ended above the 20,000 violations at which the
unit-by-unit layout was to be started instead. The second pass had brought
the count to 5,690 within nine minutes, so the run was kept, and it routed to
zero. Run D followed the same course. ``syn/pnr_report.tcl`` passes on run C
with the results below and fails on run D, whose slow-corner setup slack on
``clk_i`` is negative. The report of run C was run from a later tree,
because the script of run C's tree expected a ``6_final.sdc`` that this
version of the flow does not write for the route goal, and read the antenna
counts from a log that a clean layout leaves empty (both fixed in the
``pnr`` target).

=========================================  ==============  ==============  ==============
Figure                                     Run C           Run D           Run E
=========================================  ==============  ==============  ==============
Detailed routing violations                0               0               0
Antenna violations, nets and pins          0, 0            0, 0            0, 0
Setup WNS, slow corner, ``clk_i``          +0.035 ns       -0.264 ns       +0.438 ns
Setup TNS, slow corner                     0               -0.795 ns       0
Setup WNS, slow corner, ``wrck_i``         +2.041 ns       +1.916 ns       +1.805 ns
Hold WNS, slow corner, ``clk_i``           +0.233 ns       +0.131 ns       +0.214 ns
Hold WNS, slow corner, ``wrck_i``          +0.135 ns       +0.253 ns       +0.071 ns
Setup WNS, fast corner, ``clk_i``          +1.110 ns       +1.206 ns       +1.187 ns
Setup WNS, fast corner, ``wrck_i``         +3.520 ns       +3.475 ns       +3.437 ns
Hold WNS, fast corner, ``clk_i``           +0.064 ns       +0.035 ns       +0.044 ns
Hold WNS, fast corner, ``wrck_i``          +0.074 ns       +0.077 ns       +0.078 ns
Clock skew, setup and hold                 0.62, 0.32 ns   0.75, 0.34 ns   0.67, 0.37 ns
Cells (without fill, tap and decap)        77,361          84,381          83,329
Buffers among them                         12,436          14,330          14,067
Flops                                      15,748          17,460          17,477
Core                                       2,138 x 2,136   2,224 x 2,219   2,214 x 2,211
                                           um              um              um
Utilization                                33.0 %          33.6 %          33.7 %
=========================================  ==============  ==============  ==============

The failing paths of run D start at ``paddr_i`` and end at the ``prdata``
flops of ``kz_apb``. After the 5 ns input delay of the port (section Port
delays), the capture clock latency, the uncertainty and the setup time leave
8.74 ns for the address decode and the read multiplexer, and the worst path
takes 9.00 ns at the slow corner, with the larger status and the
``CONTENT_LOST`` register of version 1.1. Hold is met at both corners, and
the fast corner meets setup.

Run E removes that path. The setup phase of an APB transfer now registers
only the decode (register, index, direction and write data), the read
multiplexer works from those registers in the first access cycle, and the
``prdata`` flops load at its end, so no APB input reaches a flop beyond the
decode registers in the cycle in which it arrives. The transfer keeps its
one wait state. Run E meets every figure of the layout, and
``syn/pnr_report.tcl`` passes on it. Its worst setup paths at the slow corner
are the functional feedthroughs from ``mem_rdata_i`` to ``sys_rdata_o`` under
their max-delay budget (section Port delays), at +0.438 ns, and no endpoint
of the run has less than 0.3 ns of setup slack at the slow corner. The reports
of run D were not kept, so its paths between 0 and 0.3 ns of slack other than
the APB read path are not known.

Run F took version 1.2, whose layout cluster has the two-port SRAM in slot 5
and the 1R1W register file in slot 6, with the settings of run E and every
core of the build machine. Up to eight other builds and tests of two cores
each shared the machine with it. Its stage times and peak memory are listed
below.

=======================  ====================
Stage                    Run F
=======================  ====================
Synthesis                169 s, 0.7 GB
Floorplan                78 s, 0.7 GB
Placement                935 s, 1.3 GB
Clock tree synthesis     236 s, 1.2 GB
Global routing           1,643 s, 2.4 GB
Detailed routing         6,073 s, 6.1 GB
Fill                     9 s, 0.7 GB
Final report             725 s, 5.5 GB
Whole run                2 h 46 min
=======================  ====================

Detailed routing left 33,981, 6,520, 5,108, 118, 1 and 0 violations after
its passes, the first antenna repair 390, 53, 42 and 0, and the second 80, 2
and 0. The figures of the run are listed below.

=========================================  ==============
Figure                                     Run F
=========================================  ==============
Detailed routing violations                0
Antenna violations, nets and pins          0, 0
Setup WNS, slow corner, ``clk_i``          -0.040 ns
Setup TNS, slow corner                     -0.040 ns
Setup WNS, slow corner, ``wrck_i``         +1.774 ns
Hold WNS, slow corner, ``clk_i``           +0.186 ns
Hold WNS, slow corner, ``wrck_i``          +0.029 ns
Setup WNS, fast corner, ``clk_i``          +1.004 ns
Setup WNS, fast corner, ``wrck_i``         +3.419 ns
Hold WNS, fast corner, ``clk_i``           +0.047 ns
Hold WNS, fast corner, ``wrck_i``          +0.078 ns
Clock skew, setup and hold                 0.62, 0.34 ns
Cells (without fill, tap and decap)        94,205
Buffers among them                         16,340
Flops                                      19,568
Core                                       2,358 x 2,355 um
Utilization                                33.9 %
=========================================  ==============

``syn/pnr_report.tcl`` fails on run F, because one endpoint misses setup at
the slow corner. It is the functional feedthrough from
``mem_port_rdata_i[15]`` to ``sys_port_rdata_o[15]``, port 1 of memory 5
(the two-port SRAM), under its max-delay budget (section Port delays). The
path takes 1.725 ns against 1.700 ns after the port delays and the clock
uncertainty, and 0.626 ns of it is a hold delay cell that the hold repair
placed on the input net, which the feedthrough shares with the capture flops
of the collar. The 35 endpoints under 0.3 ns of setup slack at the slow
corner, found by a query of ``6_final.odb`` with its parasitics, are all
feedthroughs of the same kind: 29 from ``mem_rdata_i`` or
``mem_port_rdata_i`` to ``sys_rdata_o`` or ``sys_port_rdata_o`` (worst
-0.040 ns, then +0.011 and +0.057 ns) and 6 from ``sys_req_i`` to
``mem_req_o`` (worst +0.224 ns). No flop-to-flop path is among them.

The fix is in the floorplan, because the feedthrough is one AO22 gate in the
RTL (``kz_wbr``) and its delay came from the wire between two pins that the
pin placer had put far apart and from the hold delay cell on the shared
input. ``syn/kz_io_pairs.tcl`` runs before the pin placement
(``PRE_IO_PLACEMENT_TCL``) and groups every output bit of ``sys_rdata_o``,
``sys_port_rdata_o``, ``mem_req_o`` and ``mem_port_req_o`` with the one
input bit of the other side that reaches it, found from the timing graph, so
the two pins are placed side by side. On the layout cluster it groups 619
pairs.

Run G took version 1.2 with the pin pairs and was stopped after clock tree
synthesis. The feedthroughs from an input pin then had 0.42 ns or more of
setup slack, but the repair after clock tree synthesis had brought a group
of flop-to-output paths to between 0.00 and 0.05 ns, because it stops at
zero slack. These paths start at the mode flops that select the
feedthrough multiplexers (``ready_q`` of ``kz_fuse`` and ``wbr_serial_o`` of
the boundary control), take 2.5 ns of clock insertion and fan out to every
multiplexer of the memory pins. Run H therefore sets ``SETUP_SLACK_MARGIN``
to 0.1 ns, so that the repair after clock tree synthesis and after global
routing aims at 0.1 ns of slack. The clock, the port delays and the
exceptions are unchanged. After global routing no endpoint had less than
0.13 ns, and the routed result is listed below. Run H ran with every core
while the other builds and tests of the session kept to two cores each.

=======================  ====================  ====================
Stage                    Run G                 Run H
=======================  ====================  ====================
Synthesis                194 s, 0.7 GB         226 s, 0.7 GB
Floorplan                91 s, 0.8 GB          88 s, 0.7 GB
Placement                940 s, 1.4 GB         1,081 s, 1.3 GB
Clock tree synthesis     262 s, 1.1 GB         195 s, 1.1 GB
Global routing           (stopped)             1,385 s, 2.4 GB
Detailed routing                               3,426 s, 6.1 GB
Fill                                           10 s, 0.7 GB
Final report                                   796 s, 5.5 GB
Whole run                                      2 h 1 min
=======================  ====================  ====================

Detailed routing left 34,536, 6,606, 5,162, 58, 1, 1 and 0 violations after
its passes, the first antenna repair 519, 62, 43 and 0, and the second 47,
2, 2 and 0. ``syn/pnr_report.tcl`` passes on run H.

=========================================  ==============
Figure                                     Run H
=========================================  ==============
Detailed routing violations                0
Antenna violations, nets and pins          0, 0
Setup WNS, slow corner, ``clk_i``          +0.164 ns
Setup TNS, slow corner                     0
Setup WNS, slow corner, ``wrck_i``         +1.920 ns
Hold WNS, slow corner, ``clk_i``           +0.223 ns
Hold WNS, slow corner, ``wrck_i``          +0.136 ns
Setup WNS, fast corner, ``clk_i``          +1.201 ns
Setup WNS, fast corner, ``wrck_i``         +3.469 ns
Hold WNS, fast corner, ``clk_i``           +0.060 ns
Hold WNS, fast corner, ``wrck_i``          +0.075 ns
Clock skew, setup and hold                 0.68, 0.42 ns
Cells (without fill, tap and decap)        94,301
Buffers among them                         16,394
Flops                                      19,568
Core                                       2,358 x 2,355 um
Utilization                                33.9 %
=========================================  ==============

A query of ``6_final.odb`` with its parasitics finds five endpoints under
0.3 ns of setup slack at the slow corner, all of them bits of
``req_index_q`` in ``kz_apb`` (+0.16, +0.18, +0.22, +0.25 and +0.26 ns). Their
paths start at ``paddr_i`` with the 5 ns input delay of the port and pass
eight hold delay cells, which the hold repair placed because the input's
0.5 ns minimum delay arrives ahead of the 1.75 ns clock insertion of the
decode registers. No feedthrough and no flop-to-output path is among them.

Runs I and J took version 1.3, whose layout cluster holds the ROMs in slots
9 and 11, with the reset of the ``clk_i`` crossing halves taken through
``kz_crossing_rst_sync``, the delayed deliveries and the WIR mode pair of
section Clock domain crossings. A run of an earlier form of that change,
without the delayed deliveries, was stopped in placement when the unit bench
of the serial port showed that a wrapper reset could deliver a cleared
command. Both runs kept the settings of run H and ran with every core while
the other builds and tests kept to two cores each.

=======================  ====================  ====================
Stage                    Run I                 Run J
=======================  ====================  ====================
Synthesis                191 s, 0.6 GB         256 s, 0.6 GB
Floorplan                68 s, 0.7 GB          96 s, 0.7 GB
Placement                708 s, 1.3 GB         752 s, 1.3 GB
Clock tree synthesis     151 s, 1.1 GB         195 s, 1.1 GB
Global routing           372 s, 2.3 GB         600 s, 2.3 GB
Detailed routing         2,339 s, 5.7 GB       2,652 s, 5.6 GB
Fill                     10 s, 0.7 GB          14 s, 0.7 GB
Final report             786 s, 5.2 GB         1,312 s, 5.2 GB
Whole run                1 h 18 min            1 h 39 min
=======================  ====================  ====================

Detailed routing of run J left 32,279, 6,220, 4,801, 120 and 0 violations
after its passes, the first antenna repair 368, 36, 25 and 0, and the second
112, 1 and 0. The figures of both runs are listed below.

=========================================  ==============  ==============
Figure                                     Run I           Run J
=========================================  ==============  ==============
Detailed routing violations                0               0
Antenna violations, nets and pins          0, 0            0, 0
Setup WNS, slow corner, ``clk_i``          -0.0004 ns      +0.285 ns
Setup WNS, slow corner, ``wrck_i``         +1.813 ns       +1.861 ns
Hold WNS, slow corner, ``clk_i``           +0.231 ns       +0.235 ns
Hold WNS, slow corner, ``wrck_i``          +0.251 ns       +0.083 ns
Setup WNS, fast corner, ``clk_i``          +1.192 ns       +1.201 ns
Setup WNS, fast corner, ``wrck_i``         +3.449 ns       +3.429 ns
Hold WNS, fast corner, ``clk_i``           +0.053 ns       +0.066 ns
Hold WNS, fast corner, ``wrck_i``          +0.076 ns       +0.050 ns
Clock skew, setup and hold                 0.76, 0.48 ns   0.65, 0.45 ns
Cells (without fill, tap and decap)        90,740          90,158
Buffers among them                         15,455          15,386
Flops                                      18,888          18,886
Core                                       2,312 x 2,310   2,320 x 2,317
                                           um              um
Utilization                                33.8 %          33.6 %
=========================================  ==============  ==============

Run I missed slow-corner setup by 0.0004 ns, from ``penable_i`` to
``prefix_q`` of the session planner, and nine more endpoints of
``prefix_q`` had less than 0.3 ns. The path passed 2.6 ns of hold delay
cells on the input and then the APB strobe, which gated the first access
cycle with PSEL and PENABLE, into the start of the scheduler and the
planner. APB3 always follows a setup phase with an access phase, so
``kz_apb`` now takes the strobe from the registered setup phase alone, and
the protocol rule is an assumption of the unit (``a_setup_then_access``).
``syn/pnr_report.tcl`` had passed run I, because it judged the slack after
rounding it to -0.000. It now judges the slack before rounding, and run to
the results of run I again it fails them. It passes run J, in which one
endpoint has less than 0.3 ns of setup slack at the slow corner:
``req_reg_q[16]`` of ``kz_apb`` from ``paddr_i[8]`` at +0.285 ns, through
the hold delay cells of the input.

Run K took version 1.3 with the four-phase handshake of the WBR clock mux
and the early fall of its select (section Clock domain crossings), with the
settings of run H, every core of the build machine, and other builds and
tests on two cores beside it. A run of the handshake without the early fall
was stopped after clock tree synthesis, when the unit bench of the serial
port showed a return to ``clk_i`` of 8.74 WRCK cycles at a clock ratio of 2.
The stage times of run K are listed below.

=======================  ====================
Stage                    Run K
=======================  ====================
Synthesis                186 s, 0.6 GB
Floorplan                59 s, 0.7 GB
Placement                683 s, 1.3 GB
Clock tree synthesis     155 s, 1.1 GB
Global routing           416 s, 2.3 GB
Detailed routing         2,362 s, 5.8 GB
Fill                     12 s, 0.7 GB
Final report             809 s, 5.2 GB
Whole run                1 h 19 min
=======================  ====================

Detailed routing of run K left 32,281, 6,002, 4,641, 95, 5, 4, 4 and 0
violations after its passes, the first antenna repair 542, 53, 41 and 0, and
the second 39, 1, 1 and 0. Its figures are listed below.

=========================================  ==============
Figure                                     Run K
=========================================  ==============
Detailed routing violations                0
Antenna violations, nets and pins          0, 0
Setup WNS, slow corner, ``clk_i``          +0.468 ns
Setup WNS, slow corner, ``wrck_i``         +1.647 ns
Hold WNS, slow corner, ``clk_i``           +0.189 ns
Hold WNS, slow corner, ``wrck_i``          +0.240 ns
Setup WNS, fast corner, ``clk_i``          +1.199 ns
Setup WNS, fast corner, ``wrck_i``         +3.373 ns
Hold WNS, fast corner, ``clk_i``           +0.037 ns
Hold WNS, fast corner, ``wrck_i``          +0.072 ns
Clock skew, setup and hold                 0.81, 0.55 ns
Cells (without fill, tap and decap)        89,989
Buffers among them                         15,441
Flops                                      18,885
Core                                       2,317 x 2,313
                                           um
Utilization                                33.8 %
=========================================  ==============

``syn/pnr_report.tcl`` passes run K. Its worst setup path at the slow corner
is the feedthrough from ``mem_port_rdata_i[3]`` to ``sys_port_rdata_o[3]``
under its max-delay budget, and no endpoint has less than 0.3 ns of setup
slack at the slow corner.

The flat synthesis gave 124,132 cells, 68,027 of them ABC buffers that the
floorplan removes, and 15,748 flops against 18,608 in run B, because the
register bits that only the default cluster uses are now removed. Run C
covers the RTL before transparent marches. Run D adds the MISR, the
predicted signature and the base register of each collar, 1,712 more flops
than run C.

Two runs were made before run C with every core of the build machine. Run A took the
tree as it was before the APB wait state, the layout top and the new pin
and grid settings to the end of the first detailed routing pass, to find the
cause of the violations (section Routing violations). Run B took the current
tree and settings. A ``make synth`` run and
the regression shared the machine with them. The stage times and peak
memory are listed below, from the step logs of the flow, which
``syn/pnr_report.tcl`` also copies into the summary.

=======================  ======================  ======================
Stage                    Run A                   Run B
=======================  ======================  ======================
Synthesis                281 s, 0.4 GB           716 s, 0.4 GB
Floorplan                165 s, 0.6 GB           157 s, 0.6 GB
Placement                1,927 s, 1.3 GB         1,503 s, 1.3 GB
Clock tree synthesis     636 s, 1.2 GB           448 s, 1.1 GB
Global routing           1,992 s, 2.3 GB         1,762 s, 2.3 GB
First routing pass       5,700 s to 70 % (1)     3,128 s, 4.9 GB (2)
=======================  ======================  ======================

Global routing of run B ended with no overflow. The figures below were read
from its database with the parasitics estimated from the global routes
(``5_1_grt.odb``) by a script run beside the flow, because
``syn/pnr_report.tcl`` needs the routed database.

=========================================  ==============
Figure                                     Run B
=========================================  ==============
Setup WNS, slow corner, ``clk_i``          -0.014 ns
Setup WNS, slow corner, ``wrck_i``         +1.362 ns
Setup WNS, fast corner                     +0.897 ns
Hold WNS, slow corner                      +0.196 ns
Hold WNS, fast corner                      +0.022 ns
Clock skew, setup and hold                 0.81, 0.78 ns
Cells (without fill, tap and decap)        92,682
Buffers and delay cells among them         14,412
Flops                                      18,451
Core                                       2,072 x 2,068 um
Utilization                                43.1 %
=========================================  ==============

The one failing endpoint is ``mem_req_o[688]``, a write mask bit of memory
14 driven by its boundary cell, 0.014 ns short of the 5 ns output delay
after 2.3 ns of clock insertion. ``pslverr_o`` no longer limits the layout,
because the APB slave drives it from a flop.

(1) Run A was stopped at 70 % of its first pass, after more than an hour
beside run B and the regression, once run B had shown the same counts.
(2) Run B was restarted at detailed routing with ``DETAILED_ROUTE_ARGS`` set
to ``-verbose 1 -drc_report_iter_step 1`` to obtain a marker report after
every pass, and was stopped when its second pass began. Its first attempt
had reached the same counts at the same points of the pass.

The two earlier runs, on the tree before the one-wait-state APB slave and
the layout top, passed clock tree synthesis and global routing and were
stopped during their second detailed routing pass. Their figures after
global routing are listed below.

=========================================  ==============  ==============
Figure                                     First run       Second run
=========================================  ==============  ==============
Setup WNS, slow corner, ``clk_i``          -0.335 ns       -0.224 ns
Setup WNS, slow corner, ``wrck_i``         +1.632 ns       +0.888 ns
Setup WNS, fast corner                     +0.826 ns       +0.740 ns
Hold WNS, slow corner                      +0.392 ns       +0.165 ns
Hold WNS, fast corner                      +0.141 ns       +0.048 ns
Clock skew, setup and hold                 0.94, 1.00 ns   0.82, 0.84 ns
Cells (without fill, tap and decap)        112,310         96,930
Buffers and delay cells among them         30,335          14,834
Flops                                      18,449          18,449
Core                                       2,087 x 2,083   2,088 x 2,083
                                           um              um
Utilization                                49.0 %          43.2 %
Global routing overflow                    0               0
Detailed routing violations, first pass    78,971          80,360
=========================================  ==============  ==============

In both earlier runs the slow corner missed setup on ``pslverr_o`` alone,
by 0.335 ns and then 0.224 ns, on the path from the fuse controller state
through the start checks of ``kz_sched``. The stage times of the second run
were 573 s for synthesis, 132 s for the floorplan, 1,345 s for placement,
549 s for clock tree synthesis, 1,051 s for global routing and 2,046 s for
the first routing pass, with four threads on a shared machine.

Unit-by-unit layout
-------------------

The requirements allow a block of more than 40,000 cells to be laid out unit
by unit from one configuration and SDC. ``KZ_UNIT`` in ``syn/config.mk``
selects one unit of ``kz_top`` in the default cluster, and ``make pnr
KZ_UNIT=kz_diag`` lays out that unit in ``$(BUILD)/pnr_kz_diag`` from
synthesis through the final report, in the same way as ``make pnr`` lays out
the reduced cluster. The unit module is the top and is synthesized flat. Its
design nickname is its own name, so units can run side by side in one
folder or in several. ``make -j4 -k pnr-units PNR_CORES=2`` lays out all
eight units, four at a time with two cores each. ``make gls`` stops when
``KZ_UNIT`` is set, because its tests drive the ports of ``kz_top``.

The units are listed below with the parameters that ``kz_top`` gives them.
The flow passes the parameters to the slang front end as ``-G`` overrides
through ``VERILOG_TOP_PARAMS``. The slot carries memory 3, which has the
largest analyzer of the cluster. The pins were counted in the synthesized
netlist of each unit.

============  =================================================  ==================  ======
Unit          Parameters                                         Clocks              Pins
============  =================================================  ==================  ======
``kz_slot``   ``CFG`` = ``KZ_DEFAULT_CFG[3]``, ``INDEX`` = 3     clk_i, wrck_i       832
``kz_diag``   ``MEM_CFG`` = ``KZ_DEFAULT_CFG``                   clk_i               853
``kz_wsp``    None                                               clk_i, wrck_i       1,156
``kz_fuse``   ``MEM_CFG`` = ``KZ_DEFAULT_CFG``                   clk_i               3,329
``kz_seq``    None                                               clk_i               148
``kz_sched``  ``MEM_CFG`` = ``KZ_DEFAULT_CFG``,                  clk_i               3,257
              ``POWER_BUDGET`` = ``KZ_DEFAULT_BUDGET``
``kz_apb``    None                                               clk_i               2,420
``kz_bus``    None                                               clk_i               1,451
============  =================================================  ==================  ======

The core of a unit is sized at 40 % utilization as for the block unless the
pins need a longer edge. ``syn/kz_floorplan.tcl`` then lowers the
utilization until the pins take at most three quarters of the places on the
die edge, counted at the Metal3 spacing of 1.44 um. By the areas and pin
counts of the synthesized netlists, ``kz_fuse``, ``kz_sched``, ``kz_apb``
and ``kz_bus`` are sized by their pins and the other four by their cells.
``kz_apb`` has 47,580 um² of cells, which would give a core of 345 um, and
was given a core of 1,122 um at 3.8 %.

Port budgets
~~~~~~~~~~~~

Every port of a unit has a minimum and a maximum delay against the clock of
its registers. The budget is that of the block ports (section Port delays),
whether the port leaves the block or meets another unit, so the block ports
that a unit carries keep their delays. The budgets are listed below.

========================================  ======  ==========  ==========  ===========  ===========
Ports                                     Clock   Max input   Min input   Max output   Min output
========================================  ======  ==========  ==========  ===========  ===========
Ports of every unit on ``clk_i``          clk_i   5.0 ns      0.5 ns      5.0 ns       -0.2 ns
WRCK ports of ``kz_wsp`` (first rule)     wrck_i  20.0 ns     1.0 ns      20.0 ns      -1.0 ns
``wbr_on_clk_o`` of ``kz_wsp``            clk_i   \-          \-          2.5 ns       -0.2 ns
``wbr_clk_o`` of ``kz_wsp``               None    \-          \-          \-           \-
========================================  ======  ==========  ==========  ===========  ===========

The max delays are 40 % of the period. Each side of a path between two units
may use the remaining 60 % less the uncertainty, and a path through a unit
from port to port keeps 20 %. A path that uses the full share on both sides
takes more than one period, so the budgets do not by themselves close the
assembled block, which must be timed again from the unit netlists and their
parasitics.

The ports are sorted by the rules below, read from the netlist, so a port
added to a unit takes its budget without a change to the SDC.

- A port of ``kz_wsp`` is on ``wrck_i`` when every register behind it is on
  ``wrck_i``. An output with no register behind it follows the inputs that
  reach it. Besides the WSP pins, these are ``wbr_so_i``, ``wbr_shift_o``,
  ``wbr_capture_in_o``, ``wbr_capture_out_o`` and ``wbr_si_o``, which
  follows ``wsi_i``.
- An output that carries a clock gets no delay. ``wbr_clk_o`` of ``kz_wsp``
  is the WBR clock, which ``kz_slot`` defines at ``wbr_clk_i``.
- ``wbr_on_clk_o`` of ``kz_wsp`` is launched on the falling edge of
  ``clk_i`` by ``kz_clk_mux`` and taken straight into a register of
  ``kz_sched``. Its path has half a period, of which the port gets 40 %
  (2.5 ns). With the full 5.0 ns it failed setup by 0.71 ns after clock
  tree synthesis, behind 1.03 ns of clock insertion delay.
- ``wbr_clk_i`` of ``kz_slot`` carries both clocks, as the mux output does
  in the block. Its boundary cells are on both, so every slot port is on
  ``clk_i``, and the chain and its controls are timed against 5.0 ns rather
  than the 20.0 ns of ``wrck_i``.
- ``rst_ni`` is a false path only in ``kz_wsp``, which takes it from the
  block. Every other unit takes its reset from ``kz_rst_sync`` in
  ``kz_top``, a register on ``clk_i``, so its ``rst_ni`` is timed as a port
  on ``clk_i``.

Exceptions
~~~~~~~~~~

The exceptions of section Timing exceptions apply to the whole instance and
to the units listed below. A lookup is made only where it applies, and there
it must match. The handshake patterns lose their ``u_wsp`` level when
``kz_wsp`` is the top.

=============================================  =========================
Exceptions                                     Units
=============================================  =========================
Clock groups and cross-clock hold              ``kz_slot``, ``kz_wsp``
Handshake crossings, synchronizer inputs       ``kz_wsp``
Reset inputs                                   ``kz_wsp``
Output delay of ``wbr_on_clk_o``               ``kz_wsp``
System to memory, memory to system             ``kz_slot``
WBR on WRCK, WSP to WBR on ``clk_i``           ``kz_slot``
=============================================  =========================

A lookup that matches nothing stops the flow when the SDC is first read,
after synthesis, for a unit and for the whole instance alike.
``syn/sta.tcl`` sets ``sdc_list_unmatched`` and names such lookups in the
summary of ``make synth`` instead.

Unit results
~~~~~~~~~~~~

All eight units were synthesized with two cores, and the SDC was read on
each netlist without an unmatched lookup. ``kz_apb`` was then laid out
through placement and, in a second run, through routing and the final
report, and ``syn/pnr_report.tcl`` was run on the result. ``kz_slot`` was
laid out through placement and ``kz_wsp`` through clock tree synthesis. The
layout of the reduced cluster kept the other cores of the machine busy. The
stage times and peak memory are listed below, from the step logs.

=======================  ==================  ==================  ==================
Stage                    ``kz_apb``          ``kz_slot``         ``kz_wsp``
=======================  ==================  ==================  ==================
Synthesis                27 s, 0.1 GB        147 s, 0.2 GB (1)   23 s, 0.1 GB
Floorplan                13 s, 0.1 GB        33 s, 0.2 GB        21 s, 0.2 GB
Placement                186 s, 0.3 GB       288 s, 0.6 GB       135 s, 0.3 GB
Clock tree synthesis     55 s, 0.2 GB        \-                  52 s, 0.2 GB
Global routing           697 s, 0.4 GB       \-                  \-
Detailed routing         2,587 s, 1.0 GB     \-                  \-
Fill and final report    289 s, 1.4 GB       \-                  \-
Run                      332 s and 3,679 s   533 s               312 s
=======================  ==================  ==================  ==================

The figures are listed below. Those before routing were read from
``3_place.odb`` with ideal clocks and from ``4_cts.odb`` with propagated
clocks, both with parasitics estimated from the placement, by a script run
beside the flow. Those after routing are from ``syn/pnr_report.tcl``.

=====================================  ===========  ===========  ===========  ===========  ===========
Figure                                 ``kz_apb``   ``kz_apb``   ``kz_slot``  ``kz_wsp``   ``kz_wsp``
                                       placed       routed       placed       placed       after CTS
=====================================  ===========  ===========  ===========  ===========  ===========
Setup WNS, slow corner                 +0.175 ns    +0.477 ns    +0.196 ns    +2.729 ns    +1.684 ns
Setup WNS, fast corner                 +1.324 ns    +1.503 ns    +1.334 ns    +3.154 ns    +2.567 ns
Hold WNS, slow corner                  +0.204 ns    +0.289 ns    +0.166 ns    -0.227 ns    +0.099 ns
Hold WNS, fast corner                  -0.058 ns    +0.127 ns    -0.073 ns    -0.709 ns    +0.068 ns
Clock skew, setup and hold             \-           0.33,        \-           \-           \-
                                                    0.07 ns
DRC violations                         \-           0            \-           \-           \-
Antenna violations, nets and pins      \-           0, 0         \-           \-           \-
Cells (without fill, tap and decap)    6,486        6,551        25,238       11,235       12,646
Buffers and delay cells among them     3,638        3,680        3,743        2,618        3,917
Flops                                  169          169          2,792        3,171        3,171
Core (um)                              1,122        1,122        943          771          771
                                       x 1,119      x 1,119      x 937        x 767        x 767
Utilization                            6.0 %        6.4 %        40.8 %       41.8 %       47.0 %
=====================================  ===========  ===========  ===========  ===========  ===========

(1) Reading the SDC took 30 s of this, with an earlier search for the WRCK
ports that started from every register. The present search reads the SDC
of ``kz_slot`` in under a second.

The worst setup path of ``kz_apb`` runs from ``psel_i`` to ``ucode_we_o``,
through the unit from port to port, and uses the 20 % share. Its buffers
are mostly those of the ports and of the long wires of the large die. At
placement 2,174 sat on inputs, 158 on outputs and 1,302 on the nets that
``repair_design`` split. Its fast-corner hold violations at placement are on
``prdata_o``. The hold repair after clock tree synthesis found one failing
endpoint and inserted one buffer, and the routed layout meets hold at both
corners. Global routing found 787 antenna violations on the long wires and
removed them with jumpers and diodes. The first detailed routing pass left
3,032 violations and the router ended with none.

The worst setup path of ``kz_slot`` at placement runs from ``ready_i`` to
``mem_req_o``, again through the unit from port to port. Its worst
fast-corner hold violations are on ``syndrome_o``, and the slot has not been
taken through clock tree synthesis.

The hold repair of ``kz_wsp`` after clock tree synthesis inserted 988
buffers, 986 of them on paths from input ports. The min input delay of
0.5 ns is shorter than the clock insertion delay inside the unit, and the
paths from ``status_i``, ``view_i`` and ``rec_i`` into the handshake
registers have little logic to make up the difference. In the assembled
block the driving unit has its own insertion delay, so these buffers may
not be needed there.

Gate-level simulation
=====================

``make gls`` simulates the netlist of ``make pnr`` from the same ``BUILD``.
It takes the routed netlist, or the synthesized one while the layout is
still running, and ``GLS_NETLIST`` can name another. The netlist is checked
in two ways, by a reset check in Icarus and by top-level tests in Verilator.

The reset check (``dv/gls/kz_reset_tb.sv``) runs the netlist with the cell
models of the PDK (``-gno-specify``), so every flop starts unknown. It
asserts ``rst_ni`` and ``wrstn_i`` at time 0 and releases them after 8
``clk_i`` cycles, with a blank OTP array that stays busy for 3 cycles after
each read. Until its ``lock_o`` falls, CE and WE of every memory must be a
known low at each change of the memory pins. Once every memory is released,
every output must be known. The release is given below in ``clk_i`` cycles
from time 0. The ports are read from the netlist by
``dv/gls/ports.py``.

For the tests, Yosys builds every cell from its Liberty function
(``read_liberty -ignore_miss_func``), flattens the netlist and writes it out
(``dv/gls/netlist.tcl``). The netlist of the layout top ``kz_top_pnr`` is
renamed ``kz_top_netlist`` and placed in a ``kz_top`` shell
(``dv/gls/kz_top_gls.sv``) with the parameters of the RTL, which stops the
run when the testbench cluster is not ``KZ_PNR_CFG``. The shell widens the
narrow memory ports of the netlist to those of ``kz_top`` and drives 0 on
the bits that the netlist does not have.
The testbench takes the same cluster through the ``KZ_PNR_CLUSTER`` define,
and is built with ``--x-initial unique --x-assign unique`` and run with
``+verilator+rand+reset+2``. The tests are listed in ``dv/gls/gls.list`` and
described below.

==========================  ===================================================
Test                        Checks
==========================  ===================================================
``march_cminus_all``        March C- passes on all 16 memories
``diag_disjoint_16``        Fails on every memory, records drained through
                            KZ_DIAG and checked against the reference model
``apb_firmware_flow``       APB run with the done interrupt
``fuse_blank_otp``          Power-up load from a blank OTP array
``fuse_power_up_time``      Power-up load of a burned repair record
Sixteen added tests         ``apb_fail_run``, ``extest_capture_shift`` and 14
                            further ``fuse_`` tests, see below
==========================  ===================================================

The sixteen added tests take the geometry of their memories, the boundary
register and the repair chain from the cluster of the testbench, and pass
in RTL simulation on both clusters.

The routed netlist of layout run C (``6_final.v``) was simulated by ``make
gls`` of run C's own tree, the tree before transparent marches, whose
testbench and gate-level shell match its ports. The reset check passed, with
the memories released 1,678 cycles after time 0, and all 21 tests of
``dv/gls/gls.list`` passed.

The routed netlist of layout run D, version 1.1, was simulated by ``make
gls`` with the testbench of that version. The gate-level testbench did not
build at first, because its file list left out the package of the MISR
polynomial table, which the transparent tests use. With that package read,
the reset check passed (memories released 1,678 cycles after time 0), and
the 21 tests of the list and the three transparent control tests that run on
``KZ_PNR_CFG`` (``tmctl_refusals``, ``tmctl_abort_test`` and
``tmctl_extest_test``) passed, 24 of 24. The three tests were then added to
``dv/gls/gls.list``. The netlist was modelled in 36 s and the testbench was
built in 372 s with four jobs. The simulation has no delays, so it does not
show the setup miss of run D.

The routed netlist of run E, version 1.1 with the APB read multiplexer on the
registered decode, was simulated by ``make gls`` with the testbench of its
tree. The reset check passed (memories released 1,678 cycles after time 0),
and the 24 tests of ``dv/gls/gls.list`` passed, 24 of 24. The netlist was
modelled in 37 s and the testbench was built in 631 s with two jobs, beside
other builds.

The routed netlist of run J, version 1.3 with the crossing fix, was
simulated by ``make gls`` with the testbench of its tree. The gate-level
file list first left out the package of the ROM signatures, which the ROM
tests of the testbench use, and the testbench did not build. With that
package read, the reset check passed (memories released 1,663 cycles after
time 0), and 28 of the 30 tests of ``dv/gls/gls.list`` passed. The netlist
was modelled in 24 s. ``apb_soft_repair`` failed because it expected an
analyzer solution for the ROMs in slots 9 and 11. The test now expects the
all-zero solution that the specification gives a ROM, and it passed on the
same netlist in a run of its own. ``reset_wrstn_pop`` failed because its
runs expect thirty records from memory 8 of the default cluster, where the
layout cluster gives twelve.

The routed netlist of run K, with the four-phase handshake of the WBR clock
mux, was simulated by ``make gls`` with the testbench of its tree, whose
list gained ``wbr_switch_run_gap_tail`` and ``wbr_switch_no_run``. The reset
check passed (memories released 1,663 cycles after time 0), and 31 of the 32
tests passed. ``reset_wrstn_pop`` failed for the reason given above. The
netlist was modelled in 18 s and the testbench was built in 364 s with four
jobs, and the whole run took 482 s.

The results below were measured by ``make gls`` on netlists of the reduced
cluster. The first two columns are synthesized netlists from ``make pnr``,
of the tree before the repair chain, the handshake crossings and the
line-table analyzer, and of the tree with all three. The third is the netlist
of the second layout run after clock tree synthesis, hold repair and global
routing, written from ``5_1_grt.odb`` with ``write_verilog`` and passed to
``make gls`` as ``GLS_NETLIST``. It holds the clock trees, the hold buffers
and the repair buffers of the layout. No layout run had finished detailed
routing at that time.

==============================  ================  ================  ================  ================
Check                           Earlier tree      Current tree      Layout netlist    Layout top
==============================  ================  ================  ================  ================
Reset check (Icarus)            Passed, released  Passed, released  Passed, released  Passed, released
                                after 1,548       after 1,678       after 1,678       after 1,678
                                cycles            cycles            cycles            cycles
``march_cminus_all``            Passed            Passed            Passed            Passed
``diag_disjoint_16``            Passed            Passed            Passed            Passed
``apb_firmware_flow``           Passed            Passed            Passed            Passed
``fuse_blank_otp``              Passed            Passed            Passed            Passed
``fuse_power_up_time``          Passed            Passed            Passed            Passed
Netlist modelling in Yosys      248 s             118 s             36 s              69 s
Testbench build, two jobs       2,180 s           760 s             517 s             779 s
==============================  ================  ================  ================  ================

The fourth column is the synthesized netlist of ``kz_top_pnr`` on the tree
before the APB wait state, with the five tests of the list as it was then.
The current tree with the APB wait state has not been run at gate level.

The reset check was also run on a copy of its testbench that never asserts
``rst_ni``, and it failed on unknown CE and WE at every memory, as it must.

Regression run time
===================

``bash .ci/run`` runs ``make lint`` and ``make elab`` alongside ``make test``,
then ``make formal`` and ``make mutants``, and prints the wall and CPU seconds
of each phase. CI allows 120 minutes for the run, and the run must finish in
under 100 minutes on 2 cores and should finish in 30 minutes on 8.

``make test`` builds the unit benches, the chain testbench and the top-level
testbench side by side, and the tests of each testbench start as soon as it
is built. After the tests of the default cluster, the top-level testbench is
built a second time on ``KZ_PNR_CFG`` (``tb_top_pnr``) for the ROM tests of
``dv/tests/top_pnr.list``. The top-level tests start longest first, in the
order of their CPU seconds in ``make test``. The analyzer bench runs as five entries,
``unit/bira.rows0`` to ``unit/bira.rows4``, one for each number of spare rows
(``ROWS`` in ``dv/unit/bira/Makefile``). Every build and run is logged with
its wall and CPU seconds in ``$(BUILD)/results/cpu.tsv``.

The two testbenches are verilated first and compiled by ``make`` after
that. In between, ``dv/run_tests.sh`` moves every C++ file that holds test
tasks (``no_inline_task``) and nothing else from the fast list of the model
to the slow one, which Verilator 5.052 compiles without optimization. These
files are a third of the fast code of the default cluster and half of that
of ``KZ_PNR_CFG``. The tasks mostly wait on clock edges, and gcc takes
nearly twice as long over them at ``-O1``. The design and the monitors keep
``-O1``. The effect on the run time of the tests was not measured on its
own. The coverage builds of ``make test`` are written as files of up to
20,000 statements rather than 5,000, because every file loads the
precompiled class header of the model, which takes about a second on the
default cluster, and no mutant row rebuilds them. ``--x-initial unique`` and
``--x-assign unique`` are kept, because the tests must start from a random
state (``+verilator+rand+reset+2``).

``make mutants`` builds the top-level testbench of its rows on ``KZ_PNR_CFG``.
A reference run on an unmutated copy first builds it and runs every
top-level test that a row names, and each of these tests must pass. The
rows and the reference run build it exactly as ``make test`` builds
``tb_top_pnr``, with coverage and the options ``PNR_OPTIONS`` of
``dv/run_tests.sh``, so the reference run takes every C++ file from the
compiler cache that ``make test`` has filled and a row recompiles only the
files that its fault changes. These builds leave out the DFG optimizer of
Verilator (``-fno-dfg``), because it numbers the temporaries it adds across
the whole model, so a fault renamed them in the class header and every C++
file missed the cache. Without it, M020 and M035 recompile three and four
files. A fault that changes the variables of the model still recompiles all
of it, which is why M039 names ``unit/seq``.

A row on a unit bench builds it as ``make test`` does, with coverage and
without the DFG optimizer (``dv/cov/unit.mk``), so it recompiles only the
files that its fault changes, from the cache that ``make test`` has filled.
The coverage counters change no verdict. The unit makefiles run Verilator
from the root of the tree on relative file names, because the names are
written into the C++ and every copy lies in a folder of its own. Before
this, every row on a unit bench recompiled its whole bench. On
``unit/agen`` the build of a row took 9 s to 39 s CPU instead of 66 s.
Rows run longest first, and the rows on the top-level testbench start as
soon as the reference run has passed.

``bash .ci/run`` was run end to end on a clean clone with an empty
``HOME``, once held to 2 cores (``taskset -c 0,1``) with a layout running on
the other six, and once on all 8 cores with the machine otherwise idle. The
phases are given below in wall seconds, with CPU seconds in parentheses.
Lint and elaboration run beside the test phase. The 2-core run took the tree
before the last documentation commits and two testbench comment lines, and
the 8-core run took the landed tree before its last documentation commit.

========================  ====================  ====================
Phase                     2 cores               8 cores
========================  ====================  ====================
``make test``             2,729 s (5,426 s)     730 s (5,686 s)
Coverage report           10 s (10 s)           8 s (8 s)
``make lint``             103 s (26 s)          26 s (24 s)
``make elab``             83 s (26 s)           22 s (26 s)
``make formal``           21 s (25 s)           19 s (25 s)
``make mutants``          1,217 s (2,417 s)     408 s (2,196 s)
Whole run                 3,977 s               1,165 s
========================  ====================  ====================

Version 1.1 was run once on a clean clone with an empty ``HOME`` on 8
cores, beside ``make synth`` on four cores and ``make gls``. It passed in
2,225 s: ``make test`` 1,453 s (9,341 s CPU, 189 entries), coverage report
16 s, ``make lint`` 62 s, ``make elab`` 36 s, ``make formal`` 35 s and
``make mutants`` 721 s (4,406 s CPU, reference run 525 s). It was not run
held to 2 cores. From its CPU seconds a 2-core run would take about two
hours.

The tree with the mutant proofs and the new benches of ``unit/rst_sync`` and
``unit/seq`` was run once on a clean clone with an empty ``HOME``, held to 2
cores (``taskset -c 0,1``) while layout run D and then ``make gls`` used the
other six. It passed in 6,735 s: ``make test`` 4,695 s (8,226 s CPU, 190
entries, the top-level testbench built in 1,857 s), coverage report 13 s,
``make lint`` 174 s, ``make elab`` 120 s, ``make formal`` 24 s and ``make
mutants`` 2,003 s (3,985 s CPU, reference run 894 s, 52 rows). This is above
the 100 minutes aimed at for 2 cores and within the 120 of CI.

The tree with the APB read multiplexer on the registered decode and the
build changes above was run once on a clean clone with an empty ``HOME``,
on all 8 cores, while other builds used about half of the machine. It
passed in 2,953 s: ``make test`` 2,171 s (8,629 s CPU, 190 entries, 2,840 s
of it in builds), coverage report 17 s, ``make lint`` 80 s, ``make elab``
54 s, ``make formal`` 36 s and ``make mutants`` 729 s (3,719 s CPU,
reference run 434 s, 51 rows). Every phase and every testbench build is
counted in a subshell of its own, so the CPU seconds of the test phase leave
out lint and elaboration, and those of a build leave out the unit benches
that run beside it. The longest entries are listed below with their wall and
CPU seconds.

=============================  ======  =====
Entry                          Wall    CPU
=============================  ======  =====
build ``tb_top`` (coverage)    631     945
build ``tb_chain`` (coverage)  1,092   684
``diag_2000_fails``            789     352
``tm_raw_16``                  401     236
``diag_status_during``         541     201
build ``unit/slot``            256     171
build ``unit/bira.rows4``      181     171
``cmd_abort_planning``         447     163
``march_backgrounds``          433     160
build ``unit/bira.rows3``      152     156
build ``unit/diag``            208     142
``tm_cminus_16``               292     134
``session_budget``             355     131
``march_raw_all``              352     129
``fuse_tester_flow``           317     116
build ``unit/bira.rows2``      282     110
``march_session_gap``          279     106
``tm_bytemask_16``             265     105
build ``unit/bira.rows1``      220     103
build ``unit/bira.rows0``      151     103
=============================  ======  =====

From these CPU seconds a run held to 2 cores takes at least 6,250 s, above
the 100 minutes aimed at. No run held to 2 cores on an otherwise idle
machine was made.

In the 2-core run of version 1.0, the top-level testbench with coverage
took 1,197 s to build (2,330 s CPU, from an empty compiler cache) and the
chain testbench 996 s. The mutant phase of that run spent 666 s on its
reference run on ``KZ_PNR_CFG`` and 1,744 s CPU in the 38 rows of the table
then.

The tree with the task files compiled as slow code, the larger files of the
coverage builds and the unit rows built from the cache was run with ``bash
.ci/run`` on a clean clone with an empty ``HOME``, held to 2 cores
(``taskset -c 0,1``), from 20:42 UTC. A layout used the other six cores
until about 22:30, and the builds, tests and proofs of several other work
trees shared the same two cores during the whole run, so the run was given
a small part of them. The verilation of ``tb_top`` took 1,880 s for 66 s
CPU, which is about a thirtieth of one core. The run had not finished
when it was stopped at 00:13 UTC, and its wall seconds say nothing about a
2-core machine of its own. The mutant phase was started by hand at 23:17 on
the same clone and compiler cache (``--build build/alt``), beside the test
phase, and was stopped with it. The phases are compared below by their CPU
seconds with the run of 6,735 s above.

========================  ==========  ==========  ======================
Phase                     Wall        CPU         Before, wall (CPU)
========================  ==========  ==========  ======================
``make lint``             1,601 s     53 s        174 s
``make elab``             913 s       36 s        120 s
``make test``             stopped     stopped     4,695 s (8,226 s)
``make mutants``          stopped     stopped     2,003 s (3,985 s)
========================  ==========  ==========  ======================

When it was stopped, ``make test`` had finished 37 of its 190 entries, every
unit bench, both chain tests and the first 22 of the long top-level tests,
and all of them had passed. They took 2,781 s CPU in builds and 2,649 s CPU
in runs, 2,403 s of which in the top-level tests. The mutant phase had
passed its reference run on ``KZ_PNR_CFG`` in 1,977 s (808 s CPU, 732 s of
them in the build of ``tb_top``) and had finished 17 of its 52 rows, every
one killed, in 1,327 s CPU. A row on the top-level testbench rebuilt it in
49 s to 57 s CPU. No 2-core figure of the whole run was obtained.

The builds of ``make test`` are given below. The CPU seconds that
``dv/run_tests.sh`` logged for ``tb_top`` included the unit benches and the
chain testbench, because the main shell of the script reaped their
background jobs while ``tb_top`` was built. Less their 1,354 s and 741 s,
the build of ``tb_top`` took about 932 s CPU, of which 66 s were spent in
Verilator. The earlier runs logged their builds in the same way. Every
build and every phase is now counted in a subshell of its own.

============================  ==========  ==========  ======================
Build                               Wall         CPU  C++ files
============================  ==========  ==========  ======================
``tb_top``                       8,398 s       932 s  228, 34 of them tasks
``tb_top`` on KZ_PNR_CFG         1,775 s       732 s  283, 93 of them tasks
``tb_chain``                     7,690 s       656 s  132, 1 of them tasks
``unit/bira.rows4``              2,748 s       176 s
``unit/bira.rows3``              2,559 s       163 s
``unit/bira.rows2``              1,463 s       109 s
``unit/bira.rows1``              1,325 s        99 s
``unit/bira.rows0``                716 s        96 s
``unit/slot``                    1,047 s       181 s
``unit/diag``                    1,233 s       130 s
``unit/seq``                       797 s        78 s
``unit/agen``                      402 s        62 s
``unit/wsp``                       425 s        50 s
``unit/clk_mux``                   262 s        33 s
``unit/handshake``                 120 s         8 s
``unit/rst_sync``                  146 s         8 s
============================  ==========  ==========  ======================

The twenty entries of ``$(BUILD)/results/cpu.tsv`` with the most CPU
seconds are listed below, as logged, when the run was stopped.

=============================  ==========  ==========
Entry                                Wall         CPU
=============================  ==========  ==========
``build tb_top``                  8,398 s     3,027 s
``build tb_chain``                7,690 s       656 s
``run diag_2000_fails_s1``          750 s       362 s
``run diag_status_during_s1``       424 s       204 s
``build unit/slot``               1,047 s       181 s
``build unit/bira.rows4``         2,748 s       176 s
``build unit/bira.rows3``         2,559 s       163 s
``run cmd_abort_planning_s1``       330 s       162 s
``run march_backgrounds_s1``        295 s       153 s
``run march_raw_all_s1``            709 s       146 s
``build unit/diag``               1,233 s       130 s
``run march_session_gap_s1``        683 s       128 s
``run session_budget_s1``           161 s       122 s
``run fuse_tester_flow_s1``         544 s       114 s
``run march_session_16_s1``         558 s       111 s
``build unit/bira.rows2``         1,463 s       109 s
``build unit/bira.rows1``         1,325 s        99 s
``build unit/bira.rows0``           716 s        96 s
``run bira_spare_dead_s1``          447 s        89 s
``run cov_sessions_s1``             270 s        85 s
=============================  ==========  ==========

The six rows on ``unit/slot`` that had run by then rebuilt the bench in
63 s to 179 s CPU, against 181 s for a build from an empty cache. M034 and
M038 recompiled most of it.

The multi-port tree was run with ``bash .ci/run`` on a clean clone with an
empty ``HOME``, on 8 cores beside ``make synth`` and a mutant run of two
rows at a time. Its phases are listed below in wall seconds, with CPU
seconds in parentheses.

========================  ====================
Phase                     8 cores, shared
========================  ====================
``make test``             3,278 s (13,932 s)
Coverage report           23 s (22 s)
``make lint``             84 s (63 s)
``make elab``             51 s (40 s)
``make formal``           92 s (109 s)
``make mutants``          stopped after 2,387 s
========================  ====================

The 233 entries of ``make test`` passed, the coverage targets were met and
``make formal`` failed on ``kz_diag``, whose induction did not close on a
record check added by the design review. That check and its neighbour read
the op context, which the proof leaves free, so both are now checked in
simulation only, and ``make formal`` passed 20 of 20 afterwards. The
mutant phase passed its reference run (744 s) and was stopped with no row
finished, because each of the four rows on ``unit/slot`` that it ran first
recompiled the coverage build of the bench for about 30 minutes of CPU.

That build had grown from 181 s to 1,952 s of CPU. Coverage puts every
point of the bench into one configure function, which the multi-port
slots of the bench lengthened, and the unit makefiles compiled every file
at ``-O1`` and in groups, so the slow group with that function missed the
cache in every row. ``dv/cov/unit.mk`` now compiles the files one by one,
splits long functions and leaves the slow code unoptimized, as the
top-level testbench does. ``unit/slot`` then built in 385 s of CPU from an
empty cache, and M011 and M050 rebuilt it in 76 s and 58 s and were killed.
Every unit bench passed with coverage under the new flags. The whole run
was not repeated after these two changes.

The released tree, with memories 11 and 14 as register files, the tests of
those kinds and the mutant runner that runs a row's unit benches before its
top-level tests, was run with ``bash .ci/run`` on a clean clone with an
empty ``HOME``, on 8 cores beside ``make synth`` (four cores), ``make gls``
(two) and a helper build of two cores. It passed in 2,301 s with 12,484 s
of CPU. Its phases are listed below.

========================  ====================
Phase                     8 cores, shared
========================  ====================
``make test``             1,430 s (8,069 s)
Coverage report           12 s (12 s)
``make lint``             38 s (34 s)
``make elab``             22 s (22 s)
``make formal``           58 s (67 s)
``make mutants``          801 s (4,277 s)
========================  ====================

``make test`` ran 248 entries, all passing, and spent 2,044 s of CPU in
builds and 6,013 s in runs. The mutant phase decided all 70 rows (65
killed, 5 proved) with 3,576 s of CPU in the rows, 621 s in the reference
run on the layout cluster and the rest in copies and proofs. The costliest
entries were the ``tb_top`` build (722 s), the reference run (621 s), M066
(516 s), the ``tb_chain`` build (411 s), ``diag_2000_fails`` (254 s) and
``tm_raw_16`` (203 s). The rows on ``unit/slot`` took 130 s to 160 s each,
where M060 and M064 had taken 605 s and 629 s when they ran their
top-level tests first. The whole run stays above the 10,000 s of CPU aimed
at, about 104 minutes of two cores. The load of the shared machine raises
the CPU count of each entry somewhat, and no run on a quiet machine or on
two cores was made.

ROM tree
--------

The ROM change adds a second build of the top-level testbench to ``make
test``, on ``KZ_PNR_CFG``, for the 24 tests of ``dv/tests/top_pnr.list``,
and the mutant phase builds the same cluster again for its reference run.
Three changes were made to the build, each measured on the entries that it
affects. The entries were run by ``dv/run_tests.sh`` and
``dv/mutants/run.py`` held to 2 cores (``taskset -c 4,5``) from an empty
compiler cache, on the 8-core machine while a layout and other builds kept
its load average near 20, so the CPU seconds are somewhat inflated, as in
the runs above. The mutant rows were run on a copy laid out as a CI clone
(``BUILD=build``), because the cache matches a copy only at the same depth
of the build folder. ``bash .ci/run`` was not run on this tree.

- ``tb_top_pnr`` of ``make test`` is built with ``PNR_OPTIONS``
  (``+define+KZ_PNR_CLUSTER -fno-dfg``), and the mutant runs build the
  top-level testbench with coverage as ``make test`` does. The reference
  run then takes all 279 C++ files from the cache, and M066 recompiled 2.
- The models of ``unit/seq`` and ``unit/sched`` are compiled at ``-O0``.
  Their benches run in seconds, and 16 mutant rows rebuild them in part.
- M066 names ``mp_tm_pass1`` instead of ``tm_cminus_16``. The new test
  killed it (memory 5 lost 128 words after an abort in port pass 1) and
  passes on the layout cluster, where ``tm_cminus_16`` now fails without a
  fault.

The CPU seconds of the affected entries are listed below, before and after
each change, from runs of the same kind.

==========================================  ==============  ==============
Entry                                       Before          After
==========================================  ==============  ==============
``tb_top_pnr`` build in ``make test``       585 s           572 s, 593 s
Reference run, build of the testbench       667 s           62 s
Reference run with ``mp_tm_pass1``                          69 s
M066, rebuild and test                      516 s (CI)      70 s
``unit/seq``, build and run                 78 s + 1 s      29 s + 4 s,
                                                            44 s + 3 s
``unit/sched``, build and run               86 s + 1 s      56 s + 8 s,
                                                            53 s + 8 s
==========================================  ==============  ==============

A row on a unit bench recompiles only the files of its fault as well. M011
rebuilt ``unit/slot`` from the cache of ``make test`` with 9 of 90 files
compiled and was killed in 39 s of CPU, against 145 s and 11 s for the
build and run of the bench in ``make test``.

The build of the reference run before the change compiled 691 files
without coverage and with a split of 5,000 statements. The M066 figure
before the change is that of the CI run of the released tree, in which the
row rebuilt the whole testbench. The 32 top-level tests that the rows
name (36 runs with their seeds) took 140 s of CPU on the layout cluster,
and the two ROM tests that were run took 0 s and 2 s
(``rom_model_selftest``, ``rom_target_4096``).

The changes below were measured and not kept. Those at ``-O0`` cost more
CPU than they saved. The chain testbench at ``-Og`` saved 14 s and 50 s in
two runs, less than the spread of the counts, while ``extest_chain`` took
two to three times as long on one core.

==============================  ====================  ========================
Change                          Before                After
==============================  ====================  ========================
``tb_chain`` at ``-O0``         build 513 s,          build 341 s,
                                tests 4 s and 82 s    tests 26 s and over 340 s
                                                      (stopped)
``tb_chain`` at ``-Og``         build 513 s,          build 369 s and 375 s,
                                tests 4 s and 82 s    tests 11 s and 169 s,
                                                      10 s and 200 s
``unit/diag`` at ``-O0``        213 s + 7 s           160 s + 33 s, and 26 s
                                                      more in each of its 9
                                                      mutant rows
``unit/wsp`` at ``-O0``         28 s + 8 s            24 s + 37 s
``unit/agen`` at ``-O0``        45 s + 18 s           35 s + over 293 s
                                                      (stopped)
==============================  ====================  ========================

The Verilator runtime (five files, 10.6 s of CPU at ``-O1``) is compiled
with the same flags in every unit bench, so the compiler cache serves it
after the first bench, and no shared runtime was built. ``unit/bira`` was
not tried at ``-O0``, because its five parts run 8 s to 25 s each.

Nine of the 32 top-level tests that the rows name failed on ``KZ_PNR_CFG``
without a fault while these changes were measured, because their models
and checks did not yet know the ROMs of memories 9 and 11, and
``apb_pslverr`` expected ``PSLVERR`` at 0x044, which is now
``ROM_SIG_SEL``. The tests were brought to the specification before the
run below, and the reference run passes on both clusters.

The whole run is estimated below by phase. The test phase is taken from a
whole run of ``make test`` on this tree before the changes, on the shared
8-core machine. It spent 9,965 s of CPU in its 289 entries (2,926 s in
builds, 7,039 s in runs), 533 s of them in the ``tb_top_pnr`` build and
74 s in the 24 ROM tests, and the changes of ``unit/seq`` and ``unit/sched``
take about 60 s off. The mutant phase is taken from the
CI run of the released tree, with the reference run (62 s and 140 s) and
M066 replaced by the figures above and every other row counted at its
CPU seconds there. The rows of the ROM change are not counted.

========================  ==============  ==============
Phase                     Released tree   Estimate
========================  ==============  ==============
``make test``             8,069 s         about 9,900 s
``make mutants``          4,277 s         about 3,400 s
Lint, elaboration,        135 s           about 135 s
formal, coverage report
Whole run                 12,484 s        about 13,450 s
========================  ==============  ==============

The estimate stays above the 10,000 s aimed at, and on 2 cores it comes to
about 112 minutes, within CI's 120 but without margin. The test phase alone
takes about as much as the aim. Most of it is spent in the runs of the
top-level tests on the default cluster (7,039 s with the unit benches, the
chain tests and the ROM tests) and in the builds of ``tb_top`` (785 s),
``tb_top_pnr`` (533 s) and ``tb_chain`` (501 s, for two tests). The load
of the machine raised the CPU counts of this tree by a part that was not
measured. The released tree, with 248 entries, had spent 6,013 s in runs
in its CI run.

``bash .ci/run`` was then run once on a clean clone of the ROM tree with
an empty ``HOME``, on 8 cores beside the timing step of ``make synth`` and
``make gls``. It passed in 2,925 s with 17,039 s of CPU, as listed below.

========================  ==============  ==============
Phase                     Wall            CPU
========================  ==============  ==============
``make test``             1,495 s         9,557 s
Coverage report           14 s            14 s
``make lint``             69 s            43 s
``make elab``             40 s            26 s
``make formal``           91 s            103 s
``make mutants``          1,325 s         7,290 s
Whole run                 2,925 s         17,039 s
========================  ==============  ==============

The mutant phase took twice its estimate. Its reference run on the layout
cluster took 850 s of CPU, because it compiled the testbench again instead
of taking it from the cache that ``make test`` had filled, as the
single-row run above had done in 62 s. The compiler cache answered 8,033
of 11,251 compiles over the whole run. The cause of the misses in the
reference build was not found. The 20 rows of the ROM change added about
1,000 s. The run misses the 10,000 s aimed at by 7,039 s, and on a 2-core
machine it would take about 140 minutes, more than the 120 that CI allows.

Source format
=============

Every ``.sv`` and ``.svh`` file under ``rtl`` and ``dv`` is laid out by
``verible-verilog-format`` with the settings of ``rtl/lint/verible.flags``.
``make format`` rewrites the files in place and then formats them a second
time in verify mode, so it fails if the result is not stable. ``make lint``
runs the same verify pass before Verilator and slang and fails with the name
of every file that differs. A missing ``verible-verilog-format``, a missing
flags file or a file that Verible cannot parse also fails both targets.
Verible reports a parse error as success unless ``--failsafe_success=false``
is given, so the Makefile always passes it.

Lines are limited to 100 columns, and port lists, parameter lists and
instance connections are indented by four spaces. Verible builds its own
columns where they match the team's layout and keeps the spacing as written
elsewhere, as listed below. Assignments are aligned by hand across groups
that Verible would split, and declarations keep the packed range next to
the type, which Verible's columns cannot produce.

======================================  ==========
Construct                               Alignment
======================================  ==========
Port declarations                       align
Named port and parameter connections    align
Module parameters                       align
Case items                              align
Struct members and enum values          align
Assignments                             preserve
Net, variable and class member lists    preserve
======================================  ==========

Verible never aligns ``localparam`` values, typedefs or coverpoint bins, and
it breaks a few constructs. Those lines are kept in
``// verilog_format: off`` regions, each with its reason on the ``off``
line. The regions in the tree are counted below.

===================================================  =====
Region                                               Count
===================================================  =====
Aligned ``localparam`` tables                        68
Case statements on a concatenation or a call         11
Covergroups with aligned bins                        2
Scramble and cluster tables of ``kz_pkg``            2
Typedefs, microcode table, ``bind``, ``KZ_ASSERT``   4
===================================================  =====

Verible puts each argument of a long call on a line of its own and breaks
long expressions at a call, which leaves some checks in the testbench hard
to read. Such lines are kept as Verible writes them.

Each row of the mutant table holds the old text of its line.
``dv/mutants/run.py`` compares that text with runs of whitespace collapsed,
so a realigned line still matches. A row whose line has moved is applied
where its text occurs once, or else where it is the whole line once, or
else at the whole line nearest the drawn line number.
``python3 dv/mutants/run.py --check`` applies every row to a scratch copy of
its file without building and fails unless each row changes exactly one line
and names an existing test.
