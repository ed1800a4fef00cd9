Formal verification
===================

We prove with SymbiYosys the properties that random simulation reaches least
often: sorted lists, order, nothing lost or duplicated, exclusive ownership of
reorder slots and engines, saturation, and progress within a bound. Each unit
under proof sits in a harness in ``dv/formal`` that drives its inputs freely
under a few stated assumptions, and a checker either in the harness or bound
into the unit. Where a property follows one entry, the entry is chosen by the
solver: a register that is never written starts at any value and keeps it, so
the proof covers every choice.

``make formal`` runs every proof, two at a time (``FORMAL_JOBS``), and fails
when any proof fails, is undecided or runs past its limit. The limit is 30
minutes of CPU time for each process of a proof (``FORMAL_TIMEOUT``), so
that a proof sharing its core with other CI stages is not cut short, and an
hour of wall time (``FORMAL_WALL_LIMIT``) for a proof that hangs.
Yosys takes only one-expression assertions, so every property is written
twice in its harness, once in that form under ``FORMAL`` and once as
concurrent SVA. ``make test-formal-sva`` builds the same harnesses in
Verilator with their SVA versions, drives them with random stimulus that
keeps to the assumptions (which then act as assertions) and with resets in
mid-traffic, and runs three seeds. The bench fails if any property was never
exercised, for example if no tracked entry left a queue or no list evicted a
record. In the engine and dispatch harnesses the SVA versions are registered
at the clock edge and checked one cycle later, because Verilator samples some
of those expressions after the edge.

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
  while one is held (tbr_disp_pool proof).
- The children of one expansion arrive at tbr_list sorted, as
  tbr_srch_expand produces them. The RTL assertion ``a_e_sorted`` checks
  this in every simulation.
- An engine job is legal (layers, QAM order, list length and carrier within
  the build), its cap is at most 6, and it is held until loaded. Each load
  carries its own load number in the subcarrier field, so tags are unique.
  Epochs change and the result consumer stalls at will.

Two harnesses replace datapaths by stand-ins that allow every behaviour of
the real unit that the properties can see:

- The engine proofs use ``tbr_fv_srch_expand.sv`` in place of
  tbr_srch_expand. It keeps the real pipeline depth, child depth, leaf flag,
  QPSK children, tie keys and saturating child metric, and takes the
  increments from the solver in ascending order. Exact metrics are free, and
  residuals and paths pass through unchanged. No control decision of
  tbr_srch or tbr_list reads those fields.
- The dispatch and egress proof (``tbr_fv_flow``) replaces the engines and
  tbr_llr by a channel that holds three REs. In any cycle it may complete any
  held RE, in any order: the LLR record goes to tbr_egr and the refund to
  tbr_disp in the same cycle, with the expansions used clamped to cap plus
  levels (none for the bypass). An abort moves the carrier's epoch on, as
  tbr_cmd does. Only QPSK REs are sent and their LLR bytes are zero, which
  keeps the byte packer small.

Results
-------

A clocked assertion is sampled at the edge that ends its cycle, so a run of
depth N checks the assertions in cycles 0 to N - 2, cycle 0 being the first
reset cycle. A failure or a cover that sby reports at step k happened in
cycle k - 1. Depths below are sby depths. tbr_fifo is proved at DEPTH 4 and
3 with 4-bit data.

Times are the CPU seconds of each proof's own processes (sby, Yosys and the
solver), taken by running ``make formal`` with ``SBY`` set to
``/usr/bin/time`` around sby. The machine is a shared 8-core one, under
such load from other work during our runs that wall-clock times were up to
six times the CPU times, so we give CPU times only. The same proof can
differ by a quarter from one run to the next under that load. The 29 proofs
of ``make formal`` used 2,007 CPU seconds in all, and the run took 1,656
seconds with two jobs. The stage proof of the large leaf merge alone used
515 of them.

