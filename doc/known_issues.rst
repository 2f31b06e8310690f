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
     - ``make coverage`` fails because the test plan's cover points are not
       in the testbench yet.
     - The report fails on data without covergroup bins. The unit benches
       and the top-level tests at Z = 40 with 12 processors hit 100.0% of the
       RTL's lines and 99.5% of its branch arms (``make coverage``). The three
       arms never taken are at ``scw_perm.sv`` line 39, ``scw_regs_load.sv``
       line 207 and ``scw_wmem.sv`` line 233. Verilator counts the statements
       of procedural blocks and the arms of if and case statements, not
       continuous assignments or the terms of an expression, and code that no
       bench elaborates is not counted.
   * - 2
     - ``make formal`` proves the window schedule and slot ownership only.
     - The order of client blocks at the deframer output has no proof and is
       checked only by the testbench against the model. The window proof runs
       with one processor and assumes the aligner's delivery rules. The time a
       slot stays in use after its last exit word, for the deframer, is not
       proved.
   * - 3
     - ``make pnr`` is not built.
     - No layout, routing, DRC, corner timing, equivalence of a routed
       netlist or netlist simulation from unknown state has been run.
   * - 4
     - The reduced build is 2.4 million cells (``make synth-reduced``).
     - One check processor at Z = 40 is about 670,000 cells, a quarter of it
       the edge-indexed sign lookups. The layout plan of the design review
       (finding 6) assumed 230,000 to 300,000 cells for the whole reduced
       build and must be reviewed again.
   * - 5
     - ``make synth`` of the full build does not finish.
     - It needs far more than the 24 GB of the machine (about 39 million
       cells). The full-size units are synthesized one by one instead
       (``make synth-units-full``).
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
       block is delivered and marked. The deframer bench covers it. The
       top-level tests ``zero_burst_pos0`` and ``zero_burst_frame`` fail until
       the C model and the block scoreboard follow the same rule, because the
       idle slots of an erased frame now leave, marked.
   * - 9
     - Closed. After a valid frame followed by an invalid one without loss of
       lock, the last blocks of the valid frame waited for the next valid
       positions.
     - The deframer now judges every exit slot, valid or not, so a position
       is judged two slots after it leaves whatever follows it. The deframer
       bench checks the verdict cycle of every uncorrectable position.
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
     - The tests ``slot_claim_write``, ``slot_claim_load`` and
       ``exit_latency_unann`` fail.
     - The lock-start frame claims slot 0 in the cycle before the first
       ``STATUS`` read that shows ``RX_IN_USE``. A slot write or load command
       whose setup cycle comes one or two cycles before that claim is
       refused with ``ERR.SLOT_IN_USE``, although the claim would see the
       slot invalid. Only a setup cycle that meets the claim may lose to it.
       A claim and a write never both succeed. The test
       ``exit_latency_unann`` fails for the reason of item 9: after a full
       frame that is followed by a frame under a slot that is not valid, the
       block holding the bits of position 10 never leaves.
   * - 14
     - The CI run takes longer than the half-hour aim on two cores.
     - On two shared cores under load, ``make test`` took 2,350 s and
       ``make mutants`` 1,400 s. The top-level tests run at about 60 cycles
       a second there, and ``align_offsets`` was cut by the runner's 900 s
       wall-clock limit after 330 s of processor time. A proof of
       equivalence runs again in ``make mutants`` when its inputs change,
       and the one of M9 alone takes longer than the aim.
   * - 15
     - The proof of mutant M19 holds under the processor's slot timing only.
     - A slot cut short by a window flush is outside the proof. Its row block
       is dropped from the histogram, so the difference is not visible at the
       ports.
