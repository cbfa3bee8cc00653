// Line buffer ECC tests on a read meeting a read of the other bank

// Kind of the other bank's read
typedef enum int {
  PAIR_FILL,
  PAIR_WRITE_BACK,
  PAIR_WRITE_PTL,
  PAIR_READ_DATA
} rim_tb_pair_other_e;

// A SnpRespData, atomic ALU or R data read meeting a read of the other bank
// The named read's row is set up as in the single-read ECC tests. Other
// transactions wait with their rows complete and unread: partial writes of
// stream 1 behind a stream head whose grant is held (fills), relaxed
// full-line writes of stream 1 whose CompDBIDResp is held (WriteBack data),
// escalated partial writes of streams 8 and up, one per stream, whose
// CompDBIDResp is held (WritePtl data), or line reads of stream 2 of two IDs
// behind two held reads (R data). Once the named read's row holds its line,
// the test lets the other bank's transactions go one per cycle, or lets the
// held read of the ID whose rows are all in the other bank go, and starts the
// named read a trial's delay after the first of those rows is read. The
// testbench hook flips the named row and the other bank's row only at an edge
// where both banks read, one of them with one bit and the other with two. The
// test fails unless that edge came and the banks reported a corrected error
// and an uncorrectable one in the same cycle. The expected counts, log,
// poison and data come from the hook's record of the two reads, never from
// the design. A filler transaction placed before the named read's own moves
// its tracker to the bank that the test asks for, and the test fails if the
// row lands in the other one. A trial whose named read meets no read of the
// other bank is drained and checked, and the test resets the bridge and runs
// the next trial on fresh lines with a delay one cycle longer. The test fails
// unless one of the trials meets.
class rim_tb_ecc_pairs_test extends rim_tb_error_test;
  localparam int unsigned Partials = IsLarge ? 80 : 24;
  localparam int unsigned PartialLatency = 10;
  localparam int unsigned DueSlack = 20;
  localparam int unsigned SnoopLatency = 300;
  localparam int unsigned TargetWord = 3;
  localparam int unsigned OtherWord = 1;
  localparam int unsigned BindLimit = 1000;
  localparam int unsigned PrepareLimit = 3000;
  localparam int unsigned RowWriteLimit = 600;
  localparam int unsigned FillLimit = 200;
  localparam int unsigned MeetLimit = 400;
  localparam int unsigned ReportLimit = 8;
  localparam int unsigned PartialStream = 1;
  localparam int unsigned ReadStream = 2;
  localparam int unsigned FillerStream = 3;
  localparam int unsigned ReadIds[2] = '{6, 7};
  localparam int unsigned FirstPtlStream = 8;
  localparam int unsigned Trials = 4;
  localparam int unsigned TrialPages = 4;
  localparam int unsigned ResetCycles = 6;

  rim_tb_ecc_path_e path;
  rim_tb_pair_other_e other;
  bit target_uncorrectable;
  int unsigned want_bank;
  int unsigned filler_count;

  // Named read and the transaction it waits behind
  line_addr_t line;
  line_addr_t ahead_line;
  rim_tb_axi_txn subject;
  rim_tb_axi_txn ahead;
  rim_tb_piece piece;
  int tracker;
  int unsigned target_bank;

  // Fillers that move the named read's tracker
  rim_tb_axi_txn fillers[$];

  // Transactions whose rows the other bank reads, and their heads
  rim_tb_axi_txn heads[$];
  rim_tb_axi_txn read_heads[2];
  rim_tb_axi_txn others[$];
  rim_tb_piece partners[$];
  rim_tb_piece by_tracker[int unsigned];
  int unsigned partner_id;
  int unsigned released;
  bit head_released;
  cycle_t due_at;

  // Outcome of the pair read
  rim_tb_lbuf_read target_read;
  rim_tb_lbuf_read other_read;
  rim_tb_piece other_piece;
  rim_tb_axi_txn other_txn;
  line_poison_t expected_poison[line_addr_t];
  line_poison_t expected_ptl_poison;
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

  // Trials and the counts they start from
  int unsigned trial;
  int unsigned first_delay;
  bit restarting;
  bit read_started;
  int unsigned write_backs_before;
  int unsigned data_snoops_before;
  int unsigned misses_before;

  cycle_t mark;

  function new(rim_tb_env env, rim_tb_ecc_path_e path, rim_tb_pair_other_e other,
               bit target_uncorrectable, int unsigned want_bank, int unsigned filler_count);
    super.new(env);
    this.path = path;
    this.other = other;
    this.target_uncorrectable = target_uncorrectable;
    this.want_bank = want_bank;
    this.filler_count = filler_count;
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
    cfg.max_outstanding_reads = 256;
    cfg.max_cycles = 30000;
    ras.check_ecc_counts = 1'b1;

    // Read the first trial's delay, which a check of the trials moves
    if (!$value$plusargs("ECC_PAIR_FIRST_DELAY=%d", first_delay)) begin
      first_delay = 0;
    end
  endfunction

  // Give the bridge only the REQ credits of its requests
  // A committed line then cannot send its WriteBackFull, so the snoop finds
  // it committed and answers with SnpRespData. The other kinds need REQ for
  // their own WriteBackFull, WritePtl or re-requests, so there the named
  // line's CompDBIDResp is held instead, and the snoop finds the line
  // waiting for it.
  virtual function void built();
    hold_request_credits();
  endfunction

  function void hold_request_credits();
    if (path == ECC_AT_SNOOP && other == PAIR_FILL) begin
      env.link.credit_hold[ChReq]  = 1'b1;
      env.link.credit_allow[ChReq] = Partials + 2 + filler_count;
    end
  endfunction

  // First page of the trial's lines in each stream
  function int unsigned trial_page();
    return trial * TrialPages;
  endfunction

  // Cycles from the first read of the other bank to the start of the named read
  function int unsigned start_delay();
    return first_delay + trial;
  endfunction

  // Words 0 and 1 whole and the low half of word 2
  function line_mask_t partial_mask();
    line_mask_t mask;
    mask = '0;
    for (int b = 0; b < 20; b++) mask[b] = 1'b1;
    return mask;
  endfunction

  // Push the fillers, each holding its tracker until the pair read is done
  function void push_fillers(bit reads);
    line_addr_t  filler_line;
    rim_tb_hline held;
    for (int unsigned i = 0; i < filler_count; i++) begin
      filler_line = line_on_home(FillerStream, trial_page(), 2, i);
      held = env.home.get_line(filler_line);
      if (reads) begin
        held.hold_read = 1'b1;
        fillers.push_back(line_read(FillerStream, 3, filler_line));
        env.axi.push_read(fillers[$]);
      end else begin
        held.hold_grant = 1'b1;
        fillers.push_back(line_write(FillerStream, 3, filler_line, 0, '1));
        push(fillers[$]);
      end
    end
  endfunction

  // Start the named read's set-up
  function void start_subject();
    bit [255:0] operand;
    rim_tb_hline slow;
    line = line_on_home(0, trial_page(), 4, 0);
    ahead_line = line_on_home(0, trial_page(), 1, 0);
    case (path)
      ECC_AT_SNOOP: begin
        set_latency(line, SnoopLatency);
        if (other != PAIR_FILL) begin
          slow = env.home.get_line(line);
          slow.hold_write_back = 1'b1;
        end
        push_fillers(1'b0);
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
        push_fillers(1'b0);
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
        push_fillers(1'b1);
        ahead   = line_read(0, 5, ahead_line);
        subject = line_read(0, 5, line);
        env.axi.push_read(ahead);
        env.axi.push_read(subject);
      end
    endcase
    piece = subject.pieces[0];
  endfunction

  // Line of the other transactions
  function line_addr_t other_line(int unsigned stream, int unsigned i);
    addr_t base;
    base = env.axi.page_addr(stream, trial_page() + 1 + i / PagePieces);
    return base[AddrWidth-1:LineOffsetWidth] + line_addr_t'(i % PagePieces);
  endfunction

  // Held full-line head of a stream
  function void push_head(int unsigned stream);
    line_addr_t  head_line;
    rim_tb_hline held;
    head_line = line_on_home(stream, trial_page(), 2, 0);
    held = env.home.get_line(head_line);
    held.hold_grant = 1'b1;
    heads.push_back(line_write(stream, 1, head_line, 0, '1));
    push(heads[$]);
  endfunction

  // Writes whose rows the other bank reads
  // Fills wait behind an ordered full-line head of stream 1 whose grant is
  // held. WriteBack data needs no head, since its writes are relaxed. An
  // escalated write keeps its stream's head until the Comp of its WritePtl,
  // so each WritePtl write has a stream of its own, behind a held head. The
  // heads go first, so that the writes take consecutive trackers.
  function void start_writes();
    line_addr_t partial_line;
    rim_tb_hline held;
    rim_tb_axi_txn written;
    int unsigned count;
    count = (other == PAIR_WRITE_PTL) ? NumStreams - FirstPtlStream : Partials;
    if (other == PAIR_FILL) begin
      push_head(PartialStream);
    end
    if (other == PAIR_WRITE_PTL) begin
      for (int unsigned i = 0; i < count; i++) begin
        push_head(FirstPtlStream + i);
      end
    end
    for (int unsigned i = 0; i < count; i++) begin
      partial_line = other_line(PartialStream, i);
      if (other == PAIR_WRITE_PTL) begin
        partial_line = other_line(FirstPtlStream + i, 0);
      end
      set_latency(partial_line, PartialLatency);
      held = env.home.get_line(partial_line);
      case (other)
        PAIR_FILL: begin
          held.hold_grant = 1'b1;
          others.push_back(line_write(PartialStream, 1, partial_line, 0, partial_mask()));
        end
        PAIR_WRITE_BACK: begin
          held.hold_write_back = 1'b1;
          others.push_back(line_write(PartialStream, 1, partial_line, 1, '1));
        end
        default: begin
          // Lose the line at every grant until the write escalates
          held.hold_write_back = 1'b1;
          held.snoop_on_ack = LossEscalateCount;
          held.snoop_on_ack_delay = 3;
          others.push_back(line_write(FirstPtlStream + i, 1, partial_line, 0, partial_mask()));
        end
      endcase
      written = others[$];
      foreach (written.wuser[w]) begin
        written.wuser[w] = '0;
      end
      written.build_pieces();
      push(written);
    end
  endfunction

  // Line reads of stream 2, alternating between two IDs behind a held read of each
  // The reads take consecutive trackers, so each ID's rows sit in one bank.
  function void start_reads();
    line_addr_t  read_line;
    rim_tb_hline held;
    for (int unsigned k = 0; k < 2; k++) begin
      read_line = line_on_home(ReadStream, trial_page(), 1 + k, 0);
      held = env.home.get_line(read_line);
      held.hold_read = 1'b1;
      read_heads[k] = line_read(ReadStream, ReadIds[k], read_line);
      env.axi.push_read(read_heads[k]);
    end
    for (int unsigned i = 0; i < Partials; i++) begin
      others.push_back(line_read(ReadStream, ReadIds[i%2], other_line(ReadStream, i)));
      env.axi.push_read(others[$]);
    end
  endfunction

  virtual function void start();
    if (NumBanks < 2) begin
      rim_tb_log::error("test", "this test needs the two line buffer banks of the Large build");
      env.finish();
      return;
    end

    // Count from the start of the trial
    write_backs_before = env.home.write_backs;
    data_snoops_before = env.home.data_snoops;
    misses_before = rim_tb_lbuf_inject::pair_misses;
    rim_tb_log::info($sformatf(
                     "trial %0d of %0d, named read %0d cycles after the first read of the other bank",
                     trial + 1,
                     Trials,
                     start_delay()
                     ));

    // Let the reads take their trackers before any write, so that nothing splits their run
    if (other == PAIR_READ_DATA) begin
      start_reads();
      next_phase($sformatf(
                 "%0d line reads of stream %0d behind two held reads", Partials, ReadStream));
      return;
    end
    // Turn the timeouts off, so that no held response of the set-up times out
    if (other == PAIR_WRITE_PTL) begin
      void'(env.apb.write(RegTimeoutBase, 0, "timeouts off"));
    end
    start_subject();
    start_writes();
    next_phase($sformatf(
               "%s set up, %0d writes and %0d held heads for %s reads",
               path.name(),
               others.size(),
               heads.size(),
               other.name()
               ));
  endfunction

  function bit txn_bound(rim_tb_axi_txn t);
    return t == null || t.pieces[0].bound;
  endfunction

  function bit others_bound();
    foreach (others[i]) begin
      if (!others[i].pieces[0].bound) begin
        return 1'b0;
      end
    end
    return txn_bound(read_heads[0]) && txn_bound(read_heads[1]);
  endfunction

  function bit all_bound();
    if (!piece.bound || !txn_bound(ahead) || !others_bound()) begin
      return 1'b0;
    end
    foreach (heads[i]) begin
      if (!heads[i].pieces[0].bound) begin
        return 1'b0;
      end
    end
    foreach (fillers[i]) begin
      if (!fillers[i].pieces[0].bound) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function void map_piece(rim_tb_axi_txn t);
    if (t != null) begin
      by_tracker[t.pieces[0].tag%NumTrackers] = t.pieces[0];
    end
  endfunction

  function int unsigned bank_of(rim_tb_axi_txn t);
    return (t.pieces[0].tag % NumTrackers) % NumBanks;
  endfunction

  // Map every row to its piece and pick the other bank's rows
  // For R data the rows of one ID must all be in the other bank and those
  // of the other ID in the named read's bank.
  function bit map_rows();
    bit id_in_other [2];
    bit id_in_target[2];
    tracker = tracker_of(subject);
    target_bank = tracker % NumBanks;
    map_piece(subject);
    map_piece(ahead);
    foreach (heads[i]) begin
      map_piece(heads[i]);
    end
    map_piece(read_heads[0]);
    map_piece(read_heads[1]);
    foreach (fillers[i]) begin
      map_piece(fillers[i]);
    end
    foreach (others[i]) begin
      map_piece(others[i]);
    end
    rim_tb_log::info($sformatf(
                     "%s row in tracker %0d (bank %0d) after %0d fillers, bank %0d asked for",
                     path.name(),
                     tracker,
                     target_bank,
                     filler_count,
                     want_bank
                     ));
    if (target_bank != want_bank) begin
      rim_tb_log::error("test", $sformatf(
                        "set-up: the %s row is in bank %0d, expected bank %0d",
                        path.name(),
                        target_bank,
                        want_bank
                        ));
      return 1'b0;
    end
    if (other == PAIR_READ_DATA) begin
      for (int unsigned k = 0; k < 2; k++) begin
        id_in_other[k]  = bank_of(read_heads[k]) != target_bank;
        id_in_target[k] = !id_in_other[k];
      end
      foreach (others[i]) begin
        if (bank_of(others[i]) != target_bank) begin
          id_in_target[i%2] = 1'b0;
        end else begin
          id_in_other[i%2] = 1'b0;
        end
      end
      if (!(id_in_other[0] && id_in_target[1]) && !(id_in_other[1] && id_in_target[0])) begin
        rim_tb_log::error("test", "set-up: the rows of each read ID are not all in one bank");
        return 1'b0;
      end
      partner_id = id_in_other[0] ? 0 : 1;
      foreach (others[i]) begin
        if (i % 2 == partner_id) begin
          partners.push_back(others[i].pieces[0]);
        end
      end
    end else begin
      foreach (others[i]) begin
        if (bank_of(others[i]) != target_bank) begin
          partners.push_back(others[i].pieces[0]);
        end
      end
    end
    rim_tb_log::info(
        $sformatf(
        "%0d %s rows in bank %0d", partners.size(), other.name(), NumBanks - 1 - target_bank));
    if (partners.size() < others.size() / 4) begin
      rim_tb_log::error("test", $sformatf(
                        "set-up: only %0d rows in the other bank, expected at least %0d",
                        partners.size(),
                        others.size() / 4
                        ));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Whether every row of the other transactions is complete and waits for its read
  // The heads of the escalated writes must have reached their homes too,
  // since their WriteBack data reads would otherwise share the other bank.
  function bit others_ready();
    rim_tb_hline ln;
    if (other == PAIR_WRITE_PTL) begin
      foreach (heads[i]) begin
        if (!heads[i].pieces[0].data_seen) return 1'b0;
      end
    end
    foreach (others[i]) begin
      ln = env.home.get_line(others[i].pieces[0].line_addr);
      case (other)
        PAIR_FILL: if (env.now < due_at) return 1'b0;
        PAIR_READ_DATA: if (!others[i].pieces[0].read_data_valid || env.now < due_at) return 1'b0;
        default: if (!ln.write_back_held) return 1'b0;
      endcase
    end
    return 1'b1;
  endfunction

  // Let the heads of the escalated writes go once each has lost its line four times
  function void escalate();
    rim_tb_hline ln;
    if (other != PAIR_WRITE_PTL || head_released) begin
      return;
    end
    foreach (others[i]) begin
      ln = env.home.get_line(others[i].pieces[0].line_addr);
      if (ln.releases < LossEscalateCount) begin
        return;
      end
    end
    foreach (heads[i]) begin
      env.home.release_grant(heads[i].pieces[0].line_addr);
    end
    head_released = 1'b1;
    rim_tb_log::info($sformatf(
                     "every write lost its line %0d times, the grants of %0d heads let go",
                     LossEscalateCount,
                     heads.size()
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
      ECC_AT_SNOOP: return !piece.data_seen && ln.snoops == 0;
      ECC_AT_ATOMIC: return !ahead.pieces[0].granted && !subject.r_done;
      default: return !ahead.pieces[0].read_data_valid && subject.beats_done == 0;
    endcase
  endfunction

  // Whether a bank reads a row of the other bank's transactions at the next edge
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

  // Whether a piece is one of the other bank's transactions that was let go
  function bit is_partner(rim_tb_piece p);
    for (int unsigned i = 0; i < released; i++) begin
      if (partners[i] == p) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Let the next held transaction of the other bank go
  // For R data the held read of the other bank's ID lets all its reads go.
  function void release_next();
    if (released >= partners.size()) begin
      return;
    end
    case (other)
      PAIR_FILL: env.home.release_grant(partners[released].line_addr);
      PAIR_READ_DATA: begin
        env.home.release_read(read_heads[partner_id].pieces[0].line_addr);
        released = partners.size();
        return;
      end
      default:   env.home.release_write_back(partners[released].line_addr);
    endcase
    released++;
  endfunction

  // Let every hold still in place go
  function void release_all();
    line_addr_t a;
    while (released < partners.size()) begin
      release_next();
    end
    foreach (others[i]) begin
      a = others[i].pieces[0].line_addr;
      if (env.home.get_line(a).hold_grant) begin
        env.home.release_grant(a);
      end
      if (env.home.get_line(a).hold_write_back) begin
        env.home.release_write_back(a);
      end
    end
    for (int unsigned k = 0; k < 2; k++) begin
      if (read_heads[k] != null && env.home.get_line(
              read_heads[k].pieces[0].line_addr
          ).hold_read) begin
        env.home.release_read(read_heads[k].pieces[0].line_addr);
      end
    end
    foreach (heads[i]) begin
      a = heads[i].pieces[0].line_addr;
      if (env.home.get_line(a).hold_grant) begin
        env.home.release_grant(a);
      end
    end
    if (env.home.get_line(line).hold_write_back) begin
      env.home.release_write_back(line);
    end
    foreach (fillers[i]) begin
      a = fillers[i].pieces[0].line_addr;
      if (fillers[i].is_write) begin
        env.home.release_grant(a);
      end else begin
        env.home.release_read(a);
      end
    end
    rim_tb_log::info("every held grant, read and CompDBIDResp let go");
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
  // The snoop must have been sent before the line reached its home, the
  // atomic's head must hold its grant, and the read must not have returned a
  // beat.
  function void check_read_kind();
    rim_tb_hline ln;
    ln = env.home.get_line(line);
    case (path)
      ECC_AT_SNOOP: begin
        expect_true(ln.snoops == 1 && !piece.data_seen, $sformatf(
                    "%0d snoops and line seen %0b at its home when the row was read, expected 1 and 0",
                    ln.snoops,
                    piece.data_seen
                    ));
        if (other == PAIR_FILL) begin
          expect_true(env.home.write_backs == write_backs_before, $sformatf(
                      "%0d write-backs of the trial when the row was read, expected 0",
                      env.home.write_backs - write_backs_before
                      ));
        end else begin
          expect_true(ln.write_back_held && ln.hold_write_back,
                      "the snooped line's CompDBIDResp was not held when the row was read");
        end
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

  // Whether the other bank's read is of the kind the test asks for
  // A fill's line has been granted, WriteBack and WritePtl data have not
  // reached the home, and an R data read has returned no beat yet.
  function void check_other_kind();
    rim_tb_hline ln;
    ln = env.home.get_line(other_piece.line_addr);
    case (other)
      PAIR_FILL: begin
        expect_true(ln.grants == 1 && !other_piece.data_seen, $sformatf(
                    "%s had %0d grants and line seen %0b at the pair read, expected a fill",
                    other_piece.name(),
                    ln.grants,
                    other_piece.data_seen
                    ));
      end
      PAIR_WRITE_BACK: begin
        expect_true(
            !ln.hold_write_back && !other_piece.data_seen && ln.write_ptls_seen == 0, $sformatf(
            "%s was not waiting for its WriteBack data at the pair read", other_piece.name()));
      end
      PAIR_WRITE_PTL: begin
        expect_true(
            !ln.hold_write_back && ln.write_ptls_seen == 0 && ln.releases == LossEscalateCount,
            $sformatf(
            "%s was not waiting for its WritePtl data at the pair read (%0d WritePtl, %0d losses)",
            other_piece.name(),
            ln.write_ptls_seen,
            ln.releases
            ));
      end
      default: begin
        expect_true(other_txn != null && other_txn.beats_done == 0 && other_piece.read_data_valid,
                    $sformatf(
                    "%s was not waiting for its R beat at the pair read", other_piece.name()));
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
    foreach (others[i]) begin
      if (others[i].pieces[0] == other_piece) begin
        other_txn = others[i];
      end
    end
    expect_true(is_partner(other_piece), $sformatf(
                "the other bank's read was not one of the %s reads let go but a read of %s",
                other.name(),
                other_piece.name()
                ));
    rim_tb_log::info($sformatf(
                     "%s read of row %0d (bank %0d) met the %s read of row %0d (bank %0d) of %s",
                     path.name(),
                     target_read.tracker,
                     target_read.bank,
                     other.name(),
                     other_read.tracker,
                     other_read.bank,
                     other_piece.name()
                     ));
    check_read_kind();
    check_other_kind();

    // Counted together, logged alone
    uncorrectable_read = target_uncorrectable ? target_read : other_read;
    trackers[uncorrectable_read.bank].push_back(uncorrectable_read.tracker);
    ras.row_reads(1, trackers);
    ras.drain_ecc();

    // Lines to read back, with the poison of the uncorrectable word
    expected_ptl_poison = '0;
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
      // The partial mask sends the whole of the word, so WritePtl data carries its poison
      env.refm.ecc_word_lost(other_piece, OtherWord);
      expected_poison[other_piece.line_addr] = line_poison_t'(1) << OtherWord;
      expected_ptl_poison = line_poison_t'(1) << OtherWord;
    end else begin
      other_piece.ecc_poison[OtherWord]  = 1'b1;
      other_piece.ecc_unknown[OtherWord] = 1'b1;
    end
  endfunction

  function bit txn_answered(rim_tb_axi_txn t);
    return t == null || t.answered;
  endfunction

  function bit all_answered();
    if (!subject.answered || (subject.atomic_returns_data() && !subject.r_done)) begin
      return 1'b0;
    end
    if (!txn_answered(ahead) || !txn_answered(read_heads[0]) || !txn_answered(read_heads[1])) begin
      return 1'b0;
    end
    foreach (others[i]) begin
      if (!others[i].answered) begin
        return 1'b0;
      end
    end
    foreach (heads[i]) begin
      if (!heads[i].answered) begin
        return 1'b0;
      end
    end
    foreach (fillers[i]) begin
      if (!fillers[i].answered) begin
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
    if (phase >= 6 && phase <= 7) begin
      release_next();
    end
    case (phase)
      1:
      if (other != PAIR_READ_DATA) begin
        next_phase("writes queued");
      end else if (others_bound()) begin
        start_subject();
        next_phase($sformatf("every read seen at its home, %s set up", path.name()));
      end else if (env.now > phase_cycle + BindLimit) begin
        rim_tb_log::error("test", $sformatf(
                          "the reads did not all reach their homes within %0d cycles", BindLimit));
        env.finish();
      end
      2:
      if (all_bound()) begin
        if (!map_rows()) begin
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
      3: begin
        escalate();
        if (others_ready()) begin
          next_phase($sformatf("every %s row complete and waiting", other.name()));
        end else if (env.now > phase_cycle + PrepareLimit) begin
          rim_tb_log::error(
              "test", $sformatf(
              "the %s rows were not all ready within %0d cycles", other.name(), PrepareLimit));
          env.finish();
        end
      end
      4:
      if (row_ready(ln)) begin
        mark = env.now;
        next_phase("line sent to the bridge, waiting for its row write");
      end else if (env.now > phase_cycle + RowWriteLimit) begin
        rim_tb_log::error(
            "test", $sformatf(
            "the line for row %0d was not sent within %0d cycles", tracker, RowWriteLimit));
        env.finish();
      end
      5:
      if (row_written(ln)) begin
        rim_tb_log::info(
            $sformatf("row %0d complete %0d cycles after the line was sent", tracker, env.now - mark
            ));
        expect_true(row_unread(ln), $sformatf(
                    "the row was read before it was armed (%s)", path.name()));
        arm();
        watching = 1'b1;
        release_next();
        next_phase($sformatf(
                   "row armed, letting the %0d %s rows of bank %0d go",
                   partners.size(),
                   other.name(),
                   NumBanks - 1 - target_bank
                   ));
      end else if (env.now > mark + RowWriteLimit) begin
        rim_tb_log::error("test", $sformatf(
                          "row %0d did not hold the line within %0d cycles", tracker, RowWriteLimit
                          ));
        env.finish();
      end
      6:
      if (partner_reading()) begin
        fill_seen_at = env.now;
        read_started = 1'b0;
        next_phase($sformatf(
                   "%s reads in bank %0d after %0d released, %s read to start in %0d cycles",
                   other.name(),
                   NumBanks - 1 - target_bank,
                   released,
                   path.name(),
                   start_delay()
                   ));
        start_when_due();
      end else if (env.now > phase_cycle + FillLimit) begin
        rim_tb_log::error("test", $sformatf(
                          "no %s read of bank %0d within %0d cycles of the first release",
                          other.name(),
                          NumBanks - 1 - target_bank,
                          FillLimit
                          ));
        env.finish();
      end
      7: begin
        if (rim_tb_lbuf_inject::pair_reads.size() != 0) begin
          note_pair();
          release_all();
          next_phase(
              $sformatf(
              "pair read %0d cycles after the first %s read", met_at - fill_seen_at, other.name()));
        end else if (rim_tb_lbuf_inject::pair_misses != misses_before) begin
          if (trial + 1 < Trials) begin
            rim_tb_log::info($sformatf(
                             "trial %0d: the %s read of row %0d met no read of the other bank",
                             trial + 1,
                             path.name(),
                             tracker
                             ));
          end else begin
            rim_tb_log::error("test", $sformatf(
                              "the %s read of row %0d met no read of the other bank in any of %0d trials",
                              path.name(),
                              tracker,
                              Trials
                              ));
          end
          release_all();
          next_phase("named read missed the other bank");
        end else begin
          start_when_due();
        end
        if (phase == 7 && env.now > phase_cycle + MeetLimit) begin
          rim_tb_log::error("test", $sformatf(
                            "row %0d was not read within %0d cycles of the first %s read",
                            tracker,
                            MeetLimit,
                            other.name()
                            ));
          env.finish();
        end
      end
      8: begin
        if (path == ECC_AT_SNOOP && env.home.data_snoops == data_snoops_before + 1 &&
            env.link.credit_hold[ChReq]) begin
          env.link.credit_hold[ChReq] = 1'b0;
          rim_tb_log::info("snoop answered, REQ credits released");
        end
        if (all_answered() && !env.link.credit_hold[ChReq]) begin
          read_back();
          next_phase($sformatf(
                     "every transaction answered, reading %0d lines back", read_backs.size()));
        end
      end
      9:
      if (settled()) begin
        ras.check(env.apb, "after the pair read");
        next_phase("registers read");
      end
      10:
      if (met || trial + 1 >= Trials) begin
        super.advance();
      end else if (env.drain_done()) begin
        check_trial();
        next_trial();
      end
      11: begin
      end
      default: super.advance();
    endcase
  endfunction

  // Start the named read once the trial's delay has passed
  function void start_when_due();
    if (!read_started && env.now >= fill_seen_at + start_delay()) begin
      start_read();
      read_started = 1'b1;
      rim_tb_log::info($sformatf(
                       "%s read started %0d cycles after the first %s read",
                       path.name(),
                       env.now - fill_seen_at,
                       other.name()
                       ));
    end
  endfunction

  // Reset the bridge and set up the next trial on fresh lines
  // The bridge allocates its trackers in the same order after every reset,
  // so the named row lands in the bank that the fillers chose.
  function void next_trial();
    trial++;
    subject = null;
    ahead   = null;
    piece   = null;
    fillers.delete();
    heads.delete();
    read_heads = '{null, null};
    others.delete();
    partners.delete();
    by_tracker.delete();
    released = 0;
    head_released = 1'b0;
    target_read = null;
    other_read = null;
    other_piece = null;
    other_txn = null;
    expected_poison.delete();
    read_backs.delete();
    restarting = 1'b1;
    env.hardware_reset(ResetCycles);
    next_phase(
        $sformatf(
        "trial %0d missed, resetting the bridge for trial %0d of %0d", trial, trial + 1, Trials));
  endfunction

  // Start the next trial once the reset ends
  virtual function void during_reset();
    if (restarting) begin
      hold_request_credits();
      started = 1'b0;
      phase = 0;
      restarting = 1'b0;
    end
  endfunction

  virtual function void check_end();
    string correctable_name;
    string uncorrectable_name;
    correctable_name   = "a correctable";
    uncorrectable_name = "an uncorrectable";
    expect_true(met, $sformatf(
                "the %s read did not meet a read of the other bank in any of %0d trials",
                path.name(),
                Trials
                ));
    check_trial();
    rim_tb_log::info($sformatf(
                     {
                       "ECC pair: the %s read found %s error in row %0d (bank %0d) and the ",
                       "other bank's %s read found %s error in row %0d in cycle %0d, %0d cycles ",
                       "with both kinds reported, trial %0d of %0d"
                     },
                     path.name(),
                     target_uncorrectable ? uncorrectable_name : correctable_name,
                     tracker,
                     target_bank,
                     other.name(),
                     target_uncorrectable ? correctable_name : uncorrectable_name,
                     met ? other_read.tracker : -1,
                     met_at,
                     mixed_cycles,
                     trial + 1,
                     Trials
                     ));
  endfunction

  // Checks of one trial, once it has drained
  function void check_trial();
    rim_tb_hline ln;
    int unsigned corrected_bank;
    int unsigned uncorrectable_bank;
    line_addr_t  a;
    expect_resp(subject, AXI_RESP_OKAY, "ECC pair named read");
    foreach (heads[i]) begin
      expect_resp(heads[i], AXI_RESP_OKAY, $sformatf("ECC pair stream head %0d", i));
    end
    if (ahead != null) begin
      expect_resp(ahead, AXI_RESP_OKAY, "ECC pair first transaction");
    end
    for (int unsigned k = 0; k < 2; k++) begin
      if (read_heads[k] != null) begin
        expect_resp(read_heads[k], AXI_RESP_OKAY, $sformatf("ECC pair held read %0d", k));
      end
    end
    foreach (fillers[i]) begin
      expect_resp(fillers[i], AXI_RESP_OKAY, $sformatf("ECC pair filler %0d", i));
    end
    foreach (others[i]) begin
      expect_resp(others[i], AXI_RESP_OKAY, $sformatf("ECC pair %s transaction %0d", other.name(), i
                  ));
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

    // How the other transactions ended
    foreach (others[i]) begin
      a = others[i].pieces[0].line_addr;
      case (other)
        PAIR_WRITE_PTL: begin
          expect_true(env.home.get_line(a).write_ptls_seen == 1 && env.home.get_line(a
                      ).releases == LossEscalateCount, $sformatf(
                      "%s: %0d WritePtl and %0d losses, expected 1 and %0d",
                      rim_tb_line_name(
                          a
                      ),
                      env.home.get_line(
                          a
                      ).write_ptls_seen,
                      env.home.get_line(
                          a
                      ).releases,
                      LossEscalateCount
                      ));
          if (others[i].pieces[0] != other_piece) begin
            expect_true(env.home.get_line(a).write_ptl_poison == '0, $sformatf(
                        "%s WritePtl data poison 0x%0h, expected none",
                        rim_tb_line_name(
                            a
                        ),
                        env.home.get_line(
                            a
                        ).write_ptl_poison
                        ));
          end
        end
        PAIR_READ_DATA: begin
          expect_true(others[i].beats_done == others[i].beats(), $sformatf(
                      "%s returned %0d of %0d beats",
                      others[i].name(),
                      others[i].beats_done,
                      others[i].beats()
                      ));
        end
        default: begin
          expect_true(others[i].pieces[0].data_seen, $sformatf(
                      "%s never reached its home", others[i].name()));
        end
      endcase
    end
    if (met && other == PAIR_WRITE_PTL) begin
      a = other_piece.line_addr;
      expect_true(env.home.get_line(a).write_ptl_poison == expected_ptl_poison, $sformatf(
                  "%s WritePtl data poison 0x%0h, expected 0x%0h",
                  rim_tb_line_name(
                      a
                  ),
                  env.home.get_line(
                      a
                  ).write_ptl_poison,
                  expected_ptl_poison
                  ));
    end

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
    foreach (others[i]) begin
      a = others[i].pieces[0].line_addr;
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
  endfunction
endclass

// Named read, other bank's read, error in the named row, bank asked for and fillers
// The fillers follow from the fixed tracker allocation after reset. Without a
// filler the snoop and R data rows land in bank 1 and the atomic's in bank 0.
class rim_tb_ecc_pairs_factory;
  static function rim_tb_test create(rim_tb_env env);
    rim_tb_ecc_pairs_test t;
    case (env.cfg.test_name)
      "test_ecc_banks_snoop_corrected": t = new(env, ECC_AT_SNOOP, PAIR_FILL, 1'b0, 1, 0);
      "test_ecc_banks_snoop_uncorrectable": t = new(env, ECC_AT_SNOOP, PAIR_FILL, 1'b1, 1, 0);
      "test_ecc_banks_atomic_corrected": t = new(env, ECC_AT_ATOMIC, PAIR_FILL, 1'b0, 0, 0);
      "test_ecc_banks_atomic_uncorrectable": t = new(env, ECC_AT_ATOMIC, PAIR_FILL, 1'b1, 0, 0);
      "test_ecc_banks_read_corrected": t = new(env, ECC_AT_READ, PAIR_FILL, 1'b0, 1, 0);
      "test_ecc_banks_read_uncorrectable": t = new(env, ECC_AT_READ, PAIR_FILL, 1'b1, 1, 0);
      "test_ecc_pairs_snoop_fill_corrected_bank0":
      t = new(env, ECC_AT_SNOOP, PAIR_FILL, 1'b0, 0, 1);
      "test_ecc_pairs_snoop_fill_uncorrectable_bank0":
      t = new(env, ECC_AT_SNOOP, PAIR_FILL, 1'b1, 0, 1);
      "test_ecc_pairs_atomic_fill_corrected_bank1":
      t = new(env, ECC_AT_ATOMIC, PAIR_FILL, 1'b0, 1, 1);
      "test_ecc_pairs_atomic_fill_uncorrectable_bank1":
      t = new(env, ECC_AT_ATOMIC, PAIR_FILL, 1'b1, 1, 1);
      "test_ecc_pairs_read_fill_corrected_bank0": t = new(env, ECC_AT_READ, PAIR_FILL, 1'b0, 0, 1);
      "test_ecc_pairs_read_fill_uncorrectable_bank0":
      t = new(env, ECC_AT_READ, PAIR_FILL, 1'b1, 0, 1);
      "test_ecc_pairs_snoop_write_back_corrected_bank0":
      t = new(env, ECC_AT_SNOOP, PAIR_WRITE_BACK, 1'b0, 0, 1);
      "test_ecc_pairs_snoop_write_back_uncorrectable_bank1":
      t = new(env, ECC_AT_SNOOP, PAIR_WRITE_BACK, 1'b1, 1, 0);
      "test_ecc_pairs_atomic_write_back_corrected_bank0":
      t = new(env, ECC_AT_ATOMIC, PAIR_WRITE_BACK, 1'b0, 0, 0);
      "test_ecc_pairs_atomic_write_back_uncorrectable_bank1":
      t = new(env, ECC_AT_ATOMIC, PAIR_WRITE_BACK, 1'b1, 1, 1);
      "test_ecc_pairs_read_write_back_corrected_bank0":
      t = new(env, ECC_AT_READ, PAIR_WRITE_BACK, 1'b0, 0, 1);
      "test_ecc_pairs_read_write_back_uncorrectable_bank1":
      t = new(env, ECC_AT_READ, PAIR_WRITE_BACK, 1'b1, 1, 0);
      "test_ecc_pairs_snoop_write_ptl_corrected_bank1":
      t = new(env, ECC_AT_SNOOP, PAIR_WRITE_PTL, 1'b0, 1, 0);
      "test_ecc_pairs_snoop_write_ptl_uncorrectable_bank0":
      t = new(env, ECC_AT_SNOOP, PAIR_WRITE_PTL, 1'b1, 0, 1);
      "test_ecc_pairs_atomic_write_ptl_corrected_bank1":
      t = new(env, ECC_AT_ATOMIC, PAIR_WRITE_PTL, 1'b0, 1, 1);
      "test_ecc_pairs_atomic_write_ptl_uncorrectable_bank0":
      t = new(env, ECC_AT_ATOMIC, PAIR_WRITE_PTL, 1'b1, 0, 0);
      "test_ecc_pairs_read_write_ptl_corrected_bank1":
      t = new(env, ECC_AT_READ, PAIR_WRITE_PTL, 1'b0, 1, 0);
      "test_ecc_pairs_read_write_ptl_uncorrectable_bank0":
      t = new(env, ECC_AT_READ, PAIR_WRITE_PTL, 1'b1, 0, 1);
      "test_ecc_pairs_snoop_read_data_corrected_bank0":
      t = new(env, ECC_AT_SNOOP, PAIR_READ_DATA, 1'b0, 0, 1);
      "test_ecc_pairs_snoop_read_data_uncorrectable_bank1":
      t = new(env, ECC_AT_SNOOP, PAIR_READ_DATA, 1'b1, 1, 0);
      "test_ecc_pairs_atomic_read_data_corrected_bank0":
      t = new(env, ECC_AT_ATOMIC, PAIR_READ_DATA, 1'b0, 0, 0);
      "test_ecc_pairs_atomic_read_data_uncorrectable_bank1":
      t = new(env, ECC_AT_ATOMIC, PAIR_READ_DATA, 1'b1, 1, 1);
      default: t = null;
    endcase
    return t;
  endfunction
endclass