.. list-table::
   :header-rows: 1
   :widths: 14 36 12 24 6 8

   * - Unit
     - Property
     - Engine
     - Depth
     - Result
     - CPU (s)
   * - tbr_fifo, DEPTH 4
     - ``a_fifo_order``, ``a_fifo_count``, ``a_fifo_hold``: the tracked entry leaves intact and at its turn, the count equals pushes less pops, a stalled output holds
     - smtbmc yices
     - proved unbounded (k-induction, 6)
     - pass
     - 1
   * - tbr_fifo, DEPTH 3
     - as above
     - smtbmc yices
     - proved unbounded (k-induction, 6)
     - pass
     - 1
   * - tbr_cmd, small
     - ``a_cmd_order``, ``a_cmd_count``, ``a_cmd_depth``, ``a_cmd_view``: an accepted push leaves once and in order, at most 8 entries. ``a_push_bound``: a PUSH completes within 16 cycles. ``a_cnt_step``, ``a_cnt_hold``, ``a_cnt_clear``: every counter adds its events and saturates at 0xFFFF_FFFF, holds there, and a write clears it from there
     - smtbmc yices
     - proved unbounded (k-induction, 20)
     - pass
     - 16
   * - tbr_cmd, large
     - as above, both carriers
     - smtbmc yices
     - proved unbounded (k-induction, 20)
     - pass
     - 39
   * - tbr_ing, small
     - ``a_ing_ready``: TREADY returns within 24 cycles. ``a_ing_pop_valid``: a descriptor is popped only when one is queued
     - abc bmc3
     - bounded, depth 40, num_re of 1
     - pass
     - 64
   * - tbr_llr, small
     - ``a_llr_fair``: a held request is taken after at most NUM_ENGINES other transfers. ``a_llr_progress``: it waits at most NUM_ENGINES + 1 advancing cycles. ``a_llr_rate``: a transfer is due after an untaken request or a repeated offer of the last requester. ``a_llr_one_grant``, ``a_llr_grant_request``
     - abc pdr
     - proved unbounded
     - pass
     - 2
   * - tbr_llr, large
     - as above
     - abc pdr
     - proved unbounded
     - pass
     - 117
   * - tbr_disp_pool, small
     - ``a_pool_exclusive``: a slot is never handed out while held. ``a_pool_in_order``, ``a_pool_count``, ``a_pool_held``
     - smtbmc yices
     - proved unbounded (k-induction, 4)
     - pass
     - 1
   * - tbr_disp_pool, large
     - as above
     - smtbmc yices
     - proved unbounded (k-induction, 4)
     - pass
     - 1
   * - tbr_disp, small
     - ``a_disp_one_engine``, ``a_disp_engine_ready``, ``a_disp_one_route``, ``a_disp_route_taken``: an RE goes to exactly one ready engine or to the bypass
     - smtbmc yices
     - proved unbounded (k-induction, 2)
     - pass
     - 1
   * - tbr_disp, large
     - as above
     - smtbmc yices
     - proved unbounded (k-induction, 2)
     - pass
     - 2
   * - tbr_egr, small
     - ``a_egr_valid_hold``, ``a_egr_beat_stable``, ``a_egr_reset_idle``: TVALID and the beat hold until accepted, no TVALID in reset
     - smtbmc yices
     - proved unbounded (k-induction, 4)
     - pass
     - 2
   * - tbr_egr, large
     - as above
     - smtbmc yices
     - proved unbounded (k-induction, 4)
     - pass
     - 4
   * - tbr_list, small
     - ``a_list_sorted``: A, B, E and the leaf list are sorted (present records first, by metric and tie key) after every merge
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 5)
     - pass
     - 22
   * - tbr_list, small
     - ``a_list_a_kept``: the A merge (6 + 2 into 6) loses only records at or past the last kept entry of a full list, and duplicates none
     - smtbmc bitwuzla
     - proved unbounded (one pass from a sorted state, depth 6)
     - pass
     - 37
   * - tbr_list, small
     - ``a_list_b_kept``: the same for B
     - smtbmc bitwuzla
     - proved unbounded (one pass from a sorted state, depth 6)
     - pass
     - 21
   * - tbr_list, small
     - ``a_list_leaf_kept``: the same for the leaf merge (8 + 4 into 8)
     - smtbmc bitwuzla
     - proved unbounded (one pass from a sorted state, depth 6)
     - pass
     - 44
   * - tbr_list, large
     - ``a_list_sorted``
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 5)
     - pass
     - 160
   * - tbr_list, large
     - ``a_list_a_kept`` (10 + 2 into 10)
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 5)
     - pass
     - 404
   * - tbr_list, large
     - ``a_list_b_kept``
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 5)
     - pass
     - 187
   * - tbr_list, large
     - ``a_list_insert_kept``, ``a_list_level2_kept``, ``a_list_level3_kept``: the leaf merge (16 + 4 into 16) by stage (below)
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 2)
     - pass
     - 515
   * - tbr_list, large
     - ``a_list_leaf_kept`` as a whole, not in ``make formal``
     - smtbmc bitwuzla
     - one pass from a sorted state, depth 6, stopped undecided
     - stopped
     - 348
   * - tbr_srch_expand, small
     - ``a_expand_grows``: no child metric is below its parent's
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 2)
     - pass
     - 2
   * - tbr_srch_expand, large
     - as above
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 2)
     - pass
     - 2
   * - tbr_srch, small
     - ``a_srch_bound``: a thread expands at most cap + levels times. ``a_srch_predecision``: the pre-decided node is the least head of A, B and E. ``a_srch_fresh_start``: no stale job starts. ``a_srch_loaded_once``, ``a_srch_result_once``: a result belongs to a loaded job and leaves once
     - abc bmc3
     - bounded, depth 20
     - pass
     - 111
   * - tbr_srch, large
     - as above
     - smtbmc bitwuzla
     - bounded, depth 16
     - pass
     - 135
   * - tbr_srch, small
     - ``c_srch_predecided``, ``c_srch_tracked``: a pre-decision from list A, and the tracked job's result leaving, are reached
     - smtbmc bitwuzla
     - cover, depth 40, reached at steps 15 and 14
     - pass
     - 42
   * - tbr_disp with tbr_egr, small
     - ``a_flow_order``, ``a_flow_once``: every RE leaves the reorder buffer once and in dispatch order. ``a_flow_slot``: no reorder slot is held twice
     - smtbmc bitwuzla
     - bounded, depth 16
     - pass
     - 37
   * - tbr_disp with tbr_egr, large
     - as above, per carrier, with aborts of either carrier
     - smtbmc bitwuzla
     - bounded, depth 12
     - pass
     - 17
   * - tbr_disp with tbr_egr, small
     - ``c_flow_second``, ``c_flow_engine``: a second RE, and the tracked RE from an engine, leave egress
     - smtbmc bitwuzla
     - cover, depth 30, reached at steps 11 and 10
     - pass
     - 19

