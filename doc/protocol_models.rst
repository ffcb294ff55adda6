.. ============================================================================
.. protocol_models.rst : Murphi models of the ordering protocol
.. ============================================================================

============================
Mobridge-MCC Protocol Models
============================

1 Design
========

The ordering protocol of the block (line check, burst check, write groups,
MSHR merging, recompaction locking, parking and the read-return path) is
checked with two hand-written Murphi models, at the smallest size at which
requests collide. The first model, ``model/mcc_protocol.m``, follows the
messages between the tracker pool, the descriptor pipeline, the burst writer,
the recompaction engine and the downstream port. Every handler checks the state
of its receiver, and a message that the state does not expect is an error. The
second model, ``model/mcc_desc_pipe.m``, follows the descriptor pipeline cycle
by cycle with its tables. It uses only the stalls and bypasses that the
architecture plan states, plus the ones listed as rules in section 6.

The models are run by ``make model`` through ``model/run_models.sh``, outside
CI. The script translates each model with rumur, compiles the checker with
``cc -O2 -mcx16``, runs it under a 300 s limit and fails unless the checker
reports no error and a finished exploration. Deadlock detection is the
``stuck`` mode: a state in which no rule is enabled is an error. The finished
state has its own rule (``finished``), so only an unfinished state can be
stuck.

2 Message Model
===============

2.1 Scope
---------

The model holds one segment with two storage bursts of two line places each.
Lines 0 and 1 start in burst 0 and line 2 in burst 1, and one place is free.
The host issues a run of requests, each a read, a full write or a partial
write, to any line. Request IDs alternate (0, 1, 0), so the first and third
request share an ID. The sizes are listed in the following table.

============================  =====  ==================================================
Item                          Size   Note
============================  =====  ==================================================
host slots                    3      write cap 2 (three quarters, rounded down)
host requests per run         3      every op and line chosen freely, partial writes on line 1
lines                         3      lines 0 and 1 share burst 0
bursts                        2      two places each
IDs                           2      alternating
group members                 2      GROUP_MAX cut down
descriptor cache              1      segment present or missing, starts missing
recompactions per run         1      at any time while no flush runs
flushes per run               1      at any time
free stack                    0..1   a deallocate pushes a chunk while a write is parked
============================  =====  ==================================================

Line data are version numbers. A write takes the next version of its line at
allocation, and a read expects the version of the newest write allocated
before it. The stored contents of each burst are an array of (line, version)
cells, so a wrong live mask, a lost group member or a burst rewritten from a
stale copy shows up as a wrong cell.

The model contains the following steps:

- allocation with the write cap and the line check (a slot waits while an older
  slot holds its line and either writes, and leaves when its line is done);
- the descriptor lookup with placement in place, to a free place (tail or
  growth) or on a new chunk, which parks the write when the stack is empty;
- the read whose only older unfinished write of its line is parked, which
  takes that write's line at once and must find the version it expects;
- MSHR merging of every request to a missing or locked segment, and replay in
  order ahead of new lookups after the fill or the unlock;
- the result register between the pipeline and the burst check, which the
  burst check empties in every state;
- the burst check in arrival order, where a group waits for every entry that
  arrived before it and a read is granted at arrival, also while a group owns
  its burst, and consecutive writes of one burst join the open group;
- group sealing by fill, by another result, by the idle timer (at any time)
  and at GROUP_MAX;
- the burst writer, which reads the live places outside the members under
  ownership and writes the burst;
- the partial write as a first pass that reads the old line and a second pass
  that places the merged line;
- the recompaction lock through the MSHR, the wait until no slot holds or
  waits for a burst of the segment, the repack into line order and the unlock;
- the deallocate of another segment, which pushes a chunk, and the unpark;
- the flush, which holds the host port, waits for quiescence (ignoring parked
  writes, slots behind them in the line check and finished reads held behind
  those by ID order) and writes back the descriptor;
- same-ID ordering of R and B in the host port, with read slots released when
  their R has gone and write slots when their line is durable.

2.2 Left out
------------

The following are not in the message model, and are covered elsewhere or not
at all:

- line sizes and granules (places are whole; placement with sizes is in the
  pipeline model), zero lines, errors, poison and scrub rewrites;
