// Atomic ECC and operand poison tests

// Expected outcome of one atomic
// Words are line words. The poison and the lost words at the home are those
// of the whole line after the atomic, and the R words are those of the
// original value that RUSER must mark. A lost word's data is not compared.
class rim_tb_atomic_outcome;
  line_poison_t home_poison;
  line_poison_t home_lost;
  line_poison_t r_poison;
  line_poison_t r_lost;
endclass

// Checks shared by the atomic tests
class rim_tb_atomic_check_test extends rim_tb_error_test;
  function new(rim_tb_env env);
    super.new(env);
  endfunction

  // Random operand bytes for the swap or arithmetic value
  function bit [255:0] random_operand();
    bit [255:0] operand;
    for (int w = 0; w < 4; w++) begin
      operand[64*w+:64] = env.rng.next64();
    end
    return operand;
  endfunction

  // The original bytes of the value at a line offset
  function bit [255:0] line_value(line_data_t data, int unsigned offset, int unsigned bytes);
    bit [255:0] value;
    value = '0;
    for (int unsigned k = 0; k < bytes; k++) begin
      value[8*k+:8] = data[8*(offset+k)+:8];
    end
    return value;
  endfunction

  // Set a WUSER poison bit on the beat word that holds a line byte
  function void poison_operand_byte(rim_tb_axi_txn t, int unsigned line_offset);
    int unsigned lane;
    lane = (int'({t.addr[AddrWidth-1:LineOffsetWidth], 6'(line_offset)}) % t.data_bytes());
    t.wuser[0][lane/8] = 1'b1;
  endfunction

  // Compare the R beat of an atomic with the original line it was granted
  function void check_atomic_r(rim_tb_axi_txn t, line_data_t original, rim_tb_atomic_outcome want,
                               string what);
    int unsigned  o;
    int unsigned  n;
    int unsigned  lane;
    beat_data_t   lanes;
    beat_poison_t poison_lanes;
    beat_poison_t poison_expected;
    int unsigned  bad;
    if (!t.atomic_returns_data()) begin
      return;
    end
    expect_true(t.r_done, $sformatf("%s: %s returned no R", what, t.name()));
    t.atomic_value(o, n);
    lanes = '0;
    poison_lanes = '0;
    poison_expected = '0;
    bad = 0;
    for (int unsigned k = 0; k < n; k++) begin
      lane = int'(t.addr % t.data_bytes()) + k;
      lanes[8*lane+:8] = '1;
      poison_lanes[lane/8] = 1'b1;
      poison_expected[lane/8] = want.r_poison[(o+k)/8];
      if (!want.r_lost[(o+k)/8] && t.r_data[8*lane+:8] !== original[8*(o+k)+:8]) begin
        bad++;
      end
    end
    expect_true(bad == 0, $sformatf(
                "%s: %0d bytes of the original value on R differ from the granted line", what, bad
                ));
    expect_true((t.r_data & ~lanes) == '0, $sformatf(
                "%s: R carries data outside the value's lanes", what));
    expect_true((t.r_user & poison_lanes) == poison_expected, $sformatf(
                "%s: RUSER 0x%0h on lanes 0x%0h, expected 0x%0h",
                what,
                t.r_user & poison_lanes,
                poison_lanes,
                poison_expected
                ));
  endfunction

  // Compare the line at its home, and as read back, with the expected result
  function void check_home(rim_tb_axi_txn t, rim_tb_axi_txn read_back, rim_tb_atomic_outcome want,
                           string what);
    rim_tb_hline ln;
    line_data_t  expected;
    line_mask_t  compared;
    int unsigned bad;
    ln = env.home.get_line(t.pieces[0].line_addr);
    expected = t.atomic_result(ln.grant_data);
    compared = ~rim_tb_word_lanes(want.home_lost);
    bad = 0;
    for (int unsigned b = 0; b < LineBytes; b++) begin
      if (compared[b] && ln.mem[8*b+:8] != expected[8*b+:8]) begin
        bad++;
      end
    end
    expect_true(t.pieces[0].data_seen, $sformatf("%s: the result never reached its home", what));
    expect_true(bad == 0, $sformatf(
                "%s: %0d bytes of the line at its home differ from the atomic's result (words compared 0x%0h)",
                what,
                bad,
                ~want.home_lost
                ));
    expect_true(
        ln.poison == want.home_poison, $sformatf(
        "%s: line poison at its home 0x%0h, expected 0x%0h", what, ln.poison, want.home_poison));
    expect_true(read_back != null && read_back.pieces[0].read_poison == want.home_poison, $sformatf(
                "%s: the read back saw poison 0x%0h, expected 0x%0h",
                what,
                (read_back != null) ? read_back.pieces[0].read_poison : '0,
                want.home_poison
                ));
  endfunction
