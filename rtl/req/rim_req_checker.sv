// Request issue checker

module rim_req_checker
  import rim_pkg::*;
#(
    localparam int unsigned KeptWidth = TrkIdxWidth + 1
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input trk_vec_t                                     trk_req_want,
    input req_opcode_e [NumTrackers-1:0]                trk_req_opcode,
    input trk_vec_t                                     trk_req_priority,
    input trk_vec_t                                     trk_req_retry_wait,
    input gen_t        [NumTrackers-1:0]                trk_req_gen,
    input trk_ref_t    [  FlitSlots-1:0]                req_trk_sent,
    input trk_ref_t    [  FlitSlots-1:0]                trk_req_retry,
    input rsp_msg_t    [  FlitSlots-1:0]                link_req_grant,
    input logic                                         req_link_valid,
    input logic                                         link_req_ready,
    input req_msg_t    [  FlitSlots-1:0]                req_link_msg,
    input logic                                         link_drain,
    input logic                                         link_reset,
    input trk_vec_t                                     listed,
    input trk_vec_t                                     waiting_q,
    input logic        [   NumHomes-1:0][KeptWidth-1:0] kept_q,
    input logic        [   NumHomes-1:0]                kept_any_q,
    input logic        [   NumHomes-1:0]                kept_several_q,
    input logic        [   NumHomes-1:0]                home_waiting_q,
    input home_t       [NumTrackers-1:0]                sent_home_q,
    input trk_idx_t    [   NumHomes-1:0]                list_head_node,
    input logic        [   NumHomes-1:0]                head_ready,
    input logic        [   NumHomes-1:0]                head_picked,
    input logic        [  FlitSlots-1:0]                pick_valid,
    input trk_idx_t    [  FlitSlots-1:0]                pick_idx,
    input logic                                         pick_head,
    input home_t                                        pick_head_home,
    input trk_vec_t                                     pick_member,
    input logic        [  FlitSlots-1:0]                slot_still,
    input logic                                         send_head,
    input trk_vec_t                                     eligible
);

  localparam logic [KeptWidth-1:0] KeptMax = '1;
  localparam int unsigned HomeWaitWidth = $clog2(NumHomes + 2);

  // Trackers sent this cycle
  trk_vec_t sent;
  trk_vec_t sent_priority;
  trk_vec_t sent_normal;

  always_comb begin
    sent = '0;
    for (int unsigned slot = 0; slot < FlitSlots; slot++) begin
      if (req_trk_sent[slot].valid) begin
        sent[req_trk_sent[slot].idx] = 1'b1;
      end
    end
  end

  assign sent_priority = sent & eligible & trk_req_priority;
  assign sent_normal   = sent & eligible & ~trk_req_priority;

  // These assertions sample the reset level at the clock on purpose, and the
  // linter would report that as a synchronous use of an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // REQ offer
  assert property (@(posedge clk) disable iff (!rst_n)
      req_link_valid |-> link_req_ready && !link_reset)
  else $error("rim_req: REQ flit offered without a link credit");

  assert property (@(posedge clk) disable iff (!rst_n) req_link_valid |-> req_link_msg[0].valid)
  else $error("rim_req: REQ flit with an empty first slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      req_link_msg[1].valid |-> req_link_msg[0].valid)
  else $error("rim_req: second slot filled ahead of the first");

  assert property (@(posedge clk) disable iff (!rst_n)
      req_link_msg[1].valid |-> req_trk_sent[0].idx != req_trk_sent[1].idx)
  else $error("rim_req: one tracker in both slots");

  for (genvar slot = 0; slot < FlitSlots; slot++) begin : gen_slot
    assert property (@(posedge clk) disable iff (!rst_n)
        req_trk_sent[slot].valid == (req_link_valid && req_link_msg[slot].valid))
    else $error("rim_req: sent report of slot %0d disagrees with the flit", slot);

    // Message contents
    assert property (@(posedge clk) disable iff (!rst_n) req_trk_sent[slot].valid |->
        req_link_msg[slot].opcode == trk_req_opcode[req_trk_sent[slot].idx] &&
        req_link_msg[slot].txn_id == TxnIdWidth'({trk_req_gen[req_trk_sent[slot].idx],
                                                  req_trk_sent[slot].idx}) &&
        req_link_msg[slot].home == home_of(
        req_link_msg[slot].line_addr
    ))
    else $error("rim_req: slot %0d message fields wrong", slot);

    // Who may send
    assert property (@(posedge clk) disable iff (!rst_n) req_trk_sent[slot].valid |->
        (trk_req_want[req_trk_sent[slot].idx] && !listed[req_trk_sent[slot].idx]) ||
        (slot == 0 && send_head && listed[req_trk_sent[slot].idx] &&
         waiting_q[req_trk_sent[slot].idx] && trk_req_retry_wait[req_trk_sent[slot].idx]))
    else $error("rim_req: tracker %0d sent without a want or a grant", req_trk_sent[slot].idx);

    assert property (@(posedge clk) disable iff (!rst_n) req_trk_sent[slot].valid && link_drain |->
        req_link_msg[slot].opcode inside {REQ_WRITE_BACK_FULL, REQ_EVICT})
    else $error("rim_req: new request sent during a drain");

    // Credited requests
    assert property (@(posedge clk) disable iff (!rst_n)
        req_trk_sent[slot].valid && req_link_msg[slot].credited |->
        kept_q[req_link_msg[slot].home] != '0)
    else $error("rim_req: credited request without a kept grant");

    assert property (@(posedge clk) disable iff (!rst_n)
        req_trk_sent[slot].valid && req_link_msg[slot].credited |->
        !(req_link_msg[slot].opcode inside {REQ_WRITE_BACK_FULL, REQ_EVICT}))
    else $error("rim_req: kept grant spent on a request that is never refused");

    // Refusals
    assert property (@(posedge clk) disable iff (!rst_n || link_reset)
        trk_req_retry[slot].valid |-> !listed[trk_req_retry[slot].idx])
    else
      $error("rim_req: RetryAck for tracker %0d that is already listed", trk_req_retry[slot].idx);

    assert property (@(posedge clk) disable iff (!rst_n)
        link_req_grant[slot].valid |-> link_req_grant[slot].opcode == RSP_CREDIT_GRANT)
    else $error("rim_req: grant slot %0d carries another opcode", slot);
  end

  assert property (@(posedge clk) disable iff (!rst_n) req_trk_sent[0].valid && send_head |->
      req_link_msg[0].credited && req_link_msg[0].home == pick_head_home)
  else $error("rim_req: credited resend to another home");

  assert property (@(posedge clk) disable iff (!rst_n)
      req_trk_sent[0].valid && req_trk_sent[1].valid && req_link_msg[0].credited &&
      req_link_msg[1].credited && req_link_msg[0].home == req_link_msg[1].home |->
      kept_q[req_link_msg[0].home] > KeptWidth'(1))
  else $error("rim_req: two credited requests on one kept grant");

  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      trk_req_retry[0].valid && trk_req_retry[1].valid |->
      trk_req_retry[0].idx != trk_req_retry[1].idx)
  else $error("rim_req: one tracker refused twice in a cycle");

  // Bookkeeping
  assert property (@(posedge clk) disable iff (!rst_n) (waiting_q & ~listed) == '0)
  else $error("rim_req: waiting tracker missing from its list");

  // Refusals seen at the ports
  // The checker keeps its own record of each tracker's home and refusal, so
  // the rule below does not rest on the unit's waiting flags. A refusal is on
  // its way in the cycle it is reported and waits from the next cycle until
  // its tracker is sent again or leaves its retry wait.
  home_t    [NumTrackers-1:0] record_home_q;
  trk_vec_t                   record_refused_q;
  trk_vec_t                   record_refused_set;
  logic     [   NumHomes-1:0] refusal_waiting;
  logic     [   NumHomes-1:0] refusal_arriving;

  always_comb begin
    record_refused_set = '0;
    refusal_arriving   = '0;
    for (int unsigned slot = 0; slot < FlitSlots; slot++) begin
      if (trk_req_retry[slot].valid) begin
        record_refused_set[trk_req_retry[slot].idx] = 1'b1;
        refusal_arriving[record_home_q[trk_req_retry[slot].idx]] = 1'b1;
      end
    end
    refusal_waiting = '0;
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      if (record_refused_q[trk]) begin
        refusal_waiting[record_home_q[trk]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_home_q    <= '0;
      record_refused_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < FlitSlots; slot++) begin
        if (req_trk_sent[slot].valid) begin
          record_home_q[req_trk_sent[slot].idx] <= req_link_msg[slot].home;
        end
      end
      if (link_reset) begin
        record_refused_q <= '0;
      end else begin
        record_refused_q <= (record_refused_q & trk_req_retry_wait & ~sent) | record_refused_set;
      end
    end
  end

  // New requests leave kept grants to refused trackers
  for (genvar slot = 0; slot < FlitSlots; slot++) begin : gen_refusal
    assert property (@(posedge clk) disable iff (!rst_n)
        req_trk_sent[slot].valid && req_link_msg[slot].credited &&
        !record_refused_q[req_trk_sent[slot].idx] |->
        !refusal_waiting[req_link_msg[slot].home] && !refusal_arriving[req_link_msg[slot].home])
    else
      $error(
          "rim_req: tracker %0d took a kept grant of home %0d before a refused tracker",
          req_trk_sent[slot].idx,
          req_link_msg[slot].home
      );
  end

  // Registered copies
  logic [NumHomes-1:0] home_waiting_now;

  always_comb begin
    home_waiting_now = '0;
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      home_waiting_now[sent_home_q[trk]] = home_waiting_now[sent_home_q[trk]] | waiting_q[trk];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) home_waiting_q == home_waiting_now)
  else $error("rim_req: waiting flags of the homes disagree with their trackers");

  // Pick register
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid[1] |-> pick_valid[0] && pick_idx[0] != pick_idx[1])
  else $error("rim_req: pick register holds an empty first slot or one tracker twice");

  // Held head
  // A picked head stays at the head of its list with its grant unspent.
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid[0] && pick_head && waiting_q[pick_idx[0]] |->
      list_head_node[pick_head_home] == pick_idx[0] && kept_q[pick_head_home] != '0)
  else $error("rim_req: picked head of home %0d lost its place or its grant", pick_head_home);

  for (genvar home = 0; home < NumHomes; home++) begin : gen_home
    logic [HomeWaitWidth-1:0] passed_over_q;

    assert property (@(posedge clk) disable iff (!rst_n)
        kept_any_q[home] == (kept_q[home] != '0) &&
        kept_several_q[home] == (kept_q[home] > KeptWidth'(1)))
    else $error("rim_req: kept grant flags of home %0d disagree with the counter", home);

    assert property (@(posedge clk) disable iff (!rst_n) kept_q[home] != KeptMax)
    else $error("rim_req: kept grants of home %0d at the counter limit", home);

    // Count flits that pass over a ready head. Round-robin among the homes
    // lets at most NumHomes-1 of them go by, and one more was picked before
    // the head became ready.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_over_q <= '0;
      end else if (!head_ready[home] ||
                   (req_link_valid && send_head && pick_head_home == home_t'(home))) begin
        passed_over_q <= '0;
      end else if (req_link_valid) begin
        passed_over_q <= passed_over_q + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) passed_over_q <= HomeWaitWidth'(NumHomes))
    else $error("rim_req: ready head of home %0d passed over %0d times", home, passed_over_q);
  end

  // Selection rules
  // The pick register is loaded from the pending requests without its own
  // trackers when the flit goes, and from all of them when it is held.
  trk_vec_t                offered;
  logic     [NumHomes-1:0] offered_heads;
  trk_vec_t                offered_priority_q;
  trk_vec_t                offered_normal_q;
  logic                    offered_head_q;
  logic                    offered_q;
  logic                    offered_two_q;
  logic                    loaded_q;

  assign offered = req_link_valid ? (eligible & ~pick_member) : eligible;
  assign offered_heads = req_link_valid ? (head_ready & ~head_picked) : head_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_priority_q <= '0;
      offered_normal_q   <= '0;
      offered_head_q     <= 1'b0;
      offered_q          <= 1'b0;
      offered_two_q      <= 1'b0;
      loaded_q           <= 1'b0;
    end else begin
      offered_priority_q <= offered & trk_req_priority;
      offered_normal_q   <= offered & ~trk_req_priority;
      offered_head_q     <= offered_heads != '0;
      offered_q          <= (offered != '0) || (offered_heads != '0);
      offered_two_q      <= ($countones(offered) + ((offered_heads != '0) ? 1 : 0)) >= 2;
      loaded_q           <= !link_reset;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) loaded_q && offered_q |-> pick_valid[0])
  else $error("rim_req: nothing picked with requests pending");

  assert property (@(posedge clk) disable iff (!rst_n) loaded_q && offered_two_q |-> pick_valid[1])
  else $error("rim_req: second slot left empty with requests pending");

  assert property (@(posedge clk) disable iff (!rst_n) loaded_q && offered_head_q |->
      pick_valid[0] && pick_head)
  else $error("rim_req: ready head passed over for a new request");

  assert property (@(posedge clk) disable iff (!rst_n) loaded_q &&
      (pick_member & offered_normal_q) != '0 |-> (offered_priority_q & ~pick_member) == '0)
  else $error("rim_req: new request picked ahead of a re-acquisition");

  assert property (@(posedge clk) disable iff (!rst_n)
      link_req_ready && !link_reset && slot_still != '0 |-> req_link_valid)
  else $error("rim_req: link credit left unused with a flit picked");

  // Interesting cases
  cover property (@(posedge clk) disable iff (!rst_n) req_trk_sent[0].valid && send_head);
  cover property (@(posedge clk) disable iff (!rst_n)
      req_trk_sent[0].valid && !send_head && req_link_msg[0].credited);
  cover property (@(posedge clk) disable iff (!rst_n) req_link_valid && !slot_still[0]);
  cover property (@(posedge clk) disable iff (!rst_n) pick_valid[0] && !link_req_ready);
  cover property (@(posedge clk) disable iff (!rst_n)
      req_trk_sent[1].valid && req_link_msg[1].credited);
  cover property (@(posedge clk) disable iff (!rst_n)
      trk_req_retry[0].valid && trk_req_retry[1].valid);
  cover property (@(posedge clk) disable iff (!rst_n) req_link_valid && link_drain);
  cover property (@(posedge clk) disable iff (!rst_n) sent_priority != '0 && sent_normal != '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind rim_req rim_req_checker u_rim_req_checker (
    .clk(clk),
    .rst_n(rst_n),
    .trk_req_want(trk_req_want),
    .trk_req_opcode(trk_req_opcode),
    .trk_req_priority(trk_req_priority),
    .trk_req_retry_wait(trk_req_retry_wait),
    .trk_req_gen(trk_req_gen),
    .req_trk_sent(req_trk_sent),
    .trk_req_retry(trk_req_retry),
    .link_req_grant(link_req_grant),
    .req_link_valid(req_link_valid),
    .link_req_ready(link_req_ready),
    .req_link_msg(req_link_msg),
    .link_drain(link_drain),
    .link_reset(link_reset),
    .listed(listed),
    .waiting_q(waiting_q),
    .kept_q(kept_q),
    .kept_any_q(kept_any_q),
    .kept_several_q(kept_several_q),
    .home_waiting_q(home_waiting_q),
    .sent_home_q(sent_home_q),
    .list_head_node(list_head_node),
    .head_ready(head_ready),
    .head_picked(head_picked),
    .pick_valid(pick_q.valid),
    .pick_idx(pick_q.idx),
    .pick_head(pick_q.head),
    .pick_head_home(pick_q.head_home),
    .pick_member(pick_member),
    .slot_still(slot_still),
    .send_head(send_head),
    .eligible(eligible)
);
