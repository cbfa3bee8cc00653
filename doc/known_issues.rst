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

No test of either top-level list failed in the last run of ``make test``.

Failures at seeds outside the lists
-----------------------------------

``make regress`` ran test_random_stress at 60 bursts per seed on 200 Small
and 121 Large seeds before the last fixes, with the figures given in
:doc:`verification`. The design faults it found then, and what became of
them, are listed there. The later sweeps of test_random_stress_short, on
Small seeds 1 to 200 and 401 to 500 and Large seeds 201 to 240 and 301 to
460, found one more design fault, now fixed, and testbench faults, all fixed.
Each seed that failed in them passes on the landed RTL and testbench. The
seeds that passed were not all run again on the landed state.

* With the testbench before its credit starvation fix, Small seed 65 stopped
  on the rim_order assertion "record counts more pieces than it waits for"
  in the cycle after the link reset, because rim_trk picked a done report in
  the reset cycle for a piece that the reset answered. rim_trk now holds
  order reports off in that cycle. The current testbench ends the starvation
  on time and the seed passes, so no test in the lists reaches that cycle.

Failures on the synthesized netlist
-----------------------------------

The build of ``make test-netlist-top`` on the Small rim_top of 723f856 also
ran the 56 other tests of the Small list that flip no line buffer bits (see
:doc:`verification`). Four of them fail on the netlist and pass on the RTL,
all on the CompAck that answers a late grant. These tests are outside the
target's own list, so ``make test-netlist-top`` still passes.

* test_write_grant_after_timeout seed 106: the netlist sends the CompAck of
  the late grant (tag 0x3f) at cycle 931, as the RTL does, and then sends it
  again in every cycle until the test ends at cycle 1124. The home model
  reports each extra one as a CompAck without a grant.
* test_write_timeout_ordered, test_write_timeout_relaxed and
  test_write_timeout_id_ordered (seeds 80 to 82) fail the same way on tag
  0x3e from cycle 1530.

The cause is in the RTL and is now fixed there. rim_trk_array hands
``mark_next()`` the selector's load masked by ``ack_current`` and
``wb_current`` of the tracker view, but only ``entry_decide()`` set those two
fields, on its own copy of the view, so the view that ``entry_finish()``
reads never had them written. Verilator reads the unwritten bits as zero and
passes every load on. The synthesis front end leaves them undefined and the
optimizer takes them as one, which removes the load, so a late mark keeps
its ``owed`` bit for good. ``entry_view()`` now sets both fields.

The cause was found by comparing rim_trk_array of the Small build with its
own netlist, read and synthesized with ``read_slang`` and ``synth -flatten``
as the flow does, in one Verilator testbench on random events. The wrapper,
testbench and script of that comparison are not part of the repository and
no make target runs it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - RTL
     - RTL against its netlist over 200,000 random cycles
   * - before the fix
     - first mismatch at cycle 20. Tracker 3 keeps the ``marked`` and
       ``owed`` bits of generation 0 after the load and asks for the late
       CompAck again. 199,961 cycles disagree.
   * - with the fix
     - no cycle disagrees. 15,420 loads hit a tracker that asked for a late
       CompAck.

The four tests have not yet been run on a netlist of rim_top synthesized from
the fixed RTL, so they stay here until that run. A bridge that repeats a
CompAck without end breaks the coherent port protocol, so this blocks release
1.0 until that netlist passes them.

Before the fix the RTL itself also passed a load of the current CompAck or
the current write-back or WritePtl data on to the marks. A tracker that owed
a current and a late CompAck in the same cycle would have lost the late one.
Whether any test reaches that case was not checked.

An automatic function variable that is read before it is written reads as
zero in Verilator and as any value in synthesis, and neither Verilator's
lint nor the elaboration check reports it. The RTL holds no other function
that writes one of its own arguments, but a field of a local struct that is
left unwritten on some path is not checked for.

Top-level ECC coverage
----------------------

At the top level a corrected and an uncorrectable error are each tested for
SnpRespData, WriteBack data, the atomic ALU and R data (the eight
``test_ecc_*`` tests), an uncorrectable error for a fill
(test_fill_uncorrectable_poison), a corrected error for a fill, both kinds in
the byte mask word and in the poison word, both kinds in two words found by
one read, and an uncorrectable error found by WritePtl data in a word that
the byte mask sends and in one that it does not (the tests of
``dv/tests/rim_tb_tests_ecc_rows.svh``). Both kinds are also tested in the
byte mask word found by WritePtl data and in the poison word found by a fill
(``dv/tests/rim_tb_tests_ecc_fields.svh``), and in errors found in one cycle
by both banks of the Large build (``dv/tests/rim_tb_tests_ecc_banks.svh``).
test_random_stress adds single-bit flips in any live row and two-bit flips in
waiting full-line writes. Every flip goes through a simulation-only hook into
the RAM wrapper's array. These cases are not covered at the top level:

* The two-bank tests bring together only a WriteBack data read and a fill
  read, or two fill reads. Snoop, atomic and R data reads meeting a read of
  the other bank are not forced.

Missed or unmeasured targets
----------------------------

* Synthesis covers the Small rim_top and the Small units except rim_trk and
  rim_lbuf. The rim_trk run was stopped in ABC after 24 minutes for lack of
  time, and rim_lbuf was not started. It also covers seven units of the
  Large build (rim_ras, rim_link, rim_atom, rim_axi_in, rim_snp, rim_lbuf and
  rim_rd). The Large rim_lbuf, rim_ras and rim_link rows predate the latest
  changes to those units.
* The Large rim_order, rim_trk and rim_req and the Large rim_top have not
  been synthesized to the end, so the Large build is not shown to close at
  360 MHz and no path between its units has been timed. The README gives
  where each run stopped. The hierarchical rim_top run was stopped before
  cell mapping with its memory still growing, and ABC alone takes over an
  hour on the Large rim_rd, so a Large rim_top run needs a machine with
  several free cores for some hours.
* The Small rim_top is synthesized hierarchically, so no logic is optimized
  across the kept unit boundaries. Its setup slack before placement is
  145 ps, on a path of 52 cells from a rim_order tracker register into a
  rim_trk response register, and the whole bridge has not been laid out, so
  the wire delay of the paths between units is not known. The Small rim_link,
  rim_ras, rim_req and rim_lbuf rows predate the latest changes to those
  units.
* Hold before placement is thin wherever a register drives a fakeregfile
  macro pin with no logic between them, because the macro models give every
  input a fixed 50 ps hold time at both corners. A flat Small rim_top missed
  hold on such a path. The hold repair of ``make synth`` found no violation
  in any netlist measured since, so it has not been seen closing such a miss
  on a full netlist. In the rim_atom layout a repair to zero slack left an
  operand macro pin 3.7 ps short at the fast corner after global routing.
  Layout now repairs hold to a 20 ps margin, which no routed run has used
  yet.
* ``make pnr`` closes rim_ras only. The detailed routing of rim_link on
  723f856 was killed by the out-of-memory killer in its second pass, when
  the machine ran out of memory. It resumes at detailed routing with
  ``make pnr PNR_UNITS=link``. After global routing it meets setup by
  827.3 ps and hold by 25.1 ps.
* rim_atom, the first unit with register-file macros to be placed, has no
  routed figures yet. After global routing it had a hold slack of -3.7 ps,
  from the repair to zero slack described above. Its detailed routing was
  stopped in its fourth pass with 421 violations left, when the time for the
  run was up, and it has not been run again with the 20 ps margin.
* rim_axi_in, rim_req and rim_snp (23,000 to 33,000 cells) and the reduced
  rim_order (31,417 cells) have been synthesized but not placed and routed.
* rim_lbuf is too large to lay out whole in any build. In the reduced build
  it has 69,379 cells after synthesis, because its fill, write-back, snoop
  and W piece queues hold whole lines and keep their depths in every build.
  Its bank, rim_lbuf_bank, holds the register-file macros and has 40,667
  cells in the reduced build, above the 35,000 cells that one layout run
  takes within its memory and time. Neither has been laid out yet. The
  rim_lbuf testbench flips stored bits through the RAM wrapper's hierarchy,
  which a flat netlist does not keep, so ``make test-netlist`` cannot build
  it around a rim_lbuf netlist, and rim_lbuf_bank has no testbench of its
  own. Only ``make test-netlist-reset`` runs on the line buffer netlists. No
  unit of the Large build has been laid out.
* rim_rd and rim_trk are too large to lay out in the reduced build too
  (53,022 and 49,701 cells). rim_rd is held up by line-wide queues and
  registers that keep their size in every build. rim_trk is mostly
  per-tracker logic and shrinks with fewer trackers, but the RAM wrapper maps
  no array of fewer than 32 rows to a macro, so no build has fewer than 32
  trackers.
* The reduced build's top-level list leaves out the 21 tests of the Small
  list that drive streams 8 to 15, because the reduced build has 8 streams.
  Those behaviours are covered in the Small build only.
* The testbenches name the build Large or Small from ``IsLarge`` alone, so
  the logs of the reduced build call it the Small build.
