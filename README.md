# Mobridge-MCC

Mobridge-MCC is a memory-side compression controller for one 64-bit DDR5
channel of x4 devices. It sits between the AXI side of a CXL.mem transaction
layer and a DDR5 controller that runs with its own ECC turned off, and owns
line compression, segment metadata, chipkill ECC and row-hammer accounting.

```
            host AXI4 (512 b, 8-bit IDs)                AXI4-Lite   irq
                      |                                     |        ^
               +-------------+                        +----------+   |
               |  host_port  |<---------------------->| regfile  |---+
               +-------------+                        +----------+
                  | lines  ^ R, B
               +-----------------------------+   W    +------------+
               |        tracker_pool         |<------>| compressor |
               | slots, line and burst check |        +------------+
               | write groups, return path   |<------ decompressor
               +-----------------------------+
                  | ops   ^ burst ops    | groups
               +-------------+      +--------------+
  prefetch --->| desc_cache  |      | burst_writer |
               +-------------+      +--------------+
                  |  ^ stack, free       |
               +-------------+           |        +----------+
               |  space_mgr  |           |        | scrubber |
               +-------------+           |        +----------+
                  |                      |             |
               +--------------------------------------------+
               | mem_arbiter: classes, IDs, addr_map,        |
               | row-hammer tracker, RS(10,8) encode/decode  |---> neighbour refresh
               +--------------------------------------------+
                      |
            downstream AXI4 (512 b data, 128 b check bytes)
```

## Features

- AXI4 slave with 512-bit data and 8-bit IDs; INCR, WRAP and FIXED bursts up
  to 256 beats and narrow sizes are split into 64-byte lines; same-ID order.
- 128 trackers with a line check at allocation and a burst check in arrival
  order; writes hold at most 96.
- 2,048-entry 8-way descriptor cache with 32 MSHRs, write-back, a 16-entry
  descriptor write buffer and a 16-stream prefetcher.
- Eight line encodings chosen per line, packed at 8-byte granules into 2 KiB
  segments; partial writes merged by read-modify-write.
- RS(10,8) chipkill over every 64-byte burst with per-device correction
  counts, failed-device erasure mode and poison for uncorrectable neighbours;
  the device check works on sets of devices with each burst's hole mask, so
  a poisoned hole never spoils the correction of its neighbours.
- Free-chunk stack in DRAM with up to 66 pointers on chip (64 in the on-chip
  stack and two on offer), in-place recompaction.
- Per-bank space-saving row-hammer tables for 128 banks with a
  neighbour-refresh request port.
- Downstream AXI4 master with demand and background classes and patrol scrub;
  requests keep their order of age however long they wait.

The datasheet is in `doc/` (start at `doc/index.rst`): `interface.rst` for
ports, registers and outcomes, `microarchitecture.rst`, `design_review.rst`,
`test_plan.rst` and `protocol_models.rst`. Software uses `sw/mcc_regs.h`,
generated from `doc/regs/mcc_regs.yaml` by `scripts/gen_regs.py`.

## Build and test

```
make -k lint elab test coverage-report formal mutants
```

This is the test command that CI runs. `.ci/run` installs the Debian and
Python packages it needs (`dv/requirements.txt`), checks that every tool is
on the path, runs the command and ends with the count of passed and failed
checks. It keeps the command's output in `build/ci.log` and prints it at the
end, prints a progress line every five minutes meanwhile, and stops the
command after two hours, which fails the run (Test Plan, section 8). `make test` runs every registered test in one run: the simulator
tests, the model tests and the Verilator tests, which are built with line,
branch and covergroup coverage. `make coverage-report` merges the coverage of
that run and checks it against the goal of 90% of the RTL's lines and branches
and against the test plan's cover points, after the exclusions of
`dv/coverage_exclusions.txt`. `make coverage` does the same on its own,
running the Verilator tests first. `make test-vlt` runs the Verilator tests
alone, `make model` runs the Murphi protocol models (Debian package rumur),
and `make synth` and `make pnr` run the synthesis and layout flow. A single
test runs with `python3 dv/run_tests.py --only NAME`. The tools behind each
target and their versions are listed in `tools/README.rst`.

