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
- Per-line ordering in the slice trackers, with same-line chains, an ownership handoff by snoop, and dirty snoop data written back into the cache (or around it to memory for a class with an empty way mask).
- Directory entries of 1 to 8 pointers with an overflow probe and broadcast mode, or a full bit vector where the pointers cover every host. Directory evictions back-invalidate their hosts.
- Set-associative tags with SRRIP replacement, SECDED on tag and directory entries and on every 64-bit data word, and poison for uncorrectable dirty data.
- 512-bit AXI4 memory ports with out-of-order returns, one write per line outstanding, and SLVERR, DECERR and write errors turned into poison.
- Host classes (1 to 16) for way partitioning and memory bandwidth regulation. Each class has a cache way mask that limits where its misses allocate and which lines its misses age, and a token-bucket limit (rate in lines per 1,024 cycles and a burst) on the memory lines its requests create. A throttled class holds back only new requests at its host ports, so it takes no tracker or buffer while it waits and never delays snoops, responses or data. At reset values every class may use every way and none is regulated.
- APB registers with the parameters, host enable, host classes, way masks and bandwidth limits, error log, 48-bit counters (per-class charged lines among them) and interrupts.
- A stride prefetcher. A detector at each host port learns its host's strided read streams within regions of 4 KiB to 2 MiB and asks for up to four lines ahead per access, up to a set distance. The prefetches reach the slices on a lane of their own and enter a slice only in a cycle that demand leaves idle, within a budget of request trackers per slice. A prefetch installs the line clean, at the lowest replacement priority, in its class's ways, and tells no host. A read that arrives while the prefetch's fill is on its way takes the fill over, and an operation that would wait on a prefetch pass kills it instead. Prefetching is enabled per host and is off at reset, and nine counters report what became of the prefetches.
- A maintenance engine with range flush and invalidate, directory scrub on command and by interval, and host removal with a port fence. Each slice walks its sets in parallel through a share of its pipeline while requests keep flowing, and line actions take their place in the line's order on their own trackers.

The large build has 16 hosts, 8 slices of 4 MiB and 8 memory ports. The small build has 4 hosts, 2 slices of 1 MiB and 2 memory ports.

## Building and testing

```sh
make ci coverage-report mutants-ci
```

`make ci` runs everything that `make lint elab test formal` runs, and builds the coverage unit model, from one list of jobs, so that the cores stay busy until the end. `make coverage-report` then reads what those runs left, and `make mutants-ci` runs the planted faults. `.ci/run` runs these three. A single test runs with `make test-one TEST=name`, where the name is the one that `make test` prints. `make lint` runs Verilator and slang on every shipped build, `make elab` has synthesis read the large and small builds and refuse latches, loops and undriven or multiply driven nets, and `make test` runs the unit and top-level tests. `make synth` times the large build and `make pnr` lays out the small build with its arrays cut to 64 KiB per slice, unit by unit (see Layout below). `make model` model-checks the coherence protocol. `make formal` proves the credit counters, queues, AXI ID pools, directory update and bandwidth regulator counts at small sizes, and the trackers to a bounded depth (see the formal section of `doc/test_plan.rst`). `make mutants` measures the testbench against planted faults, drawn once and kept in `dv/mutants/mutants.tsv`. `make mutants-prove` runs the equivalence proofs of the rows whose fault cannot reach an output. `make soak` runs the random tests on many seeds and longer runs outside CI (`SOAK_SEEDS`, `SOAK_SCALE` and `SOAK_BUILDS` set its size).

The checker lint of a build with a top-level harness reads the log of that harness's verilation, so `make lint` also verilates the harnesses and `make test` then only compiles them. Where ccache is installed, every model compiles through it, with its cache in `build/ccache`. `make coverage` reports line and branch coverage of the RTL and the cover points of the bound checkers from the data that the small build's top-level runs in `make test` leave, with the `slice/wide` unit test added for the directory's pointer and broadcast modes and the `regulator` unit test for a count at the debt floor. It fails below 90% of lines or of branches and on a missed cover point (see Coverage in the test plan).

