.. ============================================================================
.. microarchitecture.rst : units, pipelines, memories and hazard handling
.. ============================================================================

===============================
Mobridge-MCC Microarchitecture
===============================

1 Units
=======

A host line request becomes a slot, an index from 0 to TRACKERS - 1, which the
tracker pool allocates and releases exactly once. The other units are
pipelines that pass the slot index with a short operation word and keep no
per-request state beyond their own stages. Line data stays in the slot's
buffers and is read by index. Background engines use four reserved slots above
the host slots (TRACKERS + RSV_SCRUB, RSV_RECOMP, RSV_DEALLOC and RSV_SPARE).
Every request carries an age, the value of the free-running 10-bit counter in
mcc_top when its slot was allocated. A unit that keeps an age while its
request waits passes it through age_keep of mcc_pkg in every cycle, so an age
that has waited AGE_CLAMP (768) cycles follows the counter and never wraps.
Two ages are compared by their waits, the counter less the age, which are
then always below 1,024. Section 8 gives the downstream port's order. The
units are listed in the following table.

=================  ==============================================================================================
Unit               Owns
=================  ==============================================================================================
mcc_host_port      AXI4 slave, line splitter, write merge per line, read buffer, same-ID order, B counting per AW
mcc_tracker_pool   slots, write cap, slot state, write buffer, line check, burst check (mcc_tp_burst_check with
                   mcc_tp_bc_open, mcc_tp_bc_groups and mcc_tp_bc_read), write groups, return path, reads of parked
                   lines (mcc_tp_park_read)
mcc_compressor     eight encodings in parallel, smallest chosen, three stages
mcc_desc_cache     descriptor pipeline (fill queue and arbitration mcc_dc_arb, compare stage mcc_dc_cmp with
                   mcc_dc_select, update stage mcc_dc_update with mcc_dc_place, downstream requests
                   mcc_dc_dsreq, lock grant mcc_dc_lock), tags and data, entry state (mcc_dc_state), MSHRs
                   (mcc_dc_mshr), prefetch entries (mcc_dc_probe), write buffer (mcc_dc_wbuf), write-back
                   (mcc_dc_wbq), poison marks (mcc_dc_mark), flush (mcc_dc_flush), output queues (mcc_dc_outq)
mcc_desc_prefetch  16 stream trackers that issue prefetch probes
mcc_burst_writer   partial-write merge (mcc_bw_merge), group assembly, read-modify-write, poisoning
                   (mcc_bw_read, mcc_bw_build, mcc_bw_mark and mcc_bw_done)
mcc_decompressor   line extraction and expansion, two stages
mcc_space_mgr      on-chip free stack, stack refill and spill, init, deallocate, recompaction
mcc_mem_arbiter    demand and background arbitration, AXI4 master, response broadcast
mcc_addr_map       burst number to DRAM address, row-hammer gate
mcc_rowhammer      per-bank space-saving tables, refresh request queue, held commands
mcc_chipkill       RS(10,8) decoder, device counters, erasure mode
mcc_ck_encode      RS(10,8) encoder with poison
mcc_scrubber       patrol walk and scrub requests
mcc_regfile        AXI4-Lite registers, error log, interrupt
=================  ==============================================================================================

2 Tokens
========

The units exchange the tokens of mcc_pkg over valid/ready channels, except the
decoded downstream responses, which are broadcast to every requester and never
back-pressured. A requester reserves the destination of a response before it
issues the request, and takes only the responses whose tag kind is its own. The
tokens are listed in the following table.

==========  =====================================  ================  ==========================================================
Token       From                                   To                Carries
==========  =====================================  ================  ==========================================================
host_req_t  host port                              tracker pool      one line request with its merged write data and strobes
pipe_req_t  tracker pool, space manager, scrubber  descriptor cache  an operation (OP_*) on one segment and line
burst_op_t  descriptor cache                       tracker pool      one result per operation (BOP_*), in pipeline order
group_t     tracker pool                           burst writer      a sealed write group or a scrub rewrite of one burst
ds_req_t    five requesters                        arbiter           one downstream read or write with its tag
ds_rsp_t    arbiter                                every requester   a decoded response with per-granule status, data corrected
err_rec_t   five units                             register file     one error record
==========  =====================================  ================  ==========================================================

The tag kinds divide the responses: TAG_LINE goes to the tracker pool, TAG_RMW
to the burst writer, TAG_DESC and TAG_PF to the descriptor cache, TAG_STACK and
TAG_RECOMP to the space manager, and TAG_SCRUB to the scrubber.

3 Read Path
===========

The read path of a descriptor hit on clean data takes 10 cycles above the DRAM
latency. Its stages are listed in the following table, and every unit keeps
its share so that the total holds without a central budget.

=====  ====================  =====================================================================
Cycle  Unit                  Work
=====  ====================  =====================================================================
t0     host port             AR handshake, first line registered
t1     tracker pool          o_req_valid, slot allocated, line check
t2     descriptor cache      o_pipe_valid registered, tag and data RAM read
t3     descriptor cache      tag compare, way select, burst address
t4     tracker pool          o_bop_valid registered, burst check
t5     arbiter, address map  o_ds_valid registered, arbitration, DRAM address, row-hammer decision
t6     arbiter               downstream AR valid registered
r0     arbiter               R handshake, L cycles after the AR handshake
r1     decoder               syndromes, clean response broadcast
r2     decompressor          extract the line's granules
r3     decompressor          expand, o_ret_valid
r4     host port             o_rvalid
=====  ====================  =====================================================================

A corrected burst spends two more cycles in the decoder, which locate and
correct the device, so it reaches the host at r6. The host port takes 1
cycle in and 1 out, the tracker pool 1 to the pipeline and 1 from the burst
check to the arbiter, the descriptor cache 2, the arbiter 1, the decoder 1 or
3, and the decompressor 2.

The host port offers one line request per cycle to the tracker pool and holds
it until it is taken. Reads and writes alternate when both wait. A write line
is offered only while the tracker pool's o_write_ok shows a write slot below
the write cap, so a write line that waits at the cap never holds the request
port against reads. o_write_ok comes from the registered write count, which
rises only when a write line is taken, so a write line once offered stays
offered until taken. The count takes two cycles for released writes (section
6), and a release in flight shows the slot as free in o_write_ok. The
tracker pool gives a ready for a read (o_read_ready, a slot is free) and one
for a write (o_write_ready, a slot is free, a write slot is below the cap and
no merged line takes the compressor next), both from its registers, and the
host port takes its request with the ready of the kind it offers.

4 Pipelines
===========

4.1 Descriptor pipeline
-----------------------

The descriptor pipeline is the only place where descriptors are read for
placement or changed, and it takes the operations of one segment in order. It
answers every host operation with exactly one burst_op_t, after a miss and its
replay, in the order in which it processes them. Arbitration grants one
lookup per cycle in this order: fill, poison mark, flush write-back, replay,
held miss, background operation and tracker pool request. That order is the arrival
order at the burst check. Only OP_SCRUB_FIX among the background operations
produces a burst_op_t. A result leaves the compare stage through a result
register that the burst check empties in every cycle, so a lookup never waits
for room behind earlier results, and the pipeline has no room check for them.

The pipeline reads its own state at t2 and writes it at t4, so an update of one
segment is forwarded from the update stage to the next operation on the same
segment. The compare stage registers its update, and the update stage writes
it a cycle later. It writes the descriptor into the write buffer's RAM and sets
the entry's in-write-buffer and dirty bits. The write buffer's segments and
valid flags still change in the compare stage's cycle, so allocation and the
drain choice see the entry at once. Each later operation of the segment sees
the pending update by the path in the table below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Distance
     - Path to the pending update
   * - 1 cycle
     - The forwarded copy of the update stage, which wins over every other
       source of the descriptor.
   * - 2 cycles
     - The write buffer lookup, which read the RAM in the cycle of the write
       and so takes the written descriptor from a bypass register.
   * - 3 cycles or more
     - The write buffer RAM and the entry state flops.

The entry state bypasses its pending bits to every row that it reads, for the
compare stage's set, the fill's set and the oldest held miss's set, so victim
choice and write-back never miss a bit that is still on its way. Every write
of the update stage's cycle wins over the pending one, because it belongs to a
later operation. The flush scan waits while an update is pending. A bad flag
is cleared by every hit of a deallocate or an install, whatever the placement
decides, because a flag that is already clear stays clear. The entry state, the
write buffer RAM and the bad flags therefore take no enable from the
placement. The ports and the latency of the pipeline are unchanged.

The bad-descriptor record's address sum has a cycle of its own, so the
record is pushed two cycles after its fill. The result of the compare stage
waits for the tracker pool in one register, which the burst check empties in
every cycle, and the way's descriptor is chosen one-hot from the way match,
which holds one bit at most. The mark unit forms its queued-write granules
after registers (section 4.3).

Updated descriptors go to a 16-entry write buffer in front of the data
RAM, one entry per prefetch stream, which is looked up by segment in parallel
with the RAM read and wins over it. A stream of updates to one segment then
costs one data-RAM write when its entry leaves the buffer, not one per line.
The buffer keeps its segments in flops and its descriptors in a 1R1W RAM,
whose read port serves the lookup and, in every other cycle, reads the next
entry to drain while one of two staging registers is free for it. The read's
data drains in the cycle it arrives or waits in a staging register, so a drain
needs no read of its own and can follow in every cycle in which the data RAM
is free. Before, the single staging register allowed one drain in four
cycles, which limited full-line writes to new segments to that rate. A write
to a segment that is not in the buffer now takes two data-RAM cycles, its
lookup and its drain, so such writes pass at one in two cycles.

A read for the drain starts only while its staging register is free, and no
other read can take that register before the data arrives (assertion
a_stage_dest_free). The staging register therefore loads the data and the
entry index of every arriving read, and only its valid flag depends on an
update of the entry. The wide load then stays off the path from the compare
stage's request, and the buffer drains and answers lookups as before, because
a staged copy counts only while its flag is set. The update's late decision
drives none of the buffer's flags: the entry's valid flag is set, and a staged
copy or a read of the entry is dropped, in the next cycle, from the registers
of the update's RAM write, and every read of the flags sees that cycle's
update through a bypass, so the buffer behaves cycle for cycle as though the
flags had been written with the update. Whether an update names a staged
entry is compared a cycle ahead, off the decision. The compare stage's set
is also held one-hot (u_arb.b_set_hot_r), decoded in the arbitration stage,
and chooses the entry state's rows and the flops its outcome writes without a
decode.

Synthesized alone at full size (``make synth-unit UNIT=mcc_desc_cache``), the
descriptor cache has 348,321 cells, 51,778 of them registers, and an area of
95,362, and its layout estimate misses the clock by 125 ps on its port budgets.
Its latest path runs from the segment register of the oldest held miss
(mcc_dc_mshr_hold) through the check for a victim way in its set and the
arbitration stage's grant to o_bg_ready. The latest path between registers runs
from the compare stage's one-hot set into the MSHR unit's free count, with 56
ps to spare, and no path into the write buffer's flags is among the latest. At
the layout size (``make synth-unit UNIT=mcc_desc_cache
UNIT_PARAMS="DESC_ENTRIES=512 TRACKERS=32 PREFETCH_EN=1"``) the unit has
157,787 cells and meets the clock with 10 ps to spare, its latest path running
from the flush state to o_hold. Built whole at full size (``make synth``), the
design meets the clock with 49 ps to spare, 1 ps short of the synthesis margin
of 50 ps that the build is made with. Its latest path runs from the register
file's capacity register into the space manager's deallocate count, and no
path of the descriptor cache is among the latest twelve.

The arbitration stage shows the tracker pool in a register whether a write
offered in the next cycle finds room (o_write_room). The count of entries
taken, plus the operation in the compare stage, the one granted in the cycle
and one more grant, less an entry drained in the cycle, must leave an entry
and a free-queue place. Only operations that may update a descriptor count
(writes, second passes, deallocates, installs and marks), so a read or a fill
answer in the compare stage leaves the room as it is. A write of
the tracker pool that waits at the stage keeps its room, because a mark, a
replay or a background request granted ahead of it needs room for both
(assertion a_write_room_kept). While no room is shown, a drain goes ahead of a
tracker-pool request that follows a granted read, so reads in every cycle
cannot keep the buffer full, and a read after a write or an idle cycle is not
delayed. A way that is locked, being filled or held in the write buffer is never chosen as
a victim. The buffer drains an entry in a free cycle of the data RAM while it
holds eight entries or more, or while a tracker-pool request, a background
operation, a flush, a mark or a held miss waits, so a held miss whose set has
ways in the buffer frees them without other traffic.

The tracker pool, the space manager and the scrub unit offer their requests
unchanged until the arbitration stage takes them, so a request held off by a
flush or by the pipeline's own traffic may wait longer than the 1,024 cycles
that a stamp can count. The stage therefore keeps the stamp of each of these
three ports itself. In the first cycle of an offer it takes the offered
stamp, and from then on a register of each port passes the stamp through
age_keep in every cycle, so the granted request carries its wait exactly up to
768 cycles and a wait of 768 after that. A granted stamp thus has waited at
most 771 cycles, the three being the producers' registers after their own
age_keep. The assertions a_port_first_range, a_port_age_exact and
a_port_age_kept check this against a count of the full wait of each offer.
The scrub unit stamps its slot when it offers the read, and the read's data,
which DRAM may return hundreds of cycles later, and the previous fix's hold of
the slot both come before the fix is offered. It therefore keeps the slot's
stamp through age_keep from the read's first offered cycle until the fix is
offered, and the fix offer holds it (a_bg_age_range in mcc_scrubber). Fills, demand or prefetch, take a pipeline cycle ahead of new
lookups, and a demand fill can answer one read in that cycle (section 4.2).

The compare stage selects the way, forwards the last update of the segment
and places the line (mcc_dc_place). Placement carries from one update to the
next only the fields that it changes: the line's code, offset and poison bit,
the tail, a chunk pointer taken from the free stack's offer, and the test
for an empty segment with the return of every chunk. No decision looks at the
other lines of the segment, so the placement takes few logic levels after the
way select. The rules are those of the Interface document, section 4.3.

* A line that is no larger than before stays at its offset.
* A growing line that ends at the tail grows in place when it stays within its
  burst, and the tail moves to its new end.
* Any other growing or new line goes to the tail, which first rounds up to the
  next burst when the line would cross one. When the tail passes the chunks
  that the segment holds, the chunk on offer from the free stack becomes its
  next chunk in the same cycle (section 7.1).
* A line that would pass granule 256, or that needs a chunk while the stack is
  empty, is parked and raises a write candidate for recompaction, which carries
  the line and its new size (section 7.2).

The empty-segment test reads the live-line vector of the descriptor that the
compare stage works on, the forwarded copy included, and the returned chunks
are part of the forwarded update. A zero write that empties a segment and a
write to another of its lines in the next cycle therefore see each other
(design review finding 12).

The live and poisoned granule masks of a result's burst, the hole count and
recompaction candidacy are computed one stage later in mcc_dc_outq, from a
registered copy of the descriptor as placement found it. The masks wait in a
queue beside the result register and leave on o_bop_mask one cycle after the
result's handshake. A result taken in the cycle after its placement takes
them straight from the stage. The burst check joins them into the read's
ignore mask and into the group's masks in that cycle (section 6.2), so the
read path keeps its cycle count. A marked line's error result carries the line's code and size,
and a bad descriptor's carries zero, so the slot tells the two apart at the
take.

4.2 Misses and prefetch
-----------------------

A demand miss takes one of 32 MSHRs, and later operations on the same segment
merge into it through a linked list of slots and replay in order after the
fill, while operations on other segments keep hitting. A dirty victim goes to a
write-back queue, and a miss to a segment still in that queue waits for its B.

The write-back queue has 16 entries and four descriptor slots. An entry
holds the segment and age of one write-back from its push until its B. Its
descriptor takes a slot only until the downstream request register takes it,
so a write-back waiting for its B holds no slot. A push needs a free entry
and a free slot, and the free count that the compare stage and the mark unit
read is the smaller of the two counts. An entry is held for the DRAM's write
latency and a few cycles more, so the 16 entries and that latency, not the
four slots, set the rate at which dirty victims can leave. A segment is in
at most one entry, so an MSHR that waits for a write-back keeps that entry's
index and leaves its wait at the entry's B.

No descriptor write is outstanding together with another command to its burst
(Interface specification, section 2.5). A write-back is issued only
when no prefetch fill and no mark read of its segment is outstanding, from
the request until the response. A prefetch fill or mark read waits while a
write-back of its segment is queued or outstanding. The queue compares the
segments of its 16 entries with those of the 16 prefetch entries and of
the mark's read in registers. A victim or flushed segment is cached, so the
only read of it that can be outstanding is a prefetch fill that a mark
dropped. A new entry therefore waits one cycle for its first compare only
while such a read is outstanding. A demand fill needs no such compare. A
segment with a demand fill outstanding is not cached, so it is never a victim
or flushed, and a mark that finds the fill waits for it.

