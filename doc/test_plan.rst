.. ============================================================================
.. test_plan.rst : top-level verification plan and test list
.. ============================================================================

=========================
Mobridge-MCC Test Plan
=========================

1 Environment
=============

The top-level testbench (``tb_top``) drives mcc_top through its ports only.
One checker observes the tracker pool's slot state, and one probe observes the
codec's record offers to the register file for a reach check (section 2.8). It is written in plain
SystemVerilog classes, tasks and mailboxes and builds in the team simulator
and in Verilator (``--binary --timing --assert``). Every test runs with
assertions on, on a fixed seed, and ends
with a cycle watchdog. Expected values come from a Python transaction-level
model, which is written from the Interface specification without reference to
the RTL. A progress watchdog fails a test as soon as a host request is open and no
host R or B and no downstream transfer has taken place for 1,000 cycles plus
the DDR5 model's longest programmed latency, unless OCCUPANCY.PARKED is not
zero or a neighbour-refresh request waits on its port. The team simulator runs every test in four states, so every
register without a reset starts unknown, and the Verilator build starts every
register at a random value (``+verilator+rand+reset+2``).

1.1 Components
--------------

The testbench components are listed in the following table.

======================  =====================================================================================
Component               Function
======================  =====================================================================================
``mcc_host_axi``        AXI4 host: reads and writes of every burst type and size, 8-bit IDs, many outstanding,
                        random valid gaps and random backpressure on R and B, full and partial strobes
``mcc_host_axi``        Order scoreboard: same-ID order on R and B, beats of a burst in order with RLAST on
                        the last, beats of one line request contiguous on R, B only after the last W beat
``mcc_lite_bfm``        AXI4-Lite driver: register access, polling, error log pop, interrupt line
``mcc_ddr5_model``      Behavioural DDR5 controller (section 1.2)
``tb_top``              Clock, reset, reset-time output checks, watchdogs, test selection (``+test=NAME``)
``tb_top``              Data write range: every downstream write other than a descriptor write-back or a
                        stack transfer lands in a chunk from CHUNK_FIRST to CHUNK_LAST as given at the last init
``mcc_port_check``      Downstream port check (section 2.12): no write outstanding with another command to its
                        burst, and every address in the descriptor table, the free stack or the chunk range
                        as programmed on the register port
``mcc_tb_progress``     Slot progress: while the memory port has nothing in flight and nothing offered, every
                        busy host slot leaves its phase within 512 cycles, unless it holds read data for the
                        host, waits in the line check or is parked with no chunk on the free stack
``mcc_bw_group_check``  Group check at the burst writer's group input (section 2.15): no group is taken while
                        another open group holds its burst, and every downstream write of the burst writer
                        belongs to an open group of its burst
``mcc_model.py``        Replays the transaction log, checks every response and the final DRAM image
``mcc_line.py``         Reference encoder and decoder of the eight line encodings
``mcc_ecc.py``          Reference RS(10,8) codec, checked against galois, reedsolo and an exhaustive search
======================  =====================================================================================

1.2 DDR5 controller model
-------------------------

The model sits behind the downstream AXI4 port and accepts single-beat 512-bit
bursts with 128 user bits of check bytes. Data and check bits are stored
sparsely per burst. A burst that was never written reads as a fixed pattern
that is not a codeword. The read latency, counted from the AR handshake to
RVALID, is fixed or drawn per command from a range, and responses of different
IDs return out of order. AW, W and AR ready and R and B valid are throttled at
programmable rates, and SLVERR or DECERR can be returned on chosen bursts.
The next reads of a chosen burst can be given latencies of their own, and the
model can record the cycle of every AR and R and every written burst. Write
responses alone can be slowed to a latency of their own while reads keep
theirs.

Device faults are injected on read, per subchannel, rank and device (0 to 9),
on every burst of that rank or on one burst. A fault is a whole-device pattern
(a random nibble in every beat), a single-DQ pattern (one bit lane over the
beats) or a single-beat pattern, and it is transient (a given number of reads)
or permanent. Faults are XORed into the data and user bits as the
Interface specification maps devices to bits.

The neighbour-refresh port can be held off or throttled. The model keeps its
own count of activations per row (subchannel, rank, bank, row of the DRAM map),
counting every downstream command as one. A row whose count passes
RH_THRESHOLD since the last accepted request for it fails the test, and so does
a command to a row whose request waits on the port. Tests that check the count
run shorter than one counting window.

1.3 Reference model
-------------------

The testbench writes a text log of every host handshake, register access,
downstream command, injected fault and command window into the test's build
folder, and dumps the DRAM image after a final flush. ``mcc_model.py`` then
checks the following:

* Every line of every read returns the data of a write to that line that the
  specification allows. Writes take effect in AW order. A read may see any write
  accepted before its line's first R beat and must see every write whose B came
  before its AR. Reads of one line in AR order never go back to older data. A
  write accepted before a deallocate of its segment and completed after it
  leaves its line written or zero, and a partial one leaves its strobed bytes
  merged into the earlier data or into zero, or the line zero. A read of the
  range accepted before the deallocate returns the line's earlier data or
  zero (Interface specification, section 6.3). The model takes the DEALLOC
  record, noted just before the register write of the command, as the
  deallocate's start.
* Every response code: SLVERR before init, during init and with ENABLE clear,
  DECERR at or above CAPACITY, SLVERR for uncorrectable, poisoned and marked
  lines and downstream bus errors, OKAY otherwise.
* After a flush the placement of each line is read from the DRAM image. Reads
  of placed lines are then predicted exactly through the reference codec from
  the downstream reads that served them, including miscorrected data.
* A descriptor fill that decodes uncorrectable marks its segment bad until a
  deallocate of the segment or the next init. A request of the segment that
  starts after such a fill must get SLVERR as long as the descriptor has not
  been read again, because an entry that has left the cache needs a new fill
  before it serves a request. Either outcome is accepted for a request in
  flight during the fill, after a later read of the descriptor, and while
  scrub is enabled, because scrub reads cannot be told from fills. The model
  prints how many requests fell in each class.
* Every downstream write is made of clean or poisoned codewords.
* Every placement stored at a flush follows the placement rule from the
  layout stored at the flush before (all zero after init). A line no larger
  than before keeps its offset, a growing line goes to the tail, which first
  rounds up to the next burst when the line would cross one, and a line that
  ends at the tail grows in place when it stays within its burst. A new chunk
  is taken when the tail passes the chunks held, and a segment whose lines
  are all zero returns its chunks. A recompaction started by a write repacks
  the other lines in ascending order of offset and places the growing line
  last, and while RECOMP_EN is set a threshold recompaction may come between
  any two writes. A write accepted while the candidate queue is full starts a
  recompaction in offset order whatever RECOMP_EN says (Interface
  specification, section 4.4), which may run after the next flush has stored
  its segment. A segment with no write between two flushes may therefore be
  stored repacked from the layout at the first, when it was written between
  that flush and the one before. The full-line writes of each segment between the two
  flushes are placed in AW order first. A write can wait in the line check,
  so when AW order does not give the stored layout, every order is tried in
  which each write follows the writes whose B came before its AW and the
  older writes of its own line. The stored layout must be one that these
  orders reach. Segments with a partial, failed or unfinished write, a
  deallocate or an unreadable descriptor between the flushes, or with more
  than 512 states, are left out, and the model prints how many segments each
  reason left out.
* The poison mark of every line is followed through the run. A downstream
  write that stores a line's granules poisoned sets the line's mark only if
  the line's place at that cycle lies in the burst. The place is known when
  the segments that hold the burst's chunk at the flushes around the write
  passed the check above, no write of the line is in flight at the mark,
  every later write of the line before the next flush is no larger, and no
  recompaction can run on the segment between the flushes. The line then sits
  at its place stored at the next flush. A threshold recompaction is ruled
  out when RECOMP_EN stays clear or the holes cannot reach RECOMP_THRESHOLD,
  counting for each write the granules it can leave behind, and a
  write-triggered one when the tail cannot pass granule 256 and the stack
  cannot run empty. Otherwise the mark stays open, and without a flush after
  the write, or for a segment that failed the check or was left out, the line
  is placed as at the last flush and a line written since then or in a
  segment that may have been repacked leaves its mark open. A line that the
  flush after the write places in the poisoned granules also gets an open
  mark, because a recompaction may have moved it there. The flush after an
  open mark decides it when the line's mark was clear before it and no host
  write of the line ran since, other than partial writes answered SLVERR. A
  clear stored mark then shows that no open mark set it, and a set one that
  the only open mark did, from the cycle of its write. A read of a line whose
  mark is still open may answer SLVERR. A full-line write clears the mark at
  its B, as do a partial write answered OKAY and a deallocate of the segment.
  A line of a write burst completes when its data is in DRAM, and the B
  waits for the last line (Interface specification, sections 3.2 and 5.6),
  so where a write of its burst already held the line's new data clean before
  a poisoned write over its granules between the AW and the B, the clear is
  taken at that write: the group of a later line that found it uncorrectable
  marked it after it completed, and the mark stays.
  A read of a marked line must answer SLVERR with a POISON_READ record that
  holds no DRAM address, a partial write of it must answer SLVERR, and every
  flush must store exactly the marks that are set. Writes of one line are
  carried out in AW order (Interface specification, section 3.3), so a write
  of the line whose AW follows that of a partial write leaves the mark that
  the partial write meets unchanged. At every flush, a line
  with no host write open is stored marked exactly when a codeword at its
  stored place is poisoned, because the burst writer marks every line whose
  codewords it writes poisoned and a recompaction moves a marked line with
  its codewords.
* A line that has not been written since the last flush keeps its place while
  other lines of its segment are written, as long as no recompaction can run
  on the segment. Its reads are predicted through the stored burst, with either
  the marks of the burst or every granule outside the line as the ignore mask
  (Interface specification, section 4.8).
* Every error log record is checked field by field. A record of the codec must
  match one downstream response in kind, DRAM address, device and syndromes,
  decoded with the marks of the flushes around the read as its ignore mask and
  the granules outside the live lines at those flushes as its hole mask
  (Interface specification, section 4.9). Any read of a storage burst may be a
  write group's read, which is decoded with the group's ignore mask instead:
  every granule but those of live, unmarked lines that the next write of the
  burst stores unchanged. The syndromes of a CORRECTED or UNCORRECTABLE
  record are those of the lowest codeword outside the ignore mask whose
  syndromes are neither clean nor poisoned, so a poisoned hole with a device
  error is named when it is corrected beside a live codeword with errors. A record may answer any response before its pop,
  also one that came while its drain ran, because the log takes records while
  a drain pops them. A
  record of the tracker pool must match a host line answered with an error, in
  kind and in the DRAM address of the burst that failed (zero where the line
  made no access). Descriptor cache, space manager and scrubber records are
  checked against the descriptor reads, the burst reads and their own fields.
  Unless the log overflowed, every response and host line that owes a record
  before a drain has one, also when the drain pops no record at all. The log counts as overflowed when a drained record
  shows LOG_STATUS.OVERFLOW or a read of IRQ_STATUS shows LOG_OVERFLOW, because
  a pop clears the first.
* Device failures are replayed from the downstream reads, leaving marked
  codewords out of the device check with the fewest holes of the layouts
  stored around each read as the hole mask, and each DEV_FAILED record names
  the burst that reached CORR_LIMIT. Unless the log overflowed, the record
  before each DEV_FAILED record is the CORRECTED record of that burst, with
  the same device and syndrome.
* Every FLUSH_DONE and DEALLOC_DONE that the testbench notes answers one flush
  or deallocate that was started and has not completed, so a command that
  completes twice is reported.
* At every chunk audit of the testbench the descriptor table as written to DRAM
  up to that cycle holds each chunk in one segment, inside the range, and the
  FREE_CHUNKS reading plus the chunks held equals the range.
* FREE_CHUNKS read when a deallocate completes equals the count of the last
  chunk audit before it plus the chunks that the range held at that audit.
  The model reports an error when a write, another deallocate or a
  recompaction outside the range may have moved a chunk since the audit,
  because the count cannot then be predicted.
* In the final image, every segment's descriptor is clean, every line is stored
  at its smallest encoding with the data of its last write, lines do not
  overlap or cross bursts, no chunk belongs to two segments, every chunk lies in
  the programmed range, and the free count and the chunks in use add up to the
  range.

The reference codec ``mcc_ecc.py`` holds the device-set check of a
normal-mode read with a hole mask as a function of its own
(``decode_burst_holes``, with ``consistent_devices`` for one codeword), which
the codec unit test can share. A clean or poisoned codeword fits every
device, a live codeword with errors the device that a single-symbol error
names, and a hole codeword also the device j for which (S1 + P) / S0 is the
locator of j. ``left_out_holes`` gives the holes with errors that the four
rules of the Interface specification, section 4.9, leave out: every one when
no live codeword has errors, one that fits no device, one that shares no
device with the live intersection beside at least two live codewords, and,
beside one live codeword, one that misses its device while another hole with
errors fits it. The check intersects the sets of the other codewords outside
the ignore mask. An empty intersection fails the check when any codeword fits
a device, and otherwise leaves the clean codewords clean beside the
uncorrectable ones. A burst is corrected only on the device that its live
codewords name, so a burst whose only errors lie in holes corrects nothing.
``decode_burst_device`` also returns that device, and ``record_syndromes``
gives the syndrome field of a record. Its self-test (model_ecc) has cases for
a poisoned hole beside a device fault, the same codeword in a live line, a
second device, errors in holes alone (left out, no device and no record),
each of the four rules, one live codeword beside stale holes under a fault of
each device, a fault that leaves every live codeword clean and makes a stale
hole fit another device, a hole that fits two devices before and after one of
them fails whole, the one-live-codeword layouts that still fail the check,
random layouts, an uncorrectable live codeword alone and erasure mode.

The placement rule has a self-test of its own (model_place) with a case for
each rule. The model's checks of error records and of poison marks are run on
written logs by two self-tests (model_records and model_marks). Among their
cases are a record of a read that came while its drain ran, a drain that
pops no record, records of a poisoned hole corrected beside a live line,
no record for errors in holes alone, no record and no failed device for reads
of a hole that fits two devices, the record of a scrub read that takes its
live lines from a descriptor read before the line left the burst, records of
a failed check naming the lowest codeword with errors, a line
written before a deallocate that reads as written, as zero or as neither, marks
decided by the flush after a possible recompaction, a write group's read
corrected beside the line it rewrites or, wrongly, beside a line it keeps, and
a line read SLVERR after a scrub read found its descriptor uncorrectable, which
logs BAD_DESC or, for a marked line, POISON_READ without a DRAM address.
Each case of a self-test must raise exactly the mismatches it was written
for, so a check that stops firing fails its self-test.

2 Tests
=======

2.1 Registration
----------------

Every test is registered in the verification suite with kind sim, and the main
ones again with kind vlt. A test is selected with ``+test=NAME`` and writes its
log to ``+outdir``. Build variants are selected with macros: ``MCC_TRACKERS``
and ``MCC_DESC_ENTRIES`` for the layout build, ``MCC_OPTIONS=0`` for the build
without prefetcher, row-hammer tracker and scrubber. Rows that differ only in
plusargs share one Verilator model, so each build variant is compiled once per
run. Every Verilator run writes line, branch and covergroup coverage, and these
runs are the coverage runs of section 5. Section 8 gives the order in which CI
builds the models and runs the rows.

The build without the optional units runs at the top level in Verilator with
random traffic, partial writes, flushes and uncorrectable faults
(``random_minimal``, ``partial_minimal``, ``flush_minimal`` and
``uncorrectable_minimal``), and in the simulator with random traffic.

2.2 Random start state
----------------------

Control state is reset and nothing may rely on an initial value, so the random
tests also run from a random start state on fixed seeds. In Verilator every
register and RAM word starts at a random value (``+verilator+rand+reset+2``) on
seeds 1 and 2 of ``+verilator+seed``, in both builds. In the simulator the
whole of mcc_top, RAM contents included, starts from a random two-state value
on seeds 1 and 2, in both builds (rows marked ``start=random``, whose
simulator options are set in the tool include). A run that fails from a random
start stays in the suite and in the known-issues list until the design is
fixed.

2.3 Functional tests
--------------------

The functional tests are listed in the following table.

=======================  ===========================================================================================
Test                     Checks
=======================  ===========================================================================================
bringup_init             ID, init through registers, INIT_DONE, interrupt, FREE_CHUNKS, descriptors zeroed
bringup_line             One line written and read back, an unwritten line reads zero
bringup_encodings        Lines of all eight encodings, read before and after a flush, stored encoding in the image
bringup_partial          Partial writes over full, zero and compressed lines, and mixed with reads of one line
bursts                   INCR, WRAP and FIXED bursts of every size and length 1 to 16, unaligned starts, 64-beat
                         INCR bursts, random strobes
many_ids                 512 mixed requests on random IDs, then a read burst on each of the 256 IDs
ordering                 Writes and reads of one line in flight together, on one and several IDs, and neighbours
                         in one storage burst
backpressure             Random traffic with valid gaps, R and B backpressure, and throttling on every DDR5 channel
random                   Random traffic in four phases with scrub and recompaction running
random_minimal           The same in the build without the three optional units
reset_traffic            Reset in mid-traffic, a read and a write in the first cycle after reset (SLVERR), a
                         register read at once, re-init, and a reset during a register access
cmd_flush                Flushes after traffic and back to back
cmd_init                 A second init empties every segment and restores FREE_CHUNKS
cmd_dealloc              Deallocate of full segments, chunks returned, lines read zero
err_decerr               Reads and writes at and above CAPACITY, a burst across the boundary
err_before_init          Requests before init get SLVERR and leave nothing behind
err_downstream           Downstream SLVERR and DECERR on a read and SLVERR on a write, with log records
err_uncorrectable        Two-device faults on single lines, SLVERR, recovery when the fault goes
err_poison_partial       Partial write beside an uncorrectable neighbour, the neighbour poisoned and marked,
                         partial write to the poisoned line refused, a full write heals it
