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
     - Replaced by the tail placement rule: a growing line moves to the tail unless it ends at the tail and stays within its burst. A recompaction started by a write places the growing line last, where its new size fits in one burst, so the retry grows in place. The parked write is retried after the repack. A segment without holes is installed unchanged and its parked write waits for a freed chunk, so no repack repeats.
     - ``verif_review_grow``, ``verif_recomp_grow_empty`` and ``verif_recomp_grow_starve``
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
     - ``verif_perf_streams`` (0.00% demand misses)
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
     - ``verif_perf_recomp_read`` (328 to 332 cycles on seeds 1 to 4, passes) and ``verif_perf_worst_read`` (348 to 394 cycles on seeds 1 to 4, passes)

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
     - Lines are repacked in ascending order of stored offset, so each moves down or stays. Recompaction never allocates, and the write that started it is retried after the repack.
     - ``space_mgr`` and ``verif_corner_grow_recomp`` (pass)
   * - 14
     - A burst holds a poisoned line and one device fails. The poisoned codeword no longer looks poisoned and names no device, so the device check fails and the good lines of the burst become uncorrectable.
     - high
     - The descriptor carries a 32-bit poison mask. A read of a marked line gets SLVERR without a DRAM access, and the codewords of marked lines are left out of the device check through the read's ignore mask.
     - ``chipkill`` for the ignore mask; ``verif_err_poison_mark`` and ``verif_err_poison_ignore`` for marks set by the burst writer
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
     - ``verif_review_prefetch_promote``, ``verif_review_prefetch_promote_shuffled`` and ``verif_review_prefetch_promote_late`` (worst demand read 182 cycles)

3 Review of Later Changes
=========================

