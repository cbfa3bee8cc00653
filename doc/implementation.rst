Implementation
==============

The bridge is synthesized and timed on ASAP7 with the stock OpenROAD flow
scripts, at 360 MHz on its one clock, outside CI. Synthesis takes each unit of
a build on its own and also the whole ``rim_top``. Layout takes one unit at a
time, because the bridge is far past 40,000 cells. Every run reads the same configuration, ``syn/config.mk``, and the same
constraints, ``syn/constraints.sdc``.

You need the flow scripts installed and ``FLOW_HOME`` set to their ``flow``
folder. Synthesis writes to ``build/synth`` and layout to ``build/pnr``, with
one log per run, for example ``build/synth/rim_small_trk.log``.

Running the flow
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - What it runs
   * - ``make synth``
     - synthesis of the units of ``SYNTH_UNITS`` (default the ten units) in
       the builds of ``SYNTH_BUILDS`` (default ``small``), one run at a
       time, each followed by the two-corner timing and the hold repair, and
       then the results table of ``syn/report.py``
   * - ``make synth SYNTH_UNITS=top SYNTH_HIERARCHICAL=1``
     - the whole ``rim_top`` with every large module kept as its own netlist
       module (see `Hierarchical synthesis of rim_top`_)
   * - ``make synth-timing RIM_BUILD=small RIM_UNIT=order``
     - the timing and hold repair of an existing netlist again
   * - ``make synth-arrays``
     - Yosys alone on each selected unit, listing every inferred array, to
       find an array over the flow's limit before a long run
   * - ``make synth-stat``
     - Yosys alone on each selected unit, without mapping, listing the
       word-level size of each module and its heaviest source lines (see
       `Sizes before mapping`_)
   * - ``make synth-top-blackbox``
     - the glue of ``rim_top`` of ``BOTTOM_UP_BUILD`` (default ``small``),
       with the ten units as black boxes
   * - ``make sta-bottom-up``
     - the timing of ``rim_top`` from the glue and the ten unit netlists
       (see `Bottom-up timing of rim_top`_)
   * - ``make pnr``
     - layout of the units of ``PNR_UNITS`` in the build ``PNR_BUILD``, the
       routed timing and route check, and the layout table (see `Layout`_)
   * - ``make test-netlist``, ``make test-netlist-reset``
     - the unit testbench and the reset from unknown flops on the netlists of
       the laid-out units
   * - ``make test-netlist-top``, ``make test-netlist-top-reset``
     - the top-level testbench and the reset from unknown flops on the
       synthesized Small ``rim_top``

:doc:`verification` describes the netlist tests.

Configuration
-------------

``syn/config.mk`` reads the build's file list and the simulation models of
the register-file macros, whose bodies the flow replaces with their Liberty
views. The front end is ``read_slang``. The caller gives the build and the
unit, and the run is named after both, for example ``rim_small_trk``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value
   * - front end
     - ``SYNTH_HDL_FRONTEND = slang``, with an unroll limit of 1,000,000 for
       the per-tracker loops of the Large ``rim_trk``
   * - register-file macros
     - ``fakeregfile_128x64``, ``fakeregfile_64x64`` and
       ``fakeregfile_32x46`` in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``
   * - units built with macros (``UseMacros``)
     - rim_lbuf, rim_lbuf_bank, rim_trk, rim_rd, rim_atom and ``rim_top``
   * - corners
     - ``CORNERS = WC BC``, the SS libraries at WC and the FF libraries at BC,
       each with the macro libraries
   * - hierarchy
     - flat unless ``SYNTH_HIERARCHICAL=1``
   * - layout floorplan
     - 40% core utilization (22% for rim_link), placement density 0.60
   * - hold margin in layout
     - ``HOLD_SLACK_MARGIN = 20`` (ps)

The flow refuses an inferred array over 4,096 bits unless it maps to a macro.
The arrays behind the RAM wrapper therefore use the fakeregfile macros, and
storage that is read in parallel, such as the rim_snp line CAM, the rim_lbuf
queues and the rim_rd tracker and record fields, is written as one register
per entry. An unpacked array that a loop writes entry by entry becomes an
array with one write port per entry, and Yosys's write port priority pass did
not finish in 30 minutes on the 256 ports of such an array in the Large build.
Per-entry storage of that kind is therefore written as a packed array, as the
rim_req retry list links are. ``make synth-arrays`` finds no inferred array
over the limit in any unit of either build. On the Large build the longest
check is rim_trk's, at about ten minutes.

Constraints and corners
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Constraint
     - Value
   * - clock on ``clk``
     - 2.78 ns (360 MHz)
   * - maximum input and output delay
     - 556 ps, a fifth of the cycle
   * - minimum input and output delay
     - 56 ps
   * - setup check
     - slow corner (WC)
   * - hold check
     - fast corner (BC)

The SDC times every input and output delay from the clock at one register of
the design, the first edge-triggered register by name, instead of from the
``clk`` port. The register on the far side of a port belongs to another unit,
whose clock tree the top-level tree balances to the same insertion delay, so
it sees the clock when the unit's own registers do. With an ideal clock, as in
synthesis, the reference register sees the clock at the port, so synthesis
times the budgets of the table.

After synthesis the timing uses an ideal clock and no wire load. Paths from
``rst_n`` and the recovery and removal checks are left out, because the reset
net gets its buffer tree only in layout. ``syn/sta.tcl`` records the worst
setup and hold slack at both corners and the worst path from register to
register. The tables below give setup at WC and hold at BC, which are the
worst of the four.

Hold repair
~~~~~~~~~~~

After OpenSTA, ``make synth`` runs ``syn/hold_repair.tcl``, which loads the
netlist into OpenROAD and runs the flow's hold repair (``repair_timing
-hold``) at the fast corner with the ideal clock. The layout flow takes the
same step after clock tree synthesis. The repaired netlist is not written
out. The tables give the hold slack before and after the repair and the
number of buffers it inserted. A run that closes hold only after the repair
is reported as met after hold repair.

A register that drives a register-file macro pin with no logic between them
is the weakest hold path before layout. The fakeregfile Liberty models give
every input pin a hold time of 50 ps at any slew, and one model serves both
corners, while an ASAP7 flop's clock-to-output delay at the fast corner is
close to that. A flat Small ``rim_top`` missed hold on such a path, from a
rim_axi_in operand register into a rim_atom operand macro. No RTL change that
synthesis keeps can add delay to that wire, and a timing exception would hide
a real check, so the hold repair is the fix. In the hierarchical netlists the
same path meets hold, because the kept rim_axi_in boundary leaves a buffer on
the operand output, and the hold repair has not yet been seen closing the
flat miss on a whole netlist.

Synthesis
---------

A unit run synthesizes one unit as its own top, with its ports timed against
the port delays of the constraints. A unit's worst path is often an
input-to-output path, which the port delays bound, so the unit runs alone do
not time the paths between units. Those are timed in ``rim_top``, either as
one netlist (the hierarchical run) or from the unit netlists (the bottom-up
timing).

``syn/report.py`` prints the table of a set of runs from their reports, with
the commit whose RTL each run read, and fails on a missing report or an
unparsed line. ``make synth`` records the commit in ``rtl_commit.txt`` beside
the reports, marked ``-dirty`` when the RTL had local changes.

Hierarchical synthesis of rim_top
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``SYNTH_HIERARCHICAL=1`` keeps every module larger than the platform's
``SYNTH_MINIMUM_KEEP_SIZE`` (1,000 NAND2 areas on ASAP7) as its own netlist
module. Yosys and ABC then map each kept module on its own, which takes about
half the time of one flat ``rim_top``. The timing reads the whole netlist, so
every path between units is timed against the real ports. Logic is not
optimized across a kept boundary, so the netlist is larger than a flat one
and its paths between units are longer. The kept modules include the large
parts of the units (for example ``rim_trk_group`` and ``rim_order_streams``),
so the boundaries are finer than the units.

Bottom-up timing of rim_top
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bottom-up timing reads ``rim_top`` from the netlists of the unit runs, so
a unit that changes needs its own run only, and no run of the whole bridge.

1. ``make synth-top-blackbox`` synthesizes ``rim_top`` with the ten units as
   black boxes (``SYNTH_BLACKBOXES``). The netlist holds the glue of the top,
   which is the reset synchronizer, the ten reset stages and their tie cells,
   and one instance per unit. It takes seconds.
2. ``make synth`` synthesizes the ten units of the same build.
3. ``make sta-bottom-up`` runs ``syn/bottom_up.py``, which reads the glue and
   the ten unit netlists in OpenSTA with ``syn/sta_bottom_up.tcl``, with the
   real ports of ``rim_top``, ``syn/constraints.sdc``, setup at WC and hold at
   BC, as ``syn/sta.tcl`` times a unit.

``BOTTOM_UP_DIR`` names the synthesis folder that holds the unit runs (default
``build/synth``) and ``BOTTOM_UP_TOP`` another glue netlist. The reports go
to ``build/synth/bottom_up_small``, with the full report of every path in
``bottom_up_paths.txt``.

The target reports the whole design as ``syn/sta.tcl`` reports a unit, then,
for each unit, the worst setup and hold path that starts at one of its
registers and ends at a register of another unit or of the glue, with both
registers, and the worst setup and hold path from register to register inside
the unit. The worst of the paths between units is printed with the unit at
each end.

