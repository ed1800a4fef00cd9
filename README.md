# Tiburon-MIMO

Tiburon-MIMO is a soft-output, near-maximum-likelihood MIMO detector for a
5G NR handset modem. It takes channel estimates and received resource
elements (REs) on a 256-bit AXI4-Stream, searches each RE with a list
version of the modified Dijkstra search, and returns 8-bit max-log LLRs on a
second 256-bit AXI4-Stream. Firmware drives it with one descriptor per
carrier per OFDM symbol over APB4. Everything runs on one 368.64 MHz clock.

```
 APB4 ──> tbr_cmd ── descriptor queues, abort epochs ───────────────────────┐
            ^ counters, irq                                                  v
 AXI4-S ─> tbr_ing ─> tbr_irc ─> tbr_qr ─> tbr_rot ─> tbr_disp ─> tbr_srch x E ─> tbr_llr ─> tbr_egr ─> AXI4-S
 (H, cov, REs)          │  REs ─────────────^            │   (tbr_list inside)       ^      (LLRs)
                        │                                 └── erased REs ────────────┘
```

| Unit | Job |
|---|---|
| tbr_cmd | APB4 registers, descriptor checks, 8-entry queue per carrier, counters, interrupt, abort |
| tbr_ing | Input parsing against the descriptor, framing errors, erasure, block exponent, saturation flags |
| tbr_irc | Block-floating factor of the noise covariance and whitening of H and y (irc=1) |
| tbr_qr | Sorted MMSE QR of [H; sigma I] on a pipelined CORDIC Givens array, one group per 8 cycles |
| tbr_rot | y-hat = G y with 8 complex MACs a cycle, double-buffered group store |
| tbr_disp | Per-carrier RE queues, deterministic expansion pool, engine loading, reorder slots |
| tbr_srch | Search engine: 4 threads, one tree expansion a cycle, pre-decision, greedy completion |
| tbr_list | Sorted lists A, B, E and the leaf list with bitonic merges |
| tbr_llr | Exact ML rescoring and max-log LLRs, clipping, shift, attenuation, erasure |
| tbr_egr | 128-entry reorder buffer per carrier, output packing under backpressure |

## Features

- 1 to 4 layers over 2 to 4 receive antennas, QPSK to 1024-QAM (TS 38.211 Gray mapping), two carriers
- Descriptor checks with reject codes, an 8-entry queue per carrier, and headers matched to descriptors by symbol
- Framing errors handled without a hang: short symbols closed out with erased REs, excess beats dropped, and a header beat always starting a new packet
- Noise whitening from a per-group covariance (irc=1) with a block-floating scale and a loading floor, for interferers up to 40 dB above the noise
- Sorted MMSE QR with a sigma squared floor, and rank flags that judge each diagonal against the noise and the column's own energy
- Deterministic expansion pool, so every cap and LLR depends on the carrier's own data only
- LLRs in subcarrier order per carrier, tagged with carrier, symbol and subcarrier, under any output backpressure
- Per-carrier abort that leaves the other carrier bit-identical
- Sticky saturating counters and a level interrupt

| | large (`rtl/tbr_large.f`) | small (`rtl/tbr_small.f`) |
|---|---|---|
| Engines (4 threads each) | 16 | 4 |
| Layers, receive antennas | 1 to 4, 2 to 4 | 1 to 2, 2 to 4 |
| QAM | QPSK to 1024-QAM | QPSK to 256-QAM |
| Carriers | 2 | 1 |
| Lists A, B, E, leaves | 10, 10, 4, 16 | 6, 6, 4, 8 |

## Layout

