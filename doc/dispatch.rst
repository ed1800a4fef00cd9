Tiburon-MIMO dispatch and egress
================================

tbr_disp sits between tbr_rot and the search engines. It queues the REs of
each carrier, gives every RE a reorder slot and an expansion cap, and loads
the REs onto engines that can start them. tbr_egr sits at the end of the
pipe. It puts the finished REs of each carrier back in order and packs their
LLR bytes onto the output stream. The two units are tied together by the
reorder slots: tbr_disp allocates a slot to every RE it lets through, and
tbr_egr frees it once the RE has left the block.

The cap of an RE depends only on its own carrier's data, never on timing, so
the reference model can compute it from the order of the REs alone.

Expansion pool
--------------

Every carrier has its own pool. It is a surplus S of expansion slots that
starts at 0 at the first RE of every job and is never shared between
carriers. A job is one descriptor, so the pool restarts after every RE that
carries the ``last`` flag, whatever the symbol number of the next job.

The constants are build parameters in ``tbr_pkg``:

==============  =====  =====  ============================================
Constant        Large  Small  Meaning
==============  =====  =====  ============================================
``POOL_BASE``   32     16     Slots per RE that the line rate pays for
``POOL_X_MAX``  12     4      Largest bonus over the base cap
``POOL_S_MAX``  1024   128    Largest surplus
``POOL_SHARE``  6      4      Bonus is S shifted right by this
==============  =====  =====  ============================================

Let L = 2 x layers be the number of real levels of the job and C the cap field
of its descriptor. For the RE of a carrier with running number n (see
Reorder slots), slot k = n mod 128 and index j within its job, the pool does
the following, in integers:

* An erased RE gets no search and no cap. Its reservation is 0 and S is
  left unchanged.
* Otherwise

  - x = min(X_MAX, S >> SHARE)
  - cap = min(C, BASE - L - 1 + x)
  - r = cap + L + 1 (the reservation)
  - u = max(0, res[k] - 1 - used[k]) if j >= 128, and 0 otherwise
  - S = min(S_MAX, S + BASE - r + u)

* res[k] takes the reservation of this RE (0 when erased).
* If the RE carries ``last``, S and j return to 0. Otherwise j counts up.

``used[k]`` is the slot count that tbr_llr refunded for slot k (see Refunds).
The test j >= 128 is true exactly when the previous holder of slot k, RE
n - 128, belongs to the same job. An erased previous holder gives u = 0
through its zero reservation. The slot that the reservation holds over cap +
L is the search's own overhead and is never refunded. Without it the pool
would hand out its only spare slot, and pure noise would need every engine
slot at line rate.

The bonus x only uses what the same job has saved, so cap never exceeds
BASE - L - 1 + X_MAX and r never exceeds BASE + S. S can therefore never go
negative, and the reservations of a job, less its refunds, never exceed BASE
slots per RE.

Budgets
~~~~~~~

The arithmetic behind the constants, for both builds:

======================================================  =========  =========
Quantity                                                Large      Small
======================================================  =========  =========
Engine slots per cycle (engines)                        16         4
Target rate (RE per cycle), engines / BASE              0.5        0.25
Base cap at the most levels, BASE - L - 1               23 (L=8)   11 (L=4)
Reservation on pure noise, base cap + L + 1             32         16
Slots a noise RE can use, base cap + L                  31         15
Largest cap + L, BASE - 1 + X_MAX                       43         19
Excess that refunds can ask for, 128 X_MAX + S_MAX      2,560      640
Engine slots in the 160-cycle queue budget              2,560      640
Slot lifetime bound, (cap + L) x 4 + 64 cycles          236        140
Cycles in which one carrier fills 128 slots             256        512
======================================================  =========  =========

Refunds arrive 128 REs late, so over any window the engines can be asked for
up to 128 X_MAX + S_MAX slots more than the line delivers. Both builds fit
that excess exactly into the engine slots of the 160-cycle queue budget. The
largest cap + L stays at or below the limit of 47 for the large build, so a
reorder slot is freed before its carrier can need it again and the reorder
window never throttles dispatch. The slot lifetime bound allows 4 cycles per
search slot and 64 cycles for loading, tbr_llr and tbr_egr. On pure noise S
rises until the bonus balances the refunds, and the engines are asked for at
most BASE - 1 slots per RE on average.

The cap sent to the engine is at least 1 because C >= 1 and the base cap is at
least 11.

Refunds
~~~~~~~

tbr_llr reports the slots used by every finished RE that is not stale on
``i_refund`` (carrier, slot, used) with ``i_refund_valid`` high for one
cycle. ``used`` is ``result_t.used``, the expansions made, greedy ones
included, so it never exceeds cap + L - 1. An erased RE reports 0. The refund
must come no later than the RE's LLR record reaches tbr_egr, and tbr_llr
sends no refund for a record that is stale when it is taken. tbr_disp stores
``used`` for the slot if the slot is held by its carrier at that moment and
ignores it otherwise.

