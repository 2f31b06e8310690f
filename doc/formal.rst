=============
Formal Proofs
=============

The window control, the register block, the deframer and the check
processor control are proved by SymbiYosys on small builds, against
properties taken from the Functional Specification (sections 5.2 to 5.6,
5.9, 6.1 and 6.2) and the Interface Specification (sections 2.5, 3 and 4).
Each proof reads the RTL through the SystemVerilog front end of Yosys, with
its properties written as immediate assertions in a harness under
``dv/formal``. The properties of the window, slot and order proofs are also
written as concurrent assertions in checker modules under ``dv/sva``, bound
into the units and run in the simulator on four top-level tests. The
conveyor proof has no such checker (section 7). ``make formal`` runs the
proofs and the simulation runs. It fails on a
proof that does not pass, on a time-out of 900 s per task, on a missing tool
and on a failed simulation.

1 Proof builds
==============

The proofs run at the smallest build that elaborates, set by the file-list
defines ``SCW_Z`` and ``SCW_N_PROC`` of the package. The conveyor proof runs
at N_PROC = 2, the smallest build in which two processors share a read cell
and a tap. The deframer proof runs
at Z = 40, the reduced build, because the valid map must lie in the first
exit word of a frame. A bounded task and a cover task of it also run at
Z = 160, outside ``make formal`` (``make formal-full``). The builds are
listed below.

=========  ====================================  =====  ==========  ===============
Proof      Units                                 Z      N_PROC      Script
=========  ====================================  =====  ==========  ===============
window     ``scw_wctl``, ``scw_wmem``            1      1           ``window.sby``
conveyor   ``scw_wctl``, ``scw_wmem``            1      2           ``conveyor.sby``
slots      ``scw_regs``, ``scw_regs_load``       1      1           ``slots.sby``
order      ``scw_ohp`` and its four submodules   40     1           ``order.sby``
order      the same, tasks ``full*``             160    1           ``order.sby``
gate       ``scw_proc_ctl`` of processor 1       1      2           ``gate.sby``
=========  ====================================  =====  ==========  ===============

The window proof connects to the two units only through their ports, the
entry interface between them and the exit interface. The processors are left
out, and their write-back inputs to the window memory are free because they
carry only data. The register settings and the arm are free in every cycle.
The coupling memory of each profile is free as well, and is 2 or 3 while its
slot is valid, because a load validates no other value. Frames of either
memory and chains that switch between them are therefore covered.
The aligned words follow the delivery rules of the aligner: the first word
after a gap is word 0 with the lock-start flag, every later word is the next
word of the frame without the flag, and the AW result is held within a frame.
A fall of ``rx.valid`` is taken as loss of lock.

The window and conveyor proofs share one harness module,
``scw_window_harness``. It holds the two units and their interfaces, drives
them from the free inputs under the rules above, and keeps the record of
every row block that entered, one per slot, for as many slots as the window
holds. A reset or a loss of lock clears the records. Each proof instantiates
the module and adds its own properties and, for the conveyor, the rules of
the write-backs.

In the slots proof the TX and receive path inputs are free, except that the
receive path claims only a valid slot. The APB requester holds each transfer
from its setup phase to its access phase. The profile is observed through one
bit at an index that is chosen freely and then held, which stands for every
bit of both profiles.

2 Window schedule
=================

The harness carries the records of the entering positions through a shift
register of 3 N_PROC + 4 slots, following the schedule of the Functional
Specification (section 5.2). The record sampled in the last phase of slot p
must leave in slot p + 3 N_PROC + 4. A loss of lock clears every record. The
exit is compared with this schedule in every cycle. The harness also counts
down the 30 cycles after the last exit word of each slot, over which the slot
must stay in use.

The window properties are listed below.

======================  ==================================================================
Property                Statement
======================  ==================================================================
``exit_phase``          Word k of a leaving position leaves at phase k of the slot timer.
``exit_valid``          A position leaves exactly when the schedule holds a valid record
                        for that slot, so none is lost, duplicated or left over after a
                        loss of lock.
``exit_record``         The leaving tag and row-block descriptor equal those of the
                        position as it entered, slot included, so positions leave in order
                        and under the profile that they entered with.
``entry_held``          The entering record is held from phase 1 to the end of its slot.
``entry_desc``          The descriptor of row block p is valid with position p and names
                        the same slot.
``entry_pos``           A valid position number is below 12.
``entry_memory``        A valid position carries memory 2 or 3.
``entry_claim_memory``  Position 0 carries the memory of the profile of its slot in the
                        cycle of the claim.
``entry_frame_memory``  Every position of a frame carries the memory of its position 0.
``entry_term``          Only positions 12 - M to 11 enter as termination positions, with M
                        the memory of the frame.
``entry_term_span``     Positions 12 - M to 11 of a frame all enter as termination
                        positions, or none of them does.
``entry_last``          The last-frame flag of a position equals its termination flag.
``entry_skip``          Row block p is skipped exactly when its frame is not delivered
                        (a priming frame) and p is below the memory of the frame.
``entry_masks``         Row block p masks B1 when p is position 0 of a chain, B2 when p is
                        position 0 or 1, and B3 when p is position 0, 1 or 2.
``entry_order``         Positions entering in consecutive slots are consecutive in frame
                        order, and the frame index steps after position 11.
