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
``syn/pnr/hold_repair.tcl``       Hold repair after the clock tree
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
``PLACE_DENSITY``          0.60, and 0.45 in  Room beside the hold chains on the
                           ``scw_wmem`` and   inputs of these units (section 7)
                           ``scw_proc.1``
``PLACE_PINS_ARGS``        every track        ``scw_rxalign`` has 5,812 pins,
                                              more than every second track of its
                                              edge holds
``MACRO_PLACE_HALO``       2 um, 2 um         Matches the macro grid of the power
                                              network
``TNS_END_PERCENT``        100                Every failing end is repaired
``SETUP_SLACK_MARGIN``     0, and 50 ps in    Hold cells of these units are
                           ``scw_wmem`` and   placed only where 50 ps of setup
                           ``scw_proc.1``     slack stays for the routes
``HOLD_SLACK_MARGIN``      20 ps, 10 ps in    Repair works on global-route
                           ``scw_wctl`` and   parasitics, and extraction after
                           ``scw_proc.1``     detailed routing was seen to take up
                                              to 4 ps more of hold slack at BC,
                                              and at least 12 ps in ``scw_wmem``
``DONT_USE_CELLS``         platform's list,   Register chains and input bits that
                           less the hold      each need a hold chain of their own.
                           buffers, in        HB4xp67 gives 1.7 times the delay of
                           ``scw_wctl``,      a BUFx4 of the same area at BC
                           ``scw_wmem`` and
                           ``scw_proc.1``
``POST_CTS_TCL``           hook in            ``hold_repair.tcl`` repairs hold
                           ``scw_wctl``,      again after the clock tree step's own
                           ``scw_wmem`` and   repair stops at its cell limit
                           ``scw_proc.1``
``HOLD_BUFFER_PERCENT``    60 %               Cell limit of that repair, as a
                                              share of the unit's cells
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
``scw_ohp``, ``scw_stat``, ``scw_txfrm`` and ``scw_enc``. ``scw_regs`` and
``scw_ohp`` were laid out on the RTL of commit ``ac5f7d6``, which holds their
last changes: the slot claim timing and the lane tables without the edge index
in ``scw_regs``, and the judging of exit slots and the marking of termination
blocks in ``scw_ohp``. ``scw_txfrm`` was laid out on its latest RTL, in which
every memory deeper than 64 words is built of 64-word macros and the gearbox
tables are read within their range, from a synthesis that keeps its registers
as the RTL names them (section 5.1). ``scw_rxalign`` and ``scw_stat`` were
laid out while the window decoder was still one unit of 2.2 million cells,
before it was split into ``scw_wctl``, ``scw_wmem`` and the processors. Their
RTL files are the same in commit ``ac5f7d6`` as in their runs, but the common
package has since gained the types of the check processors. ``scw_enc`` was
laid out on its latest RTL, whose reads stay within their arrays, from a
synthesis that keeps its registers as the RTL names them (section 5). The
decoder units are covered in section 7.

The units, with the size of their netlists before layout
(``make pnr-synth-UNIT``) and after routing (``make pnr-flow-UNIT``), are
listed below. Routed cells are standard cells other than fill, including the
tap, clock tree and repair cells.

===============  =================================  ===========  ==========  ======  =========
Unit             Function                           Synthesized  Routed      Macros  Die (um2)
===============  =================================  ===========  ==========  ======  =========
``scw_regs``     APB4 registers, profile slots      33,152       55,616      0       12,713
``scw_rxalign``  Alignment hunt, descrambling       45,766       71,483      0       17,927
``scw_ohp``      Syndromes, vote, client blocks     39,890       65,819      23      21,087
``scw_stat``     Counters and histogram             4,321        7,545       0       1,782
``scw_txfrm``    Client FIFO, framer, line stage    24,106       46,815      36      29,384
``scw_enc``      Coupled encoder                    48,805       74,141      0       17,359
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
``scw_regs``     126.91    98.92    308.53    16.64    0      0         proved
``scw_rxalign``  876.17    82.92    1,238.18  12.86    0      0         proved
``scw_ohp``      79.19     89.21    285.45    13.93    0      0         proved
``scw_stat``     176.08    75.74    869.57    18.92    0      0         proved
``scw_txfrm``    90.28     23.55    306.85    16.45    0      0         proved
``scw_enc``      566.93    88.42    1,087.18  16.02    0      0         proved
===============  ========  =======  ========  =======  =====  ========  ==============