| Folder | Content |
|---|---|
| `rtl/` | SystemVerilog RTL, one module per file, file lists `tbr_large.f` and `tbr_small.f`. `rtl/gen/` holds the generator of the one generated constant table |
| `include/tbr_regs.h` | Register header for software |
| `doc/` | `interface.rst` (ports, registers, streams), `design.rst` with one note per unit, `design_review.rst`, `testplan.rst`, `verification.rst`, `implementation.rst` |
| `dv/model/` | Bit-accurate C reference model with its DPI entry points |
| `dv/tb/` | Top-level testbench, tests and stimulus generator |
| `dv/qr/`, `dv/irc/`, `dv/srch/`, `dv/llr/` | Unit testbenches |
| `dv/accuracy/` | Floating-point references, accuracy runs and the py3gpp check |
| `dv/formal/`, `dv/coverage/`, `dv/mutants/` | Proofs, coverage, mutant table and scripts |
| `dv/tests/cases/` | Test list and known issues |
| `syn/` | OpenROAD flow configuration, constraints and timing scripts |

## Running

The test command is `make ci`. It runs `make lint`, `make elab`,
`make formal`, `make test`, `make coverage` and `make mutants` side by side,
each into its own log in `build/ci`, prints the logs and ends with the line
`N passed, N failed`. `.ci/run` installs what is missing (gcc, make, ccache,
pip, py3gpp and NumPy) and then runs it. Verilator 5.052, slang, Yosys with
read_slang, Verible and SymbiYosys must be on PATH. py3gpp 0.6.0 and NumPy
come from PyPI.

`JOBS` defaults to the number of cores, capped at one job per 3 GB of
memory. The top-level testbench is built with coverage, so `make test` leaves
the data that `make coverage` reports. `COVERAGE=0` gives a plain build for
quicker iteration. ccache keeps object files in `build/ccache`, which makes
the mutant builds and repeated runs cheap.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | Unit benches, model self-tests, the py3gpp check, the SVA twins of the proofs and the top-level tests of both builds |
| `make elab` | Yosys reads both builds and fails on a latch, undriven or multiply driven net, or a loop inside a module |
| `make test-long` | Longer random and stress runs |
| `make accuracy` | Accuracy targets on the C model |
| `make formal` | SymbiYosys proofs |
| `make coverage` | Line, branch and cover-point coverage of the top-level tests and the QR, engine and LLR benches |
| `make mutants` | Every row of `dv/mutants/mutants.tsv` applied to a copy of the tree and run against its test |
| `make synth-engine` | One engine synthesized and timed before placement |
| `make synth-unit UNIT=...`, `make pnr UNIT=...`, `make gate-check UNIT=...` | Stock OpenROAD flow per unit, see `doc/implementation.rst` |

## Measured results

Figures measured in this repository, each with the make target that ran it.
Targets are the specification's.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Input rate, large build, both carriers, group 4, pure noise | 0.5 RE/cycle, no backpressure | 0.501 RE/cycle, TREADY never low | `make test` (`perf`, large) |
| Latency from last input beat to LLRs, large build | 1,024 cycles | worst 586, mean 565 | `make test` (`perf`, large) |
| Same after an easy stretch followed by noise | 1,024 cycles | worst 668 | `make test` (`easy_noise`) |
| Input rate and latency, small build | 0.25 RE/cycle | 0.251 RE/cycle, worst 361 cycles | `make test` (`perf`, small) |
| Head-of-line drain after a long sink stall | | 1.00 RE/cycle | `make test` (`hol_drain`) |
| 4x4 16-QAM vector error rate at 1e-2 vs exhaustive ML | within 0.3 dB | 0.30 dB (ML 15.42 dB, model 15.72 dB, seed 1, 60,000 vectors a point) | `make accuracy` |
| 4x4 64-QAM at 24 dB, LLR signs agreeing with unbounded max-log where above 1.0 | at least 99% | 99.83% | `make accuracy` |
| tbr_qr latency and rate | 320 cycles, 1 group per 8 cycles | 305 cycles, 8 cycles | `make test-qr` |
| Engine, one expansion a cycle while work is pending | 1 | 2,254 of 2,254 cycles | `make test-srch` |
| Engine worst slack before placement, slow corner, 2.713 ns | 0 ps or more | +0.68 ns | `make synth-engine` |
| Engine worst slack after placement, slow corner | 0 ps or more | -0.11 ns, 198 endpoints | `make place-engine` (its synthesis and placement steps, run one at a time) |
| Proofs | | 13 pass, 12 unbounded, 1 bounded at 40 cycles | `make formal` |
| Line and branch coverage, cover points | 90%, every point | 99.8% lines, 99.1% branches, 69 of 69 points | `make coverage` |
| Mutants | every one killed or proved equivalent, at most 2 waived | 22 killed, 5 proved equivalent, 1 waived, 2 survive | `make mutants` |
| `make ci` on 2 cores and on 8 cores | 120 minutes on 2 cores | not measured, both runs still queued (stages timed apart: about 110 CPU minutes) | `make ci` |

