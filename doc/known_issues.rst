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
     - A false alignment-word hit at a shift of 47 bits or more could recur
       every frame.
     - The scrambled overhead after the AW repeats while its fields stay the
       same, because PRBS31 restarts each frame. The real frame has not been
       checked for such a hit.
   * - 12
     - The C model has no cycle timing on the receive side.
     - Decoded and corrected bits are compared within four positions at a
       snapshot, and the histogram is not compared at the top level. The
       tests ``e2e_awgn_56_i6`` and ``e2e_awgn_56_i1`` fail for this reason:
       every block and marker matches the model, but ``UNCORR_POS`` differs
       by two where the snapshot cuts the stream. The receive-path slot use
       is not modelled.
   * - 13
     - Top-level gaps.
     - Not run at the top level: a receive-only build, the slot claim against
       a slot write, an arm in the commit cycle, most ``STATUS`` fields,
       ``irq`` per bit, ``SNAP.CLEAR``, heavy-noise bursts, LLRs of -32 and
       leads above 8. Several of these are covered by unit benches only.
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
