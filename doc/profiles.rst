1 Reference Profiles
====================

The block ships with four reference profiles, one for each rate at coupling memory 2 and at coupling memory 3. All four obey the profile rules, and their shifts give a Tanner graph of girth 8 at Z = 160 and girth 6 in the reduced build at Z = 40. The tables and the alignment word (AW) are generated into the software header ``sw/scw_profiles.h`` by ``sw/profile_search.py``, and ``make -C sw check`` runs a separate checker on them. The checker fails on a broken profile rule, an empty matrix up to the profile's memory, a required word that does not peel when it is erased alone (section 1.8), an AW weight other than 32 or a girth below 6 at Z = 160.

A nonzero entry of Bm in row j and column c with shift p connects check z of row j in row block t to bit (z + p) mod Z of column c in position t - m. For the reduced build, firmware loads every shift modulo 40. The header lists B0 to B3 for every profile, and B3 is all zero in the two memory-2 profiles. The reference model numbers the four profiles as listed below.

=====  =====  ======  ==============================
Index  Rate   Memory  Header table
=====  =====  ======  ==============================
0      5/6    2       ``scw_profile_rate_5_6``
1      7/8    2       ``scw_profile_rate_7_8``
2      5/6    3       ``scw_profile_m3_rate_5_6``
3      7/8    3       ``scw_profile_m3_rate_7_8``
=====  =====  ======  ==============================

1.1 Degree Structure
--------------------

In a memory-2 profile every information column has exactly one entry in each of B0, B1 and B2, and some of them carry a fourth entry in B1 or B2. The parity columns hold the bidiagonal part of B0 and add B1 or B2 entries up to degree 3. No extra entry goes to B0, because its parity part already makes it the heaviest matrix.

Four matrices do not fit one entry each into every column within 80 edges, so a memory-3 profile gives its degree 4 information columns one entry in each of B0 to B3 and leaves one matrix out of every other information column. The matrix left out is the one with the most entries so far, which brings the four matrices to within one entry of each other. The parity columns add one entry of B1, B2 or B3 to each bidiagonal pair, and two to the last parity column. Some information columns therefore have no B0 entry and are first checked one row block after their position.

Within each column the entries use different rows, except that a degree 4 column at R = 3 must use one row twice. The edge counts are listed below.

=======  ======  =====  =====  ================  ==========  ==========  ==========  ==========  ==========
Profile  Memory  R      Edges  Degree 4 columns  Row weight  B0 entries  B1 entries  B2 entries  B3 entries
=======  ======  =====  =====  ================  ==========  ==========  ==========  ==========  ==========
5/6      2       4      80     8                 20          27          27          26          0
7/8      2       3      78     6                 26          26          26          26          0
5/6      3       4      80     8                 20          20          20          20          20
7/8      3       3      78     6                 26          20          19          20          19
=======  ======  =====  =====  ================  ==========  ==========  ==========  ==========  ==========

1.2 Rate 5/6 Memory-2 Profile
-----------------------------

The rate 5/6 profile of memory 2 is listed below. Each cell holds the shift at Z = 160, and a dash marks a zero entry. Columns 0 to 19 carry information and columns 20 to 23 carry parity.

========  === === === === === === === === === === === === === === === === === === === === === === === ===
Row         0   1   2   3   4   5   6   7   8   9  10  11  12  13  14  15  16  17  18  19  20  21  22  23
========  === === === === === === === === === === === === === === === === === === === === === === === ===
B0 row 0   23  63   -  38  99   -   -  77   -  28   -   -   -   -   -   -   -   -   -   -  75   -   -   -
B0 row 1    -   -  53   -   -   -   7   - 107   -  19   -   -   -   -   -   -  55   -   -  60 138   -   -
B0 row 2    -   -   -   -   -   -   -   -   -   -   -  15 113  98 109  57   -   -   -   -   -  71  29   -
B0 row 3    -   -   -   -   -  62   -   -   -   -   -   -   -   -   -   - 117   -  25  22   -   -  36   2
B1 row 0    -   -  11   -   - 111   -   -   -   - 136   -   - 106   -  49   -   -   -  59   -   -   -   -
B1 row 1    -  58   -   -   9   -   -   -   -   -   -  42  33   -   -   -  50   -   -   -   -   -   3   -
B1 row 2   79   -   -  49  55   -  98  31   -   -   -   -   -   -   -   -   -   - 156   -   -   -   - 118
B1 row 3    -   -  16   -   -   -  82   -  54  14   -   -   -  82  90   -   -  39   -   -  12   -   -   -
B2 row 0    -   -   -   -   -   -  78   -  75   -   -   -  26   -   -   -  38  62   -   -   - 137   -  32
B2 row 1    -   -   -   2   - 138   -   -   -  28   -   -   -  79 138  15   -   -  33   -   -   -   -   -
B2 row 2    -  28  18   -   -  76   -   -   -   -   -   -   -   -   -   -  93  42   -  63   -   -   -   -
B2 row 3   49  23   -   -  51   -   -  33   -   -   4  70   -   -   -   -   -   -   -   -   -   -   -   -
========  === === === === === === === === === === === === === === === === === === === === === === === ===

