Known issues
============

This list holds every failing test, every missed target, every feature not
yet built and every weakness found by a test, a model or by reading the
design. Each line gives the reason.

Failing tests
-------------

A test that fails is named in ``dv/cases/known_failures.txt`` with its
reason and described here, and ``make test`` then reports it as a known
failure without failing.

* test_random_stress seed 91 fails in both builds. A new request spends a
  kept CreditGrant while a refused tracker has waited on the same home for
  more than 16 cycles (see the first design fault under the next heading).
  Seed 92 passes in both builds.

Failures at seeds outside the lists
-----------------------------------

* test_random_stress fails at many seeds of ``make regress``, for the design
  faults below. Each was sent for a fix with its seed, stimulus, expected
  result and what was seen. The seeds and counts are in :doc:`verification`.

  * A new request spends a kept CreditGrant while a refused tracker has
    waited on the same home for more than 16 cycles, against the rule of
    the coherent-port chapter. A refused read then times out in
    TRK_RETRY_WAIT and returns SLVERR. This is the most frequent failure.
  * After a parity error drains the link, B is sent for bursts whose W beats
    have not all been taken, and pieces of bursts answered at the link reset
    still request their lines, until ``rim_order_checker`` stops the run.
  * During a drain after a parity error, SnpRespData, WriteBack data and R
    data carry poison on exactly the words that take bytes from the second
    DAT flit of a Small-build fill, with correct data.
  * After a link reset one atomic was never answered (Small build).
  * After a hardware reset and an NDERR fence, a ReadUnique came for a piece
    whose burst the testbench had seen answered (Large build).
  * After a hardware reset and a link reset, a read returned OKAY data for a
    line whose home never sent it (Small build).

* The tracker testbench's test_drain_timeout, Large build, seed 5 (the list
  runs seed 1) hangs: after a link reset in mid-drain one piece of 4,000 is
  never freed, and the cycle watchdog ends the run. Seeds 2 to 4 pass, and
  seeds 2 to 5 pass in the Small build. The cause is not yet found.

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

* The coherent-port chapter does not say whether a WriteBackFull or an Evict
  spends a kept CreditGrant. The bridge sets ``credited`` on them and spends
  the grant. The testbench takes only ReadOnce, ReadUnique, MakeUnique and
  WritePtl as spending it, so a test in which a kept grant meets a
  write-back fails. test_random_stress accepts both readings unless
  ``+STRICT_KEPT_GRANT=1`` is given.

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
  That path through both units is timed only in part by the unit runs.
* rim_order in the Large build reached technology mapping after 9 minutes
  with 2.2 GB of memory and was stopped unfinished after 18 minutes, so it
  has no figures. The other units of the Large build and rim_top as a whole
  have not been synthesized, no unit has been timed at the fast corner, and
  the layout (``make pnr``) does not exist.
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
