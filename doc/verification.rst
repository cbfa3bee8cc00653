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
       slang, on the three builds
   * - ``make test``
     - the top-level tests of the Large and Small builds and the unit tests,
       each built with coverage. ``make -j4 test`` runs four targets side by side.
   * - ``make test-unit``
     - the unit tests only
   * - ``make test-top-large``, ``make test-top-small``
     - the top-level test list of one build
   * - ``make test-reduced``
     - the reduced build's top-level list (``make test-top-reduced``), the
       RAM wrapper test and the line buffer test with and without the macro
       models, outside CI (see `Reduced build`_)
   * - ``make elab``
     - Yosys with ``read_slang`` on the three builds, which fails on any latch,
       combinational loop, undriven or multiply driven net, and on an
       undefined bit that reaches logic (see `Random initial values`_)
   * - ``make coverage``
     - the coverage report of the data that the last ``make test`` left,
       described below
   * - ``make mutants``
     - the mutant table, described below
   * - ``make formal``
     - the SymbiYosys proofs, described below
   * - ``make ci``
     - everything that CI runs, with the coverage report after the tests
   * - ``make model``
     - the two protocol models, outside CI (see :doc:`models`)
   * - ``make regress``
     - test_random_stress on many seeds of both builds, outside CI (see
       `Random stress`_)
   * - ``make test-netlist``
     - the unit testbench of each laid-out unit against its synthesized and
       routed netlists, outside CI
   * - ``make test-netlist-reset``
     - a reset from unknown flop values on the same netlists in Icarus,
       outside CI
   * - ``make test-netlist-top``, ``make test-netlist-top-reset``
     - the same two tests on the synthesized Small ``rim_top``, with the
       top-level testbench, outside CI (see `Top-level netlist tests`_)

Unit testbenches
----------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Contents
   * - ``test-common``
     - SECDED against an independent encoder (every single-bit error, all
       double-bit errors of a sample), FIFO with random clears, both
       arbiters, the reset synchronizer and the RAM wrapper in both modes
       with every macro it maps
   * - ``test-axi_in``
     - burst splitting, with read pieces numbered by line visit so that a
       WRAP read returns to its start line with a piece of its own, strobe
       merge, protocol checks, held reads, and write, read and atomic bursts
       cut by a link reset, against a model of AXI burst addressing
   * - ``test-trk_snp``
     - rim_trk with rim_snp: the life of every kind of piece, chains, the
       CompAck rule, grants refused with an error, snoop decisions, retry
       and grant, late responses, copies of current and late responses with
       another home's ``home`` field that must each be reported in the next
       cycle and change nothing (test_wrong_home), a model of the line buffer's bank queues
       that writes each row only at its reported fill, with snoops and
       commits next to the fill write (test_fill_race), a refused Evict
       that starts the drain (test_evict_retry), a refused WriteBackFull
       whose line is logged lost at a drain cut short
       (test_write_back_retry) or at a drain that ends on its own with every
       timeout off (test_write_back_retry_idle), a dropped CompDBIDResp
       whose wait times out during the drain (test_write_back_drop), a
       drain that times out while the link holds a supplied line's
       SnpRespData (test_drain_supply_lost), order failures held back until
       a snoop of the same tracker comes in their cycle (test_fail_snoop),
       commit grants aimed at the snoop lock so that a snoop meets the
       commit of its tracker in one cycle (test_snoop_commit), a drain that
       begins in the cycle of a stream head's commit grant
       (test_drain_ready), RetryAcks to waiting trackers in the cycle
       before a link reset, in its cycle and in the cycle after, of which
       only the first may be reported and no refused request may be sent
       again (test_retry_at_link_reset),
       snoops from a home that breaks the protocol, sent to trackers in
       ``TRK_FILL``, ``TRK_READ_DATA``, ``TRK_WRITE_PTL`` and
       ``TRK_RETRY_WAIT`` (test_stray_snoops), escalated WritePtls whose
       Comp carries ``RESP_DERR``, which must fail like NDERR
       (test_ptl_errors), Evicts answered with NDERR, which must be logged
       as ``ERR_NDERR`` (test_evict_errors), in every test the parked
       count against the trackers whose four generations all wait at the
       home model (most of all in test_park), and the line at the home
       against the committed writes of the line each time the home takes
       WriteBack, SnpRespData or WritePtl data, again when a WritePtl's
       outcome reaches rim_trk, and at the end of the test
   * - ``test-snp``, ``test-req``
     - the line CAM and snoop flow with the snoops still to answer, the
       oldest-first and kept-grant rules, RetryAck and CreditGrant of one
       home in one RSP flit, one cycle apart and two cycles apart, two
       refusals with interleaved grants and a refusal that meets a kept
       grant, each with new requests to that home queued, the placement of
       new reads and writes by tracker index, and the retry lists against reference
       queues, with directed removes of a list tail beside nodes whose stale
       links name it
   * - ``test-order``
     - stream and pair lists, relaxed writes, reads, fences, burst records and
       per-ID B order, B held for the burst's last W beat, also after a link
       reset, the catch-up rate after a stall, clears of every fence at
       once while marked entries stand on several fenced streams, and a grant
       one cycle after the ready bit that it answers, with the unlisted pulse
       one cycle after a read release and two after a commit grant
       (test_order_grant_timing). The tracker model takes each grant one
       cycle after its pick and lowers a ready bit one cycle before it loses
       its line or fails, as rim_trk promises
   * - ``test-lbuf``
     - row writes and fills, every read kind, ECC errors injected into the
       array, poison rules, the WritePtl data of a poisoned partial write,
       the report of each fill's row write, both builds with and without the
       macro models, and the ECC counts of both banks finding errors in
       every cycle of a burst
   * - ``test-lbuf_bank``
     - every row of one line buffer bank written and read through every
       port, fills and atomic writes, and corrected and uncorrectable words,
       against a SECDED encoder and decoder of the testbench's own. The same
       testbench runs on the bank's netlist.
   * - ``test-atom``, ``test-rd``
     - every atomic operation, size, byte order and alignment, and R order,
       lanes and responses, also for read records cut part way by a link
       reset. WRAP reads that return to their start line while their later
       lines get data 300 cycles late must end the start line's first
       tracker before the next line has data
   * - ``test-link``
     - flit packing of both message slots and of both DAT flits of a Small
       line, parity on every channel, link credits both ways with the snoop
       reserve, link activation, drain and reset with the wait for every
       snoop that arrived, and the incoming-message checks with both error
       events of a cycle reported, a CreditGrant that overtakes its RetryAck
       and a second DAT flit that names another transaction, a second DAT
       flit with bad parity and a flipped bit in each header field, its
       byte mask or data, which must pass on with the first flit's header
       and its own half poisoned (test_link_dat_parity, Small build), against
       a mesh model written from the coherent port chapter
   * - ``test-ras``
     - the reset value, access type, byte strobes and side effects of every
       register, the first-error log, overflow, counters, fence clears, the
       fence set of every lost line (test_ras_fences), the
       interrupt, the codes without a status bit, and ``ERR_PARKED`` as the
       parked count passes its threshold (test_ras_parked), the ECC count
       inputs (test_ras_ecc_counts), against a register model, from random
       initial flop values, and the saturating counter at 8 bits
       (``test-ras-counter``)

Every unit target is built and run by one rule in ``dv/unit/units.mk`` and
the script ``dv/unit/run_unit.sh``. The unit's ``Makefile.inc`` gives its
testbench, sources, Verilator options and its tests with their seeds as
``test:seed`` pairs. ``TRK_SNP_SEEDS`` (default 1) sets the seeds of the
tracker testbench and ``LBUF_SEED`` (default 1) that of the line buffer
testbench.

Late responses are discarded by rim_trk, not by rim_link, so
``test-trk_snp`` covers them. Each unit target runs both builds, and
``test-<unit>-large`` or ``test-<unit>-small`` runs one.

``test-trk_snp`` runs seed 1 of every test and seed 5 of test_drain_timeout.
Its order model grants in the cycle of the ready bits, as today's rim_order
does. ``test-trk_snp`` also runs the same list as
``test-trk_snp-large-late-grant`` and ``test-trk_snp-small-late-grant``, which
pass ``+LATE_GRANT`` so that every grant arrives one cycle after the ready bits
it answers, as a grant register in rim_order would deliver it.
test_snoop_commit always runs with the late grants, because with a grant in
the cycle of the bits the snoop lock keeps a commit and a snoop of one tracker
apart. test_snoops checks that they never meet in that mode and that they do
meet with the late grants.

The late grants showed a fault in the parked count check of the tracker
testbench. The check waited for the model's number of parked trackers to hold
still, but a tracker that parks in the cycle in which another leaves keeps that
number while the design sees the two a cycle apart, so test_park failed in the
Small build. The check now waits for the set of parked trackers to hold still.
test_drain_timeout was also run once at seeds 2 to 12 in the Small build and
6 to 12 in the Large build, outside the list, and every run passed.

The home model of the tracker testbench draws the chance of a dropped
CompDBIDResp for every WriteBackFull, also in the tests that never drop one.
When that draw was added, it gave every test another stimulus and showed two
testbench faults, which are now fixed.

* The home model merged WritePtl data into its line before it drew the error
  of the Comp, so a WritePtl that failed with NDERR still changed the line.
  The tracker fails such a write, as the errors chapter gives, and the
  response error table of the coherent-port chapter states that the home has
  not performed it. The model now merges the data only when the Comp carries
  no error.
* The testbench counted an SNP credit that rim_snp returned in the link reset
  cycle as a credit of the next link session. It could then send a fifth
  snoop while four were held, which the rim_snp checker reported. The
  coherent-port chapter voids every credit once the link is down, and rim_link
  drops such a return at the top level, so the testbench now drops it too.

test_fail_snoop and test_drain_supply_lost, the two tests that showed these
faults, were run at seeds 1 to 30 in each build, outside the list.

.. list-table:: Failing seeds of seeds 1 to 30
   :header-rows: 1
   :widths: 28 12 30 30

   * - Test
     - Build
     - Earlier stimulus, before the fixes
     - Current testbench
   * - test_fail_snoop
     - Large
     - 24
     - none
   * - test_fail_snoop
     - Small
     - none
     - none
   * - test_drain_supply_lost
     - Large
     - 14, 17, 18, 20
     - none
   * - test_drain_supply_lost
     - Small
     - 25, 30
     - none

With the earlier stimulus and the two fixes, the five failing Large seeds
pass.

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
progress. Because CPU loads and stores count as progress there, the random
tests also set ``answer_stall_cycles`` in the test configuration, and a
second watchdog then fails the test when that many cycles pass without an
accepted AW, AR or W beat, a B or the last R beat of a burst while an AXI
transaction is outstanding.

A directed test with CPU traffic gets a third watchdog on AXI answers. It
fails the test when no B or R beat comes for a number of cycles while an AXI
transaction is outstanding. A B or R that waits for the testbench's ready
counts as an answer, and so does a W beat, because the testbench may hold W
back. The limit is the longest wait that the timeout registers allow: three
ticks of ``RegTimeoutBase``, the drain timeout and the link's restart
(``link_up_limit``). At the reset values that is 3,072 + 16,384 + 2,000 =
21,456 cycles. While either timeout is off nothing bounds the wait, and the
watchdog stays off. test_random_stress keeps its own watch.

The reference model keeps every version of each line that the accepted writes
and atomics make. When a write or atomic fails, or a reset abandons it before
its data reached its home, its home may or may not have taken its bytes. The
model then marks those bytes, and the poison of their words, unknown from
that version on. Every other byte of the line is still compared, in each
ReadOnce, in each grant and at the end of the test, and a later write of a
byte makes it known again. An atomic leaves unknown bytes unknown, because its
result depends on them. The producer-consumer check skips a load whose line
holds an unknown byte in the version it returned or a later one, since the
load cannot then show which writes it saw.

Writes and atomics of one line are performed in the order of their AWs,
whatever their streams, so each line has one sequence of versions. The model
does not see the order in which pieces take their trackers, so it gives each
request that reaches a home to a piece of its line by the collision chain
rules of the trackers chapter.

* A piece that holds the line takes every request of its own tag. A request
  of another tag while it is unfinished is a chain error.
* Otherwise the request goes to the oldest unfinished piece of the line that
  suits the opcode and that no earlier unfinished piece of the line must
  precede. A write precedes every later write, a piece precedes every later
  piece of its stream unless both are reads of different ARIDs, and a read
  precedes every later read of its ARID.
* A read whose stream still owes it an earlier write cannot send its
  ReadOnce yet, so a later read that can is taken first.

Any other pair, such as a read and a write of different streams or two reads
of different ARIDs, may reach the line in either order. A request that no
piece of the line may send is an error.

A read burst has one piece per visit of a line, as the bridge splits it, so
a WRAP read that comes back to its start line has two pieces there. Each is a
read of the line of its own: it takes one request, has its own range and its
own place among the line's pieces, and the second counts as a later read of
its ARID. Each R beat is compared with the line of its own visit.
test_random_mixed reshapes a tenth of its random reads into such WRAP reads,
with 16-byte or 32-byte beats over two to eight lines, and fails unless at
least one of them is answered OKAY with a ReadOnce served for each visit.

A read is compared with a range of versions. Its floor is the newest version
made by an earlier write of its stream or by a write whose request had
reached its home when the read's AR was accepted, and no older than the
version that an earlier read of its ARID returned on that line. Its ceiling
is the version before the first later write of its stream. The ReadOnce data
must match one version from the floor to the ceiling on every compared byte
and poison bit, and each R beat must carry that line exactly. Two reads of
different ARIDs that may both send the ReadOnce get the same line from the
home, and the first R beat shows which of them took it. The model then moves
the served line to that read, provided the read was accepted before the
request and the served version lies within its range. This also holds for a
read that a link reset failed, because an OKAY beat shows that its ReadOnce
was answered before the reset, and the failure then moves to the other read.

Each version also holds the poison of every 64-bit word. A write's version
follows the fill rule of the line buffer chapter: a word takes the W poison
where the byte mask covers all of it, the line's poison where the mask covers
none of it, and the OR of both otherwise. An atomic's version follows the
Poison rules of the atomics chapter, from the line's poison before it and the
poison of its operand words, which are the W-beat words of the AWSIZE bytes at
AWADDR aligned down to AWSIZE.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Atomic
     - Poison of the words that hold its value
   * - AtomicStore, AtomicLoad, AtomicSwap of 1, 2 or 4 bytes
     - the word's poison before it OR any operand word
   * - AtomicSwap of 8 bytes
     - any operand word only
   * - AtomicCompare
     - every compared word is poisoned if any of them was or any operand
       word is, whether the compare succeeds or not

Every other word keeps its poison. The home model checks the WriteBack and
SnpRespData data of an atomic against the same rules, applied to the poison
of the line that it granted. When a fill brings more poison than the home
held, or an uncorrectable error poisons a word, the model applies these rules
again to every later version of the line. A word whose poison is unknown
stays unknown through an atomic unless the atomic sets it whatever the line
held, as an eight-byte AtomicSwap or a poisoned operand does. One compared
word of unknown poison makes the poison of every compared word of an
AtomicCompare unknown. The operand words are only those that hold the
outbound data. A WUSER bit of any other word of the beat is ignored.

The ALU reads the whole row and writes the whole result line back. A row word
that the ALU read finds with an uncorrectable error therefore counts as a
poisoned original word whose data is lost. That read counts once in
``RegEccUncorrected`` and logs one ``ERR_ECC_UNCORRECTED`` event with the
row's tracker. The row written back holds fresh check bits, so the WriteBack
data read finds no second error. The table gives what the model expects
when the error is in a word of the value, and when an operand word is
poisoned instead. Data that the table does not name is compared exactly.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Atomic
     - Error in the value, R beat
     - Error in the value, words of the value at the home
     - Poisoned operand word, words of the value at the home
   * - AtomicStore of 1, 2, 4 or 8 bytes
     - no R beat
     - poisoned, data not compared
     - poisoned
   * - AtomicLoad of 1, 2, 4 or 8 bytes, AtomicSwap of 1, 2 or 4 bytes
     - the word poisoned, data not compared
     - poisoned, data not compared, because the operation's input or the
       bytes beside the swapped value are lost
     - poisoned
   * - AtomicSwap of 8 bytes
     - the word poisoned, data not compared
     - the operand, poisoned only if an operand word is
     - poisoned
   * - AtomicCompare of 2, 4, 8 or 16 bytes
     - the word poisoned, data not compared
     - poisoned, data not compared, because the outcome of the compare is
       lost
     - poisoned, whether the compare succeeds or not
   * - AtomicCompare of 32 bytes
     - the bad word poisoned with its data not compared, the other word
       with its data and its own poison
     - both words poisoned, data not compared
     - both words poisoned, whether the compare succeeds or not

A poisoned operand word never poisons R, which carries the poison of the
original words only. A word outside the value that has the error, such as a
row word under the swap half of an AtomicCompare, is copied into the result.
It reaches the home poisoned with its data not compared, the words of the
value are compared exactly, and R carries no poison for it.

Error tests
~~~~~~~~~~~

The directed error tests in ``dv/tests/rim_tb_tests_errors.svh`` set up their
timing with the home and mesh knobs of the testbench: a response error on the
next grant of a line (``RESP_NDERR``, or ``RESP_DERR`` on CompData), a response
error on the next CompDBIDResp of a line, the line poison a home holds after
it loses the line, a per-line ownership latency, a CreditGrant sent with
bad parity, a payload bit of a chosen DAT flit flipped after its parity was
computed, and a response of a line sent with the next home's number in its
``home`` field. Each test declares the error events and fences that its stimulus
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
     - The same pages are first written to the stream with no fence, and
       their rate is measured. Then the fence bit is polled over APB and must
       be set within 32 cycles of the NDERR, and a later write that owned its
       line before the error fails. ``rim_irq`` rises after the error and
       falls when the status bit is cleared. After the fence clear the pages
       are written again, and their rate between 1,000 and 2,000 cycles after
       the clear must reach full throughput as the errors chapter defines it
       for each build. Other streams lose nothing.
   * - ``test_timeout_generations``
     - A refused read times out while it waits for its CreditGrant. Then more
       reads time out with their ReadOnce outstanding than three per
       tracker, so trackers must be parked. ``RegParkedThreshold`` is one,
       so ``ERR_PARKED`` is logged, and ``RegParkedCount`` must equal the
       number of trackers whose four tags all wait for a ReadOnce at the
       homes, and zero once the late CompData has arrived. No tag is reused
       while its ReadOnce is unanswered, every late CompData is counted in
       ``RegLateResponses``, and reads after the marks clear return their
       data.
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
       (``dv/tb/rim_tb_lbuf_flip.svh`` and ``rim_tb_top``). The same hook
       copies the write's row out every cycle, and the bits are flipped as
       soon as the row holds the W piece's bytes and byte mask. The fill must
       find the uncorrectable error and set the word's W poison. A CPU load
       takes the uncommitted line and a clean second fill follows, and the
       word must still be poisoned in the WriteBack data, at the home and in
       a read back. The error must be logged with the write's tracker and a
       zero stream and address, and counted once in ``RegEccUncorrected``.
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
   * - ``test_response_wrong_home``
     - In four cases one after another, the home answers with the right
       ``txn_id`` and good parity but with the next home's number in
       ``home``: the CompData of a ReadOnce (with the line's bytes
       inverted), the Comp of a MakeUnique, the CompDBIDResp of a committed
       write-back and a RetryAck to a ReadOnce. Each must be dropped and
       logged as ``ERR_LINK_PROTOCOL``, and the drain must end by its
       timeout and reset the link. The read and the MakeUnique write get
       SLVERR and leave nothing at their homes, the write-back's line is
       logged as lost, a write of another stream waiting for its grant fails,
       and the registers are read and cleared after each case.
       ``+WRONG_HOME_CASE=n`` runs case n alone.
   * - ``test_small_second_flit_parity``
     - Small build only. In twelve cases one after another, a lone full-line
       read is answered with CompData whose first flit is good and whose
       second flit has one payload bit flipped after its parity was
       computed. The flipped bit is each bit of ``err``, a bit of ``beat``,
       ``txn_id``, ``home`` and ``opcode``, a ``poison`` bit, a reserved bit,
       a ``byte_mask`` bit or a data bit, and in two more cases the first
       half carries poison of its own. The line must be taken with the
       header of the first flit. Both R beats are OKAY with the data as the
       home sent it, RUSER of beat 0 is the first half's own poison, and
       every word of beat 1 is poisoned. Each R beat must leave within 4
       cycles of the flit of its half. ``RegIrqStatus`` must show
       ``ERR_LINK_PARITY`` alone, no stream may be fenced, and the link
       request must fall within 256 cycles of the second flit, after which
       the link comes up again for the next case. ``+FLIP_CASE=n`` runs
       case n alone.

The test list and seeds are in ``dv/cases/top_tests.txt``. A test that fails
and is named in ``dv/cases/known_failures.txt`` is reported as a known failure
and does not fail the run. Each such test is listed in :doc:`known_issues`.

``dv/run_top.sh`` stops each simulation after 600 s of wall-clock time.
``RIM_TOP_TIME_LIMIT`` sets that limit in seconds, and 0 turns it off. The
limit only guards against a run that never ends, since the testbench
watchdogs count cycles and stop a stalled test on their own. A run that it
stops fails with no verdict, and its line gives the last cycle in the log, so
you can tell a run that was only slow on a loaded machine from one that
stopped early.

Protocol tests
~~~~~~~~~~~~~~

These directed tests pin the timing of one protocol corner with holds in the
mesh model. The mesh can hold back REQ or DAT credits and snoops until the
test lets them go, the homes can delay a CompDBIDResp, and a home can send
each CreditGrant with its RetryAck or up to two cycles after it. A log of every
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
   * - ``test_grant_with_retry_flit``
     - Large, Small
     - Whole-line writes and reads, each to its own line of home 7, keep
       coming while the home refuses half of them and sends each CreditGrant
       in the RetryAck's flit or up to two cycles later. Since every grant
       is then owed to a waiting refusal, a new request sent with
       ``credited`` set fails the test, every refusal must be resent
       credited exactly once, nothing may time out and every transaction
       must answer OKAY. The test also fails when no grant shared the flit
       of its RetryAck or no new request was sent while a refusal waited
       just after its grant.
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
       reach MakeUnique within the unloaded time plus the starvation limit,
       since REQ places them among the ReadOnce by tracker index, and get
       their B while the reads go on. The test
       fails if the reads did not take at least 0.9 allocations per cycle.

Design-gap tests
~~~~~~~~~~~~~~~~

These directed tests in ``dv/tests/rim_tb_tests_gaps.svh`` show the rules
that close the design gaps in :doc:`known_issues`. They use the holds and
knobs of the error and protocol tests, and a few more of the mesh and home
models: a home can send a CreditGrant ahead of the RetryAck that it answers,
answer an Evict with RetryAck, or send a snoop with no CPU operation behind
it, and the mesh can send a SNP flit with bad parity or any RSP message. The
AXI agent can space the W beats of one burst. A test that fails on the
current design is named in ``dv/cases/known_failures.txt``.

