Trackers
========

Every piece is held by one tracker from allocation until it is freed. The
tracker array sits in rim_trk. Its state per tracker is ``trk_state_e``, and
the piece kind is ``piece_kind_e``.

Allocation
----------

Writes and atomics take a write-class tracker and reads take a read-class
tracker. Each class may use its reserved trackers (``ReservedWriteTrackers`` or
``ReservedReadTrackers``) and the shared ones. A read piece can be allocated
only while fewer than ``NumTrackers - ReservedWriteTrackers`` read-class
trackers are in use, and a write piece only while fewer than
``NumTrackers - ReservedReadTrackers`` write-class trackers are in use.

Allocation takes one piece per cycle in total, because each allocation searches
the line-address CAM once. When a read piece and a write piece both wait, the
read piece is allocated, unless the waiting write piece has lost
``WriteStarveLimit`` (4) consecutive cycles. In that case the write piece is
allocated in the next cycle. A read that meets no waiting write is allocated at
once, so an unloaded read keeps its latency.

Trackers are taken from a free list. The tracker's new tag generation is the
next generation after its last one that is not marked outstanding (see
`Tags and generations`_). The loss count of the tracker is cleared at
allocation.

The allocation search returns the chain tail of the piece's line, if any
tracker in use holds that line address. The new tracker is then chained behind
the tail (see `Collision chains`_).

Tracker states
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - State
     - Meaning
   * - ``TRK_FREE``
     - In the free list, or parked.
   * - ``TRK_CHAINED``
     - Waits until the tracker ahead of it on the same line is freed.
   * - ``TRK_WAIT_ORDER``
     - Waits for permission from rim_order before it may send its request. A
       read waits here for its release, and an escalated write or atomic
       waits here for commit permission.
   * - ``TRK_REQUEST``
     - Wants to send its request on REQ. The request is a ReadOnce,
       ReadUnique, MakeUnique or WritePtl, or the Evict of a failed owned
       line.
   * - ``TRK_WAIT_GRANT``
     - Its request is sent and it waits for Comp or CompData.
   * - ``TRK_RETRY_WAIT``
     - Its request was refused with RetryAck and it waits for a CreditGrant
       from that home. The request is sent again from this state.
   * - ``TRK_FILL``
     - The CompData of its ReadUnique is queued in rim_lbuf, and the tracker
       waits for the report of its row write (see `Fills`_).
   * - ``TRK_OWNED``
     - It owns the line and its row holds the complete line, but it has not
       committed.
   * - ``TRK_ATOMIC``
     - The atomic ALU works on its row. The line is still uncommitted.
   * - ``TRK_COMMITTED``
     - The piece is committed and its WriteBackFull is not yet sent.
   * - ``TRK_WRITE_BACK``
     - WriteBackFull is sent and it waits for CompDBIDResp, or holds its
       stranded line (see stranded lines in :doc:`spec_errors`).
   * - ``TRK_WB_DATA``
     - CompDBIDResp has arrived and the WriteBack data, valid or cancelled,
       is being sent.
   * - ``TRK_READ_DATA``
     - Read data has arrived and R beats are being returned.
   * - ``TRK_WRITE_PTL``
     - An escalated write's WritePtl is in progress.
   * - ``TRK_EVICT``
     - Evict is sent and it waits for Comp. Its first response ends the wait
       (see `Retry and credit grants`_).
   * - ``TRK_DONE``
     - Its work on the mesh is done. It waits to leave its lists, or for its
       R beats to be sent.

Life of each kind of piece
--------------------------

The tables give the normal life of each kind. A chained piece first waits in
``TRK_CHAINED``. A refused request waits in ``TRK_RETRY_WAIT`` and is sent
again from there, as described under `Retry and credit grants`_. A
tracker whose line is taken by a snoop in ``TRK_OWNED`` or ``TRK_ATOMIC``
returns to ``TRK_REQUEST`` and requests the line again, as described under
losses in :doc:`spec_coherent_port`, unless its piece has failed (see
`Commit`_).

Full-line write
~~~~~~~~~~~~~~~

A write piece whose byte mask covers all 64 bytes is ``KIND_WRITE_FULL``.

