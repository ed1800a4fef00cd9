LLR unit
========

tbr_llr turns the leaf list of a finished search into the 8-bit max-log LLRs
of one RE. It takes one RE a cycle, either an engine's ``result_t`` or an
erased RE's ``re_tag_t`` from the bypass, and hands one ``llr_rec_t`` a cycle
to tbr_egr. The datapath is a fixed pipeline with no loop and no state
between REs, so the LLRs of an RE depend on its own record alone.

The engines rank leaves by the MMSE metric of the augmented lattice. For a
PAM path s that metric equals the ML distance plus c_M^2 ||s||^2 (in
noise-normalized units), so we rescore every leaf by subtracting that term
exactly as defined below, pick the best leaf, and take each bit's LLR from the
best leaf that disagrees with it on that bit.

Ports
-----

=====================  ===  ============================  ==========================================
Port                   Dir  Type                          Description
=====================  ===  ============================  ==========================================
``i_clk``              in   logic                         Clock
``i_rst_n``            in   logic                         Synchronous reset, active low
``i_abort``            in   ``[NUM_CARRIERS]``            One-cycle abort pulse per carrier
``i_result_valid``     in   ``[NUM_ENGINES]``             Engine e has a finished search
``o_result_ready``     out  ``[NUM_ENGINES]``             Engine e may transfer its result
``i_result``           in   ``result_t [NUM_ENGINES]``    Finished searches
``i_bypass_valid``     in   logic                         An erased RE is offered
``o_bypass_ready``     out  logic                         The bypass may transfer its RE
``i_bypass``           in   ``re_tag_t``                  Tag of the erased RE
``o_refund_valid``     out  logic                         One-cycle pulse, ``o_refund`` is valid
``o_refund``           out  ``refund_t``                  Carrier, reorder slot, slots used
``o_llr_valid``        out  logic                         An LLR record is offered
``i_llr_ready``        in   logic                         tbr_egr takes the record
``o_llr``              out  ``llr_rec_t``                 LLRs of one RE in output order
=====================  ===  ============================  ==========================================

Input and refund
----------------

The engines and the bypass form ``NUM_ENGINES + 1`` requesters, the bypass
being the last. One requester owns the port at a time. The owner for the next
cycle is chosen from the valids of this cycle, so ``o_result_ready`` and
``o_bypass_ready`` come from flops, and no input reaches them
combinationally. The owner's ready is high in every cycle in which the
pipeline advances, whether or not the owner offers a record. A record is
taken when its valid and ready are both high, and a ready without its valid
takes nothing. The pipeline advances when its last stage is empty or the
output FIFO has room, which depends on flops alone.

The owner changes as follows:

* An owner that offers a record and is not taken, because the pipeline
  stalls, keeps the port.
* After a transfer the port moves, round-robin from the owner, to the next
  requester that offers in that cycle. When no other requester offers, the
  owner keeps the port, so a single requester can send a record every cycle.
* An owner that does not offer passes the port to the next requester that
  offers, round-robin from the owner, whether or not the pipeline advances.
* After reset no requester owns the port, and the first choice goes to the
  lowest-numbered requester that offers.

The unit therefore takes a record in every advancing cycle that follows a
cycle in which a record went untaken, and in every advancing cycle in which
the requester of the last transfer offers again. The cost of the registered
choice is one cycle for a record that arrives while the port sits with a
requester that does not offer. Under sustained load from several requesters
there is no gap. A held record is taken after at most ``NUM_ENGINES``
transfers of other requesters, and it waits at most ``NUM_ENGINES + 1``
advancing cycles. The cycle bound is one above the transfer bound because the
first choice after reset takes a cycle without a transfer.

Reset empties the pipeline and the output FIFO and clears the owner. The
readies are low from the first clock edge of reset on. In the first cycle of
reset the owner's ready can still be high, because it comes from a flop, but
the unit takes no record while ``i_rst_n`` is low. tbr_srch holds its valid
low during reset, so only an erased RE from tbr_disp can meet that ready. It
is dropped, which is harmless because tbr_disp clears its bypass register in
the same reset.

