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
RTL are kept in spite of it. The constraints are those of ``syn/scw.sdc``. The
synthesis commands and their options are kept in ``tools/``.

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
``e48910f``, which runs ``make synth-part-reduced-UNIT`` for every unit of the
partition and adds them up with each unit counted as often as it is
instantiated. Its RTL is that of ``648acac``, the frozen RTL of release 1.2.
The gates are the clock gate cells of the unit. The run took 99 s of wall
time.

===================  =====  ==========  =========  ======  =====  ==========  ==========  ==========
Unit                 Count  Cells       Registers  Macros  Gates  Area (um2)  Slack (ps)  Ideal (ps)
===================  =====  ==========  =========  ======  =====  ==========  ==========  ==========
``scw_top``          1      16          0          0       0      1           4.9         380.2
``scw_regs``         1      42,258      9,795      0       0      5,979       219.4       147.3
``scw_rxalign``      1      45,688      10,289     0       0      6,729       339.5       200.1
``scw_wctl``         1      38,116      18,695     0       0      6,379       250.0       352.6
``scw_wmem``         1      249,395     98,151     6       0      40,706      294.6       1,000.2
``scw_proc.0``       1      261,207     29,973     28      10     35,280      89.7        -13.3
``scw_proc.1``       2      359,773     37,658     42      11     49,160      29.1        -0.9
``scw_ohp``          1      46,734      7,224      23      0      8,392       810.4       -622.0
``scw_stat``         1      4,517       1,152      0       0      614         107.2       7.1
``scw_txfrm``        1      20,933      5,024      36      0      10,844      359.5       498.8
``scw_enc``          1      58,888      5,595      0       0      7,777       775.1       730.8
Sum                         1,487,298   261,214    177     32     221,022     4.9
===================  =====  ==========  =========  ======  =====  ==========  ==========  ==========

``make synth-units`` passes on this commit. Every unit is within the limit of
400,000 cells, the largest being a check processor (``scw_proc.1``, 359,773
cells), and no unit has a negative slack by the layout estimate. No unit holds
a latch. Processor 0 holds 10 clock gates and each later processor 11, one
for each stage group of its pipeline, and every gate of the RTL is in the
netlist.

The same target failed on commit ``648acac`` (82 s of wall time), with every
figure as above but those of ``scw_top``. Synthesized at high effort, the top
had 16 cells and -30.1 ps of slack by the estimate, on the path from the
``rst_n`` input through the reset gate to the ``m_axis_tvalid`` output. The
estimate draws the top's nets across the whole reduced die, and one
``INVx13`` drove the inverted reset to five gates with a load of 186 fF. On
commit ``8dcc7c4`` the same top met its worst path at high effort with
3.5 ps. Its own RTL has not changed since, but the event and exit interfaces
that it connects have, and synthesis drew the reset gates anew.
``scw_top`` of the reduced build is now synthesized at the highest effort
(``SYNTH_EFFORT_reduced_scw_top``, commit ``03942c4``), which sizes those
drivers. No constraint was changed. Its worst path now runs from
``cfg.rx_rst`` of the register unit, a black box in this run, to
``m_axis_tvalid``, with 4.9 ps. The margin is thin, because these paths end
at output ports through logic alone (Layout Results, section 8). Without
``scw_top`` the worst slack of the build is 29.1 ps (``scw_proc.1``).

The ideal slack of the processors is negative by 13.3 ps and 0.9 ps, from the
row lanes of the check-node stage (``u_cnp.row_lanes_q2``) to its
accumulators (``u_cnp.acc``). The layout estimate meets these paths, and the
routed processors meet them at both corners (Layout Results, section 5). The
ideal slack of ``scw_ohp`` is negative on the read pointer of its block
assembly (``u_asm.read_ptr``), a net of high fan-out that repair after
placement buffers.

The reduced sum counts processor 2, the last, as a copy of processor 1. A run
of it alone for release 1.1 (``make synth-part-reduced-scw_proc.2
SYNTH_PARTITION_reduced=scw_proc.2``) gave 360,298 cells, 35,158 registers and
28 macros with 80.4 ps of slack, 4,880 cells fewer than processor 1 then.
That run was not repeated with the clock gates.

The reduced build is compared with release 1.1 below. The figures of release
1.1 come from ``make synth-units`` on commit ``6a28d78``.

==============================  ==============  ==============
Figure                          Release 1.1     Release 1.2
==============================  ==============  ==============
Sum of the units (cells)        1,501,929       1,487,298
Largest unit (cells)            365,178         359,773
Largest unit                    ``scw_proc.1``  ``scw_proc.1``
Clock gates                     0               32
Worst slack (ps)                8.5             4.9
Unit with the worst slack       ``scw_top``     ``scw_top``
==============================  ==============  ==============

The build is 14,631 cells smaller. The processors, which now carry the early
stop and the clock gates, are 4,919 cells smaller in ``scw_proc.0`` and 5,405
in each copy of ``scw_proc.1``.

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

