Test plan
=========

We verify Tiburon-MIMO at three levels. The C model is checked against
floating-point references and py3gpp, the hardest units run in benches of
their own, and the top-level testbench compares the output beats and
register reads with the model. The verification note describes the benches
and the rules of comparison. Random tests run on fixed seeds.

The Covers columns below name what each test is there for:

- C1 to C5, the corner cases of the requirements (table below),
- I1 to I4, the invariants of the requirements (table below),
- R1 to R11, S1 to S4 and Q1 to Q5, the cases of the design review,
- the targets of the requirements (throughput, latency, accuracy,
  robustness) and the rates of the unit notes,
- reset, a reset alone, in mid-traffic, and an access in the first cycle
  after it,
- collision, requests that meet on one register or resource, with the
  outcome that the interface note gives,
- otherwise the feature of the requirements that the test covers.

Unit benches and model checks
-----------------------------

The targets below run in ``make test``, except ``make accuracy``.

.. list-table::
   :header-rows: 1
   :widths: 16 62 22

   * - Target
     - Checks
     - Covers
   * - ``test-model``
     - The model's registers and collisions, stream sequences, framing
       errors, aborts, saturation and events, its QR, rank rule and
       whitening against floating point, and the packing of each DPI
       record against tbr_pkg in both builds
     - DPI boundary
   * - ``test-back``
     - The model's search, pool and LLRs on worked cases (child order on a
       boundary, list stops, full enumeration of one layer, greedy
       completion, pool refunds and bonus, LLR rounding, clipping,
       attenuation and TS 38.211 labels), and 3,000 random jobs a build,
       each result checked for its count, expansions within cap plus
       levels, the cap-hit rule, leaf metrics recomputed from the path,
       order and no repeated path
     - I1, I4 on the model
   * - ``test-py3gpp``
     - Gray mapping of every QAM and single-layer LLRs against py3gpp.
       Clipped bits from 64-QAM up are checked for sign and maximum
     - R3, accuracy
   * - ``test-qr``
     - tbr_qr with tbr_rot in both builds, seeds 1 and 22. Back-to-back
       groups at full rate, stalls on both sides with erased REs, rank-2,
       zero and maximum sigma squared, tiny, full-scale and mixed channels
       at every layer, antenna and QAM count, rank-flag rates, a reset in
       mid-traffic and a full output buffer. Each decomposition and
       lattice RE is compared with the model bit for bit, and R and G with
       a float QR. The latency must be 309 cycles (161 small) with an empty
       output buffer and at most 320, groups must be taken every 8 cycles,
       tbr_rot must pass at least 0.49 RE a cycle, admission must stop at
       the output buffer's size, fewer than 0.5% of i.i.d. groups may be
       flagged at 20 and 30 dB, and at least 80% of rank-2 groups must be
       flagged at 20 dB (large build)
     - Q2, Q4, Q5, unit rates
   * - ``test-qr-tiny``
     - The QR bench, large build, seed 1, with 3,000 full-size 1024-QAM
       groups of entries near 1 LSB and sigma squared under 41, where G
       sits closest to its tolerance
     - accuracy of G
   * - ``test-irc``
     - tbr_irc in both builds, seeds 1 and 2. Line rate at irc=1 with an
       interferer at every INR from 0 to 40 dB, irc=0 and irc=1 alternating,
       stalls, gaps and erased REs, two interferers, zero-pivot, zero,
       indefinite and tiny covariances, and a reset in mid-traffic. Whitened
       H and y are compared with float whitening within the stated bound and
       with the model bit for bit. The latency must be at most 96 cycles,
       the RE output 0.5 a cycle at line rate, and no port may be ready in
       reset
     - unit rates, reset
   * - ``test-irc-w1`` to ``test-irc-w6``
     - The tbr_irc bench, both builds, seed 1, on the cases of the whitening
       review (whitening note, Review cases). W1 offers a group every 8
       cycles into a held output and must never take a group while the
       factor stands still. W2, W3, W4 and W6 are known issues
     - whitening review
   * - ``test-srch``
     - One engine in each build. Phases cover every QAM and layer count,
       boundary ties, the cap before any leaf, a single layer with lists
       that empty, random traffic under a stalling consumer, stale jobs
       loaded stale and made stale in flight, a reset with a job offered in
       the first cycle after it, and the expansion rate with work always
       pending. Each result is compared with the model. It fails unless
       cap hits, greedy completion, emptied lists, leaf stops, held passes
       and child ties were reached, and unless the engine expands in every
       cycle that a full result buffer does not hold while work waits
     - C1, C2, C3, I1, I2, I4, R1, R6, S2, S4
   * - ``test-llr``
     - tbr_llr in both builds on directed results (ties, equal tie keys, a
       layer with no counter-hypothesis, identical leaves, saturated
       metrics, empty) and 6,000 random ones, with stale records, aborts
       and erased REs in the bypass. Each LLR record and refund is
       compared with the model. Bursts from each requester and from all at
       once must take one record a cycle, and a waiting offer may see at
       most NUM_ENGINES other transfers
     - C1, C4, I3
   * - ``test-formal-sva``
     - The formal harnesses with their SVA twins, small build, seeds 1, 2
       and 3, with resets in mid-traffic. Fails if a property was never
       exercised
     - I1 to I4 (proof properties)
   * - ``accuracy``
     - The accuracy targets on the C model, outside CI (verification note,
       Accuracy)
     - accuracy

