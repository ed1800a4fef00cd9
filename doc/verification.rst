Verification
============

Tiburon-MIMO is checked against one transaction-level reference model, the
bit-accurate C model in ``dv/model``. The model and the tests are written
from the interface and unit notes, and where the RTL and the model disagree,
the specification decides which one is fixed. Expected values come from the
model or from an independent floating-point reference, never from the RTL.
The tests themselves are listed in the test plan.

Testbenches
-----------

The top-level testbench (``dv/tb/tbr_tb.sv``) instantiates tbr_top of one
build, chosen by its file list, and runs one test of ``dv/tb/tbr_tests.svh``
per simulation (``+TEST=name``, ``+SEED=n``). It contains:

- an APB4 driver, which draws PPROT at random,
- an AXI4-Stream source, paced at a set RE rate or offered at a random rate,
- a sink that stalls at a random rate, in periodic stretches or on hold,
- a monitor that passes each completed access and accepted beat to the
  model and compares the output beats,
- the cover points of ``dv/coverage/tbr_cover.sv``, bound into tbr_top and
  its units, and a checker of the result selection bound into tbr_llr
  (``tbr_llr_watch``).

Stimulus comes from ``dv/tb/tbr_stim.c`` over DPI, which builds descriptors,
channel, covariance and RE beats, framing errors and stray beats from a
seeded generator. Source and sink timing use a second seeded generator.

The hardest units also have benches of their own, each built for both
builds except the SVA bench:

=========  ===================  ======================  ======================
Bench      Target               Under test              Reference
=========  ===================  ======================  ======================
QR         ``test-qr``          tbr_qr with tbr_rot     Model, float QR
           ``test-qr-tiny``
Whitening  ``test-irc``         tbr_irc                 Model, float whitening
Engine     ``test-srch``        tbr_srch with tbr_list  Model
LLR        ``test-llr``         tbr_llr                 Model
SVA        ``test-formal-sva``  Formal harnesses        SVA twins
Packing    ``test-model``       ``tbr_pack_check.sv``   tbr_pkg
=========  ===================  ======================  ======================

The unit notes of tbr_qr, tbr_irc and tbr_llr describe the floating-point
checks of their benches in their Verification sections.

All Verilator builds have assertions on. The top-level, QR, whitening,
engine, LLR and SVA benches are built with ``--x-assign unique
--x-initial unique`` and run with ``+verilator+rand+reset+2``, so no register
starts from a known value.

Reference model
---------------

The model takes one call per completed APB access, one per accepted input
beat and one at the end of each clock cycle, and returns the output of each
carrier in order as complete beats. The end-of-cycle call carries the three
rules that depend on the cycle. An ABORT write drops a header of its carrier
accepted in the same cycle, a counter or ``IRQ_STATUS`` clear keeps the
events of its own cycle, and a push sees the queue before that cycle's pops.

The model handles a beat completely when it is accepted, so some register
values lead or lag the RTL:

- ``CNT_SAT``, ``CNT_RANK``, ``CNT_CAP`` and causes 2 to 4 count an RE when
  the model outputs it, and equal the RTL's once the block has drained.
- Framing errors and causes 5 and 6 are counted at the beat, one cycle
  before the RTL shows them.
- ``ABORT`` always reads 0.
- A header that closes out queued descriptors takes them off the queue at
  once, where the RTL takes them one at a time, so ``QUEUE``, the full rule
  and ``CNT_FRAMING`` can differ during the close-out.

The per-unit functions of the model serve the unit benches. ``make
test-model`` checks the register map, the stream sequences, aborts and
events of the model, and its QR, rank rule and whitening against floating
point.

DPI boundary
------------

The model is compiled by gcc as C into one library, which the Verilator
build links, because Verilator would compile it as C++. The top-level
testbench calls ``tbr_dpi_model_new``, ``_reset``, ``_apb_write``,
``_apb_read``, ``_in_beat``, ``_clock``, ``_out_pop``, ``_irq`` and
``_re_flags`` (``dv/model/tbr_model_dpi.c``). The unit benches call
``tbr_dpi_qr``, ``tbr_dpi_search`` and ``tbr_dpi_llr`` with one record each.

Records of tbr_pkg cross the boundary as packed bit vectors. Word 0 holds
bits 31 to 0, and the first field of a struct is the most significant.
``dv/model/tbr_pack.c`` packs and unpacks the group, RE, QR, lattice RE, tag,
search, result and LLR records, so a change of a record in tbr_pkg must be
made there too. ``make test-model`` catches a mismatch in both builds. It
compares the fields and width of each record with tbr_pkg, and it forces
the generated DPI header into each C file, so a C signature that differs
from its import does not compile.

Within one cycle the monitor calls the model in this order:

#. An ``ABORT`` write that completes, after the model's output so far has
   been queued as expected beats.
#. A read that completes, compared ahead of the input beat, because a read
   returns the registers as they were before its cycle.
#. The accepted input beat.
#. Any other write that completes.
#. The end of the cycle, after which the model's new output beats are
   queued.

Rules of comparison
-------------------

