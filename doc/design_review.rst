=============
Design Review
=============

1 Method
========

The architecture was reviewed before any design work by readers who had only
the requirements and the plan. They worked concrete cases through it step by
step (operations that meet on the same state, full queues, errors and resets
in mid-operation) and recomputed its budgets. A second reading of the plan
added cases 10 to 14. The revised decoder storage (specification 6, with the
place numbering of 2.2 and the entry and schedule rules of 5.2 and 5.3) was
read the same way, by a reader who had no part in it and had only the
requirements and the specification, and that reading added cases 15 to 19,
whose fixes the specification now carries. The plan for profiles of coupling
memory 3 was read by one reader who had no part in it, with the requirements
and the specifications as built, and that reading added cases 20 to 22. The
plan for early stopping and clock-gated processors was read in the same way,
and that reading added cases 23 to 25. Every finding below comes
with the case that shows it, its severity, the fix now in the specification
or the reason for none, and the test or run that covers it. Where the
covering test does not exist yet or does not pass yet, the table says so, and
the Known Issues section of the datasheet lists it.

2 Findings
==========

The findings are listed in the table below. The test names refer to the
top-level test list (``dv/tests/cases/testlist.txt``).

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 32 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - After lock the first positions entered with their first row blocks
       skipped, so a column with no B2 entry had no active check and its
       position could pass unchecked. The frame's overhead was trusted.
     - data corruption
     - The frame of the third hit only primes the window. It is decoded but
       not delivered, and its overhead is not trusted (specification 5.2,
       rule 3).
     - ``relock``
   * - 2
     - A switch at lead 7 with one announcement lost, or a relock late in the
       countdown, missed the switch. Recovery lost about 74 blocks.
     - data corruption
     - Any three trusted announcements naming the same slot and target frame
       arm. The chain start follows the AW polarity, which is read before the
       frame enters, so a late or missing arm costs only a hint
       (specification 5.2 and 5.5).
     - ``switch``, ``switch_lost_lock``
   * - 3
     - A zero-LLR burst over position 0 of a frame with 36 of 37 blocks valid
       lost the valid map, so a block was dropped or zero fill was delivered
       unmarked.
     - data corruption
     - With an untrusted overhead the decoded map is used and every block it
       selects is marked (specification 5.4).
     - ``zero_burst_pos0``
   * - 4
     - In a receive-only build firmware reloads slot 0 while the line is down.
       The line returns, the decoder starts under slot 0 and the rest of the
       load is refused.
     - hang, data corruption
     - The receive path never starts under an invalid slot. It keeps its
       positions invalid and flags the fault. A claim and a slot write in one
       cycle are resolved in favour of the claim (Interface Specification
       2.5).
     - ``regs`` unit bench (claim against slot write), ``slot_claim_write``
       and ``slot_claim_load``
   * - 5
     - Termination read as satisfying row blocks N and N+1 too.
     - rejected
     - M termination positions give MR unknown parity circulants against
       2MR circulant equations, so no general solution exists. Row blocks 0
       to N-1 are all satisfied and every data position keeps all its edges
       (specification 2.3).
     - model run ``chain boundaries`` in ``make -C dv/model test``
   * - 6
     - The register conveyor puts the reduced build far past one layout.
       SRAM banks for the posteriors were asked for.
     - partly accepted
     - Every posterior word is read and rewritten each slot, so a one-port
       bank could hold only two words. The posteriors stay in registers. The
       layout takes the reduced build unit by unit with the window memory
       sliced per processor. The channel LLRs stay in SRAM macros.
     - ``make synth-units``: every unit of the reduced build below 400,000
       cells (Synthesis Results, section 4)
   * - 7
     - Check-state storage undercounted. Processor i+1 needs a row block's
       state again at write-back, two slots after reading it.
     - area budget
     - About five states are live on each link. The processor keeps its own
       copies for the write-back.
     - ``make synth-units-full`` cell counts of one processor
   * - 8
     - At a 7-frame switch spacing a rate 5/6 chain loses 7 slots per frame
       and a 200 Gb/s client falls behind within about nine switches.
     - target missed
     - An arm is refused when the chain would end before its 20th frame,
       or its 28th under memory 3 (Interface Specification 2.7).
     - ``switch_min``, ``regs`` unit bench (refusal)
   * - 9
     - At R = 3 the 16 input shifters are busy with the next position when the
       parity solve and feedback run.
     - minor
     - The parity solve and feedback use shifters of their own.
     - ``enc`` unit bench
   * - 10
     - A burst of zero LLRs over positions 3 to 9 leaves zero posteriors,
       which decide as bit 0 and satisfy every check, so all-zero blocks
       leave unmarked and an erased position 0 gives a trusted empty map.
     - data corruption
     - A position with any information bit leaving the window with posterior
       0 is uncorrectable, and a frame whose position 0 is uncorrectable has
       its overhead untrusted (specification 5.4).
     - ``zero_burst_pos3to9``, ``zero_burst_pos0``, ``zero_burst_frame``
   * - 11
     - The last parity column of the last position has a single B0 edge, so a
       strongly wrong channel value cannot be corrected, row block N-1 fails
       and good blocks of position 9 leave marked at a switch.
     - false error marking at a switch
     - A CRC-32 over the M positions before the termination positions of a
       chain's last frame (8 and 9 under memory 2) judges those positions
       instead of the row blocks of the termination positions (specification
       3.4 and 5.4).
     - ``switch``, ``switch_min`` at the reconfiguration noise level
   * - 12
     - The line carries slot 0 frames before firmware loads slot 0. The aligner
       locks, the slot is invalid, and no later event restarts the decoder.
     - hang
     - A frame enters as a priming frame whenever the frame before it did not
       enter valid, so the first frame after the slot becomes valid primes
       the window (specification 5.2, rule 3).
     - ``wmem`` unit bench (invalid then valid slot), top-level case not
       yet written
   * - 13
     - A relock during an announced switch leaves the termination positions
       unknown, and an arm made before the slip can force zeros onto live
       data.
     - data corruption
     - Window entry is delayed, now by three slots, so the next frame's AW
       polarity is known before the termination positions enter and sets
       them. The vote and the arm are cleared on loss of lock
       (specification 5.2, rule 5, and 5.5).
     - ``switch_lost_lock``
   * - 14
     - A TX reset during a pending switch leaves the pending state in the
       registers, so every later arm is refused and the target slot stays
       locked.
     - hang
     - The pending switch lives only in the framer, which a TX reset clears.
       The TX path restarts under ``CTRL.TX_SLOT`` at frame count zero
       (Interface Specification 4).
     - ``resets_tx_srst``
   * - 15
     - Lock is lost at the fourth missed AW, so the flush falls in the cycle
       in which word 0 of position 10 of the previous frame leaves the entry
       delay. The text does not say whether that word enters valid, and the
       position's tag, made as word 0 enters and held until record stage 0
       takes it at phase 5, is not among the records that the flush clears.
       The position can then enter valid with words 1 to 5 invalid and leave
       the window 3 N_PROC + 3 slots later, where it moves the decoded-bit
       counter and the histogram for a frame that must not be delivered.
     - counter error
     - The flush clears the tag and descriptor of the entering position, and
       the word that leaves the entry delay in the flush cycle enters invalid
       (specification 6.2). The window control already worked this way, and
       the text now says so.
     - The window bench (``dv/unit/wmem``), which drops one word so that the
       flush falls as a word of each phase of a slot enters, the first as
       word 0 of position 10 leaves the entry delay. ``relock``,
       ``resets_rx_srst`` and ``switch_lost_lock``, which compare every
       counter and histogram bin exactly with the model, and the window proof
       of ``make formal`` (nothing leaves after a loss of lock).
   * - 16
     - The iteration count is lowered to 4 with the window full, so processor
       4 updates row block r and skips r+1 onwards. Its write-back of r
       leaves in cycles 16 to 21 (counted as in specification 6.1), in slots
       u+2 and u+3, when the record at its read stage is that of r+2 or r+3.
       The processor storage keeps the row part and the signs of r but no
       copy of its update flag, slot, masks or offset, so a write-back taken
       under the current record is dropped. Raising the count again gives the
       reverse, a write-back of a skipped row block made from stale state.
       At a chain start the same write-back of row block 0 of the new
       chain would go unmasked through B1 and B2 into the old chain's
       termination positions, and processor i+1 would form its old messages
       of cycles 29 to 34 with the offset of a later row block.
     - data corruption
     - The descriptor of a row block moves along the processor pipeline with
       its state, and every update decision, lane table look-up and offset is
       taken from it (specification 6.1). The processor already carried it,
       and the text now says so.
     - The processor bench (``dv/unit/proc``), which compares write-backs and
       the link with the model over updates and pass-throughs, and whose
       slots 8 to 15 are two chain starts, each a masked row block followed
       by unmasked ones, the second with the iteration count lowered to 3.
       ``iter_change``, ``iter_sweep``, ``switch`` and ``switch_min`` at the
       top level.
   * - 17
     - A termination information bit received as -20 enters the window as
       +127. The channel sign RAM is written with the signs of the entering
       word, which are 0 for every termination information bit, so the
       corrected-bit counter misses a bit that specification 5.7 counts.
     - counter error
     - The sign RAM takes the sign of the descrambled channel LLR before a
       termination bit is replaced by +127 (specification 6.2). The window
       control already did so, and the text now says so.
     - The window bench (``dv/unit/wmem``), whose two termination positions
       of one chain are received as -20 and of the next as other negative
       LLRs, and which compares the channel signs and corrected bits of every
       exit word. ``switch`` and ``switch_min``, which compare the
       corrected-bit counter exactly with the model across chain ends.
   * - 18
     - Specification 6.1 says that the posteriors and channel LLRs keep the
       macros of 6.2, but 6.2 keeps the posteriors on a register conveyor
       and the channel LLRs in a register entry delay, and only the channel
       signs in macros. Finding 6 still says that the channel LLRs stay in
       SRAM macros. The requirements place channel LLRs, posteriors and
       compressed check messages in banked SRAM macros, and now none of the
       three is.
     - minor
     - 6.1 no longer refers to 6.2 for the posteriors, and 6.2 names the
       channel sign RAM as the window's only macro store. The departure from
       the requirements is listed in Known Issues with the reasons of 6.1 and
       6.2.
     - No test, the fault is in the text.
   * - 19
     - Specification 6.2 sizes each posterior stream of a segment as Z/2
       macros (80 at Z = 160) filled to 6 of 32 words. The 64-bit macros
       (64x64 and 128x64) hold 64 or 128 words and the 32-word macro (32x46)
       is 46 bits wide, so a stream takes 80 macros filled to 6 of 64 words
       or 112 filled to 6 of 32.
     - minor
     - The figure now names both macros, 80 of 64 words by 64 bits or 112 of
       32 words by 46 bits (specification 6.2).
     - No test, the fault is in the text.
   * - 20
     - At N_PROC = 12 and lead 7, frames T-7 to T-1 carry countdowns 7 to 1,
       and a zero-LLR burst over position 0 of T-6 leaves its overhead
       untrusted. The third agreeing announcement then comes from T-4. Its
       position 0 has its verdict as row block 12(T-4)+3 leaves, in slot
       12T-5, and the arm is visible from slot 12T-1. Rule 5 for T-1 runs
       earlier, in slot 12T-3 under memory 3 and 12T-2 under memory 2. When
       the AW of T is also missed, the termination positions of T-1 enter as
       data, the last row blocks of T-1 can fail at the reconfiguration
       noise level, and blocks of the positions they cover (6 to 8 under
       memory 3) leave marked. With the window and verdict of release 1.0 the
       same arm was visible from slot 12T-3, in time.
     - lost blocks, delivered marked
     - The lead is 8 to 15 for every profile and an arm with a lead of 7 is
       refused (Interface Specification 2.7). With one announcement lost the
       third comes from countdown 5 and is visible before rule 5 of T-1
       (specification 5.5).
     - ``switch_r10_lead8_m2``, ``switch_r10_lead8_m3`` (lead 8, one
       announcement erased by a zero-LLR burst and the AW of T erased, no
       block of T-1 marked; the blocks of the erased frame leave marked by
       the rule for an untrusted overhead), ``arm_lead7_refused``
   * - 21
     - The plan kept three accumulator sets in the encoder. A memory-3
       position t adds to row blocks t to t+3, so four sets are live. The
       deframer likewise needs a fourth syndrome set and one more held
       position, and the channel-sign RAM grows to 240 words at N_PROC = 12.
     - minor
     - Four sets in the encoder and the deframer, the t+3 set clear under
       memory 2, three held positions in the deframer and the sign RAM of
       6 (3 N_PROC + 4) words (specification 4.1, 6.2 and 6.3).
     - ``make synth-units``: every unit of the reduced build below 400,000
       cells with no negative slack
   * - 22
     - The window entry delay, the longer window and the later verdict add 18
       cycles of receive latency. After a TX reset the receiver misses four
       AWs and drops lock 288 cycles after the closing word A of the last AW
       received, so no block leaves after A + 295. At N_PROC = 12 the first
       block that ends in position 0 of that frame is due at A + 295 and every
       other block later, so the whole frame is lost but block 0 at Z = 160,
       where release 1.0 lost only positions 3 to 11. The accepted residuals
       of a cancelled switch force the termination zeros onto M data
       positions, three under memory 3, and the last-frame CRC then also
       marks the M positions before them.
     - minor, specified
     - The reset windows and the residuals are derived again from the new
       timing and given as rules per memory (Interface Specification 4.2 to
       4.5).
     - ``tx_reset_mid_m3``, ``rx_reset_mid_m3``, ``tx_reset_last_frame_m2``,
       ``tx_reset_last_frame_m3``
   * - 23
     - Offset 1. Processor i reads row block r with edge e (L = +2,
       R_old = +5), edge f (L = +4, R_old = +1) and four edges g (L = +40).
       Every sign is 0, so r is satisfied, and processor i-1 found it
       satisfied too. In the plan the stop took effect above processor i, so
       processor i still updated r. Its write-back sends +2 to e and -2 to f,
       L_e becomes -1 and the check fails, and no processor reads r again.
       The positions of r then leave marked where release 1.1 corrected
       them.
     - missed target (accuracy, error-free switch)
     - The stop acts at processor i, which drops its own write-back and
       passes no state for r, so the frozen messages are those that it read
       and checked. The histogram counts only the processors that read r
       (specification 5.3 and 5.9).
     - model accuracy run with stopping on for the four reference profiles
       (``make -C dv/model test``), the model's directed case of this
       example, ``stop_e2e_*`` at 12, 6 and 2 iterations bit-exact with the
       model, the processor bench's stop cases
   * - 24
     - With the debug bit holding every gate open, the new-rows register of
       processor i reloads in cycles 9 to 12 from the accumulator, which
       already holds the partial minima of r+1, and processor i writes back
       wrong deltas for r. The link, held and old registers fail in the same
       way.
     - data corruption
     - Every copy register keeps its own load enable, and the gate enable is
       that load enable qualified by the stage tag, one cycle ahead from a
       flip-flop, so an open gate changes no value (specification 6.1). The
       pipeline registers that reload every cycle feed only consumers that
       are qualified by an ungated tag.
     - ``stop_gate_open``, ``stop_scan_en``, ``stop_gate_toggle``, the
       processor bench with gates held open, the checker's load assertions
       and the gate-enable proof (``make formal``)
   * - 25
     - The New, Link and Old sign delay lines are RAM macros written and read
       in every cycle, about 1,900 macros at Z = 160. The plan gated only
       registers, so at 4 iterations the eight idle processors kept every
       macro access.
     - power overstated
     - The delay lines' read and write enables follow the stage tags, and
       their address counters stay on the free-running clock, so every delay
       keeps its length (specification 6.1).
     - the checker's delay-line enable assertion, the gate-enable proof, and
       the activity figures of the bound monitor at full size
       (``make tb-test BUILD_NAME=z160p12``)
