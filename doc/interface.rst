Interface
=========

This chapter lists what you see at the ports and registers of ``rim_top``
(``rtl/top/rim_top.sv``). Every port is synchronous to ``clk``, except the
assertion of ``rst_n``. Types are those of ``rim_pkg``, and widths that differ
between the builds are given as Large / Small. The reduced build, which
exists for layout, has the widths of the Small build, and its ``RegBuild``
reads the tracker and stream counts that the builds table in :doc:`overview`
gives.

Ports
-----

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - the clock of every port
   * - ``rst_n``
     - in
     - 1
     - active-low reset, asserted asynchronously, released through the reset
       synchronizer
   * - ``rim_irq``
     - out
     - 1
     - error interrupt, high while any bit of ``RegIrqStatus`` is set with its
       bit in ``RegIrqEnable``

AXI5 subordinate port
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_axi_awvalid``, ``s_axi_awready``
     - in, out
     - 1, 1
     - AW handshake
   * - ``s_axi_awid``
     - in
     - 8
     - AWID
   * - ``s_axi_awaddr``
     - in
     - 48
     - byte address
   * - ``s_axi_awlen``
     - in
     - 8
     - beats minus one
   * - ``s_axi_awsize``
     - in
     - 3
     - bytes per beat as a power of two, at most the bus width
   * - ``s_axi_awburst``
     - in
     - 2
     - ``axi_burst_e``, FIXED, INCR or WRAP
   * - ``s_axi_awatop``
     - in
     - 6
     - AWATOP (see :doc:`spec_atomics`)
   * - ``s_axi_awuser``
     - in
     - 9
     - ``axi_user_t``: ``no_snoop`` (8), ``id_ordered`` (7), ``relaxed`` (6),
       ``stream`` (5:0)
   * - ``s_axi_wvalid``, ``s_axi_wready``
     - in, out
     - 1, 1
     - W handshake
   * - ``s_axi_wdata``
     - in
     - 512 / 256
     - write data
   * - ``s_axi_wstrb``
     - in
     - 64 / 32
     - byte strobes
   * - ``s_axi_wlast``
     - in
     - 1
     - last beat of the burst
   * - ``s_axi_wuser``
     - in
     - 8 / 4
     - poison, bit *n* for bits 64\ *n* + 63 to 64\ *n* of the beat
   * - ``s_axi_bvalid``, ``s_axi_bready``
     - out, in
     - 1, 1
     - B handshake
   * - ``s_axi_bid``
     - out
     - 8
     - BID, the AWID of the burst
   * - ``s_axi_bresp``
     - out
     - 2
     - OKAY or SLVERR
   * - ``s_axi_arvalid``, ``s_axi_arready``
     - in, out
     - 1, 1
     - AR handshake
   * - ``s_axi_arid``, ``s_axi_araddr``, ``s_axi_arlen``, ``s_axi_arsize``,
       ``s_axi_arburst``, ``s_axi_aruser``
     - in
     - 8, 48, 8, 3, 2, 9
     - as the AW fields. ``relaxed`` and ``id_ordered`` are ignored for reads.
   * - ``s_axi_rvalid``, ``s_axi_rready``
     - out, in
     - 1, 1
     - R handshake
   * - ``s_axi_rid``
     - out
     - 8
     - RID, the ARID of the burst, or the AWID of an atomic
   * - ``s_axi_rdata``
     - out
     - 512 / 256
     - read data
   * - ``s_axi_rresp``
     - out
     - 2
     - OKAY or SLVERR
   * - ``s_axi_rlast``
     - out
     - 1
     - last beat of the burst
   * - ``s_axi_ruser``
     - out
     - 8 / 4
     - poison, as ``s_axi_wuser``

The port is an AXI5 subset. There is no AxLOCK, AxCACHE, AxPROT, AxQOS or
AxREGION. Every access is a normal, non-exclusive access to coherent memory,
and BRESP and RRESP are never EXOKAY or DECERR. Narrow and unaligned INCR
bursts are supported. A FIXED write burst is one piece whose beats are merged
in beat order, later bytes over earlier ones. A FIXED read burst is one piece,
and every beat returns the data of that piece. Protocol violations are listed
in :doc:`spec_errors`.

