Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who had only the requirements and the plan. They worked concrete cases
through it and reported faults they could show. A second reading of the plan
against the requirements added cases S1 to S4. Every case below held for the
plan, and the plan was changed as the table says.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A 1024-QAM RE sliced by reciprocal multiply needs five to six
       dependent operations per expansion against a 4-stage loop, which
       gives 0.8 expansions a cycle, below the pool base.
     - high
     - Slice by comparing the residual with thresholds 2k r_nn formed by
       shift-and-add. Stage plan in the search note.
     - Engine bench rate check (``make test-srch``). The loop's slack is
       read from ``make synth-engine`` and ``make place-engine``, which
       print it and do not fail on it.
   * - R2
     - Two full symbols of 3,276 REs on one carrier with reorder slots
       numbered within the symbol: the slot index restarts at 0 while the
       read pointer is at 76, and the second symbol leaves scrambled.
     - high
     - Slots numbered by a running RE count per carrier across symbols.
     - Top-level test ``full_symbols``
   * - R3
     - One layer of 64-QAM at 5.3 levels: the four children all have b0 = 0,
       so the bit is clipped where a full demapper gives about 24.
     - medium
     - Clipping is by design. The single-layer LLR check compares every bit
       for QPSK and 16-QAM, and from 64-QAM up only bits with a
       counter-hypothesis, with clipped bits checked for sign and maximum.
     - ``make test-py3gpp``
   * - R4
     - The descriptor of symbol 7 is rejected, so packet 7 takes the
       descriptor of symbol 8 and every later symbol of the carrier runs
       under the wrong descriptor with nothing flagged.
     - high
     - Headers are matched against the queue by symbol. Entries ahead of the
       match are closed out with erased REs. A packet with no match is
       dropped.
     - Top-level test ``reject_middle`` (a rejected middle descriptor and a
       skipped symbol)
   * - R5
     - Carrier 0's last RE beat lacks TLAST, and dropping up to TLAST
       swallows carrier 1's next packet.
     - high
     - A header beat always starts a new packet and closes any open symbol.
     - Top-level test ``missing_tlast``
   * - R6
     - A received point exactly between two PAM levels gives two equal
       increments, and the merges and the model break the tie differently.
     - high
     - One total order (metric, then a tie key unique within the thread) in
       every comparison.
     - Engine bench boundary-tie cases (``make test-srch``), top-level
       ``robust`` with sigma squared at its floor
   * - R7
     - Carrier 0 aborted while a thread is near its cap: whether the cap hit
       is counted depends on timing the model cannot see.
     - medium
     - RE-level events travel with the RE and are counted when it leaves.
     - Top-level tests ``abort`` and ``abort_in_flight``
   * - R8
     - Reset during carrier 1's packet, then the packet's tail arrives with
       no header, and its framing error has no carrier.
     - medium
     - Beats with no open packet are dropped through TLAST and counted in
       the block framing counter.
     - Top-level test ``reset_mid``
   * - R9
     - A long easy stretch keeps the surplus at its maximum, then pure noise
       arrives while refunds keep coming, the array is oversubscribed and the
       backlog never drains.
     - high
     - 128 X_MAX + S_MAX bounded by the engine capacity over the queue
       budget, base cap one slot inside capacity, no slot lost between REs.
     - Top-level test ``easy_noise`` (an easy stretch, then noise)
   * - R10
     - One hard RE every 128 on one carrier: a cap-64 slot lives longer than
       the 256 cycles in which 128 slots fill, so dispatch throttles.
     - high
     - cap + levels kept at or below 47 by the pool constants.
     - Top-level tests ``perf`` and ``easy_noise`` (cap hits on every noise
       RE)
   * - R11
     - Egress draining a head-of-line burst collides with tbr_llr's writes
       in single-port banks.
     - medium
     - Reorder buffers on 1R1W register-file macros.
     - Top-level test ``hol_drain``. ``make synth-unit UNIT=tbr_egr`` and
       ``make pnr UNIT=tbr_egr`` fail if the reorder buffer is not on macros
       (``MACRO_OWNERS_tbr_egr``).
   * - S1
     - Carrier 0's last RE beat lacks TLAST (or carrier 0 is aborted with
       its source stopped mid-packet) and the drop that waits for TLAST
       consumes carrier 1's next packet.
     - high
     - Any header beat ends every drop state and is parsed as a new packet.
     - Top-level tests ``drop_states``, ``missing_tlast`` and
       ``header_closes``
   * - S2
     - Eight engines retire together on noise. tbr_llr takes one a cycle, so
       the last threads reach their next slot with their leaves unread.
     - high
     - A result buffer per engine. A retiring thread copies its leaves there
       and waits only when the buffer is full.
     - Engine bench with several threads stopping together
       (``make test-srch``), top-level ``perf``
   * - S3
     - On noise the pool hands out its one spare slot after 64 REs, so the
       engines need 100% use and any lost slot builds a backlog.
     - high
     - Each RE reserves one extra slot that is never refunded
       (r = cap + levels + 1).
     - Top-level test ``perf`` (pure noise on both carriers)
   * - S4
     - An RE loaded into an engine whose four threads just started long
       searches waits 172 cycles, its reorder slot lives 408 cycles, and
       dispatch stalls behind it.
     - high
     - An engine accepts a pending RE only when it can start it within one
       loop pass, so the shared dispatch queue serves whichever engine
       frees first.
     - Engine bench rate check (``make test-srch``), top-level ``perf``

