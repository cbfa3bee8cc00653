// Line buffer ECC tests on errors found by both banks in one cycle

// Errors found in one cycle by reads of the two banks of the Large build
// A few full-line writes and a run of partial writes, all relaxed, take
// consecutive trackers. Each later partial write has a grant latency
// shorter by about the spacing of their requests, so the fills are due
// together, the DAT channel delivers them back to back and they read the two
// banks in turn, one row per cycle. Every row gets one flipped word before
// its grant. The full-line writes are granted earlier, and their
// WriteBack data reads come while the fills are still reading. A write-back read then either
// meets the other bank's fill or delays a fill of its own bank into the
// cycle of the next fill, so both banks find an error in one cycle. Each
// row is read once with its error, since a fill rewrites its row with fresh
// check bits. The rule under test is that every row read that finds an error
// is counted once, also when the other bank finds one in the same cycle, that
// an uncorrectable one waits in its bank's queue for the log, and that every
// logged event after the first sets RegErrorOverflow.
class rim_tb_ecc_banks_test extends rim_tb_error_test;
  localparam int unsigned FullWrites = 3;
  localparam int unsigned PartialWrites = 12;
  localparam int unsigned Writes = FullWrites + PartialWrites;
  localparam int unsigned FullLatency = 150;
  localparam int unsigned PartialLatency = 188;
  localparam int unsigned IntakeSpacing = 3;
  localparam int unsigned RowWriteLimit = 100;
  localparam int unsigned FullBadWord = 3;
  localparam int unsigned PartialBadWord = 0;

  bit uncorrectable;
  line_addr_t lines[Writes];
  rim_tb_axi_txn writes[Writes];
  rim_tb_axi_txn read_backs[Writes];
  int trackers[Writes];
  line_poison_t expected_poison[Writes];
  int unsigned flipped;
  bit watch_settling;
  cycle_t bound_at;
  int unsigned found_reads[NumBanks];
  int unsigned both_banks_cycles;
  rim_tb_apb_op first_error_read;

  function new(rim_tb_env env, bit uncorrectable);
    super.new(env);
    this.uncorrectable = uncorrectable;
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_rready = 100;
    cfg.pct_bready = 100;
    cfg.max_cycles = 20000;
    ras.check_ecc_counts = 1'b1;
  endfunction

  function bit is_full(int unsigned index);
    return index < FullWrites;
  endfunction

  // Words 0 and 1 whole and the low half of word 2
  function line_mask_t partial_mask();
    line_mask_t mask;
    mask = '0;
    for (int b = 0; b < 20; b++) mask[b] = 1'b1;
    return mask;
  endfunction

  virtual function void start();
    addr_t base;
    if (NumBanks < 2) begin
      rim_tb_log::error("test", "this test needs the two line buffer banks of the Large build");
      env.finish();
      return;
    end

    // Full-line writes on page 0 and partial writes on page 1 of stream 0
    for (int unsigned i = 0; i < Writes; i++) begin
      base = env.axi.page_addr(0, is_full(i) ? 0 : 1);
      lines[i] = base[AddrWidth-1:LineOffsetWidth] + line_addr_t'(is_full(i) ? i : i - FullWrites);
      if (is_full(i)) begin
        set_latency(lines[i], FullLatency);
      end else begin
        set_latency(lines[i], PartialLatency - IntakeSpacing * (i - FullWrites));
      end
      writes[i] = line_write(0, 1, lines[i], 1, is_full(i) ? '1 : partial_mask());
      foreach (writes[i].wuser[w]) begin
        writes[i].wuser[w] = '0;
      end
      writes[i].build_pieces();
      expected_poison[i] = '0;
      push(writes[i]);
    end
    next_phase($sformatf(
               "%0d full-line and %0d partial relaxed writes waiting for their grants",
               FullWrites,
               PartialWrites
               ));
  endfunction

  // Flip one word of a row and give the models what must come out
  // A full-line write's flip is found by its WriteBack data read, and a
  // partial write's by its fill, in a word that the byte mask covers.
  function void inject(int unsigned index);
    int unsigned word;
    int unsigned bits [$];
    word = is_full(index) ? FullBadWord : PartialBadWord;
    bits = uncorrectable ? '{9, 50} : '{21};
    rim_tb_lbuf_inject::flip_word(trackers[index], word, bits);
    if (!uncorrectable) begin
      ras.event_seen(ERR_ECC_CORRECTED, -1, trackers[index], '0, 1'b0);
      return;
    end
    env.refm.ecc_word_lost(writes[index].pieces[0], word);
    expected_poison[index][word] = 1'b1;

    // Leave the tracker to the check after the run, since either bank may log first
    ras.event_seen(ERR_ECC_UNCORRECTED, 0, -1, '0, 1'b1);
  endfunction

  // Watch the next row, or flip the watched one once it holds its W piece
  function void flip_next();
    rim_tb_piece piece;
    if (watch_settling) begin
      watch_settling = 1'b0;
      return;
    end
    piece = writes[flipped].pieces[0];
    if (rim_tb_lbuf_inject::row_holds(piece.data, piece.mask)) begin
      expect_true(env.home.get_line(lines[flipped]).grants == 0, $sformatf(
                  "line %0d was granted before its row was flipped", flipped));
      inject(flipped);
      flipped++;
      if (flipped < Writes) begin
        rim_tb_lbuf_inject::watch_tracker(trackers[flipped]);
        watch_settling = 1'b1;
      end
    end else if (env.now > bound_at + RowWriteLimit) begin
      rim_tb_log::error("test", $sformatf(
                        "row %0d never held its W piece within %0d cycles of the requests",
                        trackers[flipped],
                        RowWriteLimit
                        ));
      env.finish();
    end
  endfunction

  // Count the bank reads that find errors
  function void watch_banks();
    bit [NumBanks-1:0] found;
    found = uncorrectable ? rim_tb_lbuf_inject::read_uncorrectable :
        rim_tb_lbuf_inject::read_corrected;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (found[bank]) begin
        found_reads[bank]++;
        rim_tb_log::info($sformatf("bank %0d read found an error", bank));
      end
    end
    if (&found) begin
      both_banks_cycles++;
      rim_tb_log::info("both banks found an error in this cycle");
    end
  endfunction

  function bit all_bound();
    foreach (writes[i]) begin
      if (!writes[i].pieces[0].bound) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function bit all_answered();
    foreach (writes[i]) begin
      if (!writes[i].answered) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  virtual function void advance();
    if (phase >= 2) begin
      watch_banks();
    end
    case (phase)
      1:
      if (all_bound()) begin
        foreach (writes[i]) begin
          string what;
          what = is_full(i) ? "full-line" : "partial";
          trackers[i] = tracker_of(writes[i]);
          rim_tb_log::info(
              $sformatf(
              "%s write %0d in tracker %0d, bank %0d", what, i, trackers[i], trackers[i] % NumBanks
              ));
        end
        bound_at = env.now;
        rim_tb_lbuf_inject::watch_tracker(trackers[0]);
        watch_settling = 1'b1;
        next_phase("every request seen at its home, flipping the rows");
      end
      2: begin
        flip_next();
        if (flipped == Writes) begin
          next_phase("every row flipped, waiting for the reads");
        end
      end
      3:
      if (all_answered()) begin
        foreach (lines[i]) begin
          read_backs[i] = line_read(0, 2, lines[i]);
          env.axi.push_read(read_backs[i]);
        end
        next_phase("every write answered, reading the lines back");
      end
      4:
      if (settled()) begin
        ras.check(env.apb, "after the bank reads");
        first_error_read = env.apb.read(RegFirstError, "RegFirstError tracker");
        next_phase("registers read");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    rim_tb_hline ln;
    int unsigned logged_tracker;
    bit tracker_known;
    foreach (writes[i]) begin
      ln = env.home.get_line(lines[i]);
      expect_resp(writes[i], AXI_RESP_OKAY, $sformatf("ECC banks write %0d", i));
      expect_true(
          ln.poison == expected_poison[i], $sformatf(
          "line %0d poison at its home 0x%0h, expected 0x%0h", i, ln.poison, expected_poison[i]));
      expect_true(
          read_backs[i] != null && read_backs[i].pieces[0].read_poison == expected_poison[i],
          $sformatf(
          "line %0d read back with poison 0x%0h, expected 0x%0h",
          i,
          (read_backs[i] != null) ? read_backs[i].pieces[0].read_poison : '0,
          expected_poison[i]
          ));
    end
    expect_true(rim_tb_lbuf_inject::applied == Writes, $sformatf(
                "%0d line buffer flips applied, expected %0d", rim_tb_lbuf_inject::applied, Writes
                ));
    expect_true(found_reads.sum() == Writes, $sformatf(
                "%0d bank reads found errors, expected %0d", found_reads.sum(), Writes));
    expect_true(both_banks_cycles > 0, "no cycle had errors found by both banks");

    // The log holds one of the flipped trackers
    if (uncorrectable) begin
      expect_true(first_error_read != null && first_error_read.done,
                  "RegFirstError was not read back");
      if (first_error_read != null && first_error_read.done) begin
        logged_tracker = first_error_read.rdata[15:8];
        tracker_known  = 1'b0;
        foreach (trackers[i]) begin
          tracker_known |= (trackers[i] == int'(logged_tracker));
        end
        expect_true(tracker_known, $sformatf(
                    "RegFirstError logs tracker %0d, not one of the flipped rows", logged_tracker));
      end
    end
    rim_tb_log::info($sformatf(
                     "ECC banks: %0d %s rows, %0d reads found them, %0d cycles with both banks",
                     Writes,
                     uncorrectable ? "uncorrectable" : "correctable",
                     found_reads.sum(),
                     both_banks_cycles
                     ));
  endfunction
endclass

class rim_tb_ecc_banks_factory;
  static function rim_tb_test create(rim_tb_env env);
    rim_tb_ecc_banks_test t;
    case (env.cfg.test_name)
      "test_ecc_two_banks_corrected": t = new(env, 1'b0);
      "test_ecc_two_banks_uncorrectable": t = new(env, 1'b1);
      default: return rim_tb_ecc_stuck_factory::create(env);
    endcase
    return t;
  endfunction
endclass
