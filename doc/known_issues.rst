Known issues
============

This list holds every failing test, every missed target, every feature not
yet built and every weakness found by a test, a model or by reading the
design. Each line gives the reason.

Failing tests
-------------

A test that fails is named in ``dv/cases/known_failures.txt`` with its reason
and described here, and ``make test`` then reports it as a known failure
without failing. Two design-gap tests and one coverage-hole test fail today
in both builds, each on one of the design gaps listed below. Every other test of both lists passes.
without failing. Six design-gap tests fail today in both builds, each on one
of the design gaps listed below, and so do three of the four runs of
test_random_stress.
of the design gaps listed below, and so do both seeds of test_random_stress
in the Large build and one in the Small build.
Every other test of both lists passes.
of the design gaps listed below. Every other test of both lists passes.

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Test
     - Seed
     - What fails
   * - ``test_evict_retry_ack``
     - 64
     - The RetryAck to an Evict makes the tracker send the Evict again, so no
       protocol violation is logged and the link is not reset.
   * - ``test_write_ptl_poison``
     - 65
     - The WritePtl data carries the line poison 0x6f instead of the W poison
       0x09.
   * - ``test_snoop_evict_no_credit``
     - 87
     - The owned write that a fence fails waits for a REQ credit for its
       Evict, and a snoop of its line in that time is answered with SnpResp.
       Once REQ credits are given again the Evict is never sent, so the home
       keeps the request open. The tracker chapter asks for the Evict, and
       the interface chapter has the home answer an Evict that crossed a
       snoop with Comp.
   * - ``test_link_two_errors``
     - 66
     - When the bad SNP parity and the RSP violation arrive in one cycle, only
       ``ERR_LINK_PARITY`` is logged and ``RegErrorOverflow`` stays clear. One
       or two cycles apart, both are logged.
   * - ``test_random_stress``
     - 91, 92
     - Large seed 91: a new request spends a kept CreditGrant while a refused
       tracker has waited on the same home for more than 16 cycles. Large
       seed 92: after a link reset a read returns OKAY data for a line whose
       home never sent it. Small seed 92: a refused read is passed over for
       its CreditGrant, times out in TRK_RETRY_WAIT and returns SLVERR. Small
       seed 91 passes.
       tracker has waited on the same home for more than 16 cycles. Small
       seed 92: a refused read is passed over for its CreditGrant, times out
       in TRK_RETRY_WAIT and returns SLVERR. Large seed 92: from cycle 15161
       read 387 returns OKAY beats of line 0x145001880 before its home has
       sent that line. Small seed 91 passes.

Failures at seeds outside the lists
-----------------------------------

test_random_stress fails at many seeds of ``make regress`` for the design
faults below. Each was sent for a fix with its seed, stimulus, expected result
and what was seen. The counts are in :doc:`verification`.

* A new request was reported to spend a kept CreditGrant while a refused
  tracker waited on the same home. At Large seed 91 and Small seed 92 this
  was a testbench fault, now fixed (see :doc:`verification`). The other seeds
  that failed this way in the stress results were not run again with the
  fixed testbench.
* After a parity error drains the link, B is sent for bursts whose W beats
  have not all been taken, and pieces of bursts answered at the link reset
  still request their lines (the gap of test_burst_across_link_reset).
* After a hardware reset and a link reset, a read returned OKAY data for a
  line whose home never sent it (Small build). Large seed 25 with
  ``+STRESS_TXNS=60`` shows the same at cycle 906 with neither reset before
  it, after a write timeout only.
* After an NDERR fence and a hardware reset, the lines of the failed write's
  burst (0x40002a00 to 0x40002ac0) differ at their homes from the reference,
  which counts one write on each and poison 0x8 on the first (Large seed 32
  with ``+STRESS_TXNS=60``). Whether the reference or the design is wrong is
  not yet sorted.
* After a link reset one atomic was never answered (Small build).
* After a hardware reset and an NDERR fence, a ReadUnique came for a piece
  whose burst the testbench had seen answered (Large build).
* After a link reset, a read returns OKAY data for a line whose home never
  sent it. The Small seed 106 of the stress results no longer fails with the
  merged design. Large seed 92, run with a testbench built without coverage
  (``RIM_COVERAGE=0``), fails this way at cycle 15161 on the FIXED read 387,
  whatever the fix to the home model. The cause is not isolated.

Top-level ECC coverage
----------------------

At the top level a corrected and an uncorrectable error are each tested for
SnpRespData, WriteBack data, the atomic ALU and R data (the eight
``test_ecc_*`` tests), and an uncorrectable error for a fill
(test_fill_uncorrectable_poison). test_random_stress adds single-bit flips in
any live row and two-bit flips in waiting full-line writes. Every flip goes
through a simulation-only hook into the RAM wrapper's array. These cases are
not covered at the top level:

* A corrected error found by a fill.
* An error in the byte mask word or the poison word of a row, which only the
  unit testbench of rim_lbuf injects.
* An uncorrectable error found by WritePtl data, which test_random_stress
  reaches only when a flipped write escalates.
* Two errors found in one cycle, which ``RegEccCorrected`` and
  ``RegEccUncorrected`` count once.

The ECC tests wait a fixed 40 cycles after the row is complete before they
flip the bits. A later row write would make the tests fail rather than pass
wrongly.

Open questions
--------------

* The specification chapters do not yet state four rules that the
  design-gap tests check: a CreditGrant from a home with no refusal
  outstanding is an unexpected message (the errors chapter still says a
  CreditGrant is never unexpected), a RetryAck to an Evict is an unexpected
  message, every snoop that arrives before the link is taken down is answered
  before it goes down, and the pieces of a burst failed by the link reset
  never reach the mesh.
* Which of a parity error and a protocol violation found in one cycle fills
  the first-error log is not specified. test_link_two_errors accepts either.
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
  have not been synthesized, no unit has been timed at the fast corner, and
  the layout (``make pnr``) does not exist.
* The coverage target does not exist yet.
* The Small rim_top misses hold at the fast corner by 2 ps after synthesis,
  on the path from a rim_axi_in operand register straight into a rim_atom
  operand macro. It meets setup with 600 ps to spare, so the rim_order and
  rim_trk commit loop meets the clock. Figures from ``make synth``.
* No unit of the Large build has been synthesized, and neither has rim_top
  of the Large build. The Large rim_order run of an older RTL was stopped
  unfinished in technology mapping after 18 minutes with 2.2 GB of memory.
* The Small unit rows of the synthesis table, except rim_ras, predate the
  latest fixes to those units and have no hold figure.
* The array check of ``make synth-arrays`` does not finish on the Large build
  of rim_req within 30 minutes, while the Small build takes seconds, so that
  unit is not checked for inferred arrays over the flow's limit.
* The layout (``make pnr``) does not exist.
  have not been synthesized, and no unit has been timed at the fast corner
  after synthesis.
* Coverage and formal targets do not exist yet.
* CI misses its ten-minute aim. ``.ci/run`` from a clean clone took 1,755 s
  on a shared eight-core machine, mainly for the Verilator builds, the
  top-level tests and the mutant runs. It has not been timed on two cores,
  where it takes longer.
* ``make ci`` calls ``make formal``, which does not exist yet, so CI stops
  there until that target is added.
* CI has not been timed since the tests were built with coverage. The parts
  were timed on a shared eight-core machine with a load average of 12 to 20
  from other work, as the README gives. The Large top-level build alone took
  1,056 s and 1,261 s there, so the 30-minute aim is not shown to be met. A
  run limited to two cores was not made.

Missed cover points
-------------------

These cover points are missed by every test that ``make test`` runs. Each
has count 0 and is named in ``dv/cover/known_misses.txt``, so
``make coverage`` reports it without failing.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Reason
   * - ``logged_ecc_corrected``
     - No top-level test causes a correctable ECC error. Only the line
       buffer testbench injects one.
   * - ``snoop_in_fill``, ``snoop_in_read_data``, ``snoop_in_write_ptl``
     - A home that keeps the protocol sends no such snoop (none before
       CompAck, none to a ReadOnce or to an escalated write), and the
       tracker testbench does not drive one.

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
* ERR_PARKED is logged for every parked tracker, since no threshold register
  exists.
* rim_lbuf sends line poison OR an uncorrectable error with WritePtl data,
  where the line buffer chapter asks for W poison.
* A failed owned line whose Evict waits for a REQ credit, and which a snoop
  takes with SnpResp in that time, never sends its Evict. Shown by
  test_snoop_evict_no_credit.
* A RetryAck to an Evict, which the home never sends, makes the tracker send
  the Evict again instead of reporting a link protocol violation. This was
  found by reading rim_trk and is not covered by a test.
* A RetryAck to a WriteBackFull leaves its tracker in ``TRK_WRITE_BACK``
  with its committed line, so the drain that the protocol violation starts
  ends only by the drain timeout, and never when ``drain_timeout`` is zero.
  A CompDBIDResp dropped for bad parity does the same. Only the tracker
  testbench covers the RetryAck (test_write_back_retry). No top-level test
  sends one.

Formal proofs
-------------

