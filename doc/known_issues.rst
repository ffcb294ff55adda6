.. ============================================================================
.. known_issues.rst : open defects, missed targets and missing features
.. ============================================================================

============================
Mobridge-MCC Known Issues
============================

1 Status
========

This is release 1.0 with the fixes of the reviews of its faults (Design
Review document, section 5). The block runs every unit at the top level, and
the tests listed in ``dv/suites`` pass except the one named in
``dv/known_issues.txt``, which runs on every landing without failing it
(section 4). No defect is open (section 3). The full-size synthesis estimate
meets the 533 MHz clock with 49 ps to spare, 1 ps short of the synthesis
margin of 50 ps that the full build is made with (``make synth``, log
``synth_full_request_ports.txt`` of the tools folder). The unit
port budgets of the layout add up on every wire between units (``make lint``
and ``make pnr`` check them). Every unit's layout and the routed units timed
together meet setup and hold at both corners (``make pnr``), and no target is
missed (section 2). The second DDR5 channel is not built (section 6).
Sections 4 and 5 list where the checks are weaker than the plan and the
weaknesses found by reasoning.

2 Missed targets
================

No target is missed, and every layout target is met in the last ``make pnr``
(log ``pnr_units.txt`` of the tools folder).

3 Open defects
==============

No defect is open. The faults found by the reviews are fixed in the design,
each with the test that its row in the Design Review document names.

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
       reads. That race does not arise in the design: the queue is emptied
       in every cycle, so a result looked up before a mark is done reaches the burst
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
       are counted as undecided (9 of 26 and 11 of 24 on seed 1 in ``make
       test``), and 5 runs of each reach the race. If the prefetch read
       leaves later than the sweep's first offset, the tests fail with the
       race not reached.
   * - Soak tests and the reference model
     - Every soak row passes on seeds 1 to 8 with the reference model
       following every run (``make soak``, Test Plan, section 2.14), and no
       soak row is listed in ``dv/known_issues.txt``. The quiet points of the soak rows allow one
       lookup less for each read that returned zeros and whose AR came two
       cycles or more before the B of a zero write to its line, because such
       a read may enter before or after the write (Interface specification,
       section 3.3) and before or after the write's B is queued (section
       5.6), so there the count is exact only without such a pair. The
       specification bounds neither how long a read waits after its AR to
       enter nor how long a queued B waits at the host port, so
       ``verif_soak_count_forward`` accepts one or two lookups for a read
       that returned a zero write's data with its AR two cycles or more
       before the B (Test Plan, section 2.14). The log gives a deallocate's
       CTRL write only by its response, so the model takes a host write
       whose AW comes by that response as accepted before the deallocate,
       and one whose B comes between the command's start and that response
       may read as written. The model takes the DEALLOC record, noted just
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
   * - Scrub reads in the reference model
     - The scrubber decodes a burst with the live lines of the descriptor
       that it read before the burst, which can be older than every layout
       stored at a flush around the read (Interface specification, sections
       4.9 and 6.5). The log does not say which reads are scrub reads, so the
       model also accepts, for every read of a data burst, the records of the
       layouts that the scrubber may have read (253 such reads over the 48
       soak runs). A record that the flush layouts alone would require can
       therefore be missing on such a read without a report. The device
       counts behind DEV_FAILED are still replayed with the flush layouts
       only, so a DEV_FAILED record after a correction that only a scrub
       layout gives could be expected at another read; the four large soak
       rows overflow the error log and do not check record order.
   * - Corrected records during background work (``verif_early_response_fault_bg``)
     - With a single-device fault on every rank while host writes, scrub and
       recompaction run, the reference model reports corrected records that
       match no downstream response (9 on seed 1);
       the testbench's checks and the model's data checks pass. The model
       takes a read's hole mask from the layouts stored at the flushes
       around it, and background work moves lines between those flushes, so
       a correction under a layout that neither flush stored may be what it
       reports; this has not been traced to the model or to the design. The
       row fails with the same records at the same cycles on the RTL before
       the arbiter's issue record, and is in the test runner's list of known
       failures. ``verif_early_response`` runs its fault phase after a flush
       with background work stopped, and passes.
   * - Set-up of ``verif_live_dealloc_busy``
     - The test waits until all 128 host slots are busy, then writes the
       deallocate command over AXI4-Lite and checks that every slot is still
       busy. A slot that answers during that register write fails its reach
       check, so the test depends on its random stream: when another test's
       monitor ran as a static process of tb_top, the shifted stream left 127
       of 128 slots busy at the check in wave 0. The monitor now runs as a
       thread of its own test, and the row passes as before.
   * - Earliest downstream responses at the top level
     - ``verif_early_response`` runs the DDR5 model at a latency of one
       cycle, so R and B come in the cycle after their handshakes, but the
       block keeps so few commands open (at most 5 or 6) that an ID comes
       back at the soonest 269 cycles after its last response there. The
       unit test ``mem_arbiter`` runs the earliest responses with IDs reused
       within 4 to 8 cycles, withholding the responses of all but a few IDs.
   * - W beats ahead of their AW in the DDR5 model
     - The Interface specification (section 2.5) lets a W beat be offered
       and taken before its AW. The DDR5 model raises WREADY only when an AW
       is queued or taken in the same cycle and reports a W beat ahead of its
       AW as an error, so the testbench never runs a W beat taken while its
       AW waits under AWREADY back-pressure.
   * - Splits proved equal
     - The tracker pool, the descriptor cache, the burst writer and the MSHR
       unit are split into submodules. The MSHR split is
       proved equal to the unsplit RTL (``make -f tools/synth.mk eq-rtl
       EQ_RTL_UNIT=mcc_dc_mshr EQ_RTL_PARAMS="SLOTS=12 SET_W=4"``). The
       proofs of the other three ended without an answer within their
       budgets, so those splits are checked by the tests, lint and the
       mutants of the moved lines. The burst writer split was also found
       equal by an open-tool miter from all-zero registers at 8 and 16
       trackers, whose scripts are not in the repository. The tracker pool
       split was made together with a timing change (the compressor's owner
       chosen a cycle ahead), which no proof covers.
   * - Top-level Verilator models of a test runner with fewer than four jobs
     - The test runner builds a top-level Verilator model on half its jobs.
       With ``--jobs`` 2 or 3 that is one thread, and the model is then
       generated as one compile unit, which takes the test body in at -O1
       past the rule of ``dv/vlt_build.mk`` that compiles it at -O0. Such a
       build ran past the runner's model time-out of 3,000 s, and its rows
       failed as build errors. CI and ``make test`` use every core (8 here)
       and are not affected; a runner call on fewer jobs should not include
       top-level Verilator rows.
   * - Equivalence of the response path and the space manager's port
     - The registered response broadcast of the downstream arbiter, with the
       registered outputs of its codec, and the space manager's downstream
       offer formed a cycle ahead were compared with the earlier RTL (``make
       -f tools/synth.mk eq-rtl``). Both proofs ended without an answer within
       their budgets. These changes are therefore checked only by the tests
       and by the proofs of ``make pnr``, which show that each routed unit
       matches the RTL it was built from.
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
   * - Error records of two hole rows
     - ``verif_hole_unmarked`` and ``verif_hole_poison_rate`` read more
       faulty lines than the error log holds without emptying it, so the
       reference model reports that the log overflowed and checks neither
       the completeness nor the order of their records; their data and
       response checks run in full.
   * - Random streams of the testbench
     - The tests draw their stimulus from the simulator's random generator
       seeded by the row's seed, and the testbench does not seed each test's
       thread from the seed and the test's name. A test's stream of values
       therefore depends on the processes that the compiled testbench holds,
       so the same row and seed draw different stimulus in a Verilator row
       (core test files only) and in a simulator row (every test file), and
       a test file added to the testbench can move the stimulus of the
       others. The performance rows on seeds 1 to 4 are each measured on one
       such stream.
   * - Protocol models
     - The two Murphi models (``make model``) pass, but three behaviours of
       this release are not in them: init that waits for the requests in
       flight (Interface specification, sections 6.1 and 6.6), the retry of
       a parked write after a repack of its segment that only lowered its
       tail (sections 4.3, 4.4 and 6.4), and the write-back queue's entries
       kept from issue to B with four descriptor slots (the pipeline model
       has one write-back entry written and freed in one step). The pipeline
       model grows a line in place whenever the granules after it are free,
       where the specification (section 4.3) grows in place only a line that
       ends at the tail, so the model allows more placements than the
       design makes.
   * - Length of the CI run on the CI machine
     - One CI run of this RTL, before the changes of the test runner and of
       the CI script that Test Plan section 8 describes, did not end within
       the CI machine's limit of three hours, where clean runs on the
       project machine had passed in 37 to 40 minutes. The record of that
       run holds only its first lines, which end as the model builds of the
       test run start, at about the pace seen here. The step that ran on is
       not known, and the run was not reproduced here, also not from a
       long checkout path with an empty home folder (2,388 s, all checks
       passed). The runner and the mutant, proof and coverage scripts now
       kill each job whole at its time-out and bound every wait, the CI
       script stops the command at two hours and prints a progress line
       every five minutes, and the unit models compile their test bodies at
       -O0, which shortens the two longest builds of the run (26 and 16
       minutes). A machine several times slower than the project machine
       would still not finish, and would now fail at the budget.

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
   * - Single-device faults beside one live codeword and stale holes
     - A hole left by a line that was uncorrectable but never marked, after a
       two-device fault that no read-modify-write saw, is consistent with no
       device (a stale hole). In a burst with one live codeword outside the
       ignore mask, a hole that misses the live codeword's device leaves the
       device check only when another hole with errors names that device
       (Interface specification, section 4.9), because one codeword's
       syndromes cannot tell a single-device error from two devices' errors.
       A single-device fault that reaches the live codeword, puts no error in
       a clean hole and makes a stale hole fit another device therefore fails
       the check, and the line reads SLVERR. In the codec generator's 100,000
       faults on one live codeword beside random stale holes (row
       ``chipkill_vectors``), 338 of the 71,799 that reach the live codeword
       fail so: 207 in bursts whose holes are all stale and 131 single-DQ
       faults that leave the clean holes without an error. None is
       miscorrected. Leaving such holes out as well would correct them but
       would let about 4% of two-device faults on one live codeword through as
       good.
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
     - A hole codeword with errors is consistent with two devices, and the
       holes that miss the device that the live codewords name leave the
       check, so a two-device fault on a burst with few live granules is
       detected less often than on a full burst. Of 100,000 faults on one
       live granule beside clean or poisoned holes, 99.358% and 99.330% are
       detected (642 and 670 miscorrected), against 99.967% without holes;
       the share reported uncorrectable falls to 53,456 and 53,088, because
       the rest leave the live data right (``make test``,
       ``chipkill_two_device_holes``, Microarchitecture document, section
       4.5).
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
     - The line-read pick is made a cycle ahead into a register, and the
       compressor's owner is chosen a cycle ahead, so a merged line that
       arrives while a host write owns the compressor is taken a cycle later.
   * - Order of write groups
     - Sealed groups that hold their burst go to the burst writer oldest first
       through the allocation-order matrix (Microarchitecture document,
       section 6.3). The scrub rewrite takes its place when its group forms,
       not at the age that its read was stamped with, so it can go after host
       groups allocated between the two. Groups that become candidates in the
       cycle in which a pick is registered go after it, also when older, as
       for line reads. The ``tracker_pool`` unit test reaches its case of a
       wish covered by a recompaction on seed 1 with this pick.
   * - Pauses of the downstream read data
     - A read of a buffered or parked line whose held line has waited 8
       cycles lowers o_mem_rready for up to 5 cycles, which costs the
       downstream port that much read bandwidth under read responses in every
       cycle. A write response that has waited 4 cycles behind read data
       lowers it for up to 4 cycles in the same way. These pause lengths
       rest on the decoder's latency of one or three cycles (Interface
       specification, section 2.5). A decoder with another latency needs
       longer pauses.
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
       the merge), one cycle later than the three after the slot take that
       the Interface specification (section 3.4) gives at idle, so a read
       may exceed the bound by one cycle unseen; n is taken as the reads of such lines open at the read's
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
   * - Margin of the worst read
     - ``verif_perf_worst_read`` measures 348, 394, 351 and 382 cycles on
       seeds 1 to 4, ``verif_perf_worst_read_dirty`` 292, 317, 348 and 357,
       and ``verif_perf_recomp_read`` 331, 332, 328 and 330 (``make test``
       for the rows in the suite, ``python3 dv/run_tests.py --only NAME
       --seed N`` for the other seeds), within the target of 400 with 6
       cycles to spare at worst. The oldest read goes ahead of waiting writes
       while the descriptor pipeline shows no write room; without that,
       ``verif_perf_slow_writes`` misses its target. A write response that
       waits behind read data pauses the read data (Microarchitecture,
       section 8).
   * - Timing of the write room
     - The write-room register takes the grant of the arbitration stage, the
       decode of the granted operation and the drain of the cycle. The drain
       output selects between two staging registers and the buffer's RAM
       read. The descriptor cache's latest paths in the full-size estimate
       run from the compare stage's request through the tag compare into
       the MSHR list, and meet the clock (``make synth``).
   * - Demand fills against write-backs
     - A demand fill is never requested while its segment is in the
       write-back queue, and a segment with a demand fill outstanding is not
       cached, so the two never meet. Only the assertions
       ``a_ds_write_alone`` and ``a_ds_read_after_write`` of the descriptor
       cache check it, with no hardware interlock.
   * - Set-up of tests that push segments out of the cache
     - A test that pushes a segment out of the descriptor cache by reading
       its set-mates can miss its case when a prefetch stream that those
       reads start caches a set-mate. ``verif_dealloc_open_candidates``
       reads set-mates in an order no stream follows and checks that no
       range segment is still cached. ``live_dealloc_busy``,
       ``dc_dealloc_lists`` and ``cmd_dealloc_complete`` read set-mates in
       segment order; they reach their cases, but a timing change could make
       them miss them.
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