The top-level monitor applies these rules in all tests:

- Output beats are compared per carrier, in order. TKEEP, TLAST, TID and
  TUSER must be equal, and TDATA must be equal in the bytes whose TKEEP bit
  is set. TKEEP must be set in contiguous low bytes. A beat of a carrier the
  build lacks fails.
- An abort appends a marker to the model's sequence of its carrier. The RTL
  output of that carrier up to the abort must be a prefix of the model's
  beats ahead of the marker. If the prefix ends inside a packet, the RTL
  closes it with one abort beat (TKEEP 0, TDATA 0, TLAST 1, TUSER bit 22
  and the symbol of the open packet), and an abort beat with no packet
  open fails. Beats behind the marker compare as usual.
- A beat offered under backpressure must stay unchanged until it is
  accepted (also ``a_out_stable``).
- TREADY, PREADY, TVALID and ``o_irq`` must be low in each reset cycle
  after the first.
- PSLVERR is compared on each access. Every access other than a ``PUSH``
  write with a ``PSTRB`` bit set must complete in its first access-phase
  cycle (``a_pready_first``), and such a ``PUSH`` may hold PREADY low for at
  most 16 cycles (``a_pready_bound``). Each test ends by printing the
  longest wait of any ``ABORT`` write, and fails if it is not zero.
- A read is compared under a mask. A plain read leaves out the fields whose
  timing the model cannot know, which are ``ABORT``, ``CNT_BLOCK``,
  ``CNT_FRAMING``, ``CNT_SAT``, ``CNT_RANK``, ``CNT_CAP`` and the
  ``IRQ_STATUS`` causes other than the reject cause. Tests compare these in
  full where their timing is settled.

At the end of a test the bench drains the output and fails after 20,000
cycles without a beat. All expected beats must have left and no packet may
be open. Writing the staging registers back must leave the counters alone.
The counters are then compared with the model in full, and ``CNT_SAT``,
``CNT_RANK`` and ``CNT_CAP`` also with the per-RE flags of the REs that
left, except on an aborted carrier. ``ABORT`` must read 0, and ``o_irq``
must be high when, and only when, a set cause of ``IRQ_STATUS`` is enabled
in ``IRQ_ENABLE``.

The checker bound into tbr_llr compares the result selection with the model
while the engines and tbr_disp drive it:

- At most one record is taken per cycle, and from the second cycle of reset
  on no ready meets a valid.
- A record that is not stale gives one refund in the next cycle and one LLR
  record in take order, both equal to what the model gives for the result.
  A stale record gives neither. A record is stale when the tag it is taken
  with has its stale flag set. The LLR record leaves with the flag set
  exactly when ``i_abort`` of its carrier pulsed from the take cycle until
  the cycle before it leaves.
- A requester held valid is served before any other is served twice, and
  never drops valid before it is served.
- Once tbr_egr has been ready for four cycles, a cycle in which a record is
  still waiting from the cycle before takes a record, so a backlog drains
  at one record a cycle.

A failed assertion counts as a test error. A test passes only when it exits
normally, prints ``TEST PASSED`` (the engine bench ``1 passed, 0 failed``)
and has counted no error. A cycle watchdog stops a test that runs past its
limit, and a test that runs past ``TEST_TIMEOUT`` (900 s) or
``LONG_TEST_TIMEOUT`` (3,600 s) fails as not finished. The unit benches
compare each record they take with the model bit for bit.

Formal verification
-------------------

We prove with SymbiYosys the properties that random simulation reaches least
often, such as sorted lists, order, nothing lost or duplicated, exclusive
ownership of reorder slots and engines, saturation, and progress within a
bound. Each unit sits in a harness in ``dv/formal`` that drives its inputs
freely under a few assumptions, with a checker in the harness or bound into
the unit. Where a property follows one entry, the solver chooses the entry.
A register that is never written starts at any value and keeps it, so the
proof covers every choice.

``make formal`` runs the proofs of ``FORMAL_PROOFS`` in
``dv/formal/unit.mk``, ``FORMAL_JOBS`` at a time, longest first. A proof
passes only when sby reports PASS. FAIL, UNKNOWN, ERROR and a time-out all
fail the target. The limit is ``FORMAL_TIMEOUT`` seconds of CPU time per
process, so that a proof sharing its core with other CI stages is not cut
short, and ``FORMAL_WALL_LIMIT`` seconds of wall time stops a proof that
hangs.

Yosys takes only one-expression assertions, so each property is written
twice in its harness, once in that form under ``FORMAL`` and once as
concurrent SVA. ``make test-formal-sva`` builds the harnesses in Verilator
with the SVA versions, and drives them on seeds 1, 2 and 3 with random
stimulus that keeps to the assumptions, which then act as assertions, and
with resets in mid-traffic. It fails if a property was never exercised, for
example if no tracked entry left a queue or no list evicted a record. For
the abort properties a run must also have seen each of these:

- an ``ABORT`` write, and in both tbr_cmd harnesses a followed record taken
  with its ghost stale bit set and another taken with it clear,
