==========================================
Scawtite-SCLDPC Functional Specification
==========================================

Scawtite-SCLDPC is one lane of a spatially coupled LDPC forward error
correction subsystem. The TX path frames 1,024-bit client blocks, encodes them
on a coupled chain and scrambles the result onto a 640-bit line word. The
receive path aligns 640 soft LLRs a cycle, decodes them in a pipelined window
decoder of N_PROC check processors and delivers the client blocks again.
Profile and iteration changes pass through the datapath without a flush. The
ports and registers are specified in the Interface Specification. This
document defines the code, the frame and the arithmetic, exactly enough for a
bit-exact reference model.

1 Figures and build options
===========================

The main figures are listed below. Z and N_PROC are build options.

==============================  ==========================================================
Quantity                        Value
==============================  ==========================================================
Circulant size Z                160, or 40 in the reduced build
Coupling memory M               2 or 3, per profile
Line word                       4 circulants, 4Z bits or 4Z LLRs
Spatial position                24 circulants (columns), 6 line words, one slot of 6 cycles
Line frame                      12 positions, 72 line words
Check processors N_PROC         12, or 3 in the reduced build
Window                          3 N_PROC + 4 position stages, for every profile
Window entry delay              3 slots (18 cycles) after the aligner
Switch lead                     8 to 15 frames
Minimum chain length            20 frames under memory 2, 28 under memory 3, for an arm
Throughput                      one position per slot, for every profile and iteration
                                count
Receive latency                 at most 297 cycles at Z = 160 (target 360), section 5.8
Clock                           384 MHz, 245.76 Gb/s of coded bits at Z = 160
==============================  ==========================================================

The build options are listed below.

=============  ========  =====================================================
Option         Default   Meaning
=============  ========  =====================================================
``Z``          160       Circulant size
``N_PROC``     12        Check processors
``TX_PATH``    1         Framer and encoder are built
``HISTOGRAM``  1         Iteration histogram is built
=============  ========  =====================================================

2 Code
======

2.1 Profiles
------------

A profile has R check rows, R = 4 for rate 5/6 and R = 3 for rate 7/8,
K = 24 - R information columns and a coupling memory M of 2 or 3. Columns 0 to
K-1 carry information and columns K to 23 carry parity. A profile holds four
component matrices B0, B1, B2 and B3 of R x 24 entries. Each entry is a
nonzero flag and a shift p below Z. A nonzero entry (j, c) of Bm with shift p
connects check z of row j of row block t to bit (z + p) mod Z of column c of
position t - m. A memory-2 profile has no nonzero entry in B3.

A profile is legal when all of the following hold:

* R is 3 or 4;
* M is 2 or 3, and B3 has no nonzero entry when M is 2;
* every column has 3 or 4 nonzero entries over B0 to B3 together;
* the four matrices hold at most 80 nonzero entries;
* the parity part of B0 is lower bidiagonal, with entries (j, K+j) for every j
  and (j+1, K+j) for j < R-1 and no other B0 entry in a parity column;
* every nonzero entry has a shift below Z.

When R is 3 the entries of row 3 are ignored, by the checks and by the lane
tables, in all four matrices. A memory-3 profile whose B3 is empty is legal.
The Interface Specification (section 2.5) gives the order in which a load
checks the rules and the cause that it reports.

Rows of B1 to B3 may have entries in parity columns. The project's reference
profiles are given in the Reference Profiles datasheet. They are listed
below by index.

=====  ======  ======
Index  Rate    Memory
=====  ======  ======
0      5/6     2
1      7/8     2
2      5/6     3
3      7/8     3
=====  ======  ======

2.2 Edge numbering and lane tables
----------------------------------

The edges of a profile are numbered in the order of column c = 0 to 23, then
matrix m = 0 to 3, then row j = 0 to R-1. The edge index runs from 0 to at most
79.

Column group k (k = 0 to 5) holds columns 4k to 4k+3 and is read in phase k.
Lane l = 4a + e of group k carries the e-th edge, in edge order, of column
4k + a, and the place of that edge is 16k + l. A column has at most four edges
over B0 to B3, so a group carries at most 16 edges, one per lane. A lane holds
a valid bit, the matrix (0 to 3), the row and the shift. The lane tables of
both slots are derived when a slot is loaded. The check processors use the
valid bit, the matrix, the row and the low ceil(log2 Z) bits of the shift,
which hold every legal shift.

Places run from 0 to 95. They follow edge order, and the places of empty
lanes hold no edge, so the lowest place among a set of edges belongs to the
lowest edge index. Check states (section 5.3) name an edge by its place, and
127 names none.

2.3 Chains and termination
--------------------------

A chain is a run of positions 0 to N-1 under one profile of memory M. Its
checks are row blocks 0 to N-1, where row block t is
B0 v(t) + B1 v(t-1) + ... + BM v(t-M) = 0 and positions outside the chain
count as zero. Row block t therefore masks every Bm with m > t, counting t
from the chain's first position, so that row block 0 has no B1 to B3 edges,
row block 1 no B2 or B3 edges and row block 2 no B3 edges. A masked edge takes
part in no check and receives no write-back.

The last M positions of a chain, N-M to N-1, are termination positions.
Their information bits are zero and their parity comes from the ordinary
recursion, so row blocks N-M to N-1 are satisfied. Row blocks N to N+M-1 do
not exist. The M termination positions give MR unknown parity circulants, and
row blocks N-M to N+M-1 would give 2MR circulant equations, so no general
solution satisfies them all. Every data position keeps all of its edges.

