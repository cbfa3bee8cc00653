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
* The protocol models chapter lets snoop data pass between the two WriteBack
  flits of a Small line, while the coherent-port chapter forbids any DAT flit
  between them. The design and the link model follow the coherent-port
  chapter.

Missed or unmeasured targets
----------------------------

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
* Coverage and formal targets do not exist yet.
* CI misses its ten-minute aim. ``.ci/run`` from a clean clone took 1,755 s
  on a shared eight-core machine, mainly for the Verilator builds, the
  top-level tests and the mutant runs. It has not been timed on two cores,
  where it takes longer.

Design gaps
-----------

* rim_trk counts a fill as done at its command, not when rim_lbuf writes the
  row. A snoop of a row whose write is still queued is excluded only by an
  assertion in rim_lbuf.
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