The release of the reset is timed on the glue alone by
``syn/sta_reset_release.tcl``, because the unit netlists have no reset buffer
tree before layout. It turns on recovery and removal, keeps ``rst_n`` a false
path, and reports recovery at WC and removal at BC from the synchronizer's
last register to the ten stage registers. It also times each stage's release
to its unit's ``rst_n`` pin, loaded with one BUFx2 input, against the budget
of ``syn/constraints.sdc``. The arrival must be within a fifth of the cycle at
WC and no earlier than the min input delay at BC. A black-box pin is no
timing endpoint, so the script puts these budgets on the pin as output
delays. The sta-bottom-up target keeps recovery and removal off for the
units' own reset nets.

The target fails when a netlist or its ``rtl_commit.txt`` is missing, when a
unit netlist read other RTL than the glue in ``rtl/common``, ``rtl/cfg``, the
unit's own folder or the build's file list (a unit uses modules and packages
of no other unit, so a unit whose RTL is unchanged needs no new run), when a unit instance is unresolved or holds no cells, when OpenSTA
prints any line other than its own progress (a port that the unit netlist
lacks or a port whose width differs is a warning of the Verilog reader, and
fails the run), when a report line is not understood or missing, and when
any slack is negative. The link is made without black boxes, so a unit module
that no netlist defines stops OpenSTA. Yosys writes the parameters of each
black box on its instance, which OpenSTA does not read, so the script drops
them from a copy of the glue. The unit runs set ``UseMacros`` as the top does.

Results
-------

Each table names the commit that was checked out for each run, which
``make synth`` records. A row holds for the landed RTL only where the unit
and everything it reads are unchanged since its commit, and the text under
each table says which rows read older RTL. The area includes the register-file macros.

Small build
~~~~~~~~~~~

Each unit row comes from ``make synth SYNTH_BUILDS=small
SYNTH_UNITS=<unit>``, and the rim_trk row adds ``SYNTH_HIERARCHICAL=1``,
which maps each group of eight trackers on its own. Each unit row names the
commit that was checked out for it. A unit's own folder, the common modules
and packages that it uses and the configuration packages are the same at
that commit as in the landed RTL, which ``make sta-bottom-up`` checks, so
every unit row of both builds holds for the landed RTL. The ``rim_top`` row comes from ``make synth SYNTH_BUILDS=small
SYNTH_UNITS=top SYNTH_HIERARCHICAL=1`` on 924e87f, and the whole bridge has
not been synthesized in one run since. `Paths between units`_ times
``rim_top`` of both builds from the unit netlists instead.

.. list-table::
   :header-rows: 1
   :widths: 14 12 11 11 13 13 14

   * - Unit
     - RTL commit
     - Cells
     - Area (µm²)
     - Worst setup slack at WC (ps)
     - Worst hold slack at BC (ps)
     - Hold slack after hold repair (ps)
   * - ``rim_top``, hierarchical
     - 924e87f
     - 472,908
     - 64,780
     - 105.2
     - 2.6
     - 2.6, 0 buffers
   * - rim_order
     - c411285
     - 75,059
     - 9,306
     - 942.6
     - 32.6
     - 32.6, 0 buffers
   * - rim_trk, hierarchical
     - 4fd984d
     - 105,100
     - 12,123
     - 840.9
     - 11.6
     - 11.6, 0 buffers
   * - rim_req
     - ee1e438
     - 28,683
     - 3,280
     - 763.8
     - 38.2
     - 38.2, 0 buffers
   * - rim_rd
     - b5b9e34
     - 81,272
     - 11,274
     - 1,194.5
     - 4.5
     - 4.5, 0 buffers
   * - rim_snp
     - c411285
     - 33,138
     - 4,240
     - 1,083.7
     - 40.4
     - 40.4, 0 buffers
   * - rim_lbuf
     - c411285
     - 68,158
     - 12,388
     - 1,038.0
     - 15.2
     - 15.2, 0 buffers
   * - rim_atom
     - c411285
     - 30,985
     - 5,436
     - 1,566.0
     - 5.6
     - 5.6, 0 buffers
   * - rim_axi_in
     - b5b9e34
     - 23,143
     - 3,329
     - 839.6
     - 35.2
     - 35.2, 0 buffers
   * - rim_link
     - d962c10
     - 11,373
     - 1,705
     - 930.9
     - 35.5
     - 35.5, 0 buffers
   * - rim_ras
     - c411285
     - 2,013
     - 274
     - 1,228.1
     - 35.6
     - 35.6, 0 buffers

``python3 syn/report.py build/synth small -- order trk req rd snp lbuf atom
axi_in link ras`` prints the table from the reports.

On 03889ba the Small rim_order met with 70.4 ps and rim_trk, whose tracker
entries then loaded only in cycles with an event, had 108,249 cells (see
:doc:`known_issues`). `Paths between units`_ times both builds from these
netlists.

The snoop lock of the ready bits (see ready bits in :doc:`spec_trackers`)
adds a path from the CAM compare of rim_snp through ``snp_trk_snoop_lock`` to
the ready registers of rim_trk. The two units were synthesized again on
b86cc1a with ``make synth-unit RIM_BUILD=small RIM_UNIT=trk
SYNTH_HIERARCHICAL=1`` and ``make synth-unit RIM_BUILD=small RIM_UNIT=snp``.
The worst setup path of rim_trk is the one given below for 03889ba, and
neither unit's worst path ends at or starts from the lock.

.. list-table::
   :header-rows: 1
   :widths: 20 11 11 13 13 16 16

   * - Unit
     - Cells
     - Area (µm²)
     - Worst setup slack at WC (ps)
     - Worst hold slack at BC (ps)
     - Worst register to register setup slack (ps)
     - Worst setup path
   * - rim_trk, hierarchical
     - 101,353
     - 11,626
     - 757.6
     - 9.6
     - 1,197.2
     - ``link_reset`` to ``u_rsp/trk_req_retry``
   * - rim_snp
     - 32,307
     - 4,175
     - 1,041.0
     - 40.4
     - 1,983.2
     - ``trk_snp_lookup_line`` to ``snp_trk_lookup_hit``

rim_snp was synthesized again on 726548f, after its three queues moved onto
``rim_fifo``, with ``make synth-unit RIM_BUILD=small RIM_UNIT=snp``. It keeps
its 3,378 flops, but the changed structure maps to 33,138 cells and
4,241 µm², 2.6% more cells than the run in the table, whose figures the same
command gives again on 163148b. The worst setup path is the same, with
1,083.7 ps of slack at WC, and the hold slack at BC does not change.

The worst setup path of rim_order runs from the ready input
``trk_order_start_ready`` to the grant output ``order_trk_grant`` against
the port delays, where its run of 924e87f met with 310.0 ps. The change of
c04b639 that takes the Large rim_order's worst register path apart leaves
this path as the unit's worst (see `Large build`_). The worst setup path of
rim_trk runs from the ``link_reset`` input into a retry response register
(``u_rsp/trk_req_retry``), and that of rim_req from the ``link_drain`` input
to the ``req_trk_sent`` output. The worst hold paths of rim_trk and rim_rd
run from a register straight into the read address of a register-file
macro.

The worst setup path of ``rim_top`` of 924e87f runs over 58 cells from a
rim_order tracker register (``u_order.u_trackers/read_q``) into a rim_trk
response register (``u_trk/u_rsp/trk_req_retry``), and its worst hold path
is the one into the rim_trk information macro. The hold repair found
nothing to fix.

Large build
~~~~~~~~~~~

Each unit row comes from ``make synth SYNTH_BUILDS=large
SYNTH_UNITS=<unit>``, and the rim_trk, rim_order, rim_req and rim_rd rows add
``SYNTH_HIERARCHICAL=1``, which maps each kept module of the unit on its
own. Every row reads the same commit as the unit's Small row.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 12 16 16 16

   * - Unit
     - RTL commit
     - Cells
     - Area (µm²)
     - Worst setup slack at WC (ps)
     - Worst hold slack at BC (ps)
     - Hold slack after hold repair (ps)
   * - rim_trk, hierarchical
     - 4fd984d
     - 426,564
     - 48,589
     - 515.7
     - 21.1
     - 21.1, 0 buffers
   * - rim_order, hierarchical
     - c411285
     - 400,802
     - 48,148
     - 170.4
     - 32.6
     - 32.6, 0 buffers
   * - rim_rd, hierarchical
     - b5b9e34
     - 286,678
     - 38,687
     - 643.3
     - 13.7
     - 13.7, 0 buffers
   * - rim_snp
     - c411285
     - 124,735
     - 15,942
     - 910.9
     - 40.4
     - 40.4, 0 buffers
   * - rim_req, hierarchical
     - ee1e438
     - 113,096
     - 13,125
     - 484.3
     - 36.9
     - 36.9, 0 buffers
   * - rim_lbuf
     - c411285
     - 110,241
     - 21,812
     - 840.3
     - 22.5
     - 22.5, 0 buffers
   * - rim_atom
     - c411285
     - 36,219
     - 7,648
     - 1,274.9
     - 5.6
     - 5.6, 0 buffers
   * - rim_axi_in
     - b5b9e34
     - 29,047
     - 4,074
     - 840.5
     - 35.2
     - 35.2, 0 buffers
   * - rim_link
     - d962c10
     - 14,317
     - 2,208
     - 846.1
     - 35.0
     - 35.0, 0 buffers
   * - rim_ras
     - c411285
     - 2,468
     - 338
     - 1,168.5
     - 37.2
     - 37.2, 0 buffers

