Known issues
============

This list holds every failing test, every missed target, every feature not
yet built and every weakness found by a test, a model or by reading the
design. Each line gives the reason.

Failing tests
-------------

A test that fails is named in ``dv/cases/known_failures.txt`` with its reason
and described here, and ``make test`` then reports it as a known failure
without failing. A listed test that passes is reported with a note and does
not fail either.

No test of either list fails at present.

Failures at seeds outside the lists
-----------------------------------

``make regress`` ran test_random_stress at 60 bursts per seed on 200 Small
and 121 Large seeds before the last fixes, with the figures given in
:doc:`verification`. The design faults it found then, and what became of
them, are listed there. These seeds still fail or were not run again.

* Large seed 32 (``+STRESS_TXNS=60``): after an NDERR fence and a hardware
  reset, the lines of the failed write's burst (0x40002a00 to 0x40002ac0)
  differ at their homes from the reference, which counts one write on each
  and poison 0x8 on the first. Whether the reference or the design is wrong
  is not sorted.
* Large seed 26 (``+STRESS_TXNS=60``): a snoop is not answered before the
  link goes down. Not yet sorted.
* Large seed 51 hangs with a tag still open at its home, and Large seed 56
  waits for a link that never comes up again. Neither is sorted, and nothing
  in test_random_stress stops a run that waits for the link.
* Small seed 97 and Large seed 22 (``+STRESS_TXNS=60``) failed on the
  kept-grant check before the home model fix and were not run again.
* On the landed RTL, Large seeds 106 to 200 (``+STRESS_TXNS=60``) gave 7
  failures. Seeds 116 and 168 showed a testbench fault, a read passing a held
  read of its line, which :doc:`verification` lists as fixed. The other five
  are not sorted. Seeds 121 and 183 stop on the 20,000-cycle watchdog with
  three and four transactions outstanding. Seeds 167 and 192 report a snoop
  not answered before the link went down. Seed 106 returns an SLVERR R beat
  that the reference did not expect.
* Large seeds 201 to 240 (``+STRESS_TXNS=60``) gave 2 failures, both
  apparently testbench faults that are not yet fixed. In seed 219, as in
  seeds 167 and 192, the snoop that the link check reports as unanswered
  arrived in the cycle after the test injected its parity error, so its SNP
  flit was most likely the one with bad parity, which the bridge drops. The
  home model still expects that snoop to be answered. In seed 210 a
  refused ID-ordered partial write of a fenced stream fails in its retry
  wait, and an atomic of another stream on the same line is then granted.
  The home model finishes the refused piece but still checks the atomic's
  grant against the version of the line that includes the failed write.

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

* No register shows how many trackers are parked. test_timeout_generations
  forces parking by marking more than three generations per tracker and
  checks ``ERR_PARKED``, but cannot check a parked count. ``ERR_PARKED`` is
  logged for every parked tracker, since no threshold register exists.
* The order in which rim_req places new reads and new writes in its REQ
  slots is not specified, so test_read_flood_write_progress allows four
  cycles of slack in its bound.

Missed or unmeasured targets
----------------------------

* Synthesis covers the Small rim_top, the Small rim_ras and six units of the
  Large build (rim_ras, rim_link, rim_atom, rim_axi_in, rim_snp and
  rim_lbuf, where the run finished). rim_order, rim_trk, rim_req and rim_rd
  of the Large build and the Large rim_top have not been synthesized. The
  other Small unit rows of the README predate the latest fixes and have no
  hold figure.
* The Small rim_top misses hold at the fast corner by 2 ps after synthesis,
  on the path from a rim_axi_in operand register straight into a rim_atom
  operand macro, whose hold time the ideal clock does not cover. It meets
  setup with 600 ps to spare, so the rim_order and rim_trk commit loop needs
  no register. The run read the RTL before the latest fixes.
* The array check of ``make synth-arrays`` does not finish on the Large
  build of rim_req within 30 minutes, while the Small build takes seconds,
  so that unit is not checked for inferred arrays over the flow's limit.
* ``make pnr`` closes rim_ras only. The port delays of the SDC are now
  timed from the clock at a register of the unit, and rim_link,
  which missed hold by 97 ps when they were timed from the clock port, now
  meets hold after clock tree synthesis with no hold buffer. Its detailed
  routing was stopped in the first pass, at the rate of about two hours per
  pass on the loaded machine, so it has no routed figures.
* rim_axi_in, rim_req, rim_atom and rim_snp (23,000 to 33,000 cells) have
  been synthesized by ``make pnr`` but not placed and routed, so no
  register-file macro has been laid out.
