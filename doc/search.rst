Search engine
=============

An engine (``tbr_srch``) searches four REs at a time, one per thread, with the
modified Dijkstra search of Kim and Park ("Implementation of a High-throughput
and Area-efficient MIMO Detector Based on Modified Dijkstra's Search",
Sections III and IV), extended to a list of leaves. The four threads take
turns in a 4-stage loop, so every cycle one thread enters stage 1 and every
thread expands one tree node per pass of four cycles. The candidate lists,
leaf list and bitonic merge networks sit in ``tbr_list``. The search is
specified here bit for bit, so that the reference model can be written from it
alone.

Everything below is exact integer arithmetic. Nothing is rounded except where
a right shift is stated, and nothing saturates except the metrics.

The search
----------

Lattice and levels
~~~~~~~~~~~~~~~~~~

A job (``search_t``) gives the layer count ``L = tag.layers`` (1 to the build
maximum), the bits per QAM symbol ``Q = tag.qam`` (2, 4, 6, 8 or 10, at most
the build maximum), the leaf list length ``list = tag.list`` (1 to
``LEAF_MAX``) and the cap (1 to 64). ``y_hat[k]`` and ``r_off[k][j]`` are
complex and ``r_diag[k]`` is real, all s16 with 6 fraction bits. Only
``r_off[k][j]`` with ``k < j < L`` and layers below ``L`` are used.

The PAM alphabet has ``M = 2^(Q/2)`` odd integers from ``-(M-1)`` to ``M-1``.
A layer symbol is ``s_k = s[2k] + i s[2k+1]``, where ``s[l]`` is the PAM
symbol of real level ``l``. There are ``levels = 2L`` levels. The search
decides them from the last layer down, real part before imaginary part, so a
node at depth ``d`` (``d`` levels decided) is expanded at level

``l(d) = 2 (L - 1 - floor(d/2)) + (d mod 2)``

that is, in layer ``k = L - 1 - floor(d/2)``, real part for even ``d`` and
imaginary part for odd ``d``. Children at depth ``2L`` are leaves.

The diagonal used by the engine is ``r_k = max(r_diag[k], 1)``, so a zero or
negative diagonal from the QR acts as one LSB.

Residuals
~~~~~~~~~

A node carries the complex residual of the layer it is in,

``b_k = y_hat[k] - sum over j = k+1 .. L-1 of r_off[k][j] * s_j``

computed exactly in units of 2^-6 (s16 times an integer symbol, no
rounding). The magnitude of each part stays below 2^23, so the RTL holds it in
s24 and it never saturates. The root has depth 0 and residual
``b_(L-1) = y_hat[L-1]``. A child made at an even depth keeps its parent's
residual. A child that completes layer ``k`` (odd depth of the parent) with
``k > 0`` gets ``b_(k-1)`` from its own path.

The part in use at depth ``d`` is ``b = Re(b_k)`` for even ``d`` and
``b = Im(b_k)`` for odd ``d``.

Children
~~~~~~~~

The children of a node take the ``C`` PAM values nearest to ``b / r_k``,
where ``C = 2`` for QPSK and ``C = 4`` otherwise. The engine finds them by
comparison, never by division. With ``a = |b|`` and ``neg = (b < 0)``:

#. ``q`` is the number of ``j`` in ``1 .. M-1`` with ``a >= j r_k``. The
   multiples ``j r_k`` are exact.
#. ``v0 = 2 floor(q/2) + 1`` and ``out = q mod 2``.
#. The folded values ``v`` are, in child order:

   ==========================================  ============================
   Case                                        Folded values, child 0 to 3
   ==========================================  ============================
   QPSK (``M = 2``)                            ``1, -1``
   ``v0 = M-1``                                ``v0, v0-2, v0-4, v0-6``
   ``out = 1`` and ``v0 + 4 <= M-1``           ``v0, v0+2, v0-2, v0+4``
   ``out = 1`` and ``v0 + 4 > M-1``            ``v0, v0+2, v0-2, v0-4``
   ``out = 0``                                 ``v0, v0-2, v0+2, v0-4``
   ==========================================  ============================

   The rows are tried from the top.
#. The symbol of child ``c`` is ``s = -v`` when ``neg`` and ``s = v``
   otherwise.

