// AXI intake definitions

package rim_axi_in_pkg;

  import rim_pkg::*;

  // Bus, page and queue sizes
  localparam int unsigned MaxSize = $clog2(StrbWidth);
  localparam int unsigned BusOffsetWidth = $clog2(StrbWidth);
  localparam int unsigned PageWidth = 12;
  localparam int unsigned PageBytes = 1 << PageWidth;
  localparam int unsigned PageLineWidth = PageWidth - LineOffsetWidth;
  localparam int unsigned TotalWidth = PageWidth + 5;
  localparam int unsigned BurstQueueDepth = 4;
  localparam int unsigned SideDepth = 4;
  localparam int unsigned PendingWidth = 4;
  localparam int unsigned LineChunkBytes = 8;
  localparam logic [LineOffsetWidth-1:0] LineLastOffset = '1;

  // Byte lanes
  localparam int unsigned ByteWidth = 8;
  localparam int unsigned OperandWords = OperandBytes / LineChunkBytes;

  // AxLEN of the WRAP lengths of 2, 4, 8 and 16 beats
  localparam axi_len_t WrapLength2 = axi_len_t'(1);
  localparam axi_len_t WrapLength4 = axi_len_t'(3);
  localparam axi_len_t WrapLength8 = axi_len_t'(7);
  localparam axi_len_t WrapLength16 = axi_len_t'(15);

  // Largest AWSIZE of an atomic
  // AtomicCompare carries up to two 16-byte values, the others one 8-byte value.
  localparam axi_size_t AtomicMaxSize = 3'd3;
  localparam axi_size_t CompareMaxSize = 3'd5;

  typedef logic [PageWidth-1:0] page_offset_t;
  typedef logic [PageLineWidth-1:0] page_line_t;
  typedef logic [TotalWidth-1:0] total_t;
  typedef logic [PendingWidth-1:0] pending_t;

  // Burst shape from the address channel
  typedef struct packed {
    logic         violation;
    piece_count_t pieces;
    logic         crosses_lines;
    logic         wrap_revisit;
    page_offset_t wrap_mask;
  } burst_shape_t;

  // Write burst, from AW to the W splitter
  typedef struct packed {
    addr_t                 addr;
    axi_len_t              len;
    axi_size_t             size;
    logic [BurstWidth-1:0] burst;
    logic                  crosses_lines;
    logic                  wrap_revisit;
    page_offset_t          wrap_mask;
    logic                  drop;
    logic                  violation;
    logic                  atomic;
    logic                  atomic_data;
    axi_atop_t             atop;
    wr_burst_id_t          wr_burst;
    axi_id_t               id;
    stream_t               stream;
    logic                  stream_counted;
    pending_t              read_mark;
    order_class_e          order_class;
    piece_count_t          pieces;
  } wr_burst_entry_t;

  // Write piece on its way to the tracker
  typedef struct packed {
    wr_piece_t     piece;
    piece_data_t   data;
    atom_operand_t operand;
    logic          last;
  } wr_out_t;

  // Read burst being split
  typedef struct packed {
    line_addr_t   line_addr;
    stream_t      stream;
    axi_id_t      id;
    rd_burst_id_t burst;
    piece_index_t piece;
    piece_count_t left;
    page_line_t   wrap_lines;
  } rd_split_t;

  // Check a stream number
  function automatic logic stream_invalid(logic [AxiStreamWidth-1:0] stream);
    return {1'b0, stream} >= (AxiStreamWidth + 1)'(NumStreams);
  endfunction

  // Shape and check an ordinary burst
  // The page arithmetic covers the whole burst in bytes, so the 4 KB check and
  // the piece count come from the same two adds of the aligned start address.
  function automatic burst_shape_t burst_shape(page_offset_t addr, axi_len_t len, axi_size_t size,
                                               logic [BurstWidth-1:0] burst,
                                               logic [AxiStreamWidth-1:0] stream);
    burst_shape_t shape;
    page_offset_t size_mask;
    page_offset_t aligned;
    total_t       total;
    total_t       end_in_page;
    total_t       end_in_line;
    logic         is_fixed;
    logic         is_incr;
    logic         is_wrap;
    logic         wrap_length_bad;
    logic         wrap_align_bad;
    logic         cross_bad;
    logic         size_bad;
    logic         single_line_wrap;

    is_fixed = (burst == AXI_BURST_FIXED);
    is_incr = (burst == AXI_BURST_INCR);
    is_wrap = (burst == AXI_BURST_WRAP);

    size_mask = page_offset_t'((PageWidth + 1)'(1) << size) - page_offset_t'(1);
    aligned = addr & ~size_mask;
    total = (total_t'(len) + total_t'(1)) << size;
    end_in_page = total_t'(aligned) + total - total_t'(1);
    end_in_line = total_t'(aligned[LineOffsetWidth-1:0]) + total - total_t'(1);

    // Checks
    size_bad = (32'(size) > MaxSize);
    wrap_length_bad = !(len == WrapLength2 || len == WrapLength4 || len == WrapLength8 ||
                        len == WrapLength16);
    wrap_align_bad = ((addr & size_mask) != '0);
    cross_bad = (end_in_page >= total_t'(PageBytes));
    shape.violation = size_bad || !(is_fixed || is_incr || is_wrap)
                    || (is_wrap && (wrap_length_bad || wrap_align_bad))
                    || (is_incr && cross_bad) || stream_invalid(stream);

    // Lines of the burst
    single_line_wrap = (total <= total_t'(LineBytes));
    shape.crosses_lines = is_incr || (is_wrap && !single_line_wrap);
    shape.wrap_revisit = is_wrap && !single_line_wrap && (addr[LineOffsetWidth-1:0] != '0);
    shape.wrap_mask = is_wrap ? (page_offset_t'(total) - page_offset_t'(1)) : '1;

    if (shape.violation) begin
      shape.pieces = '0;
    end else if (is_incr) begin
      shape.pieces = piece_count_t'(end_in_line >> LineOffsetWidth) + piece_count_t'(1);
    end else if (is_wrap && !single_line_wrap) begin
      shape.pieces = piece_count_t'(total >> LineOffsetWidth);
    end else begin
      shape.pieces = piece_count_t'(1);
    end
    return shape;
  endfunction

  // Check an atomic against the AXI5 rules
  function automatic logic atomic_violation(line_offset_t addr, axi_len_t len, axi_size_t size,
                                            logic [BurstWidth-1:0] burst, axi_atop_t atop,
                                            logic [AxiStreamWidth-1:0] stream);
    logic                       is_compare;
    logic                       is_swap;
    logic                       is_store_load;
    logic [LineOffsetWidth-1:0] full_mask;
    logic [LineOffsetWidth-1:0] half_mask;
    logic                       size_bad;
    logic                       align_bad;
    logic                       burst_bad;
    logic                       full_aligned;

    is_compare = (atop == AtopCompare);
    is_swap = (atop == AtopSwap);
    is_store_load = (atop_type_of(atop) == AtopStore) || (atop_type_of(atop) == AtopLoad);

    full_mask = LineOffsetWidth'((LineOffsetWidth + 2)'(1) << size) - LineOffsetWidth'(1);
    half_mask = full_mask >> 1;
    full_aligned = ((addr & full_mask) == '0);

    // Compare carries two values, so its address is aligned to half the data
    if (is_compare) begin
      size_bad  = (size == '0) || (size > CompareMaxSize);
      align_bad = ((addr & half_mask) != '0);
      burst_bad = full_aligned ? (burst != AXI_BURST_INCR) : (burst != AXI_BURST_WRAP);
    end else begin
      size_bad  = (size > AtomicMaxSize);
      align_bad = !full_aligned;
      burst_bad = (burst != AXI_BURST_INCR);
    end

    return !(is_compare || is_swap || is_store_load) || (len != '0) || size_bad
        || (32'(size) > MaxSize) || align_bad || burst_bad || stream_invalid(
        stream
    );
  endfunction

  // Order class from AxUSER
  // ID-ordered is the stronger promise, so it wins when both bits are set.
  function automatic order_class_e order_class_of(logic relaxed, logic id_ordered);
    if (id_ordered) begin
      return ORDER_ID_ORDERED;
    end else if (relaxed) begin
      return ORDER_RELAXED;
    end
    return ORDER_ORDERED;
  endfunction

endpackage
