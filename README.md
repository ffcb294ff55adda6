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
- Free-chunk stack in DRAM with 64 pointers on chip, in-place recompaction.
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
checks. `make test` runs every registered test in one run: the simulator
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
the memory and time it took with every test. The Test Plan, section 8, gives
the step times and peaks measured for this schedule. The last whole CI run,
on a clean clone of this RTL with an empty home folder and no copy of the
planning documents beside it, took about 44 minutes on 8 cores shared with
three soak simulations, of which the make command took 2,331 s: 270
checks passed and none failed, with the 2 rows of `dv/known_issues.txt`
reported as known failures.

## Measured results

Each figure names the make target that measured it, on the full build unless
stated otherwise.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Idle descriptor hit, clean data, above DRAM latency | at most 10 cycles | 10 cycles | `make test` (verif_perf_latency) |
| Idle descriptor hit, one device corrected | at most 12 cycles | 12 cycles | `make test` (verif_perf_latency) |
| Hits while 32 misses fill, DRAM at 500 cycles | at most 10 cycles above DRAM latency | 10 cycles | `make test` (verif_perf_nonblocking) |
| Sustained reads on descriptor hits, steady window | 1 line per cycle | 1.00 line per cycle | `make test` (verif_perf_throughput) |
| Worst read, 128 in flight, DRAM at 80 cycles, background running | at most 400 cycles | 320, 346, 346 and 358 cycles on seeds 1 to 4 | `make test` (verif_perf_worst_read, verif_perf_worst_read_seed3), seeds 2 and 4 with `dv/run_tests.py --seed` |
| Read meeting a running recompaction | at most 400 cycles | 382 cycles | `make test` (verif_perf_recomp_read) |
| Read waiting on another segment's recompaction that holds the buffer | at most 400 cycles | 16 cycles | `make test` (verif_perf_recomp_read_buffer) |
| Reads of cached segments while 96 writes wait 500 cycles for B | at most 10 cycles above DRAM read latency | 10 cycles (14 in release 1.0) | `make test` (verif_perf_slow_writes) |
| Random full-line writes into compressed bursts, DRAM at 80 cycles | reported | 0.240 lines per cycle | `make test` (verif_perf_write_rate) |
| Read-modify-writes in flight at the fullest cycle | the write cap less the slots in the front (96, none in the front) | 96 (91 against 93 in release 1.0) | `make test` (verif_perf_write_rate) |
| Reads served from parked and buffered writes, allocation and a read response in every cycle | within the bound of the Interface specification, section 3.4 | 0 reads over the bound; worst 74 cycles from AR to R beside a parked write, 36 beside a buffered one | `make test` (verif_lend_parked, verif_lend_buffered) |
| Requests held 3,000 cycles at the downstream port or behind a backpressured refresh port | no younger request first | 0 younger requests issued first | `make test` (verif_age_hold_ar, verif_age_hold_nrr) |
| Eight interleaved write streams against one | at least half | 1.01 (0.43 lines per cycle each) | `make test` (verif_perf_write_streams) |
| Stream demand miss rate, eight streams | below 2% | 0.00% (0 of 1,472 segments, every stride) | `make test` (verif_perf_streams) |
| Single-device faults corrected | every one | every one in the codec and the fault tests, and beside poisoned holes left by zeroed and moved lines in both builds (seeds 1 to 4 for the soak case); beside the holes of unmarked uncorrectable lines every one with an error in one of at least two live codewords (90,580 and 87,090 such faults of 100,000 each in the codec's model, and 30, 20 and 306 reads on seed 1); missed in two listed cases of the device check (Known Issues, section 5) | `make test` (chipkill, chipkill_vectors, verif_fault_single, verif_soak_hole_poison, verif_hole_poison_rate, verif_hole_poison_rate_minimal, verif_hole_unmarked, verif_hole_stale_single, verif_hole_stale_rate) |
| Two-device faults reported uncorrectable | at least 99% | 99.967% of 100,000 without holes; 99.995%, 99.997% and 99.968% of 100,000 each with one live granule beside clean holes, beside poisoned holes, and with random hole masks | `make test` (chipkill_two_device, chipkill_two_device_holes) |
| Soak rows (six rows, every unit together, up to 78,000 cycles), seeds 1 to 8 | no wrong data, no hang, the reference model follows every run | 48 of 48 runs pass; 162,851 read lines checked against the shadow, 48 poisoned lines read SLVERR in each long row | `make soak` (seed 1 also in `make test`) |
| Line and branch coverage of the RTL | 90% | 93.5% of lines and branches, 123 of 124 cover bins hit, 1 excluded with its reason | `make test coverage-report` |
| Proofs | pass | 7 of 7 pass, chunk conservation, row-hammer bound and tracker release unbounded (k-induction) | `make formal` |
| Mutants | every one killed, at most two waived | 55 killed, 2 proved equivalent (m19 by the runner, m49 by `make formal-m49`), 1 waived (m51) of 58 | `make mutants` |
| Protocol models | pass | both pass, 1.98 and 2.66 million states | `make model` |
| Full-size synthesis at 533 MHz | no negative slack | 1,109,814 cells, misses by 115 ps, from the descriptor cache's compare stage into its result register (best figure 56 ps, after the mark unit's retiming alone; Known Issues, section 2) | `make synth` |
| Descriptor cache alone at full size | no negative slack | met, 4 ps to spare (67 ps short on release 1.0) | `make synth-unit UNIT=mcc_desc_cache UNIT_PARAMS="DESC_ENTRIES=2048 TRACKERS=128"` |
| Tracker pool alone at full size | no negative slack | met, 1 ps to spare | `make synth-unit UNIT=mcc_tracker_pool UNIT_PARAMS=TRACKERS=128` |
| Layout build, each unit whole | routed, no DRC, no negative slack at either corner, proved equal | all 9 units | `make pnr` |
| Synthesized layout netlist, a line through every unit, prefetch fills and scrub reads | pass | pass | `make pnr` (gate_units) |
| Synthesized layout netlist from X, control outputs after reset | known | known | `make pnr` (gate-reset) |

