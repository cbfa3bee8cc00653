// Line buffer ECC tests on a read meeting a read of the other bank

// A SnpRespData, atomic ALU or R data read meeting a fill of the other bank
// The named read's row is set up as in the single-read ECC tests. Partial
// writes of stream 1 wait behind a stream head whose grant is held, so their
// fills read their rows and nothing else reads them. Once the named read's
// row holds its line, the homes let the fills of the partial writes in the
// other bank go one per cycle, and when the first of those fills reads its
// row the test starts the named read. The testbench hook flips the named
// row and the other bank's row only at an edge where both banks read, one
// of them with one bit and the other with two. The test fails unless that
// edge came and the banks reported a corrected error and an uncorrectable
// one in the same cycle. The expected counts, log, poison and data come from
// the hook's record of the two reads, never from the design.
class rim_tb_ecc_pairs_test extends rim_tb_error_test;
  localparam int unsigned Partials = IsLarge ? 80 : 24;
  localparam int unsigned MinimumPartners = Partials / 4;
  localparam int unsigned PartialLatency = 10;
  localparam int unsigned DueSlack = 20;
  localparam int unsigned SnoopLatency = 300;
  localparam int unsigned TargetWord = 3;
  localparam int unsigned OtherWord = 1;
  localparam int unsigned BindLimit = 1000;
  localparam int unsigned RowWriteLimit = 600;
  localparam int unsigned FillLimit = 200;
  localparam int unsigned MeetLimit = 400;
  localparam int unsigned ReportLimit = 8;
  localparam int unsigned PartialStream = 1;

  rim_tb_ecc_path_e path;
  bit target_uncorrectable;

  // Named read and the transaction it waits behind
  line_addr_t line;
  line_addr_t ahead_line;
  rim_tb_axi_txn subject;
  rim_tb_axi_txn ahead;
  rim_tb_piece piece;
  int tracker;
  int unsigned target_bank;

  // Partial writes and the head of their stream
  line_addr_t head_line;
  rim_tb_axi_txn head;
  rim_tb_axi_txn partials[Partials];
  rim_tb_piece partners[$];
  rim_tb_piece by_tracker[int unsigned];
  int unsigned released;
  cycle_t due_at;

  // Outcome of the pair read
  rim_tb_lbuf_read target_read;
  rim_tb_lbuf_read other_read;
  rim_tb_piece other_piece;
  line_poison_t expected_poison[line_addr_t];
  rim_tb_axi_txn read_backs[$];
  cycle_t fill_seen_at;
  cycle_t met_at;
  bit met;

  // Bank reports of the errors found
  int unsigned corrected_found[NumBanks];
  int unsigned uncorrectable_found[NumBanks];
  int unsigned mixed_cycles;
  int unsigned reports;
  bit watching;

  cycle_t mark;

  function new(rim_tb_env env, rim_tb_ecc_path_e path, bit target_uncorrectable);
    super.new(env);
    this.path = path;
    this.target_uncorrectable = target_uncorrectable;
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_rready = 100;
    cfg.pct_bready = 100;
    cfg.aw_gap_max = 0;
    cfg.ar_gap_max = 0;
    cfg.w_lag_max = 0;
    cfg.pct_w_bubble = 0;
    cfg.max_outstanding_writes = 256;
    cfg.max_cycles = 30000;
    ras.check_ecc_counts = 1'b1;
  endfunction

  // Give the bridge only the REQ credits of its requests
  // A committed line then cannot send its WriteBackFull, so the snoop finds
  // it committed and answers with SnpRespData.
  virtual function void built();
    if (path == ECC_AT_SNOOP) begin
      env.link.credit_hold[ChReq]  = 1'b1;
      env.link.credit_allow[ChReq] = Partials + 2;
    end
  endfunction

  // Words 0 and 1 whole and the low half of word 2
  function line_mask_t partial_mask();
    line_mask_t mask;
    mask = '0;
    for (int b = 0; b < 20; b++) mask[b] = 1'b1;
    return mask;
  endfunction

  // Start the named read's set-up
  function void start_subject();
    bit [255:0] operand;
    rim_tb_hline slow;
    line = line_on_home(0, 0, 4, 0);
    ahead_line = line_on_home(0, 0, 1, 0);
    case (path)
      ECC_AT_SNOOP: begin
        set_latency(line, SnoopLatency);
        subject = line_write(0, 1, line, 0, '1);
        push(subject);
      end
      ECC_AT_ATOMIC: begin
        // The held head keeps the filled atomic waiting for permission
        slow = env.home.get_line(ahead_line);
        slow.hold_grant = 1'b1;
        for (int w = 0; w < 4; w++) begin
          operand[64*w+:64] = env.rng.next64();
        end
        ahead = line_write(0, 1, ahead_line, 0, '1);
        subject = env.axi.make_atomic(0, 9, {line, 6'(8 * TargetWord)}, {AtopLoad, 1'b0, 3'd0}, 3,
                                      0, '0, operand);
        push(ahead);
        push(subject);
      end
      default: begin
        // The held read keeps the second read of its ID in the row
        slow = env.home.get_line(ahead_line);
        slow.hold_read = 1'b1;
        ahead = line_read(0, 5, ahead_line);
        subject = line_read(0, 5, line);
        env.axi.push_read(ahead);
        env.axi.push_read(subject);
      end
    endcase
    piece = subject.pieces[0];
  endfunction

  // Partial writes of stream 1 behind a held full-line head
  function void start_partials();
    addr_t base;
    line_addr_t partial_line;
    rim_tb_hline held;
    head_line = line_on_home(PartialStream, 0, 2, 0);
    held = env.home.get_line(head_line);
    held.hold_grant = 1'b1;
    head = line_write(PartialStream, 1, head_line, 0, '1);
    push(head);
    for (int unsigned i = 0; i < Partials; i++) begin
      base = env.axi.page_addr(PartialStream, 1 + i / PagePieces);
      partial_line = base[AddrWidth-1:LineOffsetWidth] + line_addr_t'(i % PagePieces);
      set_latency(partial_line, PartialLatency);
      held = env.home.get_line(partial_line);
      held.hold_grant = 1'b1;
      partials[i] = line_write(PartialStream, 1, partial_line, 0, partial_mask());
      foreach (partials[i].wuser[w]) begin
        partials[i].wuser[w] = '0;
      end
      partials[i].build_pieces();
      push(partials[i]);
    end
  endfunction

  virtual function void start();
    if (NumBanks < 2) begin
      rim_tb_log::error("test", "this test needs the two line buffer banks of the Large build");
      env.finish();
      return;
    end
    start_subject();
    start_partials();
    next_phase($sformatf(
               "%s set up, %0d partial writes of stream %0d behind a held head",
               path.name(),
               Partials,
               PartialStream
               ));
  endfunction

  function bit all_bound();
    if (!piece.bound || !head.pieces[0].bound) begin
      return 1'b0;
    end
    if (ahead != null && !ahead.pieces[0].bound) begin
      return 1'b0;
    end
    foreach (partials[i]) begin
      if (!partials[i].pieces[0].bound) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function void map_piece(rim_tb_piece p);
    by_tracker[p.tag%NumTrackers] = p;
  endfunction

  // Map every row to its piece and pick the partial writes of the other bank
  function void map_rows();
    tracker = tracker_of(subject);
    target_bank = tracker % NumBanks;
    map_piece(piece);
    map_piece(head.pieces[0]);
    if (ahead != null) begin
      map_piece(ahead.pieces[0]);
    end
    foreach (partials[i]) begin
      map_piece(partials[i].pieces[0]);
      if ((partials[i].pieces[0].tag % NumTrackers) % NumBanks != target_bank) begin
        partners.push_back(partials[i].pieces[0]);
      end
    end
    rim_tb_log::info($sformatf(
                     "%s row in tracker %0d (bank %0d), %0d partial writes in the other bank",
                     path.name(),
                     tracker,
                     target_bank,
                     partners.size()
                     ));
  endfunction

  // Whether the home has sent the line that the named read's row needs
  function bit row_ready(rim_tb_hline ln);
    case (path)
      ECC_AT_SNOOP: return ln.owner_acked;
      ECC_AT_ATOMIC: return ln.grants == 1;
      default: return piece.read_data_valid;
    endcase
  endfunction

  // Whether the watched row holds that line
  function bit row_written(rim_tb_hline ln);
    case (path)
      ECC_AT_SNOOP: return rim_tb_lbuf_inject::row_holds(piece.data, piece.mask);
      ECC_AT_ATOMIC: return rim_tb_lbuf_inject::row_data_is(ln.grant_data);
      default: return rim_tb_lbuf_inject::row_data_is(piece.read_data);
    endcase
  endfunction

  // Whether nothing has read the row yet
  function bit row_unread(rim_tb_hline ln);
    case (path)
      ECC_AT_SNOOP: return env.home.write_backs == 0 && ln.snoops == 0;
      ECC_AT_ATOMIC: return !ahead.pieces[0].granted && !subject.r_done;
      default: return !ahead.pieces[0].read_data_valid && subject.beats_done == 0;
    endcase
  endfunction

  // Whether a bank reads a row of a partial write in the other bank at the next edge
  function bit partner_reading();
    int unsigned bank;
    int unsigned row_tracker;
    bank = NumBanks - 1 - target_bank;
    if (!rim_tb_lbuf_inject::bank_reading[bank]) begin
      return 1'b0;
    end
    row_tracker = rim_tb_lbuf_inject::bank_read_address[bank] * NumBanks + bank;
    foreach (partners[i]) begin
      if (partners[i].tag % NumTrackers == row_tracker) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Whether a piece is a partial write of the other bank whose grant was let go
  function bit is_partner(rim_tb_piece p);
    for (int unsigned i = 0; i < released; i++) begin
      if (partners[i] == p) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Let the next held fill of the other bank go
  function void release_next();
    if (released < partners.size()) begin
      env.home.release_grant(partners[released].line_addr);
      released++;
    end
  endfunction

  // Let every grant still held go
  function void release_all();
    while (released < partners.size()) begin
      release_next();
    end
    foreach (partials[i]) begin
      if (env.home.get_line(partials[i].pieces[0].line_addr).hold_grant) begin
        env.home.release_grant(partials[i].pieces[0].line_addr);
      end
    end
    env.home.release_grant(head_line);
    rim_tb_log::info("every held grant of stream 1 let go");
  endfunction

  // Arm the named read's row, one bit for a correctable error and two for an uncorrectable one
  function void arm();
    int unsigned one_bit [$];
    int unsigned two_bits[$];
    one_bit  = '{21};
    two_bits = '{9, 50};
    if (target_uncorrectable) begin
      rim_tb_lbuf_inject::arm_pair(tracker, TargetWord, two_bits, OtherWord, one_bit);
    end else begin
      rim_tb_lbuf_inject::arm_pair(tracker, TargetWord, one_bit, OtherWord, two_bits);
    end
  endfunction

  // Start the named read
  function void start_read();
    case (path)
      ECC_AT_SNOOP: begin
        env.home.cpu_request(0, line, 1'b0, 1'b0, env.now + 1);
        rim_tb_log::info("CPU load of the committed line, which snoops it");
      end
      ECC_AT_ATOMIC: begin
        env.home.release_grant(ahead_line);
        rim_tb_log::info("grant of the head before the atomic let go");
      end
      default: begin
        env.home.release_read(ahead_line);
        rim_tb_log::info("data of the first read of the ID let go");
      end
    endcase
  endfunction

  // Count the bank reports of errors found
  function void watch_banks();
    bit [NumBanks-1:0] corrected;
    bit [NumBanks-1:0] uncorrectable;
    corrected = rim_tb_lbuf_inject::read_corrected;
    uncorrectable = rim_tb_lbuf_inject::read_uncorrectable;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (corrected[bank]) begin
        corrected_found[bank]++;
        rim_tb_log::info($sformatf("bank %0d read found a correctable error", bank));
      end
      if (uncorrectable[bank]) begin
        uncorrectable_found[bank]++;
        rim_tb_log::info($sformatf("bank %0d read found an uncorrectable error", bank));
      end
    end
    if ((corrected[0] && uncorrectable[NumBanks-1]) || (corrected[NumBanks-1] && uncorrectable[0])) begin
      mixed_cycles++;
      rim_tb_log::info(
          "one bank found a correctable and the other an uncorrectable error in this cycle");
    end
  endfunction

  // Whether the named read is the one that read the row
  // The snoop must have been sent with no write-back yet, the atomic's head
  // must hold its grant, and the read must not have returned a beat.
  function void check_read_kind();
    rim_tb_hline ln;
    ln = env.home.get_line(line);
    case (path)
      ECC_AT_SNOOP: begin
        expect_true(ln.snoops == 1 && env.home.write_backs == 0, $sformatf(
                    "%0d snoops and %0d write-backs when the row was read, expected 1 and 0",
                    ln.snoops,
                    env.home.write_backs
                    ));
      end
      ECC_AT_ATOMIC: begin
        expect_true(env.home.get_line(ahead_line).grants == 1 && !subject.r_done,
                    "the atomic's row was read before its head was granted or after its R");
      end
      default: begin
        expect_true(ahead.pieces[0].read_data_valid && subject.beats_done == 0,
                    "the read's row was read before the first read's data or after its R");
      end
    endcase
  endfunction

  // Give the models what the two flipped reads must bring
  function void note_pair();
    int trackers[NumBanks][$];
    rim_tb_lbuf_read uncorrectable_read;
    foreach (rim_tb_lbuf_inject::pair_reads[i]) begin
      if (rim_tb_lbuf_inject::pair_reads[i].target) begin
        target_read = rim_tb_lbuf_inject::pair_reads[i];
      end else begin
        other_read = rim_tb_lbuf_inject::pair_reads[i];
      end
    end
    if (target_read == null || other_read == null || target_read.cycle != other_read.cycle) begin
      rim_tb_log::error("test", "the hook recorded an incomplete pair read");
      return;
    end
    if (!by_tracker.exists(other_read.tracker)) begin
      rim_tb_log::error("test", $sformatf(
                        "bank %0d read row %0d, which no piece of the test holds",
                        other_read.bank,
                        other_read.tracker
                        ));
      return;
    end
    met = 1'b1;
    met_at = target_read.cycle;
    other_piece = by_tracker[other_read.tracker];
    expect_true(is_partner(other_piece), $sformatf(
                "the other bank's read was not the fill of a released partial write but a read of %s",
                other_piece.name()
                ));
    rim_tb_log::info($sformatf(
                     "%s read of row %0d (bank %0d) met the read of row %0d (bank %0d) of %s",
                     path.name(),
                     target_read.tracker,
                     target_read.bank,
                     other_read.tracker,
                     other_read.bank,
                     other_piece.name()
                     ));
    check_read_kind();

    // Counted together, logged alone
    uncorrectable_read = target_uncorrectable ? target_read : other_read;
    trackers[uncorrectable_read.bank].push_back(uncorrectable_read.tracker);
    ras.row_reads(1, trackers);
    ras.drain_ecc();

    // Lines to read back, with the poison of the uncorrectable word
    if (path != ECC_AT_READ) begin
      expected_poison[line] = '0;
    end
    if (other_piece.is_write()) begin
      expected_poison[other_piece.line_addr] = '0;
    end
    if (target_uncorrectable) begin
      if (path == ECC_AT_READ) begin
        piece.ecc_poison[TargetWord]  = 1'b1;
        piece.ecc_unknown[TargetWord] = 1'b1;
      end else begin
        env.refm.ecc_word_lost(piece, TargetWord);
        expected_poison[line] = line_poison_t'(1) << TargetWord;
      end
    end else if (other_piece.is_write()) begin
      env.refm.ecc_word_lost(other_piece, OtherWord);
      expected_poison[other_piece.line_addr] = line_poison_t'(1) << OtherWord;
    end else begin
      other_piece.ecc_poison[OtherWord]  = 1'b1;
      other_piece.ecc_unknown[OtherWord] = 1'b1;
    end
  endfunction

  function bit all_answered();
    if (!subject.answered || (subject.atomic_returns_data() && !subject.r_done)) begin
      return 1'b0;
    end
    if (!head.answered || (ahead != null && !ahead.answered)) begin
      return 1'b0;
    end
    foreach (partials[i]) begin
      if (!partials[i].answered) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Read back every line whose poison the test checks at its home
  function void read_back();
    foreach (expected_poison[a]) begin
      read_backs.push_back(line_read(0, 2, a));
      env.axi.push_read(read_backs[$]);
    end
  endfunction

  virtual function void advance();
    rim_tb_hline ln;
    ln = env.home.get_line(line);
    if (watching) begin
      watch_banks();
    end
    if (phase >= 4 && phase <= 5) begin
      release_next();
    end
    case (phase)
      1:
      if (all_bound()) begin
        map_rows();
        if (partners.size() < MinimumPartners) begin
          rim_tb_log::error("test", $sformatf(
                            "only %0d partial writes in the other bank, expected at least %0d",
                            partners.size(),
                            MinimumPartners
                            ));
          env.finish();
          return;
        end
        due_at = env.now + PartialLatency + DueSlack;
        rim_tb_lbuf_inject::watch_tracker(tracker);
        next_phase($sformatf("every request seen at its home, watching row %0d", tracker));
      end else if (env.now > phase_cycle + BindLimit) begin
        rim_tb_log::error("test", $sformatf(
                          "the requests did not all reach their homes within %0d cycles", BindLimit
                          ));
        env.finish();
      end
      2:
      if (row_ready(ln)) begin
        mark = env.now;
        next_phase("line sent to the bridge, waiting for its row write");
      end else if (env.now > phase_cycle + RowWriteLimit) begin
        rim_tb_log::error(
            "test", $sformatf(
            "the line for row %0d was not sent within %0d cycles", tracker, RowWriteLimit));
        env.finish();
      end
      3:
      if (row_written(ln) && env.now >= due_at) begin
        rim_tb_log::info(
            $sformatf("row %0d complete %0d cycles after the line was sent", tracker, env.now - mark
            ));
        expect_true(row_unread(ln), $sformatf(
                    "the row was read before it was armed (%s)", path.name()));
        arm();
        watching = 1'b1;
        release_next();
        next_phase($sformatf(
                   "row armed, letting the %0d fills of bank %0d go one per cycle",
                   partners.size(),
                   NumBanks - 1 - target_bank
                   ));
      end else if (env.now > mark + RowWriteLimit) begin
        rim_tb_log::error("test", $sformatf(
                          "row %0d did not hold the line within %0d cycles", tracker, RowWriteLimit
                          ));
        env.finish();
      end
      4:
      if (partner_reading()) begin
        fill_seen_at = env.now;
        start_read();
        next_phase($sformatf(
                   "fills reading bank %0d after %0d released grants, %s read started",
                   NumBanks - 1 - target_bank,
                   released,
                   path.name()
                   ));
      end else if (env.now > phase_cycle + FillLimit) begin
        rim_tb_log::error("test", $sformatf(
                          "no fill read bank %0d within %0d cycles of the first released grant",
                          NumBanks - 1 - target_bank,
                          FillLimit
                          ));
        env.finish();
      end
      5:
      if (rim_tb_lbuf_inject::pair_reads.size() != 0) begin
        note_pair();
        release_all();
        next_phase($sformatf("pair read %0d cycles after the first fill read", met_at - fill_seen_at
                   ));
      end else if (rim_tb_lbuf_inject::pair_misses != 0) begin
        rim_tb_log::error(
            "test", $sformatf(
            "the %s read of row %0d met no read of the other bank", path.name(), tracker));
        release_all();
        next_phase("named read missed the other bank");
      end else if (env.now > phase_cycle + MeetLimit) begin
        rim_tb_log::error(
            "test", $sformatf(
            "row %0d was not read within %0d cycles of the first fill read", tracker, MeetLimit));
        env.finish();
      end
      6: begin
        if (path == ECC_AT_SNOOP && env.home.data_snoops == 1 && env.link.credit_hold[ChReq]) begin
          env.link.credit_hold[ChReq] = 1'b0;
          rim_tb_log::info("snoop answered, REQ credits released");
        end
        if (all_answered() && !env.link.credit_hold[ChReq]) begin
          read_back();
          next_phase($sformatf(
                     "every transaction answered, reading %0d lines back", read_backs.size()));
        end
      end
      7:
      if (settled()) begin
        ras.check(env.apb, "after the pair read");
        next_phase("registers read");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    string correctable_name;
    string uncorrectable_name;
    rim_tb_hline ln;
    int unsigned corrected_bank;
    int unsigned uncorrectable_bank;
    line_addr_t a;
    correctable_name   = "a correctable";
    uncorrectable_name = "an uncorrectable";
    expect_true(met, $sformatf("the %s read did not meet a read of the other bank", path.name()));
    expect_resp(subject, AXI_RESP_OKAY, "ECC pair named read");
    expect_resp(head, AXI_RESP_OKAY, "ECC pair stream head");
    if (ahead != null) begin
      expect_resp(ahead, AXI_RESP_OKAY, "ECC pair first transaction");
    end
    foreach (partials[i]) begin
      expect_resp(partials[i], AXI_RESP_OKAY, $sformatf("ECC pair partial write %0d", i));
    end

    // How the named read ended
    ln = env.home.get_line(line);
    case (path)
      ECC_AT_SNOOP: begin
        expect_true(ln.supplies == 1, $sformatf("%0d snoop supplies, expected 1", ln.supplies));
      end
      ECC_AT_ATOMIC: begin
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

    // Poison at the homes and in the reads back
    foreach (read_backs[i]) begin
      a = read_backs[i].pieces[0].line_addr;
      expect_true(env.home.get_line(a).poison == expected_poison[a], $sformatf(
                  "%s poison at its home 0x%0h, expected 0x%0h",
                  rim_tb_line_name(
                      a
                  ),
                  env.home.get_line(
                      a
                  ).poison,
                  expected_poison[a]
                  ));
      expect_true(read_backs[i].pieces[0].read_poison == expected_poison[a], $sformatf(
                  "%s read back with poison 0x%0h, expected 0x%0h",
                  rim_tb_line_name(
                      a
                  ),
                  read_backs[i].pieces[0].read_poison,
                  expected_poison[a]
                  ));
    end
    foreach (partials[i]) begin
      a = partials[i].pieces[0].line_addr;
      if (!expected_poison.exists(a)) begin
        expect_true(env.home.get_line(a).poison == '0, $sformatf(
                    "%s poison at its home 0x%0h, expected none",
                    rim_tb_line_name(
                        a
                    ),
                    env.home.get_line(
                        a
                    ).poison
                    ));
      end
    end

    // The banks found one error each, in one cycle
    if (met) begin
      corrected_bank = target_uncorrectable ? other_read.bank : target_read.bank;
      uncorrectable_bank = target_uncorrectable ? target_read.bank : other_read.bank;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        expect_true(corrected_found[bank] == (bank == corrected_bank ? 1 : 0), $sformatf(
                    "bank %0d found %0d correctable errors, expected %0d",
                    bank,
                    corrected_found[bank],
                    bank == corrected_bank ? 1 : 0
                    ));
        expect_true(uncorrectable_found[bank] == (bank == uncorrectable_bank ? 1 : 0), $sformatf(
                    "bank %0d found %0d uncorrectable errors, expected %0d",
                    bank,
                    uncorrectable_found[bank],
                    bank == uncorrectable_bank ? 1 : 0
                    ));
      end
      expect_true(mixed_cycles == 1, $sformatf(
                  "%0d cycles with a correctable error in one bank and an uncorrectable one in the other, expected 1",
                  mixed_cycles
                  ));
    end
    rim_tb_log::info($sformatf(
                     {
                       "ECC pair: the %s read found %s error in row %0d and the other bank's ",
                       "read found %s error in row %0d in cycle %0d, %0d cycles with both kinds ",
                       "reported"
                     },
                     path.name(),
                     target_uncorrectable ? uncorrectable_name : correctable_name,
                     tracker,
                     target_uncorrectable ? correctable_name : uncorrectable_name,
                     met ? other_read.tracker : -1,
                     met_at,
                     mixed_cycles
                     ));
  endfunction
endclass

class rim_tb_ecc_pairs_factory;
  static function rim_tb_test create(rim_tb_env env);
    rim_tb_ecc_pairs_test t;
    case (env.cfg.test_name)
      "test_ecc_banks_snoop_corrected": t = new(env, ECC_AT_SNOOP, 1'b0);
      "test_ecc_banks_snoop_uncorrectable": t = new(env, ECC_AT_SNOOP, 1'b1);
      "test_ecc_banks_atomic_corrected": t = new(env, ECC_AT_ATOMIC, 1'b0);
      "test_ecc_banks_atomic_uncorrectable": t = new(env, ECC_AT_ATOMIC, 1'b1);
      "test_ecc_banks_read_corrected": t = new(env, ECC_AT_READ, 1'b0);
      "test_ecc_banks_read_uncorrectable": t = new(env, ECC_AT_READ, 1'b1);
      default: t = null;
    endcase
    return t;
  endfunction
endclass