Some assertions exist only to make induction close (``a_fifo_slot``,
``a_cmd_slot``, ``a_cmd_push_count``, ``a_pool_owned``). They are proved with
the others.

List merges
-----------

The list proofs run on the network as built, at both builds' list sizes and
full record widths. Each merge is checked one loop later, at the stage 1
registers of the same thread: every record of the merge input or output is
watched in turn, and it must appear in the new list no more often than it
came in, and less often only when the list is full and the record sorts at or
after the last kept entry. The keep proofs also show that a child's exact
metric is not below its parent's, because the checker rebuilds each E record
with its own saturating add and the kept record must match it bit for bit.
``a_expand_grows`` shows the same for the approximate metric on the real
tbr_srch_expand.

``a_list_sorted`` is proved by k-induction from reset. The keep proofs of the
small build start instead from any state whose stage 1 lists are sorted
(``TBR_FV_ONE_PASS``), with the checker's history empty, and run to depth 6,
so the merge that leaves stage 1 in cycle 0 is checked when its thread returns
in cycle 4. A merge reads only its own thread's stage 1 registers and the
inputs of the loop, and ``a_list_sorted`` holds in every reachable state, so
one such pass covers every merge of every reachable state. These proofs are
therefore unbounded, although sby runs them as BMC, and for A and B they take
at most a fifth of the CPU time of k-induction. A planted fault in the leaf
insertion fails ``a_list_leaf_kept`` at step 5, and one in a half-cleaner
fails ``a_list_a_kept`` at step 5. The A and B keep proofs of the large build
stay on k-induction from reset with ``a_list_sorted`` as an assumption,
because one pass of A had not finished after 255 CPU seconds there.