The tool flow, the tools' versions and the step each runs are described in [tools/README.rst](tools/README.rst).

## Layout

The layout build (`DMSC_BUILD_PNR`) is the small build with 64 KiB of cache per slice, laid out on ASAP7 at 360 MHz with its arrays on the platform's SRAM macros. Synthesized whole (see the gate-level figures below), it is far larger than the 40,000 cells up to which a block is laid out whole. We therefore lay it out unit by unit. Each unit is synthesized with the layout build's defines as its own top, then placed and routed from the one set of flow settings and constraints in `syn/`.

A unit is a module of the slice or the top. The top uses its crossbars with different counts and widths, so each crossbar instance is a unit of its own, named after the instance without its `u_` prefix. Where an instance passes parameters that differ from its module's defaults, the unit is synthesized with those values (`PNR_PARAMS_` in the Makefile). Together the units hold every module below the slice and the top. The slice and the top themselves are wiring, apart from the slice's feed select over the trackers (a decoder and a priority encoder), so they are not laid out on their own. The units of one slice add up to more than 200,000 cells after synthesis, so the slice as a whole is past the size that the flow takes even with fewer trackers, and it has not been laid out.

`make pnr` lays out these units, and `make pnr-NAME` lays out one:

| Unit | Contents | Cells after synthesis | Macros |
| --- | --- | --- | --- |
| `dmsc_tag_pipe` | tag pipeline of one slice: issue, tag and directory arrays, check and data stages | 42,814 | 140 |
| `dmsc_host_port` | one of the four host ports, with its ingress, egress and snoop queues | 27,685 | 0 |
| `dmsc_data_array` | data array of one slice with its write queue, with the layout build's four tracker groups | 18,940 | 92 |
| `dmsc_tracker` | trackers of one slice, at 32 trackers (see below) | 36,782 | 0 |
| `dmsc_mem_req` | memory request unit of one slice: victim buffer, write and failed-write tables, read issue | 65,693 | 14 |
| `dmsc_snoop_engine` | snoop engine of one slice | 12,870 | 0 |
| `dmsc_maint_walker` | maintenance walker of one slice | 6,824 | 0 |
| `dmsc_send` | send unit of one slice | 11,813 | 0 |
| `dmsc_line_buffer` | line buffer of one slice | 12,093 | 22 |
| `dmsc_request_router` | request router from the host ports to the slices | 1,741 | 0 |
| `ack_xbar` | CompAck crossbar, hosts to slices (`dmsc_routed_xbar`, 14 bits) | 188 | 0 |
| `snprsp_xbar` | snoop response crossbar, hosts to slices (`dmsc_routed_xbar`, 17 bits) | 211 | 0 |
| `wdat_xbar` | write data crossbar, hosts to slices (`dmsc_routed_xbar`, 308 bits) | 2,557 | 0 |
| `snoop_xbar` | snoop crossbar, slices to hosts (`dmsc_channel_xbar`, 55 bits) | 297 | 0 |
| `comp_xbar` | completion crossbar, slices to hosts (`dmsc_routed_xbar`, 22 bits) | 177 | 0 |
| `line_xbar` | line data crossbar, slices to hosts (`dmsc_routed_xbar`, 542 bits) | 5,568 | 0 |
| `dmsc_mem_xbar_read` | read crossbar between the slices and the memory ports | 8,289 | 0 |
| `dmsc_mem_xbar_write` | write crossbar between the slices and the memory ports | 9,089 | 0 |
| `dmsc_axi_master` | one of the two AXI memory ports | 26,089 | 2 |
| `dmsc_regs` | APB registers with the error log, event counters and class registers, at the layout build's 8 prefetch trackers | 9,225 | 0 |
| `dmsc_maint` | maintenance engine | 918 | 0 |
| `dmsc_bandwidth_regulator` | bandwidth regulator of the top, at 2 slices and 4 classes | 1,829 | 0 |

The tracker has 76,131 cells after synthesis with the layout build's 64 trackers (`make pnr-dmsc_tracker` before it was reduced). It is laid out and proved with 32 (4 for evictions and 2 for maintenance, as on the full-map build), which only shrinks its counts. The memory request unit and the tag pipeline are past 40,000 cells too, but were laid out whole.

