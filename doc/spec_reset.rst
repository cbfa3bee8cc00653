Resets
======

The bridge has two resets. The hardware reset ``rst_n`` resets the whole block.
The link drain-and-reset, described in :doc:`spec_errors`, resets only the link
and the trackers and leaves the registers and the AXI side running. No port
accepts a transfer while the logic behind it is in reset or while the link
reset is in progress.

Hardware reset
--------------

``rst_n`` is asserted asynchronously and released through the two-stage reset
synchronizer and then through one reset stage per unit, so the block leaves
reset on the third rising edge of ``clk`` after ``rst_n`` rises. Every unit
leaves reset on the same edge. While the block is in reset, and during those
three cycles, the outputs hold these values.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Outputs
     - Value
   * - ``s_axi_awready``, ``s_axi_wready``, ``s_axi_arready``
     - low
   * - ``s_axi_bvalid``, ``s_axi_rvalid``
     - low
   * - ``apb_pready``, ``apb_pslverr``
     - low
   * - every ``rim_mesh_*_valid`` and ``rim_mesh_*_credit``
     - low
   * - ``rim_mesh_link_req``
     - low
   * - ``rim_irq``
     - low

The hardware reset clears every piece of control state: trackers, order and
pair lists, burst records, the snoop queue, credits, kept CreditGrants, tag
generation marks, fences, the link state (``LINK_DOWN``), and every register,
log and counter, which take the reset values given in :doc:`interface`. The
line buffer rows and the atomic operand buffer are not reset. No row word is
decoded before it is written, because a W piece writes every word of its row,
with zeros outside its byte mask, and a read piece's row is written by its
CompData.

A hardware reset in mid-traffic abandons every transaction. No B or R is sent
for a transaction accepted before the reset. The mesh sees
``rim_mesh_link_req`` fall and must treat it as a link reset, abandoning every
transaction with the bridge and holding no line as owned by it.

After the hardware reset
------------------------

The link is brought up at once, because ``hold_down`` resets to zero.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - First access after the reset
   * - AW, AR
     - Not accepted until the link reaches ``LINK_UP``. The first access is
       then handled like any other, and its requests wait for the mesh's
       credits.
   * - W
     - Beats are taken only for accepted AWs.
   * - APB
     - Accepted from the first cycle after the block leaves reset. Reads
       return the reset values.
   * - Coherent port
     - Flits are sent and taken only once the link is up, under the credits
       given after activation.

Link drain and reset
--------------------

The link reset clears the link state, credits, receive buffers, the snoop
queue, the line buffer's snoop data and write-back data queues, kept
CreditGrants, retry lists, tag generation marks and every tracker. It does
not touch the registers, logs, counters or interrupt status, and it leaves the
AXI intake, the burst records and the B and R channels running so that every
accepted transaction is answered. It clears no fence, but it sets the fence of
every stream with a write or atomic that it fails or a committed line that it
loses.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - During and after the link drain and reset
   * - AW, AR
     - Not accepted from the start of the drain until the link is back in
       ``LINK_UP``. While ``hold_down`` keeps the link down, they are accepted
       and answered with SLVERR at once.
   * - W
     - Beats of accepted AWs are taken throughout.
   * - B, R
     - Run throughout. Every transaction accepted before the link reset is
       answered exactly once, as given under bursts at the link reset in
       :doc:`spec_ordering`.
   * - APB
     - Runs throughout.
   * - Coherent port
     - No flit is sent and no credit is given in a cycle in which
       ``rim_mesh_link_req`` is low, and nothing queued before the reset is
       sent afterwards. After the link is up again, the credits are given
       anew.

A burst that is still open at the link reset is finished by it. Its B is
SLVERR and waits only for the burst's last W beat, its remaining W beats are
taken and discarded, and its read beats not yet handed to a tracker come back
as SLVERR. None of its pieces takes a tracker or reaches the mesh after the
reset.

The first access after the link is up again starts with fresh tags and no
generation marks. If its stream is still fenced and the access is not relaxed,
it fails at the head of its list as described under fences in
:doc:`spec_errors`.
