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
fed bit 0 of a source frame in the input word before it. The exception is a
frame that the aligner enters in lock after the source stopped, as over the gap
of a TX reset or a ``TX_EN`` pulse. Such a frame holds no source frame, so the
line cannot place it. It is accepted only when its closing word lies on the
grid of the last source frame, at most four frames later, with a word sent
without a source after that frame's word 0 and up to its own word 0. Its
blocks are still timed, and the test log reports how many deliveries took
this exception. Position p of the frame enters
the window 24 cycles after the closing word of its own aligned word 0, which
comes 6p cycles after that of the frame. These are the 18 cycles to its tag
cycle and one slot. The first block whose last bit lies in position p must
leave the client port 26 cycles after the last cycle of the position's exit
slot, p + 3 N_PROC + 4 slots from entry, and every further such block one cycle
later. The same timing holds under both memories. The first delivery of a test is checked like every other. Blocks that
the model marks at risk are not timed. Such a block may be missing from the
design, and it is matched only to a delivery that leaves at most one slot after
the exit cycle of its position, because an erased block of a later frame can
carry the same data.

Every ``STATUS`` read is compared with the model's ``RX_IN_USE`` and
``RX_ARMED`` under the same entry delay, also in a test that delivers no
block. A vote arm holds its target slot and shows in ``RX_ARMED`` from its
vote cycle up to the cycle in which word 0 of its target frame enters, or up
to its drop, its replacement by a later arm at window entry, or the cycle in
which a loss of lock or an RX reset clears it, and the model gives each of
these cycles (Interface Specification, section 2.5). The release of a frame's
slot after a loss of lock or an RX reset is bounded there but its cycle is
free, so those ``RX_IN_USE`` bits are not compared.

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

The ``arm_hold`` entries put slot writes and loads on the vote cycle of a
switch and on the cycles up to the arm's arrival at window entry, 13 cycles
later. The far end is the model's transmitter and the lane's TX path is off,
so only the receive path can hold the target slot. The model gives the vote
cycle about 30 cycles ahead. A write or load with its setup cycle on the vote
cycle, every fourth cycle after it and on the cycle before the arrival must be
refused with ``ERR.SLOT_IN_USE``, and a ``STATUS`` read after each must show
``RX_ARMED`` and the slot in ``RX_IN_USE``. A load with its setup cycle in the
cycle before the vote must be accepted, and its 30 busy cycles end long
before the target frame enters. In every entry the switch must then complete
with no block lost and every block equal to the model.

A slot write in the cycle before the vote must be accepted and leaves the
target slot invalid. A ``STATUS`` read after the vote must show the arm, the
slot in ``RX_IN_USE`` and its valid bit clear. A load three cycles after the
vote and a slot write in the arrival cycle must be refused, and the target
frame must enter invalid and set ``ERR.RX_SLOT_INV``. The far end then
returns to slot 0, and a load of slot 1 three frames later must be accepted.

The ``arm_release`` entries clear an arm while it still waits in the
deframer. For a loss of lock the line drops out from word 0 of the frame
after the third announcing frame, so lock drops at the fourth missed
alignment word. L + 7, the first free cycle, then falls two cycles after the
vote and 11 cycles before the arrival at 12 processors. For an RX reset the
access cycle of the ``CTRL`` write is the vote cycle, so the first free cycle
is again two cycles after the vote. A slot write in the last held cycle must
be refused, and one in the first free cycle, or two cycles after a refused
one, must be accepted. The model's arm must hold from the vote cycle up to the
last held cycle and no longer, so a run in which the release falls elsewhere
fails. Only the arm can hold the target slot, so its ``RX_IN_USE`` bit must
equal ``RX_ARMED`` in every read around the release, including the reads
after a flush, where the model leaves the bit open. The slot is then loaded
again, and the receive path must relock and run on it.

The entries are listed below.

==============================  =================================================================
Entry                           Case
==============================  =================================================================
``arm_hold_write``              Slot writes from the vote cycle on, memory 2 target
``arm_hold_write_m3``           Slot writes from the vote cycle on, memory 3 target
``arm_hold_load``               Load commands from the vote cycle on, memory 2 target
``arm_hold_load_m3``            Load commands from the vote cycle on, memory 3 target
``arm_hold_before``             One load in the cycle before the vote, memory 2 target
``arm_hold_before_m3``          One load in the cycle before the vote, memory 3 target
``arm_hold_write_before``       One slot write in the cycle before the vote, memory 2 target
``arm_hold_write_before_m3``    One slot write in the cycle before the vote, memory 3 target
``arm_release_loss_held``       Loss of lock, slot write in the last held cycle, memory 2 target
``arm_release_loss_after``      Loss of lock, slot write in the first free cycle, memory 2 target
``arm_release_loss_m3``         Loss of lock, slot write in the first free cycle, memory 3 target
``arm_release_reset_held``      RX reset, slot write in the last held cycle, memory 2 target
``arm_release_reset_after``     RX reset, slot write in the first free cycle, memory 2 target
``arm_release_reset_m3``        RX reset, slot write in the last held cycle, memory 3 target
==============================  =================================================================