- a record count at its limit of 353 in the tbr_cmd_flight harness,
- an abort of tbr_ing during an open symbol, during a close-out and while a
  header waits,
- a stale LLR record leaving tbr_llr,
- a record taken and dropped by tbr_disp under the drop flag, and a stale
  record offered to tbr_egr,
- in the dispatch and egress harness, a record taken under the drop flag and
  a stale RE completed by the channel.

In the engine and dispatch harnesses the SVA versions are registered at the
clock edge and checked one cycle later, because Verilator samples some of
those expressions after the edge.

A clocked assertion is sampled at the edge that ends its cycle, so a run of
depth N checks cycles 0 to N - 2, cycle 0 being the first reset cycle. A
failure or cover that sby reports at step k happened in cycle k - 1. The
depths below are sby depths.

Environment
~~~~~~~~~~~

The assumptions are the guarantees of the neighbouring units, which these
proofs do not check:

- A proof starts in reset, and reset can return in any cycle.
- APB4 follows the protocol. An access phase follows its setup phase, and
  the address and data stay stable until PREADY.
- tbr_cmd is popped only while its head entry is valid.
- A record entering tbr_cmd_flight names a carrier of the build, a take
  names a carrier with a counted record, and the path holds at most 353
  records of one carrier. Records of one carrier are taken in the order they
  entered, as the path keeps each carrier's order. The RTL assertions
  ``a_carrier_range``, ``a_taken_counted`` and ``a_count_range`` check the
  first three in every simulation.
- Aborts are free inputs in every harness except tbr_cmd's, where they come
  from the ``ABORT`` writes. The drop flags of tbr_disp are free in the
  tbr_disp harness.
- The tbr_ing harness replaces tbr_cmd by a model of its queue that takes
  only descriptors tbr_cmd accepts, with num_re of one, and empties at an
  abort. Records leave tbr_ing with the ready inputs held high.
- An engine holds its result valid, and tbr_disp its bypass valid, until
  tbr_llr takes the record. The record itself is free while it waits.
- tbr_egr frees reorder slots in the order they were handed out, and only
  while one is held (tbr_disp_pool).
- The children of one expansion arrive at tbr_list sorted, as
  tbr_srch_expand produces them. The RTL assertion ``a_e_sorted`` checks
  this in all simulations.
- An engine job is legal (layers, QAM order, list length and carrier within
  the build), its cap is at most the harness's ``CAP_LIMIT`` (6), and it is
  held until loaded. Each load carries its own load number in the
  subcarrier field, so tags are unique. A job may be loaded with its stale
  flag set, and aborts and stalls of the result consumer come at will.

Two harnesses replace datapaths by stand-ins that allow any behaviour of
the real unit that the properties can see:

- The engine proofs use ``tbr_fv_srch_expand.sv`` in place of
  tbr_srch_expand. It keeps the real pipeline depth, child depth, leaf flag,
  QPSK children, tie keys and saturating child metric, and takes the
  increments from the solver in ascending order. Exact metrics are free, and
  residuals and paths pass through unchanged. No control decision of
  tbr_srch or tbr_list reads those fields.
- The dispatch and egress proof (``tbr_fv_flow``) replaces the engines and
  tbr_llr by a channel that holds ``CHANNEL`` REs (3). In any cycle it may
  complete any held RE, in any order. The LLR record goes to tbr_egr and
  the refund to tbr_disp in the same cycle, with the expansions used clamped
  to cap plus levels (none for the bypass). A held RE turns stale on an
  abort of its carrier, as in the engines and tbr_llr, and a stale RE gives
  its LLR record but no refund. The harness keeps tbr_cmd's drop count per
  carrier without the path behind it. An abort loads the count with a free
  value from 0 to 7, and each take of the carrier counts it down while it is
  not zero. Only QPSK REs are sent and their LLR bytes are zero, which keeps
  the byte packer small.

Proofs
~~~~~~

The proofs are those of ``FORMAL_PROOFS``, where a proof of one build
carries the build in its name (``cmd_small``), except the two tbr_fifo
proofs, ``ing`` and the covers. tbr_srch is proved with tbr_list and the
stand-in expansion, and ``flow`` is tbr_disp with tbr_egr (``tbr_fv_flow``).
"Sorted assumed" means that the order assertion of each list that the merge
reads (``a_list_a_sorted``, ``a_list_b_sorted``, ``a_list_e_sorted`` or
``a_list_leaf_sorted``) is turned into an assumption.
A one-pass proof starts from any sorted state and is unbounded by the
argument under List merges.

