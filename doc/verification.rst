Verification
============

The block is verified at two levels. Each unit that carries most of the
block's state has a self-checking testbench of its own, and the whole bridge
runs in a class-based testbench against a transaction-level reference model.
Every testbench builds in Verilator with assertions on, so the bound checker
modules of every unit run in every test.

Running the checks
------------------

You run every check from the repository root.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Command
     - What it runs
   * - ``make lint``
     - Verilator ``-Wall`` on the design alone and with its checkers, and
       slang, on both builds
   * - ``make test``
     - the unit tests, then the top-level tests of both builds
   * - ``make test-unit``
     - the unit tests only
   * - ``make test-top-large``, ``make test-top-small``
     - the top-level test list of one build
   * - ``make elab``
     - Yosys with ``read_slang`` on both builds, which fails on any latch,
       combinational loop, undriven or multiply driven net
   * - ``make mutants``
     - the mutant table, described below
   * - ``make model``
     - the two protocol models, outside CI (see :doc:`models`)
   * - ``make test-netlist``
     - the unit testbench of each laid-out unit against its synthesized and
       routed netlists, outside CI
   * - ``make test-netlist-reset``
     - a reset from unknown flop values on the same netlists in Icarus,
       outside CI

Unit testbenches
----------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Contents
   * - ``test-common``
     - SECDED against an independent encoder (every single-bit error, all
       double-bit errors of a sample), FIFO, both arbiters, the reset
       synchronizer, the RAM wrapper in both modes, the linked lists
   * - ``test-axi_in``
     - burst splitting, strobe merge, protocol checks, held reads, and write,
       read and atomic bursts cut by a link reset, against a model of AXI
       burst addressing
   * - ``test-trk_snp``
     - rim_trk with rim_snp: the life of every kind of piece, chains, the
       CompAck rule, grants refused with an error, snoop decisions, retry
       and grant, late responses
   * - ``test-snp``, ``test-req``
     - the line CAM and snoop flow, and the oldest-first and kept-grant rules
   * - ``test-order``
     - stream and pair lists, relaxed writes, reads, fences, burst records and
       per-ID B order, B held for the burst's last W beat, also after a link
       reset, and the catch-up rate after a stall
   * - ``test-lbuf``
     - row writes and fills, every read kind, ECC errors injected into the
       array, poison rules, both builds with and without the macro models
   * - ``test-atom``, ``test-rd``
     - every atomic operation, size, byte order and alignment, and R order,
       lanes and responses, also for read records cut part way by a link
       reset
   * - ``test-link``
     - flit packing of both message slots and of both DAT flits of a Small
       line, parity on every channel, link credits both ways with the snoop
       reserve, link activation, drain and reset, and the incoming-message
       checks, against a mesh model written from the coherent port chapter
   * - ``test-ras``
     - the reset value, access type, byte strobes and side effects of every
       register, the first-error log, overflow, counters, fence clears and the
       interrupt, against a register model, from random initial flop values

Late responses are discarded by rim_trk, not by rim_link, so
``test-trk_snp`` covers them. Each unit target runs both builds, and
``test-<unit>-large`` or ``test-<unit>-small`` runs one.

Every unit testbench has a cycle watchdog that fails a run which reaches its
cycle limit without a verdict, with a ``FAIL watchdog`` line. The limit is a
few times the longest passing run, and ``+WATCHDOG=<cycles>`` changes it. The
ordering testbench also fails a run in which work is pending and nothing moves
for 6,000 cycles, which ends a hang within seconds.

A failing unit test that is named in ``dv/cases/known_failures.txt`` is
reported as a known failure and does not fail its target. Each such test is
listed in :doc:`known_issues`.

Top-level testbench
-------------------

The top-level testbench in ``dv/tb`` drives the bridge with an AXI manager
agent, a mesh model with link credits and parity, eight directory home models
with the build's ownership latency and a random spread, and four CPU agents.
The reference model checks every B and R response, the data at the homes,
per-stream visibility order and the producer-consumer rule. Monitors check
one owner per line, exactly one answer per accepted transaction and the
16-cycle snoop bound. A cycle watchdog fails a test that stops making
progress.

