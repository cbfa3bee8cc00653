// Held read top-level tests

// Shared steps of the held read tests
// The AW of the holding stream waits for its one W beat, so an AR of that
// stream accepted after it is held aside until the write is split.
virtual class rim_tb_held_read_test extends rim_tb_test;
  localparam int unsigned HoldStream = 3;
  localparam int unsigned HoldWriteId = 2;
  localparam int unsigned HeldId = 4;
  localparam int unsigned WriteLag = 300;

  rim_tb_axi_txn blocking;
  cycle_t last_beat_cycle;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.pct_rready = 100;
    cfg.max_cycles = 20000;
  endfunction

  virtual function void start();
    blocking = line_write(HoldStream, HoldWriteId, line_on_home(HoldStream, 0, 0, 0), 0, '1);
    blocking.w_delay = WriteLag;
    env.axi.push_write(blocking);
    next_phase($sformatf("holding write, W beat %0d cycles late", WriteLag));
  endfunction

  // Note the cycle of the last W beat of the holding write
  function void watch_blocking();
    if (last_beat_cycle == 0 && blocking.beats_done == blocking.beats()) begin
      last_beat_cycle = env.now;
      rim_tb_log::info($sformatf("last W beat of the holding write at %0d", last_beat_cycle));
    end
  endfunction

  // Read of consecutive whole lines
  function rim_tb_axi_txn lines_read(int unsigned stream, int unsigned id, line_addr_t first,
                                     int unsigned count);
    return env.axi.make_read(stream, id, {first, 6'b0}, count * BeatsPerLine - 1,
                             $clog2(DataWidth / 8), AXI_BURST_INCR);
  endfunction

  // Piece of a burst on a line
  function rim_tb_piece piece_on(rim_tb_axi_txn t, line_addr_t line_addr);
    foreach (t.pieces[k]) begin
      if (t.pieces[k].line_addr == line_addr) begin
        return t.pieces[k];
      end
    end
    rim_tb_log::error("test", $sformatf(
                      "%s has no piece on %s", t.name(), rim_tb_line_name(line_addr)));
    return null;
  endfunction

  // Check that a piece requested its line after the hold ended
  function void expect_after_hold(rim_tb_piece p, string what);
    if (p == null) begin
      return;
    end
    expect_true(p.requested && p.request_cycle > last_beat_cycle, $sformatf(
                "%s requested its line at %0d, not after the last W beat of the holding write at %0d",
                what,
                p.request_cycle,
                last_beat_cycle
                ));
  endfunction
endclass

// Reads of one ARID behind a held read, passed by a read of another ARID
// The held read and a later read of stream 9 share ARID 4 and line L, and
// the later one also reads the line after L. A read of ARID 1 to L is split
// at once, chained ahead of both and answered while they wait. With
// by_write the held read is of stream 3, behind the holding write. Otherwise
// it is of stream 7, behind a read of stream 3 and ARID 4 to another line.
class test_held_read_same_id_passed extends rim_tb_held_read_test;
  localparam int unsigned LineStream = 7;
  localparam int unsigned LaterStream = 9;
  localparam int unsigned PassingId = 1;

  bit by_write;
  line_addr_t line_addr;
  rim_tb_axi_txn first;
  rim_tb_axi_txn held;
  rim_tb_axi_txn same_id;
  rim_tb_axi_txn passing;

  function new(rim_tb_env env, bit by_write);
    super.new(env);
    this.by_write = by_write;
  endfunction

  virtual function void advance();
    if (phase == 1 && blocking.accepted) begin
      line_addr = line_on_home(LineStream, 0, 0, 0);

      // Queue the ARs in this order
      if (by_write) begin
        held = line_read(HoldStream, HeldId, line_addr);
      end else begin
        first = line_read(HoldStream, HeldId, line_on_home(HoldStream, 1, 0, 0));
        env.axi.push_read(first);
        held = line_read(LineStream, HeldId, line_addr);
      end
      same_id = lines_read(LaterStream, HeldId, line_addr, 2);
      passing = line_read(LineStream, PassingId, line_addr);
      env.axi.push_read(held);
      env.axi.push_read(same_id);
      env.axi.push_read(passing);
      next_phase($sformatf(
                 "held read of stream %0d, same-ID and passing reads of %s queued",
                 held.stream,
                 rim_tb_line_name(
                     line_addr
                 )
                 ));
      return;
    end
    if (phase == 2) begin
      watch_blocking();
      super.advance();
    end
  endfunction

  virtual function void check_end();
    rim_tb_piece passing_piece;
    rim_tb_piece held_piece;
    rim_tb_piece same_piece;
    rim_tb_piece next_piece;
    expect_true(held.answered && same_id.answered && passing.answered,
                "a read of the line was not answered");
    expect_true(last_beat_cycle != 0, "the holding write never sent its W beat");
    passing_piece = piece_on(passing, line_addr);
    held_piece = piece_on(held, line_addr);
    same_piece = piece_on(same_id, line_addr);
    next_piece = piece_on(same_id, line_addr + 1);
    if (passing_piece == null || held_piece == null || same_piece == null || next_piece == null)
    begin
      return;
    end

    // Check that the read of ARID 1 went ahead of the hold
    expect_true(passing_piece.request_cycle < last_beat_cycle, $sformatf(
                "the passing read requested the line at %0d, not before the hold ended at %0d",
                passing_piece.request_cycle,
                last_beat_cycle
                ));
    expect_true(passing.answer_cycle < held_piece.request_cycle, $sformatf(
                "the passing read was answered at %0d, after a ReadOnce of the held ARID at %0d",
                passing.answer_cycle,
                held_piece.request_cycle
                ));

    // Check that no read of ARID 4 was split during the hold
    expect_after_hold(held_piece, "the held read");
    expect_after_hold(same_piece, "the later read of the held ARID");
    expect_after_hold(next_piece, "the later read of the held ARID, on the next line,");

    // Check the R order of ARID 4
    expect_true(held.answer_cycle < same_id.first_r_cycle, $sformatf(
                "the later read of ARID %0d sent R at %0d, before the held read finished at %0d",
                HeldId,
                same_id.first_r_cycle,
                held.answer_cycle
                ));

    // Check that the reference model took the path under test
    if (by_write) begin
      expect_true(env.refm.passed_reads == 1 && env.refm.swapped_reads == 0, $sformatf(
                  "the reference model gave %0d ReadOnces to a passing read and moved %0d lines",
                  env.refm.passed_reads,
                  env.refm.swapped_reads
                  ));
    end else begin
      expect_true(
          env.refm.passed_reads == 0 && env.refm.swapped_reads == 1, $sformatf(
          "the reference model moved %0d lines to a passing read, not one", env.refm.swapped_reads
          ));
    end
    rim_tb_log::info($sformatf(
                     {
                       "passing read requested at %0d and answered at %0d, hold ended at %0d, ",
                       "held read answered at %0d, later read of its ARID at %0d"
                     },
                     passing_piece.request_cycle,
                     passing.answer_cycle,
                     last_beat_cycle,
                     held.answer_cycle,
                     same_id.answer_cycle
                     ));
  endfunction
endclass

// Write of another stream that passes a held read of its line
// The held read of stream 3 covers 32 lines and ends on line L, so its last
// piece is split well after the hold ends. A full-line write of stream 7 to
// L, accepted after the read, is split as soon as its W beat follows the
// holding write's, takes the line first and leaves its bytes for the read.
class test_write_passes_held_read extends rim_tb_held_read_test;
  localparam int unsigned WriteStream = 7;
  localparam int unsigned WriteId = 5;
  localparam int unsigned HeldLines = 32;

  line_addr_t first_line;
  line_addr_t line_addr;
  rim_tb_axi_txn held;
  rim_tb_axi_txn write;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void advance();
    addr_t base;
    if (phase == 1 && blocking.accepted) begin
      base = env.axi.page_addr(HoldStream, 1);
      first_line = base[AddrWidth-1:LineOffsetWidth];
      line_addr = first_line + line_addr_t'(HeldLines - 1);
      held = lines_read(HoldStream, HeldId, first_line, HeldLines);
      env.axi.push_read(held);
      next_phase($sformatf(
                 "read of %0d lines ending on %s queued", HeldLines, rim_tb_line_name(line_addr)));
      return;
    end
    if (phase == 2 && held.accepted) begin
      write = line_write(WriteStream, WriteId, line_addr, 0, '1);
      env.axi.push_write(write);
      next_phase($sformatf(
                 "write of stream %0d to %s queued behind the held read",
                 WriteStream,
                 rim_tb_line_name(
                     line_addr
                 )
                 ));
      return;
    end
    if (phase >= 2) begin
      watch_blocking();
    end
    if (phase == 3) begin
      super.advance();
    end
  endfunction

  virtual function void check_end();
    rim_tb_piece held_piece;
    rim_tb_piece write_piece;
    expect_true(held.answered && write.answered, "the read or the write was not answered");
    expect_true(last_beat_cycle != 0, "the holding write never sent its W beat");
    held_piece = piece_on(held, line_addr);
    if (held_piece == null) begin
      return;
    end
    write_piece = write.pieces[0];
    expect_after_hold(piece_on(held, first_line), "the first piece of the held read");

    // Check that the case was reached
    expect_true(write_piece.requested && write_piece.request_cycle < held_piece.request_cycle,
                $sformatf(
                "the write requested the line at %0d, not before the held read at %0d, so it did not pass",
                write_piece.request_cycle,
                held_piece.request_cycle
                ));
    expect_true(env.refm.passed_reads == 1, $sformatf(
                "the reference model moved the write ahead of %0d reads, not the one held read",
                env.refm.passed_reads
                ));

    // Check that the passed read returned the write's bytes
    expect_true(held_piece.read_data_valid && held_piece.read_data == write_piece.data, $sformatf(
                "the held read did not return the bytes of the write that passed it on %s",
                rim_tb_line_name(
                    line_addr
                )
                ));
    expect_true(write_piece.data != rim_tb_initial_line(line_addr),
                "the write leaves the line as it was, so the read cannot show the order");
    rim_tb_log::info($sformatf(
                     {
                       "hold ended at %0d, write requested at %0d and answered at %0d, ",
                       "held read requested the line at %0d and was answered at %0d"
                     },
                     last_beat_cycle,
                     write_piece.request_cycle,
                     write.answer_cycle,
                     held_piece.request_cycle,
                     held.answer_cycle
                     ));
  endfunction
endclass

// Selection of the held read tests by name
class rim_tb_held_read_factory;
  static function rim_tb_test create(rim_tb_env env);
    case (env.cfg.test_name)
      "test_held_read_same_id_passed": begin
        test_held_read_same_id_passed t = new(env, 1'b0);
        return t;
      end
      "test_held_read_behind_write_passed": begin
        test_held_read_same_id_passed t = new(env, 1'b1);
        return t;
      end
      "test_write_passes_held_read": begin
        test_write_passes_held_read t = new(env);
        return t;
      end
      default: return rim_tb_shared_factory::create(env);
    endcase
  endfunction
endclass