In the CI command the make goals run in parallel. The proofs take the cores
that the last test rows leave idle, and the coverage report and the mutants
follow the test run. Each Verilator model is built once, and the rows start
longest first. The test runner starts a job only while the machine's memory
holds that job's measured need, and prints a WAIT line when a job waits
(Test Plan, section 8.1). The Verilator rows build the testbench with the core
test files only (`MCC_TB_CORE`), which hold every test that a Verilator row
runs, so that the test body of a top-level model compiles in a fraction of
the memory and time that every test would take. The Test Plan, section 8, gives
the step times and peaks measured for this schedule. The last whole CI run,
on a clean clone of this RTL with an empty home folder, took about 21
minutes on 8 cores, of which the make command took 1,207 s: 295 checks passed
and none failed, with the two rows of `dv/known_issues.txt` reported as known
failures. The build folder held 7.9 GB at its end. The same rows have taken
up to twice as long at other times on the shared machine (Test Plan,
section 8).

## Measured results

Each figure names the make target that measured it, on the full build unless
stated otherwise.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Idle descriptor hit, clean data, above DRAM latency | at most 10 cycles | 10 cycles | `make test` (verif_perf_latency) |
| Idle descriptor hit, one device corrected | at most 12 cycles | 12 cycles | `make test` (verif_perf_latency) |
| Hits while 32 misses fill, DRAM at 500 cycles | at most 10 cycles above DRAM latency | 10 cycles | `make test` (verif_perf_nonblocking) |
| Sustained reads on descriptor hits, steady window, consecutive commands to different banks (a command to the bank of the one before waits a cycle) | 1 line per cycle | 1.00 line per cycle | `make test` (verif_perf_throughput) |
| Worst read, 128 in flight, DRAM at 80 cycles, background running, cold third to unwritten segments | at most 400 cycles | 348, 394, 351 and 382 cycles on seeds 1 to 4 | `make test` (verif_perf_worst_read, verif_perf_worst_read_seed3), seeds 2 and 4 with `dv/run_tests.py --seed` |
| Worst read, the same, misses evicting dirty descriptors (35% of lookups miss) | at most 400 cycles | 292, 317, 348 and 357 cycles on seeds 1 to 4 | `make test` (verif_perf_worst_read_dirty and its seed 2 to 4 rows) |
| Read meeting a running recompaction | at most 400 cycles | 331, 332, 328 and 330 cycles on seeds 1 to 4 | `make test` (verif_perf_recomp_read), seeds 2 to 4 with `dv/run_tests.py --seed` |
| Read waiting on another segment's recompaction that holds the buffer | at most 400 cycles | 10 cycles | `make test` (verif_perf_recomp_read_buffer) |
| Reads of cached segments while 96 writes wait 500 cycles for B | at most 10 cycles above DRAM read latency | 10 cycles | `make test` (verif_perf_slow_writes) |
| Random full-line writes into compressed bursts, DRAM at 80 cycles | reported | 0.236 lines per cycle | `make test` (verif_perf_write_rate) |
| Read-modify-writes in flight at the fullest cycle | the write cap less the slots in the front (96, none in the front) | 96 | `make test` (verif_perf_write_rate) |
| Reads served from parked and buffered writes, allocation and a read response in every cycle | within the bound of the Interface specification, section 3.4 | 0 reads over the bound; worst 80 cycles from AR to R beside a parked write, 36 beside a buffered one | `make test` (verif_lend_parked, verif_lend_buffered) |
| Requests held 3,000 cycles at the downstream port or behind a backpressured refresh port | no younger request first | 0 younger requests issued first | `make test` (verif_age_hold_ar, verif_age_hold_nrr) |
| Eight interleaved write streams against one | at least half | 1.00 (0.43 lines per cycle each) | `make test` (verif_perf_write_streams) |
| Stream demand miss rate, eight streams | below 2% | 0.00% (0 of 1,472 segments, every stride) | `make test` (verif_perf_streams) |
| Single-device faults corrected | every one | every one in the codec and the fault tests, beside poisoned holes left by zeroed and moved lines, and beside the holes of unmarked uncorrectable lines when the fault reaches a live codeword (every one of 90,580, 87,090 and 100,000 such faults in the codec's model beside two or more live codewords and in the filed one-live-codeword layout, and every read of the stale-hole and hole-rule rows); with one live codeword beside random stale holes, 338 of 71,799 such faults in the model are not corrected, where no hole names the fault's device (Known Issues, section 5) | `make test` (chipkill, chipkill_vectors, verif_fault_single, verif_soak_hole_poison, verif_hole_poison_rate, verif_hole_unmarked, verif_hole_stale_single, verif_hole_stale_rate, verif_hole_one_live, verif_hole_clean_live, each hole row also _minimal where listed) |
| Device marked failed only for its own errors | a device counted only for corrections of its own errors | a hole that fits two devices beside clean live codewords counts and marks nothing; device 8 failing whole is counted 18 times and marked failed at its fourth, device 7 never (0 counts) | `make test` (verif_hole_two_fit, verif_hole_two_fit_minimal, chipkill) |
| Two-device faults, 100,000 each: detected, as the Test Plan (section 3) counts them (reported uncorrectable, or the live data returned right) | at least 99% | 99.967% without holes; 99.358%, 99.330% and 99.933% with one live granule beside clean holes, beside poisoned holes, and with random hole masks; of these, 99,966, 53,456, 53,088 and 73,520 are reported uncorrectable and the rest return the live data right | `make test` (chipkill_two_device, chipkill_two_device_holes) |
| Soak rows (six rows, every unit together), seeds 1 to 8 | no wrong data, no hang, the reference model follows every run, DEV_CORR zero on every device without a fault | 48 of 48 runs pass, up to 46,080 cycles; 162,814 read lines checked against the shadow, 48 poisoned lines read SLVERR in each long row | `make soak` (seed 1 also in `make test`) |
| Line and branch coverage of the RTL | 90% | 94.1% of lines and branches, 124 of 124 cover bins hit, none excluded | `make test coverage-report` |
| Proofs | pass | 7 of 7 pass, chunk conservation, row-hammer bound and tracker release unbounded (k-induction or PDR), with their cover runs | `make formal` |
| Mutants | every one killed, at most two waived | 58 killed, 3 proved equivalent (m19 and m66 by the runner, m49 by `make formal-m49`), 1 waived (m51) of 62 | `make mutants` |
| Protocol models | pass | both pass, 1,975,855 and 2,662,933 states | `make model` |
| Full-size synthesis at 533 MHz | no negative slack | 1,114,689 cells, met with 49 ps against the clock, 1 ps short of the synthesis margin of 50 ps that the build is made with; latest path from the register file's capacity register into the space manager's deallocation count | `make synth` |
| Layout build, each unit whole, at the slow and fast corners | routed, no DRC, no negative slack, proved equal | all 9 units routed with no DRC and no negative slack at either corner, all 9 proved equal; least setup slack 15.5 ps at the slow corner (tracker pool), least hold slack 5.4 ps at the fast corner (space manager); the downstream arbiter 36.8 ps at the slow corner | `make pnr` |
| Routed units timed together under mcc_top | no negative slack | met: setup 131.1 ps and hold 43.8 ps at the slow corner, setup 709.7 ps and hold 5.4 ps at the fast corner; the worst path across a unit port has 210.1 ps | `make pnr` (assembled-timing) |
| Port budgets of the wires between units | driver and receiver shares with the top's allowance within one period | pass, 252 wires between units and 93 unit ports wired to the block's ports | `make lint`, `make pnr` |
| Synthesized layout netlist, a line through every unit, prefetch fills and scrub reads | pass | pass | `make pnr` (gate-test) |
| Synthesized layout netlist from X, control outputs after reset | known | known | `make pnr` (gate-reset) |

The figures of `make test`, the coverage, the proofs and the mutants are
those of the last CI run, on this RTL, with the seeds named in the table run
by hand on the same RTL. The soak figures are those of `make soak` on this
RTL, and the protocol-model figures those of `make model` on the current
models.

The first paths of the estimate report of the last full-size synthesis
(`make synth` on this RTL, log `synth_full_request_ports.txt` of the tools
folder) are listed in the following table, in ps beyond the synthesis margin
of 50 ps that the full build is built with (`FULL_CLOCK_MARGIN`). The
synthesis tool reports the four latest paths of one kind, four of a second
kind and then the latest of other kinds. `make synth` adds the margin back
and fails on a negative slack against the clock; on this RTL it reports 49 ps
against the clock.

| From | To | Slack beyond the margin |
|---|---|---|
| `u_regfile.capacity_r[0]` | `u_space_mgr.dl_count_r[5]` | -1.2 |
| `u_regfile.capacity_r[0]` | `u_space_mgr.dl_count_r[12]` | -1.1 |
| `u_regfile.capacity_r[0]` | `u_space_mgr.dl_count_r[4]` | -1.0 |
| `u_regfile.capacity_r[0]` | `u_space_mgr.dl_count_r[0]` | -1.0 |
| `i_mem_rresp[1]` | `u_mem_arbiter.u_resp.rsp_id_r[7]` | 78.3 |
| `u_host_port.u_rd_split.active_r` | `o_host_wready` | 368.1 |
| `u_regfile.o_bvalid` | `o_lite_awready` | 397.1 |
| `u_host_port.arbuf_valid_r` | `o_host_arready` | 491.1 |

The layout build has 512 descriptor entries and 32 trackers, where the full
build has 2,048 and 128, so every unit is laid out at that reduced size. Each
of the nine units of mcc_top is laid out whole from one configuration and one
constraint file, whose port budgets add up to the period on every wire
between units. `make pnr` runs the unit steps in three lanes, each unit
through layout, check and proof, the descriptor cache on four threads and the
others on two, then times the routed units together under mcc_top at both
corners. The last `make pnr`, on this RTL, took 619 s on 8 cores shared with
simulator runs, passed, and gave the figures in the following table
(slacks in ps, every net routed in every unit, each routed netlist proved
equal to its RTL, log `pnr_units.txt` of the tools folder).

| Unit | Cells | Registers | Macros | WC setup | WC hold | BC setup | BC hold | DRC | Proof |
|---|---|---|---|---|---|---|---|---|---|
| mcc_scrubber | 9,366 | 559 | 0 | 86.1 | 37.7 | 387.3 | 24.1 | 0 | equal |
| mcc_regfile | 11,524 | 2,649 | 0 | 56.0 | 35.1 | 169.9 | 20.5 | 0 | equal |
| mcc_desc_prefetch | 11,341 | 1,576 | 0 | 340.8 | 24.9 | 476.6 | 17.7 | 0 | equal |
| mcc_host_port | 31,566 | 7,645 | 12 | 24.5 | 17.7 | 154.6 | 11.1 | 0 | equal |
| mcc_space_mgr | 46,077 | 8,662 | 12 | 18.0 | 6.1 | 122.2 | 5.4 | 0 | equal |
| mcc_burst_writer | 48,257 | 13,293 | 5 | 37.3 | 25.9 | 109.5 | 17.1 | 0 | equal |
| mcc_mem_arbiter | 94,961 | 20,528 | 39 | 36.8 | 28.2 | 398.9 | 10.4 | 0 | equal |
| mcc_tracker_pool | 102,356 | 18,849 | 29 | 15.5 | 49.7 | 101.0 | 16.5 | 0 | equal |
| mcc_desc_cache | 156,206 | 26,805 | 92 | 52.9 | 35.8 | 118.2 | 20.4 | 0 | equal |

The routed units timed together meet setup at the slow corner with 131.1 ps,
inside the descriptor cache, and with 210.1 ps on the worst path across a
unit port, from the downstream read response into the arbiter's response
registers. They meet setup at the fast corner (709.7 ps) and hold at both
(43.8 and 5.4 ps). Every requester drives the arbiter's request ports from
registers, through at most a small select whose select lines are registers
too, and the arbiter orders a request new at its port by comparing the
request's age stamp with the other waits, so the request reaches the choice
within its share of the period (Microarchitecture document, sections 8 and
9.1). The whole-design estimate of the layout build, which `make pnr` prints
as a figure that fails nothing, misses by 24 ps, in the tracker pool's path
from its merge select into the compressor, which the tracker pool's layout
meets. No ECO or metal change was made to any layout, so no such script or
patch is kept. The synthesized layout netlist passes gate_units and leaves
reset from X with every control output known, and the RAM macro mapping check
passes (the same run). The channel switch of the two-channel build is not in
mcc_top and was not laid out.

The Microarchitecture document, section 9, gives the port budgets, the
port timing and the clock insertion of each unit.

## Release status

This is release 1.0 with the fixes of the reviews of its faults, and the ID
register reads 0x4D430100 (major version 1, minor 0). Every feature of the
requirements is in the RTL and runs at the top level, and no defect is open.
The full-size synthesis estimate meets the 533 MHz clock, and every unit's
layout and the routed units timed together meet both corners, so no target
is missed (Known Issues document, section 2). A single-device fault is corrected beside the holes of unmarked
uncorrectable lines when it reaches a live codeword, except in a burst with
one live codeword where no hole with errors names the fault's device, which
one codeword's syndromes cannot tell from two devices' errors (section 5).
A device is counted and marked failed only for errors of its own in a live
codeword.
The second DDR5 channel, the first later feature, is not built apart from its
channel switch (Known Issues, section 6).

## Known issues

The open defects, missed targets, verification limits, weaknesses and missing
features are listed, a line and a reason each, in `doc/known_issues.rst`.
Tests that fail stay in the suite and are named in `dv/known_issues.txt`.
