=================
Synthesis Results
=================

The lane is synthesized for the slow corner of ASAP7 (SS, 0.63 V, 100 C) with
the RVT standard cells, against one clock of 2,604 ps (384 MHz). The figures
below come from the synthesis estimate of the layout, which adds the clock
tree, wires from a rough placement and buffers at the ports. No layout stands
behind them.

The full build is too large to be synthesized as one design in the memory of
one run, so its figures are the sum of separate runs, one for each distinct
unit, with each unit counted as many times as it is instantiated.

1 Setup
=======

The design is read from the file list of its build, less the simulation models
of the macros and of the clock gate cell. Every ``fakeregfile`` macro that the
RAM wrapper instantiates stays a library cell and is timed from the ASAP7
platform's Liberty view of it, and so does every ``ICGx1_ASAP7_75t_R`` clock
gate that ``scw_clkgate`` instantiates. The platform's don't-use cells are
barred (the ``x1p`` and ``xp`` sizes, scan flip-flops and clock gates). That
list keeps synthesis from adding clock gates of its own, and the gates of the
RTL are kept in spite of it. The synthesis commands and their options are
kept in ``tools/``.

The top and every unit run read the same constraints, ``syn/scw.sdc``. They
take the inputs from the design (every input but the clock), so the reset
and interface pins of a unit carry the same delays as the ports of the top. These are the port budgets of the layout's unit constraints (Layout
Results, section 3), which add a boundary latency and a hold margin. The
values are listed below.

============================  =======================  ========================
Constraint                    Value                    Ports or clocks
============================  =======================  ========================
Clock period                  2,604 ps                 ``clk``
Clock uncertainty             50 ps                    ``clk``
Input delay, maximum          1,041.6 ps (40 %)        every input but ``clk``
Input delay, minimum          50 ps                    every input but ``clk``
Output delay, maximum         1,041.6 ps (40 %)        every output
Output delay, minimum         50 ps                    every output
Driving cell                  ``BUFx4_ASAP7_75t_R``    every input but ``clk``
Output load                   2.0 fF                   every output
============================  =======================  ========================

The make targets are listed below. Each run writes its netlist, reports and a
``summary.txt`` into its own folder below ``build/synth``.

=================================  =================================================  ============================
Target                             Runs                                               Folder
=================================  =================================================  ============================
``make synth``                     every unit of the full build, then their sum       ``full-UNIT``, ``full``
``make synth-reduced``             ``scw_top`` of the reduced build, whole            ``reduced``
``make synth-units``               every unit of the reduced build                    ``reduced-UNIT``
``make synth-units-full``          every unit of the full build, without the sum      ``full-UNIT``
``make synth-part-BUILD-UNIT``     one unit of ``reduced`` or ``full``                ``BUILD-UNIT``
``make synth-partition-BUILD``     prints the units of a build                        none
=================================  =================================================  ============================

``make synth`` runs the units one after another and fails when a summary is
missing or cannot be read. Every run fails when its netlist holds a latch,
which the clock gate cell does not count as (section 7). ``make synth-units``
fails when a unit is over its limit or has a negative slack, and ``make
synth-reduced`` when the build has a negative slack. The limits are listed
below.

====================================  ==============================
Limit                                 Value
====================================  ==============================
Unit of the reduced build             400,000 cells
Setup slack, reduced build            0 ps or more
====================================  ==============================

The fields of a summary are listed below.

==========================  ==================================================================
Field                       Meaning
==========================  ==================================================================
``cells``                   Standard cells and macros
``registers``               Flip-flops
``macros``                  Register file macros
``clock_gates``             Clock gate cells, each an instance of ``scw_clkgate``
``latches``                 Latches, which fail the run where there are any
``area_um2``                Cell area in square micrometres
``setup_slack_ps``          Worst setup slack by the layout estimate
``worst_start/end``         Start and end of that path, given where the slack is negative
``ideal_setup_slack_ps``    Worst setup slack of the netlist as written, ideal clock
``ideal_worst_start/end``   Start and end of that path, given where the slack is negative
``black_boxes``             Units left as instances, synthesized in runs of their own
==========================  ==================================================================