All six entries pass (``make tb-test BUILD_NAME=z40p12 TESTS="arm_hold_write
arm_hold_write_m3 arm_hold_load arm_hold_load_m3 arm_hold_before
arm_hold_before_m3"``). On the RTL before the hold, the four entries with
writes or loads from the vote cycle on fail, because every one of them is
accepted, and the two ``arm_hold_before`` entries pass.

The eight ``arm_hold_write_before`` and ``arm_release`` entries pass, and the
six older entries still pass on the same build. The model's arm ended in the
planned cycle in every ``arm_release`` run (vote in cycle 1712 under memory
2 and 2288 under memory 3, first free cycle two cycles later, arrival 13
cycles after the vote). At 3 processors the fourth missed alignment word
after a gap comes after the arm reaches window entry, so no line gap puts a
loss of lock in the wait, and the entries run only at 12 processors.

The ``arm_repeat`` entries repeat a switch whose arm a TX reset has
cancelled. The line is a clean loopback with LLRs of magnitude 10, and the
client runs at full rate. With T6 the start of the frame with countdown 6 of
a switch to slot 1 with lead 8, the TX reset has its setup cycles at
T6 + 118 and T6 + 214, so it starts in the cycle in which word 0 of the frame
with countdown 5 would leave and the restarted chain keeps the frame grid.
The receiver votes the switch, misses two AW checks and keeps lock, and the
old target frame enters under slot 0 with its AW hit, which consumes the arm.
A second arm of slot 1 with lead 8 has its setup cycle at T6 + 2088, on a
frame start with ``CHAIN_FRAMES`` at 27. Its target starts at T6 + 2736, 32
frames after the old one, so both have the same frame index. A frame is 72
words of one cycle each at every Z, so these cycles hold in every build. In
the ``miss`` entries 11 of the 64 LLRs of the target's AW are negated, so its
check misses.

Besides the comparison with the model, each entry checks the following at
the ports. Lock and the frame grid must hold across the reset, ``AW_MISS``
must rise by two, and the first arm must show in ``RX_ARMED`` from its vote
cycle and be gone after its target enters. The second arm must show in
``RX_ARMED`` from its vote cycle on (Interface Specification, section 2.5),
and never before it. The reads from 12 to 60 cycles after word 0 of the
target enters must show ``RX_SLOT`` at 1 and ``RX_ARMED`` clear, and those
from 60 to 12 cycles before it ``RX_SLOT`` at 0. No block framed from the
fifth restarted frame to two frames after the target may be lost or leave
marked. ``UNCORR_POS`` must not move from 17 frames after the restart to the
end of the run, and ``UNANNOUNCED`` and ``ERR.UNANNOUNCED`` must stay clear.
A frame before the target that enters unterminated shows at the ports only
through these counts and blocks. The entries are listed below.

==============================  =================================================================
Entry                           Case
==============================  =================================================================
``arm_repeat_hit``              Memory 2, target AW hit, 12 processors
``arm_repeat_miss``             Memory 2, target AW missed, 12 processors
``arm_repeat_hit_m3``           Memory 3, target AW hit, 12 processors
``arm_repeat_miss_m3``          Memory 3, target AW missed, 12 processors
``arm_repeat_hit_z40p3``        Memory 2, target AW hit, 3 processors
``arm_repeat_miss_z40p3``       Memory 2, target AW missed, 3 processors
``arm_repeat_hit_m3_z40p3``     Memory 3, target AW hit, 3 processors
``arm_repeat_miss_m3_z40p3``    Memory 3, target AW missed, 3 processors
``arm_repeat_weak_z40p3``       Memory 2, target AW missed by weak wrong signs, 3 processors
``arm_repeat_weak_m3_z40p3``    Memory 3, target AW missed by weak wrong signs, 3 processors
==============================  =================================================================

The ``weak`` entries miss the target's AW with the same 11 LLRs given the
wrong sign at magnitude 1 (``+aw_magnitude=1``) instead of negated. Negated
LLRs of magnitude 10 in position 0 are beyond what 3 iterations of the rate
7/8 reference profiles correct, with or without a switch, so the reduced
build runs both forms (Known Issues). Every entry was run on commit
``a838674`` by ``make tb-test BUILD_NAME=z40p12`` and ``BUILD_NAME=z40p3``
with the entries in ``TESTS``, and every block, counter snapshot, error read
and ``STATUS`` read matched the model. The results are listed below.

==============================  ========  ===========  ==================  ==============
Entry                           AW_MISS   UNCORR_POS   Judged blocks lost  Result
                                          change       and marked
==============================  ========  ===========  ==================  ==============
``arm_repeat_hit``              2         0            0 and 0 of 274      pass
``arm_repeat_miss``             3         0            0 and 0 of 274      pass
``arm_repeat_hit_m3``           2         0            0 and 0 of 273      pass
``arm_repeat_miss_m3``          3         0            0 and 0 of 273      pass
``arm_repeat_hit_z40p3``        2         0            0 and 0 of 274      pass
``arm_repeat_miss_z40p3``       3         3            0 and 9 of 274      expected fail
``arm_repeat_hit_m3_z40p3``     2         0            0 and 0 of 273      pass
``arm_repeat_miss_m3_z40p3``    3         4            0 and 9 of 273      expected fail
``arm_repeat_weak_z40p3``       3         0            0 and 0 of 274      pass
``arm_repeat_weak_m3_z40p3``    3         0            0 and 0 of 273      pass
==============================  ========  ===========  ==================  ==============

In every entry the second arm shows in ``RX_ARMED`` from its vote cycle, the
target enters under slot 1, and ``UNANNOUNCED`` stays at 0. A judged block
counts as lost when no delivery carries it unchanged, so a corrupt marked
block that stands for it in the block scoreboard still counts. On the design
whose vote kept an armed pair until another pair came, all eight negated and
hit entries failed their port checks while matching a model of the same
rule, which shows that the checks see the fault.

1.2 Block scoreboard
--------------------

The block scoreboard holds every block taken at the client input and checks
that delivered blocks leave in the sent order, once each. A gap in the
delivered order counts as lost unless a reset window, a loss of lock or the
first lock allows it, or the model's blocks account for it. A gap that the
corrupt marked blocks delivered before it could cover takes no allowance. It
passes while an allowance is open, because the frames of a loss or reset
window have no model verdict to place its blocks by. Every other gap is
judged at the end of the test, once the model's blocks around it are known.

Each missing block is first placed in the model frame and block slot in
which it was sent. A transmitter fills the block slots of a frame from slot 0
in sent order, so a model block with sequence number s in block slot b places
slot 0 of its frame at s - b. A block is placed by its sequence number
whenever its header still frames, even with a corrupt payload. Under a trusted
overhead the model delivers every sent block of a frame, so the number of its
model blocks also places slot 0 of the next and of the previous frame, across
frames that deliver nothing. A missing block lies in the frame whose slot 0
is the last at or before it, when a later model block of that frame, slot 0
of the next frame or the trusted count of the frame itself bounds the frame.
A block that cannot be placed is lost.

Whether the model trusted a frame's overhead comes from the model itself,
which reports the verdict of its deframer for every frame that it judged to
the last position. A placed block gets one of the verdicts listed below.

=============  ==================================================================
Verdict        Case
=============  ==================================================================
Stood for      The model delivered a corrupt marked block in the same frame and
               block slot. The design must have delivered at least as many
               corrupt marked blocks within the gap, each standing for one
               missing block.
Left out       The model delivered the frame but no block in that slot, and did
               not trust the frame's overhead. Under an untrusted overhead a slot
               is selected only when its valid-map bit left the window as a one
               or as a zero bit (Functional Specification, section 5.4).
Lost           Every other case, also a slot in which the model delivered the
               block intact, which then also fails the model comparison.
=============  ==================================================================

A corrupt marked block of an idle slot, which an untrusted overhead can
select, lies in no slot of a sent block and so stands for none. Left-out
blocks are counted apart and listed in the test log with their model frame
and block slot, and they never pass a test that asserts an error-free run,
because the frame's other blocks are marked.

1.3 Receive latency
-------------------

The latency of a position is measured from the cycle in which its last LLR
is on ``rx_llr`` to the cycle in which the block that holds its last payload
bit leaves ``m_axis`` (Functional Specification, section 5.8). The line
delays the source words by its bit offset, so at a nonzero offset the last
LLRs of a source word arrive in the input word after it, and that word's
cycle is taken. The ``exit_latency`` and ``perf_switch`` entries hold the
worst latency to the requirement of 360 cycles and to the bound of the
Functional Specification for the build, 18 N_PROC + 75 + 6d cycles, with
d = 2 at Z = 40 and d = 1 at Z = 160. At a nonzero offset the bound is one
cycle lower, because the input word that holds the last LLR then closes the
aligner window itself. The ``perf`` entries hold their latency to 360 cycles
only. The entries below run the exit latency test at a nonzero offset.

============================  ====================================================
Entry                         Case
============================  ====================================================
``exit_latency_offset``       Exit latency under memory 2, line at bit offset 37
``exit_latency_m3_offset``    Exit latency under memory 3, line at bit offset 113
============================  ====================================================

At Z = 40 with 12 processors the worst exit latency is 303 cycles at bit
offset 0, announced and unannounced, and 302 cycles at offsets 37 and 113,
under each memory, against bounds of 303 and 302 cycles (``make tb-test
BUILD_NAME=z40p12 TESTS="exit_latency exit_latency_unann exit_latency_m3
exit_latency_m3_unann exit_latency_offset exit_latency_m3_offset"``).

1.4 Bound checkers
------------------

The checker modules of ``dv/sva`` are attached to their units by a ``bind``
statement in the checker's own file. Every top-level build compiles the
checkers of the units that it contains, so every entry of the test list runs
with them, and a failed assertion fails the test. The checkers of each build
are listed in ``dv/tb/tests.mk`` next to its file list and are shown below.

=======================  =====================  ==========================================
Checker file             Bound to               Top-level builds
=======================  =====================  ==========================================
``scw_regs_sva.sv``      ``scw_regs``           All four
``scw_slots_sva.sv``     ``scw_regs``,          All four
                         ``scw_top``
``scw_stat_sva.sv``      ``scw_stat_counter``   All four
``scw_rxalign_sva.sv``   ``scw_rxalign``        All four
``scw_wctl_sva.sv``      ``scw_wctl``           All four
``scw_wmem_sva.sv``      ``scw_wmem_seg``,      All four
                         ``scw_wmem``
``scw_proc_sva.sv``      ``scw_proc``,          All four
                         ``scw_dec``
``scw_window_sva.sv``    ``scw_dec``            All four
``scw_order_sva.sv``     ``scw_ohp``            All four
``scw_ohp_sva.sv``       ``scw_ohp_asm``,       All four
                         ``scw_ohp_vote``
``scw_enc_sva.sv``       ``scw_enc``            Z = 40 with 12 and with 3 processors,
                                                Z = 160
``scw_txfrm_sva.sv``     ``scw_txfrm``          Z = 40 with 12 and with 3 processors,
                                                Z = 160
=======================  =====================  ==========================================

The receive-only build contains no encoder and no framer, so their two
checkers are left out of its list. The statistics checker is bound to every
counter, the histogram bins included, in every build. The unit benches
compile the checkers of their own units, and the simulator runs of ``make
formal`` compile the window, slot and order checkers into the reduced build.

A Verilator warning in a checker file fails the top-level build, as one in a
testbench file does, and the binary of that build is removed. Warnings in the
design are left to ``make lint``.

The check processor has no flush port, so the step of its read within a slot
is checked by ``scw_proc_read_sva``. This checker is placed in
``scw_proc_sva.sv`` and bound to ``scw_dec``, where the read ports of every
processor and the flush of the window control (``entry.flush``) are seen
together. A read that is valid in a phase below 5 must be valid in the next
cycle, one phase later, unless the flush is asserted. After a flush every read
port must be idle. The window memory clears its records exactly on the edge
that takes the flush, so this is the only cycle in which a read may end early.
The processor bench drives the read ports itself and contains no ``scw_dec``,
so the read checker does not run there.

The assertions that were relaxed when the checkers joined the top-level
builds are listed below with their present condition.

==========================  ======================================  ======================================
Assertion                   Condition when bound                    Present condition
==========================  ======================================  ======================================
``a_phase_step``            The read may stop in any phase          The read may stop only after a flush
``a_rows_passthrough``      Slots that a flush cut short are left   Replaced by ``a_link_load``,
                            out                                     ``a_link_rows_stable`` and
                                                                    ``a_link_signs_stable``, which follow
                                                                    the reads that took place and excuse
                                                                    no cut
``as_pslverr_access``,      Judged from the edge after the first    Unchanged, because both outputs are
``as_take_in_access``       reset edge                              registers that hold their reset value
                                                                    from that edge on
==========================  ======================================  ======================================

Both rules were shown on copies of the tree with deliberate test bugs. With
an unused signal in a checker file, the top-level build of the copy was
refused. In a copy whose window memory stops the read of processor 4 at
phase 3 for every row block of position 7, with no flush, ``e2e_awgn_56_i12``
failed on ``a_phase_step`` of ``scw_proc_read_sva`` for processor 4 at every
frame, first at cycle 753, before any block comparison failed. The other
relaxed assertions of the table were not shown again on a planted fault.

1.5 Slot release, reset, RX_EN and register checks
---------------------------------------------------

The rules below are checked by steps added to existing entries of the test
list, so they add no entry and little run time. They are listed below.

==========================================  =======================================  ==================================================
Rule                                        Entries                                  Check
==========================================  =======================================  ==================================================
Old slot of a TX switch in use up to word   ``status_edges_before``,                 The transmit model gives the commit cycle T, which
0 of the new chain (Functional              ``status_edges_on`` and their ``_m3``    must lie 48 cycles before a word 0 on ``tx_data``.
Specification, section 4.2)                 copies                                   Reads with their setup cycle on T + 46, T + 48 and
                                                                                     T + 50 (``before``) or T + 47, T + 49 and T + 51
                                                                                     (``on``) must show the old slot in ``TX_IN_USE``
                                                                                     up to T + 48 only, the new slot in each, and equal
                                                                                     the transmit model
No slot in TX use from the first cycle of   ``reset_traffic_tx``,                    A read with its setup cycle in the first cycle of
a TX reset (Interface Specification,        ``tx_reset_mid_m3``, ``stop_reset_tx``,  every reset must show ``TX_IN_USE`` clear. With a
section 4.3)                                ``tx_reset_last_frame_m2`` and           switch pending, a write to its target in that
                                            ``tx_reset_last_frame_m3``               cycle must be accepted unless the receive model
                                                                                     holds the slot, and a read two cycles later must
                                                                                     show ``TX_IN_USE`` clear
Flushed positions hold their slot at most   ``relock``, ``relock_m3``,               L is the cycle in which the receive model drops
40 cycles (Interface Specification,         ``relock_m3_78``, ``stop_relock``,       lock, and its LOCK_LOSS error must fall in L + 6.
section 2.5)                                ``stop_relock_m3_78``,                   A read in L + 41, or 41 cycles after the first
                                            ``reset_traffic_rx``,                    cycle of each RX reset, must show ``RX_IN_USE``
                                            ``rx_reset_mid_m3`` and                  and ``RX_ARMED`` clear, because no claim or arm
                                            ``stop_reset_rx``                        can hold a slot by then. A read in L + 2 must
                                                                                     still show ``RX_LOCK``
``RX_EN`` cleared in traffic (Interface     The five ``relock`` entries              See below
Specification, section 2.2)
Byte strobes on ``ERR``, reads of command   ``regs_basic``, ``regs_basic_z40p3``,    A write of ones without ``pstrb[0]`` must keep
registers (Interface Specification,         ``regs_basic_rxonly`` and ``err_irq``    ``ADDR`` and ``ITER_RANGE``, and each clears alone
section 2)                                                                           through ``pstrb[0]``. A write without ``pstrb[1]``
                                                                                     must keep ``LOCK_LOSS``. After writes of 0x101 to
                                                                                     ``PROF_CMD``, 0x801 to ``ARM`` and 1 to ``SNAP``,
                                                                                     each reads as zero without ``pslverr`` or
                                                                                     ``ERR.ADDR``
==========================================  =======================================  ==================================================

The last blocks and counts of an ``RX_EN`` clear may fall anywhere in the five
cycles after its access cycle, which the receive model cannot follow. The
``relock`` entries therefore end with this step, after all their model
comparisons, and detach the model for it. With the client running again and
blocks leaving, a snapshot is taken, ``RX_EN`` is cleared, and a second
snapshot has its access in the sixth cycle after that of the clear. Two
frames later no block may have left after the fifth cycle, a third snapshot
must equal the second in every counter word but TX_BLOCKS and in every
histogram bin, LOCK_LOSS must equal that of the first, and ``STATUS`` must
show no lock, arm or slot in use. ``RX_EN`` is then set, and after the drain
LOCK_GAIN must be one above the first snapshot and LOCK_LOSS unchanged, so
the aligner hunted again. The block scoreboard allows one gap for the step.

The transmit model frees the old slot of a switch in the cycle after word 0
of the new chain leaves, as section 4.2 of the Functional Specification
gives, so ``status_fields``, the ``random_ops`` entries and ``status_edges``
compare ``TX_IN_USE`` with the model under that rule.

Every entry of the table passes, and so do ``status_fields`` and the ten
``random_ops`` entries after the change of the transmit model (``make
tb-test`` on the three Z = 40 builds). Under both memories the old slot
showed in ``TX_IN_USE`` in T + 48 and not in T + 49. A TX reset in mid-frame
took ``TX_IN_USE`` from 01 to 00 in its first cycle, and one with a switch
pending from 11 to 00, the write to the cancelled target in that cycle being
accepted. An RX reset in lock or with a switch armed showed ``RX_IN_USE`` 01
or 11 in its first cycle and 00 41 cycles later, and after the loss of lock
of ``relock`` it was 01 in L + 2 and 00 in L + 41. In the ``RX_EN`` step the
last block left one to seven cycles before the access cycle, so no block of
these runs fell in the five cycles after it. DEC_LO moved up to the snapshot
of the sixth cycle and not after it, and LOCK_GAIN rose by one with LOCK_LOSS
unchanged.

Each new check was run once against a wrong expectation, in a copy of the
testbench with deliberate test bugs. The planted expectations are listed
below, and every one of them failed its entry at the check that it changed.

=============================  ==============================================================
Entry                          Planted expectation
=============================  ==============================================================
``status_edges_before``        Old slot free in T + 48
``status_edges_on``            Old slot still in use in T + 49
``reset_traffic_tx``           ``TX_IN_USE`` in the first cycle of a TX reset as before it, and
                               the write to the cancelled target refused
``relock``                     No counter or bin moving after the snapshot before the clear, no
                               block in the 60 cycles before it, and one lock loss counted
``regs_basic``                 ``ERR`` cleared through all bytes by a write without
                               ``pstrb[0]``, and each command register reading its last write
``err_irq``                    ``LOCK_LOSS`` cleared by a write without ``pstrb[1]``
=============================  ==============================================================

The bound of 40 cycles on flushed positions was not shown on a planted
expectation. Its logs show the slot in use in the first cycle of an RX reset
in lock and in L + 2, and free in the read that the check judges.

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
``make mutants``                            The 36 rows of the mutant table
``make tb-test BUILD_NAME=z160p12``         Smoke, throughput and latency at full size
``make tb-test BUILD_NAME=z40p3``           The tests of the reduced build
``make model``                              Murphi models of the profile switch
``make synth``, ``make synth-units``        Cell counts and timing estimates
``make pnr``                                Layout of the reduced build, unit by unit, and
                                            the top netlist in the simulator
==========================================  ====================================================

The figures of each target are given in the README's results table, the
Formal Proofs, Synthesis Results and Layout Results documents, and the
failing tests with their reasons in the Known Issues document.

2.1 Run time
------------

``make ci`` runs every check of the CI set from one list, two at a time on a
two-core machine, and prints the wall and processor time of each check. A
clean clone of commit ``5fde567`` ran ``.ci/run`` in 2,571 s held to two
cores (``taskset -c 0,1``, ``CI=true``, an empty HOME), while a run of the
same commit used the other six cores, and its 274 checks took 5,106 s of
processor time. The costliest checks of that run are listed below.

=============================  ================
Check                          Processor time
=============================  ================
``build-z40p12``               431 s
``build-z40p12_rxonly``        421 s
``model``                      252 s
``z40p12/align_offsets``       177 s
``proc``                       131 s
``regs``                       124 s
``wmem``                       107 s
``formal-order-cover``         85 s
``formal-window-cover``        85 s
``M53``                        81 s
=============================  ================

The two top-level bench builds take a sixth of the run. The simulator
inlines every task that the test sequences call, so the initial blocks of
the testbench become coroutines of up to 44 MB of C++, which are compiled
without optimization because their code runs only a few thousand times a
test (``dv/tb/sequences.mk``). A test at Z = 40 takes 7 to 45 s of
processor time, mostly in the evaluation of the decoder, and
``align_offsets``, which tries every bit offset, takes 177 s. After a block reset the bench loads a
profile by writing only its nonzero entries, because every entry resets to
zero, and ``regs_basic`` reads back the reset value of every entry.

2.2 Model accuracy
------------------

The accuracy target is measured by the model in ``make test``. The
fixed-point decoder, with early stopping off and on, is compared with the
floating-point decoder without stopping, at post-FEC BER 1e-5 on BPSK AWGN,
Z = 160 and 12 iterations. The crossings of the last run are listed below,
as the fixed-point threshold less the floating-point one.

=======  ======  ================  ===============
Rate     Memory  Stopping off      Stopping on
=======  ======  ================  ===============
5/6      2       0.025 dB          0.025 dB
7/8      2       0.014 dB          0.017 dB
5/6      3       0.019 dB          0.019 dB
7/8      3       0.011 dB          0.012 dB
=======  ======  ================  ===============

Every figure is within the 0.15 dB limit. The stop rule of the Functional
Specification (section 5.9) is kept, because it costs at most 0.003 dB. The
stopping decoder adds 8 to 15 s of processor time per profile to the model
run. With stopping on, a row block takes 11.2 to 11.8 updates on average at
the points around the crossing, and 3.4 to 3.6 at 6.0 dB.

3 Random Operations
===================

The test ``random_ops`` runs the lane in loopback, with the line from
``tx_data`` to ``rx_llr`` through the model's channel, and draws operations
from its seed until the run has lasted ``+frames`` frames. The draw uses a
generator of the testbench, so every run is repeated from its test list line.
Each operation is drawn with the weight given by its ``+w_NAME`` argument.
The operations and their default weights are listed below.

============  ==========  ==================================================================
Operation     Weight      Action
============  ==========  ==================================================================
switch        4           ``ARM`` of the other slot with a lead of 8 to 15, mostly once the
                          chain limit of the active slot's memory allows it, now and then
                          too early, while pending, with a lead below 8 or to the active
                          slot, and sometimes a ``DEC`` write just after the commit
dec           3           ``DEC`` with ``ITERS`` from ``+iters_low`` to N_PROC and
                          ``OFFSET`` 0 to 3, or a refused ``ITERS`` of 0 or above N_PROC
client        2           Client load from 10% to 100% of the slots, full rate, bursts of
                          whole frames, or a pause
noise         2           Eb/N0 from ``+ebn0_low`` to 2.4 dB above it, a clean line, or a
                          zero or heavy-noise burst of 1 to 12 words
read          4           ``STATUS``, ``ERR``, writes of 1 to ``ERR``, snapshots with or
                          without ``CLEAR`` and reads of counter words and histogram bins
loss          1           A slip of the line by a random number of bits, a gap of four to
                          six frames, or a gap of up to two frames that misses alignment
                          words without dropping lock
rx_reset      1           ``RX_SRST`` held for 0 to 216 cycles, then a ``STATUS`` read in
                          the first cycle after it
tx_reset      1           ``TX_SRST`` or a ``TX_EN`` pulse, restarting under either slot.
                          Once the restart latency is known, three in five ``TX_SRST``
                          releases are placed so that word 0 of the new chain keeps the
                          frame grid, so lock holds and a change of slot arrives as an
                          unannounced chain
reload        1           The slot that neither path holds is rewritten with a reference
                          profile or one of four shift variants of them. With ``+m3=1``
                          the references are those of memory 3 and the variants are
                          made from all four references
wait          2           6 to 144 cycles without an operation
============  ==========  ==================================================================

Every client block, line word, arm verdict, counter word and histogram bin
read after a snapshot, receive bit of every ``ERR`` read and
``STATUS.RX_IN_USE`` bit is compared with the model by the monitors of the
testbench, as in the directed tests. The TX fields of every ``STATUS`` read
that the test draws are compared with the transmit model in the read's
setup cycle. The block scoreboard checks order, loss and
duplicates against the blocks sent. Each loss, reset and channel burst opens
one allowed gap in it, and an allowance that no loss uses is kept for later,
so in this test a lost block is found by the model comparison, not by the
scoreboard. Every operation is logged with its cycle, and ``+dump_frames``
adds the model's record of every frame that entered the window, so that a
failing cycle is traced to its frame.

The test list entries of the random test and of the other tests added with
it are listed below. Each runs at Z = 40 with 12 processors, and a random
entry takes about 45 s of processor time.

=======================  ==========================================================
Entry                    Mix and checks
=======================  ==========================================================
``random_ops_mix``       Default weights from rate 5/6
``random_ops_78``        Default weights from rate 7/8
``random_ops_switch``    Switches, ``DEC`` changes and reloads only, no loss or reset
``random_ops_restart``   TX resets and switches, no RX reset
``random_ops_lock``      Loss of lock and switches, no RX reset
``random_ops_rxreset``   RX resets, loss of lock and switches
``random_ops_noise``     Noise levels from 5.5 dB, ``ITERS`` from 1, no RX reset
``random_ops_client``    Client loads, noise and switches, no RX reset
``rx_reset_err``         ``ERR`` read back to back through an RX reset in lock and
                         one in hunt, then a loss of lock by a gap of five frames.
                         Each read is compared with the model, and LOCK_LOSS must
                         count the gap alone
``random_ops_m3``        From rate 5/6 memory 3 with ``+m3=1``, so that reloads
                         and switches move between the memories
``*_78`` switch entries  ``switch``, ``switch_min``, ``switch_lost_lock``,
                         ``switch_dec_change`` and ``arm_commit`` started under
                         rate 7/8, so that each switch runs from 7/8 first
=======================  ==========================================================

The random test was run once against a wrong expectation. With the model's
20-frame arm rule changed to 21 frames in a copy of the model, the mix of
``random_ops_switch`` with seed 301 failed on the verdict of its first arm at
the limit and then on the line words that followed.

4 Coupling Memory 3
===================

The profiles are named in the test list by their reference index: 0 and 1
are rates 5/6 and 7/8 of memory 2, and 2 and 3 the same rates of memory 3.
Slot 0 is loaded with ``+prof`` and slot 1 with ``+prof2``, or with the other
rate of the same memory. The chain limit of an arm is taken from the memory of
the active TX slot (20 frames under memory 2, 28 under memory 3), and every
arm is also judged by the transmit model. The syndrome checker on
``tx_data`` is written in the testbench from the code definition of the
Functional Specification (section 2). It checks every row block with the
masking of the chain's first M row blocks, and in a chain's last frame it
checks that the information bits of the M termination positions are zero.

Every test below runs at Z = 40 with 12 processors, except the receive-only
entry and the full-size entries, and compares every client block, marker,
counter word, ``ERR`` read and ``RX_IN_USE`` bit with the model. The entries
are listed in the table below.

============================  ====================================================================
Entry                         Case
============================  ====================================================================
``tx_single_m3_56``,          Encoder and framer alone under memory 3 at each rate, every
``tx_single_m3_78``           position against its checks and every word against the model
``e2e_awgn_m3_*``             Memory-3 traffic at both rates with 12, 6 and 1 iterations
``switch_m2_m3_min``,         Three switches at the minimum spacing with a 200 Gb/s client,
``switch_m3_m2_min``,         lead 8, alternating memories, each arm one frame before the
``switch_m3_m2_min_78``       chain limit refused first
``switch_m2_m3_lead15``,      Two switches with lead 15, from memory 2 and from memory 3
``switch_m3_m2_lead15``
``switch_m3_m3``              Two switches between the memory-3 profiles of both rates
``arm_lead7_refused``         Under memory 3 and then memory 2, an arm with lead 7 refused
                              with ``ERR.ARM_REFUSED`` while the chain is long enough, then
                              the arm with lead 8 accepted and carried out
``arm_commit_m3``,            Arms placed cycle by cycle around the frame start at which the
``arm_commit_m3_78``          chain reaches its limit, first under memory 3 (28 frames), then
                              under memory 2 (20 frames), and around the commit
``iter_change_m3``,           ``ITERS`` lowered with the window full under memory 3 and raised
``iter_change_m3_78``,        again, and the sweep from 1 to 12 and back
``iter_sweep_m3``
``term_burst_m3``,            Zero-LLR burst over the three termination positions of a
``term_burst_m3_78``          memory-3 last frame, no block lost and the switch announced
``relock_m3``,                Priming frame under memory 3 after a relock
``relock_m3_78``
``switch_lost_lock_m3``,      Switch armed and lock lost for five frames during the countdown,
``switch_lost_lock_m3_m2``    within memory 3 and from memory 3 to memory 2
``tx_reset_mid_m3``,          TX and RX resets alone in mid-traffic under memory 3 (idle,
``rx_reset_mid_m3``           mid-frame and pending for TX, hunt, lock and armed for RX), each
                              with a ``STATUS`` read and a client offer in the first cycle
                              after the reset ends. The blocks lost are those that the model
                              loses under the reset windows of the Interface Specification
``reset_traffic_rst_n_m3``    ``rst_n`` in mid-traffic under memory 3, idle, in traffic and
                              with a switch pending and armed, with an ``ID`` read in the
                              first cycle after ``rst_n`` rises
``switch_leads_m3``           Switches with every lead from 8 to 15, alternating memories
``tx_reset_last_frame_m2``,   TX reset two cycles after the frame start of frame H under each
``tx_reset_last_frame_m3``    memory, so that frame L = H-1 is the last whole frame on the
                              line, with the same first-cycle access. No block of H may leave
                              (at Z = 160 block 0 alone), and every block of L and of the
                              frames before it must leave (Interface Specification, section
                              4.3). Frames are counted from the start of the chain that the
                              reset ends
``switch_r10_lead8_m2``,      Lead 8, the overhead of the second announcing frame erased by a
``switch_r10_lead8_m3``       zero-LLR burst over position 0 and half of position 1, the
                              alignment word of the target frame T erased, and the
                              information words (0 to 4) of the termination positions of T-1
                              erased, so that they decode only with the known zeros of a
                              timely arm. The switch must be counted as announced,
                              ``AW_MISS`` must count both erased alignment words, and no
                              block may be marked outside the erased frame and the frame
                              before it, whose last positions the erased frame's first row
                              blocks cover. The erased frame's blocks are marked by the rule
                              for an untrusted overhead, and at least one must be, which
                              shows that the announcement was lost. The memory-2 entry runs
                              at rate 7/8 and the memory-3 entry at rate 5/6
``slot_in_use_m3``            Writes to the memory field and to a B3 entry of a slot holding a
                              memory-3 profile, and its load command, refused while both paths
                              hold it and again while the receive path alone holds it after a
                              switch, then the slot reloaded once free
``prof_memory``               Memory field of both slots 2 after reset and read back as
                              written (3, 0, 1, 2, 3). Legal memory-3 loads. Cause 6 for memory
                              0 and 1, for memory 2 with the B3 entries of a memory-3 profile
                              and with one B3 entry. Cause 1 before cause 6 (rows 5 and memory
                              1), cause 6 before cause 2 (a B3 entry that gives a column degree
                              5), and causes 2 to 5 under memory 3. Each cause is also checked
                              against the code that the Interface Specification gives
``status_edges_m3_before``,   ``RX_IN_USE`` read back to back across the first claim and the
``status_edges_m3_on``        release under memory 3
``exit_latency_m3``,          Latency and delivery of the last valid frame under memory 3,
``exit_latency_m3_unann``     announced and unannounced
``rxonly_e2e_m3``             Receive-only build, far end switching between the memories
``perf_full_m3_56``,          Throughput and latency at full size under memory 3 at each rate
``perf_full_m3_78``
``perf_switch_full_m2_m3``,   Throughput and latency at full size across a switch from memory 2
``perf_switch_full_m3_m2``    to 3 and from 3 to 2
============================  ====================================================================

An iteration change must leave the run error-free only at a noise level
where the lowered count itself decodes without error. At 6.0 dB the rate 7/8
memory-3 profile is not error-free with 1, 2 or 3 iterations, in the
fixed-point model and in the floating-point decoder alike, and at 4 it is
nearly so: over 40 fresh chains of 240 positions the model failed one
position at 4 iterations and none at 5 to 8. ``iter_change_m3_78`` lowers
``ITERS`` to 4, as ``iter_change_m3`` does, and asserts an error-free run on
its own seed, on whose noise the model is error-free too. The sweep through
every count, 1 included, stays in ``iter_sweep_m3``, which compares each
block with the model without asserting an error-free run. The switch probes
of section 4.2 assert an error-free run only where every position was
decoded at 6 iterations or more (``+error_free_iters``). On the noise of
``probe_chain_m3_m2_78_low4`` the rate 7/8 memory-3 model marks the same
seven positions at 4 iterations with and without the switch, and is clean
from 5, which ``dv/model/replay_line.c`` shows by replaying the recorded
line.

The tests ``switch_min`` and ``switch_min_78`` switch at lead 8, the new
minimum, and keep their cases. The latency of a last frame takes its block
slots from the last-frame rule of the Functional Specification (section 2.3),
computed in the testbench for each memory.

4.1 Memory checks of the encoder and framer
-------------------------------------------

The encoder and the framer check the memory rules of the Functional
Specification (sections 2.1, 2.3, 3.1, 3.4, 4.1 and 4.2) at their own ports
and state, in the bound checkers ``scw_enc_sva`` and ``scw_txfrm_sva``. These
run in the encoder bench, in the framer bench, which also holds the encoder,
and in every top-level build with a transmit path (section 1.4). A chain's memory is read from its
slot as the chain starts, and a frame's memory, rows and last-frame flag at
its word 0 on the encoder port, where the overhead is not yet scrambled. The
assertions are listed below.

=============================  =======  ==========================================================
Assertion                      Unit     Rule
=============================  =======  ==========================================================
``a_slot_memory``              encoder  The slot of every chain holds memory 2 or 3
``a_slot_no_b3``               encoder  A chain under a memory-2 slot finds no B3 edge in the
                                        slot's lane tables
``a_chain_no_b3``              encoder  The tables copied for a memory-2 chain hold no B3 edge
``a_chain_frame``,             encoder  A chain starts at position 0 and keeps its slot until
``a_chain_slot``                        the next chain starts
``a_m2_info_no_b3``,           encoder  Under memory 2 no information edge and no parity
``a_m2_feedback_no_b3``                 feedback is added into the set of row block t+3
``a_m2_t3_clear``              encoder  Under memory 2 the set of row block t+3 is clear in
                                        phases 1 to 5 of position t
``a_term_first``,              encoder  Termination words start at word 0 of position 12-M
``a_term_held``                         and last to the end of the frame
``a_term_chain_end``,          encoder  A chain starts right after the last termination word,
``a_chain_after_term``                  and every chain after the first since reset starts
                                        only there
``a_term_no_feedback``         encoder  The last termination position feeds no row block
``a_frame_memory``             framer   The memory fixed at a frame start is 2 or 3 and is that
                                        of the frame's slot
``a_chain_first``,             framer   A chain starts with the first frame after reset and
``a_chain_after_last``                  with every frame after a last frame, and only there
``a_chain_memory``             framer   A frame that starts no chain keeps the slot and memory
                                        of its chain
``a_port_chain_first``,        framer   The same three rules on the encoder port, from the
``a_port_chain_after_last``,            last-frame flag of the overhead and the word flags
``a_port_chain_memory``
``a_term_exact``               framer   A word is flagged for termination exactly in positions
                                        12-M to 11 of a last frame
``a_last_slots``               framer   The valid map of a last frame marks only slots that end
                                        at or before bit (12-M)KZ - 32
``a_crc``                      framer   The last 32 information bits of position 11-M hold the
                                        CRC of positions 12-2M to 11-M
=============================  =======  ==========================================================

Each assertion of the table was seen to fail with a one-line fault in a copy
of the encoder or the framer, and the two slot checks of the encoder with a
copy of its bench that loads memory 0 and 1, or memory 2 for a memory-3
profile. A fault that takes the memory of a new chain's first frame from the
old slot fails ``a_frame_memory`` and ``a_chain_memory`` but passes the framer
bench's frame comparison, because the framer reads that memory only in a last
frame. Cover properties count last frames, CRC words and termination runs
under each memory and chain starts that change the memory in both directions.
The two benches hit each of them.

4.2 Probes of the switch, the register block and the chain boundaries
---------------------------------------------------------------------

Three groups of seeded top-level tests probe the places that the memory-3
tests above leave thin. Each compares every block, counter snapshot and arm
verdict with the model, and adds the checks of the specification named
below. They are written from the specifications and the model, with no
reading of the RTL, except the boundary tests, which follow a reading of the
memory-3 RTL changes.

=========================  =====  ======================================================
Tests                      Lines  What they drive and check
=========================  =====  ======================================================
``probe_chain_*``          8      Two or three switches between the memories at random
                                  leads of 8 to 15, each arm at or just after the chain
                                  limit and after a refused arm one frame short of it,
                                  with ``DEC`` writes, client load changes, snapshots
                                  and refused arms between them. ``+edge=1`` writes
                                  ``ITERS`` twice near a chain boundary, so that the
                                  switch passes a full window at 1 to 3 iterations.
                                  Switch and unannounced counts, port counts, no block
                                  lost
``probe_reset_*``          7      One TX, RX or ``rst_n`` reset at a random cycle of a
                                  memory-3 chain, half of them in its last frame, with
                                  the delivery windows of the Interface Specification
                                  (sections 4.3 and 4.4)
``probe_lost_*``           5      Erased overheads of chosen announcing frames and of
                                  the target's AW, with the unannounced count from the
                                  countdown rule and markers only in the frames that
                                  the Functional Specification allows (section 5.5)
``regs_probe_load*``       2      Random legal and illegal profiles over B0 to B3 and
                                  the memory field in random write order and strobes,
                                  with 13 directed cases where several rules fail. The
                                  cause is computed by the test from the load rules and
                                  checked against the model's, and every status and
                                  error read of the busy window is checked by cycle
``regs_probe_arm_*``       3      Arms one frame short of, at and past the 20- and
                                  28-frame limits under each memory, with leads 7, 8,
                                  15, 16 and random ones, partial strobes, pending and
                                  invalid targets
``regs_probe_in_use_m3``   1      Writes and loads to slots held by each path and by an
                                  armed switch, an illegal load under traffic, and
                                  counter sums over snapshots
``last_frame_*``,          14     A line gap or RX reset from the termination positions
``boundary_zero_*``,              of a memory-3 last frame, a last frame that primes the
``late_vote_*`` and six           window, zero LLRs across a change of memory, a late
memory-3 copies of older          third vote, and older tests run under memory 3
tests
=========================  =====  ======================================================

None of them found a difference between the design and the model. The two
``late_vote_*_z40p3`` entries run in the reduced build, outside CI.

5 Cover Points
==============

The testbench samples its cover points at the ports. The register view of
the cover module follows the accepted writes to ``CTRL``, ``DEC``, ``ARM``
and the ``ROWS`` and ``MEMORY`` fields of the slots, and the frames on
``tx_data`` and the ``STATUS`` reads give the profile in use. The cover
points of memory 3 are listed below.

===================  ===================================================================
Cover group          Bins
===================  ===================================================================
``memory_cover``     Rate 5/6 and 7/8 against memory 2 and 3, crossed, sampled at every
                     frame start on ``tx_data`` and every ``STATUS`` read with ``RX_RUN``
``tx_switch_cover``  Memory of the old and new TX chain (``tx_m2_to_m2``, ``tx_m2_to_m3``,
                     ``tx_m3_to_m2`` and ``tx_m3_to_m3``), sampled when the slot of a frame
                     on ``tx_data`` differs from the frame before it without a TX reset
                     between them
``rx_switch_cover``  The same four directions for the receive path (``rx_m2_to_m2`` to
                     ``rx_m3_to_m3``), sampled when two ``STATUS`` reads in lock show a
                     change of ``RX_SLOT``
===================  ===================================================================

The coverage report adds the counts of bins that carry the same name, so the
two switch groups are separate cover groups with bin names of their own.
Every bin of both groups was hit in the coverage files of ``switch``,
``switch_m2_m3_min``, ``switch_m3_m3`` and the 14 ``arm_*`` entries. The
whole ``make coverage`` was not run with the two groups.

The ``pair_cover`` group covers a vote pair that is armed again after it
has ended. Its ``pair_ended`` bin is sampled when two ``STATUS`` reads in lock
show ``RX_ARMED`` fall, and its ``pair_rearmed`` bin when a later rise comes
after an announcement on ``tx_data`` of the same slot whose target frame lies
a nonzero multiple of 16 frames after the ended one. Frames are numbered on
the grid of the first TX frame, so a restart on that grid keeps their
numbers, and a loss of lock, an RX reset or a restart off the grid forgets
the pairs. The ``arm_repeat`` entries of the 12-processor build hit both
bins.

The saturation of the window memory's two-delta tap cannot be seen at the
ports, so it is counted in the window unit bench (``dv/unit/wmem``). Its
reference model sums the B3 delta of processor i and the B0 delta of
processor i+1 for the tap that takes both in one cycle, and the branches that
find the sum above 127, below -127, or inside the range where a limit after
either delta alone would give another result are the three points. The
coverage report counts the taken branches of these three lines in the bench's
coverage data (``dv/coverage/bench_points.txt``) and fails when one is never
taken or missing from the data. The bench itself fails on the same counts.

A bin is sampled at most once per clock edge, so no run can count a bin more
often than it has clock edges. The cover module counts the clock edges of the
run in a cover property (``run_cycles``), which the simulator writes into the
same coverage file as the bins. The coverage report reads each run's file on
its own and fails when a bin counts more than the run's edges, or when a file
holds bins but no edge count. In the receive-only build the TX groups are
never sampled, and with no other reference the simulator made them locals of
the start-up code and freed them there, so their bins were written from freed
memory at counts near 2e9. The cover module therefore reads every group at the
end of the run, which keeps each one alive, and fails the run when one was
never made.

The check was run on coverage files from ``make tb-test
BUILD_NAME=z40p12_rxonly``. The files of ``rxonly_e2e`` and ``rxonly_e2e_m3``
written before the fix hold bins of up to 1,965,978,742 and no edge count,
and fail. After the fix the largest bin of those two and of
``regs_basic_rxonly`` is 4 in runs of 6,613 to 7,471 cycles, and every file
passes. The whole ``make coverage`` was not run with
the check.

6 What Is Not Run
=================

The following are not run or not checked:

- The full-size build (Z = 160) runs its eight top-level entries outside CI.
  Every other test runs at Z = 40.
- No simulation of a netlist with timing. The synthesized reduced top runs
  two top-level tests without delays.
- No layout of the whole reduced build. Units are laid out alone, and the
  paths between them are covered only by the port delays of the unit
  constraints.
- No DRC or LVS outside the router's own checks.
- Four-lane striping and the other later work of the requirements are not
  built, so nothing of them is tested.
- The latency of the ``perf`` entries at full size is checked against the
  requirement of 360 cycles only, not against the bound of the Functional
  Specification (section 1.3). The three ``perf_switch`` entries are held to
  the bound, and passed at 297 cycles on commit ``a4b872e``, with every
  checker bound.
- The block scoreboard does not judge a gap that corrupt marked blocks
  could cover while an allowance is open, and it counts a missing block as
  lost when the model has no trust verdict for its frame, as in a frame cut
  by a loss of lock or an RX reset (section 1.2).
- A Verilator warning in a checker file of ``dv/sva`` does not fail a
  top-level build, as one in a testbench file does. The builds give about
  20 such warnings (widths, unused signals, a blocking assignment and one
  long ``$past``), which were not cleared.
- The two-delta tap saturation is counted in the window unit bench only, not
  at the top level (section 5).
- No early-stopping entry runs at full size. ``rxonly_e2e_stop`` and
  ``stop_e2e_z40p3`` were not run for the results of section 7.4, and
  ``make coverage`` was not run with the early-stopping cover groups. Their
  bins were checked in the coverage file of ``stop_gate_toggle`` and, for
  ``stop_cover``, in the stop counts that every test log prints.
- The testbench does not measure the fraction of register clocks or of
  delay-line accesses that early stopping saves. It sees the gates only
  through values that must not change.
- The block order at the deframer is proved without bound at Z = 40 only,
  where no two blocks end in one position, and to 84 cycles from reset at
  Z = 160 outside CI. The time a slot stays in receive use after its last
  exit word is proved the same way for the deframer's part, and is checked
  by an assertion in simulation, not proved, for the window memory's part.

7 Early Stopping
================

Early stopping is checked at the top level against the model's stop rule
(Functional Specification, section 5.9). Every accepted ``DEC`` write passes
``EARLY_STOP`` to the model with ``ITERS`` and ``OFFSET``, tagged by the entry
rule of the Interface Specification (section 2.2), and a refused write passes
nothing. Every client block, marker, counter word and histogram bin read
after a snapshot is compared with the model as in the other tests, ``UPDATES``
(``CNT[14]``) included. Three test list arguments run any traffic test with
the new controls:

* ``+early_stop=1`` sets ``EARLY_STOP`` after every block reset, so the test
  runs with stopping on from its first position.
* ``+gate_open=1`` keeps ``CTRL.GATE_OPEN`` set in every ``CTRL`` write of the
  test.
* ``+scan_en=1`` holds ``scan_en`` high from the first cycle. Otherwise the
  testbench drives it low.

7.1 Checks
----------

Besides the model comparison, the testbench applies the rules below, which
follow from the specifications alone.

==============================  ============================================================
Check                           Rule
==============================  ============================================================
``UPDATES`` bound               Every row block that the histogram counts adds 1 to N_PROC
                                updates, so ``UPDATES`` of a snapshot lies between the sum
                                of its bins and N_PROC times that sum
Stop at processor 0             The model never stops a row block at processor 0
Stopping off                    A model that never received ``EARLY_STOP`` set stops no
                                row block
Stopping tested                 A test that set ``EARLY_STOP`` and fed more than four
                                frames must see the model stop at least one row block
Reset values                    ``DEC`` reads its reset value after ``rst_n`` and keeps
                                ``EARLY_STOP`` through an RX reset, in the reset tests run
                                with ``+early_stop=1``
==============================  ============================================================

The model reports how many counted row blocks it stopped at each
processor, and the totals of reads and updates. Every test prints them in
its log (``stop:`` lines).

7.2 Entries
-----------

The entries run at Z = 40 with 12 processors, except ``rxonly_e2e_stop``,
which runs in the receive-only build, and ``stop_e2e_z40p3``. They are
listed in the table below.

=============================  ===================================================================
Entry                          Case
=============================  ===================================================================
``stop_e2e_*``                 Traffic with stopping on under the four reference profiles with
                               12 and 6 iterations at 4.0 or 4.4 dB, and with 2 iterations at
                               8.0 dB, where processor 0 finds enough row blocks satisfied for
                               processor 1 to stop them
``stop_toggle``                ``EARLY_STOP`` turned on, off and on again with the window full,
                               five frames apart, on an error-free run
``stop_toggle_fast_m3_78``     Sixteen changes of ``EARLY_STOP`` 1 to 40 cycles apart, so that
                               neighbouring positions enter with different values
``stop_gate_toggle``           Ten changes of ``EARLY_STOP`` at 6 iterations, each with a change
                               of ``GATE_OPEN`` or of ``scan_en`` at any phase of a slot
``stop_iter_change``,          ``ITERS`` lowered to 4 with the window full and raised again, and
``stop_iter_change_m3_78``,    the sweep from 1 to 12 and back, with stopping on
``stop_iter_sweep_m3``
``stop_switch_min``,           Three switches at the minimum spacing with a 200 Gb/s client,
``stop_switch_m2_m3_min``,     between the rates of memory 2 and between the memories
``stop_switch_m3_m2_min_78``
``stop_zero_burst_pos0``,      Zero LLRs over the whole of position 0, and of position 3 under
``stop_zero_burst_m3_pos3``    memory 3
``stop_relock``,               A slip of one line bit, the loss of lock and the relock with its
``stop_relock_m3_78``          priming frame
``stop_switch_lost_lock``      Lock lost by a gap of five frames during a switch countdown
``stop_reset_rst_n``,          ``rst_n``, TX reset and RX reset alone in mid-traffic, each with
``stop_reset_tx``,             an access in the first cycle after the reset (sections 4.3 and 4.4
``stop_reset_rx``              of the Interface Specification)
``stop_gate_open``             Traffic at 6 iterations with ``GATE_OPEN`` set
``stop_scan_en``               Traffic at 6 iterations with ``scan_en`` held high
``stop_snapshots``,            Twelve snapshots at random spacing, half of them clearing, with
``stop_snapshots_m3_78``       ``EARLY_STOP`` and ``ITERS`` moved between some of them
``regs_stop``                  Reset values of ``DEC``, ``CTRL`` and ``CNT[14]``, a ``DEC`` read
                               in the first cycle after each ``rst_n``, byte strobes on
                               ``EARLY_STOP`` and ``GATE_OPEN``, refused ``DEC`` writes that
                               keep ``EARLY_STOP``, both fields kept through path resets, and
                               ``CNT[14]`` read-only with the next address unlisted
``random_ops_stop``            The random test with ``EARLY_STOP`` drawn in every ``DEC`` write
``rxonly_e2e_stop``            Receive-only build with stopping on and two switches of the far end
``stop_e2e_z40p3``             Reduced build (3 processors) with stopping on, run only when named
=============================  ===================================================================

7.3 Cover points
----------------

The cover groups of early stopping are listed below. Processor 0 never
stops a row block, so it has no bin.

=======================  ===================================================================
Cover group              Bins
=======================  ===================================================================
``stop_cover``           Processors 1 to N_PROC - 1, each hit when the model has stopped a
                         counted row block there, read at the end of the test and before
                         the model is renewed after ``rst_n``. The simulator names the
                         bins by index, so ``stop[k]`` is processor k + 1
``stop_change_cover``    ``EARLY_STOP`` turned on and turned off by an accepted ``DEC`` write
                         within 16 cycles of a ``STATUS`` read in lock with ``RX_RUN``
``gate_forced_cover``    The first cycle in which ``GATE_OPEN``, or ``scan_en``, holds the
                         gates open while the receive path is enabled and out of reset
=======================  ===================================================================

7.4 Results
-----------

Every entry of section 7.2 that runs at Z = 40 with 12 processors passes
(``make tb-test BUILD_NAME=z40p12``), 35 entries, and so do the 143 older
entries of that build, run on the same tree with early stopping off. The model stopped row blocks at every
processor from 1 to 11 over the list. At 4.0 and 4.4 dB with 12 iterations
the stops spread over processors 4 to 11, and at 6.0 dB they fall mostly on
processors 2 to 4. With 2 iterations at 6.0 dB the model stopped no row
block, because processor 0 rarely finds a row block satisfied there, so the
two-iteration entries run at 8.0 dB.

The histogram alone does not show whether stopping is on, because a stopped
row block keeps the bin of its lowest satisfying processor. ``UPDATES`` does.
In one run the model received ``EARLY_STOP`` for a word far past the end of
the test, after ``rst_n``, while the design stopped from the first position.
Every block and every histogram bin still matched, and only ``UPDATES``
differed (1,004 in the design against 3,426 in the model).

8 Early Stopping at Full Size
=============================

The activity of the check processors is counted by a monitor that every
top-level build compiles (``dv/tb/tb_activity.sv``). It is bound to every
``scw_clkgate`` and every ``scw_ram_1r1w`` instance, and an instance counts
for processor i when its hierarchy runs through the generate scope of that
processor (``g_proc[i]``), so the RAMs of the window memory are left out. A
gate passes the clock in a cycle when ``enable`` or ``test_enable`` is high at
the rising edge. A delay line is read in a cycle when ``re`` is high and
written when ``we`` is high. The full build holds 130 gates and 34 delay lines
in its processors.

The monitor counts nothing unless ``+activity_from`` is given. Its arguments
are listed below.

======================  ================================================================
Argument                Meaning
======================  ================================================================
``+activity_from=N``    Counting starts N cycles after the first block leaves
                        ``m_axis``, once the window is full
``+activity_cycles=N``  Counting lasts N cycles. A run that ends sooner fails
``+activity_list``      One line per gate and delay line with its counts
======================  ================================================================

At the end of a run the monitor prints the fraction of gate cycles in which a
gate passed the clock and the fraction of port cycles in which a delay line
was read or written, for each processor and for all twelve, as lines of the
form ``activity: gate_clock_fraction=F delay_access_fraction=F``. It also
prints the mean number of iterations per row block, which is UPDATES
(``CNT[14]``) divided by the sum of the histogram bins, both read by the test
after one snapshot. The ``perf`` test reads them after its last snapshot, so
the mean covers every row block since reset. A run fails when counting never
started, its window was cut short, no gate or delay line was found, or no
snapshot was read whole.

8.1 Entries
-----------

The full-size entries of early stopping are listed below. Every entry
compares each client block and each counter word and histogram bin read
after a snapshot with the model, and holds throughput to at least 0.98
positions per slot and latency to 360 cycles, as the entries of release 1.1
do.

===============================  =============================================================
Entry                            Case
===============================  =============================================================
``perf_es_full``,                Throughput and latency at 12 iterations with stopping on, on
``perf_es_full_78``,             a clean line, profiles 0 to 3
``perf_es_full_m3_*``
``perf_switch_es_full``,         Switch at 6.0 dB with stopping on, memory 2 to 2, 2 to 3
``perf_switch_es_full_m2_m3``,   and 3 to 2, error-free and with no block lost
``perf_switch_es_full_m3_m2``
``act_es_full_*``,               Activity at 6.0 dB with stopping on and off, profiles 0 to 3
``act_full_*``
``act_es_ber_full_*``,           Activity at the noise level of the accuracy measurement, with
``act_ber_full_*``               stopping on and off, profiles 0 to 3
===============================  =============================================================

The activity entries count 1,152 cycles (16 frames) from one frame after the
first delivery. The noise level of the accuracy measurement is the Eb/N0 at
which the fixed-point decoder crosses post-FEC BER 1e-5 in the model's
accuracy run (3.515, 3.884, 3.487 and 3.854 dB for profiles 0 to 3). Runs at
that level are not error-free, so their marked blocks are compared with the
model like the others, and no error-free check applies.

8.2 Results
-----------

Every full-size entry passes on commit ``9d4de30``, the 23 entries of
section 8.1 and the eight of release 1.1 (``make tb-test
BUILD_NAME=z160p12``). Throughput and latency do not change with stopping
on. The figures are listed below. In each activity row the four profiles are
given in the order 0, 1, 2, 3.

=====================================  ==============================  ===================================  =====================================  =========
Figure                                 Condition                       Value                                Make target (``TESTS=``)               Commit
=====================================  ==============================  ===================================  =====================================  =========
Throughput at 12 iterations            Stopping on, clean line         0.9985, 1.0002, 0.9985, 1.0002       ``perf_es_full*``                      ``9d4de30``
                                                                       positions per 6 cycles from
                                                                       delivered blocks
Latency, last LLR to last payload bit  Stopping on, clean line         297 cycles for each profile          ``perf_es_full*``                      ``9d4de30``
Throughput across a switch             Stopping on, 6.0 dB             1.0000 positions per 6 cycles,       ``perf_switch_es_full*``               ``9d4de30``
                                                                       memory 2 to 2, 2 to 3 and 3 to 2
Latency across a switch                Stopping on, 6.0 dB             297 cycles in each run               ``perf_switch_es_full*``               ``9d4de30``
Switch                                 Stopping on, 6.0 dB             No block marked or lost, every       ``perf_switch_es_full*``               ``9d4de30``
                                                                       block equal to the model
Gate clock fraction                    Stopping on, 6.0 dB             0.2294, 0.2380, 0.2296, 0.2295       ``act_es_full_*``                      ``9d4de30``
Gate clock fraction                    Stopping off, 6.0 dB            0.7051 for each profile              ``act_full_*``                         ``9d4de30``
Gate clock fraction                    Stopping on, BER 1e-5 level     0.6857, 0.6871, 0.6976, 0.6966       ``act_es_ber_full_*``                  ``9d4de30``
Gate clock fraction                    Stopping off, BER 1e-5 level    0.7051 for each profile              ``act_ber_full_*``                     ``9d4de30``
Delay-line access fraction             Stopping on, 6.0 dB             0.3069, 0.3197, 0.3070, 0.3070       ``act_es_full_*``                      ``9d4de30``
Delay-line access fraction             Stopping off, 6.0 dB            1.0000 for each profile              ``act_full_*``                         ``9d4de30``
Delay-line access fraction             Stopping on, BER 1e-5 level     0.9782, 0.9801, 0.9921, 0.9913       ``act_es_ber_full_*``                  ``9d4de30``
Delay-line access fraction             Stopping off, BER 1e-5 level    1.0000 for each profile              ``act_ber_full_*``                     ``9d4de30``
Mean iterations per row block          Stopping on, 6.0 dB             3.500, 3.626, 3.495, 3.468           ``act_es_full_*``                      ``9d4de30``
Mean iterations per row block          Stopping off, 6.0 dB            12.000 for each profile              ``act_full_*``                         ``9d4de30``
Mean iterations per row block          Stopping on, BER 1e-5 level     11.490, 11.619, 11.731, 11.801       ``act_es_ber_full_*``                  ``9d4de30``
Mean iterations per row block          Stopping off, BER 1e-5 level    12.000 for each profile              ``act_ber_full_*``                     ``9d4de30``
=====================================  ==============================  ===================================  =====================================  =========

With stopping off every processor reads every row block at 12 iterations,
so every delay line is read and written in every cycle, and the gates whose
enable holds for one phase of six (hold, new, out and link) open in a sixth
of the cycles. The gate fraction is therefore the same at every noise level.
With stopping on at 6.0 dB most row blocks stop at processors 3 and 4, and
the processors above them are idle. The mean iterations count every row
block since reset, about 300 per run, so they are close to but not the same
as the model's figures of section 2.2, which come from longer chains.

The activity entries were run once each. The switch runs with activity
counted, and the activity of a reduced iteration count, were not run.