- more than one segment, descriptor write-back races and evictions after the
  first fill (the pipeline model has them);
- write-triggered recompaction that places the growing line (design review
  case 1 is left to its directed test);
- multi-line host bursts, and R back-pressure (the host takes R at once);
- the merge queue order of partial writes (the merge follows the old-line
  read at once) and the RMW read as a separate downstream message (it is taken
  with the grant, while the group owns the burst);
- timing; every step may take any time relative to the others.

3 Pipeline Model
================

3.1 Scope
---------

The model clocks the descriptor pipeline one cycle per rule. A request is
looked up (tags and data RAM read), compared and placed in the next cycle, and
written to the write buffer in the update stage one cycle later, where its
burst op leaves. The compare stage takes its descriptor from the update stage
when that holds an update of the same segment, otherwise from the write buffer,
otherwise from the data read at lookup. The sizes are listed in the following
table.

============================  =====  ==================================================
Item                          Size   Note
============================  =====  ==================================================
segments                      3      so that the 2-way cache must evict
cache ways                    2      tag, valid, dirty and lock per way
lines per segment             2
granules per burst            4      one burst per chunk
chunk pointers per segment    2
chunks                        3      all on the free stack at the start
write buffer entries          2      cut down from 16, older entry drained when full
MSHRs                         1      list of merged requests
held misses                   3      one per request, oldest started first
write-back queue              1
requests per run              3      reads and writes of any size 0 to 4
============================  =====  ==================================================

Placement follows the plan: a line that does not grow stays in place, a line
that grows stays in place when the next granules of its burst are free,
otherwise it moves to the tail (rounded up to the next burst if it would cross
one), and a tail in a chunk that does not exist takes the top of the free stack
in the compare cycle. A zero line frees its granules, and when every line of a
segment is zero all its chunks return to the stack in the update stage. A miss
picks a victim way that is not locked, not in the write buffer and (rule 4)
not the update stage's segment. Any such way may be chosen, which covers every
replacement policy. A dirty victim goes to the write-back queue. The fill
returns from DRAM at any time once no write-back of its segment is queued, and
it takes the lookup slot ahead of replays, which take it ahead of new requests.
A fill whose list starts with a read sends that read to the compare stage in
the same cycle, with the filled way and data, and the rest of the list
replays by lookup (FILL_ANSWERS_READ).

3.2 Left out
------------

The pipeline model leaves out recompaction, the deallocate and the flush
command, prefetch fills and probes, the bad-descriptor path, more than one
MSHR, and a write buffer drain in idle cycles (the buffer drains only when it
is full). A segment that cannot place a line parks the request and the model
does not retry it.

4 Properties
============

The following table lists the checks of both models. Ownership, data and
order are checked as assertions in the handlers or as invariants. Every
request completing is checked by the deadlock detection, because no model has
a cycle in its state graph other than the finished state's own rule. Every
rule advances a request, consumes one unit of a bounded budget (recompaction,
flush, fill) or, for the unpark, needs a chunk that another request has freed,
so every run is finite. Rumur's ``liveness`` check was tried on the message
model and did not finish within the time limit, so it is not used.

================================  =======  ==============================================================
Property                          Model    Check
================================  =======  ==============================================================
reads beside a rewrite            message  a burst write in flight leaves the place of every line read in flight on that burst unchanged
one writer at a time              message  a group is written only from the head of its burst's queue, and recompaction finds no reader or writer
data                              message  every read and every partial write's old line returns the version of the newest earlier write
order                             message  no response of an ID leaves before an earlier response of that ID and channel
no unexpected message             both     each handler rejects a message its receiver's state does not expect
deadlock                          both     no reachable state other than the finished one without an enabled rule
write cap                         message  at most 2 write slots
burst check never fills           message  the burst check takes every result, and a slot holds at most one entry, as reader or group leader
newest descriptor                 pipe     the descriptor used at compare equals the one left by every earlier update
chunk handed out once             pipe     no chunk is in two descriptors, or in a descriptor and on the stack
no chunk lost                     pipe     when idle, every chunk is in a descriptor or on the stack
results in order per segment      pipe     burst ops of one segment leave in request order
write-back                        pipe     when idle, a segment that is not cached has its newest descriptor in DRAM
================================  =======  ==============================================================