Review of the QR rework
-----------------------

The rework of tbr_qr (live rows only, the pair rotations each pivot needs, a
constant gain for a row that sits a level out, per-level widths, tags in RAM
delay lines and credit admission) and the resized credits of tbr_rot were
reviewed in the same way, from the requirements and the QR note alone. The
reviewer read no RTL. Q1 turned out not to be a fault, because the front end
already prevents it. The other cases led to the changes listed.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - TLAST arrives right after a group's channel beats, or the carrier is
       aborted before the group's first RE. If the group's H went on to
       tbr_qr, no RE claims its decomposition, and every later group of
       both carriers pairs with the record before its own.
     - high
     - None needed. A group record leaves tbr_ing together with its first
       RE, which has arrived and is therefore never erased, and a group
       whose first RE beat never arrives produces no record (front-end
       note, Records). tbr_rot asserts the group id and carrier of every
       pairing.
     - Top-level ``header_tlast``, ``abort_in_flight``, ``robust`` and
       ``robust_full`` (other carrier compared with a clean run)
   * - Q2
     - The last step starts reading when its pivot column is written. With
       L = 4 the pivot can arrive 1 to 3 columns into a group, so two back
       to back groups can need two reads of the reorder RAM in one cycle.
     - medium
     - The last step starts its reads at a fixed offset, once all 8
       columns are written. The design did this already, and the note said
       otherwise, so the note was corrected.
     - QR bench (``make test-qr``), random permutations back to back with
       the latency checked for every group
   * - Q3
     - tbr_rot issues an RE only against 5 credits, which return 9 cycles
       after issue. Erased REs then pass at 5 in 9 cycles, and the close-out
       of a truncated symbol stalls the input far beyond one cycle per
       missing RE.
     - medium
     - Credits sized to the 9-cycle round trip and a 3-entry head FIFO,
       with assertions of both rates.
     - ``robust_full`` close-out bound, rate assertions of tbr_rot in every
       test
   * - Q4
     - ``o_grp_ready`` from a flop would take a group in the first cycle of
       reset, or, if the flop resets low, refuse one in the first cycle
       after reset.
     - low
     - The flop resets high and is gated by ``i_rst_n``, as the note now
       states. The reset paragraph also named a port that does not exist.
     - Top-level ``reset_mid``, reset in mid-traffic in the QR bench
   * - Q5
     - The note gave 309 and 310 cycles for the same latency, so a test
       written from it cannot tell which to check.
     - low
     - One definition and one figure per build, 309 and 161 cycles from
       the cycle a group is taken to the cycle its record is offered.
     - Latency check of the QR bench (``make test-qr``)

Review of the whitening rework
------------------------------