This is the Schnorr-Euchner order. The children come in ascending
``|b - r_k s|``. Where two children are equally far from ``b`` (``b`` exactly
on a decision boundary or exactly on a symbol), the one with the larger
``|s|`` comes first, and for equal ``|s|`` (only when ``b = 0``) the positive
one comes first.

Increments and metrics
~~~~~~~~~~~~~~~~~~~~~~

Each child has the error ``e = b - r_k s`` (exact, s25) and ``p = |e|``. Two
increments in the metric format (u24 with 4 fraction bits) follow:

* exact: ``inc_x = min(floor(p^2 / 256), 2^24 - 1)``
* approximate: ``inc_a = min(floor(Z(p) / 256), 2^24 - 1)``, where ``Z(p)``
  inserts a zero between adjacent bits of ``p``, that is, bit ``n`` of ``p``
  moves to bit ``2n`` (reference paper, Section IV.B)

The shift by 8 takes a square of 6-fraction-bit values to 4 fraction bits.
For ``p >= 2^16`` both increments saturate.

A node has an approximate metric and an exact metric. The root has 0 for both.
A child has ``min(parent + inc, 2^24 - 1)`` for each, using its own kind of
increment. The search compares approximate metrics only. The exact metric is
carried to the leaves for ``tbr_llr``.

Order and tie key
~~~~~~~~~~~~~~~~~

Every comparison in the engine (merges, selection, leaf eviction) uses one
total order: approximate metric first, then the tie key, smaller first. The
tie key of a child is ``4 i + c``, where ``i`` is the 0-based number of the
expansion that made it (counting every expansion of the search, greedy ones
included) and ``c`` its child index above. The root has tie key 0. Keys are
unique within a search because a search makes at most 72 expansions, so they
fit in 9 bits. Children come out sorted in this order, because their
increments never decrease along the child order.

Lists
~~~~~

A search keeps three candidate lists, each sorted in the total order, and a
leaf list:

* A and B, at most ``LIST_AB`` entries each (10 large, 6 small)
* E, the non-leaf children of the previous expansion (at most 4)
* the leaf list, at most ``list`` leaves

At the start, A and B are empty, E holds only the root and the leaf list is
empty.

Iteration
~~~~~~~~~

Expansion ``i`` (``i = 0, 1, ...``) takes these steps. The next best node is
known before the expansion starts (see the pre-decision below).

#. The current best node ``cb`` is the head of A, B or E named by the previous
   pre-decision. For ``i = 0`` it is the root.
#. Its children are formed as above.
#. A becomes the first ``LIST_AB`` entries of the merge of A and E1, E3, and
   B the first ``LIST_AB`` entries of the merge of B and E2, E4, with ``cb``
   left out of both. The worst entries are evicted, and absent entries of E
   are skipped.
#. If the children are leaves, E becomes empty and the children are held as
   new leaves. Otherwise E becomes the children.
#. The termination test below is applied, with the leaf list as it stood
   before this expansion's new leaves.
#. The new leaves are merged into the leaf list, which keeps its first
   ``list`` entries.

The pre-decision names the head of the new A, B or E that is smallest in the
total order. The engine computes it while the expansion runs, from the
metric differences of the heads to ``cb`` (reference paper, Section III.B,
equations 11 and 12). With ``P1`` the first child:

* ``cb`` from A: the next is the least of A2, B1, E1 and P1
* ``cb`` from B: the next is the least of A1, B2, E1 and P1
* ``cb`` from E: the next is the least of A1, B1, E2 and P1

Here A, B and E are the lists before step 3. When the children are leaves,
P1 is not a candidate. Metric differences to ``cb`` never go negative, and P1
carries the newest tie key, so P1 is chosen only when its increment is
strictly smaller than the least difference of the others. This always gives
the true minimum of the new lists, so a model may take the minimum directly.

Termination
~~~~~~~~~~~

After expansion ``i`` the search stops at the first of these that holds:

#. No candidate is left in A, B and E. ``cap_hit`` is 0.
#. The leaf list held ``list`` leaves before this expansion, and the smallest
   candidate left has an approximate metric greater than or equal to that of
   the last of those ``list`` leaves. ``cap_hit`` is 0.
#. ``i + 1 >= cap``. ``cap_hit`` is 1.

Note that the test does not see the leaves of the current expansion. A search
can therefore run one expansion more than it needed, and the RTL and the model
must both do so. The new leaves of the stopping expansion are still added to
the leaf list (step 6).

Greedy completion
~~~~~~~~~~~~~~~~~

