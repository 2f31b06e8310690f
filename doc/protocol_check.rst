=========================
Protocol Model Check
=========================

The profile switch protocol is checked by two Murphi models before its RTL is
written. The message model follows firmware, the TX path, the line and the
receive path frame by frame, and treats any message that a state does not
expect as an error. The pipeline model follows window entry, the window, the
deframer, the vote and the arm slot by slot, with the same-cycle race between
a slot write and a claim. Both models are run by the Murphi checker (Debian
package ``rumur``) from ``dv/murphi`` and are kept small enough to finish
within the five-minute limit of ``make model``.

1 Models
========

1.1 Message model
-----------------

The message model (``switch.m``) holds two profile slots, the register calls
of firmware, the TX framer, a line one frame deep and the receive path. One
frame time is one atomic step in which the receive path delivers its oldest
frame and votes on its overhead, enters the frame at the head of the line and
the TX path starts a frame. The frame started one step earlier stays in the
TX path until a separate event sends its tail, because the frame start comes
48 cycles before word 0 leaves on ``tx_data``. Firmware acts between any two
events. It writes or loads either slot, sets ``CTRL.TX_SLOT``, arms a switch
with any lead and asserts or releases ``CTRL.TX_SRST``.

The line may miss the AW of any frame, may corrupt the overhead of any frame
and may drop lock at any frame. Lock is regained on a frame whose AW hit,
and that frame primes the window. While ``CTRL.TX_SRST`` is held the line
carries gap frames, which have no AW and deliver no block.

The receive path applies rules 1 to 5 of window entry (Functional
Specification, section 5.2) and the vote and arm of section 5.5. A frame is
voted when it leaves the window, two frame times after it entered, so its
arm can serve frames from the second one after it onwards. An announcement
therefore arms in time only when its countdown is 2 or more, which stands for
5 or more in the design. The vote reaches every frame as it leaves the
window, valid or invalid, and a pair ends when that frame holds its target
index. Slot 0 holds a memory-2 profile and slot 1 a memory-3 profile, so
every switch changes the memory, and the arm rule takes its minimum chain
from the memory of the active TX slot.

1.2 Pipeline model
------------------

The pipeline model (``window.m``) advances one slot of six cycles per step. A
frame is four positions, sent one frame ahead of the aligner so that the TX
commit to a new slot comes before the last frame of the old slot enters. Word
0 of a frame enters three slots after the aligner delivers it, as specified.
A frame under a memory-M slot ends with positions 4 - M to 3 as termination
positions, and rule 5 is applied when position 4 - M enters, from the AW
result of the next frame, which is known at that slot because the entry delay
is at least M. A position is judged when the row block three positions later
leaves the window, so the overhead in position 0 is voted as position 3
leaves, and the arm becomes visible three slots later. The arm of a voting
frame is then visible seven slots after its word 0 entered, one slot short of
two frames. This keeps the relation of the design, in which the
arm is visible 47 slots after entry, one slot short of four frames, so that
the arm from the smallest late countdown still serves the target's entry but
comes one or two slots after rule 5 on the frame before it. Receive in-use is
derived from every frame between window entry and the client port, from the
visible arm and from an arm that is still waiting out its delay. A slot write
is served either before or after the slot step, so a write in the cycle of a
claim sees the claim, as the Interface Specification (section 2.5) requires.
There is no stall and no bypass in the window, because the specification
states none.

2 Sizes
=======

The models run at the smallest sizes at which a switch, a vote, a late arm
and a TX reset can meet. The scaled figures are listed below against the
design.

