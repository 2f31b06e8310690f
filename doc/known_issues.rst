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
     - ``make formal`` proves the window schedule and slot ownership only.
     - The order of client blocks at the deframer output has no proof and is
       checked only by the testbench against the model. The window proof runs
       with one processor and assumes the aligner's delivery rules. The time a
       slot stays in use after its last exit word, for the deframer, is not
       proved (item 17). The slot profile task took 771 s of its 900 s limit on a loaded
       machine (436 s on a quieter one), so a slower machine can end it as a
       time-out, which fails the target.
   * - 3
     - ``make pnr`` does not pass, and the decoder units are not laid out.
     - Four units of the reduced build close: ``scw_regs``, ``scw_rxalign``,
       ``scw_ohp`` and ``scw_stat`` route with no DRC violation and no unrouted
       net, meet setup and hold at the WC and BC corners, and their routed
       netlists are proved equal to their RTL (``make pnr-unit-UNIT``).
       ``scw_txfrm`` was stopped in detailed routing after two
       attempts, with at best 625 DRC violations around the pins of its
       128x64 register file macro. ``scw_enc`` routes clean and meets timing,
       but the equivalence check of its routed netlist gave no answer. The
       decoder units (``scw_wctl``, ``scw_wmem`` and the processors) were not
       laid out on the released RTL. A trial of ``scw_wctl`` missed WC setup
       by 24.07 ps on a path from its arm input to its entry output and BC
       hold by 27.61 ps on the entry delay registers. The rows of ``scw_regs``
       and ``scw_ohp`` were measured before the last changes of their RTL (the
       slot claim, the lane tables without edge index, and the judging of
       exit slots). The
       synthesized reduced top of the released RTL passes
       ``regs_basic_z40p3``, ``e2e_awgn_z40p3`` and the reset check from
       unknown state (``make pnr-netlist``). The Layout Results document gives
       every figure.
   * - 4
     - The reduced build is 1,416,903 cells by the sum of its units, against a
       budget of 1,200,000 (``make synth-units``, with ``scw_regs`` from
       ``make synth-part-reduced-scw_regs``).
     - Every unit is below the 400,000-cell limit for a layout alone and has
       positive slack at 384 MHz. The largest are check processors 1 and 2
       (355,737 cells each), processor 0 (255,284) and the window memory
       (233,736). The processor was reworked twice (place-ordered signs and
       lane tables, then shorter pipelines with the sign delay lines in
       macros) and came down from about 535,000 cells. Its minimum trees, the
       three message look-ups, the shifters and the registers (a flip-flop and
       an inverter each) make most of the rest. The budget is missed.
   * - 5
     - Closed. ``make synth`` of the full build did not finish.
     - The full build cannot be flattened in 24 GB, so ``make synth`` now sums
       the distinct full-size units, each counted as often as it is
       instantiated. The lane is 21,375,022 cells by that sum, with 3.5 ps of
       worst slack by the layout estimate. The figure is a sum of unit runs,
       not a run of the whole build.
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
     - ``scw_ohp`` and ``scw_txfrm`` miss the clock with an ideal clock and no
       buffering (``make synth-units``).
     - High fan-out nets driven by small cells. The synthesis layout estimate
       buffers them and meets timing, but no layout confirms it.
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
     - The Interface Specification does not give the cycle in which a word
       enters the window, counted from its input word at ``rx_llr``.
     - The claim of a slot, the release of a slot and the timing of every
       delivery are given from window entry (Interface Specification,
       section 2.5). The testbench takes the entry delay from the first
       delivery of a test, where the first block whose last bit lies in a
       position must leave 20 cycles after the exit slot of that position.
       Every later delivery must keep that delay, and every ``STATUS`` read
       is compared with the model's ``RX_IN_USE`` under it. The design gives
       18 cycles after the closing word of aligned word 0 in
       ``status_fields``, ``switch_min`` and ``switch_leads``, one slot more
       than the window entry delay alone. The model does not state the
       delay itself, so a fault that moved the claim, the release and every
       delivery by the same amount would not be found. The release after a
       loss of lock or an RX reset has no cycle in the specification, so
       ``RX_IN_USE`` is not compared from the loss or the first reset cycle
       until the slot would have been released without it. The cycles in
       which a vote arm holds its slot are not compared either, from the
       last input that the arm depends on to the claim of its target.
       ``ERR.UNCORR``, ``ERR.LOCK_LOSS``, ``ERR.UNANNOUNCED`` and
       ``ERR.RX_SLOT_INV`` are compared in every ``ERR`` read with the bits
       set before its setup cycle and since the last write of 1.
   * - 13
     - The test ``switch_dec_change`` fails.
     - In ``switch_dec_change`` (seed 110) a ``DEC`` write that sets
       ``OFFSET`` 0 has its access cycle at cycle 2457, and word 0 of position
       0 of the next frame has its closing word at cycle 2446. It enters the
       window in cycle 2458 at the earliest, and in cycle 2464 by the entry
       delay that the deliveries of the other tests give (item 12), so it must
       take the new offset. The design gives it the old offset 2, and its row
       block falls in histogram bin 2 where the model has bin 1. When the
       model keys the change one input word later, it matches all 485
       snapshot words of the test. ``slot_claim_write`` and
       ``slot_claim_load`` pass, and ``STATUS.RX_IN_USE`` matches the model in
       every read compared in ``switch_min``, ``switch_leads`` and
       ``status_fields``, which pass.
   * - 14
     - The CI run takes longer than the half-hour aim on two cores.
     - On two shared cores under load, ``make test`` took 2,350 s and
       ``make mutants`` 1,400 s. The top-level tests run at about 60 cycles
       a second there, and ``align_offsets`` was cut by the runner's 900 s
       wall-clock limit after 330 s of processor time. A proof of
       equivalence runs again in ``make mutants`` when its inputs change,
       and the one of M9 alone takes longer than the aim.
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
       one cycle longer (Interface Specification, section 2.5). The bound
       follows from the deframer's fixed pipeline and is not proved. The
       assertion ``block_slot_in_use`` checks it for every block in the
       simulation runs of ``make formal``.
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