Coherent port
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rim_mesh_req_valid``
     - out
     - 1
     - a REQ flit is sent
   * - ``rim_mesh_req_flit``
     - out
     - 130
     - ``req_flit_t``
   * - ``mesh_rim_req_credit``
     - in
     - 1
     - one REQ credit per pulse
   * - ``rim_mesh_rsp_valid``
     - out
     - 1
     - an RSP flit is sent
   * - ``rim_mesh_rsp_flit``
     - out
     - 65
     - ``rsp_flit_t``
   * - ``mesh_rim_rsp_credit``
     - in
     - 1
     - one RSP credit per pulse
   * - ``rim_mesh_dat_valid``
     - out
     - 1
     - a DAT flit is sent
   * - ``rim_mesh_dat_flit``
     - out
     - 650 / 390
     - ``dat_flit_t``
   * - ``mesh_rim_dat_credit``
     - in
     - 1
     - one DAT credit per pulse
   * - ``mesh_rim_rsp_valid``
     - in
     - 1
     - an RSP flit arrives
   * - ``mesh_rim_rsp_flit``
     - in
     - 65
     - ``rsp_flit_t``
   * - ``rim_mesh_rsp_credit``
     - out
     - 1
     - one RSP credit per pulse
   * - ``mesh_rim_snp_valid``
     - in
     - 1
     - an SNP flit arrives
   * - ``mesh_rim_snp_flit``
     - in
     - 65
     - ``snp_flit_t``
   * - ``rim_mesh_snp_credit``
     - out
     - 1
     - one SNP credit per pulse
   * - ``mesh_rim_dat_valid``
     - in
     - 1
     - a DAT flit arrives
   * - ``mesh_rim_dat_flit``
     - in
     - 650 / 390
     - ``dat_flit_t``
   * - ``rim_mesh_dat_credit``
     - out
     - 1
     - one DAT credit per pulse
   * - ``rim_mesh_link_req``
     - out
     - 1
     - link-active request
   * - ``mesh_rim_link_ack``
     - in
     - 1
     - link-active acknowledge

Flits, messages, credits and link activation are specified in
:doc:`spec_coherent_port`.

APB4 port
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``apb_paddr``
     - in
     - 12
     - byte offset of the register
   * - ``apb_pwdata``
     - in
     - 32
     - write data
   * - ``apb_pstrb``
     - in
     - 4
     - write byte strobes
   * - ``apb_pprot``
     - in
     - 3
     - ignored
   * - ``apb_pready``
     - out
     - 1
     - high in every access phase out of reset, so there are no wait states
   * - ``apb_prdata``
     - out
     - 32
     - read data
   * - ``apb_pslverr``
     - out
     - 1
     - high in the access phase of an access to an offset that holds no
       register, or that is not a multiple of four

An access that raises ``apb_pslverr`` writes nothing and reads zero. A write
changes only the bytes whose ``apb_pstrb`` bit is set. A write to a read-only
register or field is ignored without an error.

Registers
---------

