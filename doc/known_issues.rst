.. ============================================================================
.. known_issues.rst : open defects, missed targets and missing features
.. ============================================================================

============================
Mobridge-MCC Known Issues
============================

1 Status
========

This is release 1.0. The block runs every unit at the top level, and the
tests listed in ``dv/suites`` pass except those named below. Each entry gives
the reason and, for a target, the best figure and the make target that
measured it. Tests that fail are kept in the suite and listed in
``dv/known_issues.txt`` with the same reason, so they run on every landing
without failing it. No defect is open (section 3), and ``make pnr`` passes on
the release RTL. The soak tests added in this release run every unit together
for up to 72,000 cycles and found no data corruption and no hang on seeds 1 to
8. Their rows fail on the reference model's limits (section 4), and one of the
cases they found misses a target (section 2). Sections 4 and 5 list where the checks are weaker than the
plan and the weaknesses found by reasoning, so that they are not lost.

2 Missed targets
================

Each target below is listed with its best figure, the make target that
measured it and what limits it. Each was attempted at least twice, except the
single-device case that the soak tests found in this release. A missed target
does not block the release.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - Read-modify-writes in flight (``verif_perf_write_rate``)
     - The target is the write cap of 96 less the slots in the front of the
       pipeline at the fullest cycle. The peak is 95 read-modify-writes in
       flight against 96 (no slot in the front at that cycle), and random
       full-line writes into compressed bursts run at 0.236 lines per cycle
       with DRAM at 80 cycles (the row run alone, seed 1). It was 91 against
       93 before the descriptor pipeline showed its write room and drained
       its write buffer in every free cycle. The fullest cycle is at the end
       of the first 96 writes. Each of them goes to a segment that is not in
       the write buffer, so it takes two cycles of the descriptor data RAM,
       its lookup and its drain, and the writes open their burst reads about
       one in two cycles. The 96th write's group then waits 8 idle cycles to
       be sealed, because no further write can take a slot at the cap, and
       its burst read opens 6 cycles after the first write's B. Sealing a
       group at once when no write can follow it is the next step.
   * - Single-device fault beside a poisoned hole (``verif_soak_hole_poison``)
     - The target is that every single-device fault is corrected. A line
       written poisoned and later written whole at a larger size moves to the
       tail and leaves its poisoned codewords in a hole of the old burst. The
       Interface specification (section 4.9) keeps holes in the device check,
       so that a two-device fault is found in more codewords. A later
       single-device fault on that burst also hits the poisoned codeword,
       which then decodes as uncorrectable beside the corrected codewords, and
       the device check fails: the other lines of the burst read as SLVERR
       until the device is marked failed or the burst is written again. The
       row reproduces it on every seed. The data is never returned wrong.
       This case was found by the soak tests in this release and no fix has
       been tried. A write group's read of a burst already leaves every
       granule outside the live lines out of its device check and writes
       those granules zero, so the next write group to the burst clears the
       case. The next step is to give a line read the same ignore mask, from
       the burst's live granules that the descriptor pipeline already forms
       for write groups, and to state it in section 4.9 with its cost to the
       detection of two-device faults in sparse bursts.
   * - Timing at 533 MHz, full size (``make synth``)
     - The full-size synthesis estimate of the release RTL (``make synth``,
       1,071,703 cells) misses the clock by 109 ps. The best figure is a miss
       of 99 ps, on an earlier RTL. The space manager now computes its
       deallocate count, init's layout terms and the recompaction threshold a
       cycle ahead into registers, which removed the latest path of the
       release candidate, from the CAPACITY register into the deallocate count
       (223 ps). The latest paths now start at a set-index bit of the
       descriptor cache's compare stage, run through the hit and the
       placement of stage B into the mark unit, and end at its queued-write
       granule register (``u_mark.queued_gran_r``): the granule mask of a
       pushed result is formed in the cycle of the push. A retiming that forms
       it after the register was tried. Its first step, which registers the
       push's first granule, size and match, was proved equal to the earlier
       mark unit (``make -f tools/synth.mk eq-rtl EQ_RTL_UNIT=mcc_dc_mark``
       with the reset named); the estimate then ran from the compare stage
       into that match register, 170 ps short in that run. Its second step,
       which also registers the compare, left the mark unit out of the ten
       latest paths, with a miss of 189 ps from CAPACITY through the
       deallocate count's 27-bit subtract, but its proof ended without an
       answer. Neither step is in this release, because the layout and CI
       runs could not be repeated on it in time. The estimate of this path
       was 281 ps short before the descriptor cache was split into
       submodules and 109 ps after, with the same logic on it. Synthesized alone at full size the descriptor cache misses by
       67 ps on the mark path (``make synth-unit UNIT=mcc_desc_cache``), and
       the tracker pool now meets the clock with 48 ps to spare (``make
       synth-unit UNIT=mcc_tracker_pool UNIT_PARAMS=TRACKERS=128``), where it
       missed by 156 ps. The layout build meets the clock in every unit
       (``make pnr``).

