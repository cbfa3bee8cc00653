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
    output trk_vec_t     [      SlotCount-1:0] window_pick,
    output slot_action_t [      SlotCount-1:0] window_slot,
    output trk_vec_t                           window_open,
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
  // the window indices would take a tracker-wide selection per stream. A
  // flag always names a true head, but a head may wait one cycle for its
  // flag after its stream popped or lost the lead.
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

  // Entry actions
  // A tracker acts when its code asks for a grant or a pop and its stream is
  // not being marked. A link reset discards the actions after the pick, in
  // rim_order and at the registers here, so it stays off the pick's requests.
  trk_vec_t entry_act;
  trk_vec_t entry_pops;

  always_comb begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      entry_act[trk]  = !hold_q[trk] && (trk_code[trk] != CODE_IDLE);
      entry_pops[trk] = code_pops(trk_code[trk]);
    end
  end

  // Lead stream
  // The lead stream reads its head and the entry behind it from its window
  // registers, so it can pop two entries in every cycle without waiting for
  // its head flags. A stream that took the lead in the cycle before still
  // holds the head it popped then in its first window slot, and lead_skip_q
  // steps over it. The lead is also kept one-hot, so its registers are
  // selected through narrow AND-OR trees instead of a multiplexer whose
  // select lines fan out to every stream.
  stream_t       lead_q;
  stream_vec_t   lead_one_q;
  logic          lead_skip_q;
  window_t       lead_window;
  window_count_t lead_count;
  list_length_t  lead_length;
  window_index_t lead_head_slot;
  trk_idx_t      lead_head_idx;
  trk_idx_t      lead_second_idx;
  logic          lead_head_present;
  logic          lead_second_present;
  trk_vec_t      lead_head;
  trk_vec_t      lead_second;

  always_comb begin
    lead_window = '0;
    lead_count  = '0;
    lead_length = '0;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      lead_window |= window_idx_q[stream] & {$bits(window_t) {lead_one_q[stream]}};
      lead_count |= window_count_q[stream] & {WindowCountWidth{lead_one_q[stream]}};
      lead_length |= list_length_q[stream] & {LengthWidth{lead_one_q[stream]}};
    end
  end

  assign lead_head_slot = window_index_t'(lead_skip_q);
  assign lead_head_idx = lead_window[lead_head_slot];
  assign lead_second_idx = lead_window[lead_head_slot+window_index_t'(1)];
  assign lead_head_present = lead_count > window_count_t'(lead_skip_q);
  assign lead_second_present = lead_count > (window_count_t'(lead_skip_q) + window_count_t'(1));

  // Decode the lead's entries in two halves
  // Each tracker ANDs one line of each half, so no index bit drives every
  // tracker's compare through a long buffer tree. An index of one bit has no
  // halves.
  localparam int unsigned LowBits = TrkIdxWidth / 2;
  localparam int unsigned HighBits = TrkIdxWidth - LowBits;

  if (LowBits == 0) begin : gen_decode_whole
    always_comb begin
      for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
        lead_head[trk]   = lead_head_present && (lead_head_idx == trk_idx_t'(trk));
        lead_second[trk] = lead_second_present && (lead_second_idx == trk_idx_t'(trk));
      end
    end
  end else begin : gen_decode_halves
    logic [(1 << HighBits)-1:0] head_high;
    logic [ (1 << LowBits)-1:0] head_low;
    logic [(1 << HighBits)-1:0] second_high;
    logic [ (1 << LowBits)-1:0] second_low;

    always_comb begin
      head_high = '0;
      head_low = '0;
      second_high = '0;
      second_low = '0;
      head_high[lead_head_idx[TrkIdxWidth-1:LowBits]] = lead_head_present;
      head_low[lead_head_idx[LowBits-1:0]] = 1'b1;
      second_high[lead_second_idx[TrkIdxWidth-1:LowBits]] = lead_second_present;
      second_low[lead_second_idx[LowBits-1:0]] = 1'b1;
      for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
        lead_head[trk]   = head_high[trk>>LowBits] && head_low[trk%(1<<LowBits)];
        lead_second[trk] = second_high[trk>>LowBits] && second_low[trk%(1<<LowBits)];
      end
    end
  end

  // Lead actions
  logic lead_head_act;
  logic lead_head_pops;
  logic lead_second_act;
  logic lead_second_pops;
  logic lead_double;

  assign lead_head_act = |(lead_head & entry_act);
  assign lead_head_pops = |(lead_head & entry_pops);
  assign lead_second_act = |(lead_second & entry_act);
  assign lead_second_pops = |(lead_second & entry_pops);
  assign lead_double = lead_head_act && lead_head_pops && lead_second_act && !single_slot;

  // Rotation among the other heads
  // Every other stream has one flagged head at most, so picking among the
  // head trackers picks among the streams. A flag of the lead stream can
  // only sit on the lead's head, so leaving out that one tracker leaves out
  // the lead stream.
  trk_vec_t other_request;
  trk_vec_t other_first;
  trk_vec_t other_last;
  logic     other_first_valid;
  logic     other_last_valid;
  logic     other_first_used;

  assign other_request = front_head_q & ~lead_head & entry_act;

  rim_order_pick2 #(
      .Width(NumTrackers)
  ) u_stream_pick (
      .clk             (clk),
      .rst_n           (rst_n),
      .request_in      (other_request),
      .advance_first_in(other_first_used && !link_reset),
      .advance_last_in (1'b0),
      .first_out       (other_first),
      .first_valid_out (other_first_valid),
      .last_out        (other_last),
      .last_valid_out  (other_last_valid)
  );

  // Fill the slots
  // An acting lead head takes the first slot, and the entry behind it the
  // second one when the head pops. Otherwise the first other head in
  // rotation order takes the free slot, and without a lead action the last
  // one takes the second slot. In a single-slot cycle the second slot is
  // left to the vector grants.
  trk_vec_t [SlotCount-1:0] slot_pick;
  logic     [SlotCount-1:0] slot_valid;
  trk_vec_t                 other_popped;
  logic                     other_popped_valid;

  always_comb begin
    slot_pick = '0;
    slot_valid = '0;
    other_first_used = 1'b0;
    other_popped = '0;
    if (lead_head_act) begin
      slot_pick[0]  = lead_head;
      slot_valid[0] = 1'b1;
      if (lead_double) begin
        slot_pick[1]  = lead_second;
        slot_valid[1] = 1'b1;
      end else if (!single_slot && other_first_valid) begin
        slot_pick[1] = other_first;
        slot_valid[1] = 1'b1;
        other_first_used = 1'b1;
        other_popped = other_first;
      end
    end else begin
      slot_pick[0] = other_first;
      slot_valid[0] = other_first_valid;
      other_first_used = other_first_valid;
      if (!single_slot && other_last_valid) begin
        slot_pick[1]  = other_last;
        slot_valid[1] = 1'b1;
        other_popped  = other_last;
      end
    end
    other_popped_valid = |(other_popped & entry_pops);
  end

  assign window_pick = slot_pick;
  assign window_open = front_head_q | lead_head;

  // Read out the chosen entries
  // A chosen entry always acts, so the slot's valid flag skips its code and
  // the merge with the vector grants waits for no code read.
  always_comb begin
    for (int unsigned slot = 0; slot < SlotCount; slot++) begin
      trk_idx_t   idx;
      code_bits_t bits;
      idx  = '0;
      bits = '0;
      for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
        idx |= {TrkIdxWidth{slot_pick[slot][trk]}} & trk_idx_t'(trk);
        bits |= {EntryCodeWidth{slot_pick[slot][trk]}} & code_bits_t'(trk_code[trk]);
      end
      window_slot[slot] = code_slot(slot_valid[slot], idx, entry_code_e'(bits));
      window_slot[slot].valid = slot_valid[slot];
    end
  end

  // Streams of the other heads
  stream_t lead_candidate;
  stream_t other_popped_stream;

  always_comb begin
    lead_candidate = '0;
    other_popped_stream = '0;
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      lead_candidate |= {StreamWidth{other_first[trk]}} & trk_stream[trk];
      other_popped_stream |= {StreamWidth{other_popped[trk]}} & trk_stream[trk];
    end
  end

  // Pops of the lead stream in this cycle
  fetch_count_t lead_pop_count;

  assign lead_pop_count = fetch_count_t'(lead_skip_q) +
      fetch_count_t'(lead_head_act && lead_head_pops) +
      fetch_count_t'(lead_double && lead_second_pops);

  // Delayed pops
  // A head popped through the rotation leaves its window one cycle later, so
  // the window registers take their pops from the lead and from flops only.
  // Its stream gets its next head flag in that cycle and waits for it.
  logic    delayed_pop_valid_q;
  stream_t delayed_pop_stream_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delayed_pop_valid_q  <= 1'b0;
      delayed_pop_stream_q <= '0;
    end else if (link_reset) begin
      delayed_pop_valid_q <= 1'b0;
    end else begin
      delayed_pop_valid_q  <= other_popped_valid;
      delayed_pop_stream_q <= other_popped_stream;
    end
  end

  // Count the pops of each stream
  fetch_count_t pop_count [NumStreams];
  fetch_count_t skip_count[NumStreams];

  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      logic is_lead;
      logic delayed;
      is_lead = lead_one_q[stream];
      delayed = delayed_pop_valid_q && (delayed_pop_stream_q == stream_t'(stream));
      skip_count[stream] = fetch_count_t'(is_lead && lead_skip_q) + fetch_count_t'(delayed);
      pop_count[stream] = (is_lead ? lead_pop_count : '0) + fetch_count_t'(delayed);
    end
  end

  // Hand over the lead
  // The lead stays while its head acts. An idle lead passes to the stream of
  // the first other head, which the rotation chose, or to a stream that joins
  // while the lead has no entries. The stream that loses the lead gets its
  // head flag in the next cycle.
  logic    lead_empty;
  logic    lead_to_other;
  logic    lead_to_join;
  stream_t lead_next;
  logic    old_lead_valid_q;
  stream_t old_lead_q;

  assign lead_empty = (lead_length == list_length_t'(lead_skip_q));
  assign lead_to_other = !lead_head_act && other_first_valid;
  assign lead_to_join = !lead_head_act && !other_first_valid && lead_empty && join_listed &&
      (join_stream != lead_q);
  assign lead_next = lead_to_other ? lead_candidate : (lead_to_join ? join_stream : lead_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q <= '0;
      lead_one_q <= stream_vec_t'(1);
      lead_skip_q <= 1'b0;
      old_lead_valid_q <= 1'b0;
      old_lead_q <= '0;
    end else if (link_reset) begin
      lead_q <= '0;
      lead_one_q <= stream_vec_t'(1);
      lead_skip_q <= 1'b0;
      old_lead_valid_q <= 1'b0;
    end else begin
      lead_q <= lead_next;
      lead_one_q <= stream_vec_t'(1) << lead_next;
      lead_skip_q <= lead_to_other && (|(other_first & entry_pops));
      old_lead_valid_q <= lead_to_other || lead_to_join;
      old_lead_q <= lead_q;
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
  // only a popping stream gains room, so only the lead and the stream with a
  // delayed pop ever need a link read. The lead may fall one entry short for
  // a cycle after it takes over with a delayed pop.
  window_t       window_next      [NumStreams];
  window_count_t window_count_next[NumStreams];
  list_length_t  list_length_next [NumStreams];
  stream_vec_t   join_here;
  stream_vec_t   join_direct;
  stream_vec_t   window_enable;
  fetch_count_t  fetch_count      [NumStreams];
  trk_idx_t      fetch_addr       [NumStreams];
  list_length_t  unfetched_base   [NumStreams];
  fetch_count_t  delivered        [NumStreams];
  stream_vec_t   length_complete;

  // Link read size for an unfetched count and the window count after the update
  function automatic fetch_count_t fetch_size(input list_length_t unfetched,
                                              input window_count_t count_next);
    window_count_t room;
    fetch_count_t  limit;
    room = window_count_t'(WindowDepth) - count_next;
    limit = (room > window_count_t'(LinksPerRead)) ? fetch_count_t'(LinksPerRead) :
        fetch_count_t'(room);
    return (unfetched > list_length_t'(limit)) ? limit : fetch_count_t'(unfetched);
  endfunction

  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      fetch_count_t  deliver_count;
      trk_idx_t      deliver_first;
      trk_idx_t      deliver_second;
      window_count_t kept;
      window_count_t filled;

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
      // The pops cancel out of the unfetched count. Whenever a read is due,
      // the window keeps an entry or takes a delivery and no joining entry,
      // so the read starts behind the last entry delivered or kept, which the
      // pops do not move. Only the room waits for the pops.
      unfetched_base[stream] = list_length_q[stream] + list_length_t'(join_here[stream]) -
          list_length_t'(window_count_q[stream]) - list_length_t'(deliver_count);
      delivered[stream] = deliver_count;
      length_complete[stream] = (list_length_q[stream] ==
          list_length_t'(window_count_q[stream]) + list_length_t'(deliver_count));
      fetch_count[stream] = fetch_size(unfetched_base[stream] - list_length_t'(join_direct[stream]),
                                       window_count_next[stream]);
      if (deliver_count == fetch_count_t'(2)) begin
        fetch_addr[stream] = deliver_second;
      end else if (deliver_count == fetch_count_t'(1)) begin
        fetch_addr[stream] = deliver_first;
      end else begin
        fetch_addr[stream] = window_idx_q[stream][window_index_t'(window_count_q[stream]) -
            window_index_t'(1)];
      end
    end
  end

  // Size the lead's link read
  // The lead's pops come last in the cycle, so its read is sized from its
  // own registers and pop count rather than selected after the per-stream
  // sizes.
  fetch_count_t lead_fetch_count;

  trk_idx_t     lead_fetch_addr;

  always_comb begin
    fetch_count_t  lead_delivered;
    list_length_t  lead_unfetched;
    logic          lead_join;
    logic          lead_complete;
    window_count_t kept;
    window_count_t filled;
    logic          direct;
    lead_delivered = '0;
    lead_unfetched = '0;
    lead_join = 1'b0;
    lead_complete = 1'b0;
    lead_fetch_addr = '0;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      lead_delivered |= delivered[stream] & {FetchCountWidth{lead_one_q[stream]}};
      lead_unfetched |= unfetched_base[stream] & {LengthWidth{lead_one_q[stream]}};
      lead_join |= join_here[stream] && lead_one_q[stream];
      lead_complete |= length_complete[stream] && lead_one_q[stream];
      lead_fetch_addr |= fetch_addr[stream] & {TrkIdxWidth{lead_one_q[stream]}};
    end
    kept = lead_count - window_count_t'(lead_pop_count);
    filled = kept + window_count_t'(lead_delivered);
    direct = lead_join && (filled < window_count_t'(WindowDepth)) && lead_complete;
    lead_fetch_count =
        fetch_size(lead_unfetched - list_length_t'(direct), filled + window_count_t'(direct));
  end

  // Point the link reads at the lead and the delayed pop
  fetch_count_t delayed_fetch_count;

  assign delayed_fetch_count = fetch_count[delayed_pop_stream_q];

  always_comb begin
    port_d[0].valid  = lead_fetch_count != '0;
    port_d[0].stream = lead_q;
    port_d[0].addr   = lead_fetch_addr;
    port_d[0].count  = lead_fetch_count;
    port_d[1].valid  = delayed_pop_valid_q && (delayed_fetch_count != '0);
    port_d[1].stream = delayed_pop_stream_q;
    port_d[1].addr   = fetch_addr[delayed_pop_stream_q];
    port_d[1].count  = delayed_fetch_count;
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

  // Head flag refreshes
  // A stream with a delayed pop reads its next head behind the popped one,
  // and a stream that lost the lead reads its head from the front of its
  // window. Neither can have a link read landing in its first slot.
  localparam int unsigned RefreshPorts = 2;

  logic          [RefreshPorts-1:0] refresh_valid;
  stream_t       [RefreshPorts-1:0] refresh_stream;
  window_index_t [RefreshPorts-1:0] refresh_slot;
  trk_idx_t      [RefreshPorts-1:0] refresh_idx;
  logic          [RefreshPorts-1:0] refresh_present;
  logic                             join_front_head;

  always_comb begin
    refresh_valid[0]  = delayed_pop_valid_q;
    refresh_stream[0] = delayed_pop_stream_q;
    refresh_slot[0]   = window_index_t'(1);
    refresh_valid[1]  = old_lead_valid_q;
    refresh_stream[1] = old_lead_q;
    refresh_slot[1]   = '0;
    for (int unsigned port = 0; port < RefreshPorts; port++) begin
      refresh_idx[port] = window_idx_q[refresh_stream[port]][refresh_slot[port]];
      refresh_present[port] = refresh_valid[port] &&
          (window_count_q[refresh_stream[port]] > window_count_t'(refresh_slot[port]));
    end

    // Make a join into an empty list the head
    join_front_head = join_listed &&
        (list_length_q[join_stream] == list_length_t'(skip_count[join_stream]));
  end

  // Head flags
  trk_vec_t front_head_next;

  always_comb begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      logic popped;
      logic enter_head;
      popped = 1'b0;
      for (int unsigned slot = 0; slot < SlotCount; slot++) begin
        popped |= slot_pick[slot][trk] && entry_pops[trk];
      end
      enter_head = join_front_head && (join_idx == trk_idx_t'(trk));
      for (int unsigned port = 0; port < RefreshPorts; port++) begin
        enter_head |= refresh_present[port] && (refresh_idx[port] == trk_idx_t'(trk));
      end
      front_head_next[trk] = (enter_head || front_head_q[trk]) && !popped;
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