Every port has separate minimum and maximum delays, given against a virtual clock of the same period (`clk_ports`). It stands for the registers of the units around this one, which hang on the same clock tree, so from the floorplan on the layout gives it the latency at which the unit's own tree reaches its registers (see `tools/README.rst`). When the ports were timed against the clock pin, every input reached registers that see the clock up to 400 ps after the ideal edge (about 150 ps on most units), and hold repair had to pad every input bit by that much. On the line buffer the timing-driven clock tree also put its registers about 200 ps behind its macros, so hold repair ran out of buffers there (see below). The reset is left out of the input delays until placement, because until placement's repair builds its buffer tree it is one unbuffered net to every register. Its delays are added before clock tree synthesis (`syn/reset_timing.tcl`). Hold repair runs a second time after clock tree synthesis with a larger share of buffers (`syn/hold_repair.tcl`), because the data array's write data inputs reach the write queue's macros directly and the flow's own repair ran out of buffers on them.

The write data and line crossbars and the send unit have more pins (1,878, 3,278 and 3,280) than the edge of a die at the common utilization of 30% holds, so their dies are sized for their pins, at 18%, 12% and 20% (`PNR_FLOW_` in the Makefile). The memory request unit has its macros placed by a script of its own (see below). The register block's hold repair aims 20 ps over zero (`HOLD_SLACK_MARGIN`), because with the common target of zero one endpoint ended 0.5 ps under at the fast corner after routing. These are the only flow settings that differ between units.

After the flow, `syn/layout_check.py` reads its reports and fails on a missing report or section, a line it cannot read, a router DRC violation, an unrouted net, or a negative setup or hold slack at either corner. The routed netlist must then be proved equal to the RTL. The proof holds for every power-up state of the netlist, except on the register block and the tracker. There synthesis drops registers that it finds constant, the proof from every power-up state ends without an answer, and the proof starts from the reset held for two cycles instead. Last, `make pnr` synthesizes the whole layout build and starts its netlist from unknown values with idle inputs, and every control output must be known for 2,048 cycles after reset (`make gate-reset`). It then runs one top-level test on that netlist (`make gate-test`, see below).

