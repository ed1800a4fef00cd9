Test plan
=========

Tiburon-MIMO is verified against one transaction-level reference model, the
C fixed-point model in ``dv/model``, which the RTL must match bit for bit.
Expected values always come from that model or from an independent float
reference, never from the RTL. We check at three levels:

- The model itself, against float references (exhaustive ML for 4x4 16-QAM,
  an unbounded best-first list search) and against py3gpp for bit mapping
  and single-layer LLRs.
- Unit testbenches for the hardest units: tbr_qr with tbr_rot, one search
  engine (tbr_srch with tbr_list), and tbr_llr. Each drives its unit from
  the model's records and compares every output record.
- The top-level testbench, which drives tbr_top through an APB4 driver and an
  AXI4-Stream source, takes the output through a sink that stalls at random,
  and compares every output beat with the model over DPI.

Every run has assertions on and starts from random initial state
(``--x-initial unique``, ``+verilator+rand+reset+2``). Random tests run on
fixed seeds. A test passes only when it prints ``TEST PASSED`` and no
assertion fired.

Benches and make targets
------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Bench
     - Target
     - Scope
   * - Model self-test
     - ``make test-model``
     - Model sequences and the packing of every record between C and SV,
       in both builds
   * - Back-end references
     - ``make test-back``
     - Pool, search and LLRs of the model against exhaustive ML and the
       unbounded list search
   * - py3gpp check
     - ``make test-py3gpp``
     - Gray mapping of every QAM and single-layer LLRs against py3gpp
   * - Accuracy
     - ``make accuracy``
     - Vector error rate against exhaustive ML at 4x4 16-QAM, LLR sign
       agreement at 4x4 64-QAM and 24 dB (run outside CI)
   * - QR bench
     - ``make test-qr``
     - tbr_qr and tbr_rot on random, rank-deficient and floor cases, both
       builds, two seeds each
   * - Engine bench
     - ``make test-srch``
     - One tbr_srch with its tbr_list: every QAM and layer count, boundary
       ties, cap before any leaf, single layer, random traffic under a
       stalling consumer, reset, expansion rate
   * - LLR bench
     - ``make test-llr``
     - tbr_llr on directed result flavours (ties, no counter-hypothesis,
       all leaves equal, saturated metrics, empty) and random results with
       stale records
   * - Top level
     - ``make test-top``
     - The short tests of ``dv/tests/cases/tests.txt`` on both builds
   * - Top level, long
     - ``make test-long``
     - Long random and stall runs on further seeds, and the line-rate and
       robustness runs over full symbols
   * - Coverage
     - ``make coverage``
     - Short top-level tests and the unit benches with line, branch and
       cover point coverage

