Tiburon-MIMO interface
======================

Tiburon-MIMO is controlled through an APB4 slave, receives symbols on a 256-bit
AXI4-Stream and returns 8-bit LLRs on a second 256-bit AXI4-Stream. Everything
runs on one clock (368.64 MHz) with one synchronous active-low reset. The
numerical content of the LLRs is specified in the design note.

Two builds share one source. The large build (``rtl/tbr_large.f``) has two
carriers, 4 layers and 1024-QAM. The small build (``rtl/tbr_small.f``) has one
carrier, 2 layers and 256-QAM. Where this note gives a per-carrier resource,
the small build has carrier 0 only.

Ports
-----

=================  ====  =======  =====================================================
Port               Dir   Width    Description
=================  ====  =======  =====================================================
``i_clk``          in    1        Clock
``i_rst_n``        in    1        Synchronous reset, active low
``i_psel``         in    1        APB4 select
``i_penable``      in    1        APB4 enable
``i_pwrite``       in    1        APB4 write
``i_paddr``        in    12       APB4 byte address
``i_pwdata``       in    32       APB4 write data
``i_pstrb``        in    4        APB4 write strobes
``i_pprot``        in    3        APB4 protection, ignored
``o_prdata``       out   32       APB4 read data
``o_pready``       out   1        APB4 ready
``o_pslverr``      out   1        APB4 error, for an unmapped address
``i_s_tvalid``     in    1        Input stream valid
``o_s_tready``     out   1        Input stream ready
``i_s_tdata``      in    256      Input beat
``i_s_tlast``      in    1        Last beat of a packet
``i_s_tuser``      in    6        Beat kind and group index
``o_m_tvalid``     out   1        Output stream valid
``i_m_tready``     in    1        Output stream ready
``o_m_tdata``      out   256      32 LLR bytes
``o_m_tkeep``      out   32       Valid LLR bytes
``o_m_tlast``      out   1        Last beat of a symbol of one carrier
``o_m_tid``        out   1        Carrier
``o_m_tuser``      out   23       Symbol, subcarrier, byte index, abort flag
``o_irq``          out   1        Interrupt, level, active high
=================  ====  =======  =====================================================

Register map
------------

The registers are 32 bits wide at word addresses. Write-only registers, bits
outside the listed fields and the fields of a carrier that is not built (for
example ``ABORT`` bit 1 in the small build) read zero and ignore writes. A
write to a read-only register is ignored without an error. A byte whose
``PSTRB`` bit is clear is not written, and a write with every ``PSTRB`` bit
clear has no effect at all. It does not push, clear a counter or abort. Any
access to an address not listed, including the carrier 1 blocks in the small
build, completes with ``PSLVERR`` high, returns zero and changes nothing.
Every access completes in its first access-phase cycle except a write to
``PUSH`` with a ``PSTRB`` bit set, which may hold ``PREADY`` low for up to 16
cycles while the descriptor is checked. The front-end note gives the wait of
this design, which is shorter.

A write that completes in cycle N, and an event counted in cycle N, change
the registers and what the rest of the block sees from cycle N+1. A read that
completes in cycle N returns the values before the writes and events of that
cycle. An ``ABORT`` write is the one exception, because it acts on the
streams in the cycle it completes (see Abort).

Global registers
~~~~~~~~~~~~~~~~

=======  ===============  ======  ==========  ==============================================
Offset   Name             Access  Reset       Fields
=======  ===============  ======  ==========  ==============================================
0x000    ``ID``           RO      0x54425231  Block identifier
0x004    ``BUILD``        RO      build       See below
0x008    ``ABORT``        RW1S    0           Bit c: write 1 to abort carrier c. Reads 1
                                              while the abort of carrier c is in progress
0x010    ``IRQ_STATUS``   W1C     0           Sticky interrupt causes, see below
0x014    ``IRQ_ENABLE``   RW      0           Enable per cause, same layout
0x018    ``CNT_BLOCK``    WC      0           Block framing errors
=======  ===============  ======  ==========  ==============================================

