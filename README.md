# Rona-HN

Rona-HN is one home slice of a sixteen-cluster coherent fabric, written in SystemVerilog. It owns the 64-byte
lines whose address bits [8:6] equal its slice number, keeps a 16,384-entry, 16-way inclusive snoop filter with a
16-bit sharer vector for them, orders every request to a line, and completes each request from memory, from a cache
or from data it holds. It has 64 transaction trackers, direct memory transfer, direct cache transfer, and online
reconfiguration of snoop domains and filter ways. Two variants exist: `dmt` with a CHI-style subordinate port and
`axi` with an AXI4 manager port.

```
 fabric                                                              memory
 RXREQ --> [ingress] --alloc--> [hazard] --head--> [flow] <--> [sf] (4 banks)
 RXRSP --> [ingress] --responses by entry--> [flow] / [snoop]
 RXDAT --> [ingress] --beats by entry--> [dbuf] <--> [mem] <--> subordinate or AXI4
 TXSNP <-- [ingress] <-- [snoop] <-- [flow]
 TXRSP <-- [ingress] <-- [flow]    (lane 0), RetryAck and PCrdGrant (lane 1)
 TXDAT <-- [ingress] <-- [dbuf]
 APB  <--> [cfg] --snapshot--> [ingress] / [flow]; [cfg] walker --> [sf], walker BIs --> [ingress]
```

## Features

- Link-layer credits on every channel, with a link-up handshake per port and every control input registered
  at the port.
- Tracker allocation with a victim reserve (4 entries), a walker pool (10 entries while a walk runs) and a
  general pool; RetryAck and PCrdGrant on their own response lane, with requester queues per class and a
  stated RetryAck bound.
- A per-line CAM that keeps one live transaction per line and queues later arrivals in order.
- A four-bank snoop filter over one-port RAM macros, with a lookup port and an update port from the flow
  engines, victim choice, back-invalidation and a set walker.
- The ten reads of the specification with combined and separate responses, direct memory transfer (dmt) and
  forwarding snoops with all four outcomes; writebacks, evictions, WriteUnique, WriteNoSnp and cache maintenance.
- A memory port per variant with 32 write slots and a same-line ordering table: a CHI-style subordinate port
  (dmt) or an AXI4 256-bit manager port (axi).
- APB registers for DCT and DMT enables, domain exit, way disable, quiesce, status, error log and interrupt,
  with a C register header in include/rhn_regs.h.

## Layout

| folder | contents |
|---|---|
| rtl/ | design, one module per file, with .f file lists per top |
| include/ | C register headers of the slice and the cluster cache |
| dv/ | testbenches, C reference model, behavioral models of the RAM macros |
| doc/ | specifications of the slice (interface.rst) and the cluster cache (l2_interface.rst), design review, models, unit descriptions, test plan |
| model/ | rumur models of the slice (message protocol, filter pipeline) and of the cluster cache (message protocol, pipeline) |
| syn/ | structural checks and the OpenROAD flow configuration |
| formal/ | SymbiYosys proofs and their harnesses |
| mutants/ | planted-fault scripts and table |

## Use

Continuous integration runs `.ci/run`, which calls the commands below. The commands on one line run side by
side, each in its own build folder, and `JOBS` is half the machine's cores, rounded up (4 on the project
machine). The unit testbenches and the cluster cache's tests do not depend on the variant, so they run once,
under the dmt target.

```
make lint &  make elab &  make test VARIANT=dmt JOBS=4 BUILD=build/dmt &  make top VARIANT=axi JOBS=4 BUILD=build/axi &  wait
make test BLOCK=system VARIANT=dmt JOBS=4 BUILD=build/system_ci &  make test BLOCK=system VARIANT=axi JOBS=4 BUILD=build/system_ci &  make mutants BLOCK=l2 JOBS=4 BUILD=build/mutants_l2_ci &  wait
make formal JOBS=2 BUILD=build/formal_ci &  make mutants JOBS=4 BUILD=build/mutants_ci &  make coverage JOBS=4 BUILD=build/coverage_ci &  wait
```

