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

1 Flow
======

``make pnr`` takes every unit of the layout partition in turn and then the top
netlist. A failing unit does not stop the others, and the target fails if any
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

The report check fails on a missing report or section, a line that it cannot
parse, a negative setup or hold slack at either corner, a net with two or more
pins and no wire, or any entry of the router's DRC report. The slack of each
corner is that of the worst path which ``signoff_report.tcl`` writes for it
after extraction.

The files of the layout are listed below.

================================  ===============================================
File                              Contents
================================  ===============================================
``syn/pnr/config.mk``             Flow settings of every unit
``syn/pnr/scw_unit.sdc``          Clock and port constraints
``syn/pnr/reset_untimed.tcl``     Reset paths false before placement
``syn/pnr/reset_timed.tcl``       Reset paths timed again
``syn/pnr/macro_fence.tcl``       Macro fence inside the core
``syn/pnr/signoff_report.tcl``    Worst paths by corner, unrouted nets, limits
``syn/pnr/check_reports.py``      Pass or fail of one unit's reports
``syn/pnr/netlist/``              Shell and reset bench of the top netlist
================================  ===============================================

2 Settings
==========

The corners are WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C). The macros
have one Liberty view, which is read at both corners. The flow settings that
differ from the platform's defaults are listed below.

=========================  =================  =====================================
Variable                   Value              Reason
=========================  =================  =====================================
``CORNERS``                ``WC BC``          Slow and fast corner sign-off
``CORE_UTILIZATION``       40 %               Room for macros, hold buffers and
                                              repair
``CORE_ASPECT_RATIO``      1
``PLACE_DENSITY``          0.60
``PLACE_PINS_ARGS``        every track        ``scw_rxalign`` has 5,812 pins,
                                              more than every second track of its
                                              edge holds
``MACRO_PLACE_HALO``       2 um, 2 um         Matches the macro grid of the power
                                              network
``TNS_END_PERCENT``        100                Every failing end is repaired
``SETUP_SLACK_MARGIN``     0
``HOLD_SLACK_MARGIN``      20 ps              Repair works on global-route
                                              parasitics, and extraction after
                                              detailed routing was seen to take up
                                              to 4 ps more of hold slack at BC
``RTLMP_FENCE_*``          core less 10 um    Pins on every track need room to
                                              escape between the macros and the
                                              die edge
``GDS_ALLOW_EMPTY``        ``fake.*``         The macros have no GDS view
=========================  =================  =====================================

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

4 Partition
===========

The layout units are those of the reduced build's synthesis partition, less
the top level, read from one make variable (``PNR_UNITS``): ``scw_regs``,
``scw_rxalign``, ``scw_wctl``, ``scw_wmem``, ``scw_proc.0``, ``scw_proc.1``,
``scw_ohp``, ``scw_stat``, ``scw_txfrm`` and ``scw_enc``. The units below
were laid out while the window decoder was still one unit of 2.2 million
cells, before it was split into ``scw_wctl``, ``scw_wmem`` and the
processors. The decoder units have not been laid out (section 7).

The units, with the size of their netlists before layout
(``make pnr-synth-UNIT``) and after routing (``make pnr-flow-UNIT``), are
listed below. Routed cells are standard cells other than fill, including the
tap, clock tree and repair cells.

===============  =================================  ===========  ==========  ======  =========
Unit             Function                           Synthesized  Routed      Macros  Die (um2)
===============  =================================  ===========  ==========  ======  =========
``scw_regs``     APB4 registers, profile slots      37,918       58,205      0       14,444
``scw_rxalign``  Alignment hunt, descrambling       45,766       71,483      0       17,927
``scw_ohp``      Syndromes, vote, client blocks     39,843       65,349      23      20,999
``scw_stat``     Counters and histogram             4,321        7,545       0       1,782
``scw_txfrm``    Client FIFO, framer, line stage    19,872       not routed  20      20,991
``scw_enc``      Coupled encoder                    49,292       75,600      0       17,538
===============  =================================  ===========  ==========  ======  =========

5 Results
=========

The results of each unit are listed below. Each row was measured by
``make pnr-unit-UNIT``, which ``make pnr`` runs for every unit. The target of
every slack is 0 ps or more, and of the DRC and unrouted counts zero. Slacks
are in picoseconds.

===============  ========  =======  ========  =======  =====  ========  ==============
Unit             WC setup  WC hold  BC setup  BC hold  DRC    Unrouted  Equivalence
===============  ========  =======  ========  =======  =====  ========  ==============
``scw_regs``     70.73     67.70    277.56    4.46     0      0         proved
``scw_rxalign``  876.17    82.92    1,238.18  12.86    0      0         proved
``scw_ohp``      518.71    84.14    1,060.40  12.32    0      0         proved
``scw_stat``     176.08    75.74    869.57    18.92    0      0         proved
``scw_txfrm``    stopped   stopped  stopped   stopped  625    not run   not run
``scw_enc``      567.10    83.71    1,072.80  15.83    0      0         no answer
===============  ========  =======  ========  =======  =====  ========  ==============

The settings of section 2 were reached in three steps while the units ran, and
not every row was measured again after the last step. The settings of each
row are listed below.

===============  ======================  ============  ===================  =============
Unit             Pins                    Macro fence   Hold margin (ps)     Reset named in
                                                                            equivalence
===============  ======================  ============  ===================  =============
``scw_regs``     every second track      none          0                    no
``scw_rxalign``  every track             yes           20                   yes
``scw_ohp``      every track             yes           20                   yes
``scw_stat``     every track             none          20                   yes
``scw_txfrm``    every track             yes           0                    not run
``scw_enc``      every track             yes           20                   both tried
===============  ======================  ============  ===================  =============