.. list-table::
   :header-rows: 1
   :widths: 8 32 60

   * - Step
     - State
     - Action
   * - 1
     - ``TRK_REQUEST``
     - The piece's bytes, byte mask and W poison are written to its row. The
       tracker sends MakeUnique.
   * - 2
     - ``TRK_WAIT_GRANT``
     - Comp arrives. This is the grant.
   * - 3
     - ``TRK_OWNED``
     - CompAck is sent (see `CompAck rule`_). The tracker waits for commit
       permission.
   * - 4
     - ``TRK_COMMITTED``
     - With permission, the tracker commits and its order entry pops. It sends
       WriteBackFull at once.
   * - 5
     - ``TRK_WRITE_BACK``
     - CompDBIDResp arrives.
   * - 6
     - ``TRK_WB_DATA``
     - The line is sent as WriteBack data, with the line's poison bits.
   * - 7
     - ``TRK_DONE``
     - The tracker is freed once its entry has left its stream list and its
       pair list.

Partial write
~~~~~~~~~~~~~

A write piece whose byte mask does not cover all 64 bytes is
``KIND_WRITE_PARTIAL``. A piece with an empty mask is a partial write too.

.. list-table::
   :header-rows: 1
   :widths: 8 32 60

   * - Step
     - State
     - Action
   * - 1
     - ``TRK_REQUEST``
     - The piece is written to its row. The tracker sends ReadUnique.
   * - 2
     - ``TRK_WAIT_GRANT``
     - CompData arrives. This is the grant.
   * - 3
     - ``TRK_FILL``
     - The CompData bytes are written into the row under the inverse of the
       piece's byte mask, and the line's poison is recomputed (see
       :doc:`spec_line_buffer`).
   * - 4
     - ``TRK_OWNED``
     - When rim_lbuf reports the row write, CompAck is sent. The tracker
       waits for commit permission.
   * - 5 to 8
     - ``TRK_COMMITTED`` to ``TRK_DONE``
     - As steps 4 to 7 of a full-line write.

Read
~~~~

A read piece is ``KIND_READ``.

.. list-table::
   :header-rows: 1
   :widths: 8 32 60

   * - Step
     - State
     - Action
   * - 1
     - ``TRK_WAIT_ORDER``
     - The tracker waits for its release by rim_order (see
       :doc:`spec_ordering`). A read released at allocation skips this state.
   * - 2
     - ``TRK_REQUEST``
     - The tracker sends ReadOnce.
   * - 3
     - ``TRK_WAIT_GRANT``
     - CompData arrives.
   * - 4
     - ``TRK_READ_DATA``
     - The data is written to the row, or passed straight to rim_rd when the
       piece's R beats are next in order (the fabric-data bypass).
   * - 5
     - ``TRK_DONE``
     - The tracker is freed when rim_rd has sent the piece's last R beat.

A ReadOnce does not give ownership, so a read never sends CompAck and never
answers a snoop with data.

Atomic
~~~~~~

An atomic is ``KIND_ATOMIC``. Its operands are held in the rim_atom operand
buffer and its row receives the whole line.

.. list-table::
   :header-rows: 1
   :widths: 8 32 60

   * - Step
     - State
     - Action
   * - 1
     - ``TRK_REQUEST``
     - The tracker sends ReadUnique.
   * - 2
     - ``TRK_WAIT_GRANT``, ``TRK_FILL``
     - CompData arrives and fills the whole row. The tracker waits for the
       report of the row write.
   * - 3
     - ``TRK_OWNED``
     - CompAck is sent. The tracker waits for commit permission.
   * - 4
     - ``TRK_ATOMIC``
     - The ALU reads the row, writes the result line and hands the original
       value to rim_rd. The row write is the atomic's commit, and its order
       entry pops.
   * - 5
     - ``TRK_COMMITTED`` onwards
     - As a committed write, from step 4 of a full-line write.

Escalated write
~~~~~~~~~~~~~~~

A write whose tracker has counted ``LossEscalateCount`` (4) losses escalates.
It no longer requests ownership.

.. list-table::
   :header-rows: 1
   :widths: 8 32 60

   * - Step
     - State
     - Action
   * - 1
     - ``TRK_WAIT_ORDER``
     - The tracker waits for commit permission.
   * - 2
     - ``TRK_WRITE_PTL``
     - The tracker sends WritePtl. CompDBIDResp arrives, and the tracker sends
       WritePtl data with the piece's bytes, byte mask and W poison. The home
       performs the write and sends Comp.
   * - 3
     - ``TRK_DONE``
     - The Comp makes the write visible and its order entry pops. The tracker
       is freed once its entry has left its lists.

