.. ============================================================================
.. known_issues.rst : open defects, missed targets and missing features
.. ============================================================================

============================
Mobridge-MCC Known Issues
============================

1 Status
========

This is release 1.0 with the fixes of the review of its open faults (Design
Review document, section 5) and of the faults found after them: a growing
write whose repack only lowers the tail, requests in flight when INIT is
written, a single-device fault beside the hole of a line that was
uncorrectable and never marked, and the worst read when descriptor misses
evict dirty descriptors. The block runs every unit at the top level, and the
tests listed in ``dv/suites`` pass except those named in
``dv/known_issues.txt``, each with its reason, which run on every landing
without failing it. No defect is open (section 3). The unit port budgets of
the layout add up on every wire between units, and with them the downstream
arbiter misses the clock in its layout (section 2). The second DDR5 channel
is not built (section 6). Sections 4 and 5 list where the checks are weaker
than the plan and the weaknesses found by reasoning.

2 Missed targets
================

The target below is listed with its best figure, the make target that
measured it and what limits it. It was attempted at least twice. A missed
target does not block the release.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - Timing at 533 MHz, full size (``make synth``)
     - The full-size synthesis estimate of this RTL misses the clock by
       115 ps (``make synth``, 1,109,814 cells, log
       ``synth_full_release_fixes.txt`` of the tools folder), on the path
       from a set-index bit of the descriptor cache's compare stage into its
       result register. The best figure is a miss of 56 ps, after the mark
       unit's retiming alone; the release RTL missed by 109 ps. The mark unit now keeps the first granule and size of each
       queued write and the entry taken last, and forms the granule masks
       and the segment compare from these registers at the compare stage,
       which took it out of the latest paths. That change is not cycle-equal,
       and its proof against the earlier mark unit ended without an answer
       after 1,531 s (``make -f tools/synth.mk eq-rtl
       EQ_RTL_UNIT=mcc_dc_mark EQ_RTL_PARAMS=BOPQ=4 EQ_RTL_RESET=i_rst_n``),
       so it rests on the tests and on the assertion a_queued_as_granted,
       which compares the late answer with the one of the grant cycle in
       every run. The deallocate count was already registered a cycle ahead
       and is now chosen from two differences formed side by side. The
       compressor forms the differences of both of its inputs before its
       select, which took its first stage (70 ps short in one run) out of
       the latest paths. The result queue of the descriptor pipeline is now
       one register, the tail's chunk of a placement is formed apart from
       the line's case, the compare stage chooses the way's descriptor
       one-hot and the bad-descriptor record's address sum has a cycle of
       its own. The latest paths of every run after the mark unit's
       retiming start at a set-index bit of the compare stage's request and
       run through the entry state's row read, the way select and the
       placement into the result register, the forwarded descriptor and the
       write buffer's segment registers, 56, 75, 126 and 89 ps short in four
       runs of the changes above (logs ``synth_full_mark_retimed.txt``,
       ``synth_full_result_register.txt``, ``synth_full_compressor_place.txt``
       and ``synth_full_timing_last.txt`` of the tools folder). The estimate
       of these paths moves by some 70 ps between runs of nearly the same
       RTL, so one run does not rank two such changes. The next step is to
       read the entry state's row of the compare stage's set a cycle ahead,
       with its pending updates bypassed, which takes about 800 ps of the
       path. Synthesized alone at full size, the descriptor cache missed by
       67 ps on the release RTL and by 25 ps after the mark unit's retiming,
       and it meets the clock with 12 ps to spare after all the changes
       above (``make synth-unit UNIT=mcc_desc_cache``), which the full build
       does not reach on the same paths. The layout build met the clock in every unit on the release
       RTL (``make pnr``), which was not run on these changes.

3 Open defects
==============

