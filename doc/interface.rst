=======================================
Scawtite-SCLDPC Interface Specification
=======================================

1 Ports
=======

The block has one clock and one active-low synchronous reset. Every port is
sampled and driven on the rising edge of ``clk``. The widths below use the
circulant size Z, which is 160 in the full build and 40 in the reduced build.
The ports are listed in the table below.

====================  =====  ==========  ==================================================
Port                  Dir    Width       Meaning
====================  =====  ==========  ==================================================
``clk``               in     1           Clock, 384 MHz
``rst_n``             in     1           Synchronous reset of the whole block, active low
``paddr``             in     16          APB4 byte address
``psel``              in     1           APB4 select
``penable``           in     1           APB4 enable
``pwrite``            in     1           APB4 write
``pwdata``            in     32          APB4 write data
``pstrb``             in     4           APB4 write strobes
``pprot``             in     3           APB4 protection, ignored
``prdata``            out    32          APB4 read data
``pready``            out    1           APB4 ready
``pslverr``           out    1           APB4 error
``irq``               out    1           Interrupt, high while ``ERR & IRQ_EN`` is nonzero
``s_axis_tdata``      in     1024        TX client block
``s_axis_tvalid``     in     1           TX client valid
``s_axis_tready``     out    1           TX client ready
``tx_data``           out    4Z          Coded, scrambled line word
``tx_valid``          out    1           Line word valid
``rx_llr``            in     4Z x 6      Received LLRs, LLR i in bits 6i+5 to 6i
``rx_valid``          in     1           Received word valid, low for an input gap
``m_axis_tdata``      out    1024        RX client block
``m_axis_tvalid``     out    1           RX client valid, no ready
``m_axis_tuser``      out    1           Block is marked (section 1.2)
``scan_en``           in     1           Scan test, holds every processor clock gate open
====================  =====  ==========  ==================================================

In a receive-only build (``TX_PATH`` = 0) the TX ports are present,
``s_axis_tready`` and ``tx_valid`` are held low and ``tx_data`` is zero.

1.1 Line ports
--------------

Bit i of ``tx_data`` is line bit i of the word. A line bit of 1 is sent as the
negative BPSK symbol, so a received LLR is positive for bit 0 and negative for
bit 1. LLRs are 6-bit two's complement. The value -32 is taken as -31. A
received word with ``rx_valid`` low is an input gap. It is counted and used as
a word of zero LLRs, so the receive timing never slips on a gap.

``tx_valid`` is high on every cycle while the TX path runs, including frames
that carry no client block. It is low while the TX path is disabled, in reset
or refused its start slot. ``tx_data`` is zero in every cycle with ``tx_valid``
low, except the first two cycles of a TX reset (``rst_n`` or ``CTRL.TX_SRST``),
in which its value is free.

1.2 Client ports
----------------

Bit n of ``s_axis_tdata`` is bit n of the client block. A block is taken on a
cycle with ``s_axis_tvalid`` and ``s_axis_tready`` both high.
``s_axis_tready`` is high only while the client FIFO has room for one more
block and the TX path is enabled and out of reset. The FIFO holds 80 blocks.
A block keeps its FIFO entry until the framer has read it, so the blocks of
frames already started count against the 80.

``m_axis_tvalid`` is high for one cycle per delivered block. There is no ready,
so the sink must take every block. Blocks leave in the order in which they were
sent, with none duplicated. ``m_axis_tuser`` is high with a block that
carries a bit of a position found uncorrectable or of a termination position,
and with every block of a frame whose overhead was untrusted. In a frame with
an untrusted overhead, block slot b is delivered when its valid-map bit left
the window as a one or as a zero bit (posterior 0), so an erased valid map
delivers every slot, marked (section 5.4 of the Functional Specification).

2 Registers
===========

The register file is reached over APB4 with zero wait states. ``pready`` is
high in every cycle except while ``rst_n`` is low. Every transfer is decided
in its setup cycle, the cycle with ``psel`` high and ``penable`` low. In that
cycle the read data is taken and the refusal is decided. An accepted write to
a slot window clears the slot's valid bit, and an accepted load command
starts, at the end of the setup cycle. Every other effect of a write, command,
arm, snapshot or error clear, and the error bit of a refused transfer, takes
place at the end of the access cycle that follows, in which ``prdata`` and
``pslverr`` come from registers. A read of ``STATUS`` or ``ERR`` therefore
shows the state of the setup cycle, and every transfer sees the effects of the
transfers before it.

