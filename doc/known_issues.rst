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
       proved (item 17). The slot profile task took 771 s of its 900 s limit
       on a loaded machine (436 s on a quieter one). Its run after the
       receive claim was merged into ``STATUS`` was cut by that limit, which
       fails the target, and a second run with the limit raised to 1,080 s
       was cut too. Whether the change or the machine's load made it slower
       is not known.
   * - 3
     - ``make pnr`` does not pass, and the decoder units are not laid out.
     - Four units of the reduced build close: ``scw_regs``, ``scw_rxalign``,
       ``scw_ohp`` and ``scw_stat`` route with no DRC violation and no unrouted
       net, meet setup and hold at the WC and BC corners, and their routed
       netlists are proved equal to their RTL (``make pnr-unit-UNIT``). The
       ``scw_regs`` row was measured before the last layout settings and must
       be run again. ``scw_txfrm`` was stopped in detailed routing after two
       attempts, with at best 625 DRC violations around the pins of its
       128x64 register file macro. ``scw_enc`` routes clean and meets timing,
       but the equivalence check of its routed netlist gave no answer. The
       decoder units (``scw_wctl``, ``scw_wmem`` and the processors) were not
       laid out on the released RTL. A trial of ``scw_wctl`` missed WC setup
       by 24.07 ps on a path from its arm input to its entry output and BC
       hold by 27.61 ps on the entry delay registers. The synthesized reduced
       top that passed ``regs_basic_z40p3`` and the reset check from unknown
       state was built from the RTL before the decoder rework. The Layout
       Results document gives every figure.
   * - 4
     - The reduced build is 1,421,012 cells by the sum of its units, against a
       budget of 1,200,000 (``make synth-units``).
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
       instantiated. The lane is 21,379,200 cells by that sum, with 3.5 ps of
       worst slack by the layout estimate. The figure is a sum of unit runs,
       not a run of the whole build.
   * - 6
     - Closed. ``pslverr`` missed 2,604 ps by 3.4 ps in the reduced build.
     - The refusal is now decided in the setup phase and ``pslverr`` comes
       from a flip-flop. With the port delays on the unit pins
       (``make synth-unit-reduced-scw_regs SYNTH_SDC=syn/scw_unit.sdc``) no
       path fails. The worst path has 157.9 ps to spare, and by the layout
       estimate the latest path is the reset to ``pready`` wire, with 37.6 ps.
       The whole reduced build has not been synthesized again.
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
     - Closed for a frame followed by an invalid one. After a valid frame and an
       invalid one without loss of lock, the last blocks of the valid frame
       waited for the next valid positions.
     - The deframer now judges every exit slot, valid or not, so a position is
       judged two slots after it leaves whatever follows it. ``exit_latency``
       passes with a worst latency of 285 cycles. The case in which the next
       frame changes slot without an announcement is item 13.
   * - 10
     - A TX reset that cancels a switch leaves an arm at the receiving end
       (protocol check C3). A second TX reset can mark termination zeros on a
       frame sent before it (C4).
     - Accepted. C3 costs up to three frames only when an AW is also missed.
       C4 decodes one frame in a wrong context, which the syndrome check
       marks.
   * - 11
     - A false alignment-word hit is possible near the frame start, in the
       windows at shifts -63 to -47 and 495 to 639 (``align_hits`` cases of
       ``make -C dv/model test``, expected to fail).
     - The scrambled overhead repeats while its fields stay the same, because
       PRBS31 restarts each frame. Over every value of the slot, announcement,
       countdown, last-frame and valid-map fields, no window of fixed bits
       comes nearer than 17 bits to the AW or its complement (shift 7), also
       over an idle frame, at Z = 160 and Z = 40 and both rates. The windows
       listed hold 47 or more free bits, which are the parity ending the
       previous frame (taken as free) or the payload of block slot 0, and
       there the fixed bits match within 8. A client that repeats a suitable first block in every
       frame can therefore give a hit that recurs each frame. The frame layout
       must change to close this.
   * - 12
     - The receive-path slot use and the cycles of the receive error bits are
       not modelled.
     - The model counts with the counter timing of the Interface
       Specification (section 2.6), and every counter word and histogram bin
       read after a snapshot is compared with it exactly. ``STATUS.RX_IN_USE``
       and the cycles in which ``ERR.UNCORR``, ``ERR.LOCK_LOSS``,
       ``ERR.UNANNOUNCED`` and ``ERR.RX_SLOT_INV`` are set are not compared.
   * - 13
     - The tests ``exit_latency_unann``, ``arm_commit`` and ``switch_dec_change``
       fail.
     - In ``exit_latency_unann`` the far end restarts under a slot that is
       not valid here after a full frame, so positions 10 and 11 of that
       frame enter as termination positions. The design and the model agree
       on every block. The last three blocks of the frame leave in order and
       marked, with corrupt data as the Functional Specification (section
       5.4) states, but the testbench takes the exit cycle of a block from
       the scoreboard, which records only blocks whose data match the sent
       ones. It therefore reports their four positions as ones whose last
       block never left. In ``arm_commit`` the testbench
       still checks an arm against the TX state of the access cycle, while
       the Interface Specification (section 2.7) now checks it in the setup
       cycle. In ``switch_dec_change`` one row block falls in histogram bin 2
       in the design and bin 1 in the model after an offset change during a
       pending switch, which is not yet traced.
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
       assertion ``block_slot_in_use`` checks every block in the simulation
       runs of ``make formal``, which do not reach the case that sets the
       bound. A run outside the target reaches it (Formal Proofs,
       section 5).
   * - 18
     - Bench cases for three findings of the storage review are not written.
     - The design review (findings 15 to 17) names a window bench case with a
       flush in each phase of a slot, a processor bench case with a masked row
       block followed by unmasked ones, and a window bench case with negative
       LLRs in a termination position. The top-level tests that compare every
       counter with the model cover the same paths, but not each case
       directly.
   * - 19
     - The lane tables still hold an edge index that no processor reads.
     - The register block fills it and the register, encoder, framer and
       deframer benches check it, so it was kept. It costs lane-table
       registers in the register block.
   * - 20
     - The model marks a selected block that ends in a termination position
       only when a verdict marks it.
     - The Functional Specification (section 5.4) marks every such block,
       because its bits there were replaced by known zeros that the verdict
       need not show, and the design does. The two differ only when the far
       end starts a new chain after a full frame and both termination
       positions pass their row blocks, which no top-level test reaches. The
       deframer bench checks the rule in the design.
