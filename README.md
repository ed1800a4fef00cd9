# Tiburon-MIMO

Tiburon-MIMO is a soft-output, near-maximum-likelihood MIMO detector for a
5G NR handset modem. It takes channel estimates and received resource
elements (REs) on a 256-bit AXI4-Stream, searches each RE with a list
version of the modified Dijkstra search, and returns 8-bit max-log LLRs on a
second 256-bit AXI4-Stream. Firmware drives it with one descriptor per
carrier per OFDM symbol over APB4. Everything runs on one 368.64 MHz clock.

```
 APB4 ──> tbr_cmd ── descriptor queues, abort, drop flags ───────────────────┐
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
- Per-carrier abort that leaves the other carrier bit-identical, as often as firmware writes `ABORT`, each write completing in its first access cycle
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
| `doc/` | `interface.rst` (ports, registers, streams), `design.rst` (units and records) with the unit notes `frontend.rst`, `whitening.rst`, `qr.rst`, `dispatch.rst`, `search.rst` and `llr.rst`, then `design_review.rst`, `testplan.rst`, `verification.rst` and `implementation.rst` |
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
`N passed, N failed`. `.ci/run` installs what is missing (gcc, make, ccache
and pip from the distribution, py3gpp 0.6.0 and NumPy from PyPI) and then
runs it. Verilator 5.052, slang, Yosys with read_slang, Verible, SymbiYosys
and the solvers Yices, Bitwuzla and Boolector must be on PATH.

`JOBS` defaults to the number of cores, capped at one job per 3 GB of
memory. The top-level testbench is built with coverage, so `make test` leaves
the data that `make coverage` reports. `COVERAGE=0` gives a plain build for
quicker iteration. ccache keeps object files in `build/ccache`, which makes
the mutant builds and repeated runs cheap.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, and every RTL file as `verible-verilog-format` writes it |
| `make test` | Unit benches, model self-tests, the py3gpp check, the SVA twins of the proofs and the top-level tests of both builds |
| `make elab` | Yosys reads both builds and fails on a latch, undriven or multiply driven net, or a loop inside a module |
| `make test-long` | Full-symbol line-rate, SNR sweep, robustness and long random runs |
| `make accuracy` | Accuracy targets on the C model |
| `make formal` | SymbiYosys proofs |
| `make coverage` | Line, branch and cover-point coverage of the top-level tests and the QR, engine and LLR benches |
| `make mutants` | Every row of `dv/mutants/mutants.tsv` applied to a copy of the tree and run against its test |
| `make synth-engine`, `make place-engine` | One engine synthesized and timed, before and after placement |
| `make synth` | The whole large build synthesized unit by unit, linked and timed at both corners (`make synth-abstract` and `make synth-link` run its steps alone) |
| `make synth-unit UNIT=...` | One unit of the large build synthesized and timed |
| `make pnr` | Every unit of the small build, whole or by its parts, through detailed routing (`UNIT=...` for one unit or part, `make pnr-parts UNIT=...` for the parts of one unit) |
| `make pnr-shell UNIT=...` | One unit's shell laid out with its parts as hard blocks |
| `make gate-check UNIT=...`, `make gate-smoke UNIT=...` | One unit's small-build netlist from X through reset, or in place of its RTL in the top-level `smoke` test (`PART=...` for a part of tbr_irc or tbr_qr) |

`doc/implementation.rst` describes the flow targets and their results.

## Results

Release 1.0 is commit 6c7f503. Since then two faults of its RTL have been
mended (an RE of an aborted job could leave after eight aborts, now made
stale at the abort itself with no wait on the APB port, and a whitened
sample that clipped left its RE unsaturated), the timing period is
2,712 ps, layouts are timed with their extracted parasitics, and unit port
budgets add up to one period (`doc/design_review.rst`, Faults found in the
released design). Rows marked "release" were measured on release 1.0 and
have not been run again on this RTL. Each figure names the make target that
measured it. Targets were set before the measurements and are not changed
from results.

Every feature listed above is in RTL and tested at the top level against the
C model, in each build within its sizes (the small build has one carrier and
no 1024-QAM), with no known data corruption or hang. The physical sign-off
of this RTL is not complete, as the known issues say.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Input rate, large build, both carriers, group 4, pure noise | 0.5 RE/cycle, no backpressure | 0.501 RE/cycle, TREADY never low | `make test` (`perf`, large) |
| Latency from last input beat to LLRs, large build | 1,024 cycles | worst 564, mean 543 | `make test` (`perf`, large) |
| Same, one full symbol of 3,276 REs per carrier, irc=1 | 1,024 cycles, no backpressure | worst 578, mean 565, TREADY never low | `make test` (`perf_full +SYMBOLS=1 +IRC=1`, large) |
| Same, 4 full symbols per carrier, irc=0 and irc=1 (release) | 1,024 cycles, no backpressure | worst 574 and 584, mean 555 and 565, TREADY never low | `make test-long` (`perf_full`, large) |
| Same, SNR stepping from -5 to 40 dB over ten full symbols (release) | 1,024 cycles, no backpressure | worst 586, mean 553, TREADY never low | `make test-long` (`snr_sweep`, large) |
| Same after an easy stretch followed by noise, both carriers (release) | 1,024 cycles | worst 647, TREADY never low | `make test-long` (`easy_noise_full`) |
| Engine slots lost while REs waited, and result-buffer waits, 4 full symbols, irc=0 (release) | | 1,520 slots and 187 waits in 26,208 REs | `make test-long` (`perf_full`, large) |
| Input rate and latency, small build | 0.25 RE/cycle | 0.251 RE/cycle, worst 339 cycles (one full symbol at irc=1: worst 351) | `make test` (`perf`, small, and `perf_full +SYMBOLS=1 +IRC=1`, small) |
| Same, 4 full symbols, irc=0 and irc=1 (release) | 1,024 cycles, no backpressure | worst 343 and 351 cycles, TREADY never low | `make test-long` (`perf_full`, small) |
| Robustness mix on full symbols, other carrier against a clean run of its own input (release) | bit-identical, counters equal to the model's | both hold | `make test-long` (`robust_full`) |
| Input stall after a truncated symbol of 1,638 missing REs (release) | the interface specification's bound, 2,226 cycles here | 1,697 cycles | `make test-long` (`robust_full`) |
| Head-of-line drain after a long sink stall | | 1.00 RE/cycle | `make test` (`hol_drain`) |
| Longest wait of an `ABORT` write: 7, 8, 9 and 16 back to back while the aborted job's REs are in the front end, the eighth while the other carrier pushes and sends a packet, random bursts under traffic, and writes whose REs wait behind the other carrier's while the sink stops | 0 cycles (first access cycle) | 0 cycles in every test, and every other APB access but a strobed `PUSH` checked the same way in every test | `make test` (`abort_repeat`, `abort_other_push`, `abort_behind_other`, `abort_storm`), `make test-long` (`abort_storm` long rows) |
| 4x4 16-QAM vector error rate at 1e-2 vs exhaustive ML, seeds 1, 2, 3 (release) | within 0.3 dB | 0.18, 0.19, 0.17 dB (60,000 vectors a point) | `make accuracy` |
| Whitening, 2 layers of 16-QAM with one interferer at 0 to 40 dB above the noise, irc=1 vs float ML on the whitened signal (release) | within 0.3 dB | 0.00 to 0.03 dB (40,000 vectors a point) | `make accuracy` |
| 4x4 64-QAM at 24 dB, LLR signs agreeing with unbounded max-log where above 1.0 (release) | at least 99% | 99.83% | `make accuracy` |
| Rank flags on i.i.d. 4x4 channels at 10, 20, 30 dB, and on rank-2 groups at 4 layers (release) | | 0.050%, 0.025%, 0 of groups; rank-2 75.7%, 90.5%, 96.9% | `make test-qr QR_SEEDS=1 QR_ARGS=+rate_groups=8000` |
| tbr_qr latency and rate (release) | 320 cycles, 1 group per 8 cycles | 309 cycles, 8 cycles | `make test-qr` |
| tbr_irc latency and rate, whitened H and y against float whitening | 96 cycles, 1 group per 8 cycles | 77 cycles, 0.501 RE/cycle, error at most 0.49 of the stated bound | `make test-irc` |
| tbr_qr size and slack, slow and fast corners, shares of this RTL | at most 1.8 million cells, 0 ps or more | 1,466,642 cells, +977 and +1,186 ps, on commit 85acef1 | `make synth` (`synth-abstract UNIT=tbr_qr`) |
| Engine worst slack before placement, slow corner, 2,712 ps | 0 ps or more | +0.78 ns, no failing endpoint, on commit fd4aadb | `make synth-engine` |
| Engine worst slack after placement, slow corner, 2,712 ps | 0 ps or more | +0.0005 ns, no failing endpoint, on commit fd4aadb | `make place-engine` |
| Layout, small build, every unit whole or by its parts, timed with the extracted parasitics read back, unit ports on shares that add up to one period | every net routed, no DRC, no negative setup or hold at either corner | all 18 run on this RTL and pass, and the tbr_llr shell with its blocks passes. Smallest setup slack at WC: `tbr_qr_pivot` +38 ps, `tbr_irc_scale_entry` +46 ps, `tbr_srch_expand` +49 ps; smallest hold slack +14.2 ps (`tbr_list`, BC). The shells of tbr_rot and tbr_srch have never been laid out (see the known issues) | `make pnr UNIT=<unit>`, each on its own, and `make pnr-shell UNIT=tbr_llr` |
| Abort and drop-flag paths across units, small build, with routed models of tbr_cmd, tbr_egr, tbr_ing and tbr_disp and synthesized ones of the engines, tbr_rot and tbr_llr | 0 ps or more on every link, each unit within its own shares | every link and unit passes at both corners on commit 85acef1, smallest +841 ps at WC (engine load ready to tbr_disp), tbr_cmd to tbr_egr +1,215 ps | `make pnr-link` |
| Gate level, small build: each unit's netlist, tbr_irc and tbr_qr by parts, from X through reset, and in place of its RTL in the top-level `smoke`, `abort` and `abort_repeat` tests (tbr_irc netlists in `smoke` and `irc_interferer`) | every control output known after reset, tests pass | tbr_cmd, tbr_ing, tbr_disp, tbr_srch, tbr_llr and tbr_egr of commit 85acef1 pass, and each fails without reset. tbr_rot and the netlists of tbr_irc and tbr_qr passed on earlier RTL (7b76ece and release), and those that carry the job sideband have not run since it lost its abort epoch | `make gate-check`, `make gate-smoke` |
| Linked large build, worst setup slack at the slow and fast corners, every link timed, shares of this RTL | 0 ps or more | +437 and +979 ps on commit 85acef1, the smallest link (engine load ready into the tbr_disp pool) | `make synth` |
| Wall time of the whole-design synthesis and linked timing | well under two hours | 48 minutes, unpinned beside two layouts and other builds, CPU not measured (release: 41 minutes, 5,589 CPU seconds on four cores) | `make synth` |
| Proofs | | 31 pass, in `.ci/run` on commit 0d718d0: 21 unbounded by induction, 3 list merge proofs from any sorted state (run as BMC of one pass, argued unbounded in `doc/verification.rst`), 5 bounded (engine at depths 20 and 16, tbr_disp with tbr_egr 16 and 12, tbr_ing 40), 2 covers | `make formal` |
| Line and branch coverage, cover points | 90%, every point | 98.7% lines (3,210 of 3,253), 96.9% branches (885 of 913), 71 of 71 points, in `.ci/run` on commit 0d718d0 | `make coverage` |
| Mutants (deliberate test bugs, each applied to a copy) | every one killed or proved equivalent, at most 2 waived | 23 killed, 5 proved equivalent, 2 waived (M01, M11), none survive, in `.ci/run` on commit 0d718d0 | `make mutants` |
| `.ci/run` on a clean clone of commit 0d718d0, 2 cores (`taskset -c 0,1`, `JOBS=2`), empty `HOME`, nothing else running | 120 minutes, aim 30 on 2 cores | 35.7 minutes and 4,283 CPU seconds, 124 passed, 0 failed, the 5 known issues failing as listed (release 1.0: 39.3 minutes and 4,668 CPU seconds). Later commits change documents and comments only | `.ci/run` |

`doc/implementation.rst` gives the synthesis, layout and gate-level results
per unit and part, and `doc/verification.rst` the CI time per stage.

## Known issues

- tbr_srch, tbr_rot, tbr_qr and tbr_irc are laid out by their parts, and the logic in each unit's own modules is not routed: the four-stage expansion loop and thread control of tbr_srch (placed as a whole engine, where timing repair stops with 0.5 ps to spare), the issue logic, group store, wait buffer and rounding of tbr_rot, the renormalization and side values of `tbr_qr_step` and the CORDIC stages and pivots other than the laid-out ones in tbr_qr, and the glue of tbr_irc's factor and whitening modules with the rows, buffer and lane halves other than the laid-out ones. These paths are timed by `make synth`, before placement (worst register-to-register slack of each unit at the slow corner in `doc/implementation.rst`, Synthesis). `make pnr-shell`, which lays out a unit's shell with its parts as hard blocks and passes on tbr_llr, has not run on tbr_rot or tbr_srch, whose tbr_list block takes 16 GB to route, and it cannot run on tbr_qr and tbr_irc, whose parts differ by instance.
- tbr_irc and tbr_qr are simulated at gate level by parts only, and some of their instances only at RTL level (see `doc/implementation.rst`, Not run). tbr_rot and the tbr_irc and tbr_qr netlists were last simulated at gate level before the job sideband lost its 3-bit abort epoch.
- The flow proof of tbr_disp with tbr_egr reaches a stale RE in tbr_disp's bypass register only in the small build: at the large build's depth of 12 a fault on that flag (mutant M08) passes, and the small build's proof and the SVA copies catch it.
- tbr_qr and tbr_irc are mapped with the flow's ABC area script to save synthesis time. On tbr_irc this costs a third more area than the speed script (129,695 against 97,565 um2).
- `make pnr-link` times the engine, tbr_rot and tbr_llr with models of their synthesis, because they are not laid out whole.
- The parts of split units keep 40% of the period on every port, so their port budgets do not add up. The paths between the parts of a unit are timed only by `make synth`, before placement. The port shares also assume that the reset reaches the block from a synchronizer flop on the block's clock and crosses the top's buffer tree in at most 407 ps, which no run checks.
- The proofs of the RE record counts and drop flags in tbr_cmd (`tbr_cmd_flight`) assume that the path from the RE buffer to tbr_disp holds at most 353 records of one carrier and keeps each carrier's order. Only simulation checks these, the bound by an RTL assertion.
- The whitening review found four cases that the RTL and the model still show, each a failing directed test in the known-issues list: the whitened error exceeds the whitening note's bound on a near-singular covariance at g = 1 (`test-irc-w2`, 164 LSB against 136), the pivot floor is compared with scaled-down pivots and can flag a positive pivot (`test-irc-w4`), the pivot cause can set after a finished abort of its carrier (`irc_abort_pivot`), and the bench's check of q is narrower than the bound (`test-irc-w6`). In every case the RTL matches the model bit for bit, and none is a data corruption or a hang: they concern the precision bound and the pivot cause. `doc/design_review.rst` gives the cases and the proposed fixes.
- Mutant equivalence is proved with Yosys's `equiv_simple` and `equiv_induct` directly, not with eqy or mcy. eqy's SAT strategy with one partition per module proved M20 and M24. On M17 (tbr_srch) the out-of-memory killer ended both runs beside other jobs, the first at 10.6 GB and the second with eqy's default partitions, so eqy has not been tried there to its end.
- Mutants M01 (tbr_cmd reset value) and M11 (tbr_qr_pivot bank reset value) are waived with their reasons in the table, which is the limit of two. The Yosys equivalence passes do not close on a differing reset value.
- The large build's engine result buffer has 2 entries, so a thread waits a pass when three threads stop together (187 waits over 4 full symbols on both carriers).
- The rank flag catches about 90% of rank-2 groups at 4 layers at 20 dB. It misses a spanned column with combining weights beyond the loose test's reach, and catches a group with a single spanned column only when the weights' energy is below 1.25.
- The QR bench's forward error bounds for R and G include the conditioning of the rows above, a widening made after seed 55 exceeded the previous bound while the backward error check passed.
- The engine proofs are bounded (depth 20 in the small build and 16 in the large, caps up to 6, with the expansion datapath abstracted), and so are the proof of tbr_disp with tbr_egr (depths 16 and 12) and the tbr_ing proof (depth 40, num_re of 1, one carrier). A depth of N checks N - 1 cycles. The large build's leaf merge is proved stage by stage, and the step from the stage properties to the whole merge is argued in `doc/verification.rst`, not checked by a tool.
- The assertions inside the RTL modules sit under `ifndef SYNTHESIS`, which the formal front end defines, so they are checked in Verilator only and never enter a proof (those of `tbr_list`, the drop flag copies among them, included).
- The SVA copies of the proofs run in Verilator in the small build only, so the large build's properties (the two-carrier abort cases of tbr_disp with tbr_egr among them) are checked by the proofs alone.
- The unit benches `test-qr`, `test-srch` and `test-llr` take 1 to 5 CPU minutes each against a one-minute guide, mostly in Verilator compilation (`test-qr` 291 s in the two-core CI run).
- `.ci/run` takes 35.7 minutes on 2 cores (4,283 CPU seconds), within the 120-minute limit but past the aim of half an hour. `make formal` sets the length: its longest proof (`list_stages_large`) runs 27 minutes beside the other stages.

py3gpp 0.6.0 has no 1024-QAM and its soft demodulator covers only QPSK and
16-QAM, so the single-layer LLR check uses py3gpp's constellation points with
an exact max-log demapper from 64-QAM up, and the TS 38.211 formula for the
1024-QAM bit map.
