.. ============================================================================
.. interface.rst : ports, registers, storage format and outcomes
.. ============================================================================

======================
Mobridge-MCC Interface
======================

1 Design
========

Mobridge-MCC is a memory-side compression controller for one 64-bit DDR5
channel of x4 devices. It takes 64-byte lines from a 512-bit AXI4 host port,
compresses each line into one of eight encodings and packs it at 8-byte
granules into 2 KiB segments. Every 64-byte storage burst is protected by
RS(10,8) chipkill ECC and written through a 512-bit AXI4 master to a DDR5
controller that runs with its own ECC turned off. One 64-byte descriptor per
segment records the encoding and place of each line. The block caches these
descriptors, keeps a stack of free 512-byte chunks, scrubs the stored data and
counts row activations per bank. Software configures and watches it through an
AXI4-Lite slave and one interrupt line.

This document specifies release 1.0 of the block, whose ID register reads
0x4D430100 (section 5.2).

The whole block runs on one clock (``i_clk``) with one synchronous active-low
reset (``i_rst_n``). Every channel uses the AXI valid/ready handshake. A
transfer takes place in a cycle in which both are high, valid never waits for
ready, and the payload is held while valid is high and ready is low.

2 Ports
=======

2.1 Build parameters
--------------------

The parameters of mcc_top are listed in the following table. They change
capacity and speed, never the outcome of a transaction.

============  =======  =========  ===================================================================
Parameter     Default  Supported  Effect
============  =======  =========  ===================================================================
DESC_ENTRIES  2048     512, 2048  Descriptors held in the 8-way descriptor cache
TRACKERS      128      32, 128    Host line requests in flight, at most three quarters of them writes
PREFETCH_EN   1        0, 1       Descriptor prefetcher present
ROWHAMMER_EN  1        0, 1       Row-hammer tracker present
SCRUB_EN      1        0, 1       Patrol scrubber present
============  =======  =========  ===================================================================

Section 10 describes a build without the optional units.

2.2 Clock, reset and interrupt
------------------------------

The clock, reset and interrupt ports are listed in the following table.

=======  ===  =====  ======================================================
Port     Dir  Width  Description
=======  ===  =====  ======================================================
i_clk    in   1      Clock of the whole block
i_rst_n  in   1      Synchronous reset, active low
o_irq    out  1      Interrupt, high while an enabled IRQ_STATUS bit is set
=======  ===  =====  ======================================================

2.3 Host AXI4 slave
-------------------

The host port is an AXI4 slave with 512-bit data, 40-bit addresses and 8-bit
IDs. It has no lock, cache, protection, QoS, region or user signals, so every
access is a normal non-exclusive access. Its signals are listed in the
following table.

==============  ===  =====  ============================================================
Port            Dir  Width  Description
==============  ===  =====  ============================================================
i_host_awvalid  in   1      Write address valid
o_host_awready  out  1      Write address ready
i_host_awid     in   8      Write ID
i_host_awaddr   in   40     Start address of the write burst
i_host_awlen    in   8      Beats minus one, 0 to 255
i_host_awsize   in   3      Bytes per beat as a power of two, 0 to 6
i_host_awburst  in   2      FIXED (0), INCR (1) or WRAP (2)
i_host_wvalid   in   1      Write data valid
o_host_wready   out  1      Write data ready, low until the burst's AW has been accepted
i_host_wdata    in   512    Write data, byte k at offset k of the 64-byte line
i_host_wstrb    in   64     Byte strobes
i_host_wlast    in   1      Last beat of the burst (not checked)
o_host_bvalid   out  1      Write response valid
i_host_bready   in   1      Write response ready
o_host_bid      out  8      Write response ID
o_host_bresp    out  2      OKAY, SLVERR or DECERR, the worst of the burst's lines
i_host_arvalid  in   1      Read address valid
o_host_arready  out  1      Read address ready
i_host_arid     in   8      Read ID
i_host_araddr   in   40     Start address of the read burst
i_host_arlen    in   8      Beats minus one, 0 to 255
i_host_arsize   in   3      Bytes per beat as a power of two, 0 to 6
i_host_arburst  in   2      FIXED (0), INCR (1) or WRAP (2)
o_host_rvalid   out  1      Read data valid
i_host_rready   in   1      Read data ready
o_host_rid      out  8      Read data ID
o_host_rdata    out  512    The whole line that holds the beat's address
o_host_rresp    out  2      OKAY, SLVERR or DECERR of the beat's line
o_host_rlast    out  1      Last beat of the burst
==============  ===  =====  ============================================================

The host port accepts a W beat only for an AW that it has already accepted,
which AXI allows, so a master must not wait for WREADY before it presents AW.
The number of beats is taken from AWLEN. The reserved burst type 3 is treated
as INCR.

2.4 Register AXI4-Lite slave
----------------------------

The register port is an AXI4-Lite slave with a 4 KiB window of 32-bit
registers (section 5). Its signals are listed in the following table.

==============  ===  =====  ===============================================
Port            Dir  Width  Description
==============  ===  =====  ===============================================
i_lite_awvalid  in   1      Write address valid
o_lite_awready  out  1      Write address ready
i_lite_awaddr   in   12     Byte offset of the register, bits [1:0] ignored
i_lite_wvalid   in   1      Write data valid
o_lite_wready   out  1      Write data ready
i_lite_wdata    in   32     Write data
i_lite_wstrb    in   4      Byte strobes
o_lite_bvalid   out  1      Write response valid
i_lite_bready   in   1      Write response ready
o_lite_bresp    out  2      Always OKAY
i_lite_arvalid  in   1      Read address valid
o_lite_arready  out  1      Read address ready
i_lite_araddr   in   12     Byte offset of the register, bits [1:0] ignored
o_lite_rvalid   out  1      Read data valid
i_lite_rready   in   1      Read data ready
o_lite_rdata    out  32     Read data
o_lite_rresp    out  2      Always OKAY
==============  ===  =====  ===============================================

2.5 Downstream AXI4 master
--------------------------

The downstream port is an AXI4 master towards the DDR5 controller. Every
command moves exactly one 64-byte storage burst in one beat, and the check bits
of the burst travel on the user sideband. Its signals are listed in the
following table.

=============  ===  =====  ===============================================
Port           Dir  Width  Description
=============  ===  =====  ===============================================
o_mem_awvalid  out  1      Write address valid
i_mem_awready  in   1      Write address ready
o_mem_awid     out  8      Write ID, chosen by the block
o_mem_awaddr   out  37     DRAM byte address of the burst, bits [5:0] zero
o_mem_awlen    out  8      Always 0 (one beat)
o_mem_awsize   out  3      Always 6 (64 bytes)
o_mem_awburst  out  2      Always INCR (1)
o_mem_wvalid   out  1      Write data valid
i_mem_wready   in   1      Write data ready
o_mem_wdata    out  512    Packed burst, byte k at DRAM address + k
o_mem_wstrb    out  64     Always all ones
o_mem_wuser    out  128    Check bits of the two ECC devices (section 4.7)
o_mem_wlast    out  1      Always 1
i_mem_bvalid   in   1      Write response valid
o_mem_bready   out  1      Write response ready
i_mem_bid      in   8      Write response ID
i_mem_bresp    in   2      SLVERR or DECERR is a bus error
o_mem_arvalid  out  1      Read address valid
i_mem_arready  in   1      Read address ready
o_mem_arid     out  8      Read ID, chosen by the block
o_mem_araddr   out  37     DRAM byte address of the burst, bits [5:0] zero
o_mem_arlen    out  8      Always 0 (one beat)
o_mem_arsize   out  3      Always 6 (64 bytes)
o_mem_arburst  out  2      Always INCR (1)
i_mem_rvalid   in   1      Read data valid
o_mem_rready   out  1      Read data ready
i_mem_rid      in   8      Read data ID
i_mem_rdata    in   512    Burst as stored
i_mem_ruser    in   128    Check bits as stored
i_mem_rresp    in   2      SLVERR or DECERR is a bus error
i_mem_rlast    in   1      Last beat, expected high
=============  ===  =====  ===============================================

The block issues at most one command (an AR, or an AW with its W beat) per
cycle. A W beat can be offered and taken before its AW, in the same cycle or
after it, as AXI allows. W beats keep the order of their AWs. Every output of the
port comes from a register, except that o_mem_bready and o_mem_rready are also
gated by ``i_rst_n`` (section 9).

o_mem_rready is high in every cycle after reset except in two kinds of pause.
The first gives a read of a buffered or parked line its return cycle (section
3.4). It starts only after the decoder has returned read data of line reads or
read-modify-writes in 8 cycles in a row while such a line waited, and lasts at
most 5 cycles. The second gives a write response its place among the decoded
responses, which read data otherwise take first. It starts once a B taken on
the port has waited 4 cycles behind read data, and lasts until that B has
gone on, at most 4 cycles. The decoder returns a burst one cycle after its R handshake when
all its syndromes are zero, and three cycles after it otherwise, or when the
burst would leave in the same cycle as such a burst.

The DDR5 controller must return every R and B with the ID of its command
and may reorder responses of different IDs. The IDs are the block's own
choice. Apart from scrub reads and the line reads of section 4.8 that meet a
rewrite of their burst, the block never has a write outstanding to a burst
together with any other command to that burst, so the controller needs no
ordering of its own across IDs. A read that overlaps a write may return the
old or the new burst. The rewrite leaves the granules of a line read
unchanged, and a scrub read that finds an error is checked again under
ownership of the burst.

Commands leave in the following order. While demand waits, background work
(prefetch fills, recompaction, scrub) takes one slot in eight. Within demand,
host line reads, descriptor fills and write-backs and free-stack transfers go
before the read-modify-write reads and writes of write groups, which go next
once they have waited 15 cycles since the last of them went. Background work
that a waiting host request needs goes as demand. Within each group the command that
has waited longest goes first, whatever the wait, as section 3.4 defines.

The block reads and writes DRAM only inside the three regions that software
programs, which are listed in the following table. N is the number of chunk
pointers from CHUNK_FIRST to CHUNK_LAST other than 0. A command outside them
is an error of the block, whatever its kind, prefetch fills included.

================  ==============================================================  =======================================================
Region            Bursts                                                          Commands
================  ==============================================================  =======================================================
Descriptor table  DESC_BASE + 64s for every segment s from 0 to CAPACITY - 1      init, descriptor and prefetch fills, write-backs, scrub
Free stack        STACK_BASE + 64b for every b below N / 16                       init, refills and spills of the stack
Chunks            the eight bursts of every chunk from CHUNK_FIRST to CHUNK_LAST  line reads, write groups, recompaction, scrub
================  ==============================================================  =======================================================

Chunk 0 is never accessed. Which bursts of the stack and of the chunks are
accessed depends on the free stack and the descriptors (sections 4.5 and 4.6).

2.6 Neighbour-refresh request port
----------------------------------

The row-hammer tracker asks the DDR5 controller to refresh the neighbours of a
row through the port in the following table. Section 7 gives the protocol.

