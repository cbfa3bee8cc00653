Coherent port
=============

The coherent port connects the bridge to the homes of the mesh. It has six
channels, each carrying flits under link credits. The bridge is a requester
without a cache. It holds a line only while a write to it is in flight, and it
answers every snoop without waiting for any request.

Channels
--------

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Channel
     - Flit type
     - Messages
   * - REQ, bridge to mesh
     - ``req_flit_t``
     - ReadOnce, ReadUnique, MakeUnique, WriteBackFull, Evict, WritePtl
   * - RSP, mesh to bridge
     - ``rsp_flit_t``
     - Comp, CompDBIDResp, RetryAck, CreditGrant
   * - DAT, mesh to bridge
     - ``dat_flit_t``
     - CompData
   * - SNP, mesh to bridge
     - ``snp_flit_t``
     - snoops of four types, all handled as invalidating
   * - RSP, bridge to mesh
     - ``rsp_flit_t``
     - CompAck, SnpResp
   * - DAT, bridge to mesh
     - ``dat_flit_t``
     - SnpRespData, WriteBack data, cancelled WriteBack data, WritePtl data

Each channel has a valid signal, the flit, and a credit line in the opposite
direction. A flit is transferred in every cycle in which its valid signal is
high. There is no ready signal, because a sender sends only with a credit.

Flits
-----

REQ and RSP flits carry two message slots each. The bridge never sends a flit
without a valid slot. It fills slot 0 first, so slot 1 is valid only
when slot 0 is. In its RSP flits a SnpResp takes slot 0 ahead of a CompAck. When it receives a flit, the
bridge takes every slot whose ``valid`` bit is set, slot 0 before slot 1. A
message that fails the incoming-message checks (see :doc:`spec_errors`) is
dropped by itself, and the other message of its flit is still taken. Parity
covers the whole flit, so a parity error drops both messages. A received flit
with no valid slot carries nothing but still takes a credit. SNP flits carry
one message, and DAT flits carry one message with its data. A received SNP
flit whose ``valid`` bit is clear is dropped.

Bit positions are those of the packed structs in ``rim_pkg``. Slot 0 sits in
the lowest bits of the payload, and the parity bits sit above the payload.

.. list-table:: REQ flit (``req_flit_t``, 130 bits)
   :header-rows: 1
   :widths: 30 20 50

   * - Field
     - Bits
     - Contents
   * - ``slot[0]``
     - 59:0
     - first message
   * - ``slot[1]``
     - 119:60
     - second message
   * - ``reserved``
     - 127:120
     - zero
   * - ``parity``
     - 129:128
     - even parity of payload bits 63:0 and 127:64

.. list-table:: REQ message (``req_msg_t``, 60 bits)
   :header-rows: 1
   :widths: 30 20 50

   * - Field
     - Bits
     - Contents
   * - ``line_addr``
     - 41:0
     - line address (byte address bits 47:6)
   * - ``txn_id``
     - 51:42
     - tag of the piece, ``tag_t`` with zeros above it
   * - ``home``
     - 54:52
     - target home, ``home_of(line_addr)``
   * - ``credited``
     - 55
     - set when the request spends a CreditGrant
   * - ``opcode``
     - 58:56
     - ``req_opcode_e``
   * - ``valid``
     - 59
     - the slot holds a message

.. list-table:: RSP flit (``rsp_flit_t``, 65 bits)
   :header-rows: 1
   :widths: 30 20 50

   * - Field
     - Bits
     - Contents
   * - ``slot[0]``
     - 18:0
     - first message
   * - ``slot[1]``
     - 37:19
     - second message
   * - ``reserved``
     - 63:38
     - zero
   * - ``parity``
     - 64
     - even parity of payload bits 63:0

.. list-table:: RSP message (``rsp_msg_t``, 19 bits)
   :header-rows: 1
   :widths: 30 20 50

   * - Field
     - Bits
     - Contents
   * - ``txn_id``
     - 9:0
     - tag of the piece, or the snoop's ``txn_id`` in a SnpResp. The home
       sends zero in a CreditGrant, and the bridge ignores it.
   * - ``home``
     - 12:10
     - the home that sends the message, or the home that it is sent to
   * - ``err``
     - 14:13
     - ``resp_err_e``
   * - ``opcode``
     - 17:15
     - ``rsp_opcode_e``
   * - ``valid``
     - 18
     - the slot holds a message

