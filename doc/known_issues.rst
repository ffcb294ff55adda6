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
layout that was not run.

2 Missed targets
================

Each target below was attempted at least twice and is listed with its best
figure, the make target that measured it and what limits it.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - Worst read under load (``verif_perf_worst_read``)
     - The target is 400 cycles. The best figure is 590 cycles, and the
       current design gives 731 cycles (``make test``, seed 1). A bind
       monitor of the read waits (``dv/perf/mcc_tp_waits.sv``, plusarg
       ``+tp_waits``) shows that the wait at the burst check averages 0.2
       cycles. Reads wait 171 cycles on average before the descriptor
       pipeline takes them, because the pipeline refuses every lookup, hits
       included, while its burst-op queue is full. The queue fills because
       every write group of the tracker pool waits for the burst writer, whose
       eight contexts each hold one group for a read-modify-write round trip
       of about two DRAM latencies. The two attempts were write groups that
       pass reads of other bursts (1,611 to 590 cycles) and reads granted at
       arrival at the burst check with a 16-entry group table (592 cycles).
       A third attempt, 16 and 32 burst-writer contexts, gave 694 and 873
       cycles on seed 1 and 719 cycles with 16 contexts on seed 2, so more
       contexts alone do not bring the figure down and were not kept. The
       read of the next group issued while a context waits for its B is the
       next step.
   * - Read waiting on a recompaction that holds the buffer (``verif_perf_recomp_read_buffer``)
     - The target is 400 cycles. A read of a line whose growing write parked
       while another segment's recompaction held the buffer takes 810 cycles
       (``make test``, seed 1). The design before this work took 1,519
       cycles. The repack that follows the read responses alone gave 1,148,
       and the promotion of the running recompaction for a slot behind a
       parked write, with the commands already queued, gave 810. In the worst
       trial the read waits 245 cycles for the rest of the running
       recompaction, 311 for the recompaction of its own segment, 137 for
       the write, placed after the unlock and written before the read passes
       it in the line check, and 113 for its own access. The limit is the
       chain of DRAM round trips and the write responses. Each recompaction
       waits 121 and 164 cycles for its B responses against a write latency
       of 80, because a B leaves the arbiter only in a cycle without decoded
       read data, which under the 96 background reads fills 78% of the
       cycles. Even with the B responses at 80 cycles, the read waits for
       the writes of the running recompaction, the reads and writes of its
       own segment's, the write and its own access. These are five DRAM
       round trips, which alone take the 400 cycles.
   * - Reads beside slowed writes (``verif_perf_slow_writes``)
     - The target is the idle hit budget of 10 cycles above the DRAM model's
       read latency, for reads of cached segments while write responses take
       500 cycles. The current design gives 2,349 cycles (``make test``). The
       reads wait behind write groups that hold the burst writer's eight
       contexts, and fewer than 96 write lines stay open. This is the case
       that the redesign's burst writer, which keeps no state across a DRAM
       round trip, is meant to close.
   * - Read-modify-writes in flight (``verif_perf_write_rate``)
     - The peak must reach the write cap of 96 less the slots in the front
       (Test Plan, section 4), 84 in the last run. The current design keeps
       at most 8 in flight, one per burst-writer context, and writes 0.046
       lines per cycle (``make test``).
     - The target is 400 cycles. The current design gives 585 cycles on
       seed 1 and 716 cycles on seed 2 (the ``make test`` row run on each
       seed), the best figure so far. The burst writer no longer holds a
       group across a DRAM round trip and takes a group in every cycle, so
       write groups no longer fill the burst-op queue. A bind monitor of the
       read waits (``dv/perf/mcc_tp_waits.sv``, plusarg ``+tp_waits``) now
       counts no lookup refused for a full burst-op queue on either seed.
       Reads still wait 128 cycles on average (seed 1) before the descriptor
       pipeline takes them, and on seed 2 one read waited 627 cycles there.
       Of the cycles in which the pipeline refused a lookup, 2,508 were
       taken by fills and 3,032 by replays or flush (seed 1), so the
       descriptor pipeline's fills and replays are the limit now. The burst
       writer's monitor (``dv/perf/mcc_bw_inflight.sv``, plusarg
       ``+bw_inflight``) counts 52 and 61 read-modify-writes in the whole
       run on seeds 1 and 2, at most 4 and 10 of them in flight, with up to
       64 groups held. Earlier
       attempts were write groups that pass reads of other bursts (1,611 to
       590 cycles), reads granted at arrival at the burst check with a
       16-entry group table (592 cycles), and 16 and 32 burst-writer
       contexts (694 and 873 cycles on seed 1), which were not kept.
       next step. Run alone with the registered MSHR choices and the ID
       free list, the row gives 675 cycles on seed 1, where the RTL before
       those changes gives 677 cycles in the same run.
     - The target is 400 cycles. The burst check now takes a result in every
       cycle and the descriptor pipeline has no room check for its results,
       and the worst read is 585, 728, 752 and 730 cycles on seeds 1 to 4
       (the ``verif_perf_worst_read`` row of ``make test``, run with
       ``--seed``). The row runs the read-wait monitor
       (``dv/perf/mcc_tp_waits.sv``) over the 6,000 measured reads. Reads
       wait 0.2 cycles on average at the burst check (at most 3), 0.4 in
       the arbiter and about 137 before the descriptor pipeline. The worst
       ten reads of every seed but a few wait 300 to 650 cycles in the line
       check, behind older writes of the same line, which leave it only once
       the burst writer has written their burst. On seed 2 the 1,034 writes
       of the measured phase take 163 cycles on average from allocation to
       their last result and 152 from it to done, and the worst five take
       250 to 270 and then 430 to 460 cycles. Their 370 groups wait 13.6
       cycles on average at the burst check (at most 258), 19.8 from the
       grant to the handoff (at most 164, with the eight burst-writer
       contexts busy) and 112.6 in the burst writer (at most 319). The
       others wait up to 560
       cycles for their return, behind an older read of the same ID. The
       downstream read channel carries 0.23 beats per cycle and at most 32
       MSHRs are busy. The attempts before this one were write groups that
       pass reads of other bursts (1,611 to 590 cycles), reads granted at
       arrival with a 16-entry group table (592 cycles) and 16 and 32
       burst-writer contexts (694 and 873 cycles on seed 1). The burst
       writer that holds no state across a DRAM round trip is the next step.
   * - Read meeting a recompaction (``verif_perf_recomp_read``)
     - The target is 400 cycles. A read issued as its segment's recompaction
       makes its first burst read takes 431 cycles (``make test``). The
       recompaction's commands take the demand class at the read's age, but
       24 bursts are still rewritten after the read arrives, and commands
       registered before the read keep the background class.
       Since the MSHR unit chooses its replay a cycle ahead, the row run
       alone gives 473 cycles on seed 1 and 480 on seed 2, where the RTL
       before that change gives 422 and 433. The ID free list alone gives
       422 on seed 1, and the later fill request and free entry list leave
       473 unchanged, so the replay that starts a cycle later is the likely
       cause. How one cycle grows to about 50 has not been traced.
   * - Timing at 533 MHz, full size (``make synth``)
     - The synthesis estimate misses the clock by 369 ps (887,002 cells),
       on the paths given at the end of this entry. Before the changes
       described there, it missed by 1,018 ps (868,981 cells).
       The latest paths ran in the arbiter's ID pool, from its next-valid
       register into its next-ID register (-1,018 ps), and in the descriptor
     - The synthesis estimate misses the clock by 170 ps (934,710 cells,
       168,886 registers), measured by ``make synth`` on today's RTL with
       the free stack's registered pop. All four latest paths start at the
       descriptor cache's compare-stage request register and end in the
       entry state's write-buffer bits (-170 ps), the forwarded descriptor
       (-164 ps) and the write buffer RAM's write enable (-163 ps). Next come
       the arbiter's W queue entries to o_mem_wuser (-75 to -70 ps). With
       ideal wires the worst slack is -3,284 ps, and the ten worst ends are
       the arbiter's AR and AW queue entries and the row-hammer table's
       first-stage bank register, all from the table's second-stage bank
       register (-3,284 to -3,199 ps). The run before, described below,
       missed by 1,018 ps (868,981 cells). Its latest paths ran in the
       arbiter's ID pool, from its next-valid register into its next-ID
       register (-1,018 ps), and in the descriptor
       cache, from the MSHR unit's held read into the write buffer RAM's read
       address (-985 ps) and from its fill queue's read pointer into the
       error record queue (-981 ps). The previous run, before the recompaction
       wishes and the queued-mark rules, missed by 941 ps. Synthesized
       alone on an earlier state of the RTL, the descriptor cache missed by
       839 ps, from its stage B request through the placement to o_stk_pop,
       while the arbiter (+26 ps), the
       burst writer (+39 ps), the tracker pool (+9 ps) and the register file
       (+281 ps) meet the clock on their own. The burst writer's merge output
       and the space manager's responses, the two misses of the previous
       figure (-729 and -723 ps), are now registered. The best figure before
       the current one was a miss of 251 ps, on an earlier state of the RTL, on the prefetcher's
       29-bit step subtraction. The descriptor cache's compare stage, which
       selects the way, forwards, places and updates the entry state in one
       cycle, needs a pipeline stage of its own.
       The three paths of the 1,018 ps run are gone from the RTL. The ID
       pool takes its next ID from a free list, the MSHR unit keeps the head
       of its held misses in registers, and the error record of a bad fill
       is formed a cycle after the fill from a registered segment. The MSHR
       unit also chooses its replay and its fill request a cycle ahead and
       offers a free entry from a free list. With these changes the
       estimate of ``make synth`` (two threads, 887,002 cells) misses the
       clock by 369 ps. Its latest paths run from the response path's
       decoder into the tracker pool's decompressor (-369 ps), from the
       descriptor cache's stage B request into the free stack depth and the
       mark's granule registers (-367 and -364 ps) and from the arbiter's W
       queue to o_mem_wuser (-306 ps). The units synthesized alone at full size
       offers a free entry from a free list. The units synthesized alone at full size
       (``make synth TOP=unit FULL_PARAMS=``, two threads) give the slack
       estimates after layout in the following table.

       .. list-table::
          :header-rows: 1

          * - Unit
            - Before
            - After
            - Latest path after
          * - mcc_ma_idpool
            - +521 ps
            - +539 ps
            - i_alloc to the free-list count
          * - mcc_mem_arbiter
            - +26 ps
            - +5 ps
            - a held request to o_req_ready
          * - mcc_dc_mshr
            - -121 ps
            - +5 ps
            - i_replay_done_id to o_release_set

       The MSHR figure is that of the RTL in which an untaken replay offer
       stays chosen. Without that hold it was +32 ps, and the whole-block
       figure above was taken without it. Before layout, the synthesis
       timing of the MSHR unit alone still misses by 101 ps (503 ps
       before), from i_append_id into the list links, and that of the arbiter by 2,333 ps (2,914 ps before), from the
       row-hammer table into the AR and AW queues. The ID pool has 9,393
       cells against 2,011, since its free list is 256 IDs of 8 bits in flops.
       The descriptor cache's placement no longer scans the 32 lines of the
       segment, and its masks, hole count and recompaction candidacy are
       computed a stage later. Synthesized alone
       (``make synth-unit UNIT=mcc_desc_cache``), the descriptor cache missed
       by 790 ps before that split and by 741 ps after it, both on the path
       from the compare stage's request register through the placement to
       o_stk_pop. The free stack now offers two registered chunks and the pop
       leaves a register a cycle after the take, and the same target then
       missed by 132 ps, on the hole count to o_hole_valid. With the hole
       report and the error record's table base registered it misses by
       144 ps, on the compare stage's request register through the placement
       to the entry state's dirty bits (-144 ps) and on the MSHR unit's free
       count through the lookup grant to o_bg_ready (-139 ps). Both need a
       change of the stage, not of the placement alone (Microarchitecture
       document, section 9.4). The space manager alone
       (``make synth-unit UNIT=mcc_space_mgr``) meets the clock by 29 ps.
   * - Layout (``make pnr``)
     - The layout build is 436,279 cells with 85,380 registers, laid out as
       30 units from one configuration and constraint file, as the
       Microarchitecture document, section 9, lists them. A unit is clean
       when every net is routed, the router leaves no DRC violation, no
       setup or hold slack is negative at either corner and the routed
       netlist is proved equal to its RTL. 22 units were clean in the last
       full run of ``make pnr``, on an earlier state of the RTL. The
       descriptor cache's entry state flops (mcc_dc_state) and its way match
       and descriptor select (mcc_dc_select) have since been cut from its
       glue, and both are clean (their unit targets of ``make pnr``).
       The other units' cell counts have changed with the RTL since that
       run, and they have not been laid out again.
       The glue of the descriptor cache, now 32,939 cells, is routed with no
       DRC violation and meets setup, but misses hold by 12.1 ps at the slow
       corner and 26.7 ps at the fast corner (unit target of ``make pnr``),
       and its routed netlist is proved equal to its RTL. Its clock tree
       reaches its registers about 510 ps after the clock port, and the
       minimum input delay of a port is 40 ps, so about 13,000 ends need
       hold buffers. With the common settings the
       hold repairs stopped at their limits (-168.4 and -103.9 ps). A spread
       placement and a larger allowance left the figures above with 52,763
       hold buffers. Port budgets that follow the clock tree latency of the
       neighbouring units are the next step.
       Before its placement lost its scans of the segment's lines, the
       placement sub-unit (mcc_dc_place) missed the clock at the slow
       corner by 335.0 ps, from i_req to o_rc_write, on about 55 levels of
       logic (unit target of ``make pnr``, on a smaller and denser die). With
       the common settings it missed by 465.1 ps, where the netlist of the
       earlier run missed by 72.8 ps. It is combinational and sits in the
       compare stage between the way select and the state update. Timed
       across the routed glue, select, placement and state units
       (``make stage-timing``), the descriptor reached it 1,932 ps after the
       clock at its launching register, and the stage missed by 3,325 ps.
       Neither target has been run on the placement without scans.
       The router left violations at the pin edges of the 128x64 register
       files, 7,362 in mcc_addr_map and 307 in mcc_ma_resp with the flow's own
       macro placement. The macro abstract has its M4 supply straps 24 nm
       behind its signal pins, where M4 wider than 24 nm needs 72 nm of space,
       so a via on a pin is never clean. These macros are now placed by a
       script (Microarchitecture document, section 9.3), and mcc_addr_map
       passes in its own steps of ``make pnr``, with every net routed, no DRC
       violation, 58.9 ps of setup and 33.2 ps of hold slack at WC and an
       equal proof. mcc_ma_resp passes its own steps in the same way, with
       no DRC violation, 338.3 ps of setup and 65.6 ps of hold slack at WC
       and an equal proof. Two earlier forms of the script, with the columns
       back to back and then with a track just outside each pin, left 614
       and 334 violations in mcc_ma_resp.
       The MSHR unit (mcc_dc_mshr) now writes and reads every array through a
       decode of its id or slot, so no index can pass the end of an array.
       Laid out again alone from that RTL, it has 24,407 cells and 4,098
       registers, and its routed netlist is proved equal to the RTL in 39
       seconds. Before the change, the proof had no answer after 6 minutes,
       nor after 15 with the reference's unknown values free. The new layout
       misses the clock at the slow corner by 36.5 ps (the earlier layout had
       9.2 ps to spare), from i_look_seg to o_look_locked. The path
       compared the segment with all 38 entries and picked the state of the
       matching entry through a priority chain. The lookup now takes an OR
       of the matching entries, since at most one matches
       (a_one_mshr_per_segment), and the replay choice is registered. The
       unit has not been laid out again since.
       The proof of the tracker pool's glue has no result. Run as for the
       other units, it ended inconclusive after 6 minutes, finding no relation
       between the registers without a named reset. The glue was laid out
       again (25,720 cells, 3,749 registers) and meets the clock at both
       corners. Four runs of its proof with the reset named (i_rst_n low for
       one cycle) ended without an answer, the first on the synthesized glue
       and the others on the routed glue. With the registers that no reset
       sets taken as fixed at power-up, 1,614 registers found no partner
       before the 15-minute budget ran out. With those registers chosen after
       the reset, 493 found none in 25 minutes. With the stages of a synthesis
       of the tracker pool alone added as hints, 381 found none and 44 outputs
       stayed undecided in 25 minutes, and 373 found none in a last run of 44
       minutes. No run reached a difference. Most registers without a partner
       are bits that synthesis made constant (221 and 228 in the last two
       runs), among them upper bits of the slots' op_r, which no reset sets.
       The stages of the layout synthesis cannot serve as hints, because they
       hold the whole of mcc_top.
     - The layout build (436,100 cells, 85,457 flip-flops) is laid out as the
       nine units of mcc_top, each whole, one at a time, from one
       configuration and constraint file (Microarchitecture document, section
       9). A unit is clean when every net is routed, the router leaves no DRC
       violation, no setup or hold slack is negative at either corner and the
       routed netlist is proved equal to its RTL. Eight units are clean in
       the unit steps of ``make pnr``. The descriptor cache (139,676 cells, 92
       RAM macros) is routed with no DRC violation, meets hold at both corners
       and setup at the fast corner, and its routed netlist is proved equal
       to its RTL in 1,052 s. It misses the clock at the slow corner by
       212.8 ps, with the common settings. A second layout on a smaller die
       (core utilization 50%, placement density 0.70) missed by 225.0 ps. The
       limiting path runs from the read pointer of the MSHR unit's hold queue
       (u_mshr.hold_rd_r) through the held entry's id and segment into the
       read address of the write buffer's data RAM (u_wbuf), about 58 cells
       and 2,010 ps of logic. The full-size synthesis estimate names the same
       path. A register on that path in the RTL is the next step. Port
       delays now count from the clock's arrival at a register of each unit,
       so no unit needs more than 957 hold buffers, where the descriptor
       cache's glue alone needed 52,763 with fixed port delays in an earlier
       layout. ``make pnr``
       was not run as one command. Its steps were run unit by unit, with the
       RAM map check, ``make gate-reset`` and ``make gate-test``, which pass.

