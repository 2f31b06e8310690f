==============
Layout Results
==============

The reduced build of the lane (Z = 40, 3 processors) is laid out on ASAP7 unit
by unit, with the RVT standard cells and the platform's ``fakeregfile``
register file macros, against one clock of 2,604 ps (384 MHz). The whole
reduced build is far larger than one layout run can take, so each unit is
synthesized alone from ``rtl/scw_reduced.f``, placed and routed by the
OpenROAD flow scripts, timed at the slow (WC) and fast (BC) corners after
extraction, and its routed netlist is proved equal to its RTL by the
equivalence checker. The whole reduced top is also synthesized flat and run
in the simulator. The tools that run each step are named in ``tools/``.

The check processors of release 1.2 clock their register banks through
clock gates (``scw_clkgate``, an ``ICGx1_ASAP7_75t_R`` cell each). Every unit
of release 1.2 was laid out by ``make pnr-unit-UNIT PNR_CORES=3``, one unit
at a time, at a load average of 5 to 7. The processors ran on commit
``8dcc7c4`` and the other units on commit ``aac3dd5``, whose RTL, constraints
and layout settings are those of ``8dcc7c4``. ``scw_txfrm`` missed BC hold
there and was laid out again on commit ``32d9383`` (section 5). Unless a
paragraph names an earlier commit, every figure of sections 4, 5 and 7 comes
from these runs. The paragraphs below give the history of release 1.1.

The figures come from runs under three forms of the port constraints
(section 3). The present form times the ports from a boundary clock of
400 ps and keeps 20 ps of hold uncertainty. Under it ``scw_wmem`` and
``scw_proc.1`` were laid out side by side on commit ``677f826``, and
``scw_regs``, ``scw_stat``, ``scw_wctl`` and ``scw_txfrm`` one after another
beside them. ``scw_stat`` missed BC hold in that run and was laid out again
on commit ``300d26b``, which gives it the hold buffers and the hold hook
(section 2). ``scw_proc.0`` and, one after another beside it,
``scw_rxalign``, ``scw_ohp`` and ``scw_enc`` ran on commit ``c06f215``,
whose layout files are those of ``300d26b``. Each unit ran by ``make
pnr-unit-UNIT PNR_CORES=2``, at most two at a time, while other jobs kept
the machine at a load average of 12 to 16. A first form of 40 ps ran on
commits ``793ef50`` and ``22dcef9``, and its figures appear only where they
explain the change. The top netlist of section 6 ran on commit ``1c81685``.
A run of ``make pnr PNR_JOBS=3`` on commit ``484eb4f``, under the earlier
constraints (port delays from the ideal clock edge, 50 ps of hold
uncertainty), gave the figures of earlier attempts, which appear only as the
reason for a setting (sections 2, 5 and 7).

1 Flow
======

``make pnr`` takes every unit of the layout partition and then the top
netlist. ``PNR_JOBS`` of them run side by side, each with its own steps in
order. A failing unit does not stop the others, and the target fails if any
step of any unit failed. Each unit goes through the steps below.

=====================  ==========================================================
Step                   What it does
=====================  ==========================================================
Synthesis              The unit is the top, with the unit constraints, the slow
                       corner libraries and the platform's don't-use cells.
                       Registers keep their polarity.
Layout                 The OpenROAD flow from floorplan to the final report,
                       with the settings of ``syn/pnr/config.mk``.
Report check           ``syn/pnr/check_reports.py`` reads the flow's reports.
Equivalence            The routed netlist (without fill, tap and decap cells)
                       is proved against the RTL of the unit, with the macros
                       compared at their pins. Registers may be merged or
                       recoded, and the RTL may power up in any state. The
                       proof starts with two cycles of reset. Clock gates are
                       paired as cells, and a latch of the RTL fails the step.
=====================  ==========================================================

The report check reads the sign-off report that ``signoff_report.tcl`` writes
after extraction. For each corner it holds the worst setup and hold path, and
the worst pin and every violating pin of the maximum slew, capacitance and
fanout limits. It also counts the clock gate cells (those that the library
marks as integrated clock gates) and the latches, and where there are gates it
holds the worst clock gating setup and hold check on their enable pins at each
corner. The check fails on any of the following:

- a missing report or section, or a line of a limit section that it cannot
  parse;
- a negative setup or hold slack at either corner;
- a slew, capacitance or fanout violation at either corner, or a corner
  where no slew or capacitance limit was checked;
- a net with two or more pins and no wire;
- any entry of the router's DRC report;
- a latch, that is any level-sensitive register (the clock gate cells are
  gates to the timer, not registers);
- a clock gate whose output carries another clock than its input, or none;
- clock gates without a timed enable, or a negative clock gating setup or
  hold slack at either corner.

The files of the layout are listed below.

================================  ===============================================
File                              Contents
================================  ===============================================
``syn/pnr/config.mk``             Flow settings of every unit
``syn/pnr/scw_unit.sdc``          Clock and port constraints
``syn/pnr/reset_untimed.tcl``     Reset paths false before placement
``syn/pnr/reset_timed.tcl``       Reset paths timed again
``syn/pnr/macro_fence.tcl``       Macro fence inside the core
``syn/pnr/hold_repair.tcl``       Hold repair after the clock tree
``syn/pnr/limit_repair.tcl``      Edge nets, slew and load after global routing
``syn/pnr/port_hold.tcl``         Wider hold uncertainty on output paths in repair
``syn/pnr/signoff_report.tcl``    Worst paths, unrouted nets and limits by corner
``syn/pnr/check_reports.py``      Pass or fail of one unit's reports
``syn/pnr/netlist/``              Shell and reset bench of the top netlist
================================  ===============================================