.. list-table:: SNP flit (``snp_flit_t``, 65 bits)
   :header-rows: 1
   :widths: 30 20 50

   * - Field
     - Bits
     - Contents
   * - ``line_addr``
     - 41:0
     - snooped line address
   * - ``txn_id``
     - 51:42
     - snoop identifier chosen by the home, returned in the response
   * - ``home``
     - 54:52
     - the home that sends the snoop
   * - ``opcode``
     - 56:55
     - ``snp_opcode_e``
   * - ``valid``
     - 57
     - set in every snoop
   * - ``reserved``
     - 63:58
     - zero
   * - ``parity``
     - 64
     - even parity of payload bits 63:0

.. list-table:: DAT flit (``dat_flit_t``, 650 bits in the Large build, 390 in the Small build)
   :header-rows: 1
   :widths: 30 20 50

   * - Field
     - Bits
     - Contents
   * - ``header``
     - 26:0
     - ``dat_header_t``, below
   * - ``reserved``
     - 63:27
     - zero
   * - ``byte_mask``
     - 127:64
     - byte mask of the flit's data, bit *n* for data byte *n*. It is the
       row's byte mask for WritePtl data and all ones for every other
       message. Bits 63:32 are
       zero in the Small build.
   * - ``data``
     - ``DataWidth`` + 127:128
     - one line (Large) or one half line (Small)
   * - ``parity``
     - above the payload
     - 10 bits (Large) or 6 bits (Small), one per 64 payload bits

.. list-table:: DAT header (``dat_header_t``, 27 bits)
   :header-rows: 1
   :widths: 30 20 50

   * - Field
     - Bits
     - Contents
   * - ``poison``
     - 7:0
     - poison of the flit's data, bit *n* for data bits 64\ *n* + 63 to
       64\ *n*. Bits 7:4 are zero in the Small build.
   * - ``beat``
     - 8
     - which half of the line the flit carries (Small build), zero in the
       Large build
   * - ``txn_id``
     - 18:9
     - tag of the piece, or the snoop's ``txn_id`` in a SnpRespData
   * - ``home``
     - 21:19
     - the home that sends the message, or the home that it is sent to
   * - ``err``
     - 23:22
     - ``resp_err_e``
   * - ``opcode``
     - 26:24
     - ``dat_opcode_e``

In the Small build a line takes two DAT flits, beat 0 with line bytes 0 to 31
and beat 1 with bytes 32 to 63. Both flits carry the same header fields apart
from ``beat`` and ``poison``, and each carries the poison and byte mask of its
own half line. The two flits of one message are sent in beat order. The
bridge sends them in consecutive cycles. The mesh may leave idle cycles
between them but sends no other DAT flit between them.

``byte_mask`` has meaning only in WritePtl data. In every other DAT message the
sender sets it to all ones and the receiver ignores it. The bridge sends
``err`` as ``RESP_OK`` in every message. Data errors in its outgoing data are
marked by ``poison``.

Parity
------

Every flit carries one even parity bit for each 64 payload bits. Parity bit *i*
is the exclusive OR of payload bits 64\ *i* + 63 to 64\ *i*, so that the 65
bits together hold an even number of ones. The bridge checks the parity of
every flit it receives. A flit with a parity error is dropped, an error of
code ``ERR_LINK_PARITY`` is logged, and the link drain starts (see
:doc:`spec_errors`). The second DAT flit of a Small-build line is the one
exception to the drop. Its half line is passed on in the cycle its parity is
checked, so with a parity error that half arrives with every word poisoned,
while the error is logged and the drain starts as for any other flit. No
header field of such a flit is checked, and none of them changes the line.
The line keeps the header of its first flit, the first half keeps its own
poison, and the flit raises no error other than ``ERR_LINK_PARITY``.

Messages
--------

.. list-table:: REQ opcodes (``req_opcode_e``)
   :header-rows: 1
   :widths: 28 10 62

   * - Message
     - Code
     - Use
   * - ``REQ_READ_ONCE``
     - 0
     - a read piece. Answered with CompData. Gives no ownership.
   * - ``REQ_READ_UNIQUE``
     - 1
     - a partial write or an atomic. Answered with CompData, which grants
       ownership.
   * - ``REQ_MAKE_UNIQUE``
     - 2
     - a full-line write. Answered with Comp, which grants ownership.
   * - ``REQ_WRITE_BACK_FULL``
     - 3
     - write-back of a committed line. Answered with CompDBIDResp, after which
       the bridge sends WriteBack data or cancelled WriteBack data.
   * - ``REQ_EVICT``
     - 4
     - release of a clean owned line without data. Answered with Comp.
   * - ``REQ_WRITE_PTL``
     - 5
     - an escalated write. Answered with CompDBIDResp, after which the bridge
       sends WritePtl data. The home then performs the write and sends Comp.

