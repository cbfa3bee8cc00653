// Ordering unit checker

module rim_order_checker
  import rim_pkg::*;
  import rim_order_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 link_reset,
    input logic                                 axi_order_burst_valid,
    input logic                                 order_axi_burst_ready,
    input wr_burst_id_t                         order_axi_burst_id,
    input wr_burst_t                            axi_order_burst,
    input logic                                 trk_alloc_valid,
    input alloc_t                               trk_alloc,
    input trk_vec_t                             trk_order_commit_ready,
    input trk_vec_t                             trk_order_start_ready,
    input order_grant_t  [                 1:0] order_trk_grant,
    input trk_event_t                           trk_order_done,
    input trk_event_t                           trk_order_fail,
    input trk_vec_t                             order_trk_unlisted_pulse,
    input stream_vec_t                          order_trk_stream_busy,
    input logic                                 s_axi_bvalid,
    input logic                                 s_axi_bready,
    input axi_id_t                              s_axi_bid,
    input logic          [       RespWidth-1:0] s_axi_bresp,
    input stream_vec_t                          order_ras_fenced,
    input stream_vec_t                          ras_order_fence_set,
    input trk_vec_t                             stream_listed,
    input trk_vec_t                             pair_listed,
    input trk_vec_t                             pair_head,
    input trk_vec_t                             pair_tail,
    input trk_vec_t                             resolved,
    input trk_vec_t                             permitted,
    input trk_vec_t                             marked,
    input trk_vec_t                             is_read,
    input trk_vec_t                             is_relaxed,
    input stream_t                              entry_stream            [   NumTrackers],
    input window_t                              window_idx              [    NumStreams],
    input window_count_t                        window_count            [    NumStreams],
    input list_length_t                         list_length             [    NumStreams],
    input fetch_count_t                         pop_count               [    NumStreams],
    input fetch_count_t                         fetch_count             [    NumStreams],
    input fetch_port_t   [       SlotCount-1:0] fetch_port,
    input trk_vec_t                             front_head,
    input logic                                 join_valid,
    input trk_idx_t                             join_idx,
    input trk_vec_t                             picked,
    input stream_t                              lead,
    input stream_vec_t                          lead_one,
    input fetch_count_t                         lead_fetch_count,
    input logic                                 lead_skip,
    input logic                                 delayed_pop_valid,
    input stream_t                              delayed_pop_stream,
    input logic          [                 1:0] refresh_valid,
    input stream_t       [                 1:0] refresh_stream,
    input list_length_t                         open_count              [    NumStreams],
    input logic          [  NumWriteBursts-1:0] record_open,
    input piece_count_t                         record_pending          [NumWriteBursts],
    input record_event_t [RecordEventCount-1:0] record_event
);

  localparam int unsigned CountWidth = $clog2(NumTrackers + 1);

  typedef logic [CountWidth-1:0] count_t;

  // Fields the checks do not read
  alloc_t     alloc_unused;
  trk_event_t done_unused;
  trk_event_t fail_unused;

  assign alloc_unused = trk_alloc;
  assign done_unused  = trk_order_done;
  assign fail_unused  = trk_order_fail;

  // Tracker state one cycle back
  // A grant leaves the grant register one cycle after its pick, so its
  // checks read the flags and ready bits of the pick cycle.
  trk_vec_t commit_ready_q;
  trk_vec_t start_ready_q;
  trk_vec_t open_q;
  trk_vec_t listed_q;
  trk_vec_t listed_before_q;
  trk_vec_t stream_listed_q;
  trk_vec_t marked_q;
  trk_vec_t is_read_q;
  trk_vec_t is_relaxed_q;
  logic     link_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_ready_q  <= '0;
      start_ready_q   <= '0;
      open_q          <= '0;
      listed_q        <= '0;
      listed_before_q <= '0;
      stream_listed_q <= '0;
      marked_q        <= '0;
      is_read_q       <= '0;
      is_relaxed_q    <= '0;
      link_reset_q    <= 1'b0;
    end else begin
      commit_ready_q  <= trk_order_commit_ready;
      start_ready_q   <= trk_order_start_ready;
      open_q          <= ~resolved & ~permitted;
      listed_q        <= stream_listed | pair_listed;
      listed_before_q <= listed_q;
      stream_listed_q <= stream_listed;
      marked_q        <= marked;
      is_read_q       <= is_read;
      is_relaxed_q    <= is_relaxed;
      link_reset_q    <= link_reset;
    end
  end

  // Grant slots
  for (genvar slot = 0; slot < SlotCount; slot++) begin : gen_grant
    order_grant_t grant;

    assign grant = order_trk_grant[slot];

    assert property (@(posedge clk) disable iff (!rst_n) link_reset_q |-> !grant.valid)
    else $error("rim_order: grant %0d left the grant register after a link reset", slot);

    assert property (@(posedge clk) disable iff (!rst_n)
        grant.valid |-> open_q[grant.idx] && listed_q[grant.idx] && permitted[grant.idx])
    else
      $error(
          "rim_order: grant %0d to tracker %0d that was unlisted or already permitted at its pick",
          slot,
          grant.idx
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        grant.valid && (grant.kind == GRANT_COMMIT) |-> commit_ready_q[grant.idx])
    else
      $error(
          "rim_order: commit grant to tracker %0d that was not commit-ready in the cycle before",
          grant.idx
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        grant.valid && (grant.kind == GRANT_START) |-> start_ready_q[grant.idx])
    else
      $error(
          "rim_order: start grant to tracker %0d that was not start-ready in the cycle before",
          grant.idx
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        grant.valid && (grant.kind == GRANT_READ_RELEASE) |->
        is_read_q[grant.idx] && stream_listed_q[grant.idx])
    else $error("rim_order: read release to tracker %0d that is no listed read", grant.idx);

    assert property (@(posedge clk) disable iff (!rst_n)
        grant.valid && (grant.kind == GRANT_FAIL) |-> marked_q[grant.idx] && !is_relaxed_q[grant.idx])
    else $error("rim_order: fail grant to tracker %0d that is not marked", grant.idx);

    assert property (@(posedge clk) disable iff (!rst_n)
        grant.valid && (grant.kind != GRANT_FAIL) |-> !marked_q[grant.idx])
    else $error("rim_order: marked tracker %0d granted without failing", grant.idx);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      order_trk_grant[0].valid && order_trk_grant[1].valid |->
      order_trk_grant[0].idx != order_trk_grant[1].idx)
  else $error("rim_order: both grants name tracker %0d", order_trk_grant[0].idx);

  // Picks never name the tracker that joins in the same cycle
  assert property (@(posedge clk) disable iff (!rst_n)
      join_valid && !link_reset |-> !picked[join_idx])
  else $error("rim_order: tracker %0d picked in the cycle it joins", join_idx);

  // Tracker events
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_alloc_valid && !link_reset |->
      !stream_listed[trk_alloc.idx] && !pair_listed[trk_alloc.idx])
  else $error("rim_order: tracker %0d allocated while still listed", trk_alloc.idx);

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_order_done.valid && !link_reset |->
      permitted[trk_order_done.idx] && !resolved[trk_order_done.idx])
  else $error("rim_order: done report for tracker %0d that was not started", trk_order_done.idx);

  // Reports come from a tracker's own state, never in the cycle its entry joins
  logic     joining_valid_q;
  trk_idx_t joining_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      joining_valid_q <= 1'b0;
      joining_idx_q   <= '0;
    end else begin
      joining_valid_q <= trk_alloc_valid;
      joining_idx_q   <= trk_alloc.idx;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_order_fail.valid && joining_valid_q |-> (trk_order_fail.idx != joining_idx_q))
  else $error("rim_order: fail report for joining tracker %0d", trk_order_fail.idx);

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_order_done.valid && joining_valid_q |-> (trk_order_done.idx != joining_idx_q))
  else $error("rim_order: done report for joining tracker %0d", trk_order_done.idx);

  // Released trackers
  // A tracker released to rim_trk has left both of its lists. Its pulse
  // comes two cycles after the pick that popped it, one cycle after the
  // grant of that pick reached rim_trk.
  assert property (@(posedge clk) disable iff (!rst_n)
      (order_trk_unlisted_pulse & (stream_listed | pair_listed | listed_q)) == '0)
  else $error("rim_order: unlisted pulse for a tracker that is still listed");

  assert property (@(posedge clk) disable iff (!rst_n)
      (order_trk_unlisted_pulse & ~listed_before_q) == '0)
  else $error("rim_order: unlisted pulse for a tracker that was not listed two cycles before");

  for (genvar slot = 0; slot < SlotCount; slot++) begin : gen_pulse_after_grant
    assert property (@(posedge clk) disable iff (!rst_n)
        order_trk_grant[slot].valid |-> !order_trk_unlisted_pulse[order_trk_grant[slot].idx])
    else
      $error("rim_order: unlisted pulse for tracker %0d with its grant", order_trk_grant[slot].idx);
  end

  // Streams whose head is read from the window or refreshed in this cycle
  function automatic window_count_t skipped(input stream_t stream);
    return window_count_t'((lead == stream) && lead_skip) +
        window_count_t'(delayed_pop_valid && (delayed_pop_stream == stream));
  endfunction

  function automatic logic refreshed(input stream_t stream);
    logic found;
    found = 1'b0;
    for (int unsigned port = 0; port < 2; port++) begin
      found |= refresh_valid[port] && (refresh_stream[port] == stream);
    end
    return found;
  endfunction

  // Window entries
  // A head popped through the rotation or by a new lead stays in the first
  // window slot for one cycle, and the window is read behind it.
  for (genvar stream = 0; stream < NumStreams; stream++) begin : gen_stream
    for (genvar slot = 0; slot < WindowDepth; slot++) begin : gen_window
      assert property (@(posedge clk) disable iff (!rst_n)
          (window_count[stream] > window_count_t'(slot)) &&
          (window_count_t'(slot) >= skipped(
          stream_t'(stream)
      )) |-> stream_listed[window_idx[stream][slot]] &&
          (entry_stream[window_idx[stream][slot]] == stream_t'(stream)))
      else $error("rim_order: window %0d of stream %0d holds an unlisted entry", slot, stream);
    end

    assert property (@(posedge clk) disable iff (!rst_n) (skipped(
        stream_t'(stream)
    ) != '0) |-> (window_count[stream] >= skipped(
        stream_t'(stream)
    )))
    else $error("rim_order: stream %0d has a delayed pop and an empty window", stream);

    // Every other stream with a head has it flagged, unless it is refreshed now
    assert property (@(posedge clk) disable iff (!rst_n || link_reset)
        (lead != stream_t'(stream)) && !refreshed(
        stream_t'(stream)
    ) && (window_count[stream] > skipped(
        stream_t'(stream)
    )) |-> front_head[window_idx[stream][window_index_t'(skipped(
        stream_t'(stream)
    ))]])
    else $error("rim_order: head of stream %0d has no head flag", stream);
  end

  // Link reads land behind the first two slots of a stream that is not the lead
  // The head refreshes read the window registers and rely on this.
  for (genvar port = 0; port < SlotCount; port++) begin : gen_fetch_front
    assert property (@(posedge clk) disable iff (!rst_n)
        fetch_port[port].valid && (fetch_port[port].stream != lead) |->
        (window_count[fetch_port[port].stream] > window_count_t'(1)))
    else $error("rim_order: link read %0d delivers into the first two slots", port);
  end

  // Window head flags
  // A tracker's head flag names the first entry of its stream's window.
  for (genvar trk = 0; trk < NumTrackers; trk++) begin : gen_front
    logic    listed;
    stream_t stream;
    logic    is_head;

    assign listed = stream_listed[trk];
    assign stream = entry_stream[trk];
    assign is_head = listed && (window_count[stream] > skipped(
        stream
    )) && (window_idx[stream][window_index_t'(skipped(
        stream
    ))] == trk_idx_t'(trk));

    assert property (@(posedge clk) disable iff (!rst_n) front_head[trk] |-> is_head)
    else $error("rim_order: head flag on tracker %0d, which is no window head", trk);
  end

  assert property (@(posedge clk) disable iff (!rst_n) lead_one == (stream_vec_t'(1) << lead))
  else $error("rim_order: one-hot lead %h does not name lead stream %0d", lead_one, lead);

  assert property (@(posedge clk) disable iff (!rst_n) lead_fetch_count == fetch_count[lead])
  else $error("rim_order: lead stream %0d sizes its link read apart from its window", lead);

  assert property (@(posedge clk) disable iff (!rst_n)
      delayed_pop_valid |-> (delayed_pop_stream != lead))
  else $error("rim_order: delayed pop of the lead stream %0d", lead);

  // Pair lists
  assert property (@(posedge clk) disable iff (!rst_n)
      ((pair_head | pair_tail) & ~pair_listed) == '0)
  else $error("rim_order: pair head or tail flag on an entry outside the pair lists");

  assert property (@(posedge clk) disable iff (!rst_n) (pair_listed & is_read) == '0)
  else $error("rim_order: read in a pair list");

  // Stream windows
  // A window is full or holds every listed entry of its stream, counting the
  // entries its link read delivers in this cycle.
  for (genvar stream = 0; stream < NumStreams; stream++) begin : gen_fill
    fetch_count_t delivering;

    always_comb begin
      delivering = '0;
      for (int unsigned port = 0; port < SlotCount; port++) begin
        if (fetch_port[port].valid && (fetch_port[port].stream == stream_t'(stream))) begin
          delivering = fetch_port[port].count;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        list_length_t'(window_count[stream]) + list_length_t'(delivering) <= list_length[stream])
    else $error("rim_order: stream %0d window holds more than its list", stream);

    // The lead may fall one entry short after it takes over with a delayed pop
    assert property (@(posedge clk) disable iff (!rst_n)
        (lead != stream_t'(stream)) &&
        (window_count[stream] + window_count_t'(delivering) < window_count_t'(WindowDepth)) |->
        (list_length_t'(window_count[stream]) + list_length_t'(delivering) == list_length[stream]))
    else $error("rim_order: stream %0d window has room while entries wait unread", stream);

    assert property (@(posedge clk) disable iff (!rst_n)
        (lead == stream_t'(stream)) &&
        (window_count[stream] + window_count_t'(delivering) + window_count_t'(1) <
         window_count_t'(WindowDepth)) |->
        (list_length_t'(window_count[stream]) + list_length_t'(delivering) == list_length[stream]))
    else $error("rim_order: lead stream %0d window has room while entries wait unread", stream);

    assert property (@(posedge clk) disable iff (!rst_n)
        !link_reset && (lead != stream_t'(stream)) && (pop_count[stream] == '0) |->
        (fetch_count[stream] == '0))
    else $error("rim_order: stream %0d needs a link read without popping", stream);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_port[0].valid && fetch_port[1].valid |-> fetch_port[0].stream != fetch_port[1].stream)
  else $error("rim_order: both link reads serve stream %0d", fetch_port[0].stream);

  // Count the listed entries both ways
  // A delayed pop leaves its list one cycle after its entry.
  count_t listed_total;
  count_t length_total;

  always_comb begin
    listed_total = '0;
    length_total = '0;
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      listed_total = listed_total + count_t'(stream_listed[trk]);
    end
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      length_total = length_total + count_t'(list_length[stream]) -
          count_t'(skipped(stream_t'(stream)));
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) listed_total == length_total)
  else
    $error(
        "rim_order: %0d entries listed but list lengths add up to %0d", listed_total, length_total
    );

  // Fences and busy flags
  assert property (@(posedge clk) disable iff (!rst_n)
      (order_ras_fenced & ~order_trk_stream_busy) == '0)
  else $error("rim_order: fenced stream not shown busy");

  // Burst record handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      order_axi_burst_ready |-> !record_open[order_axi_burst_id])
  else $error("rim_order: open record %0d offered", order_axi_burst_id);

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_order_burst_valid && !order_axi_burst_ready |=>
      axi_order_burst_valid && $stable(
      axi_order_burst
  ))
  else $error("rim_order: burst record request changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_order_burst_valid |-> axi_order_burst.pieces <= piece_count_t'(PagePieces))
  else $error("rim_order: burst record with %0d pieces", axi_order_burst.pieces);

  // Burst record counts
  for (genvar record = 0; record < NumWriteBursts; record++) begin : gen_record
    logic [RecordEventCount:0] hits;

    always_comb begin
      hits = '0;
      for (int unsigned event_index = 0; event_index < RecordEventCount; event_index++) begin
        if (record_event[event_index].valid &&
            (record_event[event_index].record == wr_burst_id_t'(record))) begin
          hits = hits + 1'b1;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        (hits != '0) |-> record_open[record] &&
                         (piece_count_t'(hits) <= record_pending[record]))
    else $error("rim_order: record %0d counts more pieces than it waits for", record);
  end

  // B channel
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ))
  else $error("rim_order: B changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid |-> (s_axi_bresp == AXI_RESP_OKAY) || (s_axi_bresp == AXI_RESP_SLVERR))
  else $error("rim_order: BRESP %0d", s_axi_bresp);

  // Unfinished write counts
  // Each stream's count equals its listed writes and atomics not resolved.
  for (genvar stream = 0; stream < NumStreams; stream++) begin : gen_open_count
    list_length_t open_found;

    always_comb begin
      open_found = '0;
      for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
        if (stream_listed[trk] && !resolved[trk] && !is_read[trk] &&
            (entry_stream[trk] == stream_t'(stream))) begin
          open_found = open_found + list_length_t'(1);
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) open_count[stream] == open_found)
    else
      $error(
          "rim_order: stream %0d counts %0d unfinished writes, %0d listed",
          stream,
          open_count[stream],
          open_found
      );
  end

  // Link reset fences
  // Every listed write or atomic that the reset finds unresolved fences its
  // stream, and a lost-line fence request always sets its fence.
  for (genvar trk = 0; trk < NumTrackers; trk++) begin : gen_reset_fence
    logic    failed_q;
    stream_t stream_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        failed_q <= 1'b0;
      end else begin
        failed_q <= link_reset && stream_listed[trk] && !resolved[trk] && !is_read[trk];
      end
    end

    always_ff @(posedge clk) begin
      stream_q <= entry_stream[trk];
    end

    assert property (@(posedge clk) disable iff (!rst_n) failed_q |-> order_ras_fenced[stream_q])
    else $error("rim_order: link reset failed tracker %0d without fencing its stream", trk);
  end

  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ($past(
      ras_order_fence_set
  ) & ~order_ras_fenced) == '0)
  else $error("rim_order: lost-line fence request not taken");

  // Stream order of grants
  // These mirror the formal harness of rim_order. Every listed allocation
  // gets a sequence number, and an ordered entry or read is granted only
  // once every earlier listed entry of its stream has been granted to
  // commit, release or fail, or reported done or failed. A grant leaves the
  // register one cycle after its pick, so the reports count from the cycle
  // after they arrive, and order_resolved_q holds those of the cycles before.
  localparam int unsigned SequenceWidth = 32;

  typedef logic [SequenceWidth-1:0] sequence_t;

  sequence_t alloc_count_q;
  sequence_t order_sequence_q   [NumTrackers];
  stream_t   order_stream_q     [NumTrackers];
  trk_vec_t  order_life_q;
  trk_vec_t  order_waits_q;
  trk_vec_t  order_resolved_q;
  trk_vec_t  order_alloc;
  trk_vec_t  order_final;
  trk_vec_t  order_report;
  trk_vec_t  order_report_q;
  trk_vec_t  order_early;
  logic      order_alloc_listed;

  assign order_alloc_listed = trk_alloc_valid &&
      !((trk_alloc.kind == KIND_READ) && trk_alloc.released);
  assign order_alloc = trk_vec_t'(order_alloc_listed) << trk_alloc.idx;

  always_comb begin
    order_final  = '0;
    order_report = '0;
    for (int unsigned slot = 0; slot < SlotCount; slot++) begin
      if (order_trk_grant[slot].valid) begin
        if (order_trk_grant[slot].kind != GRANT_START) begin
          order_final[order_trk_grant[slot].idx] = 1'b1;
        end
      end
    end
    if (trk_order_done.valid) begin
      order_report[trk_order_done.idx] = 1'b1;
    end
    if (trk_order_fail.valid) begin
      order_report[trk_order_fail.idx] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_count_q    <= '0;
      order_life_q     <= '0;
      order_waits_q    <= '0;
      order_resolved_q <= '0;
      order_report_q   <= '0;
    end else if (link_reset) begin
      order_life_q     <= '0;
      order_resolved_q <= '0;
      order_report_q   <= '0;
    end else begin
      if (order_alloc_listed) begin
        alloc_count_q <= alloc_count_q + 1'b1;
      end
      order_life_q <= (order_life_q & ~order_trk_unlisted_pulse) | order_alloc;
      order_resolved_q <= (order_resolved_q | order_final | order_report_q) & ~order_alloc;
      order_report_q <= order_report & ~order_alloc;
      if (order_alloc_listed) begin
        order_waits_q[trk_alloc.idx] <= (trk_alloc.order_class == ORDER_ORDERED);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (order_alloc_listed) begin
      order_sequence_q[trk_alloc.idx] <= alloc_count_q;
      order_stream_q[trk_alloc.idx]   <= trk_alloc.stream;
    end
  end

  // Find, for each tracker, an earlier entry of its stream still waiting
  always_comb begin
    for (int unsigned index = 0; index < NumTrackers; index++) begin
      order_early[index] = 1'b0;
      for (int unsigned other = 0; other < NumTrackers; other++) begin
        if ((other != index) && order_life_q[other] && !order_resolved_q[other] &&
            !order_final[other] && !order_report_q[other] &&
            (order_stream_q[other] == order_stream_q[index]) &&
            (order_sequence_q[other] < order_sequence_q[index])) begin
          order_early[index] = 1'b1;
        end
      end
    end
  end

  for (genvar slot = 0; slot < SlotCount; slot++) begin : gen_stream_order
    order_grant_t order_grant;

    assign order_grant = order_trk_grant[slot];

    assert property (@(posedge clk) disable iff (!rst_n || link_reset)
        order_grant.valid |-> order_life_q[order_grant.idx])
    else $error("rim_order: grant to tracker %0d that is not listed", order_grant.idx);

    assert property (@(posedge clk) disable iff (!rst_n || link_reset)
        order_grant.valid && order_waits_q[order_grant.idx] |-> !order_early[order_grant.idx])
    else
      $error(
          "rim_order: tracker %0d granted ahead of an earlier entry of its stream", order_grant.idx
      );

    assert property (@(posedge clk) disable iff (!rst_n || link_reset)
        order_grant.valid && (order_grant.kind != GRANT_START) |->
        !order_resolved_q[order_grant.idx])
    else $error("rim_order: tracker %0d committed, released or failed twice", order_grant.idx);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      order_trk_grant[0].valid && order_trk_grant[1].valid |->
      order_trk_grant[0].idx != order_trk_grant[1].idx)
  else $error("rim_order: one tracker in both grant slots");

endmodule

bind rim_order rim_order_checker u_order_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .link_reset              (link_reset),
    .axi_order_burst_valid   (axi_order_burst_valid),
    .order_axi_burst_ready   (order_axi_burst_ready),
    .order_axi_burst_id      (order_axi_burst_id),
    .axi_order_burst         (axi_order_burst),
    .trk_alloc_valid         (trk_alloc_valid),
    .trk_alloc               (trk_alloc),
    .trk_order_commit_ready  (trk_order_commit_ready),
    .trk_order_start_ready   (trk_order_start_ready),
    .order_trk_grant         (order_trk_grant),
    .trk_order_done          (trk_order_done),
    .trk_order_fail          (trk_order_fail),
    .order_trk_unlisted_pulse(order_trk_unlisted_pulse),
    .order_trk_stream_busy   (order_trk_stream_busy),
    .s_axi_bvalid            (s_axi_bvalid),
    .s_axi_bready            (s_axi_bready),
    .s_axi_bid               (s_axi_bid),
    .s_axi_bresp             (s_axi_bresp),
    .order_ras_fenced        (order_ras_fenced),
    .ras_order_fence_set     (ras_order_fence_set),
    .stream_listed           (u_trackers.stream_listed_q),
    .pair_listed             (u_trackers.pair_listed_q),
    .pair_head               (u_trackers.pair_head_q),
    .pair_tail               (u_trackers.pair_tail_q),
    .resolved                (u_trackers.resolved_q),
    .permitted               (u_trackers.permitted_q),
    .marked                  (u_trackers.mark_q),
    .is_read                 (u_trackers.read_q),
    .is_relaxed              (u_trackers.relaxed_q),
    .entry_stream            (u_trackers.stream_q),
    .window_idx              (u_streams.window_idx_q),
    .window_count            (u_streams.window_count_q),
    .list_length             (u_streams.list_length_q),
    .pop_count               (u_streams.pop_count),
    .fetch_count             (u_streams.fetch_count),
    .fetch_port              (u_streams.port_q),
    .front_head              (u_streams.front_head_q),
    .join_valid              (join_q.valid),
    .join_idx                (join_q.idx),
    .picked                  (final_window_pick | final_vector_pick),
    .lead                    (u_streams.lead_q),
    .lead_one                (u_streams.lead_one_q),
    .lead_fetch_count        (u_streams.lead_fetch_count),
    .lead_skip               (u_streams.lead_skip_q),
    .delayed_pop_valid       (u_streams.delayed_pop_valid_q),
    .delayed_pop_stream      (u_streams.delayed_pop_stream_q),
    .refresh_valid           (u_streams.refresh_valid),
    .refresh_stream          (u_streams.refresh_stream),
    .open_count              (u_trackers.open_count_closed),
    .record_open             (u_bursts.open_q),
    .record_pending          (u_bursts.pending_q),
    .record_event            (record_event)
);