2 Settings
==========

The corners are WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C). The macros
have one Liberty view, which is read at both corners. The flow settings that
differ from the platform's defaults are listed below.

=========================  ======================  ======================================
Variable                   Value                   Reason
=========================  ======================  ======================================
``CORNERS``                ``WC BC``               Slow and fast corner sign-off
``CORE_UTILIZATION``       40 %, and 24 % in       Room for macros, hold cells and repair.
                           ``scw_wmem``            The 32,799 pins of ``scw_wmem`` need a
                                                   die edge of 1,574 um or more
``CORE_ASPECT_RATIO``      1
``PLACE_DENSITY``          0.60, 0.45 in the       Room beside the hold chains at the
                           processors, and 0.35    inputs and, in ``scw_wmem``, the
                           in ``scw_wmem``         conveyor (section 7)
``PLACE_PINS_ARGS``        every track             ``scw_rxalign`` has 5,812 pins, more
                                                   than every second track of its edge
                                                   holds
``MACRO_PLACE_HALO``       2 um, 2 um              Matches the macro grid of the power
                                                   network
``RTLMP_FENCE_*``          core less 10 um         Pins on every track need room to
                                                   escape between the macros and the die
                                                   edge
``TNS_END_PERCENT``        100                     Every failing end is repaired
``SETUP_SLACK_MARGIN``     0, and 50 ps in         Hold cells are placed only where 50 ps
                           ``scw_wmem``,           of setup slack stays for the routes
                           ``scw_txfrm`` and the   (section 5 for ``scw_txfrm``)
                           processors
``HOLD_SLACK_MARGIN``      20 ps, and 10 ps in     Hold repair works on global-route
                           ``scw_wctl`` and the    parasitics, and extraction after
                           processors              detailed routing took up to 4 ps of
                                                   hold slack at BC in ``scw_rxalign``
                                                   and at least 12 ps in ``scw_wmem``
``DONT_USE_CELLS``         platform's list, less   Ports and register chains that each
                           the hold buffers, in    need a hold chain (section 7). HB4xp67
                           ``scw_wctl``,           gives 1.7 times the delay of a BUFx4
                           ``scw_wmem``,           of the same area at BC
                           ``scw_stat``,
                           ``scw_txfrm`` and the
                           processors
``POST_CTS_TCL``           ``hold_repair.tcl`` in  The clock tree step's own hold repair
                           ``scw_wctl``,           stops at its cell limit
                           ``scw_wmem``,
                           ``scw_stat`` and the
                           processors
``HOLD_BUFFER_PERCENT``    60 %, and 100 % in      Cell limit of that repair, as a share
                           ``scw_wmem`` and        of the unit's cells. ``scw_wmem``
                           ``scw_stat``
                                                   needed some 280,000 hold cells
                                                   under the earlier constraints
                                                   (section 7), and 100 % is the most
                                                   that the repair accepts
``POST_GLOBAL_ROUTE_TCL``  ``limit_repair.tcl``    The hold cells of the repair after
                           in every unit           global routing get no slew repair of
                                                   their own (section 7)
``SLEW_MARGIN``            20 %, and 40 % in the   Extraction put hold cells up to 10 %
                           last slew repair of     above the slew limit, and one long
                           ``limit_repair.tcl``    net 39 % above its global-route
                                                   estimate
``CAP_MARGIN``             20 %                    As for slew
``EDGE_NET_LENGTH``,       70 um and 10 um in      Nets of one load longer than 70 um
``EDGE_NET_BAND``          ``scw_wmem`` and        with both ends within 10 um of the die
                           ``scw_proc.1``          edge get a BUFx4 halfway before the
                                                   last slew repair. Such nets came out
                                                   of extraction at up to 2.6 times
                                                   their global-route slew, and a limit
                                                   on every wire (``LIMIT_WIRE_LENGTH``,
                                                   set in no unit) cost setup
                                                   (section 5)
``PORT_HOLD_UNCERTAINTY``  60 ps in the            Hold uncertainty from ``clk`` to
                           processors and          ``clk_boundary`` in the hold repairs
                           ``scw_txfrm``           of the hooks, taken back after each.
                                                   Extraction took up to 35 ps of hold
                                                   slack from output paths (section 5)
``GDS_ALLOW_EMPTY``        ``fake.*``              The macros have no GDS view
=========================  ======================  ======================================

3 Constraints
=============

Every unit and the top are constrained by ``syn/pnr/scw_unit.sdc``. Its
period, setup uncertainty and port delays are those of the synthesis
constraints of the top (``syn/scw.sdc``). It differs from them in three
ways. The ports are taken from the design (every input but the clock, and
every output) instead of being named, because the units have ports of their
own that the top's list does not hold. The port delays are timed from a
virtual clock (``clk_boundary``) that carries a source latency of 400 ps.
The hold uncertainty is 20 ps, apart from the setup uncertainty of 50 ps.
The values are listed below.