err_bad_desc             Uncorrectable descriptor fill: SLVERR on later reads and writes of the segment, after
                         the fault has gone too, BAD_DESC records, a deallocate clears it
fault_single             Every single-device fault, on every device and pattern, is corrected, DEV_CORR counts
fault_two_device         Two-device faults in the mix of section 3, detection rate printed
fault_dev_failed         A device reaches CORR_LIMIT while partial writes rewrite bursts, FAILED, erasure mode
early_response           Every R and B at the DDR5 model's shortest latency: full and partial writes each read
                         back at once, random traffic with scrub and recompaction, reads under a single-device
                         fault, downstream bus errors; R and B in the cycle after their handshakes counted
=======================  ===========================================================================================

2.4 Poison, error log and space management
------------------------------------------

The tests of the poison mask, the error log and the free-chunk stack are
listed in the following table. A chunk audit, made after a flush with no
request open and recompaction off, reads FREE_CHUNKS and checks the stored
descriptor table as the model does.

=========================  ======================================================================================
Test                       Stimulus and checks
=========================  ======================================================================================
err_poison_mark            Lines of codes 1, 2, 2 and 3 fill one burst, granule 0 is made uncorrectable and line 1
                           is written partially. Once the burst's DRAM write has been issued, granule 0 gets a
                           device-2 error that looks like a device-5 correction. A read of line 0 issued 0 to 54
                           cycles after the AW and one after the B answer SLVERR, the second without a DRAM read.
                           The stored poison bit is set, a partial write of the marked line answers SLVERR and
                           leaves it marked, and a full write clears it
err_poison_ignore          The same marked line with device 3 faulty: confined to granule 0 (looking like device
                           7), failing on the whole burst, and marked failed through a correction of a raw line
                           on the same subchannel and rank (erasure mode). Line 0 answers SLVERR without a DRAM
                           read, lines 1 to 3 return their data with OKAY, and device 7 counts no correction
mark_rewrite               Lines of codes 1, 2, 2 and 3 fill one burst, granule 0 is uncorrectable, and a full
                           write of line 3 reads the burst with 400-cycle reads. 0 to 24 cycles after that read is
                           issued, line 0 is written again at its old size (even runs) or line 1 is (odd runs).
                           Line 0 reads back as written with its bit clear in even runs and answers SLVERR with
                           only its bit set in odd runs, and the other lines return their data
mark_moved                 Lines of codes 2, 3 and 3 fill one burst and granule 2 (line 1) is uncorrectable. While
                           a full write of line 2 waits 600 cycles for its read, line 1 is written raw, which
                           moves it to the tail, and line 0 grows to five granules, which moves it to the tail as
                           well. All three lines read back as written and the stored poison mask is zero
mark_dealloc               The layout of mark_rewrite with 800-cycle reads. While the group's read is out, the
                           segment is deallocated and line 0 is written at one granule, into the freed chunk in
                           even runs and, after a write of another segment takes that chunk, into a new one in odd
                           runs. Line 0 reads back as written, lines 1 to 3 read zero and the poison mask is zero
err_log_burst              Four and then twelve uncorrectable reads whose R beats are held in the DDR5 model and
                           let go together with the erroneous B of a raw write, so the R beats return back to
                           back and the first is offered in the same cycle as the B. Ten records fit and all are
                           present with their fields. With 26 records the log holds 16, LOG_STATUS.OVERFLOW and
                           the LOG_OVERFLOW interrupt are set, and a pop clears the overflow bit
err_log_fields             One case per record kind (NOT_INIT, DECODE, CORRECTED, UNCORRECTABLE of both sources,
                           DS_RESP on R and B, the write beside an uncorrectable line, POISON_READ, BAD_DESC of
                           both sources, SCRUB_UNCORR, DEV_FAILED, STACK_EMPTY), drained on its own, every field
                           compared. The DRAM field of the tracker pool's records tells mutant m29 apart
err_log_fail_order         Device 3 of one subchannel and rank fails whole. Four raw reads of that rank are held
                           in the DDR5 model and let go back to back, and CORR_LIMIT is set so that the second
                           reaches it. The DEV_FAILED record follows the second CORRECTED record directly, with
                           its burst, device and syndrome, and the other two CORRECTED records come after it
cmd_dealloc_complete       64 segments of two chunks pushed out of the cache by set-mates, deallocated with DRAM
                           read latency 250 to 350. FREE_CHUNKS at completion rises by 128, all free chunks are
                           taken at once by writes to empty segments with none parked, one more such write parks,
                           and chunk audits before, after and at the end
recomp_candidate_busy      Lines of codes 7, 2 and 7 (six holes), RECOMP_EN set, threshold 8, then a zero write of
                           line 1 0 to 150 cycles into a 400-cycle read of line 0. Every segment is repacked later
recomp_candidate_enable    The same holes made while RECOMP_EN is clear, with the descriptor cached, pushed out by
                           12 set-mates, or under a read. No repack while clear, every segment repacked once
                           RECOMP_EN is set
recomp_grow_empty          Free stack empty, lines 0 to 7 raw in one chunk, lines 0 to 3 shrunk to one granule,
                           then line 8 grows from zero to raw with RECOMP_EN clear. The write completes OKAY at
                           granule 40 of the same chunk
recomp_grow_starve         Two growing writes on that segment, the second 0 to 120 cycles after the first. With
                           room for both, both complete. With room for one, exactly one completes, the other stays
                           parked without DRAM traffic repeating, and both complete after a deallocate
sm_full_free               Free stack empty and RECOMP_EN clear, lines 0 to 15 raw in the segment's two chunks,
                           then line 16 at five granules parks. A zero write of line 0 retries it within 5,000
                           cycles, and it completes OKAY at granule 120 with every line reading back
sm_sweep_busy_set          RECOMP_EN clear, segments 1 to 16 and then 17 reach threshold 8, so 17 finds the set
                           full. Segments 1 to 16 are kept busy by overlapping 400-cycle reads, RECOMP_EN is set,
                           and segment 17 is repacked within 30,000 cycles while the reads go on
retry_first                Free stack empty, lines 0 to 3 of segment 0 at two granules in burst 0 and lines 4 to 7
                           raw. Line 8 grows from zero and starts the repack, and lines 9 to 11 grow from zero
                           once the repack reads the chunk, so they merge into its lock. The write of line 8
                           completes OKAY within 400 cycles of being sent and is placed at granule 40.
                           Two of the other three complete, one stays parked until a deallocate frees a chunk,
                           and all four lines read back
sm_dropped_candidate       Free stack empty and RECOMP_EN clear, segments 1 to 20 with raw lines 0 to 7 in one chunk
                           each, and line 0 of segment 10 zeroed. Growing writes of line 8 of segments 1 to 10
                           are issued back to back. The write of segment 10 completes within 5,000 cycles, and
                           every write completes after a deallocate of segments 11 to 20
cand_many_full             Free stack empty and RECOMP_EN clear, segments 1 to 31 with raw lines 0 to 7 in one chunk
                           each, and line 0 of segments 15 to 17 zeroed. Growing writes of line 8 of segments 1 to
                           17 are issued back to back, so 14 full segments fill both candidate queues and overflow
                           the full-segment list. The writes of 15 to 17 complete within 5,000 cycles, the
                           recompaction engine is then idle for 3,000 cycles with 14 writes parked, and every write
                           completes and reads back after a deallocate of segments 18 to 31
cand_same_segment          As above with segments 1 to 19, and lines 0 and 1 of segment 10 zeroed. Growing writes
                           of line 8 of segments 1 to 9 are followed by growing writes of lines 8 and 9 of segment
                           10, whose candidates both find the queue full. Both complete within 5,000 cycles and read
                           back, 9 writes stay parked, and all complete after a deallocate of segments 11 to 19
poison_mark_rewrite        Lines of codes 1, 2, 2 and 3 fill one burst. A write of line 3 forms a group whose read
                           is held 400 cycles and finds line 1 (N) uncorrectable, and N is written whole at its old
                           size 20, 150 or 250 cycles after the group's AR. Every line reads back as last written
                           with OKAY, and N's stored poison bit stays clear
poison_mark_grow           Raw lines 0 and 1, then K (code 2), N (code 3) and L (code 3) in burst 2. A write of L
                           forms a group whose read is held 500 cycles and finds N uncorrectable. Meanwhile N is
                           written raw and moves to the tail, and K grows to code 4 and moves to the tail. Every
                           line reads back as last written, K is stored outside burst 2, and no poison bit is set. In two
                           further runs the read is held 1,500 cycles, the segment is deallocated, and raw lines 0
                           and 1 and a code-3 line X are written again, so X lands in granules 0 to 2 of the freed
                           burst. X and lines 0 and 1 read back, K and N read zero, and no poison bit is set
poison_mark_fill           Bursts 0 to 3 of segment A each hold M, N and L (codes 3, 3 and 2). Writes of every L
                           form groups whose reads are held 900 cycles and find every N uncorrectable. A's
                           descriptor is pushed out by writes to 20 other segments and 12 set-mates, and a read of
                           A starts a fill held until 150 cycles after the last group read. Every N reads SLVERR
                           without a DRAM read, M and L are corrected with device 4 wrong in every codeword, and
                           the stored poison mask holds the four N
mark_prefetch_bus_error    Burst 0 of A holds M, N and L (codes 3, 3 and 2). A write of L forms a group whose read is
                           held 1,000 cycles and answered SLVERR, so M and N are written poisoned, and A's
                           descriptor is pushed out. A stream on A - 3 and A - 2 is followed by a read of A - 1
                           swept from 20 cycles before to 5 after the group read lands, and the first two reads of
                           A's descriptor after that are held 200 and 120 cycles. M and N read SLVERR without a DRAM
                           read, and L is corrected with device 4 wrong in every codeword, before and after a
                           flush and a new fill of A. A partial write of M answers SLVERR and a full write of N
                           clears its mark, leaving a stored poison mask of M alone
poison_mark_prefetch       Burst 0 of A holds M, N and L. A write of L forms a group whose read is held 1,000
                           cycles and finds N uncorrectable, and A's descriptor is pushed out as above. Reads of
                           A - 3 and A - 2 train a stream, and the read of A - 1 that probes A is swept from 20
                           cycles before to 3 after the group read lands. The first read of A's descriptor after
                           that is held 200 cycles and the second 120. N reads SLVERR without a DRAM read, M and L
                           are corrected with device 4 wrong, and N is still marked after a write of line 9 and a
                           flush, and after a new fill of A, where M is corrected with device 4 wrong again
poison_read_unmarked       M, N and L (codes 3, 3 and 2) in one burst, N uncorrectable until the group of a write
                           of L has read it, and that read held 300 cycles. A read of M is issued from 20 cycles
                           before to 4 cycles after the group read lands, with the downstream AR channel free and
                           90 % stalled. Device 2 is wrong in every codeword of the next read after the group's.
                           M reads its data with OKAY
poison_read_queued         M, K, N and L (codes 2, 1, 3 and 2) in one burst, N uncorrectable, and the group of a
                           write of L with its read held 2,000 cycles. Seven groups with reads held 6,000 cycles
                           take the other burst-writer contexts and 17 groups fill the group table and its output
                           register, so a write to another burst waits at the head of the burst-op queue. A read of
                           M and a write of K are looked up behind it before the mark. Device 2 is wrong in every
                           codeword of M's read and of the read of K's group. M reads its data with OKAY and is
                           issued with granules 2 to 7 in its ignore mask, and afterwards M, K and L read their
                           data and N reads SLVERR without a DRAM read
poison_group_queued        The burst of poison_read_queued, with the write of K looked up during the held read of
                           L's group, so that K's group waits in the group table while the mark is made. Device 2
                           is wrong in every codeword of the read of K's group. Both writes answer OKAY, M, K and L
                           read their data and N reads SLVERR without a DRAM read
poison_decode              N written poisoned and marked beside M and L. For each of the ten devices, reads of M and
                           of L with that device wrong in their own codewords bring N's poisoned codewords back
                           from DRAM. M and L are corrected, and N reads SLVERR without a DRAM read
=========================  ======================================================================================

The descriptor cache's unit test (desc_cache_unit) checks every result
against a model of the placement rules, with the live and poison masks that
follow each result one cycle after its take, reads included. Its directed
placement case grows a line beside free granules that does not end at the
tail, which moves it to the tail, then grows it in place at the tail, then
past its burst, which moves it again. The same test drives the mark rules
that the top level cannot time exactly. A mark leaves out a line whose
granules the tracker pool reports as held by a later write, also when the
mark is applied later to a fill or to its own read, and a line whose in-place
rewrite has left for the burst check and is reported busy there. A mark of a physical burst
that the segment no longer maps changes nothing. A mark that waits for a
fill is done only when the fill is installed. A prefetch read of the segment
that is in flight when a mark reads the descriptor itself, and returns after
the marked copy is queued, is dropped, so a read of the marked line answers
with an error. The tracker pool's unit test (tracker_pool) checks the granules
it reports for the marked burst in every cycle against its own list of
placed writes.

The descriptor cache's testbench also runs desc_cache_mark_queued_read. The
burst check takes a result in every cycle, so it issues reads of one burst
from up to seven cycles before a mark of that burst to seven cycles after it.
Every read result taken in or after the cycle of the done pulse must carry the
marked granules, from its own lookup or added beside the result register, at
least one read must fall there, and the read of another burst keeps its poison
unchanged. The burst check's unit test (hazard) makes marks while a granted
group owns its burst. A group that waits for the same burst takes the marked
granules outside its own, a group that waits for another burst keeps its
poison, and a write that enters in the cycle of the mark takes the mark as
well. With the burst writer stalled and a group waiting on every other slot,
a read is still taken and granted at once, and every group follows once the
burst writer takes them.

The scrubber's unit test (scrubber) models the reserved scrub slot: the
pipeline passes a fix after up to 20 cycles and a scrub rewrite then holds the
slot for up to 400 more. A fix offered while the slot is busy fails the test,
and at least one fix must have waited for the slot. In its last 16,000 cycles
the data of a burst that needs a fix comes back 700 to 1,200 cycles late, past
the stamp's clamp and at times past a wrap of the count. The first cycle of
every fix offer must show the wait since its read's stamp exactly up to
AGE_CLAMP and AGE_CLAMP after that, and at least three fixes must have waited
more than AGE_CLAMP + 3 cycles.

The descriptor cache's unit test (desc_cache_unit) also reaches the cycle
in which an operation merges into a busy MSHR list while the last element of
another segment's list leaves for its replay. Segment B misses with its fill
held out for 200 cycles, segment A then misses on a write with a 12-cycle
fill, and 24 reads and writes of B follow, one per cycle. A's element is a
write, because a fill answers only a read at the head of its list. The cycle
after A's fill, one of them is granted ahead of A's replay and reaches B's
list as A's only element leaves. The case counts such cycles and fails when none was reached. It then
checks that all 26 results return within 2,000 cycles, that B's 25 results
leave in the order of its list and match the reference placement, and that
the memory image after a flush matches the model. Mutant m31, which starts
B's list afresh in that cycle, is killed by this case.

A further case of the same test covers the read that a demand fill answers
in its own cycle. In each of 20 steps a read misses on a new segment with a
24-cycle fill, and a read and a write of that segment are issued at an
offset that moves by one cycle per step across the fill's return. The case
counts the fills that answered a read and the cycles in which an operation
merges into the filled list as its only element leaves with the fill, and
fails when either count is zero. Every result is checked against the
reference placement, and the three results of each segment must leave in
the order they were issued. Without the restart of the list in that cycle
the test stops at its watchdog.

Two further cases of desc_cache_unit cover a mark granted in the cycle in
which a write result of its segment leaves the result queue. The segment
holds two lines in burst 0 and two in burst 1, and the second line of burst
1 is rewritten in place while a mark of the segment is looked up, at an
offset that moves by one cycle per step over 16 steps. The testbench
reports a taken write's granules busy from the next cycle, as the tracker
pool does. The first case marks burst 1 and the second marks burst 0 at the
granules the write holds in burst 1. After each step the rewritten line and
the unmarked lines are answered with a read and the marked line with an error
(Microarchitecture, section 4.3, and Interface, section 4.8). Each case
counts the grants that met such a pop and fails when none did. Mutant m57,
which loses the popped write's burst, is killed by both cases.

A further case locks ten segments for recompaction in turn, and two reads of
each merge into the locked entry, the older first or the younger first, with
stamps from 1 to 690 cycles apart. After each read the demand age must be
the oldest stamp waiting (Interface, section 3.4), and after the unlock both
reads return and the demand falls. Mutant m58, which adds a stamp to the
cycle count in the age compare, is killed by this case.
The burst writer's unit test (burst_writer) keeps up to 24 groups in flight,
with random downstream ready and responses in random order. Every
read-modify-write burst must enter the testbench's read-side buffer two
cycles after its response, at the group's first slot and with the response's
data, and the build reads it back from there. A scrub rewrite's burst must
not enter that buffer. Reads and writes must carry the class of their group,
and every written burst, poison mask, mark, done and release is checked
against the group's rules.

The unit tests also check the recompaction wishes of parked writes. In
desc_cache_unit, six parks on a full segment with the candidate queue held
queue four candidates and report the last two on o_rc_drop with their slots.
Each park runs on a slot of its own, so that a wrong slot in the report is
seen. In tracker_pool, half of the parks are reported as dropped, and every wish
sent must match a reported slot's segment. The wish output must never idle
while a parked slot's wish is due, and a write recompaction of the segment
must clear it. In space_mgr, a candidate and repeated wishes for segments that
are queued or in a write recompaction lock each segment once, and a wish
waits while the write queue is full and is run after it. The candidate
queue's unit test (sm_cand) drives random write candidates, each with a
random growing line, wishes, busy segments, takes and clears into the queue
alone, with threshold candidates off. A reference queue checks every cycle
that the offer holds the oldest candidate's segment and growing line, that a
wish carries none, that a segment queued or in a write recompaction is not
queued again and that both ready outputs follow the room left. It fails
when fewer than 1,000 candidates are taken, or fewer than 300 with a growing
line or with others behind them. The simulator row's seeded run (sm_cand in
``make test``) takes 6,104 candidates, 1,895 of them with a growing line and
4,793 with others behind them.

