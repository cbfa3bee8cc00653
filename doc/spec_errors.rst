Errors
======

Errors are contained per stream wherever the cause allows it. A fabric error
on one stream fences that stream, and other streams go on. Errors of the link
itself drain and reset the link without a chip reset. Every error event goes to
rim_ras as ``err_event_t``, where it sets its interrupt status bit and is
logged or counted as given in :doc:`interface`. Line buffer ECC errors are
counted per row read instead, and only the uncorrectable ones also send a log
event, as given under error events in :doc:`spec_line_buffer`.

No error event is dropped, apart from line buffer log events that find their
queue full, which set ``RegErrorOverflow`` and are still counted. rim_link
sends at most one event of each code per cycle on two ports, one for
``ERR_LINK_PARITY`` and one for ``ERR_LINK_PROTOCOL``, so a protocol violation
found in the cycle of a parity error is reported beside it. Several flits with bad parity found in one cycle
make one parity event, and several violations found in one cycle make one
protocol event. rim_ras takes every event of a cycle. Each sets its status
bit, and when more than one is logged in a cycle, the log takes the first and
``RegErrorOverflow`` is set, as given in :doc:`interface`.

Error cases
-----------

.. list-table::
   :header-rows: 1
   :widths: 24 34 18 24

   * - Event
     - Action
     - AXI answer
     - Log (``err_code_e``)
   * - AXI protocol violation (see `Protocol violations`_)
     - Nothing reaches the mesh. W beats of the burst are taken.
     - SLVERR for the whole burst
     - ``ERR_AXI_PROTOCOL``
   * - ``RESP_NDERR`` on Comp or CompData, ``RESP_DERR`` on Comp, or NDERR on
       the Comp of a WritePtl
     - The piece fails at once and its stream is fenced. An owned line is
       released with Evict.
     - SLVERR
     - ``ERR_NDERR``
   * - ``RESP_DERR`` on CompData
     - Every word of the line is poisoned.
     - data with poison, OKAY
     - ``ERR_DERR``
   * - Write or atomic timeout
     - The piece fails at once and its stream is fenced. The tag generation
       may stay marked.
     - SLVERR
     - ``ERR_WRITE_TIMEOUT``
   * - Read timeout
     - The piece fails. The tag generation stays marked. No fence.
     - SLVERR
     - ``ERR_READ_TIMEOUT``
   * - Write-back or Evict timeout
     - Reported only. The tracker keeps its data and waits. During a link
       drain its line is stranded (see `Stranded lines`_).
     - none
     - ``ERR_WB_TIMEOUT``
   * - Late response
     - Discarded. A late grant is answered with CompAck, and a late
       CompDBIDResp with cancelled data.
     - none
     - ``ERR_LATE_RESPONSE``, counted
   * - Correctable ECC error
     - Corrected on the read path.
     - none
     - counted in ``RegEccCorrected`` and sets the ``ERR_ECC_CORRECTED``
       status bit, not logged
   * - Uncorrectable ECC error
     - The word is poisoned (see :doc:`spec_line_buffer`).
     - poison
     - ``ERR_ECC_UNCORRECTED``, counted in ``RegEccUncorrected`` and logged
   * - Parity error on a received flit
     - The flit is dropped, apart from the second DAT flit of a Small-build
       line (see parity in :doc:`spec_coherent_port`), and the link drain
       starts.
     - SLVERR for what cannot finish
     - ``ERR_LINK_PARITY``
   * - Link protocol violation (see `Incoming-message checks`_)
     - The message is dropped and the link drain starts.
     - SLVERR for what cannot finish
     - ``ERR_LINK_PROTOCOL``
   * - The parked count rises above its threshold (see `Parked trackers`_)
     - none
     - none
     - ``ERR_PARKED``
   * - Committed line not written back, or not supplied to a snoop, when the
       link is reset
     - Its stream is fenced.
     - none, its B was already sent
     - ``ERR_LOST_LINE``

A non-data error on the Comp of an Evict is logged as ``ERR_NDERR`` and has no
other effect, because its piece has already failed.

Protocol violations
-------------------