5 Results
=========

The following results were measured by ``make model`` on the current
models, on a shared 8-core host. Both models explore their whole state space
and report no error, within the five-minute limit. The whole run, with the
translation and compilation of both models, took 126 s.

================  ===========  ============  ==========
Model             States       Rules fired   Time (s)
================  ===========  ============  ==========
mcc_protocol      1,975,855    5,449,197     70.5
mcc_desc_pipe     2,662,933    6,978,468     40.0
================  ===========  ============  ==========

The models leave out init with requests in flight, the retry of a parked
write after a repack that only lowered its segment's tail and the write-back
queue's separate issue and B; the pipeline model grows a line in place
whenever the granules after it are free, which allows more placements than
the Interface specification (section 4.3) gives (Known Issues, section 4).

The times are those of the checkers alone. Translating and compiling both
models adds about 25 s. With any one of the constants of section 6.1 set to 0,
the checker stops at the counterexample given in section 7 and the script
fails.

6 Rules for the Specification
=============================

Each rule below was either found by a counterexample (the constant named in
the table turns the fix off and reproduces it) or had to be decided to write
the model. The specification must state each rule.

6.1 Rules found by counterexamples
----------------------------------

The following table lists the rules that the models found broken without them.

.. list-table::
   :header-rows: 1

   * - #
     - Rule
     - Model
     - Constant
   * - 1
     - Parked writes retry while the free stack holds a chunk. The unpark is a level, not a pulse at the push, and a park that arrives while the stack holds a chunk retries at once.
     - message
     - ``UNPARK_LEVEL``
   * - 2
     - The recompaction lock grant leaves the pipeline in order with burst ops, behind every op looked up before the lock. The repack starts only after the grant and when no slot holds or waits for a burst of the segment.
     - message
     - ``GRANT_IN_ORDER``
   * - 3
     - A recompaction that holds its lock runs to its unlock while a flush waits. Background engines pause only between operations.
     - message
     - ``LOCK_RUNS_ON``
   * - 4
     - A miss never takes the way of the segment whose update is in the update stage. Being in the write buffer starts when the update stage is loaded.
     - pipe
     - ``SPARE_UPDATE_WAY``
   * - 5
     - A hit found at lookup is confirmed at compare against the way's valid, lock and tag flops. A way taken by a miss in the cycle of the lookup makes the request a miss (or a merge into the new MSHR).
     - pipe
     - ``RECHECK_HIT``

6.2 Rules decided for the models
--------------------------------

The following rules were needed to write the models and held in every run.

.. list-table::
   :header-rows: 1

   * - #
     - Rule
     - Model
   * - 6
     - The burst check serves writers in arrival order. A partial write's second pass and a replayed miss take their place at arrival. A writer waits for every reader and writer that arrived before it, and a reader waits for none.
     - message
   * - 7
     - A lookup, a lock request and a replay of a segment merge into its MSHR while it exists, and it is freed after its last replay. A replayed request is never merged again.
     - both
   * - 8
     - A lock request that meets a missing segment waits in the fill MSHR, and the lock is taken when it is replayed. Requests behind it wait for the unlock.
     - message
   * - 9
     - A group's live mask is the newest member's live mask less the member granules. Granules freed by a later move are written back unchanged.
     - message
   * - 10
     - The lookup reads tags and data as they were at the start of the cycle. The compare stage takes the update stage's descriptor of the same segment first, then the write buffer, then the data read at lookup.
     - pipe
   * - 11
     - A miss that finds the MSHR busy, no way that can be a victim, or a write-back of the segment queued is held with the later requests of its segment, and other requests pass it. A new miss is held while older misses are held. The oldest held miss takes a lookup, after replays and before new requests, only when the MSHR is free and a victim is left after the request just compared, and its fill must then start.
     - pipe
   * - 12
     - A write buffer drain writes the data RAM and takes the lookup slot of that cycle.
     - pipe
   * - 13
     - A fill reads DRAM only after any write-back of its segment has completed.
     - pipe

7 Counterexamples and Directed Tests
====================================

Each counterexample is given in short form and becomes one top-level directed
test. The same text is kept as a test input for the verification engineer
(``dv/tests/cases/protocol_<name>.txt``).