An escalated write holds its stream's commit pointer from its permission until
the Comp arrives.

Escalated atomic
~~~~~~~~~~~~~~~~

An atomic that has counted ``LossEscalateCount`` losses waits in
``TRK_WAIT_ORDER`` for commit permission and only then sends ReadUnique. It
therefore already has permission when its grant arrives. It fills its row, runs
the ALU, commits and only then sends CompAck, so it cannot be lost again.

Failed piece
~~~~~~~~~~~~

A piece fails when rim_order finds its stream fenced at the head of its list,
when one of its requests gets a non-data error or times out, or when a link
drain fails it (see :doc:`spec_errors`). What the tracker does depends on how
far the piece has gone.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Where the piece is
     - What the tracker does
   * - No request sent, or refused and waiting for a CreditGrant
     - Goes to ``TRK_DONE`` and leaves the retry list of its home.
   * - Request sent, no response yet
     - Waits for the response. A grant that then arrives is answered with
       CompAck and the line is released with Evict. A response with an error
       that grants nothing ends the wait without CompAck.
   * - Owns the line, uncommitted
     - Goes to ``TRK_REQUEST`` with Evict as its request. Once the Evict
       is sent, it waits in ``TRK_EVICT`` for Comp. A snoop that takes the
       line before the Evict is sent is answered with SnpResp, and the Evict
       is then not sent, because the bridge no longer holds the line.
   * - Read with data on its way to R
     - Its remaining beats are answered with SLVERR.

A failed piece is answered once, by its burst's B (or by its R beats), and its
order entry pops as soon as it fails.

Freeing
-------

A tracker is freed when all of these hold.

* Its work on the mesh is done (``TRK_DONE``).
* Any WriteBack or WritePtl data that it handed to the line buffer has been
  taken by the link. Freed earlier, the tracker would let the next tracker on
  its line send a request that reaches the home ahead of that data. The gap is
  widest in the Small build, where a line leaves as two DAT flits.
* No fill of its row is still queued in rim_lbuf. A read's fabric data is
  written to the row even when it was passed to rim_rd on the bypass, and the
  next tracker of the row must not receive that write's report.
* Any line that it supplied to a snoop has been taken by the link as
  SnpRespData. rim_snp reports the supply on ``snp_trk_supply_done`` in the
  cycle after the link takes that line, for the same reason.
* Its entry has left its stream list and, for a write or atomic, its pair
  list. A relaxed write that finished early therefore stays allocated until its
  entry reaches the head of its stream list and pops.
* For a read or an atomic that returns data, rim_rd has sent its last R beat.
* The tracker ahead of it on the same line, if any, has been freed. A chained
  piece that fails therefore keeps its place in the chain.

A free tracker is in no list. This is checked by an assertion.

Collision chains
----------------

At most one tracker per line may request or hold the line. A piece whose
allocation search finds a tracker in use on the same line is chained behind the
chain tail in ``TRK_CHAINED``. It sends nothing on the mesh until the tracker
ahead of it is freed, and therefore not before that tracker's data for the line
has left the bridge (see `Freeing`_). Chains follow allocation order, so
pieces of one line are performed in the order in which they take their
trackers, whatever their streams or kinds. This can differ from arrival order
for pieces of different streams, and a read held aside in rim_axi_in can be
passed by later pieces, as given under splitting and held reads in
:doc:`spec_ordering`. A write piece's data
is still written to its own row while it is chained. A read chained behind a
read waits as well, which is allowed to be slow.

Fills
-----

CompData that a tracker takes is written to its row by a fill command to
rim_lbuf in the next cycle. The fill waits in the queue of its line-buffer bank
behind earlier fills, and behind W pieces and reads of the bank that rank above
it, so its row write can come several cycles later. rim_lbuf reports each row
write on ``lbuf_trk_fill_done``, one report per bank per cycle, in the cycle of
the write.

A tracker counts a fill as done only at that report. It stays in ``TRK_FILL``
until then, and only then becomes ``TRK_OWNED`` (or ``TRK_ATOMIC`` with
permission), sends CompAck and may commit. A snoop, a write-back and the atomic
ALU therefore never read a row whose fill is still queued. rim_lbuf keeps an
assertion that no snoop read meets a queued write of its row.