The settings of section 2 were reached in three steps while the units ran.
Every row was measured with them. ``scw_txfrm`` also lets the platform's hold
buffers through, because its hold repair ran out of cells with plain buffers
(section 5.1). The settings of each row are listed below.

===============  ======================  ============  ===================  =============
Unit             Pins                    Macro fence   Hold margin (ps)     Reset named in
                                                                            equivalence
===============  ======================  ============  ===================  =============
``scw_regs``     every track             none          20                   yes
``scw_rxalign``  every track             yes           20                   yes
``scw_ohp``      every track             yes           20                   yes
``scw_stat``     every track             none          20                   yes
``scw_txfrm``    every track             yes           20                   yes
``scw_enc``      every track             yes           20                   yes
===============  ======================  ============  ===================  =============

``scw_regs``, ``scw_stat`` and ``scw_enc`` have no macros, so the fence does
not touch them.

The runs of ``scw_regs`` and ``scw_ohp`` on commit ``ac5f7d6`` used three
threads (``PNR_CORES=3``), the last run of ``scw_enc`` two and the last run of
``scw_txfrm`` one.
Their run times and the peak memory of the largest process of each run are
listed below.

===============  =========  ==========  ================  ==========  ===========
Unit             Synthesis  Layout      Equivalence       Whole run   Peak memory
===============  =========  ==========  ================  ==========  ===========
``scw_regs``     21 s       3.7 min     426 s             11.2 min    1.1 GB
``scw_ohp``      11 s       3.8 min     32 s              4.5 min     1.0 GB
``scw_enc``      14 s       4.6 min     51 s              5.7 min     1.0 GB
``scw_txfrm``    8 s        5.2 min     52 s              6.2 min     0.9 GB
===============  =========  ==========  ================  ==========  ===========

The WC setup slack of ``scw_ohp`` fell from 518.71 ps on its earlier RTL to
79.19 ps. Its worst path now runs from the ``rst`` input through logic to the
``m_axis.tuser`` output, in the 20 % of the period that the port delays leave
to such a path, and nine of its cells are buffers that hold repair placed on
the reset net. BC setup fell from 1,060.40 ps to 285.45 ps on the same path.

``scw_regs`` first closed with pins on every second track, no hold margin and
the reset left out of its equivalence check, at 70.73 ps of WC setup slack and
4.46 ps of BC hold slack. Its run with the settings of section 2 on the RTL
before the slot claim and lane table changes gave 238.11 ps of WC setup slack
and 14.16 ps of BC hold slack from 37,228 synthesized cells. The row above is
its run on commit ``ac5f7d6``. Its routed netlist holds 8,016 registers, and
the proof of it, with the reset held for two cycles, took 426 s. Its worst WC
setup path runs from the ``rst`` input through logic to the ``apb.pready``
output.

``scw_rxalign`` first stopped at a pin placement error, because its 5,812
pins did not fit on every second track of its die edge. Its second run, with
pins on every track and a hold margin of 0, missed hold at BC by 4.13 ps on a
register to register path (``current[1][31]`` to ``previous[1][31]``), which
the repair had met on global-route parasitics. The row above is its third
run, with the 20 ps hold margin.

``scw_enc`` closed on its fourth run. The first three routed clean and met
every slack, but their equivalence checks gave no answer, after 16 minutes
without the reset, 20 minutes with it (stopped), and 2,683 s of the one-hour
budget on a synthesis that keeps the registers as the RTL names them. Two
reads of the RTL could pass the end of their arrays. The lane table of six
phases was read with a 3-bit phase, and the three accumulators with a 2-bit
row block whose pipeline copies have no reset. Simulation gives an unknown
value there, and the check of the encoder alone takes any input and any start
value of an unreset register, so it could not settle them. Phases 6 and 7 now
read phases 4 and 5, and row block 3 is taken as 2. Neither comes with a valid
word. The row above is the fourth run. Synthesis kept a flip-flop for 5,402 of
the 5,512 register bits, as before, and the check, with the reset named and
the unknown values of the RTL free, proved all 171 outputs equal in 51 s.

The fix added 350 cells (0.7 %) to the synthesized netlist. Four other forms
of it, synthesized alone, gave 48,673 to 48,998 cells. The two that came out
smaller either leave the row block copies free to pass the array until the
first reset edge, or keep a guarded read in the solve that synthesis still
warns of.

5.1 Framer Runs
---------------