Top-level tests
---------------

``dv/tests/cases/tests.txt`` holds one line per run: the test, the build,
the kind and any plusargs. ``make test`` runs the short runs, and ``make
test-long`` the long ones. A run is named in the logs as test and build
followed by its plusargs without ``+`` and ``=``, for example
``random.large.seed2``. In the Runs column "both" means both builds, and a
long run is marked as such.

.. list-table::
   :header-rows: 1
   :widths: 17 13 52 18

   * - Test
     - Runs
     - Stimulus and checks
     - Covers
   * - ``smoke``
     - both
     - One symbol of one carrier, each beat against the model
     - I3
   * - ``random``
     - both, and long on large with ``+SEED=2`` and ``+SEED=3``
     - Twelve symbols per carrier with random descriptors, SNR, exponents,
       saturation and interferers, source at 80% and sink at 70%
     - C3, I1 to I4
   * - ``random_long``
     - both, long
     - 200 symbols per carrier with framing errors mixed in
     - I3, robustness
   * - ``stall``
     - large
     - Sink at 0, 10, 50, 90 and 100%, then long stall stretches
     - I3
   * - ``stall_long``
     - large, long, ``+SEED=4``
     - As ``stall`` with four symbols at each rate
     - I3
   * - ``full_symbols``
     - large, and long on small
     - Two consecutive 3,276-RE symbols on one carrier. Two packets of the
       full size, in order
     - R2
   * - ``reject_middle``
     - both
     - A rejected middle descriptor, then a symbol that is pushed and never
       sent
     - R4
   * - ``missing_tlast``
     - large
     - Carrier 0 without TLAST, then carrier 1 and carrier 0 again
     - R5, S1
   * - ``drop_states``
     - both
     - Each drop state (excess, sequence error, no descriptor, aborted
       packet, beats after reset) ended by a header of the other carrier
     - S1, R8, reset
   * - ``header_closes``
     - both
     - Carrier 0 stops three RE beats into a symbol without TLAST, and a
       header of carrier 0, then of the other carrier, closes it with
       erased REs and one framing error on carrier 0 alone
     - S1
   * - ``header_tlast``
     - both
     - A matched header with TLAST ends its symbol with all REs erased and
       one framing error, and an unmatched one is a dropped packet of one
       beat
     - Q1
   * - ``unbuilt_carrier``
     - small
     - A carrier 1 header naming a symbol queued on carrier 0 must not take
       it. It counts once in ``CNT_BLOCK`` and not in carrier 0's
       ``CNT_FRAMING``
     - input checks
   * - ``ignored_fields``
     - both
     - Random bits in every field that the interface note declares
       ignored. Half of the ignored samples are full scale and no other
       sample saturates, so ``CNT_SAT`` must stay zero
     - input parsing
   * - ``b2b_headers``
     - both, ``+ROUNDS=6`` on large
     - Descriptors queued ahead of their beats, each sent whole, as a lone
       header, as a header with TLAST or not at all. Packet sizes and
       framing counts must match the queue, and at a source rate of 100% a
       header must be accepted in the cycle after a header, a TLAST and a
       group's last beat
     - S1
   * - ``b2b_headers_stall``
     - both, ``+ROUNDS=6`` on large
     - As ``b2b_headers`` with the source at 60% and the sink at 70%
     - S1
   * - ``regs``
     - both
     - Reset values, all addresses read, unaligned addresses, random writes
       with strobes read back against the model, IRQ enable and W1C
     - reset
   * - ``reject_codes``
     - both
     - Each reject code and the priority of the rules
     - rejects
   * - ``queue_full``
     - both
     - Eight pushes, a ninth valid and an invalid push to the full queue,
       then the queue drains and takes a new descriptor
     - descriptor queue
   * - ``queue_full_pop``
     - both
     - A push to a full queue while the header of its oldest entry is
       accepted around the completion cycle. A header accepted before that
       cycle lets the push in, and a later one leaves it rejected (code 1)
     - collision
   * - ``push_header``
     - both
     - A header of the same symbol accepted from before a PUSH to two
       cycles after it completes. A header up to the completion cycle
       misses the descriptor (one framing error, no output, ``QUEUE`` reads
       1), and a later one takes it
     - collision
   * - ``push_strobe``
     - both
     - ``DESC0`` to ``DESC2`` written a byte or two at a time and read back
       against the test's own merge. A ``PUSH`` with any strobe set pushes,
       and one with none leaves ``PUSH_STATUS``, ``QUEUE`` and
       ``CNT_REJECT`` alone
     - collision
   * - ``cnt_clear``
     - both
     - A ``CNT_BLOCK`` clear and an ``IRQ_STATUS`` W1C in the cycle of a
       stray beat and one cycle later
     - collision
   * - ``cnt_clear_carrier``
     - both
     - As ``cnt_clear`` for ``CNT_FRAMING``, ``CNT_SAT`` and ``CNT_CAP`` of
       each carrier and their causes, on a header with no descriptor, a
       saturated RE and a noise RE at cap 1
     - collision
   * - ``cnt_clear_rank``
     - both
     - As ``cnt_clear_carrier`` for ``CNT_RANK`` and cause 3, on an RE whose
       channel is zero past the first layer
     - collision
   * - ``cnt_clear_reject``
     - both
     - A push with symbol 14, with a clear of ``CNT_REJECT`` or a W1C of
       cause 0 before the PUSH or 0 to 2 idle cycles after it. A clear
       completing up to the event cycle keeps the count, and a later one
       removes it. ``o_irq`` rises two cycles after the PUSH completes
     - collision
   * - ``cnt_strobe``
     - both
     - Counter writes with no strobe leave the count, and writes with any
       strobe set clear all of it whatever the data. A ``CNT_BLOCK`` clear
       with partial strobes meets a stray beat as in ``cnt_clear``
     - collision
   * - ``irq_lag``
     - both
     - ``o_irq`` high in the cycle after a W1C completes and low in the
       next, W1C runs around the event cycle for the pivot and abort causes,
       and ``o_irq`` rising and falling two cycles after an ``IRQ_ENABLE``
       write
     - collision
   * - ``abort``
     - both
     - Carrier 0 aborted on pure noise with threads of both carriers in
       flight, then a new job. In the large build the run repeats without
       the abort, and carrier 1 must be bit-identical between the two
     - C5, R7, robustness
   * - ``abort_in_flight``
     - large
     - Carrier 0 aborted at the first output beat of carrier 1, with short
       noise symbols at full cap alternating between the carriers. At least
       one expected beat is discarded, at most one abort beat leaves,
       carrier 1 gives all six packets and carrier 0 takes a new job
     - C5, R7, Q1
   * - ``abort_both``
     - large
     - One ``ABORT`` write of 3 with output of both carriers owed and an
       entry queued on each. Each carrier ends as an abort of it alone would
       end it, then takes a new job
     - C5
   * - ``abort_overlap``
     - both
     - An abort held in progress by a sink stall with carrier 0's packet
       open, then a second ``ABORT`` and a PUSH during it. ``ABORT`` reads 1
       and ``QUEUE`` 1 until the sink returns, then one abort beat and cause
       6, and the new job runs without a framing error
     - collision
   * - ``abort_header``
     - both
     - As ``push_header`` with an ``ABORT`` write, for each pair of aborted
       and header carrier. A header of the aborted carrier up to the
       completion cycle gives no output and no framing error, a later one
       one framing error, and a header of the other carrier its packet
     - collision
   * - ``abort_framing``
     - both
     - As ``abort_header`` for a header with no descriptor and for a header
       closing an open packet four REs short. A beat in the abort's
       completion cycle counts no framing error, and ``o_irq`` rises three
       cycles after a header far behind the abort
     - collision
   * - ``abort_closeout``
     - both
     - An abort 64 cycles into a close-out stall (a truncated symbol with
       the sink held or running, and a skipped descriptor). A beat already
       presented leaves unchanged, followed by an abort beat if the packet
       is open, and nothing else of the old jobs leaves. ``TREADY``
       returns within 5,000 cycles
     - collision
   * - ``abort_strobe``
     - both
     - ``ABORT`` writes with data zero, with no strobe, with ``PSTRB[0]``
       clear, and with only unbuilt-carrier bits set abort nothing. Writes
       with ``PSTRB`` 0001 then abort carrier 0, and carrier 1 alone
     - collision
   * - ``abort_repeat``
     - both, with ``+ABORTS=7``, ``8``, ``9`` and ``16``
     - Carrier 0's job of 16 pure-noise REs (one layer, two antennas, the
       largest QAM and list, cap 64, ``llr_shift`` 0, channel entries of
       300 LSB, noise of 3,000 LSB, sigma squared 18,000,000) is pushed in
       cycle 25 and its packet sent from cycle 26. That many ``ABORT`` writes
       then complete back to back from cycle 71, while its REs are still in
       the front end, and a job of 8 REs at cap 10 is pushed 21 cycles after
       the last (cycle 106 for eight writes). The schedule is checked. Nothing
       of the first job may leave, no abort beat may appear, and the new
       job's packet must leave whole
     - collision, E1
   * - ``abort_other_push``
     - large
     - The carrier-0 job of ``abort_repeat`` pushed in cycle 25, and a job on
       carrier 1 pushed in cycle 47 with its packet from cycle 49. Seven
       ``ABORT`` writes of carrier 0 complete in cycles 89 to 101 and the
       eighth has its setup phase in cycle 102. A PUSH of carrier 1 starts
       in the next cycle, and that symbol's header is accepted in cycle 167.
       The PUSH must wait no longer than its own 12 cycles, nothing of
       carrier 0 may leave, and both packets of carrier 1 must leave whole
       with no framing error
     - collision, robustness, E1
   * - ``abort_storm``
     - both with ``+SEED=1`` (``+BURSTS=4`` on large), and long on both
       with ``+BURSTS=40``
     - Random jobs on both carriers under random sink stalls, and bursts of
       1 to 20 ``ABORT`` writes on one carrier or both. The writes come back
       to back or spaced, with pushes between them, around a PUSH, while the
       held sink stalls the input, and timed to a header beat. Each write
       cuts every beat its carriers owe except one on the bus, and jobs
       pushed after the last write leave whole. In the large build carrier 1
       must match a run of the same plan without the writes
     - C5, collision, E1
   * - ``abort_other_queue``
     - large
     - Carrier 0's first job is aborted by eight writes back to back while
       carrier 1 has jobs queued and in flight, and a PUSH of each carrier
       follows at once. Carrier 1's headers take their descriptors with no
       framing error, and its output matches a run without the aborts beat
       for beat, every packet whole
     - C5, robustness, E1
   * - ``abort_reset_write``
     - both
     - After seven writes on carrier 0's first job, with a push rejected, an
       entry queued and, on large, carrier 1's output packet open, reset
       falls in the access phase of the eighth write, which therefore never
       completes. The write is given again in the first cycle after reset and
       completes in the next. Every register reads its reset value, nothing
       of the old jobs leaves and no abort beat closes the cut packet. A new
       job then takes eight writes, and the job after it leaves whole
     - reset, E1
   * - ``abort_presented_beat``
     - both
     - Eight writes while a beat of carrier 0's first job is presented under
       a stopped sink. The writes complete while the sink still stalls, the
       beat stays on the bus as it is, ``ABORT`` reads 1 until the beat and
       the abort beat have gone, and a new job follows whole
     - collision, E1
   * - ``abort_behind_other``
     - large
     - With the sink stopped, carrier 0's REs wait in the front end behind
       more carrier 1 REs than its reorder slots and dispatch queue hold.
       Eight writes abort carrier 0 there, and the sink returns 600 cycles
       after the first. Carrier 1 sends its whole packet, nothing of carrier
       0's job leaves, and carrier 0's next job leaves whole
     - collision, E1
   * - ``abort_both_eighth``
     - large
     - Seven writes abort carrier 0, and once carrier 1's output has started
       the eighth names both carriers and aborts both in its cycle. Carrier
       1's queue is then empty, no owed beat of either carrier leaves except
       one on the bus, no framing error is counted, and both carriers take
       new jobs
     - collision, E1
   * - ``reset_mid``
     - both
     - A reset with a push and a packet in flight, and an idle one with a
       header waiting. After each, a read starts in the first cycle and
       completes in the next, and the presented beat is accepted. The tail
       counts once in ``CNT_BLOCK``, the header once in ``CNT_FRAMING``
     - R8, Q4, reset
   * - ``reset_state``
     - both
     - A reset with all registers away from their reset values and each
       queue, packet, abort and PUSH in progress. In the first cycle after
       it a header is accepted and a PUSH starts, which is rejected with
       code 3, and nothing of the old jobs leaves
     - reset
   * - ``robust``
     - both, and long on large with ``+SEED=5``
     - 2% saturated REs, 1% rank-2 groups, sigma squared zero, one truncated
       and one overlong symbol. Output sizes and counters against the model
     - robustness, R6, Q1
   * - ``robust_full``
     - large, long
     - The robustness mix on carrier 0 at line rate over three full
       symbols, then carrier 1's clean packets alone, which must match beat
       for beat. The close-out stall must last one cycle per missing RE at
       least and the interface note's bound at most
     - robustness, Q1, Q3
   * - ``corner``
     - both
     - Boundary points for every layer count, cap 1 and cap 3 on pure
       noise, one layer at 64-QAM and the largest QAM with short lists
     - C1 to C4, R3, R6
   * - ``result_select``
     - both, and ``+SEED=2`` on large
     - Erased REs fill all reorder slots while the sink is held, so noise
       REs at cap 64 and cap 1 queue and then finish together. Fails unless
       half the engines offer a result in one cycle, the bypass meets an
       engine result and a record waits at tbr_llr
     - C2, I3, S2
   * - ``result_select_abort``
     - both
     - The same rounds, carrier 0 aborted when a quarter of the engines
       offer a result and three or more records of carrier 0 wait. At
       least one stale record reaches tbr_llr, carrier 0 then runs a new
       job, and carrier 1 gives its eight packets with every RE once
     - C5, I3
   * - ``irc_interferer``
     - both
     - irc=1 with one interferer 30 dB above the noise, the covariance beats
       carrying the true covariance
     - whitening
   * - ``irc_zero_pivot``
     - both
     - A covariance with one antenna's row and column cleared, for each
       antenna, and an all-zero one set the pivot cause. White noise and
       irc=0 leave it clear
     - loading floor
   * - ``irc_abort_pivot``
     - both
     - A zero-pivot irc=1 job aborted as soon as its TLAST is accepted, with
       causes 5 and 6 cleared once ``ABORT`` reads 0. Cause 5 must stay clear
       as in the model. Known issue (review case W5)
     - loading floor, abort
   * - ``irc_alternate``
     - both
     - irc=0 and irc=1 alternating by symbol, in opposite phase on the two
       carriers, with an interferer 20 dB above the noise
     - whitening, shadow configuration
   * - ``irc_clamp``
     - both
     - The W3 covariance of the whitening review on two antennas. One group
       has an RE y = (-20,000, 20,000), real, and the other group has that
       vector as H column 0, so these REs clip in the whitening alone. The
       model must mark exactly them, ``CNT_SAT`` must count them, cause 2
       must set and their LLRs must leave attenuated
     - saturation, whitening review
   * - ``irc_sat_boundary``
     - both
     - The same covariance. The testbench works out the whitening matrix
       from the whitening note and sets y, and in four groups H column 0, so
       that a part of the whitened vector lands exactly on 32,767 or
       -32,768, or one LSB beyond. Input samples of -32,767, -32,768 and
       32,767 and the ``irc_clamp`` vectors follow. The model must mark
       exactly the REs beyond the s16 range or on the input rule. This test
       and the three below read ``CNT_SAT`` and cause 2 after every job
     - saturation
   * - ``irc_sat_unused``
     - both
     - The ``irc_clamp`` vector in every H column from ``layers`` up, at 1
       layer on 2 antennas and 2 layers on 4. No RE is saturated and the
       output equals that of the same draw with those columns clear. The
       vector in column 0 then saturates every RE
     - saturation
   * - ``irc_sat_off``
     - both
     - The samples of the two tests above with irc=0. Only the REs on the
       input rule are saturated
     - saturation
   * - ``irc_sat_wide``
     - large
     - 4 layers on 4 antennas on both carriers at once, with a clamped y and
       a clamped H column on either carrier or on neither, over four passes.
       The counters equal the model's, and a carrier's output is
       bit-identical in every pass in which its own job is the same
     - saturation, robustness
   * - ``hol_drain``
     - large
     - Sink held off for 1,500 cycles, then at least 51 REs in 64 cycles
     - R11
   * - ``perf``
     - both
     - Pure noise at line rate
     - throughput, latency, R10, S2, S3, S4
   * - ``perf_clean``
     - large
     - As ``perf`` at 40 dB
     - throughput, latency
   * - ``perf_full``
     - both, long with and without ``+IRC=1``, and short with
       ``+SYMBOLS=1 +IRC=1``
     - As ``perf`` over four 3,276-RE symbols per carrier (one in the short
       runs), group 4, cap 64, full list and 4 rx
     - throughput, latency, R10, S3
   * - ``easy_noise``
     - large
     - 1,000 easy REs with a one-leaf list, then pure noise in the same
       symbol
     - R9, R10, latency
   * - ``easy_noise_full``
     - large, long
     - As ``easy_noise`` with a 3,276-RE symbol on each carrier
     - R9, latency
   * - ``snr_sweep``
     - both, long
     - Ten 3,276-RE symbols at line rate from -5 to 40 dB in 5 dB steps,
       alternating between the carriers
     - throughput, latency

