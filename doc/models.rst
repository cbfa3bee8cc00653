Protocol models
===============

Two Murphi models check the coherent port before its RTL is relied on. The
message model (``model/rim_messages.m``) covers the messages between the
bridge, one directory home and one CPU over two lines and two streams. The
pipeline model (``model/rim_pipeline.m``) follows the tracker and snoop
pipeline of the bridge cycle by cycle for two trackers of one stream. Both are
checked with rumur, which explores every reachable state and stops at the
first failed check. They check ownership, data, order and deadlock, and in
both a message that its receiver does not expect in its current state fails
the run.

Running the models
------------------

You need rumur (the Debian package ``rumur``, installed with
``apt-get install rumur``) and a C compiler. From the repository root, run:

.. code-block:: sh

   make model

The recipe in ``model/Makefile`` generates each checker into ``build/model/``,
compiles it with ``cc -O2 -mcx16`` and runs it on two threads. While a checker
runs, it prints the states explored every ten seconds. At the end it prints how
often each cover was hit and a ``PASS`` or ``FAIL`` line with the states
explored and the run time. The full output, and the counterexample trace when a
check fails, is in ``build/model/<model>.log``. The target fails when either
model fails. You can run one model with ``make -C model rim_messages`` or
``make -C model rim_pipeline``, and change the thread count with
``MODEL_THREADS``. The target runs outside CI.

.. list-table::
   :header-rows: 1
   :widths: 22 18 18 20 22

   * - Model
     - States
     - Rules fired
     - Time on two threads
     - Result
   * - rim_messages
     - 1,194,036
     - 4,454,818
     - 2 min 58 s
     - pass
   * - rim_pipeline
     - 2,886,472
     - 7,160,464
     - 3 min 56 s
     - pass

The times were taken while other jobs loaded the machine, and they include
rumur's liveness check, which takes about half of each run. Each model must
finish within five minutes on two cores.

Every cover in a model must be hit, or the run fails. A check whose case the
model never reaches therefore cannot pass unnoticed. Deadlock is checked in
two ways. Rumur's deadlock check reports any state in which no rule can fire
while work remains, and a liveness property requires that from every reachable
state a state with every tracker done can still be reached.

Message model
-------------

The bridge holds four pieces from the start. The start state chooses the order
in which they arrived, because that order alone decides which piece on a line
is chained behind the other.

.. list-table::
   :header-rows: 1
   :widths: 10 10 12 16 26 26

   * - Piece
     - Stream
     - Position
     - Line
     - Kind
     - Bytes written
   * - 0
     - 0
     - first
     - 0 (data)
     - full write, MakeUnique
     - the whole line
   * - 1
     - 0
     - second
     - 1 (flag)
     - partial write, ReadUnique
     - the low byte
   * - 2
     - 1
     - first
     - 1
     - full write, MakeUnique
     - the whole line
   * - 3
     - 1
     - second
     - 0
     - atomic increment, ReadUnique
     - the high byte

A line holds two bytes with three values each. The CPU takes a line by asking
the home for it, stores to the high byte of line 0 and loads both lines. Every
snoop invalidates. Messages travel in one slot per tracker or per line in each
direction and are delivered in any order, with one exception. A RetryAck and
a CreditGrant arrive in the order in which the home sent them, because the
mesh must deliver one home's RSP messages in order (see
:doc:`spec_coherent_port`). Each RetryAck in flight counts the grants sent
ahead of it, and neither passes the other. The other RSP messages may still
pass each other and the RetryAcks, which is more freedom than the mesh has,
so the model explores every order that the mesh can deliver and some that it
cannot.