The rework of tbr_irc (block-floating normalization of the covariance,
elimination without division under a pivot floor, row scaling by a reciprocal
square root, and whitening of H and y) was reviewed in the same way. The
reviewers had the requirements, the whitening note and, for the records
around the unit, the interface and QR notes, and read no RTL. Each case was
worked through the note's integer steps and compared with a double-precision
Cholesky factor of the same integer covariance. No make target was run for
these figures. The latency of 77 and 75 cycles, one group in 8 cycles on two
lanes per step, the 64-entry wait buffer, the word widths and the reciprocal
square root held. Each case was then run on the RTL as a directed test
(whitening note, Review cases). W1 does not occur, because the RTL counts the
gap in pipeline advances. W2 to W6 occur as the table says. The fix of W3 is
made and its case passes. The others stand in the known-issues list, and
their fixes are proposals that have not been made.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - Groups arrive every 8 cycles while the sink stalls. tbr_qr then holds
       64 groups and the output FIFO of the factor pipeline is full. Group A
       is taken in cycle T, and the result of the group taken in T - 64
       falls due in T + 1 (65 cycles of front, steps and row scaling). The
       pipeline stops with A one stage in. ``o_grp_ready`` rises 7 cycles
       after A, and group B is taken then or when the pipeline restarts. B
       runs at most one stage behind A, and step 0 sends two updates to each
       lane in 5 cycles, which corrupts both factors.
     - high
     - None needed. The RTL counts the gap in cycles in which the pipeline
       advances and holds ready low while it is stopped, and the whitening
       note now states the rule that way.
     - ``make test-irc-w1``, assertion ``a_spacing``
   * - W2
     - Four antennas with three interferers (covariance and RE below). The
       smallest Cholesky pivot is 12,599 squared LSB and the largest
       diagonal entry 67,319,951, which gives g = 1, and no pivot is
       floored. The floor shifts of the elimination give p_3 = 10,234 where
       exact arithmetic gives 10,500, and row 3 of W comes out 1.3% high.
       The imaginary part of x'_3 is -12,812 against -12,648.0, an error of
       164 where the bound allows 136.
     - medium
     - Round every shift of the elimination half up, as tbr_qr does. On
       this case p_3 becomes 10,486 and the error 9. The bench adds
       covariances with R - 1 interferers whose eigenvalues span 50 to
       70 dB.
     - ``make test-irc-w2``, fails, known issue
   * - W3
     - Two antennas with d0 = d1 = 2^20 and b01 = 1,038,090 (correlation
       0.99) give q = 7 and row 1 of W = (-28,745, 29,035). An RE with
       y = (-20,000, 20,000), real, is not saturated at the input, but its
       whitened y'_1 is 35,266 in floating point and is clipped to 32,767.
       The RE carries no saturation flag. tbr_llr does not attenuate it and
       ``CNT_SAT`` does not count it. An H column of the same shape clips in
       the same way for every RE of the group.
     - medium
     - Made. tbr_irc flags an RE as saturated when a part of its whitened
       y is clamped, and every RE of a group when a part of one of the
       group's first layers whitened H columns is. The interface note's
       definition of a saturated RE adds both cases.
     - ``make test-irc-w3``, passes
   * - W4
     - Four antennas with d_i = 2^28 and no correlation except
       b23 = 2^28 - 1,000. The covariance is positive definite and its last
       Cholesky pivot is 2,000 squared LSB, 7.8 times phi = 256. Three steps
       halve the trailing entries, and p_3 = 249 falls below phi. The floor
       is loaded and the pivot flag raised. The note's own flag check allows
       no flag where the float pivot is far above the floor, and cause 5 of
       the interface note names a non-positive pivot.
     - medium
     - Scale the floor with the trailing entries,
       phi_(j+1) = max((phi_j p_j) >> s_j, 1), to compare each pivot in
       covariance units (here phi_3 = 32). Cause 5 of the interface note is
       reworded as a pivot below the floor, zero and negative included.
     - ``make test-irc-w4``, fails, known issue
   * - W5
     - Carrier 0's last group G loads the floor. tbr_irc takes G in cycle T,
       its TLAST is accepted by T + 2 and an abort of carrier 0 completes in
       T + 5. No packet of carrier 0 is open at the parser or at the output.
       The abort can therefore finish, and firmware can clear causes 5 and 6
       and push a new job, while G is still in the 65-cycle factor pipeline.
       G's pulse then sets cause 5 for a job whose REs were all discarded,
       in a cycle that depends on pipeline stops the model cannot see.
     - medium
     - Carry the pivot flag with the group's first non-erased RE, as the
       rank flag is carried, and set cause 5 when that RE leaves the block.
       An aborted group then never raises it, and the interface note ties
       cause 5 to an output beat.
     - Top-level test ``irc_abort_pivot``, fails, known issue
   * - W6
     - Two antennas with d0 = 67,288,484, d1 = 6,083,988 and
       b01 = 20,233,092, real. The covariance is positive definite, its
       second Cholesky pivot is 64.2 squared LSB (g = 8) and p_1 = 128 is
       above phi = 23. The shift truncates p_1 from 128.66. W_11 is then
       16,405 with q = 2, while the largest part of 2^17 L^-1 is 16,363.4,
       below the 16,368 that the check of q allows.
     - low
     - Widen the check of q by the relative term of the precision bound, to
       (2^14 - 16)(1 - 2^-9 g) up to (2^15 + 16)(1 + 2^-9 g).
     - ``make test-irc-w6``, fails, known issue