============================  ==================  =============================
Constraint                    Value               Ports or clocks
============================  ==================  =============================
Clock period                  2,604 ps            ``clk``, ``clk_boundary``
Clock uncertainty, setup      50 ps               ``clk``, ``clk_boundary``
Clock uncertainty, hold       20 ps               ``clk``, ``clk_boundary``
Source latency                400 ps              ``clk_boundary``
Ideal latency before the      400 ps              ``clk``
clock tree
Input delay, maximum          1,041.6 ps (40 %)   every input but ``clk``
Input delay, minimum          50 ps               every input but ``clk``
Output delay, maximum         1,041.6 ps (40 %)   every output
Output delay, minimum         50 ps               every output
Driving cell                  ``BUFx4``           every input but ``clk``
Load                          2 fF                every output
============================  ==================  =============================

In the chip the register on the far side of a unit port hangs from the same
balanced clock tree as the registers of the unit, so it is clocked about as
late as they are. The port delays are therefore taken from a clock edge that
stands for the insertion delay of a unit's tree, not from the ideal edge at
the clock port. One value serves every unit and both corners, although the
trees differ by unit and the BC tree is about 0.6 times as fast as the WC
tree. A value below a unit's register latency asks for hold cells on its
inputs, and a value above it asks for hold cells on its outputs (an output
hold check is the latency less 50 ps of minimum delay plus 20 ps of
uncertainty). The value of 400 ps lies between the BC and WC register
latencies of ``scw_wmem`` and ``scw_proc.1``, the units with the most port
bits (16,848 and 16,631 inputs), so that neither side of their ports needs
long hold chains. The units with shallower trees take hold cells on their
outputs instead, which are fewer than the inputs of those two units. The
register latencies measured after routing are listed below.

===============  ===============  ===============  ==============================
Unit             WC               BC               Layout
===============  ===============  ===============  ==============================
``scw_stat``     82.9 to 101.9    47.4 to 60.6     40 ps latency, ``22dcef9``
``scw_regs``     198.0 to 225.3   106.5 to 122.1   40 ps latency, ``22dcef9``
``scw_wctl``     194.6 to 216.8   107.9 to 126.6   40 ps latency, ``22dcef9``
``scw_txfrm``    178.6 to 401.6   102.5 to 228.3   40 ps latency, ``22dcef9``
``scw_proc.1``   420.0 to 477.4   240.7 to 282.2   400 ps latency, ``677f826``
``scw_proc.0``   368.8 to 428.8   206.6 to 247.6   gated, ``8dcc7c4``
``scw_proc.1``   438.1 to 516.0   240.2 to 299.4   gated, ``8dcc7c4``
``scw_wmem``     332.1 to 575.8   198.5 to 345.2   400 ps latency, ``677f826``
===============  ===============  ===============  ==============================

The figures are in picoseconds, for the rising clock edge, and include the
clock pins of the macros. They were read from the routed layouts by the
latency report of the timer at each corner. At BC the value lies 118 ps
above the latest register of ``scw_proc.1`` of commit ``677f826``, and
100.6 ps above that of the gated ``scw_proc.1``, whose outputs make that up
with hold cells (section 5).

A first form of these constraints took 40 ps, the smallest register latency
of the smallest unit, so that no register of any unit would be clocked
before the boundary. That keeps every input hold check stricter than the
chip would make it, but it left close to 600 ps of hold cells on every
input of ``scw_wmem`` at WC, whose registers were clocked 655 to 683 ps
after the clock port in that layout, and those chains cost it setup
(section 5).

The latency is a source latency, because the flow makes every clock
propagated after the clock tree step, and a propagated virtual clock keeps
no network latency. The report after the clock tree step and the sign-off
report both show it on every port path (``clock network delay (ideal)`` at
the virtual clock). Until the tree is built, ``clk`` carries the same
latency as an ideal network latency, so that synthesis and placement see
the input paths as the routed unit will.

Hold is checked between two registers on the same clock edge, so the cycle
jitter that the setup uncertainty holds does not reach it, and 20 ps is kept
for variation of the tree. In the earlier runs the 50 ps hold uncertainty
alone made every stage of the posterior conveyor of ``scw_wmem`` need a hold
cell (section 7).

The reset input (``rst`` of a unit, ``rst_n`` of the top) carries the same
delays as every other input. It is the one timing exception of the layout.
Its paths are false in the floorplan and in global placement, and are timed
from the repair after global placement to the end. Before that repair the
reset is one unbuffered net to every register of the unit. Its slew there
would steer the sizing of the floorplan and the weights of timing-driven
placement toward a net that repair will rebuild anyway. The exception is set
by a hook of each of those two steps and taken back before the floorplan
writes its constraints, so no later step and no report sees it.

The limits are those of the Liberty files: a maximum slew of 320 ps on every
standard cell pin and a maximum capacitance per output pin. Neither the
libraries nor the constraints set a fanout limit, so the fanout check has no
pin to check, and the report check gives it as ``no_limit``.

4 Partition
===========

The layout units are those of the reduced build's synthesis partition, less
the top level, read from one make variable (``PNR_UNITS``). ``scw_proc.N`` is
``scw_proc`` with ``PROC_INDEX`` N, and processors 1 and 2 of the build are
alike, so ``scw_proc.1`` stands for both. The units, with the size of their
netlists before layout and after routing, are listed below. Routed cells are
standard cells other than fill, including the tap, clock tree and repair
cells. Every row is a run of release 1.2. The processors hold 10 clock gates
(``scw_proc.0``) and 11 (``scw_proc.1``), and no other unit holds one.