An access to an address that is not listed, a write to a read-only register
other than a command register, and every refused write described below end
with ``pslverr`` high. A refused write changes no state except the sticky
error bit that it sets. Write strobes apply per byte to read-write registers
and to ``ERR``. A command register (``PROF_CMD``, ``ARM`` or ``SNAP``) acts
only when ``pstrb[0]`` and ``pstrb[1]`` are both high, and is otherwise
ignored without an error. A read of a command register returns zero.

2.1 Register map
----------------

The registers are listed in the table below. Addresses are byte addresses.

==========  ===============  ======  ===========================================================
Address     Name             Access  Fields
==========  ===============  ======  ===========================================================
0x0000      ``ID``           RO      0x53434C44
0x0004      ``BUILD``        RO      [7:0] Z, [11:8] N_PROC, [12] TX_PATH, [13] HISTOGRAM
0x0008      ``CTRL``         RW      [0] TX_EN, [1] RX_EN, [2] TX_SLOT, [4] TX_SRST, [5] RX_SRST,
                                     [8] GATE_OPEN
0x000C      ``DEC``          RW      [3:0] ITERS, [9:8] OFFSET, [12] EARLY_STOP
0x0010      ``STATUS``       RO      see section 2.3
0x0014      ``ERR``          W1C     sticky error bits, see section 2.4
0x0018      ``IRQ_EN``       RW      [9:0] interrupt enable per error bit
0x0020      ``PROF_CMD``     WO      [0] SLOT, [8] LOAD
0x0024      ``PROF_STATUS``  RO      [1:0] VALID, [2] BUSY, [11:8] CAUSE0, [15:12] CAUSE1
0x0030      ``ARM``          WO      [0] SLOT, [11:8] LEAD
0x0040      ``SNAP``         WO      [0] TAKE, [1] CLEAR
0x0044      ``CNT[0..14]``   RO      counter snapshot words, see section 2.6
0x0100      ``HIST[0..N]``   RO      histogram snapshot, N = N_PROC, see section 2.6
0x1000      ``SLOT0``        RW      profile slot 0, see section 2.5
0x2000      ``SLOT1``        RW      profile slot 1
==========  ===============  ======  ===========================================================

The reset values are zero except ``DEC.ITERS`` (N_PROC), ``DEC.OFFSET`` (1)
and the ``MEMORY`` word of each slot (2).

2.2 Control
-----------

``TX_EN`` and ``RX_EN`` enable the two paths. Clearing ``RX_EN`` returns the
aligner to hunt and flushes the receive path as a loss of lock does, without
counting one. Blocks and counts may still appear up to five cycles after the
access cycle of the write, and none later. ``TX_SLOT`` names the slot under
which the TX path starts its first chain. ``TX_SRST`` and ``RX_SRST`` hold
their path in reset for as long as they are 1 (section 4). ``GATE_OPEN``
holds every clock gate of the check processors open, as ``scan_en`` does. It
is meant for debug and changes no decoded value or counter.

``DEC.ITERS`` is the iteration count, 1 to N_PROC, and ``DEC.OFFSET`` the
min-sum offset, 0 to 3. A write whose ``ITERS`` field is outside 1 to N_PROC is
refused and sets ``ERR.ITER_RANGE``. ``ITERS`` is checked in the value that
the write leaves after its strobes. Both values are tagged onto each
position in its tag cycle, which is 18 cycles after the closing word of the
position's word 0 (section 2.6) and one slot before that word enters the
window. Word k of a position enters the window 24 cycles after the closing
word of its aligned word k, which is the aligner's 6 cycles and the window
entry delay of three slots. A position takes the values held at the start of
its tag cycle, so a write whose access cycle is the tag cycle or later
reaches only later positions. ``OFFSET`` and ``ITERS`` follow the same rule.
``EARLY_STOP`` turns early stopping on (section 5.9 of the Functional
Specification). It is tagged onto each position with ``ITERS`` and
``OFFSET``, by the same rule, and a refused ``DEC`` write does not change it.

2.3 Status
----------

The ``STATUS`` fields are listed below.

