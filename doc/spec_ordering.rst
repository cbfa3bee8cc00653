Ordering
========

The bridge acquires ownership for many lines at once but makes writes visible
in the order that their stream requires. The order lists in rim_order decide
when a piece may commit or, for a read, when it may be issued. A transaction
that has not yet reached a tracker waits only for transactions accepted
before it and for a free tracker. A piece that holds a tracker waits only for
pieces that took their trackers before it, on its stream list, its pair
list, its line's collision chain or in the R order of its ARID, besides the
mesh and the AXI manager. Every tracker is therefore freed in the end, and
the waits can never form a cycle.

Order classes
-------------

AWUSER selects the order class of a write or atomic (``order_class_e``).

.. list-table::
   :header-rows: 1
   :widths: 15 15 25 45

   * - ``relaxed``
     - ``id_ordered``
     - Class
     - Commit permission when
   * - 0
     - 0
     - ``ORDER_ORDERED``
     - the piece is the head of its stream list
   * - 1
     - 0
     - ``ORDER_RELAXED``
     - at once, so it commits as soon as it owns its line
   * - 0
     - 1
     - ``ORDER_ID_ORDERED``
     - the piece is the head of its pair list
   * - 1
     - 1
     - ``ORDER_ID_ORDERED``
     - as above. The stricter class is taken.

A read is released when it is the head of its stream list, which means that
every earlier write and atomic of its stream is visible or failed. ARUSER's
``relaxed`` and ``id_ordered`` bits are ignored, so a read never passes an
earlier write of its stream, whatever that write's class.

Relaxed and ID-ordered writes stay in the stream list, so every later ordered
write and every later read of the stream still waits for them. Writes of one
stream with different AXI IDs are ordered with each other unless they are
relaxed or ID-ordered.

Stream lists
------------

Each stream has one order list, a linked list over tracker indices in arrival
order. Every write, atomic and read piece of the stream joins it when the piece
is allocated. The head of the list is the stream's commit pointer.

The head pops when its entry is done for ordering.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Head entry
     - Pops when
   * - Write
     - its commit is decided
   * - Escalated write
     - the Comp of its WritePtl arrives
   * - Atomic
     - its ALU result is written into its row
   * - Read
     - at once, because a read at the head is released to issue
   * - Any failed entry
     - it fails

A relaxed write that committed early pops as soon as it reaches the head.

Each stream keeps its head and the next two entries in registers, fetched ahead
from the list. Each list entry stores two links, one to the next entry and one
to the entry after next. The second link is written when the entry after next
arrives, so that the two successors of a popped pair can be fetched in
parallel. A stream can therefore commit and pop two consecutive owned lines per
cycle. Up to two pops per cycle are supported in total, and both may come from
one stream. This catch-up rate drains the backlog that builds up while a lost
line stalls the commit pointer.

Pair lists
----------

Each (stream, AXI ID) pair has a second list. Every write and atomic joins the
pair list of its stream and AWID when it is allocated, whatever its class. The
tail of a pair list is found at allocation by a search of the write trackers
for the pair's tail flag. A pair-list head pops when it is visible or has
failed. An ID-ordered piece has commit permission when it is the head of its
pair list, so it waits for every earlier write of its pair, including ordered
and relaxed ones, and for nothing else.

Read release
------------

A read is released to issue its ReadOnce when it becomes the head of its stream
list. A read whose stream has no write or atomic in its list and none being
split when the read is allocated is released at allocation, without waiting for
a list pop. This fast path gives the unloaded read latency.

Splitting and held reads
------------------------

A write burst enters its stream list one piece at a time, in address order for
INCR and in beat order for WRAP. A piece enters once the last beat that falls
in its line has been taken, because it carries the merged bytes of all those
beats. A WRAP burst that starts inside a line comes back to that line with its
last beats, so the piece of its start line enters after every other piece of
the burst.

A read burst is split into one piece per visit of a line, in beat order, and
each piece returns the beats of its own visit. A WRAP read that starts inside
a line requests its start line once per visit, with two pieces that each take
their own tracker, send their own ReadOnce and take their own place in the
line's collision chain. The first of them ends after its own beats, so no
tracker holds a line while it waits for a later piece of its own burst. A
write of another stream to the start line that takes its tracker between the
two pieces is performed between the two visits.

An AR is not split into pieces until every AW of its stream that was
accepted before it has all its pieces in the list. rim_axi_in counts, per
stream, the accepted AWs that are not yet fully split, and holds such an AR
aside so that reads of other streams go on.

A held AR keeps its place in its stream. An AW is not split until every AR of
its stream that was accepted before it has all its pieces in the list, so a
later write never reaches the list, or the mesh, ahead of an earlier read of
its stream. An AR and an AW accepted in the same cycle count as AW first.
rim_axi_in counts, per stream, the ARs that have entered the splitter and those
whose last piece has left it. Each AW records the first count when it is
accepted and waits at the head of the burst queue until the second count
reaches it. The wait holds the W channel, and with it every later write, but
no read and no earlier write. Every wait still points at an earlier arrival,
because a held AR waits only for earlier AWs of its stream and for an earlier
AR of its ID.

An AR is also not split while an earlier AR with the same ARID is held aside.
Reads with other IDs go on. Without this rule, later reads of that ID could take
every read tracker while their R beats wait for the held read, which could then
never be allocated.