The unit tests also check when a write recompaction retries its parked writes.
In space_mgr, three write recompactions move no line and lower the tail: line
31 of a segment of 31 raw lines, grown from one granule, line 7 of a one-chunk
segment with the free stack emptied, and three growing lines of which line 31
is placed last. Each must install the descriptor of the test's own repack in
offset order, pulse o_unpark_seg once and o_unpark never, and leave its
segment off the list of full segments, so that later holes in it unpark
nothing. A fourth, whose holes the repack cannot close, must install the
descriptor unchanged, pulse no unpark and list its segment, so that later
holes in it pulse o_unpark once. The first three fail on the release RTL.

The unit tests also check the promotion of background work that a demand
slot waits on. In mem_arbiter, a saturation phase offers recompaction commands
and scrub rewrites in the background class while the promotion inputs rise
and fall with ages up to 300 cycles old. The reference applies each promotion
one cycle after its input, and every grant must match it. The phase fails when
no promoted command passes younger demand. In tracker_pool, the park wait
output must follow the model's requests that wait behind a parked write of
their line within four cycles, in both directions, with the age of the oldest
such request. A read that has taken its parked write's line no longer counts
as waiting. The scrub wait output is not reached by either testbench.

The mem_arbiter unit test also checks the order of long waits, with stamps
taken as the Interface specification, section 3.4, defines them. A read is
held at a full AR queue for 600, 1,000, 2,047 and 3,000 cycles and must be
granted before younger reads. A promoted recompaction command and a read,
200 cycles apart, wait 3,000 cycles, in both orders, and a read waits 3,100
cycles offered at a full entry. Three commands wait 3,000 cycles for their
row behind a refresh port that takes no request, the oldest in the highest
held slot. Each must be issued before every younger command of the check.
With stamps compared modulo 1,024 the checks of 2,047 cycles and more fail.
Its last phase sends 80 reads and one write at one latency, so that the
write's B arrives while read data are offered in every cycle, and the B must
reach the response bus within 8 cycles. Without the pause of the read data
for a waiting B (Microarchitecture, section 8) it takes 22.

A phase of mem_arbiter gives every R and B at the earliest cycle that AXI4
allows: RVALID in the cycle after the AR handshake and BVALID in the cycle
after the later of the AW and W handshakes. Reads and writes of all five
requesters are mixed, reads carry random ignore and hole masks, and from
its second part on 30% of the reads carry a device fault, a two-device fault
or a bus error. Its last four rounds withhold the responses of all but 1, 2, 4 or
8 of the 256 IDs, so that the free IDs are issued again within a few cycles
of their response. A monitor of the port signals fails any response before
its handshakes allow and counts the earliest ones, and the phase fails
unless some R and some B come at the earliest cycle and some command that
reused its ID within 8 cycles is answered at the earliest cycle. Each
response must follow the R or B of its command and match its tag, burst,
write flag, status, data outside the ignored granules and error record. A
device fault under the masks must leave the ignored codewords uncorrectable
and correct the rest, or, with no live codeword outside the ignore mask,
correct, count and log nothing (Interface specification, section 4.9). With
a latency of 1 the phase's monitor counts no earliest response and fails.
At the top level, early_response (rows ``verif_early_response`` and its
Verilator row) runs the DDR5 model at a latency of 1, its shortest, which
presents RVALID in the cycle after the AR handshake and BVALID in the cycle
after the W handshake; its monitor of the port counts those responses and
fails when there are none. The block keeps at most a few commands open at
that latency, so the free list of 256 IDs gives an ID again only some 250
commands later; the unit phase above covers the reuse of an ID at once.
Its row ``verif_early_response_fault_bg`` runs the single-device fault phase
during the host writes, with scrub and recompaction on, and fails on the
reference model's corrected records (Known Issues, section 4).
The space manager's unit test (space_mgr) checks that every request offered
downstream keeps all its fields, its age included, until it is taken. It
holds a stack refill at the port for 1,100 cycles, past the 768 cycles after
which the stored stamp follows the cycle count, and the release RTL fails.
The tracker pool's unit test (tracker_pool) checks every read taken from a
parked write. At the take, the read must be open and never sent to the
pipeline, its only older unfinished write of the line must be the slot it
takes from, and that write must be parked in the test's own model. The read
must then return that write's line with OKAY. A run must make at least one
such take, and the seeded run makes 33.

The same test models the pause of the downstream read data. It sends no read
response in a cycle once o_rsp_hold was set two and four cycles before, the
RREADY that the pause lowers one cycle later and the decoder's latency of one
or three cycles. In a fifth of the run it sends read data of other units in
every cycle that has no response of its own. Assertion a_hold_bound
then fails if a held line waits more than 12 cycles for its decompressor, and
it does so when the test ignores the pause. A run must pause at least once
(58 times on seed 1). The test also counts lent slots allocated again before
the read's line returned, must see at least one (12 on seed 1) and checks
the read's data in each.

The burst check's unit test (hazard) hands groups to the burst writer in the
order of the Interface specification (section 3.4). A partial write's read
holds burst C, a younger write's group waits for it and is sealed, the burst
passes to that group, and the partial write's second pass forms an older
group behind it. The younger group must be handed over first and the older
one after its release. Groups sealed while the burst writer holds them off
must leave by allocation order where slot order differs, with a scrub rewrite
after the host groups allocated before its group formed and before the one
allocated after it, and a group that gets its burst late must leave before
younger waiting groups.

The same-cycle cases of the error log are checked cycle by cycle in the
register file unit test (``regfile``). A failure record offered beside a
record of source 0 is written first, and with one place left only the failure
is kept. A full log popped in the cycle in which a record arrives keeps that
record with LOG_STATUS.OVERFLOW clear, and a pop in the cycle in which a
source drops a record leaves OVERFLOW set. The downstream arbiter unit test
(``mem_arbiter``) checks that each failure record comes two cycles after the
response that reached CORR_LIMIT.

The test protocol_flush_recomp_lock also counts the runs in which burst 0 of
its segment is written while the flush runs, and fails when no run reaches that
race.

The seven poison-mark race tests (poison_mark_rewrite to poison_group_queued)
cover findings 18 to 22 of the third review, and mark_prefetch_bus_error
covers finding 21 again with marks made by a bus error on the group's read.
They slow single reads in the
DDR5 model and read the model's record of every AR, R and written burst, and
each fails when its race was not reached. The two queued tests also read the
testbench's probes of the burst-op queue and the burst check, which record
look-ups, arrivals, line reads with their ignore masks, burst releases and the
mark's done pulses. The conditions are listed in the following table.

=======================  ===========================================================================================
Test                     Race reached when
=======================  ===========================================================================================
poison_mark_rewrite      N's AW came at least 100 cycles before the group's read landed, the group then wrote N
                         poisoned and N's own group wrote it clean, in every run
