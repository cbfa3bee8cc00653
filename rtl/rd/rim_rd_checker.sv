// Read return checker

module rim_rd_checker
  import rim_pkg::*;
  import rim_rd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                         axi_rd_burst_valid,
    input logic                         rd_axi_burst_ready,
    input rd_burst_id_t                 rd_axi_burst_id,
    input logic                         axi_rd_burst_error,
    input piece_count_t                 axi_rd_burst_pieces,
    input logic                         axi_rd_cut_valid,
    input rd_burst_id_t                 axi_rd_cut_rec,
    input logic                         trk_alloc_valid,
    input piece_kind_e                  trk_alloc_kind,
    input trk_idx_t                     trk_alloc_idx,
    input rd_burst_id_t                 trk_alloc_rd_burst,
    input logic                         trk_rd_data_valid,
    input trk_idx_t                     trk_rd_data_idx,
    input rd_status_e                   trk_rd_data_status,
    input lbuf_read_t                   rd_lbuf_read,
    input logic                         lbuf_rd_read_ready,
    input logic                         lbuf_rd_data_valid,
    input trk_idx_t                     lbuf_rd_data_idx,
    input logic                         atom_rd_valid,
    input trk_idx_t                     atom_rd_idx,
    input trk_ref_t                     rd_trk_done,
    input logic                         s_axi_rvalid,
    input logic                         s_axi_rready,
    input axi_id_t                      s_axi_rid,
    input beat_data_t                   s_axi_rdata,
    input logic         [RespWidth-1:0] s_axi_rresp,
    input logic                         s_axi_rlast,
    input beat_poison_t                 s_axi_ruser,

    // Choice of visits
    input logic     bypass_fire,
    input logic     trk_pick_fire,
    input logic     rec_pick_fire,
    input trk_vec_t pick_request,
    input trk_idx_t pick_idx,
    input trk_idx_t bypass_idx,

    // Records
    input record_vec_t  free_q,
    input record_vec_t  open_q,
    input record_vec_t  error_q,
    input record_vec_t  atomic_q,
    input record_vec_t  chain_tail_q,
    input record_vec_t  chain_match,
    input logic         open_valid_q,
    input rd_burst_id_t open_rec_q,
    input logic         complete_valid_q,
    input rd_burst_id_t complete_rec_q,
    input rd_burst_id_t atom_rec,

    // Trackers
    input trk_vec_t live_q,
    input trk_vec_t cur_q,
    input trk_vec_t trk_atomic_q,
    input logic     plan_valid_q,
    input trk_idx_t plan_idx_q,
    input logic     link_valid_q,
    input trk_idx_t link_idx_q,
    input logic     return_piece,
    input logic     cross_link,

    // Beat path
    input inflight_t inflight,
    input logic      land_valid_q,
    input logic      land_row_q,
    input trk_idx_t  land_idx,
    input logic      fifo_push_ready
);

  /* verilator lint_off SYNCASYNCNET */

  logic alloc_read;
  logic record_known;

  assign alloc_read = trk_alloc_valid && (trk_alloc_kind == KIND_READ);
  assign record_known = open_q[trk_alloc_rd_burst] ||
      (open_valid_q && (open_rec_q == trk_alloc_rd_burst));

  // Records
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_axi_burst_ready |-> !open_q[rd_axi_burst_id])
  else $error("rim_rd: record %0d offered while open", rd_axi_burst_id);

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_rd_burst_valid && rd_axi_burst_ready && axi_rd_burst_error |-> axi_rd_burst_pieces == '0)
  else $error("rim_rd: error record with pieces");

  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_read |-> record_known && ((open_valid_q && (open_rec_q == trk_alloc_rd_burst)) ||
      (!error_q[trk_alloc_rd_burst] && !atomic_q[trk_alloc_rd_burst])))
  else
    $error("rim_rd: read piece for record %0d that is not an open read record", trk_alloc_rd_burst);

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_axi_burst_ready && !axi_rd_burst_valid |=> rd_axi_burst_ready && $stable(
      rd_axi_burst_id
  ))
  else $error("rim_rd: offered record withdrawn or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) (free_q & open_q) == '0)
  else $error("rim_rd: record both free and open");

  assert property (@(posedge clk) disable iff (!rst_n) (chain_tail_q & ~open_q) == '0)
  else $error("rim_rd: chain tail flag on a record that is not open");

  assert property (@(posedge clk) disable iff (!rst_n) complete_valid_q |-> open_q[complete_rec_q])
  else $error("rim_rd: record %0d completed while not open", complete_rec_q);

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(chain_match))
  else $error("rim_rd: two open chain tails for one ARID");

  // Trackers
  assert property (@(posedge clk) disable iff (!rst_n) alloc_read |-> !live_q[trk_alloc_idx])
  else $error("rim_rd: read piece on tracker %0d that still owes R beats", trk_alloc_idx);

  // A failed AtomicStore is also answered, and the answer is dropped here
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_rd_data_valid |-> (live_q[trk_rd_data_idx] || trk_atomic_q[trk_rd_data_idx] ||
                             (trk_rd_data_status == RD_STATUS_SLVERR)) &&
      !(plan_valid_q && (plan_idx_q == trk_rd_data_idx)) &&
      !(link_valid_q && (link_idx_q == trk_rd_data_idx)))
  else $error("rim_rd: fabric data for tracker %0d before its allocation settled", trk_rd_data_idx);

  assert property (@(posedge clk) disable iff (!rst_n)
      atom_rd_valid |-> trk_atomic_q[atom_rd_idx] && open_q[atom_rec] && atomic_q[atom_rec])
  else $error("rim_rd: atomic value for tracker %0d without its open record", atom_rd_idx);

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_trk_done.valid |-> live_q[rd_trk_done.idx])
  else $error("rim_rd: release of tracker %0d that owes no beats", rd_trk_done.idx);

  // One visit per tracker
  // A read tracker sends one visit and is released after its last beat. It
  // never waits for its turn again, which would keep its line's chain behind
  // a later piece of its own burst.
  trk_vec_t visited_q;
  trk_vec_t visit_hit;
  trk_vec_t link_hit;

  always_comb begin
    visit_hit = '0;
    if (bypass_fire) begin
      visit_hit[bypass_idx] = 1'b1;
    end else if (trk_pick_fire) begin
      visit_hit[pick_idx] = 1'b1;
    end
  end

  assign link_hit = link_valid_q ? (trk_vec_t'(1) << link_idx_q) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visited_q <= '0;
    end else begin
      visited_q <= (visited_q & ~link_hit) | visit_hit;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) (visit_hit & visited_q) == '0)
  else $error("rim_rd: second visit of one tracker");

  assert property (@(posedge clk) disable iff (!rst_n) (cur_q & visited_q) == '0)
  else $error("rim_rd: tracker waits for its turn again after its visit");

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_trk_done.valid |-> visited_q[rd_trk_done.idx])
  else $error("rim_rd: release of tracker %0d before its visit", rd_trk_done.idx);

  // Visit choice
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {bypass_fire, trk_pick_fire, rec_pick_fire}
  ))
  else $error("rim_rd: more than one visit picked in a cycle");

  assert property (@(posedge clk) disable iff (!rst_n) trk_pick_fire |-> pick_request[pick_idx])
  else $error("rim_rd: piece picked without its turn and its data");

  // Line buffer handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_lbuf_read.valid && !lbuf_rd_read_ready |=> rd_lbuf_read.valid &&
      $stable(
      rd_lbuf_read.idx
  ))
  else $error("rim_rd: row read dropped or changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_lbuf_read.valid && lbuf_rd_read_ready |-> ##2 lbuf_rd_data_valid &&
      (lbuf_rd_data_idx == $past(
      rd_lbuf_read.idx, 2
  )))
  else $error("rim_rd: row data missing two cycles after the read");

  assert property (@(posedge clk) disable iff (!rst_n)
      lbuf_rd_data_valid == (land_valid_q && land_row_q))
  else $error("rim_rd: row data out of step with the landing stage");

  assert property (@(posedge clk) disable iff (!rst_n)
      land_valid_q && land_row_q |-> lbuf_rd_data_idx == land_idx)
  else $error("rim_rd: row data for another tracker");

  // Visit queue
  assert property (@(posedge clk) disable iff (!rst_n) 32'(inflight) <= VisitDepth)
  else $error("rim_rd: more visits in flight than queue entries");

  assert property (@(posedge clk) disable iff (!rst_n) land_valid_q |-> fifo_push_ready)
  else $error("rim_rd: visit landed on a full queue");

  // R channel
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid &&
      $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast, s_axi_ruser}
  ))
  else $error("rim_rd: R beat dropped or changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> (s_axi_rresp == AXI_RESP_OKAY) || (s_axi_rresp == AXI_RESP_SLVERR))
  else $error("rim_rd: RRESP other than OKAY or SLVERR");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && (s_axi_rresp == AXI_RESP_SLVERR) |->
      (s_axi_rdata == '0) && (s_axi_ruser == '0))
  else $error("rim_rd: SLVERR beat with data");

  // Record cuts
  // A cut names a record that is open, or opens in this cycle, and that is
  // not an error record already.
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_rd_cut_valid |-> (open_q[axi_rd_cut_rec] && !error_q[axi_rd_cut_rec])
      || (open_valid_q && (open_rec_q == axi_rd_cut_rec)))
  else $error("rim_rd: cut of record %0d, which is not open or already failed", axi_rd_cut_rec);

  // Interesting cases
  cover property (@(posedge clk) disable iff (!rst_n) bypass_fire);
  cover property (@(posedge clk) disable iff (!rst_n) return_piece);
  cover property (@(posedge clk) disable iff (!rst_n) rec_pick_fire);
  cover property (@(posedge clk) disable iff (!rst_n) cross_link);
  cover property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid && !s_axi_rready);
  cover property (@(posedge clk) disable iff (!rst_n) 32'(inflight) == VisitDepth);
  cover property (@(posedge clk) disable iff (!rst_n) rd_lbuf_read.valid && !lbuf_rd_read_ready);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind rim_rd rim_rd_checker u_rim_rd_checker (
    .clk(clk),
    .rst_n(rst_n),
    .axi_rd_burst_valid(axi_rd_burst_valid),
    .rd_axi_burst_ready(rd_axi_burst_ready),
    .rd_axi_burst_id(rd_axi_burst_id),
    .axi_rd_burst_error(axi_rd_burst.error),
    .axi_rd_burst_pieces(axi_rd_burst.pieces),
    .trk_alloc_valid(trk_alloc_valid),
    .trk_alloc_kind(trk_alloc.kind),
    .trk_alloc_idx(trk_alloc.idx),
    .trk_alloc_rd_burst(trk_alloc.rd_burst),
    .trk_rd_data_valid(trk_rd_data.valid),
    .trk_rd_data_idx(trk_rd_data.idx),
    .trk_rd_data_status(trk_rd_data.status),
    .rd_lbuf_read(rd_lbuf_read),
    .axi_rd_cut_valid(axi_rd_cut_valid),
    .axi_rd_cut_rec(axi_rd_cut_rec),
    .lbuf_rd_read_ready(lbuf_rd_read_ready),
    .lbuf_rd_data_valid(lbuf_rd_data_valid),
    .lbuf_rd_data_idx(lbuf_rd_data_idx),
    .atom_rd_valid(atom_rd_valid),
    .atom_rd_idx(atom_rd_idx),
    .rd_trk_done(rd_trk_done),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_ruser(s_axi_ruser),
    .bypass_fire(bypass_fire),
    .trk_pick_fire(trk_pick_fire),
    .rec_pick_fire(rec_pick_fire),
    .pick_request(u_trackers.arb_request),
    .pick_idx(u_trackers.arb_idx),
    .bypass_idx(u_trackers.bypass_idx),
    .free_q(u_records.free_q),
    .open_q(u_records.open_q),
    .error_q(u_records.error_q),
    .atomic_q(u_records.atomic_q),
    .chain_tail_q(u_records.chain_tail_q),
    .chain_match(u_records.chain_match),
    .open_valid_q(u_records.open_valid_q),
    .open_rec_q(u_records.open_rec_q),
    .complete_valid_q(u_records.complete_valid_q),
    .complete_rec_q(u_records.complete_rec_q),
    .atom_rec(atom_rec),
    .live_q(u_trackers.live_q),
    .cur_q(u_trackers.cur_q),
    .trk_atomic_q(u_trackers.atomic_q),
    .plan_valid_q(u_trackers.plan_valid_q),
    .plan_idx_q(u_trackers.plan_idx_q),
    .link_valid_q(u_trackers.link_valid_q),
    .link_idx_q(u_trackers.link_idx_q),
    .return_piece       (u_trackers.plan_valid_q && u_trackers.plan_read_q &&
                         (u_trackers.shape_in.burst == AXI_BURST_WRAP) &&
                         (u_trackers.shape_in.offset != '0) && (u_trackers.plan_piece_q != '0) &&
                         (({1'b0, u_trackers.plan_piece_q} + 1'b1) == u_trackers.shape_in.pieces)),
    .cross_link(u_trackers.link_behind && u_trackers.link_first_q),
    .inflight(u_beats.inflight),
    .land_valid_q(u_beats.land_valid_q),
    .land_row_q(u_beats.land_row_q),
    .land_idx(u_beats.land_visit_q.idx),
    .fifo_push_ready(u_beats.fifo_push_ready)
);