The leaf merge of the large build (16 + 4 into 16) does not close as a whole,
neither by k-induction from reset nor as one pass from a sorted state. We
prove it by stage instead (``list_stages_large``), with ``a_list_sorted`` as
an assumption:

- ``a_list_insert_kept``: the column insertion keeps every record it takes
  in, except records at or past every record it keeps, and drops a record
  only when it keeps a full list.
- ``a_list_level2_kept``, ``a_list_level3_kept``: each half-cleaner level
  only reorders its records.

The registers between the stages copy every record or mark them all absent,
and mark them absent on a finish or a drop exactly where the whole-merge
checker stops watching. With the output sorted, its last entry is the
greatest kept record, so the three stage properties give
``a_list_leaf_kept``. This last step is our argument, and no tool checks it.
On the small build, a planted fault in the insertion makes the induction
step fail on ``a_list_insert_kept``, and one in a half-cleaner on
``a_list_level3_kept``, which fails the proof.

The whole leaf merge of the large build stays in ``tbr_list.sby`` as task
``leaf_large``, outside ``make formal``. By k-induction it was undecided
after 30 minutes, and as one pass from a sorted state we stopped it
undecided after 348 CPU seconds (28 minutes on the loaded machine).

The A and B merge inputs are the whole list and its two new entries, less the
selected head. The merge itself drops its least record after the last level,
and that is the selected head only when the head sorts strictly before every
other record of its merge. The checker therefore checks a pass of A or B only
when its head was strictly least, and the pass is skipped otherwise. The
search selects such a head in normal operation. In greedy completion it takes
E1 whatever A holds, so the A merge drops its least record in place of E1,
which is harmless because A is not read again in that mode. The SVA bench
checks the engine for this: outside greedy completion every head it selects
must be strictly least (``a_srch_head_least``). In the list harness the bench
selects only such heads, so every pass is checked there.

Bounded proofs
--------------

Five proofs are bounded, because their state does not yield to induction
in our time budget. The cost of a run grows steeply with its depth near these
bounds, so we kept the depths and moved the small engine proof to a faster
engine instead:

- The engine proofs run to depth 20 in the small build and 16 in the large
  build. A job of cap 1 and one layer can retire with its result in cycle 13
  (``srch_cover``), so the small build follows such a job to its end and
  longer jobs through their first four loop passes. ``a_srch_bound`` is
  reached only by jobs short enough to exhaust their cap within the depth,
  while ``a_srch_predecision``, ``a_srch_fresh_start`` and the job accounting
  are checked on every pass that fits. A planted fault in the selection of the
  least other head fails ``a_srch_predecision`` at step 11 under abc bmc3. abc
  bmc3 takes less than half the CPU time of smtbmc bitwuzla on the small
  build, but a run aimed at depth 30 had only reached depth 21 after 327 CPU
  seconds, and we stopped it. On the large build abc bmc3 was slower than
  bitwuzla (67 against 52 CPU seconds at depth 16).