Because a slot is reused only after its previous holder has left tbr_egr,
the refund of RE n - 128 is always stored before RE n reaches the pool. In the
model, a refund can therefore be applied as soon as the search of the RE is
known.

Reorder slots
-------------

Each carrier numbers its REs with a running count n that starts at 0 after
reset and after an abort and continues across jobs. Erased REs are counted
too. RE n uses reorder slot n mod 128 in ``re_tag_t.slot``.

A slot is allocated when its RE passes the pool and is held until tbr_egr
frees it. tbr_disp counts the slots each carrier holds. An RE waits at the
pool while its carrier holds all 128 slots, which also keeps the slot from
being handed out before the previous holder's refund is in.

tbr_egr frees slots in order with ``o_slot_free[c]``, one a cycle, after the
beat that carries an RE's last byte has been accepted. A beat can complete
several REs, in which case the frees follow on consecutive cycles.

Order of events
---------------

Each carrier has one pool stage, and both can advance in the same cycle. In
one cycle, per carrier:

1. If ``i_abort[c]`` was high in the cycle before, the carrier is reset (see
   Abort) and nothing else of that carrier happens in the cycle.
   An ``i_slot_free[c]`` or refund of the same cycle has no effect.
2. A refund is stored, and a slot free lowers the count of held slots.
3. The RE at the head of the queue passes the pool if its carrier holds fewer
   than 128 slots and the load stage of the carrier is free or empties in
   the same cycle. It takes slot k, its cap and the new S.
4. The RE in the load stage is loaded onto an engine or the bypass.

The pool stage reads the stored refund of its slot one cycle ahead, with the
refund of that cycle forwarded.

Engine loading
--------------

``o_search`` is a bus shared by all engines. tbr_disp raises
``o_load_valid[e]`` for at most one engine and only in a cycle where
``i_load_ready[e]`` is high, and the engine takes the RE in that cycle. It
picks the lowest-numbered engine that is ready. An engine raises its ready
only when it can start the RE within one pass of its loop, so an RE never
waits behind a busy engine, and ``i_load_ready`` must not depend on
``o_load_valid``. There is no per-engine backlog. The queue head goes to
whichever engine frees first.

Erased REs take no engine. Their tag goes to tbr_llr through a one-entry
bypass register, ``o_bypass``, which holds its value until
``i_bypass_ready``. Only its stale flag can change meanwhile, from 0 to 1
(see Abort).

At most one RE leaves the load stage per cycle across both carriers. When
both carriers have an RE that can go, they take turns. A carrier whose RE
cannot go (an erased RE with the bypass full) does not block the other.
Within a carrier, REs leave in the order they arrived.

The choice of engine and the interleaving of carriers have no effect on any
result, because the cap was fixed at the pool stage.

Queues
~~~~~~

Every carrier has an RE queue of 96 entries in the large build and 48 in the
small build, which is the 160-cycle queue budget at the target rate with 20%
margin. An entry holds the RE's y-hat, its group's R (the diagonal and the
upper triangle), the permutation and rank flags, its position flags and the
job fields the tag needs. The queue sits in a RAM behind the RAM wrapper and
is followed by two prefetch registers.

Outside reset, ``o_lat_ready`` is low only when the queue of the incoming
record's carrier is full, or when that carrier is being reset after an
abort. A record that arrives while ``i_lat_drop`` of its carrier is high is
stale, and it is accepted and dropped whatever the state of the queue.

Egress
------

tbr_egr accepts one ``llr_rec_t`` a cycle and writes it into the reorder
buffer of its carrier at ``tag.slot``. A record with ``tag.stale`` set is
dropped. The buffer of each carrier is 128 entries of the
LLR bytes, the byte count, symbol, subcarrier, ``last`` flag and the three
event flags. It is built from 1R1W RAM banks 64 bits wide, six in the large
build and three in the small build, so a write and a read can happen in
every cycle. A valid bit per slot is kept in flops.

Each carrier reads its slots in order from a read pointer. When the slot at
the pointer is valid, it is read and its valid bit is cleared. The record
then enters the carrier's packer. A packer takes one RE per cycle and emits
at most one beat per cycle. It holds up to 32 + ``LLR_BYTES`` bytes, takes an
RE when the bytes left after the beat it emits in that cycle are at most 32,
and emits a beat when it holds 32 bytes or more, or when it holds the end of a
job. The packer takes no RE of the next job until the cycle after the beat
with TLAST of the current one has been emitted.

Packing rules
~~~~~~~~~~~~~

``doc/interface.rst`` fixes the byte order and the output fields. In
addition:

* Bytes above TKEEP are zero.
* An RE carries ``nbytes`` bytes from its LLR record, erased REs included (they
  are zero bytes).
* Beats of the two carriers alternate when both have a beat ready. The
  interleaving is otherwise free and not part of what the model predicts.

Events
~~~~~~

An RE leaves when the beat carrying its last byte is accepted, and
``o_events[c]`` gives the counts of the REs of carrier c that leave in that
cycle:

=======  ==================================================================
Count    An RE counts one when
=======  ==================================================================
sat      ``sat`` is set and the RE is not erased
rank     ``grp_first`` is set, the RE is not erased and any of ``rank[k]``
         for k below ``layers`` is set
cap      ``cap_hit`` is set and the RE is not erased
=======  ==================================================================

Abort
-----

tbr_cmd aborts carrier c with a one-cycle pulse on ``o_abort[c]``, a
register output. If the pulse is in cycle t, every record of c that exists
at the end of cycle t is stale from cycle t + 1 on. The abort never waits
for a record to leave, so c can be aborted as often and as fast as firmware
likes. We find the stale records with these signals:

==================  ===========================================================
Signal              Meaning
==================  ===========================================================
``i_abort[c]``      The abort pulse, to tbr_disp and tbr_egr
``i_lat_drop[c]``   From tbr_cmd to tbr_disp, a register. High while records
                    of c that were on their way to tbr_disp at the last
                    abort have not all arrived
``re_tag_t.stale``  Set in a tag that left tbr_disp's load stage no later
                    than the cycle of an abort of its carrier
==================  ===========================================================

tbr_cmd counts the records of each carrier between the parser's RE buffer
and tbr_disp's input. At the pulse it loads a drop count with that number,
and each record of c that tbr_disp takes counts it down. Records keep their
carrier's order on that path, so the records that arrive while
``i_lat_drop[c]`` is high are exactly the stale ones. tbr_disp accepts and
drops them. tbr_ing stages no record of the aborted job after the pulse.

tbr_disp registers ``i_abort``. In cycle t + 1 it empties c's queue,
prefetch registers and load stage, sets S, n and j to 0 and its count of
held slots to 0. No record of c is pushed, passes the pool or leaves the
load stage in that cycle. The next RE of c therefore starts a new job at
slot 0 with S = 0.

The bypass register keeps a stale flag in its tag. The flag is set when an
abort of the tag's carrier comes while the tag waits, and it is loaded from
``i_abort`` with the tag, so an erased RE that leaves the load stage in the
cycle of the pulse is stale as well. The tag stays until tbr_llr takes and
drops it. The engines and tbr_llr keep the flag in the same way in every
register that holds a tag.

A stale record is therefore never taken as current. At the end of cycle t
each record of c is either on the path to tbr_disp and counted in the drop
count, or in the queue or load stage and gone in cycle t + 1 before it can
leave, or past the load stage and carrying the stale flag from cycle t + 1
on. A second abort while the drop count is not zero loads the count again
with everything then on the path, which includes the stale records still to
come.

tbr_egr resets carrier c on ``i_abort[c]`` and in the cycle after, the cycle
in which tbr_disp resets it. It clears the valid bits and the read pointer
to slot 0, empties the read pipe and the packer, and cancels the slot frees
still owed. It writes a record into the reorder buffer only if
``tag.stale`` is clear and c is not being reset, and frees slots only for
records it wrote. Both units thus restart at slot 0 with no slot held, and
no free of an old RE reaches tbr_disp after it has reset its count.

A beat of carrier c already presented on the output (TVALID high) when the
abort takes effect stays on the bus until it is accepted, as AXI4-Stream
requires. Its REs leave and are counted as usual. After it has gone, if
carrier c's output packet is still open (a beat of the job was accepted
without TLAST), tbr_egr sends the abort beat: TKEEP and TDATA zero, TLAST
high, the abort flag set and the open symbol in ``TUSER[3:0]``. It then pulses
``o_abort_done[c]``. With no open packet and no beat of carrier c on the
bus, the pulse comes in the cycle after ``i_abort[c]``. REs of the next job
can enter the packer meanwhile, but no beat of them leaves before the abort
is done. The other carrier continues throughout.

tbr_egr frees the slots of a beat on the output register only if no abort of
its carrier came while the beat waited (``out_live_r``). The beat can wait
for the sink through any number of aborts. Every other place in tbr_egr is
cleared by the reset of the carrier.

Reset
-----

Reset empties every queue, pool, reorder buffer and packer, and sets every
running count to 0. ``o_lat_ready``, ``o_llr_ready`` and ``o_m_tvalid`` are
low while ``i_rst_n`` is low, from the first cycle of reset. ``o_load_valid``
and ``o_bypass_valid`` are low from the first clock edge of reset on.
