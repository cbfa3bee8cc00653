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

Two Large seeds can run out of time on a loaded machine.

* Large test_random_stress seeds 91 and 92 can reach the 600 s wall-clock
  limit of ``dv/run_top.sh`` on a machine loaded to about 25. Run without the
  limit, both pass (22,611 and 22,855 cycles). On a machine without other
  load they pass within it. In the runs of :doc:`verification` under
  two-bit flips in partial writes, most of the processor time of
  test_random_stress went to the z3 solver behind the ``randomize()`` calls
  of the AXI headers, whose many short exchanges with the simulation each
  wait for a free core on a loaded machine.

Failures at seeds outside the lists
-----------------------------------

``make regress`` ran test_random_stress at 60 bursts per seed
(``+STRESS_TXNS=60``) with the response predictions and the unknown-byte
reference given in :doc:`verification`. On Small seeds 1 to 200, 191 passed
and 9 failed, and on Large seeds 1 to 107, 106 passed and 1 failed. Every
failure was a testbench fault and is fixed. The nine Small seeds pass on the
fixed testbench. Large seed 1 failed because the stress test restored a
flipped row before its committed write-back. The Small sweep was run again on
e6f2ceb, which holds the landed RTL, and all 200 seeds passed. On bdb6ecd,
with the fixed testbench, Large seeds 1 to 200 at 60 bursts, Large seeds 201
to 260 at 120 bursts and Small seeds 201 to 260 at 60 bursts all passed, with
no seed cut by time.

On 6a6ec9e, ``make regress`` ran Small seeds 261 to 420 at 60 bursts and
Large seeds 261 to 300 at 120 bursts, and the other random tests of the lists
ran at Small seeds 1001 to 1020 and Large seeds 1001 to 1015, as
:doc:`verification` gives under Sweeps on 6a6ec9e. Small seeds 421 to 720 at
60 bursts and Large seeds 301 to 340 at 120 bursts followed. No design fault
was found, and every failure was a testbench fault, now fixed.

* Large test_random_stress seed 288 stopped in reset on the rim_axi_in
  assertion "a ready is high in reset", because the output of the reset
  synchronizer started at a random 0 and gave the flops behind it no reset
  edge before the first clock edge. It passes with the fix.
* Small test_random_stress seed 600 ran into the 150,000-cycle watchdog,
  because the test waited for a link reset for a parity error that came
  during a drain already in progress, which brings none. It passes with the
  fix.

On cb01c0e, test_random_stress ran Large seeds 7 to 30 and Small seeds 55 to
120 with ``+FLIP2_FILLS=1 +FLIP2_RATE=40`` at 500 bursts, Small seeds 721 to
900 at 60 bursts and Large seeds 341 to 380 at 120 bursts. The other random
tests of the lists (test_random_writes, test_random_mixed,
test_reset_midtraffic, test_reset_atomics, test_link_parity and
test_random_stress_short) ran at Small seeds 1021 to 1060 and Large seeds
1016 to 1030, as :doc:`verification` gives under Sweeps on cb01c0e. No
design fault was found, and both failures were testbench faults, now fixed.

* Small test_random_stress seed 851 at 60 bursts reported R beats of a held
  read as data that its home had not sent, because the reference model put
  the held read behind a later held read of its stream after a third read
  passed both. It passes on the shared-line reference model.
* Small test_link_parity seed 1051 reported the OKAY R beats of a read that
  had passed a held read as data that its home had not sent, because the
  reference model dropped the lines served for the held read when a link
  drain failed it. It passes on the shared-line reference model.

Earlier sweeps of test_random_stress_short, on Small seeds 1 to 200 and 401
to 500 and Large seeds 201 to 240 and 301 to 460, found one more design
fault, now fixed, and testbench faults, all fixed.

* With the testbench before its credit starvation fix, Small seed 65 stopped
  on the rim_order assertion "record counts more pieces than it waits for"
  in the cycle after the link reset, because rim_trk picked a done report in
  the reset cycle for a piece that the reset answered. rim_trk now holds
  order reports off in that cycle. The current testbench ends the starvation
  on time and the seed passes, so no test in the lists reaches that cycle.