``scw_txfrm`` closed on its sixth run. Its earlier runs routed clean and,
from the fourth on, met every slack, but their equivalence checks gave no
answer. Its runs are listed below. Runs 1 and 2 built the client FIFO
of 80 blocks from 16 ``fakeregfile_128x64`` macros and were stopped in
detailed routing, so their setup slack is that of the flow's report after
global routing and their hold was not read. Runs 3 and 4 were made on commit
``a193efe``, which builds it from 32 ``fakeregfile_64x64`` macros in two rows
of 16, and runs 5 and 6 were made on the framer's latest RTL. Slacks are in
picoseconds.

=======  ========================================  ==========  ========  ========  ========
Run      Macros and setting                        DRC         WC setup  WC hold   BC hold
=======  ========================================  ==========  ========  ========  ========
1        128x64, pins on every track, no fence     2,130       not read  not read  not read
2        128x64, macros fenced 10 um inside core   625         37.29     not read  not read
3        64x64, settings of section 2              0           26.85     -47.16    -41.36
4        64x64, with the platform's hold buffers   0           42.40     18.68     15.41
5        As run 4, registers kept                  0           -5.59     16.07     7.30
6        As run 5, gearbox tables read in range    0           90.28     23.55     16.45
=======  ========================================  ==========  ========  ========  ========

Most of the violations of run 1 were spacing faults on M4 at the right edge,
where two columns of ``fakeregfile_128x64`` macros stood 2 um from pins on
every track. With the fence, the faults moved to the macro edges inside the
core, where run 2 left between 625 and 1,400 of them. The 128x64 macro has
212 pins on M4 at a pitch of 0.144 um down one edge, with its M4 obstruction
0.1 um behind the pins, and the 2 um placement halo leaves too little room to
reach them all. The 64x64 macro has 210 pins down an edge of 28 um, and runs
3 and 4 routed it with no violation under the same halo and fence.

In run 3 the clock tree reached its 5,086 sinks 179 to 395 ps after the clock
port, so every path from an input port needed up to 320 ps of hold cells
against the 50 ps minimum input delay. Hold repair after the clock tree and
again after global routing stopped at its limit of inserted buffers (6,269 and
7,527 cells), and WC hold missed by 47.16 ps from ``from_enc.data[158]`` to
``u_line.scrambled[158]``. Run 4 lets the platform's hold buffers through for
this unit, as ``scw_wctl`` and ``scw_wmem`` do, and met every slack with 6,355
and 4,721 inserted cells. Its worst WC setup path runs from
``from_enc.phase[2]`` to ``u_line.scrambled[141]``, and its worst BC hold path
is a register to register path of the client FIFO. The layout of run 4 took
3.7 minutes on two threads, with a peak of 0.9 GB.

The equivalence check of run 4 was stopped after 20 minutes of search without
an answer, before its one-hour budget ran out, and that of run 3 after 7
minutes, once its hold miss was known. A later check of run 4 with a budget
of 45 minutes gave no answer either, with gearbox registers left unpaired.
None of these results is a pass.

Run 5 kept the framer's registers under their RTL names in synthesis, as for
``scw_enc``, which gave 24,106 cells against 21,084. Synthesis warned that the
read of the gearbox word tables could pass their end. The tables held the 72
words of a frame, but the word counter has 7 bits, is not reset and runs on
until the first frame start, so the read gives an unknown value in the RTL
there. A diagnosis check of run 5 that takes the unknown values of the RTL as
don't care ended in 242 s with a difference at ``to_enc.data[11]``. Every
differing point was a bit of the registered table entry (``u_gear.g1_gear``),
and the bits that synthesis had found constant had no partner in the RTL. That
check is a diagnosis and no pass. The tables now cover all 128 counts and read
zero past the frame, which the valid word never reaches. Run 6, on that RTL,
met every slack, and the check with the unknown values of the RTL free proved
all 355 outputs equal in 52 s. The worst WC setup path of runs 4 to 6 runs
from a ``from_enc.phase`` input to a ``u_line.scrambled`` register, and its
slack went from 42.40 ps to -5.59 ps and 90.28 ps as the netlist changed, so
its margin is thin.

6 Top Netlist
=============

The whole reduced top is synthesized flat from the RTL of commit ``c419b00``,
which holds every RTL change of the units laid out (``make pnr-netlist-synth``), with the same libraries and constraints as the
units. The testbench runs it in place of the RTL inside a shell of the same
name and parameters, which refuses any parameters other than those that the
netlist was built with. The cell models of the platform run without their
specify blocks, and the register file macros run from the project's own
models. The results are listed below.

