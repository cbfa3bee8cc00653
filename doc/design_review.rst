Design review
=============

The design plan was reviewed before design work began. Each finding below was
shown with a failing case. Its fix is part of the specification, and the named
test or run covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 9 29 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A relaxed write completes early and its tracker is freed while it is
       still linked between an ordered head and a later write. The tracker is
       reallocated, its next link is overwritten and the later write is never
       reached, so the stream hangs and a B is lost. A pair list's tail flag
       breaks in the same way.
     - serious
     - A tracker is freed only after its entry has left its stream list and
       its pair list.
     - test_relaxed_reuse, and the assertion that a free tracker is in no
       list
   * - 2
     - A 64-line AW is accepted, then an AR of the same stream to the burst's
       last line. The AR finds no listed write for that line, is released and
       returns old data.
     - serious
     - An AR is not split until every earlier AW of its stream has all its
       pieces listed. Reads of other streams are not held.
     - test_read_after_write_burst, test_random_mixed
   * - 3
     - CompAck is sent at the grant. An atomic's ALU write or a partial
       write's fill lands after a snoop was answered from the row, so the
       result is lost or stale bytes reach the home. Holding snoops until the
       commit would break the snoop bound with four queued snoops.
     - serious
     - CompAck only after the fill, and after the commit (the ALU row write for
       an atomic) when the tracker already has permission. No snoop waits for
       a commit. A snoop before an atomic's ALU write releases the line and the
       result is discarded. The fill counts as done only when rim_lbuf reports
       its row write.
     - test_atomic_escalated_contended, test_partial_snoop_after_compack,
       test_small_four_data_snoops, the pipeline model, test_fill_race in the
       tracker testbench
   * - 4
     - A home refuses tracker T1 and later sends its only CreditGrant, which a
       new request to that home spends. T1 waits until it times out and fences
       a healthy stream.
     - serious
     - A grant goes to the oldest tracker waiting on that home. A new request
       takes a kept grant only when no refused tracker waits.
     - test_retry_grant_oldest, test_grant_after_realloc, the message model
   * - 5
     - The ordered commit loop of one stream (head state, commit, pop, next
       head) takes two cycles, so a clean run gives 0.5 lines per cycle.
     - serious
     - The head pops at the commit decision, and each stream keeps its head
       and two successors in registers.
     - test_throughput_ordered
   * - 6
     - An NDERR on a write behind a slow head fails the earlier head, or an
       ID-ordered flag write becomes its pair head and commits after the
       failed data write.
     - serious
     - The failing entry is marked at once. The fence is up before any later
       entry of its lists can get permission and is checked at the stream head
       and the pair head. Earlier entries complete normally.
     - test_nderr_slow_head, test_nderr_pair_flag, test_fence_target
   * - 7
     - A read is refused, then times out. A CreditGrant carries no tag, so its
       generation stays marked for ever. After four such timeouts the tracker
       has no clean generation and either reuses a marked tag or stalls
       allocation.
     - serious
     - A RetryAck ends the outstanding state. A tracker with every generation
       marked is parked outside the free list and the reservations.
       ``RegParkedCount`` shows the parked trackers, and ``ERR_PARKED`` is
       logged when their number rises above ``RegParkedThreshold``.
     - test_timeout_generations
   * - 8
     - A word of a partial write is filled poisoned, the line is lost, and the
       re-fill is clean. One poison bit per word cannot tell whether its poison
       came from W or from the first fill.
     - serious
     - The row keeps the W-poison bits apart from the line's poison, and every
       fill recomputes the line's poison from them.
     - test_poison_merge_refill
   * - 9
     - With 5% of held lines snooped, each loss stalls the commit pointer for
       about one ownership latency while intake goes on. The backlog never
       drains and the rate settles near 0.66 lines per cycle.
     - serious
     - A stream commits up to two consecutive owned lines per cycle, and lost
       lines are requested again with priority.
     - test_throughput_snooped
   * - 10
     - An NDERR on the CompDBIDResp of a write-back comes about 30 cycles after
       the commit, when B and later writes of the stream have completed, so
       the fence rule cannot be applied.
     - serious
     - A response error on CompDBIDResp is not allowed. One that arrives is a
       link protocol violation and starts the link drain and reset.
     - test_compdbidresp_error
   * - 11
     - The CAM has one allocation search port, but the plan allocated a read
       and a write piece per cycle.
     - moderate
     - Allocation takes one piece per cycle, and a read wins over a write.
     - test_read_latency_loaded, which reports the read latency under full
       write load next to the unloaded figure

Second review
-------------

A second review worked further cases through the fixed plan. Each case was
confirmed against the plan, and its rule is now part of the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 34 9 29 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - An AR is held aside behind an unsplit AW of its stream. Later ARs with
       the same ARID from other streams take every read tracker, and their R
       beats wait for the held read, which can never be allocated.
     - serious
     - An AR is not split while an earlier AR with the same ARID is held
       aside. Reads with other IDs go on.
     - test_held_read_same_arid
   * - 2
     - The bridge releases an uncommitted line without data. If the grant had
       carried a CPU's dirty store that the home had not saved, that store is
       lost.
     - serious
     - The protocol requires the home to save any dirty data before it
       grants MakeUnique or ReadUnique, so every grant is clean.
     - the message model, and the check in the testbench home model
   * - 3
     - A link drain fails a data write of a stream, but the stream's later
       flag write commits, so a consumer sees the flag without the data.
     - serious
     - The stream of every write that a drain fails, and of every committed
       line it loses, is fenced. Normal fence rules apply during the drain and
       after the restart until software clears the fence.
     - test_drain_fences_stream
   * - 4
     - A partial write's fill finds an uncorrectable error in the row, and the
       merged word is written back as clean data.
     - serious
     - An uncorrectable error found by a fill sets that word's W-poison bit in
       the row, so the poison survives re-fills. The ALU poisons every result
       word that depends on a bad or poisoned word.
     - test_fill_uncorrectable_poison, the rim_atom unit test
   * - 5
     - Continuous reads win every allocation, and writes never get a tracker.
     - moderate
     - When a read piece and a write piece both wait, the write piece wins
       after it has lost four consecutive cycles. An unloaded read keeps its
       latency.
     - test_read_flood_write_progress
   * - 6
     - After a popped pair, the order list can fetch only one successor per
       cycle, so it cannot sustain two commits per cycle.
     - serious
     - Each list entry also stores a link to the entry after next, written
       when that entry arrives, so both successors are fetched in parallel.
     - the rim_order unit test test_order_catch_up, test_throughput_snooped