| Unit | Placed cells | Cell / macro area (um2) | Setup WNS, slow / fast (ps) | Hold WNS, slow / fast (ps) | Routed nets | Router DRC | Flow time (s) | Proof |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `dmsc_tag_pipe` | 76,564 | 8,447 / 9,792 | 430.5 / 986.3 | 43.3 / 12.3 | 75,490 | 0 | 183 | equal, 12 s |
| `dmsc_host_port` | 38,714 | 4,882 / 0 | 772.4 / 1,181.9 | 30.8 / 13.9 | 38,166 | 0 | 61 | equal, 6 s |
| `dmsc_data_array` | 53,208 | 4,891 / 30,118 | 941.9 / 1,549.6 | 53.5 / 12.6 | 49,387 | 0 | 163 | equal, 10 s |
| `dmsc_tracker` | 45,904 | 5,362 / 0 | 1,032.8 / 1,305.1 | 31.3 / 9.5 | 44,291 | 0 | 80 | equal from reset, 8 s |
| `dmsc_mem_req` | 91,428 | 11,102 / 1,430 | 953.2 / 1,249.5 | 39.9 / 15.8 | 87,650 | 0 | 141 | equal, 20 s |
| `dmsc_snoop_engine` | 14,994 | 2,041 / 0 | 1,601.2 / 1,847.9 | 37.2 / 11.0 | 14,027 | 0 | 35 | equal, 3 s |
| `dmsc_maint_walker` | 8,571 | 1,139 / 0 | 1,389.6 / 1,498.7 | 6.0 / 7.3 | 8,417 | 0 | 21 | equal, 3 s |
| `dmsc_request_router` | 2,894 | 322 / 0 | 1,123.4 / 1,375.5 | 27.7 / 15.0 | 3,305 | 0 | 16 | equal, 2 s |
| `ack_xbar` | 370 | 36 / 0 | 1,069.7 / 1,370.9 | 51.3 / 38.0 | 386 | 0 | 11 | equal, 1 s |
| `snprsp_xbar` | 418 | 42 / 0 | 1,046.4 / 1,363.9 | 55.9 / 41.3 | 440 | 0 | 10 | equal, 1 s |
| `wdat_xbar` | 4,997 | 568 / 0 | 1,210.3 / 1,423.3 | 29.5 / 11.4 | 5,817 | 0 | 19 | equal, 1 s |
| `snoop_xbar` | 738 | 64 / 0 | 1,321.0 / 1,487.0 | 57.9 / 56.0 | 786 | 0 | 10 | equal, 1 s |
| `comp_xbar` | 401 | 35 / 0 | 1,171.7 / 1,422.9 | 62.4 / 49.0 | 407 | 0 | 9 | equal, 1 s |
| `line_xbar` | 13,648 | 1,429 / 0 | 1,209.5 / 1,411.2 | 8.2 / 15.0 | 13,680 | 0 | 26 | equal, 2 s |
| `dmsc_mem_xbar_read` | 12,926 | 1,603 / 0 | 1,313.3 / 1,466.5 | 30.2 / 8.2 | 13,389 | 0 | 35 | equal, 3 s |
| `dmsc_mem_xbar_write` | 18,046 | 2,053 / 0 | 1,255.3 / 1,424.7 | 27.5 / 15.8 | 18,600 | 0 | 40 | equal, 4 s |
| `dmsc_axi_master` | 38,745 | 4,718 / 562 | 1,326.2 / 1,445.9 | 35.2 / 18.6 | 37,856 | 0 | 61 | equal, 4 s |
| `dmsc_regs` | 12,537 | 1,542 / 0 | 814.0 / 1,284.2 | 31.3 / 19.2 | 12,946 | 0 | 30 | equal from reset, 3 s |
| `dmsc_maint` | 1,355 | 158 / 0 | 1,234.8 / 1,801.5 | 24.2 / 11.3 | 1,345 | 0 | 14 | equal, 1 s |
| `dmsc_send` | 17,152 | 2,046 / 0 | 868.3 / 1,247.1 | 23.1 / 4.2 | 18,709 | 0 | 40 | equal, 4 s |
| `dmsc_line_buffer` | 28,503 | 2,865 / 3,567 | 904.6 / 1,250.9 | 26.2 / 11.0 | 27,983 | 0 | 58 | equal, 3 s |
| `dmsc_bandwidth_regulator` | 2,429 | 256 / 0 | 542.2 / 1,366.5 | 30.0 / 11.0 | 2,405 | 0 | 12 | equal, 1 s |

The total negative slack is 0 at both corners on every unit laid out, and every net is routed. Placed cells include tap cells and the repair's buffers. On the data array most of them are hold buffers on the write data inputs, which reach the write queue's macros directly. The ports' hold checks take the virtual clock's early latency (140 ps there), while at the slow corner the tree reaches the macros after 265 to 295 ps, and the macros' hold time is 50 ps. The proof time is the equivalence check's wall time.

The rows above come from `make -k -j3 pnr NPROC=2`, run as one command on commit 140dfbd, so three units were laid out at a time on a machine shared with other jobs and the flow times are only a guide. That commit's RTL is this tree's except for the declared width of one constant in the rotate encode, whose value is the same. The run passed in 794 seconds of wall time: all 22 units route every net with no DRC violation, meet setup and hold at both corners and are proved equal to their RTL, and `make gate-reset` and `make gate-test` pass. The worst setup slack is 430.5 ps at the slow corner, in the tag pipeline, and the worst hold slack 4.2 ps, in the send unit at the fast corner.

The regulator was also laid out at the largest size, 16 slices and 16 classes (`PNR_PARAMS_dmsc_bandwidth_regulator="SLICES=16 CLASSES=16"` on the command line), with the regulator of commit e644c07, which is this tree's regulator. It had 8,715 cells after synthesis and 11,582 placed, met the clock with 481.1 ps of setup slack at the slow corner and 1,332.5 ps at the fast one, held 29.6 and 11.2 ps of hold slack, routed all 12,387 nets with no DRC violation and was proved equal to its RTL.