.. list-table:: RSP opcodes (``rsp_opcode_e``)
   :header-rows: 1
   :widths: 28 10 20 42

   * - Message
     - Code
     - Direction
     - Use
   * - ``RSP_COMP``
     - 0
     - mesh to bridge
     - grant of a MakeUnique, completion of an Evict or a WritePtl
   * - ``RSP_COMP_DBID``
     - 1
     - mesh to bridge
     - CompDBIDResp. The home is ready for the data of a WriteBackFull or a
       WritePtl.
   * - ``RSP_RETRY_ACK``
     - 2
     - mesh to bridge
     - RetryAck. The home refuses the request.
   * - ``RSP_CREDIT_GRANT``
     - 3
     - mesh to bridge
     - CreditGrant. The home accepts one later credited request.
   * - ``RSP_COMP_ACK``
     - 4
     - bridge to mesh
     - CompAck for a grant
   * - ``RSP_SNP_RESP``
     - 5
     - bridge to mesh
     - SnpResp. The bridge holds no copy of the line and supplies no data.

.. list-table:: DAT opcodes (``dat_opcode_e``)
   :header-rows: 1
   :widths: 32 10 20 38

   * - Message
     - Code
     - Direction
     - Use
   * - ``DAT_COMP_DATA``
     - 0
     - mesh to bridge
     - data of a ReadOnce, or of a ReadUnique with the grant
   * - ``DAT_SNP_RESP_DATA``
     - 1
     - bridge to mesh
     - SnpRespData. The bridge supplies the committed line and keeps no copy.
   * - ``DAT_WRITE_BACK``
     - 2
     - bridge to mesh
     - WriteBack data of a committed line
   * - ``DAT_WRITE_BACK_CANCEL``
     - 3
     - bridge to mesh
     - cancelled data, sent after a CompDBIDResp when a snoop has already
       taken the line or the request was abandoned. The home drops it.
   * - ``DAT_WRITE_PTL``
     - 4
     - bridge to mesh
     - WritePtl data with byte mask and poison

.. list-table:: Response errors (``resp_err_e``)
   :header-rows: 1
   :widths: 25 10 65

   * - Value
     - Code
     - Meaning
   * - ``RESP_OK``
     - 0
     - no error
   * - ``RESP_DERR``
     - 1
     - data error. Allowed on CompData, where every word of the line is
       treated as poisoned, and on Comp, where it is handled as NDERR.
   * - ``RESP_NDERR``
     - 2
     - non-data error. Allowed on Comp and CompData. The request failed and
       no ownership is granted. A WritePtl whose Comp carries it has not been
       performed, and the line at the home keeps its earlier data.

The four snoop opcodes (``SNP_SHARED``, ``SNP_UNIQUE``, ``SNP_CLEAN_INVALID``
and ``SNP_MAKE_INVALID``) are all answered in the same way, as if they were
invalidating.

Message flows
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Request
     - Flow
   * - ReadOnce
     - ReadOnce, CompData
   * - ReadUnique
     - ReadUnique, CompData, CompAck once the fill is complete
   * - MakeUnique
     - MakeUnique, Comp, CompAck
   * - WriteBackFull
     - WriteBackFull, CompDBIDResp, WriteBack data (or cancelled data)
   * - Evict
     - Evict, Comp
   * - WritePtl
     - WritePtl, CompDBIDResp, WritePtl data with byte mask and poison, Comp.
       The Comp makes the write visible.

A Comp or CompData with ``RESP_NDERR`` or, for Comp, ``RESP_DERR`` grants no
ownership, and the bridge sends no CompAck for it. In the Small build an error
on either flit of a CompData applies to the whole line, provided that the flit
has good parity (see `Parity`_). When both flits have good parity and carry
different errors, the error of the second flit applies.

Home selection
--------------

The target home of a line is ``home_of(line_addr)``, the exclusive OR of the
fourteen 3-bit groups of the line address (bits 2:0, 5:3 and so on up to
41:39). There are ``NumHomes`` (8) homes.

