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

The file list selects the build's configuration package. `rtl/rim_checkers.f`
adds the bound assertion checkers and `rtl/common/rim_common_sim.f` the
simulation models of the ASAP7 register-file macros.

## What works today

- All ten units are built and connected in `rim_top`. Both builds pass
  Verilator `-Wall` and slang lint (`make lint`) and the Yosys elaboration
  checks (`make elab`).
- Every unit has a self-checking unit testbench, and those pass
  (`make test-unit`).
- In both builds, writes of every ordering class, reads and atomics go through
  every unit to the mesh model and back to B and R, with snoops, retries,
  credit grants, escalation, NDERR fences, timeouts, poison, ECC errors and
  the link drain and reset (`make test-top-large`, `make test-top-small`).
  Every test in both builds' top-level lists passes, apart from six
  design-gap tests that fail on gaps named in the known-issues list.
- 28 of the 30 mutants in the table are killed or proved equivalent
  (`make mutants`). Two survive and are listed.
- The two rumur protocol models pass (`make model`, outside CI).

What does not work yet, every failing test and every missed target is in the
known-issues list in `doc/known_issues.rst`.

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

No layout has been run, so the 360 MHz ASAP7 target is measured only after
synthesis, unit by unit, as given below.

## Coverage

`make coverage` merges the line, branch and cover-point data that every
test of `make test` leaves, in both builds. The checkers and the simulation
models of the register-file macros are not counted. `doc/verification.rst`
says what a line and a branch are and gives the figures per unit.

| figure | target | measured | make target |
|---|---|---|---|
| lines of the design | 90% | 99.9% (3,463 of 3,468) | `make coverage` |
| branches of the design | 90% | 99.5% (1,258 of 1,264) | `make coverage` |
| cover points of the test plan | all | 151 of 165, 14 listed as known misses | `make coverage` |

## CI time

The table gives times measured on a shared machine with 8 cores, where other
work kept the load average between 12 and 20, so they are well above what
an idle machine gives. Each Verilator build used two jobs.

| step | time |
|---|---|
| Large top-level testbench build, with coverage | 1,056 s and 1,261 s in two runs |
| Small top-level testbench build, with coverage | 565 s |
| Large top-level test list, two tests at a time | 483 s |
| Small top-level test list, two tests at a time | 127 s |
| Unit targets, two at a time | about 50 minutes, summed from runs made in parts |
| `make coverage` | 5 s |

`make test` was not timed in one piece, and neither was `.ci/run`. A run
limited to two cores was not made, so there is no two-core figure. No
simulated cycles were cut, because the builds take most of the time and
the longest top-level test runs for 139 s.

## Synthesis

`make synth` synthesizes the units one at a time with the stock OpenROAD flow
scripts on ASAP7 and times each netlist at the slow corner with OpenSTA. It is
not part of CI. You need the flow scripts installed and `FLOW_HOME` set to
their `flow` folder. Every run uses `syn/config.mk` and `syn/constraints.sdc`.
The constraints put the 2.78 ns clock on `clk` and give every other port a
maximum input and output delay of 556 ps and a minimum of 56 ps. The units
with arrays behind the RAM wrapper (rim_lbuf, rim_trk, rim_rd, rim_atom) and
`rim_top` are built with `UseMacros` set, so those arrays use the PDK's
fakeregfile macros. `SYNTH_BUILDS` (default `small`) and `SYNTH_UNITS`
(default all ten units) select the runs. The flow output goes to
`build/synth`, and `syn/report.py` prints the table. The target fails when a
run is refused or misses the clock.

The timing is taken on the synthesized netlist, before placement, with an
ideal clock and no wire load. Paths from `rst_n` and the recovery checks are
left out, because the reset net gets its buffer tree only in layout. The worst
path of a unit is often an input-to-output path timed against the port delays,
so a path that runs through two units in `rim_top` is covered only in part.

| unit | build | cells | area (µm²) | worst setup slack (ps) | register to register slack (ps) |
|---|---|---|---|---|---|
| rim_snp | Small | 33,470 | 4,266 | 1,021 | 1,992 |
| rim_order | Small | 76,285 | 9,205 | 343 | 999 |
| rim_trk | Small | 93,354 | 10,993 | 788 | 1,664 |
| rim_req | Small | 30,636 | 3,422 | 682 | 1,003 |
| rim_lbuf | Small | refused by the flow | | | |
| rim_rd | Small | 81,697 | 11,454 | 1,250 | 1,696 |
| rim_atom | Small | 31,197 | 5,447 | 1,198 | 1,798 |
| rim_axi_in | Small | 21,546 | 3,157 | 856 | 1,819 |
| rim_link | Small | 11,871 | 1,770 | 1,253 | 1,946 |
| rim_ras | Small | 1,798 | 244 | 1,300 | 2,216 |
| rim_snp | Large | refused by the flow | | | |

The area includes the register-file macros. The rows of rim_req, rim_snp and
rim_order were measured on the current RTL. The other rows were measured
before the latest fixes to rim_trk, rim_lbuf, rim_rd, rim_atom, rim_axi_in,
rim_link and rim_ras, and have not been measured again. Every unit that the flow took
met the clock. rim_lbuf (Small) and rim_snp (Large) are refused for arrays
over the flow's 4,096-bit limit, as the known-issues list explains. The Large
build of rim_order was stopped unfinished in technology mapping, and the other
units of the Large build and `rim_top` as a whole have not been synthesized.

## Running

You need Verilator 5.052, slang, Verible and Yosys with `read_slang`.

```
make lint      # Verilator -Wall and slang on both builds
make -j4 test  # unit tests and top-level tests of both builds, built with coverage
make coverage  # line, branch and cover-point report of the last make test
make elab      # Yosys elaboration checks on both builds
make mutants   # the mutant table against the unit tests
make model     # the rumur protocol models (needs the rumur package)
make regress   # test_random_stress on many seeds per build, outside CI
make synth     # unit synthesis and timing on ASAP7 (needs the OpenROAD flow scripts)
```

CI runs `.ci/run`, which calls `make ci` with half as many make jobs as the
machine has cores (`CI_JOBS` overrides it). That target runs `make lint`,
`make test`, `make elab`, `make formal` and `make mutants` side by side, and
`make coverage` once the tests are done. The tests are built once, with
coverage, and `make coverage` reads the data files that they leave.

## Documents

The user guide is in `doc/`, starting at `doc/index.rst`: the specification,
the ports and registers (`doc/interface.rst`), the protocol models, the
design review table, verification and the known issues. The register header
for software is `sw/rim_regs.h`.
