// Shared line top-level test

// Writes, reads and atomics of several streams on one small set of lines
// Every stream works on the same lines, so pieces of different streams meet
// on a line in every order that the collision chains allow. Some writes send
// their W beats late, which holds later reads of their stream aside and lets
// reads of other streams pass them. CPU agents store into the CPU lanes of
// every fourth line, load the lines of recent ordered writes for the
// producer-consumer check and snoop held lines.
class test_random_shared_lines extends rim_tb_test;
  localparam int unsigned SharedPage = 5;
  localparam int unsigned SharedLines = 16;
  localparam int unsigned Streams = 6;
  localparam int unsigned Ids = 6;
  localparam int unsigned MaxBurstLines = 4;
  localparam int unsigned ReportInterval = 5000;
  localparam int unsigned MinComparedReads = 40;
  localparam int unsigned MinOtherStreamReads = 8;
  localparam int unsigned MinCheckedLoads = 10;

  // Knobs
  int unsigned txn_count;
  int unsigned pct_read;
  int unsigned pct_atomic;
  int unsigned pct_narrow;
  int unsigned pct_partial;
  int unsigned pct_late_w;
  int unsigned pct_meeting;

  // Traffic
  line_addr_t first_line;
  int unsigned generated;
  int unsigned next_atomic_id;
  int unsigned read_pieces;
  int unsigned late_writes;
  int unsigned meetings;
  int unsigned atomics;
  cycle_t last_report;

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
    txn_count = knob("SHARED_TXNS", 400);
    pct_read = knob("PCT_READ", 40);
    pct_atomic = knob("PCT_ATOMIC", 10);
    pct_narrow = knob("PCT_NARROW", 20);
    pct_partial = knob("PCT_PARTIAL", 25);
    pct_late_w = knob("PCT_LATE_W", 15);
    pct_meeting = knob("PCT_MEETING", 50);

    cfg.stream_count = Streams;
    cfg.id_count = Ids;
    cfg.pct_retry = knob("PCT_RETRY", 8);
    cfg.grant_delay_max = 300;
    cfg.pct_bready = 70;
    cfg.pct_rready = 70;
    cfg.cpu_snoop_pct = knob("CPU_SNOOP_PCT", 10);
    cfg.cpu_load_pct = knob("CPU_LOAD_PCT", 2);
    cfg.cpu_store_pct = knob("CPU_STORE_PCT", 1);
    cfg.cpu_lines = 1'b1;
    cfg.pct_single_slot = 10;
    cfg.pct_empty_flit = 1;
    cfg.max_outstanding_writes = 32;
    cfg.max_outstanding_reads = 16;
    cfg.max_cycles = knob("MAX_CYCLES", 120000);
    cfg.answer_stall_cycles = 10000;
    next_atomic_id = 128;
  endfunction

  virtual function void start();
    addr_t base;
    base = env.axi.page_addr(0, SharedPage);
    first_line = base[AddrWidth-1:LineOffsetWidth];
    rim_tb_log::info($sformatf(
                     {
                       "shared lines: %0d bursts of %0d streams on %0d lines from %s, reads %0d%%, ",
                       "atomics %0d%%, late W beats %0d%%"
                     },
                     txn_count,
                     Streams,
                     SharedLines,
                     rim_tb_line_name(
                         first_line
                     ),
                     pct_read,
                     pct_atomic,
                     pct_late_w
                     ));
    next_phase("random traffic on the shared lines");
  endfunction

  // Start and length of a burst on the shared lines, in whole lines
  function void pick_lines(output int unsigned first, output int unsigned count);
    first = env.rng.below(SharedLines);
    count = 1 + env.rng.below(MaxBurstLines);
    if (first + count > SharedLines) begin
      count = SharedLines - first;
    end
  endfunction

  // Beat size of a burst, narrow now and then
  function int unsigned pick_size();
    int unsigned bus_size;
    bus_size = $clog2(DataWidth / 8);
    if (env.rng.chance(pct_narrow)) begin
      return env.rng.range(2, bus_size - 1);
    end
    return bus_size;
  endfunction

  // Beats of an INCR burst from an address to the end of a line range
  function int unsigned beats_to(addr_t addr, addr_t last_byte, int unsigned size);
    addr_t aligned;
    aligned = addr & ~((addr_t'(1) << size) - 1);
    return int'((last_byte - aligned) >> size) + 1;
  endfunction

  // A write of one to four lines, of any order class
  function rim_tb_axi_txn push_write(int unsigned stream, int unsigned first, int unsigned count);
    rim_tb_axi_txn t;
    int unsigned size;
    int unsigned class_code;
    int unsigned pick;
    addr_t addr;
    addr_t last_byte;
    size = pick_size();
    addr = {first_line + line_addr_t'(first), 6'b0};
    last_byte = addr + addr_t'(count * LineBytes) - 1;

    // Start inside the first line now and then
    if (env.rng.chance(20)) begin
      addr = addr + addr_t'(env.rng.below(LineBytes));
    end
    pick = env.rng.below(100);
    class_code = pick < 50 ? 0 : pick < 70 ? 1 : pick < 90 ? 2 : 3;
    t = env.axi.make_write(
        stream,
        env.rng.below(
            Ids
        ),
        addr,
        beats_to(
            addr, last_byte, size
        ) - 1,
        size,
        AXI_BURST_INCR,
        class_code
    );
    t.fill_payload(env.rng, pct_partial, 0, cfg.cpu_lines);
    t.build_pieces();

    // Hold its W beats back, which holds every later W beat too
    if (env.rng.chance(pct_late_w)) begin
      t.w_delay = env.rng.range(30, 200);
      late_writes++;
    end
    env.axi.push_write(t);
    return t;
  endfunction

  // A read of one to four lines
  function void push_read(int unsigned stream, int unsigned first, int unsigned count);
    rim_tb_axi_txn t;
    int unsigned size;
    addr_t addr;
    addr_t last_byte;
    size = pick_size();
    addr = {first_line + line_addr_t'(first), 6'b0};
    last_byte = addr + addr_t'(count * LineBytes) - 1;
    t = env.axi.make_read(stream, env.rng.below(Ids), addr, beats_to(addr, last_byte, size) - 1,
                          size, AXI_BURST_INCR);
    read_pieces += t.pieces.size();
    env.axi.push_read(t);
  endfunction

  // An ID that no outstanding transaction uses, for an atomic
  function int unsigned free_atomic_id();
    int unsigned id;
    for (int unsigned i = 0; i < 128; i++) begin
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

  // An atomic of any kind and size on a shared line
  // On a CPU line the AXI5 window of the atomic stays below the CPU lanes,
  // so every byte keeps one kind of writer.
  function void push_atomic(int unsigned stream);
    rim_tb_axi_txn t;
    rim_tb_line ln;
    line_addr_t line_addr;
    axi_atop_t atop;
    int unsigned size;
    int unsigned n;
    int unsigned offset;
    int unsigned limit;
    bit [255:0] compare;
    bit [255:0] operand;
    line_addr = first_line + line_addr_t'(env.rng.below(SharedLines));
    case (env.rng.below(
        4
    ))
      0: atop = {AtopStore, env.rng.chance(50) ? 1'b1 : 1'b0, 3'(env.rng.below(8))};
      1: atop = {AtopLoad, env.rng.chance(50) ? 1'b1 : 1'b0, 3'(env.rng.below(8))};
      2: atop = AtopSwap;
      default: atop = AtopCompare;
    endcase
    size = (atop == AtopCompare) ? env.rng.range(1, 5) : env.rng.below(4);
    n = 1 << size;
    limit = rim_tb_is_cpu_line(line_addr) ? CpuLaneBase : LineBytes;

    // Align the value to its size, or for AtomicCompare to half of it
    offset = env.rng.below(limit / n) * n;
    if (atop == AtopCompare && env.rng.chance(50)) begin
      offset = offset + n / 2;
    end
    for (int w = 0; w < 4; w++) begin
      operand[64*w+:64] = env.rng.next64();
    end

    // Compare with the newest value half of the time, so the swap happens
    compare = operand ^ {4{env.rng.next64()}};
    ln = env.refm.get_line(line_addr);
    if (atop == AtopCompare && env.rng.chance(50)) begin
      for (int unsigned k = 0; k < n / 2; k++) begin
        compare[8*k+:8] = ln.ver_data[$][8*(offset+k)+:8];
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
    atomics++;
    env.axi.push_write(t);
  endfunction

  // A stream other than the given one
  function int unsigned other_stream(int unsigned stream);
    return (stream + 1 + env.rng.below(Streams - 1)) % Streams;
  endfunction

  // Meet a write whose W beats come late on its lines
  // A read of its own stream is held aside behind it, a read of another
  // stream may pass it, and a write of another stream may pass the held read.
  function void push_meeting(rim_tb_axi_txn late, int unsigned first, int unsigned count);
    int unsigned stream;
    stream = late.user.stream;
    push_read(stream, first, count);
    push_read(other_stream(stream), first, count);
    void'(push_write(other_stream(stream), first, count));
    generated += 3;
    meetings++;
  endfunction

  // Keep the AXI queues fed
  function void generate_traffic();
    rim_tb_axi_txn t;
    int unsigned   pick;
    int unsigned   stream;
    int unsigned   first;
    int unsigned   count;
    for (int i = 0; i < 2 && generated < txn_count; i++) begin
      if (env.axi.aw_q.size() >= 4 || env.axi.ar_q.size() >= 4) begin
        return;
      end
      stream = env.rng.below(Streams);
      pick   = env.rng.below(100);
      pick_lines(first, count);
      generated++;
      if (pick < pct_atomic) begin
        push_atomic(stream);
      end else if (pick < pct_atomic + pct_read) begin
        push_read(stream, first, count);
      end else begin
        t = push_write(stream, first, count);
        if (t.w_delay != 0 && generated + 3 <= txn_count && env.rng.chance(pct_meeting)) begin
          push_meeting(t, first, count);
        end
      end
    end
  endfunction

  function void report_progress();
    if (env.now < last_report + ReportInterval) begin
      return;
    end
    last_report = env.now;
    rim_tb_log::info($sformatf(
                     {
                       "shared lines: %0d of %0d generated, %0d B and %0d R answered, ",
                       "%0d ReadOnces compared, %0d requests passed an earlier piece"
                     },
                     generated,
                     txn_count,
                     env.axi.writes_answered,
                     env.axi.reads_answered,
                     env.refm.reads_checked,
                     env.refm.passed_reads
                     ));
  endfunction

  virtual function void advance();
    report_progress();
    if (phase == 1) begin
      generate_traffic();
      if (generated == txn_count) begin
        next_phase("every burst generated, waiting for the answers");
      end
      return;
    end

    // Stop the CPU traffic once every burst is answered, so the run can end
    if (phase == 2 && env.axi.idle()) begin
      cfg.cpu_load_pct  = 0;
      cfg.cpu_store_pct = 0;
      cfg.cpu_snoop_pct = 0;
      next_phase("every burst answered, CPU traffic stopped");
      return;
    end
    if (phase == 3) begin
      super.advance();
    end
  endfunction

  virtual function void check_end();
    expect_true(env.refm.reads_checked >= MinComparedReads, $sformatf(
                "only %0d ReadOnces were compared with the reference, below %0d",
                env.refm.reads_checked,
                MinComparedReads
                ));
    expect_true(env.refm.reads_checked >= read_pieces, $sformatf(
                "%0d ReadOnces compared for %0d read pieces", env.refm.reads_checked, read_pieces));
    expect_true(
        env.axi.compared_beats >= MinComparedReads, $sformatf(
        "only %0d R beats were compared, below %0d", env.axi.compared_beats, MinComparedReads));
    expect_true(env.refm.reads_other_stream >= MinOtherStreamReads, $sformatf(
                "only %0d reads returned a line last written by another stream, below %0d",
                env.refm.reads_other_stream,
                MinOtherStreamReads
                ));
    expect_true(env.refm.pc_loads >= MinCheckedLoads, $sformatf(
                "only %0d CPU loads were checked for the producer-consumer rule, below %0d",
                env.refm.pc_loads,
                MinCheckedLoads
                ));
    rim_tb_log::info($sformatf(
                     {
                       "shared lines summary: %0d bursts (%0d atomics, %0d with late W beats, %0d met), ",
                       "%0d read pieces, %0d ReadOnces compared (%0d within a range of versions, ",
                       "%0d of another stream's write, %0d older and %0d newer than the line at ",
                       "the AR), %0d R beats compared"
                     },
                     generated,
                     atomics,
                     late_writes,
                     meetings,
                     read_pieces,
                     env.refm.reads_checked,
                     env.refm.reads_ranged,
                     env.refm.reads_other_stream,
                     env.refm.reads_older,
                     env.refm.reads_newer,
                     env.axi.compared_beats
                     ));
    rim_tb_log::info($sformatf(
                     {
                       "shared lines summary: %0d reads passed an earlier write of another ",
                       "stream, %0d writes passed an earlier read, %0d reads passed an earlier ",
                       "read, %0d lines moved between reads, %0d producer-consumer loads ",
                       "(%0d versions checked)"
                     },
                     env.refm.reads_passing_writes,
                     env.refm.writes_passing_reads,
                     env.refm.reads_passing_reads,
                     env.refm.swapped_reads,
                     env.refm.pc_loads,
                     env.refm.pc_checked
                     ));
  endfunction
endclass

// A read of another stream after a write whose W beat comes late
// The write's piece cannot take a tracker before its W beat, and the read of
// another stream is not held aside, so the read may reach the line first.
// Either order is allowed, but a second read accepted after the write's B
// must return the write's bytes.
class test_late_write_other_stream_read extends rim_tb_test;
  localparam int unsigned WriteStream = 2;
  localparam int unsigned ReadStream = 5;
  localparam int unsigned WriteLag = 300;

  line_addr_t line_addr;
  rim_tb_axi_txn write;
  rim_tb_axi_txn read;
  rim_tb_axi_txn late_read;
  cycle_t last_beat_cycle;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.pct_rready = 100;
    cfg.pct_bready = 100;
    cfg.max_cycles = 20000;
  endfunction

  virtual function void start();
    line_addr = line_on_home(WriteStream, 0, 3, 0);
    write = line_write(WriteStream, 1, line_addr, 0, '1);
    write.w_delay = WriteLag;
    env.axi.push_write(write);
    next_phase($sformatf(
               "write of stream %0d to %s, W beat %0d cycles late",
               WriteStream,
               rim_tb_line_name(
                   line_addr
               ),
               WriteLag
               ));
  endfunction

  virtual function void advance();
    if (phase == 1 && write.accepted) begin
      read = line_read(ReadStream, 3, line_addr);
      env.axi.push_read(read);
      next_phase($sformatf("read of stream %0d to the same line queued", ReadStream));
      return;
    end
    if (phase >= 2 && last_beat_cycle == 0 && write.beats_done == write.beats()) begin
      last_beat_cycle = env.now;
      rim_tb_log::info($sformatf("last W beat of the write at %0d", last_beat_cycle));
    end
    if (phase == 2 && write.answered) begin
      late_read = line_read(ReadStream, 4, line_addr);
      env.axi.push_read(late_read);
      next_phase($sformatf("B of the write seen, second read of stream %0d queued", ReadStream));
      return;
    end
    if (phase == 3) begin
      super.advance();
    end
  endfunction

  virtual function void check_end();
    rim_tb_piece read_piece;
    rim_tb_piece late_piece;
    rim_tb_piece write_piece;
    rim_pkg::line_data_t old_line;
    rim_pkg::line_data_t new_line;
    bit returned_old;
    bit returned_new;
    expect_true(
        write.answered && write.resp_seen == AXI_RESP_OKAY && read.answered &&
                    read.resp_seen == AXI_RESP_OKAY && late_read.answered &&
                    late_read.resp_seen == AXI_RESP_OKAY,
        "the write or a read was not answered OKAY");
    read_piece  = read.pieces[0];
    late_piece  = late_read.pieces[0];
    write_piece = write.pieces[0];
    expect_true(read.accept_cycle > write.accept_cycle, $sformatf(
                "the read was accepted at %0d, not after the write at %0d",
                read.accept_cycle,
                write.accept_cycle
                ));
    expect_true(late_read.accept_cycle > write.answer_cycle, $sformatf(
                "the second read was accepted at %0d, not after the write's B at %0d",
                late_read.accept_cycle,
                write.answer_cycle
                ));
    old_line = rim_tb_initial_line(line_addr);
    new_line = rim_tb_merge(old_line, write_piece.data, write_piece.mask);
    returned_old = read_piece.read_data_valid &&
        rim_tb_lanes_equal(read_piece.read_data, old_line, '1);
    returned_new = read_piece.read_data_valid &&
        rim_tb_lanes_equal(read_piece.read_data, new_line, '1);
    rim_tb_log::info($sformatf(
                     {
                       "write accepted at %0d, read accepted at %0d, read requested the line at ",
                       "%0d, last W beat at %0d, write requested the line at %0d, B at %0d, ",
                       "second read accepted at %0d"
                     },
                     write.accept_cycle,
                     read.accept_cycle,
                     read_piece.request_cycle,
                     last_beat_cycle,
                     write_piece.request_cycle,
                     write.answer_cycle,
                     late_read.accept_cycle
                     ));

    // Accept either order for the read accepted before the B
    expect_true(returned_old || returned_new, $sformatf(
                "the read of stream %0d returned neither the line from before the write nor the write's bytes",
                ReadStream
                ));
    if (returned_new) begin
      rim_tb_log::info($sformatf("the read of stream %0d returned the write's bytes", ReadStream));
    end else begin
      rim_tb_log::info(
          $sformatf("the read of stream %0d returned the line from before the write", ReadStream));
    end

    // Check the read accepted after the B
    expect_true(late_piece.read_data_valid && rim_tb_lanes_equal(late_piece.read_data, new_line, '1
                ), $sformatf(
                "the read of stream %0d accepted after the B returned %s, not the bytes of the write of stream %0d",
                ReadStream,
                rim_tb_lanes_equal(
                    late_piece.read_data, old_line, '1
                ) ? "the line from before the write" : "other data",
                WriteStream
                ));
  endfunction
endclass

// A write of another stream after a read that waits for a read tracker
// Reads of stream 1 to slow lines take every read tracker, so the read waits
// in the splitter while the write takes a write tracker at once. Either
// order is allowed, but a second read accepted after the write's B must
// return the write's bytes.
class test_waiting_read_other_stream_write extends rim_tb_test;
  localparam int unsigned FillStream = 1;
  localparam int unsigned ReadStream = 2;
  localparam int unsigned WriteStream = 3;
  localparam int unsigned FillLines = 16;
  localparam int unsigned SlowLatency = 600;

  line_addr_t line_addr;
  rim_tb_axi_txn fills[$];
  rim_tb_axi_txn read;
  rim_tb_axi_txn write;
  rim_tb_axi_txn late_read;
  int unsigned fill_count;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.pct_rready = 100;
    cfg.pct_bready = 100;
    cfg.max_outstanding_reads = 64;
    cfg.max_cycles = 30000;
  endfunction

  virtual function void start();
    addr_t base;
    line_addr_t first;
    rim_tb_hline slow;

    // Ask for more read pieces than the read trackers can hold
    fill_count = (NumTrackers - ReservedWriteTrackers) / FillLines + 1;
    for (int unsigned i = 0; i < fill_count; i++) begin
      base  = env.axi.page_addr(FillStream, i / 4);
      first = base[AddrWidth-1:LineOffsetWidth] + line_addr_t'((i % 4) * FillLines);
      for (int unsigned k = 0; k < FillLines; k++) begin
        slow = env.home.get_line(first + line_addr_t'(k));
        slow.read_latency_override = SlowLatency;
      end
      fills.push_back(env.axi.make_read(
                      FillStream,
                      i % 4,
                      {
                        first, 6'b0
                      },
                      FillLines * BeatsPerLine - 1,
                      $clog2(
                          DataWidth / 8
                      ),
                      AXI_BURST_INCR
                      ));
      env.axi.push_read(fills[$]);
    end
    line_addr = line_on_home(ReadStream, 0, 5, 0);
    read = line_read(ReadStream, 5, line_addr);
    env.axi.push_read(read);
    next_phase($sformatf(
               "%0d reads of %0d slow lines, then a read of stream %0d to %s",
               fill_count,
               FillLines,
               ReadStream,
               rim_tb_line_name(
                   line_addr
               )
               ));
  endfunction

  virtual function void advance();
    if (phase == 1 && read.accepted) begin
      write = line_write(WriteStream, 6, line_addr, 0, '1);
      env.axi.push_write(write);
      next_phase($sformatf("write of stream %0d to the same line queued", WriteStream));
      return;
    end
    if (phase == 2 && write.answered) begin
      late_read = line_read(ReadStream, 7, line_addr);
      env.axi.push_read(late_read);
      next_phase($sformatf("B of the write seen, second read of stream %0d queued", ReadStream));
      return;
    end
    if (phase == 3) begin
      super.advance();
    end
  endfunction

  virtual function void check_end();
    rim_tb_piece read_piece;
    rim_tb_piece late_piece;
    rim_tb_piece write_piece;
    rim_pkg::line_data_t old_line;
    rim_pkg::line_data_t new_line;
    bit returned_old;
    bit returned_new;
    expect_true(
        write.answered && write.resp_seen == AXI_RESP_OKAY && read.answered &&
                    read.resp_seen == AXI_RESP_OKAY && late_read.answered &&
                    late_read.resp_seen == AXI_RESP_OKAY,
        "the write or a read was not answered OKAY");
    read_piece  = read.pieces[0];
    late_piece  = late_read.pieces[0];
    write_piece = write.pieces[0];
    expect_true(write.accept_cycle > read.accept_cycle, $sformatf(
                "the write was accepted at %0d, not after the read at %0d",
                write.accept_cycle,
                read.accept_cycle
                ));
    expect_true(late_read.accept_cycle > write.answer_cycle, $sformatf(
                "the second read was accepted at %0d, not after the write's B at %0d",
                late_read.accept_cycle,
                write.answer_cycle
                ));
    old_line = rim_tb_initial_line(line_addr);
    new_line = rim_tb_merge(old_line, write_piece.data, write_piece.mask);
    returned_old = read_piece.read_data_valid &&
        rim_tb_lanes_equal(read_piece.read_data, old_line, '1);
    returned_new = read_piece.read_data_valid &&
        rim_tb_lanes_equal(read_piece.read_data, new_line, '1);
    rim_tb_log::info($sformatf(
                     {
                       "read accepted at %0d, write accepted at %0d, write requested the line at ",
                       "%0d and was answered at %0d, read requested the line at %0d, second read ",
                       "accepted at %0d"
                     },
                     read.accept_cycle,
                     write.accept_cycle,
                     write_piece.request_cycle,
                     write.answer_cycle,
                     read_piece.request_cycle,
                     late_read.accept_cycle
                     ));

    // Accept either order for the read and the later write
    expect_true(returned_old || returned_new, $sformatf(
                "the read of stream %0d returned neither the line from before the write nor the write's bytes",
                ReadStream
                ));
    if (returned_new) begin
      rim_tb_log::info($sformatf("the read of stream %0d returned the write's bytes", ReadStream));
    end else begin
      rim_tb_log::info(
          $sformatf("the read of stream %0d returned the line from before the write", ReadStream));
    end

    // Check the read accepted after the B
    expect_true(late_piece.read_data_valid && rim_tb_lanes_equal(late_piece.read_data, new_line, '1
                ), $sformatf(
                "the read of stream %0d accepted after the B returned %s, not the bytes of the write of stream %0d",
                ReadStream,
                rim_tb_lanes_equal(
                    late_piece.read_data, old_line, '1
                ) ? "the line from before the write" : "other data",
                WriteStream
                ));
  endfunction
endclass

class rim_tb_shared_factory;
  static function rim_tb_test create(rim_tb_env env);
    case (env.cfg.test_name)
      "test_random_shared_lines": begin
        test_random_shared_lines t = new(env);
        return t;
      end
      "test_late_write_other_stream_read": begin
        test_late_write_other_stream_read t = new(env);
        return t;
      end
      "test_waiting_read_other_stream_write": begin
        test_waiting_read_other_stream_write t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