.. list-table::
   :header-rows: 1
   :widths: 32 12 56

   * - Test
     - Builds
     - What it shows
   * - ``test_fill_snoop_bank_conflict``
     - Large, Small
     - Page writes, page reads and CPU snoops keep the line buffer banks
       busy while partial writes receive their CompData. The first page
       writes wait behind a slow head and then commit at the catch-up rate
       as the first fills arrive. Relaxed partial
       writes are snooped 0 to 6 cycles after their CompAck, and ordered
       partial writes get their grant from 4 cycles before to 3 cycles after
       the head of their stream. Every SnpRespData and WriteBack line must
       equal the granted line merged with the piece. The test reports the
       cycles from each fill to its CompAck.
   * - ``test_fill_race_snoop``
     - Large, Small
     - The traffic of ``test_fill_snoop_bank_conflict``, but the home
       breaks the protocol and snoops three of every four relaxed partial
       writes before their CompAck. The snoop leaves the home in the cycle
       after the last CompData beat reaches the bridge for two of every
       three such writes and one cycle later for the third, so it arrives
       one or two cycles after that beat. Which writes get the later snoop
       moves with the seed. A snoop that arrives between a CompData and the
       CompAck of that grant is counted as a race, and fewer than two races
       fail the test. A race answered with SnpResp and followed by a new
       ReadUnique for the line met its tracker in ``TRK_FILL``, with the
       fill still queued in rim_lbuf, and fewer than eight such meetings
       fail the test. A race answered with SnpRespData must carry the
       granted line merged with the piece, and B must not come before the
       write is visible. The fourth relaxed write is not snooped early, and
       the test reports how soon its WriteBackFull and WriteBack data follow
       its fill.
   * - ``test_drain_snoop_at_end``
     - Large, Small
     - A software drain waits for the Evict of one failed write in each of
       16 trials. The even trials send no snoop and measure how many cycles
       after the Evict ``rim_mesh_link_req`` falls. The odd trials send a
       snoop that arrives 1 to 8 cycles before that measured end, one cycle
       earlier in each trial. Every snoop that arrives while the request is
       high must get its SnpResp before the request falls, no snoop may be
       left open, and at least one must arrive within 3 cycles of the end
       that the drain would have had without it.
   * - ``test_burst_across_link_reset``
     - Large, Small
     - A 4 KB write with one W beat every 12 cycles and a 4 KB read of the
       same stream held behind it are cut by a software drain. Both get
       SLVERR once, B only after every W beat is taken and R with all beats
       and RLAST, and no request for their lines reaches the mesh after the
       link reset. Traffic after the restart and after the fence clear
       completes.
   * - ``test_grant_overtakes_retry``
     - Large, Small
     - A home sends its CreditGrant two cycles ahead of the RetryAck that it
       answers. The grant must be logged as ``ERR_LINK_PROTOCOL`` and start
       the drain and reset, no credited request may spend it, and the refused
       write and a write waiting for its grant fail once.
   * - ``test_evict_retry_ack``
     - Large, Small
     - An NDERR on the stream head fails the owned write behind it, whose
       Evict the home answers with RetryAck. The bridge must not send the
       Evict again, must log ``ERR_LINK_PROTOCOL`` after the first error
       ``ERR_NDERR`` and must drain and reset the link.
   * - ``test_write_ptl_poison``
     - Large, Small
     - A partial write with W poison in two whole words is lost four times
       on a line whose fills are poisoned in other words. Its WritePtl data
       must carry the W poison, not the line poison, and the home and a read
       back must show the line poison of the fill rule.
   * - ``test_link_two_errors``
     - Large, Small
     - A SNP flit with bad parity and an RSP flit holding a CompAck reach the
       bridge from 2 cycles apart one way to 2 the other, in one trial per
       offset. Each time both events must be in ``RegIrqStatus``, the
       first-error log must hold one of them with ``RegErrorOverflow`` set,
       and the link is drained and reset once.

Stranded-line tests
~~~~~~~~~~~~~~~~~~~

These directed tests in ``dv/tests/rim_tb_tests_stranded.svh`` show that a
link drain ends when a committed line can no longer be written back. Each
turns the drain timeout off, and a write of another stream waits 170 cycles
for its grant, so that the grant comes after the drain has started. The line must be logged as
``ERR_LOST_LINE`` with its stream fenced, the waiting write fails and fences
its stream, and writes after the restart and after the fence clears complete
as the fences require.

.. list-table::
   :header-rows: 1
   :widths: 32 12 56

   * - Test
     - Builds
     - What it shows
   * - ``test_write_back_retry_drain``
     - Large, Small
     - The home answers the WriteBackFull with RetryAck, and
       ``RegTimeoutBase`` is zero, so only the stranding of the refused line
       can end the drain. The link must go down within 1,000 cycles of the
       WriteBackFull, which is never sent again.
   * - ``test_compdbidresp_drop_drain``
     - Large, Small
     - The home answers the WriteBackFull with a response error on its
       CompDBIDResp, which the bridge drops. ``RegTimeoutBase`` is 100, and
       the link must go down after the write-back wait times out, from 200
       to 400 cycles after the WriteBackFull, and ``ERR_WB_TIMEOUT`` must be
       logged as well.

In every test the homes also check that each snoop whose flit arrived while
``rim_mesh_link_req`` was high is answered before the request falls, and
``+CHECK_SNOOPS_AT_LINK_RESET=0`` turns the check off. A flit that the mesh
sends in the cycle in which the request is already low is ignored by the
bridge, and is not counted. Nor are a snoop whose flit had bad parity, which
the bridge drops, snoops open at a hardware reset, which abandons every
transaction, and snoops that arrived less than 16 cycles before the end of a
drain that its timeout ended, since the timeout does not wait for them.
test_random_stress tells the homes its drain timeout and the cycle in which
it saw each link error, and no other test does, so elsewhere such a snoop is
still an error.

Coverage-hole tests
~~~~~~~~~~~~~~~~~~~

These directed tests in ``dv/tests/rim_tb_tests_holes.svh`` reach the cover
points that the other tests miss. Each checks its outcome against the
register reference, the reference model and the homes, not only that the
point is hit. Besides the knobs of the error and protocol tests, a home can
delay its Comp of an Evict, and a test can close a tag at the homes that the
bridge will never use again, such as the tag of a late grant that the bridge
answered with CompAck and did not keep.

.. list-table::
   :header-rows: 1
   :widths: 32 12 56

   * - Test
     - Builds
     - What it shows
   * - ``test_write_timeout_ordered``, ``test_write_timeout_relaxed``,
       ``test_write_timeout_id_ordered``
     - Large, Small
     - ``RegTimeoutBase`` is 200, and the home grants the victim write, which
       is ordered, relaxed or ID-ordered, only after 1,500 cycles. The
       victim must get SLVERR after two to three ticks, with
       ``ERR_WRITE_TIMEOUT`` logged for its stream, tracker and line and its
       stream fenced. An earlier write and a later relaxed write complete.
       A later ordered write and a later write of the victim's pair own
       their lines and fail at their permission, and an ID-ordered write of
       another pair, sent 300 cycles after the victim, fails when its grant
       comes after the fence. None leaves a byte at its home. The late Comp is counted in
       ``RegLateResponses``, and a CPU store to the line then gets SnpResp
       without data. After the fence clear an ordered write completes.
   * - ``test_nderr_relaxed_grant``
     - Large, Small
     - NDERR on the Comp of a relaxed write while an ordered head of its
       stream waits for a slow grant. The relaxed write fails with
       ``ERR_NDERR`` and fences the stream, the head completes after it, a
       later ordered write fails and a later relaxed write completes.
   * - ``test_drain_relaxed_write``
     - Large, Small
     - A software drain starts while a relaxed write waits for its grant.
       The write fails, leaves no byte at its home and fences its stream.
       After the link is up again a relaxed write of the stream completes and
       an ordered one fails until the fence is cleared.
   * - ``test_wb_timeout``
     - Large, Small
     - ``RegTimeoutBase`` is 100, and the home holds the CompDBIDResp of a
       committed write's WriteBackFull for 1,200 cycles. B is OKAY,
       ``ERR_WB_TIMEOUT`` is logged while the write-back still waits, nothing
       is fenced and no response counts as late. The write-back then
       completes with valid data, and a read returns it.
   * - ``test_escalated_fence``
     - Large, Small
     - A partial write is snooped at each of its four grants behind a slow
       head, so it escalates and waits for commit permission. NDERR on the
       head then fences the stream, and the escalated write must fail at its
       permission without sending WritePtl.
   * - ``test_snoop_evict_no_credit``
     - Large, Small
     - The mesh gives REQ credits one at a time, so the owned write that an
       NDERR on its head fails has no credit for its Evict. A CPU store then
       makes the home snoop the line, which must be answered with SnpResp.
       No Evict may follow once credits are given, because the snoop took
       the line.
   * - ``test_snoop_evict_wait_comp``
     - Large, Small
     - The home answers the Evict of a failed owned line after 100 cycles,
       and a snoop of the line reaches the bridge in that time. It must be
       answered with SnpResp before the Comp arrives.

Write-back fault tests
~~~~~~~~~~~~~~~~~~~~~~

The tests in ``dv/tests/rim_tb_tests_writeback.svh`` break the write-back of
a committed full-line write on stream 6 while a write of stream 7 waits 400
cycles for its grant. A home can refuse a WriteBackFull with RetryAck, which
it never does, or send its CompDBIDResp with bad parity, and a test can tell
a home that the next grant of a line comes after its requester timed out, so
that the home takes the line back at the CompAck. Each test checks the
registers against the register reference after the link is up again, then
clears the fences and writes the faulted line once more.

.. list-table::
   :header-rows: 1
   :widths: 32 12 56

   * - Test
     - Builds
     - What it shows
   * - ``test_write_back_retry_ack``
     - Large, Small
     - With ``drain_timeout`` at 2 (512 cycles) the home answers the
       WriteBackFull with RetryAck. B is OKAY, ``ERR_LINK_PROTOCOL`` is logged
       first and ``ERR_LOST_LINE`` for the line and stream 6 second, and
       streams 6 and 7 are fenced. The WriteBackFull is sent once, no
       WriteBack data follows, and the link must go down within the drain
       timeout and 300 cycles of the RetryAck. After the restart an ordered
       write of each fenced stream fails and a write of stream 9 completes.
   * - ``test_write_back_retry_ack_untimed``
     - Large, Small
     - As above with ``drain_timeout`` at 0. The drain must still end, within
       3,000 cycles of the RetryAck, because a link error must leave the
       bridge idle without a chip reset.
   * - ``test_write_back_retry_ack_snooped``
     - Large, Small
     - As ``test_write_back_retry_ack``, with a CPU load of the line 20
       cycles after the RetryAck. The bridge must answer the snoop with
       SnpRespData holding the committed line, so no line is lost and stream
       6 stays open.
   * - ``test_dbid_parity_drop``
     - Large, Small
     - With ``drain_timeout`` at 2 the CompDBIDResp of the WriteBackFull has
       bad parity. ``ERR_LINK_PARITY`` is logged first and ``ERR_LOST_LINE``
       second, no WriteBack data is sent, and the rest is as for the
       RetryAck.
   * - ``test_dbid_parity_drop_untimed``
     - Large, Small
     - As above with ``drain_timeout`` at 0, and the same 3,000-cycle bound.
   * - ``test_write_grant_after_timeout``
     - Large, Small
     - ``RegTimeoutBase`` is 100, and the home grants an ordered full-line
       write after 900 cycles, long after its SLVERR. ``ERR_WRITE_TIMEOUT``
       is logged for its stream, tracker and line, the stream is fenced and a
       later ordered write fails. The late Comp must be answered with CompAck
       within 16 cycles and counted in ``RegLateResponses``, and no Evict,
       WriteBackFull or snoop answer may follow, so a CPU load of the line
       needs no snoop. After the fence clear an ordered write to the line
       completes.

Read order tests
~~~~~~~~~~~~~~~~

The read order tests show the free order of pieces on one line when an
earlier read is held aside, as the ordering chapter gives under splitting and
held reads. ``test_read_passes_held_read`` is in
``dv/tests/rim_tb_tests_reads.svh`` and the others are in
``dv/tests/rim_tb_tests_held_read.svh``.

In the held read tests an ordered full-line write of stream 3 and AWID 2
sends its one W beat 300 cycles after its AW, so every AR of stream 3
accepted after it is held aside until that beat has been taken. The tests
note the cycle of that beat as the end of the hold. A piece that requests its
line before that cycle was not held.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Test
     - Builds
     - What it shows
   * - ``test_read_passes_held_read``
     - Large, Small, Reduced
     - A 4 KB write of stream 3 waits 300 cycles for its W beats. An AR of
       stream 3 and ID 4 is then held behind it, an AR of stream 7 and ID 4
       is held behind that AR, and an AR of stream 7 and ID 1 to the same
       line as the second is split at once. The third read must send its
       ReadOnce first and be answered before the held read sends its own,
       and both must return the line as it was.
   * - ``test_held_read_same_id_passed``
     - Large, Small
     - An AR of stream 3 and ARID 4 to another line is held behind the
       write. An AR of stream 7 and ARID 4 to line L is held behind it by
       the ARID rule, an AR of stream 9 and ARID 4 reads L and the line after
       it, and an AR of stream 7 and ARID 1 reads L. The read of ARID 1 must
       request L before the hold ends and be answered before any ReadOnce of
       ARID 4 to L. Every piece of ARID 4, on both lines, must request after
       the hold ends, the held read must finish its R beats before the read
       of stream 9 sends its first, and all three must return the line as it
       was. The reference model must move the line served for the held read
       to the read of ARID 1 once.
   * - ``test_held_read_behind_write_passed``
     - Large, Small
     - As above, but the read of ARID 4 to L is itself of stream 3 and held
       behind the write. Its ReadOnce may not come before the write is
       visible, so the reference model must give the first ReadOnce of L to
       the read of ARID 1 when it arrives, once.
   * - ``test_write_passes_held_read``
     - Large, Small
     - An AR of stream 3 reads 32 lines and ends on line L, so its last
       piece is split well after the hold ends. A full-line write of stream 7
       to L is accepted after that AR. The read's first piece must request
       its line after the hold ends, the write must request L before the
       read's piece on L, and the read must return the write's bytes on L.
       The reference model must move the write ahead of exactly one read.

Each check fails on a wrong bridge as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Fault it catches
   * - The read of ARID 1 requests L before the hold ends
     - rim_axi_in holds every later AR, or every AR of the stream, behind a
       held read instead of only those of its ARID
   * - Pieces of ARID 4 request after the hold ends, on L and on the next
       line
     - a later read of a held ARID is split ahead of the held read, or a held
       read is split before the earlier write of its stream
   * - The held read finishes R before the later read of its ARID starts
     - R beats of one ARID leave rim_rd out of order. The two bursts differ
       in length, so RLAST and the data checks of the AXI agent fail as well
   * - The passed read returns the write's bytes
     - a read chained behind a write takes the line from a stale row or
       requests it before the write's data has left the bridge
   * - The reference model's ordering and data checks
     - the ReadOnce of a held read comes before an earlier write of its
       stream is visible, or a ReadOnce or a write request reaches a line
       that another tracker still holds

Read order results
^^^^^^^^^^^^^^^^^^

These runs used the testbench that adds the held read tests, on the RTL of
1d3ad17, through ``dv/run_top.sh``. Cycles are those of the whole test.

.. list-table::
   :header-rows: 1
   :widths: 36 10 8 12 34

   * - Test
     - Build
     - Seed
     - Result
     - Cycles and order seen
   * - ``test_held_read_same_id_passed``
     - Small
     - 41
     - pass
     - 588. The read of ARID 1 requested L at 27 and was answered at 93,
       the hold ended at 315, the held read was answered at 463 and the
       later read of ARID 4 at 539.
   * - ``test_held_read_behind_write_passed``
     - Small
     - 43
     - pass
     - 591. Request at 20, answer at 86, hold end at 315, answers at 465
       and 542 as above.
   * - ``test_write_passes_held_read``
     - Small
     - 42
     - pass
     - 578. The hold ended at 315, the write requested L at 328 and was
       answered at 412, and the read's piece on L requested at 455.
   * - ``test_read_passes_held_read``
     - Small
     - 40
     - pass
     - run again after the reference model change
   * - ``test_held_read_same_id_passed``
     - Large
     - 41
     - pass
     - 684. Request at 28, answer at 123, hold end at 315, answers at 530
       and 635.
   * - ``test_held_read_behind_write_passed``
     - Large
     - 43
     - pass
     - 672. Request at 26, answer at 121, hold end at 315, answers at 516
       and 623.
   * - ``test_write_passes_held_read``
     - Large
     - 42
     - pass
     - 608. The hold ended at 314, the write requested L at 319 and was
       answered at 421, and the read's piece on L requested at 464.
   * - ``test_read_passes_held_read``
     - Large
     - 40
     - pass
     - run again after the reference model change

test_random_stress_short seeds 35 and 135 of the Small list and seeds 32 and
106 of the Large list also pass with the reference model change. To show that the new tests reach the cases that
the reference model handles, they were also run in Small on a copy whose
reference model neither kept a held read ahead of later reads of its ARID,
nor gave a ReadOnce to the passing read when the held read must wait, nor
moved a write ahead of the reads it passed. All three failed there.
test_held_read_same_id_passed failed as Large seed 6 once did, with R beats
of the held read ``before its home sent the line``.
test_held_read_behind_write_passed failed with a ReadOnce of the held read
while the write of its stream was not requested, and
test_write_passes_held_read with a MakeUnique for the held read's piece.

Wrapping write test
~~~~~~~~~~~~~~~~~~~

``test_wrap_start_line_last`` in ``dv/tests/rim_tb_tests_wrap.svh`` shows the
list order of a WRAP burst that starts inside a line. Sixteen 32-byte beats
cover an aligned block of eight lines, starting in the upper half of the
block's second line. The home holds back the grant of that start line for 400
cycles and snoops the next line 5 cycles after its CompAck. The snooped line
must be supplied with SnpRespData, every other line of the burst must be
visible at its home before the start line, and B must be OKAY. The test runs
in both builds.

Wrapping read and closed-link tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The directed tests in ``dv/tests/rim_tb_tests_link_deadlock.svh`` show that
a WRAP read back to its start line and a write of another stream both
complete, and that the bridge gives no credit once ``rim_mesh_link_req`` has
fallen. The mesh model checks in every test that a cycle with
``rim_mesh_link_req`` low carries no pulse on ``rim_mesh_rsp_credit``,
``rim_mesh_snp_credit`` or ``rim_mesh_dat_credit`` and no flit valid from the
bridge. It also counts the credits that the bridge gives in each activation,
and once the link has been up for 24 cycles each channel must have given all
of its initial credits.

.. list-table::
   :header-rows: 1
   :widths: 32 12 56

   * - Test
     - Builds
     - What it shows
   * - ``test_wrap_revisit_write_deadlock``
     - Large, Small
     - Reads of stream 3 to lines whose ReadOnce the home answers after 400
       cycles hold every read-class tracker but one. An ordered write of
       stream 1 (AWID 0x14) covers L0, at a 128-byte boundary, and L1 with
       full-bus beats and holds its W beats back. A WRAP read of stream 2
       (ARID 0x15, 32-byte beats, ARLEN 3) from L0 + 32 is accepted one cycle
       after the AW, and the W beats follow 6, 7, 8 or 9 cycles after the AW,
       one trial each on fresh lines. In every trial the write must get B
       OKAY and the read four OKAY beats with data that the reference model
       allows, within 2,000 cycles of the AR, with no drain and
       ``RegIrqStatus`` zero. A trial that hangs is reported with what it
       waits for and ended with a hardware reset.
   * - ``test_credit_after_link_req_falls``
     - Large, Small
     - ``hold_down`` takes the link down, and ``RegControl`` is then written
       with 3 and 2, so the link comes up and drains while the bridge is
       still giving its initial credits. No credit pulse or flit valid may
       come while ``rim_mesh_link_req`` is low. Once the link is up again
       the mesh must hold exactly 8 RSP, 4 SNP and 8 DAT credits,
       ``RegLinkStatus`` must show ``LINK_UP``, and random writes and reads
       afterwards must complete with OKAY.

Drain end tests
~~~~~~~~~~~~~~~

The directed test in ``dv/tests/rim_tb_tests_link_drain.svh`` puts RetryAcks
in the last cycles of a link drain, where a refusal still on its way through
the bridge meets the link reset. The homes hold the answers of the round's
requests, so that they are the last thing the drain waits for. A drain that
these answers end falls a few cycles after the last of them, so only the
drain timeout of 256 cycles can bring a RetryAck closer to the fall of
``rim_mesh_link_req``. While the held requests wait, the time of that fall
is fixed by the drain's start. The first drain started by software and the
first started by a parity error measure it, and the aimed drains that follow
send their RetryAcks at it. The mesh model drops the acknowledge 1 to 4
cycles after the fall, drawn for each round, which moves the link reset
against the refusals. The test measures where each RetryAck arrived. An
aimed round in which none arrived in the last 4 cycles before the fall fails
the test, as does a run in which none arrived in the last cycle or none in
slot 1 of those cycles, and a round in which the RetryAcks did not end the
drain.

.. list-table::
   :header-rows: 1
   :widths: 32 12 56

   * - Test
     - Builds
     - What it shows
   * - ``test_retry_ack_at_drain_end``
     - Large, Small
     - Eight rounds, each on fresh lines of eight homes. A slow full-line
       write heads stream 3 while the next write of the stream loses its
       line to CPU loads four times and escalates. The homes then hold its
       WritePtl, the MakeUniques of two writes of stream 1, the ReadUnique
       of a partial write of stream 2 and the ReadOnces of three reads of
       stream 4. The drain is started by ``drain_request`` or by a
       CreditGrant with bad parity. After the two measuring rounds come four
       aimed rounds, two started each way, in which two RetryAcks share one flit at a focus of 0
       to 3 cycles before the fall, which the seed and the round choose, one
       arrives at each other cycle of those four, one arrives 4 to 7 cycles
       earlier or in the cycle after the fall, and the last request is left
       to the timeout. In the last two rounds, one per way of starting the
       drain, every held request is refused within 16 cycles, 64 cycles
       after the start, and the link request must fall within 16 cycles of
       the last RetryAck. In half of the rounds the CreditGrants come in the
       flits of the single RetryAcks, otherwise after the fall. Every held
       burst must answer SLVERR and leave its line untouched, and the bridge
       must send nothing in the 64 cycles after the link is up again. New
       writes and reads of streams 5 and 6 to the same homes, the first
       request to each home refused, must then answer OKAY. After the link
       reset no request may name a line of the drained round, none may
       repeat the line, opcode and ``txn_id`` of a held request, and none may
       be sent with ``credited`` set before its home has sent a CreditGrant
       since the link came up. The registers are read and the fences
       cleared after each round.

Meeting tests
~~~~~~~~~~~~~

The directed tests in ``dv/tests/rim_tb_tests_meetings.svh`` make a
response, a snoop, a reset or a split burst meet another event at one
tracker or line, with the timing held by the home and mesh knobs of the
error and protocol tests and checked in the log of the coherent port. Each
test fails when the port log does not show that the meeting happened, so a
change of timing in the bridge cannot turn it into a test of something
else.

