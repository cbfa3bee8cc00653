// Meetings of responses, snoops, resets and splits

// Number of messages of one kind and opcode for a tag in a window of cycles
function automatic int unsigned rim_tb_tag_messages(rim_tb_wire_watch watch, rim_tb_wire_e kind,
                                                    int unsigned opcode, int unsigned txn_id,
                                                    cycle_t first, cycle_t last);
  int unsigned n;
  n = 0;
  foreach (watch.events[i]) begin
    if (watch.events[i].cycle >= first && watch.events[i].cycle <= last &&
        watch.events[i].kind == kind && watch.events[i].opcode == opcode &&
        watch.events[i].txn_id == txn_id) begin
      n++;
    end
  end
  return n;
endfunction

// A tracker that owes a current and a late CompAck in one cycle
// A write waits for a grant that its home holds, times out and leaves its
// tag generation outstanding. Writes of another stream then run one after
// the other, each grant held until the test has seen which tracker sent the
// request, until one of them takes the timed-out tracker with a later
// generation. Once both grants are due, the home lets them go in one cycle,
// so both Comps reach the bridge in one RSP flit and the tracker owes the
// CompAck of its current grant and that of the late grant at once. Each
// must leave exactly once. The first trial puts the late Comp in slot 0 and
// the second puts the current one there.
class test_current_and_late_comp_ack extends rim_tb_gap_test;
  localparam int unsigned Trials = 2;
  localparam int unsigned TimeoutBase = 100;
  localparam int unsigned VictimLatency = 400;
  localparam int unsigned FillerStream = 9;
  localparam int unsigned FillersInFlight = 32;
  localparam int unsigned FillerLimit = 4 * NumTrackers;
  localparam int unsigned AckBound = 16;
  localparam int unsigned AckWindow = 200;

  typedef enum int {
    STEP_VICTIM,
    STEP_TIMEOUT,
    STEP_REUSE,
    STEP_DUE,
    STEP_FLIT,
    STEP_ACKS,
    STEP_SETTLE,
    STEP_REGISTERS,
    STEP_DRAIN
  } step_e;

  step_e step;
  int unsigned trial;
  rim_tb_axi_txn victims[Trials];
  rim_tb_axi_txn fillers[$];
  bit released[$];
  int unsigned filler_lines;
  rim_tb_axi_txn reuse;
  int unsigned victim_tag;
  int unsigned current_tag;
  int unsigned tracker;
  cycle_t flit_cycle;
  cycle_t fillers_at_reuse[Trials];
  bit late_first_seen[Trials];

  function new(rim_tb_env env);
    super.new(env);
    step = STEP_VICTIM;
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.max_outstanding_writes = 64;
    cfg.max_cycles = 60000;
  endfunction

  virtual function void start();
    // Time a wait out after 200 to 300 cycles
    void'(env.apb.write(RegTimeoutBase, 32'(TimeoutBase), "RegTimeoutBase"));
    next_phase($sformatf("%0d trials of a current and a late grant in one RSP flit", Trials));
  endfunction

  function int unsigned victim_stream();
    return 3 + trial;
  endfunction

  function line_addr_t victim_line();
    return line_on_home(victim_stream(), 0, 3, 0);
  endfunction

  // Queue one filler write whose grant waits for the test
  function void push_filler();
    line_addr_t  line_addr;
    rim_tb_hline ln;
    line_addr = page_line(FillerStream, filler_lines / PagePieces, filler_lines % PagePieces);
    filler_lines++;
    ln = env.home.get_line(line_addr);
    ln.hold_grant = 1'b1;
    fillers.push_back(line_write(FillerStream, 5, line_addr, 1, '1));
    released.push_back(1'b0);
    push(fillers[$]);
  endfunction

  // Let every filler go that did not take the timed-out tracker
  function void release_fillers();
    foreach (fillers[k]) begin
      if (released[k] || !fillers[k].pieces[0].bound) begin
        continue;
      end
      if (step == STEP_REUSE && reuse == null &&
          fillers[k].pieces[0].tag % NumTrackers == tracker &&
          fillers[k].pieces[0].tag != victim_tag) begin
        reuse = fillers[k];
        current_tag = fillers[k].pieces[0].tag;
        released[k] = 1'b1;
        continue;
      end
      env.home.release_grant(fillers[k].pieces[0].line_addr);
      released[k] = 1'b1;
    end
  endfunction

  function int unsigned fillers_open();
    int unsigned n;
    n = 0;
    foreach (fillers[k]) begin
      n += int'(!fillers[k].answered);
    end
    return n;
  endfunction

  // Whether the held grant of a line is due at its home
  function bit grant_due(line_addr_t line_addr);
    rim_tb_hline ln;
    ln = env.home.get_line(line_addr);
    return ln.ops.size() != 0 && ln.ops[0].stage == STAGE_TIMER && env.now >= ln.ops[0].due;
  endfunction

  function void go(step_e next, string what);
    step = next;
    next_phase(what);
  endfunction

  virtual function void advance();
    rim_tb_hline ln;
    rim_tb_wire_event late_comp;
    rim_tb_wire_event current_comp;
    bit late_first;
    watch.sample();
    if (step >= STEP_TIMEOUT && step <= STEP_SETTLE) begin
      release_fillers();
    end
    case (step)
      STEP_VICTIM:
      if (env.apb.idle() && env.axi.idle()) begin
        ln = env.home.get_line(victim_line());
        ln.latency_override = VictimLatency;
        ln.hold_grant = 1'b1;
        ln.late_grants = 1;
        victims[trial] = failing(line_write(victim_stream(), 1, victim_line(), 0, '1));
        push(victims[trial]);
        go(STEP_TIMEOUT, $sformatf(
           "trial %0d: write of stream %0d with its grant held", trial, victim_stream()));
      end
      STEP_TIMEOUT:
      if (victims[trial].answered) begin
        victim_tag = victims[trial].pieces[0].tag;
        tracker = victim_tag % NumTrackers;
        ras.event_seen(ERR_WRITE_TIMEOUT, victim_stream(), tracker, victim_line(), 1'b1);
        ras.fence(victim_stream());
        reuse = null;
        go(STEP_REUSE, $sformatf(
           "trial %0d: tag 0x%0h of tracker %0d timed out, filler writes",
           trial,
           victim_tag,
           tracker
           ));
      end
      STEP_REUSE: begin
        if (reuse != null) begin
          fillers_at_reuse[trial] = fillers.size();
          go(STEP_DUE, $sformatf(
             "trial %0d: tracker %0d taken again with tag 0x%0h by filler %0d",
             trial,
             tracker,
             current_tag,
             fillers.size()
             ));
        end else if (fillers.size() >= FillerLimit) begin
          rim_tb_log::error("test", $sformatf(
                            "trial %0d: tracker %0d was not taken again in %0d writes",
                            trial,
                            tracker,
                            FillerLimit
                            ));
          env.finish();
        end else if (fillers_open() < FillersInFlight) begin
          push_filler();
        end
      end
      // Wait until no other filler is open at its home, so that no other
      // response shares the flit
      STEP_DUE:
      if (grant_due(
              victim_line()
          ) && grant_due(
              reuse.pieces[0].line_addr
          ) && env.home.tags.size() == 2 && env.link.rsp_q.size() == 0) begin
        // Let both grants go in one cycle, in the slot order of the trial
        if (trial == 0) begin
          env.home.release_grant(victim_line());
          env.home.release_grant(reuse.pieces[0].line_addr);
        end else begin
          env.home.release_grant(reuse.pieces[0].line_addr);
          env.home.release_grant(victim_line());
        end
        go(STEP_FLIT, $sformatf("trial %0d: the late grant and the current grant let go", trial));
      end
      STEP_FLIT: begin
        late_comp = watch.find_tag(WIRE_RSP_IN, RSP_COMP, victim_tag, phase_cycle);
        current_comp = watch.find_tag(WIRE_RSP_IN, RSP_COMP, current_tag, phase_cycle);
        if (late_comp != null && current_comp != null) begin
          expect_true(late_comp.cycle == current_comp.cycle, $sformatf(
                      "trial %0d: the late Comp came at %0d and the current one at %0d, not in one flit",
                      trial,
                      late_comp.cycle,
                      current_comp.cycle
                      ));
          late_first = 1'b0;
          foreach (watch.events[i]) begin
            if (watch.events[i] == late_comp) begin
              late_first = 1'b1;
              break;
            end
            if (watch.events[i] == current_comp) begin
              break;
            end
          end
          late_first_seen[trial] = late_first;
          flit_cycle = late_comp.cycle;
          ras.event_seen(ERR_LATE_RESPONSE, -1, -1, '0, 1'b0);
          go(STEP_ACKS, $sformatf(
             "trial %0d: both Comps reached the bridge at %0d, late in slot %0d",
             trial,
             flit_cycle,
             late_first ? 0 : 1
             ));
        end else if (env.now > phase_cycle + 50) begin
          rim_tb_log::error("test", $sformatf(
                            "trial %0d: the two Comps did not reach the bridge", trial));
          env.finish();
        end
      end
      STEP_ACKS:
      if (env.now > flit_cycle + AckWindow) begin
        check_acks(victim_tag, "late");
        check_acks(current_tag, "current");
        go(STEP_SETTLE, $sformatf("trial %0d: CompAcks counted", trial));
      end
      STEP_SETTLE:
      if (settled() && fillers_open() == 0) begin
        trial++;
        if (trial == Trials) begin
          ras.check(env.apb, "after the late grants");
          void'(env.apb.read_check(RegLateResponses, 32'(Trials), '1, "RegLateResponses"));
          go(STEP_REGISTERS, "registers read");
        end else begin
          go(STEP_VICTIM, "next trial");
        end
      end
      default: super.advance();
    endcase
  endfunction

  // One CompAck for a tag, within the bound of its Comp
  function void check_acks(int unsigned tag, string which);
    rim_tb_wire_event ack;
    int unsigned n;
    n = rim_tb_tag_messages(watch, WIRE_RSP_OUT, RSP_COMP_ACK, tag, flit_cycle,
                            flit_cycle + AckWindow);
    ack = watch.find_tag(WIRE_RSP_OUT, RSP_COMP_ACK, tag, flit_cycle);
    expect_true(
        n == 1, $sformatf(
        "trial %0d: %0d CompAcks for the %s grant of tag 0x%0h, expected 1", trial, n, which, tag));
    if (ack != null) begin
      expect_true(ack.cycle <= flit_cycle + AckBound, $sformatf(
                  "trial %0d: CompAck of the %s grant %0d cycles after its Comp, bound %0d",
                  trial,
                  which,
                  ack.cycle - flit_cycle,
                  AckBound
                  ));
      rim_tb_log::info(
          $sformatf(
          "trial %0d: CompAck of the %s grant of tag 0x%0h at %0d", trial, which, tag, ack.cycle));
    end
  endfunction

  virtual function void check_end();
    foreach (victims[k]) begin
      expect_resp(victims[k], AXI_RESP_SLVERR, "current and late CompAck");
      expect_untouched(victims[k], "current and late CompAck");
    end
    foreach (fillers[k]) begin
      expect_resp(fillers[k], AXI_RESP_OKAY, "current and late CompAck");
    end
    expect_true(env.home.late_grants_answered == Trials, $sformatf(
                "%0d late grants answered, expected %0d", env.home.late_grants_answered, Trials));
    expect_true(late_first_seen[0] && !late_first_seen[1],
                "set-up: the two trials did not put the late Comp in both slots");
    rim_tb_log::info($sformatf(
                     "current and late CompAck: tracker taken again after %0d and %0d filler writes",
                     fillers_at_reuse[0],
                     fillers_at_reuse[1] - fillers_at_reuse[0]
                     ));
  endfunction
endclass

// A hardware reset with snoops and requests outstanding, then the same lines
// Before the reset an ordered write waits for a held grant, a partial write
// for a held CompData, a relaxed write has committed and waits for a held
// CompDBIDResp, an ordered write owns its line uncommitted behind the first,
// and a read waits for held data. Four snoops are then sent, and the reset
// comes in the cycle after the last of them reaches the bridge, so at least
// one is still unanswered. After the reset the same lines are written,
// snooped at a CompAck, supplied from a committed line, read back and loaded
// by the CPUs, and every snoop and transaction must be answered as the
// specification gives, with no answer left over from before the reset.
class test_reset_snoops_outstanding extends rim_tb_error_test;
  localparam int unsigned Stream = 2;
  localparam int unsigned RelaxedStream = 3;
  localparam int unsigned ReadStream = 5;
  localparam int unsigned DoneStream = 6;
  localparam int unsigned Lines = 6;
  localparam int unsigned SnoopsBefore = 4;
  localparam int unsigned SnoopsAfter = 4;
  localparam int unsigned HeadLatency = 300;

  typedef enum int {
    STEP_SET_UP,
    STEP_SNOOPS,
    STEP_RESET,
    STEP_WRITES,
    STEP_SUPPLY,
    STEP_SUPPLIED,
    STEP_READS,
    STEP_LOADS,
    STEP_REGISTERS,
    STEP_DRAIN
  } step_e;

  step_e step;
  line_addr_t lines[Lines];
  line_addr_t probe_line;
  rim_tb_axi_txn earlier[$];
  rim_tb_axi_txn later[$];
  rim_tb_axi_txn done_write;
  int unsigned snoops_at_reset;
  int unsigned unanswered_at_reset;
  int unsigned requests_at_reset;
  int unsigned outstanding_at_reset;
  int unsigned snoops_sent_before;
  int unsigned data_snoops_before;
  int unsigned probes_before;
  int unsigned loads_before;
  int unsigned releases_before;
  int unsigned supplies_before;
  cycle_t reset_cycle;

  function new(rim_tb_env env);
    super.new(env);
    step = STEP_SET_UP;
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.pct_rready = 100;
    cfg.max_cycles = 30000;
  endfunction

  function void go(step_e next, string what);
    step = next;
    next_phase(what);
  endfunction

  virtual function void start();
    rim_tb_hline ln;
    for (int unsigned i = 0; i < Lines; i++) begin
      lines[i] = line_on_home(Stream, 0, i, 0);
    end
    probe_line = line_on_home(Stream, 0, 6, 0);

    // Hold the grants, the CompDBIDResp and the read data
    ln = env.home.get_line(lines[0]);
    ln.hold_grant = 1'b1;
    ln = env.home.get_line(lines[1]);
    ln.hold_grant = 1'b1;
    ln = env.home.get_line(lines[2]);
    ln.hold_write_back = 1'b1;
    ln = env.home.get_line(lines[4]);
    ln.hold_read = 1'b1;
    earlier.push_back(line_write(Stream, 1, lines[0], 0, '1));
    earlier.push_back(line_write(Stream, 2, lines[1], 1, half_mask()));
    earlier.push_back(line_write(RelaxedStream, 3, lines[2], 1, '1));
    earlier.push_back(line_write(Stream, 1, lines[3], 0, '1));
    foreach (earlier[k]) begin
      push(earlier[k]);
    end
    earlier.push_back(line_read(ReadStream, 4, lines[4]));
    env.axi.push_read(earlier[$]);
    done_write = line_write(DoneStream, 6, lines[5], 0, '1);
    push(done_write);
    go(STEP_SNOOPS, "requests held at their homes, a write-back held, a line owned");
  endfunction

  virtual function void advance();
    rim_tb_hline ln;
    bit [255:0] operand;
    case (step)
      STEP_SNOOPS: begin
        ln = env.home.get_line(lines[3]);
        if (earlier[0].pieces[0].bound && earlier[1].pieces[0].bound && env.home.get_line(
                lines[2]
            ).write_back_held && ln.bridge_owned && ln.owner_acked && earlier[4].pieces[0].bound &&
                done_write.answered && done_write.pieces[0].data_seen) begin
          snoops_sent_before = env.home.snoops_sent;
          env.home.cpu_request(0, lines[3], 1'b0, 1'b0, env.now);
          env.home.cpu_request(1, lines[2], 1'b0, 1'b0, env.now);
          env.home.send_probe_snoop(probe_line);
          env.home.send_probe_snoop(lines[0]);
          go(STEP_RESET, "four snoops sent");
        end
      end
      STEP_RESET:
      if (delivered_snoops() + answered_since() == SnoopsBefore) begin
        snoops_at_reset = delivered_snoops() + answered_since();
        unanswered_at_reset = delivered_snoops();
        requests_at_reset = env.home.tags.size();
        outstanding_at_reset = env.axi.outstanding();
        reset_cycle = env.now;
        foreach (lines[i]) begin
          ln = env.home.get_line(lines[i]);
          ln.hold_grant = 1'b0;
          ln.hold_read = 1'b0;
          ln.hold_write_back = 1'b0;
          ln.write_back_held = 1'b0;
          ln.held_dbid = null;
        end
        env.hardware_reset(6);
        go(STEP_WRITES, $sformatf(
           "reset with %0d snoops unanswered, %0d tags open at the homes, %0d AXI transactions",
           unanswered_at_reset,
           requests_at_reset,
           outstanding_at_reset
           ));
      end
      STEP_WRITES:
      if (env.link_up() && env.apb.idle()) begin
        data_snoops_before = env.home.data_snoops;
        probes_before = env.home.probes_answered;
        snoops_sent_before = env.home.snoops_sent;
        releases_before = env.home.get_line(lines[3]).releases;
        supplies_before = env.home.get_line(lines[3]).supplies;

        // Snoop a line that nothing holds, then write the same lines again
        // The head's slow grant keeps the write behind it uncommitted when a
        // CPU load snoops it after its CompAck.
        env.home.send_probe_snoop(probe_line);
        set_latency(lines[0], HeadLatency);
        ln = env.home.get_line(lines[3]);
        ln.snoop_on_ack = 1;
        ln.snoop_on_ack_delay = 2;
        ln = env.home.get_line(lines[2]);
        ln.hold_write_back = 1'b1;
        foreach (lines[i]) begin
          if (i == 2) begin
            later.push_back(line_write(RelaxedStream, 9, lines[i], 1, '1));
          end else begin
            later.push_back(line_write(Stream, 8, lines[i], 0, '1));
          end
          push(later[$]);
        end
        go(STEP_SUPPLY, "link up again, the same lines written again");
      end
      STEP_SUPPLY:
      if (env.home.get_line(lines[2]).write_back_held) begin
        env.home.cpu_request(2, lines[2], 1'b0, 1'b0, env.now);
        go(STEP_SUPPLIED, "CPU load of the committed line whose write-back is held");
      end
      STEP_SUPPLIED:
      if (env.home.data_snoops > data_snoops_before) begin
        env.home.release_write_back(lines[2]);
        go(STEP_READS, "committed line supplied, write-back let go");
      end
      STEP_READS:
      if (all_answered()) begin
        operand = {env.rng.next64(), env.rng.next64(), env.rng.next64(), env.rng.next64()};
        later.push_back(line_write(Stream, 8, lines[1], 0, half_mask()));
        push(later[$]);
        later.push_back(env.axi.make_atomic(
                        Stream, 11, {lines[4], 6'd8}, {AtopLoad, 1'b0, 3'd0}, 3, 0, '0, operand));
        push(later[$]);
        foreach (lines[i]) begin
          later.push_back(line_read(Stream, 10, lines[i]));
          env.axi.push_read(later[$]);
        end
        go(STEP_LOADS, "partial write, atomic and reads of the same lines");
      end
      STEP_LOADS:
      if (all_answered() && settled()) begin
        loads_before = env.home.cpu_loads;
        env.home.send_probe_snoop(lines[5]);
        foreach (lines[i]) begin
          env.home.cpu_request(i % NumCpus, lines[i], 1'b0, 1'b0, env.now + 1);
        end
        go(STEP_REGISTERS, "a snoop of a line written back, CPU loads of every line");
      end
      STEP_REGISTERS:
      if (settled() && env.home.cpu_loads == loads_before + Lines) begin
        ras.check(env.apb, "after the reset");
        go(STEP_DRAIN, "registers read");
      end
      default: super.advance();
    endcase
  endfunction

  // Snoops that reached the bridge and wait for their answer
  function int unsigned delivered_snoops();
    int unsigned n;
    n = 0;
    foreach (env.home.snoops[k]) begin
      n += int'(env.home.snoops[k].delivered);
    end
    return n;
  endfunction

  // Snoops sent since the set-up that have been answered
  function int unsigned answered_since();
    return env.home.snoops_sent - snoops_sent_before - env.home.snoops.size();
  endfunction

  function bit all_answered();
    foreach (later[k]) begin
      if (!later[k].answered || (later[k].atomic_returns_data() && !later[k].r_done)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  virtual function void check_end();
    expect_true(unanswered_at_reset > 0, $sformatf(
                "set-up: all %0d snoops were answered before the reset", snoops_at_reset));
    expect_true(
        requests_at_reset >= 5, $sformatf(
        "set-up: %0d tags open at the homes at the reset, expected at least 5", requests_at_reset));
    expect_true(outstanding_at_reset >= 4, $sformatf(
                "set-up: %0d AXI transactions outstanding at the reset, expected at least 4",
                outstanding_at_reset
                ));
    foreach (earlier[k]) begin
      expect_true(!earlier[k].answered || earlier[k].answer_cycle < reset_cycle, $sformatf(
                  "%s accepted before the reset was answered after it", earlier[k].name()));
    end
    foreach (later[k]) begin
      expect_resp(later[k], AXI_RESP_OKAY, "reset with snoops");
    end
    expect_true(env.home.data_snoops == data_snoops_before + 1, $sformatf(
                "%0d SnpRespData after the reset, expected 1 from the committed line",
                env.home.data_snoops - data_snoops_before
                ));
    expect_true(env.home.probes_answered == probes_before + 2, $sformatf(
                "%0d snoops of unheld lines answered after the reset, expected 2",
                env.home.probes_answered - probes_before
                ));
    expect_true(env.home.snoops_sent == snoops_sent_before + SnoopsAfter, $sformatf(
                "%0d snoops after the reset, expected %0d",
                env.home.snoops_sent - snoops_sent_before,
                SnoopsAfter
                ));
    expect_true(
        env.home.lines[lines[3]].releases == releases_before + 1 &&
                env.home.lines[lines[3]].supplies == supplies_before,
        $sformatf(
        "the uncommitted line snooped after the reset: %0d releases and %0d supplies, expected 1 and 0",
        env.home.lines[lines[3]].releases - releases_before,
        env.home.lines[lines[3]].supplies - supplies_before
        ));
    rim_tb_log::info($sformatf(
                     "reset with snoops: %0d of %0d snoops unanswered and %0d tags open at the reset, %0d snoops after it, longest answer %0d cycles",
                     unanswered_at_reset,
                     snoops_at_reset,
                     requests_at_reset,
                     env.home.snoops_sent - snoops_sent_before,
                     env.home.max_snoop_latency
                     ));
  endfunction
endclass

// A held read, its stream's write still being split, and another stream's write
// In each trial a partial write of stream A to line L sends its W beat 300
// cycles after its AW, so an AR of stream A to L is held aside until that
// beat has been taken. A partial write of stream B to other bytes of L is
// accepted after the AR, and its W beat follows stream A's beat by a number
// of cycles that grows with the trial, so the read and the write of stream B
// reach L in either order. The read must return stream A's bytes, and stream
// B's bytes only if that write reached L first. The last trial accepts
// stream B's write before stream A's, with its grant held until the read is
// accepted, so the read must return both writes' bytes.
class test_held_read_split_write extends rim_tb_error_test;
  localparam int unsigned Trials = 7;
  localparam int unsigned WriteDelay = 300;
  localparam int unsigned EarlyGrantLatency = 500;

  typedef enum int {
    STEP_OWN_WRITE,
    STEP_READ,
    STEP_OTHER_WRITE,
    STEP_BEAT,
    STEP_DONE,
    STEP_REGISTERS,
    STEP_DRAIN
  } step_e;

  step_e step;
  int unsigned trial;
  rim_tb_axi_txn own_writes[Trials];
  rim_tb_axi_txn reads[Trials];
  rim_tb_axi_txn other_writes[Trials];
  cycle_t beat_cycles[Trials];
  int unsigned passed;

  function new(rim_tb_env env);
    super.new(env);
    step = STEP_OWN_WRITE;
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.pct_rready = 100;
    cfg.pct_w_bubble = 0;
    cfg.w_lag_max = 0;
    cfg.max_cycles = 30000;
  endfunction

  virtual function void start();
    next_phase($sformatf("%0d trials of a held read beside another stream's write", Trials));
  endfunction

  function bit early_trial();
    return trial == Trials - 1;
  endfunction

  function int unsigned own_stream();
    return 1 + 2 * trial;
  endfunction

  function line_addr_t trial_line();
    return line_on_home(own_stream(), 0, 5, 0);
  endfunction

  // Bytes 0 to 31 for stream A and 32 to 55 for stream B
  function line_mask_t own_mask();
    line_mask_t mask;
    for (int b = 0; b < LineBytes; b++) begin
      mask[b] = b < 32;
    end
    return mask;
  endfunction

  function line_mask_t other_mask();
    line_mask_t mask;
    for (int b = 0; b < LineBytes; b++) begin
      mask[b] = b >= 32 && b < 56;
    end
    return mask;
  endfunction

  function void go(step_e next, string what);
    step = next;
    next_phase(what);
  endfunction

  virtual function void advance();
    case (step)
      STEP_OWN_WRITE:
      if (env.axi.idle() && env.home.idle()) begin
        own_writes[trial] = line_write(own_stream(), 1, trial_line(), 0, own_mask());
        own_writes[trial].w_delay = WriteDelay;
        other_writes[trial] = line_write(own_stream() + 1, 3, trial_line(), 0, other_mask());
        if (early_trial()) begin
          set_latency(trial_line(), EarlyGrantLatency);
          push(other_writes[trial]);
        end
        push(own_writes[trial]);
        go(STEP_READ, $sformatf(
           "trial %0d: write of stream %0d with its W beat held back", trial, own_stream()));
      end
      STEP_READ:
      if (own_writes[trial].accepted) begin
        reads[trial] = line_read(own_stream(), 2, trial_line());
        env.axi.push_read(reads[trial]);
        go(STEP_OTHER_WRITE, $sformatf("trial %0d: read of the line behind it", trial));
      end
      STEP_OTHER_WRITE:
      if (reads[trial].accepted) begin
        if (!early_trial()) begin
          push(other_writes[trial]);
        end
        go(STEP_BEAT, $sformatf(
           "trial %0d: write of stream %0d to the same line", trial, own_stream() + 1));
      end
      STEP_BEAT: begin
        // Place the other write's beat the trial's number of cycles after the own one
        if (!early_trial() && other_writes[trial].accepted &&
            other_writes[trial].w_start_cycle < own_writes[trial].w_start_cycle + 1 + trial) begin
          other_writes[trial].w_start_cycle = own_writes[trial].w_start_cycle + 1 + trial;
        end
        if (own_writes[trial].beats_done == own_writes[trial].beats()) begin
          beat_cycles[trial] = env.axi.last_w_cycle;
          go(STEP_DONE, $sformatf(
             "trial %0d: the held W beat taken at %0d", trial, beat_cycles[trial]));
        end
      end
      STEP_DONE:
      if (reads[trial].answered && own_writes[trial].answered && other_writes[trial].answered) begin
        check_trial();
        trial++;
        if (trial == Trials) begin
          go(STEP_REGISTERS, "every trial done");
        end else begin
          go(STEP_OWN_WRITE, "next trial");
        end
      end
      STEP_REGISTERS:
      if (settled()) begin
        ras.check(env.apb, "after the held reads");
        go(STEP_DRAIN, "registers read");
      end
      default: super.advance();
    endcase
  endfunction

  // What the read returned, and what the ports show of the order
  function void check_trial();
    rim_tb_piece read;
    rim_tb_piece own;
    rim_tb_piece other;
    bit other_first;
    string order;
    read = reads[trial].pieces[0];
    own = own_writes[trial].pieces[0];
    other = other_writes[trial].pieces[0];
    other_first = other.request_cycle < read.request_cycle;
    passed += int'(other_first && !early_trial());
    expect_true(
        reads[trial].accept_cycle < beat_cycles[trial] &&
                other_writes[trial].accept_cycle < beat_cycles[trial],
        $sformatf(
        "trial %0d: set-up: read accepted at %0d and the other write at %0d, not before the held beat at %0d",
        trial,
        reads[trial].accept_cycle,
        other_writes[trial].accept_cycle,
        beat_cycles[trial]
        ));
    expect_true(own.request_cycle > beat_cycles[trial] && read.request_cycle > own.request_cycle,
                $sformatf(
                "trial %0d: set-up: own write requested at %0d and the read at %0d, held beat at %0d",
                trial,
                own.request_cycle,
                read.request_cycle,
                beat_cycles[trial]
                ));
    expect_true(read.read_data_valid && rim_tb_lanes_equal(read.read_data, own.data, own.mask),
                $sformatf("trial %0d: the held read did not return its own stream's write", trial));
    if (other_first || early_trial()) begin
      expect_true(
          read.read_data_valid && rim_tb_lanes_equal(read.read_data, other.data, other.mask),
          $sformatf(
          "trial %0d: the read came after the other stream's write and missed its bytes", trial));
    end else begin
      expect_true(
          read.read_data_valid && rim_tb_lanes_equal(
          read.read_data, rim_tb_initial_line(trial_line()), other.mask), $sformatf(
          "trial %0d: the read came before the other stream's write and saw its bytes", trial));
    end
    if (early_trial()) begin
      expect_true(other.request_cycle < own.request_cycle, $sformatf(
                  "trial %0d: the earlier write of the other stream requested the line at %0d, after the own write at %0d",
                  trial,
                  other.request_cycle,
                  own.request_cycle
                  ));
    end
    order = other_first ? "other write first" : "read first";
    rim_tb_log::info($sformatf(
                     "trial %0d: held beat at %0d, own write requested at %0d, read at %0d, other write at %0d, %s",
                     trial,
                     beat_cycles[trial],
                     own.request_cycle,
                     read.request_cycle,
                     other.request_cycle,
                     order
                     ));
  endfunction

  virtual function void check_end();
    foreach (reads[k]) begin
      expect_resp(reads[k], AXI_RESP_OKAY, "held read beside a split write");
      expect_resp(own_writes[k], AXI_RESP_OKAY, "held read beside a split write");
      expect_resp(other_writes[k], AXI_RESP_OKAY, "held read beside a split write");
    end
    expect_true(passed > 0 && passed < Trials - 1, $sformatf(
                "set-up: the other write reached the line first in %0d of %0d trials, so one order was never seen",
                passed,
                Trials - 1
                ));
    rim_tb_log::info($sformatf(
                     "held read beside a split write: the other write reached the line first in %0d of %0d trials",
                     passed,
                     Trials - 1
                     ));
  endfunction
endclass

// Snoops before, during and at the end of a link drain
// Each trial holds the grant of an ordered write, lets an ordered write
// behind it own its line uncommitted, and has a relaxed write commit and
// wait for a held CompDBIDResp. A CPU load of the owned line is sent so that
// its snoop reaches the bridge just before software requests the drain and
// is answered after it. Once RegLinkStatus shows the drain, the home snoops
// the line that waits for its grant and a line that nothing holds, and in
// the even trials a CPU load snoops the committed line, which must be
// supplied with SnpRespData. The held grant is then let go, so the failed
// writes are answered and the owned line released. In the even trials the
// last snoop is of a line that nothing holds, timed to the Comp of the
// Evict. In the odd trials the CompDBIDResp is let go last, and a CPU load
// of the committed line snoops it from two cycles before that response to
// three after, so the snoop crosses the write-back at the end of the drain.
// Every snoop must be answered before rim_mesh_link_req falls, with the
// answer that the state of its line gives.
class test_drain_snoops extends rim_tb_gap_test;
  localparam int unsigned Trials = 12;
  localparam int unsigned NearEnd = SnoopAnswerBound;

  typedef enum int {
    STEP_IDLE,
    STEP_SET_UP,
    STEP_BEFORE,
    STEP_DRAIN_SEEN,
    STEP_DURING,
    STEP_GRANT,
    STEP_EVICT,
    STEP_WRITE_BACK,
    STEP_NEAR_END,
    STEP_RESET,
    STEP_REGISTERS,
    STEP_DRAIN
  } step_e;

  step_e step;
  int unsigned trial;
  rim_tb_axi_txn heads[Trials];
  rim_tb_axi_txn owned[Trials];
  rim_tb_axi_txn committed[Trials];
  line_addr_t head_line;
  line_addr_t owned_line;
  line_addr_t committed_line;
  line_addr_t free_line;
  line_addr_t end_line;
  rim_tb_apb_op drain_op;
  rim_tb_apb_op status_op;
  cycle_t drain_written;
  cycle_t drain_seen;
  cycle_t before_answer;
  cycle_t trial_start;
  cycle_t near_end_mark;
  bit near_end_released;
  bit near_end_sent;
  int unsigned probes_before;
  int unsigned data_snoops_before;
  int unsigned snoops_before;
  int unsigned snoops_during;
  int unsigned near_end_count;
  int unsigned before_count;
  int unsigned crossed_supplied;
  int unsigned crossed_released;

  function new(rim_tb_env env);
    super.new(env);
    step = STEP_IDLE;
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.max_cycles = 60000;
  endfunction

  virtual function void start();
    next_phase($sformatf("%0d drains with snoops before, during and at their end", Trials));
  endfunction

  function int unsigned stream();
    return 1 + trial % (NumStreams - 1);
  endfunction

  function bit supply_during();
    return trial % 2 == 0;
  endfunction

  // Offset of the last snoop from the response it is timed to
  function int offset();
    return int'(trial / 2) - 2;
  endfunction

  function void go(step_e next, string what);
    step = next;
    next_phase($sformatf("trial %0d: %s", trial, what));
  endfunction

  // Snoops that reached the bridge and wait for their answer
  function int unsigned open_snoops();
    int unsigned n;
    n = 0;
    foreach (env.home.snoops[k]) begin
      n += int'(env.home.snoops[k].delivered);
    end
    return n;
  endfunction

  virtual function void advance();
    rim_tb_hline ln;
    rim_tb_wire_event e;
    int unsigned page;
    watch.sample();
    case (step)
      STEP_IDLE:
      if (env.link_up() && env.apb.idle() && env.home.idle() && env.axi.idle()) begin
        page = trial / (NumStreams - 1);
        head_line = line_on_home(stream(), page, 1, 0);
        owned_line = line_on_home(stream(), page, 4, 0);
        committed_line = line_on_home(stream(), page, 6, 0);
        free_line = line_on_home(stream(), page, 2, 0);
        end_line = line_on_home(stream(), page, 7, 0);
        ln = env.home.get_line(head_line);
        ln.hold_grant = 1'b1;
        ln = env.home.get_line(committed_line);
        ln.hold_write_back = 1'b1;
        heads[trial] = failing(line_write(stream(), 1, head_line, 0, '1));
        owned[trial] = failing(line_write(stream(), 1, owned_line, 0, '1));
        committed[trial] = line_write(stream(), 2, committed_line, 1, '1);
        push(heads[trial]);
        push(owned[trial]);
        push(committed[trial]);
        ras.fence(stream());
        trial_start = env.now;
        go(STEP_SET_UP,
           "held head, owned write behind it, committed write with its write-back held");
      end
      STEP_SET_UP: begin
        ln = env.home.get_line(owned_line);
        if (heads[trial].pieces[0].bound && ln.bridge_owned && ln.owner_acked && env.home.get_line(
                committed_line
            ).write_back_held && committed[trial].answered) begin
          env.link.snp_hold = 1'b1;
          env.home.cpu_request(0, owned_line, 1'b0, 1'b0, env.now);
          go(STEP_BEFORE, "CPU load of the owned line, its snoop held in the mesh");
        end
      end
      STEP_BEFORE:
      if (env.link.snp_q.size() != 0) begin
        // Let the snoop go so that it arrives just before the drain request's access phase
        env.link.snp_hold = 1'b0;
        drain_op = env.apb.write(RegControl, 32'h2, "RegControl drain request");
        go(STEP_DRAIN_SEEN, "snoop let go, drain requested");
      end
      STEP_DRAIN_SEEN: begin
        if (drain_op.done && drain_written == 0) begin
          drain_written = env.now;
        end
        if (status_op != null && status_op.done) begin
          if (status_op.rdata[2:0] == 3'(LINK_DRAIN)) begin
            drain_seen = env.now;
            snoops_before = env.home.snoops_sent;
            probes_before = env.home.probes_answered;
            data_snoops_before = env.home.data_snoops;
            env.home.send_probe_snoop(head_line);
            env.home.send_probe_snoop(free_line);
            if (supply_during()) begin
              env.home.cpu_request(1, committed_line, 1'b0, 1'b0, env.now);
            end
            go(STEP_DURING, "drain seen in RegLinkStatus, snoops sent");
          end
          status_op = null;
        end
        if (drain_written != 0 && status_op == null && step == STEP_DRAIN_SEEN &&
            env.apb.idle()) begin
          status_op = env.apb.read(RegLinkStatus, "RegLinkStatus");
        end
      end
      STEP_DURING:
      if (env.home.snoops.size() == 0 &&
          env.home.snoops_sent == snoops_before + 2 + int'(supply_during())) begin
        check_during();
        env.home.release_grant(head_line);
        go(STEP_EVICT, "every snoop of the drain answered, the held grant let go");
      end
      STEP_EVICT: begin
        e = watch.find_tag(WIRE_REQ, REQ_EVICT, heads[trial].pieces[0].tag, drain_seen);
        if (e != null) begin
          if (supply_during()) begin
            env.home.release_write_back(committed_line);

            // Time the snoop to the Comp of the Evict
            // The home sends the Comp cfg.comp_latency cycles after the Evict
            // and it arrives a cycle later, as a snoop does after it is sent.
            near_end_mark = cycle_t'(longint'(e.cycle) + longint'(cfg.comp_latency) + longint'(offset()));
            go(STEP_NEAR_END, "Evict of the held head seen, write-back let go");
          end else begin
            go(STEP_WRITE_BACK, "Evict of the held head seen");
          end
        end
      end
      STEP_WRITE_BACK:
      if (watch.find_tag(
              WIRE_RSP_IN, RSP_COMP, heads[trial].pieces[0].tag, drain_seen
          ) != null && env.home.get_line(
              owned_line
          ).ops.size() == 0 && open_snoops() == 0) begin
        near_end_mark = env.now;
        near_end_released = 1'b0;
        near_end_sent = 1'b0;
        go(STEP_NEAR_END, "Comp of the Evict seen");
      end
      STEP_NEAR_END:
      if (supply_during()) begin
        if (env.now >= near_end_mark) begin
          send_last_snoop();
          go(STEP_RESET, "last snoop sent");
        end
      end else begin
        // Let the CompDBIDResp and the CPU load go the trial's offset apart
        // Both reach the bridge two cycles after they are let go.
        if (!near_end_released && env.now >= near_end_mark + cycle_t'((offset() < 0) ? -offset() : 0)) begin
          env.home.release_write_back(committed_line);
          near_end_released = 1'b1;
        end
        if (!near_end_sent && env.now >= near_end_mark + cycle_t'((offset() > 0) ? offset() : 0)) begin
          send_last_snoop();
          near_end_sent = 1'b1;
        end
        if (near_end_released && near_end_sent) begin
          go(STEP_RESET, "CompDBIDResp and the last snoop let go");
        end
      end
      STEP_RESET: begin
        if (env.home.link_resets == trial + 1 && env.link_up()) begin
          check_end_of_drain();
          drain_written = 0;
          status_op = null;
          trial++;
          if (trial == Trials) begin
            step = STEP_REGISTERS;
            next_phase("every drain done, reading the registers");
          end else begin
            step = STEP_IDLE;
          end
        end
      end
      STEP_REGISTERS:
      if (settled()) begin
        ras.check(env.apb, "after the drains");
        step = STEP_DRAIN;
        next_phase("registers read");
      end
      default: super.advance();
    endcase
  endfunction

  // Send the last snoop unless the link request has already fallen
  function void send_last_snoop();
    if (!env.link.req_seen) begin
      rim_tb_log::info($sformatf(
                       "trial %0d: the link request fell before the last snoop was due", trial));
    end else if (supply_during()) begin
      env.home.send_probe_snoop(end_line);
    end else begin
      env.home.cpu_request(2, committed_line, 1'b0, 1'b0, env.now);
    end
  endfunction

  // First snoop of a line since a cycle
  function rim_tb_wire_event snoop_of(line_addr_t line_addr, cycle_t since);
    foreach (watch.events[i]) begin
      if (watch.events[i].kind == WIRE_SNP_IN && watch.events[i].line_addr == line_addr &&
          watch.events[i].cycle >= since) begin
        return watch.events[i];
      end
    end
    return null;
  endfunction

  // The snoop sent before the drain, and the snoops of the drain
  function void check_during();
    rim_tb_wire_event snoop;
    rim_tb_wire_event answer;
    rim_tb_hline ln;
    snoop = snoop_of(owned_line, trial_start);
    answer = null;
    before_answer = 0;
    if (snoop != null) begin
      answer = watch.find_tag(WIRE_RSP_OUT, RSP_SNP_RESP, snoop.txn_id, snoop.cycle);
    end
    ln = env.home.get_line(owned_line);
    expect_true(snoop != null && answer != null, $sformatf(
                "trial %0d: the snoop of the owned line got no SnpResp", trial));
    if (snoop != null && answer != null) begin
      expect_true(snoop.cycle <= drain_written && answer.cycle > drain_written, $sformatf(
                  "trial %0d: set-up: the snoop of the owned line arrived at %0d and was answered at %0d, the drain was written at %0d",
                  trial,
                  snoop.cycle,
                  answer.cycle,
                  drain_written
                  ));
      before_count += int'(snoop.cycle <= drain_written && answer.cycle > drain_written);
      before_answer = answer.cycle;
      rim_tb_log::info($sformatf(
                       "trial %0d: snoop of the owned line arrived at %0d, drain written at %0d and seen at %0d, SnpResp at %0d",
                       trial,
                       snoop.cycle,
                       drain_written,
                       drain_seen,
                       answer.cycle
                       ));
    end
    expect_true(ln.releases == 1 && ln.supplies == 0, $sformatf(
                "trial %0d: owned line snooped with %0d releases and %0d supplies, expected 1 and 0",
                trial,
                ln.releases,
                ln.supplies
                ));
    expect_true(env.home.probes_answered == probes_before + 2, $sformatf(
                "trial %0d: %0d snoops of lines not held answered during the drain, expected 2",
                trial,
                env.home.probes_answered - probes_before
                ));
    if (supply_during()) begin
      ln = env.home.get_line(committed_line);
      expect_true(ln.supplies == 1 && ln.releases == 0, $sformatf(
                  "trial %0d: committed line snooped during the drain with %0d supplies and %0d releases, expected 1 and 0",
                  trial,
                  ln.supplies,
                  ln.releases
                  ));
    end
    snoops_during += 2 + int'(supply_during());
  endfunction

  // The last snoop, answered before the link request fell
  // An Evict of the owned line after the snoop took it is allowed only for a
  // grant that a later MakeUnique re-acquired.
  function void check_end_of_drain();
    rim_tb_hline ln;
    rim_tb_wire_event snoop;
    int gap;
    string what;
    if (before_answer != 0 && watch.find_line(
            WIRE_REQ, REQ_MAKE_UNIQUE, owned_line, before_answer - SnoopAnswerBound
        ) == null) begin
      expect_true(watch.find_line(WIRE_REQ, REQ_EVICT, owned_line, before_answer) == null,
                  $sformatf("trial %0d: Evict of the owned line after the snoop took it", trial));
    end
    ln = env.home.get_line(committed_line);
    expect_true(committed[trial].pieces[0].data_seen, $sformatf(
                "trial %0d: the committed line never reached its home", trial));
    snoop = snoop_of(supply_during() ? end_line : committed_line, drain_seen);
    if (snoop == null) begin
      rim_tb_log::info($sformatf("trial %0d: the last snoop did not reach the bridge", trial));
      return;
    end
    gap = int'(env.link.req_fall_cycle) - int'(snoop.cycle);
    near_end_count += int'(gap > 0 && gap <= NearEnd);
    if (supply_during()) begin
      what = "a line not held, SnpResp";
    end else if (ln.supplies == 1) begin
      what = "the committed line, SnpRespData and cancelled write-back";
    end else begin
      what = "the committed line, SnpResp and valid write-back";
    end
    rim_tb_log::info($sformatf(
                     "trial %0d: last snoop, of %s, arrived at %0d, %0d cycles before the link request fell at %0d",
                     trial,
                     what,
                     snoop.cycle,
                     gap,
                     env.link.req_fall_cycle
                     ));

    // Take the line only while the snoop comes early enough, as the sweep goes later
    if (!supply_during()) begin
      expect_true(ln.supplies == 0 || crossed_released == 0, $sformatf(
                  "trial %0d: the committed line was supplied to a later snoop after an earlier one found it written back",
                  trial
                  ));
      crossed_supplied += int'(ln.supplies == 1);
      crossed_released += int'(ln.supplies == 0);
    end
  endfunction

  virtual function void check_end();
    foreach (heads[k]) begin
      expect_resp(heads[k], AXI_RESP_SLVERR, "drain snoops");
      expect_resp(owned[k], AXI_RESP_SLVERR, "drain snoops");
      expect_resp(committed[k], AXI_RESP_OKAY, "drain snoops");
      expect_untouched(heads[k], "drain snoops");
      expect_untouched(owned[k], "drain snoops");
    end
    expect_true(env.home.link_resets == Trials, $sformatf(
                "%0d link resets, expected %0d", env.home.link_resets, Trials));
    expect_true(env.home.unanswered_at_link_reset == 0, $sformatf(
                "%0d snoops reached the bridge and were not answered before the link went down",
                env.home.unanswered_at_link_reset
                ));
    expect_true(before_count == Trials, $sformatf(
                "set-up: %0d of %0d snoops arrived before the drain request and were answered after it",
                before_count,
                Trials
                ));
    expect_true(near_end_count >= Trials / 2, $sformatf(
                "set-up: %0d last snoops arrived within %0d cycles of the link request falling, expected at least %0d",
                near_end_count,
                NearEnd,
                Trials / 2
                ));
    rim_tb_log::info($sformatf(
                     "drain snoops: %0d before the drain, %0d during it, %0d within %0d cycles of its end, committed line crossed %0d times supplied and %0d times released",
                     before_count,
                     snoops_during,
                     near_end_count,
                     NearEnd,
                     crossed_supplied,
                     crossed_released
                     ));
  endfunction
endclass

// Snoops that keep a drain going until its timeout
// The home snoops lines that nothing holds, one every few cycles, and
// software requests a drain once the first snoops are on their way, while
// no tracker is busy. The snoops go on until rim_mesh_link_req falls. The
// drain waits for every snoop that has arrived, so only its timeout can end
// it. The link
// request must fall no earlier than the timeout after the drain request
// and soon after it. Every snoop must be answered before the fall, except
// one that arrived less than 16 cycles before it, which the timeout may
// cut, as the coherent port chapter allows.
class test_drain_snoops_timeout extends rim_tb_gap_test;
  localparam int unsigned Trials = 2;
  localparam int unsigned SnoopGap = 4;
  localparam int unsigned FallSlack = 32;
  localparam int unsigned Stream = 5;

  localparam int unsigned SnoopsAhead = 4;

  typedef enum int {
    STEP_IDLE,
    STEP_SNOOPS,
    STEP_RESET,
    STEP_REGISTERS,
    STEP_DRAIN
  } step_e;

  step_e step;
  int unsigned trial;
  rim_tb_apb_op drain_op;
  cycle_t trial_start;
  cycle_t drain_written;
  cycle_t last_sent;
  int unsigned sent;
  int unsigned answered_before;
  int unsigned cut_before;
  int unsigned snoops_sent_total;
  int unsigned cut_total;
  rim_tb_axi_txn writes[Trials];

  function new(rim_tb_env env);
    super.new(env);
    step = STEP_IDLE;
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.max_cycles = 20000;
  endfunction

  virtual function void start();
    next_phase($sformatf("%0d drains kept going by snoops until their timeout", Trials));
  endfunction

  // Drain timeout of the trial in units of 256 cycles
  function int unsigned timeout_units();
    return 1 + trial;
  endfunction

  function void go(step_e next, string what);
    step = next;
    next_phase($sformatf("trial %0d: %s", trial, what));
  endfunction

  virtual function void advance();
    watch.sample();
    case (step)
      STEP_IDLE:
      if (env.link_up() && env.apb.idle() && env.home.idle() && env.axi.idle()) begin
        // Show one write done in the link session before the drain
        if (writes[trial] == null) begin
          writes[trial] = line_write(Stream, 1, line_on_home(Stream, trial, 2, 0), 0, '1);
          push(writes[trial]);
        end else begin
          void'(env.apb.write(RegLinkControl, 32'(timeout_units()), "RegLinkControl"));
          cfg.drain_timeout_cycles = 256 * timeout_units();
          drain_op = null;
          drain_written = 0;
          sent = 0;
          last_sent = 0;
          answered_before = env.home.probes_answered;
          cut_before = env.home.snoops_cut_by_drain_timeout;
          trial_start = env.now;
          go(STEP_SNOOPS, $sformatf(
             "snooping, then a drain with a timeout of %0d cycles", cfg.drain_timeout_cycles));
        end
      end
      STEP_SNOOPS: begin
        // Request the drain once the first snoops are on their way
        if (sent == SnoopsAhead && drain_op == null) begin
          drain_op = env.apb.write(RegControl, 32'h2, "RegControl drain request");
        end
        if (drain_op != null && drain_op.done && drain_written == 0) begin
          drain_written = env.now;
          env.home.drain_starting();
        end
        if (!env.link.req_seen) begin
          go(STEP_RESET, $sformatf("link request fell after %0d snoops", sent));
        end else if (env.now >= last_sent + SnoopGap) begin
          env.home.send_probe_snoop(line_on_home(
                                    Stream, trial, sent % NumHomes, 1 + sent / NumHomes % 4));
          last_sent = env.now;
          sent++;
        end
      end
      STEP_RESET:
      if (env.home.link_resets == trial + 1 && env.link_up()) begin
        check_trial();
        trial++;
        cfg.drain_timeout_cycles = 0;
        if (trial == Trials) begin
          void'(env.apb.write(RegLinkControl, 32'h40, "RegLinkControl"));
          step = STEP_REGISTERS;
          next_phase("every drain done, reading the registers");
        end else begin
          step = STEP_IDLE;
        end
      end
      STEP_REGISTERS:
      if (settled()) begin
        ras.check(env.apb, "after the drains");
        step = STEP_DRAIN;
        next_phase("registers read");
      end
      default: super.advance();
    endcase
  endfunction

  // The fall of the link request against the timeout, and the snoops it cut
  function void check_trial();
    cycle_t fall;
    int unsigned answered;
    int unsigned cut;
    int unsigned arrived;
    cycle_t last_arrival;
    fall = env.link.req_fall_cycle;
    answered = env.home.probes_answered - answered_before;
    cut = env.home.snoops_cut_by_drain_timeout - cut_before;
    arrived = 0;
    last_arrival = 0;
    foreach (watch.events[i]) begin
      if (watch.events[i].kind == WIRE_SNP_IN && watch.events[i].cycle > trial_start &&
          watch.events[i].cycle <= fall) begin
        arrived++;
        last_arrival = watch.events[i].cycle;
      end
    end
    expect_true(last_arrival + SnoopAnswerBound > fall, $sformatf(
                "set-up: trial %0d: the last snoop arrived at %0d, not within %0d cycles of the fall at %0d",
                trial,
                last_arrival,
                SnoopAnswerBound,
                fall
                ));
    expect_true(
        fall >= drain_written + cfg.drain_timeout_cycles &&
                fall <= drain_written + cfg.drain_timeout_cycles + FallSlack,
        $sformatf(
        "trial %0d: drain written at %0d with a timeout of %0d cycles, link request fell at %0d",
        trial,
        drain_written,
        cfg.drain_timeout_cycles,
        fall
        ));
    expect_true(answered + cut == arrived, $sformatf(
                "trial %0d: %0d snoops arrived, %0d answered and %0d cut by the timeout",
                trial,
                arrived,
                answered,
                cut
                ));
    expect_true(arrived * SnoopGap + 4 * SnoopGap >= cfg.drain_timeout_cycles, $sformatf(
                "set-up: only %0d snoops arrived during a drain of %0d cycles",
                arrived,
                cfg.drain_timeout_cycles
                ));
    snoops_sent_total += arrived;
    cut_total += cut;
    rim_tb_log::info($sformatf(
                     "trial %0d: drain written at %0d, link request fell at %0d, %0d snoops arrived, %0d answered, %0d cut by the timeout",
                     trial,
                     drain_written,
                     fall,
                     arrived,
                     answered,
                     cut
                     ));
  endfunction

  virtual function void check_end();
    foreach (writes[k]) begin
      expect_resp(writes[k], AXI_RESP_OKAY, "drain snoops at the timeout");
    end
    expect_true(env.home.link_resets == Trials, $sformatf(
                "%0d link resets, expected %0d", env.home.link_resets, Trials));
    expect_true(env.home.unanswered_at_link_reset == 0, $sformatf(
                "%0d snoops that arrived 16 or more cycles before the fall were not answered",
                env.home.unanswered_at_link_reset
                ));
    rim_tb_log::info($sformatf(
                     "drain snoops at the timeout: %0d snoops arrived in %0d drains, %0d cut by the timeout",
                     snoops_sent_total,
                     Trials,
                     cut_total
                     ));
  endfunction
endclass

// Selection of the meeting tests by name
class rim_tb_meetings_factory;
  static function rim_tb_test create(rim_tb_env env);
    case (env.cfg.test_name)
      "test_current_and_late_comp_ack": begin
        test_current_and_late_comp_ack t = new(env);
        return t;
      end
      "test_drain_snoops": begin
        test_drain_snoops t = new(env);
        return t;
      end
      "test_drain_snoops_timeout": begin
        test_drain_snoops_timeout t = new(env);
        return t;
      end
      "test_reset_snoops_outstanding": begin
        test_reset_snoops_outstanding t = new(env);
        return t;
      end
      "test_held_read_split_write": begin
        test_held_read_split_write t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