The home serves one transaction per line at a time. Before it grants
MakeUnique or ReadUnique, it takes the line back from the CPU and keeps the
CPU's data, so every grant is clean. It may refuse any request without a
credit except WriteBackFull and Evict, while fewer than two CreditGrants are
owed or outstanding. The bridge gives a grant to the tracker that was refused
first, keeps a grant that finds no refused tracker, and lets a new request
spend a kept grant only while no refused tracker waits. It may answer one request per run with NDERR, either a
grant or the Comp of a WritePtl. The bridge escalates after two losses instead
of four, which reaches the same escalation paths in a smaller state space.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Check
     - Form
   * - At most one owner per line, the bridge or the CPU
     - invariant
   * - The CPU's copy and a committed row both equal the last committed value
     - invariants
   * - A partial write merges the current bytes of the line, and an atomic
       reads the current line
     - assertions at the commit
   * - A later piece of a stream commits only after the earlier one is
       visible, also when the earlier one is written by WritePtl
     - assertions at the commit and at the home's merge
   * - A CPU that has seen the flag of stream 0 sees its data, and a CPU that
       has seen the atomic result of stream 1 sees that stream's earlier write
     - invariant
   * - A failed data write keeps the flag of its stream hidden
     - invariant
   * - A grant is kept only while no tracker waits for one
     - invariant
   * - A CreditGrant finds an open refusal, that is more RetryAcks received
       than CreditGrants received
     - assertion in the grant rule
   * - An escalated piece never loses its line
     - assertion in the snoop answer
   * - Every message meets a state that expects it
     - assertions in every receive rule
   * - No deadlock, and every piece can still complete
     - rumur deadlock check and liveness property

The model leaves out bridge reads (ReadOnce), relaxed and ID-ordered writes,
tag generations and timeouts, DERR and poison, the link drain, and more than
one home. The two stream heads never lose their line, because they have
commit permission at their grant, so only pieces 1 and 3 escalate. The rule
that an escalated write holds its stream's head until the Comp of its
WritePtl therefore cannot be checked here, since no piece follows an escalated
one in its stream. test_escalated_write_order covers it.

Pipeline model
--------------

One clock rule advances every register of the bridge by one cycle. The home
and the CPU act between cycles and deliver at most one message per channel
per cycle into the bridge's receive registers. The model has two trackers of
one stream. Tracker 0 is the stream head and tracker 1 follows it, and
tracker *i* works on line *i*. The start state makes each a partial write or
an atomic. The model is of the Small build, with one line buffer bank and two
DAT flits per line. The home may also send one data snoop for a line held
by a tracker outside the model, so that two snoops can queue ahead of a snoop
to a modelled line.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Step
     - What happens in its cycle
   * - receive
     - A snoop enters the snoop queue of four entries. CompData of an atomic
       is written to the row at the highest write priority. CompData of a
       partial write starts the merge.
   * - fill merge
     - The partial write reads its row at the fill and ALU read priority and
       writes the merged line at the fill and ALU write priority. The fill is
       then complete.
   * - decision
     - Commits are decided first, for the stream head and then for the next
       tracker in the same cycle. Then the snoop at the queue head is decided
       against the tracker states after those commits.
   * - ALU
     - Row read, two stages, and the row write, which is the atomic's commit.
   * - snoop data
     - Row read in the cycle after the decision at the highest read
       priority, correction, a data buffer of four entries, then DAT.
   * - write-back
     - WriteBackFull on REQ, which may stall for lack of a credit. In the
       cycle after CompDBIDResp the tracker loads its WriteBack data request,
       one tracker per cycle, and the load fixes whether the data is
       cancelled. Then row read at the write-back priority, correction, and
       the DAT flits.
   * - DAT
     - One flit per cycle. The second flit of a write-back follows its first
       at once. Otherwise snoop data goes ahead of write-back data.
   * - RSP
     - Two messages per flit, snoop responses ahead of CompAck.

The model checks that the data a snoop or a write-back brings to the home
equals the last committed value of the line, that the CPU's copy does too, and
that no committed result is missing from the home once both trackers are done.
It also checks ownership, the stream order at every commit, that an atomic's
ALU operand and a partial write's merged bytes are current, that the flits of
one DAT message agree on whether it is cancelled, that the home never gets
valid WriteBack data from a bridge that has given the line away, and that
every cycle with work in it changes the bridge's state.

For the snoop bound, the home may mark any snoop to a modelled line as
observed. The model counts the cycles from its arrival to the cycle in which
its SnpResp or last data flit is sent, and fails if the count passes 16. The
longest answer it reaches is 8 cycles, also now that the second flit of a
write-back goes ahead of waiting snoop data. A copy of the model that fails
at 9 cycles explores every state without failing. A run of an earlier
version with a second background snoop, so that three snoops queue ahead,
reached 9 cycles in about four times the run time. It has not been repeated.

