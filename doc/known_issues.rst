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
       makes its first burst read takes 456 cycles (``make test``). The
       recompaction's commands take the demand class at the read's age, but
       24 bursts are still rewritten after the read arrives, and commands
       registered before the read keep the background class.
   * - Timing at 533 MHz, full size (``make synth``)
     - The synthesis estimate misses the clock by 729 ps (870,095 cells) on
       the burst writer's merge output pointer into the compressor's first
       stage (-729 ps) and on the codec's response valid into the space
       manager's stack block registers (-723 ps). Both cross a unit boundary
       without a register. The best figure is a miss of 251 ps, on an
       earlier state of the RTL, on the prefetcher's 29-bit step subtraction.
       The register file's read path and the host AR, AW and W ready paths
       now meet the clock.
   * - Layout (``make pnr``)
     - The layout build is 429,158 cells with 83,766 registers, laid out as
       28 units from one configuration and constraint file, as the
       Microarchitecture document, section 9, lists them. 22 of them have
       every net routed, no router DRC violation, no negative setup or hold
       slack at either corner and an equivalence proof of the routed netlist.
       The glue of the descriptor cache, its logic outside its eight
       sub-units, is 78,795 cells with 13,189 registers, above the
       40,000-cell limit of a unit layout, so it is not laid out. Most of it
       is the 512-bit descriptor path of the compare stage and the
       512-entry valid, dirty, lock, own, write-back, bad and prefetch flops
       with their reads by set. The placement sub-unit (mcc_dc_place) misses
       the clock at the slow corner by 72.8 ps, from i_req to o_changed. It
       is combinational and sits in the compare stage between the way select
       and the state update. In the synthesis estimate the select alone
       reaches the placement unit about 1,700 ps after the clock, so the
       stage needs a register.
       The router leaves violations at the pin edges of the 128x64
       register files: 7,362 in mcc_addr_map (35 macros of the row-hammer
       tables, 822 of them shorts, so extraction refuses the layout and there
       are no slack figures) and 307 in mcc_ma_resp (4 macros of the
       response side data), most of them on M4 at the pin edges. A halo of
       6 um beside the pin edges left more violations (8,055 and 775) and was
       dropped. The next step is to place these macros by a script, with
       their pins on the routing grid and facing standard cells. No other
       unit has this macro. Two proofs have no result. The proof of
       mcc_dc_mshr had no answer when stopped after 6 minutes, and a second
       run in which the reference's unknown values may take any value had
       none after 15 minutes. The reference carries unknown values because
       the RTL indexes next_r and tail_r with values that can pass the end of
       those arrays. The proof of the tracker pool's
       glue ended inconclusive after 6 minutes, finding no relation between
       the registers of the two sides without a named reset.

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
   * - Poison mark on a rewritten line (findings 18 and 19)
     - The burst writer's mark is applied by granule overlap. A full write
       of the poisoned neighbour, or of another line placed into its
       granules, that passes the descriptor pipeline while the group holds
       the burst is marked too, so good data reads SLVERR until the line is
       written again.
   * - Mark erased by a prefetch fill (finding 21)
     - A mark that finds no copy of the descriptor writes its own marked
       copy back. A prefetch fill issued just before can install the unmarked
       copy afterwards, whose write-back removes the mark.
   * - Ignore mask of a read granted beside a rewrite (finding 22)
     - A read looked up before a mark can meet the neighbour's poisoned
       codewords outside its ignore mask. With a second device fault below
       the correction limit the burst is then reported uncorrectable, and
       the read returns SLVERR for what is a single-device fault.
   * - Several marks on one fill (finding 20)
     - Marks that find a fill under way are applied when it is installed, and
       the descriptor cache holds one such mark per fill.
   * - List entries under a deallocate (finding 23)
     - The descriptor cache's list has one entry per slot and two spares. A
       deallocate of uncached segments issues one missing operation per
       cycle on one reserved slot, so with the host slots waiting too an
       operation can find no entry.
   * - Retry of a write that starts a recompaction
     - The write is retried after the repack. Writes that merged into the
       recompaction's lock replay first and can take the room it made, and
       the write then starts another recompaction, so it can wait for as long
       as other lines of its segment keep growing.
   * - Parked write on a segment without holes (finding 24)
     - A recompaction that finds no holes unparks nothing, so a later update
       that frees granules of that segment does not retry the parked write
       until a chunk is pushed.
   * - Candidate set held by busy segments (finding 25)
     - The overflow sweep starts only when the 16-entry candidate set is
       empty, so candidates whose segments stay busy can hold it off.
   * - Error log order (findings 26 and 27)
     - A device-failure record waits behind the response records of its own
       source, and a pop in the cycle that a full log takes a record is not
       specified.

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
   * - Poisoned decode at the top level
     - No top-level test reads a poisoned codeword back from DRAM while a
       fault is injected elsewhere in its burst, so the test plan's cover
       point for a poisoned decode is excluded from the top-level coverage
       check and covered only by the codec's unit tests.
   * - Victim-update directed test
     - ``verif_protocol_desc_victim_update`` reaches its case (B's miss takes
       A's way beside an update of A) in none of its runs and has no check
       that it does, so it passes without testing the case.
   * - Stale-hit directed test
     - ``verif_protocol_desc_stale_hit`` was shown to fail on a copy of the
       RTL whose victim way keeps its valid flag for the whole fill. The
       narrower fault of the pipeline model (the compare stage trusting the
       lookup's hit for one cycle) was not applied.
   * - Equivalence of routed units
     - The equivalence checker proves each routed netlist in replace mode,
       with registers not paired one to one, so the claim is that every
       power-up of the netlist behaves as some power-up of the RTL.
   * - Array size limit in synthesis
     - Synthesis admits flop arrays up to 8,192 bits, although the wrapper
       rule is 4,096 bits. The descriptor write buffer, which needed the
       higher limit, now sits behind a RAM wrapper.
   * - Index ranges in the descriptor cache's lists
     - The list structures have TRACKERS + 6 entries, not a power of two,
       and the elaboration check warns that reads indexed by a list pointer
       can pass the end of the array.
   * - Netlist test
     - ``make gate-test`` writes and reads back lines through every unit of
       the synthesized layout netlist, but gives the prefetcher and the
       scrubber no work.
