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

Every result of this document comes from one run of ``make pnr`` on commit
``484eb4f``, started as ``make pnr PNR_JOBS=3``, so that three units ran side
by side and the two processors started first. The second attempts of
``scw_txfrm``, ``scw_wmem`` and ``scw_proc.1`` ran as ``make pnr-unit-UNIT``
with the settings of section 2, on commits ``5478e06``, ``305382e`` and
``f3b0a17``, which change only those settings. The second attempt of
``scw_proc.1`` and a third of ``scw_wmem`` ran on an otherwise quiet machine.
A third attempt of ``scw_proc.1`` and a fourth of ``scw_wmem`` ran in the
same way on commits ``2fa4130`` and ``6fca621``, which change only the
settings of section 2, side by side with 2 and 1 threads on a machine that
other jobs kept at a load average of about 20. The figures were taken 109
minutes into the run, before it had finished, and a unit without figures had
not finished that step by then (section 8). Figures of earlier runs appear
only as the reason for a setting (sections 2 and 7).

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
                       proof starts with two cycles of reset.
=====================  ==========================================================

The report check reads the sign-off report that ``signoff_report.tcl`` writes
after extraction. For each corner it holds the worst setup and hold path, and
the worst pin and every violating pin of the maximum slew, capacitance and
fanout limits. The check fails on any of the following:

- a missing report or section, or a line of a limit section that it cannot
  parse;
- a negative setup or hold slack at either corner;
- a slew, capacitance or fanout violation at either corner, or a corner
  where no slew or capacitance limit was checked;
- a net with two or more pins and no wire;
- any entry of the router's DRC report.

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
``syn/pnr/limit_repair.tcl``      Slew and load repair after global routing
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
``DONT_USE_CELLS``         platform's list, less   Inputs and register chains that each
                           the hold buffers, in    need a hold chain (section 7). HB4xp67
                           ``scw_wctl``,           gives 1.7 times the delay of a BUFx4
                           ``scw_wmem``,           of the same area at BC
                           ``scw_txfrm`` and the
                           processors
``POST_CTS_TCL``           ``hold_repair.tcl`` in  The clock tree step's own hold repair
                           ``scw_wctl``,           stops at its cell limit
                           ``scw_wmem`` and the
                           processors
``HOLD_BUFFER_PERCENT``    60 %, and 100 % in      Cell limit of that repair, as a share
                           ``scw_wmem``            of the unit's cells. ``scw_wmem``
                                                   needs some 280,000 hold cells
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
``LIMIT_WIRE_LENGTH``      60 um in ``scw_wmem``   Longest wire that the last slew
                                                   repair of ``limit_repair.tcl``
                                                   leaves. Edge nets of ``scw_proc.1``
                                                   came out of extraction at up to 2.6
                                                   times their global-route slew, and
                                                   the limit cost it setup (section 5)
``GDS_ALLOW_EMPTY``        ``fake.*``              The macros have no GDS view
=========================  ======================  ======================================

3 Constraints
=============

Every unit and the top are constrained by ``syn/pnr/scw_unit.sdc``. Its values
are those of the synthesis constraints of the top (``syn/scw.sdc``). The one
difference is that the ports are taken from the design (every input but the
clock, and every output) instead of being named, because the units have ports
of their own that the top's list does not hold. The values are listed below.

============================  ==================  =============================
Constraint                    Value               Ports
============================  ==================  =============================
Clock period                  2,604 ps            ``clk``
Clock uncertainty             50 ps               setup and hold
Input delay, maximum          1,041.6 ps (40 %)   every input but ``clk``
Input delay, minimum          50 ps               every input but ``clk``
Output delay, maximum         1,041.6 ps (40 %)   every output
Output delay, minimum         50 ps               every output
Driving cell                  ``BUFx4``           every input but ``clk``
Load                          2 fF                every output
============================  ==================  =============================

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
alike, so ``scw_proc.1`` stands for both. The units that finished their
layout, with the size of their netlists before layout and after routing, are
listed below. Routed cells are standard cells other than fill, including the
tap, clock tree and repair cells.