========  ================  =====================================================
Bits      Field             Meaning
========  ================  =====================================================
0         TX_RUN            TX path is sending frames
1         TX_SLOT           Slot of the TX chain now being sent
2         TX_PENDING        A switch is armed and not yet committed
3         RX_LOCK           Aligner in lock
4         RX_SLOT           Slot of the last frame that entered the window
5         RX_RUN            The last frame entered the window valid
6         RX_ARMED          A voted switch waits for its target frame (section 2.5)
9:8       SLOT_VALID        Valid bit of each slot
11:10     TX_IN_USE         Slots in use by the TX path
13:12     RX_IN_USE         Slots in use by the receive path, arms included
19:16     COUNTDOWN         Countdown carried by the frame now being built
31:24     CHAIN_FRAMES      Frames started in the TX chain, saturating at 255
========  ================  =====================================================

A read whose setup cycle holds a frame start shows the TX fields after it, so
``TX_RUN`` rises with the first frame start and ``TX_SLOT`` changes at the
commit. ``RX_SLOT`` and ``RX_RUN`` change in the cycle after a claim, and
``RX_LOCK`` in the cycle in which ``LOCK_GAIN`` or ``LOCK_LOSS`` counts.

While ``TX_RUN`` is 0, ``TX_SLOT``, ``COUNTDOWN`` and ``CHAIN_FRAMES`` are
free, and so are ``RX_SLOT`` and ``RX_RUN`` from a loss of lock or an RX reset
until the next frame enters.

2.4 Error bits and interrupt
----------------------------

Each error bit is set by its event and stays set until software writes 1 to it.
When an event falls in the access cycle of a clearing write, the bit stays set.
The bits are listed below.

=====  ===============  ============================================================
Bit    Name             Set when
=====  ===============  ============================================================
0      SLOT_IN_USE      a write to a slot in use, or during a load, is refused
1      PROF_ILLEGAL     a load finds the slot illegal
2      ARM_REFUSED      an arm is refused
3      ITER_RANGE       a ``DEC`` write is refused
4      RX_SLOT_INV      a frame would enter under a slot that is not valid
5      UNANNOUNCED      a receive chain starts with no matching arm
6      TX_SLOT_INV      at the end of every cycle in which the enabled TX path, out of
                        reset, cannot start because its slot is not valid
7      ADDR             an access to an unlisted address, or a write to a read-only
                        register other than a command register
8      UNCORR           a position is found uncorrectable
9      LOCK_LOSS        the aligner drops lock
=====  ===============  ============================================================

2.5 Profile slots
-----------------

Each slot window holds the words listed below. An entry holds the shift in
bits [7:0] and the nonzero flag in bit 16. Every field reads back as written,
and the other bits of a word read as zero.

==================  =====================  ==================================================
Offset              Name                   Fields
==================  =====================  ==================================================
0x000               ``ROWS``               [2:0] row count R
0x004               ``MEMORY``             [1:0] coupling memory M, 2 after reset
0x400 + 4 x n       ``ENTRY[n]``           [7:0] shift, [16] nonzero, for
                                           n = (4m + j) x 24 + c (matrix m, row j, column c)
==================  =====================  ==================================================

The entries of B0 lie at 0x400 to 0x57C, of B1 at 0x580 to 0x6FC, of B2 at
0x700 to 0x87C and of B3 at 0x880 to 0x9FC.

A slot is in use while the TX path encodes under it or has a switch armed to
it, or while the receive path carries it anywhere from window entry to the
client port, or holds an arm of a switch to it from the deframer vote until
the target frame enters. A write to a slot window that is in use is refused
with ``ERR.SLOT_IN_USE``. A write to a slot window while a load is running is
refused in the same way. An accepted write clears the slot's valid bit at the
end of its setup cycle. When the TX path starts under a slot in the setup
cycle of a write or load command to that slot, the start wins and the write
is refused. The cycle in which the TX path releases the old slot of a switch
is given in the Functional Specification, section 4.2.

A write to ``PROF_CMD`` with ``LOAD`` set starts a load of ``SLOT`` and clears
its valid bit at the end of its setup cycle. The load is refused like a slot
write when the slot is in use or a load is running. ``BUSY`` is high for the
30 cycles after the setup cycle, for every profile, and the valid bit or the
error bit is set at the end of the last of them. The load checks the rules of
section 2.1 of the Functional Specification over B0 to B3 and sets the slot's
valid bit, or sets ``ERR.PROF_ILLEGAL`` and leaves it clear. ``CAUSE`` reports
the first rule that failed. While ``BUSY`` is high, the ``CAUSE`` field of
the slot being loaded is free. The rules are checked in the order of the table
below, which is not the order of the codes.

