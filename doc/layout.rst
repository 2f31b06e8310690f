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
clock gates (``scw_clkgate``, an ``ICGx1_ASAP7_75t_R`` cell each), and the
layout checks the enables of those gates at both corners.

The figures of this document come from one run of ``make pnr PNR_JOBS=2
PNR_CORES=2`` on commit ``29a0a01``, whose RTL, constraints and layout
settings are those of ``858bbcb``. Every unit met every target, the top
netlist passed both tests and the reset check, and the target passed. The run
took 2,174 s of wall time while other jobs kept the machine at a load average
of 6 to 17, and its jobs together held at most 8.9 GB of memory.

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

Once the flow of a unit has finished, the databases that its stages wrote are
deleted and only the final layout is kept, because whole runs beside other
work filled the disk. In the run of section 5 they came to 25.0 GB, and the
run left 10.8 GB in the build folder. A failed flow keeps them, and
``PNR_KEEP_STAGES=1`` keeps them always.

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
have one Liberty view, which is read at both corners. The flow settings of
``syn/pnr/config.mk`` that shape the layout are listed below. The hooks of
the reset exception are described in section 3, and that of the sign-off
report in section 1.

=========================  ======================  ======================================
Variable                   Value                   Reason
=========================  ======================  ======================================
``CORNERS``                ``WC BC``               Slow and fast corner sign-off
``CORE_UTILIZATION``       40 %, and 24 % in       Room for macros, hold cells and repair.
                           ``scw_wmem``            The 32,799 pins of ``scw_wmem`` need a
                                                   die edge of 1,574 um or more
``CORE_ASPECT_RATIO``      1
``CORE_MARGIN``            2 um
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
``SETUP_SLACK_MARGIN``     0, 50 ps in             Hold cells are placed only where this
                           ``scw_wmem``,           much setup slack stays for the routes.
                           ``scw_txfrm`` and       The input paths of ``scw_proc.1`` also
                           ``scw_proc.0``, and     carry its four-to-one lane select,
                           120 ps in               and with 50 ps one of them missed WC
                           ``scw_proc.1``          setup by 40.24 ps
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
                           ``scw_stat``            needed some 280,000 hold cells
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
``PORT_HOLD_UNCERTAINTY``  60 ps in the            Hold uncertainty from ``clk`` to
                           processors and          ``clk_boundary`` in the hold repairs
                           ``scw_txfrm``           of the hooks, taken back after each.
                                                   Extraction took up to 35 ps of hold
                                                   slack from the processors' output
                                                   paths, and 6.50 ps past zero from the
                                                   framer's (section 5.2)
``GDS_ALLOW_EMPTY``        ``fake.*``              The macros have no GDS view
=========================  ======================  ======================================

3 Constraints
=============

Every unit and the top are constrained by ``syn/pnr/scw_unit.sdc``. Its
period, setup uncertainty, port delays, driving cell and load are those of
the synthesis constraints (``syn/scw.sdc``), and like them it takes the
ports from the design, every input but the clock and every output. It
differs from them in three ways. The port delays are timed from a virtual
clock (``clk_boundary``) that carries a source latency of 400 ps, and
``clk`` carries the same latency as an ideal latency until the clock tree is
built. The hold uncertainty is 20 ps, apart from the setup uncertainty of
50 ps. The values are listed below.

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
trees differ by unit and the BC tree has about 0.6 times the latency of the
WC tree. A value below a unit's register latency asks for hold cells on its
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
with hold cells (section 7).

A first form of these constraints took 40 ps, the smallest register latency
of the smallest unit, so that no register of any unit would be clocked
before the boundary. That keeps every input hold check stricter than the
chip would make it, but it left close to 600 ps of hold cells on every
input of ``scw_wmem`` at WC, whose registers were clocked 655 to 683 ps
after the clock port in that layout, and those chains cost it 49.16 ps of
WC setup.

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
cells.

