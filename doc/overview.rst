Overview
========

Rimini-IOCB is an I/O-coherent bridge. It takes DMA writes, reads and atomics
from the root complex on an AXI5 subordinate port and performs them in the
coherent mesh through a credit-based coherent port. The bridge acquires
ownership of many lines in parallel, but it makes each write visible only when
the write is committed into its owned line at its stream's commit pointer, so
the producer-consumer order of a stream is kept. After the commit the line is
written back at once, and the bridge holds no dirty line for longer than one
write-back.

Every AXI burst is cut into line pieces of at most one 64-byte line. Each piece
gets one tracker for its whole life. The tracker index is also the piece's row
in the line buffer and, together with a generation count, the tag that the
piece carries on the mesh.

Block diagram
-------------

::

                 +------------+      +-----------+      +-----------+
      AW, W ---->| rim_axi_in |----->|  rim_trk  |<---->| rim_order |----> B
      AR ------->|            |      |           |      |           |
                 +------------+      +-----------+      +-----------+
                    |      |            |     ^               |
                    |      v            v     |               v
                    |  +----------+  +-----------+      +-----------+
                    |  | rim_atom |  |  rim_req  |      |  rim_rd   |----> R
                    |  +----------+  +-----------+      +-----------+
                    v      |            |     ^               ^
                 +------------+         |     |               |
                 |  rim_lbuf  |<--------+     |               |
                 +------------+         v     |               |
                    ^     ^          +-----------+            |
                    |     +----------|           |------------+
                 +------------+      | rim_link  |<---> REQ, RSP, SNP, DAT
                 |  rim_snp   |<---->|           |
                 +------------+      +-----------+
                                           |
                 +------------+            |
      APB <----->|  rim_ras   |<-----------+---- errors from every unit
                 +------------+----> irq

A write travels from rim_axi_in, where the burst is split and its strobes are
merged, to a tracker in rim_trk and a row in rim_lbuf. rim_req requests
ownership of the line through rim_link. rim_order gives the tracker permission
to commit when every earlier write of its stream that it must follow is
visible, and the tracker then commits and writes the line back. B is returned
by rim_order once every piece of the burst is visible. A read is released by
rim_order when every earlier write of its stream is visible, and rim_rd returns
its data in per-ID order. Snoops from the mesh are answered by rim_snp without
waiting for any request.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Unit
     - Contents
   * - rim_axi_in
     - AW, W and AR intake, 4 KB and protocol checks, burst splitting into line
       pieces, strobe merge of all beats that fall in one line, atomic operand
       capture, tracker allocation requests, SLVERR for violations
   * - rim_order
     - Per-stream order lists and commit pointers, ID-ordered pair lists, read
       release, burst records, per-ID B order
   * - rim_trk
     - The tracker array, allocation with the read and write reservations,
       per-line state machines, same-line collision chains, commit selection,
       completion timers, generations
   * - rim_lbuf
     - The line buffer macros behind the RAM wrapper, bank arbitration, SECDED
       encode and decode, byte-masked read-modify-write, poison bits
   * - rim_req
     - Request selection and message building, link and protocol credits,
       retry and credit grants, re-acquisition and escalation issue
   * - rim_snp
     - The line-address CAM with a snoop port and an allocation port, snoop
       decisions, loss counters, escalation decision, snoop responses
   * - rim_rd
     - The read reorder buffer, R in per-ID and per-burst order, narrow beats,
       the fabric-data bypass, atomic return data
   * - rim_atom
     - The atomic operand buffer and the atomic ALU that works on owned lines
       at commit
   * - rim_link
     - Flit packing and unpacking, parity, link credits, the incoming-message
       checker, late-response handling, link activation and link reset
   * - rim_ras
     - APB4 registers, first-error and overflow logs, counters, the completion
       timeout base, stream fences, drain control, the error interrupt

Shared pieces sit in ``rtl/common``. They are the package ``rim_pkg``, SECDED
encoder and decoder, the RAM wrapper with its macro models, FIFOs, arbiters,
the reset synchronizer and the reset stage. Assertions sit in checker
modules that are bound to the units.

