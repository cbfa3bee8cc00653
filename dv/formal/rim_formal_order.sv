// Stream order proof harness

module rim_formal_order
  import rim_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        alloc_valid_in,
    input alloc_t      alloc_in,
    input trk_vec_t    trk_order_commit_ready,
    input trk_vec_t    trk_order_start_ready,
    input trk_event_t  trk_order_done,
    input trk_event_t  trk_order_fail,
    input stream_vec_t ras_order_fence_clear,
    input stream_vec_t ras_order_fence_set,
    input logic        link_reset
);

  localparam int unsigned NumTags = 2;
  localparam int unsigned NumIds = 2;

  logic               order_axi_burst_ready;
  wr_burst_id_t       order_axi_burst_id;
  order_grant_t [1:0] order_trk_grant;
  trk_vec_t           order_trk_unlisted_pulse;
  stream_vec_t        order_trk_stream_busy;
  logic               s_axi_bvalid;
  axi_id_t            s_axi_bid;
  logic         [1:0] s_axi_bresp;
  stream_vec_t        order_ras_fenced;

  // Burst records and B are left out, since no grant depends on them.
  rim_order u_order (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .axi_order_burst_valid     (1'b0),
      .order_axi_burst_ready     (order_axi_burst_ready),
      .order_axi_burst_id        (order_axi_burst_id),
      .axi_order_burst           ('0),
      .axi_order_burst_cut_valid (1'b0),
      .axi_order_burst_cut_id    ('0),
      .axi_order_burst_cut_pieces('0),
      .trk_alloc_valid           (alloc_valid_in),
      .trk_alloc                 (alloc_in),
      .trk_order_commit_ready    (trk_order_commit_ready),
      .trk_order_start_ready     (trk_order_start_ready),
      .order_trk_grant           (order_trk_grant),
      .trk_order_done            (trk_order_done),
      .trk_order_fail            (trk_order_fail),
      .order_trk_unlisted_pulse  (order_trk_unlisted_pulse),
      .order_trk_stream_busy     (order_trk_stream_busy),
      .s_axi_bvalid              (s_axi_bvalid),
      .s_axi_bready              (1'b1),
      .s_axi_bid                 (s_axi_bid),
      .s_axi_bresp               (s_axi_bresp),
      .order_ras_fenced          (order_ras_fenced),
      .ras_order_fence_clear     (ras_order_fence_clear),
      .ras_order_fence_set       (ras_order_fence_set),
      .link_reset                (link_reset)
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

  // Pieces as rim_trk_alloc sends them
  // A read carries the ordered class, and only a read is released at
  // allocation. Two AXI IDs give every pair list case.
  logic alloc_listed;

  assign alloc_listed = alloc_valid_in && !((alloc_in.kind == KIND_READ) && alloc_in.released);

  always_comb begin
    assume ((alloc_in.kind != KIND_READ) || (alloc_in.order_class == ORDER_ORDERED));
    assume ((alloc_in.kind == KIND_READ) || !alloc_in.released);
    assume (alloc_in.order_class != 2'd3);
    assume (alloc_in.id < axi_id_t'(NumIds));
  end

  // Tracker life as the tracker array sees it
  // A listed tracker is reallocated only after its unlisted pulse, and a
  // tracker reports readiness, done and fail only while it is listed and
  // from the second cycle after its allocation, once it has joined. No
  // piece is allocated during a link reset, which ends every tracker's life.
  trk_vec_t alloc_onehot;
  trk_vec_t life_q;
  trk_vec_t joined_q;
  trk_vec_t ready_allowed;
  trk_vec_t granted_q;
  trk_vec_t grant_hit;

  assign alloc_onehot  = trk_vec_t'(alloc_valid_in) << alloc_in.idx;
  assign ready_allowed = life_q & joined_q;

  always_comb begin
    grant_hit = '0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (order_trk_grant[slot].valid) begin
        grant_hit[order_trk_grant[slot].idx] = 1'b1;
      end
    end
  end

  always_comb begin
    assume (!(alloc_valid_in && link_reset));
    assume (!alloc_valid_in || !life_q[alloc_in.idx]);
    assume ((trk_order_commit_ready & ~ready_allowed) == '0);
    assume ((trk_order_start_ready & ~ready_allowed) == '0);
    assume (!trk_order_fail.valid || ready_allowed[trk_order_fail.idx]);
    assume (!trk_order_done.valid ||
            (ready_allowed[trk_order_done.idx] && granted_q[trk_order_done.idx]));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      life_q    <= '0;
      joined_q  <= '0;
      granted_q <= '0;
    end else if (link_reset) begin
      life_q    <= '0;
      joined_q  <= '0;
      granted_q <= '0;
    end else begin
      life_q <= (life_q & ~order_trk_unlisted_pulse) | (alloc_onehot & {NumTrackers{alloc_listed}});
      joined_q <= life_q & ~alloc_onehot;
      granted_q <= (granted_q & ~alloc_onehot) | grant_hit;
    end
  end

  // Two tagged trackers
  // Each tag is an unreset flop that only holds itself, so the proof covers
  // every pair of trackers.
  trk_idx_t [NumTags-1:0] tag_idx;
  logic     [NumTags-1:0] tag_alloc;
  logic     [NumTags-1:0] tag_grant;
  logic     [NumTags-1:0] tag_final_grant;
  logic     [NumTags-1:0] tag_report;
  logic     [NumTags-1:0] tag_life_q;
  logic     [NumTags-1:0] tag_resolved_q;
  logic     [NumTags-1:0] tag_report_q;
  logic     [NumTags-1:0] tag_waits;
  stream_t  [NumTags-1:0] tag_stream_q;
  logic     [NumTags-1:0] tag_behind_q;

  always_ff @(posedge clk) begin
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      tag_idx[tag] <= tag_idx[tag];
    end
  end

  always_comb begin
    assume (tag_idx[0] != tag_idx[1]);
  end

  // Classify the events of each tagged tracker
  // Any grant but a start grant ends an entry's wait for order, and so do
  // its done and fail reports. A grant leaves rim_order one cycle after its
  // pick, so a report counts from the cycle after it arrives, and
  // tag_resolved_q holds the reports of the cycles before that.
  always_comb begin
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      tag_alloc[tag] = alloc_listed && (alloc_in.idx == tag_idx[tag]);
      tag_grant[tag] = 1'b0;
      tag_final_grant[tag] = 1'b0;
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (order_trk_grant[slot].valid && (order_trk_grant[slot].idx == tag_idx[tag])) begin
          tag_grant[tag] = 1'b1;
          if (order_trk_grant[slot].kind != GRANT_START) begin
            tag_final_grant[tag] = 1'b1;
          end
        end
      end
      tag_report[tag] = (trk_order_done.valid && (trk_order_done.idx == tag_idx[tag])) ||
          (trk_order_fail.valid && (trk_order_fail.idx == tag_idx[tag]));
      tag_waits[tag] = (alloc_in.order_class == ORDER_ORDERED);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_life_q     <= '0;
      tag_resolved_q <= '0;
      tag_report_q   <= '0;
    end else if (link_reset) begin
      tag_life_q     <= '0;
      tag_resolved_q <= '0;
      tag_report_q   <= '0;
    end else begin
      for (int unsigned tag = 0; tag < NumTags; tag++) begin
        if (tag_alloc[tag]) begin
          tag_life_q[tag]     <= 1'b1;
          tag_resolved_q[tag] <= 1'b0;
          tag_report_q[tag]   <= 1'b0;
        end else begin
          tag_life_q[tag] <= tag_life_q[tag] && !order_trk_unlisted_pulse[tag_idx[tag]];
          tag_resolved_q[tag] <= tag_resolved_q[tag] || tag_final_grant[tag] || tag_report_q[tag];
          tag_report_q[tag] <= tag_report[tag];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      if (tag_alloc[tag]) begin
        tag_stream_q[tag] <= alloc_in.stream;
      end
    end
  end

  // Record an ordered entry allocated behind the other tagged entry
  // tag_behind_q[tag] is set when this tagged entry joined its stream as an
  // ordered write, atomic or read while the other one was listed in that
  // stream and still waiting for order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_behind_q <= '0;
    end else if (link_reset) begin
      tag_behind_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < NumTags; tag++) begin
        if (tag_alloc[tag]) begin
          tag_behind_q[tag] <= tag_waits[tag] && tag_life_q[1-tag] && !tag_resolved_q[1-tag] &&
              !tag_report_q[1-tag] && (tag_stream_q[1-tag] == alloc_in.stream);
        end else if (tag_alloc[1-tag]) begin
          tag_behind_q[tag] <= 1'b0;
        end
      end
    end
  end

  for (genvar tag = 0; tag < NumTags; tag++) begin : gen_tag
    // Grant nothing to a tracker that is not listed
    assert property (@(posedge clk) disable iff (!rst_n) !tag_grant[tag] || tag_life_q[tag]);

    // Grant an ordered entry only after every earlier entry of its stream
    assert property (@(posedge clk) disable iff (!rst_n)
        !(tag_grant[tag] && tag_behind_q[tag]) || tag_resolved_q[1-tag] || tag_report_q[1-tag] ||
        tag_final_grant[1-tag]);

    // Commit, release or fail an entry once
    assert property (@(posedge clk) disable iff (!rst_n)
        !tag_final_grant[tag] || !tag_resolved_q[tag]);
  end

  // Give one tracker one slot
  assert property (@(posedge clk) disable iff (!rst_n)
      !(order_trk_grant[0].valid && order_trk_grant[1].valid) ||
      (order_trk_grant[0].idx != order_trk_grant[1].idx));

endmodule
