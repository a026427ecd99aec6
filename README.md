# Arnhem-TSN

Arnhem-TSN is an eight-port 10 Gb/s time-sensitive Ethernet switch IP in
SystemVerilog. Each port connects to its PHY through 64-bit XGMII, the
configuration slave is AXI4-Lite, and a CPU port carries management and gPTP
frames as 64-bit AXI4-Stream with timestamps in sideband. Frames are stored
in a shared buffer of 32-byte cells and forwarded on a 256-bit core path at
450 MHz.

```
   XGMII x N                                   AXI4-Lite  AXI4-Stream (CPU)
       |                                           |          |     ^
 +-----v--------+  async   +-------------+   +-----v----------v-----+---+
 | arn_port_mac |--FIFOs-->| arn_forward |   | arn_mgmt                  |
 | rx/tx, CRC   |          | arbiter,    |   | registers, statistics,    |
 +-----^--------+          | VLAN, FDB   |   | CPU adapters, timestamps  |
       |                   +--+------+---+   +--------------+------------+
       |            cell writes|      |records              | register bus
       |                   +---v------v---------+  +--------v----------+
       |                   | arn_buffer_manager |->| arn_queue_manager |
       |                   | banks, free lists, |  | frame FIFOs,      |
       |                   | admission, reader  |<-| descriptor lists  |
       |                   +---+----------------+  +--------^----------+
       |                       | cells                      | dequeue
       |                   +---v----------------+  +--------+-------------+
       +--tx FIFOs---------| arn_egress_editor  |  | arn_egress_scheduler |
                           | VLAN tags, PCP     |  | (one per port)       |
                           +--------------------+  +----------------------+
                              arn_time_base: PTP clock, cycle counter
```

## Features

The following work today and are covered by the tests under `make test`.

| Unit | Working |
|---|---|
| Port MAC | XGMII receive and transmit, start in lane 0 or 4, CRC-32 check and regeneration, runt and oversize checks, deficit idle count, receive and transmit timestamps, joint resets of both clock domains |
| MAC merge sublayer | express and preemptable MACs in both directions, SMD-S and SMD-C framing with fragment counts, mCRC, cuts at addFragSize, verify and respond mPackets with the clause 30 status, hold and release, reassembly that discards on every error, clause 30 counters |
| Time base | PTP clock with fractional rate, set, offset and increment change, monotonic cycle counter, per-port delay compensation |
| Forwarding | ingress arbiter with a CPU share, 802.1Q and R-tag parsing, 4,096-entry VLAN table, 16K-entry two-way FDB with wire-speed learning at completion, aging and static entries, traps, directed CPU sends |
| Stream identification and policing | exact match on DA and VID in two hash ways with a stash, double-buffered stream and filter tables, 256 stream gates with their own schedules, 512 two-rate three-color meters, maximum SDU with blocking, per-stream counters |
| FRER | sequence generation, splitting, 256 recovery functions with the vector and match algorithms, reset timeout, latent-error detection, R-tag insertion and stripping per port |
| Buffer manager | 32-byte cells in four banks with balanced allocation, cached free stacks, reference counts, release by channel segments, pipelined two-stage admission with reservations, a dynamic threshold and the FRER refund, egress reader that ranks frames at the pins ahead of starts and fills |
| Queue manager | eight queues per port, reserved, express and bulk frame FIFOs chosen at admission, descriptor lists in three one-port RAMs, CPU timestamp FIFOs |
| Egress scheduler | 802.1Qbv gate control lists with swap at the configuration change time, open-time sweep, guard band, hold and release, strict priority, credit-based shapers with credit limits, DWRR, late selection, maximum SDU discard per class |
| Egress editor | VLAN tag add, strip and rewrite, R-tag insert and strip, PCP remapping, padding |
| Management | AXI4-Lite slave, register bus, 64-bit statistics per port, class, stream and recovery function, CPU stream adapters, egress timestamp FIFO, interrupt |