The flat netlist is 39,295 cells below the sum of the units. Processor 2 holds
10 gates, as processor 0 does, because it has no link registers, so the flat
netlist holds one gate fewer than the sum counts.

5 Full Build
============

The full build is given as the sum of its units, each synthesized alone from
``rtl/scw_full.f``, because the whole build cannot be flattened within the
memory of one run. ``make synth`` runs them one after another and adds them up
with each unit counted as often as it is instantiated, and it fails when a
summary is missing or a unit holds a latch. Every unit below was run by
``make synth SYNTH_THREADS=3`` on commit ``789607b``, whose RTL and synthesis
files are those of ``8dcc7c4``, and the target passed. The run took 9.7 min of
wall time.

===================  =====  ==========  =========  ======  =====  ==========  ==========  ==========
Unit                 Count  Cells       Registers  Macros  Gates  Area (um2)  Slack (ps)  Ideal (ps)
===================  =====  ==========  =========  ======  =====  ==========  ==========  ==========
``scw_top``          1      7,938       1,484      40      0      10,281      112.9       233.6
``scw_regs``         1      42,071      9,795      0       0      5,982       74.1        33.5
``scw_rxalign``      1      194,831     40,162     0       0      28,179      20.6        407.3
``scw_wctl``         1      149,973     73,895     0       0      25,125      135.6       525.4
``scw_wmem_seg.0``   1      179,547     87,151     0       0      29,612      1,047.1     1,347.1
``scw_wmem_seg.1``   1      241,833     92,271     0       0      37,615      1,015.1     1,346.5
``scw_wmem_seg.2``   10     255,336     92,271     0       0      39,309      1,017.0     1,346.3
``scw_wmem_seg.12``  1      318,987     117,906    0       0      49,643      1,016.2     1,345.7
``scw_proc.0``       1      1,087,024   117,909    112     10     146,599     38.5        -4,781.8
``scw_proc.1``       10     1,492,679   148,634    168     11     202,848     6.0         -5,361.6
``scw_proc.11``      1      1,468,503   138,388    112     10     194,379     2.8         -5,361.6
``scw_ohp``          1      153,633     17,756     23      0      22,501      504.2       -514.8
``scw_stat``         1      6,480       1,664      0       0      884         135.2       -6.1
``scw_txfrm``        1      31,799      6,950      46      0      13,297      74.8        172.4
``scw_enc``          1      201,612     10,875     14      0      26,916      491.8       398.4
Sum                         21,564,381  3,125,256  2,027   130    3,012,589   2.8
===================  =====  ==========  =========  ======  =====  ==========  ==========  ==========

The lane is 21.6 million cells by this sum, with 130 clock gates and no
latch, and 2.8 ps of worst slack by the layout estimate (``scw_proc.11``).
The figure is a sum of unit runs, not a run of the whole build. The worst
path of ``scw_proc.11`` runs from ``lane_valid_q[14]`` to
``u_cnp.mag_q2[79][14][3]``, and that of ``scw_proc.1`` (6.0 ps) from
``u_cnp.row_lanes_q2[3][49]`` to ``u_cnp.acc[1593]``. The estimate launches
both from registers behind clock gates, about 241 ps after the clock edge.

The full build is compared with release 1.1 below. The figures of release 1.1
come from ``make synth`` on commit ``ba522c8``.

==============================  ================  ================
Figure                          Release 1.1       This commit
==============================  ================  ================
Sum of the units (cells)        21,871,446        21,564,381
Registers                       3,125,717         3,125,256
Clock gates                     0                 130
Worst slack (ps)                12.6              2.8
Unit with the worst slack       ``scw_proc.11``   ``scw_proc.11``
==============================  ================  ================

The processors make 17.5 million cells of the sum, 307,383 fewer than in
release 1.1. The worst slack fell from 12.6 ps to 2.8 ps and stays positive.

6 Timing Notes
==============

The constraints name the ports of ``scw_top`` alone, so the ports of a unit
that is synthesized as top carry no delays. Paths to and from them are timed
against a default budget of the estimate, and a unit's slack is meaningful for
paths between its registers. A black box without a Liberty view has its
outputs at 0.4 of the period and its inputs due at 0.6, so the slack of
``scw_top`` with its units left as instances is a guess at those pins. That
guess is what fails in the reduced build (section 4).

The ideal slack is negative for ``scw_ohp``, for ``scw_stat`` at full size
and for the check processors at full size. Their worst paths run through nets
of high fan-out that are driven by small cells without buffers, in the
processors from the write pointer of a sign delay line to the read address
pins of its macros. The layout estimate counts such nets as buffered, as
repair after placement will do, and meets them. The layout of the reduced
units (Layout Results document) confirms this for the commit that it names.
That layout is not repeated for the figures of this document.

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
- Layout of any unit, so no figure here includes a routed wire.
- ``make synth-reduced`` and the run of ``scw_proc.2`` alone on the RTL of
  release 1.2. The flat top of the layout run stands for the first in
  section 4, and the figures of the second are those of release 1.1.