On a merge of e1800b1, which adds the grant register of rim_order, with
b86cc1a, which adds the ready promise of rim_trk, Large test_random_stress seeds 1 to 40 ran at 120 bursts and Small
seeds 1 to 100 at 60 bursts, with the other random tests and knob sweeps
given under Sweeps on the grant register in :doc:`verification`. No design fault was
found. One Large seed and one knob setting showed testbench faults, now
fixed.

* Large test_random_stress seed 1 at ``+STRESS_TXNS=120`` stopped at cycle
  3,690 on the home model's check that a tag is not reused while its home
  still holds it. A snoop had taken the line of a piece that had failed at a
  fence, and the bridge answered SnpResp and sent nothing more for it, as the
  tracker chapter allows. The home model finished such a tag only once the
  reference knew of the failure. It now fails and finishes the piece when its
  tag comes back on another line, and the seed passes.
* At ``CPU_SNOOP_PCT=100``, ``CPU_LOAD_PCT=10`` and ``CPU_STORE_PCT=5``, 6
  of 40 Small seeds ran into the test's 20,000-cycle limit after the last
  burst, with every transaction answered, because the CPU agents were never
  all idle in one cycle. test_random_stress now starts no new CPU access
  once the last burst is generated, and the six seeds pass.

Failures on the synthesized netlist
-----------------------------------

The synthesized Small rim_top of 924e87f passes the eight tests of
``make test-netlist-top``, among them the four late-grant tests that failed
on the netlist of 723f856, and ``make test-netlist-top-reset``. The other 52
tests of the Small list that flip no line buffer bits, and the shared-line
tests added to the list later, have not been run on this netlist.
:doc:`verification` gives the old failure and its cause, two fields of the
rim_trk tracker view that the RTL read before writing them.

* Verilator sets an automatic variable of a function or task to zero on
  every call, whatever the random initial value options, so simulation alone
  cannot show a field that no path writes. ``make elab`` now fails when an
  undefined value reaches logic, and it fails on a copy of the tree with the
  old rim_trk_fsm_pkg.sv in all three builds. It does not find a bit that is
  written on some paths and read on others, and the data inputs of
  multiplexers are left out of it, because the front end leaves about 90,000
  of them undefined on a clean design.
* Before the fix, the RTL also passed a load of the current CompAck or
  write-back data on to the marks, so a tracker that owed a current and a
  late CompAck in the same cycle would have lost the late one.
  test_current_and_late_comp_ack now delivers both Comps to one tracker in
  one RSP flit, in both slot orders, and both builds of the RTL pass it. It
  has not been run on a netlist.
* In the one-bank Small and reduced builds, the front end turned the rim_lbuf
  register that takes the banks' uncorrectable errors in turn into a
  constant undefined value, because it was never loaded there. The RTL now
  loads it in every build. Netlists made before that change, the Small
  rim_top of 924e87f among them, may log uncorrectable errors wrongly. The
  ECC tests cannot run on a netlist, so the effect was not measured.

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
(``dv/tests/rim_tb_tests_ecc_fields.svh``), in errors found in one cycle
by both banks of the Large build (``dv/tests/rim_tb_tests_ecc_banks.svh``),
and in every row read of a 64-cycle and a 100-cycle window, as a stuck macro
would cause (``dv/tests/rim_tb_tests_ecc_stuck.svh``). An uncorrectable error
is also tested under an eight-byte and a four-byte AtomicSwap, a four-byte
AtomicLoad, a one-byte AtomicStore, in each compared word of a 32-byte
AtomicCompare, in row words outside the value, and in the poison word under
an eight-byte AtomicSwap (``dv/tests/rim_tb_tests_ecc_atomics.svh``). It is
tested under the value of every other size, AtomicCompare of 2, 4, 8 and 16
bytes, AtomicStore of 2, 4 and 8 bytes, AtomicLoad of 1 and 2 bytes and
AtomicSwap of 1 and 2 bytes, in the byte mask word under an eight-byte
AtomicSwap, under an eight-byte AtomicLoad and a 16-byte AtomicCompare that
lose their line to a CPU store once and run again, in the row of a first
grant that the second grant's fill must replace, and under a four-byte
AtomicSwap and in the byte mask word under a 16-byte AtomicCompare that
escalate after four losses. A corrected error is tested under a 16-byte
AtomicCompare, a two-byte AtomicSwap, AtomicStore and AtomicLoad of 1, 2
and 4 bytes, AtomicCompare of 2, 4, 8 and 32 bytes, in the byte mask word
under a four-byte AtomicLoad and in the line poison bit of a poisoned word
under a four-byte AtomicLoad. An uncorrectable error is also tested under a
four-byte AtomicLoad that loses its line twice, and a corrected one under an
eight-byte AtomicCompare that loses it three times
(``dv/tests/rim_tb_tests_ecc_atomics_more.svh``).
test_random_stress adds single-bit flips in any live row and two-bit flips in
waiting full-line writes. Every flip goes through a simulation-only hook into
the RAM wrapper's array. These cases are not covered at the top level:

* The pair tests of ``dv/tests/rim_tb_tests_ecc_pairs.svh`` make each of
  the SnpRespData, atomic ALU and R data reads meet a fill, WriteBack data,
  WritePtl data or R data read of the other bank in the Large build. Tracker
  allocation does not change with the seed, so each test places its named
  row in one bank, through a filler transaction where needed, and each
  combination of named read, other read and error direction runs in one
  bank only. No test makes two R data reads meet, because R takes one line
  per cycle. A snooped line is found committed with its WriteBackFull
  unsent only when the other read is a fill, and waiting for its
  CompDBIDResp with the other kinds. The other bank's WritePtl data is
  tested only on a word that its byte mask sends whole. The WritePtl tests
  run with ``RegTimeoutBase`` at zero, which a set-up with all the WritePtls
  in one stream needed, and whether the final set-up would time out without
  it was not checked. Each test starts the named read 0 to 3 cycles after
  the first read of the other bank, one delay per trial, and a timing change
  that leaves the other bank idle at all four delays fails the test until
  its range is moved. A trial that misses is checked only for its answers,
  its lines at their homes and error registers that stay at zero. The reads
  of the other bank came in one unbroken run in the runs made with
  ``ECC_PAIR_FIRST_DELAY``, so no run has yet met in a later trial after a
  miss. That path is reached only in part, by runs in which every trial
  missed and the test failed as it should.
* The atomic ECC tests flip the poison word under an eight-byte AtomicSwap
  and a four-byte AtomicLoad only, and a corrected error there only in a
  line poison bit. They flip the byte mask word under an eight-byte
  AtomicSwap, a four-byte AtomicLoad and an escalated 16-byte AtomicCompare
  only, and no test flips it in the row of a run that is then lost. A
  re-run is tested after one to four losses, each number with one atomic
  and one kind of error, and only with the loss coming from a CPU store
  after the CompAck. Corrected errors under an eight-byte AtomicStore and
  under AtomicSwap of 1, 4 and 8 bytes are not tested. The reference model
  applies the same rules to these cases. Where a compared word is lost, the
  result data of the compared words is not compared, because
  the specification does not give the data that the decoder passes on for
  an uncorrectable word, so the outcome of the compare is not known.
* In the one-bank Small build test_ecc_stuck_uncorrectable cannot tell the
  counting rules from the former one event per cycle, because its single
  queue never fills. The Large run of the same test does.
* The 32-bit saturation of ``RegEccCorrected`` and ``RegEccUncorrected`` is
  not simulated, because about 2^31 cycles of the rim_ras testbench would
  take about two hours. The counter module is tested at 8 bits
  (``test-ras-counter``), and the rim_ras checker asserts the saturating sum
  in every cycle.

Missed or unmeasured targets
----------------------------

* test_throughput_snooped meets its target of 0.70 lines per cycle on Large
  seeds 3001 to 3010 of that merge, but seed 3007 measures 0.755 with 91
  grants more than lines and seed 3001 measures 0.885 with 32, against
  0.947 to 0.959 in the eight seeds that lost no line to a snoop. Whether the
  grant register makes a snoop take a waiting line more often was not
  measured.
* The release of each unit's reset misses the earliest arrival that the unit
  constraint assumes by 10.9 ps at BC in both builds. A reset stage at the
  unit boundary releases the unit 44.7 ps after the clock, and the unit runs
  check removal against 55.6 ps, so ``make sta-bottom-up`` fails on
  ``reset_budget_min_bc``, the only check that it fails in either build. Recovery and removal from the synchronizer to the
  stages meet (see :doc:`implementation`). The figures are from the glue
  netlist without wires. No second attempt was made, and the glue has no
  hold repair that would delay the stage outputs.