The memory request unit needs a macro placement of its own. Left to the macro placer on commit e08d757, the victim buffer's 14 register-file macros were stacked two deep along the left edge of the die, a few microns from it. About 1,200 pins, most of them the victim data and the memory write data, were then placed on that edge, and global routing ended with congestion in the channel between the edge and the macros, which 2,556 to 3,260 nets had to cross. It failed at the common 30% utilization (GRT-0116) and at 22% (GRT-0232). The RTL changes since the older tree 7d6caaa did not cause this. We reran the flow's floorplan steps by hand on both netlists, up to macro placement. With the ports on the virtual clock and its latency aligned from the floorplan on, the older tree's netlist got the same stack along the left edge. Without that alignment, this tree's netlist got a row along the top edge, as the older tree had got along the bottom one. The macro placer also weighs the timing of its arrangements, and the aligned latency was enough to change its choice.

`syn/macro_row.tcl` now places this unit's macros before the placer runs (`PNR_FLOW_dmsc_mem_req`). They form one row along the bottom of the core, with equal gaps of about 6.4 um between them and the core's ends. Each macro has its pins on its left edge, so each gap takes the pins of one macro. The macros still get the common halo, and the rows in the gaps keep their end taps. The die and utilization are the common ones. With the row, global routing needed 548,410 um of wire against 706,076 um with the placer's stack (commit 3e1df18), and the unit routes with no DRC violation, meets setup and hold at both corners and is proved equal to the RTL (the row above). On the older tree, with the placer's own row, it had 96,605 placed cells, setup 752.6 / 1,317.1 ps and hold 42.4 / 29.0 ps, and `make pnr-dmsc_mem_req NPROC=2` in a checkout of 7d6caaa still gives those figures.

The AXI master left 311 and 296 router faults on M4 beside its register-file macros on the older tree. With the ports on the virtual clock it routes with no fault (the row above).

The line buffer's first layout, with the ports timed against the clock pin, stopped at clock tree synthesis. There hold repair inserted 15,894 buffers, reached its buffer limit and failed (RSZ-0060). Its 3,935 failing endpoints were the registers and macro pins that take inputs directly: the host data skid, the fill and update queues, and the write ports of the two halves. The inputs arrive 50 ps after the ideal edge, while the timing-driven tree reached the macros after 166 ps and the registers after up to 377 ps at the slow corner, so the worst input needed 300 ps of padding. With the ports on the virtual clock the tree has 11 ps of skew (216 to 228 ps), and the layout passes with 5,774 hold buffers. The worst of them sit before the write data pins of the update queue's register-file macros, whose hold time is 50 ps.

`make gate-test` runs one top-level test of the C++ harness (`random_mix` by default, `GATE_TEST`) on the netlist that `make gate-reset` wrote. It takes the layout build rather than the small build, because the two differ only in the size of the arrays, which sit in macros, and the small build would need a second synthesis of the whole design. The simulator builds the harness through its Verilator-compatible front end, from the platform's cell models with their sequential tables and the project's macro models, and every register starts from a random value. Verilator itself did not finish verilating this netlist (see the tool notes in `tools/README.rst`). The netlist has no monitors, so the directory view check is turned off (`+no_directory_view`), and `dv/gate/tb_gate_dpi.sv` stands in for the DPI functions of the monitors and the RAM models so that the harness links. The reference model still checks every read.

The gate-level figures come from the same run on commit 140dfbd. The slice and the top are not laid out, so the synthesis in `make gate-reset` only estimates the wires between units.

| Check | Result |
| --- | --- |
| Synthesis of the whole layout build (`make gate-reset`) | 713,818 cells, no failing endpoint at the slow corner before repair, worst setup slack +61.8 ps |
| Reset of the netlist (`make gate-reset`) | passes, with every control output known for 2,048 cycles after reset |
| `random_mix` on the netlist (`make gate-test`, seed 1, prefetching on) | passes in 15,389 cycles with 5,090 reads checked |

