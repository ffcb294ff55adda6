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
  counts, failed-device erasure mode and poison for uncorrectable neighbours.
- Free-chunk stack in DRAM with 64 pointers on chip, in-place recompaction.
- Per-bank space-saving row-hammer tables for 128 banks with a
  neighbour-refresh request port.
- Downstream AXI4 master with demand and background classes and patrol scrub.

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
longest first. The Test Plan, section 8, gives the step times measured for
this schedule. The last whole CI run took 25 minutes on 8 cores.

## Measured results

Each figure names the make target that measured it, on the full build unless
stated otherwise.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Idle descriptor hit, clean data, above DRAM latency | at most 10 cycles | 10 cycles | `make test` (verif_perf_latency) |
| Idle descriptor hit, one device corrected | at most 12 cycles | 12 cycles | `make test` (verif_perf_latency) |
| Hits while 32 misses fill, DRAM at 500 cycles | at most 10 cycles above DRAM latency | 10 cycles | `make test` (verif_perf_nonblocking) |
| Sustained reads on descriptor hits, steady window | 1 line per cycle | 1.00 line per cycle | `make test` (verif_perf_throughput) |
| Worst read, 128 in flight, DRAM at 80 cycles, background running | at most 400 cycles | 359, 360, 372 and 349 cycles on seeds 1 to 4 | `make test` (verif_perf_worst_read) |
| Read meeting a running recompaction | at most 400 cycles | 376 cycles | `make test` (verif_perf_recomp_read) |
| Read waiting on another segment's recompaction that holds the buffer | at most 400 cycles | 95 cycles | `make test` (verif_perf_recomp_read_buffer) |
| Reads of cached segments while 96 writes wait 500 cycles for B | at most 10 cycles above DRAM read latency | 237 cycles, missed | `make test` (verif_perf_slow_writes) |
| Random full-line writes into compressed bursts, DRAM at 80 cycles | reported | 0.240 lines per cycle | `make test` (verif_perf_write_rate) |
| Read-modify-writes in flight at the fullest cycle | the write cap less the slots in the front (92) | 90, missed | `make test` (verif_perf_write_rate) |
| Eight interleaved write streams against one | at least half | 1.00 (0.43 lines per cycle each) | `make test` (verif_perf_write_streams) |
| Stream demand miss rate, eight streams | below 2% | 0.00% (0 of 1,472 segments, every stride) | `make test` (verif_perf_streams) |
| Single-device faults corrected | every one | every one | `make test` (chipkill, verif_fault_single) |
| Two-device faults reported uncorrectable | at least 99% | 99.96% of 100,000 | `make test` (chipkill_two_device) |
| Line and branch coverage of the RTL | 90% | 92.5% of lines and branches, 123 of 124 cover bins hit, 1 excluded with its reason | `make test coverage-report` |
| Proofs | pass | 7 of 7 pass, chunk conservation and row-hammer bound unbounded (k-induction) | `make formal` |
| Mutants | every one killed, at most two waived | 43 killed, 1 proved equivalent, 1 waived (m49) of 45 | `make mutants` |
| Protocol models | pass | both pass, 1.98 and 2.66 million states | `make model` |
| Full-size synthesis at 533 MHz | no negative slack | 1,016,434 cells, misses by 213 ps (best 170 ps) | `make synth` |
| Descriptor cache alone at full size | no negative slack | misses by 181 ps (134 ps before the fill answered a read) | `make synth-unit UNIT=mcc_desc_cache` |
| Layout build, each unit whole | routed, no DRC, no negative slack, proved equal | 9 units on the RTL at the start of this release, 8 clean, the descriptor cache 212.8 ps short at the slow corner | `make pnr` (unit steps) |
| Synthesized layout netlist, a line through every unit, prefetch fills and scrub reads | pass | pass | `make gate-test` (gate_units) |
| Synthesized layout netlist from X, control outputs after reset | known | known | `make gate-reset` |

