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
