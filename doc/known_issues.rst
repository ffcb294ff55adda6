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
   * - Read meeting a recompaction (``verif_perf_recomp_read``)
     - The target is 400 cycles. A read issued as its segment's recompaction
       makes its first burst read takes 431 cycles (``make test``). The
       recompaction's commands take the demand class at the read's age, but
       24 bursts are still rewritten after the read arrives, and commands
       registered before the read keep the background class.
   * - Timing at 533 MHz, full size (``make synth``)
     - The synthesis estimate misses the clock by 1,018 ps (868,981 cells).
       The latest paths run in the arbiter's ID pool, from its next-valid
       register into its next-ID register (-1,018 ps), and in the descriptor
       cache, from the MSHR unit's held read into the write buffer RAM's read
       address (-985 ps) and from its fill queue's read pointer into the
       error record queue (-981 ps). The previous run, before the recompaction
       wishes and the queued-mark rules, missed by 941 ps. Synthesized
       alone, the descriptor cache misses by 839 ps, from its stage B request
       through the placement to o_stk_pop, while the arbiter (+26 ps), the
       burst writer (+39 ps), the tracker pool (+9 ps) and the register file
       (+281 ps) meet the clock on their own. The burst writer's merge output
       and the space manager's responses, the two misses of the previous
       figure (-729 and -723 ps), are now registered. The best figure is a
       miss of 251 ps, on an earlier state of the RTL, on the prefetcher's
       29-bit step subtraction. The descriptor cache's compare stage, which
       selects the way, forwards, places and updates the entry state in one
       cycle, needs a pipeline stage of its own.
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
       The placement sub-unit (mcc_dc_place) misses the clock at the slow
       corner by 335.0 ps, from i_req to o_rc_write, on about 55 levels of
       logic (unit target of ``make pnr``, on a smaller and denser die). With
       the common settings it misses by 465.1 ps, where the netlist of the
       earlier run missed by 72.8 ps. It is combinational and sits in the
       compare stage between the way select and the state update. Timed
       across the routed glue, select, placement and state units
       (``make stage-timing``), the descriptor reaches it 1,932 ps after the
       clock at its launching register, and the stage misses by 3,325 ps, so
       the stage needs a register.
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
       compares the segment with all 38 entries and picks the state of the
       matching entry through a priority chain, which the change left as it
       was. At most one entry matches (a_one_mshr_per_segment), so an OR of
       the matching entries can replace the chain. In the synthesis estimate
       of the unit alone that gains 13 ps, and the replay choice, also a
       priority chain, then becomes the latest path.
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

3 Open defects
==============

No defect found by review, by reasoning or by a test is open. Findings 18
to 30 of the third review in the Design Review document are fixed, each with
the test that its row names.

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
   * - Mutant m31 waived
     - The fault starts a busy descriptor list of the MSHR unit afresh when
       an append to it meets, in the same cycle, the replay of the last
       element of another segment's list. Since the scrub rewrite rules of
       findings 28 and 29 changed the timing of ``verif_review_desc_scrub``,
       no test reaches that cycle, so the mutant survives (``make mutants``)
       and is waived with that reason in its row. Eight other tests were
       tried against it. A directed case in the descriptor cache's testbench
       is the next step.
   * - Equivalence of routed units
     - The equivalence checker proves each routed netlist in replace mode,
       with registers not paired one to one, so the claim is that every
       power-up of the netlist behaves as some power-up of the RTL.
   * - Netlist test
     - ``make gate-test`` writes and reads back lines through every unit of
       the synthesized layout netlist, but gives the prefetcher and the
       scrubber no work.
