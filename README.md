# Scawtite-SCLDPC 1.1

One lane of a soft-decision spatially coupled LDPC FEC subsystem in
SystemVerilog: framer, encoder, aligner, a window decoder of twelve pipelined
check processors, deframer, APB4 registers and statistics, with profile and
iteration changes under traffic. It carries 245.76 Gb/s of coded bits on one
384 MHz clock. This is release 1.1, which adds profiles with coupling memory
3 to release 1.0.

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

- Coupled code with circulant size 160 and coupling memory 2 or 3. Two
  run-time profile slots, each loaded by firmware with any legal protograph
  of rate 5/6 or 7/8 and either memory, with legality checks and lane tables
  derived at load. Four reference profiles (both rates at both memories).
- Hitless switches between any two loaded profiles, also between memories.
- Encoder with a bidiagonal parity solve closing one position per slot, four
  accumulator sets, and chain termination by M positions under memory M.
- Line frame of 12 positions with alignment word, announcements, valid map,
  last-frame CRC and PRBS31 scrambling.
- Aligner that hunts at every bit offset, locks after three hits and drops
  after four misses.
- Window decoder: a posterior conveyor of 3 N_PROC + 4 stages and N_PROC
  offset min-sum processors with the fixed update schedule of the
  specification, one position every 6 cycles at any iteration count.
- Deframer with syndrome check, trust and marker rules, a three-vote
  announcement arm, and client delivery without TREADY.
- Profile switch announced in overhead, terminated at a frame boundary and
  committed by the alignment word's polarity. Iteration count and offset
  tagged per position.
- Counters with atomic snapshot and an optional iteration histogram.
- Build options: `SCW_Z`, `SCW_N_PROC` (file list defines), `TX_PATH`,
  `HISTOGRAM` (top parameters). The shipped builds are listed in the Makefile.

## Build and test

`.ci/run` installs the Debian packages that the checks use and runs every
check of `make lint test elab coverage formal mutants` through one target:

```
make ci
```