=====  =====  ==========================================================================
Order  Code   Cause
=====  =====  ==========================================================================
1      1      ``ROWS`` is not 3 or 4
2      6      ``MEMORY`` is not 2 or 3, or it is 2 and an entry of B3 in rows 0 to R-1
              is nonzero
3      2      a column has fewer than 3 or more than 4 nonzero entries
4      3      more than 80 nonzero entries
5      4      the parity part of B0 is not lower bidiagonal
6      5      a nonzero entry has a shift of Z or more
=====  =====  ==========================================================================

A legal profile reports code 0.

The block protects a slot only while it uses the slot itself. A frame on the
line between two blocks is protected by neither, so firmware must not rewrite
a slot that the far end may still be receiving. A slot that the TX path has
used should be rewritten only after the far end reports lock on frames of the
other slot.

The receive path claims a slot in the cycle in which word 0 of a frame enters
the window under it, and reads the valid bits of that cycle. A claim makes the
slot in use from that cycle on, so a read of ``STATUS`` whose setup cycle is
the claim cycle shows the slot in ``RX_IN_USE``. When a claim falls in the
setup cycle of a slot write or a load command to the same slot, the claim wins
and the write is refused. An accepted write has cleared the valid bit by its
access cycle, so a frame that starts to enter in the access cycle or later
cannot claim the slot. A write or load command whose setup cycle comes before
the claim cycle is therefore accepted, and the frame enters invalid. The
receive path never claims a slot that is not valid.

The receive path keeps a slot in use until the last client block that it
decoded under the slot has left the client port. Let cycle E be the last cycle
of the slot in which the last valid position under the slot leaves the window,
which is 18 N_PROC + 48 cycles after the closing word of the position's
aligned word 5 (section 2.6). A block leaves once the verdict of its last
position is known, which takes the three following exit slots and the deframer
pipeline, under either memory. The first block whose last bit lies in the
position therefore leaves the client port in cycle E + 26, and every further
such block one cycle later. A position holds at most 21 Z information bits, so
at most four blocks end in it at Z = 160 and the last of them leaves in cycle
E + 29 at the latest. The slot stays in ``RX_IN_USE`` up to cycle E + 30 and,
unless a later claim, position or arm holds it, leaves it in cycle E + 31.

The deframer vote arms a switch in the cycle in which it counts the third
agreeing announcement (Functional Specification, section 5.5). Let V be the
frame that carries that announcement and c the closing word of aligned word 5
of position 0 of V. The vote cycle is c + 18 N_PROC + 72, the cycle in which
UNCORR_POS would count position 0 of V. From the vote cycle on, the arm holds
its target slot in use and ``STATUS.RX_ARMED`` is high, so a read of
``STATUS`` whose setup cycle is the vote cycle shows both. When the vote cycle
is the setup cycle of a slot write or a load command to the target slot, the
arm wins and the write is refused with ``ERR.SLOT_IN_USE``, as for a claim.
A write or load command whose setup cycle comes before the vote cycle is
accepted and clears the valid bit, and the arm then holds the slot as that
write leaves it. After a slot write the slot stays invalid, because every
later write and load command to it is refused until the hold ends, and a
target frame that takes the slot enters invalid and sets
``ERR.RX_SLOT_INV``. A load that is already running goes on and ends as
usual.

The arm waits in the deframer up to cycle c + 18 N_PROC + 84 and reaches
window entry in cycle c + 18 N_PROC + 85, the first cycle of the slot in which
it becomes visible. The hold goes on without a gap from the vote cycle up to
and including the cycle in which word 0 of the target frame enters, which
consumes the arm. When the target frame enters valid under the armed slot, its
claim in that cycle takes over the hold. An arm whose target frame has
already entered when it becomes visible is dropped, and holds its slot and
shows in ``RX_ARMED`` up to cycle c + 18 N_PROC + 85 only. An arm that reaches
window entry and is not dropped replaces an earlier arm held there, which
stops holding its slot in the next cycle.

A loss of lock clears every arm, also one still waiting in the deframer. With
L the closing word of the AW check that drops lock (section 2.6), an arm holds
its slot and shows in ``RX_ARMED`` up to cycle L + 6 and no longer from cycle
L + 7. An RX reset clears every arm in the same way, which then holds its slot
and shows in ``RX_ARMED`` up to the first cycle of the reset and no longer
from the second.