An operation enters the pipeline without regard to MSHRs, write-back entries
or victim ways, so a hit never waits for them. A miss that finds no free MSHR,
no free write-back entry or no way that may be taken is held instead. A held
miss keeps an entry of the same list structure, without a way or a fill, and
later operations on its segment merge into it as into an MSHR. Held misses are
started in the order in which they were held, each by a lookup of its own that
is granted only when an MSHR and a victim way in its set are free, counting
what the compare stage may take in the same cycle. A write-back entry is
needed only for a dirty victim, which the compare stage finds. The held miss
therefore leaves the held order at the compare stage and not at the grant.
A lookup that meets a dirty victim while the write-back queue is full leaves
the miss at the head of the order, and its next lookup waits for a free
write-back entry. One such lookup is in flight at a time. A new miss is held
while older misses are held, so none of them starves. The one exception is
a held miss that waits for a write-back entry alone while none is free. A
new miss then passes it when its own victim is clean, its set is another one
and it leaves an MSHR free, because it takes nothing that the held miss waits
for. The test reads only registers and the set, not the victim choice. The lookup
that starts a held miss can find the segment cached by a prefetch fill, and
the list then replays at once.

The MSHR unit answers the compare stage from registers where it can. A
segment matches at most one entry, so the lookup takes an OR of the matching
entries. The list that replays and the entry that requests its fill are each
chosen a cycle ahead, lowest first, and the oldest held miss and the next
free entry are kept in registers in front of their queues. A replay offer
that is not taken stays chosen. A list whose last element is taken is not
chosen for the following cycle, so that another list can follow it. The
first replay after a fill is offered two cycles after the fill, one cycle
later than a choice in the same cycle would allow. A replay that waits for
room in the write buffer stops the grants below it for that cycle, as a mark
does, so the buffer drains and the replay goes next. Before this, reads from
the tracker pool took every lookup cycle. On seed 3 of the
``verif_perf_worst_read`` row, a write at the head of a filled list then
waited up to 25 cycles for each drain, and a read behind it in the list
waited 110 cycles after its fill.

The MSHR unit (mcc_dc_mshr) has two modules below its top. mcc_dc_mshr_hold
keeps the held misses in order, with the oldest in registers in front of its
queue. mcc_dc_mshr_list keeps the replay lists, the replay choice and the
head of the filled list. The top keeps the lookups, the entry state and
counts, the release, the free entry queue and the fill request choice.

A demand fill answers the operation at the head of its list in the fill's
own cycle when that operation is a read (OP_READ or OP_PREAD). The read goes
to the compare stage with the filled way as its match and the installed
descriptor, a mark applied on the way in included, in place of the RAM
output, which the fill's write leaves stale. It therefore takes no lookup
cycle of its own, and the offer two cycles later serves the rest of the
list. This departs from the architecture plan, in which every replay takes
a lookup, because at 128 reads in flight with one segment in three missing
the lookups, fills and replays took about one read in two cycles and reads
queued for up to 220 cycles in front of the pipeline. The rules of the plan
still hold. The head leaves its list first, so the segment's operations
keep their order, and an operation that merges in the fill's cycle joins
behind it. No update of the segment can be in the update stage, because the
segment was not cached, and a read changes nothing, so forwarding is
unaffected. Writes and background operations at the head of a list replay
by lookup as before, so that placement keeps reading the update stage and
the write buffer. The pipeline model of the Protocol Models document
(section 5) includes the answer.

The fill queue keeps its head entry in registers in front of four waiting
entries. As an entry enters the head it also takes its segment, from its
prefetch entry or its MSHR, and a demand fill's way from its MSHR. Both stay
fixed while the fill waits, because an MSHR or a prefetch entry keeps them
until its fill leaves, and a promoted prefetch entry's MSHR has the prefetch
entry's segment. A response into an empty queue enters the head in its own
cycle, so a fill reaches the arbitration stage as soon as before. The fill's
set, the state rows it reads and a demand fill's write enables therefore
start from flops. The RAMs' address, write data and enables follow a fill that
leaves the queue, written or dropped, and not the later decision to install
it, so a dropped prefetch fill takes the RAM port from a write-buffer drain
for its cycle. The data RAMs of all ways are enabled in a fill or drain
cycle, and only the written way is written. The forwarded copy of the update
stage is loaded in every cycle and read only while its valid flag is set.
With these registers no path of the fill queue is among the latest paths of
the descriptor cache's synthesis estimate at full size (section 4.1). At the
layout size the latest path into the queue, from a response input into the
head's segment register, has 104 ps to spare.

There are TRACKERS + 6 list entries. Every slot has at most one operation
waiting, except the deallocate, which keeps at most two operations unretired
(section 7.3). At most TRACKERS + 5 entries are then in use, counting the one
that the compare stage may take, so an operation always finds an entry. Each
waiting operation is one element of its list. An operation of a host or
reserved slot uses the element of its slot, and the deallocate's operations
use two elements of their own, because both can wait in different lists at
once.

Prefetch probes look up a duplicate copy of the tags, written with every tag
write, so they cost no pipeline cycle. A probe that misses takes one of 16
prefetch entries, kept apart from the 32 MSHRs, and its fill is background
traffic. When a demand miss merges into a prefetch entry, the entry is promoted
to demand. A fill that has not been issued yet then goes in the demand class at
the age of the demand request, and the merge counts as a demand miss.

The prefetcher keeps 16 streams, each with its last segment, stride,
confidence and distance. A stream confirmed by two equal strides probes the
segments ahead of it until it has as many probes out as its distance, which
starts at 2. Each merge of a demand miss into a prefetch entry (o_pf_late)
arrives in the same cycle as its demand segment on o_demand_seg, and it raises
by one, up to 8, the distance of the stream that steps to that segment. The
distances of the other streams are left alone, because 16 prefetch entries
cover only two probes for each of eight streams. A demand segment that is one
stride past a stream's last segment steps that stream even when another entry
holds the same segment as its last one. Such entries are left behind when an
earlier pass over the same segments arrived out of order, and a repeat match on
them must not stop the live stream.

The prefetcher runs as a pipeline in which the stream table meets no sum wider
than its 11-bit probe offsets. The table below lists its stages.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Stage
     - Work
   * - Input
     - Registers the demand segment and its high part (bits 28 to 8) less one
       and plus one. A repeat of the segment of the cycle before is dropped.
   * - Compare
     - Subtracts the low 8 bits of each stream's last segment from the
       demand's and compares the high parts for equal, one above and one
       below. This gives the difference whenever it lies within 64 segments,
       and from it a repeat, a step of the stream's stride or a nearby
       segment that sets a new stride.
       The stream that the update stage changes in the same cycle is instead
       compared with the segment being written as its last one, and that
       difference is compared with every stride the stream can take there.
   * - Update
     - Chooses one stream to step, to take a new stride or to be allocated,
       and the stream whose distance grows. The choice is registered and is
       written into the table in the next cycle. Every reader of the table,
       the compare stage included, sees it through that pending write.
   * - Probe
     - A stream is picked by round robin a cycle ahead of its probe, and the
       probe goes out only if the stream still wants one then. The stream
       picked last is left out of the next pick. Each stream keeps its next
       probe as an offset from its last segment, stride times probes ahead
       plus one, in 11 bits.
   * - Output
     - The probe's register holds the low 11 bits of the last segment plus
       the offset, and the high part as it is, less one and plus one. Beside
       them it holds the high part compared with CAPACITY's high part, for
       below and equal, once for each of the three. The output register
       takes the high part that the low sum's carry or borrow selects and
       drives o_pf_seg. A probe below segment 0 or at or above CAPACITY is
       dropped there, and o_pf_valid stays low for it.

The update for a demand is chosen two cycles after the demand arrives, and
the first probe that it allows is on o_pf_seg six cycles after the demand at
the soonest.

A probe never names a segment outside the descriptor table. CAPACITY is
registered in the prefetcher, split at bit 11 as the probe is, with its high
part less one and plus one. The probe register compares the stream's high part
with these three registers, and the output register compares only the low 11
bits of the sum with CAPACITY's low bits, so no compare of 29 bits lies on a
path. A borrow out of a high part of zero is a probe below segment 0. The
stream counts a dropped probe as one of its probes ahead and keeps training
on demand segments. A step of its demand frees that count as for a probe sent,
and a new stride clears it.

Synthesized alone with its own parameters (``make synth-unit
UNIT=mcc_desc_prefetch``), the prefetcher has 11,387 cells, 1,576 of them
registers, and its layout estimate meets the clock with 51 ps to spare. The
latest path runs from i_pf_ready through the load enable of the probe stage
into the low part of the probe register.

4.3 Poison marks
----------------

When the burst writer rewrites a burst with a live neighbour written poisoned,
it sends a mark (segment, burst within the segment, physical burst and the
granules written poisoned) while it still holds the burst. The mark sets the
poison bit of the live lines in that burst whose granules meet the marked
granules and makes the entry dirty. o_mark_done pulses once the mark is
visible to every later lookup, and the burst writer releases the burst only
after it. The mark must not wait for anything that waits for that burst, so it
takes the pipeline ahead of every lookup but fills, needs only a place in the
descriptor write buffer, and is handled in one of three ways by what the
compare stage finds.

=============================  ========================================================  =================================
Compare stage finds            Action                                                    o_mark_done
=============================  ========================================================  =================================
Segment cached                 Mark written through the write buffer, entry dirty,       at the compare stage
                               also under a recompaction lock and during a replay
Fill of the segment under way  Mark applied to the fill as it is installed, entry dirty  when the fill is installed
No copy and no fill            Descriptor read with a tag of its own, marked and         when queued for write-back
                               queued for write-back
=============================  ========================================================  =================================

A line that was placed in the burst after the group's last member must keep
its bit clear, because its own group writes it good after the mark. Granule
overlap alone cannot tell such a line from the one that was read. Its write,
however, arrived at the burst check after the group and waits for it, and is
therefore still pending when the mark is applied. The mark leaves out every
granule held by a host write that is placed in the same segment and burst and
not yet done. The tracker pool reports these granules for the segment and
burst of the mark in flight (slots in PH_GROUP, by their burst within the
segment), and the pipeline adds a write still in its result register. Both
answers cover every placement up to the mark's grant and are used a cycle
later, at the compare stage. The tracker pool's answer is registered in the
grant cycle. The mark unit keeps a shadow of the result register, with each
write's segment, burst within the segment, first granule and size, and keeps
the entry that the tracker pool takes from it for one more cycle in a
register of its own. It forms
the granule masks and compares the segment and burst from these registers at
the compare stage, so no path runs from the placement into the mark unit.
The mark's segment and burst are stable from the grant on, so the later
compare gives the answer of the grant cycle, which assertion
a_queued_as_granted checks in every run. The group's own members never meet the marked
granules, so no line that was read is left out. A mark whose segment no longer
maps that burst number to the physical burst that was written changes nothing,
because every line that was read has since been removed with the segment's
chunks.

In the third case the mark first waits for any write-back of the segment in
the queue, and until its marked copy is queued, misses to the segment are held
and a prefetch fill of it is dropped. A prefetch entry of the segment that the
compare stage finds is freed if its read has not been issued. An entry whose
read is outstanding stays allocated and flagged until the response returns,
so that its fill is dropped and no demand miss merges into it, because the
read may return the copy without the mark. The marked copy's write-back
waits for that response (section 4.2). From the compare stage on,
probes of the segment are refused while the mark is busy and then while the
write-back is queued, like a demand miss. Eviction therefore needs no pinning
of entries with a write group in flight, and the mark waits only on downstream
responses and the write-back queue, none of which waits for a burst. A mark is
skipped for a bad descriptor and for an uncorrectable read of its own. One
mark is pending at a time, also while it waits for a fill, so a second mark
is accepted only after the first one's o_mark_done. A mark under a
recompaction lock is overwritten by the descriptor that OP_RECOMP_DONE
installs, so the repack must mark every line it reads poisoned.

A mark sets a line's bit only when the line's current offset lies in the
marked burst, in the copy of the descriptor that it updates (design review
finding 14). Placement moves a growing line only to the tail. A line moved
since the group's pass therefore lies in another burst, or in the same burst
on granules above the tail of that pass, which no live mask of the group
held. Its write is also still pending, so its granules are left out as above.
A zeroed line has no live granules. The mark logic needs no change for the
placement rule of section 4.1.

4.4 Write path
--------------

A full-line write is compressed on its way into the slot's write buffer, so its
code and size are known before its OP_WRITE enters the pipeline. The compressor
tries all eight encodings in parallel and takes three stages. A partial write
passes its data and strobes into the write buffer unchanged, is sent as
OP_PREAD to read the old line, and after the merge its compressed line is sent
as OP_PWRITE.

4.5 Codec
---------

The encoder sits on the downstream write path and adds the check bits of all
eight codewords, XORing POISON_E into both check symbols of every codeword in
the request's poison mask. The decoder computes both syndromes of all eight
codewords in one stage. A clean burst leaves after that stage, and a burst with
errors takes two more stages, which locate, check the device and correct.
Codewords in the request's ignore mask are left out of the device check. The
syndrome reported with a burst is that of its lowest codeword outside the
ignore mask that was corrected, or that is reported uncorrectable and has a
non-zero syndrome. A clean codeword reported uncorrectable only because the
device check failed is passed over, because its syndrome tells nothing. The
codec keeps the 40 device counters and the failed-device flags.

The device check works on sets of devices (Interface specification, section
4.9). The locate stage (``mcc_ck_locate``) compares S1 with S0 times each of
the ten locators, which gives the plain device k, and compares S1 XOR 0xEE with
the same ten products, which gives the device j of a poisoned codeword with one
device's error. Both are constant multiplies and equality compares, with no
division, and the ten products are shared, so the second compare adds ten 8-bit
comparators per codeword and no stage. From the same compares, and whatever the
mode, it also gives each codeword's normal-mode sets as a live codeword and as
a hole (every device when clean or poisoned) and a flag of errors. The hole
mask arrives with the ignore mask from the arbiter's side table, one cycle
after the burst. In that cycle the codec flags whether any live codeword
outside the ignore mask has errors and whether at least two lie there (a
popcount of at least two), ANDs the 10-bit sets of the live codewords into
their intersection, and beside it ORs the sets of the holes with errors. A hole
with errors is left out when no live codeword has errors, when its set is
empty, or when its set ANDed with the intersection is empty and either two live
codewords exist or the OR of the hole sets meets the intersection. A hole that
misses the intersection adds nothing to that OR's meeting, so the OR of every
hole stands for another hole, and the rule adds two gate levels beside the
intersection. The codec registers these holes to be left out, none in erasure
mode, beside the two masks. The check stage ORs them into the ignore mask,
forms each codeword's 10-bit set (all ones for clean, poisoned and ignored
codewords, k for a live codeword with errors, k or j for a hole), ANDs the
eight sets, and isolates the lowest bit of the result. When anything is
corrected a live codeword has errors, so the result holds that codeword's
device alone, and its bit selects the symbol that every codeword with errors
corrects. The codec also flags an uncorrectable codeword inside the check, and
the response broadcast carries the flag: the downstream response unit makes the
UNCORRECTABLE record and the UNCORR event from it, and the scrubber its
SCRUB_UNCORR record and its rewrite decision, so a hole left out counts
nowhere, like an ignored codeword, and a scrub rewrite writes it poisoned as
any uncorrectable hole. Idle hit latency stays at 10 cycles clean and 12
corrected (``verif_perf_latency``). Every output of the codec comes from a
register, which is loaded with the burst that leaves in the next cycle. A
corrected burst from the last correction stage goes ahead of a clean burst,
whose syndromes are checked as it enters. The codec also gives the arbiter
that choice a cycle ahead (o_valid_nxt, o_late_nxt and o_meta_nxt) for its own
response registers (section 8). A clean burst still leaves after one stage and
a corrected burst after two more. The enable of the device counters has a
register of its own, apart from the output flag. The codec's estimate alone
(``make synth-unit UNIT=mcc_chipkill UNIT_PARAMS=META_W=12``) of 16,399 cells,
2,785 of them registers, with 3 ps to spare was measured on an earlier RTL,
whose outputs left through a select after the stages, and was not run again.
The layout of the arbiter, whose response path holds the codec, meets both
corners (section 9.2).

Each request that reads a burst carries its hole mask in ``ds_req_t``. The
burst check of the tracker pool forms a line read's mask from the result's
live mask (the other live lines of the burst) and the line's own granules, and
keeps it per entry beside the ignore mask. The scrubber keeps the granules of
the live lines of all 32 bursts from the descriptor that it read, the
recompaction engine forms the mask from its own copy of the descriptor, and
the burst writer keeps the mask of the one scrub rewrite in flight. Write
groups ignore their holes and send no hole mask. The arbiter's read side table
is 8 bits wider for it. The arbiter writes both side tables (the R copy with
the masks, the B copy without) in the cycle after it issues the command, from
the entry or held row that the command left (section 8). Its AR or AW leaves
the channel register a cycle after issue at the earliest, and AXI puts its R
or B at least a cycle after that handshake, so every look-up finds its entry
written; a_side_r_written and a_side_b_written check that no look-up meets the
write of its cycle.