The parity of position t is found from row block t. With s_j the sum over row
j of every edge that reaches an information column of position t or any column
of positions t-1 to t-M, the parity circulants follow the bidiagonal
recursion

  P_{K+j} = shift^{-1}( s_j + [j > 0] shift(P_{K+j-1}) )

in which each shift uses the shift of the B0 entry concerned.

A chain ends only at the end of a frame, so its termination positions are
positions 12-M to 11 of its last frame. A new chain starts at the first
position of a frame, and its profile may have another memory than the chain
before it.

3 Frame
=======

3.1 Layout
----------

A frame is 12 positions, sent as 72 line words. Word w of a position carries
columns 4w to 4w+3, and bit i of the word is bit i mod Z of column
4w + i div Z. Line bit n of a frame is bit n mod 4Z of frame word n div 4Z.

The information bits of a frame are numbered in the order of position, column
and bit, so information bit n lies in position n div (KZ), column
(n div Z) mod K, bit n mod Z. Bits 0 to 511 are overhead. Client block b of the
frame occupies bits 512 + 1024b to 512 + 1024b + 1023, with block bit i at
512 + 1024b + i. The number of block slots S is
floor((12KZ - 512) / 1024), which is 37 at rate 5/6 and 38 at rate 7/8 with
Z = 160, and 8 and 9 with Z = 40. Bits past the last slot are pad bits and
are zero.

In the last frame of a chain of memory M the information bits of the
termination positions 12-M to 11 are zero, and the last 32 information bits
of position 11-M hold a CRC (section 3.4). A slot b is usable in a last frame
when it ends at or before (12-M)KZ - 32, that is when 512 + 1024(b+1) is at
most (12-M)KZ - 32, so that no block reaches the CRC. Every other slot of a
last frame is idle. The usable slots are listed below.

======  ======  =======  ================  ======================
Rate    Memory  Z        Slots in a frame  Usable in a last frame
======  ======  =======  ================  ======================
5/6     2       160      37                30
7/8     2       160      38                32
5/6     3       160      37                27
7/8     3       160      38                29
5/6     2       40       8                 7
7/8     2       40       9                 7
5/6     3       40       8                 6
7/8     3       40       9                 6
======  ======  =======  ================  ======================

3.2 Overhead
------------

The overhead fields are listed below. Unlisted overhead bits are zero.

==========  ===================================================================
Bits        Field
==========  ===================================================================
0 to 63     Alignment word, or its complement for frames under slot 1
64          Slot of the frame
65          Announcement valid
66          Announced target slot
67 to 70    Countdown, 1 to 15, bit 67 least significant
71          Last frame of its chain
72 + b      Valid bit of block slot b
==========  ===================================================================

A frame with announcement valid and countdown c announces that the frame c
frames later starts a new chain under the target slot. In a frame without an
announcement, bits 66 to 70 are zero. Idle block slots are zero filled.

3.3 Alignment word and scrambling
---------------------------------

The alignment word (AW) is the 64-bit constant ``SCW_ALIGN_WORD`` of the
Reference Profiles datasheet. Bit i of the AW is line bit i of the frame.

Every line bit n of a frame except the 64 AW bits is XORed with the PRBS31
sequence bit p(n). The generator is restarted at each frame with its 31-bit
state S set to all ones, and for n = 0, 1, 2 and so on it gives
p(n) = S[30] xor S[27] and then shifts S left by one, taking p(n) into S[0].
The sequence advances over the AW bits too. The receiver negates the LLR of
every bit with p(n) = 1, except the AW bits.

3.4 Last-frame CRC
------------------

The CRC of a last frame of memory M covers the information bits of the M
positions before the termination positions, positions 12-2M to 11-M, except
their last 32 bits. These are bits (12-2M)KZ to (12-M)KZ - 33, in bit order,
so positions 8 and 9 under memory 2 and positions 6 to 8 under memory 3. It
is CRC-32 with polynomial 0x04C11DB7, initial value all ones, no reflection
and no final XOR. For each bit d the register C becomes
(C << 1) xor (0x04C11DB7 if C[31] xor d else 0). The CRC sits in the last 32
information bits of position 11-M, and bit (12-M)KZ - 32 + i holds
C[31 - i].

4 Transmit path
===============

4.1 Chains and frames
---------------------

The TX path starts when it is enabled and out of reset, under ``CTRL.TX_SLOT``.
If that slot is not valid it does not start, raises ``ERR.TX_SLOT_INV`` and
tries again at each later cycle. Its first frame starts a chain. The framer
counts the frames started in the current chain.

At each frame start the framer fixes the number of blocks n and the valid map
(the first n slots valid), as the Interface Specification gives. Frames follow
each other with no gap.

The encoder keeps four accumulator sets of R x Z bits, for row blocks t to
t+3, where t is the position being encoded. Every edge of position t through
Bm is added into the set of row block t+m. Once the parity of position t is
solved (section 2.3) and fed into its sets, row block t is complete and its
set starts again, clear, as the set of row block t+4. A memory-2 chain leaves
the t+3 set clear. Every set is cleared at a chain start, so a chain starts
from zero state whatever the memory of the chain before it.

4.2 Switch
----------