Every top-level test starts from an initial block of its own, so Verilator writes each test as a separate C++
function, and the compile of one testbench spreads over `JOBS` processes. The testbench is compiled at -O1,
which takes about 60% of the CPU time of -O2 while the tests run as fast.

The table gives the time of each target of one run of `.ci/run` on a clean clone with an empty HOME
(`env -i HOME= PATH=$PATH .ci/run`). Each time is that of the target while the others of its stage ran beside
it. The two-core run (`taskset -c 0,1`, so `JOBS=1`) was made on commit de58d4e, and the commits after it
change only documents and the code of the cluster cache testbench, with every cache test giving the same result
and summary on seeds 1 to 5. Cache testbench builds and runs used the other cores of the machine during it. The eight-core run (`JOBS=4`) is from commit 33c1533, and the commit after it changes only
this table.

| target | two cores, de58d4e | eight cores, 33c1533 |
|---|---|---|
| make lint | 22 s | 9 s |
| make elab | 112 s | 74 s |
| make test VARIANT=dmt (unit testbenches, cluster cache tests, dmt top-level tests) | 690 s | 235 s |
| make top VARIANT=axi | 273 s | 80 s |
| make test BLOCK=system VARIANT=dmt | 203 s | 61 s |
| make test BLOCK=system VARIANT=axi | 168 s | 61 s |
| make mutants BLOCK=l2 | 266 s | 76 s |
| make formal JOBS=2 | 577 s | 243 s |
| make mutants | 700 s | 161 s |
| make coverage | 862 s | 289 s |
| whole run | 1,818 s (30 minutes) | 600 s (10 minutes) |

| command | does |
|---|---|
| make lint | Verilator -Wall and slang on both tops, the cluster cache top and each cluster cache unit alone |
| make elab | Yosys reads both tops, the cluster cache top and its units: no latch, loop, undriven or multiply driven net |
| make test VARIANT=dmt SEED=7 | unit testbenches and every top-level test of the dmt variant, `JOBS` at a time |
| make test VARIANT=axi TEST=name | one top-level test against `rhn_top_axi` and its AXI4 memory model |
| make test BLOCK=l2 [TEST=name] | the cluster cache's top-level tests, or one of them |
| make test BLOCK=system VARIANT=dmt [TEST=name] | the system test of four cluster caches and the slice |
| make mutants BLOCK=l2 | the cluster cache's own table of planted faults |
| make synth BLOCK=l2 | full-size synthesis of the cluster cache, timed before placement |
| make formal | SymbiYosys proofs at reduced sizes, then the same properties as SVA under Verilator |
| make mutants | the 30 planted faults on one schema copy of the RTL per testbench |
| make coverage | line, branch and cover-point coverage over both variants' top-level tests |
| make model | the rumur models of the slice and the cluster cache, outside continuous integration (needs the Debian package rumur) |
| make synth VARIANT=dmt | full-size synthesis through the OpenROAD flow, timed before placement |
| make synth-units VARIANT=dmt | the same with every unit kept, for the cell count per unit |
| make pnr VARIANT=dmt [UNIT=name] | layout of each unit alone at reduced sizes, checked by syn/check_pnr.py |
| make gate VARIANT=dmt | the synthesized netlist at the layout sizes: reset from X in Icarus and one test |
| make gate VARIANT=axi | the same for the axi variant |

## Results

This is release 1.0 of the slice. Every feature of the requirements is in the RTL of both variants and is
exercised by top-level tests of both. The table gives every target beside its measured figure. Two targets
are missed and listed in doc/known_issues.rst: the layout of every unit at both corners, and the timing of the
whole block at full size, whose synthesis has not been run to the end on the current RTL. Every timing figure
is at 2,777 ps (360 MHz). No known issue is a data corruption or a hang. Figures from the top-level testbench
are for seeds 1 to 5 of the test named; every other test of `make test` runs on seed 1 and the random tests on
seeds 1 to 3.