Error tests
~~~~~~~~~~~

The directed error tests in ``dv/tests/rim_tb_tests_errors.svh`` set up their
timing with the home and mesh knobs of the testbench: a response error on the
next grant of a line (``RESP_NDERR``, or ``RESP_DERR`` on CompData), a response
error on the next CompDBIDResp of a line, the line poison a home holds after
it loses the line, a per-line ownership latency, and a CreditGrant sent with
bad parity. Each test declares the error events and fences that its stimulus
causes in the register reference (``dv/tb/rim_tb_ras_ref.svh``), which gives
the values of ``RegIrqStatus``, the first-error log, ``RegErrorOverflow``, the
fence registers and ``RegStatus`` that the test then reads over APB. Writes
that the specification fails are marked so that only SLVERR is accepted for
them, and every other transaction must be answered with OKAY.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it shows
   * - ``test_nderr_slow_head``
     - NDERR on the MakeUnique grant of a write behind a slow stream head. The
       head completes with OKAY, the failing write and the two ordered writes
       behind it get SLVERR and leave no byte at their homes, a relaxed write
       and another stream complete. After the fence clear an ordered write
       completes.
   * - ``test_nderr_pair_flag``
     - NDERR on the CompData of an ID-ordered partial data write while its
       flag write already owns its line. The flag write fails and never
       reaches its home, an ID-ordered write of another pair permitted before
       the error completes, and a later ordered write fails.
   * - ``test_fence_target``
     - The fence bit is polled over APB and must be set within 32 cycles of
       the NDERR, and a later write that owned its line before the error
       fails. ``rim_irq`` rises after the error and falls when the status bit
       is cleared. After the fence clear the Large build must write at least
       0.9 lines per cycle between 1,000 and 2,000 cycles after the clear.
       Other streams lose nothing.
   * - ``test_timeout_generations``
     - A refused read times out while it waits for its CreditGrant. Then more
       reads time out with their ReadOnce outstanding than three per
       tracker, so at least one tracker must be parked (``ERR_PARKED``). No
       tag is reused while its ReadOnce is unanswered, every late CompData is
       counted in ``RegLateResponses``, and reads after the marks clear
       return their data.
   * - ``test_poison_merge_refill``
     - A partial write with W poison is filled with ``RESP_DERR`` and a
       poisoned line, lost to a CPU load and filled again with other poison.
       The written-back poison follows the fill rule for the second fill
       only. A second partial write keeps its ``RESP_DERR`` fill, and every
       word it does not cover is poisoned.
   * - ``test_fill_uncorrectable_poison``
     - No port can cause a line buffer bit error, so this test reaches into
       the design through a simulation-only hook. It flips two stored bits of
       a partially written word in the write's row while the home holds back
       the grant, writing the RAM wrapper's array by hierarchical reference
       (``dv/tb/rim_tb_lbuf_flip.svh`` and ``rim_tb_top``). The fill must
       find the uncorrectable error and set the word's W poison. A CPU load
       takes the uncommitted line and a clean second fill follows, and the
       word must still be poisoned in the WriteBack data, at the home and in
       a read back. The error must be logged with the write's tracker and
       counted once in ``RegEccUncorrected``.
   * - ``test_compdbidresp_error``
     - NDERR on the CompDBIDResp of a committed write-back starts the link
       drain. The dropped response leaves the line unwritten, so the drain
       ends by its timeout, the line is logged as lost and its stream fenced.
       A waiting write of another stream fails and fences its stream, a read
       whose ReadOnce was sent completes, and every transaction is answered
       once.
   * - ``test_drain_fences_stream``
     - A parity error starts the drain while one write of a stream waits for
       its grant, the next owns its line uncommitted and the flag write after
       it waits for its grant. All three fail, an ordered flag write shown on
       AW during the drain fails after the restart, and the stream stays
       fenced until software clears it. The link must go down soon after the
       last outstanding grant is answered.