rim_axi_in checks every AW and AR when it is accepted, and every W beat.

* The burst crosses a 4 KB boundary.
* AxBURST is ``2'b11``, or a WRAP burst has a length other than 2, 4, 8 or 16
  beats or an address not aligned to AxSIZE.
* AxSIZE is larger than the data bus.
* The stream in AxUSER is not below ``NumStreams``.
* An atomic has a reserved AWATOP value, or a size, alignment, AWLEN or AWBURST
  that :doc:`spec_atomics` does not allow.
* WLAST is set on a beat other than the burst's last, or clear on its last.

A violation found at AW or AR is answered with SLVERR for the whole burst. The
bridge takes AWLEN + 1 W beats for the burst, and returns ARLEN + 1 R beats with
SLVERR and zero data. The burst keeps its place in the per-ID order of B or R.

The bridge always takes AWLEN + 1 beats for an accepted AW. A WLAST violation
is found at the beat that breaks the rule. Pieces of the burst that were split
before that beat are performed normally. The piece that holds the beat and
every later piece are not performed, and B is SLVERR.

The ``no_snoop`` bit is accepted, and the access is handled coherently like any
other, which is always safe.

Fences
------

A stream is fenced by a non-data error on any of its pieces, by a timeout of
one of its writes or atomics, by a write or atomic of the stream that a link
drain fails, and by a committed line of the stream that a link reset loses. A
read timeout does not fence.

* The failing piece is marked failed at once, and the fence is set no later
  than the piece's order entry pops. The stream's bit in ``RegFenceLow`` or
  ``RegFenceHigh`` is set within the bound given under performance targets in
  :doc:`overview`.
* No later entry of the failing piece's stream list or pair list can get
  permission before the fence is set, because the failing piece is ahead of
  it. An ID-ordered entry of another pair of the stream whose permission is
  decided before the fence is set is performed normally. Heading the pair list
  is not permission, so a later ID-ordered write that heads its pair list but
  does not yet own its line when the fence is set fails (see
  :doc:`spec_ordering`). A failing read has already left its list, so later
  entries of its stream that got permission before its error arrived are
  performed normally.
* Entries earlier than the failing one complete normally.
* Every later entry of the stream that is not relaxed (ordered and ID-ordered
  writes, atomics and reads) and has not yet got permission fails, as given
  below.
* Relaxed writes and atomics of the stream, and every other stream, go on.
* Owned lines of failed entries are released with Evict.

An entry that is not relaxed fails as soon as it heads its stream list, or for
an ID-ordered entry its pair list, while its stream is fenced, whether or not it
owns its line. Whether it requests ownership before that is free, but any line
it owns when it fails is released with Evict.

The fence stays until software writes a one to the stream's bit in
``RegFenceClearLow`` or ``RegFenceClearHigh``. Entries that reach their head
two or more cycles after the access phase of that APB write see the fence
cleared, and one that reaches it in the cycle between may see it either way.
An error that sets the fence in the cycle in which the clear reaches rim_order
leaves it set.

After the clear, the stream must return to full throughput within the bound
given under performance targets in :doc:`overview`. In the Large build full
throughput is the rate target for one stream of ordered full-line writes. The
Small build has no rate target, so there full throughput is at least 0.9 of
the rate that the same writes reach on the same stream without a fence. The
rate is taken over the second half of the bound after the traffic starts,
and test_fence_target measures the rate without a fence and the rate after
the clear in one run.

Tag generations and late responses
----------------------------------

A response is expected when its ``txn_id`` is the tag of a tracker that waits
for that response from the home in its ``home`` field. It is late when its
``txn_id`` names a tracker index and a generation that is marked outstanding
(see :doc:`spec_trackers`). A response whose ``txn_id`` names a marked
generation but whose ``home`` field is not the home of the request that the
generation waits for is neither expected nor late. A CreditGrant is never
late. It is unexpected only when it overtakes its RetryAck, as given below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Late response
     - Action
   * - Comp of a MakeUnique without error, or CompData of a ReadUnique
       without ``RESP_NDERR``
     - CompAck is sent at once. The line is not kept. This is safe because
       every grant is of a clean line.
   * - Comp or CompData of these requests with an error that grants no
       ownership
     - Discarded, with no CompAck.
   * - CompDBIDResp of a WritePtl
     - Cancelled data (``DAT_WRITE_BACK_CANCEL``) is sent.
   * - Any other response
     - Discarded.