When the search stops on its cap and the leaf list is still empty after step
6, the search finishes greedily by successive cancellation. It expands the
smallest candidate left (the pre-decided one), then always the first child of
the last expansion, one level per expansion, until an expansion makes leaves.
All the children of that last expansion go into the leaf list, in child
order, which keeps the first ``list``. Greedy expansions take tie keys like
any other, and lists A and B play no further part.

Result
~~~~~~

``result_t`` carries:

=============  ==========================================================
Field          Content
=============  ==========================================================
``tag``        The job's tag, unchanged
``count``      Leaves in the leaf list, 1 to ``list``
``leaves``     Leaf list in the total order. Entries from ``count`` up
               are all zero
``cap_hit``    Search stopped on its cap (rule 3), greedy or not
``used``       Expansions made, greedy ones included
``cap``        The job's cap, unchanged
=============  ==========================================================

A leaf holds its path by level (``path[l] = s[l]``, levels from ``2L`` up
zero), its approximate and exact metrics and its tie key. ``used`` is at most
``cap + levels - 1``, because greedy completion starts at depth 1 or more.

Stage plan
----------

Each thread holds one context, which moves through the four stage registers
with it. The lists of a thread therefore travel with the thread, and the
merge networks are spread over the stages that it passes. A second set of
registers per thread holds its job (``y_hat``, ``r_diag``, the entries of
``r_off`` above the diagonal, tag and cap).

=====  ========================================  ================================
Stage  In the loop                               Beside the loop
=====  ========================================  ================================
1      Start a pending job in an idle context.   First A and B merge level. Exact
       Select ``cb`` by the last pre-decision.   metrics of E. Leaf column
       Select ``r_k`` and the row                insertion
       ``r_off[k-1]`` of the next layer.
       Differences of the other heads to ``cb``
2      Form ``a`` and the multiples ``j r_k``    Second merge level. Leaf merge
       by shift-and-add, and compare ``a`` with  level at distance 2. Products of
       every multiple, giving ``q``. Least of    the ``cb`` path for ``b_(k-1)``
       the other heads                           and the adder tree of the
                                                 partial residual
3      Child symbols from ``q``. Child errors    Third merge level. Leaf merge
       ``p`` from the selected multiples         level at distance 1, worst leaf
                                                 and the leaf write of the result
                                                 buffer. ``r_off[k-1][k]`` times
                                                 each child symbol
4      Zero-insertion increments. Pre-decision   Fourth merge level (large
       and termination test                      build) and removal of ``cb``.
                                                 Exact squares. Child metrics
                                                 and residuals. Retire
=====  ========================================  ================================

Stage 1 only selects. The layer of ``cb`` follows from the depth of the
selected head and is known late in the cycle, so every product that needs the
layer (the multiples ``j r_k`` and the products of the path) is formed from
registered operands in stage 2. The node select reads the context registers
only (``busy`` and ``next``). A job that starts in an idle context takes the
root, and an idle context that starts nothing is never written, so the stale
flag of the pending job stays off the select. The pending register takes the
job record whenever it is free or starting, and its valid flag alone follows
the accepted load, which keeps the stop decision of stage 4 off the enable of
the record.

The error magnitudes need no absolute value, because ``q`` tells the sign of
``a - v r_k`` for every child. The exact square of each child is a 16x16
product in stage 4. Its sum with the parent's exact metric is formed in the
next pass, when E is read, because that sum is never compared. The
termination test compares the first child's increment with the gap from
``cb`` to the worst leaf, which stage 4 forms from registers while the
increment is made, and that comparison is the last term to enter
``o_load_ready``.

Merges
~~~~~~

The A and B merges are bitonic. The list (ascending), absent padding and the
two new entries (descending) form a bitonic sequence of 16 in the large build
(8 without padding in the small build), which is merged in 4 (3) levels, one
per stage. The new entries are E1 and E3 for A and E2 and E4 for B.

The current best is not taken out at the input. It is the least record of the
merge that it belongs to (A for ``cb`` from A or from E, since E1 goes to A,
and B for ``cb`` from B), so the merge runs on the whole list and the new list
is taken from the second entry of its result. The select of stage 1 and the
``busy`` flag therefore reach the merges only as registered flags, which act
after the last level together with the clearing of an idle or starting
context. In greedy completion ``cb`` comes from E without being the least entry
of A, but A and B are not read again in that mode.