* ``make test-netlist`` and ``make test-netlist-reset`` fail for every unit
  without a routed netlist, which is every unit but rim_ras.
* The top-level netlist tests have run only on the synthesized Small
  rim_top. ``make test-netlist-top`` runs the four tests of its list, and
  the other Small tests have run once on the same build, with the four
  failures given above. They leave out the bound checkers, the cover modules and the line
  buffer bit flips, so the ECC tests and test_random_stress cannot run on a
  netlist. Verilator simulates each standard cell from its Liberty function,
  checked against the stock cell models in Icarus before each build, because
  it does not finish the netlist with the cell models themselves. No
  top-level netlist test has run on the Large build or on a routed netlist,
  since neither exists.
* CI time: see the README. The 30-minute aim and the two-core figure are
  given there as measured.

Design gaps
-----------

* rim_lbuf queues four uncorrectable events per bank and counts 15 waiting
  corrected events, and sends one event per cycle. When both banks find
  uncorrectable errors in most cycles for several cycles in a row, as a
  failed macro could cause, uncorrectable events are lost with a bound
  checker error, and corrected events beyond the count are lost silently.
* A response dropped for bad parity, or a CompDBIDResp dropped for its
  response error, holds the link drain until the write-back or Evict wait
  times out. With ``RegTimeoutBase`` and ``drain_timeout`` both at zero such
  a drain does not end, as the errors chapter states.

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
* The proofs of ``rim_snp`` read internal registers for their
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
  but of the directed tests that reset the link only test_drain_snoop_at_end
  and test_write_back_retry_ack_snooped send snoops. The check leaves out a
  hardware reset, which abandons every transaction as the reset chapter
  gives, a snoop whose flit the mesh sent with bad parity, which the bridge
  drops, and, in test_random_stress, a snoop that arrived less than 16
  cycles before a drain that its timeout ended. The last is judged from the
  cycle in which the test saw the link error, so a drain that ends by itself
  just at the timeout is also excused.
* test_grant_errors in the tracker testbench runs without the snoop decision
  check, because its late grants leave lines recalled at the home.
* The tracker testbench compares the lines at its home with the performed
  writes only at the end of a test. A wrong write that a later full-line
  write covers is not seen, which is why a WritePtl that the home model
  performed in spite of its NDERR showed in only one of 30 Large seeds of
  test_fail_snoop (see :doc:`verification`).
* The stall watchdog of the top-level testbench counts CPU loads and stores
  as progress. The random tests (test_random_writes, test_random_mixed,
  test_reset_midtraffic, test_reset_atomics, test_link_parity,
  test_throughput_ordered, test_throughput_snooped and
  test_fill_snoop_bank_conflict) also stop after 10,000 cycles without an
  AXI handshake while a transaction is outstanding, and test_random_stress
  after 20,000 cycles without an AXI answer, without an end or with the link
  down. A directed
  test with CPU traffic that hangs still runs to its cycle limit.
* test_random_stress accepts OKAY or SLVERR for every transaction that an
  injected error can fail: the queued and outstanding transactions of a
  stream from the injection until its fence is cleared, and every
  transaction during a link drain. A wrong SLVERR among them is not caught.
  It also skips the oldest-first grant checks for refused pieces of those
  streams, because a fenced piece can leave its retry wait long before its
  B tells the testbench.
* After a hardware reset the reference model stops comparing every line that
  holds a version whose data its home has not seen, because the reset leaves
  it open whether that piece was performed. A failed piece whose data
  reached its home before the reset looks performed to the reference, so
  that fault is not caught.
* Once a write or atomic fails, at its SLVERR or at its home when it sends
  Evict, gets a grant with an error or leaves its retry wait, the reference
  model stops comparing its line for the rest of the run, because the line's
  later versions still hold the failed bytes. Later writes to that line are
  then checked only against the line that their home granted, and ReadOnce
  data and CPU loads of that line are not compared with a version.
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
* The home model takes a line back at the CompAck of a late grant only when
  a test marks the grant as late, as test_write_grant_after_timeout does.
  Write timeouts in test_random_stress use grants that never come, which
  only a link reset ends.
* The rim_ras testbench leaves ``ras_order_fence_set`` unconnected, so
  neither the unit test nor the netlist test of rim_ras checks that output.

Surviving mutants
-----------------

This deliberate test bug from the mutant table survives the unit test named
in its row. No test kills it, and it has not been proved equivalent to the
design. It is named in ``dv/mutants/known_survivors.txt``, so
``make mutants`` reports it without failing, while any other survivor fails
the run.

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