``entry_frame_slot``    Every position of a frame enters under the slot of its position 0.
``claim_single``        At most one slot is claimed in a cycle.
``claim_valid``         Only a valid slot is claimed.
``claim_record``        A claim is followed by a valid position 0 under the claimed slot.
``record_claimed``      A valid position 0 enters only under a slot claimed for it.
``slot_held``           A slot is in use from its claim, through every slot in which the
                        window carries one of its positions, up to its last exit word.
``release_hold``        A slot stays in use for 30 cycles after the last cycle E of the
                        slot in which its last valid position leaves, that is up to cycle
                        E + 30.
``release_free``        A slot in use is held by a claim, a position in the window or in
                        the cycle before, the 30 cycles after its last exit word, or the
                        arm, so without them it leaves use in cycle E + 31.
======================  ==================================================================

Every position therefore leaves 6 (3 N_PROC + 4) cycles after it enters, word
for word. This is 42 cycles in the proof build and 240 cycles at N_PROC = 12.
The bound is exact. The window proof does not check which frame rule 5 marks
for termination against the slot of the next frame. The conveyor proof
(section 2.1) checks it where no arm is involved.

2.1 Conveyor with two processors
--------------------------------

The conveyor proof connects to the same two units through the same harness
module, with the same rules for the aligned words and the profile memories,
at N_PROC = 2.
This build has three conveyor segments, the shared read cell 23 and the tap
of cell 40 that takes the B3 write-back of processor 0 and the B0 write-back
of processor 1 (Functional Specification, section 6.2). The write-backs are
free in every cycle, except for two rules that a processor must keep
(sections 5.3 and 6.2): the write-back phase is the timer phase less WB_LAG,
modulo 6, and every delta lies within -120 to 120.

One word is watched. The solver chooses the cycle t0 in which it sits in cell
0, the entry register of the window control, and the harness follows it from
cell to cell. At every tap the harness adds each valid write-back that
reaches the word, in full precision, and limits the sum once to -127 to 127.
A reset or a flush ends the watch, because the words on the conveyor are then
undefined. The watched word need not belong to a valid position, so words of
invalid and priming positions are checked as well.

The conveyor properties are listed below, for processor i and matrix m.

===================  ===============================================================
Property             Statement
===================  ===============================================================
``read_stage``       Processor i reads the watched word through Bm in cycle
                     t0 + 18i + 6m + 5, as it leaves stage 3i+m. The word read
                     carries every write-back that reached it at an earlier tap.
``read_shared``      In every cycle, B3 of processor 0 and B0 of processor 1 read
                     the same word.
``read_phase``       The read phase of every processor is the slot timer phase.
``read_desc``        In slot u, processor i is given the descriptor of row block
                     u - 3i - 1, or an invalid one when that row block did not
                     enter valid or was cleared by a loss of lock.
``exit_hard``        In cycle t0 + 18 N_PROC + 23 the exit carries the hard
                     decisions of the watched word after its last tap.
``exit_zero``        In the same cycle the exit carries its zero flags.
===================  ===============================================================

The write-back timing is proved through these reads. A write-back of Bm by
processor i must reach the word in cell 18i + 6m + 21 in the cycle in which
it is sent, or a later read or the exit differs. At cell 40 both write-backs
must be added before the one limit, so that a posterior of 120 with
write-backs of +20 and -15 becomes 125.

Rule 5 is checked as position 0 of frame F+1 enters directly after a valid
position 11 of frame F. The aligner then delivers word 23 of F+1, which
carries the AW result of F+1. Two properties compare the termination flag of
position 11 of F with the slot that rule 1 gives F+1.

===================  ===============================================================
Property             Statement
===================  ===============================================================
``rule5_hit``        When the AW of F+1 hit, F entered with termination positions
                     exactly when the AW polarity of F+1 differs from the slot of F.
``rule5_miss``       When the AW of F+1 missed, and no arm was offered or held
                     (``rxctl.armed``) from the entry of position 0 of F to that of
                     position 0 of F+1, F entered without termination positions.
===================  ===============================================================

For its induction the rule 5 task also proves six entry properties of
section 2 at N_PROC = 2, checked in the last phase of each slot. They are
``frame_memory``, ``frame_term``, ``frame_order``, ``frame_slot``,
``frame_same_memory`` and ``frame_term_span``. The rule 5 check also waits
until the aligner has delivered 42 words without a gap. Every valid position
11 implies this, because delivery starts at word 0 of a frame.

3 Slot ownership
================

A slot is busy while the TX path or the receive path has it in use, while
the receive path claims it in that cycle, or while an arm of the deframer
vote holds it (Interface Specification, section 2.5). The harness counts a load as
running for the 30 cycles after the access that starts it. The slot
properties are listed below.

=====================  ===================================================================
Property               Statement
=====================  ===================================================================
``write_refused``      A write to a slot window that was busy in its setup cycle, or
                       during a load, returns ``pslverr``.
``load_refused``       A load of a slot that was busy in its setup cycle, or during a
                       load, returns ``pslverr``.
``held_valid``         A busy slot that is valid is still valid in the next cycle.
``held_profile``       The profile of a busy valid slot is unchanged in the next cycle.
``load_count``         The harness load count stays within 30 cycles.
=====================  ===================================================================

A claim and a held arm count as busy in their own cycle, so these properties
also state that the claim or the arm wins a collision with a slot write or a
load command. The cover task reaches a write refused under a held arm
(``arm_refused_write``).