The two-device figures of the codec are measured on 100,000 fixed-seed faults
in each burst class, in the mix of the Test Plan (section 3), by the rows
``chipkill_two_device`` (class 0) and ``chipkill_two_device_holes`` (classes 1
to 3) of ``make test``, which match the codec to the generator's model fault by
fault, and the row ``chipkill_vectors`` prints them from the model. They are
given in the following table. A fault is miscorrected when a live granule
outside the ignore mask returns wrong data without an uncorrectable or
poisoned flag, and otherwise reported uncorrectable when such a granule is
flagged uncorrectable. The rest leave every used live granule right or flag
one poisoned only: their errors fell in holes or ignored granules only, or the
live codewords named one device and were corrected right once the holes that
missed it were left out. Classes 1 and 2 have one live codeword, whose device a
hole must name before the holes that miss it leave the check, and the holes
that fit no device leave it at once, so a two-device error that makes the live
codeword look like a third device's is corrected wrong more often there.

=============================================  =============  ============  ======  ================
Class                                          Uncorrectable  Miscorrected  Rest    Not miscorrected
=============================================  =============  ============  ======  ================
0, no holes                                    99,966         33            1       99.967 %
1, one live granule beside clean holes         53,456         642           45,902  99.358 %
2, one live granule beside poisoned holes      53,088         670           46,242  99.330 %
3, random hole mask, poisoned holes and marks  73,520         67            26,413  99.933 %
=============================================  =============  ============  ======  ================

A single-device fault beside stale holes is corrected when it leaves an error
in a live codeword, except in a burst with one live codeword where no hole with
errors names the fault's device and the fault makes a hole fit another device
(Interface specification, section 4.9). The codec test (row ``chipkill``)
checks the filed layouts of the cases below on every device. The generator (row
``chipkill_vectors``) draws 100,000 single-device faults in each family of the
following table, in the fault mix of the Test Plan (section 3). A fault that
reaches a live codeword fails when it is not corrected on its device, and one
that leaves the live codewords clean fails when a live granule reads wrong or
flagged or anything is corrected. The generator stops on a failed fault of any
family but the fourth, and on any miscorrected fault.

=============================================================  =============  =============
Family                                                         Reach a live   Failed
                                                               codeword
=============================================================  =============  =============
Stale holes 3 and 4 beside live codewords 0 to 2, 5 and 6      90,580         0
Random stale holes beside at least two live codewords          87,090         0
One live codeword 0, stale holes 1 and 2, clean holes 3 to 7,  100,000        0
whole-device faults
One live codeword, random stale holes, the other holes clean   71,799         338
Live codewords clean, stale holes 3 and 4, the fault in        0              0
codewords 3 and 7 making codeword 3 fit another device
Live codewords clean, the fault in holes only                  0              0
=============================================================  =============  =============

The 338 faults of the fourth family that fail put no error in a clean hole: in
207 of them every hole of the burst is stale, and the other 131 are single-DQ
faults whose pattern leaves the clean holes' codewords without an error. None
is miscorrected; the line reads SLVERR.

Assertions at the end of ``mcc_chipkill`` check the rule's invariants: every
corrected codeword holds the named device in its set, a live one names that
device alone, only a hole is corrected as poisoned, an empty intersection
corrects nothing and fails every checked codeword that is not poisoned, a
correction names the lowest device of the intersection, a normal-mode
correction names the device of a live codeword with errors and that device
alone, and erasure mode never uses the poisoned branch. The holes left out are
stated again from the located sets, the masks and the count of live codewords;
only holes are left out, and a hole left out is never corrected, poisoned or
named in the syndrome and is always uncorrectable. Each codeword left good is
checked to be a codeword after the correction, or a poisoned codeword for a
hole corrected on its poisoned branch. The one-device proof (``dv/formal``)
states that a poisoned codeword with an error in one symbol names that symbol
on the poisoned branch and is restored by its correction, that the set of a
codeword with one symbol in error always holds that symbol's device, that the
locator's normal-mode set of such a codeword as a hole holds that device, and
as a live codeword too unless poisoned, so that a single-device fault never
leaves a hole out against the live codewords, and that those sets agree with
the located ones in normal mode.

5 Memories
==========

Arrays above 4,096 bits go through mcc_ram_1rw or mcc_ram_1r1w to the ASAP7
macros, and smaller arrays are flops. The descriptor tags and their duplicate
copy set FORCE_MACRO of mcc_ram_1rw, which maps them to macros at every size,
so the 64 sets of the layout build are 64x25 macros as well. The arrays of the
full build and their macros are listed in the following table.

==========================  ========================  ====  =============================
Array                       Size                      Kind  Macros
==========================  ========================  ====  =============================
descriptor data             8 ways x 256 x 512 bits   1RW   16 x 256x256, two per way
descriptor tags             8 ways x 256 x 21 bits    1RW   8 x 256x32, one per way
duplicate tags for probes   8 ways x 256 x 21 bits    1RW   8 x 256x32, one per way
slot write buffer           128 x 576 bits            1R1W  9 x 128x64
slot write buffer copy      128 x 512 bits            1R1W  8 x 128x64
host port read buffer       128 x 512 bits            1R1W  8 x 128x64
burst writer build state    128 x 190 bits            1R1W  register files, tiled by the wrapper
burst writer done state     128 x 60 bits             1R1W  register files, tiled by the wrapper
burst writer mark state     128 x 65 bits             1R1W  register files, tiled by the wrapper
burst writer read state     128 x 49 bits             1R1W  register files, tiled by the wrapper
descriptor write buffer     16 x 512 bits             1R1W  register files, tiled by the wrapper
row-hammer tables           128 banks x 64 x 33 bits  1R1W  register files, one bank per row
recompaction buffer         32 x 512 bits             1R1W  register files, tiled by the wrapper
downstream read side data   256 IDs x 50 bits         1R1W  2 x 128x64
downstream write side data  256 IDs x 42 bits         1R1W  2 x 128x64
write group bodies          128 slots x 141 bits      1R1W  register files, tiled by the wrapper
==========================  ========================  ====  =============================

mcc_ram_macro_array tiles a mapped array by depth into banks and by width into
columns of one macro type, the type with the smallest total footprint
including the placement halo. Two-port arrays use register-file macros only.
mcc_ram_1rw_lanes and mcc_ram_1r1w_lanes add write lanes, LANES equal parts
of the word with an enable each. Their mapped arrays also use register-file
macros, whose write mask carries the lanes, so a lane write needs no
read-modify-write. In every wrapper the read data appears one cycle after the
read and holds until the next read. In a 1R1W wrapper a read of the word
written in the same cycle returns the old contents.

The host port read buffer also takes the corrected burst of every
read-modify-write, in the entry of the group's first slot. A write slot never
holds a host read, and its partial-write merge has read its old line before
the slot joins a group, so the entry is free. The burst is written two cycles
after its response, in the cycle in which a line of that response cycle would
leave the decompressor. A returned zero line sets a flag of its entry instead
of writing the RAM, so the only lines written there come from the
decompressor, and a landed burst and a returned line never meet at the write
port (assertion a_land_no_collision in mcc_hp_rorder). The scrub rewrite has
no host slot, and its burst lands in a 512-bit register of the burst writer.
The burst writer's state arrays are indexed by the group's first slot, with
the scrub rewrite's entry in flops beside each RAM (mcc_bw_state), so every
RAM keeps a depth of 128.

Valid, dirty, lock and pseudo-LRU bits, the MSHR list entries, the prefetch
entries, the slot state, the 64-entry on-chip stack, the spill counters, the
burst writer's group flags and small state and the error log are flops. The
burst writer keeps five flags for each of its 129 group places (busy, read
waiting, build ready, B returned and mark busy) and a B error bit, three
128 x 8-bit arrays (mark scope, bad granules and granules to mark), the scrub
rewrite's entry of each state array, the 128 x 8-bit order of accepted marks,
two 512-bit landing stages, the scrub rewrite's 512-bit landing register, the
512-bit assembly register of the write it builds and the 512-bit data register
of the write it sends. The error log has
two places beyond its 16, so the records of a cycle are written before the
LOG_POP write of that cycle is decoded, and the pop reaches only the pointers
and the count. The side data of a downstream read (tag, burst and ignore
mask) are read from their RAM when R is taken and reach the decoder with the
burst in its first stage, so the arbiter keeps no per-ID flops beyond the busy
map from which free IDs are chosen.

The tracker pool keeps three order matrices in flops, because every row is
read and cleared in every cycle. They are listed in the following table.

=======================  =========================  ======  ======
Matrix                   Bits                       Full    Layout
=======================  =========================  ======  ======
line check wait matrix   TRACKERS x TRACKERS        16,384  1,024
burst check wait matrix  (TRACKERS + 4) squared     17,424  1,296
allocation-order matrix  TRACKERS (TRACKERS - 1)/2  8,128   496
=======================  =========================  ======  ======

6 Hazards
=========

The tracker pool (mcc_tracker_pool) keeps the slot state, the allocation and
the allocation-order matrix in its top module, and its functions in the
submodules that the following table lists. Each submodule carries the
assertions of the logic it holds.

======================  ====================================================
Module                  Function
======================  ====================================================
mcc_tp_alloc            free slot pick and write cap
mcc_tp_slot             phase and fields of one slot
mcc_tp_line_check       line check (section 6.1)
mcc_tp_sched            offer to the descriptor pipeline, read-first pick
mcc_tp_burst_check      burst check and write groups (sections 6.2, 6.3)
mcc_tp_cmp_path         compressor input and write line buffers
mcc_tp_park_read        reads taken from buffered writes (section 6.4)
mcc_tp_return           decompressors, zero lines and o_ret (section 6.4)
mcc_tp_writes           merge queue, write completions, mark busy granules
mcc_tp_status           segment query, flush status, background waits
mcc_tp_wish             recompaction wishes of parked writes
mcc_tp_errors           error record queues and statistics
mcc_tp_oldest           allocation-order matrix
======================  ====================================================

The write cap keeps at most 96 write slots (WRITE_CAP, three quarters of
TRACKERS) busy. mcc_tp_alloc counts them in writes_r, which rises with a
write's allocation and falls with the releases of write slots. The releases
are counted over two cycles, first in groups of 16 slots into registers and
then across the groups into writes_r, so that no popcount of all slots lies
between the slots' write flags and the count. writes_r then still holds the
writes released in the cycle before, and a registered flag (rel_any_r) shows
that at least one such release is in flight. Since writes_r never exceeds the
cap, the true count is below the cap exactly when writes_r is or a release is
in flight, so o_write_ok and o_write_closed are exact. Assertions
a_write_count and a_write_ok_exact compare the count and o_write_ok with the
busy write slots in every cycle.

Synthesized alone at full size (``make synth-unit UNIT=mcc_tracker_pool``,
which sets TRACKERS=128), the tracker pool has 488,279 cells, 78,431 of them
registers, and an area of 71,546, and its layout estimate misses the clock
by 65 ps on its port budgets. The latest paths run from the merge select to
o_write_ready (65 ps short), from the read registers of the group table and
the write buffer's RAMs to o_grp and o_wbuf_data (41 ps short), and from the
segment query into the parked flags (12 ps short). In the full build these
paths meet the clock (``make synth``). No path into the write count is among
them.

6.1 Line check
--------------

The line check is made at allocation, by a parallel compare of the new line
address with every slot's register. A new slot waits while an older slot holds
the same line and either of them writes, so requests to one line are carried
out in allocation order. A slot leaves the line check when its line is done,
which for a read is when its data has been captured on o_ret. A
multi-line burst therefore never waits on itself through another ID, and a
parked or merging write blocks only its own line. Write slots are released when
done and read slots when the host port reports o_rsent.

A read whose wait row holds only writes with their compressed line in the
write buffer takes its line from the newest of them (phase PH_TAKE), and waits
neither for the burst writer nor on the free stack. A full-line write is
buffered from its compression at allocation. A partial write is buffered once
its merged line has been compressed (op OP_PWRITE), so a read behind a partial
write whose merge is not done waits as before. The tracker pool marks buffered
writes on i_buffered, and the line check marks reads whose wait row holds
nothing else on o_take_ok. A read's wait row holds writes only, because two
reads of a line do not wait for each other.

The line check keeps a tail flag for each slot. A write sets its own flag at
allocation and clears the flags of the slots it waits for, so the flag marks
the newest write of each line in the check. Writes of one line leave the check
in allocation order, so the tail is the last write to leave. A read records
the index of the tail write of its line at allocation and presents it on
o_take_src. Assertion a_src_newest checks that every other write in the read's
wait row is also in the source's wait row, which makes the source the newest
older write.

When the read is taken, its row is cleared through the chain's clear port
(i_clear), in the same cycle as any allocation. The read stays
in the line check until its line returns, so later writes to the line still
wait for it and are never seen by it. A read older than a write is never in
that write's wait row and so never sees its data. The writes the read took
from keep their order and their burst release. Assertion a_line_exclusive
allows a taken read beside the writes of its row at the take only.

A buffered write that completes while reads wait to take its line stays in
their wait rows until they have taken it, and until its write-done is sent it
is also matched by new reads of its line (section 6.4). Such a write has left
the line check for every other purpose, so a later write to its line waits
for those reads only.

Slots in PH_QUEUE that the line check does not block are offered to the
descriptor pipeline oldest first in allocation order, through the first port
of the allocation-order matrix, whatever their operation, unless the pipeline
refuses writes (see below). The operations are listed in the following table.

==============  ===========================================================
Operation       Queued
==============  ===========================================================
OP_READ         at allocation, unless sent to the pipeline at once
OP_PREAD        at allocation, unless sent to the pipeline at once
OP_WRITE        when the compressor writes the line into the write buffer
OP_PWRITE       when the merged line of a partial write is compressed
OP_WRITE retry  when an unpark queues a parked write again
==============  ===========================================================

The pick is made a cycle ahead into a register, and the request register
holds the offer until the pipeline takes it, as the pipeline's handshake
requires. A new read or partial write goes to the request register at its
allocation when no read is held in the pick register.

OP_WRITE and OP_PWRITE need room in the pipeline's descriptor write buffer
and free queue. OP_READ and OP_PREAD need no such room. The descriptor cache
shows the room a cycle ahead in a register (o_write_room), and the pick
register offers a write only in a cycle in which room is shown, so a write is
never refused for room and never sits in the request register in front of a
read (assertion a_write_room_shown). While no room is shown, the pick takes
the oldest waiting OP_READ or OP_PREAD slot through the seventh port of the
allocation-order matrix, ahead of older writes, and a held write gives way to
it and returns to the queue (assertion a_sched_swap_read). The pipeline can
still refuse a write for a busier requester (a fill, mark, flush, replay, held
miss or background request), as it refuses a read. Once it has refused the
last write offered, the oldest read also goes first, at most eight times in a
row while a write waits (assertion a_read_first_bound). The flag clears when
a write is taken in the first cycle of its offer. A new read goes to the
request register at its allocation ahead of a held write while no older read
waits, though not twice in a row while that write has room, so a read is not
delayed by the write offers of a busy buffer. Requests of one line keep their
order, because the line check blocks a slot behind every older slot of its
line where either writes. Requests of different lines of one segment are
order free (Interface specification, section 3.3), and the descriptor
pipeline takes each segment's operations in the order in which it receives
them.

Before the room signal, the pipeline refused a write while its write buffer was
full and kept the refused request stable, so a read that arrived behind it
waited for that write's room, up to 6 cycles before the pipeline in
``verif_perf_slow_writes``. Before the read-first pick that preceded it, reads
waited behind every older write in age order, up to 188 cycles. Giving reads
priority over writes at all times, with one pick in four for a waiting write,
gave a worse mean wait before the pipeline on ``verif_perf_worst_read`` (148
to 154 cycles against 136 to 141, seeds 1 to 4), so a read goes ahead of a
write that has room only at its allocation or after a refusal. Without the
read-first pick after refusals for busier requesters, the worst read of
``verif_perf_worst_read`` was 369 to 380 cycles against 355 with it, because
under fills in most cycles the writes then kept their age order. Without the
new read ahead of a held write with room, ``verif_perf_slow_writes`` measured
14 cycles, because a read allocated in the cycle of a write's offer waited two
cycles in the queue.

The read-first pick, the step before the room signal, gave the worst reads in
the following table, in cycles,
from the rows of ``make test`` on seed 1 unless the row names a seed. The
slowed-write row counts cycles above the DRAM read latency. The figures before
are those of the last CI run (Mobridge-MCC Known issues, section 2). Seeds 2
and 4 are the ``verif_perf_worst_read`` row run with ``--seed``.

==================================  ======  =====  ======
Row                                 Before  After  Target
==================================  ======  =====  ======
``verif_perf_slow_writes``          197     15     10
``verif_perf_worst_read``           374     381    400
``verif_perf_worst_read_seed3``     422     373    400
``verif_perf_worst_read`` seed 2    381     370    400
``verif_perf_worst_read`` seed 4    351     339    400
==================================  ======  =====  ======

With the pick ``verif_perf_nonblocking`` measures a hit latency of 10 cycles
above DRAM with 32 misses in flight and ``verif_perf_throughput`` 1.00 lines
per cycle, both met. On seed 3 the worst reads now wait 111 to 126 cycles
before the pipeline, against about 150, and up to 156 in it, with all MSHRs
busy at the peak. Most refused cycles there are fills (2,955 of 4,596), which
the pipeline grants ahead of every request, so the rest of that wait lies in
the pipeline and not in the offer order.