- The dispatch and egress proof runs to depth 16 in the small build and 12
  in the large build. The first RE leaves the reorder buffer in cycle 9
  (``flow_cover``). Only the large build has two carriers, so the isolation
  of one carrier from the other's abort is shown over that window only. The
  small build at depth 20 had used 250 CPU seconds without finishing, against
  28 for depth 16, and we stopped it.
- The tbr_ing progress proof runs to depth 40 with descriptors of one RE. A
  stall that starts by cycle 14 is followed past the 24 cycles that
  ``a_ing_ready`` allows. Two attempts at an unbounded proof failed: abc pdr
  had not converged after 20 minutes (frame 27), and k-induction at depth 30
  fails on an unreachable state of the descriptor queue model
  (``a_ing_pop_valid``). Closing it needs invariants that relate the parser
  state, the close-out index and the queue model.

What the proofs leave out
-------------------------

The proofs are partial, and we rely on simulation for the rest:

- The engine, dispatch and egress, and tbr_ing progress proofs are bounded
  (above). We did not try induction on tbr_srch, because its stage registers
  would need invariants that tie each of them to its thread's lists. Jobs
  with a cap above 6 are not covered.
- ``a_srch_progress``, that a loaded job's result leaves within its bound
  while the consumer is ready, is checked in simulation only. The bound of a
  queued job is past the proof depth.
- The last step from the stage proofs of the large leaf merge to
  ``a_list_leaf_kept`` is argued, not proved.
- The tbr_llr and tbr_disp proofs cover arbitration and routing, not the data
  that is routed.
- No proof covers tbr_irc, tbr_qr or tbr_rot, or the arithmetic of the
  expansion other than the growth of the child metric.
- The concurrent assertions inside the RTL are not part of the proofs,
  because Yosys does not take them. They are checked in simulation only.
- The SVA bench runs the small build only. It moves two tbr_cmd counters
  close to 0xFFFF_FFFF now and then, so saturation and clearing are seen in
  simulation too.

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

The copies are cheap to build. ``make mutants`` first builds an unmodified
copy of every binary that a row needs, which fills the compiler cache in
``build/ccache``. Verilator writes one C++ file per module part
(``--output-groups 0``), so a one-line change usually alters one or two
files, and ccache serves the rest. The copies are built without coverage,
because line coverage makes Verilator itself three times slower on the small
top level (50 s against 16 s, the difference being nearly all in its gate
optimization) and no row reads coverage data. The copies share the C library
of the testbench, and a top-level test runs on the small build unless the
row asks for the large one.

Rows start longest first (proofs, make targets, top-level tests, then unit
benches), so that no core idles at the end of the stage. Each result line
gives the row's build time and its total time.

Before its SAT passes, ``dv/mutants/equiv.sh`` merges the cells that are
identical in gold and gate (``opt_merge``). Most signals then become one net
that needs no proof. The five proofs of the table took 1,395 CPU seconds of
Yosys before that step (``make ci``) and take 251 with it (``make mutants``),
and M17 alone fell from 1,165 to 190. A merge never hides a difference, and
two mutants that tests kill (M03 and M15) are still not proved equivalent.

The first draw took 30 lines (15 in control logic). M21 did not build and
was replaced by M31. Results of ``make mutants``:

==========================  ==============================================
Outcome                     Mutants
==========================  ==============================================
Killed                      M02 to M10, M12, M13, M15, M16, M18, M19, M22,
                            M23, M25, M26, M27, M29, M30, M31
Proved equivalent           M14, M17, M20, M24, M28
Waived                      M01, M11 (reasons in the table)
Surviving                   none
==========================  ==============================================

M17 (the ``diff`` field of a candidate record in tbr_srch) is the costliest
proof. Its large-build proof takes about 2.5 CPU minutes.