``BUILD`` has these fields:

===========  ==========================================
Bits         Field
===========  ==========================================
``[7:0]``    Engines
``[10:8]``   Maximum layers
``[15:12]``  Maximum bits per QAM symbol
``[17:16]``  Carriers
``[22:18]``  Leaf list maximum
``[27:24]``  Length of lists A and B
``[31:28]``  Build, 0 large and 1 small
===========  ==========================================

The large build reads 0x0A42_A410 and the small build 0x1621_8204.

``IRQ_STATUS`` has seven causes per carrier at bits ``[8c+6:8c]`` and the
block framing cause at bit 16:

===  =========================================================
Bit  Cause (set in the cycle the event is counted or occurs)
===  =========================================================
0    A descriptor was rejected
1    A framing error was counted
2    A saturated RE left the block
3    A rank-deficient group's first RE left the block
4    A search that hit its cap left the block
5    A Cholesky pivot below the floor (zero and negative included) was
     loaded with the floor, or an irc=1 group's covariance diagonal was all
     zero
6    An abort finished
===  =========================================================

``o_irq`` is registered from ``IRQ_STATUS & IRQ_ENABLE`` and is high while
any bit of it is set. After an event counted in cycle N, or a write to
``IRQ_STATUS`` or ``IRQ_ENABLE`` that completes in cycle N, ``o_irq`` shows
the result from cycle N+2.

Per-carrier registers
~~~~~~~~~~~~~~~~~~~~~

Carrier c's block starts at ``0x100 + 0x40 * c``.

=======  ===============  ======  ======  ==============================================
Offset   Name             Access  Reset   Fields
=======  ===============  ======  ======  ==============================================
0x00     ``DESC0``        RW      0       ``[3:0]`` symbol, ``[15:4]`` first_sc,
                                          ``[27:16]`` num_re
0x04     ``DESC1``        RW      0       ``[2:0]`` layers, ``[6:4]`` rx, ``[11:8]`` qam,
                                          ``[16:12]`` group, ``[24:20]`` list,
                                          ``[30:28]`` llr_shift, ``[31]`` irc
0x08     ``DESC2``        RW      0       ``[6:0]`` cap
0x0C     ``PUSH``         WO      0       A write pushes DESC0 to DESC2
0x10     ``PUSH_STATUS``  RO      0       ``[3:0]`` reject code of the last push, 0 if
                                          it was queued
0x14     ``QUEUE``        RO      0       ``[3:0]`` descriptors queued
0x20     ``CNT_REJECT``   WC      0       Rejected descriptors
0x24     ``CNT_FRAMING``  WC      0       Framing errors
0x28     ``CNT_SAT``      WC      0       Saturated REs
0x2C     ``CNT_RANK``     WC      0       Rank-deficient groups
0x30     ``CNT_CAP``      WC      0       Searches that hit their cap
=======  ===============  ======  ======  ==============================================

Counters (access WC, write clears) are 32 bits and saturate at 0xFFFF_FFFF.
A write with any ``PSTRB`` bit set clears the whole counter, whatever its
data. Events counted in the same cycle as the clearing write are added to the
cleared value, so none is lost. Likewise an ``IRQ_STATUS`` bit that is
cleared and set in the same cycle stays set.

Descriptors
-----------

A descriptor describes one OFDM symbol of one carrier. Firmware writes the
staging registers of the carrier and then ``PUSH``. The staging registers keep
their value, so a sequence of pushes needs to write only the fields that
change.

=============  =====================================================================
Field          Meaning
=============  =====================================================================
symbol         OFDM symbol within the slot, 0 to 13
first_sc       Subcarrier of the first RE
num_re         Number of REs
layers         Layers, 1 to the build maximum
rx             Receive antennas, 2 to 4
qam            Bits per QAM symbol: 2, 4, 6, 8 or 10, at most the build maximum
group          REs sharing one channel estimate, 1 to 16
list           Leaves kept per RE, 1 to the build maximum (16 large, 8 small)
cap            Expansion slots allowed per RE, 1 to 64
irc            1 when the input carries a noise covariance per group
llr_shift      Right shift applied to the LLRs, 0 to 7
=============  =====================================================================