Every late response is counted in ``RegLateResponses``. The mark of the
generation clears with the last response of its request (the Comp or CompData
of a grant, the Comp of a WritePtl, the CompData of a ReadOnce) or with a
RetryAck, and all marks clear when the link is reset.

Parked trackers
---------------

A tracker whose four tag generations are all marked outstanding is parked
when it is freed, as given under tags and generations in
:doc:`spec_trackers`. It stays out of the free list and the reservations
until a late response clears one of its marks, or the link reset clears them
all. ``RegParkedCount`` shows how many trackers are parked. The count
follows the trackers two cycles later.

An error of code ``ERR_PARKED`` is logged when ``RegParkedCount`` rises above
``RegParkedThreshold``, whether a tracker was parked or software wrote a
threshold below the count. It is not logged again until the count has come
down to the threshold or below. The threshold resets to zero, so by default
the first parked tracker is logged. The event carries no stream, tracker or
address, and those fields of the first-error log read as zero.

Incoming-message checks
-----------------------

rim_link and rim_trk check every message that arrives with good parity. Each of
these is a link protocol violation.

* An RSP opcode other than Comp, CompDBIDResp, RetryAck or CreditGrant, or a
  DAT opcode other than CompData.
* ``err`` of 3 on any message, or any response error on CompDBIDResp or
  CreditGrant.
* A ``txn_id`` with a bit set above the tag, in any message other than a
  CreditGrant.
* A Small-build DAT flit whose ``beat`` is not the one expected, so that the
  second flit of a message does not follow its first, or a second flit whose
  ``txn_id`` or ``home`` differs from that of the first.
* A response that is neither expected nor late.
* A CreditGrant from a home none of whose RetryAcks is still waiting for its
  grant. rim_link finds it with the count per home given under retry and
  credit grants in :doc:`spec_coherent_port`, and the check is made only
  while no link error has been found since the link came up.
* A response other than Comp to an Evict, a RetryAck included, because the
  home never refuses an Evict.
* A RetryAck to a WriteBackFull, because the home never refuses a
  WriteBackFull. The WriteBackFull is not sent again, and its committed line
  is stranded (see `Stranded lines`_).

The mesh's obligations on credits and on the link acknowledge, given in
:doc:`spec_coherent_port`, are not checked.

Link drain and reset
--------------------

The drain starts on a link parity error, on a link protocol violation, or when
software requests one through ``drain_request`` or ``hold_down`` in
``RegControl``. A drain that is already in progress is not restarted.

While the link is in ``LINK_DRAIN`` the bridge behaves as follows.

* AW and AR are not accepted. W beats of accepted bursts are still taken.
* Flits with bad parity are handled and logged as in ``LINK_UP``.
* No ReadOnce, ReadUnique, MakeUnique or WritePtl is sent that was not sent
  before the drain began. WriteBackFull and Evict are still sent.
* Every write and atomic that has not committed fails, and so does every read
  that has not sent its ReadOnce. Reads whose ReadOnce was sent, and WritePtls
  that were sent, complete normally. An owned write or atomic whose ready bit
  is high in the first drain cycle still takes a grant that rim_order picks
  from that bit, and otherwise fails in the next cycle (see ready bits in
  :doc:`spec_trackers`).
* Failed pieces that own their line release it with Evict. Failed pieces with
  a request outstanding wait for its response.
* Committed lines are written back.
* Snoops are answered, and B and R are returned, as usual.
* The stream of every write or atomic that the drain fails is fenced.

The drain ends when all of these hold, or when the drain timeout has passed
since it began.

* No tracker waits for the mesh or holds a line, except for stranded lines
  (see `Stranded lines`_).
* Every snoop or write-back line that the line buffer has accepted has been
  sent, the last flit of a Small-build line included.