2 Partition
===========

Each build is divided into units that are synthesized and laid out alone. The
list is the make variable ``SYNTH_PARTITION_BUILD`` of the synthesis rules. A
unit named ``MODULE.N`` is the module with its index parameter (``PROC_INDEX``
or ``SEG``) set to N. ``scw_top`` stands for the top level with every other
unit of the list left as an instance, and the decoder ``scw_dec`` holds no
logic of its own. At full size the segments of the window memory
``scw_wmem`` are units of their own, and its logic outside them (exit, channel
sign store and exit statistics) is synthesized with the top level, because
``scw_wmem`` alone would have several hundred thousand port bits.

Instances that differ only in an index constant are built once and counted
as often as they occur. Segment 1 takes the write-back of processor 0 alone,
segments 2 to 11 also add the B3 delta of the processor two places back at
their first stage, and segment 12 has four stages, so each of the three is
built. The last processor passes no state on and has neither link registers
nor the link sign delay, so at full size it is built apart from processors
1 to 10. In the reduced build the last processor (``scw_proc.2``) is still
counted as a copy of ``scw_proc.1``, because the reduced partition is also the
unit list of the layout (section 4 gives the size of that error).

The units and the number of times each is instantiated are listed below.

====================  =========================  =============  ======================
Unit                  Stands for                 Reduced build  Full build
====================  =========================  =============  ======================
``scw_top``           top-level logic            1              1 (with window exit)
``scw_regs``          registers                  1              1
``scw_rxalign``       aligner                    1              1
``scw_wctl``          window control             1              1
``scw_wmem``          window memory              1              in scw_top
``scw_wmem_seg.0``    segment 0                  in scw_wmem    1
``scw_wmem_seg.1``    segment 1                  in scw_wmem    1
``scw_wmem_seg.2``    segments 2 to 11           in scw_wmem    10
``scw_wmem_seg.12``   segment 12                 in scw_wmem    1
``scw_proc.0``        processor 0                1              1
``scw_proc.1``        processors 1 and up        2 (1 and 2)    10 (1 to 10)
``scw_proc.11``       processor 11               none           1
``scw_ohp``           deframer                   1              1
``scw_stat``          statistics                 1              1
``scw_txfrm``         framer                     1              1
``scw_enc``           encoder                    1              1
====================  =========================  =============  ======================

3 Window Storage
================

Every register of the window is an ASAP7 flip-flop with an inverted output
(``DFFHQNx1``) followed by an inverter, because the synthesis keeps the
polarity of every register for the equivalence check. A stored bit therefore
counts as two cells. The posterior conveyor adds a saturating adder only at
the write-back cells, and the entry delay adds nothing to its registers.

The cost of a stored posterior bit in a full-size segment is listed below. It
comes from ``make synth-part-full-scw_wmem_seg.2`` on commit ``ba522c8``,
whose 92,262 registers hold 92,160 posterior bits and the records.

==========================================  ==============
Figure                                      Value
==========================================  ==============
Cells per register bit                      2.77
Area per register bit                       0.43 um2
Flip-flop share of the segment area         68%
==========================================  ==============

4 Reduced Build
===============

The units of the reduced build are listed below. Each was synthesized alone
from ``rtl/scw_reduced.f`` by ``make synth-units SYNTH_THREADS=3`` on commit
``9f9bb9b``, which runs ``make synth-part-reduced-UNIT`` for every unit of the
partition and adds them up with each unit counted as often as it is
instantiated. The gates are the clock gate cells of the unit. The run took
104 s of wall time, and no unit run used more than 1.2 GB of memory. The
target was run again by ``make synth-units SYNTH_THREADS=2`` on commit
``5259efe``, whose deframer carries the vote that ends a pair at its target
frame, and the table gives that run. It differs from the first only in the
row of ``scw_ohp`` and the sums.

