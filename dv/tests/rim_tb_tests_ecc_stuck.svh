// Line buffer ECC tests on every row read of a window

// Errors in every row read of a run of cycles
// Read bursts of stream 1 are parked in their rows with RREADY low. Relaxed
// full-line writes of stream 0 then take the other trackers, and their homes
// keep every grant back. The test lets one grant go per cycle, from the two
// banks in turn, so the WriteBack data reads leave the banks in turn. RREADY
// goes high a few cycles after the first released grant in the Large build,
// so that R passes the first parked reads before the write-backs begin, and
// with the first WriteBack data read in the Small build, where more reads are
// queued to refill the R stream as its trackers free. WriteBack data reads
// and R data reads then run together. The window opens at the first cycle in
// which every bank is read, R data is among the reads and R has passed the
// last place where two parked reads in a row sit in one bank. For the
// window's cycles the testbench hook flips the same code bits of one data
// word of every row that is read. The expected counters, log and poison come
// from the hook's record of the reads it reached, never from the design.
class rim_tb_ecc_stuck_test extends rim_tb_error_test;
  localparam int unsigned ReadStream = 1;
  localparam int unsigned ReadId = 3;
  localparam int unsigned WriteStream = 0;
  localparam int unsigned WriteId = 1;
  localparam int unsigned RefillLines = IsLarge ? 0 : 48;
  localparam bit ReadyAtRelease = IsLarge;
  localparam int unsigned ReadLatency = 20;
  localparam int unsigned RowWriteDelay = 20;
  localparam int unsigned AllocationLimit = 400;
  localparam int unsigned StartLimit = 200;
  localparam int unsigned BadWord = 2;
  localparam int unsigned BeatSize = $clog2(DataWidth / 8);

  bit uncorrectable;
  int unsigned window_cycles;
  int unsigned read_lines;
  int unsigned write_lines;
  int unsigned first_writes;
  int unsigned ready_delay;
  bit r_started;
  cycle_t release_start;
  rim_tb_axi_txn reads[$];
  rim_tb_axi_txn refills[$];
  rim_tb_axi_txn writes[$];
  rim_tb_piece unbound[$];
  rim_tb_piece by_tracker[int unsigned];
  int unsigned processed;
  cycle_t window_start;
  cycle_t first_write_read;
  cycle_t last_write_read;
  int unsigned unmapped_reads;
  int unsigned write_reads;
  int unsigned read_reads;

  // Grants held at the homes, per bank of the write's row
  rim_tb_piece held[NumBanks][$];
  cycle_t released_at[int unsigned];
  int unsigned write_lag_min;
  int unsigned write_lag_max;
  int unsigned idle_logged;
  bit releasing;
  int unsigned next_bank;
  int unsigned released;
  int unsigned bank_repeats;
  int unsigned writes_bound;

  // Place of each read in R order, and how far R has come
  int read_index[int unsigned];
  int reads_made;
  int last_break;
  int r_position;

  function new(rim_tb_env env, bit uncorrectable, int unsigned window_cycles);
    super.new(env);
    this.uncorrectable = uncorrectable;
    this.window_cycles = window_cycles;
    last_break = -1;
    r_position = -1;
    write_lag_min = '1;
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
    cfg.own_spread = 0;
    cfg.pct_rready = 0;
    cfg.pct_bready = 100;
    cfg.aw_gap_max = 0;
    cfg.ar_gap_max = 0;
    cfg.w_lag_max = 0;
    cfg.pct_w_bubble = 0;
    cfg.max_outstanding_writes = 256;
    cfg.read_latency = ReadLatency;
    ras.check_ecc_counts = 1'b1;

    // Size the traffic
    // The parked reads and the writes fill every tracker between them, so no
    // write waits for a tracker. Writes that took trackers in the window made
    // some write-backs late, and the write-back stream then missed a cycle.
    read_lines = knob("ECC_STUCK_READS", IsLarge ? 146 : 24);
    write_lines = knob("ECC_STUCK_WRITES", IsLarge ? 110 : 40);
    ready_delay = knob("ECC_STUCK_READY_DELAY", IsLarge ? 10 : 0);
    first_writes = (read_lines + write_lines > NumTrackers) ? NumTrackers - read_lines : write_lines;
  endfunction

  // Bursts of whole lines, at most one page each
  // Every write's home holds its grant, and every read gets its place in R
  // order, since all reads share one ARID.
  function void make_bursts(bit is_write, int unsigned first_page, int unsigned lines,
                            ref rim_tb_axi_txn bursts[$]);
    int unsigned   left;
    int unsigned   page;
    int unsigned   count;
    addr_t         addr;
    int unsigned   len;
    rim_tb_axi_txn t;
    rim_tb_hline   line;
    left = lines;
    page = first_page;
    while (left != 0) begin
      count = (left < PagePieces) ? left : PagePieces;
      len   = count * BeatsPerLine - 1;
      if (is_write) begin
        addr = env.axi.page_addr(WriteStream, page);
        t = env.axi.make_write(WriteStream, WriteId, addr, len, BeatSize, AXI_BURST_INCR, 1);
      end else begin
        addr = env.axi.page_addr(ReadStream, page);
        t = env.axi.make_read(ReadStream, ReadId, addr, len, BeatSize, AXI_BURST_INCR);
      end
      bursts.push_back(t);
      foreach (t.pieces[i]) begin
        unbound.push_back(t.pieces[i]);
        if (is_write) begin
          line = env.home.get_line(t.pieces[i].line_addr);
          line.hold_grant = 1'b1;
        end else begin
          read_index[t.pieces[i].uid] = reads_made;
          reads_made++;
        end
      end
      left -= count;
      page++;
    end
  endfunction

  virtual function void start();
    if (!uncorrectable && NumBanks < 2) begin
      rim_tb_log::error("test", "this test needs the two line buffer banks of the Large build");
      env.finish();
      return;
    end
    make_bursts(1'b0, 0, read_lines, reads);
    foreach (reads[i]) begin
      env.axi.push_read(reads[i]);
    end
    next_phase($sformatf("%0d line reads of stream %0d with RREADY low", read_lines, ReadStream));
  endfunction

  // Map each tracker to the piece that holds it
  // A tracker's next piece is bound only after its last row read, so the
  // latest piece bound to a tracker is the one that a read of its row serves.
  function void bind_pieces();
    int unsigned kept;
    kept = 0;
    foreach (unbound[i]) begin
      if (unbound[i].bound) begin
        by_tracker[unbound[i].tag%NumTrackers] = unbound[i];
        if (unbound[i].is_write()) begin
          held[(unbound[i].tag%NumTrackers)%NumBanks].push_back(unbound[i]);
          writes_bound++;
        end
      end else begin
        unbound[kept] = unbound[i];
        kept++;
      end
    end
    while (unbound.size() > kept) begin
      void'(unbound.pop_back());
    end
  endfunction

  // Give the models the poison of every read that the window reached
  // A WriteBack data read poisons the word on its way to the home, and an R
  // data read poisons it on R. A correctable flip changes no expected data.
  function void note_reads();
    rim_tb_lbuf_read read;
    rim_tb_piece piece;
    while (processed < rim_tb_lbuf_inject::corrupted.size()) begin
      read = rim_tb_lbuf_inject::corrupted[processed];
      processed++;
      if (!by_tracker.exists(read.tracker)) begin
        unmapped_reads++;
        rim_tb_log::error(
            "test", $sformatf(
            "row %0d was read in the window, but no piece of the test holds it", read.tracker));
        continue;
      end
      piece = by_tracker[read.tracker];
      if (piece.is_write()) begin
        write_reads++;
      end else begin
        read_reads++;
      end
      if (!uncorrectable) begin
        continue;
      end
      if (piece.is_write()) begin
        env.refm.ecc_word_lost(piece, read.word);
      end else begin
        piece.ecc_poison[read.word]  = 1'b1;
        piece.ecc_unknown[read.word] = 1'b1;
      end
    end
  endfunction

  // Give the register model the row reads of every window cycle in order
  function void model_window();
    int unsigned next;
    int unsigned corrected;
    int trackers[NumBanks][$];
    next = 0;
    for (cycle_t c = window_start; c < window_start + window_cycles; c++) begin
      corrected = 0;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        trackers[bank].delete();
      end
      while (next < rim_tb_lbuf_inject::corrupted.size() &&
             rim_tb_lbuf_inject::corrupted[next].cycle == c) begin
        if (uncorrectable) begin
          trackers[rim_tb_lbuf_inject::corrupted[next].bank].push_back(
              rim_tb_lbuf_inject::corrupted[next].tracker);
        end else begin
          corrected++;
        end
        next++;
      end
      ras.row_reads(corrected, trackers);
    end
    ras.drain_ecc();
    expect_true(next == rim_tb_lbuf_inject::corrupted.size(), $sformatf(
                "%0d of %0d recorded reads fall in the window's cycles",
                next,
                rim_tb_lbuf_inject::corrupted.size()
                ));
  endfunction

  // Count the window cycles in which every bank was read
  function int unsigned full_cycles(output int unsigned per_bank[NumBanks]);
    bit [NumBanks-1:0] seen[cycle_t];
    bit [NumBanks-1:0] banks;
    rim_tb_lbuf_read read;
    int unsigned full;
    foreach (per_bank[bank]) begin
      per_bank[bank] = 0;
    end
    foreach (rim_tb_lbuf_inject::corrupted[i]) begin
      read = rim_tb_lbuf_inject::corrupted[i];
      banks = seen.exists(read.cycle) ? seen[read.cycle] : '0;
      banks[read.bank] = 1'b1;
      seen[read.cycle] = banks;
      per_bank[read.bank]++;
    end
    full = 0;
    for (cycle_t c = window_start; c < window_start + window_cycles; c++) begin
      if (seen.exists(c) && seen[c] == '1) begin
        full++;
      end
    end
    return full;
  endfunction

  function bit all_done(rim_tb_axi_txn bursts[$]);
    foreach (bursts[i]) begin
      if (!bursts[i].answered) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Note the reads that the banks make at the next edge
  // A WriteBack data read marks the write-back stream as running, and an R
  // data read moves the R position on.
  function void watch_reads(output bit write_read, output bit read_read);
    int unsigned tracker;
    rim_tb_piece piece;
    write_read = 1'b0;
    read_read  = 1'b0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      tracker = rim_tb_lbuf_inject::bank_read_address[bank] * NumBanks + bank;
      if (!rim_tb_lbuf_inject::bank_reading[bank] || !by_tracker.exists(tracker)) begin
        continue;
      end
      piece = by_tracker[tracker];
      if (piece.is_write()) begin
        write_read = 1'b1;
        last_write_read = env.now;
        if (released_at.exists(piece.uid)) begin
          note_lag(env.now - released_at[piece.uid]);
          released_at.delete(piece.uid);
        end
      end else begin
        read_read = 1'b1;
        if (read_index.exists(piece.uid) && read_index[piece.uid] > r_position) begin
          r_position = read_index[piece.uid];
        end
      end
    end
  endfunction

  // Keep the range of cycles from a released grant to its WriteBack data read
  function void note_lag(int unsigned lag);
    if (lag < write_lag_min) begin
      write_lag_min = lag;
    end
    if (lag > write_lag_max) begin
      write_lag_max = lag;
    end
  endfunction

  // Report a window cycle in which a bank is not read
  function void report_idle(bit write_read, bit read_read);
    if (idle_logged >= 8) begin
      return;
    end
    idle_logged++;
    rim_tb_log::info($sformatf(
                     {
                       "ECC window: banks read %b at the next edge (write-back %0b, R %0b), ",
                       "R at read %0d, %0d and %0d grants held, %0d writes bound"
                     },
                     rim_tb_lbuf_inject::bank_reading,
                     write_read,
                     read_read,
                     r_position,
                     held[0].size(),
                     held[NumBanks-1].size(),
                     writes_bound
                     ));
  endfunction

  // Find the last two parked reads in a row whose rows sit in one bank
  function void find_breaks();
    int unsigned breaks;
    int unsigned previous;
    int unsigned bank;
    int          index;
    breaks = 0;
    index  = 0;
    foreach (reads[i]) begin
      foreach (reads[i].pieces[k]) begin
        bank = (reads[i].pieces[k].tag % NumTrackers) % NumBanks;
        if (NumBanks > 1 && index > 0 && bank == previous) begin
          breaks++;
          last_break = index;
        end
        previous = bank;
        index++;
      end
    end
    rim_tb_log::info($sformatf(
                     "%0d places where two parked reads in a row sit in one bank, the last at read %0d",
                     breaks,
                     last_break
                     ));
  endfunction

  // Let one held grant go, from the banks in turn
  function void release_next();
    int unsigned bank;
    rim_tb_piece piece;
    bank = next_bank;
    if (held[bank].size() == 0) begin
      bank = (bank + 1) % NumBanks;
      if (held[bank].size() == 0) begin
        return;
      end
      bank_repeats++;
    end
    piece = held[bank].pop_front();
    env.home.release_grant(piece.line_addr);
    released_at[piece.uid] = env.now;
    released++;
    next_bank = (bank + 1) % NumBanks;
  endfunction

  function void release_all();
    rim_tb_piece piece;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      while (held[bank].size() != 0) begin
        piece = held[bank].pop_front();
        env.home.release_grant(piece.line_addr);
      end
    end
  endfunction

  // Raise RREADY and queue the reads that refill the R stream
  function void start_r();
    cfg.pct_rready = 100;
    r_started = 1'b1;
    make_bursts(1'b0, (read_lines + PagePieces - 1) / PagePieces, RefillLines, refills);
    foreach (refills[i]) begin
      env.axi.push_read(refills[i]);
    end
    rim_tb_log::info($sformatf("RREADY high, %0d more line reads queued", RefillLines));
  endfunction

  virtual function void advance();
    bit write_read;
    bit read_read;
    bind_pieces();
    note_reads();
    watch_reads(write_read, read_read);
    if (releasing) begin
      release_next();
    end else if (phase > 5) begin
      release_all();
    end
    if (ReadyAtRelease && releasing && !r_started && env.now >= release_start + ready_delay) begin
      start_r();
    end
    if (phase == 5 && rim_tb_lbuf_inject::bank_reading != '1) begin
      report_idle(write_read, read_read);
    end
    case (phase)
      1:
      if (unbound.size() == 0 && reads_delivered()) begin
        find_breaks();
        make_bursts(1'b1, 0, write_lines, writes);
        foreach (writes[i]) begin
          push(writes[i]);
        end
        next_phase($sformatf(
                   "every read line in its row, %0d relaxed writes of stream %0d with grants held",
                   write_lines,
                   WriteStream
                   ));
      end
      2:
      if (writes_bound >= first_writes || env.now > phase_cycle + AllocationLimit) begin
        releasing = 1'b1;
        release_start = env.now;
        if (ReadyAtRelease && ready_delay == 0) begin
          start_r();
        end
        next_phase($sformatf("%0d writes requested, letting one grant go per cycle", writes_bound));
      end
      3:
      if (write_read) begin
        first_write_read = env.now;
        if (!ReadyAtRelease) begin
          start_r();
        end
        next_phase("WriteBack data read seen");
      end else if (env.now > phase_cycle + StartLimit) begin
        rim_tb_log::error(
            "test", $sformatf(
            "no WriteBack data read within %0d cycles of the first released grant", StartLimit));
        env.finish();
      end
      4:
      if (rim_tb_lbuf_inject::bank_reading == '1 && read_read &&
          env.now <= last_write_read + BeatsPerLine && r_position > last_break) begin
        window_start = env.now;
        rim_tb_lbuf_inject::corrupt_reads(BadWord, uncorrectable ? '{9, 50} : '{21});
        next_phase($sformatf(
                   "R at read %0d with write-backs running, window of %0d cycles open",
                   r_position,
                   window_cycles
                   ));
      end else if (env.now > first_write_read + StartLimit) begin
        rim_tb_log::error(
            "test", $sformatf(
            "the window did not open within %0d cycles of the first WriteBack data read", StartLimit
            ));
        env.finish();
      end
      5:
      if (rim_tb_lbuf_inject::corrupt_cycles == window_cycles) begin
        rim_tb_lbuf_inject::corrupt_stop();
        releasing = 1'b0;
        next_phase($sformatf("window closed after %0d grants, letting the rest go", released));
      end
      6:
      if (all_done(reads) && all_done(refills) && all_done(writes) && settled()) begin
        model_window();
        ras.check(env.apb, "after the window");
        next_phase("registers read");
      end
      default: super.advance();
    endcase
  endfunction

  // Whether the home has sent every read line, with time for its row write
  function bit reads_delivered();
    foreach (reads[i]) begin
      foreach (reads[i].pieces[k]) begin
        if (!reads[i].pieces[k].read_data_valid ||
            env.now < reads[i].pieces[k].data_cycle + RowWriteDelay) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  virtual function void check_end();
    int unsigned per_bank[NumBanks];
    int unsigned full;
    string kind;
    kind = uncorrectable ? "uncorrectable" : "corrected";
    full = full_cycles(per_bank);
    foreach (reads[i]) begin
      expect_resp(reads[i], AXI_RESP_OKAY, $sformatf("ECC window read %0d", i));
    end
    foreach (refills[i]) begin
      expect_resp(refills[i], AXI_RESP_OKAY, $sformatf("ECC window refill read %0d", i));
    end
    foreach (writes[i]) begin
      expect_resp(writes[i], AXI_RESP_OKAY, $sformatf("ECC window write %0d", i));
    end
    expect_true(rim_tb_lbuf_inject::corrupt_cycles == window_cycles, $sformatf(
                "the window lasted %0d cycles, expected %0d",
                rim_tb_lbuf_inject::corrupt_cycles,
                window_cycles
                ));
    expect_true(full == window_cycles, $sformatf(
                "every bank was read in %0d of the %0d window cycles", full, window_cycles));
    expect_true(unmapped_reads == 0, $sformatf(
                "%0d window reads of rows that no piece of the test holds", unmapped_reads));
    expect_true(write_reads != 0 && read_reads != 0, $sformatf(
                "%0d write-back and %0d R row reads in the window, expected some of each",
                write_reads,
                read_reads
                ));
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      rim_tb_log::info($sformatf("ECC window: bank %0d read in %0d cycles", bank, per_bank[bank]));
    end
    rim_tb_log::info($sformatf(
                     "ECC window: %0d grants let go one per cycle, %0d from the bank of the one before",
                     released,
                     bank_repeats
                     ));
    rim_tb_log::info($sformatf(
                     "ECC window: %0d to %0d cycles from a released grant to its WriteBack data read",
                     write_lag_min,
                     write_lag_max
                     ));
    rim_tb_log::info($sformatf(
                     {
                       "ECC window: %0d cycles, every bank read in %0d of them, %0d %s row reads ",
                       "(%0d for write-backs, %0d for R data), %0d events dropped by the model"
                     },
                     window_cycles,
                     full,
                     rim_tb_lbuf_inject::corrupted.size(),
                     kind,
                     write_reads,
                     read_reads,
                     ras.ecc_dropped
                     ));
    rim_tb_log::info($sformatf(
                     {
                       "ECC window reference: RegEccUncorrected %0d, RegEccCorrected %0d, ",
                       "RegErrorOverflow %0b, first error tracker %0d or one of %p"
                     },
                     ras.ecc_uncorrected,
                     ras.ecc_corrected,
                     ras.overflow,
                     ras.first_tracker,
                     ras.first_tracker_choices
                     ));
  endfunction
endclass

class rim_tb_ecc_stuck_factory;
  static function rim_tb_test create(rim_tb_env env);
    rim_tb_ecc_stuck_test t;
    case (env.cfg.test_name)
      "test_ecc_stuck_uncorrectable": t = new(env, 1'b1, 64);
      "test_ecc_stuck_corrected": t = new(env, 1'b0, 100);
      default: return rim_tb_ecc_pairs_factory::create(env);
    endcase
    return t;
  endfunction
endclass