The profile task proves ``held_profile`` and ``load_count`` together with two
lemmas of the load engine: a column is written only while a load runs
(``lemma_column_busy``), and the slot under load is never valid
(``lemma_load_invalid``). Without them the induction had to span a whole
load of 30 cycles and needed 34 steps. With them it closes in 4.

4 Client block order
====================

The order proof connects to the deframer through its ports only. Its
properties count blocks. Every count restarts with a reset or a clear, and
a selected block is counted in the cycle in which the exit word that holds
its last bit leaves the window. A block is selected when its frame is
delivered, its slot index is below the block slots of the frame's rate (8 at
rate 5/6 and 9 at rate 7/8 at Z = 40) and its valid-map bit left the window
as a one or as a zero bit (Functional Specification, section 5.4).

One block, chosen freely by the solver as its bit 0 leaves the window, is
watched. Bit 0 of every block is 1 in the watched block only, and every other
bit is free. Syndromes, the CRC and the verdict values reach only the marker
and the vote, so they fall outside the cone of the properties and are
removed before the proof. What is left of the deframer moves payload bits without reading them,
so the watched block stands for every block.

The window exit is free except for the rules below, which restate what the
window proof shows or what the Functional Specification (sections 5.2 and
5.6) requires.

* The slot timer steps one phase a cycle. It can jump only while the exit
  has been empty since a reset or a clear, as it does at a lock start.
* After a reset, a clear or a jump the exit stays empty for at least 42
  cycles, the shortest transit of the window (3 N_PROC + 4 slots at
  N_PROC = 1).
* The valid bit of a word is its tag's valid bit. A tag is held for the six
  words of its slot. A valid slot is followed by the next position of the
  same frame with the same slot and delivery flag, and position 11 by
  position 0 of the next frame or by an invalid slot. A run of valid words
  starts at word 0 of position 0.
* The clear reaches the deframer one cycle after the window clears its
  tags, so it comes with an empty exit.
* A slot in use has 3 or 4 rows, and its row count does not change within a
  frame.
* In the prove task only, a delivered frame follows a valid frame directly,
  because the first frame after an invalid slot, a lock or a reset is a
  priming frame (Functional Specification, section 5.2, rule 3). The bmc and
  cover tasks leave this rule out, so that the first frame after a reset can
  be delivered within their depth.

Around a clear, order means that a block may still leave in the cycle of the
clear, no block that was in flight leaves after it, and the blocks that
follow are counted from the first block selected after the clear. A reset
is treated the same way. A block that reaches into a termination position is
selected like any other, so the same properties apply where such a block
leaves marked.

The order properties are listed below.

=====================  ===================================================================
Property               Statement
=====================  ===================================================================
``block_selected``     A block leaves only when fewer blocks have left than were selected,
                       so no block leaves before it is complete, twice, or from a frame
                       that is not delivered.
``block_in_order``     The n-th block to leave carries the data of the n-th selected
                       block.
``block_in_time``      A selected block leaves within 31 cycles of the exit word that holds
                       its last bit, unless a reset or a clear comes first.
``block_slot_time``    A selected block leaves exactly 26 cycles after the last cycle of
                       the exit slot that holds its last bit, and one cycle later for each
                       selected block that ended earlier in that slot.
=====================  ===================================================================

The bound of 31 cycles follows from the release rule. A block whose last bit
leaves at phase 0 of slot u is released 30 cycles later, once row block
u + 3 has left and its syndrome is done, and it reaches the client port one
cycle after that. The verdict waits for row block u + 3 under every coupling
memory, so the bound and the delay below hold for memory-2 and memory-3
frames alike.

The last property is the deframer's part of the slot-use bound of the
Interface Specification (section 2.5), cycle E + 26 for the first block that
ends in a position and one cycle later for each further one. A position
holds at most 21 Z information bits, which is 840 at Z = 40 and less than a
block, so at Z = 40 every block is the first one to end in its position. At
Z = 160 up to four blocks end in one position. The ``full`` task checks the
properties there to 84 steps from reset, and the ``full_cover`` task shows
that this depth reaches a block that leaves after another one of its slot
(step 76).

The harness also holds 72 named lemmas that tie the deframer's state to the
counts. They cover the queue pointers, the queue records and bit 0 of each
queued block, the word register, the fill and block count, the shift stage,
the four position records that a verdict reads, and a history of the
validity of the last eight exit slots, from which the newest judged position
follows. The prove task asserts them with the properties, and with them the
induction closes in 3 steps. The bmc task leaves them out to save time.

5 Results
=========

The results below come from one run of ``make formal-proofs JOBS=2`` on this
tree, which ran every task through ``dv/formal/run.sh`` with at most two
proofs at once, on a shared machine that carried more jobs than it has
cores. The summary of ``run.sh`` gives the wall time and the processor time
of each task, that is the user and system time of the front end and the
solvers. The processor time depends far less on the load. A prove task is
unbounded, either by k-induction at the stated depth or by
property-directed reachability (PDR). A bmc task is bounded at the stated
depth from reset. A cover task finds a trace to each listed event, which
shows that the assumptions leave the assertions something to check.

The results of the run are listed below.

