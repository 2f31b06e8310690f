# Scawtite-SCLDPC 1.2

One lane of a soft-decision spatially coupled LDPC FEC subsystem in
SystemVerilog: framer, encoder, aligner, a window decoder of twelve pipelined
check processors, deframer, APB4 registers and statistics, with profile and
iteration changes under traffic. It carries 245.76 Gb/s of coded bits on one
384 MHz clock. Release 1.1 added profiles with coupling memory 3 to release
1.0, and release 1.2 adds early stopping with clock-gated check processors.

```
 s_axis 1024b --> scw_txfrm (FIFO, framer, gearbox) --> scw_enc
                                                           |
 tx_data 640b <-- scw_txfrm (PRBS31 line stage) <----------+

 rx_llr 640x6b --> scw_rxalign --> scw_dec: scw_wctl + scw_wmem
                                     12 x scw_proc (scw_perm + scw_cnp,
                                       gated by scw_clkgate)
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
  A slot is protected from writes while either path uses it, or while an
  announced switch to it is armed.
- Encoder with a bidiagonal parity solve closing one position per slot, and
  chain termination by M positions under memory M.
- Line frame of 12 positions with alignment word, announcements, valid map,
  last-frame CRC and PRBS31 scrambling.
- Aligner that hunts at every bit offset, locks after three hits and drops
  after four misses.
- Window decoder: a posterior conveyor of 3 N_PROC + 4 stages and N_PROC
  offset min-sum processors, one position every 6 cycles at any iteration
  count.
- Deframer with syndrome check, trust and marker rules, a three-vote
  announcement arm, and client delivery without TREADY.
- Early stopping (`DEC.EARLY_STOP`): a row block that two consecutive
  processors find satisfied is stopped at the second, which drops its
  write-back and state, and no later processor reads it. Decoded values and
  counters with early stopping off are those of release 1.1.
- Clock gates on every processor pipeline stage, enabled only for row blocks
  that the processor reads or updates, and sign delay lines accessed only for
  them. `CTRL.GATE_OPEN` and the `scan_en` input hold every gate open.
- Counters with atomic snapshot, among them the row-block update count that
  gives the mean iterations per row block, and an optional histogram of the
  first processor that found each row block satisfied.
- Build options: `SCW_Z`, `SCW_N_PROC` (file list defines), `TX_PATH`,
  `HISTOGRAM` (top parameters). The shipped builds are listed in the Makefile.

## Build and test

`.ci/run` installs the Debian packages that the checks use and runs
`make ci`, which runs every check of `make lint test elab coverage formal
mutants` from one list. Every check prints its wall and processor time, and
the run ends with the ten costliest.

| Target | What it runs |
| --- | --- |
| `make ci` | the checks of the six targets below, then the coverage report and the mutant tally |
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make test` | profile checker, C model tests and accuracy run, unit benches, top-level tests at Z = 40 with 12 processors and of the receive-only build, every bound checker compiled in |
| `make elab` | design-rule read of the full and reduced builds (no latch, loop, undriven or multiply driven net) |
| `make coverage` | line and branch coverage of `rtl/` and every cover point, from the runs of `make test` |
| `make formal` | proofs of the window schedule, the conveyor, slot ownership, client block order and the processor gate enables, and simulator runs of the same properties as bound assertions |
| `make formal-full` | the block order proof at Z = 160, bounded at 84 cycles |
| `make mutants` | every row of the mutant table |
| `make model` | Murphi models of the profile switch protocol (installs the Debian package rumur when it is missing) |
| `make tb-test BUILD_NAME=z160p12` | top-level smoke, throughput, latency, switch and processor activity runs at full size, with early stopping off and on |
| `make tb-test BUILD_NAME=z40p3` | top-level tests of the reduced build |
| `make synth` | every unit of the full build and their sum |
| `make synth-units` | every unit of the reduced build, against the unit limit |
| `make pnr` | layout of the reduced build unit by unit, equivalence of each routed netlist, and the checks of the synthesized reduced top |

Parallel jobs follow `nproc` (`JOBS` overrides them). The coverage report is
written to `build/coverage/report.txt`, and its exclusions, each with a
reason, are in `dv/coverage/exclusions.txt`.

## Measured results

Each figure gives the commit it was measured on.