| figure | target | dmt | axi | make target |
|---|---|---|---|---|
| request in to memory read or forwarding snoop out, unloaded | at most 8 cycles | 8 cycles | 8 cycles | make test VARIANT=... TEST=latency |
| sustained throughput, line transactions a cycle | at least 0.45 | 0.470 to 0.487 | 0.486 to 0.493 | make test VARIANT=... TEST=throughput |
| the same at saturation | at least 0.45 | 0.470 to 0.487 | 0.486 to 0.493 | make test VARIANT=... TEST=throughput_saturation |
| mean wait for the filter lookup port and update port in that test | none | 3.0 to 6.4 and 1.1 cycles | | make test VARIANT=dmt TEST=throughput |
| exit of a cluster holding 4,000 lines, 30% of them dirty | within 20,000 cycles | 12,632 to 12,844 cycles | 12,700 to 13,124 cycles | make test VARIANT=... TEST=domain_exit_under_load |
| other requesters during the exit | at least 70% of their sustained figure | 80 to 81% | 82 to 84% | make test VARIANT=... TEST=domain_exit_under_load |
| fairness: a retried requester is granted before a second grant to its class | holds | holds in retry_fairness | holds in retry_fairness | make test VARIANT=... TEST=retry_fairness |
| fairness, proved | holds | proved at 4+2 and 8+4 requesters | | make formal |
| formal proofs (hazard, credits, snapshot, pools, entries, fairness, FIFO) | every proof passes | all pass, 473 s on two cores | | make formal |
| planted faults | 30 rows, each killed or proved equivalent, at most 2 waived | 26 killed, 2 proved equivalent, 2 waived | | make mutants |
| line and branch coverage over both variants | 90% each, every cover point hit | 98.9% lines, 98.4% branches, 89 of 91 cover points (2 listed with reasons) | | make coverage |
| layout of each unit alone at the reduced sizes, half the period outside each port | every net routed, no DRC violation, no negative slack at WC and BC | 4 of 8 units pass (rhn_hazard, rhn_cfg, rhn_ingress, rhn_mem_dmt), the others not yet laid out to the end, missed | rhn_mem_axi stopped in detailed routing, the other axi units not run, missed | make pnr VARIANT=... |
| gate level at 32 entries and 256 sets, reset from X in Icarus, on 0f4140d | control outputs known after reset | passes, 326,258 cells | passes, 344,389 cells | make gate VARIANT=... |
| gate level at 32 entries and 256 sets, smoke test in Verilator, on 0f4140d | passes | passes | passes | make gate VARIANT=... |
| assembled block at 32 entries and 256 sets, slow corner before placement, on 0f4140d | no negative slack at 360 MHz | worst slack +753.4 ps | worst slack +778.7 ps | make gate VARIANT=... |
| full-size synthesis, slow corner before placement | no negative slack at 360 MHz | not run to the end on the current RTL, missed | not run on the current RTL, missed | make synth VARIANT=... |
| rumur message protocol model, two clusters and three clusters without domain exit | no error | 241,306 and 551,869 states | | make model |
| rumur filter pipeline model | no error | 462,151 states | | make model |

### Synthesis and layout

`make synth` maps the whole block at full size to ASAP7 cells and RAM macros and times it at the slow corner
before placement. Only data pins are timed there, because the synchronized reset is one unbuffered net until
placement. `make synth-units` synthesizes the same design with every unit kept as a module and gives the cell
count per unit, macros included. Neither has been run to the end on the current RTL, and their last figures,
from an earlier revision with one filter request port, are not given here.

About 30,000 cells route in an hour here, so a layout run is kept under 40,000 cells. The whole block at the
least tracker size its pools allow (32 entries) and 256 filter sets is still 326,258 cells on dmt and 344,389
on axi (`make gate`), so `make pnr` lays out each unit alone, from the same flow configuration and SDC as the whole
block. Every size is a parameter value of the shipped RTL.