| Target | What it runs |
| --- | --- |
| `make ci` | the checks of the six targets below from one list that keeps every core busy, then the coverage report and the mutant tally |
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make test` | profile checker, C model tests and accuracy run, unit benches, top-level tests at Z = 40 with 12 processors and of the receive-only build at the same size |
| `make elab` | design-rule read of the full and reduced builds (no latch, loop, undriven or multiply driven net) |
| `make coverage` | line and branch coverage of `rtl/` and every cover point, from the runs of `make test`; fails under 90% of lines or branches, on a bin never hit, or on missing data |
| `make formal` | proofs of the window schedule, the two-processor conveyor reads, taps and rule 5, slot ownership and client block order, and simulator runs of the same properties as bound assertions |
| `make formal-full` | the block order proof at Z = 160, bounded at 84 cycles |
| `make mutants` | every row of the mutant table |
| `make model` | Murphi models of the profile switch protocol (Debian package rumur) |
| `make tb-test BUILD_NAME=z160p12` | top-level smoke, throughput and latency at full size |
| `make synth` | every unit of the full build and their sum |
| `make synth-units` | every unit of the reduced build, against the unit limit |
| `make pnr` | layout of the reduced build unit by unit, equivalence of each routed netlist, and the checks of the synthesized reduced top |

Parallel jobs follow `nproc` (`JOBS` overrides them). Coverage data comes
from the same bench builds as the tests. The coverage report is written to
`build/coverage/report.txt`, and its exclusions, each with a reason, are in
`dv/coverage/exclusions.txt`.

## Measured results

The figures below were measured on the memory-3 RTL, whose units have not
changed since commit `484eb4f` but for commits `a97221e` and `b903289`, which
moved the last-frame positions of the window control, the framer and the
deframer into functions of a package of their own, with the same values. Each row names the target that
measured it, and the commit where it differs from `484eb4f`. The results of release 1.0
are in the documents of the datasheet that give them.

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Fixed against floating point at BER 1e-5, rate 5/6, memory 2 | at most 0.15 dB | 0.025 dB, commit `75ed319` | `make -C dv/model test` |
| Fixed against floating point at BER 1e-5, rate 7/8, memory 2 | at most 0.15 dB | 0.014 dB, commit `75ed319` | `make -C dv/model test` |
| Fixed against floating point at BER 1e-5, rate 5/6, memory 3 | at most 0.15 dB | 0.019 dB, commit `75ed319` | `make -C dv/model test` |
| Fixed against floating point at BER 1e-5, rate 7/8, memory 3 | at most 0.15 dB | 0.011 dB, commit `75ed319` | `make -C dv/model test` |
| Throughput at 12 iterations, full build, rate 5/6 at memory 2 and 3 | one position per 6 cycles | 0.9986 positions per 6 cycles over a window that cuts frames, under each memory | `make tb-test BUILD_NAME=z160p12 TESTS="perf_full perf_full_m3_56"` |
| Throughput at 12 iterations, full build, rate 7/8 at memory 2 and 3 | one position per 6 cycles | 1.0035 positions per 6 cycles from delivered blocks, 0.9967 from the decoded-bit counter, under each memory | `make tb-test BUILD_NAME=z160p12 TESTS="perf_full_78 perf_full_m3_78"` |
| Throughput across a switch at 6.0 dB, full build | one position per 6 cycles | 1.0000 positions per 6 cycles: 278 in 278 slots (memory 2 to 2 and 2 to 3), 374 in 374 (3 to 2) | `make tb-test BUILD_NAME=z160p12 TESTS="perf_switch_full perf_switch_full_m2_m3 perf_switch_full_m3_m2"` |
| Latency, last LLR in to last payload bit out, full build | at most 360 cycles | 297 cycles in every run above, for each rate and memory and across each switch | the same runs |
| Switch at 6.0 dB, full build | error-free, no block lost | no block marked or lost, every block equal to the model, in the three switch runs | the same runs |
| Top-level tests at full size | all pass | 8 of 8 pass, again on commit `52df4d5` with the three switch runs held to the bound of 297 cycles | `make tb-test BUILD_NAME=z160p12` |
| Murphi models of the profile switch | every model and case passes | 2 of 2 models and 10 of 10 counterexample replays pass | `make model` |
| Top-level tests at Z = 40, 12 processors | all pass | 137 entries: 136 pass and `probe_chain_m3_m2_78_low4` failed as then expected, commit `75ed319`; that entry passes on `main` after its error-free check was held to positions decoded at 6 iterations or more, with the other 7 `probe_chain` entries | `make tb-test BUILD_NAME=z40p12` |
| Top-level tests of the receive-only build | all pass | 3 of 3 pass, commit `75ed319` | `make tb-test BUILD_NAME=z40p12_rxonly` |
| Top-level tests of the reduced build | all pass | 4 of 4 pass, commit `75ed319` | `make tb-test BUILD_NAME=z40p3` |
| Line and branch coverage of the RTL, cover points | 90% of lines and branches, every bin hit | 100.0% of lines, 99.0% of branches, 100 of 100 cover points hit, commit `75ed319` | `make coverage` |
| Formal proofs | every proof passes | window schedule with a memory-3 profile and switches between memories (k-induction, depth 44), held profile (k-induction) and slot ownership (PDR), block order at Z = 40 (k-induction), and the conveyor reads, write-back taps, exit and rule 5 with two processors (k-induction, depths 20 and 44), all unbounded; block order without the priming rule proved to 88 cycles from reset; the window, slot and order properties pass as assertions in four top-level tests, commit `75ed319` | `make formal` |
| Mutants | none survives untested | 36 rows: 31 killed, 5 proved equivalent, none survives or is waived, commit `75ed319` | `make mutants` |
| CI run | half an hour on two cores | 5,627 s on a clean clone of commit `6e4df4f` held to two cores while the other six ran synthesis, layout and simulation, every check passed (missed, Known Issues); 4,074 s for commit `75ed319` on eight cores shared with the same work, every check passed | `.ci/run` |
| Largest unit of the reduced build | at most 400,000 cells | 365,178 cells (check processors 1 and 2), commit `6a28d78` | `make synth-units` |
| Reduced build size | none | 1,501,929 cells by the sum of its units, commit `6a28d78` | `make synth-units` |
| Timing of the reduced units at 384 MHz | no negative slack | worst slack 8.5 ps (top level), 86.9 ps without it (check processor 1), by the layout estimate, commit `6a28d78` | `make synth-units` |
| Full build size and timing | `make synth` completes at 384 MHz | 21,871,446 cells as a sum of unit runs, worst slack 12.6 ps (last check processor), commit `ba522c8` | `make synth` |
| Layout of the reduced build | every unit closes at WC and BC | 8 of 10 units close: every net routed, no DRC violation, no slew or capacitance violation, no negative setup or hold slack, every routed netlist proved equal to its RTL. `scw_proc.1` meets setup and hold (46.45 ps WC setup, 2.00 ps BC hold) and is proved equal, but misses the slew limit on five pins; a third attempt has no sign-off figures. `scw_wmem` has no finished layout after four attempts: the fourth left 65 ends missing hold after global routing, by up to 150.78 ps (missed, Known Issues) | `make pnr` on commit `484eb4f`, later attempts by `make pnr-unit-UNIT` |
| Synthesized reduced top in the simulator | passes a top-level test, every control output known after reset from X | 1,462,348 cells; `regs_basic_z40p3` and `e2e_awgn_z40p3` pass, every control output known for 256 cycles after reset from X | `make pnr` on commit `484eb4f` |

The Known Issues document (`doc/known_issues.rst`) lists every missed target,
unproved property and missing part, and each document of the datasheet says
what was run and what was not.

## Layout partition

`make pnr` lays out the reduced build (Z = 40, 3 processors) unit by unit,
because the whole of it is far past one layout run. The units are those of
the reduced build's synthesis partition, less the top level: `scw_regs`,
`scw_rxalign`, `scw_wctl`, `scw_wmem`, `scw_proc` with `PROC_INDEX` 0 and 1
(processors 1 and 2 are alike), `scw_ohp`, `scw_stat`, `scw_txfrm` and
`scw_enc`. The settings and constraints are in `syn/pnr`. The full build is
synthesized unit by unit and summed (`make synth`), because it does not fit in
the memory of one synthesis run.

## Documents and tools

The datasheet starts at `doc/index.rst`. The register header is
`sw/scw_regs.h` and the reference profiles are in `sw/scw_profiles.h`. The
tools that run each step, their versions and their make rules are in `tools/`
(`tools/README.rst`).