Link credits
------------

Each receiver owns a buffer per channel and gives the sender one credit per
buffer entry. A credit is given by a one-cycle pulse on the channel's credit
line, and each pulse is one credit. A sender spends one credit per flit and
may send only while it holds a credit. The receiver returns a credit with a
pulse when it frees a buffer entry.

.. list-table:: Credits given by the bridge
   :header-rows: 1
   :widths: 30 30 40

   * - Channel
     - Buffer
     - Credits
   * - RSP from the mesh
     - ``RspRxDepth``
     - 8
   * - DAT from the mesh
     - ``DatRxDepth``
     - 8
   * - SNP from the mesh
     - ``SnoopQueueDepth``
     - 4

The mesh gives the bridge its credits for REQ, RSP and DAT in the same way. The
bridge counts up to 31 credits per channel, so the mesh must not give more.

The bridge keeps credits in reserve for ``SnoopReserveCredits`` (2) snoop
responses on RSP and on DAT, which is two RSP flits and two DAT flits in the
Large build or four DAT flits in the Small build. An RSP flit that carries no
SnpResp is sent only while the bridge holds more RSP credits than the reserve.
A DAT message starts only when the bridge holds credits for all of its flits,
and, if it is not a SnpRespData, for the reserve as well. The mesh must
therefore give at least three RSP credits, and at least three DAT credits in
the Large build or six in the Small build.

The bridge returns an RSP credit for every RSP flit it receives. It returns an
SNP credit for every snoop queue entry that is freed and for every SNP flit
that it drops. Returns are counted, not merged, so when a freed entry and a
dropped flit fall in one cycle, the bridge sends two pulses in the cycles that
follow. A DAT
credit comes back only once the line buffer has room again, so the mesh can
never send more fabric data than the bridge can queue (see
:doc:`spec_line_buffer`). The flits of a line that is written to a row free
their credits when its fill leaves the fill queue, a few cycles after the line
arrives when the bank is not busy. The flits of a line that writes no row free
them in the cycle after the line arrives. A flit dropped for bad parity or as a
protocol violation frees its credit at once, together with the earlier flits of
its unfinished line.

The mesh sends a flit only when it holds a credit for it. The bridge does not
check this.

Link activation
---------------

The link is brought up and taken down by the pair ``rim_mesh_link_req`` and
``mesh_rim_link_ack``. Its state is ``link_state_e`` and is shown in
``RegLinkStatus``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - State
     - Behaviour
   * - ``LINK_DOWN``
     - ``rim_mesh_link_req`` is low and no credits are held. If ``hold_down``
       in ``RegControl`` is clear and the trackers are idle, the bridge raises
       the request in the next cycle. After a link reset the trackers become
       idle once every lost line is logged.
   * - ``LINK_ACTIVATING``
     - The request is high and the bridge waits for the acknowledge.
   * - ``LINK_UP``
     - Request and acknowledge are high. In the first cycles of this state
       the bridge gives its credits, one pulse per cycle per channel. The
       mesh may give its credits from the cycle in which it raises the
       acknowledge. Normal operation. A link error, a drain request or
       ``hold_down`` moves the link to ``LINK_DRAIN``.
   * - ``LINK_DRAIN``
     - The link is still up while the bridge drains (see :doc:`spec_errors`).
   * - ``LINK_DEACTIVATE``
     - The bridge has dropped the request and sends no more flits, not even
       the rest of a Small-build line cut short by the drain timeout. It waits
       for the mesh to drop the acknowledge.
   * - ``LINK_RESET``
     - Credits, receive buffers, tag generations and trackers are cleared.
       The state then returns to ``LINK_DOWN``.

The mesh raises its acknowledge only while the request is high, keeps it high
while the request is high, and sends no flit after it has dropped the
acknowledge. The bridge does not check these rules. Every credit held on either
side is void once the link is down. Flits that arrive while the link is not in
``LINK_UP`` or ``LINK_DRAIN`` are ignored.

Retry and credit grants
-----------------------

A home may refuse a ReadOnce, ReadUnique, MakeUnique or WritePtl with RetryAck.
It never refuses a WriteBackFull, an Evict or a request with ``credited`` set.
A RetryAck ends the tag's outstanding state. A RetryAck to a WriteBackFull or
to an Evict is a link protocol violation (see :doc:`spec_errors`).