No path of the read-first pick is among the latest paths of the tracker
pool's synthesis estimate (section 6). Three choices keep the slot logic off
those paths. The compressor's owner is set a cycle ahead (section 6.4), so
its input select does not come from the request's valid and write bits
through the allocation. The wish unit picks its slot by a balanced tree over
the slots after the last one sent and then all slots, not by a chain of
priority selects. The parked-write and scrub-wait ages are selected by the
allocation-order matrix's one-hot pick (o_win), so no encoder and decoder lie
on the path from the slot phases.

6.2 Burst check
---------------

The burst check is made when the burst_op_t arrives, on the physical burst
number, so a chunk that was freed and handed to another segment still waits for
its old readers. A writer (a new write group or a scrub rewrite) waits for
every entry that holds its burst at arrival, readers included, so two rewrites
of one burst never overlap. The order is that of arrival at the check and not
age, because a partial write's second pass or a replayed miss can arrive after
younger slots. A read is granted at arrival, also while a group owns its
burst. A rewrite leaves the granules of every live line outside the group
unchanged, and codeword j covers granule j only, so the read gets its line
whole from before or after the rewrite. Reads of one line are ordered against
its writes by the line check, and recompaction, which moves lines, waits for
every read of its segment. A read releases its burst when its TAG_LINE
response arrives, and a write group when the burst writer sends o_brel.

Granted host reads that wait for the downstream port are offered oldest first
in allocation order, through the sixth port of the allocation-order matrix.
The burst check presents them on o_ds_cand and takes the matrix's pick on
i_ds_pick_valid and i_ds_pick_idx. Slot numbers do not give that order,
because a new line request takes the lowest free slot. Only host slots read
lines (assertion a_ds_host_only).

The pick is made a cycle ahead. The burst check registers the matrix's
winner, valid and slot index, and loads the request register from that slot
in the next cycle if the slot is still a candidate. The slot loaded in a
cycle leaves the set on o_ds_cand in that cycle, so the winner registered
with it is the next oldest, and reads that wait leave one a cycle. A
registered winner that is no longer a candidate loses its cycle to the next
registered winner (assertion a_ds_pick_kept). The request register holds the
offer until the arbiter takes it. o_ds_req comes from that register alone,
with its mask fields zero, and the masks leave on o_ds_mask through one
two-way select (section 8). The one-cycle lag allows the
following.

* A read that becomes a candidate in cycle n can be picked from cycle n+1,
  and not in cycle n.
* A read that is granted only after it arrives, later than a younger read
  was registered as the winner, goes after that read. Among reads that have
  been candidates for at least one cycle the order stays exact.
* A read that arrives while nothing waits and the request register is free
  is offered from the result in its own cycle, as before. One that arrives
  while no other read waits but the register is busy becomes the registered
  winner at once.

An offer already in the register stays ahead of reads that arrive later,
also of an older one that the line check held back. Demand commands still
reach the arbiter oldest first, as the Interface specification (section 3.4)
states. The ``verif_release_read_age_order`` row of ``make test``, run with
``--seed`` 1 and 2, counts 0 waiting reads issued out of age order, and the
``hazard`` unit test checks the order of reads whose slots were allocated
out of slot order. With the registered pick ``verif_perf_latency`` measures
10 and 12 cycles, ``verif_perf_throughput`` 1.00 lines per cycle and
``verif_perf_worst_read`` 374 and 351 cycles on seeds 1 and 4 (the rows of
``make test``, run with ``--seed``).
No path of the registered pick is among the latest paths of the tracker
pool's synthesis estimate (section 6).

A read normally leaves the granules of marked lines out of the device check.
A read that arrives while a writer holds its burst, waiting or granted, is
issued with every granule outside its own line in its ignore mask instead.
Such a read can be served after the rewrite, and the rewrite may write a
neighbour poisoned that the read's lookup found unmarked. A poisoned codeword
that also carries a device error below CORR_LIMIT decodes as uncorrectable,
and outside the ignore mask it would fail the device check of the whole burst.
The read's own line keeps its own codewords in the check, so a single-device
error in it is still corrected.

The burst check takes one result in every cycle, in every state. Each result
belongs to a slot whose burst-check entry is free (assertion a_take_free), and
a group's state lives with the slot of its first member, so nothing between the
pipeline and the slots can fill. A read, a hit or a write is therefore never
refused because writes wait for the burst writer or for the downstream port.

The live and poison masks of a result are used only one cycle after the
result is taken, as they arrive from the descriptor pipeline on i_bop_mask.
A read is granted from the result
itself. Its ignore and hole masks are formed in the next cycle, the first of
its offer, and leave on o_ds_mask beside the request register, so a read
granted at arrival gains no
cycle. A read that waits for the downstream port takes the same mask, forwarded
in that cycle and kept in its entry afterwards.

A result looked up before a mark always reaches the check while the marking
group still holds the burst. The result register is emptied in every cycle,
so such a result is taken no later than the cycle of o_mark_done, and the
burst writer releases the burst a cycle or more after it. A read of the
marked burst therefore meets the writer and is issued with every granule
outside its own line in its ignore mask, as above. A rewrite (a write or a
scrub rewrite) of that burst taken in the cycle of o_mark_done joins the
marked granules to its poison mask one cycle after the take, with its own
masks. The result register itself is never changed by a mark.

Groups that wait in the burst check take the same granules, outside their
members, with o_mark_done, since none of them can be granted while the
marking group owns the burst. Every slot that leads a group compares its
segment, burst within the segment and physical burst with the mark in
parallel, and keeps the granules in its own entry. They are joined to the
group's poison mask when the group is handed to the burst writer. A later
group therefore leaves the newly poisoned codewords out of its read's device
check and writes them poisoned again. Without this, a device error below
CORR_LIMIT would fail that check and the group would write the good lines
around the marked one poisoned. Reads that wait in slot state need no update:
a read that arrives while a writer holds or waits for its burst already has
every granule outside its own line in its ignore mask. The flags and the slot
update are set from registers, so no new path is added to the compare stage.

6.3 Write groups
----------------

BOP_WRITEs to one burst that are not separated by another write form a group,
whose state lives with the slot of its first member. A slot leads at most one
group, so every write and every scrub rewrite finds room. The open group is
built in one register. When it is sealed, its members, the live and poisoned
granules outside them and need_read are written to a RAM of one entry per host
slot at the leader's index, or to a register for the scrub slot, the only
reserved slot that leads groups. The burst, segment, burst within
the segment, member granules and the granules of marks made while the group
waits stay in flops of the leader's entry, because marks compare them in
parallel. Reads of other bursts pass groups that wait for the burst writer or
for their burst.

A group is sealed by a write to another burst, a scrub rewrite or a read of
its own burst, after 8 cycles without a new member, or in the cycle after its
members cover all eight granules or reach 8. The one-cycle delay lets the last
member's masks arrive, and it keeps the RAM at one write per cycle. A group is
also sealed at once, without the idle spell, when no write can follow it. That
is the case while all 96 write slots of the write cap are in use and none of
them is before its group, that is compressing, queued, in the descriptor
pipeline, parked or reading its old line for a merge. No write is then
allocated until a slot is released, so waiting would only delay the group's
read-modify-write. The allocation registers this condition from the slot
phases and the write count (o_write_closed of mcc_tp_alloc). A write counts
as before its group from its allocation cycle and no longer from the cycle
its BOP_WRITE is taken, so a group opened by the last write is sealed in the
cycle after its member arrives, like a full group. Assertions
a_closed_no_alloc and a_closed_no_write check that no write is allocated and
no BOP_WRITE is taken while the condition holds. Reads of
other bursts pass an open group, because the host port interleaves reads with
writes and sealing on every read would split each group into single lines,
each with its own read-modify-write. The group reads the burst first
(need_read) when live granules lie outside its members. A sealed group whose
leader is granted is read from the RAM and goes to the burst writer as group_t
through a valid and ready handshake. While the burst writer holds a group off,
the sealed groups behind it wait in their leaders' entries and every other
result is still taken. The burst writer reads
with TAG_RMW if needed, merges member granules from the write buffer with the
other live granules from the corrected read data, writes free granules as
zero, and writes the burst with TAG_RMW. Live granules outside the group that
read uncorrectable or poisoned, all of them after a read bus error, and the
granules of marked lines are written poisoned. On the B the burst writer sends
o_done for every member and o_brel for the leader.

Sealed groups that hold their burst go to the burst writer oldest first, by
the age of the slot that leads them, and never by slot number or in strict
allocation order. The burst check grants a burst in arrival order, and a
partial write's second pass can arrive after a younger write's group. When
that younger group holds the burst, the older group waits for it, so a queue
in allocation order would hang both. Only groups
whose leader is granted and not yet sent are candidates (o_grp_cand). Host
groups are ordered through the eighth port of the allocation-order matrix,
which is right for any wait, because it records the order of allocations and
never compares ages. The scrub rewrite, whose slot is not in the matrix, takes
its place when its group forms, behind every host slot allocated by then and
ahead of every later one (scrub_after_r in mcc_tp_bc_groups).

The pick is made a cycle ahead into a register, as for line reads. The entry
loaded in a cycle leaves the candidates of that cycle, so groups that wait
leave one a cycle. A picked entry stays a candidate until it is loaded,
because only the load marks it sent and a leader is released only once sent.
A group that becomes the only candidate while no pick is registered is
loaded in the same cycle through the lowest-slot encoder, so a lone group
reaches the burst writer as early as before. Several groups that become
candidates in one cycle wait a cycle for the registered pick. Assertion
a_grp_dispatch_holds checks that every dispatched group is sealed, holds its
burst and was not sent before, and a_grp_dispatch_oldest that no group that
was a candidate when the pick was made is passed over by a younger one,
against allocation numbers that never wrap. The ``hazard`` unit test drives
that case and checks groups handed over by allocation order
where slot order differs, with the scrub rewrite in its place.

A scrub rewrite is a group of no members that always reads, on the reserved
scrub slot. The scrubber submits its next operation on that slot (a scrub
rewrite or a descriptor fix) only after the pipeline has passed the previous
one (o_scrub_looked) and the burst check neither is offered nor holds the
slot (o_scrub_held). A scrub rewrite therefore never finds its slot held, and
nothing waits at the burst check for it. Both signals cross between the units
from registers: the descriptor cache reports the lookup a cycle after its
compare stage, in the cycle the operation reaches the burst check, and the
scrubber registers the held flag, so the slot stays busy without a gap.

The burst writer holds nothing across a DRAM round trip. It takes a group in
every cycle after reset, keeps the group's state in arrays indexed by the
group's first slot (the scrub rewrite by slot TRACKERS + RSV_SCRUB), and tags
its downstream read and write with that slot. Read-modify-writes in flight are
therefore limited by the write slots alone. Its stages are listed in the
following table.

==========  ==========  ==============================================================
Stage       Holds       Work
==========  ==========  ==============================================================
Accept      nothing     Writes the state arrays and flags the group for read or build
Read issue  one read    Picks a waiting read round robin and sends it with TAG_RMW
Landing     two bursts  Registers the response twice, writes the burst into the first
                        slot's read buffer entry, records the bad granules and
                        requests the mark
Build       one group   Picks a ready group round robin, reads the landed burst and one
                        member a cycle into the assembly register and loads the write
                        into the request register
Completion  one group   Picks a group whose B has returned, waits for its mark, sends
                        o_done for each member and o_brel with the leader's done
==========  ==========  ==============================================================

A group whose read finds no other read waiting and the read stage free enters
the stage in the cycle after it is taken, with the read fields of the group
itself, because the state RAM is written in that same cycle. A B that finds no
other B waiting and the completion stage free enters that stage in the same
way, so neither waits a cycle in the pending flags. The read issue and the
build share the downstream request register and take turns when both wait. The write's data is copied into a register of its own
when the write is loaded, so the next group is picked in the same cycle, and
a group of n members without a read takes n + 2 cycles of the build. The
build reads the landed burst through the read buffer port of the
partial-write merge, and the two take turns, with the data returned in
request order. Members and live neighbours never share a granule,
so the burst and the members enter the assembly register in any order, and
granules outside the keep mask leave as zero.

The burst writer has five modules below its top, which are listed in the
following table. The top keeps the group intake, the build and
bad-granule state, the landing registers, the downstream request register
and the busy flag of each group. Each module checks that its own pending
flags name only busy groups.

============  ==============================================================
Module        Work
============  ==============================================================
mcc_bw_read   Read state, pending reads, round-robin pick and read stage
mcc_bw_build  Build pick, assembly register and read buffer port turns
mcc_bw_mark   Mark scope and mark state, mark pick and the done order queue
mcc_bw_done   Completion state, pending Bs, completion stage and release
mcc_bw_merge  Partial-write merge of the oldest captured line
============  ==============================================================

When the read leaves live granules to be written poisoned that are not yet
marked, the burst writer asks the descriptor pipeline to mark their lines as
soon as the read lands. The request names the segment, the burst within it,
the physical burst and the new granules, and the pipeline answers every
accepted request with one done pulse, in request order, once later lookups
see the mark. The members'
dones and the release of the burst wait for that pulse, so no request can
reach the burst between the poisoned write and the mark. The burst writer
keeps the accepted marks in request order in a queue of 128 and offers a new
mark only while that queue has room for it. The mark is normally
done long before the B returns. The mark port is listed in the following
table.

=============  ===  ============  =====================================================
Port           Dir  Width         Description
=============  ===  ============  =====================================================
o_mark_valid   out  1             Mark request valid, held until accepted
i_mark_ready   in   1             Request accepted
o_mark_seg     out  SEG_W         Segment that owns the burst
o_mark_sburst  out  SBURST_W      Burst within the segment (offset bits [7:3])
o_mark_gran    out  GRANULES      Granules newly written poisoned, never zero
o_mark_burst   out  BURST_ADDR_W  Physical burst that was read
i_mark_done    in   1             One pulse per accepted request, in request order
=============  ===  ============  =====================================================

6.4 Return path
---------------

A TAG_LINE response goes to the decompressor with the slot's code and first
granule, and the line leaves on o_ret. Its response is SLVERR on a bus error or
when any granule of the line is uncorrectable or poisoned. The return path
never waits on a unit that can wait on it. The host port's read buffer entry is
reserved with the slot before the AR is issued, and work that follows a return
(the partial-write merge and the second pass through the pipeline) is recorded
in slot state and picked up from there, oldest first, instead of being pushed
through token FIFOs that could fill. The merge takes the oldest slot whose old
line has been captured (o_mrg_pend), reads the old line from the read buffer
and the new bytes and strobes from the write buffer, and returns the merged
line to the tracker pool, which compresses it into the write buffer and sends
OP_PWRITE. The merged line leaves the burst writer from a register with a
valid and ready handshake, because the entry select and byte merge together
with the compressor's first stage do not fit in one cycle.

Host writes and merged lines share the compressor. Its owner for each cycle is
set a cycle ahead in a register, so that the compressor's input select does
not depend on the request. A merged line that waits owns the next cycle, and
after a merged line is taken the merge keeps the next cycle unless a host write
waits, so merged lines in a row go in every cycle and the two sources
alternate when both wait. o_mrg_ready is the owner register. A merged line
that arrives while the host owns the compressor is taken one cycle later than
before, and in a cycle that the merge owns with no merged line a host write
waits. Assertion a_cmp_owner checks that only the owner enters the compressor.
The compressor's first stage forms the word differences of the host line and
of the merged line side by side and takes those of the owner after the
subtracts, so the owner register's fan-out does not lie before them.

A read taken from a buffered write goes through decompression like a
returned burst (mcc_tp_park_read). The unit picks the oldest read marked on
o_take_ok, through a fifth port of the allocation-order matrix, reads its
source index in a second stage, and takes the read in the next cycle in which
the held register is free. The take reads the source slot's compressed line
from a copy of the write buffer's data (u_wbuf_take), which every compression
writes beside the write buffer and whose read port serves the take alone, and
its code from slot state. Neither an allocation nor the burst writer's reads of
the write buffer delay a take. The line is held in a register and enters
a second decompressor at granule 0 in the first cycle without a TAG_LINE or a
TAG_RMW read response, so the two decompressors never return in the same
cycle, and the returned burst's path into the first decompressor gains no
select. o_ret takes the second one's line with OKAY and no error kind. A
TAG_RMW burst lands in the host port's read buffer two cycles after its
response, the cycle in which a taken line would leave its decompressor, so a
take waits out that cycle too. A pick is dropped when the read stops being a
candidate or the source leaves the read's wait row before the take, and the
read then waits in the line check as before. One read is taken every third
cycle at most.

The source slot is lent to the read from the take until the held register
has captured its line, the cycle after the take (o_lent and o_lent_slot of
mcc_tp_park_read). The held register is the second decompressor's input
register, so from then on the line no longer lives in the slot's buffer. A
lent slot is not released: a write that completes while lent goes to
PH_HOLD and is released in the first cycle in which it is neither lent nor
holding its burst (assertion a_lent_kept). A source in the read's wait row
has not left the check, so it is not released in those two cycles anyway,
as assertions a_park_take_held and a_park_take_captured check, and the lend
keeps the buffer whole should that ever change. After the capture the slot
may be retried, written, released and allocated again while the read still
waits for the decompressor, and the read returns the line it took. The
``tracker_pool`` unit test checks the data of every taken line and counts
lent slots allocated again before the read's line returned (12 on seed 1).

