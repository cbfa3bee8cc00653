// Top-level test classes

// Common test flow
// configure() sets knobs before the models are built, start() queues the
// first traffic once the link is up, and step() runs every cycle after the
// models have seen the edge. The test ends when everything has drained.
class rim_tb_test;
  rim_tb_env env;
  rim_tb_cfg cfg;
  int unsigned phase;
  cycle_t phase_cycle;
  bit started;

  function new(rim_tb_env env);
    this.env = env;
    this.cfg = env.cfg;
  endfunction

  virtual function void configure();
  endfunction

  virtual function void start();
  endfunction

  // Called once the models exist, before the first reset ends
  virtual function void built();
  endfunction

  // Called every cycle while rst_n is low
  virtual function void during_reset();
  endfunction

  // Later phases of a test
  virtual function void advance();
    if (env.drain_done()) begin
      check_end();
      env.finish();
    end
  endfunction

  // Test-specific checks at the end
  virtual function void check_end();
  endfunction

  function void step();
    if (env.finished()) begin
      return;
    end
    if (env.in_reset) begin
      during_reset();
      return;
    end
    if (!started) begin
      if (!env.link_up()) begin
        return;
      end
      started = 1'b1;
      phase_cycle = env.now;
      rim_tb_log::info("link up, starting traffic");
      start();
      return;
    end
    advance();
  endfunction

  function void next_phase(string what);
    phase++;
    phase_cycle = env.now;
    rim_tb_log::info($sformatf("phase %0d: %s", phase, what));
  endfunction

  // Line address in a stream's page on a given home
  function line_addr_t line_on_home(int unsigned stream, int unsigned page, int unsigned home,
                                    int unsigned skip);
    addr_t base;
    line_addr_t line_addr;
    base = env.axi.page_addr(stream, page);
    for (int unsigned i = 0; i < PagePieces; i++) begin
      line_addr = base[AddrWidth-1:LineOffsetWidth] + line_addr_t'(i);
      if (home_of(line_addr) == home_t'(home)) begin
        if (skip == 0) begin
          return line_addr;
        end
        skip--;
      end
    end
    rim_tb_log::error("test", "no line on the requested home");
    return '0;
  endfunction

  // One whole-line write with a byte mask, one or two beats
  function rim_tb_axi_txn line_write(int unsigned stream, int unsigned id, line_addr_t line_addr,
                                     int unsigned class_code, line_mask_t mask);
    rim_tb_axi_txn t;
    int unsigned   beat_bytes;
    beat_bytes = DataWidth / 8;
    t = env.axi.make_write(
        stream,
        id,
        {
          line_addr, 6'b0
        },
        BeatsPerLine - 1,
        $clog2(
            DataWidth / 8
        ),
        AXI_BURST_INCR,
        class_code
    );
    for (int unsigned i = 0; i < BeatsPerLine; i++) begin
      t.wstrb[i] = mask[beat_bytes*i+:StrbWidth];
    end
    t.build_pieces();
    return t;
  endfunction

  // A full 4 KB page written with whole-line beats
  function rim_tb_axi_txn page_write(int unsigned stream, int unsigned id, int unsigned page,
                                     int unsigned class_code);
    return env.axi.make_write(
        stream,
        id,
        env.axi.page_addr(
            stream, page
        ),
        PagePieces * BeatsPerLine - 1,
        $clog2(
            DataWidth / 8
        ),
        AXI_BURST_INCR,
        class_code
    );
  endfunction

  function rim_tb_axi_txn line_read(int unsigned stream, int unsigned id, line_addr_t line_addr);
    return env.axi.make_read(stream, id, {line_addr, 6'b0}, BeatsPerLine - 1, $clog2(DataWidth / 8),
                             AXI_BURST_INCR);
  endfunction

  // Lines per cycle between the first and last eighth of the visible writes
  function real visible_rate();
    int unsigned n;
    int unsigned a;
    int unsigned b;
    n = env.refm.visible_at.size();
    if (n < 16) begin
      return 0.0;
    end
    a = n / 8;
    b = n - n / 8;
    if (env.refm.visible_at[b] == env.refm.visible_at[a]) begin
      return 0.0;
    end
    return real'(b - a) / real'(env.refm.visible_at[b] - env.refm.visible_at[a]);
  endfunction

  function void expect_true(bit condition, string message);
    rim_tb_log::check(condition, "test", message);
  endfunction
endclass

// One AXI write through every unit to a home and back to B
class test_smoke_write extends rim_tb_test;
  rim_tb_axi_txn t;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.max_cycles = 5000;
  endfunction

  virtual function void start();
    logic [31:0] build;
    build = '0;
    build[15:0] = 16'(NumTrackers);
    build[23:16] = 8'(NumStreams);
    build[31:24] = 8'(DataWidth / 8);
    void'(env.apb.read_check(RegId, BlockId, '1, "RegId"));
    void'(env.apb.read_check(RegBuild, build, '1, "RegBuild"));
    t = line_write(0, 1, line_on_home(0, 0, 2, 0), 0, '1);
    env.axi.push_write(t);
  endfunction

  virtual function void check_end();
    expect_true(t.answered && t.resp_seen == AXI_RESP_OKAY, "the write was not answered with OKAY");
    expect_true(env.home.grants == 1 && env.home.write_backs == 1, $sformatf(
                "expected one grant and one write-back, saw %0d and %0d",
                env.home.grants,
                env.home.write_backs
                ));
    expect_true(t.pieces[0].data_seen, "the written line never reached its home");
    rim_tb_log::info($sformatf(
                     "smoke: AW accepted at %0d, MakeUnique at %0d, B at %0d",
                     t.accept_cycle,
                     t.pieces[0].request_cycle,
                     t.answer_cycle
                     ));
  endfunction
endclass

// Constrained-random DMA writes with CPU traffic
class test_random_writes extends rim_tb_test;
  int unsigned count;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    count = IsLarge ? 160 : 120;
    cfg.stream_count = 8;
    cfg.id_count = 8;
    cfg.page_count = 3;
    cfg.max_burst_bytes = 1024;
    cfg.pct_relaxed = 15;
    cfg.pct_id_ordered = 15;
    cfg.pct_poison = 5;
    cfg.pct_protocol_error = 3;
    cfg.pct_retry = 5;
    cfg.pct_bready = 70;
    cfg.cpu_snoop_pct = 5;
    cfg.cpu_load_pct = 1;
    cfg.cpu_store_pct = 1;
    cfg.cpu_lines = 1'b1;
    cfg.pct_single_slot = 10;
    cfg.pct_empty_flit = 1;
    cfg.max_cycles = 60000;
    cfg.answer_stall_cycles = 10000;
  endfunction

  virtual function void start();
    for (int unsigned i = 0; i < count; i++) begin
      env.axi.push_write(env.axi.random_write());
    end
    rim_tb_log::info($sformatf("queued %0d random writes", count));
  endfunction
endclass

// Two writes of one stream to one line with different strobes
class test_same_line_strobes extends rim_tb_test;
  rim_tb_axi_txn reads[$];

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.max_cycles = 20000;
    cfg.pct_retry  = 0;
  endfunction

  virtual function void start();
    line_mask_t even;
    line_mask_t low;
    line_addr_t a;
    for (int b = 0; b < LineBytes; b++) begin
      even[b] = b % 2 == 0;
      low[b]  = (b % 16) < 6;
    end

    // Ordered then ordered, ordered then relaxed, ID-ordered pair, two streams
    for (int unsigned k = 0; k < 4; k++) begin
      a = line_on_home(0, 0, k, 0);
      env.axi.push_write(line_write(0, 1, a, 0, even));
      env.axi.push_write(line_write(
                         k == 3 ? 1 : 0, k == 2 ? 1 : 2, a, k == 1 ? 1 : k == 2 ? 2 : 0, low));
      reads.push_back(line_read(0, 3, a));
    end

    // A full line over a partial one, then a partial over the full line
    a = line_on_home(0, 0, 6, 0);
    env.axi.push_write(line_write(0, 1, a, 0, low));
    env.axi.push_write(line_write(0, 1, a, 0, '1));
    env.axi.push_write(line_write(0, 1, a, 0, even));
    reads.push_back(line_read(0, 3, a));
    next_phase("same-line writes queued");
  endfunction

  virtual function void advance();
    if (phase == 1 && env.axi.writes_answered == env.axi.writes_accepted &&
        env.axi.aw_q.size() == 0 && env.axi.aw_cur == null) begin
      foreach (reads[k]) begin
        env.axi.push_read(reads[k]);
      end
      next_phase("reading the lines back");
      return;
    end
    if (phase == 2) begin
      super.advance();
    end
  endfunction
endclass

// A CreditGrant arriving after its refused tracker was freed and reallocated
class test_grant_after_realloc extends rim_tb_test;
  localparam int unsigned Home = 3;
  rim_tb_axi_txn first;
  bit first_queued;
  int unsigned first_tag;
  bit reused;
  int unsigned reads_issued;
  int unsigned credited_before;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 10;
    cfg.pct_rready = 100;
    cfg.max_outstanding_reads = 64;
    cfg.max_cycles = 30000;
  endfunction

  virtual function void start();
    // Time out a wait after 200 to 300 cycles
    void'(env.apb.write(RegTimeoutBase, 32'd100, "RegTimeoutBase"));
    env.home.ports[Home].force_retries = 1;
    env.home.ports[Home].grant_delay_override = 2500;
    first = line_read(1, 7, line_on_home(1, 0, Home, 0));
    first.must_fail = 1'b1;
    next_phase("one read refused by its home, its grant held back");
  endfunction

  virtual function void advance();
    case (phase)
      1:
      if (env.apb.idle() && !first_queued) begin
        env.axi.push_read(first);
        first_queued = 1'b1;
      end else if (first.answered) begin
        first_tag = first.pieces[0].tag;
        next_phase($sformatf(
                   "refused read failed by timeout (tag 0x%0h), reusing trackers", first_tag));
      end
      2: begin
        // Keep reads flowing on every home until the grant arrives
        if (env.axi.ar_q.size() < 4 && env.home.ports[Home].grants_delivered == 0) begin
          env.axi.push_read(line_read(
                            2 + reads_issued % 4,
                            reads_issued % 16,
                            line_on_home(
                                2 + reads_issued % 4,
                                1 + reads_issued / 32 % 4,
                                reads_issued % NumHomes,
                                reads_issued / 8 % 4)
                            ));
          reads_issued++;
        end
        foreach (env.home.tags[t]) begin
          if ((t % NumTrackers) == (first_tag % NumTrackers) && t != first_tag) begin
            reused = 1'b1;
          end
        end
        if (env.home.ports[Home].grants_delivered != 0) begin
          credited_before = env.home.ports[Home].credited;
          next_phase(
              $sformatf(
              "grant delivered after %0d more reads, tracker reused %0b", reads_issued, reused));
        end
      end
      3: begin
        for (int unsigned i = 0; i < 4; i++) begin
          env.axi.push_read(line_read(5, 20 + i, line_on_home(5, 0, Home, i)));
        end
        next_phase("new reads to the home that owes the kept grant");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    expect_true(first.resp_seen == AXI_RESP_SLVERR, "the refused read was not failed by timeout");
    expect_true(reused, "the refused read's tracker was never seen reallocated");
    expect_true(
        env.home.ports[Home].credited == credited_before + 1, $sformatf(
        "the kept grant was spent %0d times", env.home.ports[Home].credited - credited_before));
  endfunction
endclass

// Refused trackers get their grants oldest first while new requests queue
class test_retry_grant_oldest extends rim_tb_test;
  localparam int unsigned Home = 5;
  localparam int unsigned Refused = 6;
  int unsigned released;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 10;
    cfg.max_cycles = 30000;
  endfunction

  virtual function void start();
    env.home.ports[Home].force_retries = Refused;
    env.home.ports[Home].hold_grants   = 1'b1;
    for (int unsigned i = 0; i < Refused; i++) begin
      env.axi.push_write(line_write(i, i, line_on_home(i, 0, Home, 0), 1, '1));
    end
    next_phase("six refused writes, grants held");
  endfunction

  virtual function void advance();
    case (phase)
      1:
      if (env.home.ports[Home].retries == Refused && env.now > phase_cycle + 200) begin
        for (int unsigned i = 0; i < 6; i++) begin
          env.axi.push_write(line_write(10 + i, 10 + i, line_on_home(10 + i, 0, Home, 1), 0, '1));
        end
        next_phase("new writes to the same home, releasing one grant every 40 cycles");
      end
      2: begin
        if (env.now >= phase_cycle + 40 * (released + 1) && released < Refused) begin
          env.home.release_grants(Home, 1);
          released++;
        end
        if (released == Refused) begin
          next_phase("all grants released");
        end
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    expect_true(env.home.ports[Home].credited == Refused, $sformatf(
                "%0d credited requests for %0d grants", env.home.ports[Home].credited, Refused));
  endfunction
endclass

// A snoop on an uncommitted line while an earlier write of its stream waits
class test_snoop_uncommitted_waiting extends rim_tb_test;
  line_addr_t slow_line;
  line_addr_t held_line;
  line_addr_t relaxed_line;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.max_cycles = 20000;
  endfunction

  virtual function void start();
    rim_tb_hline ln;
    slow_line = line_on_home(0, 0, 1, 0);
    held_line = line_on_home(0, 0, 4, 0);
    relaxed_line = line_on_home(0, 0, 6, 0);
    ln = env.home.get_line(slow_line);
    ln.latency_override = 500;
    ln = env.home.get_line(held_line);
    ln.snoop_on_ack = 1;
    ln.snoop_on_ack_delay = 5;
    ln = env.home.get_line(relaxed_line);
    ln.snoop_on_ack = 1;
    ln.snoop_on_ack_delay = 5;
    env.axi.push_write(line_write(0, 1, slow_line, 0, '1));
    env.axi.push_write(line_write(0, 1, held_line, 0, '1));
    env.axi.push_write(line_write(0, 2, relaxed_line, 1, '1));
    next_phase("slow head, snooped ordered write, snooped relaxed write");
  endfunction

  virtual function void check_end();
    rim_tb_hline held;
    rim_tb_hline relaxed;
    held = env.home.lines[held_line];
    relaxed = env.home.lines[relaxed_line];
    expect_true(held.releases == 1 && held.supplies == 0 && held.grants >= 2, $sformatf(
                "uncommitted line: %0d releases, %0d supplies, %0d grants (expected 1, 0, 2)",
                held.releases,
                held.supplies,
                held.grants
                ));
    expect_true(relaxed.releases == 0, "the committed relaxed line was released without data");
  endfunction
endclass

// Relaxed writes finish while an ordered head waits on a refused home
class test_relaxed_reuse extends rim_tb_test;
  localparam int unsigned Home = 2;
  rim_tb_axi_txn head;
  rim_tb_axi_txn relaxed[$];
  int unsigned   count;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    count = IsLarge ? 240 : 72;
    cfg.own_spread = 20;
    cfg.max_outstanding_writes = 256;
    cfg.aw_gap_max = 0;
    cfg.max_cycles = 40000;
  endfunction

  virtual function void start();
    int unsigned made;
    line_addr_t  a;
    env.home.ports[Home].force_retries = 1;
    env.home.ports[Home].grant_delay_override = 800;
    head = line_write(0, 0, line_on_home(0, 0, Home, 0), 0, '1);
    env.axi.push_write(head);

    // Relaxed lines on every other home, then another stream
    made = 0;
    for (int unsigned i = 0; made < count; i++) begin
      a = env.axi.page_addr(0, 1 + i / PagePieces) >> LineOffsetWidth;
      a[PieceIndexWidth-1:0] = PieceIndexWidth'(i % PagePieces);
      if (home_of(a) == home_t'(Home)) begin
        continue;
      end
      relaxed.push_back(line_write(0, 1 + made % 4, a, 1, '1));
      env.axi.push_write(relaxed[$]);
      made++;
    end
    for (int unsigned i = 0; i < 2; i++) begin
      env.axi.push_write(page_write(1, 9, i, 0));
    end
    next_phase("ordered head refused, relaxed writes behind it");
  endfunction

  virtual function void check_end();
    int unsigned early;
    foreach (relaxed[k]) begin
      if (relaxed[k].pieces[0].data_seen && relaxed[k].answer_cycle < head.answer_cycle) begin
        early++;
      end
    end
    rim_tb_log::info(
        $sformatf(
        "%0d of %0d relaxed writes answered before the ordered head", early, relaxed.size()));
    expect_true(early > 0, "no relaxed write completed while the ordered head waited");
  endfunction
endclass

// Throughput of one stream of ordered 4 KB writes
class test_throughput_ordered extends rim_tb_test;
  int unsigned pages;
  real target;

  function new(rim_tb_env env);
    super.new(env);
    target = 0.9;
  endfunction

  virtual function void configure();
    pages = 48;
    cfg.own_spread = 4;
    cfg.pct_bready = 100;
    cfg.aw_gap_max = 0;
    cfg.w_lag_max = 0;
    cfg.pct_w_bubble = 0;
    cfg.max_outstanding_writes = 64;
    cfg.max_cycles = 30000;
    cfg.answer_stall_cycles = 10000;
  endfunction

  virtual function void start();
    for (int unsigned p = 0; p < pages; p++) begin
      env.axi.push_write(page_write(0, 0, p, 0));
    end
  endfunction

  virtual function void check_end();
    real rate;
    rate = visible_rate();

    // The Small build's rate is measured and reported, with no target
    if (!IsLarge) begin
      rim_tb_log::info($sformatf(
                       "throughput: %0.3f lines per cycle in the Small build (no target), %0d lines",
                       rate,
                       env.refm.visible_at.size()
                       ));
      expect_true(
          env.refm.visible_at.size() == pages * PagePieces, $sformatf(
          "%0d lines became visible, expected %0d", env.refm.visible_at.size(), pages * PagePieces
          ));
      expect_true(rate > 0.0, "no rate could be measured");
      return;
    end
    rim_tb_log::info($sformatf(
                     "throughput: %0.3f lines per cycle (target %0.2f), %0d lines, %0d snoops for %0d grants",
                     rate,
                     target,
                     env.refm.visible_at.size(),
                     env.home.snoops_sent,
                     env.home.grants
                     ));
    expect_true(rate >= target, $sformatf(
                "throughput %0.3f lines per cycle is below %0.2f", rate, target));
  endfunction
endclass

// The same traffic with 5% of held lines snooped
class test_throughput_snooped extends test_throughput_ordered;
  function new(rim_tb_env env);
    super.new(env);
    target = 0.7;
  endfunction

  virtual function void configure();
    super.configure();
    cfg.cpu_snoop_pct = 5;
    cfg.cpu_snoop_delay_max = 20;
  endfunction

  virtual function void check_end();
    if (!IsLarge) begin
      rim_tb_log::error("test", "the snooped throughput target is defined for the Large build");
      return;
    end
    super.check_end();
    expect_true(env.refm.ordering_errors == 0, "ordering violations under snoops");
    expect_true(env.home.snoops_sent > 0, "no held line was snooped");
  endfunction
endclass

// Hardware reset in mid-traffic, then traffic again
class test_reset_midtraffic extends rim_tb_test;
  int unsigned count_before;
  int unsigned after;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    count_before = 60;
    after = 40;
    cfg.stream_count = 6;
    cfg.id_count = 6;
    cfg.pct_retry = 5;
    cfg.cpu_snoop_pct = 5;
    cfg.max_cycles = 40000;
    cfg.answer_stall_cycles = 10000;
  endfunction

  virtual function void start();
    for (int unsigned i = 0; i < count_before; i++) begin
      env.axi.push_write(env.axi.random_write());
      if (i % 3 == 0) begin
        env.axi.push_read(env.axi.random_read());
      end
    end
    next_phase("traffic before the reset");
  endfunction

  virtual function void advance();
    case (phase)
      1:
      if (env.now >= phase_cycle + 600) begin
        rim_tb_log::info($sformatf("reset with %0d transactions outstanding", env.axi.outstanding()
                         ));
        expect_true(env.axi.outstanding() > 0, "nothing was in flight at the reset");
        env.hardware_reset(6);
        next_phase("hardware reset");
      end
      2:
      if (env.link_up()) begin
        env.axi.region = 1;
        for (int unsigned i = 0; i < after; i++) begin
          env.axi.push_write(env.axi.random_write());
          if (i % 3 == 0) begin
            env.axi.push_read(env.axi.random_read());
          end
        end
        next_phase("traffic after the reset");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    expect_true(env.axi.writes_answered >= after, "writes after the reset were not answered");
  endfunction
endclass

// Reset with reads and atomics outstanding, then atomics after it
class test_reset_atomics extends test_reset_midtraffic;
  rim_tb_axi_txn early_atomics[$];
  rim_tb_axi_txn late_atomics [$];
  int unsigned   next_id;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    next_id = 128;
  endfunction

  // Queue one eight-byte AtomicLoad ADD on a line of the stream's third page
  function rim_tb_axi_txn atomic_on(int unsigned stream, int unsigned index);
    rim_tb_axi_txn t;
    bit [255:0] operand;
    line_addr_t line_addr;
    for (int w = 0; w < 4; w++) begin
      operand[64*w+:64] = env.rng.next64();
    end
    line_addr = line_on_home(stream, 3, index % NumHomes, 0);
    t = env.axi.make_atomic(stream, next_id, {line_addr, 6'(8 * (index % 8))},
                            {AtopLoad, 1'b0, 3'd0}, 3, 0, '0, operand);
    next_id++;
    env.axi.push_write(t);
    return t;
  endfunction

  virtual function void start();
    super.start();
    for (int unsigned i = 0; i < 8; i++) begin
      early_atomics.push_back(atomic_on(i % cfg.stream_count, i));
    end
  endfunction

  virtual function void advance();
    bit after_reset;
    int unsigned waiting;

    // Count the atomics still unanswered when the reset comes
    if ((phase == 1) && (env.now >= phase_cycle + 600)) begin
      waiting = 0;
      foreach (early_atomics[k]) begin
        waiting += int'(!early_atomics[k].answered);
      end
      rim_tb_log::info($sformatf("reset with %0d atomics outstanding", waiting));
      expect_true(waiting > 0, "no atomic was outstanding at the reset");
    end

    after_reset = (phase == 2) && env.link_up();
    super.advance();
    if (after_reset) begin
      for (int unsigned i = 0; i < 8; i++) begin
        late_atomics.push_back(atomic_on(i % cfg.stream_count, i + 8));
      end
    end
  endfunction

  virtual function void check_end();
    super.check_end();
    foreach (late_atomics[k]) begin
      expect_true(late_atomics[k].answered && late_atomics[k].resp_seen == AXI_RESP_OKAY, $sformatf(
                  "%s after the reset not answered with OKAY", late_atomics[k].name()));
    end
  endfunction
endclass

// An access in the first cycle after each reset ends
class test_write_after_reset extends rim_tb_test;
  rim_tb_axi_txn writes[$];
  rim_tb_axi_txn reads [$];

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.max_cycles = 20000;
  endfunction

  // Queue accesses so they are shown in the first cycle after reset
  function void queue_first_accesses(int unsigned round);
    rim_tb_axi_txn w;
    rim_tb_axi_txn r;
    env.axi.region = round;
    w = line_write(round, 1, line_on_home(round, 0, 1, 0), 0, '1);
    r = line_read(round + 8, 2, line_on_home(round + 8, 0, 2, 0));
    env.axi.push_write(w);
    env.axi.push_read(r);
    writes.push_back(w);
    reads.push_back(r);
    void'(env.apb.read_check(RegId, BlockId, '1, "RegId after reset"));
    void'(env.apb.read_check(
        RegTimeoutBase, 32'h0400, 32'h0000_FFFF, "RegTimeoutBase after reset"
    ));
  endfunction

  virtual function void built();
    queue_first_accesses(0);
  endfunction

  virtual function void start();
    next_phase("first accesses after the power-on reset");
  endfunction

  virtual function void during_reset();
    if (phase == 2 && writes.size() == 1) begin
      queue_first_accesses(1);
    end
  endfunction

  virtual function void advance();
    case (phase)
      1:
      if (env.drain_done()) begin
        env.hardware_reset(4);
        next_phase("second reset, accesses queued for its first cycle");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    foreach (writes[k]) begin
      expect_true(writes[k].answered && writes[k].resp_seen == AXI_RESP_OKAY, $sformatf(
                  "write %0d after reset not answered with OKAY", k));
      rim_tb_log::info($sformatf(
                       "round %0d: AW shown at %0d, accepted at %0d",
                       k,
                       writes[k].issue_cycle + 1,
                       writes[k].accept_cycle
                       ));
    end
    foreach (reads[k]) begin
      expect_true(reads[k].answered && reads[k].resp_seen == AXI_RESP_OKAY, $sformatf(
                  "read %0d after reset not answered with OKAY", k));
    end
  endfunction
endclass

// Four data snoops queued together under the 16-cycle bound
// Each round writes four lines and, once all four WriteBackFulls have reached
// their homes, loads the four lines in one cycle. The homes then send four
// snoops back to back while every line waits for its CompDBIDResp.
class test_small_four_data_snoops extends rim_tb_test;
  int unsigned rounds;
  int unsigned round;
  line_addr_t lines[$];
  int unsigned write_backs_before;
  bit snooped;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    rounds = 6;
    cfg.own_spread = 0;
    cfg.wb_latency = 80;
    cfg.pct_bready = 100;
    cfg.max_cycles = 20000;
  endfunction

  function void queue_round();
    lines.delete();
    write_backs_before = env.home.write_backs;
    snooped = 1'b0;
    for (int unsigned i = 0; i < 4; i++) begin
      lines.push_back(line_on_home(round % 4, round / 4, (2 * i + round) % NumHomes, 0));
      env.axi.push_write(line_write(round % 4, 0, lines[i], 0, '1));
    end
    round++;
  endfunction

  virtual function void start();
    queue_round();
    next_phase("four writes, snooped together after their write-backs");
  endfunction

  virtual function void advance();
    if (!snooped && env.home.write_backs == write_backs_before + 4) begin
      foreach (lines[k]) begin
        env.home.cpu_request(k, lines[k], 1'b0, 1'b0, env.now);
      end
      snooped = 1'b1;
    end
    if (env.drain_done()) begin
      if (round < rounds) begin
        queue_round();
        return;
      end
      check_end();
      env.finish();
    end
  endfunction

  virtual function void check_end();
    rim_tb_log::info($sformatf(
                     "%0d data snoops, at most %0d queued, longest answer %0d cycles",
                     env.home.data_snoops,
                     env.home.max_snoops_queued,
                     env.home.max_snoop_latency
                     ));
    expect_true(env.home.snoop_bursts >= rounds, $sformatf(
                "four snoops reached the bridge in four consecutive cycles only %0d times",
                env.home.snoop_bursts
                ));
    expect_true(env.home.data_snoops == 4 * rounds, $sformatf(
                "%0d of %0d snoops returned data", env.home.data_snoops, 4 * rounds));
  endfunction
endclass

// A read behind a long write burst of its stream whose W beats lag
class test_read_after_write_burst extends rim_tb_test;
  rim_tb_axi_txn burst;
  rim_tb_axi_txn reads [$];

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.max_outstanding_writes = 64;
    cfg.pct_rready = 100;
    cfg.max_cycles = 20000;
  endfunction

  virtual function void start();
    // Fill the write trackers from other streams first
    for (int unsigned s = 1; s < 4; s++) begin
      env.axi.push_write(page_write(s, s, 0, 0));
    end
    burst = page_write(0, 0, 0, 0);
    burst.w_delay = 300;
    env.axi.push_write(burst);
    reads.push_back(line_read(0, 5, burst.pieces[$].line_addr));
    reads.push_back(line_read(0, 6, burst.pieces[0].line_addr));
    reads.push_back(line_read(1, 7, line_on_home(1, 1, 0, 0)));
    next_phase("4 KB burst with lagging W beats, reads of its stream behind it");
  endfunction

  virtual function void advance();
    if (phase == 1 && burst.accepted) begin
      foreach (reads[k]) begin
        env.axi.push_read(reads[k]);
      end
      next_phase("reads queued after the burst's AW");
      return;
    end
    if (phase == 2) begin
      super.advance();
    end
  endfunction

  virtual function void check_end();
    expect_true(reads[0].answer_cycle > burst.pieces[$].request_cycle,
                "the read of the burst's last line finished before that line was requested");
    rim_tb_log::info($sformatf(
                     "other-stream read answered at %0d, burst B at %0d",
                     reads[2].answer_cycle,
                     burst.answer_cycle
                     ));
  endfunction
endclass

// Constrained-random writes and reads with CPU traffic
class test_random_mixed extends test_random_writes;
  rim_tb_axi_txn revisits[$];

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    count = IsLarge ? 120 : 90;
    cfg.pct_rready = 70;
    cfg.pct_revisit_read = 10;
  endfunction

  virtual function void start();
    rim_tb_axi_txn read;
    int unsigned   extra;
    for (int unsigned i = 0; i < count; i++) begin
      env.axi.push_write(env.axi.random_write());
      if (i % 2 == 0) begin
        read = env.axi.random_read();
        if (!read.expect_error && read.revisits_line()) begin
          revisits.push_back(read);
        end
        env.axi.push_read(read);
      end
    end

    // Reshape one more read when the draws gave none
    // The checks at the end need a WRAP read back to its start line, and the
    // reads of a seed at a share of 10% give none about once in a hundred.
    extra = 0;
    for (int unsigned tries = 0; revisits.size() == 0 && tries < 8; tries++) begin
      read = env.axi.random_read();
      if (read.expect_error) begin
        continue;
      end
      env.axi.make_revisit(read);
      read.build_pieces();
      if (read.revisits_line()) begin
        revisits.push_back(read);
        env.axi.push_read(read);
        extra++;
      end
    end
    rim_tb_log::info($sformatf(
                     "queued %0d random writes and %0d reads, %0d of them WRAP reads back to their start line",
                     count,
                     (count + 1) / 2 + extra,
                     revisits.size()
                     ));
  endfunction

  // Check that the reads back to their start line ran with both visits served
  virtual function void check_end();
    int unsigned served;
    expect_true(revisits.size() != 0, "set-up: no WRAP read comes back to its start line");
    served = 0;
    foreach (revisits[k]) begin
      bit all_served;
      all_served = revisits[k].answered && revisits[k].resp_seen == AXI_RESP_OKAY;
      foreach (revisits[k].pieces[m]) begin
        all_served &= revisits[k].pieces[m].read_data_valid && revisits[k].pieces[m].requested;
      end
      served += all_served;
    end
    rim_tb_log::info($sformatf(
                     "%0d of %0d WRAP reads back to their start line returned OKAY with a ReadOnce per visit",
                     served,
                     revisits.size()
                     ));
    expect_true(served != 0, "no WRAP read back to its start line was served on every visit");
  endfunction
endclass

// Read latency from AR to ReadOnce and from CompData to the first R beat
class test_read_latency extends rim_tb_test;
  rim_tb_axi_txn reads[$];
  int unsigned issued;
  int unsigned count;
  int unsigned req_limit;
  int unsigned data_limit;
  bit loaded;

  function new(rim_tb_env env);
    super.new(env);
    req_limit  = 4;
    data_limit = 4;
  endfunction

  virtual function void configure();
    count = 8;
    cfg.pct_rready = 100;
    cfg.ar_gap_max = 0;
    cfg.max_cycles = 30000;
  endfunction

  virtual function void start();
    next_phase("one read at a time");
  endfunction

  // Read on streams clear of the loaded variant's write stream
  // Streams 8 to 15 are used wherever the build has them, and the upper half
  // of the streams in a build with fewer.
  localparam int unsigned ReadStreams = (NumStreams < 16) ? NumStreams / 2 : 8;

  virtual function void advance();
    int unsigned stream;
    if (phase == 1) begin
      if (issued < count && env.axi.reads_out == 0 && env.axi.ar_q.size() == 0 &&
          env.axi.ar_cur == null && env.now > phase_cycle + 20) begin
        stream = ReadStreams + issued % ReadStreams;
        reads.push_back(line_read(stream, issued, line_on_home(stream, 0, issued % NumHomes, 0)));
        env.axi.push_read(reads[$]);
        issued++;
        phase_cycle = env.now;
      end
      if (issued == count && env.axi.reads_out == 0 && env.axi.ar_q.size() == 0 &&
          env.axi.ar_cur == null) begin
        next_phase("all reads done");
      end
      return;
    end
    super.advance();
  endfunction

  virtual function void check_end();
    int unsigned worst_req;
    int unsigned worst_data;
    int unsigned req;
    int unsigned data;
    worst_req  = 0;
    worst_data = 0;
    foreach (reads[k]) begin
      req  = reads[k].pieces[0].request_cycle - (reads[k].issue_cycle + 1);
      data = reads[k].first_r_cycle - reads[k].pieces[0].data_flit_cycle;
      if (req > worst_req) worst_req = req;
      if (data > worst_data) worst_data = data;
    end
    rim_tb_log::info($sformatf(
                     "read latency%s: AR to ReadOnce %0d cycles, CompData to R %0d cycles (worst of %0d reads)",
                     loaded ? " under write load" : "",
                     worst_req,
                     worst_data,
                     reads.size()
                     ));
    if (!loaded) begin
      expect_true(worst_req <= req_limit, $sformatf(
                  "AR to ReadOnce took %0d cycles, target %0d", worst_req, req_limit));
      expect_true(worst_data <= data_limit, $sformatf(
                  "CompData to first R beat took %0d cycles, target %0d", worst_data, data_limit));
    end
  endfunction
endclass

// The same reads while another stream writes at full rate
class test_read_latency_loaded extends test_read_latency;
  function new(rim_tb_env env);
    super.new(env);
    loaded = 1'b1;
  endfunction

  virtual function void configure();
    super.configure();
    cfg.pct_bready = 100;
    cfg.aw_gap_max = 0;
    cfg.w_lag_max = 0;
    cfg.pct_w_bubble = 0;
  endfunction

  virtual function void start();
    for (int unsigned p = 0; p < 16; p++) begin
      env.axi.push_write(page_write(0, 0, p, 0));
    end
    super.start();
  endfunction
endclass

// Four losses on one line escalate the write to WritePtl
class test_escalation extends rim_tb_test;
  line_addr_t slow_line;
  line_addr_t contended;
  line_mask_t half;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.max_cycles = 20000;
  endfunction

  virtual function void start();
    rim_tb_hline ln;
    for (int b = 0; b < LineBytes; b++) begin
      half[b] = b < 40;
    end
    slow_line = line_on_home(0, 0, 1, 0);
    contended = line_on_home(0, 0, 4, 0);
    ln = env.home.get_line(slow_line);
    ln.latency_override = 1500;
    ln = env.home.get_line(contended);
    ln.snoop_on_ack = LossEscalateCount;
    ln.snoop_on_ack_delay = 3;
    env.axi.push_write(line_write(0, 1, slow_line, 0, '1));
    env.axi.push_write(line_write(0, 1, contended, 0, half));
    env.axi.push_write(line_write(0, 1, line_on_home(0, 0, 5, 0), 0, '1));
    next_phase("a partial write snooped at every grant behind a slow head");
  endfunction

  virtual function void check_end();
    rim_tb_hline ln;
    ln = env.home.lines[contended];
    expect_true(ln.releases == LossEscalateCount, $sformatf(
                "%0d losses, expected %0d", ln.releases, LossEscalateCount));
    expect_true(env.home.write_ptls == 1, $sformatf("%0d WritePtl, expected 1", env.home.write_ptls
                ));
  endfunction
endclass

// A parity error on a flit to the bridge drains and resets the link
class test_link_parity extends rim_tb_test;
  localparam logic [31:0] DrainTimeoutSteps = 32'd4;

  int unsigned count;
  rim_tb_apb_op status;
  rim_tb_apb_op fence_reads[2];
  rim_tb_apb_op fence_clears[2];
  cycle_t cleared_at;
  int unsigned errors_before;
  int unsigned answered_before;
  int unsigned fenced_streams;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    count = 60;
    cfg.stream_count = 4;
    cfg.parity_error_flit = 150;
    cfg.allow_failures = 1'b1;
    cfg.max_cycles = 40000;
    cfg.answer_stall_cycles = 10000;
  endfunction

  virtual function void start();
    // Shorten the drain timeout below the stall watchdog
    // The bad flit may carry the only response a tracker waits for, and then
    // only the drain timeout ends the drain.
    void'(env.apb.write(RegLinkControl, DrainTimeoutSteps, "RegLinkControl"));
    for (int unsigned i = 0; i < count; i++) begin
      env.axi.push_write(env.axi.random_write());
      if (i % 4 == 0) begin
        env.axi.push_read(env.axi.random_read());
      end
    end
    next_phase("traffic until the bad flit");
  endfunction

  virtual function void advance();
    case (phase)
      1:
      if (env.home.link_resets != 0) begin
        next_phase("link went down");
      end
      2:
      if (env.link_up() && env.axi.idle() && env.apb.idle()) begin
        fence_reads[0] = env.apb.read(RegFenceLow, "RegFenceLow after the restart");
        fence_reads[1] = env.apb.read(RegFenceHigh, "RegFenceHigh after the restart");
        next_phase("link up again and every earlier transaction answered, reading the fences");
      end
      3:
      if (fence_reads[1].done) begin
        fenced_streams = $countones(fence_reads[0].rdata) + $countones(fence_reads[1].rdata);
        fence_clears[0] = env.apb.write(RegFenceClearLow, fence_reads[0].rdata, "RegFenceClearLow");
        fence_clears[1] =
            env.apb.write(RegFenceClearHigh, fence_reads[1].rdata, "RegFenceClearHigh");
        next_phase($sformatf("clearing the fences of %0d streams", fenced_streams));
      end
      4:
      if (fence_clears[1].done) begin
        if (cleared_at == 0) begin
          cleared_at = env.now;
        end

        // Permissions see the clear from two cycles after its access phase
        if (env.now >= cleared_at + 2) begin
          void'(env.apb.read_check(RegFenceLow, 32'd0, '1, "RegFenceLow after the clear"));
          void'(env.apb.read_check(RegFenceHigh, 32'd0, '1, "RegFenceHigh after the clear"));
          cfg.allow_failures = 1'b0;
          errors_before = env.axi.errors_answered;
          answered_before = env.axi.writes_answered;
          env.axi.region = 1;
          for (int unsigned i = 0; i < count / 2; i++) begin
            env.axi.push_write(env.axi.random_write());
          end
          status = env.apb.read(RegIrqStatus, "RegIrqStatus");
          next_phase("fences cleared, traffic that must complete without failures");
        end
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    expect_true(env.link.parity_injected, "the parity error was never injected");
    expect_true(status != null && status.done && status.rdata[ERR_LINK_PARITY],
                "RegIrqStatus does not show ERR_LINK_PARITY");
    expect_true(env.axi.writes_answered >= answered_before + count / 2, $sformatf(
                "%0d writes answered after the fence clear, expected %0d",
                env.axi.writes_answered - answered_before,
                count / 2
                ));
    expect_true(
        env.axi.errors_answered == errors_before, $sformatf(
        "%0d transactions failed after the fence clear", env.axi.errors_answered - errors_before));
    rim_tb_log::info($sformatf(
                     "link parity: %0d streams fenced by the drain, %0d writes after the clear",
                     fenced_streams,
                     count / 2
                     ));
  endfunction
endclass

// Poisoned bytes merged into a partly written line, with a loss and re-fill
class test_poison_merge extends rim_tb_test;
  line_addr_t slow_line;
  line_addr_t line;
  rim_tb_axi_txn write;
  rim_tb_axi_txn read;
  line_poison_t memory_poison;
  line_poison_t expected;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_rready = 100;
    cfg.max_cycles = 20000;
  endfunction

  virtual function void start();
    line_mask_t  mask;
    rim_tb_hline ln;
    rim_tb_line  reference;
    slow_line = line_on_home(0, 0, 1, 0);
    line = line_on_home(0, 0, 4, 0);

    // Words 0, 2, 4 and 5 are poisoned in memory
    memory_poison = 8'b0011_0101;
    ln = env.home.get_line(line);
    ln.poison = memory_poison;
    reference = env.refm.get_line(line);
    reference.ver_poison[0] = memory_poison;
    ln.snoop_on_ack = 1;
    ln.snoop_on_ack_delay = 2;
    ln = env.home.get_line(slow_line);
    ln.latency_override = 400;

    // Word 0 whole, word 1 in part, word 3 whole, word 4 in part
    mask = '0;
    for (int b = 0; b < 8; b++) mask[b] = 1'b1;
    for (int b = 8; b < 12; b++) mask[b] = 1'b1;
    for (int b = 24; b < 32; b++) mask[b] = 1'b1;
    for (int b = 32; b < 36; b++) mask[b] = 1'b1;
    write = line_write(0, 1, line, 0, mask);

    // W poison on words 1 and 3
    foreach (write.wuser[i]) begin
      write.wuser[i] = '0;
    end
    write.wuser[1/BeatWords][1%BeatWords] = 1'b1;
    write.wuser[3/BeatWords][3%BeatWords] = 1'b1;
    write.build_pieces();
    expected = 8'b0011_1110;
    env.axi.push_write(line_write(0, 1, slow_line, 0, '1));
    env.axi.push_write(write);
    next_phase("partial write with W poison, lost once and filled again");
  endfunction

  virtual function void advance();
    if (phase == 1 && write.answered) begin
      read = line_read(0, 2, line);
      env.axi.push_read(read);
      next_phase("reading the line back");
      return;
    end
    if (phase == 2) begin
      super.advance();
    end
  endfunction

  virtual function void check_end();
    expect_true(write.pieces[0].wpoison == 8'b0000_1010, $sformatf(
                "testbench W poison 0x%0h, expected 0x0a", write.pieces[0].wpoison));
    expect_true(
        env.refm.lines[line].ver_poison[$] == expected, $sformatf(
        "reference line poison 0x%0h, expected 0x%0h", env.refm.lines[line].ver_poison[$], expected
        ));
    expect_true(env.home.lines[line].releases == 1, $sformatf(
                "%0d losses before the final fill, expected 1", env.home.lines[line].releases));
    expect_true(
        env.home.lines[line].poison == expected, $sformatf(
        "line poison at its home 0x%0h, expected 0x%0h", env.home.lines[line].poison, expected));
  endfunction
endclass

// Atomics of every kind, and AtomicCompare racing partial writes
class test_atomics extends rim_tb_test;
  rim_tb_axi_txn atomics [$];
  int unsigned   next_id;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.pct_rready = 100;
    cfg.max_cycles = 30000;
    next_id = 128;
  endfunction

  // Bytes of a line after a write that is queued but not yet accepted
  function bit [255:0] after_write(line_addr_t line_addr, rim_tb_axi_txn w, int unsigned offset,
                                   int unsigned bytes);
    rim_tb_line ln;
    line_data_t line;
    bit [255:0] value;
    ln = env.refm.get_line(line_addr);
    line = rim_tb_merge(ln.ver_data[$], w.pieces[0].data, w.pieces[0].mask);
    value = '0;
    for (int unsigned k = 0; k < bytes; k++) begin
      value[8*k+:8] = line[8*(offset+k)+:8];
    end
    return value;
  endfunction

  function void atomic(int unsigned stream, line_addr_t line_addr, int unsigned offset,
                       axi_atop_t atop, int unsigned size, bit [255:0] compare);
    rim_tb_axi_txn t;
    bit [255:0] operand;
    for (int w = 0; w < 4; w++) begin
      operand[64*w+:64] = env.rng.next64();
    end
    t = env.axi.make_atomic(stream, next_id, {line_addr, 6'(offset)}, atop, size, 0, compare,
                            operand);
    next_id++;
    atomics.push_back(t);
    env.axi.push_write(t);
  endfunction

  virtual function void start();
    line_addr_t a;
    line_mask_t low;
    rim_tb_axi_txn w;
    for (int b = 0; b < LineBytes; b++) begin
      low[b] = b < 24;
    end

    // Every operation, size and endianness on its own line
    for (int unsigned op = 0; op < 8; op++) begin
      for (int unsigned size = 0; size < 4; size++) begin
        a = line_on_home(2, op, size * 2, 0);
        atomic(2, a, 8 * (op % 4), {2'b01, op[0], 3'(op)}, size, '0);
        atomic(2, a, 32, {2'b10, size[0], 3'(op)}, size, '0);
      end
    end
    for (int unsigned size = 0; size < 4; size++) begin
      atomic(3, line_on_home(3, 0, size, 0), 16, AtopSwap, size, '0);
    end

    // AtomicCompare after a partial write of another stream, matching and not
    for (int unsigned k = 0; k < 6; k++) begin
      int unsigned size;
      int unsigned offset;
      size = 1 + k % 5;
      offset = (k % 2 == 0) ? 0 : (1 << size) / 2;
      a = line_on_home(4, 0, k, 0);
      w = line_write(5, 1, a, 0, low);
      env.axi.push_write(w);

      // The partial write that arrives first decides the compared value
      atomic(4, a, offset, AtopCompare, size, (k < 3) ? '0 : after_write(
             a, w, offset, (1 << size) / 2));
      env.axi.push_write(line_write(6, 2, a, 0, low));
    end
    next_phase("atomics queued");
  endfunction

  virtual function void check_end();
    foreach (atomics[k]) begin
      expect_true(atomics[k].answered && atomics[k].resp_seen == AXI_RESP_OKAY, $sformatf(
                  "%s not answered with OKAY", atomics[k].name()));
      if (atomics[k].atomic_returns_data()) begin
        expect_true(atomics[k].r_done, $sformatf("%s returned no R", atomics[k].name()));
      end
    end
  endfunction
endclass

// Selection by name
class rim_tb_test_factory;
  static function rim_tb_test create(rim_tb_env env);
    case (env.cfg.test_name)
      "test_smoke_write": begin
        test_smoke_write t = new(env);
        return t;
      end
      "test_random_writes": begin
        test_random_writes t = new(env);
        return t;
      end
      "test_same_line_strobes": begin
        test_same_line_strobes t = new(env);
        return t;
      end
      "test_grant_after_realloc": begin
        test_grant_after_realloc t = new(env);
        return t;
      end
      "test_retry_grant_oldest": begin
        test_retry_grant_oldest t = new(env);
        return t;
      end
      "test_snoop_uncommitted_waiting": begin
        test_snoop_uncommitted_waiting t = new(env);
        return t;
      end
      "test_relaxed_reuse": begin
        test_relaxed_reuse t = new(env);
        return t;
      end
      "test_throughput_ordered": begin
        test_throughput_ordered t = new(env);
        return t;
      end
      "test_throughput_snooped": begin
        test_throughput_snooped t = new(env);
        return t;
      end
      "test_reset_midtraffic": begin
        test_reset_midtraffic t = new(env);
        return t;
      end
      "test_write_after_reset": begin
        test_write_after_reset t = new(env);
        return t;
      end
      "test_small_four_data_snoops": begin
        test_small_four_data_snoops t = new(env);
        return t;
      end
      "test_read_after_write_burst": begin
        test_read_after_write_burst t = new(env);
        return t;
      end
      "test_random_mixed": begin
        test_random_mixed t = new(env);
        return t;
      end
      "test_read_latency": begin
        test_read_latency t = new(env);
        return t;
      end
      "test_read_latency_loaded": begin
        test_read_latency_loaded t = new(env);
        return t;
      end
      "test_escalation": begin
        test_escalation t = new(env);
        return t;
      end
      "test_link_parity": begin
        test_link_parity t = new(env);
        return t;
      end
      "test_poison_merge": begin
        test_poison_merge t = new(env);
        return t;
      end
      "test_atomics": begin
        test_atomics t = new(env);
        return t;
      end
      "test_reset_atomics": begin
        test_reset_atomics t = new(env);
        return t;
      end
      default: begin
        rim_tb_test t;
        t = rim_tb_link_deadlock_factory::create(env);
        if (t == null) begin
          t = rim_tb_errors_factory::create(env);
        end
        if (t == null) begin
          t = rim_tb_protocol_factory::create(env);
        end
        if (t == null) begin
          t = rim_tb_gaps_factory::create(env);
        end
        if (t == null) begin
          t = rim_tb_holes_factory::create(env);
        end
        if (t == null) begin
          t = rim_tb_writeback_factory::create(env);
        end
        if (t == null) begin
          t = rim_tb_reads_factory::create(env);
        end
        if (t == null) begin
          t = rim_tb_stranded_factory::create(env);
        end
        if (t == null) begin
          t = rim_tb_wrap_factory::create(env);
        end
        if (t == null) begin
          t = rim_tb_ecc_factory::create(env);
        end
        if (t == null) begin
          t = rim_tb_stress_factory::create(env);
        end
        if (t == null) begin
          t = rim_tb_ecc_atomics_factory::create(env);
        end
        if (t == null) begin
          t = rim_tb_ecc_atomics_more_factory::create(env);
        end
        if (t == null) begin
          t = rim_tb_meetings_factory::create(env);
        end
        if (t == null) begin
          t = rim_tb_link_faults_factory::create(env);
        end
        if (t == null) begin
          t = rim_tb_link_drain_factory::create(env);
        end
        return t;
      end
    endcase
  endfunction
endclass