Offsets are those of ``rim_pkg``. Access types are RO (read only), RW (read and
write), W1C (write one to clear), W1S (write one to set, cleared by the
hardware), WO (write only, reads zero) and WC (any write clears). Bits that are
not listed read as zero and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 22 9 15 7 12 35

   * - Register
     - Offset
     - Field (bits)
     - Access
     - Reset
     - Meaning
   * - ``RegId``
     - 0x000
     - id (31:0)
     - RO
     - 0x52494D31
     - ``BlockId``
   * - ``RegBuild``
     - 0x004
     - trackers (15:0)
     - RO
     - 256 / 64
     - ``NumTrackers``
   * -
     -
     - streams (23:16)
     - RO
     - 64 / 16
     - ``NumStreams``
   * -
     -
     - beat_bytes (31:24)
     - RO
     - 64 / 32
     - bytes per AXI beat
   * - ``RegControl``
     - 0x008
     - hold_down (0)
     - RW
     - 0
     - keeps the link down. Setting it while the link is up starts a drain,
       after which the link stays in ``LINK_DOWN``.
   * -
     -
     - drain_request (1)
     - W1S
     - 0
     - requests a link drain. It reads as one until the link enters
       ``LINK_DRAIN``. A request made while the link is not up is carried out
       once it is.
   * - ``RegStatus``
     - 0x00C
     - link_state (2:0)
     - RO
     - 0
     - ``link_state_e``
   * -
     -
     - irq (3)
     - RO
     - 0
     - the level of ``rim_irq``
   * -
     -
     - fenced (4)
     - RO
     - 0
     - at least one stream is fenced
   * - ``RegLinkControl``
     - 0x010
     - drain_timeout (15:0)
     - RW
     - 0x0040
     - drain timeout in units of 256 cycles. Zero waits for the trackers, the
       line buffer and the snoops without a timeout.
   * - ``RegLinkStatus``
     - 0x014
     - state (2:0)
     - RO
     - 0
     - ``link_state_e``
   * - ``RegIrqStatus``
     - 0x018
     - events (13:1)
     - W1C
     - 0
     - bit *n* is set by every error event of code *n* (``err_code_e``), and
       bits 7 and 8 by the line buffer's ECC counts (see `Error logging`_).
       Bits 0, 14 and 15 are never set.
   * - ``RegIrqEnable``
     - 0x01C
     - enables (13:1)
     - RW
     - 0
     - bit *n* lets status bit *n* raise ``rim_irq``
   * - ``RegTimeoutBase``
     - 0x020
     - base (15:0)
     - RW
     - 0x0400
     - cycles per timeout tick. A wait times out at its third tick, and
       zero turns the timeouts off.
   * - ``RegParkedThreshold``
     - 0x024
     - threshold (15:0)
     - RW
     - 0
     - ``ERR_PARKED`` is logged when ``RegParkedCount`` rises above this
       value
   * - ``RegParkedCount``
     - 0x028
     - count (15:0)
     - RO
     - 0
     - trackers parked with every tag generation marked (see parked trackers
       in :doc:`spec_errors`)
   * - ``RegFirstError``
     - 0x030
     - code (3:0)
     - RO
     - 0
     - ``err_code_e`` of the first logged error
   * -
     -
     - tracker (15:8)
     - RO
     - 0
     - its tracker index
   * -
     -
     - stream (21:16)
     - RO
     - 0
     - its stream
   * -
     -
     - valid (31)
     - W1C
     - 0
     - the log holds an error. The other fields and the address registers
       have meaning only while it is set.
   * - ``RegFirstErrorAddrLow``
     - 0x034
     - addr (31:0)
     - RO
     - 0
     - byte address bits 31:0 of its line, with bits 5:0 zero
   * - ``RegFirstErrorAddrHigh``
     - 0x038
     - addr (15:0)
     - RO
     - 0
     - byte address bits 47:32 of its line
   * - ``RegErrorOverflow``
     - 0x03C
     - overflow (0)
     - W1C
     - 0
     - an error was logged while the first-error log was valid, several were
       logged in one cycle, or a line buffer log event was dropped
   * - ``RegEccCorrected``
     - 0x040
     - count (31:0)
     - WC
     - 0
     - row reads of the line buffer that found a correctable error,
       saturating at 0xFFFF_FFFF
   * - ``RegEccUncorrected``
     - 0x044
     - count (31:0)
     - WC
     - 0
     - row reads of the line buffer that found an uncorrectable error,
       logged or not, saturating at 0xFFFF_FFFF
   * - ``RegLateResponses``
     - 0x048
     - count (31:0)
     - WC
     - 0
     - cycles with an ``ERR_LATE_RESPONSE`` event, saturating
   * - ``RegFenceLow``
     - 0x050
     - fenced (31:0)
     - RO
     - 0
     - bit *n* is set while stream *n* is fenced
   * - ``RegFenceHigh``
     - 0x054
     - fenced (31:0)
     - RO
     - 0
     - bit *n* is set while stream 32 + *n* is fenced. Zero in the Small
       and reduced builds.
   * - ``RegFenceClearLow``
     - 0x058
     - clear (31:0)
     - WO
     - 0
     - writing a one to bit *n* clears the fence of stream *n*
   * - ``RegFenceClearHigh``
     - 0x05C
     - clear (31:0)
     - WO
     - 0
     - writing a one to bit *n* clears the fence of stream 32 + *n*

Error logging
~~~~~~~~~~~~~