========  ===============  ====================  ======================  =====  ===============  ======  ======  =====
Proof     Task             Properties            Kind                    Depth  Engine           Result  Wall s  CPU s
========  ===============  ====================  ======================  =====  ===============  ======  ======  =====
window    ``prove``        all of section 2      unbounded, k-induction  44     smtbmc bitwuzla  pass    55      47
window    ``cover``        7 events              cover                   110    smtbmc yices     pass    113     89
conveyor  ``prove``        reads, taps and exit  unbounded, k-induction  20     smtbmc yices     pass    16      14
conveyor  ``rule5``        rule 5 and frame      unbounded, k-induction  44     smtbmc yices     pass    12      10
conveyor  ``cover``        4 events              cover                   64     smtbmc yices     pass    46      36
conveyor  ``rule5_cover``  2 events              cover                   110    smtbmc yices     pass    35      29
slots     ``prove``        all but held_profile  unbounded, PDR          none   abc pdr          pass    56      34
slots     ``profile``      held_profile          unbounded, k-induction  4      smtbmc yices     pass    27      23
slots     ``cover``        3 events              cover                   12     smtbmc yices     pass    31      22
order     ``prove``        all of section 4      unbounded, k-induction  3      smtbmc bitwuzla  pass    73      56
order     ``bmc``          all of section 4      bounded                 88     abc bmc3         pass    42      25
order     ``cover``        2 events              cover                   82     smtbmc yices     pass    109     88
========  ===============  ====================  ======================  =====  ===============  ======  ======  =====

The twelve tasks took 473 s of processor time in all, and the run took
310 s.

The window events are a valid position at the exit (reached at step 67), a
claim of slot 1 (step 20), an order check between two valid positions (step
31), a loss of lock with a valid record in the window (step 26), position 9
entering as a termination position of a memory-3 frame (step 79), and a
chain start that changes the memory from 2 to 3 and one from 3 to 2 (both
at step 97). The slot events are a refused write to a slot that the TX path
uses, an accepted slot write and an accepted load, each reached at step 3.
The order events are a clear while the watched block waits (step 55) and
the watched block leaving (step 81). The conveyor events are a tap that
takes two valid write-backs (step 42), one at which a limit after each
write-back would give another result (step 42), a read of the shared cell
while both processors are given a valid row block (step 44) and the watched
word at the exit (step 62). The rule 5 events are a frame with termination
positions before a frame whose AW hit with the other polarity, and a frame
without them before a frame whose AW missed with no arm, both at step 97.

The simulation runs of ``make formal`` (section 6) were not run on this
tree. Two earlier runs of ``make formal JOBS=2`` were made on the tree with
every unit at coupling memory 3, with yices on the window induction and the
order bmc task and with a separate harness for each window proof. The
second passed every task and every simulation run. In the first, on a
machine that carried about five times as many jobs as it has cores, the
order bmc task was stopped by the limit of 900 s at step 85 with no
assertion failed.

5.1 Engines
-----------

Each engine was chosen by the processor time of its task, run through
``dv/formal/run.sh`` on this tree, at most two tasks at once and beside other
work. Another engine was taken only where it decided the same properties at
the same depth. The harness of a run is either the former separate harness
of the window or conveyor proof, a draft of the shared harness, the shared
harness of this tree, or the own harness of the slots and order proofs. A
run stopped by hand is marked as such, with its wall time. The runs are
listed below.

========  ===============  ================  ========  =====  ================================
Proof     Task             Engine            Harness   CPU s  Outcome
========  ===============  ================  ========  =====  ================================
window    ``prove``        smtbmc yices      separate  151    pass, former engine
window    ``prove``        smtbmc yices      draft     136    pass
window    ``prove``        smtbmc bitwuzla   draft     42     pass
window    ``prove``        smtbmc bitwuzla   draft     47     pass
window    ``prove``        smtbmc bitwuzla   shared    47     pass, run of the table above
window    ``prove``        smtbmc boolector  draft     none   stopped at 135 s wall, base
                                                              case passed after 80 s
window    ``prove``        abc pdr           draft     none   stopped at 138 s wall, undecided
window    ``cover``        smtbmc yices      separate  80     pass
window    ``cover``        smtbmc yices      draft     97     pass
window    ``cover``        smtbmc bitwuzla   draft     232    pass
window    ``cover``        smtbmc boolector  draft     122    pass
window    ``cover``        smtbmc yices,     shared    107    pass
                           ``--stbv``
window    ``cover``        btor btormc       shared    none   stopped at 130 s wall, five of
                                                              the seven events reached
conveyor  ``prove``        smtbmc yices      separate  16     pass
conveyor  ``prove``        smtbmc bitwuzla   draft     26     pass
conveyor  ``prove``        smtbmc bitwuzla   draft     30     pass
conveyor  ``rule5``        smtbmc yices      separate  10     pass
conveyor  ``rule5``        smtbmc bitwuzla   draft     11     pass
conveyor  ``rule5``        smtbmc bitwuzla   draft     14     pass
conveyor  ``cover``        smtbmc yices      separate  41     pass
conveyor  ``cover``        smtbmc yices      shared    41     pass
conveyor  ``rule5_cover``  smtbmc yices      separate  31     pass
slots     ``profile``      smtbmc yices      own       24     pass
slots     ``profile``      smtbmc bitwuzla   own       41     pass
slots     ``profile``      smtbmc bitwuzla   own       35     pass
order     ``bmc``          smtbmc yices      own       151    pass, former engine
order     ``bmc``          abc bmc3          own       25     pass
order     ``cover``        smtbmc yices      own       88     pass
order     ``cover``        smtbmc bitwuzla   own       none   stopped at 305 s wall, both
                                                              events reached after 220 s