===========  ===  =====  ==============================================
Port         Dir  Width  Description
===========  ===  =====  ==============================================
o_nrr_valid  out  1      Neighbour-refresh request valid
i_nrr_ready  in   1      Request accepted
o_nrr_subch  out  1      Subchannel of the hammered row
o_nrr_rank   out  1      Rank of the hammered row
o_nrr_bank   out  5      Bank (bank group and bank) of the hammered row
o_nrr_row    out  17     Hammered row
===========  ===  =====  ==============================================

3 Host Transactions
===================

3.1 Line requests
-----------------

The host port cuts every burst into line requests, and each line request is
carried out as one read or one write of its 64-byte line (host address bits
[39:6]). A line request holds the consecutive beats of the burst whose
addresses fall in the same line. Beat addresses follow AXI. Every beat of a
FIXED burst is at AxADDR. In INCR and WRAP bursts the first beat is at AxADDR
and beat n at the size-aligned start address plus n times the size, wrapped at
the wrap boundary in a WRAP burst. The burst types split as follows:

* A full-size INCR burst (AxSIZE 6) makes one line request per beat.
* A narrow INCR burst makes one line request for every line it touches.
* A FIXED burst makes one line request that holds all its beats.
* A WRAP burst makes one line request for every run of beats in one line, so a
  burst that wraps back into its first line makes a second line request for it.

INCR and FIXED bursts of 1 to 256 beats and WRAP bursts of 2, 4, 8 and 16
beats are accepted. The block does not check the 4 KiB boundary and carries
out an INCR burst that crosses it at its incremented addresses.

Every beat of a read line request returns the whole line in RDATA, so the byte
lanes of a narrow beat's address hold the right data, and all beats of the line
request carry the same RRESP. The beats of a write line request are merged
into one line write before it is carried out. The merged strobes are the OR of
the beats' strobes, and each byte takes the data of the last beat that strobes
it. A line whose merged strobes are all set is a full-line write. Any other
line is a partial write, which reads the old line, merges the strobed bytes
into it and writes the result back. The block writes every byte whose WSTRB
bit is set, whatever the beat size, because AXI already requires the master to
clear strobes outside the beat's lanes.

3.2 Responses
-------------

The host port restores AXI order as described in the following table.

=======  ===============================================================================================================
Channel  Rule
=======  ===============================================================================================================
R        Bursts of one ID return in AR order, beats of a burst in beat order with RLAST on the last.
R        Bursts of different IDs interleave only between line requests, so the beats of one line request leave together.
R        RRESP is the result of the beat's line. RDATA of a beat whose RRESP is not OKAY is not specified.
B        One response per AW, sent when every line of the burst has completed.
B        Responses of one ID return in AW order, those of different IDs in any order.
B        BRESP is the worst result of the burst's lines, in the order OKAY, SLVERR, DECERR.
=======  ===============================================================================================================

A write line has completed when its data is in DRAM (the downstream B of its
storage burst has returned), when a zero line has been recorded in its
descriptor, or when it has ended in an error. Every line of a burst is checked
on its own, so one burst can return OKAY for some lines and an error for
others.

3.3 Requests that meet
----------------------

Line requests enter the tracker pool in the order in which the host port
produces them. Read lines follow AR order and write lines follow AW order. When
both wait, reads and writes alternate, so the host cannot know the order of an
AR and an AW that are outstanding together. Writes hold at most three quarters
of the trackers (96 of 128). A write line that waits at this cap is not
offered, and read lines pass it. It stays in the host port with its place in AW
order, and the last W beat of the next line waits for it. Requests to one line
are carried out in the order in which they entered, and a line is read or
written as a whole, so a read never returns part of a write. The outcome
wherever requests meet is given in the following table.

==================================================  =======================================================================================================
Case                                                Outcome
==================================================  =======================================================================================================
Two writes to one line, any IDs                     Carried out in AW order. Each byte ends with the data of the later write that strobes it.
Read whose AR follows the B of a write to its line  Returns the written data.
Read and write of one line outstanding together     Order free. The read returns the whole line from before or after the write.
Two reads of one line                               Return the same data unless a write to the line is carried out between them.
Different lines in one storage burst                Never change each other's data. Order free. Writes may be combined into one DRAM write.
Different lines of one segment                      Never change each other's data. Order free, also when one of them moves to the tail or takes a chunk.
Partial write and a request to its line             Carried out in entry order. No request to the line comes between the old-line read and the write.
Read of a line whose burst is being rewritten       Not held back. The rewrite leaves the line unchanged, also when it writes a neighbour poisoned.
Write of a line that a rewrite writes poisoned      Carried out after the rewrite. The line reads back as written and is not marked poisoned.
Same ID, different lines                            Responses in request order on each channel. Data is ordered per line only.
Read and write with the same ID                     Order free, because AXI keeps the two channels apart.
Bursts that overlap on several lines                Ordered line by line. A read burst can see some lines before and some after an overlapping write burst.
A WRAP burst that returns to its first line         Two line requests for that line, carried out in beat order.
FIXED write burst                                   One line write, its beats merged in beat order.
Read behind a buffered write to its line            Returns the newest older write's data from the write buffer before its B, with no descriptor lookup.
Read behind a partial write not yet merged          Waits for the merge, then returns the merged line from the write buffer with no descriptor lookup.
Write to a line after a read of it                  Waits for the read, which never returns this write's data.
Write that fails after a read took its data         The read has returned the written data with OKAY. The write's B is SLVERR.
Write to a parked line                              Waits until the parked write has completed.
Request to a segment under recompaction             Waits until the recompaction ends. The outcome is unchanged.
Request to a burst that scrub rewrites              Order free. The rewrite holds the burst like a write group and writes back what it reads again.
Request whose descriptor a prefetch is fetching     Waits for that fill, which is promoted to demand if not yet issued. The lookup counts as a miss.
Request whose descriptor is being written back      Hits while the descriptor is still cached. After an eviction its fill waits for the write-back's B.
Request during init                                 Accepted and answered SLVERR without a DRAM access (section 8).
Request during a flush                              AR and AW are not accepted while FLUSH_BUSY is set.
Request during a deallocate                         AR and AW are not accepted while DEALLOC_BUSY is set.
Request while ENABLE, CAPACITY or init changes      Each line takes the values of the cycle in which the host port forms it (see below).
Request in the first cycle after reset              Can be accepted, and is answered SLVERR because init has not run (section 9).
==================================================  =======================================================================================================

AR and AW handshakes that took place before FLUSH_BUSY or DEALLOC_BUSY reads
as set are carried out normally, and W beats for AWs already accepted are still
accepted while the port holds.

A write line is formed in the cycle of the handshake of its last W beat. The
first read line of a burst is formed in the cycle of its AR handshake, or,
when an earlier read burst is still being cut, in the cycle in which the last
line of that burst enters the tracker pool. Each later read line of a burst is
formed in the cycle in which the line before it enters the tracker pool. A
line is therefore formed before its first R beat or its B is sent, and never
before its own AR or last W handshake.

3.4 Latency
-----------

Let L be the downstream latency, counted from the downstream AR handshake to
the R handshake. At idle, a read whose descriptor is cached and whose data is
clean has its first R beat valid at most 10 + L cycles after the host AR
handshake. A burst in which the decoder corrects one device adds 2 cycles,
giving 12 + L. A read of a zero line makes no DRAM access. Reads of cached
segments with clean data are sustained at one line per cycle. With the
row-hammer tracker present this holds while consecutive downstream commands go to
different banks, and a command to the bank of the command before it waits one
cycle, as given below.

A read whose newest older write of its line is buffered or parked takes that
write's line from the write buffer with no DRAM access (section 3.3). A write's
line counts as buffered from its compression until its B is queued at the host
port, also once the write has completed (section 5.6). After a write fails,
only the reads already waiting for it take its line. The read's line can be
taken from the cycle after its line request takes a tracker slot, or from the
cycle after that write's line is compressed if that is later. It is taken at
most 14 + 15n cycles after that cycle, where n is the number of reads of such
lines taken before it (the older ones waiting then and at most two that were
already picked). Its line reaches the host port's read buffer at most 16 cycles
after it is taken. Both bounds hold under a slot allocation and a line read or
read-modify-write response in every cycle, because the block pauses the
downstream read data when such a line has waited 8 cycles for its return
(section 2.5). At idle these points lie at fixed distances from port events. A
line request takes its tracker slot in the cycle after its AR handshake, or
after the last W handshake of a write's line. A full-line write's line is
compressed 3 cycles after its slot take, so 4 after its last W handshake, and
the first R beat is valid in the cycle after the line reaches the read buffer.

Writes waiting for their B do not add to this latency. A read of another line
is looked up ahead of writes that wait for room in the descriptor write
buffer, and a read that enters the tracker pool when no other read waits is
looked up in the next cycle, ahead of a waiting write, except directly after
another read that went ahead of that write. So with the 96 write trackers in
use and their B outstanding, a read of a cached segment with clean data still
has its first R beat valid at most 10 + L cycles after its AR handshake, while
no other demand command waits at the downstream port ahead of it.

A request that waits on background work has that work's downstream commands
issued as demand traffic at the request's age, oldest first among all demand.
Such work is the recompaction of the request's segment, the recompaction that
runs while the request waits behind a parked write of its line, whatever that
recompaction's segment, and a scrub rewrite of a burst that the request
writes. The commands already queued when the request arrives are promoted too.
A recompaction takes about two downstream round trips and a cycle per burst.

The age of a host request is the value of a 10-bit cycle counter in the cycle
in which its line request takes a tracker slot. Its downstream commands carry
that age. These are its line read, both passes of a partial write, the write
group that its slot leads, and a descriptor fill that its lookup starts with
the write-back of the victim it evicts. Stack transfers, init writes and
deallocate operations take the counter's value when they start. A command's
wait is the number of cycles since its age.

The order of waits is kept for any wait, in two parts. Before a command
reaches the downstream port, its age is kept where the command or its slot
waits, and an age that has waited 768 cycles follows the counter from then
on. A command therefore reaches the port with a wait of at most about 768
cycles, never with one that has wrapped. From the cycle in which a unit
offers a command to the port, the port counts its wait, one a cycle, while
the command is offered and not yet taken, while it waits to be issued and
while it is held aside for its row. A promotion gives a command the age of
the waiting request, and the port counts that wait from the cycle in which
the promotion starts or changes its age. Waits counted at the port stop at
1,023 cycles, and two commands whose waits have stopped keep the order that
they had in the cycle before the later of them stopped. Equal waits below
that go to the unit listed first, as below.

Two commands that wait at the port together therefore never change order,
however long they wait. A command that has waited 768 cycles or more before
it reaches the port ranks ahead of every command that has waited less than
768 cycles, and behind a command that has waited longer at the port. Those
that reach the port in the same cycle with such waits go in the order of
their units. The write groups queued in the burst writer, the group that the
tracker pool hands to it and the read of a poison mark keep their age
unchanged until they reach the port, so a command of these that waits 1,024
cycles or more before it is offered ranks as if its wait had started again
at zero.