CreditGrants are counted per home and are not tied to a tracker.

* A grant goes to the tracker that has waited longest on that home, in the
  order of their RetryAcks.
* A grant that finds no waiting tracker, because its tracker was freed or
  reallocated, is kept, and the next request to that home that the home may
  refuse spends it. A WriteBackFull or an Evict never spends a kept grant and
  is never sent with ``credited`` set.
* A new request never takes a kept grant while a refused tracker waits on the
  same home. A tracker that is refused while a grant is kept takes that grant
  at once.
* A request that spends a grant is sent with ``credited`` set.

Every RetryAck is followed by exactly one CreditGrant from the same home. The
mesh must deliver the RSP messages of one home in the order in which the home
sent them, so a CreditGrant never overtakes the RetryAck that it answers. The
rules above rely on this order, and the bridge does not count requests sent
without a credit that are still unanswered, which the message model needs when
the order is not kept (case 2 of :doc:`models`).

The bridge checks the order. rim_link keeps a count per home of the RetryAcks
received less the CreditGrants received, which is the number of that home's
refusals still waiting for their grant. The two messages of one RSP flit are
counted in slot order, slot 0 first.

* A CreditGrant that arrives while the count of its home is zero has overtaken
  its RetryAck, or answers no RetryAck at all. It is a link protocol violation
  (see :doc:`spec_errors`). The grant is dropped and the count stays at zero.
* Any other CreditGrant lowers the count by one and goes on to the retry rules
  above. A grant whose tracker was freed or reallocated after its RetryAck
  therefore finds a count above zero and is kept.
* Every RetryAck that passes the incoming-message checks raises the count, also
  one that is late or that rim_trk then finds unexpected, because the home
  still owes its grant.
* A parity error can drop a RetryAck, and its grant would then be reported as
  a second violation. The check is therefore made only while no link error has
  been found since the link came up. The drain that the first error starts
  ends the link anyway.
* The count of a home stops at ``2 * NumTrackers - 1``. A home that reaches it
  is not checked again until the link reset.
* The link reset and the hardware reset clear every count.

Re-acquisitions after a loss win request arbitration over new requests.

Request issue
~~~~~~~~~~~~~

The bridge issues requests in two stages. In the pick stage it chooses up to
two trackers for the next REQ flit and holds them in a pick register. A
credited resend takes slot 0, re-acquisitions come next and new requests fill
what is left, each class in round-robin order. In the build stage it reads the
line addresses of the picked trackers, works out each home, decides which
requests are credited and offers the flit. A request therefore reaches REQ one
cycle after its tracker asks for it, and with a REQ credit in every cycle the
bridge sends two requests per cycle.

New requests form one class whatever their opcode. A ReadOnce, ReadUnique,
MakeUnique, WriteBackFull, WritePtl or Evict is placed only by its tracker
index, so a new read never waits for a new write because it is a read, and
the reverse. The class is served in round-robin order of tracker index,
starting with the tracker after the one whose new request was sent last, and
the cycle in which a tracker asked does not count. A new request is
therefore picked in the cycle it asks, and sent in the next, whenever at most
one other new request is picked ahead of it in that order and no credited
resend or re-acquisition takes a slot. Reads of streams that have no write
in their lists are released at allocation, and allocation takes one piece
per cycle (see :doc:`spec_trackers`), so a flood of such reads makes at most
one ReadOnce ask in any cycle. A write's new request among them is then sent
in the cycle after it asks, as it would be with no reads, while a REQ credit
is free in every cycle.

The pick stage works from registered copies of two per-home facts, whether a
kept grant is available and whether a refused tracker waits there. These rules
keep the grant count exact across the two stages.

* A resend is picked only for a home that holds a kept grant. Only the build
  stage spends grants, so the grant stays available until the resend goes.
* The picked resend stays at the head of its home's list until it is sent, so
  the oldest-waiting rule holds, and the same home is not picked again while
  its resend is in the pick register. Resends to one home go at most every
  other cycle. Resends to different homes go in consecutive cycles.
* A new request decides in the build stage whether it spends a kept grant, so
  no grant is counted twice. It spends none for a home whose refusal rim_trk
  reports in that cycle, because that refusal joins the retry list only in
  the next cycle.