Every error event sets its bit in ``RegIrqStatus``, and ``rim_irq`` follows
one cycle after a status bit and its enable are both set. Events of code
``ERR_LATE_RESPONSE`` are only counted, once per cycle in which one arrives,
and a write to ``RegLateResponses`` in such a cycle leaves the counter at one.
Every other event is logged. It fills the first-error log (``RegFirstError``
and its address registers) if the log is not valid, and otherwise sets
``RegErrorOverflow``. Fields that do not apply to an event, such as the
tracker of an AXI protocol violation, the stream and address of a line buffer
error or every field of ``ERR_PARKED``, are logged as zero. An AXI protocol
violation logs the stream of AxUSER modulo ``NumStreams`` and the line of
AxADDR, or for a WLAST violation the line of the piece that holds the
offending beat. When several events arrive in one cycle, the log takes the
first of them in the order rim_link parity, rim_link protocol, rim_trk,
rim_lbuf, rim_axi_in, the parked count, and ``RegErrorOverflow`` is set. An event of code ``ERR_NONE`` or of a
code that ``err_code_e`` does not define (14 or 15) sets no status bit. No
unit sends one, but rim_ras still logs an event of code 14 or 15 so that it
is not lost. A clear of a status bit or of the log in the same cycle as a new
event leaves the new event recorded.

Line buffer ECC errors reach rim_ras as counts of row reads, as given under
error events in :doc:`spec_line_buffer`. In every cycle rim_lbuf gives the
number of row reads that found a correctable error and the number that found
an uncorrectable error, each from 0 to ``NumBanks``. A read that finds both
kinds counts once in each.

* ``RegEccCorrected`` and ``RegEccUncorrected`` add the numbers of each cycle
  and stop at 0xFFFF_FFFF.
* A write to one of them in a cycle whose number is above zero leaves that
  number in the counter, so the count of that cycle is not lost.
* The ``ERR_ECC_CORRECTED`` status bit is set in every cycle in which the
  corrected number is above zero, and the ``ERR_ECC_UNCORRECTED`` bit in
  every cycle in which the uncorrectable number is above zero, dropped log
  events included. These counts are the only thing that sets the two bits.
* Each uncorrectable read also sends an ``ERR_ECC_UNCORRECTED`` event to the
  log, one per cycle at most and some cycles after its count. The event is
  logged like any other and sets no status bit of its own.
* A log event that rim_lbuf drops because its queue is full sets
  ``RegErrorOverflow`` in the cycle of its count, also when a clear of
  ``RegErrorOverflow`` comes in that cycle.
* Corrected errors send no log event. An event of code ``ERR_ECC_CORRECTED``
  is neither logged nor counted, and no unit sends one.

Where requests meet
-------------------