After a loss of lock or an RX reset, the positions flushed from the window
hold their slot for at most 40 cycles after L or after the first cycle of the
reset. The exact cycle is free.

2.6 Counters and histogram
--------------------------

Counters count from reset, saturate at their maximum, and are read through a
snapshot. Writing ``SNAP.TAKE`` copies every counter and histogram bin to its
snapshot word at the end of the access cycle of the write. With ``SNAP.CLEAR``
also set the live counters and histogram bins restart from zero after the
copy. An event is counted in one cycle, at the end of which its counter takes
it. An event counted in the access cycle of the snapshot is not in the
snapshot and is kept in the live counter, also when it is cleared. The counter
words are listed below.

=====  ===================  ===================================================
Word   Name                 Counts
=====  ===================  ===================================================
0, 1   CORR_LO, CORR_HI     bits whose decision differs from the channel sign (48 bits)
2, 3   DEC_LO, DEC_HI       decoded bits (48 bits)
4      UNCORR_POS           positions found uncorrectable
5      LOCK_GAIN            aligner lock gains
6      LOCK_LOSS            aligner lock losses
7      AW_MISS              alignment words missed in lock
8      GAP_WORDS            input gap words
9      RX_SWITCHES          receive chains started (rule 4 of window entry, Functional
                            Specification, section 5.2)
10     UNANNOUNCED          receive chains started with no matching arm
11     RX_BLOCKS            client blocks delivered
12     RX_MARKED            client blocks delivered with ``m_axis_tuser`` high
13     TX_BLOCKS            client blocks taken at ``s_axis``
14     UPDATES              row-block updates, the update count of every row block that
                            the histogram counts
=====  ===================  ===================================================

Bin i of the histogram (``HIST[i]``, i below N_PROC) counts the row blocks
leaving the window for which processor i was the lowest of the processors
that read them to find them satisfied. Bin N_PROC counts those that no
processor that read them found satisfied. UPDATES is built with or without
the histogram. Firmware obtains the mean number of iterations per row block
as UPDATES divided by the sum of the bins, when the histogram is built. Without the histogram
(``HISTOGRAM`` = 0) the ``HIST`` addresses are unlisted.

Every counter counts its event a fixed number of cycles after a reference
cycle seen at the ports. On the receive side the reference is the closing
word of an aligned word or of an AW check, that is the later of the two input
words that form the aligner window (section 5.1 of the Functional
Specification). The closing word of aligned word w is the closing word of the
window from which it is taken, and that of an AW check is the closing word of
the window in which the AW is checked. When the AW lies at offset 0, the
closing word is the input word after the one that holds it. The delays are
listed below, as the cycle in which the event is counted less the reference
cycle.

===================================  ========================================  ===================  =========  =========
Counter                              Reference cycle                           Delay                N_PROC 12  N_PROC 3
===================================  ========================================  ===================  =========  =========
CORR, DEC, histogram bin, UPDATES    closing word of word 5 of position p      18 N_PROC + 51       267        105
UNCORR_POS                           closing word of word 5 of position p      18 N_PROC + 72       288        126
LOCK_GAIN, LOCK_LOSS, AW_MISS        closing word of the AW check              6                    6          6
GAP_WORDS                            the gap word at ``rx_llr``                1                    1          1
RX_SWITCHES, UNANNOUNCED             closing word of word 0 of the chain's     25                   25         25
                                     first frame
RX_BLOCKS, RX_MARKED                 transfer at ``m_axis``                    0                    0          0
TX_BLOCKS                            transfer at ``s_axis``                    0                    0          0
===================================  ========================================  ===================  =========  =========

Error bits follow the same timing. ``ERR.UNCORR`` is set at the end of the
cycle in which UNCORR_POS counts, ``ERR.LOCK_LOSS`` with LOCK_LOSS,
``ERR.UNANNOUNCED`` with UNANNOUNCED, and ``ERR.RX_SLOT_INV`` 25 cycles after
the closing word of word 0 of the frame that would enter under an invalid
slot.

On loss of lock, let L be the closing word of the AW check that drops lock.
CORR, DEC, UPDATES and the histogram count every position whose cycle in the table is
L + 9 or earlier and no later one. UNCORR_POS counts likewise up to L + 7, and
no transfer at ``m_axis`` follows cycle L + 7. The aligner counters go on.