A write that completes while reads of its line still wait to take its line
is kept for them (o_keep of mcc_tp_line_check). A zero line completes at its
descriptor update and any other line at the B of its group, which can come
one to three cycles after a read of the line took its slot, before that read
is picked. Had the write's leave cleared the read's wait row, the pick would
be dropped and the read would go through the descriptor pipeline to the zero
return or a DRAM read, 36 to 53 cycles after its allocation against a bound
of 31 (``verif_lend_buffered`` and ``verif_lend_parked``, seed 3). The line
check therefore counts for each write the reads that took it as their source
(rcnt_r), up at a read's allocation and down at its take. A buffered write
that leaves with reads counted stays in their wait rows (keep_r), so they stay
candidates. It stays buffered for this unit and counts as lent, so at its
write-done it goes to PH_HOLD and is not released. It leaves the rows in the
cycle after its count has returned to zero, so the take's select does not
reach the chain's leave. New slots do not match a kept write, with two
exceptions for reads of its line. A read allocated in the cycle in which a
buffered write leaves matches it. A read allocated after that, until the
write-done has been sent (o_wdone_valid), matches the write too when it
completed OKAY and is still the newest write of its line (i_closing, with the
tail flag, which a new write to the line clears). Both take the write's line
with no descriptor lookup (Interface specification, sections 3.4 and 5.6). A
new write of the line matches the waiting reads and not the kept write. The
count and the keep flag add 9 flip-flops for each slot. Assertions a_keep_left
and a_keep_no_alloc check that a kept write has left the check and is not
allocated again, a_rcnt_bound that the count neither overflows nor is taken
below zero, and a_close_left that a closing write is out of the check. With
the keep, ``verif_lend_buffered`` and ``verif_lend_parked`` meet the bound on
seeds 1 to 4. The worst read of a buffered line reaches the host port 17
cycles after its allocation, and every read of a parked line keeps a margin
of 14 cycles or more.

The held line waits for the decompressor at most 12 cycles. Once it has
waited 8 cycles, o_rsp_hold asks the downstream port for a pause, and
mcc_ma_resp registers it and holds o_mem_rready low from the next cycle until
the line has gone. The decoder returns a burst one cycle after taking it, or
three cycles when it corrects it or follows a corrected burst, so three
cycles without read data give a cycle with no read response at its output,
in which the held line enters the decompressor. RREADY is low for at most
five cycles in a row for each held line, and only when read responses have
filled the 8 cycles before. Assertion a_hold_bound checks the bound. The
``tracker_pool`` unit test models the pause, sends read data of other units
in every cycle for a fifth of its run and reaches the pause 58 times on
seed 1.

A read becomes a candidate in the cycle after its allocation when every write
it waits for is buffered by then, and otherwise in the cycle after the last of
them leaves the compressor. Its bound is given in the following table, where n is the
number of reads taken or dropped before it from the cycle it becomes a
candidate (at most the two already picked and the older candidates) and w is
the number of cycles in that time in which the held line waits because a
TAG_LINE or TAG_RMW read response arrives. The held line of each read taken
waits at most 12 cycles, so w is at most 12 (n + 1).

==============================  ==============================================
Case                            Cycles from becoming a candidate to the take
==============================  ==============================================
No other candidate, held free   2 (3 from the allocation)
General                         at most 2 + 3n + w, so at most 14 + 15n
==============================  ==============================================

The bound holds at any allocation rate and any use of the write buffer by the
burst writer. Only the return path, which TAG_LINE responses take first because
they cannot wait, adds w, and the pause of the read data bounds it. The line
then reaches o_ret at most 16 cycles after the take. ``verif_tp_buffered_read_load`` (``make test``)
checks the first case under an allocation in every cycle, and the general case
on four burst reads of 8 buffered lines each, where the bound was met with no
slack.

Assertion a_take_ready checks that the source is buffered, is in the read's
wait row, and that every write of the row is buffered. Assertion
a_park_take_entry checks that it is a write of the same line whose buffer entry
is not written in that cycle. Assertions a_park_take_held and
a_park_take_captured check that the source slot is allocated in the take cycle
and in the next, when the held register captures the line. Assertion
a_hold_stable checks the held line's handshake.

A read that took its line returns OKAY with the written data. If the write
later fails (a downstream error on its burst, or an uncorrectable descriptor
of its segment), the write's B is SLVERR while the read has already returned
the written data. A read issued after that B reads the line from DRAM.

7 Space Manager
===============

7.1 Free stack
--------------

The on-chip stack holds 64 pointers in a ring, and two more wait above it in
offer registers (mcc_sm_stack). The space manager offers both to the
descriptor pipeline, the first on o_stk_valid and o_stk_chunk and the second
on o_stk_next_valid and o_stk_next_chunk. The placement takes a chunk in its
own cycle, and the descriptor cache sends the pop from a register in the next
cycle, so the pop no longer depends on the placement's decision. In that next
cycle the first offer is still the chunk just taken, so a take in that cycle
uses the second offer. The pop removes the first offer, the second moves up,
and the ring top refills the free register in the same cycle. A write parks
only when the offer it may use is empty, and the space manager then unparks
the writes in the first cycle in which that offer holds a chunk again. Takes
in consecutive cycles thus get distinct chunks while the ring holds any.

The following rules hold for the ring. The space manager refills 16 pointers from DRAM
when the stack holds fewer than 16 and spills 16 when it holds more than 48. A
refill or spill starts only after the response of the previous stack transfer
has returned, so a refill never reads DRAM entries that a spill has not yet
written. Downstream responses are registered at the space manager's input,
because the response valid arrives late in the cycle from the codec through
the downstream arbiter. Stack transfers, init writes and recompaction reads
therefore see their responses one cycle after the arbiter. Requests leave with
their burst addresses in registers. Init steps its address from DESC_BASE and
then from STACK_BASE, and a stack transfer is offered one cycle after the stack
raises it, once the sum of STACK_BASE and its block number is registered.
The downstream port takes init first, then a stack transfer, then
recompaction, and a held offer keeps its source. This choice is formed a cycle
ahead into a one-hot register, and the request of init or of a stack transfer,
with its stamp, is stored a cycle ahead in a register of its own. o_ds_valid
and o_ds_req therefore leave registers through a two-way select between that
register and the recompaction engine's request, and the write data through a
three-way select by the same one-hot register. Assertions a_ds_pick_onehot,
a_init_valid_r and a_xfer_offer_r check the registers against the state they
stand for. In the space manager's layout (``make pnr``, section 9.2) the worst
paths to o_ds_req and o_ds_valid have 236.1 ps and 282.2 ps to spare at the
default output share of 0.30.
The stamps of init, a stack transfer, deallocate and a recompaction job follow
age_keep while they wait, so each port keeps the stamp of an offer's first
cycle in a register until the offer is taken (section 8). A recompaction
command holds its stamp from the cycle it is loaded, and may wait unoffered
while init or a stack transfer holds the downstream port, so the space manager
keeps that stamp through age_keep from the first cycle the command waits.

FREE_CHUNKS counts the offered chunks with the ring, the DRAM blocks and a
refill in flight. STACK_DEPTH counts the ring alone, 0 to 64, so up to two
free chunks on chip are outside it. Assertions check that a taken chunk was
on offer, that the pop removes the chunk taken, that back-to-back takes get
distinct chunks, and that a chunk is never pushed while it is on offer. The
chunk conservation proof counts the two offer registers as places of a free
chunk.

7.2 Recompaction
----------------

A recompaction locks its segment through an MSHR, so new operations on it merge
and wait, and it waits until no slot holds a burst of the segment, the scrub
entry included while it holds a burst of the segment for its rewrite. It then
issues the reads of every live burst back to back into its 2 KiB buffer and
repacks the lines in ascending order of their stored offsets, each at the
current position, which moves to the next burst when the line would cross one.
Chunks above the new tail are then freed, and the new descriptor is installed
with OP_RECOMP_DONE, which unlocks the segment. Every line moves down or stays,
so recompaction never allocates.

The ranking runs while the bursts are read. It starts with the reads and
takes one line per cycle in two stages. It orders the live lines twice, by
stored offset and with the growing lines of the write candidate above all
others, so both orders are ready when the walk starts.

The repack follows the read responses. Once every read is issued and the lines
are ranked, the walk takes one line per cycle as soon as the line's old burst
is in the buffer, and merges it into the assembled burst in the next cycle.
The buffer has a write port for the responses and a read port for the walk,
so a response never stalls the walk. A repacked burst is written in the cycle
in which the walk leaves it, together with its last merge, and the next line
is taken in the same cycle. A burst is written only after its own read has
returned, because AXI does not order a read behind a later write to the same
address. One recompaction therefore costs
about two DRAM round trips and a cycle per burst, and the install waits for
the B responses of its writes.

A write candidate carries a set of growing lines (mcc_sm_pkg), one bit per
line with the line's new size, and the line of its first candidate. The
descriptor cache's candidate brings one line. A candidate of a segment
already in the write queue adds its line to that entry's set, also while the
queue is full, so it no longer waits in the descriptor cache's queue. A
candidate of the segment that the engine has taken for a write adds its line
to the engine's set until the ranking starts. One repack therefore sees the
lines of every growing write parked on the segment before its lock.

The repack places every line of the set last, after the others in offset
order, so the lines that do not change keep their order at the front. The
growing lines follow in offset order at their old sizes, and the last of them
is placed where its new size stays within one burst. That line ends at the
new tail, so its retry grows in place (design review finding 1). The retries
of the others move their lines to the tail in their own order. A pass over
the line sizes alone, after the bursts are read and ranked, first checks that
every retry then fits in the chunks that the segment holds. With one growing
line the check is its new size in place. With more it is the new tail plus
twice each new size less one granule, the most that a line placed at the tail
can take with its rounding to the next burst, so the check holds whatever the
order of the retries. When the set does not fit, a second pass places the
first candidate's line alone last, as one growing line, and when that does
not fit either every line is placed in plain offset order. The other lines
still move down or stay and the growing lines stay in the segment's chunks,
so recompaction still never allocates.

A candidate sent again as a wish, after the descriptor cache's candidate
queue was full, carries no line, because the tracker pool keeps only its
segment. A wish that joins a queued entry adds nothing to its set, and a wish
that makes a new entry is repacked in offset order unless a later candidate
of the segment adds its line.

A threshold recompaction picks a segment with no slot in flight. While a
demand slot waits on the running recompaction, its downstream commands go in
the demand class at that slot's age (section 8). A slot waits on it in two
ways. The descriptor cache asserts o_recomp_demand while a host operation is
queued behind the lock operation in its list entry, with the age of the oldest
such operation on o_recomp_demand_age. Operations queued ahead of the lock
operation replay before the lock is taken and are not counted. The tracker
pool asserts o_park_wait while a host slot waits in the line check behind a
parked write, with the oldest such slot's age on o_park_wait_age. A parked
write waits for a recompaction, of its own segment or of one that returns
chunks, and only one recompaction holds the buffer at a time, so the running
recompaction is the one it waits for, whatever its segment. The space manager
registers the union of the two, with the older age, as o_promote and
o_promote_age. The cache raises threshold candidates
whatever RECOMP_EN says, while two places of its four-entry candidate queue
are free.

A growing write that starts a recompaction is not placed by it. The write stays
parked at its old size, and counted in OCCUPANCY.PARKED, until the repacked
bursts have been written. The engine then pulses o_unpark_seg, which returns
the writes parked on the segment named on o_seg_query to the tracker pool's
queue, each flagged as a retry. A retry finds the segment locked and is
linked into the lock's list ahead of the operations that merged without the
flag and behind earlier retries. At the unlock the retries replay first, in
age order, and take the room that the repack made, so growing lines of the
same segment can no longer starve them.

Two orderings keep the retry ahead. The chunks above the new tail are pushed
before the install, so a retry that needs a new chunk can take one of them.
The install waits until o_seg_busy shows no retry of the segment still queued
in the tracker pool or waiting on o_pipe_req, so every retry has merged into
the lock before it. A write recompaction made room when its repack moved a
line or lowered the tail, because a growing line that keeps its place then
ends at the new tail and its retry grows in place. The engine compares the new
tail with the locked tail, which it holds in a register until the repacked
bursts have been written. A write recompaction that made no room sends no
o_unpark_seg and lists its segment as full, as one that finds no holes does,
so its write waits for an update that leaves holes instead of starting the
same repack again.

o_unpark_seg reaches only slots that are parked. A write of the segment that
waits in the lock replays after the repack in any case, and an unpark seen in
the pipeline would turn its park result into an immediate retry. At the
install, o_unpark_other retries the writes parked on every other segment, in
case the repack returned chunks that they wait for. The writes of the
recompacted segment are left parked, because the replay has placed them
against the new descriptor. OCCUPANCY.PARKED is counted from the
slot phases, because neither pulse clears every parked write.

Candidates reach the space manager from the descriptor cache's queue, which it
empties every cycle. Write candidates wait in a queue of 4 and go first.
Threshold candidates are raised whatever CTRL.RECOMP_EN says and are kept in a
set of 16 segments, one entry per segment. While RECOMP_EN is set, the engine
takes the set's entries in turn. An entry whose segment still has a slot in
flight after 512 cycles of query, or when a write candidate arrives, is handed
back and tried again later. An entry leaves the set when a recompaction of its
segment ends.

Each entry counts the times it was handed back at the end of a whole query
(mcc_sm_cand, TRIES = 2). Handbacks for a waiting write candidate or a cleared
RECOMP_EN are not counted. An entry handed back TRIES times is forced: at its
next take the engine requests the lock right after the settle cycles, whatever
slots are in flight on the segment. Requests that then arrive merge into the
lock and wait, with the recompaction's commands promoted for them (section 8),
and the drain waits for the slots already holding bursts. A segment under
constant read demand is therefore recompacted without a quiet cycle. Each
query lasts 515 cycles from the take to the next take, so a forced entry's
lock is requested at most TRIES x 515 + 4 = 1,034 cycles after its first
take, plus the time that the engine spends on write candidates and other
entries between its takes. The ``verif_sm2_threshold_read_demand`` row of
``make test`` keeps 32 reads in flight on one segment past its threshold and
measures 1,034 cycles with two handbacks. The count is lost when the entry
leaves the set during a sweep, and a segment that the sweep finds busy is not
forced. A threshold candidate that finds the set full is not kept, so
the space manager starts a sweep over segments 0 to CAPACITY - 1 that runs
after the set is empty. Another full-set candidate during the sweep restarts
its count, so every segment is reached after the last candidate that was not
kept.

While a sweep is pending, an entry that is handed back also leaves the set,
because the sweep will reach its segment. Busy entries therefore cannot keep
the set full and the sweep waiting. An entry added after the sweep started
can leave behind the sweep's position, and it then restarts the sweep's count
as a full-set candidate would. A segment that the sweep itself finds busy
counts as visited and does not enter the set.

The write queue holds a segment once. A write candidate for a segment that is
queued already, or that the engine is recompacting for a write, is taken
without a new entry, because that recompaction locks the segment after the
write parked and so either unparks the write or lists its segment as full.
Its line joins the set as above. A line that reaches the engine after the
ranking has started is not placed last, and its write retries after the
repack like any write parked on the segment.

A write recompaction locks its segment when the engine takes its candidate.
That is at once while the engine is idle, and a threshold candidate still in
its query is handed back for it. While another recompaction holds the buffer,
the write candidate waits in the write queue and its segment stays unlocked,
where the architecture plan locks it at once. This order is safe for data,
because the repack works only from the descriptor read at its own lock, after
the drain has let every slot holding a burst of the segment finish. A request
carried out before the lock is therefore in that descriptor and in DRAM. The
line check keeps requests to the parked line behind the parked write, and
reads of that line take its data from the parked slot. Requests to the
segment's other lines are carried out as usual in the meantime, so the host
sees the same data under the same ordering rules as under the plan, and
those reads finish sooner. The ``verif_sm2_write_lock_buffer`` row of ``make test`` grows a line
of a full segment while another segment's recompaction holds the buffer,
reads the 31 other lines on two IDs and checks their data and order. All 31
reads finished before the repack of their segment began. One effect differs
from the plan. A write to the segment that arrives in this time and fits in
its chunks takes room at the tail before the parked write's retry, which the
plan's lock would replay first. If the repack then cannot place the parked
line, the write stays parked as a write on a full segment. Locking at once
needs the descriptor cache to track the host requests that wait on a second
lock and its flush to wait for a lock held ahead of the engine. Mobridge-MCC
Known Issues, section 5, lists it.

Synthesized alone at full size (``make synth-unit UNIT=mcc_space_mgr``,
which sets TRACKERS=128), the space manager has 45,502 cells, 8,658 of them
registers, and its layout estimate meets the 1,876 ps clock with 3 ps to
spare. The latest path runs from i_rc_write to o_rc_ready; the wish's ready
takes its own segment compare, so i_rc_write reaches o_wish_ready at its
last gate only. No path of the plan pass is among the five latest paths.