===================  =====  ==========  =========  ======  =====  ==========  ==========  ==========
Unit                 Count  Cells       Registers  Macros  Gates  Area (um2)  Slack (ps)  Ideal (ps)
===================  =====  ==========  =========  ======  =====  ==========  ==========  ==========
``scw_top``          1      16          0          0       0      1           4.9         380.2
``scw_regs``         1      41,550      9,795      0       0      5,931       9.6         54.6
``scw_rxalign``      1      45,625      10,289     0       0      6,727       473.6       550.1
``scw_wctl``         1      38,128      18,695     0       0      6,381       36.8        103.6
``scw_wmem``         1      248,433     98,151     6       0      40,695      22.4        272.8
``scw_proc.0``       1      260,869     29,973     28      10     35,277      97.8        3.6
``scw_proc.1``       2      359,906     37,658     42      11     49,196      61.7        27.8
``scw_ohp``          1      46,644      7,227      23      0      8,390       256.0       -632.9
``scw_stat``         1      4,569       1,152      0       0      618         13.3        -174.8
``scw_txfrm``        1      21,078      5,024      36      0      10,849      0.9         52.4
``scw_enc``          1      58,840      5,595      0       0      7,735       678.5       788.2
Sum                         1,485,564   261,217    177     32     220,996     0.9
===================  =====  ==========  =========  ======  =====  ==========  ==========  ==========

``make synth-units`` passes on this commit. Every unit is within the limit of
400,000 cells, the largest being a check processor (``scw_proc.1``, 359,906
cells), and no unit has a negative slack by the layout estimate. The worst
slack of the build is 0.9 ps, in ``scw_txfrm`` on the path from its ``rst``
input to its ``ctl.in_use[1]`` output (section 6). No unit holds a latch.
Processor 0 holds 10 clock gates and each later processor 11, one for each
stage group of its pipeline, and every gate of the RTL is in the netlist.

``scw_top`` of the reduced build is synthesized at the highest effort
(``SYNTH_EFFORT_reduced_scw_top``), which sizes the drivers of its reset
gates. The estimate draws the top's nets across the whole reduced die, and
at high effort one ``INVx13`` drove the inverted reset to five gates with a
load of 186 fF, so the path from ``rst_n`` to ``m_axis_tvalid`` missed by
30.1 ps on commit ``648acac``. The worst path of the top runs from ``cfg.rx_rst`` of the
register unit, a black box in this run, to ``m_axis_tvalid``, with 4.9 ps.
The margin is thin, because these paths end at output ports through logic
alone (Layout Results, section 8).

The worst paths of the processors run between their registers, from the row
lanes of the check-node stage (``u_cnp.row_lanes_q2``) to its accumulators
(``u_cnp.acc``). Those of ``scw_regs``, ``scw_wctl``, ``scw_wmem``,
``scw_ohp``, ``scw_stat``, ``scw_txfrm`` and ``scw_enc`` start at a unit input
(section 6). The ideal
slack of ``scw_ohp`` is negative on the read pointer of its block assembly
(``u_asm.read_ptr``), a net of high fan-out that repair after placement
buffers, and that of ``scw_stat`` on the histogram input ``ev.hist_valid``
(section 6).

The reduced sum counts processor 2, the last, as a copy of processor 1. A run
of it alone for release 1.1 (``make synth-part-reduced-scw_proc.2
SYNTH_PARTITION_reduced=scw_proc.2``) gave 360,298 cells, 35,158 registers and
28 macros with 80.4 ps of slack, 4,880 cells fewer than processor 1 then.
That run was not repeated with the clock gates or the timed unit inputs.

The reduced build is compared with release 1.1 below. The figures of release
1.1 come from ``make synth-units`` on commit ``6a28d78``, whose constraints
gave no unit input a delay.