* ``make formal`` is not yet called by ``.ci/run``, and ``.ci/run`` does not
  check that ``sby`` and ``yices-smt2`` are installed.
* The stream order of ``rim_order`` is proved only with two trackers. With four
  trackers it is checked to 9 cycles after reset (``order_trackers4``).
  ``abc pdr`` did not decide the four-tracker proof within 10 minutes on a
  loaded shared machine, and the bounded check takes several times longer for
  each cycle added, so 9 cycles is what fits in the time of ``make formal``.
* The snoop bound proof covers the 5 cycles that ``rim_snp`` takes of the 16.
  The link register, the row read and the DAT flits of a SnpRespData are
  checked only by the top-level snoop-bound monitor.
* The proofs of ``rim_list`` and ``rim_snp`` read internal registers for their
  induction invariants. A change to those registers breaks the harness, which
  then fails ``make formal`` until it is brought up to date.
* Every proof runs at two or four trackers and two streams, not at a build's
  size.
* The end of a link drain does not wait for a SnpResp still queued in
  rim_snp.
* Pieces of bursts accepted before a drain can take trackers after the link
  reset while the link is still down, and wait for it. How rim_order's burst
  records, already answered at the reset, treat them has not been checked.
* The retry rules rely on the mesh delivering one home's RSP messages in
  order. The count of unanswered requests sent without a credit, which the
  message model needs without that order, is not implemented. The message
  model was not run again with the order rule in its place, and the two
  grant tests keep to the in-order rule, so the case of a CreditGrant that
  overtakes its RetryAck is not run.
* The pipeline model still completes WriteBack data as valid when a snoop
  meets its first flit. It has not been changed to the load point that the
  coherent-port chapter gives for a snoop crossing a write-back, and it has
  not been run again.
* ERR_PARKED is logged for every parked tracker, since no threshold register
  exists.
* rim_link reports one error event per cycle. When a parity error and a
  protocol violation are found in one cycle, only the parity error is logged.
* ``RegIrqStatus`` can set bits 0, 14 and 15 if an error event arrives with
  one of those codes. No unit sends such a code, and no test covers it.

Testbench weaknesses
--------------------

* test_fill_snoop_bank_conflict passes in both builds, so it does not show
  the gap of a fill that rim_trk counts as done while rim_lbuf still queues
  it. Its fills reach CompAck 6 to 32 cycles after the CompData in the Large
  build and 5 to 8 in the Small build, so the banks do delay the fills, but
  no snoop or write-back read met a queued fill, or the rim_lbuf assertion
  would have failed the run. The gap stays covered by that assertion alone.
* Every test checks that each snoop is answered before the link goes down,
  but of the tests that reset the link only test_drain_snoop_at_end sends
  snoops, so the check is exercised there alone.
* test_grant_errors in the tracker testbench runs without the snoop decision
  check, because its late grants leave lines recalled at the home.
* The stall watchdog of the top-level testbench counts CPU loads and stores
  as progress, so a hang in a test with CPU traffic runs to the cycle limit.
  test_random_stress stops itself after 20,000 cycles without an AXI answer
  or without an end, but the other random tests do not.
* test_random_stress accepts OKAY or SLVERR for every transaction that an
  injected error can fail: the queued and outstanding transactions of a
  stream from the injection until its fence is cleared, and every
  transaction during a link drain. A wrong SLVERR among them is not caught.
  It also skips the oldest-first grant checks for refused pieces of those
  streams, because a fenced piece can leave its retry wait long before its
  B tells the testbench.
* test_random_stress flips two bits only in full-line writes that wait for
  their grant, and does not model the poison of a two-bit flip that a fill,
  a snoop of an uncommitted line or the atomic ALU would find.
* The home model does not answer a late grant to a write that timed out, so
  no test delays a write's grant past its timeout and then sends it. Write
  timeouts in test_random_stress use grants that never come, which only a
  link reset ends.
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
   * - M31
     - rim_trk leaves a read unmarked as failed in the step that fails it
       (``act_read_fail``). That step also sends the read to
       ``TRK_READ_DATA`` or ``TRK_DONE`` and queues its SLVERR answer from
       ``rd_reported``, and in those two states nothing reads ``failed``.
       A late response finds its generation marked, a RetryAck or grant
       finds no request outstanding, and allocation clears the flag before
       the tracker is used again, so the fault changes no output and no
       test written from the specification can see it.
       ``prove_equivalent.py`` on ``rim_trk_array`` in the Small build was
       stopped undecided after 25 minutes, still cutting the design into
       partitions. A proof that matches registers one cycle deep would not
       decide it anyway, because the flag's register differs between the two
       designs. The table's two waivers are spent.
