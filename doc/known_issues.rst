Known issues
============

This list holds every failing test, every missed target, every feature not
yet built and every weakness found by a test, a model or by reading the
design. Each line gives the reason.

Failing tests
-------------

No test of the lists that ``make test`` runs fails. A test that fails is
named in ``dv/cases/known_failures.txt`` with its reason and described here,
and ``make test`` then reports it as a known failure without failing. That
file holds no test today.

Failures at seeds outside the lists
-----------------------------------

* The tracker testbench's test_drain_timeout, Large build, seed 5 (the list
  runs seed 1) hangs: after a link reset in mid-drain one piece of 4,000 is
  never freed, and the cycle watchdog ends the run. Seeds 2 to 4 pass, and
  seeds 2 to 5 pass in the Small build. The cause is not yet found.

Top-level ECC coverage
----------------------

At the top level the ECC paths are exercised only by
test_fill_uncorrectable_poison, which covers an uncorrectable error found by
a fill. That test flips stored bits through a simulation-only hook into the
RAM wrapper's array. Corrected errors, and errors found by snoop, write-back,
atomic and R reads, are exercised only by the unit testbench of rim_lbuf.

Open questions
--------------

* The 2,000-cycle recovery target after a fence clear gives no rate for the
  Small build. test_fence_target measures the Small rate (0.391 lines per
  cycle) and reports it without a limit.
* No register shows how many trackers are parked. test_timeout_generations
  forces parking by marking more than three generations per tracker and
  checks ``ERR_PARKED``, but cannot check a parked count.
* The order in which rim_req places new reads and new writes in its REQ
  slots is not specified, so test_read_flood_write_progress allows four
  cycles of slack in its bound.

Missed or unmeasured targets
----------------------------

* rim_lbuf is refused by the synthesis flow in the Small build, because its
  fill queue (``rim_lbuf_queue``, two entries of 2,108 bits) is inferred as a
  4,216-bit array, over the flow's 4,096-bit limit for arrays that are not
  macros. The row storage uses the register-file macros and is not refused.
* rim_snp is refused by the synthesis flow in the Large build, because its
  CAM line array (256 entries of 42 bits, 10,752 bits) is inferred as one
  array over the limit. The CAM compares every entry in parallel, so it
  cannot move into a register-file macro, and its storage must be written so
  that it is not inferred as one array.
* rim_order meets the clock alone, with 343 ps to spare, but its commit grant
  is combinational from rim_trk's ``trk_order_commit_ready`` over 31 cells.
  That path through both units is timed only in part by the unit runs. A
  register at the unit boundary keeps two commits per cycle, because rim_order
  marks an entry resolved at its grant, but it moves the commit one cycle
  after the snoop decision of the same cycle. The rule that a commit and a
  snoop on one tracker in one cycle are decided for the commit would then
  have to become a rule for the snoop, so no register is placed yet.
* rim_order in the Large build reached technology mapping after 9 minutes
  with 2.2 GB of memory and was stopped unfinished after 18 minutes, so it
  has no figures. The other units of the Large build and rim_top as a whole
  have not been synthesized, and no unit has been timed at the fast corner
  after synthesis.
* Coverage and formal targets do not exist yet.
* CI misses its ten-minute aim. ``.ci/run`` from a clean clone took 1,755 s
  on a shared eight-core machine, mainly for the Verilator builds, the
  top-level tests and the mutant runs. It has not been timed on two cores,
  where it takes longer.

Layout and netlist tests
------------------------

* ``make pnr`` closes only rim_ras of the Small build. rim_snp (about 30,000
  cells) and the other units have not been laid out, because a layout of
  30,000 cells takes about an hour and the runs go one at a time. No unit of
  the Large build has been laid out.
* The units that hold the register-file macros (rim_lbuf, rim_trk, rim_rd,
  rim_atom) have not been laid out, so the line buffer in the fakeregfile
  macros has not been through layout.
* Each unit is laid out against the port delays of the shared constraints,
  so a path that runs through two units is timed only against those budgets.
