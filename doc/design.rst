Tiburon-MIMO design
===================

Tiburon-MIMO is a list sphere detector. A shared front end turns each channel
group into a noise-normalized triangular problem, and many small search
engines run the modified Dijkstra search of Kim and Park ("Implementation of
a High-throughput and Area-efficient MIMO Detector Based on Modified
Dijkstra's Search", Sections III and IV) side by side, one RE per thread. Each
RE's leaf list becomes max-log LLRs.

Units
-----

::

  APB4 -> tbr_cmd --- descriptor queues, abort, drop counts -------+
                                                                   v
  in -> tbr_ing -> tbr_irc -> tbr_qr -> tbr_rot -> tbr_disp -> tbr_srch x E -> tbr_llr -> tbr_egr -> out
                     |  REs ------------->^           |        (tbr_list inside)  ^
                     |                                +-- erased REs ------------+
                     +-- counters and flags to tbr_cmd from tbr_ing, tbr_irc and tbr_egr

=========  ========================================================  ===============
Unit       Job                                                       Rate
=========  ========================================================  ===============
tbr_cmd    APB4 registers, descriptor checks and queues, counters,   one push per
           interrupt, abort, records in flight                       access
tbr_ing    Packet parsing against the descriptor, block exponent,    1 beat/cycle
           saturation flags, erasure of missing REs
tbr_irc    irc=1: Cholesky of the noise covariance and whitening of  1 group per 8
           H and y. irc=0: pass-through                              cycles, 1 RE/cycle
tbr_qr     Sorted MMSE QR of [H; sigma I] on a CORDIC Givens array   1 group per 8
                                                                     cycles
tbr_rot    y-hat = G y, double-buffered group store                  0.5 RE/cycle
tbr_disp   RE queues, expansion pool and caps, engine loading,       1 RE/cycle
           reorder slot allocation
tbr_srch   One engine: 4 threads, one expansion a cycle              1 expansion/cycle
tbr_list   Lists A, B, E and the leaf list with bitonic merges       inside the loop
tbr_llr    Exact ML rescoring and max-log LLRs                       1 RE/cycle
tbr_egr    Reorder buffer per carrier, output packing                1 beat/cycle
=========  ========================================================  ===============

The algorithm of each unit is specified bit for bit in its own note:

* ``doc/frontend.rst``: tbr_cmd and tbr_ing
* ``doc/whitening.rst``: tbr_irc
* ``doc/qr.rst``: tbr_qr and tbr_rot
* ``doc/search.rst``: tbr_srch and tbr_list
* ``doc/dispatch.rst``: tbr_disp and tbr_egr
* ``doc/llr.rst``: tbr_llr

The ports, registers and stream formats are in ``doc/interface.rst``.

Every connection but the refund and the slot free is a valid/ready handshake
carrying one record of ``tbr_pkg``. A record moves when valid and ready are
both high. Outside reset a sender never withdraws valid and never changes the
record while valid is high and ready is low, except that ``tag.stale`` of an
RE tag can rise (Stale records).

=====================  ===============  ==============================================
Connection             Record           Content
=====================  ===============  ==============================================
tbr_ing to tbr_irc     ``grp_rec_t``    Job, group id, H, covariance, sigma squared
tbr_ing to tbr_irc     ``re_rec_t``     Job, position and flags, received samples
tbr_irc to tbr_qr      ``grp_rec_t``    Whitened H and its sigma squared
tbr_irc to tbr_rot     ``re_rec_t``     Whitened received samples
tbr_qr to tbr_rot      ``qr_rec_t``     R, G, permutation, rank flags
tbr_rot to tbr_disp    ``lat_rec_t``    y-hat with the group's R
tbr_disp to engines    ``search_t``     One search with its cap, broadcast, one
                                        valid per engine
tbr_disp to tbr_llr    ``re_tag_t``     An erased RE, which takes no engine
engines to tbr_llr     ``result_t``     Leaf list, slots used, cap flag
tbr_llr to tbr_disp    ``refund_t``     Slots used by a finished RE, no handshake
tbr_llr to tbr_egr     ``llr_rec_t``    LLR bytes of one RE in output order
tbr_egr to tbr_disp    ``slot_free``    One reorder slot of a carrier freed
=====================  ===============  ==============================================

Records of one carrier stay in order from tbr_ing to tbr_disp. Groups and REs
travel on separate streams. tbr_ing emits a group record together with the
first non-erased RE of the group (``grp_first``), so every group record has at
least one RE that uses it, and a unit that pairs REs with groups moves to the
next group exactly at an RE with ``grp_first`` set. Erased REs use no group.

Each record carries its job's sideband (``job_t``): carrier, a one-bit job
index and the job's descriptor.

Stale records
-------------

An abort of carrier c takes effect in the cycle t its ``ABORT`` write
completes, when tbr_cmd pulses ``o_abort[c]`` from a register. Every record of
carrier c that exists at the end of cycle t is stale from cycle t+1 on. A
stale record produces no slot free and no refund that takes effect, and no
output beat unless the beat is already presented on the output stream, where
it stays until it is accepted. The front end is not flushed. Stale records
are found in two ways.

* Between the parser's RE buffer and the input of tbr_disp the records of one
  carrier stay in order. tbr_cmd counts them per carrier as they enter the RE
  buffer and as tbr_disp takes them. At the abort pulse it copies the count,
  updated for the records entering and leaving in cycle t, into a drop count,
  and tbr_disp drops the carrier's records while that count is not zero
  (``o_lat_drop``). tbr_ing never stages a record of a job that an abort has
  ended, so every record behind the dropped ones is current.
* tbr_disp's queues, pool and load stage and tbr_egr's reorder buffer are
  emptied at the abort. Every other register from tbr_disp's bypass register
  to tbr_egr's input that holds an RE tag keeps a stale flag
  (``re_tag_t.stale``). It is set when ``o_abort`` of the tag's carrier
  pulses, and a tag written in the cycle of the pulse is written stale. A tag
  passed to the next unit carries its flag.

Neither way depends on how many aborts a record waits through, so a carrier
can be aborted as often as firmware writes ``ABORT``.

Number formats
--------------

=======================  ================  ============================================
Quantity                 Format            Notes
=======================  ================  ============================================
Received sample, H       s16, integer      Input LSB after the block exponent
Noise variance           u32, integer      Squared input LSB
Covariance diagonal      u32, integer      Squared input LSB
Covariance off-diagonal  s32, integer      Squared input LSB
R and y-hat              s16, 6 fraction   Noise-normalized lattice units
                         bits (Q9.6)
PAM symbol               s6 (s5 small)     Odd integer, -31 to 31
Metric                   u24, 4 fraction   Saturates at 2^24 - 1
                         bits
LLR                      s8                Symmetric, -127 to 127
=======================  ================  ============================================

tbr_qr scales R by c_M / sigma and G = Q1^H by 1 / sigma, where c_M is the QAM
normalization (1/sqrt(2), 1/sqrt(10), 1/sqrt(42), 1/sqrt(170), 1/sqrt(682))
and sigma squared the clamped noise variance. The engines therefore search
odd-integer PAM symbols s in a lattice with unit complex noise variance, and
a metric difference is a max-log LLR in natural units before the shift.

The engine works on 2 x layers real levels. Level 2k is the real part and
level 2k+1 the imaginary part of sorted layer k, and the search runs from the
last layer towards layer 0. Paths in ``leaf_t`` are indexed by level.

Ties
----

Every comparison of metrics in the engine and in tbr_llr orders candidates by
the metric and then by a tie key that is unique within a thread. The exact
keys are given in the search note. The RTL and the reference model use the
same total order, so they keep the same candidates.