| unit | layout size | full size |
|---|---|---|
| rhn_hazard, rhn_ingress, rhn_snoop, rhn_dbuf | 32 entries | 64 entries |
| rhn_cfg | 32 entries, 256 sets | 64 entries, 1,024 sets |
| rhn_sf_bank | 256 sets, 64 rows in the bank | 1,024 sets, 256 rows a bank |
| rhn_flow | 16 entries | 64 entries |
| rhn_mem_dmt | 16 entries, 16 write slots | 64 entries, 32 write slots |
| rhn_mem_axi | 32 entries, 64 read slots, 32 write slots | 64 entries, 64 read slots, 32 write slots |

`rhn_flow` grows by about 2,000 cells an entry. `rhn_mem_dmt` keeps read state per entry and an ordering table
with a row per entry and per write slot. At 32 entries it synthesizes to 49,006 cells with 32 write slots, 43,020
with 16, 40,630 with 8 and 40,057 with 4, so it is laid out at 16 entries and 16 write slots, which give 34,120
cells. These counts are from the synthesis step of `make pnr VARIANT=dmt UNIT=mem_dmt` with `PNR_MEM_ENTRIES`
and `PNR_WRITE_SLOTS` set to each size. One filter bank stands for the four of `rhn_sf`, which differ only in
their bank number. Units that are the same module with the same parameters in both tops are laid out under
`VARIANT=dmt` only; `make pnr VARIANT=axi` runs `rhn_cfg` and `rhn_flow` without direct memory transfer and
`rhn_mem_axi`. `make pnr VARIANT=dmt UNIT=name` runs one unit.

The eight register files of `rhn_dbuf` are placed by `syn/dbuf_macros.tcl`, one column of four a bank, against
the left and right edges of a core 1.2 times as tall as it is wide. The macros of a column abut, so global
placement finds no gap between two macros to put cells in, and the left column is mirrored so that the pins of
both columns face the core. The unit's pins go on the top and bottom edges. Placed by the macro placer with a
2 µm halo, the macros left narrow gaps, and detailed placement could not legalize 6 cells in them.

Every run uses one clock of 2,777 ps (360 MHz). A unit meets other units at most of its ports, and the logic on
both sides of such a port must fit in one period, so each port of a unit laid out alone gets half the period
outside the unit. Its port delays are taken from the clock's arrival at one of its own flops, as a peer on the
same clock tree would see it. A path that enters a unit and leaves it through logic alone (the victim take and
allocation of `rhn_ingress`, for example) joins the logic of three units in one cycle, so it is left out of the
unit's timing and is timed in the assembled block, which `make gate` synthesizes at the layout sizes and times at
the slow corner before placement. The whole block keeps 60% of the period outside each registered port and a
quarter period on the AXI handshake.
A run passes when every net is routed, the router reports no DRC violation, and no setup or hold slack is
negative at the slow (WC) or fast (BC) corner. `syn/check_pnr.py` reads these figures from the flow's reports
and fails on any of them, or on a report it cannot read. The wires between units and the glue of `rhn_core` are
not laid out.

Every figure of the table was taken at 2,777 ps with half the period outside each port, on the RTL revision
named, and the RTL of the units laid out has not changed since.

| unit | size | cells after synthesis | cells after layout | setup slack WC, BC | hold slack WC, BC | DRC violations | unrouted nets | RTL revision | result |
|---|---|---|---|---|---|---|---|---|---|
| rhn_hazard | 32 entries | 10,493 | 10,502 | +317.8 ps, +884.8 ps | +17.9 ps, +13.0 ps | 0 | 0 | c9478e2 | passes |
| rhn_cfg | 32 entries, 256 sets | 17,219 | 18,146 | +117.5 ps, +782.0 ps | +5.7 ps, +7.1 ps | 0 | 0 | c9478e2 | passes |
| rhn_ingress | 32 entries | 24,609 | 26,214 | +283.2 ps, +888.6 ps | +37.5 ps, +23.0 ps | 0 | 0 | c9478e2 | passes |
| rhn_snoop | 32 entries | 21,525 | | | | | | | not run under these constraints |
| rhn_sf_bank | 256 sets | 27,736 with 4 RAM macros | | | | | | | not run under these constraints |
| rhn_dbuf | 32 entries | 25,813 with 8 register-file macros | | | | | | | not run under these constraints |
| rhn_flow | 16 entries | 38,995 | | | | | | | not run |
| rhn_mem_dmt | 16 entries, 16 write slots | 33,185 | 34,320 | +11.9 ps, +710.3 ps | +29.9 ps, +25.2 ps | 0 | 0 | 0f4140d | passes |
| rhn_mem_axi | 32 entries, 64 read slots | 66,132 | | | | | | 0f4140d | stopped after the first pass of detailed routing with 20,019 violations, not finished |