======================  =======  =================  ===========================
Proof                   Build    Engine             Method
======================  =======  =================  ===========================
``fifo_depth4``         DEPTH 4  smtbmc yices       k-induction
``fifo_depth3``         DEPTH 3  smtbmc yices       k-induction
``cmd``                 both     smtbmc yices       k-induction, depth 15
``cmd_flight``          both     smtbmc yices       k-induction, depth 2
``ing``                 small    abc bmc3           bounded, depth 40
``llr``                 both     smtbmc yices       k-induction, depth 2
``disp_pool``           both     smtbmc yices       k-induction
``disp``                both     smtbmc yices       k-induction
``egr``                 both     smtbmc yices       k-induction
``expand``              both     smtbmc bitwuzla    k-induction
``list_sorted``         small    smtbmc bitwuzla    k-induction
``list_sorted``         large    smtbmc boolector   k-induction
``list_a``, ``list_b``  small    smtbmc bitwuzla    one pass, depth 6
``list_leaf``           small    smtbmc bitwuzla    one pass, depth 6
``list_a``, ``list_b``  large    smtbmc bitwuzla    k-induction, sorted assumed
``list_stages``         large    smtbmc bitwuzla    k-induction, sorted assumed
``srch``                small    abc bmc3           bounded, depth 20
``srch``                large    smtbmc yices       bounded, depth 16
``srch_cover``          small    smtbmc yices       cover, depth 40
``flow``                small    smtbmc bitwuzla    bounded, depth 16
``flow``                large    smtbmc bitwuzla    bounded, depth 12
``flow_cover``          small    smtbmc yices       cover, depth 30
======================  =======  =================  ===========================

The properties are these:

- tbr_fifo, with 4-bit data. ``a_fifo_order``, the tracked entry leaves
  intact and at its turn. ``a_fifo_count``, the count equals pushes less
  pops. ``a_fifo_hold``, a stalled output holds.
- tbr_cmd. ``a_cmd_order``, ``a_cmd_count``, ``a_cmd_depth`` and
  ``a_cmd_view``, an accepted push leaves once and in order, with at most 8
  entries. ``a_push_bound``, a PUSH completes within 16 cycles.
  ``a_cnt_step``, ``a_cnt_hold`` and ``a_cnt_clear``, each counter adds its
  events, saturates at 0xFFFF_FFFF, holds there, and a write clears it.
- tbr_cmd's access timing and aborts. ``a_first_access``, every access
  other than a ``PUSH`` write with a ``PSTRB`` bit set completes in its
  first access-phase cycle, ``ABORT`` writes included. ``a_abort_named``,
  ``o_abort`` pulses exactly for the carriers that a completing ``ABORT``
  write names, in the cycle it completes. The other carrier is seen in the
  large build only.
- tbr_cmd_flight, in ``cmd_flight`` and ``cmd``. ``a_flight_count``, each
  count equals the harness's own count of records in less records taken,
  which stays between 0 and 353, so the count never wraps.
  ``a_flight_drop``, a record that the solver picks as it enters is
  followed to its take, and it is taken with ``o_lat_drop`` of its carrier
  equal to its ghost stale bit. An abort of its carrier sets that bit in the
  cycle the record enters or in any later cycle before the take.
- tbr_ing. ``a_ing_ready``, TREADY returns within 24 cycles.
  ``a_ing_pop_valid``, a descriptor is popped only when one is queued.
  ``a_ing_abort_fence``, after an abort of a carrier no RE of that carrier
  enters the RE buffer until a descriptor has been popped for a header
  accepted after the abort, so no RE of a job whose header came at or before
  the abort enters it.
- tbr_llr. ``a_llr_fair``, a held request is taken after at most
  NUM_ENGINES other transfers. ``a_llr_progress``, it waits at most
  NUM_ENGINES + 1 advancing cycles. ``a_llr_rate``, a transfer is due after
  an untaken request or a repeated offer of the last requester.
  ``a_llr_one_grant`` and ``a_llr_grant_request``. ``a_llr_refund``, a
  refund comes in the cycle after a take exactly when the record taken is
  not stale and names a carrier of the build. ``a_llr_stale_out``, an LLR
  record leaves with its stale flag set exactly when an abort of its carrier
  came from its take cycle to the cycle before it leaves.
- tbr_disp_pool. ``a_pool_exclusive``, a slot is never handed out while
  held, with ``a_pool_in_order``, ``a_pool_count`` and ``a_pool_held``.
- tbr_disp. ``a_disp_one_engine``, ``a_disp_engine_ready``,
  ``a_disp_one_route`` and ``a_disp_route_taken``, an RE goes to one ready
  engine or to the bypass.
- tbr_egr. ``a_egr_valid_hold``, ``a_egr_beat_stable`` and
  ``a_egr_reset_idle``, TVALID and the beat hold until accepted, and TVALID
  is low in reset.
- tbr_srch_expand. ``a_expand_grows``, no child metric is below its
  parent's.
- tbr_list. ``a_list_a_sorted``, ``a_list_b_sorted``, ``a_list_e_sorted``
  and ``a_list_leaf_sorted``, A, B, E and the leaf list are sorted
  (present records first, by metric and tie key) after each merge.
  ``a_list_a_kept``, ``a_list_b_kept`` and ``a_list_leaf_kept``, a merge
  (6 + 2 into 6 and 8 + 4 into 8 in the small build, 10 + 2 into 10 in the
  large) loses only records at or past the last kept entry of a full list,
  and duplicates none. The stage properties of the large leaf merge
  (16 + 4 into 16) are given under List merges.