===============  ===============================  ===========  =======  ======  =========
Unit             Function                         Synthesized  Routed   Macros  Die (um2)
===============  ===============================  ===========  =======  ======  =========
``scw_regs``     APB4 registers, profile slots    41,401       67,516   0       15,709
``scw_rxalign``  Alignment hunt, descrambling     45,376       70,924   0       17,842
``scw_wctl``     Chain and window control         38,111       67,662   0       16,970
``scw_proc.0``   Check processor 0                265,958      365,400  28      92,432
``scw_proc.1``   Check processors 1 and 2         365,861      545,823  42      128,867
``scw_ohp``      Syndromes, vote, client blocks   46,588       75,744   23      23,306
``scw_stat``     Counters and histogram           4,321        7,549    0       1,782
``scw_txfrm``    Client FIFO, framer, line stage  24,140       47,855   36      29,398
``scw_enc``      Coupled encoder                  58,765       85,227   0       20,601
===============  ===============================  ===========  =======  ======  =========

``scw_wmem`` had not finished its layout when the figures were taken.

``scw_enc`` and ``scw_txfrm`` are synthesized with their registers kept under
the names of the RTL, because the equivalence check of their routed netlists
found no partner for some RTL registers and gave no answer when synthesis was
free to merge and recode them.

5 Results
=========

The results of each unit that finished its layout are listed below, as
``make pnr`` measured them (``make pnr-unit-UNIT`` for one unit). The target
of every slack is 0 ps or more, and of the DRC and unrouted counts zero.
Slacks are in picoseconds.

===============  ========  =======  ========  =======  ===  ========  ============
Unit             WC setup  WC hold  BC setup  BC hold  DRC  Unrouted  Equivalence
===============  ========  =======  ========  =======  ===  ========  ============
``scw_regs``     68.50     94.65    273.93    15.95    0    0         proved
``scw_rxalign``  918.92    81.50    1,254.56  14.94    0    0         proved
``scw_wctl``     54.15     78.09    268.39    9.03     0    0         proved
``scw_proc.0``   76.45     44.83    852.86    6.49     0    0         proved
``scw_proc.1``   46.45     58.72    865.35    2.00     0    0         proved
``scw_ohp``      363.98    79.39    430.36    9.59     0    0         proved
``scw_stat``     176.25    77.88    869.61    18.80    0    0         proved
``scw_txfrm``    23.00     21.49    283.32    12.47    0    0         proved
``scw_enc``      465.09    88.79    1,037.64  17.51    0    0         proved
===============  ========  =======  ========  =======  ===  ========  ============

The limit violations of each of these units after extraction are listed below,
against a target of zero for each. No pin has a fanout limit (section 3).

===============  =======  ======  =======  ======  ========
Unit             Slew WC  Cap WC  Slew BC  Cap BC  Fanout
===============  =======  ======  =======  ======  ========
``scw_regs``     0        0       0        0       no limit
``scw_rxalign``  0        0       0        0       no limit
``scw_wctl``     0        0       0        0       no limit
``scw_proc.0``   0        0       0        0       no limit
``scw_proc.1``   5        0       1        0       no limit
``scw_ohp``      0        0       0        0       no limit
``scw_stat``     0        0       0        0       no limit
``scw_txfrm``    0        0       0        0       no limit
``scw_enc``      0        0       0        0       no limit
===============  =======  ======  =======  ======  ========

One slack missed its target in a first attempt. The WC setup slack of
``scw_txfrm`` was -18.01 ps, from the ``from_enc.phase`` input to
``u_line.scrambled``, on a path of about 600 ps of logic and about 1,430 ps
of hold cells that the hold repairs inserted while the estimate of setup still
passed. Its second attempt kept 50 ps of setup slack in those repairs
(section 2) and closed, and the tables give that attempt.