1.3 Rate 7/8 Memory-2 Profile
-----------------------------

The rate 7/8 profile of memory 2 is listed below in the same form. Columns 0 to 20 carry information and columns 21 to 23 carry parity.

========  === === === === === === === === === === === === === === === === === === === === === === === ===
Row         0   1   2   3   4   5   6   7   8   9  10  11  12  13  14  15  16  17  18  19  20  21  22  23
========  === === === === === === === === === === === === === === === === === === === === === === === ===
B0 row 0    -   -   -   -   -  55   9   -   - 133  12   -   -   -  95  16  26   -   -   -   -  15   -   -
B0 row 1   26 107   -   -   -   -   -  70   -   -   -  13   -  93   -   -   -   -  67   -  94 127 116   -
B0 row 2    -   -  11  61  13   -   -   - 119   -   -   -  51   -   -   -   -  62   -   9   -   -  47  49
B1 row 0    -  44   -   -   -   9   -   -  27   -   -  47  28  54   -   -   -  44   -  69  26   -   - 133
B1 row 1   45   -  25   -   9   -  33   -   - 128   -   -   -   -  26  79  54   -   -   -   -   -   -   -
B1 row 2  133   -   -   9   -   -   -  38   -   -  30   -   -   -   - 146  13   -  16   -   - 120   -   -
B2 row 0  147  39  89  57  70   -   -  19   -   -   -   -   -   -   -   -   -   -   6   -   -   - 116   -
B2 row 1    -   -   -   4   -  35   -   -  26   -   8   -  18   -   -  13   - 127   -  38   -   -   - 106
B2 row 2    -  96   -   -   -   8  33   -   -  84   -  62   -  35 152   -  42   -   -   - 120   -   -   -
========  === === === === === === === === === === === === === === === === === === === === === === === ===

1.4 Rate 5/6 Memory-3 Profile
-----------------------------

The rate 5/6 profile of memory 3 is listed below in the same form. Columns 0 to 19 carry information and columns 20 to 23 carry parity.

========  === === === === === === === === === === === === === === === === === === === === === === === ===
Row         0   1   2   3   4   5   6   7   8   9  10  11  12  13  14  15  16  17  18  19  20  21  22  23
========  === === === === === === === === === === === === === === === === === === === === === === === ===
B0 row 0   70   -   -   -   -   -   -   -   -   -  74  51   -   -   -   -   -   -  24   -  59   -   -   -
B0 row 1    -   -   -   -   -   -   0   -  50   -   -   -   -   -   -   -   -   -   -   -  50  90   -   -
B0 row 2    -   -   -   -   -   -   -   -   - 144   -   -   -   -   -   -  44  19   -   -   -  93 127   -
B0 row 3    -   -   -   -  71   -   -  34   -   -   -   -   -  18   -  61   -   -   -   -   -   - 111  92
B1 row 0    -   -   -   -   -   -  72   -  10   -   -   -   -   -  30   -   -   -   -   -   -   -   -  17
B1 row 1    -  66   -   -  15   -   -   -   -   -  35   -  35   -   -   -   -   -  59   -   -   - 109   -
B1 row 2    -   -  65   -   -  39   -   2   -   -   -   -   -  85   -  14   -   -   -   -   -   -   -   -
B1 row 3   11   -   -  65   -   -   -   -   -  78   -   -   -   -   -   -  65   -   -  12   -   -   -   -
B2 row 0    -  50  24   -  89   -   -   -   -  19   -   -   -   -   -  57   -  28   -   -   -   -   -   -
B2 row 1    -   -   -  18   -   -   -   4   -   -   -   -   -   -  38   -  19   -   -  37   -   -   -   -
B2 row 2   11   -   -   -   -   -   -   -  79   -   -   - 109   -   -   -   -   -   6   -   -   -   - 113
B2 row 3    -   -   -   -   -  73   -   -   -   -  21  96   -   -   -   -   -   -   -   -  79   -   -   -
B3 row 0    -   -   -   -   -   -   -  70   -   -   -   -   -  64   -   -  34   -   -  10   -  32   -   -
B3 row 1   77   -   -   -   -   1   -   -   -  47   -  60   -   -   -  43   -   -   -   -   -   -   -   -
B3 row 2    -   -   -  30  13   -  24   -   -   -  53   -   -   -  15   -   -   -   -   -   -   -   -   -
B3 row 3    -  53  29   -   -   -   -   -   -   -   -   -  98   -   -   -   -  24 137   -   -   -   -   -
========  === === === === === === === === === === === === === === === === === === === === === === === ===

