// Error-side top-level tests

// Common flow of the error tests
// Each test declares the error events and fences that its stimulus must cause
// in the register reference, and compares the registers over APB once the
// traffic has settled.
class rim_tb_error_test extends rim_tb_test;
  // Cycles one APB poll adds to a measured latency
  localparam int unsigned ApbPollSlack = 3;

  rim_tb_ras_ref ras;

  // Fence polling
  bit polling;
  int unsigned poll_stream;
  rim_tb_apb_op poll_op;
  bit fence_seen;
  cycle_t fence_seen_at;

  // Software fence clear
  rim_tb_apb_op clear_op;
  cycle_t clear_op_cycle;

  function new(rim_tb_env env);
    super.new(env);
    ras = new();
  endfunction

  // Everything answered, the homes idle and the APB queue empty
  function bit settled();
    return env.quiet();
  endfunction

  function rim_tb_axi_txn failing(rim_tb_axi_txn t);
    t.must_fail = 1'b1;
    return t;
  endfunction

  // Tracker index of a piece's tag as the homes saw it
  function int tracker_of(rim_tb_axi_txn t);
    if (!t.pieces[0].bound) begin
      rim_tb_log::error("test", $sformatf("%s never reached its home", t.name()));
      return -1;
    end
    return int'(t.pieces[0].tag % NumTrackers);
  endfunction

  // Read the fence register each time the APB is free
  function void poll_fence();
    if (poll_op != null && poll_op.done) begin
      if (poll_op.rdata[poll_stream%32] && !fence_seen) begin
        fence_seen = 1'b1;
        fence_seen_at = env.now;
        rim_tb_log::info($sformatf("fence of stream %0d seen set", poll_stream));
      end
      poll_op = null;
    end
    if (polling && !fence_seen && poll_op == null && env.apb.idle()) begin
      poll_op = env.apb.read(poll_stream < 32 ? RegFenceLow : RegFenceHigh, "fence poll");
    end
  endfunction

  // Clear a stream's fence through APB
  function void clear_fence(int unsigned stream);
    clear_op = env.apb.write(
        stream < 32 ? RegFenceClearLow : RegFenceClearHigh,
        32'(1) << (stream % 32),
        $sformatf(
            "clear of fence %0d", stream)
    );
    clear_op_cycle = 0;
    ras.unfence(stream);
  endfunction

  // The clear is seen by permissions from two cycles after its access phase
  function bit clear_done();
    return clear_op != null && clear_op.done && clear_op_cycle != 0 &&
        env.now >= clear_op_cycle + 2;
  endfunction

  // Record the cycle in which the clear completed
  function void note_clear();
    if (clear_op != null && clear_op.done && clear_op_cycle == 0) begin
      clear_op_cycle = env.now;
    end
  endfunction

  function void expect_resp(rim_tb_axi_txn t, axi_resp_e resp, string what);
    expect_true(t.answered && t.resp_seen == resp, $sformatf(
                "%s: %s answered %0b with %s, expected %s",
                what,
                t.name(),
                t.answered,
                t.resp_seen.name(),
                resp.name()
                ));
  endfunction

  // A failed write must leave no byte at its home
  function void expect_untouched(rim_tb_axi_txn t, string what);
    line_addr_t a;
    a = t.pieces[0].line_addr;
    expect_true(!t.pieces[0].data_seen, $sformatf(
                "%s: the failed %s reached its home", what, t.name()));
    expect_true(env.home.get_line(a).mem == rim_tb_initial_line(a) && env.home.get_line(a
                ).poison == '0, $sformatf("%s: %s changed at its home", what, rim_tb_line_name(a)));
  endfunction

  function line_mask_t half_mask();
    line_mask_t mask;
    for (int b = 0; b < LineBytes; b++) begin
      mask[b] = b < 40;
    end
    return mask;
  endfunction

  function void push(rim_tb_axi_txn t);
    env.axi.push_write(t);
  endfunction

  // Ownership latency of one line at its home
  function void set_latency(line_addr_t line_addr, int unsigned cycles);
    rim_tb_hline ln;
    ln = env.home.get_line(line_addr);
    ln.latency_override = cycles;
  endfunction

  // Poison the reference expects in memory before the first write
  function void set_reference_poison(line_addr_t line_addr, line_poison_t poison);
    rim_tb_line ln;
    ln = env.refm.get_line(line_addr);
    ln.ver_poison[0] = poison;
  endfunction
endclass

// NDERR on a write behind a slow head fails the later entries, not the head
class test_nderr_slow_head extends rim_tb_error_test;
  line_addr_t slow_line;
  line_addr_t error_line;
  line_addr_t behind_line;
  line_addr_t partial_line;
  rim_tb_axi_txn head;
  rim_tb_axi_txn error_write;
  rim_tb_axi_txn behind;
  rim_tb_axi_txn partial;
  rim_tb_axi_txn relaxed;
  rim_tb_axi_txn after_clear;
  rim_tb_axi_txn others[$];

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.max_cycles = 20000;
  endfunction

  virtual function void start();
    rim_tb_hline ln;
    slow_line = line_on_home(0, 0, 1, 0);
    error_line = line_on_home(0, 0, 4, 0);
    behind_line = line_on_home(0, 0, 6, 0);
    partial_line = line_on_home(0, 0, 7, 0);

    // The head waits 600 cycles, the NDERR comes at 200
    set_latency(slow_line, 600);
    ln = env.home.get_line(error_line);
    ln.latency_override = 200;
    ln.grant_error = RESP_NDERR;
    ln.grant_errors = 1;

    head = line_write(0, 1, slow_line, 0, '1);
    error_write = failing(line_write(0, 1, error_line, 0, '1));
    behind = failing(line_write(0, 1, behind_line, 0, '1));
    partial = failing(line_write(0, 2, partial_line, 0, half_mask()));
    relaxed = line_write(0, 3, line_on_home(0, 0, 2, 0), 1, '1);
    push(head);
    push(error_write);
    push(behind);
    push(partial);
    push(relaxed);
    for (int unsigned i = 0; i < 4; i++) begin
      others.push_back(line_write(1, 4, line_on_home(1, 0, i, 0), 0, '1));
      push(others[$]);
    end
    next_phase("slow head, NDERR on the write behind it, two more ordered writes");
  endfunction

  virtual function void advance();
    note_clear();
    case (phase)
      1:
      if (settled()) begin
        ras.event_seen(ERR_NDERR, 0, tracker_of(error_write), error_line, 1'b1);
        ras.fence(0);
        ras.check(env.apb, "after the NDERR");
        expect_untouched(behind, "slow head");
        expect_untouched(partial, "slow head");
        next_phase("registers read, clearing the fence");
      end
      2:
      if (env.apb.idle()) begin
        clear_fence(0);
        ras.check(env.apb, "after the fence clear");
        next_phase("fence clear written");
      end
      3:
      if (clear_done()) begin
        after_clear = line_write(0, 1, error_line, 0, '1);
        push(after_clear);
        next_phase("ordered write after the clear");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    expect_resp(head, AXI_RESP_OKAY, "slow head");
    expect_resp(error_write, AXI_RESP_SLVERR, "slow head");
    expect_resp(behind, AXI_RESP_SLVERR, "slow head");
    expect_resp(partial, AXI_RESP_SLVERR, "slow head");
    expect_resp(relaxed, AXI_RESP_OKAY, "slow head");
    expect_resp(after_clear, AXI_RESP_OKAY, "slow head");
    expect_true(head.pieces[0].data_seen, "the slow head never reached its home");
    expect_true(env.home.error_grants_delivered == 1, "the NDERR was not delivered once");
    expect_true(head.answer_cycle > error_write.pieces[0].request_cycle + 200,
                "the NDERR did not arrive while the head still waited");
  endfunction
endclass

// An ID-ordered flag write never commits after its failed data write
class test_nderr_pair_flag extends rim_tb_error_test;
  localparam int unsigned Stream = 5;
  line_addr_t data_line;
  line_addr_t flag_line;
  rim_tb_axi_txn data;
  rim_tb_axi_txn flag;
  rim_tb_axi_txn early_pair;
  rim_tb_axi_txn late_pair;
  rim_tb_axi_txn ordered;
  rim_tb_axi_txn relaxed;
  rim_tb_axi_txn flag_again;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.max_cycles = 20000;
  endfunction

  virtual function void start();
    rim_tb_hline ln;
    data_line = line_on_home(Stream, 0, 1, 0);
    flag_line = line_on_home(Stream, 0, 4, 0);

    // The partial data write gets NDERR on its CompData at 300 cycles
    ln = env.home.get_line(data_line);
    ln.latency_override = 300;
    ln.grant_error = RESP_NDERR;
    ln.grant_errors = 1;
    set_latency(line_on_home(Stream, 0, 2, 0), 500);

    data = failing(line_write(Stream, 7, data_line, 2, half_mask()));
    flag = failing(line_write(Stream, 7, flag_line, 2, '1));
    early_pair = line_write(Stream, 8, line_on_home(Stream, 0, 6, 0), 2, '1);
    late_pair = line_write(Stream, 9, line_on_home(Stream, 0, 2, 0), 2, '1);
    ordered = failing(line_write(Stream, 10, line_on_home(Stream, 0, 5, 0), 0, '1));
    relaxed = line_write(Stream, 11, line_on_home(Stream, 0, 7, 0), 1, '1);

    // Whether a pair head listed before the fence counts as permitted is open
    late_pair.may_fail = 1'b1;
    push(data);
    push(flag);
    push(early_pair);
    push(late_pair);
    push(ordered);
    push(relaxed);
    for (int unsigned i = 0; i < 4; i++) begin
      push(line_write(6, 12, line_on_home(6, 0, 2 * i, 0), 2, '1));
    end
    next_phase("ID-ordered data write with NDERR, its flag owned and waiting");
  endfunction

  virtual function void advance();
    note_clear();
    case (phase)
      1:
      if (settled()) begin
        ras.event_seen(ERR_NDERR, Stream, tracker_of(data), data_line, 1'b1);
        ras.fence(Stream);
        ras.check(env.apb, "after the NDERR");
        expect_untouched(flag, "pair flag");
        expect_untouched(ordered, "pair flag");
        expect_true(flag.pieces[0].granted || flag.pieces[0].requests > 0,
                    "the flag write never requested its line");
        next_phase("registers read, clearing the fence");
      end
      2:
      if (env.apb.idle()) begin
        clear_fence(Stream);
        ras.check(env.apb, "after the fence clear");
        next_phase("fence clear written");
      end
      3:
      if (clear_done()) begin
        flag_again = line_write(Stream, 7, flag_line, 2, '1);
        push(flag_again);
        next_phase("the flag written again after the clear");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    expect_resp(data, AXI_RESP_SLVERR, "pair flag");
    expect_resp(flag, AXI_RESP_SLVERR, "pair flag");
    expect_resp(early_pair, AXI_RESP_OKAY, "pair flag");
    expect_resp(ordered, AXI_RESP_SLVERR, "pair flag");
    expect_resp(relaxed, AXI_RESP_OKAY, "pair flag");
    expect_resp(flag_again, AXI_RESP_OKAY, "pair flag");
    rim_tb_log::info(
        $sformatf(
        "pair listed before the fence, permission after it: %s", late_pair.resp_seen.name()));
  endfunction
endclass

// Fence within 32 cycles, its register and interrupt, the clear and full rate
class test_fence_target extends rim_tb_error_test;
  localparam int unsigned Stream = 3;
  localparam int unsigned FenceBound = 32;
  localparam int unsigned ClearBound = 2000;
  localparam int unsigned Window = 1000;
  localparam real RecoveredShare = 0.9;
  rim_tb_axi_txn error_write;
  rim_tb_axi_txn waiting;
  rim_tb_axi_txn others[$];
  int unsigned pages;
  bit irq_seen;
  cycle_t irq_seen_at;
  bit irq_early;
  cycle_t status_clear_at;
  rim_tb_apb_op status_clear;
  cycle_t cleared_at;
  cycle_t reference_at;
  real reference_rate;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    pages = IsLarge ? 40 : 12;
    cfg.own_spread = 4;
    cfg.pct_bready = 100;
    cfg.aw_gap_max = 0;
    cfg.w_lag_max = 0;
    cfg.pct_w_bubble = 0;
    cfg.max_outstanding_writes = 64;
    cfg.max_cycles = 40000;
  endfunction

  // Lines made visible per cycle in the window that ends a given time after a start
  function real window_rate(cycle_t from);
    int unsigned lines;
    lines = 0;
    foreach (env.refm.visible_at[k]) begin
      if (env.refm.visible_at[k] >= from + ClearBound - Window &&
          env.refm.visible_at[k] < from + ClearBound) begin
        lines++;
      end
    end
    return real'(lines) / real'(Window);
  endfunction

  // The same pages on the same stream with no fence, for the rate to recover
  virtual function void start();
    reference_at = env.now;
    for (int unsigned p = 0; p < pages; p++) begin
      push(page_write(Stream, 1, 1 + p, 0));
    end
    next_phase($sformatf("%0d pages of stream %0d without a fence", pages, Stream));
  endfunction

  function void start_error();
    rim_tb_hline ln;
    line_addr_t  error_line;
    error_line = line_on_home(Stream, 0, 1, 0);
    ln = env.home.get_line(error_line);
    ln.latency_override = 300;
    ln.grant_error = RESP_NDERR;
    ln.grant_errors = 1;
    void'(env.apb.write(RegIrqEnable, 32'(1) << ERR_NDERR, "RegIrqEnable"));

    // The later write owns its line long before the NDERR
    error_write = failing(line_write(Stream, 1, error_line, 0, '1));
    waiting = failing(line_write(Stream, 1, line_on_home(Stream, 0, 4, 0), 0, '1));
    push(error_write);
    push(waiting);
    for (int unsigned p = 0; p < 4; p++) begin
      others.push_back(page_write(4, 2, p, 0));
      push(others[$]);
    end
    ras.event_seen(ERR_NDERR, Stream, -1, error_line, 1'b1);
    ras.fence(Stream);
    poll_stream = Stream;
    polling = 1'b1;
    next_phase("NDERR on the stream head, polling the fence register");
  endfunction

  virtual function void advance();
    note_clear();
    poll_fence();

    // The interrupt rises only after the error reaches the bridge
    if (env.apb_vif.irq === 1'b1 && !irq_seen && status_clear == null) begin
      irq_seen = 1'b1;
      irq_seen_at = env.now;
      irq_early = env.home.error_grants_delivered == 0;
    end
    case (phase)
      1:
      if (settled()) begin
        reference_rate = window_rate(reference_at);
        rim_tb_log::info($sformatf(
                         "throughput: %0.3f lines per cycle without a fence, %0d to %0d cycles after the start",
                         reference_rate,
                         ClearBound - Window,
                         ClearBound
                         ));
        start_error();
      end
      2:
      if (settled() && fence_seen) begin
        ras.first_tracker = tracker_of(error_write);
        ras.check(env.apb, "after the NDERR");
        void'(env.apb.read_check(RegStatus, 32'h18, 32'h18, "RegStatus irq and fenced"));
        next_phase("registers read, clearing the status bit");
      end
      3:
      if (env.apb.idle()) begin
        status_clear = env.apb.write(RegIrqStatus, 32'(1) << ERR_NDERR, "RegIrqStatus clear");
        next_phase("status bit cleared");
      end
      4:
      if (status_clear.done) begin
        if (status_clear_at == 0) begin
          status_clear_at = env.now;
        end
        if (env.now >= status_clear_at + 3) begin
          expect_true(env.apb_vif.irq !== 1'b1, "rim_irq stays high after its status bit cleared");
          clear_fence(Stream);
          ras.status_must[ERR_NDERR] = 1'b0;
          ras.check(env.apb, "after the fence clear");
          next_phase("fence clear written");
        end
      end
      5:
      if (clear_done()) begin
        cleared_at = clear_op_cycle;
        for (int unsigned p = 0; p < pages; p++) begin
          push(page_write(Stream, 1, 1 + p, 0));
        end
        next_phase($sformatf("%0d pages of the cleared stream", pages));
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    int unsigned latency;
    real rate;
    expect_resp(error_write, AXI_RESP_SLVERR, "fence target");
    expect_resp(waiting, AXI_RESP_SLVERR, "fence target");
    expect_untouched(waiting, "fence target");
    foreach (others[k]) begin
      expect_resp(others[k], AXI_RESP_OKAY, "fence target");
    end

    // Fence latency, measured by polling, so up to the poll slack late
    latency = fence_seen_at - env.home.error_grant_delivered_at;
    rim_tb_log::info($sformatf(
                     "fence target: stream fenced at most %0d cycles after the NDERR (bound %0d + %0d poll)",
                     latency,
                     FenceBound,
                     ApbPollSlack
                     ));
    expect_true(fence_seen && latency <= FenceBound + ApbPollSlack, $sformatf(
                "fence seen %0d cycles after the NDERR", latency));
    expect_true(irq_seen && !irq_early, $sformatf(
                "rim_irq seen %0b, before the error %0b", irq_seen, irq_early));

    // Rate in the last 1,000 cycles before the 2,000-cycle bound
    rate = window_rate(cleared_at);
    rim_tb_log::info($sformatf(
                     "throughput: %0.3f lines per cycle from %0d to %0d cycles after the clear, %0.3f of the rate without a fence",
                     rate,
                     ClearBound - Window,
                     ClearBound,
                     reference_rate > 0.0 ? rate / reference_rate : 0.0
                     ));

    // The Large build has a rate target, the Small build only its own unfenced rate
    if (IsLarge) begin
      expect_true(
          rate >= 0.9, $sformatf(
          "rate %0.3f below 0.9 lines per cycle %0d cycles after the clear", rate, ClearBound));
    end else begin
      expect_true(reference_rate > 0.0, "the traffic without a fence made no line visible");
      expect_true(rate >= RecoveredShare * reference_rate, $sformatf(
                  "rate %0.3f after the clear is below %0.2f of the %0.3f lines per cycle without a fence",
                  rate,
                  RecoveredShare,
                  reference_rate
                  ));
    end
  endfunction
endclass

// Retried and timed-out reads, marked generations, parking and late responses
// The parked threshold is one, so ERR_PARKED is logged once the second
// tracker is parked, and the parked count must match the trackers whose four
// generations all wait for a ReadOnce at the homes.
class test_timeout_generations extends rim_tb_error_test;
  localparam int unsigned Home = 3;
  localparam int unsigned SlowRead = 6000;
  localparam int unsigned ParkedThreshold = 1;
  rim_tb_axi_txn refused;
  rim_tb_axi_txn flood[$];
  rim_tb_axi_txn after[$];
  int unsigned bursts;
  int unsigned flood_pieces;
  int unsigned marked_at_end;
  int unsigned parked_at_end;
  int unsigned read_onces_before;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    // More marks than three per tracker force at least one tracker to park
    bursts = (3 * NumTrackers) / PagePieces + 1;
    cfg.own_spread = 0;
    cfg.read_latency = SlowRead;
    cfg.pct_rready = 100;
    cfg.max_outstanding_reads = 64;
    cfg.check_tag_reuse = 1'b1;
    cfg.max_cycles = 30000;
  endfunction

  virtual function void start();
    // Time out a wait after 200 to 300 cycles
    void'(env.apb.write(RegTimeoutBase, 32'd100, "RegTimeoutBase"));
    void'(env.apb.write(RegParkedThreshold, 32'(ParkedThreshold), "RegParkedThreshold"));
    env.home.ports[Home].force_retries = 1;
    env.home.ports[Home].grant_delay_override = 1200;
    refused = failing(line_read(1, 7, line_on_home(1, 0, Home, 0)));
    next_phase("one read refused, its grant after the timeout");
  endfunction

  virtual function void advance();
    case (phase)
      1:
      if (env.apb.idle() && !refused.accepted && env.axi.ar_q.size() == 0 &&
          env.axi.ar_cur == null) begin
        env.axi.push_read(refused);
      end else if (refused.answered) begin
        ras.event_seen(ERR_READ_TIMEOUT, 1, tracker_of(refused), refused.pieces[0].line_addr, 1'b1);
        read_onces_before = env.home.read_onces;
        for (int unsigned b = 0; b < bursts; b++) begin
          flood.push_back(failing(
                          env.axi.make_read(
                              2 + b % 4,
                              8 + b,
                              env.axi.page_addr(
                                  2 + b % 4, b / 4
                              ),
                              PagePieces * BeatsPerLine - 1,
                              $clog2(
                                  DataWidth / 8
                              ),
                              AXI_BURST_INCR)
                          ));
          flood_pieces += flood[$].pieces.size();
          env.axi.push_read(flood[$]);
        end
        next_phase($sformatf(
                   "%0d reads in %0d bursts, all timing out with ReadOnce outstanding",
                   flood_pieces,
                   bursts
                   ));
      end
      2:
      if (env.axi.reads_out == 0 && env.axi.ar_q.size() == 0 && env.axi.ar_cur == null &&
          env.apb.idle()) begin
        int unsigned unanswered[NumTrackers];
        marked_at_end = 0;
        foreach (unanswered[idx]) begin
          unanswered[idx] = 0;
        end
        foreach (env.home.tags[t]) begin
          if (env.home.tags[t].kind == OP_READ_ONCE) begin
            marked_at_end++;
          end
          if (env.home.tags[t].kind == OP_READ_ONCE && env.home.tags[t].active &&
              !env.home.tags[t].refused) begin
            unanswered[t%NumTrackers]++;
          end
        end

        // Count the trackers whose every generation waits for its ReadOnce
        parked_at_end = 0;
        foreach (unanswered[idx]) begin
          if (unanswered[idx] == NumGens) begin
            parked_at_end++;
          end
        end
        rim_tb_log::info($sformatf(
                         "%0d ReadOnce unanswered at the homes for %0d trackers, %0d trackers parked",
                         marked_at_end,
                         NumTrackers,
                         parked_at_end
                         ));
        expect_true(marked_at_end > 3 * NumTrackers, $sformatf(
                    "set-up: only %0d marked tags outstanding, %0d needed to force parking",
                    marked_at_end,
                    3 * NumTrackers + 1
                    ));
        expect_true(parked_at_end > ParkedThreshold, $sformatf(
                    "set-up: %0d trackers parked, more than %0d needed to pass the threshold",
                    parked_at_end,
                    ParkedThreshold
                    ));
        ras.event_seen(ERR_PARKED, -1, -1, '0, 1'b0);
        ras.check(env.apb, "after the timeouts");
        void'(env.apb.read_check(RegParkedCount, 32'(parked_at_end), '1, "RegParkedCount"));
        void'(env.apb.read_check(
            RegLateResponses, 32'd0, '1, "RegLateResponses before the late data"
        ));
        next_phase("waiting for the late CompData");
      end
      3:
      if (env.home.idle() && env.apb.idle()) begin
        ras.event_seen(ERR_LATE_RESPONSE, -1, -1, '0, 1'b0);
        ras.check(env.apb, "after the late responses");
        void'(env.apb.read_check(RegLateResponses, 32'(flood_pieces), '1, "RegLateResponses"));
        void'(env.apb.read_check(RegParkedCount, 32'd0, '1, "RegParkedCount after the late data"));
        cfg.read_latency = 90;
        for (int unsigned i = 0; i < 8; i++) begin
          after.push_back(line_read(2 + i % 4, 40 + i, line_on_home(2 + i % 4, 0, i, 1)));
          env.axi.push_read(after[$]);
        end
        after.push_back(env.axi.make_read(
                        6,
                        50,
                        env.axi.page_addr(
                            6, 0
                        ),
                        PagePieces * BeatsPerLine - 1,
                        $clog2(
                            DataWidth / 8
                        ),
                        AXI_BURST_INCR
                        ));
        env.axi.push_read(after[$]);
        next_phase("reads after every mark cleared");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    expect_resp(refused, AXI_RESP_SLVERR, "timeout generations");
    foreach (flood[k]) begin
      expect_resp(flood[k], AXI_RESP_SLVERR, "timeout generations");
    end
    foreach (after[k]) begin
      expect_resp(after[k], AXI_RESP_OKAY, "timeout generations");
    end
    expect_true(env.home.read_onces >= read_onces_before + flood_pieces,
                "some timed-out reads never reached their homes");
  endfunction
endclass

// Poisoned bytes merged, the line lost and filled again with other poison
class test_poison_merge_refill extends rim_tb_error_test;
  line_addr_t slow_line;
  line_addr_t line;
  line_addr_t derr_line;
  rim_tb_axi_txn write;
  rim_tb_axi_txn derr_write;
  rim_tb_axi_txn read;
  line_poison_t first_poison;
  line_poison_t refill_poison;
  line_poison_t expected;
  line_poison_t derr_expected;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_rready = 100;
    cfg.pct_bready = 100;
    cfg.max_cycles = 20000;
  endfunction

  virtual function void start();
    line_mask_t  mask;
    line_mask_t  low;
    rim_tb_hline ln;
    slow_line = line_on_home(0, 0, 1, 0);
    line = line_on_home(0, 0, 4, 0);
    derr_line = line_on_home(2, 0, 6, 0);

    // First fill with DERR and poison, lost to a load, re-filled with other poison
    first_poison = 8'b0011_0101;
    refill_poison = 8'b0100_0000;
    ln = env.home.get_line(line);
    ln.poison = first_poison;
    ln.grant_error = RESP_DERR;
    ln.grant_errors = 1;
    ln.snoop_on_ack = 1;
    ln.snoop_on_ack_delay = 2;
    ln.poison_on_release_set = 1'b1;
    ln.poison_on_release = refill_poison;
    set_reference_poison(line, refill_poison);
    set_latency(slow_line, 400);

    // Word 0 whole, word 1 in part, word 3 whole, word 4 in part
    mask = '0;
    for (int b = 0; b < 12; b++) mask[b] = 1'b1;
    for (int b = 24; b < 36; b++) mask[b] = 1'b1;
    write = line_write(0, 1, line, 0, mask);
    foreach (write.wuser[i]) begin
      write.wuser[i] = '0;
    end
    write.wuser[1/BeatWords][1%BeatWords] = 1'b1;
    write.wuser[3/BeatWords][3%BeatWords] = 1'b1;
    write.build_pieces();
    expected = 8'b0100_1010;

    // A DERR fill that is kept poisons every word the write does not cover
    for (int b = 0; b < LineBytes; b++) begin
      low[b] = b < 36;
    end
    ln = env.home.get_line(derr_line);
    ln.grant_error = RESP_DERR;
    ln.grant_errors = 1;
    ln.latency_override = 200;
    set_reference_poison(derr_line, '1);
    derr_write = line_write(2, 3, derr_line, 0, low);
    derr_expected = 8'b1111_0000;

    push(line_write(0, 1, slow_line, 0, '1));
    push(write);
    push(derr_write);
    ras.event_seen(ERR_DERR, 0, -1, line, 1'b1);
    ras.event_seen(ERR_DERR, 2, -1, derr_line, 1'b1);
    next_phase("partial write with W poison, DERR fill, lost and filled again");
  endfunction

  virtual function void advance();
    case (phase)
      1:
      if (write.answered && derr_write.answered) begin
        read = line_read(0, 2, line);
        env.axi.push_read(read);
        next_phase("reading the line back");
      end
      2:
      if (settled()) begin
        ras.first_tracker = tracker_of(write);
        ras.check(env.apb, "after the DERR fills");
        next_phase("registers read");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    expect_resp(write, AXI_RESP_OKAY, "poison refill");
    expect_resp(derr_write, AXI_RESP_OKAY, "poison refill");
    expect_true(write.pieces[0].wpoison == 8'b0000_1010, $sformatf(
                "testbench W poison 0x%0h, expected 0x0a", write.pieces[0].wpoison));
    expect_true(env.home.lines[line].releases == 1 && env.home.lines[line].grants == 2, $sformatf(
                "%0d losses and %0d grants, expected 1 and 2",
                env.home.lines[line].releases,
                env.home.lines[line].grants
                ));
    expect_true(
        env.home.lines[line].poison == expected, $sformatf(
        "line poison at its home 0x%0h, expected 0x%0h", env.home.lines[line].poison, expected));
    expect_true(env.home.lines[derr_line].poison == derr_expected, $sformatf(
                "DERR line poison at its home 0x%0h, expected 0x%0h",
                env.home.lines[derr_line].poison,
                derr_expected
                ));
    expect_true(read.pieces[0].read_poison == expected, "the read back saw other poison");
  endfunction
endclass

// An uncorrectable error found by a partial write's fill poisons its word
// The error is made by flipping two stored bits of the write's row through a
// simulation-only hook of the testbench, since no port can cause one.
class test_fill_uncorrectable_poison extends rim_tb_error_test;
  localparam int unsigned BadWord = 2;
  localparam int unsigned RowWriteLimit = 100;

  line_addr_t slow_line;
  line_addr_t line;
  rim_tb_axi_txn write;
  rim_tb_axi_txn read;
  line_poison_t expected;
  cycle_t bound_at;
  int tracker;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_rready = 100;
    cfg.pct_bready = 100;
    cfg.max_cycles = 20000;
  endfunction

  virtual function void start();
    line_mask_t  mask;
    rim_tb_hline ln;
    slow_line = line_on_home(0, 0, 1, 0);
    line = line_on_home(0, 0, 4, 0);

    // Slow grants, and a CPU load that takes the line after the first fill
    ln = env.home.get_line(line);
    ln.latency_override = 200;
    ln.snoop_on_ack = 1;
    ln.snoop_on_ack_delay = 2;
    set_latency(slow_line, 700);

    // Word 0 whole and the low half of the bad word, no W poison
    mask = '0;
    for (int b = 0; b < 8; b++) mask[b] = 1'b1;
    for (int b = 8 * BadWord; b < 8 * BadWord + 4; b++) mask[b] = 1'b1;
    write = line_write(0, 1, line, 0, mask);
    foreach (write.wuser[i]) begin
      write.wuser[i] = '0;
    end
    write.build_pieces();
    expected = line_poison_t'(1) << BadWord;

    // The slow head keeps the write uncommitted through the loss
    push(line_write(0, 1, slow_line, 0, '1));
    push(write);
    next_phase("partial write waiting for its grant");
  endfunction

  // Flip two bits of the bad word and give the models the poison it must get
  // Both bits sit in bytes the write does not cover, so the fill replaces
  // their data and only the poison shows the error.
  function void inject();
    rim_tb_line ref_line;
    rim_tb_piece p;
    int unsigned bits[$];
    p = write.pieces[0];
    bits = '{8 * 5 + 3, 8 * 6 + 5};
    rim_tb_lbuf_inject::flip_word(tracker, BadWord, bits);

    // Mark the word's W poison as the fill will
    p.wpoison[BadWord] = 1'b1;
    ref_line = env.refm.get_line(line);
    ref_line.ver_poison[p.version] =
        rim_tb_merge_poison(ref_line.ver_poison[p.version-1], p.wpoison, p.mask);
    ras.event_seen(ERR_ECC_UNCORRECTED, 0, tracker, '0, 1'b1);
  endfunction

  virtual function void advance();
    case (phase)
      1:
      if (write.pieces[0].bound) begin
        tracker  = tracker_of(write);
        bound_at = env.now;
        rim_tb_lbuf_inject::watch_tracker(tracker);
        next_phase("request seen at the home, watching the row for the W piece");
      end
      2:
      if (rim_tb_lbuf_inject::row_holds(write.pieces[0].data, write.pieces[0].mask)) begin
        rim_tb_log::info(
            $sformatf(
            "row %0d holds the W piece %0d cycles after the request", tracker, env.now - bound_at));
        expect_true(env.home.get_line(line).grants == 0,
                    "the line was granted before the bit flips, so the fill missed them");
        inject();
        next_phase("two bits flipped in the row, waiting for the fills and the loss");
      end else if (env.now > bound_at + RowWriteLimit) begin
        rim_tb_log::error("test", $sformatf(
                          "row %0d never held the W piece within %0d cycles of the request",
                          tracker,
                          RowWriteLimit
                          ));
        env.finish();
      end
      3:
      if (write.answered) begin
        read = line_read(0, 2, line);
        env.axi.push_read(read);
        next_phase("reading the line back");
      end
      4:
      if (settled()) begin
        ras.check(env.apb, "after the uncorrectable fill");
        void'(env.apb.read_check(RegEccUncorrected, 32'd1, '1, "RegEccUncorrected"));
        next_phase("registers read");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    expect_resp(write, AXI_RESP_OKAY, "fill uncorrectable poison");
    expect_true(rim_tb_lbuf_inject::applied == 1, $sformatf(
                "%0d line buffer flips applied, expected 1", rim_tb_lbuf_inject::applied));
    expect_true(env.home.lines[line].releases == 1 && env.home.lines[line].grants == 2, $sformatf(
                "%0d losses and %0d grants, expected 1 and 2",
                env.home.lines[line].releases,
                env.home.lines[line].grants
                ));
    expect_true(
        env.home.lines[line].poison == expected, $sformatf(
        "line poison at its home 0x%0h, expected 0x%0h", env.home.lines[line].poison, expected));
    expect_true(read != null && read.pieces[0].read_poison == expected, $sformatf(
                "the read back saw poison 0x%0h, expected 0x%0h",
                (read != null) ? read.pieces[0].read_poison : '0,
                expected
                ));
  endfunction
endclass

// NDERR on a CompDBIDResp drains and resets the link
class test_compdbidresp_error extends rim_tb_error_test;
  line_addr_t lost_line;
  rim_tb_axi_txn committed;
  rim_tb_axi_txn waiting;
  rim_tb_axi_txn read;
  rim_tb_axi_txn fenced[$];
  rim_tb_axi_txn fine[$];
  cycle_t restart_at;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.pct_rready = 100;
    cfg.max_cycles = 30000;
  endfunction

  virtual function void start();
    // Drain timeout of 512 cycles, since the dropped CompDBIDResp never comes
    void'(env.apb.write(RegLinkControl, 32'd2, "RegLinkControl"));
    lost_line = line_on_home(6, 0, 2, 0);
    begin
      rim_tb_hline lost;
      lost = env.home.get_line(lost_line);
      lost.dbid_errors = 1;
    end
    set_latency(line_on_home(7, 0, 5, 0), 400);
    committed = line_write(6, 1, lost_line, 0, '1);
    waiting   = failing(line_write(7, 2, line_on_home(7, 0, 5, 0), 0, '1));
    next_phase("a write whose CompDBIDResp carries NDERR, another stream waiting");
  endfunction

  virtual function void advance();
    note_clear();
    case (phase)
      1:
      if (env.apb.idle() && !committed.accepted && env.axi.aw_q.size() == 0 &&
          env.axi.aw_cur == null) begin
        push(committed);
        push(waiting);
      end else if (env.home.write_backs == 1) begin
        // A read whose ReadOnce leaves before the drain completes normally
        read = line_read(8, 3, line_on_home(8, 0, 3, 0));
        env.axi.push_read(read);
        ras.event_seen(ERR_LINK_PROTOCOL, -1, -1, '0, 1'b0);
        ras.event_seen(ERR_LOST_LINE, 6, -1, lost_line, 1'b0);
        ras.fence(6);
        ras.fence(7);
        next_phase("WriteBackFull sent, read queued before the bad response");
      end
      2:
      if (env.home.link_resets != 0 && env.link_up()) begin
        restart_at = env.now;
        fenced.push_back(failing(line_write(6, 4, line_on_home(6, 0, 4, 0), 0, '1)));
        fenced.push_back(failing(line_write(7, 5, line_on_home(7, 0, 6, 0), 0, '1)));
        fine.push_back(line_write(6, 6, line_on_home(6, 0, 7, 0), 1, '1));
        fine.push_back(line_write(9, 7, line_on_home(9, 0, 1, 0), 0, '1));
        foreach (fenced[k]) push(fenced[k]);
        foreach (fine[k]) push(fine[k]);
        next_phase("link up again, writes on the fenced streams");
      end
      3:
      if (settled()) begin
        ras.check(env.apb, "after the link reset");
        next_phase("registers read, clearing both fences");
      end
      4:
      if (env.apb.idle()) begin
        clear_fence(6);
        clear_fence(7);
        next_phase("fence clears written");
      end
      5:
      if (env.apb.idle() && clear_done()) begin
        fine.push_back(line_write(6, 8, line_on_home(6, 0, 5, 0), 0, '1));
        fine.push_back(line_write(7, 9, line_on_home(7, 0, 1, 0), 0, '1));
        push(fine[$-1]);
        push(fine[$]);
        next_phase("ordered writes after the clears");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    expect_true(env.home.bad_dbids == 1, "the CompDBIDResp error was never sent");
    expect_true(env.home.link_resets == 1, $sformatf(
                "%0d link resets, expected 1", env.home.link_resets));
    expect_resp(committed, AXI_RESP_OKAY, "CompDBIDResp error");
    expect_resp(waiting, AXI_RESP_SLVERR, "CompDBIDResp error");
    expect_resp(read, AXI_RESP_OKAY, "CompDBIDResp error");
    foreach (fenced[k]) begin
      expect_resp(fenced[k], AXI_RESP_SLVERR, "CompDBIDResp error");
    end
    foreach (fine[k]) begin
      expect_resp(fine[k], AXI_RESP_OKAY, "CompDBIDResp error");
    end
  endfunction
endclass

// A drain fails the uncommitted writes of a stream and fences it
class test_drain_fences_stream extends rim_tb_error_test;
  localparam int unsigned Stream = 2;
  // Cycles from the last bridge message to the link going down
  localparam int unsigned DrainEndBound = 100;
  rim_tb_axi_txn first;
  rim_tb_axi_txn owned;
  rim_tb_axi_txn flag;
  rim_tb_axi_txn stalled_flag;
  rim_tb_axi_txn other;
  rim_tb_axi_txn after_restart[$];
  rim_tb_axi_txn after_clear;
  cycle_t injected_at;
  cycle_t reset_at;
  cycle_t last_activity;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.max_cycles = 30000;
  endfunction

  virtual function void start();
    line_addr_t first_line;
    line_addr_t flag_line;

    // A drain timeout of 2,048 cycles, far beyond the last outstanding grant
    void'(env.apb.write(RegLinkControl, 32'd8, "RegLinkControl"));
    first_line = line_on_home(Stream, 0, 1, 0);
    flag_line  = line_on_home(Stream, 0, 6, 0);
    set_latency(first_line, 800);
    set_latency(flag_line, 600);
    first = failing(line_write(Stream, 1, first_line, 0, '1));
    owned = failing(line_write(Stream, 1, line_on_home(Stream, 0, 4, 0), 0, '1));
    flag  = failing(line_write(Stream, 1, flag_line, 0, '1));
    other = line_write(9, 3, line_on_home(9, 0, 2, 0), 0, '1);
    push(first);
    push(owned);
    push(flag);
    push(other);
    next_phase("W0 and W2 wait for grants, W1 owned and uncommitted");
  endfunction

  virtual function void advance();
    rim_tb_hline ln;
    note_clear();
    case (phase)
      1: begin
        ln = env.home.get_line(owned.pieces[0].line_addr);
        if (ln.bridge_owned && ln.owner_acked && other.answered) begin
          env.home.send_corrupt_grant(0);
          ras.event_seen(ERR_LINK_PARITY, -1, -1, '0, 1'b0);
          ras.fence(Stream);
          next_phase("bad parity on a CreditGrant starts the drain");
        end
      end
      2:
      if (env.link.parity_injected) begin
        injected_at = env.now;
        next_phase("parity error sent");
      end
      3:
      if (env.now == injected_at + 20) begin
        stalled_flag = failing(line_write(Stream, 1, line_on_home(Stream, 0, 7, 0), 0, '1));
        push(stalled_flag);
        next_phase("flag write shown on AW during the drain");
      end
      4: begin
        if (env.home.link_resets == 0) begin
          last_activity = env.home.last_activity;
        end else begin
          reset_at = env.now;
          next_phase("link went down");
        end
      end
      5:
      if (env.link_up()) begin
        after_restart.push_back(failing(line_write(Stream, 1, line_on_home(Stream, 0, 5, 0), 0, '1)
                                ));
        after_restart.push_back(line_write(Stream, 4, line_on_home(Stream, 0, 2, 0), 1, '1));
        after_restart.push_back(line_write(9, 5, line_on_home(9, 0, 3, 0), 0, '1));
        foreach (after_restart[k]) push(after_restart[k]);
        next_phase("link up again, ordered, relaxed and other-stream writes");
      end
      6:
      if (settled()) begin
        ras.check(env.apb, "after the restart");
        next_phase("registers read, clearing the fence");
      end
      7:
      if (env.apb.idle()) begin
        clear_fence(Stream);
        next_phase("fence clear written");
      end
      8:
      if (clear_done()) begin
        after_clear = line_write(Stream, 1, line_on_home(Stream, 0, 3, 0), 0, '1);
        push(after_clear);
        next_phase("ordered write after the clear");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    expect_resp(first, AXI_RESP_SLVERR, "drain fence");
    expect_resp(owned, AXI_RESP_SLVERR, "drain fence");
    expect_resp(flag, AXI_RESP_SLVERR, "drain fence");
    expect_resp(stalled_flag, AXI_RESP_SLVERR, "drain fence");
    expect_resp(other, AXI_RESP_OKAY, "drain fence");
    expect_resp(after_restart[0], AXI_RESP_SLVERR, "drain fence");
    expect_resp(after_restart[1], AXI_RESP_OKAY, "drain fence");
    expect_resp(after_restart[2], AXI_RESP_OKAY, "drain fence");
    expect_resp(after_clear, AXI_RESP_OKAY, "drain fence");
    expect_untouched(owned, "drain fence");
    expect_untouched(flag, "drain fence");
    expect_true(stalled_flag.accept_cycle > reset_at, $sformatf(
                "the AW shown during the drain was accepted at %0d, before the link reset at %0d",
                stalled_flag.accept_cycle,
                reset_at
                ));
    rim_tb_log::info(
        $sformatf("drain: last bridge message at %0d, link down at %0d", last_activity, reset_at));
    expect_true(reset_at <= last_activity + cfg.comp_latency + DrainEndBound, $sformatf(
                "the link went down %0d cycles after the last bridge message, bound %0d",
                reset_at - last_activity,
                cfg.comp_latency + DrainEndBound
                ));
  endfunction
endclass

// Selection of the error tests by name
class rim_tb_errors_factory;
  static function rim_tb_test create(rim_tb_env env);
    case (env.cfg.test_name)
      "test_nderr_slow_head": begin
        test_nderr_slow_head t = new(env);
        return t;
      end
      "test_nderr_pair_flag": begin
        test_nderr_pair_flag t = new(env);
        return t;
      end
      "test_fence_target": begin
        test_fence_target t = new(env);
        return t;
      end
      "test_timeout_generations": begin
        test_timeout_generations t = new(env);
        return t;
      end
      "test_poison_merge_refill": begin
        test_poison_merge_refill t = new(env);
        return t;
      end
      "test_fill_uncorrectable_poison": begin
        test_fill_uncorrectable_poison t = new(env);
        return t;
      end
      "test_compdbidresp_error": begin
        test_compdbidresp_error t = new(env);
        return t;
      end
      "test_drain_fences_stream": begin
        test_drain_fences_stream t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