endclass

// An uncorrectable error in one word of an atomic's row
// The atomic waits behind a slow head of its stream with its granted line in
// its row. Two data bits of one row word, or two bits of the poison word, are
// flipped then, so the ALU read is the first read that finds them and the
// only one. The outcome comes from the table of atomic ECC rules in the
// verification guide.
class rim_tb_ecc_atomic_test extends rim_tb_atomic_check_test;
  localparam int unsigned RowWriteLimit = 100;

  string label;
  axi_atop_t atop;
  int unsigned size;
  int unsigned offset;
  int unsigned bad_word;
  bit poison_word;
  bit matching;
  rim_tb_atomic_outcome want;

  line_addr_t line;
  line_addr_t slow_line;
  rim_tb_axi_txn subject;
  rim_tb_axi_txn ahead;
  rim_tb_axi_txn read_back;
  rim_tb_piece piece;
  int tracker;
  cycle_t mark;

  function new(rim_tb_env env, string label);
    super.new(env);
    this.label = label;
    want = new();
  endfunction

  // The atomic, and whether its compare value equals the line's
  function void atomic(axi_atop_t atop, int unsigned size, int unsigned offset, bit matching);
    this.atop = atop;
    this.size = size;
    this.offset = offset;
    this.matching = matching;
  endfunction

  // The flipped word and the words that must come out poisoned
  // The memory holds no poison, so every poisoned word has lost its data.
  function void outcome(int unsigned bad_word, line_poison_t home_poison, line_poison_t r_poison);
    this.bad_word = bad_word;
    want.home_poison = home_poison;
    want.home_lost = home_poison;
    want.r_poison = r_poison;
    want.r_lost = r_poison;
  endfunction

  // The poison word flipped instead, so no data is lost
  function void poison_word_outcome(line_poison_t home_poison, line_poison_t r_poison);
    poison_word = 1'b1;
    want.home_poison = home_poison;
    want.home_lost = '0;
    want.r_poison = r_poison;
    want.r_lost = '0;
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_rready = 100;
    cfg.pct_bready = 100;
    cfg.max_cycles = 20000;
    ras.check_ecc_counts = 1'b1;
  endfunction

  virtual function void start();
    bit [255:0] compare;
    int unsigned value_bytes;
    line = line_on_home(0, 0, 4, 0);
    slow_line = line_on_home(0, 0, 1, 0);

    // Hold the filled atomic back for permission behind a slow head
    set_latency(slow_line, 700);
    set_latency(line, 200);
    value_bytes = (atop == AtopCompare) ? (1 << size) / 2 : 1 << size;
    compare = line_value(env.home.get_line(line).mem, offset, value_bytes);
    if (!matching) begin
      compare[0] = !compare[0];
    end
    ahead = line_write(0, 1, slow_line, 0, '1);
    subject =
        env.axi.make_atomic(0, 9, {line, 6'(offset)}, atop, size, 0, compare, random_operand());
    push(ahead);
    push(subject);
    piece = subject.pieces[0];
    next_phase($sformatf("%s behind a slow head", subject.name()));
  endfunction

  virtual function void advance();
    rim_tb_hline ln;
    ln = env.home.get_line(line);
    case (phase)
      1:
      if (piece.bound) begin
        tracker = tracker_of(subject);
        rim_tb_lbuf_inject::watch_tracker(tracker);
        next_phase($sformatf("ReadUnique seen at the home, tracker %0d", tracker));
      end
      2:
      if (ln.grants == 1) begin
        mark = env.now;
        next_phase("line granted, waiting for its row write");
      end
      3:
      if (!rim_tb_lbuf_inject::row_data_is(ln.grant_data)) begin
        if (env.now > mark + RowWriteLimit) begin
          rim_tb_log::error(
              "test", $sformatf(
              "row %0d did not hold the granted line within %0d cycles", tracker, RowWriteLimit));
          env.finish();
        end
      end else begin
        expect_true(!ahead.pieces[0].data_seen, "the head was written back before the flip");
        expect_true(!subject.answered, "the atomic was answered before the flip");
        if (poison_word) begin
          rim_tb_lbuf_inject::flip_row_bits(tracker,
                                            '{LbufLinePoisonBase + 5, LbufPoisonCheckBase + 1},
                                            "line poison bit of word 5 and a poison check bit");
          env.refm.ecc_atomic_poison_word_lost(piece);
        end else begin
          rim_tb_lbuf_inject::flip_word(tracker, bad_word, '{9, 50});
          env.refm.ecc_word_lost(piece, bad_word);
        end
        ras.event_seen(ERR_ECC_UNCORRECTED, 0, tracker, '0, 1'b1);
        next_phase("stored bits flipped");
      end
      4:
      if (subject.answered && (!subject.atomic_returns_data() || subject.r_done)) begin
        read_back = line_read(0, 2, line);
        env.axi.push_read(read_back);
        next_phase("answered, reading the line back");
      end
      5:
      if (settled()) begin
        ras.check(env.apb, "after the ALU read");
        next_phase("registers read");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    rim_tb_hline ln;
    ln = env.home.get_line(line);
    expect_resp(subject, AXI_RESP_OKAY, label);
    expect_resp(ahead, AXI_RESP_OKAY, label);
    expect_true(rim_tb_lbuf_inject::applied == 1, $sformatf(
                "%0d line buffer flips applied, expected 1", rim_tb_lbuf_inject::applied));
    expect_true(
        ln.grants == 1 && ln.supplies == 0, $sformatf(
        "%s: %0d grants and %0d snoop supplies, expected 1 and 0", label, ln.grants, ln.supplies));
    check_atomic_r(subject, ln.grant_data, want, label);
    check_home(subject, read_back, want, label);
    rim_tb_log::info($sformatf(
                     "%s: %s of tracker %0d lost, home poison 0x%0h, R poison words 0x%0h",
                     label,
                     poison_word ? "poison word" : $sformatf(
                         "row word %0d", bad_word
                     ),
                     tracker,
                     ln.poison,
                     want.r_poison
                     ));
  endfunction
endclass

// Atomics with poisoned operand words or poisoned original words
// Each atomic has a line of its own. Poison in memory stands for an earlier
// poisoned write. No row bit is flipped, so no error may be logged or
// counted.
class test_atomic_operand_poison extends rim_tb_atomic_check_test;
  rim_tb_axi_txn atomics[$];
  rim_tb_axi_txn read_backs[$];
  rim_tb_atomic_outcome wants[$];
  string labels[$];
  int unsigned next_id;

  function new(rim_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_rready = 100;
    cfg.pct_bready = 100;
    cfg.max_cycles = 20000;
    ras.check_ecc_counts = 1'b1;
    next_id = 32;
  endfunction

  // Queue one atomic on its own line with the expected outcome
  // Operand poison goes on the beat words of the given line offsets.
  // Memory poison is given to the home and to the reference before the
  // atomic is accepted.
  function void add(string label, axi_atop_t atop, int unsigned size, int unsigned offset,
                    bit matching, int unsigned poisoned_offsets[$], line_poison_t memory_poison,
                    line_poison_t home_poison, line_poison_t r_poison);
    line_addr_t line;
    rim_tb_hline ln;
    rim_tb_line reference;
    rim_tb_axi_txn t;
    rim_tb_atomic_outcome want;
    bit [255:0] compare;
    int unsigned value_bytes;
    int unsigned index;
    index = atomics.size();
    line = line_on_home(2, 0, index % 8, index / 8);
    ln = env.home.get_line(line);
    ln.poison = memory_poison;
    reference = env.refm.get_line(line);
    reference.ver_poison[0] = memory_poison;
    value_bytes = (atop == AtopCompare) ? (1 << size) / 2 : 1 << size;
    compare = line_value(ln.mem, offset, value_bytes);
    if (!matching) begin
      compare[0] = !compare[0];
    end
    t = env.axi.make_atomic(2, next_id, {line, 6'(offset)}, atop, size, 0, compare,
                            random_operand());
    next_id++;
    foreach (poisoned_offsets[i]) begin
      poison_operand_byte(t, poisoned_offsets[i]);
    end
    want = new();
    want.home_poison = home_poison;
    want.home_lost = '0;
    want.r_poison = r_poison;
    want.r_lost = '0;
    atomics.push_back(t);
    wants.push_back(want);
    labels.push_back(label);
    push(t);
    rim_tb_log::info(
        $sformatf(
        "%s: %s, WUSER 0x%0h, memory poison 0x%0h", label, t.name(), t.wuser[0], memory_poison));
  endfunction

  virtual function void start();
    // Poisoned operand words
    add("AtomicStore ADD of 8 bytes, operand poisoned", {AtopStore, 1'b0, 3'd0}, 3, 8, 1'b0, '{8},
        '0, 8'b0000_0010, '0);
    add("AtomicLoad EOR of 4 bytes, operand poisoned", {AtopLoad, 1'b0, 3'd2}, 2, 20, 1'b0, '{20},
        '0, 8'b0000_0100, '0);
    add("AtomicSwap of 8 bytes, operand poisoned", AtopSwap, 3, 24, 1'b0, '{24}, '0, 8'b0000_1000,
        '0);
    add("AtomicCompare of 32 bytes, matching, swap half poisoned", AtopCompare, 5, 0, 1'b1, '{16},
        '0, 8'b0000_0011, '0);
    add("AtomicCompare of 32 bytes, not matching, compare half poisoned", AtopCompare, 5, 48, 1'b0,
        '{56}, '0, 8'b1100_0000, '0);
    add("AtomicCompare of 8 bytes, matching, operand poisoned", AtopCompare, 3, 12, 1'b1, '{8}, '0,
        8'b0000_0010, '0);

    // Poisoned original words
    add("AtomicSwap of 8 bytes on a poisoned word", AtopSwap, 3, 24, 1'b0, '{}, 8'b0100_1000,
        8'b0100_0000, 8'b0000_1000);
    add("AtomicSwap of 2 bytes on a poisoned word", AtopSwap, 1, 26, 1'b0, '{}, 8'b0000_1000,
        8'b0000_1000, 8'b0000_1000);
    add("AtomicStore SET of 1 byte on a poisoned word", {AtopStore, 1'b0, 3'd3}, 0, 40, 1'b0, '{},
        8'b0010_0000, 8'b0010_0000, '0);
    add("AtomicCompare of 32 bytes, not matching, one compared word poisoned", AtopCompare, 5, 32,
        1'b0, '{}, 8'b0010_0000, 8'b0011_0000, 8'b0010_0000);

    // Poison on a W word that holds none of the outbound data
    add("AtomicLoad ADD of 8 bytes, poison outside the operand", {AtopLoad, 1'b0, 3'd0}, 3, 32,
        1'b0, '{40}, '0, '0, '0);
    next_phase($sformatf("%0d atomics queued", atomics.size()));
  endfunction

  function bit all_answered(rim_tb_axi_txn list[$]);
    foreach (list[k]) begin
      if (!list[k].answered || (list[k].is_atomic() && list[k].atomic_returns_data() &&
                                !list[k].r_done)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  virtual function void advance();
    case (phase)
      1:
      if (all_answered(atomics)) begin
        foreach (atomics[k]) begin
          read_backs.push_back(line_read(2, 3, atomics[k].pieces[0].line_addr));
          env.axi.push_read(read_backs[$]);
        end
        next_phase("atomics answered, reading their lines back");
      end
      2:
      if (all_answered(read_backs) && settled()) begin
        ras.check(env.apb, "after the atomics");
        next_phase("registers read");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    rim_tb_hline ln;
    foreach (atomics[k]) begin
      ln = env.home.get_line(atomics[k].pieces[0].line_addr);
      expect_resp(atomics[k], AXI_RESP_OKAY, labels[k]);
      check_atomic_r(atomics[k], ln.grant_data, wants[k], labels[k]);
      check_home(atomics[k], (k < read_backs.size()) ? read_backs[k] : null, wants[k], labels[k]);
    end
    rim_tb_log::info($sformatf("operand poison: %0d atomics checked", atomics.size()));
  endfunction
endclass

// Selection of the atomic ECC tests by name
class rim_tb_ecc_atomics_factory;
  localparam axi_atop_t LoadAdd = {AtopLoad, 1'b0, 3'd0};
  localparam axi_atop_t LoadUmaxBig = {AtopLoad, 1'b1, 3'd6};
  localparam axi_atop_t StoreSet = {AtopStore, 1'b0, 3'd3};

  static function rim_tb_test create(rim_tb_env env);
    rim_tb_ecc_atomic_test t;
    case (env.cfg.test_name)
      "test_ecc_atomic_swap8_uncorrectable": begin
        t = new(env, "AtomicSwap of 8 bytes");
        t.atomic(AtopSwap, 3, 24, 1'b0);
        t.outcome(3, '0, 8'b0000_1000);
      end
      "test_ecc_atomic_swap4_uncorrectable": begin
        t = new(env, "AtomicSwap of 4 bytes");
        t.atomic(AtopSwap, 2, 16, 1'b0);
        t.outcome(2, 8'b0000_0100, 8'b0000_0100);
      end
      "test_ecc_atomic_load4_uncorrectable": begin
        t = new(env, "AtomicLoad UMAX of 4 bytes, big-endian");
        t.atomic(LoadUmaxBig, 2, 44, 1'b0);
        t.outcome(5, 8'b0010_0000, 8'b0010_0000);
      end
      "test_ecc_atomic_store1_uncorrectable": begin
        t = new(env, "AtomicStore SET of 1 byte");
        t.atomic(StoreSet, 0, 57, 1'b0);
        t.outcome(7, 8'b1000_0000, '0);
      end
      "test_ecc_atomic_compare32_first_uncorrectable": begin
        t = new(env, "AtomicCompare of 32 bytes, first compared word");
        t.atomic(AtopCompare, 5, 32, 1'b1);
        t.outcome(4, 8'b0011_0000, 8'b0001_0000);
      end
      "test_ecc_atomic_compare32_second_uncorrectable": begin
        t = new(env, "AtomicCompare of 32 bytes, second compared word");
        t.atomic(AtopCompare, 5, 48, 1'b0);
        t.outcome(7, 8'b1100_0000, 8'b1000_0000);
      end
      "test_ecc_atomic_compare32_swap_half_uncorrectable": begin
        t = new(env, "AtomicCompare of 32 bytes, row word under the swap half");
        t.atomic(AtopCompare, 5, 0, 1'b1);
        t.outcome(2, 8'b0000_0100, '0);
      end
      "test_ecc_atomic_load2_other_half_uncorrectable": begin
        t = new(env, "AtomicLoad ADD of 2 bytes, row word in the other half line");
        t.atomic(LoadAdd, 1, 2, 1'b0);
        t.outcome(6, 8'b0100_0000, '0);
      end
      "test_ecc_atomic_swap8_poison_word_uncorrectable": begin
        t = new(env, "AtomicSwap of 8 bytes, poison word of the row");
        t.atomic(AtopSwap, 3, 24, 1'b0);
        t.poison_word_outcome(8'b1111_0111, 8'b0000_1000);
      end
      "test_atomic_operand_poison": begin
        test_atomic_operand_poison o = new(env);
        return o;
      end
      default: t = null;
    endcase
    return t;
  endfunction
endclass
