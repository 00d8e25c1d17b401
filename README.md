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

- Link-layer credits on every channel, with a link-up handshake per port.
- Tracker allocation with a victim reserve, a walker pool and a general pool; RetryAck and PCrdGrant on a
  separate response lane, with requester queues per class.
- A per-line CAM that keeps one live transaction per line and queues later arrivals in order.
- A four-bank snoop filter over one-port RAM macros, with victim choice, back-invalidation and a set walker.
- The ten reads of the specification with combined and separate responses, direct memory transfer (dmt) and
  forwarding snoops with all four outcomes; writebacks, evictions, WriteUnique, WriteNoSnp and cache maintenance.
- APB registers for DCT and DMT enables, domain exit, way disable, quiesce, status, error log and interrupt.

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

The test commands, also run by continuous integration (`.ci/run`):

```
make lint test elab mutants VARIANT=dmt JOBS=$(nproc)
make test VARIANT=axi JOBS=$(nproc)
```

`make lint` and `make elab` cover both tops in one run. `make test` builds the top-level testbench for the
variant given and runs its tests `JOBS` at a time.

| command | does |
|---|---|
| make lint | Verilator -Wall and slang on each shipped build |
| make test VARIANT=dmt SEED=7 | unit testbenches and every top-level test of the dmt variant |
| make test VARIANT=axi TEST=name | one top-level test against `rhn_top_axi` and its AXI4 memory model |
| make elab | Yosys reads the whole design: no latch, loop, undriven or multiply driven net |
| make mutants | planted faults of the drawn shares, each on a copy of the tree |
| make formal | SymbiYosys proofs at reduced sizes, then the same properties as SVA under Verilator |
| make coverage | line, branch and cover-point coverage over the top-level tests |
| make synth | full-size synthesis through the OpenROAD flow, timed before placement |
| make model | both rumur models (outside continuous integration) |

## Results

| figure | target | measured | make target |
|---|---|---|---|
| request in to memory read or forwarding snoop out, unloaded | at most 8 cycles | 8 cycles | make test VARIANT=dmt TEST=latency |
| sustained throughput, line transactions a cycle | at least 0.45 | 0.464 (seeds 2 and 3: 0.468, 0.464) | make test VARIANT=dmt TEST=throughput |
| domain exit of a cluster holding 4,000 lines | within 20,000 cycles | 19,593 to 19,929 cycles (seeds 1 to 3) | make test VARIANT=dmt TEST=domain_exit_under_load |
| other requesters during the exit | at least 70% of the sustained figure | 71 to 72% | make test VARIANT=dmt TEST=domain_exit_under_load |
| line and branch coverage | 90% each | 97.0% lines, 96.7% branches (cfg branches 89.8%) | make coverage |
| full-size synthesis, rhn_top_dmt, slow corner before placement | no negative slack at 360 MHz | 405,484 cells, 24 macros, worst slack +941 ps | make synth VARIANT=dmt |
| full-size synthesis, rhn_top_axi | no negative slack at 360 MHz | 387,835 cells, 24 macros, worst slack +956 ps | make synth VARIANT=axi |

The throughput, exit and latency figures come from the dmt testbench. The synthesis figures were taken on the
RTL before the last changes to rhn_flow, rhn_cfg and rhn_ingress and have no wire delay. The coverage figure is
from one run before the RetryAck queue was added to rhn_ingress. ``make pnr`` has not been run; its reduced
sizes (64 entries, 256 filter sets) are set in syn/syn.mk and are not yet measured.

The rumur models run by ``make model`` check 2,632,375 states (message protocol) and 215,019 states (filter
pipeline) with no error.

## Known issues

See doc/known_issues.rst.
