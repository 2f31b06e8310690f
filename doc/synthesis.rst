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
of the macros. Every ``fakeregfile`` macro that the RAM wrapper instantiates
stays a library cell and is timed from the ASAP7 platform's Liberty view of
it. The platform's don't-use cells are barred (the ``x1p`` and ``xp`` sizes,
scan flip-flops and clock gates). The constraints are those of
``syn/scw.sdc``. The synthesis commands and their options are kept in
``tools/``.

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
missing or cannot be read. ``make synth-units`` fails when a unit is over its
budget, and ``make synth-reduced`` when the build is over its budget or has a
negative slack. The budgets are listed below.

====================================  ==============================
Budget                                Value
====================================  ==============================
Unit of the reduced build             400,000 cells
Reduced build, whole                  1,200,000 cells
Setup slack, reduced build            0 ps or more
====================================  ==============================

The fields of a summary are listed below.

==========================  ==================================================================
Field                       Meaning
==========================  ==================================================================
``cells``                   Standard cells and macros
``registers``               Flip-flops
``macros``                  Register file macros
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
``scw_wmem_seg.1``    segments 1 to 11           in scw_wmem    11
``scw_wmem_seg.12``   segment 12                 in scw_wmem    1
``scw_proc.0``        processor 0                1              1
``scw_proc.1``        processors 1 and up        2              11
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
comes from ``make synth-part-full-scw_wmem_seg.1``, whose 92,253 registers
hold 92,160 posterior bits and the records.

==========================================  ==============
Figure                                      Value
==========================================  ==============
Cells per register bit                      2.79
Area per register bit                       0.42 um2
Flip-flop share of the segment area         70%
==========================================  ==============

4 Reduced Build
===============

The units of the reduced build are listed below. Each was synthesized alone
from ``rtl/scw_reduced.f`` by ``make synth-units``, which runs
``make synth-part-reduced-UNIT`` for every unit of the partition and adds them
up with each unit counted as often as it is instantiated.

===================  =====  ==========  =========  ======  ==========  ==========  ==========
Unit                 Count  Cells       Registers  Macros  Area (um2)  Slack (ps)  Ideal (ps)
===================  =====  ==========  =========  ======  ==========  ==========  ==========
``scw_top``          1      15          0          0       1           29.0        389.4
``scw_regs``         1      33,504      8,015      0       4,764       463.1       623.8
``scw_rxalign``      1      45,819      10,289     0       6,751       283.1       275.8
``scw_wctl``         1      26,429      12,858     0       4,417       299.9       540.9
``scw_wmem``         1      231,361     90,346     6       37,154      432.8       1,200.8
``scw_proc.0``       1      255,284     27,722     28      33,991      3.6         122.9
``scw_proc.1``       2      355,737     35,231     42      47,960      4.0         116.5
``scw_ohp``          1      39,918      6,548      23      7,522       534.7       -524.8
``scw_stat``         1      4,261       1,088      0       580         143.6       34.1
``scw_txfrm``        1      21,040      5,014      36      10,840      226.2       436.5
``scw_enc``          1      49,955      5,402      0       6,616       744.7       604.8
Sum                         1,419,060   237,744    177     208,556     3.6
===================  =====  ==========  =========  ======  ==========  ==========  ==========

The rows of ``scw_regs``, ``scw_wctl``, ``scw_wmem`` and ``scw_ohp`` were
measured again on the final RTL by ``make synth-part-reduced-UNIT``, after the
edge index left the lane tables (1,344 flip-flops fewer in ``scw_regs``), the
window control began to register the entering word and to delay the ``DEC``
values by one slot, and the deframer began to mark blocks in termination
positions. The rows of ``scw_wmem`` and ``scw_txfrm`` were measured once more
by ``make synth-part-reduced-UNIT`` on commit ``a193efe``, which builds every
memory deeper than 64 words from 64-word macros. The channel sign store of
``scw_wmem`` went from three macros of 128 words to six of 64, and the client
FIFO of ``scw_txfrm`` from 16 to 32. The row of ``scw_enc`` was measured
again by ``make synth-part-reduced-scw_enc`` after its lane table and
accumulator reads were kept within their arrays, which added 707 cells. The
row of ``scw_txfrm`` was measured again by ``make
synth-part-reduced-scw_txfrm`` after its gearbox word tables were made to
cover every count of the word counter, which added 96 cells. The row of
``scw_regs`` was measured last, after ``ERR.LOCK_LOSS`` came to be set by the
aligner's lock loss event. That change removed one flip-flop, and the run gave
186 cells more than the one before it. The sum was updated with them. The other rows are from the earlier runs of
``make synth-units``, whose units did not change in logic.

Every unit is within the budget of 400,000 cells and has no negative slack by
the layout estimate. The sum misses the budget of 1,200,000 cells for the
whole reduced build. The check processors are most of it, and each stored bit
costs two cells (the flip-flop and an inverter, because synthesis keeps
register polarity). The whole reduced build as one run (``make
synth-reduced``) was not run on the released RTL.

5 Full Build
============

The full build is given as the sum of its units, each synthesized alone from
``rtl/scw_full.f``, because the whole build cannot be flattened within the
memory of one run. ``make synth`` runs them one after another and adds them up
with each unit counted as often as it is instantiated, and it fails when a
summary is missing. The units are listed below.