A RetryAck reaches rim_req through the answer register of rim_trk, one cycle
after rim_link has passed on the CreditGrants of the same flit. rim_req
therefore counts each CreditGrant one cycle after rim_link passes it on, so a
refusal and a grant of one flit reach the retry list and the kept count in the
same cycle, and no decision sees a grant before the refusal that it answers.
When a refusal and a grant of one home arrive together, the grant goes to the
head of that home's list, which is the refused tracker only when no older one
waits.

When the flit is not sent, because no REQ credit is free, the pick register is
loaded again in the next cycle from the newest requests, so a held flit never
carries a request that a newer re-acquisition should have passed. Before the
flit goes, each picked tracker is checked again. A tracker whose request was
withdrawn, whose retry wait ended or whose opcode a drain now stops is left
out, and slot 1 moves into slot 0 when slot 0 is left out.

CompAck and the home's obligations
----------------------------------

The bridge sends CompAck for every grant, as given under the CompAck rule in
:doc:`spec_trackers`. The home in turn keeps these rules, which the message
model and the testbench home model check.

* The home saves any dirty data of the line before it grants MakeUnique or
  ReadUnique, so every grant is of a clean line. A line that the bridge
  releases without data therefore loses no CPU store.
* The home sends no snoop for a line to the bridge between its grant and the
  bridge's CompAck.
* A request of the bridge can reach the home before the SnpResp that released
  its line. The home holds it until that SnpResp has arrived.
* The home sends no response error on CompDBIDResp, RetryAck or CreditGrant.
  The bridge treats one on CompDBIDResp or CreditGrant as a link protocol
  violation and ignores the ``err`` field of a RetryAck.
* The home drops WriteBack data from a requester that no longer owns the line,
  and drops cancelled WriteBack data. It answers cancelled WritePtl data with
  Comp and does not perform the write.
* The home answers an Evict with Comp, whether or not it still counts the
  bridge as the owner.
* When the home snoops a line after its CompDBIDResp for that line's
  WriteBackFull, it takes the line from the bridge's SnpRespData if there is
  one, and otherwise from the WriteBack data. After a SnpResp it waits for
  that WriteBack data before it serves the snooping requester (see `Snoops
  that cross a write-back`_).

Snoops
------

Snoops enter a queue of ``SnoopQueueDepth`` entries, which is also the number of
SNP credits. Nothing in the snoop path waits for a request, for the request
arbiters or for REQ credits. The snoop pipeline looks up the line in the CAM and
answers according to the state of the tracker that holds it
(``snoop_result_e``).

rim_snp compares the line of the snoop that it pops from the queue with the
CAM in the cycle of the pop, and names the matching tracker on
``snp_trk_snoop_lock`` in that cycle. The snoop reaches the tracker on
``snp_trk_snoop`` one cycle later, and the lock has lowered the tracker's
ready bits for that cycle (see ready bits in :doc:`spec_trackers`). The lock
adds no cycle to the answer.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Tracker state for the line
     - Decision
     - Answer
   * - No tracker in use holds the line, or its tracker is not in one of the
       states below
     - ``SNOOP_NOT_HELD``
     - SnpResp
   * - Held and not committed (``TRK_OWNED``)
     - ``SNOOP_RELEASE``
     - SnpResp. The tracker counts a loss and requests the line again.
   * - Atomic whose ALU result is not yet written (``TRK_ATOMIC``)
     - ``SNOOP_RELEASE``
     - As above. The ALU result is discarded.
   * - Committed, WriteBackFull not yet sent (``TRK_COMMITTED``)
     - ``SNOOP_SUPPLY``
     - SnpRespData with the line. The write-back is cancelled and the tracker
       goes to ``TRK_DONE``.
   * - WriteBackFull sent, or CompDBIDResp received and the WriteBack data
       request not yet loaded (``TRK_WRITE_BACK``, ``TRK_WB_DATA``)
     - ``SNOOP_SUPPLY_WB_SENT``
     - SnpRespData with the line. The WriteBack data is then sent as
       ``DAT_WRITE_BACK_CANCEL``.
   * - WriteBack data request loaded (``TRK_WB_DATA`` after the load, then
       ``TRK_DONE``)
     - ``SNOOP_NOT_HELD``
     - SnpResp. The home takes the line from the valid WriteBack data.

A commit and a snoop on one tracker in the same cycle are decided in favour of
the commit, and the snoop then gets SnpRespData with the committed line. They
meet only when the commit grant answers the tracker's ready bit of the cycle
before the snoop, because the lock lowers the bit in the snoop's cycle.