- tbr_srch. ``a_srch_bound``, a thread expands at most cap + levels times.
  ``a_srch_predecision``, the pre-decided node is the least head of A, B and
  E. ``a_srch_fresh_start``, a job starts only if it is the latest load,
  was loaded with its stale flag clear and its carrier has not been aborted
  since, the cycle of the load included. ``a_srch_loaded_once`` and
  ``a_srch_result_once``, a result belongs to a loaded job and leaves once.
  ``a_srch_stale_result``, a result leaves with its stale flag set exactly
  when its job was loaded in or before the cycle of its carrier's last
  abort. ``a_srch_loaded_stale_dropped``, a job loaded with its stale flag
  set gives no result. The covers ``c_srch_predecided``, ``c_srch_tracked``
  and ``c_srch_stale_result`` reach a pre-decision from list A, the result
  of the tracked job and a result that leaves stale.
- tbr_disp with tbr_egr. REs of each carrier are numbered at three points:
  as tbr_disp takes them without the drop flag, as they leave its load stage
  and as they leave the reorder buffer. ``a_flow_order``, the followed RE
  leaves the load stage and the reorder buffer under its own number and
  with its own subcarrier. ``a_flow_once``, no RE leaves a point while none
  is outstanding there. An abort restarts only its own carrier's numbering,
  so a stale record let through at any point breaks these checks.
  ``a_flow_slot``, no two REs of a carrier that are not stale hold one
  reorder slot. In the large build either carrier can be aborted while the
  other runs. The covers ``c_flow_second`` and ``c_flow_engine`` reach a
  second RE, and the tracked RE from an engine, leaving egress.

Some assertions only help induction close. They are proved with the
others:

- ``a_fifo_slot``, ``a_cmd_slot``, ``a_cmd_push_count``, ``a_cmd_decode``,
  ``a_cmd_abort_fire`` and ``a_pool_owned``,
- for tbr_cmd_flight, ``a_flight_drop_count`` (no drop count exceeds the
  harness's count, and ``o_lat_drop`` is high exactly while the drop count
  is not zero) and ``a_flight_follow`` (the followed record is counted, and
  lies within its carrier's drop count exactly when its ghost bit is set),
- for tbr_llr, ``a_llr_owner``, ``a_llr_count`` and ``a_llr_turn`` of the
  arbitration, ``a_llr_inside`` (the stages and the output FIFO hold exactly
  the records taken and not stale that have not left, and no count of
  stale records exceeds them), ``a_llr_stale_order`` (the flag of each stage
  matches its place in the leaving order) and ``a_llr_fifo`` (the FIFO's
  pointers agree with its count, and the flag and carrier kept for its tail
  are those of its second entry).

List merges
~~~~~~~~~~~

The list proofs run on the network as built, at both builds' list sizes and
full record widths. Each merge is checked one loop later, at the stage 1
registers of the same thread. Each record of the merge input or output is
watched in turn. It must appear in the new list no more often than it came
in, and less often only when the list is full and the record sorts at or
after the last kept entry. The keep proofs also show that a child's exact
metric is not below its parent's, because the checker rebuilds each E record
with its own saturating add and the kept record must match it bit for bit.
``a_expand_grows`` shows the same for the approximate metric on the real
tbr_srch_expand.

The small build's keep proofs start from any state whose stage 1 lists are
sorted (``TBR_FV_ONE_PASS``), with the checker's history empty, and the
merge that leaves stage 1 in cycle 0 is checked when its thread returns in
cycle 4. A merge reads only its own thread's stage 1 registers and the
inputs of the loop, and the order assertions hold in every reachable state, so
one such pass covers the merges of all reachable states. These proofs are
therefore unbounded, although sby runs them as BMC.

The leaf merge of the large build does not close as a whole, neither by
k-induction nor as one pass, so it is proved by stage with the order
assertions as assumptions:

- ``a_list_insert_kept``. The column insertion keeps each record it takes
  in, except records at or past all records it keeps, and drops a record
  only when it keeps a full list.
- ``a_list_level2_kept``, ``a_list_level3_kept``. Each half-cleaner level
  only reorders its records.

The registers between the stages copy all records or mark them all absent,
and mark them absent on a finish or a drop where the whole-merge checker
stops watching. With the output sorted, its last entry is the greatest kept
record, so the three stage properties give ``a_list_leaf_kept``. This last
step is argued here and not checked by a tool. The whole-merge proof stays
in ``tbr_list.sby`` as task ``leaf_large``, outside ``make formal``. Planted
faults in the insertion and in a half-cleaner fail both the small build's
keep proofs and the stage proofs.

The A and B merge inputs are the whole list and its two new entries, less
the selected head. The merge drops its least record after the last level,
and that is the selected head only when the head sorts strictly before all
other records of its merge. The checker therefore checks a pass of A or B
only when its head was strictly least. The search selects such a head in
normal operation. In greedy completion it takes E1 whatever A holds, so the
A merge drops its least record in place of E1, which is harmless because A
is not read again in that mode. The SVA bench checks the engine for this,
since outside greedy completion each head it selects must be strictly least
(``a_srch_head_least``).

Bounded proofs
~~~~~~~~~~~~~~

The engine, dispatch and egress, and tbr_ing proofs are bounded, because
their state does not yield to induction within the time limit:

- Engine. A job of cap 1 and one layer can retire with its result in cycle
  13 (``srch_cover``), so the small build follows such a job to its end and
  longer jobs through their first four loop passes. ``a_srch_bound`` is
  reached only by jobs short enough to exhaust their cap within the depth,
  while ``a_srch_predecision``, ``a_srch_fresh_start``, the stale flags and
  the job accounting are checked on each pass that fits.
- Dispatch and egress. The first RE leaves the reorder buffer in cycle 9
  (``flow_cover``). Only the large build has two carriers, so the isolation
  of one carrier from the other's abort is shown over its shorter window
  only. That window does not reach a stale RE leaving the bypass register.
  With the bypass register's flag update changed from OR to AND (mutant
  M08), ``flow_large`` passes and ``flow_small`` fails ``a_flow_once`` at
  step 12.
