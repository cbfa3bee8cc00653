// AXI intake

module rim_axi_in
  import rim_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AW channel
    input  logic                       s_axi_awvalid,
    output logic                       s_axi_awready,
    input  axi_id_t                    s_axi_awid,
    input  addr_t                      s_axi_awaddr,
    input  axi_len_t                   s_axi_awlen,
    input  axi_size_t                  s_axi_awsize,
    input  logic      [BurstWidth-1:0] s_axi_awburst,
    input  axi_atop_t                  s_axi_awatop,
    input  axi_user_t                  s_axi_awuser,

    // W channel
    input  logic         s_axi_wvalid,
    output logic         s_axi_wready,
    input  beat_data_t   s_axi_wdata,
    input  beat_strb_t   s_axi_wstrb,
    input  logic         s_axi_wlast,
    input  beat_poison_t s_axi_wuser,

    // AR channel
    input  logic                       s_axi_arvalid,
    output logic                       s_axi_arready,
    input  axi_id_t                    s_axi_arid,
    input  addr_t                      s_axi_araddr,
    input  axi_len_t                   s_axi_arlen,
    input  axi_size_t                  s_axi_arsize,
    input  logic      [BurstWidth-1:0] s_axi_arburst,
    input  axi_user_t                  s_axi_aruser,

    // Write and atomic pieces
    output logic          axi_trk_wr_valid,
    input  logic          trk_axi_wr_ready,
    output wr_piece_t     axi_trk_wr_piece,
    output piece_data_t   axi_lbuf_piece_data,
    output atom_operand_t axi_atom_operand,

    // Read pieces
    output logic      axi_trk_rd_valid,
    input  logic      trk_axi_rd_ready,
    output rd_piece_t axi_trk_rd_piece,

    // Write burst records
    output logic         axi_order_burst_valid,
    input  logic         order_axi_burst_ready,
    input  wr_burst_id_t order_axi_burst_id,
    output wr_burst_t    axi_order_burst,

    // Read burst records
    output logic         axi_rd_burst_valid,
    input  logic         rd_axi_burst_ready,
    input  rd_burst_id_t rd_axi_burst_id,
    output rd_burst_t    axi_rd_burst,

    // Link state
    input logic link_axi_accept,
    input logic link_axi_reject,
    input logic link_reset,

    // Burst cuts after a WLAST violation
    output logic         axi_order_burst_cut_valid,
    output wr_burst_id_t axi_order_burst_cut_id,
    output piece_count_t axi_order_burst_cut_pieces,

    // Last W beat of each write burst
    output logic         axi_order_burst_wlast_valid,
    output wr_burst_id_t axi_order_burst_wlast_id,

    // Read records answered from a piece on after a link reset
    output logic         axi_rd_cut_valid,
    output rd_burst_id_t axi_rd_cut_rec,
    output piece_index_t axi_rd_cut_piece,

    // Errors
    output err_event_t axi_ras_error
);

  import rim_axi_in_pkg::*;

  localparam int unsigned EventSources = 3;
  localparam int unsigned EventAw = 0;
  localparam int unsigned EventAr = 1;
  localparam int unsigned EventW = 2;
  localparam int unsigned QueueCountWidth = $clog2(BurstQueueDepth + 1);

  // Out of reset
  // Every ready is gated by this flop, so nothing is accepted while the
  // block is in reset or in the first cycle after it.
  logic intake_alive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_alive_q <= 1'b0;
    end else begin
      intake_alive_q <= 1'b1;
    end
  end

  // AW intake signals
  logic                                       aw_take;
  logic                                       aw_fire;
  burst_shape_t                               aw_shape;
  logic                                       aw_atomic;
  logic                                       aw_violation;
  logic                                       aw_drop;
  logic                                       aw_stream_counted;
  wr_burst_entry_t                            aw_entry;
  err_event_t                                 aw_error_q;

  // Burst queue
  logic                                       queue_push_ready;
  logic                                       queue_valid;
  wr_burst_entry_t                            queue_head;
  logic                                       queue_pop;
  logic            [     QueueCountWidth-1:0] queue_count;
  logic            [     QueueCountWidth-1:0] answered_left_q;
  logic                                       head_answered;

  // Per-stream unsplit AWs
  pending_t        [          NumStreams-1:0] stream_pending_q;
  pending_t        [          NumStreams-1:0] stream_pending_next;
  logic                                       split_done_valid;
  stream_t                                    split_done_stream;

  // Per-stream read marks
  pending_t        [          NumStreams-1:0] read_open_q;
  pending_t        [          NumStreams-1:0] read_split_q;
  logic                                       read_open_valid;
  stream_t                                    read_open_stream;
  logic                                       read_split_valid;
  stream_t                                    read_split_stream;
  logic                                       head_reads_clear;
  logic                                       split_burst_valid;

  // Read records
  logic                                       ar_rd_burst_valid;
  rd_burst_t                                  ar_rd_burst;
  logic                                       atom_rd_burst_valid;
  rd_burst_t                                  atom_rd_burst;
  logic                                       atom_rd_reserve;

  // Record cuts after a link reset
  logic                                       atom_cut_valid;
  rd_burst_id_t                               atom_cut_rec;
  logic                                       read_cut_valid;
  rd_burst_id_t                               read_cut_rec;
  piece_index_t                               read_cut_piece;

  // Error events
  err_event_t                                 ar_error;
  err_event_t                                 split_error;
  logic            [        EventSources-1:0] event_request;
  logic            [        EventSources-1:0] event_grant;
  logic                                       event_grant_valid;
  logic            [$clog2(EventSources)-1:0] event_grant_index;
  err_event_t                                 event_q;

  logic            [ $clog2(SideDepth+1)-1:0] side_count;

  // Accept an AW with a free queue entry, write record and event slot
  // The write record is opened in the accepting cycle, so AW waits while
  // every record is in use. While the link is held down the AW is taken and
  // answered with SLVERR.
  assign aw_take = intake_alive_q & (link_axi_accept | link_axi_reject) & queue_push_ready
                 & ~aw_error_q.valid;
  assign s_axi_awready = aw_take & order_axi_burst_ready;
  assign aw_fire = s_axi_awvalid & s_axi_awready;

  // Check the burst
  assign aw_shape = burst_shape(
      s_axi_awaddr[PageWidth-1:0], s_axi_awlen, s_axi_awsize, s_axi_awburst, s_axi_awuser.stream
  );
  assign aw_atomic = (s_axi_awatop != '0);
  assign aw_violation = aw_atomic ? atomic_violation(
      s_axi_awaddr[LineOffsetWidth-1:0],
      s_axi_awlen,
      s_axi_awsize,
      s_axi_awburst,
      s_axi_awatop,
      s_axi_awuser.stream
  ) : aw_shape.violation;
  assign aw_drop = aw_violation | ~link_axi_accept;
  assign aw_stream_counted = ~stream_invalid(s_axi_awuser.stream);

  // Open the write record
  assign axi_order_burst_valid = aw_fire;

  always_comb begin
    axi_order_burst.id = s_axi_awid;
    axi_order_burst.stream = stream_t'(s_axi_awuser.stream);
    axi_order_burst.error = aw_drop;
    // Hold a dropped burst's B until its last W beat: one placeholder piece
    // is opened here and cut when that beat is taken
    if (aw_drop) begin
      axi_order_burst.pieces = piece_count_t'(1);
    end else if (aw_atomic) begin
      axi_order_burst.pieces = piece_count_t'(1);
    end else begin
      axi_order_burst.pieces = aw_shape.pieces;
    end
  end

  // Queue the burst for its W beats
  always_comb begin
    aw_entry.addr = s_axi_awaddr;
    aw_entry.len = s_axi_awlen;
    aw_entry.size = s_axi_awsize;
    aw_entry.burst = s_axi_awburst;
    aw_entry.crosses_lines = aw_shape.crosses_lines & ~aw_atomic;
    aw_entry.wrap_revisit = aw_shape.wrap_revisit & ~aw_atomic;
    aw_entry.wrap_mask = aw_shape.wrap_mask;
    aw_entry.drop = aw_drop;
    aw_entry.violation = aw_violation;
    aw_entry.atomic = aw_atomic;
    aw_entry.atomic_data = aw_atomic & atop_returns_data(s_axi_awatop);
    aw_entry.atop = s_axi_awatop;
    aw_entry.wr_burst = order_axi_burst_id;
    aw_entry.id = s_axi_awid;
    aw_entry.stream = stream_t'(s_axi_awuser.stream);
    aw_entry.stream_counted = aw_stream_counted;
    aw_entry.read_mark = read_open_q[stream_t'(s_axi_awuser.stream)];
    aw_entry.order_class = order_class_of(s_axi_awuser.relaxed, s_axi_awuser.id_ordered);
    aw_entry.pieces = axi_order_burst.pieces;
  end

  rim_fifo #(
      .T    (wr_burst_entry_t),
      .Depth(BurstQueueDepth)
  ) u_burst_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_in      (1'b0),
      .push_valid_in (aw_fire),
      .push_ready_out(queue_push_ready),
      .push_data_in  (aw_entry),
      .pop_valid_out (queue_valid),
      .pop_ready_in  (queue_pop),
      .pop_data_out  (queue_head),
      .count_out     (queue_count)
  );

  // Log an AW violation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_error_q <= '0;
    end else if (aw_fire && aw_violation) begin
      aw_error_q.valid <= 1'b1;
      aw_error_q.code <= ERR_AXI_PROTOCOL;
      aw_error_q.stream <= stream_t'(s_axi_awuser.stream);
      aw_error_q.idx <= '0;
      aw_error_q.line_addr <= s_axi_awaddr[AddrWidth-1:LineOffsetWidth];
    end else if (event_grant[EventAw]) begin
      aw_error_q.valid <= 1'b0;
    end
  end

  // Count unsplit AWs per stream
  // An AW counts from its acceptance until its last piece is taken by the
  // tracker, or until its last beat for a burst without pieces.
  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      stream_pending_next[stream] = stream_pending_q[stream];
      if (aw_fire && aw_stream_counted && (32'(s_axi_awuser.stream) == stream)) begin
        stream_pending_next[stream] = stream_pending_next[stream] + pending_t'(1);
      end
      if (split_done_valid && (32'(split_done_stream) == stream)) begin
        stream_pending_next[stream] = stream_pending_next[stream] - pending_t'(1);
      end
    end
  end

  // Clear the counts at the link reset
  // Every AW still in the queue is answered by the reset and splits no more
  // pieces, so no read has to wait for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_pending_q <= '0;
    end else if (link_reset) begin
      stream_pending_q <= '0;
    end else begin
      stream_pending_q <= stream_pending_next;
    end
  end

  // Count the bursts that the link reset answered
  // AW is not accepted during the drain and the reset, so these are the
  // bursts at the front of the queue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_left_q <= '0;
    end else if (link_reset) begin
      answered_left_q <= queue_count - QueueCountWidth'(queue_pop);
    end else if (queue_pop && head_answered) begin
      answered_left_q <= answered_left_q - QueueCountWidth'(1);
    end
  end

  assign head_answered = (answered_left_q != '0);

  // Count reads entering and leaving the splitter per stream
  // An AW records how many reads of its stream had entered before it, and is
  // split only once that many have left. A held AR thereby keeps its place
  // ahead of every later AW of its stream. An AR accepted in the same cycle
  // as the AW is later than it, so the mark is the count before this cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q  <= '0;
      read_split_q <= '0;
    end else begin
      if (read_open_valid) begin
        read_open_q[read_open_stream] <= read_open_q[read_open_stream] + pending_t'(1);
      end
      if (read_split_valid) begin
        read_split_q[read_split_stream] <= read_split_q[read_split_stream] + pending_t'(1);
      end
    end
  end

  // Hold the head AW behind the earlier reads of its stream
  // A burst that sends no piece has nothing to order and goes on.
  assign head_reads_clear = queue_head.drop | ~queue_head.stream_counted | head_answered
                          | (read_split_q[queue_head.stream] == queue_head.read_mark);
  assign split_burst_valid = queue_valid & head_reads_clear;

  // W splitter
  rim_axi_in_wsplit u_wsplit (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .intake_alive              (intake_alive_q),
      .link_reset                (link_reset),
      .burst_valid               (split_burst_valid),
      .burst                     (queue_head),
      .burst_answered            (head_answered),
      .burst_pop                 (queue_pop),
      .s_axi_wvalid              (s_axi_wvalid),
      .s_axi_wready              (s_axi_wready),
      .s_axi_wdata               (s_axi_wdata),
      .s_axi_wstrb               (s_axi_wstrb),
      .s_axi_wlast               (s_axi_wlast),
      .s_axi_wuser               (s_axi_wuser),
      .atom_rd_burst_valid       (atom_rd_burst_valid),
      .rd_axi_burst_ready        (rd_axi_burst_ready),
      .rd_axi_burst_id           (rd_axi_burst_id),
      .atom_rd_burst             (atom_rd_burst),
      .atom_rd_reserve           (atom_rd_reserve),
      .atom_cut_valid            (atom_cut_valid),
      .atom_cut_rec              (atom_cut_rec),
      .axi_trk_wr_valid          (axi_trk_wr_valid),
      .trk_axi_wr_ready          (trk_axi_wr_ready),
      .axi_trk_wr_piece          (axi_trk_wr_piece),
      .axi_lbuf_piece_data       (axi_lbuf_piece_data),
      .axi_atom_operand          (axi_atom_operand),
      .split_done_valid          (split_done_valid),
      .split_done_stream         (split_done_stream),
      .axi_order_burst_cut_valid (axi_order_burst_cut_valid),
      .axi_order_burst_cut_id    (axi_order_burst_cut_id),
      .axi_order_burst_cut_pieces(axi_order_burst_cut_pieces),
      .split_error               (split_error),
      .split_error_taken         (event_grant[EventW])
  );

  // AR splitter
  rim_axi_in_rsplit u_rsplit (
      .clk                (clk),
      .rst_n              (rst_n),
      .intake_alive       (intake_alive_q),
      .link_reset         (link_reset),
      .s_axi_arvalid      (s_axi_arvalid),
      .s_axi_arready      (s_axi_arready),
      .s_axi_arid         (s_axi_arid),
      .s_axi_araddr       (s_axi_araddr),
      .s_axi_arlen        (s_axi_arlen),
      .s_axi_arsize       (s_axi_arsize),
      .s_axi_arburst      (s_axi_arburst),
      .s_axi_aruser       (s_axi_aruser),
      .ar_rd_burst_valid  (ar_rd_burst_valid),
      .rd_axi_burst_ready (rd_axi_burst_ready),
      .rd_axi_burst_id    (rd_axi_burst_id),
      .ar_rd_burst        (ar_rd_burst),
      .atom_rd_reserve    (atom_rd_reserve),
      .stream_pending_next(stream_pending_next),
      .split_done_valid   (split_done_valid),
      .split_done_stream  (split_done_stream),
      .read_open_valid    (read_open_valid),
      .read_open_stream   (read_open_stream),
      .read_split_valid   (read_split_valid),
      .read_split_stream  (read_split_stream),
      .axi_trk_rd_valid   (axi_trk_rd_valid),
      .trk_axi_rd_ready   (trk_axi_rd_ready),
      .axi_trk_rd_piece   (axi_trk_rd_piece),
      .link_axi_accept    (link_axi_accept),
      .link_axi_reject    (link_axi_reject),
      .read_cut_valid     (read_cut_valid),
      .read_cut_ready     (~atom_cut_valid),
      .read_cut_rec       (read_cut_rec),
      .read_cut_piece     (read_cut_piece),
      .ar_error           (ar_error),
      .ar_error_taken     (event_grant[EventAr]),
      .side_count         (side_count)
  );

  // Report the last W beat of each burst
  assign axi_order_burst_wlast_valid = queue_pop;
  assign axi_order_burst_wlast_id = queue_head.wr_burst;

  // Share the record cut port
  assign axi_rd_cut_valid = atom_cut_valid | read_cut_valid;
  assign axi_rd_cut_rec = atom_cut_valid ? atom_cut_rec : read_cut_rec;
  assign axi_rd_cut_piece = atom_cut_valid ? '0 : read_cut_piece;

  // Share the read record port
  // An atomic holds its reserve for a cycle before it opens its record, and
  // the AR side accepts nothing during the reserve, so the two never meet.
  assign axi_rd_burst_valid = ar_rd_burst_valid | atom_rd_burst_valid;
  assign axi_rd_burst = atom_rd_burst_valid ? atom_rd_burst : ar_rd_burst;

  // Pass one error event per cycle
  assign event_request[EventAw] = aw_error_q.valid;
  assign event_request[EventAr] = ar_error.valid;
  assign event_request[EventW] = split_error.valid;

  rim_arb_rr #(
      .Width(EventSources)
  ) u_event_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_in     (event_request),
      .advance_in     (1'b1),
      .grant_out      (event_grant),
      .grant_valid_out(event_grant_valid),
      .grant_index_out(event_grant_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else if (event_grant[EventAw]) begin
      event_q <= aw_error_q;
    end else if (event_grant[EventAr]) begin
      event_q <= ar_error;
    end else if (event_grant[EventW]) begin
      event_q <= split_error;
    end else begin
      event_q.valid <= 1'b0;
    end
  end

  assign axi_ras_error = event_q;

  // Fields the intake does not use
  // The no-snoop bit is accepted and the access handled coherently, and the
  // arbiter's encoded outputs duplicate its one-hot grant. The queue and side
  // buffer counts are read by the checker only.
  logic unused_intake;
  assign unused_intake = ^{s_axi_awuser.no_snoop, event_grant_valid, event_grant_index, queue_count,
                          side_count};

endmodule