* Every snoop whose SNP flit arrived while the link was in ``LINK_UP`` or
  ``LINK_DRAIN`` has been answered. A snoop is answered when its SnpResp, or
  the last flit of its SnpRespData, is sent. The drain therefore also waits
  in every cycle in which an SNP flit arrives or sits in the receive register
  of rim_link, and while a snoop is in the snoop queue, in the snoop pipeline
  or in the SnpResp queue, or has its SnpRespData still to be taken by the
  link.
* No flit is handed to the link's output registers in that cycle, so the last
  flit is on the wire while the request is still high.

A mesh that keeps sending snoops keeps the drain going until the drain
timeout ends it. The timeout is ``drain_timeout`` in ``RegLinkControl`` times
256 cycles, and zero waits without a timeout. In the last drain cycle at the
timeout the bridge starts no flit. The bridge then drops
``rim_mesh_link_req`` and waits in ``LINK_DEACTIVATE`` for the acknowledge to
fall, and the link reset in ``LINK_RESET`` follows.

* Credits, receive buffers, the snoop queue, kept CreditGrants, retry lists
  and tag generation marks are cleared, and parked trackers return to the free
  list.
* Every tracker is freed. Every piece that was not yet answered fails, and its
  burst is answered with SLVERR in the normal per-ID order. Pieces of such a
  burst that were not yet split are never performed (see :doc:`spec_ordering`
  for bursts at the link reset). The stream of
  every write or atomic that fails here is fenced, as during the drain.
* A committed line whose WriteBack data was not sent, or whose SnpRespData
  had not left the link, is logged as ``ERR_LOST_LINE`` and its stream is
  fenced. This log entry takes the place
  of any other error its tracker had not yet reported. An atomic whose ALU
  has not yet written its row is not committed, so the reset fails it like
  any other unfinished write.
* Snoop data and WriteBack data still queued in the line buffer are dropped,
  and a CompAck still waiting for the link is dropped. None of them is sent
  after the link comes up again.
* WriteBack or WritePtl data that rim_trk had already loaded for the line
  buffer when the reset came is still accepted after the reset. The link takes
  the line while it is closed and drops it, and only then is the tracker
  freed (see the freeing rules in :doc:`spec_trackers`).

The link then goes to ``LINK_DOWN``. It comes up again, unless ``hold_down``
is set, once every lost line is logged, so that its stream is fenced before
the first new request is accepted. Normal fence rules apply during the drain and after the restart, until
software clears each fence.

While ``hold_down`` keeps the link in ``LINK_DOWN``, each new AW and AR is
accepted and answered with SLVERR at once, without reaching the mesh.

Stranded lines
~~~~~~~~~~~~~~

A link error can take away the only response that a tracker waits for. An
RSP flit with bad parity is dropped whole, a CompDBIDResp with a response error
is dropped as a protocol violation, and a RetryAck to a WriteBackFull ends
the wait without the CompDBIDResp. A tracker in ``TRK_WRITE_BACK`` or
``TRK_EVICT`` then strands its line instead of holding the drain.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - When the line is stranded
   * - RetryAck to a WriteBackFull
     - at once, whether or not the drain has begun
   * - Write-back or Evict wait timed out (``ERR_WB_TIMEOUT``)
     - when the drain begins, or at the timeout if the drain is already on

A stranded tracker stays in its state. It sends nothing, and a snoop still
takes a committed line with SnpRespData. It no longer counts as waiting for
the mesh, so the drain ends without it. A response that still arrives for its
tag is taken as usual and ends the stranding. At the link reset a committed
line that no snoop has taken is logged as ``ERR_LOST_LINE`` and its stream
is fenced, as for any committed line that was not written back. A stranded
Evict holds no line and ends at the link reset.

A lost CompDBIDResp or Evict Comp therefore holds the drain until the wait
times out (see completion timers in :doc:`spec_trackers`), or until the drain
timeout if that comes first. With both ``RegTimeoutBase`` and
``drain_timeout`` at zero, such a drain does not end, so keep at least one of
them set.
