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

``dv/mutants/mutants.tsv`` lists deliberate test bugs: one-line faults on RTL
lines drawn with ``shuf`` across the ten units by ``dv/mutants/draw.sh``,
each fault taken from a fixed list of operators. ``dv/mutants/run.sh``
applies each one to a copy of the project, never to the product, and runs the
test named in its row. A mutant counts as killed when that test fails,
through a check, an assertion or the testbench's cycle watchdog. A mutant
that does not build leaves the table, and later draws only add rows. A row
marked ``equiv`` is checked with ``dv/mutants/equiv.sh``, which runs Yosys's
equivalence passes (``equiv_simple`` and ``equiv_induct``) on the original
and the mutated unit. At most two survivors may be waived, each with its
reason in the table.

The first draw took 30 lines (15 in control logic). M21 did not build and
was replaced by M31. Results of ``make mutants``:

==========================  ==============================================
Outcome                     Mutants
==========================  ==============================================
Killed                      M02 to M08, M10, M12, M13, M15, M16, M18, M19,
                            M22, M23, M26, M27, M29, M30, M31
Proved equivalent           M14, M17, M20
Waived as equivalent        M01, M24 (reasons in the table)
Surviving                   M09, M11, M25, M28
==========================  ==============================================

M13 survived the first run and is killed by a check added to every
top-level test, which writes the staging registers back before the final
counter comparison. The survivors need a test or a proof. M01, M11 and M28 change a reset value,
and the Yosys passes cannot show equivalence for a register whose reset value
differs even when no output can see it.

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