The first cycle of an RX reset is the cycle after the access cycle of the
``CTRL`` write that sets ``RX_SRST``. Receive-side events counted in that
cycle are kept, and no later one is counted until the reset ends, except that
RX_BLOCKS and RX_MARKED count only transfers seen at the port. GAP_WORDS
counts only words offered while ``RX_EN`` is 1 and the receive path is out of
reset.

2.7 Profile switch
------------------

A write to ``ARM`` asks the TX path to switch to ``SLOT`` with lead ``LEAD``.
It is refused with ``ERR.ARM_REFUSED`` when any of the following holds:

* the TX path is not running, or the build has no TX path;
* ``SLOT`` is not valid, or is the active TX slot;
* a switch is already pending;
* ``LEAD`` is outside 8 to 15;
* the chain would end too early, that is ``CHAIN_FRAMES`` + ``LEAD`` is below
  20 when the active TX slot holds a memory-2 profile, or below 28 when it
  holds a memory-3 profile.

The chain limit is taken from the memory of the chain that the switch ends,
whatever the memory of ``SLOT``.

An accepted arm is taken by the next frame start. That frame and the following
frames carry the countdown ``LEAD``, ``LEAD`` - 1, down to 1, and the frame with
countdown 1 ends the chain. The next frame starts a new chain under ``SLOT``.
The arm rules are checked in the setup cycle of the write against the TX
state after any frame start in that cycle, so an arm whose setup cycle is
the cycle of a commit sees the new chain. An accepted arm acts at the end of
its access cycle.

3 Client blocks and frames
==========================

At each frame start the framer takes n = min(F, S) blocks, where F is the
number of blocks taken at ``s_axis`` in cycles before the frame start and not
yet framed, and S is the number of block slots of the frame. The frame start
is exactly 48 cycles before word 0 of the frame leaves on ``tx_data``. A
chain's last frame has fewer slots (section 3 of the functional
specification).

Blocks leave on ``m_axis`` in order. Outside a reset window, outside the
priming frame after each lock and outside frames whose overhead is untrusted
(Functional Specification, section 5.4), every block that entered ``s_axis``
leaves exactly once. A block may be marked with ``m_axis_tuser`` but is still
delivered.

4 Resets
========

4.1 Block reset
---------------

``rst_n`` low resets every register and both paths. ``pready`` is low while
``rst_n`` is low.

A transfer whose setup cycle is the first cycle after ``rst_n`` rises is
served normally. A transfer whose setup cycle falls while ``rst_n`` is low has
no effect. Every transfer still in progress while ``rst_n`` is low ends in the
first cycle after reset, with ``prdata`` zero and ``pslverr`` low.

4.2 Delivery cycle
------------------

The reset windows below are given by the cycle in which a block leaves the
client port when nothing stops it. For block b of frame F, let p be the
position that holds its last bit and c the closing word of aligned word 5 of
p. The block leaves in cycle c + 18 N_PROC + 74 + n, where n counts the
delivered blocks of F before b whose last bit also lies in p. This is cycle
E + 26 + n of section 2.5.

4.3 TX reset
------------

``CTRL.TX_SRST`` holds the TX path in reset. The client FIFO is emptied,
``s_axis_tready`` is low, ``tx_valid`` is low, and any pending switch is
cancelled. From the first cycle of a TX reset the TX path holds no slot in
use. When the bit is cleared the TX path starts a new chain under
``CTRL.TX_SLOT`` at frame count zero. Clearing ``CTRL.TX_EN`` has the same
effect as a TX reset. A block offered in the first cycle after a TX reset
ends is taken if the FIFO has room.

The first cycle of a TX reset is the cycle after the access cycle of the
``CTRL`` write that sets ``TX_SRST``. Let L be the last frame of which every
word left on ``tx_data`` with ``tx_valid`` high before that cycle, and H the
last frame whose word 0 did, which is L or L+1. At a receiver that takes the
line of this block (a loopback), the reset has the effects below. They hold
for both memories, with M the memory of frame L's profile, and follow from
the timing of sections 2.5 and 2.6 and the window entry delay.

1. Every block taken at ``s_axis`` and not framed in frames up to L is in the
   TX reset window. It is lost, or it leaves marked, or, when it lies in frame
   L+1, it may leave correct.
2. The line carries gap words from the first cycle of the reset until the
   restarted path sends again, and the aligner misses the AW of every frame in
   the gap. A frame of gap words enters as zero LLRs and keeps zero bits, so
   its positions are uncorrectable and every block that it delivers is
   marked.
