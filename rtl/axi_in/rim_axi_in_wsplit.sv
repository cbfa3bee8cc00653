// AXI intake write splitter

module rim_axi_in_wsplit
  import rim_pkg::*;
  import rim_axi_in_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic intake_alive,
    input logic link_reset,

    // Burst queue head
    input  logic            burst_valid,
    input  wr_burst_entry_t burst,
    input  logic            burst_answered,
    output logic            burst_pop,

    // W channel
    input  logic         s_axi_wvalid,
    output logic         s_axi_wready,
    input  beat_data_t   s_axi_wdata,
    input  beat_strb_t   s_axi_wstrb,
    input  logic         s_axi_wlast,
    input  beat_poison_t s_axi_wuser,

    // Atomic read records
    output logic         atom_rd_burst_valid,
    input  logic         rd_axi_burst_ready,
    input  rd_burst_id_t rd_axi_burst_id,
    output rd_burst_t    atom_rd_burst,
    output logic         atom_rd_reserve,

    // Atomic read records that a link reset left without a piece
    output logic         atom_cut_valid,
    output rd_burst_id_t atom_cut_rec,

    // Write and atomic pieces
    output logic          axi_trk_wr_valid,
    input  logic          trk_axi_wr_ready,
    output wr_piece_t     axi_trk_wr_piece,
    output piece_data_t   axi_lbuf_piece_data,
    output atom_operand_t axi_atom_operand,

    // Bursts fully handed over
    output logic    split_done_valid,
    output stream_t split_done_stream,

    // Bursts cut by a WLAST violation
    output logic         axi_order_burst_cut_valid,
    output wr_burst_id_t axi_order_burst_cut_id,
    output piece_count_t axi_order_burst_cut_pieces,

    // Error event
    output err_event_t split_error,
    input  logic       split_error_taken
);

  localparam int unsigned SlotWidth = (BeatsPerLine > 1) ? $clog2(BeatsPerLine) : 1;
  localparam int unsigned WindowSlots = StrbWidth / OperandBytes;
  localparam int unsigned WindowWidth = (WindowSlots > 1) ? $clog2(WindowSlots) : 1;

  // Beat position state
  axi_len_t                           beat_count_q;
  page_offset_t                       beat_addr_q;
  logic                               first_visit_q;
  logic                               cut_q;
  logic                               logged_q;
  piece_count_t                       sent_q;

  // Line assembly state
  piece_data_t                        assembly_q;
  logic                               assembly_valid_q;
  piece_data_t                        hold_q;

  // Atomic read record state
  logic                               reserve_q;
  logic                               record_done_q;
  logic                               record_error_q;
  rd_burst_id_t                       record_id_q;

  // Output stage
  wr_out_t                            out_q;
  logic                               out_valid_q;
  wr_out_t                            skid_q;
  logic                               skid_valid_q;
  logic                               out_answered_q;
  logic                               skid_answered_q;

  // Events
  logic                               split_done_valid_q;
  stream_t                            split_done_stream_q;
  logic                               done_pending_q;
  stream_t                            done_pending_stream_q;
  logic                               cut_valid_q;
  wr_burst_id_t                       cut_id_q;
  piece_count_t                       cut_pieces_q;
  err_event_t                         error_q;

  // Step signals
  page_offset_t                       current_addr;
  logic                               beat_first;
  logic                               beat_expected_last;
  logic                               record_needed;
  logic                               step;
  logic                               wlast_mismatch;
  logic                               cut_now;
  logic                               drop_done;
  logic                               log_now;
  logic                               suppress;
  logic                               line_end;
  logic                               hold_save;
  logic                               seed_hold;
  logic                               emit;
  logic                               end_without_piece;
  logic                               out_take;
  logic                               out_drop;
  logic                               out_move;
  logic                               discard;

  // Beat geometry
  page_offset_t                       size_mask;
  page_offset_t                       size_bytes;
  page_offset_t                       aligned_addr;
  page_offset_t                       incremented_addr;
  page_offset_t                       next_addr;
  logic            [BusOffsetWidth:0] lane_upper;
  beat_strb_t                         lane_mask;
  beat_strb_t                         strobe;

  // Beat placed in the line
  line_mask_t                         beat_line_mask;
  line_data_t                         beat_line_data;
  line_poison_t                       beat_line_poison;
  piece_data_t                        base;
  piece_data_t                        merged;
  wr_out_t                            push_entry;
  operand_data_t                      operand_window;
  operand_poison_t                    operand_window_poison;

  // Thermometer of the lanes below a count
  function automatic beat_strb_t lanes_below(logic [BusOffsetWidth:0] count);
    beat_strb_t lanes;
    for (int unsigned lane = 0; lane < StrbWidth; lane++) begin
      lanes[lane] = (lane < 32'(count));
    end
    return lanes;
  endfunction

  // Current beat
  assign beat_first = (beat_count_q == '0);
  assign current_addr = beat_first ? burst.addr[PageWidth-1:0] : beat_addr_q;
  assign beat_expected_last = (beat_count_q == burst.len);
  assign record_needed = burst.atomic_data & ~record_done_q;

  // Take a beat only with room for a piece and for any event it raises
  // Pieces that a link reset left in the output stage leave first, so that
  // the atomic record cuts of this stage never meet.
  assign s_axi_wready = intake_alive & burst_valid & ~record_needed & ~skid_valid_q
                      & ~done_pending_q & ~cut_valid_q & ~error_q.valid & ~out_answered_q;
  assign step = s_axi_wvalid & s_axi_wready;

  // Discard the beats of a burst that the link reset answered
  // Its record was closed by the reset, so it gets no piece and no cut.
  assign discard = burst_answered | link_reset;

  // Check WLAST against the beat count
  assign wlast_mismatch = (s_axi_wlast != beat_expected_last);
  assign cut_now = step & wlast_mismatch & ~burst.drop & ~cut_q & ~discard;
  assign drop_done = step & beat_expected_last & burst.drop & ~discard;
  assign log_now = step & wlast_mismatch & ~burst.violation & ~logged_q;
  assign suppress = burst.drop | cut_q | wlast_mismatch;

  // Byte lanes of the beat
  assign size_mask = page_offset_t'((PageWidth + 1)'(1) << burst.size) - page_offset_t'(1);
  assign size_bytes = size_mask + page_offset_t'(1);
  assign aligned_addr = current_addr & ~size_mask;
  assign lane_upper = {1'b0, aligned_addr[BusOffsetWidth-1:0]} + (BusOffsetWidth + 1)'(size_bytes);
  assign lane_mask = lanes_below(
      lane_upper
  ) & ~lanes_below(
      {1'b0, current_addr[BusOffsetWidth-1:0]}
  );
  assign strobe = s_axi_wstrb & lane_mask & {StrbWidth{~suppress}};

  // Place the beat in its line
  if (BeatsPerLine > 1) begin : gen_narrow_bus
    logic [SlotWidth-1:0] slot;

    assign slot = current_addr[LineOffsetWidth-1:BusOffsetWidth];

    always_comb begin
      beat_line_mask   = '0;
      beat_line_poison = '0;
      for (int unsigned index = 0; index < BeatsPerLine; index++) begin
        beat_line_data[index*DataWidth+:DataWidth] = s_axi_wdata;
        if (32'(slot) == index) begin
          beat_line_mask[index*StrbWidth+:StrbWidth]   = strobe;
          beat_line_poison[index*BeatWords+:BeatWords] = s_axi_wuser;
        end
      end
    end
  end else begin : gen_line_bus
    assign beat_line_mask   = strobe;
    assign beat_line_data   = s_axi_wdata;
    assign beat_line_poison = s_axi_wuser;
  end

  // Pick the operand window
  if (WindowSlots > 1) begin : gen_wide_window
    logic [WindowWidth-1:0] window;

    assign window = burst.addr[BusOffsetWidth-1:$clog2(OperandBytes)];
    assign operand_window = s_axi_wdata[window*OperandWidth+:OperandWidth];
    assign operand_window_poison = s_axi_wuser[window*OperandWords+:OperandWords];
  end else begin : gen_bus_window
    assign operand_window = s_axi_wdata;
    assign operand_window_poison = s_axi_wuser;
  end

  // Find the end of a line visit
  // A WRAP burst that starts inside a line visits that line again at its end,
  // so its first visit is held and merged into the last one.
  assign line_end = beat_expected_last
                  | (burst.crosses_lines
                     & ((current_addr[LineOffsetWidth-1:0] | size_mask[LineOffsetWidth-1:0])
                        == LineLastOffset));
  assign hold_save = burst.wrap_revisit & first_visit_q & line_end & ~beat_expected_last;
  assign seed_hold = burst.wrap_revisit & ~first_visit_q & ~assembly_valid_q
                   & (current_addr[PageWidth-1:LineOffsetWidth]
                      == burst.addr[PageWidth-1:LineOffsetWidth]);

  // Merge the beat over the line so far
  always_comb begin
    if (assembly_valid_q) begin
      base = assembly_q;
    end else if (seed_hold) begin
      base = hold_q;
    end else begin
      base = '0;
    end

    merged.byte_mask = base.byte_mask | beat_line_mask;
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      merged.data[byte_index*ByteWidth+:ByteWidth] = beat_line_mask[byte_index]
                                   ? beat_line_data[byte_index*ByteWidth+:ByteWidth]
                                   : base.data[byte_index*ByteWidth+:ByteWidth];
    end

    // A beat that writes a whole word replaces its poison, a partial one adds to it
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      if (&beat_line_mask[word*LineChunkBytes+:LineChunkBytes]) begin
        merged.poison[word] = beat_line_poison[word];
      end else if (|beat_line_mask[word*LineChunkBytes+:LineChunkBytes]) begin
        merged.poison[word] = base.poison[word] | beat_line_poison[word];
      end else begin
        merged.poison[word] = base.poison[word];
      end
    end
  end

  // Build the piece
  always_comb begin
    push_entry.piece.line_addr = {
      burst.addr[AddrWidth-1:PageWidth], current_addr[PageWidth-1:LineOffsetWidth]
    };
    push_entry.piece.order_class = burst.order_class;
    push_entry.piece.stream = burst.stream;
    push_entry.piece.id = burst.id;
    push_entry.piece.burst = burst.wr_burst;
    push_entry.piece.rd_burst = burst.atomic_data ? record_id_q : '0;
    push_entry.piece.returns_data = burst.atomic_data;
    push_entry.operand.atop = burst.atop;
    push_entry.operand.size = burst.size;
    push_entry.operand.offset = burst.addr[LineOffsetWidth-1:0];
    push_entry.operand.data = operand_window;
    push_entry.operand.poison = operand_window_poison;
    push_entry.last = beat_expected_last;

    // The row of an atomic takes the whole line from its fill
    if (burst.atomic) begin
      push_entry.piece.kind = KIND_ATOMIC;
      push_entry.data.byte_mask = '0;
      push_entry.data.poison = '0;
      push_entry.data.data = '0;
    end else begin
      push_entry.piece.kind = (&merged.byte_mask) ? KIND_WRITE_FULL : KIND_WRITE_PARTIAL;
      push_entry.data = merged;
    end
  end

  assign emit = step & line_end & ~hold_save & ~burst.drop & ~cut_q & ~cut_now & ~discard;
  assign end_without_piece = step & beat_expected_last & ~emit & ~discard;

  // Next beat address
  assign incremented_addr = aligned_addr + size_bytes;
  assign next_addr = (burst.burst == AXI_BURST_FIXED) ? current_addr
                   : ((aligned_addr & ~burst.wrap_mask) | (incremented_addr & burst.wrap_mask));

  // Beat position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
      first_visit_q <= 1'b1;
      cut_q <= 1'b0;
      logged_q <= 1'b0;
      sent_q <= '0;
      assembly_valid_q <= 1'b0;
    end else if (step) begin
      if (beat_expected_last) begin
        beat_count_q <= '0;
        first_visit_q <= 1'b1;
        cut_q <= 1'b0;
        logged_q <= 1'b0;
        sent_q <= '0;
        assembly_valid_q <= 1'b0;
      end else begin
        beat_count_q <= beat_count_q + axi_len_t'(1);
        cut_q <= cut_q | cut_now;
        logged_q <= logged_q | log_now;
        sent_q <= sent_q + piece_count_t'(emit);
        if (line_end) begin
          first_visit_q <= 1'b0;
          assembly_valid_q <= 1'b0;
        end else begin
          assembly_valid_q <= 1'b1;
        end
      end
    end
  end

  // Beat address and line data
  always_ff @(posedge clk) begin
    if (step) begin
      beat_addr_q <= next_addr;
    end
    if (step && !line_end) begin
      assembly_q <= merged;
    end
    if (step && hold_save) begin
      hold_q <= merged;
    end
  end

  // Reserve the read record port for an atomic
  // The reserve is taken from a flop one cycle ahead, so AR acceptance never
  // depends on the W channel within a cycle. WLAST is read from the waiting
  // beat, which the manager must hold stable.
  assign atom_rd_burst_valid = reserve_q & rd_axi_burst_ready;
  assign atom_rd_reserve = reserve_q;

  always_comb begin
    atom_rd_burst.id   = burst.id;
    atom_rd_burst.addr = burst.addr;
    atom_rd_burst.len  = '0;
    atom_rd_burst.size = burst.size;
    if ((burst.atop == AtopCompare) && (burst.size != '0)) begin
      atom_rd_burst.size = burst.size - axi_size_t'(1);
    end
    atom_rd_burst.burst  = AXI_BURST_INCR;
    atom_rd_burst.atomic = 1'b1;
    atom_rd_burst.error  = burst.drop | burst_answered | ~s_axi_wlast;
    atom_rd_burst.pieces = atom_rd_burst.error ? '0 : piece_count_t'(1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_q <= 1'b0;
      record_done_q <= 1'b0;
    end else begin
      if (atom_rd_burst_valid) begin
        reserve_q <= 1'b0;
      end else if (intake_alive && burst_valid && record_needed && s_axi_wvalid
                   && !done_pending_q) begin
        reserve_q <= 1'b1;
      end
      if (atom_rd_burst_valid) begin
        record_done_q <= 1'b1;
      end else if (step && beat_expected_last) begin
        record_done_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (atom_rd_burst_valid) begin
      record_id_q <= rd_axi_burst_id;
      record_error_q <= atom_rd_burst.error;
    end
  end

  // Output stage with skid entry
  // Both the valid and the payload towards the tracker come from flops. The
  // skid entry keeps W at full rate without a path from the tracker's ready
  // to WREADY.
  // A piece that waits here at the link reset belongs to an answered burst.
  // It is dropped instead of taken, one per cycle, and never reaches a
  // tracker.
  assign out_take = out_valid_q & ~out_answered_q & trk_axi_wr_ready & ~link_reset;
  assign out_drop = out_valid_q & out_answered_q;
  assign out_move = out_take | out_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q     <= 1'b0;
      skid_valid_q    <= 1'b0;
      out_answered_q  <= 1'b0;
      skid_answered_q <= 1'b0;
    end else if (link_reset) begin
      out_answered_q  <= out_valid_q;
      skid_answered_q <= skid_valid_q;
    end else begin
      if (emit) begin
        out_valid_q  <= 1'b1;
        skid_valid_q <= out_valid_q & ~out_take;
      end else if (out_move) begin
        out_valid_q     <= skid_valid_q;
        out_answered_q  <= skid_answered_q;
        skid_valid_q    <= 1'b0;
        skid_answered_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit && (!out_valid_q || out_take)) begin
      out_q <= push_entry;
    end else if (out_move && skid_valid_q) begin
      out_q <= skid_q;
    end
    if (emit && out_valid_q && !out_take) begin
      skid_q <= push_entry;
    end
  end

  assign axi_trk_wr_valid = out_valid_q & ~out_answered_q;
  assign axi_trk_wr_piece = out_q.piece;
  assign axi_lbuf_piece_data = out_q.data;
  assign axi_atom_operand = out_q.operand;
  assign burst_pop = step & beat_expected_last;

  // Cut the atomic read records that lost their piece
  // The record of a dropped piece, or of a beat that the reset turned away
  // after the record was opened, is answered with SLVERR by rim_rd.
  assign atom_cut_valid = (out_drop & out_q.piece.returns_data)
                        | (step & discard & burst.atomic_data & record_done_q & ~record_error_q);
  assign atom_cut_rec = out_drop ? out_q.piece.rd_burst : record_id_q;

  // Report finished bursts in acceptance order
  // A burst that ends without a last piece waits until every piece ahead of
  // it has left, so the per-stream counts fall in the order the AWs came.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_pending_q <= 1'b0;
    end else if (link_reset) begin
      done_pending_q <= 1'b0;
    end else if (end_without_piece && burst.stream_counted) begin
      done_pending_q <= 1'b1;
    end else if (!out_valid_q && !skid_valid_q) begin
      done_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (end_without_piece) begin
      done_pending_stream_q <= burst.stream;
    end
  end

  // Register the finish
  // The tracker's ready arrives late in the cycle, so the finish reaches the
  // per-stream counts one cycle after the last piece is taken. A read held
  // for that burst waits one cycle longer, which keeps it after the piece.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_done_valid_q <= 1'b0;
    end else begin
      split_done_valid_q <= ~link_reset
                          & ((out_take & out_q.last)
                             | (done_pending_q & ~out_valid_q & ~skid_valid_q));
    end
  end

  always_ff @(posedge clk) begin
    split_done_stream_q <= (out_take & out_q.last) ? out_q.piece.stream : done_pending_stream_q;
  end

  assign split_done_valid  = split_done_valid_q;
  assign split_done_stream = split_done_stream_q;

  // Cut the rest of a burst after a WLAST violation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_valid_q <= 1'b0;
    end else begin
      cut_valid_q <= (cut_now | drop_done) & ~link_reset;
    end
  end

  always_ff @(posedge clk) begin
    if (cut_now | drop_done) begin
      cut_id_q <= burst.wr_burst;
      cut_pieces_q <= burst.pieces - sent_q;
    end
  end

  assign axi_order_burst_cut_valid = cut_valid_q;
  assign axi_order_burst_cut_id = cut_id_q;
  assign axi_order_burst_cut_pieces = cut_pieces_q;

  // Log the violation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else if (log_now) begin
      error_q.valid <= 1'b1;
      error_q.code <= ERR_AXI_PROTOCOL;
      error_q.stream <= burst.stream;
      error_q.idx <= '0;
      error_q.line_addr <= push_entry.piece.line_addr;
    end else if (split_error_taken) begin
      error_q.valid <= 1'b0;
    end
  end

  assign split_error = error_q;

  // The read mark is used before the burst reaches the splitter
  logic unused_burst;

  assign unused_burst = ^burst.read_mark;

endmodule