Both inputs of a merge are sorted, so many compare-exchanges have a known
outcome: a list entry against a later list entry, and any record against
padding. The networks are built without them. Of the 32 compare-exchanges per
list in the large build, 16 remain (2, 2, 6 and 6 by level), and the stage
registers hold only the 12 positions that are not padding.

The leaf merge first keeps the lesser of leaf ``LEAF_MAX - 1 - n`` and new
leaf ``n`` and then sorts the bitonic result in 4 (3) levels. The keep step
and the levels at distances of 4 or more move new leaf ``n`` only within the
column of leaves 4 apart that ends at leaf ``LEAF_MAX - 1 - n``. Stage 1
evaluates them at once, comparing each new leaf with every leaf of its column
and inserting it there, with the largest record of the column dropped.
Stages 2 and 3 run the levels at distances 2 and 1. The leaf list in the RTL
always keeps ``LEAF_MAX`` leaves, and ``count`` and the output mask apply
``list``.

A thread that stops hands its result over in its next pass, which is also
the first pass of the job that replaces it. Stages 1 to 3 of that pass merge
the last new leaves and write the leaf list into the result buffer. A leaf is
written when it is present and its index is below ``list``, which is the same
mask as ``count`` because absent leaves sort last. A new job never makes
leaves in its first pass, because ``levels >= 2``.

Timing
~~~~~~

