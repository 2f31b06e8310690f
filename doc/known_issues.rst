============
Known Issues
============

1 Open and Accepted Items
=========================

Every missed target, failing test, unproved property and missing part of
release 1.2 is listed below, each with its reason. An accepted item stays as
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
     - ``.ci/run`` on two cores takes 2,571 s, within the limit of 3,600 s
       but above the aim of 1,800 s. The run was made on a clean clone of
       commit ``5fde567`` held to two cores (``taskset -c 0,1``,
       ``CI=true``, an empty HOME), and its 274 checks passed in 5,106 s of
       processor time. A run of the same commit on the other six cores
       shared the machine's memory and disk.
     - The checks need about 5,100 s of processor time, so two cores cannot
       end them in half an hour. The two top-level bench builds take 431 s
       and 421 s, the model 252 s and ``align_offsets`` 177 s, and the 194
       top-level entries, 46 mutant rows and the proofs with their simulator
       runs take most of the rest. The duplicate-logic search of the bench
       conversion, which took 290 s of the Z = 40 build with 12 processors
       and found nothing, is turned off (``make tb-build BUILD_NAME=z40p12``).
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
     - The later work of the requirements other than coupling memory 3 and
       early stopping is not built: the hard-decision outer code, four-lane
       striping with deskew and the soft-output export.
     - The features after release 1.0 are added one at a time.
   * - 11
     - Open
     - The layout sign-off has no fan-out limit, one extraction for both
       corners and one timing view of the macros.
     - Neither the ASAP7 libraries nor the constraints set a fan-out limit,
       and the platform gives one set of RC rules and one macro view (Layout
       Results, section 9).
   * - 12
     - Open
     - A mutant row of the register and window benches runs their builds
       one after another and stops at the first that fails its test, so a
       build error in a later part of a killed row is not seen.
     - The row still counts only a test that fails after a clean build of
       what it ran, and a survivor runs every part.
   * - 13
     - Open
     - While an allowance for a loss, reset or burst is open, the block
       scoreboard does not judge a gap that corrupt marked blocks could
       cover. Where the model has no trust verdict for a block's frame, or
       the block cannot be placed in a model frame, a missing block counts as
       lost.
     - The model judges no frame of a loss or reset window, nor a frame cut
       by one, to its last position. Every delivered block is still compared
       with the model block for block.
   * - 14
     - Open
     - The reset gates of ``scw_top`` leave combinational paths from
       ``rst_n`` and from the RX reset of ``scw_regs`` to ``m_axis_tvalid``,
       ``s_axis_tready`` and ``tx_valid``. With the units as black boxes
       they meet the clock only when the reduced top is synthesized at the
       highest effort, with 4.9 ps. The flat top that ``make pnr``
       synthesizes meets it with 16 ps by the same estimate, on the path
       from ``rst_n`` to ``tx_valid`` (commit ``29a0a01``).
     - A register after each reset gate would end these paths inside the
       top, at one cycle of output latency, which the Interface
       Specification's reset timing would have to state.
   * - 15
     - Open
     - The cause of the equivalence check of the routed ``scw_regs`` that
       took 3,289 s of its 3,600 s budget on a loaded machine is not found.
       The same layout, run again under the old constraints, gave the same
       netlist, and its check took 173 s of processor time. Under the
       present constraints it takes 77 s.
     - The check's options and the unit's settings are those of the slow
       run. A check that ends with no answer fails the unit, and the budget
       is kept.
   * - 16
     - Open
     - The release of a voted arm while it waits in the deframer is run at
       the top level only at 12 processors, and ``make coverage`` was not
       run with the separate TX and receive switch cover groups.
     - At 3 processors the fourth missed alignment word after a line gap
       comes after the arm reaches window entry, so only the RX reset case
       could be run there. The eight switch bins were each found hit in the
       coverage files of the ``switch``, ``switch_m2_m3_min``,
       ``switch_m3_m3`` and ``arm_*`` entries (Verification Summary,
       section 5).
   * - 17
     - Open
     - The gate-enable proof covers the processor's control
       (``scw_proc_ctl``) only. Which gated clock each register takes, and
       the data that a gated bank holds, are checked by the processor bench,
       the bound checker and the top-level tests, not proved.
     - The datapath of a processor is far past the size that the proofs
       reach. A bank on a wrong gate or without its load enable changes
       decoded values, which the bench and every top-level test compare with
       the model (Formal Proofs, section 8).
   * - 18
     - Open
     - No proof reaches a stopped row-block record. The window proof drives
       the processors' satisfied flags freely, but at two processors a
       stopped record shows only at the exit, beyond the cover depth.
     - The record rule of the Functional Specification, section 5.9, is
       checked by the window bench's own reference and by the bound
       assertions that a stop stays set and that a processor that did not
       read a row block sets no flag for it.
   * - 19
     - Open
     - After a flush on loss of lock or an RX reset, the model keeps both
       ``RX_IN_USE`` bits set for the whole flush horizon, also for a slot
       that no frame used, so the tests of a voted arm released by the
       flush compare the target slot's bit with ``RX_ARMED`` instead.
     - The Interface Specification, section 2.5, bounds the hold from the
       last block of each slot, which the model does not track per slot
       across a flush. Every other ``STATUS`` field is compared on every
       read.
   * - 20
     - Open
     - ``arm_repeat_miss_z40p3`` and ``arm_repeat_miss_m3_z40p3`` fail their
       port check and are marked as expected to fail. With 11 of the 64 AW
       LLRs of the target frame negated on a line of magnitude 10, the
       target frame's 9 blocks leave marked and ``UNCORR_POS`` rises by 3
       (memory 2) or 4 (memory 3). No block is lost, and every block and
       counter matches the model.
     - The error is beyond what 3 iterations of the rate 7/8 reference
       profiles correct in position 0. The model marks the same error in
       mid-chain with no switch as well (5 or 7 positions), and corrects it
       from 5 iterations under memory 2 and 7 under memory 3. The
       ``arm_repeat_weak`` entries miss the same AW with wrong signs of
       magnitude 1 and lose and mark nothing.
   * - 21
     - Open
     - A record of an exit slot that no frame entered also reaches the vote,
       with a stale frame index. No assertion checks that this happens only
       while the vote is clear.
     - Such records come only from a gap, a loss of lock or a reset, which
       clear the vote one cycle later, and the window is in order, so they
       leave before the first frame that can vote (read from the design, not
       run). The rule of the Functional Specification, section 5.5, names
       only frames that entered.
