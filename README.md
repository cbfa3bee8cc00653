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
- The synthesized Small `rim_top` passes the four tests of
  `make test-netlist-top` and the reset test of `make test-netlist-top-reset`
  (outside CI). Four other tests failed on that netlist and passed on the
  RTL. Their cause, a field of the rim_trk tracker view that the RTL read
  before writing it, is fixed, and a netlist of the fixed RTL has not yet
  been tested, as the known-issues list gives. rim_ras passes `make pnr`, and the other units
  are not yet laid out (see Layout).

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

The 360 MHz ASAP7 target is measured after synthesis, as given below, and
after layout for rim_ras and, up to global routing, rim_link, as the layout
section gives.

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

The 360 MHz ASAP7 target is measured after synthesis for each unit, and after
layout only for the units in the layout table below.

## Synthesis

`make synth` synthesizes the units of a build one at a time, or `rim_top` as a
whole, with the stock OpenROAD flow scripts on ASAP7, and times each netlist
with OpenSTA. It is not part of CI. You need the flow scripts installed and
`FLOW_HOME` set to their `flow` folder. Every run uses `syn/config.mk` and
`syn/constraints.sdc`, and the flow output goes to `build/synth`.
`SYNTH_BUILDS` (default `small`) and `SYNTH_UNITS` (default the ten units)
select the runs, for example `make synth SYNTH_BUILDS=large SYNTH_UNITS="snp top"`.

| constraint | value |
|---|---|
| clock on `clk` | 2.78 ns (360 MHz) |
| maximum input and output delay | 556 ps, a fifth of the cycle |
| minimum input and output delay | 56 ps |
| setup check | slow corner (WC, the SS libraries) |
| hold check | fast corner (BC, the FF libraries) |

The units with arrays behind the RAM wrapper (rim_lbuf, rim_trk, rim_rd,
rim_atom) and `rim_top` are built with `UseMacros` set, so those arrays use
the PDK's fakeregfile macros. The flow refuses any other inferred array over
4,096 bits. Storage that is read in parallel, such as the rim_snp line CAM,
the rim_lbuf queues and the rim_rd tracker and record fields, is therefore
written as one register per entry. `make synth-arrays` runs Yosys on each
selected unit and lists every inferred array, so you can find one over the
limit in minutes instead of at the end of a long run. An unpacked array that
a loop writes entry by entry becomes an array with one write port per entry,
and Yosys's write port priority pass did not finish in 30 minutes on the 256
ports of such an array in the Large build. Per-entry storage of that kind is
therefore written as a packed array, as the rim_req retry list links are.

### Hierarchical synthesis of rim_top

Set `SYNTH_HIERARCHICAL=1` on the command line to keep every module larger
than the platform's `SYNTH_MINIMUM_KEEP_SIZE` (1,000 NAND2 areas on ASAP7) as
its own netlist module, for example
`make synth SYNTH_UNITS=top SYNTH_HIERARCHICAL=1`. Yosys and ABC then map each
kept module on its own, which takes about half the time of one flat
`rim_top`. The timing still reads the whole netlist, so every path between
units is timed against the real ports. Logic is not optimized across a kept
boundary, so the hierarchical netlist is larger and its paths between units
are longer. The default is 0, a flat netlist. The Small `rim_top` row below
comes from a hierarchical run.

| Small rim_top | flat | hierarchical |
|---|---|---|
| RTL commit | 14a38f8 | 723f856 |
| Yosys and ABC time | 2 h 6 min | 1 h 35 min, on one core of a loaded machine |
| Yosys peak memory | 2 GB | 1.6 GB |

An earlier hierarchical run of 6cec47a on a quieter machine took 58 minutes
in Yosys and ABC and 66 minutes for the whole `make synth`, with a peak of
2.8 GB in the hold repair. The flat run gave 429,747 cells, 60,063 µm², a
setup slack of 600 ps and a hold slack of -2 ps. The hierarchical run of
723f856 is the `rim_top` row of the table below. It has 10% more cells and a
smaller setup slack, but the two runs also read different RTL, so only the
run time and memory compare directly.

### Timing and hold repair