``scw_proc.1`` missed WC setup in its first attempt, by 40.24 ps from the
``port.rd_post[1799]`` input through the lane select to
``u_perm.picked_q[4][24][4]``, on a path of about 370 ps of logic and about
1,900 ps of hold cells, with the clock reaching the register 455 ps after
the clock port. Four pins also missed the slew limit at WC. Its second
attempt kept 120 ps of setup slack in the hold repairs (section 2) and met
setup and hold at both corners, and the tables give that attempt. It still
misses the slew limit of 320 ps on five pins at WC, by up to 42.47 ps
(``hold90180/A``, a hold cell, and ``rebuffer64214/A`` by 41.63 ps), and on
the first of them at BC by 3.48 ps, so ``scw_proc.1`` does not close.

The five pins that miss are listed below. Each is the far end of a net with
one load, which runs 94 to 102 um along the top rows of the die, within 8 um
of its edge, from the lane select at the ``rd_post`` pins toward the read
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

The lengths are the distances between the placed cells, and the
global-route slews were taken from the second attempt's design after global
routing. The third attempt (commit ``2fa4130``) had the last slew repair
buffer every wire longer than 60 um (``LIMIT_WIRE_LENGTH``), so that the
hold cells that follow could only split nets further. That repair cut 19,906
wires with 23,546 buffers and took setup on global routes to -362.64 ps,
on a path into ``u_perm.picked_q``. The setup repair that followed removed 6,855
buffers and resized 30,823 cells, which took hold to -253.39 ps
(``u_perm.shift_q[16]``), and after 16,038 more hold cells it ended at
-208.62 ps of setup. The limit was taken off the processors again. The
attempt was routed, but its final report stopped when the disk was full, so
it has no sign-off figures. A limit confined to the rows
along the die edge, or registers ahead of the lane select, was not tried.

The thinnest margins are at BC hold and WC setup. The BC hold slack of
``scw_proc.0`` is 6.49 ps, from a register of ``u_cnp.form_signs`` to the
write data of a sign macro of ``u_new_signs``, that of ``scw_wctl`` 9.03 ps,
between two registers of its entry delay (``llr_q[0][497]`` to
``llr_q[1][497]``), and that of ``scw_ohp`` 9.59 ps, from ``u_asm.shifted`` to
the write data of a block macro. The WC setup slack of ``scw_txfrm`` is 23.00
ps, on the path that missed in its first attempt (to
``u_line.scrambled[87]``), that of ``scw_wctl`` 54.15 ps, from the
``arm.frame_idx`` input to the ``rxctl.claim`` output, that of ``scw_regs``
68.50 ps, from the ``rst`` input to the ``apb.pready`` output, and that of
``scw_proc.0`` 76.45 ps, from a ``port.rd_post`` input through the permutation
network to ``u_perm.picked_q``. The WC hold slack of ``scw_txfrm`` is 21.49
ps, from a macro of the client FIFO to ``u_fifo.queue``.

The compare points of each equivalence check that ended (outputs and macro
pins) and the registers of the two sides are listed below. The check leaves
registers free, so they need not pair one to one. The RTL side can hold more
registers, because synthesis removes those that are unread, constant or equal
to another.

===============  ==============  =============  =================
Unit             Compare points  RTL registers  Netlist registers
===============  ==============  =============  =================
``scw_regs``     2,576           9,878          9,793
``scw_rxalign``  977             10,718         10,289
``scw_wctl``     1,484           18,854         18,688
``scw_proc.0``   11,293          32,012         30,038
``scw_proc.1``   12,777          not counted    not counted
``scw_ohp``      3,474           7,470          7,224
``scw_stat``     576             1,088          1,088
``scw_txfrm``    5,387           5,037          5,030
``scw_enc``      171             5,705          5,595
===============  ==============  =============  =================

The check of ``scw_regs`` ended 311 s inside its budget of 3,600 s
(``PNR_EQ_WALL``), after 1,978 s of processor time, so on a busier machine it
can end with no answer, which fails the unit. The row flag copies of
``scw_cnp``, which carry keep, stay in the netlist of ``scw_proc.0`` and are
matched as free registers like every other.