==========================  ==========================  ====================  ============================
Check                       Target                      Result                Measured by
==========================  ==========================  ====================  ============================
Top netlist                 one netlist of the top      1,392,858 cells       ``make pnr-netlist-synth``
                                                        (230,643 registers,
                                                        163 macros)
Test ``regs_basic_z40p3``   passes                      passes at cycle 6496  ``make pnr-netlist-test``
Test ``e2e_awgn_z40p3``     passes                      passes at cycle 3439  ``make pnr-netlist-test``
Reset from X                every control output known  known for 256 cycles  ``make pnr-netlist-reset``
==========================  ==========================  ====================  ============================

The tests are named by ``PNR_NETLIST_TESTS`` and taken from the top-level
test list, with their seed and watchdog there, and each must be a test of the
reduced build (``z40p3``). ``regs_basic_z40p3`` works the registers over APB and carries
no client traffic. ``e2e_awgn_z40p3`` sends rate 5/6 client traffic through
the transmitter, the model's AWGN channel at 6.0 dB and the receiver, with the
decoder at 3 iterations. On the netlist it checked 348 transmitted positions
against their checks and the model, matched 76 client blocks and 17 counter
words with the model (299,520 decoded bits, 1,407 corrected), and lost or
duplicated no block, and every delivery left at the cycle of the Interface
Specification. On the netlist of commit ``ac5f7d6`` (1,395,037 cells) both
tests were also run on the RTL of the same commit in the simulator, by hand
with the RTL file list in place of the netlist, and passed at the same cycles
with the same figures. That comparison was not repeated for ``c419b00``.

The synthesis of the flat top of commit ``ac5f7d6`` took 3.8 minutes on three
threads and peaked at 3.9 GB of memory. The netlist before the decoder rework held 2,384,511 cells
(367,752 registers) and took 6.3 GB. On the netlist, ``regs_basic_z40p3``
took 1.0 minute and ``e2e_awgn_z40p3`` 37 s, within 2.1 GB, and the reset
check took 15 s and 1.7 GB.

The reset check starts every register of the netlist at X, holds ``rst_n`` low
for 16 cycles with the APB, client and line controls idle and every data input
at X, and then watches the control outputs (``pready``, ``pslverr``, ``irq``,
``s_axis_tready``, ``tx_valid``, ``m_axis_tvalid``, ``m_axis_tuser``) for 256
cycles. Any X or Z on any of them at any sample fails it.

7 Decoder Units
===============

The window decoder's units (``scw_wctl``, ``scw_wmem`` and ``scw_proc`` with
``PROC_INDEX`` 0 and 1) are laid out by the same rules as the other units,
each with its index parameter, by ``make pnr-unit-UNIT``. Their figures are
listed below. ``scw_wctl`` and ``scw_proc.1`` were laid out again on the
final RTL (commit ``93318bc``), and their columns give those runs.
``scw_wmem`` was run on commit ``a193efe``, which holds the slot release of
four slots and builds the channel sign store from 64-word macros, and its
column gives the fifth of five runs. Its RTL is the same in the final
tree. ``scw_proc.0`` was run once, on the RTL before the edge index left the
lane tables, which the processors never read.

========================  ============  ================  ==============  ==============
Figure                    ``scw_wctl``  ``scw_wmem``      ``scw_proc.0``  ``scw_proc.1``
========================  ============  ================  ==============  ==============
Synthesized cells         26,435        229,867           254,989         354,932
Routed cells              48,066        489,149           374,721         521,873
Macros                    0             6                 28              42
Die (um2)                 11,902        95,256            88,712          124,890
WC setup (ps)             86.16         54.04             91.40           37.99
WC hold (ps)              74.32         66.35             72.14           58.54
BC setup (ps)             284.12        895.05            891.69          861.89
BC hold (ps)              7.37          5.93              12.23           6.01
DRC                       0             0                 0               0
Unrouted nets             0             0                 0               0
Equivalence               proved        proved            proved          proved
Layout time (min)         2.1           18                57              27
Peak memory (GB)          0.58          4.8               5.1             6.9
========================  ============  ================  ==============  ==============

All four decoder units close.