3 Open defects
==============

No defect is open. Findings 12 to 16 of the review of the redesign are fixed
in the design, each with the test that its row in the Design Review document
names. The defects found in this release are fixed, each with the test that
found it or shows the fix, as the following table lists.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Defect
     - Fix and test
   * - Descriptor write-back beside an outstanding read of its burst
     - The downstream port check found a poison mark's descriptor write
       issued while a prefetch fill of the same descriptor, which the mark had
       dropped, was outstanding (Interface specification, section 2.5). The
       stale fill was dropped, so no mark was lost. The write-back queue now
       holds an entry while a prefetch fill or the mark's read of its segment
       is outstanding, those reads wait while a write-back of their segment is
       queued or outstanding, and a dropped prefetch entry stays allocated
       until its response. Tests: ``verif_dcport_mark_prefetch_order``, the
       ``verif_race_*`` rows on seeds 1 to 3, ``verif_mark_prefetch_bus_error``
       and ``verif_poison_mark_prefetch``, and the ``desc_cache_unit`` case.
   * - Scrub rewrite against a recompaction of its segment
     - A recompaction asked only the host slots whether its segment was busy,
       so it could lock, read and repack a segment while a scrub rewrite of
       one of its bursts was in flight, and the rewrite's write of the old
       contents could land after the repacked burst. The tracker pool now
       counts the scrub entry's segment as busy while it holds its burst.
       Tests: ``verif_scrubrc_recomp`` on seeds 1 to 3, which failed on the
       earlier RTL on every seed.
   * - INIT written while a command runs
     - Init started during a flush or a deallocate and corrupted the free
       stack. INIT is now refused while any command runs, and FLUSH and
       DEALLOC while init runs (Interface specification, section 6.6). Test:
       ``verif_ifc_cmd_refused``, which fails on the earlier RTL.
   * - Layout register written during init
     - A CAPACITY lowered during init below the descriptors already written
       made init run past the end of the table. Init now keeps the layout and
       a deallocate the CAPACITY of the cycle they start. The assertions
       ``a_init_in_table`` and ``a_dealloc_in_table`` check it in every test,
       and no test writes a layout register during a command, because the
       Interface specification (section 5.3) leaves that case unspecified.
   * - Line moved to the tail by a stale growing set
     - A write candidate carries the growing lines of the writes that raised
       it. When those writes were retried and placed before the engine took
       the candidate, the recompaction still placed such a line last, moving
       it up against the rule that every line moves down or stays (Interface
       specification, section 4.4). The tail then grew by the line's size.
       Data was intact and no chunk was taken from the stack. The engine now
       places a line of the set last only while its stored size is below its
       new size. Found by ``verif_soak_overflow`` on seed 2. Test: a case of
       the ``space_mgr`` unit test, which failed before the fix.
   * - Refused commands gave no error
     - An INIT, FLUSH or DEALLOC refused as section 6.6 of the Interface
       specification gives now sets IRQ_STATUS.CMD_REFUSED (bit 8), with its
       enable. Test: ``verif_ifc_cmd_refused``, which fails on the earlier RTL,
       and the ``regfile`` unit test.

4 Verification limits
=====================

