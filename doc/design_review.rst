=============
Design Review
=============

1 Method
========

The architecture was reviewed before any design work by readers who had only
the requirements and the plan. They worked concrete cases through it step by
step (operations that meet on the same state, full queues, errors and resets
in mid-operation) and recomputed its budgets. A second reading of the plan
added cases 10 to 14. Every finding below comes with the case that shows it,
its severity, the fix now in the specification or the reason for none, and
the test or run that covers it. Where the covering test does not exist yet or
does not pass yet, the table says so, and the Known Issues section of the
datasheet lists it.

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
     - ``zero_burst_pos0``, which allows the gap of Known Issues item 8
   * - 4
     - In a receive-only build firmware reloads slot 0 while the line is down.
       The line returns, the decoder starts under slot 0 and the rest of the
       load is refused.
     - hang, data corruption
     - The receive path never starts under an invalid slot. It keeps its
       positions invalid and flags the fault. A claim and a slot write in one
       cycle are resolved in favour of the claim (Interface Specification
       2.5).
     - ``regs`` unit bench (claim against slot write), top-level case not
       yet written
   * - 5
     - Termination read as satisfying row blocks N and N+1 too.
     - rejected
     - Two termination positions give 2R unknown parity circulants against
       4R circulant equations, so no general solution exists. Row blocks 0 to
       N-1 are all satisfied and every data position keeps all its edges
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
     - ``make synth-reduced``: 2.4 million cells, far past the estimate
       (Known Issues)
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
     - An arm is refused when the chain would end before its 20th frame
       (Interface Specification 2.7).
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
     - ``zero_burst_pos3to9``, ``zero_burst_pos0``. An erased position 0
       still loses the frame's blocks (Known Issues)
   * - 11
     - The last parity column of the last position has a single B0 edge, so a
       strongly wrong channel value cannot be corrected, row block N-1 fails
       and good blocks of position 9 leave marked at a switch.
     - false error marking at a switch
     - A CRC-32 over positions 8 and 9 of a chain's last frame judges those
       positions instead of row blocks 10 and 11 (specification 3.4 and 5.4).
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
     - Window entry is delayed by two slots, so the next frame's AW polarity
       is known before positions 10 and 11 enter and sets the termination
       positions. The vote and the arm are cleared on loss of lock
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
