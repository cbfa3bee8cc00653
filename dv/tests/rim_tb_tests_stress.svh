// Random stress of the whole block

// A two-bit flip whose stored bits are put back once its write has left
class rim_tb_stress_flip;
  rim_tb_piece piece;
  rim_tb_lbuf_flip flip;
  int unsigned word;
  lbuf_row_bits_t row;
  bit captured;
  bit consumed;
endclass

// Every feature of the bridge at once, each at its own rate
// Traffic is generated as the AXI queues drain. Errors are injected at
// random cycles. The reference predicts the answer of every transaction that
// a fence decides, and either answer is accepted only where the outcome is
// free. A stream that an error fences gets no new traffic until its
// outstanding transactions are answered and software has cleared its fence.
class test_random_stress extends rim_tb_test;
  localparam int unsigned RandomPages = 4;
  localparam int unsigned AtomicPage = 6;
  localparam int unsigned SlowPage = 7;
  localparam int unsigned TimeoutBase = 500;
  localparam int unsigned LateCycles = 2000;
  localparam int unsigned NeverCycles = 1_000_000_000;
  localparam int unsigned DrainTimeoutSteps = 4;
  localparam int unsigned FenceSettleCycles = 64;
  localparam int unsigned ReportInterval = 5000;
  localparam int unsigned FinishLimit = 20000;

  // Knobs
  int unsigned txn_count;
  int unsigned pct_read;
  int unsigned pct_read_own;
  int unsigned pct_atomic;
  int unsigned pct_atomic_race;
  int unsigned pct_long;
  int unsigned flip1_rate;
  int unsigned flip2_rate;
  bit flip2_fills;
  int unsigned nderr_rate;
  int unsigned read_timeout_rate;
  int unsigned write_timeout_rate;
  int unsigned retry_timeout_rate;
  int unsigned wb_timeout_rate;
  int unsigned starve_rate;
  int unsigned pct_parity;
  int unsigned pct_dbid_error;
  int unsigned pct_reset;

  // Traffic
  int unsigned generated;
  int unsigned next_atomic_id;
  int unsigned slow_lines[int];
  rim_tb_axi_txn recent_writes[$];
  bit blocked[int];
  cycle_t stream_quiet_since[int];
  rim_tb_apb_op fence_clears[int];
  cycle_t fence_clear_done[int];

  // Single events and their trigger points
  int unsigned parity_at;
  int unsigned dbid_at;
  int unsigned reset_at;
  bit parity_armed;
  bit dbid_armed;
  int unsigned bad_dbids_seen;
  bit reset_done;

  // Link error and reset handling
  bit link_error;
  int unsigned link_resets_seen;
  bit link_went_down;
  rim_tb_apb_op clear_all_op;
  cycle_t clear_all_done;
  bit reprogram;
  bit final_drain;
  bit final_checks;
  rim_tb_apb_op status_op;
  rim_tb_apb_op corrected_op;
  rim_tb_apb_op uncorrected_op;

  // Credit starvation
  int starve_channel;
  cycle_t starve_until;

  // Line buffer flips
  bit flipped_word[int];
  rim_tb_stress_flip flips[$];
  rim_tb_stress_flip capture;
  int unsigned retry_watch_home;
  int unsigned retry_watch_count;
  bit retry_pending;
  bit retry_watch;
  cycle_t retry_window_end;

  // Causes seen since the last hardware reset, for the interrupt status
  logic [15:0] causes;
  int unsigned flips1_since_reset;
  int unsigned flips2_since_reset;
  int unsigned consumed_since_reset;

  // Feature counts for the summary
  int unsigned count_flip1;
  int unsigned count_flip2;
  int unsigned count_flip2_fill;
  int unsigned count_flip2_unwritten;
  int unsigned count_flip2_refill;
  int unsigned count_nderr;
  int unsigned count_read_timeout;
  int unsigned count_write_timeout;
  int unsigned count_retry_timeout;
  int unsigned count_wb_timeout;
  int unsigned count_starve;
  int unsigned count_atomic;
  int unsigned count_race;
  int unsigned count_link_errors;
  int unsigned count_fence_clears;
  cycle_t last_report;
  cycle_t finish_started;
  int unsigned last_answers;
  cycle_t last_answer_cycle;
  cycle_t link_up_cycle;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  // Read one knob from its plusarg
  function int unsigned knob(string name, int unsigned value);
    int unsigned given;
    if ($value$plusargs({name, "=%d"}, given)) begin
      return given;
    end
    return value;
  endfunction

  virtual function void configure();
    txn_count = knob("STRESS_TXNS", 500);
    pct_read = knob("PCT_READ", 30);
    pct_read_own = knob("PCT_READ_OWN", 40);
    pct_atomic = knob("PCT_ATOMIC", 6);
    pct_atomic_race = knob("PCT_ATOMIC_RACE", 30);
    pct_long = knob("PCT_LONG_BURST", 4);
    flip1_rate = knob("FLIP1_RATE", 30);
    flip2_rate = knob("FLIP2_RATE", 10);
    flip2_fills = knob("FLIP2_FILLS", 0) != 0;
    nderr_rate = knob("NDERR_RATE", 4);
    read_timeout_rate = knob("READ_TIMEOUT_RATE", 3);
    write_timeout_rate = knob("WRITE_TIMEOUT_RATE", 2);
    retry_timeout_rate = knob("RETRY_TIMEOUT_RATE", 2);
    wb_timeout_rate = knob("WB_TIMEOUT_RATE", 2);
    starve_rate = knob("STARVE_RATE", 8);
    pct_parity = knob("PCT_PARITY", 25);
    pct_dbid_error = knob("PCT_DBID_ERROR", 15);
    pct_reset = knob("PCT_RESET", 20);

    cfg.stream_count = 8;
    cfg.id_count = 8;
    cfg.page_count = RandomPages;
    cfg.pct_relaxed = knob("PCT_RELAXED", 15);
    cfg.pct_id_ordered = knob("PCT_ID_ORDERED", 15);
    cfg.pct_partial_strobe = knob("PCT_PARTIAL", 25);
    cfg.pct_protocol_error = knob("PCT_PROTOCOL_ERROR", 2);
    cfg.pct_poison = knob("PCT_POISON", 3);
    cfg.pct_retry = 5;
    cfg.grant_delay_max = 400;
    cfg.pct_bready = 70;
    cfg.pct_rready = 70;
    cfg.cpu_snoop_pct = 5;
    cfg.cpu_load_pct = knob("CPU_LOAD_PCT", 2);
    cfg.cpu_store_pct = knob("CPU_STORE_PCT", 1);
    cfg.cpu_lines = 1'b1;
    cfg.pct_single_slot = 10;
    cfg.pct_empty_flit = 1;
    cfg.max_outstanding_writes = 64;
    cfg.max_outstanding_reads = 32;
    cfg.max_cycles = knob("MAX_CYCLES", 150000);
    // Use its own answer watch, which also covers a link held down
    cfg.watch_answers = 1'b0;

    // Accept a credited WriteBackFull or Evict only when asked, since only
    // a request the home may refuse spends a kept CreditGrant
    cfg.kept_grant_any_request = knob("STRICT_KEPT_GRANT", 1) == 0;
    next_atomic_id = 128;
  endfunction

  virtual function void start();
    int unsigned delay;

    // Pick the single events of this seed from the test's own random source
    parity_at = env.rng.chance(pct_parity) ? env.rng.range(txn_count / 4, txn_count * 3 / 4) : 0;
    dbid_at = env.rng.chance(pct_dbid_error) ? env.rng.range(txn_count / 4, txn_count * 3 / 4) : 0;
    reset_at = env.rng.chance(pct_reset) ? env.rng.range(txn_count / 4, txn_count * 3 / 4) : 0;
    delay = env.rng.below(4);
    if (!$test$plusargs("MESH_CREDIT_DELAY")) begin
      cfg.mesh_credit_delay = delay;
    end
    starve_channel = -1;
    program_registers();
    rim_tb_log::info($sformatf(
                     {
                       "stress: %0d transactions, reads %0d%%, atomics %0d%%, long bursts %0d%%, ",
                       "parity error at %0d, CompDBIDResp error at %0d, reset at %0d ",
                       "(0 is none), mesh credit delay %0d"
                     },
                     txn_count,
                     pct_read,
                     pct_atomic,
                     pct_long,
                     parity_at,
                     dbid_at,
                     reset_at,
                     cfg.mesh_credit_delay
                     ));
    next_phase("random traffic");
  endfunction

  // Timeouts short enough to hit, and a drain timeout below the stall watchdog
  function void program_registers();
    void'(env.apb.write(RegTimeoutBase, 32'(TimeoutBase), "RegTimeoutBase"));
    void'(env.apb.write(RegLinkControl, 32'(DrainTimeoutSteps), "RegLinkControl"));
    cfg.drain_timeout_cycles = 256 * DrainTimeoutSteps;
  endfunction

  // Streams open for new traffic
  function void open_streams(ref int unsigned streams[$]);
    streams.delete();
    for (int unsigned s = 0; s < cfg.stream_count; s++) begin
      if (!blocked.exists(s) || !blocked[s]) begin
        streams.push_back(s);
      end
    end
  endfunction

  function bit is_blocked(int unsigned stream);
    return blocked.exists(stream) && blocked[stream];
  endfunction

  // Every transaction queued or outstanding, once each
  function void all_txns(ref rim_tb_axi_txn found[$]);
    found.delete();
    foreach (env.axi.aw_q[k]) found.push_back(env.axi.aw_q[k]);
    foreach (env.axi.ar_q[k]) found.push_back(env.axi.ar_q[k]);
    if (env.axi.aw_cur != null) found.push_back(env.axi.aw_cur);
    if (env.axi.ar_cur != null) found.push_back(env.axi.ar_cur);
    foreach (env.axi.b_wait[id]) begin
      foreach (env.axi.b_wait[id][k]) found.push_back(env.axi.b_wait[id][k]);
    end
    foreach (env.axi.r_wait[id]) begin
      foreach (env.axi.r_wait[id][k]) begin
        if (!env.axi.r_wait[id][k].is_write) found.push_back(env.axi.r_wait[id][k]);
      end
    end
  endfunction

  // Let a transaction fail, and its refused pieces leave their retry wait
  // A fenced piece that waits for its CreditGrant can fail at its permission
  // and free its tracker long before its B, so the home must not expect it to
  // take the next grant.
  function void let_fail(rim_tb_axi_txn t);
    t.may_fail = 1'b1;
    foreach (t.pieces[k]) begin
      t.pieces[k].retry_may_end = 1'b1;
    end
  endfunction

  // Fence a stream at a piece that an injected error fails
  // The failing piece may still wait for its AW. The reference predicts every
  // queued and outstanding transaction of the stream against it, and every
  // transaction accepted later until the fence is cleared.
  function void fence_stream(rim_tb_piece failing, string why);
    rim_tb_axi_txn found  [$];
    int unsigned   stream;
    stream = failing.stream;
    failing.txn.must_fail = 1'b1;
    foreach (failing.txn.pieces[k]) begin
      failing.txn.pieces[k].retry_may_end = 1'b1;
    end
    env.refm.fence(failing);
    all_txns(found);
    foreach (found[k]) begin
      if (found[k].user.stream == stream) begin
        env.refm.predict(found[k]);
      end
    end
    if (!is_blocked(stream)) begin
      rim_tb_log::info($sformatf("stress: stream %0d held for %s", stream, why));
    end
    blocked[stream] = 1'b1;
    stream_quiet_since[stream] = 0;
    fence_clears.delete(stream);
  endfunction

  // Clear the fence of a held stream once it is quiet, then open it again
  function void release_streams();
    rim_tb_axi_txn found[$];
    bit busy[int];
    if (env.now % 16 != 0) begin
      return;
    end
    all_txns(found);
    foreach (found[k]) begin
      busy[found[k].user.stream] = 1'b1;
    end
    foreach (blocked[s]) begin
      if (!blocked[s]) begin
        continue;
      end
      if (busy.exists(s)) begin
        stream_quiet_since[s] = 0;
        continue;
      end
      if (stream_quiet_since[s] == 0) begin
        stream_quiet_since[s] = env.now;
      end

      // Wait past the fence bound, since B of the failing write may come first
      if (!fence_clears.exists(s)) begin
        if (env.now >= stream_quiet_since[s] + FenceSettleCycles) begin
          env.refm.clear_fence(s);
          fence_clears[s] = env.apb.write(
              s < 32 ? RegFenceClearLow : RegFenceClearHigh,
              32'(1) << (s % 32),
              $sformatf(
                  "clear of fence %0d", s)
          );
          fence_clear_done[s] = 0;
        end
        continue;
      end
      if (fence_clears[s].done && fence_clear_done[s] == 0) begin
        fence_clear_done[s] = env.now;
      end
      if (fence_clear_done[s] != 0 && env.now >= fence_clear_done[s] + 2) begin
        blocked[s] = 1'b0;
        fence_clears.delete(s);
        count_fence_clears++;
        rim_tb_log::info($sformatf("stress: stream %0d fence cleared, traffic resumes", s));
      end
    end
  endfunction

  // A fresh line of a stream's slow page, never CPU-shared
  function line_addr_t slow_line(int unsigned stream);
    line_addr_t line_addr;
    int unsigned index;
    addr_t base;
    if (!slow_lines.exists(stream)) begin
      slow_lines[stream] = 0;
    end
    index = slow_lines[stream];
    slow_lines[stream] = slow_lines[stream] + 1;
    if (index % 4 == 3) begin
      index++;
      slow_lines[stream] = slow_lines[stream] + 1;
    end
    base = env.axi.page_addr(stream, SlowPage);
    line_addr = base[AddrWidth-1:LineOffsetWidth] + line_addr_t'(index % PagePieces);
    return line_addr;
  endfunction

  // A line of a stream's atomic page that CPUs never store into
  function line_addr_t atomic_line(int unsigned stream);
    addr_t base;
    int unsigned index;
    base  = env.axi.page_addr(stream, AtomicPage);
    index = env.rng.below(16) * 4 + env.rng.below(3);
    return base[AddrWidth-1:LineOffsetWidth] + line_addr_t'(index);
  endfunction

  // An ID no outstanding transaction uses, for an atomic
  function int unsigned free_atomic_id();
    for (int unsigned i = 0; i < 128; i++) begin
      int unsigned id;
      id = 128 + (next_atomic_id + i) % 128;
      if ((!env.axi.b_wait.exists(
              id
          ) || env.axi.b_wait[id].size() == 0) && (!env.axi.r_wait.exists(
              id
          ) || env.axi.r_wait[id].size() == 0)) begin
        next_atomic_id = id + 1;
        return id;
      end
    end
    return 128 + next_atomic_id++ % 128;
  endfunction

  // One random atomic, now and then raced by a partial write of another stream
  function void push_atomic(int unsigned stream);
    rim_tb_axi_txn t;
    rim_tb_axi_txn race;
    line_addr_t line_addr;
    axi_atop_t atop;
    int unsigned kind;
    int unsigned size;
    int unsigned offset;
    int unsigned n;
    int unsigned streams[$];
    bit [255:0] compare;
    bit [255:0] operand;
    line_mask_t low;
    rim_tb_line ln;

    line_addr = atomic_line(stream);
    kind = env.rng.below(4);
    case (kind)
      0: atop = {AtopStore, env.rng.chance(50) ? 1'b1 : 1'b0, 3'(env.rng.below(8))};
      1: atop = {AtopLoad, env.rng.chance(50) ? 1'b1 : 1'b0, 3'(env.rng.below(8))};
      2: atop = AtopSwap;
      default: atop = AtopCompare;
    endcase
    size = (atop == AtopCompare) ? env.rng.range(1, 5) : env.rng.below(4);
    n = 1 << size;

    // Align the value to its size, or for AtomicCompare to half of it
    if (atop == AtopCompare) begin
      offset = env.rng.below(LineBytes / n) * n + (env.rng.chance(50) ? n / 2 : 0);
    end else begin
      offset = env.rng.below(LineBytes / n) * n;
    end
    for (int w = 0; w < 4; w++) begin
      operand[64*w+:64] = env.rng.next64();
    end

    // Compare with the current value half of the time, so the swap happens
    compare = '0;
    ln = env.refm.get_line(line_addr);
    if (atop == AtopCompare && env.rng.chance(50)) begin
      for (int unsigned k = 0; k < n / 2; k++) begin
        compare[8*k+:8] = ln.ver_data[$][8*(offset+k)+:8];
      end
    end else begin
      compare = operand ^ {4{env.rng.next64()}};
    end

    // Race a partial write of another stream to the same line
    open_streams(streams);
    if (streams.size() > 1 && env.rng.chance(pct_atomic_race)) begin
      int unsigned other;
      other = streams[env.rng.below(streams.size())];
      if (other != stream) begin
        for (int b = 0; b < LineBytes; b++) begin
          low[b] = env.rng.chance(40);
        end
        race = line_write(other, env.rng.below(cfg.id_count), line_addr, env.rng.below(3), low);
        env.axi.push_write(race);
        generated++;
        count_race++;
      end
    end
    t = env.axi.make_atomic(
        stream,
        free_atomic_id(),
        {
          line_addr, 6'(offset)
        },
        atop,
        size,
        env.rng.below(
            3
        ),
        compare,
        operand
    );
    env.axi.push_write(t);
    generated++;
    count_atomic++;
    rim_tb_log::info($sformatf(
                     "stress: atomic %s of %0d bytes at byte %0d of %s, AXI ID %0d, stream %0d",
                     atomic_name(
                         atop
                     ),
                     n,
                     offset,
                     rim_tb_line_name(
                         line_addr
                     ),
                     t.id,
                     stream
                     ));
  endfunction

  function string atomic_name(axi_atop_t atop);
    if (atop == AtopSwap) return "AtomicSwap";
    if (atop == AtopCompare) return "AtomicCompare";
    if (atop[5:4] == AtopStore) return "AtomicStore";
    return "AtomicLoad";
  endfunction

  // A read of bytes a recent write of the same stream wrote
  function rim_tb_axi_txn read_own();
    rim_tb_axi_txn w;
    for (int tries = 0; tries < 4 && recent_writes.size() != 0; tries++) begin
      w = recent_writes[env.rng.below(recent_writes.size())];
      if (!is_blocked(w.user.stream) && w.accepted) begin
        return env.axi.make_read(w.user.stream, env.rng.below(cfg.id_count), w.addr, w.len, w.size,
                                 w.burst);
      end
    end
    return null;
  endfunction

  // Keep the AXI queues fed
  function void generate_traffic();
    rim_tb_axi_txn t;
    int unsigned   streams[$];
    int unsigned   pick;
    open_streams(streams);
    if (streams.size() == 0) begin
      return;
    end
    for (int i = 0; i < 4 && generated < txn_count; i++) begin
      if (env.axi.aw_q.size() >= 6 || env.axi.ar_q.size() >= 6) begin
        return;
      end
      pick = env.rng.below(100);
      if (pick < pct_atomic) begin
        push_atomic(streams[env.rng.below(streams.size())]);
        continue;
      end
      if (pick < pct_atomic + pct_read) begin
        t = env.rng.chance(pct_read_own) ? read_own() : null;
        if (t == null) begin
          t = env.axi.random_read();
        end
        if (!is_blocked(t.user.stream)) begin
          env.axi.push_read(t);
          generated++;
        end
        continue;
      end
      cfg.max_burst_bytes = env.rng.chance(pct_long) ? 4096 : 1024;
      t = env.axi.random_write();
      if (is_blocked(t.user.stream)) begin
        continue;
      end
      env.axi.push_write(t);
      generated++;
      if (!t.expect_error) begin
        recent_writes.push_back(t);
        if (recent_writes.size() > 64) begin
          void'(recent_writes.pop_front());
        end
      end
    end
  endfunction

  // NDERR on the grant of a request that is waiting at its home
  function void inject_nderr();
    rim_tb_tag t;
    rim_tb_hline ln;
    int keys[$];
    foreach (env.home.tags[k]) begin
      keys.push_back(k);
    end
    if (keys.size() == 0) begin
      return;
    end
    t = env.home.tags[keys[env.rng.below(keys.size())]];
    if (!t.active || t.piece == null || t.grant_sent || t.refused ||
        !(t.kind inside {OP_READ_UNIQUE, OP_MAKE_UNIQUE}) || t.piece.failed ||
        is_blocked(
            t.piece.stream
        )) begin
      return;
    end
    ln = env.home.get_line(t.line_addr);
    if (ln.ops.size() == 0 || ln.ops[0].piece != t.piece || ln.ops[0].stage != STAGE_TIMER ||
        ln.ops[0].due <= env.now + 1 || ln.grant_errors != 0) begin
      return;
    end
    ln.grant_error  = RESP_NDERR;
    ln.grant_errors = 1;
    fence_stream(t.piece, $sformatf("an NDERR on the grant of %s", t.piece.name()));
    causes[ERR_NDERR] = 1'b1;
    count_nderr++;
  endfunction

  // A read whose data comes after its timeout
  function void inject_read_timeout();
    int unsigned streams[$];
    int unsigned stream;
    line_addr_t line_addr;
    rim_tb_hline slow;
    rim_tb_axi_txn t;
    open_streams(streams);
    if (streams.size() == 0) begin
      return;
    end
    stream = streams[env.rng.below(streams.size())];
    line_addr = slow_line(stream);
    slow = env.home.get_line(line_addr);
    slow.read_latency_override = LateCycles;
    t = line_read(stream, env.rng.below(cfg.id_count), line_addr);
    t.must_fail = 1'b1;
    env.axi.push_read(t);
    generated++;
    causes[ERR_READ_TIMEOUT] = 1'b1;
    causes[ERR_LATE_RESPONSE] = 1'b1;
    causes[ERR_PARKED] = 1'b1;
    count_read_timeout++;
  endfunction

  // A write whose grant never comes, until the link is reset
  function void inject_write_timeout();
    int unsigned streams[$];
    int unsigned stream;
    line_addr_t line_addr;
    rim_tb_hline slow;
    rim_tb_axi_txn t;
    open_streams(streams);
    if (streams.size() == 0) begin
      return;
    end
    stream = streams[env.rng.below(streams.size())];
    line_addr = slow_line(stream);
    slow = env.home.get_line(line_addr);
    slow.latency_override = NeverCycles;

    // Keep it relaxed so no CPU load of a recent ordered write waits behind it
    t = line_write(stream, env.rng.below(cfg.id_count), line_addr, 1, '1);
    env.axi.push_write(t);
    generated++;
    fence_stream(t.pieces[0], $sformatf("the write timeout of %s", t.name()));
    final_drain = 1'b1;
    causes[ERR_WRITE_TIMEOUT] = 1'b1;
    causes[ERR_PARKED] = 1'b1;
    count_write_timeout++;
  endfunction

  // The next refused request of a home gets its CreditGrant after its timeout
  // Refuse nothing else there until the late grant is in, so that the grant
  // cannot pass to a later refused request and time that one out.
  function void inject_retry_timeout();
    int unsigned h;
    if (retry_pending || retry_watch || retry_window_end != 0) begin
      return;
    end
    h = env.rng.below(NumHomes);
    env.home.ports[h].no_random_retries = 1'b1;
    retry_pending = 1'b1;
    retry_watch_home = h;
    causes[ERR_WRITE_TIMEOUT] = 1'b1;
    causes[ERR_READ_TIMEOUT] = 1'b1;
    count_retry_timeout++;
    rim_tb_log::info($sformatf(
                     "stress: home %0d refuses nothing until its CreditGrants are spent", h));
  endfunction

  // Refuse the next request of the home once it owes and keeps no grant
  // A CreditGrant goes to the tracker that has waited longest on its home.
  // The grant of an earlier refusal whose tracker has left would otherwise
  // reach the refused request long before its late grant and let it pass.
  function void start_retry_timeout();
    rim_tb_port port;
    if (!retry_pending || !env.home.grants_settled(retry_watch_home)) begin
      return;
    end
    port = env.home.ports[retry_watch_home];
    port.force_retries = 1;
    port.grant_delay_override = LateCycles;
    retry_window_end = env.now + 2 * LateCycles;
    retry_pending = 1'b0;
    retry_watch = 1'b1;
    retry_watch_count = port.retries;
    rim_tb_log::info(
        $sformatf("stress: home %0d refuses its next request and grants it late", retry_watch_home
        ));
  endfunction

  // Find the request the home refused and hold its stream
  function void watch_retry();
    rim_tb_port  port;
    rim_tb_piece p;
    start_retry_timeout();
    if (retry_window_end != 0 && env.now >= retry_window_end) begin
      env.home.ports[retry_watch_home].no_random_retries = 1'b0;
      retry_window_end = 0;
    end
    if (!retry_watch) begin
      return;
    end
    port = env.home.ports[retry_watch_home];
    if (port.retries == retry_watch_count) begin
      return;
    end
    port.grant_delay_override = 0;
    retry_watch = 1'b0;
    if (port.retried.size() == 0 || port.retried[$].piece == null) begin
      return;
    end
    p = port.retried[$].piece;

    // Fail the refused piece, whose grant comes after its wait times out
    // A write also fences its stream. A read fails alone, so the other
    // pieces of its burst still return OKAY.
    if (p.is_write()) begin
      fence_stream(p, $sformatf("the retry timeout of %s", p.name()));
      return;
    end
    p.must_fail = 1'b1;
    if (p.txn.pieces.size() == 1) begin
      p.txn.must_fail = 1'b1;
    end else begin
      p.txn.may_fail = 1'b1;
    end
    foreach (p.txn.pieces[k]) begin
      p.txn.pieces[k].retry_may_end = 1'b1;
    end
  endfunction

  // A committed write whose CompDBIDResp comes after the write-back timeout
  function void inject_wb_timeout();
    int unsigned streams[$];
    int unsigned stream;
    line_addr_t line_addr;
    rim_tb_hline slow;
    open_streams(streams);
    if (streams.size() == 0) begin
      return;
    end
    stream = streams[env.rng.below(streams.size())];
    line_addr = slow_line(stream);
    slow = env.home.get_line(line_addr);
    slow.wb_latency_override = LateCycles;
    env.axi.push_write(line_write(stream, env.rng.below(cfg.id_count), line_addr, 0, '1));
    generated++;
    causes[ERR_WB_TIMEOUT] = 1'b1;
    count_wb_timeout++;
  endfunction

  // End a credit starvation that is due
  function void end_starvation();
    if (starve_channel >= 0 && env.now >= starve_until) begin
      env.link.credit_hold[starve_channel] = 1'b0;
      starve_channel = -1;
    end
  endfunction

  // Give the bridge no credit of one channel for a while
  function void starve_credits();
    if (starve_channel >= 0) begin
      end_starvation();
      return;
    end
    if (env.rng.below(10000) >= starve_rate) begin
      return;
    end
    starve_channel = env.rng.below(NumOutChannels);
    starve_until = env.now + env.rng.range(30, 250);
    env.link.credit_hold[starve_channel] = 1'b1;
    env.link.credit_allow[starve_channel] = 0;
    count_starve++;
    rim_tb_log::info(
        $sformatf(
        "stress: no credits on outgoing channel %0d until cycle %0d", starve_channel, starve_until
        ));
  endfunction

  // One flipped bit in a word of a tracker row that no flip touched before
  function void flip_one_bit();
    int keys[$];
    int unsigned tracker;
    int unsigned word;
    int unsigned bits[$];
    foreach (env.home.tags[k]) begin
      keys.push_back(k);
    end
    if (keys.size() == 0 || rim_tb_lbuf_inject::pending.size() != 0 || capture != null) begin
      return;
    end
    tracker = keys[env.rng.below(keys.size())] % NumTrackers;
    word = env.rng.below(WordsPerLine);
    if (flipped_word.exists(tracker * WordsPerLine + word)) begin
      return;
    end
    flipped_word[tracker*WordsPerLine+word] = 1'b1;
    bits.push_back(env.rng.below(CodeWidth));
    rim_tb_lbuf_inject::flip_word(tracker, word, bits);
    causes[ERR_ECC_CORRECTED] = 1'b1;
    flips1_since_reset++;
    count_flip1++;
  endfunction

  // Whether a piece may take a two-bit flip that the models predict exactly
  // A full-line write that waits for its grant is read only after the
  // commit, by WriteBack data, SnpRespData or WritePtl data, and each of them
  // sends the word poisoned. With FLIP2_FILLS a partial write that waits for
  // its grant may be flipped too. Its fill is then the first read, or
  // WritePtl data after an escalation. Either poisons a word that the byte
  // mask touches and leaves any other word to the home's bytes, and the fill
  // writes that word back with fresh check bits, so later reads find no error.
  function bit two_bit_candidate(rim_tb_tag t);
    rim_tb_piece p;
    p = t.piece;
    if (!t.active || p == null || t.grant_sent || t.refused || p.escalated || p.failed ||
        p.txn.may_fail || p.txn.must_fail || env.now < p.request_cycle + 30) begin
      return 1'b0;
    end
    if (t.kind == OP_MAKE_UNIQUE && p.kind == KIND_WRITE_FULL) begin
      return 1'b1;
    end
    return flip2_fills && t.kind == OP_READ_UNIQUE && p.kind == KIND_WRITE_PARTIAL;
  endfunction

  // Two flipped data bits in a write that waits for its grant
  function void flip_two_bits();
    rim_tb_piece candidates[$];
    rim_tb_tag t;
    rim_tb_piece p;
    rim_tb_stress_flip f;
    int unsigned tracker;
    int unsigned word;
    int unsigned bits[$];
    if (rim_tb_lbuf_inject::pending.size() != 0 || capture != null) begin
      return;
    end
    foreach (env.home.tags[k]) begin
      t = env.home.tags[k];
      if (two_bit_candidate(t)) begin
        candidates.push_back(t.piece);
      end
    end
    if (candidates.size() == 0) begin
      return;
    end
    p = candidates[env.rng.below(candidates.size())];
    tracker = p.tag % NumTrackers;
    word = env.rng.below(WordsPerLine);
    if (flipped_word.exists(tracker * WordsPerLine + word)) begin
      return;
    end
    flipped_word[tracker*WordsPerLine+word] = 1'b1;
    bits.push_back(env.rng.below(32));
    bits.push_back(32 + env.rng.below(32));
    f = new();
    f.piece = p;
    f.word = word;
    f.flip = rim_tb_lbuf_inject::flip_bits(tracker, word, bits);
    if (p.kind == KIND_WRITE_PARTIAL) begin
      count_flip2_fill++;
    end
    if (p.kind == KIND_WRITE_PARTIAL && p.losses != 0) begin
      count_flip2_refill++;
    end

    // Lose the word unless the fill replaces every byte of it
    if (p.mask[8*word+:8] != '0) begin
      env.refm.ecc_word_lost(p, word);
    end else begin
      count_flip2_unwritten++;
    end
    flips.push_back(f);
    capture = f;
    causes[ERR_ECC_UNCORRECTED] = 1'b1;
    flips2_since_reset++;
    count_flip2++;
  endfunction

  // Put back the stored bits of every flipped write that has left the bridge
  function void restore_flips();
    if (capture != null && rim_tb_lbuf_inject::pending.size() == 0) begin
      capture.row = rim_tb_lbuf_inject::last_row;
      capture.captured = 1'b1;
      capture = null;
    end
    for (int k = flips.size() - 1; k >= 0; k--) begin
      if (!flips[k].captured) begin
        continue;
      end
      if (flips[k].piece.data_seen && !flips[k].consumed) begin
        flips[k].consumed = 1'b1;
        consumed_since_reset++;
      end
      // Wait for the piece to end on the mesh, not for its failure
      // A piece of a burst answered with SLVERR is marked failed, but it may
      // be committed and still write its row back with the poisoned word.
      if (flips[k].piece.data_seen || flips[k].piece.done) begin
        rim_tb_lbuf_inject::restore(flips[k].flip, flips[k].word, flips[k].row);
        flips.delete(k);
      end
    end
  endfunction

  // A parity error or a bad CompDBIDResp drains and resets the link
  function void inject_link_errors();
    rim_tb_hline candidates[$];
    if (parity_at != 0 && !parity_armed && generated >= parity_at) begin
      parity_armed = 1'b1;
      cfg.parity_error_flit = env.link.flits_to_bridge + 1 + env.rng.below(20);
      causes[ERR_LINK_PARITY] = 1'b1;
      rim_tb_log::info("stress: arming a parity error");
    end
    if (dbid_at != 0 && !dbid_armed && generated >= dbid_at) begin
      foreach (env.home.lines[a]) begin
        rim_tb_hline ln;
        ln = env.home.lines[a];
        if (ln.bridge_owned && env.home.tags.exists(
                ln.owner_tag
            ) && !env.home.tags[ln.owner_tag].wbf_seen) begin
          candidates.push_back(ln);
        end
      end
      if (candidates.size() != 0) begin
        candidates[env.rng.below(candidates.size())].dbid_errors = 1;
        dbid_armed = 1'b1;
        causes[ERR_LINK_PROTOCOL] = 1'b1;
        rim_tb_log::info("stress: arming an NDERR on a CompDBIDResp");
      end
    end
  endfunction

  // Every transaction may fail until the link is back and the fences are clear
  // The drain fails a write that has not committed when it begins, and fences
  // its stream (Errors, Link drain and reset). Neither the commit nor the
  // start of the drain is seen at the ports, so either answer is accepted for
  // what is outstanding or queued, and for what the fences that the drain
  // may have set decide after the link is up. A transaction that a fence
  // already decided keeps its prediction.
  function void enter_link_error(string why);
    rim_tb_axi_txn found[$];
    link_error = 1'b1;
    link_went_down = 1'b0;
    link_resets_seen = env.home.link_resets;
    clear_all_op = null;
    cfg.allow_failures = 1'b1;

    // A dropped flit can also leave a wait to time out, or break the second
    // half of a Small-build DAT message, which is a protocol violation
    causes[ERR_LINK_PARITY] = 1'b1;
    causes[ERR_LINK_PROTOCOL] = 1'b1;
    causes[ERR_LOST_LINE] = 1'b1;
    causes[ERR_WB_TIMEOUT] = 1'b1;
    causes[ERR_WRITE_TIMEOUT] = 1'b1;
    causes[ERR_READ_TIMEOUT] = 1'b1;
    causes[ERR_LATE_RESPONSE] = 1'b1;
    all_txns(found);
    foreach (found[k]) begin
      let_fail(found[k]);
    end
    for (int unsigned s = 0; s < cfg.stream_count; s++) begin
      blocked[s] = 1'b1;
      fence_clears.delete(s);
    end
    count_link_errors++;
    env.home.drain_starting();
    rim_tb_log::info($sformatf("stress: %s, waiting for the link reset", why));
  endfunction

  // Clear every fence once the link is up again and the traffic has drained
  function void leave_link_error();
    if (env.home.link_resets != link_resets_seen) begin
      link_resets_seen = env.home.link_resets;
      link_went_down   = 1'b1;
    end
    if (!link_went_down || !env.link_up() || !env.axi.idle()) begin
      return;
    end
    if (clear_all_op == null) begin
      env.refm.clear_fences();
      void'(env.apb.write(RegFenceClearLow, '1, "clear of every low fence"));
      clear_all_op   = env.apb.write(RegFenceClearHigh, '1, "clear of every high fence");
      clear_all_done = 0;
      return;
    end
    if (clear_all_op.done && clear_all_done == 0) begin
      clear_all_done = env.now;
    end
    if (clear_all_done == 0 || env.now < clear_all_done + 2) begin
      return;
    end
    link_error = 1'b0;
    cfg.allow_failures = 1'b0;
    new_region();
    for (int unsigned s = 0; s < cfg.stream_count; s++) begin
      blocked[s] = 1'b0;
    end
    rim_tb_log::info("stress: link back up and every fence cleared, traffic resumes");
  endfunction

  // Move to lines that no abandoned transaction touched
  function void new_region();
    env.axi.region++;
    recent_writes.delete();
    slow_lines.delete();
  endfunction

  // Forget the test's own state at a hardware reset
  virtual function void during_reset();
    if (started && !reprogram) begin
      reprogram = 1'b1;
      link_error = 1'b0;
      cfg.allow_failures = 1'b0;
      blocked.delete();
      fence_clears.delete();
      // Drop a late grant set up before the reset, or it times out the next refused request
      if (retry_pending || retry_watch || retry_window_end != 0) begin
        env.home.ports[retry_watch_home].force_retries = 0;
        env.home.ports[retry_watch_home].grant_delay_override = 0;
        env.home.ports[retry_watch_home].no_random_retries = 1'b0;
      end
      retry_pending = 1'b0;
      retry_watch = 1'b0;
      retry_window_end = 0;
      if (starve_channel >= 0) begin
        env.link.credit_hold[starve_channel] = 1'b0;
        starve_channel = -1;
      end
      causes = '0;
      flips1_since_reset = 0;
      flips2_since_reset = 0;
      consumed_since_reset = 0;
      final_drain = 1'b0;
      link_resets_seen = env.home.link_resets;
    end
  endfunction

  function void report_progress();
    if (env.now < last_report + ReportInterval) begin
      return;
    end
    last_report = env.now;
    rim_tb_log::info($sformatf(
                     {
                       "stress: %0d of %0d generated, %0d B and %0d R answered (%0d SLVERR), ",
                       "%0d streams held, %0d flips, %0d NDERR, %0d timeouts, %0d link errors"
                     },
                     generated,
                     txn_count,
                     env.axi.writes_answered,
                     env.axi.reads_answered,
                     env.axi.errors_answered,
                     held_streams(),
                     count_flip1 + count_flip2,
                     count_nderr,
                     count_read_timeout + count_write_timeout + count_retry_timeout,
                     count_link_errors
                     ));
  endfunction

  function int unsigned held_streams();
    int unsigned n;
    n = 0;
    foreach (blocked[s]) begin
      n += blocked[s];
    end
    return n;
  endfunction

  // Stop a run whose AXI answers stall, which CPU traffic hides from the stall watchdog
  function void watch_answers();
    int unsigned answers;
    answers = env.axi.writes_answered + env.axi.reads_answered;
    if (answers != last_answers || env.axi.idle()) begin
      last_answers = answers;
      last_answer_cycle = env.now;
    end else if (env.now > last_answer_cycle + FinishLimit) begin
      env.stop($sformatf(
               "no AXI answer for %0d cycles with %0d transactions outstanding",
               FinishLimit,
               env.axi.outstanding()
               ));
    end
  endfunction

  // Stop a run whose link stays down, which the answer watch misses once AXI is idle
  function void watch_link();
    if (env.in_reset || env.link_up()) begin
      link_up_cycle = env.now;
    end else if (env.now > link_up_cycle + FinishLimit) begin
      env.stop($sformatf("the link stayed down for %0d cycles", FinishLimit));
    end
  endfunction

  virtual function void advance();
    bit traffic;
    report_progress();
    watch_answers();
    watch_link();
    restore_flips();
    if (env.in_reset) begin
      return;
    end

    // Set the registers again after a hardware reset
    if (reprogram) begin
      if (!env.link_up()) begin
        return;
      end
      reprogram = 1'b0;
      program_registers();
      new_region();
      rim_tb_log::info("stress: link up after the reset, registers set again");
    end

    // Fold a link error that comes during a drain into that drain
    // A drain in progress is not restarted (Errors, Link drain and reset), so
    // a parity error or a bad CompDBIDResp before its link reset brings no
    // link reset of its own.
    if (link_error && env.home.link_resets == link_resets_seen) begin
      env.link.parity_injected = 1'b0;
      bad_dbids_seen = env.home.bad_dbids;
    end

    // Link errors, seen by their effects
    if (!link_error && ((parity_armed && env.link.parity_injected) ||
                        env.home.bad_dbids != bad_dbids_seen)) begin
      bad_dbids_seen = env.home.bad_dbids;
      enter_link_error(
          env.link.parity_injected ? "a parity error was injected" :
                           "a CompDBIDResp carried NDERR");
      env.link.parity_injected = 1'b0;
    end
    // End a credit starvation on time while the link recovers, or no grant can be answered
    end_starvation();
    if (link_error) begin
      leave_link_error();
      return;
    end

    // Hardware reset in mid-traffic
    if (reset_at != 0 && !reset_done && generated >= reset_at) begin
      reset_done = 1'b1;
      rim_tb_log::info(
          $sformatf(
          "stress: hardware reset with %0d transactions outstanding", env.axi.outstanding()));
      env.hardware_reset(5 + env.rng.below(10));
      return;
    end

    traffic = generated < txn_count;
    release_streams();
    watch_retry();
    starve_credits();
    if (traffic) begin
      generate_traffic();
      inject_link_errors();
      if (env.rng.below(10000) < flip1_rate) flip_one_bit();
      if (env.rng.below(10000) < flip2_rate) flip_two_bits();
      if (env.rng.below(10000) < nderr_rate) inject_nderr();
      if (env.rng.below(10000) < read_timeout_rate) inject_read_timeout();
      if (env.rng.below(10000) < write_timeout_rate) inject_write_timeout();
      if (env.rng.below(10000) < retry_timeout_rate) inject_retry_timeout();
      if (env.rng.below(10000) < wb_timeout_rate) inject_wb_timeout();
      return;
    end
    finish_run();
  endfunction

  // Drain the link if a grant never came, then read the error registers
  function void finish_run();
    if (finish_started == 0) begin
      finish_started = env.now;
      next_phase("every transaction generated, waiting for the traffic to end");

      // Start no new CPU accesses, since at high CPU rates the agents are
      // never all idle in one cycle and the run could not end
      cfg.cpu_load_pct = 0;
      cfg.cpu_store_pct = 0;
    end

    // Stop a run that does not settle, since CPU traffic hides it from the stall watchdog
    if (env.now > finish_started + FinishLimit) begin
      env.stop($sformatf(
               {
                 "no end %0d cycles after the last transaction was generated: %0d flips to ",
                 "restore, AXI idle %0b, homes idle %0b, CPUs idle %0b, APB idle %0b, link up %0b"
               },
               FinishLimit,
               flips.size(),
               env.axi.idle(),
               env.home.idle(),
               env.cpu.idle(),
               env.apb.idle(),
               env.link_up()
               ));
      return;
    end
    if (starve_channel >= 0 || flips.size() != 0) begin
      return;
    end
    if (final_drain) begin
      if (!env.axi.idle() || !env.apb.idle()) begin
        return;
      end
      final_drain = 1'b0;
      void'(env.apb.write(RegControl, 32'h2, "RegControl drain_request"));
      enter_link_error("draining the link to end the grants that never come");
      return;
    end
    if (!final_checks) begin
      if (!env.quiet()) begin
        return;
      end
      final_checks = 1'b1;
      status_op = env.apb.read(RegIrqStatus, "RegIrqStatus");
      corrected_op = env.apb.read(RegEccCorrected, "RegEccCorrected");
      uncorrected_op = env.apb.read(RegEccUncorrected, "RegEccUncorrected");
      next_phase("traffic done, reading the error registers");
      return;
    end
    super.advance();
  endfunction

  virtual function void check_end();
    logic [31:0] allowed;

    // Every interrupt status bit needs a cause that this seed injected
    allowed = 32'(causes);
    allowed[ERR_AXI_PROTOCOL] = 1'b1;
    expect_true(status_op != null && status_op.done, "RegIrqStatus was not read");
    if (status_op != null && status_op.done) begin
      expect_true((status_op.rdata & ~allowed) == '0, $sformatf(
                  "RegIrqStatus 0x%08h shows an event that nothing caused (allowed 0x%08h)",
                  status_op.rdata,
                  allowed
                  ));
    end

    // ECC counters against the flips since the last reset
    if (uncorrected_op != null && uncorrected_op.done) begin
      if (flips2_since_reset == 0) begin
        expect_true(uncorrected_op.rdata == 0, $sformatf(
                    "RegEccUncorrected %0d without a two-bit flip", uncorrected_op.rdata));
      end
      if (consumed_since_reset != 0) begin
        expect_true(
            uncorrected_op.rdata != 0, $sformatf(
            "RegEccUncorrected is 0 after %0d flipped words left the bridge", consumed_since_reset
            ));
      end
    end
    if (corrected_op != null && corrected_op.done && flips1_since_reset == 0) begin
      expect_true(corrected_op.rdata == 0, $sformatf(
                  "RegEccCorrected %0d without a one-bit flip", corrected_op.rdata));
    end
    rim_tb_log::info($sformatf(
                     {
                       "stress summary: %0d generated, %0d atomics (%0d raced), %0d one-bit and ",
                       "%0d two-bit flips (%0d found by a read that left the bridge, %0d in ",
                       "partial writes, %0d of them in words the fill replaces and %0d before ",
                       "a fill after a loss), %0d NDERR, ",
                       "%0d read, %0d write, ",
                       "%0d retry and %0d write-back timeouts, %0d starvations, %0d link errors, ",
                       "%0d fence clears, reset %0b"
                     },
                     generated,
                     count_atomic,
                     count_race,
                     count_flip1,
                     count_flip2,
                     consumed_since_reset,
                     count_flip2_fill,
                     count_flip2_unwritten,
                     count_flip2_refill,
                     count_nderr,
                     count_read_timeout,
                     count_write_timeout,
                     count_retry_timeout,
                     count_wb_timeout,
                     count_starve,
                     count_link_errors,
                     count_fence_clears,
                     reset_done
                     ));
    rim_tb_log::info($sformatf(
                     "stress: %0d answers predicted SLVERR, %0d left free (%0d of them SLVERR)",
                     env.axi.predicted_failures,
                     env.axi.free_answers,
                     env.axi.free_errors
                     ));
    if (corrected_op != null && uncorrected_op != null) begin
      rim_tb_log::info($sformatf(
                       "stress: RegIrqStatus 0x%08h, RegEccCorrected %0d, RegEccUncorrected %0d",
                       status_op.rdata,
                       corrected_op.rdata,
                       uncorrected_op.rdata
                       ));
    end
  endfunction
endclass

// The same mix in 60 bursts, for seeds that make regress found at that size
class test_random_stress_short extends test_random_stress;
  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    txn_count = knob("STRESS_TXNS", 60);
  endfunction
endclass

class rim_tb_stress_factory;
  static function rim_tb_test create(rim_tb_env env);
    case (env.cfg.test_name)
      "test_random_stress": begin
        test_random_stress t = new(env);
        return t;
      end
      "test_random_stress_short": begin
        test_random_stress_short t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
