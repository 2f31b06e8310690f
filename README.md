# Scawtite-SCLDPC

One lane of a soft-decision spatially coupled LDPC FEC subsystem in
SystemVerilog: framer, encoder, aligner, a window decoder of twelve pipelined
check processors, deframer, APB4 registers and statistics, with profile and
iteration changes under traffic. It carries 245.76 Gb/s of coded bits on one
384 MHz clock.

```
 s_axis 1024b --> scw_txfrm (FIFO, framer, gearbox) --> scw_enc
                                                           |
 tx_data 640b <-- scw_txfrm (PRBS31 line stage) <----------+

 rx_llr 640x6b --> scw_rxalign --> scw_dec: scw_wctl + scw_wmem
                                     12 x scw_proc (scw_perm + scw_cnp)
                                           |
 m_axis 1024b <-- scw_ohp (syndromes, vote, blocks) <-+

 APB4 <--> scw_regs <--> every unit       scw_stat <-- event counters
```

## Features

- Coupled code with circulant size 160 and coupling memory 2, two run-time
  profiles (rate 5/6 and 7/8) loaded by firmware into two shadowed slots,
  with legality checks and lane tables derived at load.
- Encoder with a bidiagonal parity solve closing one position per slot, and
  chain termination.
- Line frame of 12 positions with alignment word, announcements, valid map,
  last-frame CRC and PRBS31 scrambling.
- Aligner that hunts at every bit offset, locks after three hits and drops
  after four misses.
- Window decoder: a 39-stage posterior conveyor and N_PROC offset min-sum
  processors with the fixed update schedule of the specification, one
  position every 6 cycles at any iteration count.
- Deframer with syndrome check, trust and marker rules, a three-vote
  announcement arm, and client delivery without TREADY.
- Profile switch announced in overhead, terminated at a frame boundary and
  committed by the alignment word's polarity. Iteration count and offset
  tagged per position.
- Counters with atomic snapshot and an optional iteration histogram.
- Build options: `SCW_Z`, `SCW_N_PROC` (file list defines), `TX_PATH`,
  `HISTOGRAM` (top parameters). Shipped builds are listed in the Makefile.

## Build and test

The CI entry point is `.ci/run`. It installs the Debian packages that the
checks use (ccache among them), stops if a tool of the machine image is
missing, and then runs every check of `make lint test elab coverage formal
mutants` through one target:

```
make ci
```

