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
when any proof fails, is undecided or runs past its 30-minute time-out.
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

Times are wall-clock seconds of one ``make formal`` run with three jobs on a
shared 8-core machine under heavy load from other work. That run took 1,859
seconds, 1,800 of them in two proofs that reached their time-out: the small
engine proof at 24 cycles, since cut to 20 cycles and re-run alone (the time
shown), and the large leaf merge, since taken out. The proofs now in ``make
formal`` used 1,365 CPU seconds in all, about 11 minutes on two cores when
the longest ones run first. Depths are in clock cycles. tbr_fifo is proved at
DEPTH 4 and 3 with 4-bit data.

.. list-table::
   :header-rows: 1
   :widths: 14 34 12 22 8 10

   * - Unit
     - Property
     - Engine
     - Depth
     - Result
     - Time (s)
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
     - 17
   * - tbr_cmd, large
     - as above, both carriers
     - smtbmc yices
     - proved unbounded (k-induction, 20)
     - pass
     - 54
   * - tbr_ing, small
     - ``a_ing_ready``: TREADY returns within 24 cycles. ``a_ing_pop_valid``: a descriptor is popped only when one is queued
     - abc bmc3
     - bounded, 40 cycles, num_re of 1
     - pass
     - 61
   * - tbr_llr, small
     - ``a_llr_fair``: a waiting requester is granted within NUM_ENGINES + 1 advancing cycles. ``a_llr_one_grant``, ``a_llr_grant_request``
     - abc pdr
     - proved unbounded
     - pass
     - 4
   * - tbr_llr, large
     - as above
     - abc pdr
     - proved unbounded
     - pass
     - 58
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
     - 2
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
     - 3
   * - tbr_egr, small
     - ``a_egr_valid_hold``, ``a_egr_beat_stable``, ``a_egr_reset_idle``: TVALID and the beat hold until accepted, no TVALID in reset
     - smtbmc yices
     - proved unbounded (k-induction, 4)
     - pass
     - 3
   * - tbr_egr, large
     - as above
     - smtbmc yices
     - proved unbounded (k-induction, 4)
     - pass
     - 7
   * - tbr_list, small
     - ``a_list_sorted``: A, B, E and the leaf list are sorted (present records first, by metric and tie key) after every merge
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 5)
     - pass
     - 29
   * - tbr_list, small
     - ``a_list_a_kept``: the A merge (6 + 2 into 6) loses only records at or past the last kept entry of a full list, and duplicates none
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 5)
     - pass
     - 40
   * - tbr_list, small
     - ``a_list_b_kept``: the same for B
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 5)
     - pass
     - 36
   * - tbr_list, small
     - ``a_list_leaf_kept``: the same for the leaf merge (8 + 4 into 8)
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 5)
     - pass
     - 92
   * - tbr_list, large
     - ``a_list_sorted``
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 5)
     - pass
     - 234
   * - tbr_list, large
     - ``a_list_a_kept`` (10 + 2 into 10)
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 5)
     - pass
     - 550
   * - tbr_list, large
     - ``a_list_b_kept``
     - smtbmc bitwuzla
     - proved unbounded (k-induction, 5)
     - pass
     - 445
   * - tbr_list, large
     - ``a_list_leaf_kept`` (16 + 4 into 16)
     - smtbmc bitwuzla
     - k-induction, 5, undecided after 30 minutes, not in ``make formal``
     - timeout
     - 1800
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
     - 4
   * - tbr_srch, small
     - ``a_srch_bound``: a thread expands at most cap + levels times. ``a_srch_predecision``: the pre-decided node is the least head of A, B and E. ``a_srch_fresh_start``: no stale job starts. ``a_srch_loaded_once``, ``a_srch_result_once``: a result belongs to a loaded job and leaves once
     - smtbmc bitwuzla
     - bounded, 20 cycles
     - pass
     - 203
   * - tbr_srch, large
     - as above
     - smtbmc bitwuzla
     - bounded, 16 cycles
     - pass
     - 95
   * - tbr_srch, small
     - ``c_srch_predecided``, ``c_srch_tracked``: a pre-decision from list A, and the tracked job's result leaving, are reached
     - smtbmc bitwuzla
     - cover, 40 cycles
     - pass
     - 74
   * - tbr_disp with tbr_egr, small
     - ``a_flow_order``, ``a_flow_once``: every RE leaves the reorder buffer once and in dispatch order. ``a_flow_slot``: no reorder slot is held twice
     - smtbmc bitwuzla
     - bounded, 16 cycles
     - pass
     - 51
   * - tbr_disp with tbr_egr, large
     - as above, per carrier, with aborts of either carrier
     - smtbmc bitwuzla
     - bounded, 12 cycles
     - pass
     - 27
   * - tbr_disp with tbr_egr, small
     - ``c_flow_second``, ``c_flow_engine``: a second RE, and the tracked RE from an engine, leave egress
     - smtbmc bitwuzla
     - cover, 30 cycles
     - pass
     - 25

