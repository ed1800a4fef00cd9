Tiburon-MIMO front end
======================

The front end is two units. tbr_cmd is the APB4 register slave, which checks
and queues descriptors, aborts carriers, flags the records of an aborted job
that tbr_disp must drop, and keeps the counters and the interrupt. tbr_ing
parses the input stream against the queued descriptors and turns it into
group and RE records for tbr_irc. The register map, the stream formats, the
reject table and the framing rules are in the interface note.

Register slave
--------------

Transfer timing
~~~~~~~~~~~~~~~

tbr_cmd decodes the address in the setup phase and registers the decode.
Every access except a write to ``PUSH`` with a ``PSTRB`` bit set has
``PREADY`` high in its first access-phase cycle, every ``ABORT`` write
included. A ``PUSH`` write of that kind holds ``PREADY`` low for 12
access-phase cycles and completes in the 13th. ``PREADY`` and ``PSLVERR``
are low outside the access phase.

* A read returns the register as it stands in the completing cycle, so it
  does not yet include that cycle's events.
* A write takes effect at the end of the completing cycle. Its result is seen
  by a read or by the other units from the next cycle on.
* An access phase whose setup phase fell in reset is decoded in its first
  access cycle and completes one cycle later.

Write strobes and reserved bits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  ================================================================
Register kind          Effect of ``PSTRB``
=====================  ================================================================
RW (``DESC0`` to       Only bytes with their strobe set are written
``DESC2``,
``IRQ_ENABLE``)
W1C (``IRQ_STATUS``)   Only ones in strobed bytes clear
RW1S (``ABORT``)       The abort bits sit in byte 0 and need ``PSTRB[0]``
WC counters            A write with any strobe set clears the whole counter
``PUSH``               A write with any strobe set pushes
=====================  ================================================================

A write with every strobe clear writes no byte, so it neither pushes nor
clears a counter, and a ``PUSH`` write of that kind completes without the
wait of a push. The decode keeps a flag for it (``write_bytes_r``) next to
the write bit.

Bits outside the fields of ``DESC0`` to ``DESC2`` and ``IRQ_ENABLE`` are not
stored and read as zero. An address whose two low bits are not zero is not a
listed address and completes with ``PSLVERR``.

Descriptor checks
~~~~~~~~~~~~~~~~~

The field rules are evaluated from the staging registers, which cannot change
while a push is in progress. The divisibility rule uses a restoring remainder
of num_re by group, one bit of num_re a cycle over the 12 waiting cycles, so
no divider is needed. In the completing cycle the first failing rule of the
reject table gives the code, and at the end of that cycle:

* ``PUSH_STATUS`` takes the code (0 when queued),
* a rejected push adds one to ``CNT_REJECT`` and sets cause 0,
* a queued push appends the staging fields to the queue.

The full rule sees the queue as it stands at the start of the completing
cycle. A claim by tbr_ing in that same cycle does not make room, so a push to
a queue of 8 is rejected even if a header takes an entry in that cycle.

Descriptor queue
~~~~~~~~~~~~~~~~

Each carrier has an 8-entry queue, oldest first, shown whole to tbr_ing as
``desc_view_t``. tbr_ing claims entry 0 in the cycle a header takes it and
pops it with ``i_desc_pop`` one cycle later, at most once a cycle per carrier.
The pop is registered for timing. From the cycle of the pop on, the full
rule and the ``QUEUE`` register no longer count the entry. The view still shows it
for one cycle, so tbr_ing takes the claimed entry off its own copy of the
view in the cycle of the pop, and a header that follows at once looks up the
queue as it stands after the claim. A queued descriptor is visible from the cycle after its push
completes. The ``QUEUE`` register counts the entries.

The job index of entry 0 is the parity of the number of entries popped from
that carrier since reset. Entries removed by an abort are not popped and do
not change it.

Abort
~~~~~

An ``ABORT`` write completes in its first access-phase cycle (cycle t). For
every bit c written as 1 it has these effects:

* ``o_abort[c]`` is high for cycle t only, straight from a register,
* at the end of cycle t the queue of c is emptied,
* every RE record of c that exists at the end of cycle t is stale from
  cycle t + 1 on,
* ``ABORT`` bit c reads 1 from cycle t + 1.

A carrier can be aborted as often as firmware writes, back to back included,
and the other carrier is not touched. From tbr_disp's input on, every unit
marks its own records of c stale on the pulse or empties them. Records still
on the way to tbr_disp are covered by the drop count below.

Bit c returns to 0 once tbr_ing and tbr_egr have both reported the abort done.
A report in cycle t counts. The bit is cleared at the end of the first cycle
after t by which both reports have arrived, and cause 6 sets in that cycle, so
the bit reads 1 for at least one cycle. A second abort of c before then
restarts the wait, and only reports from its own cycle on count. tbr_ing
reports in cycle t + 1, because it closes every open item of c at the end of
cycle t.