Two checks of the gate-level harness itself were made on the older tree ac4ba69. With one data output bit of its netlist inverted by hand, `random_mix` failed at cycle 195 on a wrong read. An RTL harness of the layout build, built by hand with the small build's Verilator options and the checkers and monitors in, ran `random_mix` on seeds 1 to 3 and eight other tests on seed 1 in exactly the cycle counts and read counts of that netlist, which passed all of them too (see the gate-level-test line of the known issues).

## Measured results

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Read hit latency, unloaded, from the cycle in which the request is valid at the host port to the cycle in which read data beat 0 is valid there | 16 cycles or fewer | 12 cycles on every build | `make test` (`hit_latency`) |
| Sustained bandwidth, large build, uniform random reads, 90% hits | 70% of host-port bandwidth | 70.1% with silent drops (seed 1), and 70.6%, 70.8% and 71.1% on seeds 2 to 4. 41.4% with a CleanEvict on every drop. The margin is small (see the known issues) | `make test` (`large/bandwidth`) |
| Sequential reads, large build, 32768 consecutive cached lines, every host taking the next line | none given; the test requires 70% of host-port bandwidth | 78.4% of host-port bandwidth (seed 1) | `make test` (`large/sequential_read`) |
| Broadcast snoops with no line shared past the pointer count | 0 | 0 on the large, 64-host one-pointer and sixteen-slice builds, owner-to-reader migrations included | `make test` (`zero_broadcast`) |
| All hosts request ownership of one line | each done within hosts x 40 cycles | met on every build: worst 84 of 160 cycles on the small build, 416 of 640 on the large build, 1768 of 2560 with 64 hosts. With two hosts when the first request misses, 78 of 80 cycles on every build | `make test` (`ownership_contention`) |
| Way partitioning keeps a class's working set | a class whose working set fits its ways keeps hitting beside a streaming class | 0% hits with shared masks, 100% with disjoint masks, on the small and 64-host builds | `make test` (`wp_isolation`) |
| An unregulated class beside a throttled one | loses no more than a tenth of its bandwidth | 273.1 lines per 1,024 cycles alone, 271.7 beside (0.5% less), small and 64-host builds | `make test` (`bw_neighbour`) |
| Regulated class over a long window | at most rate x W / 1,024 + burst + lines in flight | 1.053 times rate x W / 1,024 at rate 96 and 1.003 (small) or 1.015 (64 hosts) at rate 300, inside the bound. A held request waited 10,230 cycles, inside the wait bound | `make test` (`bw_accuracy`, `wp3_wait_bound`) |
| Worst setup slack, ASAP7 slow corner, 360 MHz | 0 ps or more | met before repair on commit bde290b, whose RTL is this tree's but for the declared width of one constant in the rotate encode, whose value is the same: one slice +104.8 ps, the whole large build +18.0 ps and the whole layout build +61.8 ps, none with a failing endpoint. The large build's two worst groups (+18.0 and +18.9 ps) have less than the 100 ps of margin that we aim for (see the known issues) | `make synth`, `make synth TOP=dmsc_slice`, `make gate-reset` |
| Routed layout build at 360 MHz, DRC, setup and hold at both corners | clean | met on all 22 units by one `make pnr` on commit 140dfbd (see Layout): no DRC violation, every net routed and each routed netlist proved equal to the RTL, the tracker at 32 trackers. Worst setup slack 430.5 ps (tag pipeline) and worst hold slack 4.2 ps (send unit) over both corners. The slice and the top as a whole are not laid out | `make pnr` |
| Gate-level netlist of the whole layout build | leaves reset with every control output known, and passes a top-level test checked by the reference model | met in the same run: every control output known for 2,048 cycles after reset, and `random_mix` passes on the netlist (figures in Layout) | `make gate-reset`, `make gate-test` |
| Cold sequential stream of 256 lines, one host, ReadShared, 16 outstanding, degree 4, distance 16, 64 KiB regions | 75% of demand reads served with no memory read of their own, and 1.5 times the lines per cycle of prefetching off | met on the large build (91.8%, 1.73 times) and the sixteen-slice build (84.8%, 1.64 times). Missed on the small and 64-host builds (62.1%, 1.39 times) and the full-map build (35.5%, 1.20 times), whose two slices have 8 or 4 prefetch trackers each (see the known issues). The 4 KiB region gave 66.8% and 1.40 times on the large build | `make test` (`prefetch_stream`) |
| Uniform random reads with prefetching on for every host, large build | prefetches issued under 1% of demand reads, 70% of host-port bandwidth | 0.000% of demand reads prefetched, and 70.1% of host-port bandwidth on seed 1. Seeds 2 to 4 not run | `make test` (`large/prefetch_random`) |
| Hit latency, counted as above, and the two-host ownership bound with prefetching on for every host and a stream beside them (see below) | 12 cycles, 80 cycles | 12 cycles and 78 cycles on every build with a detector | `make test` (`prefetch_hit_latency`, `ownership_contention_prefetch`) |
| Regulation with prefetching on for every host | the regulation bounds above | 1.053 times rate x W / 1,024 at rate 96 and 1.003 at rate 300 on the small build, and a held request waited 10,230 cycles, inside the wait bound | `make test` (`bw_accuracy_prefetch`, `wp3_wait_bound_prefetch`) |
| Line and branch coverage of the RTL, checkers left out, and the checkers' cover points | 90% of each, every cover point hit | 98.8% of lines (3572 of 3615) and 97.2% of branches (1502 of 1545) over the lines that Verilator counts, from the small build's top-level runs and the `slice/wide` and `regulator` unit models, three exclusions with reasons. All 79 cover points hit, the slice's prefetch points among them (commit 00dc260) | `make coverage` |
| Planted faults killed | 30, at most 2 waived | 55 of the 55 rows in CI killed on commit 00dc260. Twenty rows (m57 to m76) were drawn from the lines the stride prefetcher added or changed: thirteen are killed by unit tests and run in CI, six are killed by small-build top-level prefetch tests and run in `make mutants` only, and m75 survives (see the known issues). Of the 76 rows drawn, m09 and m54 are waived, m55 is proved equivalent (`make mutants-prove`), m52 and m75 survive, and the others left the table when their lines were gone | `make mutants-ci`, `dv/mutants/run.sh ids` |