The later changes to the architecture were reviewed in the same way. They are
the held misses of the descriptor cache, the poison marks, reads granted at
arrival at the burst check, the recompaction candidate set and the retry of a
write that starts a recompaction, deallocate completion by retirements, and
the error log sources. The findings are listed in the following table,
with the tests that cover those fixed in the design.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Test
   * - 18
     - A write group owns a burst and its read finds the neighbour N uncorrectable. Before the read lands, a full-line write of N at its old size is placed in the pipeline, so N keeps its offset and clears its poison bit, and its own group waits for the burst. The mark then sets N's bit again. N's group writes good data, but every later read of N returns SLVERR without a DRAM access until N is written again.
     - high
     - Fixed differently. A line placed after the group's last member belongs to a write that waits for the group at the burst check, so the mark leaves out every granule held by a host write that is placed in its segment and burst and not yet done, as the tracker pool and the result queue report at the mark's grant. The mark also carries the physical burst and changes nothing when the segment no longer maps it.
     - ``verif_mark_rewrite``, ``verif_poison_mark_rewrite``, ``desc_cache_unit``
   * - 19
     - Burst 2 of a segment holds lines K (granules 0 and 1), N (2 to 4) and L (5 to 7). A write of L forms a group whose read finds N uncorrectable. Before the read lands, N is rewritten raw and moves to the tail, and K is rewritten at 5 granules, which it takes in place because granules 2 to 4 are now free. The mark for granules 2 to 4 meets K, so K, written good by its own group, reads SLVERR. A deallocate of the segment that ends before the group's read lands does the same to the next line placed in burst 2.
     - high
     - The fix of finding 18 covers this case. K's write is pending on granules 0 to 4, and after a deallocate the burst is either held by pending writes or no longer mapped. Under the tail placement rule K no longer takes N's granules: it does not end at the tail, so it moves there too.
     - ``verif_mark_moved``, ``verif_mark_dealloc``, ``verif_poison_mark_grow``, ``desc_cache_unit``
   * - 20
     - Segment A is evicted while write groups on its bursts 0 and 1 are in flight, and a read of A starts a fill. Both group reads find an uncorrectable neighbour and land during the fill (for example a second fault on a rank in erasure mode). Each mark finds the fill under way and is done at the compare stage, so two marks wait on one fill, and up to eight with the burst writer's eight contexts. The specification handles one mark at a time and gives no storage for more than one per fill, and a mark that is not applied leaves a poisoned line unmarked.
     - medium
     - A mark that finds a fill under way pulses o_mark_done when the fill is installed. A fill waits for nothing that waits for a burst, so the mark still cannot deadlock, and only one mark is ever pending (assertion a_one_mark_pending). The descriptor cache already refused a second mark until the install, so no mark was lost, but the early done pulse left the burst writer with no record of the mark in flight.
     - ``verif_poison_mark_fill`` (four marks on one fill), ``desc_cache_unit``
   * - 21
     - A mark finds segment A with no copy and no fill and reads A's descriptor with a tag of its own. In the next cycle a prefetch probe of A misses in the duplicate tags and issues its fill. The mark's read returns first and its marked copy is queued for write-back. The prefetch read returns a few cycles later with the unmarked copy and is installed, because fills are dropped only until the marked copy is queued. A later write-back of that entry overwrites the marked copy, and a device failure on the rank then spoils the good lines of the burst as in finding 14.
     - high
     - A prefetch entry of the segment that the mark's compare stage finds is flagged and its fill dropped, since every prefetch read issued before the marked copy's B belongs to such an entry. Probes of a segment with a queued write-back are refused like a demand miss.
     - ``verif_poison_mark_prefetch``, ``verif_mark_prefetch_bus_error``, ``desc_cache_unit``
   * - 22
     - Burst 2 holds lines M (granules 0 to 2), N (3 to 5) and L (6 and 7), and N is uncorrectable. A write of L forms a group that writes N poisoned. A read of M looked up before the mark has no bit for N in its ignore mask, is granted at arrival while the group owns the burst and is served after the group's write. Device 2 of that rank has a fault that has not reached CORR_LIMIT. M's codewords are corrected on device 2, but N's poisoned codewords with the device-2 error no longer decode as poison and are uncorrectable, so the device check fails and M returns SLVERR for a single-device fault. The interface rule that a read never finds the poisoned codewords of a line whose bit is clear does not hold for this read.
     - high
     - A read that arrives at the burst check while a writer of its burst waits or owns it is issued with every granule outside its own line in its ignore mask. Codeword j covers granule j only, so the read's own line is still checked on its own codewords. A read looked up before the mark can also wait in the burst-op queue until the group has released the burst, and a write of K looked up before the mark forms a second group that reads N's poisoned codewords with the device-2 error, fails the device check and writes M poisoned. Results that wait in the burst-op queue while the mark is made are therefore changed as they leave it: a read takes every granule outside its own line, and a rewrite the granules that the mark applied. Groups already in the group table take those granules with the mark's done pulse, since none of them can have been granted while the marking group owns the burst.
     - ``verif_poison_read_unmarked``, ``verif_poison_read_queued`` (a read and a write of K queued behind a write that finds the group table full) and ``verif_poison_group_queued`` (the group of K waiting in the group table), all pass
   * - 23
     - The list has TRACKERS + 6 entries on the assumption that each slot has at most one operation waiting. A deallocate of eight segments that are not cached sends OP_DEALLOC on its one reserved slot every cycle, because only retirements are counted, and all eight miss and wait for their fills. Several waiting operations of one slot need more entries than its own and the two spares, so with the host slots also waiting in lists an operation finds no entry. The deallocate then never ends, and the host port accepts no AR or AW while DEALLOC_BUSY is set.
     - high
     - The deallocate keeps at most two operations unretired, counted with o_dealloc_retired, and the list gets two entries for them beside the one of each slot.
     - ``verif_dc_dealloc_lists``, ``verif_live_dealloc_busy`` and ``verif_live_dealloc_busy_32`` (all pass), ``verif_dealloc_open_candidates`` and ``verif_dealloc_open_candidates_32`` (pass), which deallocate segments with open requests and recompaction candidates, and ``verif_cmd_dealloc_complete``, which deallocates 64 segments that are not cached with the host slots idle
   * - 24
     - The free stack is empty and RECOMP_EN is clear, its reset value. Segment A has two chunks filled by raw lines 0 to 15, so it has no holes. A write of line 16 at 5 granules needs a third chunk, parks and starts a recompaction, which finds no holes, installs the descriptor unchanged and sends no o_unpark. A zero write of line 0 then frees burst 0, which would make room for line 16 after a repack. Nothing retries the parked write, because no chunk is pushed and threshold recompaction is off, so its B waits until another segment frees a chunk.
     - medium
     - A write recompaction that finds no holes lists its segment in the space manager, in a list of 8. The descriptor cache reports every update that leaves holes in its segment, and such an update of a listed segment pulses o_unpark and takes it off the list. Past a full list, the next update that leaves holes anywhere pulses o_unpark and empties it. The list lives in the space manager, so an eviction loses nothing.
     - ``space_mgr``, ``verif_sm_full_free`` and ``verif_live_park_no_holes`` (pass)
   * - 25
     - RECOMP_EN is set and 16 segments past the threshold fill the candidate set. Each is read so often that a slot is always in flight on it, so each entry is handed back after 512 cycles and never leaves the set. Segment Z then passes the threshold and finds the set full. The sweep waits for an empty set and never starts, so Z is never recompacted, although the interface specification states that every segment is visited once a candidate finds the set full. Growing writes park on an empty stack while Z's holes stay allocated.
     - medium
     - While a sweep is pending, an entry that is handed back leaves the set, because the sweep will reach its segment. The set then empties and the sweep starts. An entry that leaves behind the sweep's position restarts the sweep's count, and a segment that the sweep finds busy does not enter the set.
     - ``space_mgr``, ``verif_sm_sweep_busy_set`` and ``verif_live_candidate_sweep`` (pass)
   * - 26
     - Device 3 of one subchannel and rank has a whole-device fault, so every burst read on that rank is corrected. Burst X takes the device's count to CORR_LIMIT and bursts Y and Z of the rank follow back to back. The failure is seen in the cycle of X's record and queued, and the records of Y and Z take the next two cycles. The log holds CORRECTED X, Y and Z before DEV_FAILED, although records of one source keep their order, and a steady stream of corrected bursts on that rank delays DEV_FAILED without bound.
     - low
     - The log takes a device-failure record in the same cycle as a response record, as a second write into its flops, so the queue and the reordering go away.
     - ``verif_err_log_fail_order``, ``verif_live_log_dev_failed``, ``mem_arbiter``, ``regfile``
   * - 27
     - The log holds 16 records, and software writes LOG_POP in the cycle in which a record of source 0 arrives. The specification says neither whether that record takes the freed place or is dropped, nor whether LOG_STATUS.OVERFLOW ends set. A model cannot check the log in this cycle, and a drop whose bit is cleared by the same pop is lost from LOG_STATUS.
     - low
     - A pop frees its place before a record of the same cycle is taken, so that record is kept and OVERFLOW stays clear. The error log section states it.
     - ``verif_live_log_pop_full``, ``regfile`` (the earlier RTL already kept the record, so the case passes on it too)
   * - 28
     - The scrubber reads the stored descriptor of segment S, which gives burst k in chunk C, and reads that burst with a correctable error. Before its OP_SCRUB_FIX reaches the descriptor cache, S releases C because its lines became zero, a deallocate ran or a recompaction installed S without C, and C may already belong to another segment. The fix-up takes its chunk from the current descriptor, which holds chunk 0 at index k/8, so the burst op addresses burst k mod 8 of chunk 0. DRAM bytes 0 to 511 are then read and rewritten without any order against descriptor write-backs and stack transfers. With DESC_BASE at 0, its reset value, a write-back of one of segments 0 to 7 that lands between that read and write is overwritten with the old descriptor.
     - high
     - A fix-up whose chunk index holds chunk 0 in the current descriptor gives no burst op. Neither the scrubber nor the descriptor cache waits for the scrub slot's burst op, so nothing else changes. A chunk that S released and another segment took is never rewritten for S, because the fix-up never uses the chunk number that the scrubber read. A fix-up of a burst of a chunk that S holds but that has no live granule left is still carried out. It rewrites every granule as read inside S's own chunk under ownership of the burst, and no line reads those granules, so it does no harm.
     - ``verif_scrub_release_walk`` (passes, reaching the case 259 times, and fails on the earlier RTL with rewrites of bursts 0 to 7), ``desc_cache_unit`` (fails on the earlier RTL)
   * - 29
     - Scrub is enabled with a short interval and every burst read is corrected. The scrubber sends a fix-up for burst A and goes on to read burst B without waiting for A's rewrite. At a read latency of 300 cycles, the fix-up for B reaches the burst check while A's rewrite still holds the reserved scrub slot. B's arrival overwrites the slot's entry, so later requests of burst A no longer wait for A's write, and A's burst release then frees the entry that B's rewrite still needs.
     - high
     - The scrubber submits its next operation on the scrub slot only after the descriptor pipeline has passed the previous one and the burst check neither is offered nor holds the slot. The burst check, which takes a result in every cycle, therefore never meets the slot held (assertion a_take_free), and nothing waits at the burst check for a rewrite.
     - ``verif_scrub_release_walk`` (passes, and fails on the earlier RTL at a_arrive_free and a_brel_sent), ``scrubber`` (its model of the scrub slot fails a fix offered while the slot is busy)
   * - 30
     - Reads of segments 70 and 71 wait in the burst-op queue while the burst check holds off, and the burst of segment 70 is marked. The fix of finding 22 widens the poison of the queue head in place, so the result offered to the burst check changes while o_bop_valid is held. The widened poison is the one the mark rule asks for, but the offered result is not stable, against the handshake rule of every internal interface (assertion a_bop_stable). The burst check holds off whenever its group table is full and a write needs a group, so the case can arise at the top level.
     - medium
     - The burst check now takes a result in every cycle, so a result is offered for one cycle only and the queue has no handshake left. Because the register is emptied in every cycle, a result looked up before a mark reaches the burst check while the marking group still holds the burst, so the widening of a queued result could never act and was later removed (Mobridge-MCC Microarchitecture, section 6.2).
     - ``desc_cache_mark_queued_read`` (reads looked up up to seven cycles before or after a mark of their burst, where every result taken in or after the done cycle must carry the marked granules), ``verif_poison_group_queued``, and ``verif_poison_read_queued``, which fails because its race does not arise in the design (Known Issues, section 4)

