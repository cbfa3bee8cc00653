// Line buffer ECC tests

// Where the flipped word is read
typedef enum int {
  ECC_AT_SNOOP,
  ECC_AT_WRITE_BACK,
  ECC_AT_ATOMIC,
  ECC_AT_READ
} rim_tb_ecc_path_e;

// A correctable or uncorrectable error found by one kind of row read
// The test flips one bit, or two, of one stored data word through the
// simulation-only line buffer hook while the row holds a complete line that
// nothing reads, then lets exactly one read of that row find the error. The
// flip goes in as soon as the watched row holds the whole line.
class rim_tb_ecc_test extends rim_tb_error_test;
  localparam int unsigned BadWord = 3;
  localparam int unsigned RowWriteLimit = 100;

  rim_tb_ecc_path_e path;
  bit two_bits;
  line_addr_t line;
  line_addr_t slow_line;
  rim_tb_axi_txn subject;
  rim_tb_axi_txn ahead;
  rim_tb_axi_txn read_back;
  rim_tb_piece piece;
  int tracker;
  cycle_t mark;

  function new(rim_tb_env env, rim_tb_ecc_path_e path, bit two_bits);
    super.new(env);
    this.path = path;
    this.two_bits = two_bits;
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_rready = 100;
    cfg.pct_bready = 100;
    cfg.max_cycles = 20000;
    ras.check_ecc_counts = 1'b1;
  endfunction

  // Give the bridge one REQ credit, so a committed line cannot send WriteBackFull
  virtual function void built();
    if (path == ECC_AT_SNOOP) begin
      env.link.credit_hold[ChReq]  = 1'b1;
      env.link.credit_allow[ChReq] = 1;
    end
  endfunction

  virtual function void start();
    bit [255:0] operand;
    rim_tb_hline slow;
    line = line_on_home(0, 0, 4, 0);
    slow_line = line_on_home(0, 0, 1, 0);
    case (path)
      ECC_AT_WRITE_BACK: begin
        set_latency(line, 200);
        subject = line_write(0, 1, line, 0, '1);
        push(subject);
        next_phase("full-line write waiting for its grant");
      end
      ECC_AT_SNOOP: begin
        subject = line_write(0, 1, line, 0, '1);
        push(subject);
        next_phase("full-line write, WriteBackFull held by REQ credits");
      end
      ECC_AT_ATOMIC: begin
        // The slow head keeps the filled atomic waiting for permission
        set_latency(slow_line, 700);
        set_latency(line, 200);
        for (int w = 0; w < 4; w++) begin
          operand[64*w+:64] = env.rng.next64();
        end
        ahead = line_write(0, 1, slow_line, 0, '1);
        subject = env.axi.make_atomic(0, 9, {line, 6'(8 * BadWord)}, {AtopLoad, 1'b0, 3'd0}, 3, 0,
                                      '0, operand);
        push(ahead);
        push(subject);
        next_phase("AtomicLoad behind a slow head");
      end
      default: begin
        // The slow read keeps the second read of its ID in the row
        slow = env.home.get_line(slow_line);
        slow.read_latency_override = 400;
        ahead = line_read(0, 5, slow_line);
        subject = line_read(0, 5, line);
        env.axi.push_read(ahead);
        env.axi.push_read(subject);
        next_phase("two reads of one ID, the first slow");
      end
    endcase
    piece = subject.pieces[0];
  endfunction

  // Flip the bad word and tell the models what must come out
  function void inject();
    int unsigned bits[$];
    if (two_bits) begin
      bits = '{9, 50};
    end else begin
      bits = '{21};
    end
    rim_tb_lbuf_inject::flip_word(tracker, BadWord, bits);
    if (!two_bits) begin
      ras.event_seen(ERR_ECC_CORRECTED, -1, tracker, '0, 1'b0);
      return;
    end
    if (path == ECC_AT_READ) begin
      piece.ecc_poison[BadWord]  = 1'b1;
      piece.ecc_unknown[BadWord] = 1'b1;
    end else begin
      env.refm.ecc_word_lost(piece, BadWord);
    end
    ras.event_seen(ERR_ECC_UNCORRECTED, 0, tracker, '0, 1'b1);
  endfunction

  // Whether the home has sent the line that the flipped word's read will use
  function bit row_ready(rim_tb_hline ln);
    case (path)
      ECC_AT_SNOOP: return ln.owner_acked;
      ECC_AT_ATOMIC: return ln.grants == 1;
      ECC_AT_READ: return piece.read_data_valid;
      default: return 1'b1;
    endcase
  endfunction

  // Whether the watched row holds that line
  // A full-line write's row is complete with its W piece. An atomic's row
  // and a read's row are complete once the granted or read line is written.
  function bit row_written(rim_tb_hline ln);
    case (path)
      ECC_AT_ATOMIC: return rim_tb_lbuf_inject::row_data_is(ln.grant_data);
      ECC_AT_READ: return rim_tb_lbuf_inject::row_data_is(piece.read_data);
      default: return rim_tb_lbuf_inject::row_holds(piece.data, piece.mask);
    endcase
  endfunction

  // Whether nothing has read the row yet
  function bit row_unread(rim_tb_hline ln);
    case (path)
      ECC_AT_SNOOP: return env.home.write_backs == 0 && ln.snoops == 0;
      ECC_AT_ATOMIC: return !ahead.pieces[0].data_seen;
      ECC_AT_READ: return !ahead.pieces[0].read_data_valid && subject.beats_done == 0;
      default: return ln.grants == 0;
    endcase
  endfunction

  virtual function void advance();
    rim_tb_hline ln;
    ln = env.home.get_line(line);
    case (phase)
      1:
      if (piece.bound) begin
        tracker = tracker_of(subject);
        rim_tb_lbuf_inject::watch_tracker(tracker);
        next_phase($sformatf("request seen at the home, tracker %0d", tracker));
      end
      2:
      if (row_ready(ln)) begin
        mark = env.now;
        next_phase("line sent to the bridge, waiting for its row write");
      end
      3:
      if (!row_written(ln)) begin
        if (env.now > mark + RowWriteLimit) begin
          rim_tb_log::error("test", $sformatf(
                            "row %0d did not hold the line within %0d cycles (%s)",
                            tracker,
                            RowWriteLimit,
                            path.name()
                            ));
          env.finish();
        end
      end else begin
        rim_tb_log::info(
            $sformatf("row %0d complete %0d cycles after the line was sent", tracker, env.now - mark
            ));
        expect_true(row_unread(ln), $sformatf("the row was read before the flip (%s)", path.name()
                    ));
        inject();
        if (path == ECC_AT_SNOOP) begin
          env.home.cpu_request(0, line, 1'b0, 1'b0, env.now + 4);
        end
        next_phase("stored bits flipped");
      end
      4: begin
        if (path == ECC_AT_SNOOP && env.home.data_snoops == 1 && env.link.credit_hold[ChReq]) begin
          env.link.credit_hold[ChReq] = 1'b0;
          rim_tb_log::info("snoop answered, REQ credits released");
        end
        if (subject.answered && (!subject.atomic_returns_data() || subject.r_done) &&
            (path != ECC_AT_SNOOP || !env.link.credit_hold[ChReq])) begin
          if (path != ECC_AT_READ) begin
            read_back = line_read(0, 2, line);
            env.axi.push_read(read_back);
          end
          next_phase("answered, reading the line back");
        end
      end
      5:
      if (settled()) begin
        ras.check(env.apb, "after the row read");
        next_phase("registers read");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    rim_tb_hline  ln;
    line_poison_t expected;
    ln = env.home.get_line(line);
    expected = two_bits ? line_poison_t'(1) << BadWord : '0;
    expect_resp(subject, AXI_RESP_OKAY, "ECC");
    expect_true(rim_tb_lbuf_inject::applied == 1, $sformatf(
                "%0d line buffer flips applied, expected 1", rim_tb_lbuf_inject::applied));
    case (path)
      ECC_AT_SNOOP: begin
        expect_true(ln.supplies == 1 && env.home.write_backs == 0, $sformatf(
                    "%0d snoop supplies and %0d write-backs, expected 1 and 0",
                    ln.supplies,
                    env.home.write_backs
                    ));
      end
      ECC_AT_WRITE_BACK, ECC_AT_ATOMIC: begin
        expect_true(
            ln.supplies == 0 && piece.data_seen, $sformatf(
            "%0d snoop supplies and data seen %0b, expected 0 and 1", ln.supplies, piece.data_seen
            ));
      end
      default: begin
        expect_true(piece.read_data_valid && subject.beats_done == subject.beats(),
                    "the read did not return every beat");
      end
    endcase
    if (path != ECC_AT_READ) begin
      expect_true(ln.poison == expected, $sformatf(
                  "line poison at its home 0x%0h, expected 0x%0h", ln.poison, expected));
      expect_true(read_back != null && read_back.pieces[0].read_poison == expected, $sformatf(
                  "the read back saw poison 0x%0h, expected 0x%0h",
                  (read_back != null) ? read_back.pieces[0].read_poison : '0,
                  expected
                  ));
    end
    rim_tb_log::info($sformatf(
                     "ECC: %s error in word %0d of tracker row %0d found by the %s read",
                     two_bits ? "uncorrectable" : "correctable",
                     BadWord,
                     tracker,
                     path.name()
                     ));
  endfunction
endclass

class rim_tb_ecc_factory;
  static function rim_tb_test create(rim_tb_env env);
    rim_tb_ecc_test t;
    case (env.cfg.test_name)
      "test_ecc_snoop_corrected": t = new(env, ECC_AT_SNOOP, 1'b0);
      "test_ecc_snoop_uncorrectable": t = new(env, ECC_AT_SNOOP, 1'b1);
      "test_ecc_writeback_corrected": t = new(env, ECC_AT_WRITE_BACK, 1'b0);
      "test_ecc_writeback_uncorrectable": t = new(env, ECC_AT_WRITE_BACK, 1'b1);
      "test_ecc_atomic_corrected": t = new(env, ECC_AT_ATOMIC, 1'b0);
      "test_ecc_atomic_uncorrectable": t = new(env, ECC_AT_ATOMIC, 1'b1);
      "test_ecc_read_corrected": t = new(env, ECC_AT_READ, 1'b0);
      "test_ecc_read_uncorrectable": t = new(env, ECC_AT_READ, 1'b1);
      default: return rim_tb_ecc_rows_factory::create(env);
    endcase
    return t;
  endfunction
endclass
