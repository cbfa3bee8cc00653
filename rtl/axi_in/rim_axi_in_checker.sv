// AXI intake checker

module rim_axi_in_checker
  import rim_pkg::*;
  import rim_axi_in_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic intake_alive_q,

    // AXI handshakes
    input logic s_axi_awvalid,
    input logic s_axi_awready,
    input logic s_axi_wvalid,
    input logic s_axi_wready,
    input logic s_axi_arvalid,
    input logic s_axi_arready,
    input logic link_axi_accept,
    input logic link_axi_reject,
    input logic link_reset,

    // Pieces
    input logic          axi_trk_wr_valid,
    input logic          trk_axi_wr_ready,
    input wr_piece_t     axi_trk_wr_piece,
    input piece_data_t   axi_lbuf_piece_data,
    input atom_operand_t axi_atom_operand,
    input logic          axi_trk_rd_valid,
    input logic          trk_axi_rd_ready,
    input rd_piece_t     axi_trk_rd_piece,

    // Records and cuts
    input logic         axi_order_burst_valid,
    input logic         order_axi_burst_ready,
    input wr_burst_id_t order_axi_burst_id,
    input piece_count_t axi_order_burst_pieces,
    input logic         axi_order_burst_error,
    input logic         axi_rd_burst_valid,
    input logic         rd_axi_burst_ready,
    input rd_burst_id_t rd_axi_burst_id,
    input piece_count_t axi_rd_burst_pieces,
    input logic         axi_rd_burst_error,
    input logic         axi_rd_burst_atomic,
    input axi_len_t     axi_rd_burst_len,
    input addr_t        axi_rd_burst_addr,
    input axi_size_t    axi_rd_burst_size,
    input axi_burst_e   axi_rd_burst_burst,
    input logic         axi_order_burst_cut_valid,
    input wr_burst_id_t axi_order_burst_cut_id,
    input piece_count_t axi_order_burst_cut_pieces,
    input logic         axi_rd_cut_valid,
    input rd_burst_id_t axi_rd_cut_rec,
    input piece_index_t axi_rd_cut_piece,
    input logic         axi_ras_error_valid,
    input err_code_e    axi_ras_error_code,

    // Internal state
    input logic                               ar_rd_burst_valid,
    input logic                               atom_rd_burst_valid,
    input logic                               atom_rd_reserve,
    input logic                               queue_valid,
    input logic     [$clog2(SideDepth+1)-1:0] side_count,
    input pending_t [         NumStreams-1:0] stream_pending_q,
    input logic                               split_done_valid,
    input stream_t                            split_done_stream,
    input pending_t [         NumStreams-1:0] read_open_q,
    input pending_t [         NumStreams-1:0] read_split_q
);

  localparam pending_t PendingMax = '1;

  logic wr_take;
  logic rd_take;
  logic atom_returns_data;
  logic atom_data_take;

  assign wr_take = axi_trk_wr_valid & trk_axi_wr_ready;
  assign rd_take = axi_trk_rd_valid & trk_axi_rd_ready;
  assign atom_returns_data = atop_returns_data(axi_atom_operand.atop);
  assign atom_data_take = wr_take & (axi_trk_wr_piece.kind == KIND_ATOMIC) & atom_returns_data;

  // Pieces still owed per open record
  // The shadow counts let every piece be matched to an open record, and let
  // a record be reused only after all its pieces have left.
  piece_count_t wr_remaining_q[NumWriteBursts];
  piece_count_t rd_remaining_q[ NumReadBursts];
  piece_count_t rd_sent_q     [ NumReadBursts];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned record = 0; record < NumWriteBursts; record++) begin
        wr_remaining_q[record] <= '0;
      end
      for (int unsigned record = 0; record < NumReadBursts; record++) begin
        rd_remaining_q[record] <= '0;
        rd_sent_q[record] <= '0;
      end
    end else begin
      for (int unsigned record = 0; record < NumWriteBursts; record++) begin
        if (link_reset) begin
          wr_remaining_q[record] <= '0;
        end else if (axi_order_burst_valid && (32'(order_axi_burst_id) == record)) begin
          wr_remaining_q[record] <= axi_order_burst_pieces;
        end else begin
          wr_remaining_q[record] <= wr_remaining_q[record]
              - ((wr_take && (32'(axi_trk_wr_piece.burst) == record)) ? piece_count_t'(1) : '0)
              - ((axi_order_burst_cut_valid && (32'(axi_order_burst_cut_id) == record))
                 ? axi_order_burst_cut_pieces : '0);
        end
      end
      for (int unsigned record = 0; record < NumReadBursts; record++) begin
        if (axi_rd_burst_valid && (32'(rd_axi_burst_id) == record)) begin
          rd_remaining_q[record] <= axi_rd_burst_pieces;
          rd_sent_q[record] <= '0;
        end else if (axi_rd_cut_valid && (32'(axi_rd_cut_rec) == record)) begin
          rd_remaining_q[record] <= '0;
        end else if (rd_take && (32'(axi_trk_rd_piece.burst) == record)) begin
          rd_remaining_q[record] <= rd_remaining_q[record] - piece_count_t'(1);
          rd_sent_q[record] <= rd_sent_q[record] + piece_count_t'(1);
        end else if (atom_data_take && (32'(axi_trk_wr_piece.rd_burst) == record)) begin
          rd_remaining_q[record] <= rd_remaining_q[record] - piece_count_t'(1);
        end
      end
    end
  end

  // Line of the last beat of a read burst
  function automatic line_addr_t last_beat_line(addr_t addr, axi_len_t len, axi_size_t size,
                                                axi_burst_e burst);
    addr_t total;
    addr_t size_bytes;
    addr_t aligned;
    addr_t lower;
    addr_t last;
    size_bytes = addr_t'(1) << size;
    total = (addr_t'(len) + addr_t'(1)) << size;
    aligned = addr & ~(size_bytes - addr_t'(1));
    lower = addr & ~(total - addr_t'(1));
    unique case (burst)
      AXI_BURST_FIXED: last = addr;
      AXI_BURST_WRAP: last = lower | ((aligned + total - size_bytes) & (total - addr_t'(1)));
      default: last = aligned + (addr_t'(len) << size);
    endcase
    return line_addr_t'(last >> LineOffsetWidth);
  endfunction

  // Lines of the pieces of each read record
  // A read's pieces are its line visits in beat order, so its last piece
  // carries the line of its last beat. A WRAP burst that returns to its start
  // line therefore ends with a piece of that line, and no piece's tracker
  // waits for a piece taken after it.
  line_addr_t rd_first_line_q[NumReadBursts];
  line_addr_t rd_last_line_q [NumReadBursts];
  line_addr_t rd_prev_line_q [NumReadBursts];

  always_ff @(posedge clk) begin
    if (axi_rd_burst_valid) begin
      rd_first_line_q[rd_axi_burst_id] <= axi_rd_burst_addr[AddrWidth-1:LineOffsetWidth];
      rd_last_line_q[rd_axi_burst_id] <= last_beat_line(
          axi_rd_burst_addr, axi_rd_burst_len, axi_rd_burst_size, axi_rd_burst_burst
      );
    end
    if (rd_take) begin
      rd_prev_line_q[axi_trk_rd_piece.burst] <= axi_trk_rd_piece.line_addr;
    end
  end

  // These assertions sample the reset level at the clock on purpose, and the
  // linter would report that as a synchronous use of an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // Reset and link gating
  assert property (@(posedge clk) !rst_n |-> !s_axi_awready && !s_axi_wready && !s_axi_arready)
  else $error("rim_axi_in: a ready is high in reset");

  assert property (@(posedge clk) !intake_alive_q |-> !s_axi_awready && !s_axi_wready
                   && !s_axi_arready)
  else $error("rim_axi_in: a ready is high in the first cycle after reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_awready || s_axi_arready |-> link_axi_accept || link_axi_reject)
  else $error("rim_axi_in: AW or AR accepted while the link takes nothing");

  assert property (@(posedge clk) disable iff (!rst_n) s_axi_wready |-> queue_valid)
  else $error("rim_axi_in: W beat taken without a burst");

  // Records open with their ready and once per AW
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_order_burst_valid |-> order_axi_burst_ready)
  else $error("rim_axi_in: write record offered without ready");

  assert property (@(posedge clk) disable iff (!rst_n) axi_rd_burst_valid |-> rd_axi_burst_ready)
  else $error("rim_axi_in: read record offered without ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_order_burst_valid == (s_axi_awvalid && s_axi_awready))
  else $error("rim_axi_in: write record does not match the AW handshake");

  assert property (@(posedge clk) disable iff (!rst_n) !(ar_rd_burst_valid && atom_rd_burst_valid))
  else $error("rim_axi_in: AR and atomic read records in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) atom_rd_reserve |-> !s_axi_arready)
  else $error("rim_axi_in: AR accepted during an atomic reserve");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_order_burst_valid |-> (axi_order_burst_error ? axi_order_burst_pieces == 1
      : (axi_order_burst_pieces != '0 && 32'(axi_order_burst_pieces) <= PagePieces)))
  else $error("rim_axi_in: write record piece count out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_rd_burst_valid |-> (axi_rd_burst_error ? axi_rd_burst_pieces == '0
      : (axi_rd_burst_pieces != '0 && 32'(axi_rd_burst_pieces) <= PagePieces)))
  else $error("rim_axi_in: read record piece count out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_rd_burst_valid && axi_rd_burst_atomic |-> axi_rd_burst_len == '0
      && atom_rd_burst_valid)
  else $error("rim_axi_in: atomic read record of more than one beat");

  // Piece handshakes
  // A link reset takes back a stalled piece
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_trk_wr_valid && !trk_axi_wr_ready && !link_reset |=> axi_trk_wr_valid && $stable(
      axi_trk_wr_piece
  ) && $stable(
      axi_lbuf_piece_data
  ) && $stable(
      axi_atom_operand
  ))
  else $error("rim_axi_in: write piece dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_trk_rd_valid && !trk_axi_rd_ready && !link_reset |=> axi_trk_rd_valid && $stable(
      axi_trk_rd_piece
  ))
  else $error("rim_axi_in: read piece dropped or changed while stalled");

  // Piece contents
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_trk_wr_valid |-> axi_trk_wr_piece.kind != KIND_READ)
  else $error("rim_axi_in: write piece of read kind");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_trk_wr_valid && axi_trk_wr_piece.kind != KIND_ATOMIC
      |-> (axi_trk_wr_piece.kind == KIND_WRITE_FULL) == (&axi_lbuf_piece_data.byte_mask))
  else $error("rim_axi_in: write kind disagrees with the byte mask");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_trk_wr_valid && axi_trk_wr_piece.kind == KIND_ATOMIC
      |-> axi_lbuf_piece_data.byte_mask == '0 && axi_lbuf_piece_data.poison == '0)
  else $error("rim_axi_in: atomic piece with a byte mask or poison");

  for (genvar word = 0; word < WordsPerLine; word++) begin : gen_poison_check
    assert property (@(posedge clk) disable iff (!rst_n)
        axi_trk_wr_valid && axi_lbuf_piece_data.poison[word]
        |-> |axi_lbuf_piece_data.byte_mask[word*LineChunkBytes+:LineChunkBytes])
    else $error("rim_axi_in: poison on a word without written bytes");
  end

  // Pieces belong to open records
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_take |-> wr_remaining_q[axi_trk_wr_piece.burst] != '0)
  else $error("rim_axi_in: write piece beyond its record's count");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_order_burst_valid |-> wr_remaining_q[order_axi_burst_id] == '0)
  else $error("rim_axi_in: write record reused while pieces are owed");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_order_burst_cut_valid |-> axi_order_burst_cut_pieces != '0
      && axi_order_burst_cut_pieces <= wr_remaining_q[axi_order_burst_cut_id])
  else $error("rim_axi_in: cut larger than the pieces owed");

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_take |-> rd_remaining_q[axi_trk_rd_piece.burst] != '0
      && piece_count_t'(axi_trk_rd_piece.piece) == rd_sent_q[axi_trk_rd_piece.burst])
  else $error("rim_axi_in: read piece out of its record's sequence");

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_take && rd_sent_q[axi_trk_rd_piece.burst] == '0
      |-> axi_trk_rd_piece.line_addr == rd_first_line_q[axi_trk_rd_piece.burst])
  else $error("rim_axi_in: first read piece not on the line of the first beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_take && rd_sent_q[axi_trk_rd_piece.burst] != '0
      |-> axi_trk_rd_piece.line_addr != rd_prev_line_q[axi_trk_rd_piece.burst])
  else $error("rim_axi_in: two consecutive read pieces on one line");

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_take && rd_remaining_q[axi_trk_rd_piece.burst] == piece_count_t'(1)
      |-> axi_trk_rd_piece.line_addr == rd_last_line_q[axi_trk_rd_piece.burst])
  else $error("rim_axi_in: last read piece not on the line of the last beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      atom_data_take |-> rd_remaining_q[axi_trk_wr_piece.rd_burst] == piece_count_t'(1))
  else $error("rim_axi_in: atomic piece without its open read record");

  // Link reset
  // No piece leaves in the reset cycle, and a record cut answers a read from
  // its first piece not taken, or an atomic whose piece never left.
  assert property (@(posedge clk) disable iff (!rst_n) link_reset |-> !wr_take && !rd_take)
  else $error("rim_axi_in: piece taken in the link reset cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_rd_cut_valid |-> rd_remaining_q[axi_rd_cut_rec] != '0
      && piece_count_t'(axi_rd_cut_piece) == rd_sent_q[axi_rd_cut_rec])
  else $error("rim_axi_in: record cut of a read that owes no piece or at the wrong piece");

  // Per-stream counts and the side buffer
  assert property (@(posedge clk) disable iff (!rst_n)
      split_done_valid |-> stream_pending_q[split_done_stream] != '0)
  else $error("rim_axi_in: finished AW of a stream with none pending");

  for (genvar stream = 0; stream < NumStreams; stream++) begin : gen_pending_check
    assert property (@(posedge clk) disable iff (!rst_n) stream_pending_q[stream] != PendingMax)
    else $error("rim_axi_in: pending AW count of stream %0d saturated", stream);
  end

  assert property (@(posedge clk) disable iff (!rst_n) 32'(side_count) <= SideDepth)
  else $error("rim_axi_in: side buffer above its depth");

  // Reads in the splitter per stream
  // The side buffer and the piece register hold at most SideDepth + 1 reads,
  // which keeps the wrapping read marks of the AWs unambiguous.
  for (genvar stream = 0; stream < NumStreams; stream++) begin : gen_read_mark_check
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(pending_t'(read_open_q[stream] - read_split_q[stream])) <= SideDepth + 1)
    else $error("rim_axi_in: stream %0d has more reads in the splitter than it holds", stream);
  end

  // Events
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_ras_error_valid |-> axi_ras_error_code == ERR_AXI_PROTOCOL)
  else $error("rim_axi_in: error event of a foreign code");

  // Cases worth seeing
  cover property (@(posedge clk) disable iff (!rst_n) wr_take ##1 wr_take ##1 wr_take);
  cover property (@(posedge clk) disable iff (!rst_n) s_axi_wvalid && !s_axi_wready);
  cover property (@(posedge clk) disable iff (!rst_n) 32'(side_count) == SideDepth);
  cover property (@(posedge clk) disable iff (!rst_n) axi_order_burst_cut_valid);
  cover property (@(posedge clk) disable iff (!rst_n) atom_rd_burst_valid);
  cover property (@(posedge clk) disable iff (!rst_n) s_axi_arvalid && s_axi_arready ##1 rd_take);
  cover property (@(posedge clk) disable iff (!rst_n) axi_rd_cut_valid && axi_rd_cut_piece != '0);
  cover property (@(posedge clk) disable iff (!rst_n)
      rd_take && rd_sent_q[axi_trk_rd_piece.burst] != '0
      && axi_trk_rd_piece.line_addr == rd_first_line_q[axi_trk_rd_piece.burst]);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind rim_axi_in rim_axi_in_checker u_rim_axi_in_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .intake_alive_q            (intake_alive_q),
    .s_axi_awvalid             (s_axi_awvalid),
    .s_axi_awready             (s_axi_awready),
    .s_axi_wvalid              (s_axi_wvalid),
    .s_axi_wready              (s_axi_wready),
    .s_axi_arvalid             (s_axi_arvalid),
    .s_axi_arready             (s_axi_arready),
    .link_axi_accept           (link_axi_accept),
    .link_axi_reject           (link_axi_reject),
    .link_reset                (link_reset),
    .axi_trk_wr_valid          (axi_trk_wr_valid),
    .trk_axi_wr_ready          (trk_axi_wr_ready),
    .axi_trk_wr_piece          (axi_trk_wr_piece),
    .axi_lbuf_piece_data       (axi_lbuf_piece_data),
    .axi_atom_operand          (axi_atom_operand),
    .axi_trk_rd_valid          (axi_trk_rd_valid),
    .trk_axi_rd_ready          (trk_axi_rd_ready),
    .axi_trk_rd_piece          (axi_trk_rd_piece),
    .axi_order_burst_valid     (axi_order_burst_valid),
    .order_axi_burst_ready     (order_axi_burst_ready),
    .order_axi_burst_id        (order_axi_burst_id),
    .axi_order_burst_pieces    (axi_order_burst.pieces),
    .axi_order_burst_error     (axi_order_burst.error),
    .axi_rd_burst_valid        (axi_rd_burst_valid),
    .rd_axi_burst_ready        (rd_axi_burst_ready),
    .rd_axi_burst_id           (rd_axi_burst_id),
    .axi_rd_burst_pieces       (axi_rd_burst.pieces),
    .axi_rd_burst_error        (axi_rd_burst.error),
    .axi_rd_burst_atomic       (axi_rd_burst.atomic),
    .axi_rd_burst_len          (axi_rd_burst.len),
    .axi_rd_burst_addr         (axi_rd_burst.addr),
    .axi_rd_burst_size         (axi_rd_burst.size),
    .axi_rd_burst_burst        (axi_rd_burst.burst),
    .axi_order_burst_cut_valid (axi_order_burst_cut_valid),
    .axi_order_burst_cut_id    (axi_order_burst_cut_id),
    .axi_order_burst_cut_pieces(axi_order_burst_cut_pieces),
    .axi_rd_cut_valid          (axi_rd_cut_valid),
    .axi_rd_cut_rec            (axi_rd_cut_rec),
    .axi_rd_cut_piece          (axi_rd_cut_piece),
    .axi_ras_error_valid       (axi_ras_error.valid),
    .axi_ras_error_code        (axi_ras_error.code),
    .ar_rd_burst_valid         (ar_rd_burst_valid),
    .atom_rd_burst_valid       (atom_rd_burst_valid),
    .atom_rd_reserve           (atom_rd_reserve),
    .queue_valid               (queue_valid),
    .side_count                (side_count),
    .stream_pending_q          (stream_pending_q),
    .split_done_valid          (split_done_valid),
    .split_done_stream         (split_done_stream),
    .read_open_q               (read_open_q),
    .read_split_q              (read_split_q)
);