The test list and seeds are in ``dv/cases/top_tests.txt``. A test that fails
and is named in ``dv/cases/known_failures.txt`` is reported as a known failure
and does not fail the run. Each such test is listed in :doc:`known_issues`.

Protocol tests
~~~~~~~~~~~~~~

These directed tests pin the timing of one protocol corner with holds in the
mesh model. The mesh can hold back REQ or DAT credits and snoops until the
test lets them go, and the homes can delay a CompDBIDResp. A log of every
message on the coherent port lets each test classify what happened, in
addition to the checks of the homes, the reference model and the monitors.
Each test ends by reading ``RegIrqStatus``, which must show no error event
that the test does not cause, and the link must never have been reset.

A test that sweeps a timing repeats one trial per cycle of offset. Where the
specification leaves the snoop decision open, the test accepts SnpRespData
with cancelled WriteBack data, or SnpResp with valid WriteBack data, and
requires the outcome to change only once along the sweep. An answer sent
before the CompDBIDResp arrived must carry the data, and a snoop that arrives
after the first WriteBack data flit must get SnpResp.

.. list-table::
   :header-rows: 1
   :widths: 32 12 56

   * - Test
     - Builds
     - What it shows
   * - ``test_grant_before_retry``
     - Large, Small
     - A refused read times out, so its CreditGrant is kept. The grant is
       delivered just before the RetryAck of a new write to the same home,
       and that write resends with ``credited`` set long before the home's
       next grant. The next request spends the grant that follows.
   * - ``test_grant_before_retry_spent``
     - Large, Small
     - A kept grant is spent by a request issued after it and before the
       RetryAck of an earlier request to that home arrives. The refused
       write then waits for the home's next grant and resends after it.
   * - ``test_snoop_at_writeback_issue``
     - Large, Small
     - A committed line waits for a REQ credit to send its WriteBackFull. The
       credit and the snoop are released from 8 cycles apart one way to 12
       the other. Each trial ends in SnpRespData without a WriteBackFull, or
       in SnpRespData, WriteBackFull and cancelled data, and the sweep passes
       from the second to the first exactly once.
   * - ``test_snoop_after_compdbidresp``
     - Large, Small
     - A snoop held while the WriteBack data is stopped by DAT credits at the
       snoop reserve, then snoops swept one cycle at a time from before the
       CompDBIDResp to after the last data flit.
   * - ``test_small_snoop_at_first_writeback_flit``
     - Small
     - The same sweep around the first of the two WriteBack data flits, with
       a data snoop of a second line released in the same cycle, so that its
       SnpRespData competes for DAT.
   * - ``test_partial_snoop_after_compack``
     - Large, Small
     - A partial write with permission at its grant is snooped 0 to 11
       cycles after its CompAck and answers with the merged line, never with
       a release. Behind a slow head the same snoop releases the line once.
   * - ``test_atomic_escalated_contended``
     - Large, Small
     - An AtomicLoad and an AtomicCompare behind a slow head, on a line a CPU
       stores to at every grant and every 37 cycles. Each loses exactly four
       times, sends its fifth ReadUnique only after the head's grant, and
       answers the next snoop with its committed result.
   * - ``test_escalated_write_order``
     - Large, Small
     - A data write escalates to WritePtl, whose Comp the home delays by 300
       cycles. The flag write behind it is snooped while it holds its line in
       that window, releases it each time, and sends its WriteBackFull only
       after the Comp.
   * - ``test_read_flood_write_progress``
     - Large
     - Writes issued during continuous 4 KB reads from eight other streams
       reach MakeUnique within the unloaded time plus the starvation limit
       and four cycles, and get their B while the reads go on. The test
       fails if the reads did not take at least 0.9 allocations per cycle.

Mutants
-------

The mutant table in ``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs,
one-line faults drawn with ``shuf`` by ``dv/mutants/draw_mutants.py`` from the
unit RTL, with the operator picked from a fixed list. ``make mutants`` applies
each fault to a copy of the tree in ``build/mutants`` and runs the unit test
named in its row, which must fail. A build error or a time-out counts as no
kill. The product RTL is never changed. The rows of rim_link were drawn
before rim_link had a testbench of its own and name the top-level test, so
``make mutants`` runs them against ``test-link-small``. rim_ras has no row.

