// AXI intake read splitter

module rim_axi_in_rsplit
  import rim_pkg::*;
  import rim_axi_in_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic intake_alive,
    input logic link_reset,

    // AR channel
    input  logic                       s_axi_arvalid,
    output logic                       s_axi_arready,
    input  axi_id_t                    s_axi_arid,
    input  addr_t                      s_axi_araddr,
    input  axi_len_t                   s_axi_arlen,
    input  axi_size_t                  s_axi_arsize,
    input  logic      [BurstWidth-1:0] s_axi_arburst,
    input  axi_user_t                  s_axi_aruser,

    // Read records
    output logic         ar_rd_burst_valid,
    input  logic         rd_axi_burst_ready,
    input  rd_burst_id_t rd_axi_burst_id,
    output rd_burst_t    ar_rd_burst,
    input  logic         atom_rd_reserve,

    // Unsplit AWs per stream, as they stand after this cycle
    input pending_t [NumStreams-1:0] stream_pending_next,
    input logic                      split_done_valid,
    input stream_t                   split_done_stream,

    // Reads of each stream entering and leaving the splitter
    output logic    read_open_valid,
    output stream_t read_open_stream,
    output logic    read_split_valid,
    output stream_t read_split_stream,

    // Read pieces
    output logic      axi_trk_rd_valid,
    input  logic      trk_axi_rd_ready,
    output rd_piece_t axi_trk_rd_piece,

    // Link state
    input logic link_axi_accept,
    input logic link_axi_reject,

    // Read records that a link reset answers from a piece on
    output logic         read_cut_valid,
    input  logic         read_cut_ready,
    output rd_burst_id_t read_cut_rec,
    output piece_index_t read_cut_piece,

    // Error event
    output err_event_t ar_error,
    input  logic       ar_error_taken,

    // Side buffer occupancy
    output logic [$clog2(SideDepth+1)-1:0] side_count
);

  localparam int unsigned SideCountWidth = $clog2(SideDepth + 1);
  localparam int unsigned SideIndexWidth = $clog2(SideDepth);

  typedef logic [SideCountWidth-1:0] side_count_t;
  typedef logic [SideIndexWidth-1:0] side_index_t;

  // Held read with the count of earlier AWs it waits for
  typedef struct packed {
    rd_split_t split;
    pending_t  wait_count;
  } side_entry_t;

  // Side buffer, oldest entry at index 0
  rd_split_t                    side_split_q       [SideDepth];
  pending_t                     side_wait_q        [SideDepth];
  side_entry_t                  side_q             [SideDepth];
  side_count_t                  side_count_q;

  // Piece register
  rd_split_t                    piece_q;
  logic                         piece_valid_q;

  err_event_t                   error_q;

  // Reads that a link reset answers
  logic                         answering_q;
  logic                         answer_piece;
  logic                         answer_side;

  // Intake signals
  logic                         side_full;
  logic                         ar_take;
  logic                         ar_fire;
  burst_shape_t                 ar_shape;
  piece_count_t                 ar_pieces;
  logic                         ar_error_now;
  rd_split_t                    ar_split;
  stream_t                      ar_stream;
  pending_t                     ar_pending;
  logic                         ar_id_held;
  logic                         ar_direct;
  logic                         ar_hold;

  // Side buffer signals
  logic         [SideDepth-1:0] side_valid;
  logic         [SideDepth-1:0] side_older_same_id;
  logic         [SideDepth-1:0] side_eligible;
  side_index_t                  side_select;
  logic                         side_release;
  side_entry_t                  side_next          [SideDepth];
  side_count_t                  side_count_after;

  // Piece signals
  logic                         piece_take;
  logic                         piece_last;
  logic                         piece_free;
  page_line_t                   piece_line_low;
  page_line_t                   piece_line_next;

  // Accept an AR with a free side entry and event slot
  // Checks and the read record come from the AR payload in the accepting
  // cycle, so an unloaded AR leaves as a piece from the next cycle on.
  assign side_full = (side_count_q == side_count_t'(SideDepth));
  assign ar_take = intake_alive & (link_axi_accept | link_axi_reject) & ~side_full & ~error_q.valid
                 & ~atom_rd_reserve & ~answering_q;
  assign s_axi_arready = ar_take & rd_axi_burst_ready;
  assign ar_fire = s_axi_arvalid & s_axi_arready;

  assign ar_shape = burst_shape(
      s_axi_araddr[PageWidth-1:0], s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_aruser.stream
  );
  assign ar_error_now = ar_shape.violation | ~link_axi_accept;

  // Count the return to a WRAP start line as a piece of its own
  // The start line is requested again for the last beats, so that no tracker
  // keeps the line's chain while it waits for the burst's later lines.
  assign ar_pieces = ar_shape.pieces + piece_count_t'(ar_shape.wrap_revisit);

  // Open the read record
  assign ar_rd_burst_valid = ar_fire;

  always_comb begin
    ar_rd_burst.id = s_axi_arid;
    ar_rd_burst.addr = s_axi_araddr;
    ar_rd_burst.len = s_axi_arlen;
    ar_rd_burst.size = s_axi_arsize;
    ar_rd_burst.burst = axi_burst_e'(s_axi_arburst);
    ar_rd_burst.pieces = ar_error_now ? '0 : ar_pieces;
    ar_rd_burst.atomic = 1'b0;
    ar_rd_burst.error = ar_error_now;
  end

  // Describe the split
  assign ar_stream = stream_t'(s_axi_aruser.stream);

  always_comb begin
    ar_split.line_addr = s_axi_araddr[AddrWidth-1:LineOffsetWidth];
    ar_split.stream = ar_stream;
    ar_split.id = s_axi_arid;
    ar_split.burst = rd_axi_burst_id;
    ar_split.piece = '0;
    ar_split.left = ar_pieces;
    ar_split.wrap_lines = ar_shape.wrap_mask[PageWidth-1:LineOffsetWidth];
  end

  // Decide between the piece register and the side buffer
  // An AW accepted in the same cycle counts as earlier, because the count
  // after this cycle includes it.
  assign ar_pending = stream_pending_next[ar_stream];

  always_comb begin
    ar_id_held = 1'b0;
    for (int unsigned entry = 0; entry < SideDepth; entry++) begin
      if (side_valid[entry] && (side_q[entry].split.id == s_axi_arid)) begin
        ar_id_held = 1'b1;
      end
    end
  end

  assign ar_direct = ar_fire & ~ar_error_now & piece_free & ~side_release
                   & (ar_pending == '0) & ~ar_id_held;
  assign ar_hold = ar_fire & ~ar_error_now & ~ar_direct;

  // Find the oldest held read that may go
  always_comb begin
    for (int unsigned entry = 0; entry < SideDepth; entry++) begin
      side_valid[entry] = (entry < 32'(side_count_q));
    end

    for (int unsigned entry = 0; entry < SideDepth; entry++) begin
      side_older_same_id[entry] = 1'b0;
      for (int unsigned older = 0; older < entry; older++) begin
        if (side_valid[older] && (side_q[older].split.id == side_q[entry].split.id)) begin
          side_older_same_id[entry] = 1'b1;
        end
      end
      side_eligible[entry] = side_valid[entry] && (side_q[entry].wait_count == '0)
                           && !side_older_same_id[entry];
    end

    side_select = '0;
    for (int entry = SideDepth - 1; entry >= 0; entry--) begin
      if (side_eligible[entry]) begin
        side_select = side_index_t'(entry);
      end
    end
  end

  assign side_release = piece_free & (|side_eligible) & ~answering_q;

  // Answer the reads left at a link reset
  // From the reset on, the piece register and then every held read leave as
  // record cuts, one per cycle, and take no tracker. The read record port
  // goes first to the write splitter's atomic cuts.
  assign answer_piece = answering_q & piece_valid_q & read_cut_ready;
  assign answer_side = answering_q & ~piece_valid_q & (side_count_q != '0) & read_cut_ready;

  assign read_cut_valid = answer_piece | answer_side;
  assign read_cut_rec = piece_valid_q ? piece_q.burst : side_q[0].split.burst;
  assign read_cut_piece = piece_valid_q ? piece_q.piece : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answering_q <= 1'b0;
    end else if (link_reset) begin
      answering_q <= 1'b1;
    end else if (!piece_valid_q && ((side_count_q == '0)
                                    || ((side_count_q == side_count_t'(1)) && answer_side))) begin
      answering_q <= 1'b0;
    end
  end

  // Update the side buffer
  // The released entry leaves and the ones behind it move up. Waits fall as
  // AWs of their stream finish, and a new entry goes behind the others with
  // a wait that already counts this cycle's finish.
  always_comb begin
    for (int unsigned entry = 0; entry < SideDepth; entry++) begin
      if ((side_release && (entry >= 32'(side_select)) && (entry + 1 < SideDepth))
          || (answer_side && (entry + 1 < SideDepth))) begin
        side_next[entry] = side_q[entry+1];
      end else begin
        side_next[entry] = side_q[entry];
      end
      if (split_done_valid && (side_next[entry].split.stream == split_done_stream)
          && (side_next[entry].wait_count != '0)) begin
        side_next[entry].wait_count = side_next[entry].wait_count - pending_t'(1);
      end
    end

    side_count_after = side_count_q - side_count_t'(side_release || answer_side);
    if (ar_hold) begin
      side_next[side_count_after[SideIndexWidth-1:0]].split = ar_split;
      side_next[side_count_after[SideIndexWidth-1:0]].wait_count = ar_pending;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_count_q <= '0;
    end else if (side_release || answer_side || ar_hold) begin
      side_count_q <= side_count_after + side_count_t'(ar_hold);
    end
  end

  // Wait counts are control state, the rest of an entry is datapath
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < SideDepth; entry++) begin
        side_wait_q[entry] <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < SideDepth; entry++) begin
        side_wait_q[entry] <= side_next[entry].wait_count;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < SideDepth; entry++) begin
      side_split_q[entry] <= side_next[entry].split;
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < SideDepth; entry++) begin
      side_q[entry].split = side_split_q[entry];
      side_q[entry].wait_count = side_wait_q[entry];
    end
  end

  assign side_count = side_count_q;

  // Step through the lines of the burst
  // A WRAP burst steps within its wrap boundary, so the piece after its last
  // line is its start line again.
  assign piece_take = piece_valid_q & ~answering_q & trk_axi_rd_ready & ~link_reset;
  assign piece_last = (piece_q.left == piece_count_t'(1));
  assign piece_free = ~piece_valid_q | (piece_take & piece_last);

  assign piece_line_low = piece_q.line_addr[PageLineWidth-1:0];
  assign piece_line_next = (piece_line_low & ~piece_q.wrap_lines)
                         | ((piece_line_low + page_line_t'(1)) & piece_q.wrap_lines);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_valid_q <= 1'b0;
    end else if (side_release || ar_direct) begin
      piece_valid_q <= 1'b1;
    end else if ((piece_take && piece_last) || answer_piece) begin
      piece_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (side_release) begin
      piece_q <= side_q[side_select].split;
    end else if (ar_direct) begin
      piece_q <= ar_split;
    end else if (piece_take) begin
      piece_q.line_addr[PageLineWidth-1:0] <= piece_line_next;
      piece_q.piece <= piece_q.piece + piece_index_t'(1);
      piece_q.left <= piece_q.left - piece_count_t'(1);
    end
  end

  assign axi_trk_rd_valid  = piece_valid_q & ~answering_q;

  // Report reads that enter the splitter and reads whose last piece left
  assign read_open_valid   = ar_direct | ar_hold;
  assign read_open_stream  = ar_stream;
  assign read_split_valid  = (piece_take & piece_last) | read_cut_valid;
  assign read_split_stream = piece_valid_q ? piece_q.stream : side_q[0].split.stream;

  always_comb begin
    axi_trk_rd_piece.line_addr = piece_q.line_addr;
    axi_trk_rd_piece.stream = piece_q.stream;
    axi_trk_rd_piece.id = piece_q.id;
    axi_trk_rd_piece.burst = piece_q.burst;
    axi_trk_rd_piece.piece = piece_q.piece;
  end

  // Log a violation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else if (ar_fire && ar_shape.violation) begin
      error_q.valid <= 1'b1;
      error_q.code <= ERR_AXI_PROTOCOL;
      error_q.stream <= ar_stream;
      error_q.idx <= '0;
      error_q.line_addr <= s_axi_araddr[AddrWidth-1:LineOffsetWidth];
    end else if (ar_error_taken) begin
      error_q.valid <= 1'b0;
    end
  end

  assign ar_error = error_q;

  // Fields that reads do not use
  // Reads ignore the order bits of ARUSER, and only write splitting needs to
  // know whether a burst crosses lines.
  logic unused_read;
  assign unused_read = ^{s_axi_aruser.no_snoop, s_axi_aruser.id_ordered, s_axi_aruser.relaxed,
                         ar_shape.crosses_lines};

endmodule