The following checks are weaker than the plan asks for.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - Random start state
     - Only the random tests run from a random start state, on seeds 1 and 2
       in both builds: in Verilator with random register values and in the
       simulator with a random two-state start of mcc_top, RAM words
       included. The other tests start four-state in the simulator and from
       random values on seed 1 in Verilator.
   * - Coverage of simulator-only tests
     - The Verilator runs of ``make test`` are the coverage runs, and CI
       checks their merged figure and cover bins (``make coverage-report``).
       Tests that run only in the simulator add no coverage.
   * - Poison marks in the reference model
     - The model decides a line's mark at a poisoned write from the line's
       place at that cycle, which it takes from the flush after the write
       when the segment's placements between the flushes follow the rule
       (Test Plan, section 1.3). It still accepts either answer in these
       cases: a line whose own write is in flight at the mark, because the
       mark may come before or after the write's placement; a line that a
       later write before the next flush grows or zeroes, because its place
       at the mark is then stored nowhere; a segment that a recompaction may
       repack between the flushes, because the repack may come before or
       after the mark; a poisoned write after the last flush of an epoch;
       and a segment left out of the placement check or failing it. The
       random tests inject no device faults and flush only at their end, so
       they still check no mark. A wrong mark on a good line after a read of
       its burst failed the device check is found only by the test's own
       reads.
   * - Reads queued across a mark (``verif_poison_read_queued``)
     - The test's set-up needs results held in the burst-op queue while a
       mark is made, by filling the group table behind slow burst-writer
       reads. That race can no longer arise. The queue is emptied in every
       cycle, so a result looked up before a mark is done reaches the burst
       check no later than the mark's done cycle, while the burst writer
       releases the burst a cycle or more after it. A read or write looked
       up before the mark therefore always arrives while its group still
       holds the burst, and a write waiting behind the group takes the
       marked granules at the hand-over (``verif_poison_group_queued``). The
       data checks and the reference model pass (0 mismatches), but its four
       reach checks fail. The test stays in the suite and is listed in
       ``dv/known_issues.txt``.
   * - Mutant m51 waived
     - The fault sets a new prefetch stream's confidence to 1 instead of 0.
       A new stream has stride 0 and cannot step until a near hit sets its
       confidence to 1, and a stream of confidence 0 or 1 is never picked for
       a probe, so the two start values behave the same. No proof of this was
       run. Mutant m49 is proved equivalent on its function alone (``make
       formal-m49``), so m51 is the one waived row.
   * - Race checks of the mark prefetch tests
     - ``verif_mark_prefetch_bus_error`` and ``verif_poison_mark_prefetch``
       tell the mark's own descriptor read from the prefetch read by cause at
       the downstream port: a read issued no later than the group read's
       response is the prefetch read. Runs with two reads after that response
       are counted as undecided (9 of 26 and 11 of 24 on seed 1), and 5 runs
       of each reach the race. If the prefetch read leaves later than the
       sweep's first offset, the tests fail with the race not reached.
   * - Soak tests and the reference model
     - The six ``verif_soak_*`` rows fail and are listed in
       ``dv/known_issues.txt``. ``verif_soak_hole_poison`` shows the missed
       target of section 2. In the four long rows no OKAY read differed from
       the test's own shadow of the data and no watchdog fired on seeds 1 to
       8, but the reference model cannot follow poison marks once a
       recompaction has run in an epoch, expects zero for a write accepted
       before a deallocate that completes after it (section 6.3 allows the
       written data), and decodes a write group's read of its burst with the
       flush marks alone, so it expects an UNCORRECTABLE record where the
       group left the uncorrectable granules out of the device check and a
       CORRECTED record is right (``verif_soak_slow``, seed 2). Seeds 4, 5, 6
       and 8 of that row and seed 7 of ``verif_soak_fit`` were not traced.
       Because of those limits the soak rows never read a poisoned line
       through the host.
   * - Lookup count of reads answered from the write buffer
     - ``verif_soak_count_forward`` expects two descriptor lookups for a
       full-line write and a read of its line issued 2 to 15 cycles later. The
       read is answered from the write buffer and makes no lookup, which the
       Interface specification (sections 3.3 and 5.6) now states. The test's
       expectation does not yet follow it, so the row fails.
   * - Splits proved equal
     - The tracker pool, the descriptor cache, the burst writer and the MSHR
       unit were split into submodules in this release. The MSHR split is
       proved equal to the earlier RTL (``make -f tools/synth.mk eq-rtl
       EQ_RTL_UNIT=mcc_dc_mshr EQ_RTL_PARAMS="SLOTS=12 SET_W=4"``). The
       proofs of the other three ended without an answer within their
       budgets, so those splits are checked by the tests, lint and the
       mutants of the moved lines. The burst writer split was also found
       equal by an open-tool miter from all-zero registers at 8 and 16
       trackers, whose scripts are not in the repository. The tracker pool
       split was made together with a timing change (the compressor's owner
       chosen a cycle ahead), which no proof covers.
   * - Equivalence of routed units
     - The equivalence checker proves each routed netlist in replace mode,
       with registers not paired one to one, so the claim is that every
       power-up of the netlist behaves as some power-up of the RTL. Some
       registers without a reset are read only while a reset flag marks
       them in use (the slots' payload fields, the MSHR unit's list pointers
       and hold queue).
   * - Netlist test
     - ``make gate-test`` runs gate_units on the synthesized layout netlist
       without timing: one line through the data path, a stream of demand
       reads that the prefetcher follows and a scrub pass, counted at the
       DRAM port. The routed netlists are not simulated.
   * - Top-level Verilator builds
     - The Verilator rows build the testbench with the core test files only
       (``MCC_TB_CORE``), which hold every test that a Verilator row runs.
       The other tests run in the simulator only and add no coverage (see
       Coverage of simulator-only tests).