The model leaves out the stream list beyond two entries, reads, full-line
writes, retries and grants, errors, poison and ECC, tracker reuse, and credit
stalls other than on REQ. A WriteBack data request waits for its load only
while the other tracker loads, so a longer wait for the request register is
not explored. An escalated tracker sends ReadUnique once it has
commit permission and commits at its grant, which stands in for WritePtl.
After one loss a tracker escalates.

What the models found
---------------------

Each counterexample below failed a check of a model written from the
architecture and the specification before the rule in its row was added. The
rule is now part of the specification, and the model passes with it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 34 20

   * - Case
     - Counterexample
     - Rule
     - Directed test
   * - 1
     - A CreditGrant overtakes the RetryAck it answers. No tracker waits yet,
       so the bridge keeps the grant. The RetryAck then arrives, and the
       tracker waits for a grant that has already come, which no request may
       spend while it waits. Deadlock (message model).
     - A tracker that is refused while a grant is kept takes that grant at
       once.
     - test_grant_before_retry
   * - 2
     - The same overtaking, but a new request to that home spends the kept
       grant before the RetryAck arrives. The refused tracker then waits for a
       grant that the home has sent and seen used. Deadlock (message model).
     - The mesh delivers one home's RSP messages in order, so the grant cannot
       pass its RetryAck. A new request spends a kept grant only when no
       refused tracker waits on that home.
     - test_grant_before_retry_spent
   * - 3
     - A snoop takes a committed line and frees its tracker in the cycle in
       which the tracker's WriteBackFull is issued. The CompDBIDResp then
       reaches a freed tracker (pipeline model).
     - A snoop that takes a committed line in the cycle its WriteBackFull is
       issued answers with SnpRespData, and the tracker waits for the
       CompDBIDResp and sends cancelled data.
     - test_snoop_at_writeback_issue
   * - 4
     - In the Small build, a snoop takes the line in the cycle in which the
       first WriteBack data flit leaves. The second flit is then sent as
       cancelled after a valid first flit (pipeline model).
     - A snoop is ordered against the WriteBack data at the load of the data
       request, before any flit leaves. A snoop decided after the load gets
       SnpResp, and the data is sent valid.
     - test_small_snoop_at_first_writeback_flit

The pipeline model now orders a snoop against the WriteBack data at the load
of the data request, and passes with the rule of case 4. With that rule a
snoop after the load is answered with SnpResp, and the home takes the line
from the valid data. The case in which the home dropped valid WriteBack data
after a SnpRespData can no longer happen, and the model now asserts that it
does not.

Cases 1 and 2 need a mesh that lets a CreditGrant pass the RetryAck it
answers. The coherent port chapter forbids that, and the bridge counts on it
instead of counting its unanswered requests. The message model now delivers a
home's RetryAcks and CreditGrants in order and passes without the count. Run
with a mesh that lets the grant pass, it fails the assertion that every
CreditGrant finds an open refusal, which is the check that the bridge is to
make on the link (see :doc:`known_issues`). The current versions of both
models found no new counterexample.

Two more directed tests follow from the models. test_snoop_after_compdbidresp
snoops a line between the home's CompDBIDResp and the WriteBack data, once
before and once after the first data flit has left. test_escalated_write_order
lets a data write escalate and checks that the following flag write of its
stream commits only after the WritePtl's Comp.

An earlier pipeline model showed that marking WriteBack data as cancelled was
not needed for the data to stay correct, because the home drops write-back
data from a requester that no longer owns the line, and a version in which
the bridge never cancelled its data passed every check. Both rules stay. The
message model checks that the bridge cancels, and the current pipeline model
fails on valid data from a bridge that has given the line away.