An accepted arm (slot T, lead L) is taken by the next frame start. That frame
carries announcement valid, target T and countdown L, and each following frame
of the chain carries a countdown one lower. The frame with countdown 1 has the
last-frame flag and is the last of its chain, and its positions 12-M to 11 are
termination positions, M being the memory of the chain's profile. The next
frame starts a new chain under T, with the memory of T's profile, and T
becomes the active slot. A switch may change the memory only at this chain
boundary. The old slot stays in TX use up to the cycle in which word 0 of the
new chain leaves on ``tx_data``, 48 cycles after its frame start, and leaves
it in the next cycle. A TX reset cancels a pending switch, and the TX path
restarts under ``CTRL.TX_SLOT``.

The Interface Specification (section 2.7) refuses an arm with a lead below 8
or a chain that would end too short. The lead of 8 leaves one announcement to
spare, so that an arm voted with one announcement lost is still visible
before rule 5 of the last old frame (section 5.5). The chain limits follow
from the block slots that a last frame loses. A 200 Gb/s client offers 36.62
blocks per frame. At rate 5/6 and Z = 160 every frame but the last has 0.38
slots to spare, and the last frame has 7 slots fewer under memory 2 and 10
fewer under memory 3 (section 3.1). A chain must therefore be at least 19
frames long under memory 2 and 27 under memory 3 to carry the client without
holding it off, and the arm rule asks for 20 and 28 frames. The limit is that
of the chain being ended.

5 Receive path
==============

5.1 Aligner
-----------

The aligner works on LLR signs, a sign bit being 1 for a negative LLR. For
each input word it forms the window of 8Z sign bits made of the previous word
(bits 0 to 4Z-1) and the current word (bits 4Z to 8Z-1). The first window
after a reset, or after ``CTRL.RX_EN`` is set, takes the word before its
current word as a gap word. The AW matches at offset o (0 to 4Z-1) when window
bits o to o+63 are at Hamming distance at most 8 from the AW (polarity 0,
slot 0) or at least 56 (polarity 1, slot 1).

In hunt the aligner looks for a match at every offset, taking the lowest
offset that matches. A match is a first hit. The aligner then checks the same
offset 72 words later. Three consecutive hits give lock. A miss before lock
returns to hunt, and the search starts again with the word that missed. In
lock the AW is checked at the locked offset once per frame, and four
consecutive misses drop lock and return to hunt, starting the search again
with the word that gave the fourth miss.

In lock the aligner delivers one aligned word per cycle. Aligned word w of a
frame is window bits o to o+4Z-1 of the input window that holds the frame's
AW for w = 0, and of the window 72 words later per frame and one word later per
word. Delivery starts with word 0 of the frame of the third hit. Each word is
descrambled (section 3.3) and carries the AW result of its frame (hit and
polarity). The frame of the third hit carries the lock-start flag.

5.2 Window entry
----------------

Aligned words enter the window three slots (18 cycles) after the aligner
delivers them, so that the AW result of the next frame is known when position
9 of a frame enters. Slots are numbered so that word k of position p enters
stage 0 of the window at phase k of slot p. It moves from stage b to stage b+1
at phase k of slot p + b + 1 and leaves the window as it moves out of the last
stage, 3 N_PROC + 3 (section 5.4). The window has 3 N_PROC + 4 stages for
every profile, so a change of memory changes no timing. Rules 1 to 4 below are
applied in the slot in which the frame's word 0 enters. Rule 5 is applied in
the slot in which position 12-M of the frame enters, M being the memory of the
frame's profile.

Each frame F that enters is given a slot, a frame index, a priming flag and a
chain-start flag, in this order of rules:

1. The slot is the AW polarity when F's AW hit. When it missed, the slot is
   that of an arm targeting F, if one is visible, and otherwise the slot of
   F-1.
2. When that slot is not valid, F enters invalid and ``ERR.RX_SLOT_INV`` is set.
3. F is a priming frame when F-1 did not enter valid (the first frame after
   lock, after an invalid slot, or after reset). A priming frame is decoded and
   not delivered, its overhead is never trusted, and its first M row blocks
   are skipped, M being the memory of its slot's profile. They reach positions
   that never entered valid.
4. F starts a chain when it is valid and not priming and its slot differs from
   the slot of F-1. The chain start is counted as a switch. When no visible arm
   targets F with that slot, it is also counted and flagged as unannounced.
5. Positions 12-M to 11 of F enter as termination positions, M being the
   memory of F's profile, when frame F+1 will start a chain by rule 1 (the
   slot that rule 1 gives F+1 in this slot differs from F's). The decision is
   taken once, as word 0 of position 12-M enters, and holds for all M
   termination positions.

The frame index counts entered frames modulo 16 from the frame of lock start,
which has index 0. Rules 1 to 4 read the slot valid bits in the cycle in which
the frame's slot is claimed, never earlier, so a slot invalidated by a write
in the cycle before is never claimed.

Every position carries a tag (valid, slot, memory, deliver, termination,
last frame, chain start, frame index, position in frame). The memory is that
of the frame's profile. Every row block r carries a descriptor made as
position r enters, with the fields listed below.

==============  ==============================================================
Field           Value
==============  ==============================================================
valid           The position entered valid
slot            Slot of the position
skip            r is position 0 to M-1 of a priming frame
mask B1         r is position 0 of a chain
mask B2         r is position 0 or 1 of a chain
mask B3         r is position 0, 1 or 2 of a chain
iterations      ``DEC.ITERS`` of the position's tag cycle
offset          ``DEC.OFFSET`` of the position's tag cycle
==============  ==============================================================