poison_mark_grow         N's B and K's AW (or the end of the deallocate and X's AW) came before the group's read
                         landed, the group wrote granules 2 to 4 poisoned and the group of K (or X) then wrote its
                         granules clean, in every run
poison_mark_fill         Every group read landed while the one fill of A was out, with no other read of A's
                         descriptor, and every group wrote its N poisoned
poison_mark_prefetch     In at least one run, a read of A issued no later than the group's read landed, which is
                         a prefetch read, landed after the one read of A issued after it, which is the mark's
                         own, and before the marked copy of A was written back
mark_prefetch_bus_error  The same as poison_mark_prefetch, with the write-back of A that carries both marks
poison_read_unmarked     In at least one run, M's AR came no later than the group's read landed and the read that
                         served M landed after the group wrote N poisoned
poison_read_queued       M and K were looked up before the mark was done, M reached the burst check after the group
                         of L had released the burst and was read after N was written poisoned, K reached the
                         check after the mark was done, and the next read of the burst served K's group
poison_group_queued      K was looked up before the mark was done and its group's read landed after N was written
                         poisoned
=======================  ===========================================================================================

Besides the reference model, which follows every mark as section 1.3 gives,
these tests check the response and data of each of their reads against the
specified outcome.

2.5 Targets
-----------

The tests that measure the stated targets are listed in the following table.
Each prints its figure in a line that starts with FIGURE and fails when the
target is missed.

=======================  ================================================================================  =============
Test                     Measurement                                                                       Target
=======================  ================================================================================  =============
perf_latency             Host AR handshake to first R beat less the DRAM latency, idle, descriptor cached  <= 10 cycles
perf_latency             The same with one device corrected in the burst                                   <= 12 cycles
perf_throughput          Hit reads of raw lines, lines per cycle over the steady part of 4,096 lines       1
perf_nonblocking         Descriptor fills in flight downstream at once                                     >= 32
perf_nonblocking         Hit latency less the DRAM latency while 32 misses are in flight                   <= 10 cycles
perf_worst_read          Longest read, 128 in flight, DRAM at 80 cycles, one segment in three cold         <= 400 cycles
perf_worst_read_dirty    The same with the misses evicting dirty descriptors                               <= 400 cycles
perf_recomp_read         Longest read that arrives while its segment is recompacted, under load            <= 400 cycles
perf_recomp_read_buffer  Longest read behind a parked write while another segment holds the buffer         <= 400 cycles
perf_streams             Demand descriptor misses per segment touched after each stream's first 16         < 2 %
fault_two_device         Two-device faults reported uncorrectable                                          >= 99 %
perf_slow_writes         Hit latency less the DRAM read latency while 96 write lines wait on slow writes   <= 10 cycles
perf_write_rate          Read-modify-writes in flight at the DRAM port at the fullest cycle                >= 96 less front
=======================  ================================================================================  =============

In perf_slow_writes, 64 segments hold 32 code-2 lines each and 8 segments
hold raw lines, and every descriptor is cached. The DRAM model then answers
writes after 500 cycles and reads after 40. Random full-line code-2 writes to
the 64 segments keep a backlog beyond the write cap, and once 96 write lines
are open at the host port (or after 1,000 cycles), 32 single reads of the raw
segments follow one another, 20 cycles apart. Each read is checked for its
data, and the test fails when a read finds fewer than 96 write lines open, so
the write slots are known to wait on the slowed writes.

In perf_write_rate, 128 segments hold 32 code-2 lines each, four to a burst,
with the DRAM model at 80 cycles for reads and writes. After a flush gives
every line's burst, 1,200 random full-line code-2 writes keep their places, so
each is a read-modify-write of its burst, and no two open writes share a
burst. A read-modify-write in flight is counted at the DRAM port from the read
of a burst in the chunk range (the descriptor table and the stack lie outside
it) to the B of the next write of that burst. Slots held by other work at a
cycle are the write lines whose AW came within the last 12 cycles and whose
burst read has not yet been issued, which are still on their way to it: 2 for
the AW and W beat, 3 for the
compressor, 5 for the descriptor read, compare, burst check, arbitration and
AR register of the idle budget, and 2 for the seal of the group by the next
write. Writes that share a burst would also be held by other work, and the
test leaves none. The test prints the write rate in lines per cycle, which has
no target, and the peak of read-modify-writes in flight, and fails unless at
some cycle the read-modify-writes in flight reach 96 less the slots held by
other work at that cycle.

In perf_throughput, 4,096 lines are read as 32-beat bursts from 16 segments
whose descriptors are cached, with the DRAM model at 40 cycles. The steady
window starts after the first 256 lines and ends before the last 256, and
every cycle in it must carry one R beat.

In perf_nonblocking, 32 segments have a stored line and are pushed out of the
descriptor cache by eight set-mates each, and 16 other segments are cached
and clean. With the DRAM model at 500 cycles, one read of each of the 32
segments is issued, and after 100 cycles, when every miss has sent its fill,
one read of each cached segment follows every 8 cycles. Nothing queues ahead
of such a read, so the bound is the idle bound of the Interface specification
(section 3.4), and a read that waits for a fill takes more than twice the
DRAM latency.

In perf_recomp_read, 256 segments carry background lines that 96 random reads
keep busy, with scrub every 16 cycles and the DRAM model at 80 cycles. Each of
four segments of 32 raw lines gets ten shrinking writes, which leave 70 holes
against a threshold of 64. When recompaction writes the segment's first burst,
a read of one of its other lines is issued on an ID of its own. The test fails
when no read arrives while bursts of the segment are still being rewritten.

In perf_recomp_read_buffer the load, scrub and DRAM model are those of
perf_recomp_read. Each of six trials takes two segments of 32 raw lines. Two
lines of the waiting segment first shrink to one granule, which leaves 14
holes, below the threshold. Ten lines of the holding segment then shrink, and
when the holding segment's recompaction makes its first burst read, line 0 of
the waiting segment is written raw. It no longer fits in the segment's four
chunks, so it parks and its recompaction waits for the buffer. A read of the
same line follows at once and waits behind the parked write. The read must
return the grown line, and the test fails when no trial rewrites bursts of
both segments after the read arrives.

perf_worst_read_dirty (rows on seeds 1 to 4) measures the same limit with
misses that evict dirty descriptors. With RECOMP_THRESHOLD 1, SCRUB_INTERVAL 4
and the DRAM model at 80 cycles, init takes CAPACITY 2,880 and 1,024 chunks.
The 768 segments that fall on sets 0 to 63 of the descriptor cache, 12 a set,
are used: line 0 of the even ones of each set is written raw, and in every
sixth written segment line 1 is written as one granule and zeroed, which
leaves holes. Line 2 of each of the 768 segments is read once with 128 in
flight and no flush, so the written descriptors stay dirty in the cache. Then
600 reads of line 0 of random segments of the 768 run with 128 in flight on
distinct IDs. The test fails when a read takes more than 400 cycles from AR to
its first R beat, when a read's data is wrong, and when no descriptor
write-back leaves during the measured reads, since the test would then not
measure its case.

In perf_worst_read the hot set is 1,024 segments and the cold reads go to the
rest of 64 MiB. Scrub runs every 16 cycles, recompaction is enabled with a
threshold of 4 holes, and every 64th read is preceded by shrinking writes to
its own segment, so recompaction works on the segments being read. The
prefetcher runs in the full build.

2.6 Design-review and corner cases
----------------------------------

The tests of the design-review findings and of the requirements' corner cases
are listed in the following table.

==========================  ==========================================================================================
Test                        Case
==========================  ==========================================================================================
review_grow                 Finding 1: 32 lines of 5 granules, one per burst, then lines rewritten raw
review_stack_empty          Finding 3: every chunk in use, growing writes parked up to the write cap, reads pass,
                            deallocate releases every parked write
review_flush_parked         Finding 4: flush with parked writes and reads in flight
review_parked_reads         Finding 32: every chunk in use and a growing write to line P parked, then 200 reads on
                            four IDs, alternately of P and of 8 other lines. All must complete with P's parked data
                            or their own line's data within 10,000 cycles while the write stays parked. Then 40
                            more reads of P are issued and segment 2 is deallocated, so the write is unparked while
                            reads of P are open. The write must complete OKAY, every read must return P's data, and
                            P reads back written. On the earlier RTL 100 of the 200 reads stayed open. The test
                            prints the reads taken from the parked slot and the picks dropped because the write left
                            the park (102 and 1 in ``make test``). Also run in Verilator (review_parked_reads_vlt)
review_read_behind_write    Reads of a line issued 0 to 200 cycles after a full-line write and after a partial
                            write of it, with DRAM writes slowed. Each read must return the newest older data, and
                            a younger write after the read must not be visible to it. Every read issued while its
                            write is open must finish before that write's B, so the test fails on a design whose
                            reads wait for the write's burst (row verif_review_read_behind_write)
review_desc_scrub           Finding 5: permanent correctable fault on a dirty descriptor while scrub runs
scrub_release_walk          Findings 28 and 29: descriptor table at DRAM address 0, a whole-device fault on device 3
                            of every rank, reads at 300 cycles and SCRUB_INTERVAL 4, while the host empties half of
                            16 segments, refills others and deallocates two, with a flush after each round. Scrub
                            reads the descriptors stored before each round. The test counts fix-ups that reach the
                            descriptor cache after their chunk was released and fails when there is none. It reached
                            the case 259 times, and on the earlier RTL every one of them rewrote a burst of chunk 0
tp_buffered_read_load       Reads of lines whose older writes are in the write buffer while the host allocates a
                            slot in nearly every cycle. Each read must be taken within 3 cycles of its allocation
                            and return the write's data, and reads of 8-line bursts within 2 + 3n + w cycles
sm2_write_lock_buffer       A growing write triggers a recompaction of its segment while another segment's
                            recompaction holds the buffer, then reads of the first segment's other lines on two IDs.
                            Data and per-ID order must hold and the reads must finish before the repack
sm2_threshold_read_demand   32 reads kept in flight on a segment past its hole threshold. The candidate must be
                            handed back at most twice and lock within 1,034 cycles of its first take, with the data
                            checked by the reference model
pf_table_bounds             A descending stream from a low segment and an ascending one to the top of a small
                            CAPACITY. No downstream read may leave the descriptor table, no error may be logged
review_second_pass          Finding 7: partial write to a line, then a younger full write in its burst
review_rmw_loop             Finding 8: 60 % partial writes on small lines with heavy downstream backpressure
review_write_cap            Finding 9: 64-line write burst with a same-line 64-line read burst of another ID at the
                            write cap, in both builds
review_long_write_32        Finding 9: 256-beat INCR write of 16-byte beats in the 32-tracker build
perf_write_streams          Finding 10: eight interleaved write streams against one stream of the same lines
perf_worst_read             Finding 11: recompaction on the segments being read
review_empty_segment_loop
                            Redesign finding 12: a zero write that empties a segment and a full write of another line
                            of it, in both orders, with 0 to 3 idle cycles between their AWs. Raw writes to another
                            segment then take chunks, and the line must keep its data, its chunk must belong to its
                            own segment only, and FREE_CHUNKS may fall by the other segment's two chunks at most
review_mark_moved           Redesign finding 14: a group of line L whose slowed read finds neighbour N uncorrectable.
                            N is rewritten raw, so it moves to the tail, or zero, after the group's look-up and before
                            its mark, in four runs with 20 to 240 cycles after the group's read. N must read OKAY with
                            its new data and its bit must be clear at the next flush
review_mark_moved_failed
                            Redesign finding 14 with device 3 of the burst's rank marked failed: in two runs N stays,
                            and reads of N and of two other lines of the burst reach the block after the group's
                            look-up and before its mark. N answers SLVERR and is marked, the other lines answer
                            OKAY with their data. The test prints how many of the reads answered after G1's write,
                            since a read may pass a rewrite of its burst. Two more runs move N or zero it, as in
                            review_mark_moved
corner_grow_recomp          Growing write with the free stack empty and recompaction of its segment pending
err_poison_partial          Partial write beside an uncorrectable neighbour
fault_dev_failed            Device marked failed while rewrites are in flight
corner_rh_writeback         Descriptor write-backs to a row at RH_THRESHOLD while the refresh port is held off
corner_flush_traffic        Six flushes under random traffic
dc_dealloc_lists            Finding 23: every host slot holds a read or write of a fresh segment, each a miss at a
                            read latency of 300 cycles, while 16 uncached segments of two chunks are deallocated.
                            The lists must hold more than TRACKERS entries during the deallocate, which must end
                            within 20,000 cycles. Every host request answers OKAY, FREE_CHUNKS rises by 32 less
                            one chunk for each write, the lines and the deallocated segments read back, and the
                            chunks audit, in both builds
==========================  ==========================================================================================

The requirements give no write-stream rate, so perf_write_streams checks the
finding itself and sets no customer target. It writes 256 fresh segments as one
stream of 32-beat bursts, then the same number of lines as eight streams that
take turns (segments 256 apart), on the same settings. It prints both rates in
lines per cycle and fails when eight streams reach less than half the rate of
one stream, which is the loss the finding describes.

Finding 28 is also checked in the descriptor cache's unit test (desc_cache_unit),
which sends a scrub fix-up of a burst whose chunk index holds chunk 0 and
fails unless the fix-up is taken and no burst op leaves on the scrub slot
within 40 cycles.

2.7 Protocol-model cases
------------------------

Each counterexample of the protocol models becomes one directed test, listed
in the following table. A case that depends on the time of an internal event
is swept over a range of cycles, one run per cycle, and every run is checked.
Segments meant to share a descriptor set are taken DESC_ENTRIES / 8 segments
apart, which assumes that the set index is the segment number modulo the
number of sets. The reference model checks every read and the final image as
in the other tests.

================================  ==================================================================================
Test                              Stimulus and checks
================================  ==================================================================================
protocol_park_unpark_race         Chunk range of 4, all held by segments A, B and C. A growing write of A parks,
                                  a growing write of B follows, and the deallocate of C (two chunks) is written 0
                                  to 12 cycles after B's AW. Both writes OKAY, PARKED back to 0 within 2,000
                                  cycles, both lines read back, free plus held chunks equal the range
protocol_flush_recomp_lock        One hole in segment A, its descriptor pushed out by 12 set-mates, then
                                  RECOMP_EN set and a read of A 0 to 11 cycles later, and a flush at once. Flush
                                  done within 5,000 cycles, read OKAY, a second flush writes nothing, and A is
                                  repacked in at least one run
protocol_recomp_grant_order       Line 0 grows from burst 0 to burst 2 with RECOMP_EN set, then a read of line 0
                                  0 to 12 cycles after its B with downstream AR held for 8 cycles. The read
                                  returns the written data, so does a read after the repack, and A is repacked
                                  in at least one run
protocol_desc_victim_update       A flushed and read, so that it is the one valid way of its set, then seven
                                  set-mates filling at a read latency of 160 cycles, then a shrinking write of A
                                  line 1 after the last mate's AR and a read of B (miss) 0 to 15 cycles after it.
                                  Sets are taken as in protocol_desc_stale_hit. Line 1 of A reads the written
                                  data and A's stored descriptor has the new code. A probe of the pipeline must
                                  find, in at least one run, B's miss at the compare stage in the cycle after A's
                                  update with the mates owning every other way
protocol_desc_stale_hit           A flushed and read, so that it is the one valid way of its set, then seven
                                  set-mates filling at a read latency of 160 cycles, then a write of B (miss) and
                                  a zero write of A line 0 back to back, 0 to 15 cycles after the last mate's AR.
                                  Each run takes a new set, with set steps that grow by one, so the prefetcher
                                  confirms no stride. A control run without B reads A while the mates fill and
                                  must find it cached. Line 0 reads zero, line 1 keeps its data, A's stored line
                                  0 is zero, and B takes A's way in at least one run
================================  ==================================================================================

The two descriptor victim tests were run on copies of the RTL that carry the
fault of their rule in the Protocol Models document (section 6.1). With the
updated way kept out of the write buffer for one cycle after the update stage
is loaded (rule 4), protocol_desc_victim_update fails in the run that reaches
its case, because A's stored line 1 keeps code 7, and the descriptor cache's
victim assertion fires. With a way taken by a miss still counted as valid by
the compare stage in the next cycle (rule 5), protocol_desc_stale_hit fails in
all 16 runs, because A's stored line 0 keeps its old code.

Where the case text places raw lines two to a burst, which the storage format
does not allow, the tests use lines of two granules (code 2) instead, and the
recompaction cases use layouts whose repack changes the tail, so that the
image shows that recompaction ran.

2.8 Liveness cases
------------------

The liveness cases of the third design review and the retry of a write that
starts a recompaction each have one directed test, listed in the following
table. Every test has a reach check, which fails the test when the case it was
written for did not occur, and every wait in it is bounded in cycles.

=======================  ==========================================================================================
Test                     Stimulus and checks
=======================  ==========================================================================================
live_dealloc_busy        Finding 23. Two ranges of 16 segments hold two chunks each and two sets of 64 segments
                         one chunk each, all pushed out of the cache by eight set-mates per set. In each of two
                         waves, with DRAM read latency 300 to 400, 384 reads and same-size writes of one set
                         are issued, and a deallocate of one range is written as soon as every host slot is
                         busy, or 250 cycles later. Each deallocate completes within 50,000 cycles, FREE_CHUNKS
                         rises by 32 at completion, every host request answers OKAY with the data the model
                         expects, and a chunk audit follows. The case is reached when every slot is busy and a
                         host descriptor fill is pending at the deallocate, and at least 8 of the 16 range
                         descriptors are read from DRAM for it. It runs in both builds (row with suffix
                         ``_32`` for the layout build)
dealloc_open_candidates  Finding 23 on segments in use. Two ranges of 16 segments hold raw lines 0 and 3 to 8 in
                         two chunks with lines 1 and 2 zeroed, so each has 16 holes and is a recompaction
                         candidate. The eight set-mates of two sets at a time miss together at 400-cycle DRAM
                         reads, in an order that no prefetch stream follows, which pushes them out of the cache,
                         and no range segment may still be cached after the set-up. With DRAM reads at 400
                         cycles, each wave issues a read of a fresh segment for every host slot but 8 and then a
                         read or a zero write on every other segment of its range, and writes the deallocate of the
                         range once all are accepted, in the second wave together with RECOMP_EN. The deallocate
                         completes within 50,000 cycles, FREE_CHUNKS at completion is 32 above its count before the
                         traffic (checked by the model too), every request answers OKAY, the range holds no chunk
                         after a flush and the chunks audit. Lines written into the first range between the waves
                         read back after its stale candidates have met RECOMP_EN. The case is reached when every
                         host slot is busy and the 8 range requests are open at the deallocate, and the descriptor
                         lists hold more than TRACKERS entries while it runs. It runs in both builds (row with
                         suffix ``_32``)
live_park_no_holes       Finding 24. A range of 4 chunks, segment A with raw lines 0 to 15 in two chunks (tail
                         128, no hole), B and C with one raw line each, RECOMP_EN clear. Line 16 of A is written
                         at five granules, parks and starts a recompaction. A zero write of line 0 then frees
                         burst 0. The parked write completes within 1,000 cycles of the zero write's B, line 16
                         reads back and lies at granule 120 with no third chunk. The case is reached when the
                         stack is empty, A's stored tail is 128 with two chunks, and the write is still parked
                         after RECOMP_BUSY has cleared
live_candidate_sweep     Finding 25. CAPACITY 64, threshold 16. Segments 8 to 23 hold six raw lines and 16
                         holes in one chunk, and a read of each is issued every 48 cycles at DRAM latency 200.
                         RECOMP_EN is set, and 2,000 cycles later zero writes of lines 0 to 3 give segment 2
                         (nine raw lines in two chunks) 32 holes. FREE_CHUNKS must rise by one, from segment
                         2's second chunk, within 40,000 cycles, and its stored tail must then be 40. The case
                         is reached when each busy segment has a read in flight in every cycle of the window
                         and none of their first two bursts is rewritten
live_recomp_retry        Write retry (Interface 4.4). Free stack empty, segment 0 with lines 0 to 3 at one granule
                         and lines 4 to 7 raw in its one chunk. Line 8 grows from zero to raw and starts the
                         repack, which leaves room for three raw lines. Lines 9 to 11 grow the same way 0, 4, 12
                         or 30 cycles after the repack's first DRAM read. Line 8 completes OKAY within 1,000
                         cycles of its AW. The write left without room must be parked, with at most 8 DRAM
                         writes in the next 2,000 cycles, and a deallocate of one segment then releases it
                         within 5,000 cycles. All four lines read back. The case is reached when, in at least
                         one run, a write of lines 9 to 11 is accepted between the repack's first read and
                         its rewrite of bursts 0 to 4
live_log_dev_failed      Finding 26. Device 3 of subchannel 0, rank 0 fails on every burst, CORR_LIMIT is the
                         device's count plus 4, and six raw lines of that rank are read with their R beats held
                         and let go together. The DEV_FAILED record directly follows the CORRECTED record of
                         its burst, and the log holds seven codec records. The case is reached when two more
                         corrected bursts return within two cycles after the one that reached the limit
live_log_pop_full        Finding 27. Sixteen corrected reads fill the log, and a seventeenth is held in the DDR5
                         model and let go from 16 cycles before to 8 cycles after the LOG_POP write starts, one
                         run per cycle. Every run either keeps the record (16 records, OVERFLOW clear, no
                         LOG_OVERFLOW interrupt, the record drained last) or drops it with the interrupt (15
                         records). No run drops it after an earlier run kept it, and the run whose record is
                         offered in the cycle in which the pop is accepted keeps it. The case is reached when
                         such a run exists
=======================  ==========================================================================================

The deallocate bound covers 16 range fills and 64 host fills served one after
another at 400 cycles, with one write-back of 150 cycles per range segment
(34,400 cycles). The retry bounds of live_park_no_holes and live_recomp_retry
allow three times the 320 cycles that the Design Review (section 3) gives for
the repack of a full segment, which is more than a segment of 15 or 8 live
lines needs at DRAM latency 40. The sweep bound allows each of the 64
segments below CAPACITY a descriptor fill at 200 cycles and such a repack
(33,280 cycles).

The outcomes checked are those of the Interface specification: section 4.4
for the retry placed ahead of the requests that arrived during the repack,
section 6.4 for a write that waits for a chunk being parked and counted in
OCCUPANCY.PARKED, and section 5.5 for the error log.

Two reach checks read internal state. live_dealloc_busy counts the busy host
slots through the tracker pool's slot phases, which the progress checker
already connects. live_log_pop_full takes the cycle in which the codec offers
a record from a read-only probe bound into mcc_regfile
(``dv/tb/mcc_tb_probe.sv``), which only marks the run of the case. Its sweep
moves the offer one cycle at a time from 12 cycles before to 11 cycles after
the pop's handshake, so it also contains the cycle in which the pop takes
effect inside the register file, whatever that latency is.

A growing write whose repack moves no line but lowers the tail has three rows,
each bounded at 1,500 cycles from the write to its OKAY B, with the data of
every line checked afterwards. grow_tail_lowered writes lines 0 to 31 of a
segment raw, rewrites line 31 as one granule in place, and writes it raw
again, also with the descriptor flushed first, with other lines shrunk in
place, and with three growing writes of which line 31 is the first or the
last; after a flush the descriptor must hold line 31 grown in place at offset
248. grow_tail_lowered_empty does the same with the free stack empty, on a
segment of 8 raw lines in one chunk and on a two-chunk range, and the write
must complete without a chunk from another segment. grow_tail_lowered_zero
zeroes the last line of a full segment and writes it again, raw, as one
granule, after another line shrank, and on a one-chunk segment with the stack
empty.

2.9 Commands that meet
----------------------

Each case of the Interface specification's commands that meet (section 6.6)
that has an outcome has one test, listed in the following table. The tests
share one set-up. Segments 0 to 23 hold nine raw lines in two chunks each and
are pushed out of the cache by eight set-mates per set, and segments 64 to 127
hold one raw line each. Before a flush, line 0 of each of segments 64 to 127 is
rewritten at another size, which dirties 64 descriptors without taking a
chunk. The commands run with DRAM read latency 300 to 400 and write latency
300, so each lasts several hundred cycles, and each wait is bounded at 50,000
cycles. A reader of IRQ_STATUS clears every FLUSH_DONE and DEALLOC_DONE it sees
and counts them, and 3,000 cycles after the last expected one STATUS must show
no command busy and the counts must be exact. Two events of one kind less than
one register read and write apart would count once. The reference model checks
the data of every read, FREE_CHUNKS at every chunk audit and that each counted
interrupt answers one command.

======================  ==========================================================================================
Test                    Stimulus and checks
======================  ==========================================================================================
live_cmd_flush_twice    A flush, and FLUSH written again at once and 200 cycles later. One FLUSH_DONE per flush,
                        the dirty descriptors in DRAM when it is raised, and a chunk audit. The case is reached
                        when STATUS read after the second write shows FLUSH_BUSY
live_cmd_dealloc_twice  A deallocate of segments 0 to 15, and DEALLOC written again at once. One DEALLOC_DONE,
                        FREE_CHUNKS 32 higher at completion, segments 0 to 15 read zero and 16 to 23 their
                        data, and lines written into the range afterwards stay. The case is reached when STATUS
                        read after the second write shows DEALLOC_BUSY
live_cmd_dealloc_regs   A deallocate of segments 0 to 15, with DEALLOC_FIRST and DEALLOC_COUNT rewritten to 16
                        and 8 while it runs. It frees 32 chunks and segments 16 to 23 keep their data. A second
                        DEALLOC then frees segments 16 to 23 (16 more chunks), with one DEALLOC_DONE each and
                        every stored descriptor of segments 0 to 23 empty after a flush. The case is reached
                        when STATUS read after the register writes shows DEALLOC_BUSY
live_cmd_flush_dealloc  Three runs, each with 64 dirty descriptors and a deallocate of eight segments: FLUSH and
                        DEALLOC in one write, FLUSH written while DEALLOC_BUSY, and DEALLOC written while
                        FLUSH_BUSY. One FLUSH_DONE and one DEALLOC_DONE per run, FREE_CHUNKS 16 higher, the
                        range reads zero, the dirty descriptors are in DRAM, and after one more flush the
                        range's stored descriptors are empty. The case is reached when STATUS, read after the
                        last command write, shows the command written first still busy, or both after the
                        single write
ifc_cmd_refused         Four runs on segments 0 to 15, one raw line each: INIT written while FLUSH_BUSY, INIT
                        written while DEALLOC_BUSY of segments 0 to 7, FLUSH and DEALLOC written while INIT_BUSY,
                        and INIT, FLUSH and DEALLOC in one write. Init never starts in the first two runs. STATUS
                        shows only INIT_DONE once the command completes, no INIT_DONE interrupt is raised, the
                        lines keep their data (segments 0 to 7 read zero after the deallocate), FREE_CHUNKS is
                        unchanged after the flush and 8 higher after the deallocate, and a chunk audit holds 16
                        chunks. In the last two runs no FLUSH_DONE or DEALLOC_DONE is raised, FLUSH_BUSY and
                        DEALLOC_BUSY stay clear and FREE_CHUNKS reads its value after the first init. The case
                        is reached when STATUS read after the second command write shows the first command busy.
                        A fifth run writes DEALLOC while DEALLOC_BUSY of 8 segments that are not cached. After
                        each refused case IRQ_STATUS.CMD_REFUSED is set, and after each started command it is
                        not. Writes of other bits or of 0 keep it, writing 1 clears it, and it drives the
                        interrupt line when enabled
======================  ==========================================================================================

INIT written while IDLE is clear and no command is busy is tested by
init_in_flight (rows ``verif_init_in_flight`` on seeds 1 to 3, on the build
without the optional units, and as a Verilator row, which covers the bin
cover_command.command_x_traffic.init_x_busy). With the DRAM model at 20 cycles,
init with CAPACITY 40 and 200 chunks and 60 random writes, 24 requests go back
to back, a third of them reads of six segments kept out of the writes so that
they miss the descriptor cache, and CTRL is written with INIT 5 to 25 cycles
after the first of them. A second phase fills an 8-chunk range, parks four
growing writes and writes INIT while they are parked. Each phase fails unless
init completes, every request and parked write is answered within 8,000
cycles of the INIT write, requests taken more than 4 cycles after it are
answered SLVERR, STATUS.IDLE returns with PARKED at 0, and writes and reads
after init match the testbench's copy and the reference model, which treats
the lines of requests in flight at the INIT as unknown.

2.10 Requests that meet
-----------------------

Each case of the Interface specification's requests that meet (section 3.3)
is checked by the tests in the following table. In the top-level tests the
reference model checks every response and the data of every read, and the unit
tests check their cases with scoreboards of their own. The host port's unit
test checks that no AR or AW is accepted while the port is held, which is how
a flush and a deallocate stop the host. A case marked none has no test that is
known to reach it.

==================================================  =================================================================================
Case                                                Tests
==================================================  =================================================================================
Two writes to one line, any IDs                     ordering
Read whose AR follows the B of a write to its line  ordering, bringup_line
Read and write of one line outstanding together     ordering
Two reads of one line                               ordering
Different lines in one storage burst                ordering, review_second_pass
Different lines of one segment                      ordering, review_grow
Partial write and a request to its line             ordering, bringup_partial
Read of a line whose burst is being rewritten       poison_read_unmarked, mark_rewrite
Write of a line that a rewrite writes poisoned      poison_mark_rewrite, mark_rewrite
Same ID, different lines                            ordering, many_ids
Read and write with the same ID                     ordering
Bursts that overlap on several lines                ordering
A WRAP burst that returns to its first line         bursts
FIXED write burst                                   bursts
Request to a line behind a parked write             review_flush_parked_line, review_stack_empty
Request to a segment under recompaction             perf_recomp_read, perf_recomp_read_buffer, protocol_recomp_grant_order
Read of a line whose write is parked                review_parked_reads, tracker_pool
Read of a line whose full-line write is pending     review_read_behind_write, tracker_pool
Read behind a partial write not yet merged          review_read_behind_write
Write to a line after a read of it                  release_read_age_stall
Write that fails after a read took its data         release_write_fail_read
Write, or a read behind it, to a parked line        review_flush_parked_line, review_stack_empty
Request to a burst that scrub rewrites              release_scrub_promote
Request whose descriptor a prefetch is fetching     review_prefetch_promote
Request whose descriptor is being written back      desc_cache_unit, protocol_desc_victim_update, meet_desc_writeback
Request during init                                 release_init_requests
Request during a flush                              host_port, corner_flush_traffic, meet_flush_dirty
Request during a deallocate                         host_port, dc_dealloc_lists, meet_dealloc_traffic
Request while ENABLE, CAPACITY or init changes      release_enable_clear, meet_enable_toggle, meet_capacity, and host_port for init
Request in the first cycle after reset              reset_traffic
==================================================  =================================================================================

The outcomes of register writes that meet running work (Interface section
5.3) and the meeting cases of the error log, the deallocate, the free stack
and scrub (sections 5.5, 6.3, 6.4 and 6.5) are checked by the tests in the
following table.

================================================  =============================================
Case                                              Tests
================================================  =============================================
CTRL.ENABLE cleared                               release_enable_clear, meet_enable_toggle
CTRL.SCRUB_EN cleared                             scrubber_enable, without the resume
CTRL.RECOMP_EN cleared                            release_recomp_en_clear
RECOMP_THRESHOLD changed                          release_recomp_threshold
SCRUB_INTERVAL changed                            release_scrub_interval
CORR_LIMIT written at or below a device's count   release_corr_limit_low
Error log head while records arrive               regfile, for a log that holds records
Read of a range accepted before its deallocate    dealloc_open_candidates, meet_dealloc_range
Chunks taken by writes during a deallocate        dc_dealloc_lists
Fewer returned chunks than retried parked writes  recomp_grow_starve, protocol_park_unpark_race
Write that parks as a chunk returns               protocol_park_unpark_race
Scrub while a newer descriptor is cached          release_scrub_stale_desc
================================================  =============================================

2.11 Release checks
-------------------

The release checks test outcomes of the Interface specification where
requests meet that no earlier top-level test checked, and the register
header. They are listed in the following table. Each top-level test also has
the reference model check every response and the DRAM image, and each has a
reach check that fails it when its case did not occur.

===========================  ==========================================================================================
Test                         Stimulus and checks
===========================  ==========================================================================================
release_regs_header          Kind py. Every register's offset, reset, count and stride and every field's position,
                             width and reset value agree in the C header, the register map, the register package and
                             the Interface tables of sections 5.2 and 5.3. The ID register reads the identifier and
                             version that its description states (version 1.0)
release_read_age_stall       Section 3.4 oldest first and section 3.2 same-ID order. The DDR5 model takes no AR for
                             800 cycles while read A and 117 younger reads of raw lines wait, one every 6 cycles, and
                             every sixteenth has A's ID. A write of A's line follows 100 cycles after A and a read of
                             it 50 cycles later. A waits more than 512 cycles, returns its line as before the write,
                             is the first host read issued downstream after the stall, and returns before every
                             younger read of its ID. The later read returns the written line
release_read_age_order       The same run, and the reads that waited at the end of the stall must be issued in the
                             order in which they were accepted
release_read_age_flow        Section 3.4. A's descriptor fill returns 1,600 cycles late while younger reads of cached
                             raw lines keep every slot busy and the DDR5 model takes about one AR in two. A waits more
                             than 512 cycles and more than 512 younger reads, and no younger read is issued between 64
                             cycles after the fill and A's data read. At least 8 younger reads wait with it
release_scrub_promote        Sections 3.3 and 3.4. In four trials one device of a raw line's burst fails, and as the
                             scrub read of the burst returns, the DDR5 model stops taking ARs. A full-line write of
                             the line and then 24 younger reads follow, and the model takes ARs again 300 cycles
                             after the write. Where the rewrite holds the burst first (its write carries the old line
                             after a read of the burst), that read leaves before every younger host read, the write
                             completes OKAY and the line reads back as written
release_corr_limit_low       Section 5.3. CORR_LIMIT written to 4 below a device's count of 6, and to 3 equal to
                             another device's count. Neither device is marked, counted on or raises DEV_FAILED in
                             the 200 cycles after the write, each is marked at its next corrected burst, and each
                             DEV_FAILED record directly follows the CORRECTED record of that burst
release_scrub_interval       Sections 5.3 and 6.5. With no host traffic, a shorter interval written 200 cycles into a
                             wait of 3,000 gives the next scrub read at 600, one written after it has passed gives the
                             read within 8 cycles of the write's response, and a longer one holds the read to 5,000,
                             each with the spacing's offset measured at 3,000
release_init_requests        Sections 3.3, 6.1 and 8. Init runs again over 2,048 segments after lines were written.
                             Each read and write pair answered before a STATUS read that still shows INIT_BUSY is
                             SLVERR, no downstream command of the init run touches the chunk range, and the lines
                             read zero afterwards
release_recomp_en_clear      Sections 4.4 and 5.3. Segment 2 holds raw lines 0, 4 and 5 with 24 holes below a tail of
                             48, a candidate. A read of line 0 returned 3,000 cycles late is in flight while RECOMP_EN
                             is set and cleared 500 cycles later. No burst of the segment is written until 3,000
                             cycles after the read, and the stored tail stays 48. RECOMP_EN set again repacks it to a
                             tail of 24 within 10,000 cycles, and every line reads back
release_recomp_threshold     Section 5.3. The same candidate, with RECOMP_THRESHOLD raised to 32 before RECOMP_EN is
                             set, is left as it is for 5,000 cycles, and again after the threshold is lowered to 8
                             with no update of the segment. A zero write of line 5 then leaves 32 holes, and the
                             segment is repacked to a tail of 16 within 10,000 cycles with every line read back
release_write_fail_read      Sections 3.3 and 8. In four trials a raw line is written again at its size while the
                             DDR5 model answers writes after 300 cycles and the burst's next write with SLVERR, and a
                             read of the line follows 20 cycles after the AW. The read returns the new line OKAY
                             before the write's B, the write gets SLVERR, and the log holds DS_RESP records of
                             sources 0 and 1 for the burst
release_nrr_hold             Section 7. RH_THRESHOLD 16, the refresh port held. Eighteen reads of raw line X and forty
                             reads of raw lines in other rows, at most eight a row. Every other read completes while
                             reads of X wait and X's request is on the port. RH_CLEAR_INTERVAL cut to 1,000 ends the
                             window and two more pass with the request unchanged and the reads of X held. After the
                             port takes it every read returns its line, and STAT_RH_REQUESTS equals the requests taken.
                             A monitor fails the test when o_nrr_valid falls or its fields change before ready
release_irq_clear            Sections 5.1 and 5.4. A corrected burst sets IRQ_STATUS.CORRECTED with the source
                             disabled and o_irq low. o_irq follows IRQ_ENABLE while the bit is set, a write of 0 to
                             the bit leaves it, a write of 1 clears it and drops o_irq, and the next corrected burst
                             sets it again
release_rh_threshold         Section 7. The refresh port takes every request at once. RH_THRESHOLD 32 starts a
                             window in which 20 reads of one raw line raise no request. RH_THRESHOLD 24 ends it, the
                             next 23 reads raise none and the 24th raises exactly one
release_scrub_stale_desc     Section 6.5. Segments 1 and 2 hold one raw line each and are flushed, then segment 1's
                             line is written zero, so DRAM keeps its old descriptor and its chunk is free. One device
                             of both bursts reads wrong. After the scrubber has read both, segment 2's burst has been
                             rewritten and segment 1's has not, and both lines read back
release_enable_clear         Section 5.3. A read burst of 256 raw lines and a write burst of 256 raw lines over empty
                             segments are issued together, and ENABLE is cleared after 64 read beats. The read's
                             lines are OKAY with their data up to one line and SLVERR after it, the write's lines
                             read back written up to one line and zero after it, both kinds occur in each, and the
                             write gets SLVERR
release2_port_check_fires    Section 2.12. After init, traffic and a flush, with the port idle, eight faults are planted
                             in the port check's own view (write after write in the chunk range and the table, read
                             against write on the stack and on the table without scrub, the descriptor of segment
                             2^29 - 1, the one at CAPACITY and the burst below DESC_BASE) and each must be reported,
                             while five legal cases must stay quiet
