Formal verification
===================

We prove with SymbiYosys the properties that random simulation reaches least
often: order, nothing lost or duplicated, exclusive ownership of reorder
slots and engines, and progress within a bound. Each unit
under proof sits in a harness in ``dv/formal`` that drives its inputs freely
under a few stated assumptions, and a checker either in the harness or bound
into the unit. Where a property follows one entry, the entry is chosen by the
solver: a register that is never written starts at any value and keeps it, so
the proof covers every choice.

``make formal`` runs every proof and fails when any proof fails, is
undecided or times out. Yosys takes only one-expression assertions, so every
property is written twice in its harness, once in that form under
``FORMAL`` and once as concurrent SVA. ``make test-formal-sva`` builds the
same harnesses in Verilator with their SVA versions, drives them with random
stimulus that keeps to the assumptions (which then act as assertions) and
with resets in mid-traffic, and runs three seeds. The bench fails if any
property was never exercised, for example if no tracked entry left a queue.

Environment
-----------

The assumptions are those of the neighbouring units, not proved here:

- Every proof starts in reset, and reset can return at any cycle.
- APB4 follows the protocol: an access phase follows its setup phase, and
  the address and data stay stable until PREADY.
- tbr_cmd is popped only while its head entry is valid.
- The tbr_ing harness replaces tbr_cmd by a model of its queue that takes
  only descriptors tbr_cmd accepts, with num_re of one. Records leave
  tbr_ing with the ready inputs held high.
- An engine holds its result valid until it is granted.
- tbr_egr frees reorder slots in the order they were handed out, and only
  while one is held.

Results
-------

Every proof runs on the small build, and all but the tbr_fifo and tbr_ing
proofs run on the large build as well, with the same result. tbr_fifo is
proved at DEPTH 4 and 3 with 4-bit data. ``make formal`` takes about
three minutes on one core.

.. list-table::
   :header-rows: 1
   :widths: 14 30 16 20 10

   * - Unit
     - Property
     - Engine
     - Depth
     - Result
   * - tbr_fifo, DEPTH 4 and 3
     - ``a_fifo_order``: the tracked entry leaves intact and at its turn
     - smtbmc yices
     - proved unbounded (k-induction, 6)
     - pass
   * - tbr_fifo
     - ``a_fifo_count``: the count equals pushes less pops
     - smtbmc yices
     - proved unbounded (k-induction, 6)
     - pass
   * - tbr_fifo
     - ``a_fifo_hold``: a stalled output keeps its valid and data
     - smtbmc yices
     - proved unbounded (k-induction, 6)
     - pass
   * - tbr_cmd
     - ``a_cmd_order``: an accepted push leaves once and in push order
     - smtbmc yices
     - proved unbounded (k-induction, 20)
     - pass
   * - tbr_cmd
     - ``a_cmd_count``, ``a_cmd_depth``, ``a_cmd_view``: at most 8 entries,
       the count matches the pushes and pops, valid bits match the count
     - smtbmc yices
     - proved unbounded (k-induction, 20)
     - pass
   * - tbr_cmd
     - ``a_push_bound``: a PUSH access completes within 16 cycles
     - smtbmc yices
     - proved unbounded (k-induction, 20)
     - pass
   * - tbr_ing
     - ``a_ing_ready``: TREADY returns within 24 cycles
     - abc bmc3
     - bounded, 40 cycles
     - pass
   * - tbr_ing
     - ``a_ing_pop_valid``: a descriptor is popped only when one is queued
     - abc bmc3
     - bounded, 40 cycles
     - pass
   * - tbr_llr
     - ``a_llr_fair``: a waiting requester is granted within NUM_ENGINES + 1
       advancing cycles
     - abc pdr
     - proved unbounded
     - pass
   * - tbr_llr
     - ``a_llr_one_grant``, ``a_llr_grant_request``: one grant at most, only
       to a requester
     - abc pdr
     - proved unbounded
     - pass
   * - tbr_disp_pool
     - ``a_pool_exclusive``: a slot is never handed out while held
     - smtbmc yices
     - proved unbounded (k-induction, 4)
     - pass
   * - tbr_disp_pool
     - ``a_pool_in_order``, ``a_pool_count``, ``a_pool_held``: slots in
       order, at most 128 held
     - smtbmc yices
     - proved unbounded (k-induction, 4)
     - pass
   * - tbr_disp
     - ``a_disp_one_engine``, ``a_disp_engine_ready``: an RE goes to exactly
       one engine, and only to a ready one
     - smtbmc yices
     - proved unbounded (k-induction, 2)
     - pass
   * - tbr_disp
     - ``a_disp_one_route``, ``a_disp_route_taken``: an RE leaving the load
       stage goes to an engine or the bypass, never both and never neither
     - smtbmc yices
     - proved unbounded (k-induction, 2)
     - pass
   * - tbr_egr
     - ``a_egr_valid_hold``, ``a_egr_beat_stable``: TVALID and the beat are
       held until accepted
     - smtbmc yices
     - proved unbounded (k-induction, 4)
     - pass
   * - tbr_egr
     - ``a_egr_reset_idle``: no TVALID in reset
     - smtbmc yices
     - proved unbounded (k-induction, 4)
     - pass