``python3 syn/report.py build/synth large -- order trk req rd snp lbuf atom
axi_in link ras`` prints the table from the reports. All ten units meet both
corners. The flat rim_rd had stopped in ABC in earlier runs, and the
hierarchical run, which maps its trackers, records and beat logic apart,
finished in 13 minutes. On 03889ba, before the grant register, the Large
rim_trk had 436,590 cells with its entries loaded only in cycles with an
event, and 412,026 on c04b639 without.

The worst setup path of rim_trk runs from the snoop input ``snp_trk_snoop``
to the atomic start output ``trk_atom_start``, and its worst path from
register to register has 896.4 ps of slack. The worst path of rim_req still
runs from a tracker request input (``trk_req_want``) into a previous-node
link register of ``rim_req_retry_list``, and its worst path from register to
register has 501.1 ps of slack. rim_atom picks its next row read from
registers only since 03889ba.

rim_order meets with 170.4 ps of setup slack at WC, on a path over 43 cells
from the ready input ``trk_order_start_ready`` into a mask register of the
vector pick, and its worst path from register to register has 272.9 ps. On
03889ba it missed by 1,162.5 ps from the ready input to the grant output,
which then was combinational and had the port budgets of the constraints at
both ends, and by 590.7 ps from register to register, from a tracker's
``resolved_q`` to another's ``permitted_q``. `Grant register of rim_order`_
gives the change.

The run of 6a6ec9e, before c04b639, missed by 1,854.2 ps from the
``link_reset`` input into a per-stream open count of the tracker table
(``u_trackers/open_count_q``), and by 1,467.0 ps from register to register
over 84 cells, from a fence event register of rim_order through the stream
pick (``u_streams/u_stream_pick``), the window decisions of
``rim_order_streams`` and the merge of the window and vector grants, into the
same open counts. c04b639 takes three links off that chain. The open counts
take their closes from registers and so count them a cycle later, and the one
reader of the counts, the fence of every stream with open entries at a link
reset, subtracts the registered closes. The holds of a stream's heads while
it is being marked are registered from the fence events a cycle ahead, so the
stream pick starts from registers. A link reset no longer reaches the pick's
requests, and discards the head actions after the pick instead. The change
costs 3% more cells.

Retry list rework
~~~~~~~~~~~~~~~~~

Before 3e029d0, a remove read the removed node's links through a 256-way
multiplexer on its index and compared the result against every node index to
find the link register to write, and both worst paths end at such a register.
3e029d0 takes these multiplexers off the write enables.

* The remove finds the removed node's neighbours by comparing every node's
  own links with the removed index. Only a listed node that is not a tail
  has a valid next link, and only one that is not a head a valid previous
  link, so stale links never match.
* The removed node's links, which become the new links of its neighbours,
  are read through the one-hot grant of the remove arbiter, so the read
  does not wait for the grant's index.
* A push links behind the decoded tail of its list, or behind the removed
  node's previous node when the remove takes that tail in the same cycle.
* rim_req makes its urgent and its plain stale removal choice in two
  arbiters side by side and takes the urgent one when there is one, so the
  wide OR that tells whether any stale tracker is urgent is no longer in
  front of the arbiter.

The lists behave as before in every cycle. The rim_req unit tests of both
builds and five Small top-level tests with retries, timeouts and a
throughput figure print the same logs before and after the change. The
list no longer filters a remove of an unlisted node or of the node being
popped. rim_req never makes one, and the list checker asserts it, together
with the link invariants that the compares rely on.

The rim_req row of `Large build`_ comes from the flow on RTL that holds
3e029d0. It meets with 434.2 ps, where the run of 481d3f3, before the
change, missed by 337.5 ps on the same path, and the change costs 7% more
cells (116,448 against 108,883). Before the flow runs, a quicker run, which is not the flow and has no
make target, compared the two versions. Yosys maps the module
with ``synth -noabc``, the slow-corner flop library and one pass of ABC with
buffering and sizing, either with every module kept, as in the flow's
hierarchical run, or flat. OpenSTA then times the netlist at the slow corner
with a 2.78 ns clock and a fifth of the cycle on every input and output. The
rim_req runs replace the four pickers with a stand-in, because their logic
ends at the pick register and would only lengthen the run.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 19 19

   * - Quick run
     - RTL commit
     - Cells
     - Worst setup slack (ps)
     - Worst register-to-register slack (ps)
   * - rim_req with stand-in pickers, hierarchical
     - 6a6ec9e
     - 70,119
     - -275.9
     - -185.0
   * - rim_req with stand-in pickers, hierarchical
     - 3e029d0
     - 89,227
     - 487.1
     - 487.1
   * - rim_req with stand-in pickers, flat
     - 6a6ec9e
     - 63,123
     - 151.6
     - 413.0
   * - rim_req with stand-in pickers, flat
     - 3e029d0
     - 77,427
     - 523.7
     - 959.3
   * - ``rim_req_retry_list`` alone, 256 nodes, 8 lists
     - 6a6ec9e
     - 35,454
     - 774.0
     - 1,248.4
   * - ``rim_req_retry_list`` alone, 256 nodes, 8 lists
     - 3e029d0
     - 49,114
     - 908.2
     - 1,378.7

The hierarchical run of the old RTL misses on the same two paths as the
flow, from ``trk_req_want`` and from a list register into a link register of
the list, and by a little less. After the change, its worst path runs from
a list register through the stale tracker flags of rim_req and the urgent
remove arbiter back into a link register, and the worst slack from
``trk_req_want`` is 552.5 ps. The list grows from 35,863 to 52,701 cells in
this run. The flat runs optimize across the module boundaries and so give
larger slacks. Timed alone, the list's worst paths run through the read of
the head's next link, which in rim_req starts from the pick register early
in the cycle.

Grant register of rim_order
~~~~~~~~~~~~~~~~~~~~~~~~~~~

From 1b82d70 on, rim_order drives ``order_trk_grant`` from a grant register.
A grant that rim_trk sees in one cycle was picked in the cycle before, from
the ready bits of that cycle, and rim_order updates its own tracker and window
state at the pick, so it never picks a tracker twice. rim_trk promises in
turn that a tracker whose ready bit is high stays for one more cycle in the
state that takes the grant. The loop of `Paths between units`_ then no longer
closes within one cycle on the rim_order side. The pick itself was shortened
so that it fits the cycle from the ready inputs into the registers.

* The picks reach the tracker flags as tracker vectors. Each picked tracker
  applies its own entry code or vector request to its permitted, resolved and
  listed flags, so no pick passes through an index and a 256-way compare. The
  index and kind are encoded only for the grant register and for the
  registered resolution and close events.
* The vector picks of relaxed and ID-ordered entries leave out the stream
  heads that the window may pick, so the merge of the window and vector grants
  compares no indices.
* One stream at a time is the lead. The lead reads its head and the entry
  behind it from its window registers, decoded from flops, and takes both
  slots when its head pops and the entry behind it acts. Its window takes its
  pops in the same cycle, so the loop from head to pick to pop to next head
  stays within one cycle for the lead, and so does the catch-up rate of two
  lines per cycle.
* The other streams take the free slots in rotation among their flagged
  heads, as before. A head popped this way leaves its window one cycle later,
  and its stream gets the flag of its next head in that cycle, so such a
  stream pops at most every other cycle. The windows, link reads and list
  lengths therefore take their pops from the lead and from flops only.
* The lead stays while its head acts. An idle lead passes to the stream of the
  first other head in rotation, which then still holds the head it popped in
  its first window slot for one cycle, or to a stream that joins while the
  lead has no entries. The stream that loses the lead gets its head flag in
  the next cycle.
* The lead's link read is sized from its own registers and its pop count. The
  pops cancel out of the unfetched count, and only the room waits for them.
* The lead is kept one-hot as well as encoded. Its window, counts and link
  read fields are selected through AND-OR trees of the one-hot lead, and its
  head and the entry behind it are decoded in two halves of the index, each
  tracker taking one line of each half. No register of the lead then drives
  all 256 trackers through one buffer tree.
* A grant never names the tracker that joins in the same cycle, which is
  listed only from the next cycle, so the close events of the two grant slots
  skip the compare with the joining index. The checker asserts it.
* The unlisted pulses and the fall of the stream busy flags wait one cycle
  more, so both keep their timing relative to the cycle in which rim_trk takes
  the grant. B is not delayed. It leaves two cycles after rim_trk takes the
  commit grant of the burst's last piece at the earliest.

The rim_order checker asserts that a commit or start grant names a tracker
whose ready bit was high in the cycle before and that was neither permitted nor
resolved at its pick, that the grant register is empty after a link reset, and
that every stream other than the lead has its head flagged or is refreshed in
that cycle. The unit test test_order_grant_timing measures a grant one cycle
after the ready bit that it answers, and an unlisted pulse one cycle after a
read release and two cycles after a commit grant, whose entry leaves its pair
list one cycle after its stream list.

.. list-table::
   :header-rows: 1
   :widths: 24 12 11 11 14 14 14

   * - Run
     - RTL commit
     - Cells
     - Area (µm²)
     - Worst setup slack at WC (ps)
     - Worst hold slack at BC (ps)
     - Worst register-to-register slack at WC (ps)
   * - Small rim_order
     - 1b82d70
     - 74,670
     - 9,221
     - 499.8
     - 32.6
     - 939.4
   * - Small rim_order
     - 1a26d1e
     - 75,059
     - 9,306
     - 942.6
     - 32.6
     - 1,239.6
   * - Large rim_order, hierarchical
     - e3b993d
     - 403,992
     - 48,419
     - -258.3
     - 32.6
     - -258.3
   * - Large rim_order, hierarchical
     - 3b574f7
     - 400,802
     - 48,148
     - 170.4
     - 32.6
     - 272.9