Cells after layout include the buffers, clock tree and tie cells that the flow adds, and exclude fill and tap
cells. The synthesis counts of the units not run come from earlier synthesis steps of `make pnr` and may differ
on the current RTL. The run of `rhn_ingress` took 8.4 GB and 54 minutes on three threads, and that of
`rhn_mem_dmt` 11.9 GB and 46 minutes on four, so at most two units are laid out at a time on the 23 GB project
machine. `rhn_mem_axi` keeps its 64 read slots at the layout size, because `ReadSlots` is not passed from the
top, and at 66,132 cells its first pass of detailed routing took over 20 GB, so the run was stopped there. An
earlier attempt under 30% port budgets and a 2,780 ps clock stopped `rhn_snoop` in detailed routing with about
1,940 violations left, `rhn_dbuf` in detailed routing with 12,352 violations after the first pass, and
`rhn_sf_bank` early in detailed routing after its 8 µm macro channels cleared the overflow of global routing.
None of them finished, so the layout of every unit is a missed target (doc/known_issues.rst, Layout).

The assembled block is timed by `make gate`, at 32 entries and 256 sets, after synthesis and before placement,
with ideal clock and wires. Its worst setup slack at the slow corner covers the paths between units and through
a unit, which the unit runs leave out.

| block | cells | macros | worst setup slack, WC, before placement | RTL revision |
|---|---|---|---|---|
| rhn_top_dmt | 326,258 | 24 | +753.4 ps | 0f4140d |
| rhn_top_axi | 344,389 | 24 | +778.7 ps | 0f4140d |

`make gate VARIANT=dmt` (or `VARIANT=axi`) synthesizes the whole block at the layout sizes and checks the
netlist twice. Icarus starts the netlist from X with the ASAP7 cell models and the behavioral RAM models, holds
reset for eight cycles, raises both links and reads one register. Every valid, credit, link-up, ready and
interrupt output must be known from the second cycle of reset on and low while reset is asserted. The AXI
wlast and burst fields must be known whenever their valid is asserted, and the register read must return known
data. The smoke test of the top-level testbench then runs in Verilator on the netlist flattened from the cells'
Liberty functions, with every flop started from a random value and the macros replaced by their behavioral
models. A netlist, macro model, cell library or port width that is missing or does not match fails the check,
as does a missing PASS line. `make -f dv/gate/gate.mk VARIANT=axi run` repeats both checks on a netlist that is
already there. The Verilator build of a flattened netlist needs about 8 GB of memory.

## Cluster cache

The repository also holds the cluster cache `rhn_l2_top`, the 512 KiB private L2 of one caching cluster and the
requester side of the slice's protocol: 1,024 sets of 8 ways, 32 MSHRs, a 32-entry writeback and evict buffer,
a 64-slot request table on the cluster port, and an APB port for flush, status and the error log. Its
specification is doc/l2_interface.rst, its package rtl/rhn_l2_pkg.sv, the ports between its eight units
doc/design/l2.rst, and its register header include/rhn_l2_regs.h.

```
 cluster port --> [req] --new, replay--> [pipe] P0..P5 <--> [data] (64 macros)
 RXSNP --> [link] --> [snoop] --------------^   | P3 decisions
 RXRSP, RXDAT --> [link] --> [mshr] --fill-----^ +--> [mshr] --> TXREQ, TXRSP (CompAck)
 victims and maintenance --> [wb] --> TXREQ, TXDAT (CopyBackWrData)
 APB <--> [cfg] flush walker --> [pipe]
```

