// Read return tracker table

module rim_rd_trackers
  import rim_pkg::*;
  import rim_rd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation broadcast
    input logic   trk_alloc_valid,
    input alloc_t trk_alloc,

    // Record shape for the allocation
    output rd_burst_id_t shape_rec_out,
    input  rd_shape_t    shape_in,
    input  logic         shape_active_in,
    input  rd_burst_id_t shape_prev_in,
    input  logic         activate_valid_in,
    input  rd_burst_id_t activate_rec_in,
    input  trk_ref_t     activate_trk_in,
    output logic         succ_head_valid_out,
    output rd_burst_id_t succ_head_rec_out,
    output trk_idx_t     succ_head_idx_out,

    // Fabric data
    input  rd_data_cmd_t trk_rd_data,
    output logic         atom_fail_valid_out,
    output rd_burst_id_t atom_fail_rec_out,

    // Atomic return lookup
    input  logic              atom_arrive_valid_in,
    input  trk_idx_t          atom_idx_in,
    output rd_burst_id_t      atom_rec_out,
    output atom_chunk_index_t atom_chunk_out,

    // Piece visits
    output logic         pick_valid_out,
    output visit_t       pick_visit_out,
    output logic         pick_final_out,
    output rd_burst_id_t pick_rec_out,
    input  logic         pick_fire_in,

    // Fabric-data bypass
    output logic         bypass_eligible_out,
    output visit_t       bypass_visit_out,
    output logic         bypass_final_out,
    output rd_burst_id_t bypass_rec_out,
    input  logic         bypass_fire_in,

    // Pieces whose last beat went to R
    input trk_ref_t done_in,

    // Piece order of records for their cuts
    output record_vec_t tail_pending_out
);

  // Tracker state
  trk_vec_t     live_q;
  trk_vec_t     atomic_q;
  trk_vec_t     cur_q;
  trk_vec_t     ready_q;
  trk_vec_t     has_next_q;
  trk_vec_t     slverr_q;
  trk_vec_t     poison_q;
  trk_vec_t     is_tail_q;

  // Tracker fields
  // A tracker's record, visit and link are read only while it is live.
  rd_burst_id_t rec_q          [  NumTrackers];
  visit_desc_t  desc_q         [  NumTrackers];
  trk_idx_t     next_q         [  NumTrackers];

  // Last piece of each record
  // The last piece is followed only while its visit is still to come,
  // because after that its tracker may already serve another read.
  record_vec_t  tail_pending_q;
  record_vec_t  tail_final_q;
  trk_idx_t     tail_q         [NumReadBursts];

  // Piece allocation

  // Stage 1 looks up the record, stage 2 links the piece
  logic         plan_valid_q;
  logic         plan_read_q;
  logic         plan_returns_q;
  trk_idx_t     plan_idx_q;
  rd_burst_id_t plan_rec_q;
  piece_index_t plan_piece_q;

  logic         link_valid_q;
  logic         link_read_q;
  logic         link_returns_q;
  trk_idx_t     link_idx_q;
  rd_burst_id_t link_rec_q;
  logic         link_first_q;
  visit_desc_t  link_desc_q;
  logic         link_active_q;
  rd_burst_id_t link_prev_q;

  logic         alloc_take;
  visit_desc_t  plan;

  // Take reads and atomics
  // An AtomicStore also arrives as KIND_ATOMIC. It returns no value, so its
  // entry only clears what an earlier use of the tracker left, and a failure
  // answer for it is ignored.
  assign alloc_take = trk_alloc_valid &&
      ((trk_alloc.kind == KIND_READ) || (trk_alloc.kind == KIND_ATOMIC));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid_q <= 1'b0;
    end else begin
      plan_valid_q <= alloc_take;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_take) begin
      plan_read_q <= (trk_alloc.kind == KIND_READ);
      plan_returns_q <= (trk_alloc.kind == KIND_READ) || trk_alloc.returns_data;
      plan_idx_q <= trk_alloc.idx;
      plan_rec_q <= trk_alloc.rd_burst;
      plan_piece_q <= (trk_alloc.kind == KIND_READ) ? trk_alloc.piece : '0;
    end
  end

  // Plan the visit
  assign shape_rec_out = plan_rec_q;
  assign plan = plan_piece(shape_in, plan_piece_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
    end else begin
      link_valid_q <= plan_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_valid_q) begin
      link_read_q <= plan_read_q;
      link_returns_q <= plan_returns_q;
      link_idx_q <= plan_idx_q;
      link_rec_q <= plan_rec_q;
      link_first_q <= (plan_piece_q == '0);
      link_desc_q <= plan;
      link_active_q <= shape_active_in || (activate_valid_in && (activate_rec_in == plan_rec_q));
      link_prev_q <= shape_prev_in;
    end
  end

  // Decide whether the new piece is next in R order
  // A later piece follows the piece before it. A first piece is next when its
  // record leads its ID, and otherwise follows the last piece of the record
  // ahead when that piece ends the burst and is still to be picked, so that
  // back-to-back bursts of one ID leave no gap. Any other first piece waits
  // until the record ahead finishes.
  logic     link_active;
  trk_idx_t link_pred;
  logic     pred_pending;
  logic     pred_picked_now;
  logic     link_cur;
  logic     link_behind;
  logic     pick_any;
  trk_idx_t pick_idx;

  assign link_active = link_active_q || (activate_valid_in && (activate_rec_in == link_rec_q));

  always_comb begin
    if (link_first_q) begin
      link_pred = tail_q[link_prev_q];
      pred_pending = !link_active && tail_pending_q[link_prev_q] && tail_final_q[link_prev_q];
    end else begin
      link_pred = tail_q[link_rec_q];
      pred_pending = tail_pending_q[link_rec_q];
    end
  end

  assign pred_picked_now = pick_any && (pick_idx == link_pred);
  assign link_behind = link_valid_q && link_read_q && pred_pending && !pred_picked_now;
  assign link_cur = link_first_q ? (link_active || (pred_pending && pred_picked_now)) :
      (!pred_pending || pred_picked_now);

  // Wait for the record ahead when the first piece cannot go yet
  assign succ_head_valid_out = link_valid_q && link_read_q && link_first_q && !link_active &&
      !pred_pending;
  assign succ_head_rec_out = link_prev_q;
  assign succ_head_idx_out = link_idx_q;

  // Visits

  trk_vec_t arb_request;
  trk_vec_t arb_grant;
  logic     arb_valid;
  trk_idx_t arb_idx;

  // Pick a piece that is next in its order and has its data
  assign arb_request = cur_q & ready_q;

  rim_arb_rr #(
      .Width(NumTrackers)
  ) u_pick_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_in     (arb_request),
      .advance_in     (pick_fire_in),
      .grant_out      (arb_grant),
      .grant_valid_out(arb_valid),
      .grant_index_out(arb_idx)
  );

  assign pick_valid_out = arb_valid;

  // Read out the picked tracker
  // The one-hot grant selects the fields directly, which keeps the index
  // encoder off the path from the arbiter to the visit register.
  visit_desc_t  arb_desc;
  rd_burst_id_t arb_rec;
  trk_idx_t     arb_next;
  logic         arb_has_next;
  logic         arb_slverr;
  logic         arb_poison;

  always_comb begin
    arb_desc     = '0;
    arb_rec      = '0;
    arb_next     = '0;
    arb_has_next = 1'b0;
    arb_slverr   = 1'b0;
    arb_poison   = 1'b0;
    for (int unsigned idx = 0; idx < NumTrackers; idx++) begin
      arb_desc |= {$bits(visit_desc_t) {arb_grant[idx]}} & desc_q[idx];
      arb_rec |= {RdBurstIdWidth{arb_grant[idx]}} & rec_q[idx];
      arb_next |= {TrkIdxWidth{arb_grant[idx]}} & next_q[idx];
      arb_has_next |= arb_grant[idx] && has_next_q[idx];
      arb_slverr |= arb_grant[idx] && slverr_q[idx];
      arb_poison |= arb_grant[idx] && poison_q[idx];
    end
  end

  // Describe the picked visit
  // A piece has one visit, and its last beat ends the tracker. A tracker that
  // waited for a later piece of its own burst would keep its line's chain
  // behind pieces that took their trackers after it.
  always_comb begin
    pick_visit_out.desc = arb_desc;
    pick_visit_out.slverr = arb_slverr;
    pick_visit_out.poison_all = arb_poison;
    pick_visit_out.done = 1'b1;
    pick_visit_out.idx = arb_idx;
  end

  assign pick_final_out = pick_visit_out.desc.burst_last;
  assign pick_rec_out   = arb_rec;

  // Offer the arriving line straight to R
  trk_idx_t bypass_idx;

  assign bypass_idx = trk_rd_data.idx;
  assign bypass_eligible_out = live_q[bypass_idx] && cur_q[bypass_idx];

  always_comb begin
    bypass_visit_out.desc = desc_q[bypass_idx];
    bypass_visit_out.slverr = 1'b0;
    bypass_visit_out.poison_all = (trk_rd_data.status == RD_STATUS_POISON);
    bypass_visit_out.done = 1'b1;
    bypass_visit_out.idx = bypass_idx;
  end

  assign bypass_final_out = bypass_visit_out.desc.burst_last;
  assign bypass_rec_out   = rec_q[bypass_idx];

  // Follow the picked piece
  logic     pick_has_next;
  trk_idx_t pick_next;

  assign pick_any = pick_fire_in || bypass_fire_in;
  assign pick_idx = bypass_fire_in ? bypass_idx : arb_idx;
  assign pick_has_next = bypass_fire_in ? has_next_q[bypass_idx] : arb_has_next;
  assign pick_next = bypass_fire_in ? next_q[bypass_idx] : arb_next;

  // Fabric data and atomic lookups

  logic data_live;

  assign data_live = trk_rd_data.valid && live_q[trk_rd_data.idx];

  // A failed atomic that returns data answers its R beat with SLVERR
  assign atom_fail_valid_out = trk_rd_data.valid && atomic_q[trk_rd_data.idx] &&
      (trk_rd_data.status == RD_STATUS_SLVERR);

  // End the atomic's wait at its one answer
  trk_vec_t atomic_answer_hit;

  always_comb begin
    atomic_answer_hit = '0;
    if (atom_fail_valid_out) begin
      atomic_answer_hit[trk_rd_data.idx] = 1'b1;
    end
    if (atom_arrive_valid_in) begin
      atomic_answer_hit[atom_idx_in] = 1'b1;
    end
  end
  assign atom_fail_rec_out = rec_q[trk_rd_data.idx];

  assign atom_rec_out = rec_q[atom_idx_in];
  assign atom_chunk_out = desc_q[atom_idx_in].offset[LineOffsetWidth-1-:AtomChunkIndexWidth];

  // Tracker registers

  trk_vec_t cur_set;
  trk_vec_t cur_clear;
  trk_vec_t link_hit;
  trk_vec_t link_read;
  trk_vec_t pred_hit;
  trk_vec_t tail_hit;
  trk_vec_t done_hit;
  trk_vec_t data_hit;
  trk_vec_t data_slverr;
  trk_vec_t data_poison;

  // Decode the events of this cycle
  always_comb begin
    cur_set   = '0;
    cur_clear = '0;
    if (bypass_fire_in) begin
      cur_clear[bypass_idx] = 1'b1;
    end else if (pick_fire_in) begin
      cur_clear = arb_grant;
    end
    if (pick_any && pick_has_next) begin
      cur_set[pick_next] = 1'b1;
    end
    if (activate_trk_in.valid && live_q[activate_trk_in.idx]) begin
      cur_set[activate_trk_in.idx] = 1'b1;
    end
  end

  assign link_hit = link_valid_q ? (trk_vec_t'(1) << link_idx_q) : '0;
  assign link_read = link_hit & {NumTrackers{link_read_q}};
  assign pred_hit = link_behind ? (trk_vec_t'(1) << link_pred) : '0;

  // A piece linked behind the last piece of another record leaves that piece
  // the last of its own record.
  assign tail_hit = link_first_q ? '0 : pred_hit;
  assign done_hit = done_in.valid ? (trk_vec_t'(1) << done_in.idx) : '0;
  assign data_hit = data_live ? (trk_vec_t'(1) << trk_rd_data.idx) : '0;
  assign data_slverr = data_hit & {NumTrackers{trk_rd_data.status == RD_STATUS_SLVERR}};
  assign data_poison = data_hit & {NumTrackers{trk_rd_data.status == RD_STATUS_POISON}};

  // A tracker is allocated again only after its last use ended, so the link
  // stage simply overrides every other event of the tracker.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q     <= '0;
      atomic_q   <= '0;
      cur_q      <= '0;
      ready_q    <= '0;
      has_next_q <= '0;
      slverr_q   <= '0;
      poison_q   <= '0;
      is_tail_q  <= '0;
    end else begin
      live_q <= (live_q & ~done_hit & ~link_hit) | link_read;
      atomic_q <= (atomic_q & ~link_hit & ~atomic_answer_hit) |
          (link_hit & ~link_read & {NumTrackers{link_returns_q}});
      cur_q        <= (((cur_q & ~cur_clear) | cur_set) & ~link_hit) |
          (link_read & {NumTrackers{link_cur}});
      ready_q <= (ready_q | data_hit) & ~link_hit;
      has_next_q <= ((has_next_q & ~cur_clear) | pred_hit) & ~link_hit;
      slverr_q <= (slverr_q & ~data_hit & ~link_hit) | data_slverr;
      poison_q <= (poison_q & ~data_hit & ~link_hit) | data_poison;
      is_tail_q <= (is_tail_q & ~cur_clear & ~tail_hit & ~link_hit) | link_read;
    end
  end

  always_ff @(posedge clk) begin
    if (link_valid_q) begin
      rec_q[link_idx_q] <= link_rec_q;
    end
    if (link_behind) begin
      next_q[link_pred] <= link_idx_q;
    end
  end

  // Store each visit description in a register of its own tracker. The
  // arbiter reads every entry at once, and one array of entries would be
  // inferred as a memory that synthesis refuses in the Large build.
  for (genvar trk = 0; trk < NumTrackers; trk++) begin : gen_desc
    visit_desc_t desc_entry_q;

    always_ff @(posedge clk) begin
      if (link_valid_q && (link_idx_q == trk_idx_t'(trk))) begin
        desc_entry_q <= link_desc_q;
      end
    end

    assign desc_q[trk] = desc_entry_q;
  end

  // Track whether the last piece of each record is still to be picked
  record_vec_t  tail_set;
  record_vec_t  tail_clear;
  logic         pick_tail;
  rd_burst_id_t pick_tail_rec;

  assign pick_tail = bypass_fire_in ? is_tail_q[bypass_idx] :
      (pick_fire_in && (|(arb_grant & is_tail_q)));
  assign pick_tail_rec = bypass_fire_in ? bypass_rec_out : pick_rec_out;

  always_comb begin
    tail_set   = '0;
    tail_clear = '0;
    if (link_valid_q && link_read_q) begin
      tail_set[link_rec_q] = 1'b1;
    end
    if (pick_tail) begin
      tail_clear[pick_tail_rec] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_pending_q <= '0;
      tail_final_q   <= '0;
    end else begin
      tail_pending_q <= (tail_pending_q & ~tail_clear) | tail_set;
      tail_final_q   <= (tail_final_q & ~tail_set) |
          (tail_set & {NumReadBursts{link_desc_q.burst_last}});
    end
  end

  always_ff @(posedge clk) begin
    if (link_valid_q && link_read_q) begin
      tail_q[link_rec_q] <= link_idx_q;
    end
  end

  assign tail_pending_out = tail_pending_q;

  // Only the record and kind of an allocation matter here
  logic unused_alloc;

  assign unused_alloc = ^{trk_alloc.line_addr, trk_alloc.order_class, trk_alloc.stream,
                          trk_alloc.id, trk_alloc.wr_burst, trk_alloc.chained, trk_alloc.released,
                          trk_rd_data.bypass};

endmodule