The downstream port issues demand commands oldest first. In each cycle it
issues the oldest of the demand commands that can be issued, and on equal
ages the command of the unit listed first among line reads, burst writer,
descriptor cache, space manager and scrubber. A command can be issued when its
channel register has room, a transaction ID is free and, with the row-hammer
tracker present, its row is not held for a refresh request (section 7) and its
bank (subchannel, rank and bank) differs from that of the command issued in
the cycle before. While the bank may be one count from RH_THRESHOLD, it must
also differ from that of the command issued two cycles before. Each unit
offers one command at a time, and an offered command stays ahead of the
unit's later ones. The descriptor cache offers demand fills first, then reads
for poison marks, then write-backs, then prefetch fills. The read-modify-write
reads and the writes of write groups go after the other demand commands that
can be issued, and go first once 15 cycles have passed since the last of them
was issued (section 2.5).

Apart from reads of buffered and parked lines, no bound on a request's wait
is specified. A command waits while the port is
back-pressured, while older demand commands go first and while background
takes its share. However long it waits at the port, it keeps its place ahead
of every younger command of its class.

While a demand command waits, background commands get one issue slot in
eight. After seven demand commands issued while a background command waited,
the eighth slot goes to background. Background commands get no other slot
while a demand command waits, and when none waits they are issued as they
come. Within background, prefetch fills go first, then recompaction, then
scrub, each oldest first. STAT_BG_SLOTS counts the background commands issued
while a demand command waited.

4 Storage Format
================

4.1 Segments and lines
----------------------

Host memory is cut into segments of 32 lines (2 KiB). The segment number is
host address bits [39:11] and the line number is bits [10:6]. A segment owns up
to four 512-byte chunks, which give it a packed space of 256 granules of 8
bytes. Granule offset o selects chunk o[7:6], burst o[5:3] of that chunk and
granule o[2:0] of that burst. The storage burst of offset o is therefore burst
number {chunk[o[7:6]], o[5:3]}, whose DRAM byte address is 64 times the burst
number. A line is stored in consecutive granules of one burst and never
crosses a burst.

4.2 Line encodings
------------------

In the encodings below, w8[i] is the little-endian 64-bit word at bytes 8i to
8i+7 of the line and w4[i] the 32-bit word at bytes 4i to 4i+3. A delta is the
difference between a word and the base, taken modulo the word size, and an
encoding applies only when every delta, sign-extended from its stored width,
gives back the exact difference. The stored bytes are packed little-endian from
byte 0 in the order shown, and the rest of the last granule is zero. The
encodings are listed in the following table.

====  ==========================  =========================================  =====  ========
Code  Encoding                    Stored bytes, in order                     Bytes  Granules
====  ==========================  =========================================  =====  ========
0     all zero                    none                                       0      0
1     repeated 8-byte word        w8[0]                                      8      1
2     8-byte base, 1-byte deltas  w8[0], then w8[i] - w8[0] for i = 0 to 7   16     2
3     8-byte base, 2-byte deltas  w8[0], then w8[i] - w8[0] for i = 0 to 7   24     3
4     8-byte base, 4-byte deltas  w8[0], then w8[i] - w8[0] for i = 0 to 7   40     5
5     4-byte base, 1-byte deltas  w4[0], then w4[i] - w4[0] for i = 0 to 15  20     3
6     4-byte base, 2-byte deltas  w4[0], then w4[i] - w4[0] for i = 0 to 15  36     5
7     raw                         bytes 0 to 63                              64     8
====  ==========================  =========================================  =====  ========

The compressor chooses the encoding with the fewest granules and, on a tie, the
lowest code, so code 3 is chosen over code 5 and code 4 over code 6. A line of
eight equal non-zero words is code 1. For example, the line with
w8[i] = 0x1000 + i is stored as code 2 in the 16 bytes
``00 10 00 00 00 00 00 00 00 01 02 03 04 05 06 07``.

4.3 Line placement
------------------

The descriptor pipeline places every written line with the rules below. A live
line is a line whose code is not 0, and a granule is free when no live line
occupies it. The holes of a segment are its tail minus the granules of its live
lines.

* A zero line occupies no granule and its offset field is zero.
* A line that does not grow keeps its offset. The granules it no longer needs
  become holes.
* A line that grows keeps its offset only when it ends at the tail and its
  new size stays within its burst. The tail then moves to its new end. The
  granules that follow any other line are not looked at, even when they are
  free. A line that was zero has no offset to keep.
* Any other line goes to the tail. The tail first rounds up to the next burst
  when the line would cross one, and when the tail's chunk has no pointer yet
  the top of the free stack becomes that chunk.
* The tail is the end of the highest line placed since the last recompaction.
* A line that would pass granule 256, or that needs a chunk while the free
  stack is empty, waits and starts a recompaction of its segment (section
  4.4). A write that waits for a chunk is parked (section 6.4).
* When every line of a segment is zero, its chunks return to the free stack
  and its descriptor becomes all zero.
* A host write of a line clears the line's poison bit.

Which free chunk the stack gives is not specified. Verification checks that
every chunk pointer in use lies between CHUNK_FIRST and CHUNK_LAST, is not 0 and
belongs to exactly one segment, and that the free count and the chunks in use
add up to the chunks of the range.

4.4 Recompaction
----------------

Recompaction rewrites one segment in place. It places the live lines again from
offset 0, in ascending order of their old offsets, each at the current
position, which first moves to the next burst when the line would cross one.
Every line moves down or stays, so the result always fits in the chunks that
the segment already holds and recompaction never takes a chunk from the stack.
Chunks above the new tail return to the stack and their pointers become zero.

A recompaction started by a growing write places that write's line last, after
the others, at a position where its new size stays within one burst. The line
then ends at the new tail, so its retry grows in place. When the line does not
fit there in the chunks the segment holds, every line is placed in ascending
order of its old offset as above. A write that was accepted while the queue of
candidates was full starts a recompaction in plain offset order.

A growing write that started the recompaction keeps its old line during the
repack and is retried after it, at its new size, with the placement rules of
section 4.3. Its B is sent after that retry. The retry is placed before the
requests to the segment that arrived during the recompaction, so the room that
the repack made goes to it first. Several writes parked on the segment are
retried in the order in which they were accepted, all of them ahead of those
requests. The chunks above the new tail are on the free stack before the
retry. When the write does not fit after the repack, it stays parked until a
chunk is freed or granules of its segment are freed (section 6.4).

A segment whose holes reach RECOMP_THRESHOLD becomes a candidate, whatever
CTRL.RECOMP_EN says. Up to 16 candidates are held, and they are recompacted
while RECOMP_EN is set, each when no host request is in flight on it. A held
candidate whose segment has stayed busy through two queries of 512 cycles is
recompacted at its next turn whatever is in flight, and requests to the segment
that arrive then wait for the recompaction. A candidate is held until it has
been recompacted, however long RECOMP_EN stays clear. A held candidate whose
segment is deallocated stays held, and its recompaction reads the all-zero
descriptor and leaves the segment as it is. When a candidate finds
all 16 places taken, every segment below CAPACITY is visited in the background
once RECOMP_EN is set, and those whose holes have reached RECOMP_THRESHOLD are
recompacted. While that visit is pending, a held candidate whose segment is
still busy at its turn is released, because the visit will reach its segment. A
segment whose holes are below RECOMP_THRESHOLD, or that has a host request in
flight, when the visit reaches it is left as it is. A recompaction started by a
write runs whatever RECOMP_EN says, after the recompaction in progress if there
is one. Until it starts, requests to the segment's other lines are carried out
as usual. Every write that parks has its segment recompacted after it parked,
however many writes park at the same time, and writes parked on one segment
share one recompaction. A segment that is recompacted without finding holes is
not recompacted again for its parked writes until they are retried (section
6.4).
Recompaction never changes the data of a line, and a poisoned line stays
poisoned at its new place. A live line that the recompaction reads
uncorrectable is moved, written poisoned and marked, so it reads SLVERR until
the host writes it whole.

4.5 Descriptor
--------------

The descriptor of segment s is the 64-byte burst at DRAM byte address
DESC_BASE + 64s. Bit i of the descriptor is bit i mod 8 of byte i/8. Its fields
are listed in the following table, in which l is a line number (0 to 31) and k a
chunk index (0 to 3).

====================  =========  ===========================================================================
Bits                  Field      Meaning
====================  =========  ===========================================================================
[3l+2:3l]             code[l]    Encoding of line l
[96+8l+7:96+8l]       offset[l]  Granule offset of line l in the packed space
[352+28k+27:352+28k]  chunk[k]   DRAM byte address bits [36:9] of chunk k, 0 for no chunk
[472:464]             tail       First granule above every line placed since the last recompaction, 0 to 256
[473+l]               poison[l]  Line l is poisoned
[511:505]             spare      Zero
====================  =========  ===========================================================================

An all-zero descriptor describes an empty segment, so a descriptor table
written with zeros holds only zero lines.

4.6 DRAM address map
--------------------

The DRAM byte address is 37 bits wide and is decoded as in the following table.
The DDR5 controller must use the same map.

=======  ======================================
Bits     Field
=======  ======================================
[5:0]    byte in the 64-byte burst, always 0
[6]      subchannel
[13:7]   column burst, 128 per row
[18:14]  bank, bank group and bank, 32 per rank
[19]     rank
[36:20]  row
=======  ======================================

A chunk c covers bytes 512c to 512c+511. Its eight bursts lie in one row of one
bank, four on each subchannel. The descriptor table, the free stack and the
chunk range are placed by software and must not overlap.

The free-chunk stack in DRAM starts at STACK_BASE. Entry i is the 32-bit
little-endian word at byte STACK_BASE + 4i, holding a chunk pointer in bits
[27:0] with bits [31:28] zero, so one burst holds 16 entries. Up to 66
pointers at the top of the stack are kept on chip, and DRAM holds the rest.
The two at the very top are held on offer to the descriptor pipeline, and up
to 64 lie in the on-chip stack below them. A chunk pushed while both are on
offer goes in below them, so it is given out after them.

4.7 Chipkill ECC
----------------

A storage burst lies on one subchannel and moves as 16 DRAM beats of 32 data
bits. The devices of each beat map to the data and user bits as in the
following table.

======================  =============================
Device                  Bits in DRAM beat b (0 to 15)
======================  =============================
data device d (0 to 7)  data bits [32b+4d+3:32b+4d]
ECC device e (0 or 1)   user bits [8b+4e+3:8b+4e]
======================  =============================

Codeword j (0 to 7) takes one 8-bit symbol from each device, whose low nibble is
the device's nibble in beat 2j and whose high nibble is its nibble in beat
2j+1. Codeword j therefore covers exactly granule j (data bits [64j+63:64j]),
and one device fault is one symbol error in every codeword. The code is set out
in the following table.