Line-rate tests
~~~~~~~~~~~~~~~

The line-rate tests (``perf``, ``perf_clean``, ``perf_full``,
``easy_noise``, ``easy_noise_full`` and ``snr_sweep``) pace the channel,
covariance and RE beats of each group of 4 so that REs arrive at 0.5 a cycle
in the large build and 0.25 in the small build. Header beats are not paced,
and the sink never stalls. A run fails when ``TREADY`` is low in any cycle
between the first and the last source beat, when the REs accepted from the
cycle of the first RE to that of the last fall short of that rate (both
carriers together in the large build), or when an RE leaves more than 1,024
cycles after its last input beat. An RE leaves when the output beat with its
last LLR byte is accepted.

Three further figures are printed and are not pass criteria:

- Engine slots lost. The shortest time an RE spends in tbr_disp is taken as
  the unit's own pipeline, and an RE waits from that point until it is
  loaded. In each cycle in which an RE waits, each engine with
  ``o_load_ready`` high and ``i_load_valid`` low loses one slot.
- Result buffer waits. The cycles in which ``result_wait`` of an engine is
  high, summed over the engines. Each is one pass of a stopped thread that
  found its engine's result buffer full.
- Reorder slots held. Per carrier, the REs loaded or bypassed less the
  slots that tbr_egr freed, the largest count, and the waiting cycles in
  which a carrier held 127 slots or more.