* rim_link does not close in layout. The first run stopped at pin placement,
  because at the shared 40% core utilization its die edge holds 2,624 of its
  3,344 pins. The second run, at 22%, stopped in clock tree synthesis when the
  hold repair reached the flow's buffer limit, with the worst hold slack at
  −97 ps over both corners (``make pnr PNR_UNITS=link``). The endpoints in the
  repair log are flops loaded from input ports and reset pins fed from
  ``rst_n``. The minimum input delay of the shared constraints is timed from
  the clock at the port, while the flops inside get the clock through a
  four-level tree, so every such path misses hold by about the insertion
  delay. Because every unit shares one clock tree, the minimum input delay
  should include the launching unit's clock insertion delay. That is a change
  to the constraints shared with synthesis and has not been made. rim_ras,
  with 404 pins, closes with the same constraints.
* rim_req (about 31,000 cells) has no layout figures yet.
* The top-level netlist test, test_smoke_write and test_read_latency on the
  netlist of rim_top, has not been run, because rim_top has no synthesized
  netlist yet. The unit testbenches of the laid-out units run on their
  netlists instead (``make test-netlist``).

Design gaps
-----------

* rim_trk counts a fill as done at its command, not when rim_lbuf writes the
  row. A snoop of a row whose write is still queued is excluded only by an
  assertion in rim_lbuf.
* The end of a link drain does not wait for a SnpResp still queued in
  rim_snp.
* The retry rules rely on the mesh delivering one home's RSP messages in
  order, and the message model checks them with that order. rim_link does not
  yet report a CreditGrant from a home with no open refusal as a link protocol
  violation, so a mesh that breaks the order is not detected. A copy of the
  message model without the order shows that such a grant is the first sign
  of the break.
* No top-level test splits a write or a read burst across a link reset. The
  rule is covered by the unit tests of rim_axi_in, rim_order and rim_rd
  (test_link_reset_split, test_order_link_reset and the record cut phase of
  tb_rim_rd).
* ERR_PARKED is logged for every parked tracker, since no threshold register
  exists.
* rim_lbuf sends line poison OR an uncorrectable error with WritePtl data,
  where the line buffer chapter asks for W poison.
* A RetryAck to an Evict, which the home never sends, makes the tracker send
  the Evict again instead of reporting a link protocol violation. This was
  found by reading rim_trk and is not covered by a test.
* rim_link reports one error event per cycle. When a parity error and a
  protocol violation are found in one cycle, only the parity error is logged.
* ``RegIrqStatus`` can set bits 0, 14 and 15 if an error event arrives with
  one of those codes. No unit sends such a code, and no test covers it.

Testbench weaknesses
--------------------

* test_link_parity runs with failures allowed and never clears the fence
  that the lost line sets, so it cannot catch wrongly failed traffic after the
  restart. The fence itself is checked by test_drain_fences_stream.
* test_fill_uncorrectable_poison waits a fixed 30 cycles for the write's row
  to be written before it flips the bits. If the row write came later, the
  poison checks would fail rather than pass wrongly.
* test_grant_errors in the tracker testbench runs without the snoop decision
  check, because its late grants leave lines recalled at the home.
* The rim_ras testbench leaves ``ras_order_fence_set`` unconnected, so
  neither the unit test nor the netlist test of rim_ras checks that output.

Surviving mutants
-----------------

These deliberate test bugs from the mutant table survive the unit test named
in their row. No test kills them and they are not equivalent to the design.
They are named in ``dv/mutants/known_survivors.txt``, so ``make mutants``
reports them without failing, while any other survivor fails the run.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Fault and reason
   * - M24
     - rim_rd prefers a record visit over a piece visit in the first conflict
       after reset. This changes only the order of R beats of different IDs,
       which the interface leaves free, so no test written from the
       specification can see it. It is not equivalent cycle by cycle.
   * - M25
     - rim_trk marks an Evict as cancelled when it is sent. The flag is read
       only when the Evict gets a RetryAck, which the home never sends (see
       the design gaps above).