The Small rows come from ``make synth-unit RIM_BUILD=small RIM_UNIT=order``
and the Large rows add ``SYNTH_HIERARCHICAL=1``. The worst setup path of the
Small run of 1b82d70 ran from the ``link_reset`` input through the pair pick
of ``rim_order_trackers`` into its rotation register, and e3b993d takes the
link reset off that pick. The RTL of 1a26d1e is that of 7ff63f1, and its
Small run's worst setup path runs from the ready input
``trk_order_commit_ready`` through the stream pick into its rotation register.

The Large run of e3b993d misses only from register to register. Its worst
path, over 59 cells, starts at the encoded lead register (``u_streams/lead_q``),
which then drove the stream compare of every tracker and the lead's window
multiplexer. Synthesis buffered that net through 18 buffers in a row, 888 ps,
before the compare, the rotation pick, the encoding of the picked index and the
close event compare into ``u_trackers/close_request_q``. The other failing
endpoints are the grant register, the resolution and close event registers,
all behind the same pick and encoding. The worst path from a ready input ends
at the same register with 100.1 ps of slack, found with OpenSTA on the run's
netlist and not with a make target. 3b574f7 selects the lead one-hot, decodes
its entries in halves and drops the join compare of the grant slots.

The Large run of 3b574f7 meets both corners, and the hold repair adds no
buffer. Its worst setup path, over 45 cells, runs from the ready input
``trk_order_start_ready`` through the vector requests, the vector pick and the
merge with the window slots into the rotation register of the vector pick
(``u_trackers/u_vector_pick/upper_mask_q``). Its worst path from register to
register, over 51 cells, starts at the one-hot lead (``u_streams/lead_one_q``)
and ends at the same register. The RTL of 7ff63f1 differs from 3b574f7 only
for a one-bit tracker index, so the row holds for it. Against the run of
03889ba, the Large rim_order gains 1,332.9 ps of setup slack, with 3% more
cells.

Sizes before mapping
~~~~~~~~~~~~~~~~~~~~

``make synth-stat`` reads a unit with ``read_slang``, keeps its hierarchy,
runs ``proc``, ``opt -fast`` and ``memory -nomap`` and stops before any
mapping. ``syn/stat.py`` then weighs each word-level cell by the bits it
handles (a multiplexer by its data bits times its inputs, a constant shift at
nothing) and lists the heaviest source lines of each module. You can use it
to see which logic grows with which build size in minutes instead of hours.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Unit
     - Reduced (weighted bits)
     - Small (weighted bits)
     - Large (weighted bits)
   * - rim_order
     - not measured
     - 88,251
     - 426,311
   * - rim_trk
     - 177,003
     - 355,345
     - 1,437,035
   * - rim_req
     - 21,848
     - 42,016
     - 177,776

rim_trk grows with the tracker count alone, at about 5,550 weighted bits per
tracker, and its tracker registers and next-state logic hold 92% of the Large
figure. The rim_trk figures read the RTL of 924e87f, in which one module held
every tracker. Each group of eight trackers is now an instance of
``rim_trk_group``, so a hierarchical run maps 32 modules of eight trackers in
the Large build instead of one module of 256, and simulation still runs one
rolled loop per group. A module per tracker maps smaller pieces, but
Verilator then generates the next-state code once per tracker, which cost
about 50% more simulation time in the Small build, so the groups keep eight.
The Large rim_trk report took 15 min 46 s.

rim_req picks each request class in ``rim_req_pick``, which finds the two
lowest requests inside each group of trackers (16 groups of 16 in the Large
build) with ``rim_req_lowest_two`` and then ranks the groups the same way. The
picks are those of one scan over the whole tracker vector, which rim_req used
before, when it weighed 223,936 weighted bits in the Large build, 157,151 of
them its own logic. Its own logic now weighs 44,143, and the largest module is
``rim_req_retry_list`` (61,921), mostly the writes of its per-node links and
listed flags. The rim_req figures read the RTL of 2b4ab36. The link compares
of 3e029d0 raise ``rim_req_retry_list`` to 70,771 and the whole Large rim_req
to 191,242 weighted bits, with a second remove arbiter of 4,864.

The front end gives every instance a module of its own, named after its path,
so each copy of ``rim_trk_group``, ``rim_req_pick`` and ``rim_req_lowest_two``
is mapped separately. Its ``--disable-instance-caching=false`` option would
share one module among identical instances, but the front end calls it
experimental, and ``syn/config.mk`` does not use it.

rim_order keeps a head flag per tracker and picks the stream heads among the
trackers. Only the lead stream may take two slots, and it reads its head and
the entry behind it from its own window registers (see `Grant register of
rim_order`_). Before the head flags, each stream selected the entry codes of
its head and of the entry behind it from every tracker, and rim_order weighed
85,129 weighted bits in the Small build and 512,031 in the Large one. The head flags take 17% off the Large figure and add
4% to the Small one. One line of rim_order still grows with trackers times
streams: each tracker selects the fence clear bit of its stream, which weighs
16,384 weighted bits in the Large build. :doc:`known_issues` gives the
version without it that was tried and why it was not taken.

Reduced build
~~~~~~~~~~~~~

``make synth SYNTH_BUILDS=reduced`` synthesizes the units of the reduced
build, which exists so that the units that grow with the tracker, stream and
record counts fit one layout run. rim_lbuf does not shrink with them. Its
fill, write-back, snoop and W piece queues hold whole lines at the same
depths in every build, and of the reduced rim_lbuf's 12,808 flops they hold
10,018. ``SYNTH_UNITS=lbuf_bank`` synthesizes its bank alone, with the
register-file macros, as the smallest unit that holds the line buffer.
rim_rd also stays above the 35,000 cells of one layout run. Half of its
7,338 flops are its visit queue, line registers and R data, which keep their
size in every build with 256-bit data, and the other half are per-tracker and
per-record fields.

.. list-table::
   :header-rows: 1
   :widths: 14 11 10 10 15 12 12 16

   * - Unit
     - RTL commit
     - Cells
     - Area (µm²)
     - Register-file macros
     - Worst setup slack at WC (ps)
     - Worst hold slack at BC (ps)
     - Hold slack after hold repair (ps)
   * - rim_lbuf
     - ab72a58
     - 69,379
     - 11,125
     - 15 ``fakeregfile_32x46``
     - 833.7
     - 16.9
     - 16.9, 0 buffers
   * - rim_lbuf_bank
     - bdb6ecd
     - 40,216
     - 6,861
     - 15 ``fakeregfile_32x46``
     - 968.2
     - 24.4
     - 24.4, 0 buffers
   * - rim_order
     - d67d162
     - 31,417
     - 3,902
     - 0
     - 496.4
     - 36.9
     - 36.9, 0 buffers
   * - rim_trk
     - 6aa085a
     - 49,701
     - 5,783
     - 1 ``fakeregfile_32x46``
     - 927.7
     - 2.6
     - 2.6, 0 buffers
   * - rim_rd
     - 0c86f5f
     - 53,022
     - 7,246
     - 3 ``fakeregfile_32x46``
     - 1,199.6
     - 4.5
     - 4.5, 0 buffers

The rim_lbuf_bank row of bdb6ecd holds for the landed RTL of the bank, and
its netlist is the one of 924e87f that the layout read, line for line apart
from the source file names in its attributes. The rim_rd row holds for the
landed RTL. The rim_lbuf, rim_order and rim_trk rows read older RTL, from
before the full byte mask of WritePtl data in rim_lbuf, the head flags of
rim_order and the tracker view fix and tracker groups of rim_trk.
``python3 syn/report.py build/synth reduced -- lbuf lbuf_bank order trk rd``
prints the table from the reports.

Paths between units
~~~~~~~~~~~~~~~~~~~

``make sta-bottom-up`` times ``rim_top`` of a build from the ten unit
netlists of one commit and the glue netlist of the same commit. Up to
c411285 the glue held 5 cells (the two flip-flops of the reset synchronizer,
two inverters and a tie cell). With the reset stages it holds 35. Add
``BOTTOM_UP_BUILD=large`` for the Large build. The runs of a3c7595 read the
first commit with the grant register of rim_order. The runs of d962c10 read
the landed RTL, with the unit netlists of the synthesis tables above. For
them every unit but rim_link was synthesized again on 70a4960 and gave the
figures of its row in both builds.