Three units ran at a time, each with two threads, on a machine of 8 cores
that other jobs shared, with a load average between 11 and 43 during the run.
Each step got about a third of one core for its two threads, so every time
below is several times that of a machine of its own. The run times of each unit and the
peak memory of its largest process are listed below. The layout time is the
sum of the flow's steps, and the unit's time runs from the start of its
synthesis to the end of its equivalence check. The rows give the run of
``make pnr``, and the times of the second attempts are not listed.

===============  =========  ============  ============  ============  ============  ================
Unit             Synthesis  Layout        Equivalence   Unit          Layout peak   Equivalence peak
===============  =========  ============  ============  ============  ============  ================
``scw_regs``     84 s       12.7 min      3,289 s       71.6 min      0.9 GB        1.5 GB
``scw_rxalign``  23 s       5.3 min       150 s         9.3 min       0.9 GB        1.5 GB
``scw_wctl``     5 s        1.5 min       17 s          2.4 min       0.7 GB        0.8 GB
``scw_wmem``     61 s       not finished  not finished  not finished  not finished  not finished
``scw_proc.0``   503 s      65.7 min      238 s         80.9 min      4.8 GB        3.6 GB
``scw_proc.1``   679 s      92.6 min      not finished  not finished  7.2 GB        not finished
``scw_ohp``      9 s        5.1 min       58 s          7.2 min       1.0 GB        1.0 GB
``scw_stat``     1 s        0.9 min       5 s           1.9 min       0.4 GB        0.2 GB
``scw_txfrm``    9 s        3.7 min       45 s          5.4 min       0.9 GB        0.7 GB
``scw_enc``      17 s       7.4 min       81 s          10.3 min      1.1 GB        1.0 GB
===============  =========  ============  ============  ============  ============  ================

6 Top Netlist
=============

The whole reduced top is synthesized flat (``make pnr-netlist-synth``), with
the same libraries and constraints as the units. The testbench runs it in
place of the RTL inside a shell of the same name and parameters, which
refuses any parameters other than those that the netlist was built with. The
cell models of the platform run without their specify blocks, and the register
file macros run from the project's own models. The results are listed below.

A check marked not finished had not ended when the figures were taken
(section 8).

=========================  ==========================  ====================  ==========================
Check                      Target                      Result                Measured by
=========================  ==========================  ====================  ==========================
Top netlist                one netlist of the top      1,462,348 cells       ``make pnr-netlist-synth``
                                                       (255,138 registers,
                                                       163 macros)
Test ``regs_basic_z40p3``  passes                      passes at cycle 8440  ``make pnr-netlist-test``
Test ``e2e_awgn_z40p3``    passes                      passes at cycle 3827  ``make pnr-netlist-test``
Reset from X               every control output known  known for 256 cycles  ``make pnr-netlist-reset``
=========================  ==========================  ====================  ==========================

The tests are named by ``PNR_NETLIST_TESTS`` and taken from the top-level test
list, with their seed and watchdog there, and each must be a test of the
reduced build (``z40p3``). ``regs_basic_z40p3`` works the registers over APB
and carries no client traffic. ``e2e_awgn_z40p3`` sends rate 5/6 client
traffic through the transmitter, the model's AWGN channel at 6.0 dB and the
receiver, with the decoder at 3 iterations.

The reset check starts every register of the netlist at X, holds ``rst_n`` low
for 16 cycles with the APB, client and line controls idle and every data input
at X, and then watches the control outputs (``pready``, ``pslverr``, ``irq``,
``s_axis_tready``, ``tx_valid``, ``m_axis_tvalid``, ``m_axis_tuser``) for 256
cycles. Any X or Z on any of them at any sample fails it.

The synthesis of the top took 508 s with a peak of 3.3 GB.

7 Hold Chains and Limits
========================

