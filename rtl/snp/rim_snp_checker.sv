// Snoop unit checker

module rim_snp_checker
  import rim_pkg::*;
#(
    localparam int unsigned QueueCountWidth = $clog2(SnoopQueueDepth + 1)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  link_snp_snoop_valid,
    input logic                                  snp_link_snoop_credit,
    input logic                                  trk_snp_lookup_valid,
    input line_addr_t                            trk_snp_lookup_line,
    input logic                                  snp_trk_lookup_hit,
    input logic                                  trk_alloc_valid,
    input trk_idx_t                              trk_alloc_idx,
    input line_addr_t                            trk_alloc_line,
    input logic                                  trk_alloc_chained,
    input trk_idx_t                              snp_trk_lookup_tail,
    input trk_vec_t                              trk_snp_chained,
    input trk_vec_t                              trk_free_pulse,
    input trk_vec_t                              snp_trk_snoop_lock,
    input logic                                  snp_trk_snoop_valid,
    input trk_idx_t                              snp_trk_snoop_idx,
    input snoop_decision_t                       trk_snp_decision,
    input trk_ref_t                              snp_trk_supply_done,
    input trk_vec_t                              snp_trk_escalate,
    input rsp_msg_t                              snp_link_resp,
    input logic                                  link_snp_resp_ready,
    input lbuf_dat_read_t                        snp_lbuf_read,
    input logic                                  link_reset,
    input trk_vec_t                              cam_valid_q,
    input trk_vec_t                              cam_tail_q,
    input line_addr_t                            cam_line_q           [NumTrackers],
    input trk_vec_t                              alloc_match,
    input trk_vec_t                              snoop_match,
    input logic                                  queue_push_ready,
    input logic            [QueueCountWidth-1:0] queue_count,
    input logic                                  queue_pop,
    input logic                                  snoop_valid_s1_q,
    input logic                                  snoop_valid_s2_q,
    input logic                                  snoop_hit_s2_q,
    input trk_idx_t                              snoop_idx_s2_q,
    input logic                                  answer_resp,
    input logic                                  answer_supply,
    input logic                                  snoop_data_sent,
    input logic                                  resp_push_ready,
    input logic            [QueueCountWidth-1:0] resp_count,
    input logic                                  resp_pop,
    input logic                                  supply_push_ready,
    input logic            [QueueCountWidth-1:0] supply_count,
    input logic            [QueueCountWidth-1:0] credit_pending_q
);

  localparam int unsigned DecideBound = SnoopQueueDepth + 2;
  localparam int unsigned UnitAnswerBound = 5;
  localparam int unsigned StampWidth = 32;
  localparam logic [QueueCountWidth-1:0] QueueFullCount = QueueCountWidth'(SnoopQueueDepth);

  typedef logic [StampWidth-1:0] stamp_t;

  // Snoops held by the unit
  // The count runs from each accepted snoop to its returned credit and must
  // equal the snoops found in the queue, the two stages, the SnpResp queue,
  // the SnpRespData lines not yet taken by the link and the credit return.
  logic [QueueCountWidth:0] outstanding_q;
  logic [QueueCountWidth:0] outstanding_found;
  logic [QueueCountWidth:0] data_in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_in_flight_q <= '0;
    end else if (link_reset) begin
      data_in_flight_q <= '0;
    end else begin
      data_in_flight_q <= data_in_flight_q + (QueueCountWidth + 1)'(answer_supply) -
          (QueueCountWidth + 1)'(snoop_data_sent);
    end
  end

  // Trackers of the row reads in the order their lines leave
  localparam int unsigned ModelPointerWidth = $clog2(SnoopQueueDepth);
  typedef logic [ModelPointerWidth-1:0] model_pointer_t;
  localparam model_pointer_t ModelLastPointer = model_pointer_t'(SnoopQueueDepth - 1);

  trk_idx_t       supply_model_q       [SnoopQueueDepth];
  model_pointer_t supply_model_write_q;
  model_pointer_t supply_model_read_q;
  trk_idx_t       supply_model_head;

  assign supply_model_head = supply_model_q[supply_model_read_q];

  always_ff @(posedge clk) begin
    if (snp_lbuf_read.valid) begin
      supply_model_q[supply_model_write_q] <= snp_lbuf_read.idx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      supply_model_write_q <= '0;
      supply_model_read_q  <= '0;
    end else if (link_reset) begin
      supply_model_write_q <= '0;
      supply_model_read_q  <= '0;
    end else begin
      if (snp_lbuf_read.valid) begin
        supply_model_write_q <= (supply_model_write_q == ModelLastPointer) ? '0 :
            supply_model_write_q + 1'b1;
      end
      if (snoop_data_sent) begin
        supply_model_read_q <= (supply_model_read_q == ModelLastPointer) ? '0 :
            supply_model_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (link_reset) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + (QueueCountWidth + 1)'(link_snp_snoop_valid) -
          (QueueCountWidth + 1)'(snp_link_snoop_credit);
    end
  end

  assign outstanding_found = (QueueCountWidth + 1)'(queue_count) +
      (QueueCountWidth + 1)'(snoop_valid_s1_q) + (QueueCountWidth + 1)'(snoop_valid_s2_q) +
      (QueueCountWidth + 1)'(resp_count) + (QueueCountWidth + 1)'(credit_pending_q) +
      (QueueCountWidth + 1)'(snp_link_snoop_credit) + data_in_flight_q;

  // Arrival stamps in answer order
  // Stage 2 answers snoops in arrival order, so a small ring of arrival cycles
  // gives the age of each snoop when it is answered.
  stamp_t      cycle_q;
  stamp_t      stamp_q       [SnoopQueueDepth + 2];
  int unsigned stamp_write_q;
  int unsigned stamp_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q       <= '0;
      stamp_write_q <= 0;
      stamp_read_q  <= 0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (link_reset) begin
        stamp_write_q <= 0;
        stamp_read_q  <= 0;
      end else begin
        if (link_snp_snoop_valid) begin
          stamp_q[stamp_write_q] <= cycle_q;
          stamp_write_q <= (stamp_write_q + 1) % (SnoopQueueDepth + 2);
        end
        if (snoop_valid_s2_q) begin
          stamp_read_q <= (stamp_read_q + 1) % (SnoopQueueDepth + 2);
        end
      end
    end
  end

  // Loss model
  // Losses are counted here from the decisions alone and compared with the
  // escalation flags.
  int unsigned model_loss_q   [NumTrackers];
  trk_vec_t    model_escalate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
        model_loss_q[trk] <= 0;
      end
    end else if (link_reset) begin
      for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
        model_loss_q[trk] <= 0;
      end
    end else begin
      if (snoop_valid_s2_q && snoop_hit_s2_q && trk_snp_decision.valid &&
          trk_snp_decision.result == SNOOP_RELEASE) begin
        model_loss_q[trk_snp_decision.idx] <= model_loss_q[trk_snp_decision.idx] + 1;
      end
      if (trk_alloc_valid) begin
        model_loss_q[trk_alloc_idx] <= 0;
      end
    end
  end

  always_comb begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      model_escalate[trk] = (model_loss_q[trk] >= LossEscalateCount);
    end
  end

  // These assertions sample the reset level at the clock on purpose, and the
  // linter would report that as a synchronous use of an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // SNP credits
  assert property (@(posedge clk) disable iff (!rst_n) link_snp_snoop_valid |-> queue_push_ready)
  else $error("rim_snp: snoop arrived with the snoop queue full");

  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding_q <= (QueueCountWidth + 1)'(SnoopQueueDepth))
  else $error("rim_snp: %0d snoops held, more than the SNP credits", outstanding_q);

  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q == outstanding_found)
  else
    $error(
        "rim_snp: %0d snoops accepted and not credited, %0d found", outstanding_q, outstanding_found
    );

  // SnpResp queue and handshake
  assert property (@(posedge clk) disable iff (!rst_n) answer_resp |-> resp_push_ready)
  else $error("rim_snp: SnpResp queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
      snp_link_resp.valid && !link_snp_resp_ready && !link_reset |=> snp_link_resp.valid && $stable(
      snp_link_resp
  ))
  else $error("rim_snp: SnpResp dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
      snp_link_resp.valid |-> snp_link_resp.opcode == RSP_SNP_RESP && snp_link_resp.err == RESP_OK)
  else $error("rim_snp: SnpResp with a wrong opcode or error field");

  assert property (@(posedge clk) disable iff (!rst_n) resp_pop |-> snp_link_resp.valid)
  else $error("rim_snp: SnpResp taken from an empty queue");

  // Answer bound
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      snoop_valid_s2_q |-> cycle_q - stamp_q[stamp_read_q] <= stamp_t'(DecideBound))
  else $error("rim_snp: snoop answered %0d cycles after arrival", cycle_q - stamp_q[stamp_read_q]);

  // Check the answer where it is queued, not where it is sorted, so that a
  // SnpResp lost to a full queue also counts as no answer.
  logic resp_push;

  assign resp_push = answer_resp && resp_push_ready;

  assert property (@(posedge clk) disable iff (!rst_n)
      snoop_valid_s2_q == (resp_push || snp_lbuf_read.valid) && !(resp_push && snp_lbuf_read.valid))
  else $error("rim_snp: snoop answered twice or not at all");

  // CAM
  assert property (@(posedge clk) disable iff (!rst_n) (cam_tail_q & ~cam_valid_q) == '0)
  else $error("rim_snp: tail flag on an invalid entry");

  assert property (@(posedge clk) disable iff (!rst_n) trk_snp_lookup_valid |-> $onehot0(
      alloc_match
  ))
  else $error("rim_snp: two chain tails for one line");

  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> $onehot0(snoop_match))
  else $error("rim_snp: two unchained holders of one line");

  // One holder per line
  // A tracker joins the unchained active set only by an unchained allocation
  // or by waking from its chain, so checking each joiner against the set
  // keeps at most one tracker per line that may request or hold it.
  trk_vec_t unchained_active;
  trk_vec_t chained_last_q;
  trk_vec_t woken;
  logic     alloc_beside_holder;
  logic     wake_beside_holder;

  assign unchained_active = cam_valid_q & ~trk_snp_chained;
  assign woken = chained_last_q & ~trk_snp_chained & cam_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chained_last_q <= '0;
    end else begin
      chained_last_q <= trk_snp_chained;
    end
  end

  always_comb begin
    alloc_beside_holder = 1'b0;
    wake_beside_holder  = 1'b0;
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      if (trk_alloc_valid && !trk_alloc_chained && cam_valid_q[trk] && !trk_free_pulse[trk] &&
          (cam_line_q[trk] == trk_alloc_line)) begin
        alloc_beside_holder = 1'b1;
      end
      if (woken[trk]) begin
        for (int unsigned other = 0; other < NumTrackers; other++) begin
          if ((other != trk) && unchained_active[other] &&
              (cam_line_q[other] == cam_line_q[trk])) begin
            wake_beside_holder = 1'b1;
          end
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || link_reset) !alloc_beside_holder)
  else $error("rim_snp: unchained allocation on a line that an active tracker holds");

  assert property (@(posedge clk) disable iff (!rst_n || link_reset) !wake_beside_holder)
  else $error("rim_snp: tracker woke from its chain beside another holder of its line");

  // Allocation port
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_alloc_valid |-> trk_snp_lookup_valid && trk_snp_lookup_line == trk_alloc_line)
  else $error("rim_snp: allocation without a lookup of its line");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_alloc_valid |-> trk_alloc_chained == snp_trk_lookup_hit)
  else $error("rim_snp: allocation chained flag disagrees with the lookup");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_alloc_valid |-> !cam_valid_q[trk_alloc_idx] || trk_free_pulse[trk_alloc_idx])
  else $error("rim_snp: allocation of tracker %0d that is still active", trk_alloc_idx);

  // Chains free from their head
  // A chained tracker that freed early would let its follower start while the
  // head still holds the line, and would leave the line without a tail flag.
  assert property (@(posedge clk) disable iff (!rst_n) (trk_free_pulse & trk_snp_chained) == '0)
  else $error("rim_snp: chained tracker freed ahead of its chain");

  // Decisions
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_trk_snoop_valid |-> cam_valid_q[snp_trk_snoop_idx])
  else $error("rim_snp: snoop presented for inactive tracker %0d", snp_trk_snoop_idx);

  assert property (@(posedge clk) disable iff (!rst_n)
      snp_trk_snoop_valid && !link_reset |=>
      trk_snp_decision.valid && trk_snp_decision.idx == $past(
      snp_trk_snoop_idx
  ))
  else $error("rim_snp: no decision for the snoop on tracker %0d", $past(snp_trk_snoop_idx));

  assert property (@(posedge clk) disable iff (!rst_n) trk_snp_decision.valid |-> $past(
      snp_trk_snoop_valid
  ))
  else $error("rim_snp: decision without a snoop");

  // Snoop lock one cycle ahead of the snoop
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

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      snp_trk_snoop_lock
  ) && ((snp_trk_snoop_lock & ~snoop_match) == '0))
  else $error("rim_snp: snoop lock on more than one tracker or without a match");

  assert property (@(posedge clk) disable iff (!rst_n)
      snp_trk_snoop_valid == ((lock_last_q != '0) && !reset_last_q))
  else $error("rim_snp: snoop without a lock in the cycle before, or a lock without its snoop");

  assert property (@(posedge clk) disable iff (!rst_n)
      snp_trk_snoop_valid |-> lock_last_q[snp_trk_snoop_idx])
  else $error("rim_snp: snoop on tracker %0d that the lock did not name", snp_trk_snoop_idx);

  assert property (@(posedge clk) disable iff (!rst_n)
      snp_lbuf_read.valid |-> snoop_valid_s2_q && snoop_hit_s2_q &&
      snp_lbuf_read.idx == snoop_idx_s2_q && snp_lbuf_read.header.opcode == DAT_SNP_RESP_DATA)
  else $error("rim_snp: row read for a snoop that was not supplied");

  // Supply done at the link
  // The supply is reported the cycle after the link takes the SnpRespData, and
  // names the tracker of the oldest row read whose line was not yet taken.
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      link_reset
  ) |-> snp_trk_supply_done.valid == $past(
      snoop_data_sent
  ) && (!snp_trk_supply_done.valid || snp_trk_supply_done.idx == $past(
      supply_model_head
  )))
  else $error("rim_snp: supply done does not follow the link taking its SnpRespData");

  assert property (@(posedge clk) disable iff (!rst_n) snoop_data_sent |-> data_in_flight_q != '0)
  else $error("rim_snp: SnpRespData taken by the link without a supplied snoop");

  assert property (@(posedge clk) disable iff (!rst_n) answer_supply |-> supply_push_ready)
  else $error("rim_snp: supply queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
      supply_count == data_in_flight_q[QueueCountWidth-1:0] &&
      !data_in_flight_q[QueueCountWidth])
  else $error("rim_snp: supply queue disagrees with the SnpRespData lines in flight");

  // Escalation
  assert property (@(posedge clk) disable iff (!rst_n) snp_trk_escalate == model_escalate)
  else $error("rim_snp: escalation flags disagree with the counted losses");

  // Chained allocations name an active tail of their line
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_snp_lookup_valid && snp_trk_lookup_hit |->
      cam_valid_q[snp_trk_lookup_tail] && cam_tail_q[snp_trk_lookup_tail] &&
      !trk_free_pulse[snp_trk_lookup_tail] &&
      cam_line_q[snp_trk_lookup_tail] == trk_snp_lookup_line)
  else $error("rim_snp: lookup hit names tracker %0d, not a tail of the line", snp_trk_lookup_tail);

  // Answer leaves the unit within its share of the bound
  // The answer leaves when the link takes the SnpResp or when the row read of
  // the SnpRespData is issued. The count starts after the arrival cycle, and
  // cycles in which a SnpResp waits for an RSP credit are not counted, because
  // the snoop bound leaves out waits for response credits. UnitAnswerBound is
  // the bound that the formal proof of rim_snp gives.
  stamp_t      counted_q;
  stamp_t      counted_stamp_q    [SnoopQueueDepth + 2];
  stamp_t      resp_stamp_q       [    SnoopQueueDepth];
  int unsigned counted_write_q;
  int unsigned counted_read_q;
  int unsigned resp_stamp_write_q;
  int unsigned resp_stamp_read_q;
  stamp_t      answer_stamp;
  stamp_t      counted_next;

  assign answer_stamp = counted_stamp_q[counted_read_q];
  assign counted_next = counted_q + stamp_t'(!(snp_link_resp.valid && !link_snp_resp_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_q          <= '0;
      counted_write_q    <= 0;
      counted_read_q     <= 0;
      resp_stamp_write_q <= 0;
      resp_stamp_read_q  <= 0;
    end else begin
      counted_q <= counted_next;
      if (link_reset) begin
        counted_write_q    <= 0;
        counted_read_q     <= 0;
        resp_stamp_write_q <= 0;
        resp_stamp_read_q  <= 0;
      end else begin
        if (link_snp_snoop_valid) begin
          counted_stamp_q[counted_write_q] <= counted_next;
          counted_write_q <= (counted_write_q + 1) % (SnoopQueueDepth + 2);
        end
        if (snoop_valid_s2_q) begin
          counted_read_q <= (counted_read_q + 1) % (SnoopQueueDepth + 2);
        end
        if (answer_resp) begin
          resp_stamp_q[resp_stamp_write_q] <= answer_stamp;
          resp_stamp_write_q <= (resp_stamp_write_q + 1) % SnoopQueueDepth;
        end
        if (resp_pop) begin
          resp_stamp_read_q <= (resp_stamp_read_q + 1) % SnoopQueueDepth;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      answer_supply |-> counted_q - answer_stamp <= stamp_t'(UnitAnswerBound))
  else $error("rim_snp: SnpRespData row read %0d cycles after arrival", counted_q - answer_stamp);

  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      resp_pop |-> counted_q - resp_stamp_q[resp_stamp_read_q] <= stamp_t'(UnitAnswerBound))
  else
    $error(
        "rim_snp: SnpResp taken %0d cycles after arrival",
        counted_q - resp_stamp_q[resp_stamp_read_q]
    );

  // Interesting cases
  cover property (@(posedge clk) disable iff (!rst_n) snp_lbuf_read.valid);
  cover property (@(posedge clk) disable iff (!rst_n) snp_link_resp.valid && !link_snp_resp_ready);
  cover property (@(posedge clk) disable iff (!rst_n) queue_count == QueueFullCount);
  cover property (@(posedge clk) disable iff (!rst_n) resp_pop && answer_supply);
  cover property (@(posedge clk) disable iff (!rst_n) (snp_trk_escalate & ~$past(
      snp_trk_escalate
  )) != '0);
  cover property (@(posedge clk) disable iff (!rst_n) trk_alloc_valid && snp_trk_lookup_hit);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind rim_snp rim_snp_checker u_rim_snp_checker (
    .clk(clk),
    .rst_n(rst_n),
    .link_snp_snoop_valid(link_snp_snoop.valid),
    .snp_link_snoop_credit(snp_link_snoop_credit),
    .trk_snp_lookup_valid(trk_snp_lookup_valid),
    .trk_snp_lookup_line(trk_snp_lookup_line),
    .snp_trk_lookup_hit(snp_trk_lookup_hit),
    .snp_trk_lookup_tail(snp_trk_lookup_tail),
    .trk_alloc_valid(trk_alloc_valid),
    .trk_alloc_idx(trk_alloc.idx),
    .trk_alloc_line(trk_alloc.line_addr),
    .trk_alloc_chained(trk_alloc.chained),
    .trk_snp_chained(trk_snp_chained),
    .trk_free_pulse(trk_free_pulse),
    .snp_trk_snoop_lock(snp_trk_snoop_lock),
    .snp_trk_snoop_valid(snp_trk_snoop.valid),
    .snp_trk_snoop_idx(snp_trk_snoop.idx),
    .trk_snp_decision(trk_snp_decision),
    .snp_trk_supply_done(snp_trk_supply_done),
    .snp_trk_escalate(snp_trk_escalate),
    .snp_link_resp(snp_link_resp),
    .link_snp_resp_ready(link_snp_resp_ready),
    .snp_lbuf_read(snp_lbuf_read),
    .link_reset(link_reset),
    .cam_valid_q(cam_valid_q),
    .cam_tail_q(cam_tail_q),
    .cam_line_q(cam_line_q),
    .alloc_match(alloc_match),
    .snoop_match(snoop_match),
    .queue_push_ready(queue_push_ready),
    .queue_count(queue_count),
    .queue_pop(queue_pop),
    .snoop_valid_s1_q(snoop_valid_s1_q),
    .snoop_valid_s2_q(snoop_valid_s2_q),
    .snoop_hit_s2_q(snoop_hit_s2_q),
    .snoop_idx_s2_q(snoop_idx_s2_q),
    .answer_resp(answer_resp),
    .answer_supply(answer_supply),
    .snoop_data_sent(snoop_data_sent),
    .resp_push_ready(resp_push_ready),
    .resp_count(resp_count),
    .resp_pop(resp_pop),
    .supply_push_ready(supply_push_ready),
    .supply_count(supply_count),
    .credit_pending_q(credit_pending_q)
);