==============================  ==============  ==============
Figure                          Release 1.1     Release 1.2
==============================  ==============  ==============
Sum of the units (cells)        1,501,929       1,485,564
Largest unit (cells)            365,178         359,906
Largest unit                    ``scw_proc.1``  ``scw_proc.1``
Clock gates                     0               32
Unit inputs timed               no              yes
Worst slack (ps)                8.5             0.9
Unit with the worst slack       ``scw_top``     ``scw_txfrm``
==============================  ==============  ==============

The build is 16,365 cells smaller. The processors, which now carry the early
stop and the clock gates, are 5,257 cells smaller in ``scw_proc.0`` and 5,272
in each copy of ``scw_proc.1``. The worst slacks of the two releases are not
comparable, because the paths from unit inputs were not timed in release 1.1.

The whole reduced top was synthesized flat by ``make pnr`` on commit
``648acac``, for the simulator runs of the top netlist, with the layout's
unit constraints and the default effort. Its figures are listed below.

==============================  ==============
Figure                          Value
==============================  ==============
Cells                           1,448,003
Registers                       255,058
Macros                          163
Clock gates                     31
Latches                         0
Slack by the layout estimate    24 ps
==============================  ==============

The flat netlist is 37,536 cells below the sum of the units. Processor 2 holds
10 gates, as processor 0 does, because it has no link registers, so the flat
netlist holds one gate fewer than the sum counts.

5 Full Build
============

The full build is given as the sum of its units, each synthesized alone from
``rtl/scw_full.f``, because the whole build cannot be flattened within the
memory of one run. ``make synth`` runs them one after another and adds them up
with each unit counted as often as it is instantiated, and it fails when a
summary is missing or a unit holds a latch. Every unit below was run by
``make synth SYNTH_THREADS=3`` on commit ``9f9bb9b`` and again by ``make
synth SYNTH_THREADS=2`` on commit ``5259efe``, whose deframer carries the vote
that ends a pair at its target frame, and the target passed both times. The
first run took 515 s of wall time, and no unit run used more than 4.3 GB of
memory. The table gives the second run, which differs from the first only in
the row of ``scw_ohp`` and the sums.

===================  =====  ==========  =========  ======  =====  ==========  ==========  ==========
Unit                 Count  Cells       Registers  Macros  Gates  Area (um2)  Slack (ps)  Ideal (ps)
===================  =====  ==========  =========  ======  =====  ==========  ==========  ==========
``scw_top``          1      7,961       1,496      40      0      10,285      101.6       223.1
``scw_regs``         1      41,703      9,795      0       0      5,943       28.4        30.0
``scw_rxalign``      1      194,672     40,162     0       0      28,167      139.3       462.6
``scw_wctl``         1      149,992     73,895     0       0      25,125      4.7         98.5
``scw_wmem_seg.0``   1      179,583     87,163     0       0      29,618      1,046.6     1,009.3
``scw_wmem_seg.1``   1      241,917     92,283     0       0      37,624      343.1       464.5
``scw_wmem_seg.2``   10     255,409     92,283     0       0      39,322      143.8       253.7
``scw_wmem_seg.12``  1      318,958     117,922    0       0      49,648      66.5        256.2
``scw_proc.0``       1      1,087,464   117,909    112     10     146,634     1.2         -4,781.8
``scw_proc.1``       10     1,490,700   148,634    168     11     202,730     8.5         -5,873.3
``scw_proc.11``      1      1,465,649   138,388    112     10     194,308     10.4        -5,395.9
``scw_ohp``          1      153,851     17,759     23      0      22,533      138.1       -605.8
``scw_stat``         1      6,903       1,728      0       0      928         17.5        -189.5
``scw_txfrm``        1      32,100      6,950      46      0      13,307      4.2         -75.4
``scw_enc``          1      201,562     10,875     14      0      26,880      416.9       418.2
Sum                         21,543,405  3,125,495  2,027   130    3,011,515   1.2
===================  =====  ==========  =========  ======  =====  ==========  ==========  ==========

