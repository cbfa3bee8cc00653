// Read return definitions

package rim_rd_pkg;

  import rim_pkg::*;

  // Visits in flight between the pick and the beat generator
  // A visit spends four cycles there when the line buffer answers at once,
  // so the Large build needs six entries to send a one-beat visit per cycle.
  localparam int unsigned VisitDepth = (BeatsPerLine == 1) ? 6 : 4;
  localparam int unsigned InflightWidth = $clog2(VisitDepth + 1);

  // Beats of one visit, up to 256 for a FIXED burst
  localparam int unsigned BeatCountWidth = LenWidth + 1;
  localparam int unsigned BusOffsetWidth = $clog2(StrbWidth);
  localparam int unsigned HalfSelectWidth = (BeatsPerLine > 1) ? $clog2(BeatsPerLine) : 1;

  // Atomic return values
  // The returned value is at most 16 bytes and aligned, so the 16-byte chunk
  // that holds it and the poison of its two words are kept per record.
  localparam int unsigned AtomChunkBytes = 16;
  localparam int unsigned AtomChunkWidth = AtomChunkBytes * 8;
  localparam int unsigned AtomChunkWords = AtomChunkBytes / 8;
  localparam int unsigned AtomChunks = LineBytes / AtomChunkBytes;
  localparam int unsigned AtomChunkIndexWidth = $clog2(AtomChunks);
  localparam int unsigned AtomValueWidth = AtomChunkWidth + AtomChunkWords;
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned AtomBankDepth = (NumReadBursts > MacroDepth) ? MacroDepth : NumReadBursts;
  localparam int unsigned NumAtomBanks = NumReadBursts / AtomBankDepth;
  localparam int unsigned AtomAddressWidth = $clog2(AtomBankDepth);
  localparam int unsigned AtomBankWidth = (NumAtomBanks > 1) ? $clog2(NumAtomBanks) : 1;

  typedef logic [BeatCountWidth-1:0] beat_count_t;
  typedef logic [LineOffsetWidth+BeatCountWidth-1:0] burst_bytes_t;
  typedef logic [InflightWidth-1:0] inflight_t;
  typedef logic [NumReadBursts-1:0] record_vec_t;
  typedef logic [AtomBankWidth-1:0] atom_bank_t;
  typedef logic [AtomChunkIndexWidth-1:0] atom_chunk_index_t;

  typedef enum logic [1:0] {
    VISIT_INCR  = 2'd0,
    VISIT_WRAP  = 2'd1,
    VISIT_FIXED = 2'd2
  } visit_mode_e;

  // A piece visit reads its row, a record visit stands for an error record
  // or an atomic's returned value.
  typedef enum logic {
    VISIT_PIECE  = 1'b0,
    VISIT_RECORD = 1'b1
  } visit_kind_e;

  // Beats that one visit of a line sends
  // A visit covers the beats of the burst that fall in one line. Only the
  // last visit of a burst carries RLAST.
  typedef struct packed {
    axi_id_t      id;
    line_offset_t offset;
    beat_count_t  beats;
    axi_size_t    size;
    visit_mode_e  mode;
    line_offset_t wrap_mask;
    logic         burst_last;
  } visit_desc_t;

  // Read burst fields that shape its visits
  typedef struct packed {
    axi_id_t      id;
    line_offset_t offset;
    axi_len_t     len;
    axi_size_t    size;
    axi_burst_e   burst;
    piece_count_t pieces;
  } rd_shape_t;

  // Visit on its way to the beat generator
  typedef struct packed {
    visit_desc_t desc;
    logic        slverr;
    logic        poison_all;
    logic        done;
    trk_idx_t    idx;
  } visit_t;

  typedef struct packed {
    visit_t     visit;
    line_word_t line;
  } visit_entry_t;

  // R beat
  typedef struct packed {
    axi_id_t      id;
    beat_data_t   data;
    logic         slverr;
    logic         last;
    beat_poison_t user;
  } r_beat_t;

  // Plan the visit of one piece of a burst
  // INCR and multi-line WRAP pieces cover one line each, in beat order, and
  // a FIXED burst or a WRAP burst within one line is a single piece. A WRAP
  // burst over several lines that starts inside a line ends with a piece of
  // its own on the start line, which covers the bytes below the start.
  function automatic visit_desc_t plan_piece(rd_shape_t shape, piece_index_t piece);
    visit_desc_t                      desc;
    logic         [LineOffsetWidth:0] size_bytes;
    line_offset_t                     aligned;
    burst_bytes_t                     total;
    line_offset_t                     end_offset;
    line_offset_t                     start;
    logic         [LineOffsetWidth:0] span;
    logic         [LineOffsetWidth:0] span_beats;
    line_offset_t                     end_beats;
    logic                             first;
    logic                             last;
    logic                             single_line;

    size_bytes = (LineOffsetWidth + 1)'(1) << shape.size;
    aligned = shape.offset & ~line_offset_t'(size_bytes - 1'b1);
    total = (burst_bytes_t'(shape.len) + 1'b1) << shape.size;
    end_offset = aligned + line_offset_t'(shape.len << shape.size);
    first = (piece == '0);
    last = (piece_count_t'(piece) + piece_count_t'(1) == shape.pieces);
    single_line = (total <= burst_bytes_t'(LineBytes));

    // Beats from the first aligned beat of the piece to the end of its line
    start = first ? aligned : '0;
    span = (LineOffsetWidth + 1)'(LineBytes) - {1'b0, start};
    span_beats = span >> shape.size;
    end_beats = end_offset >> shape.size;

    desc.id = shape.id;
    desc.size = shape.size;
    desc.wrap_mask = '0;

    if (shape.burst == AXI_BURST_FIXED) begin
      desc.offset = shape.offset;
      desc.beats = beat_count_t'(shape.len) + 1'b1;
      desc.mode = VISIT_FIXED;
      desc.burst_last = 1'b1;
    end else if (shape.burst == AXI_BURST_WRAP && single_line) begin
      desc.offset = shape.offset;
      desc.beats = beat_count_t'(shape.len) + 1'b1;
      desc.mode = VISIT_WRAP;
      desc.wrap_mask = line_offset_t'(total - 1'b1);
      desc.burst_last = 1'b1;
    end else if (shape.burst == AXI_BURST_WRAP) begin
      desc.mode = VISIT_INCR;
      desc.offset = first ? shape.offset : '0;
      desc.burst_last = last;
      if (last && (shape.offset != '0)) begin
        desc.beats = beat_count_t'(aligned) >> shape.size;
      end else begin
        desc.beats = beat_count_t'(span_beats);
      end
    end else begin
      desc.mode = VISIT_INCR;
      desc.offset = first ? shape.offset : '0;
      desc.burst_last = last;
      if (first && last) begin
        desc.beats = beat_count_t'(shape.len) + 1'b1;
      end else if (last) begin
        desc.beats = beat_count_t'(end_beats) + 1'b1;
      end else begin
        desc.beats = beat_count_t'(span_beats);
      end
    end
    return desc;
  endfunction

  // Form the next beat of a visit
  // Only the bytes of the transfer are driven, and RUSER marks the poisoned
  // words among them.
  function automatic r_beat_t form_beat(axi_id_t id, line_offset_t offset, logic final_beat,
                                        axi_size_t size, line_word_t line, logic slverr,
                                        logic poison_all);
    r_beat_t                            beat;
    logic         [  LineOffsetWidth:0] size_bytes;
    line_offset_t                       aligned;
    logic         [  LineOffsetWidth:0] upper;
    logic         [HalfSelectWidth-1:0] half;
    beat_strb_t                         lanes;
    line_poison_t                       poison;
    int unsigned                        position;

    size_bytes = (LineOffsetWidth + 1)'(1) << size;
    aligned = offset & ~line_offset_t'(size_bytes - 1'b1);
    upper = {1'b0, aligned} + size_bytes;
    if (BeatsPerLine > 1) begin
      half = HalfSelectWidth'(offset >> BusOffsetWidth);
    end else begin
      half = '0;
    end
    poison = line.poison | {WordsPerLine{poison_all}};

    for (int unsigned lane = 0; lane < StrbWidth; lane++) begin
      position = 32'(half) * StrbWidth + lane;
      lanes[lane] = (position >= 32'(offset)) && (position < 32'(upper)) && !slverr;
      beat.data[8*lane+:8] = lanes[lane] ? line.data[8*position+:8] : 8'h00;
    end
    for (int unsigned word = 0; word < BeatWords; word++) begin
      beat.user[word] = poison[32'(half)*BeatWords+word] && (|lanes[8*word+:8]);
    end

    beat.id = id;
    beat.slverr = slverr;
    beat.last = final_beat;
    return beat;
  endfunction

  // Step a visit to its next beat
  function automatic visit_desc_t next_beat(visit_desc_t desc);
    visit_desc_t                      next;
    logic         [LineOffsetWidth:0] size_bytes;
    line_offset_t                     aligned;
    line_offset_t                     incremented;

    size_bytes = (LineOffsetWidth + 1)'(1) << desc.size;
    aligned = desc.offset & ~line_offset_t'(size_bytes - 1'b1);
    incremented = aligned + line_offset_t'(size_bytes);
    next = desc;
    next.beats = desc.beats - 1'b1;
    unique case (desc.mode)
      VISIT_FIXED: next.offset = desc.offset;
      VISIT_WRAP: next.offset = (aligned & ~desc.wrap_mask) | (incremented & desc.wrap_mask);
      default: next.offset = incremented;
    endcase
    return next;
  endfunction

endpackage