``make synth-engine`` synthesizes one engine of the large build with Yosys
(``read_slang``, ABC mapping to the ASAP7 RVT slow-corner libraries with a
2,712 ps target and ABC's own buffering) and times the netlist with OpenSTA at
368.64 MHz. The clock is ideal, there are no wire parasitics, and inputs and
outputs have zero external delay. The engine has 127,567 cells, 29,736 of them
flops.

``make place-engine`` takes that netlist through OpenROAD. It removes the
synthesis buffers, places the cells at 40% utilization and 50% density, runs
``repair_design`` and two passes of ``repair_timing``, and times the result
at the slow corner with parasitics estimated from placement. The clock is
still ideal and nothing is routed. Buffer removal inside ``repair_timing`` is
skipped, because it crashes the OpenROAD build that we use. The target reuses
a netlist that is newer than the RTL and the synthesis scripts.

We measured both targets at 2,712 ps on commit fd4aadb, which holds the RTL
described here.

==========================================  =========  =====================  ==========================
Run                                         Commit     Worst slack            Failing endpoints
==========================================  =========  =====================  ==========================
``make synth-engine``                       fd4aadb    +0.78 ns               none
``make place-engine``                       fd4aadb    +0.0005 ns             none
==========================================  =========  =====================  ==========================

Before placement the worst path runs from the result buffer read pointer
(``buf_rd_r``) back into itself. ABC does not buffer a flop output, so that
flop drives its 1,760 loads alone and takes 1.37 ns. The stage 4 drop flag of
a list (``s4_drop_r``) selects on all 1,580 bits of the list, so ``tbr_list``
keeps one copy of it for every ``DROP_SPAN`` (two) entries. No copy drives
more than 631 inputs, and the worst path from the copies keeps 1.61 ns. The
worst path through logic is the adder tree of the partial residual in stage 2,
with 0.85 ns of slack. The list merges keep at least 1.28 ns. ``o_load_ready``
settles 1,490 ps after the clock, and no path reaches it from ``i_abort``.

The placed engine meets 2,712 ps at the slow corner with 0.5 ps to spare.
Before ``repair_timing`` 118 endpoints failed, by up to 394 ps, and the
repair resized 31 cells and left none failing, so the margin is that of a
repair that stops once every endpoint is met, not a measure of headroom.
Any logic added to the engine must be placed and timed again.

Area
~~~~

``make synth-engine`` ends with the flops of the netlist counted by part. A
flop is named by the net on its output, and where that net carries the name of
a wire that the register drives unchanged, the alias is counted with the
register. Large build:

=============================================  ======
Part                                            Flops
=============================================  ======
List A (stage 1)                                1,580
List B (stage 1)                                1,580
List E with the parent's exact metric             584
Leaf list (stage 1)                             1,696
A and B merge registers, stages 2 to 4         11,393
Leaf merge registers, stages 2 to 4             5,113
Job records, per thread (``job_r``)             1,788
Job record read ahead (``job_next_r``)            391
Pending register                                  448
Tag and cap of stage 4                             63
Result buffer                                   3,518
Expansion pipeline                              1,522
Contexts                                           60
Total                                          29,736
=============================================  ======

The merge registers of A and B hold 12 records per list and stage, where they
held 16 before (4 padding records). A job record keeps the 6 entries of
``r_off`` above the diagonal instead of all 16. The result buffer holds two
entries of 1,756 bits. A leaf list of 16 leaves is 1,696 flops wherever it is
held, and the leaf merge registers add only the key of the worst leaf (25
flops), so they carry no padding.

Ports and handshakes
--------------------

====================  ====  =========================================================
Port                  Dir   Description
====================  ====  =========================================================
``i_abort``           in    Abort pulse per carrier, from a register of tbr_cmd
``i_load_valid``      in    A job is offered
``o_load_ready``      out   The pending register is free (or its job starts in this
                            cycle) and another context is idle or stops in this cycle
``i_search``          in    The job (``search_t``)
``o_result_valid``    out   The oldest entry of the result buffer is complete
``i_result_ready``    in    ``tbr_llr`` takes the result
``o_result``          out   The result (``result_t``)
====================  ====  =========================================================

A loaded job waits in the one pending register and starts at stage 1 in the
next idle context, which is at most four cycles away. ``o_load_ready``
depends combinationally on the stop decision of the thread in stage 4, so a
thread that stops is replaced in its very next pass when ``tbr_disp`` answers
in the same cycle. A context passes stage 1 idle only while no job is
pending.

A stopping thread reserves an entry of the result buffer and is free at once.
The buffer has two entries in the large build and four in the small build, so
that it stays within 4,096 bits of flops. When every entry is taken, the
thread keeps its context and retries in each later pass. These waiting passes
make no expansion and do not count in ``used``. Results leave in the order the
threads stopped. The signal ``result_wait`` inside the engine is high in
stage 4 of every such waiting pass (a thread that would stop, finds the buffer
full and is not stale). The testbenches observe it there, as
``g_engine[i].u_srch.result_wait`` at the top level, to count the passes lost
to a full result buffer.

A reset discards every thread, the pending job and the result buffer. While
``i_rst_n`` is low, ``o_load_ready`` and ``o_result_valid`` are low, and the
first cycle after reset accepts a job.

A result is valid 4 ``used`` + 4 cycles after its job was loaded, when the
idle context reaches stage 1 in the next cycle. Waiting for an idle context
adds up to 3 cycles, and a full result buffer adds its own wait.

Aborts
~~~~~~

A pulse of ``i_abort`` in cycle t makes every job of that carrier that the
engine holds at the end of cycle t stale from cycle t+1 on. The engine keeps
the flag in ``tag.stale`` of every register that holds a tag:

* the pending register
* the job record of each thread and its two read-ahead copies, the job for
  stage 1 (``job_next_r``) and the tag for stage 4 (``job4_tag_r``)
* each entry of the result buffer

A flag is set at the end of every cycle in which ``i_abort`` of its carrier is
high. A tag that is taken from ``i_search`` or copied from another register is
written with its flag ORed with ``i_abort`` of its carrier in that cycle, so a
job loaded in the cycle of the pulse is stale as well. A job that arrives
with ``tag.stale`` set is stale too, although tbr_disp never sends one. A tag
whose carrier is not built counts as stale.

* A stale pending job is dropped and never starts.
* A stale thread stops in its next stage 4 with no result. It frees its
  context at once, even when the result buffer is full.
* A result already in the buffer still leaves, with ``tag.stale`` set, and
  tbr_llr discards it. The flag can rise while the result waits at the
  output, so it is the one bit of ``o_result`` that may change while
  ``o_result_valid`` is high and ``i_result_ready`` is low.

Every stale decision reads a register, so there is no path from ``i_abort``
to ``o_load_ready`` or to any other output. A carrier can be aborted in any
cycle, and the other carrier's jobs are not affected.

Checks
------

The modules end with these assertions:

* a child's approximate and exact metrics are never below its parent's
* A, B, E and the leaf list are sorted in the total order after every merge
* the selected node equals the least head of A, B and E, found by a direct
  comparison
* every thread stops within ``cap + levels`` expansions
* an idle context passes stage 1 only when no job is pending
* the load and result handshakes hold their data while valid is high and
  ready is low, except for the result's stale flag, which can rise there but
  never falls
