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
limit or has a negative slack, and ``make synth-reduced`` when the build has a
negative slack. The limits are listed below.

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
from ``rtl/scw_reduced.f`` by ``make synth-units`` on commit ``70964f3``, which
runs ``make synth-part-reduced-UNIT`` for every unit of the partition and adds
them up with each unit counted as often as it is instantiated.

===================  =====  ==========  =========  ======  ==========  ==========  ==========
Unit                 Count  Cells       Registers  Macros  Area (um2)  Slack (ps)  Ideal (ps)
===================  =====  ==========  =========  ======  ==========  ==========  ==========
``scw_top``          1      16          0          0       1           6.3         387.0
``scw_regs``         1      33,504      8,015      0       4,764       463.1       623.8
``scw_rxalign``      1      45,723      10,289     0       6,733       427.8       425.6
``scw_wctl``         1      26,429      12,858     0       4,417       299.9       540.9
``scw_wmem``         1      231,361     90,346     6       37,154      432.8       1,200.8
``scw_proc.0``       1      255,393     27,722     28      34,013      10.2        -37.2
``scw_proc.1``       2      356,243     35,231     42      47,975      4.5         2.9
``scw_ohp``          1      39,918      6,548      23      7,522       534.7       -524.8
``scw_stat``         1      4,261       1,088      0       580         143.6       34.1
``scw_txfrm``        1      21,040      5,014      36      10,840      226.2       436.5
``scw_enc``          1      49,955      5,402      0       6,616       744.7       604.8
Sum                         1,420,086   237,744    177     208,589     4.5
===================  =====  ==========  =========  ======  ==========  ==========  ==========

Every unit is within the limit of 400,000 cells and has no negative slack by
the layout estimate. The check processors are most of the build, and each
stored bit costs two cells (the flip-flop and an inverter, because synthesis
keeps register polarity). The whole reduced build as one run
(``make synth-reduced``) was not run on this commit.

5 Full Build
============

The full build is given as the sum of its units, each synthesized alone from
``rtl/scw_full.f``, because the whole build cannot be flattened within the
memory of one run. ``make synth`` runs them one after another and adds them up
with each unit counted as often as it is instantiated, and it fails when a
summary is missing. Every unit below was run by ``make synth`` on commit
``70964f3``.

===================  =====  ==========  =========  ======  ==========  ==========  ==========
Unit                 Count  Cells       Registers  Macros  Area (um2)  Slack (ps)  Ideal (ps)
===================  =====  ==========  =========  ======  ==========  ==========  ==========
``scw_top``          1      7,938       1,484      40      10,281      86.4        212.2
``scw_regs``         1      33,558      8,015      0       4,776       320.4       473.7
``scw_rxalign``      1      194,783     40,162     0       28,182      193.7       484.2
``scw_wctl``         1      103,722     50,778     0       17,368      233.1       531.4
``scw_wmem_seg.0``   1      179,493     87,133     0       29,604      1,054.4     1,347.5
``scw_wmem_seg.1``   11     256,986     92,253     0       38,464      1,016.6     1,346.4
``scw_wmem_seg.12``  1      251,838     87,133     0       37,119      1,014.1     1,346.5
``scw_proc.0``       1      1,080,937   108,458    112     141,899     4.9         -4,729.7
``scw_proc.1``       11     1,487,176   138,527    168     198,567     11.6        -5,361.6
``scw_ohp``          1      127,120     15,166     23      18,982      654.3       -605.7
``scw_stat``         1      6,480       1,664      0       884         135.2       -6.1
``scw_txfrm``        1      32,248      6,940      46      13,357      9.0         416.4
``scw_enc``          1      165,490     10,202     14      22,563      308.0       401.6
Sum                         21,369,389  2,955,715  2,083   2,932,359   4.9
===================  =====  ==========  =========  ======  ==========  ==========  ==========

The lane is 21.4 million cells by this sum, with 4.9 ps of worst slack by the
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

The ideal slack is negative for ``scw_ohp``, for ``scw_stat`` at full size
and for the check processors. Their worst paths run through nets of high
fan-out that are driven by small cells without buffers, in the processors from
the write pointer of a sign delay line to the read address pins of its macros.
The layout estimate counts such nets as buffered, as repair after placement
will do, and meets them. The layout of the reduced units (Layout Results
document) confirms this for the reduced build.

7 Not Run
=========

The following were not run or not completed:

- The whole reduced build as one run (``make synth-reduced``).
- Hold timing, which synthesis does not do.
- An equivalence check of any netlist against the RTL, other than the units
  of the Layout Results document.
- Layout of the full build, so no full-size figure includes a routed wire.