* rim_lbuf (66,811 cells after synthesis by ``make pnr``), rim_order,
  rim_trk and rim_rd are too large to lay out whole and have no reduced
  configuration. A configuration with fewer trackers gives rim_lbuf fewer
  rows than the 64 or 128 that the RAM wrapper maps to a register-file
  macro, so the wrapper must first map a smaller macro. No unit of the Large
  build has been laid out.
* ``make test-netlist`` and ``make test-netlist-reset`` fail for every unit
  without a routed netlist, which is every unit but rim_ras.
* ``make test-netlist-top`` has not run on the synthesized Small rim_top,
  because its Verilator build did not finish in the time it was given (see
  :doc:`verification`). So no top-level test has passed on a netlist yet.
  ``make test-netlist-top-reset`` passes on the same netlist. The top-level
  netlist tests leave out the bound checkers, the cover modules and the line
  buffer bit flips, so the ECC tests and test_random_stress cannot run on a
  netlist. No top-level netlist test has run on the Large build or on a
  routed netlist, since neither exists.
* CI time: see the README. The 30-minute aim and the two-core figure are
  given there as measured.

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
   * - ``snoop_in_retry_wait``
     - A tracker waits in ``TRK_RETRY_WAIT`` only for a refused ownership
       request, so it holds no line and a home that keeps the protocol does
       not snoop it. A refused WriteBackFull, which used to wait there, is
       now a link protocol violation.
   * - ``snoop_in_fill``, ``snoop_in_read_data``, ``snoop_in_write_ptl``
     - A home that keeps the protocol sends no such snoop (none before
       CompAck, none to a ReadOnce or to an escalated write), and the
       tracker testbench does not drive one.

Design gaps
-----------

* A RetryAck to a WriteBackFull, which the home never sends, is reported as
  a link protocol violation, but the tracker keeps its committed line in
  ``TRK_WRITE_BACK``, so the drain ends only by its timeout, and never when
  ``drain_timeout`` is zero. A CompDBIDResp dropped for bad parity does the
  same. Only the tracker testbench covers the RetryAck
  (test_write_back_retry). No top-level test sends one.
* ``rim_list`` in ``rtl/common`` is not instantiated by any unit. It has a
  unit testbench and a formal proof, and is kept as a common piece.

Formal proofs
-------------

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

Testbench weaknesses
--------------------

* test_fill_snoop_bank_conflict does not make a snoop or a write-back read
  meet a fill that rim_lbuf still queues, although its fills reach CompAck 5
  to 40 cycles after their CompData. rim_trk now completes a fill only on
  rim_lbuf's report of the row write, and the tracker testbench's
  test_fill_race drives that race directly.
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
* The home model serves the pieces of a line in arrival order and cannot
  tell which read's ReadOnce arrives when a read passes a held read of the
  same line. It takes the request as the held read's, and the reference
  model moves the served line to the passing read at that read's first R
  beat, provided the two have different ARIDs and see the same version of
  the line. The predecessor check of the passing read is therefore made at
  that R beat, not at its ReadOnce. A write of another stream that passes a
  held read of its line is not handled this way and would be reported as a
  request out of order. test_random_stress reads only lines that no other
  stream writes, so it never sends that case.
* test_random_stress flips two bits only in full-line writes that wait for
  their grant, and does not model the poison of a two-bit flip that a fill,
  a snoop of an uncommitted line or the atomic ALU would find.
* The home model does not answer a late grant to a write that timed out, so
  no test delays a write's grant past its timeout and then sends it. Write
  timeouts in test_random_stress use grants that never come, which only a
  link reset ends.
* ``dv/mutants/run_mutants.py`` applies a row's fault at the drawn line
  number when the drawn text is there, and otherwise at the nearest line
  that holds it. A row whose statement has moved can therefore fault another
  statement with the same text, as row M31 now does. The other rows were not
  checked for this.
* The rim_ras testbench leaves ``ras_order_fence_set`` unconnected, so
  neither the unit test nor the netlist test of rim_ras checks that output.

Surviving mutants
-----------------

These deliberate test bugs from the mutant table survive the unit test named
in their row. No test kills them, and neither has been proved equivalent to
the design.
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
       Later edits of rim_trk_array.sv put the same text, ``d.failed =
       1'b1;``, of the Evict step at the row's line 168, and the runner
       applies the fault where the drawn text is found, so ``make mutants``
       now faults the Evict step, which test_grant_errors kills. The drawn
       statement of the read-fail step is unchanged and still survives, so
       the row stays named here.