The minimum input delay is 50 ps, and the clock tree of a unit reaches its
registers some hundreds of picoseconds after the clock port, so nearly every
path from an input port needs a chain of hold cells at BC. The entry delay of
``scw_wctl`` and the posterior conveyor of ``scw_wmem`` are chains of
registers that feed each other directly and need them too. The hold cells
that each repair inserted are listed below. Besides the ends that miss hold,
each repair pads ends that meet it narrowly. Units without the hook after the
clock tree show no figure in its column, and units that had not finished
their layout are left out.

===============  ==========  ==========  ==============  ============
Unit             Clock tree  Hook after  Global routing  Limit repair
===============  ==========  ==========  ==============  ============
``scw_regs``     9,838                   8,335           142
``scw_rxalign``  10,343                  8,620           191
``scw_wctl``     8,663       14,132      975             576
``scw_proc.0``   33,959      0           7,981           1,842
``scw_proc.1``   82,503      8,711       5,788           1,155
``scw_ohp``      11,680                  4,868           783
``scw_stat``     1,079                   1,065           4
``scw_txfrm``    6,971                   3,628           2,046
``scw_enc``      13,728                  2,848           0
===============  ==========  ==========  ==============  ============

In this run the hook after the clock tree inserted 14,132 cells in
``scw_wctl`` and none in ``scw_proc.0``. In ``scw_proc.1`` the clock tree
step's own repair inserted 82,503 cells and left 14 ends below the hold
margin, and the hook inserted 8,711 more.

The hook after the clock tree (``hold_repair.tcl``) is needed where the clock
tree step's own repair stops at its limit of inserted cells, which it did in
``scw_wctl`` (12,858 failing ends) and ``scw_wmem`` (90,469). In a first
attempt with plain buffers, the repair after the clock tree of ``scw_proc.0``
had inserted 53,554 cells and stood at -118 ps of hold slack, with pass after
pass undone because the rows at its input pins were full and each cell that
made way cost setup. That attempt was stopped there. With the platform's hold
buffers, the lower density and the setup margin of ``scw_proc.1``, the step's
own repair met hold with 28,298 cells. Settings of the clock tree (cluster
size and diameter, buffer distance and buffer list) were tried on a placement
of ``scw_proc.1``, and none shortened the latency that the hold chains make
up for, so the flow's defaults stay.

The third attempt of ``scw_wmem`` stopped in the hook after the clock tree.
Its tree drives 98,104 sinks through 12 levels, with a latency of 340.4 to
641.6 ps at WC. The step's own repair found 97,949 of those ends below the
hold margin, with misses that added up to 7,446,341 ps, and inserted 47,989
cells. The hook then inserted 209,381 cells, its limit of 60 % of the unit's
cells, and stopped with 508,236 ps still missing and a worst slack of -522.93
ps. At the hook's average of about 20 ps a cell, the unit needs some 280,000
hold cells in all. The ends fall in two kinds, listed below with the worst
path of each before repair.

==================  ==============  ============================================
Ends                Worst slack     Cause of the hold need
==================  ==============  ============================================
Posterior conveyor  -50.43 ps, BC   Each stage feeds the next through one
(most of the                        inverter. Clock to output and inverter give
98,092 registers)                   42 ps at BC, against 50 ps of uncertainty,
                                    13 ps of hold time and the 20 ps margin, so
                                    every stage needs hold cells even with no
                                    skew. Neighbours on different leaves add
                                    skew (37 ps from ``cell_q[12][987]`` to
                                    ``cell_q[13][987]`` of segment 1).
Input paths         -613.80 ps, WC  The minimum input delay of 50 ps is taken
(16,848 bits)                       at the clock port, and the tree reaches the
                                    registers up to 642 ps later at WC, so an
                                    input that reaches a register directly
                                    needs about 580 ps of hold cells
                                    (``entry.word[904]`` to ``cell_q[1][904]``
                                    of segment 0).
==================  ==============  ============================================