Every killed row names one cheap test that catches it. Most are ``smoke``
on the small build or one seed of a unit bench on the small build. M09, the
close-out flag of a header that skips a queued entry, is caught only by
``reject_middle``, which also runs on the small build for that reason. On
the large build with coverage the mutant runs past the time limit of a run before
the cycle watchdog fires.

M24 (the default of ``irq_set``) and M28 (the reset value of the push wait
counter in tbr_cmd) are proved equivalent with the mutated signal left
unmatched. M28 needs a depth of 20 cycles, longer than the 12-cycle wait of a
push, because the two copies of the counter agree again only once it has
run out. M01 (the reset value of ``ing_seen_r``) stays waived. The register
is read only while an abort is in progress, and
that abort loads it first, but no induction depth closes, because an
unreachable state with the abort pending and the two copies disagreeing
persists for any number of cycles.

M11 (the reset value of the tbr_qr_pivot write bank) is the second waiver.
The bank index is used only relative to itself, and every bank resets to zero
and is written before it is read, but the equivalence passes do not close on
a differing reset value. M25 (the tbr_qr_scale generator enable) is killed by
``test-qr``.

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

We ran ``make coverage`` in the second 2-core CI run described below, after the
short top-level tests of both builds, which all passed, and with the QR,
engine and LLR benches. The long tests were not run with coverage.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measure
     - Hit
     - Coverage
   * - RTL lines, after exclusions
     - 3,086 of 3,099
     - 99.6%
   * - RTL branches, after exclusions
     - 856 of 866
     - 98.8%
   * - Cover points of the test plan
     - 69 of 69
     - 100%

The lines still missed are an abort that arrives during a close-out or
between a header and its queue lookup in tbr_ing, the reciprocal clamp in
tbr_irc_factor, the output saturation of W in the row scaling of
tbr_irc_scale, a zero operand of the bit-length step in tbr_qr_out and one
entry of the reciprocal square root table. The only other branch missed is a
refund in tbr_disp_pool for the slot looked up in the same cycle.
``build/cov/gaps.txt`` lists them by line.

Continuous integration
----------------------

``make ci`` runs six stages side by side, each into its own log in
``build/ci``: lint, elab, formal, test, coverage and mutants. The two
top-level testbenches are built alongside lint, elab and formal. The mutant
stage starts once the testbench's C library is built, because it builds its
own unmodified copy without coverage. The test stage waits for both
testbenches. Coverage waits for the test stage. Every stage runs even when
another fails. The closing line counts the tests and adds one failure for
every other stage that failed.

Each stage reports its wall time and the CPU time (user and system) of
everything it ran, and ``make ci`` prints their sum. The sum divided by the
core count is a lower bound on the wall time of a machine with fewer cores.

``JOBS`` is the number of cores, capped at one per 3 GB of memory. A stage
uses up to ``JOBS`` processes, so on a small machine the stages share the
cores instead of waiting for each other. The unit benches build with two
jobs each and run ``JOBS / 2`` at a time.

The large testbench used to be the most expensive build. tbr_list indexed
its merge registers with ``ab_slot()`` inside continuous assignments, and
Verilator 5.052 evaluated that merge plan in every cycle, in a separate copy
for each engine instance. The slots are now elaboration constants
(``localparam``). The large build's C++ fell from 445 MB to 100 MB, its
compilation from about 2,200 CPU seconds (estimated from 34 of its files) to
the figure below, and the large build's ``smoke`` test from 31 to 6 CPU
seconds. The merge logic itself is unchanged, because the function's value
was already a constant.