The known-issues list in `doc/known_issues.rst` gives every open item,
including the proofs and layout that are not yet run.

## Measured results

The figures below were measured by the named make targets, on the default
build unless stated.

| Figure | Result | Target |
|---|---|---|
| Eight ports, any-to-any unicast, 64-byte frames (`make top-default.line_rate`) | 99.7 to 99.9% of line rate per port, 118.8 Mframe/s in all, no loss | line rate, no loss |
| Eight ports, any-to-any unicast, 64 to 9,216 bytes at full offer (`make top-default.line_rate`) | no loss, egress keeps pace and ends 7.55 to 7.57 us after ingress, within one stored 9,216-byte frame plus 1 us | line rate, no loss |
| Eight ports, sizes drawn per port, destinations changing every few frames (`make top-default.line_rate_shuffle`) | 76.68 Gb/s in all, no loss, at most 21,727 bytes waiting at one port | line rate, no loss |
| Four ports, 64 to 9,216 bytes, small build (`make top-small.line_rate`) | no loss, egress ends 7.51 us after ingress | line rate, no loss |
| RTL line and branch coverage over every unit and top-level run (`make coverage`) | 99.0% of lines and 98.5% of branches, every unit at 94.2% or more, 493 of 493 cover point bins hit | 90% of lines and branches, every cover point hit |
| Residence of an express frame, egress idle, worst of 4 trials (`make top-default.residence_idle`) | 156.9 ns | 120 core cycles + 143 byte times (381.1 ns) |
| Residence of an express frame behind a 9,216-byte preemptable frame, worst of 8 trials (`make top-default.residence_busy`) | 175.5 ns (79.0 core cycles), arrival swept over the egress clock period | 120 core cycles + 143 byte times (381.1 ns) |
| Reserved streams with one port flooding (64-byte, then mixed sizes) and one stream at ten times its meter (`make top-default.isolation`) | zero loss; worst latency against the Egress Scheduler bound (section 11): 6.11 us of 8.14 us (strict class 7), 8.59 us of 16.74 us (credit class 6), 15.71 us of 38.43 us (credit class 5, sharing the metered stream's queue), 15.93 us of 17.69 us (scheduled class 4 with its own gate window); no byte at the pins in a closed window | zero loss, within each stream's bound |
| The same with the flood preemptable on the egress port (`make top-default.isolation_preempt`) | zero loss; worst 0.18 us of 1.98 us (class 7), 4.67 us of 10.58 us (class 6), 12.85 us of 30.35 us (class 5), 15.90 us of 17.69 us (class 4) | zero loss, within each stream's bound |
| Residence of an express frame of class 4 to 7 on twelve ports, behind a 9,216-byte preemptable frame and 132 broadcast copies of classes 0 to 3, worst of 8 trials (`make top-large.residence_burst`) | 226.4 ns | 120 core cycles + 143 byte times (381.1 ns) |
| Residence of a class-7 frame on twelve ports with PMAC_MASK 0x01 everywhere, behind 121 express copies of class-1 broadcasts (`make top-large.residence_reserved_burst`), and of a class-4 frame behind the same (`make top-large.residence_express_burst`) | 270.0 ns (class 7, reserved); 270.0 ns (class 4, express) | 120 core cycles + 143 byte times (381.1 ns) |
| Residence of an express frame behind a 9,216-byte preemptable frame with every other port transmitting, worst of 8 trials per class (`make top-default.residence_loaded`, `make top-large.residence_loaded`) | 186.6 ns at eight ports, 197.6 ns at twelve | 120 core cycles + 143 byte times (381.1 ns) |
| Residence of a class-4 or class-5 express frame on twelve ports behind ten broadcasts to every other port, 100 copies in the express FIFO (`make top-large.residence_express_others`) or in the reserved FIFO (`make top-large.residence_reserved_others`), worst of 8 trials | 234.9 ns (class 4) and 236.9 ns (class 5) in both | 120 core cycles + 143 byte times (381.1 ns) |
| Express frames starting on every port at once behind preemptable frames, eight ports (`make top-default.gate_start_burst`) and twelve ports at the frame start limit with LATENCY_SPREAD 4,044 ns (`make top-large.gate_start_limit`) | first byte 116.9 to 252.6 ns after the opening at eight ports (bound 368.4 ns behind a fragment), 139.5 to 1,425.5 ns at twelve (bound 4,221.4 ns); no byte after a close less the guard band | every picked frame within MIN_LATENCY + LATENCY_SPREAD, no byte across a closed gate |
| Frame start on the twelve-port build while ten other ports hold preemptable frames under Set-And-Hold-MAC (`make top-large.start_limit_hold`), and the same on eight ports with FRAME_PORT_LIMIT 6 (`make top-default.start_limit_hold`) | class-5 first byte 78.4 ns (twelve ports) and 79.4 ns (eight) after its opening against 16,406 and 16,353 ns, last byte 22.7 us before its close; every held frame delivered whole | every picked frame within MIN_LATENCY + LATENCY_SPREAD, no byte across a closed gate |
| Two enabled ports on the twelve-port build while ten ports with TX_ENABLE clear hold queued frames (`make top-large.start_limit_tx_off`) | 20 of 20 frames at their pins 59.3 to 65.8 ns after selection, against 16,403 ns; the queued frames leave whole once TX_ENABLE is set | within MIN_LATENCY + LATENCY_SPREAD |
| Express residence with one port more than FRAME_PORT_LIMIT carrying 9,212-byte preemptable frames, twelve ports at the reset limit (`make top-large.residence_start_order`) and eight ports at a limit of 6 (`make top-default.residence_start_order`) | worst 238.0 ns at twelve ports, 206.9 ns at eight; no underrun | 120 core cycles + 143 byte times (381.1 ns) |
| Express residence on twelve ports behind 30 class-6 reserved broadcasts that the egress port preempts, reserved FIFO at 17 frames or more (`make top-large.residence_preempt_reserved`) | worst of 8 trials 225.2 ns | 120 core cycles + 143 byte times (381.1 ns) |
| Flood of every port with TX_THRESHOLD 0 to 3 on eight ports and 2 to 3 on twelve (`make top-default.flood_threshold_low`, `make top-large.flood_threshold_low`) | no transmit underrun, 775 of 775 and 1,071 of 1,074 copies delivered, the rest lost whole at a full receive FIFO and counted | no frame in progress starved |
| Twelve ports flooding 18 frames each of 64 to 1,504 bytes, 40% broadcast, random PMAC_MASK, with and without preemption (`make top-large.flood_preempt`, `make top-large.flood_preempt_off`) | no transmit underrun, every copy admitted is delivered (1,039 of 1,041 and 1,137 of 1,151 copies, the rest lost whole at a full receive FIFO and counted) | no frame in progress starved |
| Gate transition against its scheduled PTP time, at the scheduler's gate state (`make unit-sched`) | worst 2.111 ns over 1,099 transitions | one core cycle (2.222 ns) |
| Gate transition at the top level, at the gate-state register read with the time base fraction, 376 transitions across a swap and two time steps (`make top-default.gate_timing`), and with entries of 1 to 5 core cycles (`make top-default.gate_short_entries`) | worst 2.111 ns | one core cycle (2.222 ns) |
| First and last byte of every frame at the pins against its gate window, every gate test (for example `make top-default.gate_short_entries`) | no byte before an opening or after a close less the guard band; first byte 39 to 49 ns after an opening | no byte across a closed gate or its guard band |
| Learning at eight ports of 64-byte frames, a new station in every frame (`make unit-fdb`) | 320 of 320 stations learned | wire speed |
| Receive timestamp against the PTP time at the first byte after the SFD (`make top-default.time_base`) | -1.23 to +1.25 ns over 16 frames in both start lanes | -1.58 to +1.64 ns (Time Base, section 6.3) |
| Preemption request on the last byte at which a fragment may be cut, and on the byte after it (`make top-default.mm_cut_edge`) | 4 of 4 cut at byte 936, 4 of 4 sent whole | cut exactly at the last permitted point |

## Synthesis, layout and netlist tests

These runs are outside CI. `make synth`, `make synth-small` and
`make synth-large` synthesize and time every unit of one build on ASAP7
(Arnhem-TSN Synthesis and Timing, section 3). `make pnr` takes each unit
listed in `pnr/units.txt` through the OpenROAD flow on ASAP7, one at a time,
on a copy of the tree in `build/pnr`, at the WC and BC corners, and then runs
`make pnr-report`, which prints one line per unit from the flow's reports
and fails on a missing report, a router DRC violation or a negative slack
(section 7). `make netlist-test` runs the netlists of `make synth-small`:
a top-level test (`smoke` by default) in Verilator on the switch built from
the unit netlists, and a reset test in Icarus with the platform's cell
models, on that switch, on each unit netlist and on every routed unit
netlist. The reset test fails unless every control output bit is known 200
core cycles after reset (section 8).

`make synth` was run once on the present RTL and had not finished when these
figures were taken. Every unit that finished meets both clocks: the buffer
manager (204,027 cells, 37 ps of register slack), the port MAC (70,409
cells), the queue manager, management, the egress editor and the time base.
The forwarding unit ran past the one-hour time-out of that run (run again
on its own with the single-pass script: 98,851 cells, timing not finished),
and the scheduler, PSFP and FRER had not finished.
`make synth-large` was not run. Of the large build
only the stream filters were run (`syn/synth.sh -b large arn_psfp`): their
4,096-flop blocked state meets the core clock with 396 ps, but the meter's
fifth stage misses it by 262 ps on 691 endpoints.

The units given to the layout flow are listed in the following table
(Arnhem-TSN Synthesis and Timing, section 7.1). They were run with
`pnr/run.sh`, the script of `make pnr`, and the time base and FRER ran at
the same time.

| Unit | Build | Cells | Result |
|---|---|---|---|
| Time base (`arn_time_base`) | default | 22,055 after global routing | second attempt resumed from its global route (484 ps of setup slack, 20 ps of hold slack); 4,330 router violations after the first iteration of detailed routing (77 minutes) and 319 after the second (33 minutes, peak 6.0 GB), still routing when these figures were taken; not reported |
| FRER (`arn_frer`) | default | 16,452 in the flow's synthesis, 22 of them register file macros; 29,409 after hold repair | first attempt failed in clock tree synthesis: hold repair stopped at -74 ps at the BC corner on input-to-register paths, and 26 hold buffers could not be placed; 94 minutes, peak 0.7 GB |
| Egress editor (`arn_egress_editor`) | small | 26,158 in the flow's synthesis | not laid out |

No unit has been routed to the end, so `make pnr-report` fails for want of
a report. The run time is set by the load of the shared machine, where
every flow step received between 9% and 60% of one core. The global route
of the time base uses 15.6% of the routing resources with no overflow. The
other units are above 40,000 cells, and no reduced size or submodule of them
was laid out.

The command of `make synth-small` (`syn/synth.sh -b small`) synthesized and
timed all ten units of the small build in one run of 92 minutes, and every
unit meets its clocks, the egress
scheduler with the least slack (102 ps on register paths and 58 ps on port
paths, section 3.2). On those netlists the reset test of
`make netlist-test` passes on all ten units (run unit by unit with its
script, management on a netlist made again after its last flag of the CPU
port was given a reset). No test of the whole switch netlist has finished. The
Verilator model (over seven of the ten units) and the Icarus reset run used
7.2 GB and 13.7 GB without finishing and were stopped, so no top-level test
has run on a netlist, and `make netlist-test` was not run as a whole and
fails (section 8.1).

## Use

The test command, which CI runs, is:

```
make checks
```

`make lint` runs Verilator `-Wall` and slang on the default build and on the
two end builds (4 ports with 256 KiB, 12 ports with 4 MiB). `make test` runs
every unit test and the top-level tests with fixed seeds, assertions on and
random initial state. `make elab` reads the whole design in Yosys and fails on
any latch, combinational loop, undriven or multiply driven net. `make mutants`
runs the deliberate test bugs of `dv/mutants.tsv`, each row as its own check.
`make formal` runs the SymbiYosys proofs, each task within about five
minutes, and `make coverage` reads the line, branch and cover point data that
the test runs leave (Arnhem-TSN Top-Level Test Plan, section 5). `make checks`
runs all of these in parts that share the job slots: each top-level build
with its tests, the units with lint, elaboration and the mutant rows, and
the proofs, and then the coverage report. `.ci/run` runs `make -k -j N
checks` with N the number of cores of its machine. `make model` runs the
Murphi protocol models outside CI.

Each top-level build compiles one model that every test of the build runs.
The design code of the top-level models is compiled at `-O1`, their test
packages at `-O0` and the Verilator run-time library at `-O3`. Unit models
compile their design code at `-O1` (`bm`, `sched`, `mac`, `mac_tx`) or `-O0`
and their test sequences at `-O0`. The C++ compiles go through ccache with its cache
in `build/ccache`, and a mutant row runs after its unit's own build on a copy
of the RTL and the unit's testbench, so that it need recompile only the
files that its line changes. The cache hashes the locale variables, so the
Makefile keeps Python from setting `LC_CTYPE` for the rows that
`scripts/mutants.py` starts. Every check writes its wall and CPU seconds to
`build/logs/times.tsv`, and `make summary` adds them up.

`.ci/run` on a clean clone with an empty home and no locale set, on all
eight cores of an otherwise idle machine (`make -j 8`), took 27.4 minutes,
and its 262 checks used 12,482 CPU seconds. 252 passed, none failed, and 10
were known failures or recorded equivalents. The three top-level builds
took 1.8 times the CPU seconds of the last recorded run on another machine
(548 against 305 for the twelve-port model), so most of the growth from the
5,481 CPU seconds recorded then is the machine, and the tests and mutant rows
added since then (21 checks) took 1,151 of them.
The same revision on two cores (`taskset -c 0,1 .ci/run`, so `make -j 2`)
took 99.7 minutes with the package installs, 11,890 CPU seconds, with the
same verdicts, which leaves 20 minutes of CI's two-hour limit on such a
machine. The checks of the eight-core run took the CPU
seconds below.

| Checks (`.ci/run`, eight cores) | Count | CPU seconds |
|---|---|---|
| `top-build-large`, `top-build-default`, `top-build-small` | 3 | 548, 402, 305 |
| Twelve-port tests (`top-large.stream_fill` is the longest) | 28 | 2,550 |
| Default tests | 75 | 3,048 |
| Small-build tests | 6 | 86 |
| Unit builds | 21 | 1,192 |
| Unit runs | 22 | 644 |
| Mutant rows | 80 | 2,693 |
| `elab-large`, `elab-default`, `elab-small` | 3 | 149 |
| Lint | 6 | 93 |
| Proofs (`make formal`) | 17 | 765 |
| Coverage report | 1 | 7 |
| All checks | 262 | 12,482 |

The build parameters are defines set for the whole design, for example
`+define+ARN_NUM_PORTS=12`. The documents are in `doc/`, and the C register
header is `include/arn_regs.h`.

The tools are Verilator 5.052, slang, Yosys with read_slang, Debian's tshark
and rumur, and scapy. `.ci/run` installs the Debian packages it needs.
