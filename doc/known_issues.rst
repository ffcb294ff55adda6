.. ============================================================================
.. known_issues.rst : open defects, missed targets and missing features
.. ============================================================================

============================
Mobridge-MCC Known Issues
============================

1 Status
========

The block runs every unit at the top level, and the tests listed in
``dv/suites`` pass except those named below. Each entry gives the reason and,
for a target, the best figure and the make target that measured it. Tests
that fail are kept in the suite and listed in ``dv/known_issues.txt`` with the
same reason, so they run on every landing without failing it. The block is
not a release while section 3 holds an open defect or section 2 lists a
layout that fails or was not run on the current RTL.

2 Missed targets
================

Each target below was attempted at least twice and is listed with its best
figure, the make target that measured it and what limits it.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - Reads beside slowed writes (``verif_perf_slow_writes``)
     - The target is 10 cycles above the DRAM model's read latency for reads
       of cached segments while 96 write slots wait 500 cycles for their
       write responses. The worst read takes 208 cycles above the read
       latency (the ``verif_perf_slow_writes`` row of ``make test``, seed 1).
       Before this change the host port held a write line refused at the
       write cap ahead of the reads, and the worst read took 237 cycles. Of
       the 32 measured reads 31 now take 10 to 13 cycles above the read
       latency, and one waits 197 cycles in the tracker pool before the
       descriptor pipeline takes it. The tracker pool offers the pipeline a
       write there, which the pipeline refuses for operation room, replays
       and fills, and the read waits behind it for 138 refused cycles (the
       read-wait monitor of ``dv/perf/mcc_tp_waits.sv`` run on this test).
       In the next nine worst reads the monitor counts 1 to 3 cycles before
       the pipeline and 2 to 4 from the burst check to the downstream AR,
       and 2 in the pipeline, 1 at the burst check, 2 in the decompressor
       and 1 to the release.
   * - Read-modify-writes in flight (``verif_perf_write_rate``)
     - The target is the write cap of 96 less the slots in the front of the
       pipeline at the fullest cycle (92 in the last run). The peak is 90
       read-modify-writes in flight, and random full-line writes into
       compressed bursts run at 0.240 lines per cycle with DRAM at 80 cycles
       (``make test``). The burst writer held at most 8 before it lost its
       contexts, and 59 while the host port had 64 write response entries.
   * - Timing at 533 MHz, full size (``make synth``)
     - The full-size synthesis estimate of the merged RTL (1,016,434 cells)
       misses the clock by 213 ps, against 1,018 ps before this release. Its
       latest paths run in the prefetcher, from the demand segment register
       into the stream table's stride and confidence (-213 to -134 ps), and
       in the arbiter from the W queue to o_mem_wuser (-14 and -3 ps). The
       arbiter's W outputs now come from a register, and its synthesis alone
       at full size (``make synth-unit UNIT=mcc_mem_arbiter``) has no path
       to o_mem_wuser among its latest. ``make synth`` has not been run
       since. The
       README lists the ten latest. The best figure is a miss of 170 ps, on
       the RTL before the merge of the burst check, the reads of buffered
       lines and the write response entries, whose latest paths ran in the
       descriptor cache's compare stage into the entry state. In this
       release the compare stage stopped scanning the segment's lines, its
       masks, hole count and candidacy moved a stage later, the free stack
       offers two chunks from registers so that the pop is registered, the
       ID pool takes its IDs from a free list and the MSHR unit's lookup is
       an OR of the matching entries. Synthesized alone at full size
       (``make synth-unit UNIT=mcc_desc_cache``), the descriptor cache went
       from -790 ps to -741 ps with the split compare stage and to -144 ps
       with the registered pop. On the RTL before the fill began to answer
       the read at the head of its list it misses by 134 ps, and with that
       change by 181 ps, its latest path then running from the fill queue's
       read pointer to the enable of a data RAM macro. The fill now also
       selects the head of its MSHR list, which loads the fill's MSHR index.
       At the layout size (``make synth-unit`` with DESC_ENTRIES=512,
       TRACKERS=32 and PREFETCH_EN=1) the estimate meets the clock with
       21 ps to spare, against 36 ps before. The prefetcher's
       stream update, a 29-bit step subtraction and compare over 16 streams
       in one cycle, needs a register stage next.
   * - Layout (``make pnr``)
     - Each of the nine units of mcc_top is laid out whole from one
       configuration and constraint file (Microarchitecture document,
       section 9). On the RTL at the start of this release, eight units were
       clean in the unit steps of ``make pnr``: every net routed, no DRC
       violation, no negative setup or hold slack at either corner, and the
       routed netlist proved equal to its RTL. The descriptor cache (139,676
       cells, 92 RAM macros) was routed with no DRC violation and proved
       equal, but missed the clock at the slow corner by 212.8 ps (225.0 ps
       on a denser second layout), from the read pointer of the MSHR unit's
       hold queue into the read address of the write buffer's RAM. That path
       is registered in the current RTL. ``make pnr`` has not been run on the
       merged RTL of this release, whose descriptor cache, tracker pool,
       burst writer, space manager, arbiter and host port have changed.

3 Open defects
==============

No defect found by review, by reasoning or by a test is open. Findings 12
to 16 of the review of the redesign are fixed in the design, each with the
test that its row in the Design Review document names. The defects found in
this release by the release tests and the downstream port check (descriptor
prefetches outside the descriptor table, a deallocate past CAPACITY,
background slots beyond one in eight while demand waited, host reads offered
by slot number) are fixed, each with the test that found it:
``verif_pf_table_bounds``, ``verif_scrub_release_walk`` with the port check,
``mem_arbiter`` and ``verif_release_read_age_order``.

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
       reads. The burst check now takes a result in every cycle and holds
       groups under their first slot, so no result waits in the queue and
       the race cannot be set up. The data checks and the reference model
       pass (0 mismatches), but its four reach checks fail. The test stays
       in the suite and is listed in ``dv/known_issues.txt``.
   * - Mutant m49 waived
     - The fault widens the select that ends the granule mask function of
       the burst check by two bits. The result keeps only its low GRANULES
       bits, so the fault changes nothing and no test can kill it. The
       runner's equivalence proof covers the whole burst check and gave no
       answer within its 300 s limit (``make mutants``), so the row is
       waived with that reason. A proof of the function alone is the next
       step.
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
     - The top-level Verilator model takes tens of minutes to build on a
       loaded machine, so the changes of this release were checked in
       Verilator at the top level only by the CI run of ``make test``.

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
     - The line-read pick is made a cycle ahead into a register, and no path
       of the pick is among the latest of the tracker pool synthesized alone
       at full size (``make synth-unit UNIT=mcc_tracker_pool
       UNIT_PARAMS=TRACKERS=128``). The unit still misses the 533 MHz clock by
       146 ps, against 192 ps before the register and 16 ps before the sixth
       port of the allocation-order matrix. Its latest paths now run from the
       request into the compressor, from the response into the decompressor
       and from the slot phases into the parked-write age register, whose RTL
       did not change. Why they grew with the sixth port is not known.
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
     - A repack places at most one growing line last. A candidate sent again
       after a full candidate queue carries no line and is repacked in plain
       offset order, and several parked growing writes of one segment may
       need more than one repack.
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