The lane is 21.5 million cells by this sum, with 130 clock gates and no
latch, and 1.2 ps of worst slack by the layout estimate (``scw_proc.0``).
The figure is a sum of unit runs, not a run of the whole build. The worst
path of ``scw_proc.0`` runs from ``u_cnp.row_lanes_q2[9][35]`` to
``u_cnp.acc[4971]``, that of ``scw_proc.1`` (8.5 ps) from
``u_cnp.row_lanes_q2[11][57]`` to ``u_cnp.acc[5754]``, and that of
``scw_proc.11`` (10.4 ps) from ``u_cnp.row_lanes_q2[17][33]`` to
``u_cnp.acc[8811]``. The estimate launches them from registers behind clock
gates, 180 ps to 241 ps after the clock edge. The worst paths of
``scw_regs``, ``scw_wctl``, the window memory segments 1 to 12, ``scw_ohp``,
``scw_stat``, ``scw_txfrm`` and ``scw_enc`` start at a unit input
(section 6).

The full build is compared with release 1.1 below. The figures of release 1.1
come from ``make synth`` on commit ``ba522c8``, whose constraints gave no unit
input a delay.

==============================  ================  ================
Figure                          Release 1.1       Release 1.2
==============================  ================  ================
Sum of the units (cells)        21,871,446        21,543,405
Registers                       3,125,717         3,125,495
Clock gates                     0                 130
Unit inputs timed               no                yes
Worst slack (ps)                12.6              1.2
Unit with the worst slack       ``scw_proc.11``   ``scw_proc.0``
==============================  ================  ================

The processors make 17.5 million cells of the sum, 329,587 fewer than in
release 1.1. The worst slack fell from 12.6 ps to 1.2 ps and stays positive.
It is set by a path between the registers of processor 0.

6 Timing Notes
==============

Every unit input is timed. The constraints give every input but the clock its
delays at the top and in each unit run alike, so the slack of a unit covers
the paths from its inputs and to its outputs as well as those between its
registers. The thinnest paths that start at a unit input, by the layout
estimate, are listed below.

=======  =============  ====================  =======================  ==========
Build    Unit           From                  To                       Slack (ps)
=======  =============  ====================  =======================  ==========
reduced  ``scw_txfrm``  ``rst``               ``ctl.in_use[1]``        0.9
reduced  ``scw_regs``   ``rst``               ``apb.pready``           9.6
reduced  ``scw_stat``   ``ev.hist_valid``     a histogram bin counter  13.3
reduced  ``scw_wmem``   ``wb_valid[2]``       a cell of segment 2      22.4
reduced  ``scw_wctl``   ``arm.frame_idx[0]``  ``rxctl.claim[0]``       36.8
full     ``scw_txfrm``  ``rst``               ``tx_valid``             4.2
full     ``scw_wctl``   ``arm.frame_idx[0]``  ``rxctl.claim[0]``       4.7
full     ``scw_stat``   ``ev.hist_valid``     a histogram bin counter  17.5
full     ``scw_regs``   ``rst``               ``apb.pready``           28.4
=======  =============  ====================  =======================  ==========

The paths from ``rst`` of ``scw_txfrm`` and ``scw_regs`` and from
``arm.frame_idx`` of ``scw_wctl`` cross the unit from an input to an output
without a register. Such a path is charged both port budgets and keeps
470.8 ps for its logic, the period less the two delays and the uncertainty.
In the lane it continues into the logic of the next unit, which the same
budget covers there.