The review recomputed the two bounds that the changes rest on. The device
failure queue needs at most 12 entries against its 16, since each of the four
subchannel and rank pairs can mark the device that reached the limit and at
most two more through the bursts already past the syndrome stage. A read that
waits on the recompaction of a full segment needs about 320 cycles with an
idle arbiter (32 reads, the DRAM latency, 32 writes and their responses, the
unlock and replay, and the read itself), so about 80 cycles remain of the
400-cycle target for older demand commands at 128 reads in flight.

4 Review of the Redesign
========================

The plan was changed after the block missed the worst-read target and the
clock. Growing lines go to the tail, only placement fields are carried from
one update to the next, nothing between the descriptor pipeline and the slots
can fill, the burst writer keeps no state across a DRAM round trip, and
recompaction reads back to back. The changed plan was reviewed in the same
way for deadlock, starvation, lost resources and corruption. That review
numbered its findings 12 to 16 after the plan's own first eleven, and they
continue this table's numbering as 31 to 35 in the same order. Each row names
its test and its result on the current design.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Test
   * - 31
     - A zero write empties segment S, and in the next cycle a write of another line of S is placed at the tail of chunk P0. The later stage sees every code zero on its stale copy, pushes P0 and clears the pointers, so P0 is both free and held by S.
     - high
     - The empty-segment test and the return of the chunks are part of the update carried from one placement to the next, and are forwarded like a new chunk pointer.
     - ``verif_review_empty_segment_loop``, under the chunk-ownership checker and the reference model, in both orders with 0 to 3 idle cycles (passes)
   * - 32
     - With the free stack empty, a growing write of line L parks. Reads of L and later reads on the same IDs wait in the line check and take every slot that writes leave free, so all reads stop until software frees a chunk.
     - high
     - A read whose only wait in the line check is a parked write takes the line from that write's slot. Its compressed line goes from the write buffer through a decompressor of its own, like a returned burst, so reads never wait on the free stack. The write stays parked and completes after a chunk is pushed.
     - ``verif_review_parked_reads`` and ``verif_review_parked_reads_vlt`` (pass, and fail on the earlier RTL with 100 of 200 reads open), ``tracker_pool``
   * - 33
     - Group G1's masks show line N in burst B. N is then rewritten larger, so it moves, or zeroed. G1's read-modify-write finds N's old granules uncorrectable and sets N's poison bit, so N's intact new data reads SLVERR.
     - high
     - A mark sets a line's bit only if the line's current offset still lies in the burst, and it is made before the burst is released. Slots queued on the burst take the marked granules from the writer that hands it over.
     - ``verif_review_mark_moved`` (passes) and ``verif_review_mark_moved_failed``, with device 3 failed and reads of the burst that arrive between G1's look-up and its mark (passes). On the current design those reads pass G1 and answer before its write, as the Interface specification allows, so the read queued behind G1 is reached only once reads wait for a writer of their burst. The reference model decides each mark from the line's place at the mark
   * - 34
     - A threshold recompaction of S1 holds the recompaction buffer at one slot in eight. A write-triggered lock of S2 waits for the buffer, and a demand read of S2 waits about 950 cycles, since only the locked segment's commands were promoted.
     - high
     - Everything a demand slot waits on (the lock, the recompaction that holds the buffer, a scrub rewrite that holds the burst) issues in the demand class at that slot's age. Flush stops only new background jobs.
     - ``verif_perf_recomp_read`` (328 to 332 cycles on seeds 1 to 4, passes) and ``verif_perf_recomp_read_buffer``, a read behind a parked write while another segment's recompaction holds the buffer (10 cycles, passes, 1,519 cycles on the design before the change)
   * - 35
     - At the 400-cycle workload about 32 misses are open on average. A miss that finds no free MSHR holds the compare stage and refuses every hit behind it.
     - high
     - A miss that finds every MSHR busy is marked in its slot and replayed oldest first, while hits pass.
     - ``verif_perf_nonblocking`` (passes) and ``verif_perf_worst_read`` (passes), whose read-wait monitor prints the peak MSHR count (32)