=================================  ==============  ==============  ==============
Quantity                           Design          Message model   Pipeline model
=================================  ==============  ==============  ==============
Profile slots                      2               2               2
Memory of slot 0 and slot 1        2 or 3 each     2 and 3         2 and 3
Positions per frame                12              frame token     4
Termination positions              M               frame token     M
Lead                               8 to 15         5 to 7          6 to 7
Frame index modulus                16              8               9
Minimum chain, memory 2            20              12              11
Minimum chain, memory 3            28              14              12
Smallest countdown armed in time   5               2               3
Window                             40 stages       2 frames        1 stage
Verdict after the position         3 row blocks    in the window   3 row blocks
Deframer to client port            about 4 slots   in the window   1 slot
Arm delay after the vote           4 slots         in the lag      3 slots
Entry delay after the aligner      3 slots         none            3 slots
Announcements erased, no loss      1               1               1
Line                               any             1 frame         none
Frames in the TX path              2               2               1 ahead
=================================  ==============  ==============  ==============

Each scaled figure keeps the order of the design, so that the arm lag is
shorter than the lead, the lead is shorter than the index modulus and the
index modulus is shorter than both minimum chains. In both models the
smallest lead leaves exactly one announcement with a countdown that arms in
time to spare, as the minimum lead of 8 does in the design. The chain count
of the TX path stops at the minimum chain of memory 3 less the smallest lead,
where every lead passes the arm rule, which leaves the arm decisions as they
are and removes states. The pipeline model's index modulus is one more than
in proportion, so that an arm from countdown 1, whose target has already
entered, is told apart from an arm for the longest lead.

3 Properties
============

Every property is checked in every reachable state or on every event. The
properties are listed below.

===========  ================================================================
Property     Check
===========  ================================================================
Ownership    A slot write is never accepted while a frame that uses
             the slot is in the TX path, on the line or between window entry
             and the client port. The receive path never claims a slot that
             is not valid, and no slot is invalid while a position carries it.
Data         A delivered frame was entered under the slot that encoded it,
             with a chain start exactly where the TX started a chain, with
             known zeros exactly where the TX terminated and with its
             predecessor decoded in its own context. The only exceptions
             are a frame whose AW was missed at a chain start that the
             receive path held no arm for, the frames that inherit its
             wrong slot or follow it with wrong masks, and a last frame
             whose termination positions entered as data after more than
             one announcement of its switch was erased.
Order        Frames leave in the order in which the TX sent them, none twice.
             Frames are lost only while lock is lost, as priming frames, in
             a TX reset, or through the exception above.
Messages     An arm never forms for a frame that has already entered, nor
             while an arm for another frame is visible.
Arming       A chain start that enters after a valid frame of the old chain,
             with at most one announcement of its switch erased, enters
             under its own arm.
Progress     From every state, firmware can reach a state in which an arm
             would be accepted (message model), and the receive path can
             reach a delivery.
             The checker also reports a state with no way out.
Coverage     An announced switch enters with its AW missed, a frame enters
             with termination positions under each memory and an arm becomes
             visible (also with one announcement erased, pipeline model).
===========  ================================================================

The data property rests on one assumption. A frame decoded in a wrong context
(wrong profile, wrong masks, known zeros on live data, or termination
positions taken as data) is taken to fail the syndrome of its position 0 or
its last-frame CRC, so that blocks leave marked. The models therefore check
where a wrong context can arise, and not how the decoder behaves in it.

An announcement counts as erased when its frame is not counted by the vote,
whether its overhead was not trusted, the frame primed the window, entered
invalid or in a wrong context, or was lost with lock. The count restarts at
every frame without an announcement. The line may erase any number of
announcements, and the models excuse the loss that follows only when more
than one of one switch was erased.

4 Results
=========

``make -C dv/murphi check`` runs both models as the specification reads. The
specification has taken up the amendments of section 6 for C2, C5, C6, C7,
C8 and C9 and the firmware rule for C1, and accepts C3 and C4 as residuals
(Known Issues), so ``check`` runs the models with those constants. ``make -C
dv/murphi counterexamples`` replays every counterexample with the constants
that show it and passes only when each run stops on its own error. ``make
model`` runs both, and it fails on a run that stops at the limit of 300 s.
The runs of ``make model`` on the current tree are listed below. They ran
with the default of two threads each, on a machine shared with other jobs
(load average about 5 on 8 cores). The time is the run of the checker
alone, without its compilation. The number of states explored before an
error depends on the thread schedule.