The push is checked against the rules below in the order given, in the
cycle its ``PUSH`` write completes. The first rule that fails gives the
reject code, the descriptor is not queued, and in that cycle ``CNT_REJECT``
counts one and ``IRQ_STATUS`` bit 0 of the carrier sets. ``o_irq`` therefore
rises two cycles after the write completes when the cause is enabled. A
descriptor that passes every rule is appended to the carrier's queue and
``PUSH_STATUS`` reads 0.

====  ==================  =====================================================
Code  Name                Rule that fails
====  ==================  =====================================================
2     ``REJ_SYMBOL``      symbol above 13
3     ``REJ_NUM_RE``      num_re is 0 or above 3276
4     ``REJ_SC_RANGE``    first_sc + num_re above 3276
5     ``REJ_LAYERS``      layers is 0 or above the build maximum
6     ``REJ_RX``          rx below 2 or above 4
7     ``REJ_LAYERS_RX``   layers above rx
8     ``REJ_QAM``         qam not 2, 4, 6, 8 or 10, or above the build maximum
9     ``REJ_GROUP``       group is 0 or above 16
10    ``REJ_GROUP_DIV``   group does not divide num_re
11    ``REJ_LIST``        list is 0 or above the build maximum
12    ``REJ_CAP``         cap is 0 or above 64
1     ``REJ_QUEUE_FULL``  the carrier's queue already holds 8 descriptors
====  ==================  =====================================================

The full rule counts the queue as a ``QUEUE`` read completing in the same
cycle would. An entry that a header beat claims in that cycle still counts,
so a push to a full queue is rejected even when a header frees a slot in the
same cycle.

Input stream
------------

A packet carries one symbol of one carrier. It starts with a header beat,
continues with the symbol's channel groups in order and ends with TLAST on
its last RE beat. Carriers alternate only between packets. ``TUSER[1:0]``
gives the beat kind and ``TUSER[5:2]`` the group index within the symbol,
modulo 16. The group index is ignored on header beats.

=====  ============  ===============================================
Kind   Name          Content
=====  ============  ===============================================
0      Header        Carrier, symbol, block exponent, noise variance
1      Channel       Half of the 4x4 channel estimate
2      Covariance    Half of the noise covariance (irc=1 only)
3      RE            Two REs
=====  ============  ===============================================

The header beat has these fields, and its other bits are ignored:

===========  ==============================================================
Bits         Field
===========  ==============================================================
``[0]``      Carrier
``[7:4]``    Symbol
``[11:8]``   Block exponent e, 0 to 15
``[63:32]``  Noise variance sigma squared, unsigned 32-bit, used only when
             irc=0
===========  ==============================================================

The block scales the received samples of the symbol by 2^e, saturating to
16 bits. The channel, the noise variance and the covariance are not scaled.
The noise variance and the covariance are given in units of the squared LSB
of the scaled samples.

A group with g REs consists of two channel beats, then two covariance beats
when irc=1, then ceil(g/2) RE beats. A complex sample of H or of an RE is a
32-bit word with 16-bit two's complement I in the low half and Q in the high
half. The two channel beats form one 512-bit word, first beat low. Each
off-diagonal covariance entry is a 64-bit field with the 32-bit two's
complement real part low and the imaginary part high.

=============  ==================  =============================================
Beat           Bits                Content
=============  ==================  =============================================
Channel        ``[32k+31:32k]``    h[r][l] for receive antenna r and layer l, 0
                                   to 3 each, with k = 4r + l, counted over
                                   both beats
