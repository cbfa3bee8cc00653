// Tracker and snoop unit testbench

module tb_trk_snp;

  localparam longint unsigned WatchdogCycles = 64'd200_000;

  import rim_pkg::*;

  localparam int unsigned MaxStreams = (NumStreams < 8) ? NumStreams : 8;
  localparam int unsigned Watchdog = 150000;
  localparam int unsigned DrainLostLines = 3;

  // Clock and reset
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Knobs
  string                             test_name;
  int                                seed;
  int                                num_pieces;
  int                                num_lines;
  int                                num_streams;
  int                                percent_read;
  int                                percent_wrong_home;
  int                                percent_partial;
  int                                percent_atomic;
  int                                percent_relaxed;
  int                                percent_snoop;
  int                                percent_retry;
  int                                percent_nderr;
  int                                percent_derr;
  int                                percent_ptl_derr;
  int                                percent_late;
  int                                percent_commit_hold;
  int                                percent_commit_on_snoop;
  int                                percent_fail_hold;
  int                                percent_fail_on_snoop;
  int                                percent_stall;
  int                                percent_snoop_at_wb;
  int                                dbid_delay_max;
  int                                percent_link_stall;
  int                                lbuf_delay_max;
  int                                latency_min;
  int                                latency_max;
  int                                cpu_hold;
  int                                timeout_base;
  int                                late_delay;
  int                                percent_evict_slow;
  int                                percent_evict_retry;
  int                                percent_evict_nderr;
  int                                percent_write_back_retry;
  int                                percent_write_back_drop;
  int                                percent_snoop_at_ack;
  int                                percent_stray_snoop;
  int                                fill_delay_max;
  bit                                drain_test;
  bit                                retry_reset_test;
  bit                                drain_on_error;
  bit                                drain_on_supply;
  bit                                drain_on_ready;
  bit                                late_grant;
  int                                drain_reset_delay;
  bit                                expect_escalation;
  bit                                expect_parking;

  // Device signals
  logic                              axi_trk_wr_valid;
  logic                              trk_axi_wr_ready;
  wr_piece_t                         axi_trk_wr_piece;
  logic                              axi_trk_rd_valid;
  logic                              trk_axi_rd_ready;
  rd_piece_t                         axi_trk_rd_piece;
  logic                              trk_alloc_valid;
  alloc_t                            trk_alloc;
  trk_vec_t                          trk_free_pulse;
  logic                              lbuf_trk_wpiece_ready;
  trk_ref_t                          trk_lbuf_wpiece;
  logic                              trk_snp_lookup_valid;
  line_addr_t                        trk_snp_lookup_line;
  logic                              snp_trk_lookup_hit;
  trk_idx_t                          snp_trk_lookup_tail;
  trk_vec_t                          trk_snp_chained;
  trk_vec_t                          snp_trk_snoop_lock;
  snoop_hit_t                        snp_trk_snoop;
  snoop_decision_t                   trk_snp_decision;
  trk_ref_t                          snp_trk_supply_done;
  trk_vec_t                          snp_trk_escalate;
  trk_vec_t                          trk_order_commit_ready;
  trk_vec_t                          trk_order_start_ready;
  order_grant_t    [            1:0] order_trk_grant;
  trk_event_t                        trk_order_done;
  trk_event_t                        trk_order_fail;
  trk_vec_t                          order_trk_unlisted_pulse;
  stream_vec_t                       order_trk_stream_busy;
  trk_vec_t                          trk_req_want;
  req_opcode_e     [NumTrackers-1:0] trk_req_opcode;
  trk_vec_t                          trk_req_priority;
  trk_vec_t                          trk_req_retry_wait;
  gen_t            [NumTrackers-1:0] trk_req_gen;
  trk_ref_t        [            1:0] req_trk_sent;
  trk_ref_t        [            1:0] trk_req_retry;
  rsp_msg_t        [            1:0] link_trk_rsp;
  logic                              link_rx_dat_valid;
  dat_line_t                         link_rx_dat_line;
  rsp_msg_t                          trk_link_comp_ack;
  logic                              link_trk_comp_ack_ready;
  logic                              trk_link_protocol_error;
  fill_cmd_t                         trk_lbuf_fill;
  trk_ref_t        [   NumBanks-1:0] lbuf_trk_fill_done;
  rd_data_cmd_t                      trk_rd_data;
  lbuf_dat_read_t                    trk_lbuf_wb;
  logic                              lbuf_trk_wb_ready;
  trk_ref_t                          trk_atom_start;
  trk_ref_t                          trk_atom_cancel;
  trk_ref_t                          atom_trk_written;
  trk_ref_t                          rd_trk_done;
  logic                              link_drain;
  logic                              link_reset;
  logic                              trk_link_idle;
  logic                              trk_link_lost_pending;
  logic            [           15:0] ras_trk_timeout_base;
  trk_count_t                        trk_ras_parked_count;
  err_event_t                        trk_ras_error;
  snp_msg_t                          link_snp_snoop;
  logic                              snp_link_snoop_credit;
  trk_idx_t        [            1:0] req_snp_addr_idx;
  line_addr_t      [            1:0] snp_req_line_addr;
  rsp_msg_t                          snp_link_resp;
  logic                              link_snp_resp_ready;
  lbuf_dat_read_t                    snp_lbuf_read;
  logic                              lbuf_link_snp_valid;
  logic                              link_lbuf_snp_ready;
  logic                              lbuf_link_wb_valid;
  dat_header_t                       lbuf_link_wb_header;
  logic                              link_lbuf_wb_ready;

  rim_trk u_trk (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .axi_trk_wr_valid        (axi_trk_wr_valid),
      .trk_axi_wr_ready        (trk_axi_wr_ready),
      .axi_trk_wr_piece        (axi_trk_wr_piece),
      .axi_trk_rd_valid        (axi_trk_rd_valid),
      .trk_axi_rd_ready        (trk_axi_rd_ready),
      .axi_trk_rd_piece        (axi_trk_rd_piece),
      .trk_alloc_valid         (trk_alloc_valid),
      .trk_alloc               (trk_alloc),
      .trk_free_pulse          (trk_free_pulse),
      .lbuf_trk_wpiece_ready   (lbuf_trk_wpiece_ready),
      .trk_lbuf_wpiece         (trk_lbuf_wpiece),
      .trk_snp_lookup_valid    (trk_snp_lookup_valid),
      .trk_snp_lookup_line     (trk_snp_lookup_line),
      .snp_trk_lookup_hit      (snp_trk_lookup_hit),
      .snp_trk_lookup_tail     (snp_trk_lookup_tail),
      .trk_snp_chained         (trk_snp_chained),
      .snp_trk_snoop_lock      (snp_trk_snoop_lock),
      .snp_trk_snoop           (snp_trk_snoop),
      .trk_snp_decision        (trk_snp_decision),
      .snp_trk_supply_done     (snp_trk_supply_done),
      .snp_trk_escalate        (snp_trk_escalate),
      .trk_order_commit_ready  (trk_order_commit_ready),
      .trk_order_start_ready   (trk_order_start_ready),
      .order_trk_grant         (order_trk_grant),
      .trk_order_done          (trk_order_done),
      .trk_order_fail          (trk_order_fail),
      .order_trk_unlisted_pulse(order_trk_unlisted_pulse),
      .order_trk_stream_busy   (order_trk_stream_busy),
      .trk_req_want            (trk_req_want),
      .trk_req_opcode          (trk_req_opcode),
      .trk_req_priority        (trk_req_priority),
      .trk_req_retry_wait      (trk_req_retry_wait),
      .trk_req_gen             (trk_req_gen),
      .req_trk_sent            (req_trk_sent),
      .trk_req_retry           (trk_req_retry),
      .link_trk_rsp            (link_trk_rsp),
      .link_rx_dat_valid       (link_rx_dat_valid),
      .link_rx_dat_line        (link_rx_dat_line),
      .trk_link_comp_ack       (trk_link_comp_ack),
      .link_trk_comp_ack_ready (link_trk_comp_ack_ready),
      .trk_link_protocol_error (trk_link_protocol_error),
      .trk_lbuf_fill           (trk_lbuf_fill),
      .trk_rd_data             (trk_rd_data),
      .lbuf_trk_fill_done      (lbuf_trk_fill_done),
      .trk_lbuf_wb             (trk_lbuf_wb),
      .lbuf_trk_wb_ready       (lbuf_trk_wb_ready),
      .lbuf_link_wb_valid      (lbuf_link_wb_valid),
      .lbuf_link_wb_header     (lbuf_link_wb_header),
      .link_lbuf_wb_ready      (link_lbuf_wb_ready),
      .trk_atom_start          (trk_atom_start),
      .trk_atom_cancel         (trk_atom_cancel),
      .atom_trk_written        (atom_trk_written),
      .rd_trk_done             (rd_trk_done),
      .link_drain              (link_drain),
      .link_reset              (link_reset),
      .trk_link_idle           (trk_link_idle),
      .trk_link_lost_pending   (trk_link_lost_pending),
      .ras_trk_timeout_base    (ras_trk_timeout_base),
      .trk_ras_parked_count    (trk_ras_parked_count),
      .trk_ras_error           (trk_ras_error)
  );

  rim_snp u_snp (
      .clk                  (clk),
      .rst_n                (rst_n),
      .link_snp_snoop       (link_snp_snoop),
      .snp_link_snoop_credit(snp_link_snoop_credit),
      .trk_snp_lookup_valid (trk_snp_lookup_valid),
      .trk_snp_lookup_line  (trk_snp_lookup_line),
      .snp_trk_lookup_hit   (snp_trk_lookup_hit),
      .snp_trk_lookup_tail  (snp_trk_lookup_tail),
      .trk_alloc_valid      (trk_alloc_valid),
      .trk_alloc            (trk_alloc),
      .trk_snp_chained      (trk_snp_chained),
      .trk_free_pulse       (trk_free_pulse),
      .snp_trk_snoop_lock   (snp_trk_snoop_lock),
      .snp_trk_snoop        (snp_trk_snoop),
      .trk_snp_decision     (trk_snp_decision),
      .snp_trk_supply_done  (snp_trk_supply_done),
      .snp_trk_escalate     (snp_trk_escalate),
      .req_snp_addr_idx     (req_snp_addr_idx),
      .snp_req_line_addr    (snp_req_line_addr),
      .snp_link_resp        (snp_link_resp),
      .link_snp_resp_ready  (link_snp_resp_ready),
      .snp_lbuf_read        (snp_lbuf_read),
      .lbuf_link_snp_valid  (lbuf_link_snp_valid),
      .link_lbuf_snp_ready  (link_lbuf_snp_ready),
      .link_reset           (link_reset)
  );

  assign req_snp_addr_idx = '0;

  // Piece records
  typedef struct {
    bit           is_read;
    piece_kind_e  kind;
    order_class_e order_class;
    int           stream;
    int           line;
    line_data_t   data;
    line_mask_t   mask;
    int           offset;
    int           idx;
    bit           failed;
    bit           performed;
    bit           freed;
    bit           read_returned;
    bit           read_error;
    bit           alu_written;
    line_data_t   read_value;
    bit           checked;
    bit           grant_refused;
    int           epoch;
  } piece_t;

  // Lines are numbered from zero and sit at this offset in the address space.
  localparam int unsigned LineBase = 'h1000;

  piece_t     pieces        [          $];
  int         trk_seq       [NumTrackers];
  line_data_t memory        [         ];
  line_data_t initial_memory[         ];
  int         history       [          ]  [$];
  int         epoch;

  function automatic line_addr_t line_addr_of(int line);
    return line_addr_t'(LineBase + line);
  endfunction

  function automatic int line_of_addr(line_addr_t line_addr);
    return int'(line_addr) - LineBase;
  endfunction

  // Errors and progress
  int errors = 0;
  int decisions_checked = 0;
  int supplies = 0;
  int releases = 0;
  int cancels = 0;
  int commit_snoop_same_cycle = 0;
  int drain_ready_seen = 0;
  int drain_ready_granted = 0;
  int retries_seen = 0;
  int late_seen = 0;
  int slow_evicts = 0;
  int evict_errors = 0;
  int evict_errors_logged = 0;
  int evict_error_owed[int];
  int wb_timeouts = 0;
  int wb_timeouts_of[NumTrackers];
  int escalations = 0;
  int write_ptl_sent = 0;
  int write_ptl_failed = 0;
  int comp_acks = 0;
  int grants_sent = 0;
  int wb_dropped = 0;
  int snoops_sent = 0;
  int snoop_latency_max = 0;
  int fails_seen = 0;
  int frees_seen = 0;
  int protocol_errors = 0;
  int parked_max = 0;
  int parked_compared = 0;
  int write_back_drops = 0;
  int snoop_credits_voided = 0;
  int lost_target_timeouts = 0;
  int snoop_wb_before_load = 0;
  int snoop_wb_at_load = 0;
  int snoop_wb_loaded = 0;
  int snoop_wb_after = 0;
  int chain_data_waits = 0;
  int refused_comps = 0;
  int refused_fills = 0;
  int refused_late = 0;
  int evict_retries = 0;
  int snoops_near_fill = 0;
  int commits_near_fill = 0;
  int fills_waited = 0;
  int write_back_retries = 0;
  int refused_idx = -1;
  longint refused_cycle = -1;
  string refused_name;
  int fails_on_snoop = 0;
  int home_writes_checked = 0;
  longint protocol_error_cycle = -1;

  // WritePtls whose data reached the home, by piece, until the bridge reports them
  int ptl_line_of[int];
  int ptl_epoch_of[int];

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("[%0d] ERROR %s", cycle, message);
    end
  endfunction

  function automatic int chance(int percent);
    return (int'($urandom_range(99)) < percent) ? 1 : 0;
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int word = 0; word < LineWidth / 32; word++) begin
      value[word*32+:32] = $urandom();
    end
    return value;
  endfunction

  // Merge a piece into a line value
  function automatic line_data_t merge(line_data_t base, line_data_t data, line_mask_t mask);
    line_data_t value;
    for (int byte_index = 0; byte_index < LineBytes; byte_index++) begin
      value[byte_index*8+:8] = mask[byte_index] ? data[byte_index*8+:8] : base[byte_index*8+:8];
    end
    return value;
  endfunction

  // Atomic operation of the model ALU
  // It adds one to the addressed byte, so a lost or repeated ALU run shows up
  // in the final line.
  function automatic line_data_t atomic_apply(line_data_t base, int offset);
    line_data_t value;
    value = base;
    value[offset*8+:8] = base[offset*8+:8] + 8'd1;
    return value;
  endfunction

  // ----------------------------------------------------------------------
  // Intake
  // ----------------------------------------------------------------------

  int     presented = 0;
  int     wr_presented = 0;
  int     rd_presented = 0;
  int     wr_taken = 0;
  int     rd_taken = 0;
  piece_t pending_wr;
  piece_t pending_rd;
  int     line_low;
  int     line_span;

  function automatic piece_t make_piece(bit is_read);
    piece_t piece;
    int     roll;
    piece.failed = 1'b0;
    piece.performed = 1'b0;
    piece.freed = 1'b0;
    piece.read_returned = 1'b0;
    piece.read_error = 1'b0;
    piece.alu_written = 1'b0;
    piece.read_value = '0;
    piece.checked = 1'b0;
    piece.grant_refused = 1'b0;
    piece.offset = 0;
    piece.is_read = is_read;
    piece.stream = $urandom_range(num_streams - 1);
    piece.line = line_low + $urandom_range(line_span - 1);
    piece.idx = -1;
    piece.epoch = epoch;
    if (is_read) begin
      piece.kind = KIND_READ;
      piece.order_class = ORDER_ORDERED;
    end else begin
      roll = $urandom_range(99);
      if (roll < percent_atomic) begin
        piece.kind   = KIND_ATOMIC;
        piece.offset = $urandom_range(LineBytes - 1);
        piece.mask   = '0;
      end else if (roll < percent_atomic + percent_partial) begin
        piece.kind = KIND_WRITE_PARTIAL;
        piece.mask = {$urandom(), $urandom()};
        if (piece.mask == '1) begin
          piece.mask[0] = 1'b0;
        end
      end else begin
        piece.kind = KIND_WRITE_FULL;
        piece.mask = '1;
      end
      piece.data = random_line();
      piece.order_class = chance(percent_relaxed) ? ORDER_RELAXED : ORDER_ORDERED;
    end
    return piece;
  endfunction

  bit intake_enable;

  always @(negedge clk) begin
    if (!rst_n) begin
      axi_trk_wr_valid <= 1'b0;
      axi_trk_rd_valid <= 1'b0;
    end else begin
      if (wr_taken == wr_presented) begin
        axi_trk_wr_valid <= 1'b0;
      end
      if (rd_taken == rd_presented) begin
        axi_trk_rd_valid <= 1'b0;
      end
      if ((wr_taken == wr_presented) && intake_enable && (presented < num_pieces) && chance(
              60
          ) && (percent_read < 100)) begin
        pending_wr = make_piece(1'b0);
        presented++;
        wr_presented++;
        axi_trk_wr_valid <= 1'b1;
        axi_trk_wr_piece <= '{
            line_addr: line_addr_of(pending_wr.line),
            kind: pending_wr.kind,
            order_class: pending_wr.order_class,
            stream: stream_t'(pending_wr.stream),
            id: axi_id_t'($urandom()),
            burst: '0,
            rd_burst: '0,
            returns_data: 1'b0
        };
      end
      if ((rd_taken == rd_presented) && intake_enable && (presented < num_pieces) && chance(
              percent_read
          )) begin
        pending_rd = make_piece(1'b1);
        presented++;
        rd_presented++;
        axi_trk_rd_valid <= 1'b1;
        axi_trk_rd_piece <= '{
            line_addr: line_addr_of(pending_rd.line),
            stream: stream_t'(pending_rd.stream),
            id: axi_id_t'($urandom()),
            burst: '0,
            piece: '0
        };
      end
      lbuf_trk_wpiece_ready <= !chance(percent_stall);
    end
  end

  // ----------------------------------------------------------------------
  // Order model
  // ----------------------------------------------------------------------

  int                 order_list         [ NumStreams] [$];
  bit                 order_committed    [NumTrackers];
  bit                 order_failed       [NumTrackers];
  bit                 order_started      [NumTrackers];
  bit                 fenced             [ NumStreams];
  longint             fence_clear_cycle  [ NumStreams];
  trk_vec_t           unlisted_next;
  trk_vec_t           commit_now;
  trk_vec_t           start_before_grant;

  // Grants picked in the last cycle, for the late grant mode
  // With +LATE_GRANT every grant reaches rim_trk one cycle after the ready
  // bits it was picked from, as a grant register in rim_order delivers it.
  // A picked entry counts as answered at once, so it is never picked twice.
  order_grant_t [1:0] grant_held;
  trk_vec_t           held_any;
  trk_vec_t           held_done;

  function automatic bit is_listed_write(int idx);
    return !pieces[trk_seq[idx]].is_read;
  endfunction

  // Choose up to two grants from the lists
  // Relaxed entries are granted wherever they are, entries at a stream head
  // in arrival order, and a fenced stream fails its non-relaxed head.
  always @(negedge clk) begin
    order_grant_t [1:0] grant;
    int                 count;
    int                 start_stream;
    grant = '0;
    count = 0;
    held_any = '0;
    held_done = '0;
    if (late_grant) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (grant_held[slot].valid) begin
          held_any[grant_held[slot].idx]  = 1'b1;
          held_done[grant_held[slot].idx] = (grant_held[slot].kind != GRANT_START);
        end
      end
    end
    if (rst_n && !link_reset) begin
      start_stream = $urandom_range(NumStreams - 1);
      for (int step = 0; step < NumStreams; step++) begin
        int stream;
        int position;
        bit head_open;
        stream = (start_stream + step) % NumStreams;
        head_open = 1'b1;
        position = 0;
        while ((count < 2) && (position < order_list[stream].size()) && (position < 4)) begin
          int          idx;
          piece_t      piece;
          bit          relaxed;
          bit          granted;
          bit          answered;
          bit          snooped;
          grant_kind_e kind;
          idx = order_list[stream][position];
          piece = pieces[trk_seq[idx]];
          relaxed = (piece.order_class == ORDER_RELAXED);
          granted = 1'b0;
          answered = order_committed[idx] || order_failed[idx] || held_done[idx];

          // Aim at the snoop that reaches the tracker with the grant
          snooped = late_grant ? snp_trk_snoop_lock[idx] :
              (snp_trk_snoop.valid && (snp_trk_snoop.idx == trk_idx_t'(idx)));
          if (head_open && !answered) begin
            if (held_any[idx]) begin
              // A start picked in the last cycle is still on its way
            end else if (fenced[stream] && !relaxed && !order_started[idx]) begin
              kind = GRANT_FAIL;
              granted = !chance(percent_fail_hold) || (snooped && chance(percent_fail_on_snoop));
            end else if (piece.is_read) begin
              kind = GRANT_READ_RELEASE;
              granted = 1'b1;
            end else if (trk_order_commit_ready[idx]) begin
              kind = GRANT_COMMIT;
              granted = !chance(percent_commit_hold) ||
                  (snooped && chance(percent_commit_on_snoop));
            end else if (trk_order_start_ready[idx]) begin
              kind = GRANT_START;
              granted = 1'b1;
            end
          end else if (!head_open && relaxed && !answered && !held_any[idx]) begin
            if (trk_order_commit_ready[idx]) begin
              kind = GRANT_COMMIT;
              granted = !chance(percent_commit_hold);
            end else if (trk_order_start_ready[idx]) begin
              kind = GRANT_START;
              granted = 1'b1;
            end
          end
          if (granted) begin
            grant[count].valid = 1'b1;
            grant[count].idx   = trk_idx_t'(idx);
            grant[count].kind  = kind;
            count++;
          end
          // A head that stays blocks the ordered entries behind it
          if (head_open && !answered && !(granted && (kind != GRANT_START))) begin
            head_open = 1'b0;
          end
          position++;
        end
      end
    end

    // Deliver now or one cycle later
    // A link reset clears the grant register, so nothing picked before it
    // arrives after it.
    if (late_grant) begin
      order_grant_t [1:0] delivered;
      delivered  = (rst_n && !link_reset) ? grant_held : '0;
      grant_held = grant;
      grant      = delivered;
    end
    commit_now = '0;
    for (int slot = 0; slot < 2; slot++) begin
      if (grant[slot].valid && (grant[slot].kind == GRANT_COMMIT)) begin
        commit_now[grant[slot].idx] = 1'b1;
      end
    end
    order_trk_grant <= grant;
    order_trk_unlisted_pulse <= unlisted_next;
    for (int stream = 0; stream < NumStreams; stream++) begin
      bit busy;
      busy = fenced[stream];
      foreach (order_list[stream][position]) begin
        if (is_listed_write(order_list[stream][position])) begin
          busy = 1'b1;
        end
      end
      order_trk_stream_busy[stream] <= busy;
    end
  end

  // Count order failures that meet a snoop of their tracker
  always @(posedge clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (rst_n && order_trk_grant[slot].valid && (order_trk_grant[slot].kind == GRANT_FAIL) &&
          snp_trk_snoop.valid && (snp_trk_snoop.idx == order_trk_grant[slot].idx)) begin
        fails_on_snoop++;
      end
    end
  end

  // Fence a stream, and clear it later as software would
  function automatic void fence(int stream);
    fenced[stream] = 1'b1;
    fence_clear_cycle[stream] = cycle + 300;
  endfunction

  // Apply grants and pop finished heads
  function automatic void order_update();
    unlisted_next = '0;
    for (int stream = 0; stream < NumStreams; stream++) begin
      if (fenced[stream] && (fence_clear_cycle[stream] <= cycle)) begin
        fenced[stream] = 1'b0;
      end
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (order_trk_grant[slot].valid) begin
        int idx;
        int seq;
        idx = order_trk_grant[slot].idx;
        seq = trk_seq[idx];
        unique case (order_trk_grant[slot].kind)
          GRANT_COMMIT: begin
            order_committed[idx]  = 1'b1;
            pieces[seq].performed = 1'b1;
            shadow_committed[idx] = 1'b1;
            if (fills_queued_of[idx] > 0) begin
              fail($sformatf("tracker %0d committed while its fill is queued", idx));
            end
            if ((fill_cycle[idx] != 0) && (cycle <= fill_cycle[idx] + 2)) begin
              commits_near_fill++;
            end
          end
          GRANT_START: begin
            order_started[idx] = 1'b1;
            if (!shadow_held[idx]) begin
              start_before_grant[idx] = 1'b1;
            end
          end
          GRANT_READ_RELEASE: order_committed[idx] = 1'b1;
          default: begin
            order_failed[idx]  = 1'b1;
            pieces[seq].failed = 1'b1;
          end
        endcase
      end
    end
    for (int stream = 0; stream < NumStreams; stream++) begin
      while ((order_list[stream].size() != 0) &&
             (order_committed[order_list[stream][0]] || order_failed[order_list[stream][0]])) begin
        unlisted_next[order_list[stream][0]] = 1'b1;
        void'(order_list[stream].pop_front());
      end
    end
  endfunction

  // ----------------------------------------------------------------------
  // Request issue model with retry lists and credit grants
  // ----------------------------------------------------------------------

  int     retry_list [   NumHomes] [$];
  int     kept_grants[   NumHomes];
  bit     credited   [NumTrackers];
  longint grant_due  [   NumHomes] [$];

  always @(negedge clk) begin
    trk_ref_t [1:0] sent;
    int             count;
    sent  = '0;
    count = 0;
    if (rst_n && !link_reset && !link_closed && !chance(percent_stall)) begin
      // Credited resends first, then re-acquisitions, then new requests
      for (int pass = 0; pass < 3; pass++) begin
        int start;
        start = $urandom_range(NumTrackers - 1);
        for (int step = 0; step < NumTrackers; step++) begin
          int idx;
          bit pick;
          idx = (start + step) % NumTrackers;
          unique case (pass)
            0: pick = credited[idx] && trk_req_retry_wait[idx];
            1: pick = trk_req_want[idx] && trk_req_priority[idx];
            default: pick = trk_req_want[idx] && !trk_req_priority[idx];
          endcase
          if (pick && (count < 2) && !(count == 1 && sent[0].idx == trk_idx_t'(idx)) &&
              !(link_drain && (trk_req_opcode[idx] != REQ_EVICT) &&
                (trk_req_opcode[idx] != REQ_WRITE_BACK_FULL))) begin
            sent[count].valid = 1'b1;
            sent[count].idx   = trk_idx_t'(idx);
            count++;
          end
        end
      end
    end
    req_trk_sent <= sent;
  end

  // ----------------------------------------------------------------------
  // Home model with one CPU
  // ----------------------------------------------------------------------

  typedef struct {
    int          idx;
    int          seq;
    gen_t        gen;
    req_opcode_e opcode;
    int          line;
    bit          credited;
    longint      due;
  } home_request_t;

  typedef struct {
    rsp_msg_t msg;
    longint   due;
    bit       decoy;
  } rsp_out_t;

  typedef struct {
    dat_line_t line;
    longint    due;
    bit        decoy;
  } dat_out_t;

  // Copies of responses with another home's field
  // A decoy goes out three cycles ahead of its response and must be dropped
  // as a protocol violation. Its report is read two clock edges after the
  // edge that chose it, and decoys met in one cycle make one report.
  int                  decoys_sent = 0;
  int                  decoy_cycles = 0;
  int                  wrong_home_reported = 0;
  bit            [1:0] decoy_chosen = '0;

  home_request_t       home_requests           [ $];
  rsp_out_t            rsp_out                 [ $];
  dat_out_t            dat_out                 [ $];
  snp_msg_t            snoop_out               [ $];

  // Line state at the home
  bit                  owner_bridge            [];
  int                  owner_tag               [];
  bit                  wait_ack                [];
  int                  wait_data_tag           [];
  int                  wb_after_snoop          [];
  bit                  wait_ptl                [];
  bit                  snoop_open              [];
  longint              snoop_sent_cycle        [];
  longint              cpu_until               [];
  int                  open_acks               [int];
  bit                  refused_tags            [int];
  int                  grant_line              [int];
  int                  snoop_line              [int];
  int                  snoop_credits;
  int                  snoop_serial;

  function automatic int tag_value(gen_t gen, int idx);
    return int'(gen) * NumTrackers + idx;
  endfunction

  function automatic void send_rsp(rsp_opcode_e opcode, resp_err_e err, int line, int tag,
                                   int delay);
    rsp_out_t out;
    out.msg.valid = 1'b1;
    out.msg.opcode = opcode;
    out.msg.err = err;
    out.msg.home = home_of(line_addr_of(line));
    out.msg.txn_id = txn_id_t'(tag);
    out.due = cycle + delay;
    out.decoy = 1'b0;
    if ((percent_wrong_home != 0) && chance(percent_wrong_home)) begin
      rsp_out_t decoy;
      decoy = out;
      decoy.msg.home = out.msg.home + 1'b1;
      decoy.decoy = 1'b1;
      rsp_out.push_back(decoy);
      out.due = out.due + 3;
      decoys_sent++;
    end
    rsp_out.push_back(out);
  endfunction

  function automatic void send_dat(resp_err_e err, int line, int tag, int delay);
    dat_out_t out;
    out.line = '0;
    out.line.header.opcode = DAT_COMP_DATA;
    out.line.header.err = err;
    out.line.header.home = home_of(line_addr_of(line));
    out.line.header.txn_id = txn_id_t'(tag);
    out.line.data = memory[line];
    out.due = cycle + delay;
    out.decoy = 1'b0;
    if ((percent_wrong_home != 0) && chance(percent_wrong_home)) begin
      dat_out_t decoy;
      decoy = out;
      decoy.line.header.home = out.line.header.home + 1'b1;
      decoy.line.data = random_line();
      decoy.decoy = 1'b1;
      dat_out.push_back(decoy);
      out.due = out.due + 3;
      decoys_sent++;
    end
    dat_out.push_back(out);
  endfunction

  function automatic void send_snoop(int line);
    snp_msg_t snoop;
    snoop.valid = 1'b1;
    snoop.opcode = SNP_UNIQUE;
    snoop.home = home_of(line_addr_of(line));
    snoop.txn_id = txn_id_t'(snoop_serial % 1024);
    snoop.line_addr = line_addr_of(line);
    snoop_line[snoop_serial%1024] = line;
    snoop_serial++;
    snoop_open[line] = 1'b1;
    snoop_sent_cycle[line] = cycle;
    snoop_out.push_back(snoop);
  endfunction

  // Serve the requests whose latency has passed, in order per line
  function automatic void home_serve();
    bit blocked[int];
    if (home_hold) begin
      return;
    end
    for (int position = 0; position < home_requests.size(); position++) begin
      home_request_t request;
      int            line;
      int            tag;
      int            extra;
      resp_err_e     err;
      bit            refused;
      bit            served;
      bit            refusable;
      request = home_requests[position];
      line = request.line;
      tag = tag_value(request.gen, request.idx);
      served = 1'b0;
      if (blocked.exists(line) || (request.due > cycle)) begin
        blocked[line] = 1'b1;
        continue;
      end
      // Refuse a new request, owing a credit grant
      // A WriteBackFull or an Evict is never refused.
      refusable = (request.opcode != REQ_WRITE_BACK_FULL) && (request.opcode != REQ_EVICT);
      if (!request.credited && refusable && chance(percent_retry)) begin
        send_rsp(RSP_RETRY_ACK, RESP_OK, line, tag, 1);
        grant_due[home_of(line_addr_of(line))].push_back(cycle + 20 + $urandom_range(60));
        served = 1'b1;
      end else begin
        unique case (request.opcode)
          REQ_MAKE_UNIQUE, REQ_READ_UNIQUE, REQ_WRITE_PTL: begin
            if (wait_ack[line] || (wait_data_tag[line] >= 0) || snoop_open[line] ||
                (cpu_until[line] > cycle)) begin
              blocked[line] = 1'b1;
            end else if (owner_bridge[line]) begin
              // Recall a line the bridge still holds for a past grant
              if (snoop_credits > 0) begin
                send_snoop(line);
                snoop_credits--;
              end
              blocked[line] = 1'b1;
            end else if (request.opcode == REQ_WRITE_PTL) begin
              send_rsp(RSP_COMP_DBID, RESP_OK, line, tag, 1);
              wait_data_tag[line] = tag;
              wait_ptl[line] = 1'b1;
              served = 1'b1;
            end else begin
              err = chance(percent_nderr) ?
                  RESP_NDERR : (chance(percent_derr) ? RESP_DERR : RESP_OK);
              extra = chance(percent_late) ? late_delay : 0;
              // Grant nothing with NDERR, or with DERR on a Comp
              refused = (err == RESP_NDERR) ||
                  ((err == RESP_DERR) && (request.opcode == REQ_MAKE_UNIQUE));
              if (refused) begin
                refused_tags[tag] = 1'b1;
                pieces[request.seq].grant_refused = 1'b1;
                if (request.opcode == REQ_MAKE_UNIQUE) begin
                  refused_comps++;
                end else begin
                  refused_fills++;
                end
                if (extra != 0) begin
                  refused_late++;
                end
              end else begin
                owner_bridge[line] = 1'b1;
                owner_tag[line] = tag;
                wait_ack[line] = 1'b1;
                open_acks[tag] = open_acks.exists(tag) ? open_acks[tag] + 1 : 1;
                grant_line[tag] = line;
                grants_sent++;
              end
              if (request.opcode == REQ_MAKE_UNIQUE) begin
                send_rsp(RSP_COMP, err, line, tag, 1 + extra);
              end else begin
                send_dat(err, line, tag, 1 + extra);
              end
              served = 1'b1;
            end
          end
          REQ_READ_ONCE: begin
            if (wait_ack[line] || (wait_data_tag[line] >= 0) || (cpu_until[line] > cycle)) begin
              blocked[line] = 1'b1;
            end else begin
              err = chance(percent_nderr) ?
                  RESP_NDERR : (chance(percent_derr) ? RESP_DERR : RESP_OK);
              extra = chance(percent_late) ? late_delay : 0;
              send_dat(err, line, tag, 1 + extra);
              served = 1'b1;
            end
          end
          REQ_WRITE_BACK_FULL: begin
            served = 1'b1;
            if (!link_drain && (write_back_retries == 0) && chance(percent_write_back_retry)) begin
              // Refuse one WriteBackFull, which the protocol forbids
              send_rsp(RSP_RETRY_ACK, RESP_OK, line, tag, 1);
              write_back_retries++;
              refused_idx = request.idx;
              refused_cycle = cycle;
              refused_name = "WriteBackFull";
              lost_target = request.idx;
              lost_target_stream = pieces[request.seq].stream;
              lost_target_line = line;
            end else if (!link_drain && (write_back_drops == 0) && chance(
                    percent_write_back_drop
                )) begin
              // Lose one CompDBIDResp, as a parity error on its flit would
              write_back_drops++;
              lost_target = request.idx;
              lost_target_stream = pieces[request.seq].stream;
              lost_target_line = line;
              $display("[%0d] CompDBIDResp of tracker %0d for line %0d dropped", cycle,
                       request.idx, line);
            end else begin
              send_rsp(RSP_COMP_DBID, RESP_OK, line, tag, 1 + $urandom_range(dbid_delay_max));
              wait_data_tag[line] = tag;
              wait_ptl[line] = 1'b0;

              // Snoop the line while its write-back is under way
              if ((snoop_credits > 0) && owner_bridge[line] && !snoop_open[line] && chance(
                      percent_snoop_at_wb
                  )) begin
                send_snoop(line);
                snoop_credits--;
              end
            end
          end
          default: begin
            if (!link_drain && (evict_retries == 0) && chance(percent_evict_retry)) begin
              // Refuse one Evict, which the protocol forbids
              send_rsp(RSP_RETRY_ACK, RESP_OK, line, tag, 1);
              evict_retries++;
              refused_idx   = request.idx;
              refused_cycle = cycle;
              refused_name  = "Evict";
            end else begin
              if (owner_bridge[line] && (owner_tag[line] % NumTrackers == request.idx)) begin
                owner_bridge[line] = 1'b0;
              end

              // Answer some Evicts after their completion timeout
              if (chance(percent_evict_slow)) begin
                send_rsp(RSP_COMP, RESP_OK, line, tag, late_delay);
                slow_evicts++;
              end else if ((percent_evict_nderr != 0) && chance(percent_evict_nderr)) begin
                // Answer an Evict with NDERR, which must be logged and do nothing else
                send_rsp(RSP_COMP, RESP_NDERR, line, tag, 1);
                evict_errors++;
                if (!evict_error_owed.exists(request.idx)) begin
                  evict_error_owed[request.idx] = 0;
                end
                evict_error_owed[request.idx]++;
              end else begin
                send_rsp(RSP_COMP, RESP_OK, line, tag, 1);
              end
            end
            served = 1'b1;
          end
        endcase
      end
      if (served) begin
        home_requests.delete(position);
        position--;
      end
    end
  endfunction

  // The CPU takes held lines now and then
  function automatic void cpu_snoop();
    int line;
    if ((snoop_credits > 0) && chance(percent_snoop)) begin
      line = line_low + $urandom_range(line_span - 1);
      if (owner_bridge[line] && !wait_ack[line] && !snoop_open[line]) begin
        send_snoop(line);
        snoop_credits--;
      end
    end
  endfunction

  // ----------------------------------------------------------------------
  // Snoops from a home that breaks the protocol
  // ----------------------------------------------------------------------

  // A home that keeps the protocol never snoops a tracker in these states.
  localparam int unsigned NumStrayStates = 4;
  localparam trk_state_e StrayStates[NumStrayStates] = '{
      TRK_FILL,
      TRK_READ_DATA,
      TRK_WRITE_PTL,
      TRK_RETRY_WAIT
  };

  int            stray_sent            [NumStrayStates];
  int            stray_met             [NumStrayStates];
  int            stray_answered        [NumStrayStates];
  int            stray_latency_max     [NumStrayStates];
  int            stray_target          [int];
  int            stray_position        [int];
  int            stray_seq             [int];
  longint        stray_cycle           [int];
  bit            stray_ack_early       [int];
  int            stray_pieces          [             $];
  bit            stray_expect_valid;
  int            stray_expect_idx;
  int            stray_expect_position;
  snoop_result_e stray_expect_result;

  function automatic int stray_position_of(trk_state_e state);
    for (int position = 0; position < NumStrayStates; position++) begin
      if (StrayStates[position] == state) begin
        return position;
      end
    end
    return -1;
  endfunction

  // Send a snoop to a tracker in the least met of the four states
  function automatic void stray_snoop();
    int want;
    int first;
    if ((percent_stray_snoop == 0) || (snoop_credits == 0) || link_drain || !chance(
            percent_stray_snoop
        )) begin
      return;
    end

    // Pick the state met least often so far
    want = 0;
    for (int position = 1; position < NumStrayStates; position++) begin
      if (stray_met[position] < stray_met[want]) begin
        want = position;
      end
    end

    first = $urandom_range(NumTrackers - 1);
    for (int step = 0; step < NumTrackers; step++) begin
      int idx;
      int line;
      bit owner;
      idx = (first + step) % NumTrackers;
      if ((trk_seq[idx] < 0) || (u_trk.entry[idx].state != StrayStates[want])) begin
        continue;
      end
      line  = pieces[trk_seq[idx]].line;
      owner = owner_bridge[line] && (owner_tag[line] == tag_value(trk_req_gen[idx], idx));
      if (snoop_open[line] || stray_target.exists(line)) begin
        continue;
      end

      // Snoop a fill before its CompAck, and the other states without a line
      if ((StrayStates[want] == TRK_FILL) ? !owner : owner_bridge[line]) begin
        continue;
      end
      stray_target[line] = idx;
      stray_position[line] = -1;
      stray_cycle[line] = cycle;
      stray_sent[want]++;
      send_snoop(line);
      snoop_credits--;
      return;
    end
  endfunction

  // Check the decision of a stray snoop and note the next one
  function automatic void stray_observe();
    if (stray_expect_valid) begin
      if (!trk_snp_decision.valid || (trk_snp_decision.idx != trk_idx_t'(stray_expect_idx))) begin
        fail($sformatf(
             "tracker %0d: no decision for the snoop in %s",
             stray_expect_idx,
             StrayStates[stray_expect_position].name()
             ));
      end else if (trk_snp_decision.result != stray_expect_result) begin
        fail($sformatf(
             "tracker %0d: snoop in %s decided %s, expected %s",
             stray_expect_idx,
             StrayStates[stray_expect_position].name(),
             trk_snp_decision.result.name(),
             stray_expect_result.name()
             ));
      end
      stray_expect_valid = 1'b0;
    end

    if (snp_trk_snoop.valid) begin
      int idx;
      int line;
      int position;
      idx = snp_trk_snoop.idx;
      line = pieces[trk_seq[idx]].line;
      position = stray_position_of(u_trk.entry[idx].state);
      if (stray_target.exists(line) && (position >= 0)) begin
        stray_met[position]++;
        stray_position[line] = position;
        stray_seq[line] = trk_seq[idx];
        stray_expect_valid = 1'b1;
        stray_expect_idx = idx;
        stray_expect_position = position;

        // Release a line met in its fill, and hold none in the other states
        if (StrayStates[position] == TRK_FILL) begin
          stray_expect_result = SNOOP_RELEASE;
          stray_ack_early[tag_value(trk_req_gen[idx], idx)] = 1'b1;
        end else begin
          stray_expect_result = SNOOP_NOT_HELD;
        end
      end
    end
  endfunction

  // Check the answer of a stray snoop at the home
  function automatic void stray_answer(int line, bit with_data);
    int position;
    int latency;
    if (!stray_target.exists(line)) begin
      return;
    end
    position = stray_position[line];
    latency  = int'(cycle - stray_cycle[line]);
    if (position >= 0) begin
      stray_answered[position]++;
      if (latency > stray_latency_max[position]) begin
        stray_latency_max[position] = latency;
      end
      if (with_data) begin
        fail($sformatf(
             "line %0d: snoop in %s answered with data", line, StrayStates[position].name()));
      end
      if (latency > SnoopAnswerBound) begin
        fail($sformatf(
             "line %0d: snoop in %s answered after %0d cycles",
             line,
             StrayStates[position].name(),
             latency
             ));
      end
      stray_pieces.push_back(stray_seq[line]);
    end
    stray_target.delete(line);
    stray_position.delete(line);
    stray_seq.delete(line);
    stray_cycle.delete(line);
  endfunction

  // Every state met and answered, and every snooped piece finished
  function automatic void stray_final_checks();
    for (int position = 0; position < NumStrayStates; position++) begin
      $display("[%0d] snoops in %s: sent %0d, met %0d, answered %0d, longest %0d cycles", cycle,
               StrayStates[position].name(), stray_sent[position], stray_met[position],
               stray_answered[position], stray_latency_max[position]);
      if (stray_answered[position] == 0) begin
        fail($sformatf("no snoop met and answered in %s", StrayStates[position].name()));
      end
    end
    foreach (stray_pieces[position]) begin
      piece_t piece;
      piece = pieces[stray_pieces[position]];
      if (!piece.freed || (!piece.performed && !piece.failed)) begin
        fail($sformatf(
             "snooped piece %0d on tracker %0d did not finish", stray_pieces[position], piece.idx));
      end
      if (piece.is_read && !piece.read_returned) begin
        fail($sformatf("snooped read %0d never answered", stray_pieces[position]));
      end
    end
  endfunction

  // Give credit grants when they fall due
  function automatic void credit_grants();
    for (int home = 0; home < NumHomes; home++) begin
      while ((grant_due[home].size() != 0) && (grant_due[home][0] <= cycle)) begin
        void'(grant_due[home].pop_front());
        if (retry_list[home].size() != 0) begin
          credited[retry_list[home].pop_front()] = 1'b1;
        end else begin
          kept_grants[home]++;
        end
      end
    end
  endfunction

  // Write-back data waiting in the line buffer for the link
  // Each accepted command leaves after a row read of a few cycles, when the
  // link is ready, and its last flit reaches the home BeatsPerLine cycles
  // after the link takes it.
  typedef struct {
    dat_header_t header;
    int          idx;
    int          seq;
    int          line;
    bit          current;
    bit          stale;
    line_data_t  data;
    line_mask_t  mask;
    longint      due;
  } wb_data_t;

  wb_data_t wb_queue   [$];
  int       data_queued[int];
  longint   data_gone  [int];

  always @(negedge clk) begin
    lbuf_link_wb_valid <= rst_n && !link_reset && (wb_queue.size() != 0) &&
        (wb_queue[0].due <= cycle);
    lbuf_link_wb_header <= (wb_queue.size() != 0) ? wb_queue[0].header : '0;
    link_lbuf_wb_ready <= !chance(percent_link_stall);
  end

  // Snoop lines waiting in the line buffer for the link
  // The link's DAT acceptance can be held, so that a supplied line is still
  // waiting when the link is reset.
  int snoop_lines_held = 0;
  int supply_queue           [$];
  bit snoop_data_hold = 1'b0;

  always @(negedge clk) begin
    lbuf_link_snp_valid <= rst_n && !link_reset && (snoop_lines_held > 0);
    link_lbuf_snp_ready <= !snoop_data_hold && !chance(percent_stall);
  end

  // RetryAcks around a link reset
  // The case sends two RetryAcks in each of three cycles, the one before the
  // link reset, the reset cycle and the one after, to trackers whose requests
  // the home holds. They reach the slots whatever the link state, because
  // the link-reset cycle is the one under test.
  localparam int unsigned RetryResetSteps = 3;
  localparam int unsigned RetryResetAt = 1;

  bit                  home_hold = 1'b0;
  home_request_t       retry_reset_held             [              $];
  longint              retry_reset_base = -1;
  int                  retry_reset_target           [RetryResetSteps] [2];
  rsp_msg_t      [1:0] retry_reset_rsp              [RetryResetSteps];
  bit                  retry_reset_open             [    NumTrackers];
  bit                  retry_reset_error_now = 1'b0;
  int                  retry_reset_reported = 0;
  int                  retry_reset_errors = 0;
  int                  retry_reset_freed = 0;

  // Messages chosen at the clock edge for the next cycle
  rsp_msg_t      [1:0] next_rsp;
  bit                  next_dat_valid;
  dat_line_t           next_dat;
  snp_msg_t            next_snoop;

  function automatic void present_messages();
    bit decoy_now;
    next_rsp = '0;
    next_dat_valid = 1'b0;
    next_snoop = '0;
    decoy_now = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      for (int position = 0; position < rsp_out.size(); position++) begin
        if (rsp_out[position].due <= cycle) begin
          next_rsp[slot] = rsp_out[position].msg;
          decoy_now |= rsp_out[position].decoy;
          rsp_out.delete(position);
          break;
        end
      end
    end
    for (int position = 0; position < dat_out.size(); position++) begin
      if (dat_out[position].due <= cycle) begin
        next_dat_valid = 1'b1;
        next_dat = dat_out[position].line;
        decoy_now |= dat_out[position].decoy;
        dat_out.delete(position);
        break;
      end
    end
    decoy_chosen = {decoy_chosen[0], decoy_now};
    if (decoy_now) begin
      decoy_cycles++;
    end
    if (snoop_out.size() != 0) begin
      next_snoop = snoop_out.pop_front();
      snoops_sent++;
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n && !link_reset) begin
      link_trk_rsp <= next_rsp;
      link_rx_dat_valid <= next_dat_valid;
      link_rx_dat_line <= next_dat;
      link_snp_snoop <= next_snoop;
    end else begin
      link_trk_rsp <= '0;
      link_rx_dat_valid <= 1'b0;
      link_snp_snoop <= '0;
    end

    // Put the RetryAcks of the link-reset case on the slots
    if ((retry_reset_base >= 0) && (cycle >= retry_reset_base) &&
        (cycle < retry_reset_base + RetryResetSteps)) begin
      link_trk_rsp <= retry_reset_rsp[cycle-retry_reset_base];
    end
    link_trk_comp_ack_ready <= !chance(percent_stall);
    lbuf_trk_wb_ready <= !chance(percent_stall);
    link_snp_resp_ready <= !chance(percent_stall / 2);
  end

  // ----------------------------------------------------------------------
  // Line buffer, ALU and read return models
  // ----------------------------------------------------------------------

  line_data_t row_data       [NumTrackers];
  line_mask_t row_mask       [NumTrackers];
  longint     fill_cycle     [NumTrackers];
  dat_line_t  dat_last;
  bit         dat_last_valid;

  typedef struct {
    int     idx;
    longint due;
  } timed_ref_t;

  timed_ref_t atom_pending    [          $];
  timed_ref_t rd_pending      [          $];
  bit         atom_written_now[NumTrackers];

  always @(negedge clk) begin
    trk_ref_t written;
    trk_ref_t done;
    written = '0;
    done = '0;
    if (rst_n) begin
      foreach (atom_pending[position]) begin
        if (atom_pending[position].due <= cycle) begin
          written.valid = 1'b1;
          written.idx   = trk_idx_t'(atom_pending[position].idx);
          break;
        end
      end
      if ((rd_pending.size() != 0) && (rd_pending[0].due <= cycle)) begin
        done.valid = 1'b1;
        done.idx   = trk_idx_t'(rd_pending[0].idx);
      end
    end
    atom_trk_written <= written;
    rd_trk_done <= done;
  end

  // Fill queues of the line buffer banks
  // A fill writes its row at least two cycles after its command, and later
  // when other accesses hold its bank, in command order per bank. The row
  // model changes only at that write, which rim_lbuf reports to the tracker.
  typedef struct {
    int         idx;
    fill_mode_e mode;
    line_data_t data;
    longint     due;
  } queued_fill_t;

  localparam int unsigned FillWriteCycles = 2;

  queued_fill_t fill_queue     [   NumBanks] [$];
  queued_fill_t fill_written   [   NumBanks];
  int           fills_queued_of[NumTrackers];

  function automatic void queue_fill(int idx, fill_mode_e mode, line_data_t data);
    queued_fill_t entry;
    int           bank;
    bank = idx % NumBanks;
    entry.idx = idx;
    entry.mode = mode;
    entry.data = data;
    entry.due = cycle + FillWriteCycles + $urandom_range(fill_delay_max);
    if ((fill_queue[bank].size() != 0) && (fill_queue[bank][$].due >= entry.due)) begin
      entry.due = fill_queue[bank][$].due + 1;
    end
    if (entry.due > cycle + FillWriteCycles) begin
      fills_waited++;
    end
    fill_queue[bank].push_back(entry);
    fills_queued_of[idx]++;
  endfunction

  always @(negedge clk) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      trk_ref_t written;
      written = '0;
      if (rst_n && (fill_queue[bank].size() != 0) && (fill_queue[bank][0].due <= cycle)) begin
        fill_written[bank] = fill_queue[bank].pop_front();
        written.valid = 1'b1;
        written.idx = trk_idx_t'(fill_written[bank].idx);
      end
      lbuf_trk_fill_done[bank] <= written;
    end
  end

  // Write the row of a reported fill
  function automatic void fill_rows();
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (lbuf_trk_fill_done[bank].valid) begin
        queued_fill_t entry;
        entry = fill_written[bank];
        if (entry.mode == FILL_MERGE) begin
          row_data[entry.idx] = merge(entry.data, row_data[entry.idx], row_mask[entry.idx]);
        end else begin
          row_data[entry.idx] = entry.data;
        end
        fill_cycle[entry.idx] = cycle;
        fills_queued_of[entry.idx]--;
      end
    end
  endfunction

  // ----------------------------------------------------------------------
  // Shadow of the snoop decision table
  // ----------------------------------------------------------------------

  bit            shadow_held     [NumTrackers];
  bit            shadow_evicting [NumTrackers];
  bit            shadow_committed[NumTrackers];
  bit            shadow_wb_sent  [NumTrackers];
  bit            shadow_wb_gone  [NumTrackers];
  bit            shadow_supplied [NumTrackers];
  bit            shadow_doubt    [NumTrackers];
  bit            escalated_seen  [NumTrackers];
  bit            evict_sent      [NumTrackers];
  bit            expect_valid;
  int            expect_idx;
  snoop_result_e expect_result;
  bit            expect_either;
  bit            expect_cancel;

  function automatic void shadow_clear(int idx);
    shadow_held[idx] = 1'b0;
    shadow_evicting[idx] = 1'b0;
    shadow_committed[idx] = 1'b0;
    shadow_wb_sent[idx] = 1'b0;
    shadow_wb_gone[idx] = 1'b0;
    shadow_supplied[idx] = 1'b0;
    shadow_doubt[idx] = 1'b0;
    escalated_seen[idx] = 1'b0;
    evict_sent[idx] = 1'b0;
    start_before_grant[idx] = 1'b0;
  endfunction

  // ----------------------------------------------------------------------
  // Observation at each clock edge
  // ----------------------------------------------------------------------

  longint grant_delivered   [int];
  bit     grant_is_fill     [int];
  longint atom_written_cycle[NumTrackers];
  bit     decision_check;

  // Expected snoop decision, from the table of the specification
  function automatic void expect_snoop(int idx);
    bit committed_now;
    bit sent_now;
    bit written_now;
    bit failing_now;
    committed_now = shadow_committed[idx] || commit_now[idx];
    written_now = atom_trk_written.valid && (atom_trk_written.idx == trk_idx_t'(idx));
    committed_now = committed_now || written_now;
    sent_now = shadow_wb_sent[idx];
    for (int slot = 0; slot < 2; slot++) begin
      if (req_trk_sent[slot].valid && (req_trk_sent[slot].idx == trk_idx_t'(idx)) &&
          (trk_req_opcode[idx] == REQ_WRITE_BACK_FULL)) begin
        sent_now = 1'b1;
      end
    end

    // Let a failed piece release its line by snoop or by its Evict
    failing_now = pieces[trk_seq[idx]].failed;
    for (int slot = 0; slot < 2; slot++) begin
      if (order_trk_grant[slot].valid && (order_trk_grant[slot].idx == trk_idx_t'(idx)) &&
          (order_trk_grant[slot].kind == GRANT_FAIL)) begin
        failing_now = 1'b1;
      end
    end

    expect_valid = 1'b1;
    expect_idx = idx;
    expect_either = 1'b0;
    expect_cancel = 1'b0;
    if (committed_now) begin
      if (!sent_now) begin
        expect_result = SNOOP_SUPPLY;
      end else if (!shadow_supplied[idx] && !shadow_wb_gone[idx]) begin
        expect_result = SNOOP_SUPPLY_WB_SENT;
      end else begin
        expect_result = SNOOP_NOT_HELD;
      end
      if (commit_now[idx]) begin
        commit_snoop_same_cycle++;
      end
    end else if (shadow_held[idx] && !shadow_evicting[idx] && !failing_now) begin
      expect_result = SNOOP_RELEASE;
      foreach (atom_pending[position]) begin
        if (atom_pending[position].idx == idx) begin
          expect_cancel = 1'b1;
        end
      end
    end else if (shadow_held[idx]) begin
      expect_result = SNOOP_RELEASE;
      expect_either = 1'b1;
    end else begin
      expect_result = SNOOP_NOT_HELD;
    end
    if (shadow_doubt[idx] || !decision_check) begin
      expect_valid = 1'b0;
    end
  endfunction

  // Print every event of one tracker, selected with +TRACE=index
  int trace_idx = -1;

  function automatic void trace_events();
    if (trace_idx < 0) begin
      return;
    end
    if (trk_alloc_valid && (trk_alloc.idx == trk_idx_t'(trace_idx))) begin
      $display("[%0d] trace: alloc seq %0d kind %s chained %0d", cycle, pieces.size(),
               trk_alloc.kind.name(), trk_alloc.chained);
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (order_trk_grant[slot].valid && (order_trk_grant[slot].idx == trk_idx_t'(trace_idx))) begin
        $display("[%0d] trace: grant %s", cycle, order_trk_grant[slot].kind.name());
      end
      if (req_trk_sent[slot].valid && (req_trk_sent[slot].idx == trk_idx_t'(trace_idx))) begin
        $display("[%0d] trace: sent %s", cycle, trk_req_opcode[trace_idx].name());
      end
      if (link_trk_rsp[slot].valid && (int'(link_trk_rsp[slot].txn_id) % NumTrackers == trace_idx)) begin
        $display("[%0d] trace: rsp %s %s tag %0d", cycle, link_trk_rsp[slot].opcode.name(),
                 link_trk_rsp[slot].err.name(), link_trk_rsp[slot].txn_id);
      end
    end
    if (link_rx_dat_valid && (int'(link_rx_dat_line.header.txn_id) % NumTrackers == trace_idx)) begin
      $display("[%0d] trace: data %s tag %0d", cycle, link_rx_dat_line.header.err.name(),
               link_rx_dat_line.header.txn_id);
    end
    if (order_trk_unlisted_pulse[trace_idx]) begin
      $display("[%0d] trace: unlisted", cycle);
    end
    if (trk_order_fail.valid && (trk_order_fail.idx == trk_idx_t'(trace_idx))) begin
      $display("[%0d] trace: fail report", cycle);
    end
    if (trk_order_done.valid && (trk_order_done.idx == trk_idx_t'(trace_idx))) begin
      $display("[%0d] trace: done report", cycle);
    end
    if (snp_trk_snoop.valid && (snp_trk_snoop.idx == trk_idx_t'(trace_idx))) begin
      $display("[%0d] trace: snoop", cycle);
    end
    if (trk_free_pulse[trace_idx]) begin
      $display("[%0d] trace: free", cycle);
    end
    if (trk_link_comp_ack.valid && link_trk_comp_ack_ready &&
        (int'(trk_link_comp_ack.txn_id) % NumTrackers == trace_idx)) begin
      $display("[%0d] trace: CompAck tag %0d", cycle, trk_link_comp_ack.txn_id);
    end
    $display("[%0d] trace: state %s", cycle, u_trk.entry[trace_idx].state.name());
  endfunction

  // A request of a piece needs every earlier piece on its line freed and,
  // unless it writes the line back, the line's write-back data at the home
  // no later than the request.
  function automatic void check_chain(int idx, req_opcode_e opcode);
    int seq;
    int line;
    seq  = trk_seq[idx];
    line = pieces[seq].line;
    foreach (history[line][position]) begin
      int earlier;
      earlier = history[line][position];
      if ((earlier < seq) && !pieces[earlier].freed) begin
        fail($sformatf(
             "tracker %0d sent %s for line %0d while earlier piece %0d (%s) is unfinished",
             idx,
             opcode.name(),
             line,
             earlier,
             pieces[earlier].kind.name()
             ));
      end
    end
    if ((opcode == REQ_WRITE_BACK_FULL) || (opcode == REQ_EVICT)) begin
      return;
    end
    if (data_queued.exists(line) && (data_queued[line] > 0)) begin
      fail($sformatf(
           "tracker %0d sent %s for line %0d while its write-back data is queued",
           idx,
           opcode.name(),
           line
           ));
    end else if (data_gone.exists(line) && (cycle + 1 < data_gone[line])) begin
      fail($sformatf(
           "tracker %0d sent %s for line %0d ahead of its write-back data", idx, opcode.name(), line
           ));
    end
  endfunction

  // Drain against commit-ready trackers
  bit       drain_seen = 1'b0;
  trk_vec_t drain_ready_vec;

  // Stream head that the order model grants in this cycle
  // The model grants a commit-ready head of an open stream at once, so the
  // drain starts in the cycle of that grant.
  function automatic bit head_commit_ready();
    for (int stream = 0; stream < NumStreams; stream++) begin
      if (fenced[stream]) begin
        continue;
      end
      foreach (order_list[stream][position]) begin
        int idx;
        idx = order_list[stream][position];
        if (!order_committed[idx] && !order_failed[idx]) begin
          if (trk_order_commit_ready[idx]) begin
            return 1'b1;
          end
          break;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic void drain_observe();
    if (link_drain && !drain_seen) begin
      drain_seen = 1'b1;
      drain_ready_vec = trk_order_commit_ready;
      drain_ready_seen += $countones(trk_order_commit_ready);
    end
    if (link_drain) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (order_trk_grant[slot].valid && (order_trk_grant[slot].kind == GRANT_COMMIT) &&
            drain_ready_vec[order_trk_grant[slot].idx]) begin
          drain_ready_granted++;
          drain_ready_vec[order_trk_grant[slot].idx] = 1'b0;
        end
      end
    end
  endfunction

  function automatic void observe();
    trace_events();
    stray_observe();
    drain_observe();
    retry_reset_observe();
    // Snoop decision of the previous cycle
    if (trk_snp_decision.valid) begin
      int idx;
      idx = trk_snp_decision.idx;
      if (expect_valid) begin
        decisions_checked++;
        if (expect_either) begin
          if ((trk_snp_decision.result == SNOOP_SUPPLY) ||
              (trk_snp_decision.result == SNOOP_SUPPLY_WB_SENT)) begin
            fail($sformatf("tracker %0d: supplied a line it was releasing", idx));
          end
        end else if (trk_snp_decision.result != expect_result) begin
          fail($sformatf(
               "tracker %0d: snoop decision %s, expected %s",
               idx,
               trk_snp_decision.result.name(),
               expect_result.name()
               ));
        end
      end
      unique case (trk_snp_decision.result)
        SNOOP_RELEASE: begin
          shadow_held[idx] = 1'b0;
          releases++;
        end
        SNOOP_SUPPLY, SNOOP_SUPPLY_WB_SENT: begin
          shadow_held[idx] = 1'b0;
          shadow_supplied[idx] = 1'b1;
          supplies++;
        end
        default: ;
      endcase
    end
    expect_valid = 1'b0;

    // Write-back data request toward the line buffer
    // The cycle it is loaded is the point that orders it against snoops. A
    // snoop up to that cycle takes the line and the request carries the
    // cancel, and from the next cycle on a snoop finds the line gone.
    if (trk_lbuf_wb.valid && (trk_lbuf_wb.header.opcode == DAT_WRITE_BACK)) begin
      if (shadow_supplied[trk_lbuf_wb.idx] && decision_check) begin
        fail($sformatf(
             "tracker %0d: valid WriteBack data after a snoop took the line", trk_lbuf_wb.idx));
      end
      shadow_wb_gone[trk_lbuf_wb.idx] = 1'b1;
    end
    if (trk_snp_decision.valid && (trk_snp_decision.result == SNOOP_SUPPLY_WB_SENT)) begin
      if (trk_lbuf_wb.valid && (trk_lbuf_wb.idx == trk_snp_decision.idx) &&
          (trk_lbuf_wb.header.opcode == DAT_WRITE_BACK_CANCEL)) begin
        snoop_wb_at_load++;
      end else begin
        snoop_wb_before_load++;
      end
    end

    // Snoop reaching a tracker this cycle
    if (snp_trk_snoop.valid) begin
      if (trk_lbuf_wb.valid && (trk_lbuf_wb.idx == snp_trk_snoop.idx) &&
          (trk_lbuf_wb.header.opcode == DAT_WRITE_BACK)) begin
        snoop_wb_loaded++;
      end else if (shadow_wb_gone[snp_trk_snoop.idx]) begin
        snoop_wb_after++;
      end
      expect_snoop(snp_trk_snoop.idx);
      if ((fills_queued_of[snp_trk_snoop.idx] > 0) ||
          ((fill_cycle[snp_trk_snoop.idx] != 0) && (cycle <= fill_cycle[snp_trk_snoop.idx] + 8))) begin
        snoops_near_fill++;
      end
      if (decision_check && !shadow_doubt[snp_trk_snoop.idx]) begin
        if (trk_atom_cancel.valid != expect_cancel) begin
          fail($sformatf(
               "tracker %0d: ALU cancel %0d, expected %0d",
               snp_trk_snoop.idx,
               trk_atom_cancel.valid,
               expect_cancel
               ));
        end
      end
    end
    if (trk_atom_cancel.valid) begin
      cancels++;
      foreach (atom_pending[position]) begin
        if (atom_pending[position].idx == int'(trk_atom_cancel.idx)) begin
          atom_pending.delete(position);
          break;
        end
      end
    end

    // Allocation
    if (trk_alloc_valid) begin
      piece_t piece;
      int     idx;
      bit     busy;
      idx = trk_alloc.idx;
      piece = trk_axi_wr_ready ? pending_wr : pending_rd;
      piece.idx = idx;
      if (trk_seq[idx] >= 0) begin
        fail($sformatf("tracker %0d allocated while in use", idx));
      end
      // An Evict's NDERR is logged before its tracker can be freed
      if (evict_error_owed.exists(idx) && (evict_error_owed[idx] > 0)) begin
        fail($sformatf("tracker %0d allocated again with its Evict's NDERR not logged", idx));
        evict_error_owed[idx] = 0;
      end
      if (line_of_addr(trk_alloc.line_addr) != piece.line) begin
        fail("allocated line differs from the piece");
      end
      busy = order_trk_stream_busy[piece.stream];
      if (piece.is_read && (trk_alloc.released != !busy)) begin
        fail($sformatf(
             "tracker %0d: read released %0d with stream busy %0d", idx, trk_alloc.released, busy));
      end
      trk_seq[idx] = pieces.size();
      history[piece.line].push_back(pieces.size());
      pieces.push_back(piece);
      shadow_clear(idx);
      order_committed[idx] = 1'b0;
      order_failed[idx] = 1'b0;
      order_started[idx] = 1'b0;
      credited[idx] = 1'b0;
      if (!(piece.is_read && trk_alloc.released)) begin
        order_list[piece.stream].push_back(idx);
      end
      if (!piece.is_read) begin
        if (!trk_lbuf_wpiece.valid || (trk_lbuf_wpiece.idx != trk_alloc.idx)) begin
          fail("write allocated without its row write");
        end
        row_data[idx] = piece.data;
        row_mask[idx] = piece.mask;
      end
    end
    if (trk_axi_wr_ready) begin
      wr_taken++;
    end
    if (trk_axi_rd_ready) begin
      rd_taken++;
    end

    // Order grants and events
    order_update();
    if (trk_order_fail.valid) begin
      int seq;
      seq = trk_seq[trk_order_fail.idx];
      fails_seen++;
      order_failed[trk_order_fail.idx]  = 1'b1;
      order_started[trk_order_fail.idx] = 1'b0;
      fence(pieces[seq].stream);
      pieces[seq].failed = 1'b1;
      check_ptl_outcome(seq);
    end
    if (trk_order_done.valid) begin
      int seq;
      seq = trk_seq[trk_order_done.idx];
      order_started[trk_order_done.idx] = 1'b0;
      if (trk_order_done.error) begin
        order_failed[trk_order_done.idx] = 1'b1;
        fence(pieces[seq].stream);
        pieces[seq].failed = 1'b1;
      end else begin
        order_committed[trk_order_done.idx] = 1'b1;
        pieces[seq].performed = 1'b1;
      end
      check_ptl_outcome(seq);
    end

    // Requests sent
    for (int slot = 0; slot < 2; slot++) begin
      if (req_trk_sent[slot].valid) begin
        home_request_t request;
        int            idx;
        idx = req_trk_sent[slot].idx;
        request.idx = idx;
        request.seq = trk_seq[idx];
        request.gen = trk_req_gen[idx];
        refused_tags.delete(tag_value(request.gen, idx));
        request.opcode = trk_req_opcode[idx];
        request.line = pieces[trk_seq[idx]].line;
        request.credited = credited[idx];
        request.due = cycle + latency_min + $urandom_range(latency_max - latency_min);
        if ((request.opcode == REQ_WRITE_BACK_FULL) || (request.opcode == REQ_EVICT)) begin
          request.due = cycle + 2 + $urandom_range(8);
        end
        if (credited[idx]) begin
          credited[idx] = 1'b0;
        end else if (trk_req_retry_wait[idx]) begin
          fail($sformatf("tracker %0d resent without a credit grant", idx));
        end
        check_chain(idx, request.opcode);
        home_requests.push_back(request);
        unique case (request.opcode)
          REQ_WRITE_BACK_FULL: begin
            if (shadow_wb_sent[idx]) begin
              fail($sformatf("tracker %0d sent its WriteBackFull again", idx));
            end
            shadow_wb_sent[idx] = 1'b1;
          end
          REQ_EVICT: begin
            shadow_held[idx] = 1'b0;
            if (evict_sent[idx]) begin
              fail($sformatf("tracker %0d sent its Evict again", idx));
            end
            evict_sent[idx] = 1'b1;
          end
          REQ_WRITE_PTL: write_ptl_sent++;
          default: ;
        endcase
      end
    end

    // Refused requests join their home's list
    for (int slot = 0; slot < 2; slot++) begin
      if (trk_req_retry[slot].valid) begin
        int idx;
        int home;
        idx  = trk_req_retry[slot].idx;
        home = home_of(line_addr_of(pieces[trk_seq[idx]].line));
        retries_seen++;
        if (kept_grants[home] > 0) begin
          kept_grants[home]--;
          credited[idx] = 1'b1;
        end else begin
          retry_list[home].push_back(idx);
        end
      end
    end
    for (int home = 0; home < NumHomes; home++) begin
      for (int position = 0; position < retry_list[home].size(); position++) begin
        if (!trk_req_retry_wait[retry_list[home][position]]) begin
          retry_list[home].delete(position);
          position--;
        end
      end
    end
    for (int idx = 0; idx < NumTrackers; idx++) begin
      if (credited[idx] && !trk_req_retry_wait[idx]) begin
        credited[idx] = 1'b0;
        kept_grants[home_of(line_addr_of(pieces[trk_seq[idx]].line))]++;
      end
    end

    // Grants and retries delivered this cycle
    for (int slot = 0; slot < 2; slot++) begin
      if (link_trk_rsp[slot].valid) begin
        int tag;
        int idx;
        tag = link_trk_rsp[slot].txn_id;
        idx = tag % NumTrackers;
        if ((link_trk_rsp[slot].opcode == RSP_COMP) && open_acks.exists(
                tag
            ) && !grant_delivered.exists(
                tag
            )) begin
          grant_delivered[tag] = cycle;
          grant_is_fill[tag]   = 1'b0;
          if ((link_trk_rsp[slot].err != RESP_NDERR) && (trk_req_gen[idx] == gen_t'(tag / NumTrackers))) begin
            shadow_held[idx] = 1'b1;
            shadow_evicting[idx] = pieces[trk_seq[idx]].failed || link_drain;
          end
        end
      end
    end
    if (link_rx_dat_valid) begin
      int tag;
      int idx;
      tag = link_rx_dat_line.header.txn_id;
      idx = tag % NumTrackers;
      if (open_acks.exists(tag) && !grant_delivered.exists(tag)) begin
        grant_delivered[tag] = cycle;
        grant_is_fill[tag]   = (link_rx_dat_line.header.err != RESP_NDERR) && !link_drain;
        if ((link_rx_dat_line.header.err != RESP_NDERR) && (trk_req_gen[idx] == gen_t'(tag / NumTrackers))) begin
          shadow_held[idx] = 1'b1;
          shadow_evicting[idx] = pieces[trk_seq[idx]].failed || link_drain;
        end
      end
    end

    // Line buffer fill with the data of the previous cycle
    if (trk_lbuf_fill.valid) begin
      int idx;
      idx = trk_lbuf_fill.idx;
      if (!dat_last_valid || (trk_idx_t'(int'(dat_last.header.txn_id) % NumTrackers) != trk_lbuf_fill.idx)) begin
        fail("fill command without its data line");
      end
      if (trk_lbuf_fill.mode != FILL_DROP) begin
        queue_fill(idx, trk_lbuf_fill.mode, dat_last.data);
      end
    end else if (dat_last_valid) begin
      fail("fabric data without a fill command");
    end

    // Read answers
    if (trk_rd_data.valid) begin
      int seq;
      timed_ref_t done;
      seq = trk_seq[trk_rd_data.idx];
      if (pieces[seq].read_returned) begin
        fail($sformatf("tracker %0d: second read answer", trk_rd_data.idx));
      end
      pieces[seq].read_returned = 1'b1;

      // A failed atomic is answered once, before any ALU write, and rim_rd
      // releases no tracker for it
      if (pieces[seq].kind == KIND_ATOMIC) begin
        if (trk_rd_data.status != RD_STATUS_SLVERR || pieces[seq].alu_written) begin
          fail($sformatf(
               "tracker %0d: atomic answered other than as failed before its ALU write",
               trk_rd_data.idx
               ));
        end
        pieces[seq].read_error = 1'b1;
        pieces[seq].failed = 1'b1;
      end else if (trk_rd_data.status == RD_STATUS_SLVERR) begin
        pieces[seq].read_error = 1'b1;
        pieces[seq].failed = 1'b1;
      end else begin
        if (!trk_rd_data.bypass || !dat_last_valid) begin
          fail("read data without its data line");
        end
        pieces[seq].read_value = dat_last.data;
        pieces[seq].performed  = 1'b1;
      end
      if (pieces[seq].kind != KIND_ATOMIC) begin
        done.idx = trk_rd_data.idx;
        done.due = cycle + 1 + $urandom_range(6);
        if ((rd_pending.size() != 0) && (rd_pending[$].due > done.due)) begin
          done.due = rd_pending[$].due;
        end
        rd_pending.push_back(done);
      end
    end
    if (rd_trk_done.valid) begin
      void'(rd_pending.pop_front());
    end
    dat_last_valid = link_rx_dat_valid;
    dat_last = link_rx_dat_line;

    // ALU
    if (atom_trk_written.valid) begin
      int idx;
      idx = atom_trk_written.idx;
      row_data[idx] = atomic_apply(row_data[idx], pieces[trk_seq[idx]].offset);
      pieces[trk_seq[idx]].alu_written = 1'b1;
      atom_written_cycle[idx] = cycle;
      shadow_committed[idx] = 1'b1;
      foreach (atom_pending[position]) begin
        if (atom_pending[position].idx == idx) begin
          atom_pending.delete(position);
          break;
        end
      end
    end
    if (trk_atom_start.valid) begin
      timed_ref_t start;
      start.idx = trk_atom_start.idx;
      start.due = cycle + 3 + $urandom_range(4);
      atom_pending.push_back(start);
      if (fill_cycle[start.idx] <= grant_cycle_of(start.idx)) begin
        fail($sformatf("tracker %0d: ALU started before its fill", start.idx));
      end
    end

    // CompAck at the home
    // From the link reset until traffic restarts, the link drops what is left
    // of the last session, as rim_link and rim_lbuf do.
    if (trk_link_comp_ack.valid && link_trk_comp_ack_ready && link_closed) begin
      stale_dropped++;
    end else if (trk_link_comp_ack.valid && link_trk_comp_ack_ready) begin
      int tag;
      int idx;
      tag = trk_link_comp_ack.txn_id;
      idx = tag % NumTrackers;
      comp_acks++;
      if (refused_tags.exists(tag)) begin
        fail($sformatf("CompAck for tag %0d whose grant carried an error", tag));
      end else if (!open_acks.exists(tag) || (open_acks[tag] == 0)) begin
        fail($sformatf("CompAck for tag %0d without a grant", tag));
      end else begin
        open_acks[tag]--;
        wait_ack[grant_line[tag]] = 1'b0;

        // Take the line back at once now and then, right behind the grant
        if (owner_bridge[grant_line[tag]] && (owner_tag[grant_line[tag]] == tag) &&
            !snoop_open[grant_line[tag]] && (snoop_credits > 0) && chance(
                percent_snoop_at_ack
            )) begin
          send_snoop(grant_line[tag]);
          snoop_credits--;
        end
        if ((trk_req_gen[idx] == gen_t'(tag / NumTrackers)) && !shadow_doubt[idx] &&
            !pieces[trk_seq[idx]].failed) begin
          if (grant_is_fill[tag] && !stray_ack_early.exists(
                  tag
              ) && !(fill_cycle[idx] > grant_delivered[tag])) begin
            fail($sformatf("tracker %0d: CompAck before its fill", idx));
          end
          if (start_before_grant[idx] && (pieces[trk_seq[idx]].kind == KIND_ATOMIC) &&
              grant_is_fill[tag] && !stray_ack_early.exists(
                  tag
              ) && !(atom_written_cycle[idx] > grant_delivered[tag])) begin
            fail($sformatf("tracker %0d: CompAck before the ALU write of a permitted atomic", idx));
          end
        end
        if (open_acks[tag] == 0) begin
          open_acks.delete(tag);
          grant_delivered.delete(tag);
          grant_is_fill.delete(tag);
          stray_ack_early.delete(tag);
        end
      end
    end

    // Write-back and WritePtl data into the line buffer
    // Data handed over after a link reset still passes through the line
    // buffer, and the link drops it while traffic is stopped.
    if (trk_lbuf_wb.valid && lbuf_trk_wb_ready) begin
      wb_data_t entry;
      if ((trk_lbuf_wb.header.opcode != DAT_WRITE_BACK_CANCEL) &&
          (fills_queued_of[trk_lbuf_wb.idx] > 0)) begin
        fail($sformatf("tracker %0d: data of a row whose fill is queued", trk_lbuf_wb.idx));
      end
      entry.header = trk_lbuf_wb.header;
      entry.idx = trk_lbuf_wb.idx;
      entry.seq = trk_seq[entry.idx];
      entry.line = (entry.seq >= 0) ? pieces[entry.seq].line : -1;
      entry.stale = link_closed;
      entry.current = (entry.seq >= 0) && !entry.stale &&
          (gen_t'(trk_lbuf_wb.header.txn_id / NumTrackers) == trk_req_gen[entry.idx]);
      entry.data = row_data[entry.idx];
      entry.mask = row_mask[entry.idx];
      entry.due = cycle + 1 + $urandom_range(lbuf_delay_max);
      if (entry.current) begin
        data_queued[entry.line] = data_queued.exists(entry.line) ? data_queued[entry.line] + 1 : 1;
      end
      if (trk_lbuf_wb.header.opcode == DAT_WRITE_BACK) begin
        shadow_wb_gone[entry.idx] = 1'b1;
      end
      wb_queue.push_back(entry);
    end

    // Write-back and WritePtl data at the home
    if (lbuf_link_wb_valid && link_lbuf_wb_ready) begin
      wb_data_t   entry;
      bit         after_snoop;
      int         tag;
      int         idx;
      int         line;
      line_data_t data;
      resp_err_e  comp_error;
      entry = wb_queue.pop_front();
      if (entry.header != lbuf_link_wb_header) begin
        fail("write-back data header differs from the queued command");
      end
      if (entry.stale) begin
        if (!link_closed) begin
          fail($sformatf(
               "tracker %0d: data of the last link session left after the restart", entry.idx));
        end
        stale_dropped++;
      end else begin
        if (entry.current) begin
          data_queued[entry.line]--;
          data_gone[entry.line] = cycle + BeatsPerLine;
          foreach (history[entry.line][position]) begin
            if ((history[entry.line][position] > entry.seq) &&
                !pieces[history[entry.line][position]].freed) begin
              chain_data_waits++;
              break;
            end
          end
        end
        tag  = entry.header.txn_id;
        idx  = entry.idx;
        line = -1;
        for (int candidate = 0; candidate < memory.size(); candidate++) begin
          if (wait_data_tag[candidate] == tag) begin
            line = candidate;
          end
        end
        if (line < 0) begin
          fail($sformatf("data for tag %0d that the home does not wait for", tag));
        end else begin
          data = entry.data;
          wait_data_tag[line] = -1;
          after_snoop = (wb_after_snoop[line] == tag);
          wb_after_snoop[line] = -1;
          unique case (entry.header.opcode)
            DAT_WRITE_BACK: begin
              if (owner_bridge[line] && (owner_tag[line] == tag)) begin
                memory[line] = data;
                owner_bridge[line] = 1'b0;
                check_home_line(line, committed_line(line), $sformatf(
                                "the WriteBack of tracker %0d", idx), entry.seq);
              end else if (after_snoop) begin
                memory[line] = data;
                check_home_line(line, committed_line(line), $sformatf(
                                "the WriteBack of tracker %0d after its snoop", idx), entry.seq);
              end else begin
                wb_dropped++;
              end
            end
            DAT_WRITE_PTL: begin
              // Perform the write only if its Comp carries no error
              // A Comp with NDERR, or with DERR, which a Comp carries as NDERR,
              // says that the request failed, so the bridge answers the write
              // with SLVERR and the line must keep its data.
              comp_error = chance(percent_nderr) ? RESP_NDERR : RESP_OK;
              if ((comp_error == RESP_OK) && (percent_ptl_derr != 0) && chance(
                      percent_ptl_derr
                  )) begin
                comp_error = RESP_DERR;
              end
              if (comp_error == RESP_OK) begin
                memory[line] = merge(memory[line], data, entry.mask);
                check_home_line(line, merge(
                                committed_line(line), pieces[entry.seq].data, pieces[entry.seq].mask
                                ), $sformatf("the WritePtl of tracker %0d", idx), entry.seq);
              end else begin
                write_ptl_failed++;
                check_home_line(line, committed_line(line), $sformatf(
                                "the refused WritePtl of tracker %0d", idx), entry.seq);
              end
              if (entry.current) begin
                ptl_line_of[entry.seq]  = line;
                ptl_epoch_of[entry.seq] = epoch;
              end
              send_rsp(RSP_COMP, comp_error, line, tag, 2);
            end
            default: begin
              if (wait_ptl[line]) begin
                send_rsp(RSP_COMP, RESP_OK, line, tag, 2);
              end
              if (after_snoop) begin
                fail($sformatf("line %0d: SnpResp without data, then cancelled WriteBack data", line
                     ));
                owner_bridge[line] = 1'b0;
              end
            end
          endcase
        end
      end
    end

    // Snoop answers at the home
    if (snp_link_resp.valid && link_snp_resp_ready) begin
      snoop_answered(snoop_line[snp_link_resp.txn_id], 1'b0, '0);
    end
    if (snp_lbuf_read.valid && (fills_queued_of[snp_lbuf_read.idx] > 0)) begin
      fail($sformatf("snoop data read of row %0d while its fill is queued", snp_lbuf_read.idx));
    end
    if (snp_lbuf_read.valid) begin
      snoop_answered(snoop_line[snp_lbuf_read.header.txn_id], 1'b1, row_data[snp_lbuf_read.idx],
                     snp_lbuf_read.idx);
    end

    // Queue snoop lines for the link, which the link reset drops
    if (snp_lbuf_read.valid && !link_reset) begin
      snoop_lines_held++;
      supply_queue.push_back(snp_lbuf_read.idx);
    end
    if (lbuf_link_snp_valid && link_lbuf_snp_ready && !link_reset && (snoop_lines_held > 0)) begin
      snoop_lines_held--;
      void'(supply_queue.pop_front());
    end
    // Count returned SNP credits
    // A credit returned in the link reset cycle belongs to the last session,
    // whose credits the reset voids, as rim_link drops it at the top level.
    if (snp_link_snoop_credit && link_reset) begin
      snoop_credits_voided++;
    end else if (snp_link_snoop_credit) begin
      snoop_credits++;
    end

    // Trackers freed
    for (int idx = 0; idx < NumTrackers; idx++) begin
      if (trk_free_pulse[idx]) begin
        int seq;
        wb_timeouts_of[idx] = 0;
        seq = trk_seq[idx];
        frees_seen++;
        if (fills_queued_of[idx] > 0) begin
          fail($sformatf("tracker %0d freed while its fill is queued", idx));
        end
        if (seq < 0) begin
          fail($sformatf("tracker %0d freed twice", idx));
        end else begin
          pieces[seq].freed = 1'b1;
          foreach (order_list[stream]) begin
            foreach (order_list[stream][position]) begin
              if (order_list[stream][position] == idx) begin
                fail($sformatf("tracker %0d freed while listed", idx));
              end
            end
          end
        end
        trk_seq[idx] = -1;
      end
    end

    // Idle only when no grant waits for its CompAck and no write-back for its data
    // Late responses of abandoned generations do not count, so the check skips
    // the tests that send them.
    if (trk_link_idle && !link_reset && (percent_late == 0)) begin
      if (open_acks.size() != 0) begin
        fail($sformatf("idle while %0d grants wait for their CompAck", open_acks.size()));
      end
      foreach (wait_data_tag[line]) begin
        if ((wait_data_tag[line] >= 0) && !wait_ptl[line]) begin
          fail($sformatf("idle while the home waits for the write-back data of line %0d", line));
        end
      end
    end

    // Errors
    if (decoy_chosen[1]) begin
      if (trk_link_protocol_error) begin
        wrong_home_reported++;
      end else begin
        fail("response with another home's field taken without a report");
      end
    end
    if (trk_link_protocol_error && !decoy_chosen[1] && !retry_reset_error_now) begin
      protocol_errors++;
      if ((refused_idx >= 0) && (protocol_error_cycle < 0)) begin
        protocol_error_cycle = cycle;
        if (cycle > refused_cycle + 8) begin
          fail($sformatf(
               "RetryAck to a %s reported %0d cycles after it was sent",
               refused_name,
               cycle - refused_cycle
               ));
        end
      end else begin
        fail("unexpected message reported");
      end
    end
    if (trk_ras_error.valid) begin
      if (trk_ras_error.code == ERR_LATE_RESPONSE) begin
        late_seen++;
      end
      // A write-back or Evict wait reports its timeout once
      if (trk_ras_error.code == ERR_WB_TIMEOUT) begin
        wb_timeouts++;
        wb_timeouts_of[trk_ras_error.idx]++;
        if (int'(trk_ras_error.idx) == lost_target) begin
          lost_target_timeouts++;
        end
        if (wb_timeouts_of[trk_ras_error.idx] > 1) begin
          fail($sformatf(
               "tracker %0d: write-back timeout reported %0d times",
               trk_ras_error.idx,
               wb_timeouts_of[trk_ras_error.idx]
               ));
        end
      end
      if (trk_ras_error.code == ERR_PARKED) begin
        fail("rim_trk reported ERR_PARKED, which rim_ras raises from the parked count");
      end
      if ((trk_ras_error.code == ERR_NDERR) && evict_error_owed.exists(
              trk_ras_error.idx
          ) && (evict_error_owed[trk_ras_error.idx] > 0)) begin
        evict_error_owed[trk_ras_error.idx]--;
        evict_errors_logged++;
      end
    end
    check_parked_count();
    for (int idx = 0; idx < NumTrackers; idx++) begin
      if (snp_trk_escalate[idx] && trk_order_start_ready[idx] && !shadow_doubt[idx] &&
          !escalated_seen[idx]) begin
        escalated_seen[idx] = 1'b1;
        escalations++;
      end
    end

    // Row writes of this cycle, after every read of it
    fill_rows();

    // Home work for the next cycle
    home_serve();
    cpu_snoop();
    stray_snoop();
    credit_grants();
    present_messages();
  endfunction

  function automatic longint grant_cycle_of(int idx);
    longint latest;
    latest = 0;
    foreach (grant_delivered[tag]) begin
      if ((tag % NumTrackers == idx) && (grant_delivered[tag] > latest)) begin
        latest = grant_delivered[tag];
      end
    end
    return latest;
  endfunction

  function automatic void snoop_answered(int line, bit with_data, line_data_t data, int idx = -1);
    int latency;
    latency = int'(cycle - snoop_sent_cycle[line]);
    stray_answer(line, with_data);
    if (latency > snoop_latency_max) begin
      snoop_latency_max = latency;
    end
    // Take the WriteBack data that a SnpResp leaves to come
    if (with_data) begin
      memory[line] = data;
      owner_bridge[line] = 1'b0;
      check_home_line(line, committed_line(line), $sformatf("the SnpRespData of tracker %0d", idx),
                      (idx >= 0) ? trk_seq[idx] : -1);
    end else if ((wait_data_tag[line] >= 0) && !wait_ptl[line] && owner_bridge[line] &&
                 (owner_tag[line] == wait_data_tag[line])) begin
      wb_after_snoop[line] = owner_tag[line];
    end else begin
      owner_bridge[line] = 1'b0;
    end
    snoop_open[line] = 1'b0;
    cpu_until[line]  = cycle + cpu_hold;
  endfunction

  // ----------------------------------------------------------------------
  // Tests
  // ----------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      observe();
    end
  end

  // Knobs of each test
  function automatic void configure(string name);
    num_pieces = 4000;
    num_lines = 64;
    num_streams = MaxStreams;
    percent_read = 0;
    percent_wrong_home = 0;
    percent_partial = 0;
    percent_atomic = 0;
    percent_relaxed = 0;
    percent_snoop = 0;
    percent_retry = 0;
    percent_nderr = 0;
    percent_derr = 0;
    percent_ptl_derr = 0;
    percent_late = 0;
    percent_commit_hold = 0;
    percent_commit_on_snoop = 0;
    percent_fail_hold = 0;
    percent_fail_on_snoop = 0;
    percent_stall = 0;
    percent_snoop_at_wb = 0;
    dbid_delay_max = 0;
    percent_link_stall = -1;
    lbuf_delay_max = 2;
    latency_min = 10;
    latency_max = 40;
    cpu_hold = 20;
    timeout_base = 2000;
    late_delay = 0;
    percent_evict_slow = 0;
    percent_evict_retry = 0;
    percent_evict_nderr = 0;
    percent_write_back_retry = 0;
    percent_write_back_drop = 0;
    percent_snoop_at_ack = 0;
    percent_stray_snoop = 0;
    fill_delay_max = 3;
    drain_test = 1'b0;
    retry_reset_test = 1'b0;
    drain_on_error = 1'b0;
    drain_on_supply = 1'b0;
    drain_on_ready = 1'b0;
    drain_reset_delay = 0;
    late_grant = $test$plusargs("LATE_GRANT");
    expect_escalation = 1'b0;
    expect_parking = 1'b0;
    decision_check = 1'b1;
    unique case (name)
      "test_full_writes": begin
        num_lines   = 1024;
        num_streams = 1;
      end
      "test_partial_writes": begin
        percent_partial = 70;
        num_lines = 32;
      end
      "test_reads": begin
        percent_read = 50;
        percent_partial = 30;
        num_lines = 32;
      end
      "test_atomics": begin
        percent_atomic = 40;
        percent_partial = 20;
        percent_read = 20;
        percent_snoop = 20;
        num_lines = 16;
      end
      "test_snoops": begin
        percent_partial = 40;
        percent_relaxed = 30;
        percent_snoop = 40;
        percent_commit_hold = 50;
        percent_commit_on_snoop = 80;
        num_lines = 16;
      end
      "test_snoop_writeback": begin
        num_pieces = 2000;
        percent_partial = 30;
        percent_snoop = 5;
        percent_snoop_at_wb = 60;
        dbid_delay_max = 6;
        percent_stall = 40;
        num_lines = 32;
      end
      "test_snoop_commit": begin
        percent_partial = 40;
        percent_snoop = 40;
        percent_commit_hold = 90;
        percent_commit_on_snoop = 100;
        num_lines = 16;
        late_grant = 1'b1;
      end
      "test_escalation": begin
        num_pieces = 1500;
        percent_partial = 30;
        percent_atomic = 20;
        percent_snoop = 90;
        percent_commit_hold = 90;
        cpu_hold = 5;
        num_lines = 4;
        expect_escalation = 1'b1;
      end
      "test_retry": begin
        percent_retry = 30;
        percent_partial = 30;
        percent_read = 30;
        percent_snoop = 10;
        percent_stall = 20;
        num_lines = 32;
      end
      "test_errors": begin
        percent_nderr = 3;
        percent_derr = 5;
        percent_read = 30;
        percent_partial = 30;
        percent_relaxed = 30;
        num_lines = 32;
      end
      "test_evict_errors": begin
        percent_nderr = 4;
        percent_read = 20;
        percent_partial = 30;
        percent_atomic = 10;
        percent_relaxed = 30;
        percent_evict_nderr = 50;
        num_lines = 32;
      end
      "test_fail_snoop": begin
        percent_nderr = 4;
        percent_partial = 40;
        percent_atomic = 10;
        percent_snoop = 40;
        percent_fail_hold = 90;
        percent_fail_on_snoop = 100;
        num_lines = 16;
      end
      "test_grant_errors": begin
        num_pieces = 1500;
        percent_nderr = 8;
        percent_derr = 8;
        percent_late = 5;
        percent_read = 20;
        percent_partial = 40;
        percent_atomic = 10;
        percent_relaxed = 20;
        percent_stall = 10;
        timeout_base = 60;
        late_delay = 400;
        num_lines = 32;
        decision_check = 1'b0;
      end
      "test_late": begin
        num_pieces = 1500;
        percent_late = 4;
        percent_read = 30;
        percent_partial = 30;
        percent_atomic = 10;
        timeout_base = 60;
        late_delay = 400;
        percent_evict_slow = 50;
        num_lines = 32;
        decision_check = 1'b0;
      end
      "test_wrong_home": begin
        num_pieces = 1500;
        percent_wrong_home = 10;
        percent_retry = 15;
        percent_late = 4;
        percent_read = 30;
        percent_partial = 30;
        percent_atomic = 10;
        timeout_base = 60;
        late_delay = 400;
        percent_evict_slow = 20;
        num_lines = 32;
        decision_check = 1'b0;
      end
      "test_park": begin
        num_pieces = 800;
        percent_late = 60;
        percent_read = 30;
        timeout_base = 20;
        late_delay = 2500;
        num_lines = 32;
        decision_check = 1'b0;
        expect_parking = 1'b1;
      end
      "test_drain_reset": begin
        percent_read = 30;
        percent_partial = 30;
        percent_atomic = 10;
        percent_snoop = 10;
        percent_retry = 10;
        num_lines = 32;
        drain_test = 1'b1;
        decision_check = 1'b0;
      end
      "test_retry_at_link_reset": begin
        num_pieces = 1000;
        percent_read = 30;
        percent_partial = 30;
        percent_retry = 10;
        num_lines = 32;
        retry_reset_test = 1'b1;
        decision_check = 1'b0;
      end
      "test_chain_data": begin
        num_pieces = 1500;
        num_lines = 3;
        percent_read = 20;
        percent_partial = 30;
        percent_atomic = 15;
        percent_relaxed = 20;
        percent_snoop = 5;
        percent_stall = 10;
        percent_link_stall = 60;
        lbuf_delay_max = 8;
        latency_min = 5;
        latency_max = 20;
      end
      "test_fill_race": begin
        num_pieces = 3000;
        num_lines = 16;
        percent_read = 10;
        percent_partial = 50;
        percent_atomic = 20;
        percent_relaxed = 30;
        percent_snoop = 10;
        percent_snoop_at_ack = 50;
        percent_commit_on_snoop = 80;
        percent_commit_hold = 20;
        fill_delay_max = 12;
        latency_min = 4;
        latency_max = 16;
      end
      "test_ptl_errors": begin
        num_pieces = 1500;
        percent_partial = 30;
        percent_atomic = 20;
        percent_snoop = 90;
        percent_commit_hold = 90;
        cpu_hold = 5;
        num_lines = 4;
        percent_ptl_derr = 30;
        expect_escalation = 1'b1;
      end
      "test_stray_snoops": begin
        num_pieces = 2000;
        num_lines = 8;
        percent_read = 30;
        percent_partial = 40;
        percent_atomic = 10;
        percent_relaxed = 20;
        percent_snoop = 60;
        percent_commit_hold = 80;
        percent_retry = 20;
        percent_stray_snoop = 40;
        cpu_hold = 5;
        fill_delay_max = 12;
      end
      "test_evict_retry": begin
        percent_nderr = 4;
        percent_read = 20;
        percent_partial = 30;
        percent_atomic = 10;
        percent_snoop = 5;
        percent_evict_retry = 30;
        num_lines = 32;
        drain_test = 1'b1;
        drain_on_error = 1'b1;
        decision_check = 1'b0;
      end
      "test_write_back_retry": begin
        percent_read = 20;
        percent_partial = 30;
        percent_write_back_retry = 30;
        num_lines = 32;
        drain_test = 1'b1;
        drain_on_error = 1'b1;
        drain_reset_delay = 2;
        decision_check = 1'b0;
      end
      "test_write_back_retry_idle": begin
        percent_read = 20;
        percent_partial = 30;
        percent_write_back_retry = 30;
        num_lines = 32;
        timeout_base = 0;
        drain_test = 1'b1;
        drain_on_error = 1'b1;
        decision_check = 1'b0;
      end
      "test_write_back_drop": begin
        percent_read = 20;
        percent_partial = 30;
        percent_write_back_drop = 30;
        num_lines = 32;
        timeout_base = 40;
        drain_test = 1'b1;
        drain_on_error = 1'b1;
        decision_check = 1'b0;
      end
      "test_drain_supply_lost": begin
        percent_partial = 30;
        percent_snoop = 10;
        percent_snoop_at_wb = 60;
        dbid_delay_max = 6;
        num_lines = 32;
        drain_test = 1'b1;
        drain_on_supply = 1'b1;
        drain_reset_delay = 2;
        decision_check = 1'b0;
      end
      "test_drain_ready": begin
        percent_partial = 30;
        percent_atomic = 10;
        percent_snoop = 10;
        num_lines = 32;
        drain_test = 1'b1;
        drain_on_ready = 1'b1;
        decision_check = 1'b0;
      end
      "test_drain_timeout": begin
        percent_read = 20;
        percent_partial = 30;
        percent_atomic = 10;
        percent_relaxed = 30;
        num_lines = 32;
        drain_test = 1'b1;
        drain_reset_delay = 2;
        decision_check = 1'b0;
      end
      default: begin
        percent_read = 25;
        percent_partial = 25;
        percent_atomic = 10;
        percent_relaxed = 25;
        percent_snoop = 15;
        percent_retry = 10;
        percent_commit_hold = 30;
        percent_commit_on_snoop = 50;
        percent_stall = 15;
        num_lines = 48;
      end
    endcase
    if (percent_link_stall < 0) begin
      percent_link_stall = percent_stall;
    end
  endfunction

  // Fold the performed writes of one line in arrival order
  function automatic line_data_t expected_line(int line, int before_seq);
    line_data_t value;
    value = initial_memory[line];
    foreach (history[line][position]) begin
      int seq;
      seq = history[line][position];
      if ((before_seq >= 0) && (seq >= before_seq)) begin
        break;
      end
      if (!pieces[seq].is_read && pieces[seq].performed && !pieces[seq].failed) begin
        if (pieces[seq].kind == KIND_ATOMIC) begin
          value = atomic_apply(value, pieces[seq].offset);
        end else begin
          value = merge(value, pieces[seq].data, pieces[seq].mask);
        end
      end
    end
    return value;
  endfunction

  // Fold the writes of one line that are performed or committed
  // An atomic is committed at its ALU write, so a snoop may take its result
  // before rim_trk reports the atomic done.
  function automatic line_data_t committed_line(int line);
    line_data_t value;
    value = initial_memory[line];
    foreach (history[line][position]) begin
      piece_t piece;
      piece = pieces[history[line][position]];
      if (!piece.is_read && !piece.failed &&
          (piece.performed || ((piece.kind == KIND_ATOMIC) && piece.alu_written))) begin
        if (piece.kind == KIND_ATOMIC) begin
          value = atomic_apply(value, piece.offset);
        end else begin
          value = merge(value, piece.data, piece.mask);
        end
      end
    end
    return value;
  endfunction

  // Compare a line at the home with the committed writes
  // The home performs a write when it takes WriteBack, SnpRespData or WritePtl
  // data, and the line must then hold the committed writes of the line in
  // commit order, which the chain keeps equal to arrival order. Lines of an
  // earlier link session are left out, as at the end of the test.
  function automatic void check_home_line(int line, line_data_t expected, string what, int seq);
    if ((line < line_low) || (line >= line_low + line_span)) begin
      return;
    end
    home_writes_checked++;
    if (memory[line] != expected) begin
      fail($sformatf(
           "line %0d at the home differs from the committed writes after %s, piece %s, %s",
           line,
           what,
           describe_piece(
               seq
           ),
           line_story(
               line
           )
           ));
    end
  endfunction

  // Name the last pieces of a line for a failure message
  function automatic string line_story(int line);
    string story;
    int    first;
    story = "pieces of the line";
    first = (history[line].size() > 6) ? history[line].size() - 6 : 0;
    for (int position = first; position < history[line].size(); position++) begin
      story = {story, " ", describe_piece(history[line][position])};
    end
    return story;
  endfunction

  function automatic string describe_piece(int seq);
    piece_t piece;
    string  flags;
    if ((seq < 0) || (seq >= pieces.size())) begin
      return "none";
    end
    piece = pieces[seq];
    flags = "";
    if (piece.performed) flags = {flags, " performed"};
    if (piece.failed) flags = {flags, " failed"};
    if (piece.alu_written) flags = {flags, " ALU written"};
    if (piece.freed) flags = {flags, " freed"};
    return $sformatf(
        "%0d (%s line %0d tracker %0d%s)", seq, piece.kind.name(), piece.line, piece.idx, flags
    );
  endfunction

  // Check the line of a WritePtl again once its outcome is known
  // A WritePtl that fails must have left no byte at its home. A link reset
  // between the data and the outcome leaves it open, so that case is skipped.
  function automatic void check_ptl_outcome(int seq);
    if (ptl_line_of.exists(seq)) begin
      if (ptl_epoch_of[seq] == epoch) begin
        check_home_line(ptl_line_of[seq], committed_line(ptl_line_of[seq]),
                        "the outcome of its WritePtl", seq);
      end
      ptl_line_of.delete(seq);
      ptl_epoch_of.delete(seq);
    end
  endfunction

  // Tracker state for failure messages
  function automatic string describe(int idx);
    rim_trk_pkg::entry_t entry;
    string               listed;
    entry  = u_trk.entry[idx];
    listed = "unlisted";
    foreach (order_list[stream]) begin
      foreach (order_list[stream][position]) begin
        if (order_list[stream][position] == idx) begin
          listed = $sformatf("listed in stream %0d at %0d", stream, position);
        end
      end
    end
    return $sformatf(
        "%s %s %s ack %s failed %0d unlisted %0d rd_done %0d supply %0d %s",
        entry.state.name(),
        entry.kind.name(),
        entry.opcode.name(),
        entry.ack.name(),
        entry.failed,
        entry.unlisted,
        entry.rd_done,
        entry.supply_wait,
        listed
    );
  endfunction

  function automatic void final_checks();
    int performed;
    int failed;
    int reads;
    performed = 0;
    failed = 0;
    reads = 0;
    foreach (pieces[seq]) begin
      piece_t piece;
      piece = pieces[seq];
      if (!piece.freed) begin
        fail($sformatf(
             "piece %0d on tracker %0d never freed, %s", seq, piece.idx, describe(piece.idx)));
      end
      if (piece.performed && piece.failed && !piece.is_read) begin
        fail($sformatf("piece %0d both performed and failed", seq));
      end
      if (piece.grant_refused && !piece.failed) begin
        fail($sformatf("piece %0d did not fail although its grant carried an error", seq));
      end
      if (!piece.performed && !piece.failed && (piece.epoch == epoch)) begin
        fail($sformatf("piece %0d neither performed nor failed", seq));
      end
      if (piece.is_read && !piece.read_returned && (piece.epoch == epoch)) begin
        fail($sformatf("read %0d never answered", seq));
      end
      if ((piece.kind == KIND_ATOMIC) && piece.failed && !piece.alu_written &&
          !piece.read_returned && (piece.epoch == epoch)) begin
        fail($sformatf("failed atomic %0d never answered", seq));
      end
      if (piece.is_read && piece.read_returned && !piece.read_error && (piece.epoch == epoch)) begin
        reads++;
        if (piece.read_value != expected_line(piece.line, seq)) begin
          fail($sformatf("read %0d of line %0d returned stale data", seq, piece.line));
        end
      end
      if (piece.performed) begin
        performed++;
      end
      if (piece.failed) begin
        failed++;
      end
    end
    for (int line = line_low; line < line_low + line_span; line++) begin
      if (memory[line] != expected_line(line, -1)) begin
        fail($sformatf("line %0d at the home differs from the performed writes", line));
      end
    end
    foreach (open_acks[tag]) begin
      fail($sformatf("grant to tag %0d never answered with CompAck", tag));
    end
    if (expect_escalation && ((escalations == 0) || (write_ptl_sent == 0))) begin
      fail($sformatf("no escalation seen (escalated %0d, WritePtl %0d)", escalations, write_ptl_sent
           ));
    end
    // Each directed test must reach the case it is written for
    unique case (test_name)
      "test_snoops": begin
        if ((releases == 0) || (supplies == 0)) begin
          fail("release or supply never seen");
        end
        // A grant of the ready cycle never finds a locked tracker ready
        if (late_grant && (commit_snoop_same_cycle == 0)) begin
          fail("commit and snoop in one cycle never seen with the late grants");
        end
        if (!late_grant && (commit_snoop_same_cycle != 0)) begin
          fail($sformatf(
               "%0d commits met a snoop although the snoop lock lowers the ready bit first",
               commit_snoop_same_cycle
               ));
        end
      end
      "test_snoop_commit": begin
        if ((commit_snoop_same_cycle == 0) || (supplies == 0)) begin
          fail("commit and snoop in one cycle or supply never seen");
        end
      end
      "test_drain_ready": begin
        $display("[%0d] trackers commit-ready when the drain began %0d, granted in the drain %0d",
                 cycle, drain_ready_seen, drain_ready_granted);
        if ((drain_ready_seen == 0) || (drain_ready_granted == 0)) begin
          fail("no drain met a commit-ready tracker that then took its grant");
        end
      end
      "test_snoop_writeback": begin
        if ((snoop_wb_before_load == 0) || (snoop_wb_at_load == 0) || (snoop_wb_loaded == 0) ||
            (snoop_wb_after == 0)) begin
          fail("a snoop before, at or after the WriteBack data load was never seen");
        end
      end
      "test_atomics": begin
        if (cancels == 0) begin
          fail("no ALU was cancelled by a snoop");
        end
      end
      "test_retry": begin
        if (retries_seen == 0) begin
          fail("no RetryAck taken");
        end
      end
      "test_wrong_home": begin
        $display("[%0d] decoys with another home %0d in %0d cycles, reported %0d, late %0d", cycle,
                 decoys_sent, decoy_cycles, wrong_home_reported, late_seen);
        if ((decoys_sent == 0) || (late_seen == 0) || (wrong_home_reported != decoy_cycles)) begin
          fail("a response with another home's field was taken or not reported");
        end
      end
      "test_late": begin
        if (late_seen == 0) begin
          fail("no late response counted");
        end
        if (slow_evicts > 0 && wb_timeouts == 0) begin
          fail("no Evict timed out");
        end
        $display("[%0d] slow Evicts %0d, write-back timeouts %0d", cycle, slow_evicts, wb_timeouts);
      end
      "test_errors": begin
        if (fails_seen == 0) begin
          fail("no failed piece reported");
        end
      end
      "test_evict_errors": begin
        $display("[%0d] Evicts answered with NDERR %0d, logged %0d", cycle, evict_errors,
                 evict_errors_logged);
        if ((evict_errors == 0) || (evict_errors_logged != evict_errors)) begin
          fail("an Evict answered with NDERR was not logged as ERR_NDERR");
        end
      end
      "test_fail_snoop": begin
        $display("[%0d] order failures that met a snoop %0d", cycle, fails_on_snoop);
        if (fails_on_snoop == 0) begin
          fail("no order failure met a snoop of its tracker");
        end
      end
      "test_fill_race": begin
        if ((snoops_near_fill == 0) || (commits_near_fill == 0) || (fills_waited == 0)) begin
          fail("no snoop or commit next to a fill write, or no fill held in its bank");
        end
      end
      "test_stray_snoops": begin
        stray_final_checks();
      end
      "test_ptl_errors": begin
        if (write_ptl_failed == 0) begin
          fail("no WritePtl Comp carried an error");
        end
      end
      "test_evict_retry": begin
        if ((evict_retries == 0) || (protocol_error_cycle < 0)) begin
          fail($sformatf(
               "Evicts refused %0d, protocol error reported %0d",
               evict_retries,
               protocol_error_cycle >= 0
               ));
        end
      end
      "test_write_back_retry", "test_write_back_retry_idle": begin
        if ((write_back_retries == 0) || (protocol_error_cycle < 0) || !lost_target_reported) begin
          fail($sformatf(
               "WriteBackFulls refused %0d, protocol error reported %0d, line reported lost %0d",
               write_back_retries,
               protocol_error_cycle >= 0,
               lost_target_reported
               ));
        end
      end
      "test_write_back_drop": begin
        if ((write_back_drops == 0) || !lost_target_reported || (lost_target_timeouts != 1)) begin
          fail($sformatf(
               "CompDBIDResps dropped %0d, line reported lost %0d, write-back timeouts %0d",
               write_back_drops,
               lost_target_reported,
               lost_target_timeouts
               ));
        end
      end
      "test_retry_at_link_reset": begin
        $display("[%0d] RetryAcks around the link reset: reported %0d, unexpected %0d, freed %0d",
                 cycle, retry_reset_reported, retry_reset_errors, retry_reset_freed);
        if (retry_reset_base < 0) begin
          fail("no RetryAcks sent around a link reset");
        end
        if ((retry_reset_reported != 2) || (retry_reset_errors != 1) ||
            (retry_reset_freed != 2 * RetryResetSteps)) begin
          fail("RetryAcks around the link reset not all reported, flagged or freed as expected");
        end
      end
      "test_chain_data": begin
        if (chain_data_waits == 0) begin
          fail("no chained piece waited for write-back data in the line buffer");
        end
      end
      "test_grant_errors": begin
        if ((refused_comps == 0) || (refused_fills == 0) || (refused_late == 0)) begin
          fail($sformatf(
               "refused grants not all seen (Comp %0d, CompData %0d, late %0d)",
               refused_comps,
               refused_fills,
               refused_late
               ));
        end
        // Every late response has arrived, so no generation may stay marked
        for (int idx = 0; idx < NumTrackers; idx++) begin
          if (rim_trk_pkg::marked_of(u_trk.entry[idx].mark) != '0) begin
            fail($sformatf("tracker %0d keeps a generation marked", idx));
          end
        end
      end
      default: ;
    endcase
    if (expect_parking && ((parked_max == 0) || (parked_compared == 0))) begin
      fail($sformatf(
           "no parked count checked (most parked %0d, checks with a parked tracker %0d)",
           parked_max,
           parked_compared
           ));
    end
    if (snoop_latency_max > SnoopAnswerBound) begin
      fail($sformatf("snoop answered after %0d cycles", snoop_latency_max));
    end
    $display("[%0d] pieces %0d performed %0d failed %0d reads checked %0d home writes checked %0d",
             cycle, pieces.size(), performed, failed, reads, home_writes_checked);
    $display("[%0d] snoops %0d decisions checked %0d releases %0d supplies %0d cancels %0d", cycle,
             snoops_sent, decisions_checked, releases, supplies, cancels);
    $display(
        "[%0d] commit and snoop in one cycle %0d, retries %0d, escalations %0d, WritePtl %0d, failed %0d",
        cycle, commit_snoop_same_cycle, retries_seen, escalations, write_ptl_sent,
        write_ptl_failed);
    $display(
        "[%0d] snoop credits %0d, voided by the link reset %0d, queued %0d, snoop unit queue %0d responses %0d pending %0d",
        cycle, snoop_credits, snoop_credits_voided, snoop_out.size(), u_snp.queue_count,
        u_snp.resp_count, u_snp.credit_pending_q);
    $display("[%0d] grants %0d CompAcks %0d late %0d fails %0d most parked %0d, longest snoop %0d",
             cycle, grants_sent, comp_acks, late_seen, fails_seen, parked_max, snoop_latency_max);
    $display("[%0d] parked count checked %0d times with a tracker parked", cycle, parked_compared);
    $display(
        "[%0d] snoops on a write-back: before the data load %0d, at it %0d, loaded %0d, after %0d",
        cycle, snoop_wb_before_load, snoop_wb_at_load, snoop_wb_loaded, snoop_wb_after);
    $display("[%0d] write-back data that a chained piece waited for %0d", cycle, chain_data_waits);
    $display("[%0d] grants refused with an error: Comp %0d, CompData %0d, late %0d", cycle,
             refused_comps, refused_fills, refused_late);
    $display(
        "[%0d] fills held in their bank %0d, snoops next to a fill %0d, commits next to one %0d",
        cycle, fills_waited, snoops_near_fill, commits_near_fill);
    $display("[%0d] Evicts refused %0d, WriteBackFulls refused %0d, protocol errors %0d", cycle,
             evict_retries, write_back_retries, protocol_errors);
  endfunction

  function automatic bit all_quiet();
    bit quiet;
    quiet = (home_requests.size() == 0) && (rsp_out.size() == 0) && (dat_out.size() == 0) &&
        (atom_pending.size() == 0) && (rd_pending.size() == 0) && (wb_queue.size() == 0);
    for (int idx = 0; idx < NumTrackers; idx++) begin
      if (trk_seq[idx] >= 0) begin
        quiet = 1'b0;
      end
    end
    return quiet;
  endfunction

  // Parked trackers as the home sees them
  // A free tracker whose four generations all wait for a late response, or
  // for the CompAck of a late grant, is parked. The design's count follows
  // a few cycles later, so it is compared once the set of parked trackers,
  // not only their number, has held still. One tracker parking as another
  // leaves keeps the number, but the design may see the two a cycle apart.
  localparam int unsigned ParkedSettleCycles = 8;

  int       parked_model = 0;
  int       parked_model_age = 0;
  trk_vec_t parked_model_vec = '0;
  trk_vec_t parked_now_vec;

  function automatic int model_parked_count();
    bit [NumGens-1:0] pending[NumTrackers];
    int               count;
    foreach (pending[idx]) begin
      pending[idx] = '0;
    end
    foreach (home_requests[position]) begin
      pending[home_requests[position].idx][home_requests[position].gen] = 1'b1;
    end
    foreach (rsp_out[position]) begin
      int tag;
      if (rsp_out[position].msg.opcode != RSP_CREDIT_GRANT) begin
        tag = int'(rsp_out[position].msg.txn_id);
        pending[tag%NumTrackers][tag/NumTrackers] = 1'b1;
      end
    end
    foreach (dat_out[position]) begin
      int tag;
      tag = int'(dat_out[position].line.header.txn_id);
      pending[tag%NumTrackers][tag/NumTrackers] = 1'b1;
    end
    foreach (open_acks[tag]) begin
      pending[tag%NumTrackers][tag/NumTrackers] = 1'b1;
    end
    count = 0;
    for (int idx = 0; idx < NumTrackers; idx++) begin
      parked_now_vec[idx] = (trk_seq[idx] < 0) && (&pending[idx]);
      if (parked_now_vec[idx]) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic void check_parked_count();
    int model;
    model = model_parked_count();
    if (parked_now_vec == parked_model_vec) begin
      parked_model_age++;
    end else begin
      parked_model_vec = parked_now_vec;
      parked_model_age = 0;
    end
    parked_model = model;
    if ((parked_model_age >= ParkedSettleCycles) && !link_reset && !link_drain) begin
      if (int'(trk_ras_parked_count) != parked_model) begin
        fail($sformatf(
             "parked count %0d, %0d trackers parked at the home", trk_ras_parked_count, parked_model
             ));
      end
      if (parked_model > 0) begin
        parked_compared++;
      end
    end
    if (int'(trk_ras_parked_count) > parked_max) begin
      parked_max = int'(trk_ras_parked_count);
    end
  endfunction

  // Lost lines at a link reset that does not wait for idle
  // A committed line whose write-back data the home has not taken, and that
  // no snoop is taking, must be reported lost, and so must a line whose
  // SnpRespData still waits for the link. Only committed lines may be.
  bit     lost_expected               [NumTrackers];
  bit     lost_allowed                [NumTrackers];
  bit     lost_reported               [NumTrackers];
  bit     supply_unsent               [NumTrackers];
  int     lost_seen = 0;
  int     lost_target = -1;
  int     lost_target_stream;
  int     lost_target_line;
  bit     lost_target_reported = 1'b0;
  longint idle_rise_cycle = -1;
  bit     link_closed = 1'b0;
  int     stale_dropped = 0;

  function automatic void expect_lost_lines();
    for (int idx = 0; idx < NumTrackers; idx++) begin
      int line;
      lost_expected[idx] = 1'b0;
      lost_allowed[idx]  = 1'b0;
      lost_reported[idx] = 1'b0;
      supply_unsent[idx] = 1'b0;
      if ((trk_seq[idx] < 0) || !shadow_committed[idx]) begin
        continue;
      end
      line = pieces[trk_seq[idx]].line;
      foreach (supply_queue[position]) begin
        if (supply_queue[position] == idx) begin
          supply_unsent[idx] = 1'b1;
        end
      end
      lost_allowed[idx] = 1'b1;
      lost_expected[idx] = supply_unsent[idx] ||
          (owner_bridge[line] && (owner_tag[line] % NumTrackers == idx) && !snoop_open[line] &&
           !(trk_lbuf_wb.valid && (trk_lbuf_wb.idx == trk_idx_t'(idx))));
    end
  endfunction

  // Pick a committed tracker whose SnpRespData waits for the held link
  function automatic void pick_supply_target();
    expect_lost_lines();
    for (int idx = 0; idx < NumTrackers; idx++) begin
      if (supply_unsent[idx] && (lost_target < 0)) begin
        lost_target = idx;
        lost_target_stream = pieces[trk_seq[idx]].stream;
        lost_target_line = pieces[trk_seq[idx]].line;
      end
    end
  endfunction

  function automatic int lost_total();
    int total;
    total = 0;
    for (int idx = 0; idx < NumTrackers; idx++) begin
      total += int'(lost_expected[idx]);
    end
    return total;
  endfunction

  always @(negedge clk) begin
    if (rst_n && trk_ras_error.valid && (trk_ras_error.code == ERR_LOST_LINE)) begin
      lost_seen++;
      lost_reported[trk_ras_error.idx] = 1'b1;
      if (!lost_allowed[trk_ras_error.idx]) begin
        fail($sformatf("tracker %0d reported lost without a committed line", trk_ras_error.idx));
      end

      // Check the stream and line of the target
      if (int'(trk_ras_error.idx) == lost_target) begin
        lost_target_reported = 1'b1;
        if (int'(trk_ras_error.stream) != lost_target_stream) begin
          fail($sformatf(
               "tracker %0d reported lost for stream %0d, expected %0d",
               lost_target,
               trk_ras_error.stream,
               lost_target_stream
               ));
        end
        if (trk_ras_error.line_addr != line_addr_of(lost_target_line)) begin
          fail($sformatf(
               "tracker %0d reported lost for another line than %0d", lost_target, lost_target_line
               ));
        end
      end
      if ((idle_rise_cycle >= 0) && (cycle > idle_rise_cycle + 3)) begin
        fail($sformatf(
             "tracker %0d reported lost after the trackers reported idle", trk_ras_error.idx));
      end
    end
  end

  // Requests that the home holds and could refuse
  // They are taken from each opcode in turn, so the RetryAcks of each step
  // meet different requests where the home holds several kinds.
  localparam int unsigned NumRefusable = 3;
  localparam req_opcode_e Refusable[NumRefusable] = '{
      REQ_MAKE_UNIQUE,
      REQ_READ_UNIQUE,
      REQ_READ_ONCE
  };

  int retry_reset_kinds;

  function automatic void find_held();
    home_request_t by_kind[NumRefusable][$];
    retry_reset_held.delete();
    retry_reset_kinds = 0;
    foreach (home_requests[position]) begin
      home_request_t request;
      request = home_requests[position];
      if ((trk_seq[request.idx] == request.seq) && (trk_req_gen[request.idx] == request.gen)) begin
        for (int kind = 0; kind < NumRefusable; kind++) begin
          if (request.opcode == Refusable[kind]) begin
            by_kind[kind].push_back(request);
          end
        end
      end
    end
    for (int kind = 0; kind < NumRefusable; kind++) begin
      if (by_kind[kind].size() != 0) begin
        retry_reset_kinds++;
      end
    end
    while (retry_reset_held.size() < home_requests.size()) begin
      int taken;
      taken = 0;
      for (int kind = 0; kind < NumRefusable; kind++) begin
        if (by_kind[kind].size() != 0) begin
          retry_reset_held.push_back(by_kind[kind].pop_front());
          taken++;
        end
      end
      if (taken == 0) begin
        break;
      end
    end
  endfunction

  // Send RetryAcks before, in and after a link reset
  // The home holds every request from the start, so no tracker owns a line
  // or waits for anything but its grant when the link is reset.
  task automatic retry_at_link_reset();
    longint deadline;
    int     position;
    $display("[%0d] home holds every request", cycle);
    home_hold = 1'b1;
    deadline  = cycle + 4000;
    find_held();
    while (((retry_reset_held.size() < 2 * RetryResetSteps) ||
            (retry_reset_kinds < NumRefusable)) && (cycle < deadline)) begin
      @(negedge clk);
      find_held();
    end
    if (retry_reset_held.size() < 2 * RetryResetSteps) begin
      fail($sformatf("only %0d requests held for the RetryAcks", retry_reset_held.size()));
      home_hold = 1'b0;
      return;
    end

    // Stop new requests and plan the RetryAcks two cycles ahead
    // The response driver reads the plan from the next falling edge on, so
    // no edge sees half of it.
    intake_enable = 1'b0;
    link_closed = 1'b1;
    position = 0;
    for (int step = 0; step < RetryResetSteps; step++) begin
      for (int slot = 0; slot < 2; slot++) begin
        home_request_t request;
        request = retry_reset_held[position];
        position++;
        retry_reset_target[step][slot] = request.idx;
        retry_reset_rsp[step][slot] = '0;
        retry_reset_rsp[step][slot].valid = 1'b1;
        retry_reset_rsp[step][slot].opcode = RSP_RETRY_ACK;
        retry_reset_rsp[step][slot].err = RESP_OK;
        retry_reset_rsp[step][slot].home = home_of(line_addr_of(request.line));
        retry_reset_rsp[step][slot].txn_id = txn_id_t'(tag_value(request.gen, request.idx));
        $display("[%0d] RetryAck %0d of step %0d for tracker %0d, %s of line %0d", cycle, slot,
                 step, request.idx, request.opcode.name(), request.line);
      end
    end
    retry_reset_base = cycle + 2;

    // Reset the link in the middle cycle
    while (cycle != retry_reset_base + RetryResetAt) begin
      @(negedge clk);
    end
    $display("[%0d] link reset with RetryAcks on both slots", cycle);
    link_reset = 1'b1;
    mesh_reset();
    @(negedge clk);
    link_reset = 1'b0;
    home_hold = 1'b0;

    // Go on with new lines, as after a drain
    epoch = 1;
    line_low = num_lines;
    foreach (history[line]) begin
      if (line < num_lines) begin
        history[line].delete();
      end
    end
    repeat (10) @(negedge clk);
    link_closed   = 1'b0;
    intake_enable = 1'b1;
  endtask

  // Check the RetryAck reports around the link reset
  // A RetryAck is reported in the cycle after it. The one before the reset
  // leaves its tracker waiting for a credit grant until the reset flushes
  // it, the one in the reset cycle is never reported, and the one after
  // finds no waiting tracker and is reported as unexpected. A flushed
  // tracker sends nothing again before it is freed.
  function automatic void retry_reset_observe();
    longint step;
    retry_reset_error_now = 1'b0;
    if (retry_reset_base < 0) begin
      return;
    end
    step = cycle - retry_reset_base;

    // Messages on the slots
    if ((step >= 0) && (step < RetryResetSteps)) begin
      if (link_trk_rsp != retry_reset_rsp[step]) begin
        fail($sformatf("RetryAcks of step %0d not on the response slots", step));
      end
      if (step <= RetryResetAt) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (trk_req_retry_wait[retry_reset_target[step][slot]]) begin
            fail($sformatf(
                 "tracker %0d waits for a credit grant before its RetryAck",
                 retry_reset_target[step][slot]
                 ));
          end
        end
      end
    end

    // Reports of the cycle before the reset
    if (step == RetryResetAt) begin
      for (int slot = 0; slot < 2; slot++) begin
        int idx;
        idx = retry_reset_target[0][slot];
        if (!trk_req_retry[slot].valid || (int'(trk_req_retry[slot].idx) != idx)) begin
          fail($sformatf("RetryAck to tracker %0d before the link reset not reported", idx));
        end else if (!trk_req_retry_wait[idx]) begin
          fail($sformatf("tracker %0d reported refused without waiting for a credit grant", idx));
        end else begin
          retry_reset_reported++;
        end
      end
    end

    // No report and no wait after the reset
    if ((step == RetryResetAt + 1) || (step == RetryResetAt + 2)) begin
      string sent_in;
      sent_in = "cycle after the link reset";
      if (step == RetryResetAt + 1) begin
        sent_in = "link-reset cycle";
      end
      for (int slot = 0; slot < 2; slot++) begin
        if (trk_req_retry[slot].valid) begin
          fail($sformatf(
               "RetryAck to tracker %0d reported for the %s", trk_req_retry[slot].idx, sent_in));
        end
      end
      if (trk_req_retry_wait != '0) begin
        fail($sformatf(
             "trackers %h wait for a credit grant after the link reset", trk_req_retry_wait));
      end
    end
    if (step == RetryResetAt + 1) begin
      for (int target = 0; target < RetryResetSteps; target++) begin
        for (int slot = 0; slot < 2; slot++) begin
          retry_reset_open[retry_reset_target[target][slot]] = 1'b1;
        end
      end
    end

    // The RetryAcks after the reset meet no waiting tracker
    if (step == RetryResetAt + 2) begin
      retry_reset_error_now = 1'b1;
      if (trk_link_protocol_error) begin
        retry_reset_errors++;
      end else begin
        fail("RetryAcks after the link reset not reported as unexpected");
      end
    end

    // Flushed trackers stay quiet until they are freed
    for (int slot = 0; slot < 2; slot++) begin
      if (req_trk_sent[slot].valid && retry_reset_open[req_trk_sent[slot].idx]) begin
        fail($sformatf(
             "tracker %0d sent %s again after the link reset flushed it",
             req_trk_sent[slot].idx,
             trk_req_opcode[req_trk_sent[slot].idx].name()
             ));
      end
    end
    for (int idx = 0; idx < NumTrackers; idx++) begin
      if (retry_reset_open[idx] && trk_req_retry_wait[idx]) begin
        fail($sformatf("flushed tracker %0d waits for a credit grant", idx));
      end
      if (retry_reset_open[idx] && trk_free_pulse[idx]) begin
        piece_t piece;
        piece = pieces[trk_seq[idx]];
        retry_reset_open[idx] = 1'b0;
        retry_reset_freed++;
        if (piece.performed || (piece.is_read && !(piece.read_returned && piece.read_error))) begin
          fail($sformatf("flushed tracker %0d freed with its piece not failed", idx));
        end
      end
    end
  endfunction

  // Clear the mesh side at link reset, as the drain and reset of the link do
  function automatic void mesh_reset();
    home_requests.delete();
    rsp_out.delete();
    dat_out.delete();
    snoop_out.delete();
    wb_queue.delete();
    data_queued.delete();
    open_acks.delete();
    grant_delivered.delete();
    grant_is_fill.delete();
    foreach (owner_bridge[line]) begin
      owner_bridge[line] = 1'b0;
      wait_ack[line] = 1'b0;
      wait_data_tag[line] = -1;
      wb_after_snoop[line] = -1;
      snoop_open[line] = 1'b0;
    end
    for (int home = 0; home < NumHomes; home++) begin
      retry_list[home].delete();
      grant_due[home].delete();
      kept_grants[home] = 0;
    end
    for (int stream = 0; stream < NumStreams; stream++) begin
      order_list[stream].delete();
      fenced[stream] = 1'b0;
    end
    for (int idx = 0; idx < NumTrackers; idx++) begin
      credited[idx] = 1'b0;
      shadow_doubt[idx] = 1'b1;
    end
    snoop_credits = SnoopQueueDepth;

    // Drop the snoop data still in the line buffer
    snoop_lines_held = 0;
    supply_queue.delete();
    snoop_data_hold = 1'b0;
  endfunction

  initial begin
    longint deadline;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "test_random";
    end
    void'($value$plusargs("TRACE=%d", trace_idx));
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    configure(test_name);
    $display("[0] %s seed %0d, %0d trackers, %0d pieces on %0d lines, grants %s", test_name, seed,
             NumTrackers, num_pieces, num_lines,
             late_grant ? "one cycle after the ready bits" : "in the cycle of the ready bits");

    memory = new[2 * num_lines];
    history = new[2 * num_lines];
    owner_bridge = new[2 * num_lines];
    owner_tag = new[2 * num_lines];
    wait_ack = new[2 * num_lines];
    wait_data_tag = new[2 * num_lines];
    wb_after_snoop = new[2 * num_lines];
    wait_ptl = new[2 * num_lines];
    snoop_open = new[2 * num_lines];
    snoop_sent_cycle = new[2 * num_lines];
    cpu_until = new[2 * num_lines];
    foreach (memory[line]) begin
      memory[line] = random_line();
      wait_data_tag[line] = -1;
      wb_after_snoop[line] = -1;
    end
    initial_memory = memory;
    for (int idx = 0; idx < NumTrackers; idx++) begin
      trk_seq[idx] = -1;
      shadow_clear(idx);
    end
    line_low = 0;
    line_span = num_lines;
    epoch = 0;
    snoop_credits = SnoopQueueDepth;
    snoop_serial = 0;
    intake_enable = 1'b1;

    link_drain = 1'b0;
    link_reset = 1'b0;
    ras_trk_timeout_base = 16'(timeout_base);
    axi_trk_wr_valid = 1'b0;
    axi_trk_rd_valid = 1'b0;
    order_trk_grant = '0;
    order_trk_unlisted_pulse = '0;
    order_trk_stream_busy = '0;
    req_trk_sent = '0;
    link_trk_rsp = '0;
    link_rx_dat_valid = 1'b0;
    link_snp_snoop = '0;
    atom_trk_written = '0;
    rd_trk_done = '0;

    // Clear the messages for the first cycle out of reset
    // They are chosen at a rising edge out of reset, which the link driver's
    // first falling edge comes before.
    next_rsp = '0;
    next_dat_valid = 1'b0;
    next_snoop = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // RetryAcks around a link reset
    if (retry_reset_test) begin
      retry_at_link_reset();
    end

    // Drain and reset the link in mid-traffic
    if (drain_test) begin
      if (drain_on_error) begin
        // Drain when the link reports the refused message, or when it would
        // report the parity error of a dropped CompDBIDResp
        while ((protocol_error_cycle < 0) && (write_back_drops == 0) &&
               (presented < num_pieces)) begin
          @(negedge clk);
        end
        if ((protocol_error_cycle < 0) && (write_back_drops == 0)) begin
          fail("no link error to start the drain");
        end
      end else begin
        wait (presented >= num_pieces / 2);
      end
      @(negedge clk);

      // Hold the link's snoop data until a supplied line waits for it
      if (drain_on_supply) begin
        $display("[%0d] snoop data held at the link", cycle);
        snoop_data_hold = 1'b1;
        deadline = cycle + 4000;
        pick_supply_target();
        while ((lost_target < 0) && (cycle < deadline)) begin
          @(negedge clk);
          pick_supply_target();
        end
        if (lost_target < 0) begin
          fail("no snoop took a committed line while the link held its data");
        end else begin
          $display("[%0d] tracker %0d supplied line %0d of stream %0d, data held", cycle,
                   lost_target, lost_target_line, lost_target_stream);
        end
      end else if (drain_on_ready) begin
        // Start the drain while a stream head is commit-ready
        deadline = cycle + 4000;
        while (!head_commit_ready() && (cycle < deadline)) begin
          @(negedge clk);
        end
        if (!head_commit_ready()) begin
          fail("no stream head commit-ready to start the drain");
        end
      end else if (drain_reset_delay != 0) begin
        // Start a drain that will time out while a committed line waits for
        // its write-back
        // Wait for several such lines, because one alone can finish its
        // write-back in the cycles before the reset.
        deadline = cycle + 4000;
        expect_lost_lines();
        while ((lost_total() < DrainLostLines) && (cycle < deadline)) begin
          @(negedge clk);
          expect_lost_lines();
        end
      end
      $display("[%0d] link drain", cycle);
      intake_enable = 1'b0;
      link_drain = 1'b1;
      if (drain_reset_delay != 0) begin
        // Reset before the drain ends, as the drain timeout does
        repeat (drain_reset_delay) @(negedge clk);
        expect_lost_lines();
        $display("[%0d] link reset before idle", cycle);
      end else begin
        deadline = cycle + 20000;
        while (!trk_link_idle && (cycle < deadline)) begin
          @(negedge clk);
        end
        if (!trk_link_idle) begin
          fail("link never became idle during the drain");
        end

        // Idle means that no tracker waits for the mesh or owes it a message
        if (home_requests.size() != 0 || rsp_out.size() != 0 || dat_out.size() != 0 ||
            open_acks.size() != 0) begin
          fail($sformatf(
               "idle with %0d requests, %0d responses, %0d data and %0d CompAcks owed",
               home_requests.size(),
               rsp_out.size(),
               dat_out.size(),
               open_acks.size()
               ));
        end
        foreach (wait_data_tag[line]) begin
          if (wait_data_tag[line] >= 0) begin
            fail($sformatf("idle while the home waits for the data of line %0d", line));
          end
        end

        // Expect the stranded line to be lost at the reset
        if (lost_target >= 0) begin
          expect_lost_lines();
        end
        $display("[%0d] link idle, link reset", cycle);
      end
      link_reset  = 1'b1;
      link_closed = 1'b1;
      mesh_reset();
      @(negedge clk);
      link_reset = 1'b0;
      link_drain = 1'b0;
      if ((drain_reset_delay != 0) || (lost_target >= 0)) begin
        int lost_count;
        int missing;
        // The lost-line flag rises after the reset and falls only once every
        // lost line is reported
        @(negedge clk);
        if (trk_link_lost_pending != (lost_total() != 0)) begin
          fail($sformatf(
               "lost-line flag %0d after the reset with %0d lost lines",
               trk_link_lost_pending,
               lost_total()
               ));
        end
        deadline = cycle + 2000;
        while (trk_link_lost_pending && (cycle < deadline)) begin
          @(negedge clk);
        end
        if (trk_link_lost_pending) begin
          fail("lost-line flag never fell after the link reset");
        end
        idle_rise_cycle = cycle;
        repeat (10) @(negedge clk);
        lost_count = 0;
        missing = 0;
        for (int idx = 0; idx < NumTrackers; idx++) begin
          lost_count += int'(lost_expected[idx]);
          if (lost_expected[idx] && !lost_reported[idx]) begin
            missing++;
            fail($sformatf("committed line of tracker %0d lost without a report", idx));
          end
        end
        $display(
            "[%0d] %0d lost lines reported, %0d expected at least, flag fell at %0d, %0d stale messages dropped",
            cycle, lost_seen, lost_count, idle_rise_cycle, stale_dropped);
        if (lost_count == 0) begin
          fail("no committed line was waiting for its write-back at the reset");
        end
        if ((lost_target >= 0) && !lost_target_reported) begin
          fail($sformatf("line of tracker %0d lost at the reset without a report", lost_target));
        end
      end
      epoch = 1;
      line_low = num_lines;
      foreach (history[line]) begin
        if (line < num_lines) begin
          history[line].delete();
        end
      end
      repeat (10) @(negedge clk);
      link_closed   = 1'b0;
      intake_enable = 1'b1;
    end

    // Run until every piece is done
    deadline = cycle + Watchdog;
    while (((presented < num_pieces) || !all_quiet()) && (cycle < deadline) && (errors < 20)) begin
      repeat (100) @(negedge clk);
      if (cycle % 5000 < 100) begin
        $display("[%0d] presented %0d, freed %0d, snoops %0d, errors %0d", cycle, presented,
                 frees_seen, snoops_sent, errors);
      end
    end
    if (cycle >= deadline) begin
      fail("watchdog expired");
    end
    repeat (50) @(negedge clk);
    final_checks();
    if (errors == 0) begin
      $display("PASS %s seed %0d", test_name, seed);
      $finish;
    end else begin
      $display("FAIL %s seed %0d, %0d errors", test_name, seed, errors);
      $fatal(1);
    end
  end

  // Cycle watchdog
  rim_tb_watchdog #(.Limit(WatchdogCycles)) u_watchdog (.clk(clk));

endmodule