release2_irq_event_clear     Section 5.1. CORRECTED events from reads of a raw line with one failing device. The lag
                             from the R beat to the bit and from a register write to its effect are measured on
                             o_irq, and the clearing write of IRQ_STATUS is then swept one cycle at a time across 17
                             reads. An event before the clear leaves the bit clear, one in its cycle leaves the bit
                             set with o_irq never falling, and one after it sets the bit again after one fall
release2_stat_clear_event    Section 5.6. The same sweep with a STAT_CLEAR write: STAT_CORRECTIONS reads 0 for an
                             event before or in the cycle of the clear and 1 after it. The count is taken to land in
                             the cycle of the IRQ_STATUS bit and STAT_CLEAR to act with the delay of an IRQ_STATUS
                             write, because the ports show neither
release2_dev_corr_saturate   Section 5.6. Device 6 reads wrong on every burst of subchannel 0, rank 0, CORR_LIMIT is
                             0, and reads of raw lines there with up to 96 open give 65,600 corrected bursts.
                             DEV_CORR[6] reads 65,535, STAT_CORRECTIONS reads 65,600, FAILED stays zero, and 64 more
                             corrected bursts leave DEV_CORR[6] at 65,535
===========================  ==========================================================================================

The release tests run in ``make test`` on seed 1 (section 7 gives the last
full run), and release_read_age_stall, release_read_age_order,
release_read_age_flow, release_scrub_promote, release_corr_limit_low,
release_scrub_interval and release_init_requests were also run alone on seed
2. release_read_age_order failed until host line reads were offered
downstream oldest first, and release2_dev_corr_saturate failed on the port
check until descriptor prefetches were kept inside the descriptor table. They
run in the simulator only, so they add no coverage. The case of the Interface
specification that still has no top-level test is STAT counters that wrap:
2^32 events of one kind cannot be reached in simulation, and the ports give no
way to preset a counter. For release_enable_clear the reference model accepts
SLVERR, with a NOT_INIT record, on any line of a burst that ENABLE was
cleared during, and it takes the content of a write burst answered SLVERR as
unspecified, so the test itself checks the order of the lines.

2.12 Downstream port check
--------------------------

``mcc_port_check`` runs in every top-level test, also on the synthesized
netlist, and watches the ports only. It learns CAPACITY, DESC_BASE,
STACK_BASE, CHUNK_FIRST, CHUNK_LAST and CTRL from the writes on the register
port, and the downstream commands from their handshakes. A write is
outstanding from its AW handshake to its B, and a read from its AR handshake
to its last R, each matched by ID in order. Its checks are listed in the
following table.

=====================  ==============================================================================
Check                  Fails when
=====================  ==============================================================================
Write after write      an AW is taken for a burst that has a write outstanding
Read against write     a command is taken for a burst that has the other kind outstanding, on the free
                       stack, or in the descriptor table while CTRL.SCRUB_EN has not been set since
                       reset
Address range          after the first write of CTRL.INIT, an AR or AW address lies outside the
                       descriptor table (DESC_BASE, 64 bytes per segment below CAPACITY), the free stack
                       (STACK_BASE, 4 bytes per chunk of the range in whole bursts) and the chunks
                       CHUNK_FIRST to CHUNK_LAST, as programmed at the time
=====================  ==============================================================================

The Interface specification (section 2.5) lets scrub reads and line reads
that meet a rewrite overlap a write. The port cannot tell those from other
reads, so a read against a write is not checked in the chunk range, nor in the
descriptor table once scrub was enabled. A response and a command at the same
edge count as not overlapping.

With the port check in place, 83 existing top-level rows were run on seed 1
with ``dv/run_tests.py --jobs 2``: the random, perf, scrub, recompaction,
flush, deallocate and init rows and others of the verif suite. 17 failed on
the address check alone, from descriptor prefetches below segment 0 and at or
above CAPACITY and from a deallocate that zeroed a segment at CAPACITY
(scrub_release_walk). Both were fixed in the RTL, and those 17 rows and the
deallocate rows pass with the check. Every top-level row runs with it in
``make test``. The exclusivity checks have not fired on the present design. That
they can fire is shown by release2_port_check_fires, which plants each fault
in the check's own view, because the testbench cannot make the block issue
such a command without a change to the RTL. That test does not drive the
faults through the port signals.

2.13 Marks against descriptor reads
-----------------------------------

These tests make a poison mark while a read or a write of the marked
segment's descriptor is outstanding, in each way that the Interface
specification lets the two meet. Each row runs on seeds 1, 2 and 3
(``verif_race_*_seed1`` to ``_seed3``), and each test makes eight runs on
eight segments A. The segment and the mark are the same in every test. Burst
0 of A holds M (line 0, code 3), N (line 1, code 3) and L (line 2, code 2),
burst 1 holds R (line 3, raw) and burst 2 holds Z (line 4, code 1). A write of
L forms a group whose read of burst 0 is held 1,600 cycles. A bus error on that
read marks M and N, and an uncorrectable N marks N alone. The DDR5 model holds
chosen reads of A's descriptor by 100 to 400 cycles and answers chosen
descriptor writes 100 to 400 cycles late, each figure drawn from the seed. In
these tests a read returns the burst as it was at its AR, the older of the two
contents that section 2.5 of the Interface specification allows for a read
that overlaps a write. The tests are listed in the following table.

====================  ========================================================================================
Test                  Stimulus
====================  ========================================================================================
race_mark_stream      A is pushed out of the cache and a stream on A - 3, A - 2 and A - 1 probes A, with the
                      read of A - 1 swept from 150 cycles before to 200 after the group read lands. The
                      stream then reads R and the empty A + 1. Bus-error mark
race_mark_demand      A is pushed out and a read of R misses from the fill's hold plus 20 cycles before to
                      about 15 cycles after the group read lands, so the mark meets A's outstanding fill.
                      Uncorrectable N
race_mark_writeback   A is made dirty by a write of line 9, its descriptor writes are answered late, and
                      eviction pressure starts from 900 to 130 cycles before the group read lands, so the
                      write-back of A is outstanding when the mark needs A's descriptor. Bus-error mark
race_mark_flush       A is dirty, its descriptor writes are answered late, and a flush starts from 420 cycles
                      before to the landing of the group read. Uncorrectable N
race_fill_writeback   After the mark, A is dirty, its descriptor writes are answered late and its next read is
                      held. Eviction pressure pushes A out while reads of M and R keep coming, so a fill of A
                      is wanted while the write-back that carries the marks is outstanding. Bus-error mark
====================  ========================================================================================

After the race, each run checks the following through host reads. M, N and
L are lines whose only write completed long before the fault, so their
outcome is decided by the stimulus alone.

* Every marked line answers SLVERR and reads no DRAM, and every other line of
  A returns the data of its last write.
* L reads back correct with device 4 wrong in every codeword of burst 0. The
  device check then passes only when the poisoned codewords of the marked
  lines are left out of it (Interface specification, section 4.8), so a lost
  mark fails here even where the poisoned codeword alone would still answer
  SLVERR.
* The same checks run while A is cached, after a flush, and after A is pushed
  out by writes to 20 other segments and 12 set-mates and read again from DRAM.
  A run fails when that eviction leaves A's descriptor unread.
* The poison mask stored after each flush equals the mask that the fault
  decides. In race_mark_flush the flush that meets the mark must already store
  N's mark, because it waits for L's slot and L's burst is written with N
  poisoned before the slot frees (sections 4.8 and 6.2).
* During the eviction in race_fill_writeback, every read of M answers SLVERR
  without a DRAM read and every read of R its data.

The port check (section 2.12) checks the other side in each run. A fill, a
prefetch or a mark's read issued to A's descriptor while its write-back is
outstanding fails as a read against a write, and a write-back issued while a
read of it is outstanding fails as a write against a read. The reference model
follows every mark as section 1.3 gives. Each test fails unless the race was
reached in at least one run, with the conditions in the following table.

====================  ========================================================================================
Test                  Race reached when
====================  ========================================================================================
race_mark_stream      a prefetch was issued and two or more reads of A's descriptor were issued after the stream
                      was armed, one of them outstanding within 20 cycles after the group read landed
race_mark_demand      a read of A's descriptor was outstanding within 20 cycles after the group read landed
race_mark_writeback   a write of A's descriptor whose B came 100 cycles or more after its W was outstanding within
                      50 cycles after the group read landed
race_mark_flush       the flush started before the group read landed and a write of A's descriptor whose B came
                      100 cycles or more after its W was outstanding between the flush's start and 50 cycles
                      after the landing