The ownership rows and the cold stream row hold for the testbench's unloaded memory, which takes every AXI address and write data beat at once, returns read data from 40 cycles after the read's address handshake and a write response from 40 cycles after it has taken both the write's address and its data. The stream beside the hit and the ownership pair is a stride-1 ReadShared stream of another host (16 outstanding, degree 4, distance 16, 64 KiB regions). Its host sends no request from four cycles before the hit or the pair until it completes, and the hit's line shares no cache or directory set with the stream's nearby lines. Figures without a seed come from `make test`, which runs every test on seed 1. The test figures are from `.ci/run` on a clean clone of commit 00dc260, whose RTL is this tree's, except the bandwidth figures on seeds 2 to 4, which come from the large harness of commit 23a7ab4 with prefetching off. The prefetch figures are from the same run.

## Since release 1.2

This tree mends faults of release 1.2 and adds no feature.

- A slice no longer stops when every way of a directory set is held by active requests. A pass defers a directory eviction only while that leaves an eviction tracker for the heads of the held chains.
- In the first cycle of a reset the host ports accept nothing and return no ingress credit, and the AXI masters drive no address or write data valid.
- Protocol errors that one slice finds in one cycle are each counted in `ERR_COUNT_OTHER`.
- `MAINT_STATUS` shows done, and the write error, in the cycle in which busy falls.
- A read answered with the poison of a removed host's lost data carries zero in every word and is counted in `POISONED_READS`.
- A prefetch is dropped at P3 while the failed-write table has overflowed.
- A host's full-line write ends the poisoning of a line whose memory write failed: a WriteNoSnoop with every byte, a WriteBack, or the dirty data that the line's owner returns to a snoop or to a directory eviction's back-invalidation.
- Every protocol error that a host port finds is counted in `ERR_COUNT_OTHER`, however many arrive in one cycle or in a row. A host record holds the lowest cause of its cycle and the number of errors (syndrome bits 3:0 and 6:4).
- The egress credit checker follows the port fence, and the data array and register block are laid out with the layout build's parameters.
- One slice and the whole large build meet 360 MHz again in synthesis, with a copy of `HOST_ENABLE` in each tag pipeline, a shorter directory victim search and P3 way select, a register at the head of the maintenance walker's queue, and a shorter stride detector update.

