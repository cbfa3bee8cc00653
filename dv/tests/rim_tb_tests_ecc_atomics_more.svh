// Atomic ECC tests on narrow values, the byte mask word and re-runs

// Field of the atomic's row that gets the flipped bits
typedef enum int {
  ATOMIC_FLIP_DATA,
  ATOMIC_FLIP_MASK,
  ATOMIC_FLIP_POISON
} rim_tb_atomic_flip_e;

// One error in an atomic's row, found by the ALU read
// The atomic waits behind a slow head of its stream, and its row is flipped
// once it holds the granted line, so the ALU read is the only read that finds
// the error. Where the atomic loses its line, the home snoops it after a
// CompAck with a CPU store that changes word 7, so every grant differs from
// the one before and a flip waits for the row to hold the grant it is meant
// for. A stale-row test flips the row of the first grant instead, and the
// fill of the second grant must replace it before the ALU reads.
//
// An escalated atomic reads its row for the ALU right after its fill lands.
// The flip is applied before the edge that follows the fill's row write,
// and the ALU read cannot come earlier, so it still finds the flip.
class rim_tb_ecc_atomic_more_test extends rim_tb_atomic_check_test;
  localparam int unsigned RowWriteLimit = 100;
  localparam int unsigned LossLimit = 1000;
  localparam int unsigned GrantLatency = 200;
  localparam int unsigned SlowHeadLatency = 700;
  localparam int unsigned SlowHeadLatencyPerLoss = 400;
  localparam int unsigned SlowHeadLatencyEscalate = 1800;
  localparam int unsigned EscalationLimit = 2000;
  localparam int unsigned SnoopDelay = 3;

  typedef enum int {
    STEP_BIND,
    STEP_FIRST_GRANT,
    STEP_STALE_ROW,
    STEP_LOSS,
    STEP_LAST_GRANT,
    STEP_ROW,
    STEP_REFILL,
    STEP_ANSWER,
    STEP_REGISTERS,
    STEP_DRAIN
  } step_e;

  string label;
  axi_atop_t atop;
  int unsigned size;
  int unsigned offset;
  bit matching;
  rim_tb_atomic_flip_e field;
  bit uncorrectable;
  int unsigned bad_word;
  int unsigned losses;
  bit stale_row;
  line_poison_t memory_poison;
  rim_tb_atomic_outcome want;

  line_addr_t line;
  line_addr_t slow_line;
  rim_tb_axi_txn subject;
  rim_tb_axi_txn ahead;
  rim_tb_axi_txn read_back;
  rim_tb_piece piece;
  int tracker;
  cycle_t mark;
  step_e step;
  line_data_t grant_before;

  function new(rim_tb_env env, string label);
    super.new(env);
    this.label = label;
    want = new();
    step = STEP_BIND;
    memory_poison = '0;
  endfunction

  // The atomic, and whether its compare value equals the line's
  function void atomic(axi_atop_t atop, int unsigned size, int unsigned offset, bit matching);
    this.atop = atop;
    this.size = size;
    this.offset = offset;
    this.matching = matching;
  endfunction

  // Flip bits of one data word
  // An uncorrectable word loses its data, so every word that comes out
  // poisoned is left out of the data compare. A corrected word poisons
  // nothing and is compared.
  function void data_flip(int unsigned bad_word, bit uncorrectable, line_poison_t home_poison,
                          line_poison_t r_poison);
    field = ATOMIC_FLIP_DATA;
    this.bad_word = bad_word;
    this.uncorrectable = uncorrectable;
    want.home_poison = home_poison;
    want.home_lost = home_poison;
    want.r_poison = r_poison;
    want.r_lost = r_poison;
  endfunction

  // Flip bits of the byte mask word, so no data is lost
  function void mask_flip(bit uncorrectable, line_poison_t home_poison, line_poison_t r_poison);
    field = ATOMIC_FLIP_MASK;
    this.uncorrectable = uncorrectable;
    want.home_poison = home_poison;
    want.home_lost = '0;
    want.r_poison = r_poison;
    want.r_lost = '0;
  endfunction

  // Flip one line poison bit of a word that memory holds poisoned
  // The stored bit reads as clear until the decoder corrects it, so the
  // word must still come out poisoned and its data is compared.
  function void poison_flip(line_poison_t memory_poison, line_poison_t home_poison,
                            line_poison_t r_poison);
    field = ATOMIC_FLIP_POISON;
    this.memory_poison = memory_poison;
    uncorrectable = 1'b0;
    want.home_poison = home_poison;
    want.home_lost = '0;
    want.r_poison = r_poison;
    want.r_lost = '0;
  endfunction

  // Lose the line once before the atomic performs
  function void lose_once();
    losses = 1;
  endfunction

  // Lose the line a number of times, fewer than escalate it
  function void lose_times(int unsigned count);
    losses = count;
  endfunction

  // Flip the row of the first grant, which the second grant must replace
  // Nothing may then be poisoned, counted or logged.
  function void flip_lost_row(int unsigned bad_word);
    data_flip(bad_word, 1'b1, '0, '0);
    losses = 1;
    stale_row = 1'b1;
  endfunction

  // Lose the line until the atomic escalates
  function void escalate();
    losses = LossEscalateCount;
  endfunction

  // Whether the atomic runs escalated
  function bit escalating();
    return losses == LossEscalateCount;
  endfunction

  virtual function void configure();
    cfg.own_spread = 0;
    cfg.pct_rready = 100;
    cfg.pct_bready = 100;
    cfg.max_cycles = 20000;
    cfg.cpu_lines = (losses != 0);
    ras.check_ecc_counts = 1'b1;
  endfunction

  // A CPU line of a stream's page on a given home
  function line_addr_t cpu_line_on_home(int unsigned stream, int unsigned home);
    addr_t base;
    line_addr_t line_addr;
    base = env.axi.page_addr(stream, 0);
    for (int unsigned i = 0; i < PagePieces; i++) begin
      line_addr = base[AddrWidth-1:LineOffsetWidth] + line_addr_t'(i);
      if (rim_tb_is_cpu_line(line_addr) && home_of(line_addr) == home_t'(home)) begin
        return line_addr;
      end
    end
    rim_tb_log::error("test", $sformatf("no CPU line of stream %0d on home %0d", stream, home));
    return '0;
  endfunction

  virtual function void start();
    rim_tb_hline ln;
    bit [255:0] compare;
    int unsigned value_bytes;
    line = (losses != 0) ? cpu_line_on_home(0, 4) : line_on_home(0, 0, 4, 0);
    slow_line = line_on_home(0, 0, 1, 0);

    // Hold the filled atomic back for permission behind a slow head
    if (escalating()) begin
      set_latency(slow_line, SlowHeadLatencyEscalate);
    end else begin
      set_latency(slow_line, SlowHeadLatency + SlowHeadLatencyPerLoss * losses);
    end
    set_latency(line, GrantLatency);

    // Give memory the poison of an earlier poisoned write
    if (memory_poison != '0) begin
      env.home.get_line(line).poison = memory_poison;
      set_reference_poison(line, memory_poison);
    end

    // Have a CPU store take the line after each CompAck until the last loss
    if (losses != 0) begin
      ln = env.home.get_line(line);
      ln.snoop_on_ack = losses;
      ln.snoop_on_ack_delay = SnoopDelay;
      ln.snoop_on_ack_store = 1'b1;
    end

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

  // Flip the row and give the models what must come out
  function void inject();
    if (field == ATOMIC_FLIP_POISON) begin
      rim_tb_lbuf_inject::flip_row_bits(tracker, '{LbufLinePoisonBase + poisoned_word()},
                                        $sformatf("line poison bit of word %0d", poisoned_word()));
    end else if (field == ATOMIC_FLIP_MASK) begin
      if (uncorrectable) begin
        rim_tb_lbuf_inject::flip_row_bits(tracker, '{LbufMaskBase + 3, LbufMaskBase + 40},
                                          "byte mask bits of bytes 3 and 40");
        env.refm.ecc_atomic_poison_word_lost(piece);
      end else begin
        rim_tb_lbuf_inject::flip_row_bits(tracker, '{LbufMaskBase + 21},
                                          "byte mask bit of byte 21");
      end
    end else if (stale_row) begin
      // Expect nothing, because the fill of the next grant replaces the row
      rim_tb_lbuf_inject::flip_word(tracker, bad_word, '{9, 50});
      return;
    end else if (uncorrectable) begin
      rim_tb_lbuf_inject::flip_word(tracker, bad_word, '{9, 50});
      env.refm.ecc_word_lost(piece, bad_word);
    end else begin
      // Flip a bit of word byte 2, which the value of every corrected test covers
      rim_tb_lbuf_inject::flip_word(tracker, bad_word, '{20});
    end

    // Log the tracker, with a zero stream and address
    if (uncorrectable) begin
      ras.event_seen(ERR_ECC_UNCORRECTED, 0, tracker, '0, 1'b1);
    end else begin
      ras.event_seen(ERR_ECC_CORRECTED, -1, tracker, '0, 1'b0);
    end
  endfunction

  // Lowest word that memory holds poisoned
  function int unsigned poisoned_word();
    for (int unsigned w = 0; w < WordsPerLine; w++) begin
      if (memory_poison[w]) begin
        return w;
      end
    end
    return 0;
  endfunction

  // Fail the test when a wait from the mark runs past its limit
  function void limit(cycle_t cycles, string what);
    if (env.now > mark + cycles) begin
      rim_tb_log::error("test", $sformatf("%s within %0d cycles", what, cycles));
      env.finish();
    end
  endfunction

  // Move to the next step and restart its wait
  function void go(step_e next, string what);
    step = next;
    mark = env.now;
    next_phase(what);
  endfunction

  virtual function void advance();
    rim_tb_hline ln;
    ln = env.home.get_line(line);
    case (step)
      STEP_BIND:
      if (piece.bound) begin
        tracker = tracker_of(subject);
        rim_tb_lbuf_inject::watch_tracker(tracker);
        go(STEP_FIRST_GRANT, $sformatf("ReadUnique seen at the home, tracker %0d", tracker));
      end
      STEP_FIRST_GRANT:
      if (ln.grants == 1) begin
        grant_before = ln.grant_data;
        if (stale_row) begin
          go(STEP_STALE_ROW, "line granted, waiting for its row write");
        end else if (losses != 0) begin
          go(STEP_LOSS, "line granted, waiting for the CPU store to take it");
        end else begin
          go(STEP_ROW, "line granted, waiting for its row write");
        end
      end
      STEP_STALE_ROW:
      if (rim_tb_lbuf_inject::row_data_is(ln.grant_data)) begin
        expect_true(ln.releases == 0, "the line was lost before the flip");
        inject();
        go(STEP_LOSS, "row of the first grant flipped, waiting for the CPU store to take it");
      end else begin
        limit(RowWriteLimit, $sformatf("row %0d did not hold the granted line", tracker));
      end
      STEP_LOSS:
      if (ln.releases == losses) begin
        expect_true(!subject.answered, "the atomic was answered before its last loss");
        go(STEP_LAST_GRANT, $sformatf("%0d losses seen, waiting for the last grant", losses));
      end else begin
        // Keep the line of the grant held now to compare with the next one
        if (ln.grants == ln.releases + 1) begin
          grant_before = ln.grant_data;
        end
        limit(escalating() ? EscalationLimit : LossLimit, $sformatf("no %0d losses", losses));
      end
      STEP_LAST_GRANT:
      if (ln.grants == losses + 1) begin
        expect_true(ln.grant_data != grant_before,
                    "the CPU store left the line as it was, so the last fill cannot be told apart");
        if (stale_row) begin
          go(STEP_REFILL, "line granted again, waiting for its row write");
        end else begin
          go(STEP_ROW, "line granted again, waiting for its row write");
        end
      end else begin
        limit(escalating() ? EscalationLimit : LossLimit, "no last grant of the atomic's line");
      end
      STEP_ROW:
      if (rim_tb_lbuf_inject::row_data_is(ln.grant_data)) begin
        expect_true(escalating() || !ahead.pieces[0].data_seen,
                    "the head was written back before the flip");
        expect_true(!subject.answered, "the atomic was answered before the flip");
        inject();
        go(STEP_ANSWER, "stored bits flipped");
      end else begin
        limit(RowWriteLimit, $sformatf("row %0d did not hold the granted line", tracker));
      end
      STEP_REFILL:
      if (rim_tb_lbuf_inject::row_data_is(ln.grant_data)) begin
        go(STEP_ANSWER, "row of the last grant written over the flip");
      end else begin
        limit(RowWriteLimit, $sformatf("row %0d did not hold the granted line", tracker));
      end
      STEP_ANSWER:
      if (subject.answered && (!subject.atomic_returns_data() || subject.r_done)) begin
        read_back = line_read(0, 2, line);
        env.axi.push_read(read_back);
        go(STEP_REGISTERS, "answered, reading the line back");
      end
      STEP_REGISTERS:
      if (settled()) begin
        ras.check(env.apb, "after the ALU read");
        go(STEP_DRAIN, "registers read");
      end
      default: super.advance();
    endcase
  endfunction

  virtual function void check_end();
    rim_tb_hline ln;
    int unsigned grants;
    ln = env.home.get_line(line);
    grants = losses + 1;
    expect_resp(subject, AXI_RESP_OKAY, label);
    expect_resp(ahead, AXI_RESP_OKAY, label);
    expect_true(rim_tb_lbuf_inject::applied == 1, $sformatf(
                "%0d line buffer flips applied, expected 1", rim_tb_lbuf_inject::applied));
    expect_true(ln.grants == grants && ln.releases == grants - 1 && ln.supplies == 0, $sformatf(
                "%s: %0d grants, %0d losses and %0d snoop supplies, expected %0d, %0d and 0",
                label,
                ln.grants,
                ln.releases,
                ln.supplies,
                grants,
                grants - 1
                ));
    check_atomic_r(subject, ln.grant_data, want, label);
    check_home(subject, read_back, want, label);
    rim_tb_log::info($sformatf(
                     "%s: %s %s in tracker %0d, home poison 0x%0h, R poison words 0x%0h",
                     label,
                     uncorrectable ? "uncorrectable" : "corrected",
                     (field == ATOMIC_FLIP_MASK) ? "byte mask word" :
                         (field == ATOMIC_FLIP_POISON) ? "poison word" : $sformatf(
                         "row word %0d", bad_word
                     ),
                     tracker,
                     ln.poison,
                     want.r_poison
                     ));
  endfunction
endclass

// Selection of the further atomic ECC tests by name
class rim_tb_ecc_atomics_more_factory;
  localparam axi_atop_t StoreEor = {AtopStore, 1'b0, 3'd2};
  localparam axi_atop_t StoreAddBig = {AtopStore, 1'b1, 3'd0};
  localparam axi_atop_t StoreSmax = {AtopStore, 1'b0, 3'd4};
  localparam axi_atop_t LoadAdd = {AtopLoad, 1'b0, 3'd0};
  localparam axi_atop_t LoadClr = {AtopLoad, 1'b0, 3'd1};
  localparam axi_atop_t LoadSminBig = {AtopLoad, 1'b1, 3'd5};
  localparam axi_atop_t StoreUmin = {AtopStore, 1'b0, 3'd7};
  localparam axi_atop_t LoadSet = {AtopLoad, 1'b0, 3'd3};
  localparam axi_atop_t LoadSmax = {AtopLoad, 1'b0, 3'd4};
  localparam axi_atop_t LoadEorBig = {AtopLoad, 1'b1, 3'd2};
  localparam axi_atop_t LoadUmin = {AtopLoad, 1'b0, 3'd7};

  static function rim_tb_test create(rim_tb_env env);
    rim_tb_ecc_atomic_more_test t;
    case (env.cfg.test_name)
      // Narrow values
      "test_ecc_atomic_compare2_uncorrectable": begin
        t = new(env, "AtomicCompare of 2 bytes");
        t.atomic(AtopCompare, 1, 35, 1'b1);
        t.data_flip(4, 1'b1, 8'b0001_0000, 8'b0001_0000);
      end
      "test_ecc_atomic_compare4_uncorrectable": begin
        t = new(env, "AtomicCompare of 4 bytes");
        t.atomic(AtopCompare, 2, 10, 1'b0);
        t.data_flip(1, 1'b1, 8'b0000_0010, 8'b0000_0010);
      end
      "test_ecc_atomic_compare8_uncorrectable": begin
        t = new(env, "AtomicCompare of 8 bytes");
        t.atomic(AtopCompare, 3, 16, 1'b1);
        t.data_flip(2, 1'b1, 8'b0000_0100, 8'b0000_0100);
      end
      "test_ecc_atomic_compare16_uncorrectable": begin
        t = new(env, "AtomicCompare of 16 bytes, swap half in the word before");
        t.atomic(AtopCompare, 4, 40, 1'b1);
        t.data_flip(5, 1'b1, 8'b0010_0000, 8'b0010_0000);
      end
      "test_ecc_atomic_store2_uncorrectable": begin
        t = new(env, "AtomicStore EOR of 2 bytes");
        t.atomic(StoreEor, 1, 6, 1'b0);
        t.data_flip(0, 1'b1, 8'b0000_0001, '0);
      end
      "test_ecc_atomic_store4_uncorrectable": begin
        t = new(env, "AtomicStore ADD of 4 bytes, big-endian");
        t.atomic(StoreAddBig, 2, 28, 1'b0);
        t.data_flip(3, 1'b1, 8'b0000_1000, '0);
      end
      "test_ecc_atomic_store8_uncorrectable": begin
        t = new(env, "AtomicStore SMAX of 8 bytes");
        t.atomic(StoreSmax, 3, 48, 1'b0);
        t.data_flip(6, 1'b1, 8'b0100_0000, '0);
      end
      "test_ecc_atomic_load1_uncorrectable": begin
        t = new(env, "AtomicLoad CLR of 1 byte");
        t.atomic(LoadClr, 0, 13, 1'b0);
        t.data_flip(1, 1'b1, 8'b0000_0010, 8'b0000_0010);
      end
      "test_ecc_atomic_load2_uncorrectable": begin
        t = new(env, "AtomicLoad SMIN of 2 bytes, big-endian");
        t.atomic(LoadSminBig, 1, 38, 1'b0);
        t.data_flip(4, 1'b1, 8'b0001_0000, 8'b0001_0000);
      end
      "test_ecc_atomic_swap1_uncorrectable": begin
        t = new(env, "AtomicSwap of 1 byte");
        t.atomic(AtopSwap, 0, 63, 1'b0);
        t.data_flip(7, 1'b1, 8'b1000_0000, 8'b1000_0000);
      end
      "test_ecc_atomic_swap2_uncorrectable": begin
        t = new(env, "AtomicSwap of 2 bytes");
        t.atomic(AtopSwap, 1, 50, 1'b0);
        t.data_flip(6, 1'b1, 8'b0100_0000, 8'b0100_0000);
      end

      // Corrected words under the value
      "test_ecc_atomic_compare16_corrected": begin
        t = new(env, "AtomicCompare of 16 bytes, corrected");
        t.atomic(AtopCompare, 4, 40, 1'b1);
        t.data_flip(5, 1'b0, '0, '0);
      end
      "test_ecc_atomic_swap2_corrected": begin
        t = new(env, "AtomicSwap of 2 bytes, corrected");
        t.atomic(AtopSwap, 1, 50, 1'b0);
        t.data_flip(6, 1'b0, '0, '0);
      end

      "test_ecc_atomic_store1_corrected": begin
        t = new(env, "AtomicStore EOR of 1 byte, corrected");
        t.atomic(StoreEor, 0, 42, 1'b0);
        t.data_flip(5, 1'b0, '0, '0);
      end
      "test_ecc_atomic_store2_corrected": begin
        t = new(env, "AtomicStore ADD of 2 bytes, big-endian, corrected");
        t.atomic(StoreAddBig, 1, 10, 1'b0);
        t.data_flip(1, 1'b0, '0, '0);
      end
      "test_ecc_atomic_store4_corrected": begin
        t = new(env, "AtomicStore UMIN of 4 bytes, corrected");
        t.atomic(StoreUmin, 2, 48, 1'b0);
        t.data_flip(6, 1'b0, '0, '0);
      end
      "test_ecc_atomic_load1_corrected": begin
        t = new(env, "AtomicLoad SET of 1 byte, corrected");
        t.atomic(LoadSet, 0, 26, 1'b0);
        t.data_flip(3, 1'b0, '0, '0);
      end
      "test_ecc_atomic_load2_corrected": begin
        t = new(env, "AtomicLoad SMAX of 2 bytes, corrected");
        t.atomic(LoadSmax, 1, 2, 1'b0);
        t.data_flip(0, 1'b0, '0, '0);
      end
      "test_ecc_atomic_load4_corrected": begin
        t = new(env, "AtomicLoad EOR of 4 bytes, big-endian, corrected");
        t.atomic(LoadEorBig, 2, 56, 1'b0);
        t.data_flip(7, 1'b0, '0, '0);
      end
      "test_ecc_atomic_compare2_corrected": begin
        t = new(env, "AtomicCompare of 2 bytes, corrected");
        t.atomic(AtopCompare, 1, 18, 1'b1);
        t.data_flip(2, 1'b0, '0, '0);
      end
      "test_ecc_atomic_compare4_corrected": begin
        t = new(env, "AtomicCompare of 4 bytes, corrected");
        t.atomic(AtopCompare, 2, 34, 1'b1);
        t.data_flip(4, 1'b0, '0, '0);
      end
      "test_ecc_atomic_compare8_corrected": begin
        t = new(env, "AtomicCompare of 8 bytes, corrected");
        t.atomic(AtopCompare, 3, 8, 1'b1);
        t.data_flip(1, 1'b0, '0, '0);
      end
      "test_ecc_atomic_compare32_corrected": begin
        t = new(env, "AtomicCompare of 32 bytes, corrected");
        t.atomic(AtopCompare, 5, 32, 1'b1);
        t.data_flip(5, 1'b0, '0, '0);
      end

      // Poison word
      "test_ecc_atomic_poison_corrected": begin
        t = new(env, "AtomicLoad ADD of 4 bytes on a poisoned word, poison word corrected");
        t.atomic(LoadAdd, 2, 40, 1'b0);
        t.poison_flip(8'b0010_0000, 8'b0010_0000, 8'b0010_0000);
      end

      // Byte mask word
      "test_ecc_atomic_mask_corrected": begin
        t = new(env, "AtomicLoad ADD of 4 bytes, byte mask word corrected");
        t.atomic(LoadAdd, 2, 20, 1'b0);
        t.mask_flip(1'b0, '0, '0);
      end
      "test_ecc_atomic_mask_uncorrectable": begin
        t = new(env, "AtomicSwap of 8 bytes, byte mask word");
        t.atomic(AtopSwap, 3, 24, 1'b0);
        t.mask_flip(1'b1, 8'b1111_0111, 8'b0000_1000);
      end

      // Re-run after a loss
      "test_ecc_atomic_rerun_uncorrectable": begin
        t = new(env, "AtomicLoad ADD of 8 bytes, run again after a loss");
        t.atomic(LoadAdd, 3, 8, 1'b0);
        t.data_flip(1, 1'b1, 8'b0000_0010, 8'b0000_0010);
        t.lose_once();
      end
      "test_ecc_atomic_rerun_compare16_uncorrectable": begin
        t = new(env, "AtomicCompare of 16 bytes, run again after a loss");
        t.atomic(AtopCompare, 4, 16, 1'b1);
        t.data_flip(2, 1'b1, 8'b0000_0100, 8'b0000_0100);
        t.lose_once();
      end
      "test_ecc_atomic_rerun2_uncorrectable": begin
        t = new(env, "AtomicLoad UMIN of 4 bytes, run again after two losses");
        t.atomic(LoadUmin, 2, 28, 1'b0);
        t.data_flip(3, 1'b1, 8'b0000_1000, 8'b0000_1000);
        t.lose_times(2);
      end
      "test_ecc_atomic_rerun3_corrected": begin
        t = new(env, "AtomicCompare of 8 bytes, run again after three losses, corrected");
        t.atomic(AtopCompare, 3, 40, 1'b1);
        t.data_flip(5, 1'b0, '0, '0);
        t.lose_times(3);
      end
      "test_ecc_atomic_rerun_stale_row_uncorrectable": begin
        t = new(env, "AtomicLoad ADD of 8 bytes, flipped row lost and filled again");
        t.atomic(LoadAdd, 3, 8, 1'b0);
        t.flip_lost_row(1);
      end

      // Escalation after four losses
      "test_ecc_atomic_escalated_uncorrectable": begin
        t = new(env, "AtomicSwap of 4 bytes, escalated");
        t.atomic(AtopSwap, 2, 36, 1'b0);
        t.data_flip(4, 1'b1, 8'b0001_0000, 8'b0001_0000);
        t.escalate();
      end
      "test_ecc_atomic_escalated_mask_uncorrectable": begin
        t = new(env, "AtomicCompare of 16 bytes, escalated, byte mask word");
        t.atomic(AtopCompare, 4, 16, 1'b1);
        t.mask_flip(1'b1, 8'b1111_1111, 8'b0000_0100);
        t.escalate();
      end
      default: t = null;
    endcase
    return t;
  endfunction
endclass
