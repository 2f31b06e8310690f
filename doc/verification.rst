=====================
Verification Summary
=====================

The lane is verified against one C reference model, written from the
Functional Specification and the Interface Specification and called from the
SystemVerilog testbench over DPI-C. The testbench drives the client, line and
APB ports of ``scw_top`` and compares every client block, every ``tx_data``
word, every counter word and histogram bin read after a snapshot, the error
bits and the slot-use status with the model. Expected values come from the
model, and the cycle of each client block from the timing of the Interface
Specification. Tests start from random initial state and run with their
assertions on.

1 Benches
=========

The benches are listed below. The top-level testbench runs in four builds
(Z = 40 with 12 processors, its receive-only variant, Z = 40 with 3
processors, and Z = 160 with 12 processors).

=======================  =========================================================
Bench                    Contents
=======================  =========================================================
``dv/tb``                Top-level testbench, its test list in
                         ``dv/tests/cases/testlist.txt``
``dv/unit/regs``         Register block, profile loads, lane tables, arm rules
``dv/unit/txfrm``        Framer, FIFO and gearbox against the model's frames
``dv/unit/enc``          Encoder, parity and termination against the model
``dv/unit/rxalign``      Aligner at every offset, lock and loss of lock
``dv/unit/wmem``         Window control and window memory, flushes, termination
``dv/unit/proc``         Check processor against the model's check update
``dv/unit/ohp``          Deframer, syndromes, trust, vote and blocks
``dv/unit/stat``         Counters, snapshot and histogram
``dv/model``             Model self-tests, the fixed against floating point
                         accuracy run and the alignment-word look-alike search
=======================  =========================================================

1.1 Delivery and slot-use timing
--------------------------------

The top-level testbench holds every client block to the cycle that the
Interface Specification gives it (sections 2.2 and 2.5). The model's aligner
gives the closing word of aligned word 0 of each frame, and the line must have
fed bit 0 of a source frame in the input word before it. Position p of the
frame enters the window 18 cycles after the closing word of its own aligned
word 0, which comes 6p cycles after that of the frame. These are the 12 cycles to
its tag cycle and one slot. The first block whose last bit lies in position p
must leave the client port 20 cycles after the last cycle of the position's
exit slot, p + 3 N_PROC + 3 slots from entry, and every further such block one
cycle later. The first delivery of a test is checked like every other. Blocks
that the model marks at risk are not timed.

Every ``STATUS`` read is compared with the model's ``RX_IN_USE`` under the
same entry delay, also in a test that delivers no block. The release after a
loss of lock or an RX reset and the cycles in which a vote arm holds its slot
have no cycle in the specification, so those bits are not compared.

``RX_IN_USE`` changes in few cycles, so the ``status_edges`` runs read
``STATUS`` back to back across the first claim after lock and across the
release of the old slot after a switch. The model gives both cycles ahead of
time. In ``status_edges_before`` a read has its setup cycle in the cycle
before each change, and in ``status_edges_on`` in the cycle of the change,
so a claim or release one cycle early fails the first run and one cycle late
fails the second. ``slot_claim_write`` and ``slot_claim_load`` take the claim
cycle from the closing word that the model's aligner gives. Their back-to-back
reads and each write of their sweep are judged by it, a write being refused
exactly when its setup cycle is the claim cycle or later. ``status_fields``
compares the TX fields of every read with the transmit model in the read's
setup cycle (Interface Specification, section 2).

2 What Is Run
=============

The make targets below run the checks. ``make lint``, ``make test``,
``make elab``, ``make coverage``, ``make formal`` and ``make mutants`` form the
CI set. The others run outside CI.

==========================================  ====================================================
Target                                      Checks
==========================================  ====================================================
``make lint``                               Verilator and slang on every shipped build
``make test``                               Unit benches, model tests, top-level tests at
                                            Z = 40 (12 processors and receive-only)
``make elab``                               Synthesis read of the full and reduced builds
``make coverage``                           Line, branch and cover-point totals of the runs
                                            of ``make test``
``make formal``                             Window schedule, slot ownership and block order
                                            proofs, and their checkers in the simulator
``make mutants``                            The 30 rows of the mutant table
``make tb-test BUILD_NAME=z160p12``         Smoke, throughput and latency at full size
``make tb-test BUILD_NAME=z40p3``           Two tests of the reduced build
``make model``                              Murphi models of the profile switch
``make synth``, ``make synth-units``        Cell counts and timing estimates
``make pnr``                                Layout of the reduced build, unit by unit, and
                                            the top netlist in the simulator
==========================================  ====================================================

The figures of each target are given in the README's results table, the
Formal Proofs, Synthesis Results and Layout Results documents, and the
failing tests with their reasons in the Known Issues document.

3 What Is Not Run
=================

The following are not run or not checked:

- The full-size build (Z = 160) runs four top-level tests only, outside CI.
  Every other test runs at Z = 40.
- No simulation of a netlist with timing. The synthesized reduced top runs
  two top-level tests without delays.
- No layout of the whole reduced build. Units are laid out alone, and the
  paths between them are covered only by the port delays of the unit
  constraints.
- No DRC or LVS outside the router's own checks.
- Four-lane striping and the other later work of the requirements are not
  built, so nothing of them is tested.
- The block order at the deframer is proved only to a bounded depth, and the
  time a slot stays in receive use after its last exit word is checked by an
  assertion in simulation, not proved.