===============  ===============================  ===========  =======  ======  =========
Unit             Function                         Synthesized  Routed   Macros  Die (um2)
===============  ===============================  ===========  =======  ======  =========
``scw_regs``     APB4 registers, profile slots    41,500       69,130   0       15,812
``scw_rxalign``  Alignment hunt, descrambling     45,631       63,668   0       17,872
``scw_wctl``     Chain and window control         38,131       66,449   0       16,979
``scw_wmem``     Window memory                    249,218      424,017  6       173,019
``scw_proc.0``   Check processor 0                261,069      348,042  28      92,066
``scw_proc.1``   Check processors 1 and 2         359,994      484,472  42      127,947
``scw_ohp``      Syndromes, vote, client blocks   46,585       60,953   23      23,315
``scw_stat``     Counters and histogram           4,569        8,748    0       1,876
``scw_txfrm``    Client FIFO, framer, line stage  24,188       37,513   36      29,401
``scw_enc``      Coupled encoder                  58,761       71,034   0       20,596
===============  ===============================  ===========  =======  ======  =========

``scw_enc`` and ``scw_txfrm`` are synthesized with their registers kept under
the names of the RTL, because the equivalence check of their routed netlists
found no partner for some RTL registers and gave no answer when synthesis was
free to merge and recode them.

5 Results
=========

5.1 Timing and Routing
----------------------

The results of each unit are listed below. The target of every slack is
0 ps or more, and of the DRC and unrouted counts zero. Slacks are in
picoseconds.

===============  ========  =======  ========  =======  ===  ========  ===========
Unit             WC setup  WC hold  BC setup  BC hold  DRC  Unrouted  Equivalence
===============  ========  =======  ========  =======  ===  ========  ===========
``scw_regs``     363.45    57.18    415.37    14.48    0    0         proved
``scw_rxalign``  1,053.17  58.00    1,144.65  8.59     0    0         proved
``scw_wctl``     23.01     42.88    256.97    4.97     0    0         proved
``scw_wmem``     228.41    31.91    710.55    1.89     0    0         proved
``scw_proc.0``   411.10    33.33    788.84    7.86     0    0         proved
``scw_proc.1``   300.80    11.07    727.05    2.62     0    0         proved
``scw_ohp``      29.56     55.21    268.01    9.34     0    0         proved
``scw_stat``     144.09    67.28    649.01    12.15    0    0         proved
``scw_txfrm``    83.82     55.80    284.59    14.68    0    0         proved
``scw_enc``      1,013.93  65.32    1,067.57  0.68     0    0         proved
===============  ========  =======  ========  =======  ===  ========  ===========

After extraction no unit has a slew or capacitance violation at either
corner, and no pin has a fanout limit (section 3). The counts are listed
below against a target of zero for each.

===============  =======  ======  =======  ======  ========
Unit             Slew WC  Cap WC  Slew BC  Cap BC  Fanout
===============  =======  ======  =======  ======  ========
every unit       0        0       0        0       no limit
===============  =======  ======  =======  ======  ========

Every unit meets every target. The thinnest margins are at BC hold on output
ports. In ``scw_enc`` the path from ``out_data[94]`` to the ``out.data[94]``
output keeps 0.68 ps, in ``scw_wmem`` the path from ``cell_q[17][55]`` of
segment 2 to ``rd_post[2615]`` keeps 1.89 ps, and in ``scw_wctl`` the path
from ``word_q[176]`` to ``entry.word[176]`` keeps 4.97 ps. The worst WC setup
paths of ``scw_wctl`` (23.01 ps) and ``scw_ohp`` (29.56 ps) run from an input
port straight to an output port (``arm.frame_idx[1]`` to ``rxctl.claim[1]``,
and ``arm.clear`` to ``rxctl.arm_pending[1]``). The worst BC hold path of
``scw_proc.0`` runs from ``u_ctl.tag_desc[48]`` to ``u_ctl.tag_desc[63]`` and
that of ``scw_proc.1`` from ``msg_lanes[56]`` to ``delta_lanes[56]``, two
banks behind different gates.