========  ===============  ================  ========  =====  ================================

Bitwuzla decides both halves of the window induction faster than yices, and
ABC's bit-level BMC reaches the 88 steps of the order bmc task in a sixth of
the time of yices. On the cover tasks yices is the fastest of the solvers
tried. The runs marked as draft used an earlier draft of the shared
harness, which kept the tags and descriptors of the records in two arrays.
It elaborates to other cells, and its window cover task took 97 s against
80 s for the separate harness under yices. The shared harness of this tree
holds the records as the separate harnesses did, and for each of the three
builds it elaborates to the same number of cells of every type.

The new engines were also checked against deliberate test bugs, each
planted in a throwaway copy of the harness and run with the engine of its
task. The order harness with a slot end delay of 25 cycles failed
``block_slot_time`` at step 81 under ABC, as it did under yices. Two copies
of the draft window harness ran under bitwuzla. The one that forbids a claim
of slot 1 failed ``claim_single`` in the base case at step 20. The one that
expects each position one slot early passed the base case, in which no
valid position reaches the exit within 44 steps, and failed ``exit_valid``
and ``exit_record`` in the induction step.

The tasks at Z = 160 run with ``make formal-full``, not in CI, and were not
run on this tree. Both tasks were run on the tree of the two earlier runs,
each through ``dv/formal/run.sh`` as that target calls it, partly at the
same time as each other, with at most two proofs at once. Their results
are listed below.

=========  ==============  ======================  ========  =====  ======  ======  =====
Proof      Task            Properties              Kind      Depth  Result  Wall s  CPU s
=========  ==============  ======================  ========  =====  ======  ======  =====
order      ``full``        all of section 4        bounded   84     pass    743     475
order      ``full_cover``  3 events                cover     78     pass    230     185
=========  ==============  ======================  ========  =====  ======  ======  =====

The ``full_cover`` events are the two order events above, reached at steps
47 and 75, and a watched block leaving one cycle after another block of its
exit slot (step 76). Both tasks leave the lemmas out, because some of them
hold only where no two blocks end in one position.

The paragraphs below record how the slot profile and order prove tasks
reached their present form. These runs were made on earlier trees, before
coupling memory 3 unless stated otherwise.

Before the load engine lemmas the slot profile task needed 34 steps. It took
771 s of its 900 s limit on a loaded machine and 436 s on a quieter one, and
a later run on a loaded machine was stopped by the 900 s limit.

With the first 37 lemmas, k-induction over 8 steps in the order prove task
was not decided in 10 minutes with yices or in 4 minutes each with boolector
and bitwuzla. The later attempts are listed below. An undecided run was
stopped by hand at the time given.

================================  ================  =====  =======  =========
Attempt                           Engine            Depth  Seconds  Outcome
================================  ================  =====  =======  =========
properties only, primed exit      abc pdr           none   190      undecided
properties only, unprimed exit    abc pdr           none   590      undecided
70 lemmas                         smtbmc yices      3      600      undecided
70 lemmas                         smtbmc yices      5      600      undecided
70 lemmas                         smtbmc boolector  3      600      undecided
70 lemmas                         smtbmc bitwuzla   3      117      pass
================================  ================  =====  =======  =========

Only bitwuzla decided the induction step, so the prove task uses it. The
lemmas beyond the first 37 were found from failed induction steps at depths
2, 3 and 5, which yices returned in under a minute each. The trace of each
failed step was read, and where it started from a state that no run from
reset reaches, such as a fill of more than one block, a verdict older than
the one already taken or a gap in the slot history inside a delivered frame,
a lemma that excludes that state was added. Four of the first 37 lemmas were
restated more strongly the same way, and two first drafts on the order of
the verdicts were dropped for the exact lemmas on the slot history.

Outside the target, a copy of the deframer that drops the valid-map test
from its block selection, so that blocks of idle slots leave, failed
``block_in_order`` in the bmc task at step 69. The same copy failed the
induction step of the prove task in 23 s, at ``lemma_keep``, which ties the
deframer's choice of the blocks it keeps to the selected count. A copy of the
harness that expects a slot end delay of 21 cycles failed ``block_slot_time``
in a bmc run to 70 steps, at step 69. Both copies were run before the verdict
moved to row block p+3. With the verdict there, a copy of the harness that
expects a slot end delay of 25 cycles failed ``block_slot_time`` in the bmc
task at step 81.

Each property of section 2.1 was also shown to fail on a deliberate test
bug. Each bug was planted in a throwaway copy of the RTL outside the
repository, and the copy was run in a bounded task of the same harness, to
66 steps for the conveyor properties and to 110 steps for rule 5. The bugs
are listed below with the property that failed first and its step.

==================================================================  ========================  ====
Deliberate test bug                                                 Failed property           Step
==================================================================  ========================  ====
B3 of processor i read from the second read cell of segment i+1     ``read_shared``           3
Every read cell one cell early                                      ``read_stage``, 0 B0      8
Shared tap limits after each write-back                             ``read_stage``, 1 B3      44
Shared tap drops the B3 write-back                                  ``read_stage``, 1 B3      44
Hard decision 1 for a posterior of 0                                ``exit_hard``             62
Zero flag for every posterior of 0 or less                          ``exit_zero``             62
Read phase taken from the timer phase of the next cycle             ``read_phase``            3
Descriptor taken from the second record stage of the segment        ``read_desc``             26
AW polarity of the next frame inverted at rule 5                    ``rule5_hit``             97
Slot of the frame inverted at rule 5 on a missed AW without an arm  ``rule5_miss``            97
First termination position one earlier                              ``frame_term``            73
Memory of every tag one higher                                      ``frame_memory``          25
Frame index of position 5 one higher                                ``frame_order``           55
Slot of position 5 inverted                                         ``frame_slot``            55
Position 5 given memory 2                                           ``frame_same_memory``     55
Position 10 never a termination position                            ``frame_term_span``       85
==================================================================  ========================  ====