Covariance 1   ``[31:0]``          d0, unsigned 32-bit
Covariance 1   ``[63:32]``         d1, unsigned 32-bit
Covariance 1   ``[95:64]``         d2, unsigned 32-bit
Covariance 1   ``[127:96]``        d3, unsigned 32-bit
Covariance 1   ``[191:128]``       Entry (0,1)
Covariance 1   ``[255:192]``       Entry (0,2)
Covariance 2   ``[63:0]``          Entry (0,3)
Covariance 2   ``[127:64]``        Entry (1,2)
Covariance 2   ``[191:128]``       Entry (1,3)
Covariance 2   ``[255:192]``       Entry (2,3)
RE             ``[127:0]``         First RE
RE             ``[255:128]``       Second RE
Within an RE   ``[32r+31:32r]``    Received sample of antenna r
=============  ==================  =============================================

Rows and columns of H beyond rx and layers, and covariance entries beyond rx,
are ignored. The covariance beats hold the upper triangle of the 4x4
Hermitian noise covariance. Entry (i,j) above the diagonal (i < j) carries
E[n_i conj(n_j)], where n_i is the noise in the received sample of antenna i,
and the entry below the diagonal is its conjugate. The last RE beat of a
group with odd g carries one RE, and its upper half is ignored.

An RE is saturated when any I or Q sample of its first rx antennas equals
-32768 or +32767 at the input or saturates in the scaling. In an irc=1 job
an RE is also saturated when a part of its whitened y falls outside -32768
to 32767 and is clamped, and every RE of a group is saturated when a part of
one of the group's first layers whitened H columns is clamped in the same
way. An erased RE is never saturated. Saturated REs are counted when they
leave the block and their LLRs are attenuated.

Matching headers to descriptors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A header beat is matched against the queue of its carrier, oldest first, by
symbol number, as the queue stands in the cycle the header is accepted. The
first queued descriptor with that symbol becomes the packet's job and leaves
the queue. Each descriptor queued ahead of it also leaves the queue and is
closed out as num_re erased REs, counting one framing error each. A
descriptor pushed after the header was accepted is never its match, even
while the header waits behind a close-out.

A header whose carrier is not built, or which matches no queued
descriptor, starts a dropped packet. Its beats are discarded up to and
including TLAST and one framing error is counted for the carrier (the block
framing counter for a carrier that is not built).

A header that is accepted with no open symbol and whose match is the oldest
entry claims it in the cycle it is accepted, so ``QUEUE`` and the full rule
no longer count it from the next cycle. Otherwise the entries leave one at a
time as their close-outs start, and the match leaves last. Every entry the
header takes has left by the first cycle after the header in which
``TREADY`` is high.

Framing errors
~~~~~~~~~~~~~~

The descriptor fixes the expected beat sequence exactly. Every deviation is
handled as follows, and every case counts one framing error on the job's
carrier unless stated.

* A header beat while a symbol is open closes that symbol. Its missing REs
  are erased and the new header is processed normally.
* A channel, covariance or RE beat whose kind or group index is not the one
  expected drops the rest of the packet. The beat and every beat after it up
  to and including TLAST are discarded, and the missing REs are erased.
* TLAST on a beat before the last expected RE beat ends the symbol after
  that beat. The missing REs are erased.
* A symbol whose last expected RE beat lacks TLAST is complete. The beats
  that follow it are discarded up to and including TLAST.
* Beats that arrive with no open packet, after reset or after a dropped
  packet ended, are discarded up to and including TLAST and count once in
  the block framing counter.

A header beat ends every drop state (excess beats, a dropped packet, an
aborted packet, beats after reset) and starts a new packet, so an error on
one carrier never consumes a packet of the other.

Every queued descriptor therefore produces exactly num_re output REs unless
its carrier is aborted.

A framing error is counted in the cycle after the beat that reveals it is
accepted. The errors found by a header that waits behind a close-out, and
those of the entries closed out ahead of its match, are counted as the
header is processed, by the first cycle after the header in which
``TREADY`` is high.

