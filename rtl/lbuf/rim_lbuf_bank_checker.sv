// Line buffer bank checker

module rim_lbuf_bank_checker
  import rim_pkg::*;
  import rim_lbuf_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             piece_push_valid,
    input logic             fill_push_valid,
    input trk_idx_t         fill_push_idx,
    input logic             snoop_read_valid,
    input logic             snoop_read_hazard,
    input logic             wb_read_valid,
    input logic             wb_read_grant,
    input logic             atom_read_valid,
    input logic             atom_read_ready,
    input logic             data_read_valid,
    input logic             data_read_ready,
    input logic             atom_write_valid,
    input logic             atom_write_ready,
    input logic             fill_issue,
    input logic             fill_merge_issue,
    input logic             fill_merge_first,
    input logic             fill_s1_merge,
    input logic             fill_head_dead,
    input logic             atom_read_take,
    input logic             data_read_take,
    input logic             atom_write_take,
    input trk_idx_t         atom_write_idx,
    input logic             piece_write,
    input logic             piece_urgent,
    input logic             fill_s1_valid_q,
    input logic             fill_s2_valid_q,
    input trk_idx_t         fill_s2_idx_q,
    input read_kind_e       read_kind_q,
    input logic             ram_wr_enable,
    input trk_idx_t         ram_wr_idx,
    input logic             ram_rd_enable,
    input logic       [1:0] ecc_flags
);

  // These assertions sample the reset level at the clock on purpose, and the
  // linter would report that as a synchronous use of an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // Controls known
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        piece_push_valid,
        fill_push_valid,
        snoop_read_valid,
        wb_read_valid,
        atom_read_valid,
        data_read_valid,
        atom_write_valid,
        ram_wr_enable,
        ram_rd_enable
      }
  ))
  else $error("rim_lbuf_bank: unknown control");

  // Snoop data comes from a complete row
  // A snoop cannot wait, so a row with a W piece or fill still queued would
  // be sent without it. The tracker supplies only rows whose writes are done.
  assert property (@(posedge clk) disable iff (!rst_n) !snoop_read_hazard)
  else $error("rim_lbuf_bank: snoop read of a row with a write still pending");

  // One user per port
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {snoop_read_valid, wb_read_grant, fill_merge_issue, atom_read_take, data_read_take}
  ))
  else $error("rim_lbuf_bank: two reads granted in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {fill_s2_valid_q, atom_write_take, piece_write}
  ))
  else $error("rim_lbuf_bank: two writes granted in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) ram_rd_enable == (snoop_read_valid ||
      wb_read_grant || fill_merge_issue || atom_read_take || data_read_take))
  else $error("rim_lbuf_bank: read enable without a granted read");

  // Grants only to requests
  assert property (@(posedge clk) disable iff (!rst_n) wb_read_grant |-> wb_read_valid)
  else $error("rim_lbuf_bank: write-back read granted without a request");

  // Fixed read priority
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_merge_first && !snoop_read_valid |-> fill_merge_issue)
  else $error("rim_lbuf_bank: crowded fill queue lost the read port to a lower rank");

  assert property (@(posedge clk) disable iff (!rst_n)
      atom_read_valid && atom_read_ready |-> !data_read_take)
  else $error("rim_lbuf_bank: R data read taken over an atomic read");

  assert property (@(posedge clk) disable iff (!rst_n)
      snoop_read_valid |-> !atom_read_ready && !data_read_ready && !wb_read_grant)
  else $error("rim_lbuf_bank: a read ranked below snoop data was offered the port");

  // Fixed write priority
  assert property (@(posedge clk) disable iff (!rst_n) fill_s2_valid_q |-> ram_wr_enable &&
      ram_wr_idx == fill_s2_idx_q && !atom_write_take)
  else $error("rim_lbuf_bank: merged fill lost its write cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      piece_urgent && !fill_s2_valid_q |-> piece_write)
  else $error("rim_lbuf_bank: W piece needed by a waiting access was not written");

  assert property (@(posedge clk) disable iff (!rst_n)
      piece_urgent && fill_s2_valid_q |-> !fill_issue)
  else $error("rim_lbuf_bank: fill issued while a needed W piece waits for the write port");

  // Atomic write against a later fill
  // A fill of the row queued while an atomic write waits is newer than the
  // write, so the write must not reach the row after it.
  logic atom_write_overtaken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atom_write_overtaken_q <= 1'b0;
    end else begin
      atom_write_overtaken_q <= atom_write_valid && !atom_write_ready &&
          (atom_write_overtaken_q || (fill_push_valid && (fill_push_idx == atom_write_idx)));
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) atom_write_overtaken_q |-> !atom_write_take)
  else $error("rim_lbuf_bank: atomic write stored after a later fill of its row");

  // Fill pipeline
  assert property (@(posedge clk) disable iff (!rst_n)
      (fill_s1_valid_q && fill_s1_merge) == (read_kind_q == READ_FILL))
  else $error("rim_lbuf_bank: fill stage and read stage disagree");

  assert property (@(posedge clk) disable iff (!rst_n) fill_issue |=> fill_s1_valid_q ##1
      fill_s2_valid_q)
  else $error("rim_lbuf_bank: fill left its pipeline");

  assert property (@(posedge clk) disable iff (!rst_n) fill_merge_issue |-> fill_issue)
  else $error("rim_lbuf_bank: merging read without a fill issue");

  assert property (@(posedge clk) disable iff (!rst_n) (|ecc_flags) |-> read_kind_q != READ_NONE)
  else $error("rim_lbuf_bank: ECC result without a read");

  // Coverage
  cover property (@(posedge clk) disable iff (!rst_n) fill_merge_issue);
  cover property (@(posedge clk) disable iff (!rst_n) fill_head_dead);
  cover property (@(posedge clk) disable iff (!rst_n) fill_merge_first && wb_read_valid);
  cover property (@(posedge clk) disable iff (!rst_n) piece_urgent);
  cover property (@(posedge clk) disable iff (!rst_n) wb_read_valid && !wb_read_grant);
  cover property (@(posedge clk) disable iff (!rst_n) atom_write_valid && !atom_write_ready);
  cover property (@(posedge clk) disable iff (!rst_n) atom_write_overtaken_q && atom_write_valid);
  cover property (@(posedge clk) disable iff (!rst_n) snoop_read_valid && fill_s2_valid_q);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind rim_lbuf_bank rim_lbuf_bank_checker u_rim_lbuf_bank_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .piece_push_valid (piece_push_valid),
    .fill_push_valid  (fill_push_valid),
    .fill_push_idx    (fill_push_entry.idx),
    .snoop_read_valid (snoop_read_valid),
    .snoop_read_hazard(snoop_read_hazard),
    .wb_read_valid    (wb_read_valid),
    .wb_read_grant    (wb_read_grant),
    .atom_read_valid  (atom_read_valid),
    .atom_read_ready  (atom_read_ready),
    .data_read_valid  (data_read_valid),
    .data_read_ready  (data_read_ready),
    .atom_write_valid (atom_write_valid),
    .atom_write_ready (atom_write_ready),
    .fill_issue       (fill_issue),
    .fill_merge_issue (fill_merge_issue),
    .fill_merge_first (fill_merge_first),
    .fill_s1_merge    (fill_s1_q.merge),
    .fill_head_dead   (fill_head_dead),
    .atom_read_take   (atom_read_take),
    .data_read_take   (data_read_take),
    .atom_write_take  (atom_write_take),
    .atom_write_idx   (atom_write_idx),
    .piece_write      (piece_write),
    .piece_urgent     (piece_urgent),
    .fill_s1_valid_q  (fill_s1_valid_q),
    .fill_s2_valid_q  (fill_s2_valid_q),
    .fill_s2_idx_q    (fill_s2_idx_q),
    .read_kind_q      (read_kind_q),
    .ram_wr_enable    (ram_wr_enable),
    .ram_wr_idx       (ram_wr_idx),
    .ram_rd_enable    (ram_rd_enable),
    .ecc_flags        ({ecc_result.corrected, ecc_result.uncorrectable})
);
