=================
Synthesis Results
=================

The lane is synthesized for the slow corner of ASAP7 (SS, 0.63 V, 100 C) with
the RVT standard cells, against one clock of 2,604 ps (384 MHz). The figures
below come from the synthesis estimate of the layout, which adds the clock
tree, wires from a rough placement and buffers at the ports. No layout stands
behind them.

1 Setup
=======

The design is read from the file list of its build, less the simulation models
of the macros. Every ``fakeregfile`` macro that the RAM wrapper instantiates
stays a library cell and is timed from the ASAP7 platform's Liberty view of
it. The platform's don't-use cells are barred (the ``x1p`` and ``xp`` sizes,
scan flip-flops and clock gates). The constraints are those of
``syn/scw.sdc``. The synthesis commands and their options are kept in
``tools/``.

The make targets are listed below. Each one writes its netlist, reports and a
``summary.txt`` into its own folder below ``build/synth``.

=================================  ===============  ====================================  ==================
Target                             Top              Build                                 Folder
=================================  ===============  ====================================  ==================
``make synth``                     ``scw_top``      full (Z = 160, 12 processors)         ``full``
``make synth-reduced``             ``scw_top``      reduced (Z = 40, 3 processors)        ``reduced``
``make synth-rxonly``              ``scw_top``      receive only (Z = 160)                ``rxonly``
``make synth-units``               each unit        reduced                               ``reduced-UNIT``
``make synth-units-full``          each unit        full, with the decoder taken apart    ``full-UNIT``
``make synth-unit-BUILD-UNIT``     one unit         ``reduced`` or ``full``               ``BUILD-UNIT``
=================================  ===============  ====================================  ==================

The fields of the summary are listed below.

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
==========================  ==================================================================

2 Whole Design
==============

The figures of the whole design are listed below.

=======  ========================  =============  =========  ======  ==========  ==========  ==========================
Build    Target                    Cells          Registers  Macros  Area (um2)  Slack (ps)  Worst path
=======  ========================  =============  =========  ======  ==========  ==========  ==========================
reduced  ``make synth-reduced``    2,399,486      367,754    67      344,144     -3.4        ``rst_n`` to ``pslverr``
full     ``make synth``            not completed
=======  ========================  =============  =========  ======  ==========  ==========  ==========================

The reduced build misses the clock on one path, from ``rst_n`` to
``pslverr``. That path runs through logic from port to port, and the input and
output delays of the constraints take 80% of the period from it. The worst
path between registers has 89 ps to spare (``u_stat.u_dec.count``).

The full build did not finish. Its run was stopped at 13 GB of memory, after
273 s, while it was still in word-level optimization and before any cell was
mapped. One full-size processor alone takes 8.6 GB and gives 2.6 million
cells, so the whole build is estimated at about 39 million cells. At the
memory per cell of the processor run, that is several times the 24 GB of the
machine on which it was tried, so the full build is given unit by unit in
section 4.

3 Units of the Reduced Build
============================

The units of the reduced build are listed below. Each was synthesized as top
from ``rtl/scw_reduced.f`` by ``make synth-unit-reduced-UNIT`` (all of them by
``make synth-units``).

===============  ==========  =========  ======  ==========  ==========  ==========
Unit             Cells       Registers  Macros  Area (um2)  Slack (ps)  Ideal (ps)
===============  ==========  =========  ======  ==========  ==========  ==========
``scw_regs``     37,881      9,349      0       5,395       561.6       666.0
``scw_rxalign``  45,819      10,289     0       6,751       283.1       275.8
``scw_dec``      2,184,960   330,248    24      308,140     37.5        365.1
``scw_ohp``      39,821      6,473      23      7,488       427.1       -571.8
``scw_stat``     4,261       1,088      0       580         143.6       34.1
``scw_txfrm``    19,851      5,013      20      7,768       5.8         -309.7
``scw_enc``      49,248      5,402      0       6,601       667.5       556.2
===============  ==========  =========  ======  ==========  ==========  ==========

4 Units of the Full Build
=========================

The units of the full build are listed below. Each was synthesized as top from
``rtl/scw_full.f`` by ``make synth-unit-full-UNIT`` (all of them by ``make
synth-units-full``). The decoder is too large for one run, so its parts were
synthesized alone. ``scw_proc`` was built with ``PROC_INDEX`` = 1 and stands
for processors 1 to 11, and ``scw_wmem_seg`` was built with ``SEG`` = 1 and
stands for segments 1 to 12 of the window memory.

==================  ==========  =========  ======  ==========  ==========  ==========
Unit                Cells       Registers  Macros  Area (um2)  Slack (ps)  Ideal (ps)
==================  ==========  =========  ======  ==========  ==========  ==========
``scw_regs``        37,993      9,351      0       5,412       446.6       621.1
``scw_rxalign``     194,742     40,162     0       28,169      42.0        497.1
``scw_wctl``        5,814       190        84      7,454       107.0       403.9
``scw_wmem_seg``    574,036     115,298    0       81,169      2.2         879.7
``scw_proc``        2,619,676   335,048    0       359,189     2.9         203.3
``scw_ohp``         126,516     15,091     23      18,901      519.6       -533.8
``scw_stat``        6,480       1,664      0       884         135.2       -6.1
``scw_txfrm``       30,508      6,939      30      10,237      7.1         -292.9
``scw_enc``         165,623     10,202     14      22,577      187.4       401.6
==================  ==========  =========  ======  ==========  ==========  ==========

5 Timing Notes
==============

The constraints name the ports of ``scw_top`` alone, so the ports of a unit
that is synthesized as top carry no delays. Paths to and from them are timed
against a default budget of the estimate, and a unit's slack is meaningful for
paths between its registers. The worst paths of ``scw_wmem_seg`` (to
``rd_post``) and ``scw_wctl`` (to ``entry.word``) end at such ports.

Synthesis spends spare time on area, so a slack of a few picoseconds does not
by itself mark a long path. For ``scw_proc`` a build for speed was estimated
to leave about 1 ns spare. The paths with least slack are listed below, and
they must be watched after layout.

==================  ==========  ===============================================================
Unit                Slack (ps)  Path
==================  ==========  ===============================================================
``scw_wmem_seg``    2.2         ``phase_hot`` to the ``rd_post`` output
``scw_proc``        2.9         ``tag_phase`` to ``u_cnp.wb_old_q``
``scw_txfrm``       5.8         ``u_gear.g1_frame`` to ``u_fifo.unread`` (reduced)
``scw_txfrm``       7.1         ``u_gear.g2_pos`` to ``u_gear.to_enc.data`` (full)
``scw_rxalign``     42.0        ``offset`` to ``coarse`` (full)
==================  ==========  ===============================================================

The ideal slack is negative for ``scw_ohp`` and ``scw_txfrm`` in both builds,
for ``scw_stat`` at full size and for the reduced top (-642.4 ps, from
``u_ohp.u_asm.read_ptr``). Those paths run through nets of high fan-out that
are driven by small cells without buffers, such as an ``INVx1`` with 29 loads
and a slew of 1.8 ns in ``scw_ohp``. The layout estimate counts such nets as
buffered, as repair after placement will do, and meets them.

6 Not Run
=========

The following were not run or not completed:

- The full build as a whole (``make synth``), stopped for memory as given in
  section 2.
- Processor 0, window segment 0 and the logic of ``scw_wmem`` and ``scw_dec``
  outside the processors and segments, at full size.
- The receive-only build (``make synth-rxonly``).
- Hold timing, which synthesis does not do.
- An equivalence check of any netlist against the RTL.
- Layout, so no figure here includes a routed wire.