Limits of the top-level tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Some rules cannot be reached at the ports, and we test them elsewhere:

- Counter saturation at 0xFFFF_FFFF needs 2^32 events, months of
  simulation at the testbench's speed, and a write can only clear a
  counter. The tbr_cmd proofs (``a_cnt_step``, ``a_cnt_hold``,
  ``a_cnt_clear``) and ``make test-formal-sva`` cover it, and the coverage
  exclusions list the saturating arm.
- A clear of ``CNT_REJECT`` can never meet a reject in the same cycle. A
  reject comes only from a PUSH, which is counted in its completion cycle,
  and APB4 completes the next access two cycles later at the earliest, so
  ``cnt_clear_reject`` checks the clears on either side of the event.

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 38 20

   * - Id
     - Case of the requirements
     - Tests
     - Cover points
   * - C1
     - Received points exactly on a decision boundary, so children tie
     - ``corner``, ``test-srch`` tie phase, ``test-llr`` tie results
     - ``c_child_tie``, ``c_leaf_tie``
   * - C2
     - The cap reached before any leaf
     - ``corner`` (cap 1 and 3 on noise), ``result_select``, ``test-srch``
       cap phase
     - ``c_cap_before_leaf``
   * - C3
     - A single layer
     - ``corner``, ``random``, ``test-srch`` single-layer phase
     - ``c_layers_1``
   * - C4
     - A layer with no counter-hypothesis for any bit
     - ``corner`` (lists of one and two leaves), ``test-llr``
     - ``c_layer_no_counter``
   * - C5
     - One carrier aborted with threads in flight on both
     - ``abort``, ``abort_in_flight``, ``abort_both``,
       ``result_select_abort``
     - ``c_abort_both_in_flight``

