// Write-back refusal, dropped CompDBIDResp and late write grant tests

// How the WriteBackFull of the committed write goes wrong
typedef enum int {
  WB_RETRY_ACK,
  WB_RETRY_ACK_SNOOPED,
  WB_DBID_PARITY
} rim_tb_wb_fault_e;

// A committed write whose write-back cannot finish
// The home either refuses the WriteBackFull with RetryAck, a link protocol
// violation, or sends its CompDBIDResp with bad parity, which the bridge
// drops. Either starts the link drain while the tracker still holds the
// committed line, and a write of another stream still waits for its grant.
// The drain must end, by its timeout or, with drain_timeout zero, when
// nothing else is left, and the link must come back up. A committed line
// that no snoop took is logged as ERR_LOST_LINE and fences its stream. A
// snoop during the drain takes the line with SnpRespData instead.
class rim_tb_write_back_fault_test extends rim_tb_gap_test;
  localparam int unsigned LostStream = 6;
  localparam int unsigned WaitingStream = 7;
  localparam int unsigned OtherStream = 9;
  localparam int unsigned WaitingLatency = 400;
  localparam int unsigned DrainSlack = 300;
  localparam int unsigned UntimedDrainLimit = 3000;
  localparam int unsigned SnoopDelay = 20;

  rim_tb_wb_fault_e fault;
  int unsigned drain_steps;
  line_addr_t line;
  rim_tb_axi_txn committed;
  rim_tb_axi_txn waiting;
  rim_tb_axi_txn after_restart[$];
  rim_tb_axi_txn after_clear[$];
  bit expect_lost;
  int tag;
  cycle_t fault_at;
  cycle_t reset_at;
  cycle_t reset_limit;

  function new(rim_tb_env env, rim_tb_wb_fault_e fault, int unsigned drain_steps);
    super.new(env);
    this.fault = fault;
    this.drain_steps = drain_steps;
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.pct_rready = 100;
    cfg.max_cycles = 30000;
  endfunction

  virtual function void start();
    rim_tb_hline ln;
    void'(env.apb.write(RegLinkControl, 32'(drain_steps), "RegLinkControl"));
    line = line_on_home(LostStream, 0, 2, 0);
    ln   = env.home.get_line(line);
    if (fault == WB_DBID_PARITY) begin
      ln.dbid_parity_errors = 1;
    end else begin
      ln.write_back_retries = 1;
    end
    expect_lost = fault != WB_RETRY_ACK_SNOOPED;
    set_latency(line_on_home(WaitingStream, 0, 5, 0), WaitingLatency);
    committed = line_write(LostStream, 1, line, 0, '1);
    waiting   = failing(line_write(WaitingStream, 2, line_on_home(WaitingStream, 0, 5, 0), 0, '1));
    next_phase($sformatf(
               "drain timeout of %0d steps, then a write whose write-back fails (%s)",
               drain_steps,
               fault.name()
               ));
  endfunction

  function string fault_name();
    if (fault == WB_DBID_PARITY) begin
      return "bad CompDBIDResp";
    end
    return "RetryAck";
  endfunction

  // Whether the fault has reached the bridge
  function bit fault_seen();
    if (fault == WB_DBID_PARITY) begin
      return env.home.dropped_dbids != 0 && env.link.parity_injected;
    end
    return committed.pieces[0].bound && watch.find_tag(
        WIRE_RSP_IN, RSP_RETRY_ACK, committed.pieces[0].tag, 0
    ) != null;
  endfunction

  // Declare the log entries, fences and drain bound that must follow
  function void expect_after_fault();
    tag = int'(committed.pieces[0].tag);
    ras.event_seen(fault == WB_DBID_PARITY ? ERR_LINK_PARITY : ERR_LINK_PROTOCOL, -1, -1, '0, 1'b0);

    // Expect the write-back timeout that ends a drain without its own timeout
    // The dropped CompDBIDResp leaves the line stranded only once its wait
    // has timed out, as the errors chapter gives under stranded lines.
    if (fault == WB_DBID_PARITY && drain_steps == 0) begin
      ras.event_seen(ERR_WB_TIMEOUT, LostStream, -1, line, 1'b0);
    end
    if (expect_lost) begin
      ras.event_seen(ERR_LOST_LINE, LostStream, -1, line, 1'b1);
      ras.fence(LostStream);
    end
    ras.fence(WaitingStream);
    reset_limit = drain_steps == 0 ? UntimedDrainLimit : 256 * drain_steps + DrainSlack;
    if (fault == WB_RETRY_ACK_SNOOPED) begin
      env.home.cpu_request(0, line, 1'b0, 1'b0, env.now + SnoopDelay);
    end
  endfunction

  virtual function void advance();
    watch.sample();
    note_clear();
    case (phase)
      1:
      if (!committed.accepted) begin
        if (env.apb.idle() && env.axi.aw_q.size() == 0 && env.axi.aw_cur == null) begin
          push(committed);
          push(waiting);
        end
      end else if (fault_seen()) begin
        fault_at = env.now;
        expect_after_fault();
        next_phase($sformatf(
                   "%s delivered for tag 0x%0h, the drain must end within %0d cycles",
                   fault_name(),
                   tag,
                   reset_limit
                   ));
      end
      2:
      if (env.home.link_resets != 0) begin
        reset_at = env.link.req_fall_cycle;
        next_phase($sformatf("link went down %0d cycles after the fault", reset_at - fault_at));
      end else if (env.now > fault_at + reset_limit) begin
        rim_tb_log::error("test", $sformatf(
                          "no link reset within %0d cycles of the fault with drain_timeout %0d",
                          reset_limit,
                          drain_steps
                          ));
        env.finish();
      end
      3:
      if (env.link_up()) begin
        after_restart.push_back(line_write(LostStream, 4, line_on_home(LostStream, 0, 4, 0), 0, '1
                                ));
        if (expect_lost) begin
          void'(failing(after_restart[$]));
        end
        after_restart.push_back(
            failing(line_write(WaitingStream, 5, line_on_home(WaitingStream, 0, 6, 0), 0, '1)));
        after_restart.push_back(line_write(OtherStream, 6, line_on_home(OtherStream, 0, 1, 0), 0, '1
                                ));
        foreach (after_restart[k]) push(after_restart[k]);
        next_phase("link up again, ordered writes on every stream");
      end
      4:
      if (settled()) begin
        ras.check(env.apb, "after the link reset");
        next_phase("registers read, clearing the fences");
      end
      5:
      if (env.apb.idle()) begin
        clear_fence(LostStream);
        clear_fence(WaitingStream);
        next_phase("fence clears written");
      end
      6:
      if (env.apb.idle() && clear_done()) begin
        after_clear.push_back(line_write(LostStream, 8, line, 0, '1));
        after_clear.push_back(line_write(
                              WaitingStream, 9, line_on_home(WaitingStream, 0, 1, 0), 0, '1));
        foreach (after_clear[k]) push(after_clear[k]);
        next_phase("ordered writes after the clears, one to the faulted line");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    rim_tb_wire_event found[$];
    int unsigned resent;
    int unsigned write_back_data;
    rim_tb_hline ln;
    ln = env.home.get_line(line);
    expect_resp(committed, AXI_RESP_OKAY, "write-back fault");
    expect_resp(waiting, AXI_RESP_SLVERR, "write-back fault");
    foreach (after_restart[k]) begin
      expect_resp(after_restart[k], after_restart[k].must_fail ? AXI_RESP_SLVERR : AXI_RESP_OKAY,
                  "write-back fault");
    end
    foreach (after_clear[k]) begin
      expect_resp(after_clear[k], AXI_RESP_OKAY, "write-back fault");
    end
    expect_true(env.home.link_resets == 1, $sformatf(
                "%0d link resets, expected 1", env.home.link_resets));
    if (fault == WB_DBID_PARITY) begin
      expect_true(env.home.dropped_dbids == 1, "the CompDBIDResp with bad parity was never sent");
    end else begin
      expect_true(env.home.write_back_refusals == 1, "the WriteBackFull was never refused");
    end

    // The WriteBackFull goes once, and no WriteBack data follows it
    watch.all_line(WIRE_REQ, REQ_WRITE_BACK_FULL, line, 0, found);
    resent = 0;
    foreach (found[k]) begin
      if (found[k].cycle < reset_at) begin
        resent++;
      end
    end
    expect_true(resent == 1, $sformatf(
                "%0d WriteBackFull for the faulted line before the link reset, expected 1", resent
                ));
    write_back_data = 0;
    foreach (watch.events[i]) begin
      if (watch.events[i].kind == WIRE_DAT_OUT && watch.events[i].txn_id == tag &&
          watch.events[i].opcode inside {DAT_WRITE_BACK, DAT_WRITE_BACK_CANCEL} &&
          watch.events[i].cycle >= fault_at && watch.events[i].cycle < reset_at) begin
        write_back_data++;
      end
    end
    expect_true(write_back_data == 0, $sformatf(
                "%0d WriteBack data flits for tag 0x%0h after the fault", write_back_data, tag));

    // The snoop takes the committed line, otherwise only the write after the clear reaches it
    if (fault == WB_RETRY_ACK_SNOOPED) begin
      expect_true(ln.supplies == 1 && committed.pieces[0].data_seen, $sformatf(
                  "%0d snoop supplies of the refused line, expected 1", ln.supplies));
    end else begin
      expect_true(ln.supplies == 0 && !committed.pieces[0].data_seen, $sformatf(
                  "%0d snoop supplies of the lost line, expected none", ln.supplies));
    end
    expect_true(after_clear.size() != 0 && after_clear[0].pieces[0].data_seen,
                "the write after the clear never reached the faulted line");
    rim_tb_log::info($sformatf(
                     "write-back fault: fault at %0d, link down at %0d, drain timeout %0d",
                     fault_at,
                     reset_at,
                     drain_steps
                     ));
  endfunction
endclass

// A write's grant sent after the write timed out
// The write fails with SLVERR and fences its stream. Its Comp then comes as a
// late response, which the bridge must answer with CompAck at once without
// keeping the line, so a CPU load of the line needs no snoop and an ordered
// write after the fence clear gets the line again.
class test_write_grant_after_timeout extends rim_tb_gap_test;
  localparam int unsigned Stream = 3;
  localparam int unsigned OtherStream = 10;
  localparam int unsigned TimeoutBase = 100;
  localparam int unsigned GrantLatency = 900;
  localparam int unsigned AckBound = 16;

  line_addr_t line;
  rim_tb_axi_txn victim;
  rim_tb_axi_txn later;
  rim_tb_axi_txn other;
  rim_tb_axi_txn after_clear;
  int victim_tag;
  cycle_t grant_at;
  cycle_t ack_at;
  int unsigned snoops_before;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.pct_rready = 100;
    cfg.max_cycles = 20000;
  endfunction

  virtual function void start();
    rim_tb_hline ln;

    // Time a wait out after 200 to 300 cycles
    void'(env.apb.write(RegTimeoutBase, 32'(TimeoutBase), "RegTimeoutBase"));
    line = line_on_home(Stream, 0, 3, 0);
    ln = env.home.get_line(line);
    ln.latency_override = GrantLatency;
    ln.late_grants = 1;
    victim = failing(line_write(Stream, 1, line, 0, '1));
    later = failing(line_write(Stream, 1, line_on_home(Stream, 0, 5, 0), 0, '1));
    other = line_write(OtherStream, 2, line_on_home(OtherStream, 0, 5, 0), 0, '1);
    next_phase($sformatf(
               "a write whose grant comes after %0d cycles, past its timeout", GrantLatency));
  endfunction

  virtual function void advance();
    rim_tb_wire_event e;
    rim_tb_hline ln;
    watch.sample();
    note_clear();
    ln = env.home.get_line(line);
    case (phase)
      1:
      if (!victim.accepted) begin
        if (env.apb.idle() && env.axi.aw_q.size() == 0 && env.axi.aw_cur == null) begin
          push(victim);
          push(later);
          push(other);
        end
      end else if (victim.answered) begin
        victim_tag = int'(victim.pieces[0].tag);
        expect_true(ln.grants == 0, "the grant was sent before the write was answered");
        ras.event_seen(ERR_WRITE_TIMEOUT, Stream, tracker_of(victim), line, 1'b1);
        ras.event_seen(ERR_LATE_RESPONSE, -1, -1, '0, 1'b0);
        ras.fence(Stream);
        next_phase($sformatf("write answered at %0d, waiting for its late grant", env.now));
      end
      2: begin
        e = watch.find_tag(WIRE_RSP_IN, RSP_COMP, victim_tag, 0);
        if (e != null) begin
          grant_at = e.cycle;
          next_phase("late Comp delivered");
        end
      end
      3: begin
        e = watch.find_tag(WIRE_RSP_OUT, RSP_COMP_ACK, victim_tag, grant_at);
        if (e != null) begin
          ack_at = e.cycle;
          expect_true(ack_at <= grant_at + AckBound, $sformatf(
                      "CompAck of the late grant %0d cycles after it, bound %0d",
                      ack_at - grant_at,
                      AckBound
                      ));
          snoops_before = ln.snoops;
          env.home.cpu_request(1, line, 1'b0, 1'b0, env.now + 4);
          next_phase("late grant answered, CPU load of the line");
        end else if (env.now > grant_at + AckBound) begin
          rim_tb_log::error("test", $sformatf(
                            "no CompAck within %0d cycles of the late grant", AckBound));
          env.finish();
        end
      end
      4:
      if (settled() && env.home.cpu_loads == 1) begin
        ras.check(env.apb, "after the late grant");
        void'(env.apb.read_check(RegLateResponses, 32'd1, '1, "RegLateResponses"));
        next_phase("registers read, clearing the fence");
      end
      5:
      if (env.apb.idle()) begin
        clear_fence(Stream);
        next_phase("fence clear written");
      end
      6:
      if (clear_done()) begin
        after_clear = line_write(Stream, 1, line, 0, '1);
        ln.latency_override = 0;
        push(after_clear);
        next_phase("ordered write to the line after the clear");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    rim_tb_hline ln;
    rim_tb_wire_event found[$];
    ln = env.home.get_line(line);
    expect_resp(victim, AXI_RESP_SLVERR, "late write grant");
    expect_resp(later, AXI_RESP_SLVERR, "late write grant");
    expect_resp(other, AXI_RESP_OKAY, "late write grant");
    expect_resp(after_clear, AXI_RESP_OKAY, "late write grant");
    expect_true(env.home.late_grants_answered == 1, $sformatf(
                "%0d late grants answered, expected 1", env.home.late_grants_answered));
    expect_true(!victim.pieces[0].data_seen, "the timed-out write reached its home");
    expect_true(
        ln.snoops == snoops_before, $sformatf(
        "%0d snoops of the line after the late grant, expected none", ln.snoops - snoops_before));
    expect_true(after_clear.pieces[0].data_seen,
                "the write after the clear never reached its home");
    watch.all_line(WIRE_REQ, REQ_EVICT, line, 0, found);
    expect_true(found.size() == 0, $sformatf(
                "%0d Evict for the line of the late grant, expected none", found.size()));
    watch.all_line(WIRE_REQ, REQ_WRITE_BACK_FULL, line, 0, found);
    expect_true(
        found.size() == 1, $sformatf(
        "%0d WriteBackFull for the line, expected 1 from the write after the clear", found.size()));
    rim_tb_log::info($sformatf("late grant: Comp at %0d, CompAck at %0d", grant_at, ack_at));
  endfunction
endclass

class rim_tb_writeback_factory;
  static function rim_tb_test create(rim_tb_env env);
    case (env.cfg.test_name)
      "test_write_back_retry_ack": begin
        rim_tb_write_back_fault_test t = new(env, WB_RETRY_ACK, 2);
        return t;
      end
      "test_write_back_retry_ack_untimed": begin
        rim_tb_write_back_fault_test t = new(env, WB_RETRY_ACK, 0);
        return t;
      end
      "test_write_back_retry_ack_snooped": begin
        rim_tb_write_back_fault_test t = new(env, WB_RETRY_ACK_SNOOPED, 2);
        return t;
      end
      "test_dbid_parity_drop": begin
        rim_tb_write_back_fault_test t = new(env, WB_DBID_PARITY, 2);
        return t;
      end
      "test_dbid_parity_drop_untimed": begin
        rim_tb_write_back_fault_test t = new(env, WB_DBID_PARITY, 0);
        return t;
      end
      "test_write_grant_after_timeout": begin
        test_write_grant_after_timeout t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