.. list-table::
   :header-rows: 1
   :widths: 10 12 14 14 34 16

   * - Build
     - RTL commit
     - Worst setup slack at WC (ps)
     - Worst hold slack at BC (ps)
     - Worst setup path
     - Result
   * - Small
     - 924e87f
     - 274.3
     - 2.6
     - a rim_order tracker register into a rim_trk tracker entry
     - passes
   * - Small
     - c04b639
     - 17.2
     - 2.6
     - a rim_trk tracker entry through rim_order into
       ``u_trk/u_rsp/trk_req_retry``
     - passes
   * - Small
     - 03889ba
     - -24.8
     - 4.5
     - the same
     - fails
   * - Small
     - fc2543c
     - -154.8
     - 4.5
     - ``u_order/u_trackers.mark_q[6]`` to ``u_trk/u_rsp/trk_req_retry[6]``
     - fails
   * - Large
     - c04b639
     - -1,395.5
     - 13.9
     - ``u_order/u_trackers/resolved_q[243]`` to
       ``u_trk/u_rsp/trk_req_retry[8]``
     - fails
   * - Large
     - 03889ba
     - -1,597.1
     - 13.9
     - ``u_order/u_trackers/resolved_q[243]`` to
       ``u_trk/u_rsp/trk_req_retry[17]``
     - fails
   * - Small
     - a3c7595
     - 504.8
     - 4.5
     - ``u_link/link_ras_state[1]`` to ``u_trk/u_rsp/trk_req_retry[13]``
     - passes
   * - Large
     - a3c7595
     - -51.9
     - 13.9
     - ``u_link/link_reset`` to ``u_trk/u_rsp/trk_req_retry[8]``
     - fails
   * - Small
     - 0de9d55
     - 471.7
     - 4.5
     - ``u_link/link_ras_state[2]`` to ``u_trk/u_rsp/trk_req_retry[6]``
     - fails on the reset release budget alone
   * - Large
     - 0de9d55
     - -140.8
     - 13.7
     - ``u_link/link_reset`` to ``u_trk/u_rsp/trk_req_retry[17]``
     - fails
   * - Large
     - cfac5ce
     - -140.8
     - 13.7
     - the same
     - fails
   * - Small
     - 4fd984d
     - 642.0
     - 4.5
     - ``u_link/link_ras_state[2]`` to
       ``u_trk/u_array.g_group[7].u_group/entry_out[423]``
     - fails on the reset release budget alone
   * - Large
     - 4fd984d
     - 272.9
     - 13.7
     - ``u_order/u_streams/lead_one_q[44]`` to
       ``u_order/u_trackers/u_vector_pick/upper_mask_q[200]``, inside
       rim_order
     - fails on the reset release budget alone
   * - Small
     - d962c10
     - 630.3
     - 4.5
     - ``u_link/link_ras_state[2]`` to
       ``u_trk/u_array.g_group[7].u_group/entry_out[423]``
     - fails on the reset release budget alone
   * - Large
     - d962c10
     - 272.9
     - 13.7
     - the same as on 4fd984d, inside rim_order
     - fails on the reset release budget alone

The release of the reset, timed by ``make sta-bottom-up`` on the glue
netlists of d962c10, gives the same figures in both builds. These are without wires,
since the glue is not laid out.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Check
     - Slack (ps)
     - Path
   * - recovery at WC
     - 2,677.4
     - ``u_reset_sync`` to ``u_reset_stage_atom``
   * - removal at BC
     - 39.5
     - ``u_reset_sync`` to ``u_reset_stage_atom``
   * - stage to unit within the max input delay at WC
     - 452.3
     - ``u_reset_stage_atom`` to ``u_atom/rst_n``
   * - stage to unit no earlier than the min input delay at BC
     - -10.9
     - ``u_reset_stage_atom`` to ``u_atom/rst_n``

The last check misses. A stage register at the unit boundary releases the
unit's reset 44.7 ps after the clock at BC, earlier than the 55.6 ps that the
unit constraint assumes for its removal check, so ``make sta-bottom-up``
fails on ``reset_budget_min_bc``.

Up to 03889ba, every path that fails runs around one loop between rim_trk
and rim_order.
A tracker entry of rim_trk drives its ``trk_order_start_ready`` bit,
rim_order picks the stream heads and forms ``order_trk_grant`` in the same
cycle, and rim_trk decides with that grant the RetryAck answer that it
registers in ``u_rsp/trk_req_retry``. The loop crosses the unit boundaries
twice within one cycle, so the unit runs, which give each crossing a fifth
of the cycle, do not see it whole. In the Large build the half of the loop
from a tracker entry into a rim_order register (``permitted_q``) misses as
well, by 559.0 ps on 03889ba.

From 1b82d70 on, rim_order drives ``order_trk_grant`` from a register (see `Grant register of
rim_order`_), so a grant reaches rim_trk one cycle after its pick, and rim_trk
keeps its ready promise for that. On a3c7595 the loop is gone. The worst
path between rim_trk and rim_order, from a tracker entry into a mask
register of the vector pick of rim_order, has 590.9 ps of slack in the
Large build. The Small build passes with 504.8 ps.

On d962c10 the Small rim_link passes the second DAT flit of a line on when
its parity fails, whatever its header holds, so the flit's parity check now
reaches ``link_rx_dat_valid`` and through it the tracker entries of rim_trk
in the same cycle. The Small build still meets with 630.3 ps, on the path
of 4fd984d, and the worst path from a rim_link register to another unit is
that path. The Large rim_link registers its line after the check and is
unchanged.

Both builds meet setup across their units on 4fd984d. In rim_trk the link
reset acts only through the last gates in front of registers. The allocation
chooses its piece, slot and line without it and gates only its valids,
readies and state updates with it, so the line CAM compare of rim_snp no
longer waits for it. Each tracker takes its RetryAck answer and its want,
ready, chained and retry-wait levels from its state before the link-reset
flush and clears them with the link reset, and rim_trk_rsp clears the
answer register with the link reset in front of the flop. The rows of
a3c7595, 0de9d55 and cfac5ce missed on paths from the ``link_reset``
register of rim_link through the allocation, the CAM compare and a
tracker's next state into that register. The cfac5ce run read a Large
rim_trk synthesized on cfac5ce and the same nine other unit netlists as the
4fd984d run, all synthesized on cfac5ce.

The Small rim_order of fc2543c and that of 03889ba differ in names and types
only, and a Yosys equivalence check proved them the same logic, yet their
unit runs give -36.8 ps and 70.4 ps on the ready to grant path. That spread
of about 100 ps between two mappings of the same logic is also the spread
of the Small results above, so the Small build sits on the edge of the
clock on this loop, and the Large build is far from it.

In the Large build of c04b639 a second chain missed by 284.2 ps, from the
result queue head of rim_atom through the rim_lbuf write handshake and the
rim_trk snoop decision to the cancel input of rim_atom, whose pick of the
next row read fed the read address of the operand macros. 03889ba picks that
read from registers only and kills a read cancelled in its pick cycle, and
the same chain now meets, with 680.3 ps inside rim_atom.

The tables give, for each unit, the worst setup and hold path that starts
at one of its registers and ends at a register of another unit, for the
Large build of 03889ba and the Small build of fc2543c. In both, the worst
hold path of the whole design lies inside rim_rd, from a register straight
into the read address of an atomic data macro (13.9 ps in the Large build
and 4.5 ps in the Small one). The Large run took 15 minutes and 8.6 GB, and
the Small run 4 minutes and 2.6 GB.

.. list-table:: Large build of 03889ba
   :header-rows: 1
   :widths: 14 13 33 13 27

   * - Unit the path leaves
     - Worst setup slack at WC (ps)
     - Start and end registers
     - Worst hold slack at BC (ps)
     - Start and end
   * - rim_order
     - -1,597.1
     - ``u_order/u_trackers/resolved_q[243]`` to
       ``u_trk/u_rsp/trk_req_retry[17]``
     - 62.9
     - ``u_order/u_trackers/order_trk_unlisted_pulse[158]`` to
       ``u_trk/u_array.g_group[19].u_group/entry_out[146]``
   * - rim_trk
     - -559.0
     - ``u_trk/u_array.g_group[8].u_group/entry_out[492]`` to
       ``u_order/u_trackers/permitted_q[220]``
     - 37.3
     - ``u_trk/u_select/trk_order_done[8]`` to
       ``u_order/u_trackers/close_idx_q[23]``
   * - rim_link
     - 126.9
     - ``u_link/link_reset`` to
       ``u_trk/u_array.g_group[9].u_group/entry_out[169]``
     - 46.0
     - ``u_link/u_rx.link_rx_dat_valid`` to
       ``u_trk/u_rsp/trk_lbuf_fill[11]``
   * - rim_axi_in
     - 361.3
     - ``u_axi_in/u_rsplit.piece_valid_q`` to
       ``u_trk/u_array.g_group[9].u_group/entry_out[169]``
     - 18.8
     - ``u_axi_in/u_wsplit.axi_atom_operand[0]`` to
       a rim_atom operand macro
   * - rim_lbuf
     - 525.6
     - ``u_lbuf/lbuf_trk_wpiece_ready`` to
       ``u_trk/u_array.g_group[10].u_group/entry_out[73]``
     - 50.0
     - ``u_lbuf/lbuf_atom_data[512]`` to
       ``u_atom/u_alu.select_line_q[512]``
   * - rim_req
     - 614.3
     - ``u_req/req_snp_addr_idx[0]`` to
       ``u_trk/u_rsp/trk_req_retry[17]``
     - 113.9
     - ``u_req/req_link_msg[108]`` to
       ``u_link/u_tx.rim_mesh_req_flit[108]``
   * - rim_atom
     - 621.3
     - ``u_atom/head_q[0]`` to
       ``u_trk/u_rsp/trk_req_retry[8]``
     - 68.2
     - ``u_atom/result_q[3][528]`` to
       a rim_lbuf bank macro
   * - rim_snp
     - 985.7
     - ``u_snp/snoop_valid_s1_q`` to
       ``u_trk/u_rsp/trk_req_retry[8]``
     - 53.3
     - ``u_snp/snoop_idx_s1_q[3]`` to
       ``u_trk/trk_snp_decision[5]``
   * - rim_rd
     - 1,010.2
     - ``u_rd/u_beats/rd_lbuf_read[4]`` to
       ``u_trk/u_rsp/trk_req_retry[8]``
     - 59.7
     - ``u_rd/u_records/rd_axi_burst_id[7]`` to
       ``u_axi_in/u_rsplit.side_split_q[0][26]``
   * - rim_ras
     - 1,590.3
     - ``u_ras/hold_down_q`` to
       ``u_order/u_bursts/chain_head_q[204]``
     - 61.7
     - ``u_ras/ras_order_fence_set[25]`` to
       ``u_order/order_ras_fenced[25]``