The redesign's write targets are measured beside these findings.
``verif_perf_slow_writes`` checks that reads of cached segments keep the idle
hit latency while 96 write slots wait on writes answered after 500 cycles, and
``verif_perf_write_rate`` that read-modify-writes in flight reach the write cap
less the slots held by other work. Both fail on the design before the
redesign and meet their figures on the current design. The write rate test
reaches its figure since an open group is sealed at once when no write can
follow it (Microarchitecture, section 6.3).

5 Review of the Release Fixes
=============================

After release 1.0 the plan was changed for the faults that the release left
open: a single-device fault beside a poisoned hole, ages that wrap, reads
served from parked or buffered writes without a bound, and write groups
handed to the burst writer by slot number. One reviewer read the requirements
and the changed plan in the same way. The first fix for poisoned holes, a
rewrite of the old burst queued on the scrub-rewrite path, drew the first two
findings below and was replaced by the set-based device check (Interface
specification, section 4.9), which cleans nothing and adds no queue. The
review numbered its findings 17 to 20, and they continue this table's
numbering as 36 to 39 in the same order. Each row names its test and its
result on the current design.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Test
   * - 36
     - Software zeroes many poisoned lines at one per cycle. Each queues a rewrite that cleans the hole on the single scrub-rewrite slot, which takes one per round trip. The queue fills and either stalls placement, which the queued rewrites need, so the block hangs, or drops the request and leaves a poisoned hole. The queue is also lost by a reset and has no path when the scrubber is left out.
     - high
     - No cleaning rewrite. Every read gives the decoder its burst's hole mask. A hole codeword with errors is consistent with the device of a plain error and with the device of a poisoned codeword's error, and the device check intersects these sets.
     - ``verif_hole_poison_rate`` and ``verif_hole_poison_rate_minimal`` (80 poisoned lines zeroed or moved in 202 cycles, then a single-device fault on each old burst: every neighbour reads right, passes in both builds), ``verif_soak_hole_poison`` (passes), the codec unit rows and the ``chipkill_one_device`` proof with its hole branch (pass)
   * - 37
     - A cleaning rewrite that leaves holes out of its device check meets two whole-device faults on a burst with one live granule. About 10 times in 255 it miscorrects that codeword and writes it back as good.
     - high
     - Beside one live codeword outside the ignore mask, a hole that misses the live codeword's device leaves the device check only when another hole with errors names that device, besides the holes that fit no device; with two or more, the holes whose set misses the devices that the live codewords name leave the check, and with no live error every hole with errors leaves it (Interface specification, section 4.9).
     - ``verif_hole_two_device`` and ``verif_hole_two_device_minimal`` (48 of 48 reads SLVERR, passes), ``chipkill_two_device_holes`` (99.358%, 99.330% and 99.933% detected, for one live granule beside clean holes, beside poisoned holes and random hole masks, 100,000 faults each, passes)
   * - 38
     - A read served from parked write W in slot 5 waits for the decompressor. W is retried, written and released, a new write takes slot 5 and overwrites its buffer, and the read returns the new line as its own data with OKAY. The same holds for a buffered write.
     - high
     - A slot lent to a read is released only after the decompressor has taken the line, and a write that completes while reads count on it keeps its line until they have taken it. The wait of such a read is bounded (Interface specification, section 3.4), also under an allocation and a line or read-modify-write response in every cycle, because the block pauses the downstream read data for it.
     - ``verif_lend_parked`` and ``verif_lend_buffered`` (slots reused while reads wait, the data checked by the reference model and the bound asserted, pass on seeds 1 to 4), ``tracker_pool`` (pass)
   * - 39
     - Partial write P holds burst X as a reader. Full write F's group waits at the burst check and is sealed, and X passes to it. P's merged line forms a group that arrived later but was allocated earlier. Strict allocation order sends P's group first, which waits for X held by F's group, and both hang.
     - high
     - Sealed groups go to the burst writer oldest first among those that hold their burst, by the tracker pool's allocation order.
     - ``verif_group_handover`` (both orders complete with the right data, passes), the group check bound to the burst writer in every top-level test, the dispatch assertions of the tracker pool, and the cases of the ``hazard`` unit test (pass)