Some assertions exist only to make induction close (``a_fifo_slot``,
``a_cmd_slot``, ``a_cmd_push_count``, ``a_pool_owned``). They are proved with
the others.

What the proofs leave out
-------------------------

The proofs are partial, and we rely on simulation for the rest:

- Abort isolation is shown only for the descriptor queues, where each of the
  large build's two carriers is checked against its own pushes and pops.
- The tbr_ing progress proof is bounded to 40 cycles after reset and covers
  descriptors of one RE only, because the close-out of a long symbol takes
  one cycle per RE.
- The tbr_llr and tbr_disp proofs cover arbitration and routing, not the data
  that is routed.
- Reorder slots are proved against an in-order model of tbr_egr, not against
  tbr_egr itself. An engine is proved to receive one RE at a time, but not to
  be loaded only with a free thread, which is a property of tbr_srch.
- No proof covers tbr_srch, tbr_list, tbr_irc, tbr_qr or tbr_rot.
- The concurrent assertions inside the RTL are not part of the proofs,
  because Yosys does not take them. They are checked in simulation only.
- The SVA bench runs the small build only.

Mutants
-------

``dv/mutants/mutants.tsv`` lists deliberate test bugs. Each row is a one-line
fault on an RTL line drawn with ``shuf`` across the ten units by
``dv/mutants/draw.sh``, with the fault taken from a fixed list of operators.
``dv/mutants/run.sh`` applies a row to a copy of the tree, never to ``rtl/``
itself, and runs the test named in the row. A mutant is killed when that test
fails through a check, an assertion or the cycle watchdog. A row keeps the
original text of its line, the old and new operator and the catching test.

Other work moves and edits RTL lines, so a row finds its line by the full
original text rather than by number, and takes the occurrence nearest the
recorded line where the text repeats. A row whose text is gone, or whose
mutant no longer builds, fails ``make mutants`` until it leaves the table.
Later draws only add rows.

A row names its test in one of these forms:

- ``top:NAME``, a top-level test, run on the small build where the test
  list has it there (``top:NAME.large`` otherwise),
- ``bench:UNIT/BUILD:ARGS``, one run of a unit bench,
- ``equiv`` or ``equiv:DEPTH``, a proof by ``dv/mutants/equiv.sh``,
- a make target such as ``test-qr``.

``dv/mutants/equiv.sh`` runs Yosys's ``equiv_simple`` and ``equiv_induct``
on the original and the mutated unit in both builds, over 4 cycles unless the
row gives a depth. The signal that the mutated line assigns is left
unmatched, because it is the one expected to differ. A changed reset value
or default is then proved through the logic that reads it. At most two
survivors may be waived, each with its reason in the table.

The copies are cheap to build. Verilator writes one C++ file per module
part (``--output-groups 0``), so a one-line change recompiles one or two
files, and ccache in ``build/ccache`` serves the rest from the unmodified
build. The copies share that build's C library, and a top-level test runs on
the small build unless the row asks for the large one.

The first draw took 30 lines (15 in control logic). M21 did not build and
was replaced by M31. Results of ``make mutants``:

==========================  ==============================================
Outcome                     Mutants
==========================  ==============================================
Killed                      M02 to M10, M12, M13, M15, M16, M18, M19, M22,
                            M23, M26, M27, M29, M30, M31
Proved equivalent           M14, M17, M20, M24, M28
Waived                      M01 (reason in the table)
Surviving                   M11, M25
==========================  ==============================================

M17 (the ``diff`` field of a candidate record in tbr_srch) is the costliest
row. Its large-build proof takes about 18 CPU minutes. It timed out in the
full mutant run at the 20-minute limit the script then had, so it was proved
in a separate run of ``dv/mutants/equiv.sh``.

Every killed row names one cheap test that catches it. Most are ``smoke``
on the small build or one seed of a unit bench on the small build. M09, the
close-out flag of a header that skips a queued entry, is caught only by
``reject_middle``, which exists on the large build alone.

M24 (the default of ``irq_set``) and M28 (the reset value of the push wait
counter in tbr_cmd) are proved equivalent with the mutated signal left
unmatched. M28 needs a depth of 20 cycles, longer than the 12-cycle wait of a
push, because the two copies of the counter agree again only once it has
run out. M01 (the reset value of ``ing_seen_r``) stays waived. The register is read only while an abort is in progress, and
that abort loads it first, but no induction depth closes, because an
unreachable state with the abort pending and the two copies disagreeing
persists for any number of cycles.