.. list-table:: Small build of fc2543c
   :header-rows: 1
   :widths: 14 13 33 13 27

   * - Unit the path leaves
     - Worst setup slack at WC (ps)
     - Start and end registers
     - Worst hold slack at BC (ps)
     - Start and end
   * - rim_order
     - -154.8
     - ``u_order/u_trackers.mark_q[6]`` to
       ``u_trk/u_rsp/trk_req_retry[6]``
     - 58.8
     - ``u_order/u_trackers.order_trk_unlisted_pulse[50]`` to
       ``u_trk/u_array.g_group[6].u_group/entry_out[504]``
   * - rim_link
     - 455.9
     - ``u_link/link_ras_state[1]`` to
       ``u_trk/u_rsp/trk_req_retry[6]``
     - 61.0
     - ``u_link/u_rx.link_snp_snoop[0]`` to
       ``u_snp/queue_entry_q[1][0]``
   * - rim_trk
     - 540.2
     - ``u_trk/u_array.g_group[0].u_group/entry_out[303]`` to
       ``u_order/u_streams.front_head_q[58]``
     - 36.2
     - ``u_trk/u_select/trk_order_done[6]`` to
       ``u_order/u_trackers.close_idx_q[17]``
   * - rim_axi_in
     - 647.6
     - ``u_axi_in/u_rsplit.piece_valid_q`` to
       ``u_trk/u_rsp/trk_req_retry[6]``
     - 12.7
     - ``u_axi_in/u_wsplit.axi_atom_operand[0]`` to
       a rim_atom operand macro
   * - rim_atom
     - 652.1
     - ``u_atom/head_q[0]`` to
       ``u_trk/u_rsp/trk_req_retry[6]``
     - 61.3
     - ``u_atom/result_q[1][658]`` to
       a rim_rd atomic data macro
   * - rim_req
     - 790.8
     - ``u_req/req_snp_addr_idx[0]`` to
       ``u_trk/u_rsp/trk_req_retry[6]``
     - 104.6
     - ``u_req/req_link_msg[106]`` to
       ``u_link/u_tx.rim_mesh_req_flit[106]``
   * - rim_lbuf
     - 827.9
     - ``u_lbuf/lbuf_trk_wpiece_ready`` to
       ``u_trk/u_rsp/trk_req_retry[6]``
     - 50.1
     - ``u_lbuf/lbuf_atom_data[512]`` to
       ``u_atom/u_alu.select_line_q[512]``
   * - rim_rd
     - 1,056.7
     - ``u_rd/u_beats.read_kind_q`` to
       ``u_atom/result_q[2][536]``
     - 64.9
     - ``u_rd/u_records.rd_axi_burst_id[4]`` to
       ``u_axi_in/u_rsplit.side_split_q[0][23]``
   * - rim_snp
     - 1,216.9
     - ``u_snp/gen_cam_line[7].line_q[12]`` to
       ``u_trk/u_rsp/trk_req_retry[13]``
     - 53.6
     - ``u_snp/snoop_idx_s1_q[0]`` to
       ``u_trk/trk_snp_decision[2]``
   * - rim_ras
     - 1,491.5
     - ``u_ras/hold_down_q`` to
       ``u_order/u_bursts.chain_head_q[36]``
     - 53.7
     - ``u_ras/ras_order_fence_set[7]`` to
       ``u_order/order_ras_fenced[7]``

The hierarchical ``rim_top`` run of 924e87f times every path between units
against the real ports. Its worst setup path, 105.2 ps at WC, leaves rim_order
for rim_trk, and its worst hold path, 2.6 ps at BC, lies inside rim_trk (see
`Small build`_). The bottom-up run of the same commit gives 274.3 ps, 169 ps
more. Both end in rim_trk on a path from rim_order, and the difference is
what the kept modules inside rim_trk cost, as the comparison below shows for
other paths. The whole bridge has not been synthesized hierarchically on a
later commit.

Both ways of timing ``rim_top`` cross the same unit boundaries on the paths
between units, and neither optimizes logic across them. They differ inside
the units. A unit run is flat, while the hierarchical run also keeps the large
modules inside a unit (13 inside rim_trk, 17 inside rim_lbuf and 3 inside
rim_atom, for example), and logic is not optimized across those boundaries
either. The table compares the units whose netlists of 924e87f exist in both
forms. The figures of the hierarchical netlist come from the check of
``make sta-bottom-up`` described below, and those of the unit runs from
``syn/report.py``.

.. list-table::
   :header-rows: 1
   :widths: 14 12 12 15 15 16 16

   * - Unit
     - Cells, hierarchical
     - Cells, unit run
     - Worst setup slack from register to register inside the unit, hierarchical (ps)
     - The same, unit run (ps)
     - Worst hold slack inside the unit, hierarchical (ps)
     - The same, unit run (ps)
   * - rim_trk
     - 99,922
     - 97,668
     - 690.3
     - 1,634.0
     - 2.6
     - 2.6
   * - rim_lbuf
     - 71,194
     - 69,600
     - 1,464.1
     - 1,426.3
     - 27.2
     - 27.2
   * - rim_atom
     - 30,876
     - 31,231
     - 244.8
     - 1,808.6
     - 33.0
     - not reported, its worst hold path starts at an input
   * - rim_axi_in
     - 23,766
     - 22,993
     - 1,296.5
     - 1,778.5
     - 36.0
     - 35.2
   * - rim_link
     - 11,995
     - 11,955
     - 1,136.7
     - 1,433.7
     - 35.0
     - 34.9
   * - rim_snp
     - 32,885
     - 32,922
     - 1,959.1
     - 1,994.4
     - 40.4
     - 40.4
   * - rim_req
     - 32,246
     - 31,507
     - 420.7
     - 956.9
     - 36.4
     - 37.4
   * - rim_ras
     - 2,122
     - 1,970
     - 2,161.6
     - 2,164.8
     - 37.8
     - 37.8

The kept boundaries cost most in rim_atom (1,564 ps), whose worst path in the
hierarchical netlist ends in its kept round-robin arbiter, and in rim_trk
(944 ps), and then in rim_req (536 ps). The hierarchical worst path inside rim_trk runs from the tracker
allocation (``u_alloc/slot_valid_q``) into the retry response register
(``u_rsp/trk_req_retry``) between kept modules, and the same path from
``u_alloc.slot_valid_q[1]`` to ``u_rsp.trk_req_retry[6]`` has 1,749.7 ps of
slack in the unit run, 1,059 ps more than in the hierarchical netlist.
rim_axi_in differs by 482 ps. rim_lbuf, rim_snp and rim_ras agree within
40 ps, on different paths in rim_lbuf. rim_link kept no module inside it in
that run and still differs by 297 ps, so not every difference comes from the inner
boundaries. The cause of that one was not looked into. The worst hold paths
agree within 1 ps wherever both runs report a path inside the unit.

``make sta-bottom-up`` was checked on the netlist of the hierarchical run
itself, with its kept unit modules written out as eight unit netlists
(rim_rd and rim_order are not kept as modules there, and were left out).
It reported the same worst hold slack at BC (2.6 ps), setup slack at BC
(1,463.8 ps) and hold slack at WC (56.2 ps) as ``syn/sta.tcl`` on the whole
netlist. The worst hold path between units was the 12.7 ps path from a
rim_axi_in operand register into a rim_atom operand macro. With one port of
the rim_ras netlist renamed, it stopped at the link with the warning of the
unconnected port and failed. The eight-unit run took 27 minutes and 1.9 GB on
the shared machine.

Run times and memory
~~~~~~~~~~~~~~~~~~~~

The table gives each synthesis run of the landed RTL and the earlier runs
whose times still guide the choice of a run. The machine has eight cores and
24 GB and was shared with simulation and layout runs at a load of about 25.
Elapsed times are those of the flow's steps, and the peak memory is that of
the largest process.

