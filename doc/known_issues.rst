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
same reason, so they run on every landing without failing it.

2 Failing tests and missed targets
==================================

The open items of the current design are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - Worst read under load (``verif_perf_worst_read``)
     - The target is 400 cycles. Reads wait in the descriptor pipeline and
       at the burst check behind chains of read-modify-write groups on one
       burst. The figure is 590 cycles (``make test``, seed 1) with threshold
       recompaction running, after write groups were allowed to pass reads of
       other bursts (1,611 cycles before). Recompaction commands now take the
       demand class at the age of a waiting demand request, and the figure has
       not been measured again since.
   * - Timing at 533 MHz, full size (``make synth``)
     - The synthesis estimate misses the clock by 559 ps on the tracker
       pool's age comparison. The tracker pool has since moved to an
       allocation-order matrix that meets timing on its own, but the full
       design has not been synthesized again.
   * - Layout (``make pnr``)
     - The layout build is 515,279 cells. Six units route cleanly with no
       negative slack at either corner and are proved equal to their RTL.
       The tracker pool (70,249 cells), downstream arbiter (92,277) and
       descriptor cache (228,920) exceed the 40,000-cell limit for a unit
       layout and were not laid out. No whole-design layout, equivalence
       proof or netlist functional test has been run.

3 Features not complete
=======================

The following parts of the specification are implemented only in part.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - Recompaction priority
     - Recompaction commands are always background traffic. The promotion
       to the demand class at a waiting request's age (design review finding
       11) needs a port from the descriptor cache to the space manager.
   * - Write-triggered recompaction
     - The repack does not place the triggering write's line. The write stays
       parked and is placed by its retry after the recompaction.
   * - Threshold recompaction candidates
     - A candidate whose segment still has a request in flight is dropped,
       not retried.
   * - Poison mask in the descriptor
     - Reads of lines marked poisoned return SLVERR and their codewords are
       left out of the device check, but only recompaction sets the mark. A
       neighbour poisoned by the burst writer is still found by its poison
       syndrome, so a later single-device error on that codeword can be
       miscorrected (second review case 3).
   * - Deallocate completion
     - The deallocate command reports completion when its chunk releases have
       reached the free stack. A segment whose descriptor missed in the cache
       releases its chunks after the fill, which can be after completion.
   * - Descriptor cache under MSHR exhaustion
     - A request enters the pipeline only with two free MSHRs, two free
       write-back slots and a victim way, so hits to other segments also wait
       while misses fill every MSHR.

4 Verification limits
=====================

The following checks are weaker than the plan asks for.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - Bounded proofs
     - The chunk-conservation proof is bounded at depth 20 and the row-hammer
       bound at depth 20 (``make formal``). Unbounded engines did not finish
       in ten minutes.
   * - Random start state
     - Only the random tests run from a random start state, on seeds 1 and 2
       in both builds: in Verilator with random register values and in the
       simulator with a random two-state start of mcc_top, RAM words
       included. The other tests start four-state in the simulator and from
       random values on seed 1 in Verilator.
   * - Mutant m29
     - Waived. The tracker pool fills the DRAM address of its error records,
       which the specification leaves zero, so no test written from the
       specification can tell the mutant apart.
   * - Coverage of simulator-only tests
     - The Verilator runs of ``make test`` are the coverage runs, and CI
       checks their merged figure and cover bins (``make coverage-report``).
       Tests that run only in the simulator add no coverage.
   * - Tracker-pool error records
     - They carry the DRAM address, which the specification leaves zero.