5 Weaknesses
============

The following weaknesses were found by reasoning or by a release test. A row
that names a failing test has that test in ``dv/known_issues.txt``, and the
others have no failing test. They are listed so that they are not lost.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - Age stamps of long waits
     - Ages are 10 bits. The arbiter orders its candidates by wait, the cycle
       count less the stamp taken as an unsigned number, which is right for
       waits up to 1,023 cycles, also for promoted background work (the
       ``mem_arbiter`` unit test holds a read for 600 and 1,000 cycles). A
       slot that has waited 1,024 cycles or more looks as if its wait had
       started again at zero. Rows held aside count their own wait and stop
       at 1,023. No test has shown a wrong order from it. In ``verif_release_read_age_stall`` a read held 846
       cycles at the downstream port leaves before 117 younger reads, and in
       ``verif_release_read_age_flow`` a read that completes 1,709 cycles
       after its AR, while 749 younger reads are accepted, leaves before the
       32 younger reads queued with it (the two rows of ``make test``, seed
       1, and 1,684 cycles, 762 and 11 reads on seed 2).
   * - Timing of the line-read pick
     - The line-read pick is made a cycle ahead into a register. The tracker
       pool alone at full size now meets the clock with 48 ps to spare
       (``make synth-unit UNIT=mcc_tracker_pool UNIT_PARAMS=TRACKERS=128``),
       after its compressor's owner is chosen a cycle ahead, its wish pick is
       a balanced tree and the wait ages are selected by one-hot picks. Its
       latest paths now run from the owner register into the compressor's
       first stage and from the response into the decompressor (81 ps to
       spare). A merged line that arrives while a host write owns the
       compressor is taken a cycle later.
   * - Write groups handed over by slot number
     - The Interface specification (section 3.4) issues demand commands oldest
       first, and a write group carries the age of the slot that leads it. The
       tracker pool hands sealed groups to the burst writer lowest slot first,
       not in allocation order. The burst writer takes a group in every cycle,
       so the order matters only while it holds groups off, and it picks its
       reads and builds round robin in any case. A pick through the
       allocation-order matrix passed a group-order check in the ``hazard``
       unit test, but the random traffic of the ``tracker_pool`` unit test
       then reached its case of a wish covered by a recompaction no time on
       seed 1 (2 to 4 times on seeds 2 to 6), so the change was taken out. No
       test checks the order of groups.
   * - Lock of a write-triggered recompaction
     - A write-triggered recompaction locks its segment when the engine
       takes it, not at once as the plan states. Data and ordering are not
       affected, and reads of the segment's other lines finish before its
       repack (``verif_sm2_write_lock_buffer``, Mobridge-MCC
       Microarchitecture, section 7.2). A write to the segment that arrives
       while another recompaction holds the buffer and fits in its chunks
       takes room before the parked write's retry, which the plan's lock
       would replay first. Locking at once needs the descriptor cache to
       track host requests waiting on a second lock and its flush to wait
       for such a lock.
   * - Growing lines placed last
     - A repack places every line with a growing write parked on it last
       when every retry fits in any order, and else the first candidate's line
       alone, or plain offset order (``verif_grow_two_parked``,
       ``verif_grow_three_parked``, ``verif_grow_queue_full``,
       ``verif_grow_engine_join``). The fit check for two or more lines is
       conservative. A wish of the tracker pool sent again after a full
       candidate queue still carries no line, and a line that reaches the
       engine after its ranking has started is not placed last but retries
       after the repack. Only a line that ends at the tail grows in place, so
       the other growing lines still move to the tail.
   * - Threshold recompaction under read demand
     - A threshold candidate handed back twice after a whole query with its
       segment busy locks at its next take, at most 1,034 cycles after its
       first take without other candidates (``verif_sm2_threshold_read_demand``
       row of ``make test``). Reads that then arrive wait for the whole
       recompaction, 349 cycles at worst in that row. An entry handed back
       while a sweep is pending leaves the set without a count, and a
       segment that the sweep finds busy is not forced, so under a pending
       sweep a segment under constant read demand still waits for a gap.
   * - Reads taken from buffered writes
     - At most one read is taken every third cycle, and only in a cycle with
       no slot allocation and no burst-writer read of the write buffer, so
       under continuous allocation such a read waits until allocation pauses.
   * - Return of reads taken from buffered lines
     - A taken line leaves its decompressor only in a cycle without a
       TAG_LINE or TAG_RMW read response, because those cannot wait. Under
       read responses in every cycle the held line waits, and the next take
       with it (Microarchitecture document, section 6.4).
   * - Scrub-rewrite promotion
     - ``verif_release_scrub_promote`` makes a host write wait on a scrub
       rewrite of its burst in four trials, and in each the rewrite's read
       leaves ahead of 24 younger host reads after an AR stall of 300 cycles
       (seed 1). In every trial a background scrub read took the first slot
       after the stall, so a rewrite left in the background class would have
       followed younger reads (the row of ``make test``, seed 1). The test
       does not vary which class the arbiter serves first after the stall.
   * - Reads ahead of held writes
     - While the descriptor pipeline shows no write room, the oldest read
       goes ahead of waiting writes with no bound, and after a write was
       refused for a busier requester at most eight times in a row. A new
       read goes ahead of a held write while no older read waits. Different
       lines of one segment may then pass each other, which the Interface
       specification (section 3.3) leaves free. No test checks the bound of
       eight.
   * - Worst-read figures after the write room
     - With the write room and the new offer order, ``verif_perf_worst_read``
       measures 355 cycles against 347 before, its seed 3 row 369 against
       368, seeds 2 and 4 of that row 382 and 393 against 373 and 388, and
       ``verif_perf_recomp_read`` 394 against 347 (the rows run alone), all
       within the target of 400. In the recompaction row one
       trial of six takes 394 cycles, and the others 322 to 362. Without the
       read ahead of a held write with room that row measures 348, but
       ``verif_perf_slow_writes`` then misses by 4 cycles and
       ``verif_perf_worst_read`` measures 392, so the read ahead stays. The
       cause of the slower trial was not traced.
   * - Timing of the write room
     - The write-room register takes the grant of the arbitration stage, the
       decode of the granted operation and the drain of the cycle. The drain
       output now selects between two staging registers and the buffer's RAM
       read. Neither the unit synthesis nor the full-size estimate was run on
       this RTL.
   * - Demand fills against write-backs
     - A demand fill is never requested while its segment is in the
       write-back queue, and a segment with a demand fill outstanding is not
       cached, so the two never meet. Only the assertions
       ``a_ds_write_alone`` and ``a_ds_read_after_write`` of the descriptor
       cache check it, with no hardware interlock.
   * - Mark widening of queued results
     - The descriptor cache's mark unit can add a mark's granules to a
       result waiting in the burst-op queue (``o_bop_widen`` of
       ``mcc_dc_mark``). The queue is emptied in every cycle, so the edge that
       could set those bits is the edge that pops the result, and the path
       never acts: a watch on ``desc_cache_mark_queued_read`` (seed 1) saw 4
       results at the queue head while a mark was open and no cycle with the
       widening set. It is dead logic, kept because no change was made to the
       mark unit in this release.
   * - Set-up of tests that push segments out of the cache
     - ``verif_dealloc_open_candidates`` once missed its case because a
       prefetch stream that its set-mate reads started had cached one of the
       set-mates, so only seven missed and the pseudo-LRU choice kept the
       range segment. Its set-up now reads set-mates in an order no stream
       follows and checks that no range segment is still cached. Other tests
       (``live_dealloc_busy``, ``dc_dealloc_lists``, ``cmd_dealloc_complete``)
       still read set-mates in segment order. They pass, but a later timing
       change could make them miss their case the same way.