The table gives the outcome, or states that the order is free, wherever two
requests or events can meet on one line, ID or resource. Arrival order is the
order of acceptance on AW and AR, with an AW before an AR accepted in the same
cycle.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Meeting
     - Outcome
   * - Two writes to one line, from two streams or from one stream, with any
       strobes and any order classes
     - Performed in arrival order through the collision chain. The line ends
       with the later write's bytes over the earlier's, and no agent sees the
       later write's bytes before the earlier's. A failed piece leaves no
       bytes. For a burst that a link reset answers, see bursts at the link
       reset in :doc:`spec_ordering`.
   * - Two writes of one stream to different lines
     - Visible in arrival order when the later one is ordered. A relaxed write
       may become visible before earlier writes. An ID-ordered write is
       visible after every earlier write of its (stream, AWID) pair, and its
       order with other writes is free.
   * - Two pieces of one write burst that is not relaxed
     - Visible in the order in which the burst enters its stream list:
       address order for INCR and beat order for WRAP. The start line of a
       WRAP burst that starts inside a line is visible last (see splitting
       and held reads in :doc:`spec_ordering`).
   * - A write, then a read of the same line, same stream
     - The read returns the write's bytes if the write was performed.
   * - A write, then a read of the same line, different streams
     - Free, unless the read is accepted after the write's B, and then it
       returns the write's bytes if the write was performed.
   * - A read, then a write of the same line, same stream
     - The read returns the data from before the write, also when the read is
       held aside behind an earlier write of the stream.
   * - A read, then a write of the same line, different streams
     - Free.
   * - A write, then a read of another line, same stream
     - The read is issued only after the write is visible or failed.
   * - A read, then a write of another line, same stream
     - Free. The write may become visible before the read is performed.
   * - A read and a write of different lines, different streams
     - Free.
   * - New requests of a read and a write waiting for REQ in one cycle
     - Placed by tracker index in round-robin order, whatever their kinds, as
       given under request issue in :doc:`spec_coherent_port`.
   * - Two reads of one line
     - Performed in arrival order, unless the earlier read is held aside and
       the later one has another ARID. The order is then free (see splitting
       and held reads in :doc:`spec_ordering`). Their R order follows the ID
       rules below.
   * - Bursts of one AWID, any streams
     - B in AW acceptance order. B of different AWIDs in any order.
   * - Bursts of one ARID, any streams
     - R bursts in AR acceptance order, the beats of a burst in beat order.
       Beats of different ARIDs may interleave in any order.
   * - An atomic and a write of the same line, any streams
     - Performed in arrival order through the collision chain. An
       AtomicCompare sees the bytes of a partial write that arrived before
       it, and a partial write that arrived after it lands on the atomic's
       result.
   * - An atomic and a read of the same line
     - As for a write and a read of the same line, with the atomic's B in
       place of the write's B.
   * - An atomic using an AXI ID that another outstanding transaction uses
     - Each is answered once. The R order of that ID is free.
   * - B and R of one atomic
     - Free.
   * - A snoop and a commit of the same tracker in one cycle
     - The commit wins and the snoop gets SnpRespData with the committed
       line. For an atomic, the commit is its ALU row write.
   * - A snoop of an uncommitted owned line while an earlier write of the
       same stream still waits for ownership
     - SnpResp. The line is requested again, and the stream's order is
       unchanged because neither write has committed.
   * - Poisoned W bytes and a fill on one word of a partial write
     - The word's poison follows the fill rule in :doc:`spec_line_buffer`,
       also after a loss and a re-fill.
   * - A snoop and a WriteBackFull of the same line crossing
     - SnpRespData with the line, then cancelled WriteBack data, if the snoop
       is decided before the WriteBack data request is loaded or in that
       cycle. SnpResp and valid WriteBack data if it is decided later. Never
       SnpRespData together with valid WriteBack data (see
       :doc:`spec_coherent_port`).
   * - A snoop and an Evict of the same line crossing
     - SnpResp. The home answers the Evict with Comp.
   * - A snoop of a failed piece's owned line before its Evict is sent
     - SnpResp, and no Evict is sent for that line.
   * - A snoop and a grant of the same line
     - Cannot meet, because the home sends no snoop before the CompAck.
   * - A CreditGrant and the reallocation of the refused tracker
     - The grant goes to the oldest tracker still waiting on that home, or is
       kept for the next request to that home.
   * - A late response and a reused tracker
     - The generation differs, and the response is handled as late.
   * - A response and a timeout of one wait in one cycle
     - The response is taken and no timeout is reported.
   * - A fencing error and a later ID-ordered write of another pair of the
       same stream
     - The write is performed if its permission came before the fence was
       set, and fails otherwise. Heading its pair list without owning its
       line is not permission. Later entries of the failing piece's own
       stream list or pair list fail as given under fences in
       :doc:`spec_errors`, and relaxed ones go on.
   * - A fence clear and an entry reaching its head
     - As given under fences in :doc:`spec_errors`.
   * - A fence set and a fence clear of one stream in one cycle
     - The fence stays set.
   * - An AW accepted in the cycle in which a drain starts
     - Treated as accepted before the drain, so its pieces fail and B is
       SLVERR.
   * - A link reset and a write burst whose W beats are still coming
     - The burst is answered with SLVERR. Its remaining beats are taken and
       discarded, none of its unsplit pieces reaches the mesh, and B follows
       its last W beat (see bursts at the link reset in
       :doc:`spec_ordering`).
   * - A link reset and a read burst that is part way split
     - Beats of pieces handed to a tracker before the reset keep their
       piece's response. Every beat from the first piece not handed over is
       SLVERR, and the burst ends with RLAST after ARLEN + 1 beats.
   * - A write fenced by a link reset and a new write of the same stream
     - The new write cannot be accepted before the link is up again, and the
       fence is set by then, so a new write that is not relaxed fails until
       software clears the fence.
   * - Two pops of one stream in one cycle
     - Both entries become visible in the same cycle.
   * - Events for the first-error log in one cycle
     - The order given under error logging.
   * - Uncorrectable errors found in one cycle by reads of both line buffer
       banks
     - Both reads are counted in ``RegEccUncorrected`` in one cycle. Two log
       events are sent in later cycles and in either order, unless a bank's
       queue is full. The first fills the log if it is empty, and the second,
       or a dropped event, sets ``RegErrorOverflow``.