===============  ===============================  ===========  =======  ======  =========
Unit             Function                         Synthesized  Routed   Macros  Die (um2)
===============  ===============================  ===========  =======  ======  =========
``scw_regs``     APB4 registers, profile slots    41,581       69,722   0       15,823
``scw_rxalign``  Alignment hunt, descrambling     45,631       63,668   0       17,872
``scw_wctl``     Chain and window control         38,131       66,449   0       16,979
``scw_wmem``     Window memory                    249,316      435,412  6       173,004
``scw_proc.0``   Check processor 0                261,069      348,042  28      92,066
``scw_proc.1``   Check processors 1 and 2         359,994      484,472  42      127,947
``scw_ohp``      Syndromes, vote, client blocks   46,576       61,301   23      23,298
``scw_stat``     Counters and histogram           4,313        8,308    0       1,782
``scw_txfrm``    Client FIFO, framer, line stage  24,188       37,513   36      29,401
``scw_enc``      Coupled encoder                  58,761       71,034   0       20,596
===============  ===============================  ===========  =======  ======  =========

``scw_enc`` and ``scw_txfrm`` are synthesized with their registers kept under
the names of the RTL, because the equivalence check of their routed netlists
found no partner for some RTL registers and gave no answer when synthesis was
free to merge and recode them.

5 Results
=========

The results of each unit are listed below, as ``make pnr-unit-UNIT``
measured them for release 1.2, every one under the present constraints.
The target of every slack is 0 ps or more, and of the DRC and unrouted
counts zero. Slacks are in picoseconds.

===============  ========  =======  ========  =======  ===  ========  ============
Unit             WC setup  WC hold  BC setup  BC hold  DRC  Unrouted  Equivalence
===============  ========  =======  ========  =======  ===  ========  ============
``scw_regs``     303.96    66.36    375.55    9.62     0    0         proved
``scw_rxalign``  1,053.17  58.00    1,144.65  8.59     0    0         proved
``scw_wctl``     23.01     42.88    256.97    4.97     0    0         proved
``scw_wmem``     135.27    45.55    678.70    14.02    0    0         proved
``scw_proc.0``   411.10    33.33    788.84    7.86     0    0         proved
``scw_proc.1``   300.80    11.07    727.05    2.62     0    0         proved
``scw_ohp``      29.01     58.24    267.84    12.59    0    0         proved
``scw_stat``     210.48    70.52    680.80    11.42    0    0         proved
``scw_txfrm``    83.82     55.80    284.59    14.68    0    0         proved
``scw_enc``      1,013.93  65.32    1,067.57  0.68     0    0         proved
===============  ========  =======  ========  =======  ===  ========  ============

The limit violations of each unit after extraction are listed below, against
a target of zero for each. No pin has a fanout limit (section 3).

===============  =======  ======  =======  ======  ========
Unit             Slew WC  Cap WC  Slew BC  Cap BC  Fanout
===============  =======  ======  =======  ======  ========
``scw_regs``     0        0       0        0       no limit
``scw_rxalign``  0        0       0        0       no limit
``scw_wctl``     0        0       0        0       no limit
``scw_wmem``     0        0       0        0       no limit
``scw_proc.0``   0        0       0        0       no limit
``scw_proc.1``   0        0       0        0       no limit
``scw_ohp``      0        0       0        0       no limit
``scw_stat``     0        0       0        0       no limit
``scw_txfrm``    0        0       0        0       no limit
``scw_enc``      0        0       0        0       no limit
===============  =======  ======  =======  ======  ========

Every unit of release 1.2 meets every target. In all units but the
processors the thinnest margin is BC hold on an output port, down to
0.68 ps in ``scw_enc`` (``out.data[94]``) and 4.97 ps in ``scw_wctl``
(``entry.word[176]``), so the output paths of every unit lose hold slack to
extraction as those of the processors do. ``scw_txfrm`` missed BC hold by
6.50 ps on its ``ev.tx_block`` output in its first run of release 1.2, on
commit ``aac3dd5``, after it had met 17.60 ps in release 1.1 on the same
framer RTL. Its second attempt, on commit ``32d9383``, takes the wider hold
uncertainty on output paths of the processors, and it keeps 14.68 ps.

Both processors of commit ``8dcc7c4`` meet every target. Under release 1.1
``scw_proc.1`` missed BC hold by 24.92 ps and ``scw_proc.0`` by 6.97 ps, on
outputs of their passed-on rows (``next.rows[1492]`` and ``next.rows[2185]``).
The output hold check asks for 370 ps (400 ps of latency and 20 ps of
uncertainty, less 50 ps of minimum output delay). Hold repair on global
routes had left every end at least 10 ps past its target
(``HOLD_SLACK_MARGIN``), and extraction took up to 35 ps from those outputs.
A change of the tree's delay after extraction reaches both ends of a path
between two registers, but only the launch of a path to a port, whose
boundary clock does not move. The hold repairs of the processors' hooks
therefore see 60 ps of hold uncertainty from ``clk`` to ``clk_boundary``
(``PORT_HOLD_UNCERTAINTY``), which is taken back after each repair, so
sign-off times the 20 ps of the constraints. The worst ``next.rows`` outputs
at BC now keep 12.62 ps in ``scw_proc.0`` (``next.rows[2028]``) and 10.37 ps
in ``scw_proc.1`` (``next.rows[2513]``), read from the routed layouts by the
timer. This was the first attempt of release 1.2 for each processor.