Input stall after a close-out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The missing REs of a symbol that ends early, and the num_re REs of a
descriptor closed out ahead of a match, are issued as erased REs one a
cycle. ``TREADY`` is low while they are issued. One parser serves the whole
stream, so the stall holds up the input of both carriers.

After the parser an erased RE takes the same path as any other RE, one
record a cycle, and it holds one of its carrier's 128 reorder slots until
its zero bytes leave. The close-out therefore runs at one RE a cycle until
the carrier holds every reorder slot and the erased REs waiting for one have
filled its dispatch queue (96 REs in the large build, 48 in the small build)
and the RE buffers ahead of it. From then on the parser issues an erased RE
only as an RE of the same carrier leaves the block, so the carrier's output
sets the pace. The output carries one erased RE a cycle when an RE has at
most 32 LLR bytes, and 32 bytes a cycle otherwise.

The stall starts in the cycle after the beat that ends the symbol (TLAST, a
beat out of sequence or a header) and ends in the first cycle with
``TREADY`` high. It lasts at most::

   W + max(M, ceil(M * B / 32)) + R + N + S + H + 32 cycles

with the terms below.

=====  ===================================================================
Term   Meaning
=====  ===================================================================
M      Erased REs issued in the stall, over every close-out it contains
B      LLR bytes of one erased RE, layers x qam of its descriptor (the
       largest, when the stall closes out more than one descriptor)
W      Cycles from the start of the stall until every earlier RE of the
       same carrier has left the block, or 0 if they left before. At the
       target input rate with no output backpressure this is at most the
       1,024-cycle latency target
R      REs of the other carrier accepted before the stall that leave
       during it
N      Output beats of the other carrier accepted during the stall
S      Cycles of the stall with the output ``TREADY`` low
H      Queue entries popped by a header that waits behind the stall
32     The path from a freed reorder slot back to the parser, and the
       issue of the last erased RE
=====  ===================================================================

Because the parser issues at most one erased RE a cycle, the stall also
lasts at least M cycles, for example 3,276 cycles for a descriptor closed
out whole. With nothing of the carrier left in the block, no output
backpressure and at most 32 bytes an RE, the bound reduces to
M + R + N + H + 32 cycles.

A close-out faster than one RE a cycle is not provided, because every unit
from tbr_irc to tbr_egr moves one RE record a cycle and the dispatch queue and
reorder buffers take one write a cycle, so it would need a second record lane
or run-length erased records through five units and would only shorten the
part of a close-out that fits in the reorder slots and the dispatch queue.

Output stream
-------------

Each RE produces layers x qam LLR bytes. Within an RE the bytes are ordered
by layer, then by bit index b0 to b(qam-1) of the TS 38.211 modulation
mapping, and a positive LLR favours the bit value 0. The REs of one symbol of
one carrier are packed back to back in subcarrier order into a packet of
32-byte beats, byte 0 in ``TDATA[7:0]``. A new symbol always starts a new
beat. The last beat of a symbol carries ``TLAST`` and may be partial.

=====================  ==================================================
Field                  Meaning
=====================  ==================================================
``TKEEP``              Valid bytes, always the low bytes of the beat
``TID``                Carrier
``TUSER[3:0]``         Symbol
``TUSER[15:4]``        Subcarrier of the RE that owns byte 0
``TUSER[21:16]``       Index of byte 0 within that RE's LLR bytes
``TUSER[22]``          Abort flag
=====================  ==================================================

Beats of the two carriers may interleave in any order. Within one carrier the
beats come in symbol order as the headers arrived, and every symbol ends with
TLAST. An erased RE produces zero bytes.

An RE leaves the block when the beat that carries its last LLR byte is
accepted. The RE-level counters (``CNT_SAT``, ``CNT_RANK`` and ``CNT_CAP``)
count REs as they leave. ``CNT_RANK`` counts a group once, at the first
non-erased RE of the group, when any of the group's layers is rank flagged.
An erased RE is never saturated and never hits its cap.