Invariants
----------

The invariants are concurrent assertions in the RTL, so each bench that
instantiates the unit checks them in each cycle.

.. list-table::
   :header-rows: 1
   :widths: 6 30 34 30

   * - Id
     - Invariant
     - Assertions
     - Also checked by
   * - I1
     - A child's PED never falls below its parent's, and every list is
       sorted after each merge
     - tbr_srch_expand ``a_child_not_below_parent``, tbr_list
       ``a_a_sorted``, ``a_b_sorted``, ``a_e_sorted``, ``a_leaf_sorted``,
       ``a_exact_grows``
     - ``a_list_a_sorted`` and the other order assertions, the keep proofs and ``a_expand_grows``
   * - I2
     - The pre-decided node equals the true minimum
     - tbr_srch ``a_predecision_is_min``
     - ``a_srch_predecision`` (bounded)
   * - I3
     - Each RE enters and leaves exactly once, in order per carrier
     - tbr_ing_out ``a_re_position``, ``a_re_count``, tbr_disp
       ``a_slot_order``, ``a_sc_order``, ``a_one_re``, tbr_llr
       ``a_no_loss``, ``a_refund_once``, tbr_egr_lane ``a_slot_once``,
       ``a_re_order``
     - The top-level scoreboard, ``a_fifo_order``, ``a_cmd_order``,
       ``a_flow_order`` and ``a_flow_once`` (bounded)
   * - I4
     - Every thread retires within its cap plus a fixed bound
     - tbr_srch ``a_within_bound`` (cap plus two expansions per layer)
     - ``a_srch_bound`` (bounded)

