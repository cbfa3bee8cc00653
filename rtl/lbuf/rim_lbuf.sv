// Line buffer

module rim_lbuf
  import rim_pkg::*;
  import rim_lbuf_pkg::*;
#(
    parameter bit UseMacros = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Piece writes
    output logic        lbuf_trk_wpiece_ready,
    input  trk_ref_t    trk_lbuf_wpiece,
    input  piece_data_t axi_lbuf_piece_data,

    // Fabric data
    input  logic                     link_rx_dat_valid,
    input  dat_line_t                link_rx_dat_line,
    input  fill_cmd_t                trk_lbuf_fill,
    output logic      [  NumBanks:0] lbuf_link_dat_free,
    output trk_ref_t  [NumBanks-1:0] lbuf_trk_fill_done,

    // Atomic reads and writes
    input  lbuf_read_t  atom_lbuf_read,
    output logic        lbuf_atom_read_ready,
    output logic        lbuf_atom_data_valid,
    output trk_idx_t    lbuf_atom_data_idx,
    output line_word_t  lbuf_atom_data,
    input  lbuf_write_t atom_lbuf_write,
    output logic        lbuf_atom_write_ready,

    // Snoop data
    input  lbuf_dat_read_t snp_lbuf_read,
    output logic           lbuf_link_snp_valid,
    output dat_line_t      lbuf_link_snp_dat,
    input  logic           link_lbuf_snp_ready,

    // Write-back and WritePtl data
    input  lbuf_dat_read_t trk_lbuf_wb,
    output logic           lbuf_trk_wb_ready,
    output logic           lbuf_link_wb_valid,
    output dat_line_t      lbuf_link_wb_dat,
    input  logic           link_lbuf_wb_ready,

    // Snoop or write-back data not yet taken by the link
    output logic lbuf_link_dat_pending,

    // Read data
    input  lbuf_read_t rd_lbuf_read,
    output logic       lbuf_rd_read_ready,
    output logic       lbuf_rd_data_valid,
    output trk_idx_t   lbuf_rd_data_idx,
    output line_word_t lbuf_rd_data,

    // Link reset
    input logic link_reset,

    // Errors
    output ecc_counts_t lbuf_ras_ecc_counts,
    output err_event_t  lbuf_ras_error
);

  localparam int unsigned WriteBackCountWidth = $clog2(WriteBackQueueDepth + 1);
  localparam int unsigned SnoopCountWidth = $clog2(SnoopQueueDepth + 1);
  localparam int unsigned UncorrectableCountWidth = $clog2(UncorrectableQueueDepth + 1);
  localparam int unsigned FillCountWidth = $clog2(FillQueueDepth + 1);

  typedef logic [WriteBackCountWidth-1:0] wb_count_t;

  // Bank ports
  logic         [NumBanks-1:0]                     bank_piece_push;
  logic         [NumBanks-1:0]                     bank_piece_room_next;
  logic         [NumBanks-1:0]                     bank_fill_push;
  logic         [NumBanks-1:0]                     bank_fill_crowded;
  logic         [NumBanks-1:0]                     bank_fill_pop;
  logic         [NumBanks-1:0][FillCountWidth-1:0] bank_fill_count;
  logic         [NumBanks-1:0]                     bank_snoop_read;
  logic         [NumBanks-1:0]                     bank_snoop_hazard;
  logic         [NumBanks-1:0]                     bank_wb_read;
  logic         [NumBanks-1:0]                     bank_wb_grant;
  logic         [NumBanks-1:0]                     bank_atom_read;
  logic         [NumBanks-1:0]                     bank_atom_read_ready;
  logic         [NumBanks-1:0]                     bank_data_read;
  logic         [NumBanks-1:0]                     bank_data_read_ready;
  logic         [NumBanks-1:0]                     bank_atom_write;
  logic         [NumBanks-1:0]                     bank_atom_write_ready;
  read_result_t [NumBanks-1:0]                     bank_result;
  ecc_result_t  [NumBanks-1:0]                     bank_ecc;

  // Bank of each request
  bank_t                                           piece_bank;
  bank_t                                           fill_bank;
  bank_t                                           snoop_bank;
  bank_t                                           wb_bank;
  bank_t                                           atom_read_bank;
  bank_t                                           data_read_bank;
  bank_t                                           atom_write_bank;

  piece_entry_t                                    piece_push_entry;
  fill_entry_t                                     fill_push_entry;

  // Reset

  // Open the ports after reset
  // The atomic and R data readies are combinational, so a flop keeps them low
  // while the block is in reset.
  logic                                            ports_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_open_q <= 1'b0;
    end else begin
      ports_open_q <= 1'b1;
    end
  end

  // W pieces

  logic wpiece_ready_q;

  // Clear the bytes outside the mask
  assign piece_push_entry = '{
          idx: trk_lbuf_wpiece.idx,
          poison: axi_lbuf_piece_data.poison,
          byte_mask: axi_lbuf_piece_data.byte_mask,
          data: axi_lbuf_piece_data.data & expand_mask(axi_lbuf_piece_data.byte_mask)
      };

  // Promise room in every bank
  // The next piece may go to either bank, so the ready flop is set only when
  // each bank's W queue will have a free entry after this edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpiece_ready_q <= 1'b0;
    end else begin
      wpiece_ready_q <= &bank_piece_room_next;
    end
  end

  assign lbuf_trk_wpiece_ready = wpiece_ready_q;

  // Fabric data

  line_data_t   rx_data_q;
  line_poison_t rx_poison_q;
  logic         fill_write;

  // Register the line for the command of the next cycle
  always_ff @(posedge clk) begin
    if (link_rx_dat_valid) begin
      rx_data_q   <= link_rx_dat_line.data;
      rx_poison_q <= link_rx_dat_line.poison;
    end
  end

  assign fill_write = trk_lbuf_fill.valid &&
      ((trk_lbuf_fill.mode == FILL_FULL) || (trk_lbuf_fill.mode == FILL_MERGE));

  assign fill_push_entry = '{
          idx: trk_lbuf_fill.idx,
          merge: (trk_lbuf_fill.mode == FILL_MERGE),
          poison: rx_poison_q | {WordsPerLine{trk_lbuf_fill.data_error}},
          data: rx_data_q
      };

  // DAT buffer space

  // A received line holds its DAT credits until its fill leaves a bank's
  // queue, so the mesh can never send more lines than the queues hold. A line
  // without a fill frees its credits in its command cycle. Fills queued when
  // the link resets belong to credits that the reset already took back, so
  // they free nothing.
  logic rx_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_q <= 1'b0;
    end else begin
      rx_valid_q <= link_rx_dat_valid && !link_reset;
    end
  end

  logic [NumBanks-1:0][FillCountWidth-1:0] fill_stale_q;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_fill_stale
    // Count the fills that the link reset left queued
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_stale_q[bank] <= '0;
      end else if (link_reset) begin
        fill_stale_q[bank] <= bank_fill_count[bank] +
            FillCountWidth'(bank_fill_push[bank]) - FillCountWidth'(bank_fill_pop[bank]);
      end else if (bank_fill_pop[bank] && (fill_stale_q[bank] != '0)) begin
        fill_stale_q[bank] <= fill_stale_q[bank] - 1'b1;
      end
    end

    assign lbuf_link_dat_free[bank] = bank_fill_pop[bank] && (fill_stale_q[bank] == '0) &&
        !link_reset;
  end

  assign lbuf_link_dat_free[NumBanks] = rx_valid_q && !fill_write && !link_reset;

  // Write-back requests

  logic        wb_hold_valid_q;
  trk_idx_t    wb_hold_idx_q;
  dat_header_t wb_hold_header_q;
  logic        wb_candidate_valid;
  trk_idx_t    wb_candidate_idx;
  dat_header_t wb_candidate_header;
  logic        wb_ready_q;
  logic        wb_accept;
  logic        wb_cancel;
  logic        wb_issue;
  logic        wb_pop;
  wb_count_t   wb_used_q;
  wb_count_t   wb_used_next;

  // Take the held request first
  // The ready flop is low while a request is held, so a new request and a held
  // one never compete.
  assign wb_accept = trk_lbuf_wb.valid && wb_ready_q && !link_reset;

  assign wb_candidate_valid = wb_hold_valid_q || wb_accept;
  assign wb_candidate_idx = wb_hold_valid_q ? wb_hold_idx_q : trk_lbuf_wb.idx;
  assign wb_candidate_header = wb_hold_valid_q ? wb_hold_header_q : trk_lbuf_wb.header;

  // Issue the read, or pass a cancel that needs none
  assign wb_cancel = (wb_candidate_header.opcode == DAT_WRITE_BACK_CANCEL);
  assign wb_issue = wb_candidate_valid && (wb_cancel || bank_wb_grant[wb_bank]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_hold_valid_q <= 1'b0;
    end else if (link_reset) begin
      wb_hold_valid_q <= 1'b0;
    end else begin
      wb_hold_valid_q <= wb_candidate_valid && !wb_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_accept) begin
      wb_hold_idx_q    <= trk_lbuf_wb.idx;
      wb_hold_header_q <= trk_lbuf_wb.header;
    end
  end

  // Count requests from acceptance until the link takes their line
  assign wb_used_next = wb_used_q + wb_count_t'(wb_accept) - wb_count_t'(wb_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_used_q <= '0;
    end else if (link_reset) begin
      wb_used_q <= '0;
    end else if (wb_accept || wb_pop) begin
      wb_used_q <= wb_used_next;
    end
  end

  // Accept only with room in the output queue
  // New write-backs also pause while a fill queue is half full, so that its
  // reads, which cannot be refused, catch up.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_ready_q <= 1'b0;
    end else if (link_reset) begin
      wb_ready_q <= 1'b0;
    end else begin
      wb_ready_q <= (32'(wb_used_next) < WriteBackQueueDepth) &&
          !(wb_candidate_valid && !wb_issue) && !(|bank_fill_crowded);
    end
  end

  assign lbuf_trk_wb_ready = wb_ready_q;

  // Banks

  assign piece_bank = bank_of(trk_lbuf_wpiece.idx);
  assign fill_bank = bank_of(trk_lbuf_fill.idx);
  assign snoop_bank = bank_of(snp_lbuf_read.idx);
  assign wb_bank = bank_of(wb_candidate_idx);
  assign atom_read_bank = bank_of(atom_lbuf_read.idx);
  assign data_read_bank = bank_of(rd_lbuf_read.idx);
  assign atom_write_bank = bank_of(atom_lbuf_write.idx);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    localparam bank_t Bank = bank_t'(bank);

    assign bank_piece_push[bank] = trk_lbuf_wpiece.valid && (piece_bank == Bank);
    assign bank_fill_push[bank] = fill_write && (fill_bank == Bank);
    assign bank_snoop_read[bank] = snp_lbuf_read.valid && (snoop_bank == Bank);
    assign bank_wb_read[bank] = wb_candidate_valid && !wb_cancel && (wb_bank == Bank);
    assign bank_atom_read[bank] = ports_open_q && atom_lbuf_read.valid && (atom_read_bank == Bank);
    assign bank_data_read[bank] = ports_open_q && rd_lbuf_read.valid && (data_read_bank == Bank);
    assign bank_atom_write[bank] = ports_open_q && atom_lbuf_write.valid &&
        (atom_write_bank == Bank);

    rim_lbuf_bank #(
        .UseMacros(UseMacros)
    ) u_bank (
        .clk              (clk),
        .rst_n            (rst_n),
        .piece_push_valid (bank_piece_push[bank]),
        .piece_push_entry (piece_push_entry),
        .piece_room_next  (bank_piece_room_next[bank]),
        .fill_push_valid  (bank_fill_push[bank]),
        .fill_push_entry  (fill_push_entry),
        .fill_crowded     (bank_fill_crowded[bank]),
        .fill_pop_out     (bank_fill_pop[bank]),
        .fill_count_out   (bank_fill_count[bank]),
        .fill_done_out    (lbuf_trk_fill_done[bank]),
        .snoop_read_valid (bank_snoop_read[bank]),
        .snoop_read_idx   (snp_lbuf_read.idx),
        .snoop_read_hazard(bank_snoop_hazard[bank]),
        .wb_read_valid    (bank_wb_read[bank]),
        .wb_read_idx      (wb_candidate_idx),
        .wb_read_grant    (bank_wb_grant[bank]),
        .atom_read_valid  (bank_atom_read[bank]),
        .atom_read_idx    (atom_lbuf_read.idx),
        .atom_read_ready  (bank_atom_read_ready[bank]),
        .data_read_valid  (bank_data_read[bank]),
        .data_read_idx    (rd_lbuf_read.idx),
        .data_read_ready  (bank_data_read_ready[bank]),
        .atom_write_valid (bank_atom_write[bank]),
        .atom_write_idx   (atom_lbuf_write.idx),
        .atom_write_poison(atom_lbuf_write.poison),
        .atom_write_data  (atom_lbuf_write.data),
        .atom_write_ready (bank_atom_write_ready[bank]),
        .read_result      (bank_result[bank]),
        .ecc_result       (bank_ecc[bank])
    );
  end

  assign lbuf_atom_read_ready = ports_open_q && bank_atom_read_ready[atom_read_bank];
  assign lbuf_rd_read_ready = ports_open_q && bank_data_read_ready[data_read_bank];
  assign lbuf_atom_write_ready = ports_open_q && bank_atom_write_ready[atom_write_bank];

  // Read stage

  logic        snoop_valid_s1_q;
  bank_t       snoop_bank_s1_q;
  dat_header_t snoop_header_s1_q;
  logic        wb_valid_s1_q;
  logic        wb_cancel_s1_q;
  bank_t       wb_bank_s1_q;
  dat_header_t wb_header_s1_q;
  logic        atom_valid_s1_q;
  bank_t       atom_bank_s1_q;
  logic        data_valid_s1_q;
  bank_t       data_bank_s1_q;
  logic        atom_read_fire;
  logic        data_read_fire;

  assign atom_read_fire = atom_lbuf_read.valid && lbuf_atom_read_ready;
  assign data_read_fire = rd_lbuf_read.valid && lbuf_rd_read_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_valid_s1_q <= 1'b0;
      wb_valid_s1_q    <= 1'b0;
      atom_valid_s1_q  <= 1'b0;
      data_valid_s1_q  <= 1'b0;
    end else begin
      snoop_valid_s1_q <= snp_lbuf_read.valid && !link_reset;
      wb_valid_s1_q    <= wb_issue && !link_reset;
      atom_valid_s1_q  <= atom_read_fire;
      data_valid_s1_q  <= data_read_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (snp_lbuf_read.valid) begin
      snoop_bank_s1_q   <= snoop_bank;
      snoop_header_s1_q <= snp_lbuf_read.header;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_issue) begin
      wb_cancel_s1_q <= wb_cancel;
      wb_bank_s1_q   <= wb_bank;
      wb_header_s1_q <= wb_candidate_header;
    end
  end

  always_ff @(posedge clk) begin
    if (atom_read_fire) begin
      atom_bank_s1_q <= atom_read_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (data_read_fire) begin
      data_bank_s1_q <= data_read_bank;
    end
  end

  // Snoop data queue

  dat_line_t                       snoop_line;
  logic                            snoop_push_ready;
  logic      [SnoopCountWidth-1:0] snoop_count;
  dat_line_t                       snoop_entry      [SnoopQueueDepth];
  logic      [SnoopQueueDepth-1:0] snoop_occupied;
  logic      [SnoopQueueDepth-1:0] snoop_live;
  logic                            snoop_pop;

  // Snoop data carries no byte mask
  assign snoop_line = '{
          header: snoop_header_s1_q,
          byte_mask: '0,
          poison: bank_result[snoop_bank_s1_q].poison,
          data: bank_result[snoop_bank_s1_q].data
      };

  // Empty the queue at the link reset
  // Its lines answer snoops of the link session that the reset ends.
  assign snoop_pop = lbuf_link_snp_valid && link_lbuf_snp_ready;
  assign snoop_push_ready = (32'(snoop_count) < SnoopQueueDepth) || snoop_pop;

  rim_lbuf_queue #(
      .T    (dat_line_t),
      .Depth(SnoopQueueDepth)
  ) u_snoop_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid_in(snoop_valid_s1_q),
      .push_data_in (snoop_line),
      .pop_in       (snoop_pop),
      .kill_in      ('0),
      .clear_in     (link_reset),
      .entry_out    (snoop_entry),
      .occupied_out (snoop_occupied),
      .live_out     (snoop_live),
      .count_out    (snoop_count)
  );

  assign lbuf_link_snp_valid = snoop_occupied[0];
  assign lbuf_link_snp_dat   = snoop_entry[0];

  // Write-back data queue

  dat_line_t                           wb_line;
  logic                                wb_push_ready;
  logic      [WriteBackCountWidth-1:0] wb_count;
  dat_line_t                           wb_entry      [WriteBackQueueDepth];
  logic      [WriteBackQueueDepth-1:0] wb_occupied;
  logic      [WriteBackQueueDepth-1:0] wb_live;

  // Build the outgoing line
  // A cancelled write-back reads no row and goes out as zeros. Only WritePtl
  // data carries the byte mask, and it carries the W poison, because the home
  // merges only the piece's bytes.
  always_comb begin
    wb_line.header = wb_header_s1_q;
    wb_line.byte_mask = '0;
    wb_line.poison = '0;
    wb_line.data = '0;
    if (!wb_cancel_s1_q) begin
      wb_line.poison = bank_result[wb_bank_s1_q].poison;
      wb_line.data   = bank_result[wb_bank_s1_q].data;
      if (wb_header_s1_q.opcode == DAT_WRITE_PTL) begin
        wb_line.byte_mask = bank_result[wb_bank_s1_q].byte_mask;
        wb_line.poison = bank_result[wb_bank_s1_q].w_poison;
      end
    end
  end

  // Empty the queue at the link reset, as for snoop data
  assign wb_pop = lbuf_link_wb_valid && link_lbuf_wb_ready;
  assign wb_push_ready = (32'(wb_count) < WriteBackQueueDepth) || wb_pop;

  rim_lbuf_queue #(
      .T    (dat_line_t),
      .Depth(WriteBackQueueDepth)
  ) u_wb_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid_in(wb_valid_s1_q),
      .push_data_in (wb_line),
      .pop_in       (wb_pop),
      .kill_in      ('0),
      .clear_in     (link_reset),
      .entry_out    (wb_entry),
      .occupied_out (wb_occupied),
      .live_out     (wb_live),
      .count_out    (wb_count)
  );

  assign lbuf_link_wb_valid = wb_occupied[0];
  assign lbuf_link_wb_dat = wb_entry[0];

  // Hold the link drain open for accepted lines
  // A tracker counts its write-back as sent once this unit accepts it, so the
  // drain must also wait for the line to leave here.
  assign lbuf_link_dat_pending = (wb_used_q != '0) || snoop_valid_s1_q || (snoop_count != '0);

  // Atomic and R data

  // Return the row two cycles after the read is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lbuf_atom_data_valid <= 1'b0;
      lbuf_rd_data_valid   <= 1'b0;
    end else begin
      lbuf_atom_data_valid <= atom_valid_s1_q;
      lbuf_rd_data_valid   <= data_valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (atom_valid_s1_q) begin
      lbuf_atom_data_idx <= bank_result[atom_bank_s1_q].idx;
      lbuf_atom_data <= '{
          poison: bank_result[atom_bank_s1_q].poison,
          data: bank_result[atom_bank_s1_q].data
      };
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid_s1_q) begin
      lbuf_rd_data_idx <= bank_result[data_bank_s1_q].idx;
      lbuf_rd_data <= '{
          poison: bank_result[data_bank_s1_q].poison,
          data: bank_result[data_bank_s1_q].data
      };
    end
  end

  // ECC counts and log events

  logic        [NumBanks-1:0]                              uncorrectable_push_ready;
  logic        [NumBanks-1:0]                              uncorrectable_dropped;
  logic        [NumBanks-1:0]                              uncorrectable_valid;
  logic        [NumBanks-1:0]                              uncorrectable_pop;
  trk_idx_t    [NumBanks-1:0]                              uncorrectable_idx;
  logic        [NumBanks-1:0][UncorrectableCountWidth-1:0] uncorrectable_count;
  logic                                                    uncorrectable_any;
  trk_idx_t                                                uncorrectable_head_idx;
  ecc_counts_t                                             ecc_counts;

  // Queue uncorrectable errors per bank
  // They are logged with their tracker, so each keeps its index. A full queue
  // takes no push even in a cycle that pops, and the event is then dropped
  // and reported with the counts.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_uncorrectable
    rim_fifo #(
        .T    (trk_idx_t),
        .Depth(UncorrectableQueueDepth)
    ) u_uncorrectable_queue (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear_in      (1'b0),
        .push_valid_in (bank_ecc[bank].uncorrectable),
        .push_ready_out(uncorrectable_push_ready[bank]),
        .push_data_in  (bank_ecc[bank].idx),
        .pop_valid_out (uncorrectable_valid[bank]),
        .pop_ready_in  (uncorrectable_pop[bank]),
        .pop_data_out  (uncorrectable_idx[bank]),
        .count_out     (uncorrectable_count[bank])
    );

    assign uncorrectable_dropped[bank] = bank_ecc[bank].uncorrectable && !uncorrectable_push_ready[bank];
  end

  // Count this cycle's row reads by kind
  always_comb begin
    ecc_counts = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      ecc_counts.corrected = ecc_counts.corrected + ecc_count_t'(bank_ecc[bank].corrected);
      ecc_counts.uncorrected = ecc_counts.uncorrected + ecc_count_t'(bank_ecc[bank].uncorrectable);
      ecc_counts.dropped = ecc_counts.dropped + ecc_count_t'(uncorrectable_dropped[bank]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lbuf_ras_ecc_counts <= '0;
    end else begin
      lbuf_ras_ecc_counts <= ecc_counts;
    end
  end

  // Take the banks' uncorrectable errors in turn
  bank_t uncorrectable_turn_q;

  always_comb begin
    uncorrectable_pop = '0;
    uncorrectable_any = 1'b0;
    uncorrectable_head_idx = '0;
    for (int unsigned offset = 0; offset < NumBanks; offset++) begin
      bank_t bank;
      bank = (uncorrectable_turn_q + bank_t'(offset)) & BankSelectMask;
      if (uncorrectable_valid[bank] && !uncorrectable_any) begin
        uncorrectable_pop[bank] = 1'b1;
        uncorrectable_any = 1'b1;
        uncorrectable_head_idx = uncorrectable_idx[bank];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncorrectable_turn_q <= '0;
    end else if (uncorrectable_any) begin
      uncorrectable_turn_q <= (uncorrectable_turn_q + 1'b1) & BankSelectMask;
    end
  end

  // Send one log event per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lbuf_ras_error <= '0;
    end else if (uncorrectable_any) begin
      lbuf_ras_error <= '{
          valid: 1'b1,
          code: ERR_ECC_UNCORRECTED,
          stream: '0,
          idx: uncorrectable_head_idx,
          line_addr: '0
      };
    end else begin
      lbuf_ras_error <= '0;
    end
  end

  // Unused

  // The header and byte mask of fabric data belong to rim_trk and rim_rd. The
  // queue counts, push readies, hazards and result kinds are for the checker,
  // and the output queues are read only at their heads.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_signals;
  assign unused_signals = ^{
          link_rx_dat_line.header,
          link_rx_dat_line.byte_mask,
          snoop_push_ready,
          snoop_count,
          snoop_live,
          snoop_occupied[SnoopQueueDepth-1:1],
          wb_push_ready,
          wb_count,
          wb_live,
          wb_occupied[WriteBackQueueDepth-1:1],
          uncorrectable_count,
          bank_snoop_hazard,
          bank_result
      };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