1.5 Rate 7/8 Memory-3 Profile
-----------------------------

The rate 7/8 profile of memory 3 is listed below in the same form. Columns 0 to 20 carry information and columns 21 to 23 carry parity.

========  === === === === === === === === === === === === === === === === === === === === === === === ===
Row         0   1   2   3   4   5   6   7   8   9  10  11  12  13  14  15  16  17  18  19  20  21  22  23
========  === === === === === === === === === === === === === === === === === === === === === === === ===
B0 row 0    -   -   -   -   - 151  84   -   -   -  87   -   -   - 102   -   -   -   -   -  21  37   -   -
B0 row 1    -   -  32   -   -   -   -   -   -   -   -   -   -  90   -   -  69   -  28  23   -   0  59   -
B0 row 2    -   7   -   -  67   -   -   -   - 124   -   -  80   -   -  11   -   -   -   -   -   - 136  99
B1 row 0   41   7  72  28   -  24   -   -  12   -   -   -   -   -   -   -   -  76   -   -   -   -   -   -
B1 row 1    -   -   -   -   -   -  32   0   -  21   -   -  31   -   -  44   -   -   -  92   -   -   -  32
B1 row 2    -   -   -   -   -   -   -   -   -   -   -  65   -   -   -   -  14   - 111   -  48  18   -   -
B2 row 0    -   -   -   -  12   -   - 150   -  59   -   - 102   -   -  81   -   -  69   -   -   -   -  38
B2 row 1   40  70   -   -   - 145   -   -   -   - 112   6   -   -   -   -   -  73   -   -   -   -   -   -
B2 row 2    -   -  94  23   -   -   2   - 122   -   -   -   -  29  73   -   -   -   -  74   -   -   -   -
B3 row 0    -  65   -   -   -   -   -   -   -   -   -  51   - 104   -   - 158   -   -  30   -   -  40   -
B3 row 1    -   -  48  34  56   -   -   -  56   -   -   -   -   -  37   -   -   -   -   -  44   -   -   -
B3 row 2   71   -   -   -   -  46   -  84   - 100  66   -  29   -   -   -   -  72   -   -   -   -   -   -
========  === === === === === === === === === === === === === === === === === === === === === === === ===

1.6 Selection
-------------

The generator is deterministic and runs in under a minute. The memory-2 profiles and the AW come from one fixed seed, and the memory-3 profiles from a second one, so that adding memory 3 left the earlier tables and the AW unchanged. It first places the nonzero entries, annealing on the spread of row weights across rows and matrices. When a word of a memory-3 profile does not peel after this step (section 1.8), the entries are placed and annealed again with an added cost of 20 for every column that peeling leaves erased, and the generator stops with an error if a word still does not peel. The rate 5/6 memory-3 profile peels after the first placement and the rate 7/8 memory-3 profile needs the second.

It then lists every 4-cycle of the coupled protograph. Such a cycle passes through two checks in row blocks at most M apart and two bits of the positions that both reach, and it closes in the lifted graph when its alternating shift sum is 0 modulo Z. The shifts are first searched modulo 40 by a min-conflicts search until no 4-cycle closes. A sum that is 0 modulo 160 is also 0 modulo 40, so these shifts stay free of 4-cycles at Z = 160. Each Z = 160 shift is then the Z = 40 shift plus 40 times a digit from 0 to 3. The digits are chosen by coordinate descent over the 6-cycles of the protograph until none closes at Z = 160.