Cover points
------------

The cover points are the labels in ``dv/coverage/tbr_cover.sv``. ``make
coverage`` takes the points it requires from the names in this plan, so a
point named here must be hit. ``c_unbuilt`` exists in the small build only and
``c_abort_both_in_flight`` in the large build only.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Group
     - Cover points
     - Tests
   * - Reset
     - ``c_reset_mid_traffic``, ``c_apb_after_reset``,
       ``c_beat_after_reset``
     - ``reset_mid``, ``drop_states``, ``reset_state``
   * - Stream backpressure
     - ``c_in_backpressure``, ``c_out_backpressure``, ``c_out_stall_long``
       (64 cycles held, then 32 taken)
     - ``random``, ``stall``, ``hol_drain``
   * - Counters and interrupt
     - ``c_irq``, ``c_framing``, ``c_block_framing``
     - ``regs``, ``cnt_clear``, ``robust``
   * - Reject codes
     - ``c_reject_queue_full``, ``c_reject_symbol``, ``c_reject_num_re``,
       ``c_reject_sc_range``, ``c_reject_layers``, ``c_reject_rx``,
       ``c_reject_layers_rx``, ``c_reject_qam``, ``c_reject_group``,
       ``c_reject_group_div``, ``c_reject_list``, ``c_reject_cap``
     - ``reject_codes``, ``queue_full``, ``reject_middle``
   * - Descriptor queue
     - ``c_queue_full``, ``c_pop_from_full``
     - ``queue_full``, ``queue_full_pop``
   * - Abort
     - ``c_abort``, ``c_abort_active`` (beat of an aborted job),
       ``c_abort_drop`` (stale job dropped in an engine),
       ``c_abort_both_in_flight``, ``c_abort_beat``, ``c_flush`` (reorder
       lane flushed), ``c_push_during_abort``, ``c_abort_again``,
       ``c_lat_drop`` (RE dropped at tbr_disp's input by the drop count),
       ``c_abort_during_drop`` (abort while the drop count of the carrier
       is not zero)
     - ``abort``, ``abort_in_flight``, ``abort_overlap``, ``drop_states``,
       ``abort_repeat``
   * - Input parsing
     - ``c_header_closes``, ``c_truncated``, ``c_erased_re``,
       ``c_overlong``, ``c_excess_beat``, ``c_sequence`` (wrong beat kind or
       group), ``c_orphan`` (beat with no open packet), ``c_no_match``,
       ``c_skipped``, ``c_header_tlast``, ``c_unbuilt``,
       ``c_full_symbols`` (two full symbols in a row)
     - ``missing_tlast``, ``header_closes``, ``robust``, ``drop_states``,
       ``random_long``, ``reject_middle``, ``header_tlast``,
       ``unbuilt_carrier``, ``full_symbols``
   * - Layers and QAM at the engines
     - ``c_layers_1``, ``c_layers_2``, ``c_layers_3``, ``c_layers_4``,
       ``c_qam_2``, ``c_qam_4``, ``c_qam_6``, ``c_qam_8``, ``c_qam_10``
     - ``random``, ``corner``
   * - Saturation, whitening and rank
     - ``c_sat_re``, ``c_sat_attenuated``, ``c_pivot_floor``,
       ``c_rank_flag``, ``c_rank_erased``
     - ``robust``, ``irc_zero_pivot``, ``cnt_clear_rank``
   * - Expansion pool and reorder slots
     - ``c_cap_shrunk`` (cap below the descriptor's as the pool drains),
       ``c_surplus_max``, ``c_bonus_max``, ``c_slots_full``,
       ``c_slot_wrap``
     - ``perf``, ``easy_noise``, ``result_select``, ``full_symbols``
   * - Search
     - ``c_child_tie``, ``c_leaf_tie``, ``c_cap_before_leaf``,
       ``c_leaf_stop``, ``c_no_candidate``
     - ``corner``, ``random``, ``test-srch``
   * - LLRs
     - ``c_bit_no_counter``, ``c_layer_no_counter``
     - ``corner``, ``test-llr``

Some cases have no cover point, because the test itself finds the case at
the ports and fails if it was not reached. These are the collisions of
``push_header``, ``abort_header``, ``queue_full_pop``, ``abort_framing``,
``abort_closeout`` and the counter-clear tests, the back-to-back headers of
``b2b_headers``, and the crowded and stale result selection of
``result_select`` and ``result_select_abort``.

Known issues
------------

A test that fails stays in the list. Its run is named in
``dv/tests/cases/known_issues.txt``, as the logs name it, followed by the
reason, one a line, and a failing unit target is named there by its make
target. ``make test`` and ``make test-long`` still run it and report it as
known without failing. The README's Known issues list holds these together
with the missed targets and the features not yet built.