The top-level tests are listed below. A test runs as ``test.build`` in the
logs, for example ``abort.large``.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Test
     - Builds
     - Stimulus and checks
   * - ``smoke``
     - both
     - One symbol of one carrier, every beat against the model
   * - ``random``
     - both
     - Twelve symbols per carrier with random descriptors, SNR, exponents,
       saturation and interferers, source at 80% and sink at 70%
   * - ``random_long``
     - both
     - 200 symbols per carrier with framing errors mixed in (long)
   * - ``stall``
     - large
     - Sink at 0, 10, 50, 90 and 100%, then long stall stretches
   * - ``full_symbols``
     - large
     - Two consecutive 3,276-RE symbols on one carrier, packet sizes and order
   * - ``reject_middle``
     - both
     - A rejected middle descriptor, then a symbol that is pushed and never
       sent
   * - ``missing_tlast``
     - large
     - Carrier 0 without TLAST, then carrier 1 and carrier 0 again
   * - ``drop_states``
     - both
     - Each drop state (excess, sequence error, no descriptor, aborted
       packet, beats after reset) ended by a header of the other carrier
   * - ``reset_mid``
     - both
     - Reset with an APB push and a packet in flight, then an idle reset
       with a header waiting. In the first cycle after each reset a read
       starts and must complete in the next cycle, ``TREADY`` must be high,
       and the beat presented (the cut packet's tail, or the header) must be
       accepted. The tail counts once in ``CNT_BLOCK`` and the header, which
       has no descriptor, once in ``CNT_FRAMING``. Normal traffic follows
       each reset
   * - ``regs``
     - both
     - Reset values, every address read, unaligned addresses, random writes
       with strobes and read back against the model, IRQ enable and W1C
   * - ``reject_codes``
     - both
     - Every reject code and the priority of the rules
   * - ``queue_full``
     - both
     - Eight pushes, a ninth valid and an invalid push to the full queue,
       then the queue drains and takes a new descriptor
   * - ``cnt_clear``
     - both
     - Counter clear and IRQ W1C in the cycle of an event and one cycle later
   * - ``abort``
     - both
     - Carrier 0 aborted on pure noise with threads of both carriers in
       flight. The run repeats without the abort, and carrier 1 must be
       bit-identical between the two
   * - ``robust``
     - both
     - 2% saturated REs, 1% rank-2 groups, sigma squared zero, one truncated
       and one overlong symbol. Output sizes and counters against the model
   * - ``corner``
     - both
     - Boundary points for every layer count, cap 1 and cap 3 on pure noise,
       one layer at 64-QAM and the largest QAM with short lists
   * - ``perf``
     - both
     - Pure noise at 0.5 RE a cycle (0.25 small), TREADY must stay high and
       every RE must leave within 1,024 cycles
   * - ``perf_clean``
     - large
     - As ``perf`` at 40 dB
   * - ``easy_noise``
     - large
     - 1,000 easy REs with a one-leaf list, then pure noise in the same symbol
   * - ``hol_drain``
     - large
     - Sink held off for 1,500 cycles, then at least 51 REs in 64 cycles
   * - ``perf_full``
     - both
     - As ``perf`` over four 3,276-RE symbols per carrier, group 4, cap 64,
       full list and 4 rx, with ``+IRC=0`` or ``+IRC=1`` (long). The short
       list runs one symbol per carrier at irc=1
   * - ``easy_noise_full``
     - large
     - As ``easy_noise`` with a 3,276-RE symbol on each carrier (long)
   * - ``snr_sweep``
     - both
     - Ten 3,276-RE symbols at line rate from -5 to 40 dB in 5 dB steps,
       alternating between the carriers. Criteria as ``perf`` (long)
   * - ``robust_full``
     - large
     - The robustness mix on carrier 0 at line rate over three 3,276-RE
       symbols, with clean symbols on carrier 1. A second run from reset
       sends carrier 1's packets alone with the source unpaced, and carrier
       1's output must match the first run beat for beat. The ``TREADY``-low
       stretch after the truncated symbol (1,638 REs missing) must last at
       least one cycle per missing RE and at most the bound of the interface
       note's input stall after a close-out, with every term of the bound
       taken from the stimulus and the ports (long)
   * - ``irc_interferer``
     - both
     - irc=1 with one interferer 30 dB above the noise, the covariance beats
       carrying the true interference-plus-noise covariance
   * - ``irc_zero_pivot``
     - both
     - A covariance with the row and column of one antenna cleared, for
       each antenna, and an all-zero covariance. Each must set the pivot
       cause of ``IRQ_STATUS``, and white noise or irc=0 must leave it clear
   * - ``irc_alternate``
     - both
     - irc=0 and irc=1 alternating from symbol to symbol, in opposite phase
       on the two carriers, with an interferer 20 dB above the noise
   * - ``b2b_headers``
     - both
     - Rounds of descriptors queued ahead of their beats, sent whole, as a
       lone header, as a header with TLAST or not at all, first by hand and
       then at random (six random rounds in the large build). Packet sizes
       and framing counts must match the queue, the headers accepted right
       behind a header must number exactly those the stimulus queued so, and
       with the source at 100% at least one header must follow a header, a
       TLAST and a group's last beat in the next cycle
   * - ``b2b_headers_stall``
     - both
     - As ``b2b_headers`` with the source at 60% and the sink at 70%
   * - ``result_select``
     - both
     - Two rounds, each sending both carriers a truncated symbol closed out
       with 126 erased REs, a noise symbol at cap 64, a symbol of cap-1
       noise REs, which all make the same four greedy expansions, and a
       second truncated symbol. The sink is held off until the erased REs
       hold every reorder slot, so the searched REs queue in tbr_disp and
       are loaded back to back when it returns, then runs at 55% with long
       stalls. Fails unless half the engines offer a result in one cycle,
       the bypass meets an engine result and some record waits at tbr_llr.
       Every model RE must leave tbr_llr once and reach the output. The
       large build also runs ``+SEED=2``
   * - ``result_select_abort``
     - both
     - The same rounds with every descriptor pushed ahead, and carrier 0
       aborted in the first cycle in which a quarter of the engines offer a
       result and three or more records of carrier 0 wait at tbr_llr. At least one stale record must
       reach tbr_llr. Carrier 0 then runs a new job, and carrier 1 must give
       its eight packets with every RE once
   * - ``push_header``
     - both
     - Runs from reset, each with a PUSH of one carrier and a header of the
       same symbol accepted at a set distance from the cycle in which the
       PUSH completes: before the access, in its setup cycle, in a wait
       state, in the completion cycle and in the two cycles after it. A header
       accepted up to the completion cycle must miss the new descriptor
       (one framing error, ``QUEUE`` reads 1, no output, and the next header
       takes the entry), and a later one must take it. Fails unless headers
       met the completion cycle and the cycles before and after it. Every
       access other than a ``PUSH`` must complete without a wait state
   * - ``abort_header``
     - both
     - As ``push_header`` with an ``ABORT`` write in place of the ``PUSH``
       and the descriptor queued ahead, for every pair of aborted carrier and
       header carrier. A header of the aborted carrier accepted up to the
       abort's completion cycle must give no output and no framing error,
       and one accepted later must count one framing error. A header of the
       other carrier must give its packet. The aborted carrier then takes a
       new job
   * - ``reset_state``
     - both
     - Reset with every register away from its reset value, descriptors
       queued on both carriers, both output packets open, the sink held,
       carrier 0's abort waiting for its abort beat and a ``PUSH`` in
       progress. In the first cycle after reset ``TREADY`` must be high, a
       header must be accepted and a ``PUSH`` starts, which must be rejected
       with code 3 because the
       staging registers are cleared. ``ABORT`` must read 0 and ``o_irq`` be
       low. Every address is then read against the model with no access
       other than a ``PUSH`` holding ``PREADY`` low, no beat of a job from
       before the reset may leave, and traffic resumes
   * - ``cnt_clear_carrier``
     - both
     - As ``cnt_clear`` for ``CNT_FRAMING``, ``CNT_SAT`` and ``CNT_CAP`` of
       every carrier and their ``IRQ_STATUS`` causes, on a header with no
       descriptor, a saturated RE and a noise RE at cap 1
   * - ``ignored_fields``
     - both
     - Random bits in every field that the interface note declares
       ignored: the header's other bits, its group index and, at irc=1, its
       noise variance, the channel words beyond rx and layers, the covariance
       entries beyond rx, the samples beyond rx and the upper half of the
       last RE beat of an odd group. Half of the ignored samples are full
       scale and no other sample saturates, so ``CNT_SAT`` must stay zero
   * - ``abort_both``
     - large
     - One ``ABORT`` write of 3 with output of both carriers owed, threads
       of both in flight and an entry queued on each. Each carrier must end
       as an abort of it alone would end it (interface note, Abort): a
       prefix of its output with at most one abort beat, ``QUEUE`` reading 0
       right after the write, its own cause 6, and at least one expected
       beat discarded. Both then take a new job
   * - ``abort_closeout``
     - both
     - An abort of carrier 0 at least 64 cycles into the ``TREADY``-low
       stretch of a close-out (interface note, Input stall after a close-out,
       and Abort). Three cases: a symbol truncated after 4 of 600 REs with the
       sink held, the same with the sink running and the abort after the
       symbol's first output beat, and a queued 600-RE descriptor closed
       out whole by a header that skips it, with the sink held. In the large
       build a carrier 1 packet waits behind the stall and must come out
       whole. Where the sink is held and no carrier 0 beat is presented in
       the cycle the ``ABORT`` write completes, the abort must finish with
       the sink still held and nothing of the old jobs may leave. Where a
       beat is presented, ``ABORT`` must read 1 and cause 6 stay clear while
       the sink is held, and once it returns that beat must leave unchanged,
       followed by one abort beat if it left the packet open and by nothing
       else of the old jobs. ``TREADY`` must return within 5,000 cycles, the
       output with the sink running must be a prefix with at most one abort
       beat, the truncation or the skip must be its only framing error, and a
       new job must follow
   * - ``abort_strobe``
     - both
     - ``ABORT`` writes with output of every carrier in flight: data zero,
       every ``PSTRB`` bit clear, and ``PSTRB[0]`` alone clear with all data
       bits set. Because a byte whose strobe is clear is not written
       (interface note, Register map), none may abort anything: ``ABORT``
       reads 0, no cause 6 sets and every expected beat leaves. A write with
       every strobe set and only the bits of carriers not built and above them
       set must abort nothing either. Writes with ``PSTRB`` 0001 and the other
       bytes all ones then abort carrier 0, and in the large build carrier 1
       alone
   * - ``push_strobe``
     - both
     - ``DESC0`` to ``DESC2`` rewritten one or two bytes at a time, the bytes
       with their strobe clear carrying values that a check would reject.
       The test merges the bytes itself and reads every staging register back
       against that merge (interface note, Register map and Descriptors).
       ``PUSH`` is written with ``PSTRB`` 1000, 0001 and 0110 and must push
       each time, once with reject code 10 for num_re 50 at group 4. Three
       ``PUSH`` writes with every strobe clear, one of them with invalid
       staging registers, must leave ``PUSH_STATUS``, ``QUEUE`` and
       ``CNT_REJECT`` alone and complete without a wait state. The two
       accepted descriptors then carry packets of their merged sizes
   * - ``cnt_clear_rank``
     - both
     - As ``cnt_clear_carrier`` for ``CNT_RANK`` and cause 3 of every
       carrier, on one RE whose channel is zero past the first layer, so
       the other layers are rank flagged
   * - ``cnt_clear_reject``
     - both
     - A push with symbol 14, with a clear of ``CNT_REJECT`` or a W1C of
       cause 0 before the ``PUSH`` or 0 to 2 idle cycles after it, each run
       from reset. The event cycle is taken as two cycles before ``o_irq``
       rises, and a clear must keep the count or cause when it completes up
       to that cycle and remove it after (interface note, Ordering and
       collisions). ``o_irq`` must rise exactly two cycles after the
       ``PUSH`` completes, because the reject is counted in the completion
       cycle (interface note, Descriptors)
   * - ``irq_lag``
     - both
     - ``o_irq`` against a W1C of a set and enabled cause: high in the
       cycle after the write completes and low in the next (interface note,
       Global registers). The pivot cause (an all-zero covariance at irc=1)
       and the abort cause (an abort held by an open packet until the sink
       returns) get the W1C runs of ``cnt_clear_carrier`` around the event
       cycle taken from ``o_irq``. After an ``IRQ_ENABLE`` write ``o_irq``
       must rise, and after a second one fall, exactly two cycles after the
       write completes
   * - ``cnt_strobe``
     - both
     - Each counter of each carrier is run past 255 events and written
       with ``PSTRB`` 0000, which must leave it, and then 0001, which must
       clear all of it whatever the data (interface note, Register map).
       Rounds of 20 events then take 1000, 0010, and 0000 followed by 0110,
       where a clear of the strobed bytes alone would leave the count.
       Every read is also compared with the model. A ``CNT_BLOCK`` clear with
       ``PSTRB`` 0010 in the cycle of a stray beat must keep the event, one
       with 0100 a cycle later must remove it, and one with 0000 must not
   * - ``queue_full_pop``
     - both
     - Eight descriptors queued on a carrier, and a ninth pushed while the
       header of the oldest is accepted from two cycles before to two cycles
       after the ``PUSH`` completes. A header accepted before the completion
       cycle lets the push in, and one accepted in it or later leaves it
       rejected with code 1 (interface note, Descriptors). ``QUEUE``, the
       packets and the model must agree. Fails unless headers met the
       completion cycle and the cycles just before and after it
   * - ``abort_framing``
     - both
     - As ``abort_header`` for beats that count a framing error on the
       aborted carrier: a header of that carrier with no descriptor, and a
       header of either carrier closing its open packet four REs short. A
       beat accepted in the abort's completion cycle must count no framing
       error, one accepted before counts as usual, and one accepted after
       finds the packet dropped and the queue empty (interface note,
       Ordering and collisions). With the header far behind the abort,
       ``o_irq`` with only the framing cause enabled must rise exactly three
       cycles after the header is accepted, as the error is counted in the
       cycle after it (interface note, Framing errors). The other carrier's
       packet must come out whole, and the aborted carrier then takes a new
       job

Features
--------

Each feature of the requirements is listed with the tests that check it and
the cover points that show the case was reached. Cover point names are the
labels in ``dv/coverage/tbr_cover.sv``.

.. list-table::
   :header-rows: 1
   :widths: 32 38 30

   * - Feature
     - Tests
     - Cover points
   * - Descriptor push over APB4, shadow configuration per job
     - ``regs``, ``random``, ``queue_full``, ``push_header``, ``push_strobe``,
       ``test-model``
     - ``c_queue_full``, ``c_pop_from_full``
   * - Reject with a code, descriptor kept off the datapath
     - ``reject_codes``, ``reject_middle``, ``regs``
     - ``c_reject_symbol``, ``c_reject_num_re``, ``c_reject_sc_range``,
       ``c_reject_layers``, ``c_reject_rx``, ``c_reject_layers_rx``,
       ``c_reject_qam``, ``c_reject_group``, ``c_reject_group_div``,
       ``c_reject_list``, ``c_reject_cap``
   * - Eight-entry queue per carrier, full queue
     - ``queue_full``, ``queue_full_pop``
     - ``c_reject_queue_full``, ``c_queue_full``
   * - Abort of one carrier without touching the other
     - ``abort``, ``abort_in_flight``, ``abort_overlap``, ``drop_states``,
       ``abort_header``, ``abort_both``, ``abort_closeout``, ``abort_strobe``,
       ``abort_framing``
     - ``c_abort``, ``c_abort_active``, ``c_abort_drop``,
       ``c_abort_both_in_flight``, ``c_abort_beat``, ``c_flush``,
       ``c_push_during_abort``, ``c_abort_again``
   * - Sticky counters and interrupt
     - ``regs``, ``cnt_clear``, ``cnt_clear_carrier``, ``cnt_clear_rank``,
       ``cnt_clear_reject``, ``cnt_strobe``, ``irq_lag``, ``robust``, ``abort``
     - ``c_irq``, ``c_framing``, ``c_block_framing``
   * - Input parsing of channel, covariance and RE beats
     - ``smoke``, ``random``, ``robust``, ``ignored_fields``
     - ``c_layers_1``, ``c_layers_2``, ``c_layers_3``, ``c_layers_4``
   * - QPSK to 1024-QAM, Gray mapping of TS 38.211
     - ``random``, ``corner``, ``test-py3gpp``, ``test-srch``, ``test-llr``
     - ``c_qam_2``, ``c_qam_4``, ``c_qam_6``, ``c_qam_8``, ``c_qam_10``
   * - Saturation flag per RE, attenuated LLRs
     - ``robust``, ``random``, ``test-llr``
     - ``c_sat_re``, ``c_sat_attenuated``
   * - Cholesky whitening with a diagonal-loading floor
     - ``irc_interferer``, ``irc_zero_pivot``, ``irc_alternate``,
       ``random`` (irc=1 with interferers), ``robust``
     - ``c_pivot_floor``
   * - Sorted MMSE QR, sigma squared floor, rank flags
     - ``test-qr``, ``robust``
     - ``c_rank_flag``, ``c_rank_erased``
   * - Double-buffered group store in tbr_rot
     - ``test-qr``, ``random``
     - (line coverage of tbr_rot)
   * - Pool of 32 expansions per RE, cap shrinking as the pool drains
     - ``perf``, ``easy_noise``, ``corner``
     - ``c_cap_shrunk``, ``c_surplus_max``, ``c_bonus_max``
   * - Engine search, lists, pre-decision, greedy completion
     - ``test-srch``, every top-level test
     - ``c_leaf_stop``, ``c_no_candidate``, ``c_cap_before_leaf``
   * - Max-log LLRs, permutation, llr_shift, clipping
     - ``test-llr``, every top-level test
     - ``c_bit_no_counter``, ``c_layer_no_counter``
   * - Reorder buffer of 128 entries, output in subcarrier order
     - ``full_symbols``, ``hol_drain``, ``random``
     - ``c_slot_wrap``, ``c_slots_full``
   * - Output under backpressure
     - ``stall``, ``random``, ``hol_drain``
     - ``c_out_backpressure``, ``c_out_stall_long``
   * - Input backpressure
     - ``random``, ``stall``
     - ``c_in_backpressure``
   * - Input stall after a close-out within its bound
     - ``robust_full``
     - ``c_truncated``, ``c_erased_re``
   * - Throughput and latency targets
     - ``perf``, ``perf_clean``, ``easy_noise``, ``perf_full``,
       ``easy_noise_full``, ``snr_sweep``
     - ``c_cap_shrunk``
   * - Robustness mix
     - ``robust``, ``robust_full``
     - ``c_truncated``, ``c_overlong``, ``c_sat_re``, ``c_rank_flag``

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 32 38 30

   * - Case
     - Tests
     - Cover points
   * - Received point exactly on a decision boundary, so children tie
     - ``corner``, engine bench tie phase, LLR bench ``TIES`` flavours
     - ``c_child_tie``, ``c_leaf_tie``
   * - Cap reached before any leaf
     - ``corner`` (cap 1 and cap 3 on noise), engine bench cap phase
     - ``c_cap_before_leaf``
   * - A single layer
     - ``corner``, ``random``, engine bench single-layer phase
     - ``c_layers_1``
   * - A layer with no counter-hypothesis for any bit
     - ``corner`` (list of one and two leaves), LLR bench ``NO_COUNTER``
     - ``c_layer_no_counter``
   * - One carrier aborted with threads in flight on both
     - ``abort_in_flight``
     - ``c_abort_both_in_flight``
   * - Header in an open symbol (missing TLAST)
     - ``missing_tlast``, ``drop_states``, ``header_closes``
     - ``c_header_closes``
   * - Short symbol closed out with erased REs
     - ``robust``
     - ``c_truncated``, ``c_erased_re``
   * - Long symbol, excess dropped
     - ``robust``, ``drop_states``
     - ``c_overlong``, ``c_excess_beat``
   * - Wrong beat kind or group index
     - ``drop_states``, ``random_long``
     - ``c_sequence``
   * - Beats with no open packet
     - ``drop_states``, ``reset_mid``, ``cnt_clear``
     - ``c_orphan``, ``c_block_framing``
   * - Header matching no descriptor
     - ``reject_middle``, ``drop_states``
     - ``c_no_match``
   * - Queued descriptor skipped by a later header
     - ``reject_middle``
     - ``c_skipped``
   * - Header with TLAST
     - ``header_tlast``
     - ``c_header_tlast``
   * - Headers back to back (a header on the beat after a header or after
       TLAST, with descriptors queued ahead)
     - ``b2b_headers``, ``b2b_headers_stall``
     - none, the tests count the back-to-back acceptances themselves and
       compare them with the stimulus
   * - Many engines offering results at once, with erased REs in the bypass
       and the sink stalling
     - ``result_select``, ``result_select_abort``
     - none, the tests count the crowded cycles at tbr_llr themselves
   * - Stale results taken by tbr_llr after an abort
     - ``result_select_abort``, LLR bench stale records
     - none, ``result_select_abort`` counts them
   * - Header of a carrier the build lacks
     - ``unbuilt_carrier`` (small build)
     - ``c_unbuilt``
   * - Queue full
     - ``queue_full``
     - ``c_reject_queue_full``, ``c_pop_from_full``
   * - Backpressure on the output while valid
     - ``stall``, ``hol_drain``
     - ``c_out_backpressure``, ``c_out_stall_long``
   * - Reset in mid-traffic, and an access in the first cycle after it
     - ``reset_mid``, ``drop_states``, ``reset_state``
     - ``c_reset_mid_traffic``, ``c_apb_after_reset``,
       ``c_beat_after_reset``
   * - A push and a header of the same carrier in the same cycle
     - ``push_header``
     - none, the test finds the cycle at the ports and fails if it was
       not reached
   * - An abort and a header in the same cycle, of the same carrier or of
       the other one
     - ``abort_header``
     - none, as ``push_header``
   * - A counter clear or an ``IRQ_STATUS`` write in the cycle of an event
     - ``cnt_clear`` (block framing), ``cnt_clear_carrier`` (framing,
       saturation and cap of each carrier), ``cnt_clear_rank``,
       ``cnt_clear_reject`` (clears on either side only, see below),
       ``irq_lag`` (pivot and abort causes)
     - none, the tests find the event cycle from ``o_irq``
   * - An abort in the middle of a close-out
     - ``abort_closeout``
     - none, the test finds the stall at the ports
   * - Writes with some or all ``PSTRB`` bits clear to ``ABORT``, the
       staging registers, ``PUSH`` and the counters
     - ``abort_strobe``, ``push_strobe``, ``cnt_strobe``, ``regs`` (other
       registers)
     - none
   * - ``ABORT`` bits of carriers that are not built, and bits above them
     - ``abort_strobe``
     - none
   * - A push to a full queue in the cycle a header takes its oldest entry
     - ``queue_full_pop``
     - none, the test finds the cycle at the ports and fails if it was not
       reached
   * - An abort and a beat that counts a framing error on the aborted carrier
       in the same cycle
     - ``abort_framing``
     - none, as ``queue_full_pop``
   * - Ignored input fields that are not zero
     - ``ignored_fields``
     - none

Limits of the top-level tests
-----------------------------

Some rules cannot be reached at the ports, and we test them elsewhere:

- Counter saturation at 0xFFFF_FFFF needs 2^32 events. At one event a
  cycle that is 4.3 billion cycles, and the top-level testbenches run about
  1,000 cycles a second (small build) and 250 (large build), so months of
  simulation. The interface note gives no way to preset a counter, since a
  write only clears it. No
  top-level test reaches it. The tbr_cmd proofs of ``make formal``
  (``a_cnt_step``, ``a_cnt_hold``, ``a_cnt_clear``) and the SVA bench of
  ``make test-formal-sva`` cover it, and the coverage exclusions list the
  saturating arm.
- A clear of ``CNT_REJECT`` can never meet a reject in the same cycle. A
  reject comes only from a ``PUSH`` access, and APB4 completes the next
  access two cycles after it at the earliest. The interface note counts the
  reject in the completion cycle itself, so the test checks the clears on
  either side of the event.

Invariants
----------

The four invariants of the requirements are concurrent assertions in the RTL,
so every bench that instantiates the unit checks them on every cycle. The
top-level scoreboard checks the third one end to end as well.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Invariant
     - Assertions
     - Runs
   * - A child's PED never falls below its parent's, and every list is
       sorted after each merge
     - tbr_srch_expand ``a_child_not_below_parent``, tbr_list
       ``a_a_sorted``, ``a_b_sorted``, ``a_e_sorted``, ``a_leaf_sorted``,
       ``a_exact_grows``
     - ``test-srch``, every top-level test, ``make formal`` (``a_list_sorted``
       and the keep proofs of both builds, ``a_expand_grows``)
   * - The pre-decided node equals the true minimum
     - tbr_srch ``a_predecision_is_min``
     - ``test-srch``, every top-level test, ``make formal``
       (``a_srch_predecision``, bounded)
   * - Each RE enters and leaves exactly once, in order per carrier
     - tbr_ing_out ``a_re_position``, ``a_re_count``, tbr_disp
       ``a_slot_order``, ``a_sc_order``, ``a_one_re``, tbr_llr
       ``a_no_loss``, ``a_refund_once``, tbr_egr_lane ``a_slot_once``,
       ``a_re_order``. The top-level scoreboard matches every output beat
       in order against the model and fails on a missing or extra beat
     - every top-level test, ``test-llr``, ``make formal`` (``a_fifo_order``,
       ``a_cmd_order``, ``a_flow_order`` and ``a_flow_once``, the last two
       bounded)
   * - Every thread retires within its cap plus a fixed bound
     - tbr_srch ``a_within_bound`` (cap plus two expansions per layer)
     - ``test-srch``, every top-level test, ``make formal``
       (``a_srch_bound``, bounded)

The top-level testbench also binds a checker to the ports of tbr_llr
(``tbr_llr_watch``), so every top-level test checks the result selection
with the engines and tbr_disp in place of the LLR bench's drivers:

- at most one record is taken per cycle, and from the second cycle of
  reset on no ready meets a valid,
- a record that is not stale gives one refund in the next cycle and one LLR
  record in take order, both equal to what the model gives for the result
  taken, and a stale record gives neither,
- a requester held valid is served before any other is served twice, and
  never withdraws its record,
- once tbr_egr has been ready for four cycles, a cycle in which a record is
  still waiting from the cycle before takes a record, so a backlog drains at
  one record a cycle.

It also counts the figures that ``result_select`` prints and requires.

Design review cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 8 42 30 20

   * - Id
     - Case
     - Tests
     - Cover points
   * - R1
     - Engine loop at one expansion a cycle at 368.64 MHz
     - ``make synth-engine``, engine bench expansion rate
     -
   * - R2
     - Two full symbols on one carrier, reorder slots across symbols
     - ``full_symbols``
     - ``c_full_symbols``, ``c_slot_wrap``
   * - R3
     - Clipped bits of one layer at 64-QAM
     - ``test-py3gpp``, ``corner``
     - ``c_bit_no_counter``
   * - R4
     - Rejected middle descriptor, skipped symbol
     - ``reject_middle``
     - ``c_reject_list``, ``c_no_match``, ``c_skipped``
   * - R5
     - Missing TLAST followed by the other carrier
     - ``missing_tlast``
     - ``c_header_closes``
   * - R6
     - Boundary ties under one total order
     - ``corner``, engine bench tie phase, ``robust`` (sigma squared zero)
     - ``c_child_tie``, ``c_leaf_tie``
   * - R7
     - Abort with threads of both carriers in flight, counters
     - ``abort``
     - ``c_abort_both_in_flight``
   * - R8
     - Reset in mid-packet, tail counted in the block counter
     - ``reset_mid``, ``drop_states``
     - ``c_reset_mid_traffic``, ``c_orphan``, ``c_block_framing``
   * - R9
     - Easy stretch at maximum surplus, then pure noise
     - ``easy_noise``, ``easy_noise_full``
     - ``c_surplus_max``, ``c_cap_shrunk``
   * - R10
     - Periodic cap hits at 0.5 RE a cycle
     - ``perf``, ``perf_full``
     - ``c_cap_shrunk``
   * - R11
     - Head-of-line drain at full rate
     - ``hol_drain``
     - ``c_out_stall_long``
   * - S1
     - Header ends every drop state
     - ``drop_states``, ``missing_tlast``
     - ``c_excess_beat``, ``c_sequence``, ``c_header_closes``
   * - S2
     - Engines retiring together on noise
     - engine bench, ``perf``
     -
   * - S3
     - Consecutive noise symbols, one unrefunded slot per RE
     - ``perf``, ``perf_full``
     - ``c_cap_shrunk``
   * - S4
     - Engine accepts an RE only when it can start it
     - engine bench load timing, ``perf``
     -

Coverage
--------

The top-level testbench of both builds is always built with Verilator line
and branch coverage and the cover points of ``dv/coverage/tbr_cover.sv``,
which are bound into tbr_top and its units. ``make coverage`` merges the data
of the short top-level tests with that of the QR, engine and LLR benches
built with coverage, and prints line and branch coverage per RTL file and in
total, and every cover point of this plan with its count. The target fails
when line or branch coverage of the RTL is below 90% or when a cover point
named in this plan is never hit.

Both figures are read from the data file. A line counts as hit when a block
or branch body containing it ran, and a branch is one direction of an
``if``, a case item or a conditional operator. A line, branch or cover point
counts as hit when any instance in either build or in a unit bench hits it.
Toggle coverage is not collected, because it would lengthen the large
build, already the longest step, for little gain over the cover points.

Lines are excluded only through ``dv/coverage/exclusions.txt``. An entry
names the file, the exact text of its first line, the number of lines and
the reason, so an entry whose line has moved or changed fails the target
instead of hiding another line. The exclusions are:

- checker code under ```ifndef SYNTHESIS`` in every RTL file,
- ``irq_mask()`` in tbr_cmd, which only computes a parameter and so never
  runs in simulation,
- the saturating arm of the 32-bit counters in tbr_cmd, which needs 2^32
  events,
- the ``rx < 2`` arm in tbr_ing, because tbr_cmd rejects such descriptors,
- the odd-layer arm of the pivot pairs in tbr_qr_pivot, since both builds
  have an even number of layers,
- early returns inside an ``if`` or case arm (the rails of the sample and
  product clamps in tbr_ing_out, tbr_irc_apply, tbr_qr_out, tbr_qr_scale,
  tbr_qr_pivot and tbr_rot, and the QAM factor in tbr_llr). Verilator 5.052
  places the counter after the return, so such a line never counts even
  when it runs. A small case with every arm taken shows zero on each.

The merged data, an annotated copy of the sources and the list of missed
lines are left in ``build/cov``.

Measured coverage
-----------------

The measured figures and the lines still missed are given in the
verification note, under Coverage.

Line rate measurements
----------------------

The line-rate tests (``perf``, ``perf_clean``, ``easy_noise``, ``perf_full``,
``easy_noise_full`` and ``snr_sweep``) pace the source at 0.5 RE a cycle in
the large build and 0.25 in the small build, and the sink never stalls. A
run fails when ``TREADY`` is low in any cycle between the first and the last
source beat, or when any RE leaves more than 1,024 cycles after its last
input beat. An RE leaves when the output beat with its last LLR byte is
accepted. Every beat is also compared with the model, as in every other
test.

Three further figures are printed and are not pass criteria:

- Engine slots lost. tbr_disp takes one RE per record from tbr_rot
  (``lat_valid`` and ``lat_ready`` in tbr_top) and hands it to an engine
  (``load_valid``) or to the bypass (``bypass_valid`` and ``bypass_ready``).
  REs of one carrier leave in the order they came, so the testbench knows
  each RE's time in tbr_disp. The shortest time of the run is taken as the
  unit's own pipeline, and an RE waits from that point until it is loaded.
  In every cycle in which at least one RE waits, each engine with
  ``o_load_ready`` high and ``i_load_valid`` low counts one lost slot,
  because its idle context passes stage 1 without a job.
- Result buffer waits. The cycles in which ``result_wait`` of an engine
  (``dut.g_engine[e].u_srch.result_wait``) is high, summed over the
  engines. Each is one pass of a stopped thread that found its engine's
  result buffer full.
- Reorder slots held. Per carrier, the REs loaded or bypassed less the
  slots that tbr_egr freed (``slot_free``). The largest count is printed,
  with the waiting cycles in which a carrier held 127 slots or more.

The ``test-long`` figures below come from one run of ``make test-long
JOBS=2 COVERAGE=0`` as a whole, on seed 1, on a machine shared with
synthesis runs, before the CORDIC shifts were rounded and the whitening
products got their operand registers. The ``test-top`` figures come from
the test stage of one run of ``.ci/run`` with both changes. Latency is in cycles from
the last input beat of an RE.

.. list-table::
   :header-rows: 1
   :widths: 26 8 12 10 14 10 10 10

   * - Test and plusargs
     - Build
     - Target
     - REs
     - Latency, worst and mean
     - Slots lost
     - Result buffer waits
     - TREADY low
   * - ``perf_full``
     - large
     - ``test-long``
     - 26,208
     - 573, 555.2
     - 1,513
     - 203
     - 0
   * - ``perf_full +IRC=1``
     - large
     - ``test-long``
     - 26,208
     - 582, 563.7
     - 1,645
     - 239
     - 0
   * - ``perf_full +SYMBOLS=1 +IRC=1``
     - large
     - ``test-top``
     - 6,552
     - 579, 564.6
     - 340
     - 92
     - 0
   * - ``perf_full``
     - small
     - ``test-long``
     - 13,104
     - 343, 326.4
     - 29
     - 0
     - 0
   * - ``perf_full +IRC=1``
     - small
     - ``test-long``
     - 13,104
     - 350, 334.4
     - 32
     - 0
     - 0
   * - ``perf_full +SYMBOLS=1 +IRC=1``
     - small
     - ``test-top``
     - 3,276
     - 350, 335.3
     - 8
     - 0
     - 0
   * - ``easy_noise_full``
     - large
     - ``test-long``
     - 6,552
     - 650, 565.6
     - 1,833
     - 125
     - 0
   * - ``snr_sweep``
     - large
     - ``test-long``
     - 32,760
     - 587, 553.3
     - 1,143
     - 402
     - 0
   * - ``snr_sweep``
     - small
     - ``test-long``
     - 32,760
     - 339, 323.0
     - 14
     - 0
     - 0

Every run passed, so both builds hold the throughput and latency targets
over full symbols at irc=0 and irc=1. On pure noise the large build spends
all but a few REs at their cap, and an RE waits at most 11 cycles longer in
tbr_disp than the fastest one. tbr_disp loads at most
one RE a cycle, and in ``perf_full``, its short variant and
``easy_noise_full`` every lost slot fell in a cycle in which another engine
was loaded. In ``easy_noise_full`` the bonus caps after the easy stretch ask
for more engine slots than the line delivers, so the noise REs queue in
tbr_disp for up to 86 cycles beyond the fastest (25 cycles on average). A
carrier held at most 100 reorder slots there, so the reorder window never
stalled the pool. The small build never filled a result buffer.

The first whole ``make test-long`` ran on a machine at a load of about 24
on 8 cores, and ``snr_sweep`` on both builds and ``robust_full`` gave no
verdict within the 900-second limit per test that it then had. The long
tests now have an hour each (``LONG_TEST_TIMEOUT``). That run also showed
tbr_rot passing erased REs at 5 in 9 cycles, which broke the close-out
bound of ``robust_full`` (2,739 cycles against 2,227). tbr_rot's credits now
cover its 9-cycle round trip.

On this release ``make test-long`` passed whole, 15 of 15 tests in
20 minutes with two tests at a time. In ``robust_full`` the truncated
symbol lacked 1,638 REs, and ``TREADY`` was low for 1,696 cycles after it,
against a bound of 2,225 cycles (the last RE ahead of the close-out left
555 cycles into the stall, and carrier 1 had nothing in flight).
``TREADY`` was low for those 1,696 cycles only in the whole mixed run.
Carrier 0's counters equalled the model's and carrier 1's beats matched its
own run alone. ``snr_sweep`` gave a worst and mean latency of 587 and 553.3
cycles in the large build and 339 and 323.0 cycles in the small build, with
``TREADY`` never low.

The 57 short tests passed in a run of ``make test-top`` made after the
close-out check was added, in 15 minutes.

The short list now holds 80 runs. The 13 runs added since are those of
``abort_both``, ``abort_closeout``, ``abort_strobe``, ``push_strobe``,
``cnt_clear_rank``, ``cnt_clear_reject`` and ``irq_lag``. We ran the whole
list with ``dv/tb/run_tests.sh``, the script behind ``make test-top``, two
tests at a time, on the testbenches of ``make tb-small COVERAGE=0`` and
``make tb-large COVERAGE=0``. Without coverage a run takes about a third
less time than in ``make test-top``. The list gave 78 passed, 0 failed and
the 2 known ``abort_closeout`` failures, in 29 minutes and 1,131 CPU seconds
on the loaded shared machine. The table gives one run of each new test alone
on the same testbenches, with its user CPU seconds.

.. list-table::
   :header-rows: 1
   :widths: 24 10 14 12 12

   * - Test
     - Build
     - Result
     - Cycles
     - CPU (s)
   * - ``abort_both``
     - large
     - pass
     - 1,703
     - 6
   * - ``abort_closeout``
     - large
     - fail, known
     - 10,903
     - 43
   * - ``abort_closeout``
     - small
     - fail, known
     - 10,085
     - 10
   * - ``abort_strobe``
     - large
     - pass
     - 5,115
     - 22
   * - ``abort_strobe``
     - small
     - pass
     - 2,611
     - 2
   * - ``push_strobe``
     - large
     - pass
     - 1,925
     - 8
   * - ``push_strobe``
     - small
     - pass
     - 950
     - 1
   * - ``cnt_clear_rank``
     - large
     - pass
     - 6,565
     - 26
   * - ``cnt_clear_rank``
     - small
     - pass
     - 2,319
     - 2
   * - ``cnt_clear_reject``
     - large
     - pass
     - 2,085
     - 9
   * - ``cnt_clear_reject``
     - small
     - pass
     - 1,184
     - 1
   * - ``irq_lag``
     - large
     - pass
     - 7,949
     - 32
   * - ``irq_lag``
     - small
     - pass
     - 2,964
     - 3

``abort_closeout`` fails in its third case on both builds, and the first
two cases pass. An abort that arrives 64 cycles into the close-out of a
600-RE descriptor skipped by a later header, with the sink held and no
output packet of carrier 0 open, still reads 1 in ``ABORT`` after 4,000
accesses. Once the sink returns, one full beat of erased REs of the
skipped descriptor leaves, and an abort beat closes its packet. The interface note's Abort
section requires those REs to be discarded and the abort to finish without
the sink. The run also leaves cause 6 set after the test had cleared it,
because the abort finishes only after the sink returns.

The test was at fault there, not the design. The beat that left was
already presented with ``TREADY`` low when the abort took effect, and the
output stability rule forbids withdrawing it. The Abort section of the
interface note now says that such a beat stays until it is accepted and
that the abort beat then closes its packet, and the test checks that rule.
In the third case a beat of carrier 0 (the first full beat of erased REs of the
skipped symbol) was presented at the write on both builds. With the
amended test ``abort_closeout`` passed on the small build in 2,099 cycles
and 2 CPU seconds and on the large build in 2,957 cycles and 13 CPU
seconds, on the ``COVERAGE=0`` testbenches. ``abort`` and ``abort_header``
still passed on the small build, in 1 and 3 CPU seconds.

The checks of ``cnt_clear_carrier`` now sit in a task that ``cnt_clear_rank``
and ``irq_lag`` share. ``cnt_clear_carrier`` passed on both builds after
that change, in 4 CPU seconds on the small build and 59 on the large one.

The interface note now settles every collision that this plan listed as
open, and the model and the tests follow it. A write with every strobe clear
changes nothing in the model, and the testbench compares a register read
with the model ahead of the input beat of its cycle, because a read returns
the registers as they were before that cycle. The short list holds 86 runs.
We ran it with ``dv/tb/run_tests.sh`` on the testbenches of ``make tb-small
COVERAGE=0`` and ``make tb-large COVERAGE=0``, the 39 small-build runs one
at a time in 6 minutes and the 47 large-build runs two at a time in 25
minutes, and all 86 passed. The table gives the new tests from those runs.
On the design as it stood before the note was settled, ``cnt_strobe`` and
``push_strobe`` failed on the small build, because a write with no strobe
cleared the counter and pushed.

.. list-table::
   :header-rows: 1
   :widths: 24 10 14 12 12

   * - Test
     - Build
     - Result
     - Cycles
     - CPU (s)
   * - ``cnt_strobe``
     - large
     - pass
     - 38,222
     - 178
   * - ``cnt_strobe``
     - small
     - pass
     - 17,580
     - 19
   * - ``queue_full_pop``
     - large
     - pass
     - 10,399
     - 49
   * - ``queue_full_pop``
     - small
     - pass
     - 4,417
     - 4
   * - ``abort_framing``
     - large
     - pass
     - 22,481
     - 103
   * - ``abort_framing``
     - small
     - pass
     - 5,673
     - 5