3 Open defects
==============

Findings 18 to 30 of the third review in the Design Review document are
fixed, each with the test that its row names. The defects below are open.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - Growth in place against the placement rule
     - The reference model checks every placement stored at a flush against
       the placement rule of the redesign, in which a growing line moves to
       the tail unless it ends at the tail. The current descriptor pipeline
       still grows a line in place when the following granules of its burst
       are free, so the check fails in ``verif_cmd_flush``,
       ``verif_corner_flush_traffic``, ``verif_live_cmd_flush_dealloc``,
       ``verif_live_cmd_flush_twice``, ``verif_mark_moved``,
       ``verif_poison_mark_grow`` and ``verif_scrub_release_walk``. Every
       mismatch in these runs is such a placement. ``verif_mark_moved`` and
       ``verif_poison_mark_grow`` also check growth in place themselves,
       since their race needs a line that grows over a moved neighbour's
       granules, so their own checks will fail once the rule is in the
       design, and their cases must then be built again.

``verif_poison_read_queued`` fails and is listed in ``dv/known_issues.txt``.
Its set-up fills the group table so that a write, a read M and a write K
wait in the burst-op queue until a mark is done. The burst check now takes a
result in every cycle and keeps no group table, so the blocking write finds
room, M and K reach the burst check before the mark, and four of the test's
checks that its set-up and race were reached fail. Its checks of the outcome pass: M is
issued with granules 2 to 7 in its ignore mask and reads OKAY, K's write
answers OKAY, and M, K and L read their data while N is marked. The case of a
group that waits at the burst check while the mark is made is
``verif_poison_group_queued``, which passes. The test's race needs a new
set-up, for the result register alone.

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
     - The model follows each line's mark from the downstream writes and
       host responses that set and clear it, but accepts either answer where
       it cannot place the mark: a poisoned write before the first flush or
       into a chunk taken after the last flush, a segment with a growing
       write since the last flush, a read racing a mark, and any run with
       RECOMP_EN set, so the random tests gain nothing from it. A wrong mark
       on a good line after a read of its burst failed the device check is
       found only by the test's own reads. Before the fix of finding 22 the
       earlier form of the model reported no mismatch in
       ``verif_poison_read_queued`` and ``verif_poison_group_queued``, whose
       own reads failed.
     - The model decides a line's mark at a poisoned write from the line's
       place at that cycle, which it takes from the flush after the write
       when the segment's placements between the flushes follow the rule
       (Test Plan, section 1.3). It still accepts either answer in these
       cases: a line whose own write is in flight at the mark, because the
       mark may come before or after the write's placement; a line that a
       later write before the next flush grows or zeroes, because its place
       at the mark is then stored nowhere; a segment that a recompaction may
       repack between the flushes, because the repack may come before or
       after the mark, which holds with RECOMP_EN set once the holes that the
       writes can leave reach RECOMP_THRESHOLD, and in tests whose chunk
       range the writes could use up; a poisoned write after the last flush
       of an epoch; and a segment left out of the placement check or failing
       it. The earlier rule then applies: the line is placed as at the last
       flush, and a line written since that flush or in a segment that may
       have been repacked leaves its mark open until the next clear. The
       random tests inject no device faults and flush only at their end, so
       they still check no mark. A wrong mark on a good line after a read of
       its burst failed the device check is found only by the test's own
       reads.
   * - Reads queued across a mark (``verif_poison_read_queued``)
     - The test's set-up holds seven write groups in the burst writer on slow
       reads, so that 17 further groups fill the group table and a write
       waits at the head of the burst-op queue while M and K are looked up.
       The burst writer now takes a group in every cycle and holds none
       across a DRAM round trip, so the table does not fill, the blocking
       write finds a free entry and M and K are looked up after the mark.
       The test's data checks and the reference model pass (0 mismatches),
       but its four reach checks fail, so the race of a read queued across
       a mark is not exercised at the top level. A set-up that holds the
       table's groups at the burst check, for example behind held reads of
       their bursts, is needed. The test stays in the suite and is listed
       in ``dv/known_issues.txt``.
   * - Mutant m49 waived
     - The fault widens the select that ends the granule mask function of
       the burst check by two bits. The mask is twice as wide as the
       result, and the result keeps only its low GRANULES bits, so the
       fault changes nothing and no test can kill it. The runner's
       equivalence proof covers the whole burst check, and eqy gave no
       answer within its 300 s limit (``make mutants``), so the row is
       waived with that reason. As a check made by hand outside the runner,
       Yosys wrote the same netlist of 11,268 cells for the burst check and
       for its mutant after read_slang, prep, flatten and opt with the names
       enumerated. A proof of the function alone in the runner is the next
       step.
   * - Equivalence of routed units
     - The equivalence checker proves each routed netlist in replace mode,
       with registers not paired one to one, so the claim is that every
       power-up of the netlist behaves as some power-up of the RTL.
   * - Netlist test
     - ``make gate-test`` runs gate_units on the synthesized layout netlist
       without timing: one line through the data path, a stream of demand
       reads that the prefetcher follows (3 of the 4 descriptors ahead of it
       are filled) and a scrub pass of 4,000 cycles (88 scrub reads, among
       them the written line's burst), counted at the DRAM port. The routed
       netlists are not simulated.