Every parked write keeps its recompaction until the write queue has room for
it. The compare stage cannot wait for the descriptor cache's candidate queue,
because the engine pops a candidate only after its lock and install have
passed the pipeline. A write candidate that finds that queue full is reported
on o_rc_drop with the request's slot one cycle after the compare, and the
tracker pool keeps it as a wish of that slot (mcc_tp_wish). A wish lasts while
its slot waits for its result or stays parked. The wishes of parked slots are
offered to the space manager one at a time, round robin from the slot after
the last one sent, and enter the write queue behind the descriptor cache's own
write candidates. A wish is cleared when it is sent, when its slot leaves the
park, and when o_recomp_write shows a write recompaction of its segment on
o_seg_query. Nothing else retries a parked write on behalf of its candidate.

A recompaction counts the holes of the locked descriptor and installs it
unchanged, without reading a burst, when there are none, or when a threshold or
sweep recompaction finds them below RECOMP_THRESHOLD. It then sends neither
o_unpark_seg nor o_unpark_other, so a parked write whose segment has no holes
waits instead of starting the same recompaction again. Its wish is used up,
and it raises a new candidate only after it is retried, so parked writes on
full segments leave the engine idle. A write recompaction that finds no holes
puts its segment on a list of 8 (mcc_sm_full). The descriptor cache reports
every update that leaves holes in its segment (o_hole_valid and o_hole_seg,
registered after the hole count, two stages after placement), and such an update of a listed segment pulses o_unpark and takes the segment
off the list. When a ninth segment finds the list full, the next update that
leaves holes in any segment pulses o_unpark and empties the list. Each parked
write that still does not fit then starts a recompaction again and lists its
segment anew.

While o_promote is asserted, each downstream command of the recompaction is
registered in the demand class at the age given by o_promote_age. The arbiter
promotes the commands registered before, at the space manager's output or held
aside, in the same way (section 8).

7.3 Flush and deallocate
------------------------

A flush stops only new background jobs. While it runs, the recompaction engine
takes no candidate, a threshold candidate still in its query does not lock,
and the scrubber offers no new read. A recompaction that has locked its
segment, and a scrub rewrite already submitted, run to their end, with their
commands promoted as in section 8 while a slot waits on them.

A flush raises o_hold and waits for the tracker pool's o_quiesced. Quiesced
means every host slot is free, parked, waiting in the line check behind a
parked write, or a finished read held only by same-ID order behind one of
those. Slots behind a parked write hold no burst and have not changed any
descriptor, so the flush need not wait for them. The descriptor cache then
writes back every dirty entry, found through the dirty flops, waits for the B
responses and pulses o_flush_done. A deallocate sends OP_DEALLOC on the
reserved slot for each segment of the range, which zeroes the descriptor and
frees its chunks. It keeps at most two operations unretired, because each
operation that misses waits in a descriptor list and the lists hold two
elements for the deallocate. The descriptor cache pulses o_dealloc_retired once for each
OP_DEALLOC, in order, after the last of its chunks has been taken on o_free, or
as soon as it leaves the pipeline when it has none. An operation that misses
retires after its fill and replay, so the space manager can count retirements
against the operations it sent. The deallocate ends, with o_dealloc_busy falling, the done event and
o_unpark, once every operation it issued has retired and the release queue is
empty in the cycle after the last retirement. Every chunk of the range is then
on the free stack and counted in FREE_CHUNKS.

The deallocate count, the smaller of DEALLOC_COUNT and CAPACITY less
DEALLOC_FIRST, is computed in every cycle into a register, and a deallocate
loads its count from that register when it starts. Init loads its first
chunk, its DRAM block count and its on-chip fill count from registers of the
same kind, and the recompaction engine compares the holes of a segment with a
registered copy of RECOMP_THRESHOLD. A command starts in the cycle after its
CTRL write, and the register file takes at most one write a cycle. The
configuration of the start cycle therefore held the same value in the cycle
before, so a registered term is that of the start cycle for every order of
register writes, also for a write in the cycle before the CTRL write.
Assertions in the space manager check the stable registers and the equal
terms at each start. The deallocate count is chosen from two differences
formed side by side, CAPACITY less DEALLOC_FIRST and CAPACITY less
DEALLOC_FIRST less DEALLOC_COUNT, so one carry chain lies between the
registers and the count. A RECOMP_THRESHOLD write takes effect one cycle later than
before, which the Interface specification allows (section 5.3).

In the space manager's unit estimate (section 7.2) no path into the
deallocate count is among the latest paths, and the latest path from the
configuration, into the registered on-chip fill count of init, has 34 ps to
spare. In the full build (``make synth``) the latest path of the estimate runs
from the register file's capacity register into the deallocate count, 1 ps
short of the synthesis margin of 50 ps and 49 ps inside the clock.

7.4 Init
--------

Init is sequenced by the space manager in the states of the following table.
INIT_DONE clears and INIT_BUSY sets in the cycle after init starts, so the
host port answers every line formed from then on with NOT_INIT.

========  ==========================================================================
State     Work
========  ==========================================================================
IN_DRAIN  Waits for the drain. Chunks stay on offer, released chunks are pushed and
          stack transfers run, so the requests in flight are carried out as before.
IN_HOLD   The pipeline is closed. After three cycles the drain is checked again,
          and the state goes to IN_CLEAR if it holds and back to IN_DRAIN if not.
IN_CLEAR  One cycle: the descriptor cache, the on-chip stack, the candidate set
          and the full-segment list are cleared from a register.
IN_DESC   Zero writes of the descriptors of the table.
IN_STACK  Writes of the DRAM blocks of the stack.
IN_FILL   Pushes of the on-chip pointers.
IN_WAIT   Waits for the B responses of the init writes, then sets INIT_DONE.
========  ==========================================================================

The drain holds when the descriptor cache's o_init_idle is set, no stack
transfer is out and the recompaction engine is idle. The descriptor cache sets
o_init_idle, one cycle late from a register, when no MSHR is in use (so no
demand fill, held miss, replay list or lock), the fill queue, the compare and
update stages, the poison mark, the write-back queue, the prefetch entries and
the downstream request register are empty, no burst result, chunk release or
error record waits, and the tracker pool's o_init_quiet is set. The write
buffer may still hold entries, which are copies of cached descriptors that
the clear drops. o_init_quiet is set, one cycle late, when every host slot is
quiet for flush (section 7.3) or holds a line that is carried out and waits
only for its response (PH_ZERO, PH_DONE or PH_TAKE), and no reserved entry
holds a burst. Lines answered NOT_INIT take that way at once, so host traffic
during the drain cannot hold it off. Flush keeps its own flag, which waits
for those lines as well.

The second check covers an operation that entered the pipeline in the cycles
in which the first check was on its way. The pipeline is closed from the
first cycle of IN_HOLD (o_init_hold, a register, blocks the tracker pool and
both background ports at the arbitration stage as a flush does). The check
in the fourth cycle of IN_HOLD samples, through the registers of the two
flags, the pipeline stages of the third cycle and the slot phases of the
second. An operation that entered in the cycle before IN_HOLD takes its
result no earlier than the second cycle, so its slot is still in the
pipeline phase there. A line that reaches the pipeline only after the check
waits at the closed input until init ends and is then carried out against the
initialized table.

From IN_HOLD to the end of init the pipeline stays closed, and from the start
the descriptor cache takes no prefetch probe. The recompaction engine takes no
candidate while INIT_DONE is clear, and the scrubber raises no new read while
INIT_BUSY is set, so background work in progress ends during the drain and no
new work starts. A scrub correction whose read returns after the close waits
at the closed port until init ends and then finds the segment initialized. The space manager raises no unpark while INIT_BUSY is set. In
the cycle INIT_DONE sets, a registered unpark retries every parked write, and
the chunk offer opens from a register in the same cycle. The starved flag is
set in every cycle in which the offer the pipeline sees is empty, the closed
offer included, so a write that parked on a closed offer is also retried at
the next chunk.

Assertions check that the clear comes with the pipeline closed, no MSHR in
use, no prefetch entry busy, no descriptor response and no stack transfer
out, that from the clear to the end of init nothing enters the pipeline and
the descriptor cache issues no downstream command, that the space manager
offers no chunk and no background operation then, and that no unpark is
raised while INIT_BUSY is set and one follows INIT_DONE.

8 Downstream
============

The arbiter issues at most one command per cycle. Its transaction IDs come
from a free list. The ID on offer is held in a register, a response pushes
its ID at the tail, and an issue loads the next ID from the head. Demand
covers host line reads, write groups, descriptor fills and write-backs and stack transfers.
Background covers prefetch fills, recompaction, scrub reads and scrub
rewrites, except the cases promoted to demand. While demand waits, background
gets exactly one slot in eight when it has a request. Demand waits while a
demand command is valid at a requester or held aside behind its row, whether
or not it can go in the cycle, so a cycle in which the waiting demand is held
by bank spacing, a held row or a full channel stays idle unless the share is
due. The unit test ``mem_arbiter`` checks each grant and idle cycle against
this rule.

Each requester has one entry register in the arbiter. Its o_req_ready bit
comes from a flop that is set while the entry is free, so no request input
reaches o_req_ready. A request taken while the entry is free is a candidate
in the same cycle, and it moves into the entry only when it is neither
granted nor held aside. While the entry is full, it is the requester's
candidate and ready is low. Ready is therefore high with no request waiting,
and a handshake means that the arbiter holds the request, not that it was
issued. The entry adds no cycle to a granted request, and a requester that
is granted every cycle is taken every cycle. Ready is low in reset and in
the first cycle after it.

A request at a free entry thus reaches the choice in its own cycle, and the
logic behind the request ports is kept short. Every requester drives i_req and
i_req_valid from registers, the space manager through a two-way select of
registers (section 7.1) and the scrubber with the tag index of a read decoded
from its state register. The masks of a request (ignore, hole and poison) come
on a port of their own, i_req_mask (type ds_mask_t of mcc_pkg), and the
arbiter does not read the mask fields of i_req. The tracker pool's line-read
requester (mcc_tp_bc_read) drives o_ds_req from its request register alone,
with the mask fields zero, and the masks on o_ds_mask, because a read granted
at its arrival has its masks only in the first cycle of its offer, after the
request register (section 6.2). mcc_top takes the masks of the other four
requesters from their requests. The wait order of a new request is found
without a subtract in front of a compare (see below). A park's moves of the
pair order are selected in parallel from the one-hot park. The write data of a
parked row is copied in the cycle after the park from the entry that the
request left, which holds the data in that cycle whether the request came from
the entry or straight from the port (assertion a_park_copy), so the 512-bit
data does not wait on the entry's select. A row granted in the cycle after its
park takes its data from that entry. The arbiter's layout meets both corners
against its port budgets (section 9.2).

Synthesized alone (``make synth-unit UNIT=mcc_mem_arbiter
UNIT_PARAMS="ROWHAMMER_EN=1 REQUESTERS=5"``), the arbiter has 97,805 cells,
20,462 of them registers, and its layout estimate meets the clock with 24 ps
to spare. These figures were measured on an earlier RTL than the one that this
section describes, and were not run again.

Demand is split in two. The write path is the burst writer's demand commands,
the read-modify-write reads and writes of the write groups. Every other demand
command goes first, so a host read is not queued behind a backlog of write
groups. A write-path command goes when no other demand command is eligible, or
when write-path commands have waited 15 cycles since the last write-path grant
(WP_BOUND of mcc_ma_select is 16), eligible or not. The first eligible one
then goes next, and the count starts again at its grant. Neither part
starves. While other demand waits, the write path takes one slot in 16 or
fewer, and a write-path command that stays eligible is granted within 17
cycles, the last of which may go to a background slot. In
``verif_perf_slow_writes`` the host reads lose no cycle to write-path commands
with this order, against 15 cycles in all with demand served by age alone. The
order of the downstream port is given in the following table, each line in
order of the longest wait.

=====  ================================================================
Order  Commands
=====  ================================================================
1      background, when its slot of eight is due
2      demand other than the write path, unless the write path is due
3      write-path demand
4      background at other times, prefetch fills, then recompaction, then scrub
=====  ================================================================

The waits and their order are kept in mcc_ma_age, for any wait. The sources
of a wait are the five requester heads, the four rows held aside and the two
promoted ages. A request new at a head is ordered by its stamp (see below). A
request offered while its entry is full waits at
the requester's port, unchanged (a_req_stable), and is counted from the first
cycle of the offer, so the output register of a unit adds no wrap. From then
on each wait counts one a cycle in a register, in the entry, in the held
slot that a park moves it to and in the promoted age, which is counted from
its stamp when the promotion starts or its age changes. A counted wait stops
at 1,023 and the source is then saturated. A pair register for each of the
55 pairs of sources holds which of the two ranked ahead in the cycle before,
and a park moves the request's pairs with it. Two saturated sources take the
order of their pair register, a saturated source goes ahead of one that is
not, and other pairs go by the longer wait. Since waits that stay count in
step, the order of two requests at the port never changes
(a_order_kept), and a wait saturates only by counting, so its pair register
always holds the order of the same two requests. Saturated waits of ages
stamped upstream rank by the order in which they reached the port, as the
Interface specification, section 3.4, says.

A unit whose offered stamp would follow age_keep keeps the stamp of the
offer's first cycle in a port register until the offer is taken, as the space
manager does on its downstream and background ports. The other requesters
offer from an output register loaded once for each command. The space
manager's stored stamp goes on through age_keep, because a job's stamp
outlives each of its commands and a frozen one would wrap for the next. The
recompaction engine passes a command's stamp, its job's or the demand age,
through age_keep as it loads the command, and the space manager keeps it
through age_keep while the command waits behind init or a stack transfer. A
new offer thus shows a wait of at most 771 cycles (a_ds_age_range), and the
arbiter reads the stamp only in that cycle, so the held stamp cannot wrap
before it is counted. The descriptor cache takes a background stamp, and the
stamp of a request from the tracker pool, only when it grants the offer, and
keeps it from the offer's first cycle on (section 4.1). a_bg_age_range in the
space manager and a_pipe_age_range in the tracker pool's scheduler check the
stamp of a new offer, at most 768 and 769 cycles old.

The candidate order in the arbitration stage is formed from registers where
it can be. A saturated candidate goes ahead of every other one from its flag
alone, and two saturated candidates of different sources take the registered
pair bit, so neither passes the wait compare. The waits of the eleven sources
are compared once for each pair (at least as long, and longer), and a
candidate's promotion selects among these one-bit results, so neither the
promotion nor the candidate's kind lies in front of a wait compare
(a_pair_compare checks the selected bits against the compare of the
candidates' waits). Two counted waits are compared as they stand in their
registers. A pair with a request new at a head compares stamps instead. Each
other wait w is put in stamp form from registers, as the cycle count less w
with a flag that says that this stamp lies ahead of the count,
and the new request's own stamp meets it through one compare. The flagged one
of the two has waited longer, and two of the same flag go by the stamp. No
subtract therefore lies in front of a compare on the request port. The next
wait of a new request, from which its entry, its port register or its held row
counts on, is formed from its stamp and a copy of the cycle count a cycle
ahead, which mcc_ma_age keeps (a_now_copy). Equal waits, and two candidates
that take one
promoted age, go to the lower candidate index, so the order is total
(a_total) and every set of candidates has one winner. The class of a request
(background, recompaction, burst writer, prefetch fill, scrub) is decoded as
its entry loads it from the port and moves with it when it is held aside, so
for every stored request the choice starts from flops (a_cand_class); a
request new at its port is decoded in its cycle. The class rules are folded
into the pairwise order, so that the eligibility of a candidate passes only
the last stage of the choice. The
unit test ``mem_arbiter`` holds a read for 600, 1,000, 2,047 and 3,000
cycles, a promoted recompaction command and a read 200 cycles apart for 3,000
cycles in both orders, a read offered at a full entry for 3,100 cycles and
three commands held 3,000 cycles for their row, the oldest in the highest
held slot. Each leaves ahead of every younger one, and the release RTL, which
compared stamps modulo 1,024, fails all of them except the first two.

Ages that wait upstream stay in range through age_keep: the tracker pool's
slot ages, the burst check's entry ages (line reads), the MSHR ages and the
held-miss head (fills), the write-back entries, the prefetch entries'
promoted ages, the recompaction lock's demand age, and the ages of a
recompaction job, a stack transfer, init and deallocate. The write groups in
the burst writer, which keeps them in a RAM and a FIFO, the group header of
the tracker pool's group dispatch and the mark unit's read keep their stamps
unchanged, and wrap after 1,024 cycles of waiting upstream. The tracker
pool's own oldest picks (queued reads, merges, parked writes, scrub waiters,
the line-read pick, the replay of misses that found every MSHR busy and the
wishes) use the allocation-order matrix of mcc_tp_oldest and no stamps, so
they keep their order for any wait. The descriptor cache compares no ages,
and keeps the stamps of the requests that wait at its arbitration stage.
Its held misses keep the order in which they were held, and its replays and
fill requests go lowest entry first (section 4.2). Two compares of ages
outside the port, the recompaction lock's choice of the older waiting request
and the space manager's choice between that age and the age of a read behind
a parked write, compare waits.