The covariance of W2 has the diagonal d = (44,529,954, 35,195,812,
29,626,153, 67,319,951) and the upper entries b01 = 32,206,221 - 14,486,859j,
b02 = -22,844,753 + 12,058,995j, b03 = -525,101 + 18,412,053j,
b12 = -23,826,185 + 10,940,744j, b13 = -23,772,991 + 7,335,388j and
b23 = 4,800,432 + 16,061,429j, in squared LSB. Its eigenvalues run from 20
to 1.1e8 squared LSB. The RE is y = (-2,818 + 11,790j, -6,504 - 7,820j,
11,884 - 9,727j, 15,894 + 2,763j), which gives S = 69,200.

Faults found in the released design
-----------------------------------

These faults were shown on release 1.0 with a concrete case each, after its
layout. The fix of each has a test or a check that failed before it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A pure-noise job of 16 REs on carrier 0 is aborted by eight ``ABORT``
       writes back to back while its REs are still in the front end, and a
       job of 8 REs follows. The 3-bit epoch comes round to the value that
       the old REs carry, so one of them leaves in place of the new job's
       first beat (cycle 318 in the small build, 475 in the large).
     - high
     - The epochs are gone. Records are made stale at the abort itself: the
       ones between the parser and tbr_disp by a drop count per carrier that
       tbr_cmd copies from its count of records in flight, and every later
       register by a stale flag in the RE tag that the abort pulse sets
       (design note, Stale records). No ``ABORT`` write waits.
     - Top-level tests ``abort_repeat`` with 7, 8, 9 and 16 writes and
       ``abort_storm``, both builds, ``abort_other_push`` (large), the
       no-wait check of every APB access in every test, and the drop-count
       proof of ``tbr_cmd_flight``
   * - E2
     - The route-stage timing extracted the parasitics but did not read
       them back, so every layout verdict was timed without wires.
     - high
     - ``syn/sta.tcl`` writes the extracted network to SPEF, reads it back
       and fails a layout with an unannotated driver that reaches a load.
     - ``unannotated_drivers`` in every route summary of ``make pnr``
   * - E3
     - Every unit port took 40% of the period, so a link between two units
       could use 120% of it, and more along a path through a unit without a
       register (APB to tbr_cmd's ``o_abort`` to tbr_egr).
     - high
     - Port shares that add up to one period on every link and along every
       chain of such paths, ``o_abort`` from a register, and a check that
       fails a unit with an unlisted input-to-output path
       (implementation note, Constraints).
     - ``make through``, the through check of ``syn/sta.tcl``,
       ``make pnr-link``
   * - E4
     - The timing period was 2,713 ps, 0.33 ps longer than 368.64 MHz.
     - low
     - 2,712 ps in every constraint and engine script.
     - ``syn/constraint.sdc``, ``syn/engine``
