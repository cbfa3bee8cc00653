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
the other units that scale with them can be laid out whole (see Layout). It
has no performance target. `doc/overview.rst` gives every parameter of the
three builds.

The file list selects the build's configuration package. `rtl/rim_checkers.f`
adds the bound assertion checkers and `rtl/common/rim_common_sim.f` the
simulation models of the ASAP7 register-file macros.

## What works today

- All ten units are built and connected in `rim_top`. The three builds pass
  Verilator `-Wall` and slang lint (`make lint`) and the Yosys elaboration
  checks (`make elab`).
- Every unit has a self-checking unit testbench, and those pass
  (`make test-unit`).
- In both builds, writes of every ordering class, reads and atomics go through
  every unit to the mesh model and back to B and R, with snoops, retries,
  credit grants, escalation, NDERR fences, timeouts, poison, ECC errors found
  by every reader of the line buffer, and the link drain and reset
  (`make test-top-large`, `make test-top-small`). test_random_stress mixes
  every feature at random in one run. Every test of both top-level lists
  passes except the ones named in `dv/cases/known_failures.txt`, which the
  known-issues list describes.
- The reduced build passes its top-level list of 61 tests, the RAM wrapper
  test of its 32-row macros and the line buffer testbench with and without
  the macro models (`make test-reduced`, outside CI).
- `make coverage` reports line, branch and cover-point coverage of the
  design from the same test runs, and `make formal` runs ten SymbiYosys
  proofs on rim_order, rim_snp, the tracker allocator, the FIFOs and the line
  buffer queue. Nine are proved and one is bounded.
- 29 of the 30 mutants in the table are killed or proved equivalent
  (`make mutants`). One survives and is listed. The rows of rim_trk,
  M32 among them, were run again on the landed rim_trk, and the rows of the
  other units come from the last full run.
- The two rumur protocol models pass (`make model`, outside CI).
- The synthesized Small `rim_top` of 924e87f passes the eight tests of
  `make test-netlist-top`, among them the four late-grant tests that failed
  on the netlist of older RTL, and the reset test of
  `make test-netlist-top-reset` (outside CI). rim_ras passes `make pnr`, and
  the other units are not yet laid out (see Layout).

The bridge is not yet at release. What does not work yet, every failing test
and every missed target is in the known-issues list in
`doc/known_issues.rst`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| Large, one stream of 4 KB ordered full-line writes | 0.9 lines per cycle | 0.998 | `make test-top-large` (test_throughput_ordered) |
| Large, the same with 5% of held lines snooped | 0.7 lines per cycle | 0.950, no ordering violation | `make test-top-large` (test_throughput_snooped) |
| Large, unloaded AR to REQ flit | 4 cycles | 4 | `make test-top-large` (test_read_latency) |
| Large, unloaded DAT flit to first R beat | 4 cycles | 4 | `make test-top-large` (test_read_latency) |
| Large, AR to REQ flit under full write load | none | 8 | `make test-top-large` (test_read_latency_loaded) |
| Large, NDERR to the stream's fence, polled over APB | 32 cycles | at most 5 | `make test-top-large` (test_fence_target) |
| Small, NDERR to the stream's fence, polled over APB | 32 cycles | at most 6 | `make test-top-small` (test_fence_target) |
| Large, rate 1,000 to 2,000 cycles after a fence clear | 0.9 lines per cycle | 0.998 | `make test-top-large` (test_fence_target) |
| Small, rate 1,000 to 2,000 cycles after a fence clear, as a share of the same traffic's rate without a fence | 0.9 | 1.005 (0.391 against 0.389 lines per cycle) | `make test-top-small` (test_fence_target) |
| Small, one stream of 4 KB ordered full-line writes | none | 0.424 lines per cycle | `make test-top-small` (test_throughput_ordered) |
| Small, unloaded AR to REQ flit | 4 cycles | 4 | `make test-top-small` (test_read_latency) |
| Small, unloaded DAT flit to first R beat | 4 cycles | 4 | `make test-top-small` (test_read_latency) |

The 360 MHz ASAP7 target is measured after synthesis and, for rim_ras, after
layout, as the Synthesis and Layout sections below give.

## Coverage

`make coverage` merges the line, branch and cover-point data that every
test of `make test` leaves, in both builds. The checkers and the simulation
models of the register-file macros are not counted. `doc/verification.rst`
says what a line and a branch are and gives the figures per unit.

| figure | target | measured | make target |
|---|---|---|---|
| lines of the design | 90% | 99.9% (3,537 of 3,541) | `make coverage` |
| branches of the design | 90% | 99.6% (1,294 of 1,299) | `make coverage` |
| cover points of the test plan | all | 167 of 167 | `make coverage` |

## CI time

