// Line buffer ECC tests on the byte mask and poison words

// Which field is flipped and which read finds it
typedef enum int {
  FIELD_MASK_BY_WRITE_PTL_CORRECTED,
  FIELD_MASK_BY_WRITE_PTL_UNCORRECTABLE,
  FIELD_POISON_BY_FILL_CORRECTED,
  FIELD_POISON_BY_FILL_UNCORRECTABLE
} rim_tb_ecc_field_case_e;

// One error in the byte mask or poison word of a partial write's row
// The mask cases flip the row of a write that escalates after four losses,
// once the last loss is seen, so the WritePtl data read finds the error. The
// poison cases flip the row of a partial write before its grant, so its fill
// finds the error. Each case reads the line back and checks the registers.
class rim_tb_ecc_field_test extends rim_tb_error_test;
  localparam int unsigned GrantLatency = 200;
  localparam int unsigned SlowHeadLatency = 1500;
  localparam int unsigned RowWriteLimit = 100;
  localparam int unsigned EscalationLimit = 1200;
  localparam int unsigned PoisonedWord = 1;

  rim_tb_ecc_field_case_e kind;
  line_addr_t line;
  line_addr_t slow_line;
  rim_tb_axi_txn write;
  rim_tb_axi_txn read_back;
  rim_tb_piece piece;
  int tracker;
  cycle_t bound_at;
  line_poison_t expected_line_poison;
  line_poison_t expected_ptl_poison;
  bit uncorrectable;

  function new(rim_tb_env env, rim_tb_ecc_field_case_e kind);
    super.new(env);
    this.kind = kind;
    uncorrectable = kind inside {
        FIELD_MASK_BY_WRITE_PTL_UNCORRECTABLE, FIELD_POISON_BY_FILL_UNCORRECTABLE};
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_rready = 100;
    cfg.pct_bready = 100;
    cfg.max_cycles = 20000;
    ras.check_ecc_counts = 1'b1;
  endfunction

  function bit is_write_ptl_case();
    return kind inside {FIELD_MASK_BY_WRITE_PTL_CORRECTED, FIELD_MASK_BY_WRITE_PTL_UNCORRECTABLE};
  endfunction

  // Byte mask of the partial write
  // Words 0 and 1 whole and the low half of word 2, so word 1 keeps its W
  // poison at every fill and words 3 to 7 come from the home.
  function line_mask_t partial_mask();
    line_mask_t mask;
    mask = '0;
    for (int b = 0; b < 20; b++) mask[b] = 1'b1;
    return mask;
  endfunction

  virtual function void start();
    rim_tb_hline ln;
    line = line_on_home(0, 0, 4, 0);
    slow_line = line_on_home(0, 0, 1, 0);
    write = line_write(0, 1, line, 0, partial_mask());
    foreach (write.wuser[i]) begin
      write.wuser[i] = '0;
    end

    // Poison one whole word on W, so the poison word holds a set bit
    write.wuser[PoisonedWord/BeatWords][PoisonedWord%BeatWords] = 1'b1;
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
    next_phase("partial write waiting for its grant");
  endfunction

  // Flip the field and give the models what must come out
  function void inject();
    int unsigned positions[$];
    string what;
    rim_tb_line ref_line;
    case (kind)
      FIELD_MASK_BY_WRITE_PTL_CORRECTED: begin
        positions = '{LbufMaskBase + 3};
        what = "byte mask bit of byte 3";
      end
      FIELD_MASK_BY_WRITE_PTL_UNCORRECTABLE: begin
        // Bytes 3 and 40, one that the piece writes and one that it does not
        positions = '{LbufMaskBase + 3, LbufMaskBase + 40};
        what = "byte mask bits of bytes 3 and 40";
        piece.ecc_mask_lost = 1'b1;
        for (int unsigned w = 0; w < WordsPerLine; w++) begin
          env.refm.ecc_word_lost(piece, w);
        end
        expected_ptl_poison  = '1;
        expected_line_poison = '1;
      end
      FIELD_POISON_BY_FILL_CORRECTED: begin
        positions = '{LbufWritePoisonBase + PoisonedWord};
        what = $sformatf("W-poison bit of word %0d", PoisonedWord);
      end
      default: begin
        positions = '{LbufWritePoisonBase + PoisonedWord, LbufLinePoisonBase + 6};
        what = $sformatf("W-poison bit of word %0d and line poison bit of word 6", PoisonedWord);

        // Expect every word poisoned and the data intact
        piece.ecc_poison = '1;
        ref_line = env.refm.get_line(line);
        ref_line.ver_poison[piece.version] = '1;
        expected_line_poison = '1;
      end
    endcase
    rim_tb_lbuf_inject::flip_row_bits(tracker, positions, what);

    // Log the tracker, with a zero stream and address
    if (uncorrectable) begin
      ras.event_seen(ERR_ECC_UNCORRECTED, 0, tracker, '0, 1'b1);
    end else begin
      ras.event_seen(ERR_ECC_CORRECTED, -1, tracker, '0, 1'b0);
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
    expect_resp(write, AXI_RESP_OKAY, "ECC field");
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
                     "ECC field: %s in tracker row %0d, %s expected",
                     kind.name(),
                     tracker,
                     uncorrectable ? "one uncorrectable event" : "one corrected event"
                     ));
  endfunction
endclass

class rim_tb_ecc_fields_factory;
  static function rim_tb_test create(rim_tb_env env);
    rim_tb_ecc_field_test t;
    case (env.cfg.test_name)
      "test_ecc_write_ptl_mask_corrected": t = new(env, FIELD_MASK_BY_WRITE_PTL_CORRECTED);
      "test_ecc_write_ptl_mask_uncorrectable": t = new(env, FIELD_MASK_BY_WRITE_PTL_UNCORRECTABLE);
      "test_ecc_fill_poison_corrected": t = new(env, FIELD_POISON_BY_FILL_CORRECTED);
      "test_ecc_fill_poison_uncorrectable": t = new(env, FIELD_POISON_BY_FILL_UNCORRECTABLE);
      default: return rim_tb_ecc_banks_factory::create(env);
    endcase
    return t;
  endfunction
endclass