Snoops that the protocol rules out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A home that keeps the rules under `CompAck and the home's obligations`_ never
snoops a tracker in the four states below. A home that breaks them still gets
a defined answer within the same bound, no committed data is lost, and the
tracker finishes its piece.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Tracker state
     - Decision
     - Answer and what the tracker does next
   * - ``TRK_FILL``, granted but before its CompAck
     - ``SNOOP_RELEASE``
     - SnpResp. The line is uncommitted, so it is released as in
       ``TRK_OWNED``. The tracker counts a loss, sends the CompAck it owes at
       once and requests the line again once the queued fill is written. A
       failed piece goes to ``TRK_DONE`` instead.
   * - ``TRK_READ_DATA``
     - ``SNOOP_NOT_HELD``
     - SnpResp. A ReadOnce gives no ownership. The read returns the data it
       already has.
   * - ``TRK_WRITE_PTL``
     - ``SNOOP_NOT_HELD``
     - SnpResp. An escalated write owns no line, and its WritePtl goes on.
   * - ``TRK_RETRY_WAIT``
     - ``SNOOP_NOT_HELD``
     - SnpResp. A refused request holds no line, and it still waits for its
       CreditGrant.

An escalated atomic released in ``TRK_FILL`` is lost although it has commit
permission, and it sends ReadUnique again. No snoop in these states sends
SnpRespData, because none of them holds a committed line.

A SnpRespData carries the line's poison bits, and a word with an uncorrectable
ECC error in the row is sent poisoned.

Snoop responses win over every other message on RSP and DAT. Every snoop is
answered within ``SnoopAnswerBound`` (16) cycles, counted from the cycle in
which its SNP flit arrives to the cycle in which the SnpResp, or the last flit
of the SnpRespData, is sent, with up to three snoops queued ahead of it. Cycles
in which the bridge holds fewer credits of the response's channel than the
response has flits are not counted, because a DAT message starts only with
credits for all of its flits.

Every snoop whose SNP flit arrives while the link is in ``LINK_UP`` or
``LINK_DRAIN`` is answered, and the answer leaves the bridge no later than
the last cycle in which ``rim_mesh_link_req`` is high. The end of a link
drain waits for it, as given in :doc:`spec_errors`. Only the drain timeout
can take the link down with a snoop unanswered. A SNP flit with a parity error
is dropped like any other flit (see `Parity`_), so its snoop has not arrived
and is never answered.

Snoops that cross a write-back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A tracker orders a snoop against its WriteBack data at one point, the load of
the WriteBack data request. In that cycle the tracker hands the request to its
request register toward the line buffer, and the request is seen on
``trk_lbuf_wb`` from the next cycle. The line buffer reads the row for the
data only after the load. A snoop is decided in the cycle in which rim_snp
presents it to the tracker on ``snp_trk_snoop``.

* A snoop decided before the load, or in the cycle of the load, takes the
  line. It is answered with SnpRespData, and the WriteBack data that follows
  the CompDBIDResp is sent as ``DAT_WRITE_BACK_CANCEL``. A request loaded in
  the cycle of the snoop already carries the cancel, so valid data never
  passes the load once a snoop has taken the line.
* A snoop decided after the load is answered with SnpResp. The bridge no
  longer holds the line, and the home takes the line from the valid
  WriteBack data, even while that data still waits in the request register,
  in the line buffer or in the link.

The bridge therefore never sends both SnpRespData and valid WriteBack data for
one line, and never answers a snoop with SnpResp while the data it still has
to send for the line is cancelled. The SnpRespData of a line leaves before its
cancelled WriteBack data, because snoop data goes first on DAT. A SnpResp and
valid WriteBack data travel on different channels and can reach the home in
either order.

Losses and escalation
---------------------

Each answer ``SNOOP_RELEASE`` counts one loss on the tracker. A tracker that
has lost its line requests it again at once, with priority over new requests.
When the count reaches ``LossEscalateCount``, the tracker escalates.

* A write stops requesting ownership and sends WritePtl when it has commit
  permission. The home orders and performs it, so it cannot be lost.
* An atomic stops requesting early. It sends ReadUnique only once it has commit
  permission, so it commits before its CompAck and cannot be lost.

Contention on a line therefore cannot livelock. The loss count is cleared when
the tracker is allocated.
