.. ============================================================================
.. design_review.rst : review findings, fixes and covering tests
.. ============================================================================

============================
Mobridge-MCC Design Review
============================

1 Review of the Plan
====================

The architecture plan was reviewed before any design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it
(operations that meet on the same state, full queues, errors, mode changes and
resets in mid-operation) and recomputed its budgets. Every fault they could
show with a failing case was fixed in the plan. The findings are listed in the
following table, with the test or run that covers each one. Tests run in
``make test`` unless a proof or model is named, which run in ``make formal``
and ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Test
   * - 1
     - A segment whose 32 bursts each hold one 5-granule line gets one line rewritten raw. Recompaction rebuilds the same layout, the line still does not fit, and the write retries forever.
     - high
     - A growing line stays in place when the next granules of its burst are free. A recompaction started by a write places that line at its new size, so the write always completes.
     - ``verif_review_grow`` (passes)
   * - 2
     - Poison made by XORing a constant into one check symbol is a single-symbol error on ECC device 1. It is corrected back to good data or taken for a real device fault, and erasure of that device removes it.
     - high
     - One constant is XORed into both check symbols, giving syndromes (0, P). No single-device error has S0 = 0, and the erasure residue of a poisoned codeword is still P.
     - ``chipkill``, ``chipkill_vectors`` and the ``chipkill_one_device`` proof (pass)
   * - 3
     - With the free stack empty, parked growing writes fill every write slot. Zero writes that would free chunks get no slot and no segment qualifies for recompaction, so writes hang.
     - high
     - A deallocate command frees the chunks of a range of segments on a reserved slot, and parked writes retry on every push.
     - ``verif_review_stack_empty`` (passes)
   * - 4
     - A flush under traffic waits for a parked write, which only traffic stopped by the flush can release, and the block hangs.
     - high
     - The flush does not wait for parked writes, which hold no burst and have changed no descriptor.
     - ``verif_review_flush_parked`` (passes)
   * - 5
     - A scrub rewrite of a correctable descriptor races the write-back of a newer dirty copy, and the old descriptor lands last. Stale lines are returned and a chunk can belong to two segments.
     - high
     - A correctable descriptor is corrected through the descriptor cache, which marks the entry dirty, so only write-backs write descriptors.
     - ``verif_review_desc_scrub`` (passes)
   * - 6
     - Under eight saturating streams the descriptor pipeline has no idle cycle, so prefetch probes never issue and every new segment is a demand miss.
     - high
     - Probes look up a duplicate tag copy and cost no pipeline cycle. Fills take a cycle ahead of new lookups, and prefetch fetches stay background traffic.
     - ``verif_perf_streams`` (fails, listed in Known Issues)
   * - 7
     - A partial write's second pass reaches the burst check after a younger writer of the same burst. Served by age, both rewrite the burst from the same old copy and one line reverts.
     - high
     - The burst check serves waiters in order of arrival at the check, not by age.
     - ``hazard``, ``verif_review_second_pass``, the ``burst_exclusive`` proof and the message model (pass)
   * - 8
     - Token FIFOs form a loop through the descriptor pipeline, burst writer, read return, decoder and compressor, which deadlocks with four sealed read-modify-write groups and one partial write.
     - high
     - The read-return path never waits. Destinations are reserved before AR, and work after a return is picked from slot state.
     - ``verif_review_rmw_loop`` (passes)
   * - 9
     - Slots held until the host response form a cycle between a multi-line write burst at the write cap and a same-line read burst of another ID. A 64-beat write never finishes in the 32-tracker build.
     - high
     - A slot leaves the line check when its line is done, and a write slot is released when its line is durable. The host port counts finished lines per AW.
     - ``verif_review_write_cap``, ``verif_review_write_cap_32`` and ``verif_review_long_write_32`` (pass)
   * - 10
     - A four-entry descriptor write buffer thrashes on eight interleaved write streams and halves write throughput.
     - medium
     - The write buffer has 16 entries.
     - ``verif_perf_write_streams`` (passes, eight streams against one)
   * - 11
     - A random read that merges into a recompaction lock waits for 32 background commands at one slot in eight and exceeds 400 cycles.
     - high
     - Threshold recompaction picks segments with no slot in flight, and recompaction commands go in the demand class at the age of a waiting demand request.
     - ``verif_perf_worst_read`` (fails, listed in Known Issues; the demand-class promotion is not built)

The budget part of the review recomputed the idle latency (exactly 10 and 12
cycles above the DRAM latency), the two-device detection rate (about 99.9%,
because a miscorrection never names either faulty device) and the RAM sizes
against the ASAP7 macros, and found them consistent. Its margins are thin in
two places. Prefetch fills need about one ninth of the downstream slots against
a background share of one eighth, and a lead of two to three segments on eight
streams needs 16 to 24 outstanding prefetches.

2 Second Review
===============

The fixed plan and the decisions taken for the design were reviewed again in
the same way. The six further findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Test
   * - 12
     - The on-chip stack spills 16 pointers and soon after refills 16. The refill read overtakes the spill write, reads stale DRAM entries, and hands out chunks that are still on chip, so a chunk ends up in two segments.
     - high
     - A refill or spill starts only after the response of the previous stack transfer has returned.
     - ``space_mgr`` and the ``chunk_conservation`` proof (pass)
   * - 13
     - Recompaction that repacks in line order can need more bursts than the segment's current layout, because the old order may pack tighter. It then needs a chunk, which an empty stack cannot give.
     - high
     - Lines are repacked in ascending order of stored offset, so each moves down or stays, and the growing line is placed last. Recompaction never allocates, and a growing line that does not fit stays parked.
     - ``space_mgr`` and ``verif_corner_grow_recomp`` (pass)
   * - 14
     - A burst holds a poisoned line and one device fails. The poisoned codeword no longer looks poisoned and names no device, so the device check fails and the good lines of the burst become uncorrectable.
     - high
     - The descriptor carries a 32-bit poison mask. A read of a marked line gets SLVERR without a DRAM access, and the codewords of marked lines are left out of the device check through the read's ignore mask.
     - ``chipkill`` for the ignore mask (passes); no top-level test, because only recompaction sets the mark (Known Issues)
   * - 15
     - The DRAM map gave the column burst six bits, but an x4 DDR5 row holds 128 bursts per subchannel. Each physical row is counted as two rows, so it can take twice the row-hammer threshold before a refresh request.
     - high
     - The map is subchannel [6], column burst [13:7], bank [18:14], rank [19] and row [36:20].
     - ``verif_corner_rh_writeback``, whose DDR5 model counts rows by this map (passes)
   * - 16
     - A flush waits for a request queued in the line check behind a parked write, or for a read held by same-ID order behind it. Neither can finish while the flush holds traffic, so the flush hangs.
     - high
     - Quiesce also counts slots that wait behind a parked write and reads held only by same-ID order behind them.
     - ``verif_review_flush_parked_line`` (passes)
   * - 17
     - Queued prefetch fills take MSHRs and wait for the background share. A demand miss that merges into one waits behind background traffic and misses the latency target.
     - high
     - Prefetches use 16 entries of their own, apart from the 32 MSHRs. A demand miss that merges into one promotes it, and a fill not yet issued goes in the demand class at the demand's age.
     - ``verif_review_prefetch_promote_late`` (passes, worst demand read 182 cycles); ``verif_review_prefetch_promote`` hangs (Known Issues)