==================================  ==============  ==========  ============================
Run                                 States          Time        Result
==================================  ==============  ==========  ============================
Message model, ``check``            239,036         7 s         passes, all covers hit
Pipeline model, ``check``           12,592          1 s         passes, all covers hit
Replay of C8, message model         1,506,000       26 s        stops on its own error
Replay of C8, pipeline model        142,891         4 s         stops on its own error
Replay of C9, message model         502,773         10 s        stops on its own error
Every other counterexample replay   at most         at most     stops on its own error
                                    136,271         2 s
==================================  ==============  ==========  ============================

A pair that ends at its target frame leaves the vote empty between switches,
which removes most of the states. With the earlier reading of the vote
(``PAIR_RULE`` 0) and the same constants, the message model explores
1,688,840 states in 51 s and the pipeline model 378,432 states in 16 s, and
both pass.

5 Decisions
===========

The specification is silent on the points below. Each model takes the
decision given, and the specification should state it.

* Frames on the line count as in flight for ownership, because a frame
  decoded under a rewritten slot is lost or marked although no in-use rule
  can see it.
* An armed pair ignores its further announcements, and a pair ends when the
  vote reaches the frame at its target index, before that frame's own
  announcement is counted, as the Functional Specification states (section
  5.5). The constant ``PAIR_RULE`` selects this rule (2), the rule
  before it, in which an armed pair was kept until another pair or a flush
  (1), and an earlier reading of the models, in which every agreeing
  announcement after the third armed the same frame again (0).
* A priming frame, a frame that entered invalid and a gap frame are not
  counted by the vote, because their overhead is not trusted. The vote still
  reaches them, and a pair whose target index such a frame holds ends there,
  as the Functional Specification states (section 5.5). In the message
  model, ``INVALID_REACHED`` set to false keeps frames that entered invalid
  out of the vote, the earlier reading that shows C9.
* A gap frame enters like a frame whose AW missed. It takes the slot of a
  visible arm or of the frame before it and is valid when that slot is.
* An arm is consumed when its target frame enters, also when the AW of that
  frame hit.
* An arm that is still waiting out ``ARM_DELAY_SLOTS`` is cleared with the
  visible arm on loss of lock (counterexample C6). It keeps its slot in use
  from the vote on.
* A load does not clear the valid bit when it starts. The models load only a
  slot that is not valid, and a load always finds the profile legal, because
  an illegal load leaves the slot as it was.
* A TX reset drops the frame being built and the frame whose tail is still in
  the TX path. Blocks of those frames are in the TX reset window. The restart
  keeps the frame grid, and a restart that slips it appears as a loss of
  lock.
* Termination positions that are not terminated although the TX terminated
  them enter as data, and the frame counts as decoded in a wrong context,
  because its last-frame CRC and block map are then not applied. Earlier
  versions of the models took this as a loss of the known-zero hint alone,
  which hid counterexample R10.
* The receive path takes the termination count from the memory of the slot
  under which the frame entered, as the position tag carries it. Each slot
  keeps one memory in the models, so a termination count that differs from
  the TX path's arises only through a slot rewrite, which the ownership
  properties catch first.
* An arm that forms while an arm for another frame is visible is treated as
  an unexpected message. No run with the amendments reaches it.
* Lock is gained on one frame whose AW hit, in place of three.

6 Counterexamples
=================

Every counterexample below is replayed by ``make -C dv/murphi
counterexamples``. The sequences are given at the sizes of the design, and
each ends with the test case that the top-level testbench should run. The
counterexamples and their status are listed below.

=====  ==================================  ==============================  ==========================
No.    Finding                             Status                          Model constant
=====  ==================================  ==============================  ==========================
C1     Slot rewritten under a line frame   firmware rule proposed          ``FW_WAITS_RX``
C2     Arm for a frame that has entered    specification flaw              ``LATE_ARM_RULE``
C3     Arm of a cancelled switch           accepted residual               ``WRONG_ARM_EXCUSED``
C4     Termination of a frame sent         accepted residual               ``RESET_CUT_EXCUSED``
       before a second TX reset