The worst BC hold ends of the gated processors lie between registers. In
``scw_proc.0`` it runs from ``u_ctl.tag_desc[48]`` to ``u_ctl.tag_desc[63]``
(7.86 ps), and in ``scw_proc.1`` from ``msg_lanes[56]`` to
``delta_lanes[56]`` (2.62 ps), two banks behind different gates.

Clock tree synthesis traces ``clk`` through every gate and builds a tree of
its own below each gate output. Every gated register is clocked by ``clk``,
no gate output carries another clock, and the enable and test enable pins of
every gate are clock gating check ends at both corners. Each gate kept its
cell (``ICGx1``) from synthesis to the routed netlist, and the equivalence
check paired the gates of the netlist with those of the RTL. Neither
processor holds a latch. The clock gating checks are listed below, in
picoseconds.

===============  =====  ========  =======  ========  =======  =======
Unit             Gates  WC setup  WC hold  BC setup  BC hold  Latches
===============  =====  ========  =======  ========  =======  =======
``scw_proc.0``   10     620.41    484.89   902.88    239.09   0
``scw_proc.1``   11     448.61    539.41   833.97    261.27   0
===============  =====  ========  =======  ========  =======  =======

The worst gating setup check of ``scw_proc.1`` runs from the ``scan_en``
input to ``u_gate_back``, and its worst gating hold check from the stage tag
``u_ctl.update_tag[15]`` to ``u_gate_sum``. The enables start at flip-flops of
the ungated control and their paths are short, so the gating checks are far
from their limits.

The attempts of ``scw_wmem`` and ``scw_proc.1`` since the earlier
constraints are listed below, with the attempts of release 1.2 (1.2 and
1.2b) of the processors and of ``scw_txfrm``. The third attempt of ``scw_wmem`` is beyond
the two that were planned, because the boundary latency was changed after
its second. Slacks are in picoseconds.

==============  =======  ===========  ============================  ========  =======  ========  =======  ====  ===========
Unit            Attempt  Commit       Settings                      WC setup  WC hold  BC setup  BC hold  Slew  Equivalence
==============  =======  ===========  ============================  ========  =======  ========  =======  ====  ===========
``scw_wmem``    1        ``793ef50``  40 ps, ``LIMIT_WIRE_LENGTH``  -261.69   36.60    692.95    10.05    0     proved
``scw_wmem``    2        ``22dcef9``  40 ps, edge nets              -49.16    32.83    786.85    13.41    0     proved
``scw_wmem``    3        ``677f826``  400 ps, edge nets             204.88    20.32    707.80    6.36     0     proved
``scw_proc.1``  1        ``793ef50``  40 ps, edge nets              113.94    37.28    875.18    7.39     0     proved
``scw_proc.1``  2        ``677f826``  400 ps, edge nets             312.62    41.51    758.05    -24.92   0     proved
``scw_proc.0``  1.2      ``8dcc7c4``  400 ps, port hold 60 ps        411.10    33.33    788.84    7.86     0     proved
``scw_proc.1``  1.2      ``8dcc7c4``  400 ps, edge nets, port hold   300.80    11.07    727.05    2.62     0     proved
``scw_txfrm``   1.2      ``aac3dd5``  400 ps                        85.92     58.16    292.29    -6.50    0     proved
``scw_txfrm``   1.2b     ``32d9383``  400 ps, port hold 60 ps        83.82     55.80    284.59    14.68    0     proved
==============  =======  ===========  ============================  ========  =======  ========  =======  ====  ===========

Every attempt had no capacitance violation, no DRC entry and no unrouted
net. The settings of the first attempt of ``scw_wmem`` were those of its
fourth attempt under the earlier constraints. There the 60 um wire-length
limit of the last slew repair cut 9,241 nets with 10,067 buffers after the
last setup repair, and took WC setup from 50.10 ps on global routes to
-261.69 ps at sign-off, on a write-back path from the ``wb_valid[0]`` input
that held six of those buffers. The second attempt buffered only the 14 edge
nets of section 2, and missed WC setup by 49.16 ps from the
``wb_delta[10632]`` input to ``cell_q[4][392]`` of segment 1, a write-back
cell, through about 170 ps of logic and about 1,900 ps of hold cells in
three chains. The chains served the input paths, which under the boundary
latency of 40 ps each needed close to 600 ps at WC (section 7). At 400 ps
the unit meets every target, with 204.88 ps of WC setup slack. Its thinnest
margin is 6.36 ps of BC hold, from ``cell_q[17][115]`` of segment 0 to
``cell_q[0][115]`` of segment 1, a conveyor stage.