M11 and M25 (tbr_qr_step bank reset value and tbr_qr_scale generator
enable) survive ``test-qr`` and need a bench check, so ``make mutants``
fails.

Coverage
--------

The top-level testbench is always built with Verilator line, branch and
user coverage, so each short test of ``make test`` leaves its own data file
in ``build/cov/short``. ``make coverage`` builds the QR, engine and LLR
benches with coverage, runs them, and merges their data with the top-level
data. It runs the short tests again only when their data are missing, come
from another test list, or are older than the RTL or the testbench. The test
plan lists the cover points and the exclusions, and says how lines and
branches are counted.

The target fails on any of these:

- line or branch coverage of the RTL below 90%,
- a cover point of the test plan that is never hit,
- an exclusion without a reason, one whose text no longer matches a line, or
  one that excludes no measured line,
- a test that passed but left no data, or an RTL file edited while the data
  were taken.

Instrumentation costs about 60% more compile time and 50% more run time on
the small build (``smoke``, ``random``, ``robust``, ``perf`` and ``corner``,
measured on one core each). Building and running every top-level test twice,
once plain and once with coverage, costs more, so ``make test`` runs the
instrumented build. ``COVERAGE=0`` gives a plain build for quicker
iteration.

We ran ``make coverage`` after the 39 short top-level tests of both builds,
which all passed, with the QR, engine and LLR benches. The long tests were
not run with coverage.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measure
     - Hit
     - Coverage
   * - RTL lines, after exclusions
     - 2,930 of 2,936
     - 99.8%
   * - RTL branches, after exclusions
     - 746 of 753
     - 99.1%
   * - Cover points of the test plan
     - 69 of 69
     - 100%

The lines still missed are an abort that arrives during a close-out or
between a header and its queue lookup in tbr_ing, and one entry of the
reciprocal square root table. The branches still missed are those aborts, a
refund in tbr_disp_pool for the slot looked up in the same cycle, and the
reciprocal clamp in tbr_irc_factor. ``build/cov/gaps.txt`` lists them by
line.

Continuous integration
----------------------

``make ci`` runs six stages side by side, each into its own log in
``build/ci``: lint, elab, formal, test, coverage and mutants. Both top-level
testbenches are built first, because the test stage and the mutant copies
start from them, and coverage waits for the test stage. Every stage runs
even when another fails. The closing line counts the tests and adds one
failure for every other stage that failed.

``JOBS`` is the number of cores, capped at one per 3 GB of memory. A stage
uses up to ``JOBS`` processes, so on a small machine the stages share the
cores instead of waiting for each other. The unit benches build with two
jobs each and run ``JOBS / 2`` at a time.

We could not time ``make ci`` end to end. Both runs, one on all 8 cores and
one on 2 (``taskset -c 0,1``), were still waiting in the shared long-run
queue when this work ended. The stages were timed one at a time at
``JOBS=2`` on the shared 8-core machine instead. That machine was heavily
loaded, so the CPU times below are a better guide than the wall times.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Stage, as run
     - CPU time
     - Wall time
   * - ``make lint``
     - 0.7 min
     - 1.9 min
   * - ``make elab``
     - 8.2 min
     - 10.6 min
   * - ``make formal``
     - 2.6 min
     - 2.8 min
   * - Unit benches of ``make test``
     - 7.1 min
     - 13.7 min
   * - Both top-level testbenches, with coverage
     - 11.6 min
     - 16.3 min
   * - The 39 short top-level tests
     - 12.2 min
     - 27.5 min
   * - ``make coverage`` (unit benches with coverage, report)
     - 9.6 min
     - 26.6 min
   * - ``make mutants``, 26 rows at ``-j 3``, without M09
     - 38.5 min
     - 54.1 min

These add up to about 110 CPU minutes with M09, the three rows run apart
(M01, M24, M28) and the whole M17 proof. A 2-core run that keeps both cores busy should take
about an hour, within the 120-minute limit, but this has not been
measured. The mutants are the largest stage, and within them the
equivalence proof of M17 on the large engine.

Accuracy
========

The accuracy targets are measured on the C model, which the RTL matches bit
for bit, with ``make accuracy``. The run is outside CI. Every vector is one RE
with its own channel (a group of one), taken through the model's whitening,
QR, rotation, pool, search and LLR stages in order. The pool runs as for a
full symbol of 3,276 REs at line rate, so each RE gets the cap that the pool
would grant it there. The large build is used with list 16, cap 64 and
llr_shift 0.

Channel entries are i.i.d. CN(0, 1), symbols are the TS 38.211 Gray-mapped
QAM points of unit energy, and the SNR is Es/N0 per layer. H and y are
quantized to 2048 LSB per unit in the 4x4 runs. The error rate at 1e-2 is
read from a straight-line fit of log10 of the rate against SNR on a half-dB
grid, over the points between 3e-3 and 3e-2, each weighted by its error
count.

