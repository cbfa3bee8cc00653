// Design-gap top-level tests

// Common flow of the gap tests
// Each test keeps a log of the coherent port next to the register reference
// of the error tests, so that it can tell when a message crossed a link reset.
class rim_tb_gap_test extends rim_tb_error_test;
  rim_tb_wire_watch watch;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void built();
    watch = new(env.mesh_vif);
  endfunction

  // Line address of a line of a stream's page
  function line_addr_t page_line(int unsigned stream, int unsigned page, int unsigned index);
    addr_t base;
    base = env.axi.page_addr(stream, page);
    return base[AddrWidth-1:LineOffsetWidth] + line_addr_t'(index);
  endfunction

  // Requests for any line of a burst seen at or after a cycle
  function int unsigned requests_since(rim_tb_axi_txn t, cycle_t since);
    int unsigned n;
    n = 0;
    foreach (watch.events[i]) begin
      if (watch.events[i].cycle < since || watch.events[i].kind != WIRE_REQ) begin
        continue;
      end
      foreach (t.pieces[k]) begin
        if (t.pieces[k].line_addr == watch.events[i].line_addr) begin
          n++;
          break;
        end
      end
    end
    return n;
  endfunction

  // The first fill of a piece and the CompAck that follows it
  function bit fill_to_ack(rim_tb_piece p, output int unsigned cycles);
    rim_tb_wire_event data;
    rim_tb_wire_event ack;
    data   = null;
    cycles = 0;
    if (!p.bound) begin
      return 1'b0;
    end
    foreach (watch.events[i]) begin
      if (watch.events[i].cycle >= p.request_cycle && watch.events[i].kind == WIRE_DAT_IN &&
          watch.events[i].opcode == DAT_COMP_DATA && watch.events[i].txn_id == p.tag &&
          watch.events[i].beat == BeatsPerLine - 1) begin
        data = watch.events[i];
        break;
      end
    end
    if (data == null) begin
      return 1'b0;
    end
    ack = watch.find_tag(WIRE_RSP_OUT, RSP_COMP_ACK, p.tag, data.cycle);
    if (ack == null) begin
      return 1'b0;
    end
    cycles = ack.cycle - data.cycle;
    return 1'b1;
  endfunction
endclass