`.ci/run` from a clean clone with an empty HOME passed in 1,104 s (18.4
minutes) on this eight-core machine, while a layout run and a synthesis run
at low priority used part of it. It ran `make ci` with four make jobs, each
Verilator build with two. The longest steps were the Large top-level
testbench build (605 s) and its test list (892 s).

The last full run, from a clean clone of c156126 on the same machine with
nothing else running, passed in 1,246 s (20.8 minutes). It now also lints
and elaborates the reduced build. The Large top-level list of 94 tests took
929 s after a build of 586 s.

Limited to two cores with `taskset -c 0,1`, `.ci/run` from a clean clone of
6cec47a with an empty HOME passed in 4,172 s (69.5 minutes), within the
120-minute limit. It then runs `make ci` with one make job. The 30 mutants
took about 21 minutes, the Large top-level testbench build 795 s and the
Small one 222 s. The other six cores were busy with synthesis, layout and
simulation during that run.

## Synthesis

`make synth` synthesizes the units of a build one at a time, or `rim_top` as a
whole, with the stock OpenROAD flow scripts on ASAP7, and times each netlist
with OpenSTA at 360 MHz, setup at the slow corner and hold at the fast corner.
`make sta-bottom-up` times `rim_top` from the netlists of the unit runs and a
netlist of the top's glue (`make synth-top-blackbox`). None of these runs in
CI. You need the flow scripts installed and `FLOW_HOME` set to their `flow`
folder. `SYNTH_BUILDS` (default `small`) and `SYNTH_UNITS` (default the ten
units) select the runs, for example
`make synth SYNTH_BUILDS=large SYNTH_UNITS="snp top"`.

| build | `rim_top` RTL commit | `rim_top` cells | area (µm²) | worst setup slack (ps) | worst hold slack (ps) | worst unit, setup slack (ps) |
|---|---|---|---|---|---|---|
| Small | 924e87f | 472,908 | 64,780 | 105.2 | 2.6 | rim_order, 310 (9dab6fc) |
| Large | | not synthesized | | | | rim_atom, 778 (d98b7d8) |

The Small `rim_top` figures come from a hierarchical run of the whole top
(`make synth SYNTH_UNITS=top SYNTH_HIERARCHICAL=1`), before placement, with an
ideal clock. Its worst setup path runs from rim_order into rim_trk. The worst
unit is the unit run with the smallest setup slack, and some unit runs read
older RTL. `doc/implementation.rst` gives the configuration, the constraints,
every run of the three builds with the commit whose RTL it read, the run
times and memory, and the timing of the paths between units.

## Running

You need Verilator 5.052, slang, Verible, Yosys with `read_slang`, and
SymbiYosys with Yices for the proofs.

```
make lint          # Verilator -Wall and slang on the three builds
make -j4 test      # unit and top-level tests of the Large and Small builds, built with coverage
make test-reduced  # top-level, RAM wrapper and line buffer tests of the reduced build, outside CI
make coverage      # line, branch and cover-point report of the last make test
make elab          # Yosys elaboration checks on the three builds
make formal        # the SymbiYosys proofs
make mutants       # the mutant table against the unit tests
make ci            # everything that CI runs
make model         # the rumur protocol models (needs the rumur package)
make regress       # test_random_stress on many seeds per build, outside CI
make synth         # synthesis and two-corner timing on ASAP7 (needs the OpenROAD flow scripts)
make synth-arrays  # inferred arrays over the flow's limit, with Yosys
make synth-top-blackbox  # the glue of rim_top, with the units as black boxes
make sta-bottom-up       # rim_top timed from the glue and the unit netlists
make pnr           # unit layout on ASAP7 (needs the OpenROAD flow scripts)
```

CI runs `.ci/run`, which calls `make ci` with half as many make jobs as the
machine has cores (`CI_JOBS` overrides it). That target runs `make lint`,
`make test`, `make elab`, `make formal` and `make mutants` side by side, and
`make coverage` once the tests are done. The tests are built once, with
coverage, and `make coverage` reads the data files that they leave.

## Layout

`make pnr` places and routes units of one build with the same flow,
configuration and constraints, outside CI. The bridge is well past 40,000
cells, so it is laid out unit by unit, each unit at its full Small size or,
where that is too large, in the reduced build. rim_ras passes at the Small
size. The other units are not yet laid out, and `doc/implementation.rst`
gives the layout table, where each run stands and the netlist tests.

The synthesized Small `rim_top` of 924e87f passes the eight tests of
`make test-netlist-top`, four of which answer a grant that arrives after its
request timed out, and the reset test of `make test-netlist-top-reset`.

## Documents

The user guide is in `doc/`, starting at `doc/index.rst`: the specification,
the ports and registers (`doc/interface.rst`), the protocol models, the
design review table, verification, synthesis and layout
(`doc/implementation.rst`) and the known issues. The register header
for software is `sw/rim_regs.h`.
