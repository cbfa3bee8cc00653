// Link fault tests

// CreditGrants that come with their RetryAck while new requests keep coming
// One home refuses about half of the requests and sends each CreditGrant in
// the RetryAck's flit or up to two cycles after it, so a grant never finds
// its home without a refusal that it is owed. A new request must never spend
// such a grant, and every refused request is resent credited.
class test_grant_with_retry_flit extends rim_tb_error_test;
  localparam int unsigned Home = 7;
  localparam int unsigned Streams = 8;
  localparam int unsigned LinesPerPage = PagePieces / NumHomes;
  int unsigned   count;
  rim_tb_axi_txn txns  [$];

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    count = IsLarge ? 160 : 120;
    cfg.pct_retry = 0;
    cfg.aw_gap_max = 0;
    cfg.ar_gap_max = 0;
    cfg.w_lag_max = 1;
    cfg.pct_w_bubble = 0;
    cfg.pct_bready = 100;
    cfg.pct_rready = 100;
    cfg.max_outstanding_writes = 64;
    cfg.max_outstanding_reads = 64;
    cfg.check_owed_grants = 1'b1;
    cfg.max_cycles = 40000;
  endfunction

  virtual function void start();
    line_addr_t  a;
    int unsigned stream;
    int unsigned slot;
    env.home.ports[Home].refuse_pct = 50;
    env.home.ports[Home].grant_with_retry = 1'b1;

    // Give every request its own line on the home
    // Even slots write the whole line (MakeUnique), odd slots read it (ReadOnce).
    for (int unsigned i = 0; i < count; i++) begin
      stream = i % Streams;
      slot = i / Streams;
      a = line_on_home(stream, slot / LinesPerPage, Home, slot % LinesPerPage);
      if (slot % 2 == 0) begin
        txns.push_back(line_write(stream, stream, a, 0, '1));
        env.axi.push_write(txns[$]);
      end else begin
        txns.push_back(line_read(stream, 8 + stream, a));
        env.axi.push_read(txns[$]);
      end
    end
    next_phase($sformatf(
               "%0d writes and reads to home %0d, half refused, grants at once", count, Home));
  endfunction

  virtual function void advance();
    case (phase)
      1:
      if (settled()) begin
        ras.check(env.apb, "after the traffic");
        next_phase("traffic done, reading the error registers");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    rim_tb_port port;
    port = env.home.ports[Home];
    rim_tb_log::info($sformatf(
                     "home %0d: %0d RetryAcks, %0d credited resends, grants %0d in the RetryAck's flit, %0d and %0d cycles after it, %0d later",
                     Home,
                     port.retries,
                     port.credited,
                     port.grant_gaps[0],
                     port.grant_gaps[1],
                     port.grant_gaps[2],
                     port.grant_gaps[3]
                     ));
    rim_tb_log::info($sformatf(
                     "home %0d: %0d new requests sent within %0d cycles of a grant while a refusal waited",
                     Home,
                     port.requests_in_window,
                     cfg.grant_window
                     ));
    foreach (txns[k]) begin
      expect_resp(txns[k], AXI_RESP_OKAY, "grant with its RetryAck");
    end
    expect_true(port.retries >= count / 4, $sformatf(
                "only %0d of %0d requests were refused", port.retries, count));
    expect_true(port.grant_gaps[0] != 0, "no CreditGrant shared the flit of its RetryAck");
    expect_true(port.requests_in_window != 0,
                "no new request was sent while a refusal waited and its grant had just come");
    expect_true(port.credited == port.retries, $sformatf(
                "%0d credited requests for %0d refusals", port.credited, port.retries));
    expect_true(port.retried.size() == 0, $sformatf(
                "%0d refused requests were never resent", port.retried.size()));
    expect_true(env.home.grants_settled(Home), $sformatf(
                "home %0d: %0d grants delivered, %0d spent, %0d owed",
                Home,
                port.grants_delivered,
                port.credited_seen,
                port.grants_owed
                ));
    expect_true(env.home.retry_timeouts == 0, $sformatf(
                "%0d refused requests timed out", env.home.retry_timeouts));
  endfunction
endclass

// Responses whose `home` field names the home after the request's own
// Each case sends one message with the right txn_id and good parity from the
// wrong home. It is neither expected nor late, so the bridge must drop it,
// log ERR_LINK_PROTOCOL and drain and reset the link. The cases run one after
// another, each with its own streams, and +WRONG_HOME_CASE=n runs case n only.
typedef enum int {
  WRONG_HOME_CASE_READ_DATA,
  WRONG_HOME_CASE_MAKE_UNIQUE_COMP,
  WRONG_HOME_CASE_WRITE_BACK_DBID,
  WRONG_HOME_CASE_RETRY_ACK,
  WRONG_HOME_CASE_COUNT
} rim_tb_wrong_home_case_e;

class test_response_wrong_home extends rim_tb_error_test;
  // Cycles allowed from the wrong message to the link reset
  // The drain timeout is 512 cycles, since the dropped response never comes.
  localparam int unsigned ResetLimit = 1500;
  localparam int unsigned BystanderLatency = 300;

  rim_tb_wrong_home_case_e cases[$];
  int unsigned current;
  rim_tb_axi_txn target[WRONG_HOME_CASE_COUNT];
  rim_tb_axi_txn bystander[WRONG_HOME_CASE_COUNT];
  bit reset_seen[WRONG_HOME_CASE_COUNT];
  int unsigned resets_before;
  int unsigned sent_before;
  cycle_t sent_at;
  bit forced;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    int selected;
    cfg.own_spread = 0;
    cfg.pct_retry  = 0;
    cfg.pct_bready = 100;
    cfg.pct_rready = 100;
    cfg.max_cycles = 40000;
    if ($value$plusargs("WRONG_HOME_CASE=%d", selected)) begin
      cases.push_back(rim_tb_wrong_home_case_e'(selected));
    end else begin
      for (int c = 0; c < WRONG_HOME_CASE_COUNT; c++) begin
        cases.push_back(rim_tb_wrong_home_case_e'(c));
      end
    end
  endfunction

  virtual function void start();
    void'(env.apb.write(RegLinkControl, 32'd2, "RegLinkControl"));
    current = 0;
    next_phase("drain timeout of 512 cycles written");
  endfunction

  function int unsigned case_stream(rim_tb_wrong_home_case_e c);
    return 1 + int'(c);
  endfunction

  // Queue one case: the faulty answer and a write of another stream in flight
  function void begin_case(rim_tb_wrong_home_case_e c);
    int unsigned stream;
    int unsigned home;
    line_addr_t  a;
    line_addr_t  other;
    rim_tb_hline ln;
    stream = case_stream(c);
    home = 2 + int'(c);
    a = line_on_home(stream, 0, home, 0);
    other = line_on_home(stream + 8, 0, (home + 4) % NumHomes, 0);
    ln = env.home.get_line(a);
    set_latency(other, BystanderLatency);

    // The bystander waits for its grant when the drain begins, so it fails
    // It goes first, so that its AW is taken before the drain stops AW.
    bystander[c] = failing(line_write(stream + 8, 3, other, 0, '1));
    push(bystander[c]);
    case (c)
      WRONG_HOME_CASE_READ_DATA: begin
        ln.wrong_home = WRONG_HOME_READ_DATA;
        target[c] = failing(line_read(stream, 1, a));
        env.axi.push_read(target[c]);
        ras.fence(stream + 8);
      end
      WRONG_HOME_CASE_MAKE_UNIQUE_COMP: begin
        ln.wrong_home = WRONG_HOME_GRANT;
        target[c] = failing(line_write(stream, 1, a, 0, '1));
        push(target[c]);
        ras.fence(stream);
        ras.fence(stream + 8);
      end
      WRONG_HOME_CASE_WRITE_BACK_DBID: begin
        // The write commits and gets B before its write-back is answered
        ln.wrong_home = WRONG_HOME_WRITE_BACK_DBID;
        target[c] = line_write(stream, 1, a, 0, '1);
        push(target[c]);
        ras.fence(stream);
        ras.fence(stream + 8);
      end
      default: begin
        ln.wrong_home = WRONG_HOME_RETRY_ACK;
        env.home.ports[home].force_retries = 1;
        target[c] = failing(line_read(stream, 1, a));
        env.axi.push_read(target[c]);
        ras.fence(stream + 8);
      end
    endcase

    // A Small-build CompData has two flits, and whether the bridge counts the
    // second flit of a dropped message as a second violation is left open.
    if (c == WRONG_HOME_CASE_READ_DATA && BeatsPerLine > 1) begin
      ras.overflow_unknown = 1'b1;
    end
    ras.event_seen(ERR_LINK_PROTOCOL, -1, -1, '0, 1'b0);
    if (c == WRONG_HOME_CASE_WRITE_BACK_DBID) begin
      ras.event_seen(ERR_LOST_LINE, int'(stream), -1, a, 1'b0);
    end
    resets_before = env.home.link_resets;
    sent_before   = env.home.wrong_home_sent;
    forced        = 1'b0;
  endfunction

  virtual function void advance();
    rim_tb_wrong_home_case_e c;
    note_clear();
    if (current < cases.size()) begin
      c = cases[current];
    end
    case (phase)
      1:
      if (env.apb.idle()) begin
        begin_case(c);
        next_phase($sformatf("case %s: request queued", c.name()));
      end
      2:
      if (env.home.wrong_home_sent != sent_before) begin
        sent_at = env.now;
        next_phase($sformatf("case %s: wrong-home message sent", c.name()));
      end
      3:
      if (env.home.link_resets != resets_before) begin
        reset_seen[c] = !forced;
        next_phase($sformatf(
                   "case %s: link reset %0d cycles after the message", c.name(), env.now - sent_at
                   ));
      end else if (!forced && env.now > sent_at + ResetLimit && env.apb.idle()) begin
        // Request a drain, so that the homes forget the message and the next case starts clean
        rim_tb_log::error("test", $sformatf(
                          "case %s: no link reset within %0d cycles of the wrong-home message",
                          c.name(),
                          ResetLimit
                          ));
        void'(env.apb.write(RegControl, 32'h2, "RegControl drain request"));
        forced = 1'b1;
      end
      4:
      if (settled()) begin
        ras.check(env.apb, $sformatf("after case %s", c.name()));
        next_phase($sformatf("case %s: registers read", c.name()));
      end
      5:
      if (env.apb.idle()) begin
        void'(env.apb.write(RegIrqStatus, 32'hFFFF_FFFF, "RegIrqStatus clear"));
        void'(env.apb.write(RegFirstError, 32'h8000_0000, "RegFirstError clear"));
        void'(env.apb.write(RegErrorOverflow, 32'h1, "RegErrorOverflow clear"));
        ras.clear_log();
        current++;
        if (current < cases.size()) begin
          phase = 0;
          next_phase("error log cleared, next case");
        end else begin
          next_phase("error log cleared, every case done");
        end
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    foreach (cases[k]) begin
      rim_tb_wrong_home_case_e c;
      c = cases[k];
      expect_true(reset_seen[c], $sformatf("case %s: the link was not reset", c.name()));
      expect_resp(target[c], c == WRONG_HOME_CASE_WRITE_BACK_DBID ? AXI_RESP_OKAY : AXI_RESP_SLVERR,
                  c.name());
      expect_resp(bystander[c], AXI_RESP_SLVERR, c.name());
      if (c == WRONG_HOME_CASE_MAKE_UNIQUE_COMP) begin
        expect_untouched(target[c], c.name());
      end
    end
    expect_true(env.home.wrong_home_sent == cases.size(), $sformatf(
                "%0d wrong-home messages sent for %0d cases", env.home.wrong_home_sent, cases.size()
                ));
  endfunction
endclass

// Selection of the link fault tests by name
class rim_tb_link_faults_factory;
  static function rim_tb_test create(rim_tb_env env);
    case (env.cfg.test_name)
      "test_grant_with_retry_flit": begin
        test_grant_with_retry_flit t = new(env);
        return t;
      end
      "test_response_wrong_home": begin
        test_response_wrong_home t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
