============
Known Issues
============

1 Open and Accepted Items
=========================

Every missed target, failing test, unproved property and missing part of
release 1.0 is listed below, each with its reason. An accepted item stays as
it is by design. An open item is still to be closed.

.. list-table::
   :header-rows: 1
   :widths: 5 12 38 45

   * - No.
     - Status
     - Item
     - Reason
   * - 1
     - Accepted
     - The window keeps its posteriors, its entry delay and the row part of
       the check states in registers, not in SRAM macros.
     - Each posterior stream and the entry delay move many words a cycle
       through one port, and every lane reads the row part whole in every
       cycle (Functional Specification, sections 6.1 and 6.2).
   * - 2
     - Accepted
     - A TX reset that cancels a switch can leave an arm at the receiving end
       (protocol check C3), and a second TX reset can mark termination zeros
       on a frame sent before it (C4).
     - C3 costs up to three frames only when an AW is also missed. C4 decodes
       one frame in a wrong context, which the syndrome check marks.
   * - 3
     - Accepted
     - A false AW hit is possible in the windows at shifts -63 to -47 and 495
       to 639, which hold 47 or more bits that the client steers
       (``align_hits`` cases of ``make -C dv/model test``, expected to fail).
     - No frame change within the requirements removes them: the rate 5/6
       frame has no spare overhead bit, and PRBS31 must restart each frame.
       Positions decoded at a false offset fail their syndromes and their
       blocks leave marked.
   * - 4
     - Open
     - ``.ci/run`` misses the half-hour aim on two cores: 4,090 s against
       1,800 s, on a clean clone of commit ``70964f3`` held to two cores of a
       machine that was running layout and synthesis at the same time.
     - The time is processor time of the two testbench builds, 58 top-level
       tests, the proofs and the 30 mutant rows. No check is dropped or
       shortened to save time, and the run stays well inside CI's limit of
       two hours.
   * - 5
     - Open
     - The block order at the deframer is proved without bound only at
       Z = 40 and with the priming rule taken as given. At Z = 160, where
       several blocks end in one position, it is proved to 72 cycles from
       reset (``make formal-full``), and without the priming rule to 76
       cycles (``make formal``).
     - The induction at Z = 160 was not decided (Formal Proofs, section 5).
       Every block of every top-level test is checked for order by
       assertion.
   * - 6
     - Open
     - The window schedule is proved with one processor only.
     - One processor gives two conveyor segments and one hand-over between
       them. Builds with more processors are checked by the simulation runs
       of the same properties in ``make formal``.
   * - 7
     - Open
     - The window memory's share of the time a slot stays in receive use
       after its last exit word is checked by assertion, not proved.
     - Only the deframer's share is proved (``block_slot_time``). The
       assertion ``block_slot_in_use`` checks every block in simulation.
   * - 8
     - Open
     - Profiles with coupling memory 3 and the other later work of the
       requirements are not built.
     - They are features after release 1.0, to be added one at a time.
   * - 9
     - Open
     - The layout sign-off has no fan-out limit, one extraction for both
       corners and one timing view of the macros.
     - Neither the ASAP7 libraries nor the constraints set a fan-out limit,
       and the platform gives one set of RC rules and one macro view (Layout
       Results, section 8).