A tracker has at most one fill in flight. A tracker whose fill is still queued
sends no request and is not freed. A snoop that reaches a tracker in
``TRK_FILL``, which only a home that breaks the protocol sends, releases the
line at once with SnpResp. The tracker then sends its CompAck without waiting
for the fill, since it no longer holds the line, but the request that
re-acquires the line waits for the report of the earlier fill. The answers to
the other snoops that the protocol rules out are given under snoops in
:doc:`spec_coherent_port`.

Commit
------

A write piece commits in the cycle in which it has commit permission and its
row holds the complete owned line (``TRK_OWNED``). The commit is a state change
only. The row already holds the piece's bytes and, outside the byte mask, the
owned line's bytes, but a snoop receives no data from an uncommitted row.

A commit and a snoop of one tracker are decided in one stage of the tracker
pipeline. When both come in the same cycle, the commit wins and the snoop is
answered with the committed line. The snoop lock lowers the tracker's ready
bits in the snoop's cycle, so the two meet only when the commit grant answers
the ready bit of the cycle before (see `Ready bits`_).

A snoop that takes the line of a piece that has failed, or that fails in the
same cycle, is answered with SnpResp and no data, and the tracker goes to
``TRK_DONE`` without requesting the line again. The piece's burst may already
have been answered, so a failed piece never sends a ReadUnique or MakeUnique,
and the only request it still sends is the Evict of a line it owns.

The commit of an atomic is its ALU row write. A snoop decided before that write
releases the line, and the ALU result is discarded.

Ready bits
----------

A tracker tells rim_order on two ready bits that it can take a grant.

.. list-table::
   :header-rows: 1
   :widths: 28 46 26

   * - Bit
     - High in
     - Grant it takes
   * - ``trk_order_commit_ready``
     - ``TRK_OWNED``, for a full-line or partial write
     - ``GRANT_COMMIT``
   * - ``trk_order_start_ready``
     - ``TRK_OWNED``, for an atomic without commit permission, and
       ``TRK_WAIT_ORDER``, for an escalated write or atomic
     - ``GRANT_START``

The bits come from registers, and each carries a promise. A tracker whose bit
is high in one cycle is, in the next cycle, still in a state that takes the
grant, unless a grant or a link reset of the first cycle has moved it. You may
therefore answer a ready bit in its own cycle or in the next, and a grant that
answers the bit of the cycle before is taken even when the bit has fallen
since. Today's rim_order grants in the cycle of the bits, and a grant register
in rim_order would grant one cycle later.

Three events can move a tracker out of ``TRK_OWNED`` or ``TRK_WAIT_ORDER``
without a grant, a snoop, a link drain and a link reset. The table gives what
each of them, and a grant, does to the ready bits. A fail grant is a grant like
the others.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Event in a cycle
     - Ready bits in the next cycle
     - What follows
   * - rim_snp pops a snoop whose line the tracker holds and names the
       tracker on ``snp_trk_snoop_lock``
     - Both low
     - The snoop reaches the tracker on ``snp_trk_snoop`` in the next cycle
       and is decided together with any grant of that cycle (see `Commit`_).
   * - Link drain, tracker in ``TRK_OWNED``
     - Both low, for as long as the drain lasts
     - The tracker evicts its line and fails in the first drain cycle in
       which its ready bits are low and no grant arrives, so a grant picked
       in its last ready cycle is still taken.
   * - Link drain, escalated write or atomic in ``TRK_WAIT_ORDER``
     - Unchanged
     - The tracker leaves only with its start grant, which the drain then
       fails.
   * - Link reset
     - Low, because every tracker is flushed
     - No grant is owed, because rim_order empties its lists at the same
       reset.
   * - Grant to the tracker
     - Low, because the tracker leaves the state
     - The grant is taken.

The lock reaches rim_trk late in its cycle, behind the 42-bit line compare of
the CAM, so it is the last gate in front of the two ready registers. The rim_trk
checker asserts the promise, that each ready bit follows the state, the lock
and the drain as the table gives, and that a commit or start grant only meets a
tracker that can take it and whose bit was high in that cycle or the one
before.

CompAck rule
------------

The bridge sends CompAck for every grant, and only once the granted line is
complete in the row. A Comp with ``RESP_NDERR`` or ``RESP_DERR``, or a
CompData with ``RESP_NDERR``, grants no ownership and is not a grant. It gets
no CompAck, and the piece fails (see :doc:`spec_errors`).

* After the Comp of a MakeUnique, CompAck may be sent at once, because the
  row already holds the full line.