| Figure | Target | Result | Measured by | Commit |
| --- | --- | --- | --- | --- |
| Fixed against floating point at BER 1e-5, early stopping off | at most 0.15 dB | 0.025 and 0.014 dB at rates 5/6 and 7/8 under memory 2, 0.019 and 0.011 dB under memory 3 | `make -C dv/model test` | `2efc567` |
| Fixed with early stopping against floating point without it, at BER 1e-5 | at most 0.15 dB | 0.025 and 0.017 dB at rates 5/6 and 7/8 under memory 2, 0.019 and 0.012 dB under memory 3, at 11.2 to 11.8 mean iterations per row block | `make -C dv/model test` | `2efc567` |
| Throughput at 12 iterations, full build, early stopping off | one position per 6 cycles | 0.9986 positions per 6 cycles at rate 5/6 and 1.0035 at rate 7/8 from delivered blocks (0.9967 from the decoded-bit counter), under each memory | `make tb-test BUILD_NAME=z160p12` | `a4b872e` |
| Throughput at 12 iterations, full build, early stopping on | one position per 6 cycles | 0.9985, 1.0002, 0.9985 and 1.0002 positions per 6 cycles for the reference profiles 0 to 3 | `make tb-test BUILD_NAME=z160p12` | `9d4de30` |
| Throughput across a switch at 6.0 dB, full build | one position per 6 cycles | 1.0000 positions per 6 cycles, memory 2 to 2, 2 to 3 and 3 to 2, with early stopping off and on | `make tb-test BUILD_NAME=z160p12` | `a4b872e`, `9d4de30`, `f353d17` |
| Latency, last LLR in to last payload bit out, full build | at most 360 cycles | 297 cycles in every run, for each rate and memory and across each switch, with early stopping off and on | `make tb-test BUILD_NAME=z160p12` | `a4b872e`, `9d4de30`, `f353d17` |
| Switch at 6.0 dB, full build | error-free, no block lost | no block marked or lost, every block equal to the model, with early stopping off and on, and across a switch armed again to the same slot and frame index with its target AW missed | `make tb-test BUILD_NAME=z160p12` | `a4b872e`, `9d4de30`, `f353d17` |
| Processor activity at 6.0 dB, full build (reported, no target) | | with early stopping on: 0.229 to 0.238 of the gated register clocks, 0.307 to 0.320 of the delay-line accesses, 3.47 to 3.63 mean iterations per row block; off: 0.705, 1.000 and 12 | `make tb-test BUILD_NAME=z160p12` | `9d4de30` |
| Processor activity at BER 1e-5, full build (reported, no target) | | with early stopping on: 0.686 to 0.698 of the gated register clocks, 0.978 to 0.992 of the delay-line accesses, 11.49 to 11.80 mean iterations per row block; off: 0.705, 1.000 and 12 | `make tb-test BUILD_NAME=z160p12` | `9d4de30` |
| Top-level tests with every checker bound | all pass | Z = 40 with 12 processors 190 of 190 and receive-only 4 of 4 (`5fde567`); reduced build 9 of 11 with the other two failing as expected (Known Issues, `f353d17`); full build: the smoke, the six switch runs and the two repeated-switch entries pass (`f353d17`), the other 24 passed at `9d4de30` and were not run again | `make test`, `make tb-test BUILD_NAME=...` | `5fde567`, `f353d17` |
| Line and branch coverage, cover points | 90% of lines and branches, every bin hit | 100.0% of lines, 99.0% of branches, 128 of 128 cover points hit | `make coverage` | `5fde567` |
| Formal proofs | every proof passes | 14 of 14 proof tasks of the window schedule, the conveyor, slot ownership, block order and the processor gate enables, unbounded but for block order without the priming rule (88 cycles), and 4 of 4 simulator runs of their assertions | `make formal` | `5fde567` |
| Mutants | none survives untested | 46 rows: 40 killed, 6 proved equivalent, none survives or is waived | `make mutants` | `5fde567` |
| CI run on two cores | half an hour, at most one hour | 2,571 s, every check passed (274 checks, 5,106 s of processor time), above the aim of half an hour (Known Issues). A run of the same commit on the other six cores shared the machine's memory and disk | `.ci/run` on a clean clone under `taskset -c 0,1` | `5fde567` |
| CI run on six cores | | 925 s, every check passed (274 checks, 5,471 s of processor time), beside the two-core run of the same commit | `.ci/run` on a clean clone under `taskset -c 2-7` | `5fde567` |
| Murphi models of the profile switch | every model and case passes | 2 of 2 models and 13 of 13 counterexample replays | `make model` | `5259efe` |
| Largest unit of the reduced build, and timing | at most 400,000 cells, no negative slack at 384 MHz | 359,906 cells (check processors 1 and 2, with 11 clock gates each), worst slack 0.9 ps (framer, reset input to an output), every unit input timed, with the reduced top synthesized at the highest effort | `make synth-units` | `5259efe` |
| Full build size and timing | `make synth` completes at 384 MHz | 21,543,405 cells as a sum of unit runs, worst slack 1.2 ps (check processor 0), every unit input timed | `make synth` | `5259efe` |
| Layout of the reduced build | every unit closes at WC and BC | in one `make pnr` run all 10 units close: every net routed, no DRC, slew or capacitance violation, no negative setup or hold slack at WC or BC, clock gating checks met, every routed netlist proved equal. Thinnest margin 0.68 ps (BC hold, `scw_enc` output), 2,174 s of wall time with two jobs | `make pnr` | `29a0a01` |
| Synthesized reduced top in the simulator | passes a top-level test, every control output known after reset from X | `regs_basic_z40p3` and `e2e_awgn_z40p3` pass, every control output known for 256 cycles after reset from X (1,445,879 cells with 31 clock gates), in the same run | `make pnr` | `29a0a01` |

The Known Issues document (`doc/known_issues.rst`) lists every missed target,
unproved property and missing part, and each document of the datasheet says
what was run and what was not.

## Layout partition

`make pnr` lays out the reduced build (Z = 40, 3 processors) unit by unit,
because the whole of it is far past one layout run. The units are `scw_regs`,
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