``scw_regs``, ``scw_stat`` and ``scw_enc`` have no macros, so the fence does
not touch them. The row of ``scw_regs`` must be measured again with the
settings of section 2 before it counts for a release.

``scw_rxalign`` first stopped at a pin placement error, because its 5,812
pins did not fit on every second track of its die edge. Its second run, with
pins on every track and a hold margin of 0, missed hold at BC by 4.13 ps on a
register to register path (``current[1][31]`` to ``previous[1][31]``), which
the repair had met on global-route parasitics. The row above is its third
run, with the 20 ps hold margin.

``scw_txfrm`` did not close after two attempts, and its best figures are
listed below. Both runs were stopped in detailed routing, so no sign-off
report was written, and the slack is that of the flow's report after global
routing (WC, setup only).

=======  =================================  ===================  ==============
Run      Setting                            DRC, best and last   Setup after GR
=======  =================================  ===================  ==============
1        pins on every track, no fence      2,130 and 2,130      not read
2        macros fenced 10 um inside core    625 and 1,400        37.29 ps
=======  =================================  ===================  ==============

Most of the violations of run 1 were spacing faults on M4 at the right edge,
where two columns of ``fakeregfile_128x64`` macros stood 2 um from pins on
every track. With the fence, the faults moved to the macro edges inside the
core. The 128x64 macro has 212 pins on M4 at a pitch of 0.144 um down one
edge, with its M4 obstruction 0.1 um behind the pins, and the 2 um placement
halo leaves too little room to reach them all. ``scw_ohp``, whose macros are
all ``fakeregfile_32x46``, routes clean. The next step for ``scw_txfrm`` is a
wider halo on the pin side of its macros, which has not been tried.

``scw_enc`` routes and meets timing, but its equivalence is not proved. The
first check, without the reset, ended without an answer (exit 2) after 16
minutes, with 1,006 registers of the RTL for which it found no partner in the
netlist. The second, with the reset named, was stopped after 20 minutes of
search without an answer.

6 Top Netlist
=============

The whole reduced top is synthesized flat (``make pnr-netlist-synth``) with the
same libraries and constraints as the units. The results below were measured
on the design before the window decoder rework and have not been repeated on
the released RTL. The testbench runs it in place of
the RTL inside a shell of the same name and parameters, which refuses any
parameters other than those that the netlist was built with. The cell models
of the platform run without their specify blocks, and the register file
macros run from the project's own models. The results are listed below.

==========================  ==========================  ====================  ============================
Check                       Target                      Result                Measured by
==========================  ==========================  ====================  ============================
Top netlist                 one netlist of the top      2,384,511 cells       ``make pnr-netlist-synth``
                                                        (367,752 registers)
Test ``regs_basic_z40p3``   passes                      passes at cycle 6496  ``make pnr-netlist-test``
Reset from X                every control output known  known for 256 cycles  ``make pnr-netlist-reset``
==========================  ==========================  ====================  ============================

The test was taken from the top-level test list and runs with its seed and
watchdog there. It passes at the same cycle as the RTL. The synthesis of the
flat top peaked at 6.3 GB of memory, about the limit set for one synthesis
run of a reduced build, and the decoder's rework is expected to bring it
down.

The reset check starts every register of the netlist at X, holds ``rst_n`` low
for 16 cycles with the APB, client and line controls idle and every data input
at X, and then watches the control outputs (``pready``, ``pslverr``, ``irq``,
``s_axis_tready``, ``tx_valid``, ``m_axis_tvalid``, ``m_axis_tuser``) for 256
cycles. Any X or Z on any of them at any sample fails it.

7 Decoder Units
===============

The window decoder's units (``scw_wctl``, ``scw_wmem`` and ``scw_proc`` with
``PROC_INDEX`` 0 and 1) are not part of the results above. ``make pnr-units``
lists
``scw_regs scw_rxalign scw_wctl scw_wmem scw_proc.0 scw_proc.1 scw_ohp scw_stat
scw_txfrm scw_enc``, and each of them is synthesized with its index parameter
and laid out by the same rules.

One unit was tried in a scratch copy before the window memory rework was
merged: ``scw_wctl``, by ``make pnr-unit-scw_wctl``. Its figures are listed below, and
they are no result of the shipped design.

========================  ================================================
Figure                    ``scw_wctl`` (trial)
========================  ================================================
Synthesized cells         24,529
Routed cells, die         41,628, 10,972 um2
WC setup, WC hold         -24.07 ps, -1.16 ps
BC setup, BC hold         217.39 ps, -27.61 ps
DRC, unrouted             0, 0
Equivalence               proved, reset
========================  ================================================

The setup miss is a path from input to output through logic
(``arm.frame_idx[1]`` to ``entry.word[523]``), which the port delays leave
20 % of the period. It must be registered in ``scw_wctl``. The hold misses are
on the entry delay held in registers (``llr_q[8][880]`` to ``llr_q[9][880]``
at BC), where each stage feeds the next directly and hold repair reached its
buffer limit. The processor and window memory units were not tried.

8 Not Run
=========

The following were not run or did not pass:

- Layout of ``scw_wmem`` and ``scw_proc`` (section 7).
- A clean route of ``scw_txfrm`` (section 5).
- A proof of the routed ``scw_enc`` netlist (section 5).
- A run of ``scw_regs`` with the final settings (section 5).
- One ``make pnr`` from start to end. The figures come from the per-unit
  targets that it runs.
- A second top-level test on the netlist.
- The layout of the top level with the units as blocks. The units are
  laid out alone, and the paths between them are covered only by the port
  delays of section 3.
- DRC and LVS outside the router (no sign-off deck for ASAP7 beyond the
  flow's), and IR drop figures, which the flow writes but the report check
  does not read.