A record offered with ``tag.stale`` set, or with a ``tag.carrier`` that is
not built, is taken and dropped. It produces neither an LLR record nor a
refund.

Every other record produces exactly one ``llr_rec_t`` and one refund. The
refund is pulsed in the cycle after the record is taken. It carries
``tag.carrier``, ``tag.slot`` and ``used`` of the result, or zero for an
erased RE from the bypass. The refund has no handshake, and it reaches
tbr_disp before the RE's LLR record can leave tbr_egr.

Aborts
------

An ``i_abort`` pulse of a carrier in cycle t makes every record of that
carrier that is in the unit at the end of cycle t stale, the one taken in
cycle t included. We keep a stale flag beside the tag of every pipeline
stage, and the flag travels with the record:

* A record taken in cycle t gets the flag ``i_abort`` of its carrier in
  cycle t. Its ``tag.stale`` was clear, or it would not have been taken.
* A flag is set in every cycle in which ``i_abort`` of its record's carrier
  is high, whether the pipeline advances or not, and it is never cleared.
* The output FIFO cannot rewrite an entry, so the flags of its two entries
  are kept in flops beside it, with the carrier of the last record pushed
  for the second entry.
* ``o_llr.tag.stale`` is the flag of the FIFO head.

A record made stale inside the unit was refunded when it was taken, so it
is not dropped here. It leaves with ``tag.stale`` set, and tbr_egr drops it.
An abort in cycle t shows in ``o_llr.tag.stale`` from cycle t + 1, so a
record that leaves in cycle t leaves as it was. While ``o_llr_valid`` waits
for ``i_llr_ready``, ``o_llr`` is held, except that ``tag.stale`` can rise.
``i_abort`` reaches flops alone, and no output depends on it
combinationally.

Rescored metric
---------------

Let P = qam / 2 be the bits per PAM axis, and L = layers. The leaves taken
into account are leaves 0 to min(count, LEAF_MAX) - 1 of the result. Levels 0
to 2L - 1 of each leaf path are used, and the other levels are ignored. A path
value s_l is the signed integer held in its ``PAM_W``-bit field.

For each leaf we form, in this order and with the widths given:

1. ``norm = sum over l < 2L of s_l * s_l``, unsigned, 14 bits.
2. ``prod = norm * K[qam]``, unsigned, 30 bits, with K from the table below.
3. ``corr = floor((prod + 128) / 256)``, unsigned, 21 bits. This is
   c_M^2 ||s||^2 in units of 2^-8 (round half up).
4. ``m = exact * 16 - corr``, signed, 30 bits (``RESCORE_W``), in units of
   2^-8. ``exact`` is the leaf's unsigned 24-bit Q.4 metric.

Neither step can overflow, so there is no saturation before the difference
step. K[qam] is 2^16 c_M^2 = 2^16 x 3 / (2 (2^qam - 1)), rounded half up.

====  ========  ===========  =========
qam   c_M^2     2^16 c_M^2   K[qam]
====  ========  ===========  =========
2     1/2       32768        32768
4     1/10      6553.6       6554
6     1/42      1560.38      1560
8     1/170     385.51       386
10    1/682     96.09        96
====  ========  ===========  =========

Best leaf and differences
-------------------------

The leaves are ordered by m, then by the tie key (smaller first), then by the
leaf index. The tie key is unique within a thread, so the index only matters
for a malformed record. The first leaf in this order is the best leaf, B.

Every leaf i gets a difference ``d_i = min(m_i - m_B, DIFF_MAX)``, unsigned,
18 bits, where ``DIFF_MAX = 2^18 - 1``. The difference is never negative
because B has the smallest m.

Bit labels
----------