The two faults of the shared tap fail at the read of cell 41 by processor 1
through B3, the first read after the tap. The first of them limits after
the B0 write-back of processor 1 and again after the B3 write-back of
processor 0. An earlier draft of the harness, which expected every read one
cycle later than section 6.2 of the Functional Specification gives, failed
``read_stage`` at step 13 under PDR.

6 Simulation runs
=================

The checker modules ``scw_window_sva`` (bound to ``scw_dec``),
``scw_slots_sva`` (bound to ``scw_regs``) and ``scw_order_sva`` (bound to
``scw_ohp``) hold the properties of sections 2 to 4 as concurrent
assertions. The claim of a valid slot only, which the slots proof assumes,
is asserted there, and so are the window exit rules that the order proof
assumes. In simulation every block is watched. The order checker gathers
each selected block from the exit words, queues it and compares the data,
the count and the time of every block at the client port with the head of
that queue (``a_block_once``, ``a_block_in_order``, ``a_block_in_time`` and
``a_block_slot_time``). Each queued block carries the cycle in which it must
leave, 26 cycles after the last cycle of the exit slot of its last bit plus
one cycle for each earlier block that ended in the same slot. A fourth
checker, ``scw_rxuse_sva`` (bound to ``scw_top``), has no proof of its own.
It follows the slot of every block through the deframer's queue and asserts
that the slot is still in receive use in the cycle in which the block leaves
the client port (``block_slot_in_use``).

``make formal`` runs the four checkers in the reduced build (Z = 40,
N_PROC = 3) in the four top-level tests listed below. The four tests passed
in the two earlier runs of ``make formal`` of section 5, with the same block
counts, and were compiled and run one after the other in 213 s and 94 s.

==================  =====  ================================================  ========  ======
Test                Seed   Exercises                                         Blocks    Result
==================  =====  ================================================  ========  ======
``switch``          61     one profile switch at lead 8, window and claims   213       pass
``regs_basic``      81     slot writes refused while the TX path uses a      none      pass
                           slot, no traffic
``relock``          32     loss of lock and relock, clear of blocks in       98        pass
                           flight (3 blocks dropped by the clear)
``exit_latency``    116    unannounced restart under an invalid slot,        63        pass
                           rate 7/8
==================  =====  ================================================  ========  ======

The blocks column gives the blocks that the order checker compared. The
``exit_latency`` run (``+mode=unannounced +prof=1``) is the one run known to
reach the slot-use bound, where the last block of a position leaves one
cycle before its slot leaves receive use.

The tests of ``make formal`` carry memory-2 traffic only. Two more runs
under memory 3 use the same targets with their arguments replaced by those
of the top-level tests ``switch_m2_m3_min`` and ``relock_m3``, for example
``make formal-sim-switch FORMAL_SIM_switch="311 +test=switch +mode=min
+prof=0 +prof2=2 +ebn0=6.0 +lead=8 +switches=3 +load=989756
+watchdog=120000"``. They are not part of ``make formal``. Their results on
the tree of the two earlier runs of section 5, each compiled and run once
between them, are listed below.

========================================  =====  ========================================  ======
Run                                       Seed   Exercises                                 Result
========================================  =====  ========================================  ======
``switch`` as in ``switch_m2_m3_min``     311    three switches between memory 2 and 3     pass
                                                 at the minimum spacing, 602 blocks
                                                 compared
``relock`` as in ``relock_m3``            329    loss of lock and relock under memory 3,   pass
                                                 98 blocks compared and 3 dropped by the
                                                 clear
========================================  =====  ========================================  ======

Each checker was also shown to fail on a faulty copy of the checker or of
the RTL. These copies were run at the timing of release 1.0, before coupling
memory 3, and have not been repeated since. The copies are listed below.

* A window checker with the schedule one slot too long failed in the
  ``switch`` run.
* A slot checker that expects every slot write to be accepted failed in the
  ``regs_basic`` run.
* An order checker with a bound of 5 cycles failed in the ``switch`` run,
  and one with a slot end delay one cycle longer than that of release 1.0
  failed ``a_block_slot_time`` there.
* A window memory that releases a slot one slot earlier than specified
  after its last exit word failed the ``exit_latency`` run.
* A window memory whose tags survive a loss of lock failed the window proof.

The checkers ``scw_wctl_sva`` and ``scw_wmem_sva`` hold further memory,
termination, skip, mask and slot-hold properties of section 2. They run,
with ``scw_window_sva``, in the window testbench at N_PROC = 3 and 12, which
instantiates ``scw_window_sva`` itself because it has no ``scw_dec``. That
testbench belongs to ``make test`` and was not run for the results of this
document.

7 Limits
========

The proofs leave out the following, which are listed as known issues:

* The window schedule of section 2 is proved with one processor. The
  conveyor proof adds a second one, so it has one shared read cell and one
  tap that takes two write-backs. Builds with more processors are checked by
  the window testbench (N_PROC = 3 and 12) and the simulation runs only.