The timing is taken on the synthesized netlist, before placement, with an
ideal clock and no wire load. Paths from `rst_n` and the recovery and removal
checks are left out, because the reset net gets its buffer tree only in
layout. A unit's worst path is often an input-to-output path timed against
the port delays, so only the `rim_top` runs time the paths between units
against the real ports.

After OpenSTA, `make synth` (and `make synth-timing` on its own) runs
`syn/hold_repair.tcl`, which loads the netlist into OpenROAD and runs the
flow's hold repair (`repair_timing -hold`) at the fast corner with the ideal
clock. The layout flow takes the same step after clock tree synthesis. The
repaired netlist is not written out. The table gives the hold slack before
and after the repair and the number of buffers it inserted, and a run that
closes hold only after the repair is reported as met after hold repair.

A register that drives a register-file macro pin with no logic between them
is the weakest hold path before layout. The fakeregfile Liberty models give
every input pin a hold time of 50 ps at any slew, and one model serves both
corners, while an ASAP7 flop's clock-to-output delay at the fast corner is
close to that. The flat Small `rim_top` missed hold on such a path, from a
rim_axi_in operand register into a rim_atom operand macro. No RTL
change that synthesis keeps can add delay to that wire, and a timing
exception would hide a real check, so the hold repair is the fix. In the
hierarchical netlist the same path meets hold by 12.7 ps, only because the
kept rim_axi_in boundary leaves a buffer on the operand output. The hold
repair found no violation to fix there, so it has not yet been seen closing
the flat miss on the full netlist.

`syn/report.py` prints the table below from the reports, with the commit
whose RTL each run read, and fails on a missing report or an unparsed line.

| unit | build | RTL commit | cells | area (µm²) | worst setup slack (ps) | worst hold slack (ps) | hold slack after hold repair (ps) |
|---|---|---|---|---|---|---|---|
| rim_top | Small | 723f856 | 470,802 | 64,549 | 145.0 | 2.6 | 2.6, 0 buffers |
| rim_ras | Small | 4a26940 | 2,000 | 266 | 1,271 | 34.9 | 34.9, 0 buffers |
| rim_link | Small | 4a26940 | 11,888 | 1,698 | 1,239 | 34.9 | 34.9, 0 buffers |
| rim_snp | Small | 4a26940 | 32,922 | 4,225 | 1,084 | 40.4 | 40.4, 0 buffers |
| rim_axi_in | Small | 4a26940 | 22,993 | 3,319 | 816 | 35.2 | 35.2, 0 buffers |
| rim_atom | Small | 4a26940 | 31,231 | 5,452 | 1,206 | 5.6 | 5.6, 0 buffers |
| rim_req | Small | 9dab6fc | 31,147 | 3,481 | 605 | 35.2 | 35.2, 0 buffers |
| rim_order | Small | 9dab6fc | 75,766 | 9,198 | 310 | 36.9 | 36.9, 0 buffers |
| rim_rd | Small | a858369 | 86,345 | 11,890 | 1,164 | 4.5 | 4.5, 0 buffers |
| rim_trk | Small | not measured | | | | | |
| rim_lbuf | Small | not measured | | | | | |
| rim_ras | Large | d98b7d8 | 2,375 | 327 | 1,275 | 37 | not run |
| rim_link | Large | d98b7d8 | 13,722 | 2,152 | 1,144 | 35 | not run |
| rim_atom | Large | d98b7d8 | 36,442 | 7,685 | 778 | 6 | not run |
| rim_axi_in | Large | d98b7d8 | 27,825 | 3,986 | 783 | 36 | not run |
| rim_snp | Large | d98b7d8 | 124,675 | 15,928 | 912 | 40 | not run |
| rim_lbuf | Large | d98b7d8 | 110,238 | 21,812 | 908 | 21 | not run |
| rim_rd | Large | 6cec47a | 304,832 | 41,020 | 934 | 13 | not run |