Each check was seen to fail on a fault put into a copy of the model. The
first five rows were run on earlier versions of the models and have not been
run again. The last row was run on the current message model.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Fault
     - Check that fails
   * - The home grants without taking back the CPU's dirty data
     - the atomic reads a stale line
   * - A flag write has commit permission without the data write's pop
     - stream order at the commit
   * - The rule of counterexample 1 or 2 is removed
     - kept grant only while no tracker waits, or deadlock
   * - A commit and a snoop in one cycle are decided for the snoop
     - the CPU sees the last committed value
   * - The rule of counterexample 3 or 4 is removed
     - the unexpected CompDBIDResp, or the DAT flits of one message disagree
   * - A CreditGrant may pass the RetryAck it answers
     - a CreditGrant finds an open refusal

Rules for the specification
---------------------------

Writing the models required these decisions. Each is a rule that the
specification states and the RTL follows.

Coherent port:

#. The mesh delivers the RSP messages of one home in order, so a CreditGrant
   never arrives before the RetryAck that it answers. The bridge counts per
   home the RetryAcks that no CreditGrant has answered yet, and a CreditGrant
   from a home whose count is zero is a link protocol violation.
#. A tracker that is refused while a grant is kept takes that grant at once
   and resends its request with ``credited`` set.
#. A new request spends a kept grant only when no refused tracker waits on
   that home.
#. A Comp or CompData with NDERR grants nothing. The bridge sends no CompAck
   for it, and the home does not wait for one.
#. A piece that fails while its ownership request is outstanding waits for the
   response. A grant is answered with CompAck and the line is released with
   Evict. A RetryAck frees the tracker without a resend, and the grant that
   follows is kept.
#. A piece that fails while it waits for a grant leaves its home's retry list,
   and its grant is kept when it comes.
#. A snoop that meets an Evict in flight gets SnpResp. The home answers the
   Evict with Comp either way.
#. The home may snoop a line after its CompDBIDResp and before the WriteBack
   data. A tracker that has not yet loaded its WriteBack data request answers
   with SnpRespData and then sends cancelled data. A tracker that has loaded
   it answers with SnpResp, and the home then takes the line from the
   WriteBack data and serves the snooping requester only after it has
   arrived.
#. The home drops cancelled WriteBack data and WriteBack data from a requester
   that it no longer records as the owner of the line.
#. An escalated write holds its stream's head until the Comp of its WritePtl.
   The home takes the line back from any owner, keeping dirty data, before it
   merges the WritePtl data under its byte mask. With NDERR on that Comp the
   home merges nothing, and the piece fails and fences its stream.
#. Only a snoop that releases a held, uncommitted line counts a loss. A snoop
   that finds the tracker waiting for its grant or refused gets SnpResp and
   counts nothing.
#. A failed piece that is chained keeps its place, and is freed only after
   the tracker ahead of it on its line.

Tracker and snoop pipeline:

#. Commit permission is sampled when the fill is complete, so a tracker that
   gets permission during its fill also commits before its CompAck.
#. The decision stage decides commits before the snoop. The tracker after the
   stream head may commit in the same cycle as the head, and a snoop on a
   tracker that commits in that cycle gets SnpRespData with the committed
   line.
#. An atomic commits in the cycle in which its ALU row write wins the write
   port. A snoop decided while that write waits behind fabric data releases
   the line, and the write is dropped.
#. Snoop data is read from the row in the cycle after the decision, at the
   highest read priority. The read therefore sees a commit written in the
   decision cycle, and the row of a tracker that the snoop freed still holds
   the line.
#. A snoop that takes a committed line in the cycle in which its WriteBackFull
   is issued leaves the tracker waiting for the CompDBIDResp, after which the
   data is sent cancelled.
#. Every flit of one DAT message carries the same opcode. The opcode of the
   WriteBack data is fixed when its request is loaded, and a snoop decided
   after the load gets SnpResp, so no snoop meets a flit of valid data.
#. The decision stage takes the snoop at the queue head in every cycle. Data
   answers wait in a buffer with one entry per SNP credit, so it never
   overflows. Snoop data flits go ahead of WriteBack data flits, but never
   between the two flits of one message, so the second flit of a write-back
   goes before any snoop data that waits.
#. CompAck waits behind snoop responses on RSP. A WriteBackFull or an
   ownership request may wait for a REQ credit, and nothing in the snoop path
   waits for it.