Background work that a demand slot waits on goes in the demand class at that
slot's age. The arbiter takes two promotions and registers them at its input,
with their waits formed a cycle ahead.
i_promote_recomp and i_promote_recomp_age come from the space manager's
o_promote (section 7.2) and apply to every recompaction command. i_promote_scrub
and i_promote_scrub_age come from the tracker pool's o_scrub_wait, asserted
while a host slot's burst-check entry waits on the scrub rewrite's entry, with
the oldest such slot's age. They apply to the burst writer's background
commands, which belong to the scrub rewrite alone. A promotion changes the class
and age of a candidate in the arbitration stage, so it covers a command at a
requester's head and one held aside for its row as well as commands registered
later. The tracker pool takes the oldest waiting slot of each kind from its
allocation-order matrix, through two more select ports.

Within the background class prefetch fills go first, then recompaction, then scrub, each
longest wait first. Under eight streams the prefetch fills need about one slot in
nine, nearly the whole background share, and scrub has no deadline. With the
classes ordered by age alone, scrub reading back to back took every other
background slot and left prefetch fills 6.3% of the slots against 10.9% needed
(arbiter unit testbench, stream phase). The address
map sits in the arbitration stage and forms the DRAM address. The row-hammer
tracker reads the whole 64-entry table of the command's bank in one access,
forwards updates still in its pipeline to the next command of the same bank,
and holds commands to rows with a pending refresh request aside. A bank that
may be one access from its threshold is marked near and takes no command until
its previous access is counted. The near flag is read once, at the bank of the
tracker's counting stage, and a candidate waits when that stage holds a near
access of the candidate's bank. This is the function of a flag read at each
candidate's bank, with no select among the flags by a candidate's bank. When
the spill
counter of a bank is at the threshold, an untracked row's estimate is the
threshold, so its command raises a refresh request for that row.

The tracker registers TRC and RH_CLEAR_INTERVAL at its input, forms the
hardware limit as threshold x TRC and then x 65 by a shift and an add, and
registers the timer's last value of the window (the chosen interval less
one, or zero for an interval of zero). The window timer therefore meets
only flops. A changed RH_CLEAR_INTERVAL reaches the timer compare two
cycles after the register write and a changed TRC four cycles after it. The
limit of a new threshold is in place three cycles into the window that the
change starts. A running window that has already lasted longer than the new
interval therefore ends two to four cycles later than the Interface
document, section 7 (Row-Hammer Tracking), says.

Every downstream output comes from a register, except that o_mem_bready and
o_mem_rready are also gated by ``i_rst_n`` (Interface specification, sections
2.5 and 9). The choice of a cycle drives only the burst address and the
direction of the command, into the AR or AW channel, each a two-entry queue
whose head is the output register. Everything else of the command is taken
in the cycle after its issue, through the registered grant, from the entry or
held row that the command left: a taken entry loads its port only at the end
of that cycle, and a granted row is not refilled in its grant's cycle
(a_prev_req and a_prev_wdata check it). In that cycle the side tables are
written and the W beat is encoded and pushed into a queue of three beats whose
head is the W output register. A write is eligible while that queue has room
beside the beat pushed in the same cycle. In every channel queue the first
free entry takes its input in every cycle, pushed or not, and the entries move
on the count and the pop alone, so the choice drives the data pins and the
count but never the entries' enables. An AW is offered from the cycle after
its issue at the earliest, and its W beat from the cycle after that. The W channel does not
wait for the AW handshake, so under AWREADY back-pressure the W beat is offered
and taken while its AW still waits in its queue, as the Interface
specification, section 2.5, allows. The background-slot statistics pulse is
registered and comes a cycle after its grant.

The response broadcast leaves registers. o_rsp_valid, o_rsp and o_rsp_data
come from registers of the response unit (mcc_ma_resp) and the codec, which
are loaded with what leaves in the next cycle. That is a burst from the
codec's last correction stage, or else a clean burst from its first stage, or
else the write response of the second B register. Only the tag and burst of a
clean burst that leaves the first stage are still chosen from the read side
table's RAM output, which holds that burst's entry in that cycle, through a
select whose control is a register. A clean burst takes one decoder stage and
a corrected burst two more, as in section 3. Assertions a_rsp_valid,
a_rsp_kind and a_rsp_side of mcc_ma_resp, and a_out_valid and a_out_device of
mcc_chipkill, check that the registers show what the stages hold.

Decoded read data take the response bus first, and a write response waits
behind them in the second of the two B registers of mcc_ma_resp. Once a B
has waited 4 cycles there (B_WAIT), o_mem_rready falls from the next cycle
until the B has left. The decoder returns a burst at most three cycles after
taking it, so a B leaves that register within 7 cycles of entering it,
whatever the read load, which assertion a_b_bound checks. Each pause costs
the read data at most 4 cycles. A recompaction's wait for its write
responses therefore stays about one downstream round trip under any read
load, as the Interface specification, section 3.4, states. The
``mem_arbiter`` unit test sends one write among 80 reads at one latency and
takes its response 7 cycles after its B. The same RTL without the pause
takes 22 and fails the test.

The response path reports a response record and a failure record to the
error log, which takes both in the same cycle. A response record (bus error,
uncorrectable or corrected burst) goes out the cycle after its response. A
device failure is seen the cycle after the corrected burst that reached
CORR_LIMIT, and its record, with that burst's address and syndrome, goes out
one cycle later, beside the response record of the next burst. The log writes
the failure record first. At most one device fails per cycle, so the failure
record needs no queue. The data of a read with a bus error is decoded as
zero, so it is never counted as a correction.

8.1 Channel switch
------------------

mcc_channel_switch joins the downstream requesters to one arbiter per channel.
It is the first unit of the two-channel build, with a unit testbench of its
own, and it is not yet instantiated in mcc_top, which still has one arbiter
and no CHANNELS parameter. Its parameters are listed in the following table.

===========  =======  ==================================================================
Parameter    Default  Meaning
===========  =======  ==================================================================
CHANNELS     2        1 or 2. With 1 the switch is wires, with no queue and room tied high
REQUESTERS   5        requester ports, in the arbiter's order
RSP_LATENCY  5        responses an arbiter still delivers once it stops taking R and B
===========  =======  ==================================================================

Every request carries its channel, which the requester takes from its segment
or, for stack transfers, from its stack. The request and its write data go to
every arbiter, and only the valid is steered, to the arbiter of the request's
channel. The request path is wires and one multiplexer, because the arbiters
register their inputs. o_ch_ready shows each requester the ready of every
channel, so a requester that chooses among several requests offers only one
whose channel can take it, and a stalled channel never holds back requests for
the other. o_req_ready is the ready of the offered request's channel and
therefore depends on i_req_channel. A requester must not derive its channel
from o_req_ready. A request that is offered and not taken stays offered, with
its channel, until it is taken, which is the arbiter's rule as well.

Each channel's decoded responses enter a response queue (mcc_cs_rsp_queue).
A response that finds its queue empty is that channel's head in its own
cycle, and it is queued only if the merge does not take it, so an idle read
gains no cycle. The merge puts one response per cycle on the response bus,
with its channel in o_rsp_channel. When both channels have a head, the one
not granted last goes, so a head that loses leaves in the next cycle. The
consumers take every response, as with one channel.

The arbiter lowers RREADY and BREADY while o_rsp_room of its channel is low.
Its response path then still delivers the responses that it holds, which
are at most three in the decoder's stages and two in the B registers of
mcc_ma_resp (RSP_LATENCY = 5). o_rsp_room is registered. It is high in a
cycle when the queue held at most QUEUE_DEPTH - RSP_LATENCY - 1 responses at
the end of the cycle before. Reset clears it, so it is low in the first
cycle after reset. One response can arrive in the last cycle with room high, and
RSP_LATENCY more after room falls, so the queue has QUEUE_DEPTH =
RSP_LATENCY + 2 = 7 entries. The rule does not count on the merge draining
the queue, so it holds whatever the other channel does. One entry is 577 bits
(ds_rsp_t and the data), so a queue of seven holds 4,039 bits and stays in
flops below the 4,096 bits at which arrays go through the RAM wrapper. The
ports are listed in the following table.

=================  ===  ==============================  ==========================================================
Port               Dir  Width                           Description
=================  ===  ==============================  ==========================================================
i_req_valid        in   REQUESTERS                      request valid of each requester
o_req_ready        out  REQUESTERS                      ready of the channel that the request names
i_req              in   REQUESTERS x ds_req_t           request
i_req_wdata        in   REQUESTERS x DS_DATA_W          write data
i_req_channel      in   REQUESTERS x 1                  channel of the request
o_ch_ready         out  REQUESTERS x CHANNELS           ready of every channel for each requester
o_arb_req_valid    out  CHANNELS x REQUESTERS           request valid at each channel's arbiter
i_arb_req_ready    in   CHANNELS x REQUESTERS           o_req_ready of each channel's arbiter
o_arb_req          out  CHANNELS x REQUESTERS x         request, the same at every arbiter
                        ds_req_t
o_arb_req_wdata    out  CHANNELS x REQUESTERS x         write data, the same at every arbiter
                        DS_DATA_W
i_arb_rsp_valid    in   CHANNELS                        decoded response of each channel's arbiter
i_arb_rsp          in   CHANNELS x ds_rsp_t             response
i_arb_rsp_data     in   CHANNELS x DS_DATA_W            read data, corrected
o_rsp_room         out  CHANNELS                        registered, the arbiter takes R and B only while it is high
o_rsp_valid        out  1                               merged response, never back-pressured
o_rsp              out  ds_rsp_t                        response
o_rsp_data         out  DS_DATA_W                       read data
o_rsp_channel      out  1                               channel of the response
=================  ===  ==============================  ==========================================================

The assertions at the end of the switch check that each request reaches its
own channel's arbiter and no other, that no queue is written while full, that
the responses in of each channel equal the responses out plus those queued,
that a waiting head leaves in the next cycle, that a head is never left idle
while the bus is free, and that an arbiter delivers no more than RSP_LATENCY
responses in one stretch of low room.

The unit test ``channel_switch`` runs the switch with one and with two
channels against a scoreboard. Its arbiter models hold at most RSP_LATENCY
responses, take up to two a cycle while room is high and send the oldest,
either at random or by gathering a full load and sending it back to back. The
test checks the steering of every request, the room rule, the order and data
of every response, the same-cycle pass and the round robin, and it resets the
switch in saturated traffic. On seed 1 it sent about 70,000 requests and
21,000 responses with two channels. The response bus
carried a response in each of 4,000 saturated cycles, every one of about 130
single responses on an idle switch passed in its own cycle, the queues held
at most 4 responses, and the largest added latency was 8 cycles. The queues
stay below their seven entries because the merge drains a waiting head at
least every other cycle, which the room rule does not count on.

Synthesized alone with CHANNELS = 2 (``make synth-unit`` with
UNIT=mcc_channel_switch, UNIT_PARAMS=CHANNELS=2 and an RTL list holding
mcc_pkg, the response queue and the switch), the switch has 36,503 cells,
8,113 of them registers. It is not a unit of mcc_top, so the constraints give
its ports the default shares, and under them its layout estimate misses the
clock by 228 ps. The latest path runs from i_arb_rsp_valid to o_rsp_data
through the select of the merged data, which fans out to 577 bits of each
channel.

9 Physical Design
=================

The block is synthesized and laid out for ASAP7 at 533 MHz (1,876 ps) on one
clock. The layout build has 512 descriptor entries, 32 trackers and every
option, where the full build has 2,048 entries and 128 trackers. It is
synthesized with the nine units of mcc_top kept apart, and each unit is placed
and routed whole from one configuration and one constraint
file (syn/config.mk, syn/constraints.sdc). No unit is cut into sub-units. The
65 cells of mcc_top outside its units, 13 of them flip-flops, are not laid
out.

The layout figures of sections 9.1 and 9.2 come from one run of ``make pnr``
on the RTL and constraint file of this release, with its defaults. Three units
were laid out at once, on four threads for the descriptor cache and two for
each other unit.

9.1 Port Timing
---------------

Each unit is laid out with its own clock tree from its clock port. On the
chip the clock tree balances the units, so a register of a neighbouring unit
sees each clock edge when this unit's registers do. Every port delay is
therefore counted from the clock's arrival at one register of the unit, its
first flip-flop by name (the reference pin of the constraint file). While the
clock is ideal that arrival is zero. From clock tree synthesis on it is the
insertion delay of the unit's own tree at each corner, so the hold check at
a unit edge sees the same clock on both sides, as on the chip.

The period is shared out between the two sides of every unit port. A unit's
share of a port is the time that the unit may use there, from the clock to an
output or from an input to its registers, and the rest of the period is the
port's maximum delay outside the unit (the output or input delay). On every
wire between two units the driver's share, the receiver's share and an
allowance of a twentieth of the period (93.8 ps) for the wires of mcc_top and
its few gates between the units add up to at most the period, so the
driver's output delay and each receiver's input delay add up to at least 1.05
periods, and a path between two units fits in one period. Most unit outputs
come from a register, so by default an output takes a small share and an
input a large one. The shares and the delays that follow from them are listed
in the following table.

================================================  =====  =================
Ports                                             Share  Max. delay (ps)
================================================  =====  =================
unit output, by default                           0.30   1,313.2
unit input, by default                            0.65   656.6
mcc_top's ports and the unit ports wired to them  0.80   375.2
reset input, from placement on                    0.70   562.8
================================================  =====  =================

The registers of mcc_top itself (the age counter and the command starts)
count as drivers with the default output share. The reset comes from a
register outside the block, its reset synchronizer, so it takes the share of
a registered output's receiver. Resets are unbuffered before placement, so
the reset input is untimed until then. Inputs are driven by a BUFx4 and
outputs load 2 fF.

Outputs with logic after their registers, or with a path from an input, take a
larger share, and the inputs that they drive keep the rest. Two wires give the
receiver the larger part for its own logic: the tracker pool's o_mark_busy_gran
takes 0.25, so that the descriptor cache's path from i_mark_busy_gran to
o_mark_done_gran fits, and its return outputs (o_ret_*) take 0.425, so that
the host port's read order takes 0.525 from i_ret_slot. The space manager's
o_rc_ready, which follows i_rc_write, takes 0.67, and its i_cfg takes 0.67
of the register file's registered o_cfg. The tracker pool's o_ds_mask takes
0.45 for the select of a new read's masks after its registers, and the
arbiter's i_req_mask takes 0.50. The arbiter's i_req and i_req_valid take the
default share, because every requester drives them from registers, and so do
the space manager's o_ds_req and o_ds_valid. These wires are
listed in the following table by their driving output, with the share of the
driver and, in brackets, that of every receiver; a receiver that several
outputs drive takes the least share of them all.