The area includes the register-file macros. Each Small row names the commit
that was checked out for its run. 4a26940 carries the RTL of 6cec47a, 9dab6fc
adds the rim_lbuf fix of b01c4cd, and a858369 changes no RTL.
Later commits have changed rim_trk, rim_link, rim_ras, rim_req and rim_lbuf
and added declarations to the common package, so the unit rows of rim_link,
rim_ras, rim_req and rim_lbuf read older RTL than the landed one. The
`rim_top` row reads 723f856, which differs from the landed RTL only in the
rim_lbuf handling of an uncorrectable byte mask, the RAM wrapper's 32-row
mapping, which the Small build does not use, and the removed rim_list.

The Large rows predate the hold repair step. The Large rows of d98b7d8 hold
for the landed rim_atom, rim_axi_in and rim_snp, whose RTL has not
changed since. The landed rim_lbuf (the count of corrected words), rim_ras
(the parked tracker registers) and rim_link differ from that RTL, and their
rows have not been measured again. The RTL of the Large rim_rd row differs
from the landed RTL only by new declarations in the common package.

The Large rim_order, rim_trk and rim_req and the Large `rim_top` have no row,
because their runs did not finish within the time that was given to them on
a machine shared with simulation and layout runs (a load of about 25 on
eight cores). The table below gives each Large run of the landed RTL with
its elapsed time and the peak memory of its largest process. The rim_order,
rim_trk and `rim_top` runs used hierarchical synthesis.

| run | elapsed | peak memory | where it ended |
|---|---|---|---|
| rim_rd | 1 h 28 min | 1.5 GB | finished, with 96% of the synthesis CPU time in ABC |
| rim_req | 1 h 26 min | 0.7 GB | stopped in ABC, after 1 h 21 min on the 166,161 gates of the flat unit, when the time set aside for the runs was up |
| rim_order | 1 h 28 min | 2.7 GB | killed from outside the flow after 1 h 15 min of synthesis, in ABC on rim_order_streams with rim_order_trackers still to map, in the minute in which the machine ran out of memory |
| rim_trk | 20 min | 2.7 GB | stopped in elaboration, to leave the cores to the other runs |
| `rim_top` | 1 h 33 min | 5.8 GB | stopped after 17 min of elaboration and 1 h 16 min of synthesis, in the optimization after the generic techmap and before any cell mapping, with its memory still growing |

The `rim_top` row times every path between units. Its worst setup path runs
over 52 cells from a rim_order tracker register (`read_q`) into a rim_trk
response register (`trk_req_retry`). Its worst hold path runs from a rim_trk
select register straight into the read address of a rim_trk information
macro. `make synth-arrays` finds no inferred
array over the limit in any unit of either build. On the Large build the
longest check is rim_trk's, at about ten minutes.

### Reduced build

`make synth SYNTH_BUILDS=reduced` synthesizes the units of the reduced build,
which exists so that the units that grow with the tracker, stream and record
counts fit one layout run. rim_lbuf does not shrink with them. Its fill,
write-back, snoop and W piece queues hold whole lines at the same depths in
every build, and of the reduced rim_lbuf's 12,808 flops they hold 10,018.
`SYNTH_UNITS=lbuf_bank` synthesizes its bank alone, with the register-file
macros, as the smallest unit that holds the line buffer. rim_rd also stays
above the 35,000 cells of one layout run. Half of its 7,338 flops are its
visit queue, line registers and R data, which keep their size in every build
with 256-bit data, and the other half are per-tracker and per-record fields.

| unit | RTL commit | cells | area (µm²) | register-file macros | worst setup slack (ps) | worst hold slack (ps) | hold slack after hold repair (ps) |
|---|---|---|---|---|---|---|---|
| rim_lbuf | ab72a58 | 69,379 | 11,125 | 15 `fakeregfile_32x46` | 833.7 | 16.9 | 16.9, 0 buffers |
| rim_lbuf_bank | 6aa085a | 40,667 | 6,904 | 15 `fakeregfile_32x46` | 966.4 | 20.8 | 20.8, 0 buffers |
| rim_order | d67d162 | 31,417 | 3,902 | 0 | 496.4 | 36.9 | 36.9, 0 buffers |
| rim_trk | 6aa085a | 49,701 | 5,783 | 1 `fakeregfile_32x46` | 927.7 | 2.6 | 2.6, 0 buffers |
| rim_rd | 0c86f5f | 53,022 | 7,246 | 3 `fakeregfile_32x46` | 1,199.6 | 4.5 | 4.5, 0 buffers |