A layer's QAM symbol takes its I component from level 2k and its Q component
from level 2k + 1 (sorted layer k). Each component carries P bits c_0 to
c_(P-1). The I component carries the layer's bits b0, b2, b4, ... as c_0,
c_1, c_2, ..., and the Q component carries b1, b3, b5, ... in the same way,
so bit b_j of the layer is c_(j/2) of level 2k + (j mod 2).

For a path value v the labels follow from the TS 38.211 modulation mapper
(Section 5.1) by the recursion below, which holds for any integer v:

* c_0 = 1 when v < 0, else 0.
* a_0 = \|v\|. For j = 1 to P - 1: t = 2^(P-j), c_j = 1 when a_(j-1) > t,
  else 0, and a_j = \|a_(j-1) - t\|.

A negative value has the labels of its magnitude with c_0 set. For the
positive values (c_0 = 0) the labels c_1 ... c_(P-1) are:

========  ======================================================================
qam       value: c_1 ... c_(P-1)
========  ======================================================================
2         1: (none)
4         1: 0, 3: 1
6         1: 01, 3: 00, 5: 10, 7: 11
8         1: 011, 3: 010, 5: 000, 7: 001, 9: 101, 11: 100, 13: 110, 15: 111
10        1: 0111, 3: 0110, 5: 0100, 7: 0101, 9: 0001, 11: 0000, 13: 0010,
          15: 0011, 17: 1011, 19: 1010, 21: 1000, 23: 1001, 25: 1101,
          27: 1100, 29: 1110, 31: 1111
========  ======================================================================

We checked the recursion against the nested formulas of the standard for
every QAM order, in both directions.

LLR of a bit
------------

For sorted layer k and bit j < qam, let x_i be leaf i's label for that bit
and x_B the best leaf's. The magnitude before scaling is

* ``D = min over leaves i with x_i != x_B of d_i``, or
* ``D = DIFF_MAX`` when no leaf disagrees. DIFF_MAX is the build's clip value
  (1024 natural units, the same in both builds).

Taking the minimum of d over the disagreeing leaves is the same as taking the
first disagreeing leaf in the leaf order above. Note that the choice among
leaves with equal m never shows in the output. Where two such leaves differ on
a bit, either one is the other's counter-hypothesis at distance zero, so the
bit's LLR is zero whichever of them is best. The byte is then:

1. ``mag = floor((D + 2^(3 + llr_shift)) / 2^(4 + llr_shift))``, the metric
   difference in Q.4 units shifted right by ``llr_shift`` with rounding half
   up.
2. ``mag = min(mag, 127)``.
3. When ``tag.sat`` is set, ``mag = floor(mag / 4)`` (``ATT_SHIFT = 2``).
4. ``llr = +mag`` when x_B = 0, ``llr = -mag`` when x_B = 1, so a positive
   LLR favours bit 0.
5. ``llr = 0`` when ``tag.rank[k]`` is set.

Because the shift acts on the magnitude, the rounding is symmetric about zero
and the byte lies in -127 to 127. The value -128 never occurs. A clipped bit
gives +-127, or +-31 in a saturated RE.

Output record
-------------

Sorted layer k is original layer ``perm[k]``. Byte ``perm[k] * qam + j`` of
``llr`` holds bit j of sorted layer k, for k < L and j < qam. ``nbytes`` is
L x qam, and bytes from ``nbytes`` up are zero. The tag is passed on
unchanged and ``cap_hit`` is the result's.

Special cases:

* An erased RE (``tag.erased``, from the bypass) gives ``nbytes`` = L x qam,
  every byte zero and ``cap_hit`` zero.
* A result with no leaf (count zero) gives zero bytes as an erased RE does,
  with its own ``cap_hit``. The engines never send one.
* ``perm`` must map positions 0 to L - 1 onto layers 0 to L - 1. The RTL
  asserts this for every result that is not erased.

Pipeline
--------