The abort bits of an ``ABORT`` write are registered in its setup phase
(``abort_fire_r``). APB4 keeps the address, data and strobes stable from the
setup phase on, so ``abort_fire_r`` drives ``o_abort`` in the first
access-phase cycle, and no path runs from the APB inputs to ``o_abort``. An
access phase without a decoded setup (setup in reset) is decoded in its first
cycle and completes in the next, as for every other register. If reset
starts in the cycle ``abort_fire_r`` is set, ``o_abort`` is high in that
reset cycle, and every unit gives its reset priority over it.

Records in flight
~~~~~~~~~~~~~~~~~

RE records pass from tbr_ing's RE buffer through tbr_irc and tbr_rot to
tbr_disp's input, and this path keeps the order of each carrier's records.
``tbr_cmd_flight`` counts them per carrier. The count rises by
``i_rec_count`` (zero to two records a cycle, from the staged-beat register
in front of tbr_ing's RE buffer) and falls by one at every ``i_lat_take``
(``lat_valid && lat_ready`` at tbr_disp), stale or not. tbr_irc and tbr_rot
pass every RE record on exactly once, erased ones included, so the count is
exact. It can reach 353 per carrier (10 in tbr_ing, 74 in tbr_irc, 269 in
tbr_rot) and is 9 bits wide.

Because the order is kept, the records of c that are stale after an abort
are the next ones of c that tbr_disp takes. A drop count per carrier, of the
same width, holds how many of them are left:

* at ``o_abort[c]`` in cycle t it is loaded with the count of c after the
  records entering and taken in cycle t,
* in any other cycle a take of c lowers it by one while it is not zero.

``o_lat_drop[c]`` is a register that is high while the drop count of c is
not zero, and tbr_disp drops every lattice record of c that it takes while
``i_lat_drop[c]`` is high. A record that tbr_disp takes in cycle t is not
counted in the load, because it has already reached tbr_disp's queues, which
are emptied after the pulse (dispatch note). A record of c that enters the
RE buffer in cycle t is counted. No record of the aborted job can enter
later (Abort in the parser).

Assertions check that neither count wraps, that the drop count never
exceeds the count and that no record is taken uncounted.

Counters and interrupt
~~~~~~~~~~~~~~~~~~~~~~

================  ===================================  ======================
Counter           Incremented by                       Cause
================  ===================================  ======================
``CNT_REJECT``    a rejected push, in its completing   0
                  cycle
``CNT_FRAMING``   tbr_ing, at most 1 a cycle           1
``CNT_SAT``       tbr_egr, REs leaving, up to 31 a     2
                  cycle
``CNT_RANK``      tbr_egr, groups counted at their     3
                  first RE
``CNT_CAP``       tbr_egr, REs that hit their cap      4
(none)            pivot below the floor from tbr_irc   5
(none)            abort finished                       6
``CNT_BLOCK``     tbr_ing, at most 1 a cycle           bit 16
================  ===================================  ======================

A cause bit sets in every cycle with a non-zero increment, even when its
counter has saturated. A cause is visible in ``IRQ_STATUS`` from the next
cycle, and ``o_irq`` follows ``IRQ_STATUS & IRQ_ENABLE`` one cycle later.

Input parser
------------

Normal operation
~~~~~~~~~~~~~~~~

tbr_ing holds at most one open symbol. A header beat is matched in the cycle
it is accepted, and when the match is entry 0 of the queue that entry is
claimed in the same cycle, so a packet costs no idle cycle. The expected beats
then follow as in the interface note, checked one a cycle for kind and for
group index (``TUSER[5:2]`` equal to the group count within the symbol,
modulo 16).

The job carries the carrier and the descriptor of the matched entry, and the
job index of entry 0 in the cycle it is claimed.

Records
~~~~~~~

A group record is built from the two channel beats, the two covariance beats
when irc=1 and the header. It leaves on ``o_grp`` together with the first RE
of the group, which has ``grp_first`` set. Both handshakes are raised in the
same cycle, complete independently, and no later RE is offered until both
have completed. A group whose first RE beat never arrives produces no group
record.

========================  ==========================================================
Record field              Value
========================  ==========================================================
``job``                   Job of the symbol. Erased REs of an entry closed out
                          ahead of a match carry that entry's descriptor and its
                          job index
``group_id``              Count of group records emitted since reset, over both
                          carriers, modulo 16
``h[r][l]``               Channel word 4r + l. Zero for r at or above rx, or l at
                          or above layers
``cov``                   Covariance as received when irc=1, zero when irc=0.
                          ``diag[i]`` is d_i and ``off`` holds (0,1) (0,2) (0,3)
                          (1,2) (1,3) (2,3) at indices 0 to 5. Entries with a
                          row or column at or above rx are zero
``sigma2``                Header noise variance, also when irc=1
``pos.sc``                first_sc plus the RE index within the symbol
``pos.last``              Set on RE num_re - 1
``pos.grp_first``         Set on the first RE of a group that arrived
``pos.group_id``          The group record's id. Zero on erased REs
``pos.sat``               Saturation flag, below. Zero on erased REs
``y[r]``                  Scaled sample of antenna r. Zero for r at or above rx
                          and on erased REs
========================  ==========================================================

Block exponent and saturation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only the received samples are scaled by 2^e. H, the covariance and sigma
squared pass unscaled. Each I and Q value is shifted left by e and clipped to
-32768 and +32767. An RE is saturated when one of the I or Q values of its
first rx antennas is -32768 or +32767 at the input, or is clipped by the
shift. A value that reaches -32768 exactly through the shift (-16384 with
e = 1) is not clipped and does not set the flag.

Order of close-outs and framing counts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Erased REs are issued one a cycle, in subcarrier order, behind every record
already issued, and ``TREADY`` is low while they are issued. A header beat of
carrier c accepted while a symbol of carrier a is open is handled in this
order:

#. One framing error is counted on a, and a's missing REs are issued erased.
#. If carrier c is not built, ``CNT_BLOCK`` counts one and the packet is
   dropped.
#. If no entry of c's queue matches, one framing error is counted on c and
   the packet is dropped. The queue is left as it is.
#. Every entry ahead of the match is popped in turn. Each pop counts one
   framing error on c and is followed by the entry's num_re erased REs.
#. The matched entry is popped and becomes the job. The next beat is
   accepted in the cycle after this pop at the earliest.

Steps 2 to 5 use the match found in the cycle the header was accepted. With
no open symbol, steps 2 to 5 start in that cycle.

tbr_ing registers its framing pulses, so every framing error reaches tbr_cmd
one cycle after the beat or step that caused it. The cases inside a symbol
are handled as follows:

==================================  =============================================
Beat                                Handling
==================================  =============================================
Kind or group index not expected    Beat dropped, missing REs erased, rest of the
                                    packet dropped unless the beat has TLAST
TLAST before the last expected      Beat used, missing REs erased
RE beat
Last expected RE beat without       Symbol complete, following beats dropped up
TLAST                               to TLAST or a header, no further count
Header with TLAST that matches      Job popped, then closed with num_re erased
                                    REs and one more framing error
==================================  =============================================

A non-header beat with no open symbol and no drop in progress counts one in
``CNT_BLOCK``. It and the beats after it are dropped up to TLAST or a header.

Abort in the parser
~~~~~~~~~~~~~~~~~~~

At ``i_abort[c]`` in cycle t tbr_ing does the following, and nothing else
changes:

* An open symbol of c is closed without erased REs and without a framing
  count. A non-header beat accepted in cycle t for it is dropped, and unless
  it has TLAST the rest of the packet is dropped up to TLAST or a header.
* Erased REs still to be issued for c are not issued.
* A header of c that is waiting for its steps, or accepted in cycle t, has
  its packet dropped without a count. Its queue entries are gone with the
  abort.
* Work for the other carrier goes on, so a close-out of a's symbol continues
  when only c is aborted.

``o_abort_done[c]`` pulses in cycle t + 1.

The RE buffer is not emptied by an abort. The staged-beat register in front
of it drives ``o_rec_count`` and ``o_rec_carrier``, so tbr_cmd counts every
record in the cycle it enters the buffer. No record of c is counted after
cycle t for a header accepted at or before t. This covers the open symbol and
its missing REs, the entries closed out ahead of a waiting header, and the
waiting header itself. The records of c counted up to cycle t leave the
buffer in order, ahead of every later record of c, and are among those that
tbr_disp drops by the count tbr_cmd takes at the abort. The rule is checked
in simulation by ``a_abort_fence`` and at the ports by the tbr_ing proof.

Rate
~~~~

tbr_ing accepts one beat a cycle. It holds ``TREADY`` low only while erased
REs or header steps are being issued, while the group output buffer (two
records) is full, or while the RE buffer (8 records, written two a cycle and
read one a cycle) could not take a further beat. At group 4 and 0.5 RE a
cycle ``TREADY`` therefore stays high while tbr_irc takes one RE record a
cycle, whether the beats of a group come back to back or are spread over the
group's 8 cycles (16 at 0.25 RE a cycle). A beat accepted in cycle t can be
offered as a record in cycle t + 2.

A close-out stages one erased RE in every cycle in which the RE buffer has
room, so it runs at the rate at which tbr_irc takes RE records. tbr_irc,
tbr_rot and tbr_disp pass erased REs at one a cycle, so the buffer fills
during a close-out only when the records back up from the pool of tbr_disp,
which holds an RE while its carrier holds all 128 reorder slots. Erased REs
behind that RE then wait in tbr_rot, tbr_irc and the RE buffer, together
with any records of the other carrier queued behind them. The interface
note bounds the resulting input stall.
