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

Each target below was attempted twice and is listed with its best figure, the
make target that measured it and what limits it.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - Worst read under load (``verif_perf_worst_read``)
     - The target is 400 cycles. The best figure is 590 cycles, and the
       current design gives 751 cycles (``make test``, seed 1). A bind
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
       More burst-writer contexts, or the read of the next group issued
       while a context waits for its B, are the next step.
   * - Read meeting a recompaction (``verif_perf_recomp_read``)
     - The target is 400 cycles. A read issued as its segment's recompaction
       makes its first burst read takes 431 cycles (``make test``). The
       recompaction's commands take the demand class at the read's age, but
       24 bursts are still rewritten after the read arrives, and commands
       registered before the read keep the background class.
   * - Timing at 533 MHz, full size (``make synth``)
     - The synthesis estimate misses the clock by 1,014 ps (849,441 cells) on
       the descriptor cache's flush way selection from its dirty flops. The
       burst writer's merge output (-729 ps before) and the space manager's
       responses (-723 ps before) are now registered, and no path of the burst
       writer, the compressor or the space manager is among the latest. The
       best figure is a miss of 251 ps, on an earlier state of the RTL, on the
       prefetcher's 29-bit step subtraction.
       The register file's read path and the host AR, AW and W ready paths
       now meet the clock.
   * - Layout (``make pnr``)
     - The layout build is 540,382 cells with 116,180 registers. Five units
       are laid out from one configuration and constraint file, with every
       net routed, no router DRC violation, no negative setup or hold slack
       at either corner, and an equivalence proof of the routed netlist:
       mcc_regfile, mcc_scrubber, mcc_desc_prefetch, mcc_host_port and
       mcc_space_mgr. mcc_burst_writer (33,684 cells) was not run. The
       descriptor cache (248,128 cells), the downstream arbiter (93,080) and
       the tracker pool (70,604) exceed the 40,000-cell limit of a unit
       layout and were not split, so they were not laid out. The layout build
       misses the clock by 555 ps in the synthesis estimate, on the
       descriptor cache's lookup stage.

3 Open defects
==============

The defects below were found by review or by reasoning and have no test yet,
or are confirmed by a test that is listed in ``dv/known_issues.txt``. Findings
18 to 27 are those of the third review in the Design Review document.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - Read and rewrite of one burst outstanding together
     - A read granted at the burst check while a write group owns its burst
       can be issued downstream before the group's write and return after
       it. In every run of ``verif_poison_read_unmarked`` the read and the
       group's write to the same burst are outstanding together, which the
       Interface specification (section 2.5) allows only for scrub reads.
       The read's own line is the same before and after the rewrite, and its
       ignore mask covers the rest of the burst, so its outcome is right,
       but a controller that relies on the rule is not protected. No test
       checks the rule.
   * - Retry of a write that starts a recompaction
     - The write that starts the repack is now placed ahead of the writes
       that merged into its lock. A growing write of the lock that then finds
       no room is not parked (OCCUPANCY.PARKED reads 0), and its segment is
       repacked about every 140 cycles until a chunk is freed, where the
       Interface specification (section 4.4) has it stay parked without a
       further repack (``verif_live_recomp_retry``).
   * - Write candidate dropped on a full candidate queue
     - The descriptor cache drops the recompaction candidate of a parked
       write when its four-entry candidate queue is full, and the write waits
       for the unpark of a queued recompaction. When every queued segment has
       no holes, none of them unparks, so the dropped write's segment is never
       recompacted and the write stays parked until a chunk is freed, although
       its repack would make room. Nine parked writes on full segments ahead
       of it are enough (``verif_sm_dropped_candidate``). Retrying the parked
       writes at the end of every recompaction after a drop was tried and not
       kept. The writes of the full segments then take the queue again at
       each retry, so the dropped write is still starved, and the test's
       progress check saw no host response or DRAM transfer for 1,044
       cycles. A parked write whose segment is known to have no holes must
       not queue a candidate again until its segment gets holes.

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
     - The model takes the poison mask from the last flushed descriptor and
       allows SLVERR on a read whose window holds an uncorrectable read of
       its burst. A wrong mark on a good line is therefore found by the image
       check, and a wrong SLVERR beside a rewrite only by the test's own
       read checks, which the poison-mark tests make.
   * - Equivalence of routed units
     - The equivalence checker proves each routed netlist in replace mode,
       with registers not paired one to one, so the claim is that every
       power-up of the netlist behaves as some power-up of the RTL.
   * - Netlist test
     - ``make gate-test`` writes and reads back lines through every unit of
       the synthesized layout netlist, but gives the prefetcher and the
       scrubber no work.