Each stage holds at most one multiply, one 32-bit add or compare, or a
short tree of narrow operations (the sum of eight 11-bit squares, and two
levels of 18-bit compares in stages 9 and 10). The pipeline advances when its
last stage is empty or can move into the two-entry output FIFO. A stall never
drops or repeats a record.

=====  ====================================================================
Stage  Work
=====  ====================================================================
0      Transfer from the port owner, stale check, input register, refund
1      Squares of the path values, K[qam], leaf mask
2      Sum of squares
3      prod = norm x K
4      corr with rounding
5      m = 16 exact - corr
6      All pairwise leaf comparisons, bit labels
7      Best leaf (one-hot), its m and labels
8      d for every leaf, disagreement masks
9      Minimum over leaf quarters, per bit
10     Minimum over the quarters, per bit
11     Shift, rounding, saturation, attenuation, sign, rank
12     Permutation and byte packing
=====  ====================================================================

The work of one leaf in stages 0 to 8 (its input register, squares, norm,
MMSE term, rescored metric, labels, difference and disagreement mask) sits
in a ``tbr_llr_leaf``, one per leaf. The two minimum stages of one bit (9
and 10) sit in a ``tbr_llr_bit``, one per bit of every layer. tbr_llr keeps
the arbitration, the sideband, the leaf count and K[qam], the pairwise
comparisons and the best leaf, which span every leaf, and stages 11 and 12
with the output FIFO. Each leaf keeps its own copy of K[qam] in stage 2, so
that its multiplier is fed from a register of its own module.

A record reaches the output FIFO 13 cycles after it is taken, and the unit
accepts one record every cycle while tbr_egr is ready and records are
offered as described under Input and refund. Records leave in the order they
were taken.

Verification
------------

The unit testbench in ``dv/llr`` (``make test-llr``) builds the unit in both
builds and drives it from every engine port and the bypass with random
stalls on both sides. It compares every LLR record, in order, with the
reference model through DPI, and checks every refund. The records cover every
QAM order and layer count, equal metrics with distinct and with equal tie
keys, layers with no counter-hypothesis, leaf lists with every leaf equal,
saturated metrics, empty results, saturated and rank-flagged REs, erased REs
and stale records, with several requesters valid in most cycles. The test
fails if any of these cases stops reaching the unit, or if no ready is ever
seen without its valid.

Abort pulses come at random for one or both carriers, now and then in
consecutive cycles. A waiting offer becomes stale on an abort of its carrier,
as in an engine, and some records are offered stale. The bench expects no
refund and no LLR record for a record offered stale. For every other record
it expects ``tag.stale`` set on the way out when, and only when, an abort of
its carrier came in or after the cycle it was taken and before the cycle it
leaves. It counts the aborts that met a record in the cycle it was taken, in
the pipeline, at the output and in the second FIFO entry, and fails if any of
these counts is zero.

The bench also checks the arbitration. Every transfer counts against the
records that wait at that moment, and a record taken after more than
``NUM_ENGINES`` other transfers is an error. At the end, every requester in
turn, and then all of them together, send a burst of 24 records each with
tbr_egr always ready, and each burst must be taken in as many consecutive
cycles as it has records.

The arbitration and the stale flags are proved with SymbiYosys at both
sizes (``make formal``, proofs ``llr_small`` and ``llr_large``, by induction
at depth 2). The proofs assume that a sender holds its valid until the record
is taken, with any ``i_abort`` pattern, and check:

* the transfer and cycle bounds above, that at most one ready is high, and
  that a transfer is due as stated under Input and refund,
* that a refund follows exactly the records taken with ``tag.stale`` clear
  and a built carrier, and that every one of them, and no other, leaves,
* that a record leaves with ``tag.stale`` set if and only if an abort of its
  carrier came while it was inside.

The harness counts, per carrier, the records inside at the last abort. As
records leave in take order, the head was among them while that count is
not zero.
