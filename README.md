# Duitama-MSC

Duitama-MSC is a memory-side cache and coherent home agent for a pooled-memory appliance, written in Verilog-2005. Host ports send coherent requests that are hashed by line address to one of several slices. Each slice is the point of coherence for its lines, holds the cache tags, the data and a directory of the hosts that may hold each line, and sends snoops back to the hosts. Misses and dirty victims go to memory through AXI4 master ports. Configuration, the error log and the counters sit on APB.

```text
   host ports                    slices                          memory ports
 +-------------+  requests  +--------------------------+
 |  host port  |----------->|      request router      |
 |  ingress    |            +------------+-------------+
 |  queues     |  responses |  slice     v             |  reads   +-------------+
 |             |  snoop     |  trackers <-> tag pipe   |--------->| AXI4 master |---> AXI4
 |  egress     |  data      |  line buffer  directory  |<---------|  ID pools   |
 |  queues     |<-----------|  snoop engine data array |  fills   +-------------+
 |  snoop queue|            |  miss, victim, writes    |
 +-------------+            +--------------------------+
                             registers (APB), maintenance
```

## Features

- 2 to 64 hosts, 1 to 16 slices and 1 to 16 memory ports, set by one configuration include.
- Four independently credited channels per host port (request, snoop, response and 256-bit data), with a snoop queue that never waits behind requests.
- Per-line ordering in the slice trackers, with same-line chains, an ownership handoff by snoop, and dirty snoop data always written back into the cache.
- Directory entries of 1 to 8 pointers with an overflow probe and broadcast mode, or a full bit vector where the pointers cover every host. Directory evictions back-invalidate their hosts.
- Set-associative tags with SRRIP replacement, SECDED on tag and directory entries and on every 64-bit data word, and poison for uncorrectable dirty data.
- 512-bit AXI4 memory ports with out-of-order returns, one write per line outstanding, and SLVERR, DECERR and write errors turned into poison.
- APB registers with the parameters, host enable, error log, 48-bit counters and interrupts.
- A maintenance engine with range flush and invalidate, directory scrub on command and by interval, and host removal with a port fence. Each slice walks its sets in parallel through a share of its pipeline while requests keep flowing, and line actions take their place in the line's order on their own trackers.

The large build has 16 hosts, 8 slices of 4 MiB and 8 memory ports. The small build has 4 hosts, 2 slices of 1 MiB and 2 memory ports.

## Building and testing

```sh
make lint elab test formal
```

A single test runs with `make test-one TEST=name`, where the name is the one that `make test` prints. `make lint` runs Verilator and slang on every shipped build, `make elab` has synthesis read the large and small builds and refuse latches, loops and undriven or multiply driven nets, and `make test` runs the unit and top-level tests. `make synth` times the large build and `make pnr` lays out the small build with its arrays cut to 64 KiB per slice, unit by unit (see Layout below). `make model` model-checks the coherence protocol. `make formal` proves the credit counters, queues, AXI ID pools and directory update at small sizes, and the trackers to a bounded depth (see the formal section of `doc/test_plan.rst`). `make mutants` measures the testbench against planted faults, drawn once and kept in `dv/mutants/mutants.tsv`. `make soak` runs the random tests on many seeds and longer runs outside CI (`SOAK_SEEDS`, `SOAK_SCALE` and `SOAK_BUILDS` set its size).

The checker lint of a build with a top-level harness reads the log of that harness's verilation, so `make lint` also verilates the harnesses and `make test` then only compiles them. Where ccache is installed, every model compiles through it, with its cache in `build/ccache`. `make coverage` reports line and branch coverage of the RTL and the cover points of the bound checkers from the data that the small build's top-level runs in `make test` leave, with the `slice/wide` unit test added for the directory's pointer and broadcast modes. It fails below 90% of lines or of branches and on a missed cover point (see Coverage in the test plan).

The tool flow, the tools' versions and the step each runs are described in [tools/README.rst](tools/README.rst).

## Layout

The layout build (`DMSC_BUILD_PNR`) is the small build with 64 KiB of cache per slice, laid out on ASAP7 at 360 MHz with its arrays on the platform's SRAM macros. Synthesized whole, it has 644,576 cells, 128,707 registers and 500 macros, far more than the 40,000 cells up to which a block is laid out whole. We therefore lay it out unit by unit. Each unit is synthesized with the layout build's defines as its own top, then placed and routed from the one set of flow settings and constraints in `syn/`.

These units are laid out by `make pnr`:

| Unit | Contents | Cells after synthesis | Macros |
| --- | --- | --- | --- |
| `dmsc_tag_pipe` | tag pipeline of one slice: issue, tag and directory arrays, check and data stages | 38,744 | 120 |
| `dmsc_host_port` | one host port with its ingress, egress and snoop queues | 23,765 | 0 |
| `dmsc_data_array` | data array of one slice with its write queue | 17,906 | 92 |

The rest of the slice and of the top, and the slice and the top as a whole, have not been laid out. `PNR_UNITS` sets the units, and `make pnr-NAME` lays out one.

Every port is timed against the clock with separate minimum and maximum delays. The reset is left out of the input delays until placement, because until placement's repair builds its buffer tree it is one unbuffered net to every register. Its delays are added before clock tree synthesis (`syn/reset_timing.tcl`). Hold repair runs a second time after clock tree synthesis with a larger share of buffers (`syn/hold_repair.tcl`), because the data array's write data inputs reach the write queue's macros directly and the flow's own repair ran out of buffers on them.

