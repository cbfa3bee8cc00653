// Line buffer bank

module rim_lbuf_bank
  import rim_pkg::*;
  import rim_lbuf_pkg::*;
#(
    parameter bit UseMacros = 1'b0,
    localparam int unsigned PieceQueueCountWidth = $clog2(PieceQueueDepth + 1),
    localparam int unsigned FillQueueCountWidth = $clog2(FillQueueDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // W pieces
    input  logic         piece_push_valid,
    input  piece_entry_t piece_push_entry,
    output logic         piece_room_next,

    // Fills
    input  logic                                  fill_push_valid,
    input  fill_entry_t                           fill_push_entry,
    output logic                                  fill_crowded,
    output logic                                  fill_pop_out,
    output logic        [FillQueueCountWidth-1:0] fill_count_out,
    output trk_ref_t                              fill_done_out,

    // Snoop reads, never refused
    input  logic     snoop_read_valid,
    input  trk_idx_t snoop_read_idx,
    output logic     snoop_read_hazard,

    // Write-back reads
    input  logic     wb_read_valid,
    input  trk_idx_t wb_read_idx,
    output logic     wb_read_grant,

    // Atomic reads
    input  logic     atom_read_valid,
    input  trk_idx_t atom_read_idx,
    output logic     atom_read_ready,

    // R data reads
    input  logic     data_read_valid,
    input  trk_idx_t data_read_idx,
    output logic     data_read_ready,

    // Atomic writes
    input  logic         atom_write_valid,
    input  trk_idx_t     atom_write_idx,
    input  line_poison_t atom_write_poison,
    input  line_data_t   atom_write_data,
    output logic         atom_write_ready,

    // Read results, the cycle after the read
    output read_result_t read_result,
    output ecc_result_t  ecc_result
);

  // Queue state
  piece_entry_t                            piece_entry        [PieceQueueDepth];
  logic         [     PieceQueueDepth-1:0] piece_occupied;
  logic         [     PieceQueueDepth-1:0] piece_live;
  logic         [PieceQueueCountWidth-1:0] piece_count;
  fill_entry_t                             fill_entry         [ FillQueueDepth];
  logic         [      FillQueueDepth-1:0] fill_occupied;
  logic         [      FillQueueDepth-1:0] fill_live;
  logic         [ FillQueueCountWidth-1:0] fill_count;
  logic         [      FillQueueDepth-1:0] fill_kill;

  // Fill pipeline
  logic                                    fill_s1_valid_q;
  fill_entry_t                             fill_s1_q;
  logic                                    fill_s2_valid_q;
  trk_idx_t                                fill_s2_idx_q;
  row_t                                    fill_s2_row_q;

  // Read stage
  read_kind_e                              read_kind_q;
  trk_idx_t                                read_idx_q;

  // Arbitration
  logic                                    piece_head_valid;
  logic                                    piece_head_blocked;
  logic                                    piece_needed;
  logic                                    piece_urgent;
  logic                                    fill_yield;
  logic                                    piece_write;
  logic                                    fill_head_valid;
  logic                                    fill_head_dead;
  logic                                    fill_head_blocked;
  logic                                    fill_head_ready;
  logic                                    fill_merge_first;
  logic                                    fill_issue;
  logic                                    fill_merge_issue;
  logic                                    fill_pop;
  logic                                    snoop_take;
  logic                                    port_after_wb;
  logic                                    port_after_fill;
  logic                                    atom_read_take;
  logic                                    data_read_take;
  logic                                    atom_write_take;
  logic                                    atom_write_drop;
  logic                                    atom_write_blocked;

  // RAM ports
  logic                                    ram_wr_enable;
  trk_idx_t                                ram_wr_idx;
  row_t                                    ram_wr_row;
  row_code_t                               ram_wr_code;
  logic                                    ram_rd_enable;
  trk_idx_t                                ram_rd_idx;
  read_kind_e                              ram_rd_kind;
  row_code_t                               ram_rd_code;

  // Queues
  rim_lbuf_queue #(
      .T    (piece_entry_t),
      .Depth(PieceQueueDepth)
  ) u_piece_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid_in(piece_push_valid),
      .push_data_in (piece_push_entry),
      .pop_in       (piece_write),
      .kill_in      ('0),
      .clear_in     (1'b0),
      .entry_out    (piece_entry),
      .occupied_out (piece_occupied),
      .live_out     (piece_live),
      .count_out    (piece_count)
  );

  // Drop older fills of a row that a new W piece overwrites
  // A W piece writes every field of its row, so an older fill that is still
  // queued would otherwise land on top of the newer piece.
  always_comb begin
    for (int unsigned slot = 0; slot < FillQueueDepth; slot++) begin
      fill_kill[slot] = piece_push_valid && (fill_entry[slot].idx == piece_push_entry.idx);
    end
  end

  rim_lbuf_queue #(
      .T    (fill_entry_t),
      .Depth(FillQueueDepth)
  ) u_fill_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid_in(fill_push_valid),
      .push_data_in (fill_push_entry),
      .pop_in       (fill_pop),
      .kill_in      (fill_kill),
      .clear_in     (1'b0),
      .entry_out    (fill_entry),
      .occupied_out (fill_occupied),
      .live_out     (fill_live),
      .count_out    (fill_count)
  );

  // Room for the next allocation
  assign piece_room_next = (32'(piece_count) + 32'(piece_push_valid) - 32'(piece_write)) <
      PieceQueueDepth;
  assign fill_crowded = (32'(fill_count) >= FillCrowdedCount);
  assign fill_count_out = fill_count;

  // Row hazards
  // Match a queued W piece
  function automatic logic piece_hit(trk_idx_t idx);
    logic hit;
    hit = 1'b0;
    for (int unsigned slot = 0; slot < PieceQueueDepth; slot++) begin
      hit = hit | (piece_occupied[slot] && (piece_entry[slot].idx == idx));
    end
    return hit;
  endfunction

  // Match a queued live fill
  function automatic logic fill_hit(trk_idx_t idx);
    logic hit;
    hit = 1'b0;
    for (int unsigned slot = 0; slot < FillQueueDepth; slot++) begin
      hit = hit | (fill_live[slot] && (fill_entry[slot].idx == idx));
    end
    return hit;
  endfunction

  // Match a fill between its read and its write
  function automatic logic flight_hit(trk_idx_t idx);
    return (fill_s1_valid_q && (fill_s1_q.idx == idx)) ||
        (fill_s2_valid_q && (fill_s2_idx_q == idx));
  endfunction

  // Match any write not yet in the row
  // An atomic write presented this cycle counts, because a read in the same
  // cycle would return the row from before it.
  function automatic logic row_pending(trk_idx_t idx);
    return piece_hit(idx) || fill_hit(idx) || flight_hit(idx) ||
        (atom_write_valid && (atom_write_idx == idx));
  endfunction

  // Look up every requester's row
  logic fill_head_piece_hit;
  logic fill_head_flight_hit;
  logic piece_head_flight_hit;
  logic wb_piece_hit;
  logic wb_row_pending;
  logic atom_read_piece_hit;
  logic atom_read_row_pending;
  logic data_read_piece_hit;
  logic data_read_row_pending;
  logic atom_write_piece_hit;
  logic atom_write_fill_hit;
  logic atom_write_flight_hit;

  assign fill_head_piece_hit = piece_hit(fill_entry[0].idx);
  assign fill_head_flight_hit = flight_hit(fill_entry[0].idx);
  assign piece_head_flight_hit = flight_hit(piece_entry[0].idx);
  assign wb_piece_hit = piece_hit(wb_read_idx);
  assign wb_row_pending = row_pending(wb_read_idx);
  assign atom_read_piece_hit = piece_hit(atom_read_idx);
  assign atom_read_row_pending = row_pending(atom_read_idx);
  assign data_read_piece_hit = piece_hit(data_read_idx);
  assign data_read_row_pending = row_pending(data_read_idx);
  assign atom_write_piece_hit = piece_hit(atom_write_idx);
  assign atom_write_fill_hit = fill_hit(atom_write_idx);
  assign atom_write_flight_hit = flight_hit(atom_write_idx);
  assign snoop_read_hazard = snoop_read_valid && row_pending(snoop_read_idx);

  // Read port
  // Fill at the queue head
  // Every fill writes its row two cycles after it leaves the queue, and a
  // merging fill reads the row as it leaves. The fixed distance keeps fill
  // writes from colliding. A fill waits for a queued W piece or an earlier
  // fill of its row, and a dead fill, overwritten by a newer W piece, leaves
  // without touching the row.
  assign fill_head_valid = fill_occupied[0];
  assign fill_head_dead = fill_head_valid && !fill_live[0];
  assign fill_head_blocked = fill_head_piece_hit || fill_head_flight_hit;
  assign fill_head_ready = fill_live[0] && !fill_head_blocked && !fill_yield;

  // Let a crowded fill queue read before write-back data
  // Fabric data cannot be refused, so once the queue is half full its reads
  // rank just below snoop data until it drains.
  assign fill_merge_first = fill_crowded && fill_head_ready && fill_entry[0].merge;

  // Snoop data and write-back data
  assign snoop_take = snoop_read_valid;
  assign wb_read_grant = wb_read_valid && !snoop_take && !fill_merge_first && !wb_row_pending;
  assign port_after_wb = !snoop_take && !wb_read_grant;

  // Issue the fill
  assign fill_issue = fill_head_ready && (!fill_entry[0].merge || port_after_wb);
  assign fill_merge_issue = fill_issue && fill_entry[0].merge;
  assign fill_pop = fill_head_dead || fill_issue;
  assign fill_pop_out = fill_pop;
  assign port_after_fill = port_after_wb && !fill_merge_issue;

  // Atomic reads, then R data reads
  assign atom_read_ready = port_after_fill && !atom_read_row_pending;
  assign atom_read_take = atom_read_valid && atom_read_ready;
  assign data_read_ready = port_after_fill && !atom_read_take && !data_read_row_pending;
  assign data_read_take = data_read_valid && data_read_ready;

  // Select the read
  always_comb begin
    ram_rd_enable = 1'b1;
    ram_rd_idx = snoop_read_idx;
    ram_rd_kind = READ_SNOOP;
    if (snoop_take) begin
      ram_rd_idx  = snoop_read_idx;
      ram_rd_kind = READ_SNOOP;
    end else if (wb_read_grant) begin
      ram_rd_idx  = wb_read_idx;
      ram_rd_kind = READ_WRITE_BACK;
    end else if (fill_merge_issue) begin
      ram_rd_idx  = fill_entry[0].idx;
      ram_rd_kind = READ_FILL;
    end else if (atom_read_take) begin
      ram_rd_idx  = atom_read_idx;
      ram_rd_kind = READ_ATOMIC;
    end else if (data_read_take) begin
      ram_rd_idx  = data_read_idx;
      ram_rd_kind = READ_DATA;
    end else begin
      ram_rd_enable = 1'b0;
      ram_rd_kind   = READ_NONE;
    end
  end

  // Write port
  // Raise the W queue when something waits on it
  // W pieces have the lowest write priority, so a fill or read that waits for a
  // queued piece of its row lets the queue pass atomic writes. While a fill
  // holds the write port, new fills also yield, which frees the port for the
  // piece within two cycles.
  assign piece_head_valid = piece_occupied[0];
  assign piece_head_blocked = piece_head_flight_hit;
  assign piece_needed = (fill_live[0] && fill_head_piece_hit) || (wb_read_valid && wb_piece_hit) ||
      (atom_read_valid && atom_read_piece_hit) || (data_read_valid && data_read_piece_hit) ||
      (atom_write_valid && atom_write_piece_hit);
  assign piece_urgent = piece_head_valid && !piece_head_blocked && piece_needed;
  assign fill_yield = piece_urgent && fill_s2_valid_q;

  // Drop an atomic write that a fill of its row has overtaken
  // The ALU reads the row only once no fill of it is pending, so a fill queued
  // while the write still waits belongs to a re-acquisition after a snoop
  // cancelled the atomic. Written after that fill, the discarded result would
  // overwrite the fresh line, so the write is taken and the row left alone.
  assign atom_write_drop = atom_write_fill_hit || atom_write_flight_hit;

  // Atomic writes wait for a queued W piece of their row
  assign atom_write_blocked = atom_write_piece_hit;
  assign atom_write_ready = atom_write_drop ||
      (!fill_s2_valid_q && !piece_urgent && !atom_write_blocked);
  assign atom_write_take = atom_write_valid && !atom_write_drop && atom_write_ready;

  assign piece_write = piece_head_valid && !piece_head_blocked && !fill_s2_valid_q &&
      !atom_write_take;

  // Select the write
  // Every write covers the whole row. Atomic results carry no byte mask and no
  // W poison.
  always_comb begin
    ram_wr_enable = 1'b1;
    ram_wr_idx = fill_s2_idx_q;
    ram_wr_row = fill_s2_row_q;
    if (fill_s2_valid_q) begin
      ram_wr_idx = fill_s2_idx_q;
      ram_wr_row = fill_s2_row_q;
    end else if (atom_write_take) begin
      ram_wr_idx = atom_write_idx;
      ram_wr_row = '{
          w_poison: '0,
          line_poison: atom_write_poison,
          byte_mask: '0,
          data: atom_write_data
      };
    end else if (piece_write) begin
      ram_wr_idx = piece_entry[0].idx;
      ram_wr_row = '{
          w_poison: piece_entry[0].poison,
          line_poison: piece_entry[0].poison,
          byte_mask: piece_entry[0].byte_mask,
          data: piece_entry[0].data
      };
    end else begin
      ram_wr_enable = 1'b0;
    end
  end

  rim_lbuf_row_encode u_row_encode (
      .row_in  (ram_wr_row),
      .code_out(ram_wr_code)
  );

  // Row storage
  rim_ram_1r1w #(
      .Width    (RowCodeWidth),
      .Depth    (BankRows),
      .UseMacros(UseMacros)
  ) u_ram (
      .clk          (clk),
      .wr_enable_in (ram_wr_enable),
      .wr_address_in(row_of(ram_wr_idx)),
      .wr_data_in   (ram_wr_code),
      .wr_mask_in   ({RowCodeWidth{1'b1}}),
      .rd_enable_in (ram_rd_enable),
      .rd_address_in(row_of(ram_rd_idx)),
      .rd_data_out  (ram_rd_code)
  );

  // Read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_kind_q <= READ_NONE;
    end else begin
      read_kind_q <= ram_rd_kind;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_rd_enable) begin
      read_idx_q <= ram_rd_idx;
    end
  end

  // Fill between issue and merge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_s1_valid_q <= 1'b0;
    end else begin
      fill_s1_valid_q <= fill_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_issue) begin
      fill_s1_q <= fill_entry[0];
    end
  end

  // Decode the row
  row_t                    read_row;
  logic [WordsPerLine-1:0] word_corrected;
  logic [WordsPerLine-1:0] word_uncorrectable;
  logic                    mask_corrected;
  logic                    mask_uncorrectable;
  logic                    poison_corrected;
  logic                    poison_uncorrectable;
  logic                    meta_corrected;
  logic                    meta_uncorrectable;
  logic [WordsPerLine-1:0] word_used;
  logic [WordsPerLine-1:0] word_cover_all;
  logic [WordsPerLine-1:0] word_cover_none;

  rim_lbuf_row_decode u_row_decode (
      .code_in                 (ram_rd_code),
      .row_out                 (read_row),
      .word_corrected_out      (word_corrected),
      .word_uncorrectable_out  (word_uncorrectable),
      .mask_corrected_out      (mask_corrected),
      .mask_uncorrectable_out  (mask_uncorrectable),
      .poison_corrected_out    (poison_corrected),
      .poison_uncorrectable_out(poison_uncorrectable)
  );

  assign meta_corrected = mask_corrected || poison_corrected;
  assign meta_uncorrectable = mask_uncorrectable || poison_uncorrectable;

  // Take a bad byte mask as a full mask
  // Two flipped mask bits can hide every byte that the piece wrote in a word,
  // and WritePtl data would then leave that word unpoisoned at the home. With
  // a full mask every word goes out, and the poison of a bad mask covers all
  // of them.
  line_mask_t row_mask;

  assign row_mask = mask_uncorrectable ? '1 : read_row.byte_mask;

  // Find the words a read uses
  // A fill uses only the words that its byte mask touches, because the rest
  // of the row is replaced by fabric data.
  always_comb begin
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      word_cover_all[word]  = &row_mask[8*word+:8];
      word_cover_none[word] = ~|row_mask[8*word+:8];
    end
  end

  assign word_used = (read_kind_q == READ_FILL) ? ~word_cover_none : '1;

  // Report the read's ECC result
  always_comb begin
    ecc_result.idx = read_idx_q;
    ecc_result.uncorrectable = (read_kind_q != READ_NONE) &&
        (meta_uncorrectable || |(word_uncorrectable & word_used));
    ecc_result.corrected = (read_kind_q != READ_NONE) &&
        (meta_corrected || |(word_corrected & word_used));
  end

  // Present the read to the ports
  // A bad byte mask or poison word makes every poison bit of the row
  // untrustworthy, so every word goes out poisoned. WritePtl data takes the W
  // poison, and an uncorrectable word poisons it only where the byte mask
  // sends some of its bytes.
  always_comb begin
    read_result.valid = (read_kind_q != READ_NONE) && (read_kind_q != READ_FILL);
    read_result.kind = read_kind_q;
    read_result.idx = read_idx_q;
    read_result.byte_mask = row_mask;
    read_result.poison = meta_uncorrectable ? '1 : (read_row.line_poison | word_uncorrectable);
    read_result.w_poison = meta_uncorrectable ? '1 :
        (read_row.w_poison | (word_uncorrectable & ~word_cover_none));
    read_result.data = read_row.data;
  end

  // Fill merge
  row_t         merge_row;
  line_data_t   merge_bits;
  line_poison_t merge_w_poison;

  // Keep the row bytes under the mask and take fabric bytes elsewhere
  // An uncorrectable word found here sets its W poison in the row, so the
  // poison survives every later re-fill. A full fill replaces the whole row
  // and leaves no byte mask and no W poison.
  always_comb begin
    merge_bits = expand_mask(row_mask);
    merge_w_poison = meta_uncorrectable ? '1 :
        (read_row.w_poison | (word_uncorrectable & word_used));
    merge_row.data = (read_row.data & merge_bits) | (fill_s1_q.data & ~merge_bits);
    merge_row.byte_mask = row_mask;
    merge_row.w_poison = merge_w_poison;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      if (meta_uncorrectable) begin
        merge_row.line_poison[word] = 1'b1;
      end else if (word_cover_all[word]) begin
        merge_row.line_poison[word] = merge_w_poison[word];
      end else if (word_cover_none[word]) begin
        merge_row.line_poison[word] = fill_s1_q.poison[word];
      end else begin
        merge_row.line_poison[word] = merge_w_poison[word] | fill_s1_q.poison[word];
      end
    end
    if (!fill_s1_q.merge) begin
      merge_row = '{
          w_poison: '0,
          line_poison: fill_s1_q.poison,
          byte_mask: '0,
          data: fill_s1_q.data
      };
    end
  end

  // Hold the merged row for its write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_s2_valid_q <= 1'b0;
    end else begin
      fill_s2_valid_q <= fill_s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_s1_valid_q) begin
      fill_s2_idx_q <= fill_s1_q.idx;
      fill_s2_row_q <= merge_row;
    end
  end

  // Report each fill in the cycle of its row write
  assign fill_done_out.valid = fill_s2_valid_q;
  assign fill_done_out.idx   = fill_s2_idx_q;

  // The W queue takes no kills, and only the fill queue head is examined
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_signals;
  assign unused_signals = ^{piece_live, fill_occupied[FillQueueDepth-1:1]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
