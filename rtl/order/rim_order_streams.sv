// Stream order lists

module rim_order_streams
  import rim_pkg::*;
  import rim_order_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               link_reset,
    input  entry_code_e  [    NumTrackers-1:0] trk_code,
    input  stream_t      [    NumTrackers-1:0] trk_stream,
    input  fence_event_t [FenceEventCount-1:0] fence_event_next,
    input  logic                               single_slot,
    input  logic                               join_valid,
    input  trk_idx_t                           join_idx,
    input  stream_t                            join_stream,
    output arrival_t                           join_arrival,
    output slot_action_t [      SlotCount-1:0] window_slot,
    output stream_vec_t                        stream_occupied_next
);

  typedef logic [EntryCodeWidth-1:0] code_bits_t;

  // Per-stream lists
  // Each window holds the first entries of its list in order. Entries beyond
  // the window are reached through the links of the last window entry.
  window_t                       window_idx_q  [ NumStreams];
  window_count_t                 window_count_q[ NumStreams];
  list_length_t                  list_length_q [ NumStreams];
  trk_idx_t                      tail_q        [ NumStreams];
  trk_idx_t                      tail_prev_q   [ NumStreams];
  arrival_t                      arrival_q     [ NumStreams];

  // Links to the next entry and to the one after it
  // Links are read only for listed entries whose successors have joined, so
  // they are datapath and stay unreset.
  trk_idx_t                      next_q        [NumTrackers];
  trk_idx_t                      next2_q       [NumTrackers];

  fetch_port_t   [SlotCount-1:0] port_q;
  fetch_port_t   [SlotCount-1:0] port_d;

  // Window head flags
  // Each tracker knows whether it is the head of its stream's window, so the
  // stream pick works on a tracker vector. Reading the entry codes through
  // the window indices would take a tracker-wide selection per stream.
  trk_vec_t                      front_head_q;

  logic                          join_listed;

  assign join_listed = join_valid && !link_reset;

  // Head holds
  // A head waits in the cycle in which its stream is being marked. The holds
  // are registered from the fence events one cycle ahead, with the stream of
  // a tracker that joins in that cycle, so the stream pick starts from flops.
  trk_vec_t hold_q;
  trk_vec_t hold_next;

  always_comb begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      stream_t stream_next;
      stream_next = (join_listed && (join_idx == trk_idx_t'(trk))) ? join_stream : trk_stream[trk];
      hold_next[trk] = 1'b0;
      for (int unsigned event_index = 0; event_index < FenceEventCount; event_index++) begin
        hold_next[trk] |= fence_event_next[event_index].valid &&
            (fence_event_next[event_index].stream == stream_next);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else begin
      hold_q <= hold_next;
    end
  end

  // Head actions
  // A tracker acts at the head unless its stream is being marked. A link
  // reset discards the head actions after the pick, in rim_order and at the
  // registers here, so it stays off the pick's requests.
  trk_vec_t head_act;

  always_comb begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      head_act[trk] = front_head_q[trk] && !hold_q[trk] && (trk_code[trk] != CODE_IDLE);
    end
  end

  // Stream selection
  // The first stream may take both slots, its head and the entry behind it.
  // Otherwise the second slot goes to the head of the last stream in order.
  // In a single-slot cycle the second slot is left to the vector grants.
  // Every stream has one head at most, so picking among the head trackers
  // picks among the streams.
  trk_vec_t head_first;
  trk_vec_t head_last;
  logic     stream_first_valid;
  logic     stream_last_valid;
  logic     first_double;
  logic     last_used;

  rim_order_pick2 #(
      .Width(NumTrackers)
  ) u_stream_pick (
      .clk             (clk),
      .rst_n           (rst_n),
      .request_in      (head_act),
      .advance_first_in(!link_reset),
      .advance_last_in (1'b0),
      .first_out       (head_first),
      .first_valid_out (stream_first_valid),
      .last_out        (head_last),
      .last_valid_out  (stream_last_valid)
  );

  // Read out the chosen heads
  trk_idx_t   first_head_idx;
  trk_idx_t   last_head_idx;
  code_bits_t first_head_bits;
  code_bits_t last_head_bits;
  stream_t    first_stream;
  stream_t    last_stream;

  always_comb begin
    first_head_idx = '0;
    last_head_idx = '0;
    first_head_bits = '0;
    last_head_bits = '0;
    first_stream = '0;
    last_stream = '0;
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      first_head_idx |= {TrkIdxWidth{head_first[trk]}} & trk_idx_t'(trk);
      last_head_idx |= {TrkIdxWidth{head_last[trk]}} & trk_idx_t'(trk);
      first_head_bits |= {EntryCodeWidth{head_first[trk]}} & code_bits_t'(trk_code[trk]);
      last_head_bits |= {EntryCodeWidth{head_last[trk]}} & code_bits_t'(trk_code[trk]);
      first_stream |= {StreamWidth{head_first[trk]}} & trk_stream[trk];
      last_stream |= {StreamWidth{head_last[trk]}} & trk_stream[trk];
    end
  end

  // Read the entry behind the first head
  // Only the first stream may take two slots, so one selection through its
  // window serves every stream.
  trk_idx_t    first_second_idx;
  entry_code_e first_second_code;
  logic        first_second_act;

  assign first_second_idx = window_idx_q[first_stream][1];
  assign first_second_code = trk_code[first_second_idx];
  assign first_second_act = (window_count_q[first_stream] > window_count_t'(1)) &&
      (first_second_code != CODE_IDLE);

  // Decode the chosen codes
  entry_code_e first_head_code;
  entry_code_e last_head_code;
  logic        first_head_pops;
  logic        first_second_pops;
  logic        last_head_pops;

  assign first_head_code = entry_code_e'(first_head_bits);
  assign last_head_code = entry_code_e'(last_head_bits);
  assign first_head_pops = code_pops(first_head_code);
  assign first_second_pops = code_pops(first_second_code);
  assign last_head_pops = code_pops(last_head_code);

  assign first_double = stream_first_valid && first_head_pops && first_second_act && !single_slot;
  assign last_used = stream_last_valid && !first_double && !single_slot;

  always_comb begin
    window_slot[0] = code_slot(stream_first_valid, first_head_idx, first_head_code);
    if (first_double) begin
      window_slot[1] = code_slot(1'b1, first_second_idx, first_second_code);
    end else begin
      window_slot[1] = code_slot(last_used, last_head_idx, last_head_code);
    end
  end

  // Decode the chosen streams
  stream_vec_t  stream_first;
  stream_vec_t  stream_last;
  fetch_count_t first_pop_count;
  fetch_count_t last_pop_count;

  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      stream_first[stream] = stream_first_valid && (first_stream == stream_t'(stream));
      stream_last[stream]  = last_used && (last_stream == stream_t'(stream));
    end
  end

  assign first_pop_count = fetch_count_t'(first_head_pops) +
      fetch_count_t'(first_double && first_second_pops);
  assign last_pop_count = fetch_count_t'(last_head_pops);

  // Count the pops of each stream
  fetch_count_t pop_count[NumStreams];

  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      pop_count[stream] = '0;
      if (stream_first[stream]) begin
        pop_count[stream] = first_pop_count;
      end else if (stream_last[stream]) begin
        pop_count[stream] = last_pop_count;
      end
    end
  end

  // Read the links for the windows
  trk_idx_t [SlotCount-1:0] port_next;
  trk_idx_t [SlotCount-1:0] port_next2;

  always_comb begin
    for (int unsigned port = 0; port < SlotCount; port++) begin
      port_next[port]  = next_q[port_q[port].addr];
      port_next2[port] = next2_q[port_q[port].addr];
    end
  end

  // Window updates
  // A stream keeps its window full or holds every listed entry in it, and
  // only a popping stream gains room, so only the streams in the two slots
  // ever need a link read.
  window_t       window_next      [NumStreams];
  window_count_t window_count_next[NumStreams];
  list_length_t  list_length_next [NumStreams];
  stream_vec_t   join_here;
  stream_vec_t   join_direct;
  stream_vec_t   window_enable;
  fetch_count_t  fetch_count      [NumStreams];
  trk_idx_t      fetch_addr       [NumStreams];

  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      fetch_count_t  deliver_count;
      trk_idx_t      deliver_first;
      trk_idx_t      deliver_second;
      window_count_t kept;
      window_count_t filled;
      list_length_t  unfetched;
      window_count_t room;
      fetch_count_t  fetch_limit;

      // Take the link read of this stream
      deliver_count  = '0;
      deliver_first  = '0;
      deliver_second = '0;
      for (int unsigned port = 0; port < SlotCount; port++) begin
        if (port_q[port].valid && (port_q[port].stream == stream_t'(stream))) begin
          deliver_count  = port_q[port].count;
          deliver_first  = port_next[port];
          deliver_second = port_next2[port];
        end
      end

      // Shift out pops, append read entries, then a joining entry
      kept = window_count_q[stream] - window_count_t'(pop_count[stream]);
      filled = kept + window_count_t'(deliver_count);
      join_here[stream] = join_listed && (join_stream == stream_t'(stream));
      join_direct[stream] = join_here[stream] && (filled < window_count_t'(WindowDepth)) &&
          (list_length_q[stream] ==
           list_length_t'(window_count_q[stream]) + list_length_t'(deliver_count));

      for (int unsigned slot = 0; slot < WindowDepth; slot++) begin
        window_index_t source;
        source = window_index_t'(slot) + window_index_t'(pop_count[stream]);
        if (window_count_t'(slot) < kept) begin
          window_next[stream][slot] = window_idx_q[stream][source];
        end else if (window_count_t'(slot) < filled) begin
          window_next[stream][slot] = (window_count_t'(slot) == kept) ? deliver_first :
              deliver_second;
        end else if ((window_count_t'(slot) == filled) && join_direct[stream]) begin
          window_next[stream][slot] = join_idx;
        end else begin
          window_next[stream][slot] = window_idx_q[stream][slot];
        end
      end

      window_count_next[stream] = filled + window_count_t'(join_direct[stream]);
      list_length_next[stream] = list_length_q[stream] - list_length_t'(pop_count[stream]) +
          list_length_t'(join_here[stream]);
      window_enable[stream] = (pop_count[stream] != '0) || (deliver_count != '0) ||
          join_direct[stream];

      // Size the link read for the next cycle
      unfetched = list_length_next[stream] - list_length_t'(window_count_next[stream]);
      room = window_count_t'(WindowDepth) - window_count_next[stream];
      fetch_limit = (room > window_count_t'(LinksPerRead)) ? fetch_count_t'(LinksPerRead) :
          fetch_count_t'(room);
      fetch_count[stream] = (unfetched > list_length_t'(fetch_limit)) ? fetch_limit :
          fetch_count_t'(unfetched);
      fetch_addr[stream] = window_next[stream][window_index_t'(window_count_next[stream]) -
          window_index_t'(1)];
    end
  end

  // Point the link reads at the slot streams
  fetch_count_t first_fetch_count;
  fetch_count_t last_fetch_count;
  trk_idx_t     first_fetch_addr;
  trk_idx_t     last_fetch_addr;

  always_comb begin
    first_fetch_count = '0;
    last_fetch_count  = '0;
    first_fetch_addr  = '0;
    last_fetch_addr   = '0;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      first_fetch_count |= {FetchCountWidth{stream_first[stream]}} & fetch_count[stream];
      last_fetch_count |= {FetchCountWidth{stream_last[stream]}} & fetch_count[stream];
      first_fetch_addr |= {TrkIdxWidth{stream_first[stream]}} & fetch_addr[stream];
      last_fetch_addr |= {TrkIdxWidth{stream_last[stream]}} & fetch_addr[stream];
    end

    port_d[0].valid  = stream_first_valid && (first_fetch_count != '0);
    port_d[0].stream = first_stream;
    port_d[0].addr   = first_fetch_addr;
    port_d[0].count  = first_fetch_count;
    port_d[1].valid  = last_used && (last_fetch_count != '0);
    port_d[1].stream = last_stream;
    port_d[1].addr   = last_fetch_addr;
    port_d[1].count  = last_fetch_count;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_q <= '0;
    end else if (link_reset) begin
      port_q <= '0;
    end else begin
      port_q <= port_d;
    end
  end

  // Per-stream state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        window_idx_q[stream]   <= '0;
        window_count_q[stream] <= '0;
        list_length_q[stream]  <= '0;
      end
    end else if (link_reset) begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        window_count_q[stream] <= '0;
        list_length_q[stream]  <= '0;
      end
    end else begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        if (window_enable[stream]) begin
          window_idx_q[stream]   <= window_next[stream];
          window_count_q[stream] <= window_count_next[stream];
        end
        if ((pop_count[stream] != '0) || join_here[stream]) begin
          list_length_q[stream] <= list_length_next[stream];
        end
      end
    end
  end

  // Window heads of the changed streams
  // A stream that pops takes a new head by the shift, its link read or a
  // join. A stream that does not pop keeps its head whenever a link read
  // delivers to it, so there only a joining entry can become the head. The
  // new heads set their flags, and a pop clears them.
  localparam int unsigned FrontPorts = 2;

  stream_t  [FrontPorts-1:0] front_stream;
  logic     [FrontPorts-1:0] front_valid;
  trk_idx_t [FrontPorts-1:0] front_head_idx;
  logic     [FrontPorts-1:0] front_head_valid;
  logic                      join_front_head;

  always_comb begin
    front_stream[0] = first_stream;
    front_valid[0]  = stream_first_valid;
    front_stream[1] = last_stream;
    front_valid[1]  = last_used;
    for (int unsigned port = 0; port < FrontPorts; port++) begin
      front_head_idx[port]   = window_next[front_stream[port]][0];
      front_head_valid[port] = front_valid[port] && (window_count_next[front_stream[port]] != '0);
    end

    // Make a direct join into an empty window the head
    join_front_head = join_direct[join_stream] &&
        (window_count_next[join_stream] == window_count_t'(1));
  end

  // Head flags
  trk_vec_t front_head_next;

  always_comb begin
    logic popped;
    logic enter_head;
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      popped = 1'b0;
      for (int unsigned slot = 0; slot < SlotCount; slot++) begin
        popped |= window_slot[slot].valid && window_slot[slot].pop &&
            (window_slot[slot].idx == trk_idx_t'(trk));
      end
      enter_head = join_front_head && (join_idx == trk_idx_t'(trk));
      for (int unsigned port = 0; port < FrontPorts; port++) begin
        enter_head |= front_head_valid[port] && (front_head_idx[port] == trk_idx_t'(trk));
      end
      front_head_next[trk] = enter_head || (front_head_q[trk] && !popped);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_head_q <= '0;
    end else if (link_reset) begin
      front_head_q <= '0;
    end else begin
      front_head_q <= front_head_next;
    end
  end

  // Tails and arrival numbers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        tail_q[stream] <= '0;
        tail_prev_q[stream] <= '0;
        arrival_q[stream] <= '0;
      end
    end else begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        if (join_here[stream]) begin
          tail_q[stream] <= join_idx;
          tail_prev_q[stream] <= tail_q[stream];
          arrival_q[stream] <= arrival_q[stream] + 1'b1;
        end
      end
    end
  end

  assign join_arrival = arrival_q[join_stream];

  // Link writes at join
  // The joining entry becomes the next entry of the tail and the entry after
  // next of the entry before the tail. A tail that pops in this cycle may
  // still take the write, because its tracker cannot be reused before the
  // write lands.
  trk_idx_t     join_tail;
  trk_idx_t     join_tail_prev;
  list_length_t join_length;

  assign join_tail = tail_q[join_stream];
  assign join_tail_prev = tail_prev_q[join_stream];
  assign join_length = list_length_q[join_stream];

  always_ff @(posedge clk) begin
    if (join_listed && (join_length != '0)) begin
      next_q[join_tail] <= join_idx;
    end
    if (join_listed && (join_length > list_length_t'(1))) begin
      next2_q[join_tail_prev] <= join_idx;
    end
  end

  // Occupancy for the busy flags
  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      stream_occupied_next[stream] = !link_reset && (list_length_next[stream] != '0);
    end
  end

endmodule
