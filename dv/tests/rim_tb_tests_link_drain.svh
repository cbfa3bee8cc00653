// Link drain end tests

// A request whose answer the home holds until the end of a drain
class rim_tb_drain_hold;
  string what;
  rim_tb_axi_txn txn;
  line_addr_t line_addr;
  int unsigned home;
  req_opcode_e expected_opcode;

  // The request outstanding when the drain starts
  bit found;
  req_opcode_e opcode;
  int unsigned txn_id;

  // Cycles before the fall, or before the round's last RetryAck, planned for its RetryAck
  bit aimed;
  int aim;
  int unsigned grant_gap;

  // Where its RetryAck arrived
  bit retry_seen;
  cycle_t retry_cycle;
  int unsigned retry_slot;
endclass

// RetryAcks in the last cycles of a link drain
// Each round holds the answers of two MakeUniques, a ReadUnique, three
// ReadOnces and an escalated WritePtl at their homes and then drains the
// link, by software or by a CreditGrant with bad parity, with a drain
// timeout of 256 cycles. The first drain started each way is ended by the
// timeout and measures the cycle at which rim_mesh_link_req falls.
// The aimed rounds answer the held requests with RetryAcks aimed at 0 to 3
// cycles before that fall, two of them in one flit, and one more RetryAck
// earlier or in the cycle after the fall, while the timeout still ends the
// drain. The last two rounds answer every held request within 16 cycles,
// long before the timeout, so that the last RetryAck ends the drain. After
// the link is up again no request of a drained line may reach the mesh, no
// request may be credited before its home has sent a CreditGrant, every held
// burst must answer SLVERR, and new traffic to the same homes, the first
// request to each home refused, must answer OKAY.
class test_retry_ack_at_drain_end extends rim_tb_gap_test;
  localparam int unsigned Rounds = 8;
  localparam int unsigned CalibrationRounds = 2;
  localparam int unsigned AimedRounds = 4;
  localparam int unsigned AimWindow = 4;
  localparam int unsigned NaturalLead = 64;
  localparam int unsigned NaturalEndBound = 16;
  localparam int unsigned DrainUnits = 1;
  localparam int unsigned QuietCycles = 64;
  localparam int unsigned GrantAfterFall = 64;
  localparam int unsigned SetupLimit = 3000;
  localparam int unsigned FallLimit = 2000;
  localparam int unsigned ClearSettle = 4;
  localparam int unsigned FullStream = 1;
  localparam int unsigned PartialStream = 2;
  localparam int unsigned EscalateStream = 3;
  localparam int unsigned ReadStream = 4;
  localparam int unsigned NewWriteStream = 5;
  localparam int unsigned NewReadStream = 6;
  localparam int unsigned ParityHome = 0;

  typedef enum int {
    TRIGGER_REQUEST,
    TRIGGER_PARITY
  } trigger_e;

  typedef enum int {
    ROUND_CALIBRATION,
    ROUND_AIMED,
    ROUND_NATURAL
  } round_e;

  typedef enum int {
    STEP_IDLE,
    STEP_SETUP,
    STEP_TRIGGER,
    STEP_DRAIN,
    STEP_DOWN,
    STEP_QUIET,
    STEP_NEW,
    STEP_CLEAR,
    STEP_DONE
  } step_e;

  step_e step;
  int unsigned round;
  round_e kind;
  trigger_e trigger;
  int unsigned aimed_trigger;
  int unsigned focus;
  bit grants_in_flit;
  rim_tb_drain_hold holds[$];
  rim_tb_axi_txn head;
  rim_tb_axi_txn fresh[$];
  line_addr_t drained_lines[$];
  cycle_t round_start;
  cycle_t trigger_cycle;
  cycle_t predicted_fall;
  cycle_t fall;
  cycle_t up_at;
  rim_tb_apb_op drain_op;
  rim_tb_apb_op fence_clear_op;
  cycle_t fence_clear_cycle;
  cycle_t fall_offset[2];
  int unsigned resets_before;

  // Results over every round
  int unsigned rounds_done;
  int unsigned aimed_rounds;
  int unsigned rounds_in_window;
  int unsigned rounds_on_focus;
  int unsigned natural_rounds;
  int unsigned natural_ends;
  int unsigned distance_count[int];
  int unsigned slot_one_in_window;
  int unsigned retries_after_up;

  function new(rim_tb_env env);
    super.new(env);
    step = STEP_IDLE;
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_retry  = 0;
    cfg.pct_bready = 100;
    cfg.pct_rready = 100;
    cfg.aw_gap_max = 0;
    cfg.ar_gap_max = 0;
    cfg.max_cycles = 60000;
  endfunction

  virtual function void start();
    aimed_trigger = env.rng.below(2);
    void'(env.apb.write(RegLinkControl, 32'(DrainUnits), "RegLinkControl"));
    cfg.drain_timeout_cycles = 256 * DrainUnits;
    next_phase($sformatf(
               "%0d drains with a timeout of %0d cycles, RetryAcks aimed at their last %0d cycles",
               Rounds,
               cfg.drain_timeout_cycles,
               AimWindow
               ));
  endfunction

  function string trigger_name(trigger_e t);
    if (t == TRIGGER_REQUEST) begin
      return "drain request";
    end
    return "parity error";
  endfunction

  // What the cycles of a planned RetryAck count back from
  function string plan_end();
    if (kind == ROUND_AIMED) begin
      return "the fall";
    end
    return "the last one";
  endfunction

  function string grant_timing();
    if (grants_in_flit) begin
      return "in the RetryAck's flit";
    end
    return "after the fall";
  endfunction

  function round_e kind_of(int unsigned r);
    if (r < CalibrationRounds) begin
      return ROUND_CALIBRATION;
    end
    return r < CalibrationRounds + AimedRounds ? ROUND_AIMED : ROUND_NATURAL;
  endfunction

  function string kind_name(round_e k);
    case (k)
      ROUND_CALIBRATION: return "calibration round";
      ROUND_AIMED: return "aimed round";
      default: return "round ended by its RetryAcks";
    endcase
  endfunction

  // Take every RetryAck of the round's held requests off the wire
  function void sample_retries();
    rsp_flit_t flit;
    rsp_msg_t m;
    bit matched;
    if (env.mesh_vif.rsp_in_valid !== 1'b1 || !(step inside {STEP_TRIGGER, STEP_DRAIN})) begin
      return;
    end
    flit = env.mesh_vif.rsp_in_flit;
    for (int s = 0; s < 2; s++) begin
      m = flit.payload.slot[s];
      if (m.valid !== 1'b1 || m.opcode != RSP_RETRY_ACK) begin
        continue;
      end
      matched = 1'b0;
      foreach (holds[k]) begin
        if (holds[k].found && !holds[k].retry_seen && holds[k].txn_id == int'(m.txn_id) &&
            holds[k].home == int'(m.home)) begin
          holds[k].retry_seen = 1'b1;
          holds[k].retry_cycle = env.now;
          holds[k].retry_slot = s;
          matched = 1'b1;
          break;
        end
      end
      expect_true(matched, $sformatf(
                  "round %0d: RetryAck of tag 0x%0h from home %0d in slot %0d matches no held request",
                  round,
                  m.txn_id,
                  m.home,
                  s
                  ));
    end
  endfunction

  // Hold one request of the round at its home
  function rim_tb_drain_hold add_hold(string what, rim_tb_axi_txn txn, int unsigned home,
                                      req_opcode_e opcode);
    rim_tb_drain_hold h;
    rim_tb_hline ln;
    h = new();
    h.what = what;
    h.txn = failing(txn);
    h.line_addr = txn.pieces[0].line_addr;
    h.home = home;
    h.expected_opcode = opcode;
    ln = env.home.get_line(h.line_addr);
    case (opcode)
      REQ_READ_ONCE: ln.hold_read = 1'b1;
      REQ_WRITE_PTL: ln.hold_write_back = 1'b1;
      default: ln.hold_grant = 1'b1;
    endcase
    holds.push_back(h);
    drained_lines.push_back(h.line_addr);
    return h;
  endfunction

  // Queue the traffic of one round, every line on its own home
  function void setup_round();
    int unsigned base;
    int unsigned home;
    line_addr_t head_line;
    line_addr_t line;
    string what;
    rim_tb_hline ln;
    rim_tb_drain_hold h;
    holds.delete();
    fresh.delete();
    drained_lines.delete();
    round_start = env.now;
    kind = kind_of(round);
    case (kind)
      ROUND_CALIBRATION: trigger = trigger_e'(round);
      ROUND_AIMED: trigger = trigger_e'((aimed_trigger + round) % 2);
      default: trigger = trigger_e'((round - CalibrationRounds - AimedRounds) % 2);
    endcase
    focus = (cfg.seed + round) % AimWindow;
    grants_in_flit = env.rng.chance(50);
    cfg.link_ack_drop_delay = 1 + env.rng.below(4);
    base = round % NumHomes;

    // A slow head lets the write behind it lose its line four times
    head_line = line_on_home(EscalateStream, round, base, 0);
    set_latency(head_line, 6 * cfg.own_latency + 100);
    head = line_write(EscalateStream, 1, head_line, 0, '1);
    push(head);
    drained_lines.push_back(head_line);
    home = (base + 1) % NumHomes;
    line = line_on_home(EscalateStream, round, home, 0);
    h = add_hold("escalated write", line_write(EscalateStream, 1, line, 0, half_mask()), home,
                 REQ_WRITE_PTL);
    ln = env.home.get_line(line);
    ln.snoop_on_ack = LossEscalateCount;
    ln.snoop_on_ack_delay = 3;
    push(h.txn);

    // Ownership requests and reads whose answers wait
    for (int unsigned i = 0; i < 2; i++) begin
      home = (base + 2 + i) % NumHomes;
      line = line_on_home(FullStream, round, home, 0);
      what = $sformatf("full-line write %0d", i);
      h = add_hold(what, line_write(FullStream, 1, line, 0, '1), home, REQ_MAKE_UNIQUE);
      push(h.txn);
    end
    home = (base + 4) % NumHomes;
    line = line_on_home(PartialStream, round, home, 0);
    h = add_hold("partial write", line_write(PartialStream, 2, line, 0, half_mask()), home,
                 REQ_READ_UNIQUE);
    push(h.txn);
    for (int unsigned i = 0; i < 3; i++) begin
      home = (base + 5 + i) % NumHomes;
      line = line_on_home(ReadStream, round, home, 0);
      what = $sformatf("read %0d", i);
      h = add_hold(what, line_read(ReadStream, 1 + i, line), home, REQ_READ_ONCE);
      env.axi.push_read(h.txn);
    end
    next_phase($sformatf(
               "round %0d, %s: %0d held requests queued, %s, acknowledge drops %0d cycles after the fall",
               round,
               kind_name(
                   kind
               ),
               holds.size(),
               trigger_name(
                   trigger
               ),
               cfg.link_ack_drop_delay
               ));
  endfunction

  // Whether every held request waits at its home and the slow head is done
  function bit setup_done();
    rim_tb_hline ln;
    if (!head.answered) begin
      return 1'b0;
    end
    foreach (holds[k]) begin
      ln = env.home.get_line(holds[k].line_addr);
      if (ln.ops.size() == 0 || !ln.ops[0].from_bridge() || ln.ops[0].stage != STAGE_TIMER) begin
        return 1'b0;
      end
      if (holds[k].expected_opcode == REQ_WRITE_PTL && ln.ops[0].kind != OP_WRITE_PTL) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Find the request of each held line on the wire
  function void find_requests();
    foreach (holds[k]) begin
      for (int i = watch.events.size() - 1; i >= 0; i--) begin
        if (watch.events[i].kind == WIRE_REQ && watch.events[i].cycle >= round_start &&
            watch.events[i].line_addr == holds[k].line_addr) begin
          holds[k].found  = 1'b1;
          holds[k].opcode = req_opcode_e'(watch.events[i].opcode);
          holds[k].txn_id = watch.events[i].txn_id;
          break;
        end
      end
      expect_true(holds[k].found && holds[k].opcode == holds[k].expected_opcode, $sformatf(
                  "set-up: round %0d: the %s sent %s, not %s",
                  round,
                  holds[k].what,
                  holds[k].found ? holds[k].opcode.name() : "no request",
                  holds[k].expected_opcode.name()
                  ));
    end
  endfunction

  // Start the drain of the round
  function void start_drain();
    find_requests();
    if (trigger == TRIGGER_REQUEST) begin
      drain_op = env.apb.write(RegControl, 32'h2, "RegControl drain request");
    end else begin
      env.link.parity_injected = 1'b0;
      env.home.send_corrupt_grant(ParityHome);
      ras.event_seen(ERR_LINK_PARITY, -1, -1, '0, 1'b0);
    end
    ras.fence(FullStream);
    ras.fence(PartialStream);
    ras.fence(EscalateStream);
    resets_before = env.home.link_resets;
  endfunction

  // Whether the drain has just been started, and the cycle it is timed from
  function bit drain_started();
    if (trigger == TRIGGER_REQUEST) begin
      return drain_op != null && drain_op.done;
    end
    return env.link.parity_injected;
  endfunction

  // Plan the RetryAcks of a round, in cycles before a chosen last cycle
  // Two go in one flit at the round's focus, one at each other cycle of the
  // window, one in the cycle after the fall or a few cycles before the
  // window, and the last request is left for the timeout. A round that its
  // RetryAcks end answers that last request too, earlier still.
  function void plan_retries();
    int unsigned order[$];
    int unsigned next;
    int unsigned gap;
    for (int unsigned k = 0; k < holds.size(); k++) begin
      order.insert(env.rng.below(order.size() + 1), k);
    end
    next = 0;
    for (int unsigned i = 0; i < 2; i++) begin
      holds[order[next]].aimed = 1'b1;
      holds[order[next]].aim = focus;
      holds[order[next]].grant_gap = GrantAfterFall;
      next++;
    end
    gap = grants_in_flit ? 0 : GrantAfterFall;
    for (int d = 0; d < AimWindow; d++) begin
      if (d == focus) begin
        continue;
      end
      holds[order[next]].aimed = 1'b1;
      holds[order[next]].aim = d;
      holds[order[next]].grant_gap = gap;
      next++;
    end
    holds[order[next]].aimed = 1'b1;
    if (kind == ROUND_AIMED && env.rng.chance(50)) begin
      holds[order[next]].aim = -1;
    end else begin
      holds[order[next]].aim = AimWindow + env.rng.below(4);
    end
    holds[order[next]].grant_gap = gap;
    next++;
    if (kind == ROUND_NATURAL) begin
      holds[order[next]].aimed = 1'b1;
      holds[order[next]].aim = 2 * AimWindow + env.rng.below(8);
      holds[order[next]].grant_gap = gap;
    end
  endfunction

  // Refuse the held requests at the planned cycles before a last cycle
  function void send_retries(cycle_t last);
    cycle_t delivery;
    foreach (holds[k]) begin
      if (!holds[k].aimed) begin
        continue;
      end
      delivery = cycle_t'(longint'(last) - longint'(holds[k].aim));
      expect_true(env.home.refuse_held(holds[k].line_addr, delivery, holds[k].grant_gap), $sformatf(
                  "set-up: round %0d: the %s was not held at its home", round, holds[k].what));
    end
  endfunction

  // Distances of the round's RetryAcks from the fall
  function void measure_round();
    int distance;
    int unsigned seen;
    int unsigned in_window;
    int unsigned on_focus;
    int last_distance;
    string why;
    seen = 0;
    in_window = 0;
    on_focus = 0;
    last_distance = -1;
    foreach (holds[k]) begin
      if (!holds[k].retry_seen) begin
        why = ", the timeout ended its wait";
        if (holds[k].aimed) begin
          why = ", although one was sent";
        end
        rim_tb_log::info($sformatf(
                         "round %0d: %s tag 0x%0h (%s, home %0d) got no RetryAck%s",
                         round,
                         holds[k].what,
                         holds[k].txn_id,
                         holds[k].opcode.name(),
                         holds[k].home,
                         why
                         ));
        expect_true(!holds[k].aimed || holds[k].aim < 0, $sformatf(
                    "round %0d: the RetryAck planned %0d cycles before %s for the %s never arrived",
                    round,
                    holds[k].aim,
                    plan_end(),
                    holds[k].what
                    ));
        continue;
      end
      distance = int'(fall) - 1 - int'(holds[k].retry_cycle);
      distance_count[distance]++;
      seen++;
      if (last_distance < 0 || distance < last_distance) begin
        last_distance = distance;
      end
      if (distance >= 0 && distance < AimWindow) begin
        in_window++;
        if (holds[k].retry_slot == 1) begin
          slot_one_in_window++;
        end
      end
      if (distance == int'(focus)) begin
        on_focus++;
      end
      rim_tb_log::info($sformatf(
                       "round %0d: RetryAck of %s tag 0x%0h (%s, home %0d) in slot %0d at %0d, %0d cycles before the fall (planned %0d cycles before %s)",
                       round,
                       holds[k].what,
                       holds[k].txn_id,
                       holds[k].opcode.name(),
                       holds[k].home,
                       holds[k].retry_slot,
                       holds[k].retry_cycle,
                       distance,
                       holds[k].aim,
                       plan_end()
                       ));
    end
    case (kind)
      ROUND_CALIBRATION: begin
        expect_true(seen == 0, $sformatf(
                    "set-up: round %0d is a calibration round but saw RetryAcks", round));
      end
      ROUND_AIMED: begin
        aimed_rounds++;
        rounds_in_window += in_window != 0;
        rounds_on_focus += on_focus >= 2;
        expect_true(in_window != 0, $sformatf(
                    "round %0d: no RetryAck landed within the last %0d cycles before the fall at %0d (predicted %0d)",
                    round,
                    AimWindow,
                    fall,
                    predicted_fall
                    ));
        rim_tb_log::info($sformatf(
                         "round %0d: %0d RetryAcks within %0d cycles of the fall, %0d of the pair at the focus %0d",
                         round,
                         in_window,
                         AimWindow,
                         on_focus,
                         focus
                         ));
      end
      default: begin
        // The drain must end by the RetryAcks, well before its timeout
        natural_rounds++;
        natural_ends += seen == holds.size() && last_distance >= 0 &&
            last_distance < NaturalEndBound && fall < trigger_cycle + fall_offset[trigger];
        expect_true(seen == holds.size() && last_distance >= 0 && last_distance < NaturalEndBound,
                    $sformatf(
                    "round %0d: the link request fell at %0d, %0d cycles after the last of %0d RetryAcks, not within %0d",
                    round,
                    fall,
                    last_distance + 1,
                    seen,
                    NaturalEndBound
                    ));
        expect_true(fall < trigger_cycle + fall_offset[trigger], $sformatf(
                    "round %0d: the drain lasted %0d cycles although every held request was refused, as long as a drain that its timeout ends",
                    round,
                    fall - trigger_cycle
                    ));
        rim_tb_log::info($sformatf(
                         "round %0d: the drain ended %0d cycles after the %s, its last RetryAck %0d cycles before the fall",
                         round,
                         fall - trigger_cycle,
                         trigger_name(
                             trigger
                         ),
                         last_distance
                         ));
      end
    endcase
  endfunction

  // Whether a line was used by the round before the link reset
  function bit drained(line_addr_t a);
    foreach (drained_lines[k]) begin
      if (drained_lines[k] == a) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Nothing from the bridge between the fall and the end of the quiet window
  function void check_quiet();
    int unsigned stray;
    stray = 0;
    foreach (watch.events[i]) begin
      if (watch.events[i].cycle >= fall &&
          watch.events[i].kind inside {WIRE_REQ, WIRE_RSP_OUT, WIRE_DAT_OUT}) begin
        stray++;
        rim_tb_log::error("test", $sformatf(
                          "round %0d: %s opcode %0d tag 0x%0h at %0d, after the fall at %0d and before any new traffic",
                          round,
                          watch.events[i].kind.name(),
                          watch.events[i].opcode,
                          watch.events[i].txn_id,
                          watch.events[i].cycle,
                          fall
                          ));
      end
    end
    rim_tb_log::info($sformatf(
                     "round %0d: link up again at %0d, %0d bridge messages in the %0d quiet cycles",
                     round,
                     up_at,
                     stray,
                     QuietCycles
                     ));
  endfunction

  // New writes and reads to the round's homes, the first request to each home refused
  function void start_fresh();
    rim_tb_axi_txn t;
    foreach (holds[k]) begin
      env.home.ports[holds[k].home].force_retries = 1;
      t = line_write(NewWriteStream, 1, line_on_home(NewWriteStream, round, holds[k].home, 0), 0,
                     '1);
      fresh.push_back(t);
      push(t);
      t = line_read(NewReadStream, 1, line_on_home(NewReadStream, round, holds[k].home, 0));
      fresh.push_back(t);
      env.axi.push_read(t);
    end
    next_phase($sformatf(
               "round %0d: %0d new writes and reads after the link reset", round, fresh.size()));
  endfunction

  // Requests after the link reset against those of the drained round
  function void check_after_reset();
    cycle_t first_grant[NumHomes];
    int unsigned requests;
    int unsigned retries;
    req_opcode_e opcode;
    string how;
    retries = 0;
    foreach (first_grant[h]) begin
      first_grant[h] = 0;
    end
    foreach (watch.events[i]) begin
      if (watch.events[i].cycle >= up_at && watch.events[i].kind == WIRE_RSP_IN &&
          watch.events[i].opcode == RSP_CREDIT_GRANT && first_grant[watch.events[i].home] == 0) begin
        first_grant[watch.events[i].home] = watch.events[i].cycle;
      end
      if (watch.events[i].cycle >= up_at && watch.events[i].kind == WIRE_RSP_IN &&
          watch.events[i].opcode == RSP_RETRY_ACK) begin
        retries++;
      end
    end
    requests = 0;
    foreach (watch.events[i]) begin
      rim_tb_wire_event e;
      e = watch.events[i];
      if (e.cycle < fall || e.kind != WIRE_REQ) begin
        continue;
      end
      requests++;
      opcode = req_opcode_e'(e.opcode);
      foreach (holds[k]) begin
        if (holds[k].found && e.line_addr == holds[k].line_addr &&
            e.opcode == int'(holds[k].opcode) && e.txn_id == holds[k].txn_id) begin
          how = "outstanding";
          if (holds[k].retry_seen) begin
            how = "refused";
          end
          rim_tb_log::error("test", $sformatf(
                            "round %0d: the %s (%s tag 0x%0h for %s), %s before the link reset, was sent again at %0d",
                            round,
                            holds[k].what,
                            holds[k].opcode.name(),
                            holds[k].txn_id,
                            rim_tb_line_name(
                                holds[k].line_addr
                            ),
                            how,
                            e.cycle
                            ));
        end
      end
      expect_true(!drained(e.line_addr), $sformatf(
                  "round %0d: %s tag 0x%0h for %s of the drained round at %0d, after the link reset",
                  round,
                  opcode.name(),
                  e.txn_id,
                  rim_tb_line_name(
                      e.line_addr
                  ),
                  e.cycle
                  ));
      expect_true(!e.credited || (first_grant[e.home] != 0 && first_grant[e.home] < e.cycle),
                  $sformatf(
                  "round %0d: %s tag 0x%0h to home %0d sent credited at %0d, before any CreditGrant of that home since the link came up at %0d",
                  round,
                  opcode.name(),
                  e.txn_id,
                  e.home,
                  e.cycle,
                  up_at
                  ));
    end
    retries_after_up += retries;
    expect_true(retries != 0, $sformatf(
                "set-up: round %0d: no new request was refused after the link reset", round));
    rim_tb_log::info($sformatf(
                     "round %0d: %0d requests after the link reset, %0d of them refused",
                     round,
                     requests,
                     retries
                     ));
  endfunction

  // Answers of the round on AXI and at the homes
  function void check_round();
    expect_resp(head, AXI_RESP_OKAY, $sformatf("round %0d slow head", round));
    foreach (holds[k]) begin
      expect_resp(holds[k].txn, AXI_RESP_SLVERR, $sformatf("round %0d %s", round, holds[k].what));
      expect_untouched(holds[k].txn, $sformatf("round %0d %s", round, holds[k].what));
    end
    foreach (fresh[k]) begin
      expect_resp(fresh[k], AXI_RESP_OKAY, $sformatf("round %0d after the link reset", round));
    end
    check_after_reset();
    for (int unsigned h = 0; h < NumHomes; h++) begin
      expect_true(env.home.grants_settled(h) && env.home.ports[h].retried.size() == 0, $sformatf(
                  "round %0d: home %0d: %0d grants delivered, %0d spent, %0d owed, %0d refusals waiting",
                  round,
                  h,
                  env.home.ports[h].grants_delivered,
                  env.home.ports[h].credited_seen,
                  env.home.ports[h].grants_owed,
                  env.home.ports[h].retried.size()
                  ));
    end
  endfunction

  // Clear the fences and the error log for the next round
  function void clear_round();
    logic [31:0] bits;
    bits = '0;
    bits[FullStream] = 1'b1;
    bits[PartialStream] = 1'b1;
    bits[EscalateStream] = 1'b1;
    fence_clear_op = env.apb.write(RegFenceClearLow, bits, "fence clear");
    fence_clear_cycle = 0;
    ras.unfence(FullStream);
    ras.unfence(PartialStream);
    ras.unfence(EscalateStream);
    void'(env.apb.write(RegIrqStatus, 32'hFFFF_FFFF, "RegIrqStatus clear"));
    void'(env.apb.write(RegFirstError, 32'h8000_0000, "RegFirstError clear"));
    void'(env.apb.write(RegErrorOverflow, 32'h1, "RegErrorOverflow clear"));
    ras.clear_log();
  endfunction

  // Whether the fence clear reaches the next round's heads
  function bit clear_settled();
    if (fence_clear_op == null) begin
      return 1'b1;
    end
    if (fence_clear_op.done && fence_clear_cycle == 0) begin
      fence_clear_cycle = env.now;
    end
    return fence_clear_cycle != 0 && env.now >= fence_clear_cycle + ClearSettle;
  endfunction

  virtual function void advance();
    watch.sample();
    sample_retries();
    case (step)
      STEP_IDLE:
      if (env.link_up() && env.apb.idle() && env.home.idle() && env.axi.idle() && clear_settled())
          begin
        setup_round();
        step = STEP_SETUP;
      end
      STEP_SETUP:
      if (setup_done()) begin
        start_drain();
        step = STEP_TRIGGER;
        next_phase($sformatf(
                   "round %0d: every request held, the slow head answered at %0d, starting the drain",
                   round,
                   head.answer_cycle
                   ));
      end else if (env.now > round_start + SetupLimit) begin
        rim_tb_log::error("test", $sformatf(
                          "set-up: round %0d: the held requests did not all reach their homes within %0d cycles",
                          round,
                          SetupLimit
                          ));
        env.finish();
      end
      STEP_TRIGGER:
      if (drain_started()) begin
        trigger_cycle = env.now;
        env.home.drain_starting();
        predicted_fall = trigger_cycle + fall_offset[trigger];
        case (kind)
          ROUND_CALIBRATION: begin
            next_phase($sformatf(
                       "round %0d: %s at %0d, the timeout ends the drain",
                       round,
                       trigger_name(
                           trigger
                       ),
                       trigger_cycle
                       ));
          end
          ROUND_AIMED: begin
            plan_retries();
            send_retries(predicted_fall - 1);
            next_phase($sformatf(
                       "round %0d: %s at %0d, fall predicted at %0d, focus %0d, grants %s",
                       round,
                       trigger_name(
                           trigger
                       ),
                       trigger_cycle,
                       predicted_fall,
                       focus,
                       grant_timing()
                       ));
          end
          default: begin
            plan_retries();
            send_retries(trigger_cycle + NaturalLead);
            next_phase($sformatf(
                       "round %0d: %s at %0d, every held request refused by %0d, grants %s",
                       round,
                       trigger_name(
                           trigger
                       ),
                       trigger_cycle,
                       trigger_cycle + NaturalLead,
                       grant_timing()
                       ));
          end
        endcase
        step = STEP_DRAIN;
      end
      STEP_DRAIN:
      if (env.home.link_resets != resets_before) begin
        fall = env.link.req_fall_cycle;
        if (kind == ROUND_CALIBRATION) begin
          fall_offset[trigger] = fall - trigger_cycle;
        end else if (kind == ROUND_AIMED && fall != predicted_fall) begin
          rim_tb_log::info($sformatf(
                           "round %0d: rim_mesh_link_req fell at %0d, %0d cycles after the %s, not at %0d as in the first such drain",
                           round,
                           fall,
                           fall - trigger_cycle,
                           trigger_name(
                               trigger
                           ),
                           predicted_fall
                           ));
        end
        measure_round();
        step = STEP_DOWN;
        next_phase($sformatf(
                   "round %0d: rim_mesh_link_req fell at %0d, %0d cycles after the %s",
                   round,
                   fall,
                   fall - trigger_cycle,
                   trigger_name(
                       trigger
                   )
                   ));
      end else if (env.now > trigger_cycle + FallLimit) begin
        rim_tb_log::error("test", $sformatf(
                          "round %0d: the link did not go down within %0d cycles of the %s",
                          round,
                          FallLimit,
                          trigger_name(
                              trigger
                          )
                          ));
        env.finish();
      end
      STEP_DOWN:
      if (env.link_up()) begin
        up_at = env.now;
        step  = STEP_QUIET;
      end
      STEP_QUIET:
      if (env.now >= up_at + QuietCycles) begin
        check_quiet();
        start_fresh();
        step = STEP_NEW;
      end
      STEP_NEW:
      if (settled()) begin
        check_round();
        ras.check(env.apb, $sformatf("after round %0d", round));
        step = STEP_CLEAR;
      end
      STEP_CLEAR:
      if (env.apb.idle()) begin
        clear_round();
        rounds_done++;
        round++;
        if (round == Rounds) begin
          step = STEP_DONE;
          next_phase("every round done");
        end else begin
          step = STEP_IDLE;
        end
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    string histogram;
    histogram = "";
    foreach (distance_count[d]) begin
      histogram = {histogram, $sformatf(" %0d:%0d", d, distance_count[d])};
    end
    rim_tb_log::info($sformatf(
                     "retry at drain end: %0d rounds, %0d aimed, %0d with a RetryAck in the last %0d cycles, %0d with both of the focus pair on target, %0d in slot 1 within the window, %0d of %0d drains ended by their RetryAcks",
                     rounds_done,
                     aimed_rounds,
                     rounds_in_window,
                     AimWindow,
                     rounds_on_focus,
                     slot_one_in_window,
                     natural_ends,
                     natural_rounds
                     ));
    rim_tb_log::info(
        $sformatf(
        "retry at drain end: RetryAcks by cycles before the fall (distance:count)%s", histogram));
    rim_tb_log::info(
        $sformatf(
        "retry at drain end: %0d new requests refused after the link resets", retries_after_up));
    expect_true(rounds_done == Rounds, $sformatf("only %0d of %0d rounds ran", rounds_done, Rounds
                ));
    expect_true(aimed_rounds == AimedRounds && rounds_in_window == aimed_rounds, $sformatf(
                "%0d of %0d aimed rounds had a RetryAck in the last %0d cycles before the fall",
                rounds_in_window,
                AimedRounds,
                AimWindow
                ));
    expect_true(
        natural_rounds == Rounds - CalibrationRounds - AimedRounds &&
                    natural_ends == natural_rounds,
        $sformatf(
        "%0d of %0d drains were ended by their RetryAcks",
        natural_ends,
        Rounds - CalibrationRounds - AimedRounds
        ));
    expect_true(distance_count.exists(0), "no RetryAck arrived in the last cycle before the fall");
    expect_true(slot_one_in_window != 0,
                "no RetryAck in slot 1 arrived in the last cycles before the fall");
  endfunction
endclass

// Selection of the link drain tests by name
class rim_tb_link_drain_factory;
  static function rim_tb_test create(rim_tb_env env);
    case (env.cfg.test_name)
      "test_retry_ack_at_drain_end": begin
        test_retry_ack_at_drain_end t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