The ten latest paths of the last full-size synthesis (`make synth`, slack
in ps, estimated after layout) are listed in the following table.

| From | To | Slack |
|---|---|---|
| `g_prefetch.u_desc_prefetch.d_seg_r[0]` | `g_prefetch.u_desc_prefetch.stream_r[182]` | -213.194 |
| `g_prefetch.u_desc_prefetch.d_seg_r[0]` | `g_prefetch.u_desc_prefetch.stream_r[181]` | -180.227 |
| `g_prefetch.u_desc_prefetch.d_seg_r[0]` | `g_prefetch.u_desc_prefetch.stream_r[180]` | -160.476 |
| `g_prefetch.u_desc_prefetch.d_seg_r[0]` | `g_prefetch.u_desc_prefetch.stream_r[643]` | -134.233 |
| `u_mem_arbiter.u_w.entry_r[196]` | `o_mem_wuser[61]` | -14.156 |
| `u_mem_arbiter.u_w.entry_r[393]` | `o_mem_wuser[109]` | -3.044 |
| `u_mem_arbiter.u_w.entry_r[4]` | `o_mem_wuser[13]` | 3.394 |
| `u_mem_arbiter.u_w.entry_r[204]` | `o_mem_wuser[55]` | 3.519 |
| `i_host_awid[5]` | `u_host_port.u_border.next_r[480]` | 100.827 |
| `i_host_awid[5]` | `u_host_port.u_border.next_r[481]` | 101.299 |

The layout build has 512 descriptor entries and 32 trackers, where the full
build has 2,048 and 128, so every unit is laid out at that reduced size. Each
of the nine units of mcc_top is laid out whole, one at a time, from one
configuration and one constraint file. The last run of the unit steps of
`make pnr`, on the RTL at the start of this release, gave the figures in the
following table (slacks in ps, every net routed in every unit).

| Unit | Cells | Registers | Macros | WC setup | WC hold | BC setup | BC hold | DRC | Proof |
|---|---|---|---|---|---|---|---|---|---|
| mcc_regfile | 11,592 | 2,647 | 0 | 511.6 | 60.4 | 856.3 | 33.8 | 0 | equal |
| mcc_host_port | 35,747 | 8,864 | 12 | 354.3 | 45.5 | 824.3 | 30.4 | 0 | equal |
| mcc_tracker_pool | 84,717 | 16,945 | 13 | 232.4 | 52.1 | 863.6 | 15.2 | 0 | equal |
| mcc_desc_cache | 139,676 | 23,889 | 92 | -212.8 | 45.6 | 553.6 | 19.5 | 0 | equal |
| mcc_desc_prefetch | 12,854 | 1,349 | 0 | 134.5 | 55.6 | 832.7 | 34.4 | 0 | equal |
| mcc_burst_writer | 37,417 | 10,079 | 0 | 547.7 | 43.3 | 848.2 | 31.7 | 0 | equal |
| mcc_space_mgr | 36,841 | 7,002 | 12 | 74.6 | 23.6 | 679.2 | 15.8 | 0 | equal |
| mcc_mem_arbiter | 75,647 | 14,390 | 39 | 19.0 | 57.2 | 574.4 | 17.2 | 0 | equal |
| mcc_scrubber | 1,561 | 282 | 0 | 378.1 | 58.7 | 961.2 | 35.4 | 0 | equal |

The Microarchitecture document, section 9, gives the port timing and the
clock insertion of each unit.

## Release status

This is not release 1.0. The following conditions of a release fail:

- `make pnr` was last run on the RTL at the start of this release, when the
  descriptor cache missed the clock at the slow corner by 212.8 ps. The
  merged RTL has not been laid out.
- The full-size synthesis estimate misses 533 MHz by 213 ps.

The targets that are missed are listed with their figures in the Known
Issues document, which lists no open defect.

## Known issues

The open defects, missed targets and missing features are listed, a line and
a reason each, in `doc/known_issues.rst`. Tests that fail stay in the suite
and are named in `dv/known_issues.txt`.