C5     Old slot released before the last   specification flaw              ``TX_RELEASE``
       old frame is sent
C6     Pending arm survives loss of lock   decision taken                  ``ARM_PIPE_CLEARED``
C7     Entry decision read ahead of claim  RTL rule                        ``DECIDE_AHEAD``
O1     Last frame before a TX reset lost   specification flaw, found       none
       with lock                           outside the models
R10    Lead 7 with one announcement        specification flaw, fixed by    ``LEAD_MIN``
       erased arms after rule 5            the minimum lead of 8
C8     Armed pair outlives its target      specification flaw, fixed       ``PAIR_RULE``
C9     Armed pair outlives a target that   specification flaw, fixed       ``INVALID_REACHED``
       entered invalid
=====  ==================================  ==============================  ==========================

6.1 C1, slot rewritten under a line frame
-----------------------------------------

Slot 0 is loaded and the TX path sends two frames under it while the receive
path is out of lock. Firmware sets ``CTRL.TX_SRST``, which ends TX use of slot
0 while a slot 0 frame is still on the line. A write to ``SLOT0`` is then
accepted, because neither path has the slot in use. When the receiver locks
on that frame it decodes it under the new contents, or enters it invalid.
The same holds after every switch while the receiver is out of lock, and in
a link the receiver never sees the far TX at all. No in-use rule can cover a
frame between ``tx_data`` and window entry, so the specification should give
firmware a rule instead. A slot that the TX path has used is written only
once ``STATUS`` shows ``RX_LOCK`` with ``RX_RUN`` and ``RX_SLOT`` on the
other slot (the far end's status, in a link).

Test ``switch_line_rewrite``. In loopback, hold ``CTRL.RX_SRST`` while the
TX path runs under slot 0, set ``CTRL.TX_SRST`` and write one entry of
``SLOT0`` in the next cycle. The write is accepted as the specification now
reads. Reload slot 0 with the other reference profile, release both resets
and check that every block delivered after the relock matches the model or
leaves marked.

6.2 C2, arm for a frame that has already entered
-------------------------------------------------

On a clean line, a switch with lead 8 carries countdowns 8 to 1. At N_PROC =
12 the arm from a voting frame becomes visible 47 slots after its word 0
enters, which is in time for the target's entry only for countdowns of 4 or
more. The announcements with countdowns 8, 7 and 6 arm the switch and the
target frame consumes the arm. The announcements with countdowns 3, 2 and 1
still agree with the vote
and arm the same target frame index after that frame has entered. The arm
stays visible until the index comes round 16 frames later. Meanwhile
``STATUS.RX_ARMED`` is high and the target slot stays in receive use. If a TX
reset restarts the chain under the other slot within those 16 frames and the
AW of the frame at the recurring index is missed, that frame takes the stale
slot (counterexample C3 follows). The specification should state that an arm
that would become visible after its target frame has entered is dropped. At
N_PROC = 12 that is an arm whose target index, less the index of the next
frame to enter, is 13 to 15 modulo 16.

Under the current vote an armed pair ignores the announcements with
countdowns 3 to 1, so on a clean line the late arm forms only when lock is
gained during the announcements and the third counted one has a countdown
of 3 or less. The message model reaches that case and replays C2 under the
current vote. The pipeline model locks on its first frame and needs the
earlier reading (``PAIR_RULE`` 0) to replay it.

Test ``switch_late_arm``. Switch on a clean line at lead 8 and at lead 15.
Check that ``STATUS.RX_ARMED`` falls when the target frame enters and stays
low until the next arm.

6.3 C3, arm of a cancelled switch
---------------------------------

A switch from slot 1 to slot 0 is armed and its first announcements are on
the line. Firmware sets ``CTRL.TX_SRST``, which cancels the switch, and may
then write ``SLOT0`` because neither path has it in use yet. The TX path
restarts under slot 1. The announcements already sent complete the vote and
arm the receive path for slot 0 at the old target index. The AW of the frame
at that index is missed, so rule 1 gives it slot 0. With slot 0 invalid the
frame enters invalid and is lost. With slot 0 valid it is decoded under the
wrong profile, the termination positions of the frame before it are forced
to zero although they carry data, and the frame after it starts a false chain. One
missed AW then costs up to three frames. The receive path cannot tell that
the switch was cancelled, so the models accept this residual. The
specification should state it. The harm shrinks if the vote ignores an
announcement that names a slot that is not valid.

Test ``switch_cancel_aw_miss``. Arm a switch at lead 15, set and clear
``CTRL.TX_SRST`` after the third announcement is sent, and erase the AW of the
frame at the old target index. Check that every block either leaves
correctly or leaves marked, and that the loss is bounded by three frames.

6.4 C4, termination of a frame sent before a second TX reset
------------------------------------------------------------

As in C3, a TX reset cancels an announced switch and the receive path arms
for the old target index. The TX path restarts, sends one frame F and is
reset again. The gap frame after F falls on the armed index. Its AW is
missing, so rule 1 gives it the armed slot, and rule 5 enters positions 12-M
to 11 of F as termination positions although F is not a last frame. F was
sent before the second reset, so the Interface Specification (section 4)
promises that its blocks arrive unharmed. The models accept this residual,
and the specification should exclude it from that promise.

Test ``tx_reset_twice_in_switch``. Arm a switch at lead 15, reset the TX path
after the third announcement, release it, and reset it again so that its
first frame is followed by a gap at the old target index. Check that the
blocks of that frame leave correctly or marked.

6.5 C5, old slot released before the last old frame is sent
-----------------------------------------------------------

A switch from slot 0 to slot 1 runs to its commit. At the frame start of the
first slot 1 frame, slot 0 leaves TX use (Functional Specification, section
4.2). The last slot 0 frame started 72 cycles earlier and its word 0 left
only 24 cycles earlier, so words 24 to 71 (positions 4 to 11, the termination
positions included) are still encoded under slot 0 for about 47 cycles. If the
receive path holds no slot 0 frame at that moment (out of lock, disabled, or
a receiver at the far end), a write to ``SLOT0`` is accepted and changes the
encoding of that frame. The specification should release the old slot when
the last word of the old chain has left on ``tx_data``.

Test ``switch_tx_tail_rewrite``. In loopback with ``CTRL.RX_EN`` low, switch
from slot 0 to slot 1, poll ``STATUS.TX_SLOT`` and write one entry of
``SLOT0`` as soon as it reads 1. The write must be refused with
``ERR.SLOT_IN_USE``, and the last slot 0 frame on ``tx_data`` must match the
model.

6.6 C6, pending arm survives loss of lock
-----------------------------------------

The third announcement is voted and lock is lost before ``ARM_DELAY_SLOTS``
have passed. If only the vote and the visible arm are cleared, the arm
appears after the relock. Frame indices restart at lock start, so it then
targets an unrelated frame, and a missed AW there gives that frame the wrong
slot and forces zeros on the frame before it. The models clear the pending
arm as well, and the specification should say so.

Test ``relock_arm_pending``. Drop lock within four slots after position 3 of
the third voting frame leaves the window, relock, and erase the AW of the
frame whose index equals the old target. Check that ``STATUS.RX_ARMED`` stays
low after the relock and that no block leaves unmarked with errors.

6.7 C7, entry decision read ahead of the claim
----------------------------------------------

Slot 0 is released by a switch while the receive path is out of lock, and
the aligner relocks on the last slot 0 frame. If the entry decision reads the
valid bits one slot before word 0 claims the slot, a write to ``SLOT0`` in
between is accepted and the receive path claims a slot that is not valid.
With the read and the claim in one cycle, as specified, the write is refused
in the cycle of the claim and the frame enters invalid when the write comes
first. The RTL must read the valid bits in the claim cycle.

Test ``relock_write_race``. Repeat the relock on the last slot 0 frame twelve
times, with one write to ``SLOT0`` in each of the twelve cycles before word 0
of that frame enters. Check that a write in the claim cycle or later is
refused, that an earlier write leads to ``ERR.RX_SLOT_INV`` and an invalid
entry, and that slot 0 is never claimed while not valid.

6.8 O1, last frame before a TX reset lost with lock
---------------------------------------------------

This finding comes from the timing in the specification and not from a model
run. In loopback the TX reset holds ``tx_valid`` low, so the receive path sees
input gaps, which are zero LLRs and miss the AW. If the reset is asserted
after the last word of frame L leaves and before word 0 of frame L+1 leaves,
the AWs of frames L+1 to L+4 are missed and lock drops about 288 cycles after
the AW of L. The last payload bit of position 11 of L leaves up to 71 + 270
cycles after that AW at the latency of the budget (360 at the limit), so
lock drops before positions 3 to 11 of L have reached the client port. Loss
of lock discards them (Functional Specification, section 5.6), although L was sent
before the reset and the Interface Specification (section 4) promises that
its blocks arrive. At N_PROC = 3 the window is short enough. The
specification should either count the last frame sent before a TX reset in
the reset window or state the loss.

Test ``tx_reset_last_frame``. At N_PROC = 12, assert ``CTRL.TX_SRST`` in the
cycle after word 71 of a frame leaves, hold it for six frames and check that
every block of that frame leaves the client port.

6.9 R10, lead 7 arms after rule 5 on the frame before the target
----------------------------------------------------------------

At N_PROC = 12 a switch to target frame T with lead 7 carries countdowns 7 to
1 in frames T-7 to T-1. The overhead of T-6 is not trusted (a zero-LLR burst
over its position 0), so the third agreeing announcement comes from T-4.
Position 0 of T-4 is judged when row block 12(T-4)+3 leaves the window, in
slot 12T-5, and with the arm delay of four slots the arm is visible from slot
12T-1. Rule 5 for T-1 runs when position 12-M of T-1 enters, in slot 12T-3
under memory 3 and 12T-2 under memory 2. If the AW of T is also missed, rule
5 finds neither a hit nor a visible arm and the termination positions of T-1
enter as data. T still enters as a chain start under the arm, but the last
frame's CRC and block map are not applied to T-1, and its blocks of positions
12-2M to 11-M leave marked. The minimum lead of 8 brings the third agreeing
announcement to T-5, whose arm is visible from slot 12T-13.

Both models replay the case with a lead one below their minimum (4 in the
message model and 5 in the pipeline model, each standing for 7). The
pipeline model stops on ``frame delivered after decoding in a wrong
context`` after one erased announcement. The message model stops one frame
earlier, on ``announced switch entered without its arm``, because its late
arm is dropped before the target enters. With the minimum lead restored, ``check`` passes with the same
erasure, and the cover ``switch armed with one announcement erased`` of the
pipeline model is hit.

Test ``switch_lead8_erased_announcement``. Under each memory, switch at lead
8, erase the announcement of the frame with countdown 7 by a zero-LLR burst
over its position 0 and erase the AW of the target frame. Check that no block
leaves marked. An arm with lead 7 must be refused with ``ERR.ARM_REFUSED``.

6.10 C8, armed pair outlives its target
---------------------------------------

Under the rule before the change the vote kept a pair that had armed until
an announcement of another pair, a loss of lock or a reset. A later switch
to the same slot whose target index was equal modulo 16 then matched the
full vote, and all its announcements were ignored. The target frame entered
with no arm. With its AW hit it was counted and flagged as unannounced, and
with its AW missed it took the old slot by rule 1, the frame before it was
not terminated and the frame after it started an unannounced chain.

Both models reach the case with the old rule (``PAIR_RULE`` 1) and stop on
``announced switch entered without its arm``. In the message model the
third agreeing announcement of a switch from slot 1 to slot 0 is counted
after its target, so its arm is dropped, and a TX reset then restarts the TX
path under slot 1. The next switch to slot 0 has every announcement but one
counted and still enters unarmed. In the pipeline model a switch from slot
0 to slot 1 arms, the switch back to slot 0 has all its announcements
erased, and the next switch to slot 1 names the same index and is ignored,
so the termination positions of the frame before its target enter as data.
A TX reset that cancels a switch after its third announcement, with a
restart that keeps the frame grid, leads to the same state. With the pair
ended when the vote reaches its target frame (``PAIR_RULE`` 2), neither
model reaches this case.

Test ``switch_rearm_same_index``. Under each memory and at both processor
counts, arm slot 1 at lead 8, reset the TX path from the cycle in which word
0 of the frame with countdown 5 would leave until the restart keeps the frame
grid, and arm slot 1 again at lead 8 so that the new target index equals the
old one modulo 16. Run it with the AW of the new target hit and missed, and
check that the switch is armed, ``UNANNOUNCED`` stays zero, the frame before
the target is terminated and no block is lost or marked.

6.11 C9, armed pair outlives a target that entered invalid
----------------------------------------------------------

An earlier reading of the specification kept frames that entered invalid out
of the vote. A pair whose target frame entered invalid was then kept until a
valid frame at the same index modulo 16 left the window. The message model
stops on ``announced switch entered without its arm`` under that reading. A
switch to slot 1 is armed at the TX path and cancelled by a TX reset, and
firmware then starts a reload of slot 1. The announcements already on the
line still arm the receiver. The target's AW is missed, so rule 1 takes slot
1 from the arm, and the frame enters invalid. Slot 1 becomes valid again,
slot 1 is armed once more with a target index equal to the old one, and
every announcement of that switch is ignored as one of an armed pair. The
model keeps lock over more than four missed AWs, so its frames between the
two targets also enter invalid. In the design the same state is reached with
one missed AW, when the new target is 16 frames after the old one and the
frames between them entered valid, because the announcements of a lead of 8
to 15 all leave the window before the new target does.

The Functional Specification, section 5.5, now lets the vote reach every
frame that entered the window, valid or invalid, so the pair ends at its
target frame whatever that frame's validity. Under this rule ``check``
passes in both models, and the replay sets ``INVALID_REACHED`` to false in
the message model. The reference model's test ``pair ends at its target
frame entered invalid`` (``test_model``) runs the end of a pair of one, two
or three announcements in a loopback at both processor counts, with RX slot
0 made invalid for the entry of the target frame alone and the target's AW
hit.

Test ``switch_rearm_after_invalid_target``. At both processor counts, arm
slot 1 at lead 15, reset the TX path after the third announcement with a
restart that keeps the frame grid, start a reload of slot 1 that ends after
the target has entered, miss the target's AW, and arm slot 1 again at lead 8
so that the new target is 16 frames after the old one. Check that the switch
is armed on its own third announcement and ``UNANNOUNCED`` stays zero. A
first lead of 8 is not used, because the chain restarted after the reset is
then shorter than the minimum chain of memory 2 at the second target, and the
TX path refuses the second arm.

7 Left out
===========

The models leave out the parts below. Each is either covered elsewhere or
has no effect on slot ownership at frame or slot granularity.

* The receive software reset, which has the effects of a loss of lock.
* ``CTRL.TX_EN`` and ``CTRL.RX_EN``, the iteration count and the offset.
* Lock acquisition over three hits and loss over four misses, and an aligner
  slip.
* An announcement with countdown 0, which the overhead format excludes. Only
  such an announcement names the frame that carries it, so the order in
  which the vote ends a pair and counts the announcement of the same frame
  is never exercised.
* Client blocks, valid maps, the client FIFO, counters and error bits.
* Delivery of part of a frame when lock is lost in its middle.
* A reload of a slot that is valid, and illegal profiles.
* A reload that changes the memory of a slot, and a switch between two slots
  of the same memory, which release 1.0 already checked under memory 2.
* The position-level timing of the message model, in which the arm is in
  time for rule 5 whenever it is in time for the target's entry. The
  pipeline model covers the slots between them.
* The reset windows restated for the longer latency, which the models do not
  time (a TX reset drops whole frames).
* A receive-only build and a link to a separate far end. The models are a
  loopback, in which the TX path shields slots that a receiver alone would
  not.
