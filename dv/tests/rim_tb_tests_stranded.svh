// Stranded write-back top-level tests

// Common flow of the stranded-line tests
// A committed write of the lost stream gets no CompDBIDResp that the bridge
// can take, while a write of another stream waits for its grant. The drain
// timeout is off, so only the stranding of the committed line can end the
// drain. The link must go down, the line must be logged as lost and its
// stream fenced, and both streams must work again after the fence clears.
class rim_tb_stranded_test extends rim_tb_gap_test;
  localparam int unsigned LostStream = 6;
  localparam int unsigned WaitStream = 7;
  localparam int unsigned OtherStream = 9;
  // Grant the waiting write only after the drain has begun, but before a
  // timeout base of 100 cycles can time its wait out
  localparam int unsigned WaitLatency = 170;

  line_addr_t lost_line;
  rim_tb_axi_txn committed;
  rim_tb_axi_txn waiting;
  rim_tb_axi_txn fenced[$];
  rim_tb_axi_txn fine[$];
  cycle_t write_back_at;
  cycle_t reset_at;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.pct_rready = 100;
    cfg.max_cycles = 30000;
  endfunction

  // Set up the home of the lost line
  virtual function void arm(rim_tb_hline lost);
  endfunction

  // Declare the events of the stimulus in the register reference
  virtual function void declare_events();
  endfunction

  // Check when the link went down
  virtual function void check_reset_time();
  endfunction

  virtual function void start();
    // No drain timeout
    void'(env.apb.write(RegLinkControl, 32'd0, "RegLinkControl"));
    lost_line = line_on_home(LostStream, 0, 2, 0);
    arm(env.home.get_line(lost_line));
    set_latency(line_on_home(WaitStream, 0, 5, 0), WaitLatency);
    committed = line_write(LostStream, 1, lost_line, 0, '1);
    waiting   = failing(line_write(WaitStream, 2, line_on_home(WaitStream, 0, 5, 0), 0, '1));
    next_phase("a write whose WriteBackFull gets no usable answer, another stream waiting");
  endfunction

  virtual function void advance();
    watch.sample();
    note_clear();
    case (phase)
      1:
      if (env.apb.idle() && !committed.accepted && env.axi.aw_q.size() == 0 &&
          env.axi.aw_cur == null) begin
        push(committed);
        push(waiting);
      end else if (env.home.write_backs + env.home.write_back_refusals == 1) begin
        write_back_at = env.now;
        declare_events();
        ras.fence(LostStream);
        ras.fence(WaitStream);
        next_phase("WriteBackFull sent, waiting for the drain to end");
      end
      2:
      if (env.home.link_resets != 0) begin
        reset_at = env.link.req_fall_cycle;
        rim_tb_log::info($sformatf(
                         "link request fell at %0d, %0d cycles after the WriteBackFull",
                         reset_at,
                         reset_at - write_back_at
                         ));
        check_reset_time();
        next_phase("link went down");
      end
      3:
      if (env.link_up()) begin
        fenced.push_back(failing(line_write(LostStream, 4, line_on_home(LostStream, 0, 4, 0), 0, '1)
                         ));
        fine.push_back(line_write(LostStream, 5, line_on_home(LostStream, 0, 7, 0), 1, '1));
        fine.push_back(line_write(OtherStream, 6, line_on_home(OtherStream, 0, 1, 0), 0, '1));
        foreach (fenced[k]) push(fenced[k]);
        foreach (fine[k]) push(fine[k]);
        next_phase("link up again, writes on the fenced stream and on another");
      end
      4:
      if (settled()) begin
        ras.check(env.apb, "after the link reset");
        next_phase("registers read, clearing both fences");
      end
      5:
      if (env.apb.idle()) begin
        clear_fence(LostStream);
        clear_fence(WaitStream);
        next_phase("fence clears written");
      end
      6:
      if (env.apb.idle() && clear_done()) begin
        fine.push_back(line_write(LostStream, 8, line_on_home(LostStream, 0, 5, 0), 0, '1));
        fine.push_back(line_write(WaitStream, 9, line_on_home(WaitStream, 0, 1, 0), 0, '1));
        push(fine[$-1]);
        push(fine[$]);
        next_phase("ordered writes after the clears");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    int unsigned lost_write_backs;

    // Count the WriteBackFulls of the lost line, which is never sent again
    lost_write_backs = 0;
    foreach (watch.events[i]) begin
      if (watch.events[i].kind == WIRE_REQ && watch.events[i].opcode == REQ_WRITE_BACK_FULL &&
          watch.events[i].line_addr == lost_line) begin
        lost_write_backs++;
      end
    end
    expect_true(env.home.link_resets == 1, $sformatf(
                "%0d link resets, expected 1", env.home.link_resets));
    expect_true(lost_write_backs == 1, $sformatf(
                "%0d WriteBackFulls of the lost line, expected 1", lost_write_backs));
    expect_resp(committed, AXI_RESP_OKAY, "stranded line");
    expect_resp(waiting, AXI_RESP_SLVERR, "stranded line");
    foreach (fenced[k]) begin
      expect_resp(fenced[k], AXI_RESP_SLVERR, "stranded line");
    end
    foreach (fine[k]) begin
      expect_resp(fine[k], AXI_RESP_OKAY, "stranded line");
    end
  endfunction
endclass

// A RetryAck to a WriteBackFull with every timeout off
// The home refuses the WriteBackFull, which it never does. Neither the drain
// timeout nor the completion timeout can end the drain, so the link goes down
// only because the refused tracker strands its line and stops holding the
// drain. The write that waits on another stream is answered 170 cycles
// after its request, so the drain must end soon after its Evict.
class test_write_back_retry_drain extends rim_tb_stranded_test;
  localparam int unsigned DrainEndLimit = 1000;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void arm(rim_tb_hline lost);
    void'(env.apb.write(RegTimeoutBase, 32'd0, "RegTimeoutBase"));
    lost.write_back_retries = 1;
  endfunction

  virtual function void declare_events();
    ras.event_seen(ERR_LINK_PROTOCOL, -1, -1, '0, 1'b0);
    ras.event_seen(ERR_LOST_LINE, LostStream, -1, lost_line, 1'b0);
  endfunction

  virtual function void check_reset_time();
    expect_true(reset_at - write_back_at < DrainEndLimit, $sformatf(
                "the drain took %0d cycles after the refused WriteBackFull, limit %0d",
                reset_at - write_back_at,
                DrainEndLimit
                ));
  endfunction

  virtual function void advance();
    super.advance();
    if (phase == 2 && env.now > write_back_at + 4 * DrainEndLimit) begin
      rim_tb_log::error("test", "the link never went down after the refused WriteBackFull");
      env.finish();
    end
  endfunction

  virtual function void check_end();
    rim_tb_wire_event retry;
    super.check_end();
    retry = committed.pieces[0].bound ?
        watch.find_tag(WIRE_RSP_IN, RSP_RETRY_ACK, committed.pieces[0].tag, 0) : null;
    expect_true(retry != null, "set-up: the WriteBackFull was not refused");
  endfunction
endclass

// A CompDBIDResp dropped with the drain timeout off
// The home answers the WriteBackFull with a response error, which the bridge
// drops as a link protocol violation. The completion timeout then strands the
// line during the drain, between two and three timeout bases after the
// WriteBackFull, and the drain ends there.
class test_compdbidresp_drop_drain extends rim_tb_stranded_test;
  localparam int unsigned TimeoutBase = 100;
  localparam int unsigned DrainEndSlack = 100;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void arm(rim_tb_hline lost);
    void'(env.apb.write(RegTimeoutBase, 32'(TimeoutBase), "RegTimeoutBase"));
    lost.dbid_errors = 1;
  endfunction

  virtual function void declare_events();
    ras.event_seen(ERR_LINK_PROTOCOL, -1, -1, '0, 1'b0);
    ras.event_seen(ERR_WB_TIMEOUT, LostStream, -1, lost_line, 1'b0);
    ras.event_seen(ERR_LOST_LINE, LostStream, -1, lost_line, 1'b0);
  endfunction

  virtual function void check_reset_time();
    expect_true(reset_at >= write_back_at + 2 * TimeoutBase, $sformatf(
                "the link went down %0d cycles after the WriteBackFull, before its wait could time out",
                reset_at - write_back_at
                ));
    expect_true(reset_at < write_back_at + 3 * TimeoutBase + DrainEndSlack, $sformatf(
                "the link went down %0d cycles after the WriteBackFull, limit %0d",
                reset_at - write_back_at,
                3 * TimeoutBase + DrainEndSlack
                ));
  endfunction

  virtual function void advance();
    super.advance();
    if (phase == 2 && env.now > write_back_at + 10 * TimeoutBase) begin
      rim_tb_log::error("test", "the link never went down after the dropped CompDBIDResp");
      env.finish();
    end
  endfunction

  virtual function void check_end();
    super.check_end();
    expect_true(env.home.bad_dbids == 1, "set-up: the CompDBIDResp error was never sent");
  endfunction
endclass

// Selection of the stranded-line tests by name
class rim_tb_stranded_factory;
  static function rim_tb_test create(rim_tb_env env);
    case (env.cfg.test_name)
      "test_write_back_retry_drain": begin
        test_write_back_retry_drain t = new(env);
        return t;
      end
      "test_compdbidresp_drop_drain": begin
        test_compdbidresp_drop_drain t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