``scw_wctl`` registers the entering word in a register that is cell 0 of the
conveyor, so no path runs from the arm input to the entry output. Its first
two runs were made on the RTL before the DEC settings passed their one-slot
delay line. The first, with the settings of section 2, missed BC hold by
27.58 ps. The second let the platform's hold buffers through and set a hold
margin of 10 ps for this unit, and missed BC hold by 23.19 ps with 2,829
failing ends. Both hold repairs stopped at their limit of inserted cells,
while about 12,800 ends needed one: the 10,560 entry delay registers, the
960-bit entering word and 960 LLR inputs. The third run, on commit
``93318bc``, adds ``hold_repair.tcl`` after the clock tree step and closes.
The step's own repair stopped at its limit of 6,210 cells with 9,610 of
its 12,858 failing ends left, the hook inserted 10,170 more until every end
met the 10 ps margin, and the repair after global routing added 630. The whole run
(``make pnr-unit-scw_wctl``, three threads) took 2.8 minutes.

``scw_wmem`` routed with DRC violations in its first two runs (479 with a
2 um macro halo, 261 with 10 um), at the pin edge of each of its three
``fakeregfile_128x64`` macros between the M4 pins and the macro's power
stripes, as in ``scw_txfrm``. The extraction refused the shorts, so the
sign-off timing was not written. After global routing the second run had
16.98 ps of WC setup slack and -327.87 ps of WC hold slack.

The third run, on commit ``a193efe``, builds the channel sign store of 72
words from six ``fakeregfile_64x64`` macros in two rows of three, with the
settings of section 2 and the hold buffers and 10 ps hold margin of this
unit. It routes with no DRC violation and no unrouted net, and misses hold
and setup. Its clock tree reaches 90,358 sinks 283 to 577 ps after the clock
port, and 90,406 ends failed hold after it. Hold repair stopped at its limit
of inserted cells after the clock tree (52,778 cells) and again after global
routing (64,871 cells). The worst WC hold path, from ``wb_delta[1093]`` to
``g_seg[3].u_seg.cell_q[4][1093]``, was left without a hold cell, while on
other ``wb_delta`` inputs the chains of hold cells take the WC setup slack to
-99.88 ps. The layout took 22 minutes on one thread. Its equivalence check
was stopped after 2 minutes without an answer, so this run has no proof.

The fourth run, on the same RTL, adds ``hold_repair.tcl`` after the clock
tree step and takes the placement density of 0.45 and the 50 ps setup margin
of ``scw_proc.1``. Its clock tree reaches the 90,358 sinks 238 to 531 ps
after the clock port, and 90,352 ends failed hold after it. The step's own
repair stopped at its limit of 53,988 inserted cells, the hook inserted
128,918 more until every end met the 10 ps margin on placement parasitics
with 79.01 ps of WC setup slack left, and the repair after global routing
added 14,992 for 5,781 ends. The 197,884 hold cells in all bring the
placement utilization of the core to 63 %. The run routes with no DRC
violation and no unrouted net, meets setup at both corners and hold at WC,
and misses BC hold by 2.13 ps. The failing ends that each repair found and
the hold cells that it inserted, in the fourth run and in the fifth, are
listed below.

=========================  ============  ==========  ============  ==========
Repair                     Ends, run 4   Cells, 4    Ends, run 5   Cells, 5
=========================  ============  ==========  ============  ==========
Clock tree step, own       90,352        53,974      90,495        53,984
Hook after the clock tree  82,998        128,918     83,251        140,408
After global routing       5,781         14,992      11,323        24,812
=========================  ============  ==========  ============  ==========

The failing BC hold path runs from ``g_seg[0].u_seg.cell_q[17][419]`` to
``g_seg[1].u_seg.cell_q[0][419]``, where the posterior conveyor passes from
one segment to the next through one inverter and no hold cell. Its capture
clock arrives 22.64 ps after its launch clock, of which 17.20 ps is common
path. The repair after global routing left every end with at least 10 ps,
so the routed parasitics took at least 12 ps from this path, three times the
4 ps seen on ``scw_rxalign``. The worst WC setup path runs from the
``entry.flush`` input to ``g_seg[1].u_seg.bin_q[0][0]`` and carries 17 hold
cells. The layout (``make pnr-unit-scw_wmem``) took 13 minutes on three
threads, with a peak of 4.7 GB in detailed routing. Its routed netlist was
proved equal to the RTL in 153 s with a peak of 3.6 GB.

The limits section of the sign-off report also lists 76 hold cells whose
output slew is above the 320 ps limit, by up to 42.22 ps. Each drives one
write data bit of a column of two channel sign macros (``u_chan_ram``). The
report check does not read the limits, so these fail no check, and they are
listed in section 8.