``scw_proc.1`` met every target in its first attempt, with the boundary
latency of 40 ps. The rule for edge nets buffered 65 nets of 70.4 to
110.4 um, and after extraction the highest slew of the unit was 261.41 ps
at WC, 58.59 ps inside the limit. In its second attempt the rule buffered 46
nets and the highest slew was within the limit as well. Under the earlier
constraints it had met setup and hold but missed the slew limit of 320 ps
on five pins at WC, by up to 42.47 ps, and on one of them at BC by 3.48 ps.
The five pins are listed below. Each is the far end of a net with one load,
which ran 94 to 102 um along the top rows of the die, within 8 um of its
edge, from the lane select at the ``rd_post`` pins toward the read
registers. Detailed routing took these nets along the edge in short pieces
on every layer from M2 to M7, and extraction put their slew at 1.5 to 2.6
times the estimate on global routes, which no margin of the slew repair
covers. Slews are at WC, in picoseconds.

====================  ================  ======  ============  ==========
Pin                   Driver            Length  Global route  Extraction
====================  ================  ======  ============  ==========
``hold90180/A``       INVx4             98 um   139.29        362.47
``rebuffer64214/A``   INVx3             94 um   180.17        361.63
``hold90192/A``       INVx4             100 um  133.97        337.66
``hold267776/A``      BUFx2             95 um   224.15        329.35
``_460742_/A``        OR3x4             102 um  180.82        323.73
====================  ================  ======  ============  ==========

The lengths are the distances between the placed cells. A third attempt
under the earlier constraints buffered every wire longer than 60 um in the
last slew repair (``LIMIT_WIRE_LENGTH``). That repair cut 19,906 wires with
23,546 buffers and took setup on global routes to -362.64 ps on a path into
``u_perm.picked_q``, and the repairs that followed left -208.62 ps. The edge
rule leaves the permutation paths inside the die as they are.

The WC setup slack of ``scw_txfrm`` failed in its first attempt under the
earlier constraints, at -18.01 ps from the ``from_enc.phase`` input to
``u_line.scrambled``, on a path of about 600 ps of logic and about 1,430 ps
of hold cells, and ``scw_proc.1`` first missed WC setup by 40.24 ps on an
input path through the lane select for the same reason. Both keep a wider
setup margin in their hold repairs since (section 2).

The thinnest margins of the units that close are at BC hold and WC setup.
The BC hold slack of ``scw_wctl`` is 4.08 ps, that of ``scw_ohp`` 5.28 ps
and that of ``scw_wmem`` 6.36 ps. The WC setup slack of ``scw_wctl`` is
30.00 ps. Against the earlier constraints, the present constraints take 400 ps from the setup slack of every path from an input
port and give 400 ps to every path to an output port. They give 30 ps to
the hold slack of every path between registers and 430 ps to every path
from an input port, and take 370 ps from every path to an output port.

The compare points of each equivalence check (outputs and macro pins) and
the registers of the two sides are listed below. The check leaves
registers free, so they need not pair one to one. The RTL side can hold more
registers, because synthesis removes those that are unread, constant or equal
to another.

===============  ==============  =============  =================
Unit             Compare points  RTL registers  Netlist registers
===============  ==============  =============  =================
``scw_regs``     2,576           9,878          9,793
``scw_rxalign``  977             10,718         10,289
``scw_wctl``     1,484           18,854         18,688
``scw_wmem``     16,814          98,129         98,092
``scw_proc.0``   11,293          32,012         30,038
``scw_proc.1``   12,777          37,777         37,707
``scw_ohp``      3,474           7,470          7,224
``scw_stat``     576             1,088          1,088
``scw_txfrm``    5,387           5,037          5,030
``scw_enc``      171             5,705          5,595
===============  ==============  =============  =================

The check of ``scw_regs`` took 45 s in release 1.0 and 3,289 s of its budget
of 3,600 s (``PNR_EQ_WALL``) in the run on commit ``484eb4f``, with 1,978 s
of processor time. The options of the check and the layout settings of
``scw_regs`` did not change between the two. Its RTL did, with a memory field
and B3 entries for each profile slot, which took the RTL registers from
8,098 to 9,878 and the synthesized cells from 33,094 to 41,401. The layout
of that run was repeated on this branch with the earlier constraints, and it
gave the same netlist by every figure of the report check (67,516 routed
cells, the same slacks at both corners). Its check then took 167 s of wall
time and 173 s of processor time with two threads, so the routed netlist and
the options of the proof do not account for the 3,289 s. That run shared the
machine with a load average of 11 to 43, and whether the load alone cost
the time was not found, because the check was not repeated under such a
load. The 167 s are still about four times the 45 s of release 1.0, which
the larger RTL and the busier machine share in a part that was not
measured. Under the first form of the present constraints (40 ps) the
routed netlist held 1,121 hold cells instead of 18,315, and its check took
188 s of wall time and 172 s of processor time. Under the present
constraints it holds 21,068, most of them on its outputs, and its check
took 77 s of wall time and 180 s of processor time, 2 % of the budget.
Nothing of the check was changed. The runs of ``scw_regs`` are on the
register block RTL of this branch. The row flag copies of ``scw_cnp``, which
carry keep, stay in the netlist of ``scw_proc.0`` and are matched as free
registers like every other.

The run times of each unit and the peak memory of its largest process are
listed below. The layout time is the sum of the flow's steps, and the unit's
time runs from the start of its synthesis to the end of its equivalence
check. The rows give the runs of release 1.2, one unit at a time with three
threads, at a load average of 5 to 7, and for ``scw_txfrm`` its second
attempt.