Both needs are real under the constraints of section 3, and neither comes
from a fault of the clock tree. The input need is a property of the port
delays against a propagated tree, because the registers of a neighbouring
unit would be clocked as late as these. The die adds to it, because the pin
count sets its edge at 412 um (24 % utilization), which the tree of 98,104
sinks has to span. The constraints stay as they are, so the hook of the fourth
attempt has a limit of 100 %, the most that the repair accepts, and the
density of its placement is 0.35, because the hook reported 2,367 fixes whose
rows were full. A first start of that attempt with 120 % was refused by the
repair when the hook began, and the attempt was started again.

In the fourth attempt the sparser placement lengthened the tree to 381.8 to
678.3 ps at WC. The step's own repair inserted 54,639 cells, and the hook
inserted 227,223 and ended below its limit, with 137,810.56 ps still missing
and a worst slack of -536.16 ps. It reported 88,313 fixes whose rows were
full, and 2,745 ends whose hold cells would take setup slack that no repair
won back, so it left them short. The worst ends of both attempts
(``cell_q[10][175]`` of segment 2 here, ``cell_q[16][1055]`` of segment 1 in
the third) are write-back cells. Each adds ``wb_delta``, gated by
``wb_valid``, to the conveyor word through a saturating adder. The short
and the long paths from those inputs (50 ps and 1,041.6 ps of input delay)
share the adder, and the worst setup path of the unit (``wb_valid[1]`` to
``cell_q[10][726]`` of segment 2, 49.74 ps after the clock tree) ends at the
same kind of cell. A hold cell there pays for hold with setup, so no setting
of the layout is expected to close these ends. Registering the write-back
inputs ahead of the adder would part the two paths, which was not tried. How
many of the 2,745 ends are write-back cells was not counted.

The attempt went on to global routing, whose repairs padded most of those
ends. After the hold repair of ``limit_repair.tcl`` 65 ends still missed
hold, by up to 150.78 ps and by 715.21 ps in all, and the repair reported
that they lacked the setup slack for more cells. The worst of them is again
a write-back cell (``cell_q[16][308]`` of segment 1). These figures are on
global-route parasitics. The attempt was routed, but its final report
stopped when the disk was full, so it has no sign-off figures.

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

In this run the slew repair of the step found 1,252 pins within its margin in
``scw_proc.1``, 922 in the second attempt of ``scw_txfrm``, 727 in
``scw_proc.0`` and at most 52 in each other unit that finished, and none within the capacitance margin. The
hold cells that the step inserted afterwards are in the last column of the
table above.

8 Not Run
=========

The following were not run or are not covered:

- A finished layout of ``scw_wmem`` on the memory-3 RTL. Its first attempt
  stopped at pin placement, because its 32,799 pins did not fit the 26,796
  places on the edge of a 40 % die. The second attempt, at 24 % (section 2),
  placed its pins in 34,532 places and was in global placement when the
  figures were taken. The third stopped in the hold repair after the clock
  tree at its cell limit, and the fourth, with a higher limit and a sparser
  placement, left 2,745 ends short of hold there. After global routing 65
  ends, the worst a write-back cell, still missed hold by up to 150.78 ps
  (section 7). The attempt was routed, and its final report stopped when
  the disk was full.
- A closed layout of ``scw_proc.1``. Its second attempt misses the slew
  limit, and its third lost WC setup on global routes to the wire-length
  limit that was meant to remove that miss (section 5).
- The layout of the top level with the units as blocks. The units are laid
  out alone, and the paths between them are covered only by the port delays
  of section 3.
- A fanout limit. Neither the libraries nor the constraints set one, so the
  fanout check of the report finds no pin to check.
- DRC and LVS outside the router (no sign-off deck for ASAP7 beyond the
  flow's), and IR drop figures, which the flow writes but the report check
  does not read.
- Timing of the macros from a view of their own at each corner. The macros
  have one Liberty view, which is read at WC and at BC.
- Parasitics of each corner. Extraction runs once, with the platform's one
  set of RC rules, and both corners are timed on the same parasitics.