5.2 Framer
----------

The registers of ``scw_txfrm`` are clocked about 204 ps after the clock port
at BC, so the hold check of each output asks for some 370 ps of path (400 ps
of boundary latency and 20 ps of uncertainty, less 50 ps of minimum output
delay). Hold repair on global routes pads these paths with hold cells, and
extraction after detailed routing takes part of their margin, because a
change of the tree's delay moves the launch of a path to a port but not the
boundary clock that captures it. With the settings of the other small units
the path from ``u_fifo.stored[5]`` to the ``ev.tx_block`` output missed BC
hold by 6.50 ps after extraction.

The framer therefore takes the setting of the processors. Its last hold
repair, after global routing, sees 60 ps of hold uncertainty from ``clk`` to
``clk_boundary`` (``PORT_HOLD_UNCERTAINTY``), which is taken back after the
repair, so sign-off times the 20 ps of the constraints. That repair inserts
1,657 hold cells (section 7). The worst BC hold path then lies between the
gearbox registers (``u_gear.g0_frame[0]`` to ``u_gear.g1_frame[0]``), with
14.68 ps, and the worst output path at BC, to ``tx_data[1]``, keeps
33.36 ps.

5.3 Clock Gates
---------------

Clock tree synthesis traces ``clk`` through every gate and builds a tree of
its own below each gate output. Every gated register is clocked by ``clk``,
no gate output carries another clock, and the enable and test enable pins of
every gate are clock gating check ends at both corners. Each gate kept its
cell (``ICGx1``) from synthesis to the routed netlist, and the equivalence
check paired the gates of the netlist with those of the RTL. No unit holds a
latch. The clock gating checks are listed below, in picoseconds, against a
target of 0 ps or more.

===============  =====  ========  =======  ========  =======  =======
Unit             Gates  WC setup  WC hold  BC setup  BC hold  Latches
===============  =====  ========  =======  ========  =======  =======
``scw_proc.0``   10     620.41    484.89   902.88    239.09   0
``scw_proc.1``   11     448.61    539.41   833.97    261.27   0
===============  =====  ========  =======  ========  =======  =======

The enables start at flip-flops of the ungated control and their paths are
short, so the gating checks are far from their limits.

5.4 Equivalence
---------------

The compare points of each equivalence check (outputs and macro pins), the
registers of the two sides, and the wall time and peak memory of each check
are listed below. The check leaves registers free, so they need not pair one
to one, and the RTL side can hold more registers, because synthesis removes
those that are unread, constant or equal to another. Every check ended with
exit 0 within its budget of 3,600 s (``PNR_EQ_WALL``).

===============  ==============  =============  =================  =========  ======
Unit             Compare points  RTL registers  Netlist registers  Wall time  Peak
===============  ==============  =============  =================  =========  ======
``scw_regs``     2,578           9,878          9,795              128 s      1.7 GB
``scw_rxalign``  977             10,718         10,289             70 s       1.6 GB
``scw_wctl``     1,487           18,863         18,695             7 s        0.9 GB
``scw_wmem``     16,830          98,200         98,151             136 s      3.8 GB
``scw_proc.0``   11,323          32,038         29,983             95 s       3.5 GB
``scw_proc.1``   12,810          37,804         37,669             231 s      4.9 GB
``scw_ohp``      3,476           7,475          7,227              16 s       1.0 GB
``scw_stat``     608             1,152          1,152              1 s        0.2 GB
``scw_txfrm``    5,387           5,037          5,030              7 s        0.7 GB
``scw_enc``      171             5,705          5,595              15 s       0.9 GB
===============  ==============  =============  =================  =========  ======

5.5 Run Times
-------------