===============  =========  ============  ============  ============  ============  ================
Unit             Synthesis  Layout        Equivalence   Unit          Layout peak   Equivalence peak
===============  =========  ============  ============  ============  ============  ================
``scw_regs``     7 s        1.1 min       63 s          2.8 min       1.0 GB        1.7 GB
``scw_rxalign``  6 s        0.7 min       51 s          2.2 min       0.9 GB        1.6 GB
``scw_wctl``     2 s        0.6 min       8 s           1.3 min       0.7 GB        0.8 GB
``scw_wmem``     15 s       3.9 min       57 s          5.8 min       4.2 GB        3.9 GB
``scw_proc.0``   26 s       6.7 min       79 s          9.0 min       4.9 GB        3.8 GB
``scw_proc.1``   52 s       9.3 min       158 s         13.6 min      6.8 GB        4.9 GB
``scw_ohp``      5 s        1.0 min       16 s          1.9 min       1.0 GB        1.1 GB
``scw_stat``     0.4 s      0.1 min       1 s           0.6 min       0.4 GB        0.2 GB
``scw_txfrm``    2 s        0.7 min       8 s           1.3 min       0.8 GB        0.8 GB
``scw_enc``      5 s        1.1 min       13 s          1.9 min       1.1 GB        1.0 GB
===============  =========  ============  ============  ============  ============  ================

6 Top Netlist
=============

The whole reduced top is synthesized flat (``make pnr-netlist-synth``), with
the same libraries and constraints as the units. Its figures come from the
runs of ``make pnr-netlist-synth``, ``make pnr-netlist-reset`` and ``make
pnr-netlist-test`` on commit ``1c81685``, with the clock gates of release 1.2.
The project's model of the gate cell is left out there, and the platform's
cell model runs in its place. The testbench runs it in
place of the RTL inside a shell of the same name and parameters, which
refuses any parameters other than those that the netlist was built with. The
cell models of the platform run without their specify blocks, and the register
file macros run from the project's own models. The results are listed below.

=========================  ==========================  ====================  ==========================
Check                      Target                      Result                Measured by
=========================  ==========================  ====================  ==========================
Top netlist                one netlist of the top      1,443,976 cells       ``make pnr-netlist-synth``
                                                       (254,904 registers,
                                                       163 macros, 31 clock
                                                       gates, no latch)
Test ``regs_basic_z40p3``  passes                      passes at cycle 8604  ``make pnr-netlist-test``
Test ``e2e_awgn_z40p3``    passes                      fails, 13 errors at   ``make pnr-netlist-test``
                                                       cycle 2607
Reset from X               every control output known  known for 256 cycles  ``make pnr-netlist-reset``
=========================  ==========================  ====================  ==========================

The tests are named by ``PNR_NETLIST_TESTS`` and taken from the top-level test
list, with their seed and watchdog there, and each must be a test of the
reduced build (``z40p3``). ``regs_basic_z40p3`` works the registers over APB
and carries no client traffic. ``e2e_awgn_z40p3`` sends rate 5/6 client
traffic through the transmitter, the model's AWGN channel at 6.0 dB and the
receiver, with the decoder at 3 iterations.

The top-level testbench leaves the new ``scan_en`` input of ``scw_top`` open.
An open input reads Z, which makes the test enable of every gate unknown, and
the gated clocks of the processors go unknown with it. ``m_axis_tvalid`` is unknown from cycle
794 of ``e2e_awgn_z40p3`` on, and the test fails. The testbench must drive
``scan_en`` low. A copy of the shell that tied ``scan_en`` low, run once by
hand as a diagnosis, passed the same test at cycle 2607 with no error. That
run is not a pass of the target. ``regs_basic_z40p3`` carries no client
traffic and passes.

The reset check starts every register of the netlist at X, holds ``rst_n`` low
for 16 cycles with the APB, client and line controls idle and every data input
at X, and then watches the control outputs (``pready``, ``pslverr``, ``irq``,
``s_axis_tready``, ``tx_valid``, ``m_axis_tvalid``, ``m_axis_tuser``) for 256
cycles. Any X or Z on any of them at any sample fails it.

The synthesis of the top took 113 s with three threads, the reset check 7 s
and the two tests 113 s together.

7 Hold Chains and Limits
========================

Under the earlier constraints the minimum input delay was taken from the
ideal clock edge, and the clock tree of a unit reaches its registers some
hundreds of picoseconds after the clock port, so nearly every path from an
input port needed a chain of hold cells. Under the present constraints the
inputs of the deep units need short chains or none, and the outputs of the
units with shallow trees need them instead (section 3). The entry delay of
``scw_wctl`` and the posterior conveyor of ``scw_wmem`` are chains of
registers that feed each other directly and need hold cells too. The hold
cells that each repair inserted are listed below. Besides the ends that miss
hold, each repair pads ends that meet it narrowly. Units without the hook
after the clock tree show no figure in its column. Every row is under the
present constraints and gives the runs of release 1.2.