7.1 Lost unpark
---------------

W(line 2, ID 0) and W(line 0, ID 0) both need a chunk and park on the empty
stack. A recompaction unparks W(line 2), whose retry needs a chunk again, and
its park result waits in the result register. A deallocate pushes a chunk and
pulses unpark. W(line 0) retries and is placed without the chunk, and then
W(line 2)'s park reaches the tracker pool. W(line 2) stays parked with a chunk
on the stack and nothing left to wake it.

The directed test is ``top_park_unpark_race``. Its stimulus and expected
outcome are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Item
     - Content
   * - stimulus
     - empty free stack; ID 1 write growing line 2 of segment A (parks); ID 0 write growing line 1 of segment B; deallocate of segment C (two chunks) swept over cycles 0 to 12 after the second AW
   * - expected
     - both writes complete with OKAY, parked count returns to 0 within 2,000 cycles, both lines read back, chunks conserved

7.2 Flush waits on a paused lock
--------------------------------

R(line 0, ID 0) is allocated. Recompaction requests the lock, which waits in
the fill MSHR, and R merges behind it. The fill returns, the lock is granted
and R waits for the unlock. A flush starts and pauses background work, so the
recompaction never repacks, R never completes and the flush never quiesces.

The directed test is ``top_flush_recomp_lock``. Its stimulus and expected
outcome are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Item
     - Content
   * - stimulus
     - segment A uncached with holes above the threshold; ID 1 read of line 0 in the cycle after its recompaction request; flush within 20 cycles of the read's AR
   * - expected
     - recompaction completes, the read returns line 0 with OKAY, flush done within 5,000 cycles, no dirty descriptor after it

7.3 Lock granted beside a burst op
----------------------------------

W(line 0, ID 1) moves line 0 to the free place of burst 1 and completes.
R(line 0, ID 0) is looked up (burst 1, place 1) and its burst op waits in the
result register. The lock is granted directly, the tracker pool shows no slot
on a burst of the segment, and recompaction repacks line 0 into burst 0 and
clears burst 1. R's op then reaches the burst check and reads a cleared place.

The directed test is ``top_recomp_grant_order``. Its stimulus and expected
outcome are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Item
     - Content
   * - stimulus
     - ID 0 write growing line 0 of segment A to the tail (wait for B); ID 1 read of line 0 with a recompaction of A requested from 2 cycles before to 4 cycles after its lookup; downstream AR ready low for 4 cycles after the lookup
   * - expected
     - the read returns the written data with OKAY in every run, and a read after the recompaction returns it too

7.4 Victim taken from the update stage
--------------------------------------

R(segment 0) misses and fills way 0. W(segment 0, line 1) hits and reaches the
update stage. In the same cycle R(segment 1) misses at compare and takes way 0,
because segment 0 is not yet in the write buffer. W's update then goes to the
write buffer for a segment that is no longer cached.

The directed test is ``top_desc_victim_update``. Its stimulus and expected
outcome are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Item
     - Content
   * - stimulus
     - segments A, B in one set with the other ways clean; ID 0 read of A line 1; then back to back ID 0 write of A line 1 (hit) and ID 1 read of B line 1 (miss); read of A line 1 and a flush later
   * - expected
     - the read returns the written data, and after flush DRAM holds A's descriptor with the new size, equal to the reference model

7.5 Hit trusted after its way was taken
---------------------------------------

R(segment 0) misses and fills way 0. W(segment 1) misses at compare and takes
way 0 in the cycle in which W(segment 0, line 0, zero) is looked up and reads
way 0's old tag as a hit. At compare the next cycle the hit is used, and the
update is written for segment 0, which is no longer cached.

The directed test is ``top_desc_stale_hit``. Its stimulus and expected outcome
are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Item
     - Content
   * - stimulus
     - segments A, B in one set where a miss picks A's way; ID 0 read of A line 1; then back to back ID 1 write of B line 1 (miss) and ID 0 zero write of A line 0; reads of A lines 0 and 1 and a flush later
   * - expected
     - the zero write completes with OKAY, line 0 reads zero and line 1 its earlier data, and DRAM holds A's descriptor with line 0 zero