* The conveyor proof takes the write-backs as free words, so it checks no
  check processor arithmetic, and it does not check the histogram bins that
  the processors' satisfied flags set. Its properties have no concurrent
  form in the checker modules, so the simulation runs of ``make formal`` do
  not run them. The window testbench checks the same reads and taps against
  its own model.
* Rule 5 is checked against the next frame's slot only where the AW of that
  frame hit or no arm was offered or held. A missed AW with an arm, where
  the time at which the arm arrives decides the slot, is checked by the
  window testbench only.
* The slot-use bound is proved in two parts. The window proof proves the hold
  of five slots after the last exit word (``release_hold`` and
  ``release_free``), and ``block_slot_time`` proves the deframer's part at
  Z = 40. That the two parts meet is checked by ``block_slot_in_use`` in the
  simulation runs only.
* The unbounded order proof runs at Z = 40, where no two blocks end in one
  position. Positions in which several blocks end, as at Z = 160, are
  checked to 84 cycles from reset only, by the ``full`` task outside
  ``make formal``. The simulation runs of ``make formal`` use the reduced
  build and do not reach them.
* The unbounded order proof takes the priming rule of the Functional
  Specification (section 5.2) as given. Without that rule, a delivered first
  frame after a reset is checked by the bmc task to 88 cycles from reset
  only, which reaches the first block of that frame.

8 Check processor gating
========================

The gate proof connects to the control of one check processor,
``scw_proc_ctl``, through its ports. The control holds the stage tags, the
stop, the load enables of the copy registers, the delay-line enables, the
gate enables and the write-back strobe, and contains no datapath, so Z
does not change it. It runs as processor 1 of 2, the first processor that
can stop a row block and the first for which an iteration count can leave
it idle. The read port and the satisfied result are free, under the rules
below, which the checker ``scw_proc_sva`` asserts in simulation.

* A reset is asserted in the first cycle and is free after it.
* Phases run 0 to 5 and a slot starts at phase 0. A flush can end a slot in
  any phase.
* The next slot starts no sooner than six cycles after the phase 0 of the
  one before, because slots follow the slot timer.
* The descriptor is held from phase 0 to the end of its slot.

The harness restates the read rule of section 5.3 and the stop rule of
section 5.9 of the Functional Specification. Every word carries its own
read flag, phase, descriptor flags and satisfied result down a history of
stages. The satisfied result of a row block is taken as its phase-0 word
passes the new-rows stage, and the stop and the update flag are formed at
the stage after it. The cycles in which each stage group takes a word, and
in which each delay-line port is used, follow the tables of gated groups
and delay-line enables in section 6.1.

8.1 Properties
--------------

The properties of the gate proof are listed below. The first two are stated
for each of the eleven stage groups and the third for each of the five
delay-line ports.

=====================  ===================================================================
Property               Statement
=====================  ===================================================================
``stage_clocked``      A group that takes a word of a row block that is read or updated
                       has its gate enable asserted in that cycle.
``stage_idle``         A gate enable is asserted only in such a cycle, so a stopped row
                       block and one at or above the iteration count open no gate.
``line_enable_exact``  A delay-line port is enabled exactly for the words of the row blocks
                       that use it.
``*_load_exact``       The hold, new, outgoing and link registers load exactly once per
                       row block that they carry.
``wb_schedule``        The write-back strobe is asserted exactly for the words of an
                       updated row block, 16 cycles after their read.
``wb_stopped``         No write-back strobe is asserted for a row block that this
                       processor stopped or whose descriptor had the stop set.
``wb_phase_tag``       The write-back phase is the phase of the word read 16 cycles
                       earlier.
``sat_value``          The satisfied flag is the result of the read, and 0 for a row block
                       that was not read.
=====================  ===================================================================

The cover task reaches a write-back of phase 5 (step 17), a row block
stopped by this processor at its last write-back stage (step 22), a
row block that arrived stopped (step 17), a link load of a satisfied row
block (step 14), and a hold load while an earlier row block is still read
(step 18).

8.2 Checker
-----------

The checker ``scw_proc_sva`` is bound to every processor, in the
processor testbench and in every top-level build, and ``make formal`` also
runs it in the four simulation runs of section 6. It holds the properties
of section 8.1 as concurrent assertions, with the test enable taken into
account, and the further assertions listed below.

=========================  ===============================================================
Assertion                  Statement
=========================  ===============================================================
``a_stage_clocked``        A group that takes a word of a read or updated row block has
                           its gate enable or the test enable asserted.
``a_stage_idle``           A gate enable is asserted only for such a word.
``a_line_enable``          Each delay-line port is enabled exactly for its words.
``a_*_load``               Each copy register loads exactly for the row blocks it
                           carries.
``a_stopped_unread``       A descriptor with the stop set opens neither the read, the
                           check nor the accumulator gate.
``a_iters_idle``           A processor at or above the iteration count of a row block
                           opens neither the read nor the check gate for it.
``a_wb_schedule``          The write-back strobe follows the update flag, which includes
                           the stop.
``a_wb_stopped``           No write-back leaves for a stopped row block.
``a_wb_gated``             A write-back leaves only after the message, delta,
                           inverse-shift and sum gates of its word were enabled.
``a_sat_unread``           The satisfied flag is 0 for a row block that was not read.
``a_link_rows_stable``     The link rows change only at the link load of an updated row
                           block.