// Snoops and write-backs around partial-write fills under line buffer bank conflicts
// Full-line page writes, page reads and CPU snoops keep the banks busy with W
// pieces, fabric data, write-back, snoop and R reads while partial writes
// get their CompData. The page writes first pile up behind a slow head, so
// that they commit at the catch-up rate and their write-back reads crowd the
// banks just when the first partial writes are filled. Relaxed partial writes commit at their fill and are
// snooped 0 to 2 cycles after their CompAck, and a home answers every
// WriteBackFull after 4 cycles, so that both row reads come soon after the
// fill. Ordered partial writes get
// their grant from 4 cycles before to 3 cycles after the head of their
// stream, so that their commit falls around their fill. The homes check
// every line that leaves the bridge against the granted line merged with
// the piece.
class test_fill_snoop_bank_conflict extends rim_tb_gap_test;
  localparam int unsigned Rounds = 8;
  localparam int unsigned PartialsPerRound = 4;
  localparam int unsigned PairLatency = 200;
  localparam int unsigned SnoopDelays = 3;
  localparam int unsigned StallLatency = 500;
  localparam int unsigned RoundGap = 12;

  rim_tb_axi_txn relaxed[$];
  rim_tb_axi_txn pair_heads[$];
  rim_tb_axi_txn pair_partials[$];
  rim_tb_axi_txn reads[$];
  int unsigned round;
  cycle_t next_round_at;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 8;
    cfg.pct_bready = 100;
    cfg.pct_rready = 100;
    cfg.aw_gap_max = 0;
    cfg.ar_gap_max = 0;
    cfg.w_lag_max = 0;
    cfg.pct_w_bubble = 0;
    cfg.wb_latency = 4;
    cfg.cpu_snoop_pct = 25;
    cfg.cpu_snoop_delay_max = 4;
    cfg.max_outstanding_writes = 64;
    cfg.max_outstanding_reads = 32;
    cfg.max_cycles = 40000;
    cfg.answer_stall_cycles = 10000;
  endfunction

  // A partial mask that cuts through most words
  function line_mask_t partial_mask(int unsigned index);
    line_mask_t mask;
    for (int b = 0; b < LineBytes; b++) begin
      mask[b] = ((b + 5 * index) % 11) < 6;
    end
    return mask;
  endfunction

  virtual function void start();
    for (int unsigned s = 1; s <= 3; s++) begin
      for (int unsigned p = 0; p < 3; p++) begin
        reads.push_back(env.axi.make_read(
                        s,
                        20 + s,
                        env.axi.page_addr(
                            s, p
                        ),
                        PagePieces * BeatsPerLine - 1,
                        $clog2(
                            DataWidth / 8
                        ),
                        AXI_BURST_INCR
                        ));
        env.axi.push_read(reads[$]);
      end
    end

    // Hold the first pages behind a slow head, and time the rounds to its grant
    set_latency(page_line(0, 15, 0), StallLatency);
    push(line_write(0, 1, page_line(0, 15, 0), 0, '1));
    for (int unsigned p = 0; p < (IsLarge ? 2 : 1); p++) begin
      push(page_write(0, 1, 8 + p, 0));
    end
    next_round_at = env.now + StallLatency - cfg.own_latency - 20;
    next_phase("page reads and a stalled stream issued, write rounds follow");
  endfunction

  // One page write, relaxed partial writes snooped after their CompAck, one ordered pair
  virtual function void push_round(int unsigned r);
    rim_tb_hline ln;
    line_addr_t  line_addr;
    int unsigned index;
    int unsigned stream;
    push(page_write(0, 1, r, 0));

    for (int unsigned k = 0; k < PartialsPerRound; k++) begin
      index = r * PartialsPerRound + k;
      line_addr = page_line(4 + k, 0, 2 * r);
      ln = env.home.get_line(line_addr);

      // Leave every fourth one unsnooped, so that its write-back reads the fresh fill
      if (index % 4 != 3) begin
        ln.snoop_on_ack = 1;
        ln.snoop_on_ack_delay = index % SnoopDelays;
      end
      relaxed.push_back(line_write(4 + k, 2, line_addr, 1, partial_mask(index)));
      push(relaxed[$]);
    end

    // The partial write's grant comes from 4 cycles before to 3 after its head's
    stream = 8 + r;
    set_latency(page_line(stream, 0, 0), PairLatency);
    set_latency(page_line(stream, 0, 1), PairLatency + r - 4);
    pair_heads.push_back(line_write(stream, 3, page_line(stream, 0, 0), 0, '1));
    pair_partials.push_back(line_write(stream, 3, page_line(stream, 0, 1), 0, partial_mask(100 + r)
                            ));
    push(pair_heads[$]);
    push(pair_partials[$]);
  endfunction

  virtual function void advance();
    watch.sample();
    case (phase)
      1:
      if (env.now >= next_round_at) begin
        push_round(round);
        round++;
        next_round_at = env.now + RoundGap;
        if (round == Rounds) begin
          next_phase($sformatf("%0d rounds of writes queued", Rounds));
        end
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    int unsigned cycles;
    int unsigned measured;
    int unsigned low;
    int unsigned high;
    int unsigned sum;
    int unsigned supplied;
    int unsigned released;
    int unsigned snooped;
    rim_tb_hline ln;
    rim_tb_axi_txn all[$];

    // Fill to CompAck of every partial write, as a sign of bank congestion
    all = {relaxed, pair_partials};
    low = ~0;
    high = 0;
    sum = 0;
    measured = 0;
    foreach (all[k]) begin
      if (fill_to_ack(all[k].pieces[0], cycles)) begin
        measured++;
        sum += cycles;
        low  = (cycles < low) ? cycles : low;
        high = (cycles > high) ? cycles : high;
      end
    end
    expect_true(
        measured == all.size(), $sformatf(
        "the fill and CompAck of only %0d of %0d partial writes were seen", measured, all.size()));
    if (measured != 0) begin
      rim_tb_log::info($sformatf(
                       "fill to CompAck: %0d to %0d cycles, %0d on average, over %0d partial writes",
                       low,
                       high,
                       sum / measured,
                       measured
                       ));
    end

    // Snoops of the relaxed partial writes
    supplied = 0;
    released = 0;
    snooped  = 0;
    foreach (relaxed[k]) begin
      ln = env.home.lines[relaxed[k].pieces[0].line_addr];
      snooped += ln.snoops;
      supplied += ln.supplies;
      released += ln.releases;
    end
    rim_tb_log::info($sformatf(
                     "relaxed partial writes: %0d snoops, %0d answered with data, %0d releases",
                     snooped,
                     supplied,
                     released
                     ));
    expect_true(supplied >= relaxed.size() / 4, $sformatf(
                "set-up: only %0d of %0d relaxed partial writes were snooped after their commit",
                supplied,
                relaxed.size()
                ));
    foreach (relaxed[k]) begin
      expect_resp(relaxed[k], AXI_RESP_OKAY, "fill snoop");
    end
    foreach (pair_partials[k]) begin
      expect_resp(pair_heads[k], AXI_RESP_OKAY, "fill snoop");
      expect_resp(pair_partials[k], AXI_RESP_OKAY, "fill snoop");
      expect_true(pair_partials[k].pieces[0].data_seen, $sformatf(
                  "the ordered partial write of pair %0d never reached its home", k));
    end
    foreach (reads[k]) begin
      expect_resp(reads[k], AXI_RESP_OKAY, "fill snoop");
    end
  endfunction
endclass

// Snoops that meet a partial write's fill still queued in the line buffer
// The traffic of test_fill_snoop_bank_conflict keeps the banks busy, and the
// home breaks the protocol by snooping three of every four relaxed partial
// writes before their CompAck. The home sends the snoop in the cycle after
// the last CompData beat reaches the bridge for two of every three such
// writes, and one cycle later for the third, so the snoop arrives one or
// two cycles after that beat. Which writes get the later snoop moves with
// the seed. A snoop decided while the fill is still queued must be answered
// with SnpResp, the line is requested again and the write is performed on
// the new fill. A snoop decided after the commit gets SnpRespData with the
// merged line. The fourth relaxed write is not snooped early, so that its
// write-back reads the row as soon after its fill as the bridge allows. The
// test counts the snoops that arrived after the CompData and before the
// CompAck of the same grant, and among them the ones answered with SnpResp
// and followed by a new ReadUnique, which met a queued fill. It fails if
// fewer than MinQueuedFills met one.
class test_fill_race_snoop extends test_fill_snoop_bank_conflict;
  localparam int unsigned LateEvery = 3;
  localparam int unsigned MinRaces = 2;
  localparam int unsigned MinQueuedFills = 8;

  int unsigned offset_base;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  // Draw the writes that get the later snoop from the test's seed
  virtual function void built();
    super.built();
    offset_base = env.rng.below(LateEvery);
  endfunction

  // Move the base round's snoops to the fill window
  virtual function void push_round(int unsigned r);
    rim_tb_hline ln;
    int unsigned index;
    super.push_round(r);
    for (int unsigned k = 0; k < PartialsPerRound; k++) begin
      index = r * PartialsPerRound + k;
      if (index % 4 == 3) begin
        continue;
      end
      ln = env.home.get_line(relaxed[relaxed.size()-PartialsPerRound+k].pieces[0].line_addr);
      ln.snoop_on_grant = 1;
      ln.snoop_on_grant_delay = ((offset_base + index) % LateEvery == 0) ? 1 : 0;
    end
  endfunction

  // Latest message of a kind for a line or tag before a cycle
  function rim_tb_wire_event latest_before(rim_tb_wire_e kind, int unsigned opcode, bit by_line,
                                           line_addr_t line_addr, int unsigned txn_id,
                                           cycle_t last_cycle);
    rim_tb_wire_event found;
    found = null;
    foreach (watch.events[i]) begin
      if (watch.events[i].cycle >= last_cycle) begin
        break;
      end
      if (watch.events[i].kind == kind && watch.events[i].opcode == opcode &&
          (by_line ? watch.events[i].line_addr == line_addr : watch.events[i].txn_id == txn_id)) begin
        found = watch.events[i];
      end
    end
    return found;
  endfunction

  // Answer to a snoop, SnpResp on RSP or SnpRespData on DAT
  function rim_tb_wire_event snoop_answer(rim_tb_wire_event snoop);
    foreach (watch.events[i]) begin
      if (watch.events[i].cycle < snoop.cycle || watch.events[i].home != snoop.home ||
          watch.events[i].txn_id != snoop.txn_id) begin
        continue;
      end
      if ((watch.events[i].kind == WIRE_RSP_OUT && watch.events[i].opcode == RSP_SNP_RESP) ||
          (watch.events[i].kind == WIRE_DAT_OUT && watch.events[i].opcode == DAT_SNP_RESP_DATA)) begin
        return watch.events[i];
      end
    end
    return null;
  endfunction

  virtual function void check_end();
    rim_tb_wire_event snoops[$];
    rim_tb_wire_event more[$];
    rim_tb_wire_event request;
    rim_tb_wire_event data;
    rim_tb_wire_event ack;
    rim_tb_wire_event answer;
    rim_tb_wire_event write_back;
    rim_tb_wire_event wb_data;
    line_addr_t line_addr;
    rim_tb_wire_event again;
    int unsigned races;
    int unsigned released;
    int unsigned queued_fills;
    int unsigned supplied;
    int unsigned after_ack;
    int unsigned offsets[int unsigned];
    int unsigned requests;
    int unsigned wb_count;
    int unsigned wb_before_ack;
    int unsigned ack_to_wbf_min;
    int unsigned data_to_wb_min;
    string offset_list;
    super.check_end();

    // Snoops of the early-snooped lines against the grant they followed
    races = 0;
    released = 0;
    queued_fills = 0;
    supplied = 0;
    after_ack = 0;
    foreach (relaxed[k]) begin
      if (k % 4 == 3) begin
        continue;
      end
      line_addr = relaxed[k].pieces[0].line_addr;
      snoops.delete();
      for (int unsigned op = 0; op < 4; op++) begin
        watch.all_line(WIRE_SNP_IN, op, line_addr, 0, more);
        snoops = {snoops, more};
      end
      foreach (snoops[i]) begin
        request = latest_before(WIRE_REQ, REQ_READ_UNIQUE, 1'b1, line_addr, 0, snoops[i].cycle);
        if (request == null) begin
          continue;
        end
        data = latest_before(WIRE_DAT_IN, DAT_COMP_DATA, 1'b0, '0, request.txn_id, snoops[i].cycle);
        if (data == null || data.cycle < request.cycle || data.beat != BeatsPerLine - 1) begin
          continue;
        end
        ack = watch.find_tag(WIRE_RSP_OUT, RSP_COMP_ACK, request.txn_id, data.cycle);
        answer = snoop_answer(snoops[i]);
        expect_true(answer != null, $sformatf(
                    "the snoop of line 0x%0h at cycle %0d got no answer", line_addr, snoops[i].cycle
                    ));
        if (ack == null || answer == null) begin
          continue;
        end
        if (ack.cycle <= snoops[i].cycle) begin
          after_ack++;
          continue;
        end

        // Count a snoop inside the fill window, and how it was answered
        races++;
        if (offsets.exists(snoops[i].cycle - data.cycle)) begin
          offsets[snoops[i].cycle-data.cycle]++;
        end else begin
          offsets[snoops[i].cycle-data.cycle] = 1;
        end
        if (answer.kind == WIRE_RSP_OUT) begin
          released++;

          // Expect the line requested again after the release
          again = watch.find_line(WIRE_REQ, REQ_READ_UNIQUE, line_addr, answer.cycle);
          expect_true(again != null, $sformatf(
                      "line 0x%0h was released at cycle %0d inside its fill window and never requested again",
                      line_addr,
                      answer.cycle
                      ));
          if (again != null) begin
            queued_fills++;
          end
        end else begin
          supplied++;
        end
        rim_tb_log::info($sformatf(
                         "fill race: line 0x%0h tag 0x%0h CompData at %0d, snoop at %0d (+%0d), CompAck at %0d, %s at %0d",
                         line_addr,
                         request.txn_id,
                         data.cycle,
                         snoops[i].cycle,
                         snoops[i].cycle - data.cycle,
                         ack.cycle,
                         answer.kind == WIRE_RSP_OUT ? "SnpResp" : "SnpRespData",
                         answer.cycle
                         ));
      end
    end
    offset_list = "";
    foreach (offsets[o]) begin
      offset_list = {offset_list, $sformatf(" +%0d:%0d", o, offsets[o])};
    end
    rim_tb_log::info($sformatf(
                     "fill race: %0d of %0d early snoops arrived between CompData and CompAck (%0d released, %0d supplied), %0d after the CompAck, offsets%s",
                     races,
                     env.home.early_snoops,
                     released,
                     supplied,
                     after_ack,
                     offset_list
                     ));
    expect_true(env.home.early_snoops == relaxed.size() - relaxed.size() / 4, $sformatf(
                "set-up: %0d early snoops sent for %0d early-snooped writes",
                env.home.early_snoops,
                relaxed.size() - relaxed.size() / 4
                ));
    expect_true(races >= MinRaces, $sformatf(
                "only %0d snoops arrived between a CompData and its CompAck, at least %0d needed",
                races,
                MinRaces
                ));

    // Count the snoops that met a queued fill
    rim_tb_log::info($sformatf(
                     "fill race: %0d snoops met a queued fill, released the line and saw it requested again",
                     queued_fills
                     ));
    expect_true(
        queued_fills >= MinQueuedFills, $sformatf(
        "only %0d snoops met a queued fill, at least %0d needed", queued_fills, MinQueuedFills));

    // Write-back reads of the writes that were not snooped early
    wb_count = 0;
    wb_before_ack = 0;
    ack_to_wbf_min = ~0;
    data_to_wb_min = ~0;
    foreach (relaxed[k]) begin
      if (k % 4 != 3) begin
        continue;
      end
      line_addr = relaxed[k].pieces[0].line_addr;
      request   = watch.find_line(WIRE_REQ, REQ_READ_UNIQUE, line_addr, 0);
      if (request == null) begin
        continue;
      end
      data = watch.find_tag(WIRE_DAT_IN, DAT_COMP_DATA, request.txn_id, request.cycle);
      if (data == null) begin
        continue;
      end
      ack = watch.find_tag(WIRE_RSP_OUT, RSP_COMP_ACK, request.txn_id, data.cycle);
      write_back = watch.find_line(WIRE_REQ, REQ_WRITE_BACK_FULL, line_addr, data.cycle);
      if (ack == null || write_back == null) begin
        continue;
      end
      wb_data = watch.find_tag(WIRE_DAT_OUT, DAT_WRITE_BACK, write_back.txn_id, write_back.cycle);
      if (wb_data == null) begin
        continue;
      end
      wb_count++;
      if (write_back.cycle < ack.cycle) begin
        wb_before_ack++;
      end else if (write_back.cycle - ack.cycle < ack_to_wbf_min) begin
        ack_to_wbf_min = write_back.cycle - ack.cycle;
      end
      if (wb_data.cycle - data.cycle < data_to_wb_min) begin
        data_to_wb_min = wb_data.cycle - data.cycle;
      end
    end
    rim_tb_log::info($sformatf(
                     "fill race: %0d write-backs after a fill, %0d with WriteBackFull before the CompAck, CompAck to WriteBackFull at least %0d cycles, CompData to WriteBack data at least %0d cycles",
                     wb_count,
                     wb_before_ack,
                     ack_to_wbf_min,
                     data_to_wb_min
                     ));
    expect_true(wb_count != 0,
                "set-up: no write-back of a relaxed partial write followed its fill");
  endfunction
endclass

// Snoops that arrive in the last cycles of a link drain
// Each trial fails one write by a software drain, and the drain ends after the
// Comp of the write's Evict. Even trials send no snoop and measure the cycles
// from the Evict to the fall of the link request. Odd trials send a snoop of
// an unrelated line 1 to 8 cycles before that measured end, one cycle earlier
// in each trial. The end of the drain must wait for the snoop's answer, so
// every snoop that reaches the bridge while its link request is high is
// answered before the request falls.
class test_drain_snoop_at_end extends rim_tb_gap_test;
  localparam int unsigned Trials = 16;
  localparam int unsigned Home = 3;
  localparam int unsigned GrantLatency = 150;
  localparam int unsigned NearEnd = 3;

  rim_tb_axi_txn writes[$];
  rim_tb_snp_out probes[$];
  int unsigned trial;
  int unsigned state;
  cycle_t trial_start;
  cycle_t evict_cycle;
  cycle_t probe_due;
  cycle_t drain_length;
  bit drain_measured;
  int unsigned near_end;
  int unsigned probes_delivered;
  int unsigned probes_before_answered;
  int unsigned delayed_ends;
  line_addr_t probe_line;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.max_cycles = 40000;
  endfunction

  virtual function void start();
    probe_line = page_line(0, 1, 5);
    next_phase($sformatf("%0d drains, every second one with a snoop near its end", Trials));
  endfunction

  function bit snoop_trial();
    return trial % 2 == 1;
  endfunction

  virtual function void advance();
    rim_tb_wire_event evict;
    rim_tb_snp_out skipped;
    int unsigned stream;
    watch.sample();
    if (phase == 2 && settled()) begin
      ras.check(env.apb, "after the drains");
      next_phase("registers read");
      return;
    end
    if (phase != 1) begin
      super.advance();
      return;
    end
    stream = trial % NumStreams;
    case (state)
      // A write whose grant comes during the drain
      0:
      if (env.link_up() && env.apb.idle() && env.home.idle() && env.axi.idle()) begin
        set_latency(line_on_home(stream, 0, Home, trial / NumStreams), GrantLatency);
        writes.push_back(
            failing(line_write(stream, 1, line_on_home(stream, 0, Home, trial / NumStreams), 0, '1)
            ));
        push(writes[$]);
        ras.fence(stream);
        trial_start = env.now;
        state = 1;
      end
      1:
      if (writes[$].pieces[0].bound) begin
        void'(env.apb.write(RegControl, 32'h2, "RegControl drain request"));
        state = 2;
      end
      2: begin
        evict = watch.find_tag(WIRE_REQ, REQ_EVICT, writes[$].pieces[0].tag, trial_start);
        if (evict != null) begin
          evict_cycle = evict.cycle;

          // Send one cycle ahead, because the snoop flit arrives in the next cycle
          probe_due = evict_cycle + drain_length - (trial / 2 + 2);
          state = snoop_trial() && drain_measured ? 3 : 4;
        end
      end
      3:
      if (env.now >= probe_due) begin
        probes_before_answered = env.home.probes_answered;

        // Send nothing once the link request has fallen, or it would reach the next session
        if (env.link.req_seen) begin
          env.home.send_probe_snoop(probe_line);
          probes.push_back(env.link.snp_q[$]);
        end else begin
          skipped = new();
          probes.push_back(skipped);
        end
        state = 4;
      end
      4:
      if (env.home.link_resets == trial + 1 && env.link_up()) begin
        if (!snoop_trial()) begin
          drain_length   = env.link.req_fall_cycle - evict_cycle;
          drain_measured = 1'b1;
          rim_tb_log::info($sformatf(
                           "trial %0d: no snoop, link request fell %0d cycles after the Evict",
                           trial,
                           drain_length
                           ));
        end else if (probes.size() != 0) begin
          report_trial();
        end
        trial++;
        state = 0;
        if (trial == Trials) begin
          next_phase("every drain done, reading the registers");
        end
      end
      default: ;
    endcase
  endfunction

  // Where the snoop fell against the end the drain would have had without it
  function void report_trial();
    rim_tb_snp_out probe;
    cycle_t expected_end;
    bit answered;
    probe = probes[$];
    answered = env.home.probes_answered > probes_before_answered;
    expected_end = evict_cycle + drain_length;
    if (probe.sent_at == 0 || probe.sent_at >= env.link.req_fall_cycle) begin
      rim_tb_log::info($sformatf(
                       "trial %0d: the snoop did not arrive before the link request fell at %0d",
                       trial,
                       env.link.req_fall_cycle
                       ));
      return;
    end
    probes_delivered++;
    if (probe.sent_at < expected_end && probe.sent_at + NearEnd >= expected_end) begin
      near_end++;
    end
    if (env.link.req_fall_cycle > expected_end) begin
      delayed_ends++;
    end
    rim_tb_log::info($sformatf(
                     "trial %0d: snoop arrived at %0d, %0d cycles before the end without it, link request fell at %0d, answered %0b",
                     trial,
                     probe.sent_at,
                     int'(expected_end) - int'(probe.sent_at),
                     env.link.req_fall_cycle,
                     answered
                     ));
    expect_true(answered, $sformatf(
                "trial %0d: the snoop that arrived at %0d got no SnpResp before the link went down",
                trial,
                probe.sent_at
                ));
  endfunction

  virtual function void check_end();
    foreach (writes[k]) begin
      expect_resp(writes[k], AXI_RESP_SLVERR, "drain snoop");
    end
    expect_true(env.home.link_resets == Trials, $sformatf(
                "%0d link resets, expected %0d", env.home.link_resets, Trials));
    expect_true(
        near_end > 0, $sformatf(
        "set-up: no snoop arrived within %0d cycles of the drain's end without snoops", NearEnd));
    expect_true(env.home.unanswered_at_link_reset == 0, $sformatf(
                "%0d snoops reached the bridge and were not answered before the link went down",
                env.home.unanswered_at_link_reset
                ));
    expect_true(env.home.snoops.size() == 0, $sformatf(
                "%0d snoops are still open at the end", env.home.snoops.size()));
    rim_tb_log::info($sformatf(
                     "drain snoop: %0d of %0d snoops reached the bridge, %0d within %0d cycles of the end, %0d drains ended later for them",
                     probes_delivered,
                     Trials / 2,
                     near_end,
                     NearEnd,
                     delayed_ends
                     ));
  endfunction
endclass

// Long write and read bursts cut by a link reset
// The write's W beats come one every 12 cycles, so most of its pieces are
// not split when software drains the link, and a read of the same stream
// waits behind it. Both bursts must be answered once with SLVERR, the
// remaining W beats must be taken, and no piece of either may reach the mesh
// after the reset.
class test_burst_across_link_reset extends rim_tb_gap_test;
  localparam int unsigned Stream = 6;
  localparam int unsigned OtherStream = 7;
  localparam int unsigned BeatGap = 12;

  rim_tb_axi_txn write;
  rim_tb_axi_txn held_read;
  rim_tb_axi_txn other_read;
  rim_tb_axi_txn after_restart[$];
  rim_tb_axi_txn after_clear;
  cycle_t reset_at;
  int unsigned beats_at_reset;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.pct_rready = 100;
    cfg.max_cycles = 40000;
  endfunction

  virtual function void start();
    // A drain timeout of 512 cycles
    void'(env.apb.write(RegLinkControl, 32'd2, "RegLinkControl"));
    write = failing(page_write(Stream, 1, 0, 0));
    write.w_beat_gap = BeatGap;
    held_read = failing(
        env.axi.make_read(
            Stream,
            2,
            env.axi.page_addr(
                Stream, 1
            ),
            PagePieces * BeatsPerLine - 1,
            $clog2(
                DataWidth / 8
            ),
            AXI_BURST_INCR)
    );
    other_read = env.axi.make_read(
        OtherStream,
        3,
        env.axi.page_addr(
            OtherStream, 0
        ),
        PagePieces * BeatsPerLine - 1,
        $clog2(
            DataWidth / 8
        ),
        AXI_BURST_INCR
    );
    other_read.may_fail = 1'b1;
    push(write);
    env.axi.push_read(held_read);
    env.axi.push_read(other_read);
    ras.fence(Stream);
    next_phase("a page write with slow W beats and two page reads");
  endfunction

  virtual function void advance();
    watch.sample();
    note_clear();
    case (phase)
      1:
      if (write.beats_done >= write.beats() / 3 && held_read.accepted && other_read.accepted) begin
        void'(env.apb.write(RegControl, 32'h2, "RegControl drain request"));
        next_phase($sformatf(
                   "drain requested after %0d of %0d W beats", write.beats_done, write.beats()));
      end
      2:
      if (env.home.link_resets != 0) begin
        reset_at = env.link.req_fall_cycle;
        beats_at_reset = write.beats_done;
        next_phase($sformatf(
                   "link went down with %0d W beats still to come", write.beats() - beats_at_reset
                   ));
      end
      3:
      if (env.link_up()) begin
        after_restart.push_back(line_write(Stream, 4, page_line(Stream, 2, 0), 1, '1));
        after_restart.push_back(line_write(9, 5, page_line(9, 0, 0), 0, '1));
        after_restart.push_back(line_read(9, 6, page_line(9, 0, 1)));
        push(after_restart[0]);
        push(after_restart[1]);
        env.axi.push_read(after_restart[2]);
        next_phase("link up again, a relaxed write, another stream's write and read");
      end
      4:
      if (settled()) begin
        ras.check(env.apb, "after the link reset");
        next_phase("registers read, clearing the fence");
      end
      5:
      if (env.apb.idle()) begin
        clear_fence(Stream);
        next_phase("fence clear written");
      end
      6:
      if (clear_done()) begin
        after_clear = line_write(Stream, 1, page_line(Stream, 2, 1), 0, '1);
        push(after_clear);
        next_phase("ordered write after the clear");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    int unsigned late_write;
    int unsigned late_read;
    expect_resp(write, AXI_RESP_SLVERR, "burst across reset");
    expect_resp(held_read, AXI_RESP_SLVERR, "burst across reset");
    expect_true(other_read.answered, "the other stream's read was never answered");
    foreach (after_restart[k]) begin
      expect_resp(after_restart[k], AXI_RESP_OKAY, "burst across reset");
    end
    expect_resp(after_clear, AXI_RESP_OKAY, "burst across reset");
    expect_true(beats_at_reset < write.beats(), $sformatf(
                "set-up: all %0d W beats were in before the link reset", write.beats()));
    expect_true(write.beats_done == write.beats(), $sformatf(
                "%0d of %0d W beats taken", write.beats_done, write.beats()));
    expect_true(write.answer_cycle > reset_at && held_read.answer_cycle > reset_at, $sformatf(
                "set-up: B at %0d and the held read's last R at %0d, link reset at %0d",
                write.answer_cycle,
                held_read.answer_cycle,
                reset_at
                ));

    // Nothing of the old bursts may reach the new link session
    late_write = requests_since(write, reset_at);
    late_read  = requests_since(held_read, reset_at);
    expect_true(late_write == 0, $sformatf(
                "%0d requests for lines of the failed write burst after the link reset", late_write
                ));
    expect_true(late_read == 0, $sformatf(
                "%0d requests for lines of the held read burst after the link reset", late_read));
    rim_tb_log::info($sformatf(
                     "burst across reset: link down at %0d, %0d W beats after it, B at %0d, held read answered at %0d",
                     reset_at,
                     write.beats() - beats_at_reset,
                     write.answer_cycle,
                     held_read.answer_cycle
                     ));
  endfunction
endclass

// A CreditGrant that overtakes the RetryAck it answers
// The home sends the CreditGrant two cycles ahead of its RetryAck. With no
// refusal outstanding at that home the grant is an unexpected message, so the
// bridge must log a link protocol violation and drain and reset the link.
class test_grant_overtakes_retry extends rim_tb_gap_test;
  localparam int unsigned Home = 5;
  localparam int unsigned Stream = 4;
  localparam int unsigned WaitStream = 10;
  localparam int unsigned ResetLimit = 3000;

  rim_tb_axi_txn earlier_write;
  rim_tb_axi_txn refused;
  rim_tb_axi_txn waiting;
  rim_tb_axi_txn after_restart[$];
  rim_tb_axi_txn after_clear[$];
  cycle_t reset_at;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.max_cycles = 30000;
  endfunction

  virtual function void start();
    earlier_write = line_write(9, 1, line_on_home(9, 0, 2, 0), 0, '1);
    push(earlier_write);
    next_phase("a write completes before the fault");
  endfunction

  virtual function void advance();
    watch.sample();
    note_clear();
    case (phase)
      1:
      if (earlier_write.answered) begin
        env.home.ports[Home].force_retries = 1;
        env.home.ports[Home].grant_before_retry = 1;
        set_latency(line_on_home(WaitStream, 0, 1, 0), 300);
        waiting = failing(line_write(WaitStream, 3, line_on_home(WaitStream, 0, 1, 0), 0, '1));
        refused = failing(line_write(Stream, 2, line_on_home(Stream, 0, Home, 0), 0, '1));
        push(waiting);
        push(refused);
        ras.event_seen(ERR_LINK_PROTOCOL, -1, -1, '0, 1'b0);
        ras.fence(Stream);
        ras.fence(WaitStream);
        next_phase("a refused write whose CreditGrant comes before its RetryAck");
      end
      2:
      if (env.home.link_resets != 0) begin
        reset_at = env.link.req_fall_cycle;
        next_phase("link went down");
      end else if (env.now > phase_cycle + ResetLimit) begin
        rim_tb_log::error(
            "test", $sformatf(
            "no link drain and reset within %0d cycles of the unexpected message", ResetLimit));
        env.finish();
      end
      3:
      if (env.link_up()) begin
        after_restart.push_back(line_write(Stream, 4, line_on_home(Stream, 0, Home, 1), 1, '1));
        after_restart.push_back(line_write(11, 5, line_on_home(11, 0, Home, 0), 0, '1));
        foreach (after_restart[k]) push(after_restart[k]);
        next_phase("link up again, a relaxed write and another stream's write");
      end
      4:
      if (settled()) begin
        ras.check(env.apb, "after the link reset");
        next_phase("registers read, clearing both fences");
      end
      5:
      if (env.apb.idle()) begin
        clear_fence(Stream);
        clear_fence(WaitStream);
        next_phase("fence clears written");
      end
      6:
      if (clear_done()) begin
        after_clear.push_back(line_write(Stream, 2, line_on_home(Stream, 0, Home, 2), 0, '1));
        after_clear.push_back(line_write(WaitStream, 3, line_on_home(WaitStream, 0, 1, 1), 0, '1));
        foreach (after_clear[k]) push(after_clear[k]);
        next_phase("ordered writes after the clears");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    rim_tb_wire_event grant;
    rim_tb_wire_event retry;
    int unsigned credited_before_reset;
    retry = (refused.pieces[0].bound) ?
        watch.find_tag(WIRE_RSP_IN, RSP_RETRY_ACK, refused.pieces[0].tag, 0) : null;
    grant = watch.last(WIRE_RSP_IN, RSP_CREDIT_GRANT);
    expect_true(retry != null && grant != null && grant.cycle < retry.cycle, $sformatf(
                "set-up: CreditGrant at %0d, RetryAck at %0d",
                grant == null ? 0 : grant.cycle,
                retry == null ? 0 : retry.cycle
                ));
    credited_before_reset = 0;
    foreach (watch.events[i]) begin
      if (watch.events[i].kind == WIRE_REQ && watch.events[i].credited &&
          watch.events[i].cycle < reset_at) begin
        credited_before_reset++;
      end
    end
    expect_true(credited_before_reset == 0, $sformatf(
                "%0d credited requests spent the unexpected CreditGrant", credited_before_reset));
    expect_true(env.home.link_resets == 1, $sformatf(
                "%0d link resets, expected 1", env.home.link_resets));
    expect_resp(earlier_write, AXI_RESP_OKAY, "grant overtakes retry");
    expect_resp(refused, AXI_RESP_SLVERR, "grant overtakes retry");
    expect_resp(waiting, AXI_RESP_SLVERR, "grant overtakes retry");
    foreach (after_restart[k]) begin
      expect_resp(after_restart[k], AXI_RESP_OKAY, "grant overtakes retry");
    end
    foreach (after_clear[k]) begin
      expect_resp(after_clear[k], AXI_RESP_OKAY, "grant overtakes retry");
    end
  endfunction
endclass

// A RetryAck to an Evict
// An NDERR fails the stream head, so the write behind it, which already owns
// its line, fails and releases the line with Evict. The home answers the
// Evict with RetryAck, which it never does, so the bridge must log a link
// protocol violation and drain and reset the link instead of sending the
// Evict again.
class test_evict_retry_ack extends rim_tb_gap_test;
  localparam int unsigned Stream = 2;
  localparam int unsigned ResetLimit = 3000;

  line_addr_t head_line;
  line_addr_t owned_line;
  rim_tb_axi_txn head;
  rim_tb_axi_txn owned;
  rim_tb_axi_txn relaxed;
  rim_tb_axi_txn other;
  rim_tb_axi_txn after_restart[$];
  rim_tb_axi_txn after_clear;
  cycle_t reset_at;
  cycle_t retry_at;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_bready = 100;
    cfg.max_cycles = 30000;
  endfunction

  virtual function void start();
    rim_tb_hline ln;

    // A drain timeout of 512 cycles, since the Evict may wait for a Comp that never comes
    void'(env.apb.write(RegLinkControl, 32'd2, "RegLinkControl"));
    head_line = line_on_home(Stream, 0, 1, 0);
    owned_line = line_on_home(Stream, 0, 4, 0);
    ln = env.home.get_line(head_line);
    ln.latency_override = 200;
    ln.grant_error = RESP_NDERR;
    ln.grant_errors = 1;
    ln = env.home.get_line(owned_line);
    ln.evict_retries = 1;

    head = failing(line_write(Stream, 1, head_line, 0, '1));
    owned = failing(line_write(Stream, 1, owned_line, 0, '1));
    relaxed = line_write(Stream, 3, line_on_home(Stream, 0, 2, 0), 1, '1);
    other = line_write(9, 4, line_on_home(9, 0, 3, 0), 0, '1);
    push(head);
    push(owned);
    push(relaxed);
    push(other);
    ras.event_seen(ERR_NDERR, Stream, -1, head_line, 1'b1);
    ras.event_seen(ERR_LINK_PROTOCOL, -1, -1, '0, 1'b0);
    ras.fence(Stream);
    next_phase("NDERR on the head, the owned write behind it fails and sends Evict");
  endfunction

  virtual function void advance();
    rim_tb_wire_event e;
    watch.sample();
    note_clear();
    case (phase)
      1: begin
        e = owned.pieces[0].bound ?
            watch.find_tag(WIRE_RSP_IN, RSP_RETRY_ACK, owned.pieces[0].tag, 0) : null;
        if (e != null) begin
          retry_at = e.cycle;
          next_phase("RetryAck to the Evict delivered");
        end
      end
      2:
      if (env.home.link_resets != 0) begin
        reset_at = env.link.req_fall_cycle;
        next_phase("link went down");
      end else if (env.now > phase_cycle + ResetLimit) begin
        rim_tb_log::error(
            "test", $sformatf(
            "no link drain and reset within %0d cycles of the unexpected message", ResetLimit));
        env.finish();
      end
      3:
      if (env.link_up()) begin
        after_restart.push_back(line_write(Stream, 5, line_on_home(Stream, 0, 2, 1), 1, '1));
        after_restart.push_back(line_write(9, 6, line_on_home(9, 0, 3, 1), 0, '1));
        foreach (after_restart[k]) push(after_restart[k]);
        next_phase("link up again, a relaxed write and another stream's write");
      end
      4:
      if (settled()) begin
        ras.first_tracker = tracker_of(head);
        ras.check(env.apb, "after the link reset");
        next_phase("registers read, clearing the fence");
      end
      5:
      if (env.apb.idle()) begin
        clear_fence(Stream);
        next_phase("fence clear written");
      end
      6:
      if (clear_done()) begin
        after_clear = line_write(Stream, 1, owned_line, 0, '1);
        push(after_clear);
        next_phase("ordered write after the clear");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    rim_tb_wire_event found[$];
    int unsigned evicts_after_retry;
    watch.all_line(WIRE_REQ, REQ_EVICT, owned_line, retry_at, found);
    evicts_after_retry = 0;
    foreach (found[k]) begin
      if (found[k].cycle < reset_at) begin
        evicts_after_retry++;
      end
    end
    expect_true(env.home.lines[owned_line].evict_retries == 0,
                "set-up: the home never answered the Evict with RetryAck");
    expect_true(evicts_after_retry == 0, $sformatf(
                "the Evict was sent again %0d times after its RetryAck", evicts_after_retry));
    expect_true(env.home.link_resets == 1, $sformatf(
                "%0d link resets, expected 1", env.home.link_resets));
    expect_resp(head, AXI_RESP_SLVERR, "evict retry");
    expect_resp(owned, AXI_RESP_SLVERR, "evict retry");
    expect_resp(relaxed, AXI_RESP_OKAY, "evict retry");
    expect_resp(other, AXI_RESP_OKAY, "evict retry");
    foreach (after_restart[k]) begin
      expect_resp(after_restart[k], AXI_RESP_OKAY, "evict retry");
    end
    expect_resp(after_clear, AXI_RESP_OKAY, "evict retry");
  endfunction
endclass

// The poison of an escalated partial write's WritePtl data
// The home's line is poisoned in words that the write covers in part or not
// at all, so the line poison after each fill differs from the piece's W
// poison. After four losses the WritePtl data must carry the W poison.
class test_write_ptl_poison extends rim_tb_gap_test;
  localparam line_poison_t FillPoison = 8'b0110_0110;

  line_addr_t slow_line;
  line_addr_t line;
  rim_tb_axi_txn write;
  rim_tb_axi_txn read;
  line_poison_t line_poison;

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
    line_mask_t  mask;
    rim_tb_hline ln;
    slow_line = line_on_home(0, 0, 1, 0);
    line = line_on_home(0, 0, 4, 0);
    set_latency(slow_line, 1500);
    ln = env.home.get_line(line);
    ln.poison = FillPoison;
    ln.snoop_on_ack = LossEscalateCount;
    ln.snoop_on_ack_delay = 3;
    set_reference_poison(line, FillPoison);

    // Words 0 and 3 whole and poisoned, word 1 in part and clean
    mask = '0;
    for (int b = 0; b < 12; b++) mask[b] = 1'b1;
    for (int b = 24; b < 32; b++) mask[b] = 1'b1;
    write = line_write(0, 1, line, 0, mask);
    foreach (write.wuser[i]) begin
      write.wuser[i] = '0;
    end
    write.wuser[0/BeatWords][0%BeatWords] = 1'b1;
    write.wuser[3/BeatWords][3%BeatWords] = 1'b1;
    write.build_pieces();
    line_poison = rim_tb_merge_poison(FillPoison, write.pieces[0].wpoison, mask);

    push(line_write(0, 1, slow_line, 0, '1));
    push(write);
    next_phase("a poisoned partial write snooped at every grant behind a slow head");
  endfunction

  virtual function void advance();
    watch.sample();
    case (phase)
      1:
      if (write.answered) begin
        read = line_read(0, 2, line);
        env.axi.push_read(read);
        next_phase("reading the line back");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    rim_tb_hline ln;
    ln = env.home.lines[line];
    expect_resp(write, AXI_RESP_OKAY, "WritePtl poison");
    expect_true(write.pieces[0].wpoison == 8'b0000_1001, $sformatf(
                "testbench W poison 0x%0h, expected 0x09", write.pieces[0].wpoison));
    expect_true(line_poison != write.pieces[0].wpoison,
                "set-up: the line poison after a fill equals the W poison");
    expect_true(ln.releases == LossEscalateCount && ln.write_ptls_seen == 1, $sformatf(
                "%0d losses and %0d WritePtl, expected %0d and 1",
                ln.releases,
                ln.write_ptls_seen,
                LossEscalateCount
                ));
    expect_true(ln.write_ptl_poison == write.pieces[0].wpoison, $sformatf(
                "WritePtl data poison 0x%0h, expected the W poison 0x%0h (line poison 0x%0h)",
                ln.write_ptl_poison,
                write.pieces[0].wpoison,
                line_poison
                ));
    expect_true(ln.poison == line_poison, $sformatf(
                "line poison at its home 0x%0h, expected 0x%0h", ln.poison, line_poison));
    expect_true(read != null && read.pieces[0].read_poison == line_poison, $sformatf(
                "the read back saw poison 0x%0h, expected 0x%0h",
                (read != null) ? read.pieces[0].read_poison : '0,
                line_poison
                ));
  endfunction
endclass

// A parity error and a link protocol violation found together
// Each trial sends a SNP flit with bad parity and an RSP flit holding a
// CompAck, which the mesh may not send, from two cycles apart one way to two
// the other. Both errors must be logged, the second as an overflow of the
// first-error log, and the link drained and reset once.
class test_link_two_errors extends rim_tb_gap_test;
  localparam int unsigned Trials = 5;
  localparam int unsigned LinkBackLimit = 2000;

  int offsets[Trials] = '{0, -1, 1, -2, 2};
  int unsigned trial;
  int unsigned state;
  cycle_t rsp_at;
  cycle_t snp_at;
  rim_tb_rsp_out bad_rsp;
  rim_tb_snp_out bad_snp;
  rim_tb_apb_op status;
  rim_tb_apb_op first;
  rim_tb_apb_op overflow;
  rim_tb_apb_op link_status;
  cycle_t trial_start;
  bit same_cycle_seen;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.max_cycles = 20000;
  endfunction

  virtual function void start();
    next_phase($sformatf("%0d trials of two link errors", Trials));
  endfunction

  function void send_bad_rsp(bit send);
    bad_rsp = new();
    bad_rsp.msg = '0;
    bad_rsp.msg.valid = 1'b1;
    bad_rsp.msg.opcode = RSP_COMP_ACK;
    bad_rsp.msg.err = RESP_OK;
    bad_rsp.kind = OUT_PLAIN;
    if (send) begin
      env.link.rsp_q.push_back(bad_rsp);
    end
  endfunction

  function void send_bad_snp(bit send);
    bad_snp = new();
    bad_snp.msg = '0;
    bad_snp.msg.valid = 1'b1;
    bad_snp.msg.opcode = SNP_UNIQUE;
    bad_snp.msg.line_addr = page_line(0, 0, 7);
    bad_snp.msg.home = home_of(bad_snp.msg.line_addr);
    bad_snp.corrupt = 1'b1;
    if (send) begin
      env.link.snp_q.push_back(bad_snp);
    end
  endfunction

  // Check the log of one trial
  function void check_trial();
    int measured;
    bit both_sent;
    logic [31:0] pair;
    both_sent = bad_rsp.sent_at != 0 && bad_snp.sent_at != 0;
    measured = int'(bad_snp.sent_at) - int'(bad_rsp.sent_at);
    pair = (32'(1) << ERR_LINK_PARITY) | (32'(1) << ERR_LINK_PROTOCOL);
    rim_tb_log::info($sformatf(
                     "trial %0d: SNP parity error %0d cycles after the RSP violation, RegIrqStatus 0x%08h, first code %0d, overflow %0b",
                     trial,
                     measured,
                     status.rdata,
                     first.rdata[3:0],
                     overflow.rdata[0]
                     ));
    if (!both_sent) begin
      rim_tb_log::info($sformatf("trial %0d: only one of the two flits reached the bridge", trial));
      return;
    end
    if (measured == 0) begin
      same_cycle_seen = 1'b1;
    end
    expect_true((status.rdata & pair) == pair, $sformatf(
                "trial %0d, %0d cycles apart: RegIrqStatus 0x%08h lacks a link error",
                trial,
                measured,
                status.rdata
                ));
    expect_true((status.rdata & ~pair) == '0, $sformatf(
                "trial %0d: RegIrqStatus 0x%08h shows another error event", trial, status.rdata));
    expect_true(first.rdata[31] && first.rdata[3:0] inside {ERR_LINK_PARITY, ERR_LINK_PROTOCOL},
                $sformatf(
                "trial %0d: RegFirstError 0x%08h does not hold a link error", trial, first.rdata));
    expect_true(overflow.rdata[0], $sformatf(
                "trial %0d, %0d cycles apart: RegErrorOverflow not set for the second error",
                trial,
                measured
                ));
  endfunction

  virtual function void advance();
    int offset;
    int unsigned rsp_delay;
    int unsigned snp_delay;
    watch.sample();
    if (phase == 2 && settled()) begin
      ras.check(env.apb, "after the trials");
      next_phase("registers read");
      return;
    end
    if (phase != 1) begin
      super.advance();
      return;
    end

    // Report a trial that does not finish
    if (state != 0 && state != 5 && env.now > trial_start + LinkBackLimit) begin
      link_status = env.apb.read(RegLinkStatus, "RegLinkStatus");
      rim_tb_log::info($sformatf(
                       "trial %0d stuck in step %0d: %0d link resets, link up %0b, APB idle %0b",
                       trial,
                       state,
                       env.home.link_resets,
                       env.link_up(),
                       env.apb.idle()
                       ));
      state = 5;
    end
    case (state)
      0:
      if (env.link_up() && env.apb.idle() && env.home.idle() &&
          env.now > env.link.up_cycle + 20) begin
        trial_start = env.now;

        // Work out the delays in signed arithmetic before they meet the cycle count
        offset = offsets[trial];
        rsp_delay = (offset < 0) ? -offset : 0;
        snp_delay = (offset > 0) ? offset : 0;
        rsp_at = env.now + 1 + rsp_delay;
        snp_at = env.now + 1 + snp_delay;
        bad_rsp = null;
        bad_snp = null;
        state = 1;
      end
      // Send nothing once the link request has fallen, or it would reach the next session
      1: begin
        if (bad_rsp == null && env.now >= rsp_at) begin
          send_bad_rsp(env.link.req_seen);
        end
        if (bad_snp == null && env.now >= snp_at) begin
          send_bad_snp(env.link.req_seen);
        end
        if (bad_rsp != null && bad_snp != null) begin
          state = 2;
        end
      end
      2:
      if (env.home.link_resets == trial + 1 && env.link_up()) begin
        status = env.apb.read(RegIrqStatus, "RegIrqStatus");
        first = env.apb.read(RegFirstError, "RegFirstError");
        overflow = env.apb.read(RegErrorOverflow, "RegErrorOverflow");
        state = 3;
      end
      3:
      if (overflow.done) begin
        check_trial();
        void'(env.apb.write(RegIrqStatus, 32'h0000_3FFE, "RegIrqStatus clear"));
        void'(env.apb.write(RegFirstError, 32'h8000_0000, "RegFirstError clear"));
        void'(env.apb.write(RegErrorOverflow, 32'h1, "RegErrorOverflow clear"));
        state = 4;
      end
      4:
      if (env.apb.idle()) begin
        trial++;
        state = 0;
        if (trial == Trials) begin
          next_phase("every trial done");
        end
      end
      5:
      if (link_status.done) begin
        rim_tb_log::error("test", $sformatf(
                          "trial %0d did not finish within %0d cycles, RegLinkStatus %0d",
                          trial,
                          LinkBackLimit,
                          link_status.rdata[2:0]
                          ));
        env.finish();
      end
      default: ;
    endcase
  endfunction

  virtual function void check_end();
    expect_true(same_cycle_seen, "set-up: the two bad flits never reached the bridge in one cycle");
    expect_true(env.home.link_resets == Trials, $sformatf(
                "%0d link resets, expected %0d", env.home.link_resets, Trials));
  endfunction
endclass

// Selection of the gap tests by name
class rim_tb_gaps_factory;
  static function rim_tb_test create(rim_tb_env env);
    case (env.cfg.test_name)
      "test_fill_snoop_bank_conflict": begin
        test_fill_snoop_bank_conflict t = new(env);
        return t;
      end
      "test_fill_race_snoop": begin
        test_fill_race_snoop t = new(env);
        return t;
      end
      "test_drain_snoop_at_end": begin
        test_drain_snoop_at_end t = new(env);
        return t;
      end
      "test_burst_across_link_reset": begin
        test_burst_across_link_reset t = new(env);
        return t;
      end
      "test_grant_overtakes_retry": begin
        test_grant_overtakes_retry t = new(env);
        return t;
      end
      "test_evict_retry_ack": begin
        test_evict_retry_ack t = new(env);
        return t;
      end
      "test_write_ptl_poison": begin
        test_write_ptl_poison t = new(env);
        return t;
      end
      "test_link_two_errors": begin
        test_link_two_errors t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