Builds
------

Three builds come from one RTL. You choose the build by the file list that you
compile, ``rtl/rim_large.f``, ``rtl/rim_small.f`` or ``rtl/rim_reduced.f``.
The file list selects the configuration package ``rim_cfg_pkg``
(``rtl/cfg/large``, ``rtl/cfg/small`` or ``rtl/cfg/reduced``), and every unit
takes its sizes from that package.

The Large and Small builds are the products. The reduced build is the Small
build with half its trackers, streams and burst records, and it exists so
that the larger units can be placed and routed whole on ASAP7 (see
:doc:`implementation`). It has no performance target of its own.

.. list-table::
   :header-rows: 1
   :widths: 34 18 16 16 16

   * - Parameter
     - ``rim_cfg_pkg`` name
     - Large
     - Small
     - Reduced
   * - AXI and DAT data width
     - ``DataWidth``
     - 512 bits
     - 256 bits
     - 256 bits
   * - AXI beats or DAT flits per 64-byte line
     -
     - 1
     - 2
     - 2
   * - Trackers (line pieces in flight)
     - ``NumTrackers``
     - 256
     - 64
     - 32
   * - Trackers reserved for reads
     - ``ReservedReadTrackers``
     - 64
     - 16
     - 8
   * - Trackers reserved for writes and atomics
     - ``ReservedWriteTrackers``
     - 64
     - 16
     - 8
   * - Shared trackers
     -
     - 128
     - 32
     - 16
   * - Streams
     - ``NumStreams``
     - 64
     - 16
     - 8
   * - Line buffer banks
     - ``NumBanks``
     - 2 of 128 rows
     - 1 of 64 rows
     - 1 of 32 rows
   * - Write burst records
     - ``NumWriteBursts``
     - 256
     - 64
     - 32
   * - Read burst records
     - ``NumReadBursts``
     - 256
     - 64
     - 32
   * - Ownership latency of the mesh in the performance tests
     -
     - 90 cycles
     - 60 cycles
     - 60 cycles
   * - Peak rate
     -
     - 1 line per cycle
     - 1 line per 2 cycles
     - 1 line per 2 cycles

Every build uses an 8-bit AXI ID and a 48-bit byte address. A line address is
the upper 42 bits of the byte address.

Clock and reset
---------------

The block runs on one clock, ``clk``, shared by every port. The target is
360 MHz on ASAP7 (2.78 ns). There is one active-low asynchronous reset,
``rst_n``, which is released inside the block through the reset synchronizer
wrapper. There is no second clock domain. The coherent link also has a
drain-and-reset sequence of its own, which resets the link state and every
tracker without a chip reset (see :doc:`spec_reset`).

Performance targets
-------------------

The test suite measures these targets.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Condition
     - Target
   * - Large build, one stream of 4 KB ordered full-line writes, no conflicts
     - at least 0.9 lines per cycle
   * - The same traffic with held lines snooped by CPU models. Each line
       granted to the bridge is snooped, with a probability of 5%, by a CPU
       access 0 to 20 cycles after its CompAck.
     - at least 0.7 lines per cycle, no ordering violation
   * - Unloaded read, AR accepted to ReadOnce on REQ
     - at most 4 cycles
   * - Unloaded read, first CompData flit received to first R beat, with the
       second flit of the Small build in the next cycle
     - at most 4 cycles
   * - Stream fenced after a fabric error on that stream
     - within 32 cycles
   * - Full throughput after software clears a fence (defined per build in
       :doc:`spec_errors`)
     - within 2,000 cycles

The Small build has no rate target. test_throughput_ordered measures its rate
for one stream of 4 KB ordered full-line writes, and the README gives the
figure. Two limits bound it. Each line takes two W beats, so the AXI port
delivers at most one line every two cycles. A write holds its tracker for
about 100 cycles in the test conditions (intake, the build's ownership
latency, commit, the write-back handshake and the data flits), and only the
48 trackers that are not reserved for reads can hold writes, which allows
about 0.48 lines per cycle. The tracker limit binds first.