After the flow, `syn/layout_check.py` reads its reports and fails on a missing report or section, a line it cannot read, a router DRC violation, an unrouted net, or a negative setup or hold slack at either corner. The routed netlist must then be proved equal to the RTL. Last, `make pnr` synthesizes the whole layout build and starts its netlist from unknown values with idle inputs, and every control output must be known for 2,048 cycles after reset (`make gate-reset`).

| Unit | Placed cells | Cell / macro area (um2) | Setup WNS, slow / fast (ps) | Hold WNS, slow / fast (ps) | Routed nets | Flow time (s) |
| --- | --- | --- | --- | --- | --- | --- |
| `dmsc_tag_pipe` | 57,400 | 6,693 / 10,534 | 579.1 / 1,249.9 | 41.9 / 10.4 | 55,500 | 199 |
| `dmsc_host_port` | 34,022 | 4,161 / 0 | 1,192.7 / 1,433.4 | 42.1 / 21.0 | 33,487 | 75 |
| `dmsc_data_array` | 56,733 | 5,249 / 30,118 | 236.2 / 1,175.0 | 36.2 / 24.6 | 54,138 | 275 |

The total negative slack is 0 at both corners on every unit, the router reports no DRC violation and every net is routed. Placed cells include tap cells and the repair's buffers. On the data array most of them are hold buffers on the write data inputs, whose minimum input delay of 50 ps is well below the clock tree's latency of about 160 ps at the write queue's macros. Each routed netlist was proved equal to its RTL, and the layout build's netlist left reset with every control output known. The whole run took about 22 minutes with three threads.

Synthesis of the whole layout build, which `make pnr` runs for the reset check, reported a worst slack of -260 ps before any repair at the slow corner, from the data array's read bank register into the line buffer (up to 44 levels) and from the tracker into the send unit. The data array now registers its corrected line before the line buffer sees it, and `make pnr` has not been run since. These paths leave the laid-out units, so the slice as a whole would not yet meet 360 MHz (see the timing line of the known issues).

On the RTL before the final merges, the tracker of one slice (`make pnr-dmsc_tracker`, 74,225 cells after synthesis, no macros) was also laid out from the same settings. It routed 87,435 nets with no DRC violation and met setup (390.3 ps slow, 1,035.5 ps fast) and hold (77.5 ps slow, 34.9 ps fast) in 275 s of flow. The proof that its routed netlist equals the RTL ended without an answer after about 7 minutes, so the tracker is not among the units of `make pnr`. The memory request unit was not reached in that run.

One top-level test on the synthesized netlist has not been run.

## Measured results

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Read hit latency, unloaded, first data beat | 16 cycles or fewer | 12 cycles on the small, wide and full-map builds | `make test-one TEST=small/hit_latency`, `wide/hit_latency` and `fullmap/hit_latency` |
| Sustained bandwidth, large build, uniform random reads, 90% hits | 70% of host-port bandwidth | 70.0% with silent drops (seed 1), 41.1% with a CleanEvict on every drop. The margin is small (see the known issues) | `make test` (`large/bandwidth`) |
| Sequential reads, large build, 32768 consecutive cached lines, every host taking the next line | none given; the test requires 70% of host-port bandwidth | 78.7% of host-port bandwidth (seed 1) | `make test-one TEST=large/sequential_read` |
| Broadcast snoops with no line shared past the pointer count | 0 | 0 on the large, 64-host one-pointer and sixteen-slice builds, owner-to-reader migrations included | `make test` (`zero_broadcast`) |
| All hosts request ownership of one line | each done within hosts x 40 cycles | met on every build: worst 83 of 160 cycles on the small build, 419 of 640 on the large build, 1719 of 2560 with 64 hosts. With two hosts when the first request misses, 78 of 80 cycles on the small, wide, full-map and one-slice builds (`make test-one TEST=small/ownership_contention`, `wide/ownership_contention`, `fullmap/ownership_contention`, `oneslice/ownership_contention`), and 80 of 80 on the large build before the CompAck hand-off, which was not measured there since | `make test` (`ownership_contention`) |
| Worst setup slack, large build, ASAP7 slow corner, 360 MHz | 0 ps or more | -64.9 ps before buffering repair (missed), 71 failing endpoints, listed by path group in the design notes (Timing) | `make synth` |
| Routed layout build at 360 MHz, DRC, setup and hold at both corners | clean | met on the three units laid out (tag pipeline, host port, data array): no DRC violation, every net routed, worst setup slack 236 ps and worst hold slack 10 ps over both corners. The slice and the top as a whole are not laid out | `make pnr` |
| Line and branch coverage of the RTL, checkers left out, and the checkers' cover points | 90% of each, every cover point hit | 98.7% of lines (2669 of 2703) and 96.9% of branches (1113 of 1149) over the lines that Verilator counts, from the small build's top-level runs and the `slice/wide` unit model, three exclusions with reasons. 53 of 55 cover points hit, and WriteBack and CleanEvict meeting a broadcast entry waived as not yet reached | `make coverage` |
| Planted faults killed | 30, at most 2 waived | 36 of the 36 rows in CI killed (38 rows drawn, m02 and m09 waived). m48 replaced m03, whose line is gone, and was run alone (`dv/mutants/run.sh ids m48`) | `make mutants-ci` |

Figures without a seed come from `make test`, which runs every test on seed 1.

## Known issues

Open issues, failing tests, missed targets and features not yet built are listed in [dv/known_issues.txt](dv/known_issues.txt), one line each with its reason.
