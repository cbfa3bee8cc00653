// Coverage-hole top-level tests

// A write whose grant never comes in time
// The victim write's home answers its MakeUnique only after 1,500 cycles,
// while waits time out after 400 to 600 cycles. The victim fails with
// ERR_WRITE_TIMEOUT and fences its stream whatever its ordering class. The
// later ordered write and the later write of the victim's pair own their
// lines but wait behind the victim, so they fail at their permission. The
// ID-ordered write of another pair arrives 300 cycles after the victim and
// gets its grant after the fence is set but before its own wait could time
// out, so it fails too. A later relaxed write goes on. The late Comp is
// answered with CompAck and the line is not kept, so a CPU store to it
// afterwards must be answered with SnpResp.
class rim_tb_write_timeout_test extends rim_tb_error_test;
  localparam int unsigned Stream = 3;
  localparam int unsigned OtherStream = 4;
  localparam int unsigned TimeoutBase = 200;
  localparam int unsigned VictimLatency = 1500;
  localparam int unsigned OtherPairDelay = 300;
  localparam int unsigned OtherPairLatency = 350;

  int unsigned victim_class;
  rim_tb_axi_txn earlier;
  rim_tb_axi_txn victim;
  rim_tb_axi_txn later_ordered;
  rim_tb_axi_txn later_same_pair;
  rim_tb_axi_txn later_other_pair;
  rim_tb_axi_txn later_relaxed;
  rim_tb_axi_txn other;
  rim_tb_axi_txn after_clear;
  line_addr_t victim_line;
  cycle_t store_due;

  function new(rim_tb_env env, int unsigned victim_class);
    super.new(env);
    this.victim_class = victim_class;
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.max_cycles = 20000;
  endfunction

  virtual function void start();
    // Time out a wait after 400 to 600 cycles
    void'(env.apb.write(RegTimeoutBase, 32'(TimeoutBase), "RegTimeoutBase"));
    next_phase("timeout base written");
  endfunction

  function void push_writes();
    victim_line = line_on_home(Stream, 0, 1, 0);
    set_latency(victim_line, VictimLatency);
    earlier = line_write(Stream, 7, line_on_home(Stream, 0, 2, 0), 0, '1);
    victim = failing(line_write(Stream, 7, victim_line, victim_class, '1));

    later_ordered = failing(line_write(Stream, 8, line_on_home(Stream, 0, 4, 0), 0, '1));
    later_same_pair = failing(line_write(Stream, 7, line_on_home(Stream, 0, 5, 0), 2, '1));
    later_relaxed = line_write(Stream, 10, line_on_home(Stream, 0, 7, 0), 1, '1);
    other = line_write(OtherStream, 11, line_on_home(OtherStream, 0, 1, 0), 0, '1);
    push(earlier);
    push(victim);
    push(later_ordered);
    push(later_same_pair);
    push(later_relaxed);
    push(other);
  endfunction

  virtual function void advance();
    rim_tb_hline ln;
    note_clear();
    case (phase)
      1:
      if (env.apb.idle()) begin
        push_writes();
        next_phase($sformatf(
                   "%s write with a grant after %0d cycles, three writes behind it",
                   victim_class == 0 ? "ordered" : victim_class == 1 ? "relaxed" : "ID-ordered",
                   VictimLatency
                   ));
      end
      2:
      if (env.now == phase_cycle + OtherPairDelay) begin
        set_latency(line_on_home(Stream, 0, 6, 0), OtherPairLatency);
        later_other_pair = failing(line_write(Stream, 9, line_on_home(Stream, 0, 6, 0), 2, '1));
        push(later_other_pair);
        next_phase("ID-ordered write of another pair, its grant due after the victim's timeout");
      end
      3:
      if (victim.answered && victim.pieces[0].bound) begin
        // Store to the line once the late Comp is surely answered
        store_due = victim.pieces[0].request_cycle + VictimLatency + 100;
        env.home.cpu_request(0, victim_line, 1'b1, 1'b0, store_due);
        next_phase(
            $sformatf(
            "victim answered at %0d, CPU store to its line at %0d", victim.answer_cycle, store_due
            ));
      end
      4: begin
        ln = env.home.get_line(victim_line);
        if (env.now > store_due && ln.ops.size() == 0 && !ln.bridge_owned) begin
          env.home.forget_tag(victim.pieces[0].tag);
          next_phase("CPU store done, the victim's tag is over at the home");
        end
      end
      5:
      if (settled()) begin
        ras.event_seen(ERR_WRITE_TIMEOUT, Stream, tracker_of(victim), victim_line, 1'b1);
        ras.event_seen(ERR_LATE_RESPONSE, -1, -1, '0, 1'b0);
        ras.fence(Stream);
        ras.check(env.apb, "after the write timeout");
        void'(env.apb.read_check(RegLateResponses, 32'd1, '1, "RegLateResponses"));
        expect_true(!victim.pieces[0].data_seen, "write timeout: the victim reached its home");
        expect_untouched(later_ordered, "write timeout");
        expect_untouched(later_same_pair, "write timeout");
        expect_untouched(later_other_pair, "write timeout");
        next_phase("registers read, clearing the fence");
      end
      6:
      if (env.apb.idle()) begin
        clear_fence(Stream);
        ras.check(env.apb, "after the fence clear");
        next_phase("fence clear written");
      end
      7:
      if (clear_done()) begin
        after_clear = line_write(Stream, 7, line_on_home(Stream, 0, 3, 0), 0, '1);
        push(after_clear);
        next_phase("ordered write after the clear");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    rim_tb_hline ln;
    expect_resp(earlier, AXI_RESP_OKAY, "write timeout");
    expect_resp(victim, AXI_RESP_SLVERR, "write timeout");
    expect_resp(later_ordered, AXI_RESP_SLVERR, "write timeout");
    expect_resp(later_same_pair, AXI_RESP_SLVERR, "write timeout");
    expect_resp(later_other_pair, AXI_RESP_SLVERR, "write timeout");
    expect_resp(later_relaxed, AXI_RESP_OKAY, "write timeout");
    expect_resp(other, AXI_RESP_OKAY, "write timeout");
    expect_resp(after_clear, AXI_RESP_OKAY, "write timeout");

    // The victim is answered after two to three timeout ticks of its wait
    expect_true(
        victim.answer_cycle > victim.pieces[0].request_cycle + 2 * TimeoutBase &&
                victim.answer_cycle < victim.pieces[0].request_cycle + 3 * TimeoutBase + 40,
        $sformatf(
        "victim requested at %0d and answered at %0d, timeout base %0d",
        victim.pieces[0].request_cycle,
        victim.answer_cycle,
        TimeoutBase
        ));

    // The store found a line that the bridge no longer keeps
    ln = env.home.get_line(victim_line);
    expect_true(ln.releases == 1 && ln.supplies == 0, $sformatf(
                "the store's snoop of the timed-out line: %0d releases and %0d supplies, expected 1 and 0",
                ln.releases,
                ln.supplies
                ));
  endfunction
endclass

class test_write_timeout_ordered extends rim_tb_write_timeout_test;
  function new(rim_tb_env env);
    super.new(env, 0);
  endfunction
endclass

class test_write_timeout_relaxed extends rim_tb_write_timeout_test;
  function new(rim_tb_env env);
    super.new(env, 1);
  endfunction
endclass

class test_write_timeout_id_ordered extends rim_tb_write_timeout_test;
  function new(rim_tb_env env);
    super.new(env, 2);
  endfunction
endclass

// NDERR on the grant of a relaxed write
// The relaxed write fails and fences its stream. An earlier ordered write
// waits behind a slow grant and completes, a later ordered write fails at its
// head, and a later relaxed write goes on.
class test_nderr_relaxed_grant extends rim_tb_error_test;
  localparam int unsigned Stream = 6;
  localparam int unsigned ErrorLatency = 200;
  localparam int unsigned HeadLatency = 500;

  line_addr_t error_line;
  rim_tb_axi_txn head;
  rim_tb_axi_txn relaxed;
  rim_tb_axi_txn later_ordered;
  rim_tb_axi_txn later_relaxed;
  rim_tb_axi_txn other;
  rim_tb_axi_txn after_clear;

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
    error_line = line_on_home(Stream, 0, 4, 0);

    // The relaxed write gets NDERR on its Comp while the head still waits
    set_latency(line_on_home(Stream, 0, 1, 0), HeadLatency);
    ln = env.home.get_line(error_line);
    ln.latency_override = ErrorLatency;
    ln.grant_error = RESP_NDERR;
    ln.grant_errors = 1;

    head = line_write(Stream, 1, line_on_home(Stream, 0, 1, 0), 0, '1);
    relaxed = failing(line_write(Stream, 2, error_line, 1, '1));
    later_ordered = failing(line_write(Stream, 3, line_on_home(Stream, 0, 6, 0), 0, '1));
    later_relaxed = line_write(Stream, 4, line_on_home(Stream, 0, 7, 0), 1, '1);
    other = line_write(Stream + 1, 1, line_on_home(Stream + 1, 0, 2, 0), 0, '1);
    push(head);
    push(relaxed);
    push(later_ordered);
    push(later_relaxed);
    push(other);
    next_phase("slow ordered head, relaxed write with NDERR on its Comp, two writes behind");
  endfunction

  virtual function void advance();
    note_clear();
    case (phase)
      1:
      if (settled()) begin
        ras.event_seen(ERR_NDERR, Stream, tracker_of(relaxed), error_line, 1'b1);
        ras.fence(Stream);
        ras.check(env.apb, "after the NDERR");
        expect_untouched(relaxed, "relaxed NDERR");
        expect_untouched(later_ordered, "relaxed NDERR");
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
        after_clear = line_write(Stream, 3, line_on_home(Stream, 0, 6, 0), 0, '1);
        push(after_clear);
        next_phase("ordered write after the clear");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    expect_resp(head, AXI_RESP_OKAY, "relaxed NDERR");
    expect_resp(relaxed, AXI_RESP_SLVERR, "relaxed NDERR");
    expect_resp(later_ordered, AXI_RESP_SLVERR, "relaxed NDERR");
    expect_resp(later_relaxed, AXI_RESP_OKAY, "relaxed NDERR");
    expect_resp(other, AXI_RESP_OKAY, "relaxed NDERR");
    expect_resp(after_clear, AXI_RESP_OKAY, "relaxed NDERR");
    expect_true(env.home.error_grants_delivered == 1, "the NDERR was not delivered once");
    expect_true(head.answer_cycle > relaxed.answer_cycle,
                "the relaxed write was not answered while the ordered head still waited");
  endfunction
endclass

// A software drain while a relaxed write waits for its grant
// The relaxed write fails and fences its stream. Its grant comes during the
// drain, so the line is released with Evict before the link goes down. After
// the link is up again a relaxed write of the stream goes on and an ordered
// one fails until software clears the fence.
class test_drain_relaxed_write extends rim_tb_error_test;
  localparam int unsigned Stream = 5;
  localparam int unsigned GrantLatency = 400;
  localparam int unsigned DrainAfter = 150;

  rim_tb_axi_txn relaxed;
  rim_tb_axi_txn other;
  rim_tb_axi_txn after_relaxed;
  rim_tb_axi_txn after_ordered;
  rim_tb_axi_txn after_clear;
  cycle_t drain_at;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.max_cycles = 20000;
  endfunction

  virtual function void start();
    set_latency(line_on_home(Stream, 0, 1, 0), GrantLatency);
    relaxed = failing(line_write(Stream, 1, line_on_home(Stream, 0, 1, 0), 1, '1));
    other   = line_write(Stream + 1, 4, line_on_home(Stream + 1, 0, 2, 0), 0, '1);
    push(relaxed);
    push(other);
    next_phase("relaxed write with a slow grant, a write of another stream");
  endfunction

  virtual function void advance();
    note_clear();
    case (phase)
      1:
      if (env.now >= phase_cycle + DrainAfter && other.answered) begin
        drain_at = env.now;
        void'(env.apb.write(RegControl, 32'h2, "RegControl drain request"));
        ras.fence(Stream);
        next_phase("drain requested while the relaxed write waits for its grant");
      end
      2:
      if (env.home.link_resets == 1 && env.link_up()) begin
        after_relaxed = line_write(Stream, 2, line_on_home(Stream, 0, 2, 0), 1, '1);
        after_ordered = failing(line_write(Stream, 3, line_on_home(Stream, 0, 3, 0), 0, '1));
        push(after_relaxed);
        push(after_ordered);
        next_phase("link up again, relaxed and ordered writes of the fenced stream");
      end
      3:
      if (settled()) begin
        ras.check(env.apb, "after the drain");
        expect_untouched(relaxed, "relaxed drain");
        expect_untouched(after_ordered, "relaxed drain");
        next_phase("registers read, clearing the fence");
      end
      4:
      if (env.apb.idle()) begin
        clear_fence(Stream);
        next_phase("fence clear written");
      end
      5:
      if (clear_done()) begin
        after_clear = line_write(Stream, 3, line_on_home(Stream, 0, 3, 0), 0, '1);
        push(after_clear);
        next_phase("ordered write after the clear");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    expect_resp(relaxed, AXI_RESP_SLVERR, "relaxed drain");
    expect_resp(other, AXI_RESP_OKAY, "relaxed drain");
    expect_resp(after_relaxed, AXI_RESP_OKAY, "relaxed drain");
    expect_resp(after_ordered, AXI_RESP_SLVERR, "relaxed drain");
    expect_resp(after_clear, AXI_RESP_OKAY, "relaxed drain");
    expect_true(env.home.link_resets == 1, $sformatf(
                "%0d link resets, expected 1", env.home.link_resets));
    expect_true(relaxed.pieces[0].request_cycle != 0 && relaxed.pieces[0].request_cycle < drain_at,
                $sformatf(
                "set-up: the relaxed write was requested at %0d, the drain started at %0d",
                relaxed.pieces[0].request_cycle,
                drain_at
                ));
    expect_true(relaxed.answer_cycle > drain_at, $sformatf(
                "the relaxed write was answered at %0d, before the drain at %0d",
                relaxed.answer_cycle,
                drain_at
                ));
  endfunction
endclass

// A CompDBIDResp held back past the completion timeout
// The write is committed and answered OKAY, then its WriteBackFull waits
// 1,200 cycles for CompDBIDResp while waits time out after 200 to 300 cycles.
// ERR_WB_TIMEOUT is logged, the tracker keeps its data, and the write-back
// completes with valid data once the response comes. Nothing is fenced and
// the response is not late.
class test_wb_timeout extends rim_tb_error_test;
  localparam int unsigned Stream = 2;
  localparam int unsigned TimeoutBase = 100;
  localparam int unsigned DbidLatency = 1200;

  line_addr_t slow_line;
  rim_tb_axi_txn write;
  rim_tb_axi_txn behind;
  rim_tb_axi_txn read_back;
  cycle_t write_back_at;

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
    void'(env.apb.write(RegTimeoutBase, 32'(TimeoutBase), "RegTimeoutBase"));
    slow_line = line_on_home(Stream, 0, 3, 0);
    ln = env.home.get_line(slow_line);
    ln.wb_latency_override = DbidLatency;
    next_phase("timeout base written");
  endfunction

  virtual function void advance();
    rim_tb_hline ln;
    case (phase)
      1:
      if (env.apb.idle()) begin
        write  = line_write(Stream, 1, slow_line, 0, '1);
        behind = line_write(Stream, 1, line_on_home(Stream, 0, 4, 0), 0, '1);
        push(write);
        push(behind);
        next_phase($sformatf(
                   "write whose CompDBIDResp comes %0d cycles after its WriteBackFull", DbidLatency
                   ));
      end
      2:
      if (write.answered) begin
        write_back_at = env.now;
        next_phase("write answered, its write-back outstanding");
      end
      3:
      if (env.now == write_back_at + 4 * TimeoutBase) begin
        ln = env.home.get_line(slow_line);
        expect_true(!write.pieces[0].data_seen && ln.bridge_owned, $sformatf(
                    "the write-back of %s finished within %0d cycles of the write's B",
                    rim_tb_line_name(
                        slow_line
                    ),
                    4 * TimeoutBase
                    ));
        void'(env.apb.read_check(
            RegIrqStatus,
            32'(1) << ERR_WB_TIMEOUT,
            32'(1) << ERR_WB_TIMEOUT,
            "RegIrqStatus.wb_timeout while the write-back waits"
        ));
        next_phase("write-back timed out, still waiting for its CompDBIDResp");
      end
      4:
      if (settled()) begin
        ras.event_seen(ERR_WB_TIMEOUT, Stream, tracker_of(write), slow_line, 1'b1);
        ras.check(env.apb, "after the write-back");
        void'(env.apb.read_check(RegLateResponses, 32'd0, '1, "RegLateResponses"));
        read_back = line_read(Stream, 2, slow_line);
        env.axi.push_read(read_back);
        next_phase("registers read, reading the line back");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    expect_resp(write, AXI_RESP_OKAY, "write-back timeout");
    expect_resp(behind, AXI_RESP_OKAY, "write-back timeout");
    expect_resp(read_back, AXI_RESP_OKAY, "write-back timeout");
    expect_true(write.pieces[0].data_seen, "the held write-back never reached its home");
  endfunction
endclass

// An escalated write fails at its commit permission
// A partial write is snooped at each of its four grants behind a slow head,
// so it escalates and waits for commit permission without owning its line.
// The head then gets NDERR on its Comp and fences the stream, so the
// escalated write fails at the stream head and never sends its WritePtl.
class test_escalated_fence extends rim_tb_error_test;
  localparam int unsigned Stream = 0;
  localparam int unsigned HeadLatency = 1000;

  line_addr_t head_line;
  line_addr_t contended;
  rim_tb_axi_txn head;
  rim_tb_axi_txn escalated;
  rim_tb_axi_txn relaxed;
  rim_tb_axi_txn after_clear;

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
    head_line = line_on_home(Stream, 0, 1, 0);
    contended = line_on_home(Stream, 0, 4, 0);

    // The NDERR comes long after the fourth loss
    ln = env.home.get_line(head_line);
    ln.latency_override = HeadLatency;
    ln.grant_error = RESP_NDERR;
    ln.grant_errors = 1;
    ln = env.home.get_line(contended);
    ln.snoop_on_ack = LossEscalateCount;
    ln.snoop_on_ack_delay = 3;

    head = failing(line_write(Stream, 1, head_line, 0, '1));
    escalated = failing(line_write(Stream, 1, contended, 0, half_mask()));
    relaxed = line_write(Stream, 2, line_on_home(Stream, 0, 5, 0), 1, '1);
    push(head);
    push(escalated);
    push(relaxed);
    next_phase("slow head with NDERR, a partial write snooped at every grant behind it");
  endfunction

  virtual function void advance();
    note_clear();
    case (phase)
      1:
      if (settled()) begin
        ras.event_seen(ERR_NDERR, Stream, tracker_of(head), head_line, 1'b1);
        ras.fence(Stream);
        ras.check(env.apb, "after the NDERR");
        next_phase("registers read, clearing the fence");
      end
      2:
      if (env.apb.idle()) begin
        clear_fence(Stream);
        next_phase("fence clear written");
      end
      3:
      if (clear_done()) begin
        after_clear = line_write(Stream, 1, contended, 0, half_mask());
        push(after_clear);
        next_phase("the partial write again after the clear");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    rim_tb_hline ln;
    ln = env.home.lines[contended];
    expect_resp(head, AXI_RESP_SLVERR, "escalated fence");
    expect_resp(escalated, AXI_RESP_SLVERR, "escalated fence");
    expect_resp(relaxed, AXI_RESP_OKAY, "escalated fence");
    expect_resp(after_clear, AXI_RESP_OKAY, "escalated fence");
    expect_true(ln.releases == LossEscalateCount, $sformatf(
                "%0d losses, expected %0d", ln.releases, LossEscalateCount));
    expect_true(escalated.pieces[0].losses == LossEscalateCount, $sformatf(
                "the partial write counted %0d losses, expected %0d",
                escalated.pieces[0].losses,
                LossEscalateCount
                ));
    expect_true(!escalated.pieces[0].data_seen && ln.write_ptls_seen == 0, $sformatf(
                "the failed escalated write sent %0d WritePtl", ln.write_ptls_seen));
    expect_true(escalated.answer_cycle > head.pieces[0].request_cycle + HeadLatency, $sformatf(
                "the escalated write failed at %0d, before the NDERR", escalated.answer_cycle));
  endfunction
endclass

// Snoops of a failed write's line around its Evict
// A head write gets NDERR on its Comp and fences the stream, and the write
// behind it owns its line uncommitted, so it fails and releases the line with
// Evict. The home still counts the bridge as the owner until the Evict
// arrives, and a snoop that reaches the bridge in that time must be answered
// with SnpResp and no data.
class rim_tb_evict_snoop_test extends rim_tb_error_test;
  localparam int unsigned Stream = 2;
  localparam int unsigned HeadLatency = 200;

  rim_tb_wire_watch watch;
  line_addr_t head_line;
  line_addr_t owned_line;
  rim_tb_axi_txn head;
  rim_tb_axi_txn owned;
  rim_tb_axi_txn other;
  rim_tb_axi_txn after_clear;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void built();
    watch = new(env.mesh_vif);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.max_cycles = 20000;
  endfunction

  function void setup_writes();
    rim_tb_hline ln;
    head_line = line_on_home(Stream, 0, 1, 0);
    owned_line = line_on_home(Stream, 0, 4, 0);
    ln = env.home.get_line(head_line);
    ln.latency_override = HeadLatency;
    ln.grant_error = RESP_NDERR;
    ln.grant_errors = 1;
    head = failing(line_write(Stream, 1, head_line, 0, '1));
    owned = failing(line_write(Stream, 1, owned_line, 0, '1));
    other = line_write(9, 4, line_on_home(9, 0, 3, 0), 0, '1);
    ras.event_seen(ERR_NDERR, Stream, -1, head_line, 1'b1);
    ras.fence(Stream);
  endfunction

  function void clear_and_rewrite(int unsigned first_phase);
    if (phase == first_phase && settled()) begin
      ras.check(env.apb, "after the Evict");
      next_phase("registers read, clearing the fence");
    end else if (phase == first_phase + 1 && env.apb.idle()) begin
      clear_fence(Stream);
      next_phase("fence clear written");
    end else if (phase == first_phase + 2 && clear_done()) begin
      after_clear = line_write(Stream, 1, line_on_home(Stream, 0, 5, 0), 0, '1);
      push(after_clear);
      next_phase("ordered write after the clear");
    end else if (phase > first_phase + 2) begin
      super.advance();
    end
  endfunction

  function void check_writes(string what);
    expect_resp(head, AXI_RESP_SLVERR, what);
    expect_resp(owned, AXI_RESP_SLVERR, what);
    expect_resp(other, AXI_RESP_OKAY, what);
    expect_resp(after_clear, AXI_RESP_OKAY, what);
    expect_true(!owned.pieces[0].data_seen, {what, ": the failed write reached its home"});
  endfunction
endclass

// A snoop while a failed write's Evict waits for a REQ credit
// The mesh gives REQ credits one at a time, so that the bridge holds none
// when the owned write fails. A CPU store to the line then makes the home
// snoop the bridge before the Evict can leave, and the credit is given only
// once the snoop is answered. The SnpResp gives the line up, so no Evict
// follows.
class test_snoop_evict_no_credit extends rim_tb_evict_snoop_test;
  localparam int unsigned HoldCycles = 40;
  localparam int unsigned EvictBound = 200;

  cycle_t failed_at;
  int unsigned releases_before;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void built();
    super.built();
    env.link.credit_hold[ChReq] = 1'b1;
  endfunction

  // Credits of the REQ channel that the bridge holds or is about to receive
  function int req_credits();
    return int'(env.link.given[ChReq]) - int'(env.link.taken[ChReq]) +
        int'(env.link.credit_allow[ChReq]);
  endfunction

  function void top_up();
    if (req_credits() < 1) begin
      env.link.credit_allow[ChReq] += 1 - req_credits();
    end
  endfunction

  virtual function void start();
    setup_writes();
    top_up();
    push(head);
    next_phase("head write with NDERR, one REQ credit given");
  endfunction

  virtual function void advance();
    rim_tb_wire_event e;
    rim_tb_hline ln;
    watch.sample();
    note_clear();
    case (phase)
      1:
      if (watch.find_line(WIRE_REQ, REQ_MAKE_UNIQUE, head_line, 0) != null) begin
        top_up();
        push(owned);
        next_phase("head requested, one REQ credit for the owned write");
      end
      2:
      if (watch.find_line(WIRE_REQ, REQ_MAKE_UNIQUE, owned_line, 0) != null) begin
        next_phase("owned write requested, no REQ credit left");
      end
      3:
      if (owned.answered) begin
        failed_at = env.now;
        next_phase("owned write failed, its Evict has no credit");
      end
      4:
      if (env.now == failed_at + HoldCycles) begin
        expect_true(req_credits() == 0, $sformatf("the bridge holds %0d REQ credits", req_credits()
                    ));
        expect_true(watch.find_tag(WIRE_REQ, REQ_EVICT, owned.pieces[0].tag, 0) == null,
                    "the Evict was sent without a REQ credit");
        ln = env.home.get_line(owned_line);
        expect_true(ln.bridge_owned, "the home no longer counts the bridge as the owner");
        releases_before = ln.releases;
        env.home.cpu_request(0, owned_line, 1'b1, 1'b0, env.now);
        next_phase("CPU store to the line while its Evict waits");
      end
      5: begin
        ln = env.home.get_line(owned_line);
        if (ln.releases > releases_before) begin
          expect_true(watch.find_tag(WIRE_REQ, REQ_EVICT, owned.pieces[0].tag, 0) == null,
                      "the Evict left before the snoop was answered");
          env.link.credit_hold[ChReq] = 1'b0;
          push(other);
          next_phase("snoop answered with SnpResp, REQ credits given again");
        end else if (env.now > phase_cycle + SnoopAnswerBound + 8) begin
          rim_tb_log::error("test", "the snoop of the failed line got no SnpResp");
          env.link.credit_hold[ChReq] = 1'b0;
          push(other);
          next_phase("REQ credits given again");
        end
      end
      6: begin
        // Expect no Evict, since the SnpResp gave the line up
        // The home model closes an owned tag only at its Evict, so close it
        // here once the wait is over.
        e = watch.find_tag(WIRE_REQ, REQ_EVICT, owned.pieces[0].tag, 0);
        if (e != null) begin
          rim_tb_log::error("test", "an Evict was sent for a line a snoop had taken");
          next_phase("Evict sent");
        end else if (env.now > phase_cycle + EvictBound) begin
          env.home.forget_tag(owned.pieces[0].tag);
          next_phase("no Evict after the snoop, its tag closed at the home");
        end
      end
      default: clear_and_rewrite(7);
    endcase
  endfunction

  virtual function void check_end();
    rim_tb_hline ln;
    ln = env.home.get_line(owned_line);
    check_writes("snoop before Evict");
    expect_true(ln.releases == releases_before + 1 && ln.supplies == 0, $sformatf(
                "the snoop got %0d SnpResp and %0d SnpRespData, expected 1 and 0",
                ln.releases - releases_before,
                ln.supplies
                ));
  endfunction
endclass

// A snoop between a failed write's Evict and its Comp
// The home answers the Evict after 100 cycles. A snoop of the line sent as
// the Evict leaves the bridge stands for one that crossed the Evict on the
// mesh, and it must be answered with SnpResp and no data.
class test_snoop_evict_wait_comp extends rim_tb_evict_snoop_test;
  localparam int unsigned EvictLatency = 100;

  rim_tb_snp_out probe;
  cycle_t evict_at;
  int unsigned probes_before;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void start();
    rim_tb_hline ln;
    setup_writes();
    ln = env.home.get_line(owned_line);
    ln.evict_latency_override = EvictLatency;
    push(head);
    push(owned);
    push(other);
    next_phase("head write with NDERR, owned write behind it");
  endfunction

  virtual function void advance();
    rim_tb_wire_event e;
    watch.sample();
    note_clear();
    case (phase)
      1:
      if (owned.pieces[0].bound) begin
        e = watch.find_tag(WIRE_REQ, REQ_EVICT, owned.pieces[0].tag, 0);
        if (e != null) begin
          evict_at = e.cycle;
          probes_before = env.home.probes_answered;
          env.home.send_probe_snoop(owned_line);
          probe = env.link.snp_q[$];
          next_phase($sformatf("Evict sent at %0d, snoop of the line sent", evict_at));
        end
      end
      2:
      if (env.home.probes_answered > probes_before) begin
        e = watch.find_tag(WIRE_RSP_IN, RSP_COMP, owned.pieces[0].tag, evict_at);
        expect_true(e == null, "the Comp of the Evict arrived before the snoop was answered");
        next_phase("snoop answered with SnpResp before the Comp of the Evict");
      end else if (env.now > phase_cycle + EvictLatency) begin
        rim_tb_log::error("test", "the snoop of the evicting line got no SnpResp");
        next_phase("snoop unanswered");
      end
      default: clear_and_rewrite(3);
    endcase
  endfunction

  virtual function void check_end();
    check_writes("snoop before Comp of Evict");
    if (probe == null) begin
      rim_tb_log::error("test", "the Evict was never seen, so no snoop was sent");
      return;
    end
    expect_true(
        probe.sent_at > evict_at && probe.sent_at < evict_at + EvictLatency, $sformatf(
        "the snoop arrived at %0d, outside the Evict's wait from %0d", probe.sent_at, evict_at));
  endfunction
endclass

// Selection of the coverage-hole tests by name
class rim_tb_holes_factory;
  static function rim_tb_test create(rim_tb_env env);
    case (env.cfg.test_name)
      "test_write_timeout_ordered": begin
        test_write_timeout_ordered t = new(env);
        return t;
      end
      "test_write_timeout_relaxed": begin
        test_write_timeout_relaxed t = new(env);
        return t;
      end
      "test_write_timeout_id_ordered": begin
        test_write_timeout_id_ordered t = new(env);
        return t;
      end
      "test_nderr_relaxed_grant": begin
        test_nderr_relaxed_grant t = new(env);
        return t;
      end
      "test_drain_relaxed_write": begin
        test_drain_relaxed_write t = new(env);
        return t;
      end
      "test_wb_timeout": begin
        test_wb_timeout t = new(env);
        return t;
      end
      "test_escalated_fence": begin
        test_escalated_fence t = new(env);
        return t;
      end
      "test_snoop_evict_no_credit": begin
        test_snoop_evict_no_credit t = new(env);
        return t;
      end
      "test_snoop_evict_wait_comp": begin
        test_snoop_evict_wait_comp t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
