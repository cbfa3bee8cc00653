// Line buffer ECC tests on every row read of a window

// Errors in every row read of a run of cycles
// Read bursts of stream 1 are parked in their rows with RREADY low, and
// ordered full-line writes of stream 0 are parked behind a slow head. Once
// the head is granted and the first WriteBack data read is seen, RREADY goes
// high, so WriteBack data reads and R data reads run together. In the Small
// build each of them reads one row per line, every second cycle, so more
// reads wait in AR and refill the R stream as its trackers free. The window
// opens at the first cycle in which every bank is read and R data is among
// the reads. For the window's cycles the testbench hook flips the same code
// bits of one data word of every row that is read. The expected counters,
// log and poison come from the hook's record of the reads it reached, never
// from the design.
class rim_tb_ecc_stuck_test extends rim_tb_error_test;
  localparam int unsigned ReadStream = 1;
  localparam int unsigned ReadId = 3;
  localparam int unsigned WriteStream = 0;
  localparam int unsigned WriteId = 1;
  localparam int unsigned ReadLines = IsLarge ? 128 : 24;
  localparam int unsigned WriteLines = IsLarge ? 120 : 40;
  localparam int unsigned RefillLines = IsLarge ? 0 : 48;
  localparam int unsigned HeadLatency = 500;
  localparam int unsigned ReadLatency = 20;
  localparam int unsigned RowWriteDelay = 20;
  localparam int unsigned StartLimit = 200;
  localparam int unsigned BadWord = 2;
  localparam int unsigned BeatSize = $clog2(DataWidth / 8);

  bit uncorrectable;
  int unsigned window_cycles;
  rim_tb_axi_txn reads[$];
  rim_tb_axi_txn refills[$];
  rim_tb_axi_txn writes[$];
  line_addr_t head_line;
  rim_tb_piece unbound[$];
  rim_tb_piece by_tracker[int unsigned];
  int unsigned processed;
  cycle_t window_start;
  cycle_t granted_at;
  int unsigned unmapped_reads;
  int unsigned write_reads;
  int unsigned read_reads;

  function new(rim_tb_env env, bit uncorrectable, int unsigned window_cycles);
    super.new(env);
    this.uncorrectable = uncorrectable;
    this.window_cycles = window_cycles;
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
    cfg.max_cycles = 20000;
    ras.check_ecc_counts = 1'b1;
  endfunction

  // Bursts of whole lines, at most one page each
  function void make_bursts(bit is_write, int unsigned first_page, int unsigned lines,
                            ref rim_tb_axi_txn bursts[$]);
    int unsigned   left;
    int unsigned   page;
    int unsigned   count;
    addr_t         addr;
    int unsigned   len;
    rim_tb_axi_txn t;
    left = lines;
    page = first_page;
    while (left != 0) begin
      count = (left < PagePieces) ? left : PagePieces;
      len   = count * BeatsPerLine - 1;
      if (is_write) begin
        addr = env.axi.page_addr(WriteStream, page);
        t = env.axi.make_write(WriteStream, WriteId, addr, len, BeatSize, AXI_BURST_INCR, 0);
      end else begin
        addr = env.axi.page_addr(ReadStream, page);
        t = env.axi.make_read(ReadStream, ReadId, addr, len, BeatSize, AXI_BURST_INCR);
      end
      bursts.push_back(t);
      foreach (t.pieces[i]) begin
        unbound.push_back(t.pieces[i]);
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
    make_bursts(1'b0, 0, ReadLines, reads);
    foreach (reads[i]) begin
      env.axi.push_read(reads[i]);
    end
    next_phase($sformatf("%0d line reads of stream %0d with RREADY low", ReadLines, ReadStream));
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

  // Kind of piece whose row a bank reads at the next edge
  function bit next_read_is(bit is_write);
    int unsigned tracker;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      tracker = rim_tb_lbuf_inject::bank_read_address[bank] * NumBanks + bank;
      if (!rim_tb_lbuf_inject::bank_reading[bank] || !by_tracker.exists(tracker)) begin
        continue;
      end
      if (by_tracker[tracker].is_write() == is_write) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  virtual function void advance();
    rim_tb_hline head;
    bind_pieces();
    note_reads();
    case (phase)
      1:
      if (unbound.size() == 0 && reads_delivered()) begin
        make_bursts(1'b1, 0, WriteLines, writes);
        head_line = writes[0].pieces[0].line_addr;
        set_latency(head_line, HeadLatency);
        foreach (writes[i]) begin
          push(writes[i]);
        end
        next_phase($sformatf(
                   "every read line in its row, %0d ordered writes of stream %0d behind a slow head",
                   WriteLines,
                   WriteStream
                   ));
      end
      2:
      if (unbound.size() == 0) begin
        make_bursts(1'b0, (ReadLines + PagePieces - 1) / PagePieces, RefillLines, refills);
        foreach (refills[i]) begin
          env.axi.push_read(refills[i]);
        end
        next_phase($sformatf("every write requested, %0d more line reads queued", RefillLines));
      end
      3: begin
        head = env.home.get_line(head_line);
        if (head.grants != 0) begin
          granted_at = env.now;
          next_phase("head granted, waiting for the first WriteBack data read");
        end
      end
      4:
      if (next_read_is(1'b1)) begin
        cfg.pct_rready = 100;
        next_phase("WriteBack data read seen, RREADY high");
      end else if (env.now > granted_at + StartLimit) begin
        rim_tb_log::error("test", $sformatf(
                          "no WriteBack data read within %0d cycles of the head grant", StartLimit
                          ));
        env.finish();
      end
      5:
      if (rim_tb_lbuf_inject::bank_reading == '1 && next_read_is(1'b0)) begin
        window_start = env.now;
        rim_tb_lbuf_inject::corrupt_reads(BadWord, uncorrectable ? '{9, 50} : '{21});
        next_phase(
            $sformatf(
            "every bank read in one cycle with R data, window of %0d cycles open", window_cycles));
      end else if (env.now > granted_at + StartLimit) begin
        rim_tb_log::error(
            "test", $sformatf(
            "no cycle read every bank with R data within %0d cycles of the head grant", StartLimit
            ));
        env.finish();
      end
      6:
      if (rim_tb_lbuf_inject::corrupt_cycles == window_cycles) begin
        rim_tb_lbuf_inject::corrupt_stop();
        next_phase("window closed");
      end
      7:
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
                     {
                       "ECC window: %0d cycles, every bank read in %0d of them, %0d %s row reads ",
                       "(%0d for write-backs, %0d for R data), %0d events dropped by the model"
                     },
                     window_cycles,
                     full,
                     rim_tb_lbuf_inject::corrupted.size(),
                     uncorrectable ? "uncorrectable" : "corrected",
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
      default: t = null;
    endcase
    return t;
  endfunction
endclass