===============  ==========  ==========  ==============  ============
Unit             Clock tree  Hook after  Global routing  Limit repair
===============  ==========  ==========  ==============  ============
``scw_regs``     9,784                   10,672          325
``scw_rxalign``  10,433                  728             294
``scw_wctl``     8,714       13,619      461             82
``scw_wmem``     60,635      63,043      6,576           1,976
``scw_proc.0``   17,943      9,832       4,922           2,816
``scw_proc.1``   21,186      9,663       7,505           4,263
``scw_ohp``      2,639                   295             29
``scw_stat``     1,080       1,640       108             74
``scw_txfrm``    1,197                   1,057           1,657
``scw_enc``      1,616                   584             93
===============  ==========  ==========  ==============  ============

The hold cells of ``scw_wmem`` came to 132,230 in release 1.2 and to 122,263
in release 1.1, against 266,782 at the boundary latency of 40 ps and some
280,000 that the fourth attempt under the earlier constraints needed. Those
of ``scw_proc.1`` came to 25,691 in release 1.1, against 70,921 at 40 ps and
98,157 in its second attempt under the earlier constraints. The gated
``scw_proc.1`` of release 1.2 holds 42,617 and ``scw_proc.0`` 35,513, of
which the hook after the clock tree put in some 9,700 each. The hook found
about 7,650 ends of each processor short of hold, most of them ``next.rows``
outputs under the wider hold uncertainty of the output paths
(``PORT_HOLD_UNCERTAINTY``), which the clock tree step's own repair does not
see. ``scw_regs``, ``scw_stat`` and ``scw_wctl`` hold more than at 40 ps,
because their outputs now need chains. The clock tree step's own repair of
``scw_wmem`` stopped at its cell limit, and the hook (``hold_repair.tcl``)
met the hold margin after it.

The tree of ``scw_wmem`` drives 98,104 sinks through 7 to 12 levels. Each
stage of its conveyor feeds the next through one inverter, with 42 ps of
clock to output and inverter at BC against 20 ps of uncertainty, 13 ps of
hold time and the 20 ps margin, so a stage needs about 11 ps of hold cells,
and more where the two registers sit on different leaves of the tree. Under
the earlier constraints that need was 41 ps a stage. The worst ends of
every earlier attempt were write-back cells. Each adds ``wb_delta``, gated
by ``wb_valid``, to the conveyor word through a saturating adder, and the
long and short paths from those inputs (1,041.6 ps and 50 ps of input
delay) share the adder and the gates after it, so a hold chain there pays
for hold with setup. At 400 ps of boundary latency those inputs need little
hold delay, and the worst setup path of the unit kept 204.88 ps in release
1.1 and 135.27 ps in release 1.2.

The hold cells of the repair after global routing get no slew repair of their
own. In ``scw_wmem`` some of them drive one write data bit of a column of two
channel sign macros (``u_chan_ram``), and with the flow's steps alone
extraction put 78 of them up to 30.76 ps above the 320 ps slew limit.
``limit_repair.tcl`` therefore repairs slew and capacitance once more after
that repair. Larger drivers take hold slack from the paths that they drive,
so the step then repairs hold again, without the platform's hold buffers. Two
earlier forms of the step missed, and the settings that followed from them
are listed below.

=======================================  ==============================================
Form of the step                         Result after extraction
=======================================  ==============================================
Slew margin 20 %, hold buffers allowed   ``scw_wmem``: hold buffers put back as the
                                         last cell before 46 macro pins, up to
                                         35.86 ps above the limit
Slew margin 20 %, no hold buffers        ``scw_proc.1``: one inverter (INVx4) driving
                                         the write data pins of two sign macros
                                         240 um apart, 247.99 ps on global-route
                                         parasitics and 343.97 ps after extraction
Slew margin 40 %, no hold buffers        no violation in any unit
=======================================  ==============================================

In the run on commit ``484eb4f`` the slew repair of the step found 1,252
pins within its margin in ``scw_proc.1``, 922 in the second attempt of
``scw_txfrm``, 727 in ``scw_proc.0`` and at most 52 in each other unit, and
none within the capacitance margin. These counts were not taken for the
runs under the present constraints. The hold cells that the step inserted
afterwards are in the last column of the table above.

8 Not Run
=========

The following were not run or are not covered:

- A pass of ``e2e_awgn_z40p3`` on the top netlist, which waits for the
  testbench to drive ``scan_en`` (section 6).
- The gated processors with the gates forced open (``scan_en`` or the debug
  bit) in any netlist run. The timing of ``scan_en`` to the gates is in the
  clock gating checks of section 5.
- One ``make pnr`` of every unit on one commit. The units of section 5 ran
  one by one by ``make pnr-unit-UNIT`` on the commits that the opening
  paragraphs name, and the units other than ``scw_txfrm`` and the
  processors were not run again with the layout settings of ``32d9383``,
  which changed only the settings of ``scw_txfrm``.
- The layout of the top level with the units as blocks. The units are laid
  out alone, and the paths between them are covered only by the port delays
  of section 3, whose boundary latency stands for a balanced chip tree that
  was not built.
- A fanout limit. Neither the libraries nor the constraints set one, so the
  fanout check of the report finds no pin to check.
- DRC and LVS outside the router (no sign-off deck for ASAP7 beyond the
  flow's), and IR drop figures, which the flow writes but the report check
  does not read.
- Timing of the macros from a view of their own at each corner. The macros
  have one Liberty view, which is read at WC and at BC.
- Parasitics of each corner. Extraction runs once, with the platform's one
  set of RC rules, and both corners are timed on the same parasitics.