=================================  =====  ====================================================================================================
Output                             Share  Receivers
=================================  =====  ====================================================================================================
mcc_burst_writer o_brel_valid      0.45   mcc_tracker_pool i_bw_brel_valid (0.5)
mcc_burst_writer o_done_slot       0.4    mcc_tracker_pool i_bw_done_slot (0.55)
mcc_burst_writer o_done_valid      0.45   mcc_tracker_pool i_bw_done_valid (0.5)
mcc_burst_writer o_land_valid      0.35   mcc_host_port i_land_valid (0.6)
mcc_burst_writer o_mark_burst      0.35   mcc_desc_cache i_mark_burst (0.6)
mcc_burst_writer o_mark_gran       0.35   mcc_desc_cache i_mark_gran (0.6)
mcc_burst_writer o_mark_sburst     0.35   mcc_desc_cache i_mark_sburst (0.6)
mcc_burst_writer o_mark_seg        0.35   mcc_desc_cache i_mark_seg (0.6)
mcc_burst_writer o_mrg_take        0.45   mcc_tracker_pool i_mrg_take (0.5)
mcc_burst_writer o_rb_slot         0.35   mcc_host_port i_mrg_rd_slot (0.6)
mcc_burst_writer o_wbuf_re         0.5    mcc_tracker_pool i_wbuf_re (0.45)
mcc_burst_writer o_wbuf_slot       0.5    mcc_tracker_pool i_wbuf_slot (0.45)
mcc_desc_cache o_bg_ready          0.65   i_bg_ready of mcc_scrubber, mcc_space_mgr (0.3)
mcc_desc_cache o_err_rec           0.45   mcc_regfile i_err_rec (0.5)
mcc_desc_cache o_free_chunk        0.5    mcc_space_mgr i_free_chunk (0.45)
mcc_desc_cache o_free_valid        0.5    mcc_space_mgr i_free_valid (0.45)
mcc_desc_cache o_mark_busy_sburst  0.35   mcc_tracker_pool i_mark_sburst (0.6)
mcc_desc_cache o_mark_busy_seg     0.35   mcc_tracker_pool i_mark_seg (0.6)
mcc_desc_cache o_mark_done_gran    0.5    mcc_tracker_pool i_mark_done_gran (0.45)
mcc_desc_cache o_pf_ready          0.45   mcc_desc_prefetch i_pf_ready (0.5)
mcc_desc_cache o_rc_grow           0.35   mcc_space_mgr i_rc_grow (0.6)
mcc_desc_cache o_rc_seg            0.35   mcc_space_mgr i_rc_seg (0.6)
mcc_desc_cache o_rc_write          0.35   mcc_space_mgr i_rc_write (0.6)
mcc_desc_cache o_req_ready         0.65   mcc_tracker_pool i_pipe_ready (0.3)
mcc_desc_cache o_stk_pop           0.35   mcc_space_mgr i_stk_pop (0.6)
mcc_host_port o_mrg_rd_data        0.55   mcc_burst_writer i_rb_data (0.4)
mcc_host_port o_mrg_rd_ready       0.75   mcc_burst_writer i_rb_ready (0.2)
mcc_host_port o_req                0.45   mcc_tracker_pool i_req (0.5)
mcc_host_port o_req_valid          0.5    mcc_tracker_pool i_req_valid (0.45)
mcc_host_port o_rsent_valid        0.35   mcc_tracker_pool i_rsent_valid (0.6)
mcc_mem_arbiter o_ev_corrected     0.45   mcc_regfile i_irq_ev (0.5); mcc_regfile i_stat_ev (0.5)
mcc_mem_arbiter o_ev_uncorr        0.45   mcc_regfile i_irq_ev (0.5); mcc_regfile i_stat_ev (0.5)
mcc_mem_arbiter o_rsp              0.45   i_rsp of mcc_burst_writer, mcc_desc_cache, mcc_scrubber, mcc_space_mgr, mcc_tracker_pool (0.5)
mcc_mem_arbiter o_rsp_data         0.45   i_rsp_data of mcc_burst_writer, mcc_desc_cache, mcc_scrubber, mcc_space_mgr, mcc_tracker_pool (0.5)
mcc_mem_arbiter o_rsp_valid        0.45   i_rsp_valid of mcc_burst_writer, mcc_desc_cache, mcc_scrubber, mcc_space_mgr, mcc_tracker_pool (0.5)
mcc_mem_arbiter o_stat_rh_request  0.45   mcc_regfile i_stat_ev (0.5)
mcc_regfile o_cfg                  0.28   mcc_space_mgr i_cfg (0.67); i_cfg of the other units, mcc_host_port i_capacity, i_init_done (0.65)
mcc_regfile o_err_ready            0.5    i_err_ready of mcc_desc_cache, mcc_scrubber, mcc_space_mgr, mcc_tracker_pool (0.45)
mcc_space_mgr o_bg_req             0.35   mcc_desc_cache i_bg_req (0.6)
mcc_space_mgr o_bg_valid           0.35   mcc_desc_cache i_bg_valid (0.6)
mcc_space_mgr o_ds_req             0.3    mcc_mem_arbiter i_req (0.65); mcc_mem_arbiter i_req_mask (0.5)
mcc_space_mgr o_ds_valid           0.3    mcc_mem_arbiter i_req_valid (0.65)
mcc_space_mgr o_ds_wdata           0.6    mcc_mem_arbiter i_req_wdata (0.35)
mcc_space_mgr o_ev_init_done       0.45   mcc_regfile i_irq_ev (0.5)
mcc_space_mgr o_free_ready         0.45   mcc_desc_cache i_free_ready (0.5)
mcc_space_mgr o_rc_ready           0.67   mcc_desc_cache i_rc_ready (0.28)
mcc_space_mgr o_seg_query          0.35   mcc_tracker_pool i_seg_query (0.6)
mcc_space_mgr o_stack_empty        0.35   mcc_regfile i_status (0.6)
mcc_space_mgr o_wish_ready         0.65   mcc_tracker_pool i_wish_ready (0.3)
mcc_tracker_pool o_alloc_slot      0.45   mcc_host_port i_alloc_slot (0.5)
mcc_tracker_pool o_ds_mask         0.45   mcc_mem_arbiter i_req_mask (0.5)
mcc_tracker_pool o_err_rec         0.45   mcc_regfile i_err_rec (0.5)
mcc_tracker_pool o_grp             0.35   mcc_burst_writer i_grp (0.6)
mcc_tracker_pool o_mrg_ready       0.45   mcc_burst_writer i_mrg_ready (0.5)
mcc_tracker_pool o_mark_busy_gran  0.25   mcc_desc_cache i_mark_busy_gran (0.7)
mcc_tracker_pool o_ret_data        0.425  mcc_host_port i_ret_data (0.525)
mcc_tracker_pool o_ret_resp        0.425  mcc_host_port i_ret_resp (0.525)
mcc_tracker_pool o_ret_slot        0.425  mcc_host_port i_ret_slot (0.525)
mcc_tracker_pool o_ret_to_host     0.425  mcc_host_port i_ret_to_host (0.525)
mcc_tracker_pool o_ret_valid       0.425  mcc_host_port i_ret_valid (0.525)
mcc_tracker_pool o_scrub_held      0.5    mcc_scrubber i_fix_held (0.45)
mcc_tracker_pool o_wbuf_data       0.35   mcc_burst_writer i_wbuf_data (0.6)
mcc_tracker_pool o_wbuf_strb       0.35   mcc_burst_writer i_wbuf_strb (0.6)
mcc_tracker_pool o_write_ok        0.25   mcc_host_port i_write_ok (0.7)
=================================  =====  ====================================================================================================

Every input changes no earlier than 20 ps after the reference edge, and every
output holds its value until then: its minimum output delay is -20 ps, which
asks for an arrival at or after 20 ps (the sign was checked on a one-flop
design in the static timer and the router). At the fast corner the fastest
flip-flop reaches an output that loads 2 fF 36.5 ps after its clock, and a
flip-flop's hold time is at most 8.4 ps, so a register right at a port meets
20 ps on either side with 13 to 16 ps to spare, and hold repair covers ports
behind a branch of the clock tree that is earlier than the reference.

The budgets are checked by a script (syn/check_budgets.py), which ``make
lint`` and ``make pnr`` run. It reads the connections of mcc_top from its RTL,
traces each unit input back through the assignments and combinational blocks
of mcc_top to the unit outputs and registers of mcc_top that drive it, and
runs the constraint file and the reset timing script for each unit with timing
commands that record their arguments. It fails when a wire's output and input
delays fall short of 1.05 periods, when a receiver's minimum input delay is
later than the driver's minimum output delay holds its output, when a unit
port has no maximum or minimum delay, when a unit port wired to a port of
mcc_top has another budget than that port, when a share names no port, or
when it cannot read its inputs. On the RTL of this release it finds 252 wires
between units, and 93 unit ports wired to ports of mcc_top, and passes.

``make pnr`` also fails when the assembled block misses the clock. Once
every unit is laid out, it times the nine routed units together, one run of
the router's timer per corner (syn/assembled_timing.tcl, ``make -f
tools/synth.mk assembled-timing``). Each unit is its routed netlist with its
extracted wires, under mcc_top of the layout build. The wires of mcc_top
between the units are not laid out and are timed as ideal wires, and the
cells of mcc_top outside the units (65 in the current layout build, 13 of them
flip-flops) with their pin loads alone; the allowance of a twentieth of the
period covers both. The chip's clock tree is not built either. It is modelled
as the port budgets assume: each unit's clock port gets a delay that brings
the clock to its reference register at the latest such arrival of all units
(the descriptor cache's, 416.5 ps at WC and 231.2 ps at BC in
the run below), and the registers of mcc_top get the same arrival. The
delays are measured from each unit's own routed tree at each corner. The
block's ports keep mcc_top's constraints of the constraint file and the
reset timing, counted from that arrival. The step fails on negative setup or
hold slack at either corner, on a missing report, on a net that reaches a
unit without wires or with wires on one side only, and on a line it cannot
read (syn/check_assembled.py), and the summary prints its figures.

The following table lists the slacks of the nine units timed together on
the layouts of the current RTL (``make pnr``, log ``pnr_units.txt`` of the
tools folder). Each corner took 18 s, both corners at once. The paths inside a
unit have the slack that the unit's own layout gives them.

============================================  ==========  ==========================
Paths                                         Slack (ps)  Worst endpoint in
============================================  ==========  ==========================
WC setup, all                                      131.1  mcc_desc_cache
WC setup, across a unit port                       210.1  mcc_mem_arbiter
WC hold, all                                        43.8  mcc_desc_cache
WC hold, across a unit port                         56.1  mcc_host_port
BC setup, all                                      709.7  a block output
BC hold, all                                         5.4  mcc_space_mgr
BC hold, across a unit port                         23.9  mcc_mem_arbiter
============================================  ==========  ==========================

The assembled block meets setup and hold at both corners. Its worst setup path
at WC runs inside the descriptor cache, from a prefetch entry's state into the
register of its downstream request, with 131.1 ps to spare. The worst path
across a unit port runs from the block input i_mem_rresp into the response
unit of the downstream arbiter, with 210.1 ps to spare. Hold is least at BC,
with 5.4 ps into the space manager's recompaction
buffer, as its own layout gives it.

``make pnr`` also prints the whole-design estimate of the layout build, which
times the units together across their ports with the wires of the estimate,
as a figure that fails nothing. The cells of mcc_top outside the units are in
that estimate but are not laid out. On this RTL it misses the clock by 24 ps
(``make -f tools/synth.mk synth-layout``). Its latest path runs in the tracker
pool from the merge select (mrg_sel_r) into the compressor's first stage.

The estimates of each unit alone at the layout build's parameters against
these budgets (``make -f tools/synth.mk synth-unit`` with the parameters of
the layout build) are listed in the following table. They were measured on
an earlier RTL, with other shares of the downstream request ports, and were
not run again.

==================  ==================================  ==========
Unit                Parameters                          Slack (ps)
==================  ==================================  ==========
mcc_regfile         5 error sources                              1
mcc_host_port       32 trackers                                  0
mcc_tracker_pool    32 trackers                                 -5
mcc_desc_cache      512 entries, 32 trackers, prefetch          10
mcc_desc_prefetch   its defaults                                51
mcc_burst_writer    32 trackers                                  6
mcc_space_mgr       32 trackers                                  3
mcc_mem_arbiter     row-hammer tracker, 5 requesters             0
mcc_scrubber        32 trackers                                  2
==================  ==================================  ==========

The tracker pool's estimate misses on the path from its burst-op input to
o_scrub_held, which its layout meets.

The clock insertion delay of each unit's own tree, from its clock port to its
register and macro clock pins, is listed in the following table, as the
layouts of section 9.2 measured it (``make pnr``). The port delays of each
unit follow its
own figures.

==================  ================  ================
Unit                WC (ps)           BC (ps)
==================  ================  ================
mcc_regfile         101.4 to 127.2    63.0 to 80.5
mcc_host_port       110.6 to 310.6    72.8 to 182.8
mcc_tracker_pool    214.4 to 256.7    127.8 to 161.2
mcc_desc_cache      166.6 to 440.4    100.5 to 258.4
mcc_desc_prefetch   91.3 to 113.1     57.5 to 73.5
mcc_burst_writer    80.5 to 281.8     50.7 to 164.5
mcc_space_mgr       173.6 to 209.2    100.8 to 127.5
mcc_mem_arbiter     248.1 to 287.7    144.3 to 178.4
mcc_scrubber        69.9 to 87.0      42.4 to 54.6
==================  ================  ================

9.2 Results
-----------

The cells, flip-flops and RAM macros of each unit, as synthesis of the layout
build gives them, are listed in the following table with the slack at each
corner, the router's DRC count and the equivalence result of the routed unit
against its RTL (``make pnr``, log ``pnr_units.txt`` of the tools folder).
Every net of every unit is routed. The RAM map check, the gate-level reset
from X and gate_units on the synthesized layout netlist pass in the same run.

=================  =======  ======  ======  =============  ============  =============  ============  ===  =====  ======
Unit               Cells    Flops   Macros  WC setup (ps)  WC hold (ps)  BC setup (ps)  BC hold (ps)  DRC  Proof  Result
=================  =======  ======  ======  =============  ============  =============  ============  ===  =====  ======
mcc_regfile         11,524   2,649    none           56.0          35.1          169.9          20.5    0  equal  pass
mcc_host_port       31,566   7,645      12           24.5          17.7          154.6          11.1    0  equal  pass
mcc_tracker_pool   102,356  18,849      29           15.5          49.7          101.0          16.5    0  equal  pass
mcc_desc_cache     156,206  26,805      92           52.9          35.8          118.2          20.4    0  equal  pass
mcc_desc_prefetch   11,341   1,576    none          340.8          24.9          476.6          17.7    0  equal  pass
mcc_burst_writer    48,257  13,293       5           37.3          25.9          109.5          17.1    0  equal  pass
mcc_space_mgr       46,077   8,662      12           18.0           6.1          122.2           5.4    0  equal  pass
mcc_mem_arbiter     94,961  20,528      39           36.8          28.2          398.9          10.4    0  equal  pass
mcc_scrubber         9,366     559    none           86.1          37.7          387.3          24.1    0  equal  pass
=================  =======  ======  ======  =============  ============  =============  ============  ===  =====  ======

The layout times, with three units at once, on four threads for the descriptor
cache and two for each other unit, are listed in the following table. The
whole run took 619 s on 8 cores shared with simulator runs.

==================  ==========
Unit                Layout (s)
==================  ==========
mcc_regfile                 41
mcc_host_port               69
mcc_tracker_pool           359
mcc_desc_cache             406
mcc_desc_prefetch           33
mcc_burst_writer            75
mcc_space_mgr               92
mcc_mem_arbiter            306
mcc_scrubber                40
==================  ==========

Every unit meets setup and hold at both corners. The least setup slack at the
slow corner is 15.5 ps (mcc_tracker_pool) and the least hold slack at the fast
corner 5.4 ps (mcc_space_mgr). The downstream arbiter meets the slow corner
with 36.8 ps, on a path from a request input through the issue choice into the
read address of the row-hammer table's register file, and the fast corner with
398.9 ps. The tracker pool's hold repair keeps a margin of 20 ps
(HOLD_SLACK_MARGIN in syn/config.mk). Hold is met at every unit edge, because
both sides of a port see the same clock.

The proofs run in replace mode, with registers not paired one to one, and
claim that every power-up of the routed netlist behaves as some power-up of
the RTL. The RTL reference is synthesized from the sources that the layout
build was made from. Some registers hold bits that synthesis made constant,
so the reference has more registers than the netlist (listed in the summary
of ``make pnr``).

Registers that no reset sets do not stop the proofs. In the tracker pool and
the descriptor cache the reference has thousands of such bits. Most are
data: pipeline stages of the
compressor and decompressor, the burst check's group table, descriptors,
segments, ages and RAM read holds. Some steer control while a register that
the reset sets marks them in use. These are the payload fields of each
tracker slot (op_r, kind_r, write_r and others), read only while the slot's
phase says it is busy, and the list pointers and hold queue of the MSHR
unit (head_r, tail_r, front_tail_r, next_r and hold_q_r), read only for
entries and queue places that its reset counts and valid bits mark in use. Both proofs are decided.

9.3 Register-file placement
---------------------------

The 128x64 register files of the downstream arbiter (35 in its address map
and 4 on its response side) are placed by syn/macro_place.tcl, which the
configuration gives to mcc_mem_arbiter as its macro placement script. The
flow's macro placer then finds every macro fixed and leaves them in place. No
other unit has this macro.

The macro abstract has its 213 signal pins on M4 along one edge, 24 nm square
and 144 nm (three tracks) apart, so every pin is on an M4 track once the macro
origin is on the 48 nm track grid. Its M4 supply straps, 96 nm wide, begin
24 nm behind the pins and its M4 obstruction 100 nm behind them, and M4 wider
than 24 nm needs 72 nm of space. A via on a pin therefore always violates
against a strap or the obstruction, and a pin is clean only when it is
reached on M4 from outside the macro.

The script places the macros in columns that fill the core height, with the
pin edge of every column facing a channel of standard cells. Every column is
mirrored, with its pins to the right, because the router was seen to add its
M4 area patches towards larger x, and on a left-facing pin such a patch runs
into the straps. Each
origin is on the manufacturing grid, on the site and row grid, and on a row
that puts every pin on an M4 track, and each pin edge is kept 0.5 um clear of
the M5 power straps. The script then closes M4 between the pins and the macro
obstruction, and M5 over the pin edge, so that the router cannot put a via on
a pin. It stops with an error if a pin is off its track, a macro leaves the
core or a channel leaves rows narrower than 14 um. The settings are listed in
the following table.

===============================  =======
Setting                          Value
===============================  =======
gap between macros of a column   4.32 um
gap to the core top and bottom   4.32 um
narrowest row in a channel       14 um
clearance to M5 power straps     0.5 um
macro orientation                MY
===============================  =======

The placement in the last run of ``make pnr`` is listed in the following
table.

===============  ======  =======  =================  ========  ================  ============
Unit             Macros  Columns  Macros per column  Channels  Core utilization  Aspect ratio
===============  ======  =======  =================  ========  ================  ============
mcc_mem_arbiter      39        8  5, the last 4      18.25 um               40%           1.0
===============  ======  =======  =================  ========  ================  ============
