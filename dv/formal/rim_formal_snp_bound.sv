// Snoop answer bound proof harness

module rim_formal_snp_bound
  import rim_pkg::*;
#(
    parameter int unsigned AnswerBound = 5
) (
    input logic                  clk,
    input logic                  rst_n,
    input snp_msg_t              link_snp_snoop,
    input logic                  trk_snp_lookup_valid,
    input line_addr_t            trk_snp_lookup_line,
    input logic                  trk_alloc_valid,
    input alloc_t                trk_alloc,
    input trk_vec_t              trk_snp_chained,
    input trk_vec_t              trk_free_pulse,
    input snoop_decision_t       trk_snp_decision,
    input trk_idx_t        [1:0] req_snp_addr_idx,
    input logic                  link_snp_resp_ready,
    input logic                  lbuf_link_snp_valid,
    input logic                  link_lbuf_snp_ready,
    input logic                  link_reset
);

  localparam int unsigned CreditWidth = $clog2(SnoopQueueDepth + 1);
  localparam int unsigned AgeWidth = 5;

  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [AgeWidth-1:0] age_t;

  logic                 snp_link_snoop_credit;
  logic                 snp_trk_lookup_hit;
  trk_idx_t             snp_trk_lookup_tail;
  trk_vec_t             snp_trk_snoop_lock;
  snoop_hit_t           snp_trk_snoop;
  trk_ref_t             snp_trk_supply_done;
  trk_vec_t             snp_trk_escalate;
  line_addr_t     [1:0] snp_req_line_addr;
  rsp_msg_t             snp_link_resp;
  lbuf_dat_read_t       snp_lbuf_read;

  rim_snp u_snp (
      .clk                  (clk),
      .rst_n                (rst_n),
      .link_snp_snoop       (link_snp_snoop),
      .snp_link_snoop_credit(snp_link_snoop_credit),
      .trk_snp_lookup_valid (trk_snp_lookup_valid),
      .trk_snp_lookup_line  (trk_snp_lookup_line),
      .snp_trk_lookup_hit   (snp_trk_lookup_hit),
      .snp_trk_lookup_tail  (snp_trk_lookup_tail),
      .trk_alloc_valid      (trk_alloc_valid),
      .trk_alloc            (trk_alloc),
      .trk_snp_chained      (trk_snp_chained),
      .trk_free_pulse       (trk_free_pulse),
      .snp_trk_snoop_lock   (snp_trk_snoop_lock),
      .snp_trk_snoop        (snp_trk_snoop),
      .trk_snp_decision     (trk_snp_decision),
      .snp_trk_supply_done  (snp_trk_supply_done),
      .snp_trk_escalate     (snp_trk_escalate),
      .req_snp_addr_idx     (req_snp_addr_idx),
      .snp_req_line_addr    (snp_req_line_addr),
      .snp_link_resp        (snp_link_resp),
      .link_snp_resp_ready  (link_snp_resp_ready),
      .snp_lbuf_read        (snp_lbuf_read),
      .lbuf_link_snp_valid  (lbuf_link_snp_valid),
      .link_lbuf_snp_ready  (link_lbuf_snp_ready),
      .link_reset           (link_reset)
  );

  // Start in reset
  // The solver needs one initialized flop to place the first reset, so this
  // harness flop carries an initial value and nothing else does.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Mesh side of the SNP credits
  // The mesh starts with one credit per snoop queue entry, after a reset and
  // after a link reset, and sends a snoop only while it holds a credit.
  credit_t credits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= credit_t'(SnoopQueueDepth);
    end else if (link_reset) begin
      credits_q <= credit_t'(SnoopQueueDepth);
    end else begin
      credits_q <= credits_q - credit_t'(link_snp_snoop.valid) + credit_t'(snp_link_snoop_credit);
    end
  end

  always_comb begin
    assume (!link_snp_snoop.valid || (credits_q != '0));
  end


  // Line buffer side of SnpRespData
  // The line buffer offers a snoop line to the link only after a row read
  // for it.
  credit_t supplies_q;
  logic    supply_sent;

  assign supply_sent = lbuf_link_snp_valid && link_lbuf_snp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      supplies_q <= '0;
    end else if (link_reset) begin
      supplies_q <= '0;
    end else begin
      supplies_q <= supplies_q + credit_t'(snp_lbuf_read.valid) - credit_t'(supply_sent);
    end
  end

  always_comb begin
    assume (!lbuf_link_snp_valid || (supplies_q != '0));
  end

  // Tagged snoop
  // The home gives every outstanding snoop its own identifier, so the one
  // snoop carrying the tag identifier is the tracked snoop.
  txn_id_t tag_txn_id;
  logic    tag_arrive;
  logic    tag_resp;
  logic    tag_supply;
  logic    open_q;
  age_t    age_q;
  logic    stalled;

  always_ff @(posedge clk) begin
    tag_txn_id <= tag_txn_id;
  end

  assign tag_arrive = link_snp_snoop.valid && (link_snp_snoop.txn_id == tag_txn_id);
  assign tag_resp = snp_link_resp.valid && link_snp_resp_ready &&
      (snp_link_resp.txn_id == tag_txn_id);
  assign tag_supply = snp_lbuf_read.valid && (snp_lbuf_read.header.txn_id == tag_txn_id);

  always_comb begin
    if (open_q) begin
      assume (!tag_arrive);
    end
  end

  // Count the cycles the tagged snoop waits
  // A cycle in which a SnpResp waits because the link holds no RSP credit is
  // not counted, as the coherent port chapter defines the bound.
  assign stalled = snp_link_resp.valid && !link_snp_resp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      age_q  <= '0;
    end else if (link_reset) begin
      open_q <= 1'b0;
      age_q  <= '0;
    end else if (tag_arrive) begin
      open_q <= 1'b1;
      age_q  <= '0;
    end else if (open_q && (tag_resp || tag_supply)) begin
      open_q <= 1'b0;
    end else if (open_q && !stalled && (age_q != '1)) begin
      age_q <= age_q + 1'b1;
    end
  end

  // Every snoop answered within the bound
  assert property (@(posedge clk) disable iff (!rst_n) !open_q || (age_q <= age_t'(AnswerBound)));

  // Answered once, with one kind of answer
  assert property (@(posedge clk) disable iff (!rst_n) !(tag_resp || tag_supply) || open_q);

  assert property (@(posedge clk) disable iff (!rst_n) !(tag_resp && tag_supply));

  // Induction invariants
  // The tagged snoop sits in exactly one place of the pipeline while it is
  // open. Its age, plus the cycles it needs to reach stage 2, plus the
  // snoops ahead of it that may still take the SnpResp queue first, never
  // grows, and the SNP credits add up. These read the storage and pointers
  // of the rim_fifo instances of the snoop and SnpResp queues, the two stages
  // and the credit return of rim_snp, the only internal names this harness
  // uses.
  localparam int unsigned PlaceWidth = 4;
  localparam int unsigned CostWidth = 5;

  typedef logic [PlaceWidth-1:0] place_t;
  typedef logic [CostWidth-1:0] cost_t;
  typedef logic [$clog2(SnoopQueueDepth)-1:0] pointer_t;

  pointer_t                       queue_slot;
  pointer_t                       resp_slot;
  logic     [SnoopQueueDepth-1:0] in_queue;
  logic     [SnoopQueueDepth-1:0] in_resp;
  logic                           in_stage1;
  logic                           in_stage2;
  place_t                         places;
  cost_t                          queue_offset;
  cost_t                          resp_offset;
  cost_t                          stage_cost;
  cost_t                          ahead_cost;
  cost_t                          credits_found;

  always_comb begin
    in_stage1 = u_snp.snoop_valid_s1_q && (u_snp.snoop_txn_id_s1_q == tag_txn_id);
    in_stage2 = u_snp.snoop_valid_s2_q && (u_snp.snoop_txn_id_s2_q == tag_txn_id);
    places = place_t'(in_stage1) + place_t'(in_stage2);
    queue_offset = '0;
    resp_offset = '0;
    for (int unsigned offset = 0; offset < SnoopQueueDepth; offset++) begin
      queue_slot = pointer_t'((u_snp.u_snoop_queue.read_pointer_q + offset) % SnoopQueueDepth);
      resp_slot = pointer_t'((u_snp.u_resp_queue.read_pointer_q + offset) % SnoopQueueDepth);
      in_queue[offset] = (credit_t'(offset) < u_snp.queue_count) &&
          (u_snp.u_snoop_queue.storage_q[queue_slot].txn_id == tag_txn_id);
      in_resp[offset] = (credit_t'(offset) < u_snp.resp_count) &&
          (u_snp.u_resp_queue.storage_q[resp_slot].txn_id == tag_txn_id);
      places = places + place_t'(in_queue[offset]) + place_t'(in_resp[offset]);
      if (in_queue[offset]) begin
        queue_offset = cost_t'(offset);
      end
      if (in_resp[offset]) begin
        resp_offset = cost_t'(offset);
      end
    end
    if (in_queue != '0) begin
      stage_cost = queue_offset + cost_t'(2);
      ahead_cost = queue_offset + cost_t'(u_snp.snoop_valid_s1_q) +
          cost_t'(u_snp.snoop_valid_s2_q) + cost_t'(u_snp.resp_count);
    end else if (in_stage1) begin
      stage_cost = cost_t'(1);
      ahead_cost = cost_t'(u_snp.snoop_valid_s2_q) + cost_t'(u_snp.resp_count);
    end else if (in_stage2) begin
      stage_cost = '0;
      ahead_cost = cost_t'(u_snp.resp_count);
    end else begin
      stage_cost = '0;
      ahead_cost = resp_offset;
    end
    credits_found = cost_t'(credits_q) + cost_t'(u_snp.queue_count) +
        cost_t'(u_snp.snoop_valid_s1_q) + cost_t'(u_snp.snoop_valid_s2_q) +
        cost_t'(u_snp.resp_count) + cost_t'(u_snp.credit_pending_q) +
        cost_t'(snp_link_snoop_credit) + cost_t'(supplies_q);
  end

  always_comb begin
    if (rst_n) begin
      assert (places == place_t'(open_q));
      assert (!open_q || ((cost_t'(age_q) + stage_cost + ahead_cost) <= cost_t'(AnswerBound)));
      assert (credits_found == cost_t'(SnoopQueueDepth));
      assert (credits_q <= credit_t'(SnoopQueueDepth));
      assert (supplies_q <= credit_t'(SnoopQueueDepth));
      assert (u_snp.queue_count <= credit_t'(SnoopQueueDepth));
      assert (u_snp.resp_count <= credit_t'(SnoopQueueDepth));
      assert (u_snp.credit_pending_q <= credit_t'(SnoopQueueDepth));
      assert (u_snp.u_snoop_queue.write_pointer_q ==
              u_snp.u_snoop_queue.read_pointer_q + pointer_t'(u_snp.queue_count));
      assert (u_snp.u_resp_queue.write_pointer_q ==
              u_snp.u_resp_queue.read_pointer_q + pointer_t'(u_snp.resp_count));
    end
  end

endmodule
