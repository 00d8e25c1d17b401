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
| include/ | C register header |
| dv/ | testbenches, C reference model, behavioral models of the RAM macros |
| doc/ | specification (interface.rst), design review, models, unit descriptions, test plan |
| model/ | rumur models of the message protocol and the filter pipeline |
| syn/ | structural checks and the OpenROAD flow configuration |
| formal/ | SymbiYosys proofs and their harnesses |
| mutants/ | planted-fault scripts and table |

## Use

Continuous integration runs `.ci/run`, which calls the commands below. On one line, the commands run side by
side, and `JOBS` is half the machine's cores (4 on the project machine).

```
make lint elab
make test VARIANT=dmt JOBS=4 BUILD=build/dmt &  make test VARIANT=axi JOBS=4 BUILD=build/axi &  wait
make formal JOBS=2 BUILD=build/formal_ci &  make mutants JOBS=4 BUILD=build/mutants_ci &  make coverage JOBS=4 BUILD=build/coverage_ci &  wait
```

Each testbench build ends in one long single-threaded C++ compile (about 20 minutes on the project machine), so
independent targets run side by side with their own build folders.

| command | does |
|---|---|
| make lint | Verilator -Wall and slang on both tops |
| make elab | Yosys reads the whole design: no latch, loop, undriven or multiply driven net |
| make test VARIANT=dmt SEED=7 | unit testbenches and every top-level test of the dmt variant, `JOBS` at a time |
| make test VARIANT=axi TEST=name | one top-level test against `rhn_top_axi` and its AXI4 memory model |
| make formal | SymbiYosys proofs at reduced sizes, then the same properties as SVA under Verilator |
| make mutants | the 30 planted faults on one schema copy of the RTL per testbench |
| make coverage | line, branch and cover-point coverage over both variants' top-level tests |
| make model | both rumur models (outside continuous integration) |
| make synth VARIANT=dmt | full-size synthesis through the OpenROAD flow, timed before placement |
| make synth-units VARIANT=dmt | the same with every unit kept, for the cell count per unit |
| make pnr VARIANT=dmt [UNIT=name] | layout of each unit at reduced sizes, checked by syn/check_pnr.py |
| make gate VARIANT=dmt | the synthesized netlist at the layout sizes: reset from X in Icarus and one test |
| make gate VARIANT=axi | the same for the axi variant |

## Results

The block is not yet at release 1.0: the axi variant misses the throughput target, and only one unit has been
laid out (see doc/known_issues.rst). Figures from the top-level testbench are for seeds 1 to 5 of the tests
named; every other test of `make test` runs on seed 1 and the random tests on seeds 1 to 3.

| figure | target | dmt | axi | make target |
|---|---|---|---|---|
| request in to memory read or forwarding snoop out, unloaded | at most 8 cycles | 8 cycles | 8 cycles | make test VARIANT=... TEST=latency |
| sustained throughput, line transactions a cycle | at least 0.45 | 0.470 to 0.487 | 0.439 to 0.446, missed | make test VARIANT=... TEST=throughput |
| mean wait for the filter lookup port and update port in that test | none | 3.0 to 6.4 and 1.1 cycles | | make test VARIANT=dmt TEST=throughput |
| exit of a cluster holding 4,000 lines, 30% of them dirty | within 20,000 cycles | 12,632 to 12,844 cycles | 12,072 to 12,308 cycles | make test VARIANT=... TEST=domain_exit_under_load |
| other requesters during the exit | at least 70% of their sustained figure | 80 to 81% | 79 to 82% | make test VARIANT=... TEST=domain_exit_under_load |
| fairness: a retried requester is granted before a second grant to its class | holds | holds in retry_fairness | holds in retry_fairness | make test VARIANT=... TEST=retry_fairness |
| fairness, proved | holds | proved at 4+2 and 8+4 requesters | | make formal |
| formal proofs (hazard, credits, snapshot, pools, entries, fairness, FIFO) | every proof passes | all pass, 264 s with JOBS=2 | | make formal |
| planted faults | 30 rows, each killed or proved equivalent, at most 2 waived | 26 killed, 2 proved equivalent, 2 waived | | make mutants |
| line and branch coverage over both variants | 90% each | 96.9% lines, 97.9% branches, 72 of 77 cover points (5 listed with reasons) | | make coverage |
| full-size synthesis, slow corner before placement, on an earlier RTL revision | no negative slack at 360 MHz | 405,484 cells, 24 macros, worst slack +941 ps | 387,835 cells, 24 macros, worst slack +956 ps | make synth VARIANT=... |
| layout of rhn_hazard alone, 32 entries | every net routed, no DRC violation, no negative slack at WC and BC | 10,696 cells, 0 unrouted nets, 0 DRC violations, setup +992 ps (WC), hold +21.3 ps (BC) | | make pnr VARIANT=dmt UNIT=hazard |
| gate level at 32 entries and 256 sets, reset from X in Icarus | control outputs known after reset | passes, 347,614 cells | passes, 333,986 cells | make gate VARIANT=... |
| gate level at 32 entries and 256 sets, smoke test in Verilator | passes | not run on this RTL | not run | make gate VARIANT=... |
| rumur message protocol model | no error | 2,632,375 states | | make model |
| rumur filter pipeline model, one and two request ports | no error | 394,608 and 462,151 states | | make model |

