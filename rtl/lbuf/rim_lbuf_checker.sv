// Line buffer checker

module rim_lbuf_checker
  import rim_pkg::*;
  import rim_lbuf_pkg::*;
#(
    localparam int unsigned WriteBackCountWidth = $clog2(WriteBackQueueDepth + 1),
    localparam int unsigned SnoopCountWidth = $clog2(SnoopQueueDepth + 1),
    localparam int unsigned UncorrectableCountWidth = $clog2(UncorrectableQueueDepth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic lbuf_trk_wpiece_ready,
    input logic trk_lbuf_wpiece_valid,
    input logic link_rx_dat_valid,
    input logic link_reset,
    input logic [NumBanks:0] lbuf_link_dat_free,
    input logic trk_lbuf_fill_valid,
    input fill_mode_e trk_lbuf_fill_mode,
    input lbuf_read_t atom_lbuf_read,
    input logic lbuf_atom_read_ready,
    input logic lbuf_atom_data_valid,
    input trk_idx_t lbuf_atom_data_idx,
    input lbuf_write_t atom_lbuf_write,
    input logic lbuf_atom_write_ready,
    input logic snp_lbuf_read_valid,
    input logic lbuf_link_snp_valid,
    input dat_line_t lbuf_link_snp_dat,
    input logic link_lbuf_snp_ready,
    input lbuf_dat_read_t trk_lbuf_wb,
    input logic lbuf_trk_wb_ready,
    input logic lbuf_link_wb_valid,
    input dat_line_t lbuf_link_wb_dat,
    input logic link_lbuf_wb_ready,
    input lbuf_read_t rd_lbuf_read,
    input logic lbuf_rd_read_ready,
    input logic lbuf_rd_data_valid,
    input trk_idx_t lbuf_rd_data_idx,
    input ecc_counts_t lbuf_ras_ecc_counts,
    input logic lbuf_ras_error_valid,
    input err_code_e lbuf_ras_error_code,
    input logic snoop_valid_s1_q,
    input logic snoop_push_ready,
    input logic [SnoopCountWidth-1:0] snoop_count,
    input logic wb_hold_valid_q,
    input logic wb_valid_s1_q,
    input logic wb_push_ready,
    input logic [WriteBackCountWidth-1:0] wb_count,
    input logic [WriteBackCountWidth-1:0] wb_used_q,
    input logic [NumBanks-1:0] uncorrectable_push_ready,
    input logic [NumBanks-1:0] uncorrectable_valid,
    input logic [NumBanks-1:0][UncorrectableCountWidth-1:0] uncorrectable_count,
    input ecc_result_t [NumBanks-1:0] bank_ecc,
    input read_result_t [NumBanks-1:0] bank_result,
    input bank_t snoop_bank_s1_q,
    input bank_t wb_bank_s1_q,
    input logic wb_cancel_s1_q,
    input logic atom_valid_s1_q,
    input bank_t atom_bank_s1_q,
    input logic data_valid_s1_q,
    input bank_t data_bank_s1_q
);

  logic wb_accept;
  logic atom_read_fire;
  logic data_read_fire;

  assign wb_accept = trk_lbuf_wb.valid && lbuf_trk_wb_ready;
  assign atom_read_fire = atom_lbuf_read.valid && lbuf_atom_read_ready;
  assign data_read_fire = rd_lbuf_read.valid && lbuf_rd_read_ready;

  // These assertions sample the reset level at the clock on purpose, and the
  // linter would report that as a synchronous use of an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // Controls known
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        trk_lbuf_wpiece_valid,
        link_rx_dat_valid,
        trk_lbuf_fill_valid,
        atom_lbuf_read.valid,
        atom_lbuf_write.valid,
        snp_lbuf_read_valid,
        trk_lbuf_wb.valid,
        rd_lbuf_read.valid,
        link_lbuf_snp_ready,
        link_lbuf_wb_ready
      }
  ))
  else $error("rim_lbuf: unknown input control");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        lbuf_trk_wpiece_ready,
        lbuf_atom_read_ready,
        lbuf_atom_data_valid,
        lbuf_atom_write_ready,
        lbuf_link_snp_valid,
        lbuf_trk_wb_ready,
        lbuf_link_wb_valid,
        lbuf_rd_read_ready,
        lbuf_rd_data_valid,
        lbuf_ras_ecc_counts,
        lbuf_ras_error_valid
      }
  ))
  else $error("rim_lbuf: unknown output control");

  // W pieces come only with room
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_lbuf_wpiece_valid |-> lbuf_trk_wpiece_ready)
  else $error("rim_lbuf: W piece presented while lbuf_trk_wpiece_ready is low");

  // Fill command follows its line by one cycle
  assert property (@(posedge clk) disable iff (!rst_n) trk_lbuf_fill_valid |-> $past(
      link_rx_dat_valid
  ))
  else $error("rim_lbuf: fill command without fabric data in the cycle before");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_lbuf_fill_valid |-> trk_lbuf_fill_mode != 2'd3)
  else $error("rim_lbuf: fill command with an undefined mode");

  // Request handshakes hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_lbuf_wb.valid && !lbuf_trk_wb_ready |=> trk_lbuf_wb.valid && $stable(
      trk_lbuf_wb
  ))
  else $error("rim_lbuf: write-back request dropped or changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      atom_lbuf_read.valid && !lbuf_atom_read_ready |=> atom_lbuf_read.valid && $stable(
      atom_lbuf_read
  ))
  else $error("rim_lbuf: atomic read dropped or changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_lbuf_read.valid && !lbuf_rd_read_ready |=> rd_lbuf_read.valid && $stable(
      rd_lbuf_read
  ))
  else $error("rim_lbuf: R data read dropped or changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      atom_lbuf_write.valid && !lbuf_atom_write_ready |=> atom_lbuf_write.valid && $stable(
      atom_lbuf_write
  ))
  else $error("rim_lbuf: atomic write dropped or changed while waiting");

  // Output handshakes hold until taken
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      lbuf_link_snp_valid && !link_lbuf_snp_ready |=> lbuf_link_snp_valid && $stable(
      lbuf_link_snp_dat
  ))
  else $error("rim_lbuf: snoop data dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      lbuf_link_wb_valid && !link_lbuf_wb_ready |=> lbuf_link_wb_valid && $stable(
      lbuf_link_wb_dat
  ))
  else $error("rim_lbuf: write-back data dropped or changed while stalled");

  // Snoop data queue
  assert property (@(posedge clk) disable iff (!rst_n) snoop_valid_s1_q |-> snoop_push_ready)
  else $error("rim_lbuf: snoop data queue overflow, a snoop line was lost");

  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      snp_lbuf_read_valid |=> snoop_valid_s1_q && bank_result[snoop_bank_s1_q].valid &&
      bank_result[snoop_bank_s1_q].kind == READ_SNOOP)
  else $error("rim_lbuf: snoop read not performed in its cycle");

  // Snoop data within its budget
  // With nothing queued ahead, the line is offered two cycles after the read.
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      snp_lbuf_read_valid && snoop_count == '0 && !snoop_valid_s1_q |-> ##2 lbuf_link_snp_valid)
  else $error("rim_lbuf: snoop data late");

  // Write-back accounting
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid_s1_q |-> wb_push_ready)
  else $error("rim_lbuf: write-back queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(wb_used_q) == 32'(wb_hold_valid_q) +
      32'(wb_valid_s1_q) + 32'(wb_count))
  else $error("rim_lbuf: write-back slot count disagrees with the requests held");

  assert property (@(posedge clk) disable iff (!rst_n)
      lbuf_trk_wb_ready |-> 32'(wb_used_q) < WriteBackQueueDepth && !wb_hold_valid_q)
  else $error("rim_lbuf: write-back ready without room");

  assert property (@(posedge clk) disable iff (!rst_n)
      wb_valid_s1_q && !wb_cancel_s1_q |-> bank_result[wb_bank_s1_q].valid &&
      bank_result[wb_bank_s1_q].kind == READ_WRITE_BACK)
  else $error("rim_lbuf: write-back data taken from the wrong read");

  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      wb_accept |-> ##[0:$] lbuf_link_wb_valid)
  else $error("rim_lbuf: accepted write-back never offered");

  // Atomic and R data come back in two cycles
  assert property (@(posedge clk) disable iff (!rst_n) atom_read_fire |-> ##2
      lbuf_atom_data_valid && lbuf_atom_data_idx == $past(
      atom_lbuf_read.idx, 2
  ))
  else $error("rim_lbuf: atomic read data missing or for another row");

  assert property (@(posedge clk) disable iff (!rst_n) data_read_fire |-> ##2
      lbuf_rd_data_valid && lbuf_rd_data_idx == $past(
      rd_lbuf_read.idx, 2
  ))
  else $error("rim_lbuf: R data missing or for another row");

  assert property (@(posedge clk) disable iff (!rst_n) lbuf_atom_data_valid |-> $past(
      atom_read_fire, 2
  ))
  else $error("rim_lbuf: atomic read data without a read");

  assert property (@(posedge clk) disable iff (!rst_n) lbuf_rd_data_valid |-> $past(
      data_read_fire, 2
  ))
  else $error("rim_lbuf: R data without a read");

  assert property (@(posedge clk) disable iff (!rst_n)
      atom_valid_s1_q |-> bank_result[atom_bank_s1_q].kind == READ_ATOMIC)
  else $error("rim_lbuf: atomic data taken from the wrong read");

  assert property (@(posedge clk) disable iff (!rst_n)
      data_valid_s1_q |-> bank_result[data_bank_s1_q].kind == READ_DATA)
  else $error("rim_lbuf: R data taken from the wrong read");

  // ECC counts
  int unsigned corrected_found;
  int unsigned uncorrected_found;
  int unsigned uncorrected_dropped;
  int unsigned uncorrected_queued;

  always_comb begin
    corrected_found = 0;
    uncorrected_found = 0;
    uncorrected_dropped = 0;
    uncorrected_queued = 0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      corrected_found += 32'(bank_ecc[bank].corrected);
      uncorrected_found += 32'(bank_ecc[bank].uncorrectable);
      uncorrected_dropped += 32'(bank_ecc[bank].uncorrectable && !uncorrectable_push_ready[bank]);
      uncorrected_queued += 32'(uncorrectable_count[bank]);
    end
  end

  // A one-bank build's counts are one bit wide and cannot pass the bound, so
  // the comparison is constant there.
  /* verilator lint_off CMPCONST */
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(lbuf_ras_ecc_counts.corrected) <= NumBanks &&
      32'(lbuf_ras_ecc_counts.uncorrected) <= NumBanks &&
      lbuf_ras_ecc_counts.dropped <= lbuf_ras_ecc_counts.uncorrected)
  else $error("rim_lbuf: ECC count above the number of banks or dropped above uncorrected");
  /* verilator lint_on CMPCONST */

  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=>
      32'(lbuf_ras_ecc_counts.corrected) == $past(
      corrected_found
  ))
  else $error("rim_lbuf: corrected count differs from the reads that found one");

  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=>
      32'(lbuf_ras_ecc_counts.uncorrected) == $past(
      uncorrected_found
  ))
  else $error("rim_lbuf: uncorrected count differs from the reads that found one");

  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=>
      32'(lbuf_ras_ecc_counts.dropped) == $past(
      uncorrected_dropped
  ))
  else $error("rim_lbuf: dropped count differs from the events that found a full queue");

  // Uncorrectable log events
  assert property (@(posedge clk) disable iff (!rst_n) lbuf_ras_error_valid |->
      lbuf_ras_error_code == ERR_ECC_UNCORRECTED)
  else $error("rim_lbuf: log event with a code other than ERR_ECC_UNCORRECTED");

  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> lbuf_ras_error_valid == $past(
      |uncorrectable_valid
  ))
  else $error("rim_lbuf: a queued uncorrectable event was not sent in its turn");

  // Nothing lost
  // Every uncorrectable read counted so far is queued, sent or reported as
  // dropped. Counts and the queues change at the same edge, and an event
  // leaves the queue one edge before it reaches rim_ras.
  longint unsigned uncorrected_counted_q;
  longint unsigned dropped_counted_q;
  longint unsigned events_sent_q;
  longint unsigned uncorrected_counted;
  longint unsigned dropped_counted;
  longint unsigned events_sent;

  assign uncorrected_counted = uncorrected_counted_q + 64'(lbuf_ras_ecc_counts.uncorrected);
  assign dropped_counted = dropped_counted_q + 64'(lbuf_ras_ecc_counts.dropped);
  assign events_sent = events_sent_q + 64'(lbuf_ras_error_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncorrected_counted_q <= 0;
      dropped_counted_q <= 0;
      events_sent_q <= 0;
    end else begin
      uncorrected_counted_q <= uncorrected_counted;
      dropped_counted_q <= dropped_counted;
      events_sent_q <= events_sent;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      uncorrected_counted == dropped_counted + events_sent + 64'(uncorrected_queued))
  else
    $error(
        "rim_lbuf: uncorrectable event lost, %0d counted, %0d dropped, %0d sent, %0d queued",
        uncorrected_counted,
        dropped_counted,
        events_sent,
        uncorrected_queued
    );

  // Link reset
  // The reset empties both output queues, and fills queued across it free
  // no DAT credits, so the lines holding credits start again from zero.
  assert property (@(posedge clk) disable iff (!rst_n)
      link_reset |=> !lbuf_link_snp_valid && !lbuf_link_wb_valid && !snoop_valid_s1_q &&
      !wb_valid_s1_q && !wb_hold_valid_q && wb_used_q == '0)
  else $error("rim_lbuf: snoop or write-back data kept across a link reset");

  localparam int unsigned LinesHeldLimit = DatRxDepth / BeatsPerLine;

  int unsigned lines_held_q;
  int unsigned lines_freed;

  always_comb begin
    lines_freed = 0;
    for (int i = 0; i <= NumBanks; i++) begin
      lines_freed += 32'(lbuf_link_dat_free[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_held_q <= 0;
    end else if (link_reset) begin
      lines_held_q <= 0;
    end else begin
      lines_held_q <= lines_held_q + 32'(link_rx_dat_valid) - lines_freed;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      lines_freed <= lines_held_q + 32'(link_rx_dat_valid))
  else $error("rim_lbuf: DAT credits freed for a line never received");

  assert property (@(posedge clk) disable iff (!rst_n) lines_held_q <= LinesHeldLimit)
  else $error("rim_lbuf: more fabric lines held than the DAT credits allow");

  assert property (@(posedge clk) disable iff (!rst_n) lbuf_link_dat_free[NumBanks] |-> $past(
      link_rx_dat_valid
  ) && !(trk_lbuf_fill_valid && trk_lbuf_fill_mode inside {FILL_FULL, FILL_MERGE}))
  else $error("rim_lbuf: DAT credits of a line freed while its fill is queued");

  cover property (@(posedge clk) disable iff (!rst_n) lines_held_q == LinesHeldLimit);
  cover property (@(posedge clk) disable iff (!rst_n) link_reset && lbuf_link_wb_valid);

  // Coverage
  cover property (@(posedge clk) disable iff (!rst_n) lbuf_link_snp_valid && !link_lbuf_snp_ready);
  cover property (@(posedge clk) disable iff (!rst_n) snoop_count == SnoopCountWidth'(SnoopQueueDepth));
  cover property (@(posedge clk) disable iff (!rst_n) trk_lbuf_wb.valid && !lbuf_trk_wb_ready);
  cover property (@(posedge clk) disable iff (!rst_n) wb_hold_valid_q);
  cover property (@(posedge clk) disable iff (!rst_n) atom_lbuf_read.valid && !lbuf_atom_read_ready);
  cover property (@(posedge clk) disable iff (!rst_n) rd_lbuf_read.valid && !lbuf_rd_read_ready);
  cover property (@(posedge clk) disable iff (!rst_n) !lbuf_trk_wpiece_ready);
  cover property (@(posedge clk) disable iff (!rst_n) lbuf_ras_error_valid);
  cover property (@(posedge clk) disable iff (!rst_n)
      lbuf_ras_ecc_counts.corrected != '0 && lbuf_ras_ecc_counts.uncorrected != '0);
  cover property (@(posedge clk) disable iff (!rst_n) lbuf_ras_ecc_counts.dropped != '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind rim_lbuf rim_lbuf_checker u_rim_lbuf_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .lbuf_trk_wpiece_ready   (lbuf_trk_wpiece_ready),
    .trk_lbuf_wpiece_valid   (trk_lbuf_wpiece.valid),
    .link_rx_dat_valid       (link_rx_dat_valid),
    .link_reset              (link_reset),
    .lbuf_link_dat_free      (lbuf_link_dat_free),
    .trk_lbuf_fill_valid     (trk_lbuf_fill.valid),
    .trk_lbuf_fill_mode      (trk_lbuf_fill.mode),
    .atom_lbuf_read          (atom_lbuf_read),
    .lbuf_atom_read_ready    (lbuf_atom_read_ready),
    .lbuf_atom_data_valid    (lbuf_atom_data_valid),
    .lbuf_atom_data_idx      (lbuf_atom_data_idx),
    .atom_lbuf_write         (atom_lbuf_write),
    .lbuf_atom_write_ready   (lbuf_atom_write_ready),
    .snp_lbuf_read_valid     (snp_lbuf_read.valid),
    .lbuf_link_snp_valid     (lbuf_link_snp_valid),
    .lbuf_link_snp_dat       (lbuf_link_snp_dat),
    .link_lbuf_snp_ready     (link_lbuf_snp_ready),
    .trk_lbuf_wb             (trk_lbuf_wb),
    .lbuf_trk_wb_ready       (lbuf_trk_wb_ready),
    .lbuf_link_wb_valid      (lbuf_link_wb_valid),
    .lbuf_link_wb_dat        (lbuf_link_wb_dat),
    .link_lbuf_wb_ready      (link_lbuf_wb_ready),
    .rd_lbuf_read            (rd_lbuf_read),
    .lbuf_rd_read_ready      (lbuf_rd_read_ready),
    .lbuf_rd_data_valid      (lbuf_rd_data_valid),
    .lbuf_rd_data_idx        (lbuf_rd_data_idx),
    .lbuf_ras_ecc_counts     (lbuf_ras_ecc_counts),
    .lbuf_ras_error_valid    (lbuf_ras_error.valid),
    .lbuf_ras_error_code     (lbuf_ras_error.code),
    .snoop_valid_s1_q        (snoop_valid_s1_q),
    .snoop_push_ready        (snoop_push_ready),
    .snoop_count             (snoop_count),
    .wb_hold_valid_q         (wb_hold_valid_q),
    .wb_valid_s1_q           (wb_valid_s1_q),
    .wb_push_ready           (wb_push_ready),
    .wb_count                (wb_count),
    .wb_used_q               (wb_used_q),
    .uncorrectable_push_ready(uncorrectable_push_ready),
    .uncorrectable_valid     (uncorrectable_valid),
    .uncorrectable_count     (uncorrectable_count),
    .bank_ecc                (bank_ecc),
    .bank_result             (bank_result),
    .snoop_bank_s1_q         (snoop_bank_s1_q),
    .wb_bank_s1_q            (wb_bank_s1_q),
    .wb_cancel_s1_q          (wb_cancel_s1_q),
    .atom_valid_s1_q         (atom_valid_s1_q),
    .atom_bank_s1_q          (atom_bank_s1_q),
    .data_valid_s1_q         (data_valid_s1_q),
    .data_bank_s1_q          (data_bank_s1_q)
);