1.7 Girth
---------

The checker builds the lifted Tanner graph from the header tables and measures its girth by breadth-first search. It searches from every check of one row block in a chain that extends six row blocks either side, and from every check of an eight-position chain whose first M row blocks have every Bm with m > t masked in row block t. It also counts 4-cycles from the bits that each pair of checks shares. The search goes five edges deep, so a girth above 10 would be reported only as such. The results are listed below.

=======  ======  ====  =================  =======================  ===================
Profile  Memory  Z     Girth              4-cycles per row block   Girth at chain start
=======  ======  ====  =================  =======================  ===================
5/6      2       160   8                  0                        8
5/6      2       40    6                  0                        6
7/8      2       160   8                  0                        8
7/8      2       40    6                  0                        6
5/6      3       160   8                  0                        8
5/6      3       40    6                  0                        6
7/8      3       160   8                  0                        8
7/8      3       40    6                  0                        6
=======  ======  ====  =================  =======================  ===================

Masking at the start of a chain only removes edges, so it cannot create a cycle, and the chain start needs no separate search. The checker measures it anyway as a cross-check. At Z = 40 the generator finds protograph 6-cycles that close, each of which gives 40 lifted 6-cycles per row block: 57 of the rate 5/6 and 89 of the rate 7/8 profile at memory 2, and 40 of the rate 5/6 and 72 of the rate 7/8 profile at memory 3.

1.8 Erasure of One Word
-----------------------

A word of a position carries four columns, so a word that arrives as zero LLRs erases four whole circulants. Row j of Bm in row block p + m sees column c of position p, and it recovers that column when no other column of the word that is still erased has an entry in the same row of Bm. Peeling repeats this until no row recovers a column. A row that holds two erased columns gives each of its Z checks two erased bits, so the columns left at the end form a stopping set of the lifted graph at every Z, and the decoder cannot correct them.

The checker peels every word of a position, erased alone, at three places of an eight-position chain. These are position 0, where row block t masks every Bm with m > t, a position in the middle of an unbounded chain, and the last data position 7 - M, whose row blocks end at row block 7. The masks and the missing row blocks only remove edges of other positions, so the three places give the same result. The results are listed below.

=======  ======  ===================  ==========================
Profile  Memory  Words required       Columns left erased
=======  ======  ===================  ==========================
5/6      2       0, 1, 2, 4 and 5     13, 14 and 15 (word 3)
7/8      2       0, 1, 2, 3 and 5     17 and 19 (word 4)
5/6      3       0 to 5               none
7/8      3       0 to 5               none
=======  ======  ===================  ==========================

The memory-2 profiles keep their tables, and one word of each is a stopping set. The checker requires their other words only. A zero-LLR burst that covers word 3 of a rate 5/6 or word 4 of a rate 7/8 memory-2 position therefore leaves those columns uncorrected, wherever the position lies in the chain.

1.9 Alignment Word
------------------

The AW is 0xC273092F25BD6AAA. Bit i of this value is line bit i of the frame, so the word is sent from its least significant bit. Frames under slot 1 carry its complement.

A window that is shifted by d bits from the AW shares 64 - d bits with it, and the other d bits come from the neighbouring data. When the shared bits differ from the AW in more than 8 places and agree with it in more than 8 places, no neighbouring data can bring the window within the hit distance of 8 of either polarity. This can hold for shifts up to 46 at most, because a larger shift leaves fewer than 18 shared bits. The search keeps words with 32 ones that meet the bound for every shift from 1 to 46, and among them minimizes the expected number of false hits at shifts of 47 to 63 with random neighbouring bits. It rejects any word with a run longer than 4 bits, and any word that a run of equal signs on either side of it brings within the hit distance at some shift. It climbs by swapping one 1 with one 0, from 40 random starts. The properties of the chosen word are listed below.

==================================================  ================
Property                                            Value
==================================================  ================
Ones                                                32
Longest run                                         4
Shifts that cannot hit whatever the neighbours      1 to 46
Expected false hits per AW, shifts 47 to 63         2.8e-9
Shifts at which a run of equal signs hits           none
==================================================  ================

The expected figure assumes random neighbouring bits. The bits before the AW are scrambled parity, but the bits after it are scrambled overhead, which repeats from frame to frame while the overhead fields stay the same. A false hit at a shift of 47 or more toward the overhead would therefore recur in every such frame rather than occur at random.