3. The row blocks 0 to M-1 of frame L+1 cover positions 12-M to 11 of L.
   When positions 0 to M-1 of L+1 were not all sent, these row blocks can
   fail and leave errors in those positions of L, and the row blocks 12-M to
   11 of L, which cover positions 12-2M to 11, can then fail too. The blocks
   of L with a bit in positions 12-2M to 11 may therefore leave marked. These
   are positions 8 to 11 under memory 2 and positions 6 to 11 under memory 3.
4. Unless the restarted path puts the AW of a frame on the old frame grid by
   the fourth AW check after frame H, the aligner drops lock at that check.
   With A the closing word of the AW check of frame H, lock drops at the
   closing word A + 288. A block of H or of an earlier frame leaves when its
   delivery cycle is A + 295 or earlier, and is lost otherwise (section 4.4).
5. After lock is lost the aligner relocks on the restarted frames, and
   every frame up to the priming frame of the next lock delivers nothing
   (section 4.4, rule 2).

Rule 4 gives the results below. With the delivery cycle of section 4.2, the
first block that ends in position p of frame H leaves in cycle
A + 6p + 18 N_PROC + 79, against the limit A + 295.

=======  ======  ===========================================================
N_PROC   Z       Blocks of frame H that still leave when lock is lost
=======  ======  ===========================================================
12       160     block 0 only, the first block that ends in position 0
12       40      none, because no block ends in position 0
3        160     every block
3        40      every block
=======  ======  ===========================================================

At N_PROC = 12 the whole of frame H but block 0 is therefore lost, under
either memory, and when H is L+1 frame L leaves whole, its last block at
A + 292 at the latest. At N_PROC = 3 every frame up to H leaves, and rules 2
and 3 decide which of their blocks are marked.

4.4 RX reset
------------

``CTRL.RX_SRST`` holds the receive path in reset. ``rx_llr`` is ignored, the
aligner returns to hunt, the window is flushed, the vote and any arm are
cleared and ``m_axis_tvalid`` is low. The registers and the other path keep
running. The first cycle of an RX reset is the cycle after the access cycle
of the ``CTRL`` write that sets ``RX_SRST``, and the reset ends in the first
cycle after the access cycle of the write that clears it. The reset has the
effects below, for both memories.

1. A block whose delivery cycle (section 4.2) is before the first cycle of the
   reset leaves as usual. Every other block of a frame whose word 0 reached
   the aligner before the reset ended is lost.
2. After the reset the aligner hunts. Every frame that reaches the aligner
   before the priming frame of the first lock, and the priming frame itself,
   delivers nothing, so their blocks are lost. On a clean line these are the
   frames of the first and second hit and the frame of the third hit, which
   primes the window and skips its first M row blocks (M of its profile).
3. Every block of the frame after the priming frame and of later frames
   leaves, in order, at its delivery cycle.

The RX reset window is the set of blocks that rules 1 and 2 lose. A loss of
lock has the same window, except that a block leaves when its delivery cycle
is L + 7 or earlier, L being the closing word of the AW check that drops lock
(section 2.6), and is lost otherwise.

4.5 Cancelled switch
--------------------

A TX reset cancels a pending switch, but the announcements already on the
line can still arm the receive path for the old target frame index. When the
AW of the frame at that index is then missed, rule 1 of window entry
(Functional Specification, section 5.2) gives that frame the armed slot, and
rule 5 enters positions 12-M to 11 of the frame before it as termination
positions although they carry data. That frame is then also judged as a
last frame, so its positions 12-2M to 11-M fail the last-frame CRC. These
two cases are accepted residuals, because the receive path cannot tell that
the switch was cancelled. Their reset windows are listed below, with T the
frame at the old target index and M the memory of the profile of T-1.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Blocks that may be lost or leave marked
   * - The AW of T is missed after the TX path restarted
     - Blocks of T-1 with a bit in positions 12-2M to 11, every block of T,
       and every block of T+1, which starts a false chain or primes the
       window
   * - A second TX reset puts a gap frame on T
     - Blocks of the one frame sent between the two resets with a bit in
       positions 12-2M to 11

The forced zeros cover positions 10 and 11 under memory 2 and positions 9
to 11 under memory 3, and the CRC positions 8 and 9 or 6 to 8. Under memory 3
a missed AW thus marks six positions of the frame before T, against four
under memory 2.
