// Line buffer ECC tests on fills, masks, poison words and WritePtl data

// Which stored bits are flipped and which read finds them
typedef enum int {
  ROW_FILL_DATA_CORRECTED,
  ROW_MASK_CORRECTED,
  ROW_MASK_UNCORRECTABLE,
  ROW_POISON_CORRECTED,
  ROW_POISON_UNCORRECTABLE,
  ROW_TWO_WORDS_CORRECTED,
  ROW_TWO_WORDS_UNCORRECTABLE,
  ROW_WRITE_PTL_SENT_WORD,
  ROW_WRITE_PTL_UNSENT_WORD
} rim_tb_ecc_row_case_e;

// One error in a stored row, found by exactly one read
// The flip lands once the row holds the W piece and before the read that
// must find it: the fill of a partial write, the WriteBack data read of a
// full-line write, or the WritePtl data read of an escalated write. The
// expected data, poison, log and counters follow the errors in the row in
// the line buffer chapter. One read is counted once for each kind of error
// it finds, so errors in several words count once and log once, with no
// overflow. A corrected error is counted and never logged.
class rim_tb_ecc_row_test extends rim_tb_error_test;
  localparam int unsigned GrantLatency = 200;
  localparam int unsigned SlowHeadLatency = 1500;
  localparam int unsigned RowWriteLimit = 100;
  localparam int unsigned EscalationLimit = 1200;
  localparam int unsigned PartWord = 2;
  localparam int unsigned SentWord = 1;
  localparam int unsigned UnsentWord = 5;
  localparam int unsigned PoisonedWord = 5;

  rim_tb_ecc_row_case_e kind;
  line_addr_t line;
  line_addr_t slow_line;
  rim_tb_axi_txn write;
  rim_tb_axi_txn read_back;
  rim_tb_piece piece;
  int tracker;
  cycle_t bound_at;
  line_poison_t expected_line_poison;
  line_poison_t expected_ptl_poison;
  int unsigned expected_corrected;
  int unsigned expected_uncorrected;

  function new(rim_tb_env env, rim_tb_ecc_row_case_e kind);
    super.new(env);
    this.kind = kind;
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_rready = 100;
    cfg.pct_bready = 100;
    cfg.max_cycles = 20000;
    ras.check_ecc_counts = 1'b1;
  endfunction

  function bit is_fill_case();
    return kind inside {ROW_FILL_DATA_CORRECTED, ROW_MASK_CORRECTED, ROW_MASK_UNCORRECTABLE};
  endfunction

  function bit is_write_ptl_case();
    return kind inside {ROW_WRITE_PTL_SENT_WORD, ROW_WRITE_PTL_UNSENT_WORD};
  endfunction

  // Byte mask of the partial writes
  // Words 0 and 1 whole and the low half of word 2 for a fill. Words 0 and 3
  // whole and word 1 in part for a WritePtl, so word 5 is never sent.
  function line_mask_t partial_mask();
    line_mask_t mask;
    mask = '0;
    if (is_write_ptl_case()) begin
      for (int b = 0; b < 12; b++) mask[b] = 1'b1;
      for (int b = 24; b < 32; b++) mask[b] = 1'b1;
    end else begin
      for (int b = 0; b < 8 * PartWord + 4; b++) mask[b] = 1'b1;
    end
    return mask;
  endfunction

  virtual function void start();
    rim_tb_hline ln;
    line_mask_t  mask;
    line = line_on_home(0, 0, 4, 0);
    slow_line = line_on_home(0, 0, 1, 0);
    mask = (is_fill_case() || is_write_ptl_case()) ? partial_mask() : '1;
    write = line_write(0, 1, line, 0, mask);
    foreach (write.wuser[i]) begin
      write.wuser[i] = '0;
    end

    // Give the poison word a set bit to keep and a clear bit to flip
    if (kind inside {ROW_POISON_CORRECTED, ROW_POISON_UNCORRECTABLE}) begin
      write.wuser[PoisonedWord/BeatWords][PoisonedWord%BeatWords] = 1'b1;
    end
    write.build_pieces();
    piece = write.pieces[0];
    expected_line_poison = piece.wpoison;
    expected_ptl_poison = piece.wpoison;

    // Escalate the WritePtl cases behind a slow head
    if (is_write_ptl_case()) begin
      set_latency(slow_line, SlowHeadLatency);
      ln = env.home.get_line(line);
      ln.snoop_on_ack = LossEscalateCount;
      ln.snoop_on_ack_delay = 3;
      push(line_write(0, 1, slow_line, 0, '1));
      push(write);
      next_phase("a partial write snooped at every grant behind a slow head");
      return;
    end
    set_latency(line, GrantLatency);
    push(write);
    next_phase($sformatf("%s write waiting for its grant", mask == '1 ? "full-line" : "partial"));
  endfunction

  // Stored positions of one data bit and of two data bits of a word
  function int unsigned data_bit(int unsigned word, int unsigned bit_index);
    return word * CodeWidth + bit_index;
  endfunction

  // Record a poison word lost to an uncorrectable error
  // Every W-poison and line poison bit of the row is set, and the data words
  // stay readable, so only the poison of the piece's version changes.
  function void poison_word_lost();
    rim_tb_line ref_line;
    piece.ecc_poison = '1;
    ref_line = env.refm.get_line(line);
    ref_line.ver_poison[piece.version] = '1;
  endfunction

  // Flip the row and give the models what must come out
  function void inject();
    int unsigned positions[$];
    string what;
    case (kind)
      ROW_FILL_DATA_CORRECTED: begin
        // Byte 17 is the piece's, so the fill must merge the corrected byte
        positions = '{data_bit(PartWord, 11)};
        what = "one data bit under the byte mask";
        expected_corrected = 1;
      end
      ROW_MASK_CORRECTED: begin
        positions = '{LbufMaskBase + 3};
        what = "byte mask bit of byte 3";
        expected_corrected = 1;
      end
      ROW_MASK_UNCORRECTABLE: begin
        positions = '{LbufMaskBase + 3, LbufMaskBase + 40};
        what = "byte mask bits of bytes 3 and 40";
        for (int unsigned w = 0; w < WordsPerLine; w++) begin
          env.refm.ecc_word_lost(piece, w);
        end
        expected_line_poison = '1;
        expected_uncorrected = 1;
      end
      ROW_POISON_CORRECTED: begin
        positions = '{LbufLinePoisonBase + 2};
        what = "line poison bit of word 2";
        expected_corrected = 1;
      end
      ROW_POISON_UNCORRECTABLE: begin
        positions = '{LbufLinePoisonBase + 2, LbufPoisonCheckBase + 3};
        what = "line poison bit of word 2 and a poison check bit";
        poison_word_lost();
        expected_line_poison = '1;
        expected_uncorrected = 1;
      end
      ROW_TWO_WORDS_CORRECTED: begin
        positions = '{data_bit(1, 7), data_bit(5, 60)};
        what = "one bit in each of words 1 and 5";
        expected_corrected = 1;
      end
      ROW_TWO_WORDS_UNCORRECTABLE: begin
        positions = '{
            data_bit(1, 7),
            data_bit(1, 33),
            data_bit(5, 2),
            data_bit(5, 66),
            data_bit(6, 20)
        };
        what = "two bits in each of words 1 and 5, one bit in word 6";
        env.refm.ecc_word_lost(piece, 1);
        env.refm.ecc_word_lost(piece, 5);
        expected_line_poison = expected_line_poison | 8'b0010_0010;
        expected_corrected   = 1;
        expected_uncorrected = 1;
      end
      ROW_WRITE_PTL_SENT_WORD: begin
        positions = '{data_bit(SentWord, 5), data_bit(SentWord, 41)};
        what = $sformatf("two bits of word %0d, which the byte mask sends in part", SentWord);
        env.refm.ecc_word_lost(piece, SentWord);
        expected_ptl_poison[SentWord] = 1'b1;
        expected_line_poison[SentWord] = 1'b1;
        expected_uncorrected = 1;
      end
      default: begin
        positions = '{data_bit(UnsentWord, 5), data_bit(UnsentWord, 41)};
        what = $sformatf("two bits of word %0d, which the byte mask does not send", UnsentWord);
        expected_uncorrected = 1;
      end
    endcase
    rim_tb_lbuf_inject::flip_row_bits(tracker, positions, what);
    if (expected_corrected != 0) begin
      ras.event_seen(ERR_ECC_CORRECTED, -1, tracker, '0, 1'b0);
    end
    // Log the tracker, with a zero stream and address
    if (expected_uncorrected != 0) begin
      ras.event_seen(ERR_ECC_UNCORRECTED, 0, tracker, '0, 1'b1);
    end
  endfunction

  virtual function void advance();
    rim_tb_hline ln;
    ln = env.home.get_line(line);
    case (phase)
      1:
      if (piece.bound) begin
        tracker  = tracker_of(write);
        bound_at = env.now;
        rim_tb_lbuf_inject::watch_tracker(tracker);
        next_phase($sformatf("request seen at the home, tracker %0d, watching its row", tracker));
      end
      2:
      if (is_write_ptl_case()) begin
        if (ln.releases == LossEscalateCount) begin
          expect_true(ln.write_ptls_seen == 0,
                      "the WritePtl left before the last loss, so its data read missed the flip");
          inject();
          next_phase("fourth loss seen, row flipped before the WritePtl data read");
        end else if (env.now > bound_at + EscalationLimit) begin
          rim_tb_log::error("test", $sformatf(
                            "%0d losses within %0d cycles, expected %0d",
                            ln.releases,
                            EscalationLimit,
                            LossEscalateCount
                            ));
          env.finish();
        end
      end else if (rim_tb_lbuf_inject::row_holds(piece.data, piece.mask)) begin
        expect_true(ln.grants == 0, "the line was granted before the flip");
        inject();
        next_phase($sformatf(
                   "row holds the W piece %0d cycles after the request, flipped", env.now - bound_at
                   ));
      end else if (env.now > bound_at + RowWriteLimit) begin
        rim_tb_log::error("test", $sformatf(
                          "row %0d never held the W piece within %0d cycles of the request",
                          tracker,
                          RowWriteLimit
                          ));
        env.finish();
      end
      3:
      if (write.answered) begin
        read_back = line_read(0, 2, line);
        env.axi.push_read(read_back);
        next_phase("answered, reading the line back");
      end
      4:
      if (settled()) begin
        ras.check(env.apb, "after the row read");
        next_phase("registers read");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    rim_tb_hline ln;
    ln = env.home.get_line(line);
    expect_resp(write, AXI_RESP_OKAY, "ECC row");
    expect_true(rim_tb_lbuf_inject::applied == 1, $sformatf(
                "%0d line buffer flips applied, expected 1", rim_tb_lbuf_inject::applied));
    expect_true(piece.data_seen, "the written line never reached its home");
    if (is_write_ptl_case()) begin
      expect_true(ln.releases == LossEscalateCount && ln.write_ptls_seen == 1, $sformatf(
                  "%0d losses and %0d WritePtl, expected %0d and 1",
                  ln.releases,
                  ln.write_ptls_seen,
                  LossEscalateCount
                  ));
      expect_true(
          ln.write_ptl_poison == expected_ptl_poison, $sformatf(
          "WritePtl data poison 0x%0h, expected 0x%0h", ln.write_ptl_poison, expected_ptl_poison));
    end else begin
      expect_true(ln.grants == 1 && ln.releases == 0 && env.home.write_backs == 1, $sformatf(
                  "%0d grants, %0d losses and %0d write-backs, expected 1, 0 and 1",
                  ln.grants,
                  ln.releases,
                  env.home.write_backs
                  ));
    end
    expect_true(ln.poison == expected_line_poison, $sformatf(
                "line poison at its home 0x%0h, expected 0x%0h", ln.poison, expected_line_poison));
    expect_true(read_back != null && read_back.pieces[0].read_poison == expected_line_poison,
                $sformatf(
                "the read back saw poison 0x%0h, expected 0x%0h",
                (read_back != null) ? read_back.pieces[0].read_poison : '0,
                expected_line_poison
                ));
    rim_tb_log::info($sformatf(
                     "ECC row: %s in tracker row %0d, %0d corrected and %0d uncorrectable row reads expected",
                     kind.name(),
                     tracker,
                     expected_corrected,
                     expected_uncorrected
                     ));
  endfunction
endclass

class rim_tb_ecc_rows_factory;
  static function rim_tb_test create(rim_tb_env env);
    rim_tb_ecc_row_test t;
    case (env.cfg.test_name)
      "test_ecc_fill_corrected": t = new(env, ROW_FILL_DATA_CORRECTED);
      "test_ecc_mask_corrected": t = new(env, ROW_MASK_CORRECTED);
      "test_ecc_mask_uncorrectable": t = new(env, ROW_MASK_UNCORRECTABLE);
      "test_ecc_poison_corrected": t = new(env, ROW_POISON_CORRECTED);
      "test_ecc_poison_uncorrectable": t = new(env, ROW_POISON_UNCORRECTABLE);
      "test_ecc_two_words_corrected": t = new(env, ROW_TWO_WORDS_CORRECTED);
      "test_ecc_two_words_uncorrectable": t = new(env, ROW_TWO_WORDS_UNCORRECTABLE);
      "test_ecc_write_ptl_uncorrectable": t = new(env, ROW_WRITE_PTL_SENT_WORD);
      "test_ecc_write_ptl_unsent_word": t = new(env, ROW_WRITE_PTL_UNSENT_WORD);
      default: return rim_tb_ecc_fields_factory::create(env);
    endcase
    return t;
  endfunction
endclass