Some assertions exist only to make induction close (``a_fifo_slot``,
``a_cmd_slot``, ``a_cmd_push_count``, ``a_pool_owned``). They are proved with
the others.

The list proofs run on the network as built, at both builds' list sizes and
full record widths, except the leaf merge of the large build (below). Each merge is checked one loop later, at the stage 1
registers of the same thread: every record of the merge input or output is
watched in turn, and it must appear in the new list no more often than it
came in, and less often only when the list is full and the record sorts at or
after the last kept entry. ``a_list_sorted`` is proved on its own, and the
three keep proofs take it as an assumption. The keep proofs also show that a
child's exact metric is not below its parent's, because the checker rebuilds
each E record with its own saturating add and the kept record must match it
bit for bit. ``a_expand_grows`` shows the same for the approximate metric on
the real tbr_srch_expand.

What the proofs leave out
-------------------------

The proofs are partial, and we rely on simulation for the rest:

- The leaf merge of the large build (16 + 4 into 16) is not proved. Its
  induction step was still undecided after 30 minutes with bitwuzla, so it
  stays out of ``make formal``. A second attempt with abc pdr was stopped
  at frame 5, without a result, after 17 minutes. The same network is
  proved at the small build's size.
- The engine proofs are bounded: 20 cycles in the small build (four loop
  passes of the first job) and 16 in the large build. At 24 cycles the small
  build ran past its 30-minute time-out on the shared machine. A planted
  fault in the pre-decision tie rule fails ``a_srch_predecision`` at cycle
  11, and ``srch_cover`` reaches a pre-decision from list A at cycle 15. We
  did not try induction on tbr_srch, because its stage registers would need
  invariants that tie each of them to its thread's lists. Jobs with a cap
  above 6 are not covered.
- ``a_srch_progress``, that a loaded job's result leaves within its bound
  while the consumer is ready, is checked in simulation only. The bound of a
  queued job is past the proof depth.
- The dispatch and egress proof is bounded at 16 cycles in the small build,
  where the first RE leaves the reorder buffer in cycle 10 (``flow_cover``),
  and at 12 cycles in the large build. Only the large build has two carriers,
  so the isolation of one carrier from the other's abort is shown over that
  short window only, and we ran no cover in the large build. Deeper runs did
  not finish in our time budget (the small build took 16 minutes to reach 18
  cycles on the shared machine).
- The tbr_ing progress proof is still bounded to 40 cycles after reset and
  covers descriptors of one RE only. Two attempts at an unbounded proof
  failed: abc pdr had not converged after 20 minutes (frame 27), and
  k-induction at depth 30 fails on an unreachable state of the descriptor
  queue model (``a_ing_pop_valid``). Closing it needs invariants that relate
  the parser state, the close-out index and the queue model.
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