.. list-table::
   :header-rows: 1
   :widths: 22 12 30 12 24

   * - Run
     - RTL commit
     - Elapsed
     - Peak memory
     - Where it ended
   * - Small ``rim_top``, hierarchical
     - 924e87f
     - 61 min for ``make synth``, of which 49 min in Yosys and ABC
     - 1.9 GB, loading the netlist into OpenDB (Yosys 1.6 GB)
     - finished
   * - Small rim_trk
     - 924e87f
     - 53 min for ``make synth``, of which 47 min in Yosys and ABC
     - 1.1 GB in Yosys
     - finished
   * - Small rim_lbuf
     - 924e87f
     - 8 min for ``make synth``, of which 4 min in Yosys and ABC
     - 0.5 GB, loading the netlist into OpenDB (Yosys 0.3 GB)
     - finished
   * - Small ``rim_top`` glue, ``make synth-top-blackbox``
     - 924e87f
     - 3 s in Yosys
     - 0.2 GB
     - finished
   * - Small ``rim_top``, flat
     - 14a38f8
     - 2 h 6 min in Yosys and ABC
     - 2 GB in Yosys
     - finished, 429,747 cells, setup slack 600 ps, hold slack -2 ps
   * - Small ``rim_top``, hierarchical
     - 6cec47a
     - 66 min for ``make synth``, of which 58 min in Yosys and ABC, on a
       quieter machine
     - 2.8 GB in the hold repair
     - finished
   * - Large rim_rd
     - 6cec47a
     - 1 h 28 min
     - 1.5 GB
     - finished, with 96% of the synthesis CPU time in ABC
   * - Large rim_req
     - not recorded
     - 1 h 26 min
     - 0.7 GB
     - stopped in ABC, after 1 h 21 min on the 166,161 gates of the flat
       unit, when the time set aside for the runs was up
   * - Large rim_order, hierarchical
     - not recorded
     - 1 h 28 min
     - 2.7 GB
     - killed from outside the flow after 1 h 15 min of synthesis, in ABC on
       rim_order_streams with rim_order_trackers still to map, in the minute
       in which the machine ran out of memory
   * - Large rim_trk, hierarchical
     - not recorded
     - 20 min
     - 2.7 GB
     - stopped in elaboration, to leave the cores to the other runs
   * - Large ``rim_top``, hierarchical
     - not recorded
     - 1 h 33 min
     - 5.8 GB
     - stopped after 17 min of elaboration and 1 h 16 min of synthesis, in the
       optimization after the generic techmap and before any cell mapping,
       with its memory still growing
   * - Reduced rim_lbuf_bank
     - bdb6ecd
     - 27 min for ``make synth``
     - 0.5 GB
     - finished
   * - Large rim_req, hierarchical
     - 481d3f3
     - 55 min for ``make synth``, of which 51 min in Yosys and ABC
     - 0.6 GB, loading the netlist into OpenDB (Yosys 0.4 GB)
     - finished, setup missed
   * - Large rim_order, hierarchical, second run
     - bdb6ecd, before the head flags
     - 2 h, the limit set for the run
     - 2.5 GB in Yosys
     - stopped at the limit, after about 1 h of elaboration and generic
       synthesis and 57 min of ABC, in ABC on rim_order_streams with
       rim_order_trackers still to map

   * - Large rim_trk, hierarchical
     - c04b639
     - 53 min for ``make synth``
     - 2.6 GB
     - finished
   * - Large rim_order, hierarchical, third run
     - 6a6ec9e
     - 63 min for ``make synth``
     - 2.3 GB
     - finished, setup missed
   * - Small rim_ras, rim_link, rim_axi_in, rim_atom, rim_snp, rim_lbuf,
       rim_req, rim_rd and rim_order
     - c04b639
     - 1 to 6 min each for ``make synth``
     - 0.7 GB at most
     - finished
   * - Small rim_trk, hierarchical
     - c04b639
     - 8 min for ``make synth``
     - 0.9 GB
     - finished
   * - Large rim_order, hierarchical, fourth run
     - 6a6ec9e with the rim_order of c04b639
     - 52 min for ``make synth``
     - 2.4 GB
     - finished, setup missed
   * - Large rim_order, hierarchical, fifth run
     - c04b639
     - 73 min for ``make synth``, beside two layout runs
     - 2.4 GB
     - finished, setup missed, with the figures of the fourth run
   * - Large rim_req, hierarchical
     - c04b639
     - 18 min for ``make synth``
     - 0.7 GB
     - finished
   * - Large rim_snp, rim_lbuf, rim_axi_in, rim_atom, rim_link and rim_ras
     - c04b639
     - 10, 13, 2, 2, 1 and 1 min for ``make synth``
     - 0.9 GB at most
     - finished
   * - Large rim_rd
     - 6a6ec9e
     - 8 min
     - not recorded
     - stopped in ABC on the flat unit, to give the machine to the rim_req
       and rim_order runs
   * - Large rim_rd, hierarchical
     - c04b639
     - 13 min for ``make synth``
     - 1.9 GB
     - finished
   * - Large units one after another, then the Small ones, then rim_link
       of both builds
     - 70a4960, rim_link d962c10
     - Large rim_order 92 min, rim_trk 52, rim_req 24, rim_rd 19, rim_snp 8,
       rim_lbuf 5, the rest 1 to 2 min each, Small rim_trk 9 min and the
       rest 1 to 6 min each, beside a layout run and simulation
     - not recorded
     - finished, with the figures of the tables
   * - Large rim_order, hierarchical, sixth run
     - 03889ba
     - 51 min for ``make synth``
     - 2.4 GB
     - finished, setup missed, with the figures of the fourth run
   * - Large rim_trk, hierarchical
     - 03889ba
     - 37 min for ``make synth``
     - 2.8 GB
     - finished
   * - Large rim_rd and rim_req, hierarchical
     - 03889ba
     - 15 and 13 min for ``make synth``
     - 1.9 GB
     - finished
   * - Large rim_snp, rim_lbuf, rim_axi_in, rim_atom, rim_link and rim_ras
     - 03889ba
     - 6, 4, 2, 2, 2 and 1 min for ``make synth``
     - 0.9 GB at most
     - finished
   * - Small rim_trk, hierarchical, and the nine other Small units
     - 03889ba
     - 9 min for rim_trk and 1 to 6 min for each other unit
     - 0.9 GB at most
     - finished
   * - Small rim_order
     - 1b82d70
     - 7 min for ``make synth-unit``, of which 4 min in Yosys and ABC
     - 0.5 GB in Yosys
     - finished
   * - Large rim_order, hierarchical
     - e3b993d
     - 51 min for ``make synth-unit``
     - not recorded
     - finished, setup missed
   * - Large rim_order, hierarchical
     - 3b574f7
     - 48 min for ``make synth-unit``
     - not recorded
     - finished
   * - Large rim_order, rim_rd and rim_req, hierarchical
     - cfac5ce
     - 34, 10 and 11 min for ``make synth-unit``
     - not recorded
     - finished
   * - Large rim_snp, rim_lbuf, rim_axi_in, rim_atom, rim_link and rim_ras
     - cfac5ce
     - 5, 3, 1, 1, 1 and 1 min for ``make synth-unit``
     - not recorded
     - finished
   * - Small rim_snp, rim_order, rim_req, rim_lbuf, rim_rd, rim_atom,
       rim_axi_in, rim_link and rim_ras
     - cfac5ce
     - 1 to 4 min each for ``make synth-unit``
     - not recorded
     - finished
   * - Large rim_trk, hierarchical
     - 4fd984d
     - 31 min for ``make synth-unit``
     - not recorded
     - finished
   * - Small rim_trk, hierarchical
     - 4fd984d
     - 7 min for ``make synth-unit``
     - not recorded
     - finished
   * - Large and Small ``make sta-bottom-up``
     - 4fd984d
     - 13 and 4 min
     - not recorded
     - finished, fails on the reset release budget alone
   * - Large rim_trk, hierarchical
     - cfac5ce
     - 32 min for ``make synth-unit``
     - not recorded
     - finished
   * - Large ``make sta-bottom-up``
     - cfac5ce
     - 15 min
     - not recorded
     - finished, fails on setup and on the reset release budget

The Large runs of 6a6ec9e, 184eeec, c04b639, 03889ba, cfac5ce and 4fd984d
and the Small runs of c04b639, 03889ba, cfac5ce and 4fd984d ran with
``YOSYS_MAX_THREADS=3`` in the environment, which lets Yosys run up to
three ABC processes at once, on a machine at a load of about 5 to 25. Earlier runs did not set it. No run was
repeated with and without it, so how much of the shorter times it explains
is not known.

A flat Small ``rim_top`` takes about twice as long as a hierarchical one. A
flat Large rim_rd kept ABC busy for over an hour, while the hierarchical run
took 13 minutes, so the Large units that grow with the tracker count are
run hierarchically, and the Large ``rim_top`` is timed bottom-up from them
instead of as one run.

Layout
------

``make pnr`` places and routes units of one build, outside CI. The bridge is
well past 40,000 cells, so it is laid out unit by unit, each unit at its full
Small size or, where that is too large, in the reduced build. Every run reads
the same ``syn/config.mk`` and ``syn/constraints.sdc`` as synthesis, with
setup and hold both checked at the slow (WC) and fast (BC) corners.
``PNR_BUILD`` (default ``small``) selects the build and ``PNR_UNITS``
(default ``ras link``) the units, and each run uses two cores
(``PNR_CORES``). The flow output goes to ``build/pnr``, one log per unit, for
example ``build/pnr/rim_small_link.log``.

