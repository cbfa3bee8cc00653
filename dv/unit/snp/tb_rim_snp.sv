// Snoop unit directed test

module tb_rim_snp;

  localparam longint unsigned WatchdogCycles = 64'd20_000;

  import rim_pkg::*;
  import rim_common_tb_pkg::*;

  localparam int unsigned AnswerBound = SnoopQueueDepth + 2;
  localparam int unsigned IdleLimit = 200;

  typedef enum int {
    ANSWER_RESP,
    ANSWER_DATA
  } answer_kind_e;

  typedef struct {
    answer_kind_e kind;
    trk_idx_t     idx;
    home_t        home;
    int unsigned  sent_cycle;
  } expected_answer_t;

  logic                  clk;
  logic                  rst_n;

  // Ports
  snp_msg_t              link_snp_snoop;
  logic                  snp_link_snoop_credit;
  logic                  trk_snp_lookup_valid;
  line_addr_t            trk_snp_lookup_line;
  logic                  snp_trk_lookup_hit;
  trk_idx_t              snp_trk_lookup_tail;
  logic                  trk_alloc_valid;
  alloc_t                trk_alloc;
  trk_vec_t              trk_snp_chained;
  trk_vec_t              trk_free_pulse;
  trk_vec_t              snp_trk_snoop_lock;
  snoop_hit_t            snp_trk_snoop;
  snoop_decision_t       trk_snp_decision;
  trk_ref_t              snp_trk_supply_done;
  trk_vec_t              snp_trk_escalate;
  trk_idx_t        [1:0] req_snp_addr_idx;
  line_addr_t      [1:0] snp_req_line_addr;
  rsp_msg_t              snp_link_resp;
  logic                  link_snp_resp_ready;
  lbuf_dat_read_t        snp_lbuf_read;
  logic                  lbuf_link_snp_valid;
  logic                  link_lbuf_snp_ready;
  logic                  snp_link_idle;
  logic                  link_reset;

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
      .snp_link_idle        (snp_link_idle),
      .link_reset           (link_reset)
  );

  // Clock and cycle count
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Tracker model
  // The testbench plays rim_trk. It keeps each tracker's line, its place in
  // the chain of its line and the decision it gives to a snoop.
  bit            model_active  [NumTrackers];
  line_addr_t    model_line    [NumTrackers];
  bit            model_chained [NumTrackers];
  int            model_ahead   [NumTrackers];
  snoop_result_e model_decision[NumTrackers];
  int unsigned   model_losses  [NumTrackers];

  // Find the unchained holder of a line
  function automatic int model_holder(line_addr_t line);
    for (int trk = 0; trk < NumTrackers; trk++) begin
      if (model_active[trk] && !model_chained[trk] && model_line[trk] == line) begin
        return trk;
      end
    end
    return -1;
  endfunction

  // Find the youngest tracker on a line
  function automatic int model_tail(line_addr_t line);
    for (int trk = 0; trk < NumTrackers; trk++) begin
      if (model_active[trk] && model_line[trk] == line) begin
        bit has_follower = 1'b0;
        for (int other = 0; other < NumTrackers; other++) begin
          if (model_active[other] && model_chained[other] && model_ahead[other] == trk) begin
            has_follower = 1'b1;
          end
        end
        if (!has_follower) begin
          return trk;
        end
      end
    end
    return -1;
  endfunction

  always_comb begin
    for (int trk = 0; trk < NumTrackers; trk++) begin
      trk_snp_chained[trk] = model_active[trk] && model_chained[trk];
    end
  end

  // Snoop answers expected, by transaction id
  expected_answer_t expected        [txn_id_t];
  int unsigned      snoops_sent;
  int unsigned      answers_seen;
  int unsigned      credits_seen;
  int unsigned      decisions_given;

  // Decision responder
  // A decision follows each presented hit by one cycle, as rim_trk gives it.
  // Every hit must have been locked in the cycle before.
  trk_vec_t         lock_last;
  int unsigned      locks_seen = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_snp_decision <= '0;
      lock_last <= '0;
    end else begin
      lock_last <= link_reset ? '0 : snp_trk_snoop_lock;
      if ((snp_trk_snoop_lock != '0) && !link_reset) begin
        locks_seen++;
      end
      if (snp_trk_snoop.valid) begin
        rim_check::check(
            lock_last == (trk_vec_t'(1) << snp_trk_snoop.idx), $sformatf(
            "snoop hit on tracker %0d, lock of the cycle before %h", snp_trk_snoop.idx, lock_last));
      end else begin
        rim_check::check(lock_last == '0, $sformatf(
                         "lock %h without a snoop hit in the next cycle", lock_last));
      end
      trk_snp_decision.valid <= snp_trk_snoop.valid;
      trk_snp_decision.idx <= snp_trk_snoop.idx;
      trk_snp_decision.result <= model_decision[snp_trk_snoop.idx];
      if (snp_trk_snoop.valid) begin
        decisions_given++;
        rim_check::check(expected.exists(snp_trk_snoop.txn_id), $sformatf(
                         "snoop hit for unknown txn_id %0d", snp_trk_snoop.txn_id));
        if (expected.exists(snp_trk_snoop.txn_id)) begin
          rim_check::check(expected[snp_trk_snoop.txn_id].idx == snp_trk_snoop.idx, $sformatf(
                           "snoop txn %0d hit tracker %0d, expected %0d",
                           snp_trk_snoop.txn_id,
                           snp_trk_snoop.idx,
                           expected[snp_trk_snoop.txn_id].idx
                           ));
          rim_check::check(expected[snp_trk_snoop.txn_id].home == snp_trk_snoop.home,
                           "snoop hit carries a wrong home");
        end
        if (model_decision[snp_trk_snoop.idx] == SNOOP_RELEASE) begin
          model_losses[snp_trk_snoop.idx]++;
        end
      end
    end
  end

  // Answer monitor
  always @(posedge clk) begin
    if (rst_n && !link_reset) begin
      if (snp_link_resp.valid && link_snp_resp_ready) begin
        answers_seen++;
        if (!expected.exists(snp_link_resp.txn_id)) begin
          rim_check::check(1'b0, $sformatf("SnpResp for unknown txn_id %0d", snp_link_resp.txn_id));
        end else begin
          rim_check::check(expected[snp_link_resp.txn_id].kind == ANSWER_RESP, $sformatf(
                           "txn %0d answered with SnpResp, data expected", snp_link_resp.txn_id));
          rim_check::check(snp_link_resp.opcode == RSP_SNP_RESP && snp_link_resp.err == RESP_OK,
                           "SnpResp opcode or error field wrong");
          rim_check::check(snp_link_resp.home == expected[snp_link_resp.txn_id].home,
                           "SnpResp home wrong");
          expected.delete(snp_link_resp.txn_id);
        end
      end
      if (snp_lbuf_read.valid) begin
        answers_seen++;
        if (!expected.exists(snp_lbuf_read.header.txn_id)) begin
          rim_check::check(1'b0, $sformatf(
                           "row read for unknown txn_id %0d", snp_lbuf_read.header.txn_id));
        end else begin
          rim_check::check(
              expected[snp_lbuf_read.header.txn_id].kind == ANSWER_DATA, $sformatf(
              "txn %0d answered with data, SnpResp expected", snp_lbuf_read.header.txn_id));
          rim_check::check(snp_lbuf_read.idx == expected[snp_lbuf_read.header.txn_id].idx,
                           "row read names a wrong tracker");
          rim_check::check(
              snp_lbuf_read.header.opcode == DAT_SNP_RESP_DATA &&
                           snp_lbuf_read.header.home == expected[snp_lbuf_read.header.txn_id].home,
              "row read header wrong");
          rim_check::check(cycle - expected[snp_lbuf_read.header.txn_id].sent_cycle <= AnswerBound,
                           "data snoop answered late");
          expected.delete(snp_lbuf_read.header.txn_id);
        end
      end
      if (snp_link_snoop_credit) begin
        credits_seen++;
      end
    end
  end

  // Line buffer stand-in
  // Each row read becomes a SnpRespData line two cycles later, and the link
  // takes the oldest line on about two cycles in three, or never while the
  // test holds it stalled.
  int unsigned snoop_lines_q;
  logic        snoop_read_d1_q;
  logic        snoop_read_d2_q;
  bit          link_stalled;

  assign lbuf_link_snp_valid = (snoop_lines_q != 0);

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      snoop_lines_q       <= 0;
      snoop_read_d1_q     <= 1'b0;
      snoop_read_d2_q     <= 1'b0;
      link_lbuf_snp_ready <= 1'b0;
    end else begin
      snoop_read_d1_q <= snp_lbuf_read.valid;
      snoop_read_d2_q <= snoop_read_d1_q;
      snoop_lines_q       <= snoop_lines_q + int'(snoop_read_d2_q) -
                             int'(lbuf_link_snp_valid && link_lbuf_snp_ready);
      link_lbuf_snp_ready <= !link_stalled && ($urandom_range(2) != 0);
    end
  end

  // Supply done follows the link taking the line
  // Lines leave in the order of their row reads, so the model keeps the
  // supplying trackers in that order and expects each one the cycle after the
  // link takes its line.
  trk_idx_t    supply_model[$];
  trk_ref_t    supply_expected_q;
  int unsigned supplies_done;

  always @(posedge clk) begin
    if (rst_n && !link_reset) begin
      if (supply_expected_q.valid || snp_trk_supply_done.valid) begin
        rim_check::check(snp_trk_supply_done == supply_expected_q, $sformatf(
                         "supply done %0b for tracker %0d, model %0b for tracker %0d",
                         snp_trk_supply_done.valid,
                         snp_trk_supply_done.idx,
                         supply_expected_q.valid,
                         supply_expected_q.idx
                         ));
      end
      if (snp_trk_supply_done.valid) begin
        supplies_done++;
      end
    end
    if (!rst_n || link_reset) begin
      supply_model.delete();
      supply_expected_q <= '0;
    end else begin
      supply_expected_q <= '0;
      if (lbuf_link_snp_valid && link_lbuf_snp_ready) begin
        rim_check::check(supply_model.size() != 0, "link took a line that no row read produced");
        if (supply_model.size() != 0) begin
          supply_expected_q <= '{valid: 1'b1, idx: supply_model.pop_front()};
        end
      end
      if (snp_lbuf_read.valid) begin
        supply_model.push_back(snp_lbuf_read.idx);
      end
    end
  end

  // Snoops not yet answered
  // A snoop is open from the cycle it is offered to the unit until the link
  // takes its SnpResp or its SnpRespData line. The link's drain waits while
  // any is open.
  int unsigned snoops_open;
  int unsigned busy_cycles;

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      snoops_open <= 0;
    end else begin
      rim_check::check(snp_link_idle == (snoops_open == 0 && !link_snp_snoop.valid), $sformatf(
                       "cycle %0d: snp_link_idle %0b with %0d snoops open and %0b offered",
                       cycle,
                       snp_link_idle,
                       snoops_open,
                       link_snp_snoop.valid
                       ));
      if (!snp_link_idle) busy_cycles++;
      snoops_open <= snoops_open + int'(link_snp_snoop.valid) -
          int'(snp_link_resp.valid && link_snp_resp_ready) -
          int'(lbuf_link_snp_valid && link_lbuf_snp_ready);
    end
  end

  // Stimulus helpers
  task automatic idle(int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic allocate(trk_idx_t idx, line_addr_t line);
    int tail;
    tail = model_tail(line);
    trk_snp_lookup_valid = 1'b1;
    trk_snp_lookup_line = line;
    #1;
    rim_check::check(snp_trk_lookup_hit == (tail >= 0), $sformatf(
                     "lookup of line %0h: hit %0b, model tail %0d", line, snp_trk_lookup_hit, tail
                     ));
    if (tail >= 0) begin
      rim_check::check(snp_trk_lookup_tail == trk_idx_t'(tail), $sformatf(
                       "lookup of line %0h: tail %0d, model %0d", line, snp_trk_lookup_tail, tail));
    end
    trk_alloc_valid = 1'b1;
    trk_alloc = '0;
    trk_alloc.idx = idx;
    trk_alloc.line_addr = line;
    trk_alloc.kind = KIND_WRITE_FULL;
    trk_alloc.chained = (tail >= 0);
    @(posedge clk);
    #1;
    model_active[idx] = 1'b1;
    model_line[idx] = line;
    model_chained[idx] = (tail >= 0);
    model_ahead[idx] = tail;
    model_losses[idx] = 0;
    trk_snp_lookup_valid = 1'b0;
    trk_alloc_valid = 1'b0;
  endtask

  // Free a tracker and unchain its follower
  task automatic free_tracker(trk_idx_t idx);
    trk_free_pulse = '0;
    trk_free_pulse[idx] = 1'b1;
    @(posedge clk);
    #1;
    trk_free_pulse = '0;
    model_active[idx] = 1'b0;
    for (int trk = 0; trk < NumTrackers; trk++) begin
      if (model_active[trk] && model_chained[trk] && model_ahead[trk] == int'(idx)) begin
        model_chained[trk] = 1'b0;
        model_ahead[trk]   = -1;
      end
    end
  endtask

  txn_id_t next_txn_id;

  // Send one snoop and record its expected answer
  task automatic snoop(line_addr_t line);
    int holder;
    expected_answer_t answer;
    holder = model_holder(line);
    answer.home = home_t'(line[HomeWidth-1:0] ^ 3'd5);
    answer.sent_cycle = cycle;
    if (holder < 0) begin
      answer.kind = ANSWER_RESP;
      answer.idx  = '0;
    end else begin
      answer.idx = trk_idx_t'(holder);
      answer.kind = (model_decision[holder] == SNOOP_SUPPLY ||
                     model_decision[holder] == SNOOP_SUPPLY_WB_SENT) ? ANSWER_DATA : ANSWER_RESP;
    end
    expected[next_txn_id] = answer;
    link_snp_snoop = '{
        valid: 1'b1,
        opcode: SNP_UNIQUE,
        home: answer.home,
        txn_id: next_txn_id,
        line_addr: line
    };
    next_txn_id++;
    snoops_sent++;
    @(posedge clk);
    #1;
    link_snp_snoop = '0;
  endtask

  // Wait for every snoop to be answered and credited
  task automatic settle(string step);
    int unsigned waited = 0;
    while ((expected.size() != 0 || credits_seen != snoops_sent) && waited < IdleLimit) begin
      idle(1);
      waited++;
    end
    rim_check::check(expected.size() == 0, $sformatf(
                     "%s: %0d snoops unanswered", step, expected.size()));
    rim_check::check(credits_seen == snoops_sent, $sformatf(
                     "%s: %0d credits for %0d snoops", step, credits_seen, snoops_sent));
    $display("[%0d] %s done: %0d snoops, %0d answers, %0d credits", cycle, step, snoops_sent,
             answers_seen, credits_seen);
  endtask

  // Test sequence
  localparam line_addr_t LineA = 42'h0_1234_5678;
  localparam line_addr_t LineB = 42'h0_1234_5679;
  localparam line_addr_t LineC = 42'h3_0000_0040;
  localparam line_addr_t LineD = 42'h2_AAAA_0001;

  localparam trk_idx_t TrkFirst = trk_idx_t'(5);
  localparam trk_idx_t TrkSecond = trk_idx_t'(9);
  localparam trk_idx_t TrkThird = trk_idx_t'(12);
  localparam trk_idx_t TrkOther = trk_idx_t'(3);
  localparam trk_idx_t TrkLast = trk_idx_t'(NumTrackers - 1);

  initial begin
    rim_random random;
    random = new(64'd11);

    rst_n = 1'b0;
    link_snp_snoop = '0;
    trk_snp_lookup_valid = 1'b0;
    trk_snp_lookup_line = '0;
    trk_alloc_valid = 1'b0;
    trk_alloc = '0;
    trk_free_pulse = '0;
    req_snp_addr_idx = '0;
    link_snp_resp_ready = 1'b1;
    link_reset = 1'b0;
    link_stalled = 1'b0;
    supplies_done = 0;
    busy_cycles = 0;
    next_txn_id = '0;
    for (int trk = 0; trk < NumTrackers; trk++) begin
      model_active[trk] = 1'b0;
      model_chained[trk] = 1'b0;
      model_ahead[trk] = -1;
      model_decision[trk] = SNOOP_NOT_HELD;
      model_losses[trk] = 0;
    end
    idle(3);
    rst_n = 1'b1;
    idle(2);

    // Chains on one line
    $display("[%0d] step: chains on one line", cycle);
    allocate(TrkFirst, LineA);
    allocate(TrkSecond, LineA);
    allocate(TrkThird, LineA);
    allocate(TrkOther, LineB);
    allocate(TrkLast, LineD);
    idle(1);

    // Address read port
    req_snp_addr_idx[0] = TrkThird;
    req_snp_addr_idx[1] = TrkLast;
    #1;
    rim_check::check(snp_req_line_addr[0] == LineA && snp_req_line_addr[1] == LineD,
                     "line address read port");

    // Snoop answers of each kind
    $display("[%0d] step: snoop answers", cycle);
    model_decision[TrkFirst] = SNOOP_RELEASE;
    model_decision[TrkOther] = SNOOP_SUPPLY;
    model_decision[TrkLast]  = SNOOP_SUPPLY_WB_SENT;
    snoop(LineA);
    snoop(LineB);
    snoop(LineC);
    snoop(LineD);
    settle("snoop answers");

    // A supplied line held back by the link
    // The tracker must not be reported done while its SnpRespData waits, or
    // the next tracker on the line could request it ahead of that data.
    $display("[%0d] step: supply held by a stalled link", cycle);
    begin
      int unsigned done_before;
      link_stalled = 1'b1;
      done_before  = supplies_done;
      snoop(LineB);
      idle(20);
      rim_check::check(expected.size() == 0, "supplied snoop not answered with a row read");
      rim_check::check(supplies_done == done_before,
                       "supply reported while its SnpRespData waits for the link");
      rim_check::check(credits_seen + 1 == snoops_sent,
                       "SNP credit returned before the SnpRespData left");
      rim_check::check(!snp_link_idle, "idle while a SnpRespData waits for the link");
      link_stalled = 1'b0;
      settle("supply held by a stalled link");
      idle(2);
      rim_check::check(supplies_done == done_before + 1,
                       "supply not reported once the link took the SnpRespData");
    end

    // The head of a chain leaves and its follower holds the line
    $display("[%0d] step: chain head freed", cycle);
    free_tracker(TrkFirst);
    model_decision[TrkSecond] = SNOOP_NOT_HELD;
    snoop(LineA);
    settle("chain head freed");

    // A tail freed in the lookup cycle is no tail
    $display("[%0d] step: tail freed during lookup", cycle);
    free_tracker(TrkSecond);
    trk_snp_lookup_valid = 1'b1;
    trk_snp_lookup_line  = LineA;
    #1;
    rim_check::check(snp_trk_lookup_hit == 1'b1 && snp_trk_lookup_tail == TrkThird,
                     "lookup of the last tracker on a line");
    trk_free_pulse[TrkThird] = 1'b1;
    #1;
    rim_check::check(snp_trk_lookup_hit == 1'b0, "tail freed in the lookup cycle still hits");
    trk_free_pulse = '0;
    trk_snp_lookup_valid = 1'b0;
    free_tracker(TrkThird);

    // Losses up to escalation, then reallocation
    $display("[%0d] step: losses and escalation", cycle);
    allocate(TrkFirst, LineC);
    model_decision[TrkFirst] = SNOOP_RELEASE;
    for (int loss = 0; loss < int'(LossEscalateCount); loss++) begin
      rim_check::check(snp_trk_escalate[TrkFirst] == 1'b0, $sformatf(
                       "escalated after %0d losses", loss));
      snoop(LineC);
      idle(4);
    end
    settle("losses");
    rim_check::check(snp_trk_escalate[TrkFirst] == 1'b1, "not escalated after the fourth loss");
    rim_check::check(model_losses[TrkFirst] == LossEscalateCount, "loss count of the test");
    free_tracker(TrkFirst);
    allocate(TrkFirst, LineA);
    idle(1);
    rim_check::check(snp_trk_escalate[TrkFirst] == 1'b0, "escalation kept after reallocation");

    // Four snoops back to back against a stalled response port
    $display("[%0d] step: full queue under backpressure", cycle);
    model_decision[TrkFirst] = SNOOP_NOT_HELD;
    link_snp_resp_ready = 1'b0;
    snoop(LineA);
    snoop(LineB);
    snoop(LineA);
    snoop(LineC);
    idle(12);
    rim_check::check(credits_seen + 3 == snoops_sent,
                     "credits returned for SnpResps that were not taken");
    rim_check::check(!snp_link_idle, "idle while SnpResps wait for the link");
    link_snp_resp_ready = 1'b1;
    settle("backpressure");

    // Random snoops with a random response port
    $display("[%0d] step: random snoops", cycle);
    for (int step = 0; step < 400; step++) begin
      line_addr_t pick;
      case (random.below(
          4
      ))
        0: pick = LineA;
        1: pick = LineB;
        2: pick = LineD;
        default: pick = LineC;
      endcase
      link_snp_resp_ready = random.chance(70);
      if (snoops_sent - credits_seen < SnoopQueueDepth && random.chance(60)) begin
        snoop(pick);
      end else begin
        idle(1);
      end
    end
    link_snp_resp_ready = 1'b1;
    settle("random snoops");

    // Link reset clears the CAM and the queue
    $display("[%0d] step: link reset", cycle);
    snoop(LineA);
    link_reset = 1'b1;
    idle(1);
    link_reset = 1'b0;
    expected.delete();
    snoops_sent  = 0;
    credits_seen = 0;
    for (int trk = 0; trk < NumTrackers; trk++) begin
      model_active[trk]  = 1'b0;
      model_chained[trk] = 1'b0;
    end
    idle(5);
    rim_check::check(credits_seen == 0, "credit returned after link reset");
    trk_snp_lookup_valid = 1'b1;
    trk_snp_lookup_line  = LineB;
    #1;
    rim_check::check(snp_trk_lookup_hit == 1'b0, "CAM entry survived link reset");
    trk_snp_lookup_valid = 1'b0;
    snoop(LineB);
    settle("link reset");

    idle(2);
    rim_check::check(snp_link_idle, "not idle with every snoop answered");
    $display("[%0d] %0d decisions given, %0d cycles with snoops open, %0d locks", cycle,
             decisions_given, busy_cycles, locks_seen);
    rim_check::check(locks_seen == decisions_given, $sformatf(
                     "%0d locks for %0d decisions", locks_seen, decisions_given));
    rim_check::finish("tb_rim_snp");
  end

  // Watchdog
  initial begin
    #2000000;
    $fatal(1, "tb_rim_snp: timeout");
  end

  // Cycle watchdog
  rim_tb_watchdog #(.Limit(WatchdogCycles)) u_watchdog (.clk(clk));

endmodule