The cache runs under a top-level testbench with a behavioural home and a C reference model written from the
specification (`make test BLOCK=l2`, part of `make test`), and the pipeline under a unit testbench of its own
(`make unit UNIT=l2_pipe`). Figures are for seeds 1 to 5 of the test named; the layout of the cache has not
been run, and its full-size synthesis misses 360 MHz (doc/known_issues.rst, Cluster cache timing).

| figure | target | result | make target |
|---|---|---|---|
| Load hit, request valid to response valid, unloaded | at most 8 cycles | 7 cycles | make test BLOCK=l2 TEST=l2_hit_latency |
| Load or full-line store hits, distinct sets | one a cycle | 1.000 a cycle | make test BLOCK=l2 TEST=l2_hit_rate |
| partial store hits | one every two cycles | 0.500 a cycle | make test BLOCK=l2 TEST=l2_partial_store_rate |
| hits while 32 misses are outstanding | at least 0.9 of the rate without | 1.000 of it | make test BLOCK=l2 TEST=l2_hit_under_miss |
| Load miss, request valid to ReadShared on TXREQ, unloaded | at most 8 cycles | 5 cycles | make test BLOCK=l2 TEST=l2_miss_latency |
| misses to distinct lines, home with a fixed 150-cycle round trip | at least 0.192 fills a cycle | 0.200 to 0.201 | make test BLOCK=l2 TEST=l2_miss_stream |
| snoop without data, RXSNP to TXRSP, unloaded | at most 8 cycles | 6 cycles | make test BLOCK=l2 TEST=l2_snoop_latency |
| flush of the full array (8,192 lines, a quarter dirty), home answering in 30 cycles | within 40,000 cycles | 38,554 to 38,649 cycles | make test BLOCK=l2 TEST=l2_flush_full |
| top-level tests | all pass | 41 tests, every one passes on seeds 1 to 5 except l2_error_log_fields on seeds 2 and 4 and l2_retry_ack_to_free_entries on every seed (both listed in doc/known_issues.rst) | make test BLOCK=l2 SEED=n |
| pipeline unit tests at 64 and 1,024 sets | all pass | 21 of 21 on seeds 1 to 3 | make unit UNIT=l2_pipe SEED=n |
| planted faults, the cache's own table | every row killed or proved equivalent, at most 2 waived | see doc/mutants.rst | make mutants BLOCK=l2 |
| full-size synthesis, slow corner before placement, on c9478e2 | no negative slack at 360 MHz | 166,359 cells and 97 macros, worst slack −5.21 ns from the fanout of one registered RXDAT bit, missed | make synth BLOCK=l2 |
| rumur message protocol model, two caches and the home on one line | no error | 785,766 states, 109 s | make model |
| rumur pipeline model, two lines, one way, one MSHR | no error | 898,754 states, 54 s | make model |

## System test

`make test BLOCK=system VARIANT=dmt` (or `VARIANT=axi`) joins four `rhn_l2_top` at 64 sets with one slice of the
variant at 25 entries and 16 filter sets, a memory model of 80 to 160 cycles, an I/O requester and a behavioural
fabric that routes by node ID with credits and random delays. Every Store writes a value of its own, and a
checker holds the invariants of the requirements at the ports of the real blocks: one writer or only readers per
line, every Load returns a value that was the latest in the home's order during the Load and never older than one
its cluster saw before, memory holds the last Store of every line once every cache is flushed, and both blocks
report idle at the end with every tracker entry, MSHR and buffer entry retired. Ten tests cover random traffic on
few lines and on many, way disable and DCT and DMT toggles under traffic, a cache flushed, taken out of the domain,
reset and taken back, and the requirements' corner cases with real caches. doc/system_test.rst gives the tests
and what they leave out. Every test passes on both variants, the random tests on seeds 1 to 3.

## Known issues

See doc/known_issues.rst.