After the flow, ``syn/pnr_check.tcl`` times the routed netlist with its
extracted parasitics and propagated clock at both corners, with the reset
recovery and removal checks on, counts the signal nets that have no routed
wire and writes the clock tree's insertion delay at each corner.
``syn/pnr_summary.py`` then prints the table from those reports and the
flow's metrics. A run passes with every net routed, no DRC violation left by
the detailed router, and no negative setup or hold slack at either corner.
The script fails on a missing report, an unparsed line or a miss.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - RTL commit
     - Cells
     - Area (µm²)
     - Utilization
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Unrouted nets
     - DRC
     - Make target
   * - rim_ras
     - Small
     - 723f856
     - 2,812
     - 318
     - 48%
     - 994.6
     - 51.9
     - 1,358.6
     - 38.7
     - 0
     - 0
     - ``make pnr PNR_UNITS=ras``
   * - rim_lbuf_bank
     - reduced
     - 924e87f
     - 43,179
     - 7,445
     - 42%
     - 524.3
     - 55.2
     - 1,225.5
     - 43.4
     - 0
     - 0
     - ``make pnr PNR_BUILD=reduced PNR_UNITS=lbuf_bank``
   * - rim_atom
     - Small
     - 6a6ec9e
     - 34,542
     - 5,794
     - 42%
     - 745.5
     - 54.9
     - 1,538.9
     - 18.0
     - 0
     - 0
     - ``make pnr PNR_UNITS=atom``
   * - rim_axi_in
     - Small
     - 9370c32
     - 24,419
     - 3,483
     - 42%
     - 637.1
     - 41.1
     - 1,200.4
     - 36.6
     - 0
     - 0
     - ``make pnr PNR_UNITS=axi_in``
   * - rim_link
     - Small
     - 08f5dcb
     - 14,806
     - 1,956
     - 25%
     - 543.3
     - 46.0
     - 1,284.9
     - 29.9
     - 0
     - 0
     - ``make pnr PNR_UNITS=link``
   * - rim_snp
     - Small
     - 6a6ec9e
     - 33,790
     - 4,339
     - 41%
     - 542.1
     - 33.6
     - 1,082.8
     - 23.3
     - 0
     - 0
     - ``make pnr PNR_UNITS=snp``
   * - rim_req
     - Small
     - ee1e438
     - 29,626
     - 3,339
     - 41%
     - 231.7
     - 72.1
     - 1,003.6
     - 39.1
     - 0
     - 0
     - ``make pnr PNR_UNITS=req``
   * - rim_order
     - reduced
     - c04b639
     - 33,725
     - 4,120
     - 41%
     - 20.9
     - 81.1
     - 901.5
     - 36.8
     - 0
     - 0
     - ``make pnr PNR_BUILD=reduced PNR_UNITS=order``

``syn/pnr_summary.py`` prints each row with the commit whose RTL the run
read, which ``make pnr`` records. The cell count includes tap, tie, clock and
repair buffer cells and leaves out the filler cells. rim_link is laid out at
22% core utilization, so that its 3,402 pins fit on the die edge, and every
other unit at 40%. The utilization in the table is what the flow reports
after placement. rim_snp was unchanged from 6a6ec9e until it gained the
snoop lock output, one gate per tracker behind the CAM compare. Its three
queues later moved onto ``rim_fifo`` with the same behaviour cycle for
cycle, and it has not been laid out since. The rim_axi_in and rim_req rows
read the landed RTL of their units. The rim_link row reads 08f5dcb, whose
rim_link differs from the landed one only in its bound checker, which
synthesis leaves out. Later commits gave named
widths and codes to rim_ras without a change of logic and changed the row
read pick of rim_atom, and neither unit has been laid out again. The
rim_order row reads RTL from before the grant register. The rim_lbuf_bank layout
read the netlist of 924e87f, which synthesis of the landed RTL gives again
line for line apart from source file names, so its row holds for the landed
RTL too.

The rim_lbuf_bank layout holds the 15 ``fakeregfile_32x46`` macros of the
reduced line buffer's bank, which makes it the layout of the line buffer in
the PDK's macros. It ran in two parts on a machine shared with simulation and
synthesis. The first part ran synthesis, floorplan, placement, clock tree
synthesis and global routing, and was stopped in detailed routing. The
second part resumed at detailed routing with five cores (``PNR_CORES=5``),
which took 2 h 43 min and a peak of 15.3 GB. The first pass left 9,949
violations, and the next four passes left 1,354, 755, 7 and none. The final
report and the routed timing took 10 min more. The rim_ras run used three
cores.

Hold is repaired to a margin of 20 ps after clock tree synthesis and after
global routing (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``). The fakeregfile
models give every input pin a 50 ps hold time, and a repair to zero slack
left a rim_atom operand pin 3.7 ps short at the fast corner once the global
routes were laid again after the repair. The rim_ras run predates the
margin.

The rim_atom, rim_snp and rim_order runs used two cores each, two runs at a
time, beside synthesis runs and simulation. The rim_link, rim_axi_in and
rim_req runs used four cores each (``PNR_CORES=4``), one run at a time,
beside a synthesis run and simulation. The table gives the violations left
after each pass of the detailed router.

.. list-table::
   :header-rows: 1

   * - Unit
     - Elapsed
     - Peak memory
     - Violations after each detailed routing pass
   * - rim_link
     - 1 h 12 min, of which 46 min in detailed routing
     - 6.9 GB
     - 3,982, 710, 468, 8, 0
   * - rim_atom
     - 1 h 30 min
     - 10.9 GB
     - 7,257, 717, 353, 14, 4, 4, 0
   * - rim_axi_in
     - 38 min
     - 8.5 GB
     - 5,905, 751, 399, 5, 0
   * - rim_snp
     - 2 h 10 min
     - 11.4 GB
     - 13,273, 2,781, 2,463, 45, 5, 1, 1, 0
   * - rim_req
     - 50 min
     - 9.7 GB
     - 13,996, 3,245, 2,980, 117, 8, 0
   * - rim_order, reduced
     - 1 h 7 min of detailed routing and the final steps, after a first
       part that was stopped in detailed routing to leave memory to the
       other runs
     - 10.2 GB
     - 10,577, 1,679, 1,268, 26, 2, 2, 0

The other units have no routed figures yet.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Where the run stands
   * - rim_trk
     - reduced
     - not started
   * - rim_rd
     - reduced
     - not started

rim_lbuf, rim_order, rim_trk and rim_rd are too large to lay out whole at
the Small size, so they are laid out in the reduced build
(``make pnr PNR_BUILD=reduced PNR_UNITS=order``). rim_lbuf stays too large
in every build, and its register-file macros are laid out with its bank
(``PNR_UNITS=lbuf_bank``). `Reduced build`_ gives the reduced sizes. A run
that is stopped resumes at the step where it stopped, because the flow
keeps the results of the steps before it.

Netlist tests
~~~~~~~~~~~~~

The netlist tests run on the units that ``make pnr`` laid out, on both the
synthesized netlist and the routed one, and a target fails when either
netlist is missing. The rows without a routed netlist come from earlier runs
on the synthesized netlist alone. The routed rows ran with
``make test-netlist PNR_UNITS=<unit>`` and ``make test-netlist-reset``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Netlists
     - RTL commit
     - ``make test-netlist``
     - ``make test-netlist-reset``
   * - rim_ras
     - synthesized and routed
     - 723f856
     - 8 of 8 pass on each netlist
     - passes on each netlist
   * - rim_link
     - synthesized and routed
     - 08f5dcb
     - 14 of 14 pass on each netlist
     - passes on each netlist
   * - rim_axi_in
     - synthesized and routed
     - 9370c32
     - 1 of 1 passes on each netlist
     - passes on each netlist
   * - rim_req
     - synthesized and routed
     - c04b639
     - 1 of 1 passes on each netlist
     - passes on each netlist
   * - rim_atom
     - synthesized and routed
     - 6a6ec9e
     - 1 of 1 passes on each netlist
     - passes on each netlist
   * - rim_snp
     - synthesized and routed
     - 6a6ec9e
     - 1 of 1 passes on each netlist
     - passes on each netlist
   * - rim_lbuf_bank, reduced build
     - synthesized and routed
     - 924e87f
     - 1 of 1 passes on each netlist
     - passes on each netlist
   * - rim_order, reduced build
     - synthesized and routed
     - c04b639
     - not run, because the testbench reads internal registers of rim_order
     - passes on each netlist

The rim_lbuf_bank netlist runs the bank's own testbench, which writes and
reads every row through every port against a SECDED encoder and decoder of
its own, through taps in the macro models, so the same file runs on the RTL
and on a netlist. Its routed netlist ran with
``make test-netlist PNR_BUILD=reduced PNR_UNITS=lbuf_bank`` and the same
``make test-netlist-reset``.

The whole bridge is too large to lay out, so its netlist tests run on the
synthesized Small ``rim_top`` of the hierarchical run (`Small build`_).
``NETLIST_TOP`` names another netlist file, and ``NETLIST_TOP_TESTS``
another list of tests and seeds.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Target
     - Tests
     - Small ``rim_top`` of 924e87f, synthesized
   * - ``make test-netlist-top``
     - test_smoke_write 1, test_read_latency 16, test_write_after_reset 2,
       test_atomics 20, test_write_grant_after_timeout 106,
       test_write_timeout_ordered 80, test_write_timeout_relaxed 81 and
       test_write_timeout_id_ordered 82
     - 8 of 8 pass. Read latency 4 and 4 cycles, as on the RTL.
   * - ``make test-netlist-top-reset``
     - from unknown flops in Icarus, the outputs of the hardware reset table
       low through the reset and known for 32 cycles after it
     - passes. Built in 264 s and run in 123 s.

The last four tests answer a grant that arrives after its request timed
out. On the netlist of 723f856 each of them sent the CompAck of the late
grant again in every cycle after the first, and the RTL fix of the tracker
view is in 924e87f. On the netlist of 924e87f each sends that CompAck once
(for example at cycle 931 for tag 0x3f in test_write_grant_after_timeout)
and passes. The netlist holds 416,792 gates and 56,096 flip-flops. On the
shared machine ``make test-netlist-top`` spent 884 s in Verilator at 3.6 GB
and 3,035 s compiling with two jobs of up to 2.3 GB each, and the eight tests
ran in 2 to 49 s each. The other 52 Small tests that flip no line buffer bits
passed on the netlist of 723f856 and have not been run on that of 924e87f.