* After the CompData of a ReadUnique, CompAck is sent once rim_lbuf reports
  the row write of the fill (see `Fills`_).
* A tracker that already has commit permission when its grant arrives commits
  first and sends CompAck after the commit. An atomic sends it after its ALU
  row write.

The home sends no snoop for the line to the bridge before the CompAck, so a
tracker that commits before its CompAck cannot be lost. No snoop ever waits
for a commit.

Retry and credit grants
-----------------------

A home may refuse a request with RetryAck. The tracker then leaves the
outstanding state, joins the retry list of that home in ``TRK_RETRY_WAIT`` and
waits for a CreditGrant. The protocol rules for grants are given in
:doc:`spec_coherent_port`. When a grant is assigned to the tracker, rim_req
sends the request again straight from ``TRK_RETRY_WAIT``, with ``credited``
set, and the tracker moves on as it would from ``TRK_REQUEST``.

The home never refuses an Evict. A tracker in ``TRK_EVICT`` ends its wait at
the first response of its tag. A Comp ends it normally. Any other response,
a RetryAck included, is a link protocol violation and is reported through the
same path as every other unexpected message, which starts the link drain (see
:doc:`spec_errors`). The Evict is not sent again, and the tracker goes to
``TRK_DONE``, so the drain does not wait for a Comp that will not come.

The home never refuses a WriteBackFull either. A RetryAck to it is reported
as a link protocol violation in the same way, and the WriteBackFull is not
sent again. The tracker stays in ``TRK_WRITE_BACK`` with its committed line,
which is now stranded. A snoop can still take the line with SnpRespData, the
drain does not wait for the tracker, and at the link reset the line is logged
as lost unless a snoop has taken it (see stranded lines in
:doc:`spec_errors`).

Tags and generations
--------------------

The tag of a piece is ``tag_t``, the tracker index with a generation of
``GenWidth`` (2) bits. It goes in ``txn_id`` with zeros above it.

When a wait for a response times out while a request is outstanding at the
home, the piece is answered on AXI and the tracker may be freed, but the
generation of that tag stays marked outstanding. A tracker reused later takes
the next generation that is not marked. A mark clears when the last response
of that tag arrives or when the link is reset. A RetryAck ends the outstanding
state, so a timeout while waiting for a CreditGrant marks nothing.

A tracker whose four generations are all marked is parked. It stays out of the
free list and does not count against either reservation until one of its marks
clears. ``RegParkedCount`` shows the number of parked trackers, and an error of
code ``ERR_PARKED`` is logged when that number rises above
``RegParkedThreshold`` (see parked trackers in :doc:`spec_errors`).

Completion timers
-----------------

A tracker times every wait for a response from the mesh, which covers the
states ``TRK_WAIT_GRANT``, ``TRK_RETRY_WAIT``, ``TRK_WRITE_BACK``,
``TRK_EVICT`` and the waits for CompDBIDResp and Comp in ``TRK_WRITE_PTL``.
Waits for order permission, for a chain or for the AXI port are not timed.

A free-running tick is generated every ``RegTimeoutBase`` cycles. Each tracker
counts the ticks seen since its current wait began, and the wait times out at
the third tick. A wait therefore times out after more than two and at most
three times ``RegTimeoutBase`` cycles. A value of zero in ``RegTimeoutBase``
stops the tick, and no wait times out. A response that arrives in the same
cycle as the timeout is taken and the timeout is dropped.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Wait that times out
     - Result
   * - Read, in ``TRK_WAIT_GRANT``
     - The read fails and its beats return SLVERR. The generation stays
       marked. The stream is not fenced. Logged as ``ERR_READ_TIMEOUT``.
   * - Write or atomic, in ``TRK_WAIT_GRANT`` or ``TRK_WRITE_PTL``
     - The piece fails and its stream is fenced. The generation stays marked.
       Logged as ``ERR_WRITE_TIMEOUT``.
   * - Any piece, in ``TRK_RETRY_WAIT``
     - As above for its kind, but nothing is marked.
   * - ``TRK_WRITE_BACK`` or ``TRK_EVICT``
     - Logged once as ``ERR_WB_TIMEOUT`` and nothing else. The tracker keeps
       its data and goes on waiting without a timer. During a link drain the
       timed-out wait no longer holds the drain (see stranded lines in
       :doc:`spec_errors`).

An escalated write that times out after its WritePtl data was sent may still be
performed by the home, even though the write is answered with SLVERR.