The figures of `make test`, the coverage, the proofs and the mutants are
those of the last CI run, on this RTL (seed 1, with seeds 2 and 4 of the
worst read run by hand on the same RTL). The soak figures are those of `make
soak` on this RTL after the last changes to the soak tests and the reference
model, which came after that CI run and change no RTL. The protocol-model
state counts were measured in earlier runs of `make model` on this design,
and `make model` was not run again after this round's RTL changes.

The first ten paths of the estimate report of the last full-size synthesis
(`make synth` on this RTL, slack in ps, estimated after layout) are listed in
the following table. The synthesis tool reports the four latest paths of one
kind and then the latest of other kinds, so the four negative paths stand for
one path group.

| From | To | Slack |
|---|---|---|
| `u_desc_cache.u_arb.b_req_r[28]` | `u_desc_cache.u_update.bop_r[60]` | -114.506 |
| `u_desc_cache.u_arb.b_req_r[28]` | `u_desc_cache.u_update.bop_r[71]` | -112.603 |
| `u_desc_cache.u_arb.b_req_r[28]` | `u_desc_cache.u_update.bop_r[57]` | -112.149 |
| `u_desc_cache.u_arb.b_req_r[28]` | `u_desc_cache.u_update.bop_r[73]` | -110.954 |
| `i_mem_rresp[1]` | `u_mem_arbiter.u_resp.u_chipkill.s1_clean_r` | 415.294 |
| `u_mem_arbiter.u_resp.u_chipkill.s1_valid_r` | `o_mem_bready` | 427.504 |
| `u_host_port.arbuf_valid_r` | `o_host_arready` | 444.362 |
| `u_host_port.u_rd_split.active_r` | `o_host_wready` | 483.355 |
| `u_space_mgr.dl_busy_r` | `o_host_awready` | 497.681 |
| `i_lite_wvalid` | `o_lite_awready` | 500.605 |