The sink may hold ``TREADY`` low at any time. While ``TVALID`` is high and
``TREADY`` is low the beat and all output fields stay stable.

Abort
-----

Writing 1 to bit c of ``ABORT`` aborts carrier c:

* its descriptor queue is emptied,
* the packet of carrier c being received, if any, is dropped up to and
  including its TLAST or the next header beat, without a framing error,
* every RE of carrier c's earlier jobs that has not yet left is discarded,
* if carrier c's output packet is open (a beat of a symbol was sent without
  TLAST), one beat with ``TKEEP`` zero, ``TDATA`` zero, ``TLAST`` high, the
  abort flag set, the open symbol in ``TUSER[3:0]`` and zero in the other
  ``TUSER`` fields closes it.

A beat of carrier c that is already presented (``TVALID`` high) when the
abort takes effect is not discarded. It stays on the bus until it is
accepted, as the output stability rule requires, and its REs leave and are
counted. Unless it carries TLAST, that beat opened or kept open the output
packet, and the abort beat follows it to close the packet. ``ABORT`` bit c
reads 1 until both beats have gone, which can be long after the write while
the sink holds ``TREADY`` low. ``ABORT`` bit c reads 0, and cause 6 of the
carrier reads set, from the second cycle after the last of those beats is
accepted, or after the ``ABORT`` write when no beat is owed.

Carrier c's output thus holds a prefix of the expected REs, in order, and
then at most one abort beat. Its RE-level counters count exactly the REs that
left. The other carrier is neither stalled nor altered, and its output is
bit-identical to a run without the abort. ``ABORT`` bit c reads 1 until the
input parser has given up the carrier's packet (its remaining beats are then
dropped as they arrive) and the output flush is finished, and then cause 6 of
the carrier sets. Descriptors pushed after the abort write are kept and used
normally. Writing ``ABORT`` while the abort of the same carrier is still in
progress aborts again. A carrier can be aborted as often and as fast as the
APB port allows, and every such write completes in its first access-phase
cycle.

Ordering and collisions
-----------------------

* An abort takes effect in the cycle its ``ABORT`` write completes. A push
  takes effect in the cycle after its ``PUSH`` write completes.
* A push and a header beat of the same carrier in the same cycle: the header
  sees the queue without the new entry, and the push sees the queue with the
  entry the header claims.
* An abort and a header beat of the same carrier in the same cycle: the
  header's packet is dropped.
* An abort of carrier c and a beat that would count a framing error on
  carrier c in the same cycle: the abort wins and no framing error is
  counted. This includes a header of either carrier that closes carrier c's
  open symbol, and a header of carrier c that matches no descriptor. A
  header of the other carrier in that cycle is processed normally. This
  applies to beats accepted and header steps taken in the cycle the abort
  completes. An error revealed by a beat accepted in the cycle before is
  counted, in the abort's cycle.
* An abort of carrier c while a header of carrier c waits behind a
  close-out: the header's packet is dropped, and entries it has not yet
  closed out count no framing error. Errors counted before the abort stay
  counted.
* Output beats of different carriers are in free order. Within a carrier the
  order is fixed as above.

Reset
-----

There is one clock domain, so a reset always resets the whole block. From
the first rising clock edge with ``i_rst_n`` low until ``i_rst_n`` rises,
``o_s_tready``, ``o_pready``, ``o_m_tvalid`` and ``o_irq`` are low, and no
transfer is accepted on any port. Reset clears every register to the value
given in the register map, empties both descriptor queues and discards every
job, RE and output beat in flight. No abort beat is sent for an output packet
cut by reset.

The block accepts traffic in the first cycle after ``i_rst_n`` rises. An APB
access that starts in that cycle completes normally, and ``o_s_tready`` is
high in that cycle, so an input beat presented then is accepted. Because the
input parser starts with no open packet, beats that continue a packet cut by
the reset are dropped up to and including their TLAST and counted once in the
block framing counter. A header beat always starts a new packet.