### Synthesis and layout

`make synth` maps the whole block at full size to ASAP7 cells and RAM macros and times it at the slow corner
before placement. Only data pins are timed there, because the synchronized reset is one unbuffered net until
placement. `make synth-units` synthesizes the same design with every unit kept as a module and gives the cell
count per unit, macros included. Its total (416,434) differs from the flat count because no logic is optimized
across unit boundaries. The table was taken on an earlier revision of the RTL, with one filter request port and
16 memory write slots.

| instance | unit | cells, 64 entries and 1,024 sets |
|---|---|---|
| u_core.u_flow | rhn_flow | 106,932 |
| u_core.u_sf | rhn_sf | 106,241 |
| u_mem | rhn_mem_dmt | 61,929 |
| u_core.u_snoop | rhn_snoop | 40,159 |
| u_core.u_dbuf | rhn_dbuf | 39,132 |
| u_core.u_ingress | rhn_ingress | 24,553 |
| u_core.u_hazard | rhn_hazard | 20,505 |
| u_core.u_cfg | rhn_cfg | 16,977 |
| u_reset_sync | rhn_reset_sync | 5 |
| u_core, top | rhn_core, rhn_top_dmt | 1 |
| total | | 416,434 |

About 30,000 cells route in an hour, so a layout run is kept near 40,000 cells. No reduced size brings the whole
block there. The tracker can shrink to 32 entries (the least that its pools allow), but `rhn_flow` keeps its
per-entry tables at 64 entries whatever `NumEntries` is, and the filter sets sit in RAM macros, so 32 entries
remove only about a sixth of the logic (369,200 generic gates before cell mapping at full size, 308,124 at 32
entries and 256 sets). `make pnr` therefore lays out each unit alone, at 32 entries and 256
filter sets, from the same flow configuration and SDC as the whole block (`make pnr VARIANT=dmt UNIT=name` runs
one unit). Every port of a unit takes the block's input and output delays, and its reset input is timed like any
other input. A run passes when every net is routed, the router reports no DRC violation, and no setup or hold
slack is negative at the slow (WC) or fast (BC) corner. `syn/check_pnr.py` reads these figures from the flow's
reports and fails on any of them, or on a report it cannot read.

`make gate VARIANT=dmt` (or `VARIANT=axi`) synthesizes the whole block at the same reduced sizes and checks the
netlist twice. Icarus starts the netlist from X with the ASAP7 cell models and the behavioral RAM models, holds
reset for eight cycles, raises both links and reads one register. Every valid, credit, link-up, ready and
interrupt output must be known from the second cycle of reset on and low while reset is asserted. The AXI
wlast and burst fields must be known whenever their valid is asserted, and the register read must return known
data. The smoke test of the top-level testbench then runs in Verilator on the netlist flattened from the cells'
Liberty functions, with every flop started from a random value and the macros replaced by their behavioral
models. A netlist, macro model, cell library or port width that is missing or does not match fails the check,
as does a missing PASS line. `make -f dv/gate/gate.mk VARIANT=axi run` repeats both checks on a netlist that is
already there.

## Known issues

See doc/known_issues.rst.
