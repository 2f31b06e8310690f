============
Known Issues
============

1 Open Items
============

Every missed target, failing test, open fault and missing part of the lane is
listed below with its reason. A release needs all of them closed except those
marked as accepted.

.. list-table::
   :header-rows: 1
   :widths: 5 40 55

   * - No.
     - Item
     - Reason
   * - 1
     - Closed. ``make coverage`` had not been measured with the test plan's cover
       points.
     - The unit benches and the top-level tests at Z = 40 reach 100.0% of the
       RTL's lines and 99.0% of its branch arms, and all 74 cover points are
       hit (``make coverage``). Verilator counts the statements of procedural
       blocks and the arms of if and case statements, not continuous
       assignments or the terms of an expression, and code that no bench
       elaborates is not counted.
   * - 2
     - Closed. ``make formal`` proved the client block order at the deframer
       only to a depth of 76 cycles from reset.
     - The order prove task now closes by k-induction over 3 steps with 70
       lemmas of the deframer's state, with bitwuzla in 108 s
       (``make formal``). It takes as given that a delivered frame follows a
       valid frame (Functional Specification, section 5.2), and the bmc task
       checks the case without that rule to 76 cycles from reset. The proof
       runs at Z = 40, where no two blocks end in one position. Positions in
       which several blocks end (Z = 160) are proved to 72 cycles from reset
       only, by a task outside CI (``make formal-full``). The Formal Proofs
       document
       (section 5) lists the attempts that did not close. The window proof
       runs with one processor and assumes the aligner's delivery rules.
       With two load engine lemmas the slot profile task closes its
       induction in 4 steps and took 92 s, where it took 771 s (436 s on a
       quieter machine) and, in a run made the same way as the 92 s one, was
       stopped by the 900 s limit.
   * - 3
     - Every layout unit closes in its own run, but ``make pnr`` was not run
       from start to end.
     - ``scw_regs``, ``scw_rxalign``, ``scw_ohp``, ``scw_stat``, ``scw_wctl``,
       ``scw_wmem``, ``scw_proc.0``, ``scw_proc.1``, ``scw_txfrm`` and
       ``scw_enc`` route with no DRC violation and no unrouted net, meet
       setup and hold at the WC and BC
       corners, and their routed netlists are proved equal to their RTL
       (``make pnr-unit-UNIT``). ``scw_wctl`` and ``scw_proc.1`` were run on
       commit ``93318bc``, with hold repair continued after the clock tree,
       and ``scw_proc.1`` also with the platform's hold buffers, a placement
       density of 0.45 and a setup margin of 50 ps. ``scw_wmem`` closes on
       its fifth run, on commit ``a193efe``, with the hold repair, density
       and setup margin of ``scw_proc.1`` and a hold margin of 20 ps. Its
       routed netlist has 78 hold cells above their output slew limit, which
       the report check does not read, and the other units were not examined
       for slew. ``scw_enc`` closes on the RTL in which every read of its
       lane table and accumulators stays within its array, and
       ``scw_txfrm`` on the RTL in which its gearbox tables cover every count
       of the word counter. Both are synthesized with their registers kept
       as the RTL names them. The synthesized reduced top passes
       ``regs_basic_z40p3``,
       ``e2e_awgn_z40p3`` and the reset check from unknown state
       (``make pnr-netlist-synth``, ``make pnr-netlist-test``,
       ``make pnr-netlist-reset``). ``scw_wmem`` was laid out on commit
       ``a193efe``, which builds every memory deeper than 64 words from
       64-word macros. The earlier runs of ``scw_txfrm`` and ``scw_wmem`` with
       128x64 macros left 625 and 261 DRC violations at the macro pins. The
       units were laid out one at a time, some on earlier RTL, and the
       Layout Results document gives every figure and the RTL each unit was
       run on.
   * - 4
     - The reduced build is 1,419,060 cells by the sum of its units, against a
       budget of 1,200,000 (``make synth-units``, with six units from
       ``make synth-part-reduced-UNIT``).
     - Every unit is below the 400,000-cell limit for a layout alone and has
       positive slack at 384 MHz. The largest are check processors 1 and 2
       (355,737 cells each), processor 0 (255,284) and the window memory
       (231,361). The processor was reworked twice (place-ordered signs and
       lane tables, then shorter pipelines with the sign delay lines in
       macros) and came down from about 535,000 cells. Its minimum trees, the
       three message look-ups, the shifters and the registers (a flip-flop and
       an inverter each) make most of the rest. The budget is missed.
   * - 5
     - Closed. ``make synth`` of the full build did not finish.
     - The full build cannot be flattened in 24 GB, so ``make synth`` now sums
       the distinct full-size units, each counted as often as it is
       instantiated. The lane is 21,376,700 cells by that sum, with 3.5 ps of
       worst slack by the layout estimate (``make synth``, with ``scw_top``,
       ``scw_regs``, ``scw_wctl``, ``scw_ohp``, ``scw_enc``, ``scw_txfrm`` and
       the window memory segments from ``make synth-part-full-UNIT`` on the final RTL).
       The figure is a sum of unit runs, not a run of the whole build. The
       processor rows predate a change of ``scw_proc`` that left its logic as
       it was, and were not run again, because a full-size processor run
       needs more memory than those runs could take.
   * - 6
     - Closed. ``pslverr`` missed 2,604 ps by 3.4 ps in the reduced build.
     - The refusal is now decided in the setup phase and ``pslverr`` comes
       from a flip-flop. With the port delays on the unit pins
       (``make synth-part-reduced-scw_regs SYNTH_SDC=syn/scw_unit.sdc``) no
       path fails. The worst path has 285.1 ps to spare, and by the layout
       estimate the latest path is the reset to ``pready`` wire, with 18.0 ps.
       Before the edge index left the lane tables these were 157.9 ps and
       37.6 ps. The loss is on the reset to ``pready`` wire alone, where
       synthesis now drives ``pready`` from a reset inverter that it shares
       with many other loads. The whole reduced build has not been
       synthesized again.
   * - 7
     - Closed. ``scw_ohp`` and ``scw_txfrm`` missed the clock with an ideal
       clock and no buffering (``make synth-units``).
     - The misses were on nets of high fan-out driven by small cells, which
       the synthesis layout estimate buffers. Both units now close in layout
       at WC and BC (``make pnr-unit-scw_ohp``, ``make pnr-unit-scw_txfrm``).
       ``scw_ohp`` still misses with an ideal clock and no buffering, and
       ``scw_txfrm`` has 436.5 ps of ideal slack with the 64-word macros and
       gearbox tables of its latest RTL (``make synth-part-reduced-scw_txfrm``).
   * - 8
     - Closed. A zero-LLR burst over position 0 of a frame lost that frame's
       blocks.
     - With an untrusted overhead a slot is now selected when its valid-map
       bit left the window as a one or as a zero bit, and every selected
       block is delivered and marked. ``zero_burst_pos0``, ``zero_burst_frame``
       and ``zero_burst_pos0to1`` pass with no allowance.
   * - 9
     - Closed. After a valid frame and an invalid one without loss of lock, the
       last blocks of the valid frame waited for the next valid positions.
     - The deframer now judges every exit slot, valid or not, so a position is
       judged two slots after it leaves whatever follows it. ``exit_latency``
       passes with a worst latency of 285 cycles. In ``exit_latency_unann``
       the next frame changes slot without an announcement, so positions 10
       and 11 of the last full frame enter as termination positions. The
       blocks that reach into them leave in order and marked, and the test
       checks that every block sent leaves once, equal or marked.
   * - 10
     - A TX reset that cancels a switch leaves an arm at the receiving end
       (protocol check C3). A second TX reset can mark termination zeros on a
       frame sent before it (C4).
     - Accepted. C3 costs up to three frames only when an AW is also missed.
       C4 decodes one frame in a wrong context, which the syndrome check
       marks.
   * - 11
     - Accepted. A false alignment-word hit is possible near the frame start,
       in the windows at shifts -63 to -47 and 495 to 639 (``align_hits``
       cases of ``make -C dv/model test``, expected to fail).
     - Over every value of the slot, announcement, countdown, last-frame and
       valid-map fields, no window of fixed bits comes nearer than 17 bits to
       the AW or its complement (shift 7), also over an idle frame, at Z = 160
       and Z = 40 and both rates. The windows listed hold 47 or more bits that
       the client steers: the parity ending the previous frame, or the payload
       of block slot 0. Because PRBS31 restarts each frame, a client that
       repeats a suitable block in every frame can give a hit that recurs at
       the same offset, and the aligner can then lock there and hold it while
       the client repeats. The misaligned positions then fail their syndrome
       checks, so the blocks that leave are marked. The frame is not
       changed. The first line word at Z = 160 holds 128 bits of block slot 0,
       the rate 5/6 frame has no spare bit for a longer overhead (12KZ - 512 is
       exactly 37 blocks), and the scrambler must stay frame-synchronous
       because the receiver descrambles LLRs before decoding. The same holds
       for a window of payload anywhere in the frame.
   * - 12
     - Closed. The testbench took the window entry delay from the design's
       first delivery in each test instead of from the Interface
       Specification.
     - The testbench now places window entry 18 cycles after the closing
       word of a position's aligned word 0, which is the tag cycle of the
       Interface Specification (section 2.2) and one slot, and holds every
       delivery to it with the exit timing of section 2.5, the first
       delivery included. Every ``STATUS`` read is compared with the model's
       ``RX_IN_USE`` under the same delay, also in tests that deliver no
       block. All tests of the Z = 40 builds pass (``make test-top``,
       ``make tb-test BUILD_NAME=z40p12_rxonly`` and
       ``make tb-test BUILD_NAME=z40p3``), and the four tests at Z = 160
       were not run again. With the delay moved by one cycle either way in
       a copy of the testbench, ``e2e_awgn_56_i12`` and ``status_fields``
       fail on every delivery, and so do ``switch_min`` and
       ``switch_leads`` with the delay one cycle earlier. What the
       ``STATUS`` reads find of such a move is given in item 20. A copy in
       which the line records each frame's closing word one cycle late
       fails ``e2e_awgn_56_i12`` on every delivery. The release after a
       loss of lock or an RX reset has no cycle in the specification, so
       ``RX_IN_USE`` is not compared from the loss or the first reset cycle
       until the slot would have been released without it. The cycles in
       which a vote arm holds its slot are not compared either, from the
       last input that the arm depends on to the claim of its target.
       ``ERR.UNCORR``, ``ERR.LOCK_LOSS``, ``ERR.UNANNOUNCED`` and
       ``ERR.RX_SLOT_INV`` are compared in every ``ERR`` read with the bits
       set before its setup cycle and since the last write of 1.
   * - 13
     - Closed. The tests ``slot_claim_write``, ``slot_claim_load``,
       ``exit_latency_unann``, ``arm_commit``, ``switch_dec_change``,
       ``switch_min``, ``switch_leads`` and ``status_fields`` failed.
     - A receive claim now shows in ``STATUS.RX_IN_USE`` in its own cycle, a
       selected block that reaches into a termination position leaves marked
       (Functional Specification, section 5.4), the testbench checks an arm
       in its setup cycle (Interface Specification, section 2.7), and the
       window control takes the ``DEC`` values of each position's tag cycle
       (Interface Specification, section 2.2). The model compares
       ``STATUS.RX_IN_USE`` by the release cycle of section 2.5. All eight
       tests pass.
   * - 14
     - The CI run misses the half-hour aim on two cores.
     - On a clean clone of the tree before the random tests were added, held
       to two cores of a shared machine, ``.ci/run`` took 3,675 s and 6,866 s
       of processor time, against the aim of 1,800 s. A run on six cores took
       1,832 s. The 16 top-level tests added since then take about 13
       minutes of processor time more, and the run on two cores was not
       measured again. The checks
       of all six targets share one list, every generated C++ file is
       compiled alone so that mutant copies hit the compiler cache, and the
       mutant equivalence proofs are recorded so that CI does not repeat
       them. What is left is processor time: the two top-level testbench
       builds, the top-level tests, the proofs and the mutant rows. No check
       was dropped or shortened to save time.
   * - 15
     - Closed. The proof of mutant M19 held under the processor's slot timing
       only.
     - The row of M19 left the mutant table when the processor rework removed
       its line.
   * - 16
     - The window keeps its posteriors, its entry delay and the row part of the
       check states in registers.
     - The requirements place channel LLRs, posteriors and compressed check
       messages in banked SRAM macros. Only the channel sign store and the
       sign delay lines of the check processors are in macros. The reasons are
       given in the Functional Specification (sections 6.1 and 6.2): each
       posterior stream and the entry delay move many words a cycle through
       one port and would fill a macro to 6 or 12 of its words, and every lane
       reads the row part whole in every cycle.
   * - 17
     - Closed. A slot could be rewritten while the last blocks that used it
       were still on their way to the client port.
     - The window memory now keeps a slot in use for four slots after its
       last exit word. The last block of a position leaves the client port
       at most 23 cycles after that word, so the slot stays in use at least
       one cycle longer (Interface Specification, section 2.5). The
       deframer's part of the bound is proved at Z = 40 by
       ``block_slot_time`` (``make formal``): every block leaves the client
       port exactly 20 cycles after the last cycle of the exit slot that
       holds its last bit. Where several blocks end in one position
       (Z = 160), each further block leaves one cycle later, which is proved
       to 72 cycles from reset only (``make formal-full``). The window
       memory's part of the bound is not proved. The assertion
       ``block_slot_in_use`` checks every block in the simulation runs of
       ``make formal``, and the ``exit_latency`` run among them reaches the
       case that sets the bound (Formal Proofs, section 6).
   * - 18
     - Closed. Bench cases for three findings of the storage review were not
       written.
     - The window bench now flushes in each phase of a slot and receives
       negative LLRs in termination positions, and the processor bench runs
       a masked row block followed by unmasked ones. Both benches pass
       (``make -C dv/unit/wmem test`` and ``make -C dv/unit/proc test``).
   * - 19
     - Closed. The lane tables held an edge index that no unit read.
     - The edge index left the lane tables. The register block is 33,312
       cells and 8,016 flip-flops in the reduced build, down from 37,421 and
       9,360 (``make synth-part-reduced-scw_regs``).
   * - 20
     - Closed. A ``STATUS`` read found a receive claim or release that was
       one cycle off only when its setup cycle fell in the cycle between
       the two, and ``status_fields`` learnt the lag of the TX fields.
     - ``status_edges_before`` and ``status_edges_on`` read ``STATUS`` back
       to back across the first claim after lock and across the release of
       the old slot after a switch, with the setup cycle of one read in the
       cycle before each change or in the change itself, as the model gives
       them. ``slot_claim_write`` and ``slot_claim_load`` take the claim
       cycle from the closing word of the model's aligner and judge every
       read and write by it. ``status_fields`` compares the TX fields of each
       read with the transmit model in its setup cycle (Interface
       Specification, section 2). All 42 tests of the
       Z = 40 build with 12 processors pass (``make test-top``), and so do
       the four assertion runs of ``make formal-sim``. The other builds were
       not run again.
   * - 21
     - Closed. An RX reset in lock set ``ERR.LOCK_LOSS``.
     - The register block set the bit whenever the lock fell, which an RX
       reset or ``RX_EN`` at 0 also causes, while LOCK_LOSS counts only a
       loss after missed alignment words. The bit is now set by the
       aligner's lock loss event, the one that LOCK_LOSS counts, which the
       aligner passes to the register block with its lock state (Interface
       Specification, sections 2.4 and 2.6). ``rx_reset_err`` and
       ``random_ops_mix`` pass, as do ``resets_rx_srst``,
       ``reset_traffic_rx``, ``relock``, ``err_irq``, ``status_fields``,
       ``switch_lost_lock``, ``random_ops_lock`` and ``random_ops_rxreset``.
       The register bench checks that a falling lock alone leaves the bit
       clear, and the aligner bench compares the event with the expected
       losses.
   * - 22
     - Closed. Blocks of a frame of gap words seemed to leave the client port
       6 to 12 cycles late in ``random_ops_restart``.
     - The design delivers them at the cycles of the Interface Specification
       (section 2.5). A trace of the deframer showed block 0 of the frame
       whose word 0 closes at cycle 3832 leaving at 4115, E + 20 of its
       position. The testbench had matched an erased block that the model
       marked at risk at an earlier flush (frame 7, block 2) to that
       delivery, because both were all zeros, and labelled every later
       delivery as the block before it. A block that the model marks at risk
       is now taken only from a delivery within one slot of its exit cycle.
       The frames that the aligner enters in lock after the source stopped
       hold no source frame for the line to mark, and the line cross-check
       now accepts them on the grid of the last source frame, counts them
       and still times their deliveries.
   * - 23
     - Closed. An erased frame just after a relock seemed to deliver one
       block fewer than the model in ``random_ops_client``.
     - The design delivers all 9 block slots of that frame, marked, at the
       cycles of the Interface Specification (section 2.5), which a trace of
       the deframer showed. The mismatch came from the same matching fault
       of the testbench as item 22: two blocks of an earlier erased frame
       (word 0 closing at 2230) were dropped at a loss-of-lock flush, as the
       Functional Specification allows (section 5.6), and the model's
       at-risk copy of one of them was matched to block 0 of the later
       erased frame, which shifted every later pairing by one.