The estimate counts time from the clock edge at the registers, so a path
from an input starts earlier than the constraints say by the depth of the
clock tree that the estimate assumes (about 150 ps in ``scw_stat``). The
ideal slack counts from the edge at the clock port and leaves nets of high
fan-out unbuffered. The histogram input of ``scw_stat``, which meets the
clock by the estimate, therefore misses it in the ideal timing by 174.8 ps
(reduced) and 189.5 ps (full), through a chain of 37 cells in the increment
of a bin counter that ends on a net with a fan-out of 45. The full-size
``scw_txfrm`` misses in the ideal timing by 75.4 ps, from ``rst`` to
``u_build.unframed[6]``. The layout times the unit pins from a virtual clock
with a latency of 400 ps (Layout Results, section 3), and the routed
``scw_stat`` of the reduced build met setup at WC with 144.09 ps (Layout
Results, section 5.1).

A black box without a Liberty view has its outputs at 0.4 of the period and
its inputs due at 0.6, so the slack of ``scw_top`` with its units left as
instances is a guess at those pins. That guess sets the worst path of the
reduced top (section 4).

The ideal slack is negative for ``scw_ohp`` and for the check processors at
full size. Their worst paths run through nets of high fan-out that are driven
by small cells without buffers, in the processors from the write pointer of a
sign delay line to the read address pins of its macros. The layout estimate
counts such nets as buffered, as repair after placement will do, and meets
them. The layout of the reduced units (Layout Results document) confirms this
for the commit that it names. That layout is not repeated for the figures of
this document.

7 Clock Gates and Latches
=========================

The check processors clock their register banks through ``scw_clkgate``,
whose synthesis view is the ASAP7 integrated clock gate ``ICGx1_ASAP7_75t_R``
and whose simulation view is the project's model of that cell in
``rtl/macros/``. The latch inside that cell is the only latch that the design
may hold. Lint reads the model. ``make elab`` reads the cell as a black box,
so its latch is never built. Synthesis, layout and the equivalence check take
it as a library cell and count it as a clock gate, not as a latch. Each of
these steps still fails on any other latch, and so does lint where the latch
is inferred from ``always_comb``.

That was shown once by a deliberate test bug, planted in a copy of the tree
of commit ``8dcc7c4`` and never in the project. In ``scw_stat`` the counter
clear was written in ``always_comb`` under ``if (snap.take)``, and in
``scw_proc_ctl`` the gate enable ``gate_link`` under ``if (rd_valid)``, each of
which infers a latch. The steps were run on that copy, with the results
listed below. Every step failed, and none named a clock gate.

=======================================  ==============================================
Target on the copy                       Result
=======================================  ==============================================
``make lint-reduced``                    Fails. Verilator reports LATCH on ``clear``
                                         and on ``gate_link`` of each of the three
                                         processors, and slang reports
                                         ``-Winferred-latch`` on both lines.
``make elab-reduced``                    Fails on the four latches (``u_stat.clear``
                                         and ``u_ctl.gate_link`` of each processor).
``make synth-part-reduced-scw_proc.0``   Fails on one latch (``u_ctl.gate_link``,
                                         a ``DHLx1`` cell). The 10 clock gates are
                                         in the netlist and are not counted.
``make synth-part-reduced-scw_stat``     Fails on one latch (``clear``).
``make pnr-unit-scw_stat``               The report check fails on one latch after
                                         routing, with every other check met. The
                                         equivalence check fails, because the
                                         reference names the latch ``clear``.
=======================================  ==============================================

The equivalence check of the copy was also run by hand without the guard on
the reference, and it ended with no answer (exit 2), which fails as well. A
latch written as ``always_latch`` passes both lint tools, as the model of the
gate cell does, and is caught from ``make elab`` on.

8 Not Run
=========

The following were not run or not completed:

- Hold timing, which synthesis does not do.
- An equivalence check of any netlist of this document against the RTL.
- Layout of any unit on the commits of this document, so no figure measured
  here includes a routed wire. The routed figures cited in section 6 are
  those of the Layout Results document.
- ``make synth-reduced`` and the run of ``scw_proc.2`` alone on the RTL of
  release 1.2 with the unit inputs timed. The flat top of the layout run
  stands for the first in section 4, and the figures of the second are those
  of release 1.1.
