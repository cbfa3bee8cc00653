// Snoop unit and line CAM

module rim_snp
  import rim_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Snoops from the link
    input  snp_msg_t link_snp_snoop,
    output logic     snp_link_snoop_credit,

    // Allocation port
    input  logic       trk_snp_lookup_valid,
    input  line_addr_t trk_snp_lookup_line,
    output logic       snp_trk_lookup_hit,
    output trk_idx_t   snp_trk_lookup_tail,
    input  logic       trk_alloc_valid,
    input  alloc_t     trk_alloc,
    input  trk_vec_t   trk_snp_chained,
    input  trk_vec_t   trk_free_pulse,

    // Decisions
    output trk_vec_t        snp_trk_snoop_lock,
    output snoop_hit_t      snp_trk_snoop,
    input  snoop_decision_t trk_snp_decision,
    output trk_ref_t        snp_trk_supply_done,
    output trk_vec_t        snp_trk_escalate,

    // Line address read port
    input  trk_idx_t   [1:0] req_snp_addr_idx,
    output line_addr_t [1:0] snp_req_line_addr,

    // Snoop responses
    output rsp_msg_t       snp_link_resp,
    input  logic           link_snp_resp_ready,
    output lbuf_dat_read_t snp_lbuf_read,
    input  logic           lbuf_link_snp_valid,
    input  logic           link_lbuf_snp_ready,

    // Link drain and reset
    output logic snp_link_idle,
    input  logic link_reset
);

  localparam int unsigned QueueCountWidth = $clog2(SnoopQueueDepth + 1);
  localparam int unsigned LossCountWidth = $clog2(LossEscalateCount);
  localparam logic [LossCountWidth-1:0] LossLastCount = LossCountWidth'(LossEscalateCount - 1);

  typedef logic [QueueCountWidth-1:0] queue_count_t;
  typedef logic [LossCountWidth-1:0] loss_count_t;

  // Snoop as kept in the unit
  typedef struct packed {
    home_t      home;
    txn_id_t    txn_id;
    line_addr_t line_addr;
  } snoop_entry_t;

  // Fields the unit does not use
  // Every snoop type invalidates, a decision belongs to stage 2 by its fixed
  // timing (the checker compares its index), and the CAM takes only the index
  // and the line of an allocation.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{link_snp_snoop.opcode, trk_snp_decision.idx, trk_alloc};
  /* verilator lint_on UNUSEDSIGNAL */

  // Encode a one-hot tracker vector
  function automatic trk_idx_t encode_tracker(trk_vec_t onehot);
    trk_idx_t index;
    index = '0;
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      index = index | ({TrkIdxWidth{onehot[trk]}} & TrkIdxWidth'(trk));
    end
    return index;
  endfunction

  // Line CAM

  // Line addresses are read only under their valid flag, so they stay unreset.
  line_addr_t cam_line_q[NumTrackers];
  trk_vec_t cam_valid_q;
  trk_vec_t cam_tail_q;
  trk_vec_t alloc_match;
  trk_vec_t alloc_tail_clear;
  trk_vec_t alloc_set;

  // Find the chain tail for an allocation
  // A tracker freed in this cycle is no tail any more, so a piece allocated in
  // the same cycle starts a new chain instead of waiting on a free pulse that
  // has already gone by.
  always_comb begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      alloc_match[trk] = cam_valid_q[trk] & cam_tail_q[trk] & ~trk_free_pulse[trk] &
          (cam_line_q[trk] == trk_snp_lookup_line);
    end
  end

  assign snp_trk_lookup_hit  = trk_snp_lookup_valid & (alloc_match != '0);
  assign snp_trk_lookup_tail = encode_tracker(alloc_match);

  // Move the tail flag to the new entry
  assign alloc_tail_clear    = alloc_match & {NumTrackers{trk_alloc_valid}};
  assign alloc_set           = trk_vec_t'(trk_alloc_valid) << trk_alloc.idx;

  // Store each line address in a register of its own entry. Every entry is
  // compared at once, so the storage cannot be a macro, and one array of
  // entries would be inferred as a memory that synthesis refuses.
  for (genvar trk = 0; trk < NumTrackers; trk++) begin : gen_cam_line
    line_addr_t line_q;

    always_ff @(posedge clk) begin
      if (trk_alloc_valid && (trk_alloc.idx == TrkIdxWidth'(trk))) begin
        line_q <= trk_alloc.line_addr;
      end
    end

    assign cam_line_q[trk] = line_q;
  end

  // An allocation wins over a free pulse of the same tracker.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cam_valid_q <= '0;
      cam_tail_q  <= '0;
    end else if (link_reset) begin
      cam_valid_q <= '0;
      cam_tail_q  <= '0;
    end else begin
      cam_valid_q <= (cam_valid_q & ~trk_free_pulse) | alloc_set;
      cam_tail_q  <= (cam_tail_q & ~trk_free_pulse & ~alloc_tail_clear) | alloc_set;
    end
  end

  // Line address read port
  assign snp_req_line_addr[0] = cam_line_q[req_snp_addr_idx[0]];
  assign snp_req_line_addr[1] = cam_line_q[req_snp_addr_idx[1]];

  // Snoop queue

  snoop_entry_t queue_push_entry;
  snoop_entry_t queue_head;
  logic         queue_push_ready;
  logic         queue_pop;
  queue_count_t queue_count;

  assign queue_push_entry = '{
          home: link_snp_snoop.home,
          txn_id: link_snp_snoop.txn_id,
          line_addr: link_snp_snoop.line_addr
      };

  // Take every snoop and pop the head at once
  // The mesh holds one SNP credit per entry, so a push always finds room.
  rim_fifo #(
      .T    (snoop_entry_t),
      .Depth(SnoopQueueDepth)
  ) u_snoop_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_in      (link_reset),
      .push_valid_in (link_snp_snoop.valid),
      .push_ready_out(queue_push_ready),
      .push_data_in  (queue_push_entry),
      .pop_valid_out (queue_pop),
      .pop_ready_in  (1'b1),
      .pop_data_out  (queue_head),
      .count_out     (queue_count)
  );

  // Stage 1, snoop lookup

  trk_vec_t snoop_match;
  logic     snoop_valid_s1_q;
  logic     snoop_hit_s1_q;
  trk_idx_t snoop_idx_s1_q;
  home_t    snoop_home_s1_q;
  txn_id_t  snoop_txn_id_s1_q;

  // Match unchained holders of the line
  // A tracker freed in the lookup cycle is left out, because the decision a
  // cycle later would otherwise name a tracker that is already free.
  always_comb begin
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      snoop_match[trk] = cam_valid_q[trk] & ~trk_snp_chained[trk] & ~trk_free_pulse[trk] &
          (cam_line_q[trk] == queue_head.line_addr);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_valid_s1_q <= 1'b0;
    end else if (link_reset) begin
      snoop_valid_s1_q <= 1'b0;
    end else begin
      snoop_valid_s1_q <= queue_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      snoop_hit_s1_q <= (snoop_match != '0);
      snoop_idx_s1_q <= encode_tracker(snoop_match);
      snoop_home_s1_q <= queue_head.home;
      snoop_txn_id_s1_q <= queue_head.txn_id;
    end
  end

  // Lock the matched tracker a cycle ahead of its snoop
  // rim_trk lowers the ready bits of a locked tracker for the next cycle, so
  // no grant picked from those bits can meet a tracker the snoop moves.
  assign snp_trk_snoop_lock = snoop_match & {NumTrackers{queue_pop}};

  // Present a hit to the tracker
  assign snp_trk_snoop = '{
          valid: snoop_valid_s1_q & snoop_hit_s1_q,
          idx: snoop_idx_s1_q,
          home: snoop_home_s1_q,
          txn_id: snoop_txn_id_s1_q
      };

  // Stage 2, answer

  logic     snoop_valid_s2_q;
  logic     snoop_hit_s2_q;
  trk_idx_t snoop_idx_s2_q;
  home_t    snoop_home_s2_q;
  txn_id_t  snoop_txn_id_s2_q;
  logic     answer_supply;
  logic     answer_resp;
  logic     answer_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_valid_s2_q <= 1'b0;
    end else if (link_reset) begin
      snoop_valid_s2_q <= 1'b0;
    end else begin
      snoop_valid_s2_q <= snoop_valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (snoop_valid_s1_q) begin
      snoop_hit_s2_q    <= snoop_hit_s1_q;
      snoop_idx_s2_q    <= snoop_idx_s1_q;
      snoop_home_s2_q   <= snoop_home_s1_q;
      snoop_txn_id_s2_q <= snoop_txn_id_s1_q;
    end
  end

  // Sort the decision
  // A hit without a decision is answered as not held. The checker reports it,
  // but the snoop is still answered so the mesh never waits on it.
  assign answer_supply = snoop_valid_s2_q & snoop_hit_s2_q & trk_snp_decision.valid &
      ((trk_snp_decision.result == SNOOP_SUPPLY) |
       (trk_snp_decision.result == SNOOP_SUPPLY_WB_SENT));
  assign answer_resp = snoop_valid_s2_q & ~answer_supply;
  assign answer_release = snoop_valid_s2_q & snoop_hit_s2_q & trk_snp_decision.valid &
      (trk_snp_decision.result == SNOOP_RELEASE);

  // Read the committed line for SnpRespData
  assign snp_lbuf_read = '{
          valid: answer_supply,
          idx: snoop_idx_s2_q,
          header: '{
              opcode: DAT_SNP_RESP_DATA,
              err: RESP_OK,
              home: snoop_home_s2_q,
              txn_id: snoop_txn_id_s2_q,
              beat: 1'b0,
              poison: '0
          }
      };

  // Supplies waiting for the link

  // A supply is reported only once the link takes its SnpRespData. Freed
  // earlier, the tracker would let the next tracker on its line send a request
  // that reaches the home ahead of that data. Snoop lines leave the line buffer
  // in the order of their row reads, and each holds its SNP credit until the
  // link takes it, so a queue as deep as the snoop queue never overflows.
  trk_idx_t     supply_head;
  logic         supply_push_ready;
  logic         supply_valid;
  logic         supply_pop;
  queue_count_t supply_count;
  logic         snoop_data_sent;
  logic         supply_done_valid_q;
  trk_idx_t     supply_done_idx_q;

  assign snoop_data_sent = lbuf_link_snp_valid && link_lbuf_snp_ready;
  assign supply_pop = snoop_data_sent && supply_valid;

  rim_fifo #(
      .T    (trk_idx_t),
      .Depth(SnoopQueueDepth)
  ) u_supply_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_in      (link_reset),
      .push_valid_in (answer_supply),
      .push_ready_out(supply_push_ready),
      .push_data_in  (snoop_idx_s2_q),
      .pop_valid_out (supply_valid),
      .pop_ready_in  (snoop_data_sent),
      .pop_data_out  (supply_head),
      .count_out     (supply_count)
  );

  // Report the supply a cycle after the link takes the line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      supply_done_valid_q <= 1'b0;
    end else if (link_reset) begin
      supply_done_valid_q <= 1'b0;
    end else begin
      supply_done_valid_q <= supply_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (supply_pop) begin
      supply_done_idx_q <= supply_head;
    end
  end

  assign snp_trk_supply_done = '{valid: supply_done_valid_q, idx: supply_done_idx_q};

  // SnpResp queue

  // Each entry belongs to a snoop whose SNP credit is still held, so a queue
  // as deep as the snoop queue never overflows and stage 2 never stalls.
  rsp_msg_t     resp_push_entry;
  rsp_msg_t     resp_head;
  logic         resp_push_ready;
  logic         resp_valid;
  logic         resp_pop;
  queue_count_t resp_count;

  assign resp_pop = resp_valid & link_snp_resp_ready;

  assign resp_push_entry = '{
          valid: 1'b1,
          opcode: RSP_SNP_RESP,
          err: RESP_OK,
          home: snoop_home_s2_q,
          txn_id: snoop_txn_id_s2_q
      };

  rim_fifo #(
      .T    (rsp_msg_t),
      .Depth(SnoopQueueDepth)
  ) u_resp_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_in      (link_reset),
      .push_valid_in (answer_resp),
      .push_ready_out(resp_push_ready),
      .push_data_in  (resp_push_entry),
      .pop_valid_out (resp_valid),
      .pop_ready_in  (link_snp_resp_ready),
      .pop_data_out  (resp_head),
      .count_out     (resp_count)
  );

  always_comb begin
    snp_link_resp = resp_head;
    snp_link_resp.valid = resp_valid;
  end

  // Snoops still to answer
  // A snoop counts from its input register until its SnpResp or SnpRespData
  // line is taken by the link, so the drain never ends with it unanswered.
  assign snp_link_idle = !link_snp_snoop.valid && !queue_pop && !snoop_valid_s1_q &&
      !snoop_valid_s2_q && !resp_valid && !supply_valid;

  // SNP credit return

  // A snoop gives its credit back once its answer is on its way to the mesh,
  // either as a SnpResp or as a SnpRespData line taken by the link. Holding the
  // credit until the line leaves the line buffer keeps that buffer from
  // overflowing while DAT credits are short. Two can finish in one cycle, so
  // the returns queue up and leave one per cycle.
  queue_count_t credit_pending_q;
  queue_count_t credit_total;
  logic         credit_send;

  assign credit_total = credit_pending_q + queue_count_t'(resp_pop) +
                        queue_count_t'(snoop_data_sent);
  assign credit_send = (credit_total != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_pending_q      <= '0;
      snp_link_snoop_credit <= 1'b0;
    end else if (link_reset) begin
      credit_pending_q      <= '0;
      snp_link_snoop_credit <= 1'b0;
    end else begin
      credit_pending_q      <= credit_total - queue_count_t'(credit_send);
      snp_link_snoop_credit <= credit_send;
    end
  end

  // Loss counters

  loss_count_t loss_count_q [NumTrackers];
  trk_vec_t    escalate_q;
  trk_vec_t    loss_hit;

  assign loss_hit = trk_vec_t'(answer_release) << snoop_idx_s2_q;

  // Count releases and escalate at the last one
  // An allocation restarts the count of its tracker.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
        loss_count_q[trk] <= '0;
      end
      escalate_q <= '0;
    end else if (link_reset) begin
      for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
        loss_count_q[trk] <= '0;
      end
      escalate_q <= '0;
    end else begin
      for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
        if (alloc_set[trk]) begin
          loss_count_q[trk] <= '0;
          escalate_q[trk]   <= 1'b0;
        end else if (loss_hit[trk]) begin
          if (loss_count_q[trk] == LossLastCount) begin
            escalate_q[trk] <= 1'b1;
          end else begin
            loss_count_q[trk] <= loss_count_q[trk] + 1'b1;
          end
        end
      end
    end
  end

  assign snp_trk_escalate = escalate_q;

  // Queue state for the checker
  // The SNP credits leave room for every push, so the push readies and counts
  // of the three queues are read only by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_queue_state;
  assign unused_queue_state = ^{
          queue_push_ready,
          queue_count,
          supply_push_ready,
          supply_count,
          resp_push_ready,
          resp_count
      };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