race_fill_writeback   a host read of A was issued while a write of A's descriptor whose B came 100 cycles or
                      more after its W was outstanding, and A's descriptor was read again afterwards
====================  ========================================================================================

The rows were run on the current design with ``dv/run_tests.py --only
'^verif_race_' --jobs 2``, one run per row. Their results are listed in the
following table, with the runs of eight that reached the race.

====================  ==================  ==================  ==================
Test                  Seed 1              Seed 2              Seed 3
====================  ==================  ==================  ==================
race_mark_stream      pass, 6             fail, 6             fail, 6
race_mark_demand      pass, 7             pass, 7             pass, 7
race_mark_writeback   pass, 4             pass, 4             pass, 3
race_mark_flush       pass, 7             pass, 7             pass, 7
race_fill_writeback   pass, 8             pass, 8             pass, 8
====================  ==================  ==================  ==================

On seeds 2 and 3 race_mark_stream fails the port check once, in run 2 on
segment 56 (descriptor burst 0x04000038). A read of A's descriptor issued
after the stream probed A is held 368 cycles (343 on seed 3), the group read
lands, a second read of A's descriptor follows it, and the write of A's marked
copy is issued while the first read is still outstanding. That read then
returns the copy from before the mark. This is the open defect of the Known
Issues document (section 3). In every run of every row the host reads and the
stored poison masks matched the marks decided by the fault, and the reference
model found 0 mismatches, so no lost or wrong mark was seen. The two failing
rows are listed in ``dv/known_issues.txt``.

That the checks can fail was shown on three deliberately faulty copies of
the DDR5 model, built outside the repository and not committed, each run on
seed 1. The RTL was not changed. The copies are the following.

* Stale: a read of a descriptor burst returns the copy written before the
  last one.
* Dropped mark: a descriptor write that adds poison bits to a stored copy
  without them is answered OKAY and not stored.
* No holds: the holds of descriptor reads and the late write responses are
  ignored.

Their results are listed in the following table.

============  ===================  ===============================================================
Copy          Test                 Result
============  ===================  ===============================================================
Stale         race_mark_demand     17 errors. In all 8 runs N read DRAM after the fill and L
                                   answered SLVERR with device 4 faulty. 12 model mismatches
Dropped mark  race_mark_flush      49 errors. 20 stored masks wrong (the racing flush, the next
                                   flush and the last), N read DRAM after the fill in 7 runs, L
                                   answered SLVERR in 6 and line 9 returned wrong data in 7. 44
                                   model mismatches
No holds      race_mark_writeback  Race not reached in any run. Before the reach condition asked
                                   for a held response, the same copy reached it in 1 run of 8
No holds      race_fill_writeback  Race not reached in any run. Before the reach condition asked
                                   for a held response, the same copy reached it in 8 runs of 8
============  ===================  ===============================================================

The port check's read against write on the descriptor table has not fired in
these rows, and its firing is shown only by the planted faults of
release2_port_check_fires (section 2.12). The reads of M and R during the
eviction in race_fill_writeback, the reads of R and A + 1 in race_mark_stream
and the reach conditions of race_mark_stream, race_mark_demand and
race_mark_flush were not run against a faulty copy. The race_mark_stream and
race_mark_demand rows were run before the reach condition of the three write
tests changed, which they do not use.


2.14 Soak tests
---------------

The soak tests look for data corruption and hangs of the whole block by
mixing, in one run, what the other tests exercise mostly one at a time. They
watch the ports only. Each run inits the block and then runs five phases of
random host requests, each followed by a quiet point. A phase keeps up to 160
requests open (200 in the slow row). Its requests are single-line reads (40%),
full-line writes (26%), partial writes with random strobes (12%), partial
writes of a line's own data (6%) and bursts of every type, size and length of
random_traffic (16%). About 3% of them lie in the 16 segments at and above
CAPACITY. Half of the writes go to a hot set of 16 segments (24 in the space
row), and a write grows its line to codes 4 to 7 or shrinks it to codes 0 to
3. While the traffic runs, a command thread issues a DEALLOC of 1 to 4
segments and a FLUSH in turn, one every 300 to 1,500 cycles, and a
deallocate whenever writes are parked. A register thread reads FREE_CHUNKS,
OCCUPANCY, STATUS, LOG_STATUS, the STAT counters and FAILED every 200 to
1,200 cycles. The host and the DDR5 model apply random back-pressure on every
channel, the DDR5 model answers reads in 20 to 80 cycles (200 in odd phases,
400 in the slow row) and, from phase 1 on, holds 10 random bursts (40 in
phase 4 and in the slow row) for 400 to 900 cycles. The phases are listed in
the following table.

=====  ============================================================================================
Phase  Stimulus
=====  ============================================================================================
0      Recompaction enabled, RECOMP_THRESHOLD drawn from 4 to 24 in every phase
1      Scrub and recompaction, SCRUB_INTERVAL drawn from 16 to 256, heavier back-pressure, then
       three poisoned lines at the quiet point
2      Scrub. One device faulty on every subchannel and rank (whole-device, single-DQ or
       single-beat pattern), CORR_LIMIT 65,535
3      Scrub and recompaction. Device 3 faulty everywhere with CORR_LIMIT 12, so it is marked
       failed. After the quiet point a quarter phase more with transient single-beat errors of
       device 7 (20 reads on each subchannel and rank), then init again
4      Scrub and recompaction with slow reads, then three poisoned lines in erasure mode
=====  ============================================================================================

A poisoned line is made at a quiet point after a flush. Two lines A and B of
one burst are found in the stored descriptor table, the first granule of A is
made uncorrectable (the same symbol error on devices 1 and 6) and B is
rewritten with its own data under random strobes, so the rewrite of the burst
writes A poisoned. The test then checks that B answers OKAY, that the stored
descriptor marks A after a flush, that B reads back unchanged, that a read of
A and a partial write of A answer SLVERR, and that a full write of A clears
the mark. The last line poisoned in phase 1 is left marked, so the traffic
of phases 2 and 3 reads and writes a marked line until a full write or the
second init clears it, and the test's shadow expects SLVERR for its reads and
partial writes.

Every check of the reference model applies (section 1.3). The test adds
checks of its own that do not depend on the model. A shadow keeps each line
whose content is certain: written by one write with nothing else open on it,
or zero after init or a deallocate that no write met. Every OKAY read line of
such a line must return the shadow data, from any burst type. A read of a
line in the range of a deallocate may also return zero when its AR handshake
came before the register write of the command and the read ended after it,
as section 6.3 of the Interface specification allows. The register write is
taken at the cycle that completes both its address and data handshakes on
the register port, and a deallocate whose register write the test does not
see fails the run. Without
injected faults a read or write of a known line must answer OKAY, a partial
write of a marked line SLVERR, and a request at or above CAPACITY DECERR.
During the two-device part of phase 3 only the model checks data, because a
two-device error may be miscorrected. At every quiet point, with no host
request open, recompaction and scrub off and STATUS.IDLE set, the test
flushes, audits the chunk pointers of the stored table against FREE_CHUNKS
(section 2.4), checks STATUS.STACK_EMPTY against FREE_CHUNKS, drains the error
log and clears the STAT registers. It then issues 24 reads and 24 zero-line
writes and requires STAT_READS and STAT_WRITES to count 24 each and
STAT_DESC_HITS plus STAT_DESC_MISSES to count 48, less at most one for each
read that may have taken its line from the write buffer. By sections 3.3, 3.4
and 5.6 of the Interface specification, such a read enters behind a write to
its line before the write's B is queued at the host port, also once the write
has completed. A read enters no earlier than its AR handshake, and a B is
queued a cycle or more before its handshake. The allowance therefore counts
each read that returned zeros and whose AR handshake came two cycles or more
before the B handshake of an earlier zero write to its line. Back-pressure on
R or B does not change these bounds, so the R cycle does not decide it here.
At the end, FAILED may hold device 3 only, DEV_CORR must be zero for every
device that had no fault, and 128 random touched segments are read back
whole. The testbench watchdogs catch a hang.

The four soak rows differ in the working set and the chunk range, as listed
in the following table.

====================  ===========  =========  ======  ========  ====================================
Row                   Working set  CAPACITY   Chunks  Requests  Purpose
====================  ===========  =========  ======  ========  ====================================
verif_soak_fit        192          256        768     500       Fits the descriptor cache
verif_soak_overflow   3,072        3,136      4,096   500       1.5 times the 2,048 cache entries
verif_soak_space      96           128        150     500       Free stack runs empty, writes park
verif_soak_slow       256          320        1,024   350       Slow and held DRAM responses
====================  ===========  =========  ======  ========  ====================================

The requests column is per phase. Two short rows hold the smallest stimulus
of each defect that the soak runs found. verif_soak_hole_poison makes line 0
of segment 1 poisoned beside line 1 as above, moves line 0 out of the burst
with a full raw write and puts a whole-device fault of device 2 on the burst of
line 1, whose read must then answer OKAY with its data.
verif_soak_count_forward first writes a raw line and waits for its B, then
clears the STAT registers and issues a write and a read of that line 0 to 15
cycles apart, for a raw line and a zero line, with the read first as the
control. The host applies no back-pressure, and the test records the
downstream B handshakes of each trial. The read's data shows whether it
entered before or after the write. The rest of the outcome is bound by the
ports as follows. The read enters no earlier than its AR handshake and
before its first R beat. The write's B is queued a cycle or more before its
handshake and a cycle or more after the write completes, which for a raw
line is at or after the downstream B of its storage burst, so at or after
the first downstream B of the trial. Each trial must count one STAT_READS,
one STAT_WRITES and the lookups listed in the following table.

==============  =====================================================  =======
Read's data     Port cycles                                            Lookups
==============  =====================================================  =======
Earlier line    Any                                                    2
Written line    Raw line, first R at most one cycle after the first    1
                downstream B of the trial
Written line    AR handshake at most one cycle before the write's B,   2
                or after it
Written line    Any other                                              1 or 2
==============  =====================================================  =======

The specification bounds neither how long after its AR a read enters nor how
long a B waits at the host port once queued. For a zero line, which makes no
DRAM write, the last row therefore covers every read behind the write whose
AR came two cycles or more before the B, which is 2 to 15 cycles in the
sweep. On seeds 1 to 8 the design makes no lookup for such a read when its
AR comes 5 cycles or more before the B, and a lookup when it comes 4 or
fewer. Each run has 23 reads behind the write with no lookup and 5 with one,
of which 14 trials are bound to no lookup and 2 to one. The test requires
reads behind the write both with and without a lookup, and trials of both
fixed outcomes behind the write.

That the checks can fail was shown on a copy of mcc_tests_soak.svh, built
outside the repository and not committed, in which every expected read line
had bit 0 inverted. On verif_soak_fit seed 1 it reported all 5,491 checked
read lines as mismatches and printed TEST FAILED.

``make soak`` runs every soak row on seeds 1 to 8, one seed at a time with
two rows at once (``dv/run_tests.py --only '^verif_soak_' --seed N``), keeps
each seed's test folders in ``build/soak`` and prints a table of the results.
CI runs each row on seed 1 only. The results of the last run, on the RTL of
this release, are listed in the following table. Every run finished with its
reference model run, no run hit a watchdog or an assertion, no OKAY read line
differed from the shadow, and the model reported no mismatch. The whole run
took 15 minutes on 8 cores shared with a CI run.

========================  ======  =================  ========  ========
Row                       Passed  Cycles             Lines     Poisoned
========================  ======  =================  ========  ========
verif_soak_fit            8 of 8  23,916 to 24,951   43,646    48
verif_soak_overflow       8 of 8  32,329 to 35,448   43,852    48
verif_soak_space          8 of 8  22,639 to 24,609   34,589    48
verif_soak_slow           8 of 8  41,691 to 46,080   40,727    48
verif_soak_hole_poison    8 of 8  975                \-        \-
verif_soak_count_forward  8 of 8  21,068             \-        \-
========================  ======  =================  ========  ========

The lines column counts the read lines checked against the shadow over the
eight runs, and the poisoned column the reads of poisoned lines that
answered SLVERR at the quiet points.


2.15 Lent slots, group order and long waits
-------------------------------------------

These tests cover the release plan's fixes for slots lent to reads, for the
order in which sealed write groups go to the burst writer and for waits
longer than the age counter (Architecture plan, sections 3.4, 3.6 and 3.9,
and the design review's findings on lent slots and on the group order). They
run in the simulator only and are listed in the following table.

============================  ==========================================================================================
Test                          Stimulus and checks
============================  ==========================================================================================
lend_parked                   Sections 3.3 and 3.4 of the Interface specification. The free stack is empty and a
                              growing write W of a new segment parks. Read bursts of 8 raw lines and write bursts of
                              8 raw lines keep the host port busy, and a read of W's line follows every 3 cycles.
                              In round A a deallocate returns chunks, during which the read bursts already accepted
                              keep the slots allocated; in round B zero writes of a whole segment return them with
                              the host port open. Every read of W's line returns W's data OKAY. Each read allocated
                              before W's write-done reaches the host port within the bound of section 3.4. The
                              worst wait from AR to the first R beat is printed, with the share of cycles that
                              allocate a slot or take a downstream read response and the reads still waiting for
                              their line when W's slot was allocated again
lend_buffered                 The same for a buffered write. Under saturating reads of raw lines, with every second
                              read burst of zero lines in the first half so that a slot is allocated in nearly every
                              cycle, 64 times a full-line write W (a raw line, or a zero line in every second pair)
                              is followed by a read R of its line, whose AR follows W's last W beat. R returns W's data OKAY, and each
                              R allocated before W's write-done reaches the host port within the bound. The worst
                              wait is printed, with the reads whose write's slot was allocated again before their
                              line reached the host port
group_handover                The review's sequence twice. Partial write P of a one-granule line reads its old line,
                              which the DDR5 model returns 300 cycles late, and full write F of another line of the
                              burst waits at the burst check and is sealed. When P's read returns, the burst passes
                              to F's group and P's merged line forms a group allocated before F's. In the second
                              case, group G, the oldest, waits for another burst held 700 cycles by a read. Every
                              write completes OKAY with no watchdog, every line reads back as written, F's group is
                              taken before P's, and in the second case both before G's
age_hold_ar                   Section 3.9 of the plan. The DDR5 model takes no AR for 3,000 cycles after read A,
                              behind two filler reads that fill the AR channel's registers, so A is the line read
                              offered at the port. Younger reads of raw lines arrive every 100 cycles and every 4
                              cycles around 1,000 and 2,000 cycles after A, whose waits taken modulo 1,024 exceed
                              A's at the release, and the reads of 1,000 and 2,000 cycles after A are of segments
                              never written, whose descriptor fills the descriptor cache offers at their ages. No
                              younger request's AR comes before A's. The reads issued out of the order of
                              acceptance are counted and printed
age_hold_nrr                  Sections 3.8 and 3.9 of the plan and section 7 of the Interface specification. A row
                              reaches RH_THRESHOLD and the refresh port takes no request for 3,000 cycles while read
                              A of another line of the row and a younger read of the row every 250 cycles are held,
                              the one of 2,000 cycles after A with a wait that exceeds A's modulo 1,024. All can
                              leave when the port takes the request. No younger read of the bank is issued before
                              A, and the held reads issued out of the order of acceptance are counted and printed
scrub_promote_demand          The known issue of section 5 on scrub-rewrite promotion. As release_scrub_promote, but
                              SCRUB_INTERVAL is 32 and is raised to 20,000 as the faulty burst's scrub read is seen,
                              so no scrub read is offered after the stall, and a demand read R0 is issued as the
                              stall starts, so it fills the AR register before the rewrite exists. R0 leaves first
                              and the rewrite's read still leaves before every younger host read
============================  ==========================================================================================

The bound that the lend tests check is that of the Interface specification
(section 3.4) for the reads of buffered and parked lines: such a read is taken
at most 14 + 15n cycles after the cycle that follows its slot allocation, and
its line reaches the host port at most 16 cycles later, and a read cannot be
taken before its write's line is compressed. The tests see the allocation and
the line's return at the tracker pool's ports. They take the compression as
done four cycles after the write's allocation (the compressor's three stages
and a cycle that the merge may own), and n as the reads of such lines
allocated before the read and not yet returned, which is never below the
specification's n, so the check never fails a read that keeps the bound. The wait from AR to R also holds the host port's own waits
and is printed only.

The group check (``mcc_bw_group_check``, bound to every instance of the burst
writer in every top-level test) sees the burst writer's ports only. A group
is open from the cycle in which the burst writer takes it until the burst
release of its leader, the first member's slot or, for a scrub rewrite, the
scrub slot. It fails a group taken while another open group holds its burst, a
release of a slot that leads no open group, and a downstream write of the
burst writer with no open group of its burst. It cannot see when a group was
sealed or granted its burst, the groups still waiting in the tracker pool, or
the rewrites and line reads of other units, so it does not check that a group
went oldest first among those holding their burst. It records every group
taken with its age, and group_handover checks the order where the test knows
which groups waited.

The two age tests assert only that the held request leaves ahead of every
younger one. The order of the other waiting reads is printed and not
asserted, because the Interface specification (section 3.4) lets commands
that reach the downstream port after waiting 768 cycles or more upstream go
in the order of their units.

On the release RTL (seed 1) every test of the table passes except
age_hold_ar, where the descriptor fill of the read accepted 1,002 cycles after
A, whose wait taken modulo 1,024 exceeds A's, is issued before A. The figures
of seed 1 follow. lend_parked's worst read waits 53 cycles from AR to R and 45
cycles from its allocation to the host port, with a margin of 11 cycles on the
bound, and in round A one read still waited for its line when W's slot was
allocated again. lend_buffered's worst read waits 50 and 29 cycles with a
margin of 2, and in four pairs W's slot was allocated again before R's line
reached the host port. Slots were allocated in 78 to 97% of cycles and
downstream read responses taken in 46 to 75%. Every read returned its
write's data.