The run times of each unit and the peak memory of its largest layout step are
listed below. The layout time is the sum of the flow's steps, and the unit's
time runs from the start of its synthesis to the end of its equivalence
check. Two units ran side by side with two threads each, ``scw_proc.1`` and
``scw_wmem`` first, then ``scw_proc.0`` and the smaller units, and the top
netlist last. The run's jobs together held at most 8.9 GB, while
``scw_proc.1`` ran beside ``scw_proc.0``.

===============  =========  ========  ========  ===========
Unit             Synthesis  Layout    Unit      Layout peak
===============  =========  ========  ========  ===========
``scw_regs``     8 s        2.4 min   5.2 min   1.0 GB
``scw_rxalign``  11 s       1.9 min   3.8 min   0.9 GB
``scw_wctl``     3 s        0.7 min   1.3 min   0.7 GB
``scw_wmem``     23 s       9.6 min   13.2 min  4.1 GB
``scw_proc.0``   63 s       10.6 min  14.0 min  4.9 GB
``scw_proc.1``   74 s       19.1 min  25.0 min  6.8 GB
``scw_ohp``      4 s        1.0 min   1.7 min   1.0 GB
``scw_stat``     under 1 s  0.2 min   0.5 min   0.4 GB
``scw_txfrm``    2 s        0.8 min   1.3 min   0.8 GB
``scw_enc``      4 s        1.3 min   1.9 min   1.0 GB
===============  =========  ========  ========  ===========

6 Top Netlist
=============

The whole reduced top is synthesized flat (``make pnr-netlist-synth``), with
the same libraries and constraints as the units. The testbench runs the
netlist in place of the RTL inside a shell of the same name and parameters
(``syn/pnr/netlist/scw_top_shell.sv``), which refuses any parameters other
than those that the netlist was built with. The cell models of the platform
run without their specify blocks, the platform's model of the clock gate
cell runs in place of the project's, and the register file macros run from
the project's own models. The results of the run of section 5 are listed
below.

=========================  ==========================  ====================  ==========================
Check                      Target                      Result                Measured by
=========================  ==========================  ====================  ==========================
Top netlist                one netlist of the top      1,445,879 cells       ``make pnr``
                                                       (255,061 registers,
                                                       163 macros, 31 clock
                                                       gates, no latch)
Test ``regs_basic_z40p3``  passes                      passes at cycle 8606  ``make pnr``
Test ``e2e_awgn_z40p3``    passes                      passes at cycle       ``make pnr``
                                                       2609, no error
Reset from X               every control output known  known for 256 cycles  ``make pnr``
=========================  ==========================  ====================  ==========================

The tests are named by ``PNR_NETLIST_TESTS`` and taken from the top-level
test list, with their seed and watchdog there, and each must be a test of
the reduced build (``z40p3``). ``regs_basic_z40p3`` works the registers over
APB and carries no client traffic.

``e2e_awgn_z40p3`` (seed 82, watchdog 20,000 cycles) sends rate 5/6 client
traffic of 12 frames through the transmitter, the model's AWGN channel at
6.0 dB and the receiver, with the decoder at 3 iterations. Every delivered
block must equal the model's, ``m_axis_tvalid`` must be known in every
cycle, and the ``STATUS`` reads must match the model. On the netlist 76 of
the 91 blocks sent were delivered, each equal to the model's, none was lost
after the first delivery, and the 18 counter snapshot words and every
``STATUS`` read matched the model. The testbench drives ``scan_en`` low, so
every clock gate of the netlist follows its enable.

By the estimate of the synthesis the flat top meets the clock with 16 ps, on
the path from ``rst_n`` to ``tx_valid`` (section 8).

The reset check starts every register of the netlist at X, holds ``rst_n``
low for 16 cycles with the APB, client and line controls idle, ``scan_en``
low and every data input at X, and then watches the control outputs
(``pready``, ``pslverr``, ``irq``, ``s_axis_tready``, ``tx_valid``,
``m_axis_tvalid``, ``m_axis_tuser``) for 256 cycles. Any X or Z on any of
them at any sample fails it.