.. list-table::
   :header-rows: 1
   :widths: 32 12 56

   * - Test
     - Builds
     - What it shows
   * - ``test_current_and_late_comp_ack``
     - Large, Small
     - ``RegTimeoutBase`` is 100, and the home holds the grant of an ordered
       write until the write has failed with ``ERR_WRITE_TIMEOUT``, so its
       tag generation stays outstanding. Relaxed writes of another stream
       follow, 32 at a time, until one takes the same tracker with a later
       generation. The home holds that write's grant too and lets both go in
       one cycle, so both Comps reach the bridge in one RSP flit. The
       tracker must send the CompAck of its current grant and that of the
       late grant exactly once each, within 16 cycles. The first trial puts
       the late Comp in slot 0 and the second in slot 1. The late grants are
       counted in ``RegLateResponses`` and leave no byte at their homes.
   * - ``test_drain_snoops``
     - Large, Small
     - Twelve software drains, each with an ordered write whose grant is
       held, an ordered write behind it that owns its line uncommitted, and
       a relaxed write that has committed and waits for a held
       CompDBIDResp. A CPU load snoops the owned line so that the snoop
       arrives before the drain request's access phase and is answered after
       it, with SnpResp and no later Evict. Once ``RegLinkStatus`` shows
       ``LINK_DRAIN``, the line that waits for its grant and a line that
       nothing holds are snooped, and in the even trials a CPU load snoops
       the committed line, which must be supplied with SnpRespData. The
       even trials end with a snoop of a line that nothing holds, timed from
       2 cycles before to 3 cycles after the Comp of the last Evict. The odd
       trials let the CompDBIDResp go last, and a CPU load snoops the
       committed line from 2 cycles before that response to 3 after it. That
       snoop may take the line, with cancelled WriteBack data after it, or
       get SnpResp beside valid WriteBack data, and once a trial has seen the
       second outcome no later trial may see the first. Every snoop must be
       answered before ``rim_mesh_link_req`` falls, half of the last snoops
       must arrive within 16 cycles of that fall, and the two held writes
       fail and fence their stream.
   * - ``test_drain_snoops_timeout``
     - Large, Small
     - Two software drains with no tracker busy, with ``drain_timeout`` at 1
       and then 2 (256 and 512 cycles). The home snoops lines that nothing
       holds, one every 4 cycles, from four snoops before the drain request
       until ``rim_mesh_link_req`` falls. The drain waits for every snoop
       that has arrived, so only its timeout can end it, and the request
       must fall between the timeout and 32 cycles after it, counted from
       the drain request. Every snoop must get SnpResp before the fall,
       except those that arrived less than 16 cycles before it, which the
       timeout may cut.
   * - ``test_reset_snoops_outstanding``
     - Large, Small
     - The homes hold an ordered write's grant, a partial write's CompData,
       a committed write's CompDBIDResp and a read's data, and an ordered
       write owns its line uncommitted. Two CPU loads and two snoops of
       lines the bridge does not hold are sent, and ``rst_n`` is asserted in
       the cycle after the last of them reaches the bridge. The test fails
       unless at least one snoop and five tags at the homes are still open
       then. Nothing accepted before the reset may be answered after it.
       After the reset the same lines are written again, a snoop after a
       CompAck takes an uncommitted line, a committed line whose
       CompDBIDResp is held is supplied with SnpRespData, and two lines
       that the bridge does not hold get SnpResp. A partial write, an
       AtomicLoad and reads of every line follow, then CPU loads of every
       line. Every transaction must answer OKAY with the data of the
       reference model.
   * - ``test_held_read_split_write``
     - Large, Small
     - In six trials a partial write of one stream sends its W beat 300
       cycles after its AW, an AR of that stream to the same line is held
       aside behind it, and a partial write of another stream to other
       bytes of the line is accepted after the AR. Its W beat is shown from
       1 to 6 cycles after the held beat is due, so the read and that write
       reach the line in either order, and both orders must be seen. The
       read must return its own stream's bytes, and the other stream's
       bytes exactly when that write requested the line first. In a seventh
       trial the other stream's write is accepted first and its grant held,
       so the read must return both writes' bytes.

Meeting results
^^^^^^^^^^^^^^^

These runs used the RTL of cb01c0e through ``dv/run_top.sh``, at the seeds
of ``dv/cases/top_tests.txt``. Every test passed in both builds, and the
figures were the same in both unless the table gives two, Small first.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - What the port log showed
   * - ``test_current_and_late_comp_ack``
     - The timed-out tracker came back after 14 and 32 filler writes in the
       Small build and after 10 and 32 in the Large build. In both trials
       both Comps arrived in one flit, the CompAck of the current grant
       left 5 cycles after it and that of the late grant 6 cycles after it,
       and neither was sent again.
   * - ``test_drain_snoops``
     - All 12 snoops of the owned line arrived a cycle before the drain
       request's access phase and were answered 7 cycles after their
       arrival, with no Evict after them. 30 snoops were answered during
       the drains. The last snoops arrived 8 to 12 cycles before the link
       request fell. The committed line was supplied to the snoop that
       arrived 2 cycles before its CompDBIDResp, and every later snoop got
       SnpResp beside valid WriteBack data.
   * - ``test_drain_snoops_timeout``
     - The link request fell 259 and 515 cycles after the drain request,
       for timeouts of 256 and 512 cycles. 69 and 133 snoops arrived, and
       the two that arrived 5 cycles and 1 cycle before each fall were cut,
       while every earlier one was answered.
   * - ``test_reset_snoops_outstanding``
     - All four snoops had arrived and none was answered when ``rst_n``
       was asserted, with five tags open at the homes and four AXI
       transactions outstanding. After the reset four snoops were answered,
       the longest after 9 and 8 cycles.
   * - ``test_held_read_split_write``
     - With the other stream's W beat 1 or 2 cycles after the held beat,
       the other write requested the line before the held read, and with 3
       to 6 cycles the read came first. In the seventh trial the read
       returned the bytes of both writes.

Shared-line tests
~~~~~~~~~~~~~~~~~

The tests in ``dv/tests/rim_tb_tests_shared.svh`` make pieces of different
streams meet on one line. In the other random tests every stream reads and
writes its own pages, so only the writes that race an atomic share a line.

test_random_shared_lines sends the bursts of six streams to 16 consecutive
lines of one page. A write covers one to four lines with full or narrow
beats, starts inside its first line one time in five and carries partial
strobes on a quarter of its beats. Half of the writes are ordered, a fifth
relaxed, a fifth ID-ordered and a tenth carry both bits. Reads cover one to
four lines, and atomics of every kind, size and ordering class go to any of
the lines. Every fourth line is a CPU line, whose top eight bytes only the
CPU agents store to, so the DMA writes and atomics leave them alone. The CPU
agents load the lines of recent ordered writes for the producer-consumer
check and snoop 10% of held lines, and 8% of requests are refused with a
CreditGrant later. Some writes send their W beats late, which holds every
later W beat as well. After half of those the test also sends a read of the
write's stream to the same lines, which is held aside behind it, a read of
another stream, which may pass it, and a write of another stream, which may
pass the held read. The test injects no errors, flips and resets. Its knobs
are plusargs, which you pass in ``RIM_TOP_PLUSARGS``.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Plusarg
     - Default
     - Feature
   * - ``SHARED_TXNS``
     - 400
     - bursts generated, atomics and the meetings after late writes included
   * - ``PCT_READ``, ``PCT_ATOMIC``
     - 40, 10
     - share of reads and of atomics
   * - ``PCT_NARROW``, ``PCT_PARTIAL``
     - 20, 25
     - bursts with narrow beats, and beats with partial strobes
   * - ``PCT_LATE_W``, ``PCT_MEETING``
     - 15, 50
     - writes whose W beats come 30 to 200 cycles after their AW, and the
       share of those followed by the three meeting bursts
   * - ``PCT_RETRY``
     - 8
     - requests refused with RetryAck
   * - ``CPU_SNOOP_PCT``, ``CPU_LOAD_PCT``, ``CPU_STORE_PCT``
     - 10, 2, 1
     - snooped share of held lines, and CPU loads and stores per CPU and
       cycle

The reference model checks every answer as given under `Top-level
testbench`_: the request order of each line against the collision chain
rules, each ReadOnce against the versions between the read's floor and
ceiling, each R beat and atomic R beat exactly, each grant, WriteBack,
SnpRespData and WritePtl against the line that its home granted, the
per-stream visibility order at every commit, ReadOnce, WritePtl and B, the
producer-consumer rule at every CPU load, one owner per line, one answer per
transaction, the snoop bound and the homes' lines at the end. A CPU load that
returns a version counts as having seen every ordered write of every older
version of that line, of any stream. The test fails when fewer than 40
ReadOnces or 40 R beats were compared, when fewer ReadOnces were compared
than read pieces were sent, when fewer than 8 reads returned a line last
written by another stream, or when fewer than 10 CPU loads were checked for
the producer-consumer rule. Its summary counts the reads that passed an
earlier write of another stream, the writes that passed an earlier read, the
reads that passed an earlier read and the lines moved between reads.

The model accepts either order for a read and a write of different streams
on one line, following the collision chains of the trackers chapter. The
meeting table of the interface chapter leaves that order free unless the read
is accepted after the write's B. Two directed tests send such pairs, each
followed by a read accepted after the write's B.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - What it sends and expects
   * - ``test_late_write_other_stream_read``
     - An ordered full-line write of stream 2 whose W beat comes 300 cycles
       after its AW, then a read of stream 5 to the same line, which may
       return the line from before the write or the write's bytes. A second
       read of stream 5, accepted after the write's B, must return the
       write's bytes.
   * - ``test_waiting_read_other_stream_write``
     - Reads of stream 1 to slow lines that ask for 16 more pieces than the
       build has read trackers, a read of stream 2 to line L and then a
       full-line write of stream 3 to L. The read may return the line from
       before the write or the write's bytes. A second read of stream 2,
       accepted after the write's B, must return the write's bytes.

Each test compares the whole line that the home served to each read with
the line from before the write and with the write's bytes, and logs the
cycles of the requests and which line the first read returned.

test_random_shared_lines does not check these cases.

* Fences, failed pieces, link drains and hardware resets on shared lines.
  test_random_stress injects them, but reads only lines that no other stream
  writes.
* Poisoned W data, line buffer flips, WRAP and FIXED bursts.
* Orders that the model leaves free but the bridge does not, as given under
  testbench weaknesses in :doc:`known_issues`.

Shared-line results
^^^^^^^^^^^^^^^^^^^

These runs used the RTL of cb01c0e and the testbench of this change, through
``dv/run_top.sh`` with ``RIM_COVERAGE=0``, except the whole Small list, which
ran through ``make test-top-small`` with coverage. Large runs were made one
at a time.

.. list-table::
   :header-rows: 1
   :widths: 40 12 18 30

   * - Run
     - Build
     - Seeds
     - Result
   * - test_random_shared_lines
     - Small
     - 1 to 20, 161 to 163
     - all pass, 2 to 4 s each
   * - test_random_shared_lines
     - Large
     - 1 to 5, 161, 162
     - all pass, 14 to 22 s each
   * - test_random_shared_lines with ``+SHARED_TXNS=800 +PCT_LATE_W=30``
     - Small
     - 201 to 280
     - all pass
   * - test_random_shared_lines with ``+SHARED_TXNS=600 +PCT_READ=55
       +PCT_RETRY=20 +PCT_ATOMIC=15``
     - Small
     - 301 to 360
     - all pass
   * - test_random_shared_lines with ``+SHARED_TXNS=600 +PCT_LATE_W=50
       +PCT_MEETING=100 +CPU_SNOOP_PCT=30``
     - Small
     - 401 to 460
     - all pass, with 84 to 222 ReadOnces that passed an earlier write of
       another stream and 0 to 7 write requests that passed an earlier read
       per seed
   * - test_late_write_other_stream_read
     - Small, Large
     - 164
     - pass on the RTL of c411285. The first read returns the line from
       before the write.
   * - test_waiting_read_other_stream_write
     - Small, Large
     - 165
     - pass on the RTL of c411285. The first read returns the write's bytes.
   * - the four read order tests, test_same_line_strobes,
       test_reset_midtraffic, test_random_writes, test_throughput_snooped,
       test_read_after_write_burst, test_random_mixed, test_escalation,
       test_atomics, test_reset_atomics, test_read_flood_write_progress and
       test_random_stress_short
     - Large
     - those of the Large list
     - all pass
   * - the whole Small list
     - Small
     - as listed
     - 125 of 127 pass, and the two tests above fail as known

The summaries of the default runs give these figures per seed.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Figure
     - Small, seeds 1 to 20
     - Large, seeds 1 to 5
   * - cycles
     - 19,550 to 27,176
     - 21,681 to 28,049
   * - read pieces, each compared at its ReadOnce
     - 354 to 457
     - 397 to 436
   * - ReadOnces whose bounds allowed more than one version
     - 307 to 400
     - 340 to 380
   * - reads that returned a line last written by another stream
     - 262 to 341
     - 315 to 357
   * - reads that returned a version older than the line at their AR
     - 64 to 133
     - 17 to 26
   * - reads that returned a version newer than the line at their AR
     - 0 to 4
     - 0 to 3
   * - R beats compared
     - 1,052 to 1,838
     - 762 to 1,092
   * - ReadOnces that passed an earlier write of another stream
     - 59 to 131
     - 14 to 19
   * - write requests that passed an earlier read
     - 0 to 3
     - 0 to 3
   * - ReadOnces that passed an earlier read
     - 4 to 18
     - 1 to 10
   * - lines moved between reads at an R beat
     - 3 to 17
     - 4 to 13
   * - CPU loads checked for the producer-consumer rule
     - 2,987 to 4,563
     - 2,751 to 3,762
   * - snoops
     - 542 to 772
     - 519 to 740
   * - WritePtl after four losses
     - 32 to 70
     - 29 to 66
   * - RetryAck
     - 82 to 128
     - 83 to 111

The first 60 seeds of the longer run, 201 to 260, found two testbench faults,
both in the reference model and both now fixed. Twelve seeds failed. A write
that changed no compared byte left two versions alike, the model took the
newer one for a read and raised the floor of a later read of its ARID above
its ceiling. On seed 222 the model gave a ReadOnce to a read of stream 5
whose earlier atomic was granted but not committed, and inferred the
atomic's commit from it. The R beats showed that a read of stream 4 had sent
the ReadOnce, and the atomic then lost its line to a snoop, which the model
reported as a commit undone. The model now keeps the oldest matching version
and gives a ReadOnce first to a read whose earlier writes are all visible.
All 80 seeds pass with both fixes.

To show that the bridge takes the orders that the model leaves free, the
test ran on Small seeds 1 to 10 on a copy whose model kept arrival order for
every pair of pieces on a line. All ten failed within their first 160
cycles. Nine failed on a ReadOnce that reached a line whose oldest piece was
an unrequested write of another stream. The tenth failed because the strict
model gave such a ReadOnce to a read that was still held behind a write of
its own stream.

Reduced build
-------------

The reduced build is checked outside CI by ``make test-reduced``, apart from
its lint and elaboration, which run in ``make lint`` and ``make elab`` with
the other two builds and add about 30 s and 50 s to them. The target runs
the parts below. Before the ordering unit test joined it, it took 41
minutes on the shared machine, most of it in the Verilator build of the
top-level testbench. The ordering unit test of the reduced build takes
about 30 s.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Part
     - Contents
   * - ``make test-top-reduced``
     - every test of ``dv/cases/top_tests.txt`` whose build column names
       ``reduced``, at its Small seed
   * - ``test-common-ram``
     - the RAM wrapper test, whose 32-row arrays of 672, 46 and 45 bits go
       through the ``fakeregfile_32x46`` models
   * - ``test-lbuf-reduced-0``, ``test-lbuf-reduced-1``
     - the line buffer testbench with the reduced package, without and with
       the macro models, so that its ECC injections flip bits in the 46-bit
       macro columns
   * - ``test-order-reduced``
     - the ordering unit tests at the reduced sizes, without
       test_order_throughput, because the reduced build has no throughput
       target, and test_order_catch_up, whose stream 11 and backlog of 57
       lines need the Small build

The top-level testbench takes its tracker, stream and record counts from the
package, so most tests run unchanged. 21 tests of the Small list drive
streams 8 to 15, which the reduced build refuses with SLVERR as it must, and
they are therefore left out of its list, as the Large-only tests are left out
of the Small list. test_read_latency reads on the upper half of the streams
when a build has fewer than 16, so it runs in the reduced build too.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Run
     - Result
     - Command
   * - top-level tests of the reduced list
     - 61 of 61 pass
     - ``make test-top-reduced``
   * - RAM wrapper, eight arrays
     - passes
     - ``make test-common-ram``
   * - line buffer, reduced package, without and with the macro models
     - both pass
     - ``make test-lbuf-reduced-0 test-lbuf-reduced-1``
   * - one stream of 4 KB ordered full-line writes (test_throughput_ordered)
     - 0.214 lines per cycle, no target
     - ``make test-top-reduced``

Random initial values
---------------------

Every Verilator build of ``make test``, top-level and unit, is made with
``--x-assign unique --x-initial unique``, and every test runs with
``+verilator+rand+reset+2`` and ``+verilator+seed+<seed>``, where the seed is
the test's own seed from its list. Each variable of a module, flop or not,
therefore starts from a value drawn from that seed and the variable's name,
and so does each explicit X. The same seed gives the same values, so a
failing run repeats. Verilator takes a seed of 0 from the system, so the
runners fail a test whose seed is not a positive integer.

Verilator 5.052 does not extend these options to the automatic variables of
functions and tasks. The model it generates sets every such variable to zero
at each call, as a small test of a function with an unset struct field shows,
and as the generated code of ``entry_view()`` in the Small testbench does. A
bit that no path of a function writes therefore reads 0 in every run, while
the synthesis front end leaves it undefined and the optimizer may give it
either value.

``make elab`` covers this case. After the design is flattened, it fails when
an undefined bit reaches the input of a cell or a top-level output, and names
the cell's source line. Two kinds of input are left out. The data inputs of a
multiplexer may be undefined, because a case with no match and a variable
that only some paths write come out of the front end that way. The clock
input of a RAM read port is undefined for an asynchronous read. A bit that is
written on some paths and read on the others is therefore not caught.

The check was shown on a deliberate test bug, applied to a copy of the tree
and never committed: ``rtl/trk/rim_trk_fsm_pkg.sv`` as it was before the fix
that :doc:`known_issues` describes under "Failures on the synthesized
netlist", in which ``entry_view()`` leaves ``ack_current`` and
``wb_current`` unset.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Run on the copy
     - Result
   * - Small top-level build with the options above, without coverage.
       test_write_grant_after_timeout, test_write_timeout_ordered,
       test_write_timeout_relaxed and test_write_timeout_id_ordered, each at
       its list seed and at seeds 1 to 3
     - 16 of 16 pass, so the options do not catch the fault
   * - ``make elab-small``
     - fails with two places, the ``ev.ack_load && !v.ack_current`` and
       ``ev.wb_load && !v.wb_current`` arguments of ``mark_next()`` in
       the tracker next-state function, then in ``rtl/trk/rim_trk_array.sv``
   * - ``make elab-reduced``
     - fails with the same two places
   * - ``make elab-large``
     - fails with the same two places

On the main tree the check passes on the three builds. It first failed on the
Small build at the uncorrectable-error turn of rim_lbuf, a flop that was
loaded only when the build has more than one bank, which the Small and
reduced builds do not have. The front end gives a flop that is never loaded
the value x instead of its reset value. The flop now loads in every build, and
a one-bank build loads 0.

With the options and the fixes below, the Small top-level list passes 87 of
87 tests and every unit test passes. The Large top-level list was not run with
this change, because its runner already used the options. The options also
brought out testbench faults, all now fixed:

* The FIFO, reset synchronizer and line buffer tests drove their reset low at
  time 0. That is no edge when the reset net starts at 0, so the flops kept
  their random values until the first clock edge and failed the checks made
  during reset. The tests now raise the reset and drop it one time unit later.
* The RAM test compared the whole 46-bit macro word of its 45-bit array. The
  wrapper masks the pad column, which therefore keeps its power-up value, so
  the test now compares the written columns only.
* The tracker and snoop testbench chooses the link messages of the next cycle
  at a rising clock edge out of reset, but its link driver sends them at the
  falling edge before, which sent random responses in the first cycle. The
  messages are now cleared with the other inputs.
* The read return testbench left its cut input undriven until the first cut,
  so a random cut reached rim_rd's checker in the first cycle out of reset.
  The input is now cleared with the others.
* The top-level testbench drops ``rst_n`` one time unit after time 0, but the
  output of the reset synchronizer inside ``rim_top`` could start at a random
  0, and then the drop was no edge on it. The flops behind it kept their
  random values until the first clock edge, and in Large test_random_stress
  seed 288 the rim_axi_in checker saw a ready high in reset there. The
  testbench now forces the synchronized reset high for the first half time
  unit, so that it falls at time 0.5 or with ``rst_n``. The netlist builds
  leave this out, because their net names differ.

Coverage
--------

Every testbench that ``make test`` builds is compiled with Verilator's
``--coverage-line`` and ``--coverage-user``, and every test run writes its
own data file under ``build/coverage/data/<target>``, with a list of the
files that its target expects. ``make coverage`` then reads those files, so
the tests run once and the same models serve both targets. It merges the
data of both builds with ``verilator_coverage``, prints the figures per unit
and in total, lists every cover point as hit or missed, and leaves these
files in ``build/coverage``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``merged.dat``
     - the merged coverage data, which ``verilator_coverage --annotate`` can
       lay over the sources
   * - ``merged.info``
     - the same data in lcov form (``verilator_coverage --write-info``)
   * - ``report.txt``
     - the printed figures and the cover points
   * - ``missed.txt``
     - every line and branch of the design that no test reached

``make coverage`` fails when ``verilator_coverage`` is missing, when a target
has left no data or a listed data file is missing or empty, when the data
holds no line, branch or cover point of the design, when a cover property in
``dv/cover`` is absent from the data, or on a miss that
``dv/cover/known_misses.txt`` does not name. Run ``make test`` (or the test
targets whose data you want) before it. A target that runs only some of its
tests leaves only their data.

Lines and branches
~~~~~~~~~~~~~~~~~~

Verilator 5.052 places a counter on every statement block of the design
(the body of an ``always`` or ``initial`` block, each arm of an ``if`` and
each ``case`` item) and on both arms of every condition operator ``?:``, in
procedural code and in continuous assignments alike. Each counter records the
source lines that it covers. The report counts the following.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Figure
     - Meaning
   * - Line
     - A source line of the design that at least one counter covers. It is
       hit when any counter that covers it is nonzero in any instance in
       either build. Declarations, port lists and continuous assignments
       without ``?:`` carry no counter and are not counted. The block of an
       ``always_comb`` is evaluated at least once, so its lines outside any
       branch are always hit.
   * - Branch
     - One arm of a decision: the ``if`` and the ``else`` arm of every
       ``if`` (an absent ``else`` is an arm too, and the first arm of an
       ``if`` with an ``else if`` chain is named ``elsif``), every ``case``
       item, ``default`` included, and the two arms of every ``?:``. It is
       keyed by file, line, column and arm, and hit when its counter is
       nonzero in any instance in either build.