The masks give the masked edges of section 2.3, and a memory-2 profile has no
B3 edge to mask. The tag cycle is one slot before word 0 of the position
enters, and the Interface Specification (section 2.2) times it from the
ports. Termination positions enter their information bits as +127. All other
bits enter as their descrambled LLR, sign extended to 8 bits.

5.3 Decoder schedule and arithmetic
-----------------------------------

The decoder advances one slot every 6 cycles whatever the iteration count. In
slot u processor i updates row block r = u - 3i - 1. It reads positions r,
r-1, r-2 and r-3 through B0, B1, B2 and B3, taking word k of each as it
leaves stages 3i to 3i+3 at phase k. The word that leaves stage 3i+3 is read
in the same cycle by processor i through B3 and by processor i+1 through B0.
Processor i adds its write-back for word k to the same words while they sit
in stages 3i+3 to 3i+6, WB_LAG (4) cycles after they arrive there. An update
in slot u therefore sees every write-back of the updates of slots u-3 and
earlier and none of slots u-2 and u-1. The write-backs to one position are
applied in slot order. Write-backs of one slot reach distinct positions,
except at stage 3i+6, where the B3 write-back of processor i and the B0
write-back of processor i+1 reach the same word in the same cycle.

Processor i reads row block r when the descriptor is valid, not skipped and
not stopped (section 5.9), and i is below its iteration count. It updates r
when it reads r and does not stop it. A processor that does not update r
writes nothing back for r and passes no check state on, and no processor above
it reads r, so the processors that update a row block are always processors 0
to k-1 for some k. Processor 0 receives the zero state, whose messages are all
zero.

For an update, with offset f and the state S' received from processor i-1, the
following is done for every unmasked edge e (matrix m, row j, column c,
shift p) and every check z:

* L is the posterior of bit (z + p) mod Z of column c of position r - m.
* R_old = msg(S', e) and Q = L - R_old, in full precision.
* ``|Q|`` is limited to 15, and the sign bit of Q is 1 when Q is negative.

For each row j and check z the new state holds min1, the smallest limited
magnitude over the unmasked edges of the row, idx, the lowest place (section
2.2) that has it, and min2, the smallest magnitude over the other edges. Both
minima start at 15 and idx starts at 127, so a row whose magnitudes are all 15
keeps idx 127. When two edges share min1, min2 equals min1. The state also
holds the sign bit of every place (0 for a masked edge and for an empty lane)
and the XOR of the sign bits of each row.

The message of a state S to edge e of row j at check z is

  msg(S, e) = (-1)^(parity_j xor sign_e) x max(mag - f, 0)

where mag is min2 when idx equals the place of e and min1 otherwise. Messages are 5-bit,
between -15 and 15.

The write-back to bit b of column c of position r - m is the sum over the
unmasked edges of (m, c) of msg(S, e) - msg(S', e) at check (b - p) mod Z.
It is added to the posterior and the result is limited to -127 to 127. When
two write-backs reach one word in one cycle (stage 3i+6), both are added to
the posterior in full precision and the sum is limited once. A posterior of
120 with write-backs of +20 and -15 thus becomes 125, and not 112. The
fixed-point model applies exactly this rule. Under a memory-2 profile the B3
lanes are empty and the B3 write-back is zero, so every decoded value and
counter equals that of release 1.0, whose window had one stage less. Only
the times of sections 5.2 to 5.5 differ.

The row block is satisfied when the XOR of the posterior sign bits read over
every unmasked edge of each check is 0. Only a processor that reads the row
block finds it satisfied or not. The histogram bin of a row block is the
lowest index among the processors that read it that found it satisfied, or
N_PROC when none did. With the iteration count at N_PROC and early stopping
off, every processor reads every valid, unskipped row block.

5.4 Window exit and deframer
----------------------------

Position p leaves the window in slot p + 3 N_PROC + 4, after every processor
has written back to it. Its hard decision is 1 for a negative posterior. A bit
whose posterior is 0 is a zero bit. The deframer recomputes the syndrome of
every row block on the hard decisions. Row block r covers position r,
position r-1 unless mask B1, position r-2 unless mask B2, and position r-3
unless mask B3. Under a memory-2 profile row block r does not cover position
r-3, because it has no B3 edge. A skipped or invalid row block covers nothing.
A position is uncorrectable when a valid row block that covers it fails or
any of its information bits is a zero bit.

A last frame is one whose positions 12-M to 11 entered as termination
positions, M being the memory of its profile. In a last frame, positions
12-2M to 11-M are judged instead by row blocks up to 11-M and the CRC of
section 3.4, and all of them are uncorrectable when the CRC fails. These are
positions 8 and 9 under memory 2 and positions 6 to 8 under memory 3.

Every slot of the window exit carries a row block, valid or not, so the
verdict of position p is made in the slot in which row block p+3 leaves,
for every profile and whatever that row block holds. The deframer's timing
is therefore the same under both memories and across a switch between them.
A position never waits for a later valid position. A block leaves as soon as
every position that holds one of its bits has its verdict, in order and once.

The overhead of a frame is trusted when its position 0 is not uncorrectable.
With a trusted overhead, block slot b is selected when its valid-map bit is 1.
When the overhead is untrusted, block slot b is selected when its valid-map
bit left the window as a one or as a zero bit (posterior 0), and every
selected block is delivered and marked. A trusted overhead has no zero bit, so
both rules select the same slots there. A selected block leaves on the client
port, marked when it carries any bit of an uncorrectable position. Blocks of
frames that are not delivered (priming or invalid) never leave.

A selected block is never dropped because it reaches into a termination
position. It leaves in order and marked, because its bits there were replaced
by the known zeros of termination, and the verdict of that position need not
show it. A transmitter leaves these block slots idle in a last frame
(section 3.1), so the case arises only when the far end starts a new chain
after a full frame without ending the old one. Positions 12-2M to 11-M of that
frame are then also uncorrectable, because they fail the last-frame CRC.

5.5 Vote and arm
----------------

A trusted overhead with announcement valid names a target slot and the target
frame index, its own frame index plus the countdown modulo 16. Three
announcements that name the same slot and target frame arm the window control
for that frame. An announcement that names another slot or frame restarts the
vote with itself as the first. Once a pair has armed, further announcements of
the same pair are ignored. A frame's overhead is trusted or not when its
position 0 has its verdict, which is made as position 3 leaves the window.
The vote reaches every frame that entered the window as its position 3
leaves, valid or invalid, priming or not, and whether its overhead is trusted
or not. A pair ends when the vote reaches the frame at its target index, armed or
not, so the next announcement starts a new vote. A switch announced again
later to the same slot and to the same target index modulo 16 is therefore
voted and armed like any other. Where the frame that the vote reaches carries
an announcement, the pair ends first and the announcement is counted after.
The arm is visible to window entry from ARM_DELAY_SLOTS (4) slots after
position 3 of the third voting frame leaves the window, that is from slot
q + 3 N_PROC + 8 where q is that position's number. It is consumed when its
target frame enters, and cleared with the vote on loss of lock and in RX
reset, also while it is still waiting out its delay. From the cycle in which
the vote counts the third announcement, the arm holds its target slot in use
and shows in ``STATUS.RX_ARMED``, while it waits out its delay and then at
window entry until it is consumed, cleared or dropped (Interface
Specification, section 2.5).

An arm whose target frame has already entered when it becomes visible is
dropped. With 4-bit frame indices, a target 13 to 15 frames ahead of the next
frame to enter counts as already entered. With V the third voting frame and c
its countdown, the arm is visible from slot 12V + 3 N_PROC + 11 and the
target enters in slot 12(V + c), so the cases are those listed below.

=========  ============================  ==================  =======================
N_PROC     Arm visible during entry of   Already entered     In time for rule 1 only
=========  ============================  ==================  =======================
12         position 11 of frame V+3      countdown 1 to 3    countdown 4
3          position 8 of frame V+1       countdown 1         none
=========  ============================  ==================  =======================

An arm in time for rule 1 only is seen by rule 1 of its target frame but
comes after rule 5 of the frame before it, under either memory, so a missed
AW of the target then leaves the termination positions of that frame entered
as data. With the minimum lead of 8 and any one announcement untrusted, the
third agreeing announcement carries a countdown of 5 or more and is in time
for both rules.

5.6 Loss of lock
----------------

On loss of lock every position and row block tag in the window is cleared,
the output stops at once, and no further block of those frames leaves.
Entry resumes with the priming frame after the next lock.

5.7 Statistics
--------------

For every valid position that leaves the window, the decoded-bit counter adds
24Z and the corrected-bit counter adds the number of bits whose hard decision
differs from the sign bit of the descrambled channel LLR, also for
termination bits, whose channel LLR is the received one. The histogram counts
every valid, unskipped row block as it leaves, and in the same cycle the
update counter adds the number of processors that updated it. The
uncorrectable-position
counter and ``ERR.UNCORR`` count only positions of frames that are delivered,
so a priming frame never moves them.

5.8 Latency
-----------

The receive latency runs from the last LLR of a position at ``rx_llr`` to
the last bit of that position's payload at ``m_axis``. That bit lies in a
block that ends d positions later (d = 0, 1 or 2), and the block waits for
the verdict of the position in which it ends. A position holds KZ
information bits, at least 3,200 at Z = 160, so a 1,024-bit block ends at
most one position later there (d = 1). At Z = 40 a position holds 800 or 840
bits, and a block can end two positions later (d = 2). The steps of the
worst case at Z = 160 and N_PROC = 12 are listed below, in cycles.

=================================================  =======  ======
Step                                               Section  Cycles
=================================================  =======  ======
Last LLR to the closing word of aligned word 5     5.1      1
Aligner, closing word to aligned word              5.1      6
Window entry delay, three slots                    5.2      18
Window, 3 N_PROC + 4 stages                        5.4      240
Exit of the next position, which ends the block    5.4      6
Verdict of that position, three more exit slots    5.4      18
Syndrome and verdict pipeline of the deframer      5.4      6
Block assembly and output                          5.4      2
Total, against the target of 360                            297
=================================================  =======  ======

The first step is one cycle when the AW lies at offset 0, where the input word
after the one that holds the last LLR closes the aligner window, and zero
otherwise. In general the latency is at most 18 N_PROC + 75 + 6d cycles,
which gives the bounds below. No step depends on the profile or the
iteration count, so each bound holds for both memories, both rates and
across a switch.

=======  =======  ==  ===========
Z        N_PROC   d   Bound
=======  =======  ==  ===========
160      12       1   297 cycles
40       12       2   303 cycles
40       3        2   141 cycles
=======  =======  ==  ===========

5.9 Early stopping
------------------

``DEC.EARLY_STOP`` is tagged onto each row block with the iteration count and
the offset, in the same tag cycle, so row blocks already in the window keep
the value with which they entered. Each row block carries two flags besides
its histogram bin: ``prev_sat``, set when the last processor that read it
found it satisfied, and ``stop``. Both are clear as the row block enters.

With early stopping on, processor i stops row block r when it reads r, finds
r satisfied, and ``prev_sat`` of r is set, which means that processor i-1 read
r and found it satisfied too. Processor i then writes nothing back for r and
passes no check state on, and ``stop`` is set, so processors i+1 and above
neither read nor update r. The messages of r stay those that processor i read
and found to satisfy every check. No update is made after the last check of
a stopped row block, so no posterior sign that it holds is changed by its own
messages after that check. Processor 0 never stops a row block, because its
``prev_sat`` is always clear.

Let read(i) be true when processor i reads r, and sat(i) when it found r
satisfied. The record of r leaves processor i with the values below, which
processor i+1 sees as it reads.

=============  ===================================================================
Field          Value after processor i
=============  ===================================================================
``prev_sat``   read(i) and sat(i)
``stop``       ``stop``, or ``EARLY_STOP`` and ``prev_sat`` and read(i) and sat(i)
update count   count, plus 1 when read(i) and processor i did not stop r
=============  ===================================================================

The update count of a row block is therefore its iteration count when it is
not stopped and i when processor i stopped it. It is added to the update
counter (``CNT[14]`` of the Interface Specification) as the row block leaves.
With early stopping off no row block is stopped, so every decoded value and
every counter but the histogram bins of processors at or above the iteration
count equal those of release 1.1.

Early stopping saves power only. The conveyor still moves one position per
slot, so throughput and latency do not change with it on or off. A processor
that does not read a row block clocks none of its pipeline registers for it
(section 6.1).

6 Decoder Storage
=================

The decoder keeps posteriors, check states and channel signs in the forms
described below. Each form follows the access pattern of the schedule in
section 5.3.

6.1 Check processors
--------------------

In each phase a check processor reads four words, one through each matrix, and
every one of its 16 lanes takes its circulant from the word that its matrix
field selects. A check processor keeps the check state of a row block in two
parts. The row part holds min1, min2, idx and parity of the four rows, 64 bits
per check. The sign part holds the 96 sign bits of one check, one per place,
and travels as 16 bits per check and phase. Times below are in cycles from
phase 0 of slot u, in which processor i reads row block r. It forms the old
messages and Q of word k in cycle k + 1, ends the update in cycle 8 and forms
the messages of its write-back of word k in cycle k + 13, so that the write-
back leaves in cycle k + 16. Processor i+1 reads the same row block in slot
u+3 (cycles 18 to 23), forms its old messages in cycles k + 19 and the
messages of its write-back in cycles k + 31.

The row part is formed phase by phase in the accumulator and copied along the
registers below. Each copy is loaded once per slot and holds one row block for
six cycles. Five row blocks are live at the same time besides the one being
accumulated.

The descriptor of the row block (valid, skip, iteration count, slot, masks and
offset) moves along the processor pipeline with its words, so every update
decision, lane table look-up and offset is taken from the row block whose
state is being used, never from the record that sits at the read stage in
that cycle. Processor i+1 uses the descriptor of the same row block from its
own read stage, which carries the same values.

============  =========  ==========================  ========  ======================================
Register      Processor  Contents                    Cycles    Read by
============  =========  ==========================  ========  ======================================
Accumulator   i          rows being updated          3 to 8    new register
New           i          new rows                    9 to 14   outgoing register
Outgoing      i          copy of the new rows        13 to 18  own write-back of words 0 to 5
Link          i          copy of the outgoing rows   19 to 24  old messages of the read at i+1
Held          i+1        copy of the link            25 to 30  new register of i+1, old register
Old           i+1        copy of the held rows       31 to 36  write-back of processor i+1
============  =========  ==========================  ========  ======================================

The signs of phase k are formed in cycle k + 1, as the sign bits of Q of the
16 lanes. They then pass along delay lines, so that the sign of lane l of
phase k always sits at the same bit and no lane selects among places. Each
delay line is a RAM with one read and one write port that writes one word of
16Z bits and reads one back every cycle. The delay lines are listed below.

=========  =========  ===================  =====  ===========================================
Line       Processor  Input                Delay  Output
=========  =========  ===================  =====  ===========================================
New        i          signs formed         11     new messages of the own write-back, k + 13
Link       i          new line output      5      link to processor i+1, k + 18
Old        i+1        signs received       12     old messages of the write-back of i+1, k + 31
=========  =========  ===================  =====  ===========================================

The formed signs are registered in cycle k + 2 and the received signs in cycle
k + 19, one cycle after the link delivers them, which is where the delays
start. The link line starts from the new line output in cycle k + 13, after
the stop is known, so that a stopped row block is never written into it.
Empty lanes and masked edges carry the sign 0.

Each processor passes the row part and the signs directly to the next one
through the link signals listed below. Processor 0 starts every update from
the zero state (all minima and parities 0, idx 127 and all signs 0). Its old
messages are all zero, so it has no held or old register, no old delay line
and no old-message logic. The last processor has no link register or link
delay line.

=========  ======  ==================================================================
Signal     Width   Meaning
=========  ======  ==================================================================
``rows``   64Z     Row part, from the cycle after the read of phase 0 of slot u+3 to
                   the cycle after the read of phase 5
``signs``  16Z     Signs of phase k, in the cycle of the read of phase k
=========  ======  ==================================================================

The sign lines are the compressed check messages that the requirements place
in SRAM macros. At Z = 40 a line takes 14 macros of 32 words by 46 bits, and
56 at Z = 160, each filled to its delay of 5 to 12 words. The row part stays
in registers, because every lane reads it whole in every cycle. A copy in
macros would need Z words of 64 bits read at once, one macro per check, each
holding a single word.

A processor works only on the row blocks that it reads (section 5.3), and
its pipeline registers are clocked only for them. Two tags travel with every
word on the free-running clock. The read tag is set for a word of a row block
that the processor reads, in stages 1 to 9. The update tag is the read tag
less a stop, in stages 10 to 17. The stop is decided in stage 9, where the
satisfied result of the read has been registered in cycle 8 together with
the new rows, so that a stopping processor runs its read, check and
accumulator stages and loads its new register, but none of the stages after
it. Processor i therefore enables no gate and no delay-line port for a row
block that it does not read, which includes every row block when i is at or
above the iteration count.

The registers that carry row-block work are grouped by stage, and each group
is clocked through one clock gate. A gate's enable is the tag of the stage
before the group, taken from a flip-flop, so the gate opens in exactly the
cycles in which the group takes a word of a row block that is read or
updated. The copy registers keep their load enables, which already carry the
tag, and the pipeline registers load on every clock edge that reaches them.
The groups are listed below, with k the phase of the word at the tag stage.

========  ======================================================  ========================
Group     Registers                                               Gate enable
========  ======================================================  ========================
Read      clamped lane words, shifts, lane valid and row,         read at the port
          received signs
Check     limited magnitudes, formed signs, posterior signs,      read, stage 1
          row flags
Acc       accumulator, read parity                                read, stage 2
Hold      held rows (i > 0)                                       read, stage 6, k = 0
New       new rows                                                read, stage 8, k = 0
Out       outgoing rows, old rows (i > 0)                         update, stage 12, k = 0
Link      link rows (i < N_PROC - 1)                              update, stage 13, k = 5
Msg       write-back lane table                                   update, stage 12
Delta     lane deltas, lane table                                 update, stage 13
Back      inverse-shifted deltas, lane valid and matrix           update, stage 14
Sum       write-back word                                         update, stage 15
========  ======================================================  ========================

A gated register holds whatever it last took, so every consumer is
qualified by an ungated tag. The write-back strobe is the update tag of stage
16, the satisfied flag is cleared for a row block that was not read, and the
next processor reads the link only for a row block that this one updated.
The accumulator restarts at phase 0, so it never carries a row block that was
not read into the next one.

The delay lines are macros on the free-running clock. Their write and read
enables follow the tags, while their address counters run on in every cycle,
so every word keeps its delay. The enables are listed below.

=========  ===================  ===================
Line       Write enable         Read enable
=========  ===================  ===================
New        read, stage 2        update, stage 12
Link       update, stage 13     update, stage 17
Old        read, stage 1        update, stage 12
=========  ===================  ===================

Every gate has a test enable that holds it open. It is asserted while the
``scan_en`` input is high or the ``CTRL.GATE_OPEN`` bit is set, the bit taken
through one register. Because every register keeps its load enable and every
consumer its tag, a gate held open changes no decoded value or counter. The
stage tags, the descriptors, the satisfied flag and the delay-line address
counters stay on the free-running clock.

6.2 Window memory and entry delay
---------------------------------

The posteriors of the window sit on a conveyor of registers that advances one
word every cycle. Each cell of the conveyor holds one word of 4Z posteriors.
The word entering stage 0 in cycle t0 is in cell t - t0 - 1 at cycle t, so
stage b of section 5.2 is made of cells 6b to 6b+5, and a word leaves stage b
from cell 6b+5. The conveyor does not use the slot timer. Because word k of
position p enters in cycle 6p + k of the schedule, every read, write-back and
exit of section 5.3 and 5.4 falls at a fixed cell.

The fixed cells are listed below, for processor i (0 to N_PROC-1) and matrix m
(0 to 3).

==================  ===============  ==============================================
Access              Cell             Schedule
==================  ===============  ==============================================
Read of Bm          18i + 6m + 5     word leaving stage 3i+m at its phase
Write-back of Bm    18i + 6m + 22    stage 3i+3+m, WB_LAG cycles after arrival
Exit                18 N_PROC + 22   word k of stage 3 N_PROC + 3 at phase k-1
==================  ===============  ==============================================

The read of B3 by processor i and the read of B0 by processor i+1 use the
same cell, 18i + 23, and the write-back of B3 by processor i and of B0 by
processor i+1 the same tap, 18i + 40.

A write-back tap is a saturating adder in front of the cell named above, whose
other input is the cell before it. The tap cell takes the sum of the word and
every valid write-back that reaches it, limited once to -127 to 127 (section
5.3), and the word unchanged when none is valid. There are 3 N_PROC + 1 taps,
and N_PROC - 1 of them, in cells 18i + 40 for i up to N_PROC - 2, take two
write-backs. A tap adds both write-backs in one sum of 10 bits before the
limit. Each write-back lies within -120 to 120, so the sum fits. Every other
cell is a plain register. The write-back
phase that the processor sends selects nothing, because the tap cell already
holds the right word. It must equal the timer phase less WB_LAG, modulo 6, and
an assertion checks it.

The processor's read ports are driven straight from the read cells. The last
write-back of processor N_PROC-1, through B3, lands in cell 18 N_PROC + 22,
the exit cell. The hard decision and zero flag of that cell are registered, so
they are seen at the exit in the cycle in which the word leaves the window.
The conveyor therefore ends at the exit cell and holds 18 N_PROC + 23 words.

The window memory is split into N_PROC + 1 segments. Segment j holds cells 18j
to 18j + 17, which make stages 3j to 3j+2, except that the last segment,
N_PROC, also holds stage 3 N_PROC + 3 and ends at its cell 22. Within a
segment the read cells are 5, 11 and 17, read by processor j, and cell 5 is
also read by processor j-1 through B3. Processor j-1 writes back between cells
3 and 4, 9 and 10, and 15 and 16, and processor j-2 also writes back between
cells 3 and 4 through B3. Segment 0 takes no write-back, and segment 1 takes
one write-back in each tap. Segment N_PROC is read only by processor N_PROC-1
through B3, at its cell 5, and takes the B3 write-back of that processor
between cells 21 and 22. Cell 0 is the output register of the window control,
not of segment 0, because the known-zero select of a termination word (section
5.2) takes the AW result and the arm of the cycle in which the word enters.

Tags, descriptors and histogram bins move once per slot, at phase 5, through
three record stages per segment and four in the last segment, and the
histogram bin is set as a row block's record enters a segment, as in section
5.3. In slot u record stage b holds the
records of position u - b - 1, whose word k leaves stage b at phase k of that
slot.

Channel signs are kept apart from the posteriors, in a RAM of 6 (3 N_PROC + 4)
words of 4Z bits. The sign bits of the entering word's descrambled channel
LLRs are written every cycle, taken before the information bits of a
termination position are replaced by +127, and the read address runs one word
ahead of the write address. Each sign word is
therefore read 6 (3 N_PROC + 4) - 1 cycles after it was written and comes out
of the read register together with the exit word of the same position and
phase. The RAM never reads and writes the same address in one cycle.

The entry delay of section 5.2 is a shift of 18 registers, each holding the 4Z
channel LLRs of a word with its word index, AW result and lock-start flag. The
valid flag of every entry is cleared by a flush.

The storage of the window is listed below with its size in the full build
(Z = 160, N_PROC = 12) and the reduced build (Z = 40, N_PROC = 3).

====================  ==================  ===============  ===============
Store                 Form                Full build       Reduced build
====================  ==================  ===============  ===============
Posteriors            registers           239 x 5,120 bit  77 x 1,280 bit
Records               registers           40 per kind      13 per kind
Channel signs         RAM macros          240 x 640 bit    78 x 160 bit
Entry delay           registers           18 x 3,840 bit   18 x 960 bit
====================  ==================  ===============  ===============

A register file macro moves at most 46 or 64 bits a cycle through each port.
Every processor reads four words of 32Z bits and writes back four every
cycle, and each of those streams would need 80 macros of 64 words by 64 bits at
Z = 160, each filled to 6 of its 64 words, or 112 macros of 32 words by 46
bits, each filled to 6 of 32. The entry delay of 24Z bits a cycle would take 84 macros at
Z = 160, each filled to 18 of 32 words. Both would spend more area on macro
periphery than registers take, and neither floorplan would hold such rows of
nearly empty macros, so both stay in registers. The channel sign store reads
and writes one word a cycle over a depth of 240. It is built of macros of 64
words by 64 bits, four deep, filled to 240 of 256 words.

The single-port RAM wrapper (``scw_ram_1p``) and the SRAM macro models
present the word of a read (chip enable high and write enable low, ``ce_in``
and ``we_in`` at a macro) one cycle later, and hold their read data
(``rd_out`` at a macro) in every other cycle.

The slot timer moves records but not words. A record and the words of its
position agree as long as the timer steps by one every cycle from the
position's entry to its exit. The timer changes its step only at a resync, on
a valid aligned word whose phase differs from the timer. The aligner delivers
consecutive words while its valid is held, and the timer follows them, so a
resync can only come with the first word after a gap (a lock start, or words
that resume after a dropped word). The timer flags a resync once more in the
cycle after such a word, while its registered phase catches up, and that
second resync leaves the step unchanged. An assertion checks that every resync
in the cycle after a delivered word leaves the step unchanged. The first cycle
of every gap is a flush, which clears every record in the window, the tag and
descriptor of the position that is entering, and the valid flag of every word
in the entry delay. The word that leaves the entry delay in the flush cycle
enters invalid, and reset clears all of them before the first lock. No valid record is in the window at a resync, and every valid position
is timed by one phase from entry to exit. Words that were on the conveyor at
the flush keep moving under invalid records and their values are undefined.

6.3 Encoder and deframer state
------------------------------

The encoder and the deframer both follow a row block over the positions that
it covers, so each keeps row sums for row blocks t to t+3. The deframer also
keeps the information bits of every position that has left the window and
waits for its verdict. The state is listed below for the full build, at
R = 4 for the sums and R = 3 for the held bits, which are the larger cases.

===================================  ========  ====================================
Store                                Unit      Size at Z = 160
===================================  ========  ====================================
Row sums of row blocks t to t+3      encoder   4 sets of 4 x 160 bits, 2,560 bits
Syndromes of row blocks t to t+3     deframer  4 sets of 4 x 160 bits, 2,560 bits
Positions waiting for their verdict  deframer  3 positions of 3,360 bits
===================================  ========  ====================================

Against a design for memory 2 alone, memory 3 adds one conveyor stage
(30,720 bits), six entry words (23,040 bits), six channel-sign words, one
accumulator set in the encoder and one in the deframer, one held position in
the deframer, and the 96 B3 entries of each profile slot. The 240 channel-sign
words still fit in four macros of 64 words.