- tbr_ing, in the small build with descriptors of one RE. A stall that
  starts by cycle 14 is followed past the 24 cycles that ``a_ing_ready``
  allows. abc pdr does not converge, and k-induction fails on an unreachable
  state of the queue model (``a_ing_pop_valid``). Closing it needs
  invariants that relate the parser state, the close-out index and the queue
  model.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

We rely on simulation for the rest:

- Induction was not tried on tbr_srch, because its stage registers would
  need invariants that tie each of them to its thread's lists. Jobs with a
  cap above ``CAP_LIMIT`` are not covered.
- ``a_srch_progress``, that a loaded job's result leaves within its bound
  while the consumer is ready, is checked in simulation only, because the
  bound of a queued job is past the proof depth.
- The last step from the stage proofs of the large leaf merge to
  ``a_list_leaf_kept`` is argued, not proved.
- The tbr_llr, tbr_disp and dispatch and egress proofs cover arbitration,
  routing, order, refunds and stale flags, not the data that is routed.
- No proof covers tbr_irc, tbr_qr or tbr_rot, or the arithmetic of the
  expansion other than the growth of the child metric. The tbr_cmd_flight
  proofs assume that the path from the RE buffer to tbr_disp keeps each
  carrier's order.
- The tbr_ing proof has one carrier, so its abort fence is checked with two
  carriers only by the RTL assertion ``a_abort_fence`` in simulation.
- The concurrent assertions inside the RTL are checked in simulation only,
  because Yosys does not take them.
- The SVA bench runs the small build only. It moves two tbr_cmd counters
  close to 0xFFFF_FFFF now and then, so saturation and clearing are seen in
  simulation too.

Mutants
-------

``dv/mutants/mutants.tsv`` is the mutant table. Each row is a one-line fault
on an RTL line drawn with ``shuf`` across the ten units by
``dv/mutants/draw.sh``, half of them in control logic, with the fault taken
from a fixed list of operators. A row holds the file, the line number and
text at the draw, the class, the old and new text, the test that catches it
and, for a waived row, the reason. The table follows these rules:

- It was committed before any run, and later draws only add rows.
- A row finds its line by the full original text, taking the occurrence
  nearest the recorded line where the text repeats, because other work
  moves lines.
- A row whose text is gone, or whose mutant no longer builds, fails
  ``make mutants`` until it leaves the table. No row leaves it for another
  reason.
- At most two survivors may be waived, each with its reason in the table.

``dv/mutants/run.sh`` applies a row to a copy of the tree, never to ``rtl/``
itself, and runs the row's test on the copy. The test is one of these:

- ``top:NAME[.BUILD][,NAME...]``, top-level tests run in turn until one
  fails, on the small build where the test list has them there,
- ``suite:top-small``, the small build's short tests until one fails,
- ``bench:UNIT/BUILD[:ARGS]``, one run of a unit bench, where
  ``formal/sva`` names the bench of the proofs' SVA twins,
- ``equiv`` or ``equiv:DEPTH``, a proof by ``dv/mutants/equiv.sh``,
- any other make target, such as ``test-qr``.

A mutant is killed when its test fails and its log shows the failure
(``TEST FAILED``, a failed assertion or ``%Fatal``, which includes the cycle
watchdog). A build error, a wall-clock time-out or a run with no verdict is
no kill, and it fails the stage. A top-level test that is a known issue catches nothing, so it is
skipped for the row. ``dv/mutants/equiv.sh`` runs Yosys's ``equiv_simple``
and ``equiv_induct`` on the original and the mutated unit in both builds,
over 4 cycles unless the row gives a depth. The signal that the mutated line
assigns is left unmatched, because it is the one expected to differ, so a
changed reset value or default is proved through the logic that reads it.
Cells that are identical in both copies are merged first (``opt_merge``),
which leaves most signals as one net. A merge never hides a difference. For
M01 and M11, both reset values, the equivalence passes do not close at any
depth, so they are waived with the reasons given in the table.