References
----------

The references are floating-point C in ``dv/accuracy/tbr_ref.c``, written
apart from the model:

- exhaustive ML for 4x4 16-QAM over all 65,536 hypotheses, both through the
  triangular form and directly on H
- exhaustive ML for two layers of 16-QAM (256 hypotheses)
- exact max-log LLRs by one depth-first search per bit, and an unbounded
  best-first list search
- Cholesky whitening of H and y by the covariance

Each run first checks the references against each other (max-log by search
against the exhaustive one, the list search against the depth-first one,
the two exhaustive ML forms, the 2-layer ML against the search, and W C W^H
against the identity). Any disagreement fails the run.

Vector error rate
-----------------

For each of the seeds 1, 2 and 3, a coarse sweep from 8 to 24 dB brackets the
crossing, and a fine sweep at 0.5 dB steps measures it. The same vectors go
through the model and exhaustive ML. The target is a gap within 0.3 dB at
every seed.

A vector that the model gets wrong and ML gets right is put down to the first
cause that applies:

- rank: a layer was flagged and erased
- rounding: the ML point is not the best point on the model's own R and y-hat
  (the MMSE term removed, as tbr_llr does)
- cap hit: the ML point is not among the leaves and the search hit its cap
- missed: the ML point is not among the leaves without a cap hit
- rescoring: the ML point is among the leaves but not chosen

The run prints, for each cause, the gap that would remain without the
vectors of that cause. The causes overlap, so these figures do not add up.

Whitening
---------

Two layers of 16-QAM are received on 4 antennas together with one 16-QAM
interferer on its own CN(0, 1) channel, at 0, 10, 20, 30 and 40 dB above the
noise (INR). The covariance beats carry the true interference-plus-noise
covariance of the RE, and the header carries the mean of its diagonal as
sigma squared. The samples are scaled so that the received power is 4096 LSB
rms per antenna, as an AGC would set it, and none clips. The reference is
exhaustive ML on the floating-point whitened H and y. The model runs with
irc=1 and, for contrast, with irc=0 on the same vectors. The target is a gap
within 0.3 dB at every INR.

LLR signs
---------

At 4x4 64-QAM and 24 dB with llr_shift 3, the signs of the model's LLRs are
compared with the exact max-log LLRs wherever the reference magnitude is
above 1.0. The target is at least 99% agreement.

Measured figures
----------------

All figures come from one ``make accuracy`` run, which takes about 18
minutes on two cores. It uses 60,000 vectors a point for the vector error
rate, 40,000 for whitening and 2,000 for the LLR signs, and all ten checks
pass.

Vector error rate at 1e-2, 4x4 16-QAM:

=====  ========  ==========  ========  ========
Seed   ML (dB)   Model (dB)  Gap (dB)  Result
=====  ========  ==========  ========  ========
1      15.42     15.60       0.18      met
2      15.37     15.56       0.19      met
3      15.38     15.55       0.17      met
=====  ========  ==========  ========  ========

Gap that would remain without the vectors of each cause, in dB, seeds 1, 2
and 3:

=========  ================  ================================
Cause      Gap without it    Vectors over the fine sweep
=========  ================  ================================
rank       0.13, 0.15, 0.13  137, 120, 122
cap hit    0.05, 0.05, 0.05  451, 473, 425
missed     0.18, 0.19, 0.17  0, 0, 0
rounding   0.11, 0.12, 0.10  252, 250, 238
rescoring  0.16, 0.17, 0.15  54, 51, 47
=========  ================  ================================

The caps that the pool grants at line rate are the largest single loss.
No vector is lost by the ordering without a cap hit, so any loss from the
approximate squares shows up as cap hits.

Whitening, SNR at a vector error rate of 1e-2:

=======  ========  ===========  ========  ===========  ========
INR dB   ML (dB)   irc=1 (dB)   Gap (dB)  irc=0 (dB)   Result
=======  ========  ===========  ========  ===========  ========
0        14.88     14.89        0.01      17.05        met
10       15.84     15.84        0.00      24.56        met
20       16.07     16.08        0.01      above 30     met
30       16.06     16.09        0.02      above 30     met
40       16.05     16.08        0.03      above 30     met
=======  ========  ===========  ========  ===========  ========

No group loaded the pivot floor and no sample clipped. Without whitening
the model does not reach 1e-2 below 30 dB once the interferer is 20 dB above
the noise. The run covers one covariance scale (4096 LSB rms), and the unit
bench of tbr_irc covers the rest of the input range.

LLR signs at 4x4 64-QAM and 24 dB: 47,889 of 47,969 signs agree (99.83%,
target 99%), and none of the counted LLRs is zero.