No defect is open. Findings 12 to 20 of the reviews are fixed in the design,
each with the test that its row in the Design Review document names. Earlier
defects are fixed, each with the test that found it or shows the fix, as the
following table lists.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Defect
     - Fix and test
   * - Offered stamp that followed the cycle count
     - A stack transfer or init write of the space manager that waited 768
       cycles at a full arbiter entry changed its age while offered, because
       its stored stamp follows the counter from then on (``a_ds_stable``,
       ``a_req_stable``). A deallocate or recompaction lock offered to the
       descriptor cache failed ``a_bg_stable`` in the same way. Each port of the space manager now
       keeps the stamp of the offer's first cycle until the offer is taken,
       which the arbiter counts from that cycle. Tests: ``verif_soak_overflow``
       (seed 1) and the ``space_mgr`` unit case, which holds a refill at the
       port for 1,100 cycles. The held stamp of a recompaction command that
       waited unoffered behind a stack transfer, and of a deallocate or
       recompaction lock held at the descriptor cache through a flush, still
       wrapped (``a_ds_age_range`` in ``verif_scrubrc_recomp`` and
       ``verif_review_rmw_loop``, ``a_bg_age_range`` in
       ``verif_live_cmd_flush_dealloc``). The space manager now keeps the
       stamp of a waiting recompaction command, and the descriptor cache keeps
       the stamp of every request that waits at its arbitration stage.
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
       (Test Plan, section 1.3). Where that place is not known, because the
       line's own write is in flight at the mark, a later write grows or
       zeroes it, or a recompaction may have repacked the segment, the mark
       is left open, and so is the mark of a line that the flush after the
       write places in the poisoned granules. The flush after an open mark
       decides it when the line was clear before it and no host write of it
       ran since other than refused partial writes. An open mark stays open,
       and a read of the line may answer SLVERR, when the stored mark is set
       after two or more poisoned writes of the line's possible places, when
       a host write of the line came between, and after the last flush of an
       epoch. Each flush also checks every quiet line's mark against its
       stored codewords. A line that two recompactions move between two
       flushes gets no open mark for a poisoned write of its middle place,
       so only that flush check covers it. The random tests inject no device
       faults and flush only at their end, so they still check no mark.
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
     - The four long soak rows, ``verif_soak_count_forward`` and
       ``verif_soak_hole_poison`` pass on seeds 1 to 8 (``make soak``, Test
       Plan, section 2.14), and no soak row is listed in
       ``dv/known_issues.txt``. The quiet points of the soak rows allow one
       lookup less for each read that returned zeros and whose AR came two
       cycles or more before the B of a zero write to its line, because such
       a read may enter before or after the write (Interface specification,
       section 3.3) and before or after the write's B is queued (section
       5.6), so there the count is exact only without such a pair. The
       specification bounds neither how long a read waits after its AR to
       enter nor how long a queued B waits at the host port, so
       ``verif_soak_count_forward`` accepts one or two lookups for a read
       that returned a zero write's data with its AR two cycles or more
       before the B (Test Plan, section 2.14). On seed 1 the design's
       boundary lies 4 to 5 cycles before the B, inside that range. The
       records that
       the model could not match on ``verif_soak_slow`` seeds 1, 2 and 4
       came from the model (a record of a read taken while its drain ran, and
       a write group's read decoded without the group's mask), and seeds 5, 6
       and 8 of that row and seed 7 of ``verif_soak_fit`` showed no such
       record on this RTL. The log gives a deallocate's CTRL write only by
       its response, so the model takes a host write whose AW comes by that
       response as accepted before the deallocate, and one whose B comes
       between the command's start and that response may read as written.
       The model takes the DEALLOC record, noted just
       before the register write of the command, as the start of a
       deallocate, so for a read accepted in the few cycles between the
       record and the register write it accepts zero, which section 6.3 of
       the Interface specification does not allow. The test's own shadow
       check takes the register write's handshakes as the boundary, but it
       checks no read that ends after the deallocate has completed. A partial
       write of a line whose mark the model holds open, with no other write or
       mark event of the line while it is in flight, is still required to
       answer OKAY unless its burst's decode allows an error, so a design that
       refuses it for a set mark would be reported. A recompaction started by
       a write is accepted after the next flush only, and one that the design
       ran after two flushes would be reported as a placement mismatch.
   * - Write group reads and hole masks in the reference model
     - The downstream log does not say which read belongs to a write group,
       so the model accepts for any read of a storage burst the record of
       the read decoded with a group's ignore mask. It takes the granules the
       group checks as those of live, unmarked lines that the next write of
       the burst stores unchanged, so a line rewritten with its own data
       counts as checked. The hole mask of a read is taken from the layouts
       stored at the flushes around it, and every such mask is accepted.
       The device counts behind DEV_FAILED are replayed with the fewest
       holes of those layouts and without group masks, and a replay that
       differs from the design shows as a DEV_FAILED record at another cycle.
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
   * - Stale holes beside at most one live codeword, or no live error
     - A hole left by a line that was uncorrectable but never marked, after a
       two-device fault that no read-modify-write saw, is consistent with no
       device (a stale hole). The live codewords decide which holes leave the
       device check (Interface specification, section 4.9), so a single-device
       fault beside stale holes is corrected when at least two live codewords
       lie outside the ignore mask and the fault leaves an error in one of
       them. Two cases still fail the check: (a) a burst with at most one live
       codeword outside the ignore mask keeps every hole in the check, so a
       stale hole fails a single-device fault that reaches the live codeword;
       (b) a fault that leaves every live codeword clean fails the check when
       its error makes a stale hole consistent with another device than the
       other holes with errors name. The live granules then read SLVERR until
       the device is marked failed or a write group rewrites the burst. The
       codec vectors of group 17 hold both cases.
   * - Read-modify-writes in flight on seed 2
     - ``verif_perf_write_rate`` meets its figure of 96 on seeds 1, 3 and 4
       and reaches 95 on seed 2, which the row does not run. On that seed the
       last of the first 96 writes reaches the burst check 9 cycles before
       the first write's B, and its group is sealed in the next cycle because
       no write can follow it. Four sealed groups then wait for the burst
       writer, which takes one a cycle, and the group's burst read is issued
       10 cycles after the seal instead of the usual 7, 2 cycles after that
       B. The writes reach the burst check about one in two cycles, because
       each takes a lookup and a drain of the descriptor data RAM, which
       leaves no margin at the fullest cycle.
   * - Two-device detection in sparse bursts
     - A hole codeword with errors is consistent with two devices, so a
       two-device fault on a burst with few live granules is reported
       uncorrectable a little less often than on a full burst.
       ``chipkill_two_device_holes`` measures the codec on 100,000 faults in
       each of three classes of sparse bursts in the mix of the Test Plan
       (section 3): with one live granule, 99,115 and 99,150 reported
       uncorrectable beside clean and poisoned holes and 5 and 3 returned
       wrong as good, and with random hole masks 76,860 and 32. The other
       faults leave the live granules' data right. Counted as faults whose
       wrong data is not returned as good, as the two-device test without
       holes counts them, no class falls below 99 %. Counted as faults
       reported uncorrectable, the class with random hole masks is at
       76.9 %: with at least two live codewords, the holes that miss the
       device that the live codewords name leave the check, and the live
       granules are corrected right.
   * - Age stamps of long waits
     - The downstream port keeps the order of the commands that wait at it
       for any wait (Interface specification, section 3.4), and ages kept
       upstream follow the counter after 768 cycles. Three places keep a
       stamp unchanged while it waits upstream: the write groups in the burst
       writer (held in a RAM and a FIFO, where a stamp cannot follow the
       counter), the group header of the tracker pool's group dispatch and
       the mark unit's read. A command of these that waits 1,024 cycles or
       more before its unit offers it ranks as if its wait had started again,
       against commands of other units only. Commands that waited 768 cycles
       or more before the port rank among themselves by their arrival at the
       port and not by their ages. No test has shown a wrong order from
       either. The ``mem_arbiter`` unit test holds commands at the port for
       up to 3,100 cycles; the top-level tests of the same cases are not yet
       written. Requests that wait at the descriptor cache's arbitration
       stage, or unoffered behind the space manager's downstream port, have
       their stamps kept there, so none of them wraps
       (Mobridge-MCC Microarchitecture, sections 4.1 and 8).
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
   * - Order of write groups
     - Sealed groups that hold their burst go to the burst writer oldest first
       through the allocation-order matrix (Microarchitecture document,
       section 6.3). The scrub rewrite takes its place when its group forms,
       not at the age that its read was stamped with, so it can go after host
       groups allocated between the two. Groups that become candidates in the
       cycle in which a pick is registered go after it, also when older, as
       for line reads. The eighth matrix port adds a select of TRACKERS
       candidates to the tracker pool, and its synthesis alone at full size
       was not run again after it. The ``tracker_pool`` unit test, whose case
       of a wish covered by a recompaction an earlier matrix pick of groups
       missed on seed 1, reaches that case on seed 1 with this pick.
   * - Pauses of the downstream read data
     - A read of a buffered or parked line whose held line has waited 8
       cycles lowers o_mem_rready for up to 5 cycles, which costs the
       downstream port that much read bandwidth under read responses in every
       cycle. A write response that has waited 4 cycles behind read data
       lowers it for up to 4 cycles in the same way. The bounds of 12 and 7
       cycles rest on the decoder's latency of one or three cycles. A decoder
       with another latency needs longer pauses.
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
   * - Scrub-rewrite promotion
     - ``verif_release_scrub_promote`` makes a host write wait on a scrub
       rewrite of its burst in four trials, and in each the rewrite's read
       leaves ahead of 24 younger host reads after an AR stall of 300 cycles
       (seed 1). In every trial a background scrub read took the first slot
       after the stall. ``verif_scrub_promote_demand`` covers the other case:
       no scrub read is offered after the stall and an older demand read
       leaves first, and in all four trials the rewrite's read still leaves
       before every younger host read (seeds 1 and 2). The ports do not show
       the class in which the rewrite's read was issued, only its place.
   * - Group order at the burst writer
     - The group check bound to the burst writer sees its ports only. It
       checks that no group is taken while another open group holds its
       burst, but not that groups go oldest first among those holding their
       burst, because the ports do not show when a group was sealed or
       granted nor the groups that still wait. ``verif_group_handover``
       checks the order in its two directed cases only.
   * - Bound of reads of buffered and parked lines
     - ``verif_lend_parked`` and ``verif_lend_buffered`` see the allocation
       and the return of a read at the tracker pool's ports. The cycle in
       which the write's line was compressed is taken as four cycles after
       the write's allocation (three compressor stages and a cycle owned by
       the merge), and n as the reads of such lines open at the read's
       allocation, which is never below the specification's n. A read
       counts as served from the write when it is allocated before the
       write's write-done, which matches the specification's buffered line.
       Both rows pass on seeds 1 to 4, and on those seeds the keep of a
       completed write (Microarchitecture, section 6.4) is what serves the
       reads allocated while their write completes.
   * - Order of reads held past 768 cycles
     - ``verif_age_hold_ar`` and ``verif_age_hold_nrr`` assert only that
       the request held 3,000 cycles leaves ahead of every younger one, and
       print how many other reads left out of the order of acceptance,
       because commands that reach the downstream port after waiting 768
       cycles upstream may go in the order of their units.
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
       within the target of 400. Without the read ahead of a held write
       with room the recompaction row measured 348, but
       ``verif_perf_slow_writes`` then missed by 4 cycles and
       ``verif_perf_worst_read`` measured 392, so the read ahead stays. The
       slowest recompaction trial traced since, 428 cycles on seed 1, waited
       112 cycles for a write response held behind read data. Such a
       response now pauses the read data (Microarchitecture, section 8), and
       the recompaction row measures 328 to 332 cycles on seeds 1 to 4.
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
   * - Set-up of tests that push segments out of the cache
     - ``verif_dealloc_open_candidates`` once missed its case because a
       prefetch stream that its set-mate reads started had cached one of the
       set-mates, so only seven missed and the pseudo-LRU choice kept the
       range segment. Its set-up now reads set-mates in an order no stream
       follows and checks that no range segment is still cached. Other tests
       (``live_dealloc_busy``, ``dc_dealloc_lists``, ``cmd_dealloc_complete``)
       still read set-mates in segment order. They pass, but a later timing
       change could make them miss their case the same way.
   * - Poisoned codewords of a marked line
     - When a neighbour of a rewritten burst is uncorrectable in only some of
       its granules, the burst writer writes those granules poisoned and keeps
       the clean ones, and the mark sets the line's poison bit because its
       granules meet the poisoned ones (Microarchitecture, section 4.3). The
       reference model expects every codeword of a marked line to be stored
       poisoned and reports such a line at the next flush as marked but
       stored poisoned and clean. A marked line answers SLVERR without a DRAM
       access, so no host sees the clean granule. A 2-granule line with an
       error in its first granule only showed it. ``verif_hole_poison_rate``
       puts errors in both granules of its 2-granule line, so it does not
       depend on which reading is right.

6 Missing features
==================

The features of the requirements' later work are not built, apart from the
first unit of the second DDR5 channel, as the following table lists.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Feature
     - State
   * - Second DDR5 channel with segment interleaving
     - The channel switch (Microarchitecture document, section 8.1) is
       built and passes its own unit test (``channel_switch`` and
       ``channel_switch_vlt``) in the one- and two-channel builds, but it
       is not in ``mcc_top`` and is not in the RTL file list, so lint, the
       elaboration check, the mutants and the layout do not see it. The
       CHANNELS parameter, the per-channel arbiters, stacks, registers and
       ports, the requesters' picks by channel ready, the per-channel issue
       queues of the descriptor cache and the space manager, the second DDR5
       model of the testbench and the reference model's channel map are not
       built. The Interface specification describes the one-channel block.
   * - Tenant quotas, deep compression, hot-descriptor placement, row sparing
     - Not started.