===================  =====  ==========  =========  ======  ==========  ==========
Unit                 Count  Cells       Registers  Macros  Area (um2)  Slack (ps)
===================  =====  ==========  =========  ======  ==========  ==========
``scw_top``          1      7,937       1,484      40      10,281      92.3
``scw_regs``         1      33,558      8,015      0       4,776       320.4
``scw_rxalign``      1      194,742     40,162     0       28,169      42.0
``scw_wctl``         1      103,722     50,778     0       17,368      233.1
``scw_wmem_seg.0``   1      179,493     87,133     0       29,604      1,054.4
``scw_wmem_seg.1``   11     256,986     92,253     0       38,464      1,016.6
``scw_wmem_seg.12``  1      251,838     87,133     0       37,119      1,014.1
``scw_proc.0``       1      1,080,711   108,458    112     141,898     3.5
``scw_proc.1``       11     1,487,865   138,527    168     198,636     6.8
``scw_ohp``          1      127,120     15,166     23      18,982      654.3
``scw_stat``         1      6,480       1,664      0       884         135.2
``scw_txfrm``        1      32,248      6,940      46      13,357      9.0
``scw_enc``          1      165,490     10,202     14      22,563      308.0
Sum                         21,376,700  2,955,715  2,083   2,933,101   3.5
===================  =====  ==========  =========  ======  ==========  ==========

The rows of ``scw_top``, ``scw_regs``, ``scw_wctl``, ``scw_ohp``, ``scw_enc``,
``scw_txfrm`` and the three segment units were measured on the final RTL by
``make synth-part-full-UNIT``, and the sum was updated with them. Each of these
units had changed since its earlier row, as listed below.

===================  ==============================================================
Unit                 Change since the earlier row
===================  ==============================================================
``scw_top``          Slot held until its last block leaves, in the window memory
                     logic that is built here, and the channel sign store built
                     of 64-word macros
``scw_regs``         Receive claim shown in ``STATUS`` in its own cycle, and
                     ``ERR.LOCK_LOSS`` set by the aligner's lock loss event
``scw_wctl``         Entering word in a register, delay of one slot (six stages)
                     on the ``DEC`` values
``scw_wmem_seg.N``   Entering word moved from segment 0 to the window control
``scw_ohp``          Marking of blocks that end in a termination position
``scw_enc``          Lane table and accumulator reads kept within their arrays
``scw_txfrm``        Client FIFO built of 64-word macros, gearbox word tables
                     that cover every count of the word counter
===================  ==============================================================

The entering word took 5,120 registers out of segment 0 and added 4,516 to the
window control, whose worst slack rose from 13.6 ps to 233.1 ps, on a path
from the frame index register to the ``rxctl.claim`` port. Segments 1 to 12
came out exactly as before, and ``scw_regs``, ``scw_ohp`` and ``scw_enc``
moved by less than 0.5% in cells. With memories deeper than 64 words built of
64-word macros, ``scw_top`` went from 20 macros to 40 and ``scw_txfrm`` from 30
to 46, and their read selects added 663 and 1,728 cells. The gearbox word tables
added 12 cells to ``scw_txfrm``, whose worst slack fell from 45.3 ps to 9.0 ps
on a path of the last-frame CRC (``u_gear.g2_phase`` to ``to_enc.data``),
which the change does not touch.

The other rows are from earlier runs of ``make synth``. The RTL of
``scw_rxalign`` and ``scw_stat`` has not changed since then.
The only later change of the common package that they see is the loss of the
edge index from the lane type, a field that none of them read. The processor
rows are from the RTL before the zero check state became a package constant.
That change replaced a local constant of ``scw_proc`` by an equal one of the
package and leaves the logic as it was, but the rows were not measured on the
final RTL, because a full-size processor run needs more memory than these
runs could take.

The lane is 21.4 million cells by this sum, with 3.5 ps of worst slack by the
layout estimate. The figure is a sum of unit runs, not a run of the whole
build. The processors make 17.4 million cells of it, and the window storage
(``scw_wctl`` and the 13 segments) 3.4 million.

6 Timing Notes
==============

The constraints name the ports of ``scw_top`` alone, so the ports of a unit
that is synthesized as top carry no delays. Paths to and from them are timed
against a default budget of the estimate, and a unit's slack is meaningful for
paths between its registers. A black box without a Liberty view has its
outputs at 0.4 of the period and its inputs due at 0.6, so the slack of
``scw_top`` with its units left as instances is a guess at those pins.

The path from ``rst_n`` through the transmit reset to ``tx_data``, which
missed by 21.2 ps, no longer exists, because ``tx_data`` now comes from the
line register alone. The path of ``scw_wctl`` from the frame index register to the ``entry.word``
port, which had 9.5 ps at Z = 40, no longer exists, because the entering
word now comes from a register. Its worst path at Z = 40 has 299.9 ps.

The ideal slack is negative for ``scw_ohp``. Its paths run through nets of
high fan-out that are driven by small cells without buffers. The layout
estimate counts such nets as buffered, as repair after placement will do, and
meets them.

7 Not Run
=========

The following were not run or not completed:

- The whole reduced build as one run (``make synth-reduced``).
- Hold timing, which synthesis does not do.
- An equivalence check of any netlist against the RTL, other than the units
  of the Layout Results document.
- Layout, so no figure here includes a routed wire.