=======================  ==========================================================================
Item                     Value
=======================  ==========================================================================
Symbol order             cw[0] to cw[7] data devices 0 to 7, cw[8] ECC device 0, cw[9] ECC device 1
Polynomial               c(x) = cw[0] x^9 + cw[1] x^8 + ... + cw[8] x + cw[9]
Field                    GF(2^8) with x^8 + x^4 + x^3 + x^2 + 1 (0x11D), α = 0x02
Generator                g(x) = (x + 1)(x + α) = x^2 + 0x03 x + 0x02, roots α^0 and α^1
Check symbols            cw[8] x + cw[9] = (cw[0] x^9 + ... + cw[7] x^2) mod g(x)
Syndromes                S0 = c(1), S1 = c(α)
Locator of cw[k]         α^(9-k)
Single error e at cw[k]  S0 = e, S1 = e α^(9-k)
Reference                reedsolo RSCodec(nsym=2, nsize=10, fcr=0, generator=2, prim=0x11D)
Reference                galois ReedSolomon(10, 8, c=0) over GF(2^8) with the same field
=======================  ==========================================================================

The locators of the ten positions are listed in the following table.

==========  ======  ===============
Position k  Device  Locator α^(9-k)
==========  ======  ===============
0           data 0  0x3A
1           data 1  0x1D
2           data 2  0x80
3           data 3  0x40
4           data 4  0x20
5           data 5  0x10
6           data 6  0x08
7           data 7  0x04
8           ECC 0   0x02
9           ECC 1   0x01
==========  ======  ===============

For example, data symbols 0x01 to 0x08 give the check symbols 0x30 and 0x38,
and all-zero data gives zero check symbols, so an all-zero burst with zero user
bits is a valid codeword.

4.8 Poison
----------

A codeword is poisoned by XORing POISON_E = 0x5A into both check symbols. Its
syndromes are then S0 = 0 and S1 = P = POISON_E (α + 1) = 0xEE. No
single-device error gives S0 = 0, so poison is never taken for a correctable
error. In the example above, the poisoned check symbols are 0x6A and 0x62.

Besides the codewords, the descriptor marks poisoned lines in its poison mask.
A read of a marked line returns SLVERR without a DRAM access, and every read of
a burst leaves the codewords of its marked lines out of the same-device check
(section 4.9). A single-device error in a burst that holds a poisoned line is
therefore still corrected. A poisoned line that is zeroed or moved to the tail
leaves its poisoned codewords behind in a hole of its old burst. Beside a
live codeword with errors, holes stay in the device check, and the check
accepts a hole that holds a poisoned codeword with one device's error (section
4.9), so a single-device error in such a burst is corrected too. Nothing is
rewritten to clean a hole. The poison bit of a line is set when the burst
writer writes the line poisoned, and it is cleared when the host writes the
whole line or the segment is deallocated. A line that is placed again while the
rewrite still holds its burst keeps its bit clear, because its new placement is
written after the rewrite. The bit is set before the rewritten burst can be
read or written by another request. A read that was looked up before the bit
was set can still find the poisoned codewords, when it reaches the burst while
the rewrite waits for the burst or holds it, or after the rewrite, when it was
still on its way to the burst while the bit was set. Such a read leaves every
codeword outside its own line out of the device check, so it is judged on its
own codewords alone. A later rewrite of the burst that was looked up before
the bit was set leaves the newly poisoned codewords out of its device check
and writes them poisoned again, so the lines around them are corrected and
kept. A partial write of a marked line leaves it marked and gets SLVERR.

4.9 Decoding
------------

The decoder computes S0 and S1 of every codeword. In normal mode the result of
one codeword is given by the following table.

=====  ===================================  =======================================
S0     S1                                   Codeword result
=====  ===================================  =======================================
0      0                                    clean
0      0xEE                                 poisoned
0      any other                            uncorrectable
not 0  S1 / S0 = α^(9-k) for a k in 0 to 9  corrected, cw[k] XOR S0, names device k
not 0  any other                            uncorrectable
=====  ===================================  =======================================

Every read of a burst carries two granule masks. Codewords in its ignore mask
are decoded on their own but left out of the device check. Codewords in its
hole mask, the granules of the burst that lie outside every live line, stay in
the check with a wider rule. A codeword in both masks is ignored. The masks of
each kind of read are listed in the following table.

======================================  ============================================  ==================================
Read                                    Ignore mask                                   Hole mask
======================================  ============================================  ==================================
Host line read, partial write old line  Granules of marked lines (see below)          Outside the live lines at lookup
Write group read                        Group's granules, marked lines, outside live  None
Scrub rewrite read                      Granules of marked lines                      Outside the live lines
Recompaction read                       Granules of marked lines                      Outside the live lines
Scrub read of a data burst              None                                          Outside the live lines
Descriptor, prefetch and stack reads    None                                          None
======================================  ============================================  ==================================

A host line read that meets a rewrite of its burst, or a mark of it made while
the read waits, ignores every granule outside its own line (section 4.8), so
its hole mask has no effect. A write group writes the granules outside the
live lines as zero and ignores them, so it needs no hole mask. The scrubber
takes the live lines from the descriptor that it read before the burst, and a
scrub rewrite and a recompaction take them under ownership of the burst.

An ignored codeword is never corrected. It is returned as clean, poisoned or
uncorrectable, and it adds no DEV_CORR count, no CORRECTED or UNCORRECTABLE
record and no interrupt.

In normal mode the device check works on sets of devices. Each codeword
outside the ignore mask is consistent with the devices listed in the following
table, where k is the device for which S1 = S0 α^(9-k) and j is the device for
which S1 + 0xEE = S0 α^(9-j), when such a device exists.

=================  ===========================================
Codeword           Consistent devices
=================  ===========================================
Clean or poisoned  every device
Live, with errors  k, or none when there is no such k
Hole, with errors  k and j, or those of them that exist
=================  ===========================================

A hole codeword with errors can be a plain single-symbol error (device k) or a
poisoned codeword with one device's error (device j), and one codeword is never
both. Outside the ignore mask, a codeword not in the hole mask is live. A
codeword has errors when its syndromes are neither those of a clean codeword
nor those of a poisoned one. The live intersection is the intersection of the
sets of the live codewords (every device when none of them has errors). A hole
with errors is left out of the check in the cases of the following table.

=======================================  ===============================================
Live codewords outside the ignore mask   Holes with errors left out
=======================================  ===============================================
None, or none with errors                Every one
Two or more, one or more with errors     Those whose set has no device in common with
                                         the live intersection
One, with errors                         Those consistent with no device, and those
                                         whose set has no device in common with the
                                         live codeword's when another hole with errors
                                         has a device of the live codeword's set
=======================================  ===============================================

A hole left out is treated for that read as a codeword of its ignore mask in
all that this section states: it is never corrected, is returned as
uncorrectable, adds no DEV_CORR count, no record and no interrupt, and the
syndrome field never names it. A hole consistent with no device is what is left
of a line that was uncorrectable and never marked before it moved or was zeroed
(a stale hole), or a hole with the errors of two devices. When two or more live
codewords disagree every hole with errors is left out and the live codewords
fail the check alone. Erasure mode leaves out no hole.

The check intersects the sets of every codeword outside the ignore mask. It
fails when at least one codeword with errors has a consistent device and the
intersection is empty, because one device alone cannot cause the errors. When
the check fails, nothing is corrected and every codeword outside the ignore
mask that is not poisoned is reported uncorrectable, clean ones included.
Otherwise every codeword with errors outside the ignore mask is corrected on
the device of the intersection. Holes with errors stay in the check only beside
a live codeword with errors, and a live codeword with errors is consistent with
one device alone, so the intersection then holds exactly the device that the
live codewords name. When no codeword with errors has a consistent device,
nothing is corrected, those codewords are reported uncorrectable and the clean
codewords stay clean.

Each granule is returned to its requester as clean, corrected, poisoned or
uncorrectable, and the data of an uncorrectable or poisoned granule is not
used. A hole corrected on device j is returned as poisoned, with the poisoned
codeword's data, and a hole corrected on device k as corrected. Reads use the
data of live granules only. A scrub rewrite writes a hole back as it was
returned, so a poisoned hole stays poisoned and a corrected one is written
clean.

A corrected burst adds one DEV_CORR count to the device corrected and logs one
CORRECTED record that names it. A correction needs an error in a live codeword
that one device alone explains, so a device is counted only for errors that its
own symbol of a live codeword can cause. A burst whose errors lie in holes
alone, such as a hole consistent with two devices, corrects nothing and counts
no device. A burst with an uncorrectable codeword outside the ignore mask logs
one UNCORRECTABLE record. In normal mode the syndrome field of either record
holds S0 and S1 of the lowest codeword outside the ignore mask whose syndromes
are neither those of a clean codeword (S0 = S1 = 0) nor those of a poisoned one
(S0 = 0, S1 = 0xEE). A hole corrected on device j has such syndromes, though it
is returned as poisoned.

A single-device fault is therefore corrected whatever stale holes lie in its
burst, with one exception. In a burst with one live codeword outside the ignore
mask, a fault that reaches the live codeword fails the check when no hole with
errors has the fault's device in its set and the fault makes a hole consistent
with another device; the line then reads SLVERR. One live codeword's syndromes
cannot tell such a fault from the errors of two devices, and the check keeps
those holes to detect the latter. Holes cost two-device detection a little:
fewer than 0.7 % of two-device faults on sparse bursts return a live granule's
data wrong as good (Microarchitecture document, section 4.5).

A device is marked failed when its correction count reaches CORR_LIMIT (section
5.6), and the decoder then works in erasure mode for the subchannel and rank of
that device. In erasure mode the failed device f is corrected in every codeword
and any further error is detected. For each codeword the residue
R = S1 + S0 α^(9-f) is computed, and the result is given by the following
table.

=========  ====================================================================
R          Codeword result
=========  ====================================================================
0          clean when S0 = 0, otherwise corrected, cw[f] XOR S0, names device f
0xEE       poisoned
any other  uncorrectable
=========  ====================================================================

The residue of a poisoned codeword is 0xEE in erasure mode too, so poison
survives a device failure. In erasure mode the syndrome field of a record
names the lowest codeword outside the ignore mask that the table above gives
as corrected or uncorrectable, so a poisoned codeword that carries the failed
device's error is not named. A burst with both corrected and uncorrectable
codewords logs the UNCORRECTABLE record alone, adds one DEV_CORR count to the
failed device, counts in STAT_CORRECTIONS and in STAT_UNCORR, and raises both
interrupts. The hole mask has no effect in erasure mode. A
burst whose syndromes are computed after the cycle in which a device is marked
failed is decoded in erasure mode, and bursts already past that stage finish in
normal mode. When two devices of one subchannel and rank are marked, the
lower-numbered one is erased.

5 Registers
===========

5.1 Access
----------

The registers are 32 bits wide at word offsets in a 4 KiB window. The access
types used in the tables are listed in the following table.

======  ==================  =============================================
Access  Read                Write
======  ==================  =============================================
ro      current value       ignored
rw      last value written  stored
w1s     zero                1 starts a command, 0 has no effect
w1c     current value       1 clears the bit, 0 has no effect
wo      zero                any write acts, whatever its data and strobes
======  ==================  =============================================