* One line of rim_order still grows with trackers times streams, each
  tracker's selection of its stream's fence clear bit (16,384 of the
  426,311 weighted bits of the Large rim_order in ``make synth-stat``). A
  version that sent the clears to the trackers through two clear ports
  weighed 419,227, but when one clear named more than two fenced streams it
  held every marked tracker for up to 31 cycles in the Large build while the
  rest of the clears went out. That change of behaviour was not taken for
  a 1.7% smaller unit. The unit test test_order_fence_batch, written for
  it, clears every fence at once and runs on the landed RTL.
* The whole bridge was last synthesized in one run on 924e87f, as a
  hierarchical Small ``rim_top`` (105.2 ps of setup slack), and has not been
  laid out, so the wire delay of the paths between units is not known. The
  kept modules inside a unit cost up to 1,564 ps of slack against the flat
  unit run (rim_atom), as :doc:`implementation` gives.
* Hold before placement is thin wherever a register drives a fakeregfile
  macro pin with no logic between them, because the macro models give every
  input a fixed 50 ps hold time at both corners. A flat Small rim_top missed
  hold on such a path. The hold repair of ``make synth`` found no violation
  in any netlist measured since, so it has not been seen closing such a miss
  on a full netlist. Layout repairs hold to a 20 ps margin, and the routed
  rim_atom, whose operand macro pin ended 3.7 ps short after a repair to
  zero slack in an earlier run, meets hold at BC with 18.0 ps.
* ``make pnr`` closes rim_ras, rim_link, rim_atom, rim_axi_in, rim_snp and
  rim_req in the Small build and rim_lbuf_bank and rim_order in the
  reduced build. The reduced rim_trk and rim_rd have not been laid out, and
  no unit of the Large build has been. The routed reduced rim_order meets
  setup at WC with 20.9 ps.
* rim_lbuf is too large to lay out whole in any build. In the reduced build
  it has 69,379 cells after synthesis, because its fill, write-back, snoop
  and W piece queues hold whole lines and keep their depths in every build.
  It is therefore laid out by its bank, and the rest of it is timed after
  synthesis only. The rim_lbuf testbench flips stored bits through the RAM
  wrapper's hierarchy, which a flat netlist does not keep, so only
  ``make test-netlist-reset`` runs on a whole rim_lbuf netlist.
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
  without a routed netlist, which is every unit but rim_ras, rim_link,
  rim_atom, rim_axi_in, rim_snp, rim_req, rim_lbuf_bank and the reduced
  rim_order. The rim_order unit testbench reads internal registers of
  rim_order for its statistics and its fence batch check, which a flat
  netlist does not keep, so only ``make test-netlist-reset`` runs on the
  routed rim_order.
* The top-level netlist tests have run only on the synthesized Small
  rim_top. They leave out the bound checkers, the cover modules and the line
  buffer bit flips, so the ECC tests and test_random_stress cannot run on a
  netlist. Verilator simulates each standard cell from its Liberty function,
  checked against the stock cell models in Icarus before each build, because
  it does not finish the netlist with the cell models themselves. No
  top-level netlist test has run on the Large build or on a routed netlist,
  since neither exists.
* CI time: see :doc:`running`. The 30-minute aim and the two-core figure are
  given there as measured.

Design gaps
-----------

* Only the lead stream of rim_order pops two entries in a cycle. A stream
  that pops through the rotation waits one cycle for its next head flag, so
  while the lead is busy every other stream pops at most every other cycle,
  and a lead that commits two lines in every cycle keeps both window slots
  until its backlog is gone. The unit tests measure the one-stream rates
  only, and no target covers several streams at once.
* The stream busy flags of rim_order fall one cycle after the last entry of
  a stream pops, and the unlisted pulses come one cycle later than before the
  grant register. A read allocated in the cycle after its stream empties is
  therefore listed instead of released at allocation, and a tracker is freed
  one cycle later.

* In the Large build an uncorrectable row read that finds its bank's queue
  of four log events full sends no log event. It is still counted in
  ``RegEccUncorrected`` and sets ``RegErrorOverflow``, as the line buffer
  chapter specifies, so its tracker index is not recorded.
* A response dropped for bad parity, or a CompDBIDResp dropped for its
  response error, holds the link drain until the write-back or Evict wait
  times out. With ``RegTimeoutBase`` and ``drain_timeout`` both at zero such
  a drain does not end, as the errors chapter states.