Measured with ``.ci/run`` on a clean clone, pinned to two cores of this
machine (``taskset -c 0,1``, so ``JOBS=2``) while the other cores ran
synthesis and timing jobs. The first run was before the mutant stage was made
cheaper (see Mutants), the second after it, with the registered result
selection of tbr_llr and the result selection tests:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Stage
     - First run, wall / CPU (min)
     - Second run, wall / CPU (min)
   * - ``make lint``
     - 2.4 / 0.6
     - 2.8 / 0.7
   * - ``make elab``
     - 12.6 / 4.0
     - 14.7 / 4.3
   * - ``make formal`` (28 proofs)
     - 50.5 / 29.8
     - 58.2 / 33.7
   * - ``make tb-small`` (ahead of the test stage)
     - 7.1 / 4.9
     - 10.2 / 4.8
   * - ``make tb-large`` (ahead of the test stage)
     - 15.8 / 9.1
     - 17.9 / 9.8
   * - ``make test`` (unit benches and top-level tests)
     - 36.3 / 24.9
     - 40.6 / 26.0
   * - ``make coverage``
     - 10.9 / 8.9
     - 5.1 / 8.6
   * - ``make mutants`` (30 rows)
     - 67.9 / 59.1
     - 55.7 / 35.7
   * - ``make ci`` in all
     - 75.2 / 141.3
     - 63.8 / 123.5

The first run ended with 60 passed, 0 failed, and the second with 65 passed,
0 failed. The stages overlap, so their wall times add up to more than the
whole. The mutant stage starts as soon as the small testbench's library is
built and shares the two cores with the proofs and tests, so its wall time
inside ``make ci`` stays long even where its CPU time fell by 40%. The large
tbr_llr proof takes about 6 minutes since the selection was registered,
against 1 before. During the second run the linked timing of ``make synth``
took the machine's whole memory for some minutes.

A third run, after the rework of tbr_qr, the resized tbr_rot, the stage
proof of the large leaf merge and the near-zero QR test, took 64.9 minutes
(3,895 s) and 7,554 CPU seconds under the same pinning and ended with 65
passed, 0 failed. Its stages took, wall and CPU in minutes: lint 3.8 and
0.8, elab 10.9 and 3.3, formal 58.4 and 35.9, tb-small 10.1 and 4.2,
tb-large 17.4 and 9.3, test 41.5 and 27.1, coverage 5.9 and 10.1, and
mutants 52.4 and 35.3.

The mutant stage was then made cheaper (unmodified copy without coverage,
longest rows first, shared cells merged before each proof, see Mutants).
We measured it alone with ``make mutants`` on a clean clone, pinned to two
cores (``taskset -c 4,5``, ``JOBS=2``) while synthesis ran on the other
cores. A subset of six rows (M08, M13, M14, M16, M25, M26) was run with
``dv/mutants/run.sh -j 2`` under the same pinning, before the change with the
coverage build of the small testbench already in the cache, as in CI:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - Before
     - After
   * - ``make mutants``, 30 rows
     - 67.9 min wall inside ``make ci``, 59.1 min CPU
     - 18.8 min wall, 32.0 min CPU
   * - Six rows by ``dv/mutants/run.sh -j 2``
     - 585 s wall, 631 s CPU
     - 440 s wall (187 s of it for the unmodified copy), 577 s CPU

Both runs of ``make mutants`` gave the same outcome for every row (23
killed, 5 proved equivalent, 2 waived). The unmodified copy takes 180 s of
the 18.8 minutes, a top-level row 30 to 40 s of building, and a unit bench
row 15 to 45 s. M09 and M12 (tbr_ing and tbr_ing_out) build for about
3 minutes each, because their mutants change the top-level class header,
which every C++ file includes. The second ``make ci`` run above includes this change.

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

All figures come from one ``make accuracy`` run on the model with rounded
CORDIC shifts, which took 10 minutes with ``ACC_JOBS=1``. It uses 60,000 vectors a point for the vector error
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
rank       0.13, 0.15, 0.13  136, 121, 122
cap hit    0.05, 0.05, 0.05  452, 475, 431
missed     0.18, 0.19, 0.17  0, 0, 0
rounding   0.11, 0.13, 0.10  255, 248, 241
rescoring  0.16, 0.18, 0.15  49, 45, 48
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