A write changes only the bytes whose WSTRB bit is set. Offsets that hold no
register read as zero and ignore writes. Every access gets OKAY. The order of a
read and a write accepted in the same cycle is free. Bits outside the fields of
a register with fields read as zero. An event that sets an IRQ_STATUS bit in
the cycle of a write that clears it leaves the bit set.

5.2 Register map
----------------

The registers are listed in the following table. Reset values are those of the
register as a whole.

===========  =================  ======  ==========  ========================================================================
Offset       Register           Access  Reset       Description
===========  =================  ======  ==========  ========================================================================
0x000        ID                 ro      0x4D430100  Block identifier 0x4D43 and version 1.0. Reads 0x4D430100
0x004        CTRL               rw      0x00000000  Enables and command bits (fields below)
0x008        STATUS             ro      0x00000000  Busy and state bits (fields below)
0x00C        OCCUPANCY          ro      0x00000000  Parked writes and on-chip stack depth
0x010        FREE_CHUNKS        ro      0x00000000  Free chunks, on chip and in DRAM
0x014        CAPACITY           rw      0x00000000  Host capacity in 2 KiB segments. Lines at or above it get DECERR
0x018        DESC_BASE_LO       rw      0x00000000  Descriptor table DRAM byte address, bits [31:6]
0x01C        DESC_BASE_HI       rw      0x00000000  Descriptor table DRAM byte address, bits [36:32]
0x020        STACK_BASE_LO      rw      0x00000000  Free stack DRAM byte address, bits [31:6]
0x024        STACK_BASE_HI      rw      0x00000000  Free stack DRAM byte address, bits [36:32]
0x028        CHUNK_FIRST        rw      0x00000000  First chunk pointer given to the stack by init
0x02C        CHUNK_LAST         rw      0x00000000  Last chunk pointer given to the stack by init, inclusive
0x030        DEALLOC_FIRST      rw      0x00000000  First segment of a deallocate
0x034        DEALLOC_COUNT      rw      0x00000000  Number of segments of a deallocate
0x038        SCRUB_INTERVAL     rw      0x00000000  Cycles between scrub reads
0x03C        RECOMP_THRESHOLD   rw      0x00000010  Holes, in granules, that make a segment a recompaction candidate
0x040        RH_THRESHOLD       rw      0x00001000  Row estimate that raises a neighbour-refresh request, not 0
0x044        RH_CLEAR_INTERVAL  rw      0x0069A000  Cycles between row-hammer table clears, limited by hardware (section 7)
0x048        TRC                rw      0x0000001A  tRC in clock cycles, used only for the clear-interval limit
0x04C        CORR_LIMIT         rw      0x00000100  Corrected bursts on one device before it is marked failed, 0 never marks
0x050        FAILED_LO          ro      0x00000000  Failed devices 31 to 0, bit n is device n
0x054        FAILED_HI          ro      0x00000000  Failed devices 39 to 32, bit n is device 32 + n
0x060        IRQ_STATUS         w1c     0x00000000  Interrupt status, set by events, cleared by writing 1
0x064        IRQ_ENABLE         rw      0x00000000  Interrupt enable, one bit per IRQ_STATUS bit
0x070        LOG_STATUS         ro      0x00000000  Error log occupancy and overflow
0x074        LOG_TYPE           ro      0x00000000  Head record kind, source and device
0x078        LOG_HOST_LO        ro      0x00000000  Head record host address bits [31:0]
0x07C        LOG_HOST_HI        ro      0x00000000  Head record host address bits [39:32]
0x080        LOG_DRAM_LO        ro      0x00000000  Head record DRAM address bits [31:0]
0x084        LOG_DRAM_HI        ro      0x00000000  Head record DRAM address bits [36:32]
0x088        LOG_SYNDROME       ro      0x00000000  Head record syndromes
0x08C        LOG_POP            wo      0x00000000  Any write removes the head record and clears LOG_STATUS.OVERFLOW
0x100        STAT_READS         ro      0x00000000  Host read lines
0x104        STAT_WRITES        ro      0x00000000  Host write lines
0x108        STAT_DESC_HITS     ro      0x00000000  Host descriptor lookups that hit
0x10C        STAT_DESC_MISSES   ro      0x00000000  Host descriptor lookups that missed
0x110        STAT_PF_ISSUED     ro      0x00000000  Prefetch fills issued downstream
0x114        STAT_PF_USEFUL     ro      0x00000000  Prefetched descriptors later hit by a host lookup
0x118        STAT_CORRECTIONS   ro      0x00000000  Corrected bursts
0x11C        STAT_UNCORR        ro      0x00000000  Bursts with an uncorrectable codeword
0x120        STAT_RH_REQUESTS   ro      0x00000000  Neighbour-refresh requests accepted
0x124        STAT_BG_SLOTS      ro      0x00000000  Background commands issued while demand waited
0x13C        STAT_CLEAR         wo      0x00000000  Any write clears every STAT register
0x200-0x29C  DEV_CORR           ro      0x00000000  40 registers, corrected bursts per device (section 5.6)
===========  =================  ======  ==========  ========================================================================

5.3 Fields
----------

The fields of the registers that have them are listed in the following table.
A register without fields holds one value in bits [31:0].

=================  =======  ============  ======  =======  ==========================================================
Register           Bits     Field         Access  Reset    Description
=================  =======  ============  ======  =======  ==========================================================
ID                 [7:0]    MINOR         ro      0        Minor version, 0 in release 1.0
ID                 [15:8]   MAJOR         ro      1        Major version, 1 in release 1.0
ID                 [31:16]  BLOCK         ro      19779    Block identifier 0x4D43, MC in ASCII
CTRL               [0]      ENABLE        rw      0        Serve host requests. While clear, host requests get SLVERR
CTRL               [1]      INIT          w1s     0        Writing 1 starts init
CTRL               [2]      FLUSH         w1s     0        Writing 1 starts a flush
CTRL               [3]      DEALLOC       w1s     0        Writing 1 starts a deallocate
CTRL               [4]      SCRUB_EN      rw      0        Patrol scrub runs
CTRL               [5]      RECOMP_EN     rw      0        Threshold recompaction runs
STATUS             [0]      INIT_DONE     ro      0        Init has completed since reset
STATUS             [1]      INIT_BUSY     ro      0        Init in progress
STATUS             [2]      FLUSH_BUSY    ro      0        Flush in progress
STATUS             [3]      DEALLOC_BUSY  ro      0        Deallocate in progress
STATUS             [4]      RECOMP_BUSY   ro      0        A recompaction holds a segment
STATUS             [5]      STACK_EMPTY   ro      0        No free chunk on chip or in DRAM
STATUS             [6]      IDLE          ro      0        No host slot in use and no background work
OCCUPANCY          [7:0]    PARKED        ro      0        Growing writes parked on the empty stack
OCCUPANCY          [22:16]  STACK_DEPTH   ro      0        On-chip stack pointers below the two on offer, 0 to 64
FREE_CHUNKS        [27:0]   COUNT         ro      0        Free chunks
CAPACITY           [28:0]   SEGMENTS      rw      0        Segments
DESC_BASE_LO       [31:6]   ADDR          rw      0        Address bits [31:6]
DESC_BASE_HI       [4:0]    ADDR          rw      0        Address bits [36:32]
STACK_BASE_LO      [31:6]   ADDR          rw      0        Address bits [31:6]
STACK_BASE_HI      [4:0]    ADDR          rw      0        Address bits [36:32]
CHUNK_FIRST        [27:0]   POINTER       rw      0        Chunk pointer
CHUNK_LAST         [27:0]   POINTER       rw      0        Chunk pointer
DEALLOC_FIRST      [28:0]   SEGMENT       rw      0        Segment number
DEALLOC_COUNT      [28:0]   SEGMENTS      rw      0        Segments
SCRUB_INTERVAL     [23:0]   CYCLES        rw      0        Cycles, 0 and 1 both mean back to back
RECOMP_THRESHOLD   [7:0]    HOLES         rw      16       Granules
RH_THRESHOLD       [15:0]   COUNT         rw      4096     Accesses
RH_CLEAR_INTERVAL  [31:0]   CYCLES        rw      6922240  Cycles, 0 means the limit
TRC                [7:0]    CYCLES        rw      26       Cycles
CORR_LIMIT         [15:0]   COUNT         rw      256      Corrected bursts
FAILED_HI          [7:0]    DEVICES       ro      0        Devices 39 to 32
IRQ_STATUS         [0]      INIT_DONE     w1c     0        Init has completed
IRQ_STATUS         [1]      FLUSH_DONE    w1c     0        A flush has completed
IRQ_STATUS         [2]      DEALLOC_DONE  w1c     0        A deallocate has completed
IRQ_STATUS         [3]      STACK_EMPTY   w1c     0        The free stack ran empty
IRQ_STATUS         [4]      CORRECTED     w1c     0        A burst was corrected
IRQ_STATUS         [5]      UNCORR        w1c     0        A burst had an uncorrectable codeword
IRQ_STATUS         [6]      DEV_FAILED    w1c     0        A device was marked failed
IRQ_STATUS         [7]      LOG_OVERFLOW  w1c     0        A log record was dropped
IRQ_STATUS         [8]      CMD_REFUSED   w1c     0        An INIT, FLUSH or DEALLOC was refused (section 6.6)
IRQ_ENABLE         [0]      INIT_DONE     rw      0        Init has completed
IRQ_ENABLE         [1]      FLUSH_DONE    rw      0        A flush has completed
IRQ_ENABLE         [2]      DEALLOC_DONE  rw      0        A deallocate has completed
IRQ_ENABLE         [3]      STACK_EMPTY   rw      0        The free stack ran empty
IRQ_ENABLE         [4]      CORRECTED     rw      0        A burst was corrected
IRQ_ENABLE         [5]      UNCORR        rw      0        A burst had an uncorrectable codeword
IRQ_ENABLE         [6]      DEV_FAILED    rw      0        A device was marked failed
IRQ_ENABLE         [7]      LOG_OVERFLOW  rw      0        A log record was dropped
IRQ_ENABLE         [8]      CMD_REFUSED   rw      0        An INIT, FLUSH or DEALLOC was refused
LOG_STATUS         [4:0]    COUNT         ro      0        Records held, 0 to 16
LOG_STATUS         [31]     OVERFLOW      ro      0        A record was dropped since the last pop
LOG_TYPE           [3:0]    KIND          ro      0        Record kind (section 5.5)
LOG_TYPE           [10:8]   SOURCE        ro      0        Reporting unit (section 5.5)
LOG_TYPE           [21:16]  DEVICE        ro      0        Global device number
LOG_HOST_HI        [7:0]    ADDR          ro      0        Address bits [39:32]
LOG_DRAM_HI        [4:0]    ADDR          ro      0        Address bits [36:32]
LOG_SYNDROME       [7:0]    S1            ro      0        S1 of the codeword named in section 4.9
LOG_SYNDROME       [15:8]   S0            ro      0        S0 of the codeword named in section 4.9
DEV_CORR           [15:0]   CORRECTIONS   ro      0        Corrected bursts, saturating at 65535
=================  =======  ============  ======  =======  ==========================================================

