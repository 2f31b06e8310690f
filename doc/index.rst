=========================
Scawtite-SCLDPC Datasheet
=========================

1 Design
========

Scawtite-SCLDPC is one lane of a soft-decision spatially coupled LDPC forward
error correction subsystem for a long-haul coherent terminal. It carries
245.76 Gb/s of coded bits on one 384 MHz clock, between a coherent DSP's soft
demapper and a 200 Gb/s client mapper. Four lanes carry one 800G wavelength.

The TX path frames 1,024-bit client blocks, encodes them on a coupled chain
with circulant size 160 and coupling memory 2 or 3, and scrambles them onto a
640-bit line word. The receive path aligns 640 soft LLRs a cycle, decodes them
in a window decoder of twelve pipelined check processors and delivers the
client blocks again. Two profile slots hold run-time code profiles of rate 5/6
or 7/8 and of either memory, and the profile and the iteration count can be
changed under traffic without a flush.

The lane is shown below.

.. code-block:: text

   s_axis 1024b --> scw_txfrm (FIFO, framer, gearbox) --> scw_enc
                                                              |
   tx_data 640b <-- scw_txfrm (PRBS31 line stage) <-----------+

   rx_llr 640x6b --> scw_rxalign --> scw_dec: scw_wctl + scw_wmem
                                       12 x scw_proc (scw_perm + scw_cnp)
                                             |
   m_axis 1024b <-- scw_ohp (syndromes, vote, blocks) <--+

   APB4 <--> scw_regs <--> every unit      scw_stat <-- event counters

2 Documents
===========

The datasheet is made of the documents listed below.

=============================  ===============================================
Document                       Contents
=============================  ===============================================
Functional Specification       Code, frame, decoder arithmetic and schedule
Interface Specification        Ports, registers, collisions and resets
Reference Profiles             The four reference profiles and the AW
Protocol Check                 Murphi models of the profile switch
Formal Proofs                  Proved properties of window, slots and blocks
Design Review                  Findings against the plan and their fixes
Synthesis Results              Cell counts and timing estimates per build
Layout Results                 Routed units, corner timing and netlist checks
Verification Summary           Benches, what is run and what is not
Known Issues                   Open faults, missed targets and missing parts
=============================  ===============================================

3 Units
=======

The units are listed below.

=================  ============================================================
Unit               Function
=================  ============================================================
``scw_regs``       APB4 registers, profile slots and lane tables, arm rules
``scw_txfrm``      Client FIFO, frame builder, gearbox, PRBS31 line stage
``scw_enc``        Coupled encoder with bidiagonal parity solve
``scw_rxalign``    Alignment word hunt and lock, rotation, descrambling
``scw_wctl``       Slot timer, window entry rules, tags and descriptors
``scw_wmem``       Posterior conveyor, check-state links, channel LLR store
``scw_perm``       Lane selection and cyclic shifts, forward and back
``scw_cnp``        Offset min-sum check processor
``scw_ohp``        Syndromes, trust, vote and client block assembly
``scw_stat``       Counters with atomic snapshot, iteration histogram
``scw_top``        Flat ports and build options
=================  ============================================================