The fifth run, on the same RTL, raises the hold margin of ``scw_wmem`` to
the 20 ps of the units without hold buffers, and closes. Every repair met
the 20 ps margin, and the 219,204 hold cells bring the utilization of the
core to 65 %. The worst BC hold path now runs from
``g_seg[3].u_seg.cell_q[16][615]`` to ``hard_q[76]`` through one hold cell,
and the worst WC setup path is again the one from ``entry.flush`` to
``g_seg[1].u_seg.bin_q[0][0]``, with 17 hold cells. The layout took 18
minutes on three threads while the machine was loaded with other jobs, with
a peak of 4.8 GB, and the routed netlist was proved equal to the RTL in
198 s with a peak of 3.6 GB. The sign-off report lists 78 hold cells
above the 320 ps slew limit, by up to 30.76 ps, at the write data pins of the
channel sign macros as in the fourth run.

``scw_proc.1`` closes on its third run. Its first run, on the RTL before the
edge index left the lane tables, missed WC setup by 381.73 ps (total
-4,981.85 ps) on a path from ``rd_post`` through the first stage of the
permutation network, which carried 33 hold buffers. The clock tree reaches
the registers after 340 to 460 ps at WC and up to about 265 ps at BC, so
every path from one of the 16,631 input bits needs a chain of hold cells
against the 50 ps minimum input delay. With BUFx4 cells the first run
inserted 167,883 of them, and the cells that made way for them in full rows
cost setup slack.

The second and third runs were made on commit ``93318bc``. The second placed
at a density of 0.45 with a setup margin of 50 ps and ``hold_repair.tcl``
after the clock tree. It was stopped after the clock tree step, because the
hook undid most of its passes where making room at the pin edge took the
setup margin, and hold stayed at -391.80 ps after 100,952 hold cells. The
third run also lets the platform's hold buffers through, with the 10 ps hold
margin of ``scw_wctl``. The clock tree step's own repair then met hold on
placement parasitics with 69,395 cells, within its limit, the hook added
6,412 and the repair after global routing 14,894, which makes 90,701 in all.
The worst WC setup path runs from ``prev.rows`` through the check-node update
to ``u_cnp.mag_q2`` and carries seven hold cells. The third run was made as
the steps of ``make pnr-unit-scw_proc.1`` one at a time (synthesis, the
layout, the report check and the equivalence check), with the layout called
as ``pnr-flow`` calls it.

Clock tree settings were tried on the placement of the second run, each with
the clock tree step alone and no repair, to find one that shortens the
latency that the hold chains make up for. None did, so the flow's defaults
stay. The latency is the tree's own report at WC. The trials are listed
below.

========================================================  =======  =====  ================
Clock tree setting                                        Buffers  Depth  Latency WC (ps)
========================================================  =======  =====  ================
Flow defaults                                             1,664    7-9    337.4 to 435.1
``CTS_CLUSTER_SIZE`` 64, ``CTS_CLUSTER_DIAMETER`` 100 um  1,139    7-9    370.9 to 463.9
``CTS_CLUSTER_SIZE`` 16, ``CTS_CLUSTER_DIAMETER`` 30 um   2,752    7-9    350.5 to 476.1
``CTS_BUF_DISTANCE`` 100 um                               1,709    7-9    350.2 to 449.6
``CTS_BUF_DISTANCE`` 40 um                                2,515    11-15  415.7 to 516.2
``CTS_BUF_LIST`` BUFx24 and BUFx16f                       1,089    7-11   421.0 to 524.6
========================================================  =======  =====  ================

A run of a processor unit needs about 8 GB of free disk.

8 Not Run
=========

The following were not run or did not pass:

- The output slew of 78 hold cells of ``scw_wmem`` at the write data pins of
  its channel sign macros, which is above the cells' 320 ps limit by up to
  30.76 ps. The report check does not read slew limits (section 7).
- A run of ``scw_proc.0`` on the final RTL, whose changes to it are listed in
  section 7.
- The second run of ``scw_proc.1``, which was stopped after the clock tree
  step (section 7).
- One ``make pnr`` from start to end. The figures come from the per-unit
  targets that it runs.
- The layout of the top level with the units as blocks. The units are
  laid out alone, and the paths between them are covered only by the port
  delays of section 3.
- DRC and LVS outside the router (no sign-off deck for ASAP7 beyond the
  flow's), and IR drop figures, which the flow writes but the report check
  does not read.