Per-unit synthesis of the large build (`make synth-unit`) passes for tbr_cmd
(+244 ps), tbr_ing (+26 ps) and tbr_srch (+218 ps, on an earlier revision of
the engine) at the slow corner. The other units were not synthesized.
`doc/implementation.rst` has the details.

## Known issues

- The 16-QAM accuracy gap sits at the 0.3 dB limit: 0.30 dB at the default seed, 0.31 and 0.32 dB at seeds 2 and 3. About half of the excess comes from layers erased by the rank flag (r/sigma below 2).
- The rank flag is a threshold on r/sigma of the augmented QR, which stays at sqrt(1 + |a|^2) for a spanned column, so rank-2 channels with large combining weights are not flagged.
- The placed engine misses 368.64 MHz by 0.11 ns (second attempt, best figure), on the first list-merge levels and the leaf merge in stage 1.
- Whole-design synthesis (`make synth`) does not finish here, because each of the 16 engine instances is synthesized separately (about 190,000 cells each). Per-unit synthesis ran for tbr_cmd, tbr_ing and tbr_srch only.
- `make pnr UNIT=tbr_cmd` (small build) routes with no DRC violation and meets setup, but misses hold at the fast corner by 31 ps on outputs driven straight from flops, because the constraint's 100 ps virtual-clock latency exceeds tbr_cmd's own clock tree. `make pnr UNIT=tbr_egr` did not finish.
- `make ci` has not been timed end to end on 2 or 8 cores. Its stages, timed one at a time, take about 110 CPU minutes, half of them in `make mutants`. Lint, test and elab alone take about 40 CPU minutes against the 10-minute aim.
- Two mutants survive `test-qr` and need a bench check: M11 (tbr_qr_step bank reset value) and M25 (tbr_qr_scale generator enable), so `make mutants` fails.
- The large build's engine result buffer has 2 entries, so a thread waits a pass when three threads stop together.
- tbr_irc registers its whole working context in each of its 92 factor stages, which makes `make elab` slow, and its latency is about 100 cycles against a 96-cycle budget. Interferers 20 dB or more above the noise are only partly whitened, because the normalized covariance keeps 14 fraction bits.
- tbr_ing has a combinational path from `i_s_tdata` to `o_desc_pop` with 26 ps of slack before placement.
- The tbr_ing progress proof is bounded (40 cycles, num_re of 1). tbr_srch, tbr_list, tbr_irc, tbr_qr and tbr_rot have no proofs, and tbr_disp and tbr_egr are not proved together.
- Counter saturation at 0xFFFF_FFFF is not simulated.
- The unit benches `test-qr`, `test-srch` and `test-llr` take 1 to 3 minutes each against a one-minute guide, mostly in Verilator compilation.

py3gpp 0.6.0 has no 1024-QAM and its soft demodulator covers only QPSK and
16-QAM, so the single-layer LLR check uses py3gpp's constellation points with
an exact max-log demapper from 64-QAM up, and the TS 38.211 formula for the
1024-QAM bit map.