You run one row, or a few, as follows.

.. code-block:: sh

   python3 dv/mutants/run_mutants.py --units order --rows M06

``make mutants`` runs half as many mutants at a time as the machine has
cores, and each one builds and runs one unit test of the Small build. The
compiler cache under ``build/ccache`` serves the objects that a mutant does not
change. The table gives the time per row of one CI run of ``.ci/run`` on a
shared eight-core machine, four rows at a time. The 30 rows took 1,370 s in
all, so two cores need about 23 minutes.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Unit test
     - Rows
     - Time per row
   * - ``test-trk_snp-small``
     - 6
     - 32 s to 84 s, and 408 s for M26, whose cases each run to the cycle watchdog
   * - ``test-axi_in-small``
     - 8
     - 17 s to 36 s
   * - ``test-rd-small``
     - 5
     - 10 s to 13 s
   * - ``test-atom-small``
     - 4
     - 8 s to 10 s
   * - ``test-order-small``
     - 3
     - 64 s to 77 s
   * - ``test-link-small``
     - 2
     - 15 s to 19 s
   * - ``test-lbuf-small-0``
     - 1
     - 72 s
   * - ``test-req-small``
     - 1
     - 15 s

Edits above a drawn line move it. The script then applies the fault to the
nearest line that still holds the drawn text and names the line it used.

A surviving mutant is either killed by a new test, proved equivalent to the
design, or named in ``dv/mutants/known_survivors.txt`` and in
:doc:`known_issues`. ``dv/mutants/prove_equivalent.py`` applies a row to a copy
of its file and proves the module with and without it equivalent with eqy. A
proved row carries the proof as its waiver, and the table waives at most two
rows. The proofs of M16 and M21 were run on the Small build before later
changes to rim_atom moved M21's line, and they have not been run again. The
Large build has not been proved.

.. code-block:: sh

   python3 dv/mutants/prove_equivalent.py --row M16 --top rim_order_streams \
       rtl/order/rim_order_pkg.sv rtl/order/rim_order_pick2.sv rtl/order/rim_order_streams.sv
   python3 dv/mutants/prove_equivalent.py --row M21 --top rim_atom \
       rtl/common/rim_ram_1r1w.sv rtl/common/rim_arb_rr.sv rtl/atom/rim_atom.f

Netlist tests
-------------

The netlist tests run after ``make pnr`` on the units that it laid out, which
``NETLIST_UNITS`` selects (default ``ras link``). Each one runs twice, on the
synthesized netlist (``1_2_yosys.v``) and on the routed netlist
(``6_final.v``) of the Small build, both taken from ``build/pnr``.

``make test-netlist`` builds the unit's own testbench in Verilator around the
netlist instead of the RTL and runs the unit's full test list, from random
initial flop values. The combinational cells use the stock ASAP7 models of
the flow scripts, and the register-file macros their models in
``rtl/common/models``. The flip-flops use the models in
``dv/netlist/asap7_flops.v``, which update like the RTL's flops. Verilator
updates the stock UDP flop models at once, so a testbench that samples
outputs at the rising clock edge, as the rim_link testbench does, would see
the next cycle's values. The bound checkers are left out, because the signals
they watch are gone from the netlist, so only the testbench's own checks and
its register or mesh model judge the run.

``make test-netlist-reset`` starts the netlist in Icarus with the stock models
of every cell, so every flop is unknown, which the test confirms at its first
output sample. It holds the reset for eight cycles with every input at its
idle value. For the 32 cycles after the release, every control output must be
known. The control outputs are every valid, ready and credit, the link
request, the interrupt, the link state and the valid bit of every message
output. In rim_ras every output is checked. The testbenches are
``dv/netlist/tb_rim_<unit>_reset.sv``.

The whole bridge has no netlist test yet, as :doc:`known_issues` explains.
