// Request issue

module rim_req
  import rim_pkg::*;
  import rim_req_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tracker request state
    input  trk_vec_t                      trk_req_want,
    input  req_opcode_e [NumTrackers-1:0] trk_req_opcode,
    input  trk_vec_t                      trk_req_priority,
    input  trk_vec_t                      trk_req_retry_wait,
    input  gen_t        [NumTrackers-1:0] trk_req_gen,
    output trk_ref_t    [  FlitSlots-1:0] req_trk_sent,
    input  trk_ref_t    [  FlitSlots-1:0] trk_req_retry,

    // Line address read port
    output trk_idx_t   [FlitSlots-1:0] req_snp_addr_idx,
    input  line_addr_t [FlitSlots-1:0] snp_req_line_addr,

    // Credit grants from homes
    input rsp_msg_t [FlitSlots-1:0] link_req_grant,

    // REQ flits
    output logic                     req_link_valid,
    input  logic                     link_req_ready,
    output req_msg_t [FlitSlots-1:0] req_link_msg,

    // Link state
    input logic link_drain,
    input logic link_reset
);

  localparam int unsigned KeptWidth = TrkIdxWidth + 1;
  localparam logic [KeptWidth-1:0] KeptMax = '1;

  typedef logic [KeptWidth-1:0] kept_count_t;
  typedef logic [NumHomes-1:0] home_vec_t;

  // One home picked for a credited resend
  typedef struct packed {
    logic  valid;
    home_t home;
  } head_pick_t;

  // Contents of the pick register
  // Slot 0 alone may carry a credited resend. The last picks of each class
  // move the round-robin pointers when the flit is sent.
  typedef struct packed {
    logic [FlitSlots-1:0]     valid;
    trk_idx_t [FlitSlots-1:0] idx;
    logic                     head;
    home_t                    head_home;
    logic                     priority_last_valid;
    trk_idx_t                 priority_last_idx;
    logic                     normal_last_valid;
    trk_idx_t                 normal_last_idx;
  } pick_t;

  // Pick one home in round-robin order
  function automatic head_pick_t round_robin_home(home_vec_t request, home_vec_t above);
    home_vec_t  upper;
    head_pick_t pick;
    upper = request & above;
    pick  = '0;
    for (int home = NumHomes - 1; home >= 0; home--) begin
      if (request[home]) begin
        pick = '{valid: 1'b1, home: home_t'(home)};
      end
    end
    for (int home = NumHomes - 1; home >= 0; home--) begin
      if (upper[home]) begin
        pick = '{valid: 1'b1, home: home_t'(home)};
      end
    end
    return pick;
  endfunction

  // Mark the trackers above an index
  // A tracker is above when its group is, or when it shares the group and its
  // place is above, so every compare is only half the index wide.
  function automatic trk_vec_t trackers_above(trk_idx_t index);
    trk_vec_t above;
    group_t   group;
    place_t   place;
    {group, place} = index;
    for (int unsigned group_index = 0; group_index < NumGroups; group_index++) begin
      for (int unsigned place_index = 0; place_index < GroupSize; place_index++) begin
        above[group_index*GroupSize+place_index] = (group_t'(group_index) > group) |
            ((group_t'(group_index) == group) & (place_t'(place_index) > place));
      end
    end
    return above;
  endfunction

  // Mark the homes above an index
  function automatic home_vec_t homes_above(home_t index);
    home_vec_t above;
    for (int unsigned home = 0; home < NumHomes; home++) begin
      above[home] = (home_t'(home) > index);
    end
    return above;
  endfunction

  // Fill the two slots
  // A credited head takes slot 0, then re-acquisitions, then new requests.
  function automatic pick_t fill_slots(head_pick_t head, trk_idx_t head_idx,
                                       pick_pair_t priority_pick, pick_pair_t normal_pick);
    pick_t pick;
    logic  priority_first_valid;
    logic  priority_second_valid;
    logic  normal_first_valid;
    logic  normal_second_valid;

    priority_first_valid = priority_pick.first_valid;
    priority_second_valid = priority_pick.second_valid;
    normal_first_valid = normal_pick.first_valid;
    normal_second_valid = normal_pick.second_valid;

    pick = '0;
    pick.head = head.valid;
    pick.head_home = head.home;

    if (head.valid) begin
      pick.valid[0] = 1'b1;
      pick.idx[0]   = head_idx;
      if (priority_first_valid) begin
        pick.valid[1] = 1'b1;
        pick.idx[1] = priority_pick.first;
        pick.priority_last_valid = 1'b1;
        pick.priority_last_idx = pick.idx[1];
      end else if (normal_first_valid) begin
        pick.valid[1] = 1'b1;
        pick.idx[1] = normal_pick.first;
        pick.normal_last_valid = 1'b1;
        pick.normal_last_idx = pick.idx[1];
      end
    end else if (priority_first_valid) begin
      pick.valid[0] = 1'b1;
      pick.idx[0] = priority_pick.first;
      pick.priority_last_valid = 1'b1;
      pick.priority_last_idx = pick.idx[0];
      if (priority_second_valid) begin
        pick.valid[1] = 1'b1;
        pick.idx[1] = priority_pick.second;
        pick.priority_last_idx = pick.idx[1];
      end else if (normal_first_valid) begin
        pick.valid[1] = 1'b1;
        pick.idx[1] = normal_pick.first;
        pick.normal_last_valid = 1'b1;
        pick.normal_last_idx = pick.idx[1];
      end
    end else if (normal_first_valid) begin
      pick.valid[0] = 1'b1;
      pick.idx[0] = normal_pick.first;
      pick.normal_last_valid = 1'b1;
      pick.normal_last_idx = pick.idx[0];
      if (normal_second_valid) begin
        pick.valid[1] = 1'b1;
        pick.idx[1] = normal_pick.second;
        pick.normal_last_idx = pick.idx[1];
      end
    end
    return pick;
  endfunction

  // Requests allowed in a drain
  // A drain still writes committed lines back and releases owned ones, so
  // WriteBackFull and Evict go on while every other request waits.
  trk_vec_t drain_allowed;
  trk_vec_t opcode_allowed;

  always_comb begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      drain_allowed[trk] = (trk_req_opcode[trk] == REQ_WRITE_BACK_FULL) |
          (trk_req_opcode[trk] == REQ_EVICT);
    end
  end

  assign opcode_allowed = link_drain ? drain_allowed : '1;

  // Retry lists
  logic      [FlitSlots-1:0] list_push_valid;
  home_t     [FlitSlots-1:0] list_push_home;
  trk_idx_t  [FlitSlots-1:0] list_push_node;
  logic                      list_pop_valid;
  home_t                     list_pop_home;
  logic                      list_remove_valid;
  trk_idx_t                  list_remove_node;
  trk_vec_t                  list_remove_onehot;
  home_vec_t                 list_head_valid;
  trk_idx_t  [ NumHomes-1:0] list_head_node;
  trk_vec_t                  listed;

  rim_req_retry_list #(
      .NumNodes(NumTrackers),
      .NumLists(NumHomes)
  ) u_retry_list (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear_in        (link_reset),
      .push_valid_in   (list_push_valid),
      .push_list_in    (list_push_home),
      .push_node_in    (list_push_node),
      .pop_valid_in    (list_pop_valid),
      .pop_list_in     (list_pop_home),
      .remove_valid_in (list_remove_valid),
      .remove_node_in  (list_remove_node),
      .remove_onehot_in(list_remove_onehot),
      .head_valid_out  (list_head_valid),
      .head_node_out   (list_head_node),
      .node_listed_out (listed)
  );

  // Retry bookkeeping
  // A listed tracker is waiting until it is sent on a grant or its retry wait
  // drops. One that left stays listed, as stale, until the single remove port
  // takes it out, and it may not send anything before that.
  trk_vec_t                    waiting_q;
  trk_vec_t                    leaving;
  trk_vec_t                    stale;
  home_t     [NumTrackers-1:0] sent_home_q;
  home_vec_t                   home_waiting_q;

  assign leaving = waiting_q & ~trk_req_retry_wait;
  assign stale   = listed & ~waiting_q;

  // Kept grants
  // The flags beside the counters are registered copies of their zero and
  // one tests, so the build stage reads them without the counter compare.
  kept_count_t [ NumHomes-1:0] kept_q;
  home_vec_t                   kept_any_q;
  home_vec_t                   kept_several_q;

  // Grants and refusals in step
  // A CreditGrant comes straight from rim_link, while the RetryAck of the same
  // flit comes one cycle later through the answer register of rim_trk. The
  // grant is held one cycle so that both reach the lists and counters in the
  // same cycle and no decision sees a grant before the refusal it answers.
  logic        [FlitSlots-1:0] grant_valid_q;
  home_t       [FlitSlots-1:0] grant_home_q;
  home_vec_t                   home_refused;
  home_vec_t                   home_credit_free;

  // Pick register
  // Each slot is decoded once, and the members, the cleared wait and the
  // sent homes all take their trackers from these decodes.
  pick_t                       pick_q;
  trk_vec_t    [FlitSlots-1:0] pick_onehot;
  trk_vec_t                    pick_member;

  always_comb begin
    for (int unsigned slot = 0; slot < FlitSlots; slot++) begin
      pick_onehot[slot] = trk_vec_t'(1) << pick_q.idx[slot];
    end
  end

  assign pick_member = (pick_q.valid[0] ? pick_onehot[0] : '0) |
      (pick_q.valid[1] ? pick_onehot[1] : '0);

  // Heads ready for a credited send
  // A head in the pick register stays at the head of its list until it is
  // sent, and its kept grant stays unspent until then, so the same home is
  // offered again only in the cycle its pick is not sent.
  trk_vec_t  resend_ready;
  home_vec_t head_ready;
  home_vec_t head_picked;
  trk_vec_t  head_onehot;
  home_vec_t home_above_q;

  // Combine the tracker flags before the heads read them
  assign resend_ready = waiting_q & trk_req_retry_wait & opcode_allowed;

  always_comb begin
    head_onehot = '0;
    for (int unsigned home = 0; home < NumHomes; home++) begin
      head_ready[home] = list_head_valid[home] & resend_ready[list_head_node[home]] &
          kept_any_q[home];
      if (list_head_valid[home]) begin
        head_onehot[list_head_node[home]] = 1'b1;
      end
    end
  end

  logic head_held;

  assign head_held   = pick_q.valid[0] & pick_q.head;
  assign head_picked = home_vec_t'(head_held) << pick_q.head_home;

  // Stale removal
  // Stale trackers that want to send or block a list head go first, so a
  // reused tracker is never held long and a grant is not stuck behind a head
  // that has left. The urgent and the plain choice are made side by side and
  // the urgent one is taken when there is one, so the wide OR that tells
  // whether there is one is not in front of the arbiter.
  trk_vec_t stale_urgent;
  logic     remove_urgent_valid;
  trk_vec_t remove_urgent_grant;
  trk_idx_t remove_urgent_node;
  trk_vec_t remove_stale_grant;
  trk_idx_t remove_stale_node;

  assign stale_urgent = stale & (trk_req_want | head_onehot);

  rim_arb_prio #(
      .Width(NumTrackers)
  ) u_remove_urgent_arb (
      .request_in     (stale_urgent),
      .grant_out      (remove_urgent_grant),
      .grant_valid_out(remove_urgent_valid),
      .grant_index_out(remove_urgent_node)
  );

  rim_arb_prio #(
      .Width(NumTrackers)
  ) u_remove_stale_arb (
      .request_in     (stale),
      .grant_out      (remove_stale_grant),
      .grant_valid_out(list_remove_valid),
      .grant_index_out(remove_stale_node)
  );

  assign list_remove_node   = remove_urgent_valid ? remove_urgent_node : remove_stale_node;
  assign list_remove_onehot = remove_urgent_valid ? remove_urgent_grant : remove_stale_grant;

  // Pick stage
  // Two pick sets are made side by side. The kept set still offers the
  // trackers in the pick register and is loaded when that flit is not sent,
  // so a held flit is rebuilt from the newest wants. The next set leaves them
  // out and is loaded when the flit goes.
  trk_vec_t   eligible;
  trk_vec_t   eligible_next;
  trk_vec_t   priority_above_q;
  trk_vec_t   normal_above_q;
  head_pick_t head_kept;
  head_pick_t head_next;
  pick_pair_t priority_kept;
  pick_pair_t normal_kept;
  pick_pair_t priority_next;
  pick_pair_t normal_next;
  pick_t      pick_kept;
  pick_t      pick_next;

  assign eligible = trk_req_want & ~listed & opcode_allowed;
  assign eligible_next = eligible & ~pick_member;

  assign head_kept = round_robin_home(head_ready, home_above_q);
  assign head_next = round_robin_home(head_ready & ~head_picked, home_above_q);

  // Pick each class in round-robin order
  rim_req_pick u_priority_kept_pick (
      .request_in(eligible & trk_req_priority),
      .above_in  (priority_above_q),
      .pick_out  (priority_kept)
  );

  rim_req_pick u_normal_kept_pick (
      .request_in(eligible & ~trk_req_priority),
      .above_in  (normal_above_q),
      .pick_out  (normal_kept)
  );

  rim_req_pick u_priority_next_pick (
      .request_in(eligible_next & trk_req_priority),
      .above_in  (priority_above_q),
      .pick_out  (priority_next)
  );

  rim_req_pick u_normal_next_pick (
      .request_in(eligible_next & ~trk_req_priority),
      .above_in  (normal_above_q),
      .pick_out  (normal_next)
  );

  assign pick_kept = fill_slots(
      head_kept, list_head_node[head_kept.home], priority_kept, normal_kept
  );
  assign pick_next = fill_slots(
      head_next, list_head_node[head_next.home], priority_next, normal_next
  );

  // Build stage
  // A picked tracker is checked again before it goes, because its want, its
  // retry wait or the drain may have changed since the pick. When slot 0
  // drops out, slot 1 moves into it.
  logic        [FlitSlots-1:0] slot_still;
  req_opcode_e [FlitSlots-1:0] slot_opcode;
  gen_t        [FlitSlots-1:0] slot_gen;
  line_addr_t  [FlitSlots-1:0] slot_line;
  home_t       [FlitSlots-1:0] slot_line_home;
  logic        [FlitSlots-1:0] slot_credited_alone;
  logic        [FlitSlots-1:0] send_valid;
  trk_idx_t    [FlitSlots-1:0] send_idx;
  trk_vec_t    [FlitSlots-1:0] send_onehot;
  req_opcode_e [FlitSlots-1:0] send_opcode;
  gen_t        [FlitSlots-1:0] send_gen;
  home_t       [FlitSlots-1:0] send_home;
  line_addr_t  [FlitSlots-1:0] send_line;
  logic        [FlitSlots-1:0] send_credited;
  logic                        send_head;
  logic                        send_fire;
  logic                        head_send;

  assign req_snp_addr_idx = pick_q.idx;

  // Leave kept grants to refusable requests
  // A WriteBackFull or an Evict is never refused, so a grant spent on one
  // would leave a later ReadUnique or MakeUnique to that home without it.
  function automatic logic refusable(req_opcode_e opcode);
    return (opcode != REQ_WRITE_BACK_FULL) && (opcode != REQ_EVICT);
  endfunction

  // Homes whose kept grants a new request may spend
  // A refusal reported in this cycle reaches the waiting flags only in the
  // next, so its home is left out here as well. The vector is built from
  // registers and is ready long before the home of a picked line.
  always_comb begin
    home_refused = '0;
    for (int unsigned slot = 0; slot < FlitSlots; slot++) begin
      if (trk_req_retry[slot].valid) begin
        home_refused[list_push_home[slot]] = 1'b1;
      end
    end
  end

  assign home_credit_free = kept_any_q & ~home_waiting_q & ~home_refused;

  // Read the picked trackers
  // The opcode and generation are read by the picked index, not by the index
  // sent, so the reads start from the register and only the slot move follows.
  always_comb begin
    for (int unsigned slot = 0; slot < FlitSlots; slot++) begin
      slot_opcode[slot] = trk_req_opcode[pick_q.idx[slot]];
      slot_gen[slot] = trk_req_gen[pick_q.idx[slot]];
      slot_line[slot] = snp_req_line_addr[slot];
      slot_line_home[slot] = home_of(slot_line[slot]);
      slot_credited_alone[slot] = home_credit_free[slot_line_home[slot]] &
          refusable(slot_opcode[slot]);
    end
  end

  // Check the picks again
  // A held head must still wait for its grant and a new request must still be
  // eligible, and both flags already carry the drain and the list state.
  assign slot_still[0] = pick_q.valid[0] &
      (pick_q.head ? resend_ready[pick_q.idx[0]] : eligible[pick_q.idx[0]]);
  assign slot_still[1] = pick_q.valid[1] & eligible[pick_q.idx[1]];

  assign send_valid[0] = slot_still[0] | slot_still[1];
  assign send_valid[1] = slot_still[0] & slot_still[1];
  assign send_idx[0] = slot_still[0] ? pick_q.idx[0] : pick_q.idx[1];
  assign send_idx[1] = pick_q.idx[1];
  assign send_onehot[0] = slot_still[0] ? pick_onehot[0] : pick_onehot[1];
  assign send_onehot[1] = pick_onehot[1];
  assign send_opcode[0] = slot_still[0] ? slot_opcode[0] : slot_opcode[1];
  assign send_opcode[1] = slot_opcode[1];
  assign send_gen[0] = slot_still[0] ? slot_gen[0] : slot_gen[1];
  assign send_gen[1] = slot_gen[1];
  assign send_home[0] = slot_still[0] ? slot_line_home[0] : slot_line_home[1];
  assign send_home[1] = slot_line_home[1];
  assign send_line[0] = slot_still[0] ? slot_line[0] : slot_line[1];
  assign send_line[1] = slot_line[1];
  assign send_head = slot_still[0] & pick_q.head;

  // Spend kept grants
  // A new request takes a kept grant of its home only while no refused
  // tracker waits there, and two requests to one home need two grants.
  assign send_credited[0] = send_valid[0] &
      (slot_still[0] ? (pick_q.head | slot_credited_alone[0]) : slot_credited_alone[1]);
  assign send_credited[1] = send_valid[1] & slot_credited_alone[1] &
      ~(send_credited[0] & (send_home[0] == send_home[1]) & ~kept_several_q[send_home[1]]);

  // Offer the flit
  // The offer is raised only with link_req_ready, so it is taken in the cycle
  // it is made and never has to be held while the wants behind it change.
  assign send_fire = send_valid[0] & link_req_ready & ~link_reset;
  assign req_link_valid = send_fire;
  assign head_send = send_fire & send_head;

  always_comb begin
    for (int unsigned slot = 0; slot < FlitSlots; slot++) begin
      req_link_msg[slot] = '{
          valid: send_valid[slot],
          opcode: send_opcode[slot],
          credited: send_credited[slot],
          home: send_home[slot],
          txn_id: TxnIdWidth'(tag_t'{gen: send_gen[slot], idx: send_idx[slot]}),
          line_addr: send_line[slot]
      };
      req_trk_sent[slot] = '{valid: send_fire & send_valid[slot], idx: send_idx[slot]};
    end
  end

  // Load the pick register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q <= '0;
    end else if (link_reset) begin
      pick_q <= '0;
    end else begin
      pick_q <= send_fire ? pick_next : pick_kept;
    end
  end

  // Round-robin pointers
  // The pointers move only when a flit goes, so a held flit is picked again
  // from the same place.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_above_q <= '1;
      normal_above_q   <= '1;
      home_above_q     <= '1;
    end else if (send_fire) begin
      if (pick_q.priority_last_valid) begin
        priority_above_q <= trackers_above(pick_q.priority_last_idx);
      end
      if (pick_q.normal_last_valid) begin
        normal_above_q <= trackers_above(pick_q.normal_last_idx);
      end
      if (send_head) begin
        home_above_q <= homes_above(pick_q.head_home);
      end
    end
  end

  // Remember the home of every request sent
  // A RetryAck names only the tracker, and the list it joins is the home of
  // the request it refused.
  always_ff @(posedge clk) begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      if (send_fire & send_valid[0] & send_onehot[0][trk]) begin
        sent_home_q[trk] <= send_home[0];
      end else if (send_fire & send_valid[1] & send_onehot[1][trk]) begin
        sent_home_q[trk] <= send_home[1];
      end
    end
  end

  // Queue refused trackers
  always_comb begin
    for (int unsigned slot = 0; slot < FlitSlots; slot++) begin
      list_push_valid[slot] = trk_req_retry[slot].valid;
      list_push_node[slot]  = trk_req_retry[slot].idx;
      list_push_home[slot]  = sent_home_q[trk_req_retry[slot].idx];
    end
  end

  assign list_pop_valid = head_send;
  assign list_pop_home  = pick_q.head_home;

  // Waiting flags
  trk_vec_t  retry_set;
  trk_vec_t  head_clear;
  trk_vec_t  waiting_next;
  home_vec_t home_waiting_next;

  assign retry_set = (trk_vec_t'(trk_req_retry[0].valid) << trk_req_retry[0].idx) |
      (trk_vec_t'(trk_req_retry[1].valid) << trk_req_retry[1].idx);
  assign head_clear = head_send ? pick_onehot[0] : '0;
  assign waiting_next = (waiting_q & ~leaving & ~head_clear) | retry_set;

  // Flag homes with a waiting tracker
  // A tracker's home changes only when it is sent, and a waiting tracker is
  // sent only by the grant that ends its wait, so the homes of this cycle
  // already hold for the next. Each home is one wide OR over its own
  // trackers, because an indexed update per tracker builds a chain as long
  // as the tracker count.
  always_comb begin
    for (int unsigned home = 0; home < NumHomes; home++) begin
      trk_vec_t at_home;
      for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
        at_home[trk] = (sent_home_q[trk] == home_t'(home));
      end
      home_waiting_next[home] = |(waiting_next & at_home);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q      <= '0;
      home_waiting_q <= '0;
    end else if (link_reset) begin
      waiting_q      <= '0;
      home_waiting_q <= '0;
    end else begin
      waiting_q      <= waiting_next;
      home_waiting_q <= home_waiting_next;
    end
  end

  // Hold each grant for one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= '0;
    end else if (link_reset) begin
      grant_valid_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < FlitSlots; slot++) begin
        grant_valid_q[slot] <= link_req_grant[slot].valid &
            (link_req_grant[slot].opcode == RSP_CREDIT_GRANT);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < FlitSlots; slot++) begin
      if (link_req_grant[slot].valid) begin
        grant_home_q[slot] <= link_req_grant[slot].home;
      end
    end
  end

  // Count grants per home
  // The counter is as wide as the tracker count and stops at its top, which
  // a home that gives one grant per refusal never reaches.
  kept_count_t [NumHomes-1:0] kept_next;

  always_comb begin
    for (int unsigned home = 0; home < NumHomes; home++) begin
      logic [FlitSlots-1:0] gained;
      logic [FlitSlots-1:0] spent;
      logic [  KeptWidth:0] total;

      for (int unsigned slot = 0; slot < FlitSlots; slot++) begin
        gained[slot] = grant_valid_q[slot] & (grant_home_q[slot] == home_t'(home));
      end
      spent[0] = send_fire & send_credited[0] &
          ((send_head ? pick_q.head_home : send_home[0]) == home_t'(home));
      spent[1] = send_fire & send_credited[1] & (send_home[1] == home_t'(home));

      total = (KeptWidth + 1)'(kept_q[home]) + (KeptWidth + 1)'(gained[0]) +
          (KeptWidth + 1)'(gained[1]) - (KeptWidth + 1)'(spent[0]) - (KeptWidth + 1)'(spent[1]);
      kept_next[home] = (total > (KeptWidth + 1)'(KeptMax)) ? KeptMax : total[KeptWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_q         <= '0;
      kept_any_q     <= '0;
      kept_several_q <= '0;
    end else if (link_reset) begin
      kept_q         <= '0;
      kept_any_q     <= '0;
      kept_several_q <= '0;
    end else begin
      kept_q <= kept_next;
      for (int unsigned home = 0; home < NumHomes; home++) begin
        kept_any_q[home]     <= (kept_next[home] != '0);
        kept_several_q[home] <= (kept_next[home] > kept_count_t'(1));
      end
    end
  end

  // Signals the unit does not use
  // A grant names only its home, so its error and transaction fields carry
  // nothing here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_signals;
  assign unused_signals = ^{link_req_grant[0].err, link_req_grant[0].txn_id,
                            link_req_grant[1].err, link_req_grant[1].txn_id};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