Each row runs against the quickest test that catches it, which for most
control faults in the units under proof is one seed of the SVA twin bench.
There is no unmodified copy. The first row of each binary builds it and
fills the compiler cache, and the other rows of that binary wait for it.
The copies are built without coverage, because no row reads coverage data,
and without Verilator's DFG pass, which would rename temporaries in the
class header and so recompile every C++ file for a one-line change. Rows
start longest first, and each result line gives the row's build time and
total time. The target fails when a row survives
without a waiver, more than two are waived, a row is lost, or nothing is
killed.

Results of ``make mutants``:

==========================  ==============================================
Outcome                     Mutants
==========================  ==============================================
Killed (23)                 M02 to M10, M12, M13, M15, M16, M18, M19, M22,
                            M23, M25, M26, M27, M29, M30, M31
Proved equivalent (5)       M14, M17, M20, M24, M28
Waived (2)                  M01, M11
Surviving                   none
==========================  ==============================================

M21 did not build and left the table, and M31 was drawn in its place.

Coverage
--------

The top-level testbench is built with Verilator line, branch and user
coverage unless ``COVERAGE=0`` is given, so each short test of ``make test``
leaves its own data file in ``build/cov/short``. ``make coverage`` runs the
short tests again only when their data are missing, come from another test
list, or are older than the RTL, the testbench or the cover points. The QR,
engine and LLR benches are built with coverage too, and each passing run of
``make test`` keeps its data file, so ``make coverage`` reruns a bench only
where its data are missing or older than its binary. It then merges the
data and reports each RTL file, the total and the cover points of the test
plan. The instrumented top-level builds skip Verilator's gate optimization
(``-fno-gate``), which took most of Verilator's time on them and leaves the
same coverage data, point for point. The long tests are
not run with coverage.

A line counts as hit when a block or branch body containing it ran, and a
branch is one direction of an ``if``, a case item or a conditional
operator. A line, branch or cover point counts as hit when any instance in
either build or in a unit bench hits it. Toggle coverage is not collected.

