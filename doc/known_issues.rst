============
Known Issues
============

1 Open and Accepted Items
=========================

Every missed target, failing test, unproved property and missing part of
release 1.1 is listed below, each with its reason. An accepted item stays as
it is by design. An open item is still to be closed.

.. list-table::
   :header-rows: 1
   :widths: 5 12 38 45

   * - No.
     - Status
     - Item
     - Reason
   * - 1
     - Accepted
     - The window keeps its posteriors, its entry delay and the row part of
       the check states in registers, not in SRAM macros.
     - Each posterior stream and the entry delay move many words a cycle
       through one port, and every lane reads the row part whole in every
       cycle (Functional Specification, sections 6.1 and 6.2). The entry
       delay now holds 18 words, which the choice was not weighed again
       for.
   * - 2
     - Accepted
     - A TX reset that cancels a switch can leave an arm at the receiving end
       (protocol check C3), and a second TX reset can put the termination
       zeros on a frame sent before it (C4). Under memory M the forced zeros
       cover M data positions and the last-frame CRC marks the M positions
       before them (Interface Specification, section 4.5).
     - C3 costs up to three frames only when an AW is also missed. C4 decodes
       one frame in a wrong context, which the syndrome check marks.
   * - 3
     - Accepted
     - A false AW hit is possible in the windows at shifts -63 to -47 and 495
       to 639, which hold 47 or more bits that the client steers
       (``align_hits`` cases of ``make -C dv/model test``, expected to fail).
     - No frame change within the requirements removes them: the rate 5/6
       frame has no spare overhead bit, and PRBS31 must restart each frame.
       Positions decoded at a false offset fail their syndromes and their
       blocks leave marked.
   * - 4
     - Accepted
     - Each memory-2 reference profile has one word that cannot be recovered
       when it is erased alone: word 3 at rate 5/6 and word 4 at rate 7/8.
       Zero LLRs over that word in mid-chain leave five positions
       uncorrectable, and 5 blocks leave marked at Z = 40, 16 or 18 at
       Z = 160, none lost and none wrong unmarked (one-word erasure check of
       ``make -C dv/model test``, expected to fail).
     - The two tables are those of release 1.0, whose decoded values must stay
       as they are. The memory-3 profiles were designed with the one-word
       erasure rule of the Reference Profiles datasheet and pass it, and
       firmware can load any other legal profile.
   * - 5
     - Open
     - ``.ci/run`` misses the half-hour aim on two cores. A clean clone of
       commit ``6e4df4f`` held to two cores of this machine passed every check
       in 5,627 s against 1,800 s, while the other six cores ran synthesis,
       layout and simulation. Later commits add 24 top-level tests and four
       proof tasks, and were not timed on two cores.
     - The time is processor time of the testbench builds, the top-level
       tests, the proofs and the mutant rows. No check is dropped or
       shortened to save time.
   * - 6
     - Open
     - The block order at the deframer is proved without bound only at
       Z = 40 and with the priming rule taken as given. At Z = 160, where
       several blocks end in one position, it is proved to 84 cycles from
       reset (``make formal-full``), and without the priming rule to 88
       cycles (``make formal``).
     - The Z = 160 tasks leave the lemmas of the unbounded proof out, because
       some of them hold only where no two blocks end in one position
       (Formal Proofs, section 5). Every block of every top-level test is
       checked for order by assertion.
   * - 7
     - Open
     - The window schedule is proved with one processor, and the conveyor
       reads, write-back taps and exit with two, so no proof covers three or
       more processors or the processors' arithmetic. Rule 5 is proved
       against the next frame's slot only where that frame's AW hit, or where
       no arm was offered or held.
     - The conveyor tasks of ``make formal`` prove the shared read cell, the
       tap that takes two write-backs with its one limit, and rule 5 (Formal
       Proofs, section 2.1). Builds with more processors and a missed AW with
       an arm are checked by the window testbench and the simulation runs of
       the bound assertions. The conveyor properties have no bound-assertion
       form.
   * - 8
     - Open
     - That the window's hold and the deframer's share of the slot-use bound
       meet is checked by assertion, not proved, and the window property
       ``release_free`` accepts any armed slot as a reason to stay in use.
     - The two parts are proved apart (``release_hold``, ``release_free`` and
       ``block_slot_time``). The assertion ``block_slot_in_use`` checks every
       block in simulation.
   * - 9
     - Open
     - The order proof's bounded task took 543 to 664 s of its 900 s limit
       on a loaded machine, and once ran out of it at step 85 of 88. The
       message model of the switch protocol took 281 s of its five minutes
       on the same machine.
     - Memory 3 made the order proof 12 cycles deeper and the switch model
       larger. A time-out fails the run, and the limits are kept.
   * - 10
     - Open
     - The later work of the requirements other than coupling memory 3 is
       not built.
     - The features after release 1.0 are added one at a time.
   * - 11
     - Open
     - The layout sign-off has no fan-out limit, one extraction for both
       corners and one timing view of the macros.
     - Neither the ASAP7 libraries nor the constraints set a fan-out limit,
       and the platform gives one set of RC rules and one macro view (Layout
       Results, section 8).
   * - 12
     - Open
     - The memory checks of the encoder and the framer (Verification
       Summary, section 4.1) run in the encoder and framer benches only. The
       top-level builds of ``make test`` compile no checker module, and the
       simulation runs of ``make formal`` compile only the window, slot and
       order checkers.
     - The checkers hold the memory rules of the Functional Specification at
       the units' own ports and state, and each was seen to fire on a planted
       fault in a copy. Binding every checker into the top-level builds would
       lengthen each build, which was not weighed.
   * - 13
     - Open
     - The layout of ``scw_proc.1`` does not close after three attempts. The
       second (commit ``f3b0a17``, ``make pnr-unit-scw_proc.1``) meets setup
       and hold at both corners (46.45 ps WC setup, 2.00 ps BC hold) and is
       proved equal to its RTL, but five pins miss the slew limit at WC, by
       up to 42.47 ps, and one at BC, by 3.48 ps. They are the far ends of
       one-load nets of 94 to 102 um along the die edge, whose slew after
       extraction is 1.5 to 2.6 times the global-route figure. The third
       (commit ``2fa4130``) buffered every wire over 60 um, which left
       -208.62 ps of setup on global routes, and its final report was lost to
       a full disk, so it has no sign-off figures (Layout Results, section 5).
     - Routing along the pin edge adds resistance that the global-route
       estimate does not see. Registers ahead of the lane select, or a wire
       limit in the edge rows only, were not tried.
   * - 14
     - Open
     - While an allowance for a loss, reset or burst is open, the block
       scoreboard does not judge a gap that corrupt marked blocks could
       cover. Where the model has no trust verdict for a block's frame, or
       the block cannot be placed in a model frame, a missing block counts as
       lost.
     - The model judges no frame of a loss or reset window, nor a frame cut
       by one, to its last position. Every delivered block is still compared
       with the model block for block.
   * - 15
     - Open
     - The equivalence check of the routed ``scw_regs`` took 3,289 s of its
       3,600 s budget on a loaded machine, against 45 s in release 1.0, and
       the BC hold slack of ``scw_proc.1`` is 2.00 ps.
     - The cause of the longer check is not found. A check that ends with no
       answer fails the unit, and the budget is kept.
   * - 16
     - Open
     - The layout of ``scw_wmem`` has no finished run on the memory-3 RTL
       after four attempts. The first stopped at pin placement, because its
       32,799 pins did not fit the edge of a die at 40 % utilization, the
       second was stopped in global placement on a loaded machine, and the
       third stopped in hold repair after the clock tree at the flow's buffer
       limit. The fourth (commit ``6fca621``, ``make pnr-unit-scw_wmem``)
       ended that repair with 227,223 hold cells and 2,745 ends short, and
       after global routing 65 ends still missed hold, by up to 150.78 ps, the
       worst at a write-back cell. Its final report was lost to a full disk,
       so it has no sign-off figures (Layout Results, section 8).
     - Every conveyor stage needs hold cells for the 50 ps clock uncertainty,
       and every input path up to 580 ps against a clock tree latency of 340
       to 642 ps. At the write-back adders a hold cell costs setup, because
       short and long paths from ``wb_delta`` and ``wb_valid`` share the
       adder. Registering the write-back inputs was not tried. The unit
       closed in release 1.0 with 40.04 ps of WC setup slack.
   * - 17
     - Open
     - An arm that the deframer vote has made, while it waits its four slots
       before window entry, neither holds its slot in ``RX_IN_USE`` nor shows
       in ``STATUS.RX_ARMED``. The model does the same. The Interface
       Specification (section 2.5) does not say whether such an arm holds
       the slot.
     - Found by reading the window control, with no failing case. The arm
       follows frames that the far end sent under the slot, and section 2.5
       already asks firmware not to rewrite a slot that the far end may still
       be receiving.
