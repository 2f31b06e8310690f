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
     - ``make coverage`` is not built.
     - Line, branch and cover-point coverage of the testbench has not been
       measured, so the 90% target is unverified.
   * - 2
     - ``make formal`` is not built.
     - The SymbiYosys proofs on ``scw_wctl`` (every position decoded under
       exactly one profile and leaving within a bound) are not written. The
       properties exist only as simulation assertions.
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
     - The reduced build misses 2,604 ps by 3.4 ps (``make synth-reduced``).
     - ``pslverr`` is combinational from ``rst_n``, ``psel`` and ``penable``
       in ``scw_regs``, and the port delays leave 20% of the period for it.
       The refusal must be decided in the setup phase and registered.
   * - 7
     - ``scw_ohp`` and ``scw_txfrm`` miss the clock with an ideal clock and no
       buffering (``make synth-units``).
     - High fan-out nets driven by small cells. The synthesis layout estimate
       buffers them and meets timing, but no layout confirms it.
   * - 8
     - A zero-LLR burst over position 0 of a frame loses that frame's blocks.
     - The erased valid map decodes as all zero, so with the overhead
       untrusted no block is selected, and the blocks are neither delivered
       nor marked. A proposed rule delivers, marked, every slot whose valid
       bit left the window as a zero bit. The ``zero_burst`` tests allow this
       one gap.
   * - 9
     - After a valid frame followed by an invalid one without loss of lock,
       the last blocks of the valid frame wait for the next valid positions.
     - The window exit raises its valid only for valid positions. The data
       stays correct, but the latency target is missed in that case.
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
     - Top-level gaps.
     - Not run at the top level: a receive-only build, the slot claim against
       a slot write, an arm in the commit cycle, most ``STATUS`` fields,
       ``irq`` per bit, ``SNAP.CLEAR``, heavy-noise bursts, LLRs of -32 and
       leads above 8. Several of these are covered by unit benches only.
   * - 14
     - The CI run takes longer than the ten-minute aim.
     - The top-level testbench build and the alignment sweep over every
       offset take most of it.
   * - 15
     - The proof of mutant M19 holds under the processor's slot timing only.
     - A slot cut short by a window flush is outside the proof. Its row block
       is dropped from the histogram, so the difference is not visible at the
       ports.
