// Wrapping read deadlock and closed-link credit tests

// A WRAP read back to its start line against a write of another stream
// Reads of stream 3 to slow lines hold every read-class tracker but one.
// An ordered write of stream 1 covers L0 and L1 and holds its W beats back,
// and a WRAP read of stream 2 starting at L0 + 32 is accepted one cycle after
// the write's AW. Its beats visit L0, L1, L1 and L0 again. The W beats come
// a trial's delay after the AW. Both must complete with OKAY, the read with
// data that the reference model allows. Each trial uses fresh lines and
// another W delay, and a trial that does not finish within its limit is
// reported and ended with a hardware reset so that the next one can run.
class test_wrap_revisit_write_deadlock extends rim_tb_test;
  localparam int unsigned FillStream = 3;
  localparam int unsigned WriteStream = 1;
  localparam int unsigned ReadStream = 2;
  localparam int unsigned WriteId = 'h14;
  localparam int unsigned ReadId = 'h15;
  localparam int unsigned FillBurstLines = 16;
  localparam int unsigned SlowLatency = 400;
  localparam int unsigned FirstDelay = 6;
  localparam int unsigned NumTrials = 4;
  localparam int unsigned TrialLimit = 2000;
  localparam int unsigned FillLimit = 1500;
  localparam int unsigned ReadBeats = 4;
  localparam int unsigned ReadSize = 5;
  localparam int unsigned ResetCycles = 6;

  // Reads that leave exactly one read-class tracker free
  localparam int unsigned FillCount = NumTrackers - ReservedWriteTrackers - 1;
  localparam int unsigned FillPages = (FillCount + PagePieces - 1) / PagePieces;

  int unsigned trial;
  int unsigned stage;
  int unsigned failed_trials;
  int unsigned passed_trials;
  rim_tb_axi_txn fills[$];
  rim_tb_axi_txn write;
  rim_tb_axi_txn read;
  line_addr_t line0;
  int unsigned falls_at_start;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_rready = 100;
    cfg.pct_bready = 100;
    cfg.aw_gap_max = 0;
    cfg.ar_gap_max = 0;
    cfg.pct_w_bubble = 0;
    cfg.max_outstanding_reads = 64;
    cfg.max_cycles = 40000;
  endfunction

  function int unsigned release_delay();
    return FirstDelay + trial;
  endfunction

  // Queue the slow reads of one trial
  function void start_fills();
    addr_t base;
    line_addr_t first;
    rim_tb_hline slow;
    int unsigned lines;
    fills.delete();
    for (int unsigned done = 0; done < FillCount; done += lines) begin
      lines = (FillCount - done < FillBurstLines) ? FillCount - done : FillBurstLines;
      base  = env.axi.page_addr(FillStream, trial * FillPages + done / PagePieces);
      first = base[AddrWidth-1:LineOffsetWidth] + line_addr_t'(done % PagePieces);
      for (int unsigned k = 0; k < lines; k++) begin
        slow = env.home.get_line(first + line_addr_t'(k));
        slow.read_latency_override = SlowLatency;
      end
      fills.push_back(env.axi.make_read(
                      FillStream,
                      fills.size() % 4,
                      {
                        first, 6'b0
                      },
                      lines * BeatsPerLine - 1,
                      $clog2(
                          DataWidth / 8
                      ),
                      AXI_BURST_INCR
                      ));
      env.axi.push_read(fills[$]);
    end
    falls_at_start = env.link.req_falls;
    stage = 1;
    next_phase($sformatf(
               "trial %0d of %0d, W release %0d cycles: %0d reads of stream %0d to slow lines",
               trial + 1,
               NumTrials,
               release_delay(),
               FillCount,
               FillStream
               ));
  endfunction

  // Whether every slow read has sent its ReadOnce and so holds its tracker
  function bit fills_requested();
    foreach (fills[i]) begin
      foreach (fills[i].pieces[k]) begin
        if (fills[i].pieces[k].request_cycle == 0) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Queue the write of L0 and L1 with its W beats held back
  function void start_write();
    addr_t base;
    base = env.axi.page_addr(WriteStream, trial);
    line0 = base[AddrWidth-1:LineOffsetWidth] + line_addr_t'(2);
    write = env.axi.make_write(
        WriteStream,
        WriteId,
        {
          line0, 6'b0
        },
        2 * BeatsPerLine - 1,
        $clog2(
            DataWidth / 8
        ),
        AXI_BURST_INCR,
        0
    );
    write.w_delay = release_delay();
    env.axi.push_write(write);
    stage = 2;
    next_phase($sformatf(
               "every read tracker but one held, write of stream %0d to %s and the next line queued",
               WriteStream,
               rim_tb_line_name(
                   line0
               )
               ));
  endfunction

  function void start_read();
    read = env.axi.make_read(ReadStream, ReadId, {line0, 6'd32}, ReadBeats - 1, ReadSize,
                             AXI_BURST_WRAP);
    env.axi.push_read(read);
    stage = 3;
    next_phase($sformatf(
               "write accepted at %0d, WRAP read of stream %0d from %s + 32 queued",
               write.accept_cycle,
               ReadStream,
               rim_tb_line_name(
                   line0
               )
               ));
  endfunction

  // Name what a trial still waits for
  function string waiting_for();
    return $sformatf(
        "B of the write (%s), R beats of the read (%0d of %0d returned)",
        write.answered ? "seen" : "not seen",
        read.beats_done,
        ReadBeats
    );
  endfunction

  // Judge a trial that finished in time
  function void check_trial();
    string name;
    name = $sformatf("trial %0d (W release %0d)", trial + 1, release_delay());
    expect_true(read.accept_cycle == write.accept_cycle + 1, $sformatf(
                "set-up: %s accepted the read at %0d, not one cycle after the write at %0d",
                name,
                read.accept_cycle,
                write.accept_cycle
                ));
    expect_true(write.resp_seen == AXI_RESP_OKAY, $sformatf(
                "%s: the write got %s, not OKAY", name, write.resp_seen.name()));
    expect_true(read.resp_seen == AXI_RESP_OKAY && !read.error_beat_seen, $sformatf(
                "%s: the read returned an error beat", name));
    expect_true(env.link.req_falls == falls_at_start, $sformatf(
                "%s: the link was drained during the trial", name));
    void'(env.apb.read_check(RegIrqStatus, '0, '1, "RegIrqStatus after a trial"));
    rim_tb_log::info($sformatf(
                     "%s passed: AW at %0d, AR at %0d, B at %0d, last R beat at %0d",
                     name,
                     write.accept_cycle,
                     read.accept_cycle,
                     write.answer_cycle,
                     read.answer_cycle
                     ));
    passed_trials++;
  endfunction

  // Report a trial that hangs and end it with a hardware reset
  function void fail_trial();
    rim_tb_log::error("test", $sformatf(
                      {
                        "trial %0d (W release %0d): no completion %0d cycles after the read was ",
                        "accepted at %0d (write accepted at %0d, W beats taken from %0d), ",
                        "still waiting for %s"
                      },
                      trial + 1,
                      release_delay(),
                      TrialLimit,
                      read.accept_cycle,
                      write.accept_cycle,
                      write.w_start_cycle,
                      waiting_for()
                      ));
    failed_trials++;
    env.hardware_reset(ResetCycles);
  endfunction

  function void next_trial();
    trial++;
    if (trial < NumTrials) begin
      start_fills();
    end else begin
      stage = 5;
      next_phase("every trial done");
    end
  endfunction

  virtual function void start();
    trial = 0;
    start_fills();
  endfunction

  virtual function void advance();
    case (stage)
      1: begin
        if (fills_requested()) begin
          start_write();
        end else if (env.now > phase_cycle + FillLimit) begin
          rim_tb_log::error(
              "test", $sformatf(
              "set-up: the slow reads did not all send their ReadOnce within %0d cycles", FillLimit
              ));
          env.finish();
        end
      end
      2: begin
        if (write.accepted) begin
          start_read();
        end
      end
      3: begin
        if (write.answered && read.answered) begin
          check_trial();
          stage = 4;
          next_phase("trial done, waiting for the slow reads to finish");
        end else if (read.accepted && env.now > read.accept_cycle + TrialLimit) begin
          fail_trial();
          stage = 4;
          next_phase("hardware reset after a hung trial");
        end
      end
      4: begin
        if (env.axi.idle() && env.apb.idle() && env.link_up()) begin
          next_trial();
        end
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    rim_tb_log::info(
        $sformatf("%0d of %0d trials completed, %0d hung", passed_trials, NumTrials, failed_trials
        ));
    expect_true(passed_trials + failed_trials == NumTrials, $sformatf(
                "only %0d of %0d trials ran", passed_trials + failed_trials, NumTrials));
    expect_true(failed_trials == 0, $sformatf(
                "%0d of %0d trials hung (write without B, read without its other beats)",
                failed_trials,
                NumTrials
                ));
  endfunction
endclass

// Credit pulses while the link comes up and drains at once
// hold_down takes the link down. RegControl is then written with 3 and 2,
// so the link comes up and drains while the bridge is still giving its
// initial credits. The mesh model flags every credit pulse and flit valid in
// a cycle with rim_mesh_link_req low. The test then checks that the link
// comes up once more with exactly the initial credits and that traffic runs.
class test_credit_after_link_req_falls extends rim_tb_test;
  localparam int unsigned DownSettle = 16;
  localparam int unsigned UpSettle = 40;
  localparam int unsigned CycleLimit = 3000;
  localparam int unsigned Writes = 12;
  localparam int unsigned Reads = 6;

  int unsigned activations_before;
  int unsigned falls_before;
  cycle_t down_cycle;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread   = 0;
    cfg.pct_rready   = 100;
    cfg.pct_bready   = 100;
    cfg.stream_count = 4;
    cfg.max_cycles   = 20000;
  endfunction

  virtual function void start();
    next_phase("link up, waiting for the initial credits");
  endfunction

  // Fail a phase that does not end in time
  function bit overdue(string what);
    if (env.now <= phase_cycle + CycleLimit) begin
      return 1'b0;
    end
    rim_tb_log::error("test", $sformatf(
                      "waited %0d cycles from %0d for %s (request %0b, acknowledge %0b, %0d activations)",
                      CycleLimit,
                      phase_cycle,
                      what,
                      env.link.req_seen,
                      env.link.ack_d,
                      env.link.activations
                      ));
    env.finish();
    return 1'b1;
  endfunction

  virtual function void advance();
    case (phase)
      1: begin
        if (env.now >= env.link.up_cycle + UpSettle) begin
          void'(env.apb.write(RegControl, 32'h1, "RegControl hold_down"));
          next_phase("hold_down set, waiting for the link to go down");
        end
      end
      2: begin
        if (env.link.req_falls != 0 && !env.link.ack_d && !env.link.req_seen) begin
          down_cycle = env.now;
          next_phase("link down");
        end else begin
          void'(overdue("the link to go down under hold_down"));
        end
      end
      3: begin
        if (env.now >= down_cycle + DownSettle && env.apb.idle()) begin
          activations_before = env.link.activations;
          falls_before = env.link.req_falls;
          void'(env.apb.write(RegControl, 32'h3, "RegControl hold_down and drain_request"));
          void'(env.apb.write(RegControl, 32'h2, "RegControl drain_request"));
          next_phase("RegControl written with 3 and 2, the link comes up and drains at once");
        end else begin
          void'(overdue("the link to settle down"));
        end
      end
      4: begin
        if (env.link.activations >= activations_before + 2 && env.link.up() &&
            env.now >= env.link.up_cycle + UpSettle) begin
          check_restart();
          start_traffic();
        end else begin
          void'(overdue("the link to come up, drain and come up again"));
        end
      end
      default: super.advance();
    endcase
  endfunction

  // Credits held by the mesh once the link is up again
  function void check_restart();
    rim_tb_log::info($sformatf(
                     "link up again at %0d after %0d activations and %0d falls of the request",
                     env.link.up_cycle,
                     env.link.activations,
                     env.link.req_falls
                     ));
    expect_true(env.link.req_falls == falls_before + 1, $sformatf(
                "set-up: the request fell %0d times after the writes, not once",
                env.link.req_falls - falls_before
                ));
    expect_true(env.link.closed_pulses == 0 && env.link.closed_flits == 0, $sformatf(
                "%0d credit pulses and %0d flit valids while rim_mesh_link_req was low, the first at %0d",
                env.link.closed_pulses,
                env.link.closed_flits,
                env.link.first_closed_cycle
                ));
    expect_true(
        env.link.held_rsp == RspRxDepth && env.link.held_snp == SnoopQueueDepth &&
                    env.link.held_dat == DatRxDepth,
        $sformatf(
        "after the restart the mesh holds RSP %0d SNP %0d DAT %0d credits, not %0d, %0d and %0d",
        env.link.held_rsp,
        env.link.held_snp,
        env.link.held_dat,
        RspRxDepth,
        SnoopQueueDepth,
        DatRxDepth
        ));
    void'(env.apb.read_check(
        RegLinkStatus, 32'(LINK_UP), 32'h7, "RegLinkStatus after the restart"
    ));
  endfunction

  function void start_traffic();
    for (int unsigned i = 0; i < Writes; i++) begin
      env.axi.push_write(env.axi.random_write());
      if (i < Reads) begin
        env.axi.push_read(env.axi.random_read());
      end
    end
    next_phase($sformatf("%0d writes and %0d reads after the restart", Writes, Reads));
  endfunction

  virtual function void check_end();
    expect_true(env.axi.writes_answered == Writes && env.axi.reads_answered == Reads, $sformatf(
                "%0d writes and %0d reads answered after the restart, not %0d and %0d",
                env.axi.writes_answered,
                env.axi.reads_answered,
                Writes,
                Reads
                ));
    expect_true(env.axi.errors_answered == 0, $sformatf(
                "%0d answers with SLVERR after the restart", env.axi.errors_answered));
  endfunction
endclass

// Selection of these tests by name
class rim_tb_link_deadlock_factory;
  static function rim_tb_test create(rim_tb_env env);
    case (env.cfg.test_name)
      "test_wrap_revisit_write_deadlock": begin
        test_wrap_revisit_write_deadlock t = new(env);
        return t;
      end
      "test_credit_after_link_req_falls": begin
        test_credit_after_link_req_falls t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