The RTL of the units is the same in the commits named. `python3
syn/report.py build/synth reduced -- lbuf lbuf_bank order trk rd` prints the
table from the reports.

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
make pnr           # unit layout on ASAP7 (needs the OpenROAD flow scripts)
```

CI runs `.ci/run`, which calls `make ci` with half as many make jobs as the
machine has cores (`CI_JOBS` overrides it). That target runs `make lint`,
`make test`, `make elab`, `make formal` and `make mutants` side by side, and
`make coverage` once the tests are done. The tests are built once, with
coverage, and `make coverage` reads the data files that they leave.

## Layout

`make pnr` places and routes units of one build with the stock OpenROAD
flow scripts on ASAP7, outside CI. The bridge is well past 40,000 cells, so it
is laid out unit by unit, each unit at its full Small size or, where that is
too large, in the reduced build. Every run reads
the same `syn/config.mk` and `syn/constraints.sdc` as synthesis, with setup
and hold both checked at the slow (WC) and fast (BC) corners. `PNR_BUILD`
(default `small`) selects the build and `PNR_UNITS`
(default `ras link`) the units, and each run uses two cores
(`PNR_CORES`). The flow output goes to `build/pnr`, one log per unit, for
example `build/pnr/rim_small_link.log`.

The SDC times every input and output delay from the clock at one register of
the unit, the first edge-triggered register by name, instead of from the `clk`
port. The register on the far side of a port belongs to another unit, whose
clock tree the top-level tree balances to the same insertion delay, so it sees
the clock when the unit's own registers do. With an ideal clock, as in
synthesis, the reference register sees the clock at the port, so synthesis
times the budgets given above.

After the flow, `syn/pnr_check.tcl` times the routed netlist with its
extracted parasitics and propagated clock at both corners, with the reset
recovery and removal checks on, counts the signal nets that have no routed
wire and writes the clock tree's insertion delay at each corner.
`syn/pnr_summary.py` then prints the table from those reports and the flow's
metrics. A run passes with every net routed, no DRC violation left by the
detailed router, and no negative setup or hold slack at either corner. The
script fails on a missing report, an unparsed line or a miss.

| unit | build | RTL commit | cells | area (µm²) | utilization | setup WC (ps) | hold WC (ps) | setup BC (ps) | hold BC (ps) | unrouted nets | DRC | make target |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| rim_ras | Small | 723f856 | 2,812 | 318 | 48% | 994.6 | 51.9 | 1,358.6 | 38.7 | 0 | 0 | `make pnr PNR_UNITS=ras` |

`syn/pnr_summary.py` prints each row with the commit whose RTL the run read,
which `make pnr` records. The cell count includes tap, tie, clock and repair
buffer cells and leaves out the filler cells. rim_link is laid out at 22%
core utilization, so that its 3,402 pins fit on the die edge, and every other
unit at 40%. The runs in these tables used three cores (`PNR_CORES=3`).

Hold is repaired to a margin of 20 ps after clock tree synthesis and after
global routing (`HOLD_SLACK_MARGIN` in `syn/config.mk`). The fakeregfile
models give every input pin a 50 ps hold time, and a repair to zero slack
left a rim_atom operand pin 3.7 ps short at the fast corner once the global
routes were laid again after the repair. The rim_ras and rim_atom runs
predate the margin.

The other runs have no routed figures yet. The table gives where each one
stands and its figures after global routing, timed with the global routes'
estimated parasitics and the propagated clock.

| unit | build | RTL commit | cells after synthesis | register-file macros | setup WC after global routing (ps) | worst hold after global routing (ps) | where the run stands |
|---|---|---|---|---|---|---|---|
| rim_link | Small | 723f856 | 11,955 | 0 | 827.3 | 25.1 | detailed routing was killed by the out-of-memory killer in its second pass, when the machine ran out of memory |
| rim_atom | Small | 8257d90, the RTL of 723f856 | 31,231 | 5 | 677.5 | -3.7 | detailed routing was stopped in its fourth pass, with 421 violations left, when the time for the run was up |
| rim_lbuf_bank | reduced | | 40,667 | 15 | | | not started |
| rim_order | reduced | | 31,417 | 0 | | | not started |
| rim_axi_in | Small | | 22,993 | 0 | | | not started |
| rim_req | Small | | 31,147 | 0 | | | not started |
| rim_snp | Small | | 32,922 | 0 | | | not started |

`make pnr PNR_UNITS=link` resumes rim_link at detailed routing, because the
flow keeps the results of the steps before it. Its detailed routing took 6.6
GB and rim_atom's takes 10 GB, so a run needs that much memory free beside
everything else on the machine. rim_lbuf, rim_order, rim_trk and rim_rd are
too large to lay out whole at the Small size, so they are laid out in the
reduced build (`make pnr PNR_BUILD=reduced PNR_UNITS=order`). rim_lbuf stays
too large in every build, and its register-file macros are laid out with its
bank (`PNR_UNITS=lbuf_bank`). The synthesis section gives the reduced sizes
and the Small sizes of rim_order, rim_trk and rim_rd.

The netlist tests run on the units that `make pnr` laid out, on both the
synthesized netlist and the routed one, and a target fails when either
netlist is missing. `make test-netlist` runs the unit's own testbench in
Verilator with the test list of the unit's own test target, with the ASAP7
cell models and the macro models in `rtl/common/models`.
`make test-netlist-reset` starts from unknown flops in Icarus and checks that
every control output is known after the reset. The rows without a routed
netlist come from earlier runs on the synthesized netlist alone.

| unit | netlists | RTL commit | `make test-netlist` | `make test-netlist-reset` |
|---|---|---|---|---|
| rim_ras | synthesized and routed | 723f856 | 8 of 8 pass on each netlist | passes on each netlist |
| rim_link | synthesized | before 723f856 | 12 of 12 pass | passes |
| rim_axi_in | synthesized | before 723f856 | 1 of 1 passes | passes |
| rim_req | synthesized | before 723f856 | 1 of 1 passes | passes |
| rim_atom | synthesized | before 723f856 | 1 of 1 passes | passes |
| rim_snp | synthesized | before 723f856 | 1 of 1 passes | passes |

The whole bridge is too large to lay out, so its netlist tests run on the
synthesized Small `rim_top` that `make synth SYNTH_BUILDS=small
SYNTH_UNITS=top SYNTH_HIERARCHICAL=1` leaves in `build/synth`. `NETLIST_TOP`
names another netlist file. Both targets fail when the netlist is missing.
Verilator does not finish this netlist with a model instance per cell, so
`make test-netlist-top` first writes every standard cell as the function of
its Liberty file, checks that logic against the stock cell models in Icarus
and keeps each netlist module apart.

| target | test | Small rim_top, synthesized |
|---|---|---|
| `make test-netlist-top` | test_smoke_write, test_read_latency, test_write_after_reset and test_atomics of the top-level testbench in Verilator, with the Liberty logic of the cells and the macro models, without the bound checkers, the cover modules and the line buffer bit flips | 4 of 4 pass, read latency 4 and 4 cycles as on the RTL |
| `make test-netlist-top-reset` | from unknown flops in Icarus, the outputs of the hardware reset table low through the reset and known for 32 cycles after it | passes |

The netlist tested read the RTL of 723f856 and holds 470,782 standard cells.
On the shared eight-core machine, `make test-netlist-top` spent 562 s in
Verilator at 3.6 GB and 1,762 s compiling with two jobs, and its four tests
ran in 29 s. The other 56 Small tests that flip no line buffer bits ran once
on the same build. 52 pass, and 4 fail on the netlist while passing on the
RTL, all on the CompAck that answers a late grant, as the known-issues list
gives.

`doc/verification.rst` describes both tests, and the known-issues list holds
every unit and check that has not been run.

## Documents

The user guide is in `doc/`, starting at `doc/index.rst`: the specification,
the ports and registers (`doc/interface.rst`), the protocol models, the
design review table, verification and the known issues. The register header
for software is `sw/rim_regs.h`.