* Every tracker's entry register in ``rim_trk_group`` is loaded in every
  cycle, without an enable. A version that loaded each entry only in cycles
  with an event for its tracker, with an assertion that the next entry
  equals the current one in every other cycle, was built and passed the
  tracker tests, and was not taken. ASAP7 has no flop with an enable and the
  flow may not use the clock gate cells, so every entry bit got a hold
  multiplexer, and the Small rim_trk grew from 100,918 to 108,249 cells and
  the Large one from 412,026 to 436,590 (``make synth`` on 03889ba against
  c04b639). Its effect on the loop between rim_trk and rim_order could not
  be told apart from the variation of the rim_order mapping. The clock
  power that the enable would save is better saved by a clock gate where
  the library allows one.
* A few rim_trk registers still load in every cycle. In ``rim_trk_rsp`` the
  answer bits of the fill, read data and RetryAck registers, the late count
  and the protocol error take the OR of every tracker's answer, which ends
  the unit's worst paths, so they get no hold multiplexer and only their
  indexes have enables. The link idle flag samples its level in every cycle.
* The rim_lbuf checker asserts that an accepted write-back is later
  offered to the link with an unbounded delay (``##[0:$]``). Simulation
  never fails such a property, and any older line at the queue head would
  satisfy it anyway. The slot count assertion beside it catches a request
  dropped between acceptance and the output queue, and the rim_lbuf
  testbench reports write-back data still missing after its drain, but a
  write-back starved inside its bank is found only by that end check. No
  bound on its wait in the bank could be derived, so the property stays.
  Snoop data alone would hold it for at most four cycles in a row. A snoop
  keeps its SNP credit from its flit until the link takes its line. Through
  the rim_link and rim_snp pipelines, and with a mesh that sends a flit no
  earlier than the cycle after a credit pulse, two row reads on one credit
  are at least ten cycles apart, so the four credits allow four snoop reads
  in any ten cycles. A bank whose fill queue holds two or more fills with
  a merging fill at its head, however, also reads that fill before
  write-back data. The DAT credits limit the lines held in the fill queues,
  not the rate at which new ones arrive, and the Large build takes one line
  per cycle, so merging fills for one bank's trackers can keep its queue
  crowded for as long as the mesh sends them. What ends such a run is how
  soon rim_trk frees the trackers of those fills and what the home sends,
  neither of which the line buffer sees.
* The snoop unit's port wiring stands three times, in the rim_snp and
  trk_snp testbenches and in the snoop-bound proof harness. One include
  file would keep them from drifting apart. The one-hot encoders of
  rim_arb_prio, rim_arb_rr, rim_req_lowest_two and rim_snp are alike too,
  but a package function cannot take the width of each caller, so they
  stay written out.

Specification gaps
------------------

* The errors chapter, under link drain and reset, has reads whose ReadOnce
  was sent complete normally during a drain, and sends no ReadOnce that was
  not sent before the drain. It does not say what happens to such a read
  when the home refuses its ReadOnce with a RetryAck during the drain. The
  bridge fails the read, answers it with SLVERR and does not send the
  ReadOnce again, also when the home's CreditGrant arrives, and the refused
  read no longer holds the drain. test_retry_ack_at_drain_end holds the
  bridge to that behaviour.

* The access priority table of the line buffer chapter ranks WriteBack and
  WritePtl data reads above fill reads. rim_lbuf gives a merging fill at
  the head of its bank's queue the read port ahead of them while that
  queue holds ``FillCrowdedCount`` (2) or more fills, because fabric data
  cannot be refused, and the chapter does not say so.

* A link drain fails every write that has not committed, as the errors
  chapter gives under link drain and reset, but the commit point is inside
  the bridge. The table of meetings in :doc:`interface` has no row that
  gives the AXI answer of a write whose grant has arrived when the drain
  begins, so test_random_stress accepts OKAY or SLVERR for every piece open
  during a drain.
* The line buffer chapter poisons every result word of the atomic ALU that
  depends on a word read with an uncorrectable error, and the atomics
  chapter has the ALU write the result line into the row, but neither says
  outright that a word outside the atomic's value is such a word. The
  reference model takes the ALU read and row write as whole-line, so that
  word reaches the home poisoned and the error is counted and logged once.
  test_ecc_atomic_compare32_swap_half_uncorrectable and
  test_ecc_atomic_load2_other_half_uncorrectable hold the bridge to that
  reading, and both builds pass them. Whether the ALU read and decodes the other half line in the
  Small build is not stated either.
* The errors chapter fails every atomic that has not committed when a link
  drain starts, and the trackers chapter has an escalated atomic fill its
  row, run the ALU and commit once its CompData arrives. Neither says which
  rule holds for an escalated atomic whose CompData arrives just before the
  drain, as it does when the line's second DAT flit has bad parity in the
  Small build. A reading of rim_trk finds that such an atomic goes on to the
  ALU with the poisoned half in its row, answers OKAY and writes the line
  back with the poison. No test makes this case.

Formal proofs
-------------

* The stream order of ``rim_order`` is proved only with two trackers. With four
  trackers it is checked to 10 cycles after reset (``order_trackers4``), with
  ``smtbmc bitwuzla`` on the memories mapped to flops. A grant leaves the
  grant register one cycle after its pick, so the tenth cycle takes the place
  of the ninth, to which the check ran before the grant register. On that
  rim_order, with head flags and the grant in the pick cycle, the 9-cycle
  check took 159 s to 360 s against its 600 s limit on a loaded machine, and
  ``abc bmc3``, the engine before, took 502 s. ``abc pdr`` did not decide the
  four-tracker proof within 10 minutes on the rim_order before the head
  flags, nor within 20 minutes on a version that also kept a second flag per
  tracker. On the rim_order with the grant register, run with
  ``dv/formal/run_formal.py`` on the two order proofs alone on a loaded
  machine, the checks to 9 and 10 cycles took 13 s and 40 s, and one to
  11 cycles took 3.5 minutes. The two-tracker proof took 140 s to 217 s
  there, against 48 s before. The bounded check takes several times longer
  for each cycle added, so 10 cycles is what fits in the time of
  ``make formal``.
* The snoop bound proof covers the 5 cycles that ``rim_snp`` takes of the 16.
  The link register, the row read and the DAT flits of a SnpRespData are
  checked only by the top-level snoop-bound monitor.
* The proofs of ``rim_snp`` read internal registers for their induction
  invariants. ``snp_bound`` reads the storage and pointers inside the
  ``rim_fifo`` instances of the snoop and SnpResp queues as well, so a change
  to those registers, to the instance names or to the inside of ``rim_fifo``
  breaks the harness, which then fails ``make formal`` until it is brought up
  to date.
* Every proof runs at two or four trackers and two streams, not at a build's
  size.

Testbench weaknesses
--------------------

* CreditGrants sent with their RetryAck or up to two cycles after it, and
  WRAP reads that return to their start line, are sent by
  test_grant_with_retry_flit, test_wrap_revisit_write_deadlock and
  test_random_mixed only. test_random_stress and the other random tests
  leave both off, so that their listed seeds keep their traffic. Only the
  seeds given under grants with their RetryAck in :doc:`verification` have
  run with them on.
* The random flit faults of the rim_link unit testbench invert one bit of a
  flit at an index drawn inside the index expression of ``^=``, and
  Verilator 5.052 draws that index twice, once for the read and once for
  the write. Such a fault writes the inverse of one bit into another, which
  leaves the flit unchanged about half of the time, so test_link_random
  makes fewer parity errors than it aims at. A probe showed the double
  draw, and the testbench is left as it is so that its seeds keep their
  traffic.
* test_response_wrong_home covers a wrong ``home`` on CompData, Comp,
  CompDBIDResp and RetryAck. No top-level test sends a wrong ``home`` on
  the Comp of a WritePtl or of an Evict.

* test_random_stress watches for a hang only while a transaction is
  outstanding, once every transaction is generated, or while the link is
  down. A wait of the test itself with nothing outstanding and traffic still
  to generate, as in Small seed 600 before its fix, runs to the
  150,000-cycle watchdog of the testbench.
* The top-level testbench forces ``rst_sync_n`` and the ten unit reset nets
  inside ``rim_top`` high for the first half time unit, so that the
  synchronized and staged resets have a falling edge whatever their random
  initial values. The netlist builds leave the force out,
  because the nets have other names there. A Verilator netlist run whose
  synchronizer or stage output starts at 0 therefore keeps random flop values until
  the first clock edge. The netlist builds have no bound checkers, and the
  testbench checks the outputs from the first sample after that edge, so
  nothing is known to fail on it.

* test_fill_snoop_bank_conflict does not make a snoop or a write-back read
  meet a fill that rim_lbuf still queues, although its fills reach CompAck 5
  to 40 cycles after their CompData. rim_trk completes a fill only on
  rim_lbuf's report of the row write, and the tracker testbench's
  test_fill_race drives that race directly. A home that keeps the protocol
  sends no snoop between a CompData and its CompAck, so only a home that
  breaks it can make a snoop meet a queued fill from the ports. A write-back
  read cannot meet one, because WriteBackFull follows the commit and the
  commit follows rim_lbuf's report of the row write. test_fill_race_snoop
  uses such a home. Its snoops arrive one or two cycles after the last
  CompData beat, and a snoop that meets the queued fill is seen at the ports
  as a SnpResp followed by a new ReadUnique. The test fails below eight such
  meetings. On Small seeds 1 to 20 every one of the 24 early snoops of a run
  arrived before its CompAck, and 13 to 20 of them met a queued fill. On
  Large seeds 1 to 5, 23 or 24 arrived before the CompAck and 10 to 20 met
  a queued fill, and more of the early snoops arrived 3 to 10 cycles after
  the beat than in the Small build. On Small seeds 1 and 2 the count equals the hits of the
  ``snoop_in_fill`` cover point of rim_trk (13 and 15). With the former
  timing of 3 to 10 cycles after the beat, the same minimum fails on each
  of Small seeds 1 to 10, which met 0 to 3. A snoop that arrives two cycles
  after the beat meets the fill only while the bank is busy, so the count
  moves with the traffic. Whether the fill was still in its bank's queue or
  had left it without its row write yet is not seen at the ports.
* Every test checks that each snoop is answered before the link goes down,
  but of the directed tests that reset the link only test_drain_snoop_at_end,
  test_drain_snoops, test_drain_snoops_timeout and
  test_write_back_retry_ack_snooped send snoops. The check leaves out a
  hardware reset, which abandons every transaction as the reset chapter
  gives, a snoop whose flit the mesh sent with bad parity, which the bridge
  drops, and, in test_random_stress and test_drain_snoops_timeout, a snoop
  that arrived less than 16 cycles before a drain that its timeout ended.
  test_random_stress judges the timeout from the cycle in which it saw the
  link error, so a drain that ends by itself just at the timeout is also
  excused there. test_reset_snoops_outstanding asserts ``rst_n`` with
  snoops unanswered and checks only that no answer to them comes after the
  reset.
* test_grant_errors in the tracker testbench runs without the snoop decision
  check, because its late grants leave lines recalled at the home.
* The tracker testbench compares the line at its home with the committed
  writes of that line each time its home takes WriteBack, SnpRespData or
  WritePtl data, again when a WritePtl's outcome reaches rim_trk, and at the
  end of the test. Lines of the first link session in the drain tests are
  compared only until the link reset, and a WritePtl whose outcome comes
  after a link reset is not compared again.
* The stall watchdog of the top-level testbench counts CPU loads and stores
  as progress. The random tests (test_random_writes, test_random_mixed,
  test_reset_midtraffic, test_reset_atomics, test_link_parity,
  test_throughput_ordered, test_throughput_snooped and
  test_fill_snoop_bank_conflict) also stop after 10,000 cycles without an
  AXI handshake while a transaction is outstanding, and test_random_stress after 20,000 cycles without an AXI answer, without
  an end or with the link down. A directed test with CPU traffic stops when
  no B or R beat comes while a transaction is outstanding for three ticks of
  ``RegTimeoutBase``, plus the drain timeout, plus 2,000 cycles (21,456
  cycles at the reset values). A B or R waiting for ready counts as an
  answer, and so does a W beat. Such a test still runs to its cycle limit if
  that limit is shorter, as the 20,000-cycle limit of most directed tests is,
  if it turns either timeout off, or if its W beats keep flowing.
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
* The reference model does not see the order in which pieces take their
  trackers. It gives each request to the oldest piece of the line that suits
  the opcode and that no unfinished earlier piece must precede, by the rules
  under top-level testbench in :doc:`verification`, and accepts either order
  for every other pair. That is wider than the bridge allows in three ways,
  and a bridge that breaks one of them is not caught. A read of another ARID
  may pass a read of its stream that was not held aside. A read or a write
  of another stream may pass a piece that had taken its tracker but whose
  request had not reached its home. An order that follows only through a
  piece of another line is not derived. For example, a write to line L that
  arrives after a read of its stream on line M, which arrived after a read
  of the same ARID on L, may not pass that read of L, but the model lets
  it.
* A read's floor counts the writes whose request had reached their home when
  the read's AR was accepted. A write that had taken its tracker but not yet
  sent its request is not counted, so a read that returns the line from
  before such a write of another stream is accepted.
* Reads of different ARIDs that may both send a line's next ReadOnce get the
  same line from the home, so the model cannot tell from the request which
  of them sent it. It gives the request to the oldest such read, preferring
  one whose earlier writes are all visible, and moves the served line at the
  first R beat that shows the other read took it, provided that read was
  accepted before the request and the served version lies within its floor
  and ceiling. The predecessor check of a read that takes a line this way is
  made at that R beat, so an earlier write of its stream that became
  visible between the request and the beat is not caught. A commit inferred
  from a ReadOnce whose read is later moved is kept.
  test_held_read_same_id_passed and test_held_read_behind_write_passed check
  the request order of a held read instead, through the end of the hold and
  the request of a second line.
* test_random_shared_lines sends these orders on shared lines, but injects
  no errors, flips or resets, and test_random_stress, which
  does, reads only lines that no other stream writes. Fences, failed pieces,
  link drains and hardware resets are therefore not tested on lines that
  several streams read and write.
* test_held_read_split_write sends a read held aside behind its own
  stream's write, whose W beat is late, beside a write of another stream to
  the same line that is accepted after the read, and both orders of that
  read and write occur in it. The case in which the other stream's write is
  accepted between the two, with its own W beat late, is not sent.
* test_random_stress flips two bits in full-line writes that wait for their
  grant, and with ``+FLIP2_FILLS=1`` also in partial writes that wait for
  their grant, whose fill or WritePtl data is then the first read of the
  row. The plusarg is off by default, so the seeds of the lists do not use
  it. It puts no two-bit flip into an atomic's row or into a row after its
  fill, because the first read there is not known when the flip is placed.
  Two-bit flips under atomics are made only by the directed tests of
  ``dv/tests/rim_tb_tests_ecc_atomics.svh`` and
  ``dv/tests/rim_tb_tests_ecc_atomics_more.svh``, with the atomic held at a
  known point.
* The reference model and the home model work out an atomic's result poison
  per 64-bit word by the Poison rules of the atomics chapter, from the
  line's poison before the atomic and its operand words' poison. Only
  test_atomic_operand_poison sends atomics with poisoned operand words, six
  of them, and no random test does, because the atomics of
  test_random_stress carry no WUSER poison. With ``+FLIP2_FILLS=1
  +FLIP2_RATE=40`` at 500 bursts, on the RTL of 6a6ec9e, Small seeds 1 to 54
  and Large seeds 1 to 10 passed on the testbench of that commit, except
  Small seed 43 and Large seed 6, which showed two testbench faults, a
  forced refusal that took the CreditGrant of an earlier one and a held read
  placed behind a later read of its own ARID. Both are now fixed. With both
  fixes, Small seeds 1 to 36, 43 and 54 pass, and Large seed 6 passes on
  1d3ad17 and 2c047cf. Large seeds 7 to 30 and Small seeds 55 to 120 pass
  on cb01c0e. Small seeds 7, 8, 9 and 13, which had reached the 600 s
  wall-clock limit of ``dv/run_top.sh`` on a loaded machine, pass without the limit in 28,821 to 32,271 cycles.
  They were slow, not hung, as :doc:`verification` gives under two-bit flips
  in partial writes. Small seed 16 used to fail on an eight-byte AtomicSwap
  of a poisoned word, whose WriteBack data correctly drops the poison, and
  now passes.
* The home model takes a line back at the CompAck of a late grant only when
  a test marks the grant as late, as test_write_grant_after_timeout does.
  Write timeouts in test_random_stress use grants that never come, which
  only a link reset ends.
* The rim_ras unit test and its netlist run expect ``ras_order_fence_set``
  for every lost-line event of rim_trk within the 32-cycle fence target, and
  no later than a clear from an APB write made after the log showed the
  event. They refuse a fence set by any event other than a lost line or a
  write timeout of rim_trk. The specification gives no cycle for this
  output, so a set later than the one cycle seen but within the target is not
  caught, and whether a write timeout also sets the fence through rim_ras is
  left free.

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
