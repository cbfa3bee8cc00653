// Snoop unit line holder proof harness

module rim_formal_snp_holder
  import rim_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input snp_msg_t              link_snp_snoop,
    input logic                  alloc_valid_in,
    input trk_idx_t              alloc_idx_in,
    input line_addr_t            alloc_line_in,
    input trk_vec_t              free_in,
    input trk_vec_t              wake_in,
    input snoop_decision_t       trk_snp_decision,
    input trk_idx_t        [1:0] req_snp_addr_idx,
    input logic                  link_snp_resp_ready,
    input logic                  lbuf_link_snp_valid,
    input logic                  link_lbuf_snp_ready,
    input logic                  link_reset
);

  localparam int unsigned CountWidth = $clog2(NumTrackers + 1);

  typedef logic [CountWidth-1:0] count_t;

  logic                 snp_link_snoop_credit;
  logic                 snp_trk_lookup_hit;
  trk_idx_t             snp_trk_lookup_tail;
  alloc_t               trk_alloc;
  trk_vec_t             trk_snp_chained;
  trk_vec_t             trk_free_pulse;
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
      .trk_snp_lookup_valid (alloc_valid_in),
      .trk_snp_lookup_line  (alloc_line_in),
      .snp_trk_lookup_hit   (snp_trk_lookup_hit),
      .snp_trk_lookup_tail  (snp_trk_lookup_tail),
      .trk_alloc_valid      (alloc_valid_in),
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

  // Allocation as rim_trk_alloc drives it
  // The lookup and the allocation name one line in one cycle, and the chained
  // flag is the lookup hit.
  always_comb begin
    trk_alloc = '0;
    trk_alloc.idx = alloc_idx_in;
    trk_alloc.line_addr = alloc_line_in;
    trk_alloc.chained = snp_trk_lookup_hit;
  end

  // Tracker life as the tracker array sees it
  // A tracker is allocated only while free or in the cycle of its free pulse,
  // and never during a link reset, which ends every tracker's life. A chained
  // tracker wakes at any time after the tracker it waits on has left, and
  // only an unchained tracker is freed.
  trk_vec_t                   active_q;
  trk_vec_t                   chained_q;
  trk_vec_t                   ahead_gone_q;
  trk_idx_t [NumTrackers-1:0] ahead_q;
  trk_vec_t                   alloc_onehot;
  trk_vec_t                   ahead_free;
  trk_vec_t                   woken;

  assign alloc_onehot = trk_vec_t'(alloc_valid_in) << alloc_idx_in;
  assign woken = chained_q & ahead_gone_q & wake_in;
  assign trk_snp_chained = chained_q;
  assign trk_free_pulse = free_in;

  always_comb begin
    assume (!(alloc_valid_in && link_reset));
    assume (!alloc_valid_in || !active_q[alloc_idx_in] || free_in[alloc_idx_in]);
    assume ((free_in & ~(active_q & ~chained_q)) == '0);
  end

  always_comb begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      ahead_free[trk] = free_in[ahead_q[trk]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= '0;
      chained_q    <= '0;
      ahead_gone_q <= '0;
    end else if (link_reset) begin
      active_q     <= '0;
      chained_q    <= '0;
      ahead_gone_q <= '0;
    end else begin
      active_q <= (active_q & ~free_in) | alloc_onehot;
      for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
        if (alloc_onehot[trk]) begin
          chained_q[trk]    <= snp_trk_lookup_hit;
          ahead_gone_q[trk] <= 1'b0;
        end else begin
          chained_q[trk]    <= chained_q[trk] && !woken[trk];
          ahead_gone_q[trk] <= ahead_gone_q[trk] || ahead_free[trk];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      if (alloc_onehot[trk]) begin
        ahead_q[trk] <= snp_trk_lookup_tail;
      end
    end
  end

  // Tagged line
  // The tag is an unreset flop that only holds itself, so the proof covers
  // every line. Each tracker keeps one bit saying whether it holds the tag.
  line_addr_t tag_line;
  trk_vec_t   tag_match_q;
  count_t     holder_count;

  always_ff @(posedge clk) begin
    tag_line <= tag_line;
  end

  always_ff @(posedge clk) begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      if (alloc_onehot[trk]) begin
        tag_match_q[trk] <= (alloc_line_in == tag_line);
      end
    end
  end

  always_comb begin
    holder_count = '0;
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      holder_count = holder_count +
          count_t'(active_q[trk] && !chained_q[trk] && !free_in[trk] && tag_match_q[trk]);
    end
  end

  // At most one unchained holder per line
  assert property (@(posedge clk) disable iff (!rst_n) holder_count <= count_t'(1));

  // A chained allocation waits on an active tracker of its line
  assert property (@(posedge clk) disable iff (!rst_n)
      !(alloc_valid_in && snp_trk_lookup_hit) ||
      (active_q[snp_trk_lookup_tail] && !free_in[snp_trk_lookup_tail] &&
       (tag_match_q[snp_trk_lookup_tail] == (alloc_line_in == tag_line))));

  // Snoop lock
  // The lock names at most one tracker, and the snoop of the next cycle
  // names the same one unless a link reset came between.
  trk_vec_t lock_last_q;
  logic     reset_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_last_q  <= '0;
      reset_last_q <= 1'b0;
    end else begin
      lock_last_q  <= snp_trk_snoop_lock;
      reset_last_q <= link_reset;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (snp_trk_snoop_lock & (snp_trk_snoop_lock - 1'b1)) == '0);

  assert property (@(posedge clk) disable iff (!rst_n)
      snp_trk_snoop.valid == ((lock_last_q != '0) && !reset_last_q));

  assert property (@(posedge clk) disable iff (!rst_n)
      !snp_trk_snoop.valid || lock_last_q[snp_trk_snoop.idx]);

  // Allocation order
  // older_q[trk][other] is set when tracker trk was allocated before tracker
  // other and both are still active.
  trk_vec_t [NumTrackers-1:0] older_q;

  always_ff @(posedge clk) begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      for (int unsigned other = 0; other < NumTrackers; other++) begin
        if (alloc_onehot[other]) begin
          older_q[trk][other] <= active_q[trk] && !free_in[trk] && (trk != other);
        end else if (alloc_onehot[trk]) begin
          older_q[trk][other] <= 1'b0;
        end
      end
    end
  end

  // Induction invariants
  // These tie the CAM flops to the tracker life above, so that induction
  // closes in a few steps. They name rim_snp's CAM registers, the only
  // internal names this harness reads.
  for (genvar trk = 0; trk < NumTrackers; trk++) begin : gen_invariant
    always_comb begin
      if (rst_n) begin
        assert (u_snp.cam_valid_q[trk] == active_q[trk]);
        assert (!u_snp.cam_tail_q[trk] || active_q[trk]);
        assert (!active_q[trk] || ((u_snp.cam_line_q[trk] == tag_line) == tag_match_q[trk]));
        assert (!(active_q[trk] && chained_q[trk] && !ahead_gone_q[trk]) ||
                (active_q[ahead_q[trk]] && (ahead_q[trk] != trk_idx_t'(trk)) &&
                 !u_snp.cam_tail_q[ahead_q[trk]]));
      end
    end

    for (genvar other = 0; other < NumTrackers; other++) begin : gen_pair
      logic same_line;

      assign same_line = active_q[trk] && active_q[other] && (trk != other) &&
          (u_snp.cam_line_q[trk] == u_snp.cam_line_q[other]);

      always_comb begin
        if (rst_n) begin
          assert (!same_line || chained_q[trk] || chained_q[other]);
          assert (!same_line || !(u_snp.cam_tail_q[trk] && u_snp.cam_tail_q[other]));
          assert (!(same_line && u_snp.cam_tail_q[trk]) || (chained_q[trk] && !ahead_gone_q[trk]));
          assert (!(active_q[other] && chained_q[other] && !ahead_gone_q[other] &&
                    (ahead_q[other] == trk_idx_t'(trk))) ||
                  (!u_snp.cam_tail_q[trk] && older_q[trk][other]));
          assert (!(same_line && u_snp.cam_tail_q[trk]) || older_q[other][trk]);
          assert (!(active_q[trk] && active_q[other] && (trk != other)) ||
                  (older_q[trk][other] != older_q[other][trk]));
          assert (!(same_line && chained_q[trk] && ahead_gone_q[trk]) || chained_q[other]);
          assert (!(same_line && chained_q[trk] && chained_q[other]) ||
                  !(ahead_gone_q[trk] && ahead_gone_q[other]));
          assert (!(active_q[trk] && active_q[other] && (trk != other) && chained_q[trk] &&
                    chained_q[other] && !ahead_gone_q[trk] && !ahead_gone_q[other]) ||
                  (ahead_q[trk] != ahead_q[other]));
          assert (!(active_q[trk] && chained_q[trk] && !ahead_gone_q[trk] &&
                    (ahead_q[trk] == trk_idx_t'(other))) ||
                  (u_snp.cam_line_q[trk] == u_snp.cam_line_q[other]));
        end
      end
    end

    // Keep one tail on every line with an active tracker, and a follower
    // behind every tracker that is not the tail
    logic tail_found;
    logic follower_found;

    always_comb begin
      tail_found = 1'b0;
      follower_found = 1'b0;
      for (int unsigned other = 0; other < NumTrackers; other++) begin
        if (active_q[other] && u_snp.cam_tail_q[other] &&
            (u_snp.cam_line_q[other] == u_snp.cam_line_q[trk])) begin
          tail_found = 1'b1;
        end
        if (active_q[other] && chained_q[other] && !ahead_gone_q[other] &&
            (ahead_q[other] == trk_idx_t'(trk))) begin
          follower_found = 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        assert (!active_q[trk] || tail_found);
        assert (!active_q[trk] || u_snp.cam_tail_q[trk] || follower_found);
      end
    end
  end

endmodule