``a_link_signs_stable``    The link signs change only after a link-line read.
``a_last_quiet``           The last processor drives zero rows and signs on its link.
``a_slot_spacing``         A slot starts no sooner than six cycles after the one before.
=========================  ===============================================================

The satisfied flag at the port stands for the row block whose words pass
the lookup stage, so the checker judges the stop there, one stage later
than the control does. The read schedule, write-back phase, mask and
satisfied-hold assertions of release 1.1 are kept. Three are dropped. The
deltas are no longer zero while the strobe is low, because the sum register
is gated and holds its last word, and the window memory adds a write-back
only under its strobe. The two pass-through assertions are replaced by
the two link assertions above, because a processor that does not update a
row block now passes nothing on.

8.3 Results
-----------

The gate tasks were run through ``dv/formal/run.sh`` on this tree, beside
other work on the machine. The unit testbench, ``make -C dv/unit/proc
test``, passed its two lint runs and its four runs (Z = 40 and 160, modes 0
and 1) with the checker bound, in 114 s of processor time. The four
simulation runs of ``make formal`` passed with the checker, with the block
counts of section 6. The results of the gate tasks are listed below.

========  =========  ======================  =====  =============  ======  ======  =====
Proof     Task       Kind                    Depth  Engine         Result  Wall s  CPU s
========  =========  ======================  =====  =============  ======  ======  =====
gate      ``prove``  unbounded, PDR          none   abc pdr        pass    8       7
gate      ``cover``  cover                   40     smtbmc yices   pass    1       1
========  =========  ======================  =====  =============  ======  ======  =====

8.4 Deliberate test bugs
------------------------

Each assertion and property was shown to fail on a deliberate test bug.
The bugs were planted in a throwaway copy of the RTL or of the testbench
outside the repository. The simulation ran the processor testbench at
Z = 40, seed 1, mode 0, except where Z = 160 is given, because only that
build has a later processor that sees stopped descriptors and a last
processor. The proof ran the prove task. The bugs are listed below with the
assertions that fired and the property that failed first, with its step.

===  ========================================  ====================================  ==========================
#    Deliberate test bug                       Assertions fired                      Property failed, step
===  ========================================  ====================================  ==========================
1    Check gate closed when early stop is on   ``a_stage_clocked``                   ``stage_clocked``, 2
2    Read gate opened for every valid          ``a_stage_idle``, ``a_iters_idle``    ``stage_idle``, 1
     descriptor
3    Link line read one cycle early            ``a_line_enable``,                    ``line_enable_exact``, 17
                                               ``a_link_signs_stable``
4    Hold register loaded for every valid      ``a_hold_load``, ``a_stage_idle``     ``hold_load_exact``, 7
     row block
5    New register loaded at phase 1            ``a_new_load``, ``a_stage_clocked``   ``new_load_exact``, 9
6    Outgoing register loaded at every phase   ``a_out_load``, ``a_stage_idle``      ``out_load_exact``, 13
7    Link register loaded at phase 0           ``a_link_load``,                      ``link_load_exact``, 14
                                               ``a_link_rows_stable``
8    Stop of the descriptor ignored at the     ``a_stopped_unread``,                 ``stage_idle``, 1
     read (Z = 160)                            ``a_stage_idle``, ``a_line_enable``
9    Read at an iteration count equal to       ``a_iters_idle``, ``a_stage_idle``,   ``stage_clocked``, 1, and
     the processor index                       ``a_line_enable``                     ``wb_schedule``, 17
10   Sum gate also opened one stage early      ``a_stage_idle``                      ``stage_idle``, 15
11   Stop left out of the update tag           ``a_wb_stopped``, ``a_wb_schedule``   ``stage_idle``, 13, and
                                                                                     ``wb_stopped``, 17
12   Message gate closed when early stop is    ``a_wb_gated``, ``a_stage_clocked``   ``stage_clocked``, 13
     on
13   Satisfied flag not qualified by the       ``a_sat_unread``                      ``sat_value``, 13
     read
14   Link register without its load enable     ``a_link_rows_stable``                none, not in the control
15   Last processor passes its received        ``a_last_quiet``                      none, not in the control
     signs on (Z = 160)
16   Testbench restarts a slot at phase 0      ``a_slot_spacing``                    none, an assumption
     after a flush of three phases
17   Write-back phase taken one stage early    none                                  ``wb_phase_tag``, 17
===  ========================================  ====================================  ==========================

The testbench's own checks passed under bugs 4 and 10, which cost power
only, so only the checker and the proof find them. Bug 9 adds one to the
iteration count in the compare, which wraps at 15, so the proof first
fails on a row block with 15 iterations that the faulty processor leaves
unread. The later properties of bugs 9 and 11 come from a run with the
stage, line and load properties removed. Bug 14 is the failure of the
design review finding R14, with the gates held open. Bug 6 was also run in
the ``relock`` simulation run of section 6 on the reduced build, where
``a_out_load`` and ``a_stage_idle`` fired in processor 0 and the test
failed.

8.5 Limits
----------

The gate proof covers the control only. That the registers of each group
are clocked by the gate of that group, and that the write-back deltas and
link state hold the right values, is checked in simulation by the
processor testbench against its own row-block update. The gate cell is
taken as given, so the proof states nothing about the latch inside it. The
record update of the stop flag between processors belongs to the window
memory and is not covered by the proof or the checker.