Lines are excluded only through ``dv/coverage/exclusions.txt``. An entry
names the file, the exact text of the first line, the number of lines (or
the ```ifndef`` block) and the reason. An entry whose line has moved or
changed fails the target instead of hiding another line. An exclusion
must be a line that cannot be reached or cannot be measured, such as checker
code, functions that run only at elaboration, arms that need 2^32 events or
a configuration no build has, and early returns inside an ``if`` or case
arm, which Verilator 5.052 never counts.

The target fails on any of these:

- line or branch coverage of the RTL below 90% (``COV_MIN``),
- a cover point named in the test plan that is never hit,
- an exclusion without a reason, one whose text matches no line, or one that
  excludes no measured line,
- a test that passed but left no data, or an RTL file changed while the data
  were taken,
- a unit bench that fails or does not build with coverage.

``build/cov`` keeps the merged data, an annotated copy of the sources and the
lines still missed (``gaps.txt``).

Accuracy
--------

The accuracy targets are measured on the C model, which the RTL matches bit
for bit, by ``make accuracy``, outside CI. Each vector is one RE with its
own channel (a group of one), taken through the model's whitening, QR,
rotation, pool, search and LLR stages in order. The pool runs as for a full
symbol of 3,276 REs at line rate, so each RE gets the cap that the pool would
grant it there. The large build is used with list 16, cap 64 and llr_shift
0.

Channel entries are i.i.d. CN(0, 1), symbols are the TS 38.211 Gray-mapped
QAM points of unit energy, and the SNR is Es/N0 per layer. H and y are
quantized to 2048 LSB per unit in the 4x4 runs. The error rate at 1e-2 is
read from a straight-line fit of log10 of the rate against SNR on a half-dB
grid, over the points between 3e-3 and 3e-2, each weighted by its error
count.

The references are floating-point C in ``dv/accuracy/tbr_ref.c``, written
apart from the model:

- exhaustive ML for 4x4 16-QAM over all 65,536 hypotheses, both through the
  triangular form and directly on H,
- exhaustive ML for two layers of 16-QAM (256 hypotheses),
- exact max-log LLRs by one depth-first search per bit, and an unbounded
  best-first list search,
- Cholesky whitening of H and y by the covariance.

Each run first checks the references against each other (max-log by search
against the exhaustive one, the list search against the depth-first one, the
two forms of exhaustive ML, the 2-layer ML against the search, and W C W^H
against the identity). Any disagreement fails the run.

The three checks are these:

- Vector error rate. For each of the seeds 1, 2 and 3 a coarse sweep from 8
  to 24 dB brackets the crossing, and a fine sweep at 0.5 dB steps measures
  it, with 60,000 vectors a point. The same vectors go through the model and
  exhaustive ML. The gap must be within 0.3 dB at every seed.
- Whitening. Two layers of 16-QAM are received on 4 antennas together with
  one 16-QAM interferer on its own CN(0, 1) channel, at 0, 10, 20, 30 and 40
  dB above the noise (INR), with 40,000 vectors a point. The covariance
  beats carry the true interference-plus-noise covariance of the RE, and the
  header carries the mean of its diagonal as sigma squared. The samples are
  scaled to 4096 LSB rms per antenna, as an AGC would set them, and none
  clips. The reference is exhaustive ML on the floating-point whitened H and
  y. The model runs with irc=1 and, for contrast, with irc=0 on the same
  vectors. The gap must be within 0.3 dB at every INR.
- LLR signs. At 4x4 64-QAM and 24 dB with llr_shift 3, the signs of the
  model's LLRs are compared with the exact max-log LLRs over 2,000 vectors,
  wherever the reference magnitude is above 1.0. At least 99% must agree.

A vector that the model gets wrong and ML gets right is put down to the
first cause that applies:

- rank, a layer was flagged and erased,
- rounding, the ML point is not the best point on the model's own R and
  y-hat (the MMSE term removed, as tbr_llr does),
- cap hit, the ML point is not among the leaves and the search hit its cap,
- missed, the ML point is not among the leaves without a cap hit,
- rescoring, the ML point is among the leaves but not chosen.

The run prints, for each cause, the gap that would remain without the
vectors of that cause. The causes overlap, so these figures do not add up.

Results of ``make accuracy`` on the current model, in which the QR record
carries the group shift of G in a field of its own. All ten checks passed:

=====  ========  ==========  ========  ================================
Seed   ML (dB)   Model (dB)  Gap (dB)  Gap without rank, cap hit,
                                       rounding, rescoring (dB)
=====  ========  ==========  ========  ================================
1      15.42     15.60       0.18      0.13, 0.05, 0.11, 0.16
2      15.37     15.56       0.19      0.15, 0.05, 0.13, 0.18
3      15.38     15.55       0.17      0.13, 0.05, 0.10, 0.15
=====  ========  ==========  ========  ================================

No vector was missed without a cap hit, so any loss from the approximate
squares shows up as cap hits, and the caps granted at line rate are the
largest single loss.

=======  ========  ===========  ========  ===========
INR dB   ML (dB)   irc=1 (dB)   Gap (dB)  irc=0 (dB)
=======  ========  ===========  ========  ===========
0        14.88     14.89        0.01      17.05
10       15.84     15.84        0.00      24.56
20       16.07     16.08        0.01      above 30
30       16.06     16.08        0.02      above 30
40       16.05     16.07        0.03      above 30
=======  ========  ===========  ========  ===========

No group loaded the pivot floor and no sample clipped. The run covers one
covariance scale, and the tbr_irc bench covers the rest of the input range.
Of the LLR signs, 47,889 of 47,969 agree (99.83%), and none of the counted
LLRs is zero.

Continuous integration
----------------------

``make ci`` runs six stages side by side, each into its own log in
``build/ci``: lint, elab, formal, test, coverage and mutants. The two
top-level testbenches are built alongside lint, elab and formal, after the
testbench's C library. The mutant stage starts once that library is built,
because its copies share it. The test stage
waits for both testbenches, and coverage waits for the test stage. All
stages run even when one fails. The closing line counts the tests and
adds one failure for each other stage that failed.

``JOBS`` is the number of cores, capped at one per 3 GB of memory, and a
stage uses up to ``JOBS`` processes, so on a small machine the stages share
the cores instead of waiting for each other. ``make test`` runs the unit
targets ``JOBS / 2`` at a time beside the top-level tests.

CI time
~~~~~~~

Each stage of ``make ci``, and each testbench build, records its wall time
and the CPU time (user and system) of everything it ran, and ``make ci``
prints them with the total wall time, ``JOBS``, the core count and the sum
of the CPU times. Because the stages overlap, their wall times add up to
more than the whole. The CPU sum divided by the core count is a lower bound
on the wall time of a machine with fewer cores.

``.ci/run`` on a clean clone of commit 0d718d0, pinned to two cores
(``taskset -c 0,1``, so ``JOBS=2``) with an empty ``HOME`` and nothing else
running on the machine, took 2,143 s (35.7 minutes) and 4,283 CPU seconds,
with 124 passed, 0 failed and the 5 known issues failing as listed. Release
1.0 took 2,359 s (39.3 minutes) and 4,668 CPU seconds the same way. The aim
is half an hour and the limit 120 minutes:

============================================  ==========  ========
Stage                                         CPU (s)     Wall (s)
============================================  ==========  ========
``make lint``                                 38          182
``make elab``                                 108         460
``make formal``                               1,218       2,142
``make tb-small``                             292         779
``make tb-large``                             576         1,022
``make test`` (unit benches and top level)    739         1,097
``make coverage`` (unit benches included)     8           12
``make mutants``                              1,299       1,951
============================================  ==========  ========

The top-level testbench is compiled at ``-O1`` except the file that holds its
initial process (``TB_OPT`` in the Makefile), which makes the top-level tests
about ten times faster than at ``-O0`` for a third more compile time of the
large build. ``make formal`` sets the wall time. Its longest proof,
``list_stages_large``, took 1,603 s of wall time and 375 s of CPU beside the
other stages.