The synthesis of the top took 117 s with two threads and 3.4 GB of memory,
the two tests about 18 s and 17 s with their compilation, and the reset check
about 4 s.

7 Hold Chains and Limits
========================

The entry delay of ``scw_wctl`` and the posterior conveyor of ``scw_wmem``
are chains of registers that feed each other directly and need hold cells.
Under the present constraints the outputs of the units with shallow trees
need hold chains as well, because the boundary latency of 400 ps lies above
their register latencies (section 3). The hold cells that each repair
inserted in the run of section 5 are listed below. Besides the ends that
miss hold, each repair pads ends that meet it narrowly. Units without the
hook after the clock tree show no figure in its column.

===============  ==========  ==========  ==============  ============
Unit             Clock tree  Hook after  Global routing  Limit repair
===============  ==========  ==========  ==============  ============
``scw_regs``     9,752                   10,287          305
``scw_rxalign``  10,433                  728             294
``scw_wctl``     8,714       13,619      461             82
``scw_wmem``     60,048      53,137      6,502           4,080
``scw_proc.0``   17,943      9,832       4,922           2,816
``scw_proc.1``   21,186      9,663       7,505           4,263
``scw_ohp``      2,705                   213             40
``scw_stat``     1,132       1,730       131             78
``scw_txfrm``    1,197                   1,057           1,657
``scw_enc``      1,616                   584             93
===============  ==========  ==========  ==============  ============

The hook after the clock tree found about 7,650 ends of each processor short
of hold, most of them ``next.rows`` outputs under the wider hold uncertainty
of the output paths, which the clock tree step's own repair does not see.
The clock tree step's own repair of ``scw_wmem`` stopped at its cell limit,
and the hook (``hold_repair.tcl``) met the hold margin after it.

The tree of ``scw_wmem`` drives some 98,000 sinks through 7 to 12 levels.
Each stage of its conveyor feeds the next through one inverter, with 42 ps of
clock to output and inverter at BC against 20 ps of uncertainty, 13 ps of
hold time and the 20 ps margin, so a stage needs about 11 ps of hold cells,
and more where the two registers sit on different leaves of the tree.

The hold cells of the repair after global routing get no slew repair of their
own. In ``scw_wmem`` some of them drive one write data bit of a column of two
channel sign macros (``u_chan_ram``), and with the flow's steps alone
extraction put 78 of them up to 30.76 ps above the 320 ps slew limit.
``limit_repair.tcl`` therefore repairs slew and capacitance once more after
that repair, with a slew margin of 40 %, and then repairs hold again without
the platform's hold buffers, which it had put back as the last cell before
46 macro pins. The last column of the table above gives the hold cells of
that final repair.

8 Findings for the RTL
======================

Every unit meets every target in the run of section 5. The following are
left for the RTL, and none was changed here:

- The valid and ready outputs of ``scw_top`` are gated by the reset through
  logic alone, so paths run from the ``rst_n`` input and from ``cfg.rx_rst``
  of ``scw_regs`` straight to ``m_axis_tvalid``, ``s_axis_tready`` and
  ``tx_valid``. With the units as black boxes they meet the clock only when
  the top is synthesized at the highest effort, with 4.9 ps by the synthesis
  estimate (Synthesis Results, section 4). The flat top of section 6 meets
  it with 16 ps, from ``rst_n`` to ``tx_valid``. A register after the reset
  gate would end them inside the top.
- The thinnest hold margins are on output ports of ``scw_enc``
  (``out.data``, 0.68 ps) and ``scw_wmem`` (``rd_post``, 1.89 ps) at BC.
  Both meet their targets.

9 Not Run
=========

The following were not run or are not covered:

- The register latencies of section 3 in this run. They come from the
  layouts named in their table.
- The gated processors with the gates forced open (``scan_en`` or the debug
  bit) in any netlist run. The timing of ``scan_en`` to the gates is in the
  clock gating checks of section 5.3.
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
