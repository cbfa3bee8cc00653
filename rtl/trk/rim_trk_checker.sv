// Tracker array checker

// The checker takes whole port structs and reads only some of their fields.
/* verilator lint_off UNUSEDSIGNAL */
module rim_trk_checker
  import rim_pkg::*;
  import rim_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation
    input logic     axi_trk_wr_valid,
    input logic     trk_axi_wr_ready,
    input logic     axi_trk_rd_valid,
    input logic     trk_axi_rd_ready,
    input logic     lbuf_trk_wpiece_ready,
    input trk_ref_t trk_lbuf_wpiece,
    input logic     trk_snp_lookup_valid,
    input logic     trk_alloc_valid,
    input alloc_t   trk_alloc,
    input trk_vec_t trk_free_pulse,
    input trk_vec_t trk_snp_chained,

    // Ordering
    input trk_vec_t           trk_order_commit_ready,
    input trk_vec_t           trk_order_start_ready,
    input order_grant_t [1:0] order_trk_grant,
    input trk_event_t         trk_order_done,
    input trk_event_t         trk_order_fail,

    // Requests
    input trk_vec_t                   trk_req_want,
    input trk_vec_t                   trk_req_retry_wait,
    input gen_t     [NumTrackers-1:0] trk_req_gen,
    input trk_ref_t [            1:0] req_trk_sent,
    input trk_ref_t [            1:0] trk_req_retry,

    // Responses from the mesh
    input rsp_msg_t  [1:0] link_trk_rsp,
    input logic            link_rx_dat_valid,
    input dat_line_t       link_rx_dat_line,
    input logic            trk_link_protocol_error,

    // Snoops
    input trk_vec_t        snp_trk_snoop_lock,
    input snoop_hit_t      snp_trk_snoop,
    input snoop_decision_t trk_snp_decision,
    input trk_ref_t        snp_trk_supply_done,

    // Outputs with a handshake
    input rsp_msg_t       trk_link_comp_ack,
    input logic           link_trk_comp_ack_ready,
    input lbuf_dat_read_t trk_lbuf_wb,
    input logic           lbuf_trk_wb_ready,
    input logic           lbuf_link_wb_valid,
    input dat_header_t    lbuf_link_wb_header,
    input logic           link_lbuf_wb_ready,

    // Events
    input rd_data_cmd_t                trk_rd_data,
    input trk_ref_t     [NumBanks-1:0] lbuf_trk_fill_done,
    input trk_ref_t                    trk_atom_start,
    input trk_ref_t                    trk_atom_cancel,
    input trk_ref_t                    atom_trk_written,
    input trk_ref_t                    rd_trk_done,
    input logic                        link_drain,
    input logic                        link_reset,

    // Tracker registers and the free pool
    input entry_t         entry     [NumTrackers],
    input trk_vec_t       pool,
    input logic     [1:0] slot_valid,
    input trk_idx_t [1:0] slot_idx,

    // Allocator free port
    input trk_vec_t free_request,
    input trk_vec_t free_grant,
    input trk_vec_t free_park,
    input trk_vec_t free_unpark,

    // Parked count for the registers
    input trk_count_t trk_ras_parked_count
);

  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned ReadLimit = NumTrackers - ReservedWriteTrackers;
  localparam int unsigned WriteLimit = NumTrackers - ReservedReadTrackers;

  // These assertions sample the reset level at the clock on purpose, and the
  // linter would report that as a synchronous use of an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // Per-tracker views
  trk_vec_t   free_vec;
  trk_vec_t   parked_vec;
  trk_vec_t   chained_vec;
  trk_vec_t   owned_write_vec;
  trk_vec_t   start_vec;
  trk_vec_t   owned_vec;
  trk_vec_t   atomic_vec;
  trk_vec_t   started_vec;
  trk_vec_t   read_vec;
  trk_vec_t   ack_bad_vec;
  trk_vec_t   held_vec;
  trk_vec_t   pooled_vec;
  ack_state_e ack_last        [NumTrackers];
  int         read_count;
  int         write_count;

  always_comb begin
    read_count  = 0;
    write_count = 0;
    pooled_vec  = pool;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (slot_valid[slot]) begin
        pooled_vec[slot_idx[slot]] = 1'b1;
      end
    end
    for (int unsigned index = 0; index < NumTrackers; index++) begin
      free_vec[index] = (entry[index].state == TRK_FREE);
      parked_vec[index] = free_vec[index] && entry[index].parked;
      chained_vec[index] = (entry[index].state == TRK_CHAINED);
      owned_write_vec[index] = (entry[index].state == TRK_OWNED) &&
          ((entry[index].kind == KIND_WRITE_FULL) || (entry[index].kind == KIND_WRITE_PARTIAL));
      start_vec[index] = ((entry[index].state == TRK_OWNED) &&
                          (entry[index].kind == KIND_ATOMIC) && !entry[index].perm) ||
          ((entry[index].state == TRK_WAIT_ORDER) && (entry[index].kind != KIND_READ));
      owned_vec[index] = (entry[index].state == TRK_OWNED);
      atomic_vec[index] = (entry[index].state == TRK_ATOMIC);
      started_vec[index] = atomic_vec[index] && entry[index].started;
      read_vec[index] = (entry[index].kind == KIND_READ);
      held_vec[index] = (entry[index].state == TRK_OWNED) ||
          (entry[index].state == TRK_COMMITTED) || (entry[index].state == TRK_ATOMIC);

      // Follow NONE, OWED, SENDING and back, one step at a time
      unique case (ack_last[index])
        ACK_NONE: ack_bad_vec[index] = (entry[index].ack == ACK_SENDING);
        ACK_OWED: ack_bad_vec[index] = 1'b0;
        default:  ack_bad_vec[index] = (entry[index].ack == ACK_OWED);
      endcase

      if (!free_vec[index]) begin
        if (read_vec[index]) begin
          read_count++;
        end else begin
          write_count++;
        end
      end
    end
  end

  // Cycles since the last link reset, saturating
  logic [4:0] since_link_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_link_reset_q <= '1;
    end else if (link_reset) begin
      since_link_reset_q <= '0;
    end else if (since_link_reset_q != '1) begin
      since_link_reset_q <= since_link_reset_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < NumTrackers; index++) begin
        ack_last[index] <= ACK_NONE;
      end
    end else begin
      for (int unsigned index = 0; index < NumTrackers; index++) begin
        ack_last[index] <= entry[index].ack;
      end
    end
  end

  // Generations whose grant was refused with an error
  // A mark is set by a Comp or CompData that grants nothing and cleared when
  // a request goes out again under that tag, because only then may a new
  // grant for it arrive.
  localparam txn_id_t TxnHighMask = ~txn_id_t'((1 << TagWidth) - 1);

  gen_vec_t refused_q    [NumTrackers];
  gen_vec_t refused_d    [NumTrackers];
  logic     refused_seen;
  tag_t     ack_tag;

  function automatic logic tag_in_range(txn_id_t txn_id);
    return (txn_id & TxnHighMask) == '0;
  endfunction

  always_comb begin
    tag_t tag;
    logic is_data;
    logic data_refused;
    refused_d = refused_q;
    refused_seen = 1'b0;

    // Clear the tags sent again
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (req_trk_sent[slot].valid) begin
        refused_d[req_trk_sent[slot].idx][trk_req_gen[req_trk_sent[slot].idx]] = 1'b0;
      end
    end

    // Mark refused grants
    for (int unsigned slot = 0; slot < 2; slot++) begin
      logic is_comp;
      logic refused;
      tag = tag_of(link_trk_rsp[slot].txn_id);
      is_comp = link_trk_rsp[slot].valid && (link_trk_rsp[slot].opcode == RSP_COMP);
      refused = grant_refused_of(1'b1, link_trk_rsp[slot].err);
      if (is_comp && refused && tag_in_range(link_trk_rsp[slot].txn_id)) begin
        refused_d[tag.idx][tag.gen] = 1'b1;
        refused_seen = 1'b1;
      end
    end
    tag = tag_of(link_rx_dat_line.header.txn_id);
    is_data = link_rx_dat_valid && (link_rx_dat_line.header.opcode == DAT_COMP_DATA);
    data_refused = grant_refused_of(1'b0, link_rx_dat_line.header.err);
    if (is_data && data_refused && tag_in_range(link_rx_dat_line.header.txn_id)) begin
      refused_d[tag.idx][tag.gen] = 1'b1;
      refused_seen = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < NumTrackers; index++) begin
        refused_q[index] <= '0;
      end
    end else begin
      refused_q <= refused_d;
    end
  end

  assign ack_tag = tag_of(trk_link_comp_ack.txn_id);

  // Responses from another home
  // A response is taken only from the home that its tag waits on, the
  // tracker's home for the current generation and the home of the request
  // for a marked one. Any other is reported in the next cycle.
  logic        wrong_home_d;
  logic        wrong_home_q;
  tag_t  [1:0] response_tag;
  home_t [1:0] response_awaited;
  logic  [1:0] response_wrong;
  tag_t        data_tag;
  home_t       data_awaited;
  logic        data_wrong;

  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      response_tag[slot] = tag_of(link_trk_rsp[slot].txn_id);
      response_awaited[slot] = entry[response_tag[slot].idx].mark[response_tag[slot].gen].marked ?
          entry[response_tag[slot].idx].mark[response_tag[slot].gen].home :
          entry[response_tag[slot].idx].home;
      response_wrong[slot] = link_trk_rsp[slot].valid && tag_in_range(link_trk_rsp[slot].txn_id) &&
          (link_trk_rsp[slot].home != response_awaited[slot]);
    end
    data_tag = tag_of(link_rx_dat_line.header.txn_id);
    data_awaited = entry[data_tag.idx].mark[data_tag.gen].marked ?
        entry[data_tag.idx].mark[data_tag.gen].home : entry[data_tag.idx].home;
    data_wrong = link_rx_dat_valid && tag_in_range(link_rx_dat_line.header.txn_id) &&
        (link_rx_dat_line.header.home != data_awaited);
    wrong_home_d = (|response_wrong) || data_wrong;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrong_home_q <= 1'b0;
    end else begin
      wrong_home_q <= wrong_home_d;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) wrong_home_q |-> trk_link_protocol_error)
  else $error("rim_trk: response from another home taken without a protocol error");

  // Allocation handshakes
  assert property (@(posedge clk) disable iff (!rst_n) !(trk_axi_wr_ready && trk_axi_rd_ready))
  else $error("rim_trk: two allocations in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      (!trk_axi_wr_ready || (axi_trk_wr_valid && lbuf_trk_wpiece_ready)) &&
      (!trk_axi_rd_ready || axi_trk_rd_valid))
  else $error("rim_trk: piece taken without valid or row ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_alloc_valid == (trk_axi_wr_ready || trk_axi_rd_ready)) &&
      (trk_snp_lookup_valid == trk_alloc_valid) && (trk_lbuf_wpiece.valid == trk_axi_wr_ready))
  else $error("rim_trk: allocation broadcast disagrees with the handshakes");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_alloc_valid |-> free_vec[trk_alloc.idx] && !entry[trk_alloc.idx].parked &&
      !link_reset)
  else $error("rim_trk: allocated tracker not free");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_lbuf_wpiece.valid |-> trk_lbuf_wpiece.idx == trk_alloc.idx)
  else $error("rim_trk: piece row differs from the tracker");

  // Free list
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      trk_free_pulse
  ) && ((trk_free_pulse & ~free_vec) == '0))
  else $error("rim_trk: free pulse of a tracker in use");

  assert property (@(posedge clk) disable iff (!rst_n) (pooled_vec & ~free_vec) == '0)
  else $error("rim_trk: tracker in use is in the free pool");

  assert property (@(posedge clk) disable iff (!rst_n) (pool & parked_vec) == '0)
  else $error("rim_trk: parked tracker in the free pool");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(slot_valid[0] && slot_valid[1] && (slot_idx[0] == slot_idx[1])) &&
      !(slot_valid[0] && pool[slot_idx[0]]) && !(slot_valid[1] && pool[slot_idx[1]]))
  else $error("rim_trk: free tracker held twice");

  // Every free tracker that is not parked waits in the pool or a slot
  assert property (@(posedge clk) disable iff (!rst_n) pooled_vec == (free_vec & ~parked_vec))
  else $error("rim_trk: free tracker lost from the pool");

  // Reservations
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_count <= ReadLimit) && (write_count <= WriteLimit))
  else $error("rim_trk: class above its reservation limit");

  // Levels of free and chained trackers
  assert property (@(posedge clk) disable iff (!rst_n)
      ((trk_req_want | trk_order_commit_ready | trk_order_start_ready | trk_snp_chained |
        trk_req_retry_wait) & free_vec) == '0)
  else $error("rim_trk: free tracker shows a level");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_snp_chained == chained_vec && ((trk_req_want & chained_vec) == '0))
  else $error("rim_trk: chained flag disagrees with the state");

  // Ready promise
  // A ready bit is high only in a state that takes its grant, and is low
  // there only after a snoop lock, or for an owned line a drain, of the
  // cycle before. A tracker ready in one cycle is still in such a state in
  // the next unless a grant or a link reset of the first cycle moved it, so
  // a grant may answer the ready bits of its own cycle or of the one before.
  trk_vec_t lock_last_q;
  trk_vec_t commit_ready_last_q;
  trk_vec_t start_ready_last_q;
  trk_vec_t granted_last_q;
  logic     drain_last_q;
  logic     reset_last_q;
  trk_vec_t granted;
  trk_vec_t commit_promise_broken;
  trk_vec_t start_promise_broken;

  always_comb begin
    granted = '0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (order_trk_grant[slot].valid) begin
        granted[order_trk_grant[slot].idx] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_last_q         <= '0;
      commit_ready_last_q <= '0;
      start_ready_last_q  <= '0;
      granted_last_q      <= '0;
      drain_last_q        <= 1'b0;
      reset_last_q        <= 1'b0;
    end else begin
      lock_last_q         <= snp_trk_snoop_lock;
      commit_ready_last_q <= trk_order_commit_ready;
      start_ready_last_q  <= trk_order_start_ready;
      granted_last_q      <= granted;
      drain_last_q        <= link_drain;
      reset_last_q        <= link_reset;
    end
  end

  assign commit_promise_broken = commit_ready_last_q & ~granted_last_q &
      {NumTrackers{!reset_last_q}} & ~owned_write_vec;
  assign start_promise_broken = start_ready_last_q & ~granted_last_q &
      {NumTrackers{!reset_last_q}} & ~start_vec;

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_order_commit_ready == (owned_write_vec & ~lock_last_q &
                                 ~{NumTrackers{drain_last_q}}) &&
      trk_order_start_ready == (start_vec & ~lock_last_q &
                                ~(owned_vec & {NumTrackers{drain_last_q}})))
  else $error("rim_trk: ready vector disagrees with the state, the lock and the drain");

  assert property (@(posedge clk) disable iff (!rst_n)
      (commit_promise_broken == '0) && (start_promise_broken == '0))
  else
    $error(
        "rim_trk: ready promise broken, commit %h start %h",
        commit_promise_broken,
        start_promise_broken
    );

  // Grants from rim_order
  for (genvar slot = 0; slot < 2; slot++) begin : gen_grant
    assert property (@(posedge clk) disable iff (!rst_n)
        order_trk_grant[slot].valid && (order_trk_grant[slot].kind == GRANT_COMMIT) |->
        owned_write_vec[order_trk_grant[slot].idx] &&
        (trk_order_commit_ready[order_trk_grant[slot].idx] ||
         (commit_ready_last_q[order_trk_grant[slot].idx] &&
          !granted_last_q[order_trk_grant[slot].idx])))
    else $error("rim_trk: commit granted to a tracker that cannot take it");

    assert property (@(posedge clk) disable iff (!rst_n)
        order_trk_grant[slot].valid && (order_trk_grant[slot].kind == GRANT_START) |->
        start_vec[order_trk_grant[slot].idx] &&
        (trk_order_start_ready[order_trk_grant[slot].idx] ||
         (start_ready_last_q[order_trk_grant[slot].idx] &&
          !granted_last_q[order_trk_grant[slot].idx])))
    else $error("rim_trk: start granted to a tracker that cannot take it");

    assert property (@(posedge clk) disable iff (!rst_n)
        order_trk_grant[slot].valid |-> !free_vec[order_trk_grant[slot].idx])
    else $error("rim_trk: grant to a free tracker");

    assert property (@(posedge clk) disable iff (!rst_n)
        req_trk_sent[slot].valid |->
        trk_req_want[req_trk_sent[slot].idx] || trk_req_retry_wait[req_trk_sent[slot].idx])
    else $error("rim_trk: request sent for a tracker that wants none");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      order_trk_grant[0].valid && order_trk_grant[1].valid |->
      order_trk_grant[0].idx != order_trk_grant[1].idx)
  else $error("rim_trk: two grants to one tracker");

  assert property (@(posedge clk) disable iff (!rst_n)
      req_trk_sent[0].valid && req_trk_sent[1].valid |->
      req_trk_sent[0].idx != req_trk_sent[1].idx)
  else $error("rim_trk: one tracker sent twice in a cycle");

  // RetryAck reports against the credit waits
  // Only a kept RetryAck moves a tracker into TRK_RETRY_WAIT, from a state
  // without the wait, so each report names a tracker whose wait bit rises in
  // the report's cycle and each rise has its report.
  trk_vec_t retry_report_vec;
  trk_vec_t retry_wait_last_q;
  trk_vec_t retry_wait_rise;
  logic     retry_at_link_reset;

  always_comb begin
    retry_report_vec = '0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (trk_req_retry[slot].valid) begin
        retry_report_vec[trk_req_retry[slot].idx] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_wait_last_q <= '0;
    end else begin
      retry_wait_last_q <= trk_req_retry_wait;
    end
  end

  assign retry_wait_rise = trk_req_retry_wait & ~retry_wait_last_q;

  assert property (@(posedge clk) disable iff (!rst_n)
      (retry_report_vec & ~trk_req_retry_wait) == '0)
  else $error("rim_trk: RetryAck reported for a tracker that waits for no credit grant");

  assert property (@(posedge clk) disable iff (!rst_n) (retry_wait_rise & ~retry_report_vec) == '0)
  else $error("rim_trk: tracker waits for a credit grant without a RetryAck report");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_req_retry[0].valid && trk_req_retry[1].valid |->
      trk_req_retry[0].idx != trk_req_retry[1].idx)
  else $error("rim_trk: one tracker refused twice in a cycle");

  // Find a RetryAck for a waiting tracker in the link-reset cycle
  always_comb begin
    retry_at_link_reset = 1'b0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      trk_state_e state;
      logic       retry_ack;
      logic       current;
      logic       waiting;
      state = entry[response_tag[slot].idx].state;
      retry_ack = link_trk_rsp[slot].valid && (link_trk_rsp[slot].opcode == RSP_RETRY_ACK);
      current = tag_in_range(link_trk_rsp[slot].txn_id) &&
          (response_tag[slot].gen == entry[response_tag[slot].idx].gen);
      waiting = (state == TRK_WAIT_GRANT) ||
          ((state == TRK_WRITE_PTL) && (entry[response_tag[slot].idx].phase == PTL_WAIT_DBID));
      if (retry_ack && current && waiting) begin
        retry_at_link_reset = link_reset;
      end
    end
  end

  // Chained trackers stay off the mesh
  assert property (@(posedge clk) disable iff (!rst_n) (trk_req_want & chained_vec) == '0)
  else $error("rim_trk: chained tracker wants to send a request");

  for (genvar slot = 0; slot < 2; slot++) begin : g_sent_chained
    assert property (@(posedge clk) disable iff (!rst_n)
        req_trk_sent[slot].valid |-> !chained_vec[req_trk_sent[slot].idx])
    else $error("rim_trk: chained tracker %0d sent a request", req_trk_sent[slot].idx);
  end

  // Failed trackers only release their lines
  for (genvar slot = 0; slot < 2; slot++) begin : g_sent_failed
    assert property (@(posedge clk) disable iff (!rst_n)
        req_trk_sent[slot].valid |-> !entry[req_trk_sent[slot].idx].failed ||
        (entry[req_trk_sent[slot].idx].opcode == REQ_EVICT))
    else $error("rim_trk: failed tracker %0d asked for its line again", req_trk_sent[slot].idx);
  end

  // Write-back data on its way out
  // A command of the tracker's current generation puts its line's data into
  // the line buffer, and the link taking data of that tag ends it.
  trk_vec_t data_queued_q;
  trk_vec_t data_queued_d;
  gen_t     command_gen;
  tag_t     leaving_tag;

  assign command_gen = tag_of(trk_lbuf_wb.header.txn_id).gen;
  assign leaving_tag = tag_of(lbuf_link_wb_header.txn_id);

  always_comb begin
    data_queued_d = data_queued_q;
    if (trk_lbuf_wb.valid && lbuf_trk_wb_ready && (command_gen == entry[trk_lbuf_wb.idx].gen)) begin
      data_queued_d[trk_lbuf_wb.idx] = 1'b1;
    end
    if (lbuf_link_wb_valid && link_lbuf_wb_ready &&
        (leaving_tag.gen == entry[leaving_tag.idx].gen)) begin
      data_queued_d[leaving_tag.idx] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_queued_q <= '0;
    end else if (link_reset) begin
      data_queued_q <= '0;
    end else begin
      data_queued_q <= data_queued_d;
    end
  end

  // Freed earlier, the tracker would let the next request on its line reach
  // the home ahead of the line's data.
  assert property (@(posedge clk) disable iff (!rst_n || link_reset) (trk_free_pulse & $past(
      data_queued_q
  )) == '0)
  else $error("rim_trk: tracker freed while its write-back data is still in the line buffer");

  // Snoop decisions, one cycle after each snoop
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> trk_snp_decision.valid == $past(
      snp_trk_snoop.valid
  ) && (!trk_snp_decision.valid || trk_snp_decision.idx == $past(
      snp_trk_snoop.idx
  )))
  else $error("rim_trk: snoop decision missing or misplaced");

  assert property (@(posedge clk) disable iff (!rst_n)
      snp_trk_snoop.valid |-> !chained_vec[snp_trk_snoop.idx])
  else $error("rim_trk: snoop for a chained tracker");

  // Snoop against write-back data
  // A supplied line never also leaves as valid WriteBack data, and a snoop
  // that comes before the data request is loaded always takes the line.
  logic snoop_meets_valid_wb;
  logic decision_meets_valid_wb;
  logic decision_supply;
  logic snoop_before_wb_load;

  always_comb begin
    trk_state_e snooped_state;
    snooped_state = entry[snp_trk_snoop.idx].state;
    decision_supply = (trk_snp_decision.result == SNOOP_SUPPLY) ||
        (trk_snp_decision.result == SNOOP_SUPPLY_WB_SENT);
    snoop_meets_valid_wb = snp_trk_snoop.valid && trk_lbuf_wb.valid &&
        (trk_lbuf_wb.idx == snp_trk_snoop.idx) &&
        (trk_lbuf_wb.header.opcode == DAT_WRITE_BACK);
    decision_meets_valid_wb = trk_snp_decision.valid && trk_lbuf_wb.valid &&
        (trk_lbuf_wb.idx == trk_snp_decision.idx) &&
        (trk_lbuf_wb.header.opcode == DAT_WRITE_BACK);
    snoop_before_wb_load = snp_trk_snoop.valid && !entry[snp_trk_snoop.idx].wb_cancel &&
        !entry[snp_trk_snoop.idx].wb_inflight &&
        ((snooped_state == TRK_WRITE_BACK) || (snooped_state == TRK_WB_DATA));
  end

  assert property (@(posedge clk) disable iff (!rst_n) snoop_meets_valid_wb |=> !decision_supply)
  else $error("rim_trk: snoop supplied a line whose WriteBack data was already loaded");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_snp_decision.valid && decision_supply |-> !decision_meets_valid_wb)
  else $error("rim_trk: WriteBack data loaded valid for a line a snoop supplied");

  assert property (@(posedge clk) disable iff (!rst_n)
      snoop_before_wb_load |=> trk_snp_decision.result == SNOOP_SUPPLY_WB_SENT)
  else $error("rim_trk: snoop before the WriteBack data load answered without data");

  // A link reset stops the wait for a supply, so a late done is allowed then.
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_trk_supply_done.valid && (since_link_reset_q == '1) |->
      entry[snp_trk_supply_done.idx].supply_wait)
  else $error("rim_trk: supply done without a supply");

  // Exactly one CompAck per grant
  assert property (@(posedge clk) disable iff (!rst_n) ack_bad_vec == '0)
  else $error("rim_trk: CompAck state skipped a step");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_link_comp_ack.valid |-> trk_link_comp_ack.opcode == RSP_COMP_ACK)
  else $error("rim_trk: CompAck with a wrong opcode");

  // No CompAck for a grant that carried an error
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_link_comp_ack.valid |-> !refused_q[ack_tag.idx][ack_tag.gen])
  else $error("rim_trk: CompAck for a grant refused with an error");

  // Output handshakes hold their payload
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_link_comp_ack.valid && !link_trk_comp_ack_ready |=> $stable(
      trk_link_comp_ack
  ))
  else $error("rim_trk: CompAck changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_lbuf_wb.valid && !lbuf_trk_wb_ready |=> $stable(
      trk_lbuf_wb
  ))
  else $error("rim_trk: write-back request changed while stalled");

  // Atomics
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_atom_start.valid |-> atomic_vec[trk_atom_start.idx] &&
      !entry[trk_atom_start.idx].started)
  else $error("rim_trk: ALU start outside an atomic tracker");

  assert property (@(posedge clk) disable iff (!rst_n)
      trk_atom_cancel.valid |-> started_vec[trk_atom_cancel.idx] &&
      snp_trk_snoop.valid && (snp_trk_snoop.idx == trk_atom_cancel.idx))
  else $error("rim_trk: ALU cancel without a started ALU");

  assert property (@(posedge clk) disable iff (!rst_n)
      atom_trk_written.valid |-> started_vec[atom_trk_written.idx])
  else $error("rim_trk: ALU write for a tracker that did not start it");

  // Read answers
  // A failed atomic answers its R beat with SLVERR
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_rd_data.valid |-> (read_vec[trk_rd_data.idx] ||
                             ((entry[trk_rd_data.idx].kind == KIND_ATOMIC) &&
                              (trk_rd_data.status == RD_STATUS_SLVERR))) &&
                            !free_vec[trk_rd_data.idx])
  else $error("rim_trk: read data command for a tracker that is no read or failed atomic");

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_trk_done.valid |-> read_vec[rd_trk_done.idx] && !free_vec[rd_trk_done.idx])
  else $error("rim_trk: read done for a tracker that is no read");

  // Order events
  assert property (@(posedge clk) disable iff (!rst_n)
      (!trk_order_done.valid || !free_vec[trk_order_done.idx]) &&
      (!trk_order_fail.valid || (!free_vec[trk_order_fail.idx] && trk_order_fail.error)))
  else $error("rim_trk: order event for a free tracker");

  // Fill before ownership
  // A row write reported by rim_lbuf belongs to the tracker's one fill in
  // flight, and no tracker owns, commits or runs the ALU on a row whose fill
  // is still queued.
  trk_vec_t fill_stray_vec;
  trk_vec_t fill_early_vec;

  always_comb begin
    fill_stray_vec = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (lbuf_trk_fill_done[bank].valid && !entry[lbuf_trk_fill_done[bank].idx].fill_pending) begin
        fill_stray_vec[lbuf_trk_fill_done[bank].idx] = 1'b1;
      end
    end
    for (int unsigned index = 0; index < NumTrackers; index++) begin
      fill_early_vec[index] = entry[index].fill_pending &&
          ((entry[index].state == TRK_OWNED) || (entry[index].state == TRK_ATOMIC) ||
           (entry[index].state == TRK_COMMITTED));
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) fill_stray_vec == '0)
  else $error("rim_trk: row write reported for a tracker without a fill in flight");

  assert property (@(posedge clk) disable iff (!rst_n) fill_early_vec == '0)
  else $error("rim_trk: line owned while its fill is still queued");

  // Cases worth seeing
  for (genvar slot = 0; slot < 2; slot++) begin : gen_grant_cover
    cover property (@(posedge clk) disable iff (!rst_n)
        snp_trk_snoop.valid && order_trk_grant[slot].valid &&
        (order_trk_grant[slot].kind == GRANT_COMMIT) &&
        (order_trk_grant[slot].idx == snp_trk_snoop.idx));

    cover property (@(posedge clk) disable iff (!rst_n)
        snp_trk_snoop.valid && order_trk_grant[slot].valid &&
        (order_trk_grant[slot].kind == GRANT_START) &&
        (order_trk_grant[slot].idx == snp_trk_snoop.idx));
  end

  // Drain that finds an owned tracker ready, and one granted in its first cycle
  cover property (@(posedge clk) disable iff (!rst_n)
      link_drain && (((trk_order_commit_ready | trk_order_start_ready) & owned_vec) != '0));

  cover property (@(posedge clk) disable iff (!rst_n)
      link_drain && ((granted & (commit_ready_last_q | start_ready_last_q) & owned_vec) != '0));

  cover property (@(posedge clk) disable iff (!rst_n)
      trk_snp_decision.valid && (trk_snp_decision.result == SNOOP_SUPPLY_WB_SENT) &&
      trk_lbuf_wb.valid && (trk_lbuf_wb.idx == trk_snp_decision.idx));

  cover property (@(posedge clk) disable iff (!rst_n) snoop_meets_valid_wb);

  cover property (@(posedge clk) disable iff (!rst_n) (trk_req_retry_wait != '0));

  cover property (@(posedge clk) disable iff (!rst_n) (parked_vec != '0));

  // Parked count two cycles behind the parked trackers
  logic [1:0] count_settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_settled_q <= '0;
    end else begin
      count_settled_q <= {count_settled_q[0], 1'b1};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      count_settled_q[1] |-> (int'(trk_ras_parked_count) == $past(
      $countones(parked_vec), 2
  )))
  else
    $error(
        "rim_trk: parked count %0d, %0d trackers parked two cycles earlier",
        trk_ras_parked_count,
        $past(
            $countones(parked_vec), 2
        )
    );

  cover property (@(posedge clk) disable iff (!rst_n) trk_atom_cancel.valid);

  cover property (@(posedge clk) disable iff (!rst_n) refused_seen);

  cover property (@(posedge clk) disable iff (!rst_n) (held_vec != '0) && link_reset);

  cover property (@(posedge clk) disable iff (!rst_n) retry_at_link_reset);

  // Allocator service as its ports show it
  // These mirror the formal harness of rim_trk_alloc, so the same port
  // properties run in every test.
  localparam int unsigned FreeWaitWidth = $clog2(NumTrackers + 1);
  localparam int unsigned IdleAgeWidth = 2;

  trk_vec_t                                         alloc_onehot;
  trk_vec_t                                         service_q;
  trk_vec_t                                         service_read_q;
  trk_vec_t                                         service_parked_q;
  logic        [NumTrackers-1:0][FreeWaitWidth-1:0] free_wait_q;
  logic        [NumTrackers-1:0][ IdleAgeWidth-1:0] idle_age_q;
  int unsigned                                      service_read_count;
  int unsigned                                      service_write_count;
  logic                                             settled_any;

  assign alloc_onehot = trk_vec_t'(trk_alloc_valid) << trk_alloc.idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      service_q        <= '0;
      service_read_q   <= '0;
      service_parked_q <= '0;
      free_wait_q      <= '0;
      idle_age_q       <= '0;
    end else begin
      service_q <= (service_q & ~free_grant) | alloc_onehot;
      service_read_q <= (service_read_q & ~alloc_onehot) |
          (alloc_onehot & {NumTrackers{trk_axi_rd_ready}});
      service_parked_q <= (service_parked_q & ~free_unpark) | (free_grant & free_park);
      for (int unsigned index = 0; index < NumTrackers; index++) begin
        if (free_request[index] && !free_grant[index]) begin
          free_wait_q[index] <= free_wait_q[index] + 1'b1;
        end else begin
          free_wait_q[index] <= '0;
        end
        if (service_q[index] || service_parked_q[index] || alloc_onehot[index]) begin
          idle_age_q[index] <= '0;
        end else if (idle_age_q[index] != '1) begin
          idle_age_q[index] <= idle_age_q[index] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    service_read_count = 0;
    service_write_count = 0;
    settled_any = 1'b0;
    for (int unsigned index = 0; index < NumTrackers; index++) begin
      if (service_q[index] && service_read_q[index]) begin
        service_read_count++;
      end
      if (service_q[index] && !service_read_q[index]) begin
        service_write_count++;
      end
      if (!service_q[index] && !service_parked_q[index] && (idle_age_q[index] != '0)) begin
        settled_any = 1'b1;
      end
    end
  end

  // Every free request granted within NumTrackers cycles
  assert property (@(posedge clk) disable iff (!rst_n)
      ((free_grant & ~free_request) == '0) && $onehot0(
      free_grant
  ))
  else $error("rim_trk: free grant without a request");

  for (genvar index = 0; index < NumTrackers; index++) begin : gen_free_wait
    assert property (@(posedge clk) disable iff (!rst_n) 32'(free_wait_q[index]) < NumTrackers)
    else $error("rim_trk: free request of tracker %0d waits too long", index);
  end

  // A piece is refused only when its class is full, no tracker has settled
  // in the pool, the link is in reset or the other class wins the cycle
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_trk_rd_valid && !link_reset && (service_read_count < ReadLimit) && settled_any |->
      trk_axi_rd_ready || trk_axi_wr_ready)
  else $error("rim_trk: read piece refused with a free tracker");

  assert property (@(posedge clk) disable iff (!rst_n)
      axi_trk_wr_valid && lbuf_trk_wpiece_ready && !link_reset &&
      (service_write_count < WriteLimit) && settled_any |->
      trk_axi_rd_ready || trk_axi_wr_ready)
  else $error("rim_trk: write piece refused with a free tracker");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind rim_trk rim_trk_checker u_rim_trk_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .axi_trk_wr_valid       (axi_trk_wr_valid),
    .trk_axi_wr_ready       (trk_axi_wr_ready),
    .axi_trk_rd_valid       (axi_trk_rd_valid),
    .trk_axi_rd_ready       (trk_axi_rd_ready),
    .lbuf_trk_wpiece_ready  (lbuf_trk_wpiece_ready),
    .trk_lbuf_wpiece        (trk_lbuf_wpiece),
    .trk_snp_lookup_valid   (trk_snp_lookup_valid),
    .trk_alloc_valid        (trk_alloc_valid),
    .trk_alloc              (trk_alloc),
    .trk_free_pulse         (trk_free_pulse),
    .trk_snp_chained        (trk_snp_chained),
    .trk_order_commit_ready (trk_order_commit_ready),
    .trk_order_start_ready  (trk_order_start_ready),
    .order_trk_grant        (order_trk_grant),
    .trk_order_done         (trk_order_done),
    .trk_order_fail         (trk_order_fail),
    .trk_req_want           (trk_req_want),
    .trk_req_retry_wait     (trk_req_retry_wait),
    .trk_req_gen            (trk_req_gen),
    .req_trk_sent           (req_trk_sent),
    .trk_req_retry          (trk_req_retry),
    .link_trk_rsp           (link_trk_rsp),
    .link_rx_dat_valid      (link_rx_dat_valid),
    .link_rx_dat_line       (link_rx_dat_line),
    .snp_trk_snoop_lock     (snp_trk_snoop_lock),
    .snp_trk_snoop          (snp_trk_snoop),
    .trk_snp_decision       (trk_snp_decision),
    .snp_trk_supply_done    (snp_trk_supply_done),
    .trk_link_comp_ack      (trk_link_comp_ack),
    .link_trk_comp_ack_ready(link_trk_comp_ack_ready),
    .trk_link_protocol_error(trk_link_protocol_error),
    .trk_lbuf_wb            (trk_lbuf_wb),
    .lbuf_trk_wb_ready      (lbuf_trk_wb_ready),
    .lbuf_link_wb_valid     (lbuf_link_wb_valid),
    .lbuf_link_wb_header    (lbuf_link_wb_header),
    .link_lbuf_wb_ready     (link_lbuf_wb_ready),
    .trk_rd_data            (trk_rd_data),
    .lbuf_trk_fill_done     (lbuf_trk_fill_done),
    .trk_atom_start         (trk_atom_start),
    .trk_atom_cancel        (trk_atom_cancel),
    .atom_trk_written       (atom_trk_written),
    .rd_trk_done            (rd_trk_done),
    .link_drain             (link_drain),
    .link_reset             (link_reset),
    .entry                  (entry),
    .pool                   (u_alloc.pool_q),
    .slot_valid             (u_alloc.slot_valid_q),
    .slot_idx               (u_alloc.slot_idx_q),
    .free_request           (u_alloc.free_request_in),
    .free_grant             (u_alloc.free_grant_out),
    .free_park              (u_alloc.park_in),
    .free_unpark            (u_alloc.unpark_in),
    .trk_ras_parked_count   (trk_ras_parked_count)
);