The target is 90% of the lines and 90% of the branches of the design in
total. The per-unit figures are reported without a target. The bound
checkers (``*_checker.sv``) and the simulation models of the register-file
macros (``rtl/common/models``) are not design and are left out, both by
``dv/cover/rim_cover.vlt`` at build time and by the report.
Every other exclusion is a line of ``dv/cover/exclusions.txt`` with its
reason, and that file excludes nothing today.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are ``cover property`` statements in
modules under ``dv/cover`` that are bound to units of the design, so the
checker files and the design are untouched. Verilator records each as a user
point, and the report reads the counts from the data, because
``get_coverage()`` returns 0 in Verilator. Each point has a label of its own,
since Verilator merges the points of a generate loop into one. The top-level
builds bind every cover module. The unit builds of rim_trk with rim_snp,
rim_req, rim_link and rim_ras bind the module of their unit, so a point is
hit when a unit test or a top-level test reaches it.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Module
     - Bound to
     - Points
   * - ``rim_trk_cover``
     - rim_trk_array
     - every tracker state (``state_*``), every move of the state machine
       (``move_*``), a snoop meeting each state that holds a line address
       (``snoop_in_*``), and escalation of a write and of an atomic
   * - ``rim_top_cover``
     - rim_top
     - each ordering class failing by NDERR, by timeout, at a fence and in a
       drain (``fail_*``), each atomic operation at each size
       (``atomic_*``), each snoop answer, and each error code reaching
       rim_ras (``logged_*``)
   * - ``rim_req_cover``
     - rim_req
     - a CreditGrant arriving after its RetryAck (late) and before any
       refused tracker waits at its home (early), and a kept grant spent
   * - ``rim_link_cover``
     - rim_link_rx
     - parity errors on RSP, SNP and DAT, and every incoming-message check
   * - ``rim_ras_cover``
     - rim_ras
     - a read of every register and a write of every writable field

A relaxed write is never failed by a fence, and the home never refuses an
Evict, so those cases have no point. A missed point fails ``make coverage``
unless ``dv/cover/known_misses.txt`` names it with its count and reason.

Results
~~~~~~~

The figures below come from ``make coverage`` in the ``.ci/run`` of e3919f5,
over 442 data files from 34 runs.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Unit
     - Lines hit
     - Lines (%)
     - Branches hit
     - Branches (%)
   * - atom
     - 163 of 163
     - 100.0
     - 74 of 74
     - 100.0
   * - axi_in
     - 397 of 397
     - 100.0
     - 159 of 159
     - 100.0
   * - common
     - 90 of 90
     - 100.0
     - 30 of 30
     - 100.0
   * - lbuf
     - 305 of 305
     - 100.0
     - 111 of 111
     - 100.0
   * - link
     - 308 of 310
     - 99.4
     - 141 of 143
     - 98.6
   * - order
     - 644 of 644
     - 100.0
     - 150 of 150
     - 100.0
   * - ras
     - 172 of 172
     - 100.0
     - 90 of 90
     - 100.0
   * - rd
     - 378 of 378
     - 100.0
     - 167 of 167
     - 100.0
   * - req
     - 356 of 356
     - 100.0
     - 117 of 118
     - 99.2
   * - snp
     - 153 of 153
     - 100.0
     - 80 of 80
     - 100.0
   * - trk
     - 717 of 719
     - 99.7
     - 225 of 227
     - 99.1
   * - total
     - 3,683 of 3,687
     - 99.9
     - 1,344 of 1,349
     - 99.6

The four missed lines are two in rim_link_rx, where no home sends enough
RetryAcks to fill rim_link's refusal count of a home, and two in
rim_trk_group, where no read was refused by a RetryAck during a link drain in
this run. The five missed branches are the two ``if`` branches of those
lines and single arms of ``?:`` in rim_link_tx, rim_req and rim_trk_select.
``build/coverage/missed.txt`` names each of them.

The line figure is high partly because Verilator counts whole blocks, so a
line is hit as soon as its block runs, whatever values it sees. The branch
figure is the better guide. The lcov data counts every instance apart and
gives 98.5% of 12,473 branch points, and the report prints that figure too.

All 168 cover points were hit in the last full run of ``make ci``. The four
snoops that meet a tracker in ``TRK_FILL``, ``TRK_READ_DATA``,
``TRK_WRITE_PTL`` or ``TRK_RETRY_WAIT``, which a home that keeps the protocol
never sends, are hit by test_stray_snoops in ``make test-trk_snp``, whose
counts the table gives.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Cover point
     - Large build
     - Small build
   * - ``snoop_in_fill``
     - 39
     - 27
   * - ``snoop_in_read_data``
     - 39
     - 27
   * - ``snoop_in_write_ptl``
     - 38
     - 26
   * - ``snoop_in_retry_wait``
     - 38
     - 26

ECC tests
~~~~~~~~~

No port can cause a line buffer bit error, so the ECC tests flip stored bits
through the simulation-only hook of ``dv/tb/rim_tb_lbuf_flip.svh``, which
writes the RAM wrapper's array by hierarchical reference. The hook also copies
one watched row out of the array every cycle, and a test flips the row as soon
as the watched row holds the data that the read under test will use, so no
test waits a fixed number of cycles. Each test then lets exactly one read of
that row find the error. A corrected word must reach the mesh or R with its
original data. An uncorrectable word must leave poisoned, and its data is not
compared. The register reference (``rim_tb_ras_ref``) then gives
``RegIrqStatus``, the first-error log with the row's tracker and a zero
stream and address, ``RegErrorOverflow`` and both ECC counters, which the test
reads over APB. A row read that finds an error counts once for each kind it
finds, whatever the number of words in error, and only an uncorrectable one
is logged.

The first eight tests flip one data bit, or two, of word 3.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Read that finds the error
     - Set-up
   * - SnpRespData
     - The bridge gets one REQ credit, so a committed full-line write cannot
       send its WriteBackFull. A CPU load then snoops the line, and the write
       must answer with SnpRespData and never write back.
   * - WriteBack data
     - A full-line write waits 200 cycles for its grant. The bits are flipped
       once its W piece is in the row, and the WriteBack data after the commit
       is the first read of the row.
   * - atomic ALU
     - An eight-byte AtomicLoad ADD on word 3 waits behind a slow head of its
       stream. The bits are flipped once its fill is in the row, and the ALU
       read is the first read of the row. The original value on R and the
       result word must carry the poison of an uncorrectable error.
   * - R data
     - Two reads of one ARID, the first held 400 cycles at its home. The
       bits are flipped once the second read's data is in its row, and R
       reads the row once the first read has returned.

Each of these runs as ``test_ecc_<read>_corrected`` and
``test_ecc_<read>_uncorrectable``, with ``<read>`` one of ``snoop``,
``writeback``, ``atomic`` and ``read``, in both builds.

The tests in ``dv/tests/rim_tb_tests_ecc_rows.svh`` reach the other reads and
fields of a row. Every one runs in both builds, and each reads the line back
over AXI to check its poison at the home.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Flip and what must follow
   * - ``test_ecc_fill_corrected``
     - One bit of a byte under the mask of a partial write, before its fill.
       The fill must merge the corrected byte, and ``RegEccCorrected`` reads
       one.
   * - ``test_ecc_mask_corrected``
     - One bit of the byte mask word, before the fill, on a byte the piece
       writes. The fill must keep the piece's byte.
   * - ``test_ecc_mask_uncorrectable``
     - Two bits of the byte mask word, before the fill. Every W-poison and
       line poison bit is set, so the line reaches its home with every word
       poisoned, and the error is logged.
   * - ``test_ecc_poison_corrected``
     - One line poison bit of a full-line write with W poison in word 5. The
       WriteBack data carries the W poison alone.
   * - ``test_ecc_poison_uncorrectable``
     - A line poison bit and a check bit of the poison word. The WriteBack
       data carries poison in every word, and its data is compared.
   * - ``test_ecc_two_words_corrected``
     - One bit in each of words 1 and 5, found by the WriteBack data read.
       ``RegEccCorrected`` reads one.
   * - ``test_ecc_two_words_uncorrectable``
     - Two bits in each of words 1 and 5 and one bit in word 6, found by the
       WriteBack data read. Words 1 and 5 are poisoned, both counters read
       one, and ``RegErrorOverflow`` reads zero.
   * - ``test_ecc_write_ptl_uncorrectable``
     - Two bits of word 1 of a partial write after its fourth loss, before
       its WritePtl. The byte mask sends part of word 1, so the WritePtl data
       carries its poison.
   * - ``test_ecc_write_ptl_unsent_word``
     - As above in word 5, which the byte mask does not send. The error is
       logged, and the WritePtl data carries the W poison alone.

The tests in ``dv/tests/rim_tb_tests_ecc_fields.svh`` flip the byte mask word
under WritePtl data and the poison word under a fill. The partial write
covers words 0 and 1 and half of word 2, with W poison in word 1. Every one
runs in both builds and reads the line back.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Flip and what must follow
   * - ``test_ecc_write_ptl_mask_corrected``
     - One bit of the byte mask word after the fourth loss, before the
       WritePtl. The WritePtl data must carry the piece's byte mask and W
       poison, and ``RegEccCorrected`` reads one.
   * - ``test_ecc_write_ptl_mask_uncorrectable``
     - Two bits of the byte mask word at the same point. The WritePtl data
       must carry a full byte mask and poison in every word, and the error is
       logged.
   * - ``test_ecc_fill_poison_corrected``
     - The W-poison bit of word 1, before the fill. The fill must restore it,
       so word 1 alone is poisoned at the home.
   * - ``test_ecc_fill_poison_uncorrectable``
     - The W-poison bit of word 1 and the line poison bit of word 6, before
       the fill. The WriteBack data carries poison in every word, and its data
       is compared.

test_ecc_two_banks_corrected and test_ecc_two_banks_uncorrectable
(``dv/tests/rim_tb_tests_ecc_banks.svh``) run in the Large build only. Three
full-line writes and then twelve partial writes, all relaxed, take
consecutive trackers. The home grants the partial writes together, so their
fills read the two banks in turn, one row per cycle. Every row gets one
flipped word before its grant. The full-line writes are granted early
enough that their WriteBack data reads come while the fills are reading.
Each such read either meets the other bank's fill or delays a fill of its
own bank into the cycle of the next one. The testbench copies each bank's ECC result out of rim_lbuf every
cycle, and the test fails unless both banks found an error in at least one
cycle and fifteen reads found errors in all. Both counters must count fifteen
reads. The uncorrectable test also expects the log to hold one of the
fifteen trackers with a zero stream and address, ``RegErrorOverflow`` set,
and the flipped word poisoned at the home and in a read back of every line.

test_ecc_stuck_uncorrectable and test_ecc_stuck_corrected
(``dv/tests/rim_tb_tests_ecc_stuck.svh``) put an error into every row read of
a run of cycles, as a failing macro would. The first flips two bits for 64
cycles in both builds. The second flips one bit for 100 cycles and runs in
the Large build only, because it needs both banks.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Traffic
     - Large
     - Small
   * - line reads of stream 1, parked in their rows with ``RREADY`` low
       (plusarg ``ECC_STUCK_READS``)
     - 146
     - 24
   * - relaxed full-line writes of stream 0, with every grant held at its
       home (plusarg ``ECC_STUCK_WRITES``)
     - 110
     - 40
   * - cycles from the first released grant to ``RREADY`` high (plusarg
       ``ECC_STUCK_READY_DELAY``)
     - 10
     - not used
   * - further line reads, queued with ``RREADY`` high
     - none
     - 48

The parked reads and the writes take every tracker between them, so every
write holds its tracker before the first grant is let go. Writes that wait
for trackers take them while the window is open, and write-backs then come
late. In a run of seed 114 with 160 parked reads and 192 writes, released
grants reached their WriteBack data reads after 44 to 47 cycles, the
write-back stream missed a cycle while 57 grants were still held, and both
banks were read in 98 of the 100 window cycles. With the sizes of the table,
every write-back of that seed follows its grant by 44 cycles. The test lets
one held grant go per cycle, from the two banks in turn, so the WriteBack
data reads also take the banks in turn. The home answers every ReadOnce
after 20 cycles. In the Large build ``RREADY`` goes high shortly after the
first released grant, so R passes the first parked reads before the
write-backs begin, and R still has parked reads left at the end of the
window. In the Small build it goes high with the first WriteBack data read,
and the further reads are queued then, so they refill the R stream as its
trackers free. There, WriteBack data and R data each read a row once per
line, every second cycle. The window opens at the first cycle in which every
bank is read, R data is among the reads, a WriteBack data read was seen
within a line's beats, and R has passed the last place where two parked
reads in a row sit in one bank. Such a place costs R a cycle, because the
WriteBack data read of that bank comes first. The test reports the number of
such places, the number of released grants that had to come from the same
bank twice, the range of cycles from a released grant to its WriteBack data
read, and the state of the R stream and the held grants in the first window
cycles in which a bank is not read.

While the window is open, ``rim_tb_top`` looks at the read and write ports of
each bank's RAM before every edge. It flips the chosen bits of one data word
of the row that the edge reads, records the read, and after the edge undoes
the flip on every bit that the edge did not write, so only the reads of the
window see the error. The word is word 2, or word 6 for the second read of a
row since its last write, because a read of the Small build may serve half a
line. A read at the edge of a write of the same row sees the old row and is
counted.

Every expected value comes from that record. A WriteBack data read loses its
word at the home and an R data read poisons its word on R, under the
scoreboard's usual poison rules, and a corrected read must leave with its
original data. The register reference takes the recorded reads cycle by
cycle, as the error events of the line buffer chapter give them. It adds
each cycle's reads with a corrected or an uncorrectable error to the
counters, which saturate at all ones. It queues each uncorrectable read in a
queue of four per bank, drops one that finds its queue full and sets the
overflow, and moves one waiting event per cycle into the log. Which bank is
logged first is free, so while the log is empty the reference accepts the
tracker at the head of either bank. The test then reads ``RegEccUncorrected``,
``RegEccCorrected``, ``RegFirstError``, ``RegErrorOverflow`` and
``RegIrqStatus`` and compares them exactly. It fails unless every bank was
read in every cycle of the window, every read row belongs to a piece of the
test, and both kinds of read were reached. It reports the number of window
cycles in which each bank was read.

The tests in ``dv/tests/rim_tb_tests_ecc_pairs.svh`` run in the Large build
only. Each makes one of the SnpRespData, atomic ALU and R data reads of the
first table, the named read, meet a read of the other bank in one cycle,
with a correctable error in one of the two rows and an uncorrectable error
in the other. The other bank's read is a fill, WriteBack data, WritePtl data
or R data. The named read's word is word 3 and the other row's word is
word 1.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Test
     - Named read finds
     - Other read finds
   * - ``test_ecc_banks_<read>_corrected`` and
       ``test_ecc_pairs_<read>_<other>_corrected_bank<n>``
     - one flipped bit
     - two flipped bits
   * - ``test_ecc_banks_<read>_uncorrectable`` and
       ``test_ecc_pairs_<read>_<other>_uncorrectable_bank<n>``
     - two flipped bits
     - one flipped bit

Here ``<read>`` is one of ``snoop``, ``atomic`` and ``read``, ``<other>`` is
one of ``fill``, ``write_back``, ``write_ptl`` and ``read_data``, and ``<n>``
is the bank of the named row. The ``test_ecc_banks`` tests meet a fill. The
table gives the bank of the named row in each test.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Other bank's read
     - SnpRespData
     - Atomic ALU
     - R data
   * - fill (``test_ecc_banks``)
     - 1, both errors
     - 0, both errors
     - 1, both errors
   * - fill (``test_ecc_pairs``)
     - 0, both errors
     - 1, both errors
     - 0, both errors
   * - WriteBack data
     - corrected in 0, uncorrectable in 1
     - corrected in 0, uncorrectable in 1
     - corrected in 0, uncorrectable in 1
   * - WritePtl data
     - corrected in 1, uncorrectable in 0
     - corrected in 1, uncorrectable in 0
     - corrected in 1, uncorrectable in 0
   * - R data
     - corrected in 0, uncorrectable in 1
     - corrected in 0, uncorrectable in 1
     - none

Every named read is therefore tested in both banks, with each kind of error
in its own row and in the other row. No test makes two R data reads meet,
because R takes one line per cycle in the Large build.

The named read is set up as in the first table with these changes. The head
before the atomic and the first read of the ID are held at their homes until
the test lets them go. In the snoop tests with a fill, the bridge gets as
many REQ credits as it sends requests, and the snooped write waits 300
cycles for its grant, so every request has gone out before the commit and
the snoop finds the line committed. With the other kinds the snooped line's
CompDBIDResp is held instead, so the snoop finds the line waiting for it.

Trackers are allocated in the same order in every run, so the row of the
named read always lands in the same bank. A test that needs the other bank
places a filler just before the named read's own transactions: a full-line
write of stream 3 whose grant is held, or a line read of stream 3 whose data
is held. The filler takes one tracker and moves the named row to the other
bank. Every test fails if the named row is not in the bank that the table
gives.

The other bank's rows are set up as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Other read
     - Set-up
   * - fill
     - 80 partial writes of stream 1, covering words 0 and 1 and half of
       word 2, wait behind a full-line head whose grant is held. Their
       grants are held once due, so their fills are the only reads of their
       rows. The test lets the grants of the other bank's writes go one per
       cycle.
   * - WriteBack data
     - 80 relaxed full-line writes of stream 1 commit at their grant, and
       their homes hold the CompDBIDResp of each WriteBackFull. The test
       lets the other bank's CompDBIDResp go one per cycle.
   * - WritePtl data
     - 56 partial writes with the mask of the fills, one in each of streams
       8 to 63, each behind a full-line head of its stream whose grant is
       held. An escalated write stays at the head of its stream until the
       Comp of its WritePtl, so one stream could hold only one waiting
       WritePtl. The heads are sent first, so the writes take consecutive
       trackers. The homes snoop each write after every CompAck until it
       has lost its line four times and escalated. The heads are then let
       go, every write sends its WritePtl, and the homes hold each
       CompDBIDResp. The test waits until every head has also reached its
       home, so that no WriteBack data read of a head shares the other bank.
       The test lets the other bank's CompDBIDResp go one per
       cycle. It writes zero to ``RegTimeoutBase`` first, so that no wait
       of the set-up times out.
   * - R data
     - 80 line reads of stream 2 alternate between two IDs behind a held
       read of each ID. They take consecutive trackers before any write is sent,
       so each ID's rows sit in one bank, and their data waits in the rows.
       The test lets the held read of the ID whose rows are in the other
       bank go, and R then reads those rows one per cycle.

Once the named row holds its line, the test starts those reads of the other
bank. A set number of cycles after the first of them, the delay, it starts
the named read with a CPU load that snoops the line, the head's grant or the
first read's data. The reads of the other bank need not come in every cycle,
so whether the named read meets one depends on the exact latency of the
bridge. The test therefore runs up to four trials, with a delay of 0, 1, 2
and 3 cycles. The plusarg ``ECC_PAIR_FIRST_DELAY`` adds a number of cycles
to every delay, so that you can make trials miss and check how the test
retries and fails.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Trial outcome
     - What the test does
   * - The named read meets a read of the other bank
     - Runs the checks below on this trial and ends.
   * - The named read finds the other bank idle
     - The hook flips nothing. The test lets every hold go and waits until
       every transaction is answered. It checks that each was answered with
       OKAY and ended as below, that every write reached its home without
       poison and that the registers show no error. It then resets the
       bridge and sets up the next trial.
   * - The last trial finds the other bank idle
     - Fails.

Every trial uses lines of its own, four pages further on in each stream, so
the counts that the homes keep per line start from zero. The bridge
allocates trackers in the same order after every reset, so the named row of
each trial lands in the same bank. The log gives the trial that met and the
cycles from the first read of the other bank to the meeting. A later change
of the bridge's timing by a cycle or two therefore moves the meeting to
another trial instead of breaking the test, while a change that leaves the
other bank idle at every delay still fails it.

``rim_tb_top`` looks at the read ports of both banks before every edge. At
the first read of the named row, if the other bank reads at the same edge,
it flips the bits of both rows, records both reads and undoes the flips
after the edge, as for the stuck tests. If the other bank does not read, it
flips nothing and the test fails. The test also fails unless the bank
results copied out of rim_lbuf show the correctable and the uncorrectable
error in their two banks in one cycle and no other error. At the named read
the snoop must have been sent before the line reached its home, the atomic's
head must be granted with the atomic's R still to come, and the read must
have returned no beat. The other bank's read must be of one of the
transactions let go, and of the kind that the test names: a fill of a
granted line not yet at its home, WriteBack or WritePtl data after the
CompDBIDResp with no data yet at the home, or R data of a read that has
returned no beat.

The expected values come from the record. The register reference counts one
corrected and one uncorrectable read in that cycle and logs the
uncorrectable row's tracker with a zero stream and address.
``RegEccCorrected`` and ``RegEccUncorrected`` must each read one,
``RegErrorOverflow`` zero and ``RegIrqStatus`` exactly bits 7 and 8, so no
event is lost. A corrected word must leave with its data. An uncorrectable
word found by the snoop or the atomic ALU reaches the home poisoned (for the
atomic, the original value on R carries the poison too), and one found by R
data is poisoned on R. One found by a fill sets the word's W poison and
reaches the home poisoned with the write-back, and one found by WriteBack
data reaches the home poisoned. One found by WritePtl data is poisoned in
the WritePtl data, since the byte mask sends the whole word, and in the
line at its home. The test reads back the named line and the other row's
line when they are writes, to compare their poison at the home and on R.
Every other write must reach its home without poison, every escalated write
must have sent exactly one WritePtl after four losses, and every read must
return all its beats.