With the tracker pool's changes for lent slots and group order merged,
lend_parked, lend_buffered, group_handover and scrub_promote_demand pass on
seed 1, lend_parked's worst read waiting 89 and 85 cycles with a margin of 6
and lend_buffered's 63 and 30 with a margin of 1. On seed 2 lend_buffered
and on seed 3 both lend tests miss the bound by 2 to 22 cycles, in reads of a
buffered zero line and in reads of a parked line allocated two or three
cycles before the write completes; the release RTL misses it on seed 3 in
lend_buffered the same way. Both rows stay among the known failures. With the
arbiter's changes for long waits merged, age_hold_ar, age_hold_nrr,
scrub_promote_demand and group_handover pass on seeds 1 to 3 (group_handover
and scrub_promote_demand on seeds 1 and 2). The two sets of changes conflict
in one tracker pool file and were not run together.

2.16 Device check of bursts with holes
--------------------------------------

A read gives the decoder the hole mask of its burst (the granules outside live
lines) with its ignore mask, and in normal mode the device check works on sets
of devices. A live codeword with errors fits the device of a plain single-
symbol error, and a hole codeword with errors also fits the device j for which
(S1 + P) / S0 = α^(9-j), a poisoned codeword with one device's error. Clean and
poisoned codewords fit every device. A hole with errors is left out of the
check as an ignored codeword when no live codeword outside the ignore mask has
errors, when it fits no device, beside two or more live codewords when its set
misses their intersection, and beside one live codeword when its set misses
that codeword's and another hole with errors names a device of it. The check
intersects the sets of the other codewords outside the ignore mask, and the
burst is corrected on the one device left, which a live codeword names. A hole
corrected on the device of its poisoned reading is returned as poisoned. An
empty intersection fails the check when a codeword outside the ignore mask has
errors and a non-empty set, and every codeword that is not poisoned is then
reported uncorrectable. When every codeword with errors has an empty set, the
clean codewords stay clean, as in a burst without holes. Erasure mode does not
use the hole mask.

The codec unit test (rows chipkill, chipkill_vlt and chipkill_two_device_holes)
checks the rule with the vector groups in the following table. Its generator
decodes every codeword with reedsolo and a sample with galois, and decodes
the poisoned reading of every hole codeword the same way once the poison has
been taken off both check symbols. It also checks that the set rule gives the
results of the plain rule on every burst without holes. The testbench checks
the flags and data of every granule, the corrected flag, the device and the
syndrome summary of every burst, holes included.

===================  ====================================================================================
Group                Vectors
===================  ====================================================================================
Clean holes          Random hole masks, 60 single-device faults, every device and pattern, the clean
                     holes left by zeroed lines
Poisoned holes       90 single-device faults on every device (data and both ECC devices) and pattern
                     beside poisoned holes, a third with a marked live line in the ignore mask, and 10
                     bursts of poisoned holes without a fault. The generator checks that every live
                     granule is corrected
Ambiguous            Every ordered pair of devices k and j with the error P / (α^(9-k) + α^(9-j)) in one
                     to three hole codewords, clean ones on device k and poisoned ones on device j, so
                     each codeword fits both; with no live error nothing is corrected, counted or named.
                     Each pair again with a live codeword naming k, j or a third device, corrected on
                     that device, and 10 with one live codeword naming a third device, which fail the
                     check (190 vectors)
Sparse two-device    200 two-device faults on bursts with one live granule or a random hole mask, with
                     clean, poisoned or mixed holes, checked in full
Erasure with holes   40 bursts in erasure mode with hole masks and poisoned holes, every failed device
Stale holes          Group 16, 167 vectors: stale holes (two symbol errors that fit no device, drawn on the
                     stored codewords before the fault) beside at least two live codewords, in the filed
                     layout (live codewords 0 to 2, 5 and 6, stale holes 3 and 4, hole 7) and random ones;
                     137 single-device faults with an error in a live codeword, every device and pattern,
                     27 of them making a stale hole fit a device, 20 faults in one hole only and 10 bursts
                     without a fault. The generator and the testbench check that every fault with an error
                     in a live codeword is corrected on its device with no live granule flagged and no
                     UNCORRECTABLE record, and the testbench that the filed layout is corrected on every
                     device
Cases (a) and (b)    Group 17, 85 vectors. Case (a), 45 vectors: one live codeword beside stale holes, the
                     filed layout (live codeword 0, stale holes 1 and 2, clean holes 3 to 7) with a
                     whole-device fault on every device, corrected on the fault's device, and random
                     layouts, six of them in the limit of the rule (no hole names the fault's device and
                     the fault makes a hole fit another), which stay uncorrectable. Case (b), 40 vectors:
                     a fault that leaves the live codewords clean, in the filed layout (stale holes 3 and
                     4, the fault in codewords 3 and 7, codeword 3 made to fit another device) and random
                     ones; every live granule reads right, nothing is corrected and no record is owed
Two-device hole      Group 18, 16 vectors: clean hole 7 fitting devices 7 and 8 beside clean live
                     codewords 0 to 6, alone (not corrected, no device named) and with device 8 failing
                     whole, in normal and erasure mode (corrected on device 8)
===================  ====================================================================================

The testbench finds the holes left out from the syndromes on its own (its field
tables and the locators of the Interface specification), derives the flags, the
corrected flag and the device of every normal-mode burst, and checks the
codec's flag of an uncorrectable codeword inside the check on every burst; a
burst with no live error must not be corrected. A phase of its own replays
group 18 with a limit of four: the hole alone counts on no device, then device
8 is counted and marked failed, then erased. The generator (row
chipkill_vectors) also draws 100,000 single-device faults in each of six
families beside stale holes, prints the outcome under the old rule, the live
rule that the present one replaced and the present rule, and stops on any
miscorrected fault and on any failed fault of every family but the one with a
single live codeword beside random stale holes, whose 338 failed faults of
71,799 that reach the live codeword are the limit of the rule
(Microarchitecture document, section 4.5).

The two-device figures of the codec are measured on 100,000 fixed-seed faults
in each burst class of the following table, in the mix of section 3. A fault
counts as detected unless a live granule outside the ignore mask returns wrong
data without an uncorrectable or poisoned flag. The generator's model and the
codec give the same figures, which the testbench checks fault by fault.

=======================================  ===========================================  =============  ========
Class                                    Burst                                        Uncorrectable  Detected
=======================================  ===========================================  =============  ========
0, no holes (chipkill_two_device)        Eight live granules                          99,966         99.967 %
1, one live granule beside clean holes   Seven clean holes                            53,456         99.358 %
2, one live granule beside poisoned      Seven poisoned holes                         53,088         99.330 %
holes
3, mixed                                 Random hole mask, each hole poisoned with    73,520         99.933 %
                                         probability 1/2, a live line now and then
                                         marked poisoned and ignored
=======================================  ===========================================  =============  ========

The faults that are neither detected as uncorrectable nor miscorrected are
those that leave the used live granules intact (errors in holes or ignored
granules only, or corrected right on the one device that the live codewords
name once the holes that miss it are left out) or read as poisoned: 1, 45,902,
46,242 and 26,413 in classes 0 to 3, against 33, 642, 670 and 67 miscorrected.

Findings 17 and 18 of the design review, the holes of unmarked uncorrectable
lines and the rule for holes are also tested at the top level by the tests in
the following table. hole_poison_rate, hole_two_device, hole_one_live,
hole_clean_live and hole_two_fit run in the full build and in the build
without the three optional units (rows verif_NAME and verif_NAME_minimal), and
the other three in the full build only (rows verif_hole_unmarked,
verif_hole_stale_single and verif_hole_stale_rate).

=================  =====================================================================================
Test               Stimulus and checks
=================  =====================================================================================
hole_poison_rate   Finding 17. Lines 0 to 3 (codes 1, 2, 2 and 3) fill burst 0 of 40 segments. Two-device
                   errors in granules 0, 3 and 4 and partial writes of line 1, issued back to back, write
                   lines 0 and 2 poisoned. Then line 0 of every segment is zeroed and line 2 rewritten raw,
                   so it moves to the tail, all 80 writes back to back. The image must show the poison
                   marks set and then cleared, line 2 moved, and the poisoned codewords still in the old
                   bursts. Each old burst then gets a permanent single-device fault, devices 0 to 9 in turn
                   and whole-device, single-DQ and single-beat patterns, and all 160 lines are read back
                   to back. Every read must answer OKAY with the test's shadow data, every
                   whole-device fault must be counted in DEV_CORR, and no watchdog may fire. Four more
                   rounds of reads follow while scrub walks the faulty bursts. The 80 writes took 202
                   cycles, and all 160 reads answered OKAY with 64 corrected bursts in both builds
hole_two_device    Finding 18. Burst 0 of 16 segments holds line 0 in granule 0 beside holes in granules
                   1 to 7, clean in 8 segments (lines 1 to 3 zeroed) and poisoned in the others (lines 1
                   to 3 written poisoned beside a partial write of line 0, then zeroed). 48 trials each
                   put two whole-device faults on one burst and read line 0. The faults are drawn so that
                   the rule's intersection is empty, and in half of the trials so that the live codeword
                   alone fits a plain single-symbol error, which a check without the holes would
                   miscorrect. Every read must answer SLVERR, and at least 24 trials must have such a
                   live codeword. All 48 reads answered SLVERR (33 such trials) in both builds
hole_unmarked      Granule 0 of burst 0 of 10 segments keeps a two-device error on every read, and line 0
                   is zeroed without a read of its burst, so it is never marked and leaves a hole that
                   fits no device. A whole-device fault on a different device of each burst must be
                   corrected for lines 1 to 3: the seven live codewords name the fault's device, so the
                   hole is left out. All 30 reads answered OKAY on seed 1
hole_stale_single  The filed case. Lines 0 to 5 (codes 3, 2, 1, 1, 2 and 7) are written and flushed, line
                   1's granules 3 and 4 get two-device errors that fit no device, and line 1 is rewritten
                   raw, so it moves to the tail without a read of the burst. 20 reads of lines 0, 2 and 3
                   with a single-device fault (an error in every codeword, then in one live codeword),
                   at least 4 of them with a fault that makes a stale hole fit another device, must each
                   answer OKAY with the written data and log one CORRECTED record of the fault's device,
                   one DEV_CORR count and no UNCORRECTABLE record. All 20 did on seed 1, 4 of them such
                   faults
hole_stale_rate    Stale holes in the first burst of 40 segments (one or two lines with two-device errors,
                   then zeroed or moved, with no read of the burst), and every live line of each burst
                   read in three rounds of single-device faults of the whole fault mix. The testbench
                   evaluates the rule for each burst: every burst with at least two live codewords and
                   an error of the fault in one must be corrected (every read OKAY with its data, a
                   corrected burst counted, no UNCORRECTABLE record), a burst with the fault in holes
                   only must read right with no corrected burst and no CORRECTED record, and the other
                   bursts must answer as the rule gives. On seed 1, 120 bursts: 99 with the fault in a
                   live codeword, 21 with it in holes only, the fault making a stale hole fit a device
                   in 9; all 282 reads answered OKAY with their data, 230 corrected bursts counted
hole_one_live      Case (a). CORR_LIMIT 0, segment 2 holds lines of codes 1, 2 and 4 in granules 0, 1 to
                   2 and 3 to 7 of its first burst; codewords 1 and 2 get two-device errors that fit no
                   device, also as a hole, and lines 1 and 2 are zeroed with no read of the burst. Ten
                   reads of line 0, each with a whole-device fault of a random device, must answer OKAY
                   with the written data and log one CORRECTED record of that device with codeword 0's
                   syndromes, one DEV_CORR count and nothing else. All 10 did on seed 1
hole_clean_live    Case (b). Segment 4 holds codes 3, 2, 1, 1, 2 and 7; codewords 3 and 4 get two-device
                   errors that fit no device and line 1 moves to the tail with no read of the burst. Ten
                   reads of line 0, 2 or 3, each with a fault of one device in codewords 3 and 7 only
                   (codeword 3 made to fit another device, codeword 7 sharing no device with it), must
                   answer OKAY with the written data, log no record, count nothing and raise no
                   interrupt. All 10 did on seed 1
hole_two_fit       CORR_LIMIT 4, the layout of hole_clean_live without the stale errors, and device 8
                   erring in codeword 7 only with P / (α^1 + α^2), so the hole fits devices 7 and 8. Six
                   reads of line 0 must answer OKAY and count, log and mark nothing. Device 8 then fails
                   whole, and 18 reads of lines 0, 2 and 3 must each answer OKAY with one CORRECTED
                   record naming device 8; device 8 is marked failed at its fourth count (FAILED, one
                   DEV_FAILED record, the interrupt) and no other device is counted or marked. All
                   reads did on seed 1, with DEV_CORR 18 on device 8 and 0 on device 7
=================  =====================================================================================

3 Fault Mix
===========

The codec target is measured with two-device faults. Each fault picks two
different devices out of the ten of one burst and gives each an independent
non-zero error. The pattern of each device is whole-device with probability
1/2, single-DQ with probability 1/4 and single-beat with probability 1/4. A
whole-device pattern is a random 64-bit value over the 16 beats, not zero. A
single-DQ pattern sets random bits of one of the four lanes over the 16 beats,
not all clear. A single-beat pattern is one random non-zero nibble in one
random beat. Each fault is transient and hits exactly one read of one raw line,
and four faults on four different lines are read together.
The codec unit test draws its two-device faults with the same
proportions, 100,000 in each burst class of section 2.16.
The top-level test runs 2,000 faults on seed 1 by default (``+faults=N``) and
the reference model predicts the outcome of each read exactly, so the rate it
prints is the rate of the RTL. The 100,000-fault count of the requirement is
run with ``+faults=100000``.

4 Stream Workload
=================

The stream test reads eight interleaved streams over 64 MiB (32,768 segments).
Stream s starts at segment 4,096 s and advances by its own stride of 1, 2, 3,
5, 7, 11, 13 or 16 segments. Before the streams start, one line is written in
every segment a stream will visit, so that each has a stored descriptor, and
then one line in each of 6,368 other segments, which pushes those descriptors
out of the cache. A flush follows. In every segment it visits it reads eight lines in
order with one INCR burst. The streams take turns, one segment each, for 200
rounds. After 16 rounds the statistics are cleared, and the miss rate is
STAT_DESC_MISSES divided by the segments touched in the remaining rounds. The
register counts line lookups, so a segment that misses can count more than once
and the figure is an upper bound on the segment miss rate.

The test also prints, for every stream and so for every stride, the share of
its visits whose descriptor came back from DRAM between the read's AR and its
first R beat. Such a visit waited for a fill, its own or a prefetch in flight,
and was a demand miss. These figures have no target and show which strides the
prefetcher follows. The register figure is the pass criterion.

5 Coverage
==========

5.1 Line and branch coverage
----------------------------

The Verilator runs of the suite are merged, and at least 90% of the RTL's
lines and branches must be hit, counted on the full build's files. A line
with a branch that was never taken counts as missed. Exclusions, of a file,
a line or a cover bin, stand in ``dv/coverage_exclusions.txt`` with a reason
each, and ``make coverage-report`` lists them. The check fails when a module
file of the RTL list has no point in the data and is not excluded, when a
cover point of the testbench has no bin, and when an exclusion names no
existing point.

5.2 Cover points
----------------

The testbench holds one covergroup per group of cover points. Most are
sampled at the ports. The encoding written, the decode result and the fault
pattern need the reference encoder and codec, so the reference model writes
the bins that a test reached to ``cover.txt`` in its folder, and the testbench
samples them after the model has run. The report names every bin as hit,
missed or excluded, and a missed bin that is not excluded fails the check.
The points are listed in the following table.

======================================  ======================================================================
Covergroup and point                    Bins
======================================  ======================================================================
cover_burst.type_x_size                 FIXED, INCR, WRAP x 1 to 64 bytes, on AR and AW
cover_burst.burst_length                1, 2, 4, 8, 16, 17 to 64, 256 beats
cover_strobes.beat_strobes              full, partial, empty (per W beat)
cover_response                          OKAY, SLVERR, DECERR on R and on B
cover_traffic.outstanding_reads         read bursts in flight after an AR: 1, 2 to 31, 32 to 127, 128 and more
cover_traffic.read_write_overlap        a read and a write of one line in flight together
cover_command.command_x_traffic         init, flush, deallocate, reset, each under traffic or idle
cover_refresh.refresh                   neighbour-refresh request accepted
cover_model.encoding_written            codes 0 to 7, the smallest encoding of each line written
cover_model.decode_result               clean, corrected, uncorrectable, poisoned, miscorrected, bus error
cover_model.pattern_x_device            whole-device, single-DQ, single-beat x devices 0 to 9
======================================  ======================================================================

6 Formal Proofs
===============

The proofs run in SymbiYosys through ``make formal``, which starts every
proof at once and passes only when each one reports PASS. A proof that ends
undecided or times out fails. Each proved unit runs at a small size in a
harness that drives its inputs freely, and the harness states the property
as an immediate assertion. Invariants of the unit itself stand in the
assertion section of its RTL, where they also run as concurrent assertions
in every simulation, and those that relate harness state stand in the
harness.

6.1 Proofs
----------

The proofs of the conservation and the row-hammer bound, with their
sizes and engines, are listed in the following table.

================================  =========================================================  ============================  ==========
Proof                             Size in the harness                                        Method                        Depth
================================  =========================================================  ============================  ==========
chunk_conservation                12 chunks, 8 on-chip entries, blocks of 2, any DRAM delay  k-induction, smtbmc bitwuzla   2
chunk_conservation_cover          as above                                                   cover, smtbmc bitwuzla        20
rowhammer_bound                   2 banks of 4 rows, 2 entries, 3-bit counts, 2 requests     k-induction, smtbmc yices     3
rowhammer_cover                   as above                                                   cover, smtbmc yices           20
================================  =========================================================  ============================  ==========

Both proofs are unbounded. The cover proofs show that the harnesses are not
vacuous: a spill written back and a refill of that block landing on chip
(step 13), a full request queue stopping issue, a refresh forced by the
spill value and a table clear while a refresh is pending (steps 4 and 5).
``make formal`` takes about two minutes on 8 cores, most of it in the
chipkill proof, and the two induction proofs under half a minute each.