| Check | Result | Tree |
| --- | --- | --- |
| `.ci/run` | passed: lint and elaboration clean, 514 tests passed and 0 failed with 9 known issues, 37 proofs, coverage above its goals with all 79 cover points hit, 55 of 55 planted faults in CI killed, in 26.5 minutes and 134.3 processor minutes on eight cores | 00dc260 |
| `make synth` | the whole large build meets 360 MHz with +18.0 ps and one slice with +104.8 ps, no failing endpoint (see Measured results) | bde290b |
| `make pnr` | passed as one command: all 22 units routed, timed and proved equal, and `make gate-reset` and `make gate-test` pass (see Layout) | 140dfbd |

## Release 1.2

Release 1.2 adds the stride prefetcher (register map version 0x00010200): the detector in each host port, the router's prefetch lane, the slice's prefetch request kind with the kill of prefetch passes at P0 and the takeover of an outstanding prefetch by a read, the memory side's prefetch flag and read handover, the registers and counters, the top-level and unit tests, two proofs and twenty planted faults. With every PREFETCH_ENABLE bit clear the release 1.1 figures hold: hit latency 12, two-host ownership 78 of 80 and 70.1% bandwidth on seed 1. The stream target is missed on the builds with two slices, and the whole large build misses 360 MHz (Measured results and the known issues).

| Check | Result | Tree |
| --- | --- | --- |
| `.ci/run` | passed: lint and elaboration clean, 499 tests passed and 0 failed with 9 known issues, 32 proofs, coverage above its goals with all 79 cover points hit, 55 of 55 planted faults in CI killed, in 25.0 minutes and 126.1 processor minutes on eight cores. The two-core time was not measured | ddfc4b4 |
| `make synth` | the whole large build misses by 205.4 ps. One slice meets with +113.4 ps | df432a1 |
| `make pnr` | not run as one command. All 22 units routed, timed and proved equal when laid out two at a time, `make gate-reset` and `make gate-test` pass (see Layout) | bd6f538 and df432a1 |
| `make model` | the eight protocol and pipeline models pass, the two prefetch runs among them | 83e90c4 (its models are those of this tree) |

## Release 1.1

Release 1.1 adds host classes with way partitioning and bandwidth regulation (register map version 0x00010100), registers the host port's fence, splits the tracker, picks its next free request tracker a cycle ahead, reduces the directory match at P2 and places the memory request unit's macros in a row. Its RTL and tests are those of commit 26f7cf2, on which `.ci/run` passed. Its RTL differs from 23a7ab4, where synthesis and most layout ran, only in the directory checker's reset hold, and its tests in the slice test's check of idle tracker holds. Later commits change documents only.

| Check | Result | Tree |
| --- | --- | --- |
| `.ci/run` | passed: lint and elab clean, 383 tests passed and 0 failed, 27 proofs, coverage above its goals with all 65 cover points hit, 42 of 42 planted faults killed, in 23.0 minutes and 116.1 processor minutes on eight cores. The two-core time was not measured | 26f7cf2 |
| `make synth` | the whole large build meets 360 MHz (+156.1 ps). `make synth TOP=dmsc_slice` misses by 109.8 ps (Measured results) | 23a7ab4 |
| `make pnr` | not run whole. All 22 units routed, timed and proved equal when laid out one or two at a time, `make gate-reset` and `make gate-test` pass (see Layout) | 20c3e98, 23a7ab4, 8ee59d9, e08d757 |
| `make model` | the six protocol and pipeline models pass, the no-allocate run among them | ba09427 (its models are those of this tree) |

Release 1.0 is commit a5df38a.

## Known issues

Open issues, failing tests, missed targets and features not yet built are listed in [dv/known_issues.txt](dv/known_issues.txt), one line each with its reason.