The two halves of DESC_BASE and STACK_BASE form 37-bit byte addresses whose
bits [5:0] are zero. The configuration registers CAPACITY, DESC_BASE,
STACK_BASE, CHUNK_FIRST and CHUNK_LAST are used as they stand and are not
copied at init. They may be changed only while STATUS.IDLE is set and no
command is running, and init must then be run before CTRL.ENABLE is set again,
because the descriptor table and the free stack are laid out for the values of
the last init. The block does not enforce this rule. The outcome of each
write that breaks it is given in the table at the end of this section. DEALLOC_FIRST and DEALLOC_COUNT are read when a deallocate
starts. The other rw registers may be changed at any time and take effect
within a few cycles. A host line is checked against INIT_DONE, CTRL.ENABLE and
CAPACITY in the cycle in which the host port forms its line request, so a
change can give the lines of one burst different responses.

Descriptor prefetch reads only the descriptor table. A probe that would name a
segment below 0 or at or above CAPACITY is dropped without a lookup or a DRAM
access, and it is not counted in STAT_PF_ISSUED. Its stream counts the dropped
probe as issued and keeps training on demand segments.

The outcome of a register write that meets running work is given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Write
     - Outcome
   * - CTRL.ENABLE cleared
     - With the write's handshake in cycle n, lines formed up to cycle n are
       carried out normally, and lines formed from cycle n + 1 on get SLVERR,
       also those of a burst accepted before the write.
   * - CTRL.SCRUB_EN cleared
     - No new scrub read is offered. A read already offered or issued
       completes with its correction or record, and the walk resumes where it
       stopped when the bit is set again.
   * - CTRL.RECOMP_EN cleared
     - A threshold recompaction that holds its segment runs to its end. One
       that still waits for its segment to become free goes back to the held
       candidates.
   * - RECOMP_THRESHOLD changed
     - Applies to later descriptor updates and to every threshold
       recompaction that has not yet read its segment. Such a recompaction
       leaves a segment whose holes are below the new value as it is.
   * - SCRUB_INTERVAL changed
     - Applies to the wait in progress, counted from the last scrub read.
   * - CORR_LIMIT written at or below a device's count
     - The device is marked failed at its next corrected burst.
   * - RH_THRESHOLD, RH_CLEAR_INTERVAL or TRC changed
     - As given in section 7.
   * - CAPACITY lowered while IDLE is clear and no command runs
     - Changes only the checks made after the write: the DECERR check of
       later lines, the prefetch probe range and the end of the scrub walk,
       which starts over at segment 0 when its position is at or above the
       new value. Lines formed before the write are carried out normally.
       Descriptors of segments at or above the new value stay cached, dirty
       ones are written back to their place in the table on eviction or flush,
       and the chunks that they hold stay out of the free stack until the
       next init. Other segments are not affected.
   * - CAPACITY raised without a new init
     - Not specified. Software must not do it. Segments above the value of
       the last init have no initialised descriptor, so the free stack and
       the data of other segments are not protected.
   * - DESC_BASE, STACK_BASE, CHUNK_FIRST or CHUNK_LAST written while IDLE
       is clear, or any of the five written while INIT_BUSY, FLUSH_BUSY or
       DEALLOC_BUSY is set
     - Not specified. Software must not do it. The block may access DRAM at
       the old or new addresses until the next init. Init and a deallocate
       keep the CAPACITY of the cycle they start, and init also DESC_BASE,
       STACK_BASE, CHUNK_FIRST and CHUNK_LAST, so each stays inside the
       regions of the layout it started with.

5.4 Interrupts
--------------

Each interrupt source sets its IRQ_STATUS bit for one event, whether or not
the bit is enabled. The interrupt line ``o_irq`` is a register output that is
high while any bit is set in both IRQ_STATUS and IRQ_ENABLE, one cycle after
the bit changes. The sources are the IRQ_STATUS fields in section 5.3.

A register write takes its AW and W in one cycle. When that handshake is in
cycle n, IRQ_ENABLE and IRQ_STATUS hold the written value from cycle n + 1,
and ``o_irq`` follows it from cycle n + 2, the cycle after BVALID rises. An
event in the cycle of an IRQ_STATUS write that clears its bit leaves the bit
set.

A CTRL write whose handshake is in cycle n and whose command is refused sets
IRQ_STATUS.CMD_REFUSED from cycle n + 2, so a read of IRQ_STATUS whose AR
follows the write's B response returns the bit set.

5.5 Error log
-------------

The error log is a FIFO of 16 records. The LOG registers show the record at
its head, and a write to LOG_POP removes it. Reading an empty log gives
zeros. A new record never changes the head of a log that holds one, so the
LOG registers read between two pops describe one record. A record that reaches
an empty log becomes the head at once, so software reads LOG_STATUS first and
reads the record only when COUNT is not zero. A LOG_POP write to an empty log
removes nothing and clears LOG_STATUS.OVERFLOW, unless a record is dropped in
the same cycle. A record that arrives in that cycle is kept and becomes the
head. The log takes one record per cycle, and a DEV_FAILED record beside it.
Source 0 is taken in the cycle it reports, because the codec cannot hold a
record back, and sources 1 to 4 take turns in the cycles that source 0 leaves
free. Records of one source keep their order, and the order between sources is
free. A DEV_FAILED record is written ahead of the other record of its cycle, so
it directly follows the CORRECTED record of the burst that took the device
count to CORR_LIMIT, and no later record of source 0 comes between them.

When the log has one free place and a DEV_FAILED record and another record
arrive in one cycle, the DEV_FAILED record is kept. The other record is
dropped as a record that finds the log full. A place freed by a LOG_POP
write of the same cycle counts as free.

A record that finds the log full is dropped, which sets LOG_STATUS.OVERFLOW and
the LOG_OVERFLOW interrupt, so no unit ever waits for software to pop a record.
A source that drops a record of its own, because its queue toward the log is
full, sets LOG_STATUS.OVERFLOW and the LOG_OVERFLOW interrupt in the same way.
The queue of each source is given in the source table below.
A LOG_POP write frees its place before the records of the same cycle are
taken. A record that arrives in the cycle in which a full log is popped is
therefore kept and LOG_STATUS.OVERFLOW ends clear, while a record dropped in
that cycle leaves it set. The sources are listed in the following table.

======  ============================  ===========================================================  ====================================================
Source  Unit                          Reports                                                      Queue toward the log
======  ============================  ===========================================================  ====================================================
0       downstream arbiter and codec  every downstream read burst and bus error, device failures   none, taken in the cycle it reports
1       tracker pool                  every host line answered with an error                       four records of read lines, four of write lines
2       descriptor cache              descriptors found uncorrectable                              two records
3       space manager                 the free stack running empty                                 one record
4       scrubber                      uncorrectable bursts found by scrub                          none, the scrubber waits until its record is taken
======  ============================  ===========================================================  ====================================================

Every record has the fields listed in the following table. A field that a
record kind does not name is zero.

========  ==================  ==================================================================
Field     Register            Content
========  ==================  ==================================================================
KIND      LOG_TYPE.KIND       record kind (table below)
SOURCE    LOG_TYPE.SOURCE     reporting unit (table above)
HOST      LOG_HOST_LO, _HI    host byte address of a line or segment, bits [5:0] zero
DRAM      LOG_DRAM_LO, _HI    DRAM byte address of a burst, bits [5:0] zero
DEVICE    LOG_TYPE.DEVICE     global device number
SYNDROME  LOG_SYNDROME        S0 and S1 of the codeword that section 4.9 names
========  ==================  ==================================================================

The record kinds are listed in the following table with the fields each one
fills.

====  =============  ======  ==================================================================  ==============================
Kind  Name           Source  Logged when                                                         Fields
====  =============  ======  ==================================================================  ==============================
1     CORRECTED      0       a burst is corrected                                                DRAM, DEVICE, SYNDROME
2     UNCORRECTABLE  0       a burst read has an uncorrectable codeword outside its ignore mask  DRAM, SYNDROME
2     UNCORRECTABLE  1       a host line gets SLVERR for an uncorrectable granule                HOST, DRAM
3     POISON_READ    1       a host line gets SLVERR for a poisoned granule or a marked line     HOST, DRAM
4     BAD_DESC       2       a descriptor fill is uncorrectable                                  HOST (segment), DRAM
4     BAD_DESC       1       a host line gets SLVERR for a bad descriptor                        HOST
5     DS_RESP        0       a downstream R or B carries SLVERR or DECERR                        DRAM
5     DS_RESP        1       a host line gets SLVERR for a downstream bus error                  HOST, DRAM
6     DECODE         1       a host line lies at or above CAPACITY                               HOST
7     NOT_INIT       1       a host line arrives before init or while ENABLE is clear            HOST
8     STACK_EMPTY    3       the free stack runs empty                                           none
9     DEV_FAILED     0       a device is marked failed                                           DRAM, DEVICE, SYNDROME
10    SCRUB_UNCORR   4       a scrub read finds an uncorrectable burst                           HOST (segment), DRAM
====  =============  ======  ==================================================================  ==============================

The records of source 0 describe one downstream burst. DRAM is the address of
the burst as issued, for reads and writes of every kind (host lines, write
groups, descriptors, stack transfers, recompaction and scrub). DEVICE of a
CORRECTED record is the device that was corrected, with the subchannel and
rank taken from the burst address. A DEV_FAILED record names the device that
reached CORR_LIMIT, and its DRAM and SYNDROME are those of the corrected burst
that took the count to the limit.

The records of source 1 describe one host line. HOST is the line address of
the request. DRAM is the burst that the line was read from or written to when
the failing response came back:

* for a read, and for the old-line read of a partial write, the burst that
  holds the line
* for a write whose downstream B is an error, the burst of its write group,
  which is the same for every member of the group.

DRAM is zero when the line made no downstream access of its own, which is the
case for DECODE, NOT_INIT and BAD_DESC records, for a marked line read
without an access and for a partial write to a marked line, which is answered
without a DRAM access. DEVICE and SYNDROME are zero, because the burst itself is
reported by source 0 with both.

A BAD_DESC record of source 2 and a SCRUB_UNCORR record give the segment in
HOST as its base address (segment number times 2 KiB). The DRAM address of
BAD_DESC is that of the descriptor, DESC_BASE plus 64 bytes per segment, and
that of SCRUB_UNCORR is the burst that scrub read.

Global device numbers, used by LOG_TYPE.DEVICE, FAILED and DEV_CORR, are
subchannel x 20 + rank x 10 + position, where positions 0 to 7 are the data
devices and 8 and 9 the ECC devices 0 and 1.

5.6 Statistics and device counters
----------------------------------

The STAT registers are 32-bit counters that wrap. A write to STAT_CLEAR sets
all of them to zero, and an event in the cycle of the clear is not counted. Each
counter counts the events in the following table.