| Target | What it runs |
| --- | --- |
| `make ci` | the checks of all six targets below, from one list that keeps every core busy, then the coverage report and the mutant tally |
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make test` | profile checker, C model tests and accuracy run, unit benches, top-level tests at Z = 40 with 12 processors and of the receive-only build at the same size |
| `make elab` | design-rule read of the full and reduced builds (no latch, loop, undriven or multiply driven net) |
| `make coverage` | line and branch coverage of `rtl/` and every cover point, from the runs of `make test` (which runs again only if a source changed); fails under 90% of lines or branches, on a bin never hit, or on missing data |
| `make formal` | SymbiYosys proofs at small sizes of the window schedule, of slot ownership and of the client block order at the deframer (all unbounded, the order also bounded at 76 cycles without the priming rule), and simulator runs of the same properties as bound assertions in four top-level tests (Formal Proofs document) |
| `make formal-full` | the block order proof of the deframer at Z = 160, bounded at 72 cycles, with its cover task (outside `make ci`, several minutes a task) |
| `make mutants` | every row of the mutant table, as many at once as there are cores |
| `make mutants-refresh` | after an RTL change, follows the mutant rows to their lines and redraws the rows whose line is gone (`dv/mutants/README.rst`) |
| `make model` | Murphi models of the profile switch protocol (needs the Debian package rumur) |
| `make tb-test BUILD_NAME=z160p12` | top-level smoke, throughput and latency at full size |

Every bench is built once, with line, branch and cover-point counting, and
that build serves both `make test` and `make coverage`. Parallel jobs follow
`nproc` (`JOBS` overrides them). `make ci`, `make test` and `make formal` run
their checks from one list, as many at once as there are jobs, and a free
place goes to the first check in the list that can start: the top-level
testbench builds and the proofs first, then lint and elab, each top-level test
alone after its build (the longest watchdog first), the unit benches, and each
mutant row once its bench has passed. Builds and checks without a wall-clock
limit run at a lower priority (`nice -n 5`) than the proofs and tests, which
have one. Every generated C++ file is compiled on its own and goes through
ccache in `build/ccache`, so that a mutant copy compiles only the files that
its fault changed. The coverage report is written to
`build/coverage/report.txt` and the exclusions, each with its reason, are
listed in `dv/coverage/exclusions.txt`.

On the final tree, `bash .ci/run` on a clean clone (`CI=true`, an empty
`HOME`, an empty compiler cache) on the eight-core machine, shared with test
and synthesis runs for its first half, ran every check in about 28 minutes.
Every check passed but the coverage report, which found one cover point of
`zero_burst_pos0` unhit: two tests that ended together had written the same
`coverage.dat`, and one run's data was lost. Each test now writes its own
coverage file. On that change `make coverage` ran every test again and passed
(100.0% of lines, 99.0% of branches, 74 of 74 cover points), but the whole CI
run was not repeated. The two-core figures below are from the tree
before the random tests were added.

The CI time was measured on the earlier tree with `bash .ci/run` (`CI=true`,
an empty `HOME` and an empty compiler cache) on two clean clones at once, on
an eight-core machine shared with other work, the two runs side by side for
the first 31 minutes. Held to two cores by
`taskset`, as on the CI machine, the run took 3,675 s (6,866 s of
processor time) and passed. Held to the other six cores, it took 1,832 s
(7,213 s of processor time) and passed. The aim is half an hour (1,800 s) on
two cores, and it is missed (Known Issues). Most of the time is processor
time: the two top-level testbench builds, the top-level tests, the proofs
and the 30 mutant rows.

The tools that run each step are named in `tools/README.rst`. The register
header is `sw/scw_regs.h` and the reference profiles are in
`sw/scw_profiles.h`. The datasheet starts at `doc/index.rst`.

## Layout partition

`make pnr` lays out the reduced build (Z = 40, 3 processors) unit by unit,
because the whole of it is far past one layout run. The units are those of
the reduced build's synthesis partition, less the top level: `scw_regs`,
`scw_rxalign`, `scw_wctl`, `scw_wmem`, `scw_proc` with `PROC_INDEX` 0 and 1
(processors 1 and 2 are alike), `scw_ohp`, `scw_stat`, `scw_txfrm` and
`scw_enc`. Settings and constraints are in `syn/pnr`, the tool rules in
`tools/pnr.mk`, and the results in the Layout Results document
(`doc/layout.rst`).

## Measured results

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Fixed against floating point at BER 1e-5, rate 5/6 | at most 0.15 dB | 0.025 dB | `make -C dv/model test` |
| Fixed against floating point at BER 1e-5, rate 7/8 | at most 0.15 dB | 0.014 dB | `make -C dv/model test` |
| Throughput at 12 iterations, rate 5/6, full build | one position per 6 cycles | 0.9986 positions per 6 cycles over a window that cuts frames | `make tb-test BUILD_NAME=z160p12 TESTS=perf_full` |
| Latency, last LLR in to last payload bit out, full build | at most 360 cycles | 279 cycles | `make tb-test BUILD_NAME=z160p12 TESTS=perf_full` |
| Throughput at 12 iterations, rate 7/8, full build | one position per 6 cycles | 1.0003 positions per 6 cycles from delivered blocks, 0.9967 from the decoded-bit counter | `make tb-test BUILD_NAME=z160p12 TESTS=perf_full_78` |
| Latency, rate 7/8, full build | at most 360 cycles | 279 cycles | `make tb-test BUILD_NAME=z160p12 TESTS=perf_full_78` |
| Throughput across a profile switch at 6.0 dB, full build | one position per 6 cycles | 1.0000 positions per 6 cycles (290 positions in 290 slots) | `make tb-test BUILD_NAME=z160p12 TESTS=perf_switch_full` |
| Latency across a profile switch, full build | at most 360 cycles | 279 cycles | `make tb-test BUILD_NAME=z160p12 TESTS=perf_switch_full` |
| Profile switch at 6.0 dB, full build | error-free, no block lost | no block marked or lost, every block equal to the model | `make tb-test BUILD_NAME=z160p12 TESTS=perf_switch_full` |
| Top-level tests at Z = 40, 12 processors | all pass | 56 of 56 pass | `make tb-test BUILD_NAME=z40p12`, run in `.ci/run` |
| Top-level tests of the receive-only build | all pass | 2 of 2 pass | `make tb-test BUILD_NAME=z40p12_rxonly`, run in `.ci/run` |
| Top-level tests of the reduced build | all pass | 2 of 2 pass | `make tb-test BUILD_NAME=z40p3` |
| Line and branch coverage of the RTL, cover points | 90% of lines and branches, every bin hit | 100.0% of lines, 99.0% of branches, 74 of 74 cover points hit | `make coverage`, run in `.ci/run` |
| Formal proofs | every proof passes | window schedule proved by k-induction, slot ownership by PDR, the held profile and the client block order at the deframer by k-induction, all unbounded; the block order without the priming rule proved to 76 cycles from reset | `make formal` |
| Mutants | none survives untested | 30 rows: 25 killed, 5 proved equivalent (M9, M12, M18, M30, M36) on the final RTL, none survives or is waived | `make mutants`, run in `.ci/run` |
| Reduced build size | at most 1.2 million cells | 1,419,060 cells by the sum of its units (missed) | `make synth-units`, with `scw_regs`, `scw_wctl`, `scw_wmem`, `scw_ohp`, `scw_txfrm` and `scw_enc` from `make synth-part-reduced-UNIT` on the final RTL |
| Largest unit of the reduced build | at most 400,000 cells | 355,737 cells (check processors 1 and 2) | `make synth-units` |
| Timing of the reduced units at 384 MHz | no negative slack | worst slack 3.6 ps (check processor 0), by the layout estimate | `make synth-units` |
| Full build size and timing | `make synth` completes at 384 MHz | 21,376,700 cells as a sum of unit runs, worst slack 3.5 ps | `make synth`, with `scw_top`, `scw_regs`, `scw_wctl`, `scw_ohp`, `scw_enc`, `scw_txfrm` and the window memory segments from `make synth-part-full-UNIT` on the final RTL |
| Layout of the reduced build | every unit closes at WC and BC | 10 of 10 units close, each in its own `make pnr-unit-UNIT` run. `scw_wctl` closes with 7.37 ps of BC hold slack and `scw_proc.1` with 37.99 ps of WC setup slack, both on commit `93318bc`, and `scw_wmem` on commit `a193efe` with 5.93 ps of BC hold slack and 78 hold cells above their output slew limit. One `make pnr` from start to end was not run (Known Issues) | `make pnr-unit-UNIT` |
| Synthesized reduced top in the simulator | passes a top-level test, every control output known after reset from X | 1,392,858 cells, `regs_basic_z40p3` and `e2e_awgn_z40p3` pass, control outputs known for 256 cycles after reset | `make pnr-netlist-synth`, `make pnr-netlist-test`, `make pnr-netlist-reset` |

The four full-size tests (`z160p12`) were not run on the final RTL. Their
figures come from the tree before the memories deeper than 64 words were built
of 64-word macros, and `smoke_full` and `perf_full` were run again on that
change (commit `a193efe`) with the same figures. The later RTL changes (reads
of the encoder and the gearbox kept within their tables, and `ERR.LOCK_LOSS`
taken from the aligner's event) do not change a cycle of the traffic, but
that was not measured at full size. The two tests of the reduced build and the
synthesized reduced top were run on the final RTL.

The full build does not fit in the memory of one synthesis run, so `make
synth` synthesizes each distinct unit alone and reports the lane as the sum of
those unit runs, with each unit counted as often as it is instantiated. The
figures are in the Synthesis Results document.

The Known Issues document (`doc/known_issues.rst`) lists every missed target,
failing test and missing part.
