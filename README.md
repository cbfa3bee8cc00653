# Rimini-IOCB

Rimini-IOCB is an I/O-coherent bridge in SystemVerilog. It takes ordered DMA
writes, reads and atomics from a 512-bit AXI5 subordinate port and performs
them in a coherent mesh through a credit-based port, at up to one 64-byte line
per cycle. Writes acquire ownership of their lines in parallel and are
committed into the owned lines in stream order. The bridge answers snoops,
keeps its line storage under SECDED and fences a stream on a fabric error.

```
 AXI AW/W ──► rim_axi_in ──► rim_trk ◄──► rim_order ──► B
 AXI AR   ──►     │             │  ▲          │
                  ▼             ▼  │          ▼
               rim_lbuf ◄──► rim_req     rim_rd ──► R
                  ▲  ▲          │  ▲        ▲
                  │  └─ rim_atom│  │        │
                  │             ▼  │        │
               rim_snp ◄──── rim_link ◄──► mesh REQ/RSP/SNP/DAT
                                 │
               rim_ras ◄─────────┘ (errors from every unit) ──► APB, irq
```

## Builds

| build | file list | AXI and DAT data | trackers | streams |
|---|---|---|---|---|
| Large | `rtl/rim_large.f` | 512 bits | 256 | 64 |
| Small | `rtl/rim_small.f` | 256 bits | 64 | 16 |
| Reduced | `rtl/rim_reduced.f` | 256 bits | 32 | 8 |

Large and Small are the builds that ship. The reduced build has half the
trackers, streams and burst records of the Small build, so that rim_lbuf and
the other units that scale with them can be laid out whole. It
has no performance target. `doc/overview.rst` gives every parameter of the
three builds.

The file list selects the build's configuration package. `rtl/rim_checkers.f`
adds the bound assertion checkers and `rtl/common/rim_common_sim.f` the
simulation models of the ASAP7 register-file macros.

## Features

- Writes of every ordering class (ordered, relaxed, ID-ordered), reads and
  AXI5 atomics (AtomicStore, AtomicLoad, AtomicSwap, AtomicCompare) from one
  AXI5 port, with 4 KB, burst and atomic checks answered with SLVERR.
- Ownership of many lines acquired in parallel, commit in stream order,
  B only once a write is visible, R in per-ID order.
- Snoops answered within 16 cycles and never behind requests, held lines
  released and committed lines supplied, escalation to WritePtl after four
  losses.
- Retry and credit grants per home, tag generations with late-response
  handling, programmable completion timeouts.
- SECDED on every 64 bits of the line buffer, corrected and uncorrectable
  row reads counted exactly, poison per 64 bits in both directions.
- Per-stream fences on fabric errors, a first-error log with overflow, and
  a drain and reset of the link on parity and protocol errors, all through
  APB4 registers and one interrupt (`sw/rim_regs.h`).

## What works today

- All ten units are connected in `rim_top`. The three builds pass lint
  (`make lint`) and the Yosys elaboration checks (`make elab`), which also
  fail on an undefined value that reaches logic.
- Every unit has a self-checking unit testbench, and those pass
  (`make test-unit`). Every test runs from random initial values with its
  own seed.
- In both builds every feature above is tested at the top level against a
  transaction-level reference model, with a directory home model, CPU
  agents, snoops, retries, errors, ECC flips and resets under traffic
  (`make test-top-large`, `make test-top-small`). Every test of both lists
  passes except the ones in `dv/cases/known_failures.txt`.
- `make coverage`, `make formal` (ten SymbiYosys proofs, nine proved and one
  bounded) and `make mutants` (30 planted faults) run in CI, and the two
  rumur protocol models pass (`make model`, outside CI).
- The synthesized Small `rim_top` of 924e87f passes the eight tests of
  `make test-netlist-top`, among them the four late-grant tests, and
  `make test-netlist-top-reset`. rim_ras, rim_link, rim_atom, rim_axi_in,
  rim_snp and rim_req (Small), and the line buffer bank rim_lbuf_bank with
  its 15 register-file macros and rim_order (reduced build), pass
  `make pnr`, with every net routed, no DRC violation and positive setup
  and hold slack at both corners. Their routed netlists pass their unit
  tests (`make test-netlist`), except rim_order's, whose testbench reads
  internal registers, and their reset test (`make test-netlist-reset`).
  The rim_link, rim_axi_in and rim_req layouts read the landed logic of
  their units (08f5dcb, 9370c32 and ee1e438). The rim_ras, rim_atom,
  rim_snp and rim_order layouts read earlier RTL of their units.