================  =========================================================================================================
Register          One count for
================  =========================================================================================================
STAT_READS        each read line request allocated, including those answered with an error
STAT_WRITES       each write line request allocated, including those answered with an error
STAT_DESC_HITS    each first descriptor lookup of a host operation that hits
STAT_DESC_MISSES  each first descriptor lookup of a host operation that misses, including a merge into a prefetch in flight
STAT_PF_ISSUED    each prefetch fill sent downstream
STAT_PF_USEFUL    each prefetched descriptor whose first host lookup hits
STAT_CORRECTIONS  each burst reported corrected, demand or background
STAT_UNCORR       each burst read with an uncorrectable codeword outside its ignore mask
STAT_RH_REQUESTS  each neighbour-refresh request accepted on the port
STAT_BG_SLOTS     each background command issued in a cycle in which a demand command waited
================  =========================================================================================================

STAT_READS and STAT_WRITES also count the lines answered NOT_INIT (SLVERR)
and DECODE (DECERR), because every line request takes a tracker slot,
whatever its response.

A host operation is a read, a full-line write, or either pass of a partial
write, so a partial write makes two lookups. A read that takes its line from
the write buffer (section 3.3) makes no descriptor lookup and counts in neither
STAT_DESC_HITS nor STAT_DESC_MISSES. This is the case for a read that enters
behind a write to its line after that write's line is compressed and before the
write's B is queued at the host port. A zero line completes at its descriptor
update, any other line after its DRAM write, and its B is queued a cycle or
more after that.

DEV_CORR[n] at offset 0x200 + 4n
counts the bursts corrected on global device n, in normal and in erasure mode,
and saturates at 65,535. It is cleared only by reset. When a count reaches
CORR_LIMIT, the device is marked failed in FAILED, a DEV_FAILED record is
logged, the DEV_FAILED interrupt is raised and the decoder erases the device
from then on (section 4.9). A failed device stays failed until reset.

6 Software Procedures
=====================

6.1 Init
--------

Init prepares the descriptor table and the free stack. It must be run after
every reset, before the block serves traffic. An init that changes CAPACITY
or another layout register is started only while STATUS.IDLE is set (section
5.3). Software runs it as follows:

1. Program CAPACITY, DESC_BASE, STACK_BASE, CHUNK_FIRST and CHUNK_LAST. The
   descriptor table takes 64 bytes per segment, the stack 4 bytes per chunk of
   the range and each chunk 512 bytes, and the three regions must not overlap.
2. Write CTRL with INIT set.
3. Wait until STATUS.INIT_DONE is set, or for the INIT_DONE interrupt.
4. Set CTRL.ENABLE, and CTRL.SCRUB_EN and CTRL.RECOMP_EN as wanted.

Init clears INIT_DONE and sets INIT_BUSY. When the handshake of the CTRL write
is in cycle n, host lines formed from cycle n + 2 on are answered SLVERR with
a NOT_INIT record, and lines formed before are requests in flight. Init then
waits until every request in flight has been carried out, except parked writes
and the requests that wait behind them (section 6.4), until every descriptor
fill, write-back and prefetch fill outstanding has returned, and until a stack
refill or spill and a recompaction under way have ended. The requests carried
out meanwhile complete with their normal responses, against the descriptors
and data of before init. The scrubber, the prefetcher and recompaction start
no new work while INIT_BUSY is set. Init then invalidates every cached
descriptor without writing it back, writes zero data with zero check bits to
the CAPACITY descriptors from DESC_BASE, writes every chunk pointer from
CHUNK_FIRST to CHUNK_LAST except 0 to the stack and fills the on-chip stack.
It then sets INIT_DONE, clears INIT_BUSY and raises the INIT_DONE interrupt,
and FREE_CHUNKS reads the number of pointers written. In the same cycle every
parked write is retried, and it is written into its initialized segment with
its normal response. No parked write is retried while INIT_BUSY is set. A line
formed before cycle n + 2 that reaches the descriptor pipeline only after init
has invalidated the cache, such as a request behind a parked write, is carried
out after init against the initialized segments. Init does not clear the error
log, the statistics, the device counters or FAILED.

6.2 Flush
---------

A flush writes every dirty cached descriptor back to DRAM. Software writes
CTRL with FLUSH set and waits until STATUS.FLUSH_BUSY is clear, or for the
FLUSH_DONE interrupt. While FLUSH_BUSY is set, the host port accepts no AR or
AW and the scrubber, the prefetcher and threshold recompaction start no new
work. A recompaction that has locked its segment and a scrub rewrite that has
been submitted run to their end. The flush waits until every host slot is free, parked, or waiting behind
a parked write, and until a running recompaction has installed its
descriptor. It then writes back every dirty descriptor and waits for their B
responses.

When the flush completes, every write line accepted before it is in DRAM with
its descriptor, except parked writes and the requests waiting behind them.
These stay in the block and complete after the flush. A write-back to a row
that waits for the neighbour-refresh port holds the flush until the request is
accepted. To leave a complete image in DRAM, software first frees chunks until
OCCUPANCY.PARKED reads zero (section 6.4).

6.3 Deallocate
--------------

A deallocate returns the chunks of a range of segments to the free stack
without host writes. Software programs DEALLOC_FIRST and DEALLOC_COUNT, writes
CTRL with DEALLOC set, and waits until STATUS.DEALLOC_BUSY is clear, or for the
DEALLOC_DONE interrupt. While DEALLOC_BUSY is set, the host port accepts no AR
or AW. Every segment from DEALLOC_FIRST to DEALLOC_FIRST + DEALLOC_COUNT - 1
that lies below CAPACITY gets an all-zero descriptor, so its lines read as zero,
and its chunks return to the stack. A segment whose descriptor is bad also gets
an all-zero descriptor, but its chunks are not returned because its pointers
cannot be trusted. A count of zero completes at once. When DEALLOC_BUSY clears,
every returned chunk is on the free stack and counted in FREE_CHUNKS, including
the chunks of segments whose descriptors had to be read from DRAM. Writes
accepted before the deallocate can take returned chunks while it runs, and
those chunks are then held by their segments instead. Parked writes are
retried when the deallocate ends. A write to the range accepted before the
deallocate leaves its line either written or zero, and a read of the range
accepted before it returns the line's earlier data or zero. In both cases the
order is free. A partial write leaves its line zero, or holds its strobed
bytes merged into the line's earlier data or into zero, and which one is free.

A deallocate meets background work on a segment as a host request does. When
a recompaction holds the segment, the segment's operation waits until the
recompaction has installed its descriptor, and then empties the segment and
returns the chunks that it still holds. When a prefetch is fetching the
segment's descriptor, the operation waits for that fill, which is promoted to
demand. A scrub rewrite holds a burst and not its segment, so the operation
does not wait for it. A rewrite that has taken the burst then writes the
burst's corrected old contents into a chunk that may already be free, and a
segment that takes the chunk later waits for that write before it accesses
the burst (section 3.3). A rewrite that reaches the descriptor pipeline after
the operation finds no chunk and writes nothing. A chunk that returns to the
stack because its segment became all zero meets a rewrite that holds one of
its bursts in the same way. A recompaction waits for such a rewrite before it
reads its segment (section 6.5), so no rewrite holds a chunk that a
recompaction returns.

6.4 Free-stack exhaustion
-------------------------

When the last free chunk is taken, STATUS.STACK_EMPTY is set, a STACK_EMPTY
record is logged and the STACK_EMPTY interrupt is raised. An init that writes
no pointer, because its chunk range holds none other than 0, leaves the stack
empty with the same status, record and interrupt. A growing write that needs a
chunk is then parked, and OCCUPANCY.PARKED counts it. Its B waits. A later read
of its line returns the parked write's data without waiting for the retry,
within the bound of section 3.4, and a later write to its line waits behind it.
A read that follows such a write waits for that write. Reads, writes that need
no chunk and zero writes go on. A parked write is retried every time a chunk
returns to the stack after it ran empty (a segment becoming all zero, a
recompaction freeing chunks, or a deallocate), after its segment has been
recompacted, and when an init completes (section 6.1). When the recompaction of
its segment made no room, because it found no holes or moved no line and left
the tail where it was, the write is also retried after the next update that
frees granules of that segment, such as a zero write or a shrinking rewrite of
another of its lines. After a recompaction it is placed ahead of the requests
that reached its segment during the recompaction (section 4.4). When fewer
chunks return than writes are retried, which writes take them is free, and the
others park again. A write that parks in the cycle in which a chunk returns is
retried as well.

Parked writes can hold every write slot (three quarters of TRACKERS), after
which the host port accepts no write at all. Software then frees chunks with a
deallocate of segments that are no longer in use, which needs no host slot.

6.5 Scrub
---------

While CTRL.SCRUB_EN is set and init has completed, the scrubber walks the
segments from 0 to CAPACITY - 1 and starts over after the last. For each
segment it reads the descriptor as stored in DRAM and then every burst below
its tail, at most one read every SCRUB_INTERVAL cycles, as background traffic.
A correctable data burst is rewritten corrected through the descriptor pipeline,
which reads it again under ownership of the burst. A correctable descriptor is
corrected through the descriptor cache, which marks its entry dirty so that the
next write-back stores it corrected. An uncorrectable burst is logged and left
as it is. Scrub never changes the data of a line, and it pauses during init,
flush and deallocate.

Because scrub reads the descriptor as stored in DRAM, a pass covers each
segment as it was at the last write-back of its descriptor. A burst placed
since then is scrubbed by the first pass after the descriptor has been written
back, by an eviction or a flush.
A correctable burst is rewritten in the chunk that the segment's current
descriptor gives for it, and not at all when the segment no longer holds a
chunk there, because it became zero, was deallocated or was recompacted since
the descriptor was stored.

A recompaction waits for a rewrite that holds a burst of its segment. It
reads no burst of the segment until the rewrite has written its burst, so the
rewrite never writes old contents over a repacked burst. A rewrite that
reaches the descriptor pipeline while a recompaction holds its segment waits
there until the recompaction has installed its descriptor. It then rewrites
the burst that the new descriptor gives for it, which it reads again under
ownership, or nothing when the segment no longer holds that chunk.

A correctable descriptor is corrected in the cached entry, which is the
newest version, and the entry is marked dirty. A segment that is not cached
is filled from DRAM as for a miss, corrected by the fill and marked dirty.
When the scrub read meets a write-back of the same descriptor, which version
the read sees is free. Either way the next write-back stores the cached
version with fresh check bits.

6.6 Commands that meet
----------------------