The tests in ``dv/tests/rim_tb_tests_ecc_atomics.svh`` put an uncorrectable
error under atomics of other kinds and sizes than the atomic ALU test of the
first table, and run in both builds. Each atomic is set up as there, behind a
slow head of its stream, and two data bits of one word of its row are
flipped once its granted line is in the row, so the ALU read is the only
read that finds them. The test then checks the R beat (the original value
on the value's lanes, zeros elsewhere and RUSER), the line and its poison at
the home and in a read back over AXI, and the registers, which must show
one uncorrectable read with the row's tracker in the log and no overflow.
The expected poison follows the table of atomic ECC rules under
`Top-level testbench`_. The last test flips a line poison bit and a check
bit of the row's poison word instead, so every original word reads as
poisoned with its data intact, and the eight-byte AtomicSwap must drop the
poison of its own word.

.. list-table::
   :header-rows: 1
   :widths: 40 30 10 10 10

   * - Test
     - Atomic, at line byte
     - Flipped word
     - Poisoned at the home
     - Poisoned on R
   * - ``test_ecc_atomic_swap8_uncorrectable``
     - AtomicSwap of 8 bytes, at 24
     - 3
     - none
     - 3
   * - ``test_ecc_atomic_swap4_uncorrectable``
     - AtomicSwap of 4 bytes, at 16
     - 2
     - 2
     - 2
   * - ``test_ecc_atomic_load4_uncorrectable``
     - AtomicLoad UMAX of 4 bytes, big-endian, at 44
     - 5
     - 5
     - 5
   * - ``test_ecc_atomic_store1_uncorrectable``
     - AtomicStore SET of 1 byte, at 57
     - 7
     - 7
     - no R
   * - ``test_ecc_atomic_compare32_first_uncorrectable``
     - AtomicCompare of 32 bytes at 32, compare value equal to the line
     - 4
     - 4 and 5
     - 4
   * - ``test_ecc_atomic_compare32_second_uncorrectable``
     - AtomicCompare of 32 bytes at 48 (WRAP), compare value different
     - 7
     - 6 and 7
     - 7
   * - ``test_ecc_atomic_compare32_swap_half_uncorrectable``
     - AtomicCompare of 32 bytes at 0, compare value equal to the line
     - 2, under the swap half
     - 2
     - none
   * - ``test_ecc_atomic_load2_other_half_uncorrectable``
     - AtomicLoad ADD of 2 bytes, at 2
     - 6, in the other half line
     - 6
     - none
   * - ``test_ecc_atomic_swap8_poison_word_uncorrectable``
     - AtomicSwap of 8 bytes, at 24
     - the poison word
     - all but 3
     - 3

test_atomic_operand_poison, in the same file and in both builds, flips no
bit. It sends eleven atomics on lines of their own and checks each one's R
beat and its line at the home and in a read back, as above, and then that
no error was counted or logged. Poison in memory stands for an earlier
poisoned write and is given to the home and to the reference model before
the atomic is accepted.

.. list-table::
   :header-rows: 1
   :widths: 46 24 15 15

   * - Atomic, at line byte
     - Poison
     - Poisoned at the home
     - Poisoned on R
   * - AtomicStore ADD of 8 bytes, at 8
     - operand word
     - 1
     - no R
   * - AtomicLoad EOR of 4 bytes, at 20
     - operand word
     - 2
     - none
   * - AtomicSwap of 8 bytes, at 24
     - operand word
     - 3
     - none
   * - AtomicCompare of 32 bytes at 0, compare value equal to the line
     - swap half word 2
     - 0 and 1
     - none
   * - AtomicCompare of 32 bytes at 48, compare value different
     - compare half word 7
     - 6 and 7
     - none
   * - AtomicCompare of 8 bytes at 12, compare value equal to the line
     - operand word
     - 1
     - none
   * - AtomicSwap of 8 bytes, at 24
     - memory words 3 and 6
     - 6
     - 3
   * - AtomicSwap of 2 bytes, at 26
     - memory word 3
     - 3
     - 3
   * - AtomicStore SET of 1 byte, at 40
     - memory word 5
     - 5
     - no R
   * - AtomicCompare of 32 bytes at 32, compare value different
     - memory word 5
     - 4 and 5
     - 5
   * - AtomicLoad ADD of 8 bytes, at 32
     - the W word of line byte 40, outside the operand
     - none
     - none

Words are numbered in the line. In the Small build the W beat holds half a
line, so the poisoned beat word is the one that carries the named line
bytes.

The tests in ``dv/tests/rim_tb_tests_ecc_atomics_more.svh`` run in both
builds and are set up as the tests of ``dv/tests/rim_tb_tests_ecc_atomics.svh``
above, with the atomic behind a slow head and one flip once its granted line
is in the row. They reach the value sizes that those tests leave out, a
corrected word under the value, the byte mask word, a corrected poison word,
and atomics that run again after one to three losses or after escalation.
An uncorrectable flip sets two data
bits of one word, or two bits of the byte mask word, and a corrected flip
sets one. A corrected data flip is placed in byte 2 of the word, which the
value covers, so a bit left uncorrected shows in the original value on R.
The expectations follow the table of atomic ECC rules under
`Top-level testbench`_ and the errors in the row of the line buffer chapter.
A corrected word must leave with its data and no poison, and
``RegEccCorrected`` must read one with nothing logged. An uncorrectable byte
mask word reads as a poisoned row with intact data, as the poison word does.

.. list-table::
   :header-rows: 1
   :widths: 30 26 8 9 9 18

   * - Test
     - Atomic, at line byte
     - Flipped word
     - Poisoned at the home
     - Poisoned on R
     - Fails if the bridge
   * - ``test_ecc_atomic_compare2_uncorrectable``
     - AtomicCompare of 2 bytes at 35 (WRAP), compare value equal to the
       line
     - 4
     - 4
     - 4
     - takes a lost compared byte as a failed compare and leaves the word
       unpoisoned
   * - ``test_ecc_atomic_compare4_uncorrectable``
     - AtomicCompare of 4 bytes at 10 (WRAP), compare value different
     - 1
     - 1
     - 1
     - poisons only a compare that succeeds
   * - ``test_ecc_atomic_compare8_uncorrectable``
     - AtomicCompare of 8 bytes at 16, compare value equal to the line
     - 2
     - 2
     - 2
     - marks the wrong RUSER bit for a value narrower than a word
   * - ``test_ecc_atomic_compare16_uncorrectable``
     - AtomicCompare of 16 bytes at 40 (WRAP), compare value equal to the
       line, swap half in word 4
     - 5
     - 5
     - 5
     - poisons the swap half or drops the compared word's poison
   * - ``test_ecc_atomic_store2_uncorrectable``
     - AtomicStore EOR of 2 bytes, at 6
     - 0
     - 0
     - no R
     - keeps a narrow store's word unpoisoned
   * - ``test_ecc_atomic_store4_uncorrectable``
     - AtomicStore ADD of 4 bytes, big-endian, at 28
     - 3
     - 3
     - no R
     - as above
   * - ``test_ecc_atomic_store8_uncorrectable``
     - AtomicStore SMAX of 8 bytes, at 48
     - 6
     - 6
     - no R
     - drops the original poison of a whole-word store as for an eight-byte
       AtomicSwap
   * - ``test_ecc_atomic_load1_uncorrectable``
     - AtomicLoad CLR of 1 byte, at 13
     - 1
     - 1
     - 1
     - marks the wrong RUSER bit for a value narrower than a word
   * - ``test_ecc_atomic_load2_uncorrectable``
     - AtomicLoad SMIN of 2 bytes, big-endian, at 38
     - 4
     - 4
     - 4
     - as above
   * - ``test_ecc_atomic_swap1_uncorrectable``
     - AtomicSwap of 1 byte, at 63
     - 7
     - 7
     - 7
     - drops the poison of a narrow swap's word as for an eight-byte
       AtomicSwap, although the bytes beside the value are lost
   * - ``test_ecc_atomic_swap2_uncorrectable``
     - AtomicSwap of 2 bytes, at 50
     - 6
     - 6
     - 6
     - as above
   * - ``test_ecc_atomic_compare16_corrected``
     - AtomicCompare of 16 bytes at 40 (WRAP), compare value equal to the
       line
     - 5, one bit
     - none
     - none
     - compares the stored bits before correction, so the swap is not made
   * - ``test_ecc_atomic_swap2_corrected``
     - AtomicSwap of 2 bytes, at 50
     - 6, one bit
     - none
     - none
     - returns or keeps the stored bits before correction, or poisons a
       corrected word
   * - ``test_ecc_atomic_store1_corrected``
     - AtomicStore EOR of 1 byte, at 42
     - 5, one bit
     - none
     - no R
     - stores a result made from the stored bits
       before correction
   * - ``test_ecc_atomic_store2_corrected``
     - AtomicStore ADD of 2 bytes, big-endian, at
       10
     - 1, one bit
     - none
     - no R
     - as above, through the carry of a big-endian
       add
   * - ``test_ecc_atomic_store4_corrected``
     - AtomicStore UMIN of 4 bytes, at 48
     - 6, one bit
     - none
     - no R
     - compares the stored bits before correction
   * - ``test_ecc_atomic_load1_corrected``
     - AtomicLoad SET of 1 byte, at 26
     - 3, one bit
     - none
     - none
     - returns the stored byte before correction on
       R
   * - ``test_ecc_atomic_load2_corrected``
     - AtomicLoad SMAX of 2 bytes, at 2
     - 0, one bit
     - none
     - none
     - as above, or poisons a corrected word
   * - ``test_ecc_atomic_load4_corrected``
     - AtomicLoad EOR of 4 bytes, big-endian, at 56
     - 7, one bit
     - none
     - none
     - as above
   * - ``test_ecc_atomic_compare2_corrected``
     - AtomicCompare of 2 bytes at 18, compare value
       equal to the line
     - 2, one bit
     - none
     - none
     - compares the stored byte before correction,
       so the swap is not made
   * - ``test_ecc_atomic_compare4_corrected``
     - AtomicCompare of 4 bytes at 34 (WRAP),
       compare value equal to the line
     - 4, one bit
     - none
     - none
     - as above, for a value in the upper half of
       its window
   * - ``test_ecc_atomic_compare8_corrected``
     - AtomicCompare of 8 bytes at 8, compare value
       equal to the line
     - 1, one bit
     - none
     - none
     - as above
   * - ``test_ecc_atomic_compare32_corrected``
     - AtomicCompare of 32 bytes at 32, compare
       value equal to the line
     - 5, one bit
     - none
     - none
     - as above, for the second compared word
   * - ``test_ecc_atomic_mask_corrected``
     - AtomicLoad ADD of 4 bytes, at 20
     - byte mask, one bit
     - none
     - none
     - takes a corrected byte mask word as uncorrectable, or does not
       decode it on the ALU read
   * - ``test_ecc_atomic_mask_uncorrectable``
     - AtomicSwap of 8 bytes, at 24
     - byte mask
     - all but 3
     - 3
     - ignores the byte mask word on the ALU read, or leaves it in the row
       so that the WriteBack data read finds it again
   * - ``test_ecc_atomic_poison_corrected``
     - AtomicLoad ADD of 4 bytes, at 40, on word 5
       poisoned in memory
     - line poison bit of
       word 5
     - 5
     - 5
     - reads the stored poison bit before
       correction, so word 5 loses its poison
   * - ``test_ecc_atomic_rerun_uncorrectable``
     - AtomicLoad ADD of 8 bytes, at 8, run again after a loss
     - 1
     - 1
     - 1
     - commits the cancelled first run, or loses the poison of the run that
       commits
   * - ``test_ecc_atomic_rerun_compare16_uncorrectable``
     - AtomicCompare of 16 bytes at 16, compare value equal to the line, run
       again after a loss
     - 2
     - 2
     - 2
     - as above
   * - ``test_ecc_atomic_rerun2_uncorrectable``
     - AtomicLoad UMIN of 4 bytes, at 28, run again
       after two losses
     - 3
     - 3
     - 3
     - commits a cancelled run, or loses the poison
       of the run that commits
   * - ``test_ecc_atomic_rerun3_corrected``
     - AtomicCompare of 8 bytes at 40, compare value
       equal to the line, run again after three
       losses
     - 5, one bit
     - none
     - none
     - commits a cancelled run, or compares the
       stored bits of the run that commits before
       correction
   * - ``test_ecc_atomic_rerun_stale_row_uncorrectable``
     - AtomicLoad ADD of 8 bytes, at 8, run again after a loss
     - 1, in the row of the first grant
     - none
     - none
     - lets the ALU read a row that the fill of the second grant has not
       replaced
   * - ``test_ecc_atomic_escalated_uncorrectable``
     - AtomicSwap of 4 bytes, at 36, escalated
     - 4
     - 4
     - 4
     - drops the error flag of an ALU read that comes straight after the
       fill
   * - ``test_ecc_atomic_escalated_mask_uncorrectable``
     - AtomicCompare of 16 bytes at 16, compare value equal to the line,
       escalated
     - byte mask
     - all
     - 2
     - as above, for the byte mask word

In the re-run and escalated tests the atomic sits on a line that the CPU
models use. The home snoops the line after a CompAck with a CPU store, which
changes word 7, and the atomic loses the line and requests it again. This
happens twice in test_ecc_atomic_rerun2_uncorrectable, three times in
test_ecc_atomic_rerun3_corrected, once in the other re-run tests and four
times in the escalated tests, so that an escalated atomic sends its last
ReadUnique only after the slow head has let it commit. Without escalation
the slow head's grant comes 400 cycles later for each loss, so the head
still waits when the last grant of the atomic's line arrives. The test checks that the last grant differs from the one
before and flips the row only once it holds the last grant. The escalated
ALU read follows the fill at once, but the flip is applied before the edge
after the fill's row write, which is the earliest edge at which the ALU can
read. The line must see one grant more than its losses and no snoop supply,
R must carry the original value of the last grant, and the line at its home
must be the result on the last grant, so a committed earlier run shows in
word 7. test_ecc_atomic_rerun_stale_row_uncorrectable flips the row of the
first grant instead. The fill of the second grant must replace the row, so
no word may come out poisoned and no error may be counted or logged.

test_ecc_atomic_poison_corrected gives word 5 poison at the home before the
atomic, as an earlier poisoned write leaves it, and flips that word's line
poison bit in the row once the fill has landed. The stored bit then reads
clear until the decoder corrects it, so the word must still come out
poisoned on R and at the home, its data is compared, and
``RegEccCorrected`` must read one.

Four mutants of ``dv/mutants/mutants.tsv``, each applied to a copy of the
tree, were run against these tests in the Small build. M04, which treats
every AtomicSwap and every eight-byte value as a whole-word swap, is killed
by the uncorrectable tests of the 16-byte AtomicCompare, the eight-byte
AtomicStore and the one- and two-byte AtomicSwap, by both re-run tests and
by both escalated tests. M01, which takes the row metadata as uncorrectable
only when both the byte mask and the poison word are, is killed by
``test_ecc_atomic_mask_uncorrectable`` and
``test_ecc_atomic_escalated_mask_uncorrectable``. M13 and M29 survive every
test of the file. The thirteen tests from test_ecc_atomic_store1_corrected
to test_ecc_atomic_rerun3_corrected came later and were not run against
these mutants. On the unmutated tree every test of the file passes in both
builds.

Random stress
~~~~~~~~~~~~~

test_random_stress mixes every feature of the bridge in one run. It generates
traffic as the AXI queues drain and injects errors at random cycles, all from
the seed. The reference model predicts the answer that a fence decides, as
given under fences in the errors chapter. An injected NDERR on a grant, a
timeout of a write's grant and a timeout of a refused write's CreditGrant each
fail one piece and fence its stream. The piece's burst must answer SLVERR,
and so must every later transaction of the stream that waits for the piece in
its stream list or pair list: ordered writes and atomics, ID-ordered writes
and atomics of the piece's AXI ID, and reads. Relaxed writes and atomics of
the stream, earlier transactions and every other stream must answer OKAY. A
later ID-ordered write or atomic of another AXI ID may answer either, because
the fence may be set at any point between the failure and the pop of the
failing entry, unless it was already visible when the error was injected.
Each R beat is checked against the prediction for its own piece, so a read
whose refused piece timed out returns SLVERR on that piece's beats and OKAY
on the others. During a link drain and reset every transaction then open may
answer either, because the drain fails what has not committed when it
begins, and the commit is not seen at the ports. The summary line gives the
number of answers predicted as SLVERR and the number left free. A stream that an error fences gets no new traffic until its
transactions are answered, and then the test clears its fence over APB and
opens it again, 64 cycles later than the last answer so that the fence is
already up. After a link drain and reset every stream is cleared the same way,
and new traffic goes to fresh addresses. At the end the test drains the link
if a grant was held back for ever, and reads ``RegIrqStatus`` and the ECC
counters. Every status bit must have a cause that the run injected, and an
uncorrectable error that left the bridge must have been counted.

The CPU traffic of the test counts as progress for the cycle watchdog, so the
test watches for a hang itself. It fails a run that goes 20,000 cycles without
an AXI answer while transactions are outstanding, without an end once every
transaction is generated, or with the link down.

A flip of two bits is placed only in the row of a write that waits for its
grant, where the first read of the row is known. For a full-line write that
read comes after the commit, as WriteBack data, SnpRespData or WritePtl data,
and each of them sends the word poisoned. The reference model then stops
comparing that word's data and recomputes the line's poison. With
``FLIP2_FILLS`` set to 1, partial writes that wait for their grant are flipped
too. The first read of such a row is its fill, or WritePtl data after an
escalation. A word that the byte mask touches must then leave poisoned as
above, and a later SnpRespData or WriteBack data carries that poison too. A
word that the mask does not touch takes the home's bytes at the fill with
fresh check bits, and WritePtl data does not send it, so the model predicts
it unchanged and without poison. Once the write has left the bridge, the
test puts the stored bits back if the row still holds them, and no word of
any row is flipped twice, so flips never add up to an error the test did not
intend.

Each feature has a plusarg. You set them through ``RIM_TOP_PLUSARGS`` for
``dv/run_top.sh`` or ``PLUSARGS`` for ``make regress``. Rates are per 10,000
cycles and run only while traffic is generated. The single events happen in a
share of the seeds, at a random point of the run.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Plusarg
     - Default
     - Feature
   * - ``STRESS_TXNS``
     - 500
     - AXI bursts generated, atomics and the writes that race them included.
       500 bursts make about 3,500 line pieces.
   * - ``PCT_READ``, ``PCT_READ_OWN``
     - 30, 40
     - share of reads, and the share of those that read back the bytes of a
       recent write of their stream
   * - ``PCT_ATOMIC``, ``PCT_ATOMIC_RACE``
     - 6, 30
     - share of atomics (all four kinds, every size, both byte orders, every
       ordering class), and the share of those raced by a partial write of
       another stream to the same line
   * - ``PCT_RELAXED``, ``PCT_ID_ORDERED``, ``PCT_PARTIAL``
     - 15, 15, 25
     - ordering classes of writes, and beats with partial strobes
   * - ``PCT_LONG_BURST``
     - 4
     - bursts of up to 4 KB instead of 1 KB
   * - ``PCT_PROTOCOL_ERROR``, ``PCT_POISON``
     - 2, 3
     - AXI protocol violations, and poisoned W words
   * - ``FLIP1_RATE``, ``FLIP2_RATE``
     - 30, 10
     - line buffer flips of one bit in any live row, and of two bits in a
       waiting full-line write
   * - ``FLIP2_FILLS``
     - 0
     - two-bit flips also in partial writes that wait for their grant
   * - ``NDERR_RATE``
     - 4
     - NDERR on the next grant of a request that waits at its home
   * - ``READ_TIMEOUT_RATE``
     - 3
     - a read whose CompData comes after its timeout
   * - ``WRITE_TIMEOUT_RATE``
     - 2
     - a relaxed write whose grant never comes until the link is reset
   * - ``RETRY_TIMEOUT_RATE``
     - 2
     - a refused request whose CreditGrant comes after its timeout. From the
       injection the home refuses nothing else until then, and it refuses
       the request only once it owes no CreditGrant and keeps none.
   * - ``WB_TIMEOUT_RATE``
     - 2
     - a write whose CompDBIDResp comes after the write-back timeout
   * - ``STARVE_RATE``
     - 8
     - 30 to 250 cycles without credits on one channel to the mesh
   * - ``PCT_PARITY``, ``PCT_DBID_ERROR``, ``PCT_RESET``
     - 25, 15, 20
     - seeds with a parity error on a flit to the bridge, with NDERR on a
       CompDBIDResp, and with a hardware reset in mid-traffic
   * - ``CPU_LOAD_PCT``, ``CPU_STORE_PCT``
     - 2, 1
     - CPU producer-consumer loads and stores per CPU and cycle, until the
       last burst is generated. 5% of held lines are snooped.
   * - ``STRICT_KEPT_GRANT``
     - 1
     - zero accepts a credited WriteBackFull or Evict, which the coherent-port
       chapter forbids, so that other faults can be looked at

The test also sets ``RegTimeoutBase`` to 500 cycles and the drain timeout to
1,024 cycles, refuses 5% of requests with CreditGrants 20 to 400 cycles
later, holds B and R ready low 30% of the time, and picks a mesh credit delay
of 0 to 3 cycles per seed.

``make regress SEEDS=<n>`` builds each build once and runs the seeds 1 to
*n* on it, ``JOBS`` at a time (two unless you give it). ``FIRST_SEED`` moves
the range, ``BUILDS`` selects the builds, and ``TEST`` runs another test in
place of test_random_stress, such as test_random_stress_short, which
generates 60 bursts unless ``STRESS_TXNS`` says otherwise. It prints one line
per seed with the verdict and the first error, then the count of passes and
failures, and fails if any seed failed.

.. code-block:: sh

   make regress SEEDS=200 JOBS=2
   make regress SEEDS=20 FIRST_SEED=500 BUILDS=small PLUSARGS=+STRESS_TXNS=300
   make regress SEEDS=60 FIRST_SEED=341 BUILDS=large TEST=test_random_stress_short

To follow a failing seed, you run it again with ``+VERBOSE`` in
``RIM_TOP_PLUSARGS``. The log then also gives every request that reaches a
home with the piece it is matched to, every RetryAck, every tag that the
homes finish, and every piece that the reference model finishes or fails.

Stress results
^^^^^^^^^^^^^^

``make regress`` was run with ``PLUSARGS=+STRESS_TXNS=60``, so that each seed
took about 15 s in the Small build and 20 s to 40 s in the Large build on the
shared machine, two simulations at a time. The Large build got 121 seeds, not
200, because each build of its testbench took 13 to 16 minutes on that
machine and the time ran out. The table gives what was run and what it
found. A failing seed stops at its first error, so a seed is counted once
under its first fault. The Small seeds and the Large seeds 1 to 32 ran on the
testbench before the fixes listed below, and every failing seed was run again
after them to sort it. The later Large seeds ran with every fix but the last
two, which do not change a Large-build run that has no credited WriteBackFull
or Evict.
Seeds that an assertion of the design stopped report no cycle count.

.. list-table::
   :header-rows: 1
   :widths: 16 18 16 14 36

   * - Build
     - Seeds
     - Cycles
     - Passed
     - Failed, by first fault
   * - Small
     - 1 to 200
     - 1,066,211 in the 179 seeds that reached their end
     - 165
     - 35: 19 testbench faults, now fixed (14 of them the poison of a bad
       second DAT flit), 11 B before the W beats after a link reset, 2 kept
       grants passed to new requests, 2 transactions never answered, 1 R
       data without CompData
   * - Large
     - 1 to 105 and 151 to 166 (121 seeds)
     - 815,587 in the 121 seeds
     - 106
     - 15: 7 kept grants passed to new requests, 2 B before the W beats
       after a link reset, 4 transactions never answered or the link not
       back after a link error, 1 ReadUnique for an answered burst, 1 hang
       with a tag still open at its home, not yet sorted

After the fixes, ``make regress`` ran Large seeds 106 to 200 again on the
RTL that landed, with ``+STRESS_TXNS=60`` and a testbench built without
coverage. 88 passed, in 391,743 cycles, and 7 failed: seeds 116 and 168 on R
data for a line that its home had not sent, seeds 121 and 183 on the
20,000-cycle watchdog with transactions outstanding, seeds 167 and 192 on a
snoop not answered before the link went down, and seed 106 on an SLVERR R
beat that the reference did not expect. Seeds 116 and 168 showed a
testbench fault listed below. With the first runs, every Large seed from 1 to
200 has run at least once.

On bdb6ecd, with the testbench built without coverage, ``make regress`` ran
Large seed 1 and Large seeds 108 to 200 at ``+STRESS_TXNS=60``, two
simulations at a time on a machine loaded to about 25. All 94 passed, in
435,794 cycles, and the longest took 71 s. The runs held 69 link errors, 21
hardware resets, 15 NDERR, 128 request and write-back timeouts, 384 one-bit
and 62 two-bit flips and 332 atomics, 93 of them raced. Small seeds 201 to 260
ran the same way and all 60 passed, in 317,952 cycles. Large seeds 2 to 107
then passed at 60 bursts, with a mean of 4,852 cycles a seed, and Large
seeds 201 to 260 at 120 bursts (``+STRESS_TXNS=120``), with a mean of 6,654.
With them every Large seed from 1 to 260 passes on bdb6ecd.

Seeds 106, 121, 167, 183 and 192, and Large seed 32 of the first runs, failed
on testbench faults, which are fixed as listed below, and each of them passes
now. Large seeds 22, 51 and 56 and Small seed 97 failed in the first runs and
pass on the landed RTL, and Large seed 26 passes with the fixes.

With the fix for a read that passes a held read, ``make regress`` ran Large
seeds 201 to 240 with ``+STRESS_TXNS=60`` on a testbench built without
coverage. 38 passed and 2 failed, seeds 210 and 219. Both were testbench
faults, listed below, and both seeds pass with their fixes.

A later sweep ran Small seeds 1 to 100 and Large seeds 301 to 340 with
``+STRESS_TXNS=60``, on the RTL of the main branch and the testbench before
the fixes below that name these seeds, two simulations at a time. Small
passed 95 seeds in 537,615 cycles and failed 5. Seeds 6, 13, 77 and 83 were
testbench faults and pass with the fixes. Seed 65 stopped on an assertion of
rim_order at the link reset after a drain in which the mesh gave no credits
of one channel, and it passes once the testbench ends its credit starvation
on time, so the fault no longer shows on this testbench. Large passed 38
seeds in 182,449 cycles and failed 2, both testbench faults. In seed 322 an
NDERR failed a write whose burst a hardware reset then abandoned before its
B, and the reference still expected the write at its home. In seed 334 the
flit with the injected parity error was a snoop, as in Small seed 6.

The latest sweep ran test_random_stress_short, which generates the same 60
bursts per seed, on Small seeds 101 to 200 and Large seeds 341 to 400. It
used the RTL of the main branch and testbenches built without coverage, two
simulations at a time. The Small seeds ran first on a testbench without the
last two fixes below, and then again with them. The Large seeds ran once,
with every fix. No design fault was found.

.. list-table::
   :header-rows: 1
   :widths: 12 14 26 20 10 18

   * - Build
     - Seeds
     - Testbench
     - Cycles
     - Passed
     - Failed
   * - Small
     - 101 to 200
     - without the last two fixes
     - 557,686 in the 99 seeds that passed
     - 99
     - 1, seed 135, a testbench fault
   * - Small
     - 101 to 200
     - with every fix
     - 561,434
     - 100
     - 0
   * - Large
     - 341 to 400
     - with every fix
     - 305,356
     - 60
     - 0

With the reference model ordering the start line of a wrapping write last,
test_random_stress_short ran Large seeds 401 to 460 and Small seeds 401 to
500, two simulations at a time, on testbenches built with coverage. Small
passed all 100 seeds in 548,030 cycles. Large passed 59 seeds in 261,938
cycles and failed seed 450 on the testbench fault of Small seed 135 listed
below, whose fix that testbench did not have. Seed 450 passes with it, and
Large seed 26 passes as well.

These testbench faults were found by the stress runs and fixed. The seeds that
showed them pass with the fix.

* A Small-build SnpRespData needs two DAT credits before it starts, but the
  snoop bound excluded only cycles with no DAT credit. The bound now excludes
  cycles with fewer credits than the response has flits, as the coherent-port
  chapter states.
* A re-acquisition can reach its home before the SnpResp that released the
  line, because REQ and RSP are separate channels. The home model now takes
  the release from the request.
* A refused tracker that times out waiting for its CreditGrant may reuse its
  tag for another line at once. The home model now drops the refused request.
* Refused pieces of a fenced stream can fail and leave their retry wait long
  before their B. The home model no longer expects them to take the next
  grant (small seed 35, now test_random_stress_short seed 35 in the list).
* The stress test skipped its final link drain when a write whose grant never
  comes was requested after a link reset, and hung (small seed 4 with
  ``+STRESS_TXNS=100``).
* A parity error can break a two-flit DAT message, which the bridge logs as a
  link protocol violation. The stress test now allows that status bit after
  a parity error.
* The coherent-port chapter passes on the second DAT flit of a Small-build
  line with bad parity, with every word of it poisoned. The reference model
  did not poison those words of the fill or the read data, and the mesh model
  now tells it when it breaks such a flit.
* test_random_stress accepted a credited WriteBackFull or Evict by default.
  Only a request that the home may refuse spends a kept CreditGrant, so the
  strict check is now the default.
* A refused piece that a test only lets fail, such as one of a fenced stream,
  left the home model's list of refused requests at once. Its tracker still
  waits, and its credited resend on the next grant was then reported as a
  new request that took a kept grant (Large seed 91). The entry now stays
  until the piece fails or finishes, and only the waiting checks pass over it.
* A read held aside in rim_axi_in can be passed by a later read of another
  ARID, which the bridge then performs first on every line that both reads
  touch, as the ordering chapter allows under splitting and held reads. The
  home model serves the pieces of a line in arrival order, so it took the
  later read's ReadOnce as the held read's and reported the later read's R
  beats as data that its home had not sent (Large seeds 25, 92, 116 and 168).
  The reference model now gives the later read the line served for the held
  read when the later read's R beat shows the swap, provided the two reads
  have different ARIDs and see the same version of the line.
  test_read_passes_held_read covers the case.
* A read refused by the injected retry timeout fails in TRK_RETRY_WAIT, and
  its tracker is freed once its R beats are sent. The next piece on its line
  then requests the line, but the home model still held the failed piece as
  the head of the line until the last beat of its burst, so it reported a
  chain error and dropped the request, whose read then timed out with SLVERR
  (Small seed 92). The home model now finishes such a piece when another tag
  requests its line.
* A credit starvation that was running when a link error began never ended,
  because the test stops its own steps until the link is back and AXI is idle.
  With no credit of that channel after the link came up again, the requests
  of the transactions still open were never sent, and the run stopped on the
  watchdog (Large seeds 121 and 183, Small seed 13). A starvation now ends on
  time during a link error as well.
* The mesh model counted a snoop whose SNP flit carried the injected parity
  error as arrived, and expected its answer before the link went down (Large
  seeds 167, 192, 219 and 334, Small seed 6). The bridge drops such a flit, as the
  coherent-port chapter states under parity, so the model now owes it no
  answer.
* A drain that its timeout ends does not wait for a snoop that has just
  arrived, and the homes reported it as unanswered (Small seed 83). They now
  excuse a snoop that arrived less than 16 cycles before such a drain ended.
* A refusal or late CreditGrant that the retry timeout injection had set up
  stayed armed through a hardware reset. A request of the traffic after the
  reset was then refused and timed out with SLVERR that nothing allowed
  (Large seed 106, Small seed 77). The test now withdraws both at a hardware
  reset.
* A write that had failed on an NDERR and was abandoned by a hardware reset
  before its B kept its data in the reference model, which then expected that
  data at the homes (Large seeds 32 and 322). The resets chapter has a
  hardware reset abandon every transaction without B or R, so at a hardware
  reset the reference now stops comparing each line that holds a version
  whose data its home has not seen.
* A snoop that took the owned line of a failed piece before its Evict was sent
  left the piece open in the home model, which still waited for that Evict.
  The trackers chapter has the bridge send no Evict then, so the next request
  for the line was reported as a chain error. This was seen only with the
  random draws of Small seed 92 shifted by one after its first credit
  starvation, which no kept test repeats. The home model now finishes a failed
  piece at that SnpResp.
* A write or atomic that failed after its request reached its home kept its
  bytes in the reference model until its B. An ID-ordered partial write of a
  stream that a link drain had fenced failed at its pair head while its
  ReadUnique waited at the home, took its grant and released the line with
  Evict, and the atomic of another stream behind it on the line was then
  granted a line without the write's bytes (Large seed 210). The home
  reported that grant as coming before the earlier writes were in memory. The
  trackers chapter sends an Evict, ends a grant with an error, and lets a
  piece leave its retry wait only for a failed piece. At each of the three the
  reference model now marks the piece failed, stops comparing its line and
  requires SLVERR for its burst.
* A read that fails at its stream head before its ReadOnce frees its tracker
  once its SLVERR beats are sent, so the next piece on its line can request
  the line before the last beat of the burst. The home model still held the
  read at the head of the line and reported the request as not matching it
  (Small seed 135). It now finishes such a read at that request, provided an
  R beat of its line came back with SLVERR.
* A WRAP write burst that starts inside a line comes back to that line with
  its last beats, and the bridge lists the piece of that line after every
  other piece of the burst, as the ordering chapter states under splitting and
  held reads. The reference model ordered the pieces of a burst by the first
  beat in each line, so it expected the start line first and reported a later
  line of the burst that a snoop took while the start line still waited for
  its grant (Large seed 26 of test_random_stress_short). The reference now
  orders the start line of such a burst last, and test_wrap_start_line_last
  covers the case.

The runs also found these design faults. The ones still open are listed in
:doc:`known_issues` with their seeds.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Fault
     - Outcome
   * - A WriteBackFull or an Evict spent a kept CreditGrant
     - Fixed in rim_req. Only a request that the home may refuse spends a
       kept grant (coherent-port chapter).
   * - B before the last W beat of a burst that a link reset answered, and
       pieces of such bursts requesting lines after the reset
     - Fixed in rim_axi_in, rim_order and rim_rd (ordering chapter, bursts
       at the link reset). test_burst_across_link_reset covers it.
   * - A ReadUnique for a piece whose burst was already answered
     - A snoop release that met an order failure in one cycle dropped the
       failure, and the tracker requested its line again. Fixed in rim_trk,
       with test_fail_snoop in the tracker testbench. The seed now takes
       another path, so the fix is not shown on it.
   * - An atomic never answered after a link reset
     - Not seen again after the link reset fixes (Small seed 96 and 20 more
       seeds pass). The cause was not isolated.
   * - R data for a line whose home never sent it
     - Small seed 106 passes after the link reset fixes. Large seeds 25, 92,
       116 and 168 showed the testbench fault of a read that passes a held
       read, listed above, and pass with its fix.

Fence predictions and unknown bytes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The fence predictions and the unknown bytes of the reference model, described
under random stress and under the top-level testbench, were first run with
``make regress SEEDS=200 JOBS=2`` and ``PLUSARGS=+STRESS_TXNS=60`` on a
testbench built without coverage, two simulations at a time on the shared
machine. The Small seeds ran on the first version of the unknown bytes, and
the Large seeds on the version with the first two fixes below. The Large
build got 107 seeds, not 200, because its testbench took 23 minutes to build
on the loaded machine and the time ran out. Seed 108 was stopped before its
verdict and is not counted.

.. list-table::
   :header-rows: 1
   :widths: 12 18 14 12 44

   * - Build
     - Seeds
     - Testbench
     - Passed
     - Failed, by first fault
   * - Small
     - 1 to 200
     - first version
     - 191, in 1,065,301 cycles
     - 9, all testbench faults, now fixed: 3 atomics on a line with unknown
       bytes (seeds 4, 46 and 123) and 6 fill poison of a failed piece
       (seeds 11, 76, 96, 181, 184 and 191)
   * - Large
     - 1 to 107
     - first two fixes
     - 106, in 514,350 cycles
     - 1, seed 1, a testbench fault, now fixed: ``data: WriteBack of piece
       131 (KIND_WRITE_FULL, stream 4, id 0, seq 131, ORDER_ORDERED, line
       0x44000440 (home 6)): poison 0x0, expected 0x40``

The nine failing Small seeds pass with the first two fixes. No design fault
was found. The Small list passed on the testbench with all three fixes, and
the Large list passed on the testbench with the first two, except
test_random_stress seeds 91 and 92, which ended at the 600 s wall-clock limit
of ``dv/run_top.sh`` on the loaded machine with no verdict. Run again without
that limit, both passed, in 22,611 and 22,855 cycles, with 29 and 26
answers predicted as SLVERR.

These testbench faults were found by the runs and fixed.

* An atomic on a line with unknown bytes kept its result bytes known. Every
  result byte of an atomic depends on every byte it replaces, through the
  compare or the carry, so the reference now makes all of them unknown when
  one of them is. Small seeds 4, 46 and 123 each had a partial write that
  failed and a racing atomic of another stream behind it on the line.
* The poison that a fill with a broken second DAT flit gives a piece reaches
  the home only with that piece's write-back, and the reference kept it
  known when the piece failed (Small seeds 11, 76, 96, 181, 184 and 191). It
  now makes every word unknown whose poison the piece's version changed.
* The stress test put back the stored bits of a flipped row as soon as the
  reference marked its piece failed. A committed piece of a burst that
  answers SLVERR is marked failed at the B, but it still writes its row
  back, and the flipped word must leave the bridge poisoned. In Large seed 1
  the bits were put back before the write-back, which then carried no
  poison. The test now waits until the piece has ended on the mesh. This fix
  came after the Large seeds had started, and Large seed 1 was not run again
  with it.

The Small sweep was then run again on e6f2ceb, which holds the landed RTL and
the testbench with all three fixes, with the same settings. All 200 seeds
passed. The Large sweep has not been run on that state, so Large seeds 108 to
200 have never run with the fence predictions.

Two-bit flips in partial writes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The two-bit flips of ``FLIP2_FILLS`` and the atomic poison rules of the
reference model were run with ``+FLIP2_FILLS=1 +FLIP2_RATE=40
+STRESS_TXNS=500`` on the RTL of 6a6ec9e, with testbenches built with
coverage as ``dv/run_top.sh`` builds them, two simulations at a time on the
shared machine at a load of 13 to 36. Every seed ran without the wall-clock
limit, through ``dv/run_top.sh`` with ``RIM_TOP_TIME_LIMIT=0`` or by
starting the simulation binary with the arguments that the script gives it.
The testbench of 6a6ec9e is the one the earlier runs used. The first fix
below is in the testbench of f8a0341 and both are in that of 7cdd855. The
RTL is the same in all three.

.. list-table::
   :header-rows: 1
   :widths: 10 12 18 10 26 24

   * - Build
     - Seeds
     - Testbench
     - Passed
     - Failed
     - Cycles
   * - Small
     - 1 to 54
     - 6a6ec9e
     - 53
     - 1, seed 43, the first testbench fault below
     - 1,663,524, 27,792 to 34,367 a seed
   * - Small
     - 1 to 75
     - f8a0341
     - 75
     - 0
     - 2,318,069, 26,942 to 34,200 a seed
   * - Large
     - 1 to 10
     - 6a6ec9e
     - 9
     - 1, seed 6, the second testbench fault below
     - 205,333, 19,298 to 22,114 a seed
   * - Small
     - 1 to 36, 43 and 54
     - 7cdd855
     - 38
     - 0
     - 1,169,376, 28,119 to 34,200 a seed
   * - Large
     - 6
     - 1d3ad17, 2c047cf
     - 1
     - 0
     - 20,454 on each

The Large testbench was not built again with the fixes in that round, so
Large seed 6 ran with the second fix later, on 1d3ad17, whose RTL also holds
the order list changes of c04b639. It placed 52 two-bit flips, counted 43
uncorrectable errors, and reached the case of the second fault on eight lines,
where a read of ARID 1 took the line served for a held read of ARID 6. It
passed in 40 s of wall time. It passed again in the same cycles on 2c047cf,
whose testbench adds the held read tests and their reference model rules.
Large seeds 7 to 30 ran later with both fixes, as given under
`Sweeps on cb01c0e`_. A Small
seed placed 53 to 83 two-bit flips and a Large seed 48 to 72, 93% of the
Small flips and 85% of the Large flips in partial writes. At the end of each
seed in which a flipped word had left the bridge since the last reset, the
test found ``RegEccUncorrected`` above zero.

Seeds 7, 8, 9 and 13, which had reached the 600 s wall-clock limit of
``dv/run_top.sh`` in an earlier run on a more loaded machine, pass in 32,162,
29,338, 28,821 and 32,271 cycles, with 145, 148, 255 and 271 s of wall time.
No seed came near the testbench's limit of 150,000 cycles and no watchdog
fired, so none of them hung. The wall time follows the machine's load, not
the cycles. Most of the processor time of a Small run goes to the z3 solver
that Verilator starts for the ``randomize()`` calls of the AXI headers, 20
to 62 s a seed against 6 to 12 s for the simulation itself. A Large seed
took 22 to 30 s in the simulation and 25 to 32 s in z3. The simulation waits
on the solver's pipe 99,000 to 118,000 times in a seed, and on a loaded
machine each of those waits also waits for a free core. A Small seed took 33
to 317 s of wall time and a Large seed 122 to 182 s. With at most 72 s of
processor time in any seed, 500 bursts fit the 600 s limit on a machine
without other load, which was not available to measure, so the limit does
not grow with these plusargs. ``dv/run_top.sh`` now gives the last cycle of
a run that its limit stops.

The runs found two testbench faults and no design fault.

* Small seed 43 failed on the testbench of 6a6ec9e with ``B OKAY for write
  260 (id 6, stream 2, addr 0x420010fd, len 45, size 2, INCR, ORDER_ORDERED),
  expected SLVERR (failed piece)``. The retry timeout injection had made
  home 1 refuse its next request, the ReadUnique of tag 0xb0, and expected
  that piece to time out before its CreditGrant came 2,000 cycles later.
  Home 1 still owed the grant of an earlier refusal, tag 0xbc, whose piece
  belonged to a fenced stream and had failed and left its retry wait. The
  bridge gave that grant to the tracker that had waited longest on the home,
  as the coherent-port chapter gives under retry and credit grants, which
  was now tag 0xb0, and the piece went again with ``credited`` set 18 cycles
  after its RetryAck and completed. The test now stops random refusals at
  the chosen home at once and forces the refusal only when the home owes no
  CreditGrant and keeps none unspent. In Small seeds 1 to 75 of f8a0341,
  39 of 251 injections waited for that, for up to 405 cycles. Seed 43
  passes with the fix, and 23 of Small seeds 1 to 54 ran another stimulus
  with it.
* Large seed 6 failed on the testbench of 6a6ec9e with ``R beat 26 of read
  182 (id 6, stream 3, addr 0x43002260, len 56, size 4, INCR,
  ORDER_ORDERED) carries line 0x43002400 (home 2) before its home sent the
  line``. Read 182 was held, and a later read of ARID 1 passed it on line
  0x43002400, where a second read of ARID 6 also waited behind read 182.
  The first ReadOnce of the line was the passing read's, and at its R beat
  the reference model moved the line served for read 182 to it and gave read
  182 the passing read's place among the line's pieces, behind the second
  read of ARID 6. The home model then took the next ReadOnce, which was read
  182's, as the second read's. The bridge requests the line for the reads of
  one ARID in their order, so the reference model now moves the held read
  ahead of a later read of its own ARID that has not made its request.
  test_read_passes_held_read passes with the fix. It has no second read of
  the held ARID, so test_held_read_same_id_passed, under read order tests
  above, now sends that case on purpose. Small seeds
  10, 14 and 54, the Small seeds in which a read took the line of a held
  read, pass on 7cdd855. They pass again on the testbench that adds the
  held read tests, in 30,244, 29,814 and 29,970 cycles.

On 7cdd855 the stress seeds of the Small list also pass without these
plusargs (test_random_stress seeds 91 and 92, test_random_stress_short
seeds 35 and 135), and so does test_read_passes_held_read at its seed 40.
The rest of the Small list and every test of the Large list have not been
run on f8a0341 or 7cdd855.

Sweeps on 6a6ec9e
^^^^^^^^^^^^^^^^^

These sweeps ran on 6a6ec9e, the main branch with the tracker groups, the
grouped request pickers and the atomics' poison rules in the reference model.
The testbenches were built once per build without coverage and reused
(``RIM_TOP_SKIP_BUILD=1``), and every run had two simulations at a time on the
shared machine, loaded to about 25. The stress seeds carry on from the last
sweeps.

.. code-block:: sh

   RIM_COVERAGE=0 RIM_TOP_SKIP_BUILD=1 make regress SEEDS=160 FIRST_SEED=261 \
     BUILDS=small PLUSARGS=+STRESS_TXNS=60
   RIM_COVERAGE=0 RIM_TOP_SKIP_BUILD=1 make regress SEEDS=40 FIRST_SEED=261 \
     BUILDS=large PLUSARGS=+STRESS_TXNS=120

.. list-table::
   :header-rows: 1
   :widths: 10 14 10 24 10 32

   * - Build
     - Seeds
     - Bursts
     - Cycles
     - Passed
     - Failed
   * - Small
     - 261 to 420
     - 60
     - 898,362, a mean of 5,615 and at most 12,126
     - 160
     - none
   * - Large
     - 261 to 300
     - 120
     - 270,595 in the 39 seeds that passed, a mean of 6,938
     - 39
     - seed 288, a testbench fault, now fixed

No seed reached the wall-clock limit. The longest Small seed took 37 s and the
longest Large seed 63 s. The Small seeds held 128 link errors, 26 hardware
resets, 47 NDERR, 310 request and write-back timeouts, 552 credit
starvations, 1,022 one-bit and 67 two-bit flips and 541 atomics, 133 of them
raced, with 1,302 answers that carried SLVERR. The 39 Large seeds that passed
held 42 link errors, 5 hardware resets, 30 NDERR, 124 timeouts, 158
starvations, 427 one-bit and 68 two-bit flips and 281 atomics, 72 of them
raced.

Large seed 288 stopped at the first clock edge, in reset, on the rim_axi_in
assertion "a ready is high in reset". The fault depends on the random initial
values alone, which stop test_smoke_write the same way. Of the initial values of
seeds 1 to 400 under test_smoke_write, only 288 stops in the Large build and
none in the Small build. The cause is a testbench fault, given with the
others under `Random initial values`_. Simulation clears a flop with an
asynchronous reset only on a falling edge of its reset, and the output of the
reset synchronizer in ``rim_top`` started at a random 0 and got no edge from
the first assertion of ``rst_n``. Every flop behind it then kept its random
value until the first clock edge, at which the bound checkers already
sample. A copy of the Small testbench that printed ``intake_alive_q`` of
rim_axi_in 2 ns after the assertion, for the initial values of seeds 1 to 40,
showed it still at 1 in 7 seeds, all of them among the 19 whose synchronizer
output started at 0. With the fix it reads 0 in all 40. Run again on the
testbench before the fix with ``+verilator+error+limit+30``, so that the
assertion did not stop it, seed 288 passed its 120 bursts in 6,802 cycles
with no other error. The Large testbench was then built with both fixes of this
section. On it seed 288 passes its 120 bursts in the same 6,802 cycles, and
test_smoke_write passes with the initial values of each of seeds 1 to 400.
Large seeds 261 to 300 ran again on it at 120 bursts, two at a time, and all
40 passed, in 277,397 cycles, the other 39 seeds in the same cycles as
before.

With the fix, the Small top-level list of 89 tests passed, on a testbench
built without coverage, and ``make regress`` then ran Small seeds 421 to 520
at 60 bursts on that testbench. All 100 passed, in 559,401 cycles, with 71
link errors, 14 hardware resets, 44 NDERR, 212 timeouts, 695 one-bit and 42
two-bit flips and 357 atomics, 108 of them raced. Large seeds 301 to 340 ran
at 120 bursts on the Large testbench before the fix, and all 40 passed, in
290,019 cycles, with 32 link errors, 7 hardware resets, 33 NDERR, 132
timeouts, 483 one-bit and 67 two-bit flips and 269 atomics, 69 of them
raced.

Small seeds 521 to 620 then ran at 60 bursts on the fixed Small testbench.
99 passed, in 534,370 cycles, and seed 600 stopped on the cycle watchdog at
150,000 cycles, with every accepted transaction answered and 28 of its 60
bursts still to generate. An NDERR on a CompDBIDResp at cycle 1,315 started a
drain, and the parity error that the test injected at cycle 1,327, on the
second flit of a CompData, came during that drain. The errors chapter does
not restart a drain in progress, so one link reset at cycle 2,357 ended both,
and the link was up again at cycle 3,019. The test then took the parity error
for a new link error and waited, with every stream held, for a second link
reset that never came. Nothing was outstanding, so its own 20,000-cycle watch
did not fire. This was a testbench fault. test_random_stress now folds a
parity error or a bad CompDBIDResp seen before the link reset of the drain in
progress into that drain. With the fix, seed 600 passes in 5,516 cycles at 60
bursts and in 32,587 cycles at the default 500. With the fix, Small seeds
521 to 620 ran again and all 100 passed, in 539,886 cycles. The other 99
seeds took the same cycles as before it. The Small list's test_random_stress
seeds 91 and 92 and test_random_stress_short seeds 35 and 135 pass with it.
Small seeds 621 to 720 then ran at 60 bursts on the same testbench, and all
100 passed, in 523,700 cycles, with 60 link errors, 21 hardware resets, 31
NDERR, 193 timeouts, 635 one-bit and 42 two-bit flips and 372 atomics, 96 of
them raced.

The other random tests of the lists ran on new seeds with their own settings,
through ``dv/run_top.sh`` with one ``test:seed`` argument per run, on the same
two testbenches, before the fix. Large seeds 1006 to 1015 were added once
seeds 1001 to 1005 had passed. test_throughput_snooped ran in the Large build
only, because its target is defined for the Large build and the test fails
the Small build by design. Every run passed.

.. list-table::
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Test
     - Small seeds 1001 to 1020
     - Small cycles
     - Large seeds 1001 to 1015
     - Large cycles
   * - test_random_writes
     - 20 pass
     - 180,419
     - 15 pass
     - 168,478
   * - test_random_mixed
     - 20 pass
     - 168,183
     - 15 pass
     - 135,345
   * - test_reset_midtraffic
     - 20 pass
     - 76,377
     - 15 pass
     - 52,114
   * - test_reset_atomics
     - 20 pass
     - 78,283
     - 15 pass
     - 54,787
   * - test_link_parity
     - 20 pass
     - 185,317
     - 15 pass
     - 102,942
   * - test_throughput_ordered
     - 20 pass
     - 148,351
     - 15 pass
     - 49,356
   * - test_throughput_snooped
     - not run
     - none
     - 15 pass
     - 51,461
   * - test_fill_snoop_bank_conflict
     - 20 pass
     - 54,316
     - 15 pass
     - 28,319

The Small test_throughput_ordered measured 0.424 lines per cycle in 15 seeds
and 0.423 in 5. In the Large build test_throughput_ordered measured 0.995 to
0.999 lines per cycle against its target of 0.90, and
test_throughput_snooped 0.944 to 0.958 against 0.70, with 138 to 174 snoops
per run.

Sweeps on cb01c0e
^^^^^^^^^^^^^^^^^

These sweeps ran on cb01c0e of the main branch. Each build's testbench was built once without
coverage and reused, and every seed ran through ``dv/run_top.sh`` with one
``test:seed`` argument and the script's 600 s wall-clock limit, one Large and
one Small simulation at a time. Once the Large runs had ended, a second Small
simulation at a time was started with the arguments that the script gives
the simulation binary. No seed reached the wall-clock limit. The longest
Large seed took 81 s and the longest Small seed 60 s.

.. code-block:: sh

   RIM_COVERAGE=0 RIM_TOP_SKIP_BUILD=1 RIM_TOP_JOBS=1 \
     RIM_TOP_PLUSARGS="+FLIP2_FILLS=1 +FLIP2_RATE=40 +STRESS_TXNS=500" \
     dv/run_top.sh large test_random_stress:7
   RIM_COVERAGE=0 RIM_TOP_SKIP_BUILD=1 RIM_TOP_JOBS=1 \
     dv/run_top.sh small test_link_parity:1021

The seeds of test_random_stress carry on from the earlier sweeps. The
two-bit flip seeds use the plusargs and the 500 bursts of the runs under
`Two-bit flips in partial writes`_.

.. list-table::
   :header-rows: 1
   :widths: 9 12 25 28 9 17

   * - Build
     - Seeds
     - Plusargs
     - Cycles
     - Passed
     - Failed
   * - Large
     - 7 to 30
     - ``+FLIP2_FILLS=1 +FLIP2_RATE=40 +STRESS_TXNS=500``
     - 503,641, 17,440 to 24,394 a seed
     - 24
     - none
   * - Small
     - 55 to 120
     - ``+FLIP2_FILLS=1 +FLIP2_RATE=40 +STRESS_TXNS=500``
     - 2,047,879, 26,942 to 35,319 a seed
     - 66
     - none
   * - Large
     - 341 to 380
     - ``+STRESS_TXNS=120``
     - 284,359, a mean of 7,108
     - 40
     - none
   * - Small
     - 721 to 900
     - ``+STRESS_TXNS=60``
     - 947,989 in the 179 seeds that passed, a mean of 5,296
     - 179
     - seed 851, a testbench fault, now fixed

The Large two-bit flip seeds placed 46 to 77 two-bit flips each, 1,475 in
all, 1,244 of them in partial writes and 1,330 found by a read that left the
bridge. They also held 33 link errors, 4 hardware resets, 61 NDERR, 370
request and write-back timeouts and 770 atomics, 220 of them raced. The Small
two-bit flip seeds placed 53 to 82 each, 4,375 in all, 4,069 in partial
writes and 3,889 found by a read that left the bridge, with 97 link errors,
13 hardware resets, 200 NDERR, 1,539 timeouts and 1,996 atomics, 520 of them
raced. Every seed in which a flipped word had left the bridge since the last
reset found ``RegEccUncorrected`` above zero. Only 2 of the 40 Large seeds
at 120 bursts drew a hardware reset.

The other random tests of the lists ran with their own settings. The Large
runs and the first 21 Small runs used the testbench of cb01c0e, and the
other Small runs the testbench with the first fix below. In those Small runs
test_link_parity seed 1051 failed on the second fault below, and the other
239 passed. With both fixes every Small run was made again, and the table
gives those runs. Each seed that had passed before took the same cycles.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Test
     - Small seeds 1021 to 1060
     - Small cycles
     - Large seeds 1016 to 1030
     - Large cycles
   * - test_random_writes
     - 40 pass
     - 374,362
     - 15 pass
     - 169,627
   * - test_random_mixed
     - 40 pass
     - 340,388
     - 15 pass
     - 134,401
   * - test_reset_midtraffic
     - 40 pass
     - 157,001
     - 15 pass
     - 53,044
   * - test_reset_atomics
     - 40 pass
     - 158,489
     - 15 pass
     - 52,172
   * - test_link_parity
     - 40 pass
     - 373,258
     - 15 pass
     - 101,647
   * - test_random_stress_short
     - 40 pass
     - 223,003
     - 15 pass
     - 73,320

No design fault was found. The runs found two testbench faults, both in the
way the reference model follows a read that passes a held read, and both are
fixed.

* Small seed 851 of test_random_stress at 60 bursts failed with ``R beat 0
  of read 49 (id 0, stream 7, addr 0x2470011f7, len 7, size 2, INCR,
  ORDER_ORDERED) carries line 0x2470011c0 (home 1) before its home sent the
  line``. Read 49 was held aside behind a write of its stream, and a read of
  ARID 2 accepted after it waited as well. A later read of ARID 4 passed both
  on lines 0x2470011c0 and 0x247001200 and took the first ReadOnce of each.
  At that read's R beat the reference model put read 49 in the passing
  read's place, behind the read of ARID 2, and moved it ahead only of later
  reads of its own ARID. A held read keeps its place among the held reads of
  its stream, so the bridge requested each line for read 49 next, and the
  home model took that ReadOnce as the ARID 2 read's. The fix moved the held read ahead of every later read of its own ARID or its
  own stream that has not made its request. Seed 851 passes in the same
  4,787 cycles.
* Small seed 1051 of test_link_parity failed with ``R beat 0 of read 51 (id
  0, stream 2, addr 0x4200244b, len 47, size 4, INCR, ORDER_ORDERED) carries
  line 0x42002440 (home 2) before its home sent the line``. Read 46 (ARID 1)
  was held aside, and read 51 passed it and sent one ReadOnce for each of
  its 12 lines, six of which read 46 also touches. The home model took those
  six as read 46's. The parity error then started a drain, which failed read
  46 because it had sent no ReadOnce, and read 51 completed with OKAY, as
  the errors chapter gives under link drain and reset. The reference model
  had dropped the lines served for read 46 when that read failed, and the
  link reset had marked the pieces of read 51 failed, so no OKAY beat of
  read 51 found its line. The fix kept the line served for a failed read
  until a read claims it, and looked for it for any piece without data at
  an OKAY beat. Seed 1051 passes in 9,700 cycles, with each
  of the six lines moved to read 51 and its data matching.

Both fixes were made on the reference model of cb01c0e. The shared-line
reference model, which rewrote the same part of the model, was kept where
the two met, and on it both seeds pass again (Small test_random_stress seed
851 at 60 bursts and test_link_parity seed 1051).

With both fixes the Small list of 122 tests passed, and so did Small seeds
96 (with the two-bit flip plusargs) and 828 of test_random_stress, the other
stress seeds of these sweeps in which a read took the line of a held read.
In the table, Small seed 1045 of test_random_mixed and seed 1057 of
test_reset_midtraffic also reach that case. The Large testbench was then
built again with both fixes, and on it the Large list of 158 tests passed,
as did Large seed 1020 of test_random_mixed, the one Large run of these
sweeps in which a read took the line of a held read. ``dv/regress.sh`` then
ran Large seeds 7 to 30 again on it with the two-bit flip plusargs, and all
24 passed in the same cycles as before. The Large seeds 341 to 380 and the
other Large runs of the table were not run again with the fixes.

Sweeps on the grant register
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

These sweeps ran on a merge of the grant register of rim_order (e1800b1)
with the ready promise of rim_trk (b86cc1a), in which a snooped tracker's ready
bits drop one cycle before its snoop is decided and the drain eviction of a
ready tracker waits one cycle (see ready bits in :doc:`spec_trackers`). They
aim at the places where that timing can break: snoops that meet commits,
drains and link resets that meet grants, fences, lost lines, the start grants
of atomics, relaxed and ID-ordered grants and tracker reuse.

Each build's testbench was built once without coverage and reused, and two
simulations ran at a time on the shared machine. The Large runs went through
``dv/run_top.sh`` with ``RIM_TOP_SKIP_BUILD=1``. The Small runs started the
simulation binary once per seed with the arguments that ``dv/run_top.sh``
passes, and each was judged by its ``RESULT PASS`` line.

.. code-block:: sh

   RIM_COVERAGE=0 RIM_TOP_SKIP_BUILD=1 RIM_TOP_PLUSARGS=+STRESS_TXNS=120 \
     dv/run_top.sh large test_random_stress:1 test_random_stress:2 ...
   build/tb_small/obj/Vrim_tb_top +TEST=test_random_stress +SEED=<seed> \
     +verilator+seed+<seed> +verilator+rand+reset+2 +STRESS_TXNS=60

The first runs used the testbench of that merge.

.. list-table::
   :header-rows: 1
   :widths: 8 26 14 28 8 16

   * - Build
     - Test and plusargs
     - Seeds
     - Cycles
     - Passed
     - Failed
   * - Large
     - test_random_stress, ``+STRESS_TXNS=120``
     - 1 to 40
     - 250,910 in the 39 seeds that passed, a mean of 6,434 and at most 8,274
     - 39
     - seed 1, a testbench fault, now fixed
   * - Small
     - test_random_stress, ``+STRESS_TXNS=60``
     - 1 to 100
     - 545,968, a mean of 5,460 and at most 10,542
     - 100
     - none
   * - Large
     - test_throughput_snooped
     - 3001 to 3010
     - 35,217
     - 10
     - none
   * - Large
     - test_fence_target
     - 3001 to 3010
     - 59,359
     - 10
     - none
   * - Large
     - test_random_stress_short, test_reset_midtraffic, test_link_parity
     - 3001 to 3010 each
     - 43,511, 34,235 and 69,869
     - 30
     - none
   * - Small
     - test_random_stress_short, test_reset_midtraffic, test_link_parity
     - 3001 to 3020 each
     - 108,069, 76,141 and 190,991
     - 60
     - none

test_throughput_snooped measured 0.947 to 0.959 lines per cycle in eight
seeds, against its target of 0.70. Seed 3001 measured 0.885 with 32 grants
more than lines, and seed 3007 measured 0.755 with 91 grants more than lines,
so each line that a snoop took from a waiting write cost the stream eight to
nine cycles there. The sweeps on 6a6ec9e measured no rate below 0.944 for
this test, and this sweep did not run the same seeds on the RTL before the
merge. test_fence_target set the fence at most 6 cycles after the NDERR,
against its bound of 32, and reached 0.998 to 1.005 of the rate without a
fence after the clear.

Large seed 1 stopped at cycle 3,690 on the home model's check "REQ_READ_UNIQUE
tag 0x2fc for line 0x43003200 while the tag is busy with line 0x460006c0". An
NDERR at cycle 2,534 had fenced stream 6. The first piece of an ordered write
of stream 6 behind it got line 0x460006c0 with tag 0x2fc at cycle 3,013 and
sent CompAck. It failed at the fence while the mesh gave no REQ credits,
like the burst's other pieces, whose Evicts left once the credits came back
at cycle 3,107. A CPU load snooped the line at
cycle 3,062, and the bridge answered SnpResp at cycle 3,070 and sent nothing
more for the piece, as the tracker chapter gives for a snoop of a failed
piece under commit. The home model finished such a tag only if the reference
already knew of the failure, which came here with the burst's SLVERR at cycle
4,018, so it still held the tag when the tracker used it again for another
line. This was a testbench fault. The home model now fails and finishes a
piece whose line a snoop released once its tag comes back on another line,
and the burst must still answer SLVERR. A copy of the testbench of that merge
with that fix and notes on every grant, snoop and CompAck showed this
sequence, and seed 1 passed on it in 4,661 cycles.

Both builds then ran again on the testbench with this fix and the fix of the
CPU accesses given below. Large seeds 1 to 40 at 120 bursts all passed, in
230,977 cycles, a mean of 5,774 and at most 7,936, seed 1 in 4,593. Small
seeds 1 to 100 at 60 bursts all passed in 447,415 cycles, the same cycles as
with the CPU fix alone, and Small seeds 101 to 300 at 60 bursts, run with the
CPU fix alone, all passed in 919,289 cycles, a mean of 4,596 and at most
6,916.

The Small knob sweeps ran test_random_stress at 60 bursts with the knobs of
the table. ``CPU_SNOOP_PCT`` overrides the 5% of held lines that the test
snoops. The default Small seeds 1 to 100 got 69 snoops a seed, the seeds at
60% got 197 and the seeds at 100% with ``CPU_LOAD_PCT=10`` and
``CPU_STORE_PCT=5`` got 418.

.. list-table::
   :header-rows: 1
   :widths: 44 14 22 8 12

   * - Plusargs besides ``+STRESS_TXNS=60``
     - Seeds
     - Cycles
     - Passed
     - Failed
   * - ``+CPU_SNOOP_PCT=60``
     - 4001 to 4060
     - 336,072
     - 60
     - none
   * - ``+CPU_SNOOP_PCT=100 +CPU_LOAD_PCT=10 +CPU_STORE_PCT=5``
     - 4101 to 4140
     - 311,998 in the 34 seeds that passed
     - 34
     - 6, a testbench fault, now fixed
   * - ``+PCT_RELAXED=40 +PCT_ID_ORDERED=40``
     - 5001 to 5040
     - 206,004
     - 40
     - none
   * - ``+PCT_ATOMIC=30 +PCT_ATOMIC_RACE=70``
     - 6001 to 6040
     - 177,371
     - 40
     - none
   * - ``+PCT_PARITY=80 +PCT_DBID_ERROR=50 +PCT_RESET=50 +NDERR_RATE=20``
     - 7001 to 7040
     - 250,383
     - 40
     - none
   * - ``+OWN_SPREAD=200``
     - 8001 to 8040
     - 235,957
     - 40
     - none
   * - ``+OWN_LATENCY=5 +OWN_SPREAD=10``
     - 8101 to 8140
     - 214,835
     - 40
     - none
   * - ``+CPU_SNOOP_PCT=80 +PCT_RELAXED=30 +PCT_ID_ORDERED=30 +PCT_ATOMIC=15``
     - 9001 to 9040
     - 227,029
     - 40
     - none

Seeds 4105, 4106, 4118, 4124, 4130 and 4139 answered every transaction and
then stopped on the test's own limit of 20,000 cycles after the last burst
was generated. The test ends only in a cycle in which every CPU agent is
idle, and at these CPU rates the agents started new loads faster than they
finished them. test_random_stress now starts no new CPU access once the last
burst is generated. On the testbench with that fix, the six seeds pass in
32,055 cycles, Small seeds 1 to 100 pass again in 447,415 cycles, a mean of
4,474, and seeds 4141 to 4200 at the same CPU rates pass in 299,495.

The Small build also ran 20 directed tests on seeds 3101 to 3110, and all 200
runs passed. They were test_snoop_uncommitted_waiting,
test_grant_after_realloc, test_relaxed_reuse, test_retry_grant_oldest,
test_grant_before_retry, test_snoop_after_compdbidresp,
test_partial_snoop_after_compack, test_atomic_escalated_contended,
test_escalated_write_order, test_drain_fences_stream, test_fence_target,
test_atomics, test_reset_atomics, test_random_writes, test_random_mixed,
test_nderr_slow_head, test_small_four_data_snoops,
test_snoop_at_writeback_issue, test_small_snoop_at_first_writeback_flit and
test_timeout_generations. The seed changes little in most of them. The run
lengths of a test's ten seeds differ by less than 3%, except in
test_reset_atomics, test_random_writes and test_random_mixed, so these runs
add little to the runs of the lists.

Grants with their RetryAck
^^^^^^^^^^^^^^^^^^^^^^^^^^

test_random_stress_short ran with ``+PCT_GRANT_WITH_RETRY=50``, which makes
the homes send each CreditGrant in its RetryAck's flit or up to two cycles
after it on half of their refusals.

.. code-block:: sh

   RIM_TOP_JOBS=2 RIM_TOP_PLUSARGS=+PCT_GRANT_WITH_RETRY=50 \
     dv/run_top.sh small test_random_stress_short:35 ...

Small seeds 35, 135 and 167 failed at first on a testbench fault. The retry
timeout injection refuses one request of a home and sets a grant delay of
2,000 cycles for it, so that the refused piece times out. The home model drew
the short delay of the knob before it looked at that setting, so the grant
came two cycles after the RetryAck, and the bridge resent the request
credited and performed it, as the retry rules of :doc:`spec_coherent_port`
require. The read of Small seed 35 and writes of the stream held for the
timeout in seeds 135 and 167 then answered OKAY, where the test had predicted
SLVERR. Small seeds 32 and 106 and Large seeds 32, 35, 106, 135, 167 and 183
passed before the fix. A grant delay that a test sets for a home now comes before the random delays.
Without the knob the home model draws the same values as before.

With that fix these runs pass on both builds.

.. list-table::
   :header-rows: 1
   :widths: 10 50 40

   * - Build
     - Test
     - Seeds
   * - Small
     - test_random_stress_short
     - 32, 35, 106, 135, 167
   * - Small
     - test_random_writes, test_random_mixed
     - 10 and 11, 15 and 16
   * - Large
     - test_random_stress_short
     - 32, 35, 106, 167
   * - Large
     - test_random_writes, test_random_mixed
     - 10 and 11, 15 and 16

A sweep then ran test_random_stress_short and test_random_mixed with both
knobs on. ``+PCT_GRANT_WITH_RETRY=30`` sends the grant with its RetryAck on
30% of refusals, and ``+PCT_REVISIT_READ=10`` reshapes 10% of random reads
into WRAP reads that come back to their start line.

.. code-block:: sh

   RIM_TOP_PLUSARGS="+PCT_GRANT_WITH_RETRY=30 +PCT_REVISIT_READ=10" \
     dv/run_top.sh small test_random_stress_short:2001 test_random_mixed:2001 ...

The start line of a test names both shares, and its summary counts the
grants sent with their RetryAck and the reshaped reads. Every run had grants
with their RetryAck, 567 in the Small runs and 286 in the Large runs. The
Small runs sent 151 reshaped reads and the Large runs 75, and each of the 180
such reads of test_random_mixed returned OKAY with a ReadOnce per visit.

.. list-table::
   :header-rows: 1
   :widths: 10 45 25 20

   * - Build
     - Tests
     - Seeds
     - Passed
   * - Small
     - test_random_stress_short, test_random_mixed
     - 2001 to 2030
     - 60 of 60
   * - Large
     - test_random_stress_short, test_random_mixed
     - 2001 to 2012
     - 24 of 24

Small seed 2006 of test_random_mixed failed at first on a testbench fault,
also with both knobs off. Its 45 random reads drew no WRAP read back to its
start line, so the test's set-up check failed. When the draws give none, the
test now reshapes further reads until one comes back, and seeds that drew one
keep their traffic. Seed 2006 passes with that fix. The sweep found no design
fault.

Sweeps of the second DAT flit
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

These sweeps ran after the header of a Small-build second DAT flit with bad
parity stopped counting (08f5dcb). The runs on 08f5dcb used the testbench
of the commit before it, whose mesh model breaks parity by inverting parity
bit 0, so they leave every header intact and show only that nothing else
moved. The runs on 68597bc use the later testbench.

.. list-table::
   :header-rows: 1
   :widths: 12 34 26 28

   * - RTL
     - Tests
     - Seeds and plusargs
     - Result
   * - 08f5dcb
     - the link, parity, drain, reset, fill, poison and stress tests of both
       lists, 40 tests in all
     - the listed seed and seeds 1 to 6
     - Small 281 of 281, Large 284 of 284, and the same logs line for line
       as on 70a4960
   * - 08f5dcb
     - test_random_stress, test_random_stress_short
     - seeds 1 to 6, ``+PCT_PARITY=100``
     - 12 of 12 in each build
   * - 08f5dcb
     - test_link_parity, Small
     - 22001 to 22250
     - 249 of 250, seed 22174 failed on the reference fault below
   * - 08f5dcb
     - test_link_parity, Small
     - 23001 to 23060, ``+PARITY_ERROR_FLIT=151``
     - 60 of 60
   * - 08f5dcb
     - test_random_stress, Small
     - 20001 to 20100 with ``+PCT_PARITY=100``, and 21001 to 21100 with
       ``+STRESS_TXNS=60`` as well
     - 200 of 200
   * - 68597bc
     - test_link_parity, Small
     - 2001 to 2060, ``+PARITY_FLIP_PAYLOAD=1``
     - 60 of 60
   * - 68597bc
     - test_random_stress, Small
     - 24001 to 24040, ``+PARITY_FLIP_PAYLOAD=1 +PCT_PARITY=100
       +STRESS_TXNS=60``
     - 40 of 40

In the runs on 08f5dcb, 181 broke a second DAT flit, 108 of a read and 84
of a partial write's fill. In the last row, 11 runs broke a second DAT flit
with a payload bit.

Small test_link_parity seed 2042 with ``+PARITY_FLIP_PAYLOAD=1`` and seed
22174 without it failed at first on a fault of the reference model. The
link reset marks every piece still unfinished on the mesh as failed, and
the model then refused to give a failed read the line served for another
read of its stream. A read whose ReadOnce finished before the drain answers
OKAY after the reset, as the errors chapter gives, so its beats were
reported as data that the home had not sent. The bridge, which now ends
the drain at once instead of at its timeout, reached that case in seed
2042. Both seeds pass on the fixed model, and so do 15 Small and 14 Large
tests of the held-read, parity and stress lists at their seeds.

Mutants
-------

The mutant table in ``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs,
one-line faults drawn with ``shuf`` by ``dv/mutants/draw_mutants.py`` from the
unit RTL, with the operator picked from a fixed list. ``make mutants`` applies
each fault to a copy of the tree in ``build/mutants`` and runs the unit test
named in its row, which must fail. Once the test has run, the copy is
removed and only its log stays, in ``build/mutants/<row>/mutant.log``. The
test stops at its first failing case, and each mutant has 30 minutes of
wall-clock time. A build error or a
wall-clock time-out counts as no kill, while the cycle watchdog of a
testbench does. Row M25 left the table when its line was removed as dead
code, because no response can reach an Evict's cancel flag once a RetryAck
to an Evict is a link protocol violation, and row M31 was drawn in its place
from the data lines of rim_trk. Row M31 left in turn when its statement, which
marked a read as failed in the step that sends it to ``TRK_READ_DATA`` or
``TRK_DONE``, was removed as redundant, because nothing reads that flag in
those states. Row M32 was drawn in its place, again from the data lines of
rim_trk. A new row takes the id after the highest one the table has ever
held, so no id is used twice. The product RTL is never changed. The mutant builds leave out
coverage (``RIM_COVERAGE=0``), which only slows them. The rows of rim_link were drawn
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

Edits above a drawn line move it. The runner applies a fault only at the
line that the table gives, and a row whose line no longer holds the drawn
text fails without a verdict, since another line with the same text may be
another statement. After an edit you bring the line numbers up to date with
the generator, which follows each row's line through ``git diff`` from the
commit that gave the row its number, and takes out a row whose line is gone.

.. code-block:: sh

   python3 dv/mutants/draw_mutants.py --renumber

A row that leaves is replaced by a new draw of the same unit and class, for
example as follows for a data row of rim_trk.

.. code-block:: sh

   python3 dv/mutants/draw_mutants.py --units trk=test-trk_snp-small --count 1 --kind data

A surviving mutant is either killed by a new test, proved equivalent to the
design, or named in ``dv/mutants/known_survivors.txt`` and in
:doc:`known_issues`. ``dv/mutants/prove_equivalent.py`` applies a row to a copy
of its file and proves the module with and without it equivalent with eqy. A
proved row carries the proof as its waiver, and the table waives at most two
rows. Both proofs were run on the Small build, and both were run again after
the named AWATOP fields and window widths changed rim_atom_pkg and
rim_order_streams. The M16 proof was run again on the rim_order_streams of
7ff63f1, which takes the lead stream's heads from its window registers. The
Large build has not been proved.

.. code-block:: sh

   python3 dv/mutants/prove_equivalent.py --row M16 --top rim_order_streams \
       rtl/order/rim_order_pkg.sv rtl/order/rim_order_pick2.sv rtl/order/rim_order_streams.sv
   python3 dv/mutants/prove_equivalent.py --row M21 --top rim_atom \
       rtl/common/rim_ram_1r1w.sv rtl/common/rim_arb_rr.sv rtl/atom/rim_atom.f

Formal proofs
-------------

``make formal`` proves the ordering, ownership, bookkeeping and snoop-bound
properties of five units with SymbiYosys. Each proof instantiates one unit in a
harness under ``dv/formal``, drives every input freely under the assumptions
that the specification gives for it, and checks the properties at every cycle
from reset. The target runs two proofs at a time and prints one line per proof
with its result, mode, engine and time. A proof fails the target when it fails,
ends undecided or runs past 600 seconds. Work folders and logs are placed in
``build/formal``, and you run single proofs by name as follows.

.. code-block:: sh

   python3 dv/formal/run_formal.py snp_bound trk_alloc

The target needs ``sby`` and Yosys with ``read_slang`` on the path, the
``yices-smt2`` solver for the induction proofs and the ``bitwuzla`` solver for
``order_trackers4``. A missing tool fails the run.

Formal configuration
~~~~~~~~~~~~~~~~~~~~

The unit proofs read a configuration package of their own from
``dv/formal/cfg`` in place of the build's. The RTL elaborates with two trackers
and two streams, and one stream is refused because the stream field would have
no bits. Most proofs use four trackers, so that the shared pool exists, a
chain can hold three trackers and an entry can stand between the two tagged
ones.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Parameter
     - ``cfg/trackers4``
     - ``cfg/trackers2``
   * - ``NumTrackers``
     - 4
     - 2
   * - ``ReservedReadTrackers``, ``ReservedWriteTrackers``
     - 1, 1
     - 1, 1
   * - ``NumStreams``
     - 2
     - 2
   * - ``NumWriteBursts``, ``NumReadBursts``
     - 4, 4
     - 4, 4
   * - ``DataWidth``
     - 256
     - 256

The common blocks take their sizes as parameters, and each of their proofs
names its size.

How the harnesses are written
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Yosys takes an immediate assertion or a clocked ``assert property`` of one
expression, and no implication or sequence, so every property is written as
one Boolean expression (``!a || b``). Each harness starts in reset and may
reset again in any cycle.

Nothing lost or duplicated is shown by following one tagged item. The tag is
an unreset register that only holds itself, so the solver picks its value once
and the proof covers every value. The environment passes the tag value at most
once between resets, and the harness follows that item from its entry to its
exit with a small counter. A data path that never looks at its data is proved
with one data bit, because the tagged item is then the only one that carries
its value. The order proofs follow two tagged trackers, which covers every pair.

The proofs decide wherever the engines allow. ``abc pdr`` finds its own
invariants. The ``smtbmc`` k-induction proofs add invariants of their own, which
are asserted and therefore proved with the property. Those invariants name a
few registers inside the unit, listed below. If such a register is renamed,
the harness no longer elaborates and the target fails.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 20 36 16 12

   * - Proof
     - Unit and size
     - Property
     - Engine and result
     - Time
   * - ``fifo_depth3``, ``fifo_depth4``
     - ``rim_fifo``, depth 3 and 4
     - the tagged item leaves at its turn with its data, no pop returns the
       tag value at another turn, and a clear leaves the FIFO empty
     - ``abc pdr``, proved
     - 2 s, 4 s
   * - ``lbuf_queue_depth2``, ``4``, ``8``
     - ``rim_lbuf_queue``, depth 2, 4 and 8
     - the tagged item stays in the occupied entry the pops predict, with its
       live flag following the kills, and no other entry holds the tag value
     - ``abc pdr``, proved
     - 1 s to 3 s
   * - ``trk_alloc``
     - ``rim_trk_alloc``, 4 trackers
     - no tracker is allocated while in service or parked, the read and write
       classes stay within their limits, a free request held without a break
       is granted within ``NumTrackers`` cycles, a piece is refused only when
       its class is full, no tracker has been free since the cycle before, the
       link is in reset or the other class wins, and a write loses to reads
       for at most
       ``WriteStarveLimit`` cycles
     - ``abc pdr``, proved
     - 15 s
   * - ``snp_holder``
     - ``rim_snp``, 4 trackers
     - at most one active unchained tracker holds any line, a chained
       allocation names an active tracker of its own line, and the snoop lock
       names at most one tracker, the one that the snoop of the next cycle
       names
     - ``smtbmc yices``, k-induction, proved at depth 4
     - 11 s
   * - ``snp_bound``
     - ``rim_snp``, 4 trackers
     - every snoop leaves the unit within ``UnitAnswerBound`` counted cycles of
       its arrival, and is answered exactly once
     - ``smtbmc yices``, k-induction, proved at depth 4
     - 3 s
   * - ``order_trackers2``
     - ``rim_order``, 2 trackers
     - an ordered write, atomic or read of a stream is granted only after every
       earlier entry of the stream was committed, released or failed, no entry
       is committed, released or failed twice, and only listed trackers are
       granted
     - ``abc pdr``, proved
     - 140 s
   * - ``order_trackers4``
     - ``rim_order``, 4 trackers
     - the same properties
     - ``smtbmc bitwuzla`` on the memories mapped to flops, bounded, no
       failure within 10 cycles of reset
     - 40 s

The times were measured with ``make formal`` on a shared machine and vary with
its load. The two rim_order rows were measured again with
``dv/formal/run_formal.py`` on those two proofs alone, after rim_order took
its grant register. The whole target took 197 s with two proofs at a time, on a machine
loaded about three and a half times over its eight cores.

The snoop bound counts, as the coherent port chapter does, every cycle after
the snoop arrives at ``rim_snp`` except those in which a SnpResp waits for an
RSP credit. It ends when the link takes the SnpResp or when the row read of the
SnpRespData is issued. The proof gives rim_snp 5 of the cycles of
``SnoopAnswerBound``, which the checker of rim_snp names ``UnitAnswerBound``.
A bound of 4 is not proved. The link register, the row read and
the DAT flits are left to the snoop-bound monitor of the top-level testbench.

Assumptions
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Proof
     - Assumptions on the inputs
   * - ``fifo_*``
     - none beyond the tag rule. Clears are free
   * - ``lbuf_queue_*``
     - a push into a full queue comes only in a cycle that pops it, as the line
       buffer guarantees
   * - ``trk_alloc``
     - only a tracker in service asks to be freed, ``read_in`` gives the class
       of every tracker in service, and only a parked tracker is unparked
   * - ``snp_holder``
     - the lookup and the allocation name one line in one cycle, and the
       chained flag of the allocation is the lookup hit (as rim_trk_alloc
       drives them). A tracker is allocated only while free or in the cycle of
       its free pulse, and never during a link reset, which ends every
       tracker's life. Only an unchained tracker is freed. A chained tracker
       wakes at any cycle after the tracker it waits on has been freed
   * - ``snp_bound``
     - the mesh starts with one SNP credit per snoop queue entry after a reset
       and after a link reset, and sends a snoop only while it holds a credit.
       The home gives every outstanding snoop its own identifier. The line
       buffer offers snoop data to the link only after a row read for it.
       Allocations, chain flags, free pulses and decisions are free
   * - ``order_*``
     - pieces arrive as rim_trk_alloc sends them: a read is ordered and only a
       read may be released at allocation, and two AXI IDs are used. A listed
       tracker is allocated again only after its unlisted pulse. A tracker
       reports commit or start readiness and failures only while listed and
       from the second cycle after its allocation, and reports done only after
       a grant. No piece is allocated during a link reset. Fences, fence clears
       and link resets are free. Burst records are tied off, since no grant
       depends on them

Ports and internal names each proof relies on
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A change to these names or to the meaning of these ports needs the harness to
change with it.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Proof
     - Ports
     - Internal registers
   * - ``fifo_*``
     - every port of ``rim_fifo``
     - none
   * - ``lbuf_queue_*``
     - every port of ``rim_lbuf_queue``
     - none
   * - ``trk_alloc``
     - every port of ``rim_trk_alloc``
     - none
   * - ``snp_holder``
     - ``trk_snp_lookup_valid``, ``trk_snp_lookup_line``,
       ``snp_trk_lookup_hit``, ``snp_trk_lookup_tail``, ``trk_alloc_valid``,
       ``trk_alloc`` (index, line and chained flag), ``trk_snp_chained``,
       ``trk_free_pulse``, ``snp_trk_snoop_lock``, ``snp_trk_snoop``,
       ``link_reset``
     - ``cam_valid_q``, ``cam_tail_q``, ``cam_line_q``
   * - ``snp_bound``
     - ``link_snp_snoop``, ``snp_link_snoop_credit``, ``snp_link_resp``,
       ``link_snp_resp_ready``, ``snp_lbuf_read``, ``lbuf_link_snp_valid``,
       ``link_lbuf_snp_ready``, ``link_reset``, the rest driven freely
     - ``queue_count``, ``snoop_valid_s1_q``, ``snoop_txn_id_s1_q``,
       ``snoop_valid_s2_q``, ``snoop_txn_id_s2_q``, ``resp_count``,
       ``credit_pending_q``, and ``storage_q``, ``read_pointer_q`` and
       ``write_pointer_q`` of the ``rim_fifo`` instances ``u_snoop_queue``
       and ``u_resp_queue``
   * - ``order_*``
     - ``trk_alloc_valid``, ``trk_alloc``, ``trk_order_commit_ready``,
       ``trk_order_start_ready``, ``order_trk_grant``, ``trk_order_done``,
       ``trk_order_fail``, ``order_trk_unlisted_pulse``,
       ``ras_order_fence_set``, ``ras_order_fence_clear``, ``link_reset``
     - none

The same properties in simulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every formal property is also a concurrent assertion in the unit's bound
checker, so it runs in Verilator in every test. Simulation has no tag chosen by
a solver, so the checkers follow every item instead.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Checker
     - Assertions
   * - ``rim_fifo_checker``
     - each pop returns the oldest pushed item, from a shadow queue
   * - ``rim_lbuf_queue_checker``
     - each occupied entry holds the item pushed into it, from a shadow of the
       queue
   * - ``rim_trk_checker``
     - allocation of free trackers only and the class limits (already
       present), free grants only on request and within ``NumTrackers``
       cycles, and the refusal and settling rule of the ``trk_alloc`` proof,
       and the ready promise of the tracker chapter
   * - ``rim_snp_checker``
     - one holder per line, checked at every allocation and wake (already
       present), a lookup hit names an active tail of its line, both
       answer kinds leave within ``UnitAnswerBound`` counted cycles, and the
       snoop lock names the tracker of the next cycle's snoop
   * - ``rim_order_checker``
     - a grant goes only to a listed tracker, an ordered entry or read is
       granted only when no earlier entry of its stream is still waiting, no
       entry is committed, released or failed twice, and the two grant slots
       never name one tracker

Netlist tests
-------------

The netlist tests run after ``make pnr`` on the units that it laid out, which
``NETLIST_UNITS`` selects (default ``ras link``), in the build that
``PNR_BUILD`` selects (default ``small``). Each one runs twice, on the
synthesized netlist (``1_2_yosys.v``) and on the routed netlist
(``6_final.v``), both taken from ``build/pnr``. The runners take the build's
configuration package from the run's design name, for example
``rim_reduced_lbuf_bank``.

``make test-netlist`` builds the unit's own testbench in Verilator around the
netlist instead of the RTL and runs the unit's full test list, from random
initial flop values. The runner reads the testbench, the test list, the run
arguments and the pass line from the recipe of the unit's own test target of
the same build (for example ``test-ras-small``, or ``test-lbuf-small-1`` for a
unit whose target selects the macro models), so the netlist always runs the
list that ``make test-unit`` runs. The testbenches of rim_req, rim_snp,
rim_axi_in and rim_atom run as one test each, with the seed of their unit
run. A unit with no test target of that build has no netlist test, and the
runner fails for it. This holds for rim_lbuf_bank, which is laid out on its
own in the reduced build and has no testbench of its own. The rim_lbuf
testbench flips stored bits through the hierarchy of the RAM wrapper, which a
flat netlist does not keep, so it cannot build around a netlist either. The combinational cells use the stock ASAP7 models of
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
output. In rim_ras every output is checked. In rim_lbuf_bank the fill count
and the error flags of the ECC result are checked as well. The testbenches
are ``dv/netlist/tb_rim_<unit>_reset.sv``, and each includes the same reset
and check sequence from ``dv/netlist/rim_reset_from_x.svh``.

Top-level netlist tests
~~~~~~~~~~~~~~~~~~~~~~~

The whole bridge is far past the size that ``make pnr`` lays out, so its
netlist tests run on the synthesized netlist of the Small ``rim_top`` only.
You make it with ``make synth SYNTH_BUILDS=small SYNTH_UNITS=top
SYNTH_HIERARCHICAL=1``, which leaves
``build/synth/results/asap7/rim_small_top/base/1_2_yosys.v``. ``NETLIST_TOP``
names another netlist file. Both targets fail when the netlist is missing,
and neither runs in CI.

``make test-netlist-top`` builds the top-level testbench in Verilator around
the netlist and runs each test from random initial flop values at its seed of
the default list. ``NETLIST_TOP_TESTS`` replaces the list, for example
``NETLIST_TOP_TESTS="test_escalation:18"``. A test passes with a clean exit
and its ``RESULT PASS`` line, so the reference model, the scoreboard and the
testbench monitors judge the netlist as they judge the RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Seed
   * - ``test_smoke_write``
     - 1
   * - ``test_read_latency``
     - 16
   * - ``test_write_after_reset``
     - 2
   * - ``test_atomics``
     - 20
   * - ``test_write_grant_after_timeout``
     - 106
   * - ``test_write_timeout_ordered``
     - 80
   * - ``test_write_timeout_relaxed``
     - 81
   * - ``test_write_timeout_id_ordered``
     - 82

The last four answer a grant that arrives after its request timed out, with
one CompAck for the late tag. They are in the list because a netlist of older
RTL repeated that CompAck in every cycle, as given below.

Verilator does not finish the netlist when every cell is an instance of a
cell model, as in ``make test-netlist``. It inlines each instance into the
module that holds it, in a time that grows roughly with the square of the
number of cells in that module. A netlist module of 10,368 cells took 3 s in
that step and one of 32,924 cells 33 s, and the largest module of the Small
``rim_top`` of 924e87f, ``rim_trk_array``, holds 85,350 cells. A build of the whole
netlist with the cell models was still in that step after 20 minutes. The
runner therefore writes a copy of the netlist,
``build/netlist/top/rim_top_cells.v``, in which
``dv/netlist/top_cell_models.py`` replaces every standard cell by the function
that its Liberty file gives, on the same nets. A gate becomes one assignment
and a flip-flop one always block with its clock and its asynchronous control.
Writing only the gates this way was not enough. Inlining the remaining
flip-flop instances into the units had not finished after 4 minutes, when the
build was stopped. The register-file macros stay instances of their models in
``rtl/common/models``, and every netlist module stays a module of its own
(a ``no_inline`` line per module), so Verilator never builds one flat
``rim_top``.

Before the build, the runner checks the Liberty logic of every cell that the
netlist uses against the stock cell models in Icarus. A gate gets every input
combination, and a flip-flop 400 random steps in which the clock moves apart
from its other inputs. The stock flip-flops are compiled without their timing
checks, as in the reset test below. A step counts once both outputs are known,
and the build stops on any difference. The netlist ties the set or reset pin of
every flip-flop that has both (``DFFASRHQNx1``) to a tie-high cell, and the
generator refuses a flip-flop with both driven, because an edge-triggered
model follows the Liberty function only for one asynchronous control.

Verilator runs on its own first and the C++ is compiled after it, so the two
never hold memory at the same time. The model is about 170 MB of C++. At
``-O1`` its two largest parts were still compiling after 15 minutes, so it is
compiled without optimization, and the tests run at about 700 cycles per
second. ``NETLIST_OPT`` sets the optimization, for example
``NETLIST_OPT=-O1``.

The netlist build defines ``RIM_NETLIST`` and leaves out everything that
reaches inside the RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Left out
     - Reason
     - Effect
   * - bound checker modules (``rtl/rim_checkers.f``)
     - they bind to RTL modules and signals that synthesis removes
     - no design assertion runs
   * - cover modules (``dv/cover/rim_cover.f``)
     - they bind to the units in the same way
     - no coverage data
   * - line buffer bit flips and the row watch of ``rim_tb_top``
     - they write and read the RAM wrapper's array, which the netlist
       replaces with register-file macros
     - the ECC tests, ``test_fill_uncorrectable_poison`` and
       ``test_random_stress`` cannot run. A test that queues a flip stops
       with a fatal error, so it fails rather than passing untested.

``make test-netlist-top-reset`` starts the netlist in Icarus from unknown
flops, as ``make test-netlist-reset`` does for the units, with
``dv/netlist/tb_rim_top_reset.sv``. It confirms that the control outputs are
unknown before the reset, asserts ``rst_n`` before the first clock edge and
holds it for eight cycles with every input idle. The control outputs are the
ones of the hardware reset table in :doc:`spec_reset`. Each must be low on
every cycle of the reset and of the two synchronizer cycles after the release,
and known on each of the 32 cycles after that. The flit and beat payloads are
registered without a reset, so they are not checked.

The stock flip-flop models read their pins through the delayed nets of their
timing checks, which Icarus drives only with the specify blocks compiled in.
On the whole bridge those blocks take the compiler past the machine's memory,
so the runner copies the stock flop models with each pin wired straight to
its UDP and compiles every cell without timing. The UDPs, and so the handling
of unknown values, are those of the stock models.

The netlist of the last run is the hierarchical Small ``rim_top`` of
924e87f, and its tests ran with the testbench of the same commit. The figures
were taken on the eight-core machine while other builds shared it.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Target
     - Result
     - Build and run
   * - ``make test-netlist-top``
     - 8 of 8 pass. test_read_latency measures 4 cycles from AR to the
       ReadOnce flit and 4 from CompData to the first R beat, as on the RTL.
       test_write_grant_after_timeout sends the CompAck of tag 0x3f once, at
       cycle 931.
     - Verilator 884 s at 3.6 GB, C++ 3,035 s with jobs of up to 2.3 GB each
   * - ``make test-netlist-top-reset``
     - passes. Every control output is low through the reset and the
       synchronizer cycles and known for the 32 cycles after them.
     - built in 264 s and run in 123 s

The other 52 tests of the Small list that flip no line buffer bits have not
been run on the netlist of 924e87f, nor have the shared-line tests, which
joined the list later.

On the netlist of 723f856 those 52 tests passed, among them
test_throughput_ordered at 0.424 lines per cycle and test_fence_target, and
the four late-grant tests failed while they passed on the RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Test and seed
     - Expected, as on the RTL
     - Seen on the netlist of 723f856
   * - test_write_grant_after_timeout 106
     - a write answered with SLVERR at its timeout, its late Comp at cycle
       926, one CompAck for tag 0x3f at 931
     - that CompAck, then another for tag 0x3f in every cycle to the end at
       1124
   * - test_write_timeout_ordered 80, test_write_timeout_relaxed 81,
       test_write_timeout_id_ordered 82
     - one CompAck for the late grant of tag 0x3e
     - a CompAck for tag 0x3e in every cycle from 1530

The cause was two fields of the rim_trk tracker view that the RTL never
wrote, which Verilator read as zero and synthesis as one. The RTL now writes
them, and the netlist of 924e87f passes the four tests. Verilator's random
initial values do not reach such a field, so ``make elab`` now fails on an
undefined value that reaches logic (see `Random initial values`_).

To show that the Verilator test can fail, test_smoke_write was also run on a
copy of the netlist of 723f856 in which the reset input of rim_link was tied
high. It fails, because the testbench sees ``rim_mesh_link_req`` high in the
cycles of the reset.

To show that the reset test can fail, it was also run on a copy of the netlist
in which the reset input of rim_link was tied high. It fails, because
``rim_mesh_dat_valid``, the three ``rim_mesh_*_credit`` outputs and
``rim_mesh_link_req`` stay unknown through the reset and after it.