A read of another ARID can therefore be split ahead of an earlier read that is
held aside, also when both reads belong to one stream. Its pieces take their
trackers first, so on a line that both reads touch, the later read is chained
ahead and performed first (see collision chains in :doc:`spec_trackers`). When
both belong to one stream, no write of that stream was accepted between them,
because such a write would wait for the held read and the later read for the
write. Reads with one ARID are always split in arrival order.

Burst records and B
-------------------

A write burst record is taken when an AW is accepted, and AW is not accepted
while every one of the ``NumWriteBursts`` records is in use. A record is freed
when its B is loaded into the B output register, so with BREADY low the bridge
accepts ``NumWriteBursts`` + 1 AWs. The record counts the pieces of the burst
that are not yet visible or failed, and collects their errors. The
burst-record table is separate from the trackers, so a stalled B channel holds
records but not trackers.

B is sent once every piece of the burst is visible or failed and the burst's
last W beat has been taken. The second condition matters only when pieces are
resolved before all beats have arrived, after a WLAST violation or a link
reset. BRESP is SLVERR if any piece failed, and OKAY otherwise. B is returned in per-AWID order across
all streams, that is in the order in which the AWs of one AWID were accepted,
through a per-ID chain of burst records. B of different AWIDs may be sent in
any order.

R order
-------

A read burst record is taken when an AR is accepted. For an AtomicLoad,
AtomicSwap or AtomicCompare it is taken when the atomic's W beat arrives, before
its piece reaches a tracker, because only the WLAST of that beat tells whether
the record is answered by the atomic or is an error record. The atomic's W beat
waits while every record is in use. This gives the same R order as a record
taken at AW acceptance, since an AXI5 manager may not use the atomic's AXI ID
for any other outstanding transaction, and if it does, the order of that ID's
R beats is free (see :doc:`spec_atomics`). AR is not accepted while every one of
the ``NumReadBursts`` records is in use. rim_rd
returns the beats of a burst in beat order, and the bursts of one ARID in the
order in which their ARs were accepted, across all streams. Beats of different
IDs may be interleaved, and their order is free.

Each R beat carries the response of the piece it comes from. RRESP is SLVERR
for a beat of a failed piece and OKAY otherwise. The data and RUSER of an
SLVERR beat are free, except for the beats whose data :doc:`spec_errors`,
:doc:`spec_atomics` and `Bursts at the link reset`_ give. RUSER carries the
poison bits of the beat's 64-bit words. Bits of words with no active byte lane
are free.

Bursts at the link reset
------------------------

Every transaction accepted on AW or AR before a link reset is answered exactly
once, with one B and, for a read or an atomic that returns data, one R burst of
ARLEN + 1 beats ending with RLAST. The answers keep the per-ID order given
above.

The link reset answers every write burst whose B has not been sent, and BRESP
is SLVERR. Such a burst is finished at the reset, even when some of its pieces
have not yet been split, and it may have been performed in whole or in part.

* Its W beats that are still to come are taken and discarded.
* None of its pieces that were not handed to a tracker before the reset takes a
  tracker or reaches the mesh afterwards. This includes a piece that was split
  but still waited for its tracker.
* B waits for the last W beat of the burst, as every B does, so it can follow
  the reset by as many cycles as the manager takes to send its beats.
* An atomic that returns data also gets its R beat, with SLVERR, whether or not
  its W beat had arrived at the reset.

A read burst that the reset finds unfinished is answered the same way. Take
the first piece of the burst that was not handed to a tracker before the
reset. Every beat before that piece's first beat comes from its own piece,
with that piece's response, and a piece that the reset fails returns SLVERR.
That beat and every later beat are SLVERR with zero data, and no tracker is
taken for them. This includes the return of a WRAP burst to its start line
and a whole burst held aside behind a write. The R burst therefore has exactly
ARLEN + 1 beats in beat order and RLAST on its last beat.

A burst that the reset answers leaves the per-stream counts of unsplit AWs
and held ARs at the reset, so an AR accepted after the link is up again is not
held for it. W beats are still taken in AW order, so the beats of an AW
accepted after the reset are taken only after those of every earlier AW.

Fences and permission
---------------------

A stream fence is checked while an entry that is not relaxed heads its stream
list (ordered writes, atomics and reads, including a read on the fast path) or
its pair list (ID-ordered writes and atomics), whether or not it owns its line.
If the fence of its stream is set then by a piece that arrived before it, the
entry fails at once, and it pops. Entries
that arrived before the failing piece complete normally. Relaxed writes and
atomics never check the fence. The events that set a fence and the way software clears it are given in
:doc:`spec_errors`.

Being at the head of a list is not yet permission. A write gets permission in
the cycle in which it is at its head and owns its line with the row complete,
an atomic when it owns its filled line, and an escalated write or atomic when
it waits in ``TRK_WAIT_ORDER``. An ID-ordered write that heads its pair list
while it still waits for its grant therefore has no permission. If an earlier
entry of its stream fails in the meantime, the write is marked and fails at its
pair head, without waiting for its grant, and it is never performed. This
keeps the visibility order for a consumer, because no write that arrived after
the failing one becomes visible once the fence is set, whichever pair carries
it.
