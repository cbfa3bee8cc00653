// Request issue unit test

module tb_rim_req;

  localparam longint unsigned WatchdogCycles = 64'd200_000;

  import rim_pkg::*;
  import rim_common_tb_pkg::*;

  // Bounds the checks allow
  // A tracker that has just left retry wait may still sit in its list until
  // it is taken out, which takes up to one cycle per stale tracker.
  localparam int unsigned BlockWindow = NumTrackers + 8;
  localparam int unsigned FairBound = 2 * NumTrackers;
  localparam int unsigned GrantBound = 2 * NumTrackers + 4 * NumHomes;

  // Phase length
  // The Large build runs its random phases for half as many cycles, because
  // four times the trackers share the same two REQ slots and it sends about
  // as many requests in that time.
  localparam int unsigned CycleDivisor = (NumTrackers > 64) ? 2 : 1;

  typedef enum int {
    TRACKER_FREE,
    TRACKER_WANT,
    TRACKER_OUT,
    TRACKER_RETRY
  } tracker_state_e;

  // Traffic settings of one phase
  typedef struct {
    string       name;
    int unsigned cycles;
    int unsigned want_percent;
    int unsigned priority_percent;
    int unsigned retry_percent;
    int unsigned grant_percent;
    int unsigned ready_percent;
    int unsigned timeout_permille;
    int unsigned mass_timeout_period;
    int unsigned withdraw_permille;
    bit          drain;
    bit          reset_midway;
  } phase_t;

  logic                          clk;
  logic                          rst_n;

  // Ports
  trk_vec_t                      trk_req_want;
  req_opcode_e [NumTrackers-1:0] trk_req_opcode;
  trk_vec_t                      trk_req_priority;
  trk_vec_t                      trk_req_retry_wait;
  gen_t        [NumTrackers-1:0] trk_req_gen;
  trk_ref_t    [            1:0] req_trk_sent;
  trk_ref_t    [            1:0] trk_req_retry;
  trk_idx_t    [            1:0] req_snp_addr_idx;
  line_addr_t  [            1:0] snp_req_line_addr;
  rsp_msg_t    [            1:0] link_req_grant;
  logic                          req_link_valid;
  logic                          link_req_ready;
  req_msg_t    [            1:0] req_link_msg;
  logic                          link_drain;
  logic                          link_reset;

  rim_req u_req (
      .clk               (clk),
      .rst_n             (rst_n),
      .trk_req_want      (trk_req_want),
      .trk_req_opcode    (trk_req_opcode),
      .trk_req_priority  (trk_req_priority),
      .trk_req_retry_wait(trk_req_retry_wait),
      .trk_req_gen       (trk_req_gen),
      .req_trk_sent      (req_trk_sent),
      .trk_req_retry     (trk_req_retry),
      .req_snp_addr_idx  (req_snp_addr_idx),
      .snp_req_line_addr (snp_req_line_addr),
      .link_req_grant    (link_req_grant),
      .req_link_valid    (req_link_valid),
      .link_req_ready    (link_req_ready),
      .req_link_msg      (req_link_msg),
      .link_drain        (link_drain),
      .link_reset        (link_reset)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Tracker side, played by the testbench
  tracker_state_e state           [NumTrackers];
  line_addr_t     line            [NumTrackers];
  req_opcode_e    opcode          [NumTrackers];
  bit             priority_bit    [NumTrackers];
  gen_t           gen             [NumTrackers];
  bit             sent_credited   [NumTrackers];
  int             response_due    [NumTrackers];
  int             left_cycle      [NumTrackers];
  int unsigned    wait_count      [NumTrackers];
  int             last_sent       [NumTrackers];

  // Candidates of the previous cycle
  // The unit picks a flit one cycle before it sends it, so a tracker counts
  // for the selection rules once it has been a candidate for two cycles.
  bit             candidate_before[NumTrackers];
  bit             active_before   [NumTrackers];
  bit             sent_before     [NumTrackers];
  bit             reset_before;

  // Line address read port, as rim_snp serves it
  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      snp_req_line_addr[slot] = line[req_snp_addr_idx[slot]];
    end
  end

  // Home of a line
  // The fourteen 3-bit groups of the line address are folded together, as
  // the specification defines the home hash.
  function automatic home_t line_home(line_addr_t address);
    home_t home = '0;
    for (int group = 0; group < LineAddrWidth / 3; group++) begin
      home = home ^ home_t'(address >> (3 * group));
    end
    return home;
  endfunction

  // Requests a home may refuse
  function automatic bit refusable(req_opcode_e request);
    return request inside {REQ_READ_ONCE, REQ_READ_UNIQUE, REQ_MAKE_UNIQUE, REQ_WRITE_PTL};
  endfunction

  // Reference model of retries and kept grants
  // Each home keeps its refused trackers in RetryAck order and a count of
  // grants that no tracker has used yet. In the bridge a RetryAck reaches the
  // unit one cycle after the CreditGrant of the same RSP flit, through the
  // answer register of rim_trk. The unit holds each grant for one cycle to
  // line the two up, so the model counts a grant one cycle after its input.
  int                model_queue        [   NumHomes] [$];
  int unsigned       model_kept         [   NumHomes];
  rsp_msg_t    [1:0] model_grant_q;
  int unsigned       home_owed          [   NumHomes];
  int unsigned       grant_wait         [   NumHomes];

  // Inputs planned for the next cycle
  // A refusal chosen at random is reported one cycle after it is chosen,
  // while its grant may be planned at once, as the same RSP flit would give.
  trk_ref_t    [1:0] plan_retry;
  trk_ref_t    [1:0] next_retry;
  bit                refusing           [NumTrackers];
  rsp_msg_t    [1:0] plan_grant;
  logic              plan_ready;
  logic              plan_drain;
  logic              plan_reset;

  // Statistics
  int                cycle;
  int unsigned       stat_sent;
  int unsigned       stat_head_credited;
  int unsigned       stat_new_credited;
  int unsigned       stat_retries;
  int unsigned       stat_grants;
  int unsigned       stat_timeouts;
  int unsigned       stat_late_grants;

  rim_random         random;
  bit                random_mode;
  phase_t            phase;

  bit                reset_request;

  function automatic bit drain_allowed(req_opcode_e request);
    return request == REQ_WRITE_BACK_FULL || request == REQ_EVICT;
  endfunction

  // Check one cycle against the model
  // Called in the middle of the cycle, so the inputs and the unit's offer are
  // settled and the model still holds the state at the start of the cycle.
  task automatic check_cycle();
    bit          waiter_start  [   NumHomes];
    bit          arriving      [   NumHomes];
    int unsigned kept_now      [   NumHomes];
    bit          candidate     [NumTrackers];
    bit          sent          [NumTrackers];
    bit          home_sent     [   NumHomes];
    bit          settled       [NumTrackers];
    bit          active        [NumTrackers];
    int unsigned settled_count;
    int unsigned lost_count;
    int unsigned sent_count;
    bit          normal_sent;

    for (int home = 0; home < NumHomes; home++) begin
      waiter_start[home] = (model_queue[home].size() != 0);
      kept_now[home] = model_kept[home];
      home_sent[home] = 1'b0;
      arriving[home] = 1'b0;
    end

    // Refusals reported in this cycle already hold kept grants back
    for (int slot = 0; slot < 2; slot++) begin
      if (trk_req_retry[slot].valid) begin
        arriving[line_home(line[trk_req_retry[slot].idx])] = 1'b1;
      end
    end

    // Trackers the unit must consider
    settled_count = 0;
    lost_count = 0;
    for (int trk = 0; trk < NumTrackers; trk++) begin
      candidate[trk] = state[trk] == TRACKER_WANT && (!link_drain || drain_allowed(opcode[trk])) &&
          (left_cycle[trk] + int'(BlockWindow) < cycle);
      settled[trk] = candidate[trk] && candidate_before[trk] && !reset_before;
      active[trk] = state[trk] == TRACKER_WANT || state[trk] == TRACKER_RETRY;
      sent[trk] = 1'b0;
      if (settled[trk]) begin
        settled_count++;
      end

      // Count picks that may have dropped out since the last cycle
      if (active_before[trk] && !sent_before[trk] && !candidate[trk] &&
          state[trk] != TRACKER_RETRY) begin
        lost_count++;
      end
    end

    // Sent requests
    sent_count  = 0;
    normal_sent = 1'b0;
    if (req_link_valid) begin
      rim_check::check(link_req_ready === 1'b1 && !link_reset, "REQ flit offered without a credit");
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (!(req_link_valid && req_link_msg[slot].valid)) begin
        rim_check::check(!req_trk_sent[slot].valid, $sformatf(
                         "slot %0d reported sent without a flit", slot));
      end else begin
        int       trk;
        home_t    home;
        req_msg_t message;
        message = req_link_msg[slot];
        trk = int'(req_trk_sent[slot].idx);
        home = line_home(line[trk]);
        rim_check::check(req_trk_sent[slot].valid, $sformatf("slot %0d sent but not reported", slot
                         ));
        rim_check::check(
            message.opcode == opcode[trk] && message.line_addr == line[trk] &&
                         message.home == home &&
                         message.txn_id == TxnIdWidth'({gen[trk], trk_idx_t'(trk)}),
            $sformatf(
            "tracker %0d message %0d %0h %0d %0h, model %0d %0h %0d %0h",
            trk,
            message.opcode,
            message.line_addr,
            message.home,
            message.txn_id,
            opcode[trk],
            line[trk],
            home,
            {
              gen[trk], trk_idx_t'(trk)
            }
            ));
        rim_check::check(!sent[trk], $sformatf("tracker %0d sent twice in one flit", trk));
        sent[trk] = 1'b1;
        sent_count++;
        stat_sent++;

        if (state[trk] == TRACKER_RETRY) begin
          // Credited resend goes to the oldest refused tracker of the home
          int position;
          position = -1;
          for (int entry = 0; entry < model_queue[home].size(); entry++) begin
            if (position < 0 && state[model_queue[home][entry]] == TRACKER_RETRY) begin
              position = entry;
            end
          end
          rim_check::check(message.credited, $sformatf("resend of tracker %0d not credited", trk));
          rim_check::check(position >= 0 && model_queue[home][position] == trk, $sformatf(
                           "home %0d granted tracker %0d ahead of an older one", home, trk));
          rim_check::check(kept_now[home] != 0, $sformatf("tracker %0d resent without a grant", trk
                           ));
          if (kept_now[home] != 0) begin
            kept_now[home]--;
            model_kept[home]--;
          end
          for (int entry = 0; entry < model_queue[home].size(); entry++) begin
            if (model_queue[home][entry] == trk) begin
              model_queue[home].delete(entry);
              break;
            end
          end
          home_sent[home] = 1'b1;
          stat_head_credited++;
        end else if (state[trk] == TRACKER_WANT) begin
          // A new request the home may refuse spends a kept grant only with nobody
          // waiting and no refusal on its way
          bit expect_credited;
          expect_credited = kept_now[home] != 0 && !waiter_start[home] && !arriving[home] &&
              refusable(opcode[trk]);
          rim_check::check(message.credited == expect_credited, $sformatf(
                           "new request of tracker %0d credited %0b, model %0b",
                           trk,
                           message.credited,
                           expect_credited
                           ));
          rim_check::check(!link_drain || drain_allowed(opcode[trk]), $sformatf(
                           "tracker %0d sent opcode %0d during a drain", trk, opcode[trk]));
          if (message.credited && kept_now[home] != 0) begin
            kept_now[home]--;
            model_kept[home]--;
            stat_new_credited++;
          end
          if (!priority_bit[trk]) begin
            normal_sent = 1'b1;
          end
        end else begin
          rim_check::check(1'b0, $sformatf("tracker %0d sent in state %s", trk, state[trk].name()));
        end

        state[trk] = TRACKER_OUT;
        sent_credited[trk] = message.credited;
        response_due[trk] = cycle + 2 + int'(random.below(12));
        wait_count[trk] = 0;
        last_sent[trk] = cycle;
      end
    end

    // Selection rules
    // A pick whose tracker dropped out since the last cycle leaves its slot
    // empty for this flit.
    if (link_req_ready && !link_reset) begin
      int unsigned expect_count;
      expect_count = (settled_count > 2) ? 2 : settled_count;
      expect_count = (lost_count >= expect_count) ? 0 : expect_count - lost_count;
      rim_check::check(
          sent_count >= expect_count, $sformatf(
          "%0d sent with %0d waiting and %0d dropped out", sent_count, settled_count, lost_count));
      for (int trk = 0; trk < NumTrackers; trk++) begin
        if (candidate[trk] && !sent[trk]) begin
          if (normal_sent && priority_bit[trk] && settled[trk]) begin
            rim_check::check(1'b0, $sformatf("re-acquisition of tracker %0d passed over", trk));
          end
          wait_count[trk]++;
          if (wait_count[trk] == FairBound) begin
            rim_check::check(1'b0, $sformatf("tracker %0d waited %0d credits", trk, FairBound));
          end
        end
      end
    end

    // Grants reach the oldest waiting tracker in bounded time
    for (int home = 0; home < NumHomes; home++) begin
      bit ready_head;
      ready_head = model_queue[home].size() != 0 && model_kept[home] != 0 && !link_reset &&
          link_req_ready && state[model_queue[home][0]] == TRACKER_RETRY &&
          (!link_drain || drain_allowed(opcode[model_queue[home][0]]));
      if (ready_head && !home_sent[home]) begin
        grant_wait[home]++;
        if (grant_wait[home] == GrantBound) begin
          rim_check::check(1'b0, $sformatf("home %0d grant unused for %0d cycles", home, GrantBound
                           ));
        end
      end else if (!ready_head || home_sent[home]) begin
        grant_wait[home] = 0;
      end
    end

    for (int trk = 0; trk < NumTrackers; trk++) begin
      candidate_before[trk] = candidate[trk];
      active_before[trk] = active[trk];
      sent_before[trk] = sent[trk];
    end
    reset_before = link_reset;

    // Edge effects on the model
    if (link_reset) begin
      for (int home = 0; home < NumHomes; home++) begin
        model_queue[home].delete();
        model_kept[home] = 0;
        home_owed[home]  = 0;
      end
      model_grant_q = '0;
    end else begin
      // Trackers that left retry wait stop waiting
      for (int home = 0; home < NumHomes; home++) begin
        for (int entry = model_queue[home].size() - 1; entry >= 0; entry--) begin
          if (state[model_queue[home][entry]] != TRACKER_RETRY) begin
            model_queue[home].delete(entry);
          end
        end
      end

      // Refusals join their home in slot order
      for (int slot = 0; slot < 2; slot++) begin
        if (trk_req_retry[slot].valid) begin
          int refused;
          refused = int'(trk_req_retry[slot].idx);
          model_queue[line_home(line[refused])].push_back(refused);
        end
      end

      // Grants of the previous cycle become usable
      for (int slot = 0; slot < 2; slot++) begin
        if (model_grant_q[slot].valid) begin
          if (model_queue[model_grant_q[slot].home].size() == 0) begin
            stat_late_grants++;
          end
          model_kept[model_grant_q[slot].home]++;
        end
      end
      model_grant_q = link_req_grant;
    end
  endtask

  // Plan the next cycle at random
  task automatic plan_random();
    int unsigned       retry_slots;
    int unsigned       grant_slots;
    bit                mass_timeout;
    trk_ref_t    [1:0] pending_retry;

    plan_retry = '0;
    plan_grant = '0;
    plan_ready = random.chance(phase.ready_percent);
    plan_drain = phase.drain;
    plan_reset = reset_request;
    reset_request = 1'b0;
    retry_slots = 0;
    pending_retry = '0;
    mass_timeout = phase.mass_timeout_period != 0 &&
        (cycle % int'(phase.mass_timeout_period)) == int'(phase.mass_timeout_period) - 1;

    for (int trk = 0; trk < NumTrackers; trk++) begin
      case (state[trk])
        TRACKER_FREE: begin
          if (random.chance(phase.want_percent)) begin
            state[trk] = TRACKER_WANT;
            gen[trk]   = gen[trk] + 1'b1;
            line[trk]  = line_addr_t'(random.next64());
            case (random.below(
                6
            ))
              0: opcode[trk] = REQ_READ_ONCE;
              1: opcode[trk] = REQ_READ_UNIQUE;
              2: opcode[trk] = REQ_MAKE_UNIQUE;
              3: opcode[trk] = REQ_WRITE_BACK_FULL;
              4: opcode[trk] = REQ_EVICT;
              default: opcode[trk] = REQ_WRITE_PTL;
            endcase
            priority_bit[trk] = random.chance(phase.priority_percent);
            wait_count[trk]   = 0;
          end
        end
        TRACKER_WANT: begin
          // A want may also be withdrawn before it is sent
          if (random.below(1000) < phase.withdraw_permille) begin
            state[trk] = TRACKER_FREE;
          end
        end
        TRACKER_OUT: begin
          if (!refusing[trk] && response_due[trk] <= cycle + 1) begin
            if (!sent_credited[trk] && refusable(
                    opcode[trk]
                ) && random.chance(
                    phase.retry_percent
                )) begin
              if (retry_slots < 2) begin
                pending_retry[retry_slots] = '{valid: 1'b1, idx: trk_idx_t'(trk)};
                retry_slots++;
                refusing[trk] = 1'b1;
                home_owed[line_home(line[trk])]++;
                stat_retries++;
              end
            end else if (random.chance(40)) begin
              // Write the line back after an ownership request
              state[trk] = TRACKER_WANT;
              opcode[trk] = REQ_WRITE_BACK_FULL;
              priority_bit[trk] = 1'b0;
              wait_count[trk] = 0;
            end else begin
              state[trk] = TRACKER_FREE;
            end
          end
        end
        TRACKER_RETRY: begin
          if (mass_timeout || random.below(1000) < phase.timeout_permille) begin
            state[trk] = TRACKER_FREE;
            left_cycle[trk] = cycle + 1;
            stat_timeouts++;
          end
        end
        default: ;
      endcase
    end

    // Report the refusals chosen in the last cycle
    plan_retry = next_retry;
    next_retry = pending_retry;
    for (int slot = 0; slot < 2; slot++) begin
      if (plan_retry[slot].valid) begin
        state[plan_retry[slot].idx] = TRACKER_RETRY;
        refusing[plan_retry[slot].idx] = 1'b0;
      end
    end

    // Grants owed by the homes
    grant_slots = 0;
    for (int home = 0; home < NumHomes && grant_slots < 2; home++) begin
      int unsigned pick;
      pick = (home + cycle) % NumHomes;
      if (home_owed[pick] != 0 && random.chance(phase.grant_percent)) begin
        plan_grant[grant_slots] = '{
            valid: 1'b1,
            opcode: RSP_CREDIT_GRANT,
            err: RESP_OK,
            home: home_t'(pick),
            txn_id: '0
        };
        home_owed[pick]--;
        grant_slots++;
        stat_grants++;
      end
    end
  endtask

  // Apply the planned inputs
  task automatic drive();
    for (int trk = 0; trk < NumTrackers; trk++) begin
      trk_req_want[trk] = (state[trk] == TRACKER_WANT);
      trk_req_opcode[trk] = opcode[trk];
      trk_req_priority[trk] = priority_bit[trk];
      trk_req_retry_wait[trk] = (state[trk] == TRACKER_RETRY);
      trk_req_gen[trk] = gen[trk];
    end
    trk_req_retry  = plan_retry;
    link_req_grant = plan_grant;
    link_req_ready = plan_ready;
    link_drain     = plan_drain;
    link_reset     = plan_reset;
  endtask

  // Cycle loop
  // One process drives the planned inputs just after each clock edge, checks
  // the cycle in its middle and plans the next one at random when a phase
  // asks for it. Directed code changes the plan between the edge and the
  // drive, so retries and grants it sets last one cycle.
  bit running;

  initial begin
    running = 1'b0;
    wait (running);
    @(posedge clk);
    #2;
    forever begin
      drive();
      if (!random_mode) begin
        plan_retry = '0;
        plan_grant = '0;
      end
      @(negedge clk);
      check_cycle();
      if (link_reset) begin
        for (int trk = 0; trk < NumTrackers; trk++) begin
          state[trk] = TRACKER_FREE;
          refusing[trk] = 1'b0;
        end
        next_retry = '0;
      end
      if (random_mode) begin
        plan_random();
      end
      @(posedge clk);
      #2;
    end
  end

  always @(posedge clk) begin
    if (running) begin
      cycle <= cycle + 1;
    end
  end

  // Wait for the next cycle
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // Directed helpers
  task automatic set_want(int trk, line_addr_t address, req_opcode_e request, bit priority_flag);
    state[trk] = TRACKER_WANT;
    gen[trk] = gen[trk] + 1'b1;
    line[trk] = address;
    opcode[trk] = request;
    priority_bit[trk] = priority_flag;
    wait_count[trk] = 0;
  endtask

  task automatic refuse(int first, int second);
    plan_retry = '0;
    plan_retry[0] = '{valid: 1'b1, idx: trk_idx_t'(first)};
    state[first] = TRACKER_RETRY;
    if (second >= 0) begin
      plan_retry[1] = '{valid: 1'b1, idx: trk_idx_t'(second)};
      state[second] = TRACKER_RETRY;
    end
  endtask

  task automatic grant(home_t home);
    plan_grant = '0;
    plan_grant[0] = '{
        valid: 1'b1,
        opcode: RSP_CREDIT_GRANT,
        err: RESP_OK,
        home: home,
        txn_id: '0
    };
  endtask

  // Lines of a chosen home
  function automatic line_addr_t home_line(home_t home, int unsigned salt);
    line_addr_t address;
    address = line_addr_t'(salt) << 12;
    address[2:0] = home ^ line_home(address);
    return address;
  endfunction

  // Run until every sent request is answered
  task automatic finish_outstanding();
    for (int guard = 0; guard < 64; guard++) begin
      for (int trk = 0; trk < NumTrackers; trk++) begin
        if (state[trk] == TRACKER_OUT && response_due[trk] <= cycle + 1) begin
          state[trk] = TRACKER_FREE;
        end
      end
      step();
    end
  endtask

  localparam int MixedFirst = NumTrackers / 2;
  localparam int MixedRequests = 8;

  // Trackers of the refusal races
  localparam int RaceFirst = 16;
  localparam int RaceSecond = 17;
  localparam int RaceLeaver = 18;
  localparam int RaceNewFirst = 20;
  localparam int RaceQueued = 4;
  localparam int RaceNewCount = 8;

  // Queue new requests to a home with the REQ credit held back
  task automatic queue_new_requests(home_t home, int first, int count, int salt);
    for (int k = 0; k < count; k++) begin
      set_want(first + k, home_line(home, salt + k), (k % 2 == 0) ? REQ_READ_ONCE : REQ_MAKE_UNIQUE,
               1'b0);
    end
  endtask

  // Check that no new request of a race spent a grant
  task automatic check_new_uncredited(int first, int count, string name);
    for (int k = 0; k < count; k++) begin
      rim_check::check(state[first+k] == TRACKER_OUT && !sent_credited[first+k], $sformatf(
                       "%s: new request of tracker %0d unsent or credited", name, first + k));
    end
  endtask

  // Send one request to a home and see it go out without a grant
  task automatic send_first(int trk, home_t home, int salt);
    set_want(trk, home_line(home, salt), REQ_MAKE_UNIQUE, 1'b0);
    repeat (3) step();
    rim_check::check(state[trk] == TRACKER_OUT && !sent_credited[trk], $sformatf(
                     "request of tracker %0d not sent", trk));
  endtask

  // RetryAck and CreditGrant a given number of cycles apart on the mesh
  // The RetryAck reaches the unit one cycle after its RSP flit, through the
  // answer register of rim_trk, while the CreditGrant comes straight from
  // rim_link. A gap of zero is one RSP flit that carries both. New requests
  // to the home are queued and keep coming while both arrive.
  task automatic run_refusal_race(home_t home, int gap, int salt);
    string name;
    name = $sformatf("race with gap %0d", gap);
    send_first(RaceFirst, home, salt);
    plan_ready = 1'b0;
    queue_new_requests(home, RaceNewFirst, RaceQueued, salt + 1);
    step();
    plan_ready = 1'b1;
    for (int offset = 0; offset < RaceNewCount - RaceQueued; offset++) begin
      if (offset == 1) begin
        refuse(RaceFirst, -1);
      end
      if (offset == gap) begin
        grant(home);
      end
      queue_new_requests(home, RaceNewFirst + RaceQueued + offset, 1, salt + 20 + offset);
      step();
    end
    repeat (4) step();
    rim_check::check(state[RaceFirst] == TRACKER_OUT && sent_credited[RaceFirst], $sformatf(
                     "%s: refused tracker not resent with its grant", name));
    check_new_uncredited(RaceNewFirst, RaceNewCount, name);
    finish_outstanding();
  endtask

  // Two refusals and their grants interleaved, as in one RSP flit stream
  // Flit 0 carries the first RetryAck and a grant, flit 1 the second
  // RetryAck and flit 2 the second grant.
  task automatic run_refusal_pair(home_t home, int salt);
    string name;
    name = "interleaved pair";
    send_first(RaceFirst, home, salt);
    send_first(RaceSecond, home, salt + 1);
    plan_ready = 1'b0;
    queue_new_requests(home, RaceNewFirst, RaceQueued, salt + 2);
    step();
    plan_ready = 1'b1;
    for (int offset = 0; offset < RaceNewCount - RaceQueued; offset++) begin
      if (offset == 0 || offset == 2) begin
        grant(home);
      end
      if (offset == 1) begin
        refuse(RaceFirst, -1);
      end
      if (offset == 2) begin
        refuse(RaceSecond, -1);
      end
      queue_new_requests(home, RaceNewFirst + RaceQueued + offset, 1, salt + 20 + offset);
      step();
    end
    repeat (6) step();
    rim_check::check(state[RaceFirst] == TRACKER_OUT && sent_credited[RaceFirst], $sformatf(
                     "%s: first refused tracker not resent with a grant", name));
    rim_check::check(state[RaceSecond] == TRACKER_OUT && sent_credited[RaceSecond], $sformatf(
                     "%s: second refused tracker not resent with a grant", name));
    rim_check::check(last_sent[RaceFirst] < last_sent[RaceSecond], $sformatf(
                     "%s: second tracker resent ahead of the first", name));
    check_new_uncredited(RaceNewFirst, RaceNewCount, name);
    finish_outstanding();
  endtask

  // A refusal on its way while an older grant is kept
  // The refused tracker takes the kept grant at once, and its own grant is
  // kept in turn and spent by the next new request.
  task automatic run_refusal_on_kept(home_t home, int salt);
    string name;
    name = "refusal with a grant kept";
    send_first(RaceFirst, home, salt);
    send_first(RaceLeaver, home, salt + 1);
    refuse(RaceLeaver, -1);
    step();
    step();
    state[RaceLeaver] = TRACKER_FREE;
    left_cycle[RaceLeaver] = cycle + 1;
    step();
    grant(home);
    repeat (4) step();

    // Hold the new requests in the pick register until the refusal is reported
    plan_ready = 1'b0;
    queue_new_requests(home, RaceNewFirst, RaceQueued, salt + 2);
    repeat (2) step();
    refuse(RaceFirst, -1);
    plan_ready = 1'b1;
    for (int offset = 0; offset < RaceNewCount - RaceQueued; offset++) begin
      step();
      queue_new_requests(home, RaceNewFirst + RaceQueued + offset, 1, salt + 20 + offset);
    end
    repeat (4) step();
    rim_check::check(state[RaceFirst] == TRACKER_OUT && sent_credited[RaceFirst], $sformatf(
                     "%s: refused tracker did not take the kept grant", name));
    check_new_uncredited(RaceNewFirst, RaceNewCount, name);
    finish_outstanding();

    // Spend the refused tracker's own grant on the next new request
    grant(home);
    repeat (4) step();
    set_want(RaceNewFirst, home_line(home, salt + 40), REQ_READ_ONCE, 1'b0);
    repeat (3) step();
    rim_check::check(state[RaceNewFirst] == TRACKER_OUT && sent_credited[RaceNewFirst], $sformatf(
                     "%s: grant of the refused tracker not kept for the next request", name));
    finish_outstanding();
  endtask

  task automatic run_directed();
    home_t home;
    int    first;
    int    second;
    int    third;
    int    fourth;

    random_mode = 1'b0;
    plan_ready = 1'b1;
    plan_drain = 1'b0;
    home = 3'd5;
    first = 10;
    second = 11;
    third = 12;
    fourth = NumTrackers - 2;

    // Grant after the refused tracker left
    $display("[%0d] directed: grant after its tracker left retry wait", cycle);
    set_want(first, home_line(home, 1), REQ_MAKE_UNIQUE, 1'b0);
    repeat (3) step();
    rim_check::check(state[first] == TRACKER_OUT && !sent_credited[first], "first request sent");
    refuse(first, -1);
    step();
    step();
    state[first] = TRACKER_FREE;
    left_cycle[first] = cycle + 1;
    step();
    grant(home);
    step();
    repeat (4) step();
    set_want(second, home_line(home, 2), REQ_READ_UNIQUE, 1'b0);
    step();
    step();
    rim_check::check(state[second] == TRACKER_OUT && sent_credited[second],
                     "new request did not spend the grant kept after its tracker left");
    finish_outstanding();

    // Oldest first, with a waiter that leaves
    $display("[%0d] directed: oldest refused tracker gets the grant", cycle);
    set_want(first, home_line(home, 3), REQ_MAKE_UNIQUE, 1'b0);
    set_want(second, home_line(home, 4), REQ_MAKE_UNIQUE, 1'b0);
    step();
    step();
    set_want(third, home_line(home, 5), REQ_READ_ONCE, 1'b0);
    step();
    step();
    refuse(first, second);
    step();
    refuse(third, -1);
    step();
    step();
    grant(home);
    repeat (4) step();
    rim_check::check(state[first] == TRACKER_OUT && sent_credited[first],
                     "oldest not granted first");
    rim_check::check(state[second] == TRACKER_RETRY && state[third] == TRACKER_RETRY,
                     "younger trackers left retry wait");
    state[second] = TRACKER_FREE;
    left_cycle[second] = cycle + 1;
    step();
    step();
    grant(home);
    step();
    repeat (3) step();
    rim_check::check(state[third] == TRACKER_OUT && sent_credited[third],
                     "grant skipped the tracker after one that left");

    // A new request does not take a grant from a waiting tracker
    $display("[%0d] directed: new request behind a waiting tracker", cycle);
    finish_outstanding();
    set_want(first, home_line(home, 6), REQ_MAKE_UNIQUE, 1'b0);
    step();
    step();
    refuse(first, -1);
    step();
    plan_ready = 1'b0;
    grant(home);
    step();
    set_want(fourth, home_line(home, 7), REQ_MAKE_UNIQUE, 1'b0);
    step();
    step();
    plan_ready = 1'b1;
    step();
    step();
    rim_check::check(
        state[first] == TRACKER_OUT && sent_credited[first] &&
                     last_sent[first] == last_sent[fourth],
        "waiting tracker and new request not sent together");
    rim_check::check(state[fourth] == TRACKER_OUT && !sent_credited[fourth],
                     "new request took the grant of a waiting tracker");
    finish_outstanding();

    // Refusals and grants close together
    for (int gap = 0; gap <= 2; gap++) begin
      $display("[%0d] directed: RetryAck and CreditGrant %0d cycles apart, new requests queued",
               cycle, gap);
      run_refusal_race(home, gap, 200 + 50 * gap);
    end
    $display("[%0d] directed: two refusals with interleaved grants, new requests queued", cycle);
    run_refusal_pair(home, 400);
    $display("[%0d] directed: refusal on its way while a grant is kept", cycle);
    run_refusal_on_kept(home, 500);

    // Drain lets only write-backs and evictions through
    $display("[%0d] directed: drain", cycle);
    plan_drain = 1'b1;
    set_want(first, home_line(home, 8), REQ_MAKE_UNIQUE, 1'b0);
    set_want(second, home_line(home, 9), REQ_WRITE_BACK_FULL, 1'b0);
    set_want(third, home_line(home, 10), REQ_EVICT, 1'b1);
    repeat (6) step();
    rim_check::check(state[first] == TRACKER_WANT, "MakeUnique sent during a drain");
    rim_check::check(state[second] == TRACKER_OUT && state[third] == TRACKER_OUT,
                     "write-back or evict held by a drain");
    plan_drain = 1'b0;
    repeat (3) step();
    rim_check::check(state[first] == TRACKER_OUT, "MakeUnique not sent after the drain");
    finish_outstanding();

    // Link reset drops kept grants
    $display("[%0d] directed: link reset clears kept grants", cycle);
    grant(home);
    step();
    step();
    plan_reset = 1'b1;
    plan_ready = 1'b0;
    step();
    plan_reset = 1'b0;
    plan_ready = 1'b1;
    step();
    set_want(first, home_line(home, 11), REQ_MAKE_UNIQUE, 1'b0);
    step();
    step();
    rim_check::check(state[first] == TRACKER_OUT && !sent_credited[first],
                     "grant kept across a link reset");
    finish_outstanding();

    // New reads and writes share one round-robin order
    $display("[%0d] directed: new reads and writes placed by tracker index", cycle);
    plan_ready = 1'b0;
    for (int k = 0; k < MixedRequests; k++) begin
      req_opcode_e mixed;
      unique case (k % 4)
        0: mixed = REQ_READ_ONCE;
        1: mixed = REQ_MAKE_UNIQUE;
        2: mixed = REQ_WRITE_BACK_FULL;
        default: mixed = REQ_READ_UNIQUE;
      endcase
      set_want(MixedFirst + k, home_line(home_t'(k), 20 + k), mixed, 1'b0);
    end
    repeat (3) step();
    plan_ready = 1'b1;
    repeat (MixedRequests) step();

    // Check that each flit took the next two trackers, whatever their kinds
    for (int k = 0; k < MixedRequests; k++) begin
      rim_check::check(
          state[MixedFirst+k] == TRACKER_OUT &&
              last_sent[MixedFirst+k] == last_sent[MixedFirst] + k / 2,
          $sformatf(
          "tracker %0d (%s) sent at %0d, expected %0d",
          MixedFirst + k,
          opcode[MixedFirst+k].name(),
          last_sent[MixedFirst+k],
          last_sent[MixedFirst] + k / 2
          ));
    end
    finish_outstanding();
  endtask

  task automatic run_phase(phase_t settings);
    int unsigned sent_before;
    int unsigned retries_before;
    int unsigned head_before;
    int unsigned new_before;
    phase = settings;
    random_mode = 1'b1;
    sent_before = stat_sent;
    retries_before = stat_retries;
    head_before = stat_head_credited;
    new_before = stat_new_credited;
    phase.cycles = phase.cycles / CycleDivisor;
    $display("[%0d] phase %s: %0d cycles", cycle, phase.name, phase.cycles);
    for (int unsigned step_count = 0; step_count < phase.cycles; step_count++) begin
      if (phase.reset_midway && step_count == phase.cycles / 2) begin
        reset_request = 1'b1;
      end
      step();
    end
    $display("[%0d] phase %s done: %0d sent, %0d refused, %0d credited resends, %0d credited new",
             cycle, phase.name, stat_sent - sent_before, stat_retries - retries_before,
             stat_head_credited - head_before, stat_new_credited - new_before);
  endtask

  // Let every refused tracker get its grant and every request finish
  task automatic run_quiesce();
    phase_t settings;
    settings = '{
        name: "quiesce",
        cycles: 0,
        want_percent: 0,
        priority_percent: 0,
        retry_percent: 0,
        grant_percent: 100,
        ready_percent: 100,
        timeout_permille: 0,
        mass_timeout_period: 0,
        withdraw_permille: 0,
        drain: 1'b0,
        reset_midway: 1'b0
    };
    phase = settings;
    random_mode = 1'b1;
    for (int guard = 0; guard < 4 * int'(NumTrackers) + 200; guard++) begin
      step();
    end
    for (int trk = 0; trk < NumTrackers; trk++) begin
      rim_check::check(state[trk] == TRACKER_FREE, $sformatf(
                       "tracker %0d still %s after quiesce", trk, state[trk].name()));
    end
    for (int home = 0; home < NumHomes; home++) begin
      rim_check::check(model_queue[home].size() == 0, $sformatf("home %0d still has waiters", home
                       ));
    end
    $display("[%0d] quiesce done: %0d grants, %0d of them late, %0d timeouts", cycle, stat_grants,
             stat_late_grants, stat_timeouts);
  endtask

  initial begin
    phase_t phases[5];

    random = new(64'd2024);
    rst_n  = 1'b0;
    cycle  = 0;
    for (int trk = 0; trk < NumTrackers; trk++) begin
      state[trk] = TRACKER_FREE;
      line[trk] = '0;
      opcode[trk] = REQ_READ_ONCE;
      priority_bit[trk] = 1'b0;
      gen[trk] = '0;
      sent_credited[trk] = 1'b0;
      response_due[trk] = 0;
      left_cycle[trk] = -int'(BlockWindow) - 1;
      wait_count[trk] = 0;
      last_sent[trk] = -1;
      candidate_before[trk] = 1'b0;
      active_before[trk] = 1'b0;
      sent_before[trk] = 1'b0;
      refusing[trk] = 1'b0;
    end
    reset_before = 1'b1;
    model_grant_q = '0;
    next_retry = '0;
    for (int home = 0; home < NumHomes; home++) begin
      model_kept[home] = 0;
      home_owed[home]  = 0;
      grant_wait[home] = 0;
    end
    plan_retry = '0;
    plan_grant = '0;
    plan_ready = 1'b0;
    plan_drain = 1'b0;
    plan_reset = 1'b0;
    reset_request = 1'b0;
    drive();
    repeat (3) @(posedge clk);
    #1;
    rst_n   = 1'b1;
    running = 1'b1;

    run_directed();

    phases[0] = '{"steady", 6000, 3, 10, 30, 20, 85, 2, 0, 1, 1'b0, 1'b0};
    phases[1] = '{"refusals and mass timeouts", 6000, 5, 10, 70, 5, 80, 5, 700, 2, 1'b0, 1'b0};
    phases[2] = '{"backpressure", 3000, 4, 20, 40, 15, 25, 3, 0, 1, 1'b0, 1'b1};
    phases[3] = '{"drain", 1500, 4, 10, 40, 15, 80, 3, 0, 1, 1'b1, 1'b0};
    phases[4] = '{"reset in traffic", 3000, 4, 10, 50, 10, 70, 3, 900, 1, 1'b0, 1'b1};
    foreach (phases[index]) begin
      run_phase(phases[index]);
    end

    run_quiesce();
    rim_check::finish("tb_rim_req");
  end

  // Watchdog
  initial begin
    #20000000;
    $fatal(1, "tb_rim_req: timeout");
  end

  // Cycle watchdog
  rim_tb_watchdog #(.Limit(WatchdogCycles)) u_watchdog (.clk(clk));

endmodule