Init, flush and deallocate are started by CTRL writes and can meet each other.
The outcome of each case is given in the following table. A command that the
table gives as ignored is refused.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - FLUSH written while FLUSH_BUSY is set
     - Ignored. The running flush completes once and raises one FLUSH_DONE.
   * - DEALLOC written while DEALLOC_BUSY is set
     - Ignored. The running deallocate keeps the range it latched when it
       started.
   * - DEALLOC_FIRST or DEALLOC_COUNT written while DEALLOC_BUSY is set
     - Used by the next deallocate. The running one is unchanged.
   * - FLUSH and DEALLOC in one write, or one started while the other is busy
     - Both run, and each completes with its own interrupt. A descriptor that
       the deallocate changes after the flush has passed it stays dirty when
       FLUSH_BUSY clears, so whether the all-zero descriptors of the range are
       in DRAM at that point is free.
   * - INIT written while INIT_BUSY, FLUSH_BUSY or DEALLOC_BUSY is set, or
       in the cycle after a command started
     - Ignored. No init starts, INIT_DONE and FREE_CHUNKS are unchanged, no
       INIT_DONE interrupt is raised and the running command completes
       normally.
   * - FLUSH or DEALLOC written while INIT_BUSY is set
     - Ignored. No FLUSH_DONE or DEALLOC_DONE interrupt is raised. Init
       invalidates every cached descriptor and empties every segment anyway.
   * - INIT together with FLUSH or DEALLOC in one write, no command busy
     - Init starts alone. FLUSH and DEALLOC are ignored as above.
   * - INIT written while IDLE is clear and no command is busy
     - Init starts. With the write's handshake in cycle n, host lines formed
       from cycle n + 2 on are answered SLVERR, and lines formed before are
       requests in flight. Requests in flight other than parked writes and
       the requests behind them complete with their normal responses before
       init changes anything. Parked writes are retried when init completes
       and written into the initialized segments (section 6.1).

A refused command sets IRQ_STATUS.CMD_REFUSED (bit 8), which raises the
interrupt while IRQ_ENABLE.CMD_REFUSED is set. The bit is set by each ignored
INIT, FLUSH or DEALLOC of the table, also when another command of the same
write starts. A write that refuses two commands sets it once. A command that
starts never sets it, and neither does a CTRL write whose WSTRB[0] is clear,
because such a write starts no command. The bit stays set until software
writes 1 to IRQ_STATUS.CMD_REFUSED, or until reset. A refusal in the cycle of
that write leaves the bit set (section 5.4).

A refused command changes nothing else. The write is answered OKAY, and its
ENABLE, SCRUB_EN and RECOMP_EN bits are stored as in any CTRL write. No
command starts, the running commands keep their range and complete with
their own interrupts, STATUS, FREE_CHUNKS and the other IRQ_STATUS bits are
unchanged and no error log record is written. CMD_REFUSED does not tell which
command was refused. Software that needs to know reads STATUS before it
writes CTRL, and tells a started command from a refused one by its busy bit
or its done interrupt.

7 Row-Hammer Tracking
=====================

The row-hammer tracker counts every downstream command, read or write, demand
or background, as one activation of its row (subchannel, rank, bank and row of
the DRAM address map). Each of the 128 banks has a space-saving table of 64
rows with counts and a spill counter, and a row not in the table is estimated
at the spill value. When a command brings the estimate of its row to
RH_THRESHOLD, the command is issued and a neighbour-refresh request for the row
is raised. Later commands to that row are held until the request has been
accepted on the port, while commands to other rows pass them. The guarantee
that verification checks is that, within one counting window, at most
RH_THRESHOLD commands reach a row after the window starts or after a request
for that row has been accepted, before the next request for that row is
raised. The estimate of a row never exceeds RH_THRESHOLD.

All tables and spill counters are cleared at the start of every counting
window. A clear that falls due waits until the commands being counted have
been counted, and no downstream command is issued from that cycle until the
tables are cleared. Every command is therefore counted in one window, those
issued before the clear in the old one and the rest in the new one. A window lasts RH_CLEAR_INTERVAL cycles, limited by hardware to
RH_THRESHOLD x 65 x TRC cycles. A programmed value of zero or above the limit
gives a window of exactly the limit, and the reset values give 6,922,240 cycles.
Requests raised before a clear stay queued, and their rows stay held until
they are accepted.

A write that changes RH_THRESHOLD ends the running window within a few cycles,
and the next window counts against the new value and its limit. A new
RH_CLEAR_INTERVAL applies to the running window 2 cycles after the register
write's handshake, and a new TRC 4 cycles after it. The window then ends in
that cycle if it has already lasted longer.

The request port uses the valid/ready handshake. ``o_nrr_valid`` stays high
with the subchannel, rank, bank and row unchanged until ``i_nrr_ready`` is
high. Requests leave in the order in which they were raised, and a row never
has two requests pending. The tables count one command per cycle and raise at
most one request per cycle, so requests are raised in the issue order of
their commands. The port may be back-pressured for any time. Only the
commands to rows with a pending request wait, until the queues below are
full. RH_THRESHOLD must not be zero.

The request queue holds 8 requests. Each command in the two counting stages
may raise a request, so no downstream command is issued while the queued
requests and the commands being counted reach 8 together. Every downstream
command then waits until the port accepts a request. Commands held for their
row wait in a queue of 4. When it is full, a unit whose next command goes to
a held row stops at that command, so its later commands to other rows wait
too, while the other units go on.

8 Errors
========

Every error case, with what the host sees, the log records (section 5.5, source
in parentheses) and the interrupt raised, is listed in the following table.

=======================================================  ===============================================  ===================================  ============
Case                                                     Host response                                    Records                              Interrupt
=======================================================  ===============================================  ===================================  ============
Read of a line with an uncorrectable granule             SLVERR on its beats                              UNCORRECTABLE (0, 1)                 UNCORR
Read of a line with a poisoned granule or a marked line  SLVERR on its beats                              POISON_READ (1)                      none
Corrected burst                                          correct data, OKAY                               CORRECTED (0)                        CORRECTED
Partial write to a line with an uncorrectable granule    SLVERR, nothing written                          UNCORRECTABLE (0, 1)                 UNCORR
Partial write to a poisoned line                         SLVERR, nothing written                          POISON_READ (1)                      none
Partial write whose old-line read gets a bus error       SLVERR, nothing written                          DS_RESP (0, 1)                       none
Full-line write to an uncorrectable or poisoned line     OKAY, the line is replaced                       none of its own                      none
Write beside an uncorrectable neighbour                  OKAY, the neighbour is written poisoned          UNCORRECTABLE (0)                    UNCORR
Write whose read of the burst gets a bus error           OKAY, the other live lines are written poisoned  DS_RESP (0)                          none
Write whose downstream B is an error                     SLVERR, the line's content is not specified      DS_RESP (0, 1)                       none
Read whose downstream R is an error                      SLVERR                                           DS_RESP (0, 1)                       none
Uncorrectable descriptor                                 SLVERR for every line of the segment             UNCORRECTABLE (0), BAD_DESC (2, 1)   UNCORR
Correctable descriptor                                   none, the descriptor is corrected                CORRECTED (0)                        CORRECTED
Line at or above CAPACITY                                DECERR, no access                                DECODE (1)                           none
Prefetch probe below segment 0 or at or above CAPACITY   none, the probe is dropped with no access        none                                 none
Request before init or while ENABLE is clear             SLVERR, no access                                NOT_INIT (1)                         none
Free stack empty                                         growing writes wait (section 6.4)                STACK_EMPTY (3)                      STACK_EMPTY
Device count reaches CORR_LIMIT                          none, erasure mode follows                       DEV_FAILED (0)                       DEV_FAILED
Scrub finds an uncorrectable burst                       none                                             UNCORRECTABLE (0), SCRUB_UNCORR (4)  UNCORR
Error log full                                           none                                             the new record is dropped            LOG_OVERFLOW
Command refused (section 6.6)                            OKAY on the register write, no command starts    none                                 CMD_REFUSED
=======================================================  ===============================================  ===================================  ============

A line that lies at or above CAPACITY and arrives before init or while ENABLE
is clear gets SLVERR with a NOT_INIT record. The NOT_INIT check comes first,
and the DECODE check applies only once init has completed and ENABLE is set.

A bad descriptor stays bad until the segment is deallocated or the block is
initialised again. Lines written poisoned by the burst writer are marked in
their descriptor, and they read as SLVERR until the host writes them again with
a full-line write.

A partial write whose old-line read gets a bus error leaves its line as it
was. The DS_RESP record of source 1 gives the line and the burst that was
read.

A prefetch fill that no demand request has merged into is reported by source
0 like any read burst, as UNCORRECTABLE with the UNCORR interrupt, or as
DS_RESP for a bus error. When any codeword of the fill is uncorrectable or
poisoned, or the response is a bus error, the descriptor is dropped. It is not
cached, the segment is not marked bad and no BAD_DESC record is logged. The
next request to the segment misses and fills the descriptor as demand. A
prefetch fill that a demand request has merged into is a demand fill and
follows the row of the uncorrectable descriptor.

9 Reset
=======

The block has one clock domain and one reset, ``i_rst_n``, which is
synchronous and active low. A reset takes effect at the first rising edge at
which ``i_rst_n`` is sampled low, and one such edge is enough. From that edge
until the first edge at which ``i_rst_n`` is sampled high, no port offers a
transfer, and every valid output of the block and ``o_irq`` are low. The ready
outputs o_host_awready, o_host_arready, o_lite_awready, o_lite_wready,
o_lite_arready, o_mem_bready and o_mem_rready are gated by ``i_rst_n`` itself,
not by a register. They fall in the cycle in which ``i_rst_n`` falls, and they
can be high in the last cycle of a reset, once ``i_rst_n`` is high, so a
transfer offered in that cycle is taken at the edge that ends the reset and is
carried out.

A reset abandons everything in flight. Every slot, every cached descriptor
(dirty or not), the on-chip free-stack pointers, the error log, the statistics,
the device counters, FAILED, the row-hammer tables and every register return to
their reset values, and INIT_DONE is clear. DRAM is not touched, so a burst
whose write was in flight holds either its old or its new contents. The block
sends no response for a host transaction that it accepted before the reset,
and a downstream response to a command issued before the reset must not reach
it afterwards. The host and the DDR5 controller must therefore be reset
together with the block.

The data in the block does not survive a reset, because the descriptors and
free chunks held on chip are lost. Software must flush before a reset when it
wants a consistent image of the descriptors and data in DRAM, and it must run
init after the reset, which empties every segment.

The first cycle after reset is the cycle that follows the first rising edge at
which ``i_rst_n`` is sampled high. From that cycle on every port may accept
transfers. A register read returns the reset value, a host request is
answered SLVERR because init has not run, no downstream command is issued until
init starts, and the refresh port stays idle.

10 Build Options
================

DESC_ENTRIES and TRACKERS scale the cache and the tracker pool. Each optional
unit can be left out, and what the block then does is listed in the following
table. The registers of a unit that is left out stay in the map with their
normal access, but have no effect.

==============  ========================================================================================================================================
Parameter at 0  Effect
==============  ========================================================================================================================================
PREFETCH_EN     No descriptor prefetch. STAT_PF_ISSUED and STAT_PF_USEFUL stay zero.
ROWHAMMER_EN    o_nrr_valid is tied low and no command is held. STAT_RH_REQUESTS stays zero, and RH_THRESHOLD, RH_CLEAR_INTERVAL and TRC have no effect.
SCRUB_EN        No scrub reads and no SCRUB_UNCORR records. CTRL.SCRUB_EN and SCRUB_INTERVAL have no effect.
==============  ========================================================================================================================================
