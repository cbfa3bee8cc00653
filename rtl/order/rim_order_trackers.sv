// Per-tracker order state

module rim_order_trackers
  import rim_pkg::*;
  import rim_order_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                link_reset,
    input  trk_vec_t                            trk_order_commit_ready,
    input  trk_vec_t                            trk_order_start_ready,
    input  join_entry_t                         join_entry,
    input  arrival_t                            join_arrival,
    input  logic                                join_mark,
    input  slot_action_t [       SlotCount-1:0] final_slot,
    input  trk_vec_t                            window_pick,
    input  trk_vec_t                            vector_pick,
    input  trk_vec_t                            window_open,
    input  trk_ref_t                            done_ref,
    input  trk_ref_t                            fail_ref,
    input  fence_event_t [ FenceEventCount-1:0] fence_event,
    input  stream_vec_t                         fence_clear,
    input  logic                                vector_hold,
    input  logic         [       SlotCount-1:0] vector_used,
    output entry_code_e  [     NumTrackers-1:0] trk_code,
    output stream_t      [     NumTrackers-1:0] trk_stream,
    output slot_action_t [       SlotCount-1:0] vector_slot,
    output trk_vec_t     [       SlotCount-1:0] vector_choice,
    output trk_vec_t                            order_trk_unlisted_pulse,
    output entry_info_t                         done_info,
    output entry_info_t                         fail_info,
    input  trk_idx_t     [RecordEventCount-1:0] record_idx,
    output wr_burst_id_t [RecordEventCount-1:0] record_burst,
    output logic         [RecordEventCount-1:0] record_read,
    output stream_vec_t                         reset_fence
);

  // Membership and progress flags
  trk_vec_t     stream_listed_q;
  trk_vec_t     pair_listed_q;
  trk_vec_t     pair_head_q;
  trk_vec_t     pair_tail_q;
  trk_vec_t     resolved_q;
  trk_vec_t     permitted_q;
  trk_vec_t     mark_q;
  trk_vec_t     read_q;
  trk_vec_t     relaxed_q;
  trk_vec_t     id_ordered_q;
  trk_vec_t     unlisted_pulse_q;
  trk_vec_t     unlisted_late_q;

  // Entry attributes
  // Attributes are written at join and read only for listed entries or for
  // an entry named by an event, so they stay unreset.
  stream_t      stream_q         [NumTrackers];
  axi_id_t      id_q             [NumTrackers];
  wr_burst_id_t burst_q          [NumTrackers];
  arrival_t     arrival_q        [NumTrackers];
  trk_idx_t     pair_next_q      [NumTrackers];

  // Decode the events
  logic         join_write;
  logic         join_listed;
  logic         join_pair;
  trk_vec_t     join_hit;
  trk_vec_t     slot_pop_hit;
  trk_vec_t     slot_grant_hit;
  trk_vec_t     slot_resolve_hit;
  trk_vec_t     done_hit;
  trk_vec_t     fail_hit;
  trk_vec_t     vector_fail;
  trk_vec_t     vector_commit;

  assign join_write  = join_entry.valid && !link_reset;
  assign join_listed = join_write && join_entry.listed;
  assign join_pair   = join_listed && (join_entry.kind != KIND_READ);

  // Take the picks as tracker vectors
  // Each picked tracker acts on its own entry code or vector request, so
  // the picks never pass through an index.
  always_comb begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      entry_code_e code;
      logic        vector_resolves;
      code = trk_code[trk];
      vector_resolves = vector_fail[trk] || vector_commit[trk];
      join_hit[trk] = join_write && (join_entry.idx == trk_idx_t'(trk));
      slot_pop_hit[trk] = window_pick[trk] && code_pops(code);
      slot_grant_hit[trk] = (window_pick[trk] && (code != CODE_PASS) && (code != CODE_IDLE)) ||
          vector_pick[trk];
      slot_resolve_hit[trk] = (window_pick[trk] && ((code == CODE_COMMIT) ||
          (code == CODE_RELEASE) || (code == CODE_FAIL))) || (vector_pick[trk] && vector_resolves);
      done_hit[trk] = done_ref.valid && (done_ref.idx == trk_idx_t'(trk));
      fail_hit[trk] = fail_ref.valid && (fail_ref.idx == trk_idx_t'(trk));
    end
  end

  // Entry codes for the stream windows
  always_comb begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      trk_code[trk] = entry_code(
        resolved_q[trk],
        permitted_q[trk],
        mark_q[trk],
        read_q[trk],
        trk_order_commit_ready[trk],
        trk_order_start_ready[trk]
      );
    end
  end

  // Grants away from the stream heads
  // Relaxed entries are granted wherever they stand, and ID-ordered entries
  // at the head of their pair list. A marked ID-ordered entry fails there
  // without waiting to be ready. A stream head that the window may pick is
  // left to the window, so a vector pick never names the window's entry.
  trk_vec_t vector_request;
  trk_vec_t vector_first;
  trk_vec_t vector_last;
  logic     vector_first_valid;
  logic     vector_last_valid;

  always_comb begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      logic ready;
      logic open;
      ready = trk_order_commit_ready[trk] || trk_order_start_ready[trk];
      open = !resolved_q[trk] && !permitted_q[trk];
      vector_fail[trk] = id_ordered_q[trk] && mark_q[trk];
      vector_commit[trk] = trk_order_commit_ready[trk];
      vector_request[trk] = open && !window_open[trk] &&
          ((stream_listed_q[trk] && relaxed_q[trk] && ready) ||
           (pair_head_q[trk] && id_ordered_q[trk] && !vector_hold && (ready || mark_q[trk])));
    end
  end

  rim_order_pick2 #(
      .Width(NumTrackers)
  ) u_vector_pick (
      .clk             (clk),
      .rst_n           (rst_n),
      .request_in      (vector_request),
      .advance_first_in(vector_used[0]),
      .advance_last_in (vector_used[1]),
      .first_out       (vector_first),
      .first_valid_out (vector_first_valid),
      .last_out        (vector_last),
      .last_valid_out  (vector_last_valid)
  );

  // Read out the picked entries
  always_comb begin
    trk_idx_t first_idx;
    trk_idx_t last_idx;
    logic     first_fail;
    logic     last_fail;
    logic     first_commit;
    logic     last_commit;
    first_idx = '0;
    last_idx = '0;
    first_fail = 1'b0;
    last_fail = 1'b0;
    first_commit = 1'b0;
    last_commit = 1'b0;
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      first_idx |= {TrkIdxWidth{vector_first[trk]}} & trk_idx_t'(trk);
      last_idx |= {TrkIdxWidth{vector_last[trk]}} & trk_idx_t'(trk);
      first_fail |= vector_first[trk] && vector_fail[trk];
      last_fail |= vector_last[trk] && vector_fail[trk];
      first_commit |= vector_first[trk] && vector_commit[trk];
      last_commit |= vector_last[trk] && vector_commit[trk];
    end

    vector_choice[0] = vector_first;
    vector_choice[1] = vector_last & {NumTrackers{vector_last_valid}};

    vector_slot[0].valid = vector_first_valid;
    vector_slot[0].idx = first_idx;
    vector_slot[0].pop = 1'b0;
    vector_slot[0].grant = 1'b1;
    vector_slot[0].kind = first_fail ? GRANT_FAIL : (first_commit ? GRANT_COMMIT : GRANT_START);
    vector_slot[1].valid = vector_last_valid;
    vector_slot[1].idx = last_idx;
    vector_slot[1].pop = 1'b0;
    vector_slot[1].grant = 1'b1;
    vector_slot[1].kind = last_fail ? GRANT_FAIL : (last_commit ? GRANT_COMMIT : GRANT_START);
  end

  // Pair list pops
  // A resolved pair head leaves its pair list, and the entry after it becomes
  // the head. Two pops are taken per cycle, from different pairs or not. A
  // link reset clears the pair flags at the registers, so it stays off the
  // pick's requests.
  trk_vec_t pair_pop_request;
  trk_vec_t pair_pop_first;
  trk_vec_t pair_pop_last;
  logic     pair_pop_first_valid;
  logic     pair_pop_last_valid;
  trk_vec_t pair_pop;
  trk_vec_t pair_successor;

  assign pair_pop_request = pair_listed_q & pair_head_q & resolved_q;

  rim_order_pick2 #(
      .Width(NumTrackers)
  ) u_pair_pick (
      .clk             (clk),
      .rst_n           (rst_n),
      .request_in      (pair_pop_request),
      .advance_first_in(1'b1),
      .advance_last_in (1'b0),
      .first_out       (pair_pop_first),
      .first_valid_out (pair_pop_first_valid),
      .last_out        (pair_pop_last),
      .last_valid_out  (pair_pop_last_valid)
  );

  assign pair_pop = pair_pop_first | (pair_pop_last & {NumTrackers{pair_pop_last_valid}});

  always_comb begin
    trk_idx_t first_next;
    trk_idx_t last_next;
    logic     first_more;
    logic     last_more;
    first_next = '0;
    last_next  = '0;
    first_more = 1'b0;
    last_more  = 1'b0;
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      first_next |= {TrkIdxWidth{pair_pop_first[trk]}} & pair_next_q[trk];
      last_next |= {TrkIdxWidth{pair_pop_last[trk]}} & pair_next_q[trk];
      first_more |= pair_pop_first[trk] && !pair_tail_q[trk];
      last_more |= pair_pop_last[trk] && !pair_tail_q[trk];
    end
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      pair_successor[trk] =
          (pair_pop_first_valid && first_more && (first_next == trk_idx_t'(trk))) ||
          (pair_pop_last_valid && last_more && (last_next == trk_idx_t'(trk)));
    end
  end

  // Pair tail search at join
  trk_vec_t pair_match;
  logic     join_pair_head;

  always_comb begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      pair_match[trk] = join_pair && pair_listed_q[trk] && pair_tail_q[trk] &&
          (stream_q[trk] == join_entry.stream) && (id_q[trk] == join_entry.id);
    end
  end

  assign join_pair_head = !(|pair_match) || (|(pair_match & pair_pop));

  // Fence marks
  // An entry behind a failed one in its stream is marked and fails at its
  // permission point. A clear of the stream in the same cycle wins over a
  // marking request, which comes from a failure one cycle older.
  trk_vec_t clear_hit;
  trk_vec_t fence_hit;

  always_comb begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      clear_hit[trk] = fence_clear[stream_q[trk]];
      fence_hit[trk] = 1'b0;
      for (int unsigned event_index = 0; event_index < FenceEventCount; event_index++) begin
        fence_hit[trk] |= fence_event[event_index].valid && stream_listed_q[trk] &&
            !relaxed_q[trk] && (stream_q[trk] == fence_event[event_index].stream) &&
            (fence_event[event_index].unlisted ||
             arrival_later(arrival_q[trk], fence_event[event_index].arrival));
      end
    end
  end

  // Next flags
  trk_vec_t stream_listed_next;
  trk_vec_t pair_listed_next;
  trk_vec_t pair_head_next;
  trk_vec_t pair_tail_next;
  trk_vec_t resolved_next;
  trk_vec_t permitted_next;
  trk_vec_t mark_next;
  trk_vec_t unlisted_pulse_next;

  always_comb begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      if (join_hit[trk]) begin
        stream_listed_next[trk] = join_listed;
        pair_listed_next[trk] = join_pair;
        pair_head_next[trk] = join_pair && join_pair_head;
        pair_tail_next[trk] = join_pair;
        resolved_next[trk] = 1'b0;
        permitted_next[trk] = 1'b0;
        mark_next[trk] = join_mark;
      end else begin
        stream_listed_next[trk] = stream_listed_q[trk] && !slot_pop_hit[trk];
        pair_listed_next[trk] = pair_listed_q[trk] && !pair_pop[trk];
        pair_head_next[trk] = (pair_head_q[trk] && !pair_pop[trk]) || pair_successor[trk];
        pair_tail_next[trk] = pair_tail_q[trk] && !pair_pop[trk] && !pair_match[trk];
        resolved_next[trk] = resolved_q[trk] || slot_resolve_hit[trk] || done_hit[trk] ||
            fail_hit[trk];
        permitted_next[trk] = permitted_q[trk] || slot_grant_hit[trk] || fail_hit[trk];
        mark_next[trk] = !clear_hit[trk] && (mark_q[trk] || fence_hit[trk]);
      end
      unlisted_pulse_next[trk] = (stream_listed_q[trk] || pair_listed_q[trk]) &&
          !stream_listed_next[trk] && !pair_listed_next[trk];
    end
  end

  // Flag registers
  // A link reset empties every list without pulses, because rim_trk clears
  // all of its trackers itself.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_listed_q <= '0;
      pair_listed_q <= '0;
      pair_head_q <= '0;
      pair_tail_q <= '0;
      resolved_q <= '0;
      permitted_q <= '0;
      mark_q <= '0;
      unlisted_pulse_q <= '0;
    end else if (link_reset) begin
      stream_listed_q <= '0;
      pair_listed_q <= '0;
      pair_head_q <= '0;
      pair_tail_q <= '0;
      resolved_q <= '0;
      permitted_q <= '0;
      mark_q <= '0;
      unlisted_pulse_q <= '0;
    end else begin
      stream_listed_q <= stream_listed_next;
      pair_listed_q <= pair_listed_next;
      pair_head_q <= pair_head_next;
      pair_tail_q <= pair_tail_next;
      resolved_q <= resolved_next;
      permitted_q <= permitted_next;
      mark_q <= mark_next;
      unlisted_pulse_q <= unlisted_pulse_next;
    end
  end

  // Entry classes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
      relaxed_q <= '0;
      id_ordered_q <= '0;
    end else if (join_write) begin
      read_q[join_entry.idx] <= (join_entry.kind == KIND_READ);
      relaxed_q[join_entry.idx] <= (join_entry.kind != KIND_READ) &&
          (join_entry.order_class == ORDER_RELAXED);
      id_ordered_q[join_entry.idx] <= (join_entry.kind != KIND_READ) &&
          (join_entry.order_class == ORDER_ID_ORDERED);
    end
  end

  // Entry attributes
  always_ff @(posedge clk) begin
    if (join_write) begin
      stream_q[join_entry.idx] <= join_entry.stream;
      id_q[join_entry.idx] <= join_entry.id;
      burst_q[join_entry.idx] <= join_entry.burst;
      arrival_q[join_entry.idx] <= join_arrival;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      if (pair_match[trk]) begin
        pair_next_q[trk] <= join_entry.idx;
      end
    end
  end

  // Delay the pulses
  // rim_trk takes a grant one cycle after its pick, so a pulse for an entry
  // that a grant popped waits one more cycle, to reach rim_trk one cycle
  // after that grant as before. A link reset drops the pulses in flight.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unlisted_late_q <= '0;
    end else if (link_reset) begin
      unlisted_late_q <= '0;
    end else begin
      unlisted_late_q <= unlisted_pulse_q;
    end
  end

  assign order_trk_unlisted_pulse = unlisted_late_q;

  always_comb begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      trk_stream[trk] = stream_q[trk];
    end
  end

  // Look up the entries named by events
  assign done_info.stream   = stream_q[done_ref.idx];
  assign done_info.arrival  = arrival_q[done_ref.idx];
  assign done_info.listed   = stream_listed_q[done_ref.idx];
  assign done_info.resolved = resolved_q[done_ref.idx];
  assign fail_info.stream   = stream_q[fail_ref.idx];
  assign fail_info.arrival  = arrival_q[fail_ref.idx];
  assign fail_info.listed   = stream_listed_q[fail_ref.idx];
  assign fail_info.resolved = resolved_q[fail_ref.idx];

  // Unfinished writes per stream
  // Each stream counts its listed writes and atomics that are not resolved.
  // A join adds one at once. The events that resolve such entries are
  // registered and take one off a cycle later, so the counts stay off the
  // grant paths. counted_q marks the entries that the counts hold, and an
  // event naming a tracker that an earlier event of the cycle names too is
  // counted once.
  localparam int unsigned CloseEventCount = SlotCount + 2;

  trk_idx_t     [CloseEventCount-1:0] close_idx;
  logic         [CloseEventCount-1:0] close_request;
  trk_idx_t     [CloseEventCount-1:0] close_idx_q;
  logic         [CloseEventCount-1:0] close_request_q;
  logic         [CloseEventCount-1:0] close_valid;
  stream_t      [CloseEventCount-1:0] close_stream;
  trk_vec_t                           counted_q;
  trk_vec_t                           counted_next;
  list_length_t                       open_count_q      [NumStreams];
  list_length_t                       open_count_closed [NumStreams];
  list_length_t                       open_count_next   [NumStreams];
  stream_vec_t                        open_count_enable;

  // Collect the events of this cycle
  // A report naming the tracker that joins in the same cycle concerns the
  // entry that left it, which the counts no longer hold. A grant never names
  // the joining tracker, which is listed only from the next cycle, so the
  // grant slots skip that compare.
  always_comb begin
    for (int unsigned slot = 0; slot < SlotCount; slot++) begin
      close_idx[slot] = final_slot[slot].idx;
      close_request[slot] = final_slot[slot].valid && final_slot[slot].grant &&
          (final_slot[slot].kind != GRANT_START);
    end
    close_idx[SlotCount] = done_ref.idx;
    close_request[SlotCount] = done_ref.valid;
    close_idx[SlotCount+1] = fail_ref.idx;
    close_request[SlotCount+1] = fail_ref.valid;
    for (int unsigned event_index = SlotCount; event_index < CloseEventCount; event_index++) begin
      close_request[event_index] &= !(join_write && (join_entry.idx == close_idx[event_index]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_request_q <= '0;
    end else if (link_reset) begin
      close_request_q <= '0;
    end else begin
      close_request_q <= close_request;
    end
  end

  always_ff @(posedge clk) begin
    close_idx_q <= close_idx;
  end

  // Qualify the registered events
  always_comb begin
    for (int unsigned event_index = 0; event_index < CloseEventCount; event_index++) begin
      logic repeated;
      repeated = 1'b0;
      for (int unsigned earlier = 0; earlier < event_index; earlier++) begin
        repeated |= close_request_q[earlier] && (close_idx_q[earlier] == close_idx_q[event_index]);
      end
      close_valid[event_index] = close_request_q[event_index] && !repeated &&
          counted_q[close_idx_q[event_index]];
      close_stream[event_index] = stream_q[close_idx_q[event_index]];
    end
  end

  // Counted entries
  always_comb begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      logic closed;
      closed = 1'b0;
      for (int unsigned event_index = 0; event_index < CloseEventCount; event_index++) begin
        closed |= close_request_q[event_index] && (close_idx_q[event_index] == trk_idx_t'(trk));
      end
      counted_next[trk] = join_hit[trk] ? join_pair : (counted_q[trk] && !closed);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_q <= '0;
    end else if (link_reset) begin
      counted_q <= '0;
    end else begin
      counted_q <= counted_next;
    end
  end

  // Take off the registered events, then add the join
  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      logic joined;
      logic closed;
      joined = join_pair && (join_entry.stream == stream_t'(stream));
      closed = 1'b0;
      open_count_closed[stream] = open_count_q[stream];
      for (int unsigned event_index = 0; event_index < CloseEventCount; event_index++) begin
        if (close_valid[event_index] && (close_stream[event_index] == stream_t'(stream))) begin
          open_count_closed[stream] = open_count_closed[stream] - list_length_t'(1);
          closed = 1'b1;
        end
      end
      open_count_next[stream]   = open_count_closed[stream] + list_length_t'(joined);
      open_count_enable[stream] = joined || closed;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        open_count_q[stream] <= '0;
      end
    end else if (link_reset) begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        open_count_q[stream] <= '0;
      end
    end else begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        if (open_count_enable[stream]) begin
          open_count_q[stream] <= open_count_next[stream];
        end
      end
    end
  end

  // Streams with an unfinished write or atomic
  // The events of the cycle before still count as closed. An entry joining in
  // the reset cycle counts too, because the reset fails it before it is listed.
  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      reset_fence[stream] = (open_count_closed[stream] != '0) ||
          (join_entry.valid && join_entry.listed && (join_entry.kind != KIND_READ) &&
           (join_entry.stream == stream_t'(stream)));
    end
  end

  always_comb begin
    for (int unsigned event_index = 0; event_index < RecordEventCount; event_index++) begin
      record_burst[event_index] = burst_q[record_idx[event_index]];
      record_read[event_index]  = read_q[record_idx[event_index]];
    end
  end

endmodule