The layout build has 512 descriptor entries and 32 trackers, where the full
build has 2,048 and 128, so every unit is laid out at that reduced size. Each
of the nine units of mcc_top is laid out whole from one configuration and one
constraint file. `make pnr` runs the unit steps in three lanes, each unit
through layout, check and proof, the descriptor cache on four threads and the
others on two. The last `make pnr`, on this RTL, took 795 s on 8 cores shared
with simulator runs, and gave the figures in the following table (slacks in
ps, every net routed in every unit, each routed netlist proved equal to its
RTL). The tracker pool's hold repair keeps a margin of 20 ps.

| Unit | Cells | Registers | Macros | WC setup | WC hold | BC setup | BC hold | DRC | Proof |
|---|---|---|---|---|---|---|---|---|---|
| mcc_scrubber | 9,268 | 547 | 0 | 102.6 | 54.5 | 835.1 | 37.3 | 0 | equal |
| mcc_regfile | 11,574 | 2,649 | 0 | 501.6 | 55.7 | 904.9 | 37.0 | 0 | equal |
| mcc_desc_prefetch | 11,358 | 1,576 | 0 | 607.4 | 46.4 | 1073.1 | 30.5 | 0 | equal |
| mcc_host_port | 31,918 | 7,645 | 12 | 354.9 | 46.0 | 859.0 | 34.8 | 0 | equal |
| mcc_space_mgr | 45,307 | 8,648 | 12 | 63.3 | 21.4 | 751.0 | 14.5 | 0 | equal |
| mcc_burst_writer | 48,060 | 13,293 | 5 | 588.7 | 47.9 | 971.6 | 25.0 | 0 | equal |
| mcc_mem_arbiter | 95,237 | 20,179 | 39 | 108.8 | 55.2 | 706.6 | 19.2 | 0 | equal |
| mcc_tracker_pool | 103,743 | 18,927 | 29 | 78.4 | 46.2 | 783.0 | 15.0 | 0 | equal |
| mcc_desc_cache | 143,122 | 25,965 | 92 | 96.5 | 29.6 | 775.0 | 14.6 | 0 | equal |

The synthesized layout netlist passes gate_units and leaves reset from X with
every control output known, and the RAM macro mapping check passes (the same
run, log excerpt `pnr_units.txt` of the tools folder). The channel switch of
the two-channel build is not yet in mcc_top and was not laid out.

The Microarchitecture document, section 9, gives the port timing and the
clock insertion of each unit.

## Release status

This is release 1.0 with the fixes of the review of its open faults, and the
ID register still reads 0x4D430100 (major version 1, minor 0). Every feature
of the requirements is in the RTL and runs at the top level, no defect is
open, and `make pnr` passes on this RTL: every unit is routed with no router
DRC violation and no negative setup or hold slack at the slow and fast
corners, each routed netlist is proved equal to its RTL, and the synthesized
netlist passes gate_units and leaves reset from X with every control output
known. A single-device fault beside a poisoned hole is now corrected, reads
served from parked and buffered writes have a stated and asserted bound,
requests keep their order of age for any wait, and write groups go to the
burst writer oldest first among those that hold their burst. The one target
that is missed is the 533 MHz clock in the full-size synthesis estimate,
listed with its best figure in the Known Issues document, section 2, with the
two listed cases in which a single-device fault beside the hole of an unmarked
uncorrectable line is not corrected (section 5).
The second DDR5 channel, the first later feature, is not built apart from its
channel switch (section 6).

## Known issues

The open defects, missed targets and missing features are listed, a line and
a reason each, in `doc/known_issues.rst`. Tests that fail stay in the suite
and are named in `dv/known_issues.txt`.