- Every unit of both builds is synthesized from its landed RTL, and both
  builds are timed across their units from the unit netlists
  (`make sta-bottom-up`), which also times the release of the reset from
  the synchronizer through the reset stage of each unit.

The bridge is not yet at release. The release of each unit's reset misses
its budget by 10.9 ps at the fast corner, the reduced rim_trk and rim_rd are
not laid out, and every failing test and missed target is in the
known-issues list (`doc/known_issues.rst`).

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| Large, one stream of 4 KB ordered full-line writes | 0.9 lines per cycle | 0.992 | `make test-top-large` (test_throughput_ordered) |
| Large, the same with 5% of held lines snooped | 0.7 lines per cycle | 0.953, no ordering violation | `make test-top-large` (test_throughput_snooped) |
| Large, unloaded AR to REQ flit | 4 cycles | 4 | `make test-top-large` (test_read_latency) |
| Large, unloaded DAT flit to first R beat | 4 cycles | 4 | `make test-top-large` (test_read_latency) |
| Large, AR to REQ flit under full write load | none | 9 | `make test-top-large` (test_read_latency_loaded) |
| Large, NDERR to the stream's fence, polled over APB | 32 cycles | at most 5 | `make test-top-large` (test_fence_target) |
| Small, NDERR to the stream's fence, polled over APB | 32 cycles | at most 6 | `make test-top-small` (test_fence_target) |
| Large, rate 1,000 to 2,000 cycles after a fence clear | 0.9 lines per cycle | 0.997 | `make test-top-large` (test_fence_target) |
| Small, rate 1,000 to 2,000 cycles after a fence clear, as a share of the same traffic's rate without a fence | 0.9 | 1.005 (0.393 against 0.391 lines per cycle) | `make test-top-small` (test_fence_target) |
| Small, one stream of 4 KB ordered full-line writes | none | 0.423 lines per cycle | `make test-top-small` (test_throughput_ordered) |
| Small, unloaded AR to REQ flit | 4 cycles | 4 | `make test-top-small` (test_read_latency) |
| Small, unloaded DAT flit to first R beat | 4 cycles | 4 | `make test-top-small` (test_read_latency) |

| figure | target | measured | make target |
|---|---|---|---|
| lines of the design | 90% | 99.9% (3,758 of 3,760) | `make coverage` |
| branches of the design | 90% | 99.7% (1,326 of 1,330) | `make coverage` |
| cover points of the test plan | all | 168 of 168 | `make coverage` |

Synthesis on ASAP7 at 360 MHz, before placement, setup at the slow corner
and hold at the fast corner, with `rim_top` timed from the netlists of its
ten unit runs (`make sta-bottom-up`):

| build | RTL commit | `rim_top` cells | area (µm²) | worst setup slack (ps) | worst hold slack (ps) | worst unit run, setup slack (ps) |
|---|---|---|---|---|---|---|
| Small | d962c10 | 458,959 | 63,362 | 630.3 | 4.5 | rim_req, 763.8 |
| Large | d962c10 | 1,544,202 | 200,577 | 272.9 | 13.7 | rim_order, 170.4 |

The cells and area are the sums of the unit runs (`make synth`) and the
glue, and each unit run read a commit whose RTL of that unit equals the
landed one. The release of the reset from the synchronizer to the ten unit
reset stages meets recovery with 2,677.4 ps and removal with 39.5 ps in both
builds, but each stage releases its unit 10.9 ps earlier at the fast corner
than the unit constraints assume, a miss of the reset budget and the only
check of `make sta-bottom-up` that fails. `doc/implementation.rst` gives
every synthesis and layout run.

## Documents

The user guide is in `doc/`, starting at `doc/index.rst`: the specification,
the ports and registers (`doc/interface.rst`), the protocol models,
verification, how to run every check (`doc/running.rst`), synthesis and
layout (`doc/implementation.rst`), the design review table and the known
issues.
