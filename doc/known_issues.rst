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
     - ``make gate-test`` runs gate_units on the synthesized layout netlist
       without timing: one line through the data path, a stream of demand
       reads that the prefetcher follows (3 of the 4 descriptors ahead of it
       are filled) and a scrub pass of 4,000 cycles (88 scrub reads, among
       them the written line's burst), counted at the DRAM port. The routed
       netlists are not simulated.