6.2 Chunk conservation
----------------------

The harness hands every chunk it holds to the stack, gives each popped chunk
to one of two segments and may free any chunk that the stack does not hold.
The DRAM stack is a model that answers each transfer after any delay and may
fail a refill. Free chunks in the two offer registers, in the ring, in DRAM
and in a spill not yet sent, together with the chunks held by segments and the harness, must equal the
total, no chunk may be held twice, and a pop must return a free chunk. A pop
takes the first offer, as the descriptor cache's registered pop does. The
clear and the init block count are tied off in the harness and are covered
by the simulation checker of section 6.4.

The induction rests on the invariants in the following table.

=============================  ====================  ======================================================================
Invariant                      Stated in             Content
=============================  ====================  ======================================================================
top position and depth         mcc_sm_stack          top is the bottom block plus depth minus one, depth within the ring
refill room                    mcc_sm_stack          a pending refill leaves room for its block
offers packed                  mcc_sm_stack          the second offer is valid only with the first
a_xfer_kind                    mcc_sm_stack          the transfer in flight is a spill of the top DRAM block or a refill
                                                     of the block just above the count
transfer_ok                    harness               the DRAM model's pending transfer matches the stack's
=============================  ====================  ======================================================================

6.3 Row-hammer bound
--------------------

The harness counts the accesses issued to every row and those the tables
have taken since its last refresh or the window start. The counted accesses
must stay at or below the row's estimate (the threshold while its refresh is
pending, else its entry, else the bank's spill value), the estimate and the
issued accesses at or below the window threshold. The threshold and the
clear interval are free, and a changed threshold clears the tables.

The induction rests on the invariants in the following table. The ring
invariants of the request queue stand in the harness because they belong to
mcc_rh_queue, which has no assertion of them.

=============================  ====================  ======================================================================
Invariant                      Stated in             Content
=============================  ====================  ======================================================================
a_stage_banks                  mcc_rh_table          the accesses in stage 2, stage 1 and the forward register use different
                                                     banks
a_stage2_flags                 mcc_rh_table          the match, free and low flags of stage 2 follow from its table and row
a_rows_unique                  mcc_rh_table          no table holds a row twice
a_forward_current              mcc_rh_table          the forward register equals the stored table of its bank
a_read_current                 mcc_rh_table          read data not replaced by the forward equals the stored table
a_stage2_current               mcc_rh_table          stage 2 holds the stored table of its bank, or zero for a cleared bank
a_threshold_set                mcc_rowhammer         the threshold is not zero, the near level is one below it, and the
                                                     threshold-one flag is current while an access is in the pipeline
a_queue_room                   mcc_rowhammer         queued requests plus accesses in the pipeline fit the queue
a_table_below                  mcc_rowhammer         every count and spill value is below the threshold
a_near_marked                  mcc_rowhammer         a bank with a count or spill value at the near level is marked near
tables_ok                      harness               the stored tables equal the copy built from the table updates
counts_ok                      harness               issued is counted plus in flight, and a pending row has none in flight
queue_ok                       harness               the queue is a ring that holds exactly the pending rows, once each
=============================  ====================  ======================================================================

The proofs check a_rows_unique, a_table_below and a_near_marked on every
stored table, and simulation on each table as it is written.

6.4 Properties in simulation
----------------------------

Both properties also run as concurrent assertions in the top-level tests.
``dv/tb/mcc_tb_binds.sv`` binds a checker into every instance of the stack
and of the row-hammer tracker at full size, and one for poison marks and one
for parked writes into the top level. The rows built without options
(``MCC_OPTIONS=0``) have no row-hammer tracker, so only the stack's checker
and the top-level checkers run in them. The checkers are listed in the
following table.

======================  ==============  ====================================================================
Checker                 Bound into      Assertions
======================  ==============  ====================================================================
mcc_chunk_check         mcc_sm_stack    a_conserved, a_pop_free, a_push_fresh, a_land_match
mcc_rh_bound_check      mcc_rowhammer   a_bound
mcc_mark_check          mcc_top         a_cmp_spares_grouped, a_fill_spares_grouped, a_own_spares_grouped
mcc_park_check          mcc_top         a_parked_write_kept
======================  ==============  ====================================================================

The mark checker is not proved. It fails when a poison mark sets the bit of
a line whose write has reached the burst check and waits in a group, on a
cached copy, on a fill or on the mark's own read.

The park checker fails when a write stays parked with no recompaction of its
segment to come. In every cycle each parked slot must have its wish pending
in the tracker pool or being offered, or its segment must be a write candidate
in the descriptor cache's output stage or queue, in the space manager's write
queue, in a write recompaction or on the full-segment list. The overflow of
that list counts only for a write whose segment a write recompaction found
full while the write was in the pipeline or parked. A slot that an unpark
releases in that cycle, or whose dropped candidate is being reported, is
exempt.

The chunk checker cannot see the chunks that init writes straight to DRAM,
so it counts those blocks as unseen and adds their chunks to its free set
when they are refilled. The bound checker checks the row of every table
update and the row that the update evicted, because no other row's
estimate can fall.

7 Results
=========

The results of the latest run are kept in the known-issues list and the runner's
output. A test that cannot pass because a unit is not built stays registered
and is listed there with its reason.

The last full run of the mutant table (``make mutants``, seed 1, on the RTL
of this release) killed 58 of its 62 rows, proved three equivalent (m19 and
m66 by the runner's equivalence proof of the whole module, m49 by ``make
formal-m49`` on its function alone) and waived one (m51), each with its
reason in the table. Rows whose text left the RTL (m47, m59 and others) were
taken out with a comment line in the table that says why; m52 tests the
same queue shift as m47 on the new text, and m65 to m69 were drawn on the
downstream arbiter's age order and issue path. Its output is kept beside the
table.

8 Continuous Integration
========================

CI runs ``make -k lint elab test coverage-report formal mutants`` on a clean
clone with 8 cores. When test is a goal together with any of the last three,
make runs the goals in parallel and prints the output of each goal when it
ends. The lint, elab and test goals start at once. The formal goal starts
once the test runner has started every row and half of its job slots are
free for good. The coverage-report and mutants goals start when the test
runner has ended, whatever its result. Mutants keep the cores to themselves,
because each of their runs has a wall-clock limit of 300 s, and an
equivalence proof of a mutant ran past it on a loaded machine. Each goal
ends by printing its pass line, and CI counts a goal as passed only where
that line was printed and make reported no error for it.

The CI script writes the whole output of the command to ``build/ci.log`` and
prints it once the command has ended, because make holds the output of each
goal until that goal ends. At its start the script prints the cores, the
memory and the free disk of the machine. While the command runs, it prints a
progress line every five minutes (``CI_HEARTBEAT``), which gives the long
goals that have ended, the number of rows that have ended, the job under the
command that has run longest, the free disk and the available memory. The
command has a budget of two hours (``CI_BUDGET``), four times the half hour
that CI aims at, because the pace of the shared machine varies. The eight
race_mark rows of seeds 1 and 2 took 50 to 84 s each in an earlier run
of ``make test`` on the project machine and 87 to 113 s in the last CI run
there (``dv/row_times.txt``), and alone one of them took 60 s. A
goal that has not ended by then is stopped with all that it runs, the script
names the rows that had started and not ended, and the run fails.

8.1 Test runner
---------------

Each Verilator model is built once, as a task of its own, and the rows that
use it start when it is built, so that no job slot waits on a build. A build
runs Verilator first and the C++ compile after it, as two commands, so that
Verilator's own process (1.7 GB for a top-level model) has ended before the
compile starts. The two top-level models (the full build and
``MCC_OPTIONS=0``) start first and compile with four threads each, and each
holds two of the eight job slots. The second starts once the first has
reached its C++ compile. The other slots run the unit models, the simulator
rows and the model rows. Rows start longest first, by the time each row took
when it last ran (``dv/row_times.txt``, rewritten by ``make test``). A row
without a recorded time is placed by its kind.

Each job runs in a session of its own (``dv/process_groups.py``), which the
mutant, proof and coverage scripts use too. At its time-out (1,800 s for a
row, 3,000 s for a model build, 300 s for a mutant run) every process of the
job is killed, also one that left its process group or lost its parent, and
its output pipes are read for at most 10 s more. The row fails as a time-out
with the output read so far. What a job leaves running after its own end is
killed and noted in its log, and every job still running is killed when the
runner ends, by an exception or by SIGINT, SIGTERM or SIGHUP. The row
runner_self_test checks this. It runs a command whose grandchildren hold its
output pipes and sleep for 600 s, one of them in a process group of its own
with no parent. At a time-out of 3 s the row must return within 20 s as a
time-out, with the output read before it and with both grandchildren seen
by the memory checks. At the command's own end its grandchildren must be
killed and noted, and a runner ended by SIGTERM or SIGINT must end with its
job. In every case no process of the command may be left.

A job also needs room in memory. The runner starts a job only when the
machine's available memory, less the growth still to come of the jobs that
run and a reserve of 4 GB, holds the job's need. The growth of a job is its
need less what its processes hold at that moment, sampled each second. The
reserve is for the kernel, the page cache and the goals that make runs beside
the runner: lint at the start and the proofs at the tail. A job's need is the
peak of its processes when it last passed (``dv/row_memory.txt``, rewritten
by ``make test``) with a margin of 25%, or else the figure of its kind in the
runner. When a job waits for room, the runner prints a WAIT line. When nothing of the runner runs, the next job starts whatever the
memory, so that the run always ends. The runner prints the peak of memory in
use on the machine when it ends, and the peak of each model build.

The two test-body compiles run one after the other where the machine cannot
hold two whole top-level builds, two top-level Verilator rows and the
reserve, as on 23 GB with the needs of section 8.2. The runner then names a
lock file that both compiles take (``dv/vlt_build.mk``). The first build
counts its whole need, and the build behind it counts only its compile
before its test body until the first has ended. One after the other, the two
compiles add the length of a test-body compile to the run. A compile that
fails or is killed fails every row of its model, and the runner prints the
end of its output. It is never run again.

Verilator inlines every testbench task at each call, so the top-level test
body becomes one function of over half a million lines, in one C++ file. That
file had grown from 38 MB to 102 MB (``MCC_OPTIONS=0``), and its compile is
the longest step of a top-level build. The Verilator rows therefore build the
testbench with ``MCC_TB_CORE`` defined, which compiles in only the test files
that hold the tests of the Verilator rows (``dv/tb/tb_top.sv``) and brings the
test-body file to 31 MB and Verilator's own process to 0.93 GB. A test run
by a Verilator row must lie in one of those files, or the row fails with no
test of that name. The simulator rows compile every test. It is done at -O0 and the rest of the
model at -O1 (``dv/vlt_build.mk``), because the rows spend their time in the
rest of the model. The unit models take the same levels. Their test bodies
are large too (39 MB for the descriptor cache and 46 MB for the chipkill
codec), and at Verilator's default level the descriptor cache's model took
1,651 s to build and the chipkill codec's 976 s, the two longest builds of
the run, where the descriptor cache's test-body file alone compiles at -O0
in 102 s with a peak of 3.4 GB. The
metacomment ``/*verilator no_inline_task*/`` would keep a task out of the
test body, but Verilator refuses it (IMPURE) on a task that waits on a clock
or reads a variable of its module, as each of the tasks with many calls does.
Turning that warning off may make the simulation differ.
On a copy with the metacomment on all 276 testbench tasks and that warning
off, the verilation of the ``MCC_OPTIONS=0`` model gave no file over 8 MB
instead of the 102 MB test body, 136 MB of C++ in all instead of 201 MB, and
a Verilator process of 0.92 GB instead of 1.72 GB. Its C++ compile, with
the same levels and four jobs, took 482 s at a load of about 25 and peaked
at 5.16 GB, where the model's took 1,950 s at a load of 35 to 42 and
peaked at 9.19 GB. Its five ``MCC_OPTIONS=0`` Verilator rows passed, but
verif_random_minimal_vlt hit 2,535 RTL coverage points against the model's
2,558 on the same seed, and the other four rows differed in one or two
testbench points each. The copy does not simulate as the model does, so the
metacomment stays out of the testbench.

No two rows run the same build with the same plusargs and seed, so no row
was merged. Of the 118 simulator rows, 40 run a test that also has a
Verilator row, there in the four-state simulator instead of from random
register values.

8.2 Measured steps
------------------

The steps were measured one at a time on the shared project machine, at a
load of 8 to 40 on its 8 cores. Wall-clock times at that load say little, so
the following table gives CPU seconds, which changed little with the load
(verif_err_decerr_vlt took 17.5 s at a load of 25 and 16.4 s at 9.5).

=========================================  ============================================  =======
Step                                       Command                                       CPU (s)
=========================================  ============================================  =======
Verilation of the full top-level model     the runner's Verilator command, no C++ build  171
C++ compile of the full model, all at -O0  make in the model folder, 4 jobs              847
Test-body file at -O0                      as above                                      427
Rest of the model at -O0                   as above                                      418
Rest of the model at -O1                   as above, with dv/vlt_build.mk                988
verif_err_decerr_vlt, model at -O0         the row's run command                         16.4
verif_err_decerr_vlt, model at -O1         the row's run command                         5.1
verif_fault_two_device_vlt, model at -O0   the row's run command                         818
verif_fault_two_device_vlt, model at -O1   the row's run command                         202.5
Lint, three builds                         make lint                                     239
Elaboration by the synthesis tool          make elab                                     17
Seven proofs                               make formal                                   237
15 tests without a fault and 30 mutants    run_mutants.py --jobs 3                       599
=========================================  ============================================  =======

The rows ran three to four times faster with the rest of the model at -O1.
On four threads the rest compiles within the time of the test-body file, so
-O1 shortens the rows without lengthening the build. At -O2, four of the nine
large objects of the rest had taken 933 s between them and were not
finished. After the test body had grown to a file of 46 MB, the full
top-level model built in 632 s of wall time on four threads at a load of 2
to 7, with 1,384 s of CPU and at most 5.8 GB in one process. Built one file
at a time, it would take about the whole of that CPU time. At the chosen
levels the 29 top-level Verilator rows took 1,255 s together as the runner
timed them, four at a time at a load of 9 to 14, and every one passed. The
longest were verif_fault_two_device_vlt (198 s), verif_corner_rh_writeback_vlt
(156 s) and verif_random_minimal_vlt (98 s). The chipkill proof takes 143 s
of the formal step, and the other proofs at most 34 s each.

The last whole run of ``.ci/run`` on a clean clone with an empty home
folder, on an otherwise idle machine of 8 cores, took about 21 minutes in
all, of which the make command took 1,207 s. An earlier run of the same goals
there, with the rows at the slower pace that section 8 gives, took 2,432 s in
make. The build folder held 7.9 GB at the end.

The peak memory of each heavy step was then measured one step at a time, by
sampling each second the resident memory of the step's processes and the
machine's available memory. Other jobs on the machine used 6 to 20 GB of the
machine's 23 GB meanwhile, so the times are upper bounds, and two steps were
killed by the kernel when that memory ran out. The following table gives the
peaks, the sum over each step's processes.

===========================================  ==========================================  ========  ========
Step                                         Command                                     Peak GB   Wall (s)
===========================================  ==========================================  ========  ========
Verilation of the ``MCC_OPTIONS=0`` model    the runner's build, ``-j 4``                1.72      125
Its C++ compile, four groups and test body   as above, Verilator's process excluded      6.5
Its test-body file of 102 MB at -O0          one compiler process                        9.19      1950
Largest other group of that compile          one compiler process                        3.0
Verilation of the full model                 the runner's build, ``-j 4``                1.75
Each ``MCC_OPTIONS=0`` Verilator row         ``--kinds vlt --only minimal``              0.08      60
verif_random, top-level simulator row        ``run_tests.py --only '^verif_random$'``    1.72      99
Lint, three builds                           ``make lint``                               2.83      225
Seven proofs                                 ``make formal``                             0.42      127
chipkill_vectors, eight worker processes     ``run_tests.py --kinds py``                 6.44      112
Unit simulator rows and other model rows     ``run_tests.py --kinds sim,py``             0.78
Mutants m03 and m29 with their clean runs    ``run_mutants.py --jobs 1``                 1.54      64
===========================================  ==========================================  ========  ========

The build that the old runner gave (``--binary``) kept Verilator's process of
1.72 GB while the compile ran, so that the ``MCC_OPTIONS=0`` build held 8.2 GB
in all. In that first try the test-body compile held 3.4 GB from its sixth
minute to its fifteenth, when the kernel killed it at 3.5 GB for want of
memory on the machine. In a second try, through the new runner at a load of
35 to 42, it held 1 to 2.5 GB for its first 25 minutes, then grew to
9.19 GB and ended. That build took 2,126 s, and its five rows then passed
in 11 to 60 s each. The verilation of the full model was killed the same
way at 1.75 GB, and the full model was not built. The simulator row's process
forks a child for a moment, which counts its 1.4 GB a second time (3.1 GB in
all).

With the core test files alone (``MCC_TB_CORE``, section 8.1) and the test
body compiled at -O0, the whole ``MCC_OPTIONS=0`` build took 221.5 s and
peaked at 7.6 GB, and its five rows passed in 3 to 20 s each
(``run_tests.py --kinds vlt --only minimal``, with a full-size synthesis
beside it). Before the size limit of ``dv/vlt_build.mk`` was lowered to
16 MiB, the 31 MB test body was compiled at -O1 and had taken 28 minutes of
CPU without ending.

The runner's needs follow from these figures, rounded up: 9.5 GB for a
top-level build, 6.5 GB for its compile before its test body, 2.2 GB for a
top-level simulator row (2.04 GB seen in an earlier run), 0.5 GB for
a top-level Verilator row, 1 GB for a model row, 6.5 GB for chipkill_vectors
and 0.5 GB for a unit row. A run with ``--record-times`` replaces them with
the peaks of each row and build.